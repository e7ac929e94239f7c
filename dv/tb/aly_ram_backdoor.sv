module aly_ram_backdoor (
    input logic        i_clk,
    input logic        i_ce,
    input logic        i_we,
    input logic [10:0] i_addr
);

  import "DPI-C" function int aly_ram_backdoor_register(input string path);
  import "DPI-C" function void aly_ram_backdoor_written(
    input int macro_number,
    input int word
  );

  // the harness finds the macro's own scope from this path and calls its peek and poke exports there
  int macro_number;
  initial macro_number = aly_ram_backdoor_register($sformatf("%m"));

  // a write stores fresh check bits, so an error injected into the word's reads ends here
  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      aly_ram_backdoor_written(macro_number, int'(i_addr));
    end
  end

endmodule

bind fakeram7_2048x39 aly_ram_backdoor u_backdoor (
    .i_clk (clk),
    .i_ce  (ce_in),
    .i_we  (we_in),
    .i_addr(addr_in)
);

// backdoor: mem is public, and aly_ram_peek/aly_ram_poke are DPI exports
// called with the scope set to one macro instance
// with ALY_ERR_INJECT defined, every read XORs bits 38:0 of aly_ram_xor(inst, addr)
// into the data, where inst = 2 * bank + half comes from the last two indices of
// the instance path (g_bank[b] and g_half[h])
module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int unsigned BITS = 39;
  localparam int unsigned WORDS = 2048;

  logic [BITS-1:0] mem[WORDS]  /*verilator public*/;

  export "DPI-C" function aly_ram_peek;
  export "DPI-C" function aly_ram_poke;

  function automatic longint unsigned aly_ram_peek(input int unsigned addr);
    return 64'(mem[addr%WORDS]);
  endfunction

  function automatic void aly_ram_poke(input int unsigned addr, input longint unsigned data);
    mem[addr%WORDS] = data[BITS-1:0];
  endfunction

`ifdef ALY_ERR_INJECT
  import "DPI-C" function longint unsigned aly_ram_xor(
    input int unsigned inst,
    input int unsigned addr
  );

  int unsigned inst;

  function automatic int unsigned instance_number(input string path);
    int last;
    int previous;
    int value;
    bit inside_index;
    last = 0;
    previous = 0;
    value = 0;
    inside_index = 1'b0;
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "[") begin
        inside_index = 1'b1;
        value = 0;
      end else if (path[i] == "]" && inside_index) begin
        inside_index = 1'b0;
        previous = last;
        last = value;
      end else if (inside_index && path[i] >= "0" && path[i] <= "9") begin
        value = value * 10 + int'(path[i]) - 48;
      end
    end
    return unsigned'(2 * previous + last);
  endfunction

  initial inst = instance_number($sformatf("%m"));

  function automatic logic [BITS-1:0] read_mask(input logic [10:0] addr);
    // only the macro's own 39 bits of the mask apply
    /* verilator lint_off UNUSEDSIGNAL */
    longint unsigned mask;
    /* verilator lint_on UNUSEDSIGNAL */
    mask = aly_ram_xor(inst, 32'(addr));
    return mask[BITS-1:0];
  endfunction
`endif

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
`ifdef ALY_ERR_INJECT
        rd_out <= mem[addr_in] ^ read_mask(addr_in);
`else
        rd_out <= mem[addr_in];
`endif
      end
    end
  end

endmodule

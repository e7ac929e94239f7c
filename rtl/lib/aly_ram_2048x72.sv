module aly_ram_2048x72 (
    input  logic        i_clk,
    input  logic        i_ce,
    input  logic        i_we,
    input  logic [10:0] i_addr,
    input  logic [71:0] i_wdata,
    output logic [71:0] o_rdata
);

  localparam int unsigned WORD_W = 72;
  localparam int unsigned MACRO_W = 39;
  localparam int unsigned HALVES = 2;
  localparam int unsigned SPARE_W = HALVES * MACRO_W - WORD_W;

  logic [HALVES*MACRO_W-1:0] wdata_wide;
  // the six spare bits of the upper macro are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALVES*MACRO_W-1:0] rdata_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // half 0 holds word bits 38:0, half 1 holds bits 71:39 and six spare bits written as zero
  assign wdata_wide = {{SPARE_W{1'b0}}, i_wdata};

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    fakeram7_2048x39 u_macro (
        .rd_out (rdata_wide[h*MACRO_W+:MACRO_W]),
        .addr_in(i_addr),
        .we_in  (i_we),
        .wd_in  (wdata_wide[h*MACRO_W+:MACRO_W]),
        .clk    (i_clk),
        .ce_in  (i_ce)
    );
  end

  assign o_rdata = rdata_wide[WORD_W-1:0];

endmodule

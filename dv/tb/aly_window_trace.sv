module aly_window_trace
  import aly_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_alloc,
    input logic    [       TAG_W-1:0] i_alloc_tag,
    input insn_t                      i_alloc_insn,
    input logic                       i_retire,
    input logic    [       TAG_W-1:0] i_retire_tag,
    input insn_t                      i_retire_insn,
    input logic                       i_retire_fault,
    input logic                       i_flush,
    input vrf_wr_t [VRF_WR_PORTS-1:0] i_wr
);

  // the harness counts cycles from time zero, and so does the trace
  bit          enable;
  int unsigned cycle_r = 0;

  initial enable = $test$plusargs("aly_trace");

  always_ff @(posedge i_clk) begin
    if (enable && i_rst_n) begin
      if (i_alloc) begin
        $display("DBG A %0d tag %0d id %0d insn %08x ill %0d unit %0d nops %0d vl %0d vstart %0d",
                 cycle_r, i_alloc_tag, i_alloc_insn.id, i_alloc_insn.bits, i_alloc_insn.illegal,
                 i_alloc_insn.unit, i_alloc_insn.nops, i_alloc_insn.vl, i_alloc_insn.vstart);
      end
      if (i_retire) begin
        $display("DBG R %0d tag %0d id %0d insn %08x fault %0d", cycle_r, i_retire_tag,
                 i_retire_insn.id, i_retire_insn.bits, i_retire_fault);
      end
      if (i_flush) begin
        $display("DBG F %0d", cycle_r);
      end
      for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
        if (i_wr[p].valid) begin
          $display("DBG W %0d p %0d tag %0d eg %0d mode %0d.%0d.%0d sew %0d done %0d.%0d en %h %h",
                   cycle_r, p, i_wr[p].tag, i_wr[p].dst.eg, i_wr[p].dst.mode, i_wr[p].dst.half,
                   i_wr[p].dst.midx, i_wr[p].sew, i_wr[p].dst.eg_done, i_wr[p].last,
                   i_wr[p].elem_en, i_wr[p].data);
        end
      end
    end
    cycle_r <= cycle_r + 1;
  end

endmodule

// allocation, retire, flush and register writes, printed under +aly_trace
bind aly_window aly_window_trace u_trace (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_alloc       (alloc),
    .i_alloc_tag   (tail_r),
    .i_alloc_insn  (i_insn),
    .i_retire      (retire),
    .i_retire_tag  (head_r),
    .i_retire_insn (insn_r[head_r]),
    .i_retire_fault(fault_r[head_r]),
    .i_flush       (flush_r),
    .i_wr          (i_wr)
);

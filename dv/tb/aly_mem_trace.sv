module aly_mem_trace
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_op_valid,
    input logic                           i_op_ready,
    input eg_op_t                         i_op,
    input logic                           i_emit,
    input logic                           i_walk,
    input logic                           i_take,
    input logic                           i_fire,
    input agu_beat_t                      i_beat,
    input bank_push_t [  AGU_SLOTS-1:0]   i_st_push,
    input tcm_req_t   [  TCM_BANKS-1:0]   i_tcm_req,
    input logic       [  TCM_BANKS-1:0]   i_tcm_ready,
    input tcm_rsp_t   [  TCM_BANKS-1:0]   i_tcm_rsp,
    input logic                           i_hold_pop,
    input vrf_wr_t                        i_wr,
    input logic                           i_wr_gnt,
    input done_t                          i_done
);

  bit          enable;
  int unsigned cycle_r = 0;

  initial enable = $test$plusargs("aly_mem_trace");

  always_ff @(posedge i_clk) begin
    if (enable && i_rst_n) begin
      if (i_op_valid && i_op_ready) begin
        $display("DBG M %0d op tag %0d idx %0d nf %0d first %0d last %0d en %h", cycle_r, i_op.tag,
                 i_op.idx, i_op.nf, i_op.first, i_op.last, i_op.elem_en);
      end
      if (i_emit) begin
        $display("DBG M %0d s1 tag %0d field %0d walk %0d last %0d slots %b", cycle_r, i_beat.tag,
                 i_beat.field, i_walk, i_beat.beat_last, {i_beat.slot[3].valid, i_beat.slot[2].valid,
                 i_beat.slot[1].valid, i_beat.slot[0].valid});
      end
      if (i_take) begin
        $display("DBG M %0d s3 fire %0d", cycle_r, i_fire);
      end
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (i_st_push[k].valid) $display("DBG M %0d release bank %0d", cycle_r, i_st_push[k].bank);
      end
      for (int unsigned b = 0; b < TCM_BANKS; b++) begin
        if (i_tcm_req[b].valid) begin
          $display("DBG M %0d bank %0d we %0d ready %0d", cycle_r, b, i_tcm_req[b].we,
                   i_tcm_ready[b]);
        end
        if (i_tcm_rsp[b].valid) $display("DBG M %0d rsp %0d we %0d", cycle_r, b, i_tcm_rsp[b].we);
      end
      if (i_hold_pop) $display("DBG M %0d hold pop", cycle_r);
      if (i_wr.valid) $display("DBG M %0d write gnt %0d eg %0d", cycle_r, i_wr_gnt, i_wr.dst.eg);
      if (i_done.valid) $display("DBG M %0d done tag %0d", cycle_r, i_done.tag);
    end
    cycle_r <= cycle_r + 1;
  end

endmodule

// memory pipeline stages, printed under +aly_mem_trace
bind aly_lsu aly_mem_trace u_mem_trace (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_op_valid (i_op_valid),
    .i_op_ready (o_op_ready),
    .i_op       (i_op),
    .i_emit     (u_agu.s1_emit),
    .i_walk     (u_agu.seg_walk),
    .i_take     (take),
    .i_fire     (fire),
    .i_beat     (u_agu.beat),
    .i_st_push  (st_push),
    .i_tcm_req  (o_tcm_req),
    .i_tcm_ready(i_tcm_ready),
    .i_tcm_rsp  (i_tcm_rsp),
    .i_hold_pop (u_ldu.hold_pop),
    .i_wr       (o_wr),
    .i_wr_gnt   (i_wr_gnt),
    .i_done     (o_done)
);

module aly_stu
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // checked element writes from the AGU
    input  logic       [          AGU_SLOTS-1:0] i_push,
    input  logic       [              TAG_W-1:0] i_push_tag,
    input  logic       [          AGU_SLOTS-1:0] i_push_axi,
    input  bank_push_t [          AGU_SLOTS-1:0] i_push_req,
    output logic       [$clog2(SDQ_DEPTH+1)-1:0] o_free,

    // younger load words against queued stores
    input  bank_push_t [AGU_SLOTS-1:0] i_probe,
    output logic                       o_overlap,

    // release
    input  logic       [   WINDOW-1:0]             i_mem_clear,
    input  mem_fault_t [ IQ_DEPTH-1:0]             i_iq_fault,
    input  logic       [TCM_BANKS-1:0][BQ_IDX_W:0] i_bank_free,
    output bank_push_t [AGU_SLOTS-1:0]             o_st_push,
    input  store_rsp_t [TCM_BANKS-1:0]             i_store_rsp,

    // AXI writes
    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output axi_areq_t o_aw,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output axi_wreq_t o_w,
    input  logic      i_b_valid,
    output logic      o_b_ready,
    input  axi_err_e  i_b_err,

    // per-instruction progress
    output logic       [ IQ_DEPTH-1:0][   CNT_W-1:0] o_finished,
    output logic       [RSP_PORTS-1:0]               o_fault,
    output mem_fault_t [RSP_PORTS-1:0]               o_fault_info,
    output logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] o_fault_iq,
    output logic                                     o_idle
);

  localparam int unsigned SPTR_W = $clog2(SDQ_DEPTH);
  localparam int unsigned SCNT_W = SPTR_W + 1;

  typedef struct packed {
    logic                  axi;
    logic [TAG_W-1:0]      tag;
    logic [TCM_BANK_W-1:0] bank;
    bank_req_t             req;
  } sdq_t;

  sdq_t [SDQ_DEPTH-1:0] sdq_r;
  logic [SPTR_W-1:0]    head_r;
  logic [SCNT_W-1:0]    count_r;
  logic [SCNT_W-1:0]    push_count;
  logic [SCNT_W-1:0]    pop_count;
  logic [IQ_DEPTH-1:0]  risky_r;

  assign o_free = SCNT_W'(SDQ_DEPTH) - count_r;

  always_comb begin
    push_count = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      push_count = push_count + SCNT_W'(i_push[k]);
    end
  end

  // overlap check against every queued word
  always_comb begin
    o_overlap = 1'b0;
    for (int unsigned e = 0; e < SDQ_DEPTH; e++) begin
      logic [SPTR_W-1:0] distance;
      logic              live;
      distance = SPTR_W'(e) - head_r;
      live     = SCNT_W'(distance) < count_r && !sdq_r[e].axi;
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (live && i_probe[k].valid && i_probe[k].bank == sdq_r[e].bank &&
            i_probe[k].req.word == sdq_r[e].req.word) begin
          o_overlap = 1'b1;
        end
      end
    end
  end

  // AXI write, one in flight so a failing write stops the store precisely
  logic                     aw_pend_r;
  logic                     w_pend_r;
  logic                     b_wait_r;
  logic                     axi_dead_r;
  // the write keeps its whole bookkeeping record, only part of it reaches the bus
  /* verilator lint_off UNUSEDSIGNAL */
  mem_meta_t                axi_meta_r;
  logic      [        63:0] axi_data_r;
  logic      [         7:0] axi_strb_r;
  logic                     axi_release;
  sdq_t                     axi_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // release from the head in order
  logic      [IQ_DEPTH-1:0] risky_set;
  always_comb begin
    logic                             stop;
    logic [TCM_BANKS-1:0][BQ_IDX_W:0] taken;
    pop_count   = '0;
    o_st_push   = '0;
    axi_release = 1'b0;
    axi_entry   = '0;
    risky_set   = '0;
    o_finished  = '0;
    stop        = 1'b0;
    taken       = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      sdq_t entry;
      logic drop;
      entry = sdq_r[head_r+SPTR_W'(k)];
      drop  = i_iq_fault[entry.req.meta.iq].valid &&
          entry.req.meta.elem >= i_iq_fault[entry.req.meta.iq].elem;
      if (SCNT_W'(k) >= count_r || stop) begin
        stop = 1'b1;
      end else if (drop) begin
        pop_count                     = pop_count + SCNT_W'(1'b1);
        o_finished[entry.req.meta.iq] = o_finished[entry.req.meta.iq] + CNT_W'(1'b1);
      end else if (!i_mem_clear[entry.tag] || risky_r[entry.req.meta.iq]) begin
        stop = 1'b1;
      end else if (entry.axi) begin
        stop = 1'b1;
        if (!b_wait_r) begin
          axi_release                  = 1'b1;
          axi_entry                    = entry;
          pop_count                    = pop_count + SCNT_W'(1'b1);
          risky_set[entry.req.meta.iq] = 1'b1;
        end
      end else if (taken[entry.bank] >= i_bank_free[entry.bank]) begin
        stop = 1'b1;
      end else begin
        taken[entry.bank]  = taken[entry.bank] + (BQ_IDX_W + 1)'(1'b1);
        o_st_push[k].valid = 1'b1;
        o_st_push[k].bank  = entry.bank;
        o_st_push[k].req   = entry.req;
        pop_count          = pop_count + SCNT_W'(1'b1);
        if (entry.req.meta.partial) begin
          risky_set[entry.req.meta.iq] = 1'b1;
          stop                         = 1'b1;
        end
      end
    end

    // performed writes
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      if (i_store_rsp[b].valid) begin
        o_finished[i_store_rsp[b].meta.iq] = o_finished[i_store_rsp[b].meta.iq] + CNT_W'(1'b1);
      end
    end
    if (i_b_valid && b_wait_r && !axi_dead_r) begin
      o_finished[axi_meta_r.iq] = o_finished[axi_meta_r.iq] + CNT_W'(1'b1);
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      o_fault[b]            = i_store_rsp[b].valid && i_store_rsp[b].err;
      o_fault_iq[b]         = i_store_rsp[b].meta.iq;
      o_fault_info[b].valid = o_fault[b];
      o_fault_info[b].cause = CAUSE_STORE_ACCESS;
      o_fault_info[b].src   = FSRC_ECC;
      o_fault_info[b].elem  = i_store_rsp[b].meta.elem;
      o_fault_info[b].tval  = 64'(i_store_rsp[b].meta.addr);
    end
    o_fault[TCM_BANKS] = i_b_valid && b_wait_r && !axi_dead_r && i_b_err != AXR_OKAY;
    o_fault_iq[TCM_BANKS] = axi_meta_r.iq;
    o_fault_info[TCM_BANKS].valid = o_fault[TCM_BANKS];
    o_fault_info[TCM_BANKS].cause = CAUSE_STORE_ACCESS;
    o_fault_info[TCM_BANKS].src   = i_b_err == AXR_SLVERR ? FSRC_SLVERR :
        i_b_err == AXR_DECERR ? FSRC_DECERR : FSRC_TIMEOUT;
    o_fault_info[TCM_BANKS].elem = axi_meta_r.elem;
    o_fault_info[TCM_BANKS].tval = 64'(axi_meta_r.addr);
  end

  assign o_aw_valid = aw_pend_r;
  assign o_aw.addr  = axi_meta_r.addr;
  assign o_aw.len   = 8'd0;
  assign o_aw.size  = axi_meta_r.size;
  assign o_w_valid  = w_pend_r;
  assign o_w.data   = {axi_data_r, axi_data_r};
  assign o_w.strb   = axi_meta_r.addr[3] ? {axi_strb_r, 8'h00} : {8'h00, axi_strb_r};
  assign o_w.last   = 1'b1;
  assign o_b_ready  = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (axi_release) begin
      axi_meta_r <= axi_entry.req.meta;
      axi_data_r <= axi_entry.req.wdata;
      axi_strb_r <= axi_entry.req.wstrb;
    end
  end

  // the transfer in flight completes on the bus even across a flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pend_r  <= 1'b0;
      w_pend_r   <= 1'b0;
      b_wait_r   <= 1'b0;
      axi_dead_r <= 1'b0;
    end else begin
      if (axi_release && !i_flush) begin
        aw_pend_r  <= 1'b1;
        w_pend_r   <= 1'b1;
        b_wait_r   <= 1'b1;
        axi_dead_r <= 1'b0;
      end else begin
        if (i_aw_ready) aw_pend_r <= 1'b0;
        if (i_w_ready) w_pend_r <= 1'b0;
        if (i_b_valid) b_wait_r <= 1'b0;
        if (i_flush) axi_dead_r <= 1'b1;
      end
    end
  end

  // risky writes in flight per store: partial TCM words and AXI writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      risky_r <= '0;
    end else begin
      logic [IQ_DEPTH-1:0] next;
      next = risky_r | risky_set;
      for (int unsigned b = 0; b < TCM_BANKS; b++) begin
        if (i_store_rsp[b].valid && i_store_rsp[b].meta.partial) begin
          next[i_store_rsp[b].meta.iq] = 1'b0;
        end
      end
      if (i_b_valid && b_wait_r) next[axi_meta_r.iq] = 1'b0;
      risky_r <= next;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [SPTR_W-1:0] slot;
    slot = head_r + SPTR_W'(count_r);
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      if (i_push[k]) begin
        sdq_r[slot].axi  <= i_push_axi[k];
        sdq_r[slot].tag  <= i_push_tag;
        sdq_r[slot].bank <= i_push_req[k].bank;
        sdq_r[slot].req  <= i_push_req[k].req;
        slot = slot + SPTR_W'(1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + SPTR_W'(pop_count);
      count_r <= count_r + push_count - pop_count;
    end
  end

  assign o_idle = count_r == '0 && !b_wait_r;

  sdq_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) push_count <= o_free);
  store_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    axi_release |-> i_mem_clear[axi_entry.tag]);
  one_axi_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) axi_release |-> !b_wait_r);
  b_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> b_wait_r);
  tcm_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_st_push[0].valid |-> i_mem_clear[sdq_r[head_r].tag]);
  aw_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));

endmodule

module aly_lsu
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input logic i_clk,
    input logic i_rst_n,

    // memory EG ops
    input  logic                                i_op_valid,
    input  eg_op_t                              i_op,
    output logic                                o_op_ready,
    input  logic   [VRF_RD_PORTS-1:0][EG_W-1:0] i_rd_data,

    // write port 1
    output vrf_wr_t o_wr,
    input  logic    i_wr_gnt,

    // completion and barrier
    output done_t              o_done,
    output logic               o_checked_valid,
    output logic  [ TAG_W-1:0] o_checked_tag,
    input  logic  [WINDOW-1:0] i_mem_clear,
    // watchdog inputs, not used by this revision
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               i_oldest_valid,
    input  logic  [ TAG_W-1:0] i_oldest_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_flush,

    // PMP mirror
    input logic [PMP_REGIONS-1:0][           7:0] i_pmp_cfg,
    input logic [PMP_REGIONS-1:0][PMP_ADDR_W-1:0] i_pmp_addr,
    input logic [            1:0]                 i_priv,

    // TCM banks
    output tcm_req_t [TCM_BANKS-1:0] o_tcm_req,
    input  logic     [TCM_BANKS-1:0] i_tcm_ready,
    input  tcm_rsp_t [TCM_BANKS-1:0] i_tcm_rsp,

    // AXI manager requests
    output logic      o_ar_valid,
    input  logic      i_ar_ready,
    output axi_areq_t o_ar,
    input  logic      i_r_valid,
    output logic      o_r_ready,
    input  axi_rrsp_t i_r,
    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output axi_areq_t o_aw,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output axi_wreq_t o_w,
    input  logic      i_b_valid,
    output logic      o_b_ready,
    input  axi_err_e  i_b_err,
    output logic      o_axi_abort,

    // control and status
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_ctrl_t  i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output mem_event_t o_event,
    output logic       o_store_busy
);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             store;
    logic             fof;
    logic             agu_done;
    logic             load_done;
    logic [CNT_W-1:0] outstanding;
  } iq_t;

  // address pipeline
  // both records are shared by the two AGU stages, this side reads part of them
  /* verilator lint_off UNUSEDSIGNAL */
  agu_beat_t  beat;
  agu_check_t check;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       take;
  logic       accept;
  logic       fire;
  logic       stop;
  logic       agu_idle;

  aly_agu #(
      .TCM_BASE(TCM_BASE)
  ) u_agu (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_op_valid(i_op_valid),
      .i_op      (i_op),
      .o_op_ready(o_op_ready),
      .i_rd_data (i_rd_data),
      .i_pmp_cfg (i_pmp_cfg),
      .i_pmp_addr(i_pmp_addr),
      .i_priv    (i_priv),
      .o_beat    (beat),
      .o_check   (check),
      .o_take    (take),
      .i_accept  (accept),
      .o_idle    (agu_idle)
  );

  // instruction queue, program order
  iq_t        [  IQ_DEPTH-1:0] iq_r;
  logic       [  IQ_DEPTH-1:0] iq_valid_r;
  mem_fault_t [  IQ_DEPTH-1:0] iq_fault_r;
  logic       [    IQ_IDX_W:0] iq_head_r;
  logic       [    IQ_IDX_W:0] iq_tail_r;
  logic       [  IQ_IDX_W-1:0] cur_iq_r;
  logic       [HOLD_IDX_W-1:0] cur_hold_r;

  logic                        iq_alloc;
  logic       [  IQ_IDX_W-1:0] beat_iq;
  logic                        iq_full;

  // hold buffer handles
  logic                        hold_full;
  logic       [HOLD_IDX_W-1:0] hold_tail;
  logic       [HOLD_IDX_W-1:0] beat_hold;
  logic                        hold_alloc;
  logic                        hold_done;
  logic       [  IQ_IDX_W-1:0] hold_done_iq;

  // slots leaving stage 2
  bank_push_t [ AGU_SLOTS-1:0] slot_push;
  mem_meta_t  [ AGU_SLOTS-1:0] slot_meta;
  logic       [ AGU_SLOTS-1:0] go;
  logic       [           2:0] go_count;
  logic       [           2:0] axi_count;
  logic       [ AGU_SLOTS-1:0] ld_tcm;
  bank_push_t [ AGU_SLOTS-1:0] ld_push;

  assign iq_full   = (iq_tail_r - iq_head_r) == (IQ_IDX_W + 1)'(IQ_DEPTH);
  assign iq_alloc  = beat.op_first && beat.beat_first;
  assign beat_iq   = iq_alloc ? iq_tail_r[IQ_IDX_W-1:0] : cur_iq_r;
  assign beat_hold = beat.beat_first ? hold_tail : cur_hold_r;

  always_comb begin
    go        = check.go_tcm | check.go_axi;
    go_count  = '0;
    axi_count = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      go_count                = go_count + 3'(go[k]);
      axi_count               = axi_count + 3'(check.go_axi[k]);
      slot_meta[k].iq         = beat_iq;
      slot_meta[k].hold       = beat_hold;
      slot_meta[k].shift      = beat.slot[k].shift;
      slot_meta[k].first      = beat.slot[k].first;
      slot_meta[k].final_byte = beat.slot[k].final_byte;
      slot_meta[k].partial    = beat.slot[k].wstrb != 8'hff;
      slot_meta[k].size       = {1'b0, beat.eew};
      slot_meta[k].elem       = beat.slot[k].elem;
      slot_meta[k].addr       = beat.slot[k].addr[PA_WIDTH-1:0];
      slot_push[k].valid      = go[k];
      slot_push[k].bank       = beat.slot[k].addr[3+:TCM_BANK_W];
      slot_push[k].req.we     = beat.store;
      slot_push[k].req.word   = beat.slot[k].addr[3+TCM_BANK_W+:TCM_WORD_AW];
      slot_push[k].req.wdata  = beat.slot[k].wdata;
      slot_push[k].req.wstrb  = beat.slot[k].wstrb;
      slot_push[k].req.meta   = slot_meta[k];
      ld_tcm[k]               = check.go_tcm[k] && !beat.store;
      ld_push[k]              = slot_push[k];
      ld_push[k].valid        = ld_tcm[k] && take;
    end
  end

  // resources for the beat in stage 2
  logic                           ld_ok;
  logic                           overlap;
  logic [$clog2(ALQ_DEPTH+1)-1:0] alq_free;
  logic [$clog2(SDQ_DEPTH+1)-1:0] sdq_free;

  always_comb begin
    accept = !iq_alloc || !iq_full;
    if (beat.store) begin
      accept = accept && ($clog2(SDQ_DEPTH + 1))'(go_count) <= sdq_free;
    end else begin
      accept = accept && (!beat.beat_first || !hold_full) && ld_ok && !overlap &&
          ($clog2(ALQ_DEPTH + 1))'(axi_count) <= alq_free;
    end
  end

  assign fire       = take && accept;
  assign stop       = check.fault && !beat.segment;
  assign hold_alloc = fire && !beat.store && beat.beat_first;

  // loads
  bank_push_t [AGU_SLOTS-1:0]               st_push;
  logic       [TCM_BANKS-1:0][  BQ_IDX_W:0] bank_free;
  logic       [RSP_PORTS-1:0]               load_fault;
  mem_fault_t [RSP_PORTS-1:0]               load_fault_info;
  logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] load_fault_iq;
  store_rsp_t [TCM_BANKS-1:0]               store_rsp;

  aly_ldu u_ldu (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_ld_push        (ld_push),
      .i_ld_fire        (fire),
      .o_ld_ok          (ld_ok),
      .i_st_push        (st_push),
      .o_bank_free      (bank_free),
      .i_hold_alloc     (hold_alloc),
      .i_hold_tag       (beat.tag),
      .i_hold_dst       (beat.dst),
      .i_hold_eew       (beat.eew),
      .i_hold_en        (beat.wr_en),
      .i_hold_bit0_elem (beat.bit0_elem),
      .i_hold_op_elem   (beat.op_elem),
      .i_hold_iq        (beat_iq),
      .o_hold_full      (hold_full),
      .o_hold_tail      (hold_tail),
      .i_hold_add       (fire && !beat.store),
      .i_hold_add_idx   (beat_hold),
      .i_hold_add_count (go_count),
      .i_hold_close     (fire && !beat.store && (beat.beat_last || stop)),
      .i_hold_close_idx (beat_hold),
      .i_hold_close_last(beat.op_last || stop),
      .o_hold_done      (hold_done),
      .o_hold_done_iq   (hold_done_iq),
      .i_alq_push       (fire && !beat.store ? check.go_axi : '0),
      .i_alq_tag        (beat.tag),
      .i_alq_meta       (slot_meta),
      .o_alq_free       (alq_free),
      .o_ar_valid       (o_ar_valid),
      .i_ar_ready       (i_ar_ready),
      .o_ar             (o_ar),
      .i_r_valid        (i_r_valid),
      .o_r_ready        (o_r_ready),
      .i_r              (i_r),
      .i_mem_clear      (i_mem_clear),
      .i_iq_fault       (iq_fault_r),
      .o_load_fault     (load_fault),
      .o_load_fault_info(load_fault_info),
      .o_load_fault_iq  (load_fault_iq),
      .o_store_rsp      (store_rsp),
      .o_wr             (o_wr),
      .i_wr_gnt         (i_wr_gnt),
      .o_tcm_req        (o_tcm_req),
      .i_tcm_ready      (i_tcm_ready),
      .i_tcm_rsp        (i_tcm_rsp)
  );

  // stores
  logic       [ IQ_DEPTH-1:0][   CNT_W-1:0] finished;
  logic       [RSP_PORTS-1:0]               store_fault;
  mem_fault_t [RSP_PORTS-1:0]               store_fault_info;
  logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] store_fault_iq;
  logic                                     stu_idle;

  aly_stu u_stu (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push      (fire && beat.store ? go : '0),
      .i_push_tag  (beat.tag),
      .i_push_axi  (check.go_axi),
      .i_push_req  (slot_push),
      .o_free      (sdq_free),
      .i_probe     (ld_push),
      .o_overlap   (overlap),
      .i_mem_clear (i_mem_clear),
      .i_iq_fault  (iq_fault_r),
      .i_bank_free (bank_free),
      .o_st_push   (st_push),
      .i_store_rsp (store_rsp),
      .o_aw_valid  (o_aw_valid),
      .i_aw_ready  (i_aw_ready),
      .o_aw        (o_aw),
      .o_w_valid   (o_w_valid),
      .i_w_ready   (i_w_ready),
      .o_w         (o_w),
      .i_b_valid   (i_b_valid),
      .o_b_ready   (o_b_ready),
      .i_b_err     (i_b_err),
      .o_finished  (finished),
      .o_fault     (store_fault),
      .o_fault_info(store_fault_info),
      .o_fault_iq  (store_fault_iq),
      .o_idle      (stu_idle)
  );

  // first fault of each instruction in element order
  mem_fault_t [IQ_DEPTH-1:0] fault_nxt;

  always_comb begin
    fault_nxt = iq_fault_r;
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      if (fire && check.fault && beat_iq == IQ_IDX_W'(i)) begin
        if (!fault_nxt[i].valid || beat.slot[check.fault_slot].elem < fault_nxt[i].elem) begin
          fault_nxt[i].valid = 1'b1;
          fault_nxt[i].cause = check.cause;
          fault_nxt[i].src   = check.src;
          fault_nxt[i].elem  = beat.slot[check.fault_slot].elem;
          fault_nxt[i].tval  = beat.slot[check.fault_slot].addr;
        end
      end
      for (int unsigned p = 0; p < RSP_PORTS; p++) begin
        if (load_fault[p] && load_fault_iq[p] == IQ_IDX_W'(i) &&
            (!fault_nxt[i].valid || load_fault_info[p].elem < fault_nxt[i].elem)) begin
          fault_nxt[i] = load_fault_info[p];
        end
        if (store_fault[p] && store_fault_iq[p] == IQ_IDX_W'(i) &&
            (!fault_nxt[i].valid || store_fault_info[p].elem < fault_nxt[i].elem)) begin
          fault_nxt[i] = store_fault_info[p];
        end
      end
      if (iq_alloc && fire && iq_tail_r[IQ_IDX_W-1:0] == IQ_IDX_W'(i)) begin
        fault_nxt[i] = '0;
        if (check.fault) begin
          fault_nxt[i].valid = 1'b1;
          fault_nxt[i].cause = check.cause;
          fault_nxt[i].src   = check.src;
          fault_nxt[i].elem  = beat.slot[check.fault_slot].elem;
          fault_nxt[i].tval  = beat.slot[check.fault_slot].addr;
        end
      end
    end
  end

  // completion in program order
  iq_t        head;
  mem_fault_t head_fault;
  logic       head_complete;
  logic       head_fault_real;

  assign head = iq_r[iq_head_r[IQ_IDX_W-1:0]];
  assign head_fault = iq_fault_r[iq_head_r[IQ_IDX_W-1:0]];
  assign head_complete   = iq_valid_r[iq_head_r[IQ_IDX_W-1:0]] && head.agu_done &&
      (head.store ? head.outstanding == '0 : head.load_done);
  assign head_fault_real = head_fault.valid && !(head.fof && head_fault.elem != '0);

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      iq_t next;
      next = iq_r[i];
      if (fire && iq_alloc && iq_tail_r[IQ_IDX_W-1:0] == IQ_IDX_W'(i)) begin
        next.tag         = beat.tag;
        next.store       = beat.store;
        next.fof         = beat.fof;
        next.agu_done    = 1'b0;
        next.load_done   = 1'b0;
        next.outstanding = '0;
      end
      if (fire && beat_iq == IQ_IDX_W'(i)) begin
        if (beat.store) next.outstanding = next.outstanding + CNT_W'(go_count);
        if ((beat.op_last && beat.beat_last) || stop) next.agu_done = 1'b1;
      end
      if (hold_done && hold_done_iq == IQ_IDX_W'(i)) next.load_done = 1'b1;
      next.outstanding = next.outstanding - finished[i];
      iq_r[i] <= next;
    end
    iq_fault_r <= fault_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      iq_head_r  <= '0;
      iq_tail_r  <= '0;
      iq_valid_r <= '0;
      cur_iq_r   <= '0;
      cur_hold_r <= '0;
    end else begin
      if (fire && iq_alloc) begin
        iq_tail_r                           <= iq_tail_r + (IQ_IDX_W + 1)'(1'b1);
        iq_valid_r[iq_tail_r[IQ_IDX_W-1:0]] <= 1'b1;
        cur_iq_r                            <= iq_tail_r[IQ_IDX_W-1:0];
      end
      if (hold_alloc) cur_hold_r <= hold_tail;
      if (head_complete) begin
        iq_head_r                           <= iq_head_r + (IQ_IDX_W + 1)'(1'b1);
        iq_valid_r[iq_head_r[IQ_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // done, checked and events, registered
  logic ecc_corrected;
  logic ecc_uncorrected;

  always_comb begin
    ecc_corrected   = 1'b0;
    ecc_uncorrected = 1'b0;
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      ecc_corrected   = ecc_corrected || (i_tcm_rsp[b].valid && i_tcm_rsp[b].corrected);
      ecc_uncorrected = ecc_uncorrected || (i_tcm_rsp[b].valid && i_tcm_rsp[b].err);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done          <= '0;
      o_checked_valid <= 1'b0;
      o_checked_tag   <= '0;
      o_event         <= '0;
    end else begin
      o_done                  <= '0;
      o_event                 <= '0;
      o_checked_valid         <= 1'b0;
      o_event.ecc_corrected   <= ecc_corrected;
      o_event.ecc_uncorrected <= ecc_uncorrected;
      if (head_complete && !i_flush) begin
        o_done.valid    <= 1'b1;
        o_done.tag      <= head.tag;
        o_done.fault    <= head_fault_real;
        o_done.trim     <= head_fault.valid && !head_fault_real;
        o_done.elem     <= head_fault.elem;
        o_done.tval     <= head_fault.tval;
        o_done.cause    <= head_fault_real ? head_fault.cause : CAUSE_NONE;
        o_done.src      <= head_fault_real ? head_fault.src : FSRC_NONE;
        o_checked_valid <= !head_fault_real;
        o_checked_tag   <= head.tag;
        if (head_fault_real) begin
          o_event.fault   <= 1'b1;
          o_event.cause   <= head_fault.cause;
          o_event.src     <= head_fault.src;
          o_event.elem    <= head_fault.elem;
          o_event.addr    <= head_fault.tval;
          o_event.written <= {1'b0, head_fault.elem};
          o_event.slverr  <= head_fault.src == FSRC_SLVERR;
          o_event.decerr  <= head_fault.src == FSRC_DECERR;
        end
      end
    end
  end

  // stores not yet performed keep the drained flag low
  always_comb begin
    o_store_busy = !stu_idle;
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      if (iq_valid_r[i] && iq_r[i].store) o_store_busy = 1'b1;
    end
  end

  // the abort path is not built, the manager is never told to abandon
  assign o_axi_abort = 1'b0;

  iq_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fire && iq_alloc |-> !iq_full);
  iq_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fire && !iq_alloc |-> iq_valid_r[cur_iq_r] && iq_r[cur_iq_r].tag == beat.tag);
  outstanding_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    iq_valid_r[iq_head_r[IQ_IDX_W-1:0]] |-> head.outstanding >= finished[iq_head_r[IQ_IDX_W-1:0]]);
  idle_when_empty_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    iq_head_r == iq_tail_r && agu_idle |-> !o_wr.valid);
  checked_only_done_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_checked_valid |-> o_done.valid);

endmodule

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

    // write port 1, and port 0 for the second field of a pair
    output vrf_wr_t o_wr,
    input  logic    i_wr_gnt,
    output vrf_wr_t o_wr_pair,
    input  logic    i_wr_pair_gnt,

    // completion and barrier
    output done_t              o_done,
    output logic               o_checked_valid,
    output logic  [ TAG_W-1:0] o_checked_tag,
    input  logic  [WINDOW-1:0] i_mem_clear,
    output logic  [WINDOW-1:0] o_store_chainable,
    input  logic  [WINDOW-1:0] i_store_chain,
    input  logic               i_oldest_valid,
    input  logic  [ TAG_W-1:0] i_oldest_tag,
    input  logic               i_flush,

    // the head's fault, once detected
    output logic                   o_fault_found,
    output logic       [TAG_W-1:0] o_fault_found_tag,
    output fault_src_e             o_fault_found_src,
    output logic                   o_fault_found_store,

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
    input  logic      i_ar_refused,
    input  logic      i_r_valid,
    output logic      o_r_ready,
    input  axi_rrsp_t i_r,
    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output axi_areq_t o_aw,
    input  logic      i_aw_refused,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output axi_wreq_t o_w,
    input  logic      i_b_valid,
    output logic      o_b_ready,
    input  axi_err_e  i_b_err,
    input  logic      i_b_refused,
    input  logic      i_axi_quarantine,
    output logic      o_axi_abort,
    output logic      o_axi_abort_fill,

    // control and status
    // the AXI timeout belongs to the manager
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_ctrl_t  i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output mem_event_t o_event,
    output logic       o_store_busy
);

  // address pipeline
  // both records are shared by the two AGU stages, this side reads part of them
  /* verilator lint_off UNUSEDSIGNAL */
  agu_beat_t              beat;
  agu_check_t             check;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   take;
  logic                   accept;
  logic                   fire;
  logic                   stop;
  logic                   agu_idle;

  // watchdog abort, declared here because every unit below takes part
  logic                   abort_go;
  logic                   abort_early;
  logic                   aborting;
  logic       [TAG_W-1:0] abort_tag;
  logic                   abort_in_iq;
  logic                   abort_store;
  logic       [ VL_W-1:0] abort_vstart;
  logic                   agu_kill;
  logic                   abort_close;
  logic                   abort_cut;
  logic                   abort_busy;
  logic                   stu_abort_valid;
  logic       [ VL_W-1:0] stu_abort_elem;
  logic       [      2:0] stu_abort_field;

  // queue entries, the head and its completion
  lsu_iq_t    [IQ_DEPTH-1:0] iq_entries;
  logic       [IQ_DEPTH-1:0] iq_entry_valid;
  logic       [IQ_DEPTH-1:0] iq_fof;
  lsu_iq_t                head;
  logic                   head_valid;
  logic                   head_complete;
  logic                   head_reads;
  logic                   cut_ready;
  logic                   axi_fault;
  logic       [ IQ_IDX_W-1:0] taken_iq_r;
  logic       [        2:0] taken_field_r;
  lsu_iq_t                head_report;
  mem_fault_t             head_fault;
  logic                   check_valid;
  logic       [TAG_W-1:0] check_tag;

  aly_agu #(
      .TCM_BASE(TCM_BASE)
  ) u_agu (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_op_valid    (i_op_valid),
      .i_op          (i_op),
      .o_op_ready    (o_op_ready),
      .i_rd_data     (i_rd_data),
      .i_pmp_cfg     (i_pmp_cfg),
      .i_pmp_addr    (i_pmp_addr),
      .i_priv        (i_priv),
      .o_beat        (beat),
      .o_check       (check),
      .o_take        (take),
      .i_accept      (accept),
      .i_kill        (agu_kill),
      .i_kill_tag    (abort_tag),
      .i_oldest_valid(i_oldest_valid),
      .i_oldest_tag  (i_oldest_tag),
      .o_idle        (agu_idle)
  );

  // instruction queue, program order
  mem_fault_t [  IQ_DEPTH-1:0] iq_fault;
  logic       [  IQ_IDX_W-1:0] iq_head;
  logic       [  IQ_IDX_W-1:0] iq_tail;
  logic       [  IQ_IDX_W-1:0] beat_iq;
  logic                        iq_alloc;
  logic                        iq_full;
  logic                        iq_empty;
  logic                        iq_store_busy;
  logic       [  IQ_DEPTH-1:0] fault_valid;
  logic       [    VL_W-1:0]   alloc_vstart;
  logic       [  WINDOW-1:0]   tag_ordered;

  // hold buffer handles
  logic                        hold_fit;
  logic       [HOLD_IDX_W-1:0] hold_tail;
  logic       [HOLD_IDX_W-1:0] beat_hold;
  logic       [HOLD_IDX_W-1:0] cur_hold;
  logic                        hold_alloc;
  logic                        hold_done;
  logic       [  IQ_IDX_W-1:0] hold_done_iq;

  // slots leaving stage 3
  bank_push_t [ AGU_SLOTS-1:0] slot_push;
  mem_meta_t  [ AGU_SLOTS-1:0] slot_meta;
  logic       [ AGU_SLOTS-1:0] go;
  logic       [           2:0] go_count;
  logic       [           2:0] axi_count;
  logic       [ AGU_SLOTS-1:0] ld_tcm;
  bank_push_t [ AGU_SLOTS-1:0] ld_push;

  // a segment load word counts on the hold entry of field 0 of its chunk and feeds the entries of
  // the fields it holds. It is turned so that each entry finds its field in a fixed slot, and an
  // AXI read covers the aligned container of its bytes
  logic                                 seg_load;
  logic       [HOLD_IDX_W-1:0]          seg_hold;
  logic       [ AGU_SLOTS-1:0][    5:0] seg_turn;
  logic       [ AGU_SLOTS-1:0][    2:0] seg_size;

  assign seg_load = beat.seg_word && !beat.store;
  assign seg_hold = beat_hold - beat.field;

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      logic [2:0] lo;
      logic [2:0] hi;
      lo          = beat.slot[k].addr[2:0];
      hi          = beat.slot[k].addr_end[2:0];
      seg_turn[k] = {3'd0, lo - 3'((seg_hold + beat.slot[k].field) << beat.eew)};
      seg_size[k] = 3'd3;
      if (lo[2] == hi[2]) seg_size[k] = 3'd2;
      if (lo[2:1] == hi[2:1]) seg_size[k] = 3'd1;
      if (lo == hi) seg_size[k] = 3'd0;
    end
  end

  always_comb begin
    go        = check.go_tcm | check.go_axi;
    go_count  = '0;
    axi_count = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      go_count                = go_count + 3'(go[k]);
      axi_count               = axi_count + 3'(check.go_axi[k]);
      slot_meta[k].iq         = beat_iq;
      slot_meta[k].hold       = seg_load ? seg_hold : beat_hold;
      slot_meta[k].shift      = seg_load ? seg_turn[k] : beat.slot[k].shift;
      slot_meta[k].first      = beat.slot[k].first;
      slot_meta[k].final_byte = beat.slot[k].final_byte;
      slot_meta[k].partial    = beat.slot[k].wstrb != 8'hff;
      slot_meta[k].word       = beat.unit || (beat.seg_word && beat.store && !check.go_axi[k]);
      slot_meta[k].seg        = beat.seg_word;
      slot_meta[k].joined     = '0;
      slot_meta[k].size       = seg_load || (beat.unit && !beat.store) ? seg_size[k] : {1'b0, beat.eew};
      slot_meta[k].field_last = beat.slot[k].field_last;
      slot_meta[k].elem       = beat.slot[k].elem;
      slot_meta[k].field      = beat.slot[k].field;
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

  // resources for the beat in stage 3
  logic                           ld_ok;
  logic [          AGU_SLOTS-1:0] overlap_slot;
  logic                           overlap;
  logic [$clog2(ALQ_DEPTH+1)-1:0] alq_free;
  logic [           IQ_DEPTH-1:0] alq_refused;
  logic [$clog2(SDQ_DEPTH+1)-1:0] sdq_free;

  always_comb begin
    overlap = 1'b0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      overlap = overlap || (overlap_slot[k] && ld_push[k].valid);
    end
  end

  always_comb begin
    accept = !iq_alloc || !iq_full;
    if (beat.store) begin
      accept = accept && ($clog2(SDQ_DEPTH + 1))'(go_count) <= sdq_free;
    end else begin
      accept = accept && (!beat.beat_first || hold_fit) && ld_ok && !overlap &&
          ($clog2(ALQ_DEPTH + 1))'(axi_count) <= alq_free;
      // A load with a read refused in quarantine queues no more reads, because each would have to
      // be dropped before its cut reports. One that trims or walks by segment groups goes on.
      if (axi_count != '0 && alq_refused[beat_iq] && !iq_fof[beat_iq] && !beat.seg_word &&
          beat.seg_span == '0) begin
        accept = 1'b0;
      end
    end
  end

  assign fire       = take && accept;
  // a segment load whose walk faults ends at its last field op, which still takes its entry
  assign stop       = (check.fault && !seg_load) || beat.seg_stop;
  assign hold_alloc = fire && !beat.store && beat.beat_first;

  // loads
  logic       [IQ_DEPTH-1:0]                iq_ordered;
  bank_push_t [AGU_SLOTS-1:0]               st_push;
  logic                                     st_maybe;
  logic                                     st_seal;
  logic       [TCM_BANKS-1:0][  BQ_IDX_W:0] bank_free;
  logic       [RSP_PORTS-1:0]               load_rsp;
  logic       [RSP_PORTS-1:0]               load_fault;
  mem_fault_t [RSP_PORTS-1:0]               load_fault_info;
  logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] load_fault_iq;
  store_rsp_t [TCM_BANKS-1:0]               store_rsp;

  // an AXI run ends at any accepted beat without an AXI load word or whose last word is in TCM
  logic run_break;

  always_comb begin
    run_break = beat.store || check.go_axi == '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      if (go[k]) run_break = beat.store || check.go_tcm[k];
    end
  end

  // the cut reaches the load unit from registers, off the abort's path to the units
  logic                cut_r;
  logic [IQ_IDX_W-1:0] cut_iq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cut_r    <= 1'b0;
      cut_iq_r <= '0;
    end else begin
      cut_r    <= abort_go && abort_cut;
      cut_iq_r <= iq_head;
    end
  end

  aly_ldu u_ldu (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_ld_push        (ld_push),
      .i_ld_fire        (fire),
      .o_ld_ok          (ld_ok),
      .i_st_push        (st_push),
      .i_st_maybe       (st_maybe),
      .i_st_seal        (st_seal),
      .i_iq_ordered     (iq_ordered),
      .o_bank_free      (bank_free),
      .i_hold_alloc     (hold_alloc),
      .i_hold_tag       (beat.tag),
      .i_hold_dst       (beat.dst),
      .i_hold_eew       (beat.eew),
      .i_hold_en        (beat.wr_en),
      .i_hold_bit0_elem (beat.bit0_elem),
      .i_hold_op_elem   (beat.op_elem),
      .i_hold_field     (beat.field),
      .i_hold_span      (beat.seg_span),
      .i_hold_iq        (beat_iq),
      .o_hold_fit       (hold_fit),
      .o_hold_tail      (hold_tail),
      .i_hold_add       (fire && !beat.store),
      .i_hold_add_idx   (seg_load ? seg_hold : beat_hold),
      .i_hold_add_count (go_count),
      .i_hold_close     (fire && !beat.store && !seg_load && (beat.beat_last || stop)),
      .i_hold_close_idx (beat_hold),
      .i_hold_close_last(beat.op_last || stop),
      .i_hold_seal      (fire && beat.seg_close),
      .i_hold_seal_idx  (beat_hold - beat.field),
      .o_hold_done      (hold_done),
      .o_hold_done_iq   (hold_done_iq),
      .i_abort          (abort_go && !abort_cut),
      .i_aborting       (aborting),
      .i_abort_iq       (iq_head),
      .i_abort_close    (abort_close),
      .i_abort_hold     (cur_hold),
      .i_cut            (cut_r),
      .i_cut_iq         (cut_iq_r),
      .o_abort_busy     (abort_busy),
      .i_alq_push       (fire && !beat.store ? check.go_axi : '0),
      .i_alq_tag        (beat.tag),
      .i_alq_meta       (slot_meta),
      .i_alq_end        (fire && (run_break || (beat.beat_last && beat.op_last) || check.fault)),
      .o_alq_free       (alq_free),
      .o_alq_refused    (alq_refused),
      .o_ar_valid       (o_ar_valid),
      .i_ar_ready       (i_ar_ready),
      .o_ar             (o_ar),
      .i_ar_refused     (i_ar_refused),
      .i_done_valid     (head_complete),
      .i_done_iq        (iq_head),
      .i_r_valid        (i_r_valid),
      .o_r_ready        (o_r_ready),
      .i_r              (i_r),
      .i_mem_clear      (i_mem_clear),
      .i_iq_fault       (iq_fault),
      .i_iq_fof         (iq_fof),
      .o_load_rsp       (load_rsp),
      .o_load_fault     (load_fault),
      .o_load_fault_info(load_fault_info),
      .o_load_fault_iq  (load_fault_iq),
      .o_store_rsp      (store_rsp),
      .o_wr             (o_wr),
      .i_wr_gnt         (i_wr_gnt),
      .o_wr_pair        (o_wr_pair),
      .i_wr_pair_gnt    (i_wr_pair_gnt),
      .o_tcm_req        (o_tcm_req),
      .i_tcm_ready      (i_tcm_ready),
      .i_tcm_rsp        (i_tcm_rsp)
  );

  // stores
  logic       [ IQ_DEPTH-1:0][   CNT_W-1:0] finished;
  logic       [RSP_PORTS-1:0]               store_fault;
  mem_fault_t [RSP_PORTS-1:0]               store_fault_info;
  logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] store_fault_iq;
  logic                                     unsure;
  logic       [ IQ_IDX_W-1:0]               unsure_iq;
  logic       [          7:0]               unsure_count;
  logic                                     stu_idle;

  aly_stu u_stu (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_push            (fire && beat.store ? go : '0),
      .i_push_end        (fire && beat.store && ((beat.beat_last && beat.op_last) || stop)),
      .i_push_tag        (beat.tag),
      .i_push_axi        (check.go_axi),
      .i_push_req        (slot_push),
      .o_free            (sdq_free),
      .i_probe           (ld_push),
      .o_overlap         (overlap_slot),
      .i_mem_clear       (i_mem_clear),
      .i_store_chain     (i_store_chain),
      .i_iq_fault        (iq_fault),
      .i_bank_free       (bank_free),
      .o_st_push         (st_push),
      .o_st_maybe        (st_maybe),
      .o_st_seal         (st_seal),
      .i_store_rsp       (store_rsp),
      .i_abort           (abort_go),
      .i_aborting        (aborting),
      .i_abort_iq        (iq_head),
      .o_abort_elem_valid(stu_abort_valid),
      .o_abort_elem      (stu_abort_elem),
      .o_abort_field     (stu_abort_field),
      .i_posted          (i_ctrl.posted_writes),
      .i_quarantine      (i_axi_quarantine),
      .i_aw_refused      (i_aw_refused),
      .o_aw_valid        (o_aw_valid),
      .i_aw_ready        (i_aw_ready),
      .o_aw              (o_aw),
      .o_w_valid         (o_w_valid),
      .i_w_ready         (i_w_ready),
      .o_w               (o_w),
      .i_b_valid         (i_b_valid),
      .o_b_ready         (o_b_ready),
      .i_b_err           (i_b_err),
      .i_b_refused       (i_b_refused),
      .o_finished        (finished),
      .o_fault           (store_fault),
      .o_fault_info      (store_fault_info),
      .o_fault_iq        (store_fault_iq),
      .o_unsure          (unsure),
      .o_unsure_iq       (unsure_iq),
      .o_unsure_count    (unsure_count),
      .o_idle            (stu_idle)
  );

  // watchdog
  aly_lsu_wdog u_wdog (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_new_valid    (i_op_valid && o_op_ready && i_op.first),
      .i_new_tag      (i_op.tag),
      .i_new_store    (i_op.unit == U_ST),
      .i_new_ordered  (i_op.unit == U_ST && i_op.mem_mode == MM_IDX_ORD),
      .i_new_vstart   (i_op.vstart),
      .i_oldest_valid (i_oldest_valid),
      .i_oldest_tag   (i_oldest_tag),
      .i_budget       (i_ctrl.wdog_budget),
      .i_head_valid   (head_valid),
      .i_head_tag     (head.tag),
      .i_head_store   (head.store),
      .i_head_agu_done(head.agu_done),
      .i_head_aborted (head.aborted),
      .i_head_complete(head_complete),
      .i_check_valid  (check_valid),
      .i_check_tag    (check_tag),
      .i_cut_ready    (cut_ready),
      .i_alloc_tag    (beat.tag),
      .o_alloc_vstart (alloc_vstart),
      .o_ordered      (tag_ordered),
      .o_abort_go     (abort_go),
      .o_abort_early  (abort_early),
      .o_aborting     (aborting),
      .o_abort_tag    (abort_tag),
      .o_abort_in_iq  (abort_in_iq),
      .o_abort_store  (abort_store),
      .o_abort_vstart (abort_vstart),
      .o_agu_kill     (agu_kill),
      .o_abort_close  (abort_close),
      .o_abort_cut    (abort_cut)
  );

  // instruction queue
  aly_lsu_iq u_iq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_beat         (beat),
      .i_fire         (fire),
      .i_stop         (stop),
      .i_go_axi       (check.go_axi),
      .i_go_count     (go_count),
      .i_alloc_vstart (alloc_vstart),
      .o_alloc        (iq_alloc),
      .o_full         (iq_full),
      .o_beat_iq      (beat_iq),
      .o_beat_hold    (beat_hold),
      .o_tail         (iq_tail),
      .o_empty        (iq_empty),
      .i_hold_alloc   (hold_alloc),
      .i_hold_tail    (hold_tail),
      .i_hold_done    (hold_done),
      .i_hold_done_iq (hold_done_iq),
      .o_cur_hold     (cur_hold),
      .i_finished     (finished),
      .i_unsure       (unsure),
      .i_unsure_iq    (unsure_iq),
      .i_unsure_count (unsure_count),
      .i_rsp_valid    (load_rsp),
      .i_rsp_err      (load_fault),
      .i_rsp_iq       (load_fault_iq),
      .i_fault_valid  (fault_valid),
      .i_abort_go     (abort_go),
      .i_abort_in_iq  (abort_in_iq),
      .i_abort_tag    (abort_tag),
      .i_abort_store  (abort_store),
      .i_abort_vstart (abort_vstart),
      .i_abort_busy   (abort_busy),
      .i_ordered      (tag_ordered),
      .o_ordered      (iq_ordered),
      .o_entries      (iq_entries),
      .o_entry_valid  (iq_entry_valid),
      .o_head         (head),
      .o_head_valid   (head_valid),
      .o_head_idx     (iq_head),
      .o_head_complete(head_complete),
      .o_head_reads   (head_reads),
      .o_store_busy   (iq_store_busy),
      .o_chainable    (o_store_chainable),
      .o_check_valid  (check_valid),
      .o_check_tag    (check_tag)
  );

  // first fault of every instruction
  aly_lsu_fault u_fault (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_load_fault      (load_fault),
      .i_load_fault_info (load_fault_info),
      .i_load_fault_iq   (load_fault_iq),
      .i_store_fault     (store_fault),
      .i_store_fault_info(store_fault_info),
      .i_store_fault_iq  (store_fault_iq),
      .i_beat            (beat),
      .i_check           (check),
      .i_take            (take),
      .i_alloc           (iq_alloc),
      .i_full            (iq_full),
      .i_beat_iq         (beat_iq),
      .i_tail            (iq_tail),
      .i_abort_go        (abort_early && !abort_cut),
      .i_abort_in_iq     (abort_in_iq),
      .i_abort_tag       (abort_tag),
      .i_abort_store     (abort_store),
      .i_abort_vstart    (abort_vstart),
      .i_entries         (iq_entries),
      .i_entry_valid     (iq_entry_valid),
      .i_head_idx        (iq_head),
      .i_stu_abort_valid (stu_abort_valid),
      .i_stu_abort_elem  (stu_abort_elem),
      .i_stu_abort_field (stu_abort_field),
      .o_fault           (iq_fault)
  );

  assign head_fault = iq_fault[iq_head];

  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      iq_fof[i] = iq_entries[i].fof;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      fault_valid[i] = iq_fault[i].valid;
    end
  end

  // A response fault ends its instruction through the abort once everything before it has an
  // outcome. AXI responses return in issue order, so an AXI fault has every earlier AXI element
  // answered and the later ones can be abandoned. An access refused in quarantine is answered in
  // the same order and ends its instruction the same way. A double-bit error of a load that went to AXI
  // waits for its reads, and a store waits until its store data queue holds no earlier element.
  // A check fault has stopped the walk already. A fault-only-first load that trims is left to
  // drain, because no flush follows it.
  assign axi_fault = head_fault.src == FSRC_SLVERR || head_fault.src == FSRC_DECERR ||
      head_fault.src == FSRC_TIMEOUT || head_fault.src == FSRC_QUARANTINE;
  assign cut_ready = head_valid && head_fault.valid && !head.aborted &&
      (axi_fault || (head_fault.src == FSRC_ECC && (head.store || !head.axi))) &&
      (!head.fof || head_fault.elem == '0) &&
      ({head_fault.elem, head_fault.field} < {head.cursor, head.cursor_field} ||
       (fire && beat.seg_close && beat_iq == iq_head) ||
       (head_fault.elem == head.cursor && !head.agu_done && taken_iq_r == iq_head &&
        {1'b0, head_fault.field} <= {1'b0, taken_field_r} + 4'd1)) &&
      (head.store ? !stu_abort_valid ||
       {head_fault.elem, head_fault.field} < {stu_abort_elem, stu_abort_field} :
       !head.agu_done || head_reads);

  // A segment load needs the hold entries of the fields below its fault. Those of a group before
  // the cursor are all taken, the group's close takes the last of them a cycle ahead of the
  // cursor, and in the group at the cursor the field ops up to the last one taken have theirs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      taken_iq_r    <= '0;
      taken_field_r <= '0;
    end else if (hold_alloc) begin
      taken_iq_r    <= beat_iq;
      taken_field_r <= beat.field;
    end
  end

  // The head's fault counts as detected once every element before it has its answer, which is
  // what the cut waits for. A load's AXI fault is taken at its record, because AXI answers in
  // order and a masked segment walk can hold the cut past that moment. A double-bit error of a
  // load with AXI elements is never cut and is taken at its record as well. Both can be early.
  // A check fault or an abort waits until no read is out or the store has drained. The report
  // latency counts from here.
  logic                   found;
  logic                   found_r;
  logic       [TAG_W-1:0] found_tag_r;
  fault_src_e             found_src_r;
  logic                   found_store_r;

  assign found = head_valid && head_fault.valid &&
      (cut_ready || (!head.store && (axi_fault || (head.axi && head_fault.src == FSRC_ECC))) ||
       (!head.store && head.agu_done && !head_reads) || head_complete);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      found_r <= 1'b0;
    end else begin
      found_r <= found;
    end
  end

  always_ff @(posedge i_clk) begin
    found_tag_r   <= head.tag;
    found_src_r   <= head_fault.src;
    found_store_r <= head.store;
  end

  assign o_fault_found       = found_r;
  assign o_fault_found_tag   = found_tag_r;
  assign o_fault_found_src   = found_src_r;
  assign o_fault_found_store = found_store_r;

  // a cut reports its own fault, not a watchdog abort
  always_comb begin
    head_report         = head;
    head_report.aborted = head.aborted && !abort_cut;
  end

  // done, checked and events
  aly_lsu_report u_report (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_head_complete(head_complete),
      .i_head         (head_report),
      .i_head_fault   (head_fault),
      .i_check_valid  (check_valid),
      .i_check_tag    (check_tag),
      .i_tcm_rsp      (i_tcm_rsp),
      .o_done         (o_done),
      .o_checked_valid(o_checked_valid),
      .o_checked_tag  (o_checked_tag),
      .o_event        (o_event)
  );

  // stores not yet performed keep the drained flag low
  assign o_store_busy = !stu_idle || iq_store_busy;

  // Every transaction still open belongs to the aborted instruction or to a flushed one. Only a
  // watchdog abort or a timeout pads the owed beats; after an error the target still takes them.
  assign o_axi_abort      = abort_go && (!abort_cut || head.axi);
  assign o_axi_abort_fill = !abort_cut || head_fault.src == FSRC_TIMEOUT;

  idle_when_empty_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    iq_empty && agu_idle |-> !o_wr.valid);
  abort_is_oldest_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    abort_go && !abort_in_iq |-> iq_empty);
  abort_stops_agu_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    aborting && take |-> beat.tag != abort_tag);
  fire_needs_take_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) fire |-> take);
  store_space_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fire && beat.store |-> ($clog2(SDQ_DEPTH + 1))'(go_count) <= sdq_free);

endmodule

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
    input  logic               i_oldest_valid,
    input  logic  [ TAG_W-1:0] i_oldest_tag,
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
    input  logic      i_b_refused,
    output logic      o_axi_abort,

    // control and status
    // the AXI timeout belongs to the manager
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
    logic             segment;
    logic             agu_done;
    logic             load_done;
    logic             aborted;
    logic [CNT_W-1:0] outstanding;
    logic [VL_W-1:0]  vstart;
    logic [VL_W-1:0]  cursor;       // one past the highest element sent to memory
    logic [2:0]       cursor_field;
    logic [VL_W:0]    unsure;       // elements of abandoned AXI writes
    logic             axi;          // an element went to the AXI manager
  } iq_t;

  // one candidate per bank, two AXI reads, two AXI writes and the abort
  localparam int unsigned CANDS = TCM_BANKS + 5;
  localparam int unsigned TREE = 1 << $clog2(CANDS);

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
  logic                   abort_r;
  logic       [TAG_W-1:0] abort_tag_r;
  logic                   abort_go;
  logic                   aborting_r;
  logic                   aborting;
  logic                   agu_kill;
  logic                   abort_in_iq;
  logic                   abort_close;
  logic                   stu_abort_valid;
  logic       [ VL_W-1:0] stu_abort_elem;
  logic       [      2:0] stu_abort_field;

  // queue head and its completion
  iq_t                    head;
  // the field only orders faults inside one segment, it is not reported
  /* verilator lint_off UNUSEDSIGNAL */
  mem_fault_t             head_fault;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   head_complete;
  logic                   head_fault_real;
  logic                   head_wdog;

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
      .i_kill    (agu_kill),
      .i_kill_tag(abort_tag_r),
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
      slot_meta[k].word       = beat.unit || beat.seg_word;
      slot_meta[k].seg        = beat.seg_word;
      slot_meta[k].joined     = '0;
      slot_meta[k].size       = {1'b0, beat.eew};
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
  logic       [IQ_DEPTH-1:0]                iq_ordered;
  bank_push_t [AGU_SLOTS-1:0]               st_push;
  logic                                     st_maybe;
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
      .i_st_maybe       (st_maybe),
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
      .i_hold_chunk_end (beat.chunk_end || beat.op_last),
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
      .i_abort          (abort_go),
      .i_aborting       (aborting),
      .i_abort_iq       (iq_head_r[IQ_IDX_W-1:0]),
      .i_abort_close    (abort_close),
      .i_abort_hold     (cur_hold_r),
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
  logic       [ IQ_DEPTH-1:0][   CNT_W-1:0] finished_r;
  logic       [RSP_PORTS-1:0]               store_fault;
  mem_fault_t [RSP_PORTS-1:0]               store_fault_info;
  logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] store_fault_iq;
  logic                                     unsure;
  logic       [ IQ_IDX_W-1:0]               unsure_iq;
  logic       [          5:0]               unsure_count;
  logic                                     stu_idle;

  aly_stu u_stu (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_push            (fire && beat.store ? go : '0),
      .i_push_tag        (beat.tag),
      .i_push_axi        (check.go_axi),
      .i_push_req        (slot_push),
      .o_free            (sdq_free),
      .i_probe           (ld_push),
      .o_overlap         (overlap),
      .i_mem_clear       (i_mem_clear),
      .i_iq_fault        (iq_fault_r),
      .i_bank_free       (bank_free),
      .o_st_push         (st_push),
      .o_st_maybe        (st_maybe),
      .i_store_rsp       (store_rsp),
      .i_abort           (abort_go),
      .i_aborting        (aborting),
      .i_abort_iq        (iq_head_r[IQ_IDX_W-1:0]),
      .o_abort_elem_valid(stu_abort_valid),
      .o_abort_elem      (stu_abort_elem),
      .o_abort_field     (stu_abort_field),
      .i_posted          (i_ctrl.posted_writes),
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

  // performed and dropped stores count a cycle late, after their faults are recorded, which keeps
  // the store release logic off the queue update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      finished_r <= '0;
    end else begin
      finished_r <= finished;
    end
  end

  // watchdog: the oldest window entry, while it is an unchecked memory instruction of ours
  logic [WINDOW-1:0]           mine_r;
  logic [WINDOW-1:0]           mine_store_r;
  logic [WINDOW-1:0]           mine_ordered_r;
  logic [WINDOW-1:0][VL_W-1:0] mine_vstart_r;
  logic                        watching;
  logic                        wd_valid_r;
  logic [ TAG_W-1:0]           wd_tag_r;
  logic [      31:0]           wd_count_r;
  logic                        wd_fired_r;

  assign watching = i_oldest_valid && mine_r[i_oldest_tag];

  always_ff @(posedge i_clk) begin
    if (i_op_valid && o_op_ready && i_op.first) begin
      mine_store_r[i_op.tag]  <= i_op.unit == U_ST;
      mine_ordered_r[i_op.tag] <= i_op.unit == U_ST && i_op.mem_mode == MM_IDX_ORD;
      mine_vstart_r[i_op.tag] <= i_op.vstart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mine_r      <= '0;
      wd_valid_r  <= 1'b0;
      wd_tag_r    <= '0;
      wd_count_r  <= '0;
      wd_fired_r  <= 1'b0;
      abort_r     <= 1'b0;
      abort_tag_r <= '0;
    end else begin
      if (head_complete) mine_r[head.tag] <= 1'b0;
      if (i_op_valid && o_op_ready && i_op.first) mine_r[i_op.tag] <= 1'b1;
      abort_r <= 1'b0;
      if (!watching) begin
        wd_valid_r <= 1'b0;
      end else if (!wd_valid_r || wd_tag_r != i_oldest_tag) begin
        wd_valid_r <= 1'b1;
        wd_tag_r   <= i_oldest_tag;
        wd_count_r <= 32'd1;
        wd_fired_r <= 1'b0;
      end else begin
        if (wd_count_r != '1) wd_count_r <= wd_count_r + 32'd1;
        if (!wd_fired_r && wd_count_r >= i_ctrl.wdog_budget) begin
          abort_r     <= 1'b1;
          abort_tag_r <= wd_tag_r;
          wd_fired_r  <= 1'b1;
        end
      end
    end
  end

  // the aborted instruction is the oldest, so it is the queue head once allocated
  assign abort_in_iq = iq_valid_r[iq_head_r[IQ_IDX_W-1:0]] && head.tag == abort_tag_r;
  assign abort_go    = abort_r && mine_r[abort_tag_r] && !i_flush &&
      !(head_complete && head.tag == abort_tag_r);
  assign aborting = aborting_r || abort_go;
  assign agu_kill = abort_go && !(abort_in_iq && head.agu_done);
  assign abort_close = abort_go && abort_in_iq && !head.store && !head.agu_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      aborting_r <= 1'b0;
    end else if (abort_go) begin
      aborting_r <= 1'b1;
    end else if (head_complete && head.aborted) begin
      aborting_r <= 1'b0;
    end
  end

  // the fault an abort records: the first element not sent, or the first store element held back
  mem_fault_t abort_fault;

  always_comb begin
    logic [VL_W-1:0] elem;
    logic [     2:0] field;
    elem  = head.cursor;
    field = head.cursor_field;
    if (head.store && stu_abort_valid &&
        (head.agu_done || {stu_abort_elem, stu_abort_field} < {elem, field})) begin
      elem  = stu_abort_elem;
      field = stu_abort_field;
    end
    abort_fault = '0;
    abort_fault.valid = abort_go && abort_in_iq &&
        (!head.agu_done || (head.store && stu_abort_valid));
    abort_fault.cause = head.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    abort_fault.src = FSRC_WATCHDOG;
    // segment loads are sent field by field, so only vstart is safe
    abort_fault.elem  = head.segment ? head.vstart : elem;
    abort_fault.field = head.segment ? 3'd0 : field;
  end

  // element after the last one a beat sends, a segment cut between beats ends at a field
  logic            beat_any;
  logic [VL_W-1:0] beat_end;
  logic [     2:0] beat_end_field;

  always_comb begin
    beat_any = 1'b0;
    beat_end = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      logic [3:0] bytes;
      bytes = {1'b0, beat.slot[k].addr_end[2:0]} - {1'b0, beat.slot[k].addr[2:0]} + 4'd1;
      if (beat.slot[k].valid) begin
        beat_any = 1'b1;
        beat_end = beat.slot[k].elem + (beat.unit ? VL_W'(bytes >> beat.eew) : VL_W'(1'b1));
      end
    end
    beat_end_field = '0;
    if (beat.seg_more) begin
      beat_end       = beat.slot[0].elem;
      beat_end_field = beat.next_field;
    end
  end

  // first fault of each instruction in element order, a tree per queue entry
  // padded to the tree size, so the winner's index never leaves the array
  logic       [    TREE-1:0]               cand_valid;
  logic       [    TREE-1:0][IQ_IDX_W-1:0] cand_iq;
  mem_fault_t [    TREE-1:0]               cand;
  mem_fault_t [IQ_DEPTH-1:0]               fault_nxt;
  mem_fault_t                              agu_fault;
  logic                                    agu_record;
  logic                                    agu_alloc;

  function automatic mem_fault_t earlier(mem_fault_t a, mem_fault_t b);
    if (!b.valid) return a;
    if (!a.valid) return b;
    return ({b.elem, b.field} < {a.elem, a.field}) ? b : a;
  endfunction

  // the beat's own fault is kept from the cycle it is offered, it never moves below that element
  assign agu_record = take && check.fault && (!iq_alloc || !iq_full);
  assign agu_alloc  = take && iq_alloc && !iq_full;

  always_comb begin
    cand_valid = '0;
    cand_iq    = '0;
    cand       = '0;
    // a bank answers a read or a write in a cycle, never both
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      cand_valid[b] = load_fault[b] || store_fault[b];
      cand_iq[b]    = load_fault[b] ? load_fault_iq[b] : store_fault_iq[b];
      cand[b]       = load_fault[b] ? load_fault_info[b] : store_fault_info[b];
    end
    for (int unsigned p = 0; p < 2; p++) begin
      cand_valid[TCM_BANKS+p]   = load_fault[TCM_BANKS+p];
      cand_iq[TCM_BANKS+p]      = load_fault_iq[TCM_BANKS+p];
      cand[TCM_BANKS+p]         = load_fault_info[TCM_BANKS+p];
      cand_valid[TCM_BANKS+2+p] = store_fault[TCM_BANKS+p];
      cand_iq[TCM_BANKS+2+p]    = store_fault_iq[TCM_BANKS+p];
      cand[TCM_BANKS+2+p]       = store_fault_info[TCM_BANKS+p];
    end
    cand_valid[CANDS-1] = abort_fault.valid;
    cand_iq[CANDS-1]    = iq_head_r[IQ_IDX_W-1:0];
    cand[CANDS-1]       = abort_fault;
  end

  // the tree compares elements only, the winning record is selected once at its end
  localparam int unsigned CAND_W = $clog2(TREE);

  mem_fault_t [IQ_DEPTH-1:0]                other_fault;
  logic       [IQ_DEPTH-1:0][AGU_SLOTS-1:0] slot_first;

  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      logic       [TREE-1:0]             valid;
      logic       [TREE-1:0][  VL_W+2:0] elem;
      logic       [TREE-1:0][CAND_W-1:0] pick;
      mem_fault_t                        best;
      mem_fault_t                        base;
      valid = '0;
      elem  = '0;
      pick  = '0;
      for (int unsigned c = 0; c < CANDS; c++) begin
        valid[c] = cand_valid[c] && cand_iq[c] == IQ_IDX_W'(i);
        elem[c]  = {cand[c].elem, cand[c].field};
        pick[c]  = CAND_W'(c);
      end
      for (int unsigned width = TREE / 2; width >= 1; width = width / 2) begin
        for (int unsigned c = 0; c < width; c++) begin
          if (!valid[2*c] || (valid[2*c+1] && elem[2*c+1] < elem[2*c])) begin
            valid[c] = valid[2*c+1];
            elem[c]  = elem[2*c+1];
            pick[c]  = pick[2*c+1];
          end else begin
            valid[c] = valid[2*c];
            elem[c]  = elem[2*c];
            pick[c]  = pick[2*c];
          end
        end
      end
      best       = cand[pick[0]];
      best.valid = valid[0];
      base       = iq_fault_r[i];
      if (agu_alloc && iq_tail_r[IQ_IDX_W-1:0] == IQ_IDX_W'(i)) base = '0;
      other_fault[i] = earlier(base, best);
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        slot_first[i][k] = !other_fault[i].valid ||
            {beat.slot[k].elem, beat.slot[k].field} < {other_fault[i].elem, other_fault[i].field};
      end
    end
  end

  always_comb begin
    agu_fault       = '0;
    agu_fault.valid = 1'b1;
    agu_fault.cause = check.cause;
    agu_fault.src   = check.src;
    agu_fault.elem  = beat.slot[check.fault_slot].elem;
    agu_fault.field = check.field;
    agu_fault.tval  = check.tval;
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      fault_nxt[i] = other_fault[i];
      if (agu_record && beat_iq == IQ_IDX_W'(i) && slot_first[i][check.fault_slot]) begin
        fault_nxt[i] = agu_fault;
      end
      // an abort before the first element allocates its entry with the fault at vstart
      if (abort_go && !abort_in_iq && iq_tail_r[IQ_IDX_W-1:0] == IQ_IDX_W'(i)) begin
        fault_nxt[i]       = '0;
        fault_nxt[i].valid = 1'b1;
        fault_nxt[i].cause = mine_store_r[abort_tag_r] ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        fault_nxt[i].src   = FSRC_WATCHDOG;
        fault_nxt[i].elem  = mine_vstart_r[abort_tag_r];
      end
    end
  end

  // ordered scatters keep element order across the bank queues
  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      iq_ordered[i] = mine_ordered_r[iq_r[i].tag];
    end
  end

  // completion in program order
  assign head = iq_r[iq_head_r[IQ_IDX_W-1:0]];
  assign head_fault = iq_fault_r[iq_head_r[IQ_IDX_W-1:0]];
  assign head_complete   = iq_valid_r[iq_head_r[IQ_IDX_W-1:0]] && head.agu_done &&
      (head.store ? head.outstanding == '0 : head.load_done);
  // an aborted fault-only-first load faults, it does not trim
  assign head_fault_real = head_fault.valid && !(head.fof && head_fault.elem != '0 && !head.aborted);
  assign head_wdog = head.aborted && (head_fault.src == FSRC_WATCHDOG || head_fault.src == FSRC_TIMEOUT);

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      iq_t next;
      next = iq_r[i];
      if (fire && iq_alloc && iq_tail_r[IQ_IDX_W-1:0] == IQ_IDX_W'(i)) begin
        next.tag         = beat.tag;
        next.store       = beat.store;
        next.fof         = beat.fof;
        next.segment     = beat.segment;
        next.agu_done    = 1'b0;
        next.load_done   = 1'b0;
        next.aborted     = 1'b0;
        next.outstanding = '0;
        next.vstart      = mine_vstart_r[beat.tag];
        next.cursor      = mine_vstart_r[beat.tag];
        next.cursor_field = '0;
        next.unsure      = '0;
        next.axi         = 1'b0;
      end
      if (fire && beat_iq == IQ_IDX_W'(i)) begin
        if (check.go_axi != '0) next.axi = 1'b1;
        if (beat.store) next.outstanding = next.outstanding + CNT_W'(go_count);
        if ((beat.op_last && beat.beat_last) || stop) next.agu_done = 1'b1;
        if (beat_any) begin
          next.cursor       = beat_end;
          next.cursor_field = beat_end_field;
        end
      end
      if (abort_go && iq_head_r[IQ_IDX_W-1:0] == IQ_IDX_W'(i)) begin
        if (!abort_in_iq) begin
          next.tag         = abort_tag_r;
          next.store       = mine_store_r[abort_tag_r];
          next.fof         = 1'b0;
          next.segment     = 1'b0;
          next.load_done   = 1'b1;
          next.outstanding = '0;
          next.vstart      = mine_vstart_r[abort_tag_r];
          next.cursor      = mine_vstart_r[abort_tag_r];
          next.cursor_field = '0;
          next.unsure      = '0;
          next.axi         = 1'b0;
        end
        next.agu_done = 1'b1;
        next.aborted  = 1'b1;
      end
      if (hold_done && hold_done_iq == IQ_IDX_W'(i)) next.load_done = 1'b1;
      if (unsure && unsure_iq == IQ_IDX_W'(i))
        next.unsure = next.unsure + (VL_W + 1)'(unsure_count);
      next.outstanding = next.outstanding - finished_r[i];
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
      if (abort_go && !abort_in_iq) begin
        iq_tail_r                           <= iq_tail_r + (IQ_IDX_W + 1)'(1'b1);
        iq_valid_r[iq_tail_r[IQ_IDX_W-1:0]] <= 1'b1;
      end
      if (hold_alloc) cur_hold_r <= hold_tail;
      if (head_complete) begin
        iq_head_r                           <= iq_head_r + (IQ_IDX_W + 1)'(1'b1);
        iq_valid_r[iq_head_r[IQ_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // done, checked and events, registered
  logic          ecc_corrected;
  logic          ecc_uncorrected;
  logic [VL_W:0] head_written;

  always_comb begin
    ecc_corrected   = 1'b0;
    ecc_uncorrected = 1'b0;
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      ecc_corrected   = ecc_corrected || (i_tcm_rsp[b].valid && i_tcm_rsp[b].corrected);
      ecc_uncorrected = ecc_uncorrected || (i_tcm_rsp[b].valid && i_tcm_rsp[b].err);
    end
    head_written = head.unsure;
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
        o_done.valid <= 1'b1;
        o_done.tag <= head.tag;
        o_done.axi <= head.axi;
        o_done.fault <= head_fault_real;
        o_done.trim <= head_fault.valid && !head_fault_real;
        o_done.elem <= head_fault.elem;
        o_done.tval <= head_wdog ? '0 : head_fault.tval;
        o_done.cause     <= !head_fault_real ? CAUSE_NONE :
            head_wdog ? (head.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS) : head_fault.cause;
        o_done.src <= !head_fault_real ? FSRC_NONE : head_wdog ? FSRC_WATCHDOG : head_fault.src;
        o_checked_valid <= !head_fault_real;
        o_checked_tag <= head.tag;
        o_event.watchdog <= head.aborted;
        if (head_fault_real) begin
          o_event.fault <= 1'b1;
          o_event.cause   <= head_wdog ? (head.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS) :
              head_fault.cause;
          o_event.src <= head_wdog ? FSRC_WATCHDOG : head_fault.src;
          o_event.elem <= head_fault.elem;
          o_event.addr <= head_wdog ? '0 : head_fault.tval;
          o_event.written <= head_written;
          o_event.slverr <= {1'b0, head_fault.src == FSRC_SLVERR};
          o_event.decerr <= {1'b0, head_fault.src == FSRC_DECERR};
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

  // every transaction still open belongs to the aborted instruction or to a flushed one
  assign o_axi_abort = abort_go;

  iq_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fire && iq_alloc |-> !iq_full);
  iq_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    fire && !iq_alloc |-> iq_valid_r[cur_iq_r] && iq_r[cur_iq_r].tag == beat.tag);
  outstanding_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    iq_valid_r[iq_head_r[IQ_IDX_W-1:0]] |-> head.outstanding >= finished_r[iq_head_r[IQ_IDX_W-1:0]]);
  idle_when_empty_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    iq_head_r == iq_tail_r && agu_idle |-> !o_wr.valid);
  checked_only_done_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_checked_valid |-> o_done.valid);
  abort_is_oldest_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    abort_go && !abort_in_iq |-> iq_head_r == iq_tail_r);
  abort_stops_agu_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    aborting && take |-> beat.tag != abort_tag_r);
  abort_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) abort_go |-> !aborting_r);

endmodule

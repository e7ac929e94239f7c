module aly_ldu
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // bank queue pushes
    input  bank_push_t [AGU_SLOTS-1:0]             i_ld_push,
    input  logic                                   i_ld_fire,
    output logic                                   o_ld_ok,
    input  bank_push_t [AGU_SLOTS-1:0]             i_st_push,
    input  logic                                   i_st_maybe,
    input  logic                                   i_st_seal,
    input  logic       [ IQ_DEPTH-1:0]             i_iq_ordered,
    output logic       [TCM_BANKS-1:0][BQ_IDX_W:0] o_bank_free,

    // hold buffer bookkeeping
    input  logic                        i_hold_alloc,
    input  logic     [       TAG_W-1:0] i_hold_tag,
    input  vrf_dst_t                    i_hold_dst,
    input  sew_e                        i_hold_eew,
    input  logic     [MAX_ELEMS_EG-1:0] i_hold_en,
    input  logic     [        VL_W-1:0] i_hold_bit0_elem,
    input  logic     [        VL_W-1:0] i_hold_op_elem,
    input  logic     [             2:0] i_hold_field,
    input  logic     [             2:0] i_hold_span,
    input  logic     [    IQ_IDX_W-1:0] i_hold_iq,
    output logic                        o_hold_fit,
    output logic     [  HOLD_IDX_W-1:0] o_hold_tail,
    input  logic                        i_hold_add,
    input  logic     [  HOLD_IDX_W-1:0] i_hold_add_idx,
    input  logic     [             2:0] i_hold_add_count,
    input  logic                        i_hold_close,
    input  logic     [  HOLD_IDX_W-1:0] i_hold_close_idx,
    input  logic                        i_hold_close_last,
    input  logic                        i_hold_seal,
    input  logic     [  HOLD_IDX_W-1:0] i_hold_seal_idx,
    output logic                        o_hold_done,
    output logic     [    IQ_IDX_W-1:0] o_hold_done_iq,

    // watchdog abort of the oldest instruction
    input logic                  i_abort,
    input logic                  i_aborting,
    input logic [  IQ_IDX_W-1:0] i_abort_iq,
    input logic                  i_abort_close,
    input logic [HOLD_IDX_W-1:0] i_abort_hold,
    input logic                  i_cut,
    input logic [  IQ_IDX_W-1:0] i_cut_iq,

    // abort freeze or cut in the bank queues
    output logic o_abort_busy,

    // AXI reads
    input  logic      [          AGU_SLOTS-1:0] i_alq_push,
    input  logic      [              TAG_W-1:0] i_alq_tag,
    input  mem_meta_t [          AGU_SLOTS-1:0] i_alq_meta,
    input  logic                                i_alq_end,
    output logic      [$clog2(ALQ_DEPTH+1)-1:0] o_alq_free,
    output logic      [           IQ_DEPTH-1:0] o_alq_refused,
    output logic                                o_ar_valid,
    input  logic                                i_ar_ready,
    output axi_areq_t                           o_ar,
    input  logic                                i_ar_refused,
    input  logic                                i_done_valid,
    input  logic     [             IQ_IDX_W-1:0] i_done_iq,
    input  logic                                i_r_valid,
    output logic                                o_r_ready,
    input  axi_rrsp_t                           i_r,

    // completion
    input  logic       [   WINDOW-1:0]               i_mem_clear,
    input  mem_fault_t [ IQ_DEPTH-1:0]               i_iq_fault,
    input  logic       [ IQ_DEPTH-1:0]               i_iq_fof,
    output logic       [RSP_PORTS-1:0]               o_load_rsp,
    output logic       [RSP_PORTS-1:0]               o_load_fault,
    output mem_fault_t [RSP_PORTS-1:0]               o_load_fault_info,
    output logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] o_load_fault_iq,
    output store_rsp_t [TCM_BANKS-1:0]               o_store_rsp,
    output vrf_wr_t                                  o_wr,
    input  logic                                     i_wr_gnt,
    output vrf_wr_t                                  o_wr_pair,
    input  logic                                     i_wr_pair_gnt,

    // TCM banks
    output tcm_req_t [TCM_BANKS-1:0] o_tcm_req,
    input  logic     [TCM_BANKS-1:0] i_tcm_ready,
    input  tcm_rsp_t [TCM_BANKS-1:0] i_tcm_rsp
);

  localparam int unsigned HPTR_W = HOLD_IDX_W + 1;

  typedef struct packed {
    logic                    closed;
    logic                    last;
    logic [CNT_W-1:0]        tcm_pending;
    logic [CNT_W-1:0]        axi_pending;
    logic [TAG_W-1:0]        tag;
    vrf_dst_t                dst;
    sew_e                    eew;
    logic [MAX_ELEMS_EG-1:0] en;
    logic [VL_W-1:0]         bit0_elem;
    logic [VL_W-1:0]         op_elem;
    logic [2:0]              field;
    logic [IQ_IDX_W-1:0]     iq;
  } hold_t;

  // bank queues, released stores first
  bank_push_t [AGU_SLOTS-1:0] push;
  logic       [AGU_SLOTS-1:0] push_ordered;
  load_rsp_t  [TCM_BANKS-1:0] bank_load_rsp;
  store_rsp_t [TCM_BANKS-1:0] bank_store_rsp;
  logic                       store_any;

  always_comb begin
    store_any = 1'b0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      store_any = store_any || i_st_push[k].valid;
    end
  end

  // loads wait on the predicted store push, so a release never gates the AGU in the same cycle
  always_comb begin
    o_ld_ok = !i_st_maybe;
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      logic [BQ_IDX_W:0] wanted;
      wanted = '0;
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (i_ld_push[k].valid && i_ld_push[k].bank == TCM_BANK_W'(b)) begin
          wanted = wanted + (BQ_IDX_W + 1)'(1'b1);
        end
      end
      if (wanted > o_bank_free[b]) o_ld_ok = 1'b0;
    end
  end

  // the fire of a load beat is late, so the queues take it only as the go of its pushes; the
  // predicted store push picks the side, because no load fires in a cycle that may release
  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      push[k]         = i_st_maybe ? i_st_push[k] : i_ld_push[k];
      push_ordered[k] = i_st_maybe && i_iq_ordered[i_st_push[k].req.meta.iq];
    end
  end

  aly_bank_queue u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_drop        (i_abort),
      .i_drop_iq     (i_abort_iq),
      .o_drop_busy   (o_abort_busy),
      .i_push        (push),
      .i_push_ordered(push_ordered),
      .i_push_go     (store_any || i_ld_fire),
      .i_push_seal   (i_st_seal),
      .o_free        (o_bank_free),
      .o_tcm_req     (o_tcm_req),
      .i_tcm_ready   (i_tcm_ready),
      .i_tcm_rsp     (i_tcm_rsp),
      .o_load_rsp    (bank_load_rsp),
      .o_store_rsp   (bank_store_rsp)
  );

  // AXI reads
  load_rsp_t  [1:0] axi_rsp;
  logic       [1:0] axi_lapsed;
  fault_src_e       axi_src;

  aly_ldu_axi u_axi (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_aborting (i_aborting),
      .i_abort_iq (i_abort_iq),
      .i_cut      (i_cut),
      .i_cut_iq   (i_cut_iq),
      .i_mem_clear(i_mem_clear),
      .i_alq_push (i_alq_push),
      .i_alq_tag  (i_alq_tag),
      .i_alq_meta (i_alq_meta),
      .i_alq_end  (i_alq_end),
      .o_alq_free (o_alq_free),
      .o_alq_refused(o_alq_refused),
      .o_ar_valid (o_ar_valid),
      .i_ar_ready (i_ar_ready),
      .o_ar       (o_ar),
      .i_ar_refused(i_ar_refused),
      .i_done_valid(i_done_valid),
      .i_done_iq  (i_done_iq),
      .i_r_valid  (i_r_valid),
      .o_r_ready  (o_r_ready),
      .i_r        (i_r),
      .o_rsp      (axi_rsp),
      .o_rsp_lapsed(axi_lapsed),
      .o_rsp_src  (axi_src)
  );

  // registered responses
  load_rsp_t  [RSP_PORTS-1:0] rsp_r;
  fault_src_e [RSP_PORTS-1:0] rsp_src_r;
  logic       [          1:0] rsp_lapsed_r;
  logic       [RSP_PORTS-1:0] rsp_held;

  // write responses are registered in the store unit, at its boundary
  assign o_store_rsp = bank_store_rsp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rsp_r        <= '0;
      rsp_lapsed_r <= '0;
    end else begin
      for (int unsigned b = 0; b < TCM_BANKS; b++) begin
        rsp_r[b]     <= bank_load_rsp[b];
        rsp_src_r[b] <= bank_load_rsp[b].dropped ? FSRC_WATCHDOG : FSRC_ECC;
      end
      rsp_r[TCM_BANKS]       <= axi_rsp[0];
      rsp_src_r[TCM_BANKS]   <= axi_src;
      rsp_r[TCM_BANKS+1]     <= axi_rsp[1];
      rsp_src_r[TCM_BANKS+1] <= axi_src;
      rsp_lapsed_r           <= axi_lapsed;
    end
  end

  // responses that reach the hold buffer
  always_comb begin
    for (int unsigned p = 0; p < RSP_PORTS; p++) rsp_held[p] = rsp_r[p].valid;
    for (int unsigned p = 0; p < 2; p++) begin
      rsp_held[TCM_BANKS+p] = rsp_r[TCM_BANKS+p].valid && !rsp_lapsed_r[p];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < RSP_PORTS; p++) begin
      o_load_rsp[p]              = rsp_r[p].valid;
      o_load_fault[p]            = rsp_r[p].valid && rsp_r[p].err;
      o_load_fault_iq[p]         = rsp_r[p].meta.iq;
      o_load_fault_info[p].valid = o_load_fault[p];
      o_load_fault_info[p].cause = CAUSE_LOAD_ACCESS;
      o_load_fault_info[p].src   = rsp_src_r[p];
      o_load_fault_info[p].elem  = rsp_r[p].meta.elem;
      o_load_fault_info[p].field = rsp_r[p].meta.field;
      o_load_fault_info[p].tval  = 64'(rsp_r[p].meta.addr);
    end
  end

  // hold buffer: assembly and realignment registers ahead of the write port
  hold_t [HOLD_DEPTH-1:0]            hold_r;
  logic  [HOLD_DEPTH-1:0]            hold_valid_r;
  logic  [HOLD_DEPTH-1:0][ EG_W-1:0] hold_data_r;
  logic  [    HPTR_W-1:0]            hold_head_r;
  logic  [HOLD_IDX_W-1:0]            hold_second_r;
  logic  [    HPTR_W-1:0]            hold_tail_r;
  logic  [HOLD_DEPTH-1:0][CNT_W-1:0] tcm_returned;
  logic  [HOLD_DEPTH-1:0][CNT_W-1:0] axi_returned;
  logic  [HOLD_DEPTH-1:0][ EG_W-1:0] merged;

  // a segment load's walk needs the entries of its later fields free as well
  logic hold_full;

  assign hold_full  = (hold_tail_r - hold_head_r) == HPTR_W'(HOLD_DEPTH);
  assign o_hold_fit = (hold_tail_r - hold_head_r) + HPTR_W'(i_hold_span) < HPTR_W'(HOLD_DEPTH);
  assign o_hold_tail = hold_tail_r[HOLD_IDX_W-1:0];

  // each returned word is shifted into place once, then merged under its byte mask
  logic [RSP_PORTS-1:0][EG_W-1:0] placed;
  logic [RSP_PORTS-1:0][EG_W-1:0] placed_mask;
  logic [RSP_PORTS-1:0][    63:0] turned;

  always_comb begin
    for (int unsigned p = 0; p < RSP_PORTS; p++) begin
      logic [EG_BYTES-1:0] bytes;
      bytes  = ({EG_BYTES{1'b1}} << rsp_r[p].meta.first) &
          ({EG_BYTES{1'b1}} >> (5'd31 - rsp_r[p].meta.final_byte));
      if (rsp_r[p].err) bytes = '0;
      placed[p] = EG_W'(((EG_W + 64)'(rsp_r[p].data) << (8 * rsp_r[p].meta.shift)) >> 64);
      for (int unsigned x = 0; x < EG_BYTES; x++) begin
        placed_mask[p][8*x+:8] = {8{bytes[x]}};
      end
      // a segment word is rotated so that hold entry h finds its field in slot h mod (8 / EEW)
      turned[p] = 64'({rsp_r[p].data, rsp_r[p].data} >> (8 * rsp_r[p].meta.shift[2:0]));
    end
  end

  // A segment word feeds the entries of every field it holds, at the same element. Those entries
  // can still be free when it returns, but never another instruction's: the word of an aborted
  // load is kept out of an entry that a younger load has taken since.
  logic [HOLD_DEPTH-1:0][RSP_PORTS-1:0]       seg_hit;
  logic [HOLD_DEPTH-1:0][RSP_PORTS-1:0][63:0] seg_field;

  always_comb begin
    for (int unsigned h = 0; h < HOLD_DEPTH; h++) begin
      for (int unsigned p = 0; p < RSP_PORTS; p++) begin
        logic [HOLD_IDX_W-1:0] d;
        d = HOLD_IDX_W'(h) - rsp_r[p].meta.hold;
        seg_hit[h][p] = rsp_held[p] && rsp_r[p].meta.seg &&
            d >= HOLD_IDX_W'(rsp_r[p].meta.field) && d <= HOLD_IDX_W'(rsp_r[p].meta.field_last) &&
            (!hold_valid_r[h] || hold_r[h].iq == rsp_r[p].meta.iq);
        for (int unsigned i = 0; i < 8; i++) begin
          case (hold_r[h].eew)
            SEW8:    seg_field[h][p][8*i+:8] = turned[p][8*(h%8)+:8];
            SEW16:   seg_field[h][p][8*i+:8] = turned[p][16*(h%4)+8*(i%2)+:8];
            SEW32:   seg_field[h][p][8*i+:8] = turned[p][32*(h%2)+8*(i%4)+:8];
            default: seg_field[h][p][8*i+:8] = turned[p][8*i+:8];
          endcase
        end
      end
    end
  end

  // the responses of one cycle never share a byte of an entry, so they merge as one AND-OR
  logic [HOLD_DEPTH-1:0] merge_overlap;

  always_comb begin
    for (int unsigned h = 0; h < HOLD_DEPTH; h++) begin
      logic [EG_W-1:0] take;
      logic [EG_W-1:0] fill;
      tcm_returned[h]  = '0;
      axi_returned[h]  = '0;
      take             = '0;
      fill             = '0;
      merge_overlap[h] = 1'b0;
      for (int unsigned p = 0; p < RSP_PORTS; p++) begin
        logic word_hit;
        word_hit = rsp_held[p] && rsp_r[p].meta.hold == HOLD_IDX_W'(h);
        if (word_hit && p < TCM_BANKS) tcm_returned[h] = tcm_returned[h] + CNT_W'(1'b1);
        if (word_hit && p >= TCM_BANKS) axi_returned[h] = axi_returned[h] + CNT_W'(1'b1);
        if ((word_hit && !rsp_r[p].meta.seg) || seg_hit[h][p]) begin
          merge_overlap[h] = merge_overlap[h] || (take & placed_mask[p]) != '0;
          take             = take | placed_mask[p];
        end
        if (word_hit && !rsp_r[p].meta.seg) fill = fill | (placed[p] & placed_mask[p]);
        if (seg_hit[h][p]) fill = fill | ({(EG_W / 64) {seg_field[h][p]}} & placed_mask[p]);
      end
      merged[h] = (hold_data_r[h] & ~take) | fill;
    end
  end

  // write port 1, element order, after the barrier, and port 0 for the next field beside it
  // the completion flags of the head are read through the group check below
  /* verilator lint_off UNUSEDSIGNAL */
  hold_t                    head;
  hold_t                    second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [  HOLD_IDX_W-1:0] head_idx;
  logic  [  HOLD_IDX_W-1:0] second_idx;
  logic  [  HOLD_DEPTH-1:0] follows;
  logic  [  HOLD_DEPTH-1:0] follows_last;
  logic                     head_fault;
  logic  [        VL_W-1:0] head_fault_elem;
  logic  [             2:0] head_fault_field;
  logic                     chunk_ready;
  logic                     head_complete;
  logic                     head_skip;
  logic  [MAX_ELEMS_EG-1:0] head_en;
  logic                     hold_pop;
  logic                     pair_ready;
  logic                     second_skip;
  logic  [MAX_ELEMS_EG-1:0] second_en;
  logic                     pair_pop;
  logic                     end_last;
  logic                     end_trap;

  assign head_idx         = hold_head_r[HOLD_IDX_W-1:0];
  assign second_idx       = hold_second_r;
  assign head             = hold_r[head_idx];
  assign second           = hold_r[second_idx];
  assign head_fault       = i_iq_fault[head.iq].valid;
  assign head_fault_elem  = i_iq_fault[head.iq].elem;
  assign head_fault_field = i_iq_fault[head.iq].field;

  // The entry of a segment group's first field counts every word of the group and is closed by
  // the group's last field op, so once it has been written the group's words are all back, any
  // fault among them is recorded and every field has its entry. The later fields then go as
  // soon as their entries are closed.
  assign chunk_ready = hold_valid_r[head_idx] && head.closed && head.tcm_pending == '0 &&
      head.axi_pending == '0;

  // Only a later field follows its group's earlier fields in the next entry, so an entry with a
  // nonzero field after the head is the head's next field, of the same load, chunk and fault
  // record. The flags are formed per entry and taken at the head's index, one entry on, so the
  // pop decision never waits for an index increment.
  always_comb begin
    for (int unsigned h = 0; h < HOLD_DEPTH; h++) begin
      logic [HOLD_IDX_W-1:0] n;
      n               = HOLD_IDX_W'(h + 1);
      follows[h]      = hold_valid_r[n] && hold_r[n].closed && hold_r[n].tcm_pending == '0 &&
          hold_r[n].axi_pending == '0 &&
          hold_r[n].field != '0;
      follows_last[h] = hold_r[n].last;
    end
  end

  assign pair_ready = follows[head_idx] && !head.last;

  // A load that traps is done at its first skipped EG, because every later EG of it is skipped
  // too, and one skip a cycle through a second group would take the fault report past its bound.
  // Its remaining EGs are then skipped by this flag, not by the fault record, whose queue entry
  // can be reused once the load completes. A fault-only-first load that trims keeps its done at
  // its last EG, since nothing flushes the EGs it leaves.
  logic                     skipping_r;
  logic                     head_trap;

  assign head_trap = head_fault && (!i_iq_fof[head.iq] || head_fault_elem == '0 ||
      i_iq_fault[head.iq].src == FSRC_WATCHDOG);

  always_comb begin
    head_complete = chunk_ready;
    head_skip     = skipping_r ||
        (head_fault && {head_fault_elem, head_fault_field} <= {head.op_elem, head.field});
    // the second field shares the head's chunk, so its cut compares with the head's element
    second_skip   = head_fault &&
        {head_fault_elem, head_fault_field} <= {head.op_elem, head.field + 3'd1};
    for (int unsigned p = 0; p < MAX_ELEMS_EG; p++) begin
      head_en[p] = head.en[p] && (!head_fault ||
          {head.bit0_elem + VL_W'(p), head.field} < {head_fault_elem, head_fault_field});
      second_en[p] = second.en[p] && (!head_fault ||
          {head.bit0_elem + VL_W'(p), head.field + 3'd1} < {head_fault_elem, head_fault_field});
    end
    o_wr         = '0;
    o_wr.valid   = head_complete && !head_skip && i_mem_clear[head.tag];
    o_wr.tag     = head.tag;
    o_wr.dst     = head.dst;
    o_wr.sew     = head.eew;
    o_wr.elem_en = head_en;
    o_wr.data    = hold_data_r[head_idx];
    o_wr.last    = head.last;
    hold_pop     = head_complete && (head_skip || (o_wr.valid && i_wr_gnt));

    // a cut second field leaves beside the head as a skip, as it would as the next head
    o_wr_pair         = '0;
    o_wr_pair.valid   = o_wr.valid && pair_ready && !second_skip;
    o_wr_pair.tag     = head.tag;
    o_wr_pair.dst     = second.dst;
    o_wr_pair.sew     = second.eew;
    o_wr_pair.elem_en = second_en;
    o_wr_pair.data    = hold_data_r[second_idx];
    pair_pop          = o_wr.valid && i_wr_gnt && pair_ready && (second_skip || i_wr_pair_gnt);

    // the last entry that leaves this cycle ends the load or starts its skipping
    end_last = pair_pop ? follows_last[head_idx] : head.last;
    end_trap = head_trap && (pair_pop ? second_skip : head_skip);
  end

  // the open EG of an aborted load is closed as its last
  logic abort_open;

  assign abort_open = hold_valid_r[i_abort_hold] && hold_r[i_abort_hold].iq == i_abort_iq &&
      !(hold_pop && head_idx == i_abort_hold) &&
      !(pair_pop && head_idx == i_abort_hold - HOLD_IDX_W'(1'b1));

  // an aborted load whose EGs have all left ends here
  assign o_hold_done = (hold_pop && !skipping_r && (end_last || end_trap)) ||
      (i_abort_close && !abort_open);
  assign o_hold_done_iq = i_abort_close ? i_abort_iq : head.iq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      skipping_r <= 1'b0;
    end else if (hold_pop && end_last) begin
      skipping_r <= 1'b0;
    end else if (hold_pop && end_trap) begin
      skipping_r <= 1'b1;
    end
  end

  // words of a beat read over AXI
  logic [2:0] add_axi;

  always_comb begin
    add_axi = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) add_axi = add_axi + 3'(i_alq_push[k]);
  end

  always_ff @(posedge i_clk) begin
    hold_data_r <= merged;
    // the entries a segment walk reserves take its width now, their words can come first
    for (int unsigned f = 1; f < 8; f++) begin
      if (i_hold_alloc && 3'(f) <= i_hold_span) begin
        hold_r[hold_tail_r[HOLD_IDX_W-1:0]+HOLD_IDX_W'(f)].eew <= i_hold_eew;
      end
    end
    if (i_hold_alloc) begin
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].tag       <= i_hold_tag;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].dst       <= i_hold_dst;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].eew       <= i_hold_eew;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].en        <= i_hold_en;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].bit0_elem <= i_hold_bit0_elem;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].op_elem   <= i_hold_op_elem;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].field     <= i_hold_field;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].iq        <= i_hold_iq;
    end
    for (int unsigned h = 0; h < HOLD_DEPTH; h++) begin
      logic [CNT_W-1:0] tcm_pending;
      logic [CNT_W-1:0] axi_pending;
      logic             closed;
      logic             last;
      tcm_pending = hold_r[h].tcm_pending;
      axi_pending = hold_r[h].axi_pending;
      closed      = hold_r[h].closed;
      last        = hold_r[h].last;
      if (i_hold_alloc && hold_tail_r[HOLD_IDX_W-1:0] == HOLD_IDX_W'(h)) begin
        tcm_pending = '0;
        axi_pending = '0;
        closed      = 1'b0;
        last        = 1'b0;
      end
      if (i_hold_add && i_hold_add_idx == HOLD_IDX_W'(h)) begin
        tcm_pending = tcm_pending + CNT_W'(i_hold_add_count - add_axi);
        axi_pending = axi_pending + CNT_W'(add_axi);
      end
      tcm_pending = tcm_pending - tcm_returned[h];
      axi_pending = axi_pending - axi_returned[h];
      // A load cut at its fault needs none of its AXI words still queued, because AXI answers in
      // order and a load queues its words in element order. From the cut on they leave the
      // counts, so its entries wait for TCM words alone and can be taken again before those reads
      // are back. The clear comes after the answers of the cut's own cycle, which are not marked.
      if (i_cut && hold_valid_r[h] && hold_r[h].iq == i_cut_iq) axi_pending = '0;
      if (i_hold_close && i_hold_close_idx == HOLD_IDX_W'(h)) begin
        closed = 1'b1;
        last   = i_hold_close_last;
      end
      if (i_hold_seal && i_hold_seal_idx == HOLD_IDX_W'(h)) closed = 1'b1;
      // a segment group cut by the abort has its field 0 entry still open
      if (i_abort_close && hold_valid_r[h] && hold_r[h].iq == i_abort_iq) closed = 1'b1;
      if (i_abort_close && abort_open && i_abort_hold == HOLD_IDX_W'(h)) begin
        closed = 1'b1;
        last   = 1'b1;
      end
      hold_r[h].tcm_pending <= tcm_pending;
      hold_r[h].axi_pending <= axi_pending;
      hold_r[h].closed      <= closed;
      hold_r[h].last        <= last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_head_r   <= '0;
      hold_second_r <= HOLD_IDX_W'(1'b1);
      hold_tail_r   <= '0;
      hold_valid_r  <= '0;
    end else begin
      if (i_hold_alloc) begin
        hold_tail_r                               <= hold_tail_r + HPTR_W'(1'b1);
        hold_valid_r[hold_tail_r[HOLD_IDX_W-1:0]] <= 1'b1;
      end
      if (hold_pop) begin
        hold_head_r            <= hold_head_r + (pair_pop ? HPTR_W'(2) : HPTR_W'(1));
        hold_second_r          <= hold_second_r + (pair_pop ? HOLD_IDX_W'(2) : HOLD_IDX_W'(1));
        hold_valid_r[head_idx] <= 1'b0;
      end
      if (pair_pop) begin
        hold_valid_r[second_idx] <= 1'b0;
      end
    end
  end

  merge_disjoint_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) merge_overlap == '0);
  hold_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_hold_alloc |-> !hold_full);
  seal_open_group_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_hold_seal |-> hold_valid_r[i_hold_seal_idx] && !hold_r[i_hold_seal_idx].closed);
  hold_reserved_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_hold_alloc |-> o_hold_fit);
  for (genvar h = 0; h < HOLD_DEPTH; h++) begin : g_seg_owner_a
    for (genvar p = 0; p < RSP_PORTS; p++) begin : g_port
      seg_owner_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        seg_hit[h][p] && hold_valid_r[h] |-> hold_r[h].iq == rsp_r[p].meta.iq);
    end
  end
  hold_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_hold_add |-> hold_valid_r[i_hold_add_idx] || (i_hold_alloc && i_hold_add_idx == o_hold_tail));
  for (genvar h = 0; h < HOLD_DEPTH; h++) begin : g_hold_pending_a
    hold_pending_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      hold_valid_r[h] |-> hold_r[h].tcm_pending >= tcm_returned[h] &&
        hold_r[h].axi_pending >= axi_returned[h]);
    cut_clear_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_cut && hold_valid_r[h] && hold_r[h].iq == i_cut_iq |=> hold_r[h].axi_pending == '0);
  end
  hold_add_split_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_hold_add |-> add_axi <= i_hold_add_count);
  // an answer the hold buffer counts finds the entry of its own load, so an entry freed at a cut
  // is never counted down by a read of the cut load
  for (genvar p = 0; p < RSP_PORTS; p++) begin : g_held_owner_a
    held_owner_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rsp_held[p] |-> hold_valid_r[rsp_r[p].meta.hold] &&
        hold_r[rsp_r[p].meta.hold].iq == rsp_r[p].meta.iq);
  end
  cut_no_add_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_cut && i_hold_add |->
      !(hold_valid_r[i_hold_add_idx] && hold_r[i_hold_add_idx].iq == i_cut_iq));
  store_push_predicted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) store_any |-> i_st_maybe);
  abort_no_store_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_abort_busy |-> !store_any);
  load_push_granted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_ld_fire && (i_ld_push[0].valid || i_ld_push[1].valid || i_ld_push[2].valid ||
      i_ld_push[3].valid) |-> o_ld_ok);
  skip_one_load_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    skipping_r && hold_pop |-> !o_wr.valid && !(o_hold_done && !i_abort_close));
  write_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr.valid && !i_wr_gnt |=> o_wr.valid && $stable(
      o_wr.dst
  ) && $stable(
      o_wr.elem_en
  ));
  write_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr.valid |-> i_mem_clear[o_wr.tag]);
  pair_next_field_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr.valid && pair_ready |-> second.iq == head.iq && second.tag == head.tag &&
      second.field == head.field + 3'd1 && second.op_elem == head.op_elem &&
      second.bit0_elem == head.bit0_elem && second.last == follows_last[head_idx]);
  second_follows_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    hold_second_r == head_idx + HOLD_IDX_W'(1'b1));
  pair_cut_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr.valid && pair_ready |-> second_skip == (head_fault &&
      {head_fault_elem, head_fault_field} <= {second.op_elem, second.field}));
  pair_with_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pair_pop |-> hold_pop && !head_skip && !head.last);
  pair_granted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_wr_pair_gnt |-> o_wr_pair.valid && i_wr_gnt);
endmodule

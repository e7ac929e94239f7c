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
    output logic       [TCM_BANKS-1:0][BQ_IDX_W:0] o_bank_free,

    // hold buffer bookkeeping
    input  logic                        i_hold_alloc,
    input  logic     [       TAG_W-1:0] i_hold_tag,
    input  vrf_dst_t                    i_hold_dst,
    input  sew_e                        i_hold_eew,
    input  logic     [MAX_ELEMS_EG-1:0] i_hold_en,
    input  logic     [        VL_W-1:0] i_hold_bit0_elem,
    input  logic     [        VL_W-1:0] i_hold_op_elem,
    input  logic     [    IQ_IDX_W-1:0] i_hold_iq,
    output logic                        o_hold_full,
    output logic     [  HOLD_IDX_W-1:0] o_hold_tail,
    input  logic                        i_hold_add,
    input  logic     [  HOLD_IDX_W-1:0] i_hold_add_idx,
    input  logic     [             2:0] i_hold_add_count,
    input  logic                        i_hold_close,
    input  logic     [  HOLD_IDX_W-1:0] i_hold_close_idx,
    input  logic                        i_hold_close_last,
    output logic                        o_hold_done,
    output logic     [    IQ_IDX_W-1:0] o_hold_done_iq,

    // AXI reads
    input  logic      [          AGU_SLOTS-1:0] i_alq_push,
    input  logic      [              TAG_W-1:0] i_alq_tag,
    input  mem_meta_t [          AGU_SLOTS-1:0] i_alq_meta,
    output logic      [$clog2(ALQ_DEPTH+1)-1:0] o_alq_free,
    output logic                                o_ar_valid,
    input  logic                                i_ar_ready,
    output axi_areq_t                           o_ar,
    input  logic                                i_r_valid,
    output logic                                o_r_ready,
    // reads are single transfers, so the last flag carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_rrsp_t                           i_r,
    /* verilator lint_on UNUSEDSIGNAL */

    // completion
    input  logic       [   WINDOW-1:0]               i_mem_clear,
    input  mem_fault_t [ IQ_DEPTH-1:0]               i_iq_fault,
    output logic       [RSP_PORTS-1:0]               o_load_fault,
    output mem_fault_t [RSP_PORTS-1:0]               o_load_fault_info,
    output logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] o_load_fault_iq,
    output store_rsp_t [TCM_BANKS-1:0]               o_store_rsp,
    output vrf_wr_t                                  o_wr,
    input  logic                                     i_wr_gnt,

    // TCM banks
    output tcm_req_t [TCM_BANKS-1:0] o_tcm_req,
    input  logic     [TCM_BANKS-1:0] i_tcm_ready,
    input  tcm_rsp_t [TCM_BANKS-1:0] i_tcm_rsp
);

  localparam int unsigned HPTR_W = HOLD_IDX_W + 1;

  typedef struct packed {
    logic                    closed;
    logic                    last;
    logic [CNT_W-1:0]        pending;
    logic [TAG_W-1:0]        tag;
    vrf_dst_t                dst;
    sew_e                    eew;
    logic [MAX_ELEMS_EG-1:0] en;
    logic [VL_W-1:0]         bit0_elem;
    logic [VL_W-1:0]         op_elem;
    logic [IQ_IDX_W-1:0]     iq;
  } hold_t;

  typedef struct packed {
    logic      epoch;
    mem_meta_t meta;
  } flight_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    mem_meta_t        meta;
  } alq_t;

  // bank queues, released stores first
  logic      [TCM_BANKS-1:0][AGU_SLOTS-1:0] bank_push;
  bank_req_t [AGU_SLOTS-1:0]                push_req;
  load_rsp_t [TCM_BANKS-1:0]                bank_load_rsp;
  logic                                     store_any;

  always_comb begin
    store_any = 1'b0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      store_any = store_any || i_st_push[k].valid;
    end
  end

  always_comb begin
    o_ld_ok = !store_any;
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

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      push_req[k] = store_any ? i_st_push[k].req : i_ld_push[k].req;
      for (int unsigned b = 0; b < TCM_BANKS; b++) begin
        bank_push[b][k] = store_any ?
            (i_st_push[k].valid && i_st_push[k].bank == TCM_BANK_W'(b)) :
            (i_ld_fire && i_ld_push[k].valid && i_ld_push[k].bank == TCM_BANK_W'(b));
      end
    end
  end

  for (genvar b = 0; b < TCM_BANKS; b++) begin : g_bank
    aly_bank_queue u_queue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_push     (bank_push[b]),
        .i_req      (push_req),
        .o_free     (o_bank_free[b]),
        .o_tcm_req  (o_tcm_req[b]),
        .i_tcm_ready(i_tcm_ready[b]),
        .i_tcm_rsp  (i_tcm_rsp[b]),
        .o_load_rsp (bank_load_rsp[b]),
        .o_store_rsp(o_store_rsp[b])
    );
  end

  // AXI read queue and reads in flight
  logic       [                 AGU_SLOTS-1:0][$bits(alq_t)-1:0] alq_in;
  alq_t                                                          alq_head;
  logic       [       $clog2(ALQ_DEPTH+1)-1:0]                   alq_count;
  logic       [$clog2(MAXI_OUTSTANDING+1)-1:0]                   flight_count;
  logic                                                          alq_valid;
  logic                                                          ar_fire;
  flight_t                                                       flight_head;
  logic                                                          flight_valid;
  logic       [$clog2(MAXI_OUTSTANDING+1)-1:0]                   flight_free;
  logic                                                          epoch_r;
  load_rsp_t                                                     axi_rsp;
  fault_src_e                                                    axi_src;

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      alq_in[k] = {i_alq_tag, i_alq_meta[k]};
    end
  end

  aly_fifo #(
      .WIDTH ($bits(alq_t)),
      .DEPTH (ALQ_DEPTH),
      .PUSH_N(AGU_SLOTS),
      .POP_N (1)
  ) u_alq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_alq_push),
      .i_data (alq_in),
      .i_pop_n(ar_fire),
      .o_valid(alq_valid),
      .o_data (alq_head),
      .o_count(alq_count),
      .o_free (o_alq_free)
  );

  assign o_ar_valid = alq_valid && i_mem_clear[alq_head.tag] && flight_free != '0;
  assign o_ar.addr  = alq_head.meta.addr;
  assign o_ar.len   = 8'd0;
  assign o_ar.size  = alq_head.meta.size;
  assign ar_fire    = o_ar_valid && i_ar_ready;
  assign o_r_ready  = i_rst_n;

  // reads of flushed instructions keep their place so responses stay matched
  aly_fifo #(
      .WIDTH ($bits(flight_t)),
      .DEPTH (MAXI_OUTSTANDING),
      .PUSH_N(1),
      .POP_N (1)
  ) u_flight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (ar_fire),
      .i_data ({epoch_r, alq_head.meta}),
      .i_pop_n(i_r_valid && flight_valid),
      .o_valid(flight_valid),
      .o_data (flight_head),
      .o_count(flight_count),
      .o_free (flight_free)
  );

  always_comb begin
    axi_rsp       = '0;
    axi_rsp.valid = i_r_valid && flight_valid && flight_head.epoch == epoch_r;
    axi_rsp.err   = i_r.err != AXR_OKAY;
    axi_rsp.data  = flight_head.meta.addr[3] ? i_r.data[127:64] : i_r.data[63:0];
    axi_rsp.meta  = flight_head.meta;
    axi_src       = FSRC_TIMEOUT;
    if (i_r.err == AXR_SLVERR) axi_src = FSRC_SLVERR;
    if (i_r.err == AXR_DECERR) axi_src = FSRC_DECERR;
  end

  // registered responses
  load_rsp_t  [RSP_PORTS-1:0] rsp_r;
  fault_src_e [RSP_PORTS-1:0] rsp_src_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rsp_r   <= '0;
      epoch_r <= i_rst_n ? !epoch_r : 1'b0;
    end else begin
      for (int unsigned b = 0; b < TCM_BANKS; b++) begin
        rsp_r[b]     <= bank_load_rsp[b];
        rsp_src_r[b] <= FSRC_ECC;
      end
      rsp_r[TCM_BANKS]     <= axi_rsp;
      rsp_src_r[TCM_BANKS] <= axi_src;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < RSP_PORTS; p++) begin
      o_load_fault[p]            = rsp_r[p].valid && rsp_r[p].err;
      o_load_fault_iq[p]         = rsp_r[p].meta.iq;
      o_load_fault_info[p].valid = o_load_fault[p];
      o_load_fault_info[p].cause = CAUSE_LOAD_ACCESS;
      o_load_fault_info[p].src   = rsp_src_r[p];
      o_load_fault_info[p].elem  = rsp_r[p].meta.elem;
      o_load_fault_info[p].tval  = 64'(rsp_r[p].meta.addr);
    end
  end

  // hold buffer: assembly and realignment registers ahead of the write port
  hold_t [HOLD_DEPTH-1:0]            hold_r;
  logic  [HOLD_DEPTH-1:0]            hold_valid_r;
  logic  [HOLD_DEPTH-1:0][ EG_W-1:0] hold_data_r;
  logic  [    HPTR_W-1:0]            hold_head_r;
  logic  [    HPTR_W-1:0]            hold_tail_r;
  logic  [HOLD_DEPTH-1:0][CNT_W-1:0] returned;
  logic  [HOLD_DEPTH-1:0][ EG_W-1:0] merged;

  assign o_hold_full = (hold_tail_r - hold_head_r) == HPTR_W'(HOLD_DEPTH);
  assign o_hold_tail = hold_tail_r[HOLD_IDX_W-1:0];

  // each returned word is shifted into place once, then merged under its byte mask
  logic [RSP_PORTS-1:0][EG_W-1:0] placed;
  logic [RSP_PORTS-1:0][EG_W-1:0] placed_mask;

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
    end
    for (int unsigned h = 0; h < HOLD_DEPTH; h++) begin
      returned[h] = '0;
      merged[h]   = hold_data_r[h];
      for (int unsigned p = 0; p < RSP_PORTS; p++) begin
        if (rsp_r[p].valid && rsp_r[p].meta.hold == HOLD_IDX_W'(h)) begin
          returned[h] = returned[h] + CNT_W'(1'b1);
          merged[h]   = (merged[h] & ~placed_mask[p]) | (placed[p] & placed_mask[p]);
        end
      end
    end
  end

  // write port 1, element order, after the barrier
  hold_t                    head;
  logic                     head_fault;
  logic  [        VL_W-1:0] head_fault_elem;
  logic                     head_complete;
  logic                     head_skip;
  logic  [MAX_ELEMS_EG-1:0] head_en;
  logic                     hold_pop;

  assign head            = hold_r[hold_head_r[HOLD_IDX_W-1:0]];
  assign head_fault      = i_iq_fault[head.iq].valid;
  assign head_fault_elem = i_iq_fault[head.iq].elem;

  always_comb begin
    head_complete = hold_valid_r[hold_head_r[HOLD_IDX_W-1:0]] && head.closed && head.pending == '0;
    head_skip     = head_fault && head_fault_elem <= head.op_elem;
    for (int unsigned p = 0; p < MAX_ELEMS_EG; p++) begin
      head_en[p] = head.en[p] && (!head_fault || (head.bit0_elem + VL_W'(p)) < head_fault_elem);
    end
    o_wr           = '0;
    o_wr.valid     = head_complete && !head_skip && i_mem_clear[head.tag];
    o_wr.tag       = head.tag;
    o_wr.dst       = head.dst;
    o_wr.sew       = head.eew;
    o_wr.elem_en   = head_en;
    o_wr.data      = hold_data_r[hold_head_r[HOLD_IDX_W-1:0]];
    o_wr.last      = head.last;
    hold_pop       = head_complete && (head_skip || (o_wr.valid && i_wr_gnt));
    o_hold_done    = hold_pop && head.last;
    o_hold_done_iq = head.iq;
  end

  always_ff @(posedge i_clk) begin
    hold_data_r <= merged;
    if (i_hold_alloc) begin
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].tag       <= i_hold_tag;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].dst       <= i_hold_dst;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].eew       <= i_hold_eew;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].en        <= i_hold_en;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].bit0_elem <= i_hold_bit0_elem;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].op_elem   <= i_hold_op_elem;
      hold_r[hold_tail_r[HOLD_IDX_W-1:0]].iq        <= i_hold_iq;
    end
    for (int unsigned h = 0; h < HOLD_DEPTH; h++) begin
      logic [CNT_W-1:0] pending;
      logic             closed;
      logic             last;
      pending = hold_r[h].pending;
      closed  = hold_r[h].closed;
      last    = hold_r[h].last;
      if (i_hold_alloc && hold_tail_r[HOLD_IDX_W-1:0] == HOLD_IDX_W'(h)) begin
        pending = '0;
        closed  = 1'b0;
        last    = 1'b0;
      end
      if (i_hold_add && i_hold_add_idx == HOLD_IDX_W'(h)) begin
        pending = pending + CNT_W'(i_hold_add_count);
      end
      if (i_hold_close && i_hold_close_idx == HOLD_IDX_W'(h)) begin
        closed = 1'b1;
        last   = i_hold_close_last;
      end
      hold_r[h].pending <= pending - returned[h];
      hold_r[h].closed  <= closed;
      hold_r[h].last    <= last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_head_r  <= '0;
      hold_tail_r  <= '0;
      hold_valid_r <= '0;
    end else begin
      if (i_hold_alloc) begin
        hold_tail_r                               <= hold_tail_r + HPTR_W'(1'b1);
        hold_valid_r[hold_tail_r[HOLD_IDX_W-1:0]] <= 1'b1;
      end
      if (hold_pop) begin
        hold_head_r                               <= hold_head_r + HPTR_W'(1'b1);
        hold_valid_r[hold_head_r[HOLD_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  hold_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_hold_alloc |-> !o_hold_full);
  hold_credit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_hold_add |-> hold_valid_r[i_hold_add_idx] || (i_hold_alloc && i_hold_add_idx == o_hold_tail));
  hold_pending_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    hold_valid_r[hold_head_r[HOLD_IDX_W-1:0]] |-> head.pending >= returned[hold_head_r[HOLD_IDX_W-1:0]]);
  load_push_granted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_ld_fire && (i_ld_push[0].valid || i_ld_push[1].valid || i_ld_push[2].valid ||
      i_ld_push[3].valid) |-> o_ld_ok);
  write_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr.valid && !i_wr_gnt |=> o_wr.valid && $stable(
      o_wr.dst
  ) && $stable(
      o_wr.elem_en
  ));
  write_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr.valid |-> i_mem_clear[o_wr.tag]);
  axi_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_valid |-> i_mem_clear[alq_head.tag]);
  queues_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alq_count <= ($clog2(
      ALQ_DEPTH + 1
  ))'(ALQ_DEPTH) && flight_count <= ($clog2(
      MAXI_OUTSTANDING + 1
  ))'(MAXI_OUTSTANDING));
  rsp_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> flight_valid);

endmodule

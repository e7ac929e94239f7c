module aly_window
  import aly_pkg::*;
  import aly_window_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // dispatch
    input  logic  i_insn_valid,
    input  insn_t i_insn,
    output logic  o_insn_ready,

    // architectural state update
    output logic              o_retire_valid,
    output logic              o_retire_set_vl,
    output vtype_t            o_retire_vtype,
    output logic   [VL_W-1:0] o_retire_vl,
    output logic   [VL_W-1:0] o_retire_vstart,
    output logic              o_retire_vxsat,
    output logic              o_flush,
    output logic              o_window_empty,

    // result channel
    output logic                   o_result_valid,
    input  logic                   i_result_ready,
    output logic     [CP_ID_W-1:0] o_result_id,
    output rd_kind_e               o_result_rd_kind,
    output logic     [        4:0] o_result_rd,
    output logic     [       63:0] o_result_data,
    output logic     [        4:0] o_result_fflags,
    output logic                   o_result_exc,
    output cause_e                 o_result_cause,
    output logic     [   VL_W-1:0] o_result_vstart,
    output logic     [       63:0] o_result_tval,
    output fault_src_e             o_result_src,
    output logic     [     VL_W:0] o_result_written,

    // register file
    output vrf_rd_t [VRF_RD_PORTS-1:0] o_rd,
    input  logic    [        VLEN-1:0] i_v0,
    input  logic    [        VLEN-1:0] i_v0_next,
    input  vrf_wr_t                    i_wr0_pipes,

    // execution units
    output logic               o_alu_valid,
    output eg_op_t             o_alu_op,
    input  logic               i_alu_ready,
    output logic               o_mul_valid,
    output eg_op_t             o_mul_op,
    input  logic               i_mul_div_busy,
    output logic               o_fpu_valid,
    output eg_op_t             o_fpu_op,
    input  logic               i_fpu_div_busy,
    output logic               o_perm_valid,
    output eg_op_t             o_perm_op,
    input  logic               i_perm_ready,
    output logic               o_mem_valid,
    output eg_op_t             o_mem_op,
    input  logic               i_mem_ready,
    // the fault source is for the fault log, which the memory pipe feeds itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  done_t              i_perm_done,
    input  done_t              i_mem_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // write barrier
    input  logic              i_mem_checked_valid,
    input  logic [ TAG_W-1:0] i_mem_checked_tag,
    output logic [WINDOW-1:0] o_mem_clear,
    input  logic [WINDOW-1:0] i_store_chainable,
    output logic [WINDOW-1:0] o_store_chain,
    output logic              o_oldest_valid,
    output logic [ TAG_W-1:0] o_oldest_tag,

    // write port 1, and port 0 for the second field of a load pair
    input  vrf_wr_t i_ldu_wr,
    output logic    o_ldu_wr_gnt,
    input  vrf_wr_t i_ldu_pair,
    output logic    o_ldu_pair_gnt,
    input  vrf_wr_t i_perm_wr,
    output logic    o_perm_wr_gnt,
    output vrf_wr_t o_wr1,
    output vrf_wr_t o_wr0_ldu,

    output logic o_store_pending,
    output logic o_head_fault,

    // issue-to-result cycles of an indexed access wholly in TCM
    input  logic [STAMP_W-1:0] i_stamp,
    output logic               o_idx_valid,
    output logic               o_idx_store,
    output logic [       15:0] o_idx_latency
);

  localparam int unsigned CNT_W = TAG_W + 1;

  // entry payload
  insn_t  [WINDOW-1:0]            insn_r;
  logic   [WINDOW-1:0]            valid_r;
  logic   [WINDOW-1:0]            complete_r;
  logic   [WINDOW-1:0]            fault_r;
  logic   [WINDOW-1:0]            checked_r;
  logic   [WINDOW-1:0]            issued_r;
  logic   [WINDOW-1:0]            trim_r;
  logic   [WINDOW-1:0]            vxsat_r;
  logic   [WINDOW-1:0]            is_mem_r;
  logic   [WINDOW-1:0]            is_store_r;
  logic   [WINDOW-1:0]            axi_r;
  logic   [WINDOW-1:0][      4:0] fflags_r;
  cause_e [WINDOW-1:0]            cause_r;
  logic   [WINDOW-1:0][ VL_W-1:0] elem_r;
  logic   [WINDOW-1:0][     63:0] tval_r;
  fault_src_e [WINDOW-1:0]        src_r;
  logic   [WINDOW-1:0][   VL_W:0] written_r;
  logic   [WINDOW-1:0][     63:0] data_r;

  logic   [ TAG_W-1:0]            head_r;
  logic   [WINDOW-1:0]            head_oh_r;
  logic   [WINDOW-1:0][WINDOW-1:0] older_r;
  logic   [ TAG_W-1:0]            tail_r;
  logic   [ CNT_W-1:0]            count_r;
  logic                           trap_r;
  logic                           flush_pend_r;
  logic                           flush_r;

  logic                           alloc;
  logic                           alloc_done;
  logic                           alloc_issues;
  logic                           alloc_vset;
  logic                           retire;
  logic                           head_valid;
  logic                           head_complete;
  logic                           head_fault;
  logic                           head_done;
  logic                           block;
  logic   [WINDOW-1:0]            complete_set;
  logic   [WINDOW-1:0]            issued_set;
  logic   [WINDOW-1:0][TAG_W-1:0] age;
  logic   [WINDOW-1:0]            barrier;
  logic                           wr0_free;

  // units
  logic   [ UNITS-1:0]            unit_ready;
  logic   [ UNITS-1:0]            unit_valid;
  eg_op_t [ UNITS-1:0]            unit_op;

  // permutation unit results, dropped in the flush cycle
  /* verilator lint_off UNUSEDSIGNAL */
  done_t                          perm_done;
  /* verilator lint_on UNUSEDSIGNAL */
  vrf_wr_t                        perm_wr;

  // register file writes, port 1 and the load half of port 0 from the arbiter here
  vrf_wr_t [VRF_WR_PORTS-1:0]     wr;

  // result
  logic                           res_valid;
  logic                           res_exc;
  logic                           ret_valid;

  // allocation
  // Issue and retire carry no reset gate, because every unit they feed takes the same reset in
  // that cycle. Only allocation waits for reset to end.
  assign block = trap_r || flush_pend_r || flush_r;
  assign o_insn_ready = i_rst_n && (count_r != CNT_W'(WINDOW)) && !block;
  assign alloc = i_insn_valid && o_insn_ready;
  assign alloc_done = i_insn.illegal || (i_insn.nops == '0) || (i_insn.unit == U_CSR) ||
                      (i_insn.unit == U_NONE);
  assign alloc_issues = !alloc_done;
  assign alloc_vset = (i_insn.unit == U_CSR) &&
                      ((i_insn.func == 8'(CSR_VSETVLI)) || (i_insn.func == 8'(CSR_VSETIVLI)) ||
                       (i_insn.func == 8'(CSR_VSETVL)));

  // the permutation unit leaves its write and done ungated in the flush cycle
  always_comb begin
    perm_done = i_perm_done;
    perm_done.valid = i_perm_done.valid && !flush_r;
    perm_wr = i_perm_wr;
    perm_wr.valid = i_perm_wr.valid && !flush_r;
  end

  assign wr[0] = i_wr0_pipes | o_wr0_ldu;
  assign wr[1] = o_wr1;

  // retire, with the head entry's flags picked by the one-hot head
  assign head_valid = |(valid_r & head_oh_r);
  assign head_complete = |(valid_r & complete_r & head_oh_r);
  assign head_fault = |(valid_r & fault_r & head_oh_r);

  // a memory completion of the head without a fault, a trimmed vl or a scalar retires in its own
  // cycle; the others pass through complete_r and the entry's fields first
  assign head_done = head_valid && i_mem_done.valid && (i_mem_done.tag == head_r) &&
      !i_mem_done.fault && !i_mem_done.trim && !i_mem_done.scalar_valid;
  assign retire = (head_complete || head_done) && (!res_valid || i_result_ready) && !block;

  // completion and progress events
  always_comb begin
    complete_set = '0;
    if (wr[0].valid && wr[0].last && valid_r[wr[0].tag]) begin
      complete_set[wr[0].tag] = 1'b1;
    end
    if (perm_done.valid && valid_r[perm_done.tag]) begin
      complete_set[perm_done.tag] = 1'b1;
    end
    if (i_mem_done.valid && valid_r[i_mem_done.tag]) begin
      complete_set[i_mem_done.tag] = 1'b1;
    end
  end

  // entry control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      complete_r <= '0;
      fault_r <= '0;
      checked_r <= '0;
      issued_r <= '0;
      trim_r <= '0;
      vxsat_r <= '0;
      is_mem_r <= '0;
      is_store_r <= '0;
      axi_r <= '0;
      fflags_r <= '0;
      head_r <= '0;
      head_oh_r <= WINDOW'(1);
      tail_r <= '0;
      count_r <= '0;
      trap_r <= 1'b0;
      flush_pend_r <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      // a retired fault holds everything behind it until the core has taken its result, since
      // the core still commits younger instructions up to that point
      trap_r <= (trap_r && !(res_valid && i_result_ready)) || (retire && head_fault);
      flush_pend_r <= trap_r && res_valid && i_result_ready;
      flush_r <= flush_pend_r;

      complete_r <= complete_r | complete_set;
      issued_r <= issued_r | issued_set;
      if (i_mem_checked_valid) begin
        checked_r[i_mem_checked_tag] <= 1'b1;
      end

      // write snoop
      for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
        if (wr[p].valid) begin
          fflags_r[wr[p].tag] <= fflags_r[wr[p].tag] | wr[p].fflags;
          vxsat_r[wr[p].tag]  <= vxsat_r[wr[p].tag] | wr[p].vxsat;
        end
      end

      // unit completion
      if (perm_done.valid && valid_r[perm_done.tag]) begin
        fault_r[perm_done.tag]  <= perm_done.fault;
        fflags_r[perm_done.tag] <= fflags_r[perm_done.tag] | perm_done.fflags;
        vxsat_r[perm_done.tag]  <= vxsat_r[perm_done.tag] | perm_done.vxsat;
      end
      if (i_mem_done.valid && valid_r[i_mem_done.tag]) begin
        fault_r[i_mem_done.tag]  <= i_mem_done.fault;
        trim_r[i_mem_done.tag]   <= i_mem_done.trim && !i_mem_done.fault;
        fflags_r[i_mem_done.tag] <= fflags_r[i_mem_done.tag] | i_mem_done.fflags;
        vxsat_r[i_mem_done.tag]  <= vxsat_r[i_mem_done.tag] | i_mem_done.vxsat;
        axi_r[i_mem_done.tag]    <= i_mem_done.axi;
      end

      if (alloc) begin
        valid_r[tail_r] <= 1'b1;
        complete_r[tail_r] <= alloc_done;
        fault_r[tail_r] <= i_insn.illegal;
        checked_r[tail_r] <= 1'b0;
        issued_r[tail_r] <= alloc_done;
        trim_r[tail_r] <= 1'b0;
        vxsat_r[tail_r] <= 1'b0;
        fflags_r[tail_r] <= '0;
        is_mem_r[tail_r] <= alloc_issues && is_mem_unit(i_insn.unit);
        is_store_r[tail_r] <= i_insn.unit == U_ST;
        axi_r[tail_r] <= 1'b0;
        tail_r <= tail_r + TAG_W'(1'b1);
      end
      if (retire) begin
        valid_r[head_r] <= 1'b0;
        head_r <= head_r + TAG_W'(1'b1);
        head_oh_r <= {head_oh_r[WINDOW-2:0], head_oh_r[WINDOW-1]};
      end
      count_r <= count_r + CNT_W'(alloc) - CNT_W'(retire);

      // everything left is younger than the faulting entry
      if (flush_r) begin
        valid_r <= '0;
        tail_r  <= head_r;
        count_r <= '0;
      end
    end
  end

  // program order of the entries: a row holds the entries older than its own, set when the
  // entry is allocated, and a new entry leaves every column as it is younger than all
  // stale bits of retired entries are masked by their valid bits and cleared on reuse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
    end else if (alloc) begin
      for (int unsigned t = 0; t < WINDOW; t++) begin
        older_r[t][tail_r] <= 1'b0;
      end
      older_r[tail_r] <= valid_r;
    end
  end

  // entry payload
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      insn_r[tail_r]  <= i_insn;
      cause_r[tail_r] <= i_insn.illegal ? CAUSE_ILLEGAL : CAUSE_NONE;
      elem_r[tail_r]  <= i_insn.vstart;
      tval_r[tail_r]  <= i_insn.illegal ? 64'(i_insn.bits) : '0;
      src_r[tail_r]   <= i_insn.illegal ? FSRC_ILLEGAL : FSRC_NONE;
      written_r[tail_r] <= '0;
      data_r[tail_r]  <= alloc_vset ? 64'(i_insn.new_vl) : i_insn.rs1;
    end
    if (perm_done.valid) begin
      if (perm_done.fault) begin
        cause_r[perm_done.tag] <= perm_done.cause;
        elem_r[perm_done.tag]  <= perm_done.elem;
        tval_r[perm_done.tag]  <= perm_done.tval;
        src_r[perm_done.tag]   <= perm_done.src;
        written_r[perm_done.tag] <= perm_done.written;
      end
      if (perm_done.scalar_valid) begin
        data_r[perm_done.tag] <= perm_done.scalar;
      end
    end
    if (i_mem_done.valid) begin
      if (i_mem_done.fault || i_mem_done.trim) begin
        cause_r[i_mem_done.tag] <= i_mem_done.fault ? i_mem_done.cause : CAUSE_NONE;
        elem_r[i_mem_done.tag]  <= i_mem_done.elem;
        tval_r[i_mem_done.tag]  <= i_mem_done.tval;
        src_r[i_mem_done.tag]   <= i_mem_done.src;
        written_r[i_mem_done.tag] <= i_mem_done.written;
      end
      if (i_mem_done.scalar_valid) begin
        data_r[i_mem_done.tag] <= i_mem_done.scalar;
      end
    end
  end

  // result message and architectural update
  aly_window_retire u_retire (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_retire        (retire),
      .i_insn          (insn_r[head_r]),
      .i_fault         (fault_r[head_r]),
      .i_cause         (cause_r[head_r]),
      .i_elem          (elem_r[head_r]),
      .i_tval          (tval_r[head_r]),
      .i_src           (src_r[head_r]),
      .i_written       (written_r[head_r]),
      .i_data          (data_r[head_r]),
      .i_fflags        (fflags_r[head_r] | (head_done ? i_mem_done.fflags : '0)),
      .i_trim          (trim_r[head_r]),
      .i_vxsat         (vxsat_r[head_r] || (head_done && i_mem_done.vxsat)),
      .i_mem           (is_mem_r[head_r]),
      .i_store         (is_store_r[head_r]),
      .i_axi           (axi_r[head_r] || (head_done && i_mem_done.axi)),
      .o_retire_valid  (ret_valid),
      .o_retire_set_vl (o_retire_set_vl),
      .o_retire_vtype  (o_retire_vtype),
      .o_retire_vl     (o_retire_vl),
      .o_retire_vstart (o_retire_vstart),
      .o_retire_vxsat  (o_retire_vxsat),
      .o_result_valid  (res_valid),
      .i_result_ready  (i_result_ready),
      .o_result_id     (o_result_id),
      .o_result_rd_kind(o_result_rd_kind),
      .o_result_rd     (o_result_rd),
      .o_result_data   (o_result_data),
      .o_result_fflags (o_result_fflags),
      .o_result_exc    (res_exc),
      .o_result_cause  (o_result_cause),
      .o_result_vstart (o_result_vstart),
      .o_result_tval   (o_result_tval),
      .o_result_src    (o_result_src),
      .o_result_written(o_result_written),
      .i_stamp         (i_stamp),
      .o_idx_valid     (o_idx_valid),
      .o_idx_store     (o_idx_store),
      .o_idx_latency   (o_idx_latency)
  );

  assign o_result_valid = res_valid;
  assign o_result_exc = res_exc;
  assign o_retire_valid = ret_valid;
  assign o_flush = flush_r && i_rst_n;
  assign o_window_empty = (count_r == '0) && !ret_valid && !block;
  assign o_oldest_valid = head_valid && !block;
  assign o_oldest_tag = head_r;
  assign o_store_pending = |(valid_r & is_store_r);
  assign o_head_fault = head_fault && !trap_r;

  // write barrier: an unchecked memory entry or a known fault holds younger writes, and so
  // does a retired fault until the flush has removed everything behind it
  always_comb begin
    logic [WINDOW-1:0] blocker;
    for (int unsigned t = 0; t < WINDOW; t++) begin
      blocker[t] = valid_r[t] && (fault_r[t] || (is_mem_r[t] && !checked_r[t] && !complete_r[t]));
    end
    for (int unsigned t = 0; t < WINDOW; t++) begin
      barrier[t] = |(older_r[t] & blocker);
      o_mem_clear[t] = valid_r[t] && !barrier[t] && !block;
    end
  end

  // store barrier: a store's TCM words may also follow older stores that the memory pipeline
  // reports as past their address walk, TCM only, unordered and without a fault, because one
  // store sequence in the bank queues keeps their words in order and cuts every later word at
  // a fault
  always_comb begin
    logic [WINDOW-1:0] holder;
    for (int unsigned t = 0; t < WINDOW; t++) begin
      holder[t] = valid_r[t] && (fault_r[t] ||
          (is_mem_r[t] && !checked_r[t] && !complete_r[t] && !i_store_chainable[t]));
    end
    for (int unsigned t = 0; t < WINDOW; t++) begin
      o_store_chain[t] = valid_r[t] && !(|(older_r[t] & holder)) && !block;
    end
  end

  // issue
  assign unit_ready[UQ_ALU]  = i_alu_ready;
  assign unit_ready[UQ_MUL]  = 1'b1;
  assign unit_ready[UQ_FPU]  = 1'b1;
  assign unit_ready[UQ_PERM] = i_perm_ready;
  assign unit_ready[UQ_MEM]  = i_mem_ready;

  aly_window_issue u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush_r),
      .i_block         (block),
      .i_alloc         (alloc),
      .i_alloc_tag     (tail_r),
      .i_alloc_insn    (i_insn),
      .i_alloc_issues  (alloc_issues),
      .i_entry_insn    (insn_r),
      .i_valid         (valid_r),
      .i_complete      (complete_r),
      .i_all_issued    (issued_r),
      .i_complete_set  (complete_set),
      .i_mem_done_valid(i_mem_done.valid),
      .i_mem_clear     (o_mem_clear),
      .i_head          (head_r),
      .i_head_oh       (head_oh_r),
      .i_older         (older_r),
      .i_retire        (retire),
      .o_issued_set    (issued_set),
      .o_rd            (o_rd),
      .i_v0            (i_v0),
      .i_v0_next       (i_v0_next),
      .i_wr            (wr),
      .i_wr0_load      (o_wr0_ldu.valid),
      .o_wr0_free      (wr0_free),
      .o_valid         (unit_valid),
      .o_op            (unit_op),
      .i_unit_ready    (unit_ready),
      .i_mul_div_busy  (i_mul_div_busy),
      .i_fpu_div_busy  (i_fpu_div_busy)
  );

  assign o_alu_valid = unit_valid[UQ_ALU];
  assign o_alu_op = unit_op[UQ_ALU];
  assign o_mul_valid = unit_valid[UQ_MUL];
  assign o_mul_op = unit_op[UQ_MUL];
  assign o_fpu_valid = unit_valid[UQ_FPU];
  assign o_fpu_op = unit_op[UQ_FPU];
  assign o_perm_valid = unit_valid[UQ_PERM];
  assign o_perm_op = unit_op[UQ_PERM];
  assign o_mem_valid = unit_valid[UQ_MEM];
  assign o_mem_op = unit_op[UQ_MEM];

  // write port 1
  aly_wp1_arb u_wp1_arb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_head    (head_r),
      .i_ldu_wr  (i_ldu_wr),
      .i_ldu_pair(i_ldu_pair),
      .i_perm_wr (perm_wr),
      .i_wr0_free(wr0_free),
      .o_ldu_gnt (o_ldu_wr_gnt),
      .o_pair_gnt(o_ldu_pair_gnt),
      .o_perm_gnt(o_perm_wr_gnt),
      .o_wr      (o_wr1),
      .o_wr0     (o_wr0_ldu)
  );

  // assertions

  // live entries run from the head in program order, and an entry behind a known fault is marked
  logic [WINDOW-1:0] live;
  logic [WINDOW-1:0] behind_fault;

  always_comb begin
    for (int unsigned t = 0; t < WINDOW; t++) begin
      age[t] = TAG_W'(t) - head_r;
    end
    for (int unsigned t = 0; t < WINDOW; t++) begin
      live[t] = CNT_W'(age[t]) < count_r;
      behind_fault[t] = 1'b0;
      for (int unsigned j = 0; j < WINDOW; j++) begin
        if (valid_r[j] && fault_r[j] && (age[j] < age[t])) begin
          behind_fault[t] = 1'b1;
        end
      end
    end
  end

  // the order matrix agrees with the distance from the head for every pair of live entries
  logic [WINDOW-1:0] order_wrong;

  always_comb begin
    for (int unsigned t = 0; t < WINDOW; t++) begin
      order_wrong[t] = 1'b0;
      for (int unsigned j = 0; j < WINDOW; j++) begin
        if (valid_r[t] && valid_r[j] && (older_r[t][j] != (age[j] < age[t]))) begin
          order_wrong[t] = 1'b1;
        end
      end
    end
  end

  a_order_matrix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_wrong == '0);

  logic retire_fault;
  logic trap_taken;

  assign retire_fault = retire && head_fault;
  assign trap_taken   = trap_r && res_valid && i_result_ready;

  a_live_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == live);
  a_head_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_oh_r == (WINDOW'(1) << head_r));

  // the proof tools take one expression per property, so implications are written out there
`ifndef FORMAL
  a_retire_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |=> head_r == $past(
      head_r
  ) + TAG_W'(1'b1));
  a_retire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |=> !valid_r[$past(head_r)]);
  for (genvar p = 0; p < VRF_WR_PORTS; p++) begin : g_precise_assert
    a_no_write_behind_fault :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr[p].valid && valid_r[wr[p].tag] |->
        !behind_fault[wr[p].tag] && !trap_r && !flush_pend_r && !flush_r);
  end
  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire |-> valid_r[head_r] && (complete_r[head_r] || head_done));
  a_no_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !valid_r[tail_r]);
  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_r |=> (valid_r == '0) && (count_r == '0));
  a_trap_after_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_fault |=> trap_r && res_valid && res_exc);
  a_no_retire_in_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trap_r |-> !retire);
  a_flush_after_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trap_taken |=> !retire ##1 flush_r);
  a_ldu_behind_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ldu_wr_gnt |-> o_mem_clear[i_ldu_wr.tag]);
  a_pair_completes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr0_ldu.valid |-> !o_wr0_ldu.last && o_ldu_wr_gnt && is_mem_r[o_wr0_ldu.tag]);
  // the last op of an instruction marks it issued, which ends its hold on later writers
  for (genvar u = 0; u < UNITS; u++) begin : g_issued_assert
    a_issued_on_last_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush_r)
      unit_valid[u] && unit_op[u].last && !flush_r |=> issued_r[$past(unit_op[u].tag)]);
  end
`else
  a_retire_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      retire
  ) || (head_r == $past(
      head_r
  ) + TAG_W'(1'b1)));
  a_retire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      retire
  ) || !valid_r[$past(
      head_r
  )]);
  for (genvar p = 0; p < VRF_WR_PORTS; p++) begin : g_precise_assert
    a_no_write_behind_fault :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wr[p].valid && valid_r[wr[p].tag]) ||
      (!behind_fault[wr[p].tag] && !trap_r && !flush_pend_r && !flush_r));
  end
  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !retire || (valid_r[head_r] && (complete_r[head_r] || head_done)));
  a_no_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc || !valid_r[tail_r]);
  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      flush_r
  ) || ((valid_r == '0) && (count_r == '0)));
  a_trap_after_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      retire_fault
  ) || (trap_r && res_valid && res_exc));
  a_no_retire_in_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !trap_r || !retire);
  a_flush_after_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(trap_taken) || !retire);
  a_flush_after_trap_2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(trap_taken, 2) || flush_r);
  a_ldu_behind_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_ldu_wr_gnt || o_mem_clear[i_ldu_wr.tag]);
  a_pair_completes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_wr0_ldu.valid || (!o_wr0_ldu.last && o_ldu_wr_gnt && is_mem_r[o_wr0_ldu.tag]));
`endif

endmodule

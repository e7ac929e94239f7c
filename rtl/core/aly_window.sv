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

    // register file
    output vrf_rd_t [VRF_RD_PORTS-1:0] o_rd,
    input  logic    [        VLEN-1:0] i_v0,
    input  vrf_wr_t [VRF_WR_PORTS-1:0] i_wr,

    // execution units
    output logic               o_alu_valid,
    output eg_op_t             o_alu_op,
    input  logic               i_alu_ready,
    output logic               o_mul_valid,
    output eg_op_t             o_mul_op,
    input  logic               i_mul_ready,
    input  logic   [LAT_W-1:0] i_mul_lat,
    output logic               o_fpu_valid,
    output eg_op_t             o_fpu_op,
    input  logic               i_fpu_ready,
    input  logic   [LAT_W-1:0] i_fpu_lat,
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
    output logic              o_oldest_valid,
    output logic [ TAG_W-1:0] o_oldest_tag,

    // write port 1
    input  vrf_wr_t i_ldu_wr,
    output logic    o_ldu_wr_gnt,
    input  vrf_wr_t i_perm_wr,
    output logic    o_perm_wr_gnt,
    output vrf_wr_t o_wr1,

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
  insn_t    [     WINDOW-1:0]                   insn_r;
  logic     [     WINDOW-1:0]                   valid_r;
  logic     [     WINDOW-1:0]                   complete_r;
  logic     [     WINDOW-1:0]                   fault_r;
  logic     [     WINDOW-1:0]                   checked_r;
  logic     [     WINDOW-1:0]                   issued_r;
  logic     [     WINDOW-1:0]                   trim_r;
  logic     [     WINDOW-1:0]                   vxsat_r;
  logic     [     WINDOW-1:0]                   is_mem_r;
  logic     [     WINDOW-1:0]                   is_store_r;
  logic     [     WINDOW-1:0]                   axi_r;
  logic     [     WINDOW-1:0][             4:0] fflags_r;
  cause_e   [     WINDOW-1:0]                   cause_r;
  logic     [     WINDOW-1:0][        VL_W-1:0] elem_r;
  logic     [     WINDOW-1:0][            63:0] tval_r;
  logic     [     WINDOW-1:0][            63:0] data_r;

  logic     [      TAG_W-1:0]                   head_r;
  logic     [      TAG_W-1:0]                   tail_r;
  logic     [      CNT_W-1:0]                   count_r;
  logic                                         trap_r;
  logic                                         flush_pend_r;
  logic                                         flush_r;

  // result and retire outputs
  logic                                         res_valid_r;
  logic     [    CP_ID_W-1:0]                   res_id_r;
  rd_kind_e                                     res_rd_kind_r;
  logic     [            4:0]                   res_rd_r;
  logic     [           63:0]                   res_data_r;
  logic     [            4:0]                   res_fflags_r;
  logic                                         res_exc_r;
  cause_e                                       res_cause_r;
  logic     [       VL_W-1:0]                   res_vstart_r;
  logic     [           63:0]                   res_tval_r;
  logic                                         ret_valid_r;
  logic                                         ret_set_vl_r;
  vtype_t                                       ret_vtype_r;
  logic     [       VL_W-1:0]                   ret_vl_r;
  logic     [       VL_W-1:0]                   ret_vstart_r;
  logic                                         ret_vxsat_r;

  logic                                         alloc;
  logic                                         alloc_done;
  logic                                         alloc_issues;
  logic                                         alloc_vset;
  logic     [            2:0]                   alloc_queue;
  logic                                         retire;
  logic                                         block;
  logic     [     WINDOW-1:0]                   complete_set;
  logic     [     WINDOW-1:0]                   issued_set;
  logic     [     WINDOW-1:0][       TAG_W-1:0] age;
  logic     [     WINDOW-1:0]                   barrier;

  // issue queues
  logic     [      UNITS-1:0]                   uq_push;
  logic     [      UNITS-1:0]                   uq_pop;
  logic     [      UNITS-1:0]                   uq_valid;
  logic     [      UNITS-1:0][       TAG_W-1:0] uq_tag;
  cand_t    [      UNITS-1:0]                   cand;
  logic     [      UNITS-1:0]                   sb_ready;
  logic     [      UNITS-1:0]                   unit_ready;
  logic     [      UNITS-1:0]                   req;
  logic     [      UNITS-1:0]                   pre_req;
  logic     [      UNITS-1:0]                   port_fit;
  logic     [      UNITS-1:0][      PORT_W-1:0] port_base;
  logic     [      UNITS-1:0][      PORT_W-1:0] port_need;
  logic     [      UNITS-1:0][       UNITS-1:0] older;
  logic     [      UNITS-1:0]                   issue;
  logic     [      UNITS-1:0]                   drop;
  logic     [FIXED_UNITS-1:0]                   slot_ok;
  logic     [FIXED_UNITS-1:0][       LAT_W-1:0] lat;
  logic     [FIXED_UNITS-1:0][ FIXED_UNITS-1:0] fixed_older;
  eg_op_t   [      UNITS-1:0]                   op;
  logic     [      UNITS-1:0]                   last;
  logic     [      UNITS-1:0]                   eg_done;
  logic     [      UNITS-1:0]                   active;
  logic     [      UNITS-1:0]                   more;
  logic     [      UNITS-1:0][     CHUNK_W-1:0] next_chunk;
  logic     [      UNITS-1:0]                   hollow;
  logic     [      UNITS-1:0]                   skip;
  logic     [      UNITS-1:0]                   mask_ready;
  logic     [      UNITS-1:0][MAX_ELEMS_EG-1:0] elem_en;
  logic     [      UNITS-1:0][MAX_ELEMS_EG-1:0] mask_bits;

  // allocation
  // nothing issues, allocates or retires while reset is asserted
  assign block = trap_r || flush_pend_r || flush_r || !i_rst_n;
  assign o_insn_ready = i_rst_n && (count_r != CNT_W'(WINDOW)) && !block;
  assign alloc = i_insn_valid && o_insn_ready;
  assign alloc_done = i_insn.illegal || (i_insn.nops == '0) || (i_insn.unit == U_CSR) ||
                      (i_insn.unit == U_NONE);
  assign alloc_issues = !alloc_done;
  assign alloc_vset = (i_insn.unit == U_CSR) &&
                      ((i_insn.func == 8'(CSR_VSETVLI)) || (i_insn.func == 8'(CSR_VSETIVLI)) ||
                       (i_insn.func == 8'(CSR_VSETVL)));
  assign alloc_queue = unit_queue(i_insn.unit);

  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      uq_push[u] = alloc && alloc_issues && (alloc_queue == 3'(u));
    end
  end

  // retire
  assign retire = valid_r[head_r] && complete_r[head_r] && (!res_valid_r || i_result_ready) &&
                  !block;

  // completion and progress events
  always_comb begin
    complete_set = '0;
    issued_set   = '0;
    if (i_wr[0].valid && i_wr[0].last && valid_r[i_wr[0].tag]) begin
      complete_set[i_wr[0].tag] = 1'b1;
    end
    if (i_perm_done.valid && valid_r[i_perm_done.tag]) begin
      complete_set[i_perm_done.tag] = 1'b1;
    end
    if (i_mem_done.valid && valid_r[i_mem_done.tag]) begin
      complete_set[i_mem_done.tag] = 1'b1;
    end
    for (int unsigned u = 0; u < UNITS; u++) begin
      if (issue[u] && last[u]) begin
        issued_set[cand[u].tag] = 1'b1;
      end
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
      tail_r <= '0;
      count_r <= '0;
      trap_r <= 1'b0;
      flush_pend_r <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      // a retired fault holds everything behind it until the core has taken its result, since
      // the core still commits younger instructions up to that point
      trap_r <= (trap_r && !(res_valid_r && i_result_ready)) || (retire && fault_r[head_r]);
      flush_pend_r <= trap_r && res_valid_r && i_result_ready;
      flush_r <= flush_pend_r;

      complete_r <= complete_r | complete_set;
      issued_r <= issued_r | issued_set;
      if (i_mem_checked_valid) begin
        checked_r[i_mem_checked_tag] <= 1'b1;
      end

      // write snoop
      for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
        if (i_wr[p].valid) begin
          fflags_r[i_wr[p].tag] <= fflags_r[i_wr[p].tag] | i_wr[p].fflags;
          vxsat_r[i_wr[p].tag]  <= vxsat_r[i_wr[p].tag] | i_wr[p].vxsat;
        end
      end

      // unit completion
      if (i_perm_done.valid && valid_r[i_perm_done.tag]) begin
        fault_r[i_perm_done.tag]  <= i_perm_done.fault;
        fflags_r[i_perm_done.tag] <= fflags_r[i_perm_done.tag] | i_perm_done.fflags;
        vxsat_r[i_perm_done.tag]  <= vxsat_r[i_perm_done.tag] | i_perm_done.vxsat;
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

  // entry payload
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      insn_r[tail_r]  <= i_insn;
      cause_r[tail_r] <= i_insn.illegal ? CAUSE_ILLEGAL : CAUSE_NONE;
      elem_r[tail_r]  <= i_insn.vstart;
      tval_r[tail_r]  <= i_insn.illegal ? 64'(i_insn.bits) : '0;
      data_r[tail_r]  <= alloc_vset ? 64'(i_insn.new_vl) : i_insn.rs1;
    end
    if (i_perm_done.valid) begin
      if (i_perm_done.fault) begin
        cause_r[i_perm_done.tag] <= i_perm_done.cause;
        elem_r[i_perm_done.tag]  <= i_perm_done.elem;
        tval_r[i_perm_done.tag]  <= i_perm_done.tval;
      end
      if (i_perm_done.scalar_valid) begin
        data_r[i_perm_done.tag] <= i_perm_done.scalar;
      end
    end
    if (i_mem_done.valid) begin
      if (i_mem_done.fault || i_mem_done.trim) begin
        cause_r[i_mem_done.tag] <= i_mem_done.fault ? i_mem_done.cause : CAUSE_NONE;
        elem_r[i_mem_done.tag]  <= i_mem_done.elem;
        tval_r[i_mem_done.tag]  <= i_mem_done.tval;
      end
      if (i_mem_done.scalar_valid) begin
        data_r[i_mem_done.tag] <= i_mem_done.scalar;
      end
    end
  end

  // result message and architectural update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= retire;
      if (retire) begin
        res_valid_r <= 1'b1;
      end else if (i_result_ready) begin
        res_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) begin
      // only the fields that reach the result and the architectural state are read
      /* verilator lint_off UNUSEDSIGNAL */
      insn_t insn;
      /* verilator lint_on UNUSEDSIGNAL */
      logic  vset;
      insn = insn_r[head_r];
      vset = (insn.unit == U_CSR) && !insn.illegal &&
             ((insn.func == 8'(CSR_VSETVLI)) || (insn.func == 8'(CSR_VSETIVLI)) ||
              (insn.func == 8'(CSR_VSETVL)));
      res_id_r <= insn.id;
      res_rd_kind_r <= insn.rd_kind;
      res_rd_r <= insn.rd;
      res_data_r <= data_r[head_r];
      res_fflags_r <= fflags_r[head_r];
      res_exc_r <= fault_r[head_r];
      res_cause_r <= fault_r[head_r] ? cause_r[head_r] : CAUSE_NONE;
      res_vstart_r <= fault_r[head_r] ? elem_r[head_r] : '0;
      res_tval_r <= fault_r[head_r] ? tval_r[head_r] : '0;
      ret_set_vl_r <= (vset || trim_r[head_r]) && !fault_r[head_r];
      ret_vtype_r <= vset ? insn.new_vtype : insn.vtype;
      ret_vl_r <= vset ? insn.new_vl : (trim_r[head_r] ? elem_r[head_r] : insn.vl);
      ret_vstart_r <= fault_r[head_r] ? elem_r[head_r] : '0;
      ret_vxsat_r <= vxsat_r[head_r];
    end
  end

  // indexed access latency
  logic               idx_valid_r;
  logic               idx_store_r;
  logic [STAMP_W-1:0] idx_latency_r;
  logic               head_indexed;

  assign head_indexed = (insn_r[head_r].mem_mode == MM_IDX_UNORD) ||
      (insn_r[head_r].mem_mode == MM_IDX_ORD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idx_valid_r <= 1'b0;
    end else begin
      idx_valid_r <= retire && is_mem_r[head_r] && head_indexed && !fault_r[head_r] &&
          !axi_r[head_r];
    end
  end

  // the result reaches the core in the cycle after retire, hence the one
  always_ff @(posedge i_clk) begin
    if (retire) begin
      idx_store_r   <= is_store_r[head_r];
      idx_latency_r <= i_stamp - insn_r[head_r].stamp + STAMP_W'(1'b1);
    end
  end

  assign o_idx_valid = idx_valid_r;
  assign o_idx_store = idx_store_r;
  assign o_idx_latency = idx_latency_r;

  assign o_result_valid = res_valid_r && i_rst_n;
  assign o_result_id = res_id_r;
  assign o_result_rd_kind = res_rd_kind_r;
  assign o_result_rd = res_rd_r;
  assign o_result_data = res_data_r;
  assign o_result_fflags = res_fflags_r;
  assign o_result_exc = res_exc_r;
  assign o_result_cause = res_cause_r;
  assign o_result_vstart = res_vstart_r;
  assign o_result_tval = res_tval_r;
  assign o_retire_valid = ret_valid_r && i_rst_n;
  assign o_retire_set_vl = ret_set_vl_r;
  assign o_retire_vtype = ret_vtype_r;
  assign o_retire_vl = ret_vl_r;
  assign o_retire_vstart = ret_vstart_r;
  assign o_retire_vxsat = ret_vxsat_r;
  assign o_flush = flush_r && i_rst_n;
  assign o_window_empty = (count_r == '0) && !ret_valid_r && !block;
  assign o_oldest_valid = valid_r[head_r] && !block;
  assign o_oldest_tag = head_r;
  assign o_store_pending = |(valid_r & is_store_r);
  assign o_head_fault = valid_r[head_r] && fault_r[head_r] && !trap_r;

  // write barrier: an unchecked memory entry or a known fault holds younger writes, and so
  // does a retired fault until the flush has removed everything behind it
  always_comb begin
    logic [WINDOW-1:0] blocker;
    for (int unsigned t = 0; t < WINDOW; t++) begin
      age[t] = TAG_W'(t) - head_r;
      blocker[t] = valid_r[t] && (fault_r[t] || (is_mem_r[t] && !checked_r[t] && !complete_r[t]));
    end
    for (int unsigned t = 0; t < WINDOW; t++) begin
      barrier[t] = 1'b0;
      for (int unsigned j = 0; j < WINDOW; j++) begin
        if (blocker[j] && (age[j] < age[t])) begin
          barrier[t] = 1'b1;
        end
      end
      o_mem_clear[t] = valid_r[t] && !barrier[t] && !block;
    end
  end

  // issue queues and op sequencers
  for (genvar u = 0; u < UNITS; u++) begin : g_queue
    aly_window_uq u_queue (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_flush   (flush_r),
        .i_push    (uq_push[u]),
        .i_push_tag(tail_r),
        .i_pop     (uq_pop[u]),
        .o_valid   (uq_valid[u]),
        .o_tag     (uq_tag[u])
    );

    aly_issue_seq u_seq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (flush_r),
        .i_load_valid(uq_valid[u]),
        .i_load_tag  (uq_tag[u]),
        .i_load_insn (insn_r[uq_tag[u]]),
        .o_load_pop  (uq_pop[u]),
        .i_issue     (issue[u]),
        .i_drop      (drop[u]),
        .i_skip      (skip[u]),
        .i_active    (active[u]),
        .i_more      (more[u]),
        .i_next_chunk(next_chunk[u]),
        .o_cand      (cand[u]),
        .o_last      (last[u]),
        .o_eg_done   (eg_done[u])
    );

    aly_window_elem u_elem (
        .i_kidx     (cand[u].kidx),
        .i_wsew     (cand[u].wsew),
        .i_bits     (cand[u].bits),
        .i_evl      (cand[u].evl),
        .i_vstart   (cand[u].vstart),
        .i_vm       (cand[u].vm || v0_operand(cand[u].unit, cand[u].func)),
        .i_v0       (i_v0),
        .o_elem_en  (elem_en[u]),
        .o_mask_bits(mask_bits[u])
    );

    assign active[u] = elem_en[u] != '0;

    // only indexed accesses pass over chunks without an active element
    if (u == UQ_MEM) begin : g_skip
      aly_window_skip u_skip (
          .i_chunk (cand[u].kidx),
          .i_wsew  (cand[u].wsew),
          .i_evl   (cand[u].evl),
          .i_vstart(cand[u].vstart),
          .i_vm    (cand[u].vm),
          .i_v0    (i_v0),
          .o_more  (more[u]),
          .o_next  (next_chunk[u])
      );
    end else begin : g_no_skip
      assign more[u] = 1'b0;
      assign next_chunk[u] = '0;
    end
  end

  aly_scoreboard u_scoreboard (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush_r),
      .i_alloc       (alloc),
      .i_alloc_tag   (tail_r),
      .i_alloc_insn  (i_insn),
      .i_alloc_issues(alloc_issues),
      .i_valid       (valid_r),
      .i_complete    (complete_r),
      .i_all_issued  (issued_r),
      .i_complete_set(complete_set),
      .i_wr          (i_wr),
      .i_issue       (issue),
      .i_cand        (cand),
      .i_last        (last),
      .i_retire      (retire),
      .i_retire_tag  (head_r),
      .o_ready       (sb_ready),
      .o_mask_ready  (mask_ready)
  );

  // issue decision
  assign unit_ready[UQ_ALU]  = i_alu_ready;
  assign unit_ready[UQ_MUL]  = i_mul_ready;
  assign unit_ready[UQ_FPU]  = i_fpu_ready;
  assign unit_ready[UQ_PERM] = i_perm_ready;
  assign unit_ready[UQ_MEM]  = i_mem_ready;

  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      logic barrier_ok;
      barrier_ok = (u == UQ_MEM) || o_mem_clear[cand[u].tag];

      pre_req[u] = cand[u].valid && barrier_ok && unit_ready[u] && !block &&
                   !complete_r[cand[u].tag];

      // an op without an active element is passed over once the mask is final, in place of an
      // issue; it is kept out of the port request because the enables come late in the cycle
      hollow[u] = cand[u].sparse && !cand[u].lone && !active[u];
      skip[u] = cand[u].valid && hollow[u] && mask_ready[u] && !block && !complete_r[cand[u].tag];
      req[u] = pre_req[u] && sb_ready[u] && !hollow[u];
      drop[u] = cand[u].valid && complete_r[cand[u].tag];
      port_need[u] = PORT_W'(cand[u].src[SLOT_VS1].valid) + PORT_W'(cand[u].src[SLOT_VS2].valid) +
                     PORT_W'(cand[u].src[SLOT_VD].valid);
      for (int unsigned v = 0; v < UNITS; v++) begin
        older[u][v] = (v != u) && ((cand[v].tag - head_r) < (cand[u].tag - head_r));
      end
    end
    for (int unsigned u = 0; u < FIXED_UNITS; u++) begin
      for (int unsigned v = 0; v < FIXED_UNITS; v++) begin
        fixed_older[u][v] = older[u][v];
      end
    end
  end

  assign lat[UQ_ALU] = LAT_W'(LAT_ALU);
  assign lat[UQ_MUL] = i_mul_lat;
  assign lat[UQ_FPU] = i_fpu_lat;

  aly_wresv u_wresv (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush_r),
      .i_req     (req[FIXED_UNITS-1:0]),
      .i_lat     (lat),
      .i_older   (fixed_older),
      .i_issue   (issue[FIXED_UNITS-1:0]),
      .i_wr_valid(i_wr[0].valid),
      .o_slot_ok (slot_ok)
  );

  // read ports are placed before the hazard checks resolve, so the register file sees its
  // read addresses early in the cycle; an older queue that then stalls leaves its ports idle
  aly_rdport_alloc u_rdport_alloc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (pre_req),
      .i_ports(port_need),
      .i_older(older),
      .o_grant(port_fit),
      .o_base (port_base)
  );

  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      issue[u] = req[u] && port_fit[u] && ((u >= FIXED_UNITS) || slot_ok[u]);
    end
  end

  // EG ops
  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      logic [PORT_W-1:0] next_port;
      op[u] = '0;
      op[u].tag = cand[u].tag;
      // memory ops carry their chunk, the fields of a chunk follow each other from field 0
      op[u].idx = cand[u].mem ? cand[u].kidx : cand[u].idx;
      op[u].first = cand[u].fresh;
      op[u].last = last[u];
      op[u].unit = cand[u].unit;
      op[u].func = cand[u].func;
      op[u].sew = cand[u].sew;
      op[u].lmul = cand[u].lmul;
      op[u].ext_log2 = cand[u].ext_log2;
      op[u].vxrm = cand[u].vxrm;
      op[u].frm = cand[u].frm;
      op[u].vm = cand[u].vm;
      op[u].scalar = cand[u].scalar;
      op[u].scalar2 = cand[u].scalar2;
      op[u].elem_en = elem_en[u];
      op[u].mask_bits = mask_bits[u];
      op[u].wr = cand[u].dst.valid;
      op[u].dst.eg = cand[u].dst.eg;
      op[u].dst.mode = cand[u].dst.mode;
      op[u].dst.half = cand[u].dst.half;
      op[u].dst.midx = cand[u].dst.midx;
      op[u].dst.eg_done = eg_done[u];
      op[u].vl = cand[u].vl;
      op[u].vstart = cand[u].vstart;
      op[u].mem_mode = cand[u].mem_mode;
      op[u].mem_eew = cand[u].mem_eew;
      op[u].idx_eew = cand[u].idx_eew;
      op[u].nf = cand[u].nf;

      // operands take consecutive ports from the queue's base
      next_port = port_base[u];
      op[u].opa.valid = cand[u].src[SLOT_VS2].valid;
      op[u].opa.port = next_port;
      next_port = next_port + PORT_W'(cand[u].src[SLOT_VS2].valid);
      op[u].opb.valid = cand[u].src[SLOT_VS1].valid;
      op[u].opb.port = next_port;
      next_port = next_port + PORT_W'(cand[u].src[SLOT_VS1].valid);
      op[u].opc.valid = cand[u].src[SLOT_VD].valid;
      op[u].opc.port = next_port;
    end
  end

  // read requests
  always_comb begin
    o_rd = '0;
    for (int unsigned u = 0; u < UNITS; u++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        opnd_sel_t sel;
        case (s)
          SLOT_VS1: sel = op[u].opb;
          SLOT_VS2: sel = op[u].opa;
          default:  sel = op[u].opc;
        endcase
        if (port_fit[u] && sel.valid) begin
          o_rd[sel.port].valid = issue[u];
          o_rd[sel.port].eg = cand[u].src[s].eg;
          o_rd[sel.port].spread = cand[u].src[s].shift;
          o_rd[sel.port].part = cand[u].src[s].part;
        end
      end
    end
  end

  assign o_alu_valid = issue[UQ_ALU];
  assign o_alu_op = op[UQ_ALU];
  assign o_mul_valid = issue[UQ_MUL];
  assign o_mul_op = op[UQ_MUL];
  assign o_fpu_valid = issue[UQ_FPU];
  assign o_fpu_op = op[UQ_FPU];
  assign o_perm_valid = issue[UQ_PERM];
  assign o_perm_op = op[UQ_PERM];
  assign o_mem_valid = issue[UQ_MEM];
  assign o_mem_op = op[UQ_MEM];

  // write port 1
  aly_wp1_arb u_wp1_arb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_head    (head_r),
      .i_ldu_wr  (i_ldu_wr),
      .i_perm_wr (i_perm_wr),
      .o_ldu_gnt (o_ldu_wr_gnt),
      .o_perm_gnt(o_perm_wr_gnt),
      .o_wr      (o_wr1)
  );

  // assertions

  // live entries run from the head in program order, and an entry behind a known fault is marked
  logic [WINDOW-1:0] live;
  logic [WINDOW-1:0] behind_fault;

  always_comb begin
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

  logic retire_fault;
  logic trap_taken;
  logic result_held;

  assign retire_fault = retire && fault_r[head_r];
  assign trap_taken   = trap_r && res_valid_r && i_result_ready;
  assign result_held  = res_valid_r && !i_result_ready;

  a_live_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == live);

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
      i_wr[p].valid && valid_r[i_wr[p].tag] |->
        !behind_fault[i_wr[p].tag] && !trap_r && !flush_pend_r && !flush_r);
  end
  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire |-> valid_r[head_r] && complete_r[head_r]);
  a_no_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !valid_r[tail_r]);
  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_r |=> (valid_r == '0) && (count_r == '0));
  a_trap_after_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_fault |=> trap_r && res_valid_r && res_exc_r);
  a_no_retire_in_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trap_r |-> !retire);
  a_flush_after_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trap_taken |=> !retire ##1 flush_r);
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_held |=> res_valid_r && $stable(
      res_id_r
  ));
  a_ldu_behind_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ldu_wr_gnt |-> o_mem_clear[i_ldu_wr.tag]);
  for (genvar u = 0; u < UNITS; u++) begin : g_issue_assert
    a_issue_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue[u] |-> cand[u].valid && sb_ready[u] && valid_r[cand[u].tag] && !complete_r[cand[u].tag]);
    if (u != UQ_MEM) begin : g_barrier
      a_issue_barrier :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issue[u] |-> o_mem_clear[cand[u].tag]);
    end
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
      !(i_wr[p].valid && valid_r[i_wr[p].tag]) ||
      (!behind_fault[i_wr[p].tag] && !trap_r && !flush_pend_r && !flush_r));
  end
  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !retire || (valid_r[head_r] && complete_r[head_r]));
  a_no_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc || !valid_r[tail_r]);
  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      flush_r
  ) || ((valid_r == '0) && (count_r == '0)));
  a_trap_after_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      retire_fault
  ) || (trap_r && res_valid_r && res_exc_r));
  a_no_retire_in_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !trap_r || !retire);
  a_flush_after_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(trap_taken) || !retire);
  a_flush_after_trap_2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(trap_taken, 2) || flush_r);
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      result_held
  ) || (res_valid_r && (res_id_r == $past(
      res_id_r
  ))));
  a_ldu_behind_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_ldu_wr_gnt || o_mem_clear[i_ldu_wr.tag]);
  for (genvar u = 0; u < UNITS; u++) begin : g_issue_assert
    a_issue_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !issue[u] ||
      (cand[u].valid && sb_ready[u] && valid_r[cand[u].tag] && !complete_r[cand[u].tag]));
    if (u != UQ_MEM) begin : g_barrier
      a_issue_barrier :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !issue[u] || o_mem_clear[cand[u].tag]);
    end
  end
`endif

endmodule

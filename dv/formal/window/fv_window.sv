module fv_window
  import aly_pkg::*;
  import aly_window_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_insn_valid,
    input insn_t                        i_insn,
    input logic                         i_result_ready,
    input logic    [          VLEN-1:0] i_v0_write,
    input vrf_wr_t                      i_wr0,
    input logic                         i_alu_ready,
    input logic                         i_mul_div_busy,
    input logic                         i_fpu_div_busy,
    input logic                         i_perm_ready,
    input logic                         i_mem_ready,
    input done_t                        i_perm_done,
    input done_t                        i_mem_done,
    input logic                         i_mem_checked_valid,
    input logic    [         TAG_W-1:0] i_mem_checked_tag,
    input vrf_wr_t                      i_ldu_wr,
    input vrf_wr_t                      i_perm_wr,
    input logic    [       STAMP_W-1:0] i_stamp
);

  logic                                retire_valid;
  logic                                retire_set_vl;
  vtype_t                              retire_vtype;
  logic     [                VL_W-1:0] retire_vl;
  logic     [                VL_W-1:0] retire_vstart;
  logic                                retire_vxsat;
  logic                                flush;
  logic                                window_empty;
  logic                                insn_ready;
  logic                                result_valid;
  logic     [             CP_ID_W-1:0] result_id;
  rd_kind_e                            result_rd_kind;
  logic     [                     4:0] result_rd;
  logic     [                    63:0] result_data;
  logic     [                     4:0] result_fflags;
  logic                                result_exc;
  cause_e                              result_cause;
  logic     [                VL_W-1:0] result_vstart;
  logic     [                    63:0] result_tval;
  vrf_rd_t  [        VRF_RD_PORTS-1:0] rd;
  logic                                alu_valid;
  eg_op_t                              alu_op;
  logic                                mul_valid;
  eg_op_t                              mul_op;
  logic                                fpu_valid;
  eg_op_t                              fpu_op;
  logic                                perm_valid;
  eg_op_t                              perm_op;
  logic                                mem_valid;
  eg_op_t                              mem_op;
  logic     [              WINDOW-1:0] mem_clear;
  logic                                oldest_valid;
  logic     [               TAG_W-1:0] oldest_tag;
  logic                                ldu_wr_gnt;
  logic                                perm_wr_gnt;
  vrf_wr_t                             wr1;
  logic                                store_pending;
  logic                                head_fault;
  vrf_wr_t  [        VRF_WR_PORTS-1:0] wr;
  logic                                idx_valid;
  logic                                idx_store;
  logic     [                    15:0] idx_latency;
  logic     [                VLEN-1:0] v0_r;
  logic     [                VLEN-1:0] v0_next;

  aly_window u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_insn_valid       (i_insn_valid),
      .i_insn             (i_insn),
      .o_insn_ready       (insn_ready),
      .o_retire_valid     (retire_valid),
      .o_retire_set_vl    (retire_set_vl),
      .o_retire_vtype     (retire_vtype),
      .o_retire_vl        (retire_vl),
      .o_retire_vstart    (retire_vstart),
      .o_retire_vxsat     (retire_vxsat),
      .o_flush            (flush),
      .o_window_empty     (window_empty),
      .o_result_valid     (result_valid),
      .i_result_ready     (i_result_ready),
      .o_result_id        (result_id),
      .o_result_rd_kind   (result_rd_kind),
      .o_result_rd        (result_rd),
      .o_result_data      (result_data),
      .o_result_fflags    (result_fflags),
      .o_result_exc       (result_exc),
      .o_result_cause     (result_cause),
      .o_result_vstart    (result_vstart),
      .o_result_tval      (result_tval),
      .o_rd               (rd),
      .i_v0               (v0_r),
      .i_v0_next          (v0_next),
      .i_wr0_pipes        (i_wr0),
      .o_alu_valid        (alu_valid),
      .o_alu_op           (alu_op),
      .i_alu_ready        (i_alu_ready),
      .o_mul_valid        (mul_valid),
      .o_mul_op           (mul_op),
      .i_mul_div_busy     (i_mul_div_busy),
      .o_fpu_valid        (fpu_valid),
      .o_fpu_op           (fpu_op),
      .i_fpu_div_busy     (i_fpu_div_busy),
      .o_perm_valid       (perm_valid),
      .o_perm_op          (perm_op),
      .i_perm_ready       (i_perm_ready),
      .o_mem_valid        (mem_valid),
      .o_mem_op           (mem_op),
      .i_mem_ready        (i_mem_ready),
      .i_perm_done        (i_perm_done),
      .i_mem_done         (i_mem_done),
      .i_mem_checked_valid(i_mem_checked_valid),
      .i_mem_checked_tag  (i_mem_checked_tag),
      .o_mem_clear        (mem_clear),
      .i_store_chainable  ('0),
      .o_store_chain      (),
      .o_oldest_valid     (oldest_valid),
      .o_oldest_tag       (oldest_tag),
      .i_ldu_wr           (i_ldu_wr),
      .o_ldu_wr_gnt       (ldu_wr_gnt),
      .i_ldu_pair         ('0),
      .o_ldu_pair_gnt     (),
      .i_perm_wr          (i_perm_wr),
      .o_perm_wr_gnt      (perm_wr_gnt),
      .o_wr1              (wr1),
      .o_wr0_ldu          (),
      .o_store_pending    (store_pending),
      .o_head_fault       (head_fault),
      .i_stamp            (i_stamp),
      .o_idx_valid        (idx_valid),
      .o_idx_store        (idx_store),
      .o_idx_latency      (idx_latency)
  );

  // write port 1 is the window's own arbiter output, as in the top level
  assign wr[0] = i_wr0;
  assign wr[1] = wr1;

  // the v0 shadow changes only in the cycle after a write to one of its EGs, to any value, and
  // starts from any value
  logic v0_written;

  assign v0_written = (wr[0].valid && (wr[0].dst.eg < EG_IDX_W'(EGS_PER_REG))) ||
                      (wr[1].valid && (wr[1].dst.eg < EG_IDX_W'(EGS_PER_REG)));

  assign v0_next = v0_written ? i_v0_write : v0_r;

  always_ff @(posedge i_clk) begin
    v0_r <= v0_next;
  end

  // ops in the fixed pipes, by cycles left to their write; an op without a register write
  // leaves its slot empty
  localparam int unsigned PIPE_SLOTS = 8;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             last;
    vrf_dst_t         dst;
  } pipe_op_t;

  pipe_op_t [PIPE_SLOTS-1:0] pipe_r;
  pipe_op_t [PIPE_SLOTS-1:0] pipe_set;

  always_comb begin
    pipe_set = pipe_r;
    if (alu_valid && i_alu_ready) begin
      pipe_set[LAT_ALU] = '{valid: alu_op.wr, tag: alu_op.tag, last: alu_op.last, dst: alu_op.dst};
    end
    if (mul_valid) begin
      pipe_set[3'(mul_latency(mul_op.func, mul_op.sew))] =
          '{valid: mul_op.wr, tag: mul_op.tag, last: mul_op.last, dst: mul_op.dst};
    end
    if (fpu_valid) begin
      pipe_set[3'(fpu_latency(fpu_op.func, fpu_op.sew))] =
          '{valid: fpu_op.wr, tag: fpu_op.tag, last: fpu_op.last, dst: fpu_op.dst};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || u_dut.u_issue.i_flush) begin
      pipe_r <= '0;
    end else begin
      pipe_r <= pipe_set >> $bits(pipe_op_t);
    end
  end

  // reset for the first three cycles and never again, because the window's proof forms look
  // two cycles back and are not disabled by an earlier reset
  logic [1:0] start_r = 2'd0;

  always_ff @(posedge i_clk) begin
    if (start_r != 2'd3) start_r <= start_r + 2'd1;
  end

  always_comb begin
    assume (i_rst_n == (start_r == 2'd3));
  end

  // an entry that has issued and not completed
  function automatic logic open_tag(logic [TAG_W-1:0] tag);
    return u_dut.valid_r[tag] && u_dut.issued_r[tag] && !u_dut.complete_r[tag];
  endfunction

  function automatic logic entry_of(logic [TAG_W-1:0] tag, unit_e unit);
    return open_tag(tag) && u_dut.insn_r[tag].unit == unit;
  endfunction

  function automatic logic group_fits(grp_t group);
    return !group.valid || (7'(group.base) + 7'(group.count) <= 7'(64) && group.count != '0);
  endfunction

  // entries that have sent an op with a register write to the load or permutation unit
  logic [WINDOW-1:0] sent_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || u_dut.flush_r) begin
      sent_write_r <= '0;
    end else begin
      if (u_dut.alloc) begin
        sent_write_r[u_dut.tail_r] <= 1'b0;
      end
      if (perm_valid && perm_op.wr) begin
        sent_write_r[perm_op.tag] <= 1'b1;
      end
      if (mem_valid && mem_op.wr) begin
        sent_write_r[mem_op.tag] <= 1'b1;
      end
    end
  end

  function automatic logic in_destination(logic [TAG_W-1:0] tag, logic [EG_IDX_W-1:0] eg);
    grp_t group;
    group = u_dut.insn_r[tag].dst;
    return group.valid && (eg >= group.base) && (7'(eg) < 7'(group.base) + 7'(group.count));
  endfunction

  function automatic logic [VL_W:0] mem_chunks(insn_t insn);
    logic [VL_W:0] span;
    span = {1'b0, mem_span_evl(insn)};
    return (span + ((VL_W + 1)'(32) >> mem_span_sew(insn)) - (VL_W + 1)'(1)) >>
        (3'd5 - 3'(mem_span_sew(insn)));
  endfunction

  function automatic logic [OPI_W-1:0] mem_ops(insn_t insn);
    logic [3:0] fields;
    fields = (insn.mem_mode == MM_WHOLE || insn.mem_mode == MM_MASK) ? 4'd1 : {1'b0, insn.nf} + 4'd1;
    return (VL_W'(insn.vstart) >= mem_span_evl(insn)) ? '0 :
        OPI_W'(mem_chunks(insn)[4:0] * fields);
  endfunction

  function automatic logic own_write(vrf_wr_t write);
    grp_t group;
    group = u_dut.insn_r[write.tag].dst;
    return sent_write_r[write.tag] && group.valid && (write.dst.eg >= group.base) &&
           (7'(write.dst.eg) < 7'(group.base) + 7'(group.count));
  endfunction

  // units answer only for open entries, and the memory pipe checks only memory entries;
  // register data and scalars carry no control, so they are left at zero
  always_comb begin
    if (i_insn_valid) begin
      assume (group_fits(i_insn.src1));
      assume (group_fits(i_insn.src2));
      assume (group_fits(i_insn.src3));
      assume (group_fits(i_insn.dst));
      assume (i_insn.unit inside {U_NONE, U_CSR} || i_insn.illegal || i_insn.nops != '0);
      assume (i_insn.rs1 == '0 && i_insn.rs2 == '0);
      // a masked instruction reads v0, and only a mask result may overwrite it
      if (!(i_insn.unit inside {U_NONE, U_CSR}) && !i_insn.illegal) begin
        assume (i_insn.mask_src == !i_insn.vm);
        if (i_insn.mask_src && !i_insn.mask_dst && i_insn.dst.valid) begin
          assume (i_insn.dst.base >= EG_IDX_W'(EGS_PER_REG));
        end
      end
      // a memory access has as many ops as dispatch counts: its chunks over the span times its
      // fields
      if (is_mem_unit(i_insn.unit) && !i_insn.illegal) begin
        assume (mem_chunks(i_insn) <= (VL_W + 1)'(CHUNKS) && i_insn.nops == mem_ops(i_insn));
      end
      // a two-pass permutation collects its whole vs2 group before its first emit op
      if (is_two_pass(i_insn.unit, i_insn.func)) begin
        assume (i_insn.src2.valid && i_insn.nops > $bits(i_insn.nops)'(i_insn.src2.count));
      end
    end
    // the fixed pipes write port 0 exactly their latency after issue, to the EG their op names;
    // divides, whose writes come after the proof's depth, are left out
    if (i_insn_valid && i_insn.unit == U_MUL) assume (!mul_is_div(i_insn.func));
    if (i_insn_valid && i_insn.unit == U_FPU) assume (!fpu_is_div(i_insn.func));
    assume (i_wr0.valid == pipe_r[0].valid);
    if (pipe_r[0].valid) begin
      assume (i_wr0.tag == pipe_r[0].tag && i_wr0.last == pipe_r[0].last);
      assume (i_wr0.dst == pipe_r[0].dst);
    end
    assume (i_wr0.data == '0);
    // as the op counts of dispatch do, the ops of an instruction stay inside its destination
    if (pipe_r[0].valid) assume (in_destination(pipe_r[0].tag, pipe_r[0].dst.eg));
    // each unit answers only for its own instructions; permutations raise no exception, and a
    // memory instruction faults only until checked
    if (i_perm_done.valid) assume (entry_of(i_perm_done.tag, U_PERM));
    assume (!i_perm_done.fault);
    if (i_mem_done.valid) assume (u_dut.is_mem_r[i_mem_done.tag]);
    if (i_mem_done.valid && i_mem_done.fault) assume (!u_dut.checked_r[i_mem_done.tag]);
    // the load unit holds its data until the write barrier has passed the load
    if (i_ldu_wr.valid) assume (entry_of(i_ldu_wr.tag, U_LD) && mem_clear[i_ldu_wr.tag]);
    if (i_perm_wr.valid) assume (entry_of(i_perm_wr.tag, U_PERM));
    // the load and permutation units write only the destination group of their instruction,
    // and only after an op that writes has been sent to them
    if (i_ldu_wr.valid) assume (own_write(i_ldu_wr));
    if (i_perm_wr.valid) assume (own_write(i_perm_wr));
    if (i_mem_done.valid) assume (open_tag(i_mem_done.tag));
    if (i_mem_checked_valid) begin
      assume (u_dut.valid_r[i_mem_checked_tag] && u_dut.is_mem_r[i_mem_checked_tag]);
    end
    assume (i_perm_done.tval == '0 && i_perm_done.scalar == '0);
    assume (i_mem_done.tval == '0 && i_mem_done.scalar == '0);
    assume (i_ldu_wr.data == '0 && i_perm_wr.data == '0);
  end

  // the cover task shows that the environment above still reaches these
  always_comb begin
    if (i_rst_n) begin
      c_flush : cover (flush);
      c_first_chunk_jump : cover (u_dut.u_issue.issue[UQ_MEM] && u_dut.u_issue.jump[UQ_MEM]);
      c_chunk_jump : cover (u_dut.u_issue.issue[UQ_MEM] && !u_dut.u_issue.last[UQ_MEM] &&
                            u_dut.u_issue.cand[UQ_MEM].field == u_dut.u_issue.cand[UQ_MEM].last_field);
      c_v0_load_write : cover (ldu_wr_gnt && (i_ldu_wr.dst.eg < EG_IDX_W'(EGS_PER_REG)));
      c_mem_retire : cover (u_dut.retire && u_dut.is_mem_r[u_dut.head_r]);
      c_perm_write : cover (perm_wr_gnt);
    end
  end

endmodule

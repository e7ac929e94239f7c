module aly_issue_seq
  import aly_pkg::*;
  import aly_window_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_load_valid,
    input  logic  [  TAG_W-1:0] i_load_tag,
    input  insn_t               i_load_insn,
    output logic                o_load_pop,
    input  logic                i_alloc_load,
    input  logic  [  TAG_W-1:0] i_alloc_tag,
    input  insn_t               i_alloc_insn,
    output logic                o_free,
    // the candidate's own entry, read by an assertion alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  insn_t               i_cand_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                i_issue,
    input  logic                i_drop,
    input  logic  [ CHUNKS-1:0] i_chunks,
    input  logic                i_known,
    input  logic                i_load_jump,
    input  logic  [CHUNK_W-1:0] i_load_chunk,
    output cand_t               o_held,
    output cand_t               o_cand,
    output logic                o_jump,
    output logic                o_active,
    output logic                o_last,
    output logic                o_eg_done
);

  cand_t               cand_r;
  cand_t               cand_nxt;
  cand_t               first_op;
  cand_t               alloc_op;
  cand_t               offer;
  cand_t               next_op;
  logic                finish;
  logic                jump;
  logic                any_chunk;
  logic [CHUNKS-1:0]   below;
  logic [CHUNKS-1:0]   after;
  logic                more;
  logic [CHUNK_W-1:0]  next_chunk;

  function automatic logic [2:0] part_max(logic [1:0] shift);
    return 3'((4'd1 << shift) - 4'd1);
  endfunction

  // memory ops take their shift from the chunk geometry, not from the group
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cand_src_t src_from_grp(grp_t grp, logic [1:0] shift);
    /* verilator lint_on UNUSEDSIGNAL */
    cand_src_t src;
    src.valid = grp.valid;
    src.eg    = grp.base;
    src.part  = 3'd0;
    src.shift = shift;
    src.whole = grp.whole;
    src.base  = grp.base;
    src.bound = EGP_W'(grp.base) + EGP_W'(grp.count);
    return src;
  endfunction

  function automatic cand_src_t src_step(cand_src_t src);
    cand_src_t next;
    next = src;
    if (src.part == part_max(src.shift)) begin
      next.part = 3'd0;
      next.eg   = src.eg + EG_IDX_W'(1'b1);
    end else begin
      next.part = src.part + 3'd1;
    end
    return next;
  endfunction

  // the SEW 8 vrgatherei16 index group takes two EGs per op, one on opb and one on opc
  function automatic cand_src_t src_pair_step(cand_src_t src);
    cand_src_t next;
    next = src;
    next.eg = src.eg + EG_IDX_W'(2'd2);
    return next;
  endfunction

  // field 0 of chunk t of a memory instruction, with every position derived from t
  function automatic cand_t chunk_jump(cand_t c, logic [CHUNK_W-1:0] t);
    cand_t             next;
    logic  [OPI_W-1:0] at;
    next = c;
    at = OPI_W'(t) * OPI_W'({1'b0, c.last_field} + 4'd1);
    next.idx = at;
    next.remain = c.idx + c.remain - at;
    next.kidx = OPI_W'(t);
    next.field = 3'd0;
    next.field_off = '0;
    next.src[SLOT_VS2].eg = c.src[SLOT_VS2].base + EG_IDX_W'(t >> c.src[SLOT_VS2].shift);
    next.src[SLOT_VS2].part = 3'(t) & part_max(c.src[SLOT_VS2].shift);
    next.src[SLOT_VS2].valid = c.index_valid;
    next.chunk_eg = c.data_base + EG_IDX_W'(t >> c.data_shift);
    next.chunk_part = 3'(t) & part_max(c.data_shift);
    next.src[SLOT_VD].eg = next.chunk_eg;
    next.src[SLOT_VD].part = next.chunk_part;
    next.dst.eg = next.chunk_eg;
    next.dst.midx = 5'(next.chunk_part);
    next.dst.eg_done = (next.chunk_part == part_max(c.data_shift)) ||
        (next.remain <= OPI_W'(c.last_field));
    return next;
  endfunction

  // first op of a newly loaded instruction
  // scalar-only fields of the instruction record stay behind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cand_t first_of(insn_t insn, logic [TAG_W-1:0] tag);
    /* verilator lint_on UNUSEDSIGNAL */
    cand_t             op;
    logic              indexed;
    logic              whole_mode;
    logic              mask_mode;
    logic        [1:0] index_shift;
    logic signed [3:0] emul_log2;
    logic        [1:0] emul_regs_log2;
    sew_e              move_sew;

    op = '0;
    op.valid = 1'b1;
    op.fresh = 1'b1;
    op.tag = tag;
    op.idx = '0;
    op.remain = insn.nops - OPI_W'(1'b1);
    op.mem = is_mem_unit(insn.unit);
    op.mask_src = insn.mask_src;
    op.unit = insn.unit;
    op.func = insn.func;
    op.sew = insn.vtype.sew;
    op.lmul = insn.vtype.lmul;
    op.ext_log2 = insn.ext_log2;
    op.vxrm = insn.vxrm;
    op.frm = insn.frm;
    op.vm = insn.vm;
    op.scalar = insn.rs1;
    op.scalar2 = insn.rs2;
    op.vl = insn.vl;
    op.vstart = insn.vstart;
    op.mem_mode = insn.mem_mode;
    op.mem_eew = insn.mem_eew;
    op.idx_eew = insn.idx_eew;
    op.nf = insn.nf;
    op.kidx = '0;
    move_sew = SEW8;

    // memory chunk geometry
    indexed = (insn.mem_mode == MM_IDX_UNORD) || (insn.mem_mode == MM_IDX_ORD);
    whole_mode = insn.mem_mode == MM_WHOLE;
    mask_mode = insn.mem_mode == MM_MASK;
    index_shift = 2'd0;
    op.data_shift = 2'd0;
    if (indexed && (insn.idx_eew > insn.mem_eew)) begin
      op.data_shift = 2'(insn.idx_eew) - 2'(insn.mem_eew);
    end
    if (indexed && (insn.mem_eew > insn.idx_eew)) begin
      index_shift = 2'(insn.mem_eew) - 2'(insn.idx_eew);
    end
    emul_log2 = 4'(signed'(insn.vtype.lmul));
    if (!indexed) begin
      emul_log2 = emul_log2 + signed'(4'(insn.mem_eew)) - signed'(4'(insn.vtype.sew));
    end
    if (emul_log2 < 0) begin
      emul_regs_log2 = 2'd0;
    end else if (emul_log2 > 3) begin
      emul_regs_log2 = 2'd3;
    end else begin
      emul_regs_log2 = 2'(unsigned'(emul_log2));
    end
    op.field_egs = FIELD_EGS_W'(EGS_PER_REG) << emul_regs_log2;
    op.last_field = (whole_mode || mask_mode) ? 3'd0 : insn.nf;
    op.field = 3'd0;
    op.field_off = '0;

    if (op.mem) begin
      op.bits = 1'b0;
      op.wsew = mem_span_sew(insn);
      op.evl = mem_span_evl(insn);
      op.src[SLOT_VS1] = '0;
      op.src[SLOT_VS2] = src_from_grp(insn.src2, index_shift);
      op.src[SLOT_VS2].valid = insn.src2.valid && indexed;
      op.index_valid = insn.src2.valid && indexed;
      op.src[SLOT_VD] = src_from_grp(insn.src3, op.data_shift);
      op.src[SLOT_VD].valid = insn.src3.valid && (insn.unit == U_ST);
      op.chunk_part = 3'd0;
      op.data_base = (insn.unit == U_ST) ? insn.src3.base : insn.dst.base;
      op.chunk_eg = op.data_base;
      op.dst.valid = insn.dst.valid && (insn.unit == U_LD);
      op.dst.eg = insn.dst.base;
      op.dst.mode = WM_FULL;
      op.dst.half = 1'b0;
      op.dst.midx = 5'd0;
      op.dst.eg_done = (op.data_shift == 2'd0) || (op.remain <= OPI_W'(op.last_field));
      op.dst.whole = 1'b0;
    end else begin
      op.bits = is_mask_logic(insn.unit, insn.func);
      op.wsew = insn.vtype.sew;

      // a widening reduction enables its vs2 elements, which are at SEW
      if ((insn.wide_dst || insn.narrow_dst || insn.wide_src2) && (insn.unit != U_PERM)) begin
        op.wsew = sew_e'(2'(insn.vtype.sew) + 2'd1);
      end
      op.evl = insn.vl;

      // whole-register moves count their own elements, in bytes while vill is set
      if ((insn.unit == U_ALU) && (insn.func == 8'(ALU_MVR))) begin
        move_sew = insn.vtype.vill ? SEW8 : insn.vtype.sew;
        op.sew   = move_sew;
        op.wsew  = move_sew;
        op.evl   = VL_W'({insn.nops, 5'd0} >> move_sew);
      end
      op.src[SLOT_VS1] = src_from_grp(insn.src1, insn.src1.shift);
      op.src[SLOT_VS2] = src_from_grp(insn.src2, insn.src2.shift);
      op.src[SLOT_VD] = src_from_grp(insn.src3, insn.src3.shift);
      op.index_valid = 1'b0;
      op.chunk_part = 3'd0;
      op.chunk_eg = '0;
      op.dst.valid = insn.dst.valid;
      op.dst.eg = insn.dst.base;
      op.dst.half = 1'b0;
      op.dst.midx = 5'd0;
      op.dst.eg_done = 1'b1;
      op.dst.whole = insn.unit == U_PERM;
      if (op.bits) begin
        op.dst.mode = WM_BITS;
      end else if (insn.mask_dst) begin
        op.dst.mode = WM_MASK;
        op.dst.whole = 1'b1;
        op.dst.eg_done = insn.nops == OPI_W'(1'b1);
      end else if (insn.narrow_dst) begin
        op.dst.mode = WM_NARROW;
        op.dst.eg_done = insn.nops == OPI_W'(1'b1);
      end else begin
        op.dst.mode = WM_FULL;
      end

      // collect pass over the vs2 group, then one emit op per destination EG
      if (is_two_pass(insn.unit, insn.func)) begin
        op.collect = 1'b1;
        op.collect_remain = insn.src2.count - 5'd1;
        op.emit_src_valid[SLOT_VS1] = insn.src1.valid;
        op.emit_src_valid[SLOT_VD] = insn.src3.valid;
        op.emit_dst_valid = insn.dst.valid;
        op.emit_pair = insn.src3.valid;
        op.src[SLOT_VS1].valid = 1'b0;
        op.src[SLOT_VD].valid = 1'b0;
        op.src[SLOT_VD].eg = insn.src3.base + EG_IDX_W'(1'b1);
        op.dst.valid = 1'b0;
      end
    end
    return op;
  endfunction

  assign first_op = first_of(i_load_insn, i_load_tag);
  assign alloc_op = first_of(i_alloc_insn, i_alloc_tag);

  // op offered this cycle
  // A fresh access whose summary has just become known with no active element at its chunk is
  // offered at its first active chunk, or as its lone op, in the same cycle. The summary is a
  // register, so the encoder and the jump sit behind it and never behind the v0 update.
  assign jump = cand_r.valid && cand_r.mem && cand_r.fresh && !cand_r.lone && i_known &&
      !i_chunks[cand_r.kidx[CHUNK_W-1:0]];
  assign any_chunk = |i_chunks;

  always_comb begin
    offer = cand_r;
    if (jump && any_chunk) begin
      offer = chunk_jump(cand_r, lowest_chunk(i_chunks));
    end else if (jump) begin
      offer.lone = 1'b1;
    end
  end

  assign o_active = i_known && (jump ? any_chunk : i_chunks[cand_r.kidx[CHUNK_W-1:0]]);
  assign o_jump = jump;

  // active chunks past the offered op, both forms from registers ahead of one encoder
  always_comb begin
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      below[k] = (i_chunks & ((CHUNKS'(1) << k) - CHUNKS'(1))) != '0;
    end
    after = jump ? (i_chunks & below) : (i_chunks & chunks_above(cand_r.kidx));
  end

  assign more = |after;
  assign next_chunk = lowest_chunk(after);

  // following op of the current instruction
  always_comb begin
    logic [EG_IDX_W-1:0] data_eg;

    next_op = offer;
    next_op.fresh = 1'b0;
    next_op.idx = offer.idx + OPI_W'(1'b1);
    next_op.remain = offer.remain - OPI_W'(1'b1);
    data_eg = '0;
    if (!offer.mem && offer.collect) begin
      next_op.src[SLOT_VS2]  = src_step(offer.src[SLOT_VS2]);
      next_op.collect_remain = offer.collect_remain - 5'd1;
      if (offer.collect_remain == '0) begin
        next_op.collect = 1'b0;
        next_op.src[SLOT_VS2].valid = 1'b0;
        next_op.src[SLOT_VS1].valid = offer.emit_src_valid[SLOT_VS1];
        next_op.src[SLOT_VD].valid = offer.emit_src_valid[SLOT_VD];
        next_op.dst.valid = offer.emit_dst_valid;
      end
    end else if (!offer.mem) begin
      next_op.kidx = offer.kidx + OPI_W'(1'b1);
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (offer.emit_pair && (s != SLOT_VS2)) begin
          next_op.src[s] = src_pair_step(offer.src[s]);
        end else begin
          next_op.src[s] = src_step(offer.src[s]);
        end
      end
      case (offer.dst.mode)
        WM_NARROW: begin
          next_op.dst.half = !offer.dst.half;
          if (offer.dst.half) begin
            next_op.dst.eg = offer.dst.eg + EG_IDX_W'(1'b1);
          end
          next_op.dst.eg_done = !offer.dst.half || (next_op.remain == '0);
        end
        WM_MASK: begin
          next_op.dst.midx = offer.dst.midx + 5'd1;
          next_op.dst.eg_done = next_op.remain == '0;
        end
        WM_FULL, WM_BITS: begin
          next_op.dst.eg = offer.dst.eg + EG_IDX_W'(1'b1);
        end
        default: ;
      endcase
    end else if (offer.field == offer.last_field) begin
      // the access goes on at the next chunk with an active element
      next_op = chunk_jump(cand_r, next_chunk);
      next_op.fresh = 1'b0;
    end else begin
      next_op.field = offer.field + 3'd1;
      next_op.field_off = offer.field_off + EG_IDX_W'(offer.field_egs);
      next_op.src[SLOT_VS2].valid = 1'b0;
      data_eg = next_op.chunk_eg + next_op.field_off;
      next_op.src[SLOT_VD].eg = data_eg;
      next_op.src[SLOT_VD].part = next_op.chunk_part;
      next_op.dst.eg = data_eg;
      next_op.dst.midx = 5'(next_op.chunk_part);
      next_op.dst.eg_done = (next_op.chunk_part == part_max(offer.data_shift)) ||
          (next_op.remain <= OPI_W'(offer.last_field - next_op.field));
    end
  end

  // an access ends with the last field of its last active chunk; with no active element at all
  // it sends one op alone, which the memory pipe needs to report completion
  // Memory ops take both flags from the summary alone, because dispatch counts the ops of an
  // access over the same elements, so the sums of a jump stay off the issue decision.
  assign o_last = offer.mem ? (offer.lone || (!more && (offer.field == offer.last_field))) :
      (offer.remain == '0);

  // a destination EG is complete when no later op that is sent writes it
  assign o_eg_done = offer.mem ?
      (!more || ((next_chunk >> offer.data_shift) != CHUNK_W'(offer.kidx >> offer.data_shift))) :
      offer.dst.eg_done;

  // candidate register
  // a unit may end an instruction before its last op, e.g. a fault-only-first trim
  assign finish = (i_issue && o_last) || i_drop;
  assign o_free = !cand_r.valid || finish;
  assign o_load_pop = i_load_valid && !i_flush && o_free;

  // a memory access loads at its first chunk with an active element when the window found it a
  // cycle before under a final mask; a jump that does not issue is kept, and the op then waits
  // on its own EGs
  always_comb begin
    cand_nxt = cand_r;
    if (i_flush) begin
      cand_nxt.valid = 1'b0;
    end else if (o_load_pop) begin
      cand_nxt = first_op;
      if (i_load_jump && first_op.mem) begin
        cand_nxt = chunk_jump(first_op, i_load_chunk);
      end
    end else if (i_alloc_load) begin
      cand_nxt = alloc_op;
    end else if (finish) begin
      cand_nxt.valid = 1'b0;
    end else if (i_issue) begin
      cand_nxt = next_op;
    end else if (jump) begin
      cand_nxt = offer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r <= '0;
    end else begin
      cand_r <= cand_nxt;
    end
  end

  assign o_held = cand_r;
  assign o_cand = offer;

  // assertions
  a_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_issue || cand_r.valid);
  a_alloc_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_alloc_load || (o_free && !i_load_valid && !i_flush && i_alloc_insn.nops != '0));
  // a candidate loaded at allocation equals the one the queue would load from its entry
  logic alloc_load_r;
  logic alloc_same;

  assign alloc_same = cand_r == first_of(i_cand_insn, cand_r.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      alloc_load_r <= 1'b0;
    end else begin
      alloc_load_r <= i_alloc_load;
    end
  end

  a_alloc_load_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alloc_load_r || alloc_same);
  a_load_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_load_pop || i_load_insn.nops != '0);
  a_collect_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(cand_r.valid && cand_r.collect) || cand_r.remain != '0);
  // the first op goes at the lowest chunk with an active element
  a_first_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_issue && offer.mem && offer.fresh && !offer.lone) ||
    (any_chunk && OPI_W'(lowest_chunk(i_chunks)) == offer.kidx));
  // each memory op sent has an active element, or is the lone op of an access without one
  a_memory_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_issue && offer.mem && !offer.lone) || o_active);
  // the op counts of a memory access agree with its summary
  a_memory_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_issue && offer.mem && offer.remain == '0) || o_last);
  a_memory_eg_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_issue && offer.mem && offer.dst.eg_done) || o_eg_done);
  a_lone_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_issue && offer.mem && offer.lone) || !any_chunk);
  // a jump changes only the op's position, never the instruction
  a_jump_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !jump || (offer.tag == cand_r.tag && offer.fresh && offer.src[SLOT_VS2].valid ==
              cand_r.src[SLOT_VS2].valid && offer.src[SLOT_VD].valid == cand_r.src[SLOT_VD].valid));
  a_collect_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(cand_r.valid && cand_r.collect) || (!cand_r.dst.valid && cand_r.src[SLOT_VS2].valid));

endmodule

module aly_decode
  import aly_pkg::*;
  import aly_decode_pkg::*;
(
    input  logic      [       31:0] i_bits,
    input  opv_desc_t               i_desc,
    input  mem_desc_t               i_mem_desc,
    input  logic      [       63:0] i_rs1,
    input  logic      [       63:0] i_rs2,
    input  logic      [        2:0] i_frm,
    input  logic      [CP_ID_W-1:0] i_id,
    input  vtype_t                  i_vtype,
    input  logic      [   VL_W-1:0] i_vl,
    input  logic      [   VL_W-1:0] i_vstart,
    input  logic      [        1:0] i_vxrm,
    output insn_t                   o_insn,
    output logic                    o_vset,
    output logic                    o_fof,
    output logic                    o_csr,
    output logic                    o_csr_write,
    output logic      [       63:0] o_csr_operand
);

  localparam int unsigned CNT_W = VL_W + 1;

  // instruction fields
  logic [6:0] opcode;
  logic [4:0] vd;
  logic [2:0] funct3;
  logic [4:0] rs1_field;
  logic [4:0] vs2;
  logic       vm;
  logic [2:0] nf;
  logic       mew;
  logic [1:0] mop;

  assign opcode = i_bits[6:0];
  assign vd = i_bits[11:7];
  assign funct3 = i_bits[14:12];
  assign rs1_field = i_bits[19:15];
  assign vs2 = i_bits[24:20];
  assign vm = i_bits[25];
  assign nf = i_bits[31:29];
  assign mew = i_bits[28];
  assign mop = i_bits[27:26];

  logic is_arith;
  logic is_cfg;
  logic is_load;
  logic is_store;
  logic is_sys;

  assign is_arith = (opcode == OPC_OP_V) && (funct3 != F3_OPCFG);
  assign is_cfg   = (opcode == OPC_OP_V) && (funct3 == F3_OPCFG);
  assign is_load  = opcode == OPC_LOAD_FP;
  assign is_store = opcode == OPC_STORE_FP;
  assign is_sys   = opcode == OPC_SYSTEM;

  sew_e                 sew;
  logic        [   1:0] sew_bits;
  logic signed [   3:0] lmul;
  logic        [VL_W:0] vl_ext;
  logic        [VL_W:0] vstart_ext;
  logic                 body_empty;

  assign sew = i_vtype.sew;
  assign sew_bits = i_vtype.sew;
  assign lmul = lmul_log2(i_vtype.lmul);
  assign vl_ext = {1'b0, i_vl};
  assign vstart_ext = {1'b0, i_vstart};
  assign body_empty = vstart_ext >= vl_ext;

  // arithmetic
  opv_desc_t               desc;
  // the destination's own EMUL is not needed once its group is sized
  /* verilator lint_off UNUSEDSIGNAL */
  opnd_shape_t             vd_shape;
  /* verilator lint_on UNUSEDSIGNAL */
  opnd_shape_t             vs1_shape;
  opnd_shape_t             vs2_shape;
  logic        [      4:0] vs1;
  logic        [      3:0] move_regs;
  logic        [      1:0] move_eew;
  logic        [      1:0] op_eew;
  logic                    op_wide;
  logic        [      1:0] vs1_shift;
  logic        [      1:0] vs2_shift;
  logic        [      1:0] vd_shift;
  logic                    vd_vec;
  logic                    vd_group;
  logic                    arith_range_ok;
  logic                    arith_align_ok;
  logic                    vd_aligned;
  logic                    vs1_aligned;
  logic                    vs2_aligned;
  logic                    arith_vs1_ok;
  logic                    arith_vs2_ok;
  logic                    arith_v0_bad;
  logic                    arith_move_ok;
  logic                    arith_illegal;
  // counts are wider than the op index so that no carry is lost before the final cut
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [CNT_W-1:0] arith_nops;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [CNT_W-1:0] move_elems;

  assign vs1 = rs1_field;

  assign desc = i_desc;

  assign vd_shape = shape_of(desc.vd, sew, lmul, desc.ext_log2);
  assign vs1_shape = shape_of(desc.vs1, sew, lmul, desc.ext_log2);
  assign vs2_shape = shape_of(desc.vs2, sew, lmul, desc.ext_log2);

  assign vd_vec = vd_shape.vec;
  assign vd_group = vd_shape.vec || (desc.vd == OPND_MASK);

  assign arith_range_ok = (!vd_shape.vec || vd_shape.range_ok) &&
      (!vs1_shape.vec || vs1_shape.range_ok) && (!vs2_shape.vec || vs2_shape.range_ok);
  assign vd_aligned = !vd_shape.vec || is_aligned(vd, vd_shape.regs);
  assign vs1_aligned = !vs1_shape.vec || is_aligned(vs1, vs1_shape.regs);
  assign vs2_aligned = !vs2_shape.vec || is_aligned(vs2, vs2_shape.regs);
  assign arith_align_ok = vd_aligned && vs1_aligned && vs2_aligned;

  // destination against each source group
  always_comb begin
    arith_vs1_ok = 1'b1;
    arith_vs2_ok = 1'b1;
    if (vd_group && (vs1_shape.vec || desc.vs1 == OPND_MASK)) begin
      if (desc.strict_vs1) arith_vs1_ok = !regs_overlap(vd, vd_shape.regs, vs1, vs1_shape.regs);
      else
        arith_vs1_ok = overlap_legal(
          vd, vd_shape.regs, vd_shape.eew, vs1, vs1_shape.regs, vs1_shape.eew, vs1_shape.emul
        );
    end
    if (vd_group && (vs2_shape.vec || desc.vs2 == OPND_MASK)) begin
      if (desc.strict_vs2) arith_vs2_ok = !regs_overlap(vd, vd_shape.regs, vs2, vs2_shape.regs);
      else
        arith_vs2_ok = overlap_legal(
          vd, vd_shape.regs, vd_shape.eew, vs2, vs2_shape.regs, vs2_shape.eew, vs2_shape.emul
        );
    end
  end

  assign arith_v0_bad = !vm && (vd_vec || desc.v0_guard) && (vd == 5'd0);

  // whole-register moves take their group from the immediate and count elements at SEW
  assign move_regs = {1'b0, vs1[2:0]} + 4'd1;
  assign move_eew = i_vtype.vill ? 2'd0 : sew;
  assign arith_move_ok = is_aligned(vd, move_regs) && is_aligned(vs2, move_regs);
  assign move_elems = CNT_W'({move_regs, 6'd0} >> move_eew);

  assign arith_illegal = !desc.ok || (desc.fp && (i_frm > 3'd4)) ||
      (desc.whole_move ? !arith_move_ok :
       (i_vtype.vill || !desc.sew_ok[sew] || !arith_range_ok || !arith_align_ok || !arith_vs1_ok ||
        !arith_vs2_ok || arith_v0_bad || (desc.vstart_zero && (i_vstart != '0))));

  assign op_wide = ((desc.vd == OPND_WIDE) || (desc.vs2 == OPND_WIDE)) && (sew != SEW64);
  assign op_eew = op_wide ? sew_bits + 2'd1 : sew_bits;

  // sources at SEW under a 2 x SEW op are spread, and a narrow result fills half an EG per op
  always_comb begin
    if (desc.vs1 == OPND_SEW) vs1_shift = {1'b0, op_wide};
    // 16-bit gather indices above SEW 16 fill part of an EG per emit op
    else if ((desc.vs1 == OPND_E16) && (sew != SEW8)) vs1_shift = sew_bits - 2'd1;
    else vs1_shift = 2'd0;
  end
  assign vs2_shift = (desc.vs2 == OPND_EXT) ? desc.ext_log2 :
      (desc.vs2 == OPND_SEW) ? {1'b0, op_wide} : 2'd0;
  assign vd_shift = {1'b0, (desc.vs2 == OPND_WIDE) && (desc.vd == OPND_SEW)};

  always_comb begin
    case (desc.count)
      COUNT_ELEMS: arith_nops = body_empty ? '0 : ceil_shift(vl_ext, 4'd5 - {2'b00, op_eew});
      COUNT_BITS: arith_nops = body_empty ? '0 : ceil_shift(vl_ext, 4'd8);
      COUNT_ONE: arith_nops = CNT_W'(1);
      COUNT_ELEM0: arith_nops = body_empty ? '0 : CNT_W'(1);
      COUNT_WHOLE: arith_nops = (vstart_ext >= move_elems) ? '0 : CNT_W'({move_regs, 1'b0});
      COUNT_GATHER:
      arith_nops = body_empty ? '0 :
          ceil_shift(vl_ext, 4'd5 - {2'b00, op_eew}) + CNT_W'(vs2_shape.egs);
      default: arith_nops = '0;
    endcase
  end

  // permutes whose operands need more than the group rule
  logic perm_ei16;
  logic perm_set_first;
  logic perm_mask_scan;

  assign perm_ei16 = (desc.unit == U_PERM) && (desc.func == 8'(PERM_RGATHEREI16));
  assign perm_set_first = (desc.unit == U_PERM) &&
      ((desc.func == 8'(PERM_MSBF)) || (desc.func == 8'(PERM_MSIF)) ||
       (desc.func == 8'(PERM_MSOF)));
  assign perm_mask_scan = perm_set_first ||
      ((desc.unit == U_PERM) &&
       ((desc.func == 8'(PERM_CPOP)) || (desc.func == 8'(PERM_FIRST))));

  // scalar operand
  logic [63:0] arith_scalar;

  always_comb begin
    case (desc.scalar)
      SCALAR_SIMM: arith_scalar = {{59{vs1[4]}}, vs1};
      SCALAR_UIMM: arith_scalar = {59'd0, vs1};
      SCALAR_F:
      arith_scalar = ((sew == SEW32) && (i_rs1[63:32] != 32'hFFFF_FFFF)) ? CANONICAL_NAN_S : i_rs1;
      SCALAR_NONE, SCALAR_X: arith_scalar = i_rs1;
      default: arith_scalar = i_rs1;
    endcase
  end

  // memory
  logic                    mem_width_ok;
  sew_e                    mem_width_eew;
  sew_e                    mem_data_eew;
  logic                    mem_indexed;
  logic                    mem_whole;
  logic                    mem_mask;
  logic                    mem_fof;
  logic                    mem_access_ok;
  mem_mode_e               mem_access_mode;
  logic        [      3:0] mem_fields;
  logic signed [      3:0] mem_data_emul;
  logic signed [      3:0] mem_idx_emul;
  logic        [      3:0] mem_data_regs;
  logic        [      3:0] mem_idx_regs;
  logic signed [      3:0] mem_eew_delta;
  logic        [      6:0] mem_total_regs;
  logic                    mem_range_ok;
  logic                    mem_align_ok;
  logic                    mem_fit_ok;
  logic                    mem_wide_index;
  logic                    mem_segment;
  logic        [      5:0] mem_end;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      7:0] mem_data_egs;
  logic        [      8:0] mem_nops;
  logic        [CNT_W-1:0] mem_chunks;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    mem_group_ok;
  logic                    mem_overlap_ok;
  logic                    mem_illegal;
  logic        [      1:0] mem_chunk_eew;
  logic        [CNT_W-1:0] mem_evl;
  logic        [      3:0] mem_factor;
  logic        [      8:0] mem_ops;

  // the fields that need only the instruction bits are decoded a stage early
  assign mem_width_ok = i_mem_desc.width_ok;
  assign mem_width_eew = i_mem_desc.width_eew;

  assign mem_indexed = mop[0];
  assign mem_whole = i_mem_desc.whole;
  assign mem_mask = i_mem_desc.mask;
  assign mem_fof = i_mem_desc.fof;
  assign mem_fields = i_mem_desc.fields;
  assign mem_segment = (nf != 3'd0) && !mem_whole;
  assign mem_data_eew = mem_indexed ? sew : mem_width_eew;

  always_comb begin
    mem_access_ok = 1'b1;
    case (mop)
      MOP_STRIDE: mem_access_mode = MM_STRIDE;
      MOP_IDX_UNORD: mem_access_mode = MM_IDX_UNORD;
      MOP_IDX_ORD: mem_access_mode = MM_IDX_ORD;
      default: begin
        if (mem_whole) mem_access_mode = MM_WHOLE;
        else if (mem_mask) mem_access_mode = MM_MASK;
        else if (mem_fof) mem_access_mode = MM_FOF;
        else mem_access_mode = MM_UNIT;
        mem_access_ok = (vs2 == LUMOP_UNIT) || mem_whole || mem_mask || mem_fof;
      end
    endcase
  end

  assign mem_eew_delta = $signed({2'b00, mem_width_eew}) - $signed({2'b00, sew});
  assign mem_idx_emul = lmul + mem_eew_delta;
  assign mem_data_emul = mem_indexed ? lmul : mem_idx_emul;
  assign mem_data_regs = mem_whole ? mem_fields : mem_mask ? 4'd1 : group_regs(mem_data_emul);
  assign mem_idx_regs = group_regs(mem_idx_emul);
  assign mem_total_regs = {3'd0, mem_fields} * {3'd0, mem_data_regs};
  assign mem_end = {1'b0, vd} + mem_total_regs[5:0];

  // data group in EGs; fractional segment fields sit one register apart
  always_comb begin
    if (mem_whole) mem_data_egs = {3'd0, mem_fields, 1'b0};
    else if (mem_mask) mem_data_egs = 8'd2;
    else if (mem_data_emul < 0) mem_data_egs = (nf == 3'd0) ? 8'd1 : {4'd0, nf, 1'b1};
    else mem_data_egs = {mem_total_regs, 1'b0};
  end

  assign mem_range_ok = (mem_data_emul >= -4'sd3) && (mem_data_emul <= 4'sd3) &&
      (!mem_indexed || ((mem_idx_emul >= -4'sd3) && (mem_idx_emul <= 4'sd3)));
  assign mem_align_ok = is_aligned(
      vd, mem_data_regs
  ) && (!mem_indexed || is_aligned(
      vs2, mem_idx_regs
  ));
  assign mem_fit_ok = (mem_total_regs <= 7'd8) && (mem_end <= 6'd32);

  always_comb begin
    if (mem_whole) mem_group_ok = is_aligned(vd, mem_fields);
    else if (mem_mask) mem_group_ok = 1'b1;
    else mem_group_ok = mem_range_ok && mem_align_ok && mem_fit_ok;
  end

  always_comb begin
    if (!is_load || !mem_indexed) mem_overlap_ok = 1'b1;
    else if (nf != 3'd0) mem_overlap_ok = !regs_overlap(vd, mem_total_regs[3:0], vs2, mem_idx_regs);
    else
      mem_overlap_ok = overlap_legal(
        vd,
        mem_data_regs,
        {1'b0, mem_data_eew} + 3'd1,
        vs2,
        mem_idx_regs,
        {1'b0, mem_width_eew} + 3'd1,
        mem_idx_emul
      );
  end

  assign mem_illegal = !mem_width_ok || mew || !mem_access_ok ||
      (mem_whole && (!vm || ((nf != 3'd0) && (nf != 3'd1) && (nf != 3'd3) && (nf != 3'd7)) ||
                   (is_store && (funct3 != 3'b000)))) ||
      (mem_mask && (!vm || (nf != 3'd0) || (funct3 != 3'b000))) ||
      (i_vtype.vill && !mem_whole) || !mem_group_ok || !mem_overlap_ok ||
      (is_load && !vm && (vd == 5'd0));

  // EG op count: chunks of the wider EEW times the fields
  assign mem_wide_index = mem_indexed && (mem_width_eew > mem_data_eew);
  assign mem_chunk_eew = mem_wide_index ? mem_width_eew : mem_data_eew;

  always_comb begin
    if (mem_whole) mem_evl = CNT_W'(i_mem_desc.whole_evl);
    else if (mem_mask) mem_evl = ceil_shift(vl_ext, 4'd3);
    else mem_evl = vl_ext;
  end

  assign mem_chunks = ceil_shift(mem_evl, 4'd5 - {2'b00, mem_chunk_eew});
  // a legal access has at most 16 chunks, so five bits of the count are enough
  assign mem_factor = i_mem_desc.factor;
  assign mem_ops = {4'd0, mem_chunks[4:0]} * {5'd0, mem_factor};
  assign mem_nops = (vstart_ext >= mem_evl) ? '0 : mem_ops;

  // vsetvl family
  logic               vset_ok;
  logic    [    63:0] vset_raw;
  logic               vset_reserved;
  logic               vset_keep;
  logic               vset_ratio_change;
  logic               vset_vill;
  vtype_t             vset_vtype;
  logic    [     3:0] vset_vlmax_log2;
  logic    [     3:0] vset_old_vlmax_log2;
  logic    [VL_W-1:0] vset_vlmax;
  logic    [    63:0] vset_avl;
  logic    [VL_W-1:0] vset_vl;
  csr_op_e            vset_func;

  always_comb begin
    vset_ok  = 1'b1;
    vset_raw = '0;
    if (!i_bits[31]) begin
      vset_func = CSR_VSETVLI;
      vset_raw[10:0] = i_bits[30:20];
    end else if (i_bits[30]) begin
      vset_func = CSR_VSETIVLI;
      vset_raw[9:0] = i_bits[29:20];
    end else begin
      vset_func = CSR_VSETVL;
      vset_raw  = i_rs2;
      vset_ok   = i_bits[30:25] == 6'd0;
    end
  end

  assign vset_reserved = (vset_raw[63:8] != '0) || vset_raw[5] || (vset_raw[2:0] == 3'b100) ||
      ((vset_raw[2:0] == 3'b101) && (vset_raw[4:3] > 2'd0)) ||
      ((vset_raw[2:0] == 3'b110) && (vset_raw[4:3] > 2'd1)) ||
      ((vset_raw[2:0] == 3'b111) && (vset_raw[4:3] > 2'd2));

  assign vset_vlmax_log2 = 4'd6 - {2'b00, vset_raw[4:3]} + {vset_raw[2], vset_raw[2:0]};
  assign vset_old_vlmax_log2 = 4'd6 - {2'b00, i_vtype.sew} + {i_vtype.lmul[2], i_vtype.lmul};
  assign vset_vlmax = VL_W'(1'b1) << vset_vlmax_log2;
  assign vset_keep = (vset_func != CSR_VSETIVLI) && (rs1_field == 5'd0) && (vd == 5'd0);
  assign vset_ratio_change = i_vtype.vill || (vset_vlmax_log2 != vset_old_vlmax_log2);
  assign vset_vill = vset_reserved || (vset_keep && vset_ratio_change);

  always_comb begin
    if (vset_func == CSR_VSETIVLI) vset_avl = {59'd0, rs1_field};
    else if (rs1_field != 5'd0) vset_avl = i_rs1;
    else vset_avl = '1;
  end

  always_comb begin
    if (vset_vill) vset_vl = '0;
    else if (vset_keep) vset_vl = i_vl;
    else if (vset_avl >= {{(64 - VL_W) {1'b0}}, vset_vlmax}) vset_vl = vset_vlmax;
    else vset_vl = vset_avl[VL_W-1:0];
  end

  always_comb begin
    vset_vtype = VTYPE_RESET;
    if (!vset_vill) begin
      vset_vtype.vill = 1'b0;
      vset_vtype.vma  = vset_raw[7];
      vset_vtype.vta  = vset_raw[6];
      vset_vtype.sew  = sew_e'(vset_raw[4:3]);
      vset_vtype.lmul = vset_raw[2:0];
    end
  end

  // vector CSR access
  logic           csr_known;
  logic           csr_read_only;
  logic           csr_write;
  logic           csr_ok;
  csr_op_e        csr_func;
  logic    [11:0] csr_addr;

  assign csr_addr = i_bits[31:20];
  assign csr_known = (csr_addr == CSR_VSTART) || (csr_addr == CSR_VXSAT) ||
      (csr_addr == CSR_VXRM) || (csr_addr == CSR_VCSR) || csr_read_only;
  assign csr_read_only = (csr_addr == CSR_VL) || (csr_addr == CSR_VTYPE) || (csr_addr == CSR_VLENB);
  assign csr_write = (funct3[1:0] == 2'b01) || (rs1_field != 5'd0);
  assign csr_ok = (funct3[1:0] != 2'b00) && csr_known && !(csr_write && csr_read_only);

  always_comb begin
    case (funct3[1:0])
      2'b01:   csr_func = CSR_RW;
      2'b10:   csr_func = CSR_RS;
      default: csr_func = CSR_RC;
    endcase
  end

  assign o_csr_operand = funct3[2] ? {59'd0, rs1_field} : i_rs1;

  // decoded instruction
  logic  illegal;
  insn_t insn;

  always_comb begin
    if (is_arith) illegal = arith_illegal;
    else if (is_load || is_store) illegal = mem_illegal;
    else if (is_cfg) illegal = !vset_ok;
    else if (is_sys) illegal = !csr_ok;
    else illegal = 1'b1;
  end

  always_comb begin
    insn = '0;
    insn.id = i_id;
    insn.bits = i_bits;
    insn.vtype = i_vtype;
    insn.vl = i_vl;
    insn.vstart = i_vstart;
    insn.vxrm = i_vxrm;
    insn.frm = i_frm;
    insn.vm = vm;
    insn.vd = vd;
    insn.vs1 = vs1;
    insn.vs2 = vs2;
    insn.rs1 = i_rs1;
    insn.rs2 = i_rs2;
    insn.mem_mode = MM_UNIT;
    insn.mem_eew = SEW8;
    insn.idx_eew = SEW8;
    insn.new_vtype = VTYPE_RESET;

    if (is_arith) begin
      insn.unit = desc.unit;
      insn.func = desc.func;
      insn.rs1 = arith_scalar;
      insn.use_scalar = desc.scalar != SCALAR_NONE;
      insn.mask_src = !vm;
      insn.mask_dst = desc.vd == OPND_MASK;
      insn.ext_log2 = desc.ext_log2;
      insn.wide_dst = (desc.vd == OPND_WIDE) || (desc.vd == OPND_ELEM0_WIDE);
      insn.wide_src2 = desc.vs2 == OPND_WIDE;
      insn.narrow_dst = (desc.vs2 == OPND_WIDE) && (desc.vd == OPND_SEW);
      insn.nops = OPI_W'(arith_nops);
      insn.rd_kind = desc.rd_kind;
      insn.rd = vd;

      // groups: op i reads EG base + (i >> shift)
      if (desc.whole_move) begin
        insn.src2 = '{
            valid: 1'b1,
            base: {vs2, 1'b0},
            count: {move_regs, 1'b0},
            shift: 2'd0,
            whole: 1'b0
        };
        insn.dst = '{
            valid: 1'b1,
            base: {vd, 1'b0},
            count: {move_regs, 1'b0},
            shift: 2'd0,
            whole: 1'b0
        };
      end else begin
        if (desc.vs1 != OPND_NONE)
          insn.src1 = '{
              valid: 1'b1,
              base: {vs1, 1'b0},
              count: vs1_shape.egs,
              shift: vs1_shift,
              whole: desc.whole_src || !vs1_shape.vec
          };
        if (desc.vs2 != OPND_NONE)
          insn.src2 = '{
              valid: 1'b1,
              base: {vs2, 1'b0},
              count: vs2_shape.egs,
              shift: vs2_shift,
              whole: desc.whole_src || !vs2_shape.vec
          };
        if (desc.vd_src)
          insn.src3 = '{
              valid: 1'b1,
              base: {vd, 1'b0},
              count: vd_shape.egs,
              shift: 2'd0,
              whole: 1'b0
          };
        if (desc.vd != OPND_NONE)
          insn.dst = '{
              valid: 1'b1,
              base: {vd, 1'b0},
              count: vd_shape.egs,
              shift: vd_shift,
              whole: 1'b0
          };

        // at SEW 8 the odd index EGs of vrgatherei16 come in on the vd port
        if (perm_ei16 && (sew == SEW8)) insn.src3 = insn.src1;

        // masked mask scans read v0 on opb, and vmsbf/vmsif/vmsof keep masked-off bits from vd
        if (perm_mask_scan && !vm) begin
          insn.src1 = '{valid: 1'b1, base: '0, count: 5'd2, shift: 2'd0, whole: 1'b1};
          if (perm_set_first)
            insn.src3 = '{
                valid: 1'b1,
                base: {vd, 1'b0},
                count: 5'd2,
                shift: 2'd0,
                whole: 1'b1
            };
        end
      end

      // results of an empty body, for which no op issues
      if (desc.unit == U_PERM && desc.func == 8'(PERM_CPOP)) insn.rs1 = '0;
      if (desc.unit == U_PERM && desc.func == 8'(PERM_FIRST)) insn.rs1 = '1;
    end else if (is_load || is_store) begin
      insn.unit = is_load ? U_LD : U_ST;
      insn.use_scalar = 1'b1;
      insn.mask_src = !vm;
      insn.nops = OPI_W'(mem_nops);
      insn.mem_mode = mem_access_mode;
      insn.mem_eew = mem_data_eew;
      insn.idx_eew = mem_indexed ? mem_width_eew : mem_data_eew;
      insn.nf = nf;
      if (is_load)
        insn.dst = '{
            valid: 1'b1,
            base: {vd, 1'b0},
            count: mem_data_egs[4:0],
            shift: 2'd0,
            whole: mem_segment
        };
      else
        insn.src3 = '{
            valid: 1'b1,
            base: {vd, 1'b0},
            count: mem_data_egs[4:0],
            shift: 2'd0,
            whole: mem_segment || mem_mask || mem_wide_index
        };
      if (mem_indexed)
        insn.src2 = '{
            valid: 1'b1,
            base: {vs2, 1'b0},
            count: group_egs(mem_idx_emul),
            shift: 2'd0,
            whole: (mem_width_eew != mem_data_eew) || (nf != 3'd0)
        };
    end else if (is_cfg) begin
      insn.unit = U_CSR;
      insn.func = vset_func;
      insn.vm = 1'b1;
      insn.rs1 = {{(64 - VL_W) {1'b0}}, vset_vl};
      insn.rs2 = vset_raw;
      insn.rd_kind = RD_X;
      insn.rd = vd;
      insn.new_vl = vset_vl;
      insn.new_vtype = vset_vtype;
    end else if (is_sys) begin
      insn.unit = U_CSR;
      insn.func = csr_func;
      insn.vm = 1'b1;
      insn.rs1 = '0;
      insn.rs2 = o_csr_operand;
      insn.rd_kind = RD_X;
      insn.rd = vd;
      insn.csr = csr_addr;
    end

    // an illegal instruction carries only its bits and stamps to the window
    if (illegal) begin
      insn.illegal = 1'b1;
      insn.unit = U_NONE;
      insn.nops = '0;
      insn.src1 = '0;
      insn.src2 = '0;
      insn.src3 = '0;
      insn.dst = '0;
      insn.rd_kind = RD_NONE;
      insn.mask_src = 1'b0;
      insn.mask_dst = 1'b0;
    end
  end

  assign o_insn = insn;
  assign o_vset = is_cfg && !illegal;
  assign o_fof = is_load && mem_fof && !illegal;
  assign o_csr = is_sys && !illegal;
  assign o_csr_write = csr_write;

endmodule

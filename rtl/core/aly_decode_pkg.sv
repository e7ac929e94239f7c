package aly_decode_pkg;

  import aly_pkg::*;

  // major opcodes
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // OP-V categories
  localparam logic [2:0] F3_OPIVV = 3'b000;
  localparam logic [2:0] F3_OPFVV = 3'b001;
  localparam logic [2:0] F3_OPMVV = 3'b010;
  localparam logic [2:0] F3_OPIVI = 3'b011;
  localparam logic [2:0] F3_OPIVX = 3'b100;
  localparam logic [2:0] F3_OPFVF = 3'b101;
  localparam logic [2:0] F3_OPMVX = 3'b110;
  localparam logic [2:0] F3_OPCFG = 3'b111;

  // memory addressing fields
  localparam logic [1:0] MOP_UNIT = 2'b00;
  localparam logic [1:0] MOP_IDX_UNORD = 2'b01;
  localparam logic [1:0] MOP_STRIDE = 2'b10;
  localparam logic [1:0] MOP_IDX_ORD = 2'b11;
  localparam logic [4:0] LUMOP_UNIT = 5'b00000;
  localparam logic [4:0] LUMOP_WHOLE = 5'b01000;
  localparam logic [4:0] LUMOP_MASK = 5'b01011;
  localparam logic [4:0] LUMOP_FOF = 5'b10000;

  localparam logic [63:0] CANONICAL_NAN_S = 64'hFFFF_FFFF_7FC0_0000;

  // operand shape relative to vtype
  typedef enum logic [2:0] {
    OPND_NONE,
    OPND_SEW,
    OPND_WIDE,
    OPND_EXT,
    OPND_MASK,
    OPND_E16,
    OPND_ELEM0,
    OPND_ELEM0_WIDE
  } opnd_e;

  typedef enum logic [2:0] {
    SCALAR_NONE,
    SCALAR_X,
    SCALAR_SIMM,
    SCALAR_UIMM,
    SCALAR_F
  } scalar_e;

  // rule that turns vl into an EG op count
  typedef enum logic [2:0] {
    COUNT_ELEMS,
    COUNT_BITS,
    COUNT_ONE,
    COUNT_ELEM0,
    COUNT_WHOLE,
    COUNT_GATHER
  } count_e;

  // static properties of one OP-V arithmetic encoding
  typedef struct packed {
    logic       ok;
    unit_e      unit;
    logic [7:0] func;
    opnd_e      vd;
    opnd_e      vs1;
    opnd_e      vs2;
    logic       vd_src;
    logic [3:0] sew_ok;       // SEW of 8 << n allowed when bit n is set
    logic       vstart_zero;
    logic       strict_vs1;   // vd may not overlap vs1 at all
    logic       strict_vs2;
    logic       v0_guard;     // masked form may not write v0 even for a mask result
    scalar_e    scalar;
    logic       fp;
    count_e     count;
    rd_kind_e   rd_kind;
    logic [1:0] ext_log2;
    logic       whole_src;
    logic       whole_move;
  } opv_desc_t;

  // registers a group of 2^emul_log2 registers spans
  function automatic logic [3:0] group_regs(logic signed [3:0] emul_log2);
    if (emul_log2 <= 0) return 4'd1;
    else if (emul_log2 == 4'sd1) return 4'd2;
    else if (emul_log2 == 4'sd2) return 4'd4;
    else return 4'd8;
  endfunction

  // EGs a group spans; fractional groups sit in the first EG of their register
  function automatic logic [4:0] group_egs(logic signed [3:0] emul_log2);
    if (emul_log2 < 0) return 5'd1;
    else return {group_regs(emul_log2), 1'b0};
  endfunction

  function automatic logic regs_overlap(logic [4:0] a, logic [3:0] a_regs, logic [4:0] b,
                                        logic [3:0] b_regs);
    logic [5:0] a_end;
    logic [5:0] b_end;
    a_end = {1'b0, a} + {2'b00, a_regs};
    b_end = {1'b0, b} + {2'b00, b_regs};
    return ({1'b0, a} < b_end) && ({1'b0, b} < a_end);
  endfunction

  // destination against one source group, with an EEW of 0 standing for a mask
  function automatic logic overlap_legal(logic [4:0] vd, logic [3:0] vd_regs, logic [2:0] vd_eew,
                                         logic [4:0] vs, logic [3:0] vs_regs, logic [2:0] vs_eew,
                                         logic signed [3:0] vs_emul_log2);
    logic [5:0] vd_end;
    logic [5:0] vs_end;
    vd_end = {1'b0, vd} + {2'b00, vd_regs};
    vs_end = {1'b0, vs} + {2'b00, vs_regs};
    if (!regs_overlap(vd, vd_regs, vs, vs_regs)) return 1'b1;
    else if (vd_eew == vs_eew) return 1'b1;
    else if (vd_eew < vs_eew) return vd == vs;
    else return (vs_emul_log2 >= 0) && (vs > vd) && (vs_end == vd_end);
  endfunction

  function automatic logic is_aligned(logic [4:0] vreg, logic [3:0] regs);
    return (vreg & {1'b0, regs - 4'd1}) == 5'd0;
  endfunction

  function automatic logic signed [3:0] lmul_log2(logic [2:0] lmul);
    return $signed({lmul[2], lmul});
  endfunction

  // one operand's group as vtype and its shape give it
  typedef struct packed {
    logic              vec;       // EMUL range and alignment apply
    logic [2:0]        eew;       // 0 mask, 1..5 for EEW 8..128
    logic signed [3:0] emul;
    logic [3:0]        regs;
    logic [4:0]        egs;
    logic              range_ok;
  } opnd_shape_t;

  function automatic opnd_shape_t shape_of(opnd_e kind, sew_e sew, logic signed [3:0] lmul,
                                           logic [1:0] ext_log2);
    opnd_shape_t       shape;
    logic signed [3:0] sew_s;
    sew_s = $signed({2'b00, sew});
    shape = '0;
    case (kind)
      OPND_SEW: begin
        shape.vec  = 1'b1;
        shape.eew  = {1'b0, sew} + 3'd1;
        shape.emul = lmul;
      end
      OPND_WIDE: begin
        shape.vec  = 1'b1;
        shape.eew  = {1'b0, sew} + 3'd2;
        shape.emul = lmul + 4'sd1;
      end
      OPND_EXT: begin
        shape.vec  = 1'b1;
        shape.eew  = {1'b0, sew} + 3'd1 - {1'b0, ext_log2};
        shape.emul = lmul - $signed({2'b00, ext_log2});
      end
      OPND_E16: begin
        shape.vec  = 1'b1;
        shape.eew  = 3'd2;
        shape.emul = lmul + 4'sd1 - sew_s;
      end
      OPND_MASK: shape.eew = 3'd0;
      OPND_ELEM0: shape.eew = {1'b0, sew} + 3'd1;
      OPND_ELEM0_WIDE: shape.eew = {1'b0, sew} + 3'd2;
      OPND_NONE: shape = '0;
      default: shape = '0;
    endcase
    shape.regs = group_regs(shape.emul);
    shape.egs = group_egs(shape.emul);
    shape.range_ok = (shape.emul >= -4'sd3) && (shape.emul <= 4'sd3);
    return shape;
  endfunction

  // ceil(value / 2^shift)
  function automatic logic [VL_W:0] ceil_shift(logic [VL_W:0] value, logic [3:0] shift);
    logic [VL_W+8:0] sum;
    sum = {8'd0, value} + (({{(VL_W + 8) {1'b0}}, 1'b1} << shift) - 1'b1);
    sum = sum >> shift;
    return sum[VL_W:0];
  endfunction

  // fields of a load or store that need only the instruction bits
  typedef struct packed {
    logic       width_ok;
    sew_e       width_eew;
    logic       whole;
    logic       mask;
    logic       fof;
    logic [3:0] fields;
    logic [3:0] factor;
    logic [9:0] whole_evl;
  } mem_desc_t;

  function automatic mem_desc_t mem_desc(logic [6:0] opcode, logic [2:0] width, logic [1:0] mop,
                                         logic [4:0] lumop, logic [2:0] nf);
    mem_desc_t desc;
    logic unit_stride;
    desc.width_ok = 1'b1;
    case (width)
      3'b000: desc.width_eew = SEW8;
      3'b101: desc.width_eew = SEW16;
      3'b110: desc.width_eew = SEW32;
      3'b111: desc.width_eew = SEW64;
      default: begin
        desc.width_eew = SEW8;
        desc.width_ok  = 1'b0;
      end
    endcase
    unit_stride = mop == MOP_UNIT;
    desc.whole = unit_stride && (lumop == LUMOP_WHOLE);
    desc.mask = unit_stride && (lumop == LUMOP_MASK);
    desc.fof = (opcode == OPC_LOAD_FP) && unit_stride && (lumop == LUMOP_FOF);
    desc.fields = {1'b0, nf} + 4'd1;
    desc.factor = desc.whole ? 4'd1 : desc.fields;
    desc.whole_evl = {desc.fields, 6'd0} >> desc.width_eew;
    return desc;
  endfunction

endpackage

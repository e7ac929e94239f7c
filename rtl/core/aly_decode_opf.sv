module aly_decode_opf
  import aly_pkg::*;
  import aly_decode_pkg::*;
(
    // the destination and opcode fields are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] i_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    output opv_desc_t o_desc
);

  logic      [5:0] funct6;
  logic      [2:0] funct3;
  logic      [4:0] vs1;
  logic      [4:0] vs2;
  logic            vm;
  logic            form_v;
  logic            form_x;
  logic            form_i;
  logic            form_fp;
  logic      [2:0] allow;
  logic            uimm;
  logic            sub_ok;
  logic            vm_one;
  logic            vm_zero;
  opv_desc_t       desc;

  assign funct6 = i_insn[31:26];
  assign vm = i_insn[25];
  assign vs2 = i_insn[24:20];
  assign vs1 = i_insn[19:15];
  assign funct3 = i_insn[14:12];

  assign form_v = (funct3 == F3_OPIVV) || (funct3 == F3_OPMVV) || (funct3 == F3_OPFVV);
  assign form_x = (funct3 == F3_OPIVX) || (funct3 == F3_OPMVX) || (funct3 == F3_OPFVF);
  assign form_i = funct3 == F3_OPIVI;
  assign form_fp = (funct3 == F3_OPFVV) || (funct3 == F3_OPFVF);

  always_comb begin
    desc = '0;
    desc.vd = OPND_SEW;
    desc.vs2 = OPND_SEW;
    desc.vs1 = form_v ? OPND_SEW : OPND_NONE;
    desc.sew_ok = form_fp ? 4'b1100 : 4'b1111;
    desc.count = COUNT_ELEMS;
    desc.rd_kind = RD_NONE;
    desc.fp = form_fp;
    allow = 3'b000;
    uimm = 1'b0;
    sub_ok = 1'b1;
    vm_one = 1'b0;
    vm_zero = 1'b0;

    desc.unit = U_FPU;
    case (funct6)
      6'b000000: begin
        allow = 3'b011;
        desc.func = FPU_ADD;
      end
      6'b000010: begin
        allow = 3'b011;
        desc.func = FPU_SUB;
      end
      6'b000100: begin
        allow = 3'b011;
        desc.func = FPU_MIN;
      end
      6'b000110: begin
        allow = 3'b011;
        desc.func = FPU_MAX;
      end
      6'b000001, 6'b000011, 6'b000101, 6'b000111: begin
        allow = 3'b001;
        desc.unit = U_PERM;
        desc.vd = OPND_ELEM0;
        desc.vs1 = OPND_ELEM0;
        desc.vstart_zero = 1'b1;
        desc.whole_src = 1'b1;
        case (funct6[2:1])
          2'b00:   desc.func = PERM_FREDUSUM;
          2'b01:   desc.func = PERM_FREDOSUM;
          2'b10:   desc.func = PERM_FREDMIN;
          default: desc.func = PERM_FREDMAX;
        endcase
      end
      6'b001000: begin
        allow = 3'b011;
        desc.func = FPU_SGNJ;
      end
      6'b001001: begin
        allow = 3'b011;
        desc.func = FPU_SGNJN;
      end
      6'b001010: begin
        allow = 3'b011;
        desc.func = FPU_SGNJX;
      end
      6'b001110: begin
        allow = 3'b010;
        desc.unit = U_PERM;
        desc.func = PERM_FSLIDE1UP;
        desc.strict_vs2 = 1'b1;
        desc.whole_src = 1'b1;
      end
      6'b001111: begin
        allow = 3'b010;
        desc.unit = U_PERM;
        desc.func = PERM_FSLIDE1DOWN;
        desc.count = COUNT_GATHER;
        desc.whole_src = 1'b1;
      end
      6'b010000: begin
        allow = 3'b011;
        vm_one = 1'b1;
        desc.unit = U_PERM;
        desc.whole_src = 1'b1;
        if (form_x) begin
          desc.func = PERM_FMV_S_F;
          desc.vd = OPND_ELEM0;
          desc.vs2 = OPND_NONE;
          desc.count = COUNT_ELEM0;
          sub_ok = vs2 == 5'd0;
        end else begin
          desc.func = PERM_FMV_F_S;
          desc.vd = OPND_NONE;
          desc.vs1 = OPND_NONE;
          desc.vs2 = OPND_ELEM0;
          desc.rd_kind = RD_F;
          desc.count = COUNT_ONE;
          sub_ok = vs1 == 5'd0;
        end
      end
      6'b010010: begin
        allow = 3'b001;
        desc.vs1 = OPND_NONE;
        case (vs1)
          5'b00000: desc.func = FPU_CVT_XU_F;
          5'b00001: desc.func = FPU_CVT_X_F;
          5'b00010: desc.func = FPU_CVT_F_XU;
          5'b00011: desc.func = FPU_CVT_F_X;
          5'b00110: desc.func = FPU_CVT_RTZ_XU_F;
          5'b00111: desc.func = FPU_CVT_RTZ_X_F;
          5'b01000: desc.func = FPU_WCVT_XU_F;
          5'b01001: desc.func = FPU_WCVT_X_F;
          5'b01010: desc.func = FPU_WCVT_F_XU;
          5'b01011: desc.func = FPU_WCVT_F_X;
          5'b01100: desc.func = FPU_WCVT_F_F;
          5'b01110: desc.func = FPU_WCVT_RTZ_XU_F;
          5'b01111: desc.func = FPU_WCVT_RTZ_X_F;
          5'b10000: desc.func = FPU_NCVT_XU_F;
          5'b10001: desc.func = FPU_NCVT_X_F;
          5'b10010: desc.func = FPU_NCVT_F_XU;
          5'b10011: desc.func = FPU_NCVT_F_X;
          5'b10100: desc.func = FPU_NCVT_F_F;
          5'b10101: desc.func = FPU_NCVT_ROD_F_F;
          5'b10110: desc.func = FPU_NCVT_RTZ_XU_F;
          5'b10111: desc.func = FPU_NCVT_RTZ_X_F;
          default:  sub_ok = 1'b0;
        endcase
        if (vs1[4:3] == 2'b01) begin
          // widening: float source at SEW, or integer source into a float of 2 x SEW
          desc.vd = OPND_WIDE;
          desc.ext_log2 = 2'd1;
          desc.sew_ok = (vs1[2:1] == 2'b01) ? 4'b0110 : 4'b0100;
        end else if (vs1[4:3] == 2'b10) begin
          // narrowing: float source at 2 x SEW, or a float result at SEW
          desc.vs2 = OPND_WIDE;
          desc.sew_ok = ((vs1[2:1] == 2'b00) || (vs1[2:1] == 2'b11)) ? 4'b0110 : 4'b0100;
        end else if (vs1[4:3] != 2'b00) begin
          sub_ok = 1'b0;
        end
      end
      6'b010011: begin
        allow = 3'b001;
        desc.vs1 = OPND_NONE;
        case (vs1)
          5'b00000: desc.func = FPU_SQRT;
          5'b00100: desc.func = FPU_RSQRT7;
          5'b00101: desc.func = FPU_REC7;
          5'b10000: desc.func = FPU_CLASS;
          default:  sub_ok = 1'b0;
        endcase
      end
      6'b010111: begin
        allow = 3'b010;
        desc.func = vm ? FPU_MV : FPU_MERGE;
        if (vm) begin
          desc.vs2 = OPND_NONE;
          sub_ok   = vs2 == 5'd0;
        end
      end
      6'b011000: begin
        allow = 3'b011;
        desc.func = FPU_MFEQ;
        desc.vd = OPND_MASK;
      end
      6'b011001: begin
        allow = 3'b011;
        desc.func = FPU_MFLE;
        desc.vd = OPND_MASK;
      end
      6'b011011: begin
        allow = 3'b011;
        desc.func = FPU_MFLT;
        desc.vd = OPND_MASK;
      end
      6'b011100: begin
        allow = 3'b011;
        desc.func = FPU_MFNE;
        desc.vd = OPND_MASK;
      end
      6'b011101: begin
        allow = 3'b010;
        desc.func = FPU_MFGT;
        desc.vd = OPND_MASK;
      end
      6'b011111: begin
        allow = 3'b010;
        desc.func = FPU_MFGE;
        desc.vd = OPND_MASK;
      end
      6'b100000: begin
        allow = 3'b011;
        desc.func = FPU_DIV;
      end
      6'b100001: begin
        allow = 3'b010;
        desc.func = FPU_RDIV;
      end
      6'b100100: begin
        allow = 3'b011;
        desc.func = FPU_MUL;
      end
      6'b100111: begin
        allow = 3'b010;
        desc.func = FPU_RSUB;
      end
      6'b101000, 6'b101001, 6'b101010, 6'b101011, 6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
        allow = 3'b011;
        desc.vd_src = 1'b1;
        case (funct6[2:0])
          3'b000:  desc.func = FPU_MADD;
          3'b001:  desc.func = FPU_NMADD;
          3'b010:  desc.func = FPU_MSUB;
          3'b011:  desc.func = FPU_NMSUB;
          3'b100:  desc.func = FPU_MACC;
          3'b101:  desc.func = FPU_NMACC;
          3'b110:  desc.func = FPU_MSAC;
          default: desc.func = FPU_NMSAC;
        endcase
      end
      6'b110000, 6'b110010, 6'b110100, 6'b110110, 6'b111000: begin
        allow = 3'b011;
        desc.vd = OPND_WIDE;
        desc.vs2 = (funct6[3:2] == 2'b01) ? OPND_WIDE : OPND_SEW;
        desc.sew_ok = 4'b0100;
        desc.ext_log2 = 2'd1;
        case (funct6[3:1])
          3'b000:  desc.func = FPU_WADD;
          3'b001:  desc.func = FPU_WSUB;
          3'b010:  desc.func = FPU_WADD_W;
          3'b011:  desc.func = FPU_WSUB_W;
          default: desc.func = FPU_WMUL;
        endcase
      end
      6'b110001, 6'b110011: begin
        allow = 3'b001;
        desc.unit = U_PERM;
        desc.func = funct6[1] ? PERM_FWREDOSUM : PERM_FWREDUSUM;
        desc.vd = OPND_ELEM0_WIDE;
        desc.vs1 = OPND_ELEM0_WIDE;
        desc.sew_ok = 4'b0100;
        desc.vstart_zero = 1'b1;
        desc.whole_src = 1'b1;
      end
      6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
        allow = 3'b011;
        desc.vd = OPND_WIDE;
        desc.vd_src = 1'b1;
        desc.sew_ok = 4'b0100;
        desc.ext_log2 = 2'd1;
        case (funct6[1:0])
          2'b00:   desc.func = FPU_WMACC;
          2'b01:   desc.func = FPU_WNMACC;
          2'b10:   desc.func = FPU_WMSAC;
          default: desc.func = FPU_WNMSAC;
        endcase
      end
      default: allow = 3'b000;
    endcase

    // scalar operand of the form
    if (form_i && !desc.whole_move) desc.scalar = uimm ? SCALAR_UIMM : SCALAR_SIMM;
    else if (form_x) desc.scalar = form_fp ? SCALAR_F : SCALAR_X;
    else desc.scalar = SCALAR_NONE;

    desc.ok = ((allow[0] && form_v) || (allow[1] && form_x) || (allow[2] && form_i)) && sub_ok &&
        (!vm_one || vm) && (!vm_zero || !vm);
  end

  assign o_desc = desc;

endmodule

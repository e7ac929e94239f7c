module aly_decode_opm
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

    desc.unit = U_ALU;
    case (funct6)
      6'b000000, 6'b000001, 6'b000010, 6'b000011, 6'b000100, 6'b000101, 6'b000110, 6'b000111: begin
        allow = 3'b001;
        desc.unit = U_PERM;
        desc.vd = OPND_ELEM0;
        desc.vs1 = OPND_ELEM0;
        desc.vstart_zero = 1'b1;
        desc.whole_src = 1'b1;
        case (funct6[2:0])
          3'b000:  desc.func = PERM_REDSUM;
          3'b001:  desc.func = PERM_REDAND;
          3'b010:  desc.func = PERM_REDOR;
          3'b011:  desc.func = PERM_REDXOR;
          3'b100:  desc.func = PERM_REDMINU;
          3'b101:  desc.func = PERM_REDMIN;
          3'b110:  desc.func = PERM_REDMAXU;
          default: desc.func = PERM_REDMAX;
        endcase
      end
      6'b001000, 6'b001001, 6'b001010, 6'b001011: begin
        allow = 3'b011;
        case (funct6[1:0])
          2'b00:   desc.func = ALU_AADDU;
          2'b01:   desc.func = ALU_AADD;
          2'b10:   desc.func = ALU_ASUBU;
          default: desc.func = ALU_ASUB;
        endcase
      end
      6'b001110: begin
        allow = 3'b010;
        desc.unit = U_PERM;
        desc.func = PERM_SLIDE1UP;
        desc.strict_vs2 = 1'b1;
        desc.whole_src = 1'b1;
      end
      6'b001111: begin
        allow = 3'b010;
        desc.unit = U_PERM;
        desc.func = PERM_SLIDE1DOWN;
        desc.count = COUNT_GATHER;
        desc.whole_src = 1'b1;
      end
      6'b010000: begin
        allow = 3'b011;
        vm_one = 1'b1;
        desc.unit = U_PERM;
        desc.whole_src = 1'b1;
        if (form_x) begin
          desc.func = PERM_MV_S_X;
          desc.vd = OPND_ELEM0;
          desc.vs2 = OPND_NONE;
          desc.count = COUNT_ELEM0;
          sub_ok = vs2 == 5'd0;
        end else begin
          desc.vd = OPND_NONE;
          desc.vs1 = OPND_NONE;
          desc.rd_kind = RD_X;
          case (vs1)
            5'b00000: begin
              desc.func  = PERM_MV_X_S;
              desc.vs2   = OPND_ELEM0;
              desc.count = COUNT_ONE;
            end
            5'b10000: begin
              vm_one = 1'b0;
              desc.func = PERM_CPOP;
              desc.vs2 = OPND_MASK;
              desc.count = COUNT_BITS;
              desc.vstart_zero = 1'b1;
            end
            5'b10001: begin
              vm_one = 1'b0;
              desc.func = PERM_FIRST;
              desc.vs2 = OPND_MASK;
              desc.count = COUNT_BITS;
              desc.vstart_zero = 1'b1;
            end
            default: sub_ok = 1'b0;
          endcase
        end
      end
      6'b010010: begin
        allow = 3'b001;
        desc.vs1 = OPND_NONE;
        desc.vs2 = OPND_EXT;
        desc.func = vs1[0] ? ALU_SEXT : ALU_ZEXT;
        case (vs1[4:1])
          4'b0001: begin
            desc.ext_log2 = 2'd3;
            desc.sew_ok   = 4'b1000;
          end
          4'b0010: begin
            desc.ext_log2 = 2'd2;
            desc.sew_ok   = 4'b1100;
          end
          4'b0011: begin
            desc.ext_log2 = 2'd1;
            desc.sew_ok   = 4'b1110;
          end
          default: sub_ok = 1'b0;
        endcase
      end
      6'b010100: begin
        allow = 3'b001;
        desc.unit = U_PERM;
        desc.vs1 = OPND_NONE;
        desc.whole_src = 1'b1;
        case (vs1)
          5'b00001, 5'b00010, 5'b00011: begin
            desc.func = (vs1[1:0] == 2'b01) ? PERM_MSBF :
                        (vs1[1:0] == 2'b10) ? PERM_MSOF : PERM_MSIF;
            desc.vd = OPND_MASK;
            desc.vs2 = OPND_MASK;
            desc.count = COUNT_BITS;
            desc.vstart_zero = 1'b1;
            desc.strict_vs2 = 1'b1;
            desc.v0_guard = 1'b1;
          end
          5'b10000: begin
            desc.func = PERM_IOTA;
            desc.vs2 = OPND_MASK;
            desc.vstart_zero = 1'b1;
            desc.strict_vs2 = 1'b1;
          end
          5'b10001: begin
            desc.func = PERM_ID;
            desc.vs2 = OPND_NONE;
            sub_ok = vs2 == 5'd0;
          end
          default: sub_ok = 1'b0;
        endcase
      end
      6'b010111: begin
        allow = 3'b001;
        vm_one = 1'b1;
        desc.unit = U_PERM;
        desc.func = PERM_COMPRESS;
        desc.vs1 = OPND_MASK;
        desc.vstart_zero = 1'b1;
        desc.strict_vs1 = 1'b1;
        desc.strict_vs2 = 1'b1;
        desc.whole_src = 1'b1;
      end
      6'b011000, 6'b011001, 6'b011010, 6'b011011, 6'b011100, 6'b011101, 6'b011110, 6'b011111: begin
        allow = 3'b001;
        vm_one = 1'b1;
        desc.vd = OPND_MASK;
        desc.vs1 = OPND_MASK;
        desc.vs2 = OPND_MASK;
        desc.count = COUNT_BITS;
        case (funct6[2:0])
          3'b000:  desc.func = ALU_MANDN;
          3'b001:  desc.func = ALU_MAND;
          3'b010:  desc.func = ALU_MOR;
          3'b011:  desc.func = ALU_MXOR;
          3'b100:  desc.func = ALU_MORN;
          3'b101:  desc.func = ALU_MNAND;
          3'b110:  desc.func = ALU_MNOR;
          default: desc.func = ALU_MXNOR;
        endcase
      end
      6'b100000, 6'b100001, 6'b100010, 6'b100011, 6'b100100, 6'b100101, 6'b100110, 6'b100111: begin
        allow = 3'b011;
        desc.unit = U_MUL;
        case (funct6[2:0])
          3'b000:  desc.func = MUL_DIVU;
          3'b001:  desc.func = MUL_DIV;
          3'b010:  desc.func = MUL_REMU;
          3'b011:  desc.func = MUL_REM;
          3'b100:  desc.func = MUL_MULHU;
          3'b101:  desc.func = MUL_MUL;
          3'b110:  desc.func = MUL_MULHSU;
          default: desc.func = MUL_MULH;
        endcase
      end
      6'b101001, 6'b101011, 6'b101101, 6'b101111: begin
        allow = 3'b011;
        desc.unit = U_MUL;
        desc.vd_src = 1'b1;
        case (funct6[2:1])
          2'b00:   desc.func = MUL_MADD;
          2'b01:   desc.func = MUL_NMSUB;
          2'b10:   desc.func = MUL_MACC;
          default: desc.func = MUL_NMSAC;
        endcase
      end
      6'b110000, 6'b110001, 6'b110010, 6'b110011, 6'b110100, 6'b110101, 6'b110110, 6'b110111: begin
        allow = 3'b011;
        desc.vd = OPND_WIDE;
        desc.vs2 = funct6[2] ? OPND_WIDE : OPND_SEW;
        desc.sew_ok = 4'b0111;
        desc.ext_log2 = 2'd1;
        case (funct6[2:0])
          3'b000:  desc.func = ALU_WADDU;
          3'b001:  desc.func = ALU_WADD;
          3'b010:  desc.func = ALU_WSUBU;
          3'b011:  desc.func = ALU_WSUB;
          3'b100:  desc.func = ALU_WADDU_W;
          3'b101:  desc.func = ALU_WADD_W;
          3'b110:  desc.func = ALU_WSUBU_W;
          default: desc.func = ALU_WSUB_W;
        endcase
      end
      6'b111000, 6'b111010, 6'b111011: begin
        allow = 3'b011;
        desc.unit = U_MUL;
        desc.vd = OPND_WIDE;
        desc.sew_ok = 4'b0111;
        desc.ext_log2 = 2'd1;
        desc.func = (funct6[1:0] == 2'b00) ? MUL_WMULU :
                    (funct6[1:0] == 2'b10) ? MUL_WMULSU : MUL_WMUL;
      end
      6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
        allow = (funct6[1:0] == 2'b10) ? 3'b010 : 3'b011;
        desc.unit = U_MUL;
        desc.vd = OPND_WIDE;
        desc.vd_src = 1'b1;
        desc.sew_ok = 4'b0111;
        desc.ext_log2 = 2'd1;
        case (funct6[1:0])
          2'b00:   desc.func = MUL_WMACCU;
          2'b01:   desc.func = MUL_WMACC;
          2'b10:   desc.func = MUL_WMACCUS;
          default: desc.func = MUL_WMACCSU;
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

module aly_decode_opi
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
      6'b000000: begin
        allow = 3'b111;
        desc.func = ALU_ADD;
      end
      6'b000010: begin
        allow = 3'b011;
        desc.func = ALU_SUB;
      end
      6'b000011: begin
        allow = 3'b110;
        desc.func = ALU_RSUB;
      end
      6'b000100: begin
        allow = 3'b011;
        desc.func = ALU_MINU;
      end
      6'b000101: begin
        allow = 3'b011;
        desc.func = ALU_MIN;
      end
      6'b000110: begin
        allow = 3'b011;
        desc.func = ALU_MAXU;
      end
      6'b000111: begin
        allow = 3'b011;
        desc.func = ALU_MAX;
      end
      6'b001001: begin
        allow = 3'b111;
        desc.func = ALU_AND;
      end
      6'b001010: begin
        allow = 3'b111;
        desc.func = ALU_OR;
      end
      6'b001011: begin
        allow = 3'b111;
        desc.func = ALU_XOR;
      end
      6'b001100: begin
        allow = 3'b111;
        uimm = 1'b1;
        desc.unit = U_PERM;
        desc.func = form_v ? PERM_RGATHER_VV : PERM_RGATHER_VX;
        desc.count = COUNT_GATHER;
        desc.strict_vs1 = form_v;
        desc.strict_vs2 = 1'b1;
        desc.whole_src = 1'b1;
      end
      6'b001110: begin
        allow = 3'b111;
        uimm = 1'b1;
        desc.unit = U_PERM;
        desc.func = form_v ? PERM_RGATHEREI16 : PERM_SLIDEUP;
        desc.vs1 = form_v ? OPND_E16 : OPND_NONE;
        desc.count = form_v ? COUNT_GATHER : COUNT_ELEMS;
        desc.strict_vs1 = form_v;
        desc.strict_vs2 = 1'b1;
        desc.whole_src = 1'b1;
      end
      6'b001111: begin
        allow = 3'b110;
        uimm = 1'b1;
        desc.unit = U_PERM;
        desc.func = PERM_SLIDEDOWN;
        desc.count = COUNT_GATHER;
        desc.whole_src = 1'b1;
      end
      6'b010000: begin
        allow = 3'b111;
        vm_zero = 1'b1;
        desc.func = ALU_ADC;
      end
      6'b010001: begin
        allow = 3'b111;
        desc.func = ALU_MADC;
        desc.vd = OPND_MASK;
      end
      6'b010010: begin
        allow = 3'b011;
        vm_zero = 1'b1;
        desc.func = ALU_SBC;
      end
      6'b010011: begin
        allow = 3'b011;
        desc.func = ALU_MSBC;
        desc.vd = OPND_MASK;
      end
      6'b010111: begin
        allow = 3'b111;
        desc.func = vm ? ALU_MV : ALU_MERGE;
        if (vm) begin
          desc.vs2 = OPND_NONE;
          sub_ok   = vs2 == 5'd0;
        end
      end
      6'b011000: begin
        allow = 3'b111;
        desc.func = ALU_MSEQ;
        desc.vd = OPND_MASK;
      end
      6'b011001: begin
        allow = 3'b111;
        desc.func = ALU_MSNE;
        desc.vd = OPND_MASK;
      end
      6'b011010: begin
        allow = 3'b011;
        desc.func = ALU_MSLTU;
        desc.vd = OPND_MASK;
      end
      6'b011011: begin
        allow = 3'b011;
        desc.func = ALU_MSLT;
        desc.vd = OPND_MASK;
      end
      6'b011100: begin
        allow = 3'b111;
        desc.func = ALU_MSLEU;
        desc.vd = OPND_MASK;
      end
      6'b011101: begin
        allow = 3'b111;
        desc.func = ALU_MSLE;
        desc.vd = OPND_MASK;
      end
      6'b011110: begin
        allow = 3'b110;
        desc.func = ALU_MSGTU;
        desc.vd = OPND_MASK;
      end
      6'b011111: begin
        allow = 3'b110;
        desc.func = ALU_MSGT;
        desc.vd = OPND_MASK;
      end
      6'b100000: begin
        allow = 3'b111;
        desc.func = ALU_SADDU;
      end
      6'b100001: begin
        allow = 3'b111;
        desc.func = ALU_SADD;
      end
      6'b100010: begin
        allow = 3'b011;
        desc.func = ALU_SSUBU;
      end
      6'b100011: begin
        allow = 3'b011;
        desc.func = ALU_SSUB;
      end
      6'b100101: begin
        allow = 3'b111;
        uimm = 1'b1;
        desc.func = ALU_SLL;
      end
      6'b100111: begin
        allow = 3'b111;
        if (form_i) begin
          // vmv<nr>r.v, the immediate holds the register count minus one
          vm_one = 1'b1;
          desc.func = ALU_MVR;
          desc.whole_move = 1'b1;
          desc.count = COUNT_WHOLE;
          sub_ok = (vs1 == 5'd0) || (vs1 == 5'd1) || (vs1 == 5'd3) || (vs1 == 5'd7);
        end else begin
          desc.unit = U_MUL;
          desc.func = MUL_SMUL;
        end
      end
      6'b101000: begin
        allow = 3'b111;
        uimm = 1'b1;
        desc.func = ALU_SRL;
      end
      6'b101001: begin
        allow = 3'b111;
        uimm = 1'b1;
        desc.func = ALU_SRA;
      end
      6'b101010: begin
        allow = 3'b111;
        uimm = 1'b1;
        desc.func = ALU_SSRL;
      end
      6'b101011: begin
        allow = 3'b111;
        uimm = 1'b1;
        desc.func = ALU_SSRA;
      end
      6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
        allow = 3'b111;
        uimm = 1'b1;
        desc.vs2 = OPND_WIDE;
        desc.sew_ok = 4'b0111;
        case (funct6[1:0])
          2'b00:   desc.func = ALU_NSRL;
          2'b01:   desc.func = ALU_NSRA;
          2'b10:   desc.func = ALU_NCLIPU;
          default: desc.func = ALU_NCLIP;
        endcase
      end
      6'b110000, 6'b110001: begin
        allow = 3'b001;
        desc.unit = U_PERM;
        desc.func = funct6[0] ? PERM_WREDSUM : PERM_WREDSUMU;
        desc.vd = OPND_ELEM0_WIDE;
        desc.vs1 = OPND_ELEM0_WIDE;
        desc.sew_ok = 4'b0111;
        desc.vstart_zero = 1'b1;
        desc.whole_src = 1'b1;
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

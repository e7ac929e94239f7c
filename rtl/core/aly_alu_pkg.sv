package aly_alu_pkg;
  import aly_pkg::*;

  localparam int unsigned NUM_SEWS = 4;

  typedef enum logic [3:0] {
    RES_SUM,
    RES_LOGIC,
    RES_LEFT,
    RES_RIGHT,
    RES_MASK,
    RES_MINMAX,
    RES_MERGE,
    RES_A,
    RES_B,
    RES_SAT,
    RES_ROUND,
    RES_NARROW
  } result_e;

  typedef enum logic [1:0] {
    CIN_ZERO,
    CIN_ONE,
    CIN_MASK,
    CIN_NOT_MASK
  } carry_e;

  typedef enum logic [1:0] {
    LOGIC_AND,
    LOGIC_OR,
    LOGIC_XOR
  } logic_e;

  typedef enum logic [2:0] {
    CMP_EQ,
    CMP_NE,
    CMP_LT,
    CMP_LE,
    CMP_GT,
    CMP_CARRY,
    CMP_BORROW
  } compare_e;

  // datapath controls, decoded at issue
  typedef struct packed {
    result_e  result_sel;
    carry_e   carry_sel;
    logic_e   logic_sel;
    compare_e compare_sel;
    logic     sign;
    logic     swap;
    logic     invert_y;
    logic     flip;
    logic     invert_logic_b;
    logic     invert_logic_out;
    logic     pick_b_on_lt;
    logic     average;
    logic     clip;
    logic     saturating;
  } alu_ctrl_t;

  function automatic alu_ctrl_t alu_decode(alu_op_e func, logic vm);
    alu_ctrl_t ctrl;
    ctrl = '0;
    ctrl.result_sel = RES_SUM;
    ctrl.carry_sel = CIN_ZERO;
    ctrl.logic_sel = LOGIC_AND;
    ctrl.compare_sel = CMP_EQ;

    case (func)
      ALU_ADD, ALU_WADDU, ALU_WADDU_W: ;
      ALU_WADD, ALU_WADD_W: ctrl.sign = 1'b1;
      ALU_SUB, ALU_WSUBU, ALU_WSUBU_W: begin
        ctrl.invert_y  = 1'b1;
        ctrl.carry_sel = CIN_ONE;
      end
      ALU_WSUB, ALU_WSUB_W: begin
        ctrl.invert_y = 1'b1;
        ctrl.carry_sel = CIN_ONE;
        ctrl.sign = 1'b1;
      end
      ALU_RSUB: begin
        ctrl.swap = 1'b1;
        ctrl.invert_y = 1'b1;
        ctrl.carry_sel = CIN_ONE;
      end
      ALU_ADC: ctrl.carry_sel = CIN_MASK;
      ALU_SBC: begin
        ctrl.invert_y  = 1'b1;
        ctrl.carry_sel = CIN_NOT_MASK;
      end
      ALU_MADC: begin
        ctrl.carry_sel   = vm ? CIN_ZERO : CIN_MASK;
        ctrl.result_sel  = RES_MASK;
        ctrl.compare_sel = CMP_CARRY;
      end
      ALU_MSBC: begin
        ctrl.invert_y = 1'b1;
        ctrl.carry_sel = vm ? CIN_ONE : CIN_NOT_MASK;
        ctrl.result_sel = RES_MASK;
        ctrl.compare_sel = CMP_BORROW;
      end

      ALU_AND, ALU_MAND: ctrl.result_sel = RES_LOGIC;
      ALU_OR, ALU_MOR: begin
        ctrl.result_sel = RES_LOGIC;
        ctrl.logic_sel  = LOGIC_OR;
      end
      ALU_XOR, ALU_MXOR: begin
        ctrl.result_sel = RES_LOGIC;
        ctrl.logic_sel  = LOGIC_XOR;
      end
      ALU_MNAND: begin
        ctrl.result_sel = RES_LOGIC;
        ctrl.invert_logic_out = 1'b1;
      end
      ALU_MANDN: begin
        ctrl.result_sel = RES_LOGIC;
        ctrl.invert_logic_b = 1'b1;
      end
      ALU_MNOR: begin
        ctrl.result_sel = RES_LOGIC;
        ctrl.logic_sel = LOGIC_OR;
        ctrl.invert_logic_out = 1'b1;
      end
      ALU_MORN: begin
        ctrl.result_sel = RES_LOGIC;
        ctrl.logic_sel = LOGIC_OR;
        ctrl.invert_logic_b = 1'b1;
      end
      ALU_MXNOR: begin
        ctrl.result_sel = RES_LOGIC;
        ctrl.logic_sel = LOGIC_XOR;
        ctrl.invert_logic_out = 1'b1;
      end

      ALU_SLL: ctrl.result_sel = RES_LEFT;
      ALU_SRL: ctrl.result_sel = RES_RIGHT;
      ALU_SRA: begin
        ctrl.result_sel = RES_RIGHT;
        ctrl.sign = 1'b1;
      end

      ALU_MINU, ALU_MIN, ALU_MAXU, ALU_MAX: begin
        ctrl.result_sel = RES_MINMAX;
        ctrl.invert_y = 1'b1;
        ctrl.carry_sel = CIN_ONE;
        ctrl.sign = (func == ALU_MIN) || (func == ALU_MAX);
        ctrl.flip = ctrl.sign;
        ctrl.pick_b_on_lt = (func == ALU_MAXU) || (func == ALU_MAX);
      end

      ALU_MSEQ, ALU_MSNE: begin
        ctrl.result_sel  = RES_MASK;
        ctrl.compare_sel = (func == ALU_MSEQ) ? CMP_EQ : CMP_NE;
      end
      ALU_MSLTU, ALU_MSLT, ALU_MSLEU, ALU_MSLE, ALU_MSGTU, ALU_MSGT: begin
        ctrl.result_sel = RES_MASK;
        ctrl.invert_y = 1'b1;
        ctrl.carry_sel = CIN_ONE;
        ctrl.sign = (func == ALU_MSLT) || (func == ALU_MSLE) || (func == ALU_MSGT);
        ctrl.flip = ctrl.sign;
        if ((func == ALU_MSLTU) || (func == ALU_MSLT)) begin
          ctrl.compare_sel = CMP_LT;
        end else if ((func == ALU_MSLEU) || (func == ALU_MSLE)) begin
          ctrl.compare_sel = CMP_LE;
        end else begin
          ctrl.compare_sel = CMP_GT;
        end
      end

      ALU_MERGE: ctrl.result_sel = RES_MERGE;
      ALU_MV: ctrl.result_sel = RES_B;
      ALU_MVR, ALU_ZEXT: ctrl.result_sel = RES_A;
      ALU_SEXT: begin
        ctrl.result_sel = RES_A;
        ctrl.sign = 1'b1;
      end

      ALU_NSRL: ctrl.result_sel = RES_NARROW;
      ALU_NSRA: begin
        ctrl.result_sel = RES_NARROW;
        ctrl.sign = 1'b1;
      end

      ALU_SADDU, ALU_SADD: begin
        ctrl.result_sel = RES_SAT;
        ctrl.saturating = 1'b1;
        ctrl.sign = func == ALU_SADD;
      end
      ALU_SSUBU, ALU_SSUB: begin
        ctrl.result_sel = RES_SAT;
        ctrl.saturating = 1'b1;
        ctrl.invert_y = 1'b1;
        ctrl.carry_sel = CIN_ONE;
        ctrl.sign = func == ALU_SSUB;
      end

      ALU_AADDU, ALU_AADD: begin
        ctrl.result_sel = RES_ROUND;
        ctrl.average = 1'b1;
        ctrl.sign = func == ALU_AADD;
      end
      ALU_ASUBU, ALU_ASUB: begin
        ctrl.result_sel = RES_ROUND;
        ctrl.average = 1'b1;
        ctrl.invert_y = 1'b1;
        ctrl.carry_sel = CIN_ONE;
        ctrl.sign = func == ALU_ASUB;
      end

      ALU_SSRL: ctrl.result_sel = RES_ROUND;
      ALU_SSRA: begin
        ctrl.result_sel = RES_ROUND;
        ctrl.sign = 1'b1;
      end
      ALU_NCLIPU: begin
        ctrl.result_sel = RES_NARROW;
        ctrl.clip = 1'b1;
      end
      ALU_NCLIP: begin
        ctrl.result_sel = RES_NARROW;
        ctrl.clip = 1'b1;
        ctrl.sign = 1'b1;
      end

      default: ;
    endcase
    return ctrl;
  endfunction

  // widen each element of the low part of a word to the element width
  function automatic logic [LANE_W-1:0] alu_extend(logic [LANE_W-1:0] data, sew_e sew,
                                                   logic [1:0] spread, logic signed_ext);
    logic [LANE_W-1:0] result;
    result = data;
    for (int unsigned s = 1; s < NUM_SEWS; s++) begin
      for (int unsigned k = 1; k <= s; k++) begin
        if ((sew == sew_e'(s)) && (spread == 2'(k))) begin
          for (int unsigned j = 0; j < (LANE_W >> (3 + s)); j++) begin
            for (int unsigned p = 0; p < (8 << s); p++) begin
              result[j*(8<<s)+p] = (p < ((8 << s) >> k)) ? data[j*((8<<s)>>k)+p] :
                  (signed_ext && data[j*((8<<s)>>k)+((8<<s)>>k)-1]);
            end
          end
        end
      end
    end
    return result;
  endfunction

endpackage

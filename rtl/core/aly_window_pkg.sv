package aly_window_pkg;

  import aly_pkg::*;

  // issue queues
  localparam int unsigned UNITS = 5;
  localparam int unsigned UQ_ALU = 0;
  localparam int unsigned UQ_MUL = 1;
  localparam int unsigned UQ_FPU = 2;
  localparam int unsigned UQ_PERM = 3;
  localparam int unsigned UQ_MEM = 4;
  localparam int unsigned FIXED_UNITS = 3;

  // source slots; v0 is a fourth group that needs no read port
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_VS1 = 0;
  localparam int unsigned SLOT_VS2 = 1;
  localparam int unsigned SLOT_VD = 2;
  localparam int unsigned SLOT_V0 = 3;
  localparam int unsigned GROUPS = 4;

  localparam int unsigned EGP_W = EG_IDX_W + 1;
  localparam int unsigned LAT_W = $clog2(RESV_DEPTH);
  localparam int unsigned PORT_W = $clog2(VRF_RD_PORTS + 1);
  localparam int unsigned FIELD_EGS_W = 5;

  // memory chunks of one instruction: at most 16 EGs of the wider of data and index
  localparam int unsigned CHUNKS = 16;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);

  typedef struct packed {
    logic                valid;
    logic [EG_IDX_W-1:0] eg;
    logic [2:0]          part;
    logic [1:0]          shift;
    logic                whole;
    logic [EG_IDX_W-1:0] base;
    logic [EGP_W-1:0]    bound;
  } cand_src_t;

  typedef struct packed {
    logic                valid;
    logic [EG_IDX_W-1:0] eg;
    wmode_e              mode;
    logic                half;
    logic [4:0]          midx;
    logic                eg_done;
    logic                whole;
  } cand_dst_t;

  // next EG op of one issue queue, held in a register ahead of the issue decision
  typedef struct packed {
    logic                   valid;
    logic                   fresh;           // no op of the instruction issued yet
    logic                   lone;            // memory access with no active element at all
    logic [TAG_W-1:0]       tag;
    logic [OPI_W-1:0]       idx;
    logic [OPI_W-1:0]       remain;
    logic                   mem;
    logic                   mask_src;
    cand_src_t [SLOTS-1:0]  src;
    cand_dst_t              dst;
    logic [OPI_W-1:0]       kidx;
    sew_e                   wsew;
    logic                   bits;
    logic [VL_W-1:0]        evl;
    logic [2:0]             field;
    logic [2:0]             last_field;
    logic [FIELD_EGS_W-1:0] field_egs;
    logic [EG_IDX_W-1:0]    data_base;
    logic [EG_IDX_W-1:0]    chunk_eg;
    logic [2:0]             chunk_part;
    logic [1:0]             data_shift;
    logic [EG_IDX_W-1:0]    field_off;
    logic                   index_valid;
    logic                   collect;
    logic [4:0]             collect_remain;
    logic [SLOTS-1:0]       emit_src_valid;
    logic                   emit_dst_valid;
    logic                   emit_pair;
    unit_e                  unit;
    logic [7:0]             func;
    sew_e                   sew;
    logic [2:0]             lmul;
    logic [1:0]             ext_log2;
    logic [1:0]             vxrm;
    logic [2:0]             frm;
    logic                   vm;
    logic [63:0]            scalar;
    logic [63:0]            scalar2;
    logic [VL_W-1:0]        vl;
    logic [VL_W-1:0]        vstart;
    mem_mode_e              mem_mode;
    sew_e                   mem_eew;
    sew_e                   idx_eew;
    logic [2:0]             nf;
  } cand_t;

  function automatic logic [2:0] unit_queue(unit_e unit);
    case (unit)
      U_ALU: return 3'(UQ_ALU);
      U_MUL: return 3'(UQ_MUL);
      U_FPU: return 3'(UQ_FPU);
      U_PERM: return 3'(UQ_PERM);
      U_NONE, U_CSR, U_LD, U_ST: return 3'(UQ_MEM);
      default: return 3'(UQ_MEM);
    endcase
  endfunction

  function automatic logic is_mem_unit(unit_e unit);
    return (unit == U_LD) || (unit == U_ST);
  endfunction

  function automatic logic is_mask_logic(unit_e unit, logic [7:0] func);
    return (unit == U_ALU) && (func >= 8'(ALU_MAND)) && (func <= 8'(ALU_MXNOR));
  endfunction

  // permutes that read the whole vs2 group before writing the first destination EG
  function automatic logic is_two_pass(unit_e unit, logic [7:0] func);
    return (unit == U_PERM) &&
           ((func == 8'(PERM_SLIDEDOWN)) || (func == 8'(PERM_SLIDE1DOWN)) ||
            (func == 8'(PERM_FSLIDE1DOWN)) || (func == 8'(PERM_RGATHER_VV)) ||
            (func == 8'(PERM_RGATHER_VX)) || (func == 8'(PERM_RGATHEREI16)));
  endfunction

  // element width and count by which a memory access numbers its chunks and enables its elements;
  // both read the memory fields of the instruction record only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sew_e mem_span_sew(insn_t insn);
    if (insn.mem_mode == MM_MASK) return SEW8;
    if ((insn.mem_mode == MM_IDX_UNORD || insn.mem_mode == MM_IDX_ORD) &&
        (insn.idx_eew > insn.mem_eew)) begin
      return insn.idx_eew;
    end
    return insn.mem_eew;
  endfunction

  function automatic logic [VL_W-1:0] mem_span_evl(insn_t insn);
    if (insn.mem_mode == MM_MASK) return (insn.vl + VL_W'(3'd7)) >> 3;
    if (insn.mem_mode == MM_WHOLE) begin
      return VL_W'({1'b0, insn.nf} + 4'd1) << (3'd6 - 3'(insn.mem_eew));
    end
    return insn.vl;
  endfunction

  // elements below the span's vl, each compared on its own without forming the span's vl, so
  // the byte count of a mask access adds no carry chain in front of the compares
  function automatic logic [VLEN-1:0] mem_span_below(insn_t insn);
    logic [VLEN-1:0] below;
    for (int unsigned e = 0; e < VLEN; e++) begin
      if (insn.mem_mode == MM_MASK) begin
        below[e] = 32'(insn.vl) > 8 * e;
      end else if (insn.mem_mode == MM_WHOLE) begin
        below[e] = e < ((32'(insn.nf) + 32'd1) << (3'd6 - 3'(insn.mem_eew)));
      end else begin
        below[e] = e < 32'(insn.vl);
      end
    end
    return below;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [VLEN-1:0] elems_below(logic [VL_W-1:0] evl);
    logic [VLEN-1:0] below;
    for (int unsigned e = 0; e < VLEN; e++) begin
      below[e] = VL_W'(e) < evl;
    end
    return below;
  endfunction

  // lowest chunk of a set, 0 for an empty set
  function automatic logic [CHUNK_W-1:0] lowest_chunk(logic [CHUNKS-1:0] chunks);
    logic [CHUNK_W-1:0] lowest;
    lowest = '0;
    for (int k = CHUNKS - 1; k >= 0; k--) begin
      if (chunks[k]) begin
        lowest = CHUNK_W'(unsigned'(k));
      end
    end
    return lowest;
  endfunction

  function automatic logic [CHUNKS-1:0] chunks_above(logic [OPI_W-1:0] chunk);
    logic [CHUNKS-1:0] above;
    for (int unsigned k = 0; k < CHUNKS; k++) begin
      above[k] = OPI_W'(k) > chunk;
    end
    return above;
  endfunction

  // v0 is an operand of merges and carry ops, not a mask, so every body element is written
  function automatic logic v0_operand(unit_e unit, logic [7:0] func);
    return ((unit == U_ALU) &&
            ((func == 8'(ALU_MERGE)) || (func == 8'(ALU_ADC)) || (func == 8'(ALU_SBC)) ||
             (func == 8'(ALU_MADC)) || (func == 8'(ALU_MSBC)))) ||
           ((unit == U_FPU) && (func == 8'(FPU_MERGE)));
  endfunction

endpackage

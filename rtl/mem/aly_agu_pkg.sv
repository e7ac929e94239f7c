package aly_agu_pkg;
  import aly_pkg::*;

  // sizes of the memory pipeline queues
  localparam int unsigned AGU_SLOTS = 4;
  localparam int unsigned OPQ_DEPTH = 8;
  localparam int unsigned OPQ_PTR_W = $clog2(OPQ_DEPTH);
  localparam int unsigned HOLD_DEPTH = 16;
  localparam int unsigned HOLD_IDX_W = $clog2(HOLD_DEPTH);
  localparam int unsigned IQ_DEPTH = 8;
  localparam int unsigned IQ_IDX_W = $clog2(IQ_DEPTH);
  localparam int unsigned BQ_DEPTH = 8;
  localparam int unsigned BQ_IDX_W = $clog2(BQ_DEPTH);
  localparam int unsigned SDQ_DEPTH = 16;
  localparam int unsigned ALQ_DEPTH = 8;
  localparam int unsigned RSP_PORTS = TCM_BANKS + 2;
  // elements of one store between push and answer: the store data queue, every bank queue word
  // with up to AGU_SLOTS elements merged into it and every held word at its merge limit (528)
  localparam int unsigned CNT_W = 10;
  localparam int unsigned READS_W = 9;
  localparam int unsigned JOIN_W = 3;
  localparam int unsigned HOLD_WORDS = 4;

  // request bookkeeping carried through the bank queues and the AXI queues
  typedef struct packed {
    logic [IQ_IDX_W-1:0] iq;
    logic [HOLD_IDX_W-1:0] hold;
    logic [5:0] shift;  // destination byte of word byte 0, plus 8
    logic [4:0] first;  // first destination byte taken from the word
    logic [4:0] final_byte;  // last destination byte taken from the word
    logic partial;
    logic word;  // a whole word of a unit-stride group, addr is its first byte
    logic seg;  // a word of one segment, stores write it alone, loads spread its fields
    logic [2:0] field_last;  // last field of a segment word
    logic [JOIN_W-1:0] joined;  // later elements merged into this write
    logic [2:0] size;
    logic [VL_W-1:0] elem;
    logic [2:0] field;
    logic [PA_WIDTH-1:0] addr;
  } mem_meta_t;

  typedef struct packed {
    logic                   we;
    logic [TCM_WORD_AW-1:0] word;
    logic [63:0]            wdata;
    logic [7:0]             wstrb;
    mem_meta_t              meta;
  } bank_req_t;

  typedef struct packed {
    logic                  valid;
    logic [TCM_BANK_W-1:0] bank;
    bank_req_t             req;
  } bank_push_t;

  // returned word on its way to the hold buffer
  typedef struct packed {
    logic        valid;
    logic        err;
    logic        dropped;  // never read, the instruction was aborted
    logic [63:0] data;
    mem_meta_t   meta;
  } load_rsp_t;

  typedef struct packed {
    logic      valid;
    logic      err;
    logic      dropped;  // never performed, a fault or an abort cut the store before it
    mem_meta_t meta;
  } store_rsp_t;

  // memory op held in the AGU op queue, with its operands and start address
  typedef struct packed {
    eg_op_t          op;
    logic [EG_W-1:0] index;
    logic [EG_W-1:0] data;
    logic [63:0]     addr;
    logic [4:0]      first;
  } agu_opq_entry_t;

  // registered copy of a queued op for stage 1, the index stays in the queue
  typedef struct packed {
    eg_op_t          op;
    logic [EG_W-1:0] data;
    logic [63:0]     addr;
    logic [4:0]      first;
  } agu_op_copy_t;

  // one element, or one word of a unit-stride group, between the AGU stages
  typedef struct packed {
    logic            valid;
    logic [63:0]     addr;
    logic [63:0]     addr_end;
    logic            misaligned;
    logic [VL_W-1:0] elem;
    logic [5:0]      shift;
    logic [4:0]      first;
    logic [4:0]      final_byte;
    logic [63:0]     wdata;
    logic [7:0]      wstrb;
    logic [2:0]      field;       // first field in the word
    logic [2:0]      field_hi;    // first field in the upper half of a segment word
    logic [2:0]      field_last;  // last field in a segment word
  } agu_slot_t;

  typedef struct packed {
    logic                      valid;
    logic                      discard;
    logic                      unit;
    logic [OPQ_PTR_W-1:0]      ptr;
    logic [TAG_W-1:0]          tag;
    logic                      store;
    logic                      fof;
    logic [2:0]                field;
    logic                      seg_word;    // words of one segment with its fields merged
    logic [2:0]                seg_span;    // hold entries a load's walk reserves past field 0
    logic                      seg_close;   // last field op of a segment load's chunk
    logic                      seg_stop;    // ends a segment load whose walk faulted
    logic                      seg_more;    // the segment goes on in the next beat
    logic [2:0]                next_field;
    logic                      op_first;
    logic                      op_last;
    logic                      beat_first;
    logic                      beat_last;
    logic [63:0]               op_addr;
    logic [5:0]                restart;
    logic [5:0]                chunk;
    vrf_dst_t                  dst;
    sew_e                      eew;
    logic [MAX_ELEMS_EG-1:0]   wr_en;
    logic [VL_W-1:0]           bit0_elem;
    logic [VL_W-1:0]           op_elem;
    agu_slot_t [AGU_SLOTS-1:0] slot;
  } agu_beat_t;

  // outcome of the stage 2 checks for one beat
  typedef struct packed {
    logic                         replay;
    logic                         fault;
    logic [$clog2(AGU_SLOTS)-1:0] fault_slot;
    logic [2:0]                   field;
    logic [63:0]                  tval;
    logic                         trim;        // the fault slot keeps its lower half
    cause_e                       cause;
    fault_src_e                   src;
    logic [AGU_SLOTS-1:0]         go_tcm;
    logic [AGU_SLOTS-1:0]         go_axi;
  } agu_check_t;

  typedef struct packed {
    logic            valid;
    cause_e          cause;
    fault_src_e      src;
    logic [VL_W-1:0] elem;
    logic [2:0]      field;  // lower fields of the same segment are written
    logic [63:0]     tval;
  } mem_fault_t;

  // one memory instruction in program order between its first beat and its report
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             store;
    logic             fof;
    logic             agu_done;
    logic             load_done;
    logic             aborted;
    logic             checked;       // a load reported checked ahead of its done
    logic [CNT_W-1:0] outstanding;
    logic [VL_W-1:0]  cursor;        // one past the highest element sent to memory
    logic [2:0]       cursor_field;
    logic [VL_W:0]    unsure;        // elements of abandoned AXI writes
    logic             axi;           // an element went to the AXI manager
  } lsu_iq_t;

  // byte position of element j in an operand spread to the wider element
  function automatic logic [4:0] spread_pos(logic [5:0] j, logic [1:0] wide, logic [1:0] own);
    logic [5:0] per_lane_log;
    logic [5:0] lane;
    logic [5:0] slot;
    per_lane_log = 6'(3 - wide);
    lane         = j >> per_lane_log;
    slot         = j & ((6'd1 << per_lane_log) - 6'd1);
    return 5'((lane << 3) + (slot << own));
  endfunction

endpackage

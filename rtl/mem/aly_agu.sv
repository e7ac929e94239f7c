module aly_agu
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_flush,
    input  logic                                          i_op_valid,
    input  eg_op_t                                        i_op,
    output logic                                          o_op_ready,
    input  logic       [VRF_RD_PORTS-1:0][      EG_W-1:0] i_rd_data,
    input  logic       [ PMP_REGIONS-1:0][           7:0] i_pmp_cfg,
    input  logic       [ PMP_REGIONS-1:0][PMP_ADDR_W-1:0] i_pmp_addr,
    input  logic       [             1:0]                 i_priv,
    output agu_beat_t                                     o_beat,
    output agu_check_t                                    o_check,
    output logic                                          o_take,
    input  logic                                          i_accept,
    input  logic                                          i_kill,
    input  logic       [       TAG_W-1:0]                 i_kill_tag,
    output logic                                          o_idle
);

  localparam int unsigned QPTR_W = OPQ_PTR_W + 1;
  localparam int unsigned TCM_LSB = TCM_AW;
  localparam int unsigned SEG_FIELDS = 8;
  localparam int unsigned SEG_WORDS = 8;

  typedef enum logic [1:0] {
    PH_NEXT  = 2'd0,
    PH_SETUP = 2'd1,
    PH_BEAT  = 2'd2
  } phase_e;

  // op capture, one cycle after issue when the operands arrive
  eg_op_t                               op_r;
  logic                                 op_valid_r;
  eg_op_t    [ OPQ_DEPTH-1:0]           opq_op_r;
  logic      [ OPQ_DEPTH-1:0][EG_W-1:0] opq_index_r;
  logic      [ OPQ_DEPTH-1:0][EG_W-1:0] opq_data_r;
  logic      [    QPTR_W-1:0]           wr_ptr_r;
  logic      [    QPTR_W-1:0]           head_r;
  logic      [    QPTR_W-1:0]           used;

  // stage 1 state
  logic      [    QPTR_W-1:0]           s1_ptr_r;
  phase_e                               phase_r;
  logic                                 unit_beat1_r;
  logic      [           5:0]           group_j_r;
  logic                                 elem_mode_r;
  logic                                 replay_r;
  logic                                 first_beat_r;
  logic      [           5:0]           restart_r;
  logic      [          63:0]           base_r;
  logic      [          63:0]           stride_r;
  logic      [          63:0]           stride3_r;
  logic      [          63:0]           unit_addr_r;
  logic      [          63:0]           chunk_addr_r;
  logic      [          63:0]           group_addr_r;
  logic      [          63:0]           group_end_r;
  logic      [          63:0]           index_base_r;
  logic      [          63:0]           index_end_r;
  logic      [      EG_W-1:0]           index_hold_r;
  logic      [           2:0]           field_r;
  logic      [           5:0]           chunk;
  logic                                 dead_r;
  logic      [     TAG_W-1:0]           dead_tag_r;
  logic                                 limit_r;
  logic      [     TAG_W-1:0]           limit_tag_r;
  logic      [      VL_W-1:0]           limit_elem_r;

  // segment store walk: the fields of a chunk are gathered, then written segment by segment
  logic      [SEG_FIELDS-1:0][EG_W-1:0] seg_buf_r;
  logic                                 seg_walk_r;
  logic      [           5:0]           seg_j_r;
  logic                                 seg_half_r;
  logic      [          63:0]           seg_addr_r;

  // stage 2 state
  agu_beat_t                            s2_r;

  logic                                 primed_r;

  logic                                 s2_done;
  logic                                 s2_ready;
  logic                                 redirect_replay;
  logic                                 redirect_fault;
  logic                                 free_op;

  assign used       = wr_ptr_r - head_r;
  assign o_op_ready = i_rst_n && (QPTR_W'(op_valid_r) + used) < QPTR_W'(OPQ_DEPTH);
  assign o_idle     = !op_valid_r && used == '0 && !s2_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= i_op_valid && o_op_ready;
    end
  end

  // port 3 does not exist, the window never selects it
  function automatic logic [EG_W-1:0] port_data(logic [1:0] port);
    case (port)
      2'd1:    return i_rd_data[1];
      2'd2:    return i_rd_data[2];
      default: return i_rd_data[0];
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_op_valid && o_op_ready) begin
      op_r <= i_op;
    end
    if (op_valid_r) begin
      opq_op_r[wr_ptr_r[OPQ_PTR_W-1:0]]    <= op_r;
      opq_index_r[wr_ptr_r[OPQ_PTR_W-1:0]] <= port_data(op_r.opa.port);
      opq_data_r[wr_ptr_r[OPQ_PTR_W-1:0]]  <= port_data(op_r.opc.port);
    end
  end

  // an aborted instruction loses every op still here or still to come
  logic             kill_r;
  logic [TAG_W-1:0] kill_tag_r;
  logic             killing;
  logic [TAG_W-1:0] killing_tag;
  logic             s2_killed;

  assign killing     = i_kill || kill_r;
  assign killing_tag = i_kill ? i_kill_tag : kill_tag_r;

  // current op and its shape
  // the op record is shared with the other units, the AGU reads its memory fields
  /* verilator lint_off UNUSEDSIGNAL */
  eg_op_t            op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [EG_W-1:0] op_index;
  logic   [EG_W-1:0] op_data;
  logic              op_avail;
  logic   [     1:0] size_log;
  logic   [     1:0] wide_log;
  logic   [     2:0] chunk_log;
  logic              indexed;
  logic              strided;
  logic              unit_class;
  logic   [     2:0] fields;
  logic   [     4:0] part_elems;
  logic   [VL_W-1:0] elem_base;
  logic   [    63:0] size_bytes;
  logic   [     6:0] seg_bytes;
  logic              op_dead;
  logic              elem_op;
  logic              seg_store;
  logic              seg_gather;
  logic              empty_op;

  assign op = opq_op_r[s1_ptr_r[OPQ_PTR_W-1:0]];
  // the window numbers memory ops by chunk and leaves out indexed chunks without an active element
  assign chunk = 6'(op.idx);
  assign op_index = index_hold_r;
  assign op_data = opq_data_r[s1_ptr_r[OPQ_PTR_W-1:0]];
  assign op_avail = s1_ptr_r != wr_ptr_r;
  assign indexed = op.mem_mode == MM_IDX_UNORD || op.mem_mode == MM_IDX_ORD;
  assign strided = op.mem_mode == MM_STRIDE;
  assign size_log = op.mem_eew;
  assign wide_log = (indexed && op.idx_eew > op.mem_eew) ? op.idx_eew : op.mem_eew;
  assign chunk_log = 3'd5 - {1'b0, wide_log};
  assign unit_class = op.mem_mode == MM_WHOLE || op.mem_mode == MM_MASK ||
      ((op.mem_mode == MM_UNIT || op.mem_mode == MM_FOF) && op.nf == '0);
  assign fields = unit_class ? 3'd0 : op.nf;
  assign size_bytes = 64'd1 << size_log;
  assign seg_bytes = ({4'd0, fields} + 7'd1) << size_log;
  assign elem_base = VL_W'(chunk) << chunk_log;
  assign op_dead = (dead_r && op.tag == dead_tag_r) || (killing && op.tag == killing_tag);
  assign elem_op = !unit_class || elem_mode_r;
  assign seg_store = op.unit == U_ST && fields != '0;
  assign seg_gather = seg_store && !seg_walk_r;
  assign empty_op = !unit_class && op.elem_en == '0;

  // op after the current one, set up during the last beat of the op before it; it is still in
  // the capture register when the window issues just in time
  /* verilator lint_off UNUSEDSIGNAL */
  eg_op_t              next_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [QPTR_W-1:0] next_ptr;
  logic                next_queued;
  logic                next_avail;
  logic   [      63:0] next_stride;

  assign next_ptr = s1_ptr_r + QPTR_W'(1'b1);
  assign next_queued = op_avail && next_ptr != wr_ptr_r;
  assign next_op = next_queued ? opq_op_r[next_ptr[OPQ_PTR_W-1:0]] : op_r;
  assign next_avail = next_queued || op_valid_r;

  always_comb begin
    logic [1:0] width_log;
    width_log = next_op.mem_eew;
    if (next_op.mem_mode == MM_STRIDE) next_stride = next_op.scalar2;
    else if (next_op.mem_mode == MM_WHOLE || next_op.mem_mode == MM_MASK ||
             ((next_op.mem_mode == MM_UNIT || next_op.mem_mode == MM_FOF) && next_op.nf == '0))
      next_stride = 64'd1 << width_log;
    else next_stride = 64'({1'b0, next_op.nf} + 4'd1) << width_log;
  end

  // narrow data under wider indices fills part of the destination group
  always_comb begin
    logic [1:0] ratio_log;
    ratio_log  = wide_log - size_log;
    part_elems = 5'((chunk & ((6'd1 << ratio_log) - 6'd1)) << chunk_log);
  end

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

  // unit-stride words: five 8-byte words cover any 32-byte group
  logic [         4:0][ 7:0] word_en;
  logic [         4:0][63:0] word_data;
  logic [EG_BYTES-1:0]       byte_en;
  logic [         2:0]       unit_off;

  assign unit_off = unit_addr_r[2:0];

  always_comb begin
    logic [   EG_W+127:0] data_ext;
    logic [EG_BYTES+15:0] en_ext;
    for (int unsigned x = 0; x < EG_BYTES; x++) begin
      byte_en[x] = op.elem_en[x>>size_log];
    end
    data_ext = {64'd0, op_data, 64'd0};
    en_ext   = {8'd0, byte_en, 8'd0};
    for (int unsigned n = 0; n < 5; n++) begin
      word_data[n] = data_ext[64*n+64-8*unsigned'(32'(unit_off))+:64];
      word_en[n]   = en_ext[8*n+8-unsigned'(32'(unit_off))+:8];
    end
  end

  // next segment of the walk, indexed walks skip inactive segments
  logic [ 5:0] seg_from;
  logic [ 5:0] seg_next;
  logic        seg_any;
  logic [63:0] seg_next_addr;

  always_comb begin
    logic [EG_BYTES-1:0] rest;
    logic [         4:0] src;
    logic [        63:0] index;
    seg_from = seg_walk_r ? seg_j_r + 6'd1 : 6'd0;
    rest     = '0;
    for (int unsigned x = 0; x < EG_BYTES; x++) begin
      rest[x] = op.elem_en[x] && x >= unsigned'(32'(seg_from)) && x < (1 << chunk_log);
    end
    seg_any  = rest != '0;
    seg_next = seg_from;
    if (indexed) begin
      seg_next = '0;
      for (int x = EG_BYTES - 1; x >= 0; x--) begin
        if (rest[x]) seg_next = 6'(unsigned'(x));
      end
    end
    src   = spread_pos(seg_next, wide_log, op.idx_eew);
    index = 64'(index_hold_r >> (8 * src));
    if (op.idx_eew == SEW8) index = {56'd0, index[7:0]};
    if (op.idx_eew == SEW16) index = {48'd0, index[15:0]};
    if (op.idx_eew == SEW32) index = {32'd0, index[31:0]};
    if (indexed) seg_next_addr = base_r + index;
    else if (seg_walk_r) seg_next_addr = seg_addr_r + stride_r;
    else seg_next_addr = chunk_addr_r;
  end

  // words of the current segment with every field in place
  logic [SEG_WORDS-1:0][63:0] seg_wdata;
  logic [SEG_WORDS-1:0][ 7:0] seg_wstrb;
  logic [          3:0]       seg_words;

  always_comb begin
    logic [ SEG_FIELDS-1:0][63:0] value;
    logic [8*SEG_WORDS-1:0][ 7:0] image;
    logic [8*SEG_WORDS+7:0][ 7:0] placed;
    logic [8*SEG_WORDS-1:0]       bytes;
    logic [8*SEG_WORDS+7:0]       strobes;
    for (int unsigned f = 0; f < SEG_FIELDS; f++) begin
      value[f] = 64'(seg_buf_r[f] >> (8 * spread_pos(seg_j_r, wide_log, size_log)));
    end
    image = '0;
    for (int unsigned f = 0; f < SEG_FIELDS; f++) begin
      case (size_log)
        2'd0: image[f] = value[f][7:0];
        2'd1: image[2*f+:2] = value[f][15:0];
        2'd2: image[4*f+:4] = value[f][31:0];
        default: image[8*f+:8] = value[f];
      endcase
    end
    bytes     = (64'd1 << seg_bytes) - 64'd1;
    placed    = {64'd0, image} << (8 * seg_addr_r[2:0]);
    strobes   = {8'd0, bytes} << seg_addr_r[2:0];
    seg_words = 4'(({4'd0, seg_addr_r[2:0]} + seg_bytes + 7'd7) >> 3);
    for (int unsigned n = 0; n < SEG_WORDS; n++) begin
      seg_wdata[n] = placed[8*n+:8];
      seg_wstrb[n] = strobes[8*n+:8];
    end
  end

  // beat built by stage 1
  agu_beat_t       beat;
  logic      [3:0] first_group;
  logic      [5:0] next_j;
  logic            elem_last;

  always_comb begin
    logic [EG_BYTES-1:0] rest;
    logic [         5:0] first_rest;
    logic [        63:0] step;
    logic [         2:0] n;
    logic [         2:0] lo_byte;
    logic [         2:0] hi_byte;
    logic [         6:0] unit_pos;
    logic [         5:0] lo_pos;
    logic [         5:0] j;
    logic [         4:0] src;
    logic [         4:0] pos;
    logic [        63:0] index;
    logic [        63:0] addr;
    logic [        63:0] value;
    logic [         6:0] start;
    start           = '0;
    step            = '0;
    n               = '0;
    lo_byte         = '0;
    hi_byte         = '0;
    unit_pos        = '0;
    lo_pos          = '0;
    j               = '0;
    src             = '0;
    pos             = '0;
    index           = '0;
    addr            = '0;
    value           = '0;
    beat            = '0;
    beat.ptr        = s1_ptr_r[OPQ_PTR_W-1:0];
    beat.tag        = op.tag;
    beat.store      = op.unit == U_ST;
    beat.fof        = op.mem_mode == MM_FOF;
    beat.segment    = fields != '0 && !seg_store;
    beat.field      = field_r;
    beat.chunk_end  = field_r == fields;
    beat.op_first   = op.first;
    beat.op_last    = op.last;
    beat.unit       = !elem_op;
    beat.op_addr    = unit_addr_r;
    beat.chunk      = chunk;
    beat.dst        = op.dst;
    beat.eew        = op.mem_eew;
    beat.wr_en      = op.elem_en << part_elems;
    beat.bit0_elem  = elem_base - VL_W'(part_elems);
    beat.op_elem    = elem_base;
    beat.beat_first = first_beat_r;
    beat.discard    = op_dead;

    // remaining active elements after this group
    rest            = '0;
    for (int unsigned x = 0; x < EG_BYTES; x++) begin
      rest[x] = op.elem_en[x] && (x >= unsigned'(32'(group_j_r)) + 4) && (x < (1 << chunk_log));
    end
    first_rest = 6'd32;
    for (int x = EG_BYTES - 1; x >= 0; x--) begin
      if (rest[x]) first_rest = 6'(unsigned'(x));
    end
    elem_last   = rest == '0;
    first_group = '0;
    for (int g = EG_BYTES / 4 - 1; g >= 0; g--) begin
      if (op.elem_en[4*g+:4] != '0) first_group = 4'(unsigned'(g));
    end
    next_j = indexed ? (first_rest & 6'h3c) : group_j_r + 6'd4;

    if (!elem_op) begin
      beat.beat_last = unit_beat1_r || word_en[4] == '0;
      beat.restart   = unit_beat1_r ? (6'd32 - {3'd0, unit_off}) >> size_log : 6'd0;
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        n       = unit_beat1_r ? 3'd4 : 3'(k);
        lo_byte = '0;
        hi_byte = '0;
        for (int b = 7; b >= 0; b--) begin
          if (word_en[n][b]) lo_byte = 3'(unsigned'(b));
        end
        for (int unsigned b = 0; b < 8; b++) begin
          if (word_en[n][b]) hi_byte = 3'(b);
        end
        // byte of the group that word byte 0 lands on, offset by 8 to stay positive
        unit_pos                = {1'b0, n, 3'd0} + 7'd8 - {4'd0, unit_off};
        lo_pos                  = 6'(unit_pos + {4'd0, lo_byte} - 7'd8);
        beat.slot[k].valid      = word_en[n] != '0 && (!unit_beat1_r || k == 0);
        beat.slot[k].addr       = {unit_addr_r[63:3] + 61'(n), lo_byte};
        beat.slot[k].addr_end   = {unit_addr_r[63:3] + 61'(n), hi_byte};
        beat.slot[k].misaligned = (unit_addr_r & (size_bytes - 64'd1)) != '0;
        beat.slot[k].elem       = elem_base + VL_W'(lo_pos >> size_log);
        beat.slot[k].shift      = unit_pos[5:0];
        beat.slot[k].first      = (unit_pos < 7'd8) ? 5'd0 : 5'(unit_pos - 7'd8);
        beat.slot[k].final_byte = (unit_pos > 7'd32) ? 5'd31 : 5'(unit_pos - 7'd1);
        beat.slot[k].wdata      = word_data[n];
        beat.slot[k].wstrb      = word_en[n];
        beat.slot[k].field      = field_r;
        beat.slot[k].field_hi   = field_r;
      end
    end else if (seg_walk_r) begin
      beat.seg_word   = 1'b1;
      beat.seg_more   = !seg_half_r && seg_words > 4'd4 && op.elem_en[seg_j_r[4:0]];
      beat.next_field = 3'((7'd32 - {4'd0, seg_addr_r[2:0]}) >> size_log);
      beat.beat_last  = !beat.seg_more && !seg_any;
      beat.restart    = '0;
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        n       = {seg_half_r, 2'(k)};
        lo_byte = '0;
        hi_byte = '0;
        for (int b = 7; b >= 0; b--) begin
          if (seg_wstrb[n][b]) lo_byte = 3'(unsigned'(b));
        end
        for (int unsigned b = 0; b < 8; b++) begin
          if (seg_wstrb[n][b]) hi_byte = 3'(b);
        end
        start                   = {1'b0, n, lo_byte} - {4'd0, seg_addr_r[2:0]};
        beat.slot[k].valid      = seg_wstrb[n] != '0 && op.elem_en[seg_j_r[4:0]];
        beat.slot[k].addr       = {seg_addr_r[63:3] + 61'(n), lo_byte};
        beat.slot[k].addr_end   = {seg_addr_r[63:3] + 61'(n), hi_byte};
        beat.slot[k].misaligned = n == '0 && (seg_addr_r & (size_bytes - 64'd1)) != '0;
        beat.slot[k].elem       = elem_base + VL_W'(seg_j_r);
        beat.slot[k].wdata      = seg_wdata[n];
        beat.slot[k].wstrb      = seg_wstrb[n];
        beat.slot[k].field      = 3'(start >> size_log);
        start                   = {1'b0, n, 3'd4} - {4'd0, seg_addr_r[2:0]};
        beat.slot[k].field_hi   = 3'(start >> size_log);
      end
    end else begin
      beat.beat_last = elem_last;
      beat.restart   = group_j_r;
      for (int unsigned m = 0; m < AGU_SLOTS; m++) begin
        j     = group_j_r + 6'(m);
        src   = spread_pos(j, wide_log, op.idx_eew);
        index = 64'(op_index >> (8 * src));
        if (op.idx_eew == SEW8) index = {56'd0, index[7:0]};
        if (op.idx_eew == SEW16) index = {48'd0, index[15:0]};
        if (op.idx_eew == SEW32) index = {32'd0, index[31:0]};
        step = stride3_r;
        if (m == 0) step = '0;
        if (m == 1) step = stride_r;
        if (m == 2) step = stride_r << 1;
        addr                    = indexed ? index_base_r + index : group_addr_r + step;
        beat.slot[m].addr_end   = indexed ? index_end_r + index : group_end_r + step;
        src                     = spread_pos(j, wide_log, size_log);
        value                   = 64'(op_data >> (8 * src));
        pos                     = 5'((6'(part_elems) + j) << size_log);
        beat.slot[m].valid      = j < (6'd1 << chunk_log) && op.elem_en[j[4:0]];
        beat.slot[m].addr       = addr;
        beat.slot[m].misaligned = (addr & (size_bytes - 64'd1)) != '0;
        beat.slot[m].elem       = elem_base + VL_W'(j);
        beat.slot[m].shift      = {1'b0, pos} + 6'd8 - {3'd0, addr[2:0]};
        beat.slot[m].first      = pos;
        beat.slot[m].final_byte = pos + 5'(size_bytes - 64'd1);
        beat.slot[m].wdata      = value << {addr[2:0], 3'd0};
        beat.slot[m].wstrb      = 8'((9'd1 << size_bytes[3:0]) - 9'd1) << addr[2:0];
        beat.slot[m].field      = field_r;
        beat.slot[m].field_hi   = field_r;
        // the fields of a segment store are gathered first, its words go out in the walk
        if (seg_gather) beat.slot[m].valid = 1'b0;
      end
      if (seg_gather) beat.beat_last = 1'b1;
    end
  end

  // stage 1 sequencing
  logic s1_emit;
  logic s1_init;
  logic s1_setup;
  logic op_end;
  logic prime;

  always_comb begin
    s1_emit  = 1'b0;
    s1_init  = 1'b0;
    s1_setup = 1'b0;
    if (op_avail && !redirect_replay && !redirect_fault) begin
      case (phase_r)
        PH_NEXT: begin
          if (op_dead) s1_emit = s2_ready;
          else if (op.first && !primed_r) s1_init = 1'b1;
          else if (empty_op) s1_emit = s2_ready;
          else if (!unit_class) s1_setup = 1'b1;
          else s1_emit = s2_ready;
        end
        PH_SETUP: s1_setup = 1'b1;
        PH_BEAT:  s1_emit = s2_ready;
        default:  s1_emit = 1'b0;
      endcase
    end
    op_end = s1_emit && (op_dead || beat.beat_last);
    prime  = (op_end || (!op_avail && !redirect_replay && !redirect_fault)) && next_avail &&
        next_op.first;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_ptr_r     <= '0;
      phase_r      <= PH_NEXT;
      unit_beat1_r <= 1'b0;
      group_j_r    <= '0;
      elem_mode_r  <= 1'b0;
      replay_r     <= 1'b0;
      first_beat_r <= 1'b1;
      restart_r    <= '0;
      field_r      <= '0;
      dead_r       <= 1'b0;
      dead_tag_r   <= '0;
      seg_walk_r   <= 1'b0;
      seg_half_r   <= 1'b0;
      seg_j_r      <= '0;
      primed_r     <= 1'b0;
    end else if (redirect_replay) begin
      s1_ptr_r     <= head_r;
      phase_r      <= PH_SETUP;
      elem_mode_r  <= 1'b1;
      replay_r     <= 1'b1;
      restart_r    <= s2_r.restart;
      first_beat_r <= s2_r.beat_first;
      unit_beat1_r <= 1'b0;
      field_r      <= '0;
      seg_walk_r   <= 1'b0;
      seg_half_r   <= 1'b0;
      primed_r     <= 1'b0;
    end else if (redirect_fault) begin
      s1_ptr_r     <= head_r + QPTR_W'(1'b1);
      phase_r      <= PH_NEXT;
      elem_mode_r  <= 1'b0;
      replay_r     <= 1'b0;
      first_beat_r <= 1'b1;
      unit_beat1_r <= 1'b0;
      dead_r       <= !s2_r.op_last;
      dead_tag_r   <= s2_r.tag;
      seg_walk_r   <= 1'b0;
      seg_half_r   <= 1'b0;
      primed_r     <= 1'b0;
    end else begin
      if (s1_init) begin
        field_r <= '0;
        phase_r <= unit_class ? PH_BEAT : PH_SETUP;
      end
      if (s1_setup) begin
        phase_r   <= PH_BEAT;
        group_j_r <= restart_r;
        if (indexed) group_j_r <= {first_group, 2'b00};
        replay_r <= 1'b0;
        if (seg_store && field_r == fields) begin
          seg_walk_r <= 1'b1;
          seg_half_r <= 1'b0;
          seg_j_r    <= seg_next;
        end
      end
      if (s1_emit) begin
        first_beat_r <= 1'b0;
        if (op_end) begin
          s1_ptr_r     <= s1_ptr_r + QPTR_W'(1'b1);
          phase_r      <= PH_NEXT;
          unit_beat1_r <= 1'b0;
          elem_mode_r  <= 1'b0;
          first_beat_r <= 1'b1;
          restart_r    <= '0;
          seg_walk_r   <= 1'b0;
          seg_half_r   <= 1'b0;
          primed_r     <= 1'b0;
          if (op_dead) begin
            if (op.last) dead_r <= 1'b0;
          end else if (field_r == fields) begin
            field_r <= '0;
          end else begin
            field_r <= field_r + 3'd1;
          end
        end else begin
          phase_r      <= PH_BEAT;
          unit_beat1_r <= !elem_op;
          group_j_r    <= next_j;
          if (seg_walk_r) begin
            seg_half_r <= beat.seg_more;
            if (!beat.seg_more) seg_j_r <= seg_next;
          end
        end
      end
      if (prime) begin
        field_r  <= '0;
        primed_r <= 1'b1;
      end
    end
  end

  // every sum comes from registers alone, the late stage 1 controls only pick among them
  logic [63:0] setup_addr;
  logic [63:0] setup_end;
  logic [63:0] step_addr;
  logic [63:0] step_end;
  logic [63:0] unit_next;
  logic [63:0] chunk_next;
  logic [63:0] index_base_next;
  logic [63:0] index_end_next;

  always_comb begin
    logic [63:0] from;
    logic [63:0] offset;
    from            = replay_r ? unit_addr_r : chunk_addr_r;
    offset          = (replay_r ? 64'(restart_r) : 64'(field_r)) << size_log;
    setup_addr      = from + offset;
    setup_end       = from + (offset + size_bytes - 64'd1);
    step_addr       = group_addr_r + (stride_r << 2);
    step_end        = group_end_r + (stride_r << 2);
    unit_next       = unit_addr_r + 64'd32;
    chunk_next      = chunk_addr_r + (stride_r << chunk_log);
    index_base_next = base_r + (64'(field_r) << size_log);
    index_end_next  = base_r + ((64'(field_r) << size_log) + size_bytes - 64'd1);
  end

  // operand capture at setup, enabled without the stage 2 redirects: an op they undo sets up
  // again before any beat reads these registers
  logic capture;

  assign capture = op_avail && !op_dead &&
      (phase_r == PH_SETUP ||
       (phase_r == PH_NEXT && (!op.first || primed_r) && !empty_op && !unit_class));

  always_ff @(posedge i_clk) begin
    if (capture) begin
      // indices come with the first field only
      if (field_r == '0) index_hold_r <= opq_index_r[s1_ptr_r[OPQ_PTR_W-1:0]];
      if (seg_store) seg_buf_r[field_r] <= op_data;
    end
  end

  // address registers
  always_ff @(posedge i_clk) begin
    if (redirect_replay) begin
      unit_addr_r <= s2_r.op_addr;
      stride_r    <= 64'd1 << s2_r.eew;
      stride3_r   <= 64'd3 << s2_r.eew;
    end else begin
      if (s1_init) begin
        base_r       <= op.scalar;
        unit_addr_r  <= op.scalar;
        chunk_addr_r <= op.scalar;
        if (strided) begin
          stride_r <= op.scalar2;
        end else begin
          stride_r <= 64'({3'd0, op.nf} + 4'd1) << size_log;
          if (unit_class) stride_r <= size_bytes;
        end
      end
      // three strides are needed from the first beat on, a cycle after the stride itself
      if (s1_setup) stride3_r <= stride_r + (stride_r << 1);
      if (s1_setup) begin
        group_addr_r <= setup_addr;
        group_end_r  <= setup_end;
        seg_addr_r   <= seg_next_addr;
        index_base_r <= index_base_next;
        index_end_r  <= index_end_next;
      end
      if (s1_emit && !op_dead) begin
        if (op_end) begin
          if (unit_class) unit_addr_r <= unit_next;
          else if (field_r == fields) chunk_addr_r <= chunk_next;
        end else if (seg_walk_r) begin
          if (!beat.seg_more) seg_addr_r <= seg_next_addr;
        end else if (elem_op) begin
          group_addr_r <= step_addr;
          group_end_r  <= step_end;
        end
      end
      if (prime) begin
        base_r       <= next_op.scalar;
        unit_addr_r  <= next_op.scalar;
        chunk_addr_r <= next_op.scalar;
        stride_r     <= next_stride;
      end
    end
  end

  // stage 2 checks
  // a segment word below EEW 64 is checked per 4-byte half, which no PMP boundary splits, so
  // every field is judged on its own range
  logic                                 split;
  logic [2*AGU_SLOTS-1:0][PA_WIDTH-1:0] pmp_lo;
  logic [2*AGU_SLOTS-1:0][PA_WIDTH-1:0] pmp_hi;
  logic [2*AGU_SLOTS-1:0]               pmp_pass;

  assign split = s2_r.seg_word && s2_r.eew != SEW64;

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      logic [PA_WIDTH-1:0] lo;
      logic [PA_WIDTH-1:0] hi;
      lo            = s2_r.slot[k].addr[PA_WIDTH-1:0];
      hi            = s2_r.slot[k].addr_end[PA_WIDTH-1:0];
      pmp_lo[2*k]   = lo;
      pmp_hi[2*k]   = (split && !lo[2] && hi[2]) ? {hi[PA_WIDTH-1:3], 3'd3} : hi;
      pmp_lo[2*k+1] = (split && !lo[2] && hi[2]) ? {lo[PA_WIDTH-1:3], 3'd4} : lo;
      pmp_hi[2*k+1] = hi;
    end
  end

  aly_pmp #(
      .CHECKS(2 * AGU_SLOTS)
  ) u_pmp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_pmp_cfg(i_pmp_cfg),
      .i_pmp_addr(i_pmp_addr),
      .i_priv(i_priv),
      .i_write(s2_r.store),
      .i_lo(pmp_lo),
      .i_hi(pmp_hi),
      .o_pass(pmp_pass)
  );

  agu_check_t check;

  always_comb begin
    logic stop;
    check = '0;
    stop  = 1'b0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      logic                    valid;
      logic                    range_ok;
      logic                    in_tcm;
      cause_e                  cause;
      fault_src_e              src;
      logic                    bad;
      logic                    bad_upper;
      logic                    keep_lower;
      logic       [63:TCM_LSB] addr;
      logic       [63:TCM_LSB] addr_end;
      addr = s2_r.slot[k].addr[63:TCM_LSB];
      addr_end = s2_r.slot[k].addr_end[63:TCM_LSB];
      valid    = s2_r.slot[k].valid &&
          !(limit_r && limit_tag_r == s2_r.tag && s2_r.slot[k].elem >= limit_elem_r);
      range_ok = addr[63:PA_WIDTH] == '0 && addr_end[63:PA_WIDTH] == '0;
      in_tcm   = addr[PA_WIDTH-1:TCM_LSB] == TCM_BASE[PA_WIDTH-1:TCM_LSB] &&
          addr_end[PA_WIDTH-1:TCM_LSB] == TCM_BASE[PA_WIDTH-1:TCM_LSB];
      bad = s2_r.slot[k].misaligned || !range_ok || !pmp_pass[2*k];
      bad_upper = !pmp_pass[2*k+1];
      keep_lower = split && !s2_r.slot[k].addr[2] && s2_r.slot[k].addr_end[2];
      cause = s2_r.store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
      src = FSRC_PMP;
      if (s2_r.slot[k].misaligned) begin
        cause = s2_r.store ? CAUSE_STORE_MISALIGN : CAUSE_LOAD_MISALIGN;
        src   = FSRC_MISALIGN;
      end else if (!range_ok) begin
        src = FSRC_RANGE;
      end
      if (valid && !stop) begin
        if (s2_r.unit) begin
          if (bad || bad_upper) check.replay = 1'b1;
          check.go_tcm[k] = in_tcm;
          check.go_axi[k] = !in_tcm;
        end else if (bad || bad_upper) begin
          stop             = 1'b1;
          check.fault      = 1'b1;
          check.fault_slot = 2'(k);
          check.cause      = cause;
          check.src        = src;
          check.field      = s2_r.slot[k].field;
          check.tval       = s2_r.slot[k].addr;
          // the fields below the failing half are still written
          if (!bad && keep_lower) begin
            check.trim      = 1'b1;
            check.field     = s2_r.slot[k].field_hi;
            check.tval      = {s2_r.slot[k].addr[63:3], 3'd4};
            check.go_tcm[k] = in_tcm;
            check.go_axi[k] = !in_tcm;
          end
        end else begin
          check.go_tcm[k] = in_tcm;
          check.go_axi[k] = !in_tcm;
        end
      end
    end
  end

  always_comb begin
    o_beat = s2_r;
    if (check.trim) begin
      o_beat.slot[check.fault_slot].wstrb = s2_r.slot[check.fault_slot].wstrb & 8'h0f;
    end
  end

  assign o_check = check;
  assign s2_killed = killing && s2_r.tag == killing_tag;
  assign o_take = s2_r.valid && !s2_r.discard && !s2_killed && !check.replay;

  assign redirect_replay = s2_r.valid && !s2_r.discard && !s2_killed && check.replay;
  assign redirect_fault = o_take && i_accept && check.fault && !s2_r.segment;
  assign s2_done = s2_r.valid && (s2_r.discard || s2_killed || check.replay || i_accept);
  assign s2_ready = !s2_r.valid || s2_done;
  assign free_op         = s2_done && !redirect_replay &&
      (s2_r.discard || s2_r.beat_last || redirect_fault);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      kill_r     <= 1'b0;
      kill_tag_r <= '0;
    end else if (i_kill) begin
      kill_r     <= 1'b1;
      kill_tag_r <= i_kill_tag;
    end else if (s1_emit && op_dead && op.last && op.tag == kill_tag_r) begin
      kill_r <= 1'b0;
    end
  end

  // a faulting segment access keeps running its other fields below the fault
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      limit_r      <= 1'b0;
      limit_tag_r  <= '0;
      limit_elem_r <= '0;
    end else if (o_take && i_accept && check.fault && s2_r.segment) begin
      limit_r      <= 1'b1;
      limit_tag_r  <= s2_r.tag;
      limit_elem_r <= s2_r.slot[check.fault_slot].elem;
    end else if (s2_done && s2_r.op_last && s2_r.beat_last && limit_tag_r == s2_r.tag) begin
      limit_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s2_r     <= '0;
      head_r   <= '0;
      wr_ptr_r <= '0;
    end else begin
      if (op_valid_r) wr_ptr_r <= wr_ptr_r + QPTR_W'(1'b1);
      if (free_op) head_r <= head_r + QPTR_W'(1'b1);
      if (s1_emit) begin
        s2_r       <= beat;
        s2_r.valid <= 1'b1;
      end else if (s2_done) begin
        s2_r.valid <= 1'b0;
      end
    end
  end

  opq_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    op_valid_r |-> used < QPTR_W'(OPQ_DEPTH));
  stage1_behind_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (s1_ptr_r - head_r) <= used);
  stage2_is_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    s2_r.valid |-> s2_r.ptr == head_r[OPQ_PTR_W-1:0]);
  unit_beat_no_fault_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    s2_r.valid && s2_r.unit |-> !check.fault);
  killed_never_taken_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    s2_r.valid && killing && s2_r.tag == killing_tag |-> !o_take);
  primed_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    primed_r && phase_r == PH_NEXT |-> op_avail && op.first);
  ready_in_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |=> !op_valid_r);

endmodule

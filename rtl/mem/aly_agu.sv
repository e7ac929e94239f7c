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
    input  logic                                          i_oldest_valid,
    input  logic       [       TAG_W-1:0]                 i_oldest_tag,
    output logic                                          o_idle
);

  localparam int unsigned QPTR_W = OPQ_PTR_W + 1;

  typedef enum logic [1:0] {
    PH_NEXT  = 2'd0,
    PH_SETUP = 2'd1,
    PH_BEAT  = 2'd2
  } phase_e;

  // op capture, one cycle after issue when the operands arrive
  eg_op_t                         op_r;
  logic                           op_valid_r;
  agu_opq_entry_t                 capture_entry;
  logic           [OPQ_PTR_W-1:0] head;
  logic           [   QPTR_W-1:0] used;

  // stage 1 state
  logic           [OPQ_PTR_W-1:0] s1_ptr;
  phase_e                         phase_r;
  logic                           unit_beat1_r;
  logic           [          5:0] group_j_r;
  logic           [          7:0] group_mask_r;
  logic                           elem_mode_r;
  logic                           replay_r;
  logic                           first_beat_r;
  logic           [          5:0] restart_r;
  logic           [         63:0] base_r;
  logic           [         63:0] stride_r;
  logic           [         63:0] stride3_r;
  logic           [         63:0] unit_addr_r;
  logic           [         63:0] group_addr_r;
  logic           [         63:0] group_end_r;
  logic           [         63:0] index_base_r;
  logic           [         63:0] index_end_r;
  logic           [     EG_W-1:0] index_hold_r;
  logic           [          2:0] field_r;
  logic           [          5:0] chunk;
  logic                           dead_r;
  logic           [    TAG_W-1:0] dead_tag_r;

  // segment walk: a load walks under field 0 and its later field ops take their hold entries, a
  // store sets the walk up at field 0 and sends it under its last field, once every field is in
  logic                           seg_walk;
  agu_slot_t      [AGU_SLOTS-1:0] seg_slot;
  logic                           seg_more;
  logic           [          2:0] seg_next_field;
  logic                           seg_last;

  logic                           primed_r;
  logic                           finish_r;

  logic                           s2_ready;
  logic                           route_busy;
  logic                           redirect_replay;
  logic                           redirect_fault;
  logic                           free_op;

  assign o_op_ready = i_rst_n && (QPTR_W'(op_valid_r) + used) < QPTR_W'(OPQ_DEPTH);
  assign o_idle     = !op_valid_r && used == '0 && !route_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= i_op_valid && o_op_ready;
    end
  end

  // port 3 does not exist, the window never selects it
  function automatic logic [EG_W-1:0] port_data(logic [VRF_RD_PORTS-1:0][EG_W-1:0] data,
                                                logic [1:0] port);
    logic [EG_W-1:0] value;
    case (port)
      2'd1:    value = data[1];
      2'd2:    value = data[2];
      default: value = data[0];
    endcase
    return value;
  endfunction

  // address of the first active element of a strided or segment op, and of the chunk of a
  // unit-stride word op, so that the window can leave out chunks and stage 1 start at any of them
  logic [63:0] capture_addr;
  logic [ 4:0] capture_first;

  always_comb begin
    logic            unit_form;
    logic [     2:0] log_elems;
    logic [VL_W-1:0] elem;
    logic [    63:0] stride;
    unit_form = op_r.mem_mode == MM_WHOLE || op_r.mem_mode == MM_MASK ||
        ((op_r.mem_mode == MM_UNIT || op_r.mem_mode == MM_FOF) && op_r.nf == '0);
    log_elems = 3'd5 - {1'b0, op_r.mem_eew};
    capture_first = '0;
    for (int x = EG_BYTES - 1; x >= 0; x--) begin
      if (op_r.elem_en[x]) capture_first = 5'(unsigned'(x));
    end
    elem = VL_W'(op_r.idx) << log_elems;
    if (!unit_form) elem = elem | VL_W'(capture_first);
    if (op_r.mem_mode == MM_STRIDE) stride = op_r.scalar2;
    else if (unit_form) stride = 64'd1 << op_r.mem_eew;
    else stride = 64'({1'b0, op_r.nf} + 4'd1) << op_r.mem_eew;
    capture_addr = op_r.scalar + stride * 64'(elem);
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid && o_op_ready) op_r <= i_op;
  end

  assign capture_entry.op    = op_r;
  assign capture_entry.index = port_data(i_rd_data, op_r.opa.port);
  assign capture_entry.data  = port_data(i_rd_data, op_r.opc.port);
  assign capture_entry.addr  = capture_addr;
  assign capture_entry.first = capture_first;

  // an aborted instruction loses every op still here or still to come. The ops already queued
  // are marked at the kill, and later ones at capture for as long as the instruction is the
  // oldest, because the window issues none of its ops after it retires and none after a flush
  logic             kill_r;
  logic [TAG_W-1:0] kill_tag_r;
  logic             killing;
  logic [TAG_W-1:0] killing_tag;
  logic             kill_gone;
  logic             capture_dead;

  assign killing      = i_kill || kill_r;
  assign killing_tag  = i_kill ? i_kill_tag : kill_tag_r;
  assign kill_gone    = !(i_oldest_valid && i_oldest_tag == kill_tag_r);
  assign capture_dead = killing && op_r.tag == killing_tag;

  // current op and its shape
  // the op record is shared with the other units, the AGU reads its memory fields
  /* verilator lint_off UNUSEDSIGNAL */
  agu_op_copy_t            cur;
  eg_op_t                  op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    cur_dead;
  logic         [EG_W-1:0] cur_index;
  logic         [EG_W-1:0] op_data;
  logic         [    63:0] op_addr;
  logic         [     4:0] op_first_elem;
  logic                    op_avail;
  logic         [     1:0] size_log;
  logic         [     1:0] wide_log;
  logic         [     2:0] chunk_log;
  logic                    indexed;
  logic                    strided;
  logic                    unit_class;
  logic         [     2:0] fields;
  logic         [     4:0] part_elems;
  logic         [VL_W-1:0] elem_base;
  logic         [    63:0] size_bytes;
  logic         [     6:0] seg_bytes;
  logic                    op_dead;
  logic                    elem_op;
  logic                    seg_op;
  logic                    seg_store;
  logic         [     2:0] walk_field;
  logic                    seg_idle;
  logic                    seg_emit;
  logic                    seg_start;
  logic                    empty_op;

  assign op = cur.op;
  // the window numbers memory ops by chunk and leaves out chunks without an active element
  assign chunk = 6'(op.idx);
  assign op_data = cur.data;
  assign op_addr = cur.addr;
  assign op_first_elem = cur.first;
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
  // the window drops the ops that a trimmed fault-only-first load has left, so the run of dead
  // ops also ends at the next first op, which can carry the same tag once the load has retired
  assign op_dead = (dead_r && op.tag == dead_tag_r && !op.first) || cur_dead ||
      (killing && op.tag == killing_tag);
  assign elem_op = !unit_class || elem_mode_r;
  assign seg_op = fields != '0;
  assign seg_store = op.unit == U_ST;
  assign walk_field = seg_store ? fields : 3'd0;
  assign empty_op = !unit_class && op.elem_en == '0;
  assign seg_idle = seg_op && (field_r != walk_field || empty_op);
  assign seg_emit = seg_op && seg_walk && field_r == walk_field;

  // op after the current one, set up during the last beat of the op before it; it is still in
  // the capture register when the window issues just in time
  /* verilator lint_off UNUSEDSIGNAL */
  eg_op_t        next_op;
  eg_op_t        next_queued_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          next_queued;
  logic          next_avail;
  logic   [63:0] next_stride;
  logic   [63:0] next_unit_addr;

  assign next_op = next_queued ? next_queued_op : op_r;
  assign next_avail = next_queued || op_valid_r;
  assign next_unit_addr = next_op.scalar + (64'(next_op.idx) << 5);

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

  // unit-stride words of the group
  agu_slot_t [AGU_SLOTS-1:0] unit_slot;
  logic                      unit_last;
  logic      [          5:0] unit_restart;

  aly_agu_unit u_unit (
      .i_elem_en  (op.elem_en),
      .i_data     (op_data),
      .i_addr     (unit_addr_r),
      .i_size_log (size_log),
      .i_elem_base(elem_base),
      .i_field    (field_r),
      .i_tail     (unit_beat1_r),
      .o_slot     (unit_slot),
      .o_last     (unit_last),
      .o_restart  (unit_restart)
  );

  // Bit g of group_mask_r is set when the group g groups on from the current one holds an active
  // element, so a strided step passes over empty groups. The groups count from the op's first
  // active element, or from the restart of a replay.
  logic [7:0] setup_mask;
  logic [2:0] group_skip;

  always_comb begin
    logic [MAX_ELEMS_EG-1:0] live;
    logic [             5:0] start;
    start = replay_r ? restart_r : {1'b0, op_first_elem};
    live  = op.elem_en & MAX_ELEMS_EG'((64'd1 << (7'd1 << chunk_log)) - 64'd1);
    live  = live >> start;
    for (int unsigned g = 0; g < 8; g++) begin
      setup_mask[g] = live[4*g+:4] != '0;
    end
    group_skip = 3'd1;
    for (int g = 7; g >= 1; g--) begin
      if (group_mask_r[g]) group_skip = 3'(unsigned'(g));
    end
  end

  // strided and indexed elements of the group
  agu_slot_t [AGU_SLOTS-1:0] elem_slot;
  logic                      elem_last;
  logic      [          5:0] next_j;
  logic      [          3:0] first_group;

  aly_agu_elem u_elem (
      .i_elem_en    (op.elem_en),
      .i_index      (index_hold_r),
      .i_data       (op_data),
      .i_indexed    (indexed),
      .i_size_log   (size_log),
      .i_wide_log   (wide_log),
      .i_idx_eew    (op.idx_eew),
      .i_chunk_log  (chunk_log),
      .i_elem_base  (elem_base),
      .i_part_elems (part_elems),
      .i_field      (field_r),
      .i_group_j    (group_j_r),
      .i_group_skip (group_skip),
      .i_group_addr (group_addr_r),
      .i_group_end  (group_end_r),
      .i_index_base (index_base_r),
      .i_index_end  (index_end_r),
      .i_stride     (stride_r),
      .i_stride3    (stride3_r),
      .o_slot       (elem_slot),
      .o_last       (elem_last),
      .o_next_j     (next_j),
      .o_first_group(first_group)
  );

  // beat built by stage 1
  agu_beat_t beat;

  always_comb begin
    beat            = '0;
    beat.ptr        = s1_ptr;
    beat.tag        = op.tag;
    beat.store      = op.unit == U_ST;
    beat.fof        = op.mem_mode == MM_FOF;
    beat.field      = field_r;
    beat.seg_close  = seg_op && !seg_store && field_r == fields;
    beat.seg_stop   = finish_r && field_r == fields;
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

    if (!elem_op) begin
      beat.beat_last = unit_last;
      beat.restart   = unit_restart;
      beat.slot      = unit_slot;
    end else if (seg_emit) begin
      beat.seg_word   = 1'b1;
      beat.seg_span   = (first_beat_r && !seg_store) ? fields : 3'd0;
      beat.seg_more   = seg_more;
      beat.next_field = seg_next_field;
      beat.beat_last  = seg_last;
      beat.restart    = '0;
      beat.slot       = seg_slot;
    end else begin
      beat.beat_last = elem_last;
      beat.restart   = group_j_r;
      beat.slot      = elem_slot;
      // field ops outside the walk take a hold entry or bring store data
      if (seg_idle) begin
        for (int unsigned m = 0; m < AGU_SLOTS; m++) beat.slot[m].valid = 1'b0;
        beat.beat_last = 1'b1;
      end
    end
  end

  // stage 1 sequencing
  logic s1_emit;
  logic s1_init;
  logic s1_setup;
  logic op_end;
  logic load_next;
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
          else if (empty_op || seg_idle || seg_emit) s1_emit = s2_ready;
          else if (!unit_class) s1_setup = 1'b1;
          else s1_emit = s2_ready;
        end
        PH_SETUP: begin
          if (seg_idle) s1_emit = s2_ready;
          else s1_setup = 1'b1;
        end
        PH_BEAT: s1_emit = s2_ready;
        default: s1_emit = 1'b0;
      endcase
    end
    op_end = s1_emit && (op_dead || beat.beat_last);
    load_next = (op_end || (!op_avail && !redirect_replay && !redirect_fault)) && next_avail;
    prime = load_next && next_op.first;
  end

  // op queue, read through registered copies of the current and next op
  aly_agu_opq u_opq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_push       (op_valid_r),
      .i_entry      (capture_entry),
      .i_advance    (op_end),
      .i_rewind     (redirect_replay),
      .i_skip       (redirect_fault),
      .i_free       (free_op),
      .i_push_dead  (capture_dead),
      .i_kill       (i_kill),
      .i_kill_tag   (i_kill_tag),
      .o_used       (used),
      .o_head       (head),
      .o_ptr        (s1_ptr),
      .o_avail      (op_avail),
      .o_cur        (cur),
      .o_cur_dead   (cur_dead),
      .o_cur_index  (cur_index),
      .o_next_queued(next_queued),
      .o_next_op    (next_queued_op)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r      <= PH_NEXT;
      unit_beat1_r <= 1'b0;
      group_j_r    <= '0;
      group_mask_r <= '0;
      elem_mode_r  <= 1'b0;
      replay_r     <= 1'b0;
      first_beat_r <= 1'b1;
      restart_r    <= '0;
      field_r      <= '0;
      dead_r       <= 1'b0;
      dead_tag_r   <= '0;
      primed_r     <= 1'b0;
      finish_r     <= 1'b0;
    end else if (redirect_replay) begin
      phase_r      <= PH_SETUP;
      elem_mode_r  <= 1'b1;
      replay_r     <= 1'b1;
      restart_r    <= o_beat.restart;
      first_beat_r <= o_beat.beat_first;
      unit_beat1_r <= 1'b0;
      field_r      <= '0;
      primed_r     <= 1'b0;
    end else if (redirect_fault) begin
      phase_r      <= PH_NEXT;
      elem_mode_r  <= 1'b0;
      replay_r     <= 1'b0;
      first_beat_r <= 1'b1;
      unit_beat1_r <= 1'b0;
      dead_r       <= !o_beat.op_last;
      dead_tag_r   <= o_beat.tag;
      primed_r     <= 1'b0;
      // The later fields of a load whose walk faulted still take their entries, because the
      // fields below the fault are written from them. The last one ends the instruction.
      if (o_beat.seg_word && !o_beat.store) begin
        dead_r   <= 1'b0;
        finish_r <= 1'b1;
        field_r  <= 3'd1;
      end
    end else begin
      if (op_avail && op.first) dead_r <= 1'b0;
      if (s1_init) begin
        field_r  <= '0;
        phase_r  <= unit_class ? PH_BEAT : PH_SETUP;
        finish_r <= 1'b0;
      end
      if (s1_setup) begin
        phase_r   <= PH_BEAT;
        group_j_r <= {1'b0, op_first_elem};
        if (indexed) group_j_r <= {first_group, 2'b00};
        if (replay_r) group_j_r <= restart_r;
        group_mask_r <= setup_mask;
        replay_r <= 1'b0;
      end
      if (s1_emit) begin
        first_beat_r <= 1'b0;
        if (op_end) begin
          phase_r      <= PH_NEXT;
          unit_beat1_r <= 1'b0;
          elem_mode_r  <= 1'b0;
          first_beat_r <= 1'b1;
          restart_r    <= '0;
          primed_r     <= 1'b0;
          if (op_dead) begin
            if (op.last) dead_r <= 1'b0;
          end else if (field_r == fields) begin
            field_r <= '0;
          end else begin
            field_r <= field_r + 3'd1;
          end
          // the ops after a faulted walk's fields are dead, also when a kill ended the run early
          if (finish_r && (op_dead || field_r == fields)) begin
            finish_r   <= 1'b0;
            dead_r     <= !op.last;
            dead_tag_r <= op.tag;
          end
        end else begin
          phase_r      <= PH_BEAT;
          unit_beat1_r <= !elem_op;
          group_j_r    <= next_j;
          group_mask_r <= group_mask_r >> group_skip;
        end
      end
      if (prime) begin
        field_r  <= '0;
        primed_r <= 1'b1;
        finish_r <= 1'b0;
      end
    end
  end

  // every sum comes from registers alone, the late stage 1 controls only pick among them
  logic [63:0] setup_addr;
  logic [63:0] setup_end;
  logic [63:0] step_addr;
  logic [63:0] step_end;
  logic [63:0] index_base_next;
  logic [63:0] index_end_next;

  // a step of one to seven groups, made of four, eight, sixteen and twenty-four strides
  logic [63:0] skip_low;
  logic [63:0] skip_high;

  always_comb begin
    skip_low = group_skip[0] ? stride_r << 2 : '0;
    case (group_skip[2:1])
      2'd1:    skip_high = stride_r << 3;
      2'd2:    skip_high = stride_r << 4;
      2'd3:    skip_high = stride3_r << 3;
      default: skip_high = '0;
    endcase
  end

  // one carry-save level ahead of the carry chain
  function automatic logic [63:0] add3(logic [63:0] a, logic [63:0] b, logic [63:0] c);
    logic [63:0] sum;
    logic [63:0] carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return sum + carry;
  endfunction

  always_comb begin
    logic [63:0] from;
    logic [63:0] offset;
    from            = replay_r ? unit_addr_r : op_addr;
    offset          = (replay_r ? 64'(restart_r) : 64'(field_r)) << size_log;
    setup_addr      = from + offset;
    setup_end       = from + (offset + size_bytes - 64'd1);
    step_addr       = add3(group_addr_r, skip_low, skip_high);
    step_end        = add3(group_end_r, skip_low, skip_high);
    index_base_next = base_r + (64'(field_r) << size_log);
    index_end_next  = base_r + ((64'(field_r) << size_log) + size_bytes - 64'd1);
  end

  // operand capture at setup, enabled without the stage 3 redirects: an op they undo sets up
  // again before any beat reads these registers
  logic capture;

  assign capture = op_avail && !op_dead &&
      (phase_r == PH_SETUP ||
       (phase_r == PH_NEXT && (!op.first || primed_r) && !empty_op && !unit_class));

  always_ff @(posedge i_clk) begin
    if (capture) begin
      // indices come with the first field only
      if (field_r == '0) index_hold_r <= cur_index;
    end
  end

  // a load starts its walk at the set-up of field 0 and a store as field 0 goes out; both read
  // the index from the queue, because the index register is written in that cycle
  assign seg_start = seg_op && !empty_op && field_r == '0 &&
      (seg_store ? s1_emit && !op_dead : s1_setup);

  aly_agu_seg #(
      .TCM_BASE(TCM_BASE)
  ) u_seg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_clear        (redirect_replay || redirect_fault || s1_init || (prime && !seg_start)),
      .i_elem_en      (op.elem_en),
      .i_store        (seg_store),
      .i_indexed      (indexed),
      .i_size_log     (size_log),
      .i_wide_log     (wide_log),
      .i_idx_eew      (op.idx_eew),
      .i_chunk_log    (chunk_log),
      .i_fields       (fields),
      .i_seg_bytes    (seg_bytes),
      .i_elem_base    (elem_base),
      .i_part_elems   (part_elems),
      .i_index        (field_r == '0 ? cur_index : index_hold_r),
      .i_base         (base_r),
      .i_stride       (stride_r),
      .i_chunk_addr   (op_addr),
      .i_first_seg    ({1'b0, op_first_elem}),
      .i_capture      (capture && seg_op && op.unit == U_ST),
      .i_capture_field(field_r),
      .i_capture_data (op_data),
      .i_start        (seg_start),
      .i_step         (s1_emit && !op_end && seg_emit),
      .i_end          (op_end && (op_dead || seg_emit)),
      .o_walk         (seg_walk),
      .o_slot         (seg_slot),
      .o_more         (seg_more),
      .o_next_field   (seg_next_field),
      .o_last         (seg_last)
  );

  // address registers
  always_ff @(posedge i_clk) begin
    if (redirect_replay) begin
      unit_addr_r <= o_beat.op_addr;
      stride_r    <= 64'd1 << o_beat.eew;
      stride3_r   <= 64'd3 << o_beat.eew;
    end else begin
      if (s1_init) begin
        base_r      <= op.scalar;
        unit_addr_r <= op.scalar + (64'(op.idx) << 5);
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
        index_base_r <= index_base_next;
        index_end_r  <= index_end_next;
      end
      if (s1_emit && !op_dead && !op_end && elem_op && !seg_emit) begin
        group_addr_r <= step_addr;
        group_end_r  <= step_end;
      end
      if (load_next) unit_addr_r <= next_unit_addr;
      if (prime) begin
        base_r   <= next_op.scalar;
        stride_r <= next_stride;
      end
    end
  end

  // stage 2 check and stage 3 hand-off
  aly_agu_route #(
      .TCM_BASE(TCM_BASE)
  ) u_route (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_emit    (s1_emit),
      .i_beat    (beat),
      .o_ready   (s2_ready),
      .i_pmp_cfg (i_pmp_cfg),
      .i_pmp_addr(i_pmp_addr),
      .i_priv    (i_priv),
      .i_kill    (killing),
      .i_kill_tag(killing_tag),
      .o_beat    (o_beat),
      .o_check   (o_check),
      .o_take    (o_take),
      .i_accept  (i_accept),
      .o_replay  (redirect_replay),
      .o_fault   (redirect_fault),
      .o_free_op (free_op),
      .o_busy    (route_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      kill_r     <= 1'b0;
      kill_tag_r <= '0;
    end else if (i_kill) begin
      kill_r     <= 1'b1;
      kill_tag_r <= i_kill_tag;
    end else if (kill_gone) begin
      kill_r <= 1'b0;
    end
  end

  stage3_is_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_beat.valid |-> o_beat.ptr == head);
  primed_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    primed_r && phase_r == PH_NEXT |-> op_avail && op.first);
  strided_last_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    s1_emit && phase_r == PH_BEAT && elem_op && !indexed && !seg_op && !op_dead |->
      elem_last == (group_mask_r[7:1] == '0));
  finish_own_fields_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    finish_r && op_avail && !op_dead |-> op.tag == dead_tag_r && !op.first && field_r != '0);
  load_walk_field0_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    s1_emit && seg_emit && !seg_store |-> field_r == '0);
  ready_in_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |=> !op_valid_r);
  kill_oldest_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_kill |-> i_oldest_valid && i_oldest_tag == i_kill_tag);
  // the watchdog counts from the first op's issue, so a first op behind a kill is a new
  // instruction on the killed tag
  kill_ends_before_reuse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    op_valid_r && op_r.first && kill_r |-> op_r.tag != kill_tag_r);
  kill_ends_with_insn_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    kill_gone && !i_kill |=> !kill_r);

endmodule

module aly_agu_seg
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_clear,

    // shape of the op in stage 1
    input logic [MAX_ELEMS_EG-1:0] i_elem_en,
    input logic                    i_store,
    input logic                    i_indexed,
    input logic [             1:0] i_size_log,
    input logic [             1:0] i_wide_log,
    input sew_e                    i_idx_eew,
    input logic [             2:0] i_chunk_log,
    input logic [             2:0] i_fields,
    input logic [             6:0] i_seg_bytes,
    input logic [        VL_W-1:0] i_elem_base,
    input logic [             4:0] i_part_elems,
    input logic [        EG_W-1:0] i_index,
    input logic [            63:0] i_base,
    input logic [            63:0] i_stride,
    input logic [            63:0] i_chunk_addr,
    input logic [             5:0] i_first_seg,

    // store fields, one EG per field op
    input logic            i_capture,
    input logic [     2:0] i_capture_field,
    input logic [EG_W-1:0] i_capture_data,

    // walk sequencing
    input  logic                      i_start,
    input  logic                      i_step,
    input  logic                      i_end,
    output logic                      o_walk,
    output agu_slot_t [AGU_SLOTS-1:0] o_slot,
    output logic                      o_more,
    output logic      [          2:0] o_next_field,
    output logic                      o_last
);

  localparam int unsigned SEG_FIELDS = 8;
  localparam int unsigned SEG_WORDS = 8;

  logic [SEG_FIELDS-1:0][EG_W-1:0] buf_r;
  logic                            walk_r;
  logic [           5:0]           seg_j_r;
  logic [           5:0]           seg_next_r;
  logic                            seg_any_r;
  logic [           4:0]           gap_r;
  logic                            half_r;
  logic [          63:0]           addr_r;
  logic [          63:0]           stride3_r;

  assign o_walk = walk_r;

  // next active segment
  // The walk keeps the active segment after the current one in registers, found when the walk
  // lands on a segment, so each step takes its address from registers alone and no beat goes
  // to an inactive segment.
  logic [5:0] landing;
  logic [5:0] seg_after;
  logic       seg_found;
  logic [4:0] gap;

  always_comb begin
    logic [EG_BYTES-1:0] rest;
    landing = walk_r ? seg_next_r : i_first_seg;
    rest    = '0;
    for (int unsigned x = 0; x < EG_BYTES; x++) begin
      rest[x] = i_elem_en[x] && x > unsigned'(32'(landing)) && x < (1 << i_chunk_log);
    end
    seg_found = rest != '0;
    seg_after = '0;
    for (int x = EG_BYTES - 1; x >= 0; x--) begin
      if (rest[x]) seg_after = 6'(unsigned'(x));
    end
    gap = 5'(seg_after - landing);
  end

  // address of the landing segment
  // a strided or unit-stride walk adds the gap times the stride, as rows of one, two, three,
  // four, eight, twelve and sixteen strides picked by the registered gap
  logic [63:0] next_addr;

  always_comb begin
    logic [ 4:0] src;
    logic [63:0] index;
    logic [63:0] low;
    logic [63:0] mid;
    logic [63:0] high;
    logic [63:0] sum;
    logic [63:0] carry;
    logic [63:0] sum2;
    logic [63:0] carry2;
    src   = spread_pos(landing, i_wide_log, i_idx_eew);
    index = 64'(i_index >> (8 * src));
    if (i_idx_eew == SEW8) index = {56'd0, index[7:0]};
    if (i_idx_eew == SEW16) index = {48'd0, index[15:0]};
    if (i_idx_eew == SEW32) index = {32'd0, index[31:0]};
    case (gap_r[1:0])
      2'd1:    low = i_stride;
      2'd2:    low = i_stride << 1;
      2'd3:    low = stride3_r;
      default: low = '0;
    endcase
    case (gap_r[3:2])
      2'd1:    mid = i_stride << 2;
      2'd2:    mid = i_stride << 3;
      2'd3:    mid = stride3_r << 2;
      default: mid = '0;
    endcase
    high   = gap_r[4] ? i_stride << 4 : '0;
    sum    = addr_r ^ low ^ mid;
    carry  = ((addr_r & low) | (addr_r & mid) | (low & mid)) << 1;
    sum2   = sum ^ carry ^ high;
    carry2 = ((sum & carry) | (sum & high) | (carry & high)) << 1;
    if (i_indexed) next_addr = i_base + index;
    else if (walk_r) next_addr = sum2 + carry2;
    else next_addr = i_chunk_addr;
  end

  // words of the current segment, store fields in place
  logic [SEG_WORDS-1:0][63:0] seg_wdata;
  logic [SEG_WORDS-1:0][ 7:0] seg_wstrb;
  logic [          3:0]       seg_words;

  always_comb begin
    logic [ SEG_FIELDS-1:0][63:0] value;
    logic [8*SEG_WORDS-1:0][ 7:0] image;
    logic [8*SEG_WORDS+7:0][ 7:0] placed;
    logic [8*SEG_WORDS-1:0]       bytes;
    logic [8*SEG_WORDS+7:0]       strobes;
    // the last field's data is taken as it arrives, the walk goes out in that cycle
    for (int unsigned f = 0; f < SEG_FIELDS; f++) begin
      logic [EG_W-1:0] data;
      data     = (i_capture && i_capture_field == 3'(f)) ? i_capture_data : buf_r[f];
      value[f] = 64'(data >> (8 * spread_pos(seg_j_r, i_wide_log, i_size_log)));
    end
    image = '0;
    for (int unsigned f = 0; f < SEG_FIELDS; f++) begin
      case (i_size_log)
        2'd0: image[f] = value[f][7:0];
        2'd1: image[2*f+:2] = value[f][15:0];
        2'd2: image[4*f+:4] = value[f][31:0];
        default: image[8*f+:8] = value[f];
      endcase
    end
    bytes     = (64'd1 << i_seg_bytes) - 64'd1;
    placed    = {64'd0, image} << (8 * addr_r[2:0]);
    strobes   = {8'd0, bytes} << addr_r[2:0];
    seg_words = 4'(({4'd0, addr_r[2:0]} + i_seg_bytes + 7'd7) >> 3);
    for (int unsigned n = 0; n < SEG_WORDS; n++) begin
      seg_wdata[n] = placed[8*n+:8];
      seg_wstrb[n] = strobes[8*n+:8];
    end
  end

  // A store segment with a byte outside the TCM goes out field by field, because every AXI
  // field must be a transfer of its own. Its TCM words still go whole, each under its first
  // field, and the fields after that one in the word send nothing.
  localparam int unsigned BLOCK_W = 64 - TCM_AW;
  localparam logic [BLOCK_W-1:0] TCM_BLOCK = BLOCK_W'(TCM_BASE >> TCM_AW);

  logic                       split;
  logic [SEG_FIELDS-1:0]      field_tcm;
  logic [SEG_FIELDS-1:0]      field_sent;
  logic [SEG_FIELDS-1:0][2:0] field_word;
  logic [SEG_FIELDS-1:0][7:0] field_strb;
  logic                       fields_alone;

  always_comb begin
    logic block_tcm;
    logic next_tcm;
    logic block_top;
    logic end_next;
    block_tcm = addr_r[63:TCM_AW] == TCM_BLOCK;
    next_tcm  = addr_r[63:TCM_AW] == TCM_BLOCK - BLOCK_W'(1);
    block_top = &addr_r[TCM_AW-1:6];
    end_next  = block_top && {1'b0, addr_r[5:0]} + i_seg_bytes > 7'd64;
    split     = i_store && !(block_tcm && !end_next);
    for (int unsigned f = 0; f < SEG_FIELDS; f++) begin
      logic        next;
      logic [ 5:0] in_word;
      logic [15:0] bytes;
      next = block_top && {1'b0, addr_r[5:0]} + (7'(f) << i_size_log) > 7'd63;
      in_word = {3'd0, addr_r[2:0]} + (6'(f) << i_size_log);
      bytes = (16'd1 << (5'd1 << i_size_log)) - 16'd1;
      field_tcm[f] = next ? next_tcm : block_tcm;
      field_word[f] = in_word[5:3];
      field_strb[f] = 8'(bytes << in_word[2:0]);
      field_sent[f] = 3'(f) <= i_fields &&
          (!field_tcm[f] || f == 0 || (in_word[2:0] >> i_size_log) == '0);
    end
  end

  // one beat: up to four words of the segment, or up to four of its fields, in order
  always_comb begin
    logic [2:0] n;
    logic [2:0] position;
    logic       sent;
    logic [7:0] strb;
    logic [2:0] lo_byte;
    logic [2:0] hi_byte;
    logic [6:0] start;
    logic [4:0] pos;
    o_more       = !half_r && seg_words > 4'd4 && i_elem_en[seg_j_r[4:0]];
    o_next_field = 3'((7'd32 - {4'd0, addr_r[2:0]}) >> i_size_log);
    if (split) begin
      o_more = !half_r && field_sent[7:4] != '0 && i_elem_en[seg_j_r[4:0]];
      for (int f = SEG_FIELDS - 1; f >= 4; f--) begin
        if (field_sent[f]) o_next_field = 3'(unsigned'(f));
      end
    end
    o_last       = !o_more && !seg_any_r;
    pos          = 5'((6'(i_part_elems) + seg_j_r) << i_size_log);
    o_slot       = '0;
    fields_alone = 1'b1;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      position = {half_r, 2'(k)};
      sent     = !split || field_sent[position];
      n        = split ? field_word[position] : position;
      strb     = seg_wstrb[n];
      if (split && !field_tcm[position]) strb = strb & field_strb[position];
      lo_byte = '0;
      hi_byte = '0;
      for (int b = 7; b >= 0; b--) begin
        if (strb[b]) lo_byte = 3'(unsigned'(b));
      end
      for (int unsigned b = 0; b < 8; b++) begin
        if (strb[b]) hi_byte = 3'(b);
      end
      o_slot[k].valid      = strb != '0 && i_elem_en[seg_j_r[4:0]] && sent;
      o_slot[k].addr       = {addr_r[63:3] + 61'(n), lo_byte};
      o_slot[k].addr_end   = {addr_r[63:3] + 61'(n), hi_byte};
      o_slot[k].misaligned = position == '0 && (addr_r[2:0] & ((3'd1 << i_size_log) - 3'd1)) != '0;
      o_slot[k].elem       = i_elem_base + VL_W'(seg_j_r);
      o_slot[k].first      = pos;
      o_slot[k].final_byte = pos + ((5'd1 << i_size_log) - 5'd1);
      o_slot[k].wdata      = seg_wdata[n];
      o_slot[k].wstrb      = strb;
      start                = {1'b0, n, lo_byte} - {4'd0, addr_r[2:0]};
      o_slot[k].field      = 3'(start >> i_size_log);
      start                = {1'b0, n, hi_byte} - {4'd0, addr_r[2:0]};
      o_slot[k].field_last = 3'(start >> i_size_log);
      start                = {1'b0, n, 3'd4} - {4'd0, addr_r[2:0]};
      o_slot[k].field_hi   = 3'(start >> i_size_log);
      if (split && !field_tcm[position] && o_slot[k].valid &&
          o_slot[k].field != o_slot[k].field_last) begin
        fields_alone = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_capture) buf_r[i_capture_field] <= i_capture_data;
    if (i_start || (i_step && !o_more)) begin
      addr_r     <= next_addr;
      seg_next_r <= seg_after;
      seg_any_r  <= seg_found;
      gap_r      <= gap;
    end
    if (i_start) stride3_r <= i_stride + (i_stride << 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_clear) begin
      walk_r  <= 1'b0;
      half_r  <= 1'b0;
      seg_j_r <= '0;
    end else if (i_start) begin
      walk_r  <= 1'b1;
      half_r  <= 1'b0;
      seg_j_r <= landing;
    end else if (i_end) begin
      walk_r <= 1'b0;
      half_r <= 1'b0;
    end else if (i_step) begin
      half_r <= o_more;
      if (!o_more) seg_j_r <= landing;
    end
  end

  start_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
    i_start |-> !walk_r);
  step_walking_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear) i_step |-> walk_r);
  more_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
    half_r |-> !o_more);
  // a walk starts at its first active segment and visits active segments alone
  start_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
    i_start |-> i_elem_en[i_first_seg[4:0]] &&
      (i_elem_en & ((32'd1 << i_first_seg[4:0]) - 32'd1)) == '0);
  step_active_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
    i_step |-> i_elem_en[seg_j_r[4:0]]);
  step_next_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
    i_step && seg_any_r |-> i_elem_en[seg_next_r[4:0]] && seg_next_r > seg_j_r &&
      gap_r == 5'(seg_next_r - seg_j_r) &&
      (i_elem_en & ((32'd1 << seg_next_r[4:0]) - (32'd2 << seg_j_r[4:0]))) == '0);

  // a field outside the TCM goes alone, and only a store is ever split
  split_fields_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_clear)
    walk_r |-> fields_alone && (i_store || !split));

endmodule

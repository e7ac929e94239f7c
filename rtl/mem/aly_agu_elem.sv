module aly_agu_elem
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input  logic      [MAX_ELEMS_EG-1:0] i_elem_en,
    input  logic      [        EG_W-1:0] i_index,
    input  logic      [        EG_W-1:0] i_data,
    input  logic                         i_indexed,
    input  logic      [             1:0] i_size_log,
    input  logic      [             1:0] i_wide_log,
    input  sew_e                         i_idx_eew,
    input  logic      [             2:0] i_chunk_log,
    input  logic      [        VL_W-1:0] i_elem_base,
    input  logic      [             4:0] i_part_elems,
    input  logic      [             2:0] i_field,
    input  logic      [             5:0] i_group_j,
    input  logic      [             2:0] i_group_skip,
    input  logic      [            63:0] i_group_addr,
    input  logic      [            63:0] i_group_end,
    input  logic      [            63:0] i_index_base,
    input  logic      [            63:0] i_index_end,
    input  logic      [            63:0] i_stride,
    input  logic      [            63:0] i_stride3,
    output agu_slot_t [   AGU_SLOTS-1:0] o_slot,
    output logic                         o_last,
    output logic      [             5:0] o_next_j,
    output logic      [             3:0] o_first_group
);

  // remaining active elements after this group, indexed groups skip inactive ones
  always_comb begin
    logic [EG_BYTES-1:0] rest;
    logic [         5:0] first_rest;
    rest = '0;
    for (int unsigned x = 0; x < EG_BYTES; x++) begin
      rest[x] = i_elem_en[x] && (x >= unsigned'(32'(i_group_j)) + 4) && (x < (1 << i_chunk_log));
    end
    first_rest = 6'd32;
    for (int x = EG_BYTES - 1; x >= 0; x--) begin
      if (rest[x]) first_rest = 6'(unsigned'(x));
    end
    o_last        = rest == '0;
    o_first_group = '0;
    for (int g = EG_BYTES / 4 - 1; g >= 0; g--) begin
      if (i_elem_en[4*g+:4] != '0) o_first_group = 4'(unsigned'(g));
    end
    o_next_j = i_indexed ? (first_rest & 6'h3c) : i_group_j + {1'b0, i_group_skip, 2'b00};
  end

  // four elements of the group
  always_comb begin
    logic [ 5:0] j;
    logic [ 4:0] src;
    logic [ 4:0] pos;
    logic [63:0] step;
    logic [63:0] index;
    logic [63:0] addr;
    logic [63:0] value;
    logic [ 3:0] bytes;
    o_slot = '0;
    bytes  = 4'd1 << i_size_log;
    for (int unsigned m = 0; m < AGU_SLOTS; m++) begin
      j     = i_group_j + 6'(m);
      src   = spread_pos(j, i_wide_log, i_idx_eew);
      index = 64'(i_index >> (8 * src));
      if (i_idx_eew == SEW8) index = {56'd0, index[7:0]};
      if (i_idx_eew == SEW16) index = {48'd0, index[15:0]};
      if (i_idx_eew == SEW32) index = {32'd0, index[31:0]};
      step = i_stride3;
      if (m == 0) step = '0;
      if (m == 1) step = i_stride;
      if (m == 2) step = i_stride << 1;
      addr                 = i_indexed ? i_index_base + index : i_group_addr + step;
      src                  = spread_pos(j, i_wide_log, i_size_log);
      value                = 64'(i_data >> (8 * src));
      pos                  = 5'((6'(i_part_elems) + j) << i_size_log);
      o_slot[m].valid      = j < (6'd1 << i_chunk_log) && i_elem_en[j[4:0]];
      o_slot[m].addr       = addr;
      o_slot[m].addr_end   = i_indexed ? i_index_end + index : i_group_end + step;
      o_slot[m].misaligned = (addr[2:0] & 3'(bytes - 4'd1)) != '0;
      o_slot[m].elem       = i_elem_base + VL_W'(j);
      o_slot[m].shift      = {1'b0, pos} + 6'd8 - {3'd0, addr[2:0]};
      o_slot[m].first      = pos;
      o_slot[m].final_byte = pos + 5'(bytes - 4'd1);
      o_slot[m].wdata      = value << {addr[2:0], 3'd0};
      o_slot[m].wstrb      = 8'((9'd1 << bytes) - 9'd1) << addr[2:0];
      o_slot[m].field      = i_field;
      o_slot[m].field_hi   = i_field;
      o_slot[m].field_last = i_field;
    end
  end

endmodule

module aly_agu_unit
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input  logic      [MAX_ELEMS_EG-1:0] i_elem_en,
    input  logic      [        EG_W-1:0] i_data,
    input  logic      [            63:0] i_addr,
    input  logic      [             1:0] i_size_log,
    input  logic      [        VL_W-1:0] i_elem_base,
    input  logic      [             2:0] i_field,
    input  logic                         i_tail,
    output agu_slot_t [   AGU_SLOTS-1:0] o_slot,
    output logic                         o_last,
    output logic      [             5:0] o_restart
);

  // five 8-byte words cover any 32-byte group
  logic [         4:0][ 7:0] word_en;
  logic [         4:0][63:0] word_data;
  logic [EG_BYTES-1:0]       byte_en;
  logic [         2:0]       offset;

  assign offset = i_addr[2:0];

  always_comb begin
    logic [   EG_W+127:0] data_ext;
    logic [EG_BYTES+15:0] en_ext;
    for (int unsigned x = 0; x < EG_BYTES; x++) begin
      byte_en[x] = i_elem_en[x>>i_size_log];
    end
    data_ext = {64'd0, i_data, 64'd0};
    en_ext   = {8'd0, byte_en, 8'd0};
    for (int unsigned n = 0; n < 5; n++) begin
      word_data[n] = data_ext[64*n+64-8*unsigned'(32'(offset))+:64];
      word_en[n]   = en_ext[8*n+8-unsigned'(32'(offset))+:8];
    end
  end

  // the fifth word of an unaligned group goes alone in a second beat
  always_comb begin
    logic [2:0] n;
    logic [2:0] lo_byte;
    logic [2:0] hi_byte;
    logic [6:0] unit_pos;
    logic [5:0] lo_pos;
    o_last    = i_tail || word_en[4] == '0;
    o_restart = i_tail ? (6'd32 - {3'd0, offset}) >> i_size_log : 6'd0;
    o_slot    = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      n       = i_tail ? 3'd4 : 3'(k);
      lo_byte = '0;
      hi_byte = '0;
      for (int b = 7; b >= 0; b--) begin
        if (word_en[n][b]) lo_byte = 3'(unsigned'(b));
      end
      for (int unsigned b = 0; b < 8; b++) begin
        if (word_en[n][b]) hi_byte = 3'(b);
      end
      // byte of the group that word byte 0 lands on, offset by 8 to stay positive
      unit_pos             = {1'b0, n, 3'd0} + 7'd8 - {4'd0, offset};
      lo_pos               = 6'(unit_pos + {4'd0, lo_byte} - 7'd8);
      o_slot[k].valid      = word_en[n] != '0 && (!i_tail || k == 0);
      o_slot[k].addr       = {i_addr[63:3] + 61'(n), lo_byte};
      o_slot[k].addr_end   = {i_addr[63:3] + 61'(n), hi_byte};
      o_slot[k].misaligned = (offset & ((3'd1 << i_size_log) - 3'd1)) != '0;
      o_slot[k].elem       = i_elem_base + VL_W'(lo_pos >> i_size_log);
      o_slot[k].shift      = unit_pos[5:0];
      o_slot[k].first      = (unit_pos < 7'd8) ? 5'd0 : 5'(unit_pos - 7'd8);
      o_slot[k].final_byte = (unit_pos > 7'd32) ? 5'd31 : 5'(unit_pos - 7'd1);
      o_slot[k].wdata      = word_data[n];
      o_slot[k].wstrb      = word_en[n];
      o_slot[k].field      = i_field;
      o_slot[k].field_hi   = i_field;
      o_slot[k].field_last = i_field;
    end
  end

endmodule

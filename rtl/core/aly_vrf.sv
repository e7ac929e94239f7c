module aly_vrf
  import aly_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  vrf_rd_t            i_rd     [VRF_RD_PORTS],
    output logic    [EG_W-1:0] o_rd_data[VRF_RD_PORTS],
    input  vrf_wr_t            i_wr     [VRF_WR_PORTS],
    output logic    [VLEN-1:0] o_v0,
    output logic    [VLEN-1:0] o_v0_next
);

  localparam int unsigned NUM_SEWS = 4;
  localparam int unsigned NARROW_LANE_W = LANE_W / 2;
  localparam int unsigned NARROW_W = LANES * NARROW_LANE_W;
  localparam int unsigned BIT_IDX_W = $clog2(EG_W) + 1;
  localparam int unsigned MIDX_W = 5;
  localparam int unsigned MASK_FIELD_MAX = EG_W / 8;
  localparam int unsigned MASK_SHIFT = $clog2(MASK_FIELD_MAX);
  localparam int unsigned MASK_SLOTS = EG_W / MASK_FIELD_MAX;
  localparam int unsigned NUM_PARTS = 8;

  logic [VRF_WR_PORTS-1:0] wr_valid;
  logic [    EG_IDX_W-1:0] wr_eg       [VRF_WR_PORTS];
  logic [        EG_W-1:0] wr_data     [VRF_WR_PORTS];
  logic [        EG_W-1:0] wr_bits     [VRF_WR_PORTS];
  logic [    EG_IDX_W-1:0] rd_eg       [VRF_RD_PORTS];
  logic [        EG_W-1:0] rd_raw      [VRF_RD_PORTS];
  logic [        EG_W-1:0] rd_spread   [VRF_RD_PORTS];
  logic [             1:0] rd_spread_r [VRF_RD_PORTS];
  logic [             2:0] rd_part_r   [VRF_RD_PORTS];
  logic [      LANE_W-1:0] lane_rd_word[       LANES] [VRF_RD_PORTS];
  logic [      LANE_W-1:0] lane_wr_data[       LANES] [VRF_WR_PORTS];
  logic [      LANE_W-1:0] lane_wr_bits[       LANES] [VRF_WR_PORTS];
  logic [      LANE_W-1:0] lane_v0_word[       LANES] [ EGS_PER_REG];
  logic [      LANE_W-1:0] lane_v0_next[       LANES] [ EGS_PER_REG];

  // write placement
  always_comb begin
    for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
      logic [NARROW_W-1:0] narrow;
      logic [MASK_FIELD_MAX-1:0] field;
      logic [BIT_IDX_W-1:0] first;
      logic [BIT_IDX_W-1:0] last;
      logic [MIDX_W-1:0] midx;
      int unsigned half_base;

      wr_valid[p] = i_wr[p].valid;
      wr_eg[p] = i_wr[p].dst.eg;
      wr_data[p] = i_wr[p].data;
      wr_bits[p] = '0;

      for (int unsigned l = 0; l < LANES; l++) begin
        narrow[l*NARROW_LANE_W+:NARROW_LANE_W] = i_wr[p].data[l*LANE_W+:NARROW_LANE_W];
      end
      first = i_wr[p].elem_en[BIT_IDX_W-1:0];
      last = i_wr[p].elem_en[2*BIT_IDX_W-1:BIT_IDX_W];
      midx = i_wr[p].dst.midx;
      half_base = i_wr[p].dst.half ? EG_BYTES / 2 : 0;
      field = '0;

      unique case (i_wr[p].dst.mode)
        WM_FULL: begin
          for (int unsigned b = 0; b < EG_BYTES; b++) begin
            wr_bits[p][b*8+:8] = {8{i_wr[p].elem_en[b>>i_wr[p].sew]}};
          end
        end

        // narrow results fill one half of the destination EG
        WM_NARROW: begin
          wr_data[p] = {narrow, narrow};
          for (int unsigned s = 1; s < NUM_SEWS; s++) begin
            if (i_wr[p].sew == sew_e'(s)) begin
              for (int unsigned b = 0; b < EG_BYTES / 2; b++) begin
                wr_bits[p][(half_base+b)*8+:8] = {8{i_wr[p].elem_en[b>>(s-1)]}};
              end
            end
          end
        end

        // packed mask field, replicated and enabled in its slot
        // the destination is register aligned and the field index selects one of its EGs, so an
        // OR places the EG without an adder (checked by a_mask_base)
        WM_MASK: begin
          for (int unsigned s = 0; s < NUM_SEWS; s++) begin
            if (i_wr[p].sew == sew_e'(s)) begin
              for (int unsigned j = 0; j < (32 >> s); j++) begin
                field[j] = i_wr[p].data[(j>>(3-s))*LANE_W+(j&((8>>s)-1))];
              end
              wr_eg[p] = i_wr[p].dst.eg | EG_IDX_W'(midx >> (3 + s));
              for (int unsigned x = 0; x < EG_W; x++) begin
                wr_data[p][x] = field[x&((32>>s)-1)];
                wr_bits[p][x] = ((x >> (MASK_SHIFT - s)) == (32'(midx) & ((MASK_SLOTS << s) - 1'b1)))
                    && i_wr[p].elem_en[x&((32>>s)-1)];
              end
            end
          end
        end

        WM_BITS: begin
          for (int unsigned x = 0; x < EG_W; x++) begin
            wr_bits[p][x] = (BIT_IDX_W'(x) >= first) && (BIT_IDX_W'(x) < last);
          end
        end

      endcase
    end
  end

  // lane slices
  always_comb begin
    for (int unsigned r = 0; r < VRF_RD_PORTS; r++) begin
      rd_eg[r] = i_rd[r].eg;
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
        lane_wr_data[l][p] = wr_data[p][l*LANE_W+:LANE_W];
        lane_wr_bits[l][p] = wr_bits[p][l*LANE_W+:LANE_W];
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    aly_vrf_lane u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_rd_eg   (rd_eg),
        .o_rd_word (lane_rd_word[l]),
        .i_wr_valid(wr_valid),
        .i_wr_eg   (wr_eg),
        .i_wr_data (lane_wr_data[l]),
        .i_wr_bits (lane_wr_bits[l]),
        .o_v0_word (lane_v0_word[l]),
        .o_v0_next (lane_v0_next[l])
    );
  end

  // read spread, after the lanes' read registers
  // each result bit is one AND-OR of at most 15 candidates, selected by registered controls
  always_ff @(posedge i_clk) begin
    for (int unsigned r = 0; r < VRF_RD_PORTS; r++) begin
      rd_spread_r[r] <= i_rd[r].spread;
      rd_part_r[r]   <= i_rd[r].part;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < VRF_RD_PORTS; r++) begin
      logic [ NUM_SEWS-1:0] spread_sel;
      logic [NUM_PARTS-1:0] part_sel;

      for (int unsigned l = 0; l < LANES; l++) begin
        rd_raw[r][l*LANE_W+:LANE_W] = lane_rd_word[l][r];
      end
      for (int unsigned k = 0; k < NUM_SEWS; k++) begin
        spread_sel[k] = rd_spread_r[r] == 2'(k);
      end
      for (int unsigned q = 0; q < NUM_PARTS; q++) begin
        part_sel[q] = rd_part_r[r] == 3'(q);
      end

      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned j = 0; j < LANE_W; j++) begin
          logic result;
          result = spread_sel[0] && rd_raw[r][l*LANE_W+j];
          if (j < LANE_W / 2) begin
            for (int unsigned q = 0; q < 2; q++) begin
              result |= spread_sel[1] && rd_part_r[r][0] == 1'(q) &&
                  rd_raw[r][(2*q+l/2)*LANE_W+(l%2)*(LANE_W/2)+j];
            end
          end
          if (j < LANE_W / 4) begin
            for (int unsigned q = 0; q < 4; q++) begin
              result |= spread_sel[2] && rd_part_r[r][1:0] == 2'(q) &&
                  rd_raw[r][q*LANE_W+l*(LANE_W/4)+j];
            end
          end
          if (j < LANE_W / 8) begin
            for (int unsigned q = 0; q < NUM_PARTS; q++) begin
              result |= spread_sel[3] && part_sel[q] &&
                  rd_raw[r][(q/2)*LANE_W+(q%2)*(LANE_W/2)+l*(LANE_W/8)+j];
            end
          end
          rd_spread[r][l*LANE_W+j] = result;
        end
      end
    end
  end

  assign o_rd_data = rd_spread;

  // v0 shadow straight from the lane rows, and its value after this cycle's writes
  always_comb begin
    for (int unsigned e = 0; e < EGS_PER_REG; e++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        o_v0[e*EG_W+l*LANE_W+:LANE_W] = lane_v0_word[l][e];
        o_v0_next[e*EG_W+l*LANE_W+:LANE_W] = lane_v0_next[l][e];
      end
    end
  end

  // write requests stay inside their register
  for (genvar p = 0; p < VRF_WR_PORTS; p++) begin : g_wr_check
    a_narrow_sew :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_wr[p].valid && (i_wr[p].dst.mode == WM_NARROW)) |-> (i_wr[p].sew != SEW8));
    a_mask_base :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_wr[p].valid && (i_wr[p].dst.mode == WM_MASK)) |->
        ((i_wr[p].dst.eg[0] == 1'b0) && ((32'(i_wr[p].dst.midx) << (MASK_SHIFT - 32'(i_wr[p].sew))) < VLEN)));
    a_bits_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_wr[p].valid && (i_wr[p].dst.mode == WM_BITS)) |->
        (i_wr[p].elem_en[BIT_IDX_W-1:0] <= i_wr[p].elem_en[2*BIT_IDX_W-1:BIT_IDX_W]));
  end

  a_wr_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr[0].valid && i_wr[1].valid && (wr_eg[0] == wr_eg[1]))
      |-> ((wr_bits[0] & wr_bits[1]) == '0));

endmodule

module aly_vrf_lane
  import aly_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [    EG_IDX_W-1:0] i_rd_eg   [VRF_RD_PORTS],
    output logic [      LANE_W-1:0] o_rd_word [VRF_RD_PORTS],
    input  logic [VRF_WR_PORTS-1:0] i_wr_valid,
    input  logic [    EG_IDX_W-1:0] i_wr_eg   [VRF_WR_PORTS],
    input  logic [      LANE_W-1:0] i_wr_data [VRF_WR_PORTS],
    input  logic [      LANE_W-1:0] i_wr_bits [VRF_WR_PORTS],
    output logic [      LANE_W-1:0] o_v0_word [ EGS_PER_REG],
    output logic [      LANE_W-1:0] o_v0_next [ EGS_PER_REG]
);

  logic [      LANE_W-1:0] row_r        [     NUM_EGS];
  logic [      LANE_W-1:0] row_nxt      [     NUM_EGS];
  logic [VRF_WR_PORTS-1:0] held_valid_r;
  logic [    EG_IDX_W-1:0] held_eg_r    [VRF_WR_PORTS];
  logic [      LANE_W-1:0] held_data_r  [VRF_WR_PORTS];
  logic [      LANE_W-1:0] held_bits_r  [VRF_WR_PORTS];

  // the write ports arrive late, so every row but v0 takes its write one cycle later from a
  // copy held here, and reads see the held write through the forward below
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= '0;
    end else begin
      held_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    held_eg_r   <= i_wr_eg;
    held_data_r <= i_wr_data;
    held_bits_r <= i_wr_bits;
  end

  // bit-masked writes from both ports, v0 at once for the mask shadow
  always_comb begin
    for (int unsigned e = 0; e < NUM_EGS; e++) begin
      row_nxt[e] = row_r[e];
      for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
        if (e < EGS_PER_REG) begin
          if (i_wr_valid[p] && (i_wr_eg[p] == EG_IDX_W'(e))) begin
            row_nxt[e] = (row_nxt[e] & ~i_wr_bits[p]) | (i_wr_data[p] & i_wr_bits[p]);
          end
        end else if (held_valid_r[p] && (held_eg_r[p] == EG_IDX_W'(e))) begin
          row_nxt[e] = (row_nxt[e] & ~held_bits_r[p]) | (held_data_r[p] & held_bits_r[p]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < NUM_EGS; e++) begin
        row_r[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < NUM_EGS; e++) begin
        row_r[e] <= row_nxt[e];
      end
    end
  end

  // reads with the held and the new write forwarded, registered here
  // the request arrives late in the cycle, so the forward compares run beside the one-hot row
  // select and a single merge follows it
  // a held write to v0 is in its row already and forwards the same value again
  logic [NUM_EGS-1:0] rd_sel      [VRF_RD_PORTS];
  logic [ LANE_W-1:0] rd_row      [VRF_RD_PORTS];
  logic [ LANE_W-1:0] fwd_new_mask[VRF_RD_PORTS];
  logic [ LANE_W-1:0] fwd_new_data[VRF_RD_PORTS];
  logic [ LANE_W-1:0] fwd_mask    [VRF_RD_PORTS];
  logic [ LANE_W-1:0] fwd_data    [VRF_RD_PORTS];
  logic [ LANE_W-1:0] rd_word     [VRF_RD_PORTS];
  logic [ LANE_W-1:0] rd_word_r   [VRF_RD_PORTS];

  always_comb begin
    for (int unsigned r = 0; r < VRF_RD_PORTS; r++) begin
      for (int unsigned e = 0; e < NUM_EGS; e++) begin
        rd_sel[r][e] = i_rd_eg[r] == EG_IDX_W'(e);
      end
      rd_row[r] = '0;
      for (int unsigned e = 0; e < NUM_EGS; e++) begin
        rd_row[r] |= row_r[e] & {LANE_W{rd_sel[r][e]}};
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < VRF_RD_PORTS; r++) begin
      fwd_new_mask[r] = '0;
      fwd_new_data[r] = '0;
      fwd_mask[r] = '0;
      fwd_data[r] = '0;
      for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
        if (i_wr_valid[p] && (i_wr_eg[p] == i_rd_eg[r])) begin
          fwd_new_mask[r] |= i_wr_bits[p];
          fwd_new_data[r] |= i_wr_data[p] & i_wr_bits[p];
        end
        if (held_valid_r[p] && (held_eg_r[p] == i_rd_eg[r])) begin
          fwd_mask[r] |= held_bits_r[p];
          fwd_data[r] |= held_data_r[p] & held_bits_r[p];
        end
      end
      fwd_data[r] = (fwd_data[r] & ~fwd_new_mask[r]) | fwd_new_data[r];
      fwd_mask[r] |= fwd_new_mask[r];
      rd_word[r] = (rd_row[r] & ~fwd_mask[r]) | fwd_data[r];
    end
  end

  // loaded in every cycle, because a unit reads a port only in the cycle after its request
  always_ff @(posedge i_clk) begin
    rd_word_r <= rd_word;
  end

  assign o_rd_word = rd_word_r;

  always_comb begin
    for (int unsigned e = 0; e < EGS_PER_REG; e++) begin
      o_v0_word[e] = row_r[e];
      o_v0_next[e] = row_nxt[e];
    end
  end

  // ports never overlap on one word
  property p_wr_disjoint;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_valid[0] && i_wr_valid[1] && (i_wr_eg[0] == i_wr_eg[1]))
      |-> ((i_wr_bits[0] & i_wr_bits[1]) == '0);
  endproperty
  a_wr_disjoint :
  assert property (p_wr_disjoint);

  // a held write lands in its row
  for (genvar p = 0; p < VRF_WR_PORTS; p++) begin : g_held_check
    a_held_lands :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_valid_r[p] && (held_eg_r[p] >= EG_IDX_W'(EGS_PER_REG)) |->
        ((row_nxt[held_eg_r[p]] & held_bits_r[p]) == (held_data_r[p] & held_bits_r[p])));
  end

endmodule

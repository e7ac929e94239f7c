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
    output logic [      LANE_W-1:0] o_v0_word [ EGS_PER_REG]
);

  logic [LANE_W-1:0] row_r  [NUM_EGS];
  logic [LANE_W-1:0] row_nxt[NUM_EGS];

  // bit-masked writes from both ports
  always_comb begin
    for (int unsigned e = 0; e < NUM_EGS; e++) begin
      row_nxt[e] = row_r[e];
      for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
        if (i_wr_valid[p] && (i_wr_eg[p] == EG_IDX_W'(e))) begin
          row_nxt[e] = (row_nxt[e] & ~i_wr_bits[p]) | (i_wr_data[p] & i_wr_bits[p]);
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

  // reads with write-through
  always_comb begin
    for (int unsigned r = 0; r < VRF_RD_PORTS; r++) begin
      o_rd_word[r] = row_r[i_rd_eg[r]];
      for (int unsigned p = 0; p < VRF_WR_PORTS; p++) begin
        if (i_wr_valid[p] && (i_wr_eg[p] == i_rd_eg[r])) begin
          o_rd_word[r] = (o_rd_word[r] & ~i_wr_bits[p]) | (i_wr_data[p] & i_wr_bits[p]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < EGS_PER_REG; e++) begin
      o_v0_word[e] = row_r[e];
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

endmodule

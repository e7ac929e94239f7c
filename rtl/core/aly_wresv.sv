module aly_wresv
  import aly_pkg::*;
  import aly_window_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_flush,
    input  logic [FIXED_UNITS-1:0]                  i_req,
    input  logic [FIXED_UNITS-1:0][      LAT_W-1:0] i_lat,
    input  logic [FIXED_UNITS-1:0][FIXED_UNITS-1:0] i_older,
    input  logic [FIXED_UNITS-1:0]                  i_issue,
    input  logic                                    i_wr_valid,
    input  logic                                    i_load_wr,
    output logic [FIXED_UNITS-1:0]                  o_slot_ok,
    output logic                                    o_free
);

  // bit k: write port 0 is taken k cycles from now
  logic [RESV_DEPTH-1:0] busy_r;
  logic [RESV_DEPTH-1:0] busy_set;

  always_comb begin
    for (int unsigned u = 0; u < FIXED_UNITS; u++) begin
      o_slot_ok[u] = !busy_r[i_lat[u]] && (i_lat[u] != '0);
      for (int unsigned v = 0; v < FIXED_UNITS; v++) begin
        if (i_older[u][v] && i_req[v] && (i_lat[v] == i_lat[u])) begin
          o_slot_ok[u] = 1'b0;
        end
      end
    end
  end

  // no issue reserves its own cycle, so bit 0 is final for this cycle
  assign o_free = !busy_r[0];

  always_comb begin
    busy_set = '0;
    for (int unsigned u = 0; u < FIXED_UNITS; u++) begin
      if (i_issue[u]) begin
        busy_set[i_lat[u]] = 1'b1;
      end
    end
  end

  // a flush leaves no live op in the fixed pipes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= '0;
    end else begin
      busy_r <= (busy_r | busy_set) >> 1;
    end
  end

  // assertions, one expression each, which the proof tools also read
  for (genvar u = 0; u < FIXED_UNITS; u++) begin : g_assert
    a_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_issue[u] || (!busy_r[i_lat[u]] && (i_lat[u] != '0)));
    for (genvar v = u + 1; v < FIXED_UNITS; v++) begin : g_pair
      a_slot_onehot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_issue[u] && i_issue[v]) || (i_lat[u] != i_lat[v]));
    end
  end
  a_write_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr_valid || busy_r[0]);
  a_load_unreserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_wr && (busy_r[0] || i_wr_valid)));

endmodule

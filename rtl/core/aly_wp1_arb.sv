module aly_wp1_arb
  import aly_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic    [TAG_W-1:0] i_head,
    input  vrf_wr_t             i_ldu_wr,
    input  vrf_wr_t             i_perm_wr,
    output logic                o_ldu_gnt,
    output logic                o_perm_gnt,
    output vrf_wr_t             o_wr
);

  logic [TAG_W-1:0] ldu_age;
  logic [TAG_W-1:0] perm_age;

  assign ldu_age = i_ldu_wr.tag - i_head;
  assign perm_age = i_perm_wr.tag - i_head;
  assign o_ldu_gnt = i_rst_n && i_ldu_wr.valid && (!i_perm_wr.valid || (ldu_age < perm_age));
  assign o_perm_gnt = i_rst_n && i_perm_wr.valid && !o_ldu_gnt;

  always_comb begin
    if (o_ldu_gnt) begin
      o_wr = i_ldu_wr;
    end else if (o_perm_gnt) begin
      o_wr = i_perm_wr;
    end else begin
      o_wr = '0;
    end
  end

  // assertions, one expression each, which the proof tools also read
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ldu_gnt && o_perm_gnt));
  a_grant_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_ldu_wr.valid || i_perm_wr.valid) || o_wr.valid);

endmodule

module aly_wp1_arb
  import aly_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic    [TAG_W-1:0] i_head,
    input  vrf_wr_t             i_ldu_wr,
    input  vrf_wr_t             i_ldu_pair,
    input  vrf_wr_t             i_perm_wr,
    input  logic                i_wr0_free,
    output logic                o_ldu_gnt,
    output logic                o_pair_gnt,
    output logic                o_perm_gnt,
    output vrf_wr_t             o_wr,
    output vrf_wr_t             o_wr0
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

  // second field of a segment group on write port 0, only beside its head and only in a cycle
  // that no fixed pipe reserved; i_wr0_free is a register, so the pipes' issue never reaches here
  assign o_pair_gnt = o_ldu_gnt && i_ldu_pair.valid && i_wr0_free;

  assign o_wr0 = o_pair_gnt ? i_ldu_pair : '0;

  // assertions, one expression each, which the proof tools also read
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ldu_gnt && o_perm_gnt));
  a_grant_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_ldu_wr.valid || i_perm_wr.valid) || o_wr.valid);
  a_pair_with_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_ldu_pair.valid || (i_ldu_wr.valid && (i_ldu_pair.tag == i_ldu_wr.tag)));
  // port 0 completes a fixed-pipe op on last, a load completes on its memory done
  a_pair_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ldu_pair.valid || !i_ldu_pair.last);
  a_pair_other_reg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_pair_gnt || (i_ldu_pair.dst.eg[EG_IDX_W-1:1] != i_ldu_wr.dst.eg[EG_IDX_W-1:1]));

endmodule

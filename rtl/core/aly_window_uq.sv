module aly_window_uq
  import aly_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push,
    input  logic [TAG_W-1:0] i_push_tag,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [TAG_W-1:0] o_tag
);

  localparam int unsigned CNT_W = TAG_W + 1;

  logic [WINDOW-1:0][TAG_W-1:0] tags_r;
  logic [ TAG_W-1:0]            rd_ptr_r;
  logic [ TAG_W-1:0]            wr_ptr_r;
  logic [ CNT_W-1:0]            count_r;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      tags_r[wr_ptr_r] <= i_push_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + TAG_W'(1'b1);
      end
      if (i_pop) begin
        rd_ptr_r <= rd_ptr_r + TAG_W'(1'b1);
      end
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  assign o_valid = count_r != '0;
  assign o_tag   = tags_r[rd_ptr_r];

  // assertions, one expression each, which the proof tools also read
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_push && !i_pop) || (count_r != CNT_W'(WINDOW)));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || o_valid);

endmodule

module aly_bank_queue
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter  int unsigned PUSH_N = AGU_SLOTS,
    localparam int unsigned PTR_W  = BQ_IDX_W + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_drop,
    input  logic       [IQ_IDX_W-1:0] i_drop_iq,
    input  logic       [  PUSH_N-1:0] i_push,
    input  bank_req_t  [  PUSH_N-1:0] i_req,
    output logic       [   PTR_W-1:0] o_free,
    output tcm_req_t                  o_tcm_req,
    input  logic                      i_tcm_ready,
    // the entry tells a write from a read, and corrections are counted above
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcm_rsp_t                  i_tcm_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output load_rsp_t                 o_load_rsp,
    output store_rsp_t                o_store_rsp
);

  bank_req_t [BQ_DEPTH-1:0] req_r;
  logic      [BQ_DEPTH-1:0] done_r;
  logic      [BQ_DEPTH-1:0] dead_r;
  logic      [BQ_DEPTH-1:0] skip_r;
  logic                     skip;
  logic      [   PTR_W-1:0] free_ptr_r;
  logic      [   PTR_W-1:0] issue_ptr_r;
  logic      [   PTR_W-1:0] write_ptr_r;
  logic      [   PTR_W-1:0] push_count;
  logic      [BQ_IDX_W-1:0] rsp_idx;
  logic                     issue;
  logic                     retire;
  logic      [BQ_IDX_W-1:0] rsp_age;

  assign o_free = PTR_W'(BQ_DEPTH) - (write_ptr_r - free_ptr_r);
  assign rsp_idx = i_tcm_rsp.id[BQ_IDX_W-1:0];
  assign issue = o_tcm_req.valid && i_tcm_ready;

  // a dropped read leaves through the response port in a cycle the bank leaves free
  assign skip = issue_ptr_r != write_ptr_r && skip_r[issue_ptr_r[BQ_IDX_W-1:0]] && !i_tcm_rsp.valid &&
      !i_flush;
  assign rsp_age = rsp_idx - free_ptr_r[BQ_IDX_W-1:0];
  assign retire = free_ptr_r != issue_ptr_r && done_r[free_ptr_r[BQ_IDX_W-1:0]];

  always_comb begin
    push_count = '0;
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      push_count = push_count + PTR_W'(i_push[k]);
    end
  end

  // oldest request not yet granted goes to the bank
  always_comb begin
    o_tcm_req       = '0;
    o_tcm_req.valid = issue_ptr_r != write_ptr_r && !skip_r[issue_ptr_r[BQ_IDX_W-1:0]];
    o_tcm_req.we    = req_r[issue_ptr_r[BQ_IDX_W-1:0]].we;
    o_tcm_req.addr  = req_r[issue_ptr_r[BQ_IDX_W-1:0]].word;
    o_tcm_req.wdata = req_r[issue_ptr_r[BQ_IDX_W-1:0]].wdata;
    o_tcm_req.wstrb = req_r[issue_ptr_r[BQ_IDX_W-1:0]].wstrb;
    o_tcm_req.id    = 8'(issue_ptr_r[BQ_IDX_W-1:0]);
  end

  // responses carry the entry index
  always_comb begin
    logic live;
    logic we;
    live              = i_tcm_rsp.valid && !dead_r[rsp_idx];
    we                = req_r[rsp_idx].we;
    o_load_rsp        = '0;
    o_store_rsp       = '0;
    o_load_rsp.valid  = live && !we;
    o_load_rsp.err    = i_tcm_rsp.err;
    o_load_rsp.data   = i_tcm_rsp.rdata;
    o_load_rsp.meta   = req_r[rsp_idx].meta;
    o_store_rsp.valid = live && we;
    o_store_rsp.err   = i_tcm_rsp.err;
    o_store_rsp.meta  = req_r[rsp_idx].meta;
    if (skip) begin
      o_load_rsp.valid   = 1'b1;
      o_load_rsp.err     = 1'b1;
      o_load_rsp.dropped = 1'b1;
      o_load_rsp.meta    = req_r[issue_ptr_r[BQ_IDX_W-1:0]].meta;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [BQ_IDX_W-1:0] slot;
    slot = write_ptr_r[BQ_IDX_W-1:0];
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      if (i_push[k] && !i_flush) begin
        req_r[slot] <= i_req[k];
        slot = slot + BQ_IDX_W'(1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_ptr_r  <= '0;
      issue_ptr_r <= '0;
      write_ptr_r <= '0;
      done_r      <= '0;
      dead_r      <= '0;
      skip_r      <= '0;
    end else begin
      if (issue || skip) issue_ptr_r <= issue_ptr_r + PTR_W'(1'b1);
      if (skip) begin
        done_r[issue_ptr_r[BQ_IDX_W-1:0]] <= 1'b1;
        skip_r[issue_ptr_r[BQ_IDX_W-1:0]] <= 1'b0;
      end
      if (i_drop && !i_flush) begin
        for (int unsigned e = 0; e < BQ_DEPTH; e++) begin
          logic [BQ_IDX_W-1:0] age;
          age = BQ_IDX_W'(e) - issue_ptr_r[BQ_IDX_W-1:0];
          if (PTR_W'(age) < (write_ptr_r - issue_ptr_r) && !(issue && age == '0) &&
              !req_r[e].we && req_r[e].meta.iq == i_drop_iq) begin
            skip_r[e] <= 1'b1;
          end
        end
      end
      if (retire) begin
        free_ptr_r                       <= free_ptr_r + PTR_W'(1'b1);
        done_r[free_ptr_r[BQ_IDX_W-1:0]] <= 1'b0;
      end
      if (i_tcm_rsp.valid) done_r[rsp_idx] <= 1'b1;
      if (i_flush) begin
        // granted requests finish, their responses are dropped
        write_ptr_r <= issue_ptr_r + PTR_W'(issue);
        dead_r      <= '1;
        skip_r      <= '0;
      end else begin
        write_ptr_r <= write_ptr_r + push_count;
        begin
          logic [BQ_IDX_W-1:0] slot;
          slot = write_ptr_r[BQ_IDX_W-1:0];
          for (int unsigned k = 0; k < PUSH_N; k++) begin
            if (i_push[k]) begin
              dead_r[slot] <= 1'b0;
              skip_r[slot] <= 1'b0;
              slot = slot + BQ_IDX_W'(1'b1);
            end
          end
        end
      end
    end
  end

  push_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) push_count <= o_free);
  rsp_outstanding_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tcm_rsp.valid |-> PTR_W'(rsp_age) < (issue_ptr_r - free_ptr_r) && !done_r[rsp_idx]);
  issue_in_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue_ptr_r - free_ptr_r) <= (write_ptr_r - free_ptr_r));
  skip_not_granted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip |-> !issue);
  // the bank's ready never depends on the request, so a dropped read may be withdrawn
  stable_request_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_tcm_req.valid && !i_tcm_ready && !i_drop |=> o_tcm_req.valid && $stable(
      o_tcm_req.addr
  ) && $stable(
      o_tcm_req.we
  ));

endmodule

module aly_fault_watch
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_head_valid,
    input logic       [      TAG_W-1:0]       i_head,
    input logic                               i_head_fault,
    input logic                               i_retire,
    input logic       [   IQ_DEPTH-1:0]       i_iq_valid,
    input lsu_iq_t    [   IQ_DEPTH-1:0]       i_iq,
    input mem_fault_t [   IQ_DEPTH-1:0]       i_iq_fault,
    input logic                               i_result_valid,
    input logic                               i_result_ready,
    input logic                               i_result_exc
);

  localparam int unsigned LIMIT = 16;

  bit          enable;
  bit          bound;
  logic        recorded;
  logic        counting_r;
  logic        retired_r;
  int unsigned count_r;
  int unsigned worst_r;

  initial begin
    enable = $test$plusargs("aly_fault_watch") || $test$plusargs("aly_fault_bound");
    bound  = $test$plusargs("aly_fault_bound");
  end

  // the head instruction has a fault record in the memory pipeline's queue
  always_comb begin
    recorded = 1'b0;
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      if (i_iq_valid[i] && i_iq_fault[i].valid && i_iq[i].tag == i_head) recorded = 1'b1;
    end
  end

  // cycles from the later of the load becoming oldest and its fault record to the result
  // message, leaving out cycles in which an older result waits for the core
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r <= 1'b0;
      retired_r  <= 1'b0;
      count_r    <= 0;
      worst_r    <= 0;
    end else if (enable) begin
      if (counting_r && retired_r && i_result_valid && i_result_exc) begin
        $display("fault watch: record to result message %0d cycles", count_r);
        if (count_r > worst_r) worst_r <= count_r;
        if (bound && count_r > LIMIT) begin
          $error("fault report %0d cycles after the fault record, above %0d", count_r, LIMIT);
        end
        counting_r <= 1'b0;
        retired_r  <= 1'b0;
      end else if (counting_r) begin
        if (!(i_result_valid && !i_result_ready)) count_r <= count_r + 1;
        if (i_retire && !retired_r) begin
          counting_r <= i_head_fault;
          retired_r  <= i_head_fault;
        end
      end else if (i_head_valid && recorded) begin
        counting_r <= 1'b1;
        count_r    <= 1;
      end
    end
  end

  final begin
    if (enable) $display("fault watch: worst %0d cycles", worst_r);
  end

endmodule

// fault report from the memory pipeline's fault record, under +aly_fault_watch or
// +aly_fault_bound (which also fails a report above the bound)
bind aly_vpu aly_fault_watch u_fault_watch (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_head_valid  (u_window.head_valid),
    .i_head        (u_window.head_r),
    .i_head_fault  (u_window.head_fault),
    .i_retire      (u_window.retire),
    .i_iq_valid    (u_lsu.iq_entry_valid),
    .i_iq          (u_lsu.iq_entries),
    .i_iq_fault    (u_lsu.iq_fault),
    .i_result_valid(result_valid),
    .i_result_ready(i_cp_result_ready),
    .i_result_exc  (result_exc)
);

module aly_fifo #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned PUSH_N = 1,
    parameter  int unsigned POP_N  = 1,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1),
    localparam int unsigned POPC_W = $clog2(POP_N + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic [PUSH_N-1:0]            i_push,
    input  logic [PUSH_N-1:0][WIDTH-1:0] i_data,
    input  logic [POPC_W-1:0]            i_pop_n,
    output logic [ POP_N-1:0]            o_valid,
    output logic [ POP_N-1:0][WIDTH-1:0] o_data,
    output logic [ CNT_W-1:0]            o_count,
    output logic [ CNT_W-1:0]            o_free
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [CNT_W-1:0]            count_r;
  logic [CNT_W-1:0]            push_count;
  logic [PTR_W-1:0]            wr_ptr;

  assign wr_ptr  = rd_ptr_r + PTR_W'(count_r);
  assign o_count = count_r;
  assign o_free  = CNT_W'(DEPTH) - count_r;

  // read side
  always_comb begin
    for (int unsigned k = 0; k < POP_N; k++) begin
      o_valid[k] = count_r > CNT_W'(k);
      o_data[k]  = mem_r[rd_ptr_r+PTR_W'(k)];
    end
  end

  // pushes are packed in port order
  always_comb begin
    push_count = '0;
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      push_count = push_count + CNT_W'(i_push[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    logic [PTR_W-1:0] slot;
    slot = wr_ptr;
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      if (i_push[k]) begin
        mem_r[slot] <= i_data[k];
        slot = slot + PTR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_r + PTR_W'({1'b0, i_pop_n});
      count_r  <= count_r + push_count - CNT_W'(i_pop_n);
    end
  end

  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $fatal(1, "aly_fifo depth must be a power of two");
  end

  overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) push_count <= o_free);
  underflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) CNT_W'(i_pop_n) <= count_r);

endmodule

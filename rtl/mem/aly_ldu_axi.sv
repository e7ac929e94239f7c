module aly_ldu_axi
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic                i_aborting,
    input logic [IQ_IDX_W-1:0] i_abort_iq,
    input logic [  WINDOW-1:0] i_mem_clear,

    // read queue
    input  logic      [          AGU_SLOTS-1:0] i_alq_push,
    input  logic      [              TAG_W-1:0] i_alq_tag,
    input  mem_meta_t [          AGU_SLOTS-1:0] i_alq_meta,
    output logic      [$clog2(ALQ_DEPTH+1)-1:0] o_alq_free,

    // AXI read channels
    output logic      o_ar_valid,
    input  logic      i_ar_ready,
    output axi_areq_t o_ar,
    input  logic      i_r_valid,
    output logic      o_r_ready,
    input  axi_rrsp_t i_r,

    // word responses, registered by the load unit
    output load_rsp_t  [1:0] o_rsp,
    output fault_src_e       o_rsp_src
);

  typedef struct packed {
    logic      epoch;
    logic      last;
    mem_meta_t meta;
  } flight_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    mem_meta_t        meta;
  } alq_t;

  // read queue and reads in flight
  localparam int unsigned FLIGHT_DEPTH = MAXI_OUTSTANDING * AGU_SLOTS;
  localparam int unsigned TXN_W = $clog2(MAXI_OUTSTANDING + 1);

  logic    [             AGU_SLOTS-1:0][   $bits(alq_t)-1:0] alq_in;
  alq_t    [             AGU_SLOTS-1:0]                      alq_head;
  logic    [             AGU_SLOTS-1:0]                      alq_valid;
  logic    [   $clog2(ALQ_DEPTH+1)-1:0]                      alq_count;
  logic    [   $clog2(AGU_SLOTS+1)-1:0]                      alq_pop;
  logic    [   $clog2(AGU_SLOTS+1)-1:0]                      group;
  logic                                                      ar_fire;
  logic    [             AGU_SLOTS-1:0]                      flight_push;
  logic    [             AGU_SLOTS-1:0][$bits(flight_t)-1:0] flight_in;
  flight_t [                       1:0]                      flight_head;
  logic    [                       1:0]                      flight_valid;
  logic    [$clog2(FLIGHT_DEPTH+1)-1:0]                      flight_count;
  logic    [$clog2(FLIGHT_DEPTH+1)-1:0]                      flight_free;
  logic    [                       1:0]                      flight_pop;
  logic                                                      beat_pair;
  logic    [                 TXN_W-1:0]                      txn_r;
  logic                                                      epoch_r;
  logic                                                      alq_drop;

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      alq_in[k] = {i_alq_tag, i_alq_meta[k]};
    end
  end

  aly_fifo #(
      .WIDTH ($bits(alq_t)),
      .DEPTH (ALQ_DEPTH),
      .PUSH_N(AGU_SLOTS),
      .POP_N (AGU_SLOTS)
  ) u_alq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_alq_push),
      .i_data (alq_in),
      .i_pop_n(alq_pop),
      .o_valid(alq_valid),
      .o_data (alq_head),
      .o_count(alq_count),
      .o_free (o_alq_free)
  );

  // consecutive words of a unit-stride run share one INCR burst inside a 4 KiB page
  always_comb begin
    logic joined;
    group  = 1;
    joined = alq_head[0].meta.word;
    for (int unsigned k = 1; k < AGU_SLOTS; k++) begin
      joined = joined && alq_valid[k] && alq_head[k].meta.word &&
          alq_head[k].tag == alq_head[0].tag &&
          alq_head[k].meta.addr[PA_WIDTH-1:12] == alq_head[k-1].meta.addr[PA_WIDTH-1:12] &&
          {1'b0, alq_head[k].meta.addr[11:3]} == {1'b0, alq_head[k-1].meta.addr[11:3]} + 10'd1;
      if (joined) group = group + 1'b1;
    end
  end

  // reads of an aborted instruction never reach the bus, they return as dropped
  assign alq_drop   = alq_valid[0] && i_aborting && alq_head[0].meta.iq == i_abort_iq &&
      !(i_r_valid && flight_valid[0]);
  assign o_ar_valid = alq_valid[0] && i_mem_clear[alq_head[0].tag] &&
      txn_r != TXN_W'(MAXI_OUTSTANDING) && flight_free >= ($clog2(
      FLIGHT_DEPTH + 1
  ))'(group) && !(i_aborting && alq_head[0].meta.iq == i_abort_iq);
  assign ar_fire = o_ar_valid && i_ar_ready;
  assign alq_pop = ar_fire ? group : ($clog2(AGU_SLOTS + 1))'(alq_drop);
  assign o_r_ready = i_rst_n;

  always_comb begin
    logic [3:0] blocks;
    blocks = ({3'd0, alq_head[0].meta.addr[3]} + 4'(group) + 4'd1) >> 1;
    // a segment word is read as the aligned container of its bytes
    o_ar.addr = {
      alq_head[0].meta.addr[PA_WIDTH-1:3],
      alq_head[0].meta.addr[2:0] & ~3'((4'd1 << alq_head[0].meta.size) - 4'd1)
    };
    o_ar.len = 8'd0;
    o_ar.size = alq_head[0].meta.size;
    if (alq_head[0].meta.word) begin
      o_ar.addr = {alq_head[0].meta.addr[PA_WIDTH-1:3], 3'd0};
      o_ar.size = group == 1 ? 3'd3 : 3'd4;
      if (group != 1) o_ar.len = 8'(blocks - 4'd1);
    end
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      flight_push[k] = ar_fire && k < group;
      flight_in[k]   = {epoch_r, k + 1 == 32'(group), alq_head[k].meta};
    end
  end

  // reads of flushed instructions keep their place so responses stay matched
  aly_fifo #(
      .WIDTH ($bits(flight_t)),
      .DEPTH (FLIGHT_DEPTH),
      .PUSH_N(AGU_SLOTS),
      .POP_N (2)
  ) u_flight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (flight_push),
      .i_data (flight_in),
      .i_pop_n(flight_pop),
      .o_valid(flight_valid),
      .o_data (flight_head),
      .o_count(flight_count),
      .o_free (flight_free)
  );

  // a beat carries the head word, and the next one when both halves belong to the burst
  assign beat_pair  = flight_valid[1] && !flight_head[0].last && flight_head[0].meta.word &&
      !flight_head[0].meta.addr[3];
  assign flight_pop = i_r_valid && flight_valid[0] ? (beat_pair ? 2'd2 : 2'd1) : 2'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txn_r <= '0;
    end else begin
      txn_r <= txn_r + TXN_W'(ar_fire) - TXN_W'(i_r_valid && flight_valid[0] && i_r.last);
    end
  end

  always_comb begin
    o_rsp          = '0;
    o_rsp[0].valid = i_r_valid && flight_valid[0] && flight_head[0].epoch == epoch_r;
    o_rsp[0].err   = i_r.err != AXR_OKAY;
    o_rsp[0].data  = flight_head[0].meta.addr[3] ? i_r.data[127:64] : i_r.data[63:0];
    o_rsp[0].meta  = flight_head[0].meta;
    o_rsp[1].valid = i_r_valid && beat_pair && flight_head[1].epoch == epoch_r;
    o_rsp[1].err   = i_r.err != AXR_OKAY;
    o_rsp[1].data  = i_r.data[127:64];
    o_rsp[1].meta  = flight_head[1].meta;
    o_rsp_src      = FSRC_TIMEOUT;
    if (i_r.err == AXR_SLVERR) o_rsp_src = FSRC_SLVERR;
    if (i_r.err == AXR_DECERR) o_rsp_src = FSRC_DECERR;
    if (i_r.refused) o_rsp_src = FSRC_QUARANTINE;
    if (alq_drop) begin
      o_rsp[0].valid   = 1'b1;
      o_rsp[0].err     = 1'b1;
      o_rsp[0].dropped = 1'b1;
      o_rsp[0].meta    = alq_head[0].meta;
      o_rsp_src        = FSRC_WATCHDOG;
    end
  end

  // responses of flushed reads still return, and the epoch tells them apart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
    end else if (i_flush) begin
      epoch_r <= !epoch_r;
    end
  end

  axi_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_valid |-> i_mem_clear[alq_head[0].tag]);
  queues_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alq_count <= ($clog2(
      ALQ_DEPTH + 1
  ))'(ALQ_DEPTH) && txn_r <= TXN_W'(MAXI_OUTSTANDING) && flight_count <= ($clog2(
      FLIGHT_DEPTH + 1
  ))'(FLIGHT_DEPTH));
  rsp_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> flight_valid[0]);
  burst_end_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> i_r.last == (beat_pair ? flight_head[1].last : flight_head[0].last));
  burst_page_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && o_ar.len != '0 |->
      ({1'b0, o_ar.addr[11:4]} + 9'(o_ar.len)) < 9'd256);


endmodule

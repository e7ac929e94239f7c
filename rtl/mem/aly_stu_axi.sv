module aly_stu_axi
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter int unsigned WORDS_MAX   = 4,
    parameter int unsigned BURST_WORDS = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    // the posted-write mode of the store at the head, for the burst it opens
    input logic i_posted,

    // words released from the store data queue into the open burst
    output logic                       o_room,
    output logic [ IQ_DEPTH-1:0]       o_owed,
    output logic                       o_burst_open,
    output logic                       o_burst_ended,
    output logic                       o_burst_full,
    output logic [ IQ_IDX_W-1:0]       o_burst_iq,
    output logic [     VL_W-1:0]       o_burst_elem,
    output logic [          2:0]       o_burst_field,
    input  logic                       i_withdraw,
    output logic [          4:0]       o_burst_left,
    input  logic                       i_release,
    input  logic                       i_release_start,
    input  logic                       i_release_single,
    input  logic                       i_release_unit,
    input  logic                       i_release_end,
    input  logic [          2:0]       i_release_entries,
    input  logic [          2:0]       i_release_words,
    input  logic                       i_release_repeat,
    input  logic [          2:0]       i_release_writes,
    input  logic [ IQ_IDX_W-1:0]       i_release_iq,
    input  logic [     VL_W-1:0]       i_release_elem,
    input  logic [          2:0]       i_release_field,
    input  logic [ PA_WIDTH-1:0]       i_release_addr,
    input  logic [          2:0]       i_release_size,
    input  logic [          7:0]       i_release_elems,
    input  logic [WORDS_MAX-1:0][63:0] i_release_data,
    input  logic [WORDS_MAX-1:0][ 7:0] i_release_strb,
    input  logic                       i_close,
    output logic [ IQ_DEPTH-1:0]       o_risky,
    input  logic                       i_abort,

    // manager ports
    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output axi_areq_t o_aw,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output axi_wreq_t o_w,
    input  logic      i_b_valid,
    output logic      o_b_ready,
    input  axi_err_e  i_b_err,
    input  logic      i_b_refused,

    // writes answered or withdrawn, with the store data queue entries they carried
    output logic                                    o_answered,
    output logic       [IQ_IDX_W-1:0]               o_answered_iq,
    output logic       [         4:0]               o_answered_entries,
    output logic                                    o_withdrawn,
    output logic       [IQ_IDX_W-1:0]               o_withdrawn_iq,
    output logic       [         4:0]               o_withdrawn_entries,
    output logic       [         1:0]               o_fault,
    output mem_fault_t [         1:0]               o_fault_info,
    output logic       [         1:0][IQ_IDX_W-1:0] o_fault_iq,
    output logic                                    o_unsure,
    output logic       [IQ_IDX_W-1:0]               o_unsure_iq,
    output logic       [         7:0]               o_unsure_count,
    output logic                                    o_idle
);

  localparam int unsigned BEATS_MAX = BURST_WORDS / 2;
  localparam int unsigned WBUF_DEPTH = 2 * BEATS_MAX;
  localparam int unsigned WPTR_W = $clog2(WBUF_DEPTH);
  localparam int unsigned WCNT_W = WPTR_W + 1;
  localparam int unsigned TXN_DEPTH = MAXI_OUTSTANDING;
  localparam int unsigned TPTR_W = $clog2(TXN_DEPTH);
  localparam int unsigned TCNT_W = TPTR_W + 1;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS_MAX);

  // one write transaction from its close to its response
  typedef struct packed {
    logic                dead;
    logic                posted;
    logic                burst;  // unit-stride, counted whole when it fails
    logic [IQ_IDX_W-1:0] iq;
    logic [VL_W-1:0]     elem;
    logic [2:0]          field;
    logic [PA_WIDTH-1:0] addr;
    logic [4:0]          entries;
    logic [7:0]          elems;
    logic [3:0]          beats;
  } txn_t;

  // responses and withdrawn writes are registered before they count, so a fault, the
  // finished count and the release of the rest of the store move together
  typedef struct packed {
    logic     valid;
    axi_err_e err;
    logic     refused;
    logic     more;
    txn_t     txn;
  } bresp_t;

  typedef struct packed {
    logic valid;
    logic watchdog;
    txn_t txn;
  } cancel_t;

  txn_t      [ TXN_DEPTH-1:0] txn_r;
  logic      [    TPTR_W-1:0] txn_head_r;
  logic      [    TCNT_W-1:0] txn_count_r;
  axi_wreq_t [WBUF_DEPTH-1:0] wbuf_r;
  logic      [    WPTR_W-1:0] wbuf_head_r;
  logic      [    WCNT_W-1:0] wbuf_count_r;
  logic                       aw_pend_r;
  axi_areq_t                  aw_r;
  bresp_t                     bresp_r;
  cancel_t                    cancel_r;
  logic      [  IQ_DEPTH-1:0] failed_r;
  logic      [  IQ_DEPTH-1:0] risky_r;

  // the open burst: its beats fill the buffer behind the closed ones
  logic                       open_r;
  logic                       ended_r;
  logic                       single_r;
  logic                       unit_r;
  logic      [           2:0] size_r;
  logic      [           4:0] pos_r;
  logic                       first_r;
  logic      [           8:0] next_r;
  txn_t                       open_txn_r;

  logic                       close;
  logic      [           3:0] close_beats;
  axi_areq_t                  close_aw;
  logic                       aw_cancel;
  logic                       open_cancel;
  // both ends of the tracker are read, each for part of its record
  /* verilator lint_off UNUSEDSIGNAL */
  txn_t                       txn_head;
  txn_t                       txn_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       b_fire;
  logic                       txn_more;

  assign txn_head = txn_r[txn_head_r];
  assign txn_tail = txn_r[txn_head_r+TPTR_W'(txn_count_r-TCNT_W'(1'b1))];
  assign b_fire = i_b_valid && txn_count_r != '0;

  // a new burst opens when the last one is closed and taken; precise writes wait for the
  // previous response, posted ones for a free tracker slot
  assign o_room = !open_r && !aw_pend_r &&
      (i_posted ? txn_count_r != TCNT_W'(TXN_DEPTH) : txn_count_r == '0) &&
      WCNT_W'(WBUF_DEPTH) - wbuf_count_r >= WCNT_W'(BEATS_MAX);
  assign o_risky = risky_r;
  assign o_burst_open = open_r;
  assign o_burst_ended = ended_r;
  assign o_burst_iq = open_txn_r.iq;
  assign o_burst_elem = open_txn_r.elem;
  assign o_burst_field = open_txn_r.field;
  assign o_burst_left = 5'(BURST_WORDS) - pos_r;
  assign o_burst_full = pos_r == 5'(BURST_WORDS) || next_r == '0;

  // the burst closes once its last word is known, never before
  assign close = open_r && !i_abort && !i_withdraw && (ended_r || i_close);
  assign close_beats = 4'((pos_r + 5'd1) >> 1);

  always_comb begin
    close_aw = '0;
    if (single_r) begin
      close_aw.addr = open_txn_r.addr;
      close_aw.size = size_r;
    end else if (pos_r - 5'(first_r) == 5'd1) begin
      close_aw.addr = {open_txn_r.addr[PA_WIDTH-1:3], 3'd0};
      close_aw.size = 3'd3;
    end else begin
      close_aw.addr = {open_txn_r.addr[PA_WIDTH-1:3], 3'd0};
      close_aw.size = 3'd4;
      close_aw.len  = 8'(close_beats - 4'd1);
    end
  end

  // An address not yet taken by the manager is withdrawn with its beats, nothing is owed for it.
  // The open burst of a store that has faulted before it is withdrawn too, because the rest of
  // its run is dropped and the burst would otherwise go out cut short.
  assign aw_cancel   = i_abort && aw_pend_r;
  assign open_cancel = (i_abort || i_withdraw) && open_r;

  // after a failing write, every later write of the store still open may have been performed
  always_comb begin
    txn_more = 1'b0;
    for (int unsigned t = 1; t < TXN_DEPTH; t++) begin
      if (TCNT_W'(t) < txn_count_r && txn_r[txn_head_r+TPTR_W'(t)].iq == txn_head.iq &&
          !txn_r[txn_head_r+TPTR_W'(t)].dead) begin
        txn_more = 1'b1;
      end
    end
  end

  // writes of each store not yet answered, the open burst included; dead ones are owed to no store
  always_comb begin
    o_owed = '0;
    if (open_r) o_owed[open_txn_r.iq] = 1'b1;
    for (int unsigned t = 0; t < TXN_DEPTH; t++) begin
      if (TCNT_W'(t) < txn_count_r && !txn_r[txn_head_r+TPTR_W'(t)].dead) begin
        o_owed[txn_r[txn_head_r+TPTR_W'(t)].iq] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bresp_r  <= '0;
      cancel_r <= '0;
    end else begin
      bresp_r.valid   <= b_fire && !txn_head.dead;
      bresp_r.err     <= i_b_err;
      bresp_r.refused <= i_b_refused;
      bresp_r.more    <= txn_more;
      bresp_r.txn     <= txn_head;
      cancel_r.valid  <= (aw_cancel && !txn_tail.dead) || open_cancel;
      cancel_r.watchdog <= i_abort;
      cancel_r.txn    <= aw_cancel ? txn_tail : open_txn_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      failed_r <= '0;
    end else if (bresp_r.valid) begin
      if (bresp_r.err != AXR_OKAY && !bresp_r.refused && bresp_r.more) failed_r[bresp_r.txn.iq] <= 1'b1;
      if (!bresp_r.more) failed_r[bresp_r.txn.iq] <= 1'b0;
    end
  end

  // answered and withdrawn writes
  assign o_answered = bresp_r.valid;
  assign o_answered_iq = bresp_r.txn.iq;
  assign o_answered_entries = bresp_r.txn.entries;
  assign o_withdrawn = cancel_r.valid;
  assign o_withdrawn_iq = cancel_r.txn.iq;
  assign o_withdrawn_entries = cancel_r.txn.entries;

  // every byte of a failing burst may have been written, a single element only on a timeout, and
  // a write refused in quarantine never
  assign o_unsure = bresp_r.valid && !bresp_r.refused &&
      (bresp_r.err == AXR_TIMEOUT || failed_r[bresp_r.txn.iq] ||
       (bresp_r.err != AXR_OKAY && bresp_r.txn.burst));
  assign o_unsure_iq = bresp_r.txn.iq;
  assign o_unsure_count = bresp_r.txn.elems;

  always_comb begin
    o_fault = '0;
    o_fault_iq = '0;
    o_fault_info = '0;
    o_fault[0] = bresp_r.valid && bresp_r.err != AXR_OKAY;
    o_fault_iq[0] = bresp_r.txn.iq;
    o_fault_info[0].valid = o_fault[0];
    o_fault_info[0].cause = CAUSE_STORE_ACCESS;
    o_fault_info[0].src = bresp_r.refused ? FSRC_QUARANTINE :
        bresp_r.err == AXR_SLVERR ? FSRC_SLVERR :
        bresp_r.err == AXR_DECERR ? FSRC_DECERR : FSRC_TIMEOUT;
    o_fault_info[0].elem = bresp_r.txn.elem;
    o_fault_info[0].field = bresp_r.txn.field;
    o_fault_info[0].tval = 64'(bresp_r.txn.addr);
    // a write withdrawn by the watchdog is reported on a port of its own, a response never comes
    // for it; one withdrawn after an earlier fault of its store only returns its entries
    o_fault[1] = cancel_r.valid && cancel_r.watchdog;
    o_fault_iq[1] = cancel_r.txn.iq;
    o_fault_info[1].valid = o_fault[1];
    o_fault_info[1].cause = CAUSE_STORE_ACCESS;
    o_fault_info[1].src = FSRC_WATCHDOG;
    o_fault_info[1].elem = cancel_r.txn.elem;
    o_fault_info[1].field = cancel_r.txn.field;
    o_fault_info[1].tval = 64'(cancel_r.txn.addr);
  end

  // address and beats to the manager
  assign o_aw_valid = aw_pend_r && !i_abort;
  assign o_aw       = aw_r;
  assign o_w_valid  = wbuf_count_r != '0;
  assign o_w        = wbuf_r[wbuf_head_r];
  assign o_b_ready  = i_rst_n;

  // the open burst's record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      open_r  <= 1'b0;
      ended_r <= 1'b0;
    end else if (open_cancel || close) begin
      open_r  <= 1'b0;
      ended_r <= 1'b0;
    end else if (i_release) begin
      open_r  <= 1'b1;
      ended_r <= i_release_end;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [4:0] pos;
    pos = i_release_start ? {4'd0, i_release_addr[3]} : pos_r;
    if (i_release) begin
      pos_r  <= pos + 5'(i_release_words);
      next_r <= i_release_addr[11:3] + 9'(i_release_words) + 9'(i_release_repeat);
    end
    if (i_release && i_release_start) begin
      single_r           <= i_release_single;
      unit_r             <= i_release_unit;
      size_r             <= i_release_size;
      first_r            <= i_release_addr[3];
      open_txn_r         <= '0;
      open_txn_r.posted  <= i_posted;
      open_txn_r.iq      <= i_release_iq;
      open_txn_r.elem    <= i_release_elem;
      open_txn_r.field   <= i_release_field;
      open_txn_r.addr    <= i_release_addr;
      open_txn_r.entries <= 5'(i_release_entries);
      open_txn_r.elems   <= i_release_elems;
    end else if (i_release) begin
      open_txn_r.entries <= open_txn_r.entries + 5'(i_release_entries);
      open_txn_r.elems   <= open_txn_r.elems + i_release_elems;
    end
  end

  // A repeat of the burst's last word rewrites that word's half whole, merged with the copy of it
  // kept here, so the W buffer takes only whole halves.
  logic [WORDS_MAX-1:0][63:0] write_data;
  logic [WORDS_MAX-1:0][ 7:0] write_strb;
  logic [           63:0]     last_data_r;
  logic [            7:0]     last_strb_r;

  always_comb begin
    write_data = i_release_data;
    write_strb = i_release_strb;
    if (i_release_repeat) begin
      for (int unsigned b = 0; b < 8; b++) begin
        write_data[0][8*b+:8] = i_release_strb[0][b] ? i_release_data[0][8*b+:8] : last_data_r[8*b+:8];
      end
      write_strb[0] = i_release_strb[0] | last_strb_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release) begin
      last_data_r <= write_data[WORD_IDX_W'(i_release_writes - 3'd1)];
      last_strb_r <= write_strb[WORD_IDX_W'(i_release_writes - 3'd1)];
    end
  end

  // each write goes to its half of its beat, and the first word also fills the other half, which a
  // narrow transfer reads by its address
  always_ff @(posedge i_clk) begin
    logic [4:0] pos;
    logic [4:0] at;
    logic [WPTR_W-1:0] slot;
    pos = i_release_start ? {4'd0, i_release_addr[3]} : i_release_repeat ? pos_r - 5'd1 : pos_r;
    for (int unsigned k = 0; k < WORDS_MAX; k++) begin
      at   = pos + 5'(k);
      slot = wbuf_head_r + WPTR_W'(wbuf_count_r) + WPTR_W'(at >> 1);
      if (i_release && 3'(k) < i_release_writes) begin
        wbuf_r[slot].last <= 1'b0;
        if (at[0]) begin
          wbuf_r[slot].data[127:64] <= write_data[k];
          wbuf_r[slot].strb[15:8]   <= write_strb[k];
          if (i_release_start && k == 0) begin
            wbuf_r[slot].data[63:0] <= write_data[k];
            wbuf_r[slot].strb[7:0]  <= 8'h00;
          end
        end else begin
          wbuf_r[slot].data[63:0] <= write_data[k];
          wbuf_r[slot].strb[7:0] <= write_strb[k];
          wbuf_r[slot].data[127:64] <= write_data[k];
          wbuf_r[slot].strb[15:8] <= 8'h00;
        end
      end
    end
    if (close) begin
      wbuf_r[wbuf_head_r+WPTR_W'(wbuf_count_r)+WPTR_W'((pos_r-5'd1)>>1)].last <= 1'b1;
      aw_r <= close_aw;
      txn_r[txn_head_r+TPTR_W'(txn_count_r)] <= '{
          dead: 1'b0,
          posted: open_txn_r.posted,
          burst: unit_r,
          iq: open_txn_r.iq,
          elem: open_txn_r.elem,
          field: open_txn_r.field,
          addr: open_txn_r.addr,
          entries: open_txn_r.entries,
          elems: open_txn_r.elems,
          beats: close_beats
      };
    end
    // a flush leaves open writes on the bus, their responses are dropped
    if (i_flush) begin
      for (int unsigned t = 0; t < TXN_DEPTH; t++) txn_r[t].dead <= 1'b1;
    end
  end

  // transactions and beats in flight complete on the bus even across a flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pend_r    <= 1'b0;
      txn_head_r   <= '0;
      txn_count_r  <= '0;
      wbuf_head_r  <= '0;
      wbuf_count_r <= '0;
    end else begin
      logic [TCNT_W-1:0] txn_count;
      logic [WCNT_W-1:0] wbuf_count;
      txn_count  = txn_count_r;
      wbuf_count = wbuf_count_r;
      if (close && !i_flush) begin
        aw_pend_r <= 1'b1;
        txn_count  = txn_count + TCNT_W'(1'b1);
        wbuf_count = wbuf_count + WCNT_W'(close_beats);
      end else if (aw_cancel) begin
        aw_pend_r <= 1'b0;
        txn_count  = txn_count - TCNT_W'(1'b1);
        wbuf_count = wbuf_count - WCNT_W'(txn_tail.beats);
      end else if (o_aw_valid && i_aw_ready) begin
        aw_pend_r <= 1'b0;
      end
      if (o_w_valid && i_w_ready) begin
        wbuf_head_r <= wbuf_head_r + WPTR_W'(1'b1);
        wbuf_count = wbuf_count - WCNT_W'(1'b1);
      end
      if (b_fire) begin
        txn_head_r <= txn_head_r + TPTR_W'(1'b1);
        txn_count = txn_count - TCNT_W'(1'b1);
      end
      txn_count_r  <= txn_count;
      wbuf_count_r <= wbuf_count;
    end
  end

  // precise AXI writes hold back the rest of their store
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      risky_r <= '0;
    end else begin
      logic [IQ_DEPTH-1:0] next;
      next = risky_r;
      if (close && !open_txn_r.posted) next[open_txn_r.iq] = 1'b1;
      if (bresp_r.valid) next[bresp_r.txn.iq] = 1'b0;
      if (cancel_r.valid) next[cancel_r.txn.iq] = 1'b0;
      risky_r <= next;
    end
  end

  assign o_idle = txn_count_r == '0 && !open_r && !bresp_r.valid && !cancel_r.valid;

  logic precise_live;

  always_comb begin
    precise_live = 1'b0;
    for (int unsigned t = 0; t < TXN_DEPTH; t++) begin
      if (TCNT_W'(t) < txn_count_r && !txn_r[txn_head_r+TPTR_W'(t)].dead &&
          !txn_r[txn_head_r+TPTR_W'(t)].posted) begin
        precise_live = 1'b1;
      end
    end
  end

  release_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_release && i_release_start |-> o_room);
  release_fits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_release && !i_release_start |-> open_r && !ended_r && 5'(i_release_words) <= o_burst_left);
  release_words_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_release |-> i_release_words <= i_release_entries &&
      i_release_entries - i_release_words <= 3'd1 &&
      i_release_writes == i_release_words + 3'(i_release_repeat) && i_release_writes != '0);
  repeat_open_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_release && i_release_repeat |-> !i_release_start && pos_r != '0);
  withdraw_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_withdraw && open_r |-> !i_release);
  close_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) close |-> !i_release);
  // a live write of a precise store is the only write open
  precise_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    precise_live |-> txn_count_r == TCNT_W'(1));
  b_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> txn_count_r != '0);
  wbuf_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wbuf_count_r <= WCNT_W'(WBUF_DEPTH));
  aw_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready && !i_abort |=> i_abort || o_aw_valid && $stable(
      o_aw
  ));

endmodule

  // Strengthening invariants of the queues, the holds and the tracked request, proved together
  // with the properties they support. A task that takes them as assumptions runs the same sizes
  // and inputs as the task that proves them.
`define FV_HELPER(NAME, EXPR) \
  always_ff @(posedge i_clk) begin \
    if (started && HELPERS) NAME : assert (EXPR); \
  end

  localparam int unsigned Q_IDX_W = $clog2(DEPTH);
  localparam int unsigned H_IDX_W = $clog2(HOLD);
  localparam int unsigned H_CNT_W = H_IDX_W + 1;
  localparam int unsigned SEQ_W = $clog2(BANKS * (DEPTH + HOLD)) + 2;
  localparam logic [1:0] ST_READ = 2'd0;
  localparam logic [1:0] ST_DEAD = 2'd2;
  localparam logic [1:0] ST_BAD = 2'd3;

  // where the tracked request is: a waiting or an unanswered issued entry, a held word, or a
  // write whose answer is on its way
  logic [BANKS-1:0][3:0] copies;

  for (genvar b = 0; b < BANKS; b++) begin : g_help
    logic [DEPTH-1:0]      issued;
    logic [DEPTH-1:0]      waiting;
    logic [DEPTH-1:0][1:0] reads;
    logic [ HOLD-1:0]      held;
    logic [ HOLD-1:0][1:0] fills;
    logic [DEPTH-1:0]      copy_waiting;
    logic [DEPTH-1:0]      copy_issued;
    logic [ HOLD-1:0]      copy_held;
    logic [TCM_RSP_LAT-1:0] copy_written;
    logic                  pipe_fill;
    logic                  rsp_fill;

    always_comb begin
      copies[b] = '0;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        logic [Q_IDX_W-1:0] pos;
        pos = Q_IDX_W'(e) - u_dut.g_bank[b].free_ptr_r[Q_IDX_W-1:0];
        issued[e] = PTR_W'(pos) < u_dut.g_bank[b].issue_ptr_r - u_dut.g_bank[b].free_ptr_r;
        waiting[e] = !issued[e] &&
            PTR_W'(pos) < u_dut.g_bank[b].write_ptr_r - u_dut.g_bank[b].free_ptr_r;
        reads[e] = 2'(pipe_r[b].valid && pipe_r[b].id[7:6] == 2'b00 &&
                      pipe_r[b].id[Q_IDX_W-1:0] == Q_IDX_W'(e)) +
            2'(tcm_rsp[b].valid && tcm_rsp[b].id[7:6] == 2'b00 &&
               tcm_rsp[b].id[Q_IDX_W-1:0] == Q_IDX_W'(e));
        copy_waiting[e] = waiting[e] && u_dut.g_bank[b].req_r[e].word[1];
        copy_issued[e] = issued[e] && u_dut.g_bank[b].req_r[e].word[1] &&
            !u_dut.g_bank[b].done_r[e] &&
            (!u_dut.g_bank[b].req_r[e].we || u_dut.g_bank[b].drop_r[e]);
        copies[b] = copies[b] + 4'(copy_waiting[e]) + 4'(copy_issued[e]);
      end
      for (int unsigned h = 0; h < HOLD; h++) begin
        logic [H_IDX_W-1:0] age;
        age = H_IDX_W'(h) - u_dut.g_bank[b].u_hold.head_r;
        held[h] = H_CNT_W'(age) < u_dut.g_bank[b].u_hold.count_r;
        fills[h] = 2'(pipe_r[b].valid && pipe_r[b].id[7:6] == 2'b10 &&
                      pipe_r[b].id[H_IDX_W-1:0] == H_IDX_W'(h)) +
            2'(tcm_rsp[b].valid && tcm_rsp[b].id[7:6] == 2'b10 &&
               tcm_rsp[b].id[H_IDX_W-1:0] == H_IDX_W'(h));
        copy_held[h] = held[h] && u_dut.g_bank[b].u_hold.hold_r[h].word[1];
        copies[b] = copies[b] + 4'(copy_held[h]);
      end
      for (int unsigned s = 0; s < TCM_RSP_LAT; s++) begin
        copy_written[s] = u_dut.g_bank[b].u_hold.commit_valid_r[s] &&
            u_dut.g_bank[b].u_hold.commit_meta_r[s].addr[0];
        copies[b] = copies[b] + 4'(copy_written[s]);
      end
      pipe_fill = pipe_r[b].valid && pipe_r[b].id[7:6] == 2'b10;
      rsp_fill  = tcm_rsp[b].valid && tcm_rsp[b].id[7:6] == 2'b10;
    end

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      logic      load;
      bank_req_t req;

      assign req  = u_dut.g_bank[b].req_r[e];
      assign load = !req.we;

      // queue entries: a waiting entry has no outcome yet, an issued load is answered, dropped or
      // has its read in the bank pipe
      `FV_HELPER(wait_clean_h, !waiting[e] || (!u_dut.g_bank[b].done_r[e] &&
                 !u_dut.g_bank[b].drop_r[e] && !u_dut.g_bank[b].dead_r[e]))
      `FV_HELPER(issued_load_h, !(issued[e] && load && !u_dut.g_bank[b].done_r[e] &&
                 !u_dut.g_bank[b].drop_r[e]) || reads[e] == 2'd1)
      `FV_HELPER(read_live_h, reads[e] == 2'd0 || (issued[e] && load &&
                 !u_dut.g_bank[b].done_r[e] && !u_dut.g_bank[b].drop_r[e]))
      `FV_HELPER(entry_marker_h, !(waiting[e] || issued[e]) || req.word[1] == req.meta.addr[0])

      // the tracked request in the queue
      `FV_HELPER(copy_waiting_h, !copy_waiting[e] || (pending_r && !granted_r &&
                 track_we_r == req.we && req.meta.iq == IQ_IDX_W'(track_iq_r) &&
                 (req.we || dropped_r == u_dut.g_bank[b].skip_r[e])))
      `FV_HELPER(copy_issued_h, !copy_issued[e] || (track_we_r == req.we && (req.we ?
                 (u_dut.g_bank[b].drop_r[e] && pending_r && !granted_r) :
                 (u_dut.g_bank[b].drop_r[e] ? (pending_r && dropped_r && !granted_r) :
                  (granted_r && !pending_r && !answered_r &&
                   dead_r == u_dut.g_bank[b].dead_r[e])))))
    end

    // A store word whose read is granted in a flush cycle is issued with neither outcome, so its
    // entry never retires. The invariants above let such an entry sit; RETIRE checks for it.
    for (genvar e = 0; e < DEPTH; e++) begin : g_retire
      always_ff @(posedge i_clk) begin
        if (started && RETIRE && issued[e] && u_dut.g_bank[b].req_r[e].we) begin
          entry_retires_a : assert (u_dut.g_bank[b].done_r[e] || u_dut.g_bank[b].drop_r[e]);
        end
      end
    end

    for (genvar h = 0; h < HOLD; h++) begin : g_held
      // a word in the failed-read state exists only with read errors
      `FV_HELPER(held_state_h, ERRORS || !held[h] || u_dut.g_bank[b].u_hold.state_r[h] != ST_BAD)
      // a held word waiting for its read has exactly one read in the bank pipe
      `FV_HELPER(held_read_h, !(held[h] && u_dut.g_bank[b].u_hold.state_r[h] == ST_READ) ||
                 fills[h] == 2'd1)
      `FV_HELPER(held_span_h, !held[h] || SEQ_W'(u_dut.g_bank[b].u_hold.hold_r[h].span) ==
                 u_dut.g_bank[b].u_hold.hold_r[h].last - u_dut.g_bank[b].u_hold.hold_r[h].first +
                 SEQ_W'(1) && u_dut.g_bank[b].u_hold.hold_r[h].span != '0 &&
                 u_dut.g_bank[b].u_hold.hold_r[h].span <=
                 {1'b0, u_dut.g_bank[b].u_hold.hold_r[h].meta.joined} + 1'b1)
      `FV_HELPER(held_marker_h, !held[h] || u_dut.g_bank[b].u_hold.hold_r[h].word[1] ==
                 u_dut.g_bank[b].u_hold.hold_r[h].meta.addr[0])
      `FV_HELPER(copy_held_h, !copy_held[h] || (track_we_r && !granted_r &&
                 (u_dut.g_bank[b].u_hold.state_r[h] == ST_DEAD ? !pending_r : pending_r)))
    end

    // the bank pipe carries the ids the queue and the hold give
    `FV_HELPER(pipe_id_h, !pipe_r[b].valid || (pipe_r[b].id[7:6] != 2'b01 &&
               pipe_r[b].id[5:0] < (pipe_r[b].id[7] ? 6'(HOLD) : 6'(DEPTH))))
    `FV_HELPER(rsp_id_h, !tcm_rsp[b].valid || (tcm_rsp[b].id[7:6] != 2'b01 &&
               tcm_rsp[b].id[5:0] < (tcm_rsp[b].id[7] ? 6'(HOLD) : 6'(DEPTH))))

    // a read in the bank pipe fills a held word waiting for it, or is left from before a flush
    // while the hold is empty
    `FV_HELPER(pipe_fill_h, !pipe_fill || (held[pipe_r[b].id[H_IDX_W-1:0]] &&
               u_dut.g_bank[b].u_hold.state_r[pipe_r[b].id[H_IDX_W-1:0]] == ST_READ) ||
               (u_dut.g_bank[b].u_hold.count_r == '0 && !u_dut.g_bank[b].head_valid_r))
    `FV_HELPER(rsp_fill_h, !rsp_fill || (held[tcm_rsp[b].id[H_IDX_W-1:0]] &&
               u_dut.g_bank[b].u_hold.state_r[tcm_rsp[b].id[H_IDX_W-1:0]] == ST_READ) ||
               u_dut.g_bank[b].u_hold.count_r == '0)
    `FV_HELPER(write_pipe_h, !u_dut.g_bank[b].u_hold.commit_valid_r[0] ||
               (pipe_r[b].valid && pipe_r[b].id[7:6] == 2'b11))

    for (genvar s = 0; s < TCM_RSP_LAT; s++) begin : g_written
      `FV_HELPER(copy_written_h, !copy_written[s] || (track_we_r && granted_r && !pending_r &&
                 !answered_r && !dead_r))
    end

    `FV_HELPER(copy_bank_h, copies[b] == '0 || (tracked_r && track_bank_r == BANK_W'(b)))
  end

  // one copy at most
  logic [3:0] copies_total;

  always_comb begin
    copies_total = '0;
    for (int unsigned b = 0; b < BANKS; b++) copies_total = copies_total + copies[b];
  end

  `FV_HELPER(copy_one_h, copies_total <= 4'd1)

  // no loss: a request waiting for its grant or its answer is held in exactly one place
  always_ff @(posedge i_clk) begin
    if (started && pending_r) kept_pending_a : assert (copies_total == 4'd1);
    if (started && granted_r && !answered_r && !dead_r) begin
      kept_granted_a : assert (copies_total == 4'd1);
    end
  end

  `FV_HELPER(track_flags_h, (!pending_r || (tracked_r && !granted_r)) &&
             (!granted_r || tracked_r) && (!answered_r || granted_r) && (!dead_r || granted_r) &&
             (!dropped_r || (tracked_r && !track_we_r && !granted_r)))

  // Ordered runs without faults: the store words in the queues and holds are exactly the words
  // numbered from the next write to the next push, each once, and a word's element number keeps
  // its distance from the next expected element.
  localparam int unsigned SLOTS = BANKS * (DEPTH + HOLD);

  logic [SLOTS-1:0]            word_valid;
  logic [SLOTS-1:0][SEQ_W-1:0] word_seq;
  logic [SLOTS-1:0]            word_ok;
  logic [SLOTS-1:0]            word_ord;
  logic [SEQ_W-1:0]            word_count;
  logic [SEQ_W-1:0]            outstanding;
  logic [ELEM_W-1:0]           elem_offset;
  logic                        order_quiet;

  assign outstanding = u_dut.push_seq_r - u_dut.next_write_r;
  assign elem_offset = expect_r - u_dut.next_write_r[ELEM_W-1:0];
  assign order_quiet = ordered_r && !MERGE && !ABORT && !ERRORS;

  for (genvar b = 0; b < BANKS; b++) begin : g_words
    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      localparam int unsigned I = b * (DEPTH + HOLD) + e;
      bank_req_t req;

      assign req           = u_dut.g_bank[b].req_r[e];
      assign word_valid[I] = g_help[b].waiting[e] && req.we;
      assign word_seq[I]   = u_dut.g_bank[b].seq_r[e];
      assign word_ord[I]   = u_dut.g_bank[b].ord_r[e] == ordered_r &&
          req.wdata[ELEM_W] == ordered_r && req.wstrb[3:0] == 4'hf;
      assign word_ok[I]    = req.wdata[ELEM_W] && u_dut.g_bank[b].ord_r[e] &&
          req.wstrb[3:0] == 4'hf &&
          req.wdata[ELEM_W-1:0] - u_dut.g_bank[b].seq_r[e][ELEM_W-1:0] == elem_offset;
    end
    for (genvar h = 0; h < HOLD; h++) begin : g_held
      localparam int unsigned I = b * (DEPTH + HOLD) + DEPTH + h;
      logic [1:0] state;

      assign state         = u_dut.g_bank[b].u_hold.state_r[h];
      assign word_valid[I] = g_help[b].held[h];
      assign word_seq[I]   = u_dut.g_bank[b].u_hold.hold_r[h].first;
      assign word_ord[I]   = u_dut.g_bank[b].u_hold.hold_r[h].ord == ordered_r &&
          u_dut.g_bank[b].u_hold.hold_r[h].data[ELEM_W] == ordered_r &&
          u_dut.g_bank[b].u_hold.hold_r[h].strb[3:0] == 4'hf;
      assign word_ok[I]    = u_dut.g_bank[b].u_hold.hold_r[h].data[ELEM_W] &&
          u_dut.g_bank[b].u_hold.hold_r[h].ord && state != ST_DEAD &&
          u_dut.g_bank[b].u_hold.hold_r[h].strb[3:0] == 4'hf &&
          u_dut.g_bank[b].u_hold.hold_r[h].span == 1 &&
          u_dut.g_bank[b].u_hold.hold_r[h].first == u_dut.g_bank[b].u_hold.hold_r[h].last &&
          u_dut.g_bank[b].u_hold.hold_r[h].data[ELEM_W-1:0] -
          u_dut.g_bank[b].u_hold.hold_r[h].first[ELEM_W-1:0] == elem_offset;
    end
  end

  always_comb begin
    word_count = '0;
    for (int unsigned i = 0; i < SLOTS; i++) word_count = word_count + SEQ_W'(word_valid[i]);
  end

  // without MERGE the store words of a bank, held and waiting, alternate between two words, the
  // last one the harness saw
  for (genvar b = 0; b < BANKS; b++) begin : g_alternate
    logic alternate;

    always_comb begin
      logic seen;
      logic last;
      alternate = 1'b1;
      seen      = 1'b0;
      last      = 1'b0;
      for (int unsigned a = 0; a < HOLD; a++) begin
        logic [H_IDX_W-1:0] h;
        h = u_dut.g_bank[b].u_hold.head_r + H_IDX_W'(a);
        if (H_CNT_W'(a) < u_dut.g_bank[b].u_hold.count_r) begin
          if (seen && u_dut.g_bank[b].u_hold.hold_r[h].word[0] == last) alternate = 1'b0;
          seen = 1'b1;
          last = u_dut.g_bank[b].u_hold.hold_r[h].word[0];
        end
      end
      for (int unsigned a = 0; a < DEPTH; a++) begin
        logic [Q_IDX_W-1:0] e;
        e = u_dut.g_bank[b].issue_ptr_r[Q_IDX_W-1:0] + Q_IDX_W'(a);
        if (PTR_W'(a) < u_dut.g_bank[b].write_ptr_r - u_dut.g_bank[b].issue_ptr_r &&
            u_dut.g_bank[b].req_r[e].we) begin
          if (seen && u_dut.g_bank[b].req_r[e].word[0] == last) alternate = 1'b0;
          seen = 1'b1;
          last = u_dut.g_bank[b].req_r[e].word[0];
        end
      end
      if (seen && last != last_word_r[b]) alternate = 1'b0;
    end

    `FV_HELPER(alternate_h, MERGE || ABORT || ERRORS || alternate)
  end

  // without aborts and read errors nothing is cut or dropped
  logic no_cut;

  assign no_cut = !u_dut.cut_valid_r && !u_dut.abort_valid_r && u_dut.ded_r == '0 &&
      !u_dut.abort_hold_r && !u_dut.abort_wait_r && !u_dut.abort_cut_r;

  for (genvar b = 0; b < BANKS; b++) begin : g_quiet
    `FV_HELPER(no_head_skip_h, ABORT || ERRORS || !u_dut.g_bank[b].head_valid_r ||
               !u_dut.g_bank[b].head_skip_r)
    `FV_HELPER(no_err_h, ERRORS || (!pipe_r[b].err && !tcm_rsp[b].err))
    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      `FV_HELPER(no_skip_h, ABORT || ERRORS || !(g_help[b].waiting[e] || g_help[b].issued[e]) ||
                 (!u_dut.g_bank[b].skip_r[e] && !u_dut.g_bank[b].drop_r[e]))
    end
    for (genvar h = 0; h < HOLD; h++) begin : g_held
      `FV_HELPER(no_dead_h, ABORT || ERRORS || !g_help[b].held[h] ||
                 u_dut.g_bank[b].u_hold.state_r[h] != ST_DEAD)
    end
  end

  `FV_HELPER(no_cut_h, ABORT || ERRORS || no_cut)

  // one abort at a time: its freeze, then its cut, and a lost word only while it lasts
  `FV_HELPER(abort_stage_h, 3'(u_dut.abort_hold_r) + 3'(u_dut.abort_wait_r) +
             3'(u_dut.abort_cut_r) + 3'(u_dut.abort_valid_r) <= 3'd1 &&
             (!u_dut.lost_r || u_dut.store_stall || u_dut.abort_valid_r))

  // in ordered runs each bank holds and queues its store words in sequence order
  for (genvar b = 0; b < BANKS; b++) begin : g_fifo
    logic fifo;

    always_comb begin
      logic             seen;
      logic [SEQ_W-1:0] last;
      fifo = 1'b1;
      seen = 1'b0;
      last = '0;
      for (int unsigned a = 0; a < HOLD; a++) begin
        logic [H_IDX_W-1:0] h;
        logic [  SEQ_W-1:0] distance;
        h = u_dut.g_bank[b].u_hold.head_r + H_IDX_W'(a);
        distance = u_dut.push_seq_r - u_dut.g_bank[b].u_hold.hold_r[h].first;
        if (H_CNT_W'(a) < u_dut.g_bank[b].u_hold.count_r) begin
          if (seen && distance >= last) fifo = 1'b0;
          seen = 1'b1;
          last = distance;
        end
      end
      for (int unsigned a = 0; a < DEPTH; a++) begin
        logic [Q_IDX_W-1:0] e;
        logic [  SEQ_W-1:0] distance;
        e = u_dut.g_bank[b].issue_ptr_r[Q_IDX_W-1:0] + Q_IDX_W'(a);
        distance = u_dut.push_seq_r - u_dut.g_bank[b].seq_r[e];
        if (PTR_W'(a) < u_dut.g_bank[b].write_ptr_r - u_dut.g_bank[b].issue_ptr_r &&
            u_dut.g_bank[b].req_r[e].we) begin
          if (seen && distance >= last) fifo = 1'b0;
          seen = 1'b1;
          last = distance;
        end
      end
    end

    `FV_HELPER(fifo_h, !order_quiet || fifo)
  end

  // In every run the store words of a bank, held and then queued, keep sequence order, counted
  // back from the number after the last one a push can give. Words pushed under a failure cut
  // share numbers and are ordered only against the words before them. The order holds on the
  // condition that every number in use lies in the window of the sequence: the unbounded tasks
  // assume sequence_window_a and the bounded tasks check it.
  localparam logic [SEQ_W-1:0] SEQ_HALF = SEQ_W'(1) << (SEQ_W - 1);

  logic [SEQ_W-1:0] seq_top;
  logic             in_window;
  logic [BANKS-1:0] bank_window;
  logic             in_window_all;

  assign seq_top = u_dut.push_seq_r + SEQ_W'(PUSH_N);

  for (genvar b = 0; b < BANKS; b++) begin : g_sequence
    logic in_window;
    logic in_order;

    always_comb begin
      logic             seen;
      logic [SEQ_W-1:0] last;
      logic             word;
      in_window = 1'b1;
      in_order  = 1'b1;
      seen      = 1'b0;
      last      = '0;
      word      = 1'b0;
      for (int unsigned a = 0; a < HOLD; a++) begin
        logic [H_IDX_W-1:0] h;
        logic [  SEQ_W-1:0] first;
        logic [  SEQ_W-1:0] final_seq;
        logic               address;
        h         = u_dut.g_bank[b].u_hold.head_r + H_IDX_W'(a);
        first     = seq_top - u_dut.g_bank[b].u_hold.hold_r[h].first;
        final_seq = seq_top - u_dut.g_bank[b].u_hold.hold_r[h].last;
        address   = u_dut.g_bank[b].u_hold.hold_r[h].word[0];
        if (H_CNT_W'(a) < u_dut.g_bank[b].u_hold.count_r) begin
          if (first == '0 || first >= SEQ_HALF || final_seq == '0 || final_seq > first) begin
            in_window = 1'b0;
          end
          if (seen && !(first < last || first <= SEQ_W'(PUSH_N))) in_order = 1'b0;
          if (final_seq <= SEQ_W'(PUSH_N) && !u_dut.cut_valid_r) in_order = 1'b0;
          if (!MERGE && final_seq != first) in_order = 1'b0;
          if (!MERGE && seen && address == word && first == last - 1'b1 &&
              first > SEQ_W'(PUSH_N)) begin
            in_order = 1'b0;
          end
          seen     = 1'b1;
          last     = final_seq;
          word     = address;
        end
      end
      for (int unsigned a = 0; a < DEPTH; a++) begin
        logic [Q_IDX_W-1:0] e;
        logic [  SEQ_W-1:0] first;
        e     = u_dut.g_bank[b].issue_ptr_r[Q_IDX_W-1:0] + Q_IDX_W'(a);
        first = seq_top - u_dut.g_bank[b].seq_r[e];
        if (PTR_W'(a) < u_dut.g_bank[b].write_ptr_r - u_dut.g_bank[b].issue_ptr_r &&
            u_dut.g_bank[b].req_r[e].we) begin
          if (first == '0 || first >= SEQ_HALF) in_window = 1'b0;
          if (seen && !(first < last || first <= SEQ_W'(PUSH_N))) in_order = 1'b0;
          if (first <= SEQ_W'(PUSH_N) && !u_dut.cut_valid_r) in_order = 1'b0;
          if (!MERGE && seen && u_dut.g_bank[b].req_r[e].word[0] == word &&
              first == last - 1'b1 && first > SEQ_W'(PUSH_N)) begin
            in_order = 1'b0;
          end
          seen     = 1'b1;
          last     = first;
          word     = u_dut.g_bank[b].req_r[e].word[0];
        end
      end
      // without MERGE the last store word numbered is the last one the harness saw
      if (!MERGE && seen && !u_dut.cut_valid_r && last == SEQ_W'(PUSH_N + 1) &&
          word != last_word_r[b]) begin
        in_order = 1'b0;
      end
    end

    assign bank_window[b] = in_window;

    `FV_HELPER(sequence_order_h, in_order)
  end

  always_comb begin
    in_window_all = seq_top - u_dut.resolved_r >= SEQ_W'(PUSH_N) &&
        seq_top - u_dut.resolved_r < SEQ_HALF &&
        u_dut.push_seq_r - u_dut.push_snap_r <= SEQ_W'(PUSH_N) &&
        u_dut.push_snap_r - u_dut.resolved_r <= u_dut.push_seq_r - u_dut.resolved_r;
    if (u_dut.cut_valid_r && (seq_top - u_dut.cut_seq_r < SEQ_W'(PUSH_N) ||
        seq_top - u_dut.cut_seq_r >= SEQ_HALF)) begin
      in_window_all = 1'b0;
    end
    if (u_dut.abort_valid_r && (seq_top - u_dut.abort_seq_r < SEQ_W'(PUSH_N) ||
        seq_top - u_dut.abort_seq_r >= SEQ_HALF)) begin
      in_window_all = 1'b0;
    end
    in_window = in_window_all && &bank_window;
  end

  always_ff @(posedge i_clk) begin
    if (started && HELPERS && i_rst_n) sequence_window_a : assert (in_window);
  end

  `FV_HELPER(order_count_h, !order_quiet || (word_count == outstanding &&
             push_seq_r - u_dut.push_seq_r[ELEM_W-1:0] == elem_offset))

  for (genvar i = 0; i < SLOTS; i++) begin : g_word
    `FV_HELPER(word_ord_h, !word_valid[i] || word_ord[i])
    `FV_HELPER(order_word_h, !(order_quiet && word_valid[i]) || (word_ok[i] &&
               u_dut.push_seq_r - word_seq[i] - SEQ_W'(1) < outstanding))
    for (genvar j = 0; j < i; j++) begin : g_pair
      `FV_HELPER(order_distinct_h, !(order_quiet && word_valid[i] && word_valid[j]) ||
                 word_seq[i] != word_seq[j])
    end
  end

`undef FV_HELPER

module aly_bank_queue
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter  int unsigned BANKS       = TCM_BANKS,
    parameter  int unsigned DEPTH       = BQ_DEPTH,
    parameter  int unsigned PUSH_N      = AGU_SLOTS,
    parameter  int unsigned CHAIN       = AGU_SLOTS,
    parameter  int unsigned SLOT_PERIOD = TCM_BANKS,
    localparam int unsigned IDX_W       = $clog2(DEPTH),
    localparam int unsigned PTR_W       = IDX_W + 1,
    localparam int unsigned SEQ_W       = $clog2(BANKS * DEPTH) + 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_drop,
    input  logic       [IQ_IDX_W-1:0]            i_drop_iq,
    input  bank_push_t [  PUSH_N-1:0]            i_push,
    input  logic       [  PUSH_N-1:0]            i_push_ordered,
    input  logic                                 i_push_go,
    output logic       [   BANKS-1:0][PTR_W-1:0] o_free,
    output tcm_req_t   [   BANKS-1:0]            o_tcm_req,
    input  logic       [   BANKS-1:0]            i_tcm_ready,
    // the entry tells a write from a read, and corrections are counted above
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcm_rsp_t   [   BANKS-1:0]            i_tcm_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output load_rsp_t  [   BANKS-1:0]            o_load_rsp,
    output store_rsp_t [   BANKS-1:0]            o_store_rsp
);

  // registered bank heads
  logic [ BANKS-1:0]                  head_valid_r;
  logic [ BANKS-1:0]                  head_skip_r;
  logic [ BANKS-1:0]                  head_ord_r;
  logic [ BANKS-1:0][      SEQ_W-1:0] head_seq_r;
  logic [ BANKS-1:0][      CHAIN-1:0] head_off_r;
  logic [ BANKS-1:0]                  head_we_r;
  logic [ BANKS-1:0][TCM_WORD_AW-1:0] head_addr_r;
  logic [ BANKS-1:0][           63:0] head_wdata_r;
  logic [ BANKS-1:0][            7:0] head_wstrb_r;
  logic [ BANKS-1:0][      PTR_W-1:0] issue_ptr_r;

  // ordered stores, one sequence over every bank
  logic [ SEQ_W-1:0]                  next_seq_r;
  logic [ SEQ_W-1:0]                  next_seq_nxt;
  logic [ SEQ_W-1:0]                  push_seq_r;
  logic [ SEQ_W-1:0]                  ord_push_count;
  logic [PUSH_N-1:0][      SEQ_W-1:0] push_seq;
  logic [ BANKS-1:0]                  order_ok;
  logic [ BANKS-1:0]                  gnt;
  logic [ SEQ_W-1:0]                  ord_gnt_count;
  logic                               commit;

  assign commit = i_push_go && !i_flush;

  always_comb begin
    ord_push_count = '0;
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      push_seq[k] = push_seq_r + ord_push_count;
      if (i_push[k].valid && i_push_ordered[k]) ord_push_count = ord_push_count + SEQ_W'(1'b1);
    end
  end

  // an ordered head goes when every earlier element is granted before it or beside it, and the
  // offsets are registered, so only the ready of the earlier banks is late here
  always_comb begin
    logic reach;
    logic ready_at;
    reach    = 1'b1;
    order_ok = ~head_ord_r;
    for (int unsigned d = 0; d < CHAIN; d++) begin
      ready_at = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (head_off_r[b][d] && reach) order_ok[b] = 1'b1;
        if (head_off_r[b][d] && i_tcm_ready[b]) ready_at = 1'b1;
      end
      reach = reach && ready_at;
    end
  end

  always_comb begin
    ord_gnt_count = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      o_tcm_req[b].valid = head_valid_r[b] && !head_skip_r[b] && order_ok[b];
      o_tcm_req[b].we    = head_we_r[b];
      o_tcm_req[b].addr  = head_addr_r[b];
      o_tcm_req[b].wdata = head_wdata_r[b];
      o_tcm_req[b].wstrb = head_wstrb_r[b];
      o_tcm_req[b].id    = 8'(issue_ptr_r[b][IDX_W-1:0]);
      gnt[b]             = o_tcm_req[b].valid && i_tcm_ready[b];
      if (gnt[b] && head_ord_r[b]) ord_gnt_count = ord_gnt_count + SEQ_W'(1'b1);
    end
  end

  assign next_seq_nxt = next_seq_r + ord_gnt_count;

  // the granted run as one-hot length, so the next offsets take no adder after the grants
  logic [CHAIN:0] run_length;

  always_comb begin
    logic [CHAIN-1:0] granted_at;
    granted_at = '0;
    for (int unsigned d = 0; d < CHAIN; d++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (head_off_r[b][d] && gnt[b]) granted_at[d] = 1'b1;
      end
    end
    run_length[0] = !granted_at[0];
    for (int unsigned n = 1; n <= CHAIN; n++) begin
      run_length[n] = granted_at[n-1] && (n == CHAIN || !granted_at[n%CHAIN]);
    end
  end

  function automatic logic [2*CHAIN-1:0] nearness(logic [SEQ_W-1:0] distance);
    logic [2*CHAIN-1:0] near;
    for (int unsigned j = 0; j < 2 * CHAIN; j++) near[j] = distance == SEQ_W'(j);
    return near;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r <= '0;
      push_seq_r <= '0;
    end else begin
      next_seq_r <= next_seq_nxt;
      if (i_flush) begin
        push_seq_r <= next_seq_nxt;
      end else if (commit) begin
        push_seq_r <= push_seq_r + ord_push_count;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bank_req_t [      DEPTH-1:0]            req_r;
    logic      [      DEPTH-1:0]            ord_r;
    logic      [      DEPTH-1:0][SEQ_W-1:0] seq_r;
    logic      [      DEPTH-1:0]            skip_r;
    logic      [      DEPTH-1:0]            drop_r;
    logic      [      DEPTH-1:0]            done_r;
    logic      [      DEPTH-1:0]            dead_r;
    logic      [      PTR_W-1:0]            free_ptr_r;
    logic      [      PTR_W-1:0]            write_ptr_r;
    logic      [      PTR_W-1:0]            free_r;

    logic      [     PUSH_N-1:0]            cand;
    logic      [     PUSH_N-1:0][PTR_W-1:0] rank;
    logic      [      PTR_W-1:0]            push_count;
    logic                                   first_any;
    logic                                   first_we;
    logic      [TCM_WORD_AW-1:0]            first_word;
    logic      [           63:0]            first_wdata;
    logic      [            7:0]            first_wstrb;
    logic                                   first_ord;
    logic      [      SEQ_W-1:0]            first_seq;
    logic      [      DEPTH-1:0]            mark;
    logic      [      PTR_W-1:0]            waiting;
    logic                                   skip;
    logic                                   advance;
    logic      [      IDX_W-1:0]            issue_idx;
    logic      [      IDX_W-1:0]            next_idx;
    logic      [      IDX_W-1:0]            free_idx;
    logic      [      IDX_W-1:0]            rsp_idx;
    logic      [      IDX_W-1:0]            rsp_age;
    logic                                   emit;
    logic                                   retire;
    logic      [      PTR_W-1:0]            issue_ptr_nxt;
    logic      [      PTR_W-1:0]            write_ptr_nxt;
    logic      [      PTR_W-1:0]            free_ptr_nxt;

    assign o_free[b] = free_r;
    assign issue_idx = issue_ptr_r[b][IDX_W-1:0];
    assign next_idx = issue_idx + IDX_W'(1'b1);
    assign free_idx = free_ptr_r[IDX_W-1:0];
    assign rsp_idx = i_tcm_rsp[b].id[IDX_W-1:0];
    assign rsp_age = rsp_idx - free_idx;
    assign waiting = write_ptr_r - issue_ptr_r[b];
    assign skip = head_valid_r[b] && head_skip_r[b];
    assign advance = gnt[b] || skip;

    // a dropped read leaves through the response port once it is the oldest entry, in a cycle
    // the bank leaves free
    assign emit       = free_ptr_r != issue_ptr_r[b] && drop_r[free_idx] && !done_r[free_idx] &&
        !i_tcm_rsp[b].valid && !i_flush;
    assign retire = free_ptr_r != issue_ptr_r[b] && done_r[free_idx];

    // pushes, ranked in slot order
    always_comb begin
      push_count = '0;
      for (int unsigned k = 0; k < PUSH_N; k++) begin
        cand[k]    = i_push[k].valid && i_push[k].bank == TCM_BANK_W'(b);
        rank[k]    = push_count;
        push_count = push_count + PTR_W'(cand[k]);
      end
      first_any = 1'b0;
      first_we    = i_push[0].req.we;
      first_word  = i_push[0].req.word;
      first_wdata = i_push[0].req.wdata;
      first_wstrb = i_push[0].req.wstrb;
      first_ord = i_push_ordered[0];
      first_seq = push_seq[0];
      for (int k = PUSH_N - 1; k >= 0; k--) begin
        if (cand[k]) begin
          first_any = 1'b1;
          first_we    = i_push[k].req.we;
          first_word  = i_push[k].req.word;
          first_wdata = i_push[k].req.wdata;
          first_wstrb = i_push[k].req.wstrb;
          first_ord = i_push_ordered[k];
          first_seq = push_seq[k];
        end
      end
    end

    // an abort drops the waiting reads of its instruction, never the head being granted
    always_comb begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        logic [IDX_W-1:0] age;
        age = IDX_W'(e) - issue_idx;
        mark[e] = i_drop && !i_flush && PTR_W'(age) < waiting && !(gnt[b] && age == '0) &&
            !req_r[e].we && req_r[e].meta.iq == i_drop_iq;
      end
    end

    // entries and their data are written into free slots whether or not the push is taken,
    // so the late push decision only moves the write pointer
    always_ff @(posedge i_clk) begin
      for (int unsigned k = 0; k < PUSH_N; k++) begin
        logic [IDX_W-1:0] slot;
        slot = IDX_W'(write_ptr_r + rank[k]);
        if (cand[k] && rank[k] < free_r) begin
          req_r[slot] <= i_push[k].req;
          ord_r[slot] <= i_push_ordered[k];
          seq_r[slot] <= push_seq[k];
        end
      end
    end

    always_comb begin
      issue_ptr_nxt = issue_ptr_r[b] + PTR_W'(advance);
      write_ptr_nxt = write_ptr_r + (commit ? push_count : '0);
      if (i_flush) begin
        issue_ptr_nxt = issue_ptr_r[b] + PTR_W'(gnt[b]);
        write_ptr_nxt = issue_ptr_nxt;
      end
      free_ptr_nxt = free_ptr_r + PTR_W'(retire);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        free_ptr_r     <= '0;
        issue_ptr_r[b] <= '0;
        write_ptr_r    <= '0;
        free_r         <= PTR_W'(DEPTH);
        skip_r         <= '0;
        drop_r         <= '0;
        done_r         <= '0;
        dead_r         <= '0;
      end else begin
        free_ptr_r     <= free_ptr_nxt;
        issue_ptr_r[b] <= issue_ptr_nxt;
        write_ptr_r    <= write_ptr_nxt;
        free_r         <= PTR_W'(DEPTH) - (write_ptr_nxt - free_ptr_nxt);
        if (!i_flush) begin
          for (int unsigned k = 0; k < PUSH_N; k++) begin
            logic [IDX_W-1:0] slot;
            slot = IDX_W'(write_ptr_r + rank[k]);
            if (cand[k] && rank[k] < free_r) begin
              skip_r[slot] <= 1'b0;
              drop_r[slot] <= 1'b0;
              done_r[slot] <= 1'b0;
              dead_r[slot] <= 1'b0;
            end
          end
        end
        for (int unsigned e = 0; e < DEPTH; e++) begin
          if (mark[e]) skip_r[e] <= 1'b1;
        end
        if (skip && !i_flush) drop_r[issue_idx] <= 1'b1;
        if (emit) done_r[free_idx] <= 1'b1;
        if (i_tcm_rsp[b].valid) done_r[rsp_idx] <= 1'b1;
        if (retire) begin
          done_r[free_idx] <= 1'b0;
          drop_r[free_idx] <= 1'b0;
        end
        if (i_flush) begin
          // granted requests finish with their responses dropped, dropped reads need no report
          dead_r <= '1;
          for (int unsigned e = 0; e < DEPTH; e++) begin
            if (drop_r[e] && !done_r[e]) done_r[e] <= 1'b1;
          end
        end
      end
    end

    // next head
    logic                   head_valid_nxt;
    logic                   head_skip_nxt;
    logic                   head_ord_nxt;
    logic [      SEQ_W-1:0] head_seq_nxt;
    logic                   head_we_nxt;
    logic [TCM_WORD_AW-1:0] head_addr_nxt;
    logic [           63:0] head_wdata_nxt;
    logic [            7:0] head_wstrb_nxt;
    logic                   head_keep;
    logic [    2*CHAIN-1:0] head_near_nxt;

    always_comb begin
      head_keep      = head_valid_r[b] && !advance;
      head_valid_nxt = head_keep;
      head_skip_nxt  = head_skip_r[b] || mark[issue_idx];
      head_ord_nxt   = head_ord_r[b];
      head_seq_nxt   = head_seq_r[b];
      head_near_nxt  = nearness(head_seq_r[b] - next_seq_r);
      head_we_nxt    = first_we;
      head_addr_nxt  = first_word;
      head_wdata_nxt = first_wdata;
      head_wstrb_nxt = first_wstrb;
      if (advance && waiting > PTR_W'(1)) begin
        head_valid_nxt = 1'b1;
        head_skip_nxt  = skip_r[next_idx] || mark[next_idx];
        head_ord_nxt   = ord_r[next_idx];
        head_seq_nxt   = seq_r[next_idx];
        head_near_nxt  = nearness(seq_r[next_idx] - next_seq_r);
        head_we_nxt    = req_r[next_idx].we;
        head_addr_nxt  = req_r[next_idx].word;
        head_wdata_nxt = req_r[next_idx].wdata;
        head_wstrb_nxt = req_r[next_idx].wstrb;
      end else if (!head_keep) begin
        head_valid_nxt = commit && first_any;
        head_skip_nxt  = 1'b0;
        head_ord_nxt   = first_ord;
        head_seq_nxt   = first_seq;
        head_near_nxt  = nearness(first_seq - next_seq_r);
      end
      if (i_flush) head_valid_nxt = 1'b0;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_valid_r[b] <= 1'b0;
        head_skip_r[b]  <= 1'b0;
        head_ord_r[b]   <= 1'b0;
        head_seq_r[b]   <= '0;
        head_off_r[b]   <= '0;
      end else begin
        head_valid_r[b] <= head_valid_nxt;
        head_skip_r[b]  <= head_skip_nxt;
        head_ord_r[b]   <= head_ord_nxt && head_valid_nxt;
        head_seq_r[b]   <= head_seq_nxt;
        for (int unsigned d = 0; d < CHAIN; d++) begin
          logic near;
          near = 1'b0;
          for (int unsigned n = 0; n <= CHAIN; n++) begin
            if (run_length[n] && head_near_nxt[d+n]) near = 1'b1;
          end
          head_off_r[b][d] <= head_valid_nxt && !head_skip_nxt && head_ord_nxt && near;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!head_keep) begin
        head_we_r[b]    <= head_we_nxt;
        head_addr_r[b]  <= head_addr_nxt;
        head_wdata_r[b] <= head_wdata_nxt;
        head_wstrb_r[b] <= head_wstrb_nxt;
      end
    end

    // responses carry the entry index
    always_comb begin
      logic live;
      live                 = i_tcm_rsp[b].valid && !dead_r[rsp_idx];
      o_load_rsp[b]        = '0;
      o_store_rsp[b]       = '0;
      o_load_rsp[b].valid  = live && !req_r[rsp_idx].we;
      o_load_rsp[b].err    = i_tcm_rsp[b].err;
      o_load_rsp[b].data   = i_tcm_rsp[b].rdata;
      o_load_rsp[b].meta   = req_r[rsp_idx].meta;
      o_store_rsp[b].valid = live && req_r[rsp_idx].we;
      o_store_rsp[b].err   = i_tcm_rsp[b].err;
      o_store_rsp[b].meta  = req_r[rsp_idx].meta;
      if (emit) begin
        o_load_rsp[b].valid   = 1'b1;
        o_load_rsp[b].err     = 1'b1;
        o_load_rsp[b].dropped = 1'b1;
        o_load_rsp[b].meta    = req_r[free_idx].meta;
      end
    end

    // grant bound: an entry may wait behind the entries ahead of it in its bank, each taking
    // one cycle of the bank or two for a partial write, and behind one write-back still due,
    // and it loses at most one cycle in every SLOT_PERIOD to the subordinate port. The bound
    // is checked while the bank has kept that rule since reset, which a testbench with random
    // stalls does not.
    logic [DEPTH-1:0]            free_to_go;
    logic [DEPTH-1:0][PTR_W+1:0] work;
    logic [DEPTH-1:0]            armed_r;
    logic [DEPTH-1:0][PTR_W+1:0] left_r;
    logic [DEPTH-1:0][      7:0] phase_r;
    logic                        wb_due;
    logic [      1:0]            partial_gnt_r;
    logic                        stalled_r;
    logic                        slot_stall;
    logic                        late_stall;
    logic                        rule_kept;
    logic [      7:0]            since_stall_r;
    logic                        rule_kept_r;

    assign wb_due = |partial_gnt_r;
    // a write-back pushed out by the slot stalls the cycle after the slot, and counts as that slot
    assign slot_stall = !i_tcm_ready[b] && !partial_gnt_r[0];
    assign late_stall = partial_gnt_r[1] && stalled_r;
    assign rule_kept  = rule_kept_r &&
        !(slot_stall && since_stall_r < 8'(SLOT_PERIOD) + 8'(late_stall));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        partial_gnt_r <= '0;
        stalled_r     <= 1'b0;
        since_stall_r <= 8'(SLOT_PERIOD);
        rule_kept_r   <= 1'b1;
      end else begin
        partial_gnt_r <= {partial_gnt_r[0], gnt[b] && head_we_r[b] && !(&head_wstrb_r[b])};
        stalled_r     <= !i_tcm_ready[b];
        rule_kept_r   <= rule_kept;
        if (slot_stall) begin
          since_stall_r <= late_stall ? 8'd2 : 8'd1;
        end else if (since_stall_r != '1) begin
          since_stall_r <= since_stall_r + 1'b1;
        end
      end
    end

    always_comb begin
      logic [PTR_W+1:0] sum;
      logic [SEQ_W-1:0] last_seq;
      logic [PTR_W-1:0] ord_count;
      sum        = (PTR_W + 2)'(wb_due) + 1'b1;
      last_seq   = '0;
      ord_count  = '0;
      free_to_go = '0;
      work       = '0;
      for (int unsigned a = 0; a < DEPTH; a++) begin
        logic [IDX_W-1:0] e;
        e = issue_idx + IDX_W'(a);
        if (ord_r[e]) begin
          last_seq  = seq_r[e];
          ord_count = ord_count + 1'b1;
        end
        free_to_go[e] = PTR_W'(a) < waiting && !skip_r[e] &&
            (ord_count == '0 || last_seq - next_seq_r + 1'b1 == SEQ_W'(ord_count));
        work[e] = sum;
        sum = sum + ((!skip_r[e] && req_r[e].we && !(&req_r[e].wstrb)) ? (PTR_W + 2)'(2) :
            (PTR_W + 2)'(1));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        armed_r <= '0;
      end else begin
        for (int unsigned e = 0; e < DEPTH; e++) begin
          armed_r[e] <= free_to_go[e] && !(gnt[b] && issue_idx == IDX_W'(e));
        end
      end
    end

    logic [DEPTH-1:0][PTR_W+1:0] left;
    logic [DEPTH-1:0][      7:0] phase;
    logic [DEPTH-1:0]            late;

    always_comb begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        left[e]  = armed_r[e] ? left_r[e] : work[e];
        phase[e] = armed_r[e] ? phase_r[e] : '0;
        if (phase[e] != '0) left[e] = left[e] - 1'b1;
        late[e] = rule_kept && free_to_go[e] && !(gnt[b] && issue_idx == IDX_W'(e)) &&
            left[e] == '0;
      end
    end

    always_ff @(posedge i_clk) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        left_r[e]  <= left[e];
        phase_r[e] <= phase[e] == 8'(SLOT_PERIOD - 1) ? '0 : phase[e] + 1'b1;
      end
    end

    grant_bound_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) late == '0);
    monitor_reset_a :
    assert property (@(posedge i_clk) i_rst_n && !$past(i_rst_n) |->
      !stalled_r && partial_gnt_r == '0 && rule_kept_r);
    free_count_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_r == PTR_W'(DEPTH) - (write_ptr_r - free_ptr_r));
    pointer_order_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_ptr_r[b] - free_ptr_r <= write_ptr_r - free_ptr_r &&
      write_ptr_r - free_ptr_r <= PTR_W'(DEPTH));
    head_matches_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[b] == (waiting != '0) &&
      (!head_valid_r[b] || (head_skip_r[b] == skip_r[issue_idx] &&
       head_ord_r[b] == ord_r[issue_idx] && head_we_r[b] == req_r[issue_idx].we &&
       head_addr_r[b] == req_r[issue_idx].word)));

    // the proof tools take one expression per property, so implications are written out there
`ifndef FORMAL
    push_overflow_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      commit |-> push_count <= free_r);
    rsp_outstanding_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tcm_rsp[b].valid |-> PTR_W'(rsp_age) < issue_ptr_r[b] - free_ptr_r &&
      !done_r[rsp_idx] && !drop_r[rsp_idx]);
    skip_not_granted_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) skip |-> !o_tcm_req[b].valid);
    // an ordered head may withdraw while an earlier element waits, nothing else does
    stable_request_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_tcm_req[b].valid && !i_tcm_ready[b] && !head_ord_r[b] && !i_drop |=> o_tcm_req[b].valid &&
      $stable(
        o_tcm_req[b].addr
    ) && $stable(
        o_tcm_req[b].we
    ));
`else
    rsp_outstanding_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_tcm_rsp[b].valid || (PTR_W'(rsp_age) < issue_ptr_r[b] - free_ptr_r &&
      !done_r[rsp_idx] && !drop_r[rsp_idx]));
    skip_not_granted_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !skip || !o_tcm_req[b].valid);
`endif
  end

  // granted ordered elements are exactly the next ones in sequence
  for (genvar b = 0; b < BANKS; b++) begin : g_order
`ifndef FORMAL
    ordered_grant_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gnt[b] && head_ord_r[b] |-> head_seq_r[b] - next_seq_r < ord_gnt_count);
    ordered_head_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[b] && head_ord_r[b] |-> head_seq_r[b] - next_seq_r < push_seq_r - next_seq_r);
`else
    ordered_grant_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(gnt[b] && head_ord_r[b]) || head_seq_r[b] - next_seq_r < ord_gnt_count);
    ordered_head_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(head_valid_r[b] && head_ord_r[b]) ||
      head_seq_r[b] - next_seq_r < push_seq_r - next_seq_r);
`endif
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_offset
    for (genvar d = 0; d < CHAIN; d++) begin : g_chain
      offset_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_off_r[b][d] == (head_valid_r[b] && !head_skip_r[b] && head_ord_r[b] &&
          head_seq_r[b] - next_seq_r == SEQ_W'(d)));
    end
  end

  ordered_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_seq_r - next_seq_r <= SEQ_W'(BANKS * DEPTH));

endmodule

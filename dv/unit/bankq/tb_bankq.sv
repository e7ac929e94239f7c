module tb_bankq;
  import aly_pkg::*;
  import aly_agu_pkg::*;

  localparam int unsigned BANKS = TCM_BANKS;
  localparam int unsigned PUSH_N = AGU_SLOTS;
  localparam int unsigned PTR_W = BQ_IDX_W + 1;
  localparam int unsigned SLOT_PERIOD = TCM_BANKS;
  localparam int unsigned REQUESTS = 3000;

  // stimulus patterns
  localparam int unsigned PAT_ONE_BANK = 0;
  localparam int unsigned PAT_ONE_WORD = 1;
  localparam int unsigned PAT_STRIDE = 2;
  localparam int unsigned PAT_RANDOM = 3;
  localparam int unsigned PAT_ORDERED = 4;
  localparam int unsigned PAT_ORDERED_ONE_WORD = 5;
  localparam int unsigned PAT_MIXED = 6;
  localparam int unsigned PATTERNS = 7;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                                 flush;
  logic                                 drop;
  logic       [IQ_IDX_W-1:0]            drop_iq;
  bank_push_t [  PUSH_N-1:0]            push;
  logic       [  PUSH_N-1:0]            push_ordered;
  logic                                 push_go;
  logic       [   BANKS-1:0][PTR_W-1:0] free;
  tcm_req_t   [   BANKS-1:0]            tcm_req;
  logic       [   BANKS-1:0]            tcm_ready;
  tcm_rsp_t   [   BANKS-1:0]            tcm_rsp;
  load_rsp_t  [   BANKS-1:0]            load_rsp;
  store_rsp_t [   BANKS-1:0]            store_rsp;

  aly_bank_queue u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_drop        (drop),
      .i_drop_iq     (drop_iq),
      .i_push        (push),
      .i_push_ordered(push_ordered),
      .i_push_go     (push_go),
      .o_free        (free),
      .o_tcm_req     (tcm_req),
      .i_tcm_ready   (tcm_ready),
      .i_tcm_rsp     (tcm_rsp),
      .o_load_rsp    (load_rsp),
      .o_store_rsp   (store_rsp)
  );

  // bank model: the subordinate slot, and the write-back of a partial write
  logic        [TCM_BANK_W-1:0] slot_r;
  logic        [     BANKS-1:0] sub_take;
  logic        [     BANKS-1:0] fill_r;
  logic        [     BANKS-1:0] dirty_r;
  tcm_rsp_t    [     BANKS-1:0] rsp_pipe_r;
  int unsigned                  sub_mode;
  logic        [     BANKS-1:0] sub_coin;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      sub_take[b]  = slot_r == TCM_BANK_W'(b) && (sub_mode == 1 || (sub_mode == 2 && sub_coin[b]));
      tcm_ready[b] = rst_n && !(sub_take[b] || fill_r[b] || dirty_r[b]);
    end
  end

  // reference state of every request
  typedef struct {
    int unsigned bank;
    bit          we;
    bit          partial;
    bit          ordered;
    int unsigned seq;
    int unsigned iq;
    bit          dropped;
    bit          granted;
    bit          answered;
    bit          reported;
    bit          flushed;
    bit          dead;
    bit          checked;
    bit          pushed;
    longint      pushed_at;
    longint      deadline;
  } ref_t;

  ref_t        reqs            [int unsigned];
  int unsigned bank_fifo       [BANKS]        [$];
  int unsigned next_id;
  int unsigned ord_push_seq;
  int unsigned ord_next_seq;
  longint      cycle;
  int unsigned errors;
  int unsigned pattern;
  int unsigned flush_pct;
  int unsigned drop_pct;
  int unsigned go_pct;
  int unsigned partial_pct;
  bit          pushing;
  int unsigned granted_count;
  int unsigned dropped_count;
  int unsigned flushed_count;
  int unsigned ordered_granted;
  longint      worst_wait;
  longint      worst_bound;
  int unsigned stride_bank;

  function automatic void fail(string msg);
    errors++;
    $display("tb_bankq: ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "tb_bankq: too many errors");
  endfunction

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // a bank and an ordered flag for the next request of the pattern
  function automatic void pick(input int unsigned n, output int unsigned bank, output bit we,
                               output bit ordered, output logic [TCM_WORD_AW-1:0] word);
    bank    = $urandom_range(BANKS - 1);
    we      = $urandom_range(1);
    ordered = 1'b0;
    word    = TCM_WORD_AW'($urandom_range(7));
    case (pattern)
      PAT_ONE_BANK: bank = 3;
      PAT_ONE_WORD: begin
        bank = 5;
        word = '0;
      end
      PAT_STRIDE: begin
        bank = (stride_bank + 2 * n) % BANKS;
        if (stride_bank % 2 == 1) bank = 6;
      end
      PAT_ORDERED: begin
        we      = 1'b1;
        ordered = $urandom_range(7) != 0;
      end
      PAT_ORDERED_ONE_WORD: begin
        we      = 1'b1;
        ordered = 1'b1;
        bank    = 2;
        word    = 11'd9;
      end
      PAT_MIXED:    ordered = we && $urandom_range(1);
      default:      ;
    endcase
  endfunction

  task automatic drive();
    int unsigned              taken        [BANKS];
    bank_push_t  [PUSH_N-1:0] next_push;
    logic        [PUSH_N-1:0] next_ordered;
    int unsigned              count;
    next_push    = '0;
    next_ordered = '0;
    for (int unsigned b = 0; b < BANKS; b++) taken[b] = 0;
    count = pushing ? $urandom_range(PUSH_N) : 0;
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned                   bank;
      bit                            we;
      bit                            ordered;
      logic        [TCM_WORD_AW-1:0] word;
      ref_t                          r;
      pick(k, bank, we, ordered, word);
      if (taken[bank] >= free[bank]) break;
      taken[bank]++;
      r                             = '{default: 0};
      r.bank                        = bank;
      r.we                          = we;
      r.partial                     = we && $urandom_range(99) < partial_pct;
      r.ordered                     = ordered;
      r.iq                          = $urandom_range(drop_pct != 0 ? 1 : IQ_DEPTH - 1);
      next_push[k].valid            = 1'b1;
      next_push[k].bank             = TCM_BANK_W'(bank);
      next_push[k].req.we           = we;
      next_push[k].req.word         = word;
      next_push[k].req.wdata        = {32'hB0_0000, next_id};
      next_push[k].req.wstrb        = r.partial ? 8'h0f << $urandom_range(4) : 8'hff;
      next_push[k].req.meta.iq      = IQ_IDX_W'(r.iq);
      next_push[k].req.meta.addr    = PA_WIDTH'(next_id);
      next_push[k].req.meta.partial = r.partial;
      next_ordered[k]               = ordered;
      reqs[next_id]                 = r;
      next_id++;
    end
    push         <= next_push;
    push_ordered <= next_ordered;
    push_go      <= $urandom_range(99) < go_pct;
    flush        <= $urandom_range(999) < flush_pct;
    drop         <= $urandom_range(999) < drop_pct;
    drop_iq      <= IQ_IDX_W'($urandom_range(1));
  endtask

  // work ahead of a new request in its bank, when nothing ahead of it waits on order
  function automatic int unsigned work_ahead(int unsigned bank, output bit blocked);
    int unsigned work;
    work    = 0;
    blocked = 1'b0;
    foreach (bank_fifo[bank][i]) begin
      ref_t r;
      r = reqs[bank_fifo[bank][i]];
      if (r.ordered) blocked = 1'b1;
      work += (r.we && r.partial && !r.dropped) ? 2 : 1;
    end
    return work;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_r     <= '0;
      fill_r     <= '0;
      dirty_r    <= '0;
      rsp_pipe_r <= '0;
      tcm_rsp    <= '0;
      sub_coin   <= '0;
    end else begin
      int unsigned ord_seqs[$];
      ord_seqs.delete();
      cycle++;
      slot_r <= slot_r + 1'b1;

      // grants
      for (int unsigned b = 0; b < BANKS; b++) begin
        tcm_rsp_t next;
        next = '0;
        if (tcm_req[b].valid && tcm_ready[b]) begin
          int unsigned id;
          id = tcm_req[b].wdata[31:0];
          while (bank_fifo[b].size() != 0 && reqs[bank_fifo[b][0]].dropped) begin
            void'(bank_fifo[b].pop_front());
          end
          if (!reqs.exists(id)) begin
            fail($sformatf("bank %0d granted unknown request %0d", b, id));
          end else if (bank_fifo[b].size() == 0 || bank_fifo[b][0] != id) begin
            fail($sformatf("bank %0d granted request %0d out of queue order", b, id));
          end else begin
            void'(bank_fifo[b].pop_front());
            if (reqs[id].granted) fail($sformatf("request %0d granted twice", id));
            if (reqs[id].dropped || reqs[id].flushed) begin
              fail($sformatf("request %0d granted after it was dropped", id));
            end
            if (reqs[id].bank != b) fail($sformatf("request %0d granted on bank %0d", id, b));
            reqs[id].granted = 1'b1;
            granted_count++;
            if (reqs[id].checked) begin
              if (cycle > reqs[id].deadline) begin
                fail($sformatf("request %0d granted at %0d, bound %0d", id, cycle, reqs[id].deadline
                     ));
              end
              if (cycle - reqs[id].pushed_at > worst_wait) begin
                worst_wait  = cycle - reqs[id].pushed_at;
                worst_bound = reqs[id].deadline - reqs[id].pushed_at;
              end
            end
            if (reqs[id].ordered) ord_seqs.push_back(reqs[id].seq);
          end
          next.valid = 1'b1;
          next.we    = tcm_req[b].we;
          next.id    = tcm_req[b].id;
          next.rdata = {32'hD0_0000, id};
          next.err   = $urandom_range(63) == 0;
        end
        rsp_pipe_r[b] <= next;
        tcm_rsp[b] <= rsp_pipe_r[b];
        // a partial write to the word held clean needs no read
        fill_r[b]     <= tcm_req[b].valid && tcm_ready[b] && tcm_req[b].we &&
            tcm_req[b].wstrb != 8'hff && $urandom_range(
            3
        ) != 0;
        sub_coin[b] <= $urandom_range(1);
        dirty_r[b] <= fill_r[b] && sub_take[b];
      end

      // ordered elements granted in this cycle are exactly the oldest ones waiting
      ord_seqs.sort();
      foreach (ord_seqs[i]) begin
        if (ord_seqs[i] != ord_next_seq) begin
          fail($sformatf("ordered element %0d granted while %0d waits", ord_seqs[i], ord_next_seq));
        end
        ord_next_seq = ord_seqs[i] + 1;
        ordered_granted++;
      end

      // responses and dropped reads
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (load_rsp[b].valid || store_rsp[b].valid) begin
          int unsigned id;
          id = load_rsp[b].valid ? load_rsp[b].meta.addr[31:0] : store_rsp[b].meta.addr[31:0];
          if (!reqs.exists(id)) begin
            fail($sformatf("response for unknown request %0d", id));
          end else if (load_rsp[b].valid && load_rsp[b].dropped) begin
            if (!reqs[id].dropped || reqs[id].reported || reqs[id].flushed) begin
              fail($sformatf("dropped report for request %0d", id));
            end
            reqs[id].reported = 1'b1;
          end else begin
            if (!reqs[id].granted || reqs[id].answered || reqs[id].dead) begin
              fail($sformatf("unexpected response for request %0d", id));
            end
            if (load_rsp[b].valid && load_rsp[b].data[31:0] != id) begin
              fail($sformatf("read data of request %0d", id));
            end
            if (load_rsp[b].valid == reqs[id].we) fail($sformatf("response kind of %0d", id));
            reqs[id].answered = 1'b1;
          end
        end
      end

      // an abort drops the waiting reads of one instruction, not a read granted now
      if (drop && !flush) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          foreach (bank_fifo[b][i]) begin
            int unsigned id;
            id = bank_fifo[b][i];
            if (!reqs[id].we && reqs[id].iq == drop_iq && !reqs[id].dropped) begin
              reqs[id].dropped = 1'b1;
              dropped_count++;
            end
          end
        end
      end

      // a flush removes everything not granted, granted requests finish unseen
      if (flush) begin
        foreach (reqs[id]) begin
          if (reqs[id].granted && !reqs[id].answered) reqs[id].dead = 1'b1;
          if (reqs[id].dropped && !reqs[id].reported) reqs[id].flushed = 1'b1;
        end
        for (int unsigned b = 0; b < BANKS; b++) begin
          foreach (bank_fifo[b][i]) begin
            if (!reqs[bank_fifo[b][i]].dropped) begin
              reqs[bank_fifo[b][i]].flushed = 1'b1;
              flushed_count++;
            end
          end
          bank_fifo[b].delete();
        end
        ord_push_seq = ord_next_seq;
      end else if (push_go) begin
        for (int unsigned k = 0; k < PUSH_N; k++) begin
          if (push[k].valid) begin
            int unsigned id;
            bit          blocked;
            int unsigned work;
            id = push[k].req.wdata[31:0];
            if (push_ordered[k]) begin
              reqs[id].seq = ord_push_seq;
              ord_push_seq++;
            end
            work = work_ahead(reqs[id].bank, blocked) + 2;
            reqs[id].checked   = !blocked && !push_ordered[k];
            reqs[id].pushed_at = cycle;
            reqs[id].pushed    = 1'b1;
            reqs[id].deadline  = cycle + ceil_div(SLOT_PERIOD * work, SLOT_PERIOD - 1);
            bank_fifo[reqs[id].bank].push_back(id);
          end
        end
      end

      // a request that missed its bound is reported once it is late
      for (int unsigned b = 0; b < BANKS; b++) begin
        foreach (bank_fifo[b][i]) begin
          int unsigned id;
          id = bank_fifo[b][i];
          if (reqs[id].checked && !reqs[id].dropped && cycle > reqs[id].deadline) begin
            fail($sformatf("request %0d waits past its bound %0d", id, reqs[id].deadline));
            reqs[id].checked = 1'b0;
          end
        end
      end

    end
  end

  // pushes are chosen against the free counts after the edge
  always @(negedge clk) begin
    if (rst_n) drive();
  end

  // a pattern runs until its requests are pushed, then drains
  task automatic run(int unsigned pat, int unsigned requests);
    int unsigned start;
    int unsigned guard;
    pattern = pat;
    start   = next_id;
    pushing = 1'b1;
    while (next_id - start < requests) @(posedge clk);
    pushing   = 1'b0;
    flush_pct = 0;
    drop_pct  = 0;
    go_pct    = 100;
    guard     = 0;
    forever begin
      bit busy;
      @(posedge clk);
      busy = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        foreach (bank_fifo[b][i]) if (!reqs[bank_fifo[b][i]].dropped) busy = 1'b1;
      end
      guard++;
      if (!busy && guard > 20) break;
      if (guard > 5000) begin
        fail("queues never drained");
        break;
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n        = 1'b0;
    flush        = 1'b0;
    drop         = 1'b0;
    drop_iq      = '0;
    push         = '0;
    push_ordered = '0;
    push_go      = 1'b0;
    next_id      = 0;
    cycle        = 0;
    errors       = 0;
    ord_push_seq = 0;
    ord_next_seq = 0;
    sub_mode     = 1;
    pushing      = 1'b0;
    go_pct       = 100;
    flush_pct    = 0;
    drop_pct     = 0;
    partial_pct  = 30;
    stride_bank  = 0;
    worst_wait   = 0;
    worst_bound  = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // every pattern with the subordinate port in every slot, then with stalls and flushes
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned p = 0; p < PATTERNS; p++) begin
        sub_mode    = round;
        go_pct      = round == 0 ? 100 : 70;
        flush_pct   = round == 1 ? 8 : 0;
        drop_pct    = round == 1 ? 30 : 0;
        partial_pct = p == PAT_ONE_WORD ? 60 : 30;
        stride_bank = $urandom_range(7);
        run(p, REQUESTS / PATTERNS);
      end
    end

    // everything pushed was granted once, dropped and reported once, or flushed
    foreach (reqs[id]) begin
      bit seen;
      seen = reqs[id].granted || (reqs[id].dropped && (reqs[id].reported || reqs[id].flushed)) ||
          reqs[id].flushed || !reqs[id].pushed;
      if (!seen) fail($sformatf("request %0d lost", id));
      if (reqs[id].granted && !reqs[id].answered && !reqs[id].dead) begin
        fail($sformatf("request %0d granted without a response", id));
      end
    end
    if (ordered_granted == 0) fail("no ordered element was granted");
    $display("tb_bankq: seed %0d, %0d requests, %0d granted, %0d dropped, %0d flushed, %0d ordered",
             seed, next_id, granted_count, dropped_count, flushed_count, ordered_granted);
    $display("tb_bankq: worst wait %0d cycles against its bound of %0d", worst_wait, worst_bound);
    if (errors != 0) $fatal(1, "tb_bankq: FAIL, %0d errors", errors);
    $display("tb_bankq: PASS");
    $finish;
  end

endmodule

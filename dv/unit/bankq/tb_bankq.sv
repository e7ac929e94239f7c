module tb_bankq;
  import aly_pkg::*;
  import aly_agu_pkg::*;

  localparam int unsigned BANKS = TCM_BANKS;
  localparam int unsigned PUSH_N = AGU_SLOTS;
  localparam int unsigned PTR_W = BQ_IDX_W + 1;
  localparam int unsigned WORDS = 64;
  localparam int unsigned STORES = 400;

  // element patterns of one store
  localparam int unsigned PAT_RANDOM = 0;
  localparam int unsigned PAT_ONE_BANK = 1;
  localparam int unsigned PAT_FEW_WORDS = 2;
  localparam int unsigned PAT_PAIRS = 3;
  localparam int unsigned PATTERNS = 4;
  // directed: every group of four consecutive elements covers one failing word of bank 2
  localparam int unsigned PAT_SPLIT = 4;
  // directed: clean full words, then a failing partial word of bank 2 and its next word in bank 3
  localparam int unsigned PAT_WRAP = 5;
  // directed: a failing partial word of bank 2, a load of that word, then the next word in bank 2
  localparam int unsigned PAT_LOAD_BETWEEN = 6;
  // cycles from the last push within which a failing word sealed by that push must fault
  localparam int unsigned SEAL_BOUND = 16;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                                 flush;
  logic                                 drop;
  bank_push_t [  PUSH_N-1:0]            push;
  logic       [  PUSH_N-1:0]            push_ordered;
  logic                                 push_go;
  logic                                 push_seal;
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
      .i_drop_iq     ('0),
      .i_push        (push),
      .i_push_ordered(push_ordered),
      .i_push_go     (push_go),
      .i_push_seal   (push_seal),
      .o_free        (free),
      .o_tcm_req     (tcm_req),
      .i_tcm_ready   (tcm_ready),
      .i_tcm_rsp     (tcm_rsp),
      .o_load_rsp    (load_rsp),
      .o_store_rsp   (store_rsp)
  );

  // one element of the store under test
  typedef struct {
    int unsigned bank;
    int unsigned word;
    logic [63:0] data;
    logic [7:0]  strb;
  } elem_t;

  event granted_e;

  // a write of a held word, checked when its response names its elements
  typedef struct {
    int unsigned word;
    logic [63:0] written;
    logic [63:0] prior;
  } commit_t;

  // bank model: memory, double-bit errors, the subordinate slot and its writes
  logic        [63:0] mem         [BANKS][WORDS];
  bit                 ded         [BANKS][WORDS];
  bit                 sub_dma_wr  [BANKS];
  int unsigned        sub_word    [BANKS];
  logic        [ 7:0] sub_strb    [BANKS];
  tcm_rsp_t    [BANKS-1:0] pipe_r;
  tcm_rsp_t    [BANKS-1:0] snoop_r;
  logic        [TCM_BANK_W-1:0] slot_r;
  int unsigned        sub_pct;

  elem_t       elems       [$];
  commit_t     commits     [BANKS][$];
  int          done_count  [int unsigned];
  bit          ordered;
  int unsigned answered;
  int unsigned first_bad;
  int          last_ordered;
  int unsigned errors;
  longint      cycle;
  int unsigned stores_done;
  int unsigned faults_seen;
  int unsigned drops_seen;
  int unsigned merges_seen;
  int unsigned sub_writes;
  int unsigned loads_done;
  int unsigned max_sub_wait;
  int          abort_delay = -1;
  // pushes one element at a time this many cycles apart, the seal this many cycles after the
  // last push, and the first element expected to fail
  int unsigned push_gap = 0;
  int          seal_delay = -1;
  int          expect_bad = -1;
  bit          split_partial;
  int unsigned wrap_pad;
  int unsigned load_delay;
  longint      pushed_at;
  longint      settle;
  int unsigned late_aborts;

  function automatic void fail(string msg);
    errors++;
    $display("tb_bankq: ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "tb_bankq: too many errors");
  endfunction

  function automatic logic [63:0] merge(logic [63:0] base, logic [63:0] update, logic [7:0] strb);
    for (int unsigned i = 0; i < 8; i++) if (strb[i]) base[8*i+:8] = update[8*i+:8];
    return base;
  endfunction

  // bank ready: the subordinate's slot, and a held word's write right after a subordinate write
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic held_wait;
      held_wait = 1'b0;
      if (tcm_req[b].held && snoop_r[b].sub_we && snoop_r[b].sub_addr == tcm_req[b].addr)
        held_wait = 1'b1;
      if (tcm_req[b].held && tcm_rsp[b].sub_we && tcm_rsp[b].sub_addr == tcm_req[b].addr)
        held_wait = 1'b1;
      tcm_ready[b] = rst_n && !(slot_r == TCM_BANK_W'(b) && sub_dma_wr[b]) && !held_wait;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_r  <= '0;
      pipe_r  <= '0;
      tcm_rsp <= '0;
      snoop_r <= '0;
    end else begin
      tcm_rsp_t [BANKS-1:0] next;
      tcm_rsp_t [BANKS-1:0] snoop;
      cycle++;
      slot_r <= slot_r + 1'b1;
      next  = '0;
      snoop = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (tcm_req[b].valid && tcm_ready[b]) begin
          int unsigned w;
          w = tcm_req[b].addr;
          next[b].valid = 1'b1;
          next[b].we    = tcm_req[b].we;
          next[b].id    = tcm_req[b].id;
          if (tcm_req[b].we) begin
            if (tcm_req[b].wstrb != 8'hff && !tcm_req[b].held) fail($sformatf("bank %0d partial write", b));
            if (tcm_req[b].id[7:6] == 2'b11) begin
              commits[b].push_back('{word: w, written: tcm_req[b].wdata, prior: mem[b][w]});
            end
            mem[b][w] = tcm_req[b].wdata;
            ded[b][w] = 1'b0;
          end else begin
            next[b].rdata = mem[b][w];
            next[b].err   = ded[b][w];
          end
        end else if (slot_r == TCM_BANK_W'(b) && sub_dma_wr[b]) begin
          // the subordinate writes some bytes of a word in its slot, never a failing one
          if (!ded[b][sub_word[b]]) begin
            mem[b][sub_word[b]] = merge(mem[b][sub_word[b]], 64'($urandom()) << 32 | $urandom(),
                                        sub_strb[b]);
            snoop[b].sub_we    = 1'b1;
            snoop[b].sub_addr  = TCM_WORD_AW'(sub_word[b]);
            snoop[b].sub_wdata = mem[b][sub_word[b]];
            sub_writes++;
          end
        end
        sub_dma_wr[b] <= $urandom_range(99) < sub_pct;
        sub_word[b]   <= $urandom_range(3);
        sub_strb[b]   <= 8'($urandom());
      end
      pipe_r  <= next;
      snoop_r <= snoop;
      -> granted_e;
      for (int unsigned b = 0; b < BANKS; b++) begin
        tcm_rsp_t rsp;
        rsp           = pipe_r[b];
        rsp.sub_we    = snoop_r[b].sub_we;
        rsp.sub_addr  = snoop_r[b].sub_addr;
        rsp.sub_wdata = snoop_r[b].sub_wdata;
        tcm_rsp[b] <= rsp;
      end
    end
  end

  // store responses: every element answered exactly once, written ones checked byte by byte.
  // A write is answered in its grant cycle, so the responses are checked after the bank model
  // has taken that cycle's requests
  always @(granted_e) begin
    if (rst_n) begin
      // ordered words written in one cycle are a run that starts after the last one written
      int prior_ordered;
      int run_count;
      prior_ordered = last_ordered;
      run_count     = 0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (load_rsp[b].valid) begin
          if (load_rsp[b].meta.iq != 1) fail("load response for a store");
          loads_done++;
        end
        if (store_rsp[b].valid) begin
          int unsigned first;
          int unsigned last;
          first = store_rsp[b].meta.elem;
          last  = first + store_rsp[b].meta.joined;
          answered += last - first + 1;
          if (store_rsp[b].meta.joined != 0) merges_seen++;
          for (int unsigned e = first; e <= last; e++) begin
            if (done_count.exists(e)) fail($sformatf("element %0d answered twice", e));
            done_count[e] = store_rsp[b].err ? -1 : 1;
            if (e >= elems.size() || elems[e].bank != b) fail($sformatf("element %0d on bank %0d", e, b));
          end
          if (store_rsp[b].err) begin
            if (store_rsp[b].dropped) drops_seen++;
            else faults_seen++;
            if (first < first_bad) first_bad = first;
            if (!store_rsp[b].dropped && !ded[b][elems[first].word] && elems[first].strb == 8'hff)
              fail($sformatf("element %0d faults without a failing read", first));
          end else begin
            commit_t     c;
            logic [63:0] want;
            logic [ 7:0] mask;
            if (commits[b].size() == 0) begin
              fail($sformatf("element %0d answered without a write", first));
            end else begin
              c    = commits[b].pop_front();
              want = '0;
              mask = '0;
              for (int unsigned e = first; e <= last; e++) begin
                if (elems[e].word != c.word) fail($sformatf("element %0d merged across words", e));
                want = merge(want, elems[e].data, elems[e].strb);
                mask |= elems[e].strb;
              end
              // pending bytes of exactly these elements, every other byte as memory held it
              if (c.written != merge(c.prior, want, mask)) begin
                fail($sformatf("elements %0d..%0d wrote %016h over %016h, expected bytes %016h/%02h",
                               first, last, c.written, c.prior, want, mask));
              end
            end
            if (ordered) begin
              if (int'(first) <= prior_ordered) begin
                fail($sformatf("ordered element %0d after %0d", first, prior_ordered));
              end
              run_count += int'(last - first + 1);
              if (int'(last) > last_ordered) last_ordered = int'(last);
            end
          end
        end
      end
      if (last_ordered - prior_ordered != run_count) begin
        fail($sformatf("ordered elements %0d..%0d written in one cycle with a gap", prior_ordered + 1,
                       last_ordered));
      end
    end
  end

  // one store at a time, as the barrier allows; loads of another instruction in between
  task automatic run_store(int unsigned pat, int unsigned n, bit is_ordered, int unsigned partial_pct,
                           int unsigned ded_pct, bit abort, output longint took);
    int unsigned next;
    int unsigned guard;
    int unsigned abort_at;
    int unsigned gap_left;
    int          seal_at;
    int          load_at;
    longint      start;
    elems.delete();
    done_count.delete();
    for (int unsigned b = 0; b < BANKS; b++) commits[b].delete();
    for (int unsigned e = 0; e < n; e++) begin
      elem_t el;
      el.bank = $urandom_range(BANKS - 1);
      el.word = $urandom_range(WORDS - 1);
      case (pat)
        PAT_ONE_BANK: begin
          el.bank = 3;
          el.word = e % WORDS;
        end
        PAT_FEW_WORDS: el.word = $urandom_range(3);
        PAT_PAIRS: begin
          if (e % 2 == 1) begin
            el.bank = elems[e-1].bank;
            el.word = elems[e-1].word;
          end else begin
            el.bank = 5;
            el.word = (e / 2) % WORDS;
          end
        end
        default: ;
      endcase
      el.data = 64'($urandom()) << 32 | $urandom();
      el.strb = $urandom_range(99) < partial_pct ? 8'h03 << (2 * $urandom_range(3)) : 8'hff;
      if ($urandom_range(999) < ded_pct) ded[el.bank][el.word] = 1'b1;
      if (pat == PAT_SPLIT) begin
        // the last element leaves its group's word partial when asked
        el.bank = 2;
        el.word = 8 + e / 4;
        el.strb = 8'h03 << (2 * (e % 4));
        ded[el.bank][el.word] = 1'b1;
        if (split_partial && e == n - 1) el.word = 40;
      end
      if (pat == PAT_LOAD_BETWEEN) begin
        el.bank = 2;
        el.word = 30 + e;
        el.strb = 8'h0c;
        if (e == 0) ded[el.bank][el.word] = 1'b1;
      end
      if (pat == PAT_WRAP) begin
        el.bank = 4 + e % 4;
        el.word = e % WORDS;
        el.strb = 8'hff;
        if (e == wrap_pad) begin
          el.bank = 2;
          el.word = 20;
          el.strb = 8'h0c;
          ded[el.bank][el.word] = 1'b1;
        end else if (e > wrap_pad) begin
          el.bank = 3;
          el.word = 21;
        end
      end
      elems.push_back(el);
    end
    ordered      = is_ordered;
    answered     = 0;
    first_bad    = n;
    last_ordered = -1;
    next         = 0;
    guard        = 0;
    gap_left     = 0;
    seal_at      = -1;
    pushed_at    = -1;
    load_at      = -1;
    abort_at     = !abort ? 0 : abort_delay >= 0 ? '1 : $urandom_range(n + 8);
    start        = cycle;
    while (answered < n) begin
      @(negedge clk);
      if (abort && abort_delay >= 0 && next == n && abort_at == '1) abort_at = guard + abort_delay;
      push         = '0;
      push_ordered = '0;
      push_go      = 1'b0;
      push_seal    = 1'b0;
      drop         = abort && guard == abort_at;
      if (drop && abort_delay >= 0) late_aborts++;
      if (seal_at >= 0 && guard == seal_at) push_seal = 1'b1;
      if (load_at >= 0 && int'(guard) >= load_at && free[elems[0].bank] != 0) begin
        push[0].valid       = 1'b1;
        push[0].bank        = TCM_BANK_W'(elems[0].bank);
        push[0].req.word    = TCM_WORD_AW'(elems[0].word);
        push[0].req.meta.iq = IQ_IDX_W'(1);
        push_go             = 1'b1;
        load_at             = -1;
        gap_left            = 1;
      end else if (gap_left != 0) begin
        gap_left--;
      end else if (next < n && load_at < 0 && !drop && !(abort && guard > abort_at)) begin
        int unsigned taken[BANKS];
        for (int unsigned b = 0; b < BANKS; b++) taken[b] = 0;
        for (int unsigned k = 0; k < PUSH_N && next < n; k++) begin
          elem_t el;
          el = elems[next];
          if (taken[el.bank] >= free[el.bank]) break;
          taken[el.bank]++;
          push[k].valid          = 1'b1;
          push[k].bank           = TCM_BANK_W'(el.bank);
          push[k].req.we         = 1'b1;
          push[k].req.word       = TCM_WORD_AW'(el.word);
          push[k].req.wdata      = el.data;
          push[k].req.wstrb      = el.strb;
          push[k].req.meta.elem  = VL_W'(next);
          push[k].req.meta.partial = el.strb != 8'hff;
          push_ordered[k]        = is_ordered;
          next++;
          if (push_gap != 0) break;
          if (pat == PAT_LOAD_BETWEEN && next == 1) break;
        end
        gap_left  = push_gap;
        if (pat == PAT_LOAD_BETWEEN && next == 1) load_at = int'(guard) + 1 + int'(load_delay);
        push_go   = push[0].valid;
        push_seal = next == n && seal_delay < 0;
        if (next == n && seal_delay >= 0) seal_at = int'(guard) + 1 + seal_delay;
        if (next == n && pushed_at < 0) pushed_at = cycle;
      end else if ($urandom_range(3) == 0) begin
        // a read of another instruction
        push[0].valid         = 1'b1;
        push[0].bank          = TCM_BANK_W'($urandom_range(BANKS - 1));
        push[0].req.word      = TCM_WORD_AW'($urandom_range(3));
        push[0].req.meta.iq   = IQ_IDX_W'(1);
        push_go = free[push[0].bank] != 0;
        if (!push_go) push[0].valid = 1'b0;
      end
      // elements never pushed after an abort are answered by the store unit, not here
      if (abort && guard > abort_at && next < n) begin
        for (int unsigned e = next; e < n; e++) done_count[e] = -1;
        answered += n - next;
        if (next < first_bad) first_bad = next;
        next = n;
      end
      guard++;
      if (guard > 20 * n + 2000) begin
        fail($sformatf("store of %0d elements stuck with %0d answered", n, answered));
        $display("  resolved %0d push %0d next_write %0d cut %0d/%0d ordered %0d abort %0d",
                 u_dut.resolved_r, u_dut.push_seq_r, u_dut.next_write_r, u_dut.cut_valid_r,
                 u_dut.cut_seq_r, is_ordered, abort);
        $display("  unres %b %p", u_dut.unres_valid_r, u_dut.unres_seq_r);
        $display("  b0 %0d %0d %0d %0d | b1 %0d %0d %0d %0d | b2 %0d %0d %0d %0d | b3 %0d %0d %0d %0d",
          u_dut.g_bank[0].u_hold.count_r, u_dut.g_bank[0].u_hold.head_state, u_dut.g_bank[0].u_hold.head.first, u_dut.g_bank[0].waiting,
          u_dut.g_bank[1].u_hold.count_r, u_dut.g_bank[1].u_hold.head_state, u_dut.g_bank[1].u_hold.head.first, u_dut.g_bank[1].waiting,
          u_dut.g_bank[2].u_hold.count_r, u_dut.g_bank[2].u_hold.head_state, u_dut.g_bank[2].u_hold.head.first, u_dut.g_bank[2].waiting,
          u_dut.g_bank[3].u_hold.count_r, u_dut.g_bank[3].u_hold.head_state, u_dut.g_bank[3].u_hold.head.first, u_dut.g_bank[3].waiting);
        $display("  b4 %0d %0d %0d %0d | b5 %0d %0d %0d %0d | b6 %0d %0d %0d %0d | b7 %0d %0d %0d %0d",
          u_dut.g_bank[4].u_hold.count_r, u_dut.g_bank[4].u_hold.head_state, u_dut.g_bank[4].u_hold.head.first, u_dut.g_bank[4].waiting,
          u_dut.g_bank[5].u_hold.count_r, u_dut.g_bank[5].u_hold.head_state, u_dut.g_bank[5].u_hold.head.first, u_dut.g_bank[5].waiting,
          u_dut.g_bank[6].u_hold.count_r, u_dut.g_bank[6].u_hold.head_state, u_dut.g_bank[6].u_hold.head.first, u_dut.g_bank[6].waiting,
          u_dut.g_bank[7].u_hold.count_r, u_dut.g_bank[7].u_hold.head_state, u_dut.g_bank[7].u_hold.head.first, u_dut.g_bank[7].waiting);
        break;
      end
    end
    took   = cycle - start;
    settle = cycle - pushed_at;
    @(negedge clk);
    push  = '0;
    drop  = 1'b0;
    push_go = 1'b0;
    push_seal = 1'b0;
    repeat (4) @(negedge clk);
    // elements prior the first fault are written, none after it
    for (int unsigned e = 0; e < n; e++) begin
      if (!done_count.exists(e)) fail($sformatf("element %0d never answered", e));
      else if (e < first_bad && done_count[e] != 1) fail($sformatf("element %0d prior %0d not written", e, first_bad));
      else if (e >= first_bad && done_count[e] == 1) fail($sformatf("element %0d after %0d written", e, first_bad));
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (commits[b].size() != 0) fail($sformatf("bank %0d wrote %0d words nobody answered", b, commits[b].size()));
    end
    // without an abort or a failing read every element is written
    if (!abort && ded_pct == 0 && pat != PAT_SPLIT && pat != PAT_WRAP && pat != PAT_LOAD_BETWEEN &&
        first_bad < n) fail($sformatf("element %0d of a clean store not written", first_bad));
    if (expect_bad >= 0 && first_bad != expect_bad) begin
      fail($sformatf("store over failing words ends at element %0d, expected %0d", first_bad,
                     expect_bad));
    end
    if (first_bad < n) begin
      // the window reports the fault and flushes
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      repeat (3) @(negedge clk);
    end
    for (int unsigned b = 0; b < BANKS; b++)
      for (int unsigned w = 0; w < WORDS; w++) ded[b][w] = 1'b0;
    stores_done++;
  endtask

  initial begin
    int unsigned seed;
    longint      took;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n        = 1'b0;
    flush        = 1'b0;
    drop         = 1'b0;
    push         = '0;
    push_ordered = '0;
    push_go      = 1'b0;
    push_seal    = 1'b0;
    cycle        = 0;
    errors       = 0;
    sub_pct      = 50;
    for (int unsigned b = 0; b < BANKS; b++) begin
      sub_dma_wr[b] = 1'b0;
      for (int unsigned w = 0; w < WORDS; w++) begin
        mem[b][w] = 64'($urandom()) << 32 | $urandom();
        ded[b][w] = 1'b0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    // random stores: patterns, ordered or not, failing reads, aborts, subordinate writes
    for (int unsigned s = 0; s < STORES; s++) begin
      run_store($urandom_range(PATTERNS - 1), $urandom_range(1, 40), $urandom_range(1),
                $urandom_range(100), $urandom_range(4) == 0 ? 30 : 0, $urandom_range(5) == 0, took);
    end

    // aborts a few cycles after the last word is pushed, some after every word has its outcome,
    // so the store completes without a fault; the next store must be written in full
    for (int delay = 0; delay < 8; delay++) begin
      abort_delay = delay;
      run_store(PAT_FEW_WORDS, 12, 1'b0, 0, 0, 1'b1, took);
      abort_delay = -1;
      run_store(PAT_FEW_WORDS, 12, 1'b0, 0, 0, 1'b0, took);
    end
    if (late_aborts == 0) fail("no abort landed after the last push");

    // failing words covered whole by consecutive elements that arrive one at a time, the read
    // answered before or after the rest merge, and the seal with the last push or later; the
    // word left partial faults at its first element
    for (int unsigned gap = 0; gap < 5; gap++) begin
      for (int delay = -1; delay < 4; delay += 2) begin
        for (int unsigned partial = 0; partial < 2; partial++) begin
          push_gap      = gap;
          seal_delay    = delay;
          split_partial = partial[0];
          expect_bad    = partial[0] ? 4 : 8;
          run_store(PAT_SPLIT, 8, 1'b0, 0, 0, 1'b0, took);
        end
      end
    end
    push_gap   = 0;
    seal_delay = -1;
    expect_bad = -1;

    // A failing partial word is numbered last before the sequence wraps, and its next word,
    // numbered 0, goes to another bank, and the store unit's seal comes only after the bound.
    // Nothing can merge into the failing word once that next word has entered the other bank, so
    // it must fault within the bound.
    sub_pct = 0;
    for (int unsigned gap = 0; gap < 2; gap++) begin
      int unsigned seq_words;
      int unsigned pad;
      seq_words = 1 << $bits(u_dut.push_seq_r);
      pad = (seq_words - 1 - int'(u_dut.push_seq_r)) % seq_words;
      while (pad > 32) begin
        run_store(PAT_RANDOM, 32, 1'b0, 0, 0, 1'b0, took);
        pad = (seq_words - 1 - int'(u_dut.push_seq_r)) % seq_words;
      end
      wrap_pad   = pad;
      push_gap   = gap;
      seal_delay = 4 * SEAL_BOUND;
      expect_bad = int'(pad);
      run_store(PAT_WRAP, pad + 2, 1'b0, 0, 0, 1'b0, took);
      push_gap   = 0;
      seal_delay = -1;
      expect_bad = -1;
      $display("tb_bankq: failing word before the sequence wraps, gap %0d: faulted %0d cycles after the last push, bound %0d",
               gap, settle, SEAL_BOUND);
      if (u_dut.push_seq_r != 1) fail($sformatf("sequence at %0d after the wrap, expected 1", u_dut.push_seq_r));
      if (settle > SEAL_BOUND) fail("failing word not sealed by its next word in another bank");
    end
    sub_pct = 50;

    // A load of a failing partial word enters the queue behind it and ahead of the store's next
    // word, pushed before and after the read returns. The load waits for the held word and the
    // next word waits behind the load, so the held word must fault without its next word.
    for (int unsigned delay = 0; delay < 5; delay++) begin
      load_delay = delay;
      expect_bad = 0;
      run_store(PAT_LOAD_BETWEEN, 2, 1'b0, 0, 0, 1'b0, took);
      expect_bad = -1;
      $display("tb_bankq: load between a failing word and the next, %0d cycles after it: faulted %0d cycles after the last push, bound %0d",
               delay + 1, settle, SEAL_BOUND);
      if (settle > SEAL_BOUND) fail("failing word not sealed by a load of its word at the head");
    end

    // throughput with the subordinate port in every slot: partial words need a read and a
    // write slot, full words and consecutive pairs one
    sub_pct = 100;
    run_store(PAT_ONE_BANK, 128, 1'b0, 100, 0, 1'b0, took);
    $display("tb_bankq: 128 partial words in one bank: %0d cycles, design figure %0d", took,
             (16 * 128 + 6) / 7 + 12);
    if (took > (16 * 128 + 6) / 7 + 12) fail("partial words in one bank too slow");
    run_store(PAT_ONE_BANK, 128, 1'b0, 0, 0, 1'b0, took);
    $display("tb_bankq: 128 full words in one bank: %0d cycles, design figure %0d", took,
             (8 * 128 + 6) / 7 + 12);
    if (took > (8 * 128 + 6) / 7 + 12) fail("full words in one bank too slow");
    run_store(PAT_PAIRS, 128, 1'b0, 100, 0, 1'b0, took);
    $display("tb_bankq: 64 word pairs of partial elements in one bank: %0d cycles, design figure %0d",
             took, (8 * 128 + 6) / 7 + 12);
    if (took > (8 * 128 + 6) / 7 + 12) fail("consecutive elements of one word too slow");
    run_store(PAT_ONE_BANK, 128, 1'b1, 100, 0, 1'b0, took);
    $display("tb_bankq: 128 ordered partial words in one bank: %0d cycles", took);

    $display("tb_bankq: seed %0d, %0d stores, %0d faults, %0d dropped, %0d merged writes, %0d subordinate writes, %0d loads",
             seed, stores_done, faults_seen, drops_seen, merges_seen, sub_writes, loads_done);
    if (faults_seen == 0 || drops_seen == 0 || merges_seen == 0) fail("a store case was never reached");
    if (errors != 0) $fatal(1, "tb_bankq: FAIL, %0d errors", errors);
    $display("tb_bankq: PASS");
    $finish;
  end

endmodule

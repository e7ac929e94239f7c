-- held words of two chained stores across two banks: one sequence numbers the words of
-- both, reads run ahead, writes wait for the commit point, a double-bit error cuts every
-- later word, a watchdog abort cuts the words of its own store, the subordinate port writes
-- any word in any step and reaches held bases two steps late

const
  STORES: 2;
  PER_STORE: 2;
  ELEMS: 4;
  BANKS: 2;
  WORDS: 2;
  HALVES: 2;
  HOLD: 2;
  QDEPTH: 2;
  SUBS: 0;

type
  store_t: 0..STORES-1;
  elem_t: 0..ELEMS-1;
  ecount_t: 0..ELEMS;
  bank_t: 0..BANKS-1;
  word_t: 0..WORDS-1;
  half_t: 0..HALVES-1;
  hidx_t: 0..HOLD-1;
  hcount_t: 0..HOLD;
  qcount_t: 0..QDEPTH;
  scount_t: 0..SUBS;
  -- 0 is the initial value, 1..ELEMS an element's bytes, then subordinate writes
  value_t: 0..ELEMS+SUBS;

  hstate_t: enum { H_READ, H_READY, H_BAD, H_DEAD };

  elem_r: record
    bank: bank_t;
    word: word_t;
    full: boolean;
    half: half_t;
  end;

  hold_r: record
    state: hstate_t;
    word: word_t;
    first: elem_t;
    last: elem_t;
    base: array [half_t] of value_t;
    pend: array [half_t] of value_t;
    strb: array [half_t] of boolean;
  end;

  snoop_r: record
    valid: boolean;
    word: word_t;
    data: array [half_t] of value_t;
    targets: array [hidx_t] of boolean;
  end;

var
  configured: boolean;
  ordered: array [store_t] of boolean;
  script: array [elem_t] of elem_r;
  defined: ecount_t;
  ded: array [bank_t] of array [word_t] of boolean;
  pushed: ecount_t;
  queue: array [bank_t] of array [0..QDEPTH-1] of elem_t;
  qcount: array [bank_t] of qcount_t;
  hold: array [bank_t] of array [hidx_t] of hold_r;
  hcount: array [bank_t] of hcount_t;
  snoop: array [bank_t] of snoop_r;
  mem: array [bank_t] of array [word_t] of array [half_t] of value_t;
  subs: scount_t;
  -- a failed read cuts every word from ded_cut on
  ded_valid: boolean;
  ded_cut: ecount_t;
  -- an abort cuts the words of abort_store from abort_cut on; once it has dropped one it
  -- becomes a cut of every word
  abort_used: boolean;
  abort_valid: boolean;
  abort_cut: ecount_t;
  abort_store: store_t;
  lost: boolean;
  aborted: array [store_t] of boolean;
  done: array [store_t] of boolean;
  faulted: array [store_t] of boolean;
  flushed: boolean;
  -- ghost: each element's outcome
  written: array [elem_t] of 0..2;
  dropped: array [elem_t] of boolean;
  failed: array [elem_t] of boolean;
  resolved: array [elem_t] of boolean;
  -- dropped before its bank queue, so it never takes a number of the sequence
  skipped: array [elem_t] of boolean;

function store_of(e: elem_t): store_t;
begin
  return e / PER_STORE;
end;

function seq_resolved(e: ecount_t): boolean;
begin
  for i: elem_t do
    if i < e & !resolved[i] & !skipped[i] then return false; endif;
  end;
  return true;
end;

function earlier_written(e: elem_t): boolean;
begin
  for i: elem_t do
    if i < e & written[i] = 0 then return false; endif;
  end;
  return true;
end;

-- first element of the sequence without an outcome, the commit point
function commit_point(): ecount_t;
var p: ecount_t;
begin
  p := ELEMS;
  for i: elem_t do
    if p = ELEMS & !resolved[i] & !skipped[i] then p := i; endif;
  end;
  if ded_valid & ded_cut < p then p := ded_cut; endif;
  if abort_valid & abort_cut < p then p := abort_cut; endif;
  return p;
end;

-- a word from first on lies behind a cut: it is neither written nor merged into
function behind_cut(first: elem_t): boolean;
begin
  return (ded_valid & first >= ded_cut) | (abort_valid & first >= abort_cut);
end;

-- a word from first on of store s is dropped by a cut
function cut_drops(first: elem_t): boolean;
begin
  return (ded_valid & first >= ded_cut) |
         (abort_valid & store_of(first) = abort_store & first >= abort_cut);
end;

function store_words_left(s: store_t): boolean;
begin
  for b: bank_t do
    for i: 0..QDEPTH-1 do
      if i < qcount[b] & store_of(queue[b][i]) = s then return true; endif;
    end;
    for h: hidx_t do
      if h < hcount[b] & store_of(hold[b][h].first) = s then return true; endif;
    end;
  end;
  return false;
end;

function store_lost_word(s: store_t; cut: ecount_t): boolean;
begin
  for b: bank_t do
    for i: 0..QDEPTH-1 do
      if i < qcount[b] & store_of(queue[b][i]) = s & queue[b][i] >= cut then return true; endif;
    end;
    for h: hidx_t do
      if h < hcount[b] & store_of(hold[b][h].first) = s & hold[b][h].last >= cut then
        return true;
      endif;
    end;
  end;
  return false;
end;

function covered(b: bank_t; h: hidx_t): boolean;
begin
  for x: half_t do
    if !hold[b][h].strb[x] then return false; endif;
  end;
  return true;
end;

procedure resolve(b: bank_t; h: hidx_t);
begin
  for i: elem_t do
    if i >= hold[b][h].first & i <= hold[b][h].last then resolved[i] := true; endif;
  end;
end;

procedure pop(b: bank_t);
begin
  for h: hidx_t do
    if h + 1 < hcount[b] then
      hold[b][h] := hold[b][h + 1];
      snoop[b].targets[h] := snoop[b].targets[h + 1];
    endif;
  end;
  hcount[b] := hcount[b] - 1;
  undefine hold[b][hcount[b]];
  snoop[b].targets[hcount[b]] := false;
end;

procedure set_ded_cut(e: ecount_t);
begin
  if !ded_valid | e < ded_cut then
    ded_valid := true;
    ded_cut := e;
  endif;
end;

-- a store ends: its written elements are the ones before its first lost element, each once,
-- and only its own failed read or its own abort loses an element
procedure finish(s: store_t);
var gap: boolean; first_lost: ecount_t;
begin
  gap := false;
  first_lost := ELEMS;
  for i: elem_t do
    if store_of(i) = s then
      assert (!(written[i] = 1 & dropped[i])) "element both written and dropped";
      assert (written[i] = 1 | dropped[i]) "element neither written nor dropped";
      if written[i] = 0 then gap := true; endif;
      assert (!(gap & written[i] = 1)) "element written after an unwritten one";
      if first_lost = ELEMS & dropped[i] then first_lost := i; endif;
    endif;
  end;
  if first_lost < ELEMS then
    assert (failed[first_lost] | aborted[s]) "store lost an element without a fault of its own";
  endif;
  done[s] := true;
  faulted[s] := first_lost < ELEMS;
end;

procedure flush();
begin
  for b: bank_t do
    for i: 0..QDEPTH-1 do
      if i < qcount[b] then undefine queue[b][i]; endif;
    end;
    qcount[b] := 0;
    for h: hidx_t do
      if h < hcount[b] then undefine hold[b][h]; endif;
      snoop[b].targets[h] := false;
    end;
    hcount[b] := 0;
  end;
  flushed := true;
  ded_valid := false;
  ded_cut := 0;
  abort_valid := false;
  abort_cut := 0;
  lost := false;
end;

startstate "reset"
begin
  configured := false;
  for s: store_t do
    ordered[s] := false;
    aborted[s] := false;
    done[s] := false;
    faulted[s] := false;
  end;
  defined := 0;
  pushed := 0;
  subs := 0;
  ded_valid := false;
  ded_cut := 0;
  abort_used := false;
  abort_valid := false;
  abort_cut := 0;
  abort_store := 0;
  lost := false;
  flushed := false;
  for b: bank_t do
    qcount[b] := 0;
    hcount[b] := 0;
    snoop[b].valid := false;
    snoop[b].word := 0;
    for h: half_t do snoop[b].data[h] := 0; end;
    for h: hidx_t do snoop[b].targets[h] := false; end;
    for w: word_t do
      ded[b][w] := false;
      for h: half_t do mem[b][w][h] := 0; end;
    end;
  end;
  for e: elem_t do
    written[e] := 0;
    dropped[e] := false;
    failed[e] := false;
    resolved[e] := false;
    skipped[e] := false;
  end;
end;

-- the stores: element 0 on bank 0 word 0 by symmetry, every later one anywhere; a partial
-- element writes the half of its own parity, so consecutive elements of one word overlap
-- only when one of them is full
ruleset b: bank_t; w: word_t; full: boolean do
  rule "element"
    !configured & defined < ELEMS & (defined > 0 | (b = 0 & w = 0))
  ==>
  begin
    script[defined].bank := b;
    script[defined].word := w;
    script[defined].full := full;
    script[defined].half := defined % HALVES;
    defined := defined + 1;
  end;
end;

ruleset b: bank_t; w: word_t; o0: boolean; o1: boolean do
  rule "stores defined, one word may fail its read"
    !configured & defined = ELEMS
  ==>
  begin
    ded[b][w] := true;
    ordered[0] := o0;
    ordered[1] := o1;
    configured := true;
  end;
end;

-- the second store's words follow the first's without waiting for it to finish, unless the
-- first is aborted or ordered; then it waits for the first to end without a fault. Ordered
-- words go when every earlier word of the sequence is written
rule "element enters its bank queue"
  configured & !flushed & pushed < ELEMS & qcount[script[pushed].bank] < QDEPTH &
  !aborted[store_of(pushed)] &
  (store_of(pushed) = 0 | (!aborted[0] & !ordered[0]) | (done[0] & !faulted[0]))
==>
var b: bank_t;
begin
  b := script[pushed].bank;
  queue[b][qcount[b]] := pushed;
  qcount[b] := qcount[b] + 1;
  pushed := pushed + 1;
end;

ruleset b: bank_t do
  rule "queue head"
    configured & qcount[b] > 0
  ==>
  var e: elem_t; n: hcount_t; match: boolean; merge: boolean; t: hidx_t; go: boolean;
  begin
    e := queue[b][0];
    match := false;
    for h: hidx_t do
      if h < hcount[b] & hold[b][h].word = script[e].word then match := true; endif;
    end;
    merge := false;
    if hcount[b] > 0 then
      t := hcount[b] - 1;
      merge := hold[b][t].word = script[e].word & hold[b][t].state != H_DEAD &
               hold[b][t].last + 1 = e & store_of(hold[b][t].first) = store_of(e) &
               !ded_valid & !abort_valid;
    endif;
    go := true;
    if cut_drops(e) then
      dropped[e] := true;
      if !(ded_valid & e >= ded_cut) then lost := true; endif;
    elsif merge then
      hold[b][t].last := e;
      for h: half_t do
        if script[e].full | h = script[e].half then
          hold[b][t].pend[h] := e + 1;
          hold[b][t].strb[h] := true;
        endif;
      end;
      if hold[b][t].state = H_READY then resolved[e] := true; endif;
      -- a word with a failed read is written whole once the store covers it
      if hold[b][t].state = H_BAD & covered(b, t) then
        hold[b][t].state := H_READY;
        resolve(b, t);
      endif;
    elsif match | hcount[b] = HOLD then
      go := false;
    else
      n := hcount[b];
      hold[b][n].word := script[e].word;
      hold[b][n].first := e;
      hold[b][n].last := e;
      for h: half_t do
        hold[b][n].base[h] := mem[b][script[e].word][h];
        hold[b][n].pend[h] := 0;
        hold[b][n].strb[h] := script[e].full | h = script[e].half;
        if hold[b][n].strb[h] then hold[b][n].pend[h] := e + 1; endif;
      end;
      if script[e].full then
        hold[b][n].state := H_READY;
        resolved[e] := true;
      else
        hold[b][n].state := H_READ;
      endif;
      snoop[b].targets[n] := false;
      hcount[b] := n + 1;
    endif;
    if go then
      for i: 0..QDEPTH-2 do
        if i + 1 < qcount[b] then queue[b][i] := queue[b][i + 1]; endif;
      end;
      qcount[b] := qcount[b] - 1;
      undefine queue[b][qcount[b]];
    endif;
  end;

  rule "read returns"
    configured & exists h: hidx_t do h < hcount[b] & hold[b][h].state = H_READ endexists
  ==>
  var f: hidx_t;
  begin
    -- reads return in bank order, the oldest first
    f := HOLD - 1;
    for h: hidx_t do
      if h < hcount[b] & hold[b][h].state = H_READ & h < f then f := h; endif;
    end;
    if ded[b][hold[b][f].word] & !covered(b, f) then
      -- the fault waits until no later element of the store can merge into the word
      hold[b][f].state := H_BAD;
    else
      hold[b][f].state := H_READY;
      for i: elem_t do
        if i >= hold[b][f].first & i <= hold[b][f].last then resolved[i] := true; endif;
      end;
    endif;
  end;

  rule "held word written"
    configured & hcount[b] > 0 & hold[b][0].state = H_READY &
    !behind_cut(hold[b][0].first) &
    (ordered[store_of(hold[b][0].first)] | hold[b][0].first <= commit_point()) &
    (!ordered[store_of(hold[b][0].first)] | earlier_written(hold[b][0].first)) &
    !(snoop[b].valid & snoop[b].word = hold[b][0].word)
  ==>
  begin
    -- the base is memory's value wherever the store writes nothing
    for h: half_t do
      assert (hold[b][0].strb[h] | hold[b][0].base[h] = mem[b][hold[b][0].word][h])
        "held base overtaken by a subordinate write";
    end;
    assert (seq_resolved(hold[b][0].first)) "written before an earlier element has its outcome";
    assert (!behind_cut(hold[b][0].last)) "held word carries bytes from both sides of a cut";
    assert (store_of(hold[b][0].first) = store_of(hold[b][0].last)) "held word spans two stores";
    for h: half_t do
      if hold[b][0].strb[h] then
        mem[b][hold[b][0].word][h] := hold[b][0].pend[h];
      endif;
    end;
    for i: elem_t do
      if i >= hold[b][0].first & i <= hold[b][0].last then
        assert (written[i] = 0) "element written twice";
        written[i] := written[i] + 1;
      endif;
    end;
    pop(b);
  end;

  rule "held word dropped"
    configured & hcount[b] > 0 &
    (hold[b][0].state = H_DEAD |
     ((hold[b][0].state = H_READY | hold[b][0].state = H_BAD) & cut_drops(hold[b][0].first)))
  ==>
  begin
    if hold[b][0].state != H_DEAD & !(ded_valid & hold[b][0].first >= ded_cut) then
      lost := true;
    endif;
    for i: elem_t do
      if i >= hold[b][0].first & i <= hold[b][0].last then dropped[i] := true; endif;
    end;
    pop(b);
  end;

  -- the oldest word without an outcome faults once sealed: a word follows it in the hold, the
  -- next element of its store went to another queue or cannot merge at its head, the word
  -- holds the last element of its store, or a cut lies after it
  rule "failed word sealed"
    configured & exists h: hidx_t do
      h < hcount[b] & hold[b][h].state = H_BAD &
      (forall g: hidx_t do g < h -> hold[b][g].state = H_READY endforall) &
      !cut_drops(hold[b][h].first) &
      (h + 1 < hcount[b] | ded_valid | abort_valid | (hold[b][h].last + 1) % PER_STORE = 0 |
       (pushed > hold[b][h].last + 1 &
        !(qcount[b] > 0 & queue[b][0] = hold[b][h].last + 1 &
          script[hold[b][h].last + 1].word = hold[b][h].word)))
    endexists
  ==>
  var f: hidx_t; n: ecount_t;
  begin
    f := HOLD - 1;
    for h: hidx_t do
      if h < hcount[b] & hold[b][h].state = H_BAD & h < f then f := h; endif;
    end;
    -- the store's own next element never merges into a word that faults
    n := hold[b][f].last + 1;
    assert (f + 1 < hcount[b] | ded_valid | abort_valid | n % PER_STORE = 0 |
            script[n].bank != b | script[n].word != hold[b][f].word)
      "failed word sealed while the next element can still cover it";
    hold[b][f].state := H_DEAD;
    set_ded_cut(n);
    for i: elem_t do
      if i >= hold[b][f].first & i <= hold[b][f].last then
        dropped[i] := true;
        failed[i] := true;
      endif;
    end;
  end;

  rule "subordinate write reaches the held bases"
    configured & snoop[b].valid
  ==>
  begin
    for h: hidx_t do
      if h < hcount[b] & snoop[b].targets[h] & hold[b][h].word = snoop[b].word then
        for x: half_t do hold[b][h].base[x] := snoop[b].data[x]; end;
      endif;
      snoop[b].targets[h] := false;
    end;
    snoop[b].valid := false;
  end;
end;

ruleset b: bank_t; w: word_t; full: boolean; x: half_t do
  rule "subordinate write"
    configured & subs < SUBS & !snoop[b].valid & !ded[b][w] & (!full | x = 0)
  ==>
  begin
    subs := subs + 1;
    for h: half_t do
      if full | h = x then mem[b][w][h] := ELEMS + subs; endif;
    end;
    -- every word read before this write gets the write two steps later
    snoop[b].valid := true;
    snoop[b].word := w;
    for h: half_t do snoop[b].data[h] := mem[b][w][h]; end;
    for h: hidx_t do
      snoop[b].targets[h] := h < hcount[b] & hold[b][h].word = w;
    end;
  end;
end;

-- the watchdog counts only for the oldest instruction, so the second store is aborted only
-- after the first has retired; the abort drops the elements not yet in a bank queue
ruleset s: store_t do
  rule "watchdog abort"
    configured & !flushed & !abort_used & !done[s] & (s = 0 | (done[0] & !faulted[0]))
  ==>
  begin
    abort_cut := commit_point();
    abort_used := true;
    aborted[s] := true;
    abort_valid := true;
    abort_store := s;
    lost := false;
    for i: elem_t do
      if store_of(i) = s & i >= pushed then
        dropped[i] := true;
        skipped[i] := true;
      endif;
    end;
    if pushed < (s + 1) * PER_STORE then pushed := (s + 1) * PER_STORE; endif;
  end;
end;

-- the bank queues see a dropped word of the aborted store at any time after the cut
rule "abort cut finds a word of its store"
  abort_valid & !lost & store_lost_word(abort_store, abort_cut)
==>
begin
  lost := true;
end;

rule "abort cut that dropped a word cuts every later word"
  abort_valid & lost
==>
begin
  set_ded_cut(abort_cut);
  abort_valid := false;
  lost := false;
end;

rule "abort cut ends"
  abort_valid & !lost & !store_words_left(abort_store)
==>
begin
  abort_valid := false;
end;

-- the aborted store completes only once its cut has ended or dropped a word
ruleset s: store_t do
  rule "store completes"
    configured & !flushed & !done[s] & (s = 0 | done[0]) &
    pushed >= (s + 1) * PER_STORE & !store_words_left(s) &
    !(abort_valid & abort_store = s)
  ==>
  begin
    finish(s);
    if faulted[s] then
      for i: elem_t do
        if store_of(i) > s then
          assert (written[i] = 0) "younger store written before an older store's fault";
        endif;
      end;
      flush();
    endif;
  end;
end;

rule "finished"
  flushed | done[STORES - 1]
==>
begin
end;

invariant "no held word spans a cut"
  forall b: bank_t do forall h: hidx_t do
    h >= hcount[b] |
    ((!ded_valid | hold[b][h].first >= ded_cut | hold[b][h].last < ded_cut) &
     (!abort_valid | hold[b][h].first >= abort_cut | hold[b][h].last < abort_cut))
  endforall endforall;

invariant "a younger store writes only behind a clean older one"
  forall i: elem_t do
    written[i] = 0 | store_of(i) = 0 |
    forall j: elem_t do store_of(j) = 0 -> resolved[j] endforall
  endforall;

-- held words of one store across two banks: reads run ahead, writes wait for the
-- commit point, a double-bit error or an abort cuts the store, the subordinate
-- port writes any word in any step and reaches held bases two steps late

const
  ELEMS: 3;
  BANKS: 2;
  WORDS: 2;
  HALVES: 2;
  HOLD: 2;
  QDEPTH: 2;
  SUBS: 1;

type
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
    -- a subordinate write reported late still has to reach this base
    snoop: boolean;
  end;

  snoop_r: record
    valid: boolean;
    word: word_t;
    data: array [half_t] of value_t;
    targets: array [hidx_t] of boolean;
  end;

var
  configured: boolean;
  ordered: boolean;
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
  cut_valid: boolean;
  cut: ecount_t;
  aborted: boolean;
  -- ghost: each element's outcome
  written: array [elem_t] of 0..2;
  dropped: array [elem_t] of boolean;
  resolved: array [elem_t] of boolean;

function seq_resolved(e: ecount_t): boolean;
begin
  for i: elem_t do
    if i < e & !resolved[i] then return false; endif;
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

-- first element without an outcome, the store's commit point
function commit_point(): ecount_t;
var p: ecount_t;
begin
  p := ELEMS;
  for i: elem_t do
    if p = ELEMS & !resolved[i] then p := i; endif;
  end;
  if cut_valid & cut < p then p := cut; endif;
  return p;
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

procedure set_cut(e: ecount_t);
begin
  if !cut_valid | e < cut then
    cut_valid := true;
    cut := e;
  endif;
end;

startstate "reset"
begin
  configured := false;
  ordered := false;
  defined := 0;
  pushed := 0;
  subs := 0;
  cut_valid := false;
  cut := 0;
  aborted := false;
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
    resolved[e] := false;
  end;
end;

-- the store: element 0 on bank 0 word 0 by symmetry, every later one anywhere; a partial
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

ruleset b: bank_t; w: word_t; o: boolean do
  rule "store defined, one word may fail its read"
    !configured & defined = ELEMS
  ==>
  begin
    ded[b][w] := true;
    ordered := o;
    configured := true;
  end;
end;

rule "element enters its bank queue"
  configured & pushed < ELEMS & qcount[script[pushed].bank] < QDEPTH &
  !aborted & !cut_valid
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
               hold[b][t].last + 1 = e & !cut_valid;
    endif;
    go := true;
    if cut_valid & e >= cut then
      dropped[e] := true;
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
      hold[b][n].snoop := false;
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
      -- the fault waits until no later element can merge into the word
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
    !(cut_valid & hold[b][0].first >= cut) &
    hold[b][0].first <= commit_point() &
    (!ordered | earlier_written(hold[b][0].first)) &
    !(snoop[b].valid & snoop[b].word = hold[b][0].word)
  ==>
  begin
    -- the base is memory's value wherever the store writes nothing
    for h: half_t do
      assert (hold[b][0].strb[h] | hold[b][0].base[h] = mem[b][hold[b][0].word][h])
        "held base overtaken by a subordinate write";
    end;
    assert (seq_resolved(hold[b][0].first)) "written before an earlier element has its outcome";
    assert (!cut_valid | hold[b][0].last < cut) "held word carries bytes from both sides of the cut";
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
     ((hold[b][0].state = H_READY | hold[b][0].state = H_BAD) & cut_valid &
      hold[b][0].first >= cut))
  ==>
  begin
    for i: elem_t do
      if i >= hold[b][0].first & i <= hold[b][0].last then dropped[i] := true; endif;
    end;
    pop(b);
  end;

  -- the oldest word without an outcome faults once sealed: a word follows it in the hold, the
  -- next element went to another queue or cannot merge at its head, the word holds the last
  -- element, or a cut lies after it
  rule "failed word sealed"
    configured & exists h: hidx_t do
      h < hcount[b] & hold[b][h].state = H_BAD &
      (forall g: hidx_t do g < h -> hold[b][g].state = H_READY endforall) &
      !(cut_valid & hold[b][h].first >= cut) &
      (h + 1 < hcount[b] | cut_valid | hold[b][h].last + 1 = ELEMS |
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
    assert (f + 1 < hcount[b] | cut_valid | n = ELEMS |
            script[n].bank != b | script[n].word != hold[b][f].word)
      "failed word sealed while the next element can still cover it";
    hold[b][f].state := H_DEAD;
    set_cut(n);
    for i: elem_t do
      if i >= hold[b][f].first & i <= hold[b][f].last then dropped[i] := true; endif;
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

rule "watchdog abort"
  configured & !aborted
==>
begin
  aborted := true;
  set_cut(commit_point());
end;

rule "store complete"
  configured & (pushed = ELEMS | aborted | cut_valid) &
  forall b: bank_t do qcount[b] = 0 & hcount[b] = 0 & !snoop[b].valid endforall
==>
begin
end;

-- a finished store has written a prefix of its elements, each once, and nothing from the cut on
invariant "store ends at one element"
  !configured |
  (exists b: bank_t do qcount[b] > 0 | hcount[b] > 0 endexists) |
  (pushed < ELEMS & !aborted & !cut_valid) |
  forall i: elem_t do
    (written[i] = 1 -> forall j: elem_t do j < i -> written[j] = 1 endforall) &
    (!aborted & !cut_valid -> written[i] = 1) &
    (cut_valid & i >= cut -> written[i] = 0) &
    !(written[i] = 1 & dropped[i])
  endforall;

invariant "no held word spans the cut"
  forall b: bank_t do forall h: hidx_t do
    h >= hcount[b] | !cut_valid | hold[b][h].first >= cut | hold[b][h].last < cut
  endforall endforall;

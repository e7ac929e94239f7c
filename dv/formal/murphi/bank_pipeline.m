const
  PERIOD: 4;
  VREQS: 3;
  SREQS: 2;
  QDEPTH: 2;
  CREDITS: 2;
  WORDS: 2;
  HALVES: 2;
  HOLD: 2;

type
  word_t: 0..WORDS-1;
  half_t: 0..HALVES-1;
  cycle_t: 0..PERIOD-1;
  vid_t: 0..VREQS-1;
  vcount_t: 0..VREQS;
  sid_t: 0..SREQS-1;
  scount_t: 0..SREQS;
  qcount_t: 0..QDEPTH;
  qindex_t: 0..QDEPTH-1;
  credit_t: 0..CREDITS;
  value_t: 0..VREQS+SREQS;
  hindex_t: 0..HOLD-1;
  hcount_t: 0..HOLD;

  kind_t: enum { R_READ, R_PART, R_FULL };
  source_t: enum { FROM_VECTOR, FROM_SUB };

  request_r: record
    kind: kind_t;
    word: word_t;
    half: half_t;
  end;

  word_data_t: array [half_t] of value_t;

  -- P_BYPASS: a read that matched a held word whose own read had not returned
  stage_kind_t: enum { P_READ, P_BYPASS, P_RMW };

  -- fill: the read of a partial store word into the store hold
  stage_r: record
    valid: boolean;
    source: source_t;
    kind: stage_kind_t;
    fill: boolean;
    word: word_t;
    data: word_data_t;
  end;

  hold_state_t: enum { H_READ, H_READY };

  -- a store word held on the vector side: memory's base apart from the pending bytes
  hold_r: record
    state: hold_state_t;
    word: word_t;
    base: word_data_t;
    pend: array [half_t] of boolean;
    data: word_data_t;
  end;

  -- a subordinate write to the SRAM, reported to the vector side two cycles later
  report_r: record
    valid: boolean;
    word: word_t;
    data: word_data_t;
  end;

  merge_r: record
    valid: boolean;
    ready: boolean;
    age: 0..1;
    word: word_t;
    data: word_data_t;
    mask: array [half_t] of boolean;
    vector: boolean;
  end;

var
  configured: boolean;
  cycle: cycle_t;
  vscript: array [vid_t] of request_r;
  vnext: vcount_t;
  queue: array [qindex_t] of vid_t;
  qcount: qcount_t;
  credits: credit_t;
  held: credit_t;
  sscript: array [sid_t] of request_r;
  snext: scount_t;
  spending: boolean;
  sub_wait: 0..1;
  pipe: array [0..1] of stage_r;
  merge: merge_r;
  mem: array [word_t] of word_data_t;
  hold: array [hindex_t] of hold_r;
  hcount: hcount_t;
  report: array [0..1] of report_r;
  -- the subordinate's write to the SRAM in this cycle, reported from the next
  written: report_r;

  -- ghost: the word as linearized at each grant
  truth: array [word_t] of word_data_t;

function vector_value(k: vid_t): value_t;
begin
  return k + 1;
end;

function sub_value(k: sid_t): value_t;
begin
  return VREQS + k + 1;
end;

function holds(w: word_t): boolean;
begin
  return merge.valid & merge.word = w;
end;

-- a subordinate request can use this cycle, leaving aside who owns the cycle
function servable(r: request_r): boolean;
begin
  return r.kind != R_PART | !merge.valid | merge.word = r.word;
end;

function partial(n: hindex_t): boolean;
begin
  return !(hold[n].pend[0] & hold[n].pend[1]);
end;

-- a store word of the vector side holds word w
function in_hold(w: word_t): boolean;
begin
  return exists n: hindex_t do n < hcount & hold[n].word = w end;
end;

-- a subordinate write to w is in the SRAM and not yet in the held bases
function reported(w: word_t): boolean;
begin
  return exists d: 0..1 do report[d].valid & report[d].word = w end;
end;

-- the head of the hold may be written: a partial word waits while the subordinate
-- holds its word or has written it in the two cycles before
function head_writable(): boolean;
begin
  return hcount > 0 & hold[0].state = H_READY &
    !(partial(0) & (holds(hold[0].word) | reported(hold[0].word)));
end;

procedure clear_stage(n: 0..1);
begin
  pipe[n].valid := false;
  undefine pipe[n].source;
  undefine pipe[n].kind;
  undefine pipe[n].fill;
  undefine pipe[n].word;
  undefine pipe[n].data;
end;

procedure clear_report(var r: report_r);
begin
  r.valid := false;
  undefine r.word;
  undefine r.data;
end;

procedure free_merge();
begin
  merge.valid := false;
  merge.ready := false;
  merge.vector := false;
  undefine merge.age;
  undefine merge.word;
  undefine merge.data;
  for h: half_t do
    merge.mask[h] := false;
  endfor;
end;

procedure sram_write(w: word_t; src: source_t);
begin
  mem[w] := truth[w];
  if src = FROM_SUB then
    assert !written.valid "two subordinate writes in one cycle";
    written.valid := true;
    written.word := w;
    written.data := truth[w];
  endif;
end;

procedure write_half(w: word_t; h: half_t; v: value_t);
begin
  truth[w][h] := v;
  if holds(w) then
    merge.data[h] := v;
    merge.mask[h] := true;
  endif;
end;

-- one grant on the bank, SRAM access in stage 0; vector requests here are reads
procedure serve(r: request_r; src: source_t; v: value_t; fill: boolean);
var
  w: word_t;
begin
  w := r.word;
  switch r.kind
  case R_READ:
    pipe[0].valid := true;
    pipe[0].source := src;
    pipe[0].fill := fill;
    pipe[0].word := w;
    if holds(w) & !merge.ready then
      pipe[0].kind := P_BYPASS;
    elsif holds(w) then
      pipe[0].kind := P_READ;
      pipe[0].data := merge.data;
    else
      assert mem[w] = truth[w] "SRAM read misses a write held in the merge register";
      pipe[0].kind := P_READ;
      pipe[0].data := mem[w];
    endif;
    if pipe[0].kind = P_READ then
      assert pipe[0].data = truth[w] "read returns a word other than the latest";
    endif;
  case R_FULL:
    for h: half_t do
      write_half(w, h, v);
    endfor;
    if !holds(w) then
      sram_write(w, src);
    endif;
  case R_PART:
    if !holds(w) then
      assert !merge.valid "partial write granted with the merge register busy";
      merge.valid := true;
      merge.ready := false;
      merge.word := w;
      pipe[0].valid := true;
      pipe[0].source := src;
      pipe[0].kind := P_RMW;
      pipe[0].fill := false;
      pipe[0].word := w;
      pipe[0].data := mem[w];
    endif;
    write_half(w, r.half, v);
  endswitch;
end;

-- the head of the hold is written whole, its base under its pending bytes
procedure write_head(var value: word_data_t);
var
  w: word_t;
begin
  w := hold[0].word;
  for h: half_t do
    if hold[0].pend[h] then
      value[h] := hold[0].data[h];
    else
      assert hold[0].base[h] = truth[w][h] "held word written over a newer value";
      value[h] := hold[0].base[h];
    endif;
  endfor;
  for h: half_t do
    write_half(w, h, value[h]);
  endfor;
  if holds(w) then
    merge.vector := true;
  else
    sram_write(w, FROM_VECTOR);
  endif;
  for n: hindex_t do
    if n + 1 < hcount then
      hold[n] := hold[n + 1];
    endif;
  endfor;
  hcount := hcount - 1;
  undefine hold[hcount];
end;

procedure add_held(w: word_t; s: hold_state_t; full: boolean; v: value_t);
begin
  hold[hcount].state := s;
  hold[hcount].word := w;
  for h: half_t do
    hold[hcount].pend[h] := full | h = 0;
  endfor;
  hold[hcount].data[0] := v;
  if full then
    hold[hcount].data[1] := v;
  endif;
  hcount := hcount + 1;
end;

procedure pop_queue();
begin
  for n: qindex_t do
    if n + 1 < qcount then
      queue[n] := queue[n + 1];
    endif;
  endfor;
  qcount := qcount - 1;
  undefine queue[qcount];
end;

startstate "reset"
  configured := false;
  cycle := 0;
  undefine vscript;
  vnext := 0;
  undefine queue;
  qcount := 0;
  credits := CREDITS;
  held := 0;
  undefine sscript;
  snext := 0;
  spending := false;
  sub_wait := 0;
  clear_stage(0);
  clear_stage(1);
  free_merge();
  undefine hold;
  hcount := 0;
  clear_report(report[0]);
  clear_report(report[1]);
  clear_report(written);
  for w: word_t do
    for h: half_t do
      mem[w][h] := 0;
      truth[w][h] := 0;
    endfor;
  endfor;
end;

-- traffic: vector requests are loads and store words, partial ones in the low half;
-- subordinate partial writes use the high half

ruleset k: kind_t; w: word_t do
  rule "vector request"
    !configured & vnext < VREQS & (vnext > 0 | w = 0)
  ==>
  begin
    vscript[vnext].kind := k;
    vscript[vnext].word := w;
    vscript[vnext].half := 0;
    vnext := vnext + 1;
  end;

  rule "subordinate request"
    !configured & vnext = VREQS & snext < SREQS
  ==>
  begin
    sscript[snext].kind := k;
    sscript[snext].word := w;
    sscript[snext].half := 1;
    snext := snext + 1;
    if snext = SREQS then
      vnext := 0;
      snext := 0;
      configured := true;
    endif;
  end;
end;

ruleset varrive: boolean; sarrive: boolean; release: boolean do
  rule "cycle"
    configured &
    (varrive -> (vnext < VREQS & qcount < QDEPTH &
      (vscript[vnext].kind != R_READ | credits > 0))) &
    (sarrive -> (snext < SREQS & !spending)) &
    (release -> held > 0)
  ==>
  var
    used: boolean;
    sub_used: boolean;
    own_writeback: boolean;
    k: vid_t;
    r: request_r;
    room: boolean;
    conflict: boolean;
    want_read: boolean;
    write_ok: boolean;
    load_ok: boolean;
    forward_ok: boolean;
    vector_want: boolean;
    taken: boolean;
    forwarded: boolean;
    value: word_data_t;
    found: boolean;
  begin
    -- response stage
    if pipe[1].valid then
      switch pipe[1].kind
      case P_RMW:
        assert holds(pipe[1].word) & !merge.ready "read-modify-write data returns to no register";
        for h: half_t do
          if !merge.mask[h] then
            merge.data[h] := pipe[1].data[h];
          endif;
        endfor;
        merge.ready := true;
        merge.age := 0;
      case P_BYPASS:
        assert holds(pipe[1].word) & merge.ready "read served from a held word that has gone";
        assert merge.data = truth[pipe[1].word] "bypassed read returns a stale word";
        pipe[1].data := merge.data;
      else
      endswitch;
      if pipe[1].kind != P_RMW & pipe[1].fill then
        found := false;
        for n: hindex_t do
          if n < hcount & hold[n].state = H_READ & hold[n].word = pipe[1].word then
            assert !found "two held words wait for one read";
            found := true;
            hold[n].state := H_READY;
            hold[n].base := pipe[1].data;
          endif;
        endfor;
        assert found "store read returns to no held word";
      elsif pipe[1].kind != P_RMW & pipe[1].source = FROM_VECTOR then
        assert held < CREDITS "load data finds no hold-buffer space";
        held := held + 1;
      endif;
    endif;
    pipe[1] := pipe[0];
    clear_stage(0);

    -- register file write behind the barrier
    if release then
      held := held - 1;
      credits := credits + 1;
    endif;

    used := false;
    sub_used := false;
    taken := false;
    forwarded := false;

    -- what the vector side can do: read a partial store word into the hold, write the
    -- head of the hold, or read for a load; a request for a held word waits
    room := hcount < HOLD;
    want_read := false;
    load_ok := false;
    forward_ok := false;
    if qcount > 0 then
      r := vscript[queue[0]];
      conflict := in_hold(r.word);
      want_read := r.kind = R_PART & !conflict & room;
      load_ok := r.kind = R_READ & !conflict;
      -- a partial word held only by the partial head takes the head's written value
      forward_ok := r.kind = R_PART & hcount > 0 & hold[0].state = H_READY & partial(0) &
        hold[0].word = r.word &
        !(exists n: hindex_t do n > 0 & n < hcount & hold[n].word = r.word end);
    endif;
    write_ok := head_writable();
    vector_want := want_read | write_ok | load_ok;

    -- subordinate slot
    if cycle = 0 & spending then
      if servable(sscript[snext - 1]) then
        serve(sscript[snext - 1], FROM_SUB, sub_value(snext - 1), false);
        spending := false;
        sub_wait := 0;
        used := true;
        sub_used := true;
      else
        assert sub_wait = 0 "subordinate request misses two slots";
        sub_wait := 1;
      endif;
    endif;

    -- write-back of the subordinate's held word, one cycle after its read data is merged
    own_writeback := false;
    if !used & merge.valid & merge.ready then
      if merge.age = 0 then
        merge.age := 1;
      elsif merge.vector | cycle = 0 | !vector_want then
        assert merge.data = truth[merge.word] "write-back loses a merged write";
        own_writeback := merge.vector;
        sram_write(merge.word, FROM_SUB);
        sub_used := !own_writeback;
        free_merge();
        used := true;
      endif;
    endif;

    -- vector side: a store word's read goes before a write of the hold, a load comes last
    if !used & want_read then
      k := queue[0];
      r.kind := R_READ;
      serve(r, FROM_VECTOR, vector_value(k), true);
      add_held(r.word, H_READ, false, vector_value(k));
      pop_queue();
      taken := true;
      used := true;
    elsif !used & head_writable() then
      write_head(value);
      used := true;
      if forward_ok then
        k := queue[0];
        add_held(r.word, H_READY, false, vector_value(k));
        hold[hcount - 1].base := value;
        pop_queue();
        taken := true;
        forwarded := true;
        cover "a partial word takes the written value of its word" forwarded;
      endif;
    elsif !used & load_ok then
      k := queue[0];
      serve(r, FROM_VECTOR, vector_value(k), false);
      pop_queue();
      taken := true;
      used := true;
    endif;

    -- a full store word enters behind any held copy, without a bank cycle
    if !taken & qcount > 0 & room then
      if vscript[queue[0]].kind = R_FULL then
        k := queue[0];
        add_held(vscript[k].word, H_READY, true, vector_value(k));
        pop_queue();
      endif;
    endif;

    -- the vector side loses the bank only to the slot owner or its own write-back
    assert !vector_want | !sub_used | cycle = 0 "subordinate traffic takes a vector cycle";
    assert !vector_want | used "vector request stalls with the bank idle";

    -- subordinate writes reach the held bases two cycles after the SRAM; the base of a
    -- full word is never used, and a forwarded word already has the latest value
    if report[1].valid then
      for n: hindex_t do
        if n < hcount & hold[n].state = H_READY & hold[n].word = report[1].word & partial(n) &
           !(forwarded & n = hcount - 1) then
          hold[n].base := report[1].data;
        endif;
      endfor;
    endif;
    report[1] := report[0];
    report[0] := written;
    clear_report(written);

    -- arrivals
    if varrive then
      if vscript[vnext].kind = R_READ then
        credits := credits - 1;
      endif;
      queue[qcount] := vnext;
      qcount := qcount + 1;
      vnext := vnext + 1;
    endif;
    if sarrive then
      spending := true;
      snext := snext + 1;
    endif;

    cycle := (cycle + 1) % PERIOD;
  end;
end;

rule "traffic complete"
  configured & vnext = VREQS & qcount = 0 & snext = SREQS & !spending &
  !pipe[0].valid & !pipe[1].valid & !merge.valid & held = 0 & hcount = 0
==>
begin
end;

invariant "credits account for every load"
  !configured | credits + held +
    (pipe[0].valid & pipe[0].kind != P_RMW & pipe[0].source = FROM_VECTOR & !pipe[0].fill ? 1 : 0) +
    (pipe[1].valid & pipe[1].kind != P_RMW & pipe[1].source = FROM_VECTOR & !pipe[1].fill ? 1 : 0) +
    (qcount > 0 & vscript[queue[0]].kind = R_READ ? 1 : 0) +
    (qcount > 1 & vscript[queue[1]].kind = R_READ ? 1 : 0) = CREDITS;

invariant "memory equals the linearized contents when no word is held"
  merge.valid | forall w: word_t do mem[w] = truth[w] end;


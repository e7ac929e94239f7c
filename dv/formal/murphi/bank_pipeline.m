const
  PERIOD: 4;
  VREQS: 3;
  SREQS: 2;
  QDEPTH: 2;
  CREDITS: 2;
  WORDS: 2;
  HALVES: 2;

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

  stage_r: record
    valid: boolean;
    source: source_t;
    kind: stage_kind_t;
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

-- a request can use this cycle, leaving aside who owns the cycle
function servable(r: request_r): boolean;
begin
  return r.kind != R_PART | !merge.valid | merge.word = r.word;
end;

-- a subordinate partial write that has missed its slot keeps the vector side
-- from starting another read-modify-write
function vector_servable(r: request_r): boolean;
begin
  return servable(r) &
    !(r.kind = R_PART & !holds(r.word) & spending & sub_wait = 1);
end;

procedure clear_stage(n: 0..1);
begin
  pipe[n].valid := false;
  undefine pipe[n].source;
  undefine pipe[n].kind;
  undefine pipe[n].word;
  undefine pipe[n].data;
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

procedure write_half(w: word_t; h: half_t; v: value_t);
begin
  truth[w][h] := v;
  if holds(w) then
    merge.data[h] := v;
    merge.mask[h] := true;
  endif;
end;

-- one grant on the bank, SRAM access in stage 0
procedure serve(r: request_r; src: source_t; v: value_t);
var
  w: word_t;
begin
  w := r.word;
  switch r.kind
  case R_READ:
    pipe[0].valid := true;
    pipe[0].source := src;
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
      mem[w] := truth[w];
    endif;
    if src = FROM_VECTOR & holds(w) then
      merge.vector := true;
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
      pipe[0].word := w;
      pipe[0].data := mem[w];
    endif;
    write_half(w, r.half, v);
    if src = FROM_VECTOR then
      merge.vector := true;
    endif;
  endswitch;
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
  for w: word_t do
    for h: half_t do
      mem[w][h] := 0;
      truth[w][h] := 0;
    endfor;
  endfor;
end;

-- traffic: vector partial writes use the low half, subordinate ones the high half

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
    head_ready: boolean;
    own_writeback: boolean;
    k: vid_t;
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
      else
      endswitch;
      if pipe[1].kind != P_RMW & pipe[1].source = FROM_VECTOR then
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
    head_ready := qcount > 0 & vector_servable(vscript[queue[0]]);

    -- subordinate slot
    if cycle = 0 & spending then
      if servable(sscript[snext - 1]) then
        serve(sscript[snext - 1], FROM_SUB, sub_value(snext - 1));
        spending := false;
        sub_wait := 0;
        used := true;
        sub_used := true;
      else
        assert sub_wait = 0 "subordinate request misses two slots";
        sub_wait := 1;
      endif;
    endif;

    -- write-back of the held word, one cycle after its read data is merged
    own_writeback := false;
    if !used & merge.valid & merge.ready then
      if merge.age = 0 then
        merge.age := 1;
      elsif merge.vector | cycle = 0 | !head_ready then
        assert merge.data = truth[merge.word] "write-back loses a merged write";
        mem[merge.word] := merge.data;
        own_writeback := merge.vector;
        sub_used := !merge.vector;
        free_merge();
        used := true;
      endif;
    endif;

    -- vector side, oldest request first
    if !used & head_ready then
      k := queue[0];
      serve(vscript[k], FROM_VECTOR, vector_value(k));
      for n: qindex_t do
        if n + 1 < qcount then
          queue[n] := queue[n + 1];
        endif;
      endfor;
      qcount := qcount - 1;
      undefine queue[qcount];
      used := true;
    endif;

    -- the vector side loses the bank only to the slot owner or its own write-back
    assert !head_ready | !sub_used | cycle = 0 "subordinate traffic takes a vector cycle";
    assert !head_ready | used "vector request stalls with the bank idle";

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
  !pipe[0].valid & !pipe[1].valid & !merge.valid & held = 0
==>
begin
end;

invariant "credits account for every load"
  !configured | credits + held +
    (pipe[0].valid & pipe[0].kind != P_RMW & pipe[0].source = FROM_VECTOR ? 1 : 0) +
    (pipe[1].valid & pipe[1].kind != P_RMW & pipe[1].source = FROM_VECTOR ? 1 : 0) +
    (qcount > 0 & vscript[queue[0]].kind = R_READ ? 1 : 0) +
    (qcount > 1 & vscript[queue[1]].kind = R_READ ? 1 : 0) = CREDITS;

invariant "memory equals the linearized contents when no word is held"
  merge.valid | forall w: word_t do mem[w] = truth[w] end;

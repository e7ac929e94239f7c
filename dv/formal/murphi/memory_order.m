const
  INSNS: 2;
  ELEMS: 2;
  WORDS: 2;
  HALVES: 2;
  BANKS: 2;
  QDEPTH: 2;
  SLOTS: 2;
  SUB_VALUE: 5;

type
  insn_t: 0..INSNS-1;
  elem_t: 0..ELEMS-1;
  count_t: 0..ELEMS;
  word_t: 0..WORDS-1;
  half_t: 0..HALVES-1;
  bank_t: 0..BANKS-1;
  slot_t: 0..SLOTS-1;
  qcount_t: 0..QDEPTH;
  qindex_t: 0..QDEPTH-1;
  value_t: 0..SUB_VALUE;
  writes_t: 0..3;

  kind_t: enum { K_LOAD, K_STORE, K_ORDERED };
  span_t: enum { S_LOW, S_HIGH, S_WORD };

  -- P_CORE: not yet offered on the issue channel
  phase_t: enum { P_SETUP, P_CORE, P_BUFFER, P_WINDOW, P_RETIRED };

  -- E_MERGED: store bytes sit in the merge register, not yet performed
  -- E_READ: load read granted, response in flight
  elem_state_t: enum { E_PENDING, E_SDQ, E_QUEUED, E_MERGED, E_READ, E_HELD, E_DONE, E_FAULT, E_DROP };

  elem_r: record
    word: word_t;
    span: span_t;
    state: elem_state_t;
    slot: slot_t;
  end;

  insn_r: record
    kind: kind_t;
    phase: phase_t;
    vstart: count_t;
    aborted: boolean;
    elems: array [elem_t] of elem_r;
  end;

  entry_r: record
    insn: insn_t;
    elem: elem_t;
  end;

  queue_r: record
    count: qcount_t;
    entries: array [qindex_t] of entry_r;
  end;

  merge_r: record
    valid: boolean;
    word: word_t;
    rdata: array [half_t] of value_t;
    data: array [half_t] of value_t;
    vmask: array [half_t] of boolean;
    smask: array [half_t] of boolean;
    owner: insn_t;
    velems: array [elem_t] of boolean;
  end;

  response_r: record
    valid: boolean;
    slot: slot_t;
    dbe: boolean;
    data: array [half_t] of value_t;
  end;

  slot_state_t: enum { H_FREE, H_WAIT, H_FULL, H_DRAIN };

  slot_r: record
    state: slot_state_t;
    insn: insn_t;
    elem: elem_t;
  end;

  sub_state_t: enum { B_IDLE, B_MERGED, B_DONE };

  -- an AXI store of one two-beat burst, on its own
  address_state_t: enum { A_IDLE, A_VALID, A_TAKEN };
  burst_state_t: enum { X_OPEN, X_FAULT, X_DONE };

  axi_r: record
    address: address_state_t;
    wvalid: boolean;
    sent: 0..2;
    strobed: 0..2;
    zero_strobes: boolean;
    stalled: boolean;
    stall_left: boolean;
    response: boolean;
    quarantine: boolean;
    store: burst_state_t;
  end;

  sub_r: record
    state: sub_state_t;
  end;

var
  split_banks: boolean;
  axi_mode: boolean;
  axi: axi_r;
  insns: array [insn_t] of insn_r;
  queues: array [bank_t] of queue_r;
  merges: array [bank_t] of merge_r;
  responses: array [bank_t] of response_r;
  slots: array [slot_t] of slot_r;
  sub: sub_r;
  mem: array [word_t] of array [half_t] of value_t;
  disturb_left: 0..1;
  setup_next: 0..INSNS;

  -- ghost state
  store_writes: array [insn_t] of array [elem_t] of writes_t;
  vrf_writes: array [insn_t] of array [elem_t] of writes_t;
  last_sub: array [word_t] of array [half_t] of boolean;

-- helpers

function bank_of(w: word_t): bank_t;
begin
  if split_banks then
    return w;
  else
    return 0;
  endif;
end;

function covers(s: span_t; h: half_t): boolean;
begin
  return s = S_WORD | (s = S_LOW & h = 0) | (s = S_HIGH & h = 1);
end;

function is_store(i: insn_t): boolean;
begin
  return insns[i].phase != P_SETUP & insns[i].kind != K_LOAD;
end;

function value_of(i: insn_t; e: elem_t): value_t;
begin
  return i * ELEMS + e + 1;
end;

function faulted(i: insn_t): boolean;
begin
  return exists e: elem_t do insns[i].elems[e].state = E_FAULT end;
end;

function checked(i: insn_t): boolean;
begin
  if insns[i].phase = P_RETIRED then
    return true;
  endif;
  if insns[i].phase != P_WINDOW then
    return false;
  endif;
  if is_store(i) then
    return forall e: elem_t do insns[i].elems[e].state = E_DONE end;
  else
    return forall e: elem_t do
      insns[i].elems[e].state = E_HELD | insns[i].elems[e].state = E_DONE end;
  endif;
end;

-- no older memory instruction is unchecked
function barrier_clear(i: insn_t): boolean;
begin
  return forall j: insn_t do j >= i | checked(j) end;
end;

function oldest(i: insn_t): boolean;
begin
  return insns[i].phase = P_WINDOW &
    forall j: insn_t do j >= i | insns[j].phase = P_RETIRED end;
end;

function agu_turn(i: insn_t): boolean;
begin
  return insns[i].phase = P_WINDOW & !insns[i].aborted &
    (forall j: insn_t do j >= i | insns[j].phase = P_RETIRED |
      forall e: elem_t do insns[j].elems[e].state != E_PENDING end end) &
    !faulted(i);
end;

-- lowest element still waiting for the AGU
function agu_elem(i: insn_t): count_t;
var
  n: count_t;
begin
  n := ELEMS;
  for e: elem_t do
    if n = ELEMS & insns[i].elems[e].state = E_PENDING then
      n := e;
    endif;
  endfor;
  return n;
end;

-- a store element can no longer fault
function safe(i: insn_t; e: elem_t): boolean;
begin
  return insns[i].elems[e].state = E_DONE | insns[i].elems[e].state = E_MERGED;
end;

-- the merge register of bank b may write back
function released(b: bank_t): boolean;
var
  i: insn_t;
begin
  if !exists e: elem_t do merges[b].velems[e] end then
    return true;
  endif;
  i := merges[b].owner;
  return forall e: elem_t do
    forall f: elem_t do
      !merges[b].velems[e] | f >= e | merges[b].velems[f] |
      (insns[i].kind = K_ORDERED & insns[i].elems[f].state = E_DONE) |
      (insns[i].kind != K_ORDERED & safe(i, f))
    end
  end;
end;

-- value a load element should see in half h: the youngest older store element
function expected(i: insn_t; e: elem_t; h: half_t): value_t;
var
  v: value_t;
  w: word_t;
begin
  v := 0;
  w := insns[i].elems[e].word;
  for j: insn_t do
    if j < i & is_store(j) then
      for f: elem_t do
        if insns[j].elems[f].word = w & covers(insns[j].elems[f].span, h) then
          v := value_of(j, f);
        endif;
      endfor;
    endif;
  endfor;
  return v;
end;

-- value the program leaves in half h of word w
function final_value(w: word_t; h: half_t): value_t;
var
  v: value_t;
begin
  v := 0;
  for j: insn_t do
    if is_store(j) then
      for f: elem_t do
        if insns[j].elems[f].word = w & covers(insns[j].elems[f].span, h) then
          v := value_of(j, f);
        endif;
      endfor;
    endif;
  endfor;
  return v;
end;

function finished(): boolean;
begin
  if axi_mode then
    return axi.store != X_OPEN & !axi.quarantine & axi.response;
  endif;
  return setup_next = INSNS & sub.state != B_MERGED &
    forall i: insn_t do insns[i].phase = P_RETIRED end;
end;

-- coprocessor port flag, low from a store's issue handshake until it retires or is flushed
function store_drained(): boolean;
begin
  return forall i: insn_t do !is_store(i) |
    (insns[i].phase != P_BUFFER & insns[i].phase != P_WINDOW) end;
end;

procedure push(b: bank_t; i: insn_t; e: elem_t);
begin
  assert queues[b].count < QDEPTH "bank queue overflow";
  queues[b].entries[queues[b].count].insn := i;
  queues[b].entries[queues[b].count].elem := e;
  queues[b].count := queues[b].count + 1;
end;

procedure pop(b: bank_t; k: qindex_t);
begin
  for n: qindex_t do
    if n >= k & n + 1 < queues[b].count then
      queues[b].entries[n] := queues[b].entries[n + 1];
    endif;
  endfor;
  queues[b].count := queues[b].count - 1;
  undefine queues[b].entries[queues[b].count];
end;

procedure drop_queued(i: insn_t; e: elem_t);
var
  b: bank_t;
  k: qcount_t;
begin
  b := bank_of(insns[i].elems[e].word);
  k := QDEPTH;
  for n: qindex_t do
    if n < queues[b].count then
      if queues[b].entries[n].insn = i & queues[b].entries[n].elem = e then
        k := n;
      endif;
    endif;
  endfor;
  assert k < QDEPTH "queued element not in its bank queue";
  pop(b, k);
end;

procedure free_merge(b: bank_t);
begin
  merges[b].valid := false;
  undefine merges[b].word;
  undefine merges[b].rdata;
  undefine merges[b].data;
  undefine merges[b].owner;
  for h: half_t do
    merges[b].vmask[h] := false;
    merges[b].smask[h] := false;
  endfor;
  for e: elem_t do
    merges[b].velems[e] := false;
  endfor;
end;

procedure free_slot(s: slot_t);
begin
  slots[s].state := H_FREE;
  undefine slots[s].insn;
  undefine slots[s].elem;
end;

-- write the merge register back to the SRAM
procedure write_back(b: bank_t);
var
  w: word_t;
  i: insn_t;
begin
  w := merges[b].word;
  for h: half_t do
    assert merges[b].rdata[h] = mem[w][h] "read-modify-write restores a stale byte";
    mem[w][h] := merges[b].data[h];
  endfor;
  for e: elem_t do
    if merges[b].velems[e] then
      i := merges[b].owner;
      assert barrier_clear(i) "store performed before an older memory instruction is checked";
      assert insns[i].kind != K_ORDERED |
        forall f: elem_t do f >= e | merges[b].velems[f] | insns[i].elems[f].state = E_DONE end
        "ordered scatter element performed before an earlier one";
      store_writes[i][e] := store_writes[i][e] + 1;
      assert store_writes[i][e] = 1 "store element written twice";
      insns[i].elems[e].state := E_DONE;
    endif;
  endfor;
  if sub.state = B_MERGED & w = 0 then
    sub.state := B_DONE;
    endif;
  free_merge(b);
end;

-- drop the vector bytes of abandoned elements, keep the subordinate's
procedure abandon_merge(b: bank_t; i: insn_t; from: elem_t);
var
  any: boolean;
begin
  if merges[b].valid & exists e: elem_t do merges[b].velems[e] end then
    if merges[b].owner = i then
      for e: elem_t do
        if e >= from & merges[b].velems[e] then
          merges[b].velems[e] := false;
        endif;
      endfor;
      any := exists e: elem_t do merges[b].velems[e] end;
      if !any then
        for h: half_t do
          if merges[b].smask[h] then
            merges[b].data[h] := SUB_VALUE;
          else
            merges[b].data[h] := merges[b].rdata[h];
          endif;
          merges[b].vmask[h] := false;
        endfor;
        undefine merges[b].owner;
        if !exists h: half_t do merges[b].smask[h] end then
          free_merge(b);
        endif;
      endif;
    endif;
  endif;
end;

-- remove every trace of instruction i from element `from` on
procedure flush_insn(i: insn_t; from: count_t);
var
  s: slot_t;
begin
  for e: elem_t do
    if e >= from then
      switch insns[i].elems[e].state
      case E_QUEUED:
        drop_queued(i, e);
        if !is_store(i) then
          free_slot(insns[i].elems[e].slot);
        endif;
      case E_READ:
        -- the response is still on its way, so the slot drains first
        slots[insns[i].elems[e].slot].state := H_DRAIN;
        undefine slots[insns[i].elems[e].slot].insn;
        undefine slots[insns[i].elems[e].slot].elem;
      case E_HELD:
        free_slot(insns[i].elems[e].slot);
      else
      endswitch;
    endif;
  endfor;
  if is_store(i) & from < ELEMS then
    for b: bank_t do
      abandon_merge(b, i, from);
    endfor;
  endif;
  for e: elem_t do
    if e >= from then
      insns[i].elems[e].state := E_PENDING;
      undefine insns[i].elems[e].slot;
    endif;
  endfor;
  insns[i].aborted := false;
  insns[i].vstart := from;
  insns[i].phase := P_CORE;
end;

-- report the fault of the oldest instruction at element f, then flush
procedure report(i: insn_t; f: elem_t);
begin
  for e: elem_t do
    if e >= f then
      assert store_writes[i][e] = 0 "store element beyond the fault is in memory";
      assert vrf_writes[i][e] = 0 "load element beyond the fault is in the register file";
    endif;
  endfor;
  for j: insn_t do
    if j > i then
      for e: elem_t do
        assert store_writes[j][e] = 0 "younger store wrote before the fault";
        assert vrf_writes[j][e] = 0 "younger load wrote before the fault";
      endfor;
    endif;
  endfor;
  flush_insn(i, f);
  for j: insn_t do
    if j > i then
      flush_insn(j, 0);
    endif;
  endfor;
end;

-- start

startstate "reset"
  split_banks := false;
  axi_mode := false;
  undefine axi;
  for i: insn_t do
    insns[i].phase := P_SETUP;
    undefine insns[i].kind;
    insns[i].vstart := 0;
    insns[i].aborted := false;
    for e: elem_t do
      undefine insns[i].elems[e].word;
      undefine insns[i].elems[e].span;
      insns[i].elems[e].state := E_PENDING;
      undefine insns[i].elems[e].slot;
    endfor;
  endfor;
  for b: bank_t do
    queues[b].count := 0;
    undefine queues[b].entries;
    free_merge(b);
    responses[b].valid := false;
    undefine responses[b].slot;
    undefine responses[b].dbe;
    undefine responses[b].data;
  endfor;
  for s: slot_t do
    free_slot(s);
  endfor;
  sub.state := B_IDLE;
  for w: word_t do
    for h: half_t do
      mem[w][h] := 0;
      last_sub[w][h] := false;
    endfor;
  endfor;
  disturb_left := 1;
  setup_next := 0;
  for i: insn_t do
    for e: elem_t do
      store_writes[i][e] := 0;
      vrf_writes[i][e] := 0;
    endfor;
  endfor;
end;

-- program and bank mapping

-- vector elements write the low half or the whole word
ruleset k: kind_t do
  rule "describe instruction"
    setup_next < INSNS & !axi_mode & isundefined(insns[setup_next].kind) &
    (setup_next = 0 | k != K_ORDERED)
  ==>
  begin
    insns[setup_next].kind := k;
  end;
end;

ruleset w: word_t; s: span_t do
  rule "describe element"
    setup_next < INSNS & !isundefined(insns[setup_next].kind) & s != S_HIGH &
    (setup_next > 0 | !isundefined(insns[0].elems[0].word) | w = 0)
  ==>
  var
    e: elem_t;
  begin
    if isundefined(insns[setup_next].elems[0].word) then
      e := 0;
    else
      e := 1;
    endif;
    insns[setup_next].elems[e].word := w;
    insns[setup_next].elems[e].span := s;
    if e = 1 then
      insns[setup_next].phase := P_CORE;
      setup_next := setup_next + 1;
    endif;
  end;
end;

rule "split banks"
  setup_next = 0 & !split_banks & !axi_mode
==>
begin
  split_banks := true;
end;

-- scalar core

ruleset i: insn_t do
  -- a load passes the instruction buffer in one step, a store may be seen waiting in it
  rule "issue handshake"
    setup_next = INSNS & insns[i].phase = P_CORE &
    forall j: insn_t do j >= i |
      (insns[j].phase != P_CORE & (is_store(i) | insns[j].phase != P_BUFFER)) end
  ==>
  begin
    if is_store(i) then
      insns[i].phase := P_BUFFER;
    else
      insns[i].phase := P_WINDOW;
      for e: elem_t do
        if e < insns[i].vstart then
          insns[i].elems[e].state := E_DONE;
        endif;
      endfor;
    endif;
  end;

  rule "dispatch to window"
    insns[i].phase = P_BUFFER &
    forall j: insn_t do j >= i | (insns[j].phase != P_BUFFER & insns[j].phase != P_CORE) end
  ==>
  begin
    insns[i].phase := P_WINDOW;
    for e: elem_t do
      if e < insns[i].vstart then
        insns[i].elems[e].state := E_DONE;
      endif;
    endfor;
  end;
end;

-- address generation, in program order and element order

ruleset i: insn_t do
  rule "agu store element"
    agu_turn(i) & is_store(i) & agu_elem(i) < ELEMS
  ==>
  begin
    insns[i].elems[agu_elem(i)].state := E_SDQ;
  end;

  rule "agu load element"
    agu_turn(i) & !is_store(i) & agu_elem(i) < ELEMS &
    exists s: slot_t do slots[s].state = H_FREE end &
    queues[bank_of(insns[i].elems[agu_elem(i)].word)].count < QDEPTH &
    -- overlap with an older store still in the store data queue
    !exists j: insn_t do exists f: elem_t do
      j < i & is_store(j) & insns[j].elems[f].state = E_SDQ &
      insns[j].elems[f].word = insns[i].elems[agu_elem(i)].word end end
  ==>
  var
    e: elem_t;
    s: slot_t;
    found: boolean;
  begin
    e := agu_elem(i);
    found := false;
    for n: slot_t do
      if !found & slots[n].state = H_FREE then
        s := n;
        found := true;
      endif;
    endfor;
    slots[s].state := H_WAIT;
    slots[s].insn := i;
    slots[s].elem := e;
    insns[i].elems[e].slot := s;
    insns[i].elems[e].state := E_QUEUED;
    push(bank_of(insns[i].elems[e].word), i, e);
  end;
end;

ruleset i: insn_t do
  rule "agu element denied"
    agu_turn(i) & agu_elem(i) < ELEMS & disturb_left > 0
  ==>
  begin
    disturb_left := 0;
    insns[i].elems[agu_elem(i)].state := E_FAULT;
  end;
end;

-- store data queue to bank queue

ruleset i: insn_t; e: elem_t do
  rule "release store element"
    insns[i].phase = P_WINDOW & is_store(i) & !insns[i].aborted &
    insns[i].elems[e].state = E_SDQ & barrier_clear(i) &
    queues[bank_of(insns[i].elems[e].word)].count < QDEPTH &
    (forall f: elem_t do f >= e |
      (insns[i].elems[f].state != E_PENDING & insns[i].elems[f].state != E_SDQ) end) &
    (insns[i].kind != K_ORDERED |
      forall f: elem_t do f >= e | insns[i].elems[f].state = E_DONE end)
  ==>
  begin
    insns[i].elems[e].state := E_QUEUED;
    push(bank_of(insns[i].elems[e].word), i, e);
  end;
end;

-- bank service, vector side

ruleset b: bank_t; k: qindex_t do
  rule "grant load read"
    k < queues[b].count &
    !is_store(queues[b].entries[k].insn) &
    !responses[b].valid &
    -- program order per word: no older queued entry to the same word
    !exists n: qindex_t do n < k &
      insns[queues[b].entries[n].insn].elems[queues[b].entries[n].elem].word =
      insns[queues[b].entries[k].insn].elems[queues[b].entries[k].elem].word end
  ==>
  var
    i: insn_t;
    e: elem_t;
    w: word_t;
  begin
    i := queues[b].entries[k].insn;
    e := queues[b].entries[k].elem;
    w := insns[i].elems[e].word;
    pop(b, k);
    responses[b].valid := true;
    responses[b].slot := insns[i].elems[e].slot;
    responses[b].dbe := false;
    for h: half_t do
      if merges[b].valid & merges[b].word = w then
        responses[b].data[h] := merges[b].data[h];
      else
        responses[b].data[h] := mem[w][h];
      endif;
      -- data read behind a faulted or aborted older instruction is flushed, so it is not checked
      if covers(insns[i].elems[e].span, h) &
         forall j: insn_t do j >= i | (!faulted(j) & !insns[j].aborted) end then
        assert responses[b].data[h] = expected(i, e, h) |
          (responses[b].data[h] = SUB_VALUE & last_sub[w][h])
          "load misses the latest older store";
      endif;
    endfor;
    insns[i].elems[e].state := E_READ;
  end;

  -- the oldest entry only, so a store never passes an older request
  rule "grant store element"
    k = 0 & k < queues[b].count &
    is_store(queues[b].entries[k].insn) &
    (!merges[b].valid |
      merges[b].word = insns[queues[b].entries[k].insn].elems[queues[b].entries[k].elem].word)
  ==>
  var
    i: insn_t;
    e: elem_t;
    w: word_t;
  begin
    i := queues[b].entries[k].insn;
    e := queues[b].entries[k].elem;
    w := insns[i].elems[e].word;
    pop(b, k);
    if !merges[b].valid then
      merges[b].valid := true;
      merges[b].word := w;
      for h: half_t do
        merges[b].rdata[h] := mem[w][h];
        merges[b].data[h] := mem[w][h];
      endfor;
    endif;
    merges[b].owner := i;
    merges[b].velems[e] := true;
    for h: half_t do
      if covers(insns[i].elems[e].span, h) then
        merges[b].data[h] := value_of(i, e);
        merges[b].vmask[h] := true;
        last_sub[w][h] := false;
      endif;
    endfor;
    insns[i].elems[e].state := E_MERGED;
  end;

  -- a partial write whose read finds a double-bit error takes no register
  rule "store read uncorrectable"
    k = 0 & k < queues[b].count & disturb_left > 0 &
    is_store(queues[b].entries[k].insn) &
    insns[queues[b].entries[k].insn].elems[queues[b].entries[k].elem].span != S_WORD &
    !merges[b].valid
  ==>
  var
    i: insn_t;
    e: elem_t;
  begin
    i := queues[b].entries[k].insn;
    e := queues[b].entries[k].elem;
    pop(b, k);
    disturb_left := 0;
    insns[i].elems[e].state := E_FAULT;
  end;

  rule "load read uncorrectable"
    k < queues[b].count & disturb_left > 0 &
    !is_store(queues[b].entries[k].insn) & !responses[b].valid &
    !(merges[b].valid &
      merges[b].word = insns[queues[b].entries[k].insn].elems[queues[b].entries[k].elem].word)
  ==>
  var
    i: insn_t;
    e: elem_t;
  begin
    i := queues[b].entries[k].insn;
    e := queues[b].entries[k].elem;
    pop(b, k);
    disturb_left := 0;
    responses[b].valid := true;
    responses[b].slot := insns[i].elems[e].slot;
    responses[b].dbe := true;
    insns[i].elems[e].state := E_READ;
  end;
end;

ruleset b: bank_t do
  rule "write back merge register"
    merges[b].valid & released(b)
  ==>
  begin
    write_back(b);
  end;

  rule "read response"
    responses[b].valid
  ==>
  var
    s: slot_t;
    i: insn_t;
    e: elem_t;
  begin
    s := responses[b].slot;
    if slots[s].state = H_DRAIN then
      free_slot(s);
    else
      assert slots[s].state = H_WAIT "read response for a slot that is not waiting";
      i := slots[s].insn;
      e := slots[s].elem;
      assert insns[i].elems[e].state = E_READ "read response for an element that did not read";
      if responses[b].dbe then
        insns[i].elems[e].state := E_FAULT;
        free_slot(s);
      else
        insns[i].elems[e].state := E_HELD;
        slots[s].state := H_FULL;
      endif;
    endif;
    responses[b].valid := false;
    undefine responses[b].slot;
    undefine responses[b].dbe;
    undefine responses[b].data;
  end;
end;

-- hold buffer to register file, in element order, behind the barrier

ruleset i: insn_t; e: elem_t do
  rule "load writes register file"
    insns[i].phase = P_WINDOW & !is_store(i) &
    insns[i].elems[e].state = E_HELD & barrier_clear(i) &
    forall f: elem_t do f >= e | insns[i].elems[f].state = E_DONE end
  ==>
  begin
    vrf_writes[i][e] := vrf_writes[i][e] + 1;
    assert vrf_writes[i][e] = 1 "load element written twice";
    free_slot(insns[i].elems[e].slot);
    undefine insns[i].elems[e].slot;
    insns[i].elems[e].state := E_DONE;
  end;
end;

-- window

ruleset i: insn_t do
  rule "retire"
    oldest(i) & checked(i) &
    forall e: elem_t do insns[i].elems[e].state = E_DONE end
  ==>
  begin
    insns[i].phase := P_RETIRED;
  end;

  rule "report fault"
    oldest(i) & !insns[i].aborted & faulted(i) &
    exists f: elem_t do insns[i].elems[f].state = E_FAULT &
      forall g: elem_t do g >= f | insns[i].elems[g].state = E_DONE end end
  ==>
  var
    first: elem_t;
    found: boolean;
  begin
    found := false;
    for f: elem_t do
      if !found & insns[i].elems[f].state = E_FAULT then
        first := f;
        found := true;
      endif;
    endfor;
    report(i, first);
  end;

  rule "watchdog abort"
    oldest(i) & !checked(i) & !faulted(i) & !insns[i].aborted & disturb_left > 0
  ==>
  begin
    disturb_left := 0;
    insns[i].aborted := true;
    for e: elem_t do
      switch insns[i].elems[e].state
      case E_QUEUED:
        drop_queued(i, e);
        if !is_store(i) then
          free_slot(insns[i].elems[e].slot);
          undefine insns[i].elems[e].slot;
        endif;
        insns[i].elems[e].state := E_DROP;
      case E_PENDING, E_SDQ:
        insns[i].elems[e].state := E_DROP;
      else
      endswitch;
    endfor;
  end;

  -- granted requests finish first, then the first unacknowledged element faults
  rule "abort completes"
    oldest(i) & insns[i].aborted &
    exists e: elem_t do insns[i].elems[e].state != E_DONE end &
    !exists e: elem_t do insns[i].elems[e].state = E_READ end &
    !exists b: bank_t do merges[b].valid & released(b) end &
    forall f: elem_t do insns[i].elems[f].state != E_HELD |
      exists g: elem_t do g < f & insns[i].elems[g].state != E_DONE end end
  ==>
  var
    first: elem_t;
    found: boolean;
  begin
    found := false;
    for f: elem_t do
      if !found & insns[i].elems[f].state != E_DONE then
        first := f;
        found := true;
      endif;
    endfor;
    assert found "abort with every element done";
    report(i, first);
  end;
end;

-- subordinate port, one access to the word of the first vector element

ruleset s: span_t do
  rule "subordinate read"
    setup_next = INSNS & sub.state = B_IDLE & s = S_WORD
  ==>
  begin
    -- reads see only performed writes, so the SRAM and never the merge register
    for h: half_t do
      if mem[0][h] != 0 & mem[0][h] != SUB_VALUE then
        assert insns[(mem[0][h] - 1) / ELEMS].elems[(mem[0][h] - 1) % ELEMS].state = E_DONE
          "subordinate read sees a store that is not performed";
      endif;
    endfor;
    sub.state := B_DONE;
  end;

  rule "subordinate write"
    setup_next = INSNS & sub.state = B_IDLE & s != S_LOW &
    (!merges[bank_of(0)].valid | merges[bank_of(0)].word = 0)
  ==>
  var
    b: bank_t;
  begin
    b := bank_of(0);
    if !merges[b].valid then
      merges[b].valid := true;
      merges[b].word := 0;
      for h: half_t do
        merges[b].rdata[h] := mem[0][h];
        merges[b].data[h] := mem[0][h];
      endfor;
    endif;
    for h: half_t do
      if covers(s, h) then
        merges[b].data[h] := SUB_VALUE;
        merges[b].smask[h] := true;
        last_sub[0][h] := true;
      endif;
    endfor;
    sub.state := B_MERGED;
  end;
end;

-- AXI write burst with a response timeout

rule "axi scenario"
  setup_next = 0 & !axi_mode & !split_banks & isundefined(insns[0].kind)
==>
begin
  axi_mode := true;
  axi.address := A_VALID;
  axi.wvalid := true;
  axi.sent := 0;
  axi.strobed := 0;
  axi.zero_strobes := false;
  axi.stalled := false;
  axi.stall_left := true;
  axi.response := false;
  axi.quarantine := false;
  axi.store := X_OPEN;
end;

rule "target takes address"
  axi_mode & axi.address = A_VALID & !axi.stalled
==>
begin
  axi.address := A_TAKEN;
end;

-- WLAST goes with the second beat
rule "target takes beat"
  axi_mode & axi.wvalid & !axi.stalled
==>
begin
  assert axi.sent < 2 "write beat after the last one";
  if !axi.zero_strobes then
    axi.strobed := axi.strobed + 1;
  endif;
  axi.sent := axi.sent + 1;
  axi.wvalid := axi.sent < 2;
end;

rule "target responds"
  axi_mode & axi.address = A_TAKEN & axi.sent = 2 & !axi.response & !axi.stalled
==>
begin
  axi.response := true;
  if axi.store = X_OPEN then
    axi.store := X_DONE;
  endif;
  axi.quarantine := false;
end;

rule "target stalls"
  axi_mode & !axi.response & axi.stall_left
==>
begin
  axi.stalled := true;
  axi.stall_left := false;
end;

rule "target recovers"
  axi_mode & axi.stalled
==>
begin
  axi.stalled := false;
end;

-- the handshakes already started are completed, with empty strobes from here on
rule "response timeout"
  axi_mode & axi.store = X_OPEN & !axi.response & disturb_left > 0
==>
begin
  disturb_left := 0;
  axi.store := X_FAULT;
  axi.quarantine := true;
  axi.zero_strobes := true;
end;

-- properties

invariant "quarantine ends only with the last response"
  !axi_mode | !axi.quarantine | !axi.response;

invariant "store drained only when every issued store is retired or flushed"
  !store_drained() |
  forall i: insn_t do !is_store(i) | insns[i].phase = P_CORE | insns[i].phase = P_RETIRED |
    forall e: elem_t do insns[i].elems[e].state = E_DONE end end;

invariant "slot owner agrees with its element"
  forall s: slot_t do
    (slots[s].state != H_WAIT & slots[s].state != H_FULL) |
    (insns[slots[s].insn].elems[slots[s].elem].slot = s &
      ((slots[s].state = H_WAIT &
        (insns[slots[s].insn].elems[slots[s].elem].state = E_QUEUED |
         insns[slots[s].insn].elems[slots[s].elem].state = E_READ)) |
       (slots[s].state = H_FULL & insns[slots[s].insn].elems[slots[s].elem].state = E_HELD)))
  end;

invariant "final memory follows program order"
  axi_mode | !finished() |
  forall w: word_t do forall h: half_t do
    mem[w][h] = (last_sub[w][h] ? SUB_VALUE : final_value(w, h))
  end end;

invariant "every element written exactly once at the end"
  axi_mode | !finished() |
  forall i: insn_t do forall e: elem_t do
    (is_store(i) & store_writes[i][e] = 1 & vrf_writes[i][e] = 0) |
    (!is_store(i) & vrf_writes[i][e] = 1 & store_writes[i][e] = 0)
  end end;

-- the state graph has no cycle, so a run that cannot get stuck completes
rule "program complete"
  finished()
==>
begin
end;

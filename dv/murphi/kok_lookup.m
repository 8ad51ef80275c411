-- Cycle model of the line buffer's lookup, store and fill pipelines.

const
  LINES: 2;          -- memory lines
  WORDS: 2;          -- words per line, so a load and a store can share a line without overlapping
  SLOTS: 2;          -- buffer lines
  MSHRS: 2;
  WAITS: 2;          -- wait buffer entries
  WRITES: 2;         -- outstanding write table
  OPS: 3;            -- memory operations in the program

type
  line_t: scalarset(LINES);
  word_t: 0..WORDS-1;
  slot_t: 0..SLOTS-1;
  slot_pick_t: 0..SLOTS;       -- SLOTS stands for none
  mshr_t: 0..MSHRS-1;
  mshr_pick_t: 0..MSHRS;       -- MSHRS stands for none
  wait_t: 0..WAITS-1;
  wait_pick_t: 0..WAITS;       -- WAITS stands for none
  op_t: 0..OPS-1;
  op_count_t: 0..OPS;
  write_count_t: 0..WRITES;
  version_t: 0..OPS;           -- store i writes version i + 1
  words_t: array [word_t] of version_t;
  mask_t: array [word_t] of boolean;

  kind_t: enum { LOAD, STORE };
  op_state_t: enum { O_IDLE, O_ACCEPTED, O_DONE };

  op_rec: record
    kind: kind_t;
    line: line_t;
    mask: mask_t;
  end;

  slot_rec: record
    valid: boolean;
    line: line_t;
    data: words_t;
    temporal: boolean;
    fresh: boolean;            -- allocated with no record in the detection table
    touch: mask_t;
  end;

  detect_rec: record
    known: boolean;            -- evicted before, with its temporal bit then
    temporal: boolean;
  end;

  mshr_state_t: enum { M_FREE, M_SENT, M_DONE, M_DELIVER };
  mshr_rec: record
    state: mshr_state_t;
    line: line_t;
    allocate: boolean;
    joinable: boolean;
    installed: boolean;
    temporal: boolean;
    fresh: boolean;
    touch: mask_t;
    waiters: array [op_t] of boolean;
    data: words_t;
  end;

  wait_rec: record
    valid: boolean;
    op: op_t;
    write: boolean;            -- waits for a write of its line, else for an MSHR
    woken: boolean;
    in_flight: boolean;        -- replayed and now in the lookup stage
  end;

var
  -- program and its expected load data, fixed at the start
  program: array [op_t] of op_rec;
  expected: array [op_t] of words_t;
  op_state: array [op_t] of op_state_t;

  memory: array [line_t] of words_t;
  slots: array [slot_t] of slot_rec;
  detect: array [line_t] of detect_rec;
  lru: slot_t;                 -- the older of the two lines
  victim_first: slot_pick_t;   -- chosen a cycle ahead from registered state
  victim_second: slot_pick_t;
  last_install: slot_pick_t;

  -- lookup, hit read and hit response stages
  look_valid: boolean;
  look_op: op_t;
  look_replay: boolean;
  look_slot: wait_t;
  look_hold: boolean;          -- a fill response lost the port to a hit
  read_valid: boolean;
  read_op: op_t;
  read_slot: slot_t;
  response_busy: boolean;

  -- store stage and store update stage
  store_valid: boolean;
  store_op: op_t;
  update_valid: boolean;
  update_op: op_t;
  update_slot: slot_t;
  store_hold: boolean;         -- a fill install lost the write port to an update

  mshrs: array [mshr_t] of mshr_rec;
  completed: array [mshr_t] of mshr_t;
  completed_count: 0..MSHRS;
  delivering: mshr_pick_t;

  writes: array [0..WRITES-1] of op_t;   -- oldest first
  write_count: write_count_t;
  head_acked: boolean;         -- the oldest write got its B last cycle

  waits: array [wait_t] of wait_rec;

-- HELPERS
function overlaps(a: mask_t; b: mask_t): boolean;
begin
  for w: word_t do
    if a[w] & b[w] then return true; endif;
  endfor;
  return false;
end;

function find_slot(l: line_t): slot_pick_t;
begin
  for s: slot_t do
    if slots[s].valid & slots[s].line = l then return s; endif;
  endfor;
  return SLOTS;
end;

function write_pending(l: line_t): boolean;
begin
  for k: 0..WRITES-1 do
    if k < write_count then
      if program[writes[k]].line = l then return true; endif;
    endif;
  endfor;
  return false;
end;

function write_sent(l: line_t): boolean;
begin
  for k: 0..WRITES-1 do
    if k < write_count & !(k = 0 & head_acked) then
      if program[writes[k]].line = l then return true; endif;
    endif;
  endfor;
  return false;
end;

function open_mshr(l: line_t): mshr_pick_t;
begin
  for m: mshr_t do
    if mshrs[m].state != M_FREE & mshrs[m].line = l & mshrs[m].joinable then return m; endif;
  endfor;
  return MSHRS;
end;

function free_mshr(): mshr_pick_t;
begin
  for m: mshr_t do
    if mshrs[m].state = M_FREE then return m; endif;
  endfor;
  return MSHRS;
end;

function mshr_of_line(l: line_t): boolean;
begin
  for m: mshr_t do
    if mshrs[m].state != M_FREE & mshrs[m].line = l then return true; endif;
  endfor;
  return false;
end;

function wait_of_line(l: line_t): boolean;
begin
  for k: wait_t do
    if waits[k].valid & program[waits[k].op].line = l then return true; endif;
  endfor;
  return false;
end;

function free_wait(): wait_pick_t;
begin
  for k: wait_t do
    if !waits[k].valid then return k; endif;
  endfor;
  return WAITS;
end;

function waiting_for_mshr(): boolean;
begin
  for k: wait_t do
    if waits[k].valid & !waits[k].write then return true; endif;
  endfor;
  return false;
end;

function replay_ready(k: wait_t): boolean;
begin
  return waits[k].valid & !waits[k].in_flight
         & (waits[k].write ? waits[k].woken : free_mshr() < MSHRS);
end;

function any_replay_ready(): boolean;
begin
  for k: wait_t do
    if replay_ready(k) then return true; endif;
  endfor;
  return false;
end;

-- Victim candidates: lines not pinned by a hit read or a store update,
-- other than the line that a fill installs in this cycle. The first choice
-- is the lowest invalid line, else the least recently used line whose
-- temporal bit is clear, else the least recently used one. The second is
-- any other candidate, which at two lines is the next one in the same order.
function candidate(s: slot_t; skip: slot_pick_t): boolean;
begin
  return !(read_valid & read_slot = s) & !(update_valid & update_slot = s) & s != skip;
end;

function first_choice(skip: slot_pick_t): slot_pick_t;
begin
  for s: slot_t do
    if candidate(s, skip) & !slots[s].valid then return s; endif;
  endfor;
  if candidate(lru, skip) & !slots[lru].temporal then return lru; endif;
  for s: slot_t do
    if candidate(s, skip) & !slots[s].temporal then return s; endif;
  endfor;
  if candidate(lru, skip) then return lru; endif;
  for s: slot_t do
    if candidate(s, skip) then return s; endif;
  endfor;
  return SLOTS;
end;

function second_choice(first: slot_pick_t; skip: slot_pick_t): slot_pick_t;
begin
  for s: slot_t do
    if candidate(s, skip) & s != first then return s; endif;
  endfor;
  return SLOTS;
end;

-- An access sets the touch bits of its words. It makes the line temporal
-- when it touches a word already touched, or when the line had no record in
-- the detection table at its miss, since any second access is then reuse.
procedure touch_slot(s: slot_t; mask: mask_t);
begin
  if slots[s].fresh | overlaps(slots[s].touch, mask) then slots[s].temporal := true; endif;
  for w: word_t do slots[s].touch[w] := slots[s].touch[w] | mask[w]; endfor;
end;

procedure touch_mshr(m: mshr_t; mask: mask_t);
begin
  if mshrs[m].fresh | overlaps(mshrs[m].touch, mask) then mshrs[m].temporal := true; endif;
  for w: word_t do mshrs[m].touch[w] := mshrs[m].touch[w] | mask[w]; endfor;
end;

function next_load(): op_count_t;
begin
  for i: op_t do
    if program[i].kind = LOAD & op_state[i] = O_IDLE then return i; endif;
  endfor;
  return OPS;
end;

function next_store(): op_count_t;
begin
  for i: op_t do
    if program[i].kind = STORE & op_state[i] = O_IDLE then return i; endif;
  endfor;
  return OPS;
end;

-- The load-store unit sends a load once every older overlapping store is
-- acknowledged, and a store once every older load is accepted.
function load_may_go(i: op_t): boolean;
begin
  for j: op_t do
    if j < i & program[j].kind = STORE & op_state[j] != O_DONE
       & program[j].line = program[i].line & overlaps(program[j].mask, program[i].mask) then
      return false;
    endif;
  endfor;
  return true;
end;

function store_may_go(i: op_t): boolean;
begin
  for j: op_t do
    if j < i & program[j].kind = LOAD & op_state[j] = O_IDLE then return false; endif;
  endfor;
  return true;
end;

procedure check_load(i: op_t; data: words_t);
begin
  for w: word_t do
    if program[i].mask[w] then
      assert data[w] = expected[i][w] "load returned data other than program order gives";
    endif;
  endfor;
  op_state[i] := O_DONE;
end;

function lowest_waiter(m: mshr_t): op_count_t;
begin
  for i: op_t do
    if mshrs[m].waiters[i] then return i; endif;
  endfor;
  return OPS;
end;

-- CYCLE
-- One rule is one clock cycle. Its parameters are the inputs of the cycle
-- and the choice the model leaves open: load and store requests offered,
-- an R or B response, and which ready waiting request replays.
ruleset load_offered: boolean; store_offered: boolean; r_id: mshr_pick_t; b_valid: boolean;
        replay: wait_pick_t do
rule "cycle"
  (load_offered -> (next_load() < OPS & load_may_go(next_load())))
  & (store_offered -> (next_store() < OPS & store_may_go(next_store())))
  & (r_id < MSHRS -> mshrs[r_id].state = M_SENT)
  & (b_valid -> (write_count > 0 & !head_acked))
  & (replay < WAITS -> replay_ready(replay))
  & (replay = WAITS -> !any_replay_ready())
==>
var
  hit_slot: slot_pick_t;
  join_id: mshr_pick_t;
  new_id: mshr_pick_t;
  look_wait_write: boolean;
  look_wait_mshr: boolean;
  look_go: boolean;
  look_park: boolean;
  look_advance: boolean;
  replay_take: boolean;
  load_accept: boolean;
  store_hit: slot_pick_t;
  store_go: boolean;
  store_accept: boolean;
  ack_valid: boolean;
  ack_last: boolean;
  ack_line: line_t;
  waiter: op_count_t;
  fill_sends: boolean;
  fill_starved: boolean;
  deliver_starved: boolean;
  install: slot_pick_t;
  install_wanted: boolean;
  no_allocate: boolean;
  target: wait_pick_t;
  first: slot_pick_t;
  second: slot_pick_t;
  m: mshr_t;
  line: line_t;
  data: words_t;
begin
  -- HIT READ
  -- The line RAM read is registered, so it returns the contents from
  -- before this cycle's writes.
  if read_valid then
    assert slots[read_slot].valid & slots[read_slot].line = program[read_op].line
      "hit read a line that was replaced";
    check_load(read_op, slots[read_slot].data);
  endif;

  -- WRITE ACKNOWLEDGE
  -- An entry leaves the table the cycle after its B, with ack_valid.
  ack_valid := head_acked;
  ack_last := false;
  undefine ack_line;
  if ack_valid then
    ack_line := program[writes[0]].line;
    ack_last := true;
    for k: 1..WRITES-1 do
      if k < write_count then
        if program[writes[k]].line = ack_line then ack_last := false; endif;
      endif;
    endfor;
  endif;

  -- FILL DELIVERY
  -- One response per cycle while the port is free of hit responses.
  fill_sends := false;
  deliver_starved := false;
  waiter := OPS;
  if delivering < MSHRS then
    waiter := lowest_waiter(delivering);
    if waiter < OPS then
      if response_busy then
        deliver_starved := true;
      else
        fill_sends := true;
      endif;
    endif;
  endif;

  -- LOOKUP
  hit_slot := SLOTS;
  join_id := MSHRS;
  new_id := MSHRS;
  look_wait_write := false;
  look_wait_mshr := false;
  look_go := false;
  look_park := false;
  if look_valid & !look_hold then
    line := program[look_op].line;
    hit_slot := find_slot(line);
    if hit_slot = SLOTS then join_id := open_mshr(line); endif;
    if hit_slot = SLOTS & join_id = MSHRS then new_id := free_mshr(); endif;
    look_wait_write := write_pending(line);
    look_wait_mshr := hit_slot = SLOTS & join_id = MSHRS
                      & (new_id = MSHRS
                         | (waiting_for_mshr() & free_wait() < WAITS & !look_replay));
    look_go := !look_wait_write & !look_wait_mshr;
    look_park := (look_wait_write | look_wait_mshr) & (free_wait() < WAITS | look_replay);
  endif;
  look_advance := !look_valid | look_go | look_park;
  replay_take := look_advance & replay < WAITS;
  load_accept := load_offered & look_advance & !replay_take;

  -- STORE STAGE
  -- A store waits for every read of its line that is accepted or outstanding.
  store_go := false;
  store_hit := SLOTS;
  if store_valid then
    line := program[store_op].line;
    store_go := !mshr_of_line(line) & !wait_of_line(line)
                & !(look_valid & program[look_op].line = line)
                & write_count < WRITES & !store_hold;
    if store_go then store_hit := find_slot(line); endif;
  endif;
  store_accept := store_offered & (!store_valid | store_go);

  -- INSTALL
  -- The fill takes the registered first choice unless this cycle's lookup
  -- hit, store hit or hit read uses it, then the second choice, else it
  -- waits. With no candidate at all it does not allocate.
  -- A store update owns the line RAM write port.
  install := SLOTS;
  install_wanted := false;
  no_allocate := false;
  fill_starved := false;
  if delivering < MSHRS then
    if mshrs[delivering].allocate & !mshrs[delivering].installed then
      install_wanted := true;
      if find_slot(mshrs[delivering].line) < SLOTS then
        no_allocate := true;
      elsif victim_first = SLOTS then
        no_allocate := true;
      elsif update_valid then
        fill_starved := true;
      else
        if victim_first != hit_slot & victim_first != store_hit
           & !(read_valid & read_slot = victim_first) then
          install := victim_first;
        elsif victim_second < SLOTS then
          if victim_second != hit_slot & victim_second != store_hit
             & !(read_valid & read_slot = victim_second) then
            install := victim_second;
          endif;
        endif;
      endif;
    endif;
  endif;

  -- UPDATE LINES
  -- The next choices are made from the state before this cycle's updates,
  -- less the line installed now.
  assert install = SLOTS | install != last_install
    "a fill replaced the line installed in the cycle before";
  -- consecutive install cover, added at two buffer lines
  first := first_choice(install);
  second := second_choice(first, install);
  if look_go & hit_slot < SLOTS then
    lru := (hit_slot + 1) % SLOTS;
    touch_slot(hit_slot, program[look_op].mask);
  endif;
  if store_hit < SLOTS then touch_slot(store_hit, program[store_op].mask); endif;
  if install < SLOTS then
    -- victim order cover, added at three memory lines
    cover "a fill installs a temporal line" mshrs[delivering].temporal;
    -- the evicted line's temporal bit goes into the detection table
    if slots[install].valid then
      detect[slots[install].line].known := true;
      detect[slots[install].line].temporal := slots[install].temporal;
    endif;
    lru := (install + 1) % SLOTS;
    slots[install].valid := true;
    slots[install].line := mshrs[delivering].line;
    slots[install].data := mshrs[delivering].data;
    slots[install].temporal := mshrs[delivering].temporal;
    slots[install].fresh := mshrs[delivering].fresh;
    slots[install].touch := mshrs[delivering].touch;
  endif;
  if update_valid then
    assert slots[update_slot].valid & slots[update_slot].line = program[update_op].line
      "store update landed on another line";
    for w: word_t do
      if program[update_op].mask[w] then slots[update_slot].data[w] := update_op + 1; endif;
    endfor;
  endif;
  last_install := install;
  victim_first := first;
  victim_second := second;

  -- FILL RESPONSE AND MSHR RELEASE
  if fill_sends then
    check_load(waiter, mshrs[delivering].data);
    mshrs[delivering].waiters[waiter] := false;
  endif;
  if delivering < MSHRS then
    cover "a fill of a nontemporal line does not allocate" !mshrs[delivering].allocate;
    if install < SLOTS | no_allocate then mshrs[delivering].installed := true; endif;
    if lowest_waiter(delivering) = OPS
       & (!mshrs[delivering].allocate | mshrs[delivering].installed) then
      undefine mshrs[delivering];
      mshrs[delivering].state := M_FREE;
      delivering := MSHRS;
    endif;
  endif;

  -- R RESPONSE
  -- The read returns memory as it is now. The ordering rules keep every
  -- write of the line out of the way.
  if r_id < MSHRS then
    assert !write_sent(mshrs[r_id].line) "read returned while a write of its line awaits B";
    mshrs[r_id].state := M_DONE;
    mshrs[r_id].data := memory[mshrs[r_id].line];
    completed[completed_count] := r_id;
    completed_count := completed_count + 1;
  endif;

  -- POP
  -- A popped MSHR closes to joins. It starts delivering next cycle, so
  -- fills that finish in one cycle install in consecutive cycles.
  if delivering = MSHRS & completed_count > 0 then
    delivering := completed[0];
    mshrs[completed[0]].state := M_DELIVER;
    mshrs[completed[0]].joinable := false;
    for k: 0..MSHRS-1 do
      if k + 1 < completed_count then
        completed[k] := completed[k + 1];
      else
        undefine completed[k];
      endif;
    endfor;
    completed_count := completed_count - 1;
  endif;

  -- LOOKUP ACTION
  if look_go then
    if hit_slot < SLOTS then
      read_valid := true;
      read_op := look_op;
      read_slot := hit_slot;
    elsif join_id < MSHRS then
      mshrs[join_id].waiters[look_op] := true;
      touch_mshr(join_id, program[look_op].mask);
    else
      -- A line that the detection table marks nontemporal does not
      -- allocate, and one that it marks temporal is installed temporal.
      m := new_id;
      line := program[look_op].line;
      mshrs[m].state := M_SENT;
      mshrs[m].line := line;
      mshrs[m].joinable := true;
      mshrs[m].installed := false;
      mshrs[m].fresh := !detect[line].known;
      if detect[line].known then
        mshrs[m].allocate := detect[line].temporal;
        mshrs[m].temporal := detect[line].temporal;
      else
        mshrs[m].allocate := true;
        mshrs[m].temporal := false;
      endif;
      mshrs[m].touch := program[look_op].mask;
      for i: op_t do mshrs[m].waiters[i] := i = look_op; endfor;
    endif;
    if look_replay then undefine waits[look_slot]; waits[look_slot].valid := false; endif;
  endif;
  if !(look_go & hit_slot < SLOTS) then
    read_valid := false;
    undefine read_op;
    undefine read_slot;
  endif;
  response_busy := look_go & hit_slot < SLOTS;

  -- WAIT BUFFER
  for k: wait_t do
    if waits[k].valid & waits[k].write & ack_last & program[waits[k].op].line = ack_line then
      waits[k].woken := true;
    endif;
  endfor;
  if look_park then
    target := look_replay ? look_slot : free_wait();
    waits[target].valid := true;
    waits[target].op := look_op;
    waits[target].write := look_wait_write;
    waits[target].woken := ack_last & program[look_op].line = ack_line;
    waits[target].in_flight := false;
  endif;

  -- LOOKUP STAGE REGISTER
  if replay_take then
    waits[replay].in_flight := true;
    look_valid := true;
    look_op := waits[replay].op;
    look_replay := true;
    look_slot := replay;
  elsif load_accept then
    look_valid := true;
    look_op := next_load();
    look_replay := false;
    undefine look_slot;
    op_state[next_load()] := O_ACCEPTED;
  elsif look_advance then
    look_valid := false;
    undefine look_op;
    undefine look_replay;
    undefine look_slot;
  endif;
  look_hold := deliver_starved;

  -- STORE PATH
  if ack_valid then
    op_state[writes[0]] := O_DONE;
    for k: 0..WRITES-1 do
      if k + 1 < write_count then
        writes[k] := writes[k + 1];
      else
        undefine writes[k];
      endif;
    endfor;
    write_count := write_count - 1;
    head_acked := false;
  endif;
  if b_valid then
    -- B arrives in order, for the oldest write
    for w: word_t do
      if program[writes[0]].mask[w] then
        memory[program[writes[0]].line][w] := writes[0] + 1;
      endif;
    endfor;
    head_acked := true;
  endif;
  if store_go then
    writes[write_count] := store_op;
    write_count := write_count + 1;
  endif;
  update_valid := store_hit < SLOTS;
  if update_valid then
    update_op := store_op;
    update_slot := store_hit;
  else
    undefine update_op;
    undefine update_slot;
  endif;
  if store_accept then
    store_valid := true;
    store_op := next_store();
    op_state[next_store()] := O_ACCEPTED;
  elsif store_go then
    store_valid := false;
    undefine store_op;
  endif;
  store_hold := fill_starved;
end;
endruleset;

-- HISTORY
-- Before the program starts, the detection table may hold the line of the
-- first operation from earlier traffic, temporal or not. That is enough for
-- a fill to pass over a temporal line with three memory lines and three
-- operations.
ruleset t: boolean do
rule "earlier eviction"
  !detect[program[0].line].known & (forall i: op_t do op_state[i] = O_IDLE endforall)
==>
begin
  detect[program[0].line].known := true;
  detect[program[0].line].temporal := t;
end;
endruleset;

-- START
-- Every program of OPS loads and stores over the lines and word masks.
-- Mask choice 1 is word 0, 2 is word 1 and 3 is both words.
ruleset k0: kind_t; l0: line_t; m0: 1..3;
        k1: kind_t; l1: line_t; m1: 1..3;
        k2: kind_t; l2: line_t; m2: 1..3 do
startstate
begin
  program[0].kind := k0; program[0].line := l0; program[0].mask[0] := m0 != 2; program[0].mask[1] := m0 != 1;
  program[1].kind := k1; program[1].line := l1; program[1].mask[0] := m1 != 2; program[1].mask[1] := m1 != 1;
  program[2].kind := k2; program[2].line := l2; program[2].mask[0] := m2 != 2; program[2].mask[1] := m2 != 1;
  for l: line_t do
    for w: word_t do memory[l][w] := 0; endfor;
  endfor;
  for i: op_t do
    op_state[i] := O_IDLE;
    if program[i].kind = LOAD then
      for w: word_t do
        expected[i][w] := 0;
        for j: op_t do
          if j < i & program[j].kind = STORE & program[j].line = program[i].line
             & program[j].mask[w] then
            expected[i][w] := j + 1;
          endif;
        endfor;
      endfor;
    else
      undefine expected[i];
    endif;
  endfor;
  for s: slot_t do
    undefine slots[s];
    slots[s].valid := false;
  endfor;
  for l: line_t do
    undefine detect[l];
    detect[l].known := false;
  endfor;
  lru := 0;
  victim_first := 0;
  victim_second := 1;
  last_install := SLOTS;
  look_valid := false;
  undefine look_op;
  undefine look_replay;
  undefine look_slot;
  look_hold := false;
  read_valid := false;
  undefine read_op;
  undefine read_slot;
  response_busy := false;
  store_valid := false;
  undefine store_op;
  update_valid := false;
  undefine update_op;
  undefine update_slot;
  store_hold := false;
  for m: mshr_t do
    undefine mshrs[m];
    mshrs[m].state := M_FREE;
    undefine completed[m];
  endfor;
  completed_count := 0;
  delivering := MSHRS;
  for k: 0..WRITES-1 do undefine writes[k]; endfor;
  write_count := 0;
  head_acked := false;
  for k: wait_t do
    undefine waits[k];
    waits[k].valid := false;
  endfor;
end;
endruleset;

-- PROPERTIES
invariant "a line is never held twice"
  forall s: slot_t do forall t: slot_t do
    (s != t & slots[s].valid & slots[t].valid) -> slots[s].line != slots[t].line
  endforall endforall;

invariant "a held line matches memory unless a write of it is in flight"
  forall s: slot_t do
    (slots[s].valid & !write_pending(slots[s].line)
     & !(update_valid & update_slot = s)) -> slots[s].data = memory[slots[s].line]
  endforall;

invariant "a load waits in one place only"
  forall i: op_t do
    (op_state[i] = O_ACCEPTED & program[i].kind = LOAD)
    -> (((look_valid & look_op = i) ? 1 : 0)
        + ((read_valid & read_op = i) ? 1 : 0)
        + ((exists m: mshr_t do mshrs[m].state != M_FREE & mshrs[m].waiters[i] endexists) ? 1 : 0)
        + ((exists k: wait_t do waits[k].valid & waits[k].op = i & !waits[k].in_flight endexists)
           ? 1 : 0)) = 1
  endforall;

liveness "every operation completes"
  forall i: op_t do op_state[i] = O_DONE endforall;

-- Message-level model of the load-store unit, the line buffer and memory.

const
  LINES: 2;          -- memory lines (addresses)
  WORDS: 2;          -- words per line, so loads and stores can meet on a line without overlapping
  OPS: 3;            -- vector memory instructions in the program
  MSHRS: 2;
  BUFFER_LINES: 2;
  SCALAR_STORES: 1;
  MAX_VERSION: 6;    -- the highest value stands for the garbage of a failed fill    -- OPS stores plus scalar stores plus the initial value

type
  line_t: scalarset(LINES);
  word_t: 0..WORDS-1;
  op_t: 0..OPS-1;
  op_count_t: 0..OPS;
  mshr_t: 0..MSHRS-1;
  slot_t: 0..BUFFER_LINES-1;
  version_t: 0..MAX_VERSION;
  words_t: array [word_t] of version_t;
  mask_t: array [word_t] of boolean;

  op_kind_t: enum { LOAD, STORE };
  op_state_t: enum {
    OP_WAIT,       -- dispatched, not yet accepted by the line buffer
    OP_ACCEPTED,   -- request accepted by the line buffer
    OP_MISS,       -- load holding or joined to an MSHR
    OP_DONE        -- load data returned, or store acknowledged
  };

  op_rec: record
    kind: op_kind_t;
    line: line_t;
    mask: mask_t;
    indexed: boolean;        -- loads only: looks up lines and may allocate
    state: op_state_t;
    value: version_t;        -- store data
    expected: words_t;       -- load: architectural value at dispatch
    mshr: mshr_t;
    writes: 0..2;            -- store: times performed in memory
    sent: boolean;           -- store: on AXI, awaiting B
  end;

  mshr_state_t: enum { M_FREE, M_SENT };
  mshr_rec: record
    state: mshr_state_t;
    line: line_t;
    allocate: boolean;       -- fill may allocate
    joinable: boolean;
  end;

  slot_rec: record
    valid: boolean;
    line: line_t;
    data: words_t;
    temporal: boolean;
    age: 0..BUFFER_LINES-1;  -- 0 is most recently used
  end;

var
  ops: array [op_t] of op_rec;
  dispatched: op_count_t;
  memory: array [line_t] of words_t;
  architectural: array [line_t] of words_t;
  next_version: version_t;
  scalar_stores: 0..SCALAR_STORES;
  inval_pending: boolean;
  inval_line: line_t;
  mshrs: array [mshr_t] of mshr_rec;
  slots: array [slot_t] of slot_rec;
  nontemporal: array [line_t] of boolean;  -- detection table prediction
  refused: array [line_t] of boolean;      -- memory refused a write to the line

-- HELPERS
function overlaps(a: mask_t; b: mask_t): boolean;
begin
  for w: word_t do
    if a[w] & b[w] then return true; endif;
  endfor;
  return false;
end;

function older_overlapping_store_pending(i: op_t): boolean;
begin
  for j: op_t do
    if j < i & j < dispatched & ops[j].kind = STORE & ops[j].line = ops[i].line
       & overlaps(ops[j].mask, ops[i].mask) & ops[j].state != OP_DONE then
      return true;
    endif;
  endfor;
  return false;
end;

function older_load_unaccepted(i: op_t): boolean;
begin
  for j: op_t do
    if j < i & ops[j].kind = LOAD & ops[j].state = OP_WAIT then return true; endif;
  endfor;
  return false;
end;

function older_op_waiting(i: op_t; kind: op_kind_t): boolean;
begin
  for j: op_t do
    if j < i & ops[j].kind = kind & ops[j].state = OP_WAIT then return true; endif;
  endfor;
  return false;
end;

function write_awaiting_b(l: line_t): boolean;
begin
  for j: op_t do
    if j < dispatched & ops[j].kind = STORE & ops[j].line = l & ops[j].sent then
      return true;
    endif;
  endfor;
  return false;
end;

function read_outstanding(l: line_t): boolean;
begin
  for m: mshr_t do
    if mshrs[m].state = M_SENT & mshrs[m].line = l then return true; endif;
  endfor;
  for j: op_t do
    if j < dispatched & ops[j].kind = LOAD & ops[j].state = OP_ACCEPTED & ops[j].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

function older_unacked_sent(i: op_t): boolean;
begin
  for j: op_t do
    if j < i & ops[j].kind = STORE & ops[j].sent then return true; endif;
  endfor;
  return false;
end;

function older_write_unsent(i: op_t): boolean;
begin
  for j: op_t do
    if j < i & ops[j].kind = STORE & ops[j].state = OP_ACCEPTED & !ops[j].sent then return true; endif;
  endfor;
  return false;
end;

function read_on_bus(l: line_t): boolean;
begin
  for m: mshr_t do
    if mshrs[m].state = M_SENT & mshrs[m].line = l then return true; endif;
  endfor;
  return false;
end;

function loads_pending(): boolean;
begin
  for j: op_t do
    if j < dispatched & ops[j].kind = LOAD & ops[j].state != OP_DONE then return true; endif;
  endfor;
  return false;
end;

function stores_pending(): boolean;
begin
  for j: op_t do
    if j < dispatched & ops[j].kind = STORE & ops[j].state != OP_DONE then return true; endif;
  endfor;
  return false;
end;

procedure deliver(i: op_t; data: words_t);
begin
  for w: word_t do
    if ops[i].mask[w] & !refused[ops[i].line] then
      assert data[w] = ops[i].expected[w] "load returned data older or newer than program order allows";
    endif;
  endfor;
  ops[i].state := OP_DONE;
  undefine ops[i].expected;
  undefine ops[i].mshr;
  undefine ops[i].indexed;
end;

procedure touch(s: slot_t);
begin
  for t: slot_t do
    if t != s & slots[t].valid & slots[t].age < slots[s].age then
      slots[t].age := slots[t].age + 1;
    endif;
  endfor;
  slots[s].age := 0;
end;

function find_slot(l: line_t): 0..BUFFER_LINES;
begin
  for s: slot_t do
    if slots[s].valid & slots[s].line = l then return s; endif;
  endfor;
  return BUFFER_LINES;
end;

-- victim: invalid first, then the oldest nontemporal line, then the oldest line
function victim(): slot_t;
var best: slot_t; found: boolean;
begin
  for s: slot_t do
    if !slots[s].valid then return s; endif;
  endfor;
  found := false;
  best := 0;
  for s: slot_t do
    if !slots[s].temporal & (!found | slots[s].age > slots[best].age) then
      best := s;
      found := true;
    endif;
  endfor;
  if found then return best; endif;
  for s: slot_t do
    if slots[s].age > slots[best].age then best := s; endif;
  endfor;
  return best;
end;

-- PROGRAM
ruleset kind: op_kind_t; l: line_t; m0: boolean; m1: boolean; ix: boolean do
  rule "dispatch"
    dispatched < OPS & !inval_pending & (m0 | m1) & (kind = LOAD | !ix)
  ==>
  var i: op_t;
  begin
    i := dispatched;
    ops[i].kind := kind;
    ops[i].line := l;
    ops[i].mask[0] := m0;
    ops[i].mask[1] := m1;
    ops[i].indexed := ix;
    ops[i].state := OP_WAIT;
    ops[i].writes := 0;
    ops[i].sent := false;
    if kind = STORE then
      ops[i].value := next_version;
      for w: word_t do
        if ops[i].mask[w] then architectural[l][w] := next_version; endif;
      endfor;
      next_version := next_version + 1;
    else
      ops[i].expected := architectural[l];
    endif;
    dispatched := dispatched + 1;
  end;
endruleset;

-- The core stores to memory on its own path only when nothing is pending, then invalidates the line
ruleset l: line_t; w: word_t do
  rule "scalar store"
    scalar_stores < SCALAR_STORES & !inval_pending & !loads_pending() & !stores_pending()
  ==>
  begin
    memory[l][w] := next_version;
    architectural[l][w] := next_version;
    next_version := next_version + 1;
    scalar_stores := scalar_stores + 1;
    inval_pending := true;
    inval_line := l;
  end;
endruleset;

-- LOAD-STORE UNIT
ruleset i: op_t do
  rule "load request accepted"
    i < dispatched & ops[i].kind = LOAD & ops[i].state = OP_WAIT
    & !older_op_waiting(i, LOAD) & !older_overlapping_store_pending(i)
  ==>
  begin
    ops[i].state := OP_ACCEPTED;
  end;

  rule "store write accepted"
    i < dispatched & ops[i].kind = STORE & ops[i].state = OP_WAIT
    & !older_op_waiting(i, STORE) & !older_load_unaccepted(i)
  ==>
  begin
    ops[i].state := OP_ACCEPTED;
  end;
endruleset;

-- LINE BUFFER
ruleset i: op_t do
  rule "load hits a line"
    i < dispatched & ops[i].kind = LOAD & ops[i].state = OP_ACCEPTED & ops[i].indexed
    & find_slot(ops[i].line) < BUFFER_LINES
  ==>
  var s: slot_t;
  begin
    s := find_slot(ops[i].line);
    slots[s].temporal := true;
    touch(s);
    deliver(i, slots[s].data);
  end;

  ruleset m: mshr_t do
    rule "load joins an MSHR"
      i < dispatched & ops[i].kind = LOAD & ops[i].state = OP_ACCEPTED & ops[i].indexed
      & find_slot(ops[i].line) = BUFFER_LINES
      & mshrs[m].state = M_SENT & mshrs[m].line = ops[i].line & mshrs[m].joinable
    ==>
    begin
      ops[i].state := OP_MISS;
      ops[i].mshr := m;
    end;

    rule "load takes an MSHR"
      i < dispatched & ops[i].kind = LOAD & ops[i].state = OP_ACCEPTED
      & (!ops[i].indexed | find_slot(ops[i].line) = BUFFER_LINES)
      & mshrs[m].state = M_FREE & !write_awaiting_b(ops[i].line)
    ==>
    begin
      mshrs[m].state := M_SENT;
      mshrs[m].line := ops[i].line;
      mshrs[m].allocate := ops[i].indexed & !nontemporal[ops[i].line];
      mshrs[m].joinable := true;
      ops[i].state := OP_MISS;
      ops[i].mshr := m;
    end;

    -- memory answers reads in any order, possibly with an error
    ruleset failed: boolean do
      rule "fill returns"
        mshrs[m].state = M_SENT
      ==>
      var s: slot_t; data: words_t;
      begin
        assert !write_awaiting_b(mshrs[m].line) "read and write of one line outstanding together";
        if failed then
          for w: word_t do data[w] := MAX_VERSION; endfor;
        else
          data := memory[mshrs[m].line];
        endif;
        for j: op_t do
          if j < dispatched & ops[j].kind = LOAD & ops[j].state = OP_MISS & ops[j].mshr = m then
            if failed then
              ops[j].state := OP_DONE;
              undefine ops[j].expected;
              undefine ops[j].mshr;
              undefine ops[j].indexed;
            else
              deliver(j, data);
            endif;
          endif;
        endfor;
        if mshrs[m].allocate & !failed & find_slot(mshrs[m].line) = BUFFER_LINES then
          s := victim();
          if slots[s].valid then nontemporal[slots[s].line] := !slots[s].temporal; endif;
          slots[s].valid := true;
          slots[s].line := mshrs[m].line;
          slots[s].data := data;
          slots[s].temporal := false;
          slots[s].age := BUFFER_LINES - 1;
          touch(s);
        endif;
        undefine mshrs[m];
        mshrs[m].state := M_FREE;
      end;
    endruleset;
  endruleset;

  -- writes go out in order and wait for every read of their line
  rule "store write sent"
    i < dispatched & ops[i].kind = STORE & ops[i].state = OP_ACCEPTED & !ops[i].sent
    & !older_write_unsent(i) & !read_outstanding(ops[i].line)
  ==>
  var s: 0..BUFFER_LINES;
  begin
    for j: op_t do
      if j < i & ops[j].kind = STORE then
        assert ops[j].sent | ops[j].state = OP_DONE "writes sent out of order";
      endif;
    endfor;
    s := find_slot(ops[i].line);
    if s < BUFFER_LINES then
      for w: word_t do
        if ops[i].mask[w] then slots[s].data[w] := ops[i].value; endif;
      endfor;
    endif;
    ops[i].sent := true;
  end;

  ruleset failed: boolean do
    rule "write acknowledged"
      i < dispatched & ops[i].kind = STORE & ops[i].sent & !older_unacked_sent(i)
    ==>
    var s: 0..BUFFER_LINES;
    begin
      assert !read_on_bus(ops[i].line) "write performed while a read of its line is outstanding";
      if failed then
        refused[ops[i].line] := true;
      else
        for w: word_t do
          if ops[i].mask[w] then memory[ops[i].line][w] := ops[i].value; endif;
        endfor;
      endif;
      ops[i].writes := ops[i].writes + 1;
      assert ops[i].writes = 1 "store element written twice";
      if failed then
        s := find_slot(ops[i].line);
        if s < BUFFER_LINES then slots[s].valid := false; endif;
      endif;
      ops[i].sent := false;
      ops[i].state := OP_DONE;
      undefine ops[i].value;
      undefine ops[i].writes;
    end;
  endruleset;
endruleset;

rule "invalidate"
  inval_pending
==>
var s: 0..BUFFER_LINES;
begin
  s := find_slot(inval_line);
  if s < BUFFER_LINES then slots[s].valid := false; endif;
  for m: mshr_t do
    if mshrs[m].state = M_SENT & mshrs[m].line = inval_line then
      mshrs[m].allocate := false;
      mshrs[m].joinable := false;
    endif;
  endfor;
  inval_pending := false;
end;

-- START
startstate
begin
  for l: line_t do
    for w: word_t do
      memory[l][w] := 0;
      architectural[l][w] := 0;
    endfor;
    nontemporal[l] := false;
    refused[l] := false;
  endfor;
  for i: op_t do
    undefine ops[i];
  endfor;
  for m: mshr_t do
    undefine mshrs[m];
    mshrs[m].state := M_FREE;
  endfor;
  for s: slot_t do
    undefine slots[s];
    slots[s].valid := false;
  endfor;
  dispatched := 0;
  next_version := 1;
  scalar_stores := 0;
  inval_pending := false;
  undefine inval_line;
end;

-- PROPERTIES
invariant "a line is never held twice"
  forall s: slot_t do forall t: slot_t do
    (s != t & slots[s].valid & slots[t].valid) -> slots[s].line != slots[t].line
  endforall endforall;

invariant "a resident line matches memory or a write in flight"
  forall s: slot_t do
    slots[s].valid -> (slots[s].data = memory[slots[s].line] | write_awaiting_b(slots[s].line)
                       | (inval_pending & inval_line = slots[s].line)
                       | exists j: op_t do j < dispatched & ops[j].kind = STORE & ops[j].line = slots[s].line
                                           & ops[j].state = OP_ACCEPTED endexists)
  endforall;

liveness "every instruction completes"
  dispatched = OPS & forall i: op_t do ops[i].state = OP_DONE endforall;

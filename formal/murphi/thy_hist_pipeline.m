-- Histogrammer pending table, cycle model

const
  ENTRIES: 2;
  WORDS_PER_BANK: 2;
  LANES: 2;
  BIN_MAX: 2;
  COUNT_MAX: 2;
  FRAME_RECORDS: 3;

  -- Let a new frame start while the last one drains. When false, swaps are
  -- not requested and ENABLE is set only after every bank has closed, which
  -- leaves room for longer frames.
  OVERLAP_FRAMES: true;

  -- Count saturated increments at the B response, together with the written
  -- ones. When false they are counted in the second stage of the write issue,
  -- and a bank can close while a write whose increments all saturated is
  -- still outstanding.
  SATURATED_AT_RESPONSE: true;

type
  entry_t: 0..ENTRIES-1;
  choice_t: 0..ENTRIES;
  bank_t: scalarset(2);
  index_t: scalarset(WORDS_PER_BANK);
  lane_t: scalarset(LANES);
  value_t: 0..BIN_MAX;
  count_t: 0..COUNT_MAX;
  tally_t: 0..31;
  records_t: 0..FRAME_RECORDS;
  balance_t: -8..16;

  entry_state_t: enum { FREE, READING, WRITE_QUEUED, WRITING };
  bank_state_t: enum { DIRTY, CLEARING, CLEAN, ACTIVE, DRAINING, CLOSED };

  counts_t: array [lane_t] of count_t;
  values_t: array [lane_t] of value_t;

  update_t: record
    full: boolean;
    bank: bank_t;
    index: index_t;
    lane: lane_t;
  end;

  entry_rec_t: record
    state: entry_state_t;
    bank: bank_t;
    index: index_t;
    count: counts_t;
    kept: values_t;
    sent: boolean;
    amount: counts_t;
    saturated: counts_t;
  end;

  stage_t: record
    full: boolean;
    entry: entry_t;
    taken: counts_t;
    kept: values_t;
  end;

var
  table: array [entry_t] of entry_rec_t;
  stage: stage_t;
  turn: entry_t;
  pipe: update_t;
  head: update_t;
  memory: array [bank_t] of array [index_t] of values_t;
  balance: array [bank_t] of array [index_t] of array [lane_t] of balance_t;
  outstanding: array [bank_t] of tally_t;
  bank: array [bank_t] of bank_state_t;
  enable: boolean;
  active: bank_t;
  swap_pending: boolean;
  records: records_t;

function open(b: bank_t): boolean;
begin
  return bank[b] = ACTIVE | bank[b] = DRAINING;
end;

function holds(e: entry_t; b: bank_t; i: index_t): boolean;
begin
  return table[e].state != FREE & table[e].bank = b & table[e].index = i;
end;

-- Count the increments of one bin held anywhere in the block
function held(b: bank_t; i: index_t; l: lane_t): balance_t;
var sum: balance_t;
begin
  sum := 0;
  if pipe.full & pipe.bank = b & pipe.index = i & pipe.lane = l then sum := sum + 1; endif;
  if head.full & head.bank = b & head.index = i & head.lane = l then sum := sum + 1; endif;
  for e: entry_t do
    if holds(e, b, i) then
      sum := sum + table[e].count[l];
      if stage.full & stage.entry = e then sum := sum + stage.taken[l]; endif;
      if table[e].state = WRITING & table[e].sent then
        sum := sum + table[e].amount[l];
        if SATURATED_AT_RESPONSE then sum := sum + table[e].saturated[l]; endif;
      endif;
    endif;
  endfor;
  return sum;
end;

-- Check both identities of every bin and bank
function books_balance(): boolean;
var sum: tally_t; bin: balance_t;
begin
  for b: bank_t do
    sum := 0;
    for i: index_t do
      for l: lane_t do
        bin := held(b, i, l);
        if bin != balance[b][i][l] then return false; endif;
        sum := sum + bin;
      endfor;
    endfor;
    if sum != outstanding[b] then return false; endif;
  endfor;
  return true;
end;

-- Test whether anything of the block still refers to a bank
function bank_busy(b: bank_t): boolean;
begin
  if pipe.full & pipe.bank = b then return true; endif;
  if head.full & head.bank = b then return true; endif;
  for e: entry_t do
    if table[e].state != FREE & table[e].bank = b then return true; endif;
  endfor;
  return false;
end;

procedure free_entry(e: entry_t);
begin
  undefine table[e];
  table[e].state := FREE;
end;

procedure lose(b: bank_t; i: index_t; l: lane_t; n: balance_t);
begin
  balance[b][i][l] := balance[b][i][l] - n;
  outstanding[b] := outstanding[b] - n;
end;

-- Reset
startstate "reset"
begin
  for e: entry_t do free_entry(e); endfor;
  undefine stage;
  stage.full := false;
  turn := 0;
  undefine pipe;
  pipe.full := false;
  undefine head;
  head.full := false;
  undefine memory;
  for b: bank_t do
    for i: index_t do
      for l: lane_t do balance[b][i][l] := 0; endfor;
    endfor;
    outstanding[b] := 0;
    bank[b] := DIRTY;
  endfor;
  enable := false;
  undefine active;
  swap_pending := false;
  records := 0;
end;

-- One clock of the table
ruleset pass: boolean; read_choice: choice_t; read_error: boolean;
        write_choice: choice_t; write_error: boolean do
rule "clock"
  (read_choice = 0 -> !read_error) &
  (write_choice = 0 -> !write_error) &
  (read_choice != 0 -> table[read_choice - 1].state = READING & !stage.full) &
  (write_choice != 0 -> table[write_choice - 1].state = WRITING & table[write_choice - 1].sent) &
  (!pipe.full -> pass)
==>
var
  hit: choice_t;
  allocate: choice_t;
  issue: choice_t;
  consumed: boolean;
  lost_hit: boolean;
  nonzero: boolean;
  e: entry_t;
  b: bank_t;
  i: index_t;
  sum: balance_t;
  next_stage: stage_t;
begin
  -- Look up the head against the registered tags
  hit := 0;
  allocate := 0;
  consumed := false;
  if head.full then
    for k: entry_t do
      if holds(k, head.bank, head.index) then
        assert hit = 0 "two entries hold one word";
        hit := k + 1;
      endif;
    endfor;
    if hit != 0 then
      consumed := table[hit - 1].count[head.lane] < COUNT_MAX;
    else
      for k: entry_t do
        if allocate = 0 & table[k].state = FREE then allocate := k + 1; endif;
      endfor;
      consumed := allocate != 0;
    endif;
  endif;
  lost_hit := consumed & hit != 0 &
              ((read_error & read_choice = hit) | (write_error & write_choice = hit));

  -- Record the meetings that the model must reach
  cover "a miss waits for a free entry" head.full & hit = 0 & allocate = 0 | !OVERLAP_FRAMES;
  cover "a hit waits on a full count" head.full & hit != 0 & !consumed | OVERLAP_FRAMES;
  cover "a hit meets a lost response" lost_hit;
  cover "a hit meets the first stage" consumed & hit != 0 & table[hit - 1].state = WRITE_QUEUED &
    forall k: entry_t do k = hit - 1 | table[k].state != WRITE_QUEUED end;
  cover "a hit meets a B with no counts" consumed & hit != 0 & hit = write_choice & !write_error &
    forall l: lane_t do table[hit - 1].count[l] = 0 end;
  cover "an R waits for a write-back" stage.full & exists k: entry_t do table[k].state = READING end;

  -- Pick the write issue round-robin
  issue := 0;
  for k: entry_t do
    e := (turn + k) % ENTRIES;
    if issue = 0 & table[e].state = WRITE_QUEUED then issue := e + 1; endif;
  endfor;

  -- Second stage: add, saturate, write back and send on W
  if stage.full then
    e := stage.entry;
    b := table[e].bank;
    i := table[e].index;
    for l: lane_t do
      sum := stage.kept[l] + stage.taken[l];
      if sum > BIN_MAX then
        table[e].kept[l] := BIN_MAX;
        table[e].saturated[l] := sum - BIN_MAX;
      else
        table[e].kept[l] := sum;
        table[e].saturated[l] := 0;
      endif;
      table[e].amount[l] := stage.taken[l] - table[e].saturated[l];
      if !SATURATED_AT_RESPONSE then lose(b, i, l, table[e].saturated[l]); endif;
    endfor;
    table[e].sent := true;
  endif;

  -- First stage: take the counts and read the data RAM
  undefine next_stage;
  next_stage.full := false;
  if issue != 0 then
    e := issue - 1;
    next_stage.full := true;
    next_stage.entry := e;
    next_stage.taken := table[e].count;
    next_stage.kept := table[e].kept;
    for l: lane_t do table[e].count[l] := 0; endfor;
    table[e].state := WRITING;
    table[e].sent := false;
    undefine table[e].amount;
    undefine table[e].saturated;
    turn := (e + 1) % ENTRIES;
  endif;
  stage := next_stage;

  -- R return
  if read_choice != 0 then
    e := read_choice - 1;
    b := table[e].bank;
    i := table[e].index;
    if read_error then
      for l: lane_t do lose(b, i, l, table[e].count[l]); endfor;
      free_entry(e);
    else
      table[e].kept := memory[b][i];
      table[e].state := WRITE_QUEUED;
    endif;
  endif;

  -- B return
  if write_choice != 0 then
    e := write_choice - 1;
    b := table[e].bank;
    i := table[e].index;
    if write_error then
      for l: lane_t do
        lose(b, i, l, table[e].count[l] + table[e].amount[l]);
        if SATURATED_AT_RESPONSE then lose(b, i, l, table[e].saturated[l]); endif;
      endfor;
      free_entry(e);
    else
      assert open(b) "a write lands outside its frame";
      nonzero := consumed & hit = write_choice;
      for l: lane_t do
        balance[b][i][l] := balance[b][i][l] - (table[e].kept[l] - memory[b][i][l]);
        memory[b][i][l] := table[e].kept[l];
        outstanding[b] := outstanding[b] - table[e].amount[l];
        if SATURATED_AT_RESPONSE then lose(b, i, l, table[e].saturated[l]); endif;
        if table[e].count[l] != 0 then nonzero := true; endif;
      endfor;
      if nonzero then
        table[e].state := WRITE_QUEUED;
        table[e].sent := false;
        undefine table[e].amount;
        undefine table[e].saturated;
      else
        free_entry(e);
      endif;
    endif;
  endif;

  -- Apply the head's update
  if consumed then
    b := head.bank;
    i := head.index;
    assert open(b) "an update reaches the table outside its frame";
    if lost_hit then
      lose(b, i, head.lane, 1);
    elsif hit != 0 then
      e := hit - 1;
      table[e].count[head.lane] := table[e].count[head.lane] + 1;
    else
      e := allocate - 1;
      table[e].state := READING;
      table[e].bank := b;
      table[e].index := i;
      for l: lane_t do table[e].count[l] := 0; endfor;
      table[e].count[head.lane] := 1;
      table[e].sent := false;
    endif;
    undefine head;
    head.full := false;
  endif;

  -- Move the pipeline into the FIFO, or reject its record
  if pipe.full then
    if !pass then
      lose(pipe.bank, pipe.index, pipe.lane, 1);
      undefine pipe;
      pipe.full := false;
    elsif !head.full then
      head := pipe;
      undefine pipe;
      pipe.full := false;
    endif;
  endif;
end;
end;

-- Accept a record into the active bank
-- The pipelines have any latency, so a record enters them between clocks of
-- the table.
ruleset index: index_t; lane: lane_t do
rule "accept"
  enable & !swap_pending & !pipe.full & records < FRAME_RECORDS
==>
begin
  pipe.full := true;
  pipe.bank := active;
  pipe.index := index;
  pipe.lane := lane;
  balance[active][index][lane] := balance[active][index][lane] + 1;
  outstanding[active] := outstanding[active] + 1;
  records := records + 1;
end;
end;

-- Set ENABLE on a clean bank
ruleset b: bank_t do
rule "enable"
  !enable & bank[b] = CLEAN &
  (OVERLAP_FRAMES | forall c: bank_t do bank[c] != DRAINING end)
==>
begin
  enable := true;
  active := b;
  bank[b] := ACTIVE;
  records := 0;
end;
end;

-- Clear ENABLE
rule "disable"
  enable
==>
begin
  bank[active] := DRAINING;
  enable := false;
  undefine active;
  swap_pending := false;
  records := 0;
end;

-- Request a swap
rule "swap request"
  OVERLAP_FRAMES & enable & !swap_pending
==>
begin
  swap_pending := true;
end;

-- Take a pending swap once the standby bank is clean
ruleset b: bank_t do
rule "swap"
  enable & swap_pending & b != active & bank[b] = CLEAN
==>
begin
  bank[active] := DRAINING;
  active := b;
  bank[b] := ACTIVE;
  swap_pending := false;
  records := 0;
end;
end;

-- Close a drained bank
-- The host reads the frame at once, so the words are left undefined.
ruleset b: bank_t do
rule "close"
  bank[b] = DRAINING & outstanding[b] = 0
==>
begin
  undefine memory[b];
  bank[b] := CLOSED;
end;
end;

-- Clear a bank in one step
ruleset b: bank_t do
rule "clear"
  bank[b] = DIRTY | bank[b] = CLOSED
==>
begin
  for e: entry_t do
    assert table[e].state = FREE | table[e].bank != b "a clear meets a table transaction";
  endfor;
  for i: index_t do
    for l: lane_t do
      memory[b][i][l] := 0;
      balance[b][i][l] := 0;
    endfor;
  endfor;
  bank[b] := CLEAN;
end;
end;

-- Reach saturation and the swap
cover "a write saturates" OVERLAP_FRAMES |
  exists e: entry_t do table[e].state = WRITING & table[e].sent &
    exists l: lane_t do table[e].saturated[l] > 0 end end;
cover "two frames in the table" !OVERLAP_FRAMES |
  (exists e: entry_t do table[e].state != FREE & bank[table[e].bank] = DRAINING end &
   exists e: entry_t do table[e].state != FREE & bank[table[e].bank] = ACTIVE end);

-- Ownership
invariant "one entry per word"
  forall e: entry_t do forall f: entry_t do
    (e < f & table[e].state != FREE & table[f].state != FREE) ->
      !(table[e].bank = table[f].bank & table[e].index = table[f].index)
  end end;

-- Data and outstanding counts
invariant "memory and table add up to the increments"
  books_balance();

-- Order
invariant "a closed bank holds nothing"
  forall b: bank_t do !open(b) -> !bank_busy(b) end;

invariant "one active bank while enabled"
  forall b: bank_t do (bank[b] = ACTIVE) = (enable & active = b) end;

-- Progress
liveness "the FIFO head moves" !head.full;
liveness "every bank closes" forall b: bank_t do bank[b] != DRAINING end;
liveness "the table empties" forall e: entry_t do table[e].state = FREE end;

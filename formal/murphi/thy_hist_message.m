-- Histogrammer pending table, clear and banks, message model

const
  ENTRIES: 2;
  WORDS_PER_BANK: 2;
  LANES: 2;
  BIN_MAX: 2;
  COUNT_MAX: 2;
  FRAME_RECORDS: 2;
  CLEAR_OUTSTANDING: 2;
  CHANNEL_DEPTH: 2;

  -- Let a new frame start while the last one drains. When false, swaps are
  -- not requested and ENABLE is set only after every bank has closed.
  OVERLAP_FRAMES: true;

  -- Count saturated increments at the B response, together with the written
  -- ones. When false they are counted when the write is issued.
  SATURATED_AT_RESPONSE: true;

  -- After an error the clear stops issuing bursts and sends its bank to dirty
  -- only once every burst has its response. When false the bank goes to dirty
  -- at the first error.
  CLEAR_WAITS_FOR_RESPONSES: true;

  -- Refuse base and size writes while a clear runs. When false they are
  -- refused only while records are in the pipelines, the FIFO or the table.
  IDLE_INCLUDES_CLEAR: true;

type
  entry_t: 0..ENTRIES-1;
  bank_t: scalarset(2);
  index_t: scalarset(WORDS_PER_BANK);
  lane_t: scalarset(LANES);
  value_t: 0..BIN_MAX;
  count_t: 0..COUNT_MAX;
  tally_t: 0..31;
  balance_t: -8..16;
  records_t: 0..FRAME_RECORDS;
  slot_t: 0..CHANNEL_DEPTH;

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
    amount: counts_t;
    saturated: counts_t;
  end;

  -- AR, R and B of one table ID, at most one of each outstanding
  port_t: record
    ar: boolean;
    r: boolean;
    r_ok: boolean;
    r_data: values_t;
    b: boolean;
    b_ok: boolean;
  end;

  -- AW with its W beats, in channel order
  write_t: record
    by_clear: boolean;
    entry: entry_t;
    bank: bank_t;
    index: index_t;
    data: values_t;
  end;

  clear_b_t: record
    bank: bank_t;
    index: index_t;
    ok: boolean;
  end;

var
  feed: update_t;
  table: array [entry_t] of entry_rec_t;
  port: array [entry_t] of port_t;
  channel: array [0..CHANNEL_DEPTH-1] of write_t;
  channel_used: slot_t;
  clear_b: array [0..CLEAR_OUTSTANDING-1] of clear_b_t;
  clear_b_used: 0..CLEAR_OUTSTANDING;
  clear_busy: boolean;
  clear_bank: bank_t;
  clear_todo: array [index_t] of boolean;
  clear_outstanding: 0..CLEAR_OUTSTANDING;
  clear_failed: boolean;
  clear_word: array [bank_t] of array [index_t] of boolean;
  memory: array [bank_t] of array [index_t] of values_t;
  balance: array [bank_t] of array [index_t] of array [lane_t] of balance_t;
  outstanding: array [bank_t] of tally_t;
  bank: array [bank_t] of bank_state_t;
  bank_error: array [bank_t] of boolean;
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

-- Count a bin's increments not yet in memory, or not yet answered
function held(b: bank_t; i: index_t; l: lane_t; answered: boolean): balance_t;
var sum: balance_t;
begin
  sum := 0;
  if feed.full & feed.bank = b & feed.index = i & feed.lane = l then sum := 1; endif;
  for e: entry_t do
    if holds(e, b, i) then
      sum := sum + table[e].count[l];
      if table[e].state = WRITING then
        if SATURATED_AT_RESPONSE then sum := sum + table[e].saturated[l]; endif;
        if answered | !(port[e].b & port[e].b_ok) then sum := sum + table[e].amount[l]; endif;
      endif;
    endif;
  endfor;
  return sum;
end;

-- Check memory against the increments of every open bin, and the
-- outstanding count of every bank
function books_balance(): boolean;
var sum: tally_t;
begin
  for b: bank_t do
    sum := 0;
    for i: index_t do
      for l: lane_t do
        if open(b) & held(b, i, l, false) != balance[b][i][l] then return false; endif;
        sum := sum + held(b, i, l, true);
      endfor;
    endfor;
    if sum != outstanding[b] then return false; endif;
  endfor;
  return true;
end;

function transactions(b: bank_t; i: index_t): 0..4;
var n: 0..4;
begin
  n := 0;
  if clear_word[b][i] then n := n + 1; endif;
  for e: entry_t do
    if holds(e, b, i) & (table[e].state = READING | table[e].state = WRITING) then n := n + 1; endif;
  endfor;
  return n;
end;

function bank_busy(b: bank_t): boolean;
begin
  if feed.full & feed.bank = b then return true; endif;
  for e: entry_t do
    if table[e].state != FREE & table[e].bank = b then return true; endif;
  endfor;
  return false;
end;

function table_idle(): boolean;
begin
  return !feed.full & forall e: entry_t do table[e].state = FREE end;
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

procedure push_write(w: write_t);
begin
  assert channel_used < CHANNEL_DEPTH "write channel overflow";
  channel[channel_used] := w;
  channel_used := channel_used + 1;
end;

procedure start_frame(b: bank_t);
begin
  for i: index_t do
    for l: lane_t do
      assert memory[b][i][l] = 0 "a frame starts on a word that is not zero";
      balance[b][i][l] := 0;
    endfor;
  endfor;
  bank[b] := ACTIVE;
  active := b;
  records := 0;
end;

-- Finish the clear once every burst has its response
procedure finish_clear();
begin
  if clear_failed then
    bank[clear_bank] := DIRTY;
    bank_error[clear_bank] := true;
  elsif bank[clear_bank] = CLEARING then
    bank[clear_bank] := CLEAN;
  endif;
  clear_busy := false;
  undefine clear_bank;
  undefine clear_todo;
  undefine clear_failed;
  clear_outstanding := 0;
end;

-- Reset
startstate "reset"
begin
  undefine feed;
  feed.full := false;
  for e: entry_t do
    free_entry(e);
    undefine port[e];
    port[e].ar := false;
    port[e].r := false;
    port[e].b := false;
  endfor;
  undefine channel;
  channel_used := 0;
  undefine clear_b;
  clear_b_used := 0;
  clear_busy := false;
  undefine clear_bank;
  undefine clear_todo;
  clear_outstanding := 0;
  undefine clear_failed;
  undefine memory;
  for b: bank_t do
    for i: index_t do
      clear_word[b][i] := false;
      for l: lane_t do balance[b][i][l] := 0; endfor;
    endfor;
    outstanding[b] := 0;
    bank[b] := DIRTY;
    bank_error[b] := false;
  endfor;
  enable := false;
  undefine active;
  swap_pending := false;
  records := 0;
end;

-- Accept a record into the active bank
ruleset i: index_t; l: lane_t do
rule "accept"
  enable & !swap_pending & !feed.full & records < FRAME_RECORDS
==>
begin
  feed.full := true;
  feed.bank := active;
  feed.index := i;
  feed.lane := l;
  balance[active][i][l] := balance[active][i][l] + 1;
  outstanding[active] := outstanding[active] + 1;
  records := records + 1;
end;
end;

-- Reject a record in the pipelines
rule "reject"
  feed.full
==>
begin
  lose(feed.bank, feed.index, feed.lane, 1);
  undefine feed;
  feed.full := false;
end;

-- Deliver the FIFO head to the table
rule "update"
  feed.full
==>
var hit: 0..ENTRIES; spare: 0..ENTRIES; e: entry_t;
begin
  hit := 0;
  spare := 0;
  for k: entry_t do
    if holds(k, feed.bank, feed.index) then hit := k + 1; endif;
    if spare = 0 & table[k].state = FREE then spare := k + 1; endif;
  endfor;
  assert open(feed.bank) "an update reaches the table outside its frame";
  if hit != 0 then
    e := hit - 1;
    if table[e].count[feed.lane] < COUNT_MAX then
      table[e].count[feed.lane] := table[e].count[feed.lane] + 1;
      undefine feed;
      feed.full := false;
    endif;
  elsif spare != 0 then
    e := spare - 1;
    table[e].state := READING;
    table[e].bank := feed.bank;
    table[e].index := feed.index;
    for l: lane_t do table[e].count[l] := 0; endfor;
    table[e].count[feed.lane] := 1;
    assert !port[e].ar & !port[e].r "a second read on one ID";
    port[e].ar := true;
    undefine feed;
    feed.full := false;
  endif;
end;

-- Answer a read
ruleset e: entry_t; ok: boolean do
rule "slave read"
  port[e].ar
==>
begin
  port[e].ar := false;
  port[e].r := true;
  port[e].r_ok := ok;
  if ok then
    port[e].r_data := memory[table[e].bank][table[e].index];
  endif;
end;
end;

-- Deliver R to the table
ruleset e: entry_t do
rule "R"
  port[e].r
==>
var b: bank_t; i: index_t;
begin
  assert table[e].state = READING "R for an entry that is not reading";
  b := table[e].bank;
  i := table[e].index;
  if port[e].r_ok then
    table[e].kept := port[e].r_data;
    table[e].state := WRITE_QUEUED;
  else
    for l: lane_t do lose(b, i, l, table[e].count[l]); endfor;
    free_entry(e);
    bank_error[b] := true;
  endif;
  undefine port[e];
  port[e].ar := false;
  port[e].r := false;
  port[e].b := false;
end;
end;

-- Issue a table write
ruleset e: entry_t do
rule "write issue"
  table[e].state = WRITE_QUEUED & channel_used < CHANNEL_DEPTH
==>
var w: write_t; sum: 0..BIN_MAX+COUNT_MAX;
begin
  for l: lane_t do
    sum := table[e].kept[l] + table[e].count[l];
    if sum > BIN_MAX then
      table[e].saturated[l] := sum - BIN_MAX;
      sum := BIN_MAX;
    else
      table[e].saturated[l] := 0;
    endif;
    table[e].amount[l] := table[e].count[l] - table[e].saturated[l];
    table[e].kept[l] := sum;
    table[e].count[l] := 0;
    if !SATURATED_AT_RESPONSE then
      lose(table[e].bank, table[e].index, l, table[e].saturated[l]);
    endif;
  endfor;
  table[e].state := WRITING;
  w.by_clear := false;
  w.entry := e;
  w.bank := table[e].bank;
  w.index := table[e].index;
  w.data := table[e].kept;
  push_write(w);
end;
end;

-- Issue a clear burst
-- The bursts of a bank go out in any order, which covers the ascending order
-- of the design and keeps the words symmetric.
ruleset i: index_t do
rule "clear burst"
  clear_busy & !clear_failed & clear_todo[i] &
  clear_outstanding < CLEAR_OUTSTANDING & channel_used < CHANNEL_DEPTH
==>
var w: write_t;
begin
  w.by_clear := true;
  undefine w.entry;
  w.bank := clear_bank;
  w.index := i;
  for l: lane_t do w.data[l] := 0; endfor;
  assert !clear_word[w.bank][w.index] "a second clear burst on one word";
  clear_word[w.bank][w.index] := true;
  push_write(w);
  clear_todo[i] := false;
  clear_outstanding := clear_outstanding + 1;
end;
end;

-- Take the oldest AW and its W beats into memory
ruleset ok: boolean do
rule "slave write"
  channel_used > 0
==>
var w: write_t;
begin
  w := channel[0];
  for k: 0..CHANNEL_DEPTH-2 do channel[k] := channel[k + 1]; endfor;
  undefine channel[CHANNEL_DEPTH - 1];
  channel_used := channel_used - 1;
  if w.by_clear then
    assert bank[w.bank] = CLEARING | bank[w.bank] = DIRTY "a clear burst lands in a frame";
    if ok then
      memory[w.bank][w.index] := w.data;
    else
      undefine memory[w.bank][w.index];
    endif;
    assert clear_b_used < CLEAR_OUTSTANDING "clear B overflow";
    clear_b[clear_b_used].bank := w.bank;
    clear_b[clear_b_used].index := w.index;
    clear_b[clear_b_used].ok := ok;
    clear_b_used := clear_b_used + 1;
  else
    assert open(w.bank) "a table write lands outside its frame";
    if ok then
      for l: lane_t do
        balance[w.bank][w.index][l] := balance[w.bank][w.index][l]
                                       - (w.data[l] - memory[w.bank][w.index][l]);
      endfor;
      memory[w.bank][w.index] := w.data;
    endif;
    assert !port[w.entry].b "a second B on one ID";
    port[w.entry].b := true;
    port[w.entry].b_ok := ok;
  endif;
end;
end;

-- Deliver a table B
ruleset e: entry_t do
rule "B"
  port[e].b
==>
var b: bank_t; i: index_t; nonzero: boolean;
begin
  assert table[e].state = WRITING "B for an entry that is not writing";
  b := table[e].bank;
  i := table[e].index;
  if port[e].b_ok then
    nonzero := false;
    for l: lane_t do
      outstanding[b] := outstanding[b] - table[e].amount[l];
      if SATURATED_AT_RESPONSE then lose(b, i, l, table[e].saturated[l]); endif;
      if table[e].count[l] != 0 then nonzero := true; endif;
    endfor;
    if nonzero then
      table[e].state := WRITE_QUEUED;
      undefine table[e].amount;
      undefine table[e].saturated;
    else
      free_entry(e);
    endif;
  else
    for l: lane_t do
      lose(b, i, l, table[e].count[l] + table[e].amount[l]);
      if SATURATED_AT_RESPONSE then lose(b, i, l, table[e].saturated[l]); endif;
    endfor;
    free_entry(e);
    bank_error[b] := true;
  endif;
  undefine port[e];
  port[e].ar := false;
  port[e].r := false;
  port[e].b := false;
end;
end;

-- Deliver the oldest B of the clear ID
rule "clear B"
  clear_b_used > 0
==>
var r: clear_b_t;
begin
  r := clear_b[0];
  for k: 0..CLEAR_OUTSTANDING-2 do clear_b[k] := clear_b[k + 1]; endfor;
  undefine clear_b[CLEAR_OUTSTANDING - 1];
  clear_b_used := clear_b_used - 1;
  clear_word[r.bank][r.index] := false;
  assert clear_busy & clear_outstanding > 0 "B on the clear ID with no burst outstanding";
  clear_outstanding := clear_outstanding - 1;
  if !r.ok then clear_failed := true; endif;
  if clear_failed & !CLEAR_WAITS_FOR_RESPONSES then
    finish_clear();
  elsif clear_outstanding = 0 & (clear_failed | forall i: index_t do !clear_todo[i] end) then
    finish_clear();
  endif;
end;

-- Start the clear of a bank that waits for it
ruleset b: bank_t do
rule "clear start"
  !clear_busy & bank[b] = CLEARING
==>
begin
  clear_busy := true;
  clear_bank := b;
  for i: index_t do clear_todo[i] := true; endfor;
  clear_outstanding := 0;
  clear_failed := false;
end;
end;

-- Write CLEAR
ruleset b: bank_t do
rule "CLEAR"
  bank[b] = DIRTY | bank[b] = CLOSED
==>
begin
  bank[b] := CLEARING;
  bank_error[b] := false;
end;
end;

-- Write a bank base while disabled and idle
-- A moved base leaves the bank's words unknown.
ruleset b: bank_t do
rule "base write"
  !enable & table_idle() &
  (bank[b] = DIRTY | bank[b] = CLEAN | bank[b] = CLOSED | bank[b] = CLEARING) &
  (IDLE_INCLUDES_CLEAR -> (!clear_busy & bank[b] != CLEARING & forall c: bank_t do bank[c] != DRAINING end))
==>
begin
  undefine memory[b];
  bank[b] := DIRTY;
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
  start_frame(b);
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
  swap_pending := false;
  start_frame(b);
end;
end;

-- Close a drained bank, whose words the host then reads
ruleset b: bank_t do
rule "close"
  bank[b] = DRAINING & outstanding[b] = 0
==>
begin
  undefine memory[b];
  bank[b] := CLOSED;
end;
end;

-- Reach saturation, clear errors and the swap
cover "a write saturates" OVERLAP_FRAMES |
  exists e: entry_t do table[e].state = WRITING &
    exists l: lane_t do table[e].saturated[l] > 0 end end;
cover "a clear fails with bursts outstanding" clear_busy & clear_failed & clear_outstanding > 0;
cover "a table write waits for the channel"
  channel_used = CHANNEL_DEPTH & exists e: entry_t do table[e].state = WRITE_QUEUED end;
cover "a swap waits for the clear" !OVERLAP_FRAMES | swap_pending & clear_busy;
cover "two frames in the table" !OVERLAP_FRAMES |
  (exists e: entry_t do table[e].state != FREE & bank[table[e].bank] = DRAINING end &
   exists e: entry_t do table[e].state != FREE & bank[table[e].bank] = ACTIVE end);

-- Ownership
invariant "one transaction per word"
  forall b: bank_t do forall i: index_t do transactions(b, i) <= 1 end end;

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

invariant "the clear engine works on a clearing bank"
  clear_busy -> bank[clear_bank] = CLEARING | clear_failed | !IDLE_INCLUDES_CLEAR;

-- Progress
liveness "every bank closes" forall b: bank_t do bank[b] != DRAINING end;
liveness "every clear finishes" !clear_busy;
liveness "the table empties" table_idle();

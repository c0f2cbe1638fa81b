-- Link protocol messages of one bundle: park, drain, wake, restart and move

-- End A is the bundle's leader and sends data flits. End B is the follower
-- and answers with control flits that carry its ACK records, credits and
-- link-state word. Every wire holds one flit, so flits on the two paths
-- overtake each other, and B's soft decoder holds one block. The run starts
-- from an initialized bundle, and only a few flits are sent and lost, so
-- the sequence numbers stay far from the wrap that link_messages.m covers.

const
  PATH_COUNT: 2;
  DATA_ENTRIES: 1;
  PSN_WINDOW: 2;
  PSN_SPACE: 8;
  PSN_HALF: 4;
  BSN_SPACE: 8;
  BSN_WINDOW: 2;
  BSN_OLD: 4;
  SERIAL_SPACE: 16;
  COUNTER_SPACE: 4;
  COUNTER_NEWER: 1;
  GEN_SPACE: 2;
  DOWN_BUDGET: 1;
  FLIT_BUDGET: 1;
  LOSS_BUDGET: 1;
  MOVE_BUDGET: 1;
  DRAIN_BUDGET: 1;
  MOVABLE_PATH: 1;
  PARKABLE_PATH: 1;

type
  path_t: 0..PATH_COUNT-1;
  data_idx_t: 0..DATA_ENTRIES-1;
  psn_t: 0..PSN_SPACE-1;
  psn_off_t: 0..PSN_WINDOW-1;
  psn_count_t: 0..PSN_WINDOW;
  map_idx_t: 1..PSN_WINDOW-1;
  bsn_t: 0..BSN_SPACE-1;
  bsn_off_t: 0..BSN_WINDOW-1;
  serial_t: 0..SERIAL_SPACE-1;
  counter_t: 0..COUNTER_SPACE-1;
  gen_t: 0..GEN_SPACE-1;
  epoch_t: 0..1;
  down_budget_t: 0..DOWN_BUDGET;
  flit_budget_t: 0..FLIT_BUDGET;
  loss_budget_t: 0..LOSS_BUDGET;
  move_budget_t: 0..MOVE_BUDGET;
  drain_budget_t: 0..DRAIN_BUDGET;

  path_state_t: enum {PS_DOWN, PS_ACTIVE, PS_DRAINING, PS_PARKED};
  intent_t: enum {INTENT_NONE, INTENT_PARK, INTENT_UP};
  kind_t: enum {KIND_DATA, KIND_CTRL};

  link_state_t: record
    intent: array[path_t] of intent_t;
    drained: array[path_t] of boolean;
    active: array[path_t] of boolean;
    counter: counter_t;
  end;

  ack_record_t: record
    epoch: epoch_t;
    base: psn_t;
    nak: boolean;
    map: array[map_idx_t] of boolean;
  end;

  -- A to B: data flits and control flits
  fwd_flit_t: record
    kind: kind_t;
    epoch: epoch_t;
    psn: psn_t;
    psn_low: psn_t;
    serial: serial_t;
    state: link_state_t;
  end;

  -- B to A: control flits
  rev_flit_t: record
    records: array[path_t] of ack_record_t;
    credit: bsn_t;
    state: link_state_t;
  end;

  fwd_wire_t: record
    valid: boolean;
    flit: fwd_flit_t;
  end;

  fwd_soft_t: record
    valid: boolean;
    path: path_t;
    flit: fwd_flit_t;
  end;

  -- Sender tables
  data_entry_t: record
    valid: boolean;
    gen: gen_t;
    serial: serial_t;
    mark: boolean;
    cur_path: path_t;
    cur_psn: psn_t;
  end;

  psn_entry_t: record
    open: boolean;
    data_path: path_t;
    data_idx: data_idx_t;
    gen: gen_t;
    serial: serial_t;
  end;

  sender_path_t: record
    state: path_state_t;
    member: boolean;
    epoch: epoch_t;
    next_psn: psn_t;
    psn_low: psn_t;
    entries: array[psn_off_t] of psn_entry_t;
    data: array[data_idx_t] of data_entry_t;
    drain_seen: counter_t;
  end;

  -- Receiver tables
  receiver_path_t: record
    state: path_state_t;
    member: boolean;
    epoch: epoch_t;
    base: psn_t;
    map: array[psn_off_t] of boolean;
    gap: boolean;
    drain_seen: counter_t;
  end;

  window_entry_t: record
    valid: boolean;
    serial: serial_t;
  end;

var
  a_path: array[path_t] of sender_path_t;
  a_next_serial: serial_t;
  a_credit: bsn_t;
  a_state: link_state_t;
  a_partner: link_state_t;

  b_path: array[path_t] of receiver_path_t;
  b_head: bsn_t;
  b_window: array[bsn_off_t] of window_entry_t;
  b_state: link_state_t;
  b_partner: link_state_t;
  b_soft: fwd_soft_t;

  fwd_wire: array[path_t] of fwd_wire_t;

  down_budget: down_budget_t;
  flit_budget: flit_budget_t;
  loss_budget: loss_budget_t;
  move_budget: move_budget_t;
  drain_budget: drain_budget_t;

  -- Ghost state for the checks
  b_expected: serial_t;
  rested: boolean;

-- Modular helpers

function psn_diff(high: psn_t; low: psn_t): psn_t;
begin
  return (high + PSN_SPACE - low) % PSN_SPACE;
end;

function bsn_diff(high: bsn_t; low: bsn_t): bsn_t;
begin
  return (high + BSN_SPACE - low) % BSN_SPACE;
end;

function serial_diff(high: serial_t; low: serial_t): serial_t;
begin
  return (high + SERIAL_SPACE - low) % SERIAL_SPACE;
end;

function bsn_of(serial: serial_t): bsn_t;
begin
  return serial % BSN_SPACE;
end;

-- An equal counter means the same word again, so it is applied as well
function counter_current(word: counter_t; seen: counter_t): boolean;
begin
  return (word + COUNTER_SPACE - seen) % COUNTER_SPACE <= COUNTER_NEWER;
end;

function other(p: path_t): path_t;
begin
  return PATH_COUNT - 1 - p;
end;

function outstanding(p: path_t): psn_count_t;
begin
  return psn_diff(a_path[p].next_psn, a_path[p].psn_low);
end;

function path_in_use(st: path_state_t): boolean;
begin
  return st = PS_ACTIVE | st = PS_DRAINING;
end;

function b_pending(p: path_t): boolean;
begin
  return b_soft.valid & b_soft.path = p;
end;

-- Receiver knows a flit with this serial (held in its window or released)
function b_received(serial: serial_t): boolean;
var d: bsn_t;
begin
  d := bsn_diff(bsn_of(serial), b_head);
  if d < BSN_WINDOW then
    return b_window[d].valid & b_window[d].serial = serial;
  endif;
  return serial_diff(b_expected, serial) >= 1 & serial_diff(b_expected, serial) <= BSN_OLD;
end;

procedure bump_counter(var word: link_state_t);
begin
  word.counter := (word.counter + 1) % COUNTER_SPACE;
end;

-- Each end holds a counter value until the partner has applied it, and no
-- flit on a wire is more than one change old, as the hold time and the
-- longest flight give at full size. A change waits until then.
function a_may_change(): boolean;
begin
  return b_partner.counter = a_state.counter &
         forall p: path_t do
           !fwd_wire[p].valid |
           (a_state.counter + COUNTER_SPACE - fwd_wire[p].flit.state.counter) % COUNTER_SPACE <= COUNTER_NEWER
         end;
end;

function b_may_change(): boolean;
begin
  return a_partner.counter = b_state.counter;
end;

procedure fresh_word(var word: link_state_t);
begin
  for p: path_t do
    word.intent[p] := INTENT_NONE;
    word.drained[p] := false;
    word.active[p] := false;
  end;
  word.counter := 0;
end;

-- Sender: free a data entry and close PSN entries

procedure free_data(p: path_t; i: data_idx_t);
begin
  alias d: a_path[p].data[i] do
    assert b_received(d.serial) "data entry freed before its flit was received";
    d.valid := false;
    d.gen := (d.gen + 1) % GEN_SPACE;
    undefine d.serial;
    undefine d.mark;
    undefine d.cur_path;
    undefine d.cur_psn;
  end;
end;

procedure close_entry(p: path_t; off: psn_off_t);
begin
  a_path[p].entries[off].open := false;
  undefine a_path[p].entries[off].data_path;
  undefine a_path[p].entries[off].data_idx;
  undefine a_path[p].entries[off].gen;
  undefine a_path[p].entries[off].serial;
end;

procedure ack_entry(p: path_t; off: psn_off_t);
var dp: path_t; di: data_idx_t;
begin
  alias e: a_path[p].entries[off] do
    if e.open then
      dp := e.data_path;
      di := e.data_idx;
      assert a_path[dp].data[di].valid & a_path[dp].data[di].gen = e.gen
        "ACK of a PSN entry whose data entry has moved on";
      free_data(dp, di);
      close_entry(p, off);
    endif;
  end;
end;

-- NAK, timeout and path down: replay only the current transmission
procedure nak_entry(p: path_t; off: psn_off_t);
var dp: path_t; di: data_idx_t; psn: psn_t;
begin
  alias e: a_path[p].entries[off] do
    dp := e.data_path;
    di := e.data_idx;
    psn := (a_path[p].psn_low + off) % PSN_SPACE;
    alias d: a_path[dp].data[di] do
      assert d.valid & d.gen = e.gen & d.cur_path = p & d.cur_psn = psn
        "NAK or timeout of a PSN entry that is not the current transmission";
      d.mark := true;
    end;
    close_entry(p, off);
  end;
end;

procedure advance_psn_low(p: path_t);
begin
  while outstanding(p) > 0 & !a_path[p].entries[0].open do
    for k: psn_off_t do
      if k < PSN_WINDOW - 1 then
        a_path[p].entries[k] := a_path[p].entries[k + 1];
      else
        undefine a_path[p].entries[k];
      endif;
    end;
    a_path[p].psn_low := (a_path[p].psn_low + 1) % PSN_SPACE;
  end;
end;

procedure clear_psn_window(p: path_t);
begin
  for k: psn_off_t do
    undefine a_path[p].entries[k];
  end;
  a_path[p].psn_low := a_path[p].next_psn;
end;

procedure apply_record(p: path_t; rec: ack_record_t);
var base_off: psn_t; sent: psn_count_t; off: psn_t;
begin
  sent := outstanding(p);
  base_off := psn_diff(rec.base, a_path[p].psn_low);
  if base_off > sent then
    -- wrap-aware maximum: a record behind psn_low is old
    if base_off >= PSN_HALF then
      cover "DR-1 NAK for a PSN entry already closed by another record" rec.nak;
      return;
    endif;
    error "ACK record beyond the PSNs sent on its path";
  endif;
  for k: psn_off_t do
    if k < base_off then
      ack_entry(p, k);
    endif;
  end;
  for m: map_idx_t do
    if rec.map[m] then
      off := base_off + m;
      if off >= sent then
        error "ACK map marks a PSN that was never sent";
      endif;
      ack_entry(p, off);
    endif;
  end;
  if rec.nak then
    if base_off >= sent then
      error "NAK for a PSN that was never sent";
    endif;
    assert a_path[p].entries[base_off].open "NAK for a closed PSN entry inside the window";
    nak_entry(p, base_off);
  endif;
  advance_psn_low(p);
end;

-- Link-state words

procedure a_apply_word(word: link_state_t; exempt: boolean);
begin
  -- B's words reach A as they are sent, so none of them is stale at A
  if !exempt & !counter_current(word.counter, a_partner.counter) then
    error "newer link-state word from B taken as stale";
  endif;
  if exempt & !counter_current(word.counter, a_partner.counter) then
    cover "SR-3 restart word loads an older change counter at A" true;
  endif;
  a_partner := word;
end;



procedure b_apply_word(word: link_state_t; exempt: boolean);
begin
  if !exempt & !counter_current(word.counter, b_partner.counter) then
    cover "DR-4 stale link-state word from A ignored" true;
    return;
  endif;
  b_partner := word;
end;

-- Receiver: path window and flit store

procedure b_shift_map(p: path_t);
begin
  for k: psn_off_t do
    if k < PSN_WINDOW - 1 then
      b_path[p].map[k] := b_path[p].map[k + 1];
    else
      b_path[p].map[k] := false;
    endif;
  end;
  b_path[p].base := (b_path[p].base + 1) % PSN_SPACE;
end;

-- base moves past received PSNs
procedure b_settle_base(p: path_t);
begin
  while b_path[p].map[0] do
    b_shift_map(p);
  end;
  b_path[p].gap := false;
  for k: psn_off_t do
    if b_path[p].map[k] then b_path[p].gap := true; endif;
  end;
end;

procedure b_mark_received(p: path_t; psn: psn_t; soft: boolean);
var off: psn_t;
begin
  off := psn_diff(psn, b_path[p].base);
  if off < PSN_WINDOW then
    assert !b_path[p].map[off] "PSN received twice in one epoch";
    b_path[p].map[off] := true;
    b_settle_base(p);
  elsif !soft then
    error "data flit outside its path window";
  endif;
end;

procedure b_release();
begin
  while b_window[0].valid do
    assert b_window[0].serial = b_expected "flit released out of order";
    b_expected := (b_expected + 1) % SERIAL_SPACE;
    b_head := (b_head + 1) % BSN_SPACE;
    for k: bsn_off_t do
      if k < BSN_WINDOW - 1 then
        b_window[k] := b_window[k + 1];
      else
        b_window[k].valid := false;
        undefine b_window[k].serial;
      endif;
    end;
  end;
end;

procedure b_offer(serial: serial_t; replayed: boolean);
var d: bsn_t;
begin
  d := bsn_diff(bsn_of(serial), b_head);
  if d < BSN_WINDOW then
    assert serial_diff(serial, b_expected) = d "flit from another BSN lap taken into the window";
    if b_window[d].valid then
      assert b_window[d].serial = serial "two flits in one window entry";
    else
      b_window[d].valid := true;
      b_window[d].serial := serial;
      b_release();
    endif;
  elsif d < BSN_OLD then
    error "data flit beyond the granted credit";
  else
    assert serial_diff(b_expected, serial) >= 1 & serial_diff(b_expected, serial) <= BSN_OLD
      "old duplicate that was never delivered";
    cover "DR-6 flit arrives with d in the old-duplicate range" true;
    cover "DR-6 replay arrives with d in the old-duplicate range" replayed;
  endif;
end;

-- A flit counts as a replay in the ghost view when A still holds it marked or re-sent
procedure b_take_data(p: path_t; f: fwd_flit_t; soft: boolean);
var replayed: boolean;
begin
  if !b_path[p].member then
    error "flit of a path that has left the bundle";
  endif;
  if path_in_use(b_path[p].state) & f.epoch = b_path[p].epoch then
    b_mark_received(p, f.psn, soft);
  else
    assert soft "hard flit from an old epoch";
  endif;
  replayed := bsn_diff(bsn_of(f.serial), b_head) >= BSN_OLD;
  b_offer(f.serial, replayed & !soft);
end;

procedure b_take_hard(p: path_t; f: fwd_flit_t);
var off: psn_t;
begin
  assert f.epoch = b_path[p].epoch "hard flit from an old epoch";

  -- psn_low moves the base as a wrap-aware maximum
  if psn_diff(f.psn_low, b_path[p].base) >= 1 & psn_diff(f.psn_low, b_path[p].base) < PSN_HALF then
    while b_path[p].base != f.psn_low do
      b_shift_map(p);
    end;
  endif;
  b_settle_base(p);
  b_apply_word(f.state, false);

  if f.kind = KIND_DATA then
    b_take_data(p, f, false);
  else
    off := psn_diff(f.psn, b_path[p].base);
    if off > PSN_WINDOW then
      error "control flit next PSN outside the path window";
    endif;
    if off > 0 & !b_path[p].gap then
      b_path[p].gap := true;
      cover "DR-5 control flit next PSN confirms a tail loss" true;
    endif;
  endif;
end;

function b_record(p: path_t): ack_record_t;
var rec: ack_record_t;
begin
  rec.epoch := b_path[p].epoch;
  rec.base := b_path[p].base;
  rec.nak := b_path[p].gap & !b_pending(p);
  for m: map_idx_t do
    rec.map[m] := b_path[p].map[m];
  end;
  return rec;
end;

function b_control(p: path_t): rev_flit_t;
var f: rev_flit_t;
begin
  for r: path_t do
    if path_in_use(b_path[r].state) then
      f.records[r] := b_record(r);
    else
      undefine f.records[r];
    endif;
  end;
  f.credit := (b_head + BSN_WINDOW) % BSN_SPACE;
  f.state := b_state;
  return f;
end;

-- Park helpers

procedure a_leave_drain(p: path_t);
begin
  a_path[p].state := PS_ACTIVE;
  undefine a_path[p].drain_seen;
  a_state.intent[p] := INTENT_NONE;
  a_state.drained[p] := false;
  bump_counter(a_state);
end;

procedure b_leave_drain(p: path_t);
begin
  b_path[p].state := PS_ACTIVE;
  undefine b_path[p].drain_seen;
  b_state.intent[p] := INTENT_NONE;
  b_state.drained[p] := false;
  bump_counter(b_state);
end;

procedure a_power_up(p: path_t; own: boolean);
begin
  a_path[p].state := PS_ACTIVE;
  a_state.active[p] := true;
  a_state.drained[p] := false;
  if own then
    a_state.intent[p] := INTENT_UP;
  else
    a_state.intent[p] := INTENT_NONE;
  endif;
  bump_counter(a_state);
end;

procedure b_power_up(p: path_t; own: boolean);
begin
  b_path[p].state := PS_ACTIVE;
  b_state.active[p] := true;
  b_state.drained[p] := false;
  if own then
    b_state.intent[p] := INTENT_UP;
  else
    b_state.intent[p] := INTENT_NONE;
  endif;
  bump_counter(b_state);
end;

-- Path down at both ends: marks survive in the data entries
procedure take_down(p: path_t);
var q: path_t; a_counter: counter_t; b_counter: counter_t;
begin
  a_counter := a_state.counter;
  b_counter := b_state.counter;
  fwd_wire[p].valid := false;
  undefine fwd_wire[p].flit;

  for k: psn_off_t do
    if k < outstanding(p) & a_path[p].entries[k].open then
      nak_entry(p, k);
    endif;
  end;
  clear_psn_window(p);

  a_path[p].state := PS_DOWN;
  undefine a_path[p].drain_seen;
  a_state.intent[p] := INTENT_NONE;
  a_state.drained[p] := false;
  a_state.active[p] := false;
  bump_counter(a_state);
  b_path[p].state := PS_DOWN;
  undefine b_path[p].drain_seen;
  b_state.intent[p] := INTENT_NONE;
  b_state.drained[p] := false;
  b_state.active[p] := false;
  bump_counter(b_state);

  -- last usable path gone: wake or undrain the other
  q := other(p);
  if a_path[q].state = PS_PARKED then
    cover "DR-2 last usable path down wakes the parked path" true;
    a_power_up(q, true);
  elsif a_path[q].state = PS_DRAINING then
    a_leave_drain(q);
  endif;
  if b_path[q].state = PS_PARKED then
    b_power_up(q, true);
  elsif b_path[q].state = PS_DRAINING then
    b_leave_drain(q);
  endif;

  -- changes of one cycle go out under one counter value
  a_state.counter := (a_counter + 1) % COUNTER_SPACE;
  b_state.counter := (b_counter + 1) % COUNTER_SPACE;
end;

-- Both paths up and the bundle initialized
startstate "running bundle"
begin
  for p: path_t do
    a_path[p].state := PS_ACTIVE;
    a_path[p].member := true;
    a_path[p].epoch := 0;
    a_path[p].next_psn := 0;
    a_path[p].psn_low := 0;
    for k: psn_off_t do undefine a_path[p].entries[k]; end;
    for i: data_idx_t do
      undefine a_path[p].data[i];
      a_path[p].data[i].valid := false;
      a_path[p].data[i].gen := 0;
    end;
    undefine a_path[p].drain_seen;

    b_path[p].state := PS_ACTIVE;
    b_path[p].member := true;
    b_path[p].epoch := 0;
    b_path[p].base := 0;
    for k: psn_off_t do b_path[p].map[k] := false; end;
    b_path[p].gap := false;
    undefine b_path[p].drain_seen;

    fwd_wire[p].valid := false;
    undefine fwd_wire[p].flit;
  end;
  a_next_serial := 0;
  a_credit := BSN_WINDOW;
  fresh_word(a_state);
  for p: path_t do a_state.active[p] := true; end;
  b_state := a_state;
  a_partner := b_state;
  b_partner := a_state;

  b_head := 0;
  for k: bsn_off_t do
    undefine b_window[k];
    b_window[k].valid := false;
  end;
  undefine b_soft;
  b_soft.valid := false;

  down_budget := DOWN_BUDGET;
  move_budget := MOVE_BUDGET;
  drain_budget := DRAIN_BUDGET;
  rested := false;
  flit_budget := FLIT_BUDGET;
  loss_budget := LOSS_BUDGET;
  b_expected := 0;
end;

-- End A: new flits, replays, control flits, timeout

-- A soft decode ends long before the bundle sends BSN_OLD more flits
-- (1,100 cycles against 512 BSNs at full size), so a late soft result is
-- still classified correctly. The model stops new flits there instead.
function soft_holds_back(serial: serial_t): boolean;
begin
  return b_soft.valid & b_soft.flit.kind = KIND_DATA &
         serial_diff(serial, b_soft.flit.serial) >= BSN_OLD - 1;
end;

-- Ghost: B holds or released the flit of an open PSN entry
function entry_received(p: path_t; k: psn_off_t): boolean;
begin
  alias d: a_path[a_path[p].entries[k].data_path].data[a_path[p].entries[k].data_idx] do
    return d.valid & d.gen = a_path[p].entries[k].gen & b_received(d.serial);
  end;
end;

ruleset p: path_t do
  rule "A sends a new data flit"
    flit_budget > 0 & a_path[p].state = PS_ACTIVE & !fwd_wire[p].valid &
    !soft_holds_back(a_next_serial) &
    outstanding(p) < PSN_WINDOW - 1 &
    bsn_diff(a_credit, bsn_of(a_next_serial)) >= 1 &
    exists i: data_idx_t do !a_path[p].data[i].valid end &
    forall q: path_t do forall i: data_idx_t do
      !a_path[q].data[i].valid | serial_diff(a_next_serial, a_path[q].data[i].serial) < BSN_OLD - 1
    end end
  ==>
  var i: data_idx_t; off: psn_off_t; found: boolean;
  begin
    found := false;
    for j: data_idx_t do
      if !found & !a_path[p].data[j].valid then i := j; found := true; endif;
    end;
    off := outstanding(p);
    alias d: a_path[p].data[i] do
      d.valid := true;
      d.serial := a_next_serial;
      d.mark := false;
      d.cur_path := p;
      d.cur_psn := a_path[p].next_psn;
      a_path[p].entries[off].open := true;
      a_path[p].entries[off].data_path := p;
      a_path[p].entries[off].data_idx := i;
      a_path[p].entries[off].gen := d.gen;
      a_path[p].entries[off].serial := d.serial;
    end;
    fwd_wire[p].valid := true;
    fwd_wire[p].flit.kind := KIND_DATA;
    fwd_wire[p].flit.epoch := a_path[p].epoch;
    fwd_wire[p].flit.psn := a_path[p].next_psn;
    fwd_wire[p].flit.psn_low := a_path[p].psn_low;
    fwd_wire[p].flit.serial := a_next_serial;
    fwd_wire[p].flit.state := a_state;
    a_path[p].next_psn := (a_path[p].next_psn + 1) % PSN_SPACE;
    a_next_serial := (a_next_serial + 1) % SERIAL_SPACE;
    flit_budget := flit_budget - 1;
  end;

  -- A control flit from A is taken by B as it is sent. Its skew against
  -- data flits still arises from the data flit on the other wire.
  rule "A sends a control flit that B takes"
    path_in_use(a_path[p].state) & path_in_use(b_path[p].state) & !fwd_wire[p].valid
  ==>
  var f: fwd_flit_t;
  begin
    f.kind := KIND_CTRL;
    f.epoch := a_path[p].epoch;
    f.psn := a_path[p].next_psn;
    f.psn_low := a_path[p].psn_low;
    undefine f.serial;
    f.state := a_state;
    b_take_hard(p, f);
  end;

  -- The timer default exceeds the longest soft-decode hold and any flight,
  -- so it never expires while a flit of the path is on its wire or pending
  -- at the partner. Control flits from B are never lost here, so it expires
  -- only when a flit of the path was lost.
  -- Repeated timeouts take a path down long before its PSNs run half the
  -- space ahead of the receiver, and the timer stops there instead.
  rule "A replay timer expires"
    path_in_use(a_path[p].state) & !b_pending(p) & !fwd_wire[p].valid &
    psn_diff(a_path[p].next_psn, b_path[p].base) < PSN_HALF &
    exists k: psn_off_t do k < outstanding(p) & a_path[p].entries[k].open &
      !entry_received(p, k) end
  ==>
  begin
    for k: psn_off_t do
      if k < outstanding(p) & a_path[p].entries[k].open then
        nak_entry(p, k);
      endif;
    end;
    advance_psn_low(p);
  end;
end;

-- Replay of data entry (p, i) on path q
ruleset p: path_t; i: data_idx_t; q: path_t do
  rule "A replays a marked data entry"
    a_path[p].data[i].valid & a_path[p].data[i].mark &
    a_path[q].state = PS_ACTIVE & !fwd_wire[q].valid & outstanding(q) < PSN_WINDOW &
    (q != p | a_path[other(p)].state != PS_ACTIVE) &
    (q != p | a_path[other(p)].state != PS_PARKED | a_state.intent[other(p)] = INTENT_UP | a_may_change())
  ==>
  var off: psn_off_t;
  begin
    assert a_path[p].state != PS_PARKED "replay read from a parked path's gated buffer";
    if q = p then
      cover "DR-2 replay on the original path, alternate unusable" true;
      if a_path[other(p)].state = PS_PARKED & a_state.intent[other(p)] != INTENT_UP then
        cover "DR-2 only alternate parked, wake requested" true;
        a_state.intent[other(p)] := INTENT_UP;
        bump_counter(a_state);
      endif;
    endif;
    off := outstanding(q);
    alias d: a_path[p].data[i] do
      d.mark := false;
      d.cur_path := q;
      d.cur_psn := a_path[q].next_psn;
      a_path[q].entries[off].open := true;
      a_path[q].entries[off].data_path := p;
      a_path[q].entries[off].data_idx := i;
      a_path[q].entries[off].gen := d.gen;
      a_path[q].entries[off].serial := d.serial;
      fwd_wire[q].valid := true;
      fwd_wire[q].flit.kind := KIND_DATA;
      fwd_wire[q].flit.epoch := a_path[q].epoch;
      fwd_wire[q].flit.psn := a_path[q].next_psn;
      fwd_wire[q].flit.psn_low := a_path[q].psn_low;
      fwd_wire[q].flit.serial := d.serial;
      fwd_wire[q].flit.state := a_state;
    end;
    a_path[q].next_psn := (a_path[q].next_psn + 1) % PSN_SPACE;
  end;
end;

-- Wires: loss, hard decode, escalation

ruleset p: path_t do
  rule "flit A to B lost"
    fwd_wire[p].valid & loss_budget > 0
  ==>
  begin
    loss_budget := loss_budget - 1;
    fwd_wire[p].valid := false;
    undefine fwd_wire[p].flit;
  end;

  rule "B takes a hard-decoded flit"
    fwd_wire[p].valid & path_in_use(b_path[p].state)
  ==>
  begin
    b_take_hard(p, fwd_wire[p].flit);
    fwd_wire[p].valid := false;
    undefine fwd_wire[p].flit;
  end;

  rule "B escalates a flit"
    fwd_wire[p].valid & path_in_use(b_path[p].state) & !b_soft.valid
  ==>
  begin
    b_soft.valid := true;
    b_soft.path := p;
    b_soft.flit := fwd_wire[p].flit;
    undefine b_soft.flit.psn_low;
    undefine b_soft.flit.state;
    fwd_wire[p].valid := false;
    undefine fwd_wire[p].flit;
  end;

  -- A control flit from B is taken by A as it is sent, so ACK records,
  -- credits and B's word reach A in order on either path.
  rule "B sends a control flit that A takes"
    path_in_use(b_path[p].state) & path_in_use(a_path[p].state)
  ==>
  var f: rev_flit_t; current: boolean;
  begin
    f := b_control(p);

    current := counter_current(f.state.counter, a_partner.counter);
    a_apply_word(f.state, false);
    if current & bsn_diff(f.credit, a_credit) < BSN_OLD then
      a_credit := f.credit;
    endif;
    for r: path_t do
      if path_in_use(a_path[r].state) & !isundefined(f.records[r].epoch) &
         f.records[r].epoch = a_path[r].epoch then
        apply_record(r, f.records[r]);
      endif;
    end;
  end;

end;

-- Soft decoder results

rule "B soft result, decoded"
  b_soft.valid
==>
var p: path_t; f: fwd_flit_t;
begin
  p := b_soft.path;
  f := b_soft.flit;
  b_soft.valid := false;
  undefine b_soft.path;
  undefine b_soft.flit;
  b_take_data(p, f, true);
end;

rule "B soft result, failed"
  b_soft.valid & loss_budget > 0
==>
begin
  loss_budget := loss_budget - 1;
  b_soft.valid := false;
  undefine b_soft.path;
  undefine b_soft.flit;
end;

-- A drains its worst path once per run
function drain_allowed(): boolean;
begin
  return drain_budget > 0 & a_state.intent[PARKABLE_PATH] = INTENT_NONE &
         forall p: path_t do a_path[p].state = PS_ACTIVE end;
end;

-- Park: leader A chooses, follower B adopts or answers up

ruleset p: path_t do
  rule "A starts draining its worst path"
    p = PARKABLE_PATH & drain_allowed() & a_may_change()
  ==>
  begin
    drain_budget := drain_budget - 1;
    a_path[p].state := PS_DRAINING;
    a_state.intent[p] := INTENT_PARK;
    bump_counter(a_state);
  end;

  rule "A path drained"
    a_path[p].state = PS_DRAINING & !a_state.drained[p] & outstanding(p) = 0 &
    forall i: data_idx_t do !a_path[p].data[i].valid end &
    a_may_change()
  ==>
  begin
    a_state.drained[p] := true;
    a_path[p].drain_seen := a_partner.counter;
    bump_counter(a_state);
  end;

  rule "A parks"
    a_path[p].state = PS_DRAINING & a_state.drained[p] &
    a_partner.intent[p] = INTENT_PARK & a_partner.drained[p] &
    a_partner.counter != a_path[p].drain_seen &
    a_may_change()
  ==>
  begin
    assert forall i: data_idx_t do !a_path[p].data[i].valid end "path parked with data entries in use";
    a_path[p].state := PS_PARKED;
    undefine a_path[p].drain_seen;
    a_state.active[p] := false;
    bump_counter(a_state);
  end;

  rule "A cancels the drain"
    a_path[p].state = PS_DRAINING &
    a_may_change()
  ==>
  begin
    cover "DR-3 follower answered up and leader cancels" a_partner.intent[p] = INTENT_UP;
    a_leave_drain(p);
  end;

  rule "A wakes a parked path"
    a_path[p].state = PS_PARKED &
    a_may_change()
  ==>
  begin
    a_power_up(p, a_partner.intent[p] != INTENT_UP);
  end;

  rule "A clears its up request"
    a_state.intent[p] = INTENT_UP & a_partner.active[p] & a_path[p].state = PS_ACTIVE &
    a_may_change()
  ==>
  begin
    a_state.intent[p] := INTENT_NONE;
    bump_counter(a_state);
  end;
end;

ruleset p: path_t; own_choice: path_t do
  rule "B adopts the leader's park intent"
    b_path[p].state = PS_ACTIVE & b_path[other(p)].state = PS_ACTIVE &
    b_partner.intent[p] = INTENT_PARK & b_state.intent[p] = INTENT_NONE &
    b_may_change()
  ==>
  begin
    cover "DR-3 follower adopts a path it would not have chosen" own_choice != p;
    b_path[p].state := PS_DRAINING;
    b_state.intent[p] := INTENT_PARK;
    b_state.drained[p] := true;
    b_path[p].drain_seen := b_partner.counter;
    bump_counter(b_state);
  end;
end;

ruleset p: path_t do
  rule "B answers up"
    b_path[p].state = PS_ACTIVE & b_partner.intent[p] = INTENT_PARK &
    b_state.intent[p] = INTENT_NONE &
    b_may_change()
  ==>
  begin
    b_state.intent[p] := INTENT_UP;
    bump_counter(b_state);
  end;

  rule "B parks"
    b_path[p].state = PS_DRAINING &
    b_partner.intent[p] = INTENT_PARK & b_partner.drained[p] &
    b_partner.counter != b_path[p].drain_seen &
    b_may_change()
  ==>
  begin
    b_path[p].state := PS_PARKED;
    undefine b_path[p].drain_seen;
    b_state.active[p] := false;
    bump_counter(b_state);
  end;

  rule "B cancels the drain"
    b_path[p].state = PS_DRAINING &
    b_may_change()
  ==>
  begin
    b_leave_drain(p);
  end;

  rule "B wakes a parked path"
    b_path[p].state = PS_PARKED &
    b_may_change()
  ==>
  begin
    b_power_up(p, b_partner.intent[p] != INTENT_UP);
  end;

  rule "B clears its up request"
    b_state.intent[p] = INTENT_UP & b_partner.active[p] & b_partner.intent[p] != INTENT_PARK &
    b_path[p].state = PS_ACTIVE &
    b_may_change()
  ==>
  begin
    b_state.intent[p] := INTENT_NONE;
    bump_counter(b_state);
  end;
end;

-- Path down, restart, move

ruleset p: path_t do
  rule "path goes down"
    down_budget > 0 & (a_path[p].state != PS_DOWN | b_path[p].state != PS_DOWN) &
    a_may_change() & b_may_change()
  ==>
  begin
    down_budget := down_budget - 1;
    take_down(p);
  end;

  -- The restart hold-off is far longer than a flit's flight, so nothing
  -- sent before the down is still on the other path's wires. The one-bit
  -- epoch and the two-bit change counter rely on that.
  rule "path restarts"
    a_path[p].state = PS_DOWN & b_path[p].state = PS_DOWN &
    a_path[p].member & b_path[p].member & !b_pending(p) &
    !fwd_wire[other(p)].valid
  ==>
  var epoch: epoch_t;
  begin
    epoch := 1 - b_path[p].epoch;
    a_path[p].state := PS_ACTIVE;
    a_path[p].epoch := epoch;
    a_path[p].next_psn := 0;
    a_path[p].psn_low := 0;
    clear_psn_window(p);
    a_state.active[p] := true;
    bump_counter(a_state);

    b_path[p].state := PS_ACTIVE;
    b_path[p].epoch := epoch;
    b_path[p].base := 0;
    for k: psn_off_t do b_path[p].map[k] := false; end;
    b_path[p].gap := false;
    b_state.active[p] := true;
    bump_counter(b_state);

    -- restart exchange: words are exempt from the counter comparison
    b_apply_word(a_state, true);
    a_apply_word(b_state, true);
  end;

end;

-- Moves happen only while no path is draining or parked, to keep the run
-- short. Path down during park is still explored.
function park_idle(): boolean;
begin
  return forall p: path_t do
    (a_path[p].state = PS_ACTIVE | a_path[p].state = PS_DOWN) &
    (b_path[p].state = PS_ACTIVE | b_path[p].state = PS_DOWN) &
    a_state.intent[p] = INTENT_NONE & b_state.intent[p] = INTENT_NONE
  end;
end;

rule "A moves a path to another bundle"
  move_budget > 0 & a_path[MOVABLE_PATH].state = PS_DOWN & park_idle()
==>
begin
  cover "DR-8 path moved between bundles while down" true;
  move_budget := move_budget - 1;
  a_path[MOVABLE_PATH].member := !a_path[MOVABLE_PATH].member;
end;

rule "B moves a path to another bundle"
  move_budget > 0 & b_path[MOVABLE_PATH].state = PS_DOWN & !b_pending(MOVABLE_PATH) & park_idle()
==>
begin
  move_budget := move_budget - 1;
  b_path[MOVABLE_PATH].member := !b_path[MOVABLE_PATH].member;
end;


-- Once the budgets are spent, everything is delivered and seen, and both
-- ends agree on every path, nothing is left to do. Every other rule would
-- only repeat such a state, so the rest rule keeps it from counting as a
-- deadlock, and the liveness property asks that every state can get back to
-- one. A path moved at one end only stays down for good.
function quiet(): boolean;
begin
  return flit_budget = 0 & down_budget = 0 & !drain_allowed() & !b_soft.valid &
         a_partner = b_state & b_partner = a_state &
         forall p: path_t do
           !fwd_wire[p].valid & a_path[p].state = b_path[p].state &
           a_path[p].state != PS_DRAINING &
           (a_path[p].state != PS_DOWN | a_path[p].member != b_path[p].member) &
           forall i: data_idx_t do !a_path[p].data[i].valid end
         end;
end;

rule "bundle rests with nothing left to do"
  quiet()
==>
begin
  rested := !rested;
end;

liveness "every flit delivered and both ends settled" quiet();

-- Checks

cover "SR-2 drain waits for a replay data entry in use"
  exists p: path_t do
    a_path[p].state = PS_DRAINING & outstanding(p) = 0 &
    exists i: data_idx_t do a_path[p].data[i].valid end
  end;


cover "SR-6 NAK held back while a block of the path is pending"
  exists p: path_t do path_in_use(b_path[p].state) & b_path[p].gap & b_pending(p) end;

cover "SR-6 restart held while a block of the path is pending"
  exists p: path_t do
    a_path[p].state = PS_DOWN & b_path[p].state = PS_DOWN & b_pending(p)
  end;

cover "DR-8 restart refused, ends disagree on the bundle"
  a_path[MOVABLE_PATH].state = PS_DOWN & b_path[MOVABLE_PATH].state = PS_DOWN &
  a_path[MOVABLE_PATH].member != b_path[MOVABLE_PATH].member;

cover "change counter wrap reached"
  a_state.counter = COUNTER_SPACE - 1 & b_state.counter = COUNTER_SPACE - 1;

cover "both ends parked one path"
  exists p: path_t do a_path[p].state = PS_PARKED & b_path[p].state = PS_PARKED end;

invariant "B head matches the delivered count"
  b_head = bsn_of(b_expected);

invariant "every accepted flit is held by A or by B"
  forall s: bsn_t do
    bsn_diff(s, b_head) >= bsn_diff(bsn_of(a_next_serial), b_head) |
    (b_window[bsn_diff(s, b_head) % BSN_WINDOW].valid & bsn_diff(s, b_head) < BSN_WINDOW) |
    exists q: path_t do exists i: data_idx_t do
      a_path[q].data[i].valid & bsn_of(a_path[q].data[i].serial) = s
    end end
  end;

invariant "a flit has at most one data entry"
  forall p: path_t do forall i: data_idx_t do forall q: path_t do forall j: data_idx_t do
    (p = q & i = j) | !a_path[p].data[i].valid | !a_path[q].data[j].valid |
    a_path[p].data[i].serial != a_path[q].data[j].serial
  end end end end;

-- ghost serial of the PSN entry: a matching generation must mean the same flit
invariant "an open PSN entry of the current generation refers to its own flit"
  forall p: path_t do forall k: psn_off_t do
    k >= outstanding(p) | !a_path[p].entries[k].open |
    !a_path[a_path[p].entries[k].data_path].data[a_path[p].entries[k].data_idx].valid |
    a_path[a_path[p].entries[k].data_path].data[a_path[p].entries[k].data_idx].gen != a_path[p].entries[k].gen |
    a_path[a_path[p].entries[k].data_path].data[a_path[p].entries[k].data_idx].serial = a_path[p].entries[k].serial
  end end;

invariant "sender stays within credit"
  bsn_diff(a_credit, bsn_of(a_next_serial)) <= BSN_WINDOW;

invariant "last usable path is never parked"
  !(a_path[0].state = PS_PARKED & a_path[1].state = PS_PARKED) &
  !(b_path[0].state = PS_PARKED & b_path[1].state = PS_PARKED);

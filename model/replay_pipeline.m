-- Replay buffer ACK and replay pipeline, one clock cycle per clock rule

-- The replay buffers of the two paths of one bundle. Input rules latch what
-- arrives in the current cycle (ACK and NAK records, timer expiry, path
-- down, a new flit, a replay grant), and the clock rule applies it as the
-- hardware does: one merged update per path, then the data entry events of
-- both paths, then the replay and the new flit, all read from the state
-- before the edge. A replay reads its data entry for READ_CYCLES cycles.
-- PSNs are only counted from PSN_LOW and compared for equality here, so
-- they run modulo 3. In the two cycles of a replay read its path opens at
-- most one other replay, one or two PSNs later, so the read still finds
-- its own PSN entry. The paths are a scalarset, so states that differ
-- only by swapping the two paths are folded.

const
  PATH_COUNT: 2;
  DATA_ENTRIES: 1;
  PSN_WINDOW: 2;
  PSN_SPACE: 3;
  GEN_SPACE: 2;
  SERIAL_SPACE: 4;
  READ_CYCLES: 2;
  NAK_RECORDS: 2;
  DOWN_BUDGET: 1;

type
  path_t: scalarset(PATH_COUNT);
  data_idx_t: 0..DATA_ENTRIES-1;
  psn_t: 0..PSN_SPACE-1;
  psn_off_t: 0..PSN_WINDOW-1;
  psn_count_t: 0..PSN_WINDOW;
  gen_t: 0..GEN_SPACE-1;
  serial_t: 0..SERIAL_SPACE-1;
  read_stage_t: 0..READ_CYCLES-1;
  nak_count_t: 0..NAK_RECORDS;
  down_budget_t: 0..DOWN_BUDGET;

  -- ghost fate of one transmission
  fate_t: enum {FATE_READING, FATE_FLIGHT, FATE_RECEIVED, FATE_LOST};

  data_entry_t: record
    valid: boolean;
    gen: gen_t;
    mark: boolean;
    cur_path: path_t;
    cur_psn: psn_t;
    delivered: boolean;
  end;

  psn_entry_t: record
    open: boolean;
    data_path: path_t;
    data_idx: data_idx_t;
    gen: gen_t;
    age: serial_t;
    fate: fate_t;
  end;

  buffer_t: record
    next_psn: psn_t;
    psn_low: psn_t;
    entries: array[psn_off_t] of psn_entry_t;
    data: array[data_idx_t] of data_entry_t;
  end;

  -- what arrives for one path in the current cycle
  path_input_t: record
    ack: array[psn_off_t] of boolean;
    naks: nak_count_t;
    nak_off: psn_off_t;
    timer: boolean;
    down: boolean;
    new_flit: boolean;
  end;

  replay_grant_t: record
    valid: boolean;
    data_path: path_t;
    data_idx: data_idx_t;
    target: path_t;
  end;

  read_t: record
    valid: boolean;
    data_path: path_t;
    data_idx: data_idx_t;
    age: serial_t;
    target: path_t;
    psn: psn_t;
  end;

  -- data entry events of one cycle
  event_t: record
    free: boolean;
    mark: boolean;
  end;

var
  buffer: array[path_t] of buffer_t;
  input: array[path_t] of path_input_t;
  grant: replay_grant_t;
  read_pipe: array[read_stage_t] of read_t;
  down_budget: down_budget_t;

function psn_diff(high: psn_t; low: psn_t): psn_t;
begin
  return (high + PSN_SPACE - low) % PSN_SPACE;
end;

function outstanding(p: path_t): psn_count_t;
begin
  return psn_diff(buffer[p].next_psn, buffer[p].psn_low);
end;

function is_open(p: path_t; k: psn_off_t): boolean;
begin
  return k < outstanding(p) & buffer[p].entries[k].open;
end;

function input_idle(p: path_t): boolean;
begin
  return input[p].naks = 0 & !input[p].timer & !input[p].down & !input[p].new_flit &
         forall k: psn_off_t do !input[p].ack[k] end;
end;

procedure clear_input(p: path_t);
begin
  for k: psn_off_t do input[p].ack[k] := false; end;
  input[p].naks := 0;
  undefine input[p].nak_off;
  input[p].timer := false;
  input[p].down := false;
  input[p].new_flit := false;
end;

procedure close_entry(p: path_t; k: psn_off_t);
begin
  buffer[p].entries[k].open := false;
  undefine buffer[p].entries[k].data_path;
  undefine buffer[p].entries[k].data_idx;
  undefine buffer[p].entries[k].gen;
  undefine buffer[p].entries[k].age;
  undefine buffer[p].entries[k].fate;
end;

procedure advance_psn_low(p: path_t);
begin
  while outstanding(p) > 0 & !buffer[p].entries[0].open do
    for k: psn_off_t do
      if k < PSN_WINDOW - 1 then
        buffer[p].entries[k] := buffer[p].entries[k + 1];
      else
        undefine buffer[p].entries[k];
      endif;
    end;
    buffer[p].psn_low := (buffer[p].psn_low + 1) % PSN_SPACE;
  end;
end;

procedure open_entry(q: path_t; p: path_t; i: data_idx_t; fate: fate_t);
var k: psn_off_t;
begin
  k := outstanding(q);
  buffer[q].entries[k].open := true;
  buffer[q].entries[k].data_path := p;
  buffer[q].entries[k].data_idx := i;
  buffer[q].entries[k].gen := buffer[p].data[i].gen;
  buffer[q].entries[k].age := 0;
  buffer[q].entries[k].fate := fate;
  buffer[p].data[i].cur_path := q;
  buffer[p].data[i].cur_psn := buffer[q].next_psn;
  buffer[q].next_psn := (buffer[q].next_psn + 1) % PSN_SPACE;
end;

-- The ghost serial is kept as an age, the number of new flits its data entry
-- has taken since (modulo SERIAL_SPACE), so that a reference is current
-- exactly when its age is zero. Only the references change when a new flit
-- arrives, and states that differ by the absolute serial are folded.
procedure age_references(p: path_t; i: data_idx_t);
begin
  for q: path_t do
    for k: psn_off_t do
      if is_open(q, k) & buffer[q].entries[k].data_path = p & buffer[q].entries[k].data_idx = i then
        buffer[q].entries[k].age := (buffer[q].entries[k].age + 1) % SERIAL_SPACE;
      endif;
    end;
  end;
  for s: read_stage_t do
    if read_pipe[s].valid & read_pipe[s].data_path = p & read_pipe[s].data_idx = i then
      read_pipe[s].age := (read_pipe[s].age + 1) % SERIAL_SPACE;
    endif;
  end;
end;

function free_count(p: path_t): 0..DATA_ENTRIES;
var n: 0..DATA_ENTRIES;
begin
  n := 0;
  for i: data_idx_t do
    if !buffer[p].data[i].valid then n := n + 1; endif;
  end;
  return n;
end;

startstate "after reset"
begin
  for p: path_t do
    buffer[p].next_psn := 0;
    buffer[p].psn_low := 0;
    for k: psn_off_t do undefine buffer[p].entries[k]; end;
    for i: data_idx_t do
      undefine buffer[p].data[i];
      buffer[p].data[i].valid := false;
      buffer[p].data[i].gen := 0;
    end;
    clear_input(p);
  end;
  undefine grant;
  grant.valid := false;
  for s: read_stage_t do
    undefine read_pipe[s];
    read_pipe[s].valid := false;
  end;
  down_budget := DOWN_BUDGET;
end;

-- Ghost fate of transmissions on the wire

ruleset p: path_t; k: psn_off_t do
  rule "transmission received"
    is_open(p, k) & buffer[p].entries[k].fate = FATE_FLIGHT
  ==>
  begin
    alias e: buffer[p].entries[k] do
      e.fate := FATE_RECEIVED;
      if buffer[e.data_path].data[e.data_idx].valid &
         e.age = 0 then
        buffer[e.data_path].data[e.data_idx].delivered := true;
      endif;
    end;
  end;

  rule "transmission lost"
    is_open(p, k) & buffer[p].entries[k].fate = FATE_FLIGHT
  ==>
  begin
    buffer[p].entries[k].fate := FATE_LOST;
  end;

  -- Inputs of this cycle

  rule "ACK record for a PSN entry"
    is_open(p, k) & buffer[p].entries[k].fate = FATE_RECEIVED & !input[p].ack[k]
  ==>
  begin
    input[p].ack[k] := true;
  end;

  -- the receiver names its oldest missing PSN, and a second link receive
  -- can carry the same record in the same cycle
  rule "NAK record for a PSN entry"
    is_open(p, k) & buffer[p].entries[k].fate = FATE_LOST &
    (forall j: psn_off_t do j >= k | !is_open(p, j) | buffer[p].entries[j].fate = FATE_RECEIVED end) &
    input[p].naks < NAK_RECORDS & (input[p].naks = 0 | input[p].nak_off = k)
  ==>
  begin
    input[p].naks := input[p].naks + 1;
    input[p].nak_off := k;
  end;
end;

ruleset p: path_t do
  rule "replay timer expires"
    !input[p].timer & exists k: psn_off_t do is_open(p, k) end
  ==>
  begin
    input[p].timer := true;
  end;

  rule "path goes down and restarts"
    !input[p].down & down_budget > 0
  ==>
  begin
    input[p].down := true;
    down_budget := down_budget - 1;
  end;

  rule "new flit for the path"
    !input[p].new_flit & !input[p].down & free_count(p) > 0 & outstanding(p) < PSN_WINDOW - 1
  ==>
  begin
    input[p].new_flit := true;
  end;
end;

ruleset p: path_t; i: data_idx_t; q: path_t do
  rule "replay granted"
    !grant.valid & buffer[p].data[i].valid & buffer[p].data[i].mark &
    !input[q].down & outstanding(q) < PSN_WINDOW
  ==>
  begin
    grant.valid := true;
    grant.data_path := p;
    grant.data_idx := i;
    grant.target := q;
  end;
end;

-- Clock edge

rule "clock"
  true
==>
var
  events: array[path_t] of array[data_idx_t] of event_t;
  mark_psn_ok: boolean;
  dp: path_t;
  di: data_idx_t;
  psn: psn_t;
  new_idx: data_idx_t;
  found: boolean;
begin
  for p: path_t do
    for i: data_idx_t do
      events[p][i].free := false;
      events[p][i].mark := false;
    end;
  end;

  -- replay data read during the cycle, last stage leaves for the wire
  if read_pipe[0].valid then
    alias r: read_pipe[0] do
      assert buffer[r.data_path].data[r.data_idx].valid &
             r.age = 0
        "replay read a data entry that was freed or reused";
      for k: psn_off_t do
        if is_open(r.target, k) &
           (buffer[r.target].psn_low + k) % PSN_SPACE = r.psn &
           buffer[r.target].entries[k].fate = FATE_READING then
          buffer[r.target].entries[k].fate := FATE_FLIGHT;
        endif;
      end;
    end;
  endif;
  for s: read_stage_t do
    if s < READ_CYCLES - 1 then
      read_pipe[s] := read_pipe[s + 1];
    else
      undefine read_pipe[s];
      read_pipe[s].valid := false;
    endif;
  end;

  -- covers of the collisions the merge resolves
  for p: path_t do
    cover "DR-1 two NAK records for one PSN entry in one cycle" input[p].naks = NAK_RECORDS;
    cover "DR-1 NAK meets the timer in one cycle" input[p].naks > 0 & input[p].timer;
    cover "ACK meets the timer in one cycle"
      input[p].timer & exists k: psn_off_t do input[p].ack[k] end;
    cover "two paths ACK in one cycle"
      exists q: path_t do q != p &
        (exists k: psn_off_t do input[p].ack[k] end) &
        (exists k: psn_off_t do input[q].ack[k] end) end;
  end;

  -- one merged update per path: ACK wins over NAK, timer and down
  for p: path_t do
    for k: psn_off_t do
      if is_open(p, k) then
        alias e: buffer[p].entries[k] do
          dp := e.data_path;
          di := e.data_idx;
          psn := (buffer[p].psn_low + k) % PSN_SPACE;
          assert buffer[dp].data[di].valid & buffer[dp].data[di].gen = e.gen
            "open PSN entry of a freed data entry";
          if input[p].ack[k] then
            events[dp][di].free := true;
            close_entry(p, k);
          elsif input[p].down | input[p].timer | (input[p].naks > 0 & input[p].nak_off = k) then
            mark_psn_ok := buffer[dp].data[di].cur_path = p & buffer[dp].data[di].cur_psn = psn;
            assert mark_psn_ok "NAK or timeout of a PSN entry that is not the current transmission";
            events[dp][di].mark := true;
            close_entry(p, k);
          endif;
        end;
      endif;
    end;
  end;

  -- data entry events of both paths
  for p: path_t do
    for i: data_idx_t do
      alias d: buffer[p].data[i] do
        assert !(events[p][i].free & events[p][i].mark) "one data entry freed and marked in one cycle";
        if events[p][i].free then
          assert d.delivered "data entry freed before its flit was received";
          d.valid := false;
          d.gen := (d.gen + 1) % GEN_SPACE;
          undefine d.mark;
          undefine d.cur_path;
          undefine d.cur_psn;
          undefine d.delivered;
        elsif events[p][i].mark then
          d.mark := true;
        endif;
      end;
    end;
  end;

  -- replay issue updates the current transmission
  if grant.valid & input[grant.target].down then
    cover "replay grant dropped by a path down in the same cycle" true;
  elsif grant.valid then
    alias d: buffer[grant.data_path].data[grant.data_idx] do
      assert d.valid & d.mark "replay of an entry that is not marked";
      cover "replay on the original path" d.cur_path = grant.target;
      cover "replay in a cycle with an ACK on its target path"
        exists k: psn_off_t do input[grant.target].ack[k] end;
      d.mark := false;
      open_entry(grant.target, grant.data_path, grant.data_idx, FATE_READING);
      read_pipe[READ_CYCLES - 1].valid := true;
      read_pipe[READ_CYCLES - 1].data_path := grant.data_path;
      read_pipe[READ_CYCLES - 1].data_idx := grant.data_idx;
      read_pipe[READ_CYCLES - 1].age := 0;
      read_pipe[READ_CYCLES - 1].target := grant.target;
      read_pipe[READ_CYCLES - 1].psn := d.cur_psn;
    end;
  endif;

  -- new flit takes a data entry that was free before the edge
  for p: path_t do
    if input[p].new_flit & !input[p].down then
      found := false;
      for i: data_idx_t do
        if !found & !buffer[p].data[i].valid & !events[p][i].free then
          new_idx := i;
          found := true;
        endif;
      end;
      assert found "new flit without a free data entry";
      age_references(p, new_idx);
      alias d: buffer[p].data[new_idx] do
        d.valid := true;
        d.mark := false;
        d.delivered := false;
      end;
      open_entry(p, p, new_idx, FATE_FLIGHT);
    endif;
  end;

  -- path down restarts the PSN window at zero
  for p: path_t do
    advance_psn_low(p);
    if input[p].down then
      cover "path down while a replay read is in flight"
        exists s: read_stage_t do read_pipe[s].valid end;
      assert outstanding(p) = 0 "PSN entries left open by a path down";
    endif;
  end;

  for p: path_t do clear_input(p); end;
  undefine grant;
  grant.valid := false;
end;

-- Checks

invariant "an open PSN entry refers to its own flit"
  forall p: path_t do forall k: psn_off_t do
    !is_open(p, k) |
    (buffer[buffer[p].entries[k].data_path].data[buffer[p].entries[k].data_idx].valid &
     buffer[buffer[p].entries[k].data_path].data[buffer[p].entries[k].data_idx].gen = buffer[p].entries[k].gen &
     buffer[p].entries[k].age = 0)
  end end;

-- a data entry is owned either by its one open transmission or by its mark
invariant "every data entry in use has exactly one owner"
  forall p: path_t do forall i: data_idx_t do
    !buffer[p].data[i].valid |
    (buffer[p].data[i].mark &
     forall q: path_t do forall k: psn_off_t do
       !is_open(q, k) | buffer[q].entries[k].data_path != p | buffer[q].entries[k].data_idx != i
     end end) |
    (!buffer[p].data[i].mark &
     exists k: psn_off_t do
       is_open(buffer[p].data[i].cur_path, k) &
       (buffer[buffer[p].data[i].cur_path].psn_low + k) % PSN_SPACE = buffer[p].data[i].cur_psn &
       buffer[buffer[p].data[i].cur_path].entries[k].data_path = p &
       buffer[buffer[p].data[i].cur_path].entries[k].data_idx = i
     end &
     forall q: path_t do forall k: psn_off_t do
       !is_open(q, k) | buffer[q].entries[k].data_path != p | buffer[q].entries[k].data_idx != i |
       (q = buffer[p].data[i].cur_path & (buffer[q].psn_low + k) % PSN_SPACE = buffer[p].data[i].cur_psn)
     end end)
  end end;

-- no data entry can be stuck for good
liveness "every data entry can be freed again"
  forall p: path_t do forall i: data_idx_t do !buffer[p].data[i].valid end end;

cover "PSN wrap reached"
  exists p: path_t do buffer[p].next_psn = PSN_SPACE - 1 & buffer[p].psn_low = PSN_SPACE - 1 end;

cover "generation wrap reached"
  exists p: path_t do exists i: data_idx_t do
    buffer[p].data[i].gen = GEN_SPACE - 1 & buffer[p].data[i].valid
  end end;

cover "every data entry in use"
  forall p: path_t do forall i: data_idx_t do buffer[p].data[i].valid end end;

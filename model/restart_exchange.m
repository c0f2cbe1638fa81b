-- Restart exchange of one path between two ends, with answers that outlive
-- a DOWN

-- Each end sends control flits with its request, its answer, its record of
-- the partner's epoch, its transmit epoch and its RESTART flag. A wire holds
-- up to two flits in order, and a flit can be lost. Either end can go DOWN
-- at any time, and the partner keeps answering until it hears the end again
-- or its receive silence takes it DOWN. The model has no time, so two
-- timing rules are guards, and two ghost bits on each flit follow them.

const
  WIRE_DEPTH: 2;
  DOWN_BUDGET: 2;
  LOSS_BUDGET: 2;

type
  end_t: scalarset(2);
  epoch_t: 0..1;
  slot_t: 0..WIRE_DEPTH-1;
  count_t: 0..WIRE_DEPTH;
  quiet_t: 0..2;
  down_budget_t: 0..DOWN_BUDGET;
  loss_budget_t: 0..LOSS_BUDGET;

  state_t: enum {ST_DOWN, ST_WAKING, ST_UP};

  -- sender_old: the sender went DOWN after sending it.
  -- unheard: sent before the receiver last woke, so it arrives before the
  -- receiver has lock (two markers, 1,025 cycles or more) and is never taken.
  flit_t: record
    req: boolean;
    ack: boolean;
    rec_valid: boolean;
    rec_epoch: epoch_t;
    epoch: epoch_t;
    restart: boolean;
    sender_old: boolean;
    unheard: boolean;
  end;

  wire_t: record
    count: count_t;
    flits: array[slot_t] of flit_t;
  end;

  -- quiet counts the partner's DOWNs since this end last took a flit that
  -- the partner sent in its current run
  end_state_t: record
    state: state_t;
    tx_epoch: epoch_t;
    accepted: boolean;
    rx_epoch: epoch_t;
    acked: boolean;
    quiet: quiet_t;
  end;

var
  ends: array[end_t] of end_state_t;
  -- wire[e] carries the flits that end e sends
  wire: array[end_t] of wire_t;
  down_budget: down_budget_t;
  loss_budget: loss_budget_t;

function other(e: end_t): end_t;
var r: end_t;
begin
  for o: end_t do
    if o != e then r := o; endif;
  end;
  return r;
end;

function same_flit(a: flit_t; b: flit_t): boolean;
begin
  return a.req = b.req & a.ack = b.ack & a.rec_valid = b.rec_valid &
         a.rec_epoch = b.rec_epoch & a.epoch = b.epoch & a.restart = b.restart &
         a.sender_old = b.sender_old & a.unheard = b.unheard;
end;

function flit_of(e: end_t): flit_t;
var f: flit_t;
begin
  f.req := ends[e].state = ST_WAKING & !ends[e].acked;
  f.ack := ends[e].state = ST_WAKING & ends[e].accepted;
  f.rec_valid := ends[e].accepted;
  f.rec_epoch := ends[e].accepted ? ends[e].rx_epoch : 0;
  f.epoch := ends[e].tx_epoch;
  f.restart := f.req;
  f.sender_old := false;
  f.unheard := false;
  return f;
end;

procedure pop(e: end_t);
begin
  for i: slot_t do
    if i < wire[e].count - 1 then
      wire[e].flits[i] := wire[e].flits[i + 1];
    endif;
  end;
  wire[e].count := wire[e].count - 1;
  undefine wire[e].flits[wire[e].count];
end;

-- Entering DOWN clears the exchange. The partner has heard nothing of this
-- end's next run yet.
procedure go_down(e: end_t);
var o: end_t;
begin
  o := other(e);
  ends[e].state := ST_DOWN;
  ends[e].accepted := false;
  undefine ends[e].rx_epoch;
  ends[e].acked := false;
  ends[e].quiet := 0;
  if ends[o].quiet < 2 then ends[o].quiet := ends[o].quiet + 1; endif;
  for i: slot_t do
    if i < wire[e].count then wire[e].flits[i].sender_old := true; endif;
  end;
end;

-- An answer counts only with the record of the new epoch
function answered(e: end_t; f: flit_t): boolean;
begin
  return f.ack & f.rec_valid & f.rec_epoch = ends[e].tx_epoch;
end;

ruleset e: end_t do

  rule "send a control flit"
    ends[e].state != ST_DOWN & wire[e].count < WIRE_DEPTH &
    (wire[e].count = 0 | !same_flit(wire[e].flits[wire[e].count - 1], flit_of(e)))
  ==>
  begin
    wire[e].flits[wire[e].count] := flit_of(e);
    wire[e].count := wire[e].count + 1;
  end;

  rule "take a flit"
    ends[e].state != ST_DOWN & wire[other(e)].count > 0 & !wire[other(e)].flits[0].unheard
  ==>
  var f: flit_t;
  var accept: boolean;
  var seen: boolean;
  begin
    f := wire[other(e)].flits[0];
    pop(other(e));
    if !f.sender_old then ends[e].quiet := 0; endif;

    if ends[e].state = ST_UP & f.restart then
      go_down(e);
    elsif ends[e].state = ST_WAKING then
      accept := f.req;
      seen := answered(e, f);
      cover "an answer to an earlier request reaches a new exchange"
        f.ack & f.rec_valid & f.rec_epoch != ends[e].tx_epoch;
      -- A request of the other epoch means that the partner restarted
      -- since it answered, so the end asks again
      if accept then
        if ends[e].accepted & ends[e].rx_epoch != f.epoch then
          cover "the partner restarts after answering" ends[e].acked;
          ends[e].acked := false;
        endif;
        ends[e].accepted := true;
        ends[e].rx_epoch := f.epoch;
      endif;
      if seen then ends[e].acked := true; endif;
      if ends[e].accepted & ends[e].acked & !f.restart then
        ends[e].state := ST_UP;
      endif;
    endif;
  end;

  rule "flit dropped before lock"
    wire[other(e)].count > 0 & (ends[e].state = ST_DOWN | wire[other(e)].flits[0].unheard)
  ==>
  begin
    pop(other(e));
  end;

  rule "flit lost on the line"
    loss_budget > 0 & wire[e].count > 0
  ==>
  begin
    loss_budget := loss_budget - 1;
    pop(e);
  end;

  rule "path goes down"
    down_budget > 0 & ends[e].state != ST_DOWN
  ==>
  begin
    down_budget := down_budget - 1;
    go_down(e);
  end;

  -- Receive silence can end the path at any time once the partner went
  -- down and has not been heard since
  rule "receive silence"
    ends[e].state != ST_DOWN & ends[e].quiet > 0
  ==>
  begin
    go_down(e);
  end;

  -- RESTART_HOLDOFF exceeds the longest flight, so every flit this end sent
  -- before its DOWN has arrived. The partner cannot stay up without a flit
  -- of this end over two hold-offs and a lock, which is longer than
  -- SILENCE_LIMIT plus two flights, so after a second DOWN this end waits
  -- for the partner's silence.
  rule "path wakes"
    ends[e].state = ST_DOWN & wire[e].count = 0 &
    (ends[other(e)].state = ST_DOWN | ends[other(e)].quiet < 2)
  ==>
  begin
    cover "a path wakes while the partner still holds the previous run"
      ends[other(e)].state != ST_DOWN & ends[other(e)].quiet = 1;
    ends[e].state := ST_WAKING;
    ends[e].tx_epoch := 1 - ends[e].tx_epoch;
    for i: slot_t do
      if i < wire[other(e)].count then wire[other(e)].flits[i].unheard := true; endif;
    end;
  end;

end;

startstate "path up in epoch 0"
begin
  for e: end_t do
    ends[e].state := ST_UP;
    ends[e].tx_epoch := 0;
    ends[e].accepted := true;
    ends[e].rx_epoch := 0;
    ends[e].acked := true;
    ends[e].quiet := 0;
    wire[e].count := 0;
    for i: slot_t do undefine wire[e].flits[i]; end;
  end;
  down_budget := DOWN_BUDGET;
  loss_budget := LOSS_BUDGET;
end;

-- Checks

invariant "ends that are both up hold each other's epochs"
  forall e: end_t do
    ends[e].state = ST_UP & ends[other(e)].state = ST_UP ->
      ends[other(e)].accepted & ends[other(e)].rx_epoch = ends[e].tx_epoch
  end;

-- The partner may have lost the accepted epoch in a DOWN since, but it never
-- holds another one
invariant "an end that stopped requesting is never held in another epoch"
  forall e: end_t do
    ends[e].state = ST_WAKING & ends[e].acked & ends[other(e)].accepted ->
      ends[other(e)].rx_epoch = ends[e].tx_epoch
  end;

liveness "the path comes back up at both ends"
  forall e: end_t do ends[e].state = ST_UP end;

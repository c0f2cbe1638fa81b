// Closure tests: soft commits across a bundle stop, receive silence, link-state
// gaps, wakes from either end, status registers, replay path choice, a path
// taken down while waking, restart answers that outlive a DOWN, four-path
// bundles at full load, and a partner that restarts twice unheard

localparam logic [11:0] CLOSURE_ESC_STATUS = 12'h020;
localparam logic [11:0] CLOSURE_ESC_REFUSED = 12'h024;
localparam logic [11:0] CLOSURE_DEGRADE = 12'h104;
localparam logic [11:0] CLOSURE_BACKLOG_LIMIT = 12'h11c;
localparam logic [11:0] CLOSURE_BUNDLE_TIMEOUT = 12'h128;
localparam logic [11:0] CLOSURE_SILENCE_LIMIT = 12'h138;
localparam logic [31:0] CLOSURE_BUNDLE_TIMEOUT_DEFAULT = 32'h0001_0000;
localparam logic [31:0] CLOSURE_DEGRADE_NEVER = 32'hffff_ffff;
localparam int CLOSURE_STATE_WAKING = 1;
localparam int CLOSURE_STATE_STANDBY = 5;
localparam int CLOSURE_BCNT_INIT_DISCARD = 4;
localparam int CLOSURE_CNT_POWER_TIMEOUT = 12;
localparam int CLOSURE_RX_DESKEW_ERROR = 0;
localparam int CLOSURE_RX_LOCK_LOSS = 1;

// Soft commit window: a short bundle timeout, and the attempts allowed to
// land the bundle stop between the slot grant and the commit
localparam int CLOSURE_SHORT_TIMEOUT = 16;
localparam int CLOSURE_WINDOW_ATTEMPTS = 6;
localparam int CLOSURE_EVENT_LIMIT = 3000;

// INIT in the soft commit window. Blocks follow every 8 cycles on both paths,
// and the soft flit check's grants keep their phase to path 0's blocks. The
// line into the block on path 1 is sometimes not ready, so path 1's blocks
// drift against path 0's, and an attempt waits until they arrive one cycle
// after where a grant falls.
localparam int CLOSURE_PATH1_READY = 998;
localparam int CLOSURE_INIT_ATTEMPTS = 6;
localparam int CLOSURE_BLOCK_CYCLES = 8;
localparam int CLOSURE_PHASE_WAIT = 12000;
localparam int CLOSURE_AIM_STEP = 2;

// Receive silence
localparam int CLOSURE_SILENCE = 300;
localparam int CLOSURE_SILENCE_SLACK = 150;

// Link-state gaps: counter steps while the words are withheld, one more when
// the churn must end draining. The first is past the old 4-bit counter's
// reach, and the second is about the most that fits under the largest silence
// limit at one change per 17 cycles. Both read as older with a 4-bit counter.
localparam int CLOSURE_GAP_STEPS = 12;
localparam int CLOSURE_GAP_BOUNDARY_STEPS = 56;
localparam int CLOSURE_SILENCE_MAX = 1023;
localparam int CLOSURE_APPLY_LIMIT = 400;
localparam int CLOSURE_PARK_LIMIT = 4000;

// Wakes with slow PHY power
localparam int CLOSURE_SLOW_ACK = 2000;
localparam int CLOSURE_PARTNER_POWER_MIN = 1500;
localparam int CLOSURE_PARTNER_POWER_MAX = 3000;
localparam int CLOSURE_BACKLOG = 16;
localparam int CLOSURE_WAKE_LIMIT = 12000;

// Status reads
localparam int CLOSURE_DESKEW_SKEW = 24;
localparam int CLOSURE_DESKEW_TIME = 6000;
localparam int CLOSURE_MUTE_TRAFFIC = 200;
localparam int CLOSURE_INFLIGHT_MAX = 16;
localparam int CLOSURE_HELD = 4000;

// Replay choice
localparam real CLOSURE_ACTIVE_BER = 3e-4;
localparam real CLOSURE_DEGRADED_BER = 1e-3;
localparam int CLOSURE_SETTLE = 3000;
localparam int CLOSURE_REPLAYS = 6;

// Down while waking: cycles a path stays disabled, and flits' worth of time
// for the block to take the partner's request once it has lock
localparam int CLOSURE_DISABLED = 300;
localparam int CLOSURE_ANSWER = 200;

// Stale restart answer. The bench's lines are a few cycles long, so the
// partner's silence limit is lifted to stand in for the long flights under
// which its answer outlives the block's hold-off and lock. The block hears
// the answer for CLOSURE_STALE_HEARD cycles, and the path must be up again
// within CLOSURE_STALE_UP cycles of the partner losing its lock.
localparam int CLOSURE_STALE_SILENCE = 10000;
localparam int CLOSURE_STALE_HEARD = 400;
localparam int CLOSURE_STALE_UP = 6000;
localparam int CLOSURE_PARTNER_SILENCE = 512;
localparam int CLOSURE_DROP_CYCLES = 4;

function automatic string closure_test_name(input int index);
  case (index)
    0: return "closure_soft_timeout_window";
    1: return "closure_soft_init_window";
    2: return "closure_silence_into_block";
    3: return "closure_silence_out_of_block";
    4: return "closure_link_state_gap";
    5: return "closure_link_state_gap_boundary";
    6: return "closure_far_end_wake";
    7: return "closure_block_wake";
    8: return "closure_rx_counters";
    9: return "closure_escalation_status";
    10: return "closure_soft_status";
    11: return "closure_path_queue";
    12: return "closure_backlog";
    13: return "closure_replay_health";
    14: return "closure_replay_round_robin";
    15: return "closure_down_while_waking";
    16: return "closure_stale_restart_ack";
    17: return "closure_restart_after_answer";
    18: return "closure_bundle_full_load";
    19: return "closure_double_partner_restart";
    default: return $sformatf("closure_%0d", index);
  endcase
endfunction

task automatic closure_test(input int index);
  case (index)
    0: closure_soft_window(1'b1);
    1: closure_soft_init_window();
    2: closure_silence(1'b1);
    3: closure_silence(1'b0);
    4: closure_link_state_gap(CLOSURE_GAP_STEPS, 0);
    5: closure_link_state_gap(CLOSURE_GAP_BOUNDARY_STEPS, CLOSURE_SILENCE_MAX);
    6: closure_far_end_wake();
    7: closure_block_wake();
    8: closure_rx_counters();
    9: closure_escalation_status();
    10: closure_soft_status();
    11: closure_path_queue();
    12: closure_backlog();
    13: closure_replay_health();
    14: closure_replay_round_robin();
    15: closure_down_while_waking();
`ifndef TRO_GATE_LEVEL
    16: closure_stale_restart_ack();
    17: closure_restart_after_answer();
    19: closure_double_partner_restart();
`endif
    18: closure_bundle_full_load();
    default: check(1'b0, $sformatf("no closure test %0d", index));
  endcase
  check(tro_soft_commit_pkg::violations == 0, $sformatf(
        "%0d soft-decoded flits kept although their bundle stopped running after the slot grant",
        tro_soft_commit_pkg::violations));
endtask

// Register addresses

function automatic logic [11:0] closure_soft_status_reg(input int d);
  return 12'(32'h028 + 4 * d);
endfunction
function automatic logic [11:0] closure_path_queue_reg(input int p);
  return 12'(32'h500 + 4 * p);
endfunction
function automatic logic [11:0] closure_backlog_reg(input int b, input int vc);
  return 12'(32'h540 + 8 * b + 4 * vc);
endfunction
function automatic logic [11:0] closure_rx_cnt(input int p, input int i);
  return 12'(32'h580 + 8 * p + 4 * i);
endfunction

// Line mute per path, into the block or out of it

`define CLOSURE_MUTE(p) \
  p: if (into_block) g_path[p].u_up.mute = value; else g_path[p].u_down.mute = value;

task automatic closure_mute(input int p, input bit into_block, input bit value);
  case (p)
    `CLOSURE_MUTE(0)
    `CLOSURE_MUTE(1)
    `CLOSURE_MUTE(2)
    `CLOSURE_MUTE(3)
    `CLOSURE_MUTE(4)
    `CLOSURE_MUTE(5)
    `CLOSURE_MUTE(6)
    default: if (into_block) g_path[7].u_up.mute = value; else g_path[7].u_down.mute = value;
  endcase
endtask

`undef CLOSURE_MUTE

task automatic closure_silence_limit(input int limit);
  reg_write(CLOSURE_SILENCE_LIMIT, 32'(limit));
  `PARTNER(0).silence_limit = limit;
  `PARTNER(1).silence_limit = limit;
  `PARTNER(2).silence_limit = limit;
  `PARTNER(3).silence_limit = limit;
endtask

task automatic closure_state(input int p, output int state, output logic [31:0] status);
  reg_read(reg_path_status(p), status);
  state = path_field(status, 0, 3);
endtask

// Bundle 0 on paths 0 and 1, clean lines, no end leading and no low load, so
// nothing parks unless a test asks for it
task automatic closure_two_paths(input int skew, output bit up);
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(skew);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
endtask

// 1. Soft commit window

// Waits for partner 0's next damaged block and returns the cycle it was built
task automatic closure_wait_damage(input int earlier, output longint at, output bit seen);
  int waited;
  waited = 0;
  while (`PARTNER(0).losses_done.size() == earlier && waited < CLOSURE_EVENT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  seen = `PARTNER(0).losses_done.size() > earlier;
  at = cycle;
  check(seen, "soft damage not applied");
endtask

task automatic closure_wait_commit(input int earlier, output bit seen);
  int waited;
  waited = 0;
  while (tro_soft_commit_pkg::commit_cycles.size() == earlier && waited < CLOSURE_EVENT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  seen = tro_soft_commit_pkg::commit_cycles.size() > earlier;
  check(seen, "no soft commit after the damaged block");
endtask

task automatic closure_wait_stop(input int earlier, output longint at, output bit seen);
  int waited;
  waited = 0;
  while (tro_soft_commit_pkg::stop_cycles.size() == earlier && waited < CLOSURE_EVENT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  seen = tro_soft_commit_pkg::stop_cycles.size() > earlier;
  at = seen ? tro_soft_commit_pkg::stop_cycles[earlier] : 0;
  check(seen, "bundle 0 never stopped running after the trigger");
endtask

// The trigger stops bundle 0: a bundle timeout with both paths disabled, or
// partner 0 starting the bundle again on running paths, as after a reset of
// its own that kept the block's lock
task automatic closure_trigger(input bit by_timeout, output longint at);
  at = cycle;
  if (by_timeout) reg_write(reg_path_cfg(0), path_cfg_value(1'b0, 0, 0));
  else `PARTNER(0).request_initialization();
endtask

task automatic closure_prepare_trigger(input bit by_timeout);
  if (!by_timeout) return;
  reg_write(CLOSURE_BUNDLE_TIMEOUT, CLOSURE_SHORT_TIMEOUT);
  reg_write(reg_path_cfg(1), path_cfg_value(1'b0, 0, 1));
endtask

task automatic closure_recover(input bit by_timeout, input string when, output bit up);
  if (by_timeout) begin
    reg_write(CLOSURE_BUNDLE_TIMEOUT, CLOSURE_BUNDLE_TIMEOUT_DEFAULT);
    reg_write(reg_path_cfg(0), path_cfg_value(1'b1, 0, 0));
    reg_write(reg_path_cfg(1), path_cfg_value(1'b1, 0, 1));
  end
  wait_until_up(when, up);
endtask

task automatic closure_soft_window(input bit by_timeout);
  bit up;
  bit drained;
  bit seen;
  bit hit;
  longint damaged_at;
  longint trigger_at;
  longint stop_at;
  int grant_offset;
  int commit_offset;
  int trigger_delay;
  int commits;
  int stops;
  int losses;
  int attempt;
  int target;
  logic [31:0] discards_before;
  logic [31:0] discards;
  string kind;
  kind = by_timeout ? "bundle timeout" : "initialization";
  watchdog_limit = 200000;
  closure_two_paths(0, up);
  if (!up) return;
  soft_load(0, SOFT_SQUARE);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);

  // Where the soft flit check grants and commits, counted from the damage
  losses = `PARTNER(0).losses_done.size();
  commits = tro_soft_commit_pkg::commit_cycles.size();
  `PARTNER(0).request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  closure_wait_damage(losses, damaged_at, seen);
  if (!seen) return;
  closure_wait_commit(commits, seen);
  if (!seen) return;
  grant_offset = int'(tro_soft_commit_pkg::grant_cycles[tro_soft_commit_pkg::grant_cycles.size()-1] -
                      damaged_at);
  commit_offset = int'(tro_soft_commit_pkg::commit_cycles[commits] - damaged_at);
  $display("tb_top_link: soft flit granted %0d and committed %0d cycles after its damage",
           grant_offset, commit_offset);
  check(commit_offset - grant_offset >= 2, $sformatf(
        "soft commit %0d cycles after its slot grant leaves no cycle between them",
        commit_offset - grant_offset));
  run_cycles(500);

  // How long the trigger takes to stop the bundle
  u_scoreboard.allow_initialization_loss();
  stops = tro_soft_commit_pkg::stop_cycles.size();
  closure_prepare_trigger(by_timeout);
  closure_trigger(by_timeout, trigger_at);
  closure_wait_stop(stops, stop_at, seen);
  if (!seen) return;
  trigger_delay = int'(stop_at - trigger_at);
  $display("tb_top_link: the %s stops bundle 0 %0d cycles after its trigger", kind, trigger_delay);
  closure_recover(by_timeout, "after the calibration", up);
  if (!up) return;
  run_cycles(1000);

  // Attempts that aim the stop at the cycles after the grant
  hit = 1'b0;
  for (attempt = 0; attempt < CLOSURE_WINDOW_ATTEMPTS && !hit; attempt++) begin
    reg_read(reg_bundle_cnt(0, CLOSURE_BCNT_INIT_DISCARD), discards_before);
    target = grant_offset + 1 + attempt % (commit_offset - grant_offset - 1) - trigger_delay;
    losses = `PARTNER(0).losses_done.size();
    commits = tro_soft_commit_pkg::commit_cycles.size();
    stops = tro_soft_commit_pkg::stop_cycles.size();
    `PARTNER(0).request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
    closure_wait_damage(losses, damaged_at, seen);
    if (!seen) return;
    closure_prepare_trigger(by_timeout);
    check(cycle < damaged_at + longint'(target), $sformatf(
          "attempt %0d: the trigger %0d cycles after the damage came too late", attempt, target));
    while (cycle < damaged_at + longint'(target)) @(posedge clk);
    u_scoreboard.allow_initialization_loss();
    closure_trigger(by_timeout, trigger_at);
    closure_wait_commit(commits, seen);
    if (!seen) return;
    closure_wait_stop(stops, stop_at, seen);
    hit = tro_soft_commit_pkg::commit_stopped[commits] &&
        stop_at > tro_soft_commit_pkg::grant_cycles[tro_soft_commit_pkg::grant_cycles.size()-1];
    $display("tb_top_link: attempt %0d: grant %0d, stop %0d, commit %0d with keep %0d",
             attempt,
             tro_soft_commit_pkg::grant_cycles[tro_soft_commit_pkg::grant_cycles.size()-1] -
             damaged_at, stop_at - damaged_at, tro_soft_commit_pkg::commit_cycles[commits] -
             damaged_at, tro_soft_commit_pkg::commit_keeps[commits]);
    if (hit) begin
      check(!tro_soft_commit_pkg::commit_keeps[commits], $sformatf(
            "attempt %0d: the soft-decoded flit was kept although the %s came between its slot grant and its commit",
            attempt, kind));
      run_cycles(200);
      reg_read(reg_bundle_cnt(0, CLOSURE_BCNT_INIT_DISCARD), discards);
      check(discards > discards_before, $sformatf(
            "attempt %0d: INIT_DISCARD stayed at %0d after the %s dropped the soft-decoded flit",
            attempt, discards, kind));
    end
    closure_recover(by_timeout, $sformatf("after attempt %0d", attempt), up);
    if (!up) return;

    // New flits run past the old numbering, where a stale flit would sit
    run_cycles(3000);
  end
  check(hit, $sformatf("no attempt stopped the bundle between a soft slot grant and its commit"));
  drain($sformatf("soft %s window", kind), drained);
endtask

// Waits for the first INIT of bundle 0 after `earlier` entries and returns its
// cycle and whether a block of the bundle was pending then
task automatic closure_wait_init(input int earlier, output longint at, output bit pending,
                                 output bit seen);
  int waited;
  int index;
  waited = 0;
  index = earlier;
  seen = 1'b0;
  while (!seen && waited < CLOSURE_EVENT_LIMIT) begin
    while (index < tro_soft_commit_pkg::init_cycles.size() && !seen) begin
      if (tro_soft_commit_pkg::init_bundles[index] == 0) begin
        seen = 1'b1;
        at = tro_soft_commit_pkg::init_cycles[index];
        pending = tro_soft_commit_pkg::init_pending[index];
      end
      index++;
    end
    if (!seen) begin
      @(posedge clk);
      waited++;
    end
  end
  check(seen, "no INIT of bundle 0 reached the block after the trigger");
endtask

// 1b. INIT in the soft commit window. The block ignores an INIT while a block
// of the bundle is pending, and a soft-decoded flit is pending from before its
// slot grant to after its commit, so the initialization itself cannot fall
// between the two. We aim the INIT's arrival at the cycle after the grant
// instead: the flit must be kept, the bundle initialized only after the
// commit, and nothing stale or out of order delivered afterwards.
task automatic closure_soft_init_window();
  bit up;
  bit drained;
  bit seen;
  bit pending;
  bit hit;
  longint damaged_at;
  longint trigger_at;
  longint init_at;
  longint stop_at;
  longint grant_at;
  longint commit_at;
  int grant_offset;
  int commit_offset;
  int init_delay;
  int grant_phase;
  int wanted_phase;
  int waited;
  int aim;
  int commits;
  int stops;
  int inits;
  int losses;
  int attempt;
  int target;
  logic [31:0] discards_before;
  logic [31:0] discards;
  watchdog_limit = 200000;
  closure_two_paths(0, up);
  if (!up) return;
  ready_up[1] = CLOSURE_PATH1_READY;
  line_serial++;
  soft_load(0, SOFT_SQUARE);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);

  // Where the soft flit check grants and commits, counted from the damage
  losses = `PARTNER(0).losses_done.size();
  commits = tro_soft_commit_pkg::commit_cycles.size();
  `PARTNER(0).request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  closure_wait_damage(losses, damaged_at, seen);
  if (!seen) return;
  closure_wait_commit(commits, seen);
  if (!seen) return;
  grant_at = tro_soft_commit_pkg::grant_cycles[tro_soft_commit_pkg::grant_cycles.size()-1];
  grant_offset = int'(grant_at - damaged_at);
  commit_offset = int'(tro_soft_commit_pkg::commit_cycles[commits] - damaged_at);
  grant_phase = int'(((grant_at - tro_soft_commit_pkg::ls_last[0]) % CLOSURE_BLOCK_CYCLES +
                      CLOSURE_BLOCK_CYCLES) % CLOSURE_BLOCK_CYCLES);
  wanted_phase = (grant_phase + 1) % CLOSURE_BLOCK_CYCLES;
  $display("tb_top_link: soft flit granted %0d and committed %0d cycles after its damage, %0d after a block of path 0",
           grant_offset, commit_offset, grant_phase);
  check(commit_offset - grant_offset >= 2, $sformatf(
        "soft commit %0d cycles after its slot grant leaves no cycle between them",
        commit_offset - grant_offset));
  run_cycles(500);

  // How long the partner's INIT takes to reach the block
  u_scoreboard.allow_initialization_loss();
  inits = tro_soft_commit_pkg::init_cycles.size();
  closure_trigger(1'b0, trigger_at);
  closure_wait_init(inits, init_at, pending, seen);
  if (!seen) return;
  init_delay = int'(init_at - trigger_at);
  $display("tb_top_link: the INIT reaches the block %0d cycles after its trigger", init_delay);
  closure_recover(1'b0, "after the calibration", up);
  if (!up) return;
  run_cycles(1000);

  // Attempts that aim the INIT at the cycle after the grant. The INIT rides on
  // the next block the partner builds after the trigger, so its arrival moves
  // in steps of a block, and a miss moves the aim by part of a block.
  hit = 1'b0;
  aim = 0;
  for (attempt = 0; attempt < CLOSURE_INIT_ATTEMPTS && !hit; attempt++) begin
    waited = 0;
    while (int'(((tro_soft_commit_pkg::ls_last[1] - tro_soft_commit_pkg::ls_last[0]) %
                 CLOSURE_BLOCK_CYCLES + CLOSURE_BLOCK_CYCLES) % CLOSURE_BLOCK_CYCLES) !=
           wanted_phase && waited < CLOSURE_PHASE_WAIT) begin
      @(posedge clk);
      waited++;
    end
    $display("tb_top_link: attempt %0d: waited %0d cycles for path 1 to arrive %0d cycles after path 0",
             attempt, waited, wanted_phase);
    reg_read(reg_bundle_cnt(0, CLOSURE_BCNT_INIT_DISCARD), discards_before);
    target = grant_offset + 1 - init_delay + aim;
    losses = `PARTNER(0).losses_done.size();
    commits = tro_soft_commit_pkg::commit_cycles.size();
    stops = tro_soft_commit_pkg::stop_cycles.size();
    `PARTNER(0).request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
    closure_wait_damage(losses, damaged_at, seen);
    if (!seen) return;
    check(cycle < damaged_at + longint'(target), $sformatf(
          "attempt %0d: the trigger %0d cycles after the damage came too late", attempt, target));
    while (cycle < damaged_at + longint'(target)) @(posedge clk);
    u_scoreboard.allow_initialization_loss();
    inits = tro_soft_commit_pkg::init_cycles.size();
    closure_trigger(1'b0, trigger_at);
    closure_wait_init(inits, init_at, pending, seen);
    if (!seen) return;
    closure_wait_commit(commits, seen);
    if (!seen) return;
    closure_wait_stop(stops, stop_at, seen);
    if (!seen) return;
    grant_at = tro_soft_commit_pkg::grant_cycles[tro_soft_commit_pkg::grant_cycles.size()-1];
    commit_at = tro_soft_commit_pkg::commit_cycles[commits];
    hit = init_at > grant_at && init_at < commit_at;
    $display("tb_top_link: attempt %0d: grant %0d, INIT %0d with pending %0d, commit %0d with keep %0d, stop %0d",
             attempt, grant_at - damaged_at, init_at - damaged_at, pending,
             commit_at - damaged_at, tro_soft_commit_pkg::commit_keeps[commits],
             stop_at - damaged_at);
    if (hit) begin
      check(pending, $sformatf(
            "attempt %0d: no block of bundle 0 pending when the INIT arrived between grant and commit",
            attempt));
      check(tro_soft_commit_pkg::commit_keeps[commits], $sformatf(
            "attempt %0d: the soft-decoded flit was dropped although the INIT had to wait for its block",
            attempt));
      check(stop_at > commit_at, $sformatf(
            "attempt %0d: bundle 0 stopped %0d cycles after the damage, before the commit at %0d",
            attempt, stop_at - damaged_at, commit_at - damaged_at));
      run_cycles(200);
      reg_read(reg_bundle_cnt(0, CLOSURE_BCNT_INIT_DISCARD), discards);
      check(discards > discards_before, $sformatf(
            "attempt %0d: INIT_DISCARD stayed at %0d after the initialization", attempt, discards));
    end else if (init_at <= grant_at) begin
      aim += CLOSURE_AIM_STEP;
    end else begin
      aim -= CLOSURE_AIM_STEP;
    end
    closure_recover(1'b0, $sformatf("after attempt %0d", attempt), up);
    if (!up) return;

    // New flits run past the old numbering, where a stale flit would sit
    run_cycles(3000);
  end
  check(hit, "no attempt brought the INIT between a soft slot grant and its commit");
  drain("soft initialization window", drained);
endtask

// 2. Receive silence: the line keeps its markers but carries no good block

task automatic closure_silence(input bit into_block);
  bit up;
  bit drained;
  bit down;
  int state;
  int downs_before;
  int downs;
  int replays_before;
  int replays;
  int silences_before;
  longint muted_at;
  longint down_at;
  logic [31:0] status;
  watchdog_limit = 80000;
  closure_two_paths(4, up);
  if (!up) return;
  closure_silence_limit(CLOSURE_SILENCE);
  set_traffic(1'b1, 2, 500);
  run_cycles(1500);
  read_counter(0, CNT_DOWN, downs_before);
  read_counter(1, CNT_REPLAY, replays_before);
  silences_before = `PARTNER(0).silences[0];

  muted_at = cycle;
  closure_mute(0, into_block, 1'b1);
  run_cycles(CLOSURE_SILENCE / 2);
  closure_state(0, state, status);
  check(state == STATE_ACTIVE && status[3], $sformatf(
        "path 0 status 0x%08h halfway to the silence limit, expected ACTIVE with lock", status));

  // DOWN no earlier than the limit after the last good block, and not much later
  down = 1'b0;
  while (!down && cycle < muted_at + longint'(2 * CLOSURE_SILENCE + CLOSURE_SILENCE_SLACK)) begin
    closure_state(0, state, status);
    down = state == 0;
  end
  down_at = cycle;
  read_counter(0, CNT_DOWN, downs);
  if (into_block) begin
    check(down && down_at >= muted_at + longint'(CLOSURE_SILENCE) &&
              down_at <= muted_at + longint'(CLOSURE_SILENCE + CLOSURE_SILENCE_SLACK), $sformatf(
          "path 0 into the block silent from cycle %0d: %s at cycle %0d, expected DOWN between %0d and %0d cycles",
          muted_at, down ? "DOWN" : "still up", down_at, CLOSURE_SILENCE,
          CLOSURE_SILENCE + CLOSURE_SILENCE_SLACK));
  end else begin
    check(`PARTNER(0).silences[0] == silences_before + 1, $sformatf(
          "the partner's path 0 went down %0d times for receive silence, expected once",
          `PARTNER(0).silences[0] - silences_before));
    check(down, $sformatf("path 0 out of the block silent from cycle %0d: not DOWN by cycle %0d",
                          muted_at, down_at));
  end
  check(downs == downs_before + 1, $sformatf(
        "path 0 DOWN counter went from %0d to %0d, expected one entry", downs_before, downs));

  // Flits of the silent path went out again on path 1, none lost or doubled
  run_cycles(1000);
  read_counter(1, CNT_REPLAY, replays);
  check(into_block ? pt_replays[0] > 0 : replays > replays_before, $sformatf(
        "no replay on the other path: %0d by the block on path 1, %0d by the partner",
        replays - replays_before, pt_replays[0]));
  closure_mute(0, into_block, 1'b0);
  wait_until_up("silent path back", up);
  if (!up) return;
  run_cycles(1000);
  drain("silence", drained);
endtask

// 3. Link-state words withheld across many change-counter steps. The
// partner leads bundle 1 and drains its path 1 on and off while no word of
// the bundle reaches the block. Its last word shows PARK, which the block
// must apply and follow.

task automatic closure_link_state_gap(input int steps, input int silence_limit);
  bit up;
  bit drained;
  bit applied;
  int state;
  int downs_before[2];
  int downs[2];
  int counter_before;
  int counter_after;
  longint muted_at;
  longint opened_at;
  logic [31:0] status;
  watchdog_limit = 80000;
  clear_layout();
  add_path(0, 1, 0);
  add_path(1, 1, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  start("bring-up", up);
  if (!up) return;
  `PARTNER(1).park_hold = 1000;
  if (silence_limit != 0) closure_silence_limit(silence_limit);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);
  drain("before the gap", drained);
  if (!drained) return;

  // A follower keeps showing UP while its load is high, so two quiet load
  // windows pass before the gap
  run_cycles(2 * POWER_LOAD_WINDOW + 100);
  closure_state(1, state, status);
  check(state == STATE_ACTIVE && !status[13], $sformatf(
        "path 1 status 0x%08h before the gap, expected ACTIVE without partner park", status));
  for (int p = 0; p < 2; p++) read_counter(p, CNT_DOWN, downs_before[p]);

  // Every word of the bundle withheld while the partner steps its counter
  counter_before = int'(`PARTNER(1).ls_counter);
  muted_at = cycle;
  closure_mute(0, 1'b1, 1'b1);
  closure_mute(1, 1'b1, 1'b1);
  `PARTNER(1).churn_path = 1;
  `PARTNER(1).churn_steps = steps;
  `PARTNER(1).churn_active = 1'b1;
  while (`PARTNER(1).churn_active && cycle < muted_at + longint'(40 * steps)) @(posedge clk);
  counter_after = int'(`PARTNER(1).ls_counter);
  closure_mute(0, 1'b1, 1'b0);
  closure_mute(1, 1'b1, 1'b0);
  opened_at = cycle;
  $display("tb_top_link: words withheld for %0d cycles over at least %0d counter steps, counter %0d to %0d",
           opened_at - muted_at, steps, counter_before, counter_after);
  check(!`PARTNER(1).churn_active && `PARTNER(1).park_state[1] != 0, $sformatf(
        "the partner did not finish its %0d counter steps with path 1 draining", steps));
  check(cycle - muted_at < longint'(silence_limit == 0 ? 512 : silence_limit) - 40, $sformatf(
        "the gap of %0d cycles leaves no margin under the silence limit", cycle - muted_at));

  // The first word after the gap is newer and is applied
  applied = 1'b0;
  while (!applied && cycle < opened_at + longint'(CLOSURE_APPLY_LIMIT)) begin
    closure_state(1, state, status);
    applied = status[13];
  end
  check(applied, $sformatf(
        "path 1 status 0x%08h %0d cycles after a gap of %0d counter steps: the partner's park intent was not applied",
        status, cycle - opened_at, steps));
  for (int p = 0; p < 2; p++) read_counter(p, CNT_DOWN, downs[p]);
  check(downs[0] == downs_before[0] && downs[1] == downs_before[1], $sformatf(
        "paths went DOWN during the gap: %0d and %0d entries", downs[0] - downs_before[0],
        downs[1] - downs_before[1]));

  // The block follows and both ends park the path
  while (state != CLOSURE_STATE_STANDBY && cycle < opened_at + longint'(CLOSURE_PARK_LIMIT)) begin
    run_cycles(32);
    closure_state(1, state, status);
  end
  check(state == CLOSURE_STATE_STANDBY, $sformatf(
        "path 1 status 0x%08h %0d cycles after the gap, expected STANDBY", status, cycle - opened_at));
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);
  drain("after the gap", drained);
endtask

// 4. Wakes from either end with slow PHY power

// Bundle 0 on paths 0 and 1 with the block leading, and bundle 1 on paths 2
// and 3 as a second source when asked; waits until a path of bundle 0 parks
task automatic closure_park_one(input bit feeder, output int parked, output bit up);
  longint started;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  if (feeder) begin
    add_path(2, 1, 0);
    add_path(3, 1, 1);
  end
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  watchdog_limit = 80000;
  power_clear_watch();
  start("bring-up", up);
  if (!up) return;
  power_settings(40, POWER_QUICK_HOLD);
  set_traffic(1'b1, POWER_LIGHT_GAP, 500);
  started = cycle;
  while (cycle - started < longint'(POWER_PARK_LIMIT) && power_state[0] != CLOSURE_STATE_STANDBY &&
         power_state[1] != CLOSURE_STATE_STANDBY)
    power_run(256);
  parked = -1;
  for (int p = 0; p < 2; p++) if (power_state[p] == CLOSURE_STATE_STANDBY) parked = p;
  check(parked >= 0, "no path parked at low load");
  run_cycles(POWER_PARTNER_LAG);
  if (parked >= 0)
    check(power_partner_mode(0, parked) == POWER_PARTNER_STANDBY, $sformatf(
          "path %0d parked at the block but not at the partner", parked));
endtask

// Waits for the parked path to leave STANDBY and become usable again
task automatic closure_wait_usable(input int p, input longint from, output longint left_at,
                                   output longint usable_at);
  left_at = -1;
  usable_at = -1;
  while (usable_at < 0 && cycle - from < longint'(CLOSURE_WAKE_LIMIT)) begin
    power_poll();
    if (left_at < 0 && power_state[p] != CLOSURE_STATE_STANDBY) left_at = cycle;
    if (power_usable(p)) usable_at = cycle;
    run_cycles(16);
  end
  check(usable_at >= 0, $sformatf("path %0d not usable %0d cycles after the wake began, state %0d",
                                  p, CLOSURE_WAKE_LIMIT, power_state[p]));
endtask

task automatic closure_far_end_wake();
  bit up;
  bit drained;
  int parked;
  int wakes_before;
  int power_timeouts;
  longint rise;
  longint left_at;
  longint usable_at;
  closure_park_one(1'b0, parked, up);
  if (!up || parked < 0) return;

  // The partner's own backlog wakes the path; the block's PHY powers up slowly
  power_delay[parked] = CLOSURE_SLOW_ACK;
  wakes_before = power_partner_wakes(0, parked);
  `PARTNER(0).send_queue_limit = 4 * CLOSURE_BACKLOG;
  `PARTNER(0).backlog_limit = CLOSURE_BACKLOG;
  reg_write(REG_LOAD, LOAD_NEVER_LOW | 32'h0000_ff00);
  rise = cycle;
  set_traffic(1'b1, 0, 500);
  closure_wait_usable(parked, rise, left_at, usable_at);
  $display("tb_top_link: far-end wake: partner backlog wakes %0d, path %0d left STANDBY after %0d and was usable after %0d cycles",
           `PARTNER(0).backlog_wakes, parked, left_at - rise, usable_at - rise);
  check(`PARTNER(0).backlog_wakes >= 1 && power_partner_wakes(0, parked) > wakes_before,
        "the partner never woke the parked path for its backlog");
  check(usable_at < 0 || usable_at - rise >= longint'(CLOSURE_SLOW_ACK), $sformatf(
        "path %0d usable %0d cycles after the backlog rose, before its PHY acknowledged after %0d",
        parked, usable_at - rise, CLOSURE_SLOW_ACK));
  read_counter(parked, CLOSURE_CNT_POWER_TIMEOUT, power_timeouts);
  check(power_timeouts == 0, $sformatf("%0d power timeouts on path %0d", power_timeouts, parked));
  `PARTNER(0).send_queue_limit = 4;
  run_cycles(1000);
  drain("far-end wake", drained);
endtask

task automatic closure_block_wake();
  bit up;
  bit drained;
  int parked;
  int wakes_before;
  int power_timeouts;
  longint rise;
  longint left_at;
  longint usable_at;
  closure_park_one(1'b1, parked, up);
  if (!up || parked < 0) return;

  // Both partners send to bundle 0, so flits back up at its output and the
  // block's backlog wakes the path. The high load thresholds are out of
  // reach, so nothing else can wake it. The partner's PHY powers up slowly.
  `PARTNER(0).power_delay_min = CLOSURE_PARTNER_POWER_MIN;
  `PARTNER(0).power_delay_max = CLOSURE_PARTNER_POWER_MAX;
  wakes_before = power_partner_wakes(0, parked);
  reg_write(CLOSURE_BACKLOG_LIMIT, CLOSURE_BACKLOG);
  reg_write(REG_LOAD, LOAD_NEVER_LOW | 32'h0000_ff00);
  `PARTNER(0).load_high = 255;
  `PARTNER(1).load_high = 255;
  g_bundle[0].u_source.dest_mask = dests_of(0);
  g_bundle[1].u_source.dest_mask = dests_of(0);
  rise = cycle;
  set_traffic(1'b1, 0, 500);
  closure_wait_usable(parked, rise, left_at, usable_at);
  $display("tb_top_link: block wake: path %0d left STANDBY after %0d and was usable after %0d cycles, partner backlog wakes %0d",
           parked, left_at - rise, usable_at - rise, `PARTNER(0).backlog_wakes);
  check(`PARTNER(0).backlog_wakes == 0 && power_partner_wakes(0, parked) > wakes_before,
        "the partner did not follow the block's wake");
  check(usable_at < 0 || left_at < 0 || usable_at - left_at >= longint'(CLOSURE_PARTNER_POWER_MIN),
        $sformatf("path %0d usable %0d cycles after it left STANDBY, before the partner's PHY could power up (%0d)",
                  parked, usable_at - left_at, CLOSURE_PARTNER_POWER_MIN));
  read_counter(parked, CLOSURE_CNT_POWER_TIMEOUT, power_timeouts);
  check(power_timeouts == 0, $sformatf("%0d power timeouts on path %0d", power_timeouts, parked));
  g_bundle[0].u_source.dest_mask = '1;
  g_bundle[1].u_source.dest_mask = '1;
  run_cycles(1000);
  drain("block wake", drained);
endtask

// 5. Status registers

task automatic closure_rx_counters();
  bit up;
  bit drained;
  logic [31:0] earlier[2][2];
  logic [31:0] after[2][2];
  logic [31:0] deskew;
  longint skewed_at;
  longint straight_at;
  longint damaged_at;
  bit down;
  int state;
  logic [31:0] status;
  int downs_before;
  int downs;
  watchdog_limit = 80000;
  closure_two_paths(4, up);
  if (!up) return;
  set_traffic(1'b1, 2, 500);
  run_cycles(500);
  for (int p = 0; p < 2; p++)
    for (int i = 0; i < 2; i++) reg_read(closure_rx_cnt(p, i), earlier[p][i]);
  check(earlier[0][CLOSURE_RX_DESKEW_ERROR] == 0 && earlier[1][CLOSURE_RX_DESKEW_ERROR] == 0 &&
            earlier[0][CLOSURE_RX_LOCK_LOSS] == 0 && earlier[1][CLOSURE_RX_LOCK_LOSS] == 0,
        $sformatf("receive adapter counters not zero on clean lines: %0d %0d %0d %0d",
                  earlier[0][0], earlier[0][1], earlier[1][0], earlier[1][1]));

  // Three damaged markers on lane 2 into path 1: one lock loss. The blocks
  // between them stay clean, so receive silence cannot take the path first.
  read_counter(1, CNT_DOWN, downs_before);
  g_path[1].u_up.damage_markers(2, `TRO_AM_LOSS_MISSES);
  damaged_at = cycle;
  down = 1'b0;
  while (!down && cycle < damaged_at + longint'((`TRO_AM_LOSS_MISSES + 1) * CONTROL_PERIOD)) begin
    closure_state(1, state, status);
    down = state == 0;
  end
  check(down && cycle - damaged_at > longint'((`TRO_AM_LOSS_MISSES - 1) * CONTROL_PERIOD), $sformatf(
        "path 1 %s %0d cycles after its markers were damaged, expected DOWN at the third marker",
        down ? "DOWN" : "still up", cycle - damaged_at));
  wait_until_up("path 1 back from the damaged markers", up);
  if (!up) return;
  read_counter(1, CNT_DOWN, downs);
  reg_read(closure_rx_cnt(1, CLOSURE_RX_LOCK_LOSS), after[1][1]);
  reg_read(closure_rx_cnt(1, CLOSURE_RX_DESKEW_ERROR), after[1][0]);
  check(downs == downs_before + 1 && after[1][1] == earlier[1][1] + 1 && after[1][0] == earlier[1][0],
        $sformatf("damaged markers into path 1: %0d DOWN entries, LOCK_LOSS %0d to %0d, DESKEW_ERROR %0d",
                  downs - downs_before, earlier[1][1], after[1][1], after[1][0]));

  // Lane 3 into path 0 runs 24 beats behind: the lanes lock and fail the
  // deskew again and again, each time after two markers. Only this line's
  // lanes are refilled, so the other lines run on.
  g_path[0].u_up.set_skews(0, 0, 0, CLOSURE_DESKEW_SKEW);
  skewed_at = cycle;
  run_cycles(CLOSURE_DESKEW_TIME);
  reg_read(closure_rx_cnt(0, CLOSURE_RX_DESKEW_ERROR), deskew);
  g_path[0].u_up.set_skews(2, 2, 2, 2);
  straight_at = cycle;
  check(deskew >= 1 && deskew <= 32'((straight_at - skewed_at) / CONTROL_PERIOD + 1), $sformatf(
        "DESKEW_ERROR of path 0 is %0d after %0d cycles of %0d beats lane skew, expected 1 to %0d",
        deskew, straight_at - skewed_at, CLOSURE_DESKEW_SKEW,
        (straight_at - skewed_at) / CONTROL_PERIOD + 1));
  wait_until_up("path 0 back from the skew", up);
  if (!up) return;
  reg_read(closure_rx_cnt(0, CLOSURE_RX_DESKEW_ERROR), after[0][0]);
  reg_read(closure_rx_cnt(1, CLOSURE_RX_DESKEW_ERROR), after[1][0]);
  check(after[0][0] >= deskew && after[0][0] <= deskew + 1 && after[1][0] == 0, $sformatf(
        "DESKEW_ERROR after the skew was removed: %0d on path 0 (was %0d), %0d on path 1",
        after[0][0], deskew, after[1][0]));
  run_cycles(1000);
  drain("receive counters", drained);
endtask

task automatic closure_escalation_status();
  bit up;
  bit drained;
  int overflow;
  int escalated;
  int soft_ok;
  int soft_fail;
  int most;
  bit nonzero;
  logic [31:0] status;
  logic [31:0] refused;
  clear_layout();
  for (int p = 0; p < PATHS; p++) add_path(p, p / 2, p % 2);
  route_over_bundles();
  soft_start(up);
  if (!up) return;
  reg_read(CLOSURE_ESC_STATUS, status);
  reg_read(CLOSURE_ESC_REFUSED, refused);
  check(status == 0 && refused == 0, $sformatf(
        "ESC_STATUS 0x%08h and ESC_REFUSED %0d before any escalation", status, refused));
  for (int b = 0; b < BUNDLES; b++) soft_load(b, SOFT_SQUARE);
  set_traffic(1'b1, 0, 500);
  run_cycles(1000);

  // Two soft-damaged blocks on every path at once, with the queue polled
  for (int b = 0; b < BUNDLES; b++)
    for (int i = 0; i < 2; i++)
      repeat (OVERFLOW_PER_PATH) `ON_PARTNER(b, request_loss(LOSS_DATA, i, ANY, ANY, ANY, DAMAGE_SOFT))
  most = 0;
  nonzero = 1'b0;
  for (int poll = 0; poll < 600; poll++) begin
    reg_read(CLOSURE_ESC_STATUS, status);
    if (status[2:0] != 0) nonzero = 1'b1;
    if (int'(status[2:0]) > most) most = int'(status[2:0]);
    check(status[31:3] == 0, $sformatf("ESC_STATUS 0x%08h has bits set above OCCUPANCY", status));
  end
  wait_losses_applied(2000, "soft damage");
  run_cycles(SOFT_SETTLE);
  drain("escalation status", drained);

  sum_counter(CNT_ESCALATED, escalated);
  sum_counter(CNT_SOFT_OK, soft_ok);
  sum_counter(CNT_SOFT_FAIL, soft_fail);
  sum_counter(CNT_OVERFLOW, overflow);
  reg_read(CLOSURE_ESC_REFUSED, refused);
  reg_read(CLOSURE_ESC_STATUS, status);
  $display("tb_top_link: %0d escalations, %0d soft results, %0d overflows, ESC_REFUSED %0d, most queue entries seen %0d",
           escalated, soft_ok + soft_fail, overflow, refused, most);
  check(escalated == PATHS * OVERFLOW_PER_PATH && soft_ok + soft_fail + overflow == escalated,
        $sformatf("%0d escalations end in %0d soft results and %0d overflows", escalated,
                  soft_ok + soft_fail, overflow));
  check(overflow >= 1 && refused >= 1 && int'(refused) <= overflow, $sformatf(
        "ESC_REFUSED %0d against %0d overflows, expected 1 to the overflow count", refused, overflow));
  check(nonzero && most <= 4, $sformatf("ESC_STATUS occupancy seen up to %0d during %0d escalations",
                                        most, escalated));
  check(status == 0, $sformatf("ESC_STATUS 0x%08h with the queue idle", status));
endtask

// Half-iterations that the generator's header reports for a pattern file
task automatic closure_model_half_iterations(input string file, output int count);
  int handle;
  int flits;
  int low;
  int high;
  string line;
  string text;
  count = -1;
  handle = $fopen({soft_case_dir, "/", file}, "r");
  check(handle != 0, $sformatf("cannot open %s/%s", soft_case_dir, file));
  if (handle == 0) return;
  while (!$feof(handle) && count < 0) begin
    void'($fgets(line, handle));
    for (int i = 0; i + 16 <= line.len(); i++) begin
      if (line.substr(i, i + 15) != "half-iterations ") continue;
      text = line.substr(i, line.len() - 1);
      if ($sscanf(text, "half-iterations on %d random data flits: %d to %d", flits, low, high) == 3 &&
          low == high)
        count = low;
    end
  end
  $fclose(handle);
  check(count > 0, $sformatf("no single half-iteration count in the header of %s", file));
endtask

task automatic closure_soft_status();
  bit up;
  bit drained;
  bit reached;
  bit busy_seen;
  int expected_long;
  int expected_square;
  int iterations[2];
  logic [31:0] status[2];
  closure_model_half_iterations(SOFT_LONG, expected_long);
  closure_model_half_iterations(SOFT_SQUARE, expected_square);
  closure_two_paths(4, up);
  if (!up) return;
  for (int d = 0; d < 2; d++) reg_read(closure_soft_status_reg(d), status[d]);
  check(status[0] == 0 && status[1] == 0, $sformatf(
        "SOFT_STATUS 0x%08h and 0x%08h before any soft decode", status[0], status[1]));
  set_traffic(1'b1, 2, 500);
  run_cycles(500);

  // One block that the model clears after several half-iterations
  soft_load(0, SOFT_LONG);
  `PARTNER(0).request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  busy_seen = 1'b0;
  for (int poll = 0; poll < 300 && !busy_seen; poll++) begin
    for (int d = 0; d < 2; d++) begin
      reg_read(closure_soft_status_reg(d), status[d]);
      if (status[d][0]) busy_seen = 1'b1;
    end
  end
  check(busy_seen, "no soft decoder showed BUSY while the damaged block was decoded");
  soft_wait_counter(0, CNT_SOFT_OK, 1, reached);
  run_cycles(20);
  for (int d = 0; d < 2; d++) begin
    reg_read(closure_soft_status_reg(d), status[d]);
    iterations[d] = path_field(status[d], 4, 4);
  end
  check(!status[0][0] && !status[1][0] &&
            ((iterations[0] == expected_long && iterations[1] == 0) ||
             (iterations[1] == expected_long && iterations[0] == 0)), $sformatf(
        "SOFT_STATUS 0x%08h and 0x%08h after one block, expected one decoder idle with %0d half-iterations (the fixed-point model's count) and the other zero",
        status[0], status[1], expected_long));

  // A second block that the model clears in one half-iteration
  soft_load(0, SOFT_SQUARE);
  `PARTNER(0).request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  soft_wait_counter(0, CNT_SOFT_OK, 2, reached);
  run_cycles(20);
  for (int d = 0; d < 2; d++) begin
    reg_read(closure_soft_status_reg(d), status[d]);
    iterations[d] = path_field(status[d], 4, 4);
  end
  check((iterations[0] == expected_square && (iterations[1] == expected_long || iterations[1] == 0)) ||
            (iterations[1] == expected_square && (iterations[0] == expected_long || iterations[0] == 0)),
        $sformatf("SOFT_STATUS 0x%08h and 0x%08h after a second block of %0d half-iterations",
                  status[0], status[1], expected_square));
  drain("soft status", drained);
endtask

task automatic closure_path_queue();
  bit up;
  bit drained;
  bit reached;
  bit pending_seen;
  int sent[PATHS];
  int data;
  int open_psns;
  logic [31:0] queue[PATHS];
  clear_layout();
  for (int p = 0; p < 4; p++) add_path(p, p / 2, p % 2);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);
  drain("before", drained);
  if (!drained) return;
  run_cycles(300);
  for (int p = 0; p < 4; p++) begin
    reg_read(closure_path_queue_reg(p), queue[p]);
    check(queue[p] == 0, $sformatf("PATH_QUEUE[%0d] 0x%08h with every flit acknowledged", p,
                                   queue[p]));
  end

  // Partner 0 sends to bundle 1 while no ACK from partner 1 reaches the
  // block, then the source stops
  g_bundle[0].u_source.dest_mask = dests_of(1);
  u_latency.clear();
  closure_mute(2, 1'b1, 1'b1);
  closure_mute(3, 1'b1, 1'b1);
  set_traffic(1'b1, 0, 500);
  g_bundle[1].u_source.enable = 1'b0;
  run_cycles(CLOSURE_MUTE_TRAFFIC);
  set_traffic(1'b0, 0, 0);
  run_cycles(100);
  for (int p = 2; p < 4; p++) begin
    sent[p] = u_latency.tx_data_blocks[p];
    reg_read(closure_path_queue_reg(p), queue[p]);
    data = path_field(queue[p], 8, 6);
    open_psns = path_field(queue[p], 16, 7);
    check(sent[p] > 0 && data == open_psns && data >= sent[p] &&
              data <= sent[p] + CLOSURE_INFLIGHT_MAX && data <= `TRO_REPLAY_ENTRIES, $sformatf(
          "PATH_QUEUE[%0d] 0x%08h: %0d data entries and %0d open PSNs, the block sent %0d data flits unacknowledged",
          p, queue[p], data, open_psns, sent[p]));
    check(u_latency.tx_data_blocks[p] == sent[p], $sformatf("path %0d sent data around the read",
                                                           p));
  end
  closure_mute(2, 1'b1, 1'b0);
  closure_mute(3, 1'b1, 1'b0);
  g_bundle[0].u_source.dest_mask = '1;
  run_cycles(500);
  for (int p = 2; p < 4; p++) begin
    reg_read(closure_path_queue_reg(p), queue[p]);
    check(queue[p] == 0, $sformatf("PATH_QUEUE[%0d] 0x%08h after the ACKs came back", p, queue[p]));
  end

  // A block of path 0 in soft decoding is pending on path 0 alone
  soft_load(0, SOFT_LONG);
  set_traffic(1'b1, 2, 500);
  `PARTNER(0).request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  pending_seen = 1'b0;
  for (int poll = 0; poll < 300 && !pending_seen; poll++) begin
    for (int p = 0; p < 2; p++) reg_read(closure_path_queue_reg(p), queue[p]);
    if (queue[0][2:0] == 1) pending_seen = 1'b1;
    check(queue[0][2:0] <= 1 && queue[1][2:0] == 0, $sformatf(
          "PENDING %0d on path 0 and %0d on path 1 with one escalated block", queue[0][2:0],
          queue[1][2:0]));
  end
  check(pending_seen, "PATH_QUEUE[0] never showed the escalated block pending");
  soft_wait_counter(0, CNT_SOFT_OK, 1, reached);
  run_cycles(20);
  reg_read(closure_path_queue_reg(0), queue[0]);
  check(queue[0][2:0] == 0, $sformatf("PATH_QUEUE[0] 0x%08h after the soft result", queue[0]));
  drain("path queue", drained);
endtask

// Flits partner b holds unreleased on one VC
function automatic int closure_held(input int b, input int vc);
  int count;
  count = 0;
  for (int bsn = 0; bsn < (1 << `TRO_BSN_W); bsn++)
    case (b)
      0: if (`PARTNER(0).store_full[vc][bsn]) count++;
      default: if (`PARTNER(1).store_full[vc][bsn]) count++;
    endcase
  return count;
endfunction

task automatic closure_backlog();
  bit up;
  bit drained;
  int sent_start[VCS];
  int expected;
  int held;
  logic [31:0] backlog[BUNDLES][VCS];
  logic [31:0] again;
  clear_layout();
  for (int p = 0; p < 4; p++) add_path(p, p / 2, p % 2);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);
  drain("before", drained);
  if (!drained) return;
  for (int b = 0; b < 2; b++)
    for (int vc = 0; vc < VCS; vc++) begin
      reg_read(closure_backlog_reg(b, vc), backlog[b][vc]);
      check(backlog[b][vc] == 0, $sformatf("BACKLOG[%0d][%0d] %0d with nothing queued", b, vc,
                                           backlog[b][vc]));
    end

  // Partner 1 stops releasing, so output bundle 1 runs out of credit while
  // partner 0 sends to it until the block's own credits run out
  for (int vc = 0; vc < VCS; vc++) sent_start[vc] = `PARTNER(0).flits_sent[vc];
  pt_hold[1] = 1'b1;
  g_bundle[0].u_source.dest_mask = dests_of(1);
  set_traffic(1'b1, 0, 500);
  g_bundle[1].u_source.enable = 1'b0;
  run_cycles(CLOSURE_HELD);
  for (int vc = 0; vc < VCS; vc++) begin
    reg_read(closure_backlog_reg(1, vc), backlog[1][vc]);
    reg_read(closure_backlog_reg(0, vc), backlog[0][vc]);
    held = closure_held(1, vc);
    expected = `PARTNER(0).flits_sent[vc] - sent_start[vc] - held;
    run_cycles(100);
    reg_read(closure_backlog_reg(1, vc), again);
    check(again == backlog[1][vc], $sformatf("BACKLOG[1][%0d] moved from %0d to %0d while blocked",
                                             vc, backlog[1][vc], again));
    check(int'(backlog[1][vc]) == expected && expected > 0, $sformatf(
          "BACKLOG[1][%0d] %0d, expected %0d: partner 0 sent %0d, partner 1 holds %0d", vc,
          backlog[1][vc], expected, `PARTNER(0).flits_sent[vc] - sent_start[vc], held));
    check(backlog[0][vc] == 0, $sformatf("BACKLOG[0][%0d] %0d with no traffic to bundle 0", vc,
                                         backlog[0][vc]));
  end
  pt_hold[1] = 1'b0;
  g_bundle[0].u_source.dest_mask = '1;
  run_cycles(2000);
  drain("backlog", drained);
  for (int vc = 0; vc < VCS; vc++) begin
    reg_read(closure_backlog_reg(1, vc), backlog[1][vc]);
    check(backlog[1][vc] == 0, $sformatf("BACKLOG[1][%0d] %0d after the output was released", vc,
                                         backlog[1][vc]));
  end
endtask

// 6. Replay path choice: bundle 0 on paths 0 to 2. The partner loses
// received flits of path 0, one at a time, and each replay is counted on
// the path that sent it.

task automatic closure_three_paths(output bit up);
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  add_path(2, 0, 2);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
endtask

task automatic closure_replays(input int count, output int on_path[3]);
  int earlier[3];
  int after[3];
  int total;
  int waited;
  for (int p = 0; p < 3; p++) read_counter(p, CNT_REPLAY, earlier[p]);
  for (int i = 0; i < count; i++) begin
    g_bundle[0].u_partner.request_rx_loss(RX_LOSS_DATA, 0, ANY, ANY, ANY);
    waited = 0;
    total = 0;
    while (waited < CLOSURE_EVENT_LIMIT && total < i + 1) begin
      run_cycles(32);
      waited += 32;
      total = 0;
      for (int p = 0; p < 3; p++) begin
        read_counter(p, CNT_REPLAY, after[p]);
        total += after[p] - earlier[p];
      end
    end
    check(total >= i + 1, $sformatf("loss %0d on path 0 was not replayed", i));
  end
  for (int p = 0; p < 3; p++) begin
    read_counter(p, CNT_REPLAY, after[p]);
    on_path[p] = after[p] - earlier[p];
  end
  $display("tb_top_link: %0d replays: %0d on path 0, %0d on path 1, %0d on path 2", count,
           on_path[0], on_path[1], on_path[2]);
endtask

task automatic closure_replay_health();
  bit up;
  bit drained;
  int on_path[3];
  logic [31:0] status[3];
  watchdog_limit = 80000;
  closure_three_paths(up);
  if (!up) return;
  reg_write(CLOSURE_DEGRADE, CLOSURE_DEGRADE_NEVER);
  set_traffic(1'b1, 2, 500);

  // Path 2 ACTIVE with a figure from its noisy line in, path 1 DEGRADED by
  // the partner's view of the noisy line out of it, with a figure of zero.
  // Neither the lower position nor the lower figure picks path 2.
  ber_up[2] = CLOSURE_ACTIVE_BER;
  ber_down[1] = CLOSURE_DEGRADED_BER;
  line_serial++;
  run_cycles(CLOSURE_SETTLE);
  for (int p = 1; p < 3; p++) reg_read(reg_path_status(p), status[p]);
  $display("tb_top_link: path 1 status 0x%08h, path 2 status 0x%08h", status[1], status[2]);
  check(path_field(status[2], 0, 3) == STATE_ACTIVE && path_field(status[1], 0, 3) == STATE_DEGRADED &&
            path_field(status[2], 16, 16) > path_field(status[1], 16, 16), $sformatf(
        "setup: path 2 status 0x%08h should be ACTIVE with the higher figure, path 1 status 0x%08h DEGRADED",
        status[2], status[1]));
  closure_replays(CLOSURE_REPLAYS, on_path);
  check(on_path[2] == CLOSURE_REPLAYS && on_path[1] == 0, $sformatf(
        "ACTIVE over DEGRADED: %0d replays on DEGRADED path 1 and %0d on ACTIVE path 2, expected all %0d on path 2",
        on_path[1], on_path[2], CLOSURE_REPLAYS));

  // Both ACTIVE, path 1 now with the higher figure: the lower figure wins
  ber_down[1] = 0.0;
  ber_up[2] = 0.0;
  ber_up[1] = CLOSURE_ACTIVE_BER;
  line_serial++;
  run_cycles(2 * CLOSURE_SETTLE);
  for (int p = 1; p < 3; p++) reg_read(reg_path_status(p), status[p]);
  $display("tb_top_link: path 1 status 0x%08h, path 2 status 0x%08h", status[1], status[2]);
  check(path_field(status[1], 0, 3) == STATE_ACTIVE && path_field(status[2], 0, 3) == STATE_ACTIVE &&
            path_field(status[1], 16, 16) > path_field(status[2], 16, 16), $sformatf(
        "setup: paths 1 and 2 should both be ACTIVE with path 2 lower, status 0x%08h and 0x%08h",
        status[1], status[2]));
  closure_replays(CLOSURE_REPLAYS, on_path);
  check(on_path[2] == CLOSURE_REPLAYS && on_path[1] == 0, $sformatf(
        "lower H: %0d replays on path 1 and %0d on path 2 (lower H), expected all %0d on path 2",
        on_path[1], on_path[2], CLOSURE_REPLAYS));
  ber_up[1] = 0.0;
  line_serial++;
  drain("replay by health", drained);
endtask

task automatic closure_replay_round_robin();
  bit up;
  bit drained;
  int on_path[3];
  logic [31:0] status[3];
  closure_three_paths(up);
  if (!up) return;
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);
  for (int p = 1; p < 3; p++) reg_read(reg_path_status(p), status[p]);
  check(path_field(status[1], 0, 3) == STATE_ACTIVE && path_field(status[2], 0, 3) == STATE_ACTIVE &&
            path_field(status[1], 16, 16) == 0 && path_field(status[2], 16, 16) == 0, $sformatf(
        "setup: paths 1 and 2 should be ACTIVE with H zero, status 0x%08h and 0x%08h", status[1],
        status[2]));
  closure_replays(CLOSURE_REPLAYS, on_path);
  check(on_path[0] == 0 && on_path[1] + on_path[2] == CLOSURE_REPLAYS &&
            on_path[1] - on_path[2] <= 1 && on_path[2] - on_path[1] <= 1, $sformatf(
        "tied alternates: %0d replays on path 1 and %0d on path 2, expected them to alternate",
        on_path[1], on_path[2]));
  drain("replay round robin", drained);
endtask

// 7. A path taken down in the middle of its restart exchange. The line out of
// the block is muted while path 0 comes back, so the block locks and answers
// the partner's request first. After the mute the partner takes the block's
// RESTART_ACK, and while it still waits for a word with RESTART clear the
// block disables the path. The path then comes back the same way, so the
// block hears the partner long before the partner hears the block's new
// request. Both ends must run a new exchange.

// Enables path 0 with the line out of the block muted until the block has
// lock and has had time to take the partner's request
task automatic closure_enable_muted(output bit locked);
  int state;
  longint from;
  logic [31:0] status;
  closure_mute(0, 1'b0, 1'b1);
  reg_write(reg_path_cfg(0), path_cfg_value(1'b1, 0, 0));
  from = cycle;
  locked = 1'b0;
  while (!locked && cycle - from < longint'(CLOSURE_WAKE_LIMIT)) begin
    closure_state(0, state, status);
    locked = state == CLOSURE_STATE_WAKING && status[3];
  end
  check(locked, $sformatf("path 0 not WAKING with lock %0d cycles after its enable, status 0x%08h",
                          CLOSURE_WAKE_LIMIT, status));
  run_cycles(CLOSURE_ANSWER);
  closure_mute(0, 1'b0, 1'b0);
endtask

task automatic closure_down_while_waking();
  bit up;
  bit drained;
  bit locked;
  bit half_done;
  int state;
  int restarts_before;
  longint from;
  logic [31:0] status;
  watchdog_limit = 80000;
  closure_two_paths(4, up);
  if (!up) return;
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);

  reg_write(reg_path_cfg(0), path_cfg_value(1'b0, 0, 0));
  run_cycles(CLOSURE_DISABLED);
  closure_enable_muted(locked);
  if (!locked) return;

  // The first flits the partner decodes carry the block's request and its
  // answer together
  from = cycle;
  half_done = 1'b0;
  while (!half_done && cycle - from < longint'(CLOSURE_EVENT_LIMIT)) begin
    @(posedge clk);
    half_done = `PARTNER(0).restart_half_done(0);
  end
  check(half_done, $sformatf(
        "the partner's path 0 did not take the block's RESTART_ACK within %0d cycles",
        CLOSURE_EVENT_LIMIT));
  if (!half_done) return;

  // The block never hears the partner's answer, and the path goes down
  closure_mute(0, 1'b1, 1'b1);
  restarts_before = pt_restarts[0];
  reg_write(reg_path_cfg(0), path_cfg_value(1'b0, 0, 0));
  closure_state(0, state, status);
  check(state == 0, $sformatf("path 0 status 0x%08h after its disable, expected DOWN", status));
  $display("tb_top_link: cycle %0d path 0 disabled in the middle of its restart exchange", cycle);
  run_cycles(CLOSURE_DISABLED);
  closure_mute(0, 1'b1, 1'b0);
  closure_enable_muted(locked);
  if (!locked) return;
  wait_until_up("path back after a down while waking", up);
  check(pt_restarts[0] > restarts_before,
        "the partner's path 0 came back without a new restart exchange");
  if (!up) return;
  run_cycles(1000);
  drain("down while waking", drained);
endtask

// 8. A RESTART_ACK from before a down. The partner takes the block's request
// and answer as in seed 95, and the block's path goes down while the partner
// still waits for a word with RESTART clear. The partner's path stays locked
// and deaf, so it keeps answering the old request. The block comes back with
// a new epoch and hears that answer for a while before the partner loses its
// lock. The block must not take the old answer as one for its new request,
// so the path comes back through one more exchange at the partner, with
// matching epochs and no further down.

// Tests 8, 9 and 10 read signals inside the block, which a flat netlist
// does not have, so the gate-level run leaves them out
`ifndef TRO_GATE_LEVEL

// Control flits with RESTART_ACK that path 0 of the block has taken
int closure_acks_heard = 0;
always @(posedge clk)
  if (u_dut.ctl_valid[0] && u_dut.ctl_info_rx[`TRO_CTL_RESTART_ACK]) closure_acks_heard++;

// Waits for path 0 of the block to be WAKING with lock
task automatic closure_wait_waking_lock(output bit locked);
  int state;
  longint from;
  logic [31:0] status;
  from = cycle;
  locked = 1'b0;
  while (!locked && cycle - from < longint'(CLOSURE_WAKE_LIMIT)) begin
    closure_state(0, state, status);
    locked = state == CLOSURE_STATE_WAKING && status[3];
  end
  check(locked, $sformatf("path 0 not WAKING with lock %0d cycles after its enable, status 0x%08h",
                          CLOSURE_WAKE_LIMIT, status));
endtask

task automatic closure_stale_restart_ack();
  bit up;
  bit locked;
  bit half_done;
  bit stale;
  int state;
  int downs_before;
  int acks_before;
  longint from;
  logic [31:0] status;
  watchdog_limit = 80000;
  closure_two_paths(4, up);
  if (!up) return;
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);

  // The partner takes the block's request and its answer together
  reg_write(reg_path_cfg(0), path_cfg_value(1'b0, 0, 0));
  run_cycles(CLOSURE_DISABLED);
  closure_enable_muted(locked);
  if (!locked) return;
  from = cycle;
  half_done = 1'b0;
  while (!half_done && cycle - from < longint'(CLOSURE_EVENT_LIMIT)) begin
    @(posedge clk);
    half_done = `PARTNER(0).restart_half_done(0);
  end
  check(half_done, $sformatf(
        "the partner's path 0 did not take the block's RESTART_ACK within %0d cycles",
        CLOSURE_EVENT_LIMIT));
  if (!half_done) return;

  // The block's path goes down, and the partner's path keeps its lock and
  // its answer
  closure_mute(0, 1'b1, 1'b1);
  pt_deaf[0][0] = 1'b1;
  `PARTNER(0).silence_limit = CLOSURE_STALE_SILENCE;
  read_counter(0, CNT_DOWN, downs_before);
  reg_write(reg_path_cfg(0), path_cfg_value(1'b0, 0, 0));
  closure_state(0, state, status);
  check(state == 0, $sformatf("path 0 status 0x%08h after its disable, expected DOWN", status));
  $display("tb_top_link: cycle %0d path 0 disabled while the partner answers its request", cycle);
  run_cycles(CLOSURE_DISABLED);
  closure_mute(0, 1'b1, 1'b0);

  // Back with a new epoch. The block hears the partner's old answer.
  reg_write(reg_path_cfg(0), path_cfg_value(1'b1, 0, 0));
  closure_wait_waking_lock(locked);
  if (!locked) return;
  acks_before = closure_acks_heard;
  run_cycles(CLOSURE_STALE_HEARD);
  stale = `PARTNER(0).restart_half_done(0) && `PARTNER(0).rx_epoch[0] != u_dut.tx_epoch[0];
  check(closure_acks_heard > acks_before && stale, $sformatf(
        "no stale answer heard: %0d control flits with RESTART_ACK taken in %0d cycles, partner half done %0d, partner receive epoch %0d, block transmit epoch %0d",
        closure_acks_heard - acks_before, CLOSURE_STALE_HEARD, `PARTNER(0).restart_half_done(0),
        `PARTNER(0).rx_epoch[0], u_dut.tx_epoch[0]));
  $display("tb_top_link: cycle %0d the block took %0d control flits with the old RESTART_ACK",
           cycle, closure_acks_heard - acks_before);

  closure_back_after_release(downs_before, "stale restart answer");
endtask

// The partner's path loses its lock, which ends it as receive silence would,
// and the path must come back through one new exchange at the partner with
// matching epochs, no further DOWN and no flit taken as old epoch. Its
// silence count restarts without lock, so the limit goes back only after
// the drop.
task automatic closure_back_after_release(input int downs_before, input string when);
  bit up;
  bit drained;
  int downs_after;
  int restarts_before;
  int old_epoch_before;
  longint released_at;
  restarts_before = `PARTNER(0).restarts;
  pt_deaf[0][0] = 1'b0;
  pt_drop_lock[0][0] = 1'b1;
  run_cycles(CLOSURE_DROP_CYCLES);
  pt_drop_lock[0][0] = 1'b0;
  `PARTNER(0).silence_limit = CLOSURE_PARTNER_SILENCE;
  released_at = cycle;
  wait_until_up($sformatf("path back after %s", when), up);
  if (!up) return;
  check(cycle - released_at <= longint'(CLOSURE_STALE_UP), $sformatf(
        "%s: the bundle took %0d cycles to come up after the partner lost its lock, expected at most %0d",
        when, cycle - released_at, CLOSURE_STALE_UP));
  check(`PARTNER(0).restarts - restarts_before == 1, $sformatf(
        "%s: the partner's path 0 restarted %0d times after its lock loss, expected once", when,
        `PARTNER(0).restarts - restarts_before));
  check(u_dut.tx_epoch[0] == `PARTNER(0).rx_epoch[0] && u_dut.rx_epoch[0] == `PARTNER(0).epoch_tx[0],
        $sformatf(
        "%s: epochs differ on path 0: block transmit %0d and partner receive %0d, partner transmit %0d and block receive %0d",
        when, u_dut.tx_epoch[0], `PARTNER(0).rx_epoch[0], `PARTNER(0).epoch_tx[0],
        u_dut.rx_epoch[0]));

  // Traffic on the path
  old_epoch_before = `PARTNER(0).old_epoch_flits;
  run_cycles(2000);
  read_counter(0, CNT_DOWN, downs_after);
  check(downs_after - downs_before == 1, $sformatf(
        "%s: path 0 went down %0d times after the test's disable, expected only for it", when,
        downs_after - downs_before));
  check(`PARTNER(0).old_epoch_flits == old_epoch_before, $sformatf(
        "%s: the partner took %0d flits on path 0 as old epoch after the path came up", when,
        `PARTNER(0).old_epoch_flits - old_epoch_before));
  check_path_usable(0, when);
  drain(when, drained);
endtask

// 9. The partner restarts after it has answered. The block is deaf while the
// partner takes its request, then the partner is deaf while the block takes
// the partner's request and answer. The block stops requesting and waits for
// a word with RESTART clear, which the partner never sends, because it loses
// its lock and starts a new exchange. The block must take the new request
// of the other epoch as a sign to ask again.
task automatic closure_restart_after_answer();
  bit up;
  bit locked;
  bit answering;
  int downs_before;
  int acks_before;
  bit asks;
  longint from;
  watchdog_limit = 80000;
  closure_two_paths(4, up);
  if (!up) return;
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);
  read_counter(0, CNT_DOWN, downs_before);

  // The partner takes the block's request while the block hears nothing
  blk_deaf[0] = 1'b1;
  reg_write(reg_path_cfg(0), path_cfg_value(1'b0, 0, 0));
  run_cycles(CLOSURE_DISABLED);
  reg_write(reg_path_cfg(0), path_cfg_value(1'b1, 0, 0));
  from = cycle;
  answering = 1'b0;
  while (!answering && cycle - from < longint'(CLOSURE_WAKE_LIMIT)) begin
    @(posedge clk);
    answering = `PARTNER(0).restart_answering(0);
  end
  check(answering, $sformatf(
        "the partner's path 0 did not take the block's request within %0d cycles of the enable",
        CLOSURE_WAKE_LIMIT));
  if (!answering) return;

  // The block takes the partner's request and answer while the partner
  // hears nothing
  pt_deaf[0][0] = 1'b1;
  `PARTNER(0).silence_limit = CLOSURE_STALE_SILENCE;
  acks_before = closure_acks_heard;
  blk_deaf[0] = 1'b0;
  closure_wait_waking_lock(locked);
  if (!locked) return;
  run_cycles(CLOSURE_STALE_HEARD);
  asks = u_dut.ctl_info_tx[`TRO_CTL_RESTART_REQ];
  check(closure_acks_heard > acks_before && !asks && `PARTNER(0).restart_answering(0), $sformatf(
        "the block should have its answer and the partner wait: %0d answers taken, block request %0d, partner answering %0d",
        closure_acks_heard - acks_before, asks, `PARTNER(0).restart_answering(0)));
  $display("tb_top_link: cycle %0d the block took %0d answers and stopped requesting", cycle,
           closure_acks_heard - acks_before);

  closure_back_after_release(downs_before, "restart after answer");
endtask

// 10. The partner restarts twice while the block waits for a word with
// RESTART clear, and the block hears nothing of the middle exchange. The
// block takes the partner's request and answer as in seed 97. The partner
// then loses its lock, and goes DOWN again before it has lock, which brings
// its epoch back to the one the block accepted. The line into the block is
// muted from the first DOWN for as long as the block would hear nothing in
// the design review's example. The block must take the partner's new request
// without asking again, the partner takes the block's old RESTART_ACK once it
// locks, and the block finishes while the partner never gets a request to
// accept. The partner model has no WAKE_TIMEOUT, so DOWN_TIMEOUTS at the
// block must end the stall, and the path must come back through a new
// exchange at both ends.

localparam logic [11:0] CLOSURE_HEALTH_DOWN = 12'h108;
localparam logic [11:0] CLOSURE_REPLAY_TIMEOUT_REG = 12'h124;
localparam int CLOSURE_PARTNER_RESTARTING = 1;

// Settings of the review's example. The partner model keeps its stream
// across a DOWN and has no hold-off, and the bench's flights are a few
// cycles, so the mute stands in for the partner's time DOWN and powering up.
// Its second DOWN follows the first after a hold-off, a power-up and an
// enable write (cycles 100 to 384 in the example). The block then hears
// nothing until a second hold-off, power-up, marker and block have passed
// (573 cycles, 340 to 913 in the example).
localparam int CLOSURE_DOUBLE_HOLDOFF = 260;
localparam int CLOSURE_DOUBLE_SILENCE = 1023;
localparam int CLOSURE_DOUBLE_POWER_UP = 20;
localparam int CLOSURE_DOUBLE_MIDDLE = CLOSURE_DOUBLE_HOLDOFF + CLOSURE_DOUBLE_POWER_UP + 4;
localparam int CLOSURE_DOUBLE_QUIET = CLOSURE_DOUBLE_MIDDLE + CLOSURE_DOUBLE_HOLDOFF +
    CLOSURE_DOUBLE_POWER_UP + 1 + `TRO_BLOCK_BEATS;

// The partner locks within two marker periods of its drop, and we allow
// three. The block finishes a block and a 16-cycle word hold after the
// partner takes its answer.
localparam int CLOSURE_DOUBLE_LOCK_LIMIT = 3 * (`TRO_AM_DATA_BEATS + 1);
localparam int CLOSURE_DOUBLE_FINISH_LIMIT = 400;

// Stall bound, from the reset values of REPLAY_TIMEOUT and DOWN_TIMEOUTS,
// written again. The replay timer runs on path 0's oldest open entry, and
// every expiry closes all entries, so each of the DOWN_TIMEOUTS expiries
// comes REPLAY_TIMEOUT after a new flit opened path 0 again. The partner's
// source keeps flits queued and its one usable path brings the block a new
// flit every block time (about 8.2 cycles), of which path 0 gets at least
// one in 17 (weights 16 and 1), so a new flit waits about 140 cycles, and
// we allow 300. The stall therefore ends between 4 x 1,200 = 4,800 and
// 4 x (1,200 + 300) + 64 = 6,064 cycles after the block finishes. The
// finish is seen by a status read, up to 16 cycles late.
localparam int CLOSURE_DOUBLE_REPLAY_TIMEOUT = 1200;
localparam int CLOSURE_DOUBLE_DOWN_TIMEOUTS = 4;
localparam int CLOSURE_DOUBLE_HEALTH_THRESHOLD = 16384;
localparam int CLOSURE_DOUBLE_FLIT_WAIT = 300;
localparam int CLOSURE_DOUBLE_SLACK = 64;
localparam int CLOSURE_DOUBLE_READ_LAG = 16;
localparam int CLOSURE_DOUBLE_STALL_MIN = CLOSURE_DOUBLE_DOWN_TIMEOUTS *
    CLOSURE_DOUBLE_REPLAY_TIMEOUT - CLOSURE_DOUBLE_READ_LAG;
localparam int CLOSURE_DOUBLE_STALL_MAX = CLOSURE_DOUBLE_DOWN_TIMEOUTS *
    (CLOSURE_DOUBLE_REPLAY_TIMEOUT + CLOSURE_DOUBLE_FLIT_WAIT) + CLOSURE_DOUBLE_SLACK;
localparam int CLOSURE_DOUBLE_TRAFFIC = 3000;

// Requests of each epoch that path 0 of the block has taken, and whether it
// has asked since the watch started
int closure_double_heard[2];
bit closure_double_watch = 1'b0;
bit closure_double_asked = 1'b0;

initial begin
  closure_double_heard[0] = 0;
  closure_double_heard[1] = 0;
end

always @(posedge clk) begin
  if (u_dut.ctl_valid[0] && u_dut.ctl_info_rx[`TRO_CTL_RESTART_REQ])
    closure_double_heard[u_dut.ctl_info_rx[`TRO_CTL_EPOCH]]++;
  if (closure_double_watch && u_dut.ctl_info_tx[`TRO_CTL_RESTART_REQ]) closure_double_asked = 1'b1;
end

function automatic bit closure_double_stalled();
  return `PARTNER(0).mode[0] == CLOSURE_PARTNER_RESTARTING && `PARTNER(0).restart_seen_ack[0] &&
      !`PARTNER(0).rx_accepted[0];
endfunction

task automatic closure_double_partner_restart();
  bit up;
  bit drained;
  bit locked;
  bit answering;
  bit asking;
  bit partner_locked;
  bit stalled;
  bit down;
  bit accepted_epoch;
  bit middle_epoch;
  int state;
  int downs_before;
  int downs;
  int timeouts_before;
  int timeouts;
  int restarts_before;
  int old_epoch_before;
  int middle_heard_before;
  int heard_before;
  int flits_tx_before;
  int flits_rx_before;
  int flits_tx;
  int flits_rx;
  longint middle_check_cycle;
  longint from;
  longint answer_at;
  longint first_down_at;
  longint second_down_at;
  longint unmute_at;
  longint partner_answer_at;
  longint up_at;
  longint down_at;
  longint back_at;
  logic [31:0] status;
  logic [31:0] over_credit;
  watchdog_limit = 80000;
  closure_two_paths(4, up);
  if (!up) return;
  reg_write(REG_RESTART_HOLDOFF, CLOSURE_DOUBLE_HOLDOFF);
  reg_write(CLOSURE_REPLAY_TIMEOUT_REG, CLOSURE_DOUBLE_REPLAY_TIMEOUT);
  reg_write(CLOSURE_HEALTH_DOWN, 32'(CLOSURE_DOUBLE_HEALTH_THRESHOLD) |
            (32'(CLOSURE_DOUBLE_DOWN_TIMEOUTS) << 16));
  closure_silence_limit(CLOSURE_DOUBLE_SILENCE);
  power_delay[0] = CLOSURE_DOUBLE_POWER_UP;
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);
  read_counter(0, CNT_DOWN, downs_before);

  // The partner takes the block's request while the block hears nothing
  blk_deaf[0] = 1'b1;
  reg_write(reg_path_cfg(0), path_cfg_value(1'b0, 0, 0));
  run_cycles(CLOSURE_DISABLED);
  reg_write(reg_path_cfg(0), path_cfg_value(1'b1, 0, 0));
  from = cycle;
  answering = 1'b0;
  while (!answering && cycle - from < longint'(CLOSURE_WAKE_LIMIT)) begin
    @(posedge clk);
    answering = `PARTNER(0).restart_answering(0);
  end
  check(answering, $sformatf(
        "the partner's path 0 did not take the block's request within %0d cycles of the enable",
        CLOSURE_WAKE_LIMIT));
  if (!answering) return;

  // The block takes the partner's request and answer while the partner
  // hears nothing, and stops requesting
  pt_deaf[0][0] = 1'b1;
  `PARTNER(0).silence_limit = CLOSURE_STALE_SILENCE;
  blk_deaf[0] = 1'b0;
  closure_wait_waking_lock(locked);
  if (!locked) return;
  from = cycle;
  while (u_dut.ctl_info_tx[`TRO_CTL_RESTART_REQ] && cycle - from < longint'(CLOSURE_STALE_HEARD))
    @(posedge clk);
  answer_at = cycle;
  closure_double_asked = 1'b0;
  closure_double_watch = 1'b1;
  accepted_epoch = `PARTNER(0).epoch_tx[0];
  middle_epoch = !accepted_epoch;
  run_cycles(100);
  closure_state(0, state, status);
  asking = u_dut.ctl_info_tx[`TRO_CTL_RESTART_REQ];
  check(state == CLOSURE_STATE_WAKING && !asking && u_dut.rx_epoch[0] == accepted_epoch &&
            !`PARTNER(0).partner_restart[0] && `PARTNER(0).restart_answering(0), $sformatf(
        "the block should wait with the partner's answer: status 0x%08h, block request %0d, block receive epoch %0d, partner epoch %0d, RESTART for position 0 at the partner %0d, partner answering %0d",
        status, asking, u_dut.rx_epoch[0], accepted_epoch, `PARTNER(0).partner_restart[0],
        `PARTNER(0).restart_answering(0)));
  $display("tb_top_link: cycle %0d the block took the partner's answer and accepted epoch %0d",
           answer_at, accepted_epoch);

  // First DOWN of the partner, by a lock loss. The block hears nothing
  // from here on.
  restarts_before = `PARTNER(0).restarts;
  middle_heard_before = closure_double_heard[middle_epoch];
  closure_mute(0, 1'b1, 1'b1);
  pt_deaf[0][0] = 1'b0;
  pt_drop_lock[0][0] = 1'b1;
  from = cycle;
  while (`PARTNER(0).restarts == restarts_before &&
         cycle - from < longint'(4 * CLOSURE_DROP_CYCLES))
    @(posedge clk);
  first_down_at = cycle;
  middle_check_cycle = `PARTNER(0).check_cycle;
  run_cycles(CLOSURE_DROP_CYCLES);
  pt_drop_lock[0][0] = 1'b0;
  `PARTNER(0).silence_limit = CLOSURE_DOUBLE_SILENCE;
  check(`PARTNER(0).restarts == restarts_before + 1 && `PARTNER(0).epoch_tx[0] == middle_epoch,
        $sformatf("the partner's path 0 did not go down on its lock loss: %0d restarts, epoch %0d",
                  `PARTNER(0).restarts - restarts_before, `PARTNER(0).epoch_tx[0]));
  $display("tb_top_link: cycle %0d the partner's path 0 loses its lock and restarts with epoch %0d",
           first_down_at, middle_epoch);

  // Second DOWN before the partner has lock again, as an enable cleared
  // and set
  partner_locked = 1'b0;
  while (cycle - first_down_at < longint'(CLOSURE_DOUBLE_MIDDLE)) begin
    @(posedge clk);
    if (`PARTNER(0).rx_lock[0]) partner_locked = 1'b1;
  end
  `PARTNER(0).force_down(0);
  second_down_at = cycle;
  check(!partner_locked && `PARTNER(0).request_last[0][middle_epoch] >= middle_check_cycle, $sformatf(
        "middle exchange: partner lock %0d, last request of epoch %0d at partner cycle %0d, exchange from %0d",
        partner_locked, middle_epoch, `PARTNER(0).request_last[0][middle_epoch], middle_check_cycle));
  check(`PARTNER(0).restarts == restarts_before + 2 && `PARTNER(0).epoch_tx[0] == accepted_epoch,
        $sformatf("the partner's path 0 did not restart again: %0d restarts, epoch %0d",
                  `PARTNER(0).restarts - restarts_before, `PARTNER(0).epoch_tx[0]));
  $display("tb_top_link: cycle %0d the partner's path 0 goes down again without lock and restarts with epoch %0d",
           second_down_at, accepted_epoch);

  // The block hears the partner's third exchange
  while (cycle - first_down_at < longint'(CLOSURE_DOUBLE_QUIET)) @(posedge clk);
  closure_state(0, state, status);
  check(state == CLOSURE_STATE_WAKING && status[3], $sformatf(
        "path 0 status 0x%08h after %0d cycles without a flit, expected WAKING with lock",
        status, cycle - first_down_at));
  heard_before = closure_double_heard[accepted_epoch];
  closure_mute(0, 1'b1, 1'b0);
  unmute_at = cycle;
  $display("tb_top_link: cycle %0d the block hears the partner again, %0d cycles after its first DOWN",
           unmute_at, unmute_at - first_down_at);

  // The partner locks and takes the block's old answer
  from = cycle;
  while (!`PARTNER(0).restart_seen_ack[0] && cycle - from < longint'(CLOSURE_DOUBLE_LOCK_LIMIT))
    @(posedge clk);
  partner_answer_at = cycle;
  check(`PARTNER(0).restart_seen_ack[0] && !`PARTNER(0).rx_accepted[0], $sformatf(
        "the partner's path 0 should take the block's old answer and have no request: answer %0d, accepted %0d, %0d cycles after the unmute",
        `PARTNER(0).restart_seen_ack[0], `PARTNER(0).rx_accepted[0], partner_answer_at - unmute_at));
  check(closure_double_heard[accepted_epoch] > heard_before &&
            closure_double_heard[middle_epoch] == middle_heard_before && !closure_double_asked,
        $sformatf(
        "the block took %0d requests of epoch %0d before the partner's answer and %0d of the middle epoch, and asked again %0d",
        closure_double_heard[accepted_epoch] - heard_before, accepted_epoch,
        closure_double_heard[middle_epoch] - middle_heard_before, closure_double_asked));
  $display("tb_top_link: cycle %0d the partner locked and took the old RESTART_ACK; the block took %0d requests of epoch %0d and did not ask again",
           partner_answer_at, closure_double_heard[accepted_epoch] - heard_before, accepted_epoch);

  // The block finishes and the partner waits for a request
  from = cycle;
  up = 1'b0;
  while (!up && cycle - from < longint'(CLOSURE_DOUBLE_FINISH_LIMIT)) begin
    closure_state(0, state, status);
    up = state == STATE_ACTIVE || state == STATE_DEGRADED;
  end
  up_at = cycle;
  restarts_before = `PARTNER(0).restarts;
  read_counter(0, CNT_TIMEOUT, timeouts_before);
  old_epoch_before = `PARTNER(0).old_epoch_flits;
  stalled = closure_double_stalled();
  check(up && stalled, $sformatf(
        "stall not entered: path 0 status 0x%08h, partner mode %0d, answer %0d, accepted %0d",
        status, `PARTNER(0).mode[0], `PARTNER(0).restart_seen_ack[0], `PARTNER(0).rx_accepted[0]));
  if (!up || !stalled) return;
  $display("tb_top_link: cycle %0d the block's path 0 is up and the partner's still restarting",
           up_at);

  // Ended by DOWN_TIMEOUTS at the block
  while (phy_pwr_req[0] && cycle - up_at < longint'(2 * CLOSURE_DOUBLE_STALL_MAX)) begin
    @(posedge clk);
    if (!closure_double_stalled()) stalled = 1'b0;
  end
  down = !phy_pwr_req[0];
  down_at = cycle;
  closure_double_watch = 1'b0;
  read_counter(0, CNT_TIMEOUT, timeouts);
  read_counter(0, CNT_DOWN, downs);
  $display("tb_top_link: cycle %0d path 0 goes DOWN after a stall of %0d cycles, %0d replay timeouts",
           down_at, down_at - up_at, timeouts - timeouts_before);
  check(down && down_at - up_at >= longint'(CLOSURE_DOUBLE_STALL_MIN) &&
            down_at - up_at <= longint'(CLOSURE_DOUBLE_STALL_MAX), $sformatf(
        "stall from cycle %0d: %s after %0d cycles, expected DOWN after %0d to %0d", up_at,
        down ? "DOWN" : "still up", down_at - up_at, CLOSURE_DOUBLE_STALL_MIN,
        CLOSURE_DOUBLE_STALL_MAX));
  check(timeouts - timeouts_before == CLOSURE_DOUBLE_DOWN_TIMEOUTS && downs - downs_before == 2,
        $sformatf(
        "path 0 counted %0d replay timeouts in the stall and %0d DOWN entries in the test, expected %0d and 2",
        timeouts - timeouts_before, downs - downs_before, CLOSURE_DOUBLE_DOWN_TIMEOUTS));
  check(stalled && !closure_double_asked, $sformatf(
        "the stall did not hold until the DOWN: partner still waiting %0d, block asked again %0d",
        stalled, closure_double_asked));
  check(`PARTNER(0).old_epoch_flits > old_epoch_before,
        "the partner got no data flit on path 0 during the stall");

  // A new exchange at both ends, then traffic on the path
  wait_until_up("path back after the stall", up);
  if (!up) return;
  back_at = cycle;
  $display("tb_top_link: cycle %0d path 0 up at both ends, %0d cycles after the DOWN", back_at,
           back_at - down_at);
  check(back_at - down_at <= longint'(CLOSURE_STALE_UP), $sformatf(
        "the bundle took %0d cycles to come up after the DOWN, expected at most %0d",
        back_at - down_at, CLOSURE_STALE_UP));
  check(`PARTNER(0).restarts - restarts_before == 1, $sformatf(
        "the partner's path 0 restarted %0d times after the stall began, expected once",
        `PARTNER(0).restarts - restarts_before));
  check(u_dut.tx_epoch[0] == `PARTNER(0).rx_epoch[0] && u_dut.rx_epoch[0] == `PARTNER(0).epoch_tx[0],
        $sformatf(
        "epochs differ on path 0: block transmit %0d and partner receive %0d, partner transmit %0d and block receive %0d",
        u_dut.tx_epoch[0], `PARTNER(0).rx_epoch[0], `PARTNER(0).epoch_tx[0], u_dut.rx_epoch[0]));
  old_epoch_before = `PARTNER(0).old_epoch_flits;
  read_counter(0, CNT_FLIT_TX, flits_tx_before);
  read_counter(0, CNT_FLIT_RX, flits_rx_before);
  run_cycles(CLOSURE_DOUBLE_TRAFFIC);
  read_counter(0, CNT_FLIT_TX, flits_tx);
  read_counter(0, CNT_FLIT_RX, flits_rx);
  read_counter(0, CNT_DOWN, downs);
  $display("tb_top_link: path 0 sent %0d and stored %0d data flits in %0d cycles after it came back",
           flits_tx - flits_tx_before, flits_rx - flits_rx_before, CLOSURE_DOUBLE_TRAFFIC);
  check(flits_tx > flits_tx_before && flits_rx > flits_rx_before, $sformatf(
        "path 0 carried no traffic after it came back: %0d flits sent, %0d stored",
        flits_tx - flits_tx_before, flits_rx - flits_rx_before));
  check(downs - downs_before == 2, $sformatf("path 0 went DOWN %0d times in the test, expected 2",
                                             downs - downs_before));
  check(`PARTNER(0).old_epoch_flits == old_epoch_before, $sformatf(
        "the partner took %0d flits on path 0 as old epoch after the path came up",
        `PARTNER(0).old_epoch_flits - old_epoch_before));
  check_path_usable(0, "after the stall");
  drain("double partner restart", drained);

  reg_read(reg_bundle_cnt(0, BCNT_OVER_CREDIT), over_credit);
  check(over_credit == 0 && `PARTNER(0).credit_breaches == 0 && `PARTNER(0).record_errors == 0,
        $sformatf(
        "%0d flits beyond credit, %0d breaches of the partner's credit bound, %0d records against the rule for missing records",
        over_credit, `PARTNER(0).credit_breaches, `PARTNER(0).record_errors));
  $display("top_link: double partner restart: answer %0d, partner DOWN %0d and %0d, heard again %0d, partner answer %0d, stall %0d to %0d (%0d cycles, bound %0d to %0d), up again %0d",
           answer_at, first_down_at, second_down_at, unmute_at, partner_answer_at, up_at, down_at,
           down_at - up_at, CLOSURE_DOUBLE_STALL_MIN, CLOSURE_DOUBLE_STALL_MAX, back_at);
endtask

`endif  // TRO_GATE_LEVEL

// Full load on four-path bundles

localparam int CLOSURE_LOAD_PATHS = 4;
localparam int CLOSURE_LOAD_BUNDLES = 2;
localparam int CLOSURE_BURST_FLITS = 15;

// A partner holds at most 16 unused credits plus the flits the bundle and
// VC stored in the previous 128-cycle epoch, plus one grant that the count
// takes late. An epoch stores at most 16 blocks of each of four paths and
// two more that link receive held from before it, and one result every 32
// cycles from each soft decoder with one of each waiting.
localparam int CLOSURE_SHARE_BASE = 16;
localparam int CLOSURE_EPOCH = 128;
localparam int CLOSURE_SOFT_BLOCK_MIN = 32;
localparam int CLOSURE_FRAMES_WAITING = 2;
localparam int CLOSURE_UNUSED_LIMIT = CLOSURE_SHARE_BASE + 1 +
    CLOSURE_LOAD_PATHS * (CLOSURE_EPOCH / CLOSURE_BLOCK_CYCLES + CLOSURE_FRAMES_WAITING) +
    `TRO_SOFT_DECODERS * (CLOSURE_EPOCH / CLOSURE_SOFT_BLOCK_MIN + 1);

// Longest wait of a stream. Its next flit can be lost on the line into the
// block and again on the line out, and each time go out again only when the
// replay timer expires, after the longest flight of a flit. Then come the
// fast path and the flits of its source and VC that queued behind it, at
// most a reorder window, all through one output whose four paths take a
// block every 10.3 cycles each. Responses get at least every second grant
// of the output, round robin over the two sources. Requests get at least one
// grant in sixteen, one in eight while requests wait, shared by the sources.
localparam int CLOSURE_REPLAY_TIMEOUT = 1200;
localparam int CLOSURE_FLIGHT_MAX = 240;
localparam int CLOSURE_BLOCK_TENTHS = 103;
localparam int CLOSURE_HOLD = 2 * (CLOSURE_REPLAY_TIMEOUT + CLOSURE_FLIGHT_MAX) + LATENCY_LIMIT;
localparam int CLOSURE_RESPONSE_SHARE = 2;
localparam int CLOSURE_REQUEST_SHARE = 16;
localparam int CLOSURE_WAIT_RESPONSE = CLOSURE_HOLD + (`TRO_BSN_WINDOW * CLOSURE_RESPONSE_SHARE *
    CLOSURE_BLOCK_TENTHS + 10 * CLOSURE_LOAD_PATHS - 1) / (10 * CLOSURE_LOAD_PATHS);
localparam int CLOSURE_WAIT_REQUEST = CLOSURE_HOLD + (`TRO_BSN_WINDOW * CLOSURE_REQUEST_SHARE *
    CLOSURE_BLOCK_TENTHS + 10 * CLOSURE_LOAD_PATHS - 1) / (10 * CLOSURE_LOAD_PATHS);

function automatic int closure_wait_limit(input int vc);
  return vc == int'(`TRO_VC_RESPONSE) ? CLOSURE_WAIT_RESPONSE : CLOSURE_WAIT_REQUEST;
endfunction

function automatic int closure_stall_credit(input int b);
  case (b)
    0: return `PARTNER(0).stall_credit;
    1: return `PARTNER(1).stall_credit;
    2: return `PARTNER(2).stall_credit;
    default: return `PARTNER(3).stall_credit;
  endcase
endfunction

function automatic int closure_new_flits(input int b);
  case (b)
    0: return `PARTNER(0).flits_sent[0] + `PARTNER(0).flits_sent[1];
    1: return `PARTNER(1).flits_sent[0] + `PARTNER(1).flits_sent[1];
    2: return `PARTNER(2).flits_sent[0] + `PARTNER(2).flits_sent[1];
    default: return `PARTNER(3).flits_sent[0] + `PARTNER(3).flits_sent[1];
  endcase
endfunction

function automatic longint closure_up_beats(input int p);
  case (p)
    0: return g_path[0].u_up.beats;
    1: return g_path[1].u_up.beats;
    2: return g_path[2].u_up.beats;
    3: return g_path[3].u_up.beats;
    4: return g_path[4].u_up.beats;
    5: return g_path[5].u_up.beats;
    6: return g_path[6].u_up.beats;
    default: return g_path[7].u_up.beats;
  endcase
endfunction

function automatic real closure_capacity(input longint beats);
  return real'(beats) * `TRO_AM_DATA_BEATS / (`TRO_AM_DATA_BEATS + 1) / `TRO_BLOCK_BEATS;
endfunction

task automatic closure_burst_size(input int size);
  g_bundle[0].u_source.size_limit = size;
  g_bundle[1].u_source.size_limit = size;
  g_bundle[2].u_source.size_limit = size;
  g_bundle[3].u_source.size_limit = size;
endtask

// Progress and credits since the last clear
task automatic closure_load_checks(input string phase);
  int stream;
  u_scoreboard.note_open_waits();
  for (int vc = 0; vc < VCS; vc++) begin
    stream = u_scoreboard.longest_wait_stream[vc];
    $display("tb_top_link: %s: longest wait of a VC %0d stream %0d cycles (source %0d dest %0d), limit %0d",
             phase, vc, u_scoreboard.longest_wait[vc], stream < 0 ? -1 : stream / (VCS * NODES),
             stream < 0 ? -1 : stream % NODES, closure_wait_limit(vc));
    check(u_scoreboard.longest_wait[vc] <= longint'(closure_wait_limit(vc)), $sformatf(
          "%s: a VC %0d stream waited %0d cycles, more than %0d", phase, vc,
          u_scoreboard.longest_wait[vc], closure_wait_limit(vc)));
  end
  for (int b = 0; b < CLOSURE_LOAD_BUNDLES; b++)
  for (int vc = 0; vc < VCS; vc++) begin
    $display("tb_top_link: %s: partner %0d held at most %0d unused VC %0d credits, limit %0d",
             phase, b, credit_unused_max[b][vc], vc, CLOSURE_UNUSED_LIMIT);
    check(credit_unused_max[b][vc] <= CLOSURE_UNUSED_LIMIT, $sformatf(
          "%s: partner %0d held %0d unused VC %0d credits, more than %0d", phase, b,
          credit_unused_max[b][vc], vc, CLOSURE_UNUSED_LIMIT));
  end
  $display("tb_top_link: %s: at most %0d unused credits over all partners", phase,
           credit_unused_total_max);
endtask

// Flits waiting in the switch for each output, for diagnosis
task automatic closure_print_backlog(input string phase, input string when);
  logic [31:0] backlog[VCS];
  for (int b = 0; b < CLOSURE_LOAD_BUNDLES; b++) begin
    for (int vc = 0; vc < VCS; vc++) reg_read(closure_backlog_reg(b, vc), backlog[vc]);
    $display("tb_top_link: %s: window %s: %0d requests and %0d responses wait in the switch for bundle %0d",
             phase, when, backlog[0], backlog[1], b);
  end
endtask

// One traffic pattern: warm-up, then the measured window
task automatic closure_load_phase(input string phase, input int size, input int window);
  longint delivered_start[BUNDLES];
  longint beats_start[PATHS];
  longint up_beats_start[PATHS];
  int stalls_start[BUNDLES];
  int new_start[BUNDLES];
  longint beats;
  longint up_beats;
  longint delivered;
  real capacity;
  real up_capacity;
  real total_capacity;
  longint total_delivered;
  u_scoreboard.clear_waits();
  clear_credit_maxima();
  closure_burst_size(size);
  set_traffic(1'b1, 0, 500);
  run_cycles(THROUGHPUT_WARMUP);
  closure_print_backlog(phase, "start");

  for (int b = 0; b < BUNDLES; b++) begin
    delivered_start[b] = delivered_at[b];
    stalls_start[b] = closure_stall_credit(b);
    new_start[b] = closure_new_flits(b);
  end
  for (int p = 0; p < PATHS; p++) begin
    beats_start[p] = g_path_beats(p);
    up_beats_start[p] = closure_up_beats(p);
  end
  run_cycles(window);

  // Capacity is what the lines out of the block took, one flit per 8 data
  // beats. The lines into the block show how much the credits let in.
  total_capacity = 0.0;
  total_delivered = 0;
  for (int b = 0; b < CLOSURE_LOAD_BUNDLES; b++) begin
    beats = 0;
    up_beats = 0;
    for (int p = 0; p < PATHS; p++)
    if (path_used[p] && path_bundle[p] == b) begin
      beats += g_path_beats(p) - beats_start[p];
      up_beats += closure_up_beats(p) - up_beats_start[p];
    end
    capacity = closure_capacity(beats);
    up_capacity = closure_capacity(up_beats);
    delivered = delivered_at[b] - delivered_start[b];
    total_capacity += capacity;
    total_delivered += delivered;
    $display("top_link: %s: bundle %0d delivered %0.2f%% of its payload capacity over %0d cycles (%0d flits, capacity %0.0f, raw BER %0.0e)",
             phase, b, capacity == 0.0 ? 0.0 : 100.0 * delivered / capacity, window, delivered,
             capacity, BER_LOW);
    $display("tb_top_link: %s: partner %0d sent new flits in %0.2f%% of the capacity into the block (%0d flits, capacity %0.0f), and had flits queued and no credit in %0d block times",
             phase, b, up_capacity == 0.0 ? 0.0 :
             100.0 * (closure_new_flits(b) - new_start[b]) / up_capacity,
             closure_new_flits(b) - new_start[b], up_capacity,
             closure_stall_credit(b) - stalls_start[b]);
  end
  closure_print_backlog(phase, "end");
  $display("top_link: %s: both bundles delivered %0.2f%% of their payload capacity (%0d flits, capacity %0.0f)",
           phase, total_capacity == 0.0 ? 0.0 : 100.0 * total_delivered / total_capacity,
           total_delivered, total_capacity);
  check(total_delivered > 0, $sformatf("%s: nothing delivered in the window", phase));
endtask

// Two bundles of four paths at line rate, both VCs at full offered load and
// destinations spread over both outputs: one flit a transaction, then runs of
// up to 15 flits to one destination on one VC
task automatic closure_bundle_full_load();
  bit up;
  bit drained;
  int window;
  logic [31:0] over_credit;
  logic [31:0] raw;
  clear_layout();
  for (int p = 0; p < CLOSURE_LOAD_BUNDLES * CLOSURE_LOAD_PATHS; p++)
    add_path(p, p / CLOSURE_LOAD_PATHS, p % CLOSURE_LOAD_PATHS);
  route_over_bundles();
  set_all_lines(BER_LOW, 1000, LINE_RATE_PERMILLE);
  set_all_skews(8);
  if (!$value$plusargs("throughput_cycles=%d", window)) window = THROUGHPUT_CYCLES;
  watchdog_limit = 2 * longint'(window + THROUGHPUT_WARMUP) + 40000;
  start("bring-up", up);
  if (!up) return;

  closure_load_phase("uniform", 1, window);
  closure_load_checks("uniform");
  closure_load_phase("bursty", CLOSURE_BURST_FLITS, window);
  drain("full load", drained);
  closure_load_checks("bursty and drain");

  for (int b = 0; b < CLOSURE_LOAD_BUNDLES; b++) begin
    reg_read(reg_bundle_cnt(b, BCNT_OVER_CREDIT), over_credit);
    check(over_credit == 0, $sformatf("bundle %0d counted %0d flits beyond credit", b, over_credit));
    for (int vc = 0; vc < VCS; vc++)
      $display("tb_top_link: partner %0d holds %0d unused VC %0d credits after the drain", b,
               credit_unused[b][vc], vc);
  end
  reg_read(REG_IRQ_RAW, raw);
  check(!raw[IRQ_OVER_CREDIT], $sformatf("over-credit interrupt raised, events 0x%02h", raw));
endtask

// Credit bound, records of parked paths, repeated losses on one path, escalation
// ends and idle credits

// Seeds of this group
localparam int SEED_RELEASE = 110;
localparam int SEED_RELEASE_END = 121;

// Every seed: the partners check their unused credits against the bound of
// the interface specification and every control flit of the block against
// the rule for missing records. They learn each path's state at the block
// from its power request, which is low exactly while the path is DOWN or
// STANDBY.
for (genvar b = 0; b < BUNDLES; b++) begin : g_release_checks
  initial begin
    int reserve;
    g_bundle[b].u_partner.check_credits = 1'b1;
    g_bundle[b].u_partner.check_records = 1'b1;
    if ($value$plusargs("reserve=%d", reserve)) g_bundle[b].u_partner.credit_reserve = reserve;
  end

  always @(negedge clk) begin
    for (int i = 0; i < POSITIONS; i++) g_bundle[b].u_partner.far_power[i] = 1'b0;
    for (int p = 0; p < PATHS; p++)
      if (wire_bundle[p] == b) g_bundle[b].u_partner.far_power[wire_index[p]] = phy_pwr_req[p];
  end
end

function automatic string release_test_name(input int index);
  case (index)
    0: return "release_load_move";
    1: return "release_park_records";
    2: return "release_repeated_losses";
    3: return "release_escalation_ends";
    4: return "release_idle_credits";
    5: return "release_flush_psn";
    6: return "release_soft_other_bundle";
    7: return "release_escalation_burst";
    8: return "release_timeout_flush";
    9: return "release_escalation_load";
    10: return "release_answer_early_data";
    default: return $sformatf("release_%0d", index);
  endcase
endfunction

task automatic release_test(input int index);
  case (index)
    0: release_load_move();
    1: release_park_records();
    2: release_repeated_losses();
    3: release_escalation_ends();
    4: release_idle_credits();
    5: release_flush_psn();
    6: release_soft_other_bundle();
    7: release_escalation_burst();
`ifndef TRO_GATE_LEVEL
    8: release_timeout_flush();
    9: release_escalation_load();
    10: release_answer_early_data();
`endif
    default: check(1'b0, $sformatf("no release test %0d", index));
  endcase
endtask

// Partner figures by bundle

function automatic int release_credit_bound(input int b);
  case (b)
    0: return `PARTNER(0).credit_bound();
    1: return `PARTNER(1).credit_bound();
    2: return `PARTNER(2).credit_bound();
    default: return `PARTNER(3).credit_bound();
  endcase
endfunction

function automatic int release_credit_peak(input int b, input int vc);
  case (b)
    0: return `PARTNER(0).credit_unused_peak[vc];
    1: return `PARTNER(1).credit_unused_peak[vc];
    2: return `PARTNER(2).credit_unused_peak[vc];
    default: return `PARTNER(3).credit_unused_peak[vc];
  endcase
endfunction

task automatic release_clear_peaks();
  for (int vc = 0; vc < VCS; vc++) begin
    `PARTNER(0).credit_unused_peak[vc] = 0;
    `PARTNER(1).credit_unused_peak[vc] = 0;
    `PARTNER(2).credit_unused_peak[vc] = 0;
    `PARTNER(3).credit_unused_peak[vc] = 0;
  end
endtask

task automatic release_source(input int b, input bit enable, input logic [NODES-1:0] mask);
  case (b)
    0: begin
      g_bundle[0].u_source.enable = enable;
      g_bundle[0].u_source.dest_mask = mask;
    end
    1: begin
      g_bundle[1].u_source.enable = enable;
      g_bundle[1].u_source.dest_mask = mask;
    end
    2: begin
      g_bundle[2].u_source.enable = enable;
      g_bundle[2].u_source.dest_mask = mask;
    end
    default: begin
      g_bundle[3].u_source.enable = enable;
      g_bundle[3].u_source.dest_mask = mask;
    end
  endcase
endtask

// Load moving between bundles

localparam int RELEASE_MOVE_PATHS = 4;
localparam int RELEASE_MOVE_BUNDLES = 2;
localparam int RELEASE_MOVE_WINDOW = 4000;
localparam int RELEASE_MOVE_HOLD = 2000;

// One bundle busy in both directions, with flits to its own destinations on
// both VCs, while the other only sends control flits. The window opens at
// the move, so it includes the newly busy bundle's credits catching up.
task automatic release_move_phase(input int busy, input string phase);
  int idle;
  longint delivered_start;
  longint beats_start[PATHS];
  longint beats;
  longint delivered;
  real capacity;
  idle = 1 - busy;
  release_clear_peaks();
  release_source(idle, 1'b0, '0);
  release_source(busy, 1'b1, dests_of(busy));
  delivered_start = delivered_at[busy];
  for (int p = 0; p < PATHS; p++) beats_start[p] = g_path_beats(p);
  run_cycles(RELEASE_MOVE_WINDOW);

  beats = 0;
  for (int p = 0; p < PATHS; p++)
    if (path_used[p] && path_bundle[p] == busy) beats += g_path_beats(p) - beats_start[p];
  capacity = closure_capacity(beats);
  delivered = delivered_at[busy] - delivered_start;
  $display("top_link: %s: bundle %0d, newly busy, delivered %0.2f%% of its payload capacity over the %0d cycles after the move (%0d flits, capacity %0.0f)",
           phase, busy, capacity == 0.0 ? 0.0 : 100.0 * delivered / capacity, RELEASE_MOVE_WINDOW,
           delivered, capacity);
  check(delivered > 0, $sformatf("%s: bundle %0d delivered nothing after the move", phase, busy));
  run_cycles(RELEASE_MOVE_HOLD);

  for (int b = 0; b < RELEASE_MOVE_BUNDLES; b++)
  for (int vc = 0; vc < VCS; vc++)
    $display("tb_top_link: %s: partner %0d (%s) held at most %0d unused VC %0d credits, bound %0d; now %0d",
             phase, b, b == busy ? "busy" : "idle", release_credit_peak(b, vc), vc,
             release_credit_bound(b), credit_unused[b][vc]);
endtask

task automatic release_load_move();
  bit up;
  bit drained;
  logic [31:0] over_credit;
  logic [31:0] raw;
  clear_layout();
  for (int p = 0; p < RELEASE_MOVE_BUNDLES * RELEASE_MOVE_PATHS; p++)
    add_path(p, p / RELEASE_MOVE_PATHS, p % RELEASE_MOVE_PATHS);
  route_over_bundles();
  set_all_lines(BER_LOW, 1000, LINE_RATE_PERMILLE);
  set_all_skews(8);
  watchdog_limit = 80000;
  start("bring-up", up);
  if (!up) return;
  // Parking is off at both ends, so the idle bundle keeps its four paths
  power_settings(0, 4);
  set_traffic(1'b0, 0, 500);
  closure_burst_size(1);

  release_move_phase(0, "bundle 0 busy");
  release_move_phase(1, "moved to bundle 1");
  release_move_phase(0, "moved back to bundle 0");
  drain("load move", drained);

  for (int b = 0; b < RELEASE_MOVE_BUNDLES; b++) begin
    check(release_credit_bound(b) == 99, $sformatf(
          "partner %0d takes a credit bound of %0d for a four-path bundle, not 99", b,
          release_credit_bound(b)));
    reg_read(reg_bundle_cnt(b, BCNT_OVER_CREDIT), over_credit);
    check(over_credit == 0, $sformatf("bundle %0d counted %0d flits beyond credit", b, over_credit));
    for (int vc = 0; vc < VCS; vc++)
      $display("tb_top_link: partner %0d holds %0d unused VC %0d credits after the drain, bound %0d",
               b, credit_unused[b][vc], vc, release_credit_bound(b));
  end
  reg_read(REG_IRQ_RAW, raw);
  check(!raw[IRQ_OVER_CREDIT], $sformatf("over-credit interrupt raised, events 0x%02h", raw));
endtask

// A parked path's record

localparam int RELEASE_PARK_LIMIT = 20000;
localparam int RELEASE_PARKED_HOLD = 3000;
localparam int RELEASE_WAKE_LIMIT = 12000;

function automatic int release_partner_mode(input int index);
  return `PARTNER(0).mode[index];
endfunction

// Four paths of bundle 0 at a quarter load until one parks at both ends,
// held parked, then full load until it is up again
task automatic release_park_records();
  bit up;
  bit drained;
  longint started;
  longint parked_at;
  longint up_at;
  int parked;
  int down_checks;
  int waking_absent;
  int state;
  logic [31:0] status;
  clear_layout();
  for (int p = 0; p < 4; p++) add_path(p, 0, p);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  power_line_rate();
  set_all_skews(4);
  watchdog_limit = 80000;
  power_clear_watch();
  start("bring-up", up);
  if (!up) return;

  set_traffic(1'b1, POWER_QUARTER_GAP, 500);
  started = cycle;
  parked = NONE;
  while (cycle - started < longint'(RELEASE_PARK_LIMIT) && parked == NONE) begin
    power_run(256);
    for (int p = 0; p < 4; p++)
      if (parked == NONE && power_state[p] == POWER_STATE_STANDBY &&
          release_partner_mode(p) == POWER_PARTNER_STANDBY)
        parked = p;
  end
  check(parked != NONE, $sformatf("no path parked at both ends within %0d cycles",
                                  RELEASE_PARK_LIMIT));
  if (parked == NONE) return;
  parked_at = cycle;
  down_checks = `PARTNER(0).record_down_checks[parked];
  $display("tb_top_link: path %0d parked at both ends by cycle %0d", parked, cycle);
  power_run(RELEASE_PARKED_HOLD);
  check(power_state[parked] == POWER_STATE_STANDBY, $sformatf(
        "path %0d left STANDBY within %0d cycles at low load", parked, RELEASE_PARKED_HOLD));
  down_checks = `PARTNER(0).record_down_checks[parked] - down_checks;
  $display("tb_top_link: %0d control flits checked for position %0d's record while it was parked",
           down_checks, parked);
  check(down_checks >= 10, $sformatf(
        "only %0d control flits checked for the parked position %0d", down_checks, parked));

  // Full load wakes it, and its record comes back with the new epoch
  set_traffic(1'b1, 0, 500);
  started = cycle;
  while (cycle - started < longint'(RELEASE_WAKE_LIMIT) && !power_usable(parked)) power_run(128);
  check(power_usable(parked), $sformatf("path %0d not usable %0d cycles after the load rose",
                                        parked, RELEASE_WAKE_LIMIT));
  run_cycles(500);
  up_at = `PARTNER(0).far_up_at[parked];
  waking_absent = `PARTNER(0).record_waking_absent[parked];
  $display("tb_top_link: path %0d powered up again at partner cycle %0d; %0d control flits then carried no record for it before the first with one, at partner cycle %0d with epoch %0d; partner epoch now %0d",
           parked, up_at, waking_absent, `PARTNER(0).far_record_at[parked],
           `PARTNER(0).far_record_epoch[parked], `PARTNER(0).epoch_tx[parked]);
  check(`PARTNER(0).far_record_back[parked] &&
            `PARTNER(0).far_record_epoch[parked] == `PARTNER(0).epoch_tx[parked], $sformatf(
        "path %0d's record after the wake: present %0d, epoch %0d, partner's new epoch %0d", parked,
        `PARTNER(0).far_record_back[parked], `PARTNER(0).far_record_epoch[parked],
        `PARTNER(0).epoch_tx[parked]));
  check(waking_absent >= 1, $sformatf(
        "no control flit checked for position %0d between its power-up and its accept", parked));
  run_cycles(1000);
  drain("park records", drained);
  check(`PARTNER(0).record_errors == 0, $sformatf("%0d records broke the rule for missing records",
                                                  `PARTNER(0).record_errors));
endtask

// Repeated losses on one path

localparam int RELEASE_LOSS_PATH = 1;
localparam int RELEASE_LOSS_ROUNDS = 3;
localparam int RELEASE_BURST = 6;
localparam int RELEASE_BLACKOUT = 1600;
localparam int RELEASE_SETTLE = 3000;
localparam int RELEASE_PARTNER_SILENCE = 4000;

// Replay wait from the flit's loss at the partner until a copy of it is
// stored there, from the interface specification: flights of at most 240
// cycles (Timing rules), a replay timer of 1,200 cycles, 32 data entries a
// path, and a block at the line rate every 10.3 cycles, taken as 11. A round
// trip carries the path's next PSN_LOW out and the partner's NAK back, whose
// record rides on one of the next four blocks of a partner path. A replay
// reads six beats of the lossy path's RAM, one read at a time, in the two or
// more cycles of every eight that copies leave free, then waits for a block
// boundary and a marker on its own path and flies.
localparam int RELEASE_FLIGHT = 240;
localparam int RELEASE_TIMER = 1200;
localparam int RELEASE_BLOCK = 11;
localparam int RELEASE_ROUND_TRIP = 2 * RELEASE_FLIGHT + 5 * RELEASE_BLOCK;
localparam int RELEASE_READ = 3 * `TRO_BLOCK_BEATS + 2;
localparam int RELEASE_SEND = 2 * RELEASE_BLOCK + RELEASE_FLIGHT;

// A lost flit of a burst is NAKed after the older ones, one round trip each
localparam int RELEASE_BURST_WAIT = RELEASE_BURST * (RELEASE_ROUND_TRIP + RELEASE_READ) +
    RELEASE_SEND;

// A flit lost in a blackout is marked when the timer expires, or for one
// sent after that expiry through the NAKs that follow the blackout, one
// round trip for each open entry ahead of it, and then every other marked
// entry of the path may be offered first
localparam int RELEASE_BLACKOUT_WAIT = RELEASE_BLACKOUT + RELEASE_TIMER + RELEASE_ROUND_TRIP +
    `TRO_REPLAY_ENTRIES * (RELEASE_ROUND_TRIP + RELEASE_READ) + RELEASE_SEND;

task automatic release_repeated_losses();
  bit up;
  bit drained;
  int replays[PATHS];
  int timeouts;
  int downs;
  longint worst[2];
  int count[2];
  int over[2];
  int limit;
  int kind;
  clear_layout();
  for (int p = 0; p < 4; p++) add_path(p, 0, p);
  add_path(4, 1, 0);
  add_path(5, 1, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, LINE_RATE_PERMILLE);
  set_all_skews(4);
  watchdog_limit = 90000;
  start("bring-up", up);
  if (!up) return;

  // The blackouts are far longer than the partner's receive silence limit
  `PARTNER(0).silence_limit = RELEASE_PARTNER_SILENCE;
  set_traffic(1'b1, 0, 500);
  run_cycles(1500);

  for (int round = 0; round < RELEASE_LOSS_ROUNDS; round++) begin
    // A burst of the block's data flits lost on the way in, and of the
    // partner's on the way out, on the same path
    repeat (RELEASE_BURST)
      `PARTNER(0).request_rx_loss(RX_LOSS_DATA, RELEASE_LOSS_PATH, ANY, ANY, ANY);
    for (int i = 0; i < RELEASE_BURST; i++)
      `PARTNER(0).request_loss(LOSS_DATA, RELEASE_LOSS_PATH, ANY, ANY, ANY,
                               i % 2 == 0 ? DAMAGE_LINE : DAMAGE_CRC);
    wait_losses_applied(4000, $sformatf("burst %0d", round));
    run_cycles(RELEASE_SETTLE);

    // Every block of the path lost at the partner, control flits too
    $display("tb_top_link: cycle %0d: blackout %0d of path %0d at the partner starts", cycle, round,
             RELEASE_LOSS_PATH);
    `PARTNER(0).rx_blackout[RELEASE_LOSS_PATH] = 1'b1;
    run_cycles(RELEASE_BLACKOUT);
    `PARTNER(0).rx_blackout[RELEASE_LOSS_PATH] = 1'b0;
    run_cycles(RELEASE_SETTLE);
  end
  drain("repeated losses", drained);

  // Every lost flit stored once, within its bound
  for (kind = 0; kind < 2; kind++) begin
    worst[kind] = 0;
    count[kind] = 0;
    over[kind]  = 0;
  end
  foreach (`PARTNER(0).replay_waits[i]) begin
    kind = int'(`PARTNER(0).replay_waits[i].blackout);
    limit = kind == 1 ? RELEASE_BLACKOUT_WAIT : RELEASE_BURST_WAIT;
    count[kind]++;
    if (`PARTNER(0).replay_waits[i].wait_cycles > worst[kind])
      worst[kind] = `PARTNER(0).replay_waits[i].wait_cycles;
    if (`PARTNER(0).replay_waits[i].wait_cycles > longint'(limit)) begin
      over[kind]++;
      if (over[kind] <= 5)
        $display("tb_top_link: VC %0d BSN %0d waited %0d cycles for its replay, bound %0d",
                 `PARTNER(0).replay_waits[i].vc, `PARTNER(0).replay_waits[i].bsn,
                 `PARTNER(0).replay_waits[i].wait_cycles, limit);
    end
  end
  $display("top_link: repeated losses on path %0d: %0d flits lost in bursts stored after at most %0d cycles (bound %0d), %0d lost in blackouts after at most %0d (bound %0d); %0d blocks lost in blackouts",
           RELEASE_LOSS_PATH, count[0], worst[0], RELEASE_BURST_WAIT, count[1], worst[1],
           RELEASE_BLACKOUT_WAIT, `PARTNER(0).blackout_dropped);
  check(`PARTNER(0).replay_watch.size() == 0, $sformatf(
        "%0d lost flits never stored at the partner", `PARTNER(0).replay_watch.size()));
  check(count[0] >= RELEASE_LOSS_ROUNDS * RELEASE_BURST, $sformatf(
        "%0d flits of the block lost in bursts, expected %0d", count[0],
        RELEASE_LOSS_ROUNDS * RELEASE_BURST));
  check(count[1] >= RELEASE_LOSS_ROUNDS, $sformatf("only %0d data flits lost in the blackouts",
                                                   count[1]));
  check(over[0] == 0 && over[1] == 0, $sformatf(
        "%0d burst and %0d blackout losses waited past their bounds", over[0], over[1]));

  // Replays went on the other paths, the timer ended each blackout, and the
  // path stayed up
  for (int p = 0; p < 4; p++) read_counter(p, CNT_REPLAY, replays[p]);
  read_counter(RELEASE_LOSS_PATH, CNT_TIMEOUT, timeouts);
  read_counter(RELEASE_LOSS_PATH, CNT_DOWN, downs);
  $display("tb_top_link: block replays %0d, %0d, %0d and %0d on paths 0 to 3; path %0d: %0d timeouts, %0d downs; partner replays %0d",
           replays[0], replays[1], replays[2], replays[3], RELEASE_LOSS_PATH, timeouts, downs,
           pt_replays[0]);
  check(replays[0] + replays[2] + replays[3] >= count[0] + count[1], $sformatf(
        "%0d replays on the other paths for %0d lost flits", replays[0] + replays[2] + replays[3],
        count[0] + count[1]));
  check(timeouts >= RELEASE_LOSS_ROUNDS, $sformatf(
        "%0d replay timeouts on path %0d over %0d blackouts", timeouts, RELEASE_LOSS_PATH,
        RELEASE_LOSS_ROUNDS));
  check(downs == 0, $sformatf("path %0d went DOWN %0d times", RELEASE_LOSS_PATH, downs));
  check(pt_replays[0] >= RELEASE_LOSS_ROUNDS * RELEASE_BURST, $sformatf(
        "the partner replayed %0d of its %0d lost flits", pt_replays[0],
        RELEASE_LOSS_ROUNDS * RELEASE_BURST));
endtask

`include "top_link_release_counts.svh"
`include "top_link_release_flush.svh"
`include "top_link_release_soft.svh"
// Tests 8 to 10 follow the block through monitors bound inside it, which a
// flat netlist does not have, so the gate-level run leaves them out
`ifndef TRO_GATE_LEVEL
`include "top_link_release_timeout.svh"
`include "top_link_release_load.svh"
`include "top_link_release_answer.svh"
`endif

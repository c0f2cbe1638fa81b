// Health and power tests: bad paths, parking, consolidation and wake

localparam real POWER_BAD_BER = 1e-3;
localparam real POWER_TILT_BER = 1e-3;
localparam int POWER_BAD_CYCLES = 20000;
localparam int POWER_BAD_STEP = 1000;
localparam int POWER_SHARE_LIMIT_PERMILLE = 100;
localparam int POWER_LOW_CYCLES = 20000;
localparam int POWER_WAKE_LIMIT = 12000;
localparam int POWER_PARK_LIMIT = 16000;
localparam int POWER_FOLLOW_LIMIT = 1024;
localparam int POWER_POLL = 64;
localparam int POWER_LOAD_WINDOW = 1024;
localparam int POWER_PARTNER_LAG = 600;

// Register map of the health and power settings
localparam logic [11:0] POWER_REG_LOAD = 12'h110;
localparam logic [11:0] POWER_REG_PARK_HOLD = 12'h114;
localparam logic [11:0] POWER_REG_HEALTH_DOWN = 12'h108;
localparam logic [31:0] POWER_HEALTH_DOWN_LOW = 32'h000403e8;
localparam logic [31:0] POWER_HEALTH_DOWN_DEFAULT = 32'h00044000;
localparam int POWER_CNT_TIMEOUT = 9;
localparam int POWER_STATE_DOWN = 0;
localparam int POWER_STATE_DRAINING = 4;
localparam int POWER_STATE_STANDBY = 5;
localparam int POWER_PARTNER_STANDBY = 3;

// Source gap for a quarter of four paths at line rate: about 2.1 flits a
// transaction and 19 cycles of mean gap give 100 flits a load window
localparam int POWER_QUARTER_GAP = 37;
localparam int POWER_LIGHT_GAP = 120;
localparam int POWER_QUICK_HOLD = 2;
localparam int POWER_LOAD_HIGH_MAX = 255;
localparam int POWER_LOAD_HIGH_DEFAULT = 80;
localparam real POWER_DEAD_BER = 0.2;
localparam int POWER_WAKE_REACTION = 200;

function automatic string power_test_name(input int index);
  case (index)
    0: return "power_bad_path_both";
    1: return "power_bad_path_rx";
    2: return "power_bad_path_tx";
    3: return "power_low_load";
    4: return "power_leader_choice";
    5: return "power_drain_replay";
    6: return "power_standby_alternate";
    7: return "power_last_path_lost";
    default: return $sformatf("power_%0d", index);
  endcase
endfunction

task automatic power_test(input int index);
  case (index)
    0: power_bad_path(1'b1, 1'b1);
    1: power_bad_path(1'b1, 1'b0);
    2: power_bad_path(1'b0, 1'b1);
    3: power_low_load();
    4: power_leader_choice();
    5: power_drain_replay();
    6: power_standby_alternate();
    7: power_last_path_lost();
    default: check(1'b0, $sformatf("no power test %0d", index));
  endcase
endtask

// Path states seen by polling PATH_STATUS, with the cycles of each park and wake

int power_state[PATHS];
int power_health[PATHS];
logic [31:0] power_status[PATHS];
bit power_ever[PATHS][8];
longint power_parked_at[PATHS][$];
longint power_woken_at[PATHS][$];

task automatic power_clear_watch();
  for (int p = 0; p < PATHS; p++) begin
    power_state[p] = POWER_STATE_DOWN;
    power_health[p] = 0;
    power_status[p] = '0;
    for (int s = 0; s < 8; s++) power_ever[p][s] = 1'b0;
    power_parked_at[p].delete();
    power_woken_at[p].delete();
  end
endtask

task automatic power_poll();
  logic [31:0] status;
  int state;
  for (int p = 0; p < PATHS; p++) begin
    if (!path_used[p]) continue;
    reg_read(reg_path_status(p), status);
    state = path_field(status, 0, 3);
    power_status[p] = status;
    power_health[p] = path_field(status, 16, 16);
    power_ever[p][state] = 1'b1;
    if (state == power_state[p]) continue;
    $display("tb_top_link: cycle %0d path %0d state %0d to %0d, H %0d, status 0x%08h", cycle, p,
             power_state[p], state, power_health[p], status);
    if (state == POWER_STATE_STANDBY) power_parked_at[p].push_back(cycle);
    if (power_state[p] == POWER_STATE_STANDBY) power_woken_at[p].push_back(cycle);
    power_state[p] = state;
  end
endtask

task automatic power_run(input int count);
  longint run_end;
  run_end = cycle + longint'(count);
  while (cycle < run_end) begin
    power_poll();
    run_cycles(POWER_POLL);
  end
endtask

function automatic int power_parked_count();
  int count;
  count = 0;
  for (int p = 0; p < PATHS; p++) if (path_used[p] && power_state[p] == POWER_STATE_STANDBY) count++;
  return count;
endfunction

function automatic bit power_usable(input int p);
  return power_state[p] == STATE_ACTIVE || power_state[p] == STATE_DEGRADED;
endfunction

task automatic power_show_times(input int p);
  string text;
  text = "";
  for (int i = 0; i < power_parked_at[p].size(); i++)
    text = {text, $sformatf(" parked %0d", power_parked_at[p][i])};
  for (int i = 0; i < power_woken_at[p].size(); i++)
    text = {text, $sformatf(" woke %0d", power_woken_at[p][i])};
  $display("tb_top_link: path %0d:%s", p, text == "" ? " never parked" : text);
endtask

// Partner figures by bundle

function automatic int power_partner_mode(input int b, input int index);
  case (b)
    0: return `PARTNER(0).mode[index];
    1: return `PARTNER(1).mode[index];
    2: return `PARTNER(2).mode[index];
    default: return `PARTNER(3).mode[index];
  endcase
endfunction

function automatic int power_partner_drains(input int b, input int index);
  case (b)
    0: return `PARTNER(0).drains[index];
    1: return `PARTNER(1).drains[index];
    2: return `PARTNER(2).drains[index];
    default: return `PARTNER(3).drains[index];
  endcase
endfunction

function automatic int power_partner_parks(input int b, input int index);
  case (b)
    0: return `PARTNER(0).parks[index];
    1: return `PARTNER(1).parks[index];
    2: return `PARTNER(2).parks[index];
    default: return `PARTNER(3).parks[index];
  endcase
endfunction

function automatic int power_partner_wakes(input int b, input int index);
  case (b)
    0: return `PARTNER(0).wakes[index];
    1: return `PARTNER(1).wakes[index];
    2: return `PARTNER(2).wakes[index];
    default: return `PARTNER(3).wakes[index];
  endcase
endfunction

// The same health and power settings at both ends
task automatic power_settings(input int load_low, input int park_hold);
  logic [31:0] load;
  load = 32'h00005000 | 32'(load_low);
  reg_write(POWER_REG_LOAD, load);
  reg_write(POWER_REG_PARK_HOLD, 32'(park_hold));
  `define POWER_PARTNER_SETTINGS(b) \
    `PARTNER(b).load_low = load_low; \
    `PARTNER(b).park_hold = park_hold;
  `POWER_PARTNER_SETTINGS(0)
  `POWER_PARTNER_SETTINGS(1)
  `POWER_PARTNER_SETTINGS(2)
  `POWER_PARTNER_SETTINGS(3)
  `undef POWER_PARTNER_SETTINGS
endtask

task automatic power_line_rate();
  for (int p = 0; p < PATHS; p++) begin
    ready_down[p] = LINE_RATE_PERMILLE;
    ready_up[p]   = LINE_RATE_PERMILLE;
  end
  line_serial++;
endtask

// Bad path: path 1 of a two-path bundle rises to a raw BER of 1e-3 in one or
// both directions. Parking is off at both ends, so its share comes from the
// path weights alone. The share counts the data blocks the block sends.
task automatic power_bad_path(input bit noise_rx, input bit noise_tx);
  bit up;
  bit drained;
  longint started;
  int half_blocks[2];
  int step_start[2];
  int replays;
  int blocks[2];
  int late[2];
  real share;
  real share_late;
  logic [31:0] status;
  string direction;
  direction = noise_rx && noise_tx ? "both directions" : noise_rx ? "the block's receive direction" :
      "the block's transmit direction";
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  watchdog_limit = 80000;
  start("bring-up", up);
  if (!up) return;
  power_settings(0, 4);
  set_traffic(1'b1, 0, 500);
  run_cycles(1000);
  check_path_state(1, STATE_ACTIVE, "before the noise");

  if (noise_rx) ber_up[1] = POWER_BAD_BER;
  if (noise_tx) ber_down[1] = POWER_BAD_BER;
  line_serial++;
  started = cycle;
  u_latency.clear();
  power_clear_watch();
  for (int step = 0; step < POWER_BAD_CYCLES / POWER_BAD_STEP; step++) begin
    step_start[0] = u_latency.tx_data_blocks[0];
    step_start[1] = u_latency.tx_data_blocks[1];
    power_run(POWER_BAD_STEP);
    if (step == POWER_BAD_CYCLES / POWER_BAD_STEP / 2 - 1)
      for (int p = 0; p < 2; p++) half_blocks[p] = u_latency.tx_data_blocks[p];
    $display("tb_top_link: cycles %0d to %0d after the noise: path 1 carried %0d of %0d data flits, H %0d",
             step * POWER_BAD_STEP, (step + 1) * POWER_BAD_STEP,
             u_latency.tx_data_blocks[1] - step_start[1],
             u_latency.tx_data_blocks[0] + u_latency.tx_data_blocks[1] - step_start[0] - step_start[1],
             power_health[1]);
  end
  for (int p = 0; p < 2; p++) begin
    blocks[p] = u_latency.tx_data_blocks[p];
    late[p]   = blocks[p] - half_blocks[p];
  end
  share = blocks[0] + blocks[1] == 0 ? 1.0 : real'(blocks[1]) / (blocks[0] + blocks[1]);
  share_late = late[0] + late[1] == 0 ? 1.0 : real'(late[1]) / (late[0] + late[1]);
  $display("top_link: bad path at raw BER %0.0e in %s: %0.1f%% of its bundle's %0d data flits over %0d cycles, %0.1f%% over the last %0d",
           POWER_BAD_BER, direction, 100.0 * share, blocks[0] + blocks[1], POWER_BAD_CYCLES,
           100.0 * share_late, POWER_BAD_CYCLES / 2);
  // The share is judged over the second half, which carries over a thousand
  // flits. Over the whole time the flits of the first 1,000 cycles, before
  // the path can be DEGRADED, weigh in at the full rate of two paths.
  check(late[0] + late[1] >= 1000 && share_late * 1000.0 < POWER_SHARE_LIMIT_PERMILLE, $sformatf(
        "bad path carried %0.1f%% of %0d data flits in the last %0d cycles", 100.0 * share_late,
        late[0] + late[1], POWER_BAD_CYCLES / 2));
  check(power_ever[1][STATE_DEGRADED] && !power_ever[1][POWER_STATE_DOWN] &&
            !power_ever[1][POWER_STATE_DRAINING] && !power_ever[1][POWER_STATE_STANDBY], $sformatf(
        "path 1 went through states other than ACTIVE and DEGRADED: %p", power_ever[1]));

  // The noisy direction is reported by the end that receives it
  reg_read(reg_path_status(1), status);
  read_counter(1, CNT_REPLAY, replays);
  $display("tb_top_link: path 1 status 0x%08h, health %0d, %0d replays sent; partner's figure %0d, own-degraded %0d, %0d NAKs set",
           status, status[31:16], replays, `PARTNER(0).health[1], `PARTNER(0).own_degraded[1],
           `PARTNER(0).naks_set);
  check(path_field(status, 0, 3) == STATE_DEGRADED, $sformatf(
        "path 1 status 0x%08h, expected DEGRADED", status));
  check(status[14] == noise_rx && status[15] == noise_tx, $sformatf(
        "path 1 status 0x%08h: own-degraded %0d and partner-degraded %0d, expected %0d and %0d",
        status, status[14], status[15], noise_rx, noise_tx));
  check(`PARTNER(0).own_degraded[1] == noise_tx, "the partner's own view of path 1 is wrong");
  check_path_state(0, STATE_ACTIVE, "beside the bad path");
  drain("bad path", drained);
endtask

// Low load: four paths at a quarter of their line rate for 20,000 cycles,
// then full load
task automatic power_low_load();
  bit up;
  bit drained;
  longint started;
  longint rise;
  int sent_start;
  int parked_paths;
  int still_parked;
  real load;
  logic [31:0] bundle;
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
  sent_start = u_scoreboard.sent;
  while (cycle - started < longint'(POWER_LOW_CYCLES) && power_parked_count() < 2) power_run(256);
  load = real'(u_scoreboard.sent - sent_start) * POWER_LOAD_WINDOW / real'(cycle - started);
  reg_read(reg_bundle_status(0), bundle);
  $display("top_link: low load of %0.0f flits a window (%0.0f%% of four paths at line rate): %0d paths in standby after %0d cycles, last window's load %0d",
           load, 100.0 * load / (4.0 * POWER_LOAD_WINDOW * LINE_RATE_PERMILLE / 1000.0 /
           `TRO_BLOCK_BEATS), power_parked_count(), cycle - started, path_field(bundle, 16, 10));
  check(power_parked_count() >= 2, $sformatf(
        "%0d of 4 paths in standby after %0d cycles at low load", power_parked_count(),
        cycle - started));
  check(bundle[7:4] == {power_state[3] == POWER_STATE_STANDBY, power_state[2] == POWER_STATE_STANDBY,
                        power_state[1] == POWER_STATE_STANDBY, power_state[0] == POWER_STATE_STANDBY},
        $sformatf("bundle status 0x%08h does not show the parked paths", bundle));
  // The end that parks second waits for a newer word or for its confirmation time
  run_cycles(POWER_PARTNER_LAG);
  for (int p = 0; p < 4; p++)
    if (power_state[p] == POWER_STATE_STANDBY)
      check(power_partner_mode(0, p) == POWER_PARTNER_STANDBY, $sformatf(
            "path %0d parked at the block but not at the partner", p));

  // Full load wakes them on demand
  parked_paths = power_parked_count();
  set_traffic(1'b1, 0, 500);
  rise = cycle;
  while (cycle - rise < longint'(POWER_WAKE_LIMIT) &&
         !(power_parked_count() == 0 && power_usable(0) && power_usable(1) && power_usable(2) &&
           power_usable(3)))
    power_run(256);
  still_parked = power_parked_count();
  $display("top_link: low load: %0d paths parked within %0d cycles, all four usable %0d cycles after the load rose",
           parked_paths, POWER_LOW_CYCLES, cycle - rise);
  for (int p = 0; p < 4; p++) power_show_times(p);
  check(still_parked == 0, $sformatf("%0d paths still parked %0d cycles after the load rose",
                                     still_parked, cycle - rise));
  for (int p = 0; p < 4; p++)
    check(power_usable(p), $sformatf("path %0d in state %0d after the load rose", p, power_state[p]));
  drain("low load", drained);
endtask

// Each end leads one bundle, and the two ends would pick different paths:
// the block's figure is highest on one path and the partner's on the other
task automatic power_leader_choice();
  bit up;
  bit drained;
  longint started;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  add_path(2, 1, 0);
  add_path(3, 1, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  power_line_rate();
  set_all_skews(4);
  // Bundle 0, led by the block: block prefers position 1, partner position 0
  ber_up[1] = POWER_TILT_BER;
  ber_down[0] = POWER_TILT_BER;
  // Bundle 1, led by the partner: partner prefers position 0, block position 1
  ber_down[2] = POWER_TILT_BER;
  ber_up[3] = POWER_TILT_BER;
  line_serial++;
  watchdog_limit = 60000;
  power_clear_watch();
  start("bring-up", up);
  if (!up) return;
  check(block_leader[0] && !block_leader[1], "the block must lead bundle 0 and follow in bundle 1");
  power_settings(40, POWER_QUICK_HOLD);
  set_traffic(1'b1, POWER_LIGHT_GAP, 500);
  started = cycle;
  while (cycle - started < longint'(POWER_PARK_LIMIT) &&
         !(power_state[1] == POWER_STATE_STANDBY && power_state[2] == POWER_STATE_STANDBY))
    power_run(256);
  // The two ends park in either order, so give the partners a moment to follow
  started = cycle;
  while (cycle - started < longint'(POWER_FOLLOW_LIMIT) &&
         !(power_partner_mode(0, 1) == POWER_PARTNER_STANDBY &&
           power_partner_mode(1, 0) == POWER_PARTNER_STANDBY))
    power_run(64);
  for (int p = 0; p < 4; p++) power_show_times(p);
  $display("tb_top_link: figures at the block %0d %0d %0d %0d, at the partners %0d %0d %0d %0d",
           power_health[0], power_health[1], power_health[2], power_health[3],
           `PARTNER(0).health[0], `PARTNER(0).health[1], `PARTNER(1).health[0],
           `PARTNER(1).health[1]);
  check(power_state[1] == POWER_STATE_STANDBY, "bundle 0: the leader's choice, path 1, did not park");
  check(power_state[2] == POWER_STATE_STANDBY, "bundle 1: the leader's choice, path 2, did not park");
  check(!power_ever[0][POWER_STATE_DRAINING] && !power_ever[0][POWER_STATE_STANDBY] &&
            !power_ever[3][POWER_STATE_DRAINING] && !power_ever[3][POWER_STATE_STANDBY],
        "a path that the leader did not choose drained or parked");
  check(power_partner_drains(0, 0) == 0 && power_partner_drains(1, 1) == 0,
        "a partner drained a path that the leader did not choose");
  check(power_partner_mode(0, 1) == POWER_PARTNER_STANDBY &&
            power_partner_mode(1, 0) == POWER_PARTNER_STANDBY,
        "the partners did not park the leaders' choices");
  power_run(2000);
  drain("leader choice", drained);
endtask

// A path drains while the flit it sent last is lost and replayed on the
// other path: it must not show DRAINED before that replay was delivered.
// The partner leads bundle 1 and picks position 0.
task automatic power_drain_replay();
  bit up;
  bit drained;
  longint started;
  longint decided;
  int lost;
  int vc;
  int bsn;
  int timeouts;
  bit replay_hit;
  longint drained_seen;
  clear_layout();
  add_path(0, 1, 0);
  add_path(1, 1, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  power_line_rate();
  set_all_skews(4);
  watchdog_limit = 60000;
  power_clear_watch();
  start("bring-up", up);
  if (!up) return;
  power_settings(40, POWER_QUICK_HOLD);
  set_traffic(1'b1, POWER_LIGHT_GAP / 2, 500);
  started = cycle;

  // Once the leader has chosen, the block's next data flits on the path are lost
  while (power_partner_drains(1, 0) == 0 && cycle - started < longint'(POWER_PARK_LIMIT))
    run_cycles(1);
  decided = cycle;
  check(power_partner_drains(1, 0) != 0, "the partner never chose a path to park");
  if (power_partner_drains(1, 0) == 0) return;
  repeat (4) `PARTNER(1).request_rx_loss(RX_LOSS_DATA, 0, ANY, ANY, ANY);

  // Its first replay on path 1 is lost as well, so the data entry stays in use
  replay_hit = 1'b0;
  while (`PARTNER(1).rx_losses_done.size() == 0 && cycle - decided < 3000) run_cycles(1);
  if (`PARTNER(1).rx_losses_done.size() != 0) begin
    vc  = `PARTNER(1).rx_losses_done[0].vc;
    bsn = `PARTNER(1).rx_losses_done[0].bsn;
    `PARTNER(1).request_rx_loss(RX_LOSS_DATA, 1, vc, bsn, ANY);
  end
  while (power_state[0] != POWER_STATE_STANDBY && cycle - decided < longint'(POWER_PARK_LIMIT))
    power_run(128);
  `PARTNER(1).rx_loss_requests.delete();
  power_show_times(0);

  lost = `PARTNER(1).rx_losses_done.size();
  $display("tb_top_link: leader chose at cycle %0d, %0d of the block's flits lost on path 0", decided,
           lost);
  check(lost >= 1, "no flit of path 0 was lost around its drain");
  check(`PARTNER(0).parks[0] == 0, "partner 0 parked");
  drained_seen = `PARTNER(1).partner_drained_at[0].size() == 0 ? -1 :
      `PARTNER(1).partner_drained_at[0][0];
  for (int i = 0; i < lost; i++) begin
    int path;
    path = `PARTNER(1).rx_losses_done[i].path;
    vc = `PARTNER(1).rx_losses_done[i].vc;
    bsn = `PARTNER(1).rx_losses_done[i].bsn;
    $display("tb_top_link: lost on path %0d at cycle %0d: VC %0d BSN %0d, stored at cycle %0d from path %0d; path 0 first shown DRAINED at %0d",
             path, `PARTNER(1).rx_losses_done[i].cycle, vc, bsn, `PARTNER(1).stored_at[vc][bsn],
             `PARTNER(1).stored_path[vc][bsn], drained_seen);
    if (path != 0) continue;
    check(`PARTNER(1).stored_path[vc][bsn] == 1, $sformatf(
          "VC %0d BSN %0d lost on path 0 was not replayed on path 1", vc, bsn));
    check(drained_seen > `PARTNER(1).stored_at[vc][bsn], $sformatf(
          "path 0 shown DRAINED at cycle %0d, not after its lost flit's replay arrived at %0d",
          drained_seen, `PARTNER(1).stored_at[vc][bsn]));
  end
  check(power_state[0] == POWER_STATE_STANDBY && power_partner_mode(1, 0) == POWER_PARTNER_STANDBY,
        "path 0 did not park after its replays");
  read_counter(0, POWER_CNT_TIMEOUT, timeouts);
  check(timeouts == 0, $sformatf("%0d replay timeouts on path 0: the losses were not NAKed",
                                 timeouts));
  drain("drain replay", drained);
endtask

// One of two paths is parked when a flit of the other is lost: the replay
// goes out on the original path and the parked path is woken
task automatic power_standby_alternate();
  bit up;
  bit drained;
  longint started;
  longint lost_at;
  int parked;
  int other;
  int wakes_before;
  int vc;
  int bsn;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  power_line_rate();
  set_all_skews(4);
  watchdog_limit = 60000;
  power_clear_watch();
  start("bring-up", up);
  if (!up) return;
  power_settings(40, POWER_QUICK_HOLD);
  set_traffic(1'b1, POWER_LIGHT_GAP, 500);
  started = cycle;
  while (power_parked_count() == 0 && cycle - started < longint'(POWER_PARK_LIMIT)) power_run(128);
  check(power_parked_count() == 1, "no path parked at low load");
  if (power_parked_count() != 1) return;
  parked = power_state[0] == POWER_STATE_STANDBY ? 0 : 1;
  other = 1 - parked;
  started = cycle;
  while (power_partner_mode(0, parked) != POWER_PARTNER_STANDBY &&
         cycle - started < longint'(POWER_PARTNER_LAG))
    run_cycles(1);
  check(power_partner_mode(0, parked) == POWER_PARTNER_STANDBY, $sformatf(
        "path %0d parked at the block but not at the partner", parked));
  // The partner raises no wake of its own meanwhile, so the wake is the block's
  `PARTNER(0).load_high = POWER_LOAD_HIGH_MAX;
  wakes_before = power_partner_wakes(0, parked);

  `PARTNER(0).request_rx_loss(RX_LOSS_DATA, other, ANY, ANY, ANY);
  while (`PARTNER(0).rx_losses_done.size() == 0 && cycle - started < 40000) run_cycles(1);
  check(`PARTNER(0).rx_losses_done.size() == 1, "the loss was not applied");
  if (`PARTNER(0).rx_losses_done.size() != 1) return;
  vc = `PARTNER(0).rx_losses_done[0].vc;
  bsn = `PARTNER(0).rx_losses_done[0].bsn;
  lost_at = cycle;
  while ((`PARTNER(0).stored_at[vc][bsn] < lost_at || !power_usable(parked)) &&
         cycle - lost_at < longint'(POWER_WAKE_LIMIT))
    power_run(64);
  power_show_times(parked);
  $display("tb_top_link: VC %0d BSN %0d lost on path %0d at cycle %0d, stored at %0d from path %0d",
           vc, bsn, other, lost_at, `PARTNER(0).stored_at[vc][bsn], `PARTNER(0).stored_path[vc][bsn]);
  check(`PARTNER(0).stored_at[vc][bsn] >= lost_at && `PARTNER(0).stored_path[vc][bsn] == other,
        $sformatf("the replay of VC %0d BSN %0d did not arrive on path %0d", vc, bsn, other));
  check(power_woken_at[parked].size() != 0 && power_woken_at[parked][0] > lost_at,
        $sformatf("parked path %0d was not woken for the replay", parked));
  check(power_partner_wakes(0, parked) > wakes_before, "the partner was not asked to wake");
  check(power_usable(parked), $sformatf("path %0d not usable after its wake", parked));
  `PARTNER(0).load_high = POWER_LOAD_HIGH_DEFAULT;
  drain("standby alternate", drained);
endtask

// Two of three paths are parked when the line into the last usable one
// fails: every parked path wakes at both ends. The dead line carries no word,
// so each end wakes its parked paths by its own rule. A low HEALTH_DOWN takes
// the path down on its figure well before any replay timer expires, which
// would wake a parked path for the replay instead.
task automatic power_last_path_lost();
  bit up;
  bit drained;
  longint started;
  longint lost_at;
  longint left_at;
  int survivor;
  int wakes_before[3];
  clear_layout();
  for (int p = 0; p < 3; p++) add_path(p, 0, p);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  power_line_rate();
  set_all_skews(4);
  watchdog_limit = 80000;
  power_clear_watch();
  start("bring-up", up);
  if (!up) return;
  power_settings(40, POWER_QUICK_HOLD);
  set_traffic(1'b1, POWER_LIGHT_GAP, 500);
  started = cycle;
  while (power_parked_count() < 2 && cycle - started < longint'(2 * POWER_PARK_LIMIT))
    power_run(128);
  check(power_parked_count() == 2, $sformatf("%0d of 3 paths parked at low load",
                                             power_parked_count()));
  if (power_parked_count() != 2) return;
  survivor = NONE;
  for (int p = 0; p < 3; p++) if (power_usable(p)) survivor = p;
  check(survivor != NONE, "no usable path left");
  if (survivor == NONE) return;
  for (int p = 0; p < 3; p++) wakes_before[p] = power_partner_wakes(0, p);
  reg_write(POWER_REG_HEALTH_DOWN, POWER_HEALTH_DOWN_LOW);
  `PARTNER(0).health_down = int'(POWER_HEALTH_DOWN_LOW[15:0]);

  ber_up[survivor] = POWER_DEAD_BER;
  line_serial++;
  lost_at = cycle;
  while (power_usable(survivor) && cycle - lost_at < longint'(POWER_WAKE_LIMIT)) power_run(32);
  left_at = cycle;
  while (cycle - left_at < longint'(POWER_WAKE_LIMIT) &&
         !(power_usable((survivor + 1) % 3) && power_usable((survivor + 2) % 3)))
    power_run(32);
  $display("tb_top_link: line into path %0d failed at cycle %0d, path left the usable states by cycle %0d",
           survivor, lost_at, left_at);
  for (int p = 0; p < 3; p++) power_show_times(p);
  check(!power_usable(survivor), $sformatf("path %0d still usable on a dead line", survivor));
  for (int p = 0; p < 3; p++) begin
    if (p == survivor) continue;
    check(power_woken_at[p].size() != 0 && power_woken_at[p][$] >= lost_at &&
              power_woken_at[p][$] - left_at <= longint'(POWER_WAKE_REACTION), $sformatf(
          "parked path %0d not woken within %0d cycles of the last usable path leaving",
          p, POWER_WAKE_REACTION));
    check(power_usable(p), $sformatf("path %0d not usable after the loss", p));
    check(power_partner_wakes(0, p) > wakes_before[p], $sformatf(
          "the partner did not wake position %0d", p));
  end

  // The line recovers and the path comes back
  ber_up[survivor] = 0.0;
  line_serial++;
  reg_write(POWER_REG_HEALTH_DOWN, POWER_HEALTH_DOWN_DEFAULT);
  `PARTNER(0).health_down = int'(POWER_HEALTH_DOWN_DEFAULT[15:0]);
  power_run(4000);
  drain("last path lost", drained);
endtask

// Random mixed test: traffic, noise, losses, path events, parking and a reset on one seed

// Seeds from here on run the mixed test
localparam int SEED_MIXED = 100;

// Events of the test, each run once a seed in a random order
localparam int MIXED_NOISE = 0;
localparam int MIXED_OVERFLOW = 1;
localparam int MIXED_LOST_ACK = 2;
localparam int MIXED_PATH_DOWN = 3;
localparam int MIXED_PARK = 4;
localparam int MIXED_RESET = 5;
localparam int MIXED_EVENTS = 6;

// Cycles and limits
localparam int MIXED_WATCHDOG = 150000;
localparam int MIXED_GAP_MIN = 800;
localparam int MIXED_GAP_SPAN = 1200;
localparam int MIXED_NOISE_MIN = 1500;
localparam int MIXED_SETTLE = 1500;
localparam int MIXED_LOSS_LIMIT = 5000;
localparam int MIXED_PARK_LIMIT = 12000;
localparam int MIXED_WAKE_LIMIT = 8000;
localparam int MIXED_INIT_LIMIT = 8000;

// A short run (+mixed_short, which make test gives) cuts the traffic between
// events, the noise and the settling after an event to a quarter, and every
// check still runs. A seed draws its layout and the order of its events
// before any traffic, so both stay the same. The settling around the
// escalation overflow keeps its full length, because its counters must have
// come to rest.
localparam int MIXED_SHORT_DIVISOR = 4;

// Soft-damaged blocks at once, well past four queue entries and two decoders
localparam int MIXED_OVERFLOW_BLOCKS = 10;

// Raw BER of the line into the block during the noise event. The highest
// values send some blocks through the soft decoders, and the partner, which
// decodes hard bits only, keeps a clean line.
localparam int MIXED_NOISE_LEVELS = 4;
localparam real MIXED_NOISE_BER[MIXED_NOISE_LEVELS] = '{1e-4, 5e-4, 1e-3, 2e-3};

// Load thresholds: LOW 0 never parks, HIGH 1 wakes on any traffic
localparam logic [31:0] MIXED_LOAD_NO_PARK = 32'h0000_5000;
localparam logic [31:0] MIXED_LOAD_WAKE = 32'h0000_0100;
localparam int MIXED_PARK_LOAD_LOW = 40;

// Path events
localparam int MIXED_DOWN_RESTART = 0;
localparam int MIXED_DOWN_DISABLE = 1;
localparam int MIXED_DOWN_SLIP = 2;
localparam int MIXED_DOWN_DEAD_LINE = 3;
localparam real MIXED_DEAD_BER = 0.2;

localparam logic [11:0] MIXED_REG_LOAD = 12'h110;
localparam logic [11:0] MIXED_REG_PARK_HOLD = 12'h114;
localparam int MIXED_CNT_ESCALATED = 1;
localparam int MIXED_CNT_OVERFLOW = 2;
localparam int MIXED_CNT_SOFT_OK = 3;
localparam int MIXED_CNT_SOFT_FAIL = 4;

int mixed_paths[$];
bit mixed_bursty = 1'b0;
int mixed_burst_left = 0;
bit mixed_burst_on = 1'b0;
int mixed_gap_max = 0;
int mixed_response_permille = 500;
int mixed_flits_rx_seen[PATHS];
int mixed_events_done[MIXED_EVENTS];
int mixed_register_accesses = 0;
int mixed_divisor = 1;

// What each event drew, for the coverage data
int mixed_sampled_event;
int mixed_sampled_detail;
bit mixed_sampled_bursty;

covergroup mixed_cg;
  event_cp: coverpoint mixed_sampled_event {
    bins noise = {MIXED_NOISE};
    bins overflow = {MIXED_OVERFLOW};
    bins lost_ack = {MIXED_LOST_ACK};
    bins path_down = {MIXED_PATH_DOWN};
    bins park = {MIXED_PARK};
    bins reset = {MIXED_RESET};
  }
  noise_cp: coverpoint mixed_sampled_detail iff (mixed_sampled_event == MIXED_NOISE) {
    bins levels[] = {[0 : MIXED_NOISE_LEVELS - 1]};
  }
  down_cp: coverpoint mixed_sampled_detail iff (mixed_sampled_event == MIXED_PATH_DOWN) {
    bins restart = {MIXED_DOWN_RESTART};
    bins disabled = {MIXED_DOWN_DISABLE};
    bins slip = {MIXED_DOWN_SLIP};
    bins dead_line = {MIXED_DOWN_DEAD_LINE};
  }
  traffic_cp: coverpoint mixed_sampled_bursty {
    bins uniform = {1'b0};
    bins bursty = {1'b1};
  }
  event_traffic: cross event_cp, traffic_cp;
endgroup

mixed_cg mixed_coverage = new();

task automatic mixed_sample(input int event_index, input int detail);
  mixed_sampled_event = event_index;
  mixed_sampled_detail = detail;
  mixed_sampled_bursty = mixed_bursty;
  mixed_coverage.sample();
endtask

function automatic string mixed_event_name(input int event_index);
  case (event_index)
    MIXED_NOISE: return "noise";
    MIXED_OVERFLOW: return "escalation overflow";
    MIXED_LOST_ACK: return "lost ACK carriers";
    MIXED_PATH_DOWN: return "path down";
    MIXED_PARK: return "park and wake";
    default: return "reset";
  endcase
endfunction

// Layout of two to four bundles over up to eight block paths in a random
// order. Bundle 0 has two paths or more, so one bundle can always park.
task automatic mixed_layout();
  int order[$];
  int bundles;
  int next;
  int size;
  clear_layout();
  for (int p = 0; p < PATHS; p++) order.push_back(p);
  order.shuffle();
  bundles = 2 + int'($urandom % (BUNDLES - 1));
  next = 0;
  for (int b = 0; b < bundles; b++) begin
    size = b == 0 ? 2 + int'($urandom % 2) : 1 + int'($urandom % 3);
    if (next + size > PATHS - (bundles - 1 - b)) size = PATHS - (bundles - 1 - b) - next;
    for (int i = 0; i < size; i++) add_path(order[next+i], b, i);
    next += size;
  end
  route_over_bundles();
  mixed_paths.delete();
  for (int p = 0; p < PATHS; p++) if (path_used[p]) mixed_paths.push_back(p);
  $display("tb_top_link: mixed layout of %0d bundles on %0d paths", bundles, next);
  for (int p = 0; p < PATHS; p++)
    if (path_used[p])
      $display("tb_top_link: path %0d in bundle %0d at position %0d", p, path_bundle[p],
               path_position[p]);
endtask

function automatic int mixed_bundle_size(input int b);
  int size;
  size = 0;
  for (int p = 0; p < PATHS; p++) if (path_used[p] && path_bundle[p] == b) size++;
  return size;
endfunction

// Lines: low noise both ways, random gaps into the block and random PHY
// backpressure on both sides
task automatic mixed_lines();
  for (int p = 0; p < PATHS; p++) begin
    ber_down[p]   = $urandom_range(1) == 1 ? BER_LOW : 0.0;
    ber_up[p]     = $urandom_range(1) == 1 ? BER_LOW : 0.0;
    valid_down[p] = 1000;
    valid_up[p]   = 900 + int'($urandom % 101);
    ready_down[p] = 500 + int'($urandom % 501);
    ready_up[p]   = 700 + int'($urandom % 301);
  end
  line_serial++;
endtask

// Both ends: no parking outside the park event
task automatic mixed_no_park();
  reg_write(MIXED_REG_LOAD, MIXED_LOAD_NO_PARK);
  `define MIXED_PARTNER_NO_PARK(b) \
    `PARTNER(b).load_low = 0; \
    `PARTNER(b).load_high = 80;
  `MIXED_PARTNER_NO_PARK(0)
  `MIXED_PARTNER_NO_PARK(1)
  `MIXED_PARTNER_NO_PARK(2)
  `MIXED_PARTNER_NO_PARK(3)
  `undef MIXED_PARTNER_NO_PARK
endtask

// Traffic: uniform with a random gap, or bursts with silences between them,
// on both VCs in a random mix
task automatic mixed_pick_traffic();
  mixed_bursty = $urandom_range(1) == 1;
  mixed_gap_max = int'($urandom % 5);
  mixed_response_permille = 100 + int'($urandom % 801);
  mixed_burst_left = 0;
  mixed_burst_on = 1'b1;
  set_traffic(1'b1, mixed_bursty ? 0 : mixed_gap_max, mixed_response_permille);
endtask

task automatic mixed_burst_step(input int cycles);
  if (!mixed_bursty) return;
  mixed_burst_left -= cycles;
  if (mixed_burst_left > 0) return;
  mixed_burst_on = !mixed_burst_on;
  mixed_burst_left = mixed_burst_on ? 100 + int'($urandom % 400) : 50 + int'($urandom % 500);
  set_traffic(mixed_burst_on, 0, mixed_response_permille);
endtask

task automatic mixed_steady_traffic();
  mixed_bursty = 1'b0;
  set_traffic(1'b1, mixed_gap_max, mixed_response_permille);
endtask

// One random register access: the ID, a path status, or a flit counter that
// must never fall between resets
task automatic mixed_register_access();
  logic [31:0] data;
  int p;
  mixed_register_accesses++;
  case ($urandom % 3)
    0: u_apb.read_check(REG_ID, ID_VALUE);
    1: begin
      p = mixed_paths[$urandom%mixed_paths.size()];
      reg_read(reg_path_status(p), data);
    end
    default: begin
      p = mixed_paths[$urandom%mixed_paths.size()];
      reg_read(reg_path_cnt(p, CNT_FLIT_RX), data);
      check(int'(data) >= mixed_flits_rx_seen[p], $sformatf(
            "path %0d flit counter fell from %0d to %0d", p, mixed_flits_rx_seen[p], data));
      mixed_flits_rx_seen[p] = int'(data);
    end
  endcase
endtask

// A stretch of traffic, shortened in a short run
function automatic int mixed_window(input int count);
  return count / mixed_divisor;
endfunction

// Traffic for a while, with bursts and register accesses
task automatic mixed_run(input int count);
  longint run_end;
  int step;
  run_end = cycle + longint'(count);
  while (cycle < run_end) begin
    step = 20 + int'($urandom % 180);
    run_cycles(step);
    mixed_burst_step(step);
    if ($urandom % 4 == 0) mixed_register_access();
  end
endtask

// Losses are applied only to flits that flow, so traffic runs steady
task automatic mixed_wait_losses(input string what);
  mixed_steady_traffic();
  wait_losses_applied(MIXED_LOSS_LIMIT, what);
endtask

// Escalation counters summed over the paths
task automatic mixed_escalation_counts(output int escalated, output int ended);
  int soft_ok;
  int soft_fail;
  int overflow;
  sum_counter(MIXED_CNT_ESCALATED, escalated);
  sum_counter(MIXED_CNT_SOFT_OK, soft_ok);
  sum_counter(MIXED_CNT_SOFT_FAIL, soft_fail);
  sum_counter(MIXED_CNT_OVERFLOW, overflow);
  ended = soft_ok + soft_fail + overflow;
endtask

task automatic mixed_noise();
  int chosen[$];
  int noisy;
  int level;
  int escalated;
  int ended;
  bit up;
  chosen = mixed_paths;
  chosen.shuffle();
  noisy = 1 + int'($urandom % chosen.size());

  // The level follows the seed rather than a draw, so that any four
  // consecutive mixed seeds take every level
  level = (seed_value - SEED_MIXED) % MIXED_NOISE_LEVELS;
  mixed_sample(MIXED_NOISE, level);
  for (int i = 0; i < noisy; i++) ber_up[chosen[i]] = MIXED_NOISE_BER[level];
  line_serial++;
  $display("tb_top_link: cycle %0d raw BER %0.0e into %0d paths", cycle, MIXED_NOISE_BER[level],
           noisy);
  mixed_run(mixed_window(MIXED_NOISE_MIN + int'($urandom % MIXED_GAP_SPAN)));
  foreach (mixed_paths[i]) ber_up[mixed_paths[i]] = BER_LOW;
  line_serial++;
  mixed_run(mixed_window(MIXED_SETTLE));
  wait_until_up("after the noise", up);
  mixed_escalation_counts(escalated, ended);
  $display("tb_top_link: after the noise %0d escalations, %0d ended", escalated, ended);
endtask

// Soft-damaged blocks on every path at once, more than the queue and the
// soft decoders hold
task automatic mixed_overflow();
  int per_path;
  int overflow_before;
  int overflow;
  int damaged;
  int escalations_before;
  int escalations;
  int escalated_before;
  int ended_before;
  int escalated;
  int ended;
  mixed_run(MIXED_SETTLE);
  mixed_escalation_counts(escalated_before, ended_before);
  sum_counter(MIXED_CNT_OVERFLOW, overflow_before);
  escalations_before = 0;
  for (int b = 0; b < BUNDLES; b++) if (bundle_used(b)) escalations_before += soft_escalations_of(b);
  per_path = 1 + MIXED_OVERFLOW_BLOCKS / mixed_paths.size();
  for (int p = 0; p < PATHS; p++) begin
    if (!path_used[p]) continue;
    repeat (per_path)
    `ON_PARTNER(path_bundle[p], request_loss(LOSS_DATA, path_position[p], ANY, ANY, ANY, DAMAGE_SOFT))
  end
  mixed_wait_losses("soft damage");
  mixed_run(MIXED_SETTLE);
  escalations = -escalations_before;
  for (int b = 0; b < BUNDLES; b++) if (bundle_used(b)) escalations += soft_escalations_of(b);
  mixed_escalation_counts(escalated, ended);
  sum_counter(MIXED_CNT_OVERFLOW, overflow);
  damaged = per_path * mixed_paths.size();
  $display("tb_top_link: %0d soft-damaged blocks, %0d failed hard decoding, %0d escalations counted, %0d ended, %0d overflows",
           damaged, escalations, escalated - escalated_before, ended - ended_before,
           overflow - overflow_before);
  check(escalations >= MIXED_OVERFLOW_BLOCKS, $sformatf(
        "only %0d of %0d soft-damaged blocks failed hard decoding", escalations, damaged));
  check(overflow > overflow_before, "no escalation refused");
  check(escalated - escalated_before >= escalations, $sformatf(
        "%0d escalations counted for %0d blocks that fail hard decoding", escalated -
        escalated_before, escalations));
  check(escalated - ended == escalated_before - ended_before, $sformatf(
        "escalations not ended: %0d before the damage, %0d after it settled",
        escalated_before - ended_before, escalated - ended));
endtask

// Lost flits and lost ACK carriers in both directions
task automatic mixed_lost_ack();
  for (int b = 0; b < BUNDLES; b++) begin
    if (!bundle_used(b)) continue;
    repeat (1 + $urandom % 2) `ON_PARTNER(b, request_loss(LOSS_ACK_CARRIER, ANY, ANY, ANY, ANY, DAMAGE_LINE))
    repeat (1 + $urandom % 2) `ON_PARTNER(b, request_rx_loss(RX_LOSS_ACK_CARRIER, ANY, ANY, ANY, ANY))
    `ON_PARTNER(b, request_loss(LOSS_DATA, ANY, ANY, ANY, ANY, int'($urandom % 2)))
    `ON_PARTNER(b, request_rx_loss(RX_LOSS_DATA, ANY, ANY, ANY, ANY))
  end
  mixed_wait_losses("lost ACK carriers");
  mixed_pick_traffic();
  mixed_run(mixed_window(MIXED_SETTLE));
endtask

// One path leaves and comes back: a partner restart, a disable by register,
// a lane slip or a dead line into the block
task automatic mixed_path_down();
  int p;
  int kind;
  bit up;
  p = mixed_paths[$urandom%mixed_paths.size()];
  kind = int'($urandom % 4);
  if (kind == MIXED_DOWN_DISABLE && mixed_bundle_size(path_bundle[p]) < 2) kind = MIXED_DOWN_RESTART;
  $display("tb_top_link: cycle %0d path %0d goes down (kind %0d)", cycle, p, kind);
  mixed_sample(MIXED_PATH_DOWN, kind);
  case (kind)
    MIXED_DOWN_RESTART: `ON_PARTNER(path_bundle[p], force_restart(path_position[p]))
    MIXED_DOWN_DISABLE: begin
      reg_write(reg_path_cfg(p), path_cfg_value(1'b0, path_bundle[p], path_position[p]));
      mixed_run(300 + int'($urandom % 700));
      reg_write(reg_path_cfg(p), path_cfg_value(1'b1, path_bundle[p], path_position[p]));
    end
    MIXED_DOWN_SLIP: slip_request[p] = 1'b1;
    default: begin
      ber_up[p] = MIXED_DEAD_BER;
      line_serial++;
      mixed_run(1000 + int'($urandom % 1000));
      ber_up[p] = BER_LOW;
      line_serial++;
    end
  endcase
  mixed_run(500);
  wait_until_up("path back", up);
  mixed_run(mixed_window(MIXED_SETTLE / 2));
endtask

// Light load parks a path of a bundle with two or more; then any load wakes it
task automatic mixed_park();
  longint started;
  int parked;
  power_clear_watch();
  reg_write(MIXED_REG_PARK_HOLD, POWER_QUICK_HOLD);
  reg_write(MIXED_REG_LOAD, 32'h0000_5000 | 32'(MIXED_PARK_LOAD_LOW));
  `define MIXED_PARTNER_PARK(b) \
    `PARTNER(b).load_low = MIXED_PARK_LOAD_LOW; \
    `PARTNER(b).park_hold = POWER_QUICK_HOLD;
  `MIXED_PARTNER_PARK(0)
  `MIXED_PARTNER_PARK(1)
  `MIXED_PARTNER_PARK(2)
  `MIXED_PARTNER_PARK(3)
  `undef MIXED_PARTNER_PARK
  mixed_bursty = 1'b0;
  set_traffic(1'b1, POWER_LIGHT_GAP, mixed_response_permille);
  started = cycle;
  while (power_parked_count() == 0 && cycle - started < longint'(MIXED_PARK_LIMIT)) power_run(128);
  parked = power_parked_count();
  check(parked >= 1, $sformatf("no path parked within %0d cycles at light load", MIXED_PARK_LIMIT));
  power_run(512);

  // Wake on any load
  reg_write(MIXED_REG_LOAD, MIXED_LOAD_WAKE);
  `define MIXED_PARTNER_WAKE(b) \
    `PARTNER(b).load_low = 0; \
    `PARTNER(b).load_high = 1;
  `MIXED_PARTNER_WAKE(0)
  `MIXED_PARTNER_WAKE(1)
  `MIXED_PARTNER_WAKE(2)
  `MIXED_PARTNER_WAKE(3)
  `undef MIXED_PARTNER_WAKE
  mixed_pick_traffic();
  mixed_steady_traffic();
  started = cycle;
  while (power_parked_count() != 0 && cycle - started < longint'(MIXED_WAKE_LIMIT)) power_run(128);
  $display("tb_top_link: %0d paths parked, %0d still parked %0d cycles after the load rose", parked,
           power_parked_count(), cycle - started);
  check(power_parked_count() == 0, $sformatf("%0d paths still parked %0d cycles after the load rose",
                                             power_parked_count(), cycle - started));
  for (int p = 0; p < PATHS; p++) if (path_used[p]) power_show_times(p);
  mixed_no_park();
  reg_write(MIXED_REG_PARK_HOLD, 32'd4);
  `define MIXED_PARTNER_HOLD(b) `PARTNER(b).park_hold = 4;
  `MIXED_PARTNER_HOLD(0)
  `MIXED_PARTNER_HOLD(1)
  `MIXED_PARTNER_HOLD(2)
  `MIXED_PARTNER_HOLD(3)
  `undef MIXED_PARTNER_HOLD
endtask

// The block alone is reset under traffic, with a register read in the first
// cycle after reset; every bundle is then initialized again
task automatic mixed_reset();
  int inits[BUNDLES];
  int waited;
  bit initialized;
  bit up;
  for (int b = 0; b < BUNDLES; b++) inits[b] = pt_inits[b];
  run_cycles(int'($urandom % 11));
  #1 dut_rst_n = 1'b0;
  repeat (3 + $urandom % 5) @(posedge clk);
  fork
    #1 dut_rst_n = 1'b1;
    u_apb.read_check(REG_ID, ID_VALUE);
  join
  for (int p = 0; p < PATHS; p++) mixed_flits_rx_seen[p] = 0;

  // What the reset found outstanding may be lost from here on. The bundles
  // initialize one by one, and a bundle that runs again can deliver newer
  // flits well before the last one has initialized.
  u_scoreboard.allow_initialization_loss();
  program_block();
  mixed_no_park();
  waited = 0;
  initialized = 1'b0;
  while (!initialized && waited < MIXED_INIT_LIMIT) begin
    @(posedge clk);
    waited++;
    initialized = 1'b1;
    for (int b = 0; b < BUNDLES; b++) if (bundle_used(b) && pt_inits[b] == inits[b]) initialized = 1'b0;
  end
  check(initialized, "a partner did not initialize its bundle after the reset");
  u_scoreboard.allow_initialization_loss();
  wait_until_up("after reset", up);
  mixed_run(mixed_window(MIXED_SETTLE / 2));
endtask

task automatic test_mixed();
  bit up;
  bit drained;
  int events[$];
  watchdog_limit = longint'(MIXED_WATCHDOG);
  if ($test$plusargs("mixed_short")) mixed_divisor = MIXED_SHORT_DIVISOR;
  $display("tb_top_link: mixed test, %s run", mixed_divisor > 1 ? "short" : "long");
  mixed_layout();
  mixed_lines();
  set_all_skews(int'($urandom % (`TRO_DESKEW_MAX + 1)));
  for (int p = 0; p < PATHS; p++) mixed_flits_rx_seen[p] = 0;
  start("bring-up", up);
  if (!up) return;
  mixed_no_park();
  for (int b = 0; b < BUNDLES; b++) if (bundle_used(b)) soft_load(b, SOFT_SQUARE);

  for (int i = 0; i < MIXED_EVENTS; i++) events.push_back(i);
  events.shuffle();
  mixed_pick_traffic();
  mixed_run(mixed_window(MIXED_GAP_MIN + int'($urandom % MIXED_GAP_SPAN)));
  foreach (events[i]) begin
    $display("tb_top_link: cycle %0d event %s, %s traffic", cycle, mixed_event_name(events[i]),
             mixed_bursty ? "bursty" : "uniform");
    if (events[i] != MIXED_NOISE && events[i] != MIXED_PATH_DOWN) mixed_sample(events[i], 0);
    case (events[i])
      MIXED_NOISE: mixed_noise();
      MIXED_OVERFLOW: mixed_overflow();
      MIXED_LOST_ACK: mixed_lost_ack();
      MIXED_PATH_DOWN: mixed_path_down();
      MIXED_PARK: mixed_park();
      default: mixed_reset();
    endcase
    mixed_events_done[events[i]]++;

    // New traffic and backpressure between events
    mixed_lines();
    mixed_pick_traffic();
    mixed_run(mixed_window(MIXED_GAP_MIN + int'($urandom % MIXED_GAP_SPAN)));
  end

  set_all_lines(0.0, 1000, 1000);
  drain("mixed", drained);
  $display("tb_top_link: mixed test ran %0d events and %0d register accesses in %0d cycles",
           MIXED_EVENTS, mixed_register_accesses, cycle);
endtask

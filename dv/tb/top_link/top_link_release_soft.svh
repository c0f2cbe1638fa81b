// Soft results of the bundles other than 0, and escalations that start in one cycle

localparam int RELEASE_SOFT_ROUNDS = 3;
localparam int RELEASE_IDLE_LIMIT = 3000;
localparam int RELEASE_ESCALATION_LIMIT = 1000;
localparam int RELEASE_BURST_ROUNDS = 2;
localparam int RELEASE_BURST_SETTLE = 600;
localparam int RELEASE_RATE_SETTLE = 600;
localparam logic [`TRO_BEAT_W-1:0] RELEASE_MARKER_BEAT = {
  `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
};

// Escalations of one cycle that are sure to reach a soft decoder, with the
// queue and the decoders idle, at the PHY's fastest sustained rate (a block
// every 9 cycles) and at the line rate. A burst of n expects min(n, sure).
// At the fastest rate a hold slot is written again 54 cycles after its block
// started and the verdict comes 25 cycles after the start, so a granted copy
// has about 29 cycles, and copies served one after another fit two of them.
// At the line rate blocks can follow 8 cycles apart and idle cycles can slow
// the first copy, so the specification promises only the first there.
localparam int RELEASE_SURE_FASTEST = 2;
localparam int RELEASE_SURE_LINE = 1;

// Shared beat pattern of the lines into the block

localparam int RELEASE_FASTEST_BEATS = `TRO_BLOCK_BEATS;
localparam int RELEASE_FASTEST_CYCLES = `TRO_BLOCK_BEATS + 1;

int release_pace_beats = 0;
int release_pace_cycles = 0;
int release_pace_serial = 0;
int release_pace_fills = 0;

// Every line into the block takes beats in the same cycles from one pattern,
// and with no lane skew and the partners' streams started together at reset,
// the paths' blocks start in the same cycles. A setting changes at a rising
// edge so that every path takes it at the same falling edge.
task automatic release_pace(input int beats, input int cycles);
  @(posedge clk);
  release_pace_beats  = beats;
  release_pace_cycles = cycles;
  release_pace_serial++;
endtask

// A beat in the pattern's next empty cycle moves the blocks one beat against
// the pattern
task automatic release_pace_fill();
  @(posedge clk);
  release_pace_fills++;
endtask

for (genvar p = 0; p < PATHS; p++) begin : g_release_pace
  int applied = 0;
  int fills = 0;
  int credit = 0;

  always @(negedge clk) begin
    if (release_pace_serial != applied) begin
      applied = release_pace_serial;
      credit  = 0;
      if (release_pace_cycles == 0) g_path[p].u_up.u_lanes.valid_permille = valid_up[p];
    end
    if (release_pace_cycles != 0) begin
      credit += release_pace_beats;
      if (credit >= release_pace_cycles) begin
        credit -= release_pace_cycles;
        g_path[p].u_up.u_lanes.valid_permille = 1000;
      end else if (release_pace_fills != fills) begin
        fills = release_pace_fills;
        g_path[p].u_up.u_lanes.valid_permille = 1000;
      end else begin
        g_path[p].u_up.u_lanes.valid_permille = 0;
      end
    end
  end
end

// Soft-damaged blocks at the block's receive port

for (genvar p = 0; p < PATHS; p++) begin : g_release_port
  int position = -1;
  longint started = 0;
  bit damaged = 1'b0;
  int soft_blocks = 0;
  longint soft_start = -1;
  int gap = 0;
  int last_gap = 0;
  int soft_gap = 0;

  // Position counts data beats after the last marker, -1 before one. Gap is
  // the beats of the block before its first empty cycle, all of them when
  // it has none.
  always @(posedge clk) begin
    if (s_rx_valid[p]) begin
      if (s_rx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W] == RELEASE_MARKER_BEAT) begin
        position = 0;
      end else if (position >= 0) begin
        if (position % `TRO_BLOCK_BEATS == 0) begin
          started = cycle;
          damaged = 1'b0;
          gap = `TRO_BLOCK_BEATS;
        end
        if (s_rx_rel[p*`TRO_BEAT_REL_W+:`TRO_BEAT_REL_W] != '1) damaged = 1'b1;
        if (position % `TRO_BLOCK_BEATS == `TRO_BLOCK_BEATS - 1) last_gap = gap;
        if (position % `TRO_BLOCK_BEATS == `TRO_BLOCK_BEATS - 1 && damaged) begin
          soft_blocks++;
          soft_start = started;
          soft_gap = gap;
        end
        position++;
        if (position == `TRO_AM_DATA_BEATS) position = -1;
      end
    end else if (position > 0 && position % `TRO_BLOCK_BEATS != 0 && gap == `TRO_BLOCK_BEATS) begin
      gap = position % `TRO_BLOCK_BEATS;
    end
  end
end

`define RELEASE_PORT(p) p: begin count = g_release_port[p].soft_blocks; start = g_release_port[p].soft_start; end

task automatic release_soft_seen(input int p, output int count, output longint start);
  case (p)
    `RELEASE_PORT(0)
    `RELEASE_PORT(1)
    `RELEASE_PORT(2)
    `RELEASE_PORT(3)
    `RELEASE_PORT(4)
    `RELEASE_PORT(5)
    `RELEASE_PORT(6)
    default: begin
      count = g_release_port[7].soft_blocks;
      start = g_release_port[7].soft_start;
    end
  endcase
endtask

`undef RELEASE_PORT

// Moves path 0's blocks, and with them every path's, until the line's empty
// cycle falls after the wanted beat
task automatic release_pace_phase(input int wanted);
  for (int step = 0; step < RELEASE_FASTEST_CYCLES && g_release_port[0].last_gap != wanted; step++) begin
    release_pace_fill();
    run_cycles(3 * RELEASE_FASTEST_CYCLES);
  end
  check(g_release_port[0].last_gap == wanted, $sformatf(
        "path 0's blocks keep their empty cycle after beat %0d, not %0d",
        g_release_port[0].last_gap, wanted));
endtask

// Queue and decoders idle

task automatic release_wait_idle(input string phase, output bit idle);
  int waited;
  int pending;
  logic [31:0] value;
  waited = 0;
  idle = 1'b0;
  while (!idle && waited < RELEASE_IDLE_LIMIT) begin
    pending = 0;
    for (int p = 0; p < PATHS; p++) begin
      if (!path_used[p]) continue;
      reg_read(closure_path_queue_reg(p), value);
      pending += path_field(value, 0, 3);
    end
    reg_read(CLOSURE_ESC_STATUS, value);
    pending += path_field(value, 0, 3);
    for (int d = 0; d < `TRO_SOFT_DECODERS; d++) begin
      reg_read(closure_soft_status_reg(d), value);
      pending += int'(value[0]);
    end
    idle = pending == 0;
    if (!idle) begin
      run_cycles(16);
      waited += 16;
    end
  end
  check(idle, $sformatf("%s: escalations still pending or the queue busy after %0d cycles", phase,
                        RELEASE_IDLE_LIMIT));
endtask

typedef struct {
  int escalated[PATHS];
  int soft_ok[PATHS];
  int soft_fail[PATHS];
  int overflow[PATHS];
  int refused;
} release_counts_t;

task automatic release_read_counts(output release_counts_t counts);
  logic [31:0] refused;
  for (int p = 0; p < PATHS; p++) begin
    counts.escalated[p] = 0;
    counts.soft_ok[p] = 0;
    counts.soft_fail[p] = 0;
    counts.overflow[p] = 0;
    if (!path_used[p]) continue;
    read_counter(p, CNT_ESCALATED, counts.escalated[p]);
    read_counter(p, CNT_SOFT_OK, counts.soft_ok[p]);
    read_counter(p, CNT_SOFT_FAIL, counts.soft_fail[p]);
    read_counter(p, CNT_OVERFLOW, counts.overflow[p]);
  end
  reg_read(CLOSURE_ESC_REFUSED, refused);
  counts.refused = int'(refused);
endtask

// Every escalation of a path has ended once nothing is pending
task automatic release_check_ends(input string phase, input release_counts_t counts);
  for (int p = 0; p < PATHS; p++) begin
    if (!path_used[p]) continue;
    check(counts.escalated[p] == counts.soft_ok[p] + counts.soft_fail[p] + counts.overflow[p],
          $sformatf("%s: path %0d counted %0d escalations and %0d soft results, %0d soft failures and %0d overflows",
                    phase, p, counts.escalated[p], counts.soft_ok[p], counts.soft_fail[p],
                    counts.overflow[p]));
  end
endtask

// Soft results of a bundle other than 0

function automatic int release_soft_first_path(input int b);
  case (b)
    1: return 6;
    2: return 2;
    default: return 4;
  endcase
endfunction

// The bundle's two paths are the only ones of the block, brought up from
// reset, and its first soft results are decoded one at a time
task automatic release_soft_bundle(input int b);
  bit up;
  bit drained;
  bit reached;
  bit idle;
  int first;
  int path;
  int flits_rx;
  int duplicates;
  int escalated;
  int soft_ok;
  int soft_fail;
  int overflow;
  string phase;
  release_counts_t counts;
  first = release_soft_first_path(b);
  phase = $sformatf("bundle %0d on paths %0d and %0d", b, first, first + 1);
  clear_layout();
  add_path(first, b, 0);
  add_path(first + 1, b, 1);
  route_over_bundles();
  soft_start(up);
  if (!up) return;
  soft_load(b, SOFT_SQUARE);
  set_traffic(1'b1, 4, 500);
  run_cycles(1000);

  for (int round = 0; round < RELEASE_SOFT_ROUNDS; round++) begin
    path = first + round % 2;
    `ON_PARTNER(b, request_loss(LOSS_DATA, round % 2, ANY, ANY, ANY, DAMAGE_SOFT))
    soft_wait_counter(path, CNT_SOFT_OK, round / 2 + 1, reached);
    if (!reached) break;
    $display("tb_top_link: %s: cycle %0d soft result %0d counted on path %0d", phase, cycle, round,
             path);
    run_cycles(300);
  end
  drain(phase, drained);
  release_wait_idle(phase, idle);

  release_read_counts(counts);
  release_check_ends(phase, counts);
  escalated = 0;
  soft_ok = 0;
  soft_fail = 0;
  overflow = 0;
  for (int p = 0; p < PATHS; p++) begin
    escalated += counts.escalated[p];
    soft_ok += counts.soft_ok[p];
    soft_fail += counts.soft_fail[p];
    overflow += counts.overflow[p];
  end
  check(soft_damages_of(b) == RELEASE_SOFT_ROUNDS && soft_escalations_of(b) == RELEASE_SOFT_ROUNDS,
        $sformatf("%s: the partner damaged %0d blocks, %0d failing hard decoding, for %0d rounds",
                  phase, soft_damages_of(b), soft_escalations_of(b), RELEASE_SOFT_ROUNDS));
  check(escalated == RELEASE_SOFT_ROUNDS && soft_ok == RELEASE_SOFT_ROUNDS && soft_fail == 0 &&
            overflow == 0, $sformatf(
        "%s: %0d escalations ended with %0d soft results, %0d soft failures and %0d overflows, expected %0d results",
        phase, escalated, soft_ok, soft_fail, overflow, RELEASE_SOFT_ROUNDS));
  sum_counter(CNT_FLIT_RX, flits_rx);
  soft_sum_bundles(BCNT_DUPLICATE, duplicates);
  check(flits_rx == u_scoreboard.sent && duplicates == 0, $sformatf(
        "%s: %0d flits stored and %0d duplicates for %0d sent", phase, flits_rx, duplicates,
        u_scoreboard.sent));
  check(pt_replays[b] == 0 && naks_received_of(b) == 0 && pt_timeouts[b] == 0, $sformatf(
        "%s: the partner replayed %0d flits after %0d NAKs and %0d timeouts", phase, pt_replays[b],
        naks_received_of(b), pt_timeouts[b]));
endtask

// The scoreboard starts again with every reset, so its result for a placement
// is taken before the next one. A reset in the time step of a rising edge
// races the gated clocks, so the next one starts at a falling edge.
task automatic release_soft_other_bundle();
  watchdog_limit = 90000;
  for (int b = 1; b < BUNDLES; b++) begin
    if (b > 1) begin
      u_scoreboard.final_check();
      check(u_scoreboard.failed == 0 && u_scoreboard.delivered > 0, $sformatf(
            "bundle %0d: scoreboard found %0d errors in %0d deliveries", b - 1,
            u_scoreboard.failed, u_scoreboard.delivered));
      @(negedge clk);
    end
    release_soft_bundle(b);
  end
endtask

// A burst of escalations in one cycle

// Position 0 of the first size bundles, paths 0, 2, 4 and 6
task automatic release_burst(input int size, input int sure, input string phase);
  bit idle;
  bit seen;
  int waited;
  int count;
  int decoded;
  int lost;
  int expected;
  int naks_before[BUNDLES];
  int soft_before[PATHS];
  int escalated;
  int overflow;
  longint start_cycle;
  longint starts[PATHS];
  string line;
  release_counts_t first;
  release_counts_t last;
  release_wait_idle({phase, ": before the burst"}, idle);
  if (!idle) return;
  release_read_counts(first);
  for (int b = 0; b < BUNDLES; b++) naks_before[b] = naks_received_of(b);
  for (int p = 0; p < PATHS; p++) release_soft_seen(p, soft_before[p], start_cycle);

  // Requests at a falling edge reach every partner before its next block
  @(negedge clk);
  for (int b = 0; b < size; b++) `ON_PARTNER(b, request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT))
  waited = 0;
  seen = 1'b0;
  while (!seen && waited < RELEASE_ESCALATION_LIMIT) begin
    @(posedge clk);
    waited++;
    seen = 1'b1;
    for (int b = 0; b < size; b++) begin
      release_soft_seen(2 * b, count, starts[2*b]);
      if (count == soft_before[2*b]) seen = 1'b0;
    end
  end
  check(seen, $sformatf("%s: soft-damaged blocks not all seen at the block within %0d cycles",
                        phase, RELEASE_ESCALATION_LIMIT));
  if (!seen) return;
  line = "";
  for (int b = 0; b < size; b++) line = {line, $sformatf(" %0d (path %0d)", starts[2*b], 2 * b)};
  $display("tb_top_link: %s: soft-damaged blocks start at cycles%s, first empty cycle after beat %0d of %0d",
           phase, line, g_release_port[0].soft_gap, `TRO_BLOCK_BEATS);
  for (int b = 1; b < size; b++)
    check(starts[2*b] == starts[0], $sformatf(
          "%s: block of path %0d starts at cycle %0d, path 0's at %0d", phase, 2 * b,
          starts[2*b], starts[0]));

  release_wait_idle({phase, ": after the burst"}, idle);
  run_cycles(RELEASE_BURST_SETTLE);
  release_read_counts(last);
  release_check_ends(phase, last);

  decoded = 0;
  lost = 0;
  for (int p = 0; p < PATHS; p++) begin
    escalated = last.escalated[p] - first.escalated[p];
    overflow = last.overflow[p] - first.overflow[p];
    check(escalated == (p % 2 == 0 && p / 2 < size ? 1 : 0), $sformatf(
          "%s: %0d escalations on path %0d", phase, escalated, p));
    check(last.soft_fail[p] == first.soft_fail[p], $sformatf(
          "%s: %0d soft failures on path %0d for a pattern the soft decoder recovers", phase,
          last.soft_fail[p] - first.soft_fail[p], p));
    decoded += last.soft_ok[p] - first.soft_ok[p];
    lost += overflow;
  end
  for (int b = 0; b < BUNDLES; b++) begin
    overflow = last.overflow[2*b] - first.overflow[2*b] + last.overflow[2*b+1] -
        first.overflow[2*b+1];
    check(naks_received_of(b) - naks_before[b] == overflow, $sformatf(
          "%s: bundle %0d lost %0d copies, its partner got %0d NAKs", phase, b, overflow,
          naks_received_of(b) - naks_before[b]));
  end
  expected = size < sure ? size : sure;
  $display("top_link: %s: %0d escalations in one cycle, %0d decoded and %0d lost (expected at least %0d decoded), ESC_REFUSED %0d to %0d",
           phase, size, decoded, lost, expected, first.refused, last.refused);
  check(decoded >= expected, $sformatf(
        "%s: %0d of %0d escalations of one cycle decoded, expected at least %0d", phase, decoded,
        size, expected));
  check(last.refused == first.refused, $sformatf(
        "%s: %0d escalations refused with %0d queue entries free", phase,
        last.refused - first.refused, `TRO_ESC_ENTRIES));
endtask

// At the fastest rate every block holds the line's one empty cycle of nine
// after one of its eight beats, and each burst there is set to another
task automatic release_escalation_burst();
  bit up;
  bit drained;
  clear_layout();
  for (int p = 0; p < PATHS; p++) add_path(p, p / 2, p % 2);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(0);
  release_pace(RELEASE_FASTEST_BEATS, RELEASE_FASTEST_CYCLES);
  watchdog_limit = 120000;
  start("bring-up", up);
  if (!up) return;
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
  for (int b = 0; b < BUNDLES; b++) soft_load(b, SOFT_SQUARE);
  set_traffic(1'b1, 0, 500);
  run_cycles(1000);

  for (int beat = 1; beat <= RELEASE_FASTEST_BEATS; beat++) begin
    release_pace_phase(beat);
    release_burst(3, RELEASE_SURE_FASTEST, $sformatf("three at the fastest rate, empty cycle after beat %0d", beat));
  end
  for (int beat = 1; beat <= RELEASE_FASTEST_BEATS; beat++) begin
    release_pace_phase(beat);
    release_burst(4, RELEASE_SURE_FASTEST, $sformatf("four at the fastest rate, empty cycle after beat %0d", beat));
  end

  release_pace(LINE_RATE_PERMILLE, 1000);
  run_cycles(RELEASE_RATE_SETTLE);
  for (int round = 0; round < RELEASE_BURST_ROUNDS; round++) begin
    release_burst(3, RELEASE_SURE_LINE, $sformatf("three at the line rate, round %0d", round));
    release_burst(4, RELEASE_SURE_LINE, $sformatf("four at the line rate, round %0d", round));
  end

  release_pace(RELEASE_FASTEST_BEATS, RELEASE_FASTEST_CYCLES);
  run_cycles(RELEASE_RATE_SETTLE);
  for (int round = 0; round < RELEASE_BURST_ROUNDS; round++) begin
    release_burst(1, RELEASE_SURE_FASTEST, $sformatf("one at the fastest rate, round %0d", round));
    release_burst(2, RELEASE_SURE_FASTEST, $sformatf("two at the fastest rate, round %0d", round));
  end
  drain("escalation burst", drained);
endtask

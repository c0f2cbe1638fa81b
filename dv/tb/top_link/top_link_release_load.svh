// Runs of escalating blocks on four paths, and a copy abandoned during the
// load of an earlier copy of its burst

localparam int RELEASE_LOAD_PATHS = 4;
localparam int RELEASE_LOAD_BLOCKS = 6;
localparam int RELEASE_LOAD_TRIES = 12;
localparam real RELEASE_LOAD_BER_LOW = 0.02;
localparam real RELEASE_LOAD_BER_HIGH = 0.04;
localparam int RELEASE_LOAD_WINDOW_LIMIT = 400;
localparam int RELEASE_LOAD_VERDICT_LIMIT = 400;
localparam int RELEASE_LOAD_SETTLE = 400;
localparam int RELEASE_LOAD_WATCHDOG = 150000;
localparam logic [PATHS-1:0] RELEASE_LOAD_MASK = PATHS'((1 << RELEASE_LOAD_PATHS) - 1);

// Block spacing of each try, in cycles for the eight beats of a block
function automatic int release_load_spacing(input int try_index);
  return 10 + try_index % 3;
endfunction

// The beat that partner path index of bundle b presents to its line, -1 for
// a marker or nothing
`define RELEASE_LOAD_BEAT(b) \
  b: begin \
    if (!`PARTNER(b).tx_presented[index] || `PARTNER(b).tx_position[index] == 0 || \
        !`PARTNER(b).tx_block_valid[index]) return -1; \
    return `PARTNER(b).tx_beat[index]; \
  end

function automatic int release_load_presented(input int b, input int index);
  case (b)
    `RELEASE_LOAD_BEAT(0)
    `RELEASE_LOAD_BEAT(1)
    `RELEASE_LOAD_BEAT(2)
    default: begin
      if (!`PARTNER(3).tx_presented[index] || `PARTNER(3).tx_position[index] == 0 ||
          !`PARTNER(3).tx_block_valid[index])
        return -1;
      return `PARTNER(3).tx_beat[index];
    end
  endcase
endfunction

`undef RELEASE_LOAD_BEAT

// Data flits a partner has built, new and replayed
function automatic int release_load_data_built(input int b);
  case (b)
    0: return `PARTNER(0).flits_sent[0] + `PARTNER(0).flits_sent[1] + `PARTNER(0).replays_sent;
    1: return `PARTNER(1).flits_sent[0] + `PARTNER(1).flits_sent[1] + `PARTNER(1).replays_sent;
    2: return `PARTNER(2).flits_sent[0] + `PARTNER(2).flits_sent[1] + `PARTNER(2).replays_sent;
    default:
    return `PARTNER(3).flits_sent[0] + `PARTNER(3).flits_sent[1] + `PARTNER(3).replays_sent;
  endcase
endfunction

// Noise window on the line into the block. Once armed, the raw BER goes up at
// the falling edge at which the partner shows the last beat of a block, and
// back to zero at the last beat of the window's last block. The line draws a
// beat's noise when it takes the beat before, so the window holds whole blocks.
// The partner builds a block as it shows its first beat, so the data flits it
// builds between the two edges are those of the window on its paths.
real release_load_ber = 0.0;
int release_load_armed = 0;

for (genvar p = 0; p < RELEASE_LOAD_PATHS; p++) begin : g_release_load
  int left = 0;
  bit on = 1'b0;
  bit at_last = 1'b0;
  longint started = -1;
  int data_before = 0;
  int data_after = 0;

  always @(negedge clk) begin
    bit last;
    last = release_load_presented(wire_bundle[p], wire_index[p]) == `TRO_BLOCK_BEATS - 1;
    if (release_load_armed != 0 && left == 0 && !on) begin
      left = release_load_armed;
      started = -1;
    end
    if (last && !at_last && left > 0) begin
      if (!on) begin
        g_path[p].u_up.set_ber(release_load_ber);
        on = 1'b1;
        started = cycle;
        data_before = release_load_data_built(wire_bundle[p]);
      end else begin
        left--;
        if (left == 0) begin
          g_path[p].u_up.set_ber(0.0);
          on = 1'b0;
          data_after = release_load_data_built(wire_bundle[p]);
        end
      end
    end
    at_last = last;
  end
end

`define RELEASE_LOAD_STATE(p) \
  p: begin \
    left = g_release_load[p].left; \
    started = g_release_load[p].started; \
    data = g_release_load[p].data_after - g_release_load[p].data_before; \
  end

task automatic release_load_window(input int p, output int left, output longint started,
                                   output int data);
  case (p)
    `RELEASE_LOAD_STATE(0)
    `RELEASE_LOAD_STATE(1)
    `RELEASE_LOAD_STATE(2)
    default: begin
      left = g_release_load[3].left;
      started = g_release_load[3].started;
      data = g_release_load[3].data_after - g_release_load[3].data_before;
    end
  endcase
endtask

`undef RELEASE_LOAD_STATE

function automatic int sum_of_paths(input int values[PATHS]);
  int total;
  total = 0;
  for (int p = 0; p < PATHS; p++) total += values[p];
  return total;
endfunction

// One try: six escalating blocks on each of paths 0 to 3 from an idle queue.
// Reached is set when every block of the window was a data flit and a copy of
// the first burst was abandoned while the load of a copy of that burst with a
// higher path number, which had the write port before it, was running.
task automatic release_load_try(input int try_index, input real ber, output bit reached);
  bit idle;
  bit done;
  int waited;
  int left;
  int grants_before;
  int aborts_before;
  int first_grant;
  int escalated;
  longint started[RELEASE_LOAD_PATHS];
  int data[RELEASE_LOAD_PATHS];
  bit all_data;
  string phase;
  release_counts_t first;
  release_counts_t last;
  reached = 1'b0;
  phase = $sformatf("try %0d, raw BER %0.3f, a block every %0d cycles", try_index, ber,
                    release_load_spacing(try_index));
  release_wait_idle({phase, ": before the window"}, idle);
  if (!idle) return;
  release_read_counts(first);
  grants_before = tro_esc_load_pkg::grant_cycles.size();
  aborts_before = tro_esc_load_pkg::abort_cycles.size();

  @(posedge clk);
  release_load_ber = ber;
  release_load_armed = RELEASE_LOAD_BLOCKS;
  @(negedge clk);
  @(posedge clk);
  release_load_armed = 0;
  waited = 0;
  done = 1'b0;
  while (!done && waited < RELEASE_LOAD_WINDOW_LIMIT) begin
    @(posedge clk);
    waited++;
    done = 1'b1;
    for (int p = 0; p < RELEASE_LOAD_PATHS; p++) begin
      release_load_window(p, left, started[p], data[p]);
      if (left != 0) done = 1'b0;
    end
  end
  check(done, $sformatf("%s: noise window not over within %0d cycles", phase,
                        RELEASE_LOAD_WINDOW_LIMIT));
  if (!done) return;
  for (int p = 1; p < RELEASE_LOAD_PATHS; p++)
    check(started[p] == started[0], $sformatf(
          "%s: noise on path %0d from cycle %0d, on path 0 from %0d", phase, p, started[p],
          started[0]));

  // Each bundle's two paths share one window
  all_data = 1'b1;
  for (int p = 0; p < RELEASE_LOAD_PATHS; p += 2)
    if (data[p] != 2 * RELEASE_LOAD_BLOCKS) all_data = 1'b0;

  // The last verdicts come after the window, so the escalations are counted
  // before the queue is watched for idle
  waited = 0;
  done = 1'b0;
  while (!done && waited < RELEASE_LOAD_VERDICT_LIMIT) begin
    run_cycles(16);
    waited += 16;
    done = 1'b1;
    for (int p = 0; p < RELEASE_LOAD_PATHS; p++) begin
      read_counter(p, CNT_ESCALATED, escalated);
      if (escalated - first.escalated[p] < RELEASE_LOAD_BLOCKS) done = 1'b0;
    end
  end
  release_wait_idle({phase, ": after the window"}, idle);
  run_cycles(RELEASE_LOAD_SETTLE);
  release_read_counts(last);
  release_check_ends(phase, last);
  for (int p = 0; p < RELEASE_LOAD_PATHS; p++) begin
    escalated = last.escalated[p] - first.escalated[p];
    check(escalated == RELEASE_LOAD_BLOCKS, $sformatf(
          "%s: %0d escalations on path %0d for %0d noisy blocks", phase, escalated, p,
          RELEASE_LOAD_BLOCKS));
  end

  // The window's first requests come in one cycle and find the queue idle
  first_grant = grants_before;
  check(tro_esc_load_pkg::grant_cycles.size() > first_grant &&
            tro_esc_load_pkg::grant_paths[first_grant] == RELEASE_LOAD_MASK &&
            tro_esc_load_pkg::refuse_paths[first_grant] == '0, $sformatf(
        "%s: the first requests of the window were not paths 0 to 3 all granted in one cycle",
        phase));
  if (tro_esc_load_pkg::grant_cycles.size() <= first_grant) return;

  for (int i = aborts_before; i < tro_esc_load_pkg::abort_cycles.size(); i++) begin
    $display("tb_top_link: %s: cycle %0d copy of path %0d abandoned after %0d beats of path %0d's load, both granted in cycle %0d",
             phase, tro_esc_load_pkg::abort_cycles[i], tro_esc_load_pkg::abort_paths[i],
             tro_esc_load_pkg::abort_load_taken[i], tro_esc_load_pkg::abort_load_paths[i],
             tro_esc_load_pkg::abort_grant_cycles[i]);
    if (all_data &&
        tro_esc_load_pkg::abort_grant_cycles[i] == tro_esc_load_pkg::grant_cycles[first_grant] &&
        tro_esc_load_pkg::abort_paths[i] < tro_esc_load_pkg::abort_load_paths[i])
      reached = 1'b1;
  end
  $display("top_link: %s: %0d and %0d data flits in the window of bundles 0 and 1, %0d escalations, %0d soft results, %0d soft failures, %0d overflows, ESC_REFUSED %0d to %0d%s",
           phase, data[0], data[2], sum_of_paths(last.escalated) - sum_of_paths(first.escalated),
           sum_of_paths(last.soft_ok) - sum_of_paths(first.soft_ok),
           sum_of_paths(last.soft_fail) - sum_of_paths(first.soft_fail),
           sum_of_paths(last.overflow) - sum_of_paths(first.overflow), first.refused, last.refused,
           reached ? ", a copy abandoned during an earlier copy's load" : "");
endtask

// Bundles 0 and 1 on paths 0 to 3 with full traffic, no lane skew and every
// line into the block on one shared beat pattern, so the four paths' blocks
// start in the same cycles. Each try moves the blocks one beat against the
// pattern and takes the next spacing and a raw BER from 2% to 4%.
task automatic release_escalation_load();
  bit up;
  bit drained;
  bit reached;
  int tries_reached;
  real ber;
  clear_layout();
  for (int p = 0; p < RELEASE_LOAD_PATHS; p++) add_path(p, p / 2, p % 2);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(0);
  release_pace(RELEASE_FASTEST_BEATS, release_load_spacing(0));
  watchdog_limit = longint'(RELEASE_LOAD_WATCHDOG);
  start("bring-up", up);
  if (!up) return;
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
  set_traffic(1'b1, 0, 500);
  run_cycles(1000);

  tries_reached = 0;
  for (int try_index = 0; try_index < RELEASE_LOAD_TRIES; try_index++) begin
    ber = RELEASE_LOAD_BER_LOW +
        (RELEASE_LOAD_BER_HIGH - RELEASE_LOAD_BER_LOW) * try_index / (RELEASE_LOAD_TRIES - 1);
    if (try_index != 0) begin
      release_pace(RELEASE_FASTEST_BEATS, release_load_spacing(try_index));
      release_pace_fill();
    end
    release_load_try(try_index, ber, reached);
    if (reached) tries_reached++;
  end
  $display("top_link: a copy abandoned during an earlier copy's load in %0d of %0d tries",
           tries_reached, RELEASE_LOAD_TRIES);
  check(tries_reached > 0, $sformatf(
        "no try of %0d abandoned a copy while a later-numbered path of its burst loaded",
        RELEASE_LOAD_TRIES));
  drain("escalation load", drained);
endtask

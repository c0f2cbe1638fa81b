// Escalations cut short by a DOWN, and credits of an idle VC after an initialization

// Escalation ends

// Offsets from an escalating block's last beat into the block to the fall of
// its path's power request (DOWN). The sweep runs past both ends of the range
// in which the block's copy into the queue can still be running, and must
// reach every offset of that range with a block that escalated.
localparam int RELEASE_COPY_FIRST = 27;
localparam int RELEASE_COPY_LAST = 38;
localparam int RELEASE_SWEEP_FIRST = 14;
localparam int RELEASE_SWEEP_LAST = 46;
localparam int RELEASE_WRITE_GUESS = 5;
localparam int RELEASE_EVENT_LIMIT = 3000;
localparam int RELEASE_PENDING_LIMIT = 4000;
localparam int RELEASE_TRY_SETTLE = 300;

// Receive silence: CRC-bad control flits before and after the escalating one
// keep the silence timer running, and the limit is set per try
localparam int RELEASE_SILENT_TRIES = 16;
localparam int RELEASE_SILENT_LEAD = 3;
localparam int RELEASE_SILENT_TAIL = 40;
localparam int RELEASE_SILENT_GUESS = 80;
localparam int RELEASE_SILENCE_DEFAULT = 512;

localparam logic [`TRO_BEAT_W-1:0] RELEASE_MARKER = {
  `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
};

typedef struct {
  int escalated;
  int overflow;
  int soft_ok;
  int soft_fail;
} release_ends_t;

// Path 0 as the block receives it, with no lane skew: the last beat of each
// soft-damaged block and the cycle its power request falls (DOWN)
int release_beat = 0;
bit release_damaged = 1'b0;
int release_soft_blocks = 0;
longint release_last_beat = 0;
int release_downs = 0;
longint release_down_at = 0;
logic release_power_q = 1'b0;

always @(posedge clk) begin
  if (s_rx_valid[0]) begin
    if (s_rx_data[0+:`TRO_BEAT_W] == RELEASE_MARKER) begin
      release_beat = 0;
      release_damaged = 1'b0;
    end else begin
      if (s_rx_rel[0+:`TRO_BEAT_REL_W] != '1) release_damaged = 1'b1;
      release_beat++;
      if (release_beat % `TRO_BLOCK_BEATS == 0) begin
        if (release_damaged) begin
          release_soft_blocks++;
          release_last_beat = cycle;
        end
        release_damaged = 1'b0;
      end
    end
  end
  if (release_power_q && !phy_pwr_req[0]) begin
    release_downs++;
    release_down_at = cycle;
  end
  release_power_q = phy_pwr_req[0];
end

task automatic release_read_ends(input int p, output release_ends_t ends);
  read_counter(p, CNT_ESCALATED, ends.escalated);
  read_counter(p, CNT_OVERFLOW, ends.overflow);
  read_counter(p, CNT_SOFT_OK, ends.soft_ok);
  read_counter(p, CNT_SOFT_FAIL, ends.soft_fail);
endtask

task automatic release_wait_pending(input int p, input string what, output bit empty);
  logic [31:0] data;
  int waited;
  waited = 0;
  reg_read(closure_path_queue_reg(p), data);
  while (data[2:0] != 0 && waited < RELEASE_PENDING_LIMIT) begin
    run_cycles(16);
    waited += 16;
    reg_read(closure_path_queue_reg(p), data);
  end
  empty = data[2:0] == 0;
  check(empty, $sformatf("%s: path %0d still has %0d blocks pending after %0d cycles", what, p,
                         data[2:0], RELEASE_PENDING_LIMIT));
endtask

// Every escalation of the try ended once on both paths. Returns the rise of
// path 0's ESCALATED and OVERFLOW, and its ends of every kind.
task automatic release_judge_try(input string what, input release_ends_t earlier[2],
                                 output int escalated, output int overflow, output int ends);
  release_ends_t after;
  int ended;
  bit empty;
  for (int p = 0; p < 2; p++) release_wait_pending(p, what, empty);
  run_cycles(8);
  for (int p = 0; p < 2; p++) begin
    release_read_ends(p, after);
    ended = after.soft_ok - earlier[p].soft_ok + after.soft_fail - earlier[p].soft_fail +
        after.overflow - earlier[p].overflow;
    check(after.escalated - earlier[p].escalated == ended, $sformatf(
          "%s: path %0d ESCALATED +%0d but SOFT_OK +%0d, SOFT_FAIL +%0d and OVERFLOW +%0d; every escalation must end once",
          what, p, after.escalated - earlier[p].escalated, after.soft_ok - earlier[p].soft_ok,
          after.soft_fail - earlier[p].soft_fail, after.overflow - earlier[p].overflow));
    if (p == 0) begin
      escalated = after.escalated - earlier[p].escalated;
      overflow = after.overflow - earlier[p].overflow;
      ends = ended;
    end
  end
endtask

task automatic release_wait_soft_block(input int earlier, input longint limit, output bit seen);
  while (release_soft_blocks == earlier && cycle < limit) @(posedge clk);
  seen = release_soft_blocks > earlier;
endtask

task automatic release_wait_down(input int earlier, input longint limit, output bit down);
  while (release_downs == earlier && cycle < limit) @(posedge clk);
  down = release_downs > earlier;
endtask

// Tally of the tries, and the offsets at which path 0 escalated. A try whose
// copy was cut short by the DOWN ends with an overflow, or with no end at all.
int release_tries;
int release_escalating_tries;
int release_cut;
int release_abandoned;
int release_unended;
bit release_offset_hit[RELEASE_SWEEP_FIRST:RELEASE_SWEEP_LAST];

task automatic release_note_try(input string what, input bit reached, input int offset,
                                input int escalated, input int overflow, input int ends);
  release_tries++;
  if (escalated > 0) release_escalating_tries++;
  if (reached && escalated > 0 && offset >= RELEASE_SWEEP_FIRST && offset <= RELEASE_SWEEP_LAST)
    release_offset_hit[offset] = 1'b1;
  if (escalated > 0 && (overflow > 0 || ends < escalated)) begin
    release_cut++;
    if (overflow > 0) release_abandoned++;
    if (ends < escalated) release_unended++;
  end
  $display("tb_top_link: %s: %s, ESCALATED +%0d, OVERFLOW +%0d, ends +%0d", what,
           reached ? $sformatf("DOWN %0d cycles after the block's last beat", offset) :
                     "DOWN before the damaged block arrived", escalated, overflow, ends);
endtask

// Bundle 0 on paths 0 and 1 without lane skew, so that path 0's beats into the
// block are counted from its markers
task automatic release_two_paths(output bit up);
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, LINE_RATE_PERMILLE, 1000);
  set_all_skews(0);
  start("bring-up", up);
  if (!up) return;
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
endtask

// One escalating data flit on path 0, whose enable is cleared wait_cycles
// after the block's last beat
task automatic release_enable_try(input int wait_cycles, output int offset, output bit reached,
                                  output int escalated, output int overflow,
                                  output int ends);
  release_ends_t earlier[2];
  bit seen;
  bit down;
  bit up;
  int blocks;
  int downs;
  string what;
  what = $sformatf("enable try %0d", release_tries);
  reached = 1'b0;
  offset = 0;
  escalated = 0;
  overflow = 0;
  ends = 0;
  for (int p = 0; p < 2; p++) release_read_ends(p, earlier[p]);
  blocks = release_soft_blocks;
  downs = release_downs;
  `PARTNER(0).request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  release_wait_soft_block(blocks, cycle + longint'(RELEASE_EVENT_LIMIT), seen);
  check(seen, $sformatf("%s: no soft-damaged block reached path 0", what));
  if (!seen) return;

  while (cycle < release_last_beat + longint'(wait_cycles)) @(posedge clk);
  reg_write(reg_path_cfg(0), path_cfg_value(1'b0, 0, 0));
  release_wait_down(downs, cycle + 200, down);
  check(down, $sformatf("%s: path 0 not DOWN after its enable was cleared", what));
  if (!down) return;
  offset = int'(release_down_at - release_last_beat);
  reached = 1'b1;

  release_judge_try(what, earlier, escalated, overflow, ends);
  reg_write(reg_path_cfg(0), path_cfg_value(1'b1, 0, 0));
  wait_until_up($sformatf("%s: path 0 back", what), up);
  run_cycles(RELEASE_TRY_SETTLE);
endtask

// Partner 0 sends only control flits on path 0. The leading ones and those
// after the escalating one fail the CRC, so receive silence takes the path
// DOWN limit cycles after the last good one.
task automatic release_silent_try(input int limit, output int offset, output bit reached,
                                  output int escalated, output int overflow,
                                  output int ends);
  release_ends_t earlier[2];
  bit seen;
  bit down;
  bit up;
  int blocks;
  int downs;
  string what;
  what = $sformatf("silence try %0d, limit %0d", release_tries, limit);
  reached = 1'b0;
  offset = 0;
  escalated = 0;
  overflow = 0;
  ends = 0;
  for (int p = 0; p < 2; p++) release_read_ends(p, earlier[p]);
  blocks = release_soft_blocks;
  downs = release_downs;
  closure_silence_limit(limit);
  `PARTNER(0).silence_limit = RELEASE_SILENCE_DEFAULT;
  repeat (RELEASE_SILENT_LEAD) `PARTNER(0).request_loss(LOSS_CONTROL, 0, ANY, ANY, ANY, DAMAGE_CRC);
  `PARTNER(0).request_loss(LOSS_CONTROL, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  repeat (RELEASE_SILENT_TAIL) `PARTNER(0).request_loss(LOSS_CONTROL, 0, ANY, ANY, ANY, DAMAGE_CRC);
  release_wait_down(downs, cycle + longint'(RELEASE_EVENT_LIMIT), down);
  `PARTNER(0).loss_requests.delete();
  closure_silence_limit(RELEASE_SILENCE_DEFAULT);
  check(down, $sformatf("%s: path 0 not DOWN for receive silence", what));
  if (!down) return;
  seen = release_soft_blocks > blocks;
  offset = int'(release_down_at - release_last_beat);
  reached = seen && offset > 0;

  release_judge_try(what, earlier, escalated, overflow, ends);
  wait_until_up($sformatf("%s: path 0 back", what), up);
  run_cycles(RELEASE_TRY_SETTLE);
endtask

task automatic release_escalation_ends();
  bit up;
  bit drained;
  bit reached;
  int offset;
  int escalated;
  int overflow;
  int ends;
  int latency;
  int wait_cycles;
  int base;
  int limit;
  int target;
  int missing;
  int hits;
  release_ends_t totals;
  watchdog_limit = 400000;
  release_tries = 0;
  for (int o = RELEASE_SWEEP_FIRST; o <= RELEASE_SWEEP_LAST; o++) release_offset_hit[o] = 1'b0;
  release_two_paths(up);
  if (!up) return;
  soft_load(0, SOFT_SQUARE);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);

  // Enable cleared at every offset of the sweep. The first try measures the
  // cycles from the start of the register write to the DOWN.
  release_escalating_tries = 0;
  release_cut = 0;
  release_abandoned = 0;
  release_unended = 0;
  latency = RELEASE_WRITE_GUESS;
  for (target = RELEASE_SWEEP_FIRST; target <= RELEASE_SWEEP_LAST; target++) begin
    wait_cycles = target - latency;
    if (wait_cycles < 1) wait_cycles = 1;
    release_enable_try(wait_cycles, offset, reached, escalated, overflow, ends);
    release_note_try($sformatf("enable try %0d, aimed at %0d", release_tries, target), reached,
                     offset, escalated, overflow, ends);
    if (reached) latency = offset - wait_cycles;
  end
  missing = 0;
  for (int o = RELEASE_COPY_FIRST; o <= RELEASE_COPY_LAST; o++) if (!release_offset_hit[o]) missing++;
  check(missing == 0, $sformatf(
        "%0d offsets from %0d to %0d cycles had no enable try whose block escalated before its path went DOWN",
        missing, RELEASE_COPY_FIRST, RELEASE_COPY_LAST));
  $display("top_link: enable sweep over %0d to %0d cycles: %0d tries, %0d escalated, %0d with the copy cut short by the DOWN (%0d counted as OVERFLOW, %0d never ended)",
           RELEASE_SWEEP_FIRST, RELEASE_SWEEP_LAST, RELEASE_SWEEP_LAST - RELEASE_SWEEP_FIRST + 1,
           release_escalating_tries, release_cut, release_abandoned, release_unended);
  check(release_escalating_tries > 0, "no try of the enable sweep escalated");
  drain("enable sweep", drained);
  if (!drained) return;

  // Receive silence, with the limit moved after each try so that the DOWN
  // lands across the same offsets
  pt_new_flits[0][0] = 1'b0;
  set_traffic(1'b1, 2, 500);
  run_cycles(RELEASE_TRY_SETTLE);
  release_escalating_tries = 0;
  release_cut = 0;
  release_abandoned = 0;
  release_unended = 0;
  for (int o = RELEASE_SWEEP_FIRST; o <= RELEASE_SWEEP_LAST; o++) release_offset_hit[o] = 1'b0;
  base = -1;
  for (int i = 0; i < RELEASE_SILENT_TRIES; i++) begin
    target = RELEASE_SWEEP_FIRST + i * (RELEASE_SWEEP_LAST - RELEASE_SWEEP_FIRST) /
        (RELEASE_SILENT_TRIES - 1);
    limit = base < 0 ? RELEASE_SILENT_GUESS : target + base;
    release_silent_try(limit, offset, reached, escalated, overflow, ends);
    release_note_try($sformatf("silence try %0d, aimed at %0d", release_tries, target), reached,
                     offset, escalated, overflow, ends);
    if (reached) base = limit - offset;
  end
  hits = 0;
  for (int o = RELEASE_COPY_FIRST; o <= RELEASE_COPY_LAST; o++) if (release_offset_hit[o]) hits++;
  $display("top_link: receive silence: %0d tries, %0d escalated, reaching %0d of the offsets from %0d to %0d cycles, %0d with the copy cut short (%0d counted as OVERFLOW, %0d never ended)",
           RELEASE_SILENT_TRIES, release_escalating_tries, hits, RELEASE_COPY_FIRST,
           RELEASE_COPY_LAST, release_cut, release_abandoned, release_unended);
  check(release_escalating_tries > 0 && hits > 0, $sformatf(
        "no silence try went DOWN %0d to %0d cycles after an escalating block", RELEASE_COPY_FIRST,
        RELEASE_COPY_LAST));
  pt_new_flits[0][0] = 1'b1;
  drain("silence sweep", drained);

  // The totals since reset
  for (int p = 0; p < 2; p++) begin
    release_read_ends(p, totals);
    $display("tb_top_link: path %0d: ESCALATED %0d, SOFT_OK %0d, SOFT_FAIL %0d, OVERFLOW %0d", p,
             totals.escalated, totals.soft_ok, totals.soft_fail, totals.overflow);
    check(totals.escalated == totals.soft_ok + totals.soft_fail + totals.overflow, $sformatf(
          "path %0d: ESCALATED %0d, SOFT_OK + SOFT_FAIL + OVERFLOW %0d", p, totals.escalated,
          totals.soft_ok + totals.soft_fail + totals.overflow));
  end
endtask

// Idle credits after an initialization

// Each VC at about 0.08 flits a cycle: a transaction carries 1.03 flits of
// each VC on average with this mix, and takes 13 cycles with its mean gap
localparam int RELEASE_IDLE_GAP = 20;
localparam int RELEASE_IDLE_MIX = 410;
localparam int RELEASE_IDLE_WATCH = 1500;
localparam int RELEASE_IDLE_ROUNDS = 4;

function automatic int release_idle_queued(input int vc);
  return vc == 0 ? `PARTNER(0).request_queue.size() : `PARTNER(0).response_queue.size();
endfunction

// Bundle 0 of two paths busy on both VCs for a while, then the partner stops
// one VC and initializes the bundle. The idle VC's unused credits are
// watched until it carries a flit again.
task automatic release_idle_round(input int round, input int busy_cycles, input int idle);
  int sent[VCS];
  int waited;
  int inits;
  int peak;
  int unused;
  int watched;
  int bound;
  longint acked_at;
  bit answered;
  string what;
  what = $sformatf("round %0d", round);
  for (int vc = 0; vc < VCS; vc++) sent[vc] = `PARTNER(0).flits_sent[vc];
  g_bundle[0].u_source.gap_max = RELEASE_IDLE_GAP;
  g_bundle[0].u_source.response_permille = RELEASE_IDLE_MIX;
  g_bundle[0].u_source.enable = 1'b1;
  run_cycles(busy_cycles);
  $display("tb_top_link: %s: the partner sent %0.3f request and %0.3f response flits a cycle over %0d cycles",
           what, real'(`PARTNER(0).flits_sent[0] - sent[0]) / busy_cycles,
           real'(`PARTNER(0).flits_sent[1] - sent[1]) / busy_cycles, busy_cycles);
  check(`PARTNER(0).flits_sent[idle] > sent[idle], $sformatf(
        "%s: VC %0d carried nothing before the initialization", what, idle));

  // The idle VC's last flit leaves the partner before the initialization
  g_bundle[0].u_source.response_permille = idle == 1 ? 0 : 1000;
  waited = 0;
  while ((release_idle_queued(idle) != 0 || (flit_valid[0] && int'(flit_vc[0]) == idle)) &&
         waited < RELEASE_EVENT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  check(waited < RELEASE_EVENT_LIMIT, $sformatf("%s: VC %0d flits still queued at the partner", what,
                                                idle));

  inits = `PARTNER(0).initializations;
  u_scoreboard.allow_initialization_loss();
  `PARTNER(0).request_initialization();
  waited = 0;
  while (`PARTNER(0).requesting && waited < RELEASE_EVENT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  answered = !`PARTNER(0).requesting;
  acked_at = cycle;
  check(`PARTNER(0).initializations == inits + 1 && answered, $sformatf(
        "%s: the partner initialized %0d times and was %s", what,
        `PARTNER(0).initializations - inits, answered ? "answered" : "never answered"));
  if (!answered) return;

  // The partner's view, credit limit less next BSN, read at the falling edge
  peak = 0;
  watched = 0;
  bound = `PARTNER(0).idle_credit_bound();
  while (watched < RELEASE_IDLE_WATCH) begin
    @(negedge clk);
    if (`PARTNER(0).next_bsn[idle] != 0) break;
    unused = int'(`TRO_BSN_W'(`PARTNER(0).credit_limit[idle] - `PARTNER(0).next_bsn[idle]));
    if (unused > peak) peak = unused;
    watched++;
  end
  $display("tb_top_link: %s: after %0d busy cycles the initialization was answered at cycle %0d; VC %0d then idle for %0d cycles with at most %0d unused credits, bound %0d",
           what, busy_cycles, acked_at, idle, watched, peak, bound);
  check(peak > 0, $sformatf("%s: VC %0d got no credit after the initialization", what, idle));
  check(peak <= bound, $sformatf(
        "%s: VC %0d idle since the initialization held %0d unused credits, above max(R, 17) = %0d",
        what, idle, peak, bound));
  @(posedge clk);
endtask

task automatic release_idle_credits();
  bit up;
  bit drained;
  int lengths[RELEASE_IDLE_ROUNDS];
  watchdog_limit = 80000;
  lengths = '{800, 800, 400, 1600};
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, LINE_RATE_PERMILLE, 1000);
  set_all_skews(4);
  start("bring-up", up);
  if (!up) return;
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
  for (int round = 0; round < RELEASE_IDLE_ROUNDS; round++)
    release_idle_round(round, lengths[round], round % 2 == 0 ? 1 : 0);
  set_traffic(1'b1, RELEASE_IDLE_GAP, RELEASE_IDLE_MIX);
  run_cycles(1000);
  drain("idle credits", drained);
endtask

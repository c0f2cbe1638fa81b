// A replay timeout of path 0 just before an initialization's flush

localparam int RELEASE_TIMEOUT_ROUNDS = 40;
localparam longint RELEASE_TIMEOUT_REPLAY = 300;
localparam int RELEASE_TIMEOUT_GAP = 20;
localparam int RELEASE_TIMEOUT_RESPONSES = 410;
localparam int RELEASE_TIMEOUT_WARMUP = 1500;

// Records of path 0 that were already on their way reach the block well
// within this, since the bench's round trip is under 100 cycles
localparam longint RELEASE_TIMEOUT_RECORDS_OUT = 150;

// Flush minus expiry aimed at, one value a round in a scrambled order. A
// flit waits in link transmit for a few cycles, so the flush must follow
// the expiry closely to drop one whose entry the expiry closed. A read of
// the timeout counter takes about four cycles, so a rise is seen between
// reads only with a few cycles more.
localparam longint RELEASE_TIMEOUT_OFFSET_MIN = -2;
localparam int RELEASE_TIMEOUT_OFFSETS = 10;
localparam int RELEASE_TIMEOUT_OFFSET_STEP = 3;

// Gaps on the lines into the block on paths 0 and 1 move the arrivals of
// partner 0's blocks, which bring the last record of path 0 and the INIT,
// against the block times of path 0. Without them the flush falls at the
// same few cycles of a block time in every round.
localparam int RELEASE_TIMEOUT_VALID = 950;

// First guesses of the request-to-flush time and of the expiry against the
// timer start seen at link transmit, both learned from the rounds
localparam longint RELEASE_TIMEOUT_LEAD_GUESS = 85;
localparam longint RELEASE_TIMEOUT_CORRECTION_GUESS = 0;
localparam longint RELEASE_TIMEOUT_FREEZE = 80;

// Link transmit drops every flit it holds at the flush except a data frame
// that has started, whose beat 0 is offered by the next cycle. New flits
// follow only once the bundle runs again, tens of cycles later.
localparam longint RELEASE_TIMEOUT_STARTED = 4;

localparam longint RELEASE_TIMEOUT_ROUND_LIMIT = 1200;
localparam longint RELEASE_TIMEOUT_POLL_AFTER = 16;
localparam int RELEASE_TIMEOUT_DATA_LIMIT = 2000;

// The block's guard of 1,024 cycles starts when answering ends, a few tens
// of cycles after the flush, and the next INIT comes at least 150 cycles
// into the next round
localparam longint RELEASE_TIMEOUT_SPACING = 1000;

typedef struct {
  longint started;
  longint ended;
  int value;
} release_timeout_sample_t;

function automatic longint release_timeout_now();
  return longint'($time) / (2 * HALF_PERIOD);
endfunction

function automatic longint release_timeout_cycle(input longint at);
  return at / (2 * HALF_PERIOD);
endfunction

task automatic release_timeout_records(input bit cut);
  `PARTNER(0).record_left_out[0] = cut;
  `PARTNER(0).control_lost[0] = cut;
  `PARTNER(0).control_lost[1] = cut;
endtask

// Bundle 0 on paths 0 and 1, bundle 1 on paths 2 and 3, traffic across at
// about 0.075 flits a cycle per VC each way, and REPLAY_TIMEOUT at 300. In
// each round partner 0 keeps path 0's records from the block: its headers
// carry position 1's record alone, and its control flits on both paths go
// out with a bad CRC. Path 0's replay timer then expires 300 cycles after
// its oldest open entry last changed, which link transmit's PSN_LOW shows.
// The partner requests an initialization timed so that the flush comes an
// offset after that expiry, and its control flits, which carry the INIT
// once its data stops, get through again. The offsets sweep across the few
// cycles in which a flit taken by link transmit waits for its block, so in
// some rounds the expiry closes the entry of a flit that the flush then
// drops. That flit's PSN must go to the path's next data flit.
// A round can bring a second initialization. A data flit that partner 0
// sent just before its request, and that arrives after the block has
// initialized, ends the block's answering before INIT_ACK goes out. The
// partner goes on requesting, and the block initializes again once its
// guard has run out, discarding what it took in between. Every flush of
// path 0 therefore allows the loss of the flits taken before it.
int release_timeout_flushes_seen = 0;
bit release_timeout_arming = 1'b0;

always @(posedge clk)
  if (release_timeout_arming && tro_tx_psn_pkg::flushes != release_timeout_flushes_seen) begin
    release_timeout_flushes_seen = tro_tx_psn_pkg::flushes;
    u_scoreboard.allow_initialization_loss();
  end

task automatic release_timeout_flush();
  bit up;
  bit drained;
  bit seen;
  bit pending;
  bit requested;
  bit flushed;
  bit reached;
  bit held;
  bit rule_ok;
  bit first_ok;
  bit old_after;
  bit new_by;
  bit known;
  bit frozen;
  longint round_start;
  longint requested_at;
  longint aimed_from;
  longint aimed_expiry;
  longint init_at;
  longint flush;
  longint expiry;
  longint control_at;
  longint taken_at;
  longint first_data_at;
  longint started;
  int waited;
  logic [`TRO_PSN_W-1:0] expected;
  logic [`TRO_PSN_W-1:0] named;
  logic [`TRO_PSN_W-1:0] first_data_psn;
  longint offset;
  int step;
  longint lead;
  longint correction;
  int leads_learned;
  int corrections_learned;
  int inits;
  int last_before;
  int first_control;
  int held_rounds;
  int first_after;
  int timeouts_before;
  int timeouts_after;
  int timeout_rounds;
  int reached_rounds;
  int rule_rounds;
  int first_bad_rounds;
  int errors_before;
  int round_errors;
  int sent_start[VCS];
  real rate;
  logic [31:0] discards;
  release_timeout_sample_t samples[$];
  release_timeout_sample_t sample;
  watchdog_limit = 150000;

  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  add_path(2, 1, 0);
  add_path(3, 1, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  valid_up[0] = RELEASE_TIMEOUT_VALID;
  valid_up[1] = RELEASE_TIMEOUT_VALID;
  line_serial++;
  set_all_skews(0);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
  reg_write(CLOSURE_REPLAY_TIMEOUT_REG, 32'(RELEASE_TIMEOUT_REPLAY));

  // Each partner's traffic crosses the block to the other bundle
  g_bundle[0].u_source.dest_mask = dests_of(1);
  g_bundle[1].u_source.dest_mask = dests_of(0);
  set_traffic(1'b1, RELEASE_TIMEOUT_GAP, RELEASE_TIMEOUT_RESPONSES);
  for (int vc = 0; vc < VCS; vc++) sent_start[vc] = g_bundle[1].u_source.flits_sent[vc];
  started = release_timeout_now();
  run_cycles(RELEASE_TIMEOUT_WARMUP);
  for (int vc = 0; vc < VCS; vc++) begin
    rate = real'(g_bundle[1].u_source.flits_sent[vc] - sent_start[vc]) /
        real'(release_timeout_now() - started);
    $display("tb_top_link: partner 1 sends %0.3f flits a cycle on VC %0d toward bundle 0", rate, vc);
    check(rate >= 0.06 && rate <= 0.09, $sformatf(
          "traffic of %0.3f flits a cycle on VC %0d, outside 0.06 to 0.09", rate, vc));
  end

  tro_tx_psn_pkg::watch_bundle = 0;
  tro_tx_psn_pkg::watch_position = 0;
  release_timeout_flushes_seen = tro_tx_psn_pkg::flushes;
  release_timeout_arming = 1'b1;
  lead = RELEASE_TIMEOUT_LEAD_GUESS;
  correction = RELEASE_TIMEOUT_CORRECTION_GUESS;
  leads_learned = 0;
  corrections_learned = 0;
  timeout_rounds = 0;
  reached_rounds = 0;
  held_rounds = 0;
  rule_rounds = 0;
  first_bad_rounds = 0;

  for (int round = 0; round < RELEASE_TIMEOUT_ROUNDS; round++) begin
    step = (round * RELEASE_TIMEOUT_OFFSET_STEP) % RELEASE_TIMEOUT_OFFSETS;
    offset = RELEASE_TIMEOUT_OFFSET_MIN + longint'(step);
    tro_tx_psn_pkg::clear();
    samples.delete();
    errors_before = `PARTNER(0).psn_errors;
    read_counter(0, CNT_TIMEOUT, timeouts_before);
    inits = tro_soft_commit_pkg::init_cycles.size();

    release_timeout_records(1'b1);
    round_start = release_timeout_now();
    run_cycles(int'(RELEASE_TIMEOUT_RECORDS_OUT));

    // The request goes out a lead ahead of the flush aimed at, while the
    // timeout counter is read back to back. The flush discards what the
    // block holds for the bundle, also flits sent since the request.
    requested = 1'b0;
    requested_at = -1;
    aimed_from = -1;
    aimed_expiry = -1;
    fork
      begin
        // The aim holds once the expiry is near, because the expiry itself
        // ends the timer start it was taken from
        frozen = 1'b0;
        while (!requested && release_timeout_now() < round_start + RELEASE_TIMEOUT_ROUND_LIMIT) begin
          if (!frozen && tro_tx_psn_pkg::oldest_since >= 0) begin
            aimed_from = release_timeout_cycle(tro_tx_psn_pkg::oldest_since);
            aimed_expiry = aimed_from + RELEASE_TIMEOUT_REPLAY + correction;
            frozen = release_timeout_now() >= aimed_expiry - RELEASE_TIMEOUT_FREEZE;
          end
          if (aimed_expiry >= 0) begin
            if (release_timeout_now() >= aimed_expiry + offset - lead) begin
              u_scoreboard.allow_initialization_loss();
              release_timeout_records(1'b0);
              `PARTNER(0).request_initialization();
              requested = 1'b1;
              requested_at = release_timeout_now();
            end
          end
          if (!requested) @(posedge clk);
        end
      end
      begin
        while (tro_tx_psn_pkg::flush_at.size() == 0 &&
               release_timeout_now() < round_start + RELEASE_TIMEOUT_ROUND_LIMIT)
          @(posedge clk);
        if (tro_tx_psn_pkg::flush_at.size() != 0) u_scoreboard.allow_initialization_loss();
      end
      begin
        flushed = 1'b0;
        while (release_timeout_now() < round_start + RELEASE_TIMEOUT_ROUND_LIMIT &&
               !(flushed && release_timeout_now() >
                 release_timeout_cycle(tro_tx_psn_pkg::flush_at[0]) + RELEASE_TIMEOUT_POLL_AFTER)) begin
          sample.started = release_timeout_now();
          read_counter(0, CNT_TIMEOUT, sample.value);
          sample.ended = release_timeout_now();
          samples.push_back(sample);
          flushed = tro_tx_psn_pkg::flush_at.size() != 0;
        end
      end
    join
    if (!requested) release_timeout_records(1'b0);
    check(requested, $sformatf("round %0d: path 0 never had an open PSN entry to aim at", round));
    check(flushed, $sformatf("round %0d: no flush of path 0 within %0d cycles", round,
                             RELEASE_TIMEOUT_ROUND_LIMIT));
    if (!requested || !flushed) return;
    flush = release_timeout_cycle(tro_tx_psn_pkg::flush_at[0]);
    closure_wait_init(inits, init_at, pending, seen);
    if (!seen) return;
    wait_until_up($sformatf("after round %0d", round), up);
    if (!up) return;

    // The first data flit that path 0 starts after the flush
    first_after = -1;
    waited = 0;
    while (first_after < 0 && waited < RELEASE_TIMEOUT_DATA_LIMIT) begin
      foreach (tro_tx_psn_pkg::frame_at[i])
        if (first_after < 0 && tro_tx_psn_pkg::frame_data[i] &&
            release_timeout_cycle(tro_tx_psn_pkg::frame_at[i]) > flush + RELEASE_TIMEOUT_STARTED)
          first_after = i;
      if (first_after < 0) begin
        run_cycles(16);
        waited += 16;
      end
    end
    check(first_after >= 0, $sformatf("round %0d: path 0 started no data flit within %0d cycles of coming up",
                                      round, RELEASE_TIMEOUT_DATA_LIMIT));
    if (first_after < 0) return;
    first_data_at = release_timeout_cycle(tro_tx_psn_pkg::frame_at[first_after]);
    first_data_psn = tro_tx_psn_pkg::frame_psn[first_after];
    read_counter(0, CNT_TIMEOUT, timeouts_after);
    round_errors = `PARTNER(0).psn_errors - errors_before;

    // Expiry as link transmit sees it: PSN_LOW moves away from a flush with
    // no record of path 0 coming in
    expiry = -1;
    foreach (tro_tx_psn_pkg::low_at[i]) begin
      if (expiry < 0 && release_timeout_cycle(tro_tx_psn_pkg::low_at[i]) >= round_start + RELEASE_TIMEOUT_RECORDS_OUT &&
          release_timeout_cycle(tro_tx_psn_pkg::low_at[i]) <= flush)
        expiry = release_timeout_cycle(tro_tx_psn_pkg::low_at[i]);
    end

    // Every frame of the round against the one before: a data flit takes
    // the next PSN and a control flit names it
    rule_ok = 1'b1;
    known = 1'b0;
    expected = '0;
    foreach (tro_tx_psn_pkg::frame_at[i]) begin
      if (known && tro_tx_psn_pkg::frame_psn[i] != expected) begin
        if (rule_ok)
          $display("tb_top_link: round %0d: path 0 expected PSN %0d and started a %s frame with %0d at cycle %0d",
                   round, expected, tro_tx_psn_pkg::frame_data[i] ? "data" : "control",
                   tro_tx_psn_pkg::frame_psn[i], release_timeout_cycle(tro_tx_psn_pkg::frame_at[i]));
        rule_ok = 1'b0;
      end
      expected = tro_tx_psn_pkg::frame_data[i] ? tro_tx_psn_pkg::frame_psn[i] + 1'b1 :
          tro_tx_psn_pkg::frame_psn[i];
      known = 1'b1;
    end
    if (!rule_ok) rule_rounds++;

    // The last frame that went out ahead of the flush, counting a data frame
    // that started by then
    last_before = -1;
    foreach (tro_tx_psn_pkg::frame_at[i])
      if (release_timeout_cycle(tro_tx_psn_pkg::frame_at[i]) <= flush ||
          (tro_tx_psn_pkg::frame_data[i] &&
           release_timeout_cycle(tro_tx_psn_pkg::frame_at[i]) <= flush + RELEASE_TIMEOUT_STARTED))
        last_before = i;
    check(last_before >= 0, $sformatf("round %0d: path 0 started no frame before the flush", round));
    if (last_before < 0) return;
    named = tro_tx_psn_pkg::frame_psn[last_before];
    if (tro_tx_psn_pkg::frame_data[last_before]) named++;
    first_ok = first_data_psn == named;
    if (!first_ok) first_bad_rounds++;

    // Reached: the last frame before the flush is a control flit naming N,
    // no data flit N started by the flush, and the timeout counter was still
    // unchanged at a read begun after that control flit and had risen at a
    // read ended by the flush
    first_control = last_before;
    while (first_control > 0 && !tro_tx_psn_pkg::frame_data[first_control-1] &&
           tro_tx_psn_pkg::frame_psn[first_control-1] == named)
      first_control--;
    control_at = release_timeout_cycle(tro_tx_psn_pkg::frame_at[first_control]);
    old_after = 1'b0;
    new_by = 1'b0;
    foreach (samples[i]) begin
      if (samples[i].value == timeouts_before && samples[i].ended > control_at) old_after = 1'b1;
      if (samples[i].value == timeouts_before + 1 && samples[i].ended <= flush) new_by = 1'b1;
    end
    reached = !tro_tx_psn_pkg::frame_data[last_before] && old_after && new_by &&
        timeouts_after == timeouts_before + 1;
    if (timeouts_after != timeouts_before) timeout_rounds++;
    if (reached) reached_rounds++;

    // Held: the flit that gets PSN N was taken before the expiry, which
    // closed its entry, and had not started by the flush. A flit taken in
    // cycle t has its entry open from t + 1, and PSN_LOW shows an expiry of
    // cycle e from e + 1, so the take must come two cycles before the move.
    taken_at = -1;
    foreach (tro_tx_psn_pkg::take_at[i])
      if (taken_at < 0 && tro_tx_psn_pkg::take_psn[i] == named)
        taken_at = release_timeout_cycle(tro_tx_psn_pkg::take_at[i]);
    held = expiry >= 0 && taken_at >= 0 && taken_at + 2 <= expiry &&
        timeouts_after == timeouts_before + 1;
    if (held) held_rounds++;

    $display("tb_top_link: round %0d: offset %0d, timer from %0d, expiry aimed %0d seen %0d, request %0d, INIT %0d, flush %0d; last frame before it a %s flit naming %0d from %0d, flit %0d taken at %0d, first data flit %0d at %0d; %0d timeouts, %0d reads, reached %0d, held %0d, PSN rule %0d, %0d partner PSN errors",
             round, offset, aimed_from, aimed_expiry, expiry, requested_at, init_at, flush,
             tro_tx_psn_pkg::frame_data[last_before] ? "data" : "control", named, control_at, named,
             taken_at, first_data_psn, first_data_at, timeouts_after - timeouts_before, samples.size(),
             reached, held, rule_ok, round_errors);
    check(first_ok, $sformatf(
          "round %0d: the last frame of path 0 before the flush at cycle %0d named PSN %0d, and the first data flit after it carries %0d",
          round, flush, named, first_data_psn));
    check(rule_ok, $sformatf("round %0d: path 0 passed a PSN over or went back", round));
    check(round_errors == 0, $sformatf("round %0d: %0d PSN errors at partner 0", round, round_errors));

    // What the round teaches the aim
    lead = (lead * longint'(leads_learned) + flush - requested_at) / (longint'(leads_learned) + 1);
    leads_learned++;
    if (expiry >= 0 && timeouts_after == timeouts_before + 1) begin
      correction = (correction * longint'(corrections_learned) + expiry - aimed_from -
                    RELEASE_TIMEOUT_REPLAY) / (longint'(corrections_learned) + 1);
      corrections_learned++;
    end

    while (release_timeout_now() < flush + RELEASE_TIMEOUT_SPACING) @(posedge clk);
  end
  release_timeout_arming = 1'b0;
  drain("timeout flush", drained);

  reg_read(reg_bundle_cnt(0, CLOSURE_BCNT_INIT_DISCARD), discards);
  $display("top_link: %0d initializations of bundle 0 aimed at path 0's replay timeout: a timeout in %0d, reached (control flits naming N up to the flush, no data flit N started, the timeout counter rising between them and the flush) in %0d, flit N taken before the expiry and dropped by the flush in %0d, PSN rule broken at link transmit in %0d, first data flit after the flush not the PSN named in %0d; %0d flits discarded by the block",
           RELEASE_TIMEOUT_ROUNDS, timeout_rounds, reached_rounds, held_rounds, rule_rounds,
           first_bad_rounds, discards);
  $display("tb_top_link: partner 0 matched %0d control flits with the next data flit, checked PSN_LOW on %0d frames after INIT_ACK and %0d NAK bases, sent %0d control flits with a bad CRC; %0d PSNs passed over, %0d PSN errors",
           `PARTNER(0).psn_controls_matched, `PARTNER(0).psn_low_checked,
           `PARTNER(0).psn_naks_checked, `PARTNER(0).control_lost_sent, `PARTNER(0).psn_skips,
           `PARTNER(0).psn_errors);
  check(reached_rounds >= 1, $sformatf(
        "no round of %0d met a timeout between a control flit naming N and the flush, with flit N not started",
        RELEASE_TIMEOUT_ROUNDS));
  check(held_rounds >= 1, $sformatf(
        "in no round of %0d did the expiry close the entry of a flit that the flush then dropped",
        RELEASE_TIMEOUT_ROUNDS));
  check(`PARTNER(0).psn_controls_matched > 0 && `PARTNER(0).psn_low_checked > 0,
        "the partner checked no control flit's PSN or no PSN_LOW after INIT_ACK");
endtask

// Frames sent just after an initialization's flush

localparam int RELEASE_FLUSH_TRIES = 40;
localparam int RELEASE_FLUSH_SPAN = 120;
localparam int RELEASE_FLUSH_GAP = 48;
localparam int RELEASE_FLUSH_WARMUP = 1500;
localparam int RELEASE_FLUSH_EVENT_LIMIT = 3000;

// The block's guard after answering is 1,024 cycles, and an INIT inside it
// would wait, so each try starts well after the last one came up
localparam int RELEASE_FLUSH_SETTLE = 1400;

// A data flit that started on the line up to a block time before the flush
// reaches the partner within these cycles of the flush, after its eight
// beats, lane skew and the partner's deskew
localparam int RELEASE_FLUSH_BEFORE = 8;
localparam int RELEASE_FLUSH_AFTER = 40;

function automatic int release_flush_psn_errors();
  return `PARTNER(0).psn_errors;
endfunction

function automatic int release_flush_psn_skips();
  return `PARTNER(0).psn_skips;
endfunction

task automatic release_flush_wait_escalation(input int earlier, output bit seen);
  int escalated;
  int waited;
  waited = 0;
  read_counter(0, CNT_ESCALATED, escalated);
  while (escalated <= earlier && waited < RELEASE_FLUSH_EVENT_LIMIT) begin
    read_counter(0, CNT_ESCALATED, escalated);
    waited += 3;
  end
  seen = escalated > earlier;
  check(seen, "the soft-damaged block of path 0 never reached a soft decoder");
endtask

// Bundle 0 on two paths with light traffic both ways. In each try a block
// of path 0 goes to a soft decoder for seven half-iterations, and the
// partner starts an initialization 0 to 120 cycles after the escalation.
// The block ignores the INIT while the block is pending and initializes on
// the next INIT after the soft result, when the flits held behind the soft
// flit's BSN are released and taken by the link transmits, so some of them
// are taken just before the flush.
task automatic release_flush_psn();
  bit up;
  bit drained;
  bit seen;
  bit pending;
  bit near;
  longint init_at;
  longint stop_at;
  longint arrived;
  longint started;
  int escalated;
  int offset;
  int inits;
  int stops;
  int pending_tries;
  int near_tries;
  int fault_tries;
  int dropped_tries;
  int errors_before;
  int skips_before;
  int soft_ok;
  int sent_start;
  real rate;
  logic [31:0] discards;
  watchdog_limit = 250000;
  closure_two_paths(4, up);
  if (!up) return;
  soft_load(0, SOFT_LONG);
  set_traffic(1'b1, RELEASE_FLUSH_GAP, 500);
  sent_start = u_scoreboard.sent;
  started = cycle;
  run_cycles(RELEASE_FLUSH_WARMUP);
  rate = real'(u_scoreboard.sent - sent_start) / real'(cycle - started) / VCS;
  $display("tb_top_link: %0.3f new flits a cycle per VC from the partner, all of them sent back by the block",
           rate);
  check(rate >= 0.02 && rate <= 0.06, $sformatf(
        "traffic of %0.3f flits a cycle per VC, outside 0.02 to 0.06", rate));

  pending_tries = 0;
  near_tries = 0;
  fault_tries = 0;
  dropped_tries = 0;
  for (int attempt = 0; attempt < RELEASE_FLUSH_TRIES; attempt++) begin
    offset = attempt * RELEASE_FLUSH_SPAN / (RELEASE_FLUSH_TRIES - 1);
    errors_before = release_flush_psn_errors();
    skips_before = release_flush_psn_skips();

    // Soft block of path 0, then the partner's request
    read_counter(0, CNT_ESCALATED, escalated);
    `PARTNER(0).request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
    release_flush_wait_escalation(escalated, seen);
    if (!seen) return;
    run_cycles(offset);
    inits = tro_soft_commit_pkg::init_cycles.size();
    stops = tro_soft_commit_pkg::stop_cycles.size();
    u_scoreboard.allow_initialization_loss();
    `PARTNER(0).request_initialization();
    closure_wait_init(inits, init_at, pending, seen);
    if (!seen) return;
    if (pending) pending_tries++;
    closure_wait_stop(stops, stop_at, seen);
    if (!seen) return;

    // Data stops at the flush, so the last data flit has arrived by now
    run_cycles(RELEASE_FLUSH_AFTER + 20);
    near = 1'b0;
    for (int i = 0; i < 2; i++) begin
      arrived = `PARTNER(0).data_seen_at[i];
      if (arrived >= stop_at - longint'(RELEASE_FLUSH_BEFORE) && arrived <= stop_at + longint'(RELEASE_FLUSH_AFTER))
        near = 1'b1;
    end
    if (near) near_tries++;
    if (release_flush_psn_errors() != errors_before) fault_tries++;
    if (release_flush_psn_errors() != errors_before || release_flush_psn_skips() != skips_before)
      dropped_tries++;
    $display("tb_top_link: try %0d: INIT %0d cycles after the escalation (pending %0d), flush at cycle %0d, last data flits at the partner %0d and %0d cycles after it, %0d PSNs passed over, %0d PSN errors",
             attempt, offset, pending, stop_at, `PARTNER(0).data_seen_at[0] - stop_at,
             `PARTNER(0).data_seen_at[1] - stop_at, release_flush_psn_skips() - skips_before,
             release_flush_psn_errors() - errors_before);

    wait_until_up($sformatf("after try %0d", attempt), up);
    if (!up) return;
    run_cycles(RELEASE_FLUSH_SETTLE);
  end
  drain("flush", drained);

  read_counter(0, CNT_SOFT_OK, soft_ok);
  reg_read(reg_bundle_cnt(0, CLOSURE_BCNT_INIT_DISCARD), discards);
  $display("top_link: %0d initializations after a soft block of path 0: INIT while pending in %0d, a data flit of the block at the partner from %0d cycles before to %0d after the flush in %0d, a taken data flit dropped by the flush (its PSN passed over) in %0d, PSN faults in %0d; %0d flits discarded by the block",
           RELEASE_FLUSH_TRIES, pending_tries, RELEASE_FLUSH_BEFORE, RELEASE_FLUSH_AFTER,
           near_tries, dropped_tries, fault_tries, discards);
  $display("tb_top_link: partner 0 matched %0d control flits with the next data flit, checked PSN_LOW on %0d frames after INIT_ACK and %0d NAK bases; %0d PSNs passed over, %0d PSN errors",
           `PARTNER(0).psn_controls_matched, `PARTNER(0).psn_low_checked,
           `PARTNER(0).psn_naks_checked, release_flush_psn_skips(), release_flush_psn_errors());
  check(soft_ok >= RELEASE_FLUSH_TRIES, $sformatf("%0d soft results on path 0 for %0d soft blocks",
                                                  soft_ok, RELEASE_FLUSH_TRIES));
  // A flit that link transmit has taken but not started when the flush comes
  // gives its PSN back, so the ports show the drop only as a PSN passed over
  // where that is not done. Data flits flowing at the flush show the window
  // was reached either way.
  check(near_tries >= RELEASE_FLUSH_TRIES / 2, $sformatf(
        "a data flit reached the partner around the flush in only %0d of %0d tries", near_tries,
        RELEASE_FLUSH_TRIES));
  check(pending_tries >= RELEASE_FLUSH_TRIES / 2, $sformatf(
        "the INIT met a pending block in only %0d of %0d tries", pending_tries, RELEASE_FLUSH_TRIES));
  check(`PARTNER(0).psn_controls_matched > 0 && `PARTNER(0).psn_low_checked > 0,
        "the partner checked no control flit's PSN or no PSN_LOW after INIT_ACK");
  check(release_flush_psn_errors() == 0, $sformatf(
        "%0d frames of the block broke the PSN rules after its flushes", release_flush_psn_errors()));
endtask

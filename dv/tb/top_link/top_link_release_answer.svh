// Data flits of the answering block against a partner that still requests

localparam int RELEASE_ANSWER_ROUNDS = 6;
localparam int RELEASE_ANSWER_GAP = 4;
localparam int RELEASE_ANSWER_RESPONSES = 500;
localparam int RELEASE_ANSWER_WARMUP = 1500;
localparam int RELEASE_ANSWER_ANSWER_LIMIT = 2000;
localparam int RELEASE_ANSWER_RUNNING_LIMIT = 4000;
localparam int RELEASE_ANSWER_AFTER = 2000;

// Control flits of the block that partner 0 loses once the block answers.
// They stand for INIT_ACK flits that fail their CRC on the line, so the
// partner goes on requesting for a few more block times.
localparam int RELEASE_ANSWER_CONTROL_LOST = 4;

// Rounds start after the block's guard of 1,024 cycles has run out
localparam int RELEASE_ANSWER_SPACING = 1500;

// A data frame of path 0 that starts within this many cycles of the flush
// may have begun before it and carry the old numbering, so it is not counted
localparam longint RELEASE_ANSWER_STARTED = 4;

function automatic longint release_answer_cycle(input longint at);
  return at / (2 * HALF_PERIOD);
endfunction

// Bundle 0 on paths 0 and 1, bundle 1 on paths 2 and 3, and partner 1's
// traffic crosses the block to bundle 0, so flits for bundle 0 wait at the
// switch whenever the block has no credit for them. Partner 0 marks the PSN
// of every data flit that it discards while its bundle is not running, as
// link receive does. In each round partner 0 requests an initialization of
// bundle 0 and loses the block's first control flits after the block starts
// answering. The partner grants its reserved credits while it requests, and
// the block merges them while it answers, so it can send new flits of BSN 0
// onwards before the partner has seen INIT_ACK. Such a flit is discarded,
// its PSN is acknowledged, and the partner's fresh reorder window then waits
// for its BSN. Flits of the old numbering that were on the line at the
// request are discarded too, as they should be, so a discard counts as early
// only when its PSN is that of a data frame that path 0 started after the
// block's flush. Expected: no early discard, and the bundle drains.
task automatic release_answer_early_data();
  bit up;
  bit drained;
  bit answered;
  bit ran;
  int waited;
  int discards_before;
  int all_discards;
  int early;
  bit after_flush;
  longint flush;
  int early_rounds;
  int early_total;
  int stored_before;
  logic [31:0] discards;
  watchdog_limit = 100000;

  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  add_path(2, 1, 0);
  add_path(3, 1, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(0);
  start("bring-up", up);
  if (!up) return;

  g_bundle[0].u_source.dest_mask = dests_of(1);
  g_bundle[1].u_source.dest_mask = dests_of(0);
  set_traffic(1'b1, RELEASE_ANSWER_GAP, RELEASE_ANSWER_RESPONSES);
  run_cycles(RELEASE_ANSWER_WARMUP);
  `PARTNER(0).mark_idle_discards = 1'b1;

  early_rounds = 0;
  early_total = 0;
  for (int round = 0; round < RELEASE_ANSWER_ROUNDS; round++) begin
    discards_before = `PARTNER(0).init_discards;
    stored_before = `PARTNER(0).stored;
    `PARTNER(0).idle_discard_position.delete();
    `PARTNER(0).idle_discard_psn.delete();
    tro_tx_psn_pkg::watch_bundle = 0;
    tro_tx_psn_pkg::watch_position = 0;
    tro_tx_psn_pkg::clear();
    u_scoreboard.allow_initialization_loss();
    `PARTNER(0).request_initialization();

    // The block answers the partner's INIT
    waited = 0;
    while (!u_dut.bundle_answering[0] && waited < RELEASE_ANSWER_ANSWER_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    answered = u_dut.bundle_answering[0];
    check(answered, $sformatf("round %0d: the block did not answer within %0d cycles", round,
                              RELEASE_ANSWER_ANSWER_LIMIT));
    if (!answered) return;
    repeat (RELEASE_ANSWER_CONTROL_LOST)
      `PARTNER(0).request_rx_loss(CONTROL_RX_LOSS_CONTROL, ANY, ANY, ANY, ANY);

    // The partner runs again once an INIT_ACK gets through
    waited = 0;
    while (!`PARTNER(0).running() && waited < RELEASE_ANSWER_RUNNING_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    ran = `PARTNER(0).running();
    check(ran, $sformatf("round %0d: partner 0 still requested %0d cycles after the block answered",
                         round, RELEASE_ANSWER_RUNNING_LIMIT));
    if (!ran) return;
    check(tro_tx_psn_pkg::flush_at.size() != 0, $sformatf(
          "round %0d: no flush of path 0 seen at link transmit", round));
    if (tro_tx_psn_pkg::flush_at.size() == 0) return;
    flush = release_answer_cycle(tro_tx_psn_pkg::flush_at[0]);

    // Discards of path 0 whose PSN went out in a data frame after the flush
    all_discards = `PARTNER(0).init_discards - discards_before;
    early = 0;
    foreach (`PARTNER(0).idle_discard_psn[i]) begin
      if (`PARTNER(0).idle_discard_position[i] != 0) continue;
      after_flush = 1'b0;
      foreach (tro_tx_psn_pkg::frame_at[j])
        if (tro_tx_psn_pkg::frame_data[j] &&
            tro_tx_psn_pkg::frame_psn[j] == `PARTNER(0).idle_discard_psn[i] &&
            release_answer_cycle(tro_tx_psn_pkg::frame_at[j]) > flush + RELEASE_ANSWER_STARTED)
          after_flush = 1'b1;
      if (after_flush) early++;
    end
    if (early != 0) early_rounds++;
    early_total += early;
    $display("tb_top_link: round %0d: block flushed at cycle %0d, partner 0 ran again %0d cycles after the block answered; partner 0 discarded %0d data flits while it requested, %0d of them started on path 0 after the flush",
             round, flush, waited, all_discards, early);
    check(early == 0, $sformatf(
          "round %0d: %0d data flits that path 0 started after the flush reached partner 0 while it requested",
          round, early));

    run_cycles(RELEASE_ANSWER_AFTER);
    check(`PARTNER(0).stored > stored_before, $sformatf(
          "round %0d: partner 0 stored no flit of the block after the initialization", round));
    run_cycles(RELEASE_ANSWER_SPACING);
  end
  drain("answer with early data", drained);

  reg_read(reg_bundle_cnt(0, CLOSURE_BCNT_INIT_DISCARD), discards);
  $display("top_link: %0d initializations requested by partner 0, data flits of path 0 started after the flush and discarded while partner 0 requested in %0d rounds, %0d in all; %0d flits discarded by the block",
           RELEASE_ANSWER_ROUNDS, early_rounds, early_total, discards);
endtask

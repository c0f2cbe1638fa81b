// Testbench of tro_link_rx alone: hard-decoded frames against a store write
// port that grants as late as its bound allows

`include "tro_defs.vh"
`include "tro_bench.svh"

module tb_link_rx;

  import tro_partner_codec_pkg::*;

  localparam int WatchdogCycles = 200000;
  localparam int Beats = `TRO_FRAME_BEATS;
  localparam int BeatW = `TRO_FRAME_BEAT_W;
  localparam int Words = `TRO_STORE_BEATS;
  localparam int WordW = `TRO_BEAT_W;
  localparam int MaxFrames = 1024;
  localparam int Slots = 1 << `TRO_SLOT_ID_W;
  localparam int ControlNextPsn = 32;
  int max_burst = 9;

  // Grant bounds of the store model:
  // GrantRequest: every grant comes nine cycles after its request, the
  //   latest that the write port's wait bound allows on its own (seed 3);
  // GrantRoundRobin: as late as the store's round robin over nine writers
  //   allows, nine cycles after the request and nine after the writer's
  //   previous grant when the request is raised with word 4 (seed 1);
  // GrantRandom: any wait within the round-robin bound (seed 2).
  typedef enum int {
    GrantRequest,
    GrantRoundRobin,
    GrantRandom
  } grant_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int failed = 0;
  int passed = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  logic s_frame_valid = 1'b0;
  logic [`TRO_BEAT_IDX_W-1:0] s_frame_beat = '0;
  logic [BeatW-1:0] s_frame_data = '0;
  logic s_verdict_valid = 1'b0;
  logic s_verdict_ok = 1'b0;
  logic s_verdict_escalate = 1'b0;
  logic [`TRO_ARRIVAL_W-1:0] s_verdict_arrival = '0;
  logic rx_enable = 1'b0;
  logic soft_event_valid = 1'b0;
  logic [`TRO_SOFT_EVENT_W-1:0] soft_event = '0;

  logic m_wr_req;
  logic m_wr_grant = 1'b0;
  logic [`TRO_SLOT_ID_W-1:0] m_wr_slot = '0;
  logic m_wr_valid;
  logic [WordW-1:0] m_wr_data;
  logic m_commit_valid;
  logic m_commit_keep;
  logic [`TRO_SLOT_ID_W-1:0] m_commit_slot;
  logic [`TRO_COMMIT_W-1:0] m_commit_desc;
  logic m_commit_done = 1'b0;
  logic [`TRO_OUTCOME_W-1:0] m_commit_outcome = `TRO_OUTCOME_STORED;

  logic [`TRO_POSITIONS-1:0] m_ack_valid;
  logic [`TRO_POSITIONS*`TRO_REC_W-1:0] m_ack_rec;
  logic [`TRO_VCS-1:0] m_credit_valid;
  logic [`TRO_VCS*`TRO_CREDIT_W-1:0] m_credit_count;
  logic m_ls_valid;
  logic [`TRO_LINK_STATE_W-1:0] m_ls_word;
  logic m_rx_health_valid;
  logic [`TRO_POSITIONS-1:0] m_rx_health;
  logic m_ctl_valid;
  logic [`TRO_SLOT_W-1:0] m_ctl_info;
  logic [`TRO_POSITIONS-1:0] m_ctl_rec_valid;
  logic [`TRO_WIN_W-1:0] window;
  logic stat_crc_error;
  logic stat_nak_sent;
  logic stat_flit_rx;
  logic stat_duplicate;
  logic stat_beyond;
  logic stat_idle_discard;
  logic [2:0] pending_count;

  tro_link_rx dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart           (1'b0),
      .cfg_bundle        (2'd1),
      .cfg_position      (2'd0),
      .rx_enable         (rx_enable),
      .rx_epoch          (1'b0),
      .bundle_running    (1'b1),
      .s_frame_valid     (s_frame_valid),
      .s_frame_beat      (s_frame_beat),
      .s_frame_data      (s_frame_data),
      .s_verdict_valid   (s_verdict_valid),
      .s_verdict_ok      (s_verdict_ok),
      .s_verdict_escalate(s_verdict_escalate),
      .s_verdict_arrival (s_verdict_arrival),
      .esc_drop_valid    (1'b0),
      .esc_drop_arrival  ('0),
      .soft_event_valid  (soft_event_valid),
      .soft_event        (soft_event),
      .m_wr_req          (m_wr_req),
      .m_wr_grant        (m_wr_grant),
      .m_wr_slot         (m_wr_slot),
      .m_wr_valid        (m_wr_valid),
      .m_wr_data         (m_wr_data),
      .m_commit_valid    (m_commit_valid),
      .m_commit_keep     (m_commit_keep),
      .m_commit_slot     (m_commit_slot),
      .m_commit_desc     (m_commit_desc),
      .m_commit_done     (m_commit_done),
      .m_commit_outcome  (m_commit_outcome),
      .m_ack_valid       (m_ack_valid),
      .m_ack_rec         (m_ack_rec),
      .m_credit_valid    (m_credit_valid),
      .m_credit_count    (m_credit_count),
      .m_ls_valid        (m_ls_valid),
      .m_ls_word         (m_ls_word),
      .m_rx_health_valid (m_rx_health_valid),
      .m_rx_health       (m_rx_health),
      .m_ctl_valid       (m_ctl_valid),
      .m_ctl_info        (m_ctl_info),
      .m_ctl_rec_valid   (m_ctl_rec_valid),
      .window            (window),
      .stat_crc_error    (stat_crc_error),
      .stat_nak_sent     (stat_nak_sent),
      .stat_flit_rx      (stat_flit_rx),
      .stat_duplicate    (stat_duplicate),
      .stat_beyond       (stat_beyond),
      .stat_idle_discard (stat_idle_discard),
      .pending_count     (pending_count)
  );

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("link_rx: cycle %0d: %s", cycle, message);
    end
  endtask

  // Frames sent, by BSN
  payload_t sent_payload[MaxFrames];
  bit sent_data[MaxFrames];
  bit sent_escalated[MaxFrames];
  bit sent_corrupt[MaxFrames];
  int naks_expected = 0;
  int frames_sent = 0;
  int data_sent = 0;
  int escalated = 0;
  int naks = 0;

  // Frames by kind, NAK decisions, soft results, and the store's grant waits
  typedef enum int {
    EventDataFrame,
    EventControlFrame,
    EventEscalatedFrame,
    EventLostFrame,
    EventBackToBack,
    EventNakSent,
    EventNakHeldByPending,
    EventSoftResult,
    EventReplayFillsGap
  } event_e;

  covergroup event_cg with function sample (event_e kind);
    frame_cp: coverpoint kind {
      bins data_frame = {EventDataFrame};
      bins control_frame = {EventControlFrame};
      bins escalated_frame = {EventEscalatedFrame};
      bins lost_frame = {EventLostFrame};
      bins back_to_back = {EventBackToBack};
    }
    window_cp: coverpoint kind {
      bins nak_sent = {EventNakSent};
      bins nak_held_by_pending = {EventNakHeldByPending};
      bins soft_result = {EventSoftResult};
      bins replay_fills_gap = {EventReplayFillsGap};
    }
  endgroup

  covergroup grant_cg with function sample (int waited);
    wait_cp: coverpoint waited {
      bins short_wait = {[1 : 8]};
      bins nine = {9};
    }
  endgroup

  event_cg event_coverage = new();
  grant_cg grant_coverage = new();

  always @(posedge clk) if (rst_n && stat_nak_sent) event_coverage.sample(EventNakSent);

  always @(posedge clk) if (rst_n && stat_nak_sent) naks++;

  // Store model: grant timing
  grant_mode_e grant_mode = GrantRoundRobin;
  bit request_open = 1'b0;
  int request_cycle = 0;
  int grant_cycle = 0;
  int last_grant = -100;
  int next_slot = 0;
  int grants = 0;
  int worst_wait = 0;
  int worst_spacing = 0;

  // Under round robin the other eight writers get at most one grant each
  // between two of ours, unless the request came so late that all eight
  // passed while we were not asking.
  function automatic int latest_grant(input int request, input int previous);
    if (grant_mode != GrantRequest && request <= previous + 7) return previous + 9;
    return request + 9;
  endfunction

  // Store model: written words and commits
  logic [WordW-1:0] slot_words[Slots][Words];
  int slot_word_count[Slots];
  int stream_slot = -1;
  int stream_word = 0;
  int commit_delay = 0;
  int committed[$];
  int commit_slots[$];
  int commits_kept = 0;

  always @(posedge clk) begin
    m_wr_grant <= 1'b0;
    m_commit_done <= 1'b0;
    if (rst_n) begin
      // Payload words, ahead of a grant in the same cycle, whose words
      // follow the ones streaming now
      if (m_wr_valid) begin
        check(stream_slot >= 0 && stream_word < Words, "store word outside a grant");
        if (stream_slot >= 0 && stream_word < Words) begin
          slot_words[stream_slot][stream_word] = m_wr_data;
          slot_word_count[stream_slot]++;
          stream_word++;
        end
      end

      // Requests and grants
      if (m_wr_req && m_wr_grant) begin
        check(request_open, "grant taken without an open request");
        request_open = 1'b0;
        if (cycle - request_cycle > worst_wait) worst_wait = cycle - request_cycle;
        grant_coverage.sample(cycle - request_cycle);
        if (last_grant >= 0 && cycle - last_grant > worst_spacing && cycle - last_grant < 40)
          worst_spacing = cycle - last_grant;
        last_grant = cycle;
        stream_slot = int'(m_wr_slot);
        stream_word = 0;
        slot_word_count[stream_slot] = 0;
        grants++;
      end else if (m_wr_req && !request_open) begin
        request_open = 1'b1;
        request_cycle = cycle;
        grant_cycle = latest_grant(cycle, last_grant);
        if (grant_mode == GrantRandom)
          grant_cycle = cycle + 1 + int'($urandom % (grant_cycle - cycle));
      end
      if (request_open && m_wr_req && cycle + 1 == grant_cycle) begin
        m_wr_grant <= 1'b1;
        m_wr_slot <= `TRO_SLOT_ID_W'(next_slot);
        next_slot = (next_slot + 1) % Slots;
      end
      check(!request_open || cycle < grant_cycle, "store model missed its grant cycle");

      // Commits, answered after a short random wait
      if (m_commit_valid && !m_commit_done) begin
        if (commit_delay == 0) begin
          m_commit_done <= 1'b1;
          m_commit_outcome <= `TRO_OUTCOME_STORED;
          commit_delay = int'($urandom % 3);
        end else begin
          commit_delay--;
        end
      end
      if (m_commit_valid && m_commit_done) begin
        check(m_commit_keep || sent_escalated[m_commit_desc[`TRO_COMMIT_BSN]] ||
              sent_corrupt[m_commit_desc[`TRO_COMMIT_BSN]],
              "a good data flit committed with keep low");
        if (m_commit_keep) begin
          committed.push_back(int'(m_commit_desc[`TRO_COMMIT_BSN]));
          commit_slots.push_back(int'(m_commit_slot));
          commits_kept++;
        end
      end
    end
  end

  // Frame source. Beat b carries frame bits 456 b upward and the verdict
  // comes with beat 7.
  int next_psn = 0;
  int next_bsn = 0;

  // The sender's PSN_LOW: the oldest PSN it still holds, which here is an
  // escalated one until its result, and otherwise the frame's own
  int held_psn = -1;

  task automatic drive_frame(input bit data, input int psn, input int bsn, input bit escalate,
                             input bit corrupt, input int gap);
    frame_t frame;
    header_t header;
    payload_t payload;
    logic [`TRO_LINK_STATE_W-1:0] link_state;
    logic [Beats*BeatW-1:0] beats;

    event_coverage.sample(data ? EventDataFrame : EventControlFrame);
    if (escalate) event_coverage.sample(EventEscalatedFrame);
    if (corrupt) event_coverage.sample(EventLostFrame);
    if (gap == 0) event_coverage.sample(EventBackToBack);

    // A control flit carries no records or credits here, and the next PSN
    // in its info slot is the one the next data frame will use
    payload = '0;
    if (data) begin
      for (int word = 0; word < `TRO_PAYLOAD_W / 32; word++) payload[32*word+:32] = $urandom;
    end else begin
      payload[`TRO_SLOT_W+ControlNextPsn+:`TRO_PSN_W] = `TRO_PSN_W'(next_psn);
    end
    header = '{default: '0};
    header.kind = data ? `TRO_KIND_DATA : `TRO_KIND_CONTROL;
    header.epoch = 1'b0;
    header.psn = `TRO_PSN_W'(psn);
    header.bsn = `TRO_BSN_W'(bsn);
    header.dest = 4'd3;
    header.ack_base = '0;
    link_state = '0;
    link_state[`TRO_LS_PSN_LOW] = `TRO_PSN_W'((held_psn >= 0) ? held_psn : psn);
    frame = '0;
    frame[`TRO_HDR_W-1:0] = pack_header(header);
    frame[`TRO_PAYLOAD_LSB+:`TRO_PAYLOAD_W] = payload;
    frame[`TRO_LINK_STATE_LSB+:`TRO_LINK_STATE_W] = link_state;
    frame = seal_frame(frame);
    if (corrupt) frame[`TRO_PAYLOAD_LSB+100] = !frame[`TRO_PAYLOAD_LSB+100];
    beats = '0;
    beats[`TRO_FRAME_BITS-1:0] = frame;

    if (data && !corrupt) begin
      sent_payload[bsn] = payload;
      sent_data[bsn] = 1'b1;
      sent_escalated[bsn] = escalate;
      if (escalate) escalated++;
      data_sent++;
    end
    if (corrupt) sent_corrupt[bsn] = 1'b1;
    frames_sent++;

    for (int beat = 0; beat < Beats; beat++) begin
      s_frame_valid <= 1'b1;
      s_frame_beat <= `TRO_BEAT_IDX_W'(beat);
      s_frame_data <= beats[beat*BeatW+:BeatW];
      s_verdict_valid <= (beat == Beats - 1);
      s_verdict_ok <= (beat == Beats - 1) && !escalate;
      s_verdict_escalate <= (beat == Beats - 1) && escalate;
      s_verdict_arrival <= `TRO_ARRIVAL_W'(frames_sent);
      @(posedge clk);
    end

    // A frame that follows at once sets its own beat 0, so the line goes
    // idle only in a gap
    if (gap > 0) idle(gap);
  endtask

  task automatic send_frame(input bit data, input int gap, input bit escalate = 1'b0);
    int psn;
    int bsn;
    psn = next_psn;
    bsn = next_bsn;
    if (data) begin
      next_psn = (next_psn + 1) % (1 << `TRO_PSN_W);
      next_bsn++;
    end
    drive_frame(data, psn, bsn, escalate, 1'b0, gap);
  endtask

  task automatic idle(input int cycles);
    s_frame_valid <= 1'b0;
    s_verdict_valid <= 1'b0;
    s_verdict_ok <= 1'b0;
    s_verdict_escalate <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // A run of back-to-back data frames, then time for the store to catch up
  task automatic burst(input int frames);
    for (int index = 0; index < frames; index++) send_frame(1'b1, 0);
    idle(12 * frames + 40);
  endtask

  // Frames at the line's average of 10.3 cycles a block, in gaps of 2, 2, 3
  task automatic line_rate(input int frames);
    for (int index = 0; index < frames; index++) send_frame(1'b1, (index % 3 == 2) ? 3 : 2);
  endtask

  // An escalated block between hard-decoded ones, and its soft result much
  // later, as the soft flit check reports it after the store took the flit.
  // No NAK may go out for it, before or after the result.
  task automatic soft_block(input int after, input int wait_cycles);
    int psn;
    int arrival;
    psn = next_psn;
    held_psn = psn;
    arrival = (frames_sent + 1) % (1 << `TRO_ARRIVAL_W);
    send_frame(1'b1, 2, 1'b1);
    for (int index = 0; index < after; index++) send_frame(1'b1, 2);
    idle(wait_cycles);
    check(window[`TRO_WIN_BASE] == `TRO_PSN_W'(psn) && !window[`TRO_WIN_NAK] && pending_count == 1,
          $sformatf("escalated PSN %0d: base %0d, NAK %0d, %0d pending", psn,
                    window[`TRO_WIN_BASE], window[`TRO_WIN_NAK], pending_count));
    if (after != 0 && !window[`TRO_WIN_NAK] && pending_count == 1)
      event_coverage.sample(EventNakHeldByPending);
    soft_event_valid <= 1'b1;
    soft_event <= '0;
    soft_event[`TRO_SOFT_ARRIVAL] <= `TRO_ARRIVAL_W'(arrival);
    soft_event[`TRO_SOFT_EPOCH] <= 1'b0;
    soft_event[`TRO_SOFT_PSN] <= `TRO_PSN_W'(psn);
    soft_event[`TRO_SOFT_DATA] <= 1'b1;
    soft_event[`TRO_SOFT_OK] <= 1'b1;
    event_coverage.sample(EventSoftResult);
    idle(1);
    soft_event_valid <= 1'b0;
    held_psn = -1;
    idle(20);
    check(pending_count == 0, "block still pending after its soft result");
  endtask

  // A flit lost on the line to a CRC error, later flits, and its replay.
  // The NAK must rise once for it and fall when the replay lands.
  task automatic lost_block(input int after);
    int psn;
    int bsn;
    psn = next_psn;
    bsn = next_bsn;
    held_psn = psn;
    next_psn = (next_psn + 1) % (1 << `TRO_PSN_W);
    next_bsn++;
    drive_frame(1'b1, psn, bsn, 1'b0, 1'b1, 2);
    for (int index = 0; index < after; index++) send_frame(1'b1, 2);
    idle(40);
    naks_expected++;
    check(window[`TRO_WIN_BASE] == `TRO_PSN_W'(psn) && window[`TRO_WIN_NAK] && naks == naks_expected,
          $sformatf("lost PSN %0d: base %0d, NAK %0d, %0d NAKs sent", psn, window[`TRO_WIN_BASE],
                    window[`TRO_WIN_NAK], naks));
    drive_frame(1'b1, psn, bsn, 1'b0, 1'b0, 2);
    held_psn = -1;
    idle(40);
    check(window[`TRO_WIN_BASE] == `TRO_PSN_W'(next_psn) && !window[`TRO_WIN_NAK],
          $sformatf("replayed PSN %0d: base %0d, NAK %0d", psn, window[`TRO_WIN_BASE],
                    window[`TRO_WIN_NAK]));
    if (window[`TRO_WIN_BASE] == `TRO_PSN_W'(next_psn) && !window[`TRO_WIN_NAK])
      event_coverage.sample(EventReplayFillsGap);
  endtask

  task automatic random_traffic(input int frames);
    for (int index = 0; index < frames; index++) begin
      int gap;
      gap = ($urandom % 4 == 0) ? int'($urandom % 8) : 0;
      send_frame($urandom % 5 != 0, gap);
      if ($urandom % 16 == 0) idle(60);
    end
  endtask

  // Every data frame committed once, in order, with its own payload
  task automatic check_delivery();
    int commits[MaxFrames];
    idle(200);
    check(committed.size() == data_sent - escalated,
          $sformatf("%0d data frames sent, %0d escalated, %0d committed", data_sent, escalated,
                    committed.size()));
    foreach (commits[bsn]) commits[bsn] = 0;
    foreach (committed[index]) begin
      int bsn;
      int slot;
      bsn = committed[index];
      slot = commit_slots[index];
      commits[bsn]++;
      check(sent_data[bsn] && !sent_escalated[bsn], $sformatf("BSN %0d committed, never sent", bsn));
      check(slot_word_count[slot] == Words, $sformatf("slot %0d holds %0d words", slot,
                                                      slot_word_count[slot]));
      for (int word = 0; word < Words; word++) begin
        check(slot_words[slot][word] == sent_payload[bsn][word*WordW+:WordW],
              $sformatf("BSN %0d word %0d differs in slot %0d", bsn, word, slot));
      end
    end
    for (int bsn = 0; bsn < next_bsn; bsn++) begin
      if (sent_data[bsn] && !sent_escalated[bsn])
        check(commits[bsn] == 1, $sformatf("BSN %0d committed %0d times", bsn, commits[bsn]));
    end
    check(window[`TRO_WIN_BASE] == `TRO_PSN_W'(next_psn),
          $sformatf("window base %0d after %0d data frames, %0d expected",
                    window[`TRO_WIN_BASE], data_sent, next_psn));
    check(!window[`TRO_WIN_NAK], "NAK set with every PSN received");
    check(naks == naks_expected, $sformatf("%0d NAKs sent for %0d lost flits", naks, naks_expected));
  endtask

  // Watchdog
  `TRO_BENCH_WATCHDOG("link_rx", cycle, WatchdogCycles, passed, failed)

  initial begin
    int seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("burst=%d", max_burst));
    void'($urandom(seed));

    case (seed)
      1: begin
        test = "late grants, back-to-back bursts";
        grant_mode = GrantRoundRobin;
      end
      2: begin
        test = "random grants and traffic";
        grant_mode = GrantRandom;
      end
      default: begin
        test = "every grant nine cycles after its request";
        grant_mode = GrantRequest;
      end
    endcase
    $display("link_rx: seed %0d runs %s", seed, test);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    rx_enable <= 1'b1;
    repeat (4) @(posedge clk);

    case (seed)
      1: begin
        for (int frames = 1; frames <= max_burst; frames++) burst(frames);
        line_rate(150);
        burst(9);
        soft_block(3, 200);
        soft_block(1, 30);
        soft_block(6, 600);
        lost_block(1);
        lost_block(4);
      end
      2: begin
        random_traffic(400);
      end
      default: begin
        for (int frames = 1; frames <= 6; frames++) burst(frames);
      end
    endcase

    check_delivery();
    $display("link_rx: %0d data frames of %0d, %0d grants, longest wait %0d, longest spacing %0d",
             data_sent, frames_sent, grants, worst_wait, worst_spacing);
    $display("link_rx: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "link_rx: failures");
    $finish;
  end

  // The bundle runs throughout, so no data flit is dropped for a stopped bundle
  always @(posedge clk) begin
    if (rst_n && stat_idle_discard) check(1'b0, "a data flit counted as dropped while its bundle runs");
  end

endmodule

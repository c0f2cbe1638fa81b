// Two link partners back to back through the PHY lane model

`include "tro_defs.vh"
`include "tro_bench.svh"

module tb_partner_loop;
  import tro_partner_codec_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int PATHS = `TRO_POSITIONS;
  localparam int BUNDLE = 1;
  localparam int WATCHDOG_CYCLES = 90000;
  localparam int BRING_UP_LIMIT = 12000;
  localparam int WRAP_LIMIT = 30000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int NOISE_PHASE_CYCLES = 4000;
  localparam int SOURCE_A = 0;
  localparam int SOURCE_B = 1;
  localparam int RECEIVER_A = 0;
  localparam int RECEIVER_B = 1;
  localparam int SKEW_MAX = 12;

  // Raw bit error rates of the two noise phases
  localparam real BER_LOW = 1e-5;
  localparam real BER_HIGH = 1e-3;

  // Retransmission across both wraps: A sends VC 0 alone on its path 0, so
  // BSN 1020 goes out with PSN 1020 mod 128 = 124, and its replay lands after
  // both sequence spaces have wrapped
  localparam int WRAP_BSN = 1020;
  localparam int WRAP_PSN = WRAP_BSN % (1 << `TRO_PSN_W);
  localparam int WRAP_FLITS = WRAP_BSN + 40;

  // Worked examples of the interface specification
  localparam logic [63:0] EXAMPLE_HEADER = 64'h13e840b7853af02c;
  localparam logic [31:0] EXAMPLE_LINK_STATE = 32'h11050052;
  localparam logic [31:0] CRC_CHECK_VALUE = 32'hcbf43926;
  localparam string CRC_CHECK_TEXT = "123456789";

  // Loss kinds and damage, as the partner numbers them
  localparam int LOSS_DATA = 0;
  localparam int LOSS_ACK_CARRIER = 1;
  localparam int LOSS_CONTROL = 2;
  localparam int LOSS_LAST_DATA = 3;
  localparam int LAST_DATA_WAIT = 2000;
  localparam int MISMATCH_CYCLES = 400;
  localparam int RESET_CYCLES = 4;
  localparam int RESTART_HOLDOFF = 1024;
  localparam int DAMAGE_LINE = 0;
  localparam int DAMAGE_CRC = 1;
  localparam int ANY = -1;

  logic clk;
  logic rst_n;
  logic b_rst_n;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int seed_value;
  int path_count;
  bit reset_alone;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Ends and lines
  logic [PATHS-1:0] a_tx_valid, a_tx_ready, b_tx_valid, b_tx_ready;
  logic [PATHS*`TRO_BEAT_W-1:0] a_tx_data, b_tx_data;
  logic [PATHS-1:0] a_rx_valid, b_rx_valid;
  logic [PATHS*`TRO_BEAT_W-1:0] a_rx_data, b_rx_data;
  logic [PATHS*`TRO_BEAT_REL_W-1:0] a_rx_rel, b_rx_rel;

  // Sources and deliveries
  logic a_flit_valid, a_flit_ready, a_flit_vc, b_flit_valid, b_flit_ready, b_flit_vc;
  logic [`TRO_NODE_W-1:0] a_flit_dest, b_flit_dest;
  logic [`TRO_PAYLOAD_W-1:0] a_flit_payload, b_flit_payload;
  logic a_deliver_valid, a_deliver_vc, b_deliver_valid, b_deliver_vc;
  logic [`TRO_NODE_W-1:0] a_deliver_dest, b_deliver_dest;
  logic [`TRO_BSN_W-1:0] a_deliver_bsn, b_deliver_bsn;
  logic [`TRO_PAYLOAD_W-1:0] a_deliver_payload, b_deliver_payload;

  tro_link_partner_bfm #(
      .PATHS (PATHS),
      .BUNDLE(BUNDLE)
  ) u_a (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_tx_valid       (a_tx_valid),
      .m_tx_ready       (a_tx_ready),
      .m_tx_data        (a_tx_data),
      .s_rx_valid       (a_rx_valid),
      .s_rx_data        (a_rx_data),
      .s_rx_rel         (a_rx_rel),
      .s_flit_valid     (a_flit_valid),
      .s_flit_ready     (a_flit_ready),
      .s_flit_vc        (a_flit_vc),
      .s_flit_dest      (a_flit_dest),
      .s_flit_payload   (a_flit_payload),
      .m_deliver_valid  (a_deliver_valid),
      .m_deliver_vc     (a_deliver_vc),
      .m_deliver_dest   (a_deliver_dest),
      .m_deliver_bsn    (a_deliver_bsn),
      .m_deliver_payload(a_deliver_payload)
  );

  tro_link_partner_bfm #(
      .PATHS (PATHS),
      .BUNDLE(BUNDLE)
  ) u_b (
      .clk              (clk),
      .rst_n            (b_rst_n),
      .m_tx_valid       (b_tx_valid),
      .m_tx_ready       (b_tx_ready),
      .m_tx_data        (b_tx_data),
      .s_rx_valid       (b_rx_valid),
      .s_rx_data        (b_rx_data),
      .s_rx_rel         (b_rx_rel),
      .s_flit_valid     (b_flit_valid),
      .s_flit_ready     (b_flit_ready),
      .s_flit_vc        (b_flit_vc),
      .s_flit_dest      (b_flit_dest),
      .s_flit_payload   (b_flit_payload),
      .m_deliver_valid  (b_deliver_valid),
      .m_deliver_vc     (b_deliver_vc),
      .m_deliver_dest   (b_deliver_dest),
      .m_deliver_bsn    (b_deliver_bsn),
      .m_deliver_payload(b_deliver_payload)
  );

  for (genvar p = 0; p < PATHS; p++) begin : g_line
    tro_partner_line u_a_to_b (
        .clk       (clk),
        .s_tx_valid(a_tx_valid[p]),
        .s_tx_ready(a_tx_ready[p]),
        .s_tx_data (a_tx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W]),
        .m_rx_valid(b_rx_valid[p]),
        .m_rx_data (b_rx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W]),
        .m_rx_rel  (b_rx_rel[p*`TRO_BEAT_REL_W+:`TRO_BEAT_REL_W])
    );

    tro_partner_line u_b_to_a (
        .clk       (clk),
        .s_tx_valid(b_tx_valid[p]),
        .s_tx_ready(b_tx_ready[p]),
        .s_tx_data (b_tx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W]),
        .m_rx_valid(a_rx_valid[p]),
        .m_rx_data (a_rx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W]),
        .m_rx_rel  (a_rx_rel[p*`TRO_BEAT_REL_W+:`TRO_BEAT_REL_W])
    );
  end

  tro_traffic_source_bfm #(
      .SOURCE(SOURCE_A)
  ) u_source_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_flit_valid  (a_flit_valid),
      .m_flit_ready  (a_flit_ready),
      .m_flit_vc     (a_flit_vc),
      .m_flit_dest   (a_flit_dest),
      .m_flit_payload(a_flit_payload)
  );

  tro_traffic_source_bfm #(
      .SOURCE(SOURCE_B)
  ) u_source_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_flit_valid  (b_flit_valid),
      .m_flit_ready  (b_flit_ready),
      .m_flit_vc     (b_flit_vc),
      .m_flit_dest   (b_flit_dest),
      .m_flit_payload(b_flit_payload)
  );

  tro_delivery_scoreboard #(
      .SENDERS  (2),
      .RECEIVERS(2)
  ) u_scoreboard (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_sent_valid  ({b_flit_valid && b_flit_ready, a_flit_valid && a_flit_ready}),
      .s_sent_payload({b_flit_payload, a_flit_payload}),
      .s_got_valid   ({b_deliver_valid, a_deliver_valid}),
      .s_got_vc      ({b_deliver_vc, a_deliver_vc}),
      .s_got_dest    ({b_deliver_dest, a_deliver_dest}),
      .s_got_payload ({b_deliver_payload, a_deliver_payload})
  );

  // Checks and the final line

  // Events the partners count, at either end. The covergroup takes a sample
  // in the cycle a count rises, read at the falling edge.
  typedef enum int {
    CoverReplaySent,
    CoverNakReceived,
    CoverCrcError,
    CoverBitCorrected,
    CoverDecodeFailure,
    CoverDuplicate,
    CoverOldDuplicate,
    CoverControlSent,
    CoverRestart,
    CoverMismatch,
    CoverInitialization,
    CoverInitDiscard,
    CoverTimeout,
    CoverCount
  } cover_e;

  covergroup partner_cg with function sample (cover_e point);
    event_cp: coverpoint point {
      bins replay_sent = {CoverReplaySent};
      bins nak_received = {CoverNakReceived};
      bins crc_error = {CoverCrcError};
      bins bit_corrected = {CoverBitCorrected};
      bins decode_failure = {CoverDecodeFailure};
      bins duplicate = {CoverDuplicate};
      bins old_duplicate = {CoverOldDuplicate};
      bins control_sent = {CoverControlSent};
      bins restart = {CoverRestart};
      bins mismatch = {CoverMismatch};
      bins initialization = {CoverInitialization};
      bins init_discard = {CoverInitDiscard};
      bins timeout = {CoverTimeout};
    }
  endgroup

  covergroup layout_cg with function sample (int paths, bit alone);
    paths_cp: coverpoint paths {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    reset_cp: coverpoint alone {
      bins both_reset = {1'b0};
      bins reset_alone = {1'b1};
    }
  endgroup

  partner_cg partner_coverage = new();
  layout_cg layout_coverage = new();

  function automatic int cover_count(input cover_e point);
    case (point)
      CoverReplaySent: return u_a.replays_sent + u_b.replays_sent;
      CoverNakReceived: return u_a.naks_received + u_b.naks_received;
      CoverCrcError: return u_a.crc_errors + u_b.crc_errors;
      CoverBitCorrected: return u_a.corrected_bits + u_b.corrected_bits;
      CoverDecodeFailure: return u_a.decode_failures + u_b.decode_failures;
      CoverDuplicate: return u_a.duplicates + u_b.duplicates;
      CoverOldDuplicate: return u_a.old_duplicates + u_b.old_duplicates;
      CoverControlSent: return u_a.control_sent + u_b.control_sent;
      CoverRestart: return u_a.restarts + u_b.restarts;
      CoverMismatch: return u_a.mismatches + u_b.mismatches;
      CoverInitialization: return u_a.initializations + u_b.initializations;
      CoverInitDiscard: return u_a.init_discards + u_b.init_discards;
      CoverTimeout: return u_a.timeouts + u_b.timeouts;
      default: return 0;
    endcase
  endfunction

  `TRO_COVER_SAMPLE(partner_coverage)

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR cycle %0d tb_partner_loop: %s", cycle, what);
    end
  endtask

  `TRO_BENCH_FINISH("partner_loop", passed + u_scoreboard.passed, failed + u_scoreboard.failed)

  initial begin : watchdog
    wait (cycle >= longint'(WATCHDOG_CYCLES));
    check(1'b0, $sformatf("cycle watchdog expired at %0d cycles", WATCHDOG_CYCLES));
    finish_test();
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Model checks against the worked examples and the code itself

  task automatic check_codec();
    header_t h;
    logic [31:0] word;
    frame_t frame;
    frame_t decoded;
    block_t block;
    block_t damaged;
    int corrected;
    bit clean;
    int row;
    int column;
    int flipped;

    h.kind = `TRO_KIND_DATA;
    h.epoch = 1'b1;
    h.psn = 7'd5;
    h.bsn = 10'd700;
    h.vc = `TRO_VC_RESPONSE;
    h.dest = 4'd9;
    h.ack_path = 2'd2;
    h.ack_epoch = 1'b0;
    h.ack_base = 7'd120;
    h.ack_nak = 1'b0;
    h.ack_chunk = 3'd3;
    h.ack_map = 8'h81;
    h.credit_vc = `TRO_VC_REQUEST;
    h.credit_count = 10'd1000;
    h.rx_health = 4'b0100;
    check(pack_header(h) == EXAMPLE_HEADER, $sformatf(
          "header example packs to %016h", pack_header(h)));
    check(unpack_header(EXAMPLE_HEADER) == h, "header example does not unpack to its fields");

    word = '0;
    word[0*`TRO_LS_PATH_W+1+:`TRO_TX_STATE_W] = `TRO_TX_UP;
    word[1*`TRO_LS_PATH_W+1+:`TRO_TX_STATE_W] = `TRO_TX_DRAINING;
    word[1*`TRO_LS_PATH_W+`TRO_LS_PARK] = 1'b1;
    word[`TRO_LS_COUNTER] = `TRO_LS_COUNTER_W'(5);
    word[`TRO_LS_PSN_LOW] = 7'd17;
    check(word == EXAMPLE_LINK_STATE, $sformatf("link-state example gives %08h", word));

    frame = '0;
    for (int i = 0; i < CRC_CHECK_TEXT.len(); i++) frame[8*i+:8] = CRC_CHECK_TEXT[i];
    check(crc32_bytes(frame, CRC_CHECK_TEXT.len()) == CRC_CHECK_VALUE, "CRC-32 check value");

    for (int i = 0; i < `TRO_FRAME_BITS; i += 32) frame[i+:32] = $urandom;
    frame = seal_frame(frame);
    check(crc32_bytes(frame, `TRO_FRAME_BYTES) == `TRO_CRC_RESIDUE,
          "CRC residue of a sealed frame");

    // Encoded block: every row and column a codeword, shortened bits zero
    block = encode(frame);
    clean = 1'b1;
    for (int r = 0; r < `TRO_CODE_N; r++) begin
      if (syndrome(block[`TRO_ROW_W*r+:`TRO_ROW_W]) != 0) clean = 1'b0;
    end
    for (int c = 0; c < `TRO_CODE_N; c++) begin
      logic [`TRO_CODE_N-1:0] column_word;
      for (int r = 0; r < `TRO_CODE_N; r++) column_word[r] = block[`TRO_ROW_W*r+c];
      if (syndrome(column_word) != 0) clean = 1'b0;
    end
    check(clean, "encoded block has a row or column with a nonzero syndrome");
    check(
        block[`TRO_ROW_W*`TRO_LAST_INFO_ROW+`TRO_LAST_ROW_FRAME_COLS+:`TRO_CODE_K-`TRO_LAST_ROW_FRAME_COLS] == 0,
        "shortened bits of an encoded block are not zero");
    check(hard_decode(block, decoded, corrected) && decoded == frame && corrected == 0,
          "clean block does not decode to its frame unchanged");

    // One error in each of twelve rows is corrected
    damaged = block;
    flipped = 0;
    for (int r = 0; r < 12; r++) begin
      row = r * 5;
      do
      column = int'($urandom % `TRO_CODE_N);
      while (row == `TRO_LAST_INFO_ROW && column >= `TRO_LAST_ROW_FRAME_COLS &&
             column < `TRO_CODE_K);
      damaged[`TRO_ROW_W*row+column] = !damaged[`TRO_ROW_W*row+column];
      flipped++;
    end
    check(hard_decode(damaged, decoded, corrected) && decoded == frame && corrected == flipped,
          $sformatf("%0d single-row errors not corrected (%0d corrections)", flipped, corrected));

    // A square of four errors defeats both passes
    damaged = block;
    damaged[`TRO_ROW_W*3+10] = !damaged[`TRO_ROW_W*3+10];
    damaged[`TRO_ROW_W*3+20] = !damaged[`TRO_ROW_W*3+20];
    damaged[`TRO_ROW_W*9+10] = !damaged[`TRO_ROW_W*9+10];
    damaged[`TRO_ROW_W*9+20] = !damaged[`TRO_ROW_W*9+20];
    check(!hard_decode(damaged, decoded, corrected), "four errors in a square decoded as clean");
  endtask

  // Bring-up, traffic phases and drain

  task automatic set_lines(input real a_to_b, input real b_to_a);
    for (int p = 0; p < PATHS; p++) begin
      case (p)
        0: begin
          g_line[0].u_a_to_b.set_ber(a_to_b);
          g_line[0].u_b_to_a.set_ber(b_to_a);
        end
        1: begin
          g_line[1].u_a_to_b.set_ber(a_to_b);
          g_line[1].u_b_to_a.set_ber(b_to_a);
        end
        2: begin
          g_line[2].u_a_to_b.set_ber(a_to_b);
          g_line[2].u_b_to_a.set_ber(b_to_a);
        end
        default: begin
          g_line[3].u_a_to_b.set_ber(a_to_b);
          g_line[3].u_b_to_a.set_ber(b_to_a);
        end
      endcase
    end
  endtask

  function automatic int skew();
    return int'($urandom % (SKEW_MAX + 1));
  endfunction

  function automatic int valid_rate();
    return 900 + int'($urandom % 101);
  endfunction

  task automatic set_line_timing();
    g_line[0].u_a_to_b.set_skews(skew(), skew(), skew(), skew());
    g_line[0].u_b_to_a.set_skews(skew(), skew(), skew(), skew());
    g_line[1].u_a_to_b.set_skews(skew(), skew(), skew(), skew());
    g_line[1].u_b_to_a.set_skews(skew(), skew(), skew(), skew());
    g_line[2].u_a_to_b.set_skews(skew(), skew(), skew(), skew());
    g_line[2].u_b_to_a.set_skews(skew(), skew(), skew(), skew());
    g_line[3].u_a_to_b.set_skews(skew(), skew(), skew(), skew());
    g_line[3].u_b_to_a.set_skews(skew(), skew(), skew(), skew());
    g_line[0].u_a_to_b.set_rates(valid_rate(), valid_rate());
    g_line[0].u_b_to_a.set_rates(valid_rate(), valid_rate());
    g_line[1].u_a_to_b.set_rates(valid_rate(), valid_rate());
    g_line[1].u_b_to_a.set_rates(valid_rate(), valid_rate());
    g_line[2].u_a_to_b.set_rates(valid_rate(), valid_rate());
    g_line[2].u_b_to_a.set_rates(valid_rate(), valid_rate());
    g_line[3].u_a_to_b.set_rates(valid_rate(), valid_rate());
    g_line[3].u_b_to_a.set_rates(valid_rate(), valid_rate());
  endtask

  task automatic wait_until_up(output bit up);
    int waited;
    waited = 0;
    while (!(u_a.bundle_up() && u_b.bundle_up()) && waited < BRING_UP_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    up = u_a.bundle_up() && u_b.bundle_up();
    $display("tb_partner_loop: bundle up at cycle %0d with %0d paths", cycle, path_count);
  endtask

  task automatic wait_for_drain(output bit drained);
    int waited;
    waited = 0;
    while (!(u_a.idle() && u_b.idle() && u_scoreboard.outstanding() == 0 &&
             !a_flit_valid && !b_flit_valid) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    drained = u_a.idle() && u_b.idle() && u_scoreboard.outstanding() == 0;
  endtask

  task automatic report_partner(input string name, input int flits0, input int flits1,
                                input int replays, input int naks, input int timeouts,
                                input int failures, input int crc, input int corrected,
                                input int duplicates, input int old_duplicates, input int control);
    $display(
        "%s: %0d + %0d new flits, %0d replays, %0d control, %0d NAKs received, %0d timeouts, %0d decode failures, %0d CRC errors, %0d bits corrected, %0d + %0d duplicates",
        name, flits0, flits1, replays, control, naks, timeouts, failures, crc, corrected,
        duplicates, old_duplicates);
  endtask

  initial begin : main
    bit up;
    bit drained;
    int wrap_waited;
    int initializations;

    // The seed picks the path count, and seeds above the fourth reset B alone
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = int'($urandom % 1000);
    path_count = 1 + seed_value % PATHS;
    reset_alone = (seed_value - 1) / PATHS % 2 == 1;
    layout_coverage.sample(path_count, reset_alone);

    rst_n = 1'b0;
    b_rst_n = 1'b0;
    wait_cycles(2);
    u_a.name = "partner_a";
    u_b.name = "partner_b";
    check_codec();

    // Settings go in while reset is held, after the models' own defaults
    for (int p = 0; p < PATHS; p++) begin
      u_a.path_enable[p]   = p < path_count;
      u_b.path_enable[p]   = p < path_count;
      u_a.new_flit_path[p] = p == 0;
    end
    u_scoreboard.receiver_of_source[SOURCE_A] = RECEIVER_B;
    u_scoreboard.receiver_of_source[SOURCE_B] = RECEIVER_A;

    wait_cycles(4);
    set_line_timing();
    set_lines(0.0, BER_LOW);
    @(negedge clk);
    rst_n   = 1'b1;
    b_rst_n = 1'b1;

    wait_until_up(up);
    check(up, $sformatf("bundle of %0d paths not up after %0d cycles", path_count, BRING_UP_LIMIT));
    if (!up) finish_test();

    // Wrap phase: A sends requests alone on path 0 and loses BSN 1020
    u_a.request_loss(LOSS_DATA, 0, int'(`TRO_VC_REQUEST), WRAP_BSN, ANY, DAMAGE_LINE);
    u_source_a.response_permille = 0;
    u_source_a.gap_max = 0;
    u_source_a.enable = 1'b1;
    u_source_b.enable = 1'b1;
    wrap_waited = 0;
    while (u_a.flits_sent[0] < WRAP_FLITS && wrap_waited < WRAP_LIMIT) begin
      @(posedge clk);
      wrap_waited++;
    end
    check(u_a.losses_done.size() == 1, "wrap loss was not applied");
    if (u_a.losses_done.size() == 1)
      check(u_a.losses_done[0].bsn == WRAP_BSN && u_a.losses_done[0].psn == WRAP_PSN, $sformatf(
            "wrap loss hit BSN %0d PSN %0d, not BSN %0d PSN %0d",
            u_a.losses_done[0].bsn,
            u_a.losses_done[0].psn,
            WRAP_BSN,
            WRAP_PSN
            ));
    check(u_a.replays_sent >= 1, "lost flit at the wrap was not replayed");
    $display("tb_partner_loop: wrap phase done at cycle %0d", cycle);

    // Low noise on every path, with forced losses at both ends
    for (int p = 0; p < PATHS; p++) u_a.new_flit_path[p] = 1'b1;
    u_source_a.response_permille = 500;
    u_source_a.gap_max = 6;
    u_source_b.gap_max = 6;
    set_lines(BER_LOW, BER_LOW);
    u_a.request_loss(LOSS_ACK_CARRIER, ANY, ANY, ANY, ANY, DAMAGE_LINE);
    u_b.request_loss(LOSS_ACK_CARRIER, ANY, ANY, ANY, ANY, DAMAGE_LINE);
    u_a.request_loss(LOSS_DATA, ANY, ANY, ANY, ANY, DAMAGE_CRC);
    u_b.request_loss(LOSS_DATA, ANY, int'(`TRO_VC_RESPONSE), ANY, ANY, DAMAGE_LINE);
    wait_cycles(NOISE_PHASE_CYCLES);
    check(u_a.loss_requests.size() == 0 && u_b.loss_requests.size() == 0, $sformatf(
          "forced losses not applied: %0d at A, %0d at B",
          u_a.loss_requests.size(),
          u_b.loss_requests.size()
          ));
    $display("tb_partner_loop: low-noise phase done at cycle %0d", cycle);

    // A restarts its last path under traffic. B sees RESTART on that path and
    // restarts too, and the open flits of both ends go out again.
    u_a.force_restart(path_count - 1);
    wait_cycles(1);
    wait_until_up(up);
    check(up, $sformatf("bundle not up again after the restart of path %0d", path_count - 1));
    check(u_a.restarts == 1 && u_b.restarts == 1, $sformatf(
          "restart of path %0d: %0d restarts at A, %0d at B, expected one each",
          path_count - 1,
          u_a.restarts,
          u_b.restarts
          ));

    // High noise
    set_lines(BER_HIGH, BER_HIGH);
    wait_cycles(NOISE_PHASE_CYCLES);
    check(u_a.corrected_bits > 0 && u_b.corrected_bits > 0, "no bit was corrected under noise");
    $display("tb_partner_loop: high-noise phase done at cycle %0d", cycle);

    // A restarts its last path again while configured for the wrong bundle.
    // Both ends must refuse the exchange until the configuration is mended.
    set_lines(BER_LOW, BER_LOW);
    u_a.bundle_cfg = BUNDLE + 1;
    u_a.force_restart(path_count - 1);
    wait_cycles(MISMATCH_CYCLES);
    check(u_a.mismatches >= 1 && u_b.mismatches >= 1 && !u_a.bundle_up() && !u_b.bundle_up(),
          $sformatf("bundle mismatch: %0d refusals at A, %0d at B", u_a.mismatches, u_b.mismatches
          ));
    u_a.bundle_cfg = BUNDLE;
    wait_until_up(up);
    check(up, "bundle not up again after the mismatch was mended");
    check(u_a.restarts == 2 && u_b.restarts == 2, $sformatf(
          "%0d restarts at A and %0d at B, expected two each", u_a.restarts, u_b.restarts));
    check(u_b.crc_errors >= 1, "the bad-CRC loss was not seen by B");
    check(u_b.replays_sent >= 1, "B did not replay its lost data flit");

    // B alone is reset under traffic. Its paths restart, A restarts with them
    // and initializes the bundle, and what either end held may be discarded.
    // B keeps its paths silent for the default restart hold-off after the
    // reset. Restarting at once, it sent its INIT while older flits were
    // still on a slower path, and the first of them to reach A ended A's
    // answering and landed in the fresh reorder window.
    if (reset_alone) begin
      initializations = u_a.initializations;
      u_b.reset_holdoff = RESTART_HOLDOFF;
      b_rst_n = 1'b0;
      wait_cycles(RESET_CYCLES);
      b_rst_n = 1'b1;
      for (
          int waited = 0;
          waited < BRING_UP_LIMIT && u_a.initializations == initializations;
          waited++
      )
      @(posedge clk);
      check(u_a.initializations == initializations + 1, "A did not initialize the bundle");
      u_scoreboard.allow_initialization_loss();
      wait_cycles(1);
      wait_until_up(up);
      check(up, "bundle not up again after B was reset alone");
      $display("tb_partner_loop: B reset alone, A discarded %0d flits", u_a.init_discards);
    end

    // Drain on clean lines. B loses a data flit that leaves its queues empty,
    // so only the control flits' next PSN can NAK it before the timer.
    set_lines(0.0, 0.0);
    u_source_a.enable = 1'b0;
    u_b.request_loss(LOSS_LAST_DATA, ANY, ANY, ANY, ANY, DAMAGE_LINE);
    u_a.request_loss(LOSS_CONTROL, ANY, ANY, ANY, ANY, DAMAGE_LINE);
    for (int waited = 0; waited < LAST_DATA_WAIT && u_b.loss_requests.size() != 0; waited++)
    @(posedge clk);
    u_source_b.enable = 1'b0;
    wait_for_drain(drained);
    check(u_a.loss_requests.size() == 0 && u_b.loss_requests.size() == 0,
          "forced losses of the drain not applied");
    check(drained, $sformatf(
          "not drained after %0d cycles: %0d flits outstanding, %0d and %0d entries in use",
          DRAIN_LIMIT,
          u_scoreboard.outstanding(),
          u_a.entries_in_use(),
          u_b.entries_in_use()
          ));

    u_scoreboard.final_check();
    report_partner("partner_a", u_a.flits_sent[0], u_a.flits_sent[1], u_a.replays_sent,
                   u_a.naks_received, u_a.timeouts, u_a.decode_failures, u_a.crc_errors,
                   u_a.corrected_bits, u_a.duplicates, u_a.old_duplicates, u_a.control_sent);
    report_partner("partner_b", u_b.flits_sent[0], u_b.flits_sent[1], u_b.replays_sent,
                   u_b.naks_received, u_b.timeouts, u_b.decode_failures, u_b.crc_errors,
                   u_b.corrected_bits, u_b.duplicates, u_b.old_duplicates, u_b.control_sent);
    check(
        u_scoreboard.sent > WRAP_FLITS &&
              u_scoreboard.delivered + u_scoreboard.discarded == u_scoreboard.sent &&
              (reset_alone || u_scoreboard.discarded == 0),
        $sformatf(
        "%0d flits sent, %0d delivered, %0d discarded by initialization",
        u_scoreboard.sent,
        u_scoreboard.delivered,
        u_scoreboard.discarded
        ));
    check(u_a.protocol_errors == 0 && u_b.protocol_errors == 0, "protocol errors seen");
    check(u_a.beyond_credit == 0 && u_b.beyond_credit == 0, "flits beyond the granted credit");
    check(u_b.replays_sent >= 1, "B did not replay the last data flit it lost");

    // Every loss here is followed by a later PSN or a control flit, so a
    // replay timer expiry means a NAK went missing. Only A's flits to a
    // partner that was just reset may time out.
    check(u_b.timeouts == 0 && (reset_alone || u_a.timeouts == 0), $sformatf(
          "replay timeouts: %0d at A, %0d at B", u_a.timeouts, u_b.timeouts));
    finish_test();
  end

endmodule

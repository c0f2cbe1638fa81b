// Soft path tests: escalated blocks through the queue and the soft decoders

localparam int DAMAGE_SOFT = 3;
localparam int DAMAGE_SOFT_POISON = 4;
localparam int CNT_ESCALATED = 1;
localparam int CNT_OVERFLOW = 2;
localparam int CNT_SOFT_OK = 3;
localparam int CNT_SOFT_FAIL = 4;
localparam int CNT_NAK_SENT = 6;
localparam int SOFT_SETTLE = 1500;
localparam int SOFT_POLL_LIMIT = 2000;
localparam logic [11:0] REG_LOAD = 12'h110;
localparam logic [31:0] LOAD_NEVER_LOW = 32'h0000_5000;

// Patterns made by the fixed-point model, in the test case folder
localparam string SOFT_SQUARE = "soft_square.hex";
localparam string SOFT_MISCORRECT = "soft_miscorrect.hex";
localparam string SOFT_LONG = "soft_long.hex";
localparam string SOFT_FAILURE = "soft_failure.hex";

// Overflow: two escalations on each of eight paths at once, against four
// queue entries and two decoders
localparam int OVERFLOW_PER_PATH = 2;

// Poison: received flits the partner loses after the forged record
localparam int POISON_RX_LOSSES = 10;
localparam int POISON_HOLD = 1500;

// Path down in soft decoding: cycles after the escalation is counted before
// the path is disabled, long enough for the copy into the queue
localparam int DOWN_AFTER_ESCALATION = 80;
localparam int SLOW_LINE_PERMILLE = 60;
localparam int DOWN_ROUNDS = 3;

function automatic string soft_test_name(input int index);
  case (index)
    0: return "soft_in_order";
    1: return "soft_overflow";
    2: return "soft_path_down";
    3: return "soft_miscorrection";
    4: return "soft_ignored_fields";
    5: return "soft_nak_held";
    6: return "soft_failure";
    7: return "soft_ignored_control";
    default: return $sformatf("soft_%0d", index);
  endcase
endfunction

task automatic soft_test(input int index);
  case (index)
    0: soft_in_order();
    1: soft_overflow();
    2: soft_path_down();
    3: soft_miscorrection();
    4: soft_ignored_fields(LOSS_DATA);
    5: soft_nak_held();
    6: soft_failure();
    7: soft_ignored_fields(LOSS_CONTROL);
    default: check(1'b0, $sformatf("no soft test %0d", index));
  endcase
endtask

// Reliabilities of soft-damaged blocks go on the line into the block beside
// the partner's beats. The line model takes a beat's reliabilities at the
// rising edge that accepts it, so they are set at the falling edge before.

string soft_case_dir = "dv/tests/cases";

initial void'($value$plusargs("soft_cases=%s", soft_case_dir));

`define SOFT_BEAT(b) \
  if (`PARTNER(b).tx_rel_valid[index] && `PARTNER(b).tx_block_valid[index] && \
      `PARTNER(b).tx_position[index] != 0) begin \
    rel = `PARTNER(b).tx_rel[index][`PARTNER(b).tx_beat[index]*`TRO_BEAT_REL_W+:`TRO_BEAT_REL_W]; \
    return 1'b1; \
  end

function automatic bit soft_beat(input int b, input int index, output logic [`TRO_BEAT_REL_W-1:0] rel);
  rel = '1;
  case (b)
    0: `SOFT_BEAT(0)
    1: `SOFT_BEAT(1)
    2: `SOFT_BEAT(2)
    default: `SOFT_BEAT(3)
  endcase
  return 1'b0;
endfunction

`undef SOFT_BEAT

for (genvar p = 0; p < PATHS; p++) begin : g_soft_rel
  always @(negedge clk) begin
    logic [`TRO_BEAT_REL_W-1:0] rel;
    if (wire_bundle[p] != NONE && soft_beat(wire_bundle[p], wire_index[p], rel))
      g_path[p].u_up.rel = rel;
  end
end

// Partner figures the tests read

function automatic int soft_damages_of(input int b);
  case (b)
    0: return `PARTNER(0).soft_damages;
    1: return `PARTNER(1).soft_damages;
    2: return `PARTNER(2).soft_damages;
    default: return `PARTNER(3).soft_damages;
  endcase
endfunction

function automatic int soft_escalations_of(input int b);
  case (b)
    0: return `PARTNER(0).soft_escalations;
    1: return `PARTNER(1).soft_escalations;
    2: return `PARTNER(2).soft_escalations;
    default: return `PARTNER(3).soft_escalations;
  endcase
endfunction

function automatic int naks_received_of(input int b);
  case (b)
    0: return `PARTNER(0).naks_received;
    1: return `PARTNER(1).naks_received;
    2: return `PARTNER(2).naks_received;
    default: return `PARTNER(3).naks_received;
  endcase
endfunction

function automatic int soft_pattern_size_of(input int b);
  case (b)
    0: return `PARTNER(0).soft_pattern_size;
    1: return `PARTNER(1).soft_pattern_size;
    2: return `PARTNER(2).soft_pattern_size;
    default: return `PARTNER(3).soft_pattern_size;
  endcase
endfunction

task automatic soft_load(input int b, input string file);
  `ON_PARTNER(b, load_soft_pattern({soft_case_dir, "/", file}))
  check(soft_pattern_size_of(b) != 0, $sformatf("pattern %s/%s not loaded", soft_case_dir, file));
endtask

task automatic soft_sum_bundles(input int i, output int total);
  logic [31:0] data;
  total = 0;
  for (int b = 0; b < BUNDLES; b++) begin
    if (!bundle_used(b)) continue;
    reg_read(reg_bundle_cnt(b, i), data);
    total += int'(data);
  end
endtask

task automatic soft_wait_counter(input int p, input int i, input int wanted, output bit reached);
  int value;
  int waited;
  waited = 0;
  read_counter(p, i, value);
  while (value < wanted && waited < SOFT_POLL_LIMIT) begin
    run_cycles(4);
    waited += 4;
    read_counter(p, i, value);
  end
  reached = value >= wanted;
  check(reached, $sformatf("path %0d counter %0d stayed at %0d, below %0d", p, i, value, wanted));
endtask

// Records for bundle position 0 that partner 0 receives, while the bench
// watches one PSN of the block's path there: NAKs of it, and maps that show
// later PSNs received
bit soft_watch = 1'b0;
int soft_watch_psn;
int soft_gap_records;
int soft_gap_widest;
int soft_nak_records;
longint soft_nak_cycle;

// The records the partner receives for the block's path at position 0
task automatic soft_watch_record(input bit valid, input logic [`TRO_PSN_W-1:0] base, input bit nak,
                                 input logic [`TRO_PSN_WINDOW-1:0] map);
  int widest;
  if (!valid || int'(base) != soft_watch_psn) return;
  if (nak) begin
    soft_nak_records++;
    if (soft_nak_records == 1) begin
      soft_nak_cycle = cycle;
      $display("tb_top_link: cycle %0d the block NAKs soft-damaged PSN %0d", cycle, base);
    end
  end
  if (map != 0) begin
    soft_gap_records++;
    widest = 0;
    for (int i = 0; i < `TRO_PSN_WINDOW; i++) if (map[i]) widest = i;
    if (widest > soft_gap_widest) soft_gap_widest = widest;
  end
endtask

// Starts the watch on the PSN of partner 0's first damaged flit
task automatic soft_watch_damaged();
  int waited;
  soft_gap_records = 0;
  soft_gap_widest = 0;
  soft_nak_records = 0;
  waited = 0;
  while (g_bundle[0].u_partner.losses_done.size() == 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(g_bundle[0].u_partner.losses_done.size() != 0, "soft damage not applied");
  if (g_bundle[0].u_partner.losses_done.size() == 0) return;
  soft_watch_psn = g_bundle[0].u_partner.losses_done[0].psn;
  soft_watch = 1'b1;
endtask

task automatic soft_watch_block(input block_t block);
  frame_t frame;
  int corrected;
  header_t h;
  logic [`TRO_PAYLOAD_W-1:0] content;
  if (!hard_decode(block, frame, corrected) || !crc_ok(frame)) return;
  h = unpack_header(frame[`TRO_HDR_W-1:0]);
  if (h.ack_path == 0)
    soft_watch_record(1'b1, h.ack_base, h.ack_nak,
                      `TRO_PSN_WINDOW'(h.ack_map) << (`TRO_ACK_MAP_W * h.ack_chunk));
  if (h.kind == `TRO_KIND_CONTROL) begin
    content = frame[`TRO_PAYLOAD_LSB+:`TRO_PAYLOAD_W];
    soft_watch_record(content[`TRO_CTL_REC_VALID], content[2+:`TRO_PSN_W],
                      content[`TRO_CTL_REC_NAK], content[10+:`TRO_PSN_WINDOW]);
  end
endtask

always @(negedge clk) begin
  if (soft_watch)
    for (int i = 0; i < 2; i++)
      if (g_bundle[0].u_partner.blk_valid[i])
        soft_watch_block(g_bundle[0].u_partner.blk_data[i*BLOCK_W+:BLOCK_W]);
end

task automatic soft_show_paths(input int count);
  logic [31:0] status;
  for (int p = 0; p < count; p++) begin
    reg_read(reg_path_status(p), status);
    $display("tb_top_link: cycle %0d path %0d status 0x%08h", cycle, p, status);
  end
endtask

// The load never counts as low, so no path is drained for parking while
// these tests hold the traffic back
task automatic soft_start(output bit up);
  set_all_lines(0.0, LINE_RATE_PERMILLE, 1000);
  set_all_skews(4);
  start("bring-up", up);
  reg_write(REG_LOAD, LOAD_NEVER_LOW);
endtask

// A bundle of two paths with traffic in both directions
task automatic soft_two_paths(output bit up);
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  soft_start(up);
endtask

// Every escalation of the block ends once: a soft result or an overflow
task automatic soft_check_ends(input int escalated_wanted, input int soft_ok_wanted, output int overflow);
  int escalated;
  int soft_ok;
  int soft_fail;
  sum_counter(CNT_ESCALATED, escalated);
  sum_counter(CNT_SOFT_OK, soft_ok);
  sum_counter(CNT_SOFT_FAIL, soft_fail);
  sum_counter(CNT_OVERFLOW, overflow);
  check(escalated == escalated_wanted, $sformatf(
        "%0d escalations counted for %0d soft-damaged blocks", escalated, escalated_wanted));
  if (soft_ok_wanted >= 0)
    check(soft_ok == soft_ok_wanted && soft_fail == 0 && overflow == 0, $sformatf(
          "escalations ended with %0d soft results, %0d soft failures and %0d overflows, expected %0d results",
          soft_ok, soft_fail, overflow, soft_ok_wanted));
  else
    check(soft_ok + soft_fail + overflow == escalated && soft_fail == 0, $sformatf(
          "%0d escalations ended with %0d soft results, %0d soft failures and %0d overflows",
          escalated, soft_ok, soft_fail, overflow));
endtask

// 1. A block only the soft decoder clears, delivered through the soft path
task automatic soft_in_order();
  bit up;
  bit drained;
  int overflow;
  int crc_errors;
  int naks_before;
  int naks_sent;
  int flits_rx;
  int duplicates;
  int escalated[2];
  soft_two_paths(up);
  if (!up) return;
  soft_load(0, SOFT_SQUARE);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);

  sum_counter(CNT_NAK_SENT, naks_before);
  g_bundle[0].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  soft_watch_damaged();
  run_cycles(SOFT_SETTLE);
  soft_watch = 1'b0;
  drain("soft in order", drained);

  check(soft_damages_of(0) == 1 && soft_escalations_of(0) == 1,
        "the partner's damaged block does not fail hard decoding");
  for (int p = 0; p < 2; p++) read_counter(p, CNT_ESCALATED, escalated[p]);
  check(escalated[0] == 1 && escalated[1] == 0, $sformatf(
        "escalations: %0d on path 0, %0d on path 1, expected 1 and 0", escalated[0], escalated[1]));
  soft_check_ends(1, 1, overflow);
  sum_counter(CNT_CRC_ERROR, crc_errors);
  sum_counter(CNT_NAK_SENT, naks_sent);
  sum_counter(CNT_FLIT_RX, flits_rx);
  soft_sum_bundles(BCNT_DUPLICATE, duplicates);
  check(crc_errors == 0 && naks_sent == naks_before && soft_nak_records == 0, $sformatf(
        "%0d CRC errors, the block set its NAK %0d times (%0d before the damage), %0d records NAKed the soft PSN %0d",
        crc_errors, naks_sent, naks_before, soft_nak_records, soft_watch_psn));
  check(pt_replays[0] == 0 && naks_received_of(0) == 0 && pt_timeouts[0] == 0, $sformatf(
        "the partner replayed %0d flits after %0d NAKs and %0d timeouts", pt_replays[0],
        naks_received_of(0), pt_timeouts[0]));
  check(flits_rx == u_scoreboard.sent && duplicates == 0, $sformatf(
        "%0d flits stored and %0d duplicates for %0d sent", flits_rx, duplicates, u_scoreboard.sent));
endtask

// 2. More escalations at once than the queue and the decoders hold
task automatic soft_overflow();
  bit up;
  bit drained;
  int overflow;
  int damaged;
  int escalations;
  int replays;
  int naks;
  int crc_errors;
  int downs;
  int duplicates;
  clear_layout();
  for (int p = 0; p < PATHS; p++) add_path(p, p / 2, p % 2);
  route_over_bundles();
  soft_start(up);
  if (!up) return;
  for (int b = 0; b < BUNDLES; b++) soft_load(b, SOFT_SQUARE);
  set_traffic(1'b1, 0, 500);
  run_cycles(1000);

  for (int b = 0; b < BUNDLES; b++) begin
    for (int i = 0; i < 2; i++) begin
      repeat (OVERFLOW_PER_PATH) `ON_PARTNER(b, request_loss(LOSS_DATA, i, ANY, ANY, ANY, DAMAGE_SOFT))
    end
  end
  run_cycles(2);
  wait_losses_applied(2000, "soft damage");
  run_cycles(SOFT_SETTLE);
  drain("overflow", drained);

  damaged = 0;
  escalations = 0;
  naks = 0;
  for (int b = 0; b < BUNDLES; b++) begin
    damaged += soft_damages_of(b);
    escalations += soft_escalations_of(b);
    naks += naks_received_of(b);
  end
  check(damaged == PATHS * OVERFLOW_PER_PATH && escalations == damaged, $sformatf(
        "%0d blocks damaged, %0d of them fail hard decoding", damaged, escalations));
  soft_check_ends(PATHS * OVERFLOW_PER_PATH, -1, overflow);
  check(overflow >= 1, "no escalation refused");
  replays = sum_of(pt_replays);
  check(replays == overflow && naks == overflow && sum_of(pt_timeouts) == 0, $sformatf(
        "%0d overflows, the partners got %0d NAKs, replayed %0d flits and timed out %0d times",
        overflow, naks, replays, sum_of(pt_timeouts)));
  for (int b = 0; b < BUNDLES; b++) begin
    int refused[2];
    int escalated[2];
    for (int i = 0; i < 2; i++) begin
      read_counter(2 * b + i, CNT_OVERFLOW, refused[i]);
      read_counter(2 * b + i, CNT_ESCALATED, escalated[i]);
    end
    check(escalated[0] == OVERFLOW_PER_PATH && escalated[1] == OVERFLOW_PER_PATH, $sformatf(
          "bundle %0d: %0d and %0d escalations on its paths, expected %0d each", b, escalated[0],
          escalated[1], OVERFLOW_PER_PATH));
    check(naks_received_of(b) == refused[0] + refused[1], $sformatf(
          "bundle %0d: %0d + %0d overflows, its partner got %0d NAKs", b, refused[0], refused[1],
          naks_received_of(b)));
  end
  sum_counter(CNT_CRC_ERROR, crc_errors);
  sum_counter(CNT_DOWN, downs);
  soft_sum_bundles(BCNT_DUPLICATE, duplicates);
  check(crc_errors == 0 && downs == 0 && duplicates == 0, $sformatf(
        "%0d CRC errors, %0d paths down and %0d duplicates while escalations overflowed",
        crc_errors, downs, duplicates));
  $display("tb_top_link: %0d escalations, %0d refused or abandoned", escalations, overflow);
endtask

// 3. The path goes down while its block is in soft decoding. In the first
// two rounds the block's path is disabled: the first leaves the replay the
// faster way, the second slows the other path's line so that the soft result
// is likely first. In the third the partner restarts its path. Either copy
// may be stored.
task automatic soft_path_down();
  bit up;
  bit drained;
  bit reached;
  int soft_ok;
  int overflow;
  int downs;
  int duplicates_before;
  int duplicates;
  int stored_before[2];
  int stored[2];
  int replays_before;
  soft_two_paths(up);
  if (!up) return;
  soft_load(0, SOFT_LONG);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);
  drain("before", drained);
  if (!drained) return;

  for (int round = 0; round < DOWN_ROUNDS; round++) begin
    // One flit alone, from the partner on its path 0
    soft_sum_bundles(BCNT_DUPLICATE, duplicates_before);
    for (int p = 0; p < 2; p++) read_counter(p, CNT_FLIT_RX, stored_before[p]);
    replays_before = pt_replays[0];
    if (round == 1) begin
      valid_up[1] = SLOW_LINE_PERMILLE;
      line_serial++;
    end
    pt_new_flits[0][1] = 1'b0;
    g_bundle[0].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
    g_bundle[0].u_source.flit_limit = g_bundle[0].u_source.flits_sent[0] +
        g_bundle[0].u_source.flits_sent[1] + 1;
    g_bundle[0].u_source.size_limit = 1;
    set_traffic(1'b1, 0, 500);
    soft_wait_counter(0, CNT_ESCALATED, round + 1, reached);
    if (!reached) return;

    // Down in the middle of the decode
    if (round < 2) begin
      run_cycles(DOWN_AFTER_ESCALATION);
      reg_write(reg_path_cfg(0), path_cfg_value(1'b0, 0, 0));
    end else begin
      g_bundle[0].u_partner.force_restart(0);
      soft_wait_counter(0, CNT_DOWN, round + 1, reached);
    end
    read_counter(0, CNT_SOFT_OK, soft_ok);
    check(soft_ok == round, $sformatf(
          "round %0d: the soft decode had ended (%0d results) before the path went down", round,
          soft_ok));
    soft_wait_counter(0, CNT_SOFT_OK, round + 1, reached);
    run_cycles(300);
    if (round < 2) reg_write(reg_path_cfg(0), path_cfg_value(1'b1, 0, 0));
    pt_new_flits[0][1] = 1'b1;
    valid_up[1] = LINE_RATE_PERMILLE;
    line_serial++;
    wait_until_up($sformatf("round %0d: path 0 back", round), up);
    soft_show_paths(2);
    if (!up) return;
    drain("path down", drained);
    if (!drained) return;

    // Exactly one of the soft result and the replay is stored
    soft_sum_bundles(BCNT_DUPLICATE, duplicates);
    for (int p = 0; p < 2; p++) read_counter(p, CNT_FLIT_RX, stored[p]);
    check(pt_replays[0] - replays_before == 1, $sformatf(
          "round %0d: the partner replayed %0d flits, expected 1", round,
          pt_replays[0] - replays_before));
    check(duplicates - duplicates_before == 1, $sformatf(
          "round %0d: %0d duplicates for the soft result and its replay", round,
          duplicates - duplicates_before));
    check(stored[0] - stored_before[0] + stored[1] - stored_before[1] == 1, $sformatf(
          "round %0d: %0d stored on path 0 and %0d on path 1 for one flit", round,
          stored[0] - stored_before[0], stored[1] - stored_before[1]));
    $display("tb_top_link: round %0d stored the %s", round,
             stored[0] != stored_before[0] ? "soft result" : "replay");
  end
  soft_check_ends(DOWN_ROUNDS, DOWN_ROUNDS, overflow);
  read_counter(0, CNT_DOWN, downs);
  check(downs == DOWN_ROUNDS, $sformatf("path 0 went down %0d times in %0d rounds", downs,
                                        DOWN_ROUNDS));
  g_bundle[0].u_source.flit_limit = -1;
  g_bundle[0].u_source.size_limit = 4;
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);
  drain("after", drained);
endtask

// 4. The soft decoder lands on a wrong codeword and the CRC rejects it
task automatic soft_miscorrection();
  bit up;
  bit drained;
  int overflow;
  int crc_errors[2];
  int naks_sent;
  int duplicates;
  soft_two_paths(up);
  if (!up) return;
  soft_load(0, SOFT_MISCORRECT);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);

  g_bundle[0].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  run_cycles(2);
  wait_losses_applied(2000, "soft miscorrection");
  run_cycles(SOFT_SETTLE);
  drain("soft miscorrection", drained);

  check(soft_damages_of(0) == 1 && soft_escalations_of(0) == 1,
        "the partner's damaged block does not fail hard decoding");
  soft_check_ends(1, 1, overflow);
  for (int p = 0; p < 2; p++) read_counter(p, CNT_CRC_ERROR, crc_errors[p]);
  read_counter(0, CNT_NAK_SENT, naks_sent);
  soft_sum_bundles(BCNT_DUPLICATE, duplicates);
  check(crc_errors[0] == 1 && crc_errors[1] == 0, $sformatf(
        "CRC errors: %0d on path 0, %0d on path 1, expected 1 and 0", crc_errors[0], crc_errors[1]));
  check(naks_sent >= 1 && naks_received_of(0) == 1 && pt_replays[0] == 1 && pt_timeouts[0] == 0,
        $sformatf(
        "the block set its NAK %0d times, the partner got %0d NAKs, replayed %0d flits and timed out %0d times",
        naks_sent, naks_received_of(0), pt_replays[0], pt_timeouts[0]));
  check(duplicates == 0, $sformatf("%0d duplicates: the miscorrected flit was stored", duplicates));
endtask

// 5. A soft-decoded flit carries an ACK record for PSNs the partner then
// loses, credits far beyond the store, a PSN_LOW far ahead and RESTART for
// its own path. None of them may be applied. Test 8 sends them on a control
// flit, which is discarded whole.
// Lost flits on partner path 1 that its receive window has not reached yet,
// so that no NAK has closed them, and that the forged map acknowledges. The
// record applies only while one of them lies at or below its base.
function automatic int soft_poison_at_risk();
  logic [`TRO_PSN_W-1:0] base_now;
  logic [`TRO_PSN_W-1:0] forged_base;
  logic [`TRO_PSN_W-1:0] psn;
  logic [`TRO_PSN_W-1:0] distance;
  bit in_range;
  int covered;
  base_now = g_bundle[0].u_partner.rx_base[1];
  forged_base = g_bundle[0].u_partner.poison_base;
  in_range = 1'b0;
  covered = 0;
  foreach (g_bundle[0].u_partner.rx_losses_done[k]) begin
    if (g_bundle[0].u_partner.rx_losses_done[k].path != 1) continue;
    psn = `TRO_PSN_W'(g_bundle[0].u_partner.rx_losses_done[k].psn);
    if (!psn_newer(psn, base_now)) continue;
    distance = psn - forged_base;
    if (!psn_newer(psn, forged_base)) in_range = 1'b1;
    if (distance >= 1 && distance < `TRO_ACK_MAP_W) covered++;
  end
  return in_range ? covered : 0;
endfunction

task automatic soft_ignored_fields(input int kind);
  int at_risk;
  bit reached;
  bit up;
  bit drained;
  int overflow;
  int downs;
  int replays;
  int held;
  int head;
  soft_two_paths(up);
  if (!up) return;
  soft_load(0, SOFT_SQUARE);
  g_bundle[0].u_partner.poison_path = 1;
  // Requests only, so that the block has more of them for the partner than
  // its true credits while the partner holds them back
  set_traffic(1'b1, 0, 0);
  run_cycles(1000);

  // A partner with credit to spare fills every block time with data, so a
  // control flit goes out on path 0 only while that path takes no new flits
  if (kind == LOSS_CONTROL) pt_new_flits[0][0] = 1'b0;
  g_bundle[0].u_partner.request_loss(kind, 0, ANY, ANY, ANY, DAMAGE_SOFT_POISON);
  run_cycles(2);
  wait_losses_applied(2000, "poisoned flit");
  pt_new_flits[0][0] = 1'b1;
  repeat (POISON_RX_LOSSES) g_bundle[0].u_partner.request_rx_loss(RX_LOSS_DATA, 1, ANY, ANY, ANY);

  // When the soft result comes, the forged map must cover lost flits that
  // the partner has not NAKed yet, or the record could do no harm
  soft_wait_counter(0, CNT_SOFT_OK, 1, reached);
  at_risk = soft_poison_at_risk();
  $display("tb_top_link: cycle %0d the forged record covers %0d lost flits still open", cycle,
           at_risk);
  check(at_risk >= 1, "the forged record covered no open flit when the soft result came");
  run_cycles(2);
  wait_losses_applied(4000, "receive losses");

  // The partner stops releasing, so only its true credits bound the block
  run_cycles(300);
  pt_hold[0] = 1'b1;
  run_cycles(POISON_HOLD);
  head = int'(g_bundle[0].u_partner.head[0]);
  held = 0;
  for (int d = 0; d < `TRO_BSN_WINDOW; d++)
    if (g_bundle[0].u_partner.store_full[0][`TRO_BSN_W'(head + d)]) held++;
  check(held == g_bundle[0].u_partner.CAPACITY, $sformatf(
        "the block filled %0d of the partner's %0d request credits while it held its flits", held,
        g_bundle[0].u_partner.CAPACITY));
  pt_hold[0] = 1'b0;
  run_cycles(SOFT_SETTLE);
  drain("ignored fields", drained);

  check(soft_damages_of(0) == 1 && soft_escalations_of(0) == 1,
        "the partner's poisoned block does not fail hard decoding");
  soft_check_ends(1, 1, overflow);
  sum_counter(CNT_DOWN, downs);
  sum_counter(CNT_REPLAY, replays);
  check(downs == 0, $sformatf("%0d paths went down after the soft flit showed RESTART", downs));
  check(replays == POISON_RX_LOSSES, $sformatf(
        "the block replayed %0d flits for %0d lost", replays, POISON_RX_LOSSES));
endtask

// 6. Later PSNs of a path commit while its block waits behind two long
// decodes and then decodes: no NAK for it may go out meanwhile
task automatic soft_nak_held();
  longint result_cycle;
  bit up;
  bit drained;
  bit reached;
  int overflow;
  int naks_sent;
  int escalated;
  clear_layout();
  for (int p = 0; p < 4; p++) add_path(p, p / 2, p % 2);
  route_over_bundles();
  soft_start(up);
  if (!up) return;
  soft_load(0, SOFT_LONG);
  soft_load(1, SOFT_LONG);
  set_traffic(1'b1, 0, 500);
  run_cycles(1000);

  // Both decoders take a long block of bundle 1 first
  g_bundle[1].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  g_bundle[1].u_partner.request_loss(LOSS_DATA, 1, ANY, ANY, ANY, DAMAGE_SOFT);
  soft_wait_counter(2, CNT_ESCALATED, 1, reached);
  soft_wait_counter(3, CNT_ESCALATED, 1, reached);

  g_bundle[0].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  soft_watch_damaged();
  soft_wait_counter(0, CNT_SOFT_OK, 1, reached);
  result_cycle = cycle;
  run_cycles(200);
  soft_watch = 1'b0;
  drain("NAK held", drained);

  $display("tb_top_link: %0d records showed later PSNs up to %0d past pending PSN %0d",
           soft_gap_records, soft_gap_widest, soft_watch_psn);
  check(soft_gap_records != 0 && soft_gap_widest >= 8, $sformatf(
        "later PSNs reached only %0d past the pending block in %0d records", soft_gap_widest,
        soft_gap_records));
  check(soft_nak_records == 0, $sformatf(
        "%0d records NAKed PSN %0d, the first at cycle %0d, %s its soft result was counted at cycle %0d",
        soft_nak_records, soft_watch_psn, soft_nak_cycle, soft_nak_cycle < result_cycle ? "before" : "after",
        result_cycle));
  soft_check_ends(3, 3, overflow);
  read_counter(0, CNT_ESCALATED, escalated);
  read_counter(0, CNT_NAK_SENT, naks_sent);
  check(escalated == 1 && naks_sent == 0, $sformatf(
        "path 0: %0d escalations, NAK set %0d times", escalated, naks_sent));
  check(naks_received_of(0) == 0 && pt_replays[0] == 0 && pt_timeouts[0] == 0, $sformatf(
        "the partner got %0d NAKs, replayed %0d flits and timed out %0d times",
        naks_received_of(0), pt_replays[0], pt_timeouts[0]));
endtask

// 7. The soft decoder gives up after four iterations: the flit is dropped,
// counted as a soft failure, NAKed and replayed
task automatic soft_failure();
  bit up;
  bit drained;
  int escalated;
  int soft_ok;
  int soft_fail;
  int overflow;
  int crc_errors;
  int naks_sent;
  int duplicates;
  soft_two_paths(up);
  if (!up) return;
  soft_load(0, SOFT_FAILURE);
  set_traffic(1'b1, 2, 500);
  run_cycles(1000);

  g_bundle[0].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_SOFT);
  run_cycles(2);
  wait_losses_applied(2000, "soft failure");
  run_cycles(SOFT_SETTLE);
  drain("soft failure", drained);

  check(soft_damages_of(0) == 1 && soft_escalations_of(0) == 1,
        "the partner's damaged block does not fail hard decoding");
  read_counter(0, CNT_ESCALATED, escalated);
  read_counter(0, CNT_SOFT_OK, soft_ok);
  read_counter(0, CNT_SOFT_FAIL, soft_fail);
  read_counter(0, CNT_OVERFLOW, overflow);
  check(escalated == 1 && soft_fail == 1 && soft_ok == 0 && overflow == 0, $sformatf(
        "path 0: %0d escalations ended with %0d soft failures, %0d soft results and %0d overflows",
        escalated, soft_fail, soft_ok, overflow));
  sum_counter(CNT_CRC_ERROR, crc_errors);
  read_counter(0, CNT_NAK_SENT, naks_sent);
  soft_sum_bundles(BCNT_DUPLICATE, duplicates);
  check(crc_errors == 0 && duplicates == 0, $sformatf(
        "%0d CRC errors and %0d duplicates for a failed soft decode", crc_errors, duplicates));
  check(naks_sent >= 1 && naks_received_of(0) == 1 && pt_replays[0] == 1 && pt_timeouts[0] == 0,
        $sformatf(
        "the block set its NAK %0d times, the partner got %0d NAKs, replayed %0d flits and timed out %0d times",
        naks_sent, naks_received_of(0), pt_replays[0], pt_timeouts[0]));
endtask

// Hard decoder testbench

`include "tro_defs.vh"
`include "tro_bench.svh"

module tb_hard_decoder;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_BLOCKS = 2048;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int BLOCK_BEATS = `TRO_BLOCK_BEATS;
  localparam int AM_PERIOD = `TRO_AM_DATA_BEATS + 1;
  localparam int KIND_COUNT = 16;
  localparam int VERDICT_OK_BIT = 8;
  localparam int VERDICT_KIND_LSB = 16;
  localparam int ESCALATION_TIMEOUT = 2000;
  localparam int HOLD_SLOTS = 6;

  // Case kinds of the vector set, numbered as the prepare script numbers them
  localparam int KINDS_USED = 13;

  logic clk;
  logic rst_n;
  logic restart;
  logic epoch;

  // Direct drive of the block input
  logic drv_valid;
  logic [`TRO_BEAT_IDX_W-1:0] drv_beat;
  logic [`TRO_BEAT_W-1:0] drv_data;
  logic [`TRO_BEAT_REL_W-1:0] drv_rel;
  logic drv_abort;
  logic use_adapter;

  // Block input of the decoder
  logic s_blk_valid;
  logic [`TRO_BEAT_IDX_W-1:0] s_blk_beat;
  logic [`TRO_BEAT_W-1:0] s_blk_data;
  logic [`TRO_BEAT_REL_W-1:0] s_blk_rel;
  logic s_blk_abort;

  // Decoder outputs
  logic m_frame_valid;
  logic [`TRO_BEAT_IDX_W-1:0] m_frame_beat;
  logic [`TRO_FRAME_BEAT_W-1:0] m_frame_data;
  logic m_verdict_valid;
  logic m_verdict_ok;
  logic m_verdict_escalate;
  logic [7:0] m_verdict_corrected;
  logic [`TRO_ARRIVAL_W-1:0] m_verdict_arrival;
  logic m_esc_req;
  logic [`TRO_ESC_TAG_W-1:0] m_esc_tag;
  logic m_esc_grant;
  logic m_esc_refuse;
  logic m_esc_valid;
  logic m_esc_ready;
  logic [`TRO_BEAT_IDX_W-1:0] m_esc_beat;
  logic [`TRO_HOLD_W-1:0] m_esc_data;
  logic m_esc_abort;
  logic esc_drop_valid;
  logic [`TRO_ARRIVAL_W-1:0] esc_drop_arrival;
  logic mon_drop_valid;

  // PHY model and adapter for the lane test
  logic phy_tx_valid;
  logic phy_tx_ready;
  logic [`TRO_BEAT_W-1:0] phy_tx_data;
  logic [`TRO_BEAT_REL_W-1:0] phy_tx_rel;
  int phy_tx_index;
  logic rx_valid;
  logic [`TRO_BEAT_W-1:0] rx_data;
  logic [`TRO_BEAT_REL_W-1:0] rx_rel;
  int rx_done_index;
  logic [`TRO_LANES*32-1:0] rx_lane_index;
  logic adapter_valid;
  logic [`TRO_BEAT_IDX_W-1:0] adapter_beat;
  logic [`TRO_BEAT_W-1:0] adapter_data;
  logic [`TRO_BEAT_REL_W-1:0] adapter_rel;
  logic adapter_abort;
  logic [`TRO_LANES-1:0] lane_lock;
  logic lock;
  logic lock_lost;
  logic deskew_error;

  // Vector set
  string vector_dir;
  int vector_count;
  logic [`TRO_HOLD_W-1:0] block_word[MAX_BLOCKS*BLOCK_BEATS];
  logic [31:0] block_verdict[MAX_BLOCKS];
  int kind_vectors[KIND_COUNT][$];
  int escalating_vectors[$];
  int ok_vectors[$];

  int cycle = 0;
  int passed;
  int failed;
  int burst_verdicts;
  int adapter_blocks;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  assign s_blk_valid = use_adapter ? adapter_valid : drv_valid;
  assign s_blk_beat  = use_adapter ? adapter_beat : drv_beat;
  assign s_blk_data  = use_adapter ? adapter_data : drv_data;
  assign s_blk_rel   = use_adapter ? adapter_rel : drv_rel;
  assign s_blk_abort = use_adapter ? adapter_abort : drv_abort;

  tro_hard_decoder u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .restart            (restart),
      .epoch              (epoch),
      .s_blk_valid        (s_blk_valid),
      .s_blk_beat         (s_blk_beat),
      .s_blk_data         (s_blk_data),
      .s_blk_rel          (s_blk_rel),
      .s_blk_abort        (s_blk_abort),
      .m_frame_valid      (m_frame_valid),
      .m_frame_beat       (m_frame_beat),
      .m_frame_data       (m_frame_data),
      .m_verdict_valid    (m_verdict_valid),
      .m_verdict_ok       (m_verdict_ok),
      .m_verdict_escalate (m_verdict_escalate),
      .m_verdict_corrected(m_verdict_corrected),
      .m_verdict_arrival  (m_verdict_arrival),
      .m_esc_req          (m_esc_req),
      .m_esc_tag          (m_esc_tag),
      .m_esc_grant        (m_esc_grant),
      .m_esc_refuse       (m_esc_refuse),
      .m_esc_valid        (m_esc_valid),
      .m_esc_ready        (m_esc_ready),
      .m_esc_beat         (m_esc_beat),
      .m_esc_data         (m_esc_data),
      .m_esc_abort        (m_esc_abort),
      .esc_drop_valid     (esc_drop_valid),
      .esc_drop_arrival   (esc_drop_arrival)
  );

  tro_esc_responder_bfm u_responder (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_esc_req   (m_esc_req),
      .m_esc_tag   (m_esc_tag),
      .m_esc_grant (m_esc_grant),
      .m_esc_refuse(m_esc_refuse),
      .m_esc_valid (m_esc_valid),
      .m_esc_ready (m_esc_ready)
  );

  tro_hard_decoder_mon #(
      .MAX_BLOCKS(MAX_BLOCKS)
  ) u_mon (
      .clk                (clk),
      .rst_n              (rst_n),
      .restart            (restart),
      .epoch              (epoch),
      .s_blk_valid        (s_blk_valid),
      .s_blk_beat         (s_blk_beat),
      .s_blk_data         (s_blk_data),
      .s_blk_rel          (s_blk_rel),
      .s_blk_abort        (s_blk_abort),
      .m_frame_valid      (m_frame_valid),
      .m_frame_beat       (m_frame_beat),
      .m_frame_data       (m_frame_data),
      .m_verdict_valid    (m_verdict_valid),
      .m_verdict_ok       (m_verdict_ok),
      .m_verdict_escalate (m_verdict_escalate),
      .m_verdict_corrected(m_verdict_corrected),
      .m_verdict_arrival  (m_verdict_arrival),
      .m_esc_req          (m_esc_req),
      .m_esc_tag          (m_esc_tag),
      .m_esc_grant        (m_esc_grant),
      .m_esc_refuse       (m_esc_refuse),
      .m_esc_valid        (m_esc_valid),
      .m_esc_ready        (m_esc_ready),
      .m_esc_beat         (m_esc_beat),
      .m_esc_data         (m_esc_data),
      .m_esc_abort        (m_esc_abort),
      .esc_drop_valid     (mon_drop_valid),
      .esc_drop_arrival   (esc_drop_arrival)
  );

  tro_phy_lane_bfm u_phy (
      .clk            (clk),
      .s_tx_valid     (phy_tx_valid),
      .s_tx_ready     (phy_tx_ready),
      .s_tx_data      (phy_tx_data),
      .s_tx_flip      ({`TRO_BEAT_W{1'b0}}),
      .s_tx_rel       (phy_tx_rel),
      .s_tx_index     (phy_tx_index),
      .m_rx_valid     (rx_valid),
      .m_rx_data      (rx_data),
      .m_rx_rel       (rx_rel),
      .m_rx_done_index(rx_done_index),
      .m_rx_lane_index(rx_lane_index)
  );

  tro_rx_adapter u_adapter (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .s_rx_valid  (rx_valid),
      .s_rx_data   (rx_data),
      .s_rx_rel    (rx_rel),
      .m_blk_valid (adapter_valid),
      .m_blk_beat  (adapter_beat),
      .m_blk_data  (adapter_data),
      .m_blk_rel   (adapter_rel),
      .m_blk_abort (adapter_abort),
      .lane_lock   (lane_lock),
      .lock        (lock),
      .lock_lost   (lock_lost),
      .deskew_error(deskew_error)
  );

  // Ends of escalations. Every escalate verdict ends once, with a completed
  // copy or a drop, in arrival order. A restart drains the escalations open
  // when it rises within DRAIN_CYCLES, and a copy in progress gets
  // m_esc_abort in the rising cycle. The monitor forgets its escalations at a
  // restart, so the drain's drops are checked here and kept from it.
  localparam int DRAIN_CYCLES = 7;

  int ledger_arrival[$];
  bit ledger_granted[$];
  bit ledger_aborted[$];
  int ledger_deadline[$];
  int drain_left = 0;
  logic ledger_restart_prev = 1'b0;
  bit ledger_waiting_prev = 1'b0;
  int ledger_verdicts = 0;
  int ledger_copies = 0;
  int ledger_drops = 0;
  int drain_drops = 0;
  int drain_drops_after_fall = 0;
  int drain_rises_copy = 0;
  int drain_rises_request = 0;
  int edge_drops = 0;

  assign mon_drop_valid = esc_drop_valid && !restart && drain_left == 0;

  always @(posedge clk) begin : ledger
    int index;
    int open_drains;
    if (!rst_n) begin
      ledger_arrival.delete();
      ledger_granted.delete();
      ledger_aborted.delete();
      ledger_deadline.delete();
      ledger_restart_prev = 1'b0;
      ledger_waiting_prev = 1'b0;
      drain_left <= 0;
    end else begin
      // Abort of the copy in progress
      if (m_esc_abort) begin
        index = -1;
        for (int i = 0; i < ledger_arrival.size(); i++)
        if (index < 0 && ledger_granted[i] && !ledger_aborted[i]) index = i;
        if (index < 0) fail_check("ledger: m_esc_abort with no copy in progress");
        else ledger_aborted[index] = 1'b1;
      end

      // A drop ends the oldest open escalation
      if (esc_drop_valid) begin
        ledger_drops++;
        if (ledger_arrival.size() == 0) begin
          fail_check($sformatf("ledger: esc_drop for arrival %0d, nothing open", esc_drop_arrival));
        end else begin
          if (ledger_arrival[0] != int'(esc_drop_arrival))
            fail_check($sformatf(
                       "ledger: esc_drop for arrival %0d, oldest open is %0d",
                       esc_drop_arrival,
                       ledger_arrival[0]
                       ));
          else if (ledger_granted[0] && !ledger_aborted[0])
            fail_check($sformatf("ledger: esc_drop for arrival %0d, copy not aborted",
                                 esc_drop_arrival));
          else pass_check();
          if (ledger_deadline[0] != 0) begin
            drain_drops++;
            if (!restart) drain_drops_after_fall++;
          end else if (restart && !ledger_restart_prev) begin
            edge_drops++;
          end
          void'(ledger_arrival.pop_front());
          void'(ledger_granted.pop_front());
          void'(ledger_aborted.pop_front());
          void'(ledger_deadline.pop_front());
        end
      end

      // A completed copy ends the oldest open escalation
      if (m_esc_valid && m_esc_ready && m_esc_beat == 3'(BLOCK_BEATS - 1)) begin
        ledger_copies++;
        if (ledger_arrival.size() == 0 || !ledger_granted[0] || ledger_aborted[0]) begin
          fail_check("ledger: copy completed with no granted escalation");
        end else begin
          pass_check();
          void'(ledger_arrival.pop_front());
          void'(ledger_granted.pop_front());
          void'(ledger_aborted.pop_front());
          void'(ledger_deadline.pop_front());
        end
      end

      // The grant goes to the oldest open escalation
      if (m_esc_req && m_esc_grant) begin
        if (ledger_arrival.size() == 0 || ledger_granted[0])
          fail_check("ledger: grant with no waiting escalation");
        else if (int'(m_esc_tag[`TRO_ARRIVAL_W-1:0]) != ledger_arrival[0])
          fail_check($sformatf("ledger: request for arrival %0d, oldest open is %0d",
                               m_esc_tag[`TRO_ARRIVAL_W-1:0], ledger_arrival[0]));
        else ledger_granted[0] = 1'b1;
      end

      // Restart rises: every open escalation is due within DRAIN_CYCLES
      if (restart && !ledger_restart_prev && ledger_arrival.size() != 0) begin
        if (ledger_waiting_prev) drain_rises_request++;
        for (int i = 0; i < ledger_arrival.size(); i++) begin
          if (ledger_granted[i] && !ledger_aborted[i]) begin
            fail_check($sformatf("ledger: copy of arrival %0d open at restart without m_esc_abort",
                                 ledger_arrival[i]));
            ledger_aborted[i] = 1'b1;
          end
          if (ledger_granted[i]) drain_rises_copy++;
          if (ledger_deadline[i] == 0) ledger_deadline[i] = cycle + DRAIN_CYCLES - 1;
        end
      end
      ledger_restart_prev = restart;
      ledger_waiting_prev = m_esc_req && !m_esc_grant && !m_esc_refuse;

      // Drains that did not end in time
      for (int i = 0; i < ledger_arrival.size(); i++)
      if (ledger_deadline[i] > 0 && cycle > ledger_deadline[i]) begin
        fail_check($sformatf("ledger: arrival %0d not drained within %0d cycles of restart",
                             ledger_arrival[i], DRAIN_CYCLES));
        ledger_deadline[i] = -1;
      end

      // Escalate verdicts open an escalation
      if (m_verdict_escalate) begin
        ledger_verdicts++;
        ledger_arrival.push_back(int'(m_verdict_arrival));
        ledger_granted.push_back(1'b0);
        ledger_aborted.push_back(1'b0);
        ledger_deadline.push_back(0);
      end

      open_drains = 0;
      for (int i = 0; i < ledger_arrival.size(); i++) if (ledger_deadline[i] > 0) open_drains++;
      drain_left <= open_drains;
    end
  end

  // Checks and the final line

  `TRO_BENCH_CHECKS("hard_decoder")

  `TRO_BENCH_FINISH("hard_decoder", passed + u_mon.passed, failed + u_mon.failed)

  initial begin : watchdog
    wait (cycle >= WATCHDOG_CYCLES);
    fail_check($sformatf("cycle watchdog expired at %0d cycles", WATCHDOG_CYCLES));
    finish_test();
  end

  // Stimulus helpers

  function automatic bit chance(input int permille);
    return ($urandom % 1000) < permille;
  endfunction

  function automatic logic [`TRO_BEAT_W-1:0] random_beat();
    logic [`TRO_BEAT_W-1:0] value;
    for (int i = 0; i < `TRO_BEAT_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [`TRO_BEAT_REL_W-1:0] random_rel();
    logic [`TRO_BEAT_REL_W-1:0] value;
    for (int i = 0; i < `TRO_BEAT_REL_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  function automatic int kind_of(input int vector);
    return int'(block_verdict[vector][VERDICT_KIND_LSB+:4]);
  endfunction

  task automatic load_vectors(input string dir, output bit ok);
    logic [31:0] count_word[1];
    count_word[0] = 'x;
    ok = 1'b0;
    $readmemh({dir, "/count.hex"}, count_word);
    if ($isunknown(count_word[0]) || count_word[0] == 0 || count_word[0] > MAX_BLOCKS) return;
    vector_count = int'(count_word[0]);
    block_word[vector_count*BLOCK_BEATS-1] = 'x;
    block_verdict[vector_count-1] = 'x;
    $readmemh({dir, "/blocks.hex"}, block_word, 0, vector_count * BLOCK_BEATS - 1);
    $readmemh({dir, "/verdicts.hex"}, block_verdict, 0, vector_count - 1);
    if ($isunknown(
            block_word[vector_count*BLOCK_BEATS-1]
        ) || $isunknown(
            block_verdict[vector_count-1]
        ))
      return;
    for (int v = 0; v < vector_count; v++) begin
      kind_vectors[kind_of(v)].push_back(v);
      if (block_verdict[v][VERDICT_OK_BIT]) ok_vectors.push_back(v);
      else escalating_vectors.push_back(v);
    end
    ok = 1'b1;
  endtask

  // Idle junk on the block input
  task automatic drive_idle();
    drv_valid <= 1'b0;
    drv_abort <= 1'b0;
    drv_beat  <= 3'($urandom);
    drv_data  <= random_beat();
    drv_rel   <= random_rel();
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      drive_idle();
    end
  endtask

  // One block with random gaps before each beat. An abort_after below 7 cuts it short
  task automatic send_block(input int vector, input int gap_permille, input int gap_max,
                            input int abort_after);
    for (int beat = 0; beat < BLOCK_BEATS; beat++) begin
      while (gap_permille > 0 && chance(
          gap_permille
      )) begin
        @(posedge clk);
        drive_idle();
        if (gap_max > 0 && chance(1000 / gap_max)) break;
      end
      @(posedge clk);
      if (chance(30)) epoch <= ~epoch;
      drv_valid <= 1'b1;
      drv_abort <= 1'b0;
      drv_beat  <= beat[`TRO_BEAT_IDX_W-1:0];
      drv_data  <= block_word[vector*BLOCK_BEATS+beat][`TRO_BEAT_W-1:0];
      drv_rel   <= block_word[vector*BLOCK_BEATS+beat][`TRO_HOLD_W-1:`TRO_BEAT_W];
      if (beat == abort_after) begin
        @(posedge clk);
        drive_idle();
        drv_abort <= 1'b1;
        return;
      end
    end
  endtask

  task automatic wait_quiet(input int cycles);
    @(posedge clk);
    drive_idle();
    repeat (cycles) begin
      @(posedge clk);
      drive_idle();
    end
  endtask

  // Waits until every escalation has ended
  task automatic drain_escalations();
    int waited;
    u_responder.set_policy(1000, 0, 0, 2, 1000, 0);
    u_responder.hold_ready_low = 1'b0;
    waited = 0;
    while ((u_mon.esc_head != u_mon.esc_tail || u_mon.pend_vector.size() != 0 ||
            ledger_arrival.size() != 0) && waited < ESCALATION_TIMEOUT) begin
      @(posedge clk);
      drive_idle();
      waited++;
    end
    if (waited >= ESCALATION_TIMEOUT) fail_check("escalations did not drain");
    else pass_check();
  endtask

  task automatic pulse_reset(input int cycles, input bit junk_beats);
    @(posedge clk);
    rst_n <= 1'b0;
    drive_idle();
    repeat (cycles) begin
      @(posedge clk);
      drive_idle();
      if (junk_beats) drv_valid <= chance(700);
    end
    @(posedge clk);
    rst_n <= 1'b1;
    drive_idle();
  endtask

  task automatic pulse_restart(input int cycles, input bit junk_beats);
    @(posedge clk);
    restart <= 1'b1;
    drive_idle();
    if (junk_beats) drv_valid <= 1'b1;
    repeat (cycles - 1) begin
      @(posedge clk);
      drive_idle();
      if (junk_beats) drv_valid <= chance(700);
    end
  endtask

  // The first beat goes in the cycle after restart
  task automatic end_restart_with_block(input int vector);
    @(posedge clk);
    restart   <= 1'b0;
    drv_valid <= 1'b1;
    drv_abort <= 1'b0;
    drv_beat  <= '0;
    drv_data  <= block_word[vector*BLOCK_BEATS][`TRO_BEAT_W-1:0];
    drv_rel   <= block_word[vector*BLOCK_BEATS][`TRO_HOLD_W-1:`TRO_BEAT_W];
    for (int beat = 1; beat < BLOCK_BEATS; beat++) begin
      @(posedge clk);
      drv_beat <= beat[`TRO_BEAT_IDX_W-1:0];
      drv_data <= block_word[vector*BLOCK_BEATS+beat][`TRO_BEAT_W-1:0];
      drv_rel  <= block_word[vector*BLOCK_BEATS+beat][`TRO_HOLD_W-1:`TRO_BEAT_W];
    end
  endtask

  task automatic end_reset_with_block(input int vector);
    @(posedge clk);
    rst_n     <= 1'b1;
    drv_valid <= 1'b1;
    drv_abort <= 1'b0;
    drv_beat  <= '0;
    drv_data  <= block_word[vector*BLOCK_BEATS][`TRO_BEAT_W-1:0];
    drv_rel   <= block_word[vector*BLOCK_BEATS][`TRO_HOLD_W-1:`TRO_BEAT_W];
    for (int beat = 1; beat < BLOCK_BEATS; beat++) begin
      @(posedge clk);
      drv_beat <= beat[`TRO_BEAT_IDX_W-1:0];
      drv_data <= block_word[vector*BLOCK_BEATS+beat][`TRO_BEAT_W-1:0];
      drv_rel  <= block_word[vector*BLOCK_BEATS+beat][`TRO_HOLD_W-1:`TRO_BEAT_W];
    end
  endtask

  function automatic int pick(ref int list[$]);
    return list[$urandom%list.size()];
  endfunction

  function automatic int random_vector();
    return int'($urandom % vector_count);
  endfunction

  // Tests

  task automatic test_reset_start();
    $display("test reset_start");
    rst_n   <= 1'b0;
    restart <= 1'b0;
    repeat (5) begin
      @(posedge clk);
      drive_idle();
      drv_valid <= chance(600);
    end
    end_reset_with_block(random_vector());
    for (int i = 0; i < 4; i++) send_block(random_vector(), 0, 0, BLOCK_BEATS);
    wait_quiet(40);
  endtask

  task automatic test_all_vectors();
    $display("test all_vectors");
    u_responder.set_policy(700, 500, 200, 6, 700, 50);
    for (int v = 0; v < vector_count; v++) send_block(v, 250, 4, BLOCK_BEATS);
    drain_escalations();
  endtask

  // Full rate: every 8 cycles, verdicts must follow at the same pace
  task automatic test_back_to_back(input int blocks);
    int first_verdicts;
    $display("test back_to_back");
    u_responder.set_policy(1000, 0, 300, 3, 900, 0);
    first_verdicts = u_mon.verdicts;
    for (int i = 0; i < blocks; i++) send_block(random_vector(), 0, 0, BLOCK_BEATS);
    wait_quiet(30);
    burst_verdicts = u_mon.verdicts - first_verdicts;
    if (burst_verdicts != blocks)
      fail_check($sformatf("back_to_back: %0d verdicts for %0d blocks", burst_verdicts, blocks));
    else pass_check();
    drain_escalations();
  endtask

  // Full rate with escalations: copies find few free RAM cycles
  task automatic test_back_to_back_escalations(input int blocks);
    int first_verdicts;
    $display("test back_to_back_escalations");
    u_responder.set_policy(1000, 0, 1000, 0, 1000, 0);
    first_verdicts = u_mon.verdicts;
    for (int i = 0; i < blocks; i++)
      send_block(chance(400) ? pick(escalating_vectors) : random_vector(), 0, 0, BLOCK_BEATS);
    wait_quiet(30);
    if (u_mon.verdicts - first_verdicts != blocks)
      fail_check($sformatf(
                 "back_to_back_escalations: %0d verdicts for %0d blocks",
                 u_mon.verdicts - first_verdicts,
                 blocks
                 ));
    else pass_check();
    drain_escalations();
  endtask

  // A stalled copy or an unanswered request meets the block that takes its
  // slot. Ready or the answer comes back a few cycles either side of that
  // block's first beat, so a late abort shows up as a wrong hold word.
  task automatic test_overwrite_race(input int rounds);
    int gap;
    int release_after;
    bit stall_copy;
    $display("test overwrite_race");
    for (int round = 0; round < rounds; round++) begin
      stall_copy = round % 2 == 0;
      if (stall_copy) begin
        u_responder.set_policy(1000, 0, 1000, 0, 1000, 0);
        u_responder.hold_ready_low = 1'b1;
      end else begin
        u_responder.set_policy(0, 0, 0, 0, 1000, 0);
      end
      for (int i = 0; i < HOLD_SLOTS; i++) send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
      gap = int'($urandom % 12);
      release_after = int'($urandom % (gap + 6));
      fork
        begin
          idle_cycles(gap);
          send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
        end
        begin
          repeat (release_after) @(posedge clk);
          if (stall_copy) u_responder.hold_ready_low = 1'b0;
          else u_responder.set_policy(1000, 0, 1000, 0, 1000, 0);
        end
      join
      drain_escalations();
    end
  endtask

  // Restart or reset at a random point of the traffic, copies and answers
  task automatic test_random_restarts(input int rounds);
    $display("test random_restarts");
    for (int round = 0; round < rounds; round++) begin
      u_responder.set_policy(600, 300, 200, $urandom % 12, 200 + $urandom % 800, 50);
      u_responder.hold_ready_low = chance(200);
      for (int i = 0; i < 1 + $urandom % 4; i++)
      send_block(chance(400) ? pick(escalating_vectors) : random_vector(), 150, 3, chance(150
                 ) ? int'($urandom % (BLOCK_BEATS - 1)) : BLOCK_BEATS);
      wait_quiet($urandom % 30);
      if (chance(800)) begin
        pulse_restart(1 + $urandom % 3, chance(500));
        u_responder.hold_ready_low = 1'b0;
        end_restart_with_block(random_vector());
      end else begin
        @(posedge clk);
        rst_n <= 1'b0;
        drive_idle();
        repeat ($urandom % 3) begin
          @(posedge clk);
          drive_idle();
          drv_valid <= chance(500);
        end
        u_responder.hold_ready_low = 1'b0;
        end_reset_with_block(random_vector());
      end
    end
    drain_escalations();
  endtask

  task automatic test_abort();
    $display("test abort");
    u_responder.set_policy(800, 200, 100, 4, 800, 20);
    for (int i = 0; i < 24; i++) begin
      send_block(random_vector(), 200, 3, int'($urandom % (BLOCK_BEATS - 1)));
      send_block(random_vector(), 200, 3, BLOCK_BEATS);
    end
    drain_escalations();
  endtask

  task automatic test_escalation();
    $display("test escalation");
    if (escalating_vectors.size() == 0) begin
      fail_check("vector set has no escalating block");
      return;
    end

    // Immediate grants
    u_responder.set_policy(1000, 0, 1000, 0, 1000, 0);
    for (int i = 0; i < 6; i++) send_block(pick(escalating_vectors), 100, 2, BLOCK_BEATS);
    wait_quiet(60);

    // Late answers and backpressure
    u_responder.set_policy(600, 600, 0, 25, 300, 100);
    for (int i = 0; i < 16; i++) begin
      send_block(pick(escalating_vectors), 300, 6, BLOCK_BEATS);
      wait_quiet($urandom % 40);
    end
    drain_escalations();

    // Refusals
    u_responder.set_policy(0, 1000, 300, 5, 1000, 0);
    for (int i = 0; i < 6; i++) send_block(pick(escalating_vectors), 100, 2, BLOCK_BEATS);
    drain_escalations();

    // Copy stalled until its slot is overwritten
    u_responder.set_policy(1000, 0, 1000, 0, 0, 0);
    u_responder.hold_ready_low = 1'b1;
    for (int i = 0; i < 10; i++) send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(40);
    u_responder.hold_ready_low = 1'b0;
    drain_escalations();

    // No answer until the slot is overwritten
    u_responder.set_policy(0, 0, 0, 0, 1000, 0);
    for (int i = 0; i < 10; i++) send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(40);
    drain_escalations();
  endtask

  task automatic test_restart();
    $display("test restart");
    u_responder.set_policy(800, 200, 100, 4, 700, 20);

    // Mid-block, junk beats while restart is high
    for (int i = 0; i < 3; i++) send_block(random_vector(), 200, 3, BLOCK_BEATS);
    send_block(random_vector(), 0, 0, 3);
    pulse_restart(3, 1'b1);
    end_restart_with_block(random_vector());
    for (int i = 0; i < 3; i++) send_block(random_vector(), 200, 3, BLOCK_BEATS);
    wait_quiet(4);

    // Right after a block's last beat, with verdicts still in flight
    for (int i = 0; i < 3; i++) send_block(random_vector(), 0, 0, BLOCK_BEATS);
    pulse_restart(1, 1'b0);
    end_restart_with_block(random_vector());
    wait_quiet(40);

    // During a stalled copy and a waiting request
    u_responder.set_policy(1000, 0, 1000, 0, 0, 0);
    u_responder.hold_ready_low = 1'b1;
    for (int i = 0; i < 3; i++) send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(40);
    pulse_restart(2, 1'b1);
    u_responder.hold_ready_low = 1'b0;
    end_restart_with_block(random_vector());
    drain_escalations();
  endtask

  // Restart against escalations in each state. Each case sends escalating
  // blocks with the answers it needs, raises restart at a chosen cycle and
  // then counts the ends in the ledger.
  localparam int EVENT_TIMEOUT = 200;

  task automatic expect_count(input string what, input int got, input int want);
    if (got != want) fail_check($sformatf("restart_drain: %s %0d, expected %0d", what, got, want));
    else pass_check();
  endtask

  task automatic raise_restart();
    @(posedge clk);
    restart <= 1'b1;
    drive_idle();
  endtask

  task automatic lower_restart(input int after);
    repeat (after - 1) begin
      @(posedge clk);
      drive_idle();
      drv_valid <= chance(500);
    end
    @(posedge clk);
    restart <= 1'b0;
    drive_idle();
  endtask

  // Waits on the falling edge, where the cycle's outputs are settled
  task automatic wait_copy_beat(input int beat);
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(m_esc_valid && m_esc_ready && m_esc_beat == 3'(beat)) && waited < EVENT_TIMEOUT);
    if (waited >= EVENT_TIMEOUT) fail_check($sformatf("restart_drain: copy beat %0d never sent", beat));
  endtask

  task automatic wait_frame_beat(input int beat);
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(m_frame_valid && m_frame_beat == 3'(beat)) && waited < EVENT_TIMEOUT);
    if (waited >= EVENT_TIMEOUT) fail_check($sformatf("restart_drain: frame beat %0d never came", beat));
  endtask

  task automatic wait_refusal();
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(m_esc_req && m_esc_refuse) && waited < EVENT_TIMEOUT);
    if (waited >= EVENT_TIMEOUT) fail_check("restart_drain: request never refused");
  endtask

  task automatic test_restart_drain();
    int drops;
    int copies;
    int verdicts;
    int rises_copy;
    int rises_request;
    int after_fall;
    int edges;
    $display("test restart_drain");
    wait_quiet(4);

    // Copy stalled after three words, five waiting behind it, long restart
    drops = drain_drops;
    rises_copy = drain_rises_copy;
    u_responder.set_policy(1000, 0, 1000, 0, 1000, 0);
    u_responder.hold_ready_low = 1'b0;
    send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(0);
    wait_copy_beat(2);
    u_responder.hold_ready_low = 1'b1;
    for (int i = 0; i < HOLD_SLOTS - 1; i++) send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(30);
    expect_count("open before the copy restart", ledger_arrival.size(), HOLD_SLOTS);
    raise_restart();
    lower_restart(12);
    u_responder.hold_ready_low = 1'b0;
    wait_quiet(10);
    expect_count("drops after the copy restart", drain_drops - drops, HOLD_SLOTS);
    expect_count("aborted copies", drain_rises_copy - rises_copy, 1);

    // Request unanswered, five waiting, restart of one cycle and a block
    // right after it, so the drain runs past the fall
    drops = drain_drops;
    rises_request = drain_rises_request;
    after_fall = drain_drops_after_fall;
    u_responder.set_policy(0, 0, 0, 0, 1000, 0);
    for (int i = 0; i < HOLD_SLOTS; i++) send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(30);
    expect_count("open before the request restart", ledger_arrival.size(), HOLD_SLOTS);
    raise_restart();
    end_restart_with_block(pick(ok_vectors));
    wait_quiet(40);
    expect_count("drops after the request restart", drain_drops - drops, HOLD_SLOTS);
    expect_count("withdrawn requests", drain_rises_request - rises_request, 1);
    if (drain_drops_after_fall == after_fall) fail_check("restart_drain: no drop after the fall");
    else pass_check();

    // Restart in the cycle of an escalate verdict: the verdict never comes,
    // so only the block waiting ahead of it is dropped
    drops = drain_drops;
    verdicts = ledger_verdicts;
    expect_count("open before the verdict restart", ledger_arrival.size(), 0);
    send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(30);
    send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(0);
    wait_frame_beat(BLOCK_BEATS - 2);
    raise_restart();
    lower_restart(3);
    wait_quiet(10);
    expect_count("verdicts with a restart on the second", ledger_verdicts - verdicts, 1);
    expect_count("drops with a restart on a verdict", drain_drops - drops, 1);

    // Restart in the cycle after an escalate verdict: that block is dropped
    drops = drain_drops;
    verdicts = ledger_verdicts;
    send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(0);
    wait_frame_beat(BLOCK_BEATS - 1);
    raise_restart();
    lower_restart(2);
    wait_quiet(10);
    expect_count("verdicts with a restart after one", ledger_verdicts - verdicts, 1);
    expect_count("drops with a restart after a verdict", drain_drops - drops, 1);

    // Restart in the cycle after a refusal: its drop is already on its way
    drops = drain_drops;
    edges = edge_drops;
    u_responder.set_policy(0, 1000, 0, 0, 1000, 0);
    send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(0);
    wait_refusal();
    raise_restart();
    lower_restart(4);
    wait_quiet(10);
    expect_count("drops in the rising cycle", edge_drops - edges, 1);
    expect_count("drain drops after a refusal", drain_drops - drops, 0);

    // Restart in the cycle after the last copy word: the queue owns the block
    drops = ledger_drops;
    copies = ledger_copies;
    u_responder.set_policy(1000, 0, 1000, 0, 1000, 0);
    send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(0);
    wait_copy_beat(BLOCK_BEATS - 1);
    raise_restart();
    lower_restart(4);
    wait_quiet(10);
    expect_count("copies before the restart", ledger_copies - copies, 1);
    expect_count("drops after a finished copy", ledger_drops - drops, 0);
    expect_count("escalations left open", ledger_arrival.size(), 0);
    drain_escalations();
  endtask

  task automatic test_reset_traffic();
    $display("test reset_traffic");
    u_responder.set_policy(800, 200, 100, 4, 700, 20);
    for (int i = 0; i < 3; i++) send_block(random_vector(), 100, 2, BLOCK_BEATS);
    send_block(random_vector(), 0, 0, 5);
    pulse_reset(3, 1'b1);
    for (int i = 0; i < 3; i++) send_block(random_vector(), 100, 2, BLOCK_BEATS);
    u_responder.set_policy(1000, 0, 1000, 0, 0, 0);
    u_responder.hold_ready_low = 1'b1;
    for (int i = 0; i < 2; i++) send_block(pick(escalating_vectors), 0, 0, BLOCK_BEATS);
    wait_quiet(30);
    @(posedge clk);
    rst_n <= 1'b0;
    drive_idle();
    @(posedge clk);
    u_responder.hold_ready_low = 1'b0;
    end_reset_with_block(random_vector());
    drain_escalations();
  endtask

  // Blocks through the PHY model and the receive adapter
  task automatic test_through_adapter(input int periods);
    int index;
    int block;
    int waited;
    int first_verdicts;
    int skew[`TRO_LANES];
    int skew_min;
    int skew_max;
    int expected_blocks;
    $display("test through_adapter");
    u_responder.set_policy(900, 100, 100, 4, 800, 0);
    u_phy.valid_permille = 850;
    for (int lane = 0; lane < `TRO_LANES; lane++)
      skew[lane] = int'($urandom % (`TRO_DESKEW_MAX + 1));
    skew_min = skew[0];
    skew_max = skew[0];
    for (int lane = 1; lane < `TRO_LANES; lane++) begin
      if (skew[lane] < skew_min) skew_min = skew[lane];
      if (skew[lane] > skew_max) skew_max = skew[lane];
    end
    u_phy.set_skews(skew[0], skew[1], skew[2], skew[3]);

    // The block sent last by the earlier test still has its verdict to come
    idle_cycles(40);
    use_adapter = 1'b1;
    first_verdicts = u_mon.verdicts;
    index = 0;
    block = 0;

    // Markers every period, then a short last period of whole blocks. The
    // lanes that arrive early are padded with as many junk words as the
    // spread, so that the latest lane delivers every word sent and not one
    // more. The adapter must then stop on a block boundary.
    for (int period = 0; period <= periods; period++) begin
      for (int word = 0; word < (period == periods ? 1 + 3 * BLOCK_BEATS : AM_PERIOD); word++) begin
        phy_tx_valid <= 1'b1;
        phy_tx_index <= index;
        if (word == 0) begin
          phy_tx_data <= {`TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0};
          phy_tx_rel  <= {`TRO_BEAT_REL_W{1'b1}};
        end else begin
          phy_tx_data <= block_word[(block%vector_count)*BLOCK_BEATS+(word-1)%BLOCK_BEATS][`TRO_BEAT_W-1:0];
          phy_tx_rel <= block_word[(block%vector_count)*BLOCK_BEATS+(word-1)%BLOCK_BEATS][`TRO_HOLD_W-1:`TRO_BEAT_W];
          if ((word - 1) % BLOCK_BEATS == BLOCK_BEATS - 1) block++;
        end
        @(posedge clk);
        while (!phy_tx_ready) @(posedge clk);
        index++;
      end
    end
    for (int pad = 0; pad < skew_max - skew_min; pad++) begin
      phy_tx_valid <= 1'b1;
      phy_tx_index <= index;
      phy_tx_data  <= random_beat();
      phy_tx_rel   <= random_rel();
      @(posedge clk);
      while (!phy_tx_ready) @(posedge clk);
      index++;
    end
    phy_tx_valid <= 1'b0;
    waited = 0;
    while (u_phy.queue_depth() > skew_max - skew_min && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    wait_quiet(40);
    adapter_blocks  = u_mon.verdicts - first_verdicts;

    // Lock comes with the second marker, so every period after the first is delivered
    expected_blocks = (periods - 1) * (`TRO_AM_DATA_BEATS / BLOCK_BEATS) + 3;
    if (adapter_blocks != expected_blocks)
      fail_check($sformatf(
                 "through_adapter: %0d blocks decoded, expected %0d (skews %0d %0d %0d %0d)",
                 adapter_blocks,
                 expected_blocks,
                 skew[0],
                 skew[1],
                 skew[2],
                 skew[3]
                 ));
    else pass_check();
    if (u_mon.in_beats != 0)
      fail_check($sformatf("through_adapter: stream ended %0d beats into a block", u_mon.in_beats));
    else pass_check();
    use_adapter = 1'b0;
    drain_escalations();
  endtask

  // Cover points. Each one is a count of the monitor or the bench, and the
  // covergroup takes a sample in the cycle its count rises, read at the
  // falling edge. The bench also fails a run that misses one.
  typedef enum int {
    CoverKindClean,
    CoverKindRandomErrors,
    CoverKindSecondPass,
    CoverKindResidualSquare,
    CoverKindShortenedRefusal,
    CoverKindShortenedNoise,
    CoverKindZeroSyndrome,
    CoverKindMiscorrection,
    CoverKindAwgnBer1e3,
    CoverKindAwgnBer1e5,
    CoverKindResidualShortened,
    CoverKindResidualOneDirection,
    CoverKindCorrectedSaturation,
    CoverVerdictOk,
    CoverVerdictEscalate,
    CoverBlockAbort,
    CoverEscGrant,
    CoverEscRefuse,
    CoverEscSameCycleAnswer,
    CoverEscCopy,
    CoverEscBackpressure,
    CoverEscStalledWordHeld,
    CoverEscRequestWaited,
    CoverEscCopyAbort,
    CoverEscWithdrawal,
    CoverEscDrop,
    CoverRestartCopyAbort,
    CoverRestartDrainDrop,
    CoverRestartDrainAfterFall,
    CoverRestartDrainCopy,
    CoverRestartDrainRequest,
    CoverRestartEdgeDrop,
    CoverThroughAdapterBlocks,
    CoverCount
  } cover_e;

  covergroup hard_decoder_cg with function sample (cover_e point);
    kind_cp: coverpoint point {
      bins kind_clean = {CoverKindClean};
      bins kind_random_errors = {CoverKindRandomErrors};
      bins kind_second_pass = {CoverKindSecondPass};
      bins kind_residual_square = {CoverKindResidualSquare};
      bins kind_shortened_refusal = {CoverKindShortenedRefusal};
      bins kind_shortened_noise = {CoverKindShortenedNoise};
      bins kind_zero_syndrome = {CoverKindZeroSyndrome};
      bins kind_miscorrection = {CoverKindMiscorrection};
      bins kind_awgn_ber_1e_3 = {CoverKindAwgnBer1e3};
      bins kind_awgn_ber_1e_5 = {CoverKindAwgnBer1e5};
      bins kind_residual_shortened = {CoverKindResidualShortened};
      bins kind_residual_one_direction = {CoverKindResidualOneDirection};
      bins kind_corrected_saturation = {CoverKindCorrectedSaturation};
    }
    verdict_cp: coverpoint point {
      bins verdict_ok = {CoverVerdictOk};
      bins verdict_escalate = {CoverVerdictEscalate};
      bins block_abort = {CoverBlockAbort};
      bins through_adapter_blocks = {CoverThroughAdapterBlocks};
    }
    escalation_cp: coverpoint point {
      bins esc_grant = {CoverEscGrant};
      bins esc_refuse = {CoverEscRefuse};
      bins esc_same_cycle_answer = {CoverEscSameCycleAnswer};
      bins esc_copy = {CoverEscCopy};
      bins esc_backpressure = {CoverEscBackpressure};
      bins esc_stalled_word_held = {CoverEscStalledWordHeld};
      bins esc_request_waited = {CoverEscRequestWaited};
      bins esc_copy_abort = {CoverEscCopyAbort};
      bins esc_withdrawal = {CoverEscWithdrawal};
      bins esc_drop = {CoverEscDrop};
    }
    restart_cp: coverpoint point {
      bins restart_copy_abort = {CoverRestartCopyAbort};
      bins restart_drain_drop = {CoverRestartDrainDrop};
      bins restart_drain_after_fall = {CoverRestartDrainAfterFall};
      bins restart_drain_copy = {CoverRestartDrainCopy};
      bins restart_drain_request = {CoverRestartDrainRequest};
      bins restart_edge_drop = {CoverRestartEdgeDrop};
    }
  endgroup

  hard_decoder_cg hard_decoder_coverage = new();

  function automatic int cover_count(input cover_e point);
    if (int'(point) < KINDS_USED) return u_mon.kind_seen[point];
    case (point)
      CoverVerdictOk: return u_mon.verdicts_ok;
      CoverVerdictEscalate: return u_mon.verdicts_escalate;
      CoverBlockAbort: return u_mon.blocks_aborted;
      CoverEscGrant: return u_mon.esc_grants;
      CoverEscRefuse: return u_mon.esc_refusals;
      CoverEscSameCycleAnswer: return u_mon.esc_same_cycle_answers;
      CoverEscCopy: return u_mon.esc_copies;
      CoverEscBackpressure: return u_mon.esc_backpressure;
      CoverEscStalledWordHeld: return u_mon.esc_stall_checks;
      CoverEscRequestWaited: return u_mon.esc_request_waits;
      CoverEscCopyAbort: return u_mon.esc_copy_aborts;
      CoverEscWithdrawal: return u_mon.esc_withdrawals;
      CoverEscDrop: return u_mon.esc_drops;
      CoverRestartCopyAbort: return u_mon.restart_copy_aborts;
      CoverRestartDrainDrop: return drain_drops;
      CoverRestartDrainAfterFall: return drain_drops_after_fall;
      CoverRestartDrainCopy: return drain_rises_copy;
      CoverRestartDrainRequest: return drain_rises_request;
      CoverRestartEdgeDrop: return edge_drops;
      CoverThroughAdapterBlocks: return adapter_blocks;
      default: return 0;
    endcase
  endfunction

  `TRO_COVER_SAMPLE(hard_decoder_coverage)

  `TRO_COVER_CHECK

  task automatic check_covers();
    check_cover_counts();
    $display("verdict latency %0d cycles, %0d verdicts", u_mon.latency_max_seen, u_mon.verdicts);
  endtask

  initial begin : main
    bit vectors_ok;
    passed = 0;
    failed = 0;
    burst_verdicts = 0;
    adapter_blocks = 0;
    rst_n = 1'b0;
    restart = 1'b0;
    epoch = 1'b0;
    use_adapter = 1'b0;
    drv_valid = 1'b0;
    drv_abort = 1'b0;
    drv_beat = '0;
    drv_data = '0;
    drv_rel = '0;
    phy_tx_valid = 1'b0;
    phy_tx_data = '0;
    phy_tx_rel = '0;
    phy_tx_index = 0;

    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/vectors/hard_decoder";
    load_vectors(vector_dir, vectors_ok);
    u_mon.load_vectors(vector_dir);
    if (!vectors_ok) begin
      fail_check({"cannot read the vector set in ", vector_dir});
      finish_test();
    end
    $display("hard_decoder: %0d vectors from %s", vector_count, vector_dir);

    test_reset_start();
    test_all_vectors();
    test_back_to_back(200);
    test_back_to_back_escalations(64);
    test_abort();
    test_escalation();
    test_overwrite_race(24);
    test_restart();
    test_restart_drain();
    test_reset_traffic();
    test_random_restarts(40);
    test_through_adapter(4);

    wait_quiet(40);
    u_mon.final_check();
    if (ledger_arrival.size() != 0)
      fail_check($sformatf("ledger: %0d escalations never ended", ledger_arrival.size()));
    else pass_check();
    check_covers();
    finish_test();
  end

endmodule

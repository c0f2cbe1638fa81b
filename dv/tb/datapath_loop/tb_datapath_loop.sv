// Encoder, PHY lanes, receive adapter and hard decoder in one loop

`include "tro_defs.vh"
`include "tro_bench.svh"

module tb_datapath_loop;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_BLOCKS = 1024;
  localparam int SLIPPED_BLOCKS_MAX = 8192;
  localparam int KIND_SLIPPED = 1;
  localparam int WATCHDOG_CYCLES = 150000;
  localparam int BLOCK_BEATS = `TRO_BLOCK_BEATS;
  localparam int AM_PERIOD = `TRO_AM_DATA_BEATS + 1;
  localparam int LOG_SIZE = 4096;
  localparam int HISTORY = 64;
  localparam int ADAPTER_LATENCY_MAX = 3;
  localparam int ENCODER_LATENCY_MAX = 2;
  localparam int ENCODER_STEADY_WINDOW = 8;
  localparam int MARKER_WAIT_MAX = 2;
  localparam int LOCK_TIMEOUT = 5 * AM_PERIOD;
  localparam int DRAIN_TIMEOUT = 3000;
  localparam int ABORT_WINDOW = 8;
  localparam int LOCK_LOSS_WAIT_MAX = 32;
  localparam int SLIP_LOCK_TIMEOUT = 4 * AM_PERIOD;
  localparam int RESET_CYCLES_MAX = 3;
  localparam logic [`TRO_BEAT_W-1:0] MARKER_BEAT = {
    `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
  };

  // Marker bit errors, of which 8 still match
  localparam int MARKER_FLIPS_MATCH = `TRO_AM_MATCH_MAX;
  localparam int MARKER_FLIPS_MISS_MIN = `TRO_AM_MATCH_MAX + 1;
  localparam int MARKER_FLIPS_MISS = 24;

  logic clk;
  logic rst_n;
  logic restart;
  logic epoch;

  // Frame source to encoder
  logic frame_valid;
  logic frame_ready;
  logic [`TRO_BEAT_IDX_W-1:0] frame_beat;
  logic [`TRO_FRAME_BEAT_W-1:0] frame_data;
  int frame_seq;

  // Encoder to PHY model
  logic tx_valid;
  logic tx_ready;
  logic [`TRO_BEAT_W-1:0] tx_data;
  logic [`TRO_BEAT_W-1:0] tx_flip;
  logic [`TRO_BEAT_REL_W-1:0] tx_rel;
  int tx_index;

  // PHY model to adapter
  logic rx_valid;
  logic [`TRO_BEAT_W-1:0] rx_data;
  logic [`TRO_BEAT_REL_W-1:0] rx_rel;
  int rx_done_index;
  logic [`TRO_LANES*32-1:0] rx_lane_index;

  // Adapter to decoder
  logic blk_valid;
  logic [`TRO_BEAT_IDX_W-1:0] blk_beat;
  logic [`TRO_BEAT_W-1:0] blk_data;
  logic [`TRO_BEAT_REL_W-1:0] blk_rel;
  logic blk_abort;
  logic [`TRO_LANES-1:0] lane_lock;
  logic lock;
  logic lock_lost;
  logic deskew_error;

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

  // Loop vector set
  string vector_dir;
  int vector_count;
  logic [`TRO_HOLD_W-1:0] received_word[MAX_BLOCKS*BLOCK_BEATS];
  logic [`TRO_BEAT_W-1:0] encoded_beat[MAX_BLOCKS*BLOCK_BEATS];

  int cycle = 0;
  int passed;
  int failed;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  tro_frame_source_bfm #(
      .MAX_FRAMES(MAX_BLOCKS)
  ) u_source (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (restart),
      .m_frame_valid(frame_valid),
      .m_frame_ready(frame_ready),
      .m_frame_beat (frame_beat),
      .m_frame_data (frame_data),
      .m_frame_seq  (frame_seq)
  );

  tro_pc_encoder u_encoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (restart),
      .s_frame_valid(frame_valid),
      .s_frame_ready(frame_ready),
      .s_frame_beat (frame_beat),
      .s_frame_data (frame_data),
      .m_tx_valid   (tx_valid),
      .m_tx_ready   (tx_ready),
      .m_tx_data    (tx_data)
  );

  tro_phy_lane_bfm u_phy (
      .clk            (clk),
      .s_tx_valid     (tx_valid),
      .s_tx_ready     (tx_ready),
      .s_tx_data      (tx_data),
      .s_tx_flip      (tx_flip),
      .s_tx_rel       (tx_rel),
      .s_tx_index     (tx_index),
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
      .m_blk_valid (blk_valid),
      .m_blk_beat  (blk_beat),
      .m_blk_data  (blk_data),
      .m_blk_rel   (blk_rel),
      .m_blk_abort (blk_abort),
      .lane_lock   (lane_lock),
      .lock        (lock),
      .lock_lost   (lock_lost),
      .deskew_error(deskew_error)
  );

  tro_hard_decoder u_decoder (
      .clk                (clk),
      .rst_n              (rst_n),
      .restart            (restart),
      .epoch              (epoch),
      .s_blk_valid        (blk_valid),
      .s_blk_beat         (blk_beat),
      .s_blk_data         (blk_data),
      .s_blk_rel          (blk_rel),
      .s_blk_abort        (blk_abort),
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
      .MAX_BLOCKS(MAX_BLOCKS + SLIPPED_BLOCKS_MAX)
  ) u_mon (
      .clk                (clk),
      .rst_n              (rst_n),
      .restart            (restart),
      .epoch              (epoch),
      .s_blk_valid        (blk_valid),
      .s_blk_beat         (blk_beat),
      .s_blk_data         (blk_data),
      .s_blk_rel          (blk_rel),
      .s_blk_abort        (blk_abort),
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

  // Checks and the final line

  `TRO_BENCH_CHECKS("datapath_loop")

  `TRO_BENCH_FINISH("datapath_loop", passed + u_mon.passed, failed + u_mon.failed)

  initial begin : watchdog
    wait (cycle >= WATCHDOG_CYCLES);
    fail_check($sformatf("cycle watchdog expired at %0d cycles", WATCHDOG_CYCLES));
    finish_test();
  end

  function automatic bit chance(input int permille);
    return ($urandom % 1000) < permille;
  endfunction

  // Transmit stream: the encoder's beats since reset or restart

  int tx_count;
  int frame_vector_queue[$];
  int frame_accept_cycle[$];
  int marker_wait;
  bit ready_history[HISTORY];
  bit marker_history[HISTORY];
  logic tx_pending;
  logic [`TRO_BEAT_W-1:0] tx_pending_data;
  bit tx_beat_new;
  int frame_beats_accepted;
  int encoder_latency_max;
  int encoder_latency_checked;
  int markers_sent;

  // Marker corruption, per lane: how many more markers and how many bits
  int corrupt_markers[`TRO_LANES];
  int corrupt_bits[`TRO_LANES];

  // Log of transmitted beats as the PHY model delivers them
  logic [`TRO_HOLD_W-1:0] log_word[LOG_SIZE];
  bit log_marker[LOG_SIZE];
  int log_position[LOG_SIZE];
  int log_vector[LOG_SIZE];
  int log_lane_done[LOG_SIZE*`TRO_LANES];
  int next_index;

  function automatic int stream_position(input int count);
    return count % AM_PERIOD;
  endfunction

  function automatic logic [`TRO_BEAT_W-1:0] marker_flip_mask();
    logic [`TRO_BEAT_W-1:0] mask;
    int bit_index;
    mask = '0;
    for (int lane = 0; lane < `TRO_LANES; lane++) begin
      if (corrupt_markers[lane] > 0) begin
        for (int k = 0; k < corrupt_bits[lane]; k++) begin
          do bit_index = int'($urandom % `TRO_LANE_W); while (mask[lane*`TRO_LANE_W+bit_index]);
          mask[lane*`TRO_LANE_W+bit_index] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // Noise for the beat at m_tx, settled by the falling edge
  bit tx_is_marker;
  int tx_block_beat;
  int tx_vector;

  always @(negedge clk) begin
    int vector;
    int beat;
    tx_is_marker  <= stream_position(tx_count) == 0;
    tx_block_beat <= (stream_position(tx_count) + BLOCK_BEATS - 1) % BLOCK_BEATS;
    if (stream_position(tx_count) == 0) begin
      tx_flip   <= marker_flip_mask();
      tx_rel    <= {`TRO_BEAT_REL_W{1'b1}};
      tx_vector <= -1;
    end else begin
      beat   = (stream_position(tx_count) - 1) % BLOCK_BEATS;
      vector = frame_vector_queue.size() != 0 ? frame_vector_queue[0] : 0;
      tx_flip <= received_word[vector*BLOCK_BEATS+beat][`TRO_BEAT_W-1:0] ^
          encoded_beat[vector*BLOCK_BEATS+beat];
      tx_rel <= received_word[vector*BLOCK_BEATS+beat][`TRO_HOLD_W-1:`TRO_BEAT_W];
      tx_vector <= vector;
    end
    tx_index <= next_index;
  end

  // Encoder beats held by m_tx_ready low, at a marker and at a block's last beat
  covergroup ready_low_cg with function sample (bit marker, bit last_beat);
    marker_cp: coverpoint marker {bins ready_low_on_marker = {1'b1};}
    last_beat_cp: coverpoint last_beat {bins ready_low_on_last_beat = {1'b1};}
  endgroup

  ready_low_cg ready_low_coverage = new();

  // Skew spread of the lanes at each lock
  int lock_spread = 0;

  function automatic int spread_of(input int skew0, input int skew1, input int skew2, input int skew3);
    int skews[`TRO_LANES];
    int low;
    int high;
    skews = '{skew0, skew1, skew2, skew3};
    low   = skew0;
    high  = skew0;
    foreach (skews[lane]) begin
      if (skews[lane] < low) low = skews[lane];
      if (skews[lane] > high) high = skews[lane];
    end
    return high - low;
  endfunction

  // Encoder monitor
  always @(posedge clk) begin : encoder_monitor
    int position;
    int vector;
    int beat;
    int latency;
    bit steady;
    position = stream_position(tx_count);
    ready_history[cycle%HISTORY] = tx_ready;
    marker_history[cycle%HISTORY] = tx_valid && position == 0;

    if (!rst_n || restart) begin
      if (frame_ready) fail_check("s_frame_ready high in reset or restart");
      if (tx_valid) fail_check("m_tx_valid high in reset or restart");
      tx_count = 0;
      frame_vector_queue.delete();
      frame_accept_cycle.delete();
      marker_wait = 0;
      tx_pending  = 1'b0;
    end else begin
      // Frame beats taken
      if (frame_valid && frame_ready) begin
        frame_beats_accepted++;
        if (frame_beat == 0) frame_vector_queue.push_back(frame_seq % vector_count);
        frame_accept_cycle.push_back(cycle);
      end

      // Held beats stay put
      if (tx_pending) begin
        if (!tx_valid) fail_check("m_tx_valid dropped before m_tx_ready");
        else if (tx_data !== tx_pending_data) fail_check("m_tx_data changed before m_tx_ready");
      end
      tx_beat_new = tx_valid && !tx_pending;
      if (tx_valid && !tx_ready)
        ready_low_coverage.sample(position == 0,
                                  position != 0 && (position - 1) % BLOCK_BEATS == BLOCK_BEATS - 1);

      // Marker as soon as it is due
      if (position == 0 && !tx_valid) begin
        marker_wait++;
        if (marker_wait == MARKER_WAIT_MAX + 1) fail_check("marker due but not sent");
      end else begin
        marker_wait = 0;
      end

      if (tx_valid) begin
        if (position == 0) begin
          if (tx_data !== MARKER_BEAT) fail_check($sformatf("beat %0d is not a marker", tx_count));
          else pass_check();
        end else if (frame_vector_queue.size() == 0) begin
          fail_check("data beat with no frame taken");
        end else begin
          beat   = (position - 1) % BLOCK_BEATS;
          vector = frame_vector_queue[0];
          if (tx_data !== encoded_beat[vector*BLOCK_BEATS+beat])
            fail_check($sformatf(
                       "encoded beat %0d of vector %0d differs from the model", beat, vector));
          else pass_check();

          // Latency, where ready stayed high and no marker was in the way
          if (tx_beat_new && frame_accept_cycle.size() != 0) begin
            latency = cycle - frame_accept_cycle[0];
            steady  = 1'b1;
            for (int c = frame_accept_cycle[0] - ENCODER_STEADY_WINDOW; c <= cycle; c++)
            if (c > 0 && (!ready_history[c%HISTORY] || marker_history[c%HISTORY])) steady = 1'b0;
            if (steady && latency <= HISTORY - ENCODER_STEADY_WINDOW) begin
              encoder_latency_checked++;
              if (latency > encoder_latency_max) encoder_latency_max = latency;
              if (latency > ENCODER_LATENCY_MAX)
                fail_check($sformatf("encoder latency %0d cycles", latency));
              else pass_check();
            end
          end
        end
      end

      if (tx_valid && tx_ready) begin
        if (position == 0) markers_sent++;
        if (position != 0) begin
          void'(frame_accept_cycle.pop_front());
          if ((position - 1) % BLOCK_BEATS == BLOCK_BEATS - 1)
            void'(frame_vector_queue.pop_front());
        end
        tx_count++;
        tx_pending = 1'b0;
      end else begin
        tx_pending = tx_valid;
        tx_pending_data = tx_data;
      end
    end
  end

  // Stream log: what each lane word carries once the PHY model has added noise
  always @(posedge clk) begin : stream_log
    int slot;
    int lane_index;
    if (tx_valid && tx_ready) begin
      slot = tx_index % LOG_SIZE;
      log_word[slot] = {tx_rel, tx_data ^ tx_flip};
      log_marker[slot] = tx_is_marker;
      log_position[slot] = tx_block_beat;
      log_vector[slot] = tx_vector;
      for (int lane = 0; lane < `TRO_LANES; lane++) log_lane_done[slot*`TRO_LANES+lane] = -1;
      if (log_marker[slot])
        for (int lane = 0; lane < `TRO_LANES; lane++)
        if (corrupt_markers[lane] > 0) corrupt_markers[lane]--;
      next_index <= next_index + 1;
    end
    if (rx_valid) begin
      for (int lane = 0; lane < `TRO_LANES; lane++) begin
        lane_index = int'($signed(rx_lane_index[lane*32+:32]));
        if (lane_index >= 0) log_lane_done[(lane_index%LOG_SIZE)*`TRO_LANES+lane] = cycle;
      end
    end
  end

  // Adapter monitor
  bit   adapter_synced;
  int   adapter_next;
  int   adapter_latency_max;
  int   adapter_aborts;
  int   lock_rises;
  int   lock_losses;
  int   deskew_errors;
  logic lock_prev;
  int   lock_low_cycles;
  int   lock_fall_cycle;

  // A block cut short by lock loss ends with one abort
  bit   abort_window_open;
  int   abort_window_end;
  int   abort_window_count;
  int   out_phase;
  int   mid_block_aborts;

  // While a slip lasts, aligned beat i carries word i - shift of the slipped lane
  bit   slip_active;
  int   slip_from;
  int   slip_shift          [`TRO_LANES];

  // Blocks the adapter completed, for the slip checker
  int   completed_vector    [         $];
  bit   completed_slipped   [         $];
  int   block_vector;
  bit   block_slipped;

  function automatic int source_index(input int index, input int lane);
    return slip_active && index >= slip_from ? index - slip_shift[lane] : index;
  endfunction

  function automatic bit beat_slipped(input int index);
    for (int lane = 0; lane < `TRO_LANES; lane++)
    if (source_index(index, lane) != index) return 1'b1;
    return 1'b0;
  endfunction

  // Aligned beat as the lanes carried it, and the cycle its last lane word came
  task automatic expected_beat(input int index, output logic [`TRO_HOLD_W-1:0] word,
                               output int done_cycle);
    int source;
    int lane_done;
    done_cycle = 0;
    for (int lane = 0; lane < `TRO_LANES; lane++) begin
      source = source_index(index, lane) % LOG_SIZE;
      word[lane*`TRO_LANE_W+:`TRO_LANE_W] = log_word[source][lane*`TRO_LANE_W+:`TRO_LANE_W];
      word[`TRO_BEAT_W+lane*`TRO_LANE_REL_W+:`TRO_LANE_REL_W] =
          log_word[source][`TRO_BEAT_W+lane*`TRO_LANE_REL_W+:`TRO_LANE_REL_W];
      lane_done = log_lane_done[source*`TRO_LANES+lane];
      if (lane_done < 0 || done_cycle < 0) done_cycle = -1;
      else if (lane_done > done_cycle) done_cycle = lane_done;
    end
  endtask

  function automatic int find_block_start(input logic [`TRO_HOLD_W-1:0] word);
    for (int index = next_index - 1; index >= 0 && index > next_index - LOG_SIZE; index--)
    if (!log_marker[index%LOG_SIZE] && log_position[index%LOG_SIZE] == 0 &&
        log_word[index%LOG_SIZE] === word)
      return index;
    return -1;
  endfunction

  task automatic lose_sync();
    adapter_synced = 1'b0;
    slip_active = 1'b0;
    for (int lane = 0; lane < `TRO_LANES; lane++) slip_shift[lane] = 0;
  endtask

  always @(posedge clk) begin : adapter_monitor
    int index;
    int latency;
    int done_cycle;
    logic [`TRO_HOLD_W-1:0] expected;
    if (!rst_n || restart) begin
      if (blk_valid) fail_check("m_blk_valid high in reset or restart");
      if (blk_abort) fail_check("m_blk_abort high in reset or restart");
      lose_sync();
      lock_prev = 1'b0;
      abort_window_open = 1'b0;
      out_phase = 0;
      completed_vector.delete();
      completed_slipped.delete();
    end else begin
      if ($isunknown(
              {
                lock,
                lane_lock,
                lock_lost,
                deskew_error,
                blk_valid,
                blk_abort,
                tx_valid,
                frame_ready,
                m_frame_valid,
                m_verdict_valid,
                m_esc_req,
                m_esc_valid,
                m_esc_abort,
                esc_drop_valid
              }
          ))
        fail_check("control output unknown after reset");
      if (lock && !lock_prev) lock_rises++;
      if (lock_lost) lock_losses++;
      if (deskew_error) deskew_errors++;
      if (lock && lane_lock != '1) fail_check("lock high with a lane unlocked");

      // Lock loss and the abort of the partial block
      if (lock_prev && !lock) begin
        lock_fall_cycle = cycle;
        abort_window_open = 1'b1;
        abort_window_end = cycle + ABORT_WINDOW;
        abort_window_count = 0;
      end
      if (blk_abort) begin
        adapter_aborts++;
        if (!abort_window_open) fail_check("m_blk_abort with no lock loss");
        abort_window_count++;
        if (out_phase != 0) mid_block_aborts++;
        out_phase = 0;
      end
      if (abort_window_open && cycle >= abort_window_end) begin
        abort_window_open = 1'b0;
        if (abort_window_count > 1)
          fail_check($sformatf("%0d m_blk_abort pulses for one lock loss", abort_window_count));
        else if (out_phase != 0)
          fail_check($sformatf("lock fell %0d beats into a block and no m_blk_abort came", out_phase
                     ));
        else pass_check();
      end

      // Beats already in the pipeline may still leave just after lock falls
      lock_low_cycles = lock ? 0 : lock_low_cycles + 1;
      if (lock_low_cycles > ADAPTER_LATENCY_MAX || blk_abort) lose_sync();
      if (blk_valid && lock_low_cycles > ADAPTER_LATENCY_MAX)
        fail_check("m_blk_valid long after lock fell");

      if (blk_valid) begin
        out_phase = (int'(blk_beat) + 1) % BLOCK_BEATS;
        if (!adapter_synced) begin
          index = find_block_start({blk_rel, blk_data});
          if (blk_beat != 0) fail_check($sformatf("delivery starts at beat %0d", blk_beat));
          if (index < 0) begin
            fail_check("delivered beat matches no block start sent");
          end else begin
            if (index == 0 || !log_marker[(index-1)%LOG_SIZE])
              fail_check("delivery does not start right after a marker");
            else pass_check();
            adapter_synced = 1'b1;
            adapter_next   = index;
          end
        end
        if (adapter_synced) begin
          while (log_marker[adapter_next%LOG_SIZE]) adapter_next++;
          index = adapter_next % LOG_SIZE;
          expected_beat(adapter_next, expected, done_cycle);
          if (int'(blk_beat) != log_position[index])
            fail_check($sformatf("m_blk_beat %0d, stream says %0d", blk_beat, log_position[index]));
          else if ({blk_rel, blk_data} !== expected)
            fail_check($sformatf("deskewed beat of stream index %0d differs", adapter_next));
          else pass_check();
          if (done_cycle < 0) begin
            fail_check($sformatf("stream index %0d delivered before all lanes arrived", adapter_next
                       ));
          end else begin
            latency = cycle - done_cycle;
            if (latency > adapter_latency_max) adapter_latency_max = latency;
            if (latency > ADAPTER_LATENCY_MAX)
              fail_check($sformatf("adapter latency %0d cycles", latency));
            else pass_check();
          end

          // Completed blocks in order, with the vector that was sent
          if (blk_beat == 0) begin
            block_vector  = log_vector[index];
            block_slipped = 1'b0;
          end
          if (beat_slipped(adapter_next)) block_slipped = 1'b1;
          if (int'(blk_beat) == BLOCK_BEATS - 1) begin
            completed_vector.push_back(block_vector);
            completed_slipped.push_back(block_slipped);
          end
          adapter_next++;
        end
      end
      lock_prev = lock;
    end
  end

  // A block with slipped beats may decode ok only to the frame that was sent.
  // The monitor holds the model's result for blocks wholly after the slip,
  // but not for the block that holds the slip itself.
  logic [`TRO_FRAME_BEAT_W-1:0] out_frame[BLOCK_BEATS];
  int slipped_verdicts;
  int slipped_ok;

  always @(posedge clk) begin : slip_checker
    int vector;
    bit slipped;
    bit same;
    if (!rst_n || restart) begin
      // Blocks inside the decoder are dropped without a verdict
    end else begin
      if (m_frame_valid) out_frame[m_frame_beat] = m_frame_data;
      if (m_verdict_valid) begin
        if (completed_vector.size() == 0) begin
          fail_check("verdict with no block completed by the adapter");
        end else begin
          vector  = completed_vector.pop_front();
          slipped = completed_slipped.pop_front();
          if (slipped) begin
            slipped_verdicts++;
            if (m_verdict_ok) begin
              slipped_ok++;
              same = vector >= 0;
              for (int b = 0; b < BLOCK_BEATS; b++)
              if (vector < 0 || out_frame[b] !== u_mon.vector_sent[vector*BLOCK_BEATS+b])
                same = 1'b0;
              if (!same)
                fail_check($sformatf(
                           "ok verdict for a block across the slip, frame differs from vector %0d sent",
                           vector
                           ));
              else pass_check();
            end
          end
        end
      end
    end
  end

  // Helpers

  task automatic load_vectors(input string dir, output bit ok);
    logic [31:0] count_word[1];
    bit source_ok;
    count_word[0] = 'x;
    ok = 1'b0;
    $readmemh({dir, "/count.hex"}, count_word);
    if ($isunknown(count_word[0]) || count_word[0] == 0 || count_word[0] > MAX_BLOCKS) return;
    vector_count = int'(count_word[0]);
    received_word[vector_count*BLOCK_BEATS-1] = 'x;
    encoded_beat[vector_count*BLOCK_BEATS-1] = 'x;
    $readmemh({dir, "/blocks.hex"}, received_word, 0, vector_count * BLOCK_BEATS - 1);
    $readmemh({dir, "/encoded.hex"}, encoded_beat, 0, vector_count * BLOCK_BEATS - 1);
    if ($isunknown(
            received_word[vector_count*BLOCK_BEATS-1]
        ) || $isunknown(
            encoded_beat[vector_count*BLOCK_BEATS-1]
        ))
      return;
    u_source.load_frames(dir, source_ok);
    ok = source_ok;
  endtask

  task automatic clock_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_traffic(input int source_permille, input int phy_ready_permille,
                             input int phy_valid_permille);
    u_source.valid_permille = source_permille;
    u_phy.ready_permille = phy_ready_permille;
    u_phy.valid_permille = phy_valid_permille;
  endtask

  // Reset of all three units, with new lane skews
  task automatic reset_loop(input int skew0, input int skew1, input int skew2, input int skew3);
    @(posedge clk);
    rst_n <= 1'b0;
    clock_cycles(int'($urandom % RESET_CYCLES_MAX));
    u_phy.set_skews(skew0, skew1, skew2, skew3);
    lock_spread = spread_of(skew0, skew1, skew2, skew3);
    for (int lane = 0; lane < `TRO_LANES; lane++) corrupt_markers[lane] = 0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_lock(input string test);
    int waited;
    waited = 0;
    while (!lock && waited < LOCK_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!lock) fail_check($sformatf("%s: no lock after %0d cycles", test, LOCK_TIMEOUT));
    else pass_check();
  endtask

  task automatic wait_blocks(input int blocks, input string test);
    int target;
    int waited;
    target = u_mon.verdicts + blocks;
    waited = 0;
    while (u_mon.verdicts < target && waited < blocks * 40) begin
      @(posedge clk);
      waited++;
    end
    if (u_mon.verdicts < target)
      fail_check($sformatf(
                 "%s: %0d of %0d blocks decoded", test, blocks - (target - u_mon.verdicts), blocks
                 ));
    else pass_check();
  endtask

  // Waits for the marker to leave the encoder
  task automatic wait_marker_sent();
    int markers;
    markers = markers_sent;
    while (markers_sent == markers) @(posedge clk);
  endtask

  // Tests

  task automatic test_skew(input string name, input int skew0, input int skew1, input int skew2,
                           input int skew3);
    $display("test %s", name);
    set_traffic(950, 900, 850);
    reset_loop(skew0, skew1, skew2, skew3);
    wait_lock(name);
    wait_blocks(2 * `TRO_AM_DATA_BEATS / BLOCK_BEATS, name);
  endtask

  // Everything at full rate: the encoder takes 1,024 beats in every 1,025 cycles
  task automatic test_full_rate();
    int first_cycle;
    int first_beats;
    int window;
    $display("test full_rate");
    set_traffic(1000, 1000, 1000);
    reset_loop(2, 9, 0, 16);
    wait_lock("full_rate");
    first_cycle = cycle;
    first_beats = frame_beats_accepted;
    window = 3 * AM_PERIOD;
    clock_cycles(window);
    if (frame_beats_accepted - first_beats < window - window / AM_PERIOD - BLOCK_BEATS)
      fail_check(
          $sformatf(
          "encoder took %0d frame beats in %0d cycles", frame_beats_accepted - first_beats, window
          ));
    else pass_check();
  endtask

  // Heavy backpressure on the encoder and long gaps on the lanes
  task automatic test_backpressure();
    $display("test backpressure");
    set_traffic(900, 450, 600);
    reset_loop($urandom % 17, $urandom % 17, 0, $urandom % 17);
    wait_lock("backpressure");
    wait_blocks(`TRO_AM_DATA_BEATS / BLOCK_BEATS, "backpressure");
  endtask

  task automatic test_marker_errors();
    int losses;
    $display("test marker_errors");
    set_traffic(950, 950, 900);
    reset_loop(0, 4, 8, 12);
    wait_lock("marker_errors");
    losses = lock_losses;
    wait_marker_sent();
    corrupt_bits[1] = MARKER_FLIPS_MATCH;
    corrupt_markers[1] = 1;
    wait_marker_sent();
    corrupt_bits[3] = MARKER_FLIPS_MISS_MIN;
    corrupt_markers[3] = 1;
    wait_marker_sent();

    // Two misses in a row are one short of a lock loss
    corrupt_bits[0] = MARKER_FLIPS_MISS;
    corrupt_markers[0] = `TRO_AM_LOSS_MISSES - 1;
    while (corrupt_markers[0] > 0) @(posedge clk);
    wait_marker_sent();
    wait_blocks(`TRO_AM_DATA_BEATS / BLOCK_BEATS / 2, "marker_errors");
    if (lock_losses != losses) fail_check("marker errors short of three misses dropped the lock");
    else pass_check();
  endtask

  // Three missed markers on the lane that arrives first
  task automatic test_lock_loss();
    int losses;
    int rises;
    $display("test lock_loss");
    set_traffic(950, 950, 900);
    reset_loop(16, 5, 0, 11);
    wait_lock("lock_loss");
    losses = lock_losses;
    wait_marker_sent();
    corrupt_bits[2] = MARKER_FLIPS_MISS;
    corrupt_markers[2] = `TRO_AM_LOSS_MISSES;
    while (corrupt_markers[2] > 0) @(posedge clk);
    clock_cycles(100);
    if (lock_losses == losses) fail_check("lock not lost after three missed markers");
    else pass_check();
    rises = lock_rises;
    wait (lock_rises > rises || cycle > WATCHDOG_CYCLES);
    wait_blocks(`TRO_AM_DATA_BEATS / BLOCK_BEATS / 2, "lock_loss");
  endtask

  task automatic test_deskew_error();
    int errors;
    int rises;
    $display("test deskew_error");
    set_traffic(950, 950, 950);
    reset_loop(0, 0, 0, `TRO_DESKEW_MAX + 1);
    errors = deskew_errors;
    rises  = lock_rises;
    clock_cycles(4 * AM_PERIOD);
    if (deskew_errors == errors) fail_check("no deskew_error with a spread of 17 beats");
    else pass_check();
    if (lock_rises != rises) fail_check("locked with a spread of 17 beats");
    else pass_check();
  endtask

  task automatic test_restart();
    int rises;
    $display("test restart");
    set_traffic(950, 950, 900);
    reset_loop(3, 0, 7, 1);
    wait_lock("restart");
    clock_cycles(300 + $urandom % 64);
    rises = lock_rises;
    @(posedge clk);
    restart <= 1'b1;
    clock_cycles(1 + $urandom % 3);
    restart <= 1'b0;
    wait_lock("restart");
    wait_blocks(`TRO_AM_DATA_BEATS / BLOCK_BEATS / 2, "restart");
  endtask

  task automatic test_reset_traffic();
    $display("test reset_traffic");
    set_traffic(1000, 950, 900);
    reset_loop(0, 0, 0, 0);
    wait_lock("reset_traffic");
    clock_cycles(200 + $urandom % 64);
    @(posedge clk);
    rst_n <= 1'b0;
    clock_cycles(2);
    rst_n <= 1'b1;
    wait_lock("reset_traffic");
    wait_blocks(`TRO_AM_DATA_BEATS / BLOCK_BEATS / 2, "reset_traffic");
  endtask

  // Three missed markers on the earliest lane. The other lanes lag by a
  // spread that is not a whole number of blocks, so lock falls while the
  // adapter is inside a block.
  task automatic test_lock_loss_mid_block(input int rounds);
    int skew[`TRO_LANES];
    int lane;
    int spread;
    int losses;
    int rises;
    int mid_aborts;
    int verdicts;
    $display("test lock_loss_mid_block");
    for (int round = 0; round < rounds; round++) begin
      set_traffic(950, 950, 900);
      lane   = int'($urandom % `TRO_LANES);
      spread = 1 + int'($urandom % `TRO_DESKEW_MAX);
      if (spread % BLOCK_BEATS == 0) spread--;
      for (int l = 0; l < `TRO_LANES; l++) skew[l] = int'($urandom % (spread + 1));
      skew[lane] = 0;
      skew[(lane+1)%`TRO_LANES] = spread;
      reset_loop(skew[0], skew[1], skew[2], skew[3]);
      wait_lock("lock_loss_mid_block");
      losses = lock_losses;
      mid_aborts = mid_block_aborts;
      wait_marker_sent();
      corrupt_bits[lane] = MARKER_FLIPS_MISS;
      corrupt_markers[lane] = `TRO_AM_LOSS_MISSES;
      while (corrupt_markers[lane] > 0) @(posedge clk);
      clock_cycles(100);
      if (lock_losses != losses + 1)
        fail_check(
            $sformatf(
            "lock_loss_mid_block: %0d lock losses after three missed markers", lock_losses - losses
            ));
      else pass_check();
      if (mid_block_aborts != mid_aborts + 1)
        fail_check($sformatf(
                   "lock_loss_mid_block: no m_blk_abort inside a block (lane %0d, skews %0d %0d %0d %0d)",
                   lane,
                   skew[0],
                   skew[1],
                   skew[2],
                   skew[3]
                   ));
      else pass_check();

      // Nothing may come out of the decoder for the dropped block
      verdicts = u_mon.verdicts;
      if (u_mon.pend_vector.size() != 0 || u_mon.in_beats != 0)
        fail_check("lock_loss_mid_block: decoder still holds blocks long after the abort");
      else pass_check();
      rises = lock_rises;
      wait (lock_rises > rises || cycle > WATCHDOG_CYCLES);
      if (u_mon.verdicts != verdicts)
        fail_check("lock_loss_mid_block: verdicts while the lanes searched");
      else pass_check();
      wait_blocks(`TRO_AM_DATA_BEATS / BLOCK_BEATS / 2, "lock_loss_mid_block");
    end
  endtask

  // One lane's skew changes by a word while locked
  task automatic test_lane_slip(input string name, input bit duplicate);
    int lane;
    int first;
    int shift;
    int last_marker;
    int due_index;
    int due_cycle;
    int losses;
    int rises;
    int waited;
    int slipped_before;
    $display("test %s", name);
    set_traffic(950, 950, 900);
    reset_loop(2, 7, 4, 10);
    wait_lock(name);
    wait_blocks(16, name);
    wait_marker_sent();
    clock_cycles(100 + $urandom % 600);
    lane = int'($urandom % `TRO_LANES);
    shift = duplicate ? 1 : -1;
    losses = lock_losses;
    rises = lock_rises;
    slipped_before = slipped_verdicts;
    u_mon.unknown_blocks_allowed = 1'b1;
    u_phy.slip_lane(lane, duplicate, first);
    slip_from = first;
    slip_shift[lane] = shift;
    slip_active = 1'b1;

    // The slipped lane expects its marker by its own word count, so the
    // third miss comes with the third marker after the slip
    last_marker = first - 1;
    while (last_marker > first - AM_PERIOD && !log_marker[last_marker%LOG_SIZE]) last_marker--;
    due_index = last_marker + `TRO_AM_LOSS_MISSES * AM_PERIOD - shift;
    $display("%s: lane %0d from stream index %0d, third marker due at index %0d", name, lane,
             first, due_index);
    waited = 0;
    while (lock_losses == losses && waited < SLIP_LOCK_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (lock_losses == losses) begin
      fail_check($sformatf("%s: lock held %0d cycles after the slip", name, waited));
    end else begin
      pass_check();
      due_cycle = log_lane_done[(due_index%LOG_SIZE)*`TRO_LANES+lane];
      if (due_cycle < 0 || lock_fall_cycle <= due_cycle)
        fail_check($sformatf(
                   "%s: lock fell in cycle %0d, before the third missed marker arrived",
                   name,
                   lock_fall_cycle
                   ));
      else if (lock_fall_cycle > due_cycle + LOCK_LOSS_WAIT_MAX)
        fail_check($sformatf(
                   "%s: lock fell %0d cycles after the third missed marker",
                   name,
                   lock_fall_cycle - due_cycle
                   ));
      else pass_check();
    end

    // Relock on the new skew and deliver normally again
    waited = 0;
    while (lock_rises == rises && waited < LOCK_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (lock_rises == rises) fail_check($sformatf("%s: no relock after the slip", name));
    else pass_check();
    u_mon.unknown_blocks_allowed = 1'b0;
    wait_blocks(`TRO_AM_DATA_BEATS / BLOCK_BEATS / 2, name);
    if (slipped_verdicts == slipped_before)
      fail_check($sformatf("%s: no verdict for a block across the slip", name));
    else pass_check();
  endtask

  task automatic drain();
    int waited;
    u_source.enable = 1'b0;
    waited = 0;
    while ((u_mon.esc_head != u_mon.esc_tail || u_mon.pend_vector.size() != 0)
           && waited < DRAIN_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    clock_cycles(100);
  endtask

  // Cover points. Each one is a count of the bench or the monitor, and the
  // covergroup takes a sample in the cycle its count rises, read at the
  // falling edge. The bench also fails a run that misses one.
  typedef enum int {
    CoverLockRise,
    CoverLockLost,
    CoverDeskewError,
    CoverEncoderLatencyChecked,
    CoverOkFramesAgainstSent,
    CoverVerdictEscalate,
    CoverAdapterAbort,
    CoverLockLossMidBlock,
    CoverSlippedBlockVerdicts,
    CoverSlippedBlockAgainstModel,
    CoverEscStalledWordHeld,
    CoverSlippedBlockOk,
    CoverCount
  } cover_e;

  covergroup datapath_loop_cg with function sample (cover_e point);
    adapter_cp: coverpoint point {
      bins lock_rise = {CoverLockRise};
      bins lock_lost = {CoverLockLost};
      bins deskew_error = {CoverDeskewError};
      bins adapter_abort = {CoverAdapterAbort};
      bins lock_loss_mid_block = {CoverLockLossMidBlock};
    }
    encoder_cp: coverpoint point {bins encoder_latency_checked = {CoverEncoderLatencyChecked};}
    decoder_cp: coverpoint point {
      bins ok_frames_against_sent = {CoverOkFramesAgainstSent};
      bins verdict_escalate = {CoverVerdictEscalate};
      bins esc_stalled_word_held = {CoverEscStalledWordHeld};
    }
    slip_cp: coverpoint point {
      bins slipped_block_verdicts = {CoverSlippedBlockVerdicts};
      bins slipped_block_against_model = {CoverSlippedBlockAgainstModel};
      bins slipped_block_ok = {CoverSlippedBlockOk};
    }
  endgroup

  datapath_loop_cg datapath_loop_coverage = new();

  covergroup lock_cg with function sample (int spread);
    spread_cp: coverpoint spread {
      bins spread_0 = {0};
      bins spread_between = {[1 : `TRO_DESKEW_MAX - 1]};
      bins spread_max = {`TRO_DESKEW_MAX};
    }
  endgroup

  lock_cg lock_coverage = new();

  function automatic int cover_count(input cover_e point);
    case (point)
      CoverLockRise: return lock_rises;
      CoverLockLost: return lock_losses;
      CoverDeskewError: return deskew_errors;
      CoverEncoderLatencyChecked: return encoder_latency_checked;
      CoverOkFramesAgainstSent: return u_mon.sent_compares;
      CoverVerdictEscalate: return u_mon.verdicts_escalate;
      CoverAdapterAbort: return adapter_aborts;
      CoverLockLossMidBlock: return mid_block_aborts;
      CoverSlippedBlockVerdicts: return slipped_verdicts;
      CoverSlippedBlockAgainstModel: return u_mon.kind_seen[KIND_SLIPPED];
      CoverEscStalledWordHeld: return u_mon.esc_stall_checks;
      CoverSlippedBlockOk: return slipped_ok;
      default: return 0;
    endcase
  endfunction

  // A lock rise samples the lane spread it locked with as well
  `TRO_COVER_SAMPLE(datapath_loop_coverage, if (point == CoverLockRise) lock_coverage.sample(lock_spread);)

  `TRO_COVER_CHECK

  initial begin : main
    bit vectors_ok;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    restart = 1'b0;
    epoch = 1'b0;
    tx_count = 0;
    tx_pending = 1'b0;
    tx_flip = '0;
    tx_rel = '0;
    tx_index = 0;
    next_index = 0;
    lock_fall_cycle = 0;
    abort_window_open = 1'b0;
    abort_window_end = 0;
    abort_window_count = 0;
    out_phase = 0;
    mid_block_aborts = 0;
    slip_active = 1'b0;
    slip_from = 0;
    slipped_verdicts = 0;
    slipped_ok = 0;
    block_vector = -1;
    block_slipped = 1'b0;
    marker_wait = 0;
    frame_beats_accepted = 0;
    encoder_latency_max = 0;
    encoder_latency_checked = 0;
    markers_sent = 0;
    adapter_synced = 1'b0;
    adapter_next = 0;
    adapter_latency_max = 0;
    adapter_aborts = 0;
    lock_rises = 0;
    lock_losses = 0;
    deskew_errors = 0;
    lock_prev = 1'b0;
    lock_low_cycles = 0;
    for (int lane = 0; lane < `TRO_LANES; lane++) begin
      corrupt_markers[lane] = 0;
      corrupt_bits[lane] = 0;
      slip_shift[lane] = 0;
    end
    for (int i = 0; i < HISTORY; i++) begin
      ready_history[i]  = 1'b0;
      marker_history[i] = 1'b0;
    end

    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/vectors/datapath_loop";
    load_vectors(vector_dir, vectors_ok);
    u_mon.check_sent = 1'b1;
    u_mon.load_vectors(vector_dir);
    u_mon.load_extra_vectors(vector_dir, "slip_");
    if (!vectors_ok) begin
      fail_check({"cannot read the vector set in ", vector_dir});
      finish_test();
    end
    $display("datapath_loop: %0d vectors from %s", vector_count, vector_dir);
    u_source.enable = 1'b1;
    u_responder.set_policy(1000, 0, 200, 4, 800, 0);

    test_skew("skew_zero", 0, 0, 0, 0);
    test_skew("skew_max", 0, `TRO_DESKEW_MAX, 0, `TRO_DESKEW_MAX);
    test_skew("skew_mixed", 5, 0, `TRO_DESKEW_MAX, 11);
    test_full_rate();
    test_backpressure();
    test_marker_errors();
    test_lock_loss();
    test_lock_loss_mid_block(3);
    test_lane_slip("lane_slip_duplicate", 1'b1);
    test_lane_slip("lane_slip_drop", 1'b0);
    test_restart();
    test_reset_traffic();
    test_deskew_error();

    drain();
    u_mon.final_check();
    check_cover_counts();
    $display("adapter latency %0d, encoder latency %0d, verdict latency %0d", adapter_latency_max,
             encoder_latency_max, u_mon.latency_max_seen);
    finish_test();
  end

endmodule

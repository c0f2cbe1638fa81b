// Link-partner receive lanes: marker lock, deskew and block assembly

`include "tro_defs.vh"

module tro_partner_rx_lanes (
    input logic clk,
    input logic rst_n,

    input logic                   s_rx_valid,
    input logic [`TRO_BEAT_W-1:0] s_rx_data,

    output logic                                      m_blk_valid,
    output logic [tro_partner_codec_pkg::BLOCK_W-1:0] m_blk_data,
    output logic                                      lock
);

  localparam int LANES = `TRO_LANES;
  localparam int PERIOD = `TRO_AM_DATA_BEATS + 1;
  localparam int RING = 64;
  localparam int SEARCHING = 0;
  localparam int SEEN_ONE = 1;
  localparam int LOCKED = 2;
  localparam logic [`TRO_BEAT_W-1:0] MARKER_BEAT = {
    `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
  };

  int lane_state[LANES];
  int lane_count[LANES];
  int lane_misses[LANES];
  longint lane_marker_at[LANES];
  logic [`TRO_LANE_W-1:0] ring[LANES][RING];
  int write_count[LANES];
  int read_count[LANES];

  longint valid_beats;
  bit group_open;
  longint group_start;
  int block_beat;
  logic [tro_partner_codec_pkg::BLOCK_W-1:0] assembly;

  // Statistics for the bench
  int lock_losses;
  int deskew_errors;
  int locks;

  function automatic bit marker_match(input int lane, input logic [`TRO_LANE_W-1:0] word);
    return $countones(word ^ MARKER_BEAT[lane*`TRO_LANE_W+:`TRO_LANE_W]) <= `TRO_AM_MATCH_MAX;
  endfunction

  task automatic drop_lock();
    for (int lane = 0; lane < LANES; lane++) begin
      lane_state[lane]  = SEARCHING;
      lane_count[lane]  = 0;
      lane_misses[lane] = 0;
      write_count[lane] = 0;
      read_count[lane]  = 0;
    end
    lock = 1'b0;
    group_open = 1'b0;
    block_beat = 0;
  endtask

  always @(posedge clk) begin
    logic [`TRO_LANE_W-1:0] word;
    bit marker_now[LANES];
    bit match;
    bit all_ready;

    m_blk_valid <= 1'b0;
    if (!rst_n) begin
      drop_lock();
      valid_beats = 0;
      lock_losses = 0;
      deskew_errors = 0;
      locks = 0;
    end else if (s_rx_valid) begin
      valid_beats++;

      // Per-lane marker search and position
      for (int lane = 0; lane < LANES; lane++) begin
        word = s_rx_data[lane*`TRO_LANE_W+:`TRO_LANE_W];
        match = marker_match(lane, word);
        marker_now[lane] = 1'b0;
        case (lane_state[lane])
          SEARCHING: begin
            if (match) begin
              lane_state[lane] = SEEN_ONE;
              lane_count[lane] = 0;
            end
          end
          SEEN_ONE: begin
            lane_count[lane]++;
            if (lane_count[lane] == PERIOD) begin
              if (match) begin
                lane_state[lane] = LOCKED;
                lane_count[lane] = 0;
                lane_misses[lane] = 0;
                lane_marker_at[lane] = valid_beats;
                marker_now[lane] = 1'b1;
              end else begin
                lane_state[lane] = SEARCHING;
              end
            end else if (match) begin
              lane_count[lane] = 0;
            end
          end
          default: begin
            lane_count[lane]++;
            if (lane_count[lane] == PERIOD) begin
              lane_count[lane] = 0;
              lane_marker_at[lane] = valid_beats;
              marker_now[lane] = 1'b1;
              if (match) lane_misses[lane] = 0;
              else lane_misses[lane]++;
            end else if (lock || write_count[lane] - read_count[lane] < RING) begin
              ring[lane][write_count[lane]%RING] = word;
              write_count[lane]++;
            end
          end
        endcase
      end

      // Loss of lock
      for (int lane = 0; lane < LANES; lane++)
      if (lane_state[lane] == LOCKED && lane_misses[lane] >= `TRO_AM_LOSS_MISSES) begin
        if (lock) lock_losses++;
        drop_lock();
        break;
      end

      // Path lock: every lane restarts its queue at its own marker until all
      // four markers of one period have arrived within the deskew limit
      if (!lock) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (marker_now[lane]) begin
            write_count[lane] = 0;
            read_count[lane]  = 0;
            if (!group_open) begin
              group_open  = 1'b1;
              group_start = valid_beats;
            end
          end
        end
        if (group_open) begin
          all_ready = 1'b1;
          for (int lane = 0; lane < LANES; lane++)
          if (lane_state[lane] != LOCKED || lane_marker_at[lane] < group_start) all_ready = 1'b0;
          if (all_ready) begin
            lock = 1'b1;
            locks++;
            group_open = 1'b0;
            block_beat = 0;
          end else if (valid_beats - group_start > `TRO_DESKEW_MAX) begin
            deskew_errors++;
            drop_lock();
          end
        end
      end

      // Aligned beats into blocks
      if (lock) begin
        all_ready = 1'b1;
        for (int lane = 0; lane < LANES; lane++)
        if (write_count[lane] == read_count[lane]) all_ready = 1'b0;
        if (all_ready) begin
          for (int lane = 0; lane < LANES; lane++) begin
            assembly[block_beat*`TRO_BEAT_W+lane*`TRO_LANE_W+:`TRO_LANE_W] =
                ring[lane][read_count[lane]%RING];
            read_count[lane]++;
          end
          block_beat++;
          if (block_beat == `TRO_BLOCK_BEATS) begin
            block_beat = 0;
            m_blk_valid <= 1'b1;
            m_blk_data  <= assembly;
          end
        end
      end
    end
  end

endmodule

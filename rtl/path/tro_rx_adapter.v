`include "tro_defs.vh"

// The receive adapter registers every valid beat and writes each lane word
// into its lane's deskew RAM at a shared write pointer, while the lane's
// marker search runs one stage behind. Once every lane is locked and their
// markers fall within 16 beats, each lane is read back at its offset from the
// latest lane, so a deskewed beat leaves three cycles after its last lane
// word arrived. Block beats are numbered from the first data word after the
// latest lane's marker. Every compare of the word counter is made a cycle
// early on its next value and registered.
module tro_rx_adapter (
    input wire clk,
    input wire rst_n,
    input wire restart,

    // PHY receive beat
    input wire                       s_rx_valid,
    input wire [    `TRO_BEAT_W-1:0] s_rx_data,
    input wire [`TRO_BEAT_REL_W-1:0] s_rx_rel,

    // Deskewed block beats
    output wire                       m_blk_valid,
    output wire [`TRO_BEAT_IDX_W-1:0] m_blk_beat,
    output wire [    `TRO_BEAT_W-1:0] m_blk_data,
    output wire [`TRO_BEAT_REL_W-1:0] m_blk_rel,
    output wire                       m_blk_abort,

    // Lock status
    output wire [`TRO_LANES-1:0] lane_lock,
    output wire                  lock,
    output wire                  lock_lost,
    output wire                  deskew_error
);

  localparam LANES = `TRO_LANES;
  localparam LANE_W = `TRO_LANE_W;
  localparam LANE_REL_W = `TRO_LANE_REL_W;
  localparam WORD_W = LANE_W + LANE_REL_W;
  localparam COUNT_W = `TRO_AM_COUNT_W + 1;
  localparam PERIOD_LAST = `TRO_AM_DATA_BEATS;
  localparam BEAT_W = `TRO_BEAT_IDX_W;
  localparam LAST_BEAT = `TRO_BLOCK_BEATS - 1;
  localparam SKEW_W = 5;
  localparam [`TRO_LANES*`TRO_LANE_W-1:0] PATTERNS = {
    `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
  };

  // Buffer depth as sized for the path. A lane word is read at most 16
  // writes after it was written, so 17 words would do.
  localparam DEPTH = 24;
  localparam ADDR_W = 5;

  wire                       run = rst_n && !restart;

  // Input register
  reg                        rx_valid_reg;
  reg  [    `TRO_BEAT_W-1:0] rx_data_reg;
  reg  [`TRO_BEAT_REL_W-1:0] rx_rel_reg;
  reg  [         ADDR_W-1:0] write_addr_reg;

  always @(posedge clk) begin
    if (!run) begin
      rx_valid_reg   <= 1'b0;
      write_addr_reg <= {ADDR_W{1'b0}};
    end else begin
      rx_valid_reg <= s_rx_valid;
      if (rx_valid_reg) begin
        write_addr_reg <= (write_addr_reg == DEPTH - 1) ? {ADDR_W{1'b0}} : write_addr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_rx_valid) begin
      rx_data_reg <= s_rx_data;
      rx_rel_reg  <= s_rx_rel;
    end
  end

  // Second stage. The next count also holds the clear, because the marker
  // phase compares are made on it a cycle ahead.
  reg               s2_valid_reg;
  reg [COUNT_W-1:0] word_count_reg;
  reg [COUNT_W-1:0] word_count_next;

  always @* begin
    word_count_next = word_count_reg;
    if (!run) begin
      word_count_next = {COUNT_W{1'b0}};
    end else if (s2_valid_reg) begin
      word_count_next = (word_count_reg == PERIOD_LAST) ? {COUNT_W{1'b0}} : word_count_reg + 1'b1;
    end
  end

  wire word_count_same = (word_count_next == word_count_reg);

  always @(posedge clk) begin
    if (!run) begin
      s2_valid_reg   <= 1'b0;
      word_count_reg <= {COUNT_W{1'b0}};
    end else begin
      s2_valid_reg   <= rx_valid_reg;
      word_count_reg <= word_count_next;
    end
  end

  // Path lock and deskew window
  reg                     path_locked_reg;
  reg  [     COUNT_W-1:0] ref_phase_reg;
  reg                     at_ref_marker_reg;
  reg  [LANES*SKEW_W-1:0] skew_reg;
  reg                     window_open_reg;
  reg  [      SKEW_W-1:0] window_count_reg;
  reg  [       LANES-1:0] in_window_reg;
  reg  [LANES*SKEW_W-1:0] since_reg;
  reg  [      BEAT_W-1:0] beat_count_reg;
  reg                     block_open_reg;

  wire [       LANES-1:0] lane_locked;
  wire [       LANES-1:0] marker_event;
  wire [       LANES-1:0] lock_drop;
  wire [       LANES-1:0] locked_next = (lane_locked & ~lock_drop) | marker_event;
  wire                    search;

  // Lanes
  wire [LANES*SKEW_W-1:0] read_offset;
  wire [LANES*WORD_W-1:0] lane_read;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [SKEW_W-1:0] window_skew = in_window_reg[lane] ? since_reg[lane*SKEW_W+:SKEW_W] :
          {SKEW_W{1'b0}};
      wire [SKEW_W-1:0] offset = path_locked_reg ? skew_reg[lane*SKEW_W+:SKEW_W] : window_skew;
      wire [ADDR_W:0] back_addr = {1'b0, write_addr_reg} - {1'b0, offset};
      wire [ADDR_W-1:0] wrap_addr = back_addr[ADDR_W-1:0] + DEPTH[ADDR_W-1:0];
      wire [ADDR_W-1:0] read_addr = back_addr[ADDR_W] ? wrap_addr : back_addr[ADDR_W-1:0];

      assign read_offset[lane*SKEW_W+:SKEW_W] = offset;

      // Reads are issued while the path is still searching, so the first
      // beat after lock already has its data. Unused reads do no harm.
      tro_ram_1r1w #(
          .WIDTH (WORD_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_deskew (
          .clk    (clk),
          .rd_en  (rx_valid_reg),
          .rd_addr(read_addr),
          .rd_data(lane_read[lane*WORD_W+:WORD_W]),
          .wr_en  (rx_valid_reg),
          .wr_addr(write_addr_reg),
          .wr_data({rx_rel_reg[lane*LANE_REL_W+:LANE_REL_W], rx_data_reg[lane*LANE_W+:LANE_W]})
      );

      tro_rx_lane_lock #(
          .PATTERN(PATTERNS[lane*LANE_W+:LANE_W])
      ) u_lock (
          .clk            (clk),
          .rst_n          (rst_n),
          .restart        (restart),
          .search         (search),
          .s1_word        (rx_data_reg[lane*LANE_W+:LANE_W]),
          .s2_valid       (s2_valid_reg),
          .word_count     (word_count_reg),
          .word_count_next(word_count_next),
          .word_count_same(word_count_same),
          .locked         (lane_locked[lane]),
          .marker_event   (marker_event[lane]),
          .lock_drop      (lock_drop[lane])
      );
    end
  endgenerate

  // Window over the marker arrivals. It opens at the first lane marker of a
  // period and locks the path when all four lanes have shown theirs. Past 16
  // beats with every lane locked the spread is too large and the lanes search
  // again.
  wire [SKEW_W-1:0] count_now = window_open_reg ? window_count_reg + 1'b1 : {SKEW_W{1'b0}};
  wire [LANES-1:0] window_mask = (window_open_reg ? in_window_reg : {LANES{1'b0}}) | marker_event;
  wire window_expired = window_open_reg && (count_now > `TRO_DESKEW_MAX);
  wire all_locked = &locked_next;
  wire searching = s2_valid_reg && !path_locked_reg;
  wire window_complete = searching && !window_expired && (&window_mask) && all_locked;
  wire spread_error = searching && window_expired && all_locked;
  wire window_start = searching && !window_complete && !spread_error &&
      (!window_open_reg || window_expired) && |marker_event;
  wire window_stays = searching && window_open_reg && !window_expired && !window_complete;
  assign search = spread_error;

  // Delivery
  wire at_ref_marker = at_ref_marker_reg;
  wire lock_fall = s2_valid_reg && path_locked_reg && |lock_drop;
  wire deliver = s2_valid_reg && path_locked_reg && !lock_fall && !at_ref_marker;
  wire last_beat = beat_count_reg == LAST_BEAT[BEAT_W-1:0];

  integer index;
  always @(posedge clk) begin
    if (!run) begin
      path_locked_reg  <= 1'b0;
      window_open_reg  <= 1'b0;
      window_count_reg <= {SKEW_W{1'b0}};
      in_window_reg    <= {LANES{1'b0}};
      beat_count_reg   <= {BEAT_W{1'b0}};
      block_open_reg   <= 1'b0;
    end else begin
      if (window_complete) begin
        path_locked_reg <= 1'b1;
      end else if (lock_fall) begin
        path_locked_reg <= 1'b0;
      end

      if (window_start) begin
        window_open_reg  <= 1'b1;
        window_count_reg <= {SKEW_W{1'b0}};
        in_window_reg    <= marker_event;
      end else if (window_stays) begin
        window_count_reg <= count_now;
        in_window_reg    <= window_mask;
      end else if (searching || lock_fall) begin
        window_open_reg <= 1'b0;
        in_window_reg   <= {LANES{1'b0}};
      end

      if (window_complete) begin
        beat_count_reg <= {BEAT_W{1'b0}};
      end else if (deliver) begin
        beat_count_reg <= beat_count_reg + 1'b1;
      end

      if (deliver) begin
        block_open_reg <= !last_beat;
      end else if (lock_fall) begin
        block_open_reg <= 1'b0;
      end
    end
  end

  // Window counters and offsets need no reset, the window flags guard them
  always @(posedge clk) begin
    for (index = 0; index < LANES; index = index + 1) begin
      if (marker_event[index]) begin
        since_reg[index*SKEW_W+:SKEW_W] <= {{(SKEW_W - 1) {1'b0}}, 1'b1};
      end else if (s2_valid_reg && since_reg[index*SKEW_W+:SKEW_W] <= `TRO_DESKEW_MAX) begin
        since_reg[index*SKEW_W+:SKEW_W] <= since_reg[index*SKEW_W+:SKEW_W] + 1'b1;
      end
    end

    if (window_complete) begin
      skew_reg          <= read_offset;
      ref_phase_reg     <= word_count_reg;
      at_ref_marker_reg <= word_count_same;
    end else begin
      at_ref_marker_reg <= (word_count_next == ref_phase_reg);
    end
  end

  // Output stage
  reg                       blk_valid_reg;
  reg [         BEAT_W-1:0] blk_beat_reg;
  reg [    `TRO_BEAT_W-1:0] blk_data_reg;
  reg [`TRO_BEAT_REL_W-1:0] blk_rel_reg;
  reg                       blk_abort_reg;
  reg                       lock_lost_reg;
  reg                       deskew_error_reg;

  always @(posedge clk) begin
    if (!run) begin
      blk_valid_reg    <= 1'b0;
      blk_abort_reg    <= 1'b0;
      lock_lost_reg    <= 1'b0;
      deskew_error_reg <= 1'b0;
    end else begin
      blk_valid_reg    <= deliver;
      blk_abort_reg    <= lock_fall && block_open_reg;
      lock_lost_reg    <= lock_fall;
      deskew_error_reg <= spread_error;
    end
  end

  // Data loads on every word while locked. The enable then does not wait for
  // the marker compare, which only decides the valid bit.
  always @(posedge clk) begin
    if (s2_valid_reg && path_locked_reg) begin
      blk_beat_reg <= beat_count_reg;
      for (index = 0; index < LANES; index = index + 1) begin
        blk_data_reg[index*LANE_W+:LANE_W] <= lane_read[index*WORD_W+:LANE_W];
        blk_rel_reg[index*LANE_REL_W+:LANE_REL_W] <= lane_read[index*WORD_W+LANE_W+:LANE_REL_W];
      end
    end
  end

  assign m_blk_valid = run && blk_valid_reg;
  assign m_blk_beat = blk_beat_reg;
  assign m_blk_data = blk_data_reg;
  assign m_blk_rel = blk_rel_reg;
  assign m_blk_abort = run && blk_abort_reg;
  assign lane_lock = run ? lane_locked : {LANES{1'b0}};
  assign lock = run && path_locked_reg;
  assign lock_lost = run && lock_lost_reg;
  assign deskew_error = run && deskew_error_reg;

endmodule

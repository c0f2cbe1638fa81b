`include "tro_defs.vh"

// Chase-Pyndiah turbo decoder of one escalated block. The block is loaded
// into a flop array eight rows a cycle, then every half-iteration rotates the
// array through four SISO units, one row (or column) per unit and cycle for
// 16 cycles, and takes the results back 15 cycles later. The syndromes of
// the decided words are gathered as they come back, so the decoder can stop
// at the end of every half-iteration. The load gathers those of the received
// hard bits in the same way, and a block that checks clean leaves unaltered.
module tro_soft_decoder (
    input wire clk,
    input wire rst_n,

    // Block load: eight hold words
    input  wire                       s_load_valid,
    output wire                       s_load_ready,
    input  wire [`TRO_BEAT_IDX_W-1:0] s_load_beat,
    input  wire [    `TRO_HOLD_W-1:0] s_load_data,
    input  wire [`TRO_SOFT_TAG_W-1:0] s_load_tag,

    // Decoded frame: eight frame beats and the outcome
    output wire                         m_out_valid,
    input  wire                         m_out_ready,
    output wire [  `TRO_BEAT_IDX_W-1:0] m_out_beat,
    output wire [`TRO_FRAME_BEAT_W-1:0] m_out_data,
    output wire [  `TRO_SOFT_TAG_W-1:0] m_out_tag,
    output wire                         m_out_ok,
    output wire [                  3:0] m_out_half_iterations,

    output wire busy,
    output wire status_busy
);

  localparam N = `TRO_CODE_N;
  localparam K = `TRO_CODE_K;
  localparam UNITS = `TRO_SISO_UNITS;
  localparam CH_W = `TRO_CHANNEL_W;
  localparam EX_W = `TRO_LLR_W;
  localparam SYN_W = `TRO_CODE_PARITY;
  localparam CHECK_W = `TRO_SYND_W;
  localparam BEAT_W = `TRO_BEAT_W;
  localparam ROWS_PER_BEAT = `TRO_ROWS_PER_BEAT;
  localparam BEAT_IDX_W = `TRO_BEAT_IDX_W;
  localparam HAMMING_N = N - 1;
  localparam PHASE_W = 5;
  localparam HALF_W = 4;
  localparam [PHASE_W-1:0] LAST_PHASE = {PHASE_W{1'b1}};
  // The clean decision reads the load's syndromes in the cycle that clears them
  localparam [PHASE_W-1:0] CLEAR_PHASE = 1;
  localparam [PHASE_W-1:0] CLEAN_PHASE = 1;
  localparam [HALF_W-1:0] LAST_HALF = `TRO_HALF_ITERATIONS;
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = {BEAT_IDX_W{1'b1}};
  localparam [31:0] ALPHA_TABLE = `TRO_SOFT_ALPHA_EIGHTHS;
  localparam [31:0] BETA_TABLE = `TRO_SOFT_BETA_EIGHTHS;
  localparam [N-1:0] SHORTENED_BITS = {
    {(N - K) {1'b0}}, {(K - `TRO_LAST_ROW_FRAME_COLS) {1'b1}}, {`TRO_LAST_ROW_FRAME_COLS{1'b0}}
  };

  // The line read at group 0 comes back LATENCY cycles later, when it has
  // rotated to one group below the write group. TAP_GROUP is where it sits
  // at the SISO's tap stage.
  localparam LATENCY = 15;
  localparam TAP_STAGE = 6;
  localparam GROUPS = N / UNITS;
  localparam WRITE_GROUP = (GROUPS - 1 - LATENCY + GROUPS) % GROUPS;
  localparam TAP_GROUP = (GROUPS - TAP_STAGE) % GROUPS;

  localparam [1:0] STATE_LOAD = 2'd0;
  localparam [1:0] STATE_DECODE = 2'd1;
  localparam [1:0] STATE_UNLOAD = 2'd2;

  // Check value of line i: overall parity and the syndrome of a one at i
  function [CHECK_W-1:0] line_check;
    input [5:0] line;
    integer position;
    reg [SYN_W:0] remainder;
    begin
      line_check = {1'b1, {SYN_W{1'b0}}};
      remainder  = 1;
      for (position = HAMMING_N - 1; position >= 0; position = position - 1) begin
        if (line == position[5:0]) begin
          line_check[SYN_W-1:0] = remainder[SYN_W-1:0];
        end
        remainder = remainder << 1;
        if (remainder[SYN_W]) begin
          remainder = remainder ^ `TRO_HAMMING_POLY;
        end
      end
    end
  endfunction

  // Syndrome of a 64-bit word
  function [CHECK_W-1:0] word_check;
    input [N-1:0] word;
    integer position;
    begin
      word_check = {CHECK_W{1'b0}};
      for (position = 0; position < N; position = position + 1) begin
        if (word[position]) begin
          word_check = word_check ^ line_check(position[5:0]);
        end
      end
    end
  endfunction

  // Control state
  reg [1:0] state_reg;
  reg [BEAT_IDX_W-1:0] beat_reg;
  reg loading_reg;
  reg [HALF_W-1:0] half_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg rotate_rows_reg;
  reg rotate_columns_reg;
  reg clean_reg;
  reg line_bad_reg;
  reg ok_reg;
  reg [HALF_W-1:0] half_count_reg;
  reg [`TRO_SOFT_TAG_W-1:0] tag_reg;

  wire load_accept = s_load_valid && s_load_ready;
  wire load_first = load_accept && (s_load_beat == 0);
  wire load_last = load_accept && (s_load_beat == LAST_BEAT);
  wire out_accept = m_out_ready && m_out_valid;
  wire decoding = state_reg == STATE_DECODE;
  wire half_end = decoding && (phase_reg == LAST_PHASE);
  wire clean_phase = decoding && (phase_reg == CLEAN_PHASE);
  // The syndromes are cleared on every cycle that waits for a first beat, so
  // that the beat's accept stays off the clear of the 448 syndrome bits
  wire load_idle = (state_reg == STATE_LOAD) && !loading_reg;
  wire clear_phase = decoding && (phase_reg == CLEAR_PHASE);

  // SISO units
  wire [UNITS*N*CH_W-1:0] read_channel;
  wire [UNITS*N*EX_W-1:0] read_extrinsic;
  wire [UNITS*N*CH_W-1:0] tap_channel;
  wire [UNITS*N*EX_W-1:0] tap_extrinsic;
  wire [UNITS-1:0] siso_valid;
  wire [UNITS*6-1:0] siso_line;
  wire [UNITS-1:0] siso_none;
  wire [UNITS*N*EX_W-1:0] siso_extrinsic;
  wire [UNITS*N-1:0] siso_decision;

  wire issue = decoding && !phase_reg[PHASE_W-1];
  reg [3:0] alpha_reg;
  reg [3:0] beta_reg;

  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_siso
      localparam [1:0] UNIT = unit;
      wire [5:0] line = {phase_reg[3:0], UNIT};

      tro_sd_siso u_siso (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_valid     (issue),
          .in_line      (line),
          .in_columns   (rotate_columns_reg),
          .in_alpha     (alpha_reg),
          .in_beta      (beta_reg),
          .in_channel   (read_channel[N*CH_W*unit+:N*CH_W]),
          .in_extrinsic (read_extrinsic[N*EX_W*unit+:N*EX_W]),
          .tap_channel  (tap_channel[N*CH_W*unit+:N*CH_W]),
          .tap_extrinsic(tap_extrinsic[N*EX_W*unit+:N*EX_W]),
          .out_valid    (siso_valid[unit]),
          .out_line     (siso_line[6*unit+:6]),
          .out_none     (siso_none[unit]),
          .out_extrinsic(siso_extrinsic[N*EX_W*unit+:N*EX_W]),
          .out_decision (siso_decision[N*unit+:N])
      );
    end
  endgenerate

  // The line reads take their orientation from a register of their own,
  // which turns at the end of every half-iteration, a cycle ahead of the
  // rotation. The first read of the next half-iteration then needs no logic
  // on the select, which fans out to every read multiplexer. After the last
  // half-iteration it turns too, but nothing is read then. The tap reads
  // only in phases 6 to 21, so its select can follow a cycle later, which
  // halves the load on each of the two.
  reg read_columns_reg;
  reg tap_columns_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_columns_reg <= 1'b0;
      tap_columns_reg  <= 1'b0;
    end else begin
      read_columns_reg <= rotate_columns_reg ^ half_end;
      tap_columns_reg  <= read_columns_reg;
    end
  end

  // Block storage
  wire [`TRO_FRAME_BEAT_W-1:0] frame_beat;

  tro_sd_array #(
      .TAP_GROUP  (TAP_GROUP),
      .WRITE_GROUP(WRITE_GROUP)
  ) u_array (
      .clk            (clk),
      .load_enable    (load_accept),
      .load_beat      (s_load_beat),
      .load_hard      (s_load_data[0+:BEAT_W]),
      .load_rel       (s_load_data[BEAT_W+:`TRO_BEAT_REL_W]),
      .rotate_rows    (rotate_rows_reg),
      .rotate_columns (rotate_columns_reg),
      .write_enable   (siso_valid[0] && !clean_reg),
      .write_extrinsic(siso_extrinsic),
      .write_decision (siso_decision),
      .read_columns   (read_columns_reg),
      .tap_columns    (tap_columns_reg),
      .read_channel   (read_channel),
      .read_extrinsic (read_extrinsic),
      .tap_channel    (tap_channel),
      .tap_extrinsic  (tap_extrinsic),
      .unload_beat    (beat_reg),
      .unload_frame   (frame_beat)
  );

  // Syndromes: received rows at load, decided lines after each half-iteration
  wire [ROWS_PER_BEAT*N-1:0] check_line;
  wire [ROWS_PER_BEAT*CHECK_W-1:0] check_value;
  wire [ROWS_PER_BEAT-1:0] load_row_bad;
  wire cross_zero;

  genvar row;
  generate
    for (row = 0; row < ROWS_PER_BEAT; row = row + 1) begin : g_check
      wire [5:0] load_line = {s_load_beat, row[2:0]};
      wire shortened_row = load_line == `TRO_LAST_INFO_ROW;
      wire [N-1:0] load_received = s_load_data[N*row+:N];
      wire [N-1:0] load_word = load_received & ~(shortened_row ? SHORTENED_BITS : {N{1'b0}});

      // The check is linear, so the shortened bits are taken out after it,
      // which keeps the beat number off the path through the check
      wire [CHECK_W-1:0] shortened_check = shortened_row ? word_check(
          load_received & SHORTENED_BITS
      ) : {CHECK_W{1'b0}};
      assign load_row_bad[row] = (word_check(load_received) ^ shortened_check) != 0;

      if (row < UNITS) begin : g_siso_line
        assign check_line[N*row+:N] = decoding ? siso_decision[N*row+:N] : load_word;
        assign check_value[CHECK_W*row+:CHECK_W] = decoding ? (siso_valid[row] ? line_check(
            siso_line[6*row+:6]
        ) : {CHECK_W{1'b0}}) : (load_accept ? line_check(
            load_line
        ) : {CHECK_W{1'b0}});
      end else begin : g_load_line
        assign check_line[N*row+:N] = load_word;
        assign check_value[CHECK_W*row+:CHECK_W] = (load_accept && !decoding) ? line_check(
            load_line
        ) : {CHECK_W{1'b0}};
      end
    end
  endgenerate

  tro_sd_cross_check #(
      .LINES(ROWS_PER_BEAT)
  ) u_cross_check (
      .clk       (clk),
      .clear     (load_idle || clear_phase),
      .line      (check_line),
      .line_check(check_value),
      .all_zero  (cross_zero)
  );

  // A bad received row is noted a cycle late, to keep the row checks off the
  // path from the load port. The clean decision waits for it in CLEAN_PHASE.
  reg load_bad_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_bad_reg <= 1'b0;
    end else begin
      load_bad_reg <= load_accept && |load_row_bad;
    end
  end

  wire line_bad_now = (decoding && |(siso_valid & siso_none)) || load_bad_reg;
  wire syndromes_zero = cross_zero && !line_bad_reg;
  wire block_done = clean_reg || syndromes_zero || (half_reg == LAST_HALF);

  // Half-iteration of the next cycle, and its scale factors. Half-iteration
  // h reads with alpha(h - 1) and writes with beta(h). Both are registered
  // from the next half-iteration every cycle, to keep them off the SISO's
  // first stage.
  wire [HALF_W-1:0] half_next = load_last ? 4'd1 :
      ((half_end && !block_done) ? half_reg + 1'b1 : half_reg);
  wire [2:0] alpha_index = half_next[2:0] - 3'd2;
  wire [2:0] beta_index = half_next[2:0] - 3'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      alpha_reg <= 4'd0;
      beta_reg  <= 4'd0;
    end else begin
      alpha_reg <= (half_next < 2) ? 4'd0 : ALPHA_TABLE[4*alpha_index+:4];
      beta_reg  <= BETA_TABLE[4*beta_index+:4];
    end
  end

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_LOAD;
      beat_reg <= {BEAT_IDX_W{1'b0}};
      loading_reg <= 1'b0;
      half_reg <= {HALF_W{1'b0}};
      phase_reg <= {PHASE_W{1'b0}};
      rotate_rows_reg <= 1'b0;
      rotate_columns_reg <= 1'b0;
      clean_reg <= 1'b0;
      line_bad_reg <= 1'b0;
      ok_reg <= 1'b0;
      half_count_reg <= {HALF_W{1'b0}};
    end else begin
      half_reg <= half_next;
      line_bad_reg <= ((load_idle || clear_phase) ? 1'b0 : line_bad_reg) || line_bad_now;

      case (state_reg)
        STATE_LOAD: begin
          if (load_accept) begin
            loading_reg <= !load_last;
          end
          if (load_last) begin
            state_reg <= STATE_DECODE;
            phase_reg <= {PHASE_W{1'b0}};
            rotate_rows_reg <= 1'b1;
            clean_reg <= 1'b0;
          end
        end

        STATE_DECODE: begin
          phase_reg <= phase_reg + 1'b1;
          if (clean_phase && (half_reg == 1)) begin
            clean_reg <= syndromes_zero;
          end
          if (half_end) begin
            if (block_done) begin
              state_reg <= STATE_UNLOAD;
              rotate_rows_reg <= 1'b0;
              rotate_columns_reg <= 1'b0;
              ok_reg <= clean_reg || syndromes_zero;
              half_count_reg <= clean_reg ? {HALF_W{1'b0}} : half_reg;
              beat_reg <= {BEAT_IDX_W{1'b0}};
            end else begin
              rotate_rows_reg <= !rotate_rows_reg;
              rotate_columns_reg <= !rotate_columns_reg;
            end
          end
        end

        STATE_UNLOAD: begin
          if (out_accept) begin
            beat_reg <= beat_reg + 1'b1;
            if (beat_reg == LAST_BEAT) begin
              state_reg <= STATE_LOAD;
            end
          end
        end

        default: begin
          state_reg <= STATE_LOAD;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (load_first) begin
      tag_reg <= s_load_tag;
    end
  end

  // Frame beat: the 57 information bits of each of the beat's rows
  wire last_frame_beat = beat_reg == LAST_BEAT;
  assign m_out_data = last_frame_beat ?
      {{(`TRO_FRAME_BEAT_W - `TRO_FRAME_LAST_BEAT_W) {1'b0}}, frame_beat[0+:`TRO_FRAME_LAST_BEAT_W]} :
      frame_beat;

  // Nothing is taken or offered while reset is asserted
  assign s_load_ready = rst_n && (state_reg == STATE_LOAD);
  assign m_out_valid = rst_n && (state_reg == STATE_UNLOAD);
  assign m_out_beat = beat_reg;
  assign m_out_tag = tag_reg;
  assign m_out_ok = ok_reg;
  assign m_out_half_iterations = half_count_reg;
  assign busy = rst_n && ((state_reg != STATE_LOAD) || loading_reg);

  // The status counts the block from its first load cycle
  assign status_busy = busy || (rst_n && load_first);

endmodule

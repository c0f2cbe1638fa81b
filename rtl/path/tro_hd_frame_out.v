`include "tro_defs.vh"

// Pass buffer and corrected frame stream. The pass buffer holds the
// row-corrected information bits of each block in flops. Once the engine has
// its last fixes, the block's eight frame beats are read out on consecutive
// cycles with the fixes of the later passes applied on the way.
module tro_hd_frame_out #(
    parameter SLOTS  = 3,
    parameter SLOT_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire restart,

    // Row-corrected frame beats
    input wire                         s_pass_valid,
    input wire [           SLOT_W-1:0] s_pass_slot,
    input wire [  `TRO_BEAT_IDX_W-1:0] s_pass_beat,
    input wire [`TRO_FRAME_BEAT_W-1:0] s_pass_data,

    // Fixes of the later passes
    input wire                                           fixes_valid,
    input wire [                             SLOT_W-1:0] fixes_slot,
    input wire [`TRO_CODE_N*($clog2(`TRO_CODE_N)+1)-1:0] column_fixes_first,
    input wire [`TRO_CODE_N*($clog2(`TRO_CODE_N)+1)-1:0] row_fixes_second,
    input wire [`TRO_CODE_N*($clog2(`TRO_CODE_N)+1)-1:0] column_fixes_second,

    // Corrected frame
    output wire                         m_frame_valid,
    output wire [  `TRO_BEAT_IDX_W-1:0] m_frame_beat,
    output wire [`TRO_FRAME_BEAT_W-1:0] m_frame_data,
    output wire                         m_frame_last
);

  localparam N = `TRO_CODE_N;
  localparam K = `TRO_CODE_K;
  localparam ROWS = `TRO_ROWS_PER_BEAT;
  localparam POS_W = $clog2(N);
  localparam FIX_W = POS_W + 1;
  localparam ROW_IN_BEAT_W = $clog2(ROWS);
  localparam FULL_BEATS = `TRO_BLOCK_BEATS - 1;
  localparam integer BEATS_MINUS_ONE = `TRO_BLOCK_BEATS - 1;
  localparam [`TRO_BEAT_IDX_W-1:0] LAST_BEAT = BEATS_MINUS_ONE[`TRO_BEAT_IDX_W-1:0];
  localparam FRAME_W = `TRO_FRAME_BEAT_W;
  localparam LAST_W = `TRO_FRAME_LAST_BEAT_W;

  wire                                clear = !rst_n || restart;

  // Pass buffer: beats 0..6 of every slot are whole frame beats, beat 7 is
  // only the eight frame bits of row 56
  wire [SLOTS*FULL_BEATS*FRAME_W-1:0] full_words;
  wire [            SLOTS*LAST_W-1:0] last_words;

  genvar slot;
  genvar beat;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      for (beat = 0; beat < FULL_BEATS; beat = beat + 1) begin : g_beat
        reg [FRAME_W-1:0] beat_word_reg;

        always @(posedge clk) begin
          if (s_pass_valid && (s_pass_slot == slot) && (s_pass_beat == beat)) begin
            beat_word_reg <= s_pass_data;
          end
        end

        assign full_words[(slot*FULL_BEATS+beat)*FRAME_W+:FRAME_W] = beat_word_reg;
      end

      reg [LAST_W-1:0] last_reg;

      always @(posedge clk) begin
        if (s_pass_valid && (s_pass_slot == slot) && (s_pass_beat == LAST_BEAT)) begin
          last_reg <= s_pass_data[LAST_W-1:0];
        end
      end

      assign last_words[slot*LAST_W+:LAST_W] = last_reg;
    end
  endgenerate

  // Stream state and the block's fixes
  reg                        stream_valid_reg;
  reg  [`TRO_BEAT_IDX_W-1:0] stream_beat_reg;
  reg  [         SLOT_W-1:0] stream_slot_reg;
  reg  [        N*FIX_W-1:0] column_first_reg;
  reg  [        N*FIX_W-1:0] row_second_reg;
  reg  [        N*FIX_W-1:0] column_second_reg;

  wire                       stream_last = stream_beat_reg == LAST_BEAT;

  always @(posedge clk) begin
    if (clear) begin
      stream_valid_reg <= 1'b0;
      stream_beat_reg  <= {`TRO_BEAT_IDX_W{1'b0}};
    end else if (fixes_valid) begin
      stream_valid_reg <= 1'b1;
      stream_beat_reg  <= {`TRO_BEAT_IDX_W{1'b0}};
    end else if (stream_valid_reg) begin
      stream_valid_reg <= !stream_last;
      stream_beat_reg  <= stream_beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fixes_valid) begin
      stream_slot_reg   <= fixes_slot;
      column_first_reg  <= column_fixes_first;
      row_second_reg    <= row_fixes_second;
      column_second_reg <= column_fixes_second;
    end
  end

  // Look one beat ahead: the word, its rows' second row fixes and which
  // columns fix a row of it are registered the cycle before the beat goes
  // out. This keeps the wide fan-out of the beat number off the output path.
  wire ahead_load = fixes_valid || (stream_valid_reg && !stream_last);
  wire [`TRO_BEAT_IDX_W-1:0] ahead_beat = fixes_valid ? {`TRO_BEAT_IDX_W{1'b0}} : stream_beat_reg + 1'b1;
  wire ahead_last = ahead_beat == LAST_BEAT;
  wire [SLOT_W-1:0] ahead_slot = fixes_valid ? fixes_slot : stream_slot_reg;
  wire [N*FIX_W-1:0] ahead_column_first = fixes_valid ? column_fixes_first : column_first_reg;
  wire [N*FIX_W-1:0] ahead_row_second = fixes_valid ? row_fixes_second : row_second_reg;
  wire [N*FIX_W-1:0] ahead_column_second = fixes_valid ? column_fixes_second : column_second_reg;

  reg [FRAME_W-1:0] ahead_word;
  reg [ROWS*FIX_W-1:0] ahead_rows;
  reg [K-1:0] ahead_hits_first;
  reg [K-1:0] ahead_hits_second;
  reg [POS_W-1:0] row_index;
  integer slot_index;
  integer beat_index;
  integer line;
  integer column;

  always @* begin
    ahead_word = {FRAME_W{1'b0}};
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      if (ahead_slot == slot_index[SLOT_W-1:0]) begin
        if (ahead_last) begin
          ahead_word[LAST_W-1:0] = last_words[slot_index*LAST_W+:LAST_W];
        end
        for (beat_index = 0; beat_index < FULL_BEATS; beat_index = beat_index + 1) begin
          if (ahead_beat == beat_index[`TRO_BEAT_IDX_W-1:0]) begin
            ahead_word = full_words[(slot_index*FULL_BEATS+beat_index)*FRAME_W+:FRAME_W];
          end
        end
      end
    end

    for (line = 0; line < ROWS; line = line + 1) begin
      row_index = {ahead_beat, line[ROW_IN_BEAT_W-1:0]};
      ahead_rows[line*FIX_W+:FIX_W] = ahead_row_second[row_index*FIX_W+:FIX_W];
    end

    for (column = 0; column < K; column = column + 1) begin
      ahead_hits_first[column] = ahead_column_first[column*FIX_W+POS_W] &&
          (ahead_column_first[column*FIX_W+ROW_IN_BEAT_W+:POS_W-ROW_IN_BEAT_W] == ahead_beat);
      ahead_hits_second[column] = ahead_column_second[column*FIX_W+POS_W] &&
          (ahead_column_second[column*FIX_W+ROW_IN_BEAT_W+:POS_W-ROW_IN_BEAT_W] == ahead_beat);
    end
  end

  reg [FRAME_W-1:0] word_reg;
  reg [ROWS*FIX_W-1:0] rows_reg;
  reg [K-1:0] hits_first_reg;
  reg [K-1:0] hits_second_reg;

  always @(posedge clk) begin
    if (ahead_load) begin
      word_reg        <= ahead_word;
      rows_reg        <= ahead_rows;
      hits_first_reg  <= ahead_hits_first;
      hits_second_reg <= ahead_hits_second;
    end
  end

  // Fix one frame beat
  reg [FRAME_W-1:0] fix_mask;
  reg [FIX_W-1:0] row_fix;
  reg [ROW_IN_BEAT_W-1:0] first_row;
  reg [ROW_IN_BEAT_W-1:0] second_row;
  integer fix_line;
  integer fix_column;

  always @* begin
    fix_mask = {FRAME_W{1'b0}};
    for (fix_line = 0; fix_line < ROWS; fix_line = fix_line + 1) begin
      row_fix = rows_reg[fix_line*FIX_W+:FIX_W];
      for (fix_column = 0; fix_column < K; fix_column = fix_column + 1) begin
        first_row = column_first_reg[fix_column*FIX_W+:ROW_IN_BEAT_W];
        second_row = column_second_reg[fix_column*FIX_W+:ROW_IN_BEAT_W];
        fix_mask[fix_line*K+fix_column] =
            (row_fix[POS_W] && (row_fix[POS_W-1:0] == fix_column[POS_W-1:0])) ^
            (hits_first_reg[fix_column] && (first_row == fix_line[ROW_IN_BEAT_W-1:0])) ^
            (hits_second_reg[fix_column] && (second_row == fix_line[ROW_IN_BEAT_W-1:0]));
      end
    end

    // Only row 56, columns 0..7, of beat 7 belongs to the frame
    if (stream_last) begin
      fix_mask = fix_mask & {{(FRAME_W - LAST_W) {1'b0}}, {LAST_W{1'b1}}};
    end
  end

  // Output register
  reg                       frame_valid_reg;
  reg [`TRO_BEAT_IDX_W-1:0] frame_beat_reg;
  reg [        FRAME_W-1:0] frame_data_reg;

  always @(posedge clk) begin
    if (clear) begin
      frame_valid_reg <= 1'b0;
    end else begin
      frame_valid_reg <= stream_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (stream_valid_reg) begin
      frame_beat_reg <= stream_beat_reg;
      frame_data_reg <= word_reg ^ fix_mask;
    end
  end

  assign m_frame_valid = frame_valid_reg;
  assign m_frame_beat  = frame_beat_reg;
  assign m_frame_data  = frame_data_reg;
  assign m_frame_last  = frame_valid_reg && (frame_beat_reg == LAST_BEAT);

endmodule

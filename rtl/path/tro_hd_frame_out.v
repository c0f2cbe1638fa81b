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
    input wire                                           fixes_valid_next,
    input wire [                             SLOT_W-1:0] fixes_slot,
    input wire [                             SLOT_W-1:0] fixes_slot_next,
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
  localparam SELECTS = SLOTS * FULL_BEATS;
  localparam WORD_GROUP_W = 32;
  localparam WORD_GROUPS = (FRAME_W + WORD_GROUP_W - 1) / WORD_GROUP_W;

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

  // The engine's fixes_valid reaches every fix register, so the stream keeps
  // its own copy of it, formed from the engine's next step.
  (* keep *)reg                        stream_fixes_reg;
  reg                        stream_valid_next;
  reg  [`TRO_BEAT_IDX_W-1:0] stream_beat_next;

  wire                       fixes_ahead = !clear && fixes_valid_next;
  wire                       stream_last = stream_beat_reg == LAST_BEAT;
  wire [         SLOT_W-1:0] stream_slot_next = stream_fixes_reg ? fixes_slot : stream_slot_reg;

  always @(posedge clk) begin
    stream_fixes_reg <= fixes_ahead;
  end

  always @* begin
    if (clear) begin
      stream_valid_next = 1'b0;
      stream_beat_next  = {`TRO_BEAT_IDX_W{1'b0}};
    end else if (stream_fixes_reg) begin
      stream_valid_next = 1'b1;
      stream_beat_next  = {`TRO_BEAT_IDX_W{1'b0}};
    end else if (stream_valid_reg) begin
      stream_valid_next = !stream_last;
      stream_beat_next  = stream_beat_reg + 1'b1;
    end else begin
      stream_valid_next = stream_valid_reg;
      stream_beat_next  = stream_beat_reg;
    end
  end

  always @(posedge clk) begin
    stream_valid_reg <= stream_valid_next;
    stream_beat_reg  <= stream_beat_next;
  end

  wire ahead_load_next = fixes_ahead || (stream_valid_next && (stream_beat_next != LAST_BEAT));

  always @(posedge clk) begin
    if (fixes_valid) begin
      stream_slot_reg   <= fixes_slot;
      column_first_reg  <= column_fixes_first;
      row_second_reg    <= row_fixes_second;
      column_second_reg <= column_fixes_second;
    end
  end

  // Look one beat ahead: the rows' second row fixes and which columns fix a
  // row of the beat are registered the cycle before the beat goes out, as is
  // its word below. A new block's fixes start at beat 0 and are picked last.
  // The load, the stream's next beat and fixes_valid are copied per group of
  // about 28 lookahead bits (rows 0..3 and 4..7, then each half of the
  // columns of the first and of the second column fixes).
  localparam FIX_GROUPS = 6;
  localparam ROWS_PER_GROUP = ROWS / 2;
  localparam COLUMNS_PER_GROUP = (K + 1) / 2;

  (* keep *) reg [FIX_GROUPS-1:0] fix_load_copy_reg;
  (* keep *) reg [FIX_GROUPS-1:0] fix_fixes_copy_reg;
  (* keep *) reg [FIX_GROUPS*`TRO_BEAT_IDX_W-1:0] fix_beat_copy_reg;

  always @(posedge clk) begin
    fix_load_copy_reg  <= {FIX_GROUPS{ahead_load_next}};
    fix_fixes_copy_reg <= {FIX_GROUPS{fixes_ahead}};
    fix_beat_copy_reg  <= {FIX_GROUPS{stream_beat_next + 1'b1}};
  end

  reg [ROWS*FIX_W-1:0] ahead_rows;
  reg [K-1:0] ahead_hits_first;
  reg [K-1:0] ahead_hits_second;
  reg [`TRO_BEAT_IDX_W-1:0] stream_ahead_beat;
  reg [POS_W-1:0] row_index;
  reg fixes_first;
  reg stream_first;
  reg fixes_second;
  reg stream_second;
  integer fix_group;
  integer line;
  integer column;

  always @* begin
    for (line = 0; line < ROWS; line = line + 1) begin
      fix_group = line / ROWS_PER_GROUP;
      stream_ahead_beat = fix_beat_copy_reg[fix_group*`TRO_BEAT_IDX_W+:`TRO_BEAT_IDX_W];
      row_index = {stream_ahead_beat, line[ROW_IN_BEAT_W-1:0]};
      ahead_rows[line*FIX_W+:FIX_W] = fix_fixes_copy_reg[fix_group] ?
          row_fixes_second[line*FIX_W+:FIX_W] : row_second_reg[row_index*FIX_W+:FIX_W];
    end

    for (column = 0; column < K; column = column + 1) begin
      fix_group = 2 + column / COLUMNS_PER_GROUP;
      stream_ahead_beat = fix_beat_copy_reg[fix_group*`TRO_BEAT_IDX_W+:`TRO_BEAT_IDX_W];
      fixes_first = column_fixes_first[column*FIX_W+POS_W] &&
          (column_fixes_first[column*FIX_W+ROW_IN_BEAT_W+:POS_W-ROW_IN_BEAT_W] == 0);
      stream_first = column_first_reg[column*FIX_W+POS_W] &&
          (column_first_reg[column*FIX_W+ROW_IN_BEAT_W+:POS_W-ROW_IN_BEAT_W] == stream_ahead_beat);
      ahead_hits_first[column] = fix_fixes_copy_reg[fix_group] ? fixes_first : stream_first;

      fix_group = 4 + column / COLUMNS_PER_GROUP;
      stream_ahead_beat = fix_beat_copy_reg[fix_group*`TRO_BEAT_IDX_W+:`TRO_BEAT_IDX_W];
      fixes_second = column_fixes_second[column*FIX_W+POS_W] &&
          (column_fixes_second[column*FIX_W+ROW_IN_BEAT_W+:POS_W-ROW_IN_BEAT_W] == 0);
      stream_second = column_second_reg[column*FIX_W+POS_W] &&
          (column_second_reg[column*FIX_W+ROW_IN_BEAT_W+:POS_W-ROW_IN_BEAT_W] == stream_ahead_beat);
      ahead_hits_second[column] = fix_fixes_copy_reg[fix_group] ? fixes_second : stream_second;
    end
  end

  reg [ROWS*FIX_W-1:0] rows_reg;
  reg [K-1:0] hits_first_reg;
  reg [K-1:0] hits_second_reg;
  integer load_line;
  integer load_column;

  always @(posedge clk) begin
    for (load_line = 0; load_line < ROWS; load_line = load_line + 1) begin
      if (fix_load_copy_reg[load_line/ROWS_PER_GROUP]) begin
        rows_reg[load_line*FIX_W+:FIX_W] <= ahead_rows[load_line*FIX_W+:FIX_W];
      end
    end
    for (load_column = 0; load_column < K; load_column = load_column + 1) begin
      if (fix_load_copy_reg[2+load_column/COLUMNS_PER_GROUP]) begin
        hits_first_reg[load_column] <= ahead_hits_first[load_column];
      end
      if (fix_load_copy_reg[4+load_column/COLUMNS_PER_GROUP]) begin
        hits_second_reg[load_column] <= ahead_hits_second[load_column];
      end
    end
  end

  // The word is selected among 24 buffer words for all 456 bits, so its
  // load and its one-hot select are formed a cycle ahead, from the stream's
  // next state and the engine's next fixes, with one copy per 32 bits.
  wire [`TRO_BEAT_IDX_W-1:0] ahead_beat_next = fixes_ahead ? {`TRO_BEAT_IDX_W{1'b0}} : stream_beat_next + 1'b1;
  wire [SLOT_W-1:0] ahead_slot_next = fixes_ahead ? fixes_slot_next : stream_slot_next;

  reg [SELECTS-1:0] select_next;
  reg [SLOTS-1:0] last_select_next;
  integer slot_index;
  integer beat_index;

  always @* begin
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      for (beat_index = 0; beat_index < FULL_BEATS; beat_index = beat_index + 1) begin
        select_next[slot_index*FULL_BEATS+beat_index] =
            (ahead_slot_next == slot_index[SLOT_W-1:0]) &&
            (ahead_beat_next == beat_index[`TRO_BEAT_IDX_W-1:0]);
      end
      last_select_next[slot_index] = (ahead_slot_next == slot_index[SLOT_W-1:0]) &&
          (ahead_beat_next == LAST_BEAT);
    end
  end

  (* keep *) reg [WORD_GROUPS-1:0] load_copy_reg;
  (* keep *) reg [WORD_GROUPS*SELECTS-1:0] select_copy_reg;
  reg [SLOTS-1:0] last_select_reg;

  always @(posedge clk) begin
    load_copy_reg   <= {WORD_GROUPS{ahead_load_next}};
    select_copy_reg <= {WORD_GROUPS{select_next}};
    last_select_reg <= last_select_next;
  end

  // Word register, one select copy per group
  reg [FRAME_W-1:0] word_reg;

  genvar group;
  generate
    for (group = 0; group < WORD_GROUPS; group = group + 1) begin : g_word_group
      localparam LOW = group * WORD_GROUP_W;
      localparam WIDTH = (FRAME_W - LOW < WORD_GROUP_W) ? FRAME_W - LOW : WORD_GROUP_W;

      wire [SELECTS-1:0] select = select_copy_reg[group*SELECTS+:SELECTS];
      reg [WIDTH-1:0] group_word;
      integer entry;
      integer last_slot;

      always @* begin
        group_word = {WIDTH{1'b0}};
        for (entry = 0; entry < SELECTS; entry = entry + 1) begin
          if (select[entry]) begin
            group_word = group_word | full_words[entry*FRAME_W+LOW+:WIDTH];
          end
        end

        // Beat 7 holds only the eight bits of row 56
        if (LOW == 0) begin
          for (last_slot = 0; last_slot < SLOTS; last_slot = last_slot + 1) begin
            if (last_select_reg[last_slot]) begin
              group_word[LAST_W-1:0] = group_word[LAST_W-1:0] | last_words[last_slot*LAST_W+:LAST_W];
            end
          end
        end
      end

      always @(posedge clk) begin
        if (load_copy_reg[group]) begin
          word_reg[LOW+:WIDTH] <= group_word;
        end
      end
    end
  endgenerate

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

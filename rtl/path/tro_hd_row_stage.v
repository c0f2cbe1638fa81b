`include "tro_defs.vh"

// First row pass, run on every beat as it arrives. The eight rows of a beat
// get their syndromes, are corrected, and are written to the pass buffer, while
// the column checks of the row-corrected block accumulate beat by beat. After
// beat 7 the block's row and column checks are handed to the pass engine.
module tro_hd_row_stage #(
    parameter SLOT_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire restart,

    // Registered block beats
    input wire                       s_beat_valid,
    input wire [`TRO_BEAT_IDX_W-1:0] s_beat_index,
    input wire [         SLOT_W-1:0] s_beat_slot,
    input wire [    `TRO_BEAT_W-1:0] s_beat_data,

    // Row-corrected frame beat into the pass buffer
    output wire                         m_pass_valid,
    output wire [           SLOT_W-1:0] m_pass_slot,
    output wire [  `TRO_BEAT_IDX_W-1:0] m_pass_beat,
    output wire [`TRO_FRAME_BEAT_W-1:0] m_pass_data,

    // Block checks after the first row pass
    output wire                               block_done,
    output wire                               block_done_next,
    output wire [`TRO_CODE_N*`TRO_SYND_W-1:0] row_checks,
    output wire [`TRO_CODE_N*`TRO_SYND_W-1:0] column_checks,
    output wire [  $clog2(`TRO_CODE_N+1)-1:0] row_corrections
);

  localparam ROWS = `TRO_ROWS_PER_BEAT;
  localparam N = `TRO_CODE_N;
  localparam K = `TRO_CODE_K;
  localparam CHECK_W = `TRO_SYND_W;
  localparam POS_W = $clog2(N);
  localparam COUNT_W = $clog2(N + 1);
  localparam BEAT_COUNT_W = $clog2(ROWS + 1);
  localparam integer BEATS_MINUS_ONE = `TRO_BLOCK_BEATS - 1;
  localparam [`TRO_BEAT_IDX_W-1:0] LAST_BEAT = BEATS_MINUS_ONE[`TRO_BEAT_IDX_W-1:0];
  localparam HAMMING_N = N - 1;

  // Received shortened bits are replaced with zero: row 56, columns 8..56
  localparam [N-1:0] SHORTENED = ({N{1'b1}} << `TRO_LAST_ROW_FRAME_COLS) & ~({N{1'b1}} << K);

  // Check contribution of a one at row position r of a column
  function [CHECK_W-1:0] position_check;
    input integer position;
    integer step;
    reg [`TRO_CODE_PARITY:0] remainder;
    begin
      remainder = 1;
      for (step = 0; step < HAMMING_N - 1 - position; step = step + 1) begin
        remainder = remainder << 1;
        if (remainder[`TRO_CODE_PARITY]) begin
          remainder = remainder ^ `TRO_HAMMING_POLY;
        end
      end
      position_check = {
        1'b1, (position < HAMMING_N) ? remainder[`TRO_CODE_PARITY-1:0] : {`TRO_CODE_PARITY{1'b0}}
      };
    end
  endfunction

  function [N*CHECK_W-1:0] all_position_checks;
    input integer unused;
    integer position;
    begin
      all_position_checks = {N * CHECK_W{1'b0}};
      for (position = 0; position < N; position = position + 1) begin
        all_position_checks[position*CHECK_W+:CHECK_W] = position_check(position);
      end
    end
  endfunction

  localparam [N*CHECK_W-1:0] POSITION_CHECKS = all_position_checks(0);

  wire clear = !rst_n || restart;

  // Shortened forcing and row syndromes
  reg check_valid_reg;
  reg [`TRO_BEAT_IDX_W-1:0] check_beat_reg;
  reg [SLOT_W-1:0] check_slot_reg;
  reg [`TRO_BEAT_W-1:0] check_data_reg;
  reg [ROWS*CHECK_W-1:0] check_rows_reg;

  wire last_beat_in = s_beat_index == LAST_BEAT;
  wire [    `TRO_BEAT_W-1:0] forced_data = last_beat_in ?
      (s_beat_data & ~{{(`TRO_BEAT_W - N) {1'b0}}, SHORTENED}) : s_beat_data;
  wire [ROWS*CHECK_W-1:0] beat_checks;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_check
      tro_hd_word_check u_check (
          .word (forced_data[row*N+:N]),
          .check(beat_checks[row*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (clear) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= s_beat_valid;
    end
  end

  always @(posedge clk) begin
    if (s_beat_valid) begin
      check_beat_reg <= s_beat_index;
      check_slot_reg <= s_beat_slot;
      check_data_reg <= forced_data;
      check_rows_reg <= beat_checks;
    end
  end

  // Row decisions
  reg                        locate_valid_reg;
  reg  [`TRO_BEAT_IDX_W-1:0] locate_beat_reg;
  reg                        locate_first_reg;
  reg  [   ROWS*CHECK_W-1:0] locate_weights_reg;
  reg  [         SLOT_W-1:0] locate_slot_reg;
  reg  [    `TRO_BEAT_W-1:0] locate_data_reg;
  reg  [   ROWS*CHECK_W-1:0] locate_rows_reg;
  reg  [           ROWS-1:0] locate_correct_reg;
  reg  [     ROWS*POS_W-1:0] locate_position_reg;

  wire                       last_beat_checked = check_beat_reg == LAST_BEAT;
  wire [           ROWS-1:0] row_correct;
  wire [     ROWS*POS_W-1:0] row_position;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_locate
      wire [N-1:0] forbidden;

      // Only row 56, the first row of beat 7, has shortened positions
      if (row == `TRO_LAST_INFO_ROW % ROWS) begin : g_last_info_row
        assign forbidden = last_beat_checked ? SHORTENED : {N{1'b0}};
      end else begin : g_full_row
        assign forbidden = {N{1'b0}};
      end

      tro_hd_locate u_locate (
          .check    (check_rows_reg[row*CHECK_W+:CHECK_W]),
          .forbidden(forbidden),
          .correct  (row_correct[row]),
          .position (row_position[row*POS_W+:POS_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (clear) begin
      locate_valid_reg <= 1'b0;
    end else begin
      locate_valid_reg <= check_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (check_valid_reg) begin
      locate_beat_reg     <= check_beat_reg;
      locate_first_reg    <= check_beat_reg == 0;
      locate_weights_reg  <= POSITION_CHECKS[check_beat_reg*ROWS*CHECK_W+:ROWS*CHECK_W];
      locate_slot_reg     <= check_slot_reg;
      locate_data_reg     <= check_data_reg;
      locate_rows_reg     <= check_rows_reg;
      locate_correct_reg  <= row_correct;
      locate_position_reg <= row_position;
    end
  end

  // Row corrections and column check contributions
  reg     [        N*CHECK_W-1:0] row_checks_reg;
  reg     [        N*CHECK_W-1:0] column_checks_reg;
  reg     [          COUNT_W-1:0] row_corrections_reg;
  reg                             block_done_reg;

  reg     [      `TRO_BEAT_W-1:0] corrected_data;
  reg     [     ROWS*CHECK_W-1:0] corrected_checks;
  reg     [        N*CHECK_W-1:0] beat_column_checks;
  reg     [`TRO_FRAME_BEAT_W-1:0] pass_data;
  reg     [     BEAT_COUNT_W-1:0] beat_corrections;
  reg     [          CHECK_W-1:0] row_weight;
  integer                         line;
  integer                         column;

  always @* begin
    corrected_data     = locate_data_reg;
    corrected_checks   = locate_rows_reg;
    beat_column_checks = {N * CHECK_W{1'b0}};
    pass_data          = {`TRO_FRAME_BEAT_W{1'b0}};
    beat_corrections   = {BEAT_COUNT_W{1'b0}};

    for (line = 0; line < ROWS; line = line + 1) begin
      if (locate_correct_reg[line]) begin
        corrected_data[line*N+:N] = locate_data_reg[line*N+:N] ^
            ({{(N - 1) {1'b0}}, 1'b1} << locate_position_reg[line*POS_W+:POS_W]);
        corrected_checks[line*CHECK_W+:CHECK_W] = {CHECK_W{1'b0}};
        beat_corrections = beat_corrections + 1'b1;
      end
    end

    for (line = 0; line < ROWS; line = line + 1) begin
      row_weight = locate_weights_reg[line*CHECK_W+:CHECK_W];
      for (column = 0; column < N; column = column + 1) begin
        if (corrected_data[line*N+column]) begin
          beat_column_checks[column*CHECK_W+:CHECK_W] =
              beat_column_checks[column*CHECK_W+:CHECK_W] ^ row_weight;
        end
      end
      pass_data[line*K+:K] = corrected_data[line*N+:K];
    end

    // Frame beat 7 is row 56, columns 0..7
    if (locate_beat_reg == LAST_BEAT) begin
      pass_data = {
        {(`TRO_FRAME_BEAT_W - `TRO_FRAME_LAST_BEAT_W) {1'b0}},
        corrected_data[`TRO_FRAME_LAST_BEAT_W-1:0]
      };
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      block_done_reg <= 1'b0;
    end else begin
      block_done_reg <= block_done_next;
    end
  end

  always @(posedge clk) begin
    if (locate_valid_reg) begin
      row_checks_reg[locate_beat_reg*ROWS*CHECK_W+:ROWS*CHECK_W] <= corrected_checks;
      column_checks_reg <= locate_first_reg ? beat_column_checks : (column_checks_reg ^ beat_column_checks);
      row_corrections_reg <= (locate_first_reg ? {COUNT_W{1'b0}} : row_corrections_reg) +
          {{(COUNT_W - BEAT_COUNT_W) {1'b0}}, beat_corrections};
    end
  end

  assign m_pass_valid    = locate_valid_reg;
  assign m_pass_slot     = locate_slot_reg;
  assign m_pass_beat     = locate_beat_reg;
  assign m_pass_data     = pass_data;

  assign block_done      = block_done_reg;
  assign block_done_next = locate_valid_reg && (locate_beat_reg == LAST_BEAT);
  assign row_checks      = row_checks_reg;
  assign column_checks   = column_checks_reg;
  assign row_corrections = row_corrections_reg;

endmodule

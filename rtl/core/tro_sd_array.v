`include "tro_defs.vh"

// Channel values R, extrinsic values W and decisions D of one block, held in
// flops. The array rotates by four rows (or four columns) a cycle, so the
// SISO units always read group 0 and write group WRITE_GROUP, and a line
// returns to its home after 16 rotations.
module tro_sd_array #(
    parameter TAP_GROUP   = 11,
    parameter WRITE_GROUP = 0
) (
    input wire clk,

    // Block load, eight rows a beat
    input wire                       load_enable,
    input wire [`TRO_BEAT_IDX_W-1:0] load_beat,
    input wire [    `TRO_BEAT_W-1:0] load_hard,
    input wire [`TRO_BEAT_REL_W-1:0] load_rel,

    // Rotation and write-back
    input wire                                              rotate_rows,
    input wire                                              rotate_columns,
    input wire                                              write_enable,
    input wire [`TRO_SISO_UNITS*`TRO_CODE_N*`TRO_LLR_W-1:0] write_extrinsic,
    input wire [           `TRO_SISO_UNITS*`TRO_CODE_N-1:0] write_decision,

    // Line reads at group 0 and at the tap group
    input  wire                                                  read_columns,
    input  wire                                                  tap_columns,
    output wire [`TRO_SISO_UNITS*`TRO_CODE_N*`TRO_CHANNEL_W-1:0] read_channel,
    output wire [    `TRO_SISO_UNITS*`TRO_CODE_N*`TRO_LLR_W-1:0] read_extrinsic,
    output wire [`TRO_SISO_UNITS*`TRO_CODE_N*`TRO_CHANNEL_W-1:0] tap_channel,
    output wire [    `TRO_SISO_UNITS*`TRO_CODE_N*`TRO_LLR_W-1:0] tap_extrinsic,

    // Decided information bits of the eight rows of one beat
    input  wire [  `TRO_BEAT_IDX_W-1:0] unload_beat,
    output wire [`TRO_FRAME_BEAT_W-1:0] unload_frame
);

  localparam N = `TRO_CODE_N;
  localparam UNITS = `TRO_SISO_UNITS;
  localparam CH_W = `TRO_CHANNEL_W;
  localparam EX_W = `TRO_LLR_W;
  localparam REL_W = `TRO_REL_W;
  localparam K = `TRO_CODE_K;
  localparam ROWS_PER_BEAT = `TRO_ROWS_PER_BEAT;
  localparam BEATS = `TRO_BLOCK_BEATS;
  localparam CELL_W = CH_W + EX_W + 1;
  localparam ROW_W = N * CELL_W;
  localparam SHIFT_W = UNITS * CELL_W;
  localparam [REL_W-1:0] REL_CERTAIN = {REL_W{1'b1}};

  // Cell (row, column) is rows[ROW_W*row+CELL_W*column+:CELL_W], {D, W, R}.
  // Each row is a register of its own and every line read is fixed wiring.
  // Only the unload chooses among rows, one of eight for each beat row.
  wire [N*ROW_W-1:0] rows;
  wire [N*K-1:0] decided;

  genvar row;
  genvar column;
  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      localparam BELOW = (row + UNITS) % N;
      localparam ROW_IN_BEAT = row % ROWS_PER_BEAT;
      localparam integer ROW_BEAT = row / ROWS_PER_BEAT;
      localparam ROW_WRITE = (row / UNITS) == WRITE_GROUP;
      localparam ROW_UNIT = row % UNITS;

      reg  [ROW_W-1:0] row_reg;
      wire [ROW_W-1:0] row_below = rows[ROW_W*BELOW+:ROW_W];
      // Load value of the row, shortened bits forced to a certain zero
      wire [ROW_W-1:0] loaded;
      // Row rotation with the write-back of group WRITE_GROUP
      wire [ROW_W-1:0] from_below;
      // Column rotation with the write-back of columns in group WRITE_GROUP
      wire [ROW_W-1:0] from_right;
      wire [ROW_W-1:0] rotated = {row_reg[SHIFT_W-1:0], row_reg[ROW_W-1:SHIFT_W]};

      for (column = 0; column < N; column = column + 1) begin : g_column
        localparam SHORTENED = (row == `TRO_LAST_INFO_ROW) &&
            (column >= `TRO_LAST_ROW_FRAME_COLS) && (column < `TRO_CODE_K);
        localparam BEAT_BIT = N * ROW_IN_BEAT + column;
        localparam COLUMN_WRITE = (column / UNITS) == WRITE_GROUP;
        localparam COLUMN_UNIT = column % UNITS;

        wire hard_bit = SHORTENED ? 1'b0 : load_hard[BEAT_BIT];
        wire [REL_W-1:0] rel = SHORTENED ? REL_CERTAIN : load_rel[REL_W*BEAT_BIT+:REL_W];
        assign loaded[CELL_W*column+:CELL_W] = {hard_bit, {EX_W{1'b0}}, hard_bit, rel};

        if (ROW_WRITE) begin : g_row_write
          assign from_below[CELL_W*column+:CELL_W] = write_enable ? {
            write_decision[N*ROW_UNIT+column],
            write_extrinsic[EX_W*(N*ROW_UNIT+column)+:EX_W],
            row_below[CELL_W*column+:CH_W]
          } : row_below[CELL_W*column+:CELL_W];
        end else begin : g_row_shift
          assign from_below[CELL_W*column+:CELL_W] = row_below[CELL_W*column+:CELL_W];
        end

        if (COLUMN_WRITE) begin : g_column_write
          assign from_right[CELL_W*column+:CELL_W] = write_enable ? {
            write_decision[N*COLUMN_UNIT+row],
            write_extrinsic[EX_W*(N*COLUMN_UNIT+row)+:EX_W],
            rotated[CELL_W*column+:CH_W]
          } : rotated[CELL_W*column+:CELL_W];
        end else begin : g_column_shift
          assign from_right[CELL_W*column+:CELL_W] = rotated[CELL_W*column+:CELL_W];
        end

        if (column < K) begin : g_decided
          assign decided[K*row+column] = row_reg[CELL_W*column+CELL_W-1];
        end
      end

      always @(posedge clk) begin
        if (load_enable && (load_beat == ROW_BEAT[`TRO_BEAT_IDX_W-1:0])) begin
          row_reg <= loaded;
        end else if (rotate_rows) begin
          row_reg <= from_below;
        end else if (rotate_columns) begin
          row_reg <= from_right;
        end
      end

      assign rows[ROW_W*row+:ROW_W] = row_reg;
    end
  endgenerate

  // Line u of a group: row 4g + u, or column 4g + u
  genvar unit;
  genvar position;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      for (position = 0; position < N; position = position + 1) begin : g_position
        localparam SLOT = N * unit + position;
        localparam TAP_LINE = UNITS * TAP_GROUP + unit;

        localparam SOFT_W = CH_W + EX_W;

        wire [SOFT_W-1:0] read_cell = read_columns ?
            rows[ROW_W*position+CELL_W*unit+:SOFT_W] : rows[ROW_W*unit+CELL_W*position+:SOFT_W];
        wire [SOFT_W-1:0] tap_cell = tap_columns ?
            rows[ROW_W*position+CELL_W*TAP_LINE+:SOFT_W] :
            rows[ROW_W*TAP_LINE+CELL_W*position+:SOFT_W];

        assign read_channel[CH_W*SLOT+:CH_W] = read_cell[CH_W-1:0];
        assign read_extrinsic[EX_W*SLOT+:EX_W] = read_cell[CH_W+:EX_W];
        assign tap_channel[CH_W*SLOT+:CH_W] = tap_cell[CH_W-1:0];
        assign tap_extrinsic[EX_W*SLOT+:EX_W] = tap_cell[CH_W+:EX_W];
      end
    end
  endgenerate

  // Unload: the decisions of row 8b + r for each beat b, chosen by the beat
  genvar beat_row;
  genvar beat;
  generate
    for (beat_row = 0; beat_row < ROWS_PER_BEAT; beat_row = beat_row + 1) begin : g_unload
      wire [BEATS*K-1:0] beat_bits;
      for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_beat
        assign beat_bits[K*beat+:K] = decided[K*(ROWS_PER_BEAT*beat+beat_row)+:K];
      end
      assign unload_frame[K*beat_row+:K] = beat_bits[K*unload_beat+:K];
    end
  endgenerate

endmodule

`include "tro_defs.vh"

// Channel values R, extrinsic values W and decisions D of one block, held in
// flops. The array rotates by four rows (or four columns) a cycle, so the
// SISO units always read group 0 and write group WRITE_GROUP, and a line
// returns to its home after 16 rotations.
module tro_sd_array #(
    parameter TAP_GROUP   = 11,
    parameter WRITE_GROUP = 0
) (
    input  wire                                                  clk,

    // Block load, eight rows a beat
    input  wire                                                  load_enable,
    input  wire [                             `TRO_BEAT_IDX_W-1:0] load_beat,
    input  wire [                                 `TRO_BEAT_W-1:0] load_hard,
    input  wire [                             `TRO_BEAT_REL_W-1:0] load_rel,

    // Rotation and write-back
    input  wire                                                  rotate_rows,
    input  wire                                                  rotate_columns,
    input  wire                                                  write_enable,
    input  wire [    `TRO_SISO_UNITS*`TRO_CODE_N*`TRO_LLR_W-1:0] write_extrinsic,
    input  wire [               `TRO_SISO_UNITS*`TRO_CODE_N-1:0] write_decision,

    // Line reads at group 0 and at the tap group
    input  wire                                                  read_columns,
    output wire [`TRO_SISO_UNITS*`TRO_CODE_N*`TRO_CHANNEL_W-1:0] read_channel,
    output wire [    `TRO_SISO_UNITS*`TRO_CODE_N*`TRO_LLR_W-1:0] read_extrinsic,
    output wire [`TRO_SISO_UNITS*`TRO_CODE_N*`TRO_CHANNEL_W-1:0] tap_channel,
    output wire [    `TRO_SISO_UNITS*`TRO_CODE_N*`TRO_LLR_W-1:0] tap_extrinsic,

    // Decided information bits of the eight rows of one beat
    input  wire [                             `TRO_BEAT_IDX_W-1:0] unload_beat,
    output wire [                           `TRO_FRAME_BEAT_W-1:0] unload_frame
);

  localparam N = `TRO_CODE_N;
  localparam UNITS = `TRO_SISO_UNITS;
  localparam CH_W = `TRO_CHANNEL_W;
  localparam EX_W = `TRO_LLR_W;
  localparam REL_W = `TRO_REL_W;
  localparam ROWS_PER_BEAT = `TRO_ROWS_PER_BEAT;
  localparam CELL_W = CH_W + EX_W + 1;
  localparam ROW_W = N * CELL_W;
  localparam SHIFT_W = UNITS * CELL_W;
  localparam [REL_W-1:0] REL_CERTAIN = {REL_W{1'b1}};

  // Cell (row, column) is row_reg[row][CELL_W*column+:CELL_W], {D, W, R}
  reg [ROW_W-1:0] row_reg[0:N-1];

  genvar row;
  genvar column;
  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      localparam BELOW = (row + UNITS) % N;
      localparam ROW_IN_BEAT = row % ROWS_PER_BEAT;
      localparam integer ROW_BEAT = row / ROWS_PER_BEAT;
      localparam ROW_WRITE = (row / UNITS) == WRITE_GROUP;
      localparam ROW_UNIT = row % UNITS;

      // Load value of the row, shortened bits forced to a certain zero
      wire [ROW_W-1:0] loaded;
      // Row rotation with the write-back of group WRITE_GROUP
      wire [ROW_W-1:0] from_below;
      // Column rotation with the write-back of columns in group WRITE_GROUP
      wire [ROW_W-1:0] from_right;
      wire [ROW_W-1:0] rotated = {row_reg[row][SHIFT_W-1:0], row_reg[row][ROW_W-1:SHIFT_W]};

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
            row_reg[BELOW][CELL_W*column+:CH_W]
          } : row_reg[BELOW][CELL_W*column+:CELL_W];
        end else begin : g_row_shift
          assign from_below[CELL_W*column+:CELL_W] = row_reg[BELOW][CELL_W*column+:CELL_W];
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
      end

      always @(posedge clk) begin
        if (load_enable && (load_beat == ROW_BEAT[`TRO_BEAT_IDX_W-1:0])) begin
          row_reg[row] <= loaded;
        end else if (rotate_rows) begin
          row_reg[row] <= from_below;
        end else if (rotate_columns) begin
          row_reg[row] <= from_right;
        end
      end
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
            row_reg[position][CELL_W*unit+:SOFT_W] : row_reg[unit][CELL_W*position+:SOFT_W];
        wire [SOFT_W-1:0] tap_cell = read_columns ?
            row_reg[position][CELL_W*TAP_LINE+:SOFT_W] : row_reg[TAP_LINE][CELL_W*position+:SOFT_W];

        assign read_channel[CH_W*SLOT+:CH_W] = read_cell[CH_W-1:0];
        assign read_extrinsic[EX_W*SLOT+:EX_W] = read_cell[CH_W+:EX_W];
        assign tap_channel[CH_W*SLOT+:CH_W] = tap_cell[CH_W-1:0];
        assign tap_extrinsic[EX_W*SLOT+:EX_W] = tap_cell[CH_W+:EX_W];
      end
    end
  endgenerate

  // Unload
  genvar beat_row;
  generate
    for (beat_row = 0; beat_row < ROWS_PER_BEAT; beat_row = beat_row + 1) begin : g_unload
      wire [ROW_W-1:0] unload_row = row_reg[ROWS_PER_BEAT*unload_beat+beat_row];
      for (column = 0; column < `TRO_CODE_K; column = column + 1) begin : g_column
        assign unload_frame[`TRO_CODE_K*beat_row+column] = unload_row[CELL_W*column+CELL_W-1];
      end
    end
  endgenerate

endmodule

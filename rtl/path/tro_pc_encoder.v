`include "tro_defs.vh"

// Product-code encoder. A frame beat is registered, its eight rows get their
// Hamming parity, and the beat moves to the output register while its rows
// are folded into the column parity of the block, which goes out with row 56
// in beat 7. A marker beat goes out ahead of every 1,024 data beats and takes
// priority over a waiting frame beat.
module tro_pc_encoder (
    input wire clk,
    input wire rst_n,
    input wire restart,

    // Frame beats from link transmit
    input  wire                         s_frame_valid,
    output wire                         s_frame_ready,
    input  wire [  `TRO_BEAT_IDX_W-1:0] s_frame_beat,
    input  wire [`TRO_FRAME_BEAT_W-1:0] s_frame_data,

    // PHY transmit beat
    output wire                   m_tx_valid,
    input  wire                   m_tx_ready,
    output wire [`TRO_BEAT_W-1:0] m_tx_data
);

  localparam ROWS = `TRO_ROWS_PER_BEAT;
  localparam ROW_W = `TRO_ROW_W;
  localparam INFO_W = `TRO_CODE_K;
  localparam PARITY_W = `TRO_CODE_PARITY;
  localparam HAMMING_N = `TRO_CODE_N - 1;
  localparam CHECK_ROWS = `TRO_CODE_N - `TRO_CODE_K;
  localparam LAST_BEAT = `TRO_BLOCK_BEATS - 1;
  localparam LAST_INFO_SLOT = `TRO_LAST_INFO_ROW % ROWS;
  localparam COUNT_W = `TRO_AM_COUNT_W;
  localparam LAST_DATA = `TRO_AM_DATA_BEATS - 1;
  localparam [COUNT_W-1:0] LAST_DATA_COUNT = LAST_DATA[COUNT_W-1:0];
  localparam [`TRO_BEAT_W-1:0] MARKER_BEAT = {
    `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
  };

  // Remainder of x^power mod g(x)
  function [PARITY_W-1:0] remainder_of_power;
    input integer power;
    input [PARITY_W:0] generator;
    integer step;
    reg [PARITY_W:0] value;
    begin
      value = 1;
      for (step = 0; step < power; step = step + 1) begin
        value = value << 1;
        if (value[PARITY_W]) value = value ^ generator;
      end
      remainder_of_power = value[PARITY_W-1:0];
    end
  endfunction

  // Code positions 0..56 that feed check position 57 + check, for all seven
  // checks. Position p is the coefficient of x^(62-p), so it adds
  // x^(62-p) mod g(x) to the parity. The overall parity (check 6) takes the
  // information bit itself and every Hamming parity bit that it drives.
  function [INFO_W*CHECK_ROWS-1:0] check_masks;
    input [PARITY_W:0] generator;
    integer check;
    integer position;
    reg [PARITY_W-1:0] remainder;
    begin
      check_masks = {INFO_W * CHECK_ROWS{1'b0}};
      for (position = 0; position < INFO_W; position = position + 1) begin
        remainder = remainder_of_power(HAMMING_N - 1 - position, generator);
        for (check = 0; check < PARITY_W; check = check + 1) begin
          check_masks[check*INFO_W+position] = remainder[PARITY_W-1-check];
        end
        check_masks[PARITY_W*INFO_W+position] = ~^remainder;
      end
    end
  endfunction

  localparam [INFO_W*CHECK_ROWS-1:0] CHECK_MASKS = check_masks(`TRO_HAMMING_POLY);

  // Row encoder
  function [ROW_W-1:0] encode_row;
    input [INFO_W-1:0] info;
    integer check;
    reg [CHECK_ROWS-1:0] checks;
    begin
      for (check = 0; check < CHECK_ROWS; check = check + 1) begin
        checks[check] = ^(info & CHECK_MASKS[check*INFO_W+:INFO_W]);
      end
      encode_row = {checks, info};
    end
  endfunction

  wire                            run = rst_n && !restart;

  // Input stage
  reg                             frame_valid_reg;
  reg     [  `TRO_BEAT_IDX_W-1:0] frame_beat_reg;
  reg     [`TRO_FRAME_BEAT_W-1:0] frame_data_reg;

  // Output stage and marker spacing
  reg                             tx_valid_reg;
  reg     [      `TRO_BEAT_W-1:0] tx_data_reg;
  reg                             marker_due_reg;
  reg     [          COUNT_W-1:0] data_count_reg;

  // Column parity accumulators, one row per check row
  reg     [ ROW_W*CHECK_ROWS-1:0] column_acc_reg;
  reg     [ ROW_W*CHECK_ROWS-1:0] column_acc_next;

  wire                            tx_free = !tx_valid_reg || m_tx_ready;
  wire                            load_marker = tx_free && marker_due_reg;
  wire                            load_data = tx_free && !marker_due_reg && frame_valid_reg;
  wire                            frame_accept = run && (!frame_valid_reg || load_data);
  wire                            last_beat = frame_beat_reg == LAST_BEAT[`TRO_BEAT_IDX_W-1:0];

  // Row parity
  reg     [      `TRO_BEAT_W-1:0] encoded_rows;
  integer                         row;
  always @(*) begin
    for (row = 0; row < ROWS; row = row + 1) begin
      encoded_rows[row*ROW_W+:ROW_W] = encode_row(frame_data_reg[row*INFO_W+:INFO_W]);
    end

    // Shortened bits of row 56 are sent as zero
    if (last_beat) begin
      encoded_rows[LAST_INFO_SLOT*ROW_W+:ROW_W] =
          encode_row({{(INFO_W - `TRO_LAST_ROW_FRAME_COLS) {1'b0}},
                      frame_data_reg[`TRO_LAST_ROW_FRAME_COLS-1:0]});
    end
  end

  // Column parity of this beat
  reg [ROW_W*CHECK_ROWS-1:0] column_part;
  reg [INFO_W+ROWS-1:0] block_rows;
  integer check_row;
  integer slot;
  always @(*) begin
    for (check_row = 0; check_row < CHECK_ROWS; check_row = check_row + 1) begin
      block_rows = {{ROWS{1'b0}}, CHECK_MASKS[check_row*INFO_W+:INFO_W]};
      column_part[check_row*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      for (slot = 0; slot < ROWS; slot = slot + 1) begin
        if (block_rows[frame_beat_reg*ROWS+slot]) begin
          column_part[check_row*ROW_W+:ROW_W] = column_part[check_row*ROW_W+:ROW_W] ^
              encoded_rows[slot*ROW_W+:ROW_W];
        end
      end
    end
    column_acc_next = column_acc_reg ^ column_part;
  end

  // Beat 7 carries row 56 and the check rows
  wire [`TRO_BEAT_W-1:0] data_beat = last_beat ?
      {column_acc_next, encoded_rows[LAST_INFO_SLOT*ROW_W+:ROW_W]} : encoded_rows;

  // Control
  always @(posedge clk) begin
    if (!run) begin
      frame_valid_reg <= 1'b0;
      tx_valid_reg    <= 1'b0;
      marker_due_reg  <= 1'b1;
      data_count_reg  <= {COUNT_W{1'b0}};
      column_acc_reg  <= {ROW_W * CHECK_ROWS{1'b0}};
    end else begin
      if (frame_accept) begin
        frame_valid_reg <= s_frame_valid;
      end

      if (tx_free) begin
        tx_valid_reg <= load_marker || load_data;
      end

      if (load_marker) begin
        marker_due_reg <= 1'b0;
      end else if (load_data) begin
        marker_due_reg <= data_count_reg == LAST_DATA_COUNT;
      end

      if (load_data) begin
        data_count_reg <= (data_count_reg == LAST_DATA_COUNT) ? {COUNT_W{1'b0}} :
            data_count_reg + 1'b1;
        column_acc_reg <= last_beat ? {ROW_W * CHECK_ROWS{1'b0}} : column_acc_next;
      end
    end
  end

  // Data path
  always @(posedge clk) begin
    if (frame_accept && s_frame_valid) begin
      frame_beat_reg <= s_frame_beat;
      frame_data_reg <= s_frame_data;
    end

    if (load_marker) begin
      tx_data_reg <= MARKER_BEAT;
    end else if (load_data) begin
      tx_data_reg <= data_beat;
    end
  end

  assign s_frame_ready = frame_accept;
  assign m_tx_valid = run && tx_valid_reg;
  assign m_tx_data = tx_data_reg;

endmodule

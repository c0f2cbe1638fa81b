`include "tro_defs.vh"

// One payload buffer of link transmit: six payload words as they arrive and
// the CRC-32 of the payload alone, folded one word a cycle from a zero state.
// The word a read writes next comes in decoded from register copies, one per
// group of bits, so the late word valids only gate each group's enables.
module tro_ltx_buffer #(
    parameter GROUPS = 8
) (
    input wire clk,
    input wire rst_n,

    // A flit is taken into the buffer
    input wire clear,

    // Store words: the read writes this buffer, and the word it writes next,
    // for each group of bits
    input wire                               s_store_valid,
    input wire [                 GROUPS-1:0] s_store_target,
    input wire [`TRO_STORE_BEATS*GROUPS-1:0] s_store_select,
    input wire [            `TRO_BEAT_W-1:0] s_store_data,
    input wire [                       31:0] s_store_term,

    // Replay data bus words
    input wire                               s_replay_valid,
    input wire                               s_replay_target,
    input wire [`TRO_STORE_BEATS*GROUPS-1:0] s_replay_select,
    input wire [            `TRO_BEAT_W-1:0] s_replay_data,
    input wire [                       31:0] s_replay_term,

    output wire [ `TRO_PAYLOAD_W-1:0] payload,
    output wire [`TRO_BEAT_IDX_W-1:0] words_in,
    output wire [               31:0] payload_crc
);

  localparam WORDS = `TRO_STORE_BEATS;
  localparam WORD_W = `TRO_BEAT_W;
  localparam GROUP_W = WORD_W / GROUPS;

  reg  [`TRO_BEAT_IDX_W-1:0] words_in_reg;
  reg  [               31:0] crc_reg;
  wire [               31:0] crc_advanced;

  // A store word wins over a replay word in the same cycle
  wire                       store_word = s_store_valid && s_store_target[0];
  wire                       replay_word = s_replay_valid && s_replay_target;
  wire                       word_valid = store_word || replay_word;

  tro_crc32_state #(
      .DATA_W(WORD_W)
  ) u_advance (
      .crc_in  (crc_reg),
      .crc_term(crc_advanced)
  );

  // Fill count
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      words_in_reg <= {`TRO_BEAT_IDX_W{1'b0}};
    end else if (word_valid) begin
      words_in_reg <= words_in_reg + 1'b1;
    end
  end

  // Payload CRC from a zero state
  always @(posedge clk) begin
    if (clear) begin
      crc_reg <= 32'd0;
    end else if (word_valid) begin
      crc_reg <= crc_advanced ^ (store_word ? s_store_term : s_replay_term);
    end
  end

  // Payload words, one enable per group of bits
  genvar group;
  genvar word;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam LSB = group * GROUP_W;

      wire store_here = s_store_valid && s_store_target[group];

      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        localparam SELECT = word * GROUPS + group;

        wire store_write = s_store_valid && s_store_select[SELECT];
        wire replay_write = s_replay_valid && s_replay_select[SELECT] && !store_here;
        reg [GROUP_W-1:0] data_reg;

        always @(posedge clk) begin
          if (store_write) begin
            data_reg <= s_store_data[LSB+:GROUP_W];
          end else if (replay_write) begin
            data_reg <= s_replay_data[LSB+:GROUP_W];
          end
        end

        assign payload[word*WORD_W+LSB+:GROUP_W] = data_reg;
      end
    end
  endgenerate

  assign words_in = words_in_reg;
  assign payload_crc = crc_reg;

endmodule

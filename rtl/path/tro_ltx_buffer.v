`include "tro_defs.vh"

// One payload buffer of link transmit: six payload words as they arrive and
// the CRC-32 of the payload alone, folded one word a cycle from a zero state.
module tro_ltx_buffer (
    input wire clk,
    input wire rst_n,

    // A flit is taken into the buffer
    input wire clear,

    // Payload word k, with its CRC data term
    input wire                       s_word_valid,
    input wire [`TRO_BEAT_IDX_W-1:0] s_word_index,
    input wire [    `TRO_BEAT_W-1:0] s_word_data,
    input wire [               31:0] s_word_term,

    output wire [ `TRO_PAYLOAD_W-1:0] payload,
    output wire [`TRO_BEAT_IDX_W-1:0] words_in,
    output wire [               31:0] payload_crc
);

  localparam WORDS = `TRO_STORE_BEATS;
  localparam WORD_W = `TRO_BEAT_W;

  reg  [`TRO_BEAT_IDX_W-1:0] words_in_reg;
  reg  [               31:0] crc_reg;
  reg  [   WORD_W*WORDS-1:0] payload_reg;
  wire [               31:0] crc_advanced;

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
    end else if (s_word_valid) begin
      words_in_reg <= words_in_reg + 1'b1;
    end
  end

  // Payload CRC from a zero state
  always @(posedge clk) begin
    if (clear) begin
      crc_reg <= 32'd0;
    end else if (s_word_valid) begin
      crc_reg <= crc_advanced ^ s_word_term;
    end
  end

  // Payload words
  integer word;
  always @(posedge clk) begin
    for (word = 0; word < WORDS; word = word + 1) begin
      if (s_word_valid && (s_word_index == word[`TRO_BEAT_IDX_W-1:0])) begin
        payload_reg[word*WORD_W+:WORD_W] <= s_word_data;
      end
    end
  end

  assign payload = payload_reg;
  assign words_in = words_in_reg;
  assign payload_crc = crc_reg;

endmodule

`include "tro_defs.vh"

// CRC-32 and header check of one frame arriving as eight frame beats.
// Beat 0 opens a frame and beat 7 closes it. The data term of each beat is
// registered first and then folded into the running CRC, and the result
// appears on m_done two cycles after beat 7. We check the zlib residue over
// all 400 bytes, which equals comparing the trailer CRC with bytes 0 to 395.
module tro_flit_check (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Frame beats
    input wire                         s_valid,
    input wire [  `TRO_BEAT_IDX_W-1:0] s_beat,
    input wire [`TRO_FRAME_BEAT_W-1:0] s_data,

    // Verdict
    output wire                         m_done,
    output wire                         m_crc_ok,
    output wire                         m_kind_ok,
    output wire [       `TRO_HDR_W-1:0] m_header,
    output wire [`TRO_LINK_STATE_W-1:0] m_link_state
);

  localparam [31:0] CRC_INIT = `TRO_CRC_INIT;
  localparam [31:0] CRC_RESIDUE_RAW = ~`TRO_CRC_RESIDUE;
  localparam [`TRO_BEAT_IDX_W-1:0] FIRST_BEAT = 0;
  localparam integer LAST_BEAT_INDEX = `TRO_FRAME_BEATS - 1;
  localparam integer LINK_STATE_INDEX = `TRO_LINK_STATE_LSB / `TRO_FRAME_BEAT_W;
  localparam [`TRO_BEAT_IDX_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[`TRO_BEAT_IDX_W-1:0];
  localparam [`TRO_BEAT_IDX_W-1:0] LINK_STATE_BEAT = LINK_STATE_INDEX[`TRO_BEAT_IDX_W-1:0];
  localparam LINK_STATE_OFFSET = `TRO_LINK_STATE_LSB % `TRO_FRAME_BEAT_W;

  // Frame tracking
  reg                        in_frame_reg;
  reg  [`TRO_BEAT_IDX_W-1:0] next_beat_reg;
  reg                        order_error_reg;

  wire                       take = s_valid && !clear;
  wire                       beat_first = take && (s_beat == FIRST_BEAT);
  wire                       beat_more = take && in_frame_reg && (s_beat != FIRST_BEAT);
  wire                       beat_accept = beat_first || beat_more;
  wire                       beat_last = beat_accept && (s_beat == LAST_BEAT);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg <= 1'b0;
      next_beat_reg <= FIRST_BEAT;
      order_error_reg <= 1'b0;
    end else if (clear) begin
      in_frame_reg <= 1'b0;
      order_error_reg <= 1'b0;
    end else if (beat_accept) begin
      in_frame_reg <= !beat_last;
      next_beat_reg <= s_beat + 1'b1;
      order_error_reg <= beat_more && (order_error_reg || (s_beat != next_beat_reg));
    end
  end

  // Data terms of a full beat, in four parts that are added in stage 2, and
  // of the last beat. One XOR tree over the whole beat is too deep for the
  // time left after the frame data port.
  localparam PARTS = 4;
  localparam PART_W = (`TRO_FRAME_BEAT_W + PARTS - 1) / PARTS;

  wire [PARTS*32-1:0] part_data_term;
  wire [        31:0] last_data_term;

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      localparam LSB = part * PART_W;
      localparam WIDTH = (LSB + PART_W > `TRO_FRAME_BEAT_W) ? `TRO_FRAME_BEAT_W - LSB : PART_W;

      tro_crc32_data #(
          .DATA_W(`TRO_FRAME_BEAT_W)
      ) u_part_data (
          .data    (s_data & ({{(`TRO_FRAME_BEAT_W - WIDTH) {1'b0}}, {WIDTH{1'b1}}} << LSB)),
          .crc_term(part_data_term[part*32+:32])
      );
    end
  endgenerate

  tro_crc32_data #(
      .DATA_W(`TRO_FRAME_LAST_BEAT_W)
  ) u_last_data (
      .data    (s_data[`TRO_FRAME_LAST_BEAT_W-1:0]),
      .crc_term(last_data_term)
  );

  // Stage 1 registers
  reg                         term_valid_reg;
  reg                         term_first_reg;
  reg                         term_last_reg;
  reg [         PARTS*32-1:0] part_term_reg;
  reg [                 31:0] last_term_reg;
  reg [       `TRO_HDR_W-1:0] header_reg;
  reg [`TRO_LINK_STATE_W-1:0] link_state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      term_valid_reg <= 1'b0;
    end else begin
      term_valid_reg <= beat_accept;
    end
  end

  // The data terms are kept on every cycle and chosen in stage 2, so that
  // neither a select nor an enable follows the XOR trees on the frame data
  always @(posedge clk) begin
    part_term_reg <= part_data_term;
    last_term_reg <= last_data_term;
    if (beat_accept) begin
      term_first_reg <= beat_first;
      term_last_reg  <= beat_last;
    end
    if (beat_first) begin
      header_reg <= s_data[`TRO_HDR_W-1:0];
    end
    if (beat_accept && (s_beat == LINK_STATE_BEAT)) begin
      link_state_reg <= s_data[LINK_STATE_OFFSET+:`TRO_LINK_STATE_W];
    end
  end

  // Stage 2: running CRC
  reg  [31:0] crc_reg;
  wire [31:0] state_in = term_first_reg ? CRC_INIT : crc_reg;
  wire [31:0] full_state_term;
  wire [31:0] last_state_term;

  tro_crc32_state #(
      .DATA_W(`TRO_FRAME_BEAT_W)
  ) u_full_state (
      .crc_in  (state_in),
      .crc_term(full_state_term)
  );

  tro_crc32_state #(
      .DATA_W(`TRO_FRAME_LAST_BEAT_W)
  ) u_last_state (
      .crc_in  (state_in),
      .crc_term(last_state_term)
  );

  reg     [31:0] full_term;
  integer        part_index;

  always @(*) begin
    full_term = 32'd0;
    for (part_index = 0; part_index < PARTS; part_index = part_index + 1) begin
      full_term = full_term ^ part_term_reg[part_index*32+:32];
    end
  end

  wire [31:0] crc_next = term_last_reg ? (last_state_term ^ last_term_reg)
      : (full_state_term ^ full_term);

  always @(posedge clk) begin
    if (term_valid_reg) begin
      crc_reg <= crc_next;
    end
  end

  // Verdict registers
  wire [`TRO_KIND_W-1:0] kind = header_reg[`TRO_HDR_KIND];
  wire kind_known = (kind == `TRO_KIND_DATA) || (kind == `TRO_KIND_CONTROL);
  wire reserved_clear = (header_reg[`TRO_HDR_RESERVED] == 0);
  wire frame_end = term_valid_reg && term_last_reg;

  reg done_reg;
  reg crc_ok_reg;
  reg kind_ok_reg;
  reg [`TRO_HDR_W-1:0] out_header_reg;
  reg [`TRO_LINK_STATE_W-1:0] out_link_state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= frame_end;
    end
  end

  // Header, link state and order flag are read at the edge that closes the
  // frame. A new frame's beat 0 overwrites them at that same edge at the
  // earliest, so they still belong to the closing frame.
  always @(posedge clk) begin
    if (frame_end) begin
      crc_ok_reg <= (crc_next == CRC_RESIDUE_RAW) && !order_error_reg;
      kind_ok_reg <= kind_known && reserved_clear;
      out_header_reg <= header_reg;
      out_link_state_reg <= link_state_reg;
    end
  end

  assign m_done = done_reg;
  assign m_crc_ok = crc_ok_reg;
  assign m_kind_ok = kind_ok_reg;
  assign m_header = out_header_reg;
  assign m_link_state = out_link_state_reg;

endmodule

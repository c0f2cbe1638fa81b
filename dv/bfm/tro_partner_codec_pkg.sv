// Frame, CRC, product code and test payloads for the link-partner model

`include "tro_defs.vh"

// The heavy functions carry no_inline_task so that Verilator compiles each
// once instead of at every call, which kept its build from running away.
package tro_partner_codec_pkg;

  localparam int BLOCK_W = `TRO_CODE_N * `TRO_CODE_N;
  localparam int ROWS = `TRO_CODE_N;
  localparam int INFO_COLS = `TRO_CODE_K;
  localparam int PARITY_BITS = `TRO_CODE_PARITY;
  localparam int OVERALL = `TRO_CODE_N - 1;
  localparam int LAST_INFO_ROW = `TRO_LAST_INFO_ROW;
  localparam int SHORT_FIRST = `TRO_LAST_ROW_FRAME_COLS;
  localparam int SHORT_LAST = `TRO_CODE_K - 1;
  localparam logic [PARITY_BITS:0] HAMMING_POLY = `TRO_HAMMING_POLY;
  localparam logic [31:0] CRC_REFLECTED_POLY = 32'hedb88320;

  typedef logic [`TRO_FRAME_BITS-1:0] frame_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [`TRO_PAYLOAD_W-1:0] payload_t;
  typedef logic [`TRO_CODE_N-1:0] row_t;

  typedef struct {
    logic [`TRO_KIND_W-1:0]      kind;
    logic                        epoch;
    logic [`TRO_PSN_W-1:0]       psn;
    logic [`TRO_BSN_W-1:0]       bsn;
    logic                        vc;
    logic [`TRO_NODE_W-1:0]      dest;
    logic [`TRO_POSITION_W-1:0]  ack_path;
    logic                        ack_epoch;
    logic [`TRO_PSN_W-1:0]       ack_base;
    logic                        ack_nak;
    logic [`TRO_ACK_CHUNK_W-1:0] ack_chunk;
    logic [`TRO_ACK_MAP_W-1:0]   ack_map;
    logic                        credit_vc;
    logic [`TRO_CREDIT_W-1:0]    credit_count;
    logic [`TRO_POSITIONS-1:0]   rx_health;
  } header_t;

  // x^e mod g(x) for e = 0..62; codeword position j carries x^(62-j)
  function automatic logic [OVERALL*PARITY_BITS-1:0] make_powers();
    logic [OVERALL*PARITY_BITS-1:0] powers;
    logic [PARITY_BITS:0] power_value;
    power_value = 1;
    for (int e = 0; e < OVERALL; e++) begin
      powers[e*PARITY_BITS+:PARITY_BITS] = power_value[PARITY_BITS-1:0];
      power_value = power_value << 1;
      if (power_value[PARITY_BITS]) power_value = power_value ^ HAMMING_POLY;
    end
    return powers;
  endfunction

  localparam logic [OVERALL*PARITY_BITS-1:0] POWERS = make_powers();

  // Syndrome bit k of a word is the parity of the word under mask k
  function automatic logic [PARITY_BITS*`TRO_CODE_N-1:0] make_masks();
    logic [PARITY_BITS*`TRO_CODE_N-1:0] masks;
    masks = '0;
    for (int j = 0; j < OVERALL; j++)
    for (int k = 0; k < PARITY_BITS; k++)
    masks[k*`TRO_CODE_N+j] = POWERS[(OVERALL-1-j)*PARITY_BITS+k];
    return masks;
  endfunction

  // Position pointed at by each nonzero remainder
  function automatic logic [(1<<PARITY_BITS)*PARITY_BITS-1:0] make_positions();
    logic [(1<<PARITY_BITS)*PARITY_BITS-1:0] positions;
    positions = '0;
    for (int j = 0; j < OVERALL; j++)
    positions[int'(POWERS[(OVERALL-1-j)*PARITY_BITS+:PARITY_BITS])*PARITY_BITS+:PARITY_BITS] =
        PARITY_BITS'(j);
    return positions;
  endfunction

  localparam logic [PARITY_BITS*`TRO_CODE_N-1:0] SYNDROME_MASKS = make_masks();
  localparam logic [(1<<PARITY_BITS)*PARITY_BITS-1:0] REMAINDER_POSITIONS = make_positions();

  function automatic row_t syndrome_mask(input int k);
    return SYNDROME_MASKS[k*`TRO_CODE_N+:`TRO_CODE_N];
  endfunction

  function automatic int position_of_remainder(input logic [PARITY_BITS-1:0] remainder);
    return int'(REMAINDER_POSITIONS[int'(remainder)*PARITY_BITS+:PARITY_BITS]);
  endfunction

  // CRC-32 as zlib computes it, over frame bytes 0 to count-1
  function automatic logic [31:0] crc32_bytes(input frame_t frame, input int count);
    /* verilator no_inline_task */
    logic [31:0] crc;
    crc = `TRO_CRC_INIT;
    for (int j = 0; j < count; j++) begin
      crc = crc ^ {24'b0, frame[8*j+:8]};
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ CRC_REFLECTED_POLY : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic frame_t seal_frame(input frame_t frame);
    /* verilator no_inline_task */
    frame_t sealed;
    sealed = frame;
    sealed[`TRO_CRC_LSB+:`TRO_CRC_W] = crc32_bytes(frame, `TRO_CRC_COVER_BYTES);
    return sealed;
  endfunction

  function automatic bit crc_ok(input frame_t frame);
    /* verilator no_inline_task */
    return crc32_bytes(frame, `TRO_CRC_COVER_BYTES) == frame[`TRO_CRC_LSB+:`TRO_CRC_W];
  endfunction

  // Remainder in bits 5:0, overall parity in bit 6
  function automatic logic [`TRO_SYND_W-1:0] syndrome(input row_t word);
    /* verilator no_inline_task */
    logic [`TRO_SYND_W-1:0] value;
    for (int k = 0; k < PARITY_BITS; k++) value[k] = ^(word & syndrome_mask(k));
    value[PARITY_BITS] = ^word;
    return value;
  endfunction

  function automatic bit shortened(input int row, input int column);
    /* verilator no_inline_task */
    return row == LAST_INFO_ROW && column >= SHORT_FIRST && column <= SHORT_LAST;
  endfunction

  function automatic block_t encode(input frame_t frame);
    /* verilator no_inline_task */
    row_t row[ROWS];
    row_t accumulator;
    row_t mask;
    logic [`TRO_SYND_W-1:0] value;
    block_t block;

    // Information rows with their Hamming parity
    for (int r = 0; r <= LAST_INFO_ROW; r++) begin
      row[r] = '0;
      if (r < LAST_INFO_ROW) row[r][INFO_COLS-1:0] = frame[INFO_COLS*r+:INFO_COLS];
      else row[r][SHORT_FIRST-1:0] = frame[INFO_COLS*r+:SHORT_FIRST];
      value = syndrome(row[r]);
      for (int k = 0; k < PARITY_BITS; k++) row[r][OVERALL-1-k] = value[k];
      row[r][OVERALL] = ^row[r][OVERALL-1:0];
    end

    // Column parity rows, down all 64 columns at once
    for (int k = 0; k < PARITY_BITS; k++) begin
      accumulator = '0;
      mask = syndrome_mask(k);
      for (int r = 0; r <= LAST_INFO_ROW; r++) if (mask[r]) accumulator ^= row[r];
      row[OVERALL-1-k] = accumulator;
    end
    accumulator = '0;
    for (int r = 0; r < OVERALL; r++) accumulator ^= row[r];
    row[OVERALL] = accumulator;

    for (int r = 0; r < ROWS; r++) block[`TRO_ROW_W*r+:`TRO_ROW_W] = row[r];
    return block;
  endfunction

  // Two row-then-column SEC-DED passes on hard bits
  function automatic bit hard_decode(input block_t block, output frame_t frame,
                                     output int corrected);
    /* verilator no_inline_task */
    row_t row[ROWS];
    row_t column_syndrome[`TRO_SYND_W];
    row_t mask;
    logic [`TRO_SYND_W-1:0] value;
    logic [PARITY_BITS-1:0] remainder;
    int position;
    bit clean;

    corrected = 0;
    for (int r = 0; r < ROWS; r++) row[r] = block[`TRO_ROW_W*r+:`TRO_ROW_W];
    row[LAST_INFO_ROW][SHORT_LAST:SHORT_FIRST] = '0;

    for (int pass = 0; pass < 2; pass++) begin
      // Row sweep
      for (int r = 0; r < ROWS; r++) begin
        value = syndrome(row[r]);
        if (value[PARITY_BITS]) begin
          remainder = value[PARITY_BITS-1:0];
          position  = remainder == 0 ? OVERALL : position_of_remainder(remainder);
          if (!shortened(r, position)) begin
            row[r][position] = ~row[r][position];
            corrected++;
          end
        end
      end

      // Column sweep
      for (int k = 0; k < PARITY_BITS; k++) begin
        column_syndrome[k] = '0;
        mask = syndrome_mask(k);
        for (int r = 0; r < OVERALL; r++) if (mask[r]) column_syndrome[k] ^= row[r];
      end
      column_syndrome[PARITY_BITS] = '0;
      for (int r = 0; r < ROWS; r++) column_syndrome[PARITY_BITS] ^= row[r];
      for (int c = 0; c < `TRO_CODE_N; c++) begin
        if (column_syndrome[PARITY_BITS][c]) begin
          for (int k = 0; k < PARITY_BITS; k++) remainder[k] = column_syndrome[k][c];
          position = remainder == 0 ? OVERALL : position_of_remainder(remainder);
          if (!shortened(position, c)) begin
            row[position][c] = ~row[position][c];
            corrected++;
          end
        end
      end
    end

    // Residual check on every row and column
    clean = 1'b1;
    for (int r = 0; r < ROWS; r++) if (syndrome(row[r]) != 0) clean = 1'b0;
    for (int k = 0; k < PARITY_BITS; k++) begin
      column_syndrome[k] = '0;
      mask = syndrome_mask(k);
      for (int r = 0; r < OVERALL; r++) if (mask[r]) column_syndrome[k] ^= row[r];
    end
    column_syndrome[PARITY_BITS] = '0;
    for (int r = 0; r < ROWS; r++) column_syndrome[PARITY_BITS] ^= row[r];
    for (int k = 0; k <= PARITY_BITS; k++) if (column_syndrome[k] != 0) clean = 1'b0;

    for (int r = 0; r < LAST_INFO_ROW; r++) frame[INFO_COLS*r+:INFO_COLS] = row[r][INFO_COLS-1:0];
    frame[INFO_COLS*LAST_INFO_ROW+:SHORT_FIRST] = row[LAST_INFO_ROW][SHORT_FIRST-1:0];
    if (corrected > 255) corrected = 255;
    return clean;
  endfunction

  // Header fields
  function automatic logic [`TRO_HDR_W-1:0] pack_header(input header_t h);
    logic [`TRO_HDR_W-1:0] word;
    word = '0;
    word[`TRO_HDR_KIND] = h.kind;
    word[`TRO_HDR_EPOCH] = h.epoch;
    word[`TRO_HDR_PSN] = h.psn;
    word[`TRO_HDR_BSN] = h.bsn;
    word[`TRO_HDR_VC] = h.vc;
    word[`TRO_HDR_DEST] = h.dest;
    word[`TRO_HDR_ACK_PATH] = h.ack_path;
    word[`TRO_HDR_ACK_EPOCH] = h.ack_epoch;
    word[`TRO_HDR_ACK_BASE] = h.ack_base;
    word[`TRO_HDR_ACK_NAK] = h.ack_nak;
    word[`TRO_HDR_ACK_CHUNK] = h.ack_chunk;
    word[`TRO_HDR_ACK_MAP] = h.ack_map;
    word[`TRO_HDR_CREDIT_VC] = h.credit_vc;
    word[`TRO_HDR_CREDIT_COUNT] = h.credit_count;
    word[`TRO_HDR_RX_HEALTH] = h.rx_health;
    return word;
  endfunction

  function automatic header_t unpack_header(input logic [`TRO_HDR_W-1:0] word);
    header_t h;
    h.kind = word[`TRO_HDR_KIND];
    h.epoch = word[`TRO_HDR_EPOCH];
    h.psn = word[`TRO_HDR_PSN];
    h.bsn = word[`TRO_HDR_BSN];
    h.vc = word[`TRO_HDR_VC];
    h.dest = word[`TRO_HDR_DEST];
    h.ack_path = word[`TRO_HDR_ACK_PATH];
    h.ack_epoch = word[`TRO_HDR_ACK_EPOCH];
    h.ack_base = word[`TRO_HDR_ACK_BASE];
    h.ack_nak = word[`TRO_HDR_ACK_NAK];
    h.ack_chunk = word[`TRO_HDR_ACK_CHUNK];
    h.ack_map = word[`TRO_HDR_ACK_MAP];
    h.credit_vc = word[`TRO_HDR_CREDIT_VC];
    h.credit_count = word[`TRO_HDR_CREDIT_COUNT];
    h.rx_health = word[`TRO_HDR_RX_HEALTH];
    return h;
  endfunction

  // Sequence comparisons: a newer than b
  function automatic bit psn_newer(input logic [`TRO_PSN_W-1:0] a, input logic [`TRO_PSN_W-1:0] b);
    logic [`TRO_PSN_W-1:0] distance;
    distance = a - b;
    return distance != 0 && distance < (1 << (`TRO_PSN_W - 1));
  endfunction

  function automatic bit bsn_newer(input logic [`TRO_BSN_W-1:0] a, input logic [`TRO_BSN_W-1:0] b);
    logic [`TRO_BSN_W-1:0] distance;
    distance = a - b;
    return distance != 0 && distance < (1 << (`TRO_BSN_W - 1));
  endfunction

  function automatic bit counter_newer(input logic [`TRO_LS_COUNTER_W-1:0] a,
                                       input logic [`TRO_LS_COUNTER_W-1:0] b);
    logic [`TRO_LS_COUNTER_W-1:0] distance;
    distance = a - b;
    return distance != 0 && distance < (1 << (`TRO_LS_COUNTER_W - 1));
  endfunction

  // Test payloads: a tag in the low 128 bits and a fill drawn from it
  localparam logic [7:0] TAG_MAGIC = 8'hc5;
  localparam int TAG_W = 128;

  typedef struct {
    int source;
    bit vc;
    int dest;
    int serial;
    int transaction;
    int index;
    int count;
  } tag_t;

  function automatic payload_t make_payload(input tag_t tag);
    /* verilator no_inline_task */
    payload_t payload;
    logic [31:0] state;
    payload = '0;
    payload[7:0] = TAG_MAGIC;
    payload[15:8] = 8'(tag.source);
    payload[16] = tag.vc;
    payload[23:20] = 4'(tag.dest);
    payload[27:24] = 4'(tag.index);
    payload[31:28] = 4'(tag.count);
    payload[63:32] = 32'(tag.transaction);
    payload[95:64] = 32'(tag.serial);
    state = 32'h9e3779b9 ^ payload[31:0] ^ {payload[63:32]} ^ (payload[95:64] * 32'h85ebca6b);
    if (state == 0) state = 1;
    for (int i = TAG_W; i < `TRO_PAYLOAD_W; i += 32) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      payload[i+:32] = state;
    end
    return payload;
  endfunction

  function automatic bit read_tag(input payload_t payload, output tag_t tag);
    /* verilator no_inline_task */
    tag.source = int'(payload[15:8]);
    tag.vc = payload[16];
    tag.dest = int'(payload[23:20]);
    tag.index = int'(payload[27:24]);
    tag.count = int'(payload[31:28]);
    tag.transaction = int'(payload[63:32]);
    tag.serial = int'(payload[95:64]);
    return payload[7:0] == TAG_MAGIC && make_payload(tag) == payload;
  endfunction

endpackage

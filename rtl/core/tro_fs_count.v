`include "tro_defs.vh"

// Population count of a wide vector in two register stages: sixteen-bit
// chunks first, then the sum of the chunk counts.
module tro_fs_count #(
    parameter WIDTH   = `TRO_STORE_SLOTS,
    parameter COUNT_W = `TRO_SLOT_ID_W + 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [  WIDTH-1:0] bits,
    output wire [COUNT_W-1:0] count
);

  localparam CHUNK = 16;
  localparam CHUNKS = (WIDTH + CHUNK - 1) / CHUNK;
  localparam CHUNK_COUNT_W = 5;

  wire [CHUNKS*CHUNK-1:0] padded;

  generate
    if (CHUNKS * CHUNK > WIDTH) begin : g_pad
      assign padded = {{(CHUNKS * CHUNK - WIDTH) {1'b0}}, bits};
    end else begin : g_exact
      assign padded = bits;
    end
  endgenerate

  reg [CHUNKS*CHUNK_COUNT_W-1:0] chunk_count_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [CHUNKS*CHUNK_COUNT_W-1:0] chunk_count;
  reg [COUNT_W-1:0] total;

  integer chunk_index;
  integer bit_index;

  // Chunk counts
  always @(*) begin
    chunk_count = {(CHUNKS * CHUNK_COUNT_W) {1'b0}};
    for (chunk_index = 0; chunk_index < CHUNKS; chunk_index = chunk_index + 1) begin
      for (bit_index = 0; bit_index < CHUNK; bit_index = bit_index + 1) begin
        chunk_count[chunk_index*CHUNK_COUNT_W+:CHUNK_COUNT_W] =
            chunk_count[chunk_index*CHUNK_COUNT_W+:CHUNK_COUNT_W] +
            padded[chunk_index*CHUNK+bit_index];
      end
    end
  end

  // Sum of the chunks
  always @(*) begin
    total = {COUNT_W{1'b0}};
    for (chunk_index = 0; chunk_index < CHUNKS; chunk_index = chunk_index + 1) begin
      total = total + {{(COUNT_W - CHUNK_COUNT_W) {1'b0}},
                       chunk_count_reg[chunk_index*CHUNK_COUNT_W+:CHUNK_COUNT_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_count_reg <= {(CHUNKS * CHUNK_COUNT_W) {1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      chunk_count_reg <= chunk_count;
      count_reg <= total;
    end
  end

  assign count = count_reg;

endmodule

// Lowest set bit of a wide vector, one-hot and as an index. We search in two
// levels, the first bit of every block of 16 and then the first block that
// has one, because a plain search over hundreds of bits is one long carry
// chain.
module tro_first_set #(
    parameter WIDTH   = 256,
    parameter INDEX_W = 8
) (
    input  wire [  WIDTH-1:0] bits,
    output wire               any,
    output wire [  WIDTH-1:0] first,
    output wire [INDEX_W-1:0] index
);

  localparam BLOCK_BITS = (WIDTH < 16) ? WIDTH : 16;
  localparam BLOCKS = WIDTH / BLOCK_BITS;

  wire [        BLOCKS-1:0] block_any;
  wire [        BLOCKS-1:0] block_first;
  wire [BLOCKS*INDEX_W-1:0] block_candidate;
  reg  [       INDEX_W-1:0] first_index;

  // First bit of each block
  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      localparam integer BLOCK_BASE = block * BLOCK_BITS;
      wire    [BLOCK_BITS-1:0] block_bits = bits[block*BLOCK_BITS+:BLOCK_BITS];
      wire    [BLOCK_BITS-1:0] block_hot = block_bits & (~block_bits + 1'b1);
      reg     [   INDEX_W-1:0] hot_index;
      integer                  bit_index;

      always @(*) begin
        hot_index = BLOCK_BASE[INDEX_W-1:0];
        for (bit_index = 0; bit_index < BLOCK_BITS; bit_index = bit_index + 1) begin
          if (block_hot[bit_index]) begin
            hot_index = hot_index | bit_index[INDEX_W-1:0];
          end
        end
      end

      assign block_any[block] = |block_bits;
      assign block_candidate[block*INDEX_W+:INDEX_W] = hot_index;
      assign first[block*BLOCK_BITS+:BLOCK_BITS] = block_hot & {BLOCK_BITS{block_first[block]}};
    end
  endgenerate

  // First block with a bit set
  assign block_first = block_any & (~block_any + 1'b1);

  integer block_index;

  always @(*) begin
    first_index = {INDEX_W{1'b0}};
    for (block_index = 0; block_index < BLOCKS; block_index = block_index + 1) begin
      first_index = first_index |
          (block_candidate[block_index*INDEX_W+:INDEX_W] & {INDEX_W{block_first[block_index]}});
    end
  end

  assign any   = |block_any;
  assign index = first_index;

endmodule

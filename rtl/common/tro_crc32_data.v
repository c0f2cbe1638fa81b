// CRC-32 data term: the zlib register update over DATA_W bits from a zero state.
// Data bit 0 goes in first. Each output bit is an XOR of the data bits
// selected by a mask that a constant function builds at elaboration.
module tro_crc32_data #(
    parameter DATA_W = 8
) (
    input  wire [DATA_W-1:0] data,
    output wire [      31:0] crc_term
);

  localparam [31:0] POLY = 32'hedb88320;

  // Data bits that feed one output bit
  function [DATA_W-1:0] data_mask;
    input [4:0] out_bit;
    integer bit_index;
    reg [31:0] column;
    begin
      data_mask = {DATA_W{1'b0}};
      column = POLY;
      for (bit_index = DATA_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        data_mask[bit_index] = column[out_bit];
        column = column[0] ? ((column >> 1) ^ POLY) : (column >> 1);
      end
    end
  endfunction

  genvar out_index;
  generate
    for (out_index = 0; out_index < 32; out_index = out_index + 1) begin : g_out
      localparam [DATA_W-1:0] MASK = data_mask(out_index);
      assign crc_term[out_index] = ^(data & MASK);
    end
  endgenerate

endmodule

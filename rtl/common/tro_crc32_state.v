// CRC-32 state term: the zlib register advanced over DATA_W zero bits
module tro_crc32_state #(
    parameter DATA_W = 8
) (
    input  wire [31:0] crc_in,
    output wire [31:0] crc_term
);

  localparam [31:0] POLY = 32'hedb88320;

  // State bits that feed one output bit
  function [31:0] state_mask;
    input [4:0] out_bit;
    integer in_bit;
    integer step;
    reg [31:0] column;
    begin
      state_mask = 32'd0;
      for (in_bit = 0; in_bit < 32; in_bit = in_bit + 1) begin
        column = 32'd1 << in_bit;
        for (step = 0; step < DATA_W; step = step + 1) begin
          column = column[0] ? ((column >> 1) ^ POLY) : (column >> 1);
        end
        state_mask[in_bit] = column[out_bit];
      end
    end
  endfunction

  genvar out_index;
  generate
    for (out_index = 0; out_index < 32; out_index = out_index + 1) begin : g_out
      localparam [31:0] MASK = state_mask(out_index);
      assign crc_term[out_index] = ^(crc_in & MASK);
    end
  endgenerate

endmodule

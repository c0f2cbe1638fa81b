`include "tro_defs.vh"

// SEC-DED decision for one code word from its syndrome and overall parity
module tro_hd_locate (
    input  wire [        `TRO_SYND_W-1:0] check,
    input  wire [        `TRO_CODE_N-1:0] forbidden,
    output wire                           correct,
    output wire [$clog2(`TRO_CODE_N)-1:0] position
);

  localparam POS_W = $clog2(`TRO_CODE_N);
  localparam HAMMING_N = `TRO_CODE_N - 1;
  localparam integer HAMMING_LAST = HAMMING_N;
  localparam [POS_W-1:0] PARITY_POSITION = HAMMING_LAST[POS_W-1:0];
  localparam SYNDROMES = 1 << `TRO_CODE_PARITY;

  // Position named by each syndrome. Syndrome zero with odd parity names the
  // overall parity bit.
  function [SYNDROMES*POS_W-1:0] position_table;
    input integer unused;
    integer index;
    reg [`TRO_CODE_PARITY:0] remainder;
    begin
      position_table = 0;
      position_table[POS_W-1:0] = PARITY_POSITION;
      remainder = 1;
      for (index = HAMMING_N - 1; index >= 0; index = index - 1) begin
        position_table[remainder[`TRO_CODE_PARITY-1:0]*POS_W+:POS_W] = index[POS_W-1:0];
        remainder = remainder << 1;
        if (remainder[`TRO_CODE_PARITY]) begin
          remainder = remainder ^ `TRO_HAMMING_POLY;
        end
      end
    end
  endfunction

  localparam [SYNDROMES*POS_W-1:0] POSITION_TABLE = position_table(0);

  wire [`TRO_CODE_PARITY-1:0] syndrome = check[`TRO_CODE_PARITY-1:0];
  wire                        odd = check[`TRO_CODE_PARITY];

  assign position = POSITION_TABLE[syndrome*POS_W+:POS_W];

  // Even parity with a nonzero syndrome is a double error and changes nothing
  assign correct  = odd && !forbidden[position];

endmodule

`include "tro_defs.vh"

// Syndrome and overall parity of one 64-bit code word
module tro_hd_word_check (
    input  wire [`TRO_CODE_N-1:0] word,
    output wire [`TRO_SYND_W-1:0] check
);

  localparam HAMMING_N = `TRO_CODE_N - 1;

  // Position p is the coefficient of x^(62-p), so its syndrome is x^(62-p) mod g(x)
  function [`TRO_CODE_PARITY-1:0] position_syndrome;
    input integer position;
    integer step;
    reg [`TRO_CODE_PARITY:0] remainder;
    begin
      remainder = 1;
      for (step = 0; step < HAMMING_N - 1 - position; step = step + 1) begin
        remainder = remainder << 1;
        if (remainder[`TRO_CODE_PARITY]) begin
          remainder = remainder ^ `TRO_HAMMING_POLY;
        end
      end
      position_syndrome = remainder[`TRO_CODE_PARITY-1:0];
    end
  endfunction

  // Positions that feed each syndrome bit, bit k's taps at bits N*k
  function [`TRO_CODE_PARITY*`TRO_CODE_N-1:0] syndrome_taps;
    input integer unused;
    integer position;
    integer tap_bit;
    reg [`TRO_CODE_PARITY-1:0] value;
    begin
      syndrome_taps = 0;
      for (position = 0; position < HAMMING_N; position = position + 1) begin
        value = position_syndrome(position);
        for (tap_bit = 0; tap_bit < `TRO_CODE_PARITY; tap_bit = tap_bit + 1) begin
          syndrome_taps[tap_bit*`TRO_CODE_N+position] = value[tap_bit];
        end
      end
    end
  endfunction

  localparam [`TRO_CODE_PARITY*`TRO_CODE_N-1:0] TAPS = syndrome_taps(0);

  genvar syndrome_bit;
  generate
    for (
        syndrome_bit = 0; syndrome_bit < `TRO_CODE_PARITY; syndrome_bit = syndrome_bit + 1
    ) begin : g_syndrome
      assign check[syndrome_bit] = ^(word & TAPS[syndrome_bit*`TRO_CODE_N+:`TRO_CODE_N]);
    end
  endgenerate

  assign check[`TRO_CODE_PARITY] = ^word;

endmodule

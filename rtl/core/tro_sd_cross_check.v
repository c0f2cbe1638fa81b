`include "tro_defs.vh"

// Syndromes of the 64 crossing lines, built up as lines arrive. A line with
// index i adds its check value (overall parity and the syndrome of a one at
// position i) to every crossing line in which it holds a one.
module tro_sd_cross_check #(
    parameter LINES = 8
) (
    input  wire                         clk,
    input  wire                         clear,
    input  wire [LINES*`TRO_CODE_N-1:0] line,
    input  wire [LINES*`TRO_SYND_W-1:0] line_check,
    output wire                         all_zero
);

  localparam N = `TRO_CODE_N;
  localparam CHECK_W = `TRO_SYND_W;

  reg [N*CHECK_W-1:0] syndrome_reg;

  genvar position;
  generate
    for (position = 0; position < N; position = position + 1) begin : g_position
      reg [CHECK_W-1:0] added;
      integer index;

      always @(*) begin
        added = {CHECK_W{1'b0}};
        for (index = 0; index < LINES; index = index + 1) begin
          if (line[N*index+position]) begin
            added = added ^ line_check[CHECK_W*index+:CHECK_W];
          end
        end
      end

      always @(posedge clk) begin
        syndrome_reg[CHECK_W*position+:CHECK_W] <=
            (clear ? {CHECK_W{1'b0}} : syndrome_reg[CHECK_W*position+:CHECK_W]) ^ added;
      end
    end
  endgenerate

  assign all_zero = !(|syndrome_reg);

endmodule

`include "tro_defs.vh"

// Soft input R' = sat(R + scale(alpha, W)) of one line, as magnitude and hard decision
module tro_sd_soft_in (
    input  wire [`TRO_CODE_N*`TRO_CHANNEL_W-1:0] channel,
    input  wire [    `TRO_CODE_N*`TRO_LLR_W-1:0] extrinsic,
    input  wire [                           3:0] alpha,
    output wire [`TRO_CODE_N*`TRO_CHANNEL_W-1:0] magnitude,
    output wire [               `TRO_CODE_N-1:0] hard
);

  localparam N = `TRO_CODE_N;
  localparam CH_W = `TRO_CHANNEL_W;
  localparam EX_W = `TRO_LLR_W;
  localparam MAG_W = `TRO_CHANNEL_W;
  localparam REL_W = `TRO_REL_W;
  localparam [MAG_W:0] LLR_MAX = (1 << MAG_W) - 1;
  localparam [MAG_W-1:0] LLR_MAX_MAG = LLR_MAX[MAG_W-1:0];

  genvar position;
  generate
    for (position = 0; position < N; position = position + 1) begin : g_position
      wire [CH_W-1:0] channel_value = channel[CH_W*position+:CH_W];
      wire [EX_W-1:0] extrinsic_value = extrinsic[EX_W*position+:EX_W];

      // Both values are sign and magnitude, the sign at the top bit
      wire channel_sign = channel_value[CH_W-1];
      wire [MAG_W-1:0] channel_magnitude = {channel_value[REL_W-1:0], 1'b1};
      wire extrinsic_sign = extrinsic_value[EX_W-1];
      wire [MAG_W-1:0] extrinsic_magnitude = extrinsic_value[MAG_W-1:0];

      // scale(alpha, W), rounding half away from zero
      // alpha is at most 8, so the top bit of the product stays clear, and
      // the three fraction bits are dropped by the floor
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*MAG_W-1:0] product = alpha * extrinsic_magnitude;
      wire [2*MAG_W-1:0] rounded = product + 8'd4;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MAG_W-1:0] scaled = rounded[MAG_W+2:3];

      // Sum of two sign-magnitude values, saturated
      wire same_sign = (channel_sign == extrinsic_sign) || (scaled == 0);
      wire [MAG_W:0] sum = channel_magnitude + scaled;
      wire channel_larger = channel_magnitude >= scaled;
      wire [MAG_W-1:0] difference = channel_larger ?
          channel_magnitude - scaled : scaled - channel_magnitude;
      wire [MAG_W-1:0] result_magnitude = same_sign ?
          (sum > LLR_MAX ? LLR_MAX_MAG : sum[MAG_W-1:0]) : difference;
      wire result_sign = (same_sign || channel_larger) ? channel_sign : extrinsic_sign;

      assign magnitude[MAG_W*position+:MAG_W] = result_magnitude;
      assign hard[position] = result_sign && (result_magnitude != 0);
    end
  endgenerate

endmodule

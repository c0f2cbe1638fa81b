`include "tro_defs.vh"

// Extrinsic values and the decided word of one line, in two stages. Slot
// values are worked out first and then spread over the 64 positions. Slots
// at one position always agree, so they are simply ORed together.
module tro_sd_extrinsic (
    input wire                                                    clk,
    input wire                                                    none,
    input wire [               (`TRO_LR+1+`TRO_TEST_VECTORS)-1:0] member_best,
    input wire [             (`TRO_LR+1+`TRO_TEST_VECTORS)*6-1:0] concurrent,
    input wire [               (`TRO_LR+1+`TRO_TEST_VECTORS)-1:0] slot_exists,
    input wire [             (`TRO_LR+1+`TRO_TEST_VECTORS)*6-1:0] slot_position,
    input wire [               (`TRO_LR+1+`TRO_TEST_VECTORS)-1:0] slot_hard,
    input wire [(`TRO_LR+1+`TRO_TEST_VECTORS)*`TRO_CHANNEL_W-1:0] slot_magnitude,

    // One stage later than the inputs above
    input wire [`TRO_CODE_N-1:0] hard,
    input wire [`TRO_CODE_N-1:0] shortened,
    input wire [            3:0] beta,

    output reg [`TRO_CODE_N*`TRO_LLR_W-1:0] extrinsic,
    output reg [           `TRO_CODE_N-1:0] decision
);

  localparam N = `TRO_CODE_N;
  localparam SLOTS = `TRO_LR + 1 + `TRO_TEST_VECTORS;
  localparam MAG_W = `TRO_CHANNEL_W;
  localparam EX_W = `TRO_LLR_W;
  localparam POS_W = 6;
  localparam DELTA_W = 6;
  localparam SUM_W = 8;
  localparam [DELTA_W-1:0] NO_DELTA = 32;
  localparam [SUM_W-1:0] LLR_MAX = (1 << MAG_W) - 1;

  // Stage 1: W = sat(d * (metric(C) - metric(D)) - R') at each slot
  reg [SLOTS*EX_W-1:0] slot_extrinsic_reg;
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS-1:0] slot_flip_reg;
  reg [SLOTS*POS_W-1:0] slot_position_reg;
  reg none_reg;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [DELTA_W-1:0] delta = concurrent[DELTA_W*slot+:DELTA_W];
      wire decided_one = slot_hard[slot] ^ member_best[slot];
      wire [SUM_W-1:0] delta_wide = {{(SUM_W - DELTA_W) {1'b0}}, delta};
      wire [SUM_W-1:0] soft_wide = {{(SUM_W - MAG_W) {1'b0}}, slot_magnitude[MAG_W*slot+:MAG_W]};
      wire [SUM_W-1:0] signed_delta = decided_one ? -delta_wide : delta_wide;
      wire [SUM_W-1:0] signed_soft = slot_hard[slot] ? -soft_wide : soft_wide;
      wire [SUM_W-1:0] value = signed_delta - signed_soft;
      wire negative = value[SUM_W-1];
      wire [SUM_W-1:0] value_magnitude = negative ? -value : value;
      wire [MAG_W-1:0] saturated =
          value_magnitude > LLR_MAX ? LLR_MAX[MAG_W-1:0] : value_magnitude[MAG_W-1:0];

      always @(posedge clk) begin
        slot_extrinsic_reg[EX_W*slot+:EX_W] <= {negative, saturated};
        slot_valid_reg[slot] <= slot_exists[slot] && (delta != NO_DELTA);
        slot_flip_reg[slot] <= slot_exists[slot] && member_best[slot] && !none;
        slot_position_reg[POS_W*slot+:POS_W] <= slot_position[POS_W*slot+:POS_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    none_reg <= none;
  end

  // Stage 2: spread over the positions
  genvar position;
  generate
    for (position = 0; position < N; position = position + 1) begin : g_position
      reg hit;
      reg flip;
      reg [EX_W-1:0] value;
      integer k;

      always @(*) begin
        hit   = 1'b0;
        flip  = 1'b0;
        value = {EX_W{1'b0}};
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (slot_position_reg[POS_W*k+:POS_W] == position) begin
            hit   = hit | slot_valid_reg[k];
            flip  = flip | slot_flip_reg[k];
            value = value | (slot_valid_reg[k] ? slot_extrinsic_reg[EX_W*k+:EX_W] : {EX_W{1'b0}});
          end
        end
      end

      wire decided = hard[position] ^ flip;

      always @(posedge clk) begin
        decision[position] <= decided;
        if (shortened[position] || none_reg) begin
          extrinsic[EX_W*position+:EX_W] <= {EX_W{1'b0}};
        end else if (hit) begin
          extrinsic[EX_W*position+:EX_W] <= value;
        end else begin
          extrinsic[EX_W*position+:EX_W] <= {decided, beta};
        end
      end
    end
  endgenerate

endmodule

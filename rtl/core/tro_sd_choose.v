`include "tro_defs.vh"

// Decided word and concurrent metrics of one line, in four stages. The
// decided word is the least metric, lower test vector on ties. Each slot's
// concurrent value is kept as its distance above the decided metric, capped
// at DELTA_CAP, because the extrinsic value saturates long before that.
module tro_sd_choose (
    input wire                                                       clk,
    input wire [                            `TRO_TEST_VECTORS*7-1:0] scored,
    input wire [(`TRO_LR+1+`TRO_TEST_VECTORS)*`TRO_TEST_VECTORS-1:0] membership,

    output reg                                       none,
    output reg [  (`TRO_LR+1+`TRO_TEST_VECTORS)-1:0] member_best,
    // Concurrent distance per slot, NO_DELTA where no candidate differs
    output reg [(`TRO_LR+1+`TRO_TEST_VECTORS)*6-1:0] concurrent
);

  localparam LR = `TRO_LR;
  localparam TV = `TRO_TEST_VECTORS;
  localparam SLOTS = LR + 1 + TV;
  localparam METRIC_W = 7;
  localparam DELTA_W = 6;
  localparam [METRIC_W-1:0] NO_METRIC = {METRIC_W{1'b1}};
  localparam [DELTA_W-1:0] DELTA_CAP = 31;
  localparam [DELTA_W-1:0] NO_DELTA = 32;
  localparam QUARTERS = 4;

  // Stage 1: the decided candidate, from a comparison of every pair. A
  // candidate is decided where it is ahead of all 15 others, which takes one
  // compare and an AND in place of a tree of four compares.
  reg [TV*TV-1:0] ahead;
  reg [TV-1:0] best_one_hot;
  reg [METRIC_W-1:0] best_metric;
  integer first;
  integer second;
  integer vector_1;

  always @(*) begin
    ahead = {TV * TV{1'b0}};
    for (first = 0; first < TV; first = first + 1) begin
      for (second = first + 1; second < TV; second = second + 1) begin
        ahead[TV*first+second] =
            scored[METRIC_W*first+:METRIC_W] <= scored[METRIC_W*second+:METRIC_W];
        ahead[TV*second+first] = !ahead[TV*first+second];
      end
    end
    best_metric = {METRIC_W{1'b0}};
    for (vector_1 = 0; vector_1 < TV; vector_1 = vector_1 + 1) begin
      best_one_hot[vector_1] = 1'b1;
      for (second = 0; second < TV; second = second + 1) begin
        if (second != vector_1) begin
          best_one_hot[vector_1] = best_one_hot[vector_1] && ahead[TV*vector_1+second];
        end
      end
      if (best_one_hot[vector_1]) begin
        best_metric = best_metric | scored[METRIC_W*vector_1+:METRIC_W];
      end
    end
  end

  reg [METRIC_W-1:0] best_metric_1_reg;
  reg [TV-1:0] best_one_hot_1_reg;
  reg [TV*METRIC_W-1:0] scored_1_reg;
  reg [SLOTS*TV-1:0] membership_1_reg;

  always @(posedge clk) begin
    best_metric_1_reg <= best_metric;
    best_one_hot_1_reg <= best_one_hot;
    scored_1_reg <= scored;
    membership_1_reg <= membership;
  end

  // Stage 2: distances above the decided metric and the differing candidates
  reg [TV*DELTA_W-1:0] delta;
  reg [SLOTS-1:0] member_of_best;
  reg [SLOTS*TV-1:0] differs;
  reg [METRIC_W-1:0] distance;
  integer k;
  integer t;

  always @(*) begin
    for (t = 0; t < TV; t = t + 1) begin
      distance = scored_1_reg[METRIC_W*t+:METRIC_W] - best_metric_1_reg;
      if (scored_1_reg[METRIC_W*t+:METRIC_W] == NO_METRIC) begin
        delta[DELTA_W*t+:DELTA_W] = NO_DELTA;
      end else if (distance > {1'b0, DELTA_CAP}) begin
        delta[DELTA_W*t+:DELTA_W] = DELTA_CAP;
      end else begin
        delta[DELTA_W*t+:DELTA_W] = distance[DELTA_W-1:0];
      end
    end
    for (k = 0; k < SLOTS; k = k + 1) begin
      member_of_best[k] = |(membership_1_reg[TV*k+:TV] & best_one_hot_1_reg);
      differs[TV*k+:TV] = membership_1_reg[TV*k+:TV] ^ {TV{member_of_best[k]}};
    end
  end

  reg [TV*DELTA_W-1:0] delta_2_reg;
  reg [SLOTS*TV-1:0] differs_2_reg;
  reg [SLOTS-1:0] member_best_2_reg;
  reg none_2_reg;

  always @(posedge clk) begin
    delta_2_reg <= delta;
    differs_2_reg <= differs;
    member_best_2_reg <= member_of_best;
    none_2_reg <= best_metric_1_reg == NO_METRIC;
  end

  // Stage 3: least distance of each slot over quarters
  reg [SLOTS*QUARTERS*DELTA_W-1:0] slot_quarter;
  reg [DELTA_W-1:0] masked[0:TV-1];
  reg [DELTA_W-1:0] pair_delta[0:1];
  integer slot_3;
  integer vector_3;
  integer quarter_3;

  always @(*) begin
    for (slot_3 = 0; slot_3 < SLOTS; slot_3 = slot_3 + 1) begin
      for (vector_3 = 0; vector_3 < TV; vector_3 = vector_3 + 1) begin
        masked[vector_3] = differs_2_reg[TV*slot_3+vector_3] ?
            delta_2_reg[DELTA_W*vector_3+:DELTA_W] : NO_DELTA;
      end
      for (quarter_3 = 0; quarter_3 < QUARTERS; quarter_3 = quarter_3 + 1) begin
        pair_delta[0] = masked[4*quarter_3] < masked[4*quarter_3+1] ?
            masked[4*quarter_3] : masked[4*quarter_3+1];
        pair_delta[1] = masked[4*quarter_3+2] < masked[4*quarter_3+3] ?
            masked[4*quarter_3+2] : masked[4*quarter_3+3];
        slot_quarter[DELTA_W*(QUARTERS*slot_3+quarter_3)+:DELTA_W] =
            pair_delta[0] < pair_delta[1] ? pair_delta[0] : pair_delta[1];
      end
    end
  end

  reg [SLOTS*QUARTERS*DELTA_W-1:0] slot_quarter_3_reg;
  reg [SLOTS-1:0] member_best_3_reg;
  reg none_3_reg;

  always @(posedge clk) begin
    slot_quarter_3_reg <= slot_quarter;
    member_best_3_reg <= member_best_2_reg;
    none_3_reg <= none_2_reg;
  end

  // Stage 4: least distance of each slot
  reg [SLOTS*DELTA_W-1:0] slot_least;
  reg [DELTA_W-1:0] half_delta[0:1];
  integer slot_4;
  integer half_4;

  always @(*) begin
    for (slot_4 = 0; slot_4 < SLOTS; slot_4 = slot_4 + 1) begin
      for (half_4 = 0; half_4 < 2; half_4 = half_4 + 1) begin
        half_delta[half_4] = slot_quarter_3_reg[DELTA_W*(QUARTERS*slot_4+2*half_4)+:DELTA_W] <
            slot_quarter_3_reg[DELTA_W*(QUARTERS*slot_4+2*half_4+1)+:DELTA_W] ?
            slot_quarter_3_reg[DELTA_W*(QUARTERS*slot_4+2*half_4)+:DELTA_W] :
            slot_quarter_3_reg[DELTA_W*(QUARTERS*slot_4+2*half_4+1)+:DELTA_W];
      end
      slot_least[DELTA_W*slot_4+:DELTA_W] =
          half_delta[0] < half_delta[1] ? half_delta[0] : half_delta[1];
    end
  end

  always @(posedge clk) begin
    concurrent <= slot_least;
    member_best <= member_best_3_reg;
    none <= none_3_reg;
  end

endmodule

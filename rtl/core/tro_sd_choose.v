`include "tro_defs.vh"

// Decided word and concurrent metrics of one line, in five stages. The
// decided word is the least metric, lower test vector on ties. Each slot's
// concurrent value is kept as its distance above the decided metric, capped
// at DELTA_CAP, because the extrinsic value saturates long before that.
module tro_sd_choose (
    input  wire                                                       clk,
    input  wire [                      `TRO_TEST_VECTORS*7-1:0]        scored,
    input  wire [(`TRO_LR+1+`TRO_TEST_VECTORS)*`TRO_TEST_VECTORS-1:0] membership,

    output reg                                                        none,
    output reg  [                (`TRO_LR+1+`TRO_TEST_VECTORS)-1:0]  member_best,
    // Concurrent distance per slot, NO_DELTA where no candidate differs
    output reg  [              (`TRO_LR+1+`TRO_TEST_VECTORS)*6-1:0]  concurrent
);

  localparam LR = `TRO_LR;
  localparam TV = `TRO_TEST_VECTORS;
  localparam SLOTS = LR + 1 + TV;
  localparam METRIC_W = 7;
  localparam INDEX_W = 4;
  localparam DELTA_W = 6;
  localparam [METRIC_W-1:0] NO_METRIC = {METRIC_W{1'b1}};
  localparam [DELTA_W-1:0] DELTA_CAP = 31;
  localparam [DELTA_W-1:0] NO_DELTA = 32;
  localparam QUARTERS = 4;

  // Stage 1: best of each quarter, left wins ties
  reg [QUARTERS*METRIC_W-1:0] quarter_metric_reg;
  reg [QUARTERS*INDEX_W-1:0] quarter_index_reg;
  reg [TV*METRIC_W-1:0] scored_1_reg;
  reg [SLOTS*TV-1:0] membership_1_reg;

  reg [METRIC_W-1:0] pair_metric [0:1];
  reg [INDEX_W-1:0] pair_index [0:1];
  reg [QUARTERS*METRIC_W-1:0] quarter_metric;
  reg [QUARTERS*INDEX_W-1:0] quarter_index;
  integer q;
  integer p;

  always @(*) begin
    quarter_metric = {QUARTERS * METRIC_W{1'b0}};
    quarter_index = {QUARTERS * INDEX_W{1'b0}};
    for (q = 0; q < QUARTERS; q = q + 1) begin
      for (p = 0; p < 2; p = p + 1) begin
        if (scored[METRIC_W*(4*q+2*p)+:METRIC_W] <= scored[METRIC_W*(4*q+2*p+1)+:METRIC_W]) begin
          pair_metric[p] = scored[METRIC_W*(4*q+2*p)+:METRIC_W];
          pair_index[p] = {q[1:0], p[0], 1'b0};
        end else begin
          pair_metric[p] = scored[METRIC_W*(4*q+2*p+1)+:METRIC_W];
          pair_index[p] = {q[1:0], p[0], 1'b1};
        end
      end
      if (pair_metric[0] <= pair_metric[1]) begin
        quarter_metric[METRIC_W*q+:METRIC_W] = pair_metric[0];
        quarter_index[INDEX_W*q+:INDEX_W] = pair_index[0];
      end else begin
        quarter_metric[METRIC_W*q+:METRIC_W] = pair_metric[1];
        quarter_index[INDEX_W*q+:INDEX_W] = pair_index[1];
      end
    end
  end

  always @(posedge clk) begin
    quarter_metric_reg <= quarter_metric;
    quarter_index_reg <= quarter_index;
    scored_1_reg <= scored;
    membership_1_reg <= membership;
  end

  // Stage 2: best of all
  reg [METRIC_W-1:0] low_metric;
  reg [INDEX_W-1:0] low_index;
  reg [METRIC_W-1:0] high_metric;
  reg [INDEX_W-1:0] high_index;
  reg [METRIC_W-1:0] best_metric;
  reg [INDEX_W-1:0] best_index;

  always @(*) begin
    if (quarter_metric_reg[0+:METRIC_W] <= quarter_metric_reg[METRIC_W+:METRIC_W]) begin
      low_metric = quarter_metric_reg[0+:METRIC_W];
      low_index  = quarter_index_reg[0+:INDEX_W];
    end else begin
      low_metric = quarter_metric_reg[METRIC_W+:METRIC_W];
      low_index  = quarter_index_reg[INDEX_W+:INDEX_W];
    end
    if (quarter_metric_reg[2*METRIC_W+:METRIC_W] <= quarter_metric_reg[3*METRIC_W+:METRIC_W]) begin
      high_metric = quarter_metric_reg[2*METRIC_W+:METRIC_W];
      high_index  = quarter_index_reg[2*INDEX_W+:INDEX_W];
    end else begin
      high_metric = quarter_metric_reg[3*METRIC_W+:METRIC_W];
      high_index  = quarter_index_reg[3*INDEX_W+:INDEX_W];
    end
    if (low_metric <= high_metric) begin
      best_metric = low_metric;
      best_index  = low_index;
    end else begin
      best_metric = high_metric;
      best_index  = high_index;
    end
  end

  reg [METRIC_W-1:0] best_metric_reg;
  reg [TV-1:0] best_one_hot_2_reg;
  reg [TV*METRIC_W-1:0] scored_2_reg;
  reg [SLOTS*TV-1:0] membership_2_reg;
  integer vector_2;

  always @(posedge clk) begin
    best_metric_reg <= best_metric;
    for (vector_2 = 0; vector_2 < TV; vector_2 = vector_2 + 1) begin
      best_one_hot_2_reg[vector_2] <= best_index == vector_2[INDEX_W-1:0];
    end
    scored_2_reg <= scored_1_reg;
    membership_2_reg <= membership_1_reg;
  end

  // Stage 3: distances above the decided metric and the differing candidates
  reg [TV*DELTA_W-1:0] delta;
  reg [SLOTS-1:0] member_of_best;
  reg [SLOTS*TV-1:0] differs;
  reg [METRIC_W-1:0] distance;
  integer k;
  integer t;

  always @(*) begin
    for (t = 0; t < TV; t = t + 1) begin
      distance = scored_2_reg[METRIC_W*t+:METRIC_W] - best_metric_reg;
      if (scored_2_reg[METRIC_W*t+:METRIC_W] == NO_METRIC) begin
        delta[DELTA_W*t+:DELTA_W] = NO_DELTA;
      end else if (distance > {1'b0, DELTA_CAP}) begin
        delta[DELTA_W*t+:DELTA_W] = DELTA_CAP;
      end else begin
        delta[DELTA_W*t+:DELTA_W] = distance[DELTA_W-1:0];
      end
    end
    for (k = 0; k < SLOTS; k = k + 1) begin
      member_of_best[k] = |(membership_2_reg[TV*k+:TV] & best_one_hot_2_reg);
      differs[TV*k+:TV] = membership_2_reg[TV*k+:TV] ^ {TV{member_of_best[k]}};
    end
  end

  reg [TV*DELTA_W-1:0] delta_reg;
  reg [SLOTS*TV-1:0] differs_reg;
  reg [SLOTS-1:0] member_best_3_reg;
  reg none_3_reg;

  always @(posedge clk) begin
    delta_reg <= delta;
    differs_reg <= differs;
    member_best_3_reg <= member_of_best;
    none_3_reg <= best_metric_reg == NO_METRIC;
  end

  // Stage 4: least distance of each slot over quarters
  reg [SLOTS*QUARTERS*DELTA_W-1:0] slot_quarter;
  reg [DELTA_W-1:0] masked [0:TV-1];
  reg [DELTA_W-1:0] pair_delta [0:1];
  integer slot_4;
  integer vector_4;
  integer quarter_4;

  always @(*) begin
    for (slot_4 = 0; slot_4 < SLOTS; slot_4 = slot_4 + 1) begin
      for (vector_4 = 0; vector_4 < TV; vector_4 = vector_4 + 1) begin
        masked[vector_4] = differs_reg[TV*slot_4+vector_4] ?
            delta_reg[DELTA_W*vector_4+:DELTA_W] : NO_DELTA;
      end
      for (quarter_4 = 0; quarter_4 < QUARTERS; quarter_4 = quarter_4 + 1) begin
        pair_delta[0] = masked[4*quarter_4] < masked[4*quarter_4+1] ?
            masked[4*quarter_4] : masked[4*quarter_4+1];
        pair_delta[1] = masked[4*quarter_4+2] < masked[4*quarter_4+3] ?
            masked[4*quarter_4+2] : masked[4*quarter_4+3];
        slot_quarter[DELTA_W*(QUARTERS*slot_4+quarter_4)+:DELTA_W] =
            pair_delta[0] < pair_delta[1] ? pair_delta[0] : pair_delta[1];
      end
    end
  end

  reg [SLOTS*QUARTERS*DELTA_W-1:0] slot_quarter_reg;
  reg [SLOTS-1:0] member_best_4_reg;
  reg none_4_reg;

  always @(posedge clk) begin
    slot_quarter_reg <= slot_quarter;
    member_best_4_reg <= member_best_3_reg;
    none_4_reg <= none_3_reg;
  end

  // Stage 5: least distance of each slot
  reg [SLOTS*DELTA_W-1:0] slot_least;
  reg [DELTA_W-1:0] half_delta [0:1];
  integer slot_5;
  integer half_5;

  always @(*) begin
    for (slot_5 = 0; slot_5 < SLOTS; slot_5 = slot_5 + 1) begin
      for (half_5 = 0; half_5 < 2; half_5 = half_5 + 1) begin
        half_delta[half_5] = slot_quarter_reg[DELTA_W*(QUARTERS*slot_5+2*half_5)+:DELTA_W] <
            slot_quarter_reg[DELTA_W*(QUARTERS*slot_5+2*half_5+1)+:DELTA_W] ?
            slot_quarter_reg[DELTA_W*(QUARTERS*slot_5+2*half_5)+:DELTA_W] :
            slot_quarter_reg[DELTA_W*(QUARTERS*slot_5+2*half_5+1)+:DELTA_W];
      end
      slot_least[DELTA_W*slot_5+:DELTA_W] =
          half_delta[0] < half_delta[1] ? half_delta[0] : half_delta[1];
    end
  end

  always @(posedge clk) begin
    concurrent <= slot_least;
    member_best <= member_best_4_reg;
    none <= none_4_reg;
  end

endmodule

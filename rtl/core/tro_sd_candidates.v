`include "tro_defs.vh"

// Test vectors, their algebraic decoding and metrics for one line, in three
// stages. Every candidate differs from Y only at the Lr least reliable
// positions, its corrected position and position 63, so the work is done on
// those slots: slot i < Lr is p_i, slot Lr is position 63 and slot Lr+1+t is
// the corrected position of test vector t. The line's own values (magnitude,
// hard and shortened) are needed from the second stage on, so they arrive one
// cycle after the least reliable positions.
module tro_sd_candidates (
    input wire clk,

    // Least reliable positions and their syndromes, least first
    input wire [               `TRO_LR*6-1:0] least_position,
    input wire [  `TRO_LR*`TRO_CHANNEL_W-1:0] least_magnitude,
    input wire [                 `TRO_LR-1:0] least_hard,
    input wire [`TRO_LR*`TRO_CODE_PARITY-1:0] least_syndrome,

    // Y of the line
    input wire [`TRO_CODE_PARITY-1:0] hard_syndrome,
    input wire                        hard_parity,

    // One cycle after the inputs above
    input wire [`TRO_CODE_N*`TRO_CHANNEL_W-1:0] magnitude,
    input wire [               `TRO_CODE_N-1:0] hard,
    input wire [               `TRO_CODE_N-1:0] shortened,

    // Metrics, the no-candidate value for a discarded one
    output reg [`TRO_TEST_VECTORS*7-1:0] scored,

    // Slots: whether they exist, their position, R' and membership in each candidate's difference from Y
    output reg [                  (`TRO_LR+1+`TRO_TEST_VECTORS)-1:0] slot_exists,
    output reg [                (`TRO_LR+1+`TRO_TEST_VECTORS)*6-1:0] slot_position,
    output reg [                  (`TRO_LR+1+`TRO_TEST_VECTORS)-1:0] slot_hard,
    output reg [   (`TRO_LR+1+`TRO_TEST_VECTORS)*`TRO_CHANNEL_W-1:0] slot_magnitude,
    output reg [(`TRO_LR+1+`TRO_TEST_VECTORS)*`TRO_TEST_VECTORS-1:0] membership
);

  localparam N = `TRO_CODE_N;
  localparam LR = `TRO_LR;
  localparam TV = `TRO_TEST_VECTORS;
  localparam SLOTS = LR + 1 + TV;
  localparam MAG_W = `TRO_CHANNEL_W;
  localparam SYN_W = `TRO_CODE_PARITY;
  localparam POS_W = 6;
  localparam METRIC_W = 7;
  localparam [METRIC_W-1:0] NO_METRIC = {METRIC_W{1'b1}};
  localparam HAMMING_N = N - 1;
  localparam [POS_W-1:0] PARITY_POSITION = {POS_W{1'b1}};
  localparam SYNDROMES = 1 << SYN_W;

  // Syndrome of a single one at each position 0 to 62
  function [N*SYN_W-1:0] single_syndromes;
    input integer unused;
    integer position;
    reg [SYN_W:0] remainder;
    begin
      single_syndromes = {N * SYN_W{1'b0}};
      remainder = 1;
      for (position = HAMMING_N - 1; position >= 0; position = position - 1) begin
        single_syndromes[SYN_W*position+:SYN_W] = remainder[SYN_W-1:0];
        remainder = remainder << 1;
        if (remainder[SYN_W]) begin
          remainder = remainder ^ `TRO_HAMMING_POLY;
        end
      end
    end
  endfunction

  // Position named by each nonzero syndrome
  function [SYNDROMES*POS_W-1:0] position_table;
    input integer unused;
    integer position;
    reg [SYN_W:0] remainder;
    begin
      position_table = {SYNDROMES * POS_W{1'b0}};
      remainder = 1;
      for (position = HAMMING_N - 1; position >= 0; position = position - 1) begin
        position_table[POS_W*remainder[SYN_W-1:0]+:POS_W] = position[POS_W-1:0];
        remainder = remainder << 1;
        if (remainder[SYN_W]) begin
          remainder = remainder ^ `TRO_HAMMING_POLY;
        end
      end
    end
  endfunction

  localparam [N*SYN_W-1:0] SYNDROME_OF = single_syndromes(0);
  localparam [SYNDROMES*POS_W-1:0] POSITION_OF = position_table(0);

  // Stage 1: syndromes of the test vectors, split into two one-hot halves
  // so that the next stage decodes each position with a single AND
  localparam HALF_SYN_W = SYN_W / 2;
  localparam HALF_CODES = 1 << HALF_SYN_W;

  wire [LR-1:0] least_parity = {
    least_position[POS_W*3+:POS_W] == PARITY_POSITION,
    least_position[POS_W*2+:POS_W] == PARITY_POSITION,
    least_position[POS_W*1+:POS_W] == PARITY_POSITION,
    least_position[POS_W*0+:POS_W] == PARITY_POSITION
  };

  reg [TV*HALF_CODES-1:0] syndrome_low_reg;
  reg [TV*HALF_CODES-1:0] syndrome_high_reg;
  reg [TV*POS_W-1:0] error_position_1_reg;
  reg [TV-1:0] error_1_reg;
  reg [TV*LR-1:0] error_at_least_1_reg;
  reg [TV-1:0] error_adds_1_reg;
  reg [(LR+1)*TV-1:0] member_1_reg;
  reg [LR*TV-1:0] least_adds_1_reg;
  reg [LR*POS_W-1:0] least_position_1_reg;
  reg [LR*MAG_W-1:0] least_magnitude_1_reg;
  reg [LR-1:0] least_hard_1_reg;

  genvar vector;
  genvar code;
  genvar rank;
  generate
    for (vector = 0; vector < TV; vector = vector + 1) begin : g_syndrome
      wire [SYN_W-1:0] syndrome =
          hard_syndrome ^
          (((vector >> 0) % 2) == 1 ? least_syndrome[SYN_W*0+:SYN_W] : {SYN_W{1'b0}}) ^
          (((vector >> 1) % 2) == 1 ? least_syndrome[SYN_W*1+:SYN_W] : {SYN_W{1'b0}}) ^
          (((vector >> 2) % 2) == 1 ? least_syndrome[SYN_W*2+:SYN_W] : {SYN_W{1'b0}}) ^
          (((vector >> 3) % 2) == 1 ? least_syndrome[SYN_W*3+:SYN_W] : {SYN_W{1'b0}});
      wire error = syndrome != 0;

      // Test flips that count toward the overall parity
      localparam [LR-1:0] FLIPS = vector;
      wire flips_odd = ^(FLIPS & ~least_parity);
      wire parity_differs = hard_parity ^ flips_odd ^ error;

      wire [LR-1:0] at_least;
      for (rank = 0; rank < LR; rank = rank + 1) begin : g_rank
        localparam FLIPPED = ((vector >> rank) % 2) == 1;
        wire least_member = least_parity[rank] ? parity_differs : (FLIPPED ^ at_least[rank]);

        assign at_least[rank] = error && !least_parity[rank] &&
            (syndrome == least_syndrome[SYN_W*rank+:SYN_W]);

        always @(posedge clk) begin
          member_1_reg[TV*rank+vector] <= least_member;
          least_adds_1_reg[TV*rank+vector] <= least_member && !least_parity[rank];
        end
      end

      for (code = 0; code < HALF_CODES; code = code + 1) begin : g_code
        localparam [HALF_SYN_W-1:0] CODE = code;
        always @(posedge clk) begin
          syndrome_low_reg[HALF_CODES*vector+code]  <= syndrome[0+:HALF_SYN_W] == CODE;
          syndrome_high_reg[HALF_CODES*vector+code] <= syndrome[HALF_SYN_W+:HALF_SYN_W] == CODE;
        end
      end

      // The corrected position adds a flip unless it undid a test flip
      always @(posedge clk) begin
        error_position_1_reg[POS_W*vector+:POS_W] <= POSITION_OF[POS_W*syndrome+:POS_W];
        error_1_reg[vector] <= error;
        error_at_least_1_reg[LR*vector+:LR] <= at_least;
        error_adds_1_reg[vector] <= error && !(|at_least);
        member_1_reg[TV*LR+vector] <= parity_differs;
      end
    end
  endgenerate

  always @(posedge clk) begin
    least_position_1_reg <= least_position;
    least_magnitude_1_reg <= least_magnitude;
    least_hard_1_reg <= least_hard;
  end

  // Stage 2: the corrected position's R', the corrected-position slots and
  // the metric of the other flips
  reg [TV*MAG_W-1:0] error_magnitude_2_reg;
  reg [TV-1:0] error_hard_2_reg;
  reg [TV-1:0] error_shortened_2_reg;
  reg [TV-1:0] error_adds_2_reg;
  reg [TV*POS_W-1:0] error_position_2_reg;
  reg [TV-1:0] error_2_reg;
  reg [LR*POS_W-1:0] least_position_2_reg;
  reg [LR*MAG_W-1:0] least_magnitude_2_reg;
  reg [LR-1:0] least_hard_2_reg;
  reg [MAG_W-1:0] parity_magnitude_2_reg;
  reg parity_hard_2_reg;
  reg [SLOTS*TV-1:0] member_2_reg;
  reg [TV*METRIC_W-1:0] flip_metric_2_reg;

  genvar bit_position;
  generate
    for (vector = 0; vector < TV; vector = vector + 1) begin : g_vector
      wire [N-1:0] error_one_hot;
      wire [N*MAG_W-1:0] masked_magnitude;

      for (bit_position = 0; bit_position < N; bit_position = bit_position + 1) begin : g_position
        if (bit_position < HAMMING_N) begin : g_hamming
          localparam [SYN_W-1:0] CODE = SYNDROME_OF[SYN_W*bit_position+:SYN_W];
          assign error_one_hot[bit_position] =
              syndrome_low_reg[HALF_CODES*vector+CODE[0+:HALF_SYN_W]] &&
              syndrome_high_reg[HALF_CODES*vector+CODE[HALF_SYN_W+:HALF_SYN_W]];
        end else begin : g_parity
          assign error_one_hot[bit_position] = 1'b0;
        end
        assign masked_magnitude[MAG_W*bit_position+:MAG_W] = error_one_hot[bit_position] ?
            magnitude[MAG_W*bit_position+:MAG_W] : {MAG_W{1'b0}};
      end

      reg [MAG_W-1:0] error_magnitude;
      integer bit_index;
      always @(*) begin
        error_magnitude = {MAG_W{1'b0}};
        for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
          error_magnitude = error_magnitude | masked_magnitude[MAG_W*bit_index+:MAG_W];
        end
      end

      always @(posedge clk) begin
        error_magnitude_2_reg[MAG_W*vector+:MAG_W] <= error_magnitude;
        error_hard_2_reg[vector] <= |(error_one_hot & hard);
        error_shortened_2_reg[vector] <= |(error_one_hot & shortened);
      end
    end
  endgenerate

  wire [MAG_W-1:0] parity_magnitude = magnitude[MAG_W*(N-1)+:MAG_W];
  reg [SLOTS*TV-1:0] member;
  reg [TV*METRIC_W-1:0] flip_metric;
  reg [METRIC_W-1:0] metric;
  reg in_least;
  integer t;
  integer u;
  integer i;

  always @(*) begin
    member = {SLOTS * TV{1'b0}};
    member[0+:(LR+1)*TV] = member_1_reg;
    flip_metric = {TV * METRIC_W{1'b0}};
    for (t = 0; t < TV; t = t + 1) begin
      metric = member_1_reg[TV*LR+t] ? {{(METRIC_W - MAG_W) {1'b0}}, parity_magnitude} :
          {METRIC_W{1'b0}};
      for (i = 0; i < LR; i = i + 1) begin
        if (least_adds_1_reg[TV*i+t]) begin
          metric = metric + {{(METRIC_W - MAG_W) {1'b0}}, least_magnitude_1_reg[MAG_W*i+:MAG_W]};
        end
      end
      flip_metric[METRIC_W*t+:METRIC_W] = metric;

      // Corrected-position slots
      for (u = 0; u < TV; u = u + 1) begin
        in_least = 1'b0;
        for (i = 0; i < LR; i = i + 1) begin
          if (t[i] && error_at_least_1_reg[LR*u+i]) begin
            in_least = 1'b1;
          end
        end
        member[TV*(LR+1+u)+t] = error_1_reg[u] && (in_least ^ (error_1_reg[t] &&
            error_position_1_reg[POS_W*t+:POS_W] == error_position_1_reg[POS_W*u+:POS_W]));
      end
    end
  end

  always @(posedge clk) begin
    member_2_reg <= member;
    flip_metric_2_reg <= flip_metric;
    error_adds_2_reg <= error_adds_1_reg;
    error_position_2_reg <= error_position_1_reg;
    error_2_reg <= error_1_reg;
    least_position_2_reg <= least_position_1_reg;
    least_magnitude_2_reg <= least_magnitude_1_reg;
    least_hard_2_reg <= least_hard_1_reg;
    parity_magnitude_2_reg <= parity_magnitude;
    parity_hard_2_reg <= hard[N-1];
  end

  // Stage 3: metrics and survival
  reg [TV*METRIC_W-1:0] score;
  reg [METRIC_W-1:0] total;
  integer scored_vector;

  always @(*) begin
    for (scored_vector = 0; scored_vector < TV; scored_vector = scored_vector + 1) begin
      total = flip_metric_2_reg[METRIC_W*scored_vector+:METRIC_W];
      if (error_adds_2_reg[scored_vector]) begin
        total = total + {{(METRIC_W - MAG_W) {1'b0}},
            error_magnitude_2_reg[MAG_W*scored_vector+:MAG_W]};
      end
      score[METRIC_W*scored_vector+:METRIC_W] =
          (error_2_reg[scored_vector] && error_shortened_2_reg[scored_vector]) ? NO_METRIC : total;
    end
  end

  integer slot;
  always @(posedge clk) begin
    scored <= score;
    membership <= member_2_reg;
    for (slot = 0; slot < LR; slot = slot + 1) begin
      slot_exists[slot] <= 1'b1;
      slot_position[POS_W*slot+:POS_W] <= least_position_2_reg[POS_W*slot+:POS_W];
      slot_hard[slot] <= least_hard_2_reg[slot];
      slot_magnitude[MAG_W*slot+:MAG_W] <= least_magnitude_2_reg[MAG_W*slot+:MAG_W];
    end
    slot_exists[LR] <= 1'b1;
    slot_position[POS_W*LR+:POS_W] <= PARITY_POSITION;
    slot_hard[LR] <= parity_hard_2_reg;
    slot_magnitude[MAG_W*LR+:MAG_W] <= parity_magnitude_2_reg;
    for (slot = 0; slot < TV; slot = slot + 1) begin
      slot_exists[LR+1+slot] <= error_2_reg[slot];
      slot_position[POS_W*(LR+1+slot)+:POS_W] <= error_position_2_reg[POS_W*slot+:POS_W];
      slot_hard[LR+1+slot] <= error_hard_2_reg[slot];
      slot_magnitude[MAG_W*(LR+1+slot)+:MAG_W] <= error_magnitude_2_reg[MAG_W*slot+:MAG_W];
    end
  end

endmodule

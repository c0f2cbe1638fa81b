`include "tro_defs.vh"

// One row or column SISO unit: takes one line a cycle and returns its
// extrinsic values and decided word LATENCY cycles later. The soft input is
// read again from the array at the tap stage, where the line has rotated to
// the tap group, so the 64 magnitudes need not travel down the pipeline.
module tro_sd_siso (
    input wire clk,
    input wire rst_n,

    // Line in
    input wire                                  in_valid,
    input wire [                           5:0] in_line,
    input wire                                  in_columns,
    input wire [                           3:0] in_alpha,
    input wire [                           3:0] in_beta,
    input wire [`TRO_CODE_N*`TRO_CHANNEL_W-1:0] in_channel,
    input wire [    `TRO_CODE_N*`TRO_LLR_W-1:0] in_extrinsic,

    // The same line TAP_STAGE cycles later
    input wire [`TRO_CODE_N*`TRO_CHANNEL_W-1:0] tap_channel,
    input wire [    `TRO_CODE_N*`TRO_LLR_W-1:0] tap_extrinsic,

    // Result
    output wire                              out_valid,
    output wire [                       5:0] out_line,
    output wire                              out_none,
    output wire [`TRO_CODE_N*`TRO_LLR_W-1:0] out_extrinsic,
    output wire [           `TRO_CODE_N-1:0] out_decision
);

  localparam N = `TRO_CODE_N;
  localparam LR = `TRO_LR;
  localparam TV = `TRO_TEST_VECTORS;
  localparam SLOTS = LR + 1 + TV;
  localparam MAG_W = `TRO_CHANNEL_W;
  localparam SYN_W = `TRO_CODE_PARITY;
  localparam POS_W = 6;
  localparam KEY_W = MAG_W + 1;
  localparam ELEMENT_W = 1 + POS_W + KEY_W;
  localparam LATENCY = 15;
  localparam LEAST_STAGE = 6;
  localparam TAP_STAGE = 6;
  localparam SLOT_STAGES = 4;
  localparam HARD_STAGES = 7;
  localparam HAMMING_N = N - 1;

  // Syndrome of a single one at each position, zero at position 63
  function [N*SYN_W-1:0] syndrome_table;
    input integer unused;
    integer position;
    reg [SYN_W:0] remainder;
    begin
      syndrome_table = {N * SYN_W{1'b0}};
      remainder = 1;
      for (position = HAMMING_N - 1; position >= 0; position = position - 1) begin
        syndrome_table[SYN_W*position+:SYN_W] = remainder[SYN_W-1:0];
        remainder = remainder << 1;
        if (remainder[SYN_W]) begin
          remainder = remainder ^ `TRO_HAMMING_POLY;
        end
      end
    end
  endfunction

  localparam [N*SYN_W-1:0] SYNDROME_OF = syndrome_table(0);

  // Shortened positions of row or column `line`
  function [N-1:0] shortened_mask;
    input [5:0] line;
    input columns;
    integer position;
    begin
      shortened_mask = {N{1'b0}};
      for (position = 0; position < N; position = position + 1) begin
        if (columns) begin
          shortened_mask[position] = (position == `TRO_LAST_INFO_ROW) &&
              (line >= `TRO_LAST_ROW_FRAME_COLS) && (line < `TRO_CODE_K);
        end else begin
          shortened_mask[position] = (line == `TRO_LAST_INFO_ROW) &&
              (position >= `TRO_LAST_ROW_FRAME_COLS) && (position < `TRO_CODE_K);
        end
      end
    end
  endfunction

  // Control pipeline, index s holds the line in stage register s
  reg [LATENCY:1] valid_reg;
  reg [5:0] line_reg[1:LATENCY];
  reg [LATENCY-1:1] columns_reg;
  reg [3:0] beta_reg[1:LATENCY-1];
  reg [3:0] alpha_reg[1:TAP_STAGE];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    line_reg[1] <= in_line;
    columns_reg[1] <= in_columns;
    beta_reg[1] <= in_beta;
    alpha_reg[1] <= in_alpha;
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      line_reg[stage] <= line_reg[stage-1];
    end
    for (stage = 2; stage < LATENCY; stage = stage + 1) begin
      columns_reg[stage] <= columns_reg[stage-1];
      beta_reg[stage] <= beta_reg[stage-1];
    end
    for (stage = 2; stage <= TAP_STAGE; stage = stage + 1) begin
      alpha_reg[stage] <= alpha_reg[stage-1];
    end
  end

  // Stage 0: soft input
  wire [N*MAG_W-1:0] magnitude_0;
  wire [N-1:0] hard_0;
  reg [N*MAG_W-1:0] magnitude_1_reg;
  reg [N-1:0] hard_1_reg;

  tro_sd_soft_in u_soft_in (
      .channel  (in_channel),
      .extrinsic(in_extrinsic),
      .alpha    (in_alpha),
      .magnitude(magnitude_0),
      .hard     (hard_0)
  );

  always @(posedge clk) begin
    magnitude_1_reg <= magnitude_0;
    hard_1_reg <= hard_0;
  end

  // Stages 1 to 5: least reliable search, with the syndrome of Y beside it
  wire [LR*ELEMENT_W-1:0] least;

  tro_sd_least_reliable u_least_reliable (
      .clk      (clk),
      .magnitude(magnitude_1_reg),
      .hard     (hard_1_reg),
      .shortened(shortened_mask(line_reg[1], columns_reg[1])),
      .least    (least)
  );

  reg [SYN_W-1:0] hard_syndrome;
  integer hard_position;
  always @(*) begin
    hard_syndrome = {SYN_W{1'b0}};
    for (hard_position = 0; hard_position < HAMMING_N; hard_position = hard_position + 1) begin
      if (hard_1_reg[hard_position]) begin
        hard_syndrome = hard_syndrome ^ SYNDROME_OF[SYN_W*hard_position+:SYN_W];
      end
    end
  end

  reg [SYN_W-1:0] hard_syndrome_reg[2:LEAST_STAGE];
  reg [LEAST_STAGE:2] hard_parity_reg;

  always @(posedge clk) begin
    hard_syndrome_reg[2] <= hard_syndrome;
    hard_parity_reg[2]   <= ^hard_1_reg;
    for (stage = 3; stage <= LEAST_STAGE; stage = stage + 1) begin
      hard_syndrome_reg[stage] <= hard_syndrome_reg[stage-1];
      hard_parity_reg[stage]   <= hard_parity_reg[stage-1];
    end
  end

  // Stage 5: least reliable positions with their syndromes
  reg [LR*POS_W-1:0] least_position_reg;
  reg [LR*MAG_W-1:0] least_magnitude_reg;
  reg [LR-1:0] least_hard_reg;
  reg [LR*SYN_W-1:0] least_syndrome_reg;
  integer rank;

  always @(posedge clk) begin
    for (rank = 0; rank < LR; rank = rank + 1) begin
      least_position_reg[POS_W*rank+:POS_W] <= least[ELEMENT_W*rank+KEY_W+:POS_W];
      least_magnitude_reg[MAG_W*rank+:MAG_W] <= least[ELEMENT_W*rank+:MAG_W];
      least_hard_reg[rank] <= least[ELEMENT_W*rank+KEY_W+POS_W];
      least_syndrome_reg[SYN_W*rank+:SYN_W] <=
          SYNDROME_OF[SYN_W*least[ELEMENT_W*rank+KEY_W+:POS_W]+:SYN_W];
    end
  end

  // Stage 6: the tap, a cycle after the least reliable positions, because the
  // candidates need the line's own values from their second stage on
  wire [N*MAG_W-1:0] tap_magnitude;
  wire [N-1:0] tap_hard;

  tro_sd_soft_in u_tap_soft_in (
      .channel  (tap_channel),
      .extrinsic(tap_extrinsic),
      .alpha    (alpha_reg[TAP_STAGE]),
      .magnitude(tap_magnitude),
      .hard     (tap_hard)
  );

  reg [N*MAG_W-1:0] magnitude_7_reg;
  reg [N-1:0] hard_reg[TAP_STAGE+1:TAP_STAGE+HARD_STAGES+1];

  always @(posedge clk) begin
    magnitude_7_reg <= tap_magnitude;
    hard_reg[TAP_STAGE+1] <= tap_hard;
    for (stage = TAP_STAGE + 2; stage <= TAP_STAGE + HARD_STAGES + 1; stage = stage + 1) begin
      hard_reg[stage] <= hard_reg[stage-1];
    end
  end

  // Stages 6 to 8: candidates
  wire [TV*7-1:0] scored;
  wire [SLOTS-1:0] slot_exists;
  wire [SLOTS*POS_W-1:0] slot_position;
  wire [SLOTS-1:0] slot_hard;
  wire [SLOTS*MAG_W-1:0] slot_magnitude;
  wire [SLOTS*TV-1:0] membership;

  tro_sd_candidates u_candidates (
      .clk            (clk),
      .least_position (least_position_reg),
      .least_magnitude(least_magnitude_reg),
      .least_hard     (least_hard_reg),
      .least_syndrome (least_syndrome_reg),
      .hard_syndrome  (hard_syndrome_reg[LEAST_STAGE]),
      .hard_parity    (hard_parity_reg[LEAST_STAGE]),
      .magnitude      (magnitude_7_reg),
      .hard           (hard_reg[TAP_STAGE+1]),
      .shortened      (shortened_mask(line_reg[TAP_STAGE+1], columns_reg[TAP_STAGE+1])),
      .scored         (scored),
      .slot_exists    (slot_exists),
      .slot_position  (slot_position),
      .slot_hard      (slot_hard),
      .slot_magnitude (slot_magnitude),
      .membership     (membership)
  );

  // Stages 9 to 12: decided word and concurrent distances
  wire none;
  wire [SLOTS-1:0] member_best;
  wire [SLOTS*6-1:0] concurrent;

  tro_sd_choose u_choose (
      .clk        (clk),
      .scored     (scored),
      .membership (membership),
      .none       (none),
      .member_best(member_best),
      .concurrent (concurrent)
  );

  localparam SLOT_W = 1 + POS_W + 1 + MAG_W;
  reg [SLOTS*SLOT_W-1:0] slot_reg[1:SLOT_STAGES];
  reg none_14_reg;
  reg none_15_reg;

  always @(posedge clk) begin
    slot_reg[1] <= {slot_exists, slot_position, slot_hard, slot_magnitude};
    for (stage = 2; stage <= SLOT_STAGES; stage = stage + 1) begin
      slot_reg[stage] <= slot_reg[stage-1];
    end
    none_14_reg <= none;
    none_15_reg <= none_14_reg;
  end

  wire [SLOTS-1:0] delayed_exists;
  wire [SLOTS*POS_W-1:0] delayed_position;
  wire [SLOTS-1:0] delayed_hard;
  wire [SLOTS*MAG_W-1:0] delayed_magnitude;
  assign {delayed_exists, delayed_position, delayed_hard, delayed_magnitude} = slot_reg[SLOT_STAGES];

  // Stages 13 and 14: extrinsic values
  tro_sd_extrinsic u_extrinsic (
      .clk           (clk),
      .none          (none),
      .member_best   (member_best),
      .concurrent    (concurrent),
      .slot_exists   (delayed_exists),
      .slot_position (delayed_position),
      .slot_hard     (delayed_hard),
      .slot_magnitude(delayed_magnitude),
      .hard          (hard_reg[TAP_STAGE+HARD_STAGES+1]),
      .shortened     (shortened_mask(line_reg[LATENCY-1], columns_reg[LATENCY-1])),
      .beta          (beta_reg[LATENCY-1]),
      .extrinsic     (out_extrinsic),
      .decision      (out_decision)
  );

  assign out_valid = valid_reg[LATENCY];
  assign out_line  = line_reg[LATENCY];
  assign out_none  = none_15_reg;

endmodule

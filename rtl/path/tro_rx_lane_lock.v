`include "tro_defs.vh"

// Marker search and lock of one receive lane. The lane word is compared with
// the lane's marker pattern over two stages (clamped population counts of each
// half, then their sum), and the lock state machine runs on the second stage. A match
// opens a candidate phase of the shared word counter, and a second match at
// the same phase one marker period later locks the lane. The phase compares
// are made a cycle early against the counter's next value and registered.
module tro_rx_lane_lock #(
    parameter [`TRO_LANE_W-1:0] PATTERN = `TRO_AM_LANE0
) (
    input wire clk,
    input wire rst_n,
    input wire restart,
    input wire search,

    // Lane word in the input register
    input wire [`TRO_LANE_W-1:0] s1_word,

    // Second stage, word position in the marker period, its value in the
    // next cycle, and whether the two are equal
    input wire                     s2_valid,
    input wire [`TRO_AM_COUNT_W:0] word_count,
    input wire [`TRO_AM_COUNT_W:0] word_count_next,
    input wire                     word_count_same,

    output wire locked,
    output wire marker_event,
    output wire lock_drop
);

  localparam GROUPS = 4;
  localparam GROUP_W = `TRO_LANE_W / GROUPS;
  localparam GROUP_COUNT_W = 6;
  localparam HALVES = 2;
  localparam HALF_SUM_W = 7;
  // A half count above the match limit already decides the compare, so each
  // half is clamped to the limit plus one before it is registered
  localparam CLAMP_W = 4;
  localparam [CLAMP_W-1:0] CLAMP_MAX = `TRO_AM_MATCH_MAX + 1;
  localparam SUM_W = CLAMP_W + 1;
  localparam PHASE_W = `TRO_AM_COUNT_W + 1;
  localparam MISS_W = 2;
  localparam LAST_MISS = `TRO_AM_LOSS_MISSES - 1;

  // Two candidates are kept, so a stray match in the data while searching
  // does not push out the real marker. A third match inside one period is
  // dropped.
  localparam CANDIDATES = 2;

  // Population count of 32 bits as an adder tree
  function [GROUP_COUNT_W-1:0] popcount32;
    input [GROUP_W-1:0] bits;
    reg [2*16-1:0] level2;
    reg [3*8-1:0] level3;
    reg [4*4-1:0] level4;
    reg [5*2-1:0] level5;
    integer index;
    begin
      for (index = 0; index < 16; index = index + 1) begin
        level2[2*index+:2] = {1'b0, bits[2*index]} + {1'b0, bits[2*index+1]};
      end
      for (index = 0; index < 8; index = index + 1) begin
        level3[3*index+:3] = {1'b0, level2[4*index+:2]} + {1'b0, level2[4*index+2+:2]};
      end
      for (index = 0; index < 4; index = index + 1) begin
        level4[4*index+:4] = {1'b0, level3[6*index+:3]} + {1'b0, level3[6*index+3+:3]};
      end
      for (index = 0; index < 2; index = index + 1) begin
        level5[5*index+:5] = {1'b0, level4[8*index+:4]} + {1'b0, level4[8*index+4+:4]};
      end
      popcount32 = {1'b0, level5[4:0]} + {1'b0, level5[9:5]};
    end
  endfunction

  // Stage 1: counts of differing bits per half lane, clamped
  wire [`TRO_LANE_W-1:0] difference = s1_word ^ PATTERN;
  reg [HALVES*CLAMP_W-1:0] half_reg;
  reg [HALVES*CLAMP_W-1:0] half_next;
  reg [HALF_SUM_W-1:0] half_count;
  integer half;
  always @(*) begin
    for (half = 0; half < HALVES; half = half + 1) begin
      half_count = {1'b0, popcount32(difference[(2*half)*GROUP_W+:GROUP_W])} +
          {1'b0, popcount32(difference[(2*half+1)*GROUP_W+:GROUP_W])};
      half_next[half*CLAMP_W+:CLAMP_W] = (half_count > {3'b000, CLAMP_MAX}) ? CLAMP_MAX :
          half_count[CLAMP_W-1:0];
    end
  end

  always @(posedge clk) begin
    half_reg <= half_next;
  end

  // Stage 2: total and match
  wire [SUM_W-1:0] distance = {1'b0, half_reg[0+:CLAMP_W]} + {1'b0, half_reg[CLAMP_W+:CLAMP_W]};
  wire match = distance <= `TRO_AM_MATCH_MAX;

  // Lock state
  reg locked_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [MISS_W-1:0] miss_reg;
  reg [CANDIDATES-1:0] candidate_valid_reg;
  reg [CANDIDATES*PHASE_W-1:0] candidate_phase_reg;

  // Phase compares, registered. Each flag equals word_count against its
  // phase in every cycle, as both are compared at their next values.
  reg at_phase_reg;
  reg [CANDIDATES-1:0] candidate_at_reg;

  wire expected = s2_valid && locked_reg && at_phase_reg;
  wire miss_limit = miss_reg == LAST_MISS[MISS_W-1:0];

  reg [CANDIDATES-1:0] candidate_hit;
  reg [CANDIDATES-1:0] candidate_kept;
  reg [CANDIDATES-1:0] candidate_store;
  reg slot_taken;
  integer slot;
  always @(*) begin
    for (slot = 0; slot < CANDIDATES; slot = slot + 1) begin
      candidate_hit[slot] = candidate_valid_reg[slot] && candidate_at_reg[slot];
    end
    candidate_kept = candidate_valid_reg & ~candidate_hit;

    // First free slot takes a new match
    candidate_store = {CANDIDATES{1'b0}};
    slot_taken = 1'b0;
    for (slot = 0; slot < CANDIDATES; slot = slot + 1) begin
      if (!candidate_kept[slot] && !slot_taken) begin
        candidate_store[slot] = 1'b1;
        slot_taken = 1'b1;
      end
    end
  end

  wire acquire = s2_valid && !locked_reg && match && |candidate_hit;
  wire record = s2_valid && !locked_reg && match && !(|candidate_hit);

  assign lock_drop = expected && !match && miss_limit;
  assign marker_event = acquire || (expected && !lock_drop);

  always @(posedge clk) begin
    if (!rst_n || restart || search) begin
      locked_reg          <= 1'b0;
      miss_reg            <= {MISS_W{1'b0}};
      candidate_valid_reg <= {CANDIDATES{1'b0}};
    end else if (s2_valid) begin
      if (locked_reg) begin
        if (lock_drop) begin
          locked_reg <= 1'b0;
          miss_reg   <= {MISS_W{1'b0}};
        end else if (expected) begin
          miss_reg <= match ? {MISS_W{1'b0}} : miss_reg + 1'b1;
        end
      end else if (acquire) begin
        locked_reg          <= 1'b1;
        candidate_valid_reg <= {CANDIDATES{1'b0}};
      end else if (record) begin
        candidate_valid_reg <= candidate_kept | candidate_store;
      end else begin
        candidate_valid_reg <= candidate_kept;
      end
    end
  end

  // Phases and their compare flags need no reset, the valid bits guard them
  always @(posedge clk) begin
    if (acquire) begin
      phase_reg <= word_count;
      at_phase_reg <= word_count_same;
    end else begin
      at_phase_reg <= (word_count_next == phase_reg);
    end
    for (slot = 0; slot < CANDIDATES; slot = slot + 1) begin
      if (record && candidate_store[slot]) begin
        candidate_phase_reg[slot*PHASE_W+:PHASE_W] <= word_count;
        candidate_at_reg[slot] <= word_count_same;
      end else begin
        candidate_at_reg[slot] <= (word_count_next == candidate_phase_reg[slot*PHASE_W+:PHASE_W]);
      end
    end
  end

  assign locked = locked_reg;

endmodule

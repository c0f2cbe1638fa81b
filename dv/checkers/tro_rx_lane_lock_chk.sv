`include "tro_defs.vh"

// Lane lock phase flags against the compares they stand for
module tro_rx_lane_lock_chk #(
    parameter int Candidates = 2
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      restart,
    input logic [                 `TRO_AM_COUNT_W:0] word_count,
    input logic                                      locked,
    input logic [                 `TRO_AM_COUNT_W:0] phase,
    input logic                                      at_phase,
    input logic [                    Candidates-1:0] candidate_valid,
    input logic [Candidates*(`TRO_AM_COUNT_W+1)-1:0] candidate_phase,
    input logic [                    Candidates-1:0] candidate_at
);

  localparam int PhaseW = `TRO_AM_COUNT_W + 1;

  wire active = rst_n && !restart;

  // The phase flag is read only while the lane is locked
  a_phase_flag :
  assert property (@(posedge clk) active && locked |-> at_phase == (word_count == phase))
  else $error("tro_rx_lane_lock: phase flag %0d, word %0d, phase %0d", at_phase, word_count, phase);

  // A candidate's flag is read only while the candidate is valid
  for (genvar slot = 0; slot < Candidates; slot++) begin : g_candidate
    a_candidate_flag :
    assert property (@(posedge clk) active && candidate_valid[slot] |->
        candidate_at[slot] == (word_count == candidate_phase[slot*PhaseW+:PhaseW]))
    else
      $error(
          "tro_rx_lane_lock: candidate %0d flag %0d, word %0d", slot, candidate_at[slot], word_count
      );
  end

endmodule

bind tro_rx_lane_lock tro_rx_lane_lock_chk #(
    .Candidates(CANDIDATES)
) u_tro_rx_lane_lock_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .restart        (restart),
    .word_count     (word_count),
    .locked         (locked_reg),
    .phase          (phase_reg),
    .at_phase       (at_phase_reg),
    .candidate_valid(candidate_valid_reg),
    .candidate_phase(candidate_phase_reg),
    .candidate_at   (candidate_at_reg)
);

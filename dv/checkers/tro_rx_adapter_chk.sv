`include "tro_defs.vh"

// Receive adapter protocol checks
module tro_rx_adapter_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       restart,
    input logic                       m_blk_valid,
    input logic [`TRO_BEAT_IDX_W-1:0] m_blk_beat,
    input logic                       m_blk_abort,
    input logic [     `TRO_LANES-1:0] lane_lock,
    input logic                       lock,
    input logic                       lock_lost,
    input logic                       deskew_error,

    // Registered marker compare
    input logic [`TRO_AM_COUNT_W:0] word_count,
    input logic [`TRO_AM_COUNT_W:0] ref_phase,
    input logic                     at_ref_marker,
    input logic                     path_locked
);

  // Properties guard on sampled reset and restart rather than disable iff,
  // whose condition is not sampled and misses the cycle that ends a restart
  wire active = rst_n && !restart;

  // Next beat expected in the current block
  logic [`TRO_BEAT_IDX_W-1:0] expected_beat;
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      expected_beat <= '0;
    end else if (m_blk_abort) begin
      expected_beat <= '0;
    end else if (m_blk_valid) begin
      expected_beat <= m_blk_beat + 1'b1;
    end
  end

  // Idle in reset and restart
  a_idle_in_restart :
  assert property (@(posedge clk) (!rst_n || restart) |->
      !m_blk_valid && !m_blk_abort && !lock && !lock_lost && !deskew_error && lane_lock == '0);

  // Beat order
  a_beat_order :
  assert property (@(posedge clk) active && m_blk_valid |-> m_blk_beat == expected_beat);

  a_beat_known :
  assert property (@(posedge clk) active && m_blk_valid |-> !$isunknown(m_blk_beat));

  // Delivery only while locked
  a_valid_locked :
  assert property (@(posedge clk) active && m_blk_valid |-> lock);

  a_lock_lanes :
  assert property (@(posedge clk) active && lock |-> &lane_lock);

  // A block that loses lock half-way is aborted, a whole one is not
  a_abort_inside_block :
  assert property (@(posedge clk)
      active && m_blk_abort |-> !m_blk_valid && expected_beat != '0 && lock_lost);

  a_lock_fall_aborts :
  assert property (@(posedge clk) active && lock_lost && expected_beat != '0 |-> m_blk_abort);

  a_lock_lost_pulse :
  assert property (@(posedge clk) active && lock_lost |-> !lock && $past(active && lock));

  a_lock_fall_reported :
  assert property (@(posedge clk) active && $past(active && lock) && !lock |-> lock_lost);

  a_deskew_error_unlocked :
  assert property (@(posedge clk) active && deskew_error |-> !lock);

  // The marker flag stands for the counter compare while the path is locked
  a_ref_marker_flag :
  assert property (@(posedge clk) active && path_locked |-> at_ref_marker == (word_count == ref_phase))
  else
    $error(
        "tro_rx_adapter: marker flag %0d, word %0d, marker phase %0d",
        at_ref_marker,
        word_count,
        ref_phase
    );

endmodule

bind tro_rx_adapter tro_rx_adapter_chk u_tro_rx_adapter_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (restart),
    .m_blk_valid  (m_blk_valid),
    .m_blk_beat   (m_blk_beat),
    .m_blk_abort  (m_blk_abort),
    .lane_lock    (lane_lock),
    .lock         (lock),
    .lock_lost    (lock_lost),
    .deskew_error (deskew_error),
    .word_count   (word_count_reg),
    .ref_phase    (ref_phase_reg),
    .at_ref_marker(at_ref_marker_reg),
    .path_locked  (path_locked_reg)
);

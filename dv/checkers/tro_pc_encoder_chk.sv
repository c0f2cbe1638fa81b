`include "tro_defs.vh"

// Product-code encoder handshake, beat order and marker spacing checks
module tro_pc_encoder_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         restart,
    input logic                         s_frame_valid,
    input logic                         s_frame_ready,
    input logic [  `TRO_BEAT_IDX_W-1:0] s_frame_beat,
    input logic [`TRO_FRAME_BEAT_W-1:0] s_frame_data,
    input logic                         m_tx_valid,
    input logic                         m_tx_ready,
    input logic [      `TRO_BEAT_W-1:0] m_tx_data
);

  localparam logic [`TRO_BEAT_W-1:0] MARKER_BEAT = {
    `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
  };
  localparam int PERIOD = `TRO_AM_DATA_BEATS + 1;

  // Properties guard on sampled reset and restart rather than disable iff,
  // whose condition is not sampled and misses the cycle that ends a restart
  wire                               active = rst_n && !restart;
  wire                               frame_take = s_frame_valid && s_frame_ready;
  wire                               tx_take = m_tx_valid && m_tx_ready;

  // Next frame beat and transmit position in the marker period
  logic        [`TRO_BEAT_IDX_W-1:0] expected_frame_beat;
  int unsigned                       tx_position;
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      expected_frame_beat <= '0;
      tx_position         <= 0;
    end else begin
      if (frame_take) expected_frame_beat <= s_frame_beat + 1'b1;
      if (tx_take) tx_position <= (tx_position == PERIOD - 1) ? 0 : tx_position + 1;
    end
  end

  // Idle in reset and restart
  a_idle_in_restart :
  assert property (@(posedge clk) (!rst_n || restart) |-> !m_tx_valid && !s_frame_ready);

  // Transmit handshake
  a_tx_valid_held :
  assert property (@(posedge clk) active && m_tx_valid && !m_tx_ready |=> !active || m_tx_valid);

  a_tx_data_stable :
  assert property (@(posedge clk) active && m_tx_valid && !m_tx_ready |=> !active || $stable(
      m_tx_data
  ));

  a_tx_data_known :
  assert property (@(posedge clk) active && m_tx_valid |-> !$isunknown(m_tx_data));

  // Frame handshake, kept by link transmit
  a_frame_valid_held :
  assert property (@(posedge clk)
      active && s_frame_valid && !s_frame_ready |=> !active || s_frame_valid);

  a_frame_data_stable :
  assert property (@(posedge clk) active && s_frame_valid && !s_frame_ready |=> !active || ($stable(
      s_frame_beat
  ) && $stable(
      s_frame_data
  )));

  a_frame_beat_order :
  assert property (@(posedge clk) active && frame_take |-> s_frame_beat == expected_frame_beat);

  // A marker opens every period of 1,025 beats. No marker lane word is a
  // Hamming codeword pair, so a data beat never equals the marker beat.
  a_marker_position :
  assert property (@(posedge clk)
      active && m_tx_valid |-> (m_tx_data == MARKER_BEAT) == (tx_position == 0));

  a_marker_without_wait :
  assert property (@(posedge clk)
      active && tx_take && tx_position == PERIOD - 1 |=> !active || m_tx_valid);

endmodule

bind tro_pc_encoder tro_pc_encoder_chk u_tro_pc_encoder_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (restart),
    .s_frame_valid(s_frame_valid),
    .s_frame_ready(s_frame_ready),
    .s_frame_beat (s_frame_beat),
    .s_frame_data (s_frame_data),
    .m_tx_valid   (m_tx_valid),
    .m_tx_ready   (m_tx_ready),
    .m_tx_data    (m_tx_data)
);

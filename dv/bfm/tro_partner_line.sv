// One path direction between two ends: random bit errors into the PHY lane model

`include "tro_defs.vh"

module tro_partner_line (
    input logic clk,

    input  logic                   s_tx_valid,
    output logic                   s_tx_ready,
    input  logic [`TRO_BEAT_W-1:0] s_tx_data,

    output logic                       m_rx_valid,
    output logic [    `TRO_BEAT_W-1:0] m_rx_data,
    output logic [`TRO_BEAT_REL_W-1:0] m_rx_rel
);

  localparam int LOW_RELIABILITY_MAX = 2;

  // Raw bit error rate, and the flipped bits so far
  real bit_error_rate = 0.0;
  longint bit_errors = 0;
  longint beats = 0;

  localparam logic [`TRO_BEAT_W-1:0] MARKER_BEAT = {
    `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
  };

  // A muted line zeroes every beat but the markers, so the receiver keeps
  // lock and no block passes its flit check
  bit mute = 1'b0;

  // Marker beats still to be damaged, and the lane bits flipped in each. The
  // whole lane word is inverted, far past the 8 bits a match allows, while the
  // data beats stay as they are.
  int damaged_markers = 0;
  logic [`TRO_BEAT_W-1:0] marker_damage = '0;
  logic marker_damaged;

  logic [`TRO_BEAT_W-1:0] flip;
  logic [`TRO_BEAT_W-1:0] line_flip;
  logic [`TRO_BEAT_REL_W-1:0] rel;
  int beat_index = 0;
  longint bits_to_next_error = -1;
  int done_index;

  tro_phy_lane_bfm u_lanes (
      .clk            (clk),
      .s_tx_valid     (s_tx_valid),
      .s_tx_ready     (s_tx_ready),
      .s_tx_data      (s_tx_data),
      .s_tx_flip      (line_flip),
      .s_tx_rel       (rel),
      .s_tx_index     (beat_index),
      .m_rx_valid     (m_rx_valid),
      .m_rx_data      (m_rx_data),
      .m_rx_rel       (m_rx_rel),
      .m_rx_done_index(done_index),
      .m_rx_lane_index()
  );

  // Geometric gap to the next error, so a clean beat costs no draws
  function automatic longint next_gap();
    real uniform;
    if (bit_error_rate <= 0.0) return -1;
    uniform = (real'($urandom) + 1.0) / 4294967296.0;
    return longint'($floor($ln(uniform) / $ln(1.0 - bit_error_rate)));
  endfunction

  task automatic set_ber(input real rate);
    bit_error_rate = rate;
    bits_to_next_error = next_gap();
  endtask

  task automatic set_skews(input int skew0, input int skew1, input int skew2, input int skew3);
    u_lanes.set_skews(skew0, skew1, skew2, skew3);
  endtask

  task automatic damage_markers(input int lane, input int count);
    marker_damage = '0;
    marker_damage[lane*`TRO_LANE_W+:`TRO_LANE_W] = '1;
    damaged_markers = count;
  endtask

  task automatic set_rates(input int valid_permille, input int ready_permille);
    u_lanes.valid_permille = valid_permille;
    u_lanes.ready_permille = ready_permille;
  endtask

  // Noise for the next beat the lane model takes
  task automatic draw_noise();
    logic [`TRO_BEAT_W-1:0] next_flip;
    logic [`TRO_BEAT_REL_W-1:0] next_rel;
    longint position;
    next_flip = '0;
    next_rel  = '1;
    position  = 0;
    while (bits_to_next_error >= 0 && position + bits_to_next_error < longint'(`TRO_BEAT_W)) begin
      position += bits_to_next_error;
      next_flip[int'(position)] = 1'b1;
      next_rel[int'(position)*`TRO_REL_W+:`TRO_REL_W] = `TRO_REL_W'($urandom % (LOW_RELIABILITY_MAX + 1));
      bit_errors++;
      position++;
      bits_to_next_error = next_gap();
    end
    if (bits_to_next_error >= 0) bits_to_next_error -= longint'(`TRO_BEAT_W) - position;
    flip <= next_flip;
    rel  <= next_rel;
  endtask

  assign marker_damaged = s_tx_data == MARKER_BEAT && damaged_markers > 0;
  assign line_flip = mute && s_tx_data != MARKER_BEAT ? s_tx_data :
      marker_damaged ? flip ^ marker_damage : flip;

  initial begin
    flip = '0;
    rel  = '1;
  end

  always @(posedge clk) begin
    if (s_tx_valid && s_tx_ready) begin
      beats++;
      beat_index <= beat_index + 1;
      if (marker_damaged) damaged_markers--;
      draw_noise();
    end
  end

endmodule

// PHY lane model: noisy soft bits, per-lane skew, valid gaps

`include "tro_defs.vh"

module tro_phy_lane_bfm #(
    parameter int QUEUE_LIMIT = 48
) (
    input logic clk,

    // Transmitted beats with the noise to apply
    input  logic                       s_tx_valid,
    output logic                       s_tx_ready,
    input  logic [    `TRO_BEAT_W-1:0] s_tx_data,
    input  logic [    `TRO_BEAT_W-1:0] s_tx_flip,
    input  logic [`TRO_BEAT_REL_W-1:0] s_tx_rel,
    input  int                         s_tx_index,

    // Received beats
    output logic                       m_rx_valid,
    output logic [    `TRO_BEAT_W-1:0] m_rx_data,
    output logic [`TRO_BEAT_REL_W-1:0] m_rx_rel,
    output int                         m_rx_done_index,

    // Stream index of the word each lane delivered, -1 for filler
    output logic [`TRO_LANES*32-1:0] m_rx_lane_index
);

  localparam int INDEX_W = 32;
  localparam int WORD_W = INDEX_W + `TRO_LANE_REL_W + `TRO_LANE_W;
  localparam int FILLER = -1;

  int valid_permille = 1000;
  int ready_permille = 1000;
  int skew[`TRO_LANES];

  logic [WORD_W-1:0] lane0_queue[$];
  logic [WORD_W-1:0] lane1_queue[$];
  logic [WORD_W-1:0] lane2_queue[$];
  logic [WORD_W-1:0] lane3_queue[$];

  // Last word each lane delivered, and words still to drop from a lane
  logic [WORD_W-1:0] last_word[`TRO_LANES];
  int drop_pending[`TRO_LANES];

  function automatic bit chance(input int permille);
    return ($urandom % 1000) < permille;
  endfunction

  function automatic logic [WORD_W-1:0] filler_word();
    logic [WORD_W-1:0] word;
    for (int i = 0; i < WORD_W; i += 32) word[i+:32] = $urandom;
    word[WORD_W-1-:INDEX_W] = FILLER;
    return word;
  endfunction

  task automatic push_lane(input int lane, input logic [WORD_W-1:0] word);
    if (drop_pending[lane] > 0) begin
      drop_pending[lane]--;
      return;
    end
    case (lane)
      0: lane0_queue.push_back(word);
      1: lane1_queue.push_back(word);
      2: lane2_queue.push_back(word);
      default: lane3_queue.push_back(word);
    endcase
  endtask

  function automatic int queue_depth();
    int depth;
    depth = lane0_queue.size();
    if (lane1_queue.size() > depth) depth = lane1_queue.size();
    if (lane2_queue.size() > depth) depth = lane2_queue.size();
    if (lane3_queue.size() > depth) depth = lane3_queue.size();
    return depth;
  endfunction

  function automatic int lane_depth(input int lane);
    case (lane)
      0: return lane0_queue.size();
      1: return lane1_queue.size();
      2: return lane2_queue.size();
      default: return lane3_queue.size();
    endcase
  endfunction

  // A slip changes one lane's skew by a word while the stream runs. A
  // duplicate delivers the lane's last word again and a drop loses its next
  // word. The lane is out of step from the stream index returned.
  task automatic slip_lane(input int lane, input bit duplicate, output int first_index);
    first_index = int'(last_word[lane][WORD_W-1-:INDEX_W]) + 1;
    if (duplicate) begin
      case (lane)
        0: lane0_queue.push_front(last_word[lane]);
        1: lane1_queue.push_front(last_word[lane]);
        2: lane2_queue.push_front(last_word[lane]);
        default: lane3_queue.push_front(last_word[lane]);
      endcase
    end else if (lane_depth(lane) != 0) begin
      case (lane)
        0: lane0_queue.delete(0);
        1: lane1_queue.delete(0);
        2: lane2_queue.delete(0);
        default: lane3_queue.delete(0);
      endcase
    end else begin
      drop_pending[lane]++;
    end
  endtask

  // Empties the lanes and sets each lane's skew with filler words
  task automatic set_skews(input int skew0, input int skew1, input int skew2, input int skew3);
    for (int lane = 0; lane < `TRO_LANES; lane++) drop_pending[lane] = 0;
    lane0_queue.delete();
    lane1_queue.delete();
    lane2_queue.delete();
    lane3_queue.delete();
    skew[0] = skew0;
    skew[1] = skew1;
    skew[2] = skew2;
    skew[3] = skew3;
    for (int lane = 0; lane < `TRO_LANES; lane++)
      for (int i = 0; i < skew[lane]; i++) push_lane(lane, filler_word());
  endtask

  initial begin
    s_tx_ready = 1'b0;
    m_rx_valid = 1'b0;
    m_rx_data = '0;
    m_rx_rel = '0;
    m_rx_done_index = FILLER;
    m_rx_lane_index = {`TRO_LANES{32'(FILLER)}};
    for (int lane = 0; lane < `TRO_LANES; lane++) begin
      last_word[lane] = filler_word();
      drop_pending[lane] = 0;
    end
  end

  always @(posedge clk) begin
    logic [WORD_W-1:0] word[`TRO_LANES];
    int done_index;

    // Accept a transmitted beat
    if (s_tx_valid && s_tx_ready) begin
      for (int lane = 0; lane < `TRO_LANES; lane++)
      push_lane(lane, {
                s_tx_index,
                s_tx_rel[lane*`TRO_LANE_REL_W+:`TRO_LANE_REL_W],
                s_tx_data[lane*`TRO_LANE_W+:`TRO_LANE_W] ^ s_tx_flip[lane*`TRO_LANE_W+:`TRO_LANE_W]
                });
    end

    // Deliver one word per lane, never a partial beat
    m_rx_valid <= 1'b0;
    if (lane0_queue.size() != 0 && lane1_queue.size() != 0 && lane2_queue.size() != 0
        && lane3_queue.size() != 0 && chance(
            valid_permille
        )) begin
      word[0] = lane0_queue.pop_front();
      word[1] = lane1_queue.pop_front();
      word[2] = lane2_queue.pop_front();
      word[3] = lane3_queue.pop_front();
      done_index = int'(word[0][WORD_W-1-:INDEX_W]);
      for (int lane = 0; lane < `TRO_LANES; lane++) begin
        last_word[lane] = word[lane];
        m_rx_lane_index[lane*32+:32] <= word[lane][WORD_W-1-:INDEX_W];
        if (int'(word[lane][WORD_W-1-:INDEX_W]) < done_index)
          done_index = int'(word[lane][WORD_W-1-:INDEX_W]);
        m_rx_data[lane*`TRO_LANE_W+:`TRO_LANE_W] <= word[lane][`TRO_LANE_W-1:0];
        m_rx_rel[lane*`TRO_LANE_REL_W+:`TRO_LANE_REL_W] <= word[lane][`TRO_LANE_W+:`TRO_LANE_REL_W];
      end
      m_rx_valid <= 1'b1;
      m_rx_done_index <= done_index;
    end else begin
      // Junk data in a gap
      for (int i = 0; i < `TRO_BEAT_W; i += 32) m_rx_data[i+:32] <= $urandom;
    end

    s_tx_ready <= chance(ready_permille) && queue_depth() < QUEUE_LIMIT;
  end

endmodule

// Fast-path latency: last beat of a data block at s_rx to the first beat of the same flit at m_tx

`include "tro_defs.vh"

// Blocks are found by exact marker matches, so the monitor needs clean,
// deskewed lines at s_rx. A flit is known by the tag at the start of its
// payload, which sits in beat 0 of its block.
module tro_fast_path_mon #(
    parameter int PATHS = `TRO_PATHS
) (
    input logic clk,
    input logic rst_n,

    input logic [          PATHS-1:0] s_rx_valid,
    input logic [PATHS*`TRO_BEAT_W-1:0] s_rx_data,

    input logic [          PATHS-1:0] m_tx_valid,
    input logic [          PATHS-1:0] m_tx_ready,
    input logic [PATHS*`TRO_BEAT_W-1:0] m_tx_data
);

  localparam int BEATS = `TRO_BLOCK_BEATS;
  localparam int PERIOD_DATA = `TRO_AM_DATA_BEATS;
  localparam int UNSYNCED = -1;
  localparam int ON_MARKER = BEATS;
  localparam int PHASES = BEATS + 1;
  localparam logic [7:0] TAG_MAGIC = 8'hc5;
  localparam logic [`TRO_BEAT_W-1:0] MARKER_BEAT = {
    `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
  };

  bit enable = 1'b0;

  // Results
  int samples;
  int worst;
  longint total;
  int worst_of_phase[PHASES];
  int samples_of_phase[PHASES];
  int tx_data_blocks[PATHS];
  int tx_other_blocks[PATHS];

  longint cycle;
  int rx_position[PATHS];
  int tx_position[PATHS];
  longint rx_key[PATHS];
  bit rx_key_valid[PATHS];
  longint arrived_at[longint];
  int phase_at_arrival[longint][PATHS];

  // Frame bits 0 to 455 from beat 0 of a block: row r, column c is bit 64r+c
  function automatic bit flit_key(input logic [`TRO_BEAT_W-1:0] beat, output longint key);
    logic [`TRO_FRAME_BEAT_W-1:0] bits;
    logic [`TRO_FRAME_BEAT_W-`TRO_HDR_W-1:0] payload;
    for (int r = 0; r < `TRO_ROWS_PER_BEAT; r++)
    for (int c = 0; c < `TRO_CODE_K; c++)
    bits[`TRO_CODE_K*r+c] = beat[`TRO_ROW_W*r+c];
    payload = bits[`TRO_FRAME_BEAT_W-1:`TRO_HDR_W];
    key = {
      16'(payload[15:8]), 8'(payload[16]), 8'(payload[23:20]), payload[95:64]
    };
    return bits[1:0] == `TRO_KIND_DATA && payload[7:0] == TAG_MAGIC;
  endfunction

  function automatic int phase_of(input int position);
    if (position == UNSYNCED) return ON_MARKER;
    return position % BEATS;
  endfunction

  task automatic clear();
    samples = 0;
    worst = 0;
    total = 0;
    for (int i = 0; i < PHASES; i++) begin
      worst_of_phase[i]   = 0;
      samples_of_phase[i] = 0;
    end
    arrived_at.delete();
    phase_at_arrival.delete();
    for (int p = 0; p < PATHS; p++) begin
      tx_data_blocks[p]  = 0;
      tx_other_blocks[p] = 0;
    end
  endtask

  initial clear();

  // Position counts data beats after the last marker, UNSYNCED before one
  always @(posedge clk) begin
    logic [`TRO_BEAT_W-1:0] beat;
    longint key;
    int latency;
    int phase;

    if (!rst_n) begin
      cycle = 0;
      for (int p = 0; p < PATHS; p++) begin
        rx_position[p] = UNSYNCED;
        tx_position[p] = UNSYNCED;
        rx_key_valid[p] = 1'b0;
      end
    end else begin
      cycle++;

      // Arrivals
      for (int p = 0; p < PATHS; p++) begin
        if (!s_rx_valid[p]) continue;
        beat = s_rx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W];
        if (beat == MARKER_BEAT) begin
          rx_position[p] = 0;
          continue;
        end
        if (rx_position[p] == UNSYNCED) continue;
        if (rx_position[p] % BEATS == 0) rx_key_valid[p] = flit_key(beat, rx_key[p]);
        if (rx_position[p] % BEATS == BEATS - 1 && rx_key_valid[p] && enable &&
            !arrived_at.exists(rx_key[p])) begin
          arrived_at[rx_key[p]] = cycle;
          for (int q = 0; q < PATHS; q++)
            phase_at_arrival[rx_key[p]][q] = m_tx_valid[q] ? phase_of(tx_position[q]) : ON_MARKER;
        end
        rx_position[p]++;
        if (rx_position[p] == PERIOD_DATA) rx_position[p] = UNSYNCED;
      end

      // Departures
      for (int p = 0; p < PATHS; p++) begin
        if (!(m_tx_valid[p] && m_tx_ready[p])) continue;
        beat = m_tx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W];
        if (beat == MARKER_BEAT) begin
          tx_position[p] = 0;
          continue;
        end
        if (tx_position[p] == UNSYNCED) continue;
        if (tx_position[p] % BEATS == 0) begin
          if (flit_key(beat, key)) tx_data_blocks[p]++;
          else tx_other_blocks[p]++;
        end
        if (tx_position[p] % BEATS == 0 && flit_key(beat, key) && arrived_at.exists(key)) begin
          latency = int'(cycle - arrived_at[key]);
          phase = phase_at_arrival[key][p];
          samples++;
          total += longint'(latency);
          if (latency > worst) worst = latency;
          samples_of_phase[phase]++;
          if (latency > worst_of_phase[phase]) worst_of_phase[phase] = latency;
          arrived_at.delete(key);
          phase_at_arrival.delete(key);
        end
        tx_position[p]++;
        if (tx_position[p] == PERIOD_DATA) tx_position[p] = UNSYNCED;
      end
    end
  end

endmodule

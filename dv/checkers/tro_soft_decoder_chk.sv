`include "tro_defs.vh"
`include "tro_bench.svh"

// Assertions of the soft decoder's ports
module tro_soft_decoder_chk #(
    parameter int MAX_DECODE = 256 + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_load_valid,
    input logic                         s_load_ready,
    input logic [  `TRO_BEAT_IDX_W-1:0] s_load_beat,
    input logic [      `TRO_HOLD_W-1:0] s_load_data,
    input logic [  `TRO_SOFT_TAG_W-1:0] s_load_tag,
    input logic                         m_out_valid,
    input logic                         m_out_ready,
    input logic [  `TRO_BEAT_IDX_W-1:0] m_out_beat,
    input logic [`TRO_FRAME_BEAT_W-1:0] m_out_data,
    input logic [  `TRO_SOFT_TAG_W-1:0] m_out_tag,
    input logic                         m_out_ok,
    input logic [                  3:0] m_out_half_iterations,
    input logic                         busy
);

  localparam int N = `TRO_CODE_N;
  localparam int K = `TRO_CODE_K;
  localparam int ROWS = `TRO_ROWS_PER_BEAT;
  localparam int BEATS = `TRO_BLOCK_BEATS;
  localparam int CHECK_W = `TRO_SYND_W;
  localparam int FRAME_W = `TRO_FRAME_BEAT_W;
  localparam int LAST_W = `TRO_FRAME_LAST_BEAT_W;
  localparam logic [`TRO_BEAT_IDX_W-1:0] LAST_BEAT = `TRO_BEAT_IDX_W'(BEATS - 1);
  localparam logic [3:0] LAST_HALF = 4'(`TRO_HALF_ITERATIONS);

  logic load_accept;
  logic load_last;
  logic out_accept;
  logic out_last;

  assign load_accept = rst_n && s_load_valid && s_load_ready;
  assign load_last = load_accept && (s_load_beat == LAST_BEAT);
  assign out_accept = rst_n && m_out_valid && m_out_ready;
  assign out_last = out_accept && (m_out_beat == LAST_BEAT);

  `TRO_CODE_POSITION_CHECK

  // Loaded blocks: checks of the hard bits after shortened forcing, frame bits and tag
  logic [    N*CHECK_W-1:0] column_checks;
  logic                     rows_clean;
  logic [BEATS*FRAME_W-1:0] frame_bits;
  logic [BEATS*FRAME_W-1:0] loaded_frames[$];
  logic                     loaded_clean [$];
  logic [`TRO_SOFT_TAG_W-1:0] loaded_tags[$];
  logic [`TRO_BEAT_IDX_W-1:0] expected_load_beat;
  logic [`TRO_BEAT_IDX_W-1:0] expected_out_beat;
  logic [`TRO_SOFT_TAG_W-1:0] first_tag;

  always @(posedge clk) begin
    logic [`TRO_BEAT_W-1:0] forced;
    logic [CHECK_W-1:0] row_check;
    logic [N*CHECK_W-1:0] next_columns;
    logic next_clean;
    logic [BEATS*FRAME_W-1:0] next_frame;
    if (!rst_n) begin
      expected_load_beat <= '0;
      expected_out_beat <= '0;
      loaded_frames.delete();
      loaded_clean.delete();
      loaded_tags.delete();
    end else begin
      if (load_accept) begin
        forced = s_load_data[`TRO_BEAT_W-1:0];
        if (s_load_beat == LAST_BEAT) begin
          for (int column = `TRO_LAST_ROW_FRAME_COLS; column < K; column++) forced[column] = 1'b0;
        end
        next_columns = (s_load_beat == 0) ? '0 : column_checks;
        next_clean   = (s_load_beat == 0) ? 1'b1 : rows_clean;
        next_frame   = (s_load_beat == 0) ? '0 : frame_bits;
        for (int row = 0; row < ROWS; row++) begin
          row_check = '0;
          for (int column = 0; column < N; column++) begin
            if (forced[row*N+column]) begin
              row_check = row_check ^ position_check(column);
              next_columns[column*CHECK_W+:CHECK_W] ^= position_check(s_load_beat * ROWS + row);
            end
          end
          if (row_check != 0) next_clean = 1'b0;
          if (s_load_beat != LAST_BEAT) begin
            next_frame[s_load_beat*FRAME_W+row*K+:K] = forced[row*N+:K];
          end
        end
        if (s_load_beat == 0) first_tag <= s_load_tag;
        if (s_load_beat == LAST_BEAT) begin
          next_frame[LAST_BEAT*FRAME_W+:LAST_W] = forced[LAST_W-1:0];
          loaded_frames.push_back(next_frame);
          loaded_clean.push_back(next_clean && (next_columns == '0));
          loaded_tags.push_back((s_load_beat == 0) ? s_load_tag : first_tag);
        end
        column_checks <= next_columns;
        rows_clean <= next_clean;
        frame_bits <= next_frame;
        expected_load_beat <= s_load_beat + 1'b1;
      end
      if (out_accept) expected_out_beat <= m_out_beat + 1'b1;
      if (out_last && loaded_frames.size() > 0) begin
        void'(loaded_frames.pop_front());
        void'(loaded_clean.pop_front());
        void'(loaded_tags.pop_front());
      end
    end
  end

  // Stream rule on both handshakes
  a_load_stable :
  assert property (@(posedge clk) rst_n && s_load_valid && !s_load_ready |=>
      !rst_n || (s_load_valid && $stable(s_load_beat) && $stable(s_load_data) &&
      $stable(s_load_tag)));
  a_out_stable :
  assert property (@(posedge clk) rst_n && m_out_valid && !m_out_ready |=>
      !rst_n || (m_out_valid && $stable(m_out_beat) && $stable(m_out_data) &&
      $stable(m_out_tag) && $stable(m_out_ok) && $stable(m_out_half_iterations)));

  // Beats in order on both sides
  a_load_beat_order :
  assert property (@(posedge clk) load_accept |-> s_load_beat == expected_load_beat);
  a_out_beat_order :
  assert property (@(posedge clk) rst_n && m_out_valid |-> m_out_beat == expected_out_beat);

  // Nothing leaves that was not loaded, and the tag comes back
  a_out_has_block :
  assert property (@(posedge clk) rst_n && m_out_valid |-> loaded_frames.size() > 0);
  a_out_tag :
  assert property (@(posedge clk)
      rst_n && m_out_valid && loaded_tags.size() > 0 |-> m_out_tag == loaded_tags[0]);

  // Outcome fields agree with each other
  a_half_iterations_range :
  assert property (@(posedge clk) rst_n && m_out_valid |-> m_out_half_iterations <= LAST_HALF);
  a_failure_after_last_half :
  assert property (@(posedge clk) rst_n && m_out_valid && !m_out_ok |->
      m_out_half_iterations == LAST_HALF);
  a_last_beat_width :
  assert property (@(posedge clk) rst_n && m_out_valid && m_out_beat == LAST_BEAT |->
      m_out_data[FRAME_W-1:LAST_W] == '0);

  // A block whose syndromes are all zero on load leaves unaltered
  a_clean_unaltered :
  assert property (@(posedge clk)
      rst_n && m_out_valid && loaded_clean.size() > 0 && loaded_clean[0] |->
      m_out_ok && m_out_half_iterations == 0 &&
      m_out_data == loaded_frames[0][m_out_beat*FRAME_W+:FRAME_W]);
  a_noisy_decoded :
  assert property (@(posedge clk)
      rst_n && m_out_valid && loaded_clean.size() > 0 && !loaded_clean[0] |->
      m_out_half_iterations != 0);

  // Busy while a block is held, and a bound from the last load beat to the output
  logic holding;
  logic loaded;
  int unsigned wait_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      holding <= 1'b0;
      loaded <= 1'b0;
      wait_cycles <= 0;
    end else begin
      if (load_accept) holding <= 1'b1;
      if (out_last) holding <= 1'b0;
      if (load_last) loaded <= 1'b1;
      if (m_out_valid) loaded <= 1'b0;
      wait_cycles <= (loaded && !m_out_valid) ? wait_cycles + 1 : 0;
    end
  end

  a_busy_while_holding :
  assert property (@(posedge clk) rst_n && holding && !out_last |=> !rst_n || busy);
  a_idle_when_empty :
  assert property (@(posedge clk) rst_n && !holding && !load_accept |=> !rst_n || !busy);
  a_decode_bound :
  assert property (@(posedge clk) rst_n |-> wait_cycles <= MAX_DECODE);

endmodule

bind tro_soft_decoder tro_soft_decoder_chk u_tro_soft_decoder_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_load_valid         (s_load_valid),
    .s_load_ready         (s_load_ready),
    .s_load_beat          (s_load_beat),
    .s_load_data          (s_load_data),
    .s_load_tag           (s_load_tag),
    .m_out_valid          (m_out_valid),
    .m_out_ready          (m_out_ready),
    .m_out_beat           (m_out_beat),
    .m_out_data           (m_out_data),
    .m_out_tag            (m_out_tag),
    .m_out_ok             (m_out_ok),
    .m_out_half_iterations(m_out_half_iterations),
    .busy                 (busy)
);

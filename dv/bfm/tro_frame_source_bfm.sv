// Frame source for the encoder, with valid gaps

`include "tro_defs.vh"

module tro_frame_source_bfm #(
    parameter int MAX_FRAMES = 2048
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    output logic                         m_frame_valid,
    input  logic                         m_frame_ready,
    output logic [  `TRO_BEAT_IDX_W-1:0] m_frame_beat,
    output logic [`TRO_FRAME_BEAT_W-1:0] m_frame_data,
    output int                           m_frame_seq
);

  localparam int BEATS = `TRO_FRAME_BEATS;

  int valid_permille = 1000;
  bit enable = 1'b0;
  int frame_count = 1;
  logic [`TRO_FRAME_BEAT_W-1:0] frame_beat_mem[MAX_FRAMES*BEATS];

  int seq = 0;
  int beat = 0;

  function automatic bit chance(input int permille);
    return ($urandom % 1000) < permille;
  endfunction

  // Frames come from the vector set's sent.hex
  task automatic load_frames(input string dir, output bit ok);
    logic [31:0] count_word[1];
    count_word[0] = 'x;
    ok = 1'b0;
    $readmemh({dir, "/count.hex"}, count_word);
    if ($isunknown(count_word[0]) || count_word[0] == 0 || count_word[0] > MAX_FRAMES) return;
    frame_count = int'(count_word[0]);
    frame_beat_mem[frame_count*BEATS-1] = 'x;
    $readmemh({dir, "/sent.hex"}, frame_beat_mem, 0, frame_count * BEATS - 1);
    ok = !$isunknown(frame_beat_mem[frame_count*BEATS-1]);
  endtask

  function automatic logic [`TRO_FRAME_BEAT_W-1:0] beat_value(input int frame_seq,
                                                              input int frame_beat);
    logic [`TRO_FRAME_BEAT_W-1:0] value;
    value = frame_beat_mem[(frame_seq%frame_count)*BEATS+frame_beat];

    // Beat 7 carries junk above its 8 frame bits
    if (frame_beat == BEATS - 1)
      for (int i = `TRO_FRAME_LAST_BEAT_W; i < `TRO_FRAME_BEAT_W; i++) value[i] = 1'($urandom);
    return value;
  endfunction

  initial begin
    m_frame_valid = 1'b0;
    m_frame_beat  = '0;
    m_frame_data  = '0;
    m_frame_seq   = 0;
  end

  always @(posedge clk) begin
    bit accepted;
    accepted = m_frame_valid && m_frame_ready;
    if (!rst_n || restart) begin
      // A partly sent frame is abandoned. Beat 0 of the next one is offered
      // throughout, so it is there in the first cycle after.
      if (beat != 0) seq++;
      beat = 0;
      m_frame_valid <= enable;
      m_frame_beat  <= '0;
      m_frame_data  <= beat_value(seq, 0);
      m_frame_seq   <= seq;
    end else begin
      if (accepted) begin
        beat++;
        if (beat == BEATS) begin
          beat = 0;
          seq++;
        end
      end
      if (m_frame_valid && !accepted) begin
        // Held until taken
      end else if (enable && chance(valid_permille)) begin
        m_frame_valid <= 1'b1;
        m_frame_beat  <= beat[`TRO_BEAT_IDX_W-1:0];
        m_frame_data  <= beat_value(seq, beat);
        m_frame_seq   <= seq;
      end else begin
        m_frame_valid <= 1'b0;
      end
    end
  end

endmodule

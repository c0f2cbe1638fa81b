`include "tro_defs.vh"
`include "tro_bench.svh"

// Testbench of tro_flit_check: random frames with gaps, back to back, corrupted,
// out of order, aborted and cut by reset
module tb_common_flit_check;

  localparam int WatchdogCycles = 60000;
  localparam int Frames = 1500;
  localparam int LastBeat = `TRO_FRAME_BEATS - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles = 0;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = !clk;

  logic                         clear;
  logic                         s_valid;
  logic [  `TRO_BEAT_IDX_W-1:0] s_beat;
  logic [`TRO_FRAME_BEAT_W-1:0] s_data;
  logic                         m_done;
  logic                         m_crc_ok;
  logic                         m_kind_ok;
  logic [       `TRO_HDR_W-1:0] m_header;
  logic [`TRO_LINK_STATE_W-1:0] m_link_state;

  tro_flit_check u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .s_valid     (s_valid),
      .s_beat      (s_beat),
      .s_data      (s_data),
      .m_done      (m_done),
      .m_crc_ok    (m_crc_ok),
      .m_kind_ok   (m_kind_ok),
      .m_header    (m_header),
      .m_link_state(m_link_state)
  );

  // Watchdog
  always @(posedge clk) cycles <= cycles + 1;

  `TRO_BENCH_WATCHDOG("common_flit_check", cycles, WatchdogCycles, passed, failed)

  `TRO_BENCH_CHECK("common_flit_check")

  `TRO_CRC32_BYTE_TABLE

  function automatic logic [31:0] zlib_crc(input logic [`TRO_FRAME_BITS-1:0] frame,
                                           input int bytes);
    logic [31:0] crc = 32'hffffffff;
    for (int index = 0; index < bytes; index++) begin
      crc = byte_update(crc, frame[8*index+:8]);
    end
    return ~crc;
  endfunction

  // Expected verdicts, two cycles after beat 7
  typedef struct {
    int age;
    logic crc_ok;
    logic kind_ok;
    logic [`TRO_HDR_W-1:0] header;
    logic [`TRO_LINK_STATE_W-1:0] link_state;
  } verdict_t;

  verdict_t pending[$];
  verdict_t next_verdict;
  verdict_t closing_verdict;
  logic closes_frame;
  logic frame_cut = 1'b0;
  int verdicts = 0;
  int bad_crc_verdicts = 0;
  int bad_kind_verdicts = 0;

  // Verdicts of the CRC and kind checks, two cycles after beat 7
  covergroup verdict_cg with function sample (bit crc_ok, bit kind_ok);
    crc_cp: coverpoint crc_ok {
      bins crc_good = {1'b1};
      bins crc_bad = {1'b0};
    }
    kind_cp: coverpoint kind_ok {
      bins kind_good = {1'b1};
      bins kind_bad = {1'b0};
    }
    crc_kind: cross crc_cp, kind_cp;
  endgroup

  verdict_cg verdict_coverage = new();

  always @(posedge clk) begin
    int due;
    due = 0;
    foreach (pending[index]) pending[index].age++;
    if ((pending.size() > 0) && (pending[0].age == 2)) begin
      due = 1;
      check(m_done, "m_done two cycles after beat 7");
      check(m_crc_ok == pending[0].crc_ok, "m_crc_ok");
      check(m_kind_ok == pending[0].kind_ok, "m_kind_ok");
      check(m_header == pending[0].header, "m_header");
      check(m_link_state == pending[0].link_state, "m_link_state");
      verdicts++;
      if (!pending[0].crc_ok) bad_crc_verdicts++;
      if (!pending[0].kind_ok) bad_kind_verdicts++;
      verdict_coverage.sample(pending[0].crc_ok, pending[0].kind_ok);
      void'(pending.pop_front());
    end else if (rst_n) begin
      check(!m_done, "no m_done without a frame");
    end
    if (!rst_n) begin
      pending.delete();
      frame_cut = 1'b1;
    end else if (closes_frame) begin
      closing_verdict.age = 0;
      pending.push_back(closing_verdict);
    end
  end

  // Frame contents
  logic [`TRO_FRAME_BITS-1:0] frame;

  task automatic build_frame(input int twin_beat, output logic crc_ok, output logic kind_ok);
    logic [31:0] crc;
    logic [`TRO_KIND_W-1:0] kind;
    for (int index = 0; index < `TRO_FRAME_BITS; index += 32) frame[index+:32] = $urandom;

    // Twin beats carry the same bits, so swapping them keeps the CRC
    if (twin_beat != 0) begin
      frame[(twin_beat+1)*`TRO_FRAME_BEAT_W+:`TRO_FRAME_BEAT_W] =
          frame[twin_beat*`TRO_FRAME_BEAT_W+:`TRO_FRAME_BEAT_W];
    end

    // Mostly legal kinds, sometimes an unknown kind or a reserved bit
    kind = ($urandom_range(0, 9) == 0) ? 2'($urandom_range(2, 3)) : 2'($urandom_range(0, 1));
    frame[`TRO_HDR_KIND] = kind;
    frame[`TRO_HDR_RESERVED] = ($urandom_range(0, 9) == 0) ? 2'($urandom_range(1, 3)) : 2'b00;

    crc = zlib_crc(frame, `TRO_CRC_COVER_BYTES);
    frame[`TRO_CRC_LSB+:`TRO_CRC_W] = crc;
    crc_ok = 1'b1;

    // Corrupt one bit anywhere in the frame
    if ($urandom_range(0, 4) == 0) begin
      frame[$urandom_range(0, `TRO_FRAME_BITS-1)] ^= 1'b1;
      crc_ok = 1'b0;
    end

    // The header as it arrives, corrupted or not
    kind = frame[`TRO_HDR_KIND];
    kind_ok = (frame[`TRO_HDR_RESERVED] == 2'b00) &&
        ((kind == `TRO_KIND_DATA) || (kind == `TRO_KIND_CONTROL));
  endtask

  function automatic logic [`TRO_FRAME_BEAT_W-1:0] beat_bits(input int beat);
    logic [`TRO_FRAME_BEAT_W-1:0] bits;
    for (int index = 0; index < `TRO_FRAME_BEAT_W; index += 8) bits[index+:8] = 8'($urandom);
    if (beat == LastBeat) begin
      bits[`TRO_FRAME_LAST_BEAT_W-1:0] = frame[LastBeat*`TRO_FRAME_BEAT_W+:`TRO_FRAME_LAST_BEAT_W];
    end else begin
      bits = frame[beat*`TRO_FRAME_BEAT_W+:`TRO_FRAME_BEAT_W];
    end
    return bits;
  endfunction

  task automatic idle_cycle();
    @(negedge clk);
    closes_frame = 1'b0;
    clear = 1'b0;
    s_valid = 1'b0;
    s_beat = 3'($urandom);
    for (int index = 0; index < `TRO_FRAME_BEAT_W; index += 8) s_data[index+:8] = 8'($urandom);
  endtask

  task automatic send_beat(input int beat, input logic last_of_open_frame);
    @(negedge clk);
    clear   = 1'b0;
    s_valid = 1'b1;
    s_beat  = 3'(beat);
    s_data  = beat_bits(beat);
    if (beat == 0) frame_cut = 1'b0;
    closes_frame = last_of_open_frame && rst_n && !frame_cut;
    if (closes_frame) closing_verdict = next_verdict;
  endtask

  // Frame scenarios
  localparam int Clean = 0;
  localparam int Gaps = 1;
  localparam int Swapped = 2;
  localparam int Aborted = 3;
  localparam int Restarted = 4;

  // Frames sent, by scenario and with or without gaps
  covergroup frame_cg with function sample (int scenario, bit gaps);
    scenario_cp: coverpoint scenario {
      bins clean = {Clean};
      bins swapped = {Swapped};
      bins aborted = {Aborted};
      bins restarted = {Restarted};
    }
    gaps_cp: coverpoint gaps {
      bins back_to_back = {1'b0};
      bins with_gaps = {1'b1};
    }
  endgroup

  frame_cg frame_coverage = new();

  task automatic send_frame(input int scenario, input int gap_percent);
    logic crc_ok;
    logic kind_ok;
    int order[`TRO_FRAME_BEATS];
    int stop_after;

    int swap_first;
    int twin_beat;

    frame_coverage.sample(scenario, gap_percent != 0);

    // Swaps stay clear of the header beat and of the beats with the CRC
    swap_first = $urandom_range(1, LastBeat - 3);
    twin_beat  = (scenario == Swapped && $urandom_range(0, 1) == 0) ? swap_first : 0;
    build_frame(twin_beat, crc_ok, kind_ok);
    for (int beat = 0; beat < `TRO_FRAME_BEATS; beat++) order[beat] = beat;
    if (scenario == Swapped) begin
      order[swap_first] = swap_first + 1;
      order[swap_first+1] = swap_first;
      crc_ok = 1'b0;
    end
    stop_after = (scenario == Aborted || scenario == Restarted) ? $urandom_range(0, LastBeat - 1) :
        LastBeat;

    next_verdict.crc_ok = crc_ok;
    next_verdict.kind_ok = kind_ok;
    next_verdict.header = frame[`TRO_HDR_W-1:0];
    next_verdict.link_state = frame[`TRO_LINK_STATE_LSB+:`TRO_LINK_STATE_W];

    for (int step = 0; step < `TRO_FRAME_BEATS; step++) begin
      while ($urandom_range(0, 99) < gap_percent) idle_cycle();
      if (step > stop_after) begin
        // After a clear the rest of the frame must be ignored
        send_beat(order[step], 1'b0);
      end else begin
        send_beat(order[step], (step == LastBeat));
      end
      if (step == stop_after && scenario == Aborted) begin
        // Clear in the same cycle as a beat, or in a gap after it
        if ($urandom_range(0, 1) == 0) idle_cycle();
        clear = 1'b1;
      end
      if (step == stop_after && scenario == Restarted) break;
    end
  endtask

  initial begin
    clear = 1'b0;
    s_valid = 1'b0;
    s_beat = '0;
    s_data = '0;
    closes_frame = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Back to back, then with gaps, then every scenario mixed
    for (int frame_index = 0; frame_index < 200; frame_index++) send_frame(Clean, 0);
    for (int frame_index = 0; frame_index < 200; frame_index++) send_frame(Clean, 30);
    for (int frame_index = 0; frame_index < Frames; frame_index++) begin
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 60) send_frame(Clean, $urandom_range(0, 40));
      else if (pick < 75) send_frame(Swapped, 10);
      else if (pick < 90) send_frame(Aborted, 10);
      else send_frame(Restarted, 10);
    end

    // Reset in mid-traffic, then a frame from the first cycle after reset
    for (int round = 0; round < 40; round++) begin
      fork
        begin
          send_frame(Clean, 10);
          idle_cycle();
        end
        begin
          repeat ($urandom_range(1, 12)) @(posedge clk);
          rst_n <= 1'b0;
          repeat ($urandom_range(1, 3)) @(posedge clk);
          rst_n <= 1'b1;
        end
      join
      @(posedge clk);
      wait (rst_n);
      send_frame(Clean, 0);
    end
    repeat (4) idle_cycle();

    // Every kind of verdict must have been seen
    check(verdicts > Frames / 2, "enough verdicts");
    check(bad_crc_verdicts > 50, "enough CRC failures");
    check(bad_kind_verdicts > 20, "enough kind failures");

    $display("common_flit_check: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "common_flit_check: failures");
    $finish;
  end

endmodule

// Output receiver, scoreboard and cycle counts of one soft decoder

`include "tro_defs.vh"

module soft_decoder_monitor #(
    parameter string NAME = "decoder",
    parameter int MAX_VECTORS = 4096,
    parameter int BLOCK_TIMEOUT = 4000
) (
    input logic                         clk,
    input logic                         rst_n,
    input int                           cycle,
    input logic                         s_load_valid,
    input logic                         s_load_ready,
    input logic [  `TRO_BEAT_IDX_W-1:0] s_load_beat,
    input logic [      `TRO_HOLD_W-1:0] s_load_data,
    input logic [  `TRO_SOFT_TAG_W-1:0] s_load_tag,
    input int                           s_load_vector,
    input logic                         m_out_valid,
    output logic                        m_out_ready,
    input logic [  `TRO_BEAT_IDX_W-1:0] m_out_beat,
    input logic [`TRO_FRAME_BEAT_W-1:0] m_out_data,
    input logic [  `TRO_SOFT_TAG_W-1:0] m_out_tag,
    input logic                         m_out_ok,
    input logic [                  3:0] m_out_half_iterations
);

  localparam int BEATS = `TRO_BLOCK_BEATS;
  localparam int ROWS = `TRO_ROWS_PER_BEAT;
  localparam int N = `TRO_CODE_N;
  localparam int K = `TRO_CODE_K;
  localparam int FRAME_W = `TRO_FRAME_BEAT_W;
  localparam int LAST_W = `TRO_FRAME_LAST_BEAT_W;
  localparam int HALVES = `TRO_HALF_ITERATIONS;
  localparam int HALF_CYCLES = `TRO_SOFT_CYCLES / `TRO_HALF_ITERATIONS;
  localparam int LOAD_CYCLES = BEATS;
  localparam int UNLOAD_CYCLES = BEATS;
  localparam int BLOCK_CYCLES = LOAD_CYCLES + `TRO_SOFT_CYCLES + UNLOAD_CYCLES;
  localparam int KINDS = 8;
  localparam int POINTS = 16;

  // Result word fields, as the prepare script writes them
  localparam int RESULT_OK_BIT = 4;
  localparam int RESULT_CLEAN_BIT = 5;
  localparam int RESULT_KIND_LSB = 8;
  localparam int RESULT_POINT_LSB = 12;
  localparam int RESULT_FLAGS_LSB = 24;
  localparam int FLAGS = 7;

  typedef struct {
    int vector;
    logic [`TRO_SOFT_TAG_W-1:0] tag;
    int load_first;
    int load_last;
    int load_cycles;
    logic [BEATS*FRAME_W-1:0] loaded_frame;
  } block_t;

  logic [FRAME_W-1:0] expected_beat[MAX_VECTORS*BEATS];
  logic [31:0] result_word[MAX_VECTORS];

  block_t expected[$];
  block_t current_load;
  int load_gap_cycles;
  bit loading;

  // Output of the block at the queue head
  int out_first;
  int out_stall_cycles;
  int out_gap_cycles;
  int out_errors;
  int data_mismatch_beats;
  int out_next_beat;
  bit out_started;
  int previous_out_end;
  int head_wait;

  // Receiver policy
  int ready_permille;
  int long_stall_permille;
  int long_stall_max;
  int stall_left;

  // Results and measurements
  int passed;
  int failed;
  int blocks_checked;
  int blocks_by_halves[HALVES+1];
  int blocks_failed_decode;
  int failed_frames_equal;
  int blocks_by_kind[KINDS];
  int blocks_by_point[POINTS];
  int blocks_by_flag[FLAGS];
  int clean_blocks;
  int load_cycles_max;
  int unload_cycles_max;
  int decode_max[HALVES+1];
  int block_cycles_max;
  int stall_cycles_seen;
  int load_stall_cycles_seen;
  int idle_load_waits;

  function automatic int halves_of(input int vector);
    return int'(result_word[vector][3:0]);
  endfunction

  function automatic bit ok_of(input int vector);
    return result_word[vector][RESULT_OK_BIT];
  endfunction

  function automatic bit clean_of(input int vector);
    return result_word[vector][RESULT_CLEAN_BIT];
  endfunction

  function automatic int in_flight();
    return expected.size() + (loading ? 1 : 0);
  endfunction

  task automatic load_vectors(input string dir, input int count);
    $readmemh({dir, "/frames.hex"}, expected_beat, 0, count * BEATS - 1);
    $readmemh({dir, "/results.hex"}, result_word, 0, count - 1);
  endtask

  task automatic set_policy(input int ready, input int long_stall, input int long_max);
    ready_permille = ready;
    long_stall_permille = long_stall;
    long_stall_max = long_max;
  endtask

  task automatic fail_check(input string what);
    failed++;
    $display("ERROR %0t cycle %0d %s: %s", $time, cycle, NAME, what);
  endtask

  // Frame bits of the loaded hold words, shortened bits forced to zero
  function automatic logic [BEATS*FRAME_W-1:0] add_frame_beat(
      input logic [BEATS*FRAME_W-1:0] frame, input int beat, input logic [`TRO_HOLD_W-1:0] word);
    logic [BEATS*FRAME_W-1:0] result;
    result = frame;
    if (beat < BEATS - 1) begin
      for (int row = 0; row < ROWS; row++) result[beat*FRAME_W+row*K+:K] = word[row*N+:K];
    end else begin
      result[beat*FRAME_W+:FRAME_W] = '0;
      result[beat*FRAME_W+:LAST_W] = word[LAST_W-1:0];
    end
    return result;
  endfunction

  initial begin
    m_out_ready = 1'b1;
    ready_permille = 1000;
    long_stall_permille = 0;
    long_stall_max = 0;
    stall_left = 0;
    passed = 0;
    failed = 0;
    blocks_checked = 0;
    blocks_failed_decode = 0;
    failed_frames_equal = 0;
    foreach (blocks_by_flag[f]) blocks_by_flag[f] = 0;
    clean_blocks = 0;
    load_cycles_max = 0;
    unload_cycles_max = 0;
    block_cycles_max = 0;
    stall_cycles_seen = 0;
    load_stall_cycles_seen = 0;
    idle_load_waits = 0;
    foreach (blocks_by_halves[h]) blocks_by_halves[h] = 0;
    foreach (decode_max[h]) decode_max[h] = 0;
    foreach (blocks_by_kind[k]) blocks_by_kind[k] = 0;
    foreach (blocks_by_point[p]) blocks_by_point[p] = 0;
    loading = 1'b0;
    out_started = 1'b0;
    previous_out_end = 0;
    head_wait = 0;
  end

  // Backpressure on the output
  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      m_out_ready <= 1'b0;
    end else if (long_stall_permille > 0 && ($urandom % 1000) < long_stall_permille) begin
      stall_left <= 1 + ($urandom % long_stall_max);
      m_out_ready <= 1'b0;
    end else begin
      m_out_ready <= ($urandom % 1000) < ready_permille;
    end
  end

  // Load side: tag, vector, frame bits and load cycles of each block
  always @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
    end else begin
      if (s_load_valid && !s_load_ready) load_stall_cycles_seen <= load_stall_cycles_seen + 1;
      if (loading && !s_load_valid) load_gap_cycles <= load_gap_cycles + 1;
      if (s_load_valid && s_load_ready) begin
        block_t entry;
        entry = current_load;
        if (s_load_beat == 0) begin
          entry.vector = s_load_vector;
          entry.tag = s_load_tag;
          entry.load_first = cycle;
          entry.loaded_frame = '0;
          load_gap_cycles <= 0;
        end else if (!loading) begin
          fail_check($sformatf("load beat %0d accepted without beat 0", s_load_beat));
        end else if (s_load_vector != entry.vector || s_load_tag != entry.tag) begin
          fail_check("bench changed the vector or tag inside a block");
        end
        entry.loaded_frame = add_frame_beat(entry.loaded_frame, int'(s_load_beat), s_load_data);
        if (s_load_beat == `TRO_BEAT_IDX_W'(BEATS - 1)) begin
          entry.load_last = cycle;
          entry.load_cycles = cycle - entry.load_first + 1 - ((s_load_beat == 0) ? 0 : load_gap_cycles);
          expected.push_back(entry);
          loading <= 1'b0;
        end else begin
          loading <= 1'b1;
        end
        current_load = entry;
      end
    end
  end

  // Output side: compare each beat with the model and time each block
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      out_started <= 1'b0;
      stall_left <= 0;
      head_wait <= 0;
    end else begin
      if (expected.size() > 0 && !m_out_valid) begin
        head_wait <= head_wait + 1;
        if (head_wait == BLOCK_TIMEOUT)
          fail_check($sformatf("vector %0d gave no output %0d cycles after its load",
                               expected[0].vector, BLOCK_TIMEOUT));
      end

      if (m_out_valid && expected.size() == 0) begin
        fail_check("output beat with no block loaded");
      end else if (m_out_valid) begin
        block_t head;
        int vector;
        int beat;
        head = expected[0];
        vector = head.vector;
        beat = int'(m_out_beat);
        if (!out_started) begin
          out_first = cycle;
          out_stall_cycles = 0;
          out_gap_cycles = 0;
          out_errors = 0;
          data_mismatch_beats = 0;
          out_next_beat = 0;
          out_started <= 1'b1;
        end
        if (!m_out_ready) begin
          out_stall_cycles++;
          stall_cycles_seen <= stall_cycles_seen + 1;
        end else begin
          if (beat != out_next_beat) begin
            fail_check($sformatf("vector %0d: frame beat %0d where beat %0d was due", vector, beat,
                                 out_next_beat));
            out_errors++;
          end
          out_next_beat++;
          if (m_out_tag !== head.tag || m_out_ok !== ok_of(vector) ||
              m_out_half_iterations !== 4'(halves_of(vector))) begin
            if (out_errors < 2)
              fail_check($sformatf(
                         "vector %0d beat %0d: tag %h ok %b halves %0d, expected tag %h ok %b halves %0d",
                         vector, beat, m_out_tag, m_out_ok, m_out_half_iterations, head.tag,
                         ok_of(vector), halves_of(vector)));
            else failed++;
            out_errors++;
          end
          if (m_out_data !== expected_beat[vector*BEATS+beat]) begin
            data_mismatch_beats++;
            if (ok_of(vector)) begin
              if (out_errors < 2)
                fail_check($sformatf("vector %0d frame beat %0d: %0d bits differ from the model",
                                     vector, beat,
                                     $countones(m_out_data ^ expected_beat[vector*BEATS+beat])));
              else failed++;
              out_errors++;
            end
          end

          // A block with all-zero syndromes leaves exactly as it was loaded
          if (clean_of(vector)) begin
            a_clean_unaltered :
            assert (m_out_ok && m_out_half_iterations == 0 &&
                    m_out_data == head.loaded_frame[beat*FRAME_W+:FRAME_W])
            else fail_check($sformatf("clean vector %0d altered on beat %0d", vector, beat));
          end

          if (beat == BEATS - 1) begin
            int decode_start;
            int decode_cycles;
            int unload_cycles;
            int block_cycles;
            int halves;
            // Time against the larger of the model's and the reported count, so
            // a wrong count is reported once, by the field check above
            halves = halves_of(vector);
            if (int'(m_out_half_iterations) > halves && int'(m_out_half_iterations) <= HALVES)
              halves = int'(m_out_half_iterations);
            decode_start = (previous_out_end > head.load_last) ? previous_out_end : head.load_last;
            decode_cycles = out_first - decode_start - 1;
            unload_cycles = cycle - out_first + 1 - out_stall_cycles;
            block_cycles = head.load_cycles + decode_cycles + unload_cycles;
            if (head.load_cycles != LOAD_CYCLES)
              fail_check($sformatf("vector %0d took %0d cycles to load, expected %0d", vector,
                                   head.load_cycles, LOAD_CYCLES));
            else passed++;
            if (unload_cycles != UNLOAD_CYCLES)
              fail_check($sformatf("vector %0d took %0d cycles to unload besides backpressure, expected %0d",
                                   vector, unload_cycles, UNLOAD_CYCLES));
            else passed++;
            if (halves > 0 && decode_cycles > HALF_CYCLES * halves)
              fail_check($sformatf("vector %0d: %0d decode cycles for %0d half-iterations, limit %0d",
                                   vector, decode_cycles, halves, HALF_CYCLES * halves));
            else passed++;
            if (block_cycles > BLOCK_CYCLES)
              fail_check($sformatf("vector %0d occupied the decoder %0d cycles, limit %0d", vector,
                                   block_cycles, BLOCK_CYCLES));
            else passed++;
            if (head.load_cycles > load_cycles_max) load_cycles_max = head.load_cycles;
            if (unload_cycles > unload_cycles_max) unload_cycles_max = unload_cycles;
            if (decode_cycles > decode_max[halves]) decode_max[halves] = decode_cycles;
            if (block_cycles > block_cycles_max) block_cycles_max = block_cycles;

            if (out_errors == 0) passed++;
            blocks_checked++;
            blocks_by_halves[halves_of(vector)]++;
            if (!ok_of(vector)) begin
              blocks_failed_decode++;
              if (data_mismatch_beats == 0) failed_frames_equal++;
            end
            if (clean_of(vector)) clean_blocks++;
            for (int f = 0; f < FLAGS; f++) if (result_word[vector][RESULT_FLAGS_LSB+f]) blocks_by_flag[f]++;
            blocks_by_kind[result_word[vector][RESULT_KIND_LSB+:3]]++;
            blocks_by_point[result_word[vector][RESULT_POINT_LSB+:4]]++;
            previous_out_end = cycle;
            void'(expected.pop_front());
            out_started <= 1'b0;
            head_wait <= 0;
          end
        end
      end
    end
  end

  // The reset is synchronous, so outputs are defined from the second cycle
  // of reset on. Nothing leaves during reset, and control outputs are known.
  logic reset_seen;
  always @(posedge clk) reset_seen <= !rst_n;

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> m_out_valid === 1'b0)
  else fail_check("output valid during reset");

  a_known_controls :
  assert property (@(posedge clk) rst_n || reset_seen |->
      !$isunknown(m_out_valid) && !$isunknown(s_load_ready))
  else fail_check("output valid or load ready unknown after reset");

endmodule

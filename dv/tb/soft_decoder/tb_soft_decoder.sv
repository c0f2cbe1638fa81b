// Soft decoder testbench: two decoders against the fixed-point model

`include "tro_defs.vh"
`include "tro_bench.svh"

module tb_soft_decoder;

  localparam int HALF_PERIOD = 5;
  localparam int DECODERS = `TRO_SOFT_DECODERS;
  localparam int MAX_VECTORS = 4096;
  localparam int BEATS = `TRO_BLOCK_BEATS;
  localparam int BLOCK_CYCLES = `TRO_BLOCK_BEATS + `TRO_SOFT_CYCLES + `TRO_BLOCK_BEATS;
  localparam int HALVES = `TRO_HALF_ITERATIONS;
  localparam int EVERY_SLICE = 255;
  localparam int RESULT_OK_BIT = 4;
  localparam int RESULT_CLEAN_BIT = 5;
  localparam int RESULT_KIND_LSB = 8;
  localparam int RESULT_SLICE_LSB = 16;
  localparam int DRAIN_TIMEOUT = 20000;

  // Case kinds and noise points, numbered as the prepare script numbers them
  localparam int KIND_CLEAN = 0;
  localparam int KIND_CLEAN_SHORTENED_ONES = 1;
  localparam int KIND_NOISE = 2;
  localparam int KIND_STOP_HALF = 3;
  localparam int KIND_ROW_56 = 4;
  localparam int NOISE_POINTS = 10;

  // Decode cases flagged by the prepare script, in its order
  localparam int FLAGS = 7;

  logic clk;
  logic rst_n;
  int cycle = 0;

  logic load_valid[DECODERS];
  logic load_ready[DECODERS];
  logic [`TRO_BEAT_IDX_W-1:0] load_beat[DECODERS];
  logic [`TRO_HOLD_W-1:0] load_data[DECODERS];
  logic [`TRO_SOFT_TAG_W-1:0] load_tag[DECODERS];
  int load_vector[DECODERS];
  logic out_valid[DECODERS];
  logic out_ready[DECODERS];
  logic [`TRO_BEAT_IDX_W-1:0] out_beat[DECODERS];
  logic [`TRO_FRAME_BEAT_W-1:0] out_data[DECODERS];
  logic [`TRO_SOFT_TAG_W-1:0] out_tag[DECODERS];
  logic out_ok[DECODERS];
  logic [3:0] out_half_iterations[DECODERS];
  logic busy[DECODERS];
  logic status_busy[DECODERS];

  // Vector set
  string vector_dir;
  int vector_count;
  int slices;
  int seed;
  bit all_blocks;
  logic [`TRO_HOLD_W-1:0] block_word[MAX_VECTORS*BEATS];
  logic [31:0] result_word[MAX_VECTORS];
  int clean_vectors[$];
  int slice_vectors[$];
  int failing_vectors[$];

  int passed;
  int failed;
  int watchdog_cycles;

  // Cover counts of the bench itself
  int both_busy_cycles;
  int back_to_back_loads;
  int load_during_unload;
  int load_during_decode;
  int resets_in_decode;
  int resets_in_load;
  int resets_in_unload;
  int first_cycle_loads;
  int last_load_cycle[DECODERS];

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder
    tro_soft_decoder u_dut (
        .clk                  (clk),
        .rst_n                (rst_n),
        .s_load_valid         (load_valid[d]),
        .s_load_ready         (load_ready[d]),
        .s_load_beat          (load_beat[d]),
        .s_load_data          (load_data[d]),
        .s_load_tag           (load_tag[d]),
        .m_out_valid          (out_valid[d]),
        .m_out_ready          (out_ready[d]),
        .m_out_beat           (out_beat[d]),
        .m_out_data           (out_data[d]),
        .m_out_tag            (out_tag[d]),
        .m_out_ok             (out_ok[d]),
        .m_out_half_iterations(out_half_iterations[d]),
        .busy                 (busy[d]),
        .status_busy          (status_busy[d])
    );

    soft_decoder_monitor #(
        .NAME       ($sformatf("decoder %0d", d)),
        .MAX_VECTORS(MAX_VECTORS)
    ) u_mon (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cycle                (cycle),
        .s_load_valid         (load_valid[d]),
        .s_load_ready         (load_ready[d]),
        .s_load_beat          (load_beat[d]),
        .s_load_data          (load_data[d]),
        .s_load_tag           (load_tag[d]),
        .s_load_vector        (load_vector[d]),
        .m_out_valid          (out_valid[d]),
        .m_out_ready          (out_ready[d]),
        .m_out_beat           (out_beat[d]),
        .m_out_data           (out_data[d]),
        .m_out_tag            (out_tag[d]),
        .m_out_ok             (out_ok[d]),
        .m_out_half_iterations(out_half_iterations[d])
    );
  end

  // Monitor access by decoder number

  function automatic int in_flight(input int d);
    return (d == 0) ? g_decoder[0].u_mon.in_flight() : g_decoder[1].u_mon.in_flight();
  endfunction

  function automatic bit unloading(input int d);
    return (d == 0) ? g_decoder[0].u_mon.out_started : g_decoder[1].u_mon.out_started;
  endfunction

  task automatic set_policy(input int d, input int ready, input int long_stall, input int long_max);
    if (d == 0) g_decoder[0].u_mon.set_policy(ready, long_stall, long_max);
    else g_decoder[1].u_mon.set_policy(ready, long_stall, long_max);
  endtask

  task automatic set_policy_all(input int ready, input int long_stall, input int long_max);
    for (int d = 0; d < DECODERS; d++) set_policy(d, ready, long_stall, long_max);
  endtask

  // Checks and the final line

  `TRO_BENCH_CHECKS("soft_decoder")

  `TRO_BENCH_FINISH("soft_decoder",
                    passed + g_decoder[0].u_mon.passed + g_decoder[1].u_mon.passed,
                    failed + g_decoder[0].u_mon.failed + g_decoder[1].u_mon.failed)

  initial begin : watchdog
    wait (watchdog_cycles > 0 && cycle >= watchdog_cycles);
    fail_check($sformatf("cycle watchdog expired at %0d cycles", watchdog_cycles));
    finish_test();
  end

  // The status shows a block from its first load beat to its last unload beat
  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < DECODERS; d++) begin
        if (((load_valid[d] && load_ready[d]) || busy[d] || (out_valid[d] && out_ready[d])) &&
            !status_busy[d])
          fail_check($sformatf("decoder %0d holds a block but its status is not busy", d));
      end
    end
  end

  // Bench-side cover counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (in_flight(0) > 0 && in_flight(1) > 0) both_busy_cycles <= both_busy_cycles + 1;
      for (int d = 0; d < DECODERS; d++) begin
        if (load_valid[d] && load_ready[d]) begin
          if (unloading(1 - d)) load_during_unload <= load_during_unload + 1;
          else if (in_flight(1 - d) > 0) load_during_decode <= load_during_decode + 1;
          if (load_beat[d] == 0 && last_load_cycle[1-d] == cycle - 1)
            back_to_back_loads <= back_to_back_loads + 1;
          if (load_beat[d] == `TRO_BEAT_IDX_W'(BEATS - 1)) last_load_cycle[d] <= cycle;
        end
      end
    end
  end

  // Stimulus helpers

  function automatic bit chance(input int permille);
    return ($urandom % 1000) < permille;
  endfunction

  function automatic logic [`TRO_HOLD_W-1:0] random_word();
    logic [`TRO_HOLD_W-1:0] value;
    for (int i = 0; i < `TRO_HOLD_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  task automatic drive_idle(input int d);
    load_valid[d] <= 1'b0;
    load_beat[d]  <= 3'($urandom);
    load_data[d]  <= random_word();
    load_tag[d]   <= `TRO_SOFT_TAG_W'($urandom);
    load_vector[d] <= -1;
  endtask

  task automatic load_vectors(input string dir, output bit ok);
    logic [31:0] count_word[2];
    count_word[0] = 'x;
    count_word[1] = 'x;
    ok = 1'b0;
    $readmemh({dir, "/count.hex"}, count_word);
    if ($isunknown(count_word[0]) || $isunknown(count_word[1]) || count_word[0] == 0 ||
        count_word[0] > MAX_VECTORS || count_word[1] == 0)
      return;
    vector_count = int'(count_word[0]);
    slices = int'(count_word[1]);
    block_word[vector_count*BEATS-1] = 'x;
    result_word[vector_count-1] = 'x;
    $readmemh({dir, "/blocks.hex"}, block_word, 0, vector_count * BEATS - 1);
    $readmemh({dir, "/results.hex"}, result_word, 0, vector_count - 1);
    if ($isunknown(block_word[vector_count*BEATS-1]) || $isunknown(result_word[vector_count-1])) return;
    for (int d = 0; d < DECODERS; d++) begin
      if (d == 0) g_decoder[0].u_mon.load_vectors(dir, vector_count);
      else g_decoder[1].u_mon.load_vectors(dir, vector_count);
    end
    for (int v = 0; v < vector_count; v++) begin
      int slice;
      int kind;
      slice = int'(result_word[v][RESULT_SLICE_LSB+:8]);
      kind = int'(result_word[v][RESULT_KIND_LSB+:4]);
      if (kind == KIND_CLEAN || kind == KIND_CLEAN_SHORTENED_ONES) clean_vectors.push_back(v);
      else if (all_blocks || slice == EVERY_SLICE || slice == (seed - 1) % slices) begin
        slice_vectors.push_back(v);
        if (!result_word[v][RESULT_OK_BIT]) failing_vectors.push_back(v);
      end
    end
    ok = 1'b1;
  endtask

  // One block into decoder d. With gap_permille above zero, idle cycles fall
  // between the beats.
  task automatic load_block(input int d, input int vector, input int gap_permille);
    logic [`TRO_SOFT_TAG_W-1:0] tag;
    tag = `TRO_SOFT_TAG_W'($urandom);
    for (int beat = 0; beat < BEATS; beat++) begin
      if (beat > 0) begin
        while (gap_permille > 0 && chance(gap_permille)) begin
          drive_idle(d);
          @(posedge clk);
        end
      end
      load_valid[d]  <= 1'b1;
      load_beat[d]   <= beat[`TRO_BEAT_IDX_W-1:0];
      load_data[d]   <= block_word[vector*BEATS+beat];
      load_tag[d]    <= tag;
      load_vector[d] <= vector;
      @(posedge clk);
      while (!(rst_n && load_ready[d])) @(posedge clk);
    end
    drive_idle(d);
  endtask

  // Waits until decoder d holds no block, then lets idle cycles pass
  task automatic wait_empty(input int d);
    int waited;
    waited = 0;
    while (in_flight(d) > 0 && waited < DRAIN_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DRAIN_TIMEOUT) fail_check($sformatf("decoder %0d did not drain", d));
  endtask

  task automatic drain();
    for (int d = 0; d < DECODERS; d++) wait_empty(d);
    repeat (4) @(posedge clk);
  endtask

  // Loads as the escalation queue does: one shared load bus, each block to a
  // decoder that holds nothing, back to back when both are free
  task automatic shared_bus(ref int list[$], input int first, input int count, input int gap_permille);
    int next;
    next = 0;
    for (int i = first; i < first + count && i < list.size(); i++) begin
      int target;
      target = -1;
      while (target < 0) begin
        for (int k = 0; k < DECODERS; k++) begin
          int d;
          d = (next + k) % DECODERS;
          if (target < 0 && in_flight(d) == 0) target = d;
        end
        if (target < 0) @(posedge clk);
      end
      load_block(target, list[i], gap_permille);
      next = (target + 1) % DECODERS;
    end
  endtask

  // Each decoder loads on its own, so loads overlap each other and the other
  // decoder's decode and unload. The next block is offered while the last one
  // is still held, and the decoder's ready decides when it goes in.
  task automatic independent(ref int list[$], input int first, input int count, input int gap_max);
    int next_index;
    next_index = first;
    fork
      begin : decoder_0_loads
        int vector;
        while (next_index < first + count && next_index < list.size()) begin
          vector = list[next_index];
          next_index++;
          if (gap_max > 0) repeat ($urandom % gap_max) @(posedge clk);
          load_block(0, vector, 0);
        end
      end
      begin : decoder_1_loads
        int vector;
        while (next_index < first + count && next_index < list.size()) begin
          vector = list[next_index];
          next_index++;
          if (gap_max > 0) repeat ($urandom % gap_max) @(posedge clk);
          load_block(1, vector, 0);
        end
      end
    join
  endtask

  task automatic pulse_reset(input int cycles);
    rst_n <= 1'b0;
    for (int d = 0; d < DECODERS; d++) drive_idle(d);
    repeat (cycles) begin
      @(posedge clk);
      // Offers during reset must not be taken
      for (int d = 0; d < DECODERS; d++) begin
        drive_idle(d);
        load_valid[d] <= chance(500);
        load_beat[d]  <= '0;
      end
    end
    for (int d = 0; d < DECODERS; d++) drive_idle(d);
    rst_n <= 1'b1;
  endtask

  // Tests

  // Every clean block on both decoders: the block must leave unaltered after
  // no half-iteration
  task automatic test_clean();
    int clean_before;
    clean_before = g_decoder[0].u_mon.clean_blocks + g_decoder[1].u_mon.clean_blocks;
    set_policy_all(1000, 0, 0);
    for (int d = 0; d < DECODERS; d++) begin
      foreach (clean_vectors[i]) load_block(d, clean_vectors[i], 0);
    end
    drain();
    if (g_decoder[0].u_mon.clean_blocks + g_decoder[1].u_mon.clean_blocks - clean_before !=
        DECODERS * clean_vectors.size())
      fail_check("clean blocks: not every clean block came back");
    else pass_check();
  endtask

  // A load in the first cycle after reset ends, on both decoders at once
  task automatic test_first_cycle(input int vector);
    @(posedge clk);
    pulse_reset(3);
    fork
      load_block(0, vector, 0);
      load_block(1, clean_vectors[0], 0);
    join
    drain();
    first_cycle_loads++;
  endtask

  // Reset while both decoders hold blocks, then load at once
  task automatic test_reset_in_decode(input int vector_a, input int vector_b, input int delay);
    set_policy_all(1000, 0, 0);
    fork
      load_block(0, vector_a, 0);
      load_block(1, vector_b, 0);
    join
    repeat (delay) @(posedge clk);
    if (in_flight(0) > 0 || in_flight(1) > 0) resets_in_decode++;
    pulse_reset(1 + $urandom % 4);
    fork
      load_block(0, vector_b, 0);
      load_block(1, vector_a, 0);
    join
    drain();
  endtask

  // Reset after part of a block has been loaded, then a whole block at once
  task automatic test_reset_in_load(input int vector, input int beats);
    set_policy_all(1000, 0, 0);
    for (int beat = 0; beat < beats; beat++) begin
      load_valid[0] <= 1'b1;
      load_beat[0]  <= beat[`TRO_BEAT_IDX_W-1:0];
      load_data[0]  <= block_word[vector*BEATS+beat];
      load_tag[0]   <= '0;
      load_vector[0] <= vector;
      @(posedge clk);
      while (!load_ready[0]) @(posedge clk);
    end
    drive_idle(0);
    repeat ($urandom % 4) @(posedge clk);
    pulse_reset(1 + $urandom % 3);
    load_block(0, vector, 0);
    drain();
    resets_in_load++;
  endtask

  // Reset while the output is stalled partway through a frame
  task automatic test_reset_in_unload(input int vector, input int beats_out);
    int waited;
    set_policy(1, 1000, 0, 0);
    set_policy(0, 0, 0, 0);
    load_block(0, vector, 0);
    waited = 0;
    while (!out_valid[0] && waited < BLOCK_CYCLES * 2) begin
      @(posedge clk);
      waited++;
    end
    set_policy(0, 1000, 0, 0);
    repeat (beats_out) @(posedge clk);
    set_policy(0, 0, 0, 0);
    repeat (3) @(posedge clk);
    if (unloading(0)) resets_in_unload++;
    pulse_reset(1 + $urandom % 3);
    set_policy(0, 1000, 0, 0);
    load_block(0, vector, 0);
    drain();
  endtask

  // The seed's share of the noise, stop and row 56 sets in four phases
  task automatic test_slice();
    int quarter;
    quarter = (slice_vectors.size() + 3) / 4;

    // Shared load bus, back to back, no backpressure
    set_policy_all(1000, 0, 0);
    shared_bus(slice_vectors, 0, quarter, 0);
    drain();

    // Each decoder on its own, random gaps, random backpressure
    set_policy_all(700, 0, 0);
    independent(slice_vectors, quarter, quarter, 12);
    drain();

    // Each decoder on its own, back to back, heavy backpressure with long stalls
    set_policy_all(300, 20, 300);
    independent(slice_vectors, 2 * quarter, quarter, 0);
    drain();

    // Shared load bus with gaps inside blocks, one decoder stalled far longer
    set_policy(0, 900, 0, 0);
    set_policy(1, 500, 10, 600);
    shared_bus(slice_vectors, 3 * quarter, slice_vectors.size() - 3 * quarter, 250);
    drain();
    set_policy_all(1000, 0, 0);
  endtask


  function automatic int sum_monitors(input string what, input int index);
    int total;
    total = 0;
    case (what)
      "halves":
      total = g_decoder[0].u_mon.blocks_by_halves[index] + g_decoder[1].u_mon.blocks_by_halves[index];
      "kind": total = g_decoder[0].u_mon.blocks_by_kind[index] + g_decoder[1].u_mon.blocks_by_kind[index];
      "point":
      total = g_decoder[0].u_mon.blocks_by_point[index] + g_decoder[1].u_mon.blocks_by_point[index];
      "failed": total = g_decoder[0].u_mon.blocks_failed_decode + g_decoder[1].u_mon.blocks_failed_decode;
      "failed_equal":
      total = g_decoder[0].u_mon.failed_frames_equal + g_decoder[1].u_mon.failed_frames_equal;
      "flag": total = g_decoder[0].u_mon.blocks_by_flag[index] + g_decoder[1].u_mon.blocks_by_flag[index];
      "checked": total = g_decoder[0].u_mon.blocks_checked + g_decoder[1].u_mon.blocks_checked;
      "stall": total = g_decoder[0].u_mon.stall_cycles_seen + g_decoder[1].u_mon.stall_cycles_seen;
      default: total = 0;
    endcase
    return total;
  endfunction

  // Cover points. Each one is a count of the monitors or the bench, and the
  // covergroup takes a sample in the cycle its count rises, read at the
  // falling edge. The bench also fails a run that misses one.
  typedef enum int {
    CoverStopAfterHalf0,
    CoverStopAfterHalf1,
    CoverStopAfterHalf2,
    CoverStopAfterHalf3,
    CoverStopAfterHalf4,
    CoverStopAfterHalf5,
    CoverStopAfterHalf6,
    CoverStopAfterHalf7,
    CoverStopAfterHalf8,
    CoverFailAfterHalf8,
    CoverKindClean,
    CoverKindCleanShortenedOnes,
    CoverKindStopHalf,
    CoverRow56NoSurvivor,
    CoverCrossingColumnDroppedCandidate,
    CoverLeastReliableTie,
    CoverMetricTie,
    CoverConcurrentWordMissing,
    CoverExtrinsicSaturated,
    CoverSoftInputSaturated,
    CoverNoisePoint0,
    CoverNoisePoint1,
    CoverNoisePoint2,
    CoverNoisePoint3,
    CoverNoisePoint4,
    CoverNoisePoint5,
    CoverNoisePoint6,
    CoverNoisePoint7,
    CoverNoisePoint8,
    CoverNoisePoint9,
    CoverOutputBackpressure,
    CoverBothDecodersBusy,
    CoverBackToBackLoads,
    CoverLoadDuringOtherUnload,
    CoverLoadDuringOtherDecode,
    CoverResetWhileDecoding,
    CoverResetWhileLoading,
    CoverResetWhileUnloading,
    CoverLoadInFirstCycleAfterReset,
    CoverCount
  } cover_e;

  covergroup soft_decoder_cg with function sample (cover_e point);
    halves_cp: coverpoint point {
      bins stop_after_half_0 = {CoverStopAfterHalf0};
      bins stop_after_half_1 = {CoverStopAfterHalf1};
      bins stop_after_half_2 = {CoverStopAfterHalf2};
      bins stop_after_half_3 = {CoverStopAfterHalf3};
      bins stop_after_half_4 = {CoverStopAfterHalf4};
      bins stop_after_half_5 = {CoverStopAfterHalf5};
      bins stop_after_half_6 = {CoverStopAfterHalf6};
      bins stop_after_half_7 = {CoverStopAfterHalf7};
      bins stop_after_half_8 = {CoverStopAfterHalf8};
      bins fail_after_half_8 = {CoverFailAfterHalf8};
    }
    kind_cp: coverpoint point {
      bins kind_clean = {CoverKindClean};
      bins kind_clean_shortened_ones = {CoverKindCleanShortenedOnes};
      bins kind_stop_half = {CoverKindStopHalf};
    }
    flag_cp: coverpoint point {
      bins row_56_no_survivor = {CoverRow56NoSurvivor};
      bins crossing_column_dropped_candidate = {CoverCrossingColumnDroppedCandidate};
      bins least_reliable_tie = {CoverLeastReliableTie};
      bins metric_tie = {CoverMetricTie};
      bins concurrent_word_missing = {CoverConcurrentWordMissing};
      bins extrinsic_saturated = {CoverExtrinsicSaturated};
      bins soft_input_saturated = {CoverSoftInputSaturated};
    }
    noise_cp: coverpoint point {
      bins noise_point_0 = {CoverNoisePoint0};
      bins noise_point_1 = {CoverNoisePoint1};
      bins noise_point_2 = {CoverNoisePoint2};
      bins noise_point_3 = {CoverNoisePoint3};
      bins noise_point_4 = {CoverNoisePoint4};
      bins noise_point_5 = {CoverNoisePoint5};
      bins noise_point_6 = {CoverNoisePoint6};
      bins noise_point_7 = {CoverNoisePoint7};
      bins noise_point_8 = {CoverNoisePoint8};
      bins noise_point_9 = {CoverNoisePoint9};
    }
    traffic_cp: coverpoint point {
      bins output_backpressure = {CoverOutputBackpressure};
      bins both_decoders_busy = {CoverBothDecodersBusy};
      bins back_to_back_loads = {CoverBackToBackLoads};
      bins load_during_other_unload = {CoverLoadDuringOtherUnload};
      bins load_during_other_decode = {CoverLoadDuringOtherDecode};
      bins reset_while_decoding = {CoverResetWhileDecoding};
      bins reset_while_loading = {CoverResetWhileLoading};
      bins reset_while_unloading = {CoverResetWhileUnloading};
      bins load_in_first_cycle_after_reset = {CoverLoadInFirstCycleAfterReset};
    }
  endgroup

  soft_decoder_cg soft_decoder_coverage = new();

  function automatic int cover_count(input cover_e point);
    if (point >= CoverStopAfterHalf0 && point <= CoverStopAfterHalf8)
      return sum_monitors("halves", point - CoverStopAfterHalf0);
    if (point >= CoverRow56NoSurvivor && point <= CoverSoftInputSaturated)
      return sum_monitors("flag", point - CoverRow56NoSurvivor);
    if (point >= CoverNoisePoint0 && point <= CoverNoisePoint9)
      return sum_monitors("point", point - CoverNoisePoint0);
    case (point)
      CoverKindClean: return sum_monitors("kind", KIND_CLEAN);
      CoverKindCleanShortenedOnes: return sum_monitors("kind", KIND_CLEAN_SHORTENED_ONES);
      CoverKindStopHalf: return sum_monitors("kind", KIND_STOP_HALF);
      CoverFailAfterHalf8: return sum_monitors("failed", 0);
      CoverOutputBackpressure: return sum_monitors("stall", 0);
      CoverBothDecodersBusy: return both_busy_cycles;
      CoverBackToBackLoads: return back_to_back_loads;
      CoverLoadDuringOtherUnload: return load_during_unload;
      CoverLoadDuringOtherDecode: return load_during_decode;
      CoverResetWhileDecoding: return resets_in_decode;
      CoverResetWhileLoading: return resets_in_load;
      CoverResetWhileUnloading: return resets_in_unload;
      CoverLoadInFirstCycleAfterReset: return first_cycle_loads;
      default: return 0;
    endcase
  endfunction

  `TRO_COVER_SAMPLE(soft_decoder_coverage)

  `TRO_COVER_CHECK

  task automatic check_covers();
    check_cover_counts();

    for (int d = 0; d < DECODERS; d++) begin
      if (d == 0)
        $display("decoder 0: %0d blocks, load max %0d, unload max %0d, block max %0d, load stalls %0d",
                 g_decoder[0].u_mon.blocks_checked, g_decoder[0].u_mon.load_cycles_max,
                 g_decoder[0].u_mon.unload_cycles_max, g_decoder[0].u_mon.block_cycles_max,
                 g_decoder[0].u_mon.load_stall_cycles_seen);
      else
        $display("decoder 1: %0d blocks, load max %0d, unload max %0d, block max %0d, load stalls %0d",
                 g_decoder[1].u_mon.blocks_checked, g_decoder[1].u_mon.load_cycles_max,
                 g_decoder[1].u_mon.unload_cycles_max, g_decoder[1].u_mon.block_cycles_max,
                 g_decoder[1].u_mon.load_stall_cycles_seen);
    end
    for (int h = 0; h <= HALVES; h++) begin
      int worst;
      worst = g_decoder[0].u_mon.decode_max[h];
      if (g_decoder[1].u_mon.decode_max[h] > worst) worst = g_decoder[1].u_mon.decode_max[h];
      $display("decode cycles after %0d half-iterations: max %0d over %0d blocks", h, worst,
               sum_monitors("halves", h));
    end
    // The frame of a failed block is not defined, so it is reported and not checked
    $display("failed blocks whose frame equals the model's last decisions: %0d of %0d",
             sum_monitors("failed_equal", 0), sum_monitors("failed", 0));
  endtask

  initial begin : main
    bit vectors_ok;
    int expected_blocks;
    passed = 0;
    failed = 0;
    watchdog_cycles = 0;
    both_busy_cycles = 0;
    back_to_back_loads = 0;
    load_during_unload = 0;
    load_during_decode = 0;
    resets_in_decode = 0;
    resets_in_load = 0;
    resets_in_unload = 0;
    first_cycle_loads = 0;
    rst_n = 1'b0;
    for (int d = 0; d < DECODERS; d++) begin
      load_valid[d] = 1'b0;
      load_beat[d] = '0;
      load_data[d] = '0;
      load_tag[d] = '0;
      load_vector[d] = -1;
      last_load_cycle[d] = -10;
    end

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    all_blocks = $test$plusargs("all_blocks");
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/vectors/soft_decoder";
    load_vectors(vector_dir, vectors_ok);
    if (!vectors_ok || clean_vectors.size() == 0 || slice_vectors.size() == 0 ||
        failing_vectors.size() < 4) begin
      fail_check({"cannot read the vector set in ", vector_dir});
      finish_test();
    end

    // Every block may take the longest decode, plus time for the directed tests
    watchdog_cycles = 20000 +
        (slice_vectors.size() + 4 * clean_vectors.size()) * (BLOCK_CYCLES + 64) * 2;
    $display("soft_decoder: seed %0d, %0d blocks of %0d from %s, watchdog %0d cycles", seed,
             slice_vectors.size(), vector_count, vector_dir, watchdog_cycles);

    repeat (5) @(posedge clk);
    for (int d = 0; d < DECODERS; d++) drive_idle(d);
    pulse_reset(4);
    @(posedge clk);

    test_clean();
    test_first_cycle(slice_vectors[0]);
    test_slice();
    // Failing blocks take the full eight half-iterations, so both are still held
    test_reset_in_decode(failing_vectors[0], failing_vectors[1], 1 + $urandom % 100);
    test_reset_in_decode(failing_vectors[2], failing_vectors[3], 150 + $urandom % 100);
    test_reset_in_load(failing_vectors[0], 1 + $urandom % (BEATS - 1));
    test_reset_in_unload(slice_vectors[0], 1 + $urandom % (BEATS - 3));
    test_clean();

    // The blocks held at each reset are dropped, the ones loaded after it come back
    expected_blocks = slice_vectors.size() + 2 * DECODERS * clean_vectors.size() + 2 + 2 * DECODERS + 2;
    if (sum_monitors("checked", 0) != expected_blocks)
      fail_check($sformatf("%0d blocks checked, expected %0d", sum_monitors("checked", 0),
                           expected_blocks));
    else pass_check();

    check_covers();
    finish_test();
  end

endmodule

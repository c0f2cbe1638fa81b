// Pieces shared by the benches and their checkers

`ifndef TRO_BENCH_SVH
`define TRO_BENCH_SVH

// Pass and fail counts of the bench's own checks, for a bench whose module is
// tb_NAME and which counts cycles in cycle
`define TRO_BENCH_CHECKS(NAME) \
  task automatic pass_check(); \
    passed++; \
  endtask \
\
  task automatic fail_check(input string what); \
    failed++; \
    $display("ERROR %0t cycle %0d tb_%s: %s", $time, cycle, NAME, what); \
  endtask

// The final line that the run script reads, with the monitors' counts added
// to the bench's own in TOTAL_PASSED and TOTAL_FAILED
`define TRO_BENCH_FINISH(NAME, TOTAL_PASSED, TOTAL_FAILED) \
  task automatic finish_test(); \
    int total_passed; \
    int total_failed; \
    total_passed = TOTAL_PASSED; \
    total_failed = TOTAL_FAILED; \
    $display("%s: %0d passed, %0d failed", NAME, total_passed, total_failed); \
    if (total_failed != 0) $error("%s failed", NAME); \
    $finish; \
  endtask

// The check task of a bench or agent that prints each failure after PREFIX,
// a string that names the bench and, for an agent, its parameters
`define TRO_BENCH_CHECK(PREFIX) \
  task automatic check(input logic condition, input string what); \
    if (condition) begin \
      passed++; \
    end else begin \
      failed++; \
      $display("%s: %s failed at %0t", PREFIX, what, $time); \
    end \
  endtask

// A random data word of WIDTH bits, drawn a byte at a time
`define TRO_BENCH_RANDOM_WORD(WIDTH) \
  function automatic logic [WIDTH-1:0] random_word(); \
    logic [WIDTH-1:0] word; \
    for (int index = 0; index < WIDTH; index += 8) word[index+:8] = 8'($urandom); \
    return word; \
  endfunction

// A cycle watchdog that ends the test with its final line, counting one
// failure for itself, once CYCLES passes LIMIT
`define TRO_BENCH_WATCHDOG(NAME, CYCLES, LIMIT, PASSED, FAILED) \
  always @(posedge clk) begin \
    if (CYCLES > LIMIT) begin \
      $display("%s: %0d passed, %0d failed", NAME, PASSED, (FAILED) + 1); \
      $fatal(1, "%s: watchdog expired", NAME); \
    end \
  end

// Cover points. The bench declares cover_e, whose last member is CoverCount, and
// cover_count(point), the number of times the point has been hit so far. At
// every falling edge COVERAGE samples each point whose count rose since the
// edge before, and ON_RISE runs for it with the index in point.
`define TRO_COVER_SAMPLE(COVERAGE, ON_RISE=) \
  int cover_seen[CoverCount]; \
\
  initial foreach (cover_seen[point]) cover_seen[point] = 0; \
\
  always @(negedge clk) begin : cover_sample \
    int count; \
    for (int point = 0; point < CoverCount; point++) begin \
      count = cover_count(cover_e'(point)); \
      if (count > cover_seen[point]) begin \
        COVERAGE.sample(cover_e'(point)); \
        ON_RISE \
      end \
      cover_seen[point] = count; \
    end \
  end

// A check of every cover point at the end of the test, as a task named
// check_cover_counts that reports through the bench's pass_check and
// fail_check
`define TRO_COVER_CHECK \
  task automatic check_cover_counts(); \
    cover_e point; \
    for (int index = 0; index < CoverCount; index++) begin \
      point = cover_e'(index); \
      if (cover_count(point) == 0) fail_check($sformatf("cover point %s never hit", point.name())); \
      else pass_check(); \
    end \
  endtask

// Reference CRC-32 of zlib, a byte at a time from a table of the reflected
// polynomial
`define TRO_CRC32_BYTE_TABLE \
  logic [31:0] byte_table[256]; \
\
  initial begin \
    for (int value = 0; value < 256; value++) begin \
      logic [31:0] entry; \
      entry = 32'(value); \
      for (int step = 0; step < 8; step++) begin \
        entry = entry[0] ? ((entry >> 1) ^ 32'hedb88320) : (entry >> 1); \
      end \
      byte_table[value] = entry; \
    end \
  end \
\
  function automatic logic [31:0] byte_update(input logic [31:0] crc, input logic [7:0] value); \
    return (crc >> 8) ^ byte_table[crc[7:0]^value]; \
  endfunction

// Check value of a one at each position of a row or column of the product
// code, for a checker that declares N and CHECK_W
`define TRO_CODE_POSITION_CHECK \
  function automatic logic [CHECK_W-1:0] position_check(int position); \
    logic [`TRO_CODE_PARITY:0] remainder; \
    remainder = 1; \
    for (int step = 0; step < N - 2 - position; step++) begin \
      remainder = remainder << 1; \
      if (remainder[`TRO_CODE_PARITY]) remainder = remainder ^ `TRO_HAMMING_POLY; \
    end \
    if (position == N - 1) remainder = 0; \
    return {1'b1, remainder[`TRO_CODE_PARITY-1:0]}; \
  endfunction

`endif

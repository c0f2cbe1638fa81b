// Testbench of the CRC-32 step at four data widths against a table-driven byte CRC

`include "tro_bench.svh"

module tb_common_crc32;

  localparam int WatchdogCycles = 20000;
  localparam int RandomVectors = 3000;

  // zlib.crc32 of the ASCII string "123456789" and of the bytes 0 to 255
  localparam logic [31:0] ZlibCheckDigits = 32'hcbf43926;
  localparam logic [31:0] ZlibByteRamp = 32'h29058c73;

  logic clk = 1'b0;
  int   cycles = 0;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = !clk;

  // Devices under test
  logic [31:0] crc_in_8, crc_out_8;
  logic [7:0] data_8;
  logic [31:0] crc_in_32, crc_out_32;
  logic [31:0] data_32;
  logic [31:0] crc_in_72, crc_out_72;
  logic [71:0] data_72;
  logic [31:0] crc_in_456, crc_out_456;
  logic [455:0] data_456;

  tro_crc32_step #(
      .DATA_W(8)
  ) u_step_8 (
      .crc_in (crc_in_8),
      .data   (data_8),
      .crc_out(crc_out_8)
  );

  tro_crc32_step #(
      .DATA_W(32)
  ) u_step_32 (
      .crc_in (crc_in_32),
      .data   (data_32),
      .crc_out(crc_out_32)
  );

  tro_crc32_step #(
      .DATA_W(72)
  ) u_step_72 (
      .crc_in (crc_in_72),
      .data   (data_72),
      .crc_out(crc_out_72)
  );

  tro_crc32_step #(
      .DATA_W(456)
  ) u_step_456 (
      .crc_in (crc_in_456),
      .data   (data_456),
      .crc_out(crc_out_456)
  );

  // Watchdog
  always @(posedge clk) cycles <= cycles + 1;

  `TRO_BENCH_WATCHDOG("common_crc32", cycles, WatchdogCycles, passed, failed)

  `TRO_BENCH_CHECK("common_crc32")

  `TRO_CRC32_BYTE_TABLE

  function automatic logic [31:0] reference(input logic [31:0] crc, input logic [455:0] data,
                                            input int width);
    for (int index = 0; index < width; index += 8) begin
      crc = byte_update(crc, data[index+:8]);
    end
    return crc;
  endfunction

  function automatic logic [455:0] random_bits();
    logic [455:0] bits;
    for (int index = 0; index < 456; index += 8) bits[index+:8] = 8'($urandom);
    return bits;
  endfunction

  // Step widths that were checked, from the initial all-ones value or another state
  covergroup step_cg with function sample (int width, bit initial_value);
    width_cp: coverpoint width {
      bins width_8 = {8};
      bins width_32 = {32};
      bins width_72 = {72};
      bins width_456 = {456};
    }
    start_cp: coverpoint initial_value {
      bins all_ones = {1'b1};
      bins other = {1'b0};
    }
  endgroup

  step_cg step_coverage = new();

  task automatic check_step(input logic condition, input string what, input int width,
                            input logic [31:0] state);
    check(condition, what);
    step_coverage.sample(width, state == 32'hffffffff);
  endtask

  task automatic apply();
    @(negedge clk);
    @(posedge clk);
  endtask

  initial begin
    logic [31:0] running;
    logic [71:0] digits;

    // Check digits in one 72-bit step and in nine byte steps
    digits = {"9", "8", "7", "6", "5", "4", "3", "2", "1"};
    crc_in_72 = 32'hffffffff;
    data_72 = digits;
    apply();
    check_step(~crc_out_72 == ZlibCheckDigits, "check digits in one step", 72, crc_in_72);

    running = 32'hffffffff;
    for (int index = 0; index < 9; index++) begin
      crc_in_8 = running;
      data_8   = digits[8*index+:8];
      apply();
      running = crc_out_8;
    end
    check(~running == ZlibCheckDigits, "check digits by bytes");

    // Byte ramp in 32-bit steps
    running = 32'hffffffff;
    for (int index = 0; index < 256; index += 4) begin
      crc_in_32 = running;
      data_32   = {8'(index + 3), 8'(index + 2), 8'(index + 1), 8'(index)};
      apply();
      running = crc_out_32;
    end
    check(~running == ZlibByteRamp, "byte ramp in 32-bit steps");

    // Random state and data against the table reference
    for (int vector = 0; vector < RandomVectors; vector++) begin
      logic [455:0] bits;
      logic [ 31:0] state;
      bits = random_bits();
      state = $urandom;
      crc_in_8 = state;
      data_8 = bits[7:0];
      crc_in_32 = ~state;
      data_32 = bits[31:0];
      crc_in_72 = {state[15:0], state[31:16]};
      data_72 = bits[71:0];
      crc_in_456 = state ^ 32'h5a5a5a5a;
      data_456 = bits;
      apply();
      check_step(crc_out_8 == reference(crc_in_8, bits, 8), "random 8-bit step", 8, crc_in_8);
      check_step(crc_out_32 == reference(crc_in_32, bits, 32), "random 32-bit step", 32, crc_in_32);
      check_step(crc_out_72 == reference(crc_in_72, bits, 72), "random 72-bit step", 72, crc_in_72);
      check_step(crc_out_456 == reference(crc_in_456, bits, 456), "random 456-bit step", 456,
                 crc_in_456);
    end

    $display("common_crc32: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "common_crc32: failures");
    $finish;
  end

endmodule

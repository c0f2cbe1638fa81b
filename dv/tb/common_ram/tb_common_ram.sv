// Testbench of the RAM wrappers in flops and in each macro tiling

`include "tro_bench.svh"

module tb_common_ram;

  localparam int WatchdogCycles = 20000;
  localparam int Accesses = 12000;

  logic clk = 1'b0;
  int   cycles = 0;
  int   accesses = Accesses;

  always #5 clk = !clk;

  // Single port: flops, 256x256 in width, 128x64 in depth, 2048x39,
  // 256x32 and 64x256 in width
  common_ram_sp_agent #(
      .WIDTH (16),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_sp_flops (
      .clk     (clk),
      .accesses(accesses)
  );

  common_ram_sp_agent #(
      .WIDTH (512),
      .DEPTH (192),
      .ADDR_W(8)
  ) u_sp_wide (
      .clk     (clk),
      .accesses(accesses)
  );

  common_ram_sp_agent #(
      .WIDTH (40),
      .DEPTH (300),
      .ADDR_W(9)
  ) u_sp_deep (
      .clk     (clk),
      .accesses(accesses)
  );

  common_ram_sp_agent #(
      .WIDTH (39),
      .DEPTH (2048),
      .ADDR_W(11)
  ) u_sp_long (
      .clk     (clk),
      .accesses(accesses)
  );

  common_ram_sp_agent #(
      .WIDTH (32),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_sp_narrow (
      .clk     (clk),
      .accesses(accesses)
  );

  common_ram_sp_agent #(
      .WIDTH (2048),
      .DEPTH (48),
      .ADDR_W(6)
  ) u_sp_hold (
      .clk     (clk),
      .accesses(accesses)
  );

  // 1R1W: flops, 2x2 regfile tiles, 8 regfile tiles in width
  common_ram_1r1w_agent #(
      .WIDTH (24),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_1r1w_flops (
      .clk     (clk),
      .accesses(accesses)
  );

  common_ram_1r1w_agent #(
      .WIDTH (100),
      .DEPTH (200),
      .ADDR_W(8)
  ) u_1r1w_square (
      .clk     (clk),
      .accesses(accesses)
  );

  common_ram_1r1w_agent #(
      .WIDTH (512),
      .DEPTH (24),
      .ADDR_W(5)
  ) u_1r1w_wide (
      .clk     (clk),
      .accesses(accesses)
  );

  function automatic int total_passed();
    return u_sp_flops.passed + u_sp_wide.passed + u_sp_deep.passed + u_sp_long.passed +
        u_sp_narrow.passed + u_sp_hold.passed + u_1r1w_flops.passed + u_1r1w_square.passed +
        u_1r1w_wide.passed;
  endfunction

  function automatic int total_failed();
    return u_sp_flops.failed + u_sp_wide.failed + u_sp_deep.failed + u_sp_long.failed +
        u_sp_narrow.failed + u_sp_hold.failed + u_1r1w_flops.failed + u_1r1w_square.failed +
        u_1r1w_wide.failed;
  endfunction

  // Watchdog
  always @(posedge clk) cycles <= cycles + 1;

  `TRO_BENCH_WATCHDOG("common_ram", cycles, WatchdogCycles, total_passed(), total_failed())

  initial begin
    int passed;
    int failed;
    int coverage_failed;

    wait (u_sp_flops.done && u_sp_wide.done && u_sp_deep.done && u_sp_long.done &&
          u_sp_narrow.done && u_sp_hold.done && u_1r1w_flops.done && u_1r1w_square.done &&
          u_1r1w_wide.done);
    @(posedge clk);

    // Each array must have returned written data and each 1R1W seen collisions
    coverage_failed = 0;
    if (u_sp_flops.checked_reads < 500 || u_sp_wide.checked_reads < 500 ||
        u_sp_deep.checked_reads < 500 || u_sp_long.checked_reads < 500 ||
        u_sp_narrow.checked_reads < 500 || u_sp_hold.checked_reads < 500 ||
        u_1r1w_flops.checked_reads < 500 || u_1r1w_square.checked_reads < 500 ||
        u_1r1w_wide.checked_reads < 500) begin
      coverage_failed++;
      $display("common_ram: too few checked reads");
    end
    if (u_1r1w_flops.collisions < 50 || u_1r1w_square.collisions < 50 ||
        u_1r1w_wide.collisions < 50) begin
      coverage_failed++;
      $display("common_ram: too few read-write collisions");
    end

    passed = total_passed() + 2 - coverage_failed;
    failed = total_failed() + coverage_failed;
    $display("common_ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "common_ram: failures");
    $finish;
  end

endmodule

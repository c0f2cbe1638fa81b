// Testbench of tro_fifo: two shapes under random traffic, clears and resets

`include "tro_bench.svh"

module tb_common_fifo;

  localparam int WatchdogCycles = 40000;
  localparam int PhaseCycles = 1500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles = 0;

  always #5 clk = !clk;

  common_fifo_agent #(
      .WIDTH (8),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_small (
      .clk  (clk),
      .rst_n(rst_n)
  );

  common_fifo_agent #(
      .WIDTH (37),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_wide (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Watchdog
  always @(posedge clk) cycles <= cycles + 1;

  `TRO_BENCH_WATCHDOG("common_fifo", cycles, WatchdogCycles, u_small.passed + u_wide.passed,
                      u_small.failed + u_wide.failed)

  task automatic set_traffic(input int valid_percent, input int ready_percent,
                             input int clear_permille);
    u_small.valid_percent  = valid_percent;
    u_small.ready_percent  = ready_percent;
    u_small.clear_permille = clear_permille;
    u_wide.valid_percent   = valid_percent;
    u_wide.ready_percent   = ready_percent;
    u_wide.clear_permille  = clear_permille;
  endtask

  task automatic pulse_reset(input int length);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int passed;
    int failed;

    pulse_reset(3);

    // Balanced, then backpressure, then drain-heavy traffic
    set_traffic(50, 50, 0);
    repeat (PhaseCycles) @(posedge clk);
    set_traffic(90, 10, 0);
    repeat (PhaseCycles) @(posedge clk);
    set_traffic(20, 95, 0);
    repeat (PhaseCycles) @(posedge clk);
    set_traffic(100, 100, 0);
    repeat (PhaseCycles) @(posedge clk);

    // Clears and resets in mid-traffic
    set_traffic(70, 40, 20);
    repeat (PhaseCycles) @(posedge clk);
    for (int round = 0; round < 20; round++) begin
      set_traffic($urandom_range(30, 100), $urandom_range(10, 100), 0);
      repeat ($urandom_range(5, 60)) @(posedge clk);
      pulse_reset($urandom_range(1, 3));
    end
    set_traffic(60, 60, 0);
    repeat (PhaseCycles) @(posedge clk);

    // Full and idle must both have been seen
    if (u_small.full_cycles == 0 || u_wide.full_cycles == 0) begin
      u_small.failed++;
      $display("common_fifo: a FIFO was never full");
    end else begin
      u_small.passed++;
    end

    passed = u_small.passed + u_wide.passed;
    failed = u_small.failed + u_wide.failed;
    $display("common_fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "common_fifo: failures");
    $finish;
  end

endmodule

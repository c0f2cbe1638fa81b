// Testbench of tro_replay_buffer: a full-size unit and one built with four
// data entries, each driven by its own agent and reference model

`include "tro_bench.svh"

module tb_replay_buffer;

  localparam int WatchdogCycles = 600000;

  logic clk = 1'b0;
  int   cycles = 0;

  always #5 clk = !clk;

  replay_buffer_agent #(
      .ENTRIES(32),
      .ENTRY_W(5),
      .PATH_ID(3'd2),
      .STEPS  (700),
      .NAME   ("replay_buffer full")
  ) u_full (
      .clk(clk)
  );

  replay_buffer_agent #(
      .ENTRIES(4),
      .ENTRY_W(2),
      .PATH_ID(3'd5),
      .STEPS  (500),
      .NAME   ("replay_buffer small")
  ) u_small (
      .clk(clk)
  );

  // Watchdog
  always @(posedge clk) cycles <= cycles + 1;

  `TRO_BENCH_WATCHDOG("replay_buffer", cycles, WatchdogCycles, u_full.passed + u_small.passed,
                      u_full.failed + u_small.failed)

  initial begin
    int passed;
    int failed;
    wait (u_full.done && u_small.done);
    passed = u_full.passed + u_small.passed;
    failed = u_full.failed + u_small.failed;
    $display("replay_buffer: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "replay_buffer: failures");
    $finish;
  end

endmodule

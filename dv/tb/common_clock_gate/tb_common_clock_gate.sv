// Testbench of tro_clock_gate with enables that change in both clock phases

`include "tro_bench.svh"

module tb_common_clock_gate;

  localparam int WatchdogCycles = 8000;
  localparam int Cycles = 5000;

  logic clk = 1'b0;
  logic enable = 1'b0;
  logic test_enable = 1'b0;
  logic gclk;
  int   cycles = 0;
  int   passed = 0;
  int   failed = 0;
  int   gated_edges = 0;
  int   expected_edges = 0;

  tro_clock_gate u_dut (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .gclk       (gclk)
  );

  `TRO_BENCH_CHECK("common_clock_gate")

  // Watchdog
  always @(posedge clk) cycles <= cycles + 1;

  `TRO_BENCH_WATCHDOG("common_clock_gate", cycles, WatchdogCycles, passed, failed)

  always @(posedge gclk) gated_edges++;

  // What opened the gate at each rising edge, and an enable that moved late
  // in the low phase
  covergroup gate_cg with function sample (bit gate_enable, bit gate_test_enable, bit moved);
    open_cp: coverpoint {gate_enable, gate_test_enable} {
      bins closed = {2'b00};
      bins test_enable_only = {2'b01};
      bins enable_only = {2'b10};
      bins both = {2'b11};
    }
    moved_cp: coverpoint moved {bins enable_moved_late = {1'b1};}
  endgroup

  gate_cg gate_coverage = new();

  // One clock cycle: rising edge at 0, falling edge at 5, enables move at
  // offsets that stay clear of both edges
  initial begin
    logic gate_open;
    bit   moved_late;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // Low phase: the gate may follow the enable
      #1 enable = 1'(($urandom_range(0, 2)) != 0);
      test_enable = ($urandom_range(0, 9) == 0);
      #1 check(!gclk, "gclk low while clk is low");
      moved_late = $urandom_range(0, 3) == 0;
      if (moved_late) #1 enable = !enable;
      gate_open = enable || test_enable;
      gate_coverage.sample(enable, test_enable, moved_late);
      #1 clk = 1'b1;

      // High phase: the gate must hold what it saw at the rising edge
      if (gate_open) expected_edges++;
      #1 check(gclk == gate_open, "gclk in the high phase");
      enable = !enable;
      test_enable = ($urandom_range(0, 3) == 0);
      #2 check(gclk == gate_open, "gclk held after enable moved");
      #2 clk = 1'b0;
      #0 check(!gclk, "gclk falls with clk");
    end
    #2 check(gated_edges == expected_edges, "gated edge count");

    $display("common_clock_gate: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "common_clock_gate: failures");
    $finish;
  end

endmodule

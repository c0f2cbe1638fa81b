// Testbench of tro_rr_arbiter at four sizes, with resets under traffic

`include "tro_bench.svh"

module tb_common_rr_arbiter;

  localparam int WatchdogCycles = 30000;
  localparam int PhaseCycles = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles = 0;

  always #5 clk = !clk;

  common_rr_arbiter_agent #(
      .N(1)
  ) u_one (
      .clk  (clk),
      .rst_n(rst_n)
  );

  common_rr_arbiter_agent #(
      .N(3)
  ) u_three (
      .clk  (clk),
      .rst_n(rst_n)
  );

  common_rr_arbiter_agent #(
      .N(8)
  ) u_eight (
      .clk  (clk),
      .rst_n(rst_n)
  );

  common_rr_arbiter_agent #(
      .N(16)
  ) u_sixteen (
      .clk  (clk),
      .rst_n(rst_n)
  );

  function automatic int total_passed();
    return u_one.passed + u_three.passed + u_eight.passed + u_sixteen.passed;
  endfunction

  function automatic int total_failed();
    return u_one.failed + u_three.failed + u_eight.failed + u_sixteen.failed;
  endfunction

  // Watchdog
  always @(posedge clk) cycles <= cycles + 1;

  `TRO_BENCH_WATCHDOG("common_rr_arbiter", cycles, WatchdogCycles, total_passed(), total_failed())

  task automatic set_traffic(input int new_request_percent, input int advance_percent);
    u_one.new_request_percent = new_request_percent;
    u_one.advance_percent = advance_percent;
    u_three.new_request_percent = new_request_percent;
    u_three.advance_percent = advance_percent;
    u_eight.new_request_percent = new_request_percent;
    u_eight.advance_percent = advance_percent;
    u_sixteen.new_request_percent = new_request_percent;
    u_sixteen.advance_percent = advance_percent;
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

    // Light, saturated and slow-taking traffic
    set_traffic(10, 80);
    repeat (PhaseCycles) @(posedge clk);
    set_traffic(100, 100);
    repeat (PhaseCycles) @(posedge clk);
    set_traffic(60, 20);
    repeat (PhaseCycles) @(posedge clk);

    // Resets under traffic
    for (int round = 0; round < 30; round++) begin
      set_traffic($urandom_range(10, 100), $urandom_range(10, 100));
      repeat ($urandom_range(3, 80)) @(posedge clk);
      pulse_reset($urandom_range(1, 3));
    end
    set_traffic(100, 100);
    repeat (PhaseCycles) @(posedge clk);

    // Saturated traffic must have made the widest arbiter wait its full round
    if (u_sixteen.longest_wait != 15) begin
      u_sixteen.failed++;
      $display("common_rr_arbiter: longest wait at N16 was %0d, expected 15",
               u_sixteen.longest_wait);
    end else begin
      u_sixteen.passed++;
    end

    passed = total_passed();
    failed = total_failed();
    $display("common_rr_arbiter: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "common_rr_arbiter: failures");
    $finish;
  end

endmodule

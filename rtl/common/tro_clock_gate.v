// Clock gate: enable latched while clk is low, then ANDed with clk
module tro_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gclk
);

  reg enable_latch;

  // The latch is the gate's own, so lint's latch warning is waived here
  /* verilator lint_off LATCH */
  always @(clk or enable or test_enable) begin
    if (!clk) begin
      enable_latch = enable || test_enable;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk && enable_latch;

endmodule

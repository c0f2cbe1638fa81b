// Checker for tro_clock_gate: gclk follows the enable seen at the rising edge
module tro_clock_gate_chk (
    input logic clk,
    input logic enable,
    input logic test_enable,
    input logic gclk
);

  logic enable_at_rise;

  always @(posedge clk) enable_at_rise <= enable || test_enable;

  // Sampled at the falling edge, gclk shows the high phase
  a_high_phase :
  assert property (@(negedge clk) !$isunknown(enable_at_rise) |-> gclk == enable_at_rise)
  else
    $error("tro_clock_gate: gclk %0d in a high phase that was enabled %0d", gclk, enable_at_rise);

  // Sampled at the rising edge, gclk shows the low phase
  a_low_phase :
  assert property (@(posedge clk) !gclk)
  else $error("tro_clock_gate: gclk high while clk is low");

endmodule

bind tro_clock_gate tro_clock_gate_chk u_tro_clock_gate_chk (
    .clk        (clk),
    .enable     (enable),
    .test_enable(test_enable),
    .gclk       (gclk)
);

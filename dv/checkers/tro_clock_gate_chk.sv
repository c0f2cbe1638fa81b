// Checker for tro_clock_gate: gclk follows the enable seen at the rising edge
module tro_clock_gate_chk (
    input logic clk,
    input logic enable,
    input logic test_enable,
    input logic gclk
);

  logic enable_at_rise;
  logic rise_seen = 1'b0;

  always @(posedge clk) begin
    enable_at_rise <= enable || test_enable;
    rise_seen <= 1'b1;
  end

  // Sampled at the falling edge, gclk shows the high phase. Before the first
  // rising edge the gate's latch holds whatever it started with.
  a_high_phase :
  assert property (@(negedge clk) rise_seen && !$isunknown(enable_at_rise) |->
      gclk == enable_at_rise)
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

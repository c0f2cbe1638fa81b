// Checker for tro_fifo: handshakes, level and word order.
// Reset is synchronous, so we qualify properties with rst_n as sampled rather
// than with disable iff, which reads the reset after the clock edge.
module tro_fifo_chk #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [ ADDR_W:0] level
);

  logic push;
  logic pop;
  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] model_head;
  int model_level;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Reference queue
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      model.delete();
    end else begin
      if (pop && (model.size() > 0)) void'(model.pop_front());
      if (push) model.push_back(s_data);
    end
  end

  always_comb begin
    model_level = model.size();
    model_head  = (model.size() > 0) ? model[0] : '0;
  end

  initial begin
    a_depth_shape :
    assert (ADDR_W >= 1 && DEPTH == (1 << ADDR_W))
    else $error("tro_fifo: DEPTH %0d must be 2**ADDR_W with ADDR_W at least 1", DEPTH);
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_ready && !m_valid)
  else $error("tro_fifo: transfer offered in reset");

  a_clear_quiet :
  assert property (@(posedge clk) clear |-> !s_ready && !m_valid)
  else $error("tro_fifo: transfer offered in a clear cycle");

  a_level_range :
  assert property (@(posedge clk) rst_n |-> level <= DEPTH)
  else $error("tro_fifo: level %0d above depth", level);

  a_ready_room :
  assert property (@(posedge clk) rst_n && !clear |-> s_ready == (level < DEPTH))
  else $error("tro_fifo: s_ready %0d at level %0d", s_ready, level);

  a_valid_words :
  assert property (@(posedge clk) rst_n && !clear |-> m_valid == (level != 0))
  else $error("tro_fifo: m_valid %0d at level %0d", m_valid, level);

  a_level_model :
  assert property (@(posedge clk) rst_n |-> int'(level) == model_level)
  else $error("tro_fifo: level %0d, model holds %0d", level, model_level);

  a_head_data :
  assert property (@(posedge clk) m_valid |-> m_data == model_head)
  else $error("tro_fifo: head %h, expected %h", m_data, model_head);

  a_head_held :
  assert property (@(posedge clk) m_valid && !m_ready |=> !rst_n || clear || (m_valid && $stable(
      m_data
  )))
  else $error("tro_fifo: head word dropped before it was taken");

  a_level_step :
  assert property (@(posedge clk) rst_n && !clear |=> !rst_n || clear || level == $past(
      level
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("tro_fifo: level step wrong");

endmodule

bind tro_fifo tro_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_tro_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);

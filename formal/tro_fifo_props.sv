// Formal harness for tro_fifo: order, no loss or duplication, level, full, reset
module tro_fifo_props #(
    parameter WIDTH  = 4,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready
);

  // Watched word states
  localparam logic [1:0] WATCH_OUTSIDE = 2'd0;
  localparam logic [1:0] WATCH_INSIDE = 2'd1;
  localparam logic [1:0] WATCH_LEFT = 2'd2;

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic [ ADDR_W:0] level;

  tro_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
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

  // The solver may start the design in any state, so only the harness's first
  // cycle marker has an initial value. It forces a reset in that cycle.
  logic first_cycle_reg = 1'b1;

  // A register that only holds itself starts from any value and keeps it,
  // which is how we let the solver pick the watched value.
  logic [WIDTH-1:0] watch_value_reg;

  logic [ADDR_W:0] model_level_reg;
  logic [1:0] watch_state_reg;
  logic [ADDR_W:0] watch_ahead_reg;
  logic flushed_reg;

  logic flush;
  logic push;
  logic pop;
  logic watch_push;
  logic watch_at_head;

  assign flush = !rst_n || clear;
  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign watch_push = push && (s_data == watch_value_reg) && (watch_state_reg == WATCH_OUTSIDE);
  assign watch_at_head = (watch_state_reg == WATCH_INSIDE) && (watch_ahead_reg == 0);

  always @(posedge clk) begin
    first_cycle_reg <= 1'b0;
    watch_value_reg <= watch_value_reg;
  end

  // Level model
  always @(posedge clk) begin
    if (flush) begin
      model_level_reg <= '0;
    end else begin
      model_level_reg <= model_level_reg + push - pop;
    end
  end

  // Watched word
  always @(posedge clk) begin
    if (flush) begin
      watch_state_reg <= WATCH_OUTSIDE;
      watch_ahead_reg <= '0;
    end else if (watch_push) begin
      watch_state_reg <= WATCH_INSIDE;
      watch_ahead_reg <= model_level_reg - pop;
    end else if (pop && (watch_state_reg == WATCH_INSIDE)) begin
      if (watch_ahead_reg == 0) begin
        watch_state_reg <= WATCH_LEFT;
      end else begin
        watch_ahead_reg <= watch_ahead_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    flushed_reg <= flush;
  end

  // Environment
  m_start_in_reset :
  assume property (@(posedge clk) !first_cycle_reg || !rst_n);

  // The watched value is offered at most once between flushes, so any copy of
  // it at the head is the word we watch.
  m_watch_unique :
  assume property (@(posedge clk) !(s_valid && (s_data == watch_value_reg) && (watch_state_reg != WATCH_OUTSIDE)));

  // Order: the watched word is at the head once every word ahead of it has left
  a_order :
  assert property (@(posedge clk) first_cycle_reg || flush || !watch_at_head || (m_valid && (m_data == watch_value_reg)));

  // No duplication: the watched value is never at the head early or after it left
  a_no_duplicate :
  assert property (@(posedge clk) first_cycle_reg || !(m_valid && (m_data == watch_value_reg)) || watch_at_head);

  // No loss: the watched word stays counted in the level until it leaves
  a_no_loss :
  assert property (@(posedge clk) first_cycle_reg || flush || (watch_state_reg != WATCH_INSIDE) || (level > watch_ahead_reg));

  a_level :
  assert property (@(posedge clk) first_cycle_reg || (level == model_level_reg));

  a_no_push_full :
  assert property (@(posedge clk) first_cycle_reg || !(s_valid && s_ready && (model_level_reg == DEPTH)));

  a_empty_after_reset :
  assert property (@(posedge clk) first_cycle_reg || !flushed_reg || ((level == 0) && !m_valid));

  // Reachability
  always @(posedge clk) begin
    c_full : cover (!first_cycle_reg && (level == DEPTH));
    c_watch_behind_full :
    cover (!first_cycle_reg && (watch_state_reg == WATCH_INSIDE) && (watch_ahead_reg == DEPTH - 1));
    c_watch_leaves : cover (!first_cycle_reg && pop && watch_at_head && (level == DEPTH));
  end

endmodule

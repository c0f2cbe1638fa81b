// Concurrent forms of the FIFO's formal properties, for simulation
// Reset is synchronous, so we qualify properties with rst_n as sampled.
module tro_fifo_sva #(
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

  logic flush;
  logic push;
  logic pop;
  int   push_count;
  int   pop_count;

  assign flush = !rst_n || clear;
  assign push  = s_valid && s_ready;
  assign pop   = m_valid && m_ready;

  // Every word gets a ticket, its push number since the last flush, and its
  // pop must be pop number ticket. We keep the words in a ring indexed by
  // ticket because one simulator does not take a property local variable
  // across until. The ring holds four times the depth, so an entry is
  // overwritten only after a_level has already failed.
  localparam TICKET_W = ADDR_W + 2;

  logic [WIDTH-1:0] word_by_ticket[0:(1 << TICKET_W)-1];

  always @(posedge clk) begin
    if (flush) begin
      push_count <= 0;
      pop_count  <= 0;
    end else begin
      push_count <= push_count + int'(push);
      pop_count  <= pop_count + int'(pop);
    end
  end

  always @(posedge clk) begin
    if (!flush && push) begin
      word_by_ticket[push_count[TICKET_W-1:0]] <= s_data;
    end
  end

  a_order :
  assert property (@(posedge clk) !flush && pop |-> m_data == word_by_ticket[pop_count[TICKET_W-1:0]])
  else $error("tro_fifo: pop %0d shows %h out of order", pop_count, m_data);

  a_no_loss :
  assert property (@(posedge clk) !flush && (push_count > pop_count) |-> m_valid)
  else $error("tro_fifo: %0d words held but none shown", push_count - pop_count);

  a_no_duplicate :
  assert property (@(posedge clk) !flush && m_valid |-> pop_count < push_count)
  else $error("tro_fifo: head shown with every pushed word already popped");

  a_level :
  assert property (@(posedge clk) !flush |-> int'(level) == push_count - pop_count)
  else $error("tro_fifo: level %0d, pushes minus pops %0d", level, push_count - pop_count);

  a_no_push_full :
  assert property (@(posedge clk) !flush && (push_count - pop_count == DEPTH) |-> !s_ready)
  else $error("tro_fifo: push accepted when full");

  a_empty_after_reset :
  assert property (@(posedge clk) flush |=> (level == 0) && !m_valid)
  else $error("tro_fifo: not empty after reset or clear");

endmodule

bind tro_fifo tro_fifo_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_tro_fifo_sva (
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

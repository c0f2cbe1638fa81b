// Synchronous FIFO in flops with valid-ready on both sides.
// The head word is shown on m_data while m_valid is high (first-word
// fall-through). s_ready depends only on the stored level, so a full FIFO
// takes a new word one cycle after a pop. In reset and in a clear cycle
// neither side transfers.
module tro_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ ADDR_W:0] level
);

  reg [WIDTH-1:0] array_reg[0:DEPTH-1];
  reg [ADDR_W:0] wr_ptr_reg;
  reg [ADDR_W:0] rd_ptr_reg;

  wire [ADDR_W:0] level_now = wr_ptr_reg - rd_ptr_reg;
  wire full = level_now[ADDR_W];
  wire empty = (wr_ptr_reg == rd_ptr_reg);
  wire active = rst_n && !clear;
  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = active && !full;
  assign m_valid = active && !empty;
  assign m_data  = array_reg[rd_ptr_reg[ADDR_W-1:0]];
  assign level   = level_now;

  // Pointers
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg <= {(ADDR_W + 1) {1'b0}};
      rd_ptr_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      array_reg[wr_ptr_reg[ADDR_W-1:0]] <= s_data;
    end
  end

endmodule

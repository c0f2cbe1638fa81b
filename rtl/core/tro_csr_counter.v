`include "tro_defs.vh"

// Saturating event counter of the register block. The step is added to the
// low STEP_W bits only, and the high part picks its own value or its
// increment by the carry. The increment comes from registers alone, so an
// event input sees a short adder and a select on its way to the register.
module tro_csr_counter #(
    parameter STEP_W = 8,
    parameter WRITE_COPIES = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [STEP_W-1:0] step,

    // Register write of the access phase, as equal copies of one select
    input wire [WRITE_COPIES-1:0] write,
    input wire [`TRO_APB_DATA_W-1:0] write_value,

    output wire [`TRO_APB_DATA_W-1:0] count,
    output wire                       reached
);

  localparam COUNT_W = `TRO_APB_DATA_W;
  localparam HIGH_W = COUNT_W - STEP_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam COPY_W = (COUNT_W + WRITE_COPIES - 1) / WRITE_COPIES;

  reg  [COUNT_W-1:0] count_reg;

  // A write replaces the old value, and the step of the same cycle still adds.
  // Each copy of the write select takes COPY_W bits.
  wire [COUNT_W-1:0] base;
  genvar index;
  generate
    for (index = 0; index < COUNT_W; index = index + 1) begin : g_bit
      assign base[index] = write[index/COPY_W] ? write_value[index] : count_reg[index];
    end
  endgenerate

  // Low part with the step
  wire [STEP_W:0] low_sum = {1'b0, base[STEP_W-1:0]} + {1'b0, step};
  wire carry = low_sum[STEP_W];

  // High part and its increment
  wire [HIGH_W-1:0] high = base[COUNT_W-1:STEP_W];
  wire [HIGH_W-1:0] high_up = high + {{(HIGH_W - 1) {1'b0}}, 1'b1};
  wire high_full = &high;

  wire overflow = carry && high_full;
  wire [HIGH_W-1:0] high_next = carry ? high_up : high;

  wire [COUNT_W-1:0] count_next = overflow ? COUNT_MAX : {high_next, low_sum[STEP_W-1:0]};

  // The maximum is reached from below when the high part is full and the low
  // part carries out or lands on all ones
  wire next_full = high_full && (carry || &low_sum[STEP_W-1:0]);

  assign reached = next_full && (count_reg != COUNT_MAX);

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign count = count_reg;

endmodule

`include "tro_defs.vh"

// One block of counter words of the register block: GROUPS groups of COUNT
// counters, each group STRIDE words apart in a span of 2**SPAN_W words. The
// words past COUNT in a group and the groups past GROUPS are holes that read
// zero and are not mapped.
module tro_csr_counter_block #(
    parameter GROUPS = 8,
    parameter STRIDE = 16,
    parameter COUNT = 15,
    parameter SPAN_W = 7,
    parameter STEP_W = 8,
    parameter WRITE_COPIES = 3
) (
    input wire clk,
    input wire rst_n,

    // Counter write of the first access cycle, and its word in the span
    input wire                       write,
    input wire [         SPAN_W-1:0] slot,
    input wire [`TRO_APB_DATA_W-1:0] write_value,

    // Steps, group g counter i at g * COUNT + i
    input wire [GROUPS*COUNT*STEP_W-1:0] steps,

    // Read of the first access cycle
    output wire                       read_mapped,
    output wire [`TRO_APB_DATA_W-1:0] read_value,

    // A counter of the block reaches its maximum
    output wire reached
);

  localparam DATA_W = `TRO_APB_DATA_W;
  localparam SPAN = 1 << SPAN_W;
  localparam COUNTERS = GROUPS * COUNT;

  wire [COUNTERS*DATA_W-1:0] counts;
  wire [COUNTERS-1:0] counter_reached;
  wire [COUNTERS*WRITE_COPIES-1:0] write_selects;
  wire [SPAN*DATA_W-1:0] read_words;
  wire [SPAN-1:0] present;

  genvar group;
  genvar counter;
  generate
    for (group = 0; group < SPAN / STRIDE; group = group + 1) begin : g_group
      for (counter = 0; counter < STRIDE; counter = counter + 1) begin : g_counter
        localparam DENSE = group * COUNT + counter;
        localparam SLOT = group * STRIDE + counter;
        if (group < GROUPS && counter < COUNT) begin : g_present
          // The write is decoded a cycle ahead, which keeps the decode off
          // the path through the counter adder. It is registered in copies
          // that split the bits of the count between them, because one
          // register is too slow to drive all of them. Keep stops synthesis
          // from joining the copies.
          (* keep *) reg [WRITE_COPIES-1:0] write_reg;
          always @(posedge clk) begin
            if (!rst_n) begin
              write_reg <= {WRITE_COPIES{1'b0}};
            end else begin
              write_reg <= {WRITE_COPIES{write && slot == SLOT}};
            end
          end

          assign write_selects[DENSE*WRITE_COPIES+:WRITE_COPIES] = write_reg;

          tro_csr_counter #(
              .STEP_W      (STEP_W),
              .WRITE_COPIES(WRITE_COPIES)
          ) u_counter (
              .clk        (clk),
              .rst_n      (rst_n),
              .step       (steps[DENSE*STEP_W+:STEP_W]),
              .write      (write_selects[DENSE*WRITE_COPIES+:WRITE_COPIES]),
              .write_value(write_value),
              .count      (counts[DENSE*DATA_W+:DATA_W]),
              .reached    (counter_reached[DENSE])
          );

          assign read_words[SLOT*DATA_W+:DATA_W] = counts[DENSE*DATA_W+:DATA_W];
          assign present[SLOT] = 1'b1;
        end else begin : g_hole
          assign read_words[SLOT*DATA_W+:DATA_W] = {DATA_W{1'b0}};
          assign present[SLOT] = 1'b0;
        end
      end
    end
  endgenerate

  assign read_mapped = present[slot];
  assign read_value = read_words[slot*DATA_W+:DATA_W];
  assign reached = |counter_reached;

endmodule

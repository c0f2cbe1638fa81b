`include "tro_defs.vh"

// Merge of two sorted lists into the LR smallest. Every element of list a
// sits at a lower position than every element of list b, so a key tie goes
// to a and only the keys are compared.
module tro_sd_lr_merge #(
    parameter A_LENGTH = 4,
    parameter B_LENGTH = 4,
    parameter ELEMENT_W = 12,
    parameter KEY_W = 5
) (
    input wire [A_LENGTH*ELEMENT_W-1:0] list_a,
    input wire [B_LENGTH*ELEMENT_W-1:0] list_b,
    output reg  [((A_LENGTH + B_LENGTH < `TRO_LR) ? A_LENGTH + B_LENGTH : `TRO_LR)*ELEMENT_W-1:0] merged
);

  localparam OUT_LENGTH = (A_LENGTH + B_LENGTH < `TRO_LR) ? A_LENGTH + B_LENGTH : `TRO_LR;
  localparam RANK_W = 4;

  reg [RANK_W-1:0] rank_a[0:A_LENGTH-1];
  reg [RANK_W-1:0] rank_b[0:B_LENGTH-1];
  integer i;
  integer j;
  integer k;

  // Rank of each element in the merged order
  always @(*) begin
    for (i = 0; i < A_LENGTH; i = i + 1) begin
      rank_a[i] = i[RANK_W-1:0];
      for (j = 0; j < B_LENGTH; j = j + 1) begin
        if (list_b[ELEMENT_W*j+:KEY_W] < list_a[ELEMENT_W*i+:KEY_W]) begin
          rank_a[i] = rank_a[i] + 1'b1;
        end
      end
    end
    for (j = 0; j < B_LENGTH; j = j + 1) begin
      rank_b[j] = j[RANK_W-1:0];
      for (i = 0; i < A_LENGTH; i = i + 1) begin
        if (list_a[ELEMENT_W*i+:KEY_W] <= list_b[ELEMENT_W*j+:KEY_W]) begin
          rank_b[j] = rank_b[j] + 1'b1;
        end
      end
    end
  end

  // One-hot select of each output place
  always @(*) begin
    merged = {OUT_LENGTH * ELEMENT_W{1'b0}};
    for (k = 0; k < OUT_LENGTH; k = k + 1) begin
      for (i = 0; i < A_LENGTH; i = i + 1) begin
        if (rank_a[i] == k[RANK_W-1:0]) begin
          merged[ELEMENT_W*k+:ELEMENT_W] = merged[ELEMENT_W*k+:ELEMENT_W] |
              list_a[ELEMENT_W*i+:ELEMENT_W];
        end
      end
      for (j = 0; j < B_LENGTH; j = j + 1) begin
        if (rank_b[j] == k[RANK_W-1:0]) begin
          merged[ELEMENT_W*k+:ELEMENT_W] = merged[ELEMENT_W*k+:ELEMENT_W] |
              list_b[ELEMENT_W*j+:ELEMENT_W];
        end
      end
    end
  end

endmodule

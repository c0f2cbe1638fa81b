`include "tro_defs.vh"

// Search for the Lr least reliable positions of one line, as a merge tree
// over four pipeline stages. The last merge is left unregistered for the
// caller. Shortened positions carry a key above every magnitude.
module tro_sd_least_reliable (
    input  wire                                  clk,
    input  wire [`TRO_CODE_N*`TRO_CHANNEL_W-1:0] magnitude,
    input  wire [               `TRO_CODE_N-1:0] hard,
    input  wire [               `TRO_CODE_N-1:0] shortened,
    // Least reliable first, each {hard, position, key}
    output wire [           `TRO_LR*(1+6+5)-1:0] least
);

  localparam N = `TRO_CODE_N;
  localparam LR = `TRO_LR;
  localparam MAG_W = `TRO_CHANNEL_W;
  localparam POS_W = 6;
  localparam KEY_W = MAG_W + 1;
  localparam ELEMENT_W = 1 + POS_W + KEY_W;

  // Leaves
  wire [N*ELEMENT_W-1:0] leaf;
  genvar position;
  generate
    for (position = 0; position < N; position = position + 1) begin : g_leaf
      localparam [POS_W-1:0] POSITION = position;
      assign leaf[ELEMENT_W*position+:ELEMENT_W] = {
        hard[position], POSITION, shortened[position], magnitude[MAG_W*position+:MAG_W]
      };
    end
  endgenerate

  // Level 1 and 2: 16 lists of four
  localparam LIST_W = LR * ELEMENT_W;
  localparam QUADS = 16;
  localparam MERGED_LEVELS = 3;
  localparam TREE_LISTS = 2 * QUADS - 2;

  // Every registered list of the tree: the 16 quads, then the 8, 4 and 2
  // lists of levels 3 to 5, so level l starts at list 2 * QUADS - (2 * QUADS >> l)
  wire [TREE_LISTS*LIST_W-1:0] tree_next;
  reg [TREE_LISTS*LIST_W-1:0] tree_reg;

  wire [32*2*ELEMENT_W-1:0] pair;
  genvar index;
  generate
    for (index = 0; index < 32; index = index + 1) begin : g_pair
      tro_sd_lr_merge #(
          .A_LENGTH (1),
          .B_LENGTH (1),
          .ELEMENT_W(ELEMENT_W),
          .KEY_W    (KEY_W)
      ) u_merge (
          .list_a(leaf[ELEMENT_W*(2*index)+:ELEMENT_W]),
          .list_b(leaf[ELEMENT_W*(2*index+1)+:ELEMENT_W]),
          .merged(pair[2*ELEMENT_W*index+:2*ELEMENT_W])
      );
    end
    for (index = 0; index < QUADS; index = index + 1) begin : g_quad
      tro_sd_lr_merge #(
          .A_LENGTH (2),
          .B_LENGTH (2),
          .ELEMENT_W(ELEMENT_W),
          .KEY_W    (KEY_W)
      ) u_merge (
          .list_a(pair[2*ELEMENT_W*(2*index)+:2*ELEMENT_W]),
          .list_b(pair[2*ELEMENT_W*(2*index+1)+:2*ELEMENT_W]),
          .merged(tree_next[LIST_W*index+:LIST_W])
      );
    end
  endgenerate

  // Levels 3 to 5, one a stage
  genvar level;
  generate
    for (level = 1; level <= MERGED_LEVELS; level = level + 1) begin : g_level
      localparam IN_BASE = 2 * QUADS - ((2 * QUADS) >> (level - 1));
      localparam OUT_BASE = 2 * QUADS - ((2 * QUADS) >> level);
      localparam LISTS = QUADS >> level;

      for (index = 0; index < LISTS; index = index + 1) begin : g_merge
        tro_sd_lr_merge #(
            .A_LENGTH (LR),
            .B_LENGTH (LR),
            .ELEMENT_W(ELEMENT_W),
            .KEY_W    (KEY_W)
        ) u_merge (
            .list_a(tree_reg[LIST_W*(IN_BASE+2*index)+:LIST_W]),
            .list_b(tree_reg[LIST_W*(IN_BASE+2*index+1)+:LIST_W]),
            .merged(tree_next[LIST_W*(OUT_BASE+index)+:LIST_W])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    tree_reg <= tree_next;
  end

  // Level 6, unregistered
  tro_sd_lr_merge #(
      .A_LENGTH (LR),
      .B_LENGTH (LR),
      .ELEMENT_W(ELEMENT_W),
      .KEY_W    (KEY_W)
  ) u_final (
      .list_a(tree_reg[LIST_W*(TREE_LISTS-2)+:LIST_W]),
      .list_b(tree_reg[LIST_W*(TREE_LISTS-1)+:LIST_W]),
      .merged(least)
  );

endmodule

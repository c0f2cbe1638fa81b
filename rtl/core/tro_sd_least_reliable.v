`include "tro_defs.vh"

// Search for the Lr least reliable positions of one line, as a merge tree
// over four pipeline stages. The last merge is left unregistered for the
// caller. Shortened positions carry a key above every magnitude.
module tro_sd_least_reliable (
    input  wire                                  clk,
    input  wire [`TRO_CODE_N*`TRO_CHANNEL_W-1:0] magnitude,
    input  wire [              `TRO_CODE_N-1:0] hard,
    input  wire [              `TRO_CODE_N-1:0] shortened,
    // Least reliable first, each {hard, position, key}
    output wire [          `TRO_LR*(1+6+5)-1:0] least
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
  wire [32*2*ELEMENT_W-1:0] pair;
  wire [16*LR*ELEMENT_W-1:0] quad_next;
  reg  [16*LR*ELEMENT_W-1:0] quad_reg;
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
    for (index = 0; index < 16; index = index + 1) begin : g_quad
      tro_sd_lr_merge #(
          .A_LENGTH (2),
          .B_LENGTH (2),
          .ELEMENT_W(ELEMENT_W),
          .KEY_W    (KEY_W)
      ) u_merge (
          .list_a(pair[2*ELEMENT_W*(2*index)+:2*ELEMENT_W]),
          .list_b(pair[2*ELEMENT_W*(2*index+1)+:2*ELEMENT_W]),
          .merged(quad_next[LR*ELEMENT_W*index+:LR*ELEMENT_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    quad_reg <= quad_next;
  end

  // Level 3
  wire [8*LR*ELEMENT_W-1:0] eight_next;
  reg  [8*LR*ELEMENT_W-1:0] eight_reg;
  generate
    for (index = 0; index < 8; index = index + 1) begin : g_eight
      tro_sd_lr_merge #(
          .A_LENGTH (LR),
          .B_LENGTH (LR),
          .ELEMENT_W(ELEMENT_W),
          .KEY_W    (KEY_W)
      ) u_merge (
          .list_a(quad_reg[LR*ELEMENT_W*(2*index)+:LR*ELEMENT_W]),
          .list_b(quad_reg[LR*ELEMENT_W*(2*index+1)+:LR*ELEMENT_W]),
          .merged(eight_next[LR*ELEMENT_W*index+:LR*ELEMENT_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    eight_reg <= eight_next;
  end

  // Level 4
  wire [4*LR*ELEMENT_W-1:0] sixteen_next;
  reg  [4*LR*ELEMENT_W-1:0] sixteen_reg;
  generate
    for (index = 0; index < 4; index = index + 1) begin : g_sixteen
      tro_sd_lr_merge #(
          .A_LENGTH (LR),
          .B_LENGTH (LR),
          .ELEMENT_W(ELEMENT_W),
          .KEY_W    (KEY_W)
      ) u_merge (
          .list_a(eight_reg[LR*ELEMENT_W*(2*index)+:LR*ELEMENT_W]),
          .list_b(eight_reg[LR*ELEMENT_W*(2*index+1)+:LR*ELEMENT_W]),
          .merged(sixteen_next[LR*ELEMENT_W*index+:LR*ELEMENT_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    sixteen_reg <= sixteen_next;
  end

  // Level 5
  wire [2*LR*ELEMENT_W-1:0] half_next;
  reg  [2*LR*ELEMENT_W-1:0] half_reg;
  generate
    for (index = 0; index < 2; index = index + 1) begin : g_half
      tro_sd_lr_merge #(
          .A_LENGTH (LR),
          .B_LENGTH (LR),
          .ELEMENT_W(ELEMENT_W),
          .KEY_W    (KEY_W)
      ) u_merge (
          .list_a(sixteen_reg[LR*ELEMENT_W*(2*index)+:LR*ELEMENT_W]),
          .list_b(sixteen_reg[LR*ELEMENT_W*(2*index+1)+:LR*ELEMENT_W]),
          .merged(half_next[LR*ELEMENT_W*index+:LR*ELEMENT_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    half_reg <= half_next;
  end

  // Level 6, unregistered
  tro_sd_lr_merge #(
      .A_LENGTH (LR),
      .B_LENGTH (LR),
      .ELEMENT_W(ELEMENT_W),
      .KEY_W    (KEY_W)
  ) u_final (
      .list_a(half_reg[0+:LR*ELEMENT_W]),
      .list_b(half_reg[LR*ELEMENT_W+:LR*ELEMENT_W]),
      .merged(least)
  );

endmodule

`include "tro_defs.vh"

// 1R1W RAM wrapper with a one-cycle registered read.
// Arrays of up to 4,096 bits are flops, larger ones are tiled from
// fakeregfile_128x64 macros. A read of the word written in the same cycle
// returns the new data. The macro does not define that case, so the wrapper
// bypasses the write data around it.
module tro_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  localparam FLOP_MAX_BITS = `TRO_RAM_FLOP_MAX_BITS;
  localparam MACRO_W = 64;
  localparam MACRO_ADDR_W = 7;

  function integer clog2;
    input integer value;
    integer rest;
    begin
      clog2 = 0;
      for (rest = value - 1; rest > 0; rest = rest >> 1) clog2 = clog2 + 1;
    end
  endfunction

  wire collision = rd_en && wr_en && (rd_addr == wr_addr);

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] array_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          array_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= collision ? wr_data : array_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros
      localparam TILES_W = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam TILES_D = (DEPTH + (1 << MACRO_ADDR_W) - 1) >> MACRO_ADDR_W;
      localparam BANK_W = (TILES_D > 1) ? clog2(TILES_D) : 1;
      localparam FULL_ADDR_W = (ADDR_W > MACRO_ADDR_W + BANK_W) ? ADDR_W : MACRO_ADDR_W + BANK_W;
      localparam ROW_W = TILES_W * MACRO_W;

      wire [FULL_ADDR_W-1:0] rd_full_addr;
      wire [FULL_ADDR_W-1:0] wr_full_addr;
      wire [BANK_W-1:0] rd_bank;
      wire [BANK_W-1:0] wr_bank;
      wire [ROW_W-1:0] row_wr_data;
      wire [TILES_D*ROW_W-1:0] bank_rd_data;
      wire [WIDTH-1:0] macro_rd_data;
      reg collision_reg;
      reg [WIDTH-1:0] bypass_reg;

      // Address split
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign rd_full_addr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_full_addr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      end else begin : g_addr_full
        assign rd_full_addr = rd_addr;
        assign wr_full_addr = wr_addr;
      end
      assign rd_bank = rd_full_addr[MACRO_ADDR_W+BANK_W-1:MACRO_ADDR_W];
      assign wr_bank = wr_full_addr[MACRO_ADDR_W+BANK_W-1:MACRO_ADDR_W];

      // Write data padded to whole macros
      if (ROW_W > WIDTH) begin : g_data_pad
        assign row_wr_data = {{(ROW_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data_full
        assign row_wr_data = wr_data;
      end

      genvar depth_index;
      genvar width_index;
      for (depth_index = 0; depth_index < TILES_D; depth_index = depth_index + 1) begin : g_bank
        for (width_index = 0; width_index < TILES_W; width_index = width_index + 1) begin : g_tile
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (rd_en && (rd_bank == depth_index)),
              .raddr_in (rd_full_addr[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_rd_data[depth_index*ROW_W+width_index*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (wr_en && (wr_bank == depth_index)),
              .waddr_in (wr_full_addr[MACRO_ADDR_W-1:0]),
              .wdata_in (row_wr_data[width_index*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end

      // Read bank and write bypass
      always @(posedge clk) begin
        if (rd_en) begin
          collision_reg <= collision;
        end
        if (collision) begin
          bypass_reg <= wr_data;
        end
      end

      if (TILES_D > 1) begin : g_bank_mux
        reg [BANK_W-1:0] rd_bank_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_bank_reg <= rd_bank;
          end
        end

        // Unused bank codes read zeros to keep the select inside the vector
        localparam BANKS_PADDED = 1 << BANK_W;
        wire [BANKS_PADDED*ROW_W-1:0] padded_rdata;

        if (BANKS_PADDED > TILES_D) begin : g_pad
          assign padded_rdata = {{((BANKS_PADDED - TILES_D) * ROW_W) {1'b0}}, bank_rd_data};
        end else begin : g_exact
          assign padded_rdata = bank_rd_data;
        end

        assign macro_rd_data = padded_rdata[rd_bank_reg*ROW_W+:WIDTH];
      end else begin : g_one_bank
        assign macro_rd_data = bank_rd_data[WIDTH-1:0];
      end

      assign rd_data = collision_reg ? bypass_reg : macro_rd_data;
    end
  endgenerate

endmodule

`include "tro_defs.vh"

// Single-port RAM wrapper with a one-cycle registered read.
// Arrays of up to 4,096 bits are flops. Larger arrays are tiled from ASAP7
// fakeram macros in width and depth, and we pick the shape with the least
// placed area (macro plus halo) for the whole array. Read data is defined only
// in the cycle after a read.
module tro_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam FLOP_MAX_BITS = `TRO_RAM_FLOP_MAX_BITS;

  // Macro shapes
  localparam SHAPE_256X256 = 0;
  localparam SHAPE_64X256 = 1;
  localparam SHAPE_128X64 = 2;
  localparam SHAPE_2048X39 = 3;
  localparam SHAPE_256X32 = 4;

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        SHAPE_256X256: shape_width = 256;
        SHAPE_64X256:  shape_width = 256;
        SHAPE_128X64:  shape_width = 64;
        SHAPE_2048X39: shape_width = 39;
        default:       shape_width = 32;
      endcase
    end
  endfunction

  function integer shape_addr_w;
    input integer shape;
    begin
      case (shape)
        SHAPE_256X256: shape_addr_w = 8;
        SHAPE_64X256:  shape_addr_w = 6;
        SHAPE_128X64:  shape_addr_w = 7;
        SHAPE_2048X39: shape_addr_w = 11;
        default:       shape_addr_w = 8;
      endcase
    end
  endfunction

  // Placed area in units of 0.01 um2, from the LEF size plus a 2 um halo
  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        SHAPE_256X256: shape_area = 327800;
        SHAPE_64X256:  shape_area = 189230;
        SHAPE_128X64:  shape_area = 53040;
        SHAPE_2048X39: shape_area = 415070;
        default:       shape_area = 56860;
      endcase
    end
  endfunction

  function integer tiles;
    input integer shape;
    begin
      tiles = ((WIDTH + shape_width(shape) - 1) / shape_width(shape)) *
          ((DEPTH + (1 << shape_addr_w(shape)) - 1) >> shape_addr_w(shape));
    end
  endfunction

  function integer best_shape;
    input integer unused;
    integer shape;
    integer best_cost;
    begin
      best_shape = SHAPE_256X256;
      best_cost  = tiles(SHAPE_256X256) * shape_area(SHAPE_256X256);
      for (shape = SHAPE_64X256; shape <= SHAPE_256X32; shape = shape + 1) begin
        if (tiles(shape) * shape_area(shape) < best_cost) begin
          best_shape = shape;
          best_cost  = tiles(shape) * shape_area(shape);
        end
      end
    end
  endfunction

  function integer clog2;
    input integer value;
    integer rest;
    begin
      clog2 = 0;
      for (rest = value - 1; rest > 0; rest = rest >> 1) clog2 = clog2 + 1;
    end
  endfunction

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] array_reg [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            array_reg[addr] <= wdata;
          end else begin
            rdata_reg <= array_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros
      localparam SHAPE = best_shape(0);
      localparam MACRO_W = shape_width(SHAPE);
      localparam MACRO_ADDR_W = shape_addr_w(SHAPE);
      localparam TILES_W = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam TILES_D = (DEPTH + (1 << MACRO_ADDR_W) - 1) >> MACRO_ADDR_W;
      localparam BANK_W = (TILES_D > 1) ? clog2(TILES_D) : 1;
      localparam FULL_ADDR_W = (ADDR_W > MACRO_ADDR_W + BANK_W) ? ADDR_W : MACRO_ADDR_W + BANK_W;
      localparam ROW_W = TILES_W * MACRO_W;

      wire [FULL_ADDR_W-1:0] full_addr;
      wire [MACRO_ADDR_W-1:0] word_addr;
      wire [BANK_W-1:0] bank;
      wire [ROW_W-1:0] row_wdata;
      wire [TILES_D*ROW_W-1:0] bank_rdata;

      // Address split
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign full_addr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_full
        assign full_addr = addr;
      end
      assign word_addr = full_addr[MACRO_ADDR_W-1:0];
      assign bank = full_addr[MACRO_ADDR_W+BANK_W-1:MACRO_ADDR_W];

      // Write data padded to whole macros
      if (ROW_W > WIDTH) begin : g_data_pad
        assign row_wdata = {{(ROW_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_data_full
        assign row_wdata = wdata;
      end

      genvar depth_index;
      genvar width_index;
      for (depth_index = 0; depth_index < TILES_D; depth_index = depth_index + 1) begin : g_bank
        for (width_index = 0; width_index < TILES_W; width_index = width_index + 1) begin : g_tile
          tro_ram_sp_tile #(
              .SHAPE (SHAPE),
              .DATA_W(MACRO_W),
              .ADDR_W(MACRO_ADDR_W)
          ) u_tile (
              .clk  (clk),
              .en   (en && (bank == depth_index)),
              .we   (we),
              .addr (word_addr),
              .wdata(row_wdata[width_index*MACRO_W+:MACRO_W]),
              .rdata(bank_rdata[depth_index*ROW_W+width_index*MACRO_W+:MACRO_W])
          );
        end
      end

      // Bank of the last read
      if (TILES_D > 1) begin : g_bank_mux
        reg [BANK_W-1:0] bank_reg;

        always @(posedge clk) begin
          if (en && !we) begin
            bank_reg <= bank;
          end
        end

        // Unused bank codes read zeros to keep the select inside the vector
        localparam BANKS_PADDED = 1 << BANK_W;
        wire [BANKS_PADDED*ROW_W-1:0] padded_rdata;

        if (BANKS_PADDED > TILES_D) begin : g_pad
          assign padded_rdata = {{((BANKS_PADDED - TILES_D) * ROW_W) {1'b0}}, bank_rdata};
        end else begin : g_exact
          assign padded_rdata = bank_rdata;
        end

        assign rdata = padded_rdata[bank_reg*ROW_W+:WIDTH];
      end else begin : g_one_bank
        assign rdata = bank_rdata[WIDTH-1:0];
      end
    end
  endgenerate

endmodule

// One single-port SRAM macro of the chosen shape
module tro_ram_sp_tile #(
    parameter SHAPE  = 0,
    parameter DATA_W = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wdata,
    output wire [DATA_W-1:0] rdata
);

  // Shape codes, kept in step with tro_ram_sp
  localparam SHAPE_256X256 = 0;
  localparam SHAPE_64X256 = 1;
  localparam SHAPE_128X64 = 2;
  localparam SHAPE_2048X39 = 3;
  localparam SHAPE_256X32 = 4;

  generate
    if (SHAPE == SHAPE_256X256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (SHAPE == SHAPE_64X256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (SHAPE == SHAPE_128X64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (SHAPE == SHAPE_2048X39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (SHAPE == SHAPE_256X32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endgenerate

endmodule

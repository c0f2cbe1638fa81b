// Behavioural model of the ASAP7 fakeregfile_128x64 1R1W macro
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] array_reg[0:127];

  // A write mask bit of one writes that data bit
  always @(posedge wclk) begin
    if (wen_in) begin
      array_reg[waddr_in] <= (array_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word being written is not specified for the macro, so the
  // model returns unknowns for it.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= array_reg[raddr_in];
      end
    end
  end

endmodule

// Behavioural model of the ASAP7 fakeram7_64x256 single-port macro
module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] array_reg[0:63];

  // The macro's read port is not specified during a write, so the model
  // drives unknowns there to keep users from relying on it.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        array_reg[addr_in] <= wd_in;
        rd_out <= {256{1'bx}};
      end else begin
        rd_out <= array_reg[addr_in];
      end
    end
  end

endmodule

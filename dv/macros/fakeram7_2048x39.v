// Behavioural model of the ASAP7 fakeram7_2048x39 single-port macro
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg [38:0] array_reg[0:2047];

  // The macro's read port is not specified during a write, so the model
  // drives unknowns there to keep users from relying on it.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        array_reg[addr_in] <= wd_in;
        rd_out <= {39{1'bx}};
      end else begin
        rd_out <= array_reg[addr_in];
      end
    end
  end

endmodule

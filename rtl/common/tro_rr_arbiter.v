// Round-robin arbiter with a one-hot grant in the same cycle.
// The requester after the last taken grant has the highest priority. The
// priority moves only when advance is high, which tells the arbiter that the
// current grant was taken.
module tro_rr_arbiter #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // Requesters at or above the priority position
  reg  [N-1:0] mask_reg;

  wire [N-1:0] masked_req = req & mask_reg;
  wire [N-1:0] masked_grant = masked_req & (~masked_req + 1'b1);
  wire [N-1:0] plain_grant = req & (~req + 1'b1);

  assign grant = (|masked_req) ? masked_grant : plain_grant;

  // Priority moves past the taken grant
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && (|grant)) begin
      mask_reg <= ~(grant | (grant - 1'b1));
    end
  end

endmodule

// Checker for tro_rr_arbiter: one-hot grant, hold without advance, no starvation.
// Properties take rst_n as sampled because the reset is synchronous.
module tro_rr_arbiter_chk #(
    parameter N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  a_grant_onehot :
  assert property (@(posedge clk) rst_n |-> $onehot0(grant))
  else $error("tro_rr_arbiter: grant %b not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) rst_n |-> (grant & ~req) == '0)
  else $error("tro_rr_arbiter: grant %b without request %b", grant, req);

  a_grant_work :
  assert property (@(posedge clk) rst_n && (|req) |-> (|grant))
  else $error("tro_rr_arbiter: requests %b left without grant", req);

  a_advance_granted :
  assert property (@(posedge clk) rst_n && advance |-> (|grant))
  else $error("tro_rr_arbiter: advance with no grant");

  a_grant_held :
  assert property (@(posedge clk) rst_n && !advance ##1 $stable(req) |-> $stable(grant))
  else $error("tro_rr_arbiter: grant moved without advance");

  // A requester that waits sees at most N - 1 grants taken by others
  genvar requester;
  generate
    for (requester = 0; requester < N; requester++) begin : g_wait
      int waited;

      always @(posedge clk) begin
        if (!rst_n || !req[requester] || (advance && grant[requester])) begin
          waited <= 0;
        end else if (advance) begin
          waited <= waited + 1;
        end
      end

      a_no_starvation :
      assert property (@(posedge clk) rst_n |-> waited < N)
      else $error("tro_rr_arbiter: requester %0d waited %0d grants", requester, waited);
    end
  endgenerate

endmodule

bind tro_rr_arbiter tro_rr_arbiter_chk #(
    .N(N)
) u_tro_rr_arbiter_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);

// Formal harness for tro_rr_arbiter: one-hot grant, grant to a requester, bounded wait
module tro_rr_arbiter_props #(
    parameter N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  localparam WAIT_W = $clog2(N) + 1;

  logic [N-1:0] grant;

  tro_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  // The solver may start the design in any state, so only the harness's first
  // cycle marker has an initial value. It forces a reset in that cycle.
  logic first_cycle_reg = 1'b1;

  logic taken;

  assign taken = advance && (|grant);

  always @(posedge clk) begin
    first_cycle_reg <= 1'b0;
  end

  m_start_in_reset :
  assume property (@(posedge clk) !first_cycle_reg || !rst_n);

  a_grant_onehot :
  assert property (@(posedge clk) first_cycle_reg || ((grant & (grant - 1'b1)) == '0));

  a_grant_requested :
  assert property (@(posedge clk) first_cycle_reg || ((grant & ~req) == '0));

  // Grants taken by others while a requester waits
  genvar requester;
  generate
    for (requester = 0; requester < N; requester = requester + 1) begin : g_wait
      logic [WAIT_W-1:0] waited_reg;

      always @(posedge clk) begin
        if (!rst_n || !req[requester] || (taken && grant[requester])) begin
          waited_reg <= '0;
        end else if (taken) begin
          waited_reg <= waited_reg + 1'b1;
        end
      end

      // A requester held high is granted within N taken grants
      a_bounded_wait :
      assert property (@(posedge clk) first_cycle_reg || (waited_reg < N));

      always @(posedge clk) begin
        c_longest_wait :
        cover (!first_cycle_reg && (waited_reg == N - 1) && taken && grant[requester]);
      end
    end
  endgenerate

endmodule

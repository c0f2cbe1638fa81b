// Random requesters and a reference round-robin model around one tro_rr_arbiter

`include "tro_bench.svh"

module common_rr_arbiter_agent #(
    parameter N = 4
) (
    input logic clk,
    input logic rst_n
);

  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] grant;

  int           passed = 0;
  int           failed = 0;
  int           grants_taken = 0;
  int           longest_wait = 0;

  // Traffic shape, set by the top
  int           new_request_percent = 30;
  int           advance_percent = 70;
  int           drop_permille = 10;

  // Requesters in each cycle, grants held without advance, wrap of the
  // priority and the longest wait that round robin allows
  localparam int RequestsNone = 0;
  localparam int RequestsOne = 1;
  localparam int RequestsSeveral = 2;
  localparam int RequestsAll = 3;

  covergroup arbiter_cg with function sample (int requests, bit held, bit wrapped, bit longest);
    requests_cp: coverpoint requests {
      bins none = {RequestsNone};
      bins one = {RequestsOne};
      bins several = {RequestsSeveral};
      bins all = {RequestsAll};
    }
    held_cp: coverpoint held {bins grant_held = {1'b1};}
    wrap_cp: coverpoint wrapped {bins priority_wrap = {1'b1};}
    wait_cp: coverpoint longest {bins longest_wait = {1'b1};}
  endgroup

  arbiter_cg arbiter_coverage = new();

  function automatic int requests_kind();
    if (req == '0) return RequestsNone;
    if (req == '1) return RequestsAll;
    if ($countones(req) == 1) return RequestsOne;
    return RequestsSeveral;
  endfunction

  int           next_priority;
  bit           cover_wrapped;
  bit           cover_longest;
  logic [N-1:0] served = '0;
  int           waited                   [N];

  tro_rr_arbiter #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  `TRO_BENCH_CHECK($sformatf("common_rr_arbiter N%0d", N))

  function automatic logic [N-1:0] expected_grant();
    logic [N-1:0] result = '0;
    for (int offset = 0; offset < N; offset++) begin
      int candidate = (next_priority + offset) % N;
      if (req[candidate]) begin
        result[candidate] = 1'b1;
        break;
      end
    end
    return result;
  endfunction

  // Requesters hold until served, and a few drop out early
  initial begin
    req = '0;
    advance = 1'b0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        req = N'($urandom);
        advance = 1'b0;
      end else begin
        req = req & ~served;
        for (int index = 0; index < N; index++) begin
          if (!req[index]) begin
            req[index] = ($urandom_range(0, 99) < new_request_percent);
          end else if ($urandom_range(0, 999) < drop_permille) begin
            req[index] = 1'b0;
          end
        end
        #1 advance = (|grant) && ($urandom_range(0, 99) < advance_percent);
      end
    end
  end

  // Reference model and fairness
  always @(posedge clk) begin
    if (!rst_n) begin
      next_priority = 0;
      served <= '0;
      for (int index = 0; index < N; index++) waited[index] = 0;
    end else begin
      check(grant == expected_grant(), "grant against model");
      cover_wrapped = 1'b0;
      cover_longest = 1'b0;
      if (advance) begin
        for (int index = 0; index < N; index++) begin
          if (grant[index]) begin
            cover_wrapped = N > 1 && index < next_priority;
            next_priority = (index + 1) % N;
            waited[index] = 0;
          end else if (req[index]) begin
            waited[index]++;
            if (waited[index] > longest_wait) longest_wait = waited[index];
            if (waited[index] == N - 1) cover_longest = 1'b1;
            check(waited[index] < N, "no requester waits N grants");
          end
        end
        grants_taken++;
      end
      arbiter_coverage.sample(requests_kind(), (|grant) && !advance, cover_wrapped, cover_longest);
      served <= advance ? grant : '0;
      for (int index = 0; index < N; index++) begin
        if (!req[index]) waited[index] = 0;
      end
    end
  end

endmodule

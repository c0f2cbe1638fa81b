// Random requesters and a reference round-robin model around one tro_rr_arbiter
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

  int           next_priority;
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

  task automatic check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("common_rr_arbiter N%0d: %s failed at %0t", N, what, $time);
    end
  endtask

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
      if (advance) begin
        for (int index = 0; index < N; index++) begin
          if (grant[index]) begin
            next_priority = (index + 1) % N;
            waited[index] = 0;
          end else if (req[index]) begin
            waited[index]++;
            if (waited[index] > longest_wait) longest_wait = waited[index];
            check(waited[index] < N, "no requester waits N grants");
          end
        end
        grants_taken++;
      end
      served <= advance ? grant : '0;
      for (int index = 0; index < N; index++) begin
        if (!req[index]) waited[index] = 0;
      end
    end
  end

endmodule

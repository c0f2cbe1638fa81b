// Random traffic and scoreboard around one tro_fifo

`include "tro_bench.svh"

module common_fifo_agent #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input logic clk,
    input logic rst_n
);

  logic             clear;
  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;
  logic [ ADDR_W:0] level;

  int               passed = 0;
  int               failed = 0;
  int               transfers = 0;
  int               full_cycles = 0;

  // Traffic shape, set by the top for each phase
  int               valid_percent = 50;
  int               ready_percent = 50;
  int               clear_permille = 0;

  // Fill level and handshakes of every cycle, clears and the first cycle after reset
  covergroup fifo_cg with function sample (int fill, bit push, bit pop, bit clear_words, bit first);
    fill_cp: coverpoint fill {
      bins empty = {0};
      bins partial = {[1 : DEPTH - 1]};
      bins full = {DEPTH};
    }
    transfer_cp: coverpoint {push, pop} {
      bins idle = {2'b00};
      bins pop_only = {2'b01};
      bins push_only = {2'b10};
      bins push_and_pop = {2'b11};
    }
    clear_cp: coverpoint clear_words {bins clear_with_words = {1'b1};}
    first_cp: coverpoint first {bins push_first_cycle = {1'b1};}
  endgroup

  fifo_cg fifo_coverage = new();

  logic [WIDTH-1:0] expected              [$];
  logic             was_in_reset = 1'b1;
  logic             previous_rst_n = 1'b0;

  tro_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (level)
  );

  `TRO_BENCH_CHECK($sformatf("common_fifo W%0d D%0d", WIDTH, DEPTH))

  `TRO_BENCH_RANDOM_WORD(WIDTH)

  // Drive on the falling edge
  initial begin
    clear   = 1'b0;
    s_valid = 1'b0;
    s_data  = '0;
    m_ready = 1'b0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        s_valid = 1'($urandom_range(0, 1));
        m_ready = 1'($urandom_range(0, 1));
        clear = 1'b0;
        was_in_reset = 1'b1;
      end else if (was_in_reset) begin
        // Access in the first cycle after reset
        s_valid = 1'b1;
        s_data = random_word();
        m_ready = 1'b1;
        clear = 1'b0;
        was_in_reset = 1'b0;
      end else begin
        if (!s_valid || s_ready || ($urandom_range(0, 99) < 20)) begin
          s_valid = ($urandom_range(0, 99) < valid_percent);
          s_data  = random_word();
        end
        m_ready = ($urandom_range(0, 99) < ready_percent);
        clear   = ($urandom_range(0, 999) < clear_permille);

        // m_ready must not reach s_ready within the cycle
        if ($urandom_range(0, 7) == 0) begin
          logic ready_before;
          #1 ready_before = s_ready;
          m_ready = !m_ready;
          #1 check(s_ready == ready_before, "s_ready independent of m_ready");
          m_ready = !m_ready;
        end
      end
    end
  end

  // Scoreboard on the rising edge
  always @(posedge clk) begin
    previous_rst_n <= rst_n;
    if (!rst_n) begin
      check(!s_ready && !m_valid, "quiet in reset");
      expected.delete();
    end else if (clear) begin
      check(!s_ready && !m_valid, "quiet in clear");
      fifo_coverage.sample(expected.size(), 1'b0, 1'b0, expected.size() != 0, 1'b0);
      expected.delete();
    end else begin
      fifo_coverage.sample(expected.size(), s_valid && s_ready, m_valid && m_ready, 1'b0,
                           !previous_rst_n && s_valid && s_ready);
      check(int'(level) == expected.size(), "level");
      check(s_ready == (expected.size() < DEPTH), "s_ready against room");
      check(m_valid == (expected.size() > 0), "m_valid against words");
      if (!previous_rst_n) begin
        check(s_valid && s_ready, "push in the first cycle after reset");
      end
      if (m_valid && m_ready) begin
        check(m_data == expected[0], "head word");
        void'(expected.pop_front());
        transfers++;
      end
      if (s_valid && s_ready) expected.push_back(s_data);
      if (!s_ready) full_cycles++;
    end
  end

endmodule

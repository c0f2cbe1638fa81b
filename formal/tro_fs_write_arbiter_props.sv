// Formal harness for the flit store's write arbiter at full size: the write grant deadline
`include "tro_defs.vh"

module tro_fs_write_arbiter_props #(
    parameter WRITERS = `TRO_PATHS + 1
) (
    input logic clk,
    input logic rst_n,

    // A writer with nothing pending asks when its bit is set
    input logic [WRITERS-1:0] writer_start
);

  localparam logic [3:0] WRITE_DEADLINE = 4'd9;
  localparam logic [3:0] WRITE_REPEAT_LAST = 4'd7;
  localparam logic [3:0] WRITE_GAP = 4'd5;

  logic [WRITERS-1:0] s_wr_req;
  logic [WRITERS-1:0] s_wr_grant;
  logic write_go;
  logic [3:0] write_agent;

  // The store has a free slot in every cycle, which its reservation of one
  // slot per writer outside the credit pool is there to give
  tro_fs_write_arbiter #(
      .WRITERS(WRITERS),
      .AGENT_W(4)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_wr_req   (s_wr_req),
      .s_wr_grant (s_wr_grant),
      .slot_ready (1'b1),
      .write_go   (write_go),
      .write_agent(write_agent)
  );

  logic first_cycle_reg = 1'b1;

  always @(posedge clk) first_cycle_reg <= 1'b0;

  // Writers hold a request until the grant G and ask again from G + 5
  logic [WRITERS-1:0] req_reg;
  logic [WRITERS*4-1:0] since_grant_reg;
  logic [WRITERS-1:0] waiting_reg;
  logic [WRITERS*4-1:0] left_reg;
  logic [WRITERS*4-1:0] left;
  logic [WRITERS-1:0] late;
  logic [WRITERS-1:0] on_deadline;
  logic [WRITERS-1:0] may_ask;

  always_comb begin
    for (int writer = 0; writer < WRITERS; writer++) begin
      may_ask[writer] = since_grant_reg[writer*4+:4] >= WRITE_GAP - 4'd1;
      if (waiting_reg[writer]) begin
        left[writer*4+:4] = left_reg[writer*4+:4];
      end else if (since_grant_reg[writer*4+:4] <= WRITE_REPEAT_LAST) begin
        left[writer*4+:4] = WRITE_DEADLINE - since_grant_reg[writer*4+:4];
      end else begin
        left[writer*4+:4] = WRITE_DEADLINE;
      end
      late[writer] = s_wr_req[writer] && !s_wr_grant[writer] && (left[writer*4+:4] == 4'd0);
      on_deadline[writer] = s_wr_grant[writer] && (left[writer*4+:4] == 4'd0);
    end
  end

  assign s_wr_req = req_reg;

  always @(posedge clk) begin
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (!rst_n) begin
        req_reg[writer] <= 1'b0;
        since_grant_reg[writer*4+:4] <= 4'hf;
        waiting_reg[writer] <= 1'b0;
        left_reg[writer*4+:4] <= 4'd0;
      end else begin
        if (s_wr_grant[writer]) begin
          req_reg[writer] <= 1'b0;
        end else if (!req_reg[writer] && may_ask[writer] && writer_start[writer]) begin
          req_reg[writer] <= 1'b1;
        end
        if (s_wr_grant[writer]) begin
          since_grant_reg[writer*4+:4] <= 4'd1;
        end else if (since_grant_reg[writer*4+:4] != 4'hf) begin
          since_grant_reg[writer*4+:4] <= since_grant_reg[writer*4+:4] + 4'd1;
        end
        waiting_reg[writer] <= s_wr_req[writer] && !s_wr_grant[writer];
        if (left[writer*4+:4] != 4'd0) begin
          left_reg[writer*4+:4] <= left[writer*4+:4] - 4'd1;
        end else begin
          left_reg[writer*4+:4] <= 4'd0;
        end
      end
    end
  end

  m_start_in_reset :
  assume property (@(posedge clk) !first_cycle_reg || !rst_n);

  // One grant a cycle, only to a writer that asks, never in the first cycle of its request
  a_grant_one :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || ((s_wr_grant & (s_wr_grant - 1'b1)) == '0));

  a_grant_asked :
  assert property (@(posedge clk) first_cycle_reg || !rst_n ||
      ((s_wr_grant & ~(s_wr_req & waiting_reg)) == '0));

  // Every writer is granted by its deadline
  a_write_deadline :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !(|late));

  always @(posedge clk) begin
    if (!first_cycle_reg && rst_n) begin
      c_on_deadline : cover (|on_deadline);
      c_all_waiting : cover (&waiting_reg);
    end
  end

endmodule

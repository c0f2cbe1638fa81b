`include "tro_defs.vh"

// Write grants of the flit store, one a cycle, earliest deadline first. A
// request raised within seven cycles of the writer's last grant is due nine
// cycles after that grant, and any other request nine cycles after it was
// raised, so each writer carries the cycle its deadline counts from. An age
// matrix orders the writers by that cycle: a grant moves its writer behind
// every other, and so does a request raised long after the last grant.
module tro_fs_write_arbiter #(
    parameter WRITERS = `TRO_PATHS + 1,
    parameter AGENT_W = 4
) (
    input wire clk,
    input wire rst_n,

    // Writer requests and the registered grant pulse
    input  wire [WRITERS-1:0] s_wr_req,
    output wire [WRITERS-1:0] s_wr_grant,

    // A free slot is ready for this cycle's write
    input wire slot_ready,

    // Write started this cycle and its writer
    output wire               write_go,
    output reg  [AGENT_W-1:0] write_agent
);

  localparam SINCE_W = 4;
  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};
  localparam [SINCE_W-1:0] REPEAT_LAST = 4'd7;

  integer row;
  integer column;

  reg [WRITERS-1:0] grant_reg;
  reg [WRITERS-1:0] waiting_reg;
  reg [WRITERS*SINCE_W-1:0] since_reg;
  reg [WRITERS*WRITERS-1:0] older_reg;

  wire [WRITERS-1:0] request = s_wr_req & ~grant_reg;

  // A request raised more than seven cycles after the writer's last grant
  // counts from this cycle, so it ranks behind every waiting request. Two
  // such requests of one cycle rank by writer number.
  reg [WRITERS-1:0] fresh;
  reg [WRITERS*WRITERS-1:0] ahead;
  reg [WRITERS-1:0] choice;

  always @(*) begin
    for (row = 0; row < WRITERS; row = row + 1) begin
      fresh[row] = request[row] && !waiting_reg[row] &&
          (since_reg[row*SINCE_W+:SINCE_W] > REPEAT_LAST);
    end

    for (row = 0; row < WRITERS; row = row + 1) begin
      for (column = 0; column < WRITERS; column = column + 1) begin
        if (row == column) begin
          ahead[row*WRITERS+column] = 1'b0;
        end else if (fresh[row] && fresh[column]) begin
          ahead[row*WRITERS+column] = row < column;
        end else if (fresh[row] || fresh[column]) begin
          ahead[row*WRITERS+column] = fresh[column];
        end else begin
          ahead[row*WRITERS+column] = older_reg[row*WRITERS+column];
        end
      end
    end

    for (column = 0; column < WRITERS; column = column + 1) begin
      choice[column] = request[column];
      for (row = 0; row < WRITERS; row = row + 1) begin
        if (request[row] && ahead[row*WRITERS+column]) choice[column] = 1'b0;
      end
    end

    write_agent = {AGENT_W{1'b0}};
    for (row = 0; row < WRITERS; row = row + 1) begin
      if (choice[row]) write_agent = write_agent | row[AGENT_W-1:0];
    end
  end

  assign write_go = (|request) && slot_ready;

  // Age order. The granted writer counts from its grant, one cycle after this
  // one, so it goes behind the fresh requests of this cycle.
  wire [WRITERS-1:0] granted = choice & {WRITERS{write_go}};
  wire [WRITERS-1:0] moved = fresh & ~granted;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg   <= {WRITERS{1'b0}};
      waiting_reg <= {WRITERS{1'b0}};
      since_reg   <= {WRITERS{SINCE_MAX}};
      for (row = 0; row < WRITERS; row = row + 1) begin
        for (column = 0; column < WRITERS; column = column + 1) begin
          older_reg[row*WRITERS+column] <= row < column;
        end
      end
    end else begin
      grant_reg   <= granted;
      waiting_reg <= request & ~granted;
      for (row = 0; row < WRITERS; row = row + 1) begin
        if (granted[row]) begin
          since_reg[row*SINCE_W+:SINCE_W] <= {SINCE_W{1'b0}};
        end else if (since_reg[row*SINCE_W+:SINCE_W] != SINCE_MAX) begin
          since_reg[row*SINCE_W+:SINCE_W] <= since_reg[row*SINCE_W+:SINCE_W] + 1'b1;
        end
      end
      for (row = 0; row < WRITERS; row = row + 1) begin
        for (column = 0; column < WRITERS; column = column + 1) begin
          if (granted[column]) begin
            older_reg[row*WRITERS+column] <= row != column;
          end else if (granted[row]) begin
            older_reg[row*WRITERS+column] <= 1'b0;
          end else if (moved[row] && moved[column]) begin
            older_reg[row*WRITERS+column] <= row < column;
          end else if (moved[row] || moved[column]) begin
            older_reg[row*WRITERS+column] <= moved[column];
          end
        end
      end
    end
  end

  assign s_wr_grant = grant_reg;

endmodule

`include "tro_defs.vh"

// Read grants of the flit store, one a group and cycle. Each group has its
// own round robin over the readers whose slot lies in it, and a read starts
// only in a cycle where its group starts no write and no initialization or
// timeout pulse is pending. A granted reader is not served again until its
// six words are nearly out.
module tro_fs_read_arbiter #(
    parameter PATHS   = `TRO_PATHS,
    parameter AGENT_W = 4
) (
    input wire clk,
    input wire rst_n,

    // Reader requests and the registered grant pulse
    input  wire [               PATHS-1:0] s_rd_req,
    input  wire [PATHS*`TRO_SLOT_ID_W-1:0] s_rd_slot,
    output wire [               PATHS-1:0] s_rd_grant,

    // Write start of this cycle, and a pulse pending
    input wire write_go,
    input wire write_group,
    input wire pending,

    // Read start of each group, its reader and slot
    output reg [               2-1:0] read_go,
    output reg [       2*AGENT_W-1:0] read_agent,
    output reg [2*`TRO_SLOT_ID_W-1:0] read_slot
);

  localparam GROUPS = 2;
  localparam SLOT_W = `TRO_SLOT_ID_W;
  localparam BUSY_W = 3;
  localparam [BUSY_W-1:0] READ_GAP = `TRO_STORE_BEATS - 1;

  integer group_index;
  integer path_index;

  reg [PATHS-1:0] rd_grant_reg;
  reg [PATHS*BUSY_W-1:0] busy_reg;
  reg [GROUPS*PATHS-1:0] read_request;
  wire [GROUPS*PATHS-1:0] read_choice;

  always @(*) begin
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      for (path_index = 0; path_index < PATHS; path_index = path_index + 1) begin
        read_request[group_index*PATHS+path_index] = s_rd_req[path_index] &&
            (busy_reg[path_index*BUSY_W+:BUSY_W] == {BUSY_W{1'b0}}) &&
            !rd_grant_reg[path_index] &&
            (s_rd_slot[path_index*SLOT_W] == group_index[0]);
      end
    end
  end

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_read_arbiter
      tro_rr_arbiter #(
          .N(PATHS)
      ) u_read_arbiter (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (read_request[group*PATHS+:PATHS]),
          .advance(read_go[group]),
          .grant  (read_choice[group*PATHS+:PATHS])
      );
    end
  endgenerate

  always @(*) begin
    read_agent = {(GROUPS * AGENT_W) {1'b0}};
    read_slot  = {(GROUPS * SLOT_W) {1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      read_go[group_index] = (|read_request[group_index*PATHS+:PATHS]) && !pending &&
          !(write_go && (write_group == group_index[0]));
      for (path_index = 0; path_index < PATHS; path_index = path_index + 1) begin
        if (read_choice[group_index*PATHS+path_index]) begin
          read_agent[group_index*AGENT_W+:AGENT_W] =
              read_agent[group_index*AGENT_W+:AGENT_W] | path_index[AGENT_W-1:0];
          read_slot[group_index*SLOT_W+:SLOT_W] = read_slot[group_index*SLOT_W+:SLOT_W] |
              s_rd_slot[path_index*SLOT_W+:SLOT_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_grant_reg <= {PATHS{1'b0}};
      busy_reg <= {(PATHS * BUSY_W) {1'b0}};
    end else begin
      for (path_index = 0; path_index < PATHS; path_index = path_index + 1) begin
        rd_grant_reg[path_index] <= (read_go[0] && read_choice[path_index]) ||
            (read_go[1] && read_choice[PATHS+path_index]);
        if ((read_go[0] && read_choice[path_index]) ||
            (read_go[1] && read_choice[PATHS+path_index])) begin
          busy_reg[path_index*BUSY_W+:BUSY_W] <= READ_GAP;
        end else if (busy_reg[path_index*BUSY_W+:BUSY_W] != {BUSY_W{1'b0}}) begin
          busy_reg[path_index*BUSY_W+:BUSY_W] <= busy_reg[path_index*BUSY_W+:BUSY_W] - 1'b1;
        end
      end
    end
  end

  assign s_rd_grant = rd_grant_reg;

endmodule

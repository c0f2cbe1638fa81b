`include "tro_defs.vh"

// Replay data bus between the link transmitters and the replay buffers. Each
// buffer serves one read at a time: it picks a waiting reader round robin,
// holds the request until the buffer grants it, then forwards the six beats
// to that reader and only then takes the next one. Grants and beats reach the
// reader one cycle after the buffer gave them.
module tro_replay_bus #(
    parameter PATHS = `TRO_PATHS
) (
    input wire clk,
    input wire rst_n,

    // Readers: each path's link transmit
    input  wire [            PATHS-1:0] s_rbus_req,
    input  wire [ PATHS*`TRO_REF_W-1:0] s_rbus_ref,
    output wire [            PATHS-1:0] s_rbus_grant,
    output wire [            PATHS-1:0] s_rbus_valid,
    output wire [PATHS*`TRO_BEAT_W-1:0] s_rbus_data,

    // Replay buffers, each read for any path's replay
    output wire [                 PATHS-1:0] m_rd_req,
    output wire [PATHS*`TRO_REPLAY_ID_W-1:0] m_rd_entry,
    input  wire [                 PATHS-1:0] m_rd_grant,
    input  wire [                 PATHS-1:0] m_rd_valid,
    input  wire [     PATHS*`TRO_BEAT_W-1:0] m_rd_data
);

  localparam BEAT_COUNT_W = 3;
  localparam REF_ENTRY_LSB = `TRO_PATH_ID_W;
  localparam [BEAT_COUNT_W-1:0] LAST_BEAT = `TRO_STORE_BEATS - 1;

  integer i;
  genvar go;

  // A reader stays out of arbitration while a buffer holds it and in the
  // cycle it sees its grant, when its request is still the one served
  wire [PATHS-1:0] held;
  reg [PATHS-1:0] grant_reg;

  // Buffer owning each reader's data entry
  reg [PATHS*PATHS-1:0] wants;
  always @* begin
    wants = {(PATHS * PATHS) {1'b0}};
    for (i = 0; i < PATHS; i = i + 1) begin
      if (s_rbus_req[i] && !held[i] && !grant_reg[i]) begin
        wants[s_rbus_ref[i*`TRO_REF_W+:`TRO_PATH_ID_W]*PATHS+i] = 1'b1;
      end
    end
  end

  // Per buffer: requesting or reading for one reader
  wire [PATHS*PATHS-1:0] serving;
  wire [PATHS*PATHS-1:0] reading;
  wire [PATHS*PATHS-1:0] granting;

  generate
    for (go = 0; go < PATHS; go = go + 1) begin : buffer
      reg busy_reg;
      reg request_reg;
      reg [PATHS-1:0] reader_reg;
      reg [`TRO_REPLAY_ID_W-1:0] entry_reg;
      reg [BEAT_COUNT_W-1:0] beat_reg;
      wire [PATHS-1:0] candidates = wants[go*PATHS+:PATHS];
      wire [PATHS-1:0] pick;
      wire start = !busy_reg && |candidates;
      wire last = busy_reg && !request_reg && m_rd_valid[go] && beat_reg == LAST_BEAT;

      tro_rr_arbiter #(
          .N(PATHS)
      ) arbiter (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (candidates),
          .advance(start),
          .grant  (pick)
      );

      // Entry of the picked reader
      reg [`TRO_REPLAY_ID_W-1:0] pick_entry;
      integer j;
      always @* begin
        pick_entry = {`TRO_REPLAY_ID_W{1'b0}};
        for (j = 0; j < PATHS; j = j + 1) begin
          if (pick[j]) begin
            pick_entry = s_rbus_ref[j*`TRO_REF_W+REF_ENTRY_LSB+:`TRO_REPLAY_ID_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg <= 1'b0;
          request_reg <= 1'b0;
          reader_reg <= {PATHS{1'b0}};
          entry_reg <= {`TRO_REPLAY_ID_W{1'b0}};
          beat_reg <= {BEAT_COUNT_W{1'b0}};
        end else if (start) begin
          busy_reg <= 1'b1;
          request_reg <= 1'b1;
          reader_reg <= pick;
          entry_reg <= pick_entry;
          beat_reg <= {BEAT_COUNT_W{1'b0}};
        end else if (request_reg) begin
          if (m_rd_grant[go]) begin
            request_reg <= 1'b0;
          end
        end else if (last) begin
          busy_reg   <= 1'b0;
          reader_reg <= {PATHS{1'b0}};
        end else if (busy_reg && m_rd_valid[go]) begin
          beat_reg <= beat_reg + 1'b1;
        end
      end

      assign m_rd_req[go] = request_reg;
      assign m_rd_entry[go*`TRO_REPLAY_ID_W+:`TRO_REPLAY_ID_W] = entry_reg;
      assign serving[go*PATHS+:PATHS] = reader_reg;
      assign reading[go*PATHS+:PATHS] =
                (busy_reg && !request_reg && m_rd_valid[go]) ? reader_reg : {PATHS{1'b0}};
      assign granting[go*PATHS+:PATHS] =
                (request_reg && m_rd_grant[go]) ? reader_reg : {PATHS{1'b0}};
    end
  endgenerate

  // Grants and beats routed back to their readers
  reg [PATHS-1:0] grant_next;
  reg [PATHS-1:0] valid_next;
  reg [PATHS*`TRO_BEAT_W-1:0] data_next;
  reg [PATHS-1:0] picked;
  integer o;
  integer r;
  always @* begin
    grant_next = {PATHS{1'b0}};
    valid_next = {PATHS{1'b0}};
    data_next = {(PATHS * `TRO_BEAT_W) {1'b0}};
    picked = {PATHS{1'b0}};
    for (o = 0; o < PATHS; o = o + 1) begin
      grant_next = grant_next | granting[o*PATHS+:PATHS];
      valid_next = valid_next | reading[o*PATHS+:PATHS];
      picked = picked | serving[o*PATHS+:PATHS];
      for (r = 0; r < PATHS; r = r + 1) begin
        if (reading[o*PATHS+r]) begin
          data_next[r*`TRO_BEAT_W+:`TRO_BEAT_W] =
                        data_next[r*`TRO_BEAT_W+:`TRO_BEAT_W] | m_rd_data[o*`TRO_BEAT_W+:`TRO_BEAT_W];
        end
      end
    end
  end

  reg [PATHS-1:0] valid_reg;
  reg [PATHS*`TRO_BEAT_W-1:0] data_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg <= {PATHS{1'b0}};
      valid_reg <= {PATHS{1'b0}};
    end else begin
      grant_reg <= grant_next;
      valid_reg <= valid_next;
    end
  end

  // Beat data needs no reset: it is read only with its valid
  always @(posedge clk) begin
    data_reg <= data_next;
  end

  assign held = picked;
  assign s_rbus_grant = grant_reg;
  assign s_rbus_valid = valid_reg;
  assign s_rbus_data = data_reg;

endmodule

`include "tro_defs.vh"

// Replay data bus checks: one read at a time per buffer, held requests, six
// beats per grant, and each beat delivered to the reader that was granted
module tro_replay_bus_chk #(
    parameter PATHS = `TRO_PATHS
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [                   PATHS-1:0] s_rbus_req,
    input logic [        PATHS*`TRO_REF_W-1:0] s_rbus_ref,
    input logic [                   PATHS-1:0] s_rbus_grant,
    input logic [                   PATHS-1:0] s_rbus_valid,
    input logic [       PATHS*`TRO_BEAT_W-1:0] s_rbus_data,
    input logic [                   PATHS-1:0] m_rd_req,
    input logic [PATHS*`TRO_REPLAY_ID_W-1:0] m_rd_entry,
    input logic [                   PATHS-1:0] m_rd_grant,
    input logic [                   PATHS-1:0] m_rd_valid,
    input logic [       PATHS*`TRO_BEAT_W-1:0] m_rd_data
);

  localparam int BEATS = `TRO_STORE_BEATS;

  // Registers take their reset values at the first reset edge
  logic settled;
  always_ff @(posedge clk) settled <= !rst_n ? 1'b1 : settled;
  wire checking = rst_n && settled;

  a_outputs_known :
  assert property (@(posedge clk) checking |->
      !$isunknown({s_rbus_grant, s_rbus_valid, m_rd_req}));

  // Previous cycle of the inputs
  logic [PATHS-1:0] req_prev;
  logic [PATHS*`TRO_REF_W-1:0] ref_prev;
  logic [PATHS*`TRO_BEAT_W-1:0] data_prev;
  logic [PATHS-1:0] rd_req_prev;
  logic [PATHS-1:0] rd_grant_prev;
  logic [PATHS*`TRO_REPLAY_ID_W-1:0] entry_prev;
  logic was_checking;
  always_ff @(posedge clk) begin
    req_prev <= s_rbus_req;
    ref_prev <= s_rbus_ref;
    data_prev <= m_rd_data;
    rd_req_prev <= m_rd_req;
    rd_grant_prev <= m_rd_grant;
    entry_prev <= m_rd_entry;
    was_checking <= checking;
  end

  genvar go;
  generate
    for (go = 0; go < PATHS; go++) begin : buffer_check
      // Beats still owed by the buffer after its grant
      int owed;
      always_ff @(posedge clk) begin
        if (!rst_n) owed <= 0;
        else if (m_rd_req[go] && m_rd_grant[go]) owed <= BEATS;
        else if (m_rd_valid[go] && owed > 0) owed <= owed - 1;
      end

      a_request_held :
      assert property (@(posedge clk) checking && was_checking && rd_req_prev[go] && !rd_grant_prev[go] |->
          m_rd_req[go]
          && m_rd_entry[go*`TRO_REPLAY_ID_W+:`TRO_REPLAY_ID_W]
             == entry_prev[go*`TRO_REPLAY_ID_W+:`TRO_REPLAY_ID_W]);

      a_one_read_at_a_time :
      assert property (@(posedge clk) checking && owed > 0 |-> !m_rd_req[go]);

      a_request_drops_on_grant :
      assert property (@(posedge clk) checking && was_checking && rd_req_prev[go] && rd_grant_prev[go] |->
          !m_rd_req[go]);
    end

    for (go = 0; go < PATHS; go++) begin : reader_check
      // Beats owed to the reader after its grant, and the buffer serving it
      int owed;
      logic [`TRO_PATH_ID_W-1:0] source;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          owed <= 0;
          source <= '0;
        end else if (s_rbus_grant[go]) begin
          owed <= BEATS;
          source <= ref_prev[go*`TRO_REF_W+:`TRO_PATH_ID_W];
        end else if (s_rbus_valid[go] && owed > 0) begin
          owed <= owed - 1;
        end
      end

      a_grant_requested :
      assert property (@(posedge clk) checking && was_checking && s_rbus_grant[go] |-> req_prev[go]);

      a_grant_after_beats :
      assert property (@(posedge clk) checking && s_rbus_grant[go] |-> owed == 0);

      a_beat_owed :
      assert property (@(posedge clk) checking && s_rbus_valid[go] |-> owed > 0 && !s_rbus_grant[go]);

      a_beat_routed :
      assert property (@(posedge clk) checking && s_rbus_valid[go] |->
          s_rbus_data[go*`TRO_BEAT_W+:`TRO_BEAT_W] == data_prev[source*`TRO_BEAT_W+:`TRO_BEAT_W]);
    end
  endgenerate

endmodule

bind tro_replay_bus tro_replay_bus_chk #(
    .PATHS(PATHS)
) u_tro_replay_bus_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_rbus_req  (s_rbus_req),
    .s_rbus_ref  (s_rbus_ref),
    .s_rbus_grant(s_rbus_grant),
    .s_rbus_valid(s_rbus_valid),
    .s_rbus_data (s_rbus_data),
    .m_rd_req    (m_rd_req),
    .m_rd_entry  (m_rd_entry),
    .m_rd_grant  (m_rd_grant),
    .m_rd_valid  (m_rd_valid),
    .m_rd_data   (m_rd_data)
);

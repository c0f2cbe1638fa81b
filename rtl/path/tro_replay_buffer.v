`include "tro_defs.vh"

module tro_replay_buffer #(
    parameter ENTRIES = `TRO_REPLAY_ENTRIES,
    parameter ENTRY_W = `TRO_REPLAY_ID_W
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   restart,
    input  wire [`TRO_PATH_ID_W-1:0]              path_id,
    input  wire                                   path_down,
    input  wire                                   flush,
    input  wire                                   tx_epoch,
    input  wire [15:0]                            cfg_timer_limit,

    // ACK records for this path from every link receive
    input  wire [`TRO_PATHS-1:0]                  s_ack_valid,
    input  wire [`TRO_PATHS*`TRO_REC_W-1:0]       s_ack_rec,

    // Transmissions on this path
    input  wire                                   s_sent_valid,
    input  wire                                   s_sent_new,
    input  wire [`TRO_REF_W-1:0]                  s_sent_ref,
    input  wire [`TRO_DESC_W-1:0]                 s_sent_desc,
    output wire [`TRO_PSN_W-1:0]                  next_psn,
    output wire [`TRO_PSN_W-1:0]                  psn_low,
    output wire [ENTRY_W-1:0]                     free_entry,

    // Data RAM write from link transmit
    input  wire                                   s_copy_valid,
    input  wire [ENTRY_W-1:0]                     s_copy_entry,
    input  wire [`TRO_BEAT_IDX_W-1:0]             s_copy_beat,
    input  wire [`TRO_BEAT_W-1:0]                 s_copy_data,

    // Data RAM read for any path's replay
    input  wire                                   s_rd_req,
    input  wire [ENTRY_W-1:0]                     s_rd_entry,
    output wire                                   s_rd_grant,
    output wire                                   s_rd_valid,
    output wire [`TRO_BEAT_W-1:0]                 s_rd_data,

    // Data entry events between paths
    output wire                                   m_entry_ack_valid,
    output wire [`TRO_REF_W-1:0]                  m_entry_ack_ref,
    input  wire [`TRO_PATHS-1:0]                  s_entry_ack_valid,
    input  wire [`TRO_PATHS*`TRO_REF_W-1:0]       s_entry_ack_ref,
    output wire                                   m_entry_mark_valid,
    output wire [`TRO_REF_W-1:0]                  m_entry_mark_ref,
    input  wire [`TRO_PATHS-1:0]                  s_entry_mark_valid,
    input  wire [`TRO_PATHS*`TRO_REF_W-1:0]       s_entry_mark_ref,

    // Marked data entries waiting for a replay path
    output wire                                   m_replay_req,
    output wire [`TRO_REF_W-1:0]                  m_replay_ref,
    output wire [`TRO_DESC_W-1:0]                 m_replay_desc,
    input  wire                                   m_replay_grant,

    // Freed data entries, for the sender's BSN limit
    output wire                                   m_free_valid,
    output wire [`TRO_DESC_W-1:0]                 m_free_desc,

    // Status
    output wire                                   room_new,
    output wire                                   room_replay,
    output wire                                   window_empty,
    output wire                                   entries_free,
    output wire                                   stat_nak_received,
    output wire                                   stat_timeout,
    output wire                                   stat_replay
);

    // Interface only: outputs held inactive until the unit is built
    assign next_psn = {`TRO_PSN_W{1'b0}};
    assign psn_low = {`TRO_PSN_W{1'b0}};
    assign free_entry = {ENTRY_W{1'b0}};
    assign s_rd_grant = 1'b0;
    assign s_rd_valid = 1'b0;
    assign s_rd_data = {`TRO_BEAT_W{1'b0}};
    assign m_entry_ack_valid = 1'b0;
    assign m_entry_ack_ref = {`TRO_REF_W{1'b0}};
    assign m_entry_mark_valid = 1'b0;
    assign m_entry_mark_ref = {`TRO_REF_W{1'b0}};
    assign m_replay_req = 1'b0;
    assign m_replay_ref = {`TRO_REF_W{1'b0}};
    assign m_replay_desc = {`TRO_DESC_W{1'b0}};
    assign m_free_valid = 1'b0;
    assign m_free_desc = {`TRO_DESC_W{1'b0}};
    assign room_new = 1'b0;
    assign room_replay = 1'b0;
    assign window_empty = 1'b1;
    assign entries_free = 1'b1;
    assign stat_nak_received = 1'b0;
    assign stat_timeout = 1'b0;
    assign stat_replay = 1'b0;

endmodule

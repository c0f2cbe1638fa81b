`include "tro_defs.vh"

module tro_link_tx (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               restart,

    // Configuration and path state
    input  wire [`TRO_BUNDLE_ID_W-1:0]        cfg_bundle,
    input  wire [`TRO_POSITION_W-1:0]         cfg_position,
    input  wire                               tx_enable,
    input  wire                               tx_epoch,

    // New flits from the multipath scheduler
    input  wire                               s_desc_valid,
    output wire                               s_desc_ready,
    input  wire [`TRO_DESC_W-1:0]             s_desc,

    // Replays assigned to this path
    input  wire                               s_replay_valid,
    output wire                               s_replay_ready,
    input  wire [`TRO_REF_W-1:0]              s_replay_ref,
    input  wire [`TRO_DESC_W-1:0]             s_replay_desc,

    // Flit store read port
    output wire                               m_rd_req,
    output wire [`TRO_SLOT_ID_W-1:0]          m_rd_slot,
    input  wire                               m_rd_grant,
    input  wire                               m_rd_valid,
    input  wire [`TRO_BEAT_W-1:0]             m_rd_data,

    // Replay data read bus
    output wire                               m_rbus_req,
    output wire [`TRO_REF_W-1:0]              m_rbus_ref,
    input  wire                               m_rbus_grant,
    input  wire                               m_rbus_valid,
    input  wire [`TRO_BEAT_W-1:0]             m_rbus_data,

    // Transmissions recorded by the path's replay buffer
    output wire                               m_sent_valid,
    output wire                               m_sent_new,
    output wire [`TRO_REF_W-1:0]              m_sent_ref,
    output wire [`TRO_DESC_W-1:0]             m_sent_desc,
    input  wire [`TRO_PSN_W-1:0]              next_psn,
    input  wire [`TRO_PSN_W-1:0]              psn_low,
    input  wire [`TRO_REPLAY_ID_W-1:0]        free_entry,
    output wire                               m_copy_valid,
    output wire [`TRO_REPLAY_ID_W-1:0]        m_copy_entry,
    output wire [`TRO_BEAT_IDX_W-1:0]         m_copy_beat,
    output wire [`TRO_BEAT_W-1:0]             m_copy_data,

    // Piggybacked content
    input  wire [`TRO_POSITIONS*`TRO_WIN_W-1:0] windows,
    input  wire [`TRO_VCS*`TRO_CREDIT_W-1:0]  credit_count,
    input  wire [`TRO_LINK_STATE_W-1:0]       ls_word,
    input  wire [`TRO_POSITIONS-1:0]          rx_health,
    input  wire [`TRO_SLOT_W-1:0]             ctl_info,

    // Frame beats to the encoder
    output wire                               m_frame_valid,
    input  wire                               m_frame_ready,
    output wire [`TRO_BEAT_IDX_W-1:0]         m_frame_beat,
    output wire [`TRO_FRAME_BEAT_W-1:0]       m_frame_data,

    output wire                               stat_flit_tx
);

    // Interface only: outputs held inactive until the unit is built
    assign s_desc_ready = 1'b0;
    assign s_replay_ready = 1'b0;
    assign m_rd_req = 1'b0;
    assign m_rd_slot = {`TRO_SLOT_ID_W{1'b0}};
    assign m_rbus_req = 1'b0;
    assign m_rbus_ref = {`TRO_REF_W{1'b0}};
    assign m_sent_valid = 1'b0;
    assign m_sent_new = 1'b0;
    assign m_sent_ref = {`TRO_REF_W{1'b0}};
    assign m_sent_desc = {`TRO_DESC_W{1'b0}};
    assign m_copy_valid = 1'b0;
    assign m_copy_entry = {`TRO_REPLAY_ID_W{1'b0}};
    assign m_copy_beat = {`TRO_BEAT_IDX_W{1'b0}};
    assign m_copy_data = {`TRO_BEAT_W{1'b0}};
    assign m_frame_valid = 1'b0;
    assign m_frame_beat = {`TRO_BEAT_IDX_W{1'b0}};
    assign m_frame_data = {`TRO_FRAME_BEAT_W{1'b0}};
    assign stat_flit_tx = 1'b0;

endmodule

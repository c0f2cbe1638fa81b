`include "tro_defs.vh"

module tro_link_rx (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               restart,

    // Configuration and path state
    input  wire [`TRO_BUNDLE_ID_W-1:0]        cfg_bundle,
    input  wire [`TRO_POSITION_W-1:0]         cfg_position,
    input  wire                               rx_enable,
    input  wire                               rx_epoch,
    input  wire                               bundle_running,

    // Corrected frame and verdict from the hard decoder
    input  wire                               s_frame_valid,
    input  wire [`TRO_BEAT_IDX_W-1:0]         s_frame_beat,
    input  wire [`TRO_FRAME_BEAT_W-1:0]       s_frame_data,
    input  wire                               s_verdict_valid,
    input  wire                               s_verdict_ok,
    input  wire                               s_verdict_escalate,
    input  wire [`TRO_ARRIVAL_W-1:0]          s_verdict_arrival,

    // Escalations that ended without a result
    input  wire                               esc_drop_valid,
    input  wire [`TRO_ARRIVAL_W-1:0]          esc_drop_arrival,

    // Soft result event for this path
    input  wire                               soft_event_valid,
    input  wire [`TRO_SOFT_EVENT_W-1:0]       soft_event,

    // Flit store write port
    output wire                               m_wr_req,
    input  wire                               m_wr_grant,
    input  wire [`TRO_SLOT_ID_W-1:0]          m_wr_slot,
    output wire                               m_wr_valid,
    output wire [`TRO_BEAT_W-1:0]             m_wr_data,
    output wire                               m_commit_valid,
    output wire                               m_commit_keep,
    output wire [`TRO_SLOT_ID_W-1:0]          m_commit_slot,
    output wire [`TRO_COMMIT_W-1:0]           m_commit_desc,
    input  wire                               m_commit_done,
    input  wire [`TRO_OUTCOME_W-1:0]          m_commit_outcome,

    // Piggybacked fields, one record per bundle position
    output wire [`TRO_POSITIONS-1:0]          m_ack_valid,
    output wire [`TRO_POSITIONS*`TRO_REC_W-1:0] m_ack_rec,
    output wire [`TRO_VCS-1:0]                m_credit_valid,
    output wire [`TRO_VCS*`TRO_CREDIT_W-1:0]  m_credit_count,
    output wire                               m_ls_valid,
    output wire [`TRO_LINK_STATE_W-1:0]       m_ls_word,
    output wire                               m_rx_health_valid,
    output wire [`TRO_POSITIONS-1:0]          m_rx_health,
    output wire                               m_ctl_valid,
    output wire [`TRO_SLOT_W-1:0]             m_ctl_info,

    // Receive window offered to the bundle's transmitters
    output wire [`TRO_WIN_W-1:0]              window,

    // Health events
    output wire                               stat_crc_error,
    output wire                               stat_nak_sent,
    output wire                               stat_flit_rx,
    output wire                               stat_duplicate,
    output wire                               stat_beyond,
    output wire [2:0]                         pending_count
);

    // Interface only: outputs held inactive until the unit is built
    assign m_wr_req = 1'b0;
    assign m_wr_valid = 1'b0;
    assign m_wr_data = {`TRO_BEAT_W{1'b0}};
    assign m_commit_valid = 1'b0;
    assign m_commit_keep = 1'b0;
    assign m_commit_slot = {`TRO_SLOT_ID_W{1'b0}};
    assign m_commit_desc = {`TRO_COMMIT_W{1'b0}};
    assign m_ack_valid = {`TRO_POSITIONS{1'b0}};
    assign m_ack_rec = {(`TRO_POSITIONS * `TRO_REC_W) {1'b0}};
    assign m_credit_valid = {`TRO_VCS{1'b0}};
    assign m_credit_count = {(`TRO_VCS * `TRO_CREDIT_W) {1'b0}};
    assign m_ls_valid = 1'b0;
    assign m_ls_word = {`TRO_LINK_STATE_W{1'b0}};
    assign m_rx_health_valid = 1'b0;
    assign m_rx_health = {`TRO_POSITIONS{1'b0}};
    assign m_ctl_valid = 1'b0;
    assign m_ctl_info = {`TRO_SLOT_W{1'b0}};
    assign window = {`TRO_WIN_W{1'b0}};
    assign stat_crc_error = 1'b0;
    assign stat_nak_sent = 1'b0;
    assign stat_flit_rx = 1'b0;
    assign stat_duplicate = 1'b0;
    assign stat_beyond = 1'b0;
    assign pending_count = 3'd0;

endmodule

`include "tro_defs.vh"

module tro_path (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [`TRO_PATH_ID_W-1:0]              path_id,

    // PHY
    input  wire                                   s_rx_valid,
    input  wire [`TRO_BEAT_W-1:0]                 s_rx_data,
    input  wire [`TRO_BEAT_REL_W-1:0]             s_rx_rel,
    output wire                                   m_tx_valid,
    input  wire                                   m_tx_ready,
    output wire [`TRO_BEAT_W-1:0]                 m_tx_data,

    // Configuration and path control
    input  wire [`TRO_BUNDLE_ID_W-1:0]            cfg_bundle,
    input  wire [`TRO_POSITION_W-1:0]             cfg_position,
    input  wire [15:0]                            cfg_timer_limit,
    input  wire                                   path_restart,
    input  wire                                   path_down,
    input  wire                                   tx_enable,
    input  wire                                   tx_epoch,
    input  wire                                   rx_enable,
    input  wire                                   rx_epoch,
    input  wire                                   bundle_running,
    input  wire                                   path_flush,

    // Receive status
    output wire                                   lock,
    output wire [`TRO_LANES-1:0]                  lane_lock,
    output wire                                   lock_lost,
    output wire                                   verdict_valid,
    output wire [`TRO_CORRECTED_W-1:0]            verdict_corrected,
    output wire                                   verdict_escalate,

    // Escalation copy to the queue
    output wire                                   m_esc_req,
    output wire [`TRO_ESC_TAG_W-1:0]              m_esc_tag,
    input  wire                                   m_esc_grant,
    input  wire                                   m_esc_refuse,
    output wire                                   m_esc_valid,
    input  wire                                   m_esc_ready,
    output wire [`TRO_BEAT_IDX_W-1:0]             m_esc_beat,
    output wire [`TRO_HOLD_W-1:0]                 m_esc_data,
    output wire                                   m_esc_abort,
    output wire                                   esc_drop_valid,

    // Soft result event
    input  wire                                   soft_event_valid,
    input  wire [`TRO_SOFT_EVENT_W-1:0]           soft_event,

    // Flit store write port
    output wire                                   m_wr_req,
    input  wire                                   m_wr_grant,
    input  wire [`TRO_SLOT_ID_W-1:0]              m_wr_slot,
    output wire                                   m_wr_valid,
    output wire [`TRO_BEAT_W-1:0]                 m_wr_data,
    output wire                                   m_commit_valid,
    output wire                                   m_commit_keep,
    output wire [`TRO_SLOT_ID_W-1:0]              m_commit_slot,
    output wire [`TRO_COMMIT_W-1:0]               m_commit_desc,
    input  wire                                   m_commit_done,
    input  wire [`TRO_OUTCOME_W-1:0]              m_commit_outcome,

    // Flit store read port
    output wire                                   m_rd_req,
    output wire [`TRO_SLOT_ID_W-1:0]              m_rd_slot,
    input  wire                                   m_rd_grant,
    input  wire                                   m_rd_valid,
    input  wire [`TRO_BEAT_W-1:0]                 m_rd_data,

    // Piggybacked fields received
    output wire [`TRO_POSITIONS-1:0]              ack_valid,
    output wire [`TRO_POSITIONS*`TRO_REC_W-1:0]   ack_rec,
    output wire [`TRO_VCS-1:0]                    credit_valid,
    output wire [`TRO_VCS*`TRO_CREDIT_W-1:0]      credit_count_rx,
    output wire                                   ls_valid,
    output wire [`TRO_LINK_STATE_W-1:0]           ls_word_rx,
    output wire                                   rx_health_valid,
    output wire [`TRO_POSITIONS-1:0]              rx_health_rx,
    output wire                                   ctl_valid,
    output wire [`TRO_SLOT_W-1:0]                 ctl_info_rx,
    output wire [`TRO_WIN_W-1:0]                  window,

    // ACK records for this path from every link receive
    input  wire [`TRO_PATHS-1:0]                  s_ack_valid,
    input  wire [`TRO_PATHS*`TRO_REC_W-1:0]       s_ack_rec,

    // Content to send
    input  wire [`TRO_POSITIONS*`TRO_WIN_W-1:0]   windows,
    input  wire [`TRO_VCS*`TRO_CREDIT_W-1:0]      credit_count_tx,
    input  wire [`TRO_LINK_STATE_W-1:0]           ls_word_tx,
    input  wire [`TRO_POSITIONS-1:0]              rx_health_tx,
    input  wire [`TRO_SLOT_W-1:0]                 ctl_info_tx,

    // New flits and replays for this path
    input  wire                                   s_desc_valid,
    output wire                                   s_desc_ready,
    input  wire [`TRO_DESC_W-1:0]                 s_desc,
    input  wire                                   s_replay_valid,
    output wire                                   s_replay_ready,
    input  wire [`TRO_REF_W-1:0]                  s_replay_ref,
    input  wire [`TRO_DESC_W-1:0]                 s_replay_desc,

    // Replay data bus: this path reading, and being read
    output wire                                   m_rbus_req,
    output wire [`TRO_REF_W-1:0]                  m_rbus_ref,
    input  wire                                   m_rbus_grant,
    input  wire                                   m_rbus_valid,
    input  wire [`TRO_BEAT_W-1:0]                 m_rbus_data,
    input  wire                                   s_rd_req,
    input  wire [`TRO_REPLAY_ID_W-1:0]            s_rd_entry,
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

    // Marked data entries and freed entries
    output wire                                   m_replay_req,
    output wire [`TRO_REF_W-1:0]                  m_replay_ref,
    output wire [`TRO_DESC_W-1:0]                 m_replay_desc,
    input  wire                                   m_replay_grant,
    output wire                                   m_free_valid,
    output wire [`TRO_DESC_W-1:0]                 m_free_desc,

    // Status and events
    output wire                                   room_new,
    output wire                                   room_replay,
    output wire                                   window_empty,
    output wire                                   entries_free,
    output wire [2:0]                             pending_count,
    output wire                                   stat_crc_error,
    output wire                                   stat_nak_sent,
    output wire                                   stat_nak_received,
    output wire                                   stat_flit_rx,
    output wire                                   stat_flit_tx,
    output wire                                   stat_timeout,
    output wire                                   stat_replay
);

    // Interface only: outputs held inactive until the slice is joined
    assign m_tx_valid = 1'b0;
    assign m_tx_data = {`TRO_BEAT_W{1'b0}};
    assign lock = 1'b0;
    assign lane_lock = {`TRO_LANES{1'b0}};
    assign lock_lost = 1'b0;
    assign verdict_valid = 1'b0;
    assign verdict_corrected = {`TRO_CORRECTED_W{1'b0}};
    assign verdict_escalate = 1'b0;
    assign m_esc_req = 1'b0;
    assign m_esc_tag = {`TRO_ESC_TAG_W{1'b0}};
    assign m_esc_valid = 1'b0;
    assign m_esc_beat = {`TRO_BEAT_IDX_W{1'b0}};
    assign m_esc_data = {`TRO_HOLD_W{1'b0}};
    assign m_esc_abort = 1'b0;
    assign esc_drop_valid = 1'b0;
    assign m_wr_req = 1'b0;
    assign m_wr_valid = 1'b0;
    assign m_wr_data = {`TRO_BEAT_W{1'b0}};
    assign m_commit_valid = 1'b0;
    assign m_commit_keep = 1'b0;
    assign m_commit_slot = {`TRO_SLOT_ID_W{1'b0}};
    assign m_commit_desc = {`TRO_COMMIT_W{1'b0}};
    assign m_rd_req = 1'b0;
    assign m_rd_slot = {`TRO_SLOT_ID_W{1'b0}};
    assign ack_valid = {`TRO_POSITIONS{1'b0}};
    assign ack_rec = {(`TRO_POSITIONS * `TRO_REC_W) {1'b0}};
    assign credit_valid = {`TRO_VCS{1'b0}};
    assign credit_count_rx = {(`TRO_VCS * `TRO_CREDIT_W) {1'b0}};
    assign ls_valid = 1'b0;
    assign ls_word_rx = {`TRO_LINK_STATE_W{1'b0}};
    assign rx_health_valid = 1'b0;
    assign rx_health_rx = {`TRO_POSITIONS{1'b0}};
    assign ctl_valid = 1'b0;
    assign ctl_info_rx = {`TRO_SLOT_W{1'b0}};
    assign window = {`TRO_WIN_W{1'b0}};
    assign s_desc_ready = 1'b0;
    assign s_replay_ready = 1'b0;
    assign m_rbus_req = 1'b0;
    assign m_rbus_ref = {`TRO_REF_W{1'b0}};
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
    assign pending_count = 3'd0;
    assign stat_crc_error = 1'b0;
    assign stat_nak_sent = 1'b0;
    assign stat_nak_received = 1'b0;
    assign stat_flit_rx = 1'b0;
    assign stat_flit_tx = 1'b0;
    assign stat_timeout = 1'b0;
    assign stat_replay = 1'b0;

endmodule

`include "tro_defs.vh"

// One path slice: receive adapter, hard decoder and link receive on the way
// in, link transmit and the encoder on the way out, and the replay buffer
// that holds what the path sent. The path manager's restart clears the slice,
// and the receive adapter takes no beat while it is held.
module tro_path #(
    parameter REPLAY_ENTRIES = `TRO_REPLAY_ENTRIES
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`TRO_PATH_ID_W-1:0] path_id,

    // PHY
    input  wire                       s_rx_valid,
    input  wire [    `TRO_BEAT_W-1:0] s_rx_data,
    input  wire [`TRO_BEAT_REL_W-1:0] s_rx_rel,
    output wire                       m_tx_valid,
    input  wire                       m_tx_ready,
    output wire [    `TRO_BEAT_W-1:0] m_tx_data,

    // Configuration and path control
    input wire [`TRO_BUNDLE_ID_W-1:0] cfg_bundle,
    input wire [ `TRO_POSITION_W-1:0] cfg_position,
    input wire [                15:0] cfg_timer_limit,
    input wire                        path_restart,
    input wire                        path_down,
    input wire                        tx_enable,
    input wire                        tx_epoch,
    input wire                        rx_enable,
    input wire                        rx_epoch,
    input wire                        bundle_running,
    input wire                        path_flush,

    // Receive status
    output wire                        lock,
    output wire [      `TRO_LANES-1:0] lane_lock,
    output wire                        lock_lost,
    output wire                        deskew_error,
    output wire                        verdict_valid,
    output wire [`TRO_CORRECTED_W-1:0] verdict_corrected,
    output wire                        verdict_escalate,

    // Escalation copy to the queue
    output wire                       m_esc_req,
    output wire [ `TRO_ESC_TAG_W-1:0] m_esc_tag,
    input  wire                       m_esc_grant,
    input  wire                       m_esc_refuse,
    output wire                       m_esc_valid,
    input  wire                       m_esc_ready,
    output wire [`TRO_BEAT_IDX_W-1:0] m_esc_beat,
    output wire [    `TRO_HOLD_W-1:0] m_esc_data,
    output wire                       m_esc_abort,
    output wire                       esc_drop_valid,

    // Soft result event
    input wire                         soft_event_valid,
    input wire [`TRO_SOFT_EVENT_W-1:0] soft_event,

    // Flit store write port
    output wire                      m_wr_req,
    input  wire                      m_wr_grant,
    input  wire [`TRO_SLOT_ID_W-1:0] m_wr_slot,
    output wire                      m_wr_valid,
    output wire [   `TRO_BEAT_W-1:0] m_wr_data,
    output wire                      m_commit_valid,
    output wire                      m_commit_keep,
    output wire [`TRO_SLOT_ID_W-1:0] m_commit_slot,
    output wire [ `TRO_COMMIT_W-1:0] m_commit_desc,
    input  wire                      m_commit_done,
    input  wire [`TRO_OUTCOME_W-1:0] m_commit_outcome,

    // Flit store read port
    output wire                      m_rd_req,
    output wire [`TRO_SLOT_ID_W-1:0] m_rd_slot,
    input  wire                      m_rd_grant,
    input  wire                      m_rd_valid,
    input  wire [   `TRO_BEAT_W-1:0] m_rd_data,

    // Piggybacked fields received
    output wire [           `TRO_POSITIONS-1:0] ack_valid,
    output wire [`TRO_POSITIONS*`TRO_REC_W-1:0] ack_rec,
    output wire [                 `TRO_VCS-1:0] credit_valid,
    output wire [   `TRO_VCS*`TRO_CREDIT_W-1:0] credit_count_rx,
    output wire                                 ls_valid,
    output wire [        `TRO_LINK_STATE_W-1:0] ls_word_rx,
    output wire                                 rx_health_valid,
    output wire [           `TRO_POSITIONS-1:0] rx_health_rx,
    output wire                                 ctl_valid,
    output wire [              `TRO_SLOT_W-1:0] ctl_info_rx,
    output wire [           `TRO_POSITIONS-1:0] ctl_rec_valid,
    output wire [               `TRO_WIN_W-1:0] window,

    // ACK records for this path from every link receive
    input wire [           `TRO_PATHS-1:0] s_ack_valid,
    input wire [`TRO_PATHS*`TRO_REC_W-1:0] s_ack_rec,

    // Content to send
    input wire [`TRO_POSITIONS*`TRO_WIN_W-1:0] windows,
    input wire [   `TRO_VCS*`TRO_CREDIT_W-1:0] credit_count_tx,
    input wire [        `TRO_LINK_STATE_W-1:0] ls_word_tx,
    input wire [           `TRO_POSITIONS-1:0] rx_health_tx,
    input wire [              `TRO_SLOT_W-1:0] ctl_info_tx,

    // New flits and replays for this path
    input  wire                   s_desc_valid,
    output wire                   s_desc_ready,
    input  wire [`TRO_DESC_W-1:0] s_desc,
    input  wire                   s_replay_valid,
    output wire                   s_replay_ready,
    input  wire [ `TRO_REF_W-1:0] s_replay_ref,
    input  wire [`TRO_DESC_W-1:0] s_replay_desc,

    // Replay data bus: this path reading, and being read
    output wire                        m_rbus_req,
    output wire [      `TRO_REF_W-1:0] m_rbus_ref,
    input  wire                        m_rbus_grant,
    input  wire                        m_rbus_valid,
    input  wire [     `TRO_BEAT_W-1:0] m_rbus_data,
    input  wire                        s_rd_req,
    input  wire [`TRO_REPLAY_ID_W-1:0] s_rd_entry,
    output wire                        s_rd_grant,
    output wire                        s_rd_valid,
    output wire [     `TRO_BEAT_W-1:0] s_rd_data,

    // Data entry events between paths
    output wire                             m_entry_ack_valid,
    output wire [           `TRO_REF_W-1:0] m_entry_ack_ref,
    input  wire [           `TRO_PATHS-1:0] s_entry_ack_valid,
    input  wire [`TRO_PATHS*`TRO_REF_W-1:0] s_entry_ack_ref,
    output wire                             m_entry_mark_valid,
    output wire [           `TRO_REF_W-1:0] m_entry_mark_ref,
    input  wire [           `TRO_PATHS-1:0] s_entry_mark_valid,
    input  wire [`TRO_PATHS*`TRO_REF_W-1:0] s_entry_mark_ref,

    // Marked data entries and freed entries
    output wire                   m_replay_req,
    output wire [ `TRO_REF_W-1:0] m_replay_ref,
    output wire [`TRO_DESC_W-1:0] m_replay_desc,
    input  wire                   m_replay_grant,
    output wire                   m_free_valid,
    output wire [`TRO_DESC_W-1:0] m_free_desc,

    // Status and events
    output wire                      room_new,
    output wire                      room_replay,
    output wire                      window_empty,
    output wire                      entries_free,
    output wire [               2:0] pending_count,
    output wire                      stat_crc_error,
    output wire                      stat_nak_sent,
    output wire                      stat_nak_received,
    output wire                      stat_flit_rx,
    output wire                      stat_flit_tx,
    output wire                      stat_timeout,
    output wire                      stat_replay,
    output wire                      stat_idle_discard,
    output wire [`TRO_REPLAY_ID_W:0] stat_flush_freed,
    output wire [`TRO_REPLAY_ID_W:0] stat_data_used,
    output wire [    `TRO_PSN_W-1:0] stat_psn_open
);


  // Receive adapter to hard decoder
  wire blk_valid;
  wire [`TRO_BEAT_IDX_W-1:0] blk_beat;
  wire [`TRO_BEAT_W-1:0] blk_data;
  wire [`TRO_BEAT_REL_W-1:0] blk_rel;
  wire blk_abort;

  // Hard decoder to link receive
  wire frame_valid;
  wire [`TRO_BEAT_IDX_W-1:0] frame_beat;
  wire [`TRO_FRAME_BEAT_W-1:0] frame_data;
  wire verdict_ok;
  wire [`TRO_ARRIVAL_W-1:0] verdict_arrival;
  wire [`TRO_ARRIVAL_W-1:0] esc_drop_arrival;

  // Link transmit to encoder
  wire tx_frame_valid;
  wire tx_frame_ready;
  wire [`TRO_BEAT_IDX_W-1:0] tx_frame_beat;
  wire [`TRO_FRAME_BEAT_W-1:0] tx_frame_data;

  // Link transmit and replay buffer
  wire sent_valid;
  wire sent_new;
  wire [`TRO_REF_W-1:0] sent_ref;
  wire [`TRO_DESC_W-1:0] sent_desc;
  wire [`TRO_PSN_W-1:0] next_psn;
  wire [`TRO_PSN_W-1:0] psn_low;
  wire [`TRO_PSN_W-1:0] flush_psn;
  wire [`TRO_REPLAY_ID_W-1:0] free_entry;
  wire copy_valid;
  wire [`TRO_REPLAY_ID_W-1:0] copy_entry;
  wire [`TRO_BEAT_IDX_W-1:0] copy_beat;
  wire [`TRO_BEAT_W-1:0] copy_data;

  // Flit store outcomes are counted per bundle by the store itself
  /* verilator lint_off UNUSEDSIGNAL */
  wire stat_duplicate;
  wire stat_beyond;
  /* verilator lint_on UNUSEDSIGNAL */

  // The encoder stays cleared while the transmitter is off, so no beat
  // leaves an unpowered path. It also waits for the first frame beat of
  // link transmit, so the stream runs without a gap from its first marker.
  reg tx_started_reg;
  always @(posedge clk) begin
    if (!rst_n || !tx_enable) begin
      tx_started_reg <= 1'b0;
    end else if (tx_frame_valid) begin
      tx_started_reg <= 1'b1;
    end
  end

  wire encoder_restart = path_restart || !tx_enable || !tx_started_reg;

  tro_rx_adapter rx_adapter (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (path_restart),
      .s_rx_valid  (s_rx_valid && !path_restart),
      .s_rx_data   (s_rx_data),
      .s_rx_rel    (s_rx_rel),
      .m_blk_valid (blk_valid),
      .m_blk_beat  (blk_beat),
      .m_blk_data  (blk_data),
      .m_blk_rel   (blk_rel),
      .m_blk_abort (blk_abort),
      .lane_lock   (lane_lock),
      .lock        (lock),
      .lock_lost   (lock_lost),
      .deskew_error(deskew_error)
  );

  tro_hard_decoder hard_decoder (
      .clk                (clk),
      .rst_n              (rst_n),
      .restart            (path_restart),
      .epoch              (rx_epoch),
      .s_blk_valid        (blk_valid),
      .s_blk_beat         (blk_beat),
      .s_blk_data         (blk_data),
      .s_blk_rel          (blk_rel),
      .s_blk_abort        (blk_abort),
      .m_frame_valid      (frame_valid),
      .m_frame_beat       (frame_beat),
      .m_frame_data       (frame_data),
      .m_verdict_valid    (verdict_valid),
      .m_verdict_ok       (verdict_ok),
      .m_verdict_escalate (verdict_escalate),
      .m_verdict_corrected(verdict_corrected),
      .m_verdict_arrival  (verdict_arrival),
      .m_esc_req          (m_esc_req),
      .m_esc_tag          (m_esc_tag),
      .m_esc_grant        (m_esc_grant),
      .m_esc_refuse       (m_esc_refuse),
      .m_esc_valid        (m_esc_valid),
      .m_esc_ready        (m_esc_ready),
      .m_esc_beat         (m_esc_beat),
      .m_esc_data         (m_esc_data),
      .m_esc_abort        (m_esc_abort),
      .esc_drop_valid     (esc_drop_valid),
      .esc_drop_arrival   (esc_drop_arrival)
  );

  tro_link_rx link_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart           (path_restart),
      .cfg_bundle        (cfg_bundle),
      .cfg_position      (cfg_position),
      .rx_enable         (rx_enable),
      .rx_epoch          (rx_epoch),
      .bundle_running    (bundle_running),
      .s_frame_valid     (frame_valid),
      .s_frame_beat      (frame_beat),
      .s_frame_data      (frame_data),
      .s_verdict_valid   (verdict_valid),
      .s_verdict_ok      (verdict_ok),
      .s_verdict_escalate(verdict_escalate),
      .s_verdict_arrival (verdict_arrival),
      .esc_drop_valid    (esc_drop_valid),
      .esc_drop_arrival  (esc_drop_arrival),
      .soft_event_valid  (soft_event_valid),
      .soft_event        (soft_event),
      .m_wr_req          (m_wr_req),
      .m_wr_grant        (m_wr_grant),
      .m_wr_slot         (m_wr_slot),
      .m_wr_valid        (m_wr_valid),
      .m_wr_data         (m_wr_data),
      .m_commit_valid    (m_commit_valid),
      .m_commit_keep     (m_commit_keep),
      .m_commit_slot     (m_commit_slot),
      .m_commit_desc     (m_commit_desc),
      .m_commit_done     (m_commit_done),
      .m_commit_outcome  (m_commit_outcome),
      .m_ack_valid       (ack_valid),
      .m_ack_rec         (ack_rec),
      .m_credit_valid    (credit_valid),
      .m_credit_count    (credit_count_rx),
      .m_ls_valid        (ls_valid),
      .m_ls_word         (ls_word_rx),
      .m_rx_health_valid (rx_health_valid),
      .m_rx_health       (rx_health_rx),
      .m_ctl_valid       (ctl_valid),
      .m_ctl_info        (ctl_info_rx),
      .m_ctl_rec_valid   (ctl_rec_valid),
      .window            (window),
      .stat_crc_error    (stat_crc_error),
      .stat_nak_sent     (stat_nak_sent),
      .stat_flit_rx      (stat_flit_rx),
      .stat_duplicate    (stat_duplicate),
      .stat_beyond       (stat_beyond),
      .stat_idle_discard (stat_idle_discard),
      .pending_count     (pending_count)
  );

  tro_link_tx link_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (path_restart),
      .flush         (path_flush),
      .cfg_bundle    (cfg_bundle),
      .cfg_position  (cfg_position),
      .tx_enable     (tx_enable),
      .tx_epoch      (tx_epoch),
      .s_desc_valid  (s_desc_valid),
      .s_desc_ready  (s_desc_ready),
      .s_desc        (s_desc),
      .s_replay_valid(s_replay_valid),
      .s_replay_ready(s_replay_ready),
      .s_replay_ref  (s_replay_ref),
      .s_replay_desc (s_replay_desc),
      .m_rd_req      (m_rd_req),
      .m_rd_slot     (m_rd_slot),
      .m_rd_grant    (m_rd_grant),
      .m_rd_valid    (m_rd_valid),
      .m_rd_data     (m_rd_data),
      .m_rbus_req    (m_rbus_req),
      .m_rbus_ref    (m_rbus_ref),
      .m_rbus_grant  (m_rbus_grant),
      .m_rbus_valid  (m_rbus_valid),
      .m_rbus_data   (m_rbus_data),
      .m_sent_valid  (sent_valid),
      .m_sent_new    (sent_new),
      .m_sent_ref    (sent_ref),
      .m_sent_desc   (sent_desc),
      .next_psn      (next_psn),
      .psn_low       (psn_low),
      .flush_psn     (flush_psn),
      .free_entry    (free_entry),
      .m_copy_valid  (copy_valid),
      .m_copy_entry  (copy_entry),
      .m_copy_beat   (copy_beat),
      .m_copy_data   (copy_data),
      .windows       (windows),
      .credit_count  (credit_count_tx),
      .ls_word       (ls_word_tx),
      .rx_health     (rx_health_tx),
      .ctl_info      (ctl_info_tx),
      .m_frame_valid (tx_frame_valid),
      .m_frame_ready (tx_frame_ready),
      .m_frame_beat  (tx_frame_beat),
      .m_frame_data  (tx_frame_data),
      .stat_flit_tx  (stat_flit_tx)
  );

  tro_pc_encoder encoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (encoder_restart),
      .s_frame_valid(tx_frame_valid),
      .s_frame_ready(tx_frame_ready),
      .s_frame_beat (tx_frame_beat),
      .s_frame_data (tx_frame_data),
      .m_tx_valid   (m_tx_valid),
      .m_tx_ready   (m_tx_ready),
      .m_tx_data    (m_tx_data)
  );

  tro_replay_buffer #(
      .ENTRIES(REPLAY_ENTRIES),
      .ENTRY_W(`TRO_REPLAY_ID_W)
  ) replay_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart           (path_restart),
      .path_id           (path_id),
      .path_down         (path_down),
      .flush             (path_flush),
      .tx_epoch          (tx_epoch),
      .cfg_timer_limit   (cfg_timer_limit),
      .s_ack_valid       (s_ack_valid),
      .s_ack_rec         (s_ack_rec),
      .s_sent_valid      (sent_valid),
      .s_sent_new        (sent_new),
      .s_sent_ref        (sent_ref),
      .s_sent_desc       (sent_desc),
      .next_psn          (next_psn),
      .psn_low           (psn_low),
      .flush_psn         (flush_psn),
      .free_entry        (free_entry),
      .s_copy_valid      (copy_valid),
      .s_copy_entry      (copy_entry),
      .s_copy_beat       (copy_beat),
      .s_copy_data       (copy_data),
      .s_rd_req          (s_rd_req),
      .s_rd_entry        (s_rd_entry),
      .s_rd_grant        (s_rd_grant),
      .s_rd_valid        (s_rd_valid),
      .s_rd_data         (s_rd_data),
      .m_entry_ack_valid (m_entry_ack_valid),
      .m_entry_ack_ref   (m_entry_ack_ref),
      .s_entry_ack_valid (s_entry_ack_valid),
      .s_entry_ack_ref   (s_entry_ack_ref),
      .m_entry_mark_valid(m_entry_mark_valid),
      .m_entry_mark_ref  (m_entry_mark_ref),
      .s_entry_mark_valid(s_entry_mark_valid),
      .s_entry_mark_ref  (s_entry_mark_ref),
      .m_replay_req      (m_replay_req),
      .m_replay_ref      (m_replay_ref),
      .m_replay_desc     (m_replay_desc),
      .m_replay_grant    (m_replay_grant),
      .m_free_valid      (m_free_valid),
      .m_free_desc       (m_free_desc),
      .room_new          (room_new),
      .room_replay       (room_replay),
      .window_empty      (window_empty),
      .entries_free      (entries_free),
      .stat_nak_received (stat_nak_received),
      .stat_timeout      (stat_timeout),
      .stat_replay       (stat_replay),
      .stat_flush_freed  (stat_flush_freed),
      .stat_data_used    (stat_data_used),
      .stat_psn_open     (stat_psn_open)
  );

endmodule

`include "tro_defs.vh"

// Checker for tro_link_rx: decoder stream, store write and commit handshakes,
// piggybacked field pulses, pending blocks, the window record and the copies
// of the window's round decodes.
// Properties take rst_n as sampled because the reset is synchronous.
module tro_link_rx_chk #(
    parameter int RoundMarkGroups = (1 << `TRO_PSN_W) / 16,
    parameter int RoundMapGroups  = `TRO_PSN_WINDOW / 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   restart,
    input logic                                   rx_enable,
    input logic                                   s_frame_valid,
    input logic [            `TRO_BEAT_IDX_W-1:0] s_frame_beat,
    input logic                                   s_verdict_valid,
    input logic                                   s_verdict_ok,
    input logic                                   s_verdict_escalate,
    input logic                                   esc_drop_valid,
    input logic                                   soft_event_valid,
    input logic [          `TRO_SOFT_EVENT_W-1:0] soft_event,
    input logic                                   m_wr_req,
    input logic                                   m_wr_grant,
    input logic                                   m_wr_valid,
    input logic                                   m_commit_valid,
    input logic                                   m_commit_keep,
    input logic [             `TRO_SLOT_ID_W-1:0] m_commit_slot,
    input logic [              `TRO_COMMIT_W-1:0] m_commit_desc,
    input logic                                   m_commit_done,
    input logic [             `TRO_POSITIONS-1:0] m_ack_valid,
    input logic [`TRO_POSITIONS*`TRO_REC_W-1:0]   m_ack_rec,
    input logic [                  `TRO_VCS-1:0] m_credit_valid,
    input logic                                   m_ls_valid,
    input logic                                   m_rx_health_valid,
    input logic                                   m_ctl_valid,
    input logic [                `TRO_WIN_W-1:0] window,
    input logic                                   stat_crc_error,
    input logic                                   stat_nak_sent,
    input logic                                   stat_flit_rx,
    input logic                                   stat_duplicate,
    input logic                                   stat_beyond,
    input logic [                            2:0] pending_count,
    input logic                                   alloc_free,
    input logic                                   soft_mark,

    // Window round and its decodes
    input logic [                            1:0] round,
    input logic [              RoundMarkGroups:0] round_idle,
    input logic [            RoundMarkGroups-1:0] round_busy,
    input logic [             RoundMapGroups-1:0] round_place,
    input logic                                   round_search,
    input logic [               RoundMapGroups:0] round_move
);

  localparam int Words = `TRO_STORE_BEATS;
  localparam int LastBeat = `TRO_FRAME_BEATS - 1;

  // A header record carries one aligned chunk of eight map bits, a control
  // flit the whole map
  function automatic bit chunk_mask(input logic [`TRO_PSN_WINDOW-1:0] mask);
    if (mask == '1) return 1'b1;
    for (int chunk = 0; chunk < `TRO_PSN_WINDOW / 8; chunk++) begin
      if (mask == (64'hff << (8 * chunk))) return 1'b1;
    end
    return 1'b0;
  endfunction

  wire [`TRO_PSN_WINDOW-1:0] win_map = window[`TRO_WIN_MAP];
  wire [`TRO_PSN_W-1:0] win_base = window[`TRO_WIN_BASE];
  wire win_nak = window[`TRO_WIN_NAK];

  // Store stream and open slots
  int words_left;
  int slots_open;
  wire grant_taken = m_wr_req && m_wr_grant;
  wire commit_end = m_commit_valid && m_commit_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      words_left <= 0;
      slots_open <= 0;
    end else begin
      words_left <= grant_taken ? Words : (words_left > 0 ? words_left - 1 : 0);
      slots_open <= slots_open + (grant_taken ? 1 : 0) - (commit_end ? 1 : 0);
    end
  end

  // Decoder stream
  a_beats_in_order :
  assert property (@(posedge clk) rst_n && !restart && s_frame_valid && int'(s_frame_beat) != LastBeat
      ##1 rst_n && !restart |-> s_frame_valid && s_frame_beat == $past(s_frame_beat) + 1'b1)
  else $error("tro_link_rx: frame beats not on consecutive cycles");

  a_verdict_with_last_beat :
  assert property (@(posedge clk) rst_n && s_verdict_valid |->
      s_frame_valid && int'(s_frame_beat) == LastBeat && (s_verdict_ok != s_verdict_escalate))
  else $error("tro_link_rx: verdict without beat 7, or not exactly one of ok and escalate");

  a_no_overrun :
  assert property (@(posedge clk) rst_n && !restart && s_frame_valid && s_frame_beat == '0 |->
      alloc_free)
  else $error("tro_link_rx: a frame arrived with both payload buffers or all entries in use");

  // Store write port
  a_req_held :
  assert property (@(posedge clk) rst_n && m_wr_req && !m_wr_grant ##1 rst_n |-> m_wr_req)
  else $error("tro_link_rx: m_wr_req dropped before m_wr_grant");

  a_grant_needs_req :
  assert property (@(posedge clk) rst_n && m_wr_grant |-> m_wr_req)
  else $error("tro_link_rx: m_wr_grant without m_wr_req");

  a_req_ends_at_grant :
  assert property (@(posedge clk) rst_n && grant_taken ##1 rst_n |-> !m_wr_req)
  else $error("tro_link_rx: m_wr_req still high after its grant");

  a_req_after_stream :
  assert property (@(posedge clk) rst_n && m_wr_req |-> words_left <= 2)
  else $error("tro_link_rx: write request while more than two words of the last grant are due");

  a_grant_after_stream :
  assert property (@(posedge clk) rst_n && m_wr_grant |-> words_left <= 1)
  else $error("tro_link_rx: write grant while more than one word of the last grant is due");

  a_words_after_grant :
  assert property (@(posedge clk) rst_n |-> m_wr_valid == (words_left > 0))
  else $error("tro_link_rx: m_wr_valid outside cycles G + 1 to G + 6");

  a_no_new_req_in_restart :
  assert property (@(posedge clk) rst_n && restart && !m_wr_req ##1 rst_n |-> !m_wr_req)
  else $error("tro_link_rx: write request raised during restart");

  // Commit
  a_commit_held :
  assert property (@(posedge clk) rst_n && m_commit_valid && !m_commit_done ##1 rst_n |->
      m_commit_valid && $stable(m_commit_keep) && $stable(m_commit_slot) && $stable(m_commit_desc))
  else $error("tro_link_rx: commit dropped or changed before m_commit_done");

  a_commit_has_slot :
  assert property (@(posedge clk) rst_n && m_commit_valid |-> slots_open > 0)
  else $error("tro_link_rx: commit with no granted slot open");

  a_slots_bounded :
  assert property (@(posedge clk) rst_n |-> slots_open >= 0 && slots_open <= 4)
  else $error("tro_link_rx: %0d slots open", slots_open);

  a_outcome_stats :
  assert property (@(posedge clk) rst_n |->
      $onehot0({stat_flit_rx, stat_duplicate, stat_beyond}))
  else $error("tro_link_rx: more than one outcome event in a cycle");

  // Piggybacked fields
  a_fields_with_ls :
  assert property (@(posedge clk) rst_n && (m_ack_valid != 0 || m_credit_valid != 0 ||
      m_rx_health_valid || m_ctl_valid) |-> m_ls_valid)
  else $error("tro_link_rx: piggybacked field without its link-state word");

  a_ls_timing :
  assert property (@(posedge clk) rst_n && m_ls_valid |->
      $past(s_frame_valid && int'(s_frame_beat) == LastBeat && s_verdict_ok, 2))
  else $error("tro_link_rx: m_ls_valid not two cycles after an ok beat 7");

  a_ls_single :
  assert property (@(posedge clk) rst_n && m_ls_valid ##1 rst_n |-> !m_ls_valid)
  else $error("tro_link_rx: m_ls_valid longer than one cycle");

  a_fields_need_rx_enable :
  assert property (@(posedge clk) rst_n && (m_ack_valid != 0 || m_credit_valid != 0 ||
      m_rx_health_valid) |-> $past(rx_enable))
  else $error("tro_link_rx: ACK record, credit or receive health passed while receive was off");

  a_quiet_in_restart :
  assert property (@(posedge clk) rst_n && restart |-> !m_ls_valid && !m_ctl_valid &&
      m_ack_valid == 0 && m_credit_valid == 0 && !m_rx_health_valid)
  else $error("tro_link_rx: piggybacked field during restart");

  for (genvar p = 0; p < `TRO_POSITIONS; p++) begin : g_record
    wire [`TRO_REC_W-1:0] record = m_ack_rec[p*`TRO_REC_W+:`TRO_REC_W];
    wire [`TRO_PSN_WINDOW-1:0] mask = record[`TRO_REC_MASK];
    wire [`TRO_PSN_WINDOW-1:0] map = record[`TRO_REC_MAP];
    wire mask_chunk = chunk_mask(mask);

    a_map_in_mask :
    assert property (@(posedge clk) rst_n && m_ack_valid[p] |-> (map & ~mask) == '0 && mask_chunk)
    else $error("tro_link_rx: record %0d has map bits outside its mask %h", p, mask);
  end

  // Pending blocks and the window
  a_pending_kept :
  assert property (@(posedge clk) rst_n && !s_verdict_valid && !esc_drop_valid &&
      !soft_event_valid ##1 rst_n |-> $stable(pending_count))
  else $error("tro_link_rx: pending_count changed without an escalation, drop or soft event");

  a_pending_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(pending_count))
  else $error("tro_link_rx: unknown pending_count");

  a_valid_follows_enable :
  assert property (@(posedge clk) rst_n && $past(rst_n) |->
      window[`TRO_WIN_VALID] == ($past(rx_enable && !restart) && rx_enable && !restart))
  else $error("tro_link_rx: window valid does not follow rx_enable");

  a_map_base_clear :
  assert property (@(posedge clk) rst_n |-> !win_map[0])
  else $error("tro_link_rx: window map bit 0 set");

  a_nak_needs_no_pending :
  assert property (@(posedge clk) rst_n && $past(rst_n) && window[`TRO_WIN_NAK] |->
      $past(pending_count) == 0 && $past(rx_enable && !restart))
  else $error("tro_link_rx: NAK while a block is pending or receive is off");

  // The mark of a soft result takes four cycles to reach the map, and the
  // block stopped pending when it came
  logic [`TRO_PSN_W-1:0] soft_psn;
  int soft_hold;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      soft_hold <= 0;
    end else if (soft_mark) begin
      soft_psn  <= soft_event[`TRO_SOFT_PSN];
      soft_hold <= 4;
    end else if (soft_hold > 0) begin
      soft_hold <= soft_hold - 1;
    end
  end

  a_soft_mark_not_naked :
  assert property (@(posedge clk) rst_n && !restart && soft_hold > 0 |->
      !window[`TRO_WIN_NAK] || win_base != soft_psn)
  else $error("tro_link_rx: NAK raised for the PSN that a soft result was marking");

  a_nak_sent :
  assert property (@(posedge clk) rst_n && $past(rst_n) |->
      stat_nak_sent == (window[`TRO_WIN_NAK] && !$past(window[`TRO_WIN_NAK])))
  else $error("tro_link_rx: stat_nak_sent does not match a rising NAK bit");

  a_changed :
  assert property (@(posedge clk) rst_n && $past(rst_n) &&
      (!$stable(win_map) || !$stable(win_base) || !$stable(win_nak)) |-> window[`TRO_WIN_CHANGED])
  else $error("tro_link_rx: window changed without CHANGED");

  a_controls_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({m_wr_req, m_wr_valid, m_commit_valid,
      m_ack_valid, m_credit_valid, m_ls_valid, m_rx_health_valid, m_ctl_valid, stat_crc_error,
      stat_nak_sent, stat_flit_rx, stat_duplicate, stat_beyond, window}))
  else $error("tro_link_rx: unknown control output");

  a_keep_known :
  assert property (@(posedge clk) rst_n && m_commit_valid |-> !$isunknown(
      {m_commit_keep, m_commit_slot}
  ))
  else $error("tro_link_rx: unknown commit fields");

  c_commit_in_budget :
  cover property (@(posedge clk) rst_n && m_commit_valid &&
      $past(s_frame_valid && int'(s_frame_beat) == LastBeat, 2) && !$past(m_commit_valid));

  c_nak :
  cover property (@(posedge clk) rst_n && stat_nak_sent);

  // Window round decodes. Every copy must equal the decode of the round in
  // every cycle once reset has been seen.
  localparam logic [1:0] RoundIdle = 2'd0;
  localparam logic [1:0] RoundPlace = 2'd1;
  localparam logic [1:0] RoundSearch = 2'd2;
  localparam logic [1:0] RoundMove = 2'd3;

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_round_idle_copies :
  assert property (@(posedge clk) reset_seen |->
      round_idle == {(RoundMarkGroups + 1){round == RoundIdle}})
  else $error("tro_link_rx: window idle copy differs from the round");

  a_round_busy_copies :
  assert property (@(posedge clk) reset_seen |->
      round_busy == {RoundMarkGroups{round != RoundIdle}})
  else $error("tro_link_rx: window busy copy differs from the round");

  a_round_place_copies :
  assert property (@(posedge clk) reset_seen |->
      round_place == {RoundMapGroups{round == RoundPlace}})
  else $error("tro_link_rx: window place copy differs from the round");

  a_round_search :
  assert property (@(posedge clk) reset_seen |-> round_search == (round == RoundSearch))
  else $error("tro_link_rx: window search decode differs from the round");

  a_round_move_copies :
  assert property (@(posedge clk) reset_seen |->
      round_move == {(RoundMapGroups + 1){round == RoundMove}})
  else $error("tro_link_rx: window move copy differs from the round");

  c_round_move :
  cover property (@(posedge clk) rst_n && round == RoundMove);

endmodule

bind tro_link_rx tro_link_rx_chk u_tro_link_rx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .restart           (restart),
    .rx_enable         (rx_enable),
    .s_frame_valid     (s_frame_valid),
    .s_frame_beat      (s_frame_beat),
    .s_verdict_valid   (s_verdict_valid),
    .s_verdict_ok      (s_verdict_ok),
    .s_verdict_escalate(s_verdict_escalate),
    .esc_drop_valid    (esc_drop_valid),
    .soft_event_valid  (soft_event_valid),
    .soft_event        (soft_event),
    .m_wr_req          (m_wr_req),
    .m_wr_grant        (m_wr_grant),
    .m_wr_valid        (m_wr_valid),
    .m_commit_valid    (m_commit_valid),
    .m_commit_keep     (m_commit_keep),
    .m_commit_slot     (m_commit_slot),
    .m_commit_desc     (m_commit_desc),
    .m_commit_done     (m_commit_done),
    .m_ack_valid       (m_ack_valid),
    .m_ack_rec         (m_ack_rec),
    .m_credit_valid    (m_credit_valid),
    .m_ls_valid        (m_ls_valid),
    .m_rx_health_valid (m_rx_health_valid),
    .m_ctl_valid       (m_ctl_valid),
    .window            (window),
    .stat_crc_error    (stat_crc_error),
    .stat_nak_sent     (stat_nak_sent),
    .stat_flit_rx      (stat_flit_rx),
    .stat_duplicate    (stat_duplicate),
    .stat_beyond       (stat_beyond),
    .pending_count     (pending_count),
    .alloc_free        (alloc_free),
    .soft_mark         (soft_mark),
    .round             (u_window.round_reg),
    .round_idle        (u_window.idle_reg),
    .round_busy        (u_window.busy_reg),
    .round_place       (u_window.place_reg),
    .round_search      (u_window.search_reg),
    .round_move        (u_window.move_reg)
);

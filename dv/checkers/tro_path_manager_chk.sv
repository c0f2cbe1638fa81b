`include "tro_defs.vh"

// Path manager checks: power handshake, path control, restart exchange,
// link-state word hold, bundle initialization, degrade, drain and park
module tro_path_manager_chk #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                     PATHS-1:0] cfg_path_enable,
    input logic [    PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input logic [     PATHS*`TRO_POSITION_W-1:0] cfg_path_position,
    input logic [             `TRO_WEIGHT_W-1:0] cfg_weight_active,
    input logic [             `TRO_WEIGHT_W-1:0] cfg_weight_degraded,
    input logic [                           3:0] cfg_health_shift,
    input logic [                           7:0] cfg_escalate_weight,
    input logic [                           7:0] cfg_nak_weight,
    input logic [                           7:0] cfg_timeout_weight,
    input logic [                     PATHS-1:0] verdict_valid,
    input logic [    PATHS*`TRO_CORRECTED_W-1:0] verdict_corrected,
    input logic [                     PATHS-1:0] verdict_escalate,
    input logic [                     PATHS-1:0] nak_event,
    input logic [                     PATHS-1:0] timeout_event,
    input logic [                     PATHS-1:0] lock,
    input logic [                     PATHS-1:0] lock_lost,
    input logic [                           9:0] cfg_silence_limit,
    input logic [                     PATHS-1:0] rx_health_valid,
    input logic [      PATHS*`TRO_POSITIONS-1:0] ack_valid,
    input logic [                     PATHS-1:0] window_empty,
    input logic [                     PATHS-1:0] entries_free,
    input logic [                     PATHS-1:0] slice_clock_enable,
    input logic [                     PATHS-1:0] phy_pwr_req,
    input logic [                     PATHS-1:0] phy_pwr_ack,
    input logic [                     PATHS-1:0] ls_valid,
    input logic [   PATHS*`TRO_LINK_STATE_W-1:0] ls_word,
    input logic [                     PATHS-1:0] ctl_valid,
    input logic [         PATHS*`TRO_SLOT_W-1:0] ctl_info_in,
    input logic [      PATHS*`TRO_POSITIONS-1:0] ctl_rec_valid,
    input logic [PATHS*`TRO_POSITIONS*`TRO_REC_W-1:0] ack_rec,
    input logic [                   PATHS*3-1:0] pending_count,
    input logic [       PATHS*`TRO_PSTATE_W-1:0] path_state,
    input logic [       PATHS*`TRO_WEIGHT_W-1:0] path_weight,
    input logic [                     PATHS-1:0] path_usable,
    input logic [                     PATHS-1:0] path_standby,
    input logic [                     PATHS-1:0] path_restart,
    input logic [                     PATHS-1:0] path_down,
    input logic [                     PATHS-1:0] tx_enable,
    input logic [                     PATHS-1:0] tx_epoch,
    input logic [                     PATHS-1:0] rx_enable,
    input logic [                     PATHS-1:0] rx_epoch,
    input logic [                     PATHS-1:0] credit_take,
    input logic [                     PATHS-1:0] credit_load,
    input logic [   PATHS*`TRO_LINK_STATE_W-1:0] ls_word_out,
    input logic [      PATHS*`TRO_POSITIONS-1:0] rx_health_out,
    input logic [         PATHS*`TRO_SLOT_W-1:0] ctl_info_out,
    input logic [     PATHS*`TRO_TX_STATE_W-1:0] tx_state,
    input logic [     PATHS*`TRO_TX_STATE_W-1:0] partner_tx_state,
    input logic [                     PATHS-1:0] partner_park,
    input logic [                     PATHS-1:0] park,
    input logic [                     PATHS-1:0] own_degraded,
    input logic [       PATHS*`TRO_HEALTH_W-1:0] health,
    input logic [ BUNDLES*`TRO_LINK_STATE_W-1:0] bundle_word,
    input logic [                   BUNDLES-1:0] bundle_requesting,
    input logic [                   BUNDLES-1:0] bundle_answering,
    input logic [                   BUNDLES-1:0] bundle_running,
    input logic [                   BUNDLES-1:0] bundle_init,
    input logic [                   BUNDLES-1:0] bundle_flush,
    input logic [                     PATHS-1:0] ev_power_timeout,
    input logic [                     PATHS-1:0] ev_mismatch,
    input logic [                     PATHS-1:0] ev_down,
    // Registered bundle and position, their copies and decodes
    input logic [    PATHS*`TRO_BUNDLE_ID_W-1:0] path_bundle_reg,
    input logic [     PATHS*`TRO_POSITION_W-1:0] path_position_reg,
    input logic [    PATHS*`TRO_BUNDLE_ID_W-1:0] health_bundle_reg,
    input logic [     PATHS*`TRO_POSITION_W-1:0] health_position_reg,
    input logic [    PATHS*`TRO_BUNDLE_ID_W-1:0] park_bundle_reg,
    input logic [     PATHS*`TRO_POSITION_W-1:0] park_position_reg,
    input logic [    PATHS*`TRO_BUNDLE_ID_W-1:0] link_bundle_reg,
    input logic [     PATHS*`TRO_POSITION_W-1:0] link_position_reg,
    input logic [    PATHS*`TRO_BUNDLE_ID_W-1:0] control_bundle_reg,
    input logic [     PATHS*`TRO_POSITION_W-1:0] control_position_reg,
    input logic [PATHS*PATHS*`TRO_POSITIONS-1:0] record_select_reg,
    input logic [             BUNDLES*PATHS-1:0] park_member_reg,
    input logic [             BUNDLES*PATHS-1:0] control_member_reg
);

  // Outputs are registers, so they show reset values from the cycle after
  // the first reset edge
  logic settled;
  always_ff @(posedge clk) settled <= !rst_n ? 1'b1 : settled;
  wire after_reset = rst_n && settled;

  a_outputs_known :
  assert property (@(posedge clk) after_reset |->
      !$isunknown({phy_pwr_req, path_state, path_weight, path_usable, path_standby,
                   path_restart, path_down, tx_enable, tx_epoch, rx_enable, rx_epoch,
                   credit_take, credit_load, ls_word_out, ctl_info_out, tx_state,
                   bundle_requesting, bundle_answering, bundle_running, bundle_init,
                   bundle_flush, ev_power_timeout, ev_mismatch, ev_down, park, own_degraded,
                   health, rx_health_out, slice_clock_enable}));

  a_reset_values :
  assert property (@(posedge clk) rst_n && $past(!rst_n) |->
      phy_pwr_req == '0 && path_restart == '1 && path_down == '1 && tx_enable == '0
      && rx_enable == '0 && path_usable == '0 && bundle_requesting == '1
      && bundle_answering == '0 && bundle_init == '0 && bundle_flush == '0);

  // Slices see every reset
  a_slice_clock_in_reset :
  assert property (@(posedge clk) !rst_n |-> slice_clock_enable == '1);

  // Copies of the registered bundle and position, one per group of readers,
  // equal their source every cycle
  a_health_copy :
  assert property (@(posedge clk) after_reset |->
      health_bundle_reg == path_bundle_reg && health_position_reg == path_position_reg);

  a_park_copy :
  assert property (@(posedge clk) after_reset |->
      park_bundle_reg == path_bundle_reg && park_position_reg == path_position_reg);

  a_link_copy :
  assert property (@(posedge clk) after_reset |->
      link_bundle_reg == path_bundle_reg && link_position_reg == path_position_reg);

  a_control_copy :
  assert property (@(posedge clk) after_reset |->
      control_bundle_reg == path_bundle_reg && control_position_reg == path_position_reg);

  // Record selects and bundle members, decoded a cycle ahead, equal the
  // decode of the registered bundle and position
  logic [PATHS*PATHS*`TRO_POSITIONS-1:0] select_model;
  logic [BUNDLES*PATHS-1:0] member_model;
  always_comb begin
    for (int i = 0; i < PATHS; i++) begin
      for (int j = 0; j < PATHS; j++) begin
        for (int m = 0; m < `TRO_POSITIONS; m++) begin
          select_model[(i*PATHS+j)*`TRO_POSITIONS+m] =
              path_bundle_reg[j*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]
              == path_bundle_reg[i*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]
              && int'(path_position_reg[i*`TRO_POSITION_W+:`TRO_POSITION_W]) == m;
        end
      end
    end
    for (int b = 0; b < BUNDLES; b++) begin
      for (int p = 0; p < PATHS; p++) begin
        member_model[b*PATHS+p] = int'(path_bundle_reg[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]) == b;
      end
    end
  end

  a_record_select :
  assert property (@(posedge clk) after_reset |-> record_select_reg == select_model)
  else $error("path_manager: record select %h, registered configuration gives %h",
              $sampled(record_select_reg), $sampled(select_model));

  a_park_members :
  assert property (@(posedge clk) after_reset |-> park_member_reg == member_model);

  a_control_members :
  assert property (@(posedge clk) after_reset |-> control_member_reg == member_model);

  genvar gp;
  generate
    for (gp = 0; gp < PATHS; gp++) begin : path_check
      wire [`TRO_PSTATE_W-1:0] state = path_state[gp*`TRO_PSTATE_W+:`TRO_PSTATE_W];
      wire down = state == `TRO_PSTATE_DOWN;
      wire waking = state == `TRO_PSTATE_WAKING;
      wire active = state == `TRO_PSTATE_ACTIVE;
      wire degraded = state == `TRO_PSTATE_DEGRADED;
      wire draining = state == `TRO_PSTATE_DRAINING;
      wire standby = state == `TRO_PSTATE_STANDBY;
      wire usable = active || degraded;
      wire [`TRO_TX_STATE_W-1:0] own_tx = tx_state[gp*`TRO_TX_STATE_W+:`TRO_TX_STATE_W];
      wire [`TRO_SLOT_W-1:0] info = ctl_info_out[gp*`TRO_SLOT_W+:`TRO_SLOT_W];
      wire [`TRO_BUNDLE_ID_W-1:0] path_bundle = cfg_path_bundle[gp*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      wire [`TRO_POSITION_W-1:0] position = cfg_path_position[gp*`TRO_POSITION_W+:`TRO_POSITION_W];
      wire requesting_mine = bundle_requesting[path_bundle];
      wire [`TRO_LINK_STATE_W-1:0] word = ls_word_out[gp*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W];

      // Previous-cycle copies, kept in registers rather than $past of
      // generate-local nets
      logic was_settled;
      logic was_settled2;
      logic was_down;
      logic was_waking;
      logic was_active;
      logic ack_prev;
      logic [`TRO_WEIGHT_W-1:0] weight_cfg_prev;
      logic [`TRO_WEIGHT_W-1:0] weight_degraded_prev;
      logic was_usable;
      logic was_draining;
      logic was_standby;
      logic was_tx_drained;
      logic others_usable_prev;
      logic [PATHS-1:0] member;
      always_comb begin
        for (int q = 0; q < PATHS; q++)
          member[q] = q != gp && cfg_path_enable[q]
              && cfg_path_bundle[q*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == path_bundle;
      end
      logic exit_ok_prev;
      logic finish_ok_prev;
      logic tx_epoch_prev;
      logic take_ok_prev;
      logic load_ok_prev;
      always_ff @(posedge clk) begin
        was_settled <= after_reset;
        was_settled2 <= was_settled;
        was_down <= down;
        was_waking <= waking;
        was_active <= active;
        ack_prev <= phy_pwr_ack[gp];
        weight_cfg_prev <= cfg_weight_active;
        weight_degraded_prev <= cfg_weight_degraded;
        was_usable <= usable;
        was_draining <= draining;
        was_standby <= standby;
        was_tx_drained <= own_tx == `TRO_TX_DRAINED;
        others_usable_prev <= |(member & path_usable);
        exit_ok_prev <= cfg_path_enable[gp] && !phy_pwr_ack[gp] && pending_count[gp*3+:3] == 3'd0;
        finish_ok_prev <= ls_valid[gp] && (rx_enable[gp] || ctl_valid[gp]);
        tx_epoch_prev <= tx_epoch[gp];
        take_ok_prev <= ls_valid[gp] && !requesting_mine;
        load_ok_prev <= ctl_valid[gp] && requesting_mine;
      end

      a_state_legal :
      assert property (@(posedge clk) after_reset |-> down || waking || usable || draining || standby);

      a_request_follows_state :
      assert property (@(posedge clk) after_reset |-> phy_pwr_req[gp] == !(down || standby));

      a_restart_in_down :
      assert property (@(posedge clk) after_reset |->
          path_restart[gp] == (down || standby) && path_down[gp] == down && path_standby[gp] == standby);

      a_tx_enable_powered :
      assert property (@(posedge clk) after_reset && tx_enable[gp] |->
          phy_pwr_req[gp] && !down && ack_prev);

      a_rx_enable_up :
      assert property (@(posedge clk) after_reset && rx_enable[gp] |-> !down);

      a_usable_active :
      assert property (@(posedge clk) after_reset |-> path_usable[gp] == usable);

      a_weight :
      assert property (@(posedge clk) after_reset && was_settled |->
          path_weight[gp*`TRO_WEIGHT_W+:`TRO_WEIGHT_W]
          == (active ? weight_cfg_prev : degraded ? weight_degraded_prev : '0));

      // Drain and park
      a_drain_from_usable :
      assert property (@(posedge clk) after_reset && was_settled && draining && !was_draining |->
          was_usable && others_usable_prev);

      a_park_intent :
      assert property (@(posedge clk) after_reset && park[gp] |-> draining || standby);

      a_standby_after_drained :
      assert property (@(posedge clk) after_reset && was_settled && standby && !was_standby |->
          was_draining && was_tx_drained);

      a_standby_leaves :
      assert property (@(posedge clk) after_reset && was_settled && was_standby && !standby |-> waking || down);

      a_draining_leaves :
      assert property (@(posedge clk) after_reset && was_settled && was_draining && !draining |->
          usable || standby || down);

      a_drained_empty :
      assert property (@(posedge clk) after_reset && was_settled && own_tx == `TRO_TX_DRAINED && !was_tx_drained |->
          draining && $past(window_empty[gp] && entries_free[gp]));

      a_clock_runs_unless_parked :
      assert property (@(posedge clk) after_reset && !standby |-> slice_clock_enable[gp]);

      // A stopped slice holds its outputs, so every event it hands the
      // manager must be low by then, or it would count in every cycle
      a_gated_slice_quiet :
      assert property (@(posedge clk) after_reset && !slice_clock_enable[gp] |->
          !lock_lost[gp] && !verdict_valid[gp] && !nak_event[gp] && !timeout_event[gp]
          && !ls_valid[gp] && !ctl_valid[gp] && !rx_health_valid[gp]
          && ack_valid[gp*`TRO_POSITIONS+:`TRO_POSITIONS] == '0);

      a_gated_slice_empty :
      assert property (@(posedge clk) after_reset && !slice_clock_enable[gp] |->
          path_restart[gp] && window_empty[gp] && entries_free[gp] && pending_count[gp*3+:3] == 3'd0);

      // Health figure from its definition: each block folds in its own
      // corrections and the NAKs and timeouts since the previous block, and
      // the figure shows the result two cycles after the block
      int unsigned naks_since;
      int unsigned timeouts_since;
      int unsigned expected;
      logic update_d1;
      logic update_d2;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          naks_since <= 0;
          timeouts_since <= 0;
          expected <= 0;
          update_d1 <= 1'b0;
          update_d2 <= 1'b0;
        end else begin
          update_d1 <= verdict_valid[gp];
          update_d2 <= update_d1;
          if (verdict_valid[gp]) begin
            int unsigned x;
            int unsigned h;
            x = int'(verdict_corrected[gp*`TRO_CORRECTED_W+:`TRO_CORRECTED_W])
                + (verdict_escalate[gp] ? int'(cfg_escalate_weight) : 0)
                + cfg_nak_weight * (naks_since + nak_event[gp])
                + cfg_timeout_weight * (timeouts_since + timeout_event[gp]);
            h = expected - ((expected + (1 << cfg_health_shift) - 1) >> cfg_health_shift) + x;
            expected <= h > 65535 ? 65535 : h;
            naks_since <= 0;
            timeouts_since <= 0;
          end else begin
            naks_since <= naks_since + nak_event[gp];
            timeouts_since <= timeouts_since + timeout_event[gp];
          end
        end
      end

      a_health_figure :
      assert property (@(posedge clk) after_reset && update_d2 |->
          health[gp*`TRO_HEALTH_W+:`TRO_HEALTH_W] == expected[15:0]);

      // Entering DOWN sets the own-degraded flag, unless a reset clears it
      logic entered_down_prev;
      always_ff @(posedge clk) entered_down_prev <= after_reset && was_settled && down && !was_down;

      a_degraded_on_down :
      assert property (@(posedge clk) after_reset && entered_down_prev |-> own_degraded[gp]);

      // Transitions
      a_down_exits_to_waking :
      assert property (@(posedge clk) after_reset && was_settled && was_down && !down |-> waking && exit_ok_prev);

      a_waking_finishes_on_flit :
      assert property (@(posedge clk) after_reset && was_settled && was_waking && usable |-> finish_ok_prev);

      a_usable_moves :
      assert property (@(posedge clk) after_reset && was_settled && was_usable |-> usable || draining || down);

      a_down_counted :
      assert property (@(posedge clk) after_reset && was_settled |-> ev_down[gp] == (down && !was_down));

      a_disable_takes_down :
      assert property (@(posedge clk) after_reset && !cfg_path_enable[gp] |=> down);

      a_mismatch_down :
      assert property (@(posedge clk) after_reset && ev_mismatch[gp] |-> down);

      // Receive silence: locked cycles since lock or since the last block
      // that passed the hard flit check
      int unsigned quiet;
      always_ff @(posedge clk) begin
        if (!rst_n || !lock[gp] || ls_valid[gp]) quiet <= 0;
        else quiet <= quiet + 1;
      end

      a_silence_down :
      assert property (@(posedge clk) after_reset && lock[gp] && quiet >= cfg_silence_limit
          && (waking || usable || draining) |=> down)
      else $error("path_manager: path %0d stayed up through %0d silent locked cycles", gp, quiet);

      // Epochs
      a_tx_epoch_flips_on_wake :
      assert property (@(posedge clk) after_reset && was_settled && tx_epoch[gp] != tx_epoch_prev |-> waking && !was_waking);

      a_ctl_epoch :
      assert property (@(posedge clk) after_reset |-> info[`TRO_CTL_EPOCH] == tx_epoch[gp]);

      // Restart exchange flags
      a_restart_req_waking :
      assert property (@(posedge clk) after_reset && info[`TRO_CTL_RESTART_REQ] |-> waking);

      a_restart_ack_accepted :
      assert property (@(posedge clk) after_reset && info[`TRO_CTL_RESTART_ACK] |-> rx_enable[gp]);

      // The request ends in WAKING only on an answer to it: RESTART_ACK in a
      // control flit of the path whose record for the path's position
      // carries the transmit epoch
      wire answer_now = ctl_valid[gp] && ctl_info_in[gp*`TRO_SLOT_W+`TRO_CTL_RESTART_ACK]
          && ctl_rec_valid[gp*`TRO_POSITIONS+int'(position)]
          && ack_rec[(gp*`TRO_POSITIONS+int'(position))*`TRO_REC_W+`TRO_REC_EPOCH] == tx_epoch[gp];
      logic answer_prev;
      logic request_prev;
      always_ff @(posedge clk) begin
        answer_prev  <= answer_now;
        request_prev <= info[`TRO_CTL_RESTART_REQ];
      end

      a_request_ends_on_answer :
      assert property (@(posedge clk) after_reset && was_settled && was_waking && request_prev
          && !info[`TRO_CTL_RESTART_REQ] && !down |-> answer_prev)
      else $error("path_manager: path %0d stopped requesting without an answer for epoch %0d", gp,
                  tx_epoch[gp]);

      a_tx_state :
      assert property (@(posedge clk) after_reset |->
          (usable ? own_tx == `TRO_TX_UP
           : draining ? (own_tx == `TRO_TX_DRAINING || own_tx == `TRO_TX_DRAINED)
           : standby ? own_tx == `TRO_TX_DRAINED : own_tx == `TRO_TX_DOWN));

      // Credit qualification follows its flit by one cycle
      a_take_after_word :
      assert property (@(posedge clk) after_reset && was_settled && credit_take[gp] |-> take_ok_prev);

      a_load_after_control :
      assert property (@(posedge clk) after_reset && was_settled && credit_load[gp] |-> load_ok_prev);

      // A change of any field of the word other than the counter bumps the
      // counter by one
      logic [`TRO_LINK_STATE_W-1:0] word_prev;
      logic [`TRO_BUNDLE_ID_W-1:0] bundle_prev;
      logic [`TRO_POSITION_W-1:0] position_prev;
      always_ff @(posedge clk) begin
        word_prev <= word;
        bundle_prev <= path_bundle;
        position_prev <= position;
      end

      logic cfg_steady;
      logic [PATHS-1:0] enable_prev;
      logic [PATHS*`TRO_BUNDLE_ID_W-1:0] bundles_prev;
      logic [PATHS*`TRO_POSITION_W-1:0] positions_prev;
      always_ff @(posedge clk) begin
        enable_prev <= cfg_path_enable;
        bundles_prev <= cfg_path_bundle;
        positions_prev <= cfg_path_position;
        cfg_steady <= cfg_path_enable == enable_prev && cfg_path_bundle == bundles_prev
            && cfg_path_position == positions_prev;
      end

      a_ctl_config :
      assert property (@(posedge clk) after_reset && was_settled |->
          info[`TRO_CTL_BUNDLE] == bundle_prev && info[`TRO_CTL_POSITION] == position_prev);

      a_word_counter_bump :
      assert property (@(posedge clk) after_reset && was_settled2 && cfg_steady
          && {word[`TRO_LS_INIT], word[15:0]} != {word_prev[`TRO_LS_INIT], word_prev[15:0]} |->
          word[`TRO_LS_COUNTER] == word_prev[`TRO_LS_COUNTER] + `TRO_LS_COUNTER_W'(1));

      a_word_psn_low_zero :
      assert property (@(posedge clk) after_reset |-> word[`TRO_LS_PSN_LOW] == '0);
    end
  endgenerate

  // Link-state words applied in path order, lowest path first, each against
  // the newest counter left by the one before. The credit of each flit is
  // judged before its own word is applied. Words use the configuration of
  // the previous cycle, as the manager's registered copy does.
  localparam COUNT_W = `TRO_LS_COUNTER_W;
  localparam VIEW_W = `TRO_POSITIONS * `TRO_LS_PATH_W;
  logic [PATHS*`TRO_BUNDLE_ID_W-1:0] word_bundles;
  logic [PATHS*`TRO_POSITION_W-1:0] word_positions;
  logic [COUNT_W-1:0] model_newest[BUNDLES];
  logic [VIEW_W-1:0] model_view[BUNDLES];
  logic [PATHS-1:0] model_take;
  logic [PATHS-1:0] model_park;
  logic [PATHS*`TRO_TX_STATE_W-1:0] model_tx_state;
  logic [COUNT_W-1:0] newest_now[BUNDLES];
  logic [VIEW_W-1:0] view_now[BUNDLES];
  logic [PATHS-1:0] take_now;
  always_comb begin
    newest_now = model_newest;
    view_now   = model_view;
    for (int p = 0; p < PATHS; p++) begin
      logic [`TRO_BUNDLE_ID_W-1:0] b;
      logic [`TRO_POSITION_W-1:0] k;
      logic [`TRO_LINK_STATE_W-1:0] w;
      logic [COUNT_W-1:0] distance;
      logic forced;
      logic newer_or_equal;
      b = word_bundles[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      k = word_positions[p*`TRO_POSITION_W+:`TRO_POSITION_W];
      w = ls_word[p*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W];
      distance = w[`TRO_LS_COUNTER] - newest_now[b];
      newer_or_equal = !distance[COUNT_W-1];
      forced = w[`TRO_LS_INIT] || w[int'(k)*`TRO_LS_PATH_W+`TRO_LS_RESTART];
      take_now[p] = ls_valid[p] && newer_or_equal && !bundle_requesting[b];
      if (ls_valid[p] && (forced || newer_or_equal)) begin
        newest_now[b] = w[`TRO_LS_COUNTER];
        view_now[b] = w[VIEW_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_bundles <= '0;
      word_positions <= '0;
      model_newest <= '{default: '0};
      model_view <= '{default: '0};
      model_take <= '0;
      model_park <= '0;
      model_tx_state <= {PATHS{`TRO_TX_DOWN}};
    end else begin
      word_bundles <= cfg_path_bundle;
      word_positions <= cfg_path_position;
      model_newest <= newest_now;
      model_view <= view_now;
      model_take <= take_now;
      for (int p = 0; p < PATHS; p++) begin
        logic [`TRO_BUNDLE_ID_W-1:0] b;
        logic [`TRO_POSITION_W-1:0] k;
        b = cfg_path_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
        k = cfg_path_position[p*`TRO_POSITION_W+:`TRO_POSITION_W];
        model_park[p] <= model_view[b][int'(k)*`TRO_LS_PATH_W+`TRO_LS_PARK];
        model_tx_state[p*`TRO_TX_STATE_W+:`TRO_TX_STATE_W] <=
            model_view[b][int'(k)*`TRO_LS_PATH_W+1+:`TRO_TX_STATE_W];
      end
    end
  end

  a_take_path_order :
  assert property (@(posedge clk) after_reset |-> credit_take == model_take)
  else $error("path_manager: credit_take %b, path order gives %b", $sampled(credit_take), $sampled(model_take));

  a_partner_view_path_order :
  assert property (@(posedge clk) after_reset |->
      partner_park == model_park && partner_tx_state == model_tx_state)
  else $error("path_manager: partner view differs from the words applied in path order");

  genvar gb;
  generate
    for (gb = 0; gb < BUNDLES; gb++) begin : bundle_check
      // One path of a bundle drains at a time
      int draining_count;
      always_comb begin
        draining_count = 0;
        for (int q = 0; q < PATHS; q++)
          if (cfg_path_enable[q] && cfg_path_bundle[q*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == gb
              && path_state[q*`TRO_PSTATE_W+:`TRO_PSTATE_W] == `TRO_PSTATE_DRAINING)
            draining_count++;
      end

      a_one_drain :
      assert property (@(posedge clk) after_reset |-> draining_count <= 1);

      // Every value of the bundle's word is held 16 cycles. The hold belongs
      // to the bundle, so a path that has just joined it may see the word
      // change sooner.
      wire [`TRO_LINK_STATE_W-1:0] own_word = bundle_word[gb*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W];
      logic [`TRO_LINK_STATE_W-1:0] own_word_prev;
      int unsigned held;
      always_ff @(posedge clk) begin
        own_word_prev <= own_word;
        if (!rst_n) held <= 0;
        else if (own_word != own_word_prev) held <= 1;
        else held <= held + 1;
      end

      a_word_held :
      assert property (@(posedge clk) after_reset && own_word != own_word_prev |-> held >= 16);

      a_init_pulse :
      assert property (@(posedge clk) after_reset && bundle_init[gb] |=> !bundle_init[gb]);

      // An initialization answers the partner, or follows a timeout's flush
      a_init_answers :
      assert property (@(posedge clk) after_reset && bundle_init[gb] |-> bundle_answering[gb] || $past(bundle_flush[gb]));

      a_flush_pulse :
      assert property (@(posedge clk) after_reset && bundle_flush[gb] |=> !bundle_flush[gb]);

      a_flush_requests :
      assert property (@(posedge clk) after_reset && bundle_flush[gb] |-> bundle_requesting[gb]);

      a_running_not_requesting :
      assert property (@(posedge clk) after_reset && bundle_running[gb] |-> !bundle_requesting[gb]);

      a_running_steady :
      assert property (@(posedge clk) after_reset && !bundle_requesting[gb] && !bundle_answering[gb] |->
          bundle_running[gb]);
    end
  endgenerate

endmodule

bind tro_path_manager tro_path_manager_chk #(
    .PATHS  (PATHS),
    .BUNDLES(BUNDLES)
) u_tro_path_manager_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_path_enable  (cfg_path_enable),
    .cfg_path_bundle  (cfg_path_bundle),
    .cfg_path_position(cfg_path_position),
    .cfg_weight_active(cfg_weight_active),
    .cfg_weight_degraded(cfg_weight_degraded),
    .cfg_health_shift (cfg_health_shift),
    .cfg_escalate_weight(cfg_escalate_weight),
    .cfg_nak_weight   (cfg_nak_weight),
    .cfg_timeout_weight(cfg_timeout_weight),
    .verdict_valid    (verdict_valid),
    .verdict_corrected(verdict_corrected),
    .verdict_escalate (verdict_escalate),
    .nak_event        (nak_event),
    .timeout_event    (timeout_event),
    .lock             (lock),
    .lock_lost        (lock_lost),
    .cfg_silence_limit(cfg_silence_limit),
    .rx_health_valid  (rx_health_valid),
    .ack_valid        (ack_valid),
    .window_empty     (window_empty),
    .entries_free     (entries_free),
    .slice_clock_enable(slice_clock_enable),
    .phy_pwr_req      (phy_pwr_req),
    .phy_pwr_ack      (phy_pwr_ack),
    .ls_valid         (ls_valid),
    .ls_word          (ls_word),
    .ctl_valid        (ctl_valid),
    .ctl_info_in      (ctl_info_in),
    .ctl_rec_valid    (ctl_rec_valid),
    .ack_rec          (ack_rec),
    .pending_count    (pending_count),
    .path_state       (path_state),
    .path_weight      (path_weight),
    .path_usable      (path_usable),
    .path_standby     (path_standby),
    .path_restart     (path_restart),
    .path_down        (path_down),
    .tx_enable        (tx_enable),
    .tx_epoch         (tx_epoch),
    .rx_enable        (rx_enable),
    .rx_epoch         (rx_epoch),
    .credit_take      (credit_take),
    .credit_load      (credit_load),
    .ls_word_out      (ls_word_out),
    .rx_health_out    (rx_health_out),
    .ctl_info_out     (ctl_info_out),
    .tx_state         (tx_state),
    .partner_tx_state (partner_tx_state),
    .partner_park     (partner_park),
    .park             (park),
    .own_degraded     (own_degraded),
    .health           (health),
    .bundle_word      (bundle_word),
    .bundle_requesting(bundle_requesting),
    .bundle_answering (bundle_answering),
    .bundle_running   (bundle_running),
    .bundle_init      (bundle_init),
    .bundle_flush     (bundle_flush),
    .ev_power_timeout (ev_power_timeout),
    .ev_mismatch      (ev_mismatch),
    .ev_down          (ev_down),
    .path_bundle_reg  (path_bundle_reg),
    .path_position_reg(path_position_reg),
    .health_bundle_reg(health_bundle_reg),
    .health_position_reg(health_position_reg),
    .park_bundle_reg  (park_bundle_reg),
    .park_position_reg(park_position_reg),
    .link_bundle_reg  (link_bundle_reg),
    .link_position_reg(link_position_reg),
    .control_bundle_reg(control_bundle_reg),
    .control_position_reg(control_position_reg),
    .record_select_reg(record_select_reg),
    .park_member_reg  (park_member_reg),
    .control_member_reg(control_member_reg)
);

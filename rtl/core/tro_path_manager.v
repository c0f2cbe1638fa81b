`include "tro_defs.vh"

// Path manager. Each path leaves DOWN after the hold-off through the PHY
// power handshake, then lane lock and the restart exchange on control flits
// take it from WAKING to ACTIVE or DEGRADED. A usable path drains when its
// bundle consolidates, and parks in STANDBY once both ends show it drained.
// Each bundle runs its initialization exchange and its timeout here. The
// link-state words live in tro_pm_link_state, the health figures in
// tro_pm_health and the load and park choices in tro_pm_park.
module tro_path_manager #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [                 PATHS-1:0] cfg_path_enable,
    input wire [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input wire [ PATHS*`TRO_POSITION_W-1:0] cfg_path_position,
    input wire [               BUNDLES-1:0] cfg_leader,
    input wire [                       3:0] cfg_health_shift,
    input wire [                       7:0] cfg_escalate_weight,
    input wire [                       7:0] cfg_nak_weight,
    input wire [                       7:0] cfg_timeout_weight,
    input wire [                      15:0] cfg_degrade_threshold,
    input wire [                      15:0] cfg_recover_threshold,
    input wire [                      15:0] cfg_down_threshold,
    input wire [                       3:0] cfg_down_timeouts,
    input wire [                      19:0] cfg_health_hold,
    input wire [                       7:0] cfg_low_load,
    input wire [                       7:0] cfg_high_load,
    input wire [                       7:0] cfg_park_hold,
    input wire [                      19:0] cfg_drain_limit,
    input wire [          `TRO_SLOT_ID_W:0] cfg_backlog_limit,
    input wire [         `TRO_WEIGHT_W-1:0] cfg_weight_active,
    input wire [         `TRO_WEIGHT_W-1:0] cfg_weight_degraded,
    input wire [                      23:0] cfg_bundle_timeout,
    input wire [                      19:0] cfg_power_timeout,
    input wire [                      19:0] cfg_wake_timeout,
    input wire [                      19:0] cfg_holdoff,
    input wire [                       9:0] cfg_silence_limit,

    // PHY power handshake
    output wire [PATHS-1:0] phy_pwr_req,
    input  wire [PATHS-1:0] phy_pwr_ack,

    // Receive status and health events per path
    input wire [                 PATHS-1:0] lock,
    input wire [                 PATHS-1:0] lock_lost,
    input wire [                 PATHS-1:0] verdict_valid,
    input wire [PATHS*`TRO_CORRECTED_W-1:0] verdict_corrected,
    input wire [                 PATHS-1:0] verdict_escalate,
    input wire [                 PATHS-1:0] nak_event,
    input wire [                 PATHS-1:0] timeout_event,

    // ACK records from every link receive, one per bundle position. Only
    // the epoch and the base of a record are read.
    input wire [           PATHS*`TRO_POSITIONS-1:0] ack_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [PATHS*`TRO_POSITIONS*`TRO_REC_W-1:0] ack_rec,
    /* verilator lint_on UNUSEDSIGNAL */

    // Partner state from link receive
    input wire [                  PATHS-1:0] ls_valid,
    input wire [PATHS*`TRO_LINK_STATE_W-1:0] ls_word,
    input wire [                  PATHS-1:0] rx_health_valid,
    input wire [   PATHS*`TRO_POSITIONS-1:0] rx_health_in,
    input wire [                  PATHS-1:0] ctl_valid,
    input wire [      PATHS*`TRO_SLOT_W-1:0] ctl_info_in,

    // Drain status from the paths
    input wire [  PATHS-1:0] window_empty,
    input wire [  PATHS-1:0] entries_free,
    input wire [PATHS*3-1:0] pending_count,

    // Load and wake requests
    input wire                                  grant_valid,
    input wire [          `TRO_BUNDLE_ID_W-1:0] grant_bundle,
    input wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] backlog,
    input wire [                     PATHS-1:0] wake_req,

    // Path control
    output wire [PATHS*`TRO_PSTATE_W-1:0] path_state,
    output wire [PATHS*`TRO_WEIGHT_W-1:0] path_weight,
    output wire [              PATHS-1:0] path_usable,
    output wire [              PATHS-1:0] path_standby,
    output wire [              PATHS-1:0] path_restart,
    output wire [              PATHS-1:0] path_down,
    output wire [              PATHS-1:0] tx_enable,
    output wire [              PATHS-1:0] tx_epoch,
    output wire [              PATHS-1:0] rx_enable,
    output wire [              PATHS-1:0] rx_epoch,
    output wire [              PATHS-1:0] credit_take,
    output wire [              PATHS-1:0] credit_load,
    output wire [              PATHS-1:0] slice_clock_enable,

    // Content sent to the partner
    output wire [PATHS*`TRO_LINK_STATE_W-1:0] ls_word_out,
    output wire [   PATHS*`TRO_POSITIONS-1:0] rx_health_out,
    output wire [      PATHS*`TRO_SLOT_W-1:0] ctl_info_out,

    // Status for the registers
    output wire [PATHS*`TRO_TX_STATE_W-1:0] tx_state,
    output wire [PATHS*`TRO_TX_STATE_W-1:0] partner_tx_state,
    output wire [                PATHS-1:0] park,
    output wire [                PATHS-1:0] partner_park,
    output wire [                PATHS-1:0] own_degraded,
    output wire [                PATHS-1:0] partner_degraded,
    output wire [  PATHS*`TRO_HEALTH_W-1:0] health,

    // Bundle control and status
    output wire [                   BUNDLES-1:0] bundle_usable,
    output wire [    BUNDLES*`TRO_POSITIONS-1:0] bundle_usable_positions,
    output wire [    BUNDLES*`TRO_POSITIONS-1:0] bundle_parked,
    output wire [                   BUNDLES-1:0] bundle_requesting,
    output wire [                   BUNDLES-1:0] bundle_answering,
    output wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] bundle_load,
    output wire [                   BUNDLES-1:0] bundle_running,
    output wire [                   BUNDLES-1:0] bundle_init,
    output wire [                   BUNDLES-1:0] bundle_flush,

    // Counter events
    output wire [PATHS-1:0] ev_power_timeout,
    output wire [PATHS-1:0] ev_mismatch,
    output wire [PATHS-1:0] ev_down
);

  localparam TIMER_W = 20;
  localparam BUNDLE_TIMER_W = 24;
  localparam GUARD_W = 11;
  localparam GUARD_CYCLES = 1024;
  localparam INFO_W = `TRO_CTL_EPOCH + 1;
  localparam COUNT_W = `TRO_LS_COUNTER_W;
  localparam H_W = `TRO_HEALTH_W;
  localparam PSN_W = `TRO_PSN_W;
  localparam REC_W = `TRO_REC_W;
  localparam SILENCE_W = 10;

  // A drain is judged only after the last offer to the path has settled
  localparam [TIMER_W-1:0] DRAIN_SETTLE = 20'd8;

  // A drained path whose partner already showed PARK and DRAINED before it
  // drained parks after this guard instead of on a newer word, because the
  // partner parks on our word and sends no newer one. The guard exceeds
  // twice the 112-cycle age limit of a word.
  localparam GUARD_DRAINED_W = 9;
  localparam [GUARD_DRAINED_W-1:0] PARK_GUARD = 9'd256;

  // The slice clock stops only after the restart has cleared its pipeline.
  // A store write already requested still runs under the restart (up to a
  // nine-cycle grant wait, six words and the commit), so we leave margin.
  localparam [TIMER_W-1:0] GATE_DELAY = 20'd32;

  // Every bundle requests initialization from reset
  localparam [`TRO_LINK_STATE_W-1:0] RESET_WORD = 1 << `TRO_LS_INIT;

  genvar gp;
  genvar gb;

  // Bundle-wide inputs to the path state machines
  wire [BUNDLES-1:0] wake_all;
  wire [BUNDLES-1:0] bundle_waking;
  wire [BUNDLES-1:0] requesting;
  wire [BUNDLES-1:0] answering;

  // Per-path results shared with the bundle logic
  wire [PATHS-1:0] in_down;
  wire [PATHS-1:0] in_waking;
  wire [PATHS-1:0] usable;
  wire [PATHS-1:0] restart_flag;
  wire [PATHS-1:0] pending;
  wire [PATHS-1:0] word_init;
  wire [PATHS-1:0] ctl_init_ack;
  wire [PATHS*`TRO_TX_STATE_W-1:0] own_tx_state;

  // Partner view from the link-state words
  wire [BUNDLES*`TRO_LINK_STATE_W-1:0] bundle_word;
  wire [BUNDLES*`TRO_POSITIONS-1:0] view_park;
  wire [BUNDLES*`TRO_POSITIONS*`TRO_TX_STATE_W-1:0] view_tx_state;
  wire [BUNDLES*`TRO_POSITIONS-1:0] view_restart;
  wire [BUNDLES*COUNT_W-1:0] newest;

  // Health, park and wake choices
  wire [PATHS-1:0] own_flag;
  wire [PATHS-1:0] over_down;
  wire [PATHS-1:0] timeouts_down;
  wire [PATHS-1:0] ack_event;
  wire [PATHS*H_W-1:0] health_value;
  wire [PATHS-1:0] in_draining;
  wire [PATHS-1:0] in_standby;
  wire [PATHS-1:0] path_view_park;
  wire [PATHS-1:0] drain_start;
  wire [PATHS-1:0] wake_one;
  wire [BUNDLES-1:0] wake_demand;
  wire [PATHS-1:0] park_flag;

  tro_pm_health #(
      .PATHS(PATHS)
  ) path_health (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_health_shift     (cfg_health_shift),
      .cfg_escalate_weight  (cfg_escalate_weight),
      .cfg_nak_weight       (cfg_nak_weight),
      .cfg_timeout_weight   (cfg_timeout_weight),
      .cfg_degrade_threshold(cfg_degrade_threshold),
      .cfg_recover_threshold(cfg_recover_threshold),
      .cfg_down_threshold   (cfg_down_threshold),
      .cfg_down_timeouts    (cfg_down_timeouts),
      .cfg_health_hold      (cfg_health_hold),
      .verdict_valid        (verdict_valid),
      .verdict_corrected    (verdict_corrected),
      .verdict_escalate     (verdict_escalate),
      .nak_event            (nak_event),
      .timeout_event        (timeout_event),
      .ack_event            (ack_event),
      .in_down              (in_down),
      .health               (health_value),
      .degraded             (own_flag),
      .over_down            (over_down),
      .timeouts_down        (timeouts_down)
  );

  tro_pm_park #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) bundle_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_path_enable  (cfg_path_enable),
      .cfg_path_bundle  (cfg_path_bundle),
      .cfg_path_position(cfg_path_position),
      .cfg_leader       (cfg_leader),
      .cfg_low_load     (cfg_low_load),
      .cfg_high_load    (cfg_high_load),
      .cfg_park_hold    (cfg_park_hold),
      .cfg_backlog_limit(cfg_backlog_limit),
      .grant_valid      (grant_valid),
      .grant_bundle     (grant_bundle),
      .backlog          (backlog),
      .usable           (usable),
      .draining         (in_draining),
      .standby          (in_standby),
      .waking           (in_waking),
      .view_park        (path_view_park),
      .health           (health_value),
      .drain_start      (drain_start),
      .wake_one         (wake_one),
      .wake_demand      (wake_demand),
      .load             (bundle_load)
  );

  // Newest receive-health report of each bundle
  reg [BUNDLES*`TRO_POSITIONS-1:0] report_reg;
  reg [BUNDLES*`TRO_POSITIONS-1:0] report_next;
  reg [BUNDLES*`TRO_POSITIONS-1:0] own_by_position;
  integer r;
  always @* begin
    report_next = report_reg;
    own_by_position = {(BUNDLES * `TRO_POSITIONS) {1'b0}};
    for (r = 0; r < PATHS; r = r + 1) begin
      if (rx_health_valid[r]) begin
        report_next[cfg_path_bundle[r*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]*`TRO_POSITIONS+:`TRO_POSITIONS] =
                    rx_health_in[r*`TRO_POSITIONS+:`TRO_POSITIONS];
      end
      if (cfg_path_enable[r]) begin
        own_by_position[{
          cfg_path_bundle[r*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W],
          cfg_path_position[r*`TRO_POSITION_W+:`TRO_POSITION_W]
        }] = own_flag[r];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      report_reg <= {(BUNDLES * `TRO_POSITIONS) {1'b0}};
    end else begin
      report_reg <= report_next;
    end
  end

  tro_pm_link_state #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) link_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_path_enable  (cfg_path_enable),
      .cfg_path_bundle  (cfg_path_bundle),
      .cfg_path_position(cfg_path_position),
      .own_park         (park_flag),
      .own_tx_state     (own_tx_state),
      .own_restart      (restart_flag),
      .own_init         (requesting),
      .word_out         (bundle_word),
      .ls_valid         (ls_valid),
      .ls_word          (ls_word),
      .requesting       (requesting),
      .credit_take      (credit_take),
      .partner_park     (view_park),
      .partner_tx_state (view_tx_state),
      .partner_restart  (view_restart),
      .newest           (newest)
  );

  generate
    for (gp = 0; gp < PATHS; gp = gp + 1) begin : path_control
      wire [`TRO_BUNDLE_ID_W-1:0] bundle = cfg_path_bundle[gp*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      wire [`TRO_POSITION_W-1:0] position = cfg_path_position[gp*`TRO_POSITION_W+:`TRO_POSITION_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TRO_SLOT_W-1:0] ctl = ctl_info_in[gp*`TRO_SLOT_W+:`TRO_SLOT_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`TRO_LINK_STATE_W-1:0] word = ls_word[gp*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W];
      wire view_index_restart = view_restart[{bundle, position}];
      wire view_index_park = view_park[{bundle, position}];
      wire [`TRO_TX_STATE_W-1:0] view_index_tx_state =
                view_tx_state[{bundle, position}*`TRO_TX_STATE_W+:`TRO_TX_STATE_W];
      wire [COUNT_W-1:0] bundle_newest = newest[bundle*COUNT_W+:COUNT_W];
      wire partner_flag = report_reg[{bundle, position}];
      wire flagged = own_flag[gp] || partner_flag;

      reg [`TRO_PSTATE_W-1:0] state_reg;
      reg [`TRO_PSTATE_W-1:0] state_next;
      reg pwr_req_reg;
      reg [TIMER_W-1:0] phase_timer_reg;
      reg [TIMER_W-1:0] power_timer_reg;
      reg fall_reported_reg;
      reg accepted_reg;
      reg acked_reg;
      reg wake_pending_reg;
      reg tx_epoch_reg;
      reg rx_epoch_reg;
      reg park_reg;
      reg drained_reg;
      reg [COUNT_W-1:0] drained_newest_reg;
      reg [GUARD_DRAINED_W-1:0] drained_time_reg;
      reg partner_parked_reg;

      // State decode
      wire down = state_reg == `TRO_PSTATE_DOWN;
      wire waking = state_reg == `TRO_PSTATE_WAKING;
      wire standby = state_reg == `TRO_PSTATE_STANDBY;
      wire draining = state_reg == `TRO_PSTATE_DRAINING;
      wire up = !down && !waking && !standby;
      wire [`TRO_PSTATE_W-1:0] usable_state = flagged ? `TRO_PSTATE_DEGRADED : `TRO_PSTATE_ACTIVE;

      // Timers
      wire holdoff_done = phase_timer_reg >= cfg_holdoff;
      wire wake_expired = waking && phase_timer_reg >= cfg_wake_timeout;
      wire power_expired = power_timer_reg >= cfg_power_timeout;
      wire rise_expired = pwr_req_reg && !phy_pwr_ack[gp] && power_expired;
      wire fall_expired = !pwr_req_reg && phy_pwr_ack[gp] && power_expired && !fall_reported_reg;

      // Receive silence. The timer counts locked cycles since lock or
      // since the last block that passed the hard flit check.
      reg [SILENCE_W-1:0] silence_reg;
      wire silence_expired = lock[gp] && silence_reg >= cfg_silence_limit;

      // Restart exchange
      wire ctl_restart_req = ctl_valid[gp] && ctl[`TRO_CTL_RESTART_REQ];
      wire ctl_restart_ack = ctl_valid[gp] && ctl[`TRO_CTL_RESTART_ACK];
      wire ctl_match = ctl[`TRO_CTL_BUNDLE] == bundle && ctl[`TRO_CTL_POSITION] == position;
      wire word_restart = ls_valid[gp] && word[position*`TRO_LS_PATH_W+`TRO_LS_RESTART];
      wire accept = waking && ctl_restart_req && ctl_match;
      wire mismatch = waking && ctl_restart_req && !ctl_match;
      wire seen_ack = waking && ctl_restart_ack;
      wire finish = waking && (accepted_reg || accept) && (acked_reg || seen_ack)
                && ls_valid[gp] && !word_restart && !mismatch;

      // Causes of DOWN from a powered state. The figure counts only
      // once the path is up, so a restarted path can recover its figure
      // on the control flits of its restart exchange.
      wire fault = !cfg_path_enable[gp] || lock_lost[gp] || rise_expired || mismatch
                || wake_expired || (up && word_restart) || (up && over_down[gp])
                || timeouts_down[gp] || silence_expired;

      // Drain and park
      wire [COUNT_W-1:0] newest_distance = bundle_newest - drained_newest_reg;
      wire newer_word = newest_distance != {COUNT_W{1'b0}} && !newest_distance[COUNT_W-1];
      wire partner_drained = view_index_park && view_index_tx_state == `TRO_TX_DRAINED;
      wire park_now = draining && drained_reg && partner_drained
                && (newer_word || drained_time_reg >= PARK_GUARD);
      wire drain_expired = phase_timer_reg >= cfg_drain_limit;
      wire drain_cancel = drain_expired || wake_demand[bundle] || wake_all[bundle]
                || wake_req[gp] || (partner_parked_reg && !view_index_park);
      wire empty_now = window_empty[gp] && entries_free[gp] && phase_timer_reg >= DRAIN_SETTLE;

      // A replay's wake request waits while another path of the bundle
      // is waking, because the scheduler asks for the next parked path
      // as soon as the first one leaves STANDBY
      wire wake_call = wake_all[bundle] || (wake_req[gp] && !bundle_waking[bundle])
                || wake_one[gp] || (standby && !view_index_park);

      // ACK seen for the path: a record of the current epoch whose base
      // is newer than the last base seen, while a PSN entry is open.
      // The last base follows every record, older ones too, because a
      // timeout or a flush can move the partner's base 64 or more at
      // once and a newest-only copy would then never catch up. A newer
      // record wins over an older one in the same cycle.
      reg [PSN_W-1:0] acked_base_reg;
      reg record_newer;
      reg record_moved;
      reg [PSN_W-1:0] newer_base;
      reg [PSN_W-1:0] moved_base;
      reg [PSN_W-1:0] record_distance;
      reg record_valid;
      /* verilator lint_off UNUSEDSIGNAL */
      reg [REC_W-1:0] record;
      /* verilator lint_on UNUSEDSIGNAL */
      integer q;
      integer k;
      always @* begin
        record_newer = 1'b0;
        record_moved = 1'b0;
        newer_base = acked_base_reg;
        moved_base = acked_base_reg;
        record_distance = {PSN_W{1'b0}};
        record_valid = 1'b0;
        record = {REC_W{1'b0}};
        for (q = PATHS - 1; q >= 0; q = q - 1) begin
          for (k = 0; k < `TRO_POSITIONS; k = k + 1) begin
            if (position == k[`TRO_POSITION_W-1:0]) begin
              record_valid = ack_valid[q*`TRO_POSITIONS+k];
              record = ack_rec[(q*`TRO_POSITIONS+k)*REC_W+:REC_W];
            end
          end
          record_distance = record[`TRO_REC_BASE] - acked_base_reg;
          if (record_valid
                        && cfg_path_bundle[q*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == bundle
                        && record[`TRO_REC_EPOCH] == tx_epoch_reg
                        && record_distance != {PSN_W{1'b0}}) begin
            record_moved = 1'b1;
            moved_base   = record[`TRO_REC_BASE];
            if (!record_distance[PSN_W-1]) begin
              record_newer = 1'b1;
              newer_base   = record[`TRO_REC_BASE];
            end
          end
        end
      end

      wire wake_start = (wake_pending_reg || wake_call) && !phy_pwr_ack[gp];

      always @* begin
        state_next = state_reg;
        case (state_reg)
          `TRO_PSTATE_DOWN: begin
            if (cfg_path_enable[gp] && !phy_pwr_ack[gp] && holdoff_done && !pending[gp]) begin
              state_next = `TRO_PSTATE_WAKING;
            end
          end
          `TRO_PSTATE_WAKING: begin
            if (fault) begin
              state_next = `TRO_PSTATE_DOWN;
            end else if (finish) begin
              state_next = usable_state;
            end
          end
          `TRO_PSTATE_DRAINING: begin
            if (fault) begin
              state_next = `TRO_PSTATE_DOWN;
            end else if (park_now) begin
              state_next = `TRO_PSTATE_STANDBY;
            end else if (drain_cancel) begin
              state_next = usable_state;
            end
          end
          `TRO_PSTATE_STANDBY: begin
            if (!cfg_path_enable[gp]) begin
              state_next = `TRO_PSTATE_DOWN;
            end else if (wake_start) begin
              state_next = `TRO_PSTATE_WAKING;
            end
          end
          default: begin
            if (fault) begin
              state_next = `TRO_PSTATE_DOWN;
            end else if (drain_start[gp]) begin
              state_next = `TRO_PSTATE_DRAINING;
            end else begin
              state_next = usable_state;
            end
          end
        endcase
      end

      wire next_down = state_next == `TRO_PSTATE_DOWN;
      wire next_waking = state_next == `TRO_PSTATE_WAKING;
      wire next_standby = state_next == `TRO_PSTATE_STANDBY;
      wire next_active = state_next == `TRO_PSTATE_ACTIVE;
      wire next_degraded = state_next == `TRO_PSTATE_DEGRADED;
      wire next_draining = state_next == `TRO_PSTATE_DRAINING;
      wire next_drained = next_draining && (drained_reg || empty_now);
      wire next_powered = !next_down && !next_standby;
      wire next_accepted = next_powered && (accepted_reg || accept);
      wire next_acked = next_powered && (acked_reg || seen_ack);

      reg [`TRO_TX_STATE_W-1:0] tx_state_next;
      always @* begin
        case (state_next)
          `TRO_PSTATE_ACTIVE, `TRO_PSTATE_DEGRADED: tx_state_next = `TRO_TX_UP;
          `TRO_PSTATE_DRAINING: tx_state_next = next_drained ? `TRO_TX_DRAINED : `TRO_TX_DRAINING;
          `TRO_PSTATE_STANDBY: tx_state_next = `TRO_TX_DRAINED;
          default: tx_state_next = `TRO_TX_DOWN;
        endcase
      end

      // Registered path control
      reg usable_reg;
      reg standby_reg;
      reg restart_reg;
      reg down_reg;
      reg tx_enable_reg;
      reg restart_req_reg;
      reg credit_load_reg;
      reg clock_enable_reg;
      reg [`TRO_WEIGHT_W-1:0] weight_reg;
      reg [`TRO_TX_STATE_W-1:0] tx_state_reg;
      reg [`TRO_TX_STATE_W-1:0] partner_tx_state_reg;
      reg partner_park_reg;
      reg [`TRO_LINK_STATE_W-1:0] word_out_reg;
      reg [INFO_W-1:0] info_reg;
      reg ev_down_reg;
      reg ev_mismatch_reg;
      reg ev_power_timeout_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg <= `TRO_PSTATE_DOWN;
          pwr_req_reg <= 1'b0;
          phase_timer_reg <= {TIMER_W{1'b0}};
          power_timer_reg <= {TIMER_W{1'b0}};
          fall_reported_reg <= 1'b0;
          silence_reg <= {SILENCE_W{1'b0}};
          accepted_reg <= 1'b0;
          acked_reg <= 1'b0;
          wake_pending_reg <= 1'b0;
          tx_epoch_reg <= 1'b0;
          rx_epoch_reg <= 1'b0;
          park_reg <= 1'b0;
          drained_reg <= 1'b0;
          drained_newest_reg <= {COUNT_W{1'b0}};
          drained_time_reg <= {GUARD_DRAINED_W{1'b0}};
          partner_parked_reg <= 1'b0;
          usable_reg <= 1'b0;
          standby_reg <= 1'b0;
          restart_reg <= 1'b1;
          acked_base_reg <= {PSN_W{1'b0}};
          down_reg <= 1'b1;
          tx_enable_reg <= 1'b0;
          restart_req_reg <= 1'b0;
          credit_load_reg <= 1'b0;
          clock_enable_reg <= 1'b1;
          weight_reg <= {`TRO_WEIGHT_W{1'b0}};
          tx_state_reg <= `TRO_TX_DOWN;
          partner_tx_state_reg <= `TRO_TX_DOWN;
          partner_park_reg <= 1'b0;
          word_out_reg <= RESET_WORD;
          info_reg <= {INFO_W{1'b0}};
          ev_down_reg <= 1'b0;
          ev_mismatch_reg <= 1'b0;
          ev_power_timeout_reg <= 1'b0;
        end else begin
          state_reg   <= state_next;
          pwr_req_reg <= next_powered;

          // Time in the current state, saturating
          if (state_next != state_reg) begin
            phase_timer_reg <= {TIMER_W{1'b0}};
          end else if (~&phase_timer_reg) begin
            phase_timer_reg <= phase_timer_reg + 1'b1;
          end

          // Time the acknowledgment has disagreed with the request
          if (pwr_req_reg == phy_pwr_ack[gp]) begin
            power_timer_reg   <= {TIMER_W{1'b0}};
            fall_reported_reg <= 1'b0;
          end else begin
            if (~&power_timer_reg) begin
              power_timer_reg <= power_timer_reg + 1'b1;
            end
            if (fall_expired) begin
              fall_reported_reg <= 1'b1;
            end
          end

          if (!lock[gp] || ls_valid[gp]) begin
            silence_reg <= {SILENCE_W{1'b0}};
          end else if (!silence_expired) begin
            silence_reg <= silence_reg + 1'b1;
          end

          accepted_reg <= next_accepted;
          acked_reg <= next_acked;
          wake_pending_reg <= next_standby && standby && (wake_pending_reg || wake_call);

          // Park intent from the start of a drain until the path
          // leaves DRAINING or STANDBY
          park_reg <= next_draining || (next_standby && park_reg);
          drained_reg <= next_drained;
          if (next_drained && !drained_reg) begin
            drained_newest_reg <= bundle_newest;
          end
          if (!next_drained) begin
            drained_time_reg <= {GUARD_DRAINED_W{1'b0}};
          end else if (~&drained_time_reg) begin
            drained_time_reg <= drained_time_reg + 1'b1;
          end
          partner_parked_reg <= next_draining && (partner_parked_reg || view_index_park);

          if (next_waking && !waking) begin
            tx_epoch_reg <= !tx_epoch_reg;
          end
          if (accept) begin
            rx_epoch_reg <= ctl[`TRO_CTL_EPOCH];
          end

          usable_reg  <= next_active || next_degraded;
          standby_reg <= next_standby;
          restart_reg <= !next_powered;

          // PSNs start again from zero after a restart
          if (restart_reg) begin
            acked_base_reg <= {PSN_W{1'b0}};
          end else if (record_newer) begin
            acked_base_reg <= newer_base;
          end else if (record_moved) begin
            acked_base_reg <= moved_base;
          end

          down_reg <= next_down;
          tx_enable_reg <= next_powered && phy_pwr_ack[gp];
          restart_req_reg <= next_waking && !next_acked;
          credit_load_reg <= ctl_valid[gp] && ctl[`TRO_CTL_INIT_ACK] && requesting[bundle];
          clock_enable_reg <= !(next_standby && standby && phase_timer_reg >= GATE_DELAY
                        && !pending[gp]);
          if (next_active) begin
            weight_reg <= cfg_weight_active;
          end else if (next_degraded) begin
            weight_reg <= cfg_weight_degraded;
          end else begin
            weight_reg <= {`TRO_WEIGHT_W{1'b0}};
          end
          tx_state_reg <= tx_state_next;
          partner_tx_state_reg <= view_tx_state[{bundle, position}*`TRO_TX_STATE_W+:`TRO_TX_STATE_W];
          partner_park_reg <= view_park[{bundle, position}];
          word_out_reg <= bundle_word[bundle*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W];
          info_reg <= {INFO_W{1'b0}};
          info_reg[`TRO_CTL_BUNDLE] <= bundle;
          info_reg[`TRO_CTL_POSITION] <= position;
          info_reg[`TRO_CTL_RESTART_REQ] <= next_waking && !next_acked;
          info_reg[`TRO_CTL_RESTART_ACK] <= next_accepted && (next_waking || view_index_restart);
          info_reg[`TRO_CTL_INIT_REQ] <= requesting[bundle];
          info_reg[`TRO_CTL_INIT_ACK] <= answering[bundle];
          info_reg[`TRO_CTL_EPOCH] <= (next_waking && !waking) ? !tx_epoch_reg : tx_epoch_reg;
          ev_down_reg <= next_down && !down;
          ev_mismatch_reg <= mismatch;
          ev_power_timeout_reg <= (rise_expired && !down) || fall_expired;
        end
      end

      assign in_down[gp] = down;
      assign ack_event[gp] = record_newer && !restart_reg && !window_empty[gp];
      assign in_waking[gp] = waking;
      assign usable[gp] = usable_reg;
      assign restart_flag[gp] = restart_req_reg;
      assign pending[gp] = pending_count[gp*3+:3] != 3'd0;
      assign word_init[gp] = word[`TRO_LS_INIT];
      assign ctl_init_ack[gp] = ctl[`TRO_CTL_INIT_ACK];
      assign own_tx_state[gp*`TRO_TX_STATE_W+:`TRO_TX_STATE_W] = tx_state_reg;
      assign in_draining[gp] = draining;
      assign in_standby[gp] = standby;
      assign path_view_park[gp] = view_index_park;
      assign park_flag[gp] = park_reg;

      // Outputs
      // The request is a block output, low from the moment rst_n falls
      assign phy_pwr_req[gp] = rst_n && pwr_req_reg;
      assign path_state[gp*`TRO_PSTATE_W+:`TRO_PSTATE_W] = state_reg;
      assign path_weight[gp*`TRO_WEIGHT_W+:`TRO_WEIGHT_W] = weight_reg;
      assign path_usable[gp] = usable_reg;
      assign path_standby[gp] = standby_reg;
      assign path_restart[gp] = restart_reg;
      assign path_down[gp] = down_reg;
      assign tx_enable[gp] = tx_enable_reg;
      assign tx_epoch[gp] = tx_epoch_reg;
      assign rx_enable[gp] = accepted_reg;
      assign rx_epoch[gp] = rx_epoch_reg;
      assign credit_load[gp] = credit_load_reg;
      // The slice clock runs through every reset
      assign slice_clock_enable[gp] = clock_enable_reg || !rst_n;
      assign ls_word_out[gp*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W] = word_out_reg;
      assign ctl_info_out[gp*`TRO_SLOT_W+:`TRO_SLOT_W] = {
        {(`TRO_SLOT_W - INFO_W) {1'b0}}, info_reg
      };
      assign tx_state[gp*`TRO_TX_STATE_W+:`TRO_TX_STATE_W] = tx_state_reg;
      assign partner_tx_state[gp*`TRO_TX_STATE_W+:`TRO_TX_STATE_W] = partner_tx_state_reg;
      assign partner_park[gp] = partner_park_reg;
      assign ev_down[gp] = ev_down_reg;
      assign park[gp] = park_reg;
      assign own_degraded[gp] = own_flag[gp];
      assign partner_degraded[gp] = partner_flag;
      assign health[gp*H_W+:H_W] = health_value[gp*H_W+:H_W];
      assign ev_mismatch[gp] = ev_mismatch_reg;
      assign ev_power_timeout[gp] = ev_power_timeout_reg;
    end
  endgenerate

  // Bundle initialization, timeout and wake
  generate
    for (gb = 0; gb < BUNDLES; gb = gb + 1) begin : bundle_control
      reg [PATHS-1:0] member;
      integer i;
      always @* begin
        for (i = 0; i < PATHS; i = i + 1) begin
          member[i] = cfg_path_bundle[i*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == gb;
        end
      end

      wire any_enabled = |(member & cfg_path_enable);
      wire any_usable = |(member & usable);
      wire any_waking = |(member & in_waking);
      wire all_down = &(~member | in_down);
      wire any_pending = |(member & pending);
      wire init_seen = |(member & ls_valid & word_init);
      wire clear_seen = |(member & ls_valid & ~word_init);
      wire init_ack_seen = |(member & ctl_valid & ctl_init_ack);

      reg requesting_reg;
      reg answering_reg;
      reg [GUARD_W-1:0] guard_reg;
      reg [BUNDLE_TIMER_W-1:0] timer_reg;
      reg timed_out_reg;
      reg usable_before_reg;
      reg init_reg;
      reg flush_reg;
      reg enabled_reg;

      wire guarded = guard_reg != {GUARD_W{1'b0}};
      wire initialize = init_seen && !answering_reg && !guarded && !any_pending;
      wire answer_end = answering_reg && !initialize && (clear_seen || all_down);
      wire timeout = !any_usable && !any_waking && !timed_out_reg
                && timer_reg >= cfg_bundle_timeout;

      always @(posedge clk) begin
        if (!rst_n) begin
          requesting_reg <= 1'b1;
          answering_reg <= 1'b0;
          guard_reg <= {GUARD_W{1'b0}};
          timer_reg <= {BUNDLE_TIMER_W{1'b0}};
          timed_out_reg <= 1'b0;
          usable_before_reg <= 1'b0;
          init_reg <= 1'b0;
          flush_reg <= 1'b0;
          enabled_reg <= 1'b0;
        end else begin
          if (timeout) begin
            requesting_reg <= 1'b1;
          end else if (init_ack_seen) begin
            requesting_reg <= 1'b0;
          end

          if (initialize) begin
            answering_reg <= 1'b1;
          end else if (answer_end) begin
            answering_reg <= 1'b0;
          end

          // The guard runs only after answering ends on a flit
          if (answer_end && clear_seen) begin
            guard_reg <= GUARD_CYCLES[GUARD_W-1:0];
          end else if (guarded) begin
            guard_reg <= guard_reg - 1'b1;
          end

          // Bundle timer pauses while a path is waking
          if (any_usable) begin
            timer_reg <= {BUNDLE_TIMER_W{1'b0}};
            timed_out_reg <= 1'b0;
          end else if (!any_waking) begin
            if (timeout) begin
              timed_out_reg <= 1'b1;
            end
            if (~&timer_reg) begin
              timer_reg <= timer_reg + 1'b1;
            end
          end

          usable_before_reg <= any_usable;
          // A timeout initializes the bundle locally one cycle after
          // its flush, so the flush counts the output queues first
          init_reg <= initialize || flush_reg;
          flush_reg <= timeout;
          enabled_reg <= any_enabled;
        end
      end

      // A bundle that loses its last usable path wakes every parked one
      assign wake_all[gb] = usable_before_reg && !any_usable;
      assign bundle_waking[gb] = any_waking;

      assign requesting[gb] = requesting_reg;
      assign answering[gb] = answering_reg;

      // The flit that ends answering is kept as data, so running shows
      // in the cycle link receive offers it, ahead of the registers
      assign bundle_running[gb] = !requesting_reg && (!answering_reg || answer_end);

      assign bundle_usable[gb] = enabled_reg;
      assign bundle_requesting[gb] = requesting_reg;
      assign bundle_answering[gb] = answering_reg;
      assign bundle_init[gb] = init_reg;
      assign bundle_flush[gb] = flush_reg;
    end
  endgenerate

  // Usable and parked positions per bundle
  reg [BUNDLES*`TRO_POSITIONS-1:0] usable_positions_reg;
  reg [BUNDLES*`TRO_POSITIONS-1:0] parked_positions_reg;
  reg [BUNDLES*`TRO_POSITIONS-1:0] usable_positions_next;
  reg [BUNDLES*`TRO_POSITIONS-1:0] parked_positions_next;
  integer p;
  always @* begin
    usable_positions_next = {(BUNDLES * `TRO_POSITIONS) {1'b0}};
    parked_positions_next = {(BUNDLES * `TRO_POSITIONS) {1'b0}};
    for (p = 0; p < PATHS; p = p + 1) begin
      if (cfg_path_enable[p]) begin
        usable_positions_next[{
          cfg_path_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W],
          cfg_path_position[p*`TRO_POSITION_W+:`TRO_POSITION_W]
        }] = usable[p];
        parked_positions_next[{
          cfg_path_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W],
          cfg_path_position[p*`TRO_POSITION_W+:`TRO_POSITION_W]
        }] = path_standby[p];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      usable_positions_reg <= {(BUNDLES * `TRO_POSITIONS) {1'b0}};
      parked_positions_reg <= {(BUNDLES * `TRO_POSITIONS) {1'b0}};
    end else begin
      usable_positions_reg <= usable_positions_next;
      parked_positions_reg <= parked_positions_next;
    end
  end

  assign bundle_usable_positions = usable_positions_reg;
  assign bundle_parked = parked_positions_reg;

  // Receive-health report sent on every path of a bundle
  reg [PATHS*`TRO_POSITIONS-1:0] rx_health_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_health_reg <= {(PATHS * `TRO_POSITIONS) {1'b0}};
    end else begin
      for (r = 0; r < PATHS; r = r + 1) begin
        rx_health_reg[r*`TRO_POSITIONS+:`TRO_POSITIONS] <= own_by_position[
                    cfg_path_bundle[r*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]*`TRO_POSITIONS+:`TRO_POSITIONS];
      end
    end
  end

  assign rx_health_out = rx_health_reg;

endmodule

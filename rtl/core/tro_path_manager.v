`include "tro_defs.vh"

// Path manager. Each path leaves DOWN after the hold-off through the PHY
// power handshake, then lane lock and the restart exchange on control flits
// take it from WAKING to ACTIVE or DEGRADED. A usable path drains when its
// bundle consolidates, and parks in STANDBY once both ends show it drained.
// The path state machines live here, and tro_pm_restart, tro_pm_bundle,
// tro_pm_link_state, tro_pm_health and tro_pm_park hold the rest.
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
    input wire [   PATHS*`TRO_POSITIONS-1:0] ctl_rec_valid,

    // Drain status from the paths
    input wire [  PATHS-1:0] window_empty,
    input wire [  PATHS-1:0] entries_free,
    input wire [PATHS*3-1:0] pending_count,

    // Credits zeroed in the flit store after an initialization
    input wire [BUNDLES-1:0] credit_cleared,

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
  localparam INFO_W = `TRO_CTL_EPOCH + 1;
  localparam COUNT_W = `TRO_LS_COUNTER_W;
  localparam H_W = `TRO_HEALTH_W;
  localparam PSN_W = `TRO_PSN_W;
  localparam REC_W = `TRO_REC_W;
  localparam SELECT_W = PATHS * `TRO_POSITIONS;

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

  // Bundle-wide inputs to the path state machines
  wire [BUNDLES-1:0] wake_all;
  wire [BUNDLES-1:0] bundle_waking;
  wire [BUNDLES-1:0] requesting;
  wire [BUNDLES-1:0] answering;
  wire [BUNDLES-1:0] answer_ready;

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
  wire [PATHS-1:0] partner_flags;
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

  // Registered copy of every path's bundle and position. Software changes
  // them only while the path is DOWN, so the copy is never late for a path
  // that is up, and it keeps the configuration decode off the state
  // machines. Outputs registered here follow the configuration itself.
  reg [PATHS*`TRO_BUNDLE_ID_W-1:0] path_bundle_reg;
  reg [PATHS*`TRO_POSITION_W-1:0] path_position_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      path_bundle_reg   <= {(PATHS * `TRO_BUNDLE_ID_W) {1'b0}};
      path_position_reg <= {(PATHS * `TRO_POSITION_W) {1'b0}};
    end else begin
      path_bundle_reg   <= cfg_path_bundle;
      path_position_reg <= cfg_path_position;
    end
  end

  // Copies of the bundle and position, one per group of readers, so that
  // each drives a few tens of loads at most. Synthesis joins registers that
  // are equal from reset on, so every copy carries keep.
  (* keep *)reg [PATHS*`TRO_BUNDLE_ID_W-1:0] health_bundle_reg;
  (* keep *)reg [ PATHS*`TRO_POSITION_W-1:0] health_position_reg;
  (* keep *)reg [PATHS*`TRO_BUNDLE_ID_W-1:0] park_bundle_reg;
  (* keep *)reg [ PATHS*`TRO_POSITION_W-1:0] park_position_reg;
  (* keep *)reg [PATHS*`TRO_BUNDLE_ID_W-1:0] link_bundle_reg;
  (* keep *)reg [ PATHS*`TRO_POSITION_W-1:0] link_position_reg;
  (* keep *)reg [PATHS*`TRO_BUNDLE_ID_W-1:0] control_bundle_reg;
  (* keep *)reg [ PATHS*`TRO_POSITION_W-1:0] control_position_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      health_bundle_reg    <= {(PATHS * `TRO_BUNDLE_ID_W) {1'b0}};
      health_position_reg  <= {(PATHS * `TRO_POSITION_W) {1'b0}};
      park_bundle_reg      <= {(PATHS * `TRO_BUNDLE_ID_W) {1'b0}};
      park_position_reg    <= {(PATHS * `TRO_POSITION_W) {1'b0}};
      link_bundle_reg      <= {(PATHS * `TRO_BUNDLE_ID_W) {1'b0}};
      link_position_reg    <= {(PATHS * `TRO_POSITION_W) {1'b0}};
      control_bundle_reg   <= {(PATHS * `TRO_BUNDLE_ID_W) {1'b0}};
      control_position_reg <= {(PATHS * `TRO_POSITION_W) {1'b0}};
    end else begin
      health_bundle_reg    <= cfg_path_bundle;
      health_position_reg  <= cfg_path_position;
      park_bundle_reg      <= cfg_path_bundle;
      park_position_reg    <= cfg_path_position;
      link_bundle_reg      <= cfg_path_bundle;
      link_position_reg    <= cfg_path_position;
      control_bundle_reg   <= cfg_path_bundle;
      control_position_reg <= cfg_path_position;
    end
  end

  // ACK record select of each path, decoded from the configuration a cycle
  // ahead so that it equals the decode of the registered copy. Bit
  // q*POSITIONS+k is set when path q shares the path's bundle and k is the
  // path's position, so each bit drives the read of one record only.
  function [PATHS*SELECT_W-1:0] record_select;
    input [PATHS*`TRO_BUNDLE_ID_W-1:0] bundles;
    input [PATHS*`TRO_POSITION_W-1:0] positions;
    integer i;
    integer j;
    integer m;
    begin
      record_select = {(PATHS * SELECT_W) {1'b0}};
      for (i = 0; i < PATHS; i = i + 1) begin
        for (j = 0; j < PATHS; j = j + 1) begin
          for (m = 0; m < `TRO_POSITIONS; m = m + 1) begin
            record_select[(i*PATHS+j)*`TRO_POSITIONS+m] =
                bundles[j*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]
                == bundles[i*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]
                && positions[i*`TRO_POSITION_W+:`TRO_POSITION_W] == m[`TRO_POSITION_W-1:0];
          end
        end
      end
    end
  endfunction

  (* keep *) reg [PATHS*SELECT_W-1:0] record_select_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      record_select_reg <=
          record_select({(PATHS * `TRO_BUNDLE_ID_W) {1'b0}}, {(PATHS * `TRO_POSITION_W) {1'b0}});
    end else begin
      record_select_reg <= record_select(cfg_path_bundle, cfg_path_position);
    end
  end

  // Paths of each bundle, decoded a cycle ahead for the bundle sums of park
  // and bundle control, one copy each
  function [BUNDLES*PATHS-1:0] bundle_members;
    input [PATHS*`TRO_BUNDLE_ID_W-1:0] bundles;
    integer i;
    integer j;
    begin
      bundle_members = {(BUNDLES * PATHS) {1'b0}};
      for (i = 0; i < BUNDLES; i = i + 1) begin
        for (j = 0; j < PATHS; j = j + 1) begin
          bundle_members[i*PATHS+j] =
              bundles[j*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == i[`TRO_BUNDLE_ID_W-1:0];
        end
      end
    end
  endfunction

  (* keep *)reg [BUNDLES*PATHS-1:0] park_member_reg;
  (* keep *)reg [BUNDLES*PATHS-1:0] control_member_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      park_member_reg    <= bundle_members({(PATHS * `TRO_BUNDLE_ID_W) {1'b0}});
      control_member_reg <= bundle_members({(PATHS * `TRO_BUNDLE_ID_W) {1'b0}});
    end else begin
      park_member_reg    <= bundle_members(cfg_path_bundle);
      control_member_reg <= bundle_members(cfg_path_bundle);
    end
  end

  // Registered copy of the time limits, so that their compares start from
  // a register. A new limit thus applies one cycle after the write. Until
  // the first copy after reset they read as the largest value, which only
  // delays a limit of zero by that cycle.
  reg [19:0] power_timeout_reg;
  reg [19:0] wake_timeout_reg;
  reg [19:0] holdoff_reg;
  reg [19:0] drain_limit_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      power_timeout_reg <= {20{1'b1}};
      wake_timeout_reg  <= {20{1'b1}};
      holdoff_reg       <= {20{1'b1}};
      drain_limit_reg   <= {20{1'b1}};
    end else begin
      power_timeout_reg <= cfg_power_timeout;
      wake_timeout_reg  <= cfg_wake_timeout;
      holdoff_reg       <= cfg_holdoff;
      drain_limit_reg   <= cfg_drain_limit;
    end
  end

  tro_pm_health #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) path_health (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_path_enable      (cfg_path_enable),
      .cfg_path_bundle      (health_bundle_reg),
      .cfg_path_position    (health_position_reg),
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
      .rx_health_valid      (rx_health_valid),
      .rx_health_in         (rx_health_in),
      .ack_event            (ack_event),
      .in_down              (in_down),
      .health               (health_value),
      .degraded             (own_flag),
      .partner_degraded     (partner_flags),
      .rx_health_out        (rx_health_out),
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
      .cfg_path_bundle  (park_bundle_reg),
      .cfg_path_position(park_position_reg),
      .bundle_member    (park_member_reg),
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

  tro_pm_link_state #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) link_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_path_enable (cfg_path_enable),
      .path_bundle     (link_bundle_reg),
      .path_position   (link_position_reg),
      .own_park        (park_flag),
      .own_tx_state    (own_tx_state),
      .own_restart     (restart_flag),
      .own_init        (requesting),
      .word_out        (bundle_word),
      .ls_valid        (ls_valid),
      .ls_word         (ls_word),
      .requesting      (requesting),
      .credit_take     (credit_take),
      .partner_park    (view_park),
      .partner_tx_state(view_tx_state),
      .partner_restart (view_restart),
      .newest          (newest)
  );

  generate
    for (gp = 0; gp < PATHS; gp = gp + 1) begin : path_control
      wire [`TRO_BUNDLE_ID_W-1:0] bundle = control_bundle_reg[gp*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      wire [`TRO_POSITION_W-1:0] position =
          control_position_reg[gp*`TRO_POSITION_W+:`TRO_POSITION_W];
      wire [SELECT_W-1:0] select = record_select_reg[gp*SELECT_W+:SELECT_W];
      wire [`TRO_BUNDLE_ID_W-1:0] cfg_bundle = cfg_path_bundle[gp*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      wire [`TRO_POSITION_W-1:0] cfg_position = cfg_path_position[gp*`TRO_POSITION_W+:`TRO_POSITION_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TRO_SLOT_W-1:0] ctl = ctl_info_in[gp*`TRO_SLOT_W+:`TRO_SLOT_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`TRO_LINK_STATE_W-1:0] word = ls_word[gp*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W];
      wire view_index_restart = view_restart[{bundle, position}];
      wire view_index_park = view_park[{bundle, position}];
      wire [`TRO_TX_STATE_W-1:0] view_index_tx_state =
                view_tx_state[{bundle, position}*`TRO_TX_STATE_W+:`TRO_TX_STATE_W];
      wire [COUNT_W-1:0] bundle_newest = newest[bundle*COUNT_W+:COUNT_W];
      wire partner_flag = partner_flags[gp];
      wire flagged = own_flag[gp] || partner_flag;

      reg [`TRO_PSTATE_W-1:0] state_reg;
      reg [`TRO_PSTATE_W-1:0] state_next;
      reg [TIMER_W-1:0] phase_timer_reg;
      reg wake_pending_reg;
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
      wire holdoff_done = phase_timer_reg >= holdoff_reg;
      wire wake_expired = waking && phase_timer_reg >= wake_timeout_reg;

      // Power handshake, restart exchange and receive silence
      wire rise_expired;
      wire silence_expired;
      wire word_restart;
      wire mismatch;
      wire finish;
      wire next_powered;
      wire next_waking;
      wire tx_epoch_now;
      wire restart_req_now;
      wire restart_ack_now;

      // Record of this path's position in its own control flit
      reg ctl_record_valid;
      reg ctl_record_epoch;
      integer r;
      always @* begin
        ctl_record_valid = 1'b0;
        ctl_record_epoch = 1'b0;
        for (r = 0; r < `TRO_POSITIONS; r = r + 1) begin
          if (select[gp*`TRO_POSITIONS+r]) begin
            ctl_record_valid = ctl_rec_valid[gp*`TRO_POSITIONS+r];
            ctl_record_epoch = ack_rec[(gp*`TRO_POSITIONS+r)*REC_W+`TRO_REC_EPOCH];
          end
        end
      end

      tro_pm_restart restart (
          .clk              (clk),
          .rst_n            (rst_n),
          .cfg_power_timeout(power_timeout_reg),
          .cfg_silence_limit(cfg_silence_limit),
          .bundle           (bundle),
          .position         (position),
          .down             (down),
          .waking           (waking),
          .next_powered     (next_powered),
          .next_waking      (next_waking),
          .phy_pwr_req      (phy_pwr_req[gp]),
          .phy_pwr_ack      (phy_pwr_ack[gp]),
          .lock             (lock[gp]),
          .ls_valid         (ls_valid[gp]),
          .ls_word          (word),
          .ctl_valid        (ctl_valid[gp]),
          .ctl_info         (ctl),
          .ctl_record_valid (ctl_record_valid),
          .ctl_record_epoch (ctl_record_epoch),
          .view_restart     (view_index_restart),
          .rise_expired     (rise_expired),
          .silence_expired  (silence_expired),
          .word_restart     (word_restart),
          .mismatch         (mismatch),
          .finish           (finish),
          .tx_enable        (tx_enable[gp]),
          .tx_epoch         (tx_epoch_now),
          .rx_enable        (rx_enable[gp]),
          .rx_epoch         (rx_epoch[gp]),
          .restart_req      (restart_req_now),
          .restart_ack      (restart_ack_now),
          .ev_mismatch      (ev_mismatch[gp]),
          .ev_power_timeout (ev_power_timeout[gp])
      );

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
      wire drain_expired = phase_timer_reg >= drain_limit_reg;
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
        for (q = PATHS - 1; q >= 0; q = q - 1) begin
          record_valid = 1'b0;
          record = {REC_W{1'b0}};
          for (k = 0; k < `TRO_POSITIONS; k = k + 1) begin
            record_valid = record_valid
                || (select[q*`TRO_POSITIONS+k] && ack_valid[q*`TRO_POSITIONS+k]);
            record = record
                | ({REC_W{select[q*`TRO_POSITIONS+k]}} & ack_rec[(q*`TRO_POSITIONS+k)*REC_W+:REC_W]);
          end
          record_distance = record[`TRO_REC_BASE] - acked_base_reg;
          if (record_valid && record[`TRO_REC_EPOCH] == tx_epoch_now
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
      assign next_waking = state_next == `TRO_PSTATE_WAKING;
      wire next_standby = state_next == `TRO_PSTATE_STANDBY;
      wire next_active = state_next == `TRO_PSTATE_ACTIVE;
      wire next_degraded = state_next == `TRO_PSTATE_DEGRADED;
      wire next_draining = state_next == `TRO_PSTATE_DRAINING;
      wire next_drained = next_draining && (drained_reg || empty_now);
      assign next_powered = !next_down && !next_standby;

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
      reg credit_load_reg;
      reg clock_enable_reg;
      reg [`TRO_WEIGHT_W-1:0] weight_reg;
      reg [`TRO_TX_STATE_W-1:0] tx_state_reg;
      reg [`TRO_TX_STATE_W-1:0] partner_tx_state_reg;
      reg partner_park_reg;
      reg [`TRO_LINK_STATE_W-1:0] word_out_reg;
      reg [`TRO_BUNDLE_ID_W-1:0] info_bundle_reg;
      reg [`TRO_POSITION_W-1:0] info_position_reg;
      reg init_req_reg;
      reg init_ack_reg;
      reg ev_down_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg <= `TRO_PSTATE_DOWN;
          phase_timer_reg <= {TIMER_W{1'b0}};
          wake_pending_reg <= 1'b0;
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
          credit_load_reg <= 1'b0;
          clock_enable_reg <= 1'b1;
          weight_reg <= {`TRO_WEIGHT_W{1'b0}};
          tx_state_reg <= `TRO_TX_DOWN;
          partner_tx_state_reg <= `TRO_TX_DOWN;
          partner_park_reg <= 1'b0;
          word_out_reg <= RESET_WORD;
          info_bundle_reg <= {`TRO_BUNDLE_ID_W{1'b0}};
          info_position_reg <= {`TRO_POSITION_W{1'b0}};
          init_req_reg <= 1'b0;
          init_ack_reg <= 1'b0;
          ev_down_reg <= 1'b0;
        end else begin
          state_reg <= state_next;

          // Time in the current state, saturating
          if (state_next != state_reg) begin
            phase_timer_reg <= {TIMER_W{1'b0}};
          end else if (~&phase_timer_reg) begin
            phase_timer_reg <= phase_timer_reg + 1'b1;
          end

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

          usable_reg <= next_active || next_degraded;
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
          credit_load_reg <= ctl_valid[gp] && ctl[`TRO_CTL_INIT_ACK] && requesting[cfg_bundle];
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
          partner_tx_state_reg <=
              view_tx_state[{cfg_bundle, cfg_position}*`TRO_TX_STATE_W+:`TRO_TX_STATE_W];
          partner_park_reg <= view_park[{cfg_bundle, cfg_position}];
          word_out_reg <= bundle_word[cfg_bundle*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W];
          info_bundle_reg <= cfg_bundle;
          info_position_reg <= cfg_position;
          init_req_reg <= requesting[cfg_bundle];
          init_ack_reg <= answer_ready[cfg_bundle];
          ev_down_reg <= next_down && !down;
        end
      end

      // Control info sent on the path
      reg [INFO_W-1:0] info;
      always @* begin
        info = {INFO_W{1'b0}};
        info[`TRO_CTL_BUNDLE] = info_bundle_reg;
        info[`TRO_CTL_POSITION] = info_position_reg;
        info[`TRO_CTL_RESTART_REQ] = restart_req_now;
        info[`TRO_CTL_RESTART_ACK] = restart_ack_now;
        info[`TRO_CTL_INIT_REQ] = init_req_reg;
        info[`TRO_CTL_INIT_ACK] = init_ack_reg;
        info[`TRO_CTL_EPOCH] = tx_epoch_now;
      end

      assign in_down[gp] = down;
      assign ack_event[gp] = record_newer && !restart_reg && !window_empty[gp];
      assign in_waking[gp] = waking;
      assign usable[gp] = usable_reg;
      assign restart_flag[gp] = restart_req_now;
      assign pending[gp] = pending_count[gp*3+:3] != 3'd0;
      assign word_init[gp] = word[`TRO_LS_INIT];
      assign ctl_init_ack[gp] = ctl[`TRO_CTL_INIT_ACK];
      assign own_tx_state[gp*`TRO_TX_STATE_W+:`TRO_TX_STATE_W] = tx_state_reg;
      assign in_draining[gp] = draining;
      assign in_standby[gp] = standby;
      assign path_view_park[gp] = view_index_park;
      assign park_flag[gp] = park_reg;

      // Outputs
      assign path_state[gp*`TRO_PSTATE_W+:`TRO_PSTATE_W] = state_reg;
      assign path_weight[gp*`TRO_WEIGHT_W+:`TRO_WEIGHT_W] = weight_reg;
      assign path_usable[gp] = usable_reg;
      assign path_standby[gp] = standby_reg;
      assign path_restart[gp] = restart_reg;
      assign path_down[gp] = down_reg;
      assign tx_epoch[gp] = tx_epoch_now;
      assign credit_load[gp] = credit_load_reg;
      // The slice clock runs through every reset
      assign slice_clock_enable[gp] = clock_enable_reg || !rst_n;
      assign ls_word_out[gp*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W] = word_out_reg;
      assign ctl_info_out[gp*`TRO_SLOT_W+:`TRO_SLOT_W] = {{(`TRO_SLOT_W - INFO_W) {1'b0}}, info};
      assign tx_state[gp*`TRO_TX_STATE_W+:`TRO_TX_STATE_W] = tx_state_reg;
      assign partner_tx_state[gp*`TRO_TX_STATE_W+:`TRO_TX_STATE_W] = partner_tx_state_reg;
      assign partner_park[gp] = partner_park_reg;
      assign ev_down[gp] = ev_down_reg;
      assign park[gp] = park_reg;
      assign own_degraded[gp] = own_flag[gp];
      assign partner_degraded[gp] = partner_flag;
      assign health[gp*H_W+:H_W] = health_value[gp*H_W+:H_W];
    end
  endgenerate

  tro_pm_bundle #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) bundle_control (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_path_enable        (cfg_path_enable),
      .cfg_path_bundle        (path_bundle_reg),
      .cfg_path_position      (path_position_reg),
      .bundle_member          (control_member_reg),
      .cfg_bundle_timeout     (cfg_bundle_timeout),
      .usable                 (usable),
      .waking                 (in_waking),
      .down                   (in_down),
      .standby                (path_standby),
      .pending                (pending),
      .ls_valid               (ls_valid),
      .word_init              (word_init),
      .ctl_valid              (ctl_valid),
      .ctl_init_ack           (ctl_init_ack),
      .credit_cleared         (credit_cleared),
      .wake_all               (wake_all),
      .bundle_waking          (bundle_waking),
      .requesting             (requesting),
      .answering              (answering),
      .answer_ready           (answer_ready),
      .bundle_running         (bundle_running),
      .bundle_usable          (bundle_usable),
      .bundle_init            (bundle_init),
      .bundle_flush           (bundle_flush),
      .bundle_usable_positions(bundle_usable_positions),
      .bundle_parked          (bundle_parked)
  );

  assign bundle_requesting = requesting;
  assign bundle_answering  = answering;

endmodule

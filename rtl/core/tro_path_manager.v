`include "tro_defs.vh"

module tro_path_manager #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Configuration
    input  wire [PATHS-1:0]                       cfg_path_enable,
    input  wire [PATHS*`TRO_BUNDLE_ID_W-1:0]      cfg_path_bundle,
    input  wire [PATHS*`TRO_POSITION_W-1:0]       cfg_path_position,
    input  wire [BUNDLES-1:0]                     cfg_leader,
    input  wire [3:0]                             cfg_health_shift,
    input  wire [7:0]                             cfg_escalate_weight,
    input  wire [7:0]                             cfg_nak_weight,
    input  wire [7:0]                             cfg_timeout_weight,
    input  wire [15:0]                            cfg_degrade_threshold,
    input  wire [15:0]                            cfg_recover_threshold,
    input  wire [15:0]                            cfg_down_threshold,
    input  wire [3:0]                             cfg_down_timeouts,
    input  wire [19:0]                            cfg_health_hold,
    input  wire [7:0]                             cfg_low_load,
    input  wire [7:0]                             cfg_high_load,
    input  wire [7:0]                             cfg_park_hold,
    input  wire [19:0]                            cfg_drain_limit,
    input  wire [`TRO_SLOT_ID_W:0]                cfg_backlog_limit,
    input  wire [`TRO_WEIGHT_W-1:0]               cfg_weight_active,
    input  wire [`TRO_WEIGHT_W-1:0]               cfg_weight_degraded,
    input  wire [23:0]                            cfg_bundle_timeout,
    input  wire [19:0]                            cfg_power_timeout,
    input  wire [19:0]                            cfg_wake_timeout,
    input  wire [19:0]                            cfg_holdoff,

    // PHY power handshake
    output wire [PATHS-1:0]                       phy_pwr_req,
    input  wire [PATHS-1:0]                       phy_pwr_ack,

    // Receive status and health events per path
    input  wire [PATHS-1:0]                       lock,
    input  wire [PATHS-1:0]                       lock_lost,
    input  wire [PATHS-1:0]                       verdict_valid,
    input  wire [PATHS*`TRO_CORRECTED_W-1:0]      verdict_corrected,
    input  wire [PATHS-1:0]                       verdict_escalate,
    input  wire [PATHS-1:0]                       nak_event,
    input  wire [PATHS-1:0]                       timeout_event,

    // Partner state from link receive
    input  wire [PATHS-1:0]                       ls_valid,
    input  wire [PATHS*`TRO_LINK_STATE_W-1:0]     ls_word,
    input  wire [PATHS-1:0]                       rx_health_valid,
    input  wire [PATHS*`TRO_POSITIONS-1:0]        rx_health_in,
    input  wire [PATHS-1:0]                       ctl_valid,
    input  wire [PATHS*`TRO_SLOT_W-1:0]           ctl_info_in,

    // Drain status from the paths
    input  wire [PATHS-1:0]                       window_empty,
    input  wire [PATHS-1:0]                       entries_free,
    input  wire [PATHS*3-1:0]                     pending_count,

    // Load and wake requests
    input  wire                                   grant_valid,
    input  wire [`TRO_BUNDLE_ID_W-1:0]            grant_bundle,
    input  wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0]  backlog,
    input  wire [PATHS-1:0]                       wake_req,

    // Path control
    output wire [PATHS*`TRO_PSTATE_W-1:0]         path_state,
    output wire [PATHS*`TRO_WEIGHT_W-1:0]         path_weight,
    output wire [PATHS-1:0]                       path_usable,
    output wire [PATHS-1:0]                       path_standby,
    output wire [PATHS-1:0]                       path_restart,
    output wire [PATHS-1:0]                       path_down,
    output wire [PATHS-1:0]                       tx_enable,
    output wire [PATHS-1:0]                       tx_epoch,
    output wire [PATHS-1:0]                       rx_enable,
    output wire [PATHS-1:0]                       rx_epoch,
    output wire [PATHS-1:0]                       credit_take,
    output wire [PATHS-1:0]                       credit_load,
    output wire [PATHS-1:0]                       slice_clock_enable,

    // Content sent to the partner
    output wire [PATHS*`TRO_LINK_STATE_W-1:0]     ls_word_out,
    output wire [PATHS*`TRO_POSITIONS-1:0]        rx_health_out,
    output wire [PATHS*`TRO_SLOT_W-1:0]           ctl_info_out,

    // Status for the registers
    output wire [PATHS*`TRO_TX_STATE_W-1:0]       tx_state,
    output wire [PATHS*`TRO_TX_STATE_W-1:0]       partner_tx_state,
    output wire [PATHS-1:0]                       park,
    output wire [PATHS-1:0]                       partner_park,
    output wire [PATHS-1:0]                       own_degraded,
    output wire [PATHS-1:0]                       partner_degraded,
    output wire [PATHS*`TRO_HEALTH_W-1:0]         health,

    // Bundle control and status
    output wire [BUNDLES-1:0]                     bundle_usable,
    output wire [BUNDLES*`TRO_POSITIONS-1:0]      bundle_usable_positions,
    output wire [BUNDLES*`TRO_POSITIONS-1:0]      bundle_parked,
    output wire [BUNDLES-1:0]                     bundle_requesting,
    output wire [BUNDLES-1:0]                     bundle_answering,
    output wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0]  bundle_load,
    output wire [BUNDLES-1:0]                     bundle_running,
    output wire [BUNDLES-1:0]                     bundle_init,
    output wire [BUNDLES-1:0]                     bundle_flush,

    // Counter events
    output wire [PATHS-1:0]                       ev_power_timeout,
    output wire [PATHS-1:0]                       ev_mismatch,
    output wire [PATHS-1:0]                       ev_down
);

    // Interface only: outputs held inactive until the unit is built
    assign phy_pwr_req = {PATHS{1'b0}};
    assign path_state = {(PATHS * `TRO_PSTATE_W) {1'b0}};
    assign path_weight = {(PATHS * `TRO_WEIGHT_W) {1'b0}};
    assign path_usable = {PATHS{1'b0}};
    assign path_standby = {PATHS{1'b0}};
    assign path_restart = {PATHS{1'b0}};
    assign path_down = {PATHS{1'b0}};
    assign tx_enable = {PATHS{1'b0}};
    assign tx_epoch = {PATHS{1'b0}};
    assign rx_enable = {PATHS{1'b0}};
    assign rx_epoch = {PATHS{1'b0}};
    assign credit_take = {PATHS{1'b0}};
    assign credit_load = {PATHS{1'b0}};
    assign slice_clock_enable = {PATHS{1'b0}};
    assign ls_word_out = {(PATHS * `TRO_LINK_STATE_W) {1'b0}};
    assign rx_health_out = {(PATHS * `TRO_POSITIONS) {1'b0}};
    assign ctl_info_out = {(PATHS * `TRO_SLOT_W) {1'b0}};
    assign tx_state = {(PATHS * `TRO_TX_STATE_W) {1'b0}};
    assign partner_tx_state = {(PATHS * `TRO_TX_STATE_W) {1'b0}};
    assign park = {PATHS{1'b0}};
    assign partner_park = {PATHS{1'b0}};
    assign own_degraded = {PATHS{1'b0}};
    assign partner_degraded = {PATHS{1'b0}};
    assign health = {(PATHS * `TRO_HEALTH_W) {1'b0}};
    assign bundle_usable = {BUNDLES{1'b0}};
    assign bundle_usable_positions = {(BUNDLES * `TRO_POSITIONS) {1'b0}};
    assign bundle_parked = {(BUNDLES * `TRO_POSITIONS) {1'b0}};
    assign bundle_requesting = {BUNDLES{1'b0}};
    assign bundle_answering = {BUNDLES{1'b0}};
    assign bundle_load = {(BUNDLES * (`TRO_SLOT_ID_W + 1)) {1'b0}};
    assign bundle_running = {BUNDLES{1'b0}};
    assign bundle_init = {BUNDLES{1'b0}};
    assign bundle_flush = {BUNDLES{1'b0}};
    assign ev_power_timeout = {PATHS{1'b0}};
    assign ev_mismatch = {PATHS{1'b0}};
    assign ev_down = {PATHS{1'b0}};

endmodule

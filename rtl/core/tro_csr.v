`include "tro_defs.vh"

module tro_csr #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // APB slave
    input  wire                                   s_apb_psel,
    input  wire                                   s_apb_penable,
    input  wire                                   s_apb_pwrite,
    input  wire [`TRO_APB_ADDR_W-1:0]             s_apb_paddr,
    input  wire [`TRO_APB_DATA_W-1:0]             s_apb_pwdata,
    output wire [`TRO_APB_DATA_W-1:0]             s_apb_prdata,
    output wire                                   s_apb_pready,
    output wire                                   s_apb_pslverr,

    // Configuration
    output wire [PATHS-1:0]                       cfg_path_enable,
    output wire [PATHS*`TRO_BUNDLE_ID_W-1:0]      cfg_path_bundle,
    output wire [PATHS*`TRO_POSITION_W-1:0]       cfg_path_position,
    output wire [BUNDLES-1:0]                     cfg_leader,
    output wire [`TRO_NODES*(`TRO_BUNDLE_ID_W+1)-1:0] cfg_route,
    output wire [BUNDLES*`TRO_VCS*`TRO_SLOT_ID_W-1:0] cfg_reserve,
    output wire [15:0]                            cfg_timer_limit,
    output wire [15:0]                            cfg_power_timeout,
    output wire [15:0]                            cfg_holdoff,
    output wire [15:0]                            cfg_bundle_timeout,
    output wire [15:0]                            cfg_degrade_threshold,
    output wire [15:0]                            cfg_recover_threshold,
    output wire [15:0]                            cfg_down_threshold,
    output wire [15:0]                            cfg_health_hold,
    output wire [15:0]                            cfg_low_load,
    output wire [15:0]                            cfg_high_load,
    output wire [15:0]                            cfg_park_hold,
    output wire [`TRO_SLOT_ID_W-1:0]              cfg_backlog_limit,
    output wire [`TRO_WEIGHT_W-1:0]               cfg_weight_active,
    output wire [`TRO_WEIGHT_W-1:0]               cfg_weight_degraded,

    // Status
    input  wire [PATHS*`TRO_PSTATE_W-1:0]         path_state,
    input  wire [PATHS-1:0]                       lock,

    // Counter events per path
    input  wire [PATHS-1:0]                       ev_verdict,
    input  wire [PATHS*8-1:0]                     ev_corrected,
    input  wire [PATHS-1:0]                       ev_escalate,
    input  wire [PATHS-1:0]                       ev_overflow,
    input  wire [PATHS-1:0]                       ev_crc_error,
    input  wire [PATHS-1:0]                       ev_nak,
    input  wire [PATHS-1:0]                       ev_replay,
    input  wire [PATHS-1:0]                       ev_timeout,

    // Counter events of the shared units
    input  wire                                   ev_duplicate,
    input  wire                                   ev_beyond,
    input  wire                                   ev_unrouted,
    input  wire                                   ev_flushed,
    input  wire                                   ev_soft_ok,
    input  wire                                   ev_soft_fail,

    // Interrupt events
    input  wire [PATHS-1:0]                       ev_power_timeout,
    input  wire [PATHS-1:0]                       ev_mismatch,
    input  wire [PATHS-1:0]                       ev_down,

    output wire                                   irq
);

    // Interface only: outputs held inactive until the unit is built
    assign s_apb_prdata = {`TRO_APB_DATA_W{1'b0}};
    assign s_apb_pready = 1'b0;
    assign s_apb_pslverr = 1'b0;
    assign cfg_path_enable = {PATHS{1'b0}};
    assign cfg_path_bundle = {(PATHS * `TRO_BUNDLE_ID_W) {1'b0}};
    assign cfg_path_position = {(PATHS * `TRO_POSITION_W) {1'b0}};
    assign cfg_leader = {BUNDLES{1'b0}};
    assign cfg_route = {(`TRO_NODES * (`TRO_BUNDLE_ID_W + 1)) {1'b0}};
    assign cfg_reserve = {(BUNDLES * `TRO_VCS * `TRO_SLOT_ID_W) {1'b0}};
    assign cfg_timer_limit = 16'd0;
    assign cfg_power_timeout = 16'd0;
    assign cfg_holdoff = 16'd0;
    assign cfg_bundle_timeout = 16'd0;
    assign cfg_degrade_threshold = 16'd0;
    assign cfg_recover_threshold = 16'd0;
    assign cfg_down_threshold = 16'd0;
    assign cfg_health_hold = 16'd0;
    assign cfg_low_load = 16'd0;
    assign cfg_high_load = 16'd0;
    assign cfg_park_hold = 16'd0;
    assign cfg_backlog_limit = {`TRO_SLOT_ID_W{1'b0}};
    assign cfg_weight_active = {`TRO_WEIGHT_W{1'b0}};
    assign cfg_weight_degraded = {`TRO_WEIGHT_W{1'b0}};
    assign irq = 1'b0;

endmodule

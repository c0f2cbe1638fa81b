`include "tro_defs.vh"
`include "tro_csr_map.vh"

// Register block behind the APB slave. The front end registers each transfer
// with its group decode, every group answers from registers in the first
// access cycle, and the answer is registered for the second, where PREADY
// rises and an accepted write lands at the closing edge. The configuration
// registers, the counters with the interrupts and the status multiplexer are
// modules of their own.
module tro_csr #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // APB slave. PENABLE is implied, because a transfer starts at PSEL and
    // every access phase lasts two cycles.
    input  wire                       s_apb_psel,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       s_apb_penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_apb_pwrite,
    input  wire [`TRO_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`TRO_APB_DATA_W-1:0] s_apb_pwdata,
    output wire [`TRO_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // Path and bundle configuration
    output wire [                          PATHS-1:0] cfg_path_enable,
    output wire [         PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    output wire [          PATHS*`TRO_POSITION_W-1:0] cfg_path_position,
    output wire [                        BUNDLES-1:0] cfg_leader,
    output wire [`TRO_NODES*(`TRO_BUNDLE_ID_W+1)-1:0] cfg_route,
    output wire [BUNDLES*`TRO_VCS*`TRO_SLOT_ID_W-1:0] cfg_reserve,

    // Health and power settings
    output wire [              3:0] cfg_health_shift,
    output wire [              7:0] cfg_escalate_weight,
    output wire [              7:0] cfg_nak_weight,
    output wire [              7:0] cfg_timeout_weight,
    output wire [             15:0] cfg_degrade_threshold,
    output wire [             15:0] cfg_recover_threshold,
    output wire [             15:0] cfg_down_threshold,
    output wire [              3:0] cfg_down_timeouts,
    output wire [             19:0] cfg_health_hold,
    output wire [              7:0] cfg_low_load,
    output wire [              7:0] cfg_high_load,
    output wire [              7:0] cfg_park_hold,
    output wire [             19:0] cfg_drain_limit,
    output wire [ `TRO_SLOT_ID_W:0] cfg_backlog_limit,
    output wire [`TRO_WEIGHT_W-1:0] cfg_weight_active,
    output wire [`TRO_WEIGHT_W-1:0] cfg_weight_degraded,
    output wire [             15:0] cfg_timer_limit,
    output wire [             23:0] cfg_bundle_timeout,
    output wire [             19:0] cfg_power_timeout,
    output wire [             19:0] cfg_wake_timeout,
    output wire [             19:0] cfg_holdoff,
    output wire [              9:0] cfg_silence_limit,

    // Path status
    input wire [  PATHS*`TRO_PSTATE_W-1:0] path_state,
    input wire [                PATHS-1:0] lock,
    input wire [     PATHS*`TRO_LANES-1:0] lane_lock,
    input wire [PATHS*`TRO_TX_STATE_W-1:0] tx_state,
    input wire [PATHS*`TRO_TX_STATE_W-1:0] partner_tx_state,
    input wire [                PATHS-1:0] park,
    input wire [                PATHS-1:0] partner_park,
    input wire [                PATHS-1:0] own_degraded,
    input wire [                PATHS-1:0] partner_degraded,
    input wire [  PATHS*`TRO_HEALTH_W-1:0] health,
    input wire [              PATHS*3-1:0] path_pending,

    // Bundle status
    input wire [    BUNDLES*`TRO_POSITIONS-1:0] bundle_usable,
    input wire [    BUNDLES*`TRO_POSITIONS-1:0] bundle_parked,
    input wire [                   BUNDLES-1:0] bundle_requesting,
    input wire [                   BUNDLES-1:0] bundle_answering,
    input wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] bundle_load,

    // Queue status
    input wire [                                    2:0] esc_occupancy,
    input wire [                 `TRO_SOFT_DECODERS-1:0] soft_busy,
    input wire [               `TRO_SOFT_DECODERS*4-1:0] soft_half_iterations,
    input wire [         PATHS*(`TRO_REPLAY_ID_W+1)-1:0] replay_data_used,
    input wire [                   PATHS*`TRO_PSN_W-1:0] replay_psn_open,
    input wire [BUNDLES*`TRO_VCS*(`TRO_SLOT_ID_W+1)-1:0] backlog,

    // Path counter events. CRC errors and stored flits come as counts of up
    // to two, one from the path's flit check and one from the soft decoders'.
    input wire [PATHS-1:0] ev_verdict,
    input wire [PATHS*`TRO_CORRECTED_W-1:0] ev_corrected,
    input wire [PATHS-1:0] ev_escalate,
    input wire [PATHS-1:0] ev_overflow,
    input wire [PATHS-1:0] ev_soft_ok,
    input wire [PATHS-1:0] ev_soft_fail,
    input wire [PATHS*2-1:0] ev_crc_error,
    input wire [PATHS-1:0] ev_nak_sent,
    input wire [PATHS-1:0] ev_nak_received,
    input wire [PATHS-1:0] ev_replay,
    input wire [PATHS-1:0] ev_timeout,
    input wire [PATHS-1:0] ev_down,
    input wire [PATHS-1:0] ev_mismatch,
    input wire [PATHS-1:0] ev_power_timeout,
    input wire [PATHS*2-1:0] ev_flit_rx,
    input wire [PATHS-1:0] ev_flit_tx,

    // Receive adapter events and escalation refusals
    input wire [PATHS-1:0] ev_deskew_error,
    input wire [PATHS-1:0] ev_lock_loss,
    input wire [      3:0] ev_esc_refused,

    // Bundle counter events, each a count of events in the cycle
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_duplicate,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_over_credit,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_unrouted,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_timeout_discard,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_init_discard,

    output wire irq
);

  // Request and answer
  wire access;
  wire access_write;
  wire access_aligned;
  wire [`TRO_APB_ADDR_W-3:0] access_index;
  wire [`TRO_CSR_GROUPS-1:0] access_select;
  wire [`TRO_APB_DATA_W-1:0] access_data;
  wire commit;
  wire read_mapped;
  wire [`TRO_APB_DATA_W-1:0] read_value;
  wire write_refused;
  wire config_mapped;
  wire [`TRO_APB_DATA_W-1:0] config_value;
  wire counters_mapped;
  wire [`TRO_APB_DATA_W-1:0] counters_value;

  tro_csr_apb apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .access        (access),
      .access_write  (access_write),
      .access_aligned(access_aligned),
      .access_index  (access_index),
      .access_select (access_select),
      .access_data   (access_data),
      .read_mapped   (read_mapped),
      .read_value    (read_value),
      .write_refused (write_refused),
      .commit        (commit)
  );

  tro_csr_config #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) config_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .access_write         (access_write),
      .access_index         (access_index),
      .access_select        (access_select),
      .access_data          (access_data),
      .commit               (commit),
      .read_mapped          (config_mapped),
      .read_value           (config_value),
      .write_refused        (write_refused),
      .path_state           (path_state),
      .path_pending         (path_pending),
      .cfg_path_enable      (cfg_path_enable),
      .cfg_path_bundle      (cfg_path_bundle),
      .cfg_path_position    (cfg_path_position),
      .cfg_leader           (cfg_leader),
      .cfg_route            (cfg_route),
      .cfg_reserve          (cfg_reserve),
      .cfg_health_shift     (cfg_health_shift),
      .cfg_escalate_weight  (cfg_escalate_weight),
      .cfg_nak_weight       (cfg_nak_weight),
      .cfg_timeout_weight   (cfg_timeout_weight),
      .cfg_degrade_threshold(cfg_degrade_threshold),
      .cfg_recover_threshold(cfg_recover_threshold),
      .cfg_down_threshold   (cfg_down_threshold),
      .cfg_down_timeouts    (cfg_down_timeouts),
      .cfg_health_hold      (cfg_health_hold),
      .cfg_low_load         (cfg_low_load),
      .cfg_high_load        (cfg_high_load),
      .cfg_park_hold        (cfg_park_hold),
      .cfg_drain_limit      (cfg_drain_limit),
      .cfg_backlog_limit    (cfg_backlog_limit),
      .cfg_weight_active    (cfg_weight_active),
      .cfg_weight_degraded  (cfg_weight_degraded),
      .cfg_timer_limit      (cfg_timer_limit),
      .cfg_bundle_timeout   (cfg_bundle_timeout),
      .cfg_power_timeout    (cfg_power_timeout),
      .cfg_wake_timeout     (cfg_wake_timeout),
      .cfg_holdoff          (cfg_holdoff),
      .cfg_silence_limit    (cfg_silence_limit)
  );

  tro_csr_counters #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) counters (
      .clk               (clk),
      .rst_n             (rst_n),
      .access            (access),
      .access_write      (access_write),
      .access_aligned    (access_aligned),
      .access_index      (access_index),
      .access_select     (access_select),
      .access_data       (access_data),
      .commit            (commit),
      .read_mapped       (counters_mapped),
      .read_value        (counters_value),
      .ev_verdict        (ev_verdict),
      .ev_corrected      (ev_corrected),
      .ev_escalate       (ev_escalate),
      .ev_overflow       (ev_overflow),
      .ev_soft_ok        (ev_soft_ok),
      .ev_soft_fail      (ev_soft_fail),
      .ev_crc_error      (ev_crc_error),
      .ev_nak_sent       (ev_nak_sent),
      .ev_nak_received   (ev_nak_received),
      .ev_replay         (ev_replay),
      .ev_timeout        (ev_timeout),
      .ev_down           (ev_down),
      .ev_mismatch       (ev_mismatch),
      .ev_power_timeout  (ev_power_timeout),
      .ev_flit_rx        (ev_flit_rx),
      .ev_flit_tx        (ev_flit_tx),
      .ev_deskew_error   (ev_deskew_error),
      .ev_lock_loss      (ev_lock_loss),
      .ev_esc_refused    (ev_esc_refused),
      .ev_duplicate      (ev_duplicate),
      .ev_over_credit    (ev_over_credit),
      .ev_unrouted       (ev_unrouted),
      .ev_timeout_discard(ev_timeout_discard),
      .ev_init_discard   (ev_init_discard),
      .bundle_requesting (bundle_requesting),
      .irq               (irq)
  );

  tro_csr_read #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) read_mux (
      .access_index        (access_index),
      .access_select       (access_select),
      .config_mapped       (config_mapped),
      .config_value        (config_value),
      .counters_mapped     (counters_mapped),
      .counters_value      (counters_value),
      .path_state          (path_state),
      .lock                (lock),
      .lane_lock           (lane_lock),
      .tx_state            (tx_state),
      .partner_tx_state    (partner_tx_state),
      .park                (park),
      .partner_park        (partner_park),
      .own_degraded        (own_degraded),
      .partner_degraded    (partner_degraded),
      .health              (health),
      .bundle_usable       (bundle_usable),
      .bundle_parked       (bundle_parked),
      .bundle_requesting   (bundle_requesting),
      .bundle_answering    (bundle_answering),
      .bundle_load         (bundle_load),
      .esc_occupancy       (esc_occupancy),
      .soft_busy           (soft_busy),
      .soft_half_iterations(soft_half_iterations),
      .path_pending        (path_pending),
      .replay_data_used    (replay_data_used),
      .replay_psn_open     (replay_psn_open),
      .backlog             (backlog),
      .read_mapped         (read_mapped),
      .read_value          (read_value)
  );

endmodule

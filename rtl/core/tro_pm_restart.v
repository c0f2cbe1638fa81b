`include "tro_defs.vh"

// Restart of one path. We run the PHY power handshake with its rise and fall
// timeouts, take the path through the restart exchange on its control flits
// while it is WAKING, and time receive silence while it holds lock. The path
// state machine in tro_path_manager feeds back its next state, and takes the
// faults and the finish of the exchange from here.
module tro_pm_restart (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [                19:0] cfg_power_timeout,
    input wire [                 9:0] cfg_silence_limit,
    input wire [`TRO_BUNDLE_ID_W-1:0] bundle,
    input wire [ `TRO_POSITION_W-1:0] position,

    // Path state, now and next
    input wire down,
    input wire waking,
    input wire next_powered,
    input wire next_waking,

    // PHY and receive
    output wire                         phy_pwr_req,
    input  wire                         phy_pwr_ack,
    input  wire                         lock,
    input  wire                         ls_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`TRO_LINK_STATE_W-1:0] ls_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         ctl_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `TRO_SLOT_W-1:0] ctl_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         ctl_record_valid,
    input  wire                         ctl_record_epoch,
    input  wire                         view_restart,

    // Faults and the end of the exchange
    output wire rise_expired,
    output wire silence_expired,
    output wire word_restart,
    output wire mismatch,
    output wire finish,

    // Registered control
    output wire tx_enable,
    output wire tx_epoch,
    output wire rx_enable,
    output wire rx_epoch,
    output wire restart_req,
    output wire restart_ack,
    output wire ev_mismatch,
    output wire ev_power_timeout
);

  localparam TIMER_W = 20;
  localparam SILENCE_W = 10;

  reg pwr_req_reg;
  reg [TIMER_W-1:0] power_timer_reg;
  reg fall_reported_reg;
  reg [SILENCE_W-1:0] silence_reg;
  reg accepted_reg;
  reg acked_reg;
  reg tx_epoch_reg;
  reg rx_epoch_reg;
  reg tx_enable_reg;
  reg restart_req_reg;
  reg restart_ack_reg;
  reg ev_mismatch_reg;
  reg ev_power_timeout_reg;

  // Power timeouts
  wire power_expired = power_timer_reg >= cfg_power_timeout;
  wire fall_expired = !pwr_req_reg && phy_pwr_ack && power_expired && !fall_reported_reg;

  assign rise_expired = pwr_req_reg && !phy_pwr_ack && power_expired;

  // Receive silence. The timer counts locked cycles since lock or since the
  // last block that passed the hard flit check.
  assign silence_expired = lock && silence_reg >= cfg_silence_limit;

  // Restart exchange. The partner goes on sending RESTART_ACK for a request
  // of ours that it accepted before our last DOWN, so an answer counts only
  // when the flit's record for our position carries our new epoch.
  wire ctl_restart_req = ctl_valid && ctl_info[`TRO_CTL_RESTART_REQ];
  wire ctl_restart_ack = ctl_valid && ctl_info[`TRO_CTL_RESTART_ACK] && ctl_record_valid
      && ctl_record_epoch == tx_epoch_reg;
  wire ctl_match = ctl_info[`TRO_CTL_BUNDLE] == bundle && ctl_info[`TRO_CTL_POSITION] == position;
  wire accept = waking && ctl_restart_req && ctl_match;
  wire seen_ack = waking && ctl_restart_ack;

  // A request of the other epoch after an accept means the partner went DOWN
  // since and lost our epoch, so its earlier answer no longer counts and we
  // ask again. An answer in the same flit still counts.
  wire partner_restarted = accept && accepted_reg && ctl_info[`TRO_CTL_EPOCH] != rx_epoch_reg;
  wire answered = seen_ack || (acked_reg && !partner_restarted);

  assign word_restart = ls_valid && ls_word[position*`TRO_LS_PATH_W+`TRO_LS_RESTART];
  assign mismatch = waking && ctl_restart_req && !ctl_match;
  assign finish = waking && (accepted_reg || accept) && answered && ls_valid && !word_restart
      && !mismatch;

  wire next_accepted = next_powered && (accepted_reg || accept);
  wire next_acked = next_powered && answered;

  always @(posedge clk) begin
    if (!rst_n) begin
      pwr_req_reg <= 1'b0;
      power_timer_reg <= {TIMER_W{1'b0}};
      fall_reported_reg <= 1'b0;
      silence_reg <= {SILENCE_W{1'b0}};
      accepted_reg <= 1'b0;
      acked_reg <= 1'b0;
      tx_epoch_reg <= 1'b0;
      rx_epoch_reg <= 1'b0;
      tx_enable_reg <= 1'b0;
      restart_req_reg <= 1'b0;
      restart_ack_reg <= 1'b0;
      ev_mismatch_reg <= 1'b0;
      ev_power_timeout_reg <= 1'b0;
    end else begin
      pwr_req_reg <= next_powered;

      // Time the acknowledgment has disagreed with the request
      if (pwr_req_reg == phy_pwr_ack) begin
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

      if (!lock || ls_valid) begin
        silence_reg <= {SILENCE_W{1'b0}};
      end else if (!silence_expired) begin
        silence_reg <= silence_reg + 1'b1;
      end

      accepted_reg <= next_accepted;
      acked_reg <= next_acked;

      if (next_waking && !waking) begin
        tx_epoch_reg <= !tx_epoch_reg;
      end
      if (accept) begin
        rx_epoch_reg <= ctl_info[`TRO_CTL_EPOCH];
      end

      tx_enable_reg <= next_powered && phy_pwr_ack;
      restart_req_reg <= next_waking && !next_acked;
      restart_ack_reg <= next_accepted && (next_waking || view_restart);
      ev_mismatch_reg <= mismatch;
      ev_power_timeout_reg <= (rise_expired && !down) || fall_expired;
    end
  end

  // The request is a block output, low from the moment rst_n falls
  assign phy_pwr_req = rst_n && pwr_req_reg;
  assign tx_enable = tx_enable_reg;
  assign tx_epoch = tx_epoch_reg;
  assign rx_enable = accepted_reg;
  assign rx_epoch = rx_epoch_reg;
  assign restart_req = restart_req_reg;
  assign restart_ack = restart_ack_reg;
  assign ev_mismatch = ev_mismatch_reg;
  assign ev_power_timeout = ev_power_timeout_reg;

endmodule

`include "tro_defs.vh"

// Health figure of each path. Events arriving between two blocks add their
// weights to a pending sum, and each block the hard decoder finishes folds
// the pending sum and its own corrections into the EWMA one cycle later. The
// own-degraded flag follows the figure with a hold time in both directions,
// and a run of replay timer expiries with no ACK in between is counted here.
// The own flags go to the partner by bundle position, and the partner's
// newest report gives each path its partner-degraded flag.
module tro_pm_health #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [                 PATHS-1:0] cfg_path_enable,
    input wire [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input wire [ PATHS*`TRO_POSITION_W-1:0] cfg_path_position,
    input wire [                       3:0] cfg_health_shift,
    input wire [                       7:0] cfg_escalate_weight,
    input wire [                       7:0] cfg_nak_weight,
    input wire [                       7:0] cfg_timeout_weight,
    input wire [                      15:0] cfg_degrade_threshold,
    input wire [                      15:0] cfg_recover_threshold,
    input wire [                      15:0] cfg_down_threshold,
    input wire [                       3:0] cfg_down_timeouts,
    input wire [                      19:0] cfg_health_hold,

    // Events per path
    input wire [                 PATHS-1:0] verdict_valid,
    input wire [PATHS*`TRO_CORRECTED_W-1:0] verdict_corrected,
    input wire [                 PATHS-1:0] verdict_escalate,
    input wire [                 PATHS-1:0] nak_event,
    input wire [                 PATHS-1:0] timeout_event,
    input wire [                 PATHS-1:0] rx_health_valid,
    input wire [  PATHS*`TRO_POSITIONS-1:0] rx_health_in,
    input wire [                 PATHS-1:0] ack_event,
    input wire [                 PATHS-1:0] in_down,

    // Results
    output wire [ PATHS*`TRO_HEALTH_W-1:0] health,
    output wire [               PATHS-1:0] degraded,
    output wire [               PATHS-1:0] partner_degraded,
    output wire [PATHS*`TRO_POSITIONS-1:0] rx_health_out,
    output wire [               PATHS-1:0] over_down,
    output wire [               PATHS-1:0] timeouts_down
);

  localparam H_W = `TRO_HEALTH_W;
  localparam SUM_W = H_W + 2;
  localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};
  localparam [SUM_W:0] H_MAX = {{(SUM_W - H_W + 1) {1'b0}}, {H_W{1'b1}}};
  localparam HOLD_W = 20;
  localparam COUNT_W = 4;
  localparam LOW_W = 10;
  localparam HIGH_W = SUM_W - LOW_W;

  genvar gp;
  generate
    for (gp = 0; gp < PATHS; gp = gp + 1) begin : path_health
      reg [H_W-1:0] health_reg;
      reg [H_W-1:0] decayed_reg;
      reg [H_W-1:0] shifted_reg;
      reg round_reg;
      reg [SUM_W-1:0] pending_reg;
      reg update_reg;
      reg [SUM_W-1:0] sample_reg;
      reg degraded_reg;
      reg [HOLD_W-1:0] hold_reg;
      reg [COUNT_W-1:0] timeouts_reg;
      reg down_reg;

      // Weights of this cycle's events
      wire [LOW_W:0] nak_add = nak_event[gp] ? {{(LOW_W - 7) {1'b0}}, cfg_nak_weight} : {(LOW_W + 1) {1'b0}};
      wire [LOW_W:0] timeout_add = timeout_event[gp] ? {{(LOW_W - 7) {1'b0}}, cfg_timeout_weight} : {(LOW_W + 1) {1'b0}};
      wire [LOW_W:0] escalate_add = verdict_escalate[gp] ? {{(LOW_W - 7) {1'b0}}, cfg_escalate_weight} : {(LOW_W + 1) {1'b0}};
      wire [LOW_W:0] corrected_add = {
        {(LOW_W + 1 - `TRO_CORRECTED_W) {1'b0}},
        verdict_corrected[gp*`TRO_CORRECTED_W+:`TRO_CORRECTED_W]
      };

      // Pending sum and sample, saturating. The weights of one cycle add up
      // to less than 2^LOW_W, so they are added to the low bits of the
      // pending sum alone, and the carry picks the high bits or their
      // increment, both formed from the register. Every term is positive, so
      // one saturation of the whole sample equals saturating the events
      // first.
      wire [HIGH_W-1:0] pending_high = pending_reg[SUM_W-1:LOW_W];
      wire [HIGH_W-1:0] pending_high_up = pending_high + 1'b1;
      wire pending_high_full = &pending_high;
      wire [LOW_W:0] pending_low = {1'b0, pending_reg[LOW_W-1:0]};
      wire [LOW_W:0] events_low = pending_low + nak_add + timeout_add;
      wire [LOW_W:0] sample_low = pending_low + nak_add + timeout_add + escalate_add + corrected_add;
      wire [SUM_W-1:0] events = !events_low[LOW_W] ? {pending_high, events_low[LOW_W-1:0]}
          : pending_high_full ? SUM_MAX : {pending_high_up, events_low[LOW_W-1:0]};
      wire [SUM_W-1:0] sample = !sample_low[LOW_W] ? {pending_high, sample_low[LOW_W-1:0]}
          : pending_high_full ? SUM_MAX : {pending_high_up, sample_low[LOW_W-1:0]};

      // EWMA step on the registered sample. The decay is formed over two
      // registered stages, the shift and then the subtraction, which is
      // safe because a path finishes at most one block in eight cycles.
      wire [SUM_W:0] stepped = {{(SUM_W - H_W + 1) {1'b0}}, decayed_reg} + {1'b0, sample_reg};
      wire [H_W-1:0] health_next = (stepped > H_MAX) ? {H_W{1'b1}} : stepped[H_W-1:0];

      // The decay is rounded up, so clean blocks bring the figure down
      // to zero instead of leaving it just under 2^S. The rounding is a
      // borrow into the subtraction.
      wire [H_W-1:0] shift_mask = ~({H_W{1'b1}} << cfg_health_shift);
      wire decay_round = |(health_reg & shift_mask);

      // Degrade hysteresis
      wire beyond = degraded_reg ? (health_reg < cfg_recover_threshold)
                                       : (health_reg > cfg_degrade_threshold);
      wire hold_done = {1'b0, hold_reg} + 1'b1 >= {1'b0, cfg_health_hold};

      always @(posedge clk) begin
        if (!rst_n) begin
          health_reg <= {H_W{1'b0}};
          decayed_reg <= {H_W{1'b0}};
          shifted_reg <= {H_W{1'b0}};
          round_reg <= 1'b0;
          pending_reg <= {SUM_W{1'b0}};
          update_reg <= 1'b0;
          sample_reg <= {SUM_W{1'b0}};
          degraded_reg <= 1'b0;
          hold_reg <= {HOLD_W{1'b0}};
          timeouts_reg <= {COUNT_W{1'b0}};
          down_reg <= 1'b1;
        end else begin
          if (verdict_valid[gp]) begin
            pending_reg <= {SUM_W{1'b0}};
            sample_reg  <= sample;
          end else begin
            pending_reg <= events;
          end
          update_reg  <= verdict_valid[gp];
          shifted_reg <= health_reg >> cfg_health_shift;
          round_reg   <= decay_round;
          decayed_reg <= health_reg - shifted_reg - {{(H_W - 1) {1'b0}}, round_reg};
          if (update_reg) begin
            health_reg <= health_next;
          end

          // Entering DOWN sets the flag
          if (in_down[gp] && !down_reg) begin
            degraded_reg <= 1'b1;
            hold_reg <= {HOLD_W{1'b0}};
          end else if (!beyond) begin
            hold_reg <= {HOLD_W{1'b0}};
          end else if (hold_done) begin
            degraded_reg <= !degraded_reg;
            hold_reg <= {HOLD_W{1'b0}};
          end else begin
            hold_reg <= hold_reg + 1'b1;
          end

          // Consecutive timer expiries
          if (in_down[gp] || ack_event[gp]) begin
            timeouts_reg <= {COUNT_W{1'b0}};
          end else if (timeout_event[gp] && ~&timeouts_reg) begin
            timeouts_reg <= timeouts_reg + 1'b1;
          end

          down_reg <= in_down[gp];
        end
      end

      assign health[gp*H_W+:H_W] = health_reg;
      assign degraded[gp] = degraded_reg;
      assign over_down[gp] = health_reg > cfg_down_threshold;
      assign timeouts_down[gp] = cfg_down_timeouts != 4'd0 && timeouts_reg >= cfg_down_timeouts;
    end
  endgenerate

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
        }] = degraded[r];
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

  // Partner-degraded flag of each path
  generate
    for (gp = 0; gp < PATHS; gp = gp + 1) begin : partner_flag
      assign partner_degraded[gp] = report_reg[{
        cfg_path_bundle[gp*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W],
        cfg_path_position[gp*`TRO_POSITION_W+:`TRO_POSITION_W]
      }];
    end
  endgenerate

endmodule

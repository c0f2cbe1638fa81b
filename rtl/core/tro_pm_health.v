`include "tro_defs.vh"

// Health figure of each path. Events arriving between two blocks add their
// weights to a pending sum, and each block the hard decoder finishes folds
// the pending sum and its own corrections into the EWMA one cycle later. The
// own-degraded flag follows the figure with a hold time in both directions,
// and a run of replay timer expiries with no ACK in between is counted here.
module tro_pm_health #(
    parameter PATHS = `TRO_PATHS
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [ 3:0] cfg_health_shift,
    input wire [ 7:0] cfg_escalate_weight,
    input wire [ 7:0] cfg_nak_weight,
    input wire [ 7:0] cfg_timeout_weight,
    input wire [15:0] cfg_degrade_threshold,
    input wire [15:0] cfg_recover_threshold,
    input wire [15:0] cfg_down_threshold,
    input wire [ 3:0] cfg_down_timeouts,
    input wire [19:0] cfg_health_hold,

    // Events per path
    input wire [                 PATHS-1:0] verdict_valid,
    input wire [PATHS*`TRO_CORRECTED_W-1:0] verdict_corrected,
    input wire [                 PATHS-1:0] verdict_escalate,
    input wire [                 PATHS-1:0] nak_event,
    input wire [                 PATHS-1:0] timeout_event,
    input wire [                 PATHS-1:0] window_empty,
    input wire [                 PATHS-1:0] in_down,

    // Results
    output wire [PATHS*`TRO_HEALTH_W-1:0] health,
    output wire [              PATHS-1:0] degraded,
    output wire [              PATHS-1:0] over_down,
    output wire [              PATHS-1:0] timeouts_down
);

    localparam H_W = `TRO_HEALTH_W;
    localparam SUM_W = H_W + 2;
    localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};
    localparam [SUM_W:0] H_MAX = {{(SUM_W - H_W + 1) {1'b0}}, {H_W{1'b1}}};
    localparam HOLD_W = 20;
    localparam COUNT_W = 4;

    genvar gp;
    generate
        for (gp = 0; gp < PATHS; gp = gp + 1) begin : path_health
            reg [H_W-1:0] health_reg;
            reg [H_W-1:0] decayed_reg;
            reg [SUM_W-1:0] pending_reg;
            reg update_reg;
            reg [SUM_W-1:0] sample_reg;
            reg degraded_reg;
            reg [HOLD_W-1:0] hold_reg;
            reg [COUNT_W-1:0] timeouts_reg;
            reg empty_reg;
            reg down_reg;

            // Weights of this cycle's events
            wire [SUM_W-1:0] nak_add = nak_event[gp] ? {{(SUM_W - 8) {1'b0}}, cfg_nak_weight} : {SUM_W{1'b0}};
            wire [SUM_W-1:0] timeout_add = timeout_event[gp]
                ? {{(SUM_W - 8) {1'b0}}, cfg_timeout_weight} : {SUM_W{1'b0}};
            wire [SUM_W-1:0] escalate_add = verdict_escalate[gp]
                ? {{(SUM_W - 8) {1'b0}}, cfg_escalate_weight} : {SUM_W{1'b0}};
            wire [SUM_W-1:0] corrected_add = {
                {(SUM_W - `TRO_CORRECTED_W) {1'b0}},
                verdict_corrected[gp*`TRO_CORRECTED_W+:`TRO_CORRECTED_W]
            };

            // Pending sum of the events, saturating
            wire [SUM_W+1:0] events_sum = {2'b00, pending_reg} + {2'b00, nak_add} + {2'b00, timeout_add};
            wire [SUM_W-1:0] events = |events_sum[SUM_W+1:SUM_W] ? SUM_MAX : events_sum[SUM_W-1:0];
            wire [SUM_W+1:0] sample_sum = {2'b00, events} + {2'b00, escalate_add} + {2'b00, corrected_add};
            wire [SUM_W-1:0] sample = |sample_sum[SUM_W+1:SUM_W] ? SUM_MAX : sample_sum[SUM_W-1:0];

            // EWMA step on the registered sample. The decay is registered
            // too, which is safe because a path finishes at most one block
            // in eight cycles.
            wire [SUM_W:0] stepped = {{(SUM_W - H_W + 1) {1'b0}}, decayed_reg} + {1'b0, sample_reg};
            wire [H_W-1:0] health_next = (stepped > H_MAX) ? {H_W{1'b1}} : stepped[H_W-1:0];

            // Degrade hysteresis
            wire beyond = degraded_reg ? (health_reg < cfg_recover_threshold)
                                       : (health_reg > cfg_degrade_threshold);
            wire hold_done = {1'b0, hold_reg} + 1'b1 >= {1'b0, cfg_health_hold};

            // A window that empties other than by a timer expiry or DOWN
            // closed its entries by ACK or NAK, which proves the path alive
            wire ack_seen = window_empty[gp] && !empty_reg && !timeout_event[gp] && !in_down[gp];

            always @(posedge clk) begin
                if (!rst_n) begin
                    health_reg <= {H_W{1'b0}};
                    decayed_reg <= {H_W{1'b0}};
                    pending_reg <= {SUM_W{1'b0}};
                    update_reg <= 1'b0;
                    sample_reg <= {SUM_W{1'b0}};
                    degraded_reg <= 1'b0;
                    hold_reg <= {HOLD_W{1'b0}};
                    timeouts_reg <= {COUNT_W{1'b0}};
                    empty_reg <= 1'b1;
                    down_reg <= 1'b1;
                end else begin
                    if (verdict_valid[gp]) begin
                        pending_reg <= {SUM_W{1'b0}};
                        sample_reg  <= sample;
                    end else begin
                        pending_reg <= events;
                    end
                    update_reg  <= verdict_valid[gp];
                    decayed_reg <= health_reg - (health_reg >> cfg_health_shift);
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
                    if (in_down[gp] || ack_seen) begin
                        timeouts_reg <= {COUNT_W{1'b0}};
                    end else if (timeout_event[gp] && ~&timeouts_reg) begin
                        timeouts_reg <= timeouts_reg + 1'b1;
                    end

                    empty_reg <= window_empty[gp];
                    down_reg  <= in_down[gp];
                end
            end

            assign health[gp*H_W+:H_W] = health_reg;
            assign degraded[gp] = degraded_reg;
            assign over_down[gp] = health_reg > cfg_down_threshold;
            assign timeouts_down[gp] = cfg_down_timeouts != 4'd0 && timeouts_reg >= cfg_down_timeouts;
        end
    endgenerate

endmodule

`include "tro_defs.vh"

// Bundle initialization exchange, bundle timeout and wake of every bundle.
// A bundle requests from reset and after a timeout until an INIT_ACK arrives,
// and answers a partner's INIT outside the guard when none of its blocks is
// pending, with INIT_ACK once the flit store has zeroed its credits. The
// timer runs only while the bundle has no usable or waking path, and a bundle
// that loses its last usable path wakes its parked ones.
module tro_pm_bundle #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [                 PATHS-1:0] cfg_path_enable,
    input wire [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input wire [ PATHS*`TRO_POSITION_W-1:0] cfg_path_position,
    input wire [         BUNDLES*PATHS-1:0] bundle_member,
    input wire [                      23:0] cfg_bundle_timeout,

    // Path states
    input wire [PATHS-1:0] usable,
    input wire [PATHS-1:0] waking,
    input wire [PATHS-1:0] down,
    input wire [PATHS-1:0] standby,
    input wire [PATHS-1:0] pending,

    // Initialization flags received on each path
    input wire [PATHS-1:0] ls_valid,
    input wire [PATHS-1:0] word_init,
    input wire [PATHS-1:0] ctl_valid,
    input wire [PATHS-1:0] ctl_init_ack,

    // Credits of the bundle zeroed in the flit store
    input wire [BUNDLES-1:0] credit_cleared,

    // Bundle state
    output wire [               BUNDLES-1:0] wake_all,
    output wire [               BUNDLES-1:0] bundle_waking,
    output wire [               BUNDLES-1:0] requesting,
    output wire [               BUNDLES-1:0] answering,
    output wire [               BUNDLES-1:0] answer_ready,
    output wire [               BUNDLES-1:0] bundle_running,
    output wire [               BUNDLES-1:0] bundle_usable,
    output wire [               BUNDLES-1:0] bundle_init,
    output wire [               BUNDLES-1:0] bundle_flush,
    output wire [BUNDLES*`TRO_POSITIONS-1:0] bundle_usable_positions,
    output wire [BUNDLES*`TRO_POSITIONS-1:0] bundle_parked
);

  localparam BUNDLE_TIMER_W = 24;
  localparam GUARD_W = 11;
  localparam GUARD_CYCLES = 1024;

  genvar gb;

  generate
    for (gb = 0; gb < BUNDLES; gb = gb + 1) begin : bundle_control
      reg [PATHS-1:0] member;
      integer i;
      always @* begin
        for (i = 0; i < PATHS; i = i + 1) begin
          member[i] = bundle_member[gb*PATHS+i];
        end
      end

      wire any_enabled = |(member & cfg_path_enable);
      wire any_usable = |(member & usable);
      wire any_waking = |(member & waking);
      wire all_down = &(~member | down);
      wire any_pending = |(member & pending);
      wire init_seen = |(member & ls_valid & word_init);
      wire clear_seen = |(member & ls_valid & ~word_init);
      wire data_seen = |(member & ls_valid & ~ctl_valid);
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
      reg credit_fresh_reg;
      reg answer_ready_reg;

      wire guarded = guard_reg != {GUARD_W{1'b0}};
      wire initialize = init_seen && !answering_reg && !guarded && !any_pending;
      // The partner sends data only after it has seen INIT_ACK, but its word
      // can still show INIT for the hold time, so a data flit also ends
      // answering. Otherwise that live flit would be dropped as stale.
      wire flit_end = clear_seen || data_seen;
      wire answer_end = answering_reg && !initialize && (flit_end || all_down);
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
          credit_fresh_reg <= 1'b1;
          answer_ready_reg <= 1'b0;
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
          if (answer_end && flit_end) begin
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

          // INIT_ACK waits for the store to zero the credits, because the
          // partner loads its credit maximum from the flit that carries it.
          // A zeroing up to the cycle of bundle_init belongs to an earlier
          // initialization and is ignored. The ready flag is registered for
          // timing, and a timeout also gates it directly, so INIT_ACK is low
          // from the flush cycle on, ahead of the zeroing that follows.
          if (initialize || timeout) begin
            credit_fresh_reg <= 1'b0;
          end else if (credit_cleared[gb] && !init_reg && !flush_reg) begin
            credit_fresh_reg <= 1'b1;
          end
          answer_ready_reg <= answering_reg && credit_fresh_reg && !timeout;
        end
      end

      // A bundle that loses its last usable path wakes every parked one
      assign wake_all[gb] = usable_before_reg && !any_usable;
      assign bundle_waking[gb] = any_waking;

      assign requesting[gb] = requesting_reg;
      assign answering[gb] = answering_reg;
      assign answer_ready[gb] = answer_ready_reg && !timeout;

      // The flit that ends answering is kept as data, so running shows
      // in the cycle link receive offers it, ahead of the registers
      assign bundle_running[gb] = !requesting_reg && (!answering_reg || answer_end);

      assign bundle_usable[gb] = enabled_reg;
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
        }] = standby[p];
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


endmodule

`include "tro_defs.vh"

// Initialization and timeout pulses of the flit store, taken one bundle at a
// time. An input is held pending until its pulse, and the next pulse is
// chosen from the next pending bits and registered, so the slot table sees
// the pulse's bundle straight from flops. The release to the switch is held
// from the input to the pulse.
module tro_fs_pulse #(
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // Initialization and timeout inputs
    input wire [BUNDLES-1:0] bundle_init,
    input wire [BUNDLES-1:0] bundle_flush,

    // A commit or a read starts this cycle
    input wire commit_go,
    input wire read_go,

    // Pending inputs and the table's pulse
    output wire                        pending,
    output wire                        pulse_go,
    output wire                        pulse_init,
    output wire [`TRO_BUNDLE_ID_W-1:0] pulse_bundle,
    output wire [         BUNDLES-1:0] credit_init,
    output wire                        release_hold
);

  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;

  integer bundle_index;

  reg [BUNDLES-1:0] pending_init_reg;
  reg [BUNDLES-1:0] pending_flush_reg;
  reg pending_reg;
  reg pulse_go_reg;
  reg pulse_init_reg;
  reg [BUNDLE_W-1:0] pulse_bundle_reg;
  reg [BUNDLES-1:0] credit_init_reg;
  reg [BUNDLES-1:0] pending_init_next;
  reg [BUNDLES-1:0] pending_flush_next;
  reg pulse_init_next;
  reg [BUNDLE_W-1:0] pulse_bundle_next;

  // A pulse goes in a cycle without a commit being classified and without a
  // read start being marked in the slot table. The commit and read arbiters
  // stop while a pulse is pending, so that cycle is known one cycle ahead and
  // pulse_go comes from a flop.
  assign pending = pending_reg;
  assign pulse_go = pulse_go_reg;
  assign pulse_init = pulse_init_reg;
  assign pulse_bundle = pulse_bundle_reg;
  assign credit_init = credit_init_reg;

  always @(*) begin
    for (bundle_index = 0; bundle_index < BUNDLES; bundle_index = bundle_index + 1) begin
      pending_init_next[bundle_index] = bundle_init[bundle_index] ||
          (pending_init_reg[bundle_index] &&
           !(pulse_go && pulse_init && (pulse_bundle == bundle_index[BUNDLE_W-1:0])));
      pending_flush_next[bundle_index] = bundle_flush[bundle_index] ||
          (pending_flush_reg[bundle_index] &&
           !(pulse_go && !pulse_init && (pulse_bundle == bundle_index[BUNDLE_W-1:0])));
    end

    pulse_bundle_next = {BUNDLE_W{1'b0}};
    pulse_init_next   = |pending_init_next;
    for (bundle_index = BUNDLES - 1; bundle_index >= 0; bundle_index = bundle_index - 1) begin
      if (pulse_init_next ? pending_init_next[bundle_index] : pending_flush_next[bundle_index]) begin
        pulse_bundle_next = bundle_index[BUNDLE_W-1:0];
      end
    end
  end

  wire pulse_go_next = ((|pending_init_next) || (|pending_flush_next)) && !commit_go && !read_go;

  // The switch drops its queues for the bundle in the cycle of the pulse
  // input, and the slot table discards the bundle's released slots a cycle or
  // two later. No release may reach the switch in between, or the switch
  // would queue a slot that the table then frees, so we hold the release
  // from the input pulse to the table's pulse. A bit that pulse_go clears
  // needs no term of its own, because pulse_go holds the release by itself,
  // so the hold is taken from the pending flop and not from the next bits.
  // The hold closes both valid and ready of the release port, so an offer
  // already standing falls for those cycles. That path from the inputs is an
  // OR of the pulse inputs and two flops in front of one AND.
  assign release_hold = (|bundle_init) || (|bundle_flush) || pending || pulse_go;

  // The credit unit takes the initialization from flops of its own, one per
  // bundle, because pulse_go and pulse_bundle also drive every slot of the
  // table
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_init_reg  <= {BUNDLES{1'b0}};
      pending_flush_reg <= {BUNDLES{1'b0}};
      pending_reg       <= 1'b0;
      pulse_go_reg      <= 1'b0;
      pulse_init_reg    <= 1'b0;
      pulse_bundle_reg  <= {BUNDLE_W{1'b0}};
      credit_init_reg   <= {BUNDLES{1'b0}};
    end else begin
      pending_init_reg  <= pending_init_next;
      pending_flush_reg <= pending_flush_next;
      pending_reg       <= (|pending_init_next) || (|pending_flush_next);
      pulse_go_reg      <= pulse_go_next;
      pulse_init_reg    <= pulse_init_next;
      pulse_bundle_reg  <= pulse_bundle_next;
      for (bundle_index = 0; bundle_index < BUNDLES; bundle_index = bundle_index + 1) begin
        credit_init_reg[bundle_index] <= pulse_go_next && pulse_init_next &&
            (pulse_bundle_next == bundle_index[BUNDLE_W-1:0]);
      end
    end
  end

endmodule

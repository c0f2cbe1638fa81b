`include "tro_defs.vh"

// Sweep of the flit store's discarded slots. Slots discarded by an
// initialization or a timeout are freed one a cycle, lowest first, and each
// is counted as an initialization or timeout discard of its output bundle.
// The search result is registered and freed in the next cycle, and the search
// skips that slot meanwhile, so it is not found twice.
module tro_fs_sweep #(
    parameter BUNDLES = `TRO_BUNDLES,
    parameter SLOTS   = `TRO_STORE_SLOTS
) (
    input wire clk,
    input wire rst_n,

    // Slot table
    input wire [                 SLOTS-1:0] discarded,
    input wire [SLOTS*`TRO_BUNDLE_ID_W-1:0] out_bundle,
    input wire [                 SLOTS-1:0] init_kind,

    // Slot freed this cycle
    output wire                      sweep_go,
    output wire [`TRO_SLOT_ID_W-1:0] sweep_slot,
    output wire [         SLOTS-1:0] sweep_hot,

    // Counter events, one cycle after the slot is freed
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_timeout_discard,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_init_discard
);

  localparam SLOT_W = `TRO_SLOT_ID_W;
  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
  localparam AMOUNT_W = `TRO_EVENT_AMOUNT_W;

  reg sweep_valid_reg;
  reg [SLOT_W-1:0] sweep_slot_reg;
  reg [SLOTS-1:0] sweep_hot_reg;
  wire [SLOT_W-1:0] found_slot;

  integer bundle_index;

  // Lowest discarded slot not being freed now
  wire [SLOTS-1:0] waiting = discarded & ~sweep_hot_reg;
  wire waiting_any;
  wire [SLOTS-1:0] first;

  tro_first_set #(
      .WIDTH  (SLOTS),
      .INDEX_W(SLOT_W)
  ) u_first_waiting (
      .bits (waiting),
      .any  (waiting_any),
      .first(first),
      .index(found_slot)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_valid_reg <= 1'b0;
      sweep_slot_reg  <= {SLOT_W{1'b0}};
      sweep_hot_reg   <= {SLOTS{1'b0}};
    end else begin
      sweep_valid_reg <= waiting_any;
      sweep_slot_reg  <= found_slot;
      sweep_hot_reg   <= first;
    end
  end

  assign sweep_go   = sweep_valid_reg;
  assign sweep_slot = sweep_slot_reg;
  assign sweep_hot  = sweep_hot_reg;

  // Discard counts
  reg [BUNDLES*AMOUNT_W-1:0] init_amount;
  reg [BUNDLES*AMOUNT_W-1:0] timeout_amount;
  reg [BUNDLES*AMOUNT_W-1:0] init_amount_reg;
  reg [BUNDLES*AMOUNT_W-1:0] timeout_amount_reg;

  always @(*) begin
    init_amount = {(BUNDLES * AMOUNT_W) {1'b0}};
    timeout_amount = {(BUNDLES * AMOUNT_W) {1'b0}};
    for (bundle_index = 0; bundle_index < BUNDLES; bundle_index = bundle_index + 1) begin
      if (sweep_valid_reg &&
          (out_bundle[sweep_slot_reg*BUNDLE_W+:BUNDLE_W] == bundle_index[BUNDLE_W-1:0])) begin
        init_amount[bundle_index*AMOUNT_W] = init_kind[sweep_slot_reg];
        timeout_amount[bundle_index*AMOUNT_W] = !init_kind[sweep_slot_reg];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      init_amount_reg <= {(BUNDLES * AMOUNT_W) {1'b0}};
      timeout_amount_reg <= {(BUNDLES * AMOUNT_W) {1'b0}};
    end else begin
      init_amount_reg <= init_amount;
      timeout_amount_reg <= timeout_amount;
    end
  end

  assign ev_init_discard = init_amount_reg;
  assign ev_timeout_discard = timeout_amount_reg;

endmodule

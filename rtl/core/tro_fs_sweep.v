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
  reg [SLOT_W-1:0] found_slot;

  integer bundle_index;

  // Lowest discarded slot not being freed now, in two levels: the first
  // slot of every block of 16 and the first block that has one. A plain
  // search over all slots is one long carry chain.
  localparam BLOCK_SLOTS = (SLOTS < 16) ? SLOTS : 16;
  localparam BLOCKS = SLOTS / BLOCK_SLOTS;

  wire [        SLOTS-1:0] waiting = discarded & ~sweep_hot_reg;
  wire [        SLOTS-1:0] first;
  wire [       BLOCKS-1:0] block_any;
  wire [       BLOCKS-1:0] block_first;
  wire [BLOCKS*SLOT_W-1:0] block_slot;

  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      localparam integer BLOCK_BASE = block * BLOCK_SLOTS;
      wire    [BLOCK_SLOTS-1:0] block_bits = waiting[block*BLOCK_SLOTS+:BLOCK_SLOTS];
      wire    [BLOCK_SLOTS-1:0] block_hot = block_bits & (~block_bits + 1'b1);
      reg     [     SLOT_W-1:0] hot_slot;
      integer                   bit_index;

      always @(*) begin
        hot_slot = BLOCK_BASE[SLOT_W-1:0];
        for (bit_index = 0; bit_index < BLOCK_SLOTS; bit_index = bit_index + 1) begin
          if (block_hot[bit_index]) begin
            hot_slot = hot_slot | bit_index[SLOT_W-1:0];
          end
        end
      end

      assign block_any[block] = |block_bits;
      assign block_slot[block*SLOT_W+:SLOT_W] = hot_slot;
      assign first[block*BLOCK_SLOTS+:BLOCK_SLOTS] = block_hot & {BLOCK_SLOTS{block_first[block]}};
    end
  endgenerate

  assign block_first = block_any & (~block_any + 1'b1);

  integer block_index;

  always @(*) begin
    found_slot = {SLOT_W{1'b0}};
    for (block_index = 0; block_index < BLOCKS; block_index = block_index + 1) begin
      found_slot = found_slot |
          (block_slot[block_index*SLOT_W+:SLOT_W] & {SLOT_W{block_first[block_index]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_valid_reg <= 1'b0;
      sweep_slot_reg  <= {SLOT_W{1'b0}};
      sweep_hot_reg   <= {SLOTS{1'b0}};
    end else begin
      sweep_valid_reg <= |waiting;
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

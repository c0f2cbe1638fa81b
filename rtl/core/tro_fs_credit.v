`include "tro_defs.vh"

// Credit grants of the flit store. Every bundle and VC owns its outstanding
// credits (granted and not yet returned by a freed slot), takes them from its
// reservation first and then from the shared pool, and never holds more than
// the reorder window. Shared grants go round robin over the streams, starting
// after the last stream that got one, so a loaded pool is split evenly and no
// bundle and VC can hold the others to their reservations. Grants are checked
// against a pool figure that is one cycle old, so we subtract the shared
// grants of the last cycle and hold the pool after an initialization until
// its orphaned slots are counted. An orphan is a released slot whose input
// bundle was initialized since.
module tro_fs_credit #(
    parameter BUNDLES = `TRO_BUNDLES,
    parameter SLOTS   = `TRO_STORE_SLOTS,
    parameter WRITERS = `TRO_PATHS + 1,
    parameter WINDOW  = `TRO_BSN_WINDOW,
    parameter RET_W   = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [BUNDLES*`TRO_VCS*`TRO_SLOT_ID_W-1:0] cfg_reserve,

    // Initialization of one bundle
    input wire                        init_valid,
    input wire [`TRO_BUNDLE_ID_W-1:0] init_bundle,

    // Credits returned this cycle per bundle and VC
    input wire [BUNDLES*`TRO_VCS*RET_W-1:0] return_count,

    // Occupied slots that carry no credit
    input wire [`TRO_SLOT_ID_W:0] orphan_count,

    output wire [BUNDLES*`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count
);

  localparam VCS = `TRO_VCS;
  localparam STREAMS = BUNDLES * VCS;
  localparam SLOT_W = `TRO_SLOT_ID_W;
  localparam OUT_W = `TRO_SLOT_ID_W + 1;
  localparam CREDIT_W = `TRO_CREDIT_W;
  localparam SUM_W = OUT_W + 4;
  localparam RANK_W = 5;
  localparam HOLDOFF = 4;
  localparam integer POOL_SLOTS = SLOTS - WRITERS;
  localparam [SUM_W-1:0] POOL = POOL_SLOTS[SUM_W-1:0];
  localparam [OUT_W-1:0] CAP = WINDOW[OUT_W-1:0];
  localparam integer STREAM_TOTAL = BUNDLES * VCS;
  localparam [RANK_W-1:0] TURNS = STREAM_TOTAL[RANK_W-1:0];

  reg [STREAMS*OUT_W-1:0] outstanding_reg;
  reg [STREAMS*CREDIT_W-1:0] granted_reg;
  reg [SUM_W-1:0] used_sum_reg;
  reg [RANK_W-1:0] shared_last_reg;
  reg [RANK_W-1:0] first_reg;
  reg [2:0] holdoff_reg;

  // Pool still free for shared grants
  wire [          SUM_W-1:0] pool_taken = used_sum_reg +
      {{(SUM_W - RANK_W) {1'b0}}, shared_last_reg} +
      {{(SUM_W - OUT_W) {1'b0}}, orphan_count};
  wire pool_left = pool_taken < POOL;
  wire pool_over = pool_taken > POOL;
  wire [SUM_W-1:0] pool_free = pool_left ? POOL - pool_taken : {SUM_W{1'b0}};

  // A reservation raised while the pool is lent out waits for returns.
  // Orphaned slots still hold the reservation of their old bundle, so every
  // grant goes through the pool until they are read
  wire pool_shared = (orphan_count != {(OUT_W) {1'b0}}) || (holdoff_reg != 3'd0);

  reg [STREAMS-1:0] grant_reserved;
  reg [STREAMS-1:0] want_shared;
  reg [STREAMS-1:0] grant_shared;
  reg [SUM_W-1:0] used_sum;
  reg [OUT_W-1:0] outstanding;
  reg [OUT_W-1:0] reserve;
  wire [STREAMS-1:0] init_stream;

  integer stream_index;
  integer offset;
  integer shift;

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_init_stream
      localparam integer BUNDLE_INDEX = stream >> 1;
      localparam [`TRO_BUNDLE_ID_W-1:0] BUNDLE = BUNDLE_INDEX[`TRO_BUNDLE_ID_W-1:0];
      assign init_stream[stream] = init_valid && (init_bundle == BUNDLE);
    end
  endgenerate

  // Reservation grants and shared requests
  always @(*) begin
    grant_reserved = {STREAMS{1'b0}};
    want_shared = {STREAMS{1'b0}};
    used_sum = {SUM_W{1'b0}};
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      outstanding = outstanding_reg[stream_index*OUT_W+:OUT_W];
      reserve = {1'b0, cfg_reserve[stream_index*SLOT_W+:SLOT_W]};
      used_sum = used_sum + {{(SUM_W - OUT_W) {1'b0}}, (outstanding > reserve) ? outstanding : reserve};
      if (!init_stream[stream_index] && (outstanding < CAP)) begin
        if ((outstanding < reserve) && !pool_shared && !pool_over) begin
          grant_reserved[stream_index] = 1'b1;
        end else if (holdoff_reg == 3'd0) begin
          want_shared[stream_index] = 1'b1;
        end
      end
    end
  end

  // Shared grants in turn from first_reg
  reg [STREAMS-1:0] want_turn;
  reg [STREAMS-1:0] grant_turn;
  reg [RANK_W-1:0] rank;
  reg [RANK_W-1:0] first_next;

  always @(*) begin
    want_turn = {STREAMS{1'b0}};
    for (shift = 0; shift < STREAMS; shift = shift + 1) begin
      if (first_reg == shift[RANK_W-1:0]) begin
        for (offset = 0; offset < STREAMS; offset = offset + 1) begin
          want_turn[offset] = want_shared[(offset+shift)%STREAMS];
        end
      end
    end

    grant_turn = {STREAMS{1'b0}};
    rank = {RANK_W{1'b0}};
    first_next = first_reg;
    for (offset = 0; offset < STREAMS; offset = offset + 1) begin
      if (want_turn[offset]) begin
        if ({{(SUM_W - RANK_W) {1'b0}}, rank} < pool_free) begin
          grant_turn[offset] = 1'b1;
          first_next = first_reg + offset[RANK_W-1:0] + 1'b1;
        end
        rank = rank + 1'b1;
      end
    end
    if (first_next >= TURNS) begin
      first_next = first_next - TURNS;
    end

    grant_shared = {STREAMS{1'b0}};
    for (shift = 0; shift < STREAMS; shift = shift + 1) begin
      if (first_reg == shift[RANK_W-1:0]) begin
        for (offset = 0; offset < STREAMS; offset = offset + 1) begin
          grant_shared[(offset+shift)%STREAMS] = grant_turn[offset];
        end
      end
    end
  end

  wire [STREAMS-1:0] grant = grant_reserved | grant_shared;

  // Outstanding and cumulative counts
  reg [RANK_W-1:0] shared_count;

  always @(*) begin
    shared_count = {RANK_W{1'b0}};
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      shared_count = shared_count + grant_shared[stream_index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {(STREAMS * OUT_W) {1'b0}};
      granted_reg <= {(STREAMS * CREDIT_W) {1'b0}};
      used_sum_reg <= {SUM_W{1'b0}};
      shared_last_reg <= {RANK_W{1'b0}};
      first_reg <= {RANK_W{1'b0}};
      holdoff_reg <= 3'd0;
    end else begin
      for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
        if (init_stream[stream_index]) begin
          outstanding_reg[stream_index*OUT_W+:OUT_W]   <= {OUT_W{1'b0}};
          granted_reg[stream_index*CREDIT_W+:CREDIT_W] <= {CREDIT_W{1'b0}};
        end else begin
          outstanding_reg[stream_index*OUT_W+:OUT_W] <=
              outstanding_reg[stream_index*OUT_W+:OUT_W] + {{(OUT_W - 1) {1'b0}}, grant[stream_index]} -
              {{(OUT_W - RET_W) {1'b0}}, return_count[stream_index*RET_W+:RET_W]};
          granted_reg[stream_index*CREDIT_W+:CREDIT_W] <=
              granted_reg[stream_index*CREDIT_W+:CREDIT_W] + grant[stream_index];
        end
      end
      used_sum_reg <= used_sum;
      shared_last_reg <= shared_count;
      first_reg <= first_next;
      if (init_valid) begin
        holdoff_reg <= HOLDOFF[2:0];
      end else if (holdoff_reg != 3'd0) begin
        holdoff_reg <= holdoff_reg - 1'b1;
      end
    end
  end

  assign credit_count = granted_reg;

endmodule

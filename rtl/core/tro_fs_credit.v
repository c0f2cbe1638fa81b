`include "tro_defs.vh"

// Credit grants of the flit store. Every bundle and VC owns its outstanding
// credits (granted and not yet returned by a freed slot), takes them from its
// reservation first and then from the shared pool, and never holds more than
// the reorder window. Shared grants go round robin over the streams, starting
// after the last stream that got one, but only to a stream whose unused
// credits (granted and not yet used by a stored flit) are below its idle
// limit: IDLE_BASE plus the flits it stored in the previous 128-cycle epoch.
// So the pool follows the VCs the partner sends on, and a VC it has nothing
// for holds few credits. Grants are checked against a pool figure that is two
// cycles old, so we subtract the shared grants of the last two cycles, and
// hold the pool after an initialization or a reservation change until the
// figure has caught up. An orphan is a released slot whose input bundle was
// initialized since. Returns, stored flits and reservations are registered on
// the way in, so a freed slot's credit comes back one cycle late.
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
    input wire [BUNDLES-1:0] init_bundles,

    // Credits returned this cycle per bundle and VC
    input wire [BUNDLES*`TRO_VCS*RET_W-1:0] return_count,

    // Credit used by a new flit stored this cycle
    input wire                        used_valid,
    input wire [`TRO_BUNDLE_ID_W-1:0] used_bundle,
    input wire                        used_vc,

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
  localparam HOLDOFF = 5;
  localparam [OUT_W-1:0] IDLE_BASE = 16;
  localparam EPOCH_W = 7;
  localparam USED_W = EPOCH_W + 1;
  localparam integer POOL_SLOTS = SLOTS - WRITERS;
  localparam [OUT_W-1:0] CAP = WINDOW[OUT_W-1:0];
  localparam integer STREAM_TOTAL = BUNDLES * VCS;
  localparam [RANK_W-1:0] TURNS = STREAM_TOTAL[RANK_W-1:0];

  reg [STREAMS*SLOT_W-1:0] reserve_reg;
  reg [STREAMS*RET_W-1:0] return_reg;
  reg [STREAMS*OUT_W-1:0] outstanding_reg;
  reg [STREAMS*OUT_W-1:0] unused_reg;
  reg [STREAMS-1:0] grant_last_reg;
  reg [STREAMS-1:0] used_reg;
  reg [EPOCH_W-1:0] epoch_reg;
  reg [STREAMS*USED_W-1:0] epoch_used_reg;
  reg [STREAMS*OUT_W-1:0] idle_limit_reg;
  reg [STREAMS*CREDIT_W-1:0] granted_reg;
  reg [SUM_W-1:0] used_sum_reg;
  reg [RANK_W-1:0] shared_last_reg;
  reg [RANK_W-1:0] first_reg;
  reg [2:0] holdoff_reg;

  // Pool room, registered from last cycle's figures. The shared grants of
  // last cycle are taken off it again, so the room a grant sees is never more
  // than what is really free. The room is signed, because reservations may
  // hold more than the pool.
  localparam ROOM_W = SUM_W + 1;
  localparam [ROOM_W-1:0] POOL_ROOM = POOL_SLOTS[ROOM_W-1:0];

  reg [ROOM_W-1:0] room_reg;

  wire [SUM_W-1:0] pool_taken = used_sum_reg +
      {{(SUM_W - RANK_W) {1'b0}}, shared_last_reg} +
      {{(SUM_W - OUT_W) {1'b0}}, orphan_count};
  wire [ROOM_W-1:0] room = room_reg - {{(ROOM_W - RANK_W) {1'b0}}, shared_last_reg};
  wire pool_over = room[ROOM_W-1];
  wire room_wide = room >= {{(ROOM_W - RANK_W) {1'b0}}, TURNS};
  wire [RANK_W-1:0] pool_free = pool_over ? {RANK_W{1'b0}} : room_wide ? TURNS : room[RANK_W-1:0];

  // A reservation raised while the pool is lent out waits for returns.
  // Orphaned slots still hold the reservation of their old bundle, so every
  // grant goes through the pool until they are read. A changed reservation
  // reaches the pool figure three cycles later, so grants pause until then.
  wire reserve_change = cfg_reserve != reserve_reg;
  wire pool_shared = (orphan_count != {(OUT_W) {1'b0}}) || (holdoff_reg != 3'd0);

  reg [STREAMS-1:0] grant_reserved;
  reg [STREAMS-1:0] want_shared;
  reg [STREAMS-1:0] grant_shared;
  reg [SUM_W-1:0] used_sum;
  reg [OUT_W-1:0] outstanding;
  reg [OUT_W-1:0] reserve;
  wire [STREAMS-1:0] init_stream;

  integer stream_index;
  integer other;

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_init_stream
      localparam integer BUNDLE_INDEX = stream >> 1;
      assign init_stream[stream] = init_bundles[BUNDLE_INDEX];
    end
  endgenerate

  // Reservation grants and shared requests
  always @(*) begin
    grant_reserved = {STREAMS{1'b0}};
    want_shared = {STREAMS{1'b0}};
    used_sum = {SUM_W{1'b0}};
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      outstanding = outstanding_reg[stream_index*OUT_W+:OUT_W];
      reserve = {1'b0, reserve_reg[stream_index*SLOT_W+:SLOT_W]};
      used_sum = used_sum + {{(SUM_W - OUT_W) {1'b0}}, (outstanding > reserve) ? outstanding : reserve};
      if (!init_stream[stream_index] && (outstanding < CAP)) begin
        if ((outstanding < reserve) && !pool_shared && !pool_over) begin
          grant_reserved[stream_index] = 1'b1;
        end else if ((holdoff_reg == 3'd0) &&
                     (unused_reg[stream_index*OUT_W+:OUT_W] <
                      idle_limit_reg[stream_index*OUT_W+:OUT_W])) begin
          want_shared[stream_index] = 1'b1;
        end
      end
    end
  end

  // Shared grants in turn from first_reg. The rank of a request is the
  // number of requests before it in the turn, counted under a mask that
  // depends on first_reg alone, so no rotation sits in the grant path.
  reg [STREAMS*STREAMS-1:0] earlier;
  reg [RANK_W-1:0] rank;
  reg [RANK_W-1:0] first_next;

  always @(*) begin
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      for (other = 0; other < STREAMS; other = other + 1) begin
        if (first_reg <= stream_index[RANK_W-1:0]) begin
          earlier[stream_index*STREAMS+other] = (other[RANK_W-1:0] >= first_reg) &&
              (other < stream_index);
        end else begin
          earlier[stream_index*STREAMS+other] = (other[RANK_W-1:0] >= first_reg) ||
              (other < stream_index);
        end
      end
    end

    grant_shared = {STREAMS{1'b0}};
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      rank = {RANK_W{1'b0}};
      for (other = 0; other < STREAMS; other = other + 1) begin
        rank = rank + {{(RANK_W - 1) {1'b0}},
                       want_shared[other] && earlier[stream_index*STREAMS+other]};
      end
      grant_shared[stream_index] = want_shared[stream_index] && (rank < pool_free);
    end

    // The turn goes on after the last stream granted
    first_next = first_reg;
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      if (grant_shared[stream_index] &&
          !(|(grant_shared & ~earlier[stream_index*STREAMS+:STREAMS] &
              ~({{(STREAMS - 1) {1'b0}}, 1'b1} << stream_index)))) begin
        first_next = (stream_index + 1 < STREAMS) ? stream_index[RANK_W-1:0] + 1'b1 :
            {RANK_W{1'b0}};
      end
    end
  end

  wire [STREAMS-1:0] grant = grant_reserved | grant_shared;

  // Outstanding, unused and cumulative counts. Both sums with and without
  // this cycle's grant are formed from flops, and the late grant only selects
  // one. The unused count takes the grant a cycle late, off the grant path,
  // so a stream can get one shared credit past its idle limit. A flit stored
  // with no unused credit left (a partner sending beyond its credit within
  // the window) leaves the unused count at zero.
  reg [RANK_W-1:0] shared_count;
  reg [STREAMS*OUT_W-1:0] kept;
  reg [STREAMS*OUT_W-1:0] kept_plus;
  reg [STREAMS*OUT_W-1:0] unused_kept;
  reg [STREAMS*OUT_W-1:0] unused_plus;
  reg [STREAMS*CREDIT_W-1:0] granted_plus;

  always @(*) begin
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      kept[stream_index*OUT_W+:OUT_W] = outstanding_reg[stream_index*OUT_W+:OUT_W] -
          {{(OUT_W - RET_W) {1'b0}}, return_reg[stream_index*RET_W+:RET_W]};
      kept_plus[stream_index*OUT_W+:OUT_W] = kept[stream_index*OUT_W+:OUT_W] + 1'b1;
      unused_kept[stream_index*OUT_W+:OUT_W] = unused_reg[stream_index*OUT_W+:OUT_W];
      if (used_reg[stream_index] && (unused_reg[stream_index*OUT_W+:OUT_W] != {OUT_W{1'b0}})) begin
        unused_kept[stream_index*OUT_W+:OUT_W] = unused_reg[stream_index*OUT_W+:OUT_W] - 1'b1;
      end
      unused_plus[stream_index*OUT_W+:OUT_W] = unused_kept[stream_index*OUT_W+:OUT_W] + 1'b1;
      granted_plus[stream_index*CREDIT_W+:CREDIT_W] =
          granted_reg[stream_index*CREDIT_W+:CREDIT_W] + 1'b1;
    end
  end

  always @(*) begin
    shared_count = {RANK_W{1'b0}};
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      shared_count = shared_count + grant_shared[stream_index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_reg <= {(STREAMS * SLOT_W) {1'b0}};
      return_reg <= {(STREAMS * RET_W) {1'b0}};
      outstanding_reg <= {(STREAMS * OUT_W) {1'b0}};
      unused_reg <= {(STREAMS * OUT_W) {1'b0}};
      grant_last_reg <= {STREAMS{1'b0}};
      used_reg <= {STREAMS{1'b0}};
      epoch_reg <= {EPOCH_W{1'b0}};
      epoch_used_reg <= {(STREAMS * USED_W) {1'b0}};
      idle_limit_reg <= {STREAMS{IDLE_BASE}};
      granted_reg <= {(STREAMS * CREDIT_W) {1'b0}};
      used_sum_reg <= {SUM_W{1'b0}};
      room_reg <= POOL_ROOM;
      shared_last_reg <= {RANK_W{1'b0}};
      first_reg <= {RANK_W{1'b0}};
      holdoff_reg <= 3'd0;
    end else begin
      reserve_reg <= cfg_reserve;
      for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
        // A return of a stream that is initialized now refers to zeroed credits
        return_reg[stream_index*RET_W+:RET_W] <= init_stream[stream_index] ?
            {RET_W{1'b0}} : return_count[stream_index*RET_W+:RET_W];
        used_reg[stream_index] <= used_valid && !init_stream[stream_index] &&
            ({used_bundle, used_vc} == stream_index[`TRO_BUNDLE_ID_W:0]);
        if (init_stream[stream_index]) begin
          outstanding_reg[stream_index*OUT_W+:OUT_W]   <= {OUT_W{1'b0}};
          unused_reg[stream_index*OUT_W+:OUT_W]        <= {OUT_W{1'b0}};
          granted_reg[stream_index*CREDIT_W+:CREDIT_W] <= {CREDIT_W{1'b0}};
        end else begin
          outstanding_reg[stream_index*OUT_W+:OUT_W] <= grant[stream_index] ?
              kept_plus[stream_index*OUT_W+:OUT_W] : kept[stream_index*OUT_W+:OUT_W];
          unused_reg[stream_index*OUT_W+:OUT_W] <= grant_last_reg[stream_index] ?
              unused_plus[stream_index*OUT_W+:OUT_W] : unused_kept[stream_index*OUT_W+:OUT_W];
          if (grant[stream_index]) begin
            granted_reg[stream_index*CREDIT_W+:CREDIT_W] <=
                granted_plus[stream_index*CREDIT_W+:CREDIT_W];
          end
        end
      end
      grant_last_reg <= grant;
      used_sum_reg <= used_sum;

      // Idle limits from the flits stored in each epoch
      epoch_reg <= epoch_reg + 1'b1;
      for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
        if (epoch_reg == {EPOCH_W{1'b1}}) begin
          epoch_used_reg[stream_index*USED_W+:USED_W] <= {
            {(USED_W - 1) {1'b0}}, used_reg[stream_index]
          };
          idle_limit_reg[stream_index*OUT_W+:OUT_W] <= IDLE_BASE +
              {{(OUT_W - USED_W) {1'b0}}, epoch_used_reg[stream_index*USED_W+:USED_W]};
        end else if (used_reg[stream_index]) begin
          epoch_used_reg[stream_index*USED_W+:USED_W] <=
              epoch_used_reg[stream_index*USED_W+:USED_W] + 1'b1;
        end
      end
      room_reg <= POOL_ROOM - {1'b0, pool_taken};
      shared_last_reg <= shared_count;
      first_reg <= first_next;
      if ((|init_bundles) || reserve_change) begin
        holdoff_reg <= HOLDOFF[2:0];
      end else if (holdoff_reg != 3'd0) begin
        holdoff_reg <= holdoff_reg - 1'b1;
      end
    end
  end

  assign credit_count = granted_reg;

endmodule

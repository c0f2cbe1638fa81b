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
// the way in, so a freed slot's credit comes back one cycle late. A grant
// reaches the outstanding count one cycle late too, and every compare on that
// count is made a cycle ahead, so no carry chain follows the grant.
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
  reg [STREAMS*OUT_W-1:0] settled_reg;
  reg [STREAMS*OUT_W-1:0] held_reg;
  reg [STREAMS-1:0] below_reserve_reg;
  reg [STREAMS-1:0] below_reserve_plus_reg;
  reg [STREAMS-1:0] below_cap_reg;
  reg [STREAMS-1:0] below_cap_plus_reg;
  reg [STREAMS-1:0] idle_room_reg;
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

  // Last cycle's shared grants are at most one per stream, so only the low
  // bits of the room take part in the subtraction. A room of 32 or more
  // leaves a full turn, and a negative one none.
  wire room_negative = room_reg[ROOM_W-1];
  wire room_high = |room_reg[ROOM_W-2:RANK_W];
  wire [RANK_W:0] room_low = {1'b0, room_reg[RANK_W-1:0]} - {1'b0, shared_last_reg};
  wire pool_over = room_negative || (!room_high && room_low[RANK_W]);
  wire room_wide = room_high || (!room_low[RANK_W] && (room_low[RANK_W-1:0] >= TURNS));
  wire [RANK_W-1:0] pool_free = pool_over ? {RANK_W{1'b0}} :
      room_wide ? TURNS : room_low[RANK_W-1:0];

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
  reg under_cap;
  reg under_reserve;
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

  // Slots held per stream, the larger of its outstanding count and its
  // reservation. Last cycle's grant adds to that only above the reservation.
  always @(*) begin
    used_sum = {SUM_W{1'b0}};
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      used_sum = used_sum + {{(SUM_W - OUT_W) {1'b0}}, held_reg[stream_index*OUT_W+:OUT_W]} +
          {{(SUM_W - 1) {1'b0}}, grant_last_reg[stream_index] && !below_reserve_reg[stream_index]};
    end
  end

  // Reservation grants and shared requests
  always @(*) begin
    grant_reserved = {STREAMS{1'b0}};
    want_shared = {STREAMS{1'b0}};
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      under_cap = grant_last_reg[stream_index] ? below_cap_plus_reg[stream_index] :
          below_cap_reg[stream_index];
      under_reserve = grant_last_reg[stream_index] ? below_reserve_plus_reg[stream_index] :
          below_reserve_reg[stream_index];
      if (!init_stream[stream_index] && under_cap) begin
        if (under_reserve && !pool_shared && !pool_over) begin
          grant_reserved[stream_index] = 1'b1;
        end else if ((holdoff_reg == 3'd0) && idle_room_reg[stream_index]) begin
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

  // Outstanding, unused and cumulative counts. The settled count is the
  // outstanding count without last cycle's grant, so the grant only sets a
  // flop and the next cycle adds it in from there. The compares of the
  // outstanding count against the window and the reservation are made on the
  // next settled count, with and without a grant on top, and the grant flop
  // picks one. The unused count likewise takes the grant a cycle late, so a
  // stream can get one shared credit past its idle limit. A flit stored with
  // no unused credit left (a partner sending beyond its credit within the
  // window) leaves the unused count at zero.
  reg [RANK_W-1:0] shared_count;
  reg [STREAMS*OUT_W-1:0] settled_next;
  reg [STREAMS*OUT_W-1:0] settled_plus;
  reg [STREAMS*OUT_W-1:0] unused_kept;
  reg [STREAMS*OUT_W-1:0] unused_next;
  reg [STREAMS*OUT_W-1:0] idle_limit_next;
  reg [STREAMS*CREDIT_W-1:0] granted_plus;
  reg [OUT_W-1:0] reserve_next;
  reg [STREAMS*OUT_W-1:0] held_next;
  reg [STREAMS-1:0] below_reserve_next;
  reg [STREAMS-1:0] below_reserve_plus_next;
  reg [STREAMS-1:0] below_cap_next;
  reg [STREAMS-1:0] below_cap_plus_next;
  reg [STREAMS-1:0] idle_room_next;

  always @(*) begin
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      settled_next[stream_index*OUT_W+:OUT_W] = {OUT_W{1'b0}};
      if (!init_stream[stream_index]) begin
        settled_next[stream_index*OUT_W+:OUT_W] = settled_reg[stream_index*OUT_W+:OUT_W] -
            {{(OUT_W - RET_W) {1'b0}}, return_reg[stream_index*RET_W+:RET_W]} +
            {{(OUT_W - 1) {1'b0}}, grant_last_reg[stream_index]};
      end
      settled_plus[stream_index*OUT_W+:OUT_W] = settled_next[stream_index*OUT_W+:OUT_W] + 1'b1;

      unused_kept[stream_index*OUT_W+:OUT_W]  = unused_reg[stream_index*OUT_W+:OUT_W];
      if (used_reg[stream_index] && (unused_reg[stream_index*OUT_W+:OUT_W] != {OUT_W{1'b0}})) begin
        unused_kept[stream_index*OUT_W+:OUT_W] = unused_reg[stream_index*OUT_W+:OUT_W] - 1'b1;
      end
      unused_next[stream_index*OUT_W+:OUT_W] = {OUT_W{1'b0}};
      if (!init_stream[stream_index]) begin
        unused_next[stream_index*OUT_W+:OUT_W] = unused_kept[stream_index*OUT_W+:OUT_W] +
            {{(OUT_W - 1) {1'b0}}, grant_last_reg[stream_index]};
      end

      idle_limit_next[stream_index*OUT_W+:OUT_W] = idle_limit_reg[stream_index*OUT_W+:OUT_W];
      if (epoch_reg == {EPOCH_W{1'b1}}) begin
        idle_limit_next[stream_index*OUT_W+:OUT_W] = IDLE_BASE +
            {{(OUT_W - USED_W) {1'b0}}, epoch_used_reg[stream_index*USED_W+:USED_W]};
      end

      granted_plus[stream_index*CREDIT_W+:CREDIT_W] =
          granted_reg[stream_index*CREDIT_W+:CREDIT_W] + 1'b1;

      // Compares for the next cycle
      reserve_next = {1'b0, cfg_reserve[stream_index*SLOT_W+:SLOT_W]};
      held_next[stream_index*OUT_W+:OUT_W] =
          (settled_next[stream_index*OUT_W+:OUT_W] > reserve_next) ?
          settled_next[stream_index*OUT_W+:OUT_W] : reserve_next;
      below_reserve_next[stream_index] = settled_next[stream_index*OUT_W+:OUT_W] < reserve_next;
      below_reserve_plus_next[stream_index] = settled_plus[stream_index*OUT_W+:OUT_W] < reserve_next;
      below_cap_next[stream_index] = settled_next[stream_index*OUT_W+:OUT_W] < CAP;
      below_cap_plus_next[stream_index] = settled_plus[stream_index*OUT_W+:OUT_W] < CAP;
      idle_room_next[stream_index] = init_stream[stream_index] ||
          (unused_next[stream_index*OUT_W+:OUT_W] < idle_limit_next[stream_index*OUT_W+:OUT_W]);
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
      settled_reg <= {(STREAMS * OUT_W) {1'b0}};
      held_reg <= {(STREAMS * OUT_W) {1'b0}};
      below_reserve_reg <= {STREAMS{1'b0}};
      below_reserve_plus_reg <= {STREAMS{1'b0}};
      below_cap_reg <= {STREAMS{1'b1}};
      below_cap_plus_reg <= {STREAMS{1'b1}};
      idle_room_reg <= {STREAMS{1'b1}};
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
          granted_reg[stream_index*CREDIT_W+:CREDIT_W] <= {CREDIT_W{1'b0}};
        end else if (grant[stream_index]) begin
          granted_reg[stream_index*CREDIT_W+:CREDIT_W] <=
              granted_plus[stream_index*CREDIT_W+:CREDIT_W];
        end
      end
      settled_reg <= settled_next;
      unused_reg <= unused_next;
      held_reg <= held_next;
      below_reserve_reg <= below_reserve_next;
      below_reserve_plus_reg <= below_reserve_plus_next;
      below_cap_reg <= below_cap_next;
      below_cap_plus_reg <= below_cap_plus_next;
      idle_room_reg <= idle_room_next;
      grant_last_reg <= grant;
      used_sum_reg <= used_sum;

      // Idle limits from the flits stored in each epoch. An initialization
      // starts the stream's limit and count again, and a flit stored before
      // it no longer counts.
      epoch_reg <= epoch_reg + 1'b1;
      for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
        if (init_stream[stream_index]) begin
          idle_limit_reg[stream_index*OUT_W+:OUT_W]   <= IDLE_BASE;
          epoch_used_reg[stream_index*USED_W+:USED_W] <= {USED_W{1'b0}};
        end else begin
          idle_limit_reg[stream_index*OUT_W+:OUT_W] <= idle_limit_next[stream_index*OUT_W+:OUT_W];
          if (epoch_reg == {EPOCH_W{1'b1}}) begin
            epoch_used_reg[stream_index*USED_W+:USED_W] <= {
              {(USED_W - 1) {1'b0}}, used_reg[stream_index]
            };
          end else if (used_reg[stream_index]) begin
            epoch_used_reg[stream_index*USED_W+:USED_W] <=
                epoch_used_reg[stream_index*USED_W+:USED_W] + 1'b1;
          end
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

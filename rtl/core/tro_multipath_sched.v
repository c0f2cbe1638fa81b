`include "tro_defs.vh"

// Multipath scheduler. Each grant from the switch waits in the holding
// register of its output bundle until one of the bundle's paths can take it,
// and then goes to the path picked by smooth weighted round robin among the
// usable paths whose link transmit takes a new flit in that cycle. The held
// grants share one offer bus in round robin. Replay requests of marked data
// entries are offered, one at a time, to the healthiest usable path of the
// bundle other than the original, to the original when no other is usable,
// and wake a standby path when it is the only alternate. The room of each
// path and of each output bundle is registered, and every take is counted
// against the registered room until the room has seen it.
module tro_multipath_sched #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input wire [               BUNDLES-1:0] bundle_init,

    // Path state from the path manager and the paths
    input  wire [  PATHS*`TRO_WEIGHT_W-1:0] path_weight,
    input  wire [  PATHS*`TRO_PSTATE_W-1:0] path_state,
    input  wire [  PATHS*`TRO_HEALTH_W-1:0] path_health,
    input  wire [PATHS*`TRO_POSITION_W-1:0] path_position,
    input  wire [                PATHS-1:0] path_usable,
    input  wire [                PATHS-1:0] path_standby,
    input  wire [                PATHS-1:0] room_new,
    input  wire [                PATHS-1:0] room_replay,
    output wire [              BUNDLES-1:0] out_room,

    // New flits from the switch
    input  wire                   s_grant_valid,
    output wire                   s_grant_ready,
    input  wire [`TRO_DESC_W-1:0] s_grant_desc,

    // Replay requests of marked data entries
    input  wire [            PATHS-1:0] s_replay_req,
    input  wire [ PATHS*`TRO_REF_W-1:0] s_replay_ref,
    input  wire [PATHS*`TRO_DESC_W-1:0] s_replay_desc,
    output wire [            PATHS-1:0] s_replay_grant,

    // Per path: new flits and replays to link transmit
    output wire [      PATHS-1:0] m_desc_valid,
    input  wire [      PATHS-1:0] m_desc_ready,
    output wire [`TRO_DESC_W-1:0] m_desc,
    output wire [      PATHS-1:0] m_replay_valid,
    input  wire [      PATHS-1:0] m_replay_ready,
    output wire [ `TRO_REF_W-1:0] m_replay_ref,
    output wire [`TRO_DESC_W-1:0] m_replay_desc,

    // Wake of a standby path needed for a replay
    output wire [PATHS-1:0] wake_req
);

  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
  localparam PATH_W = `TRO_PATH_ID_W;
  localparam WEIGHT_W = `TRO_WEIGHT_W;
  localparam DESC_W = `TRO_DESC_W;
  localparam REF_W = `TRO_REF_W;
  localparam HEALTH_W = `TRO_HEALTH_W;
  localparam POSITION_W = `TRO_POSITION_W;
  localparam PSTATE_W = `TRO_PSTATE_W;

  // Before the first replay position 0 of a bundle comes first
  localparam [POSITION_W-1:0] LAST_POSITION_RESET = {POSITION_W{1'b1}};

  // Round-robin state, signed, wide enough for eight paths of weight 31
  localparam SCORE_W = 11;
  localparam SUM_W = 9;
  localparam AHEAD_W = SCORE_W + 2;
  localparam [SCORE_W-1:0] SCORE_MAX = {1'b0, {(SCORE_W - 1) {1'b1}}};
  localparam [SCORE_W-1:0] SCORE_MIN = {1'b1, {(SCORE_W - 1) {1'b0}}};

  // Descriptor and reference fields
  /* verilator lint_off UNUSEDSIGNAL */
  function [BUNDLE_W-1:0] desc_bundle;
    input [DESC_W-1:0] desc;
    begin
      desc_bundle = desc[`TRO_DESC_BUNDLE];
    end
  endfunction

  function [PATH_W-1:0] ref_path;
    input [REF_W-1:0] reference;
    begin
      ref_path = reference[`TRO_REF_PATH];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Score held to its signed range
  function [SCORE_W-1:0] score_clamp;
    input [SCORE_W:0] wide;
    begin
      if (wide[SCORE_W] != wide[SCORE_W-1]) begin
        score_clamp = wide[SCORE_W] ? SCORE_MIN : SCORE_MAX;
      end else begin
        score_clamp = wide[SCORE_W-1:0];
      end
    end
  endfunction

  // Run flag, low in reset so that no grant is taken
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  // Path table
  reg [BUNDLE_W-1:0] path_bundle[0:PATHS-1];
  reg [WEIGHT_W-1:0] weight     [0:PATHS-1];

  always @* begin : path_table
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      path_bundle[p] = cfg_path_bundle[p*BUNDLE_W+:BUNDLE_W];
      weight[p] = path_weight[p*WEIGHT_W+:WEIGHT_W];
    end
  end

  // Health figures, registered here so that the replay choice starts from
  // registers. A choice may therefore use a figure two cycles old.
  reg [HEALTH_W-1:0] health_reg[0:PATHS-1];

  always @(posedge clk) begin : health_sample
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      health_reg[p] <= path_health[p*HEALTH_W+:HEALTH_W];
    end
  end

  // Position of the path that took each bundle's last replay
  reg [POSITION_W-1:0] last_position_reg[0:BUNDLES-1];

  // Replay rank of every path: DEGRADED after ACTIVE, then the health
  // figure, then the round-robin distance from the bundle's last replay.
  // The distance goes through the path map and arrives last, so it is
  // compared apart from the head of the rank and only breaks its ties.
  reg [HEALTH_W:0] rank_head[0:PATHS-1];
  reg [POSITION_W-1:0] distance[0:PATHS-1];

  always @* begin : replay_rank
    integer                  p;
    reg     [POSITION_W-1:0] position;
    reg                      degraded;

    for (p = 0; p < PATHS; p = p + 1) begin
      position = path_position[p*POSITION_W+:POSITION_W];
      degraded = (path_state[p*PSTATE_W+:PSTATE_W] == `TRO_PSTATE_DEGRADED);
      rank_head[p] = {degraded, health_reg[p]};
      distance[p] = position - last_position_reg[path_bundle[p]] - 1'b1;
    end
  end

  // Lower rank wins, ties of a misconfigured bundle to the lower path
  reg [PATHS*PATHS-1:0] rank_beats;

  always @* begin : rank_order
    integer p;
    integer other;

    for (p = 0; p < PATHS; p = p + 1) begin
      for (other = 0; other < PATHS; other = other + 1) begin
        if (other == p) begin
          rank_beats[p*PATHS+other] = 1'b1;
        end else if (rank_head[p] != rank_head[other]) begin
          rank_beats[p*PATHS+other] = (rank_head[p] < rank_head[other]);
        end else if (distance[p] != distance[other]) begin
          rank_beats[p*PATHS+other] = (distance[p] < distance[other]);
        end else begin
          rank_beats[p*PATHS+other] = (p < other);
        end
      end
    end
  end

  reg [PATHS*PATHS-1:0] target_now;
  reg [PATHS*PATHS-1:0] replay_wake;

  always @* begin : replay_choice
    integer r;
    integer p;
    integer other;
    reg [BUNDLE_W-1:0] bundle;
    reg [PATH_W-1:0]   original;
    reg [PATHS-1:0]    same;
    reg [PATHS-1:0]    alternate;
    reg [PATHS-1:0]    parked;
    reg [PATHS-1:0]    best;
    reg [PATHS-1:0]    first_parked;
    reg [PATHS-1:0]    home;

    for (r = 0; r < PATHS; r = r + 1) begin
      bundle   = desc_bundle(s_replay_desc[r*DESC_W+:DESC_W]);
      original = ref_path(s_replay_ref[r*REF_W+:REF_W]);
      for (p = 0; p < PATHS; p = p + 1) begin
        same[p] = (path_bundle[p] == bundle);
        home[p] = same[p] && path_usable[p] && (original == p[PATH_W-1:0]);
        alternate[p] = same[p] && path_usable[p] && (original != p[PATH_W-1:0]);
        parked[p] = same[p] && path_standby[p] && (original != p[PATH_W-1:0]);
      end

      // Lowest rank
      for (p = 0; p < PATHS; p = p + 1) begin
        best[p] = alternate[p];
        for (other = 0; other < PATHS; other = other + 1) begin
          if (alternate[other] && !rank_beats[p*PATHS+other]) begin
            best[p] = 1'b0;
          end
        end
      end
      first_parked = parked & (~parked + 1'b1);

      if (|alternate) begin
        target_now[r*PATHS+:PATHS]  = best;
        replay_wake[r*PATHS+:PATHS] = {PATHS{1'b0}};
      end else begin
        target_now[r*PATHS+:PATHS]  = home;
        replay_wake[r*PATHS+:PATHS] = first_parked & {PATHS{s_replay_req[r]}};
      end
    end
  end

  // Room of every path, registered because the replay buffer forms it late.
  // The registered room has not yet seen a take of this cycle, so a path
  // that takes a flit or a replay is held off for one cycle. The take is
  // masked in ahead of the registers, which keeps the handshake off the
  // score update.
  wire [PATHS-1:0] taken = (m_desc_valid & m_desc_ready) | (m_replay_valid & m_replay_ready);
  reg  [PATHS-1:0] free_room_reg;
  reg  [PATHS-1:0] replay_room_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_room_reg   <= {PATHS{1'b0}};
      replay_room_reg <= {PATHS{1'b0}};
    end else begin
      free_room_reg   <= room_new & ~taken;
      replay_room_reg <= room_replay & ~taken;
    end
  end

  wire [PATHS-1:0] replay_room = replay_room_reg;

  // Targets are registered, which keeps the choice off the new-flit offer.
  // A request is loaded from its second cycle on, once its target is known.
  // A request is new when it rises or follows a grant.
  reg  [PATHS*PATHS-1:0] replay_target;
  reg  [PATHS-1:0]    replay_seen_reg;
  reg  [PATHS-1:0]    replay_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_seen_reg <= {PATHS{1'b0}};
    end else begin
      replay_seen_reg <= s_replay_req & ~s_replay_grant;
    end
    replay_target <= target_now;
  end

  always @* begin : replay_due
    integer r;

    for (r = 0; r < PATHS; r = r + 1) begin
      replay_ready[r] = s_replay_req[r] && replay_seen_reg[r]
                && (|(replay_target[r*PATHS+:PATHS] & replay_room & path_usable));
    end
  end

  // Replay offer, loaded one at a time from the requesters in round robin
  reg               replay_valid_reg;
  reg  [ PATHS-1:0] replay_path_reg;
  reg  [ PATHS-1:0] replay_source_reg;
  reg  [ REF_W-1:0] replay_ref_reg;
  reg  [DESC_W-1:0] replay_desc_reg;
  reg  [ PATHS-1:0] wake_reg;

  // The offer is withdrawn when its path is no longer usable, and also when
  // the request drops, which a bundle flush can do to a marked entry
  wire              replay_requested = |(replay_source_reg & s_replay_req);

  assign m_replay_valid = replay_path_reg & path_usable & {PATHS{replay_requested && rst_n}};
  assign m_replay_ref   = replay_ref_reg;
  assign m_replay_desc  = replay_desc_reg;

  wire replay_taken = |(m_replay_valid & m_replay_ready);

  assign s_replay_grant = replay_source_reg & {PATHS{replay_taken}};

  wire             replay_load = run_reg && !replay_valid_reg && (|replay_ready);
  wire [PATHS-1:0] replay_pick;

  tro_rr_arbiter #(
      .N(PATHS)
  ) u_replay_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (replay_ready),
      .advance(replay_load),
      .grant  (replay_pick)
  );

  reg [ PATHS-1:0] pick_target;
  reg [ REF_W-1:0] pick_ref;
  reg [DESC_W-1:0] pick_desc;
  reg [ PATHS-1:0] wake_next;

  always @* begin : replay_select
    integer r;

    pick_target = {PATHS{1'b0}};
    pick_ref = {REF_W{1'b0}};
    pick_desc = {DESC_W{1'b0}};
    wake_next = {PATHS{1'b0}};
    for (r = 0; r < PATHS; r = r + 1) begin
      if (replay_pick[r]) begin
        pick_target = pick_target | replay_target[r*PATHS+:PATHS];
        pick_ref = pick_ref | s_replay_ref[r*REF_W+:REF_W];
        pick_desc = pick_desc | s_replay_desc[r*DESC_W+:DESC_W];
      end
      wake_next = wake_next | replay_wake[r*PATHS+:PATHS];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_valid_reg <= 1'b0;
      replay_path_reg <= {PATHS{1'b0}};
      replay_source_reg <= {PATHS{1'b0}};
      wake_reg <= {PATHS{1'b0}};
    end else begin
      if (replay_load) begin
        replay_valid_reg  <= 1'b1;
        replay_path_reg   <= pick_target;
        replay_source_reg <= replay_pick;
      end else if (replay_valid_reg && !(|m_replay_valid)) begin
        replay_valid_reg  <= 1'b0;
        replay_path_reg   <= {PATHS{1'b0}};
        replay_source_reg <= {PATHS{1'b0}};
      end else if (replay_taken) begin
        replay_valid_reg  <= 1'b0;
        replay_path_reg   <= {PATHS{1'b0}};
        replay_source_reg <= {PATHS{1'b0}};
      end
      wake_reg <= wake_next;
    end
    if (replay_load) begin
      replay_ref_reg  <= pick_ref;
      replay_desc_reg <= pick_desc;
    end
  end

  assign wake_req = wake_reg & {PATHS{rst_n}};

  // Path to bundle map, decoded into registers because it is static
  // while the bundle carries traffic and sits early on every choice
  reg  [PATHS-1:0]    bundle_paths [0:BUNDLES-1];
  reg  [BUNDLES-1:0]  path_member  [0:PATHS-1];
  reg  [PATHS*PATHS-1:0] same_bundle;

  always @(posedge clk) begin : bundle_map
    integer b;
    integer p;
    integer other;

    for (b = 0; b < BUNDLES; b = b + 1) begin
      for (p = 0; p < PATHS; p = p + 1) begin
        bundle_paths[b][p] <= (path_bundle[p] == b[BUNDLE_W-1:0]);
        path_member[p][b]  <= (path_bundle[p] == b[BUNDLE_W-1:0]);
      end
    end
    for (p = 0; p < PATHS; p = p + 1) begin
      for (other = 0; other < PATHS; other = other + 1) begin
        same_bundle[p*PATHS+other] <= (path_bundle[p] == path_bundle[other]);
      end
    end
  end

  // Paths kept for a replay. A path is kept while a requested replay would
  // go on it, so that a marked entry goes ahead of any new flit there, also
  // in the cycle its offer is loaded.
  reg [PATHS-1:0] replay_block;

  // In the first cycle of a request its target is not known yet, so every
  // path of the requester's bundle is kept.
  always @* begin : replay_keep
    integer r;

    replay_block = replay_path_reg;
    for (r = 0; r < PATHS; r = r + 1) begin
      if (s_replay_req[r] && replay_seen_reg[r]) begin
        replay_block = replay_block | replay_target[r*PATHS+:PATHS];
      end else if (s_replay_req[r]) begin
        replay_block = replay_block | same_bundle[r*PATHS+:PATHS];
      end
    end
  end

  // Weights for the new-flit scores, registered to keep the weight port
  // off the score update. A weight change reaches the scores a cycle late.
  reg [WEIGHT_W-1:0] score_weight_reg[0:PATHS-1];

  always @(posedge clk) begin : score_weight
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      score_weight_reg[p] <= weight[p];
    end
  end

  // Smooth weighted round robin scores, and each path's score after this
  // round's gain. A path is due when that score is not negative. The due
  // flag is a register, formed a cycle ahead from the next score and the
  // weight that the next cycle will use, which keeps the gain's carry chain
  // off the offers.
  reg [SCORE_W-1:0] score_reg[0:PATHS-1];
  reg [SCORE_W:0] score_gain[0:PATHS-1];

  // Copy of the scores for the pairwise order, which reads each score some
  // twenty times, so that the score itself drives only the gain adders and
  // the round's select. It carries keep, as synthesis would merge it.
  (* keep *)
  reg [SCORE_W-1:0] score_order_reg[0:PATHS-1];
  reg [PATHS-1:0] due_reg;
  wire [PATHS-1:0] path_due = due_reg;

  always @* begin : score_due
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      score_gain[p] = {score_reg[p][SCORE_W-1], score_reg[p]}
                + {{(SCORE_W + 1 - WEIGHT_W) {1'b0}}, score_weight_reg[p]};
    end
  end

  // Paths with room for a new flit make up the bundle's round. The replay
  // wait arrives late, so it is left out of the round and only keeps a
  // path from taking the grant, which keeps it off the score update.
  //
  // Link transmit's ready comes from its own state and the replay offer
  // alone, so we show a new flit only to a path whose ready is high, and
  // every offer is taken in the cycle it is shown. An offer never waits on
  // the shared bus for a busy path.
  //
  // A ready path also needs a score that is not negative after its gain,
  // so a low weight still binds while the heavy path is full for a moment.
  // Scores move only when a grant goes, so when no path of the round is
  // due, every path of the round may take the grant to keep the bundle
  // going. A due path that waits for a replay still holds the others back,
  // because its replay goes ahead at the next free payload buffer.
  //
  // A bundle shows no grant in a cycle in which one of its paths becomes
  // usable or stops being usable, so the round, the due rule and the scores
  // take last cycle's usable flags and come from registers alone. Only the
  // ready, the replay wait and a change of the usable flags arrive late.
  //
  // The round's room is formed a cycle ahead, in two copies that split its
  // readers between the pick and the score update, and each bundle's total
  // of the weights in the round is summed a cycle ahead for each of its
  // paths. This keeps the handshake and an adder tree off the way to the
  // score adders. The copy carries keep, as synthesis would merge it.
  reg [PATHS-1:0] usable_reg;
  reg [PATHS-1:0] round_room_reg;
  (* keep *)
  reg [PATHS-1:0] round_score_reg;

  // Round totals
  reg [WEIGHT_W-1:0] round_weight_next[0:PATHS-1];
  reg [SUM_W-1:0] round_total_next[0:PATHS-1];
  reg [SUM_W-1:0] round_total_reg[0:PATHS-1];

  always @* begin : round_total
    integer p;
    integer other;

    for (p = 0; p < PATHS; p = p + 1) begin
      round_weight_next[p] = (path_usable[p] && room_new[p] && !taken[p]) ? weight[p]
                                                                        : {WEIGHT_W{1'b0}};
    end
    for (p = 0; p < PATHS; p = p + 1) begin
      round_total_next[p] = {SUM_W{1'b0}};
      for (other = 0; other < PATHS; other = other + 1) begin
        if (path_bundle[other] == path_bundle[p]) begin
          round_total_next[p] = round_total_next[p]
              + {{(SUM_W - WEIGHT_W) {1'b0}}, round_weight_next[other]};
        end
      end
    end
  end

  always @(posedge clk) begin : round_ahead
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      if (!rst_n) begin
        usable_reg[p]      <= 1'b0;
        round_room_reg[p]  <= 1'b0;
        round_score_reg[p] <= 1'b0;
        round_total_reg[p] <= {SUM_W{1'b0}};
      end else begin
        usable_reg[p] <= path_usable[p];
        round_room_reg[p] <= path_usable[p] && room_new[p] && !taken[p];
        round_score_reg[p] <= path_usable[p] && room_new[p] && !taken[p];
        round_total_reg[p] <= round_total_next[p];
      end
    end
  end

  wire [PATHS-1:0] path_room = path_usable & free_room_reg;
  wire [PATHS-1:0] round_room = round_room_reg;
  reg  [PATHS-1:0] path_may;

  always @* begin : due_rule
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      path_may[p] = path_due[p] || !(|(same_bundle[p*PATHS+:PATHS] & round_room & path_due));
    end
  end

  wire [  PATHS-1:0] path_open = round_room & path_may & ~replay_block & m_desc_ready;

  // Room per output bundle, and bundles whose usable paths stay as they were
  reg  [BUNDLES-1:0] bundle_room;
  reg  [BUNDLES-1:0] bundle_steady;

  always @* begin : room
    integer b;

    for (b = 0; b < BUNDLES; b = b + 1) begin
      bundle_room[b]   = |(bundle_paths[b] & path_room);
      bundle_steady[b] = !(|(bundle_paths[b] & (path_usable ^ usable_reg)));
    end
  end

  // Two held grants per output bundle, the head offered and a spare behind
  // it. The path is picked when the head is offered.
  reg [BUNDLES-1:0] hold_valid_reg;
  reg [ DESC_W-1:0] hold_desc_reg   [0:BUNDLES-1];
  reg [BUNDLES-1:0] spare_valid_reg;
  reg [ DESC_W-1:0] spare_desc_reg  [0:BUNDLES-1];

  // Round-robin order of the shared offer bus, kept as registers: which
  // bundle is ahead of which ([a*BUNDLES+b] when a is ahead of b), and the
  // place of every bundle in that order ([k*BUNDLES+b] when b is at place k)
  reg [BUNDLES*BUNDLES-1:0] bus_ahead_reg;
  reg [BUNDLES*BUNDLES-1:0] place_reg;

  // A held grant is dropped in the cycle its bundle is initialized or
  // flushed, so it is neither offered nor taken then
  reg [BUNDLES-1:0] hold_ready;

  always @* begin : hold_state
    integer b;

    for (b = 0; b < BUNDLES; b = b + 1) begin
      hold_ready[b] = hold_valid_reg[b] && !bundle_init[b] && bundle_steady[b]
                && (|(bundle_paths[b] & path_open));
    end
  end

  // The order comes from registers, so an offer waits on the bundles ahead
  // of it in one flat OR and not on a chain of priority
  wire [BUNDLES*BUNDLES-1:0] bus_ahead = bus_ahead_reg;
  reg  [        BUNDLES-1:0] offer_select;

  always @* begin : offer_order
    integer a;
    integer b;

    for (b = 0; b < BUNDLES; b = b + 1) begin
      offer_select[b] = hold_ready[b];
      for (a = 0; a < BUNDLES; a = a + 1) begin
        if (bus_ahead[a*BUNDLES+b] && hold_ready[a]) begin
          offer_select[b] = 1'b0;
        end
      end
    end
  end

  reg [PATHS-1:0] select_paths;

  always @* begin : offer_paths
    integer b;

    select_paths = {PATHS{1'b0}};
    for (b = 0; b < BUNDLES; b = b + 1) begin
      if (offer_select[b]) begin
        select_paths = select_paths | bundle_paths[b];
      end
    end
  end

  // Offer data. The held grants are put in bus order from registers, and
  // the readiness, which comes late, steers only a short chain of selects
  // from the last place to the first. The readiness of a place is taken
  // straight from the open paths of the bundle there, in one OR. With
  // nothing ready the bus shows the last place's grant, which no path takes.
  reg [ DESC_W-1:0] place_desc  [0:BUNDLES-1];
  reg [  PATHS-1:0] place_paths [0:BUNDLES-1];
  reg [BUNDLES-1:0] place_ready;
  reg [ DESC_W-1:0] select_desc;

  always @* begin : offer_data
    integer b;
    integer k;

    for (k = 0; k < BUNDLES; k = k + 1) begin
      place_desc[k]  = {DESC_W{1'b0}};
      place_paths[k] = {PATHS{1'b0}};
    end
    for (b = 0; b < BUNDLES; b = b + 1) begin
      for (k = 0; k < BUNDLES; k = k + 1) begin
        if (place_reg[k*BUNDLES+b]) begin
          place_desc[k] = place_desc[k] | hold_desc_reg[b];
          if (hold_valid_reg[b] && !bundle_init[b] && bundle_steady[b]) begin
            place_paths[k] = place_paths[k] | bundle_paths[b];
          end
        end
      end
    end
    for (k = 0; k < BUNDLES; k = k + 1) begin
      place_ready[k] = |(place_paths[k] & path_open);
    end
    select_desc = place_desc[BUNDLES-1];
    for (k = BUNDLES - 2; k >= 0; k = k - 1) begin
      if (place_ready[k]) begin
        select_desc = place_desc[k];
      end
    end
  end

  // The switch grants a bundle only while out_room is high and never in two
  // cycles in a row, so every grant finds a free holding register and ready
  // need not look at it
  wire [BUNDLE_W-1:0] grant_bundle = desc_bundle(s_grant_desc);

  assign s_grant_ready = rst_n && run_reg;

  wire               grant_take = s_grant_valid && s_grant_ready;
  reg  [BUNDLES-1:0] hold_write;

  always @* begin : grant_bundle_decode
    integer b;

    for (b = 0; b < BUNDLES; b = b + 1) begin
      hold_write[b] = grant_take && (grant_bundle == b[BUNDLE_W-1:0]) && !bundle_init[b];
    end
  end

  // Smooth weighted round robin per bundle: every path in the round gains
  // its weight, and the open one with the highest score, which is picked,
  // loses the round's total. Bundles have their own paths, so all four
  // choices are made at once.
  reg [      PATHS-1:0] pick;
  reg [PATHS*PATHS-1:0] score_beats;

  // Score order of every pair of paths, from registers so that the pick
  // does not wait on the compares. The higher score wins, ties to the lower
  // path, and only pairs with the lower path first are kept. The order is
  // compared a cycle ahead for each way the two scores can move, and the
  // moves of the last cycle pick one.
  localparam PAIRS = PATHS * (PATHS - 1) / 2;

  // Order with no move, with the bundle of the pair's first path moved,
  // and with the bundle of its second path moved
  reg [PAIRS-1:0] order_still_reg;
  reg [PAIRS-1:0] order_first_reg;
  reg [PAIRS-1:0] order_second_reg;
  reg [PATHS-1:0] moved_reg;

  always @* begin : score_order
    integer p;
    integer other;
    integer pair;
    reg     ahead;

    pair = 0;
    for (p = 0; p < PATHS; p = p + 1) begin
      score_beats[p*PATHS+p] = 1'b1;
      for (other = p + 1; other < PATHS; other = other + 1) begin
        if (moved_reg[p]) begin
          ahead = order_first_reg[pair];
        end else if (moved_reg[other]) begin
          ahead = order_second_reg[pair];
        end else begin
          ahead = order_still_reg[pair];
        end
        score_beats[p*PATHS+other] = ahead;
        score_beats[other*PATHS+p] = !ahead;
        pair = pair + 1;
      end
    end
  end

  always @* begin : new_choice
    integer p;
    integer other;

    for (p = 0; p < PATHS; p = p + 1) begin
      pick[p] = path_open[p];
      for (other = 0; other < PATHS; other = other + 1) begin
        if (path_open[other] && same_bundle[p*PATHS+other] && !score_beats[p*PATHS+other]) begin
          pick[p] = 1'b0;
        end
      end
    end
  end

  // The gain and the total come from registers, and both outcomes of the
  // score are formed while the pick settles.
  //
  // The due flag of the next cycle is the sign of the next score plus the
  // incoming weight, formed for each way the score can go. A clamped score
  // keeps its sign after any weight is added, so the sums skip the clamp
  // and are wide enough not to wrap.
  reg [  SCORE_W:0] score_lose [0:PATHS-1];
  reg [  PATHS-1:0] due_hold;
  reg [  PATHS-1:0] due_gain;
  reg [  PATHS-1:0] due_lose;

  reg [  SUM_W-1:0] path_total;
  reg [AHEAD_W-1:0] ahead_hold;
  reg [AHEAD_W-1:0] ahead_gain;
  reg [AHEAD_W-1:0] ahead_lose;

  always @* begin : score_step
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      path_total = round_total_reg[p];
      score_lose[p] = score_gain[p] - {{(SCORE_W + 1 - SUM_W) {1'b0}}, path_total};

      ahead_hold = {{(AHEAD_W - SCORE_W) {score_reg[p][SCORE_W-1]}}, score_reg[p]}
                + {{(AHEAD_W - WEIGHT_W) {1'b0}}, weight[p]};
      ahead_gain = {{(AHEAD_W - SCORE_W - 1) {score_gain[p][SCORE_W]}}, score_gain[p]}
                + {{(AHEAD_W - WEIGHT_W) {1'b0}}, weight[p]};
      ahead_lose = ahead_gain - {{(AHEAD_W - SUM_W) {1'b0}}, path_total};
      due_hold[p] = !ahead_hold[AHEAD_W-1];
      due_gain[p] = !ahead_gain[AHEAD_W-1];
      due_lose[p] = !ahead_lose[AHEAD_W-1];
    end
  end

  // Offer: the picked path of the bundle on the bus
  assign m_desc_valid = pick & select_paths & {PATHS{rst_n}};
  assign m_desc = select_desc;

  // The bundle on the bus has an open path, and the open path with the
  // highest score is offered the grant and takes it. We therefore count the
  // grant as gone whenever a bundle is on the bus, which keeps the pick off
  // the holding registers and the score moves.
  wire               offer_taken = rst_n && (|offer_select);
  wire [BUNDLES-1:0] hold_go = offer_select & {BUNDLES{offer_taken}};

  // Holding registers after this cycle
  reg  [BUNDLES-1:0] hold_valid_next;
  reg  [BUNDLES-1:0] spare_valid_next;

  always @* begin : hold_next
    integer b;

    for (b = 0; b < BUNDLES; b = b + 1) begin
      if (bundle_init[b]) begin
        hold_valid_next[b]  = 1'b0;
        spare_valid_next[b] = 1'b0;
      end else if (hold_go[b]) begin
        hold_valid_next[b]  = spare_valid_reg[b] || hold_write[b];
        spare_valid_next[b] = spare_valid_reg[b] && hold_write[b];
      end else begin
        hold_valid_next[b]  = hold_valid_reg[b] || hold_write[b];
        spare_valid_next[b] = spare_valid_reg[b] || (hold_valid_reg[b] && hold_write[b]);
      end
    end
  end

  // Room per output bundle, registered for the switch. The switch may grant
  // in the cycle it sees the room, and that grant reaches us a cycle later.
  // Its previous grant for the bundle is already counted here, because the
  // switch never grants one bundle in two cycles in a row, so one free
  // holding register after this cycle is enough.
  reg [BUNDLES-1:0] out_room_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_room_reg <= {BUNDLES{1'b0}};
    end else begin
      out_room_reg <= bundle_room & ~(hold_valid_next & spare_valid_next);
    end
  end

  assign out_room = out_room_reg;

  // Scores of the bundle move when its grant is taken
  reg [PATHS-1:0] score_move;

  always @* begin : score_select
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      score_move[p] = |(hold_go & path_member[p]);
    end
  end

  // Order of the next scores, for each way they can move. A moving path is
  // taken with its gain even when it is picked and loses the total, and a
  // path that stops being usable with its score as it was. Neither can be
  // in the next cycle's round, the picked one because it has just taken a
  // flit, so no pick uses their pairs then, and the pairs are compared
  // again from the new scores.
  reg [SCORE_W-1:0] score_up   [0:PATHS-1];
  reg [SCORE_W-1:0] score_round[0:PATHS-1];

  always @* begin : order_step
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      score_up[p] = score_clamp(score_gain[p]);
      score_round[p] = round_score_reg[p] ? score_up[p] : score_reg[p];
    end
  end

  // Only one bundle moves in a cycle, so two paths of different bundles
  // never move together
  always @(posedge clk) begin : order_ahead
    integer p;
    integer other;
    integer pair;

    pair = 0;
    for (p = 0; p < PATHS; p = p + 1) begin
      for (other = p + 1; other < PATHS; other = other + 1) begin
        order_still_reg[pair] <= ($signed(score_order_reg[p]) >= $signed(score_order_reg[other]));
        if (same_bundle[p*PATHS+other]) begin
          order_first_reg[pair] <= ($signed(score_round[p]) >= $signed(score_round[other]));
        end else begin
          order_first_reg[pair] <= ($signed(score_round[p]) >= $signed(score_order_reg[other]));
        end
        order_second_reg[pair] <= ($signed(score_order_reg[p]) >= $signed(score_round[other]));
        pair = pair + 1;
      end
    end
    moved_reg <= score_move;
  end

  reg [SCORE_W-1:0] score_next[0:PATHS-1];

  always @* begin : score_result
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      score_next[p] = pick[p] ? score_clamp(score_lose[p]) : score_up[p];
    end
  end

  always @(posedge clk) begin : score_update
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      if (!rst_n || !path_usable[p]) begin
        score_reg[p]       <= {SCORE_W{1'b0}};
        score_order_reg[p] <= {SCORE_W{1'b0}};
        due_reg[p]         <= 1'b1;
      end else if (score_move[p] && round_score_reg[p]) begin
        score_reg[p]       <= score_next[p];
        score_order_reg[p] <= score_next[p];
        due_reg[p]         <= pick[p] ? due_lose[p] : due_gain[p];
      end else begin
        due_reg[p] <= due_hold[p];
      end
    end
  end

  always @(posedge clk) begin : hold_update
    integer b;

    for (b = 0; b < BUNDLES; b = b + 1) begin
      if (!rst_n) begin
        hold_valid_reg[b]  <= 1'b0;
        spare_valid_reg[b] <= 1'b0;
      end else begin
        hold_valid_reg[b]  <= hold_valid_next[b];
        spare_valid_reg[b] <= spare_valid_next[b];
      end

      // A grant goes to the head when the head is free or leaves with no
      // spare behind it, and to the spare otherwise
      if (hold_go[b] && spare_valid_reg[b]) begin
        hold_desc_reg[b] <= spare_desc_reg[b];
      end else if (hold_write[b] && (hold_go[b] || !hold_valid_reg[b])) begin
        hold_desc_reg[b] <= s_grant_desc;
      end
      if (hold_write[b]) begin
        spare_desc_reg[b] <= s_grant_desc;
      end
    end
  end

  // Last replay of every bundle, for the round robin among tied paths
  always @(posedge clk) begin : last_replay
    integer b;
    integer p;

    for (b = 0; b < BUNDLES; b = b + 1) begin
      if (!rst_n) begin
        last_position_reg[b] <= LAST_POSITION_RESET;
      end else begin
        for (p = 0; p < PATHS; p = p + 1) begin
          if (m_replay_valid[p] && m_replay_ready[p] && (path_bundle[p] == b[BUNDLE_W-1:0])) begin
            last_position_reg[b] <= path_position[p*POSITION_W+:POSITION_W];
          end
        end
      end
    end
  end

  // After a grant goes, the bundles above it come first in rising order,
  // then those below it, and it comes last. Bundle b is then at place
  // b - s - 1 modulo BUNDLES, where s is the bundle that went.
  always @(posedge clk) begin : bus_order
    integer a;
    integer b;
    integer k;
    integer went;

    if (!rst_n) begin
      for (a = 0; a < BUNDLES; a = a + 1) begin
        for (b = 0; b < BUNDLES; b = b + 1) begin
          bus_ahead_reg[a*BUNDLES+b] <= (a < b);
          place_reg[a*BUNDLES+b] <= (a == b);
        end
      end
    end else if (offer_taken) begin
      for (went = 0; went < BUNDLES; went = went + 1) begin
        if (offer_select[went]) begin
          for (a = 0; a < BUNDLES; a = a + 1) begin
            for (b = 0; b < BUNDLES; b = b + 1) begin
              bus_ahead_reg[a*BUNDLES+b] <= ((a - went - 1 + BUNDLES) % BUNDLES)
                  < ((b - went - 1 + BUNDLES) % BUNDLES);
            end
          end
          for (k = 0; k < BUNDLES; k = k + 1) begin
            for (b = 0; b < BUNDLES; b = b + 1) begin
              place_reg[k*BUNDLES+b] <= (k == (b - went - 1 + BUNDLES) % BUNDLES);
            end
          end
        end
      end
    end
  end

endmodule

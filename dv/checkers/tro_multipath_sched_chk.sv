`include "tro_defs.vh"

// Checker for tro_multipath_sched: held grants, offers per path, replay choice and room.
// Properties take rst_n as sampled because the reset is synchronous.
module tro_multipath_sched_chk #(
    parameter PATHS   = 8,
    parameter BUNDLES = 4,
    parameter ScoreW  = 11
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input logic [BUNDLES-1:0]                bundle_init,
    input logic [PATHS*`TRO_WEIGHT_W-1:0]    path_weight,
    input logic [PATHS*`TRO_PSTATE_W-1:0]    path_state,
    input logic [PATHS*`TRO_HEALTH_W-1:0]    path_health,
    input logic [PATHS*`TRO_POSITION_W-1:0]  path_position,
    input logic [PATHS-1:0]                  path_usable,
    input logic [PATHS-1:0]                  path_standby,
    input logic [PATHS-1:0]                  room_new,
    input logic [PATHS-1:0]                  room_replay,
    input logic [BUNDLES-1:0]                out_room,
    input logic                              s_grant_valid,
    input logic                              s_grant_ready,
    input logic [`TRO_DESC_W-1:0]            s_grant_desc,
    input logic [PATHS-1:0]                  s_replay_req,
    input logic [PATHS*`TRO_REF_W-1:0]       s_replay_ref,
    input logic [PATHS*`TRO_DESC_W-1:0]      s_replay_desc,
    input logic [PATHS-1:0]                  s_replay_grant,
    input logic [PATHS-1:0]                  m_desc_valid,
    input logic [PATHS-1:0]                  m_desc_ready,
    input logic [`TRO_DESC_W-1:0]            m_desc,
    input logic [PATHS-1:0]                  m_replay_valid,
    input logic [PATHS-1:0]                  m_replay_ready,
    input logic [`TRO_REF_W-1:0]             m_replay_ref,
    input logic [`TRO_DESC_W-1:0]            m_replay_desc,
    input logic [PATHS-1:0]                  wake_req,

    // Internal state
    input logic                              replay_load,
    input logic                              replay_requested,
    input logic [PATHS-1:0]                  replay_pick,
    input logic [PATHS-1:0]                  pick_target,
    input logic [PATHS-1:0]                  due_reg,
    input logic [ScoreW:0]                   score_gain   [PATHS],
    input logic [ScoreW-1:0]                 score_reg    [PATHS],
    input logic [ScoreW-1:0]                 score_order_reg[PATHS],
    input logic [PATHS-1:0]                  free_room_reg,
    input logic [PATHS-1:0]                  replay_room_reg,
    input logic [PATHS-1:0]                  round_room_reg,
    input logic [PATHS-1:0]                  round_score_reg,
    input logic [8:0]                        round_total_reg[PATHS],
    input logic [PATHS*PATHS-1:0]            score_beats,
    input logic                              offer_taken,
    input logic [BUNDLES*BUNDLES-1:0]        bus_ahead_reg,
    input logic [BUNDLES*BUNDLES-1:0]        place_reg
);

  localparam int BundleW = `TRO_BUNDLE_ID_W;
  localparam int HealthW = `TRO_HEALTH_W;
  localparam int PositionW = `TRO_POSITION_W;
  localparam int StateW = `TRO_PSTATE_W;

  function automatic logic [BundleW-1:0] bundle_of(int path);
    return cfg_path_bundle[path*BundleW+:BundleW];
  endfunction

  // Inputs of the previous cycle, from which the scheduler's registered
  // replay targets and bundle map are formed. The health figures it reads
  // are one cycle older still.
  logic [PATHS*BundleW-1:0] cfg_q;
  logic [PATHS-1:0] usable_q;
  logic [PATHS*`TRO_REF_W-1:0] ref_q;
  logic [PATHS*`TRO_DESC_W-1:0] desc_q;
  logic [PATHS-1:0] seen_q;
  logic [PATHS*StateW-1:0] state_q;
  logic [PATHS*PositionW-1:0] position_q;
  logic [PATHS*HealthW-1:0] health_q;
  logic [PATHS*HealthW-1:0] health_q2;

  always @(posedge clk) begin
    cfg_q <= cfg_path_bundle;
    usable_q <= path_usable;
    ref_q <= s_replay_ref;
    desc_q <= s_replay_desc;
    seen_q <= rst_n ? (s_replay_req & ~s_replay_grant) : '0;
    state_q <= path_state;
    position_q <= path_position;
    health_q <= path_health;
    health_q2 <= health_q;
  end

  // Position of the path that took each bundle's last replay, from the
  // replays taken at the ports, and its value of the previous cycle
  logic [PositionW-1:0] last_position[BUNDLES];
  logic [PositionW-1:0] last_position_q[BUNDLES];

  always @(posedge clk) begin
    last_position_q <= last_position;
    if (!rst_n) begin
      for (int b = 0; b < BUNDLES; b++) last_position[b] <= '1;
    end else begin
      for (int p = 0; p < PATHS; p++) begin
        if (m_replay_valid[p] && m_replay_ready[p]) begin
          last_position[bundle_of(p)] <= path_position[p*PositionW+:PositionW];
        end
      end
    end
  end

  // Replay target of requester r by the rule, on last cycle's inputs: an
  // ACTIVE path before a DEGRADED one, then the lower health figure, then the
  // first position after the bundle's last replay
  function automatic logic [PATHS-1:0] target_q(int r);
    logic [`TRO_PATH_ID_W-1:0] original;
    logic [BundleW-1:0] bundle;
    logic [PositionW-1:0] distance;
    logic [1+HealthW+PositionW-1:0] rank;
    logic [1+HealthW+PositionW-1:0] best_rank;
    int best;
    original = ref_q[r*`TRO_REF_W+:`TRO_PATH_ID_W];
    bundle = desc_q[r*`TRO_DESC_W+`TRO_DESC_W-BundleW+:BundleW];
    best = -1;
    best_rank = '0;
    for (int p = 0; p < PATHS; p++) begin
      if (p != int'(original) && cfg_q[p*BundleW+:BundleW] == bundle && usable_q[p]) begin
        distance = position_q[p*PositionW+:PositionW] - last_position_q[bundle] - 1'b1;
        rank = {
          state_q[p*StateW+:StateW] == `TRO_PSTATE_DEGRADED, health_q2[p*HealthW+:HealthW], distance
        };
        if (best < 0 || rank < best_rank) begin
          best = p;
          best_rank = rank;
        end
      end
    end
    if (best >= 0) return PATHS'(1) << best;
    if (usable_q[original] && cfg_q[original*BundleW+:BundleW] == bundle) return PATHS'(1) << original;
    return '0;
  endfunction

  // Room per bundle, and the replay rule for the picked request
  logic [BUNDLES-1:0] room_model;
  logic replay_rule_ok;

  // Held grants per bundle, up to two, from the transfers at the ports
  logic [1:0] held[BUNDLES];
  logic [1:0] held_next[BUNDLES];
  logic [`TRO_DESC_W-1:0] held_desc[BUNDLES][2];
  logic [BUNDLES-1:0] taken_now;
  logic [BUNDLES-1:0] grant_now;
  logic [BundleW-1:0] grant_bundle;
  logic [BundleW-1:0] offer_bundle;
  assign grant_bundle = s_grant_desc[`TRO_DESC_BUNDLE];
  assign offer_bundle = m_desc[`TRO_DESC_BUNDLE];

  always_comb begin
    taken_now = '0;
    grant_now = '0;
    if ((m_desc_valid & m_desc_ready) != '0) taken_now[offer_bundle] = 1'b1;
    if (s_grant_valid && s_grant_ready && !bundle_init[grant_bundle]) grant_now[grant_bundle] = 1'b1;
    for (int b = 0; b < BUNDLES; b++) begin
      held_next[b] = bundle_init[b] ? 2'd0 : held[b] - 2'(taken_now[b]) + 2'(grant_now[b]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BUNDLES; b++) held[b] <= '0;
    end else begin
      for (int b = 0; b < BUNDLES; b++) begin
        held[b] <= held_next[b];
        if (taken_now[b]) held_desc[b][0] <= held_desc[b][1];
        if (grant_now[b]) held_desc[b][1'(held[b]-2'(taken_now[b]))] <= s_grant_desc;
      end
    end
  end

  // Paths a requested replay would go on, where no new flit may be offered.
  // A request in its first cycle keeps every path of its requester's bundle.
  logic [PATHS-1:0] replay_block_model;

  always_comb begin
    replay_block_model = '0;
    for (int r = 0; r < PATHS; r++) begin
      if (s_replay_req[r] && seen_q[r]) begin
        replay_block_model |= target_q(r);
      end else if (s_replay_req[r]) begin
        for (int p = 0; p < PATHS; p++) if (cfg_q[p*BundleW+:BundleW] == cfg_q[r*BundleW+:BundleW]) replay_block_model[p] = 1'b1;
      end
    end
  end

  // Room seen by the scheduler: the room of the previous cycle, less the
  // paths that took a flit or a replay then. out_room is this, for bundles
  // with a free holding register after the cycle, one cycle late.
  logic [PATHS-1:0] room_q;
  logic [PATHS-1:0] taken_q;
  logic [BUNDLES-1:0] out_room_expected;

  always_comb begin
    for (int b = 0; b < BUNDLES; b++) begin
      room_model[b] = 1'b0;
      for (int p = 0; p < PATHS; p++) begin
        if (cfg_q[p*BundleW+:BundleW] == b[BundleW-1:0] && path_usable[p] && room_q[p] && !taken_q[p])
          room_model[b] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      room_q <= '0;
      taken_q <= '0;
      out_room_expected <= '0;
    end else begin
      room_q <= room_new;
      taken_q <= (m_desc_valid & m_desc_ready) | (m_replay_valid & m_replay_ready);
      for (int b = 0; b < BUNDLES; b++) out_room_expected[b] <= room_model[b] && held_next[b] != 2'd2;
    end
  end

  always_comb begin
    replay_rule_ok = 1'b1;
    for (int r = 0; r < PATHS; r++) begin
      if (replay_load && replay_pick[r]) begin
        if (!seen_q[r] || pick_target != target_q(r)) replay_rule_ok = 1'b0;
        if ((pick_target & room_replay) == '0) replay_rule_ok = 1'b0;
      end
    end
  end

  // Due paths: the score after the gain is not negative. The scheduler keeps
  // this as a register formed a cycle ahead, which must match the sign of
  // the gain formed from its present score and weight.
  logic [PATHS-1:0] due_now;
  logic [PATHS-1:0] round_has_due;

  always_comb begin
    for (int p = 0; p < PATHS; p++) due_now[p] = !score_gain[p][ScoreW];
    for (int p = 0; p < PATHS; p++) begin
      round_has_due[p] = 1'b0;
      for (int o = 0; o < PATHS; o++) begin
        if (cfg_q[o*BundleW+:BundleW] == cfg_q[p*BundleW+:BundleW] && path_usable[o] && room_q[o] && !taken_q[o] && due_now[o])
          round_has_due[p] = 1'b1;
      end
    end
  end

  // The holding registers and the scores count a grant as gone whenever a
  // bundle is on the bus, which holds only if one of its paths takes it
  a_offer_counted :
  assert property (@(posedge clk) rst_n |-> offer_taken == (|(m_desc_valid & m_desc_ready)))
  else $error("tro_multipath_sched: grant counted as gone %b, flit taken %b", offer_taken,
      |(m_desc_valid & m_desc_ready));

  // The bus order is kept twice, as which bundle is ahead of which and as
  // the place of every bundle. Both must give the same strict order.
  logic bus_order_ok;

  always_comb begin
    bus_order_ok = 1'b1;
    for (int b = 0; b < BUNDLES; b++) begin
      int ahead;
      ahead = 0;
      for (int a = 0; a < BUNDLES; a++) begin
        if (bus_ahead_reg[a*BUNDLES+b]) ahead++;
        if (a != b && bus_ahead_reg[a*BUNDLES+b] == bus_ahead_reg[b*BUNDLES+a]) bus_order_ok = 1'b0;
      end
      if (bus_ahead_reg[b*BUNDLES+b]) bus_order_ok = 1'b0;
      for (int k = 0; k < BUNDLES; k++) begin
        if (place_reg[k*BUNDLES+b] != (k == ahead)) bus_order_ok = 1'b0;
      end
    end
  end

  a_bus_order :
  assert property (@(posedge clk) rst_n |-> bus_order_ok)
  else $error("tro_multipath_sched: bus order %b and places %b disagree", bus_ahead_reg, place_reg);

  // A bundle in which a path became usable or stopped being usable in this
  // cycle shows no grant
  logic [PATHS-1:0] usable_held;
  logic [PATHS-1:0] usable_moved;

  always @(posedge clk) usable_held <= rst_n ? path_usable : '0;

  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      usable_moved[p] = 1'b0;
      for (int o = 0; o < PATHS; o++) begin
        if (cfg_q[o*BundleW+:BundleW] == cfg_q[p*BundleW+:BundleW] && path_usable[o] != usable_held[o])
          usable_moved[p] = 1'b1;
      end
    end
  end

  // The score order that the pick reads is formed a cycle ahead. It must
  // equal the order of the present scores, the higher score first and ties
  // to the lower path, for every pair of paths that were usable and took no
  // new flit in the previous cycle. Every pair that a pick can use is one.
  logic [PATHS-1:0] desc_taken_q;
  logic [PATHS-1:0] order_known;
  logic order_ok;

  always @(posedge clk) desc_taken_q <= rst_n ? (m_desc_valid & m_desc_ready) : '0;

  assign order_known = usable_held & ~desc_taken_q;

  always_comb begin
    order_ok = 1'b1;
    for (int p = 0; p < PATHS; p++) begin
      for (int o = 0; o < PATHS; o++) begin
        if (o != p && order_known[p] && order_known[o]) begin
          if (score_beats[p*PATHS+o] != (($signed(score_reg[p]) > $signed(score_reg[o]))
              || (score_reg[p] == score_reg[o] && p < o)))
            order_ok = 1'b0;
        end
      end
    end
  end

  a_order_ahead :
  assert property (@(posedge clk) rst_n |-> order_ok)
  else $error("tro_multipath_sched: score order %h does not match the scores", score_beats);

  // Rooms less last cycle's takes, formed a cycle ahead into registers, and
  // the copy of the scores for the pairwise order
  logic [PATHS-1:0] replay_room_q;
  logic [PATHS*`TRO_WEIGHT_W-1:0] weight_q;
  logic [PATHS-1:0] round_expected;
  logic round_total_ok;
  logic score_copies_ok;

  always @(posedge clk) begin
    replay_room_q <= rst_n ? room_replay : '0;
    weight_q <= path_weight;
  end

  assign round_expected = usable_held & room_q & ~taken_q;

  always_comb begin
    round_total_ok = 1'b1;
    score_copies_ok = 1'b1;
    for (int p = 0; p < PATHS; p++) begin
      int unsigned total;
      total = 0;
      for (int o = 0; o < PATHS; o++)
        if (cfg_q[o*BundleW+:BundleW] == cfg_q[p*BundleW+:BundleW] && round_expected[o])
          total += int'(weight_q[o*`TRO_WEIGHT_W+:`TRO_WEIGHT_W]);
      if (round_total_reg[p] != total[8:0]) round_total_ok = 1'b0;
      if (score_order_reg[p] != score_reg[p]) score_copies_ok = 1'b0;
    end
  end

  a_room_ahead :
  assert property (@(posedge clk) rst_n |-> free_room_reg == (room_q & ~taken_q)
      && replay_room_reg == (replay_room_q & ~taken_q))
  else $error("tro_multipath_sched: rooms %b %b, expected %b %b", free_room_reg, replay_room_reg,
      room_q & ~taken_q, replay_room_q & ~taken_q);

  a_round_ahead :
  assert property (@(posedge clk) rst_n |-> round_room_reg == round_expected
      && round_score_reg == round_expected && round_total_ok)
  else $error("tro_multipath_sched: round %b %b, expected %b, or its bundle totals differ", round_room_reg,
      round_score_reg, round_expected);

  a_score_copies :
  assert property (@(posedge clk) rst_n |-> score_copies_ok)
  else $error("tro_multipath_sched: the copy of the scores differs from the scores");

  a_desc_steady :
  assert property (@(posedge clk) rst_n |-> (m_desc_valid & usable_moved) == '0)
  else $error("tro_multipath_sched: new flit offered to path %b while its bundle's usable paths change", m_desc_valid);

  a_due_ahead :
  assert property (@(posedge clk) rst_n |-> due_reg == due_now)
  else $error("tro_multipath_sched: due flags %b, expected %b from the scores", due_reg, due_now);

  // A path that is not due takes a new flit only while no path of its
  // bundle's round is due
  a_due_first :
  assert property (@(posedge clk) rst_n |-> (m_desc_valid & ~due_now & round_has_due) == '0)
  else $error("tro_multipath_sched: new flit offered to path %b ahead of a due path", m_desc_valid);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_grant_ready && m_desc_valid == '0 && m_replay_valid == '0
      && s_replay_grant == '0 && wake_req == '0)
  else $error("tro_multipath_sched: transfer offered in reset");

  a_offer_onehot :
  assert property (@(posedge clk) rst_n |-> $onehot0(m_desc_valid) && $onehot0(m_replay_valid)
      && $onehot0(s_replay_grant))
  else $error("tro_multipath_sched: shared offer made to two paths");

  a_grant_held :
  assert property (@(posedge clk) rst_n && s_grant_valid && !s_grant_ready |=> !rst_n || (s_grant_valid && $stable(
      s_grant_desc
  )))
  else $error("tro_multipath_sched: grant withdrawn by the switch");

  a_room :
  assert property (@(posedge clk) rst_n |-> out_room == out_room_expected)
  else $error("tro_multipath_sched: out_room %b, expected %b", out_room, out_room_expected);

  // The switch grants only where out_room was high and never one bundle in
  // two cycles in a row, so every grant finds a free holding register
  a_grant_free :
  assert property (@(posedge clk) rst_n && s_grant_valid |-> held[grant_bundle] != 2'd2
      || taken_now[grant_bundle] || bundle_init[grant_bundle])
  else $error("tro_multipath_sched: grant for bundle %0d with both holding registers full", grant_bundle);

  a_desc_from_hold :
  assert property (@(posedge clk) rst_n && m_desc_valid != '0 |-> held[offer_bundle] != 2'd0
      && m_desc == held_desc[offer_bundle][0] && !bundle_init[offer_bundle])
  else $error("tro_multipath_sched: offer of bundle %0d is not its oldest held grant", offer_bundle);

  a_replay_first :
  assert property (@(posedge clk) rst_n |-> (m_desc_valid & (replay_block_model | m_replay_valid)) == '0)
  else $error("tro_multipath_sched: new flit offered to path %b that has a replay waiting", m_desc_valid);

  // A new flit is shown only to a path that takes it in the same cycle, so
  // no offer waits on the shared bus
  a_desc_taken :
  assert property (@(posedge clk) rst_n |-> (m_desc_valid & ~m_desc_ready) == '0)
  else $error("tro_multipath_sched: new flit offered to path %b that cannot take it", m_desc_valid);

  // The room is registered, so these two show that the takes counted
  // against it keep every path within its room
  a_desc_room :
  assert property (@(posedge clk) rst_n |-> (m_desc_valid & ~room_new) == '0)
  else $error("tro_multipath_sched: new flit offered to a path without room");

  a_replay_room :
  assert property (@(posedge clk) rst_n |-> (m_replay_valid & m_replay_ready & ~room_replay) == '0)
  else $error("tro_multipath_sched: replay taken by a path without room for it");

  a_replay_rule :
  assert property (@(posedge clk) rst_n |-> replay_rule_ok)
  else $error("tro_multipath_sched: replay path does not follow the choice rule");

  a_replay_grant :
  assert property (@(posedge clk) rst_n |-> (s_replay_grant & ~s_replay_req) == '0
      && ((|s_replay_grant) == (|(m_replay_valid & m_replay_ready))))
  else $error("tro_multipath_sched: replay grant without a taken request");

  a_wake_standby :
  assert property (@(posedge clk) rst_n ##1 rst_n |-> (wake_req & ~$past(path_standby)) == '0)
  else $error("tro_multipath_sched: wake for a path that was not in standby");

  genvar path;
  generate
    for (path = 0; path < PATHS; path++) begin : g_path
      a_desc_usable :
      assert property (@(posedge clk) rst_n && m_desc_valid[path] |-> path_usable[path]
          && bundle_of(path) == m_desc[`TRO_DESC_BUNDLE])
      else $error("tro_multipath_sched: new flit offered to path %0d outside its bundle or unusable", path);

      a_replay_usable :
      assert property (@(posedge clk) rst_n && m_replay_valid[path] |-> path_usable[path]
          && bundle_of(path) == m_replay_desc[`TRO_DESC_BUNDLE])
      else $error("tro_multipath_sched: replay offered to path %0d outside its bundle or unusable", path);

      // An offer stays until taken, unless its path is no longer usable or
      // has no room, a replay waits for the path, or its bundle is dropped
      a_desc_held :
      assert property (@(posedge clk) rst_n && m_desc_valid[path] && !m_desc_ready[path] |=> !rst_n
          || !path_usable[path] || !room_new[path] || replay_block_model[path] || m_replay_valid[path]
          || bundle_init[bundle_of(path)] || (m_desc_valid[path] && $stable(m_desc)))
      else $error("tro_multipath_sched: new flit offer to path %0d withdrawn", path);

      // A replay offer also goes when its request drops, which a flush does
      a_replay_held :
      assert property (@(posedge clk) rst_n && m_replay_valid[path] && !m_replay_ready[path] |=> !rst_n
          || !path_usable[path] || !replay_requested
          || (m_replay_valid[path] && $stable(m_replay_ref) && $stable(m_replay_desc)))
      else $error("tro_multipath_sched: replay offer to path %0d withdrawn", path);
    end
  endgenerate

endmodule

bind tro_multipath_sched tro_multipath_sched_chk #(
    .PATHS  (PATHS),
    .BUNDLES(BUNDLES)
) u_tro_multipath_sched_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_path_bundle(cfg_path_bundle),
    .bundle_init    (bundle_init),
    .path_weight    (path_weight),
    .path_state     (path_state),
    .path_health    (path_health),
    .path_position  (path_position),
    .path_usable    (path_usable),
    .path_standby   (path_standby),
    .room_new       (room_new),
    .room_replay    (room_replay),
    .out_room       (out_room),
    .s_grant_valid  (s_grant_valid),
    .s_grant_ready  (s_grant_ready),
    .s_grant_desc   (s_grant_desc),
    .s_replay_req   (s_replay_req),
    .s_replay_ref   (s_replay_ref),
    .s_replay_desc  (s_replay_desc),
    .s_replay_grant (s_replay_grant),
    .m_desc_valid   (m_desc_valid),
    .m_desc_ready   (m_desc_ready),
    .m_desc         (m_desc),
    .m_replay_valid (m_replay_valid),
    .m_replay_ready (m_replay_ready),
    .m_replay_ref   (m_replay_ref),
    .m_replay_desc  (m_replay_desc),
    .wake_req       (wake_req),
    .replay_load    (replay_load),
    .replay_requested(replay_requested),
    .replay_pick    (replay_pick),
    .pick_target    (pick_target),
    .due_reg        (due_reg),
    .score_gain     (score_gain),
    .score_reg      (score_reg),
    .score_order_reg(score_order_reg),
    .free_room_reg  (free_room_reg),
    .replay_room_reg(replay_room_reg),
    .round_room_reg (round_room_reg),
    .round_score_reg(round_score_reg),
    .round_total_reg(round_total_reg),
    .score_beats    (score_beats),
    .offer_taken    (offer_taken),
    .bus_ahead_reg  (bus_ahead_reg),
    .place_reg      (place_reg)
);

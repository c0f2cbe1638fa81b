`include "tro_defs.vh"

// Checker for tro_multipath_sched: held grants, offers per path, replay choice and room.
// Properties take rst_n as sampled because the reset is synchronous.
module tro_multipath_sched_chk #(
    parameter PATHS   = 8,
    parameter BUNDLES = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input logic [BUNDLES-1:0]                bundle_init,
    input logic [PATHS*`TRO_WEIGHT_W-1:0]    path_weight,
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
    input logic [PATHS-1:0]                  pick_target
);

  localparam int BundleW = `TRO_BUNDLE_ID_W;
  localparam int WeightW = `TRO_WEIGHT_W;

  function automatic logic [BundleW-1:0] bundle_of(int path);
    return cfg_path_bundle[path*BundleW+:BundleW];
  endfunction

  function automatic logic [WeightW-1:0] weight_of(int path);
    return path_weight[path*WeightW+:WeightW];
  endfunction

  // Inputs of the previous cycle, from which the scheduler's registered
  // replay targets and bundle map are formed
  logic [PATHS*BundleW-1:0] cfg_q;
  logic [PATHS*WeightW-1:0] weight_q;
  logic [PATHS-1:0] usable_q;
  logic [PATHS*`TRO_REF_W-1:0] ref_q;
  logic [PATHS*`TRO_DESC_W-1:0] desc_q;
  logic [PATHS-1:0] seen_q;

  always @(posedge clk) begin
    cfg_q <= cfg_path_bundle;
    weight_q <= path_weight;
    usable_q <= path_usable;
    ref_q <= s_replay_ref;
    desc_q <= s_replay_desc;
    seen_q <= rst_n ? (s_replay_req & ~s_replay_grant) : '0;
  end

  // Replay target of requester r by the rule, on last cycle's inputs
  function automatic logic [PATHS-1:0] target_q(int r);
    logic [`TRO_PATH_ID_W-1:0] original;
    logic [BundleW-1:0] bundle;
    int best;
    original = ref_q[r*`TRO_REF_W+:`TRO_PATH_ID_W];
    bundle = desc_q[r*`TRO_DESC_W+`TRO_DESC_W-BundleW+:BundleW];
    best = -1;
    for (int p = 0; p < PATHS; p++) begin
      if (p != int'(original) && cfg_q[p*BundleW+:BundleW] == bundle && usable_q[p]) begin
        if (best < 0 || weight_q[p*WeightW+:WeightW] > weight_q[best*WeightW+:WeightW]) best = p;
      end
    end
    if (best >= 0) return PATHS'(1) << best;
    if (usable_q[original] && cfg_q[original*BundleW+:BundleW] == bundle) return PATHS'(1) << original;
    return '0;
  endfunction

  // Room per bundle, and the replay rule for the picked request
  logic [BUNDLES-1:0] room_model;
  logic replay_rule_ok;

  // Held grant per bundle, from the transfers at the ports
  logic [BUNDLES-1:0] held;
  logic [`TRO_DESC_W-1:0] held_desc[BUNDLES];
  logic [BUNDLES-1:0] taken_now;
  logic [BundleW-1:0] grant_bundle;
  logic [BundleW-1:0] offer_bundle;
  assign grant_bundle = s_grant_desc[`TRO_DESC_BUNDLE];
  assign offer_bundle = m_desc[`TRO_DESC_BUNDLE];

  always_comb begin
    taken_now = '0;
    if ((m_desc_valid & m_desc_ready) != '0) taken_now[offer_bundle] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int b = 0; b < BUNDLES; b++) begin
        if (s_grant_valid && s_grant_ready && grant_bundle == b[BundleW-1:0] && !bundle_init[b]) begin
          held[b] <= 1'b1;
          held_desc[b] <= s_grant_desc;
        end else if (taken_now[b] || bundle_init[b]) begin
          held[b] <= 1'b0;
        end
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

  always_comb begin
    for (int b = 0; b < BUNDLES; b++) begin
      room_model[b] = 1'b0;
      for (int p = 0; p < PATHS; p++) begin
        if (cfg_q[p*BundleW+:BundleW] == b[BundleW-1:0] && path_usable[p] && room_new[p]) room_model[b] = 1'b1;
      end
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
  assert property (@(posedge clk) rst_n |-> out_room == (room_model & (~held | taken_now | bundle_init)))
  else $error("tro_multipath_sched: out_room %b, room %b, held %b", out_room, room_model, held);

  // The switch sends a grant only where out_room was high, so every grant
  // finds its holding register free
  a_grant_free :
  assert property (@(posedge clk) rst_n && s_grant_valid |-> !held[grant_bundle] || taken_now[grant_bundle]
      || bundle_init[grant_bundle])
  else $error("tro_multipath_sched: grant for bundle %0d with its holding register full", grant_bundle);

  a_desc_from_hold :
  assert property (@(posedge clk) rst_n && m_desc_valid != '0 |-> held[offer_bundle]
      && m_desc == held_desc[offer_bundle] && !bundle_init[offer_bundle])
  else $error("tro_multipath_sched: offer of bundle %0d is not its held grant", offer_bundle);

  a_replay_first :
  assert property (@(posedge clk) rst_n |-> (m_desc_valid & (replay_block_model | m_replay_valid)) == '0)
  else $error("tro_multipath_sched: new flit offered to path %b that has a replay waiting", m_desc_valid);

  // A new flit is shown only to a path that takes it in the same cycle, so
  // no offer waits on the shared bus
  a_desc_taken :
  assert property (@(posedge clk) rst_n |-> (m_desc_valid & ~m_desc_ready) == '0)
  else $error("tro_multipath_sched: new flit offered to path %b that cannot take it", m_desc_valid);

  a_desc_room :
  assert property (@(posedge clk) rst_n |-> (m_desc_valid & ~room_new) == '0)
  else $error("tro_multipath_sched: new flit offered to a path without room");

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
    .pick_target    (pick_target)
);

`include "tro_defs.vh"

// Checker for tro_multipath_sched: offers per path, replay choice and room.
// Properties take rst_n as sampled because the reset is synchronous.
module tro_multipath_sched_chk #(
    parameter PATHS   = 8,
    parameter BUNDLES = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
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

  // Room per bundle, and the replay rule for the picked request
  logic [BUNDLES-1:0] room_model;
  logic replay_rule_ok;

  always_comb begin
    for (int b = 0; b < BUNDLES; b++) begin
      room_model[b] = 1'b0;
      for (int p = 0; p < PATHS; p++) begin
        if (bundle_of(p) == b[BundleW-1:0] && path_usable[p] && room_new[p]) room_model[b] = 1'b1;
      end
    end
  end

  always_comb begin
    replay_rule_ok = 1'b1;
    for (int r = 0; r < PATHS; r++) begin
      if (replay_load && replay_pick[r]) begin
        logic [`TRO_PATH_ID_W-1:0] original;
        logic [BundleW-1:0] bundle;
        int best;
        original = s_replay_ref[r*`TRO_REF_W+:`TRO_PATH_ID_W];
        bundle = bundle_of(int'(original));
        best = -1;
        for (int p = 0; p < PATHS; p++) begin
          if (p != int'(original) && bundle_of(p) == bundle && path_usable[p]) begin
            if (best < 0 || weight_of(p) > weight_of(best)) best = p;
          end
        end
        if (best >= 0) begin
          if (pick_target != (PATHS'(1) << best)) replay_rule_ok = 1'b0;
        end else if (pick_target != (PATHS'(1) << original)) begin
          replay_rule_ok = 1'b0;
        end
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
  assert property (@(posedge clk) rst_n |-> out_room == room_model)
  else $error("tro_multipath_sched: out_room %b, expected %b", out_room, room_model);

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

      // An offer stays until taken, unless its path is no longer usable
      a_desc_held :
      assert property (@(posedge clk) rst_n && m_desc_valid[path] && !m_desc_ready[path] |=> !rst_n
          || !path_usable[path] || (m_desc_valid[path] && $stable(m_desc)))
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

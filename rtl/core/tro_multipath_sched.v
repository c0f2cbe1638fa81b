`include "tro_defs.vh"

module tro_multipath_sched #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [PATHS*`TRO_BUNDLE_ID_W-1:0]     cfg_path_bundle,

    // Path state from the path manager and the paths
    input  wire [PATHS*`TRO_WEIGHT_W-1:0]        path_weight,
    input  wire [PATHS-1:0]                      path_usable,
    input  wire [PATHS-1:0]                      path_standby,
    input  wire [PATHS-1:0]                      room_new,
    input  wire [PATHS-1:0]                      room_replay,
    output wire [BUNDLES-1:0]                    out_room,

    // New flits from the switch
    input  wire                                  s_grant_valid,
    output wire                                  s_grant_ready,
    input  wire [`TRO_DESC_W-1:0]                s_grant_desc,

    // Replay requests of marked data entries
    input  wire [PATHS-1:0]                      s_replay_req,
    input  wire [PATHS*`TRO_REF_W-1:0]           s_replay_ref,
    input  wire [PATHS*`TRO_DESC_W-1:0]          s_replay_desc,
    output wire [PATHS-1:0]                      s_replay_grant,

    // Per path: new flits and replays to link transmit
    output wire [PATHS-1:0]                      m_desc_valid,
    input  wire [PATHS-1:0]                      m_desc_ready,
    output wire [`TRO_DESC_W-1:0]                m_desc,
    output wire [PATHS-1:0]                      m_replay_valid,
    input  wire [PATHS-1:0]                      m_replay_ready,
    output wire [`TRO_REF_W-1:0]                 m_replay_ref,
    output wire [`TRO_DESC_W-1:0]                m_replay_desc,

    // Wake of a standby path needed for a replay
    output wire [PATHS-1:0]                      wake_req
);

    // Interface only: outputs held inactive until the unit is built
    assign out_room = {BUNDLES{1'b0}};
    assign s_grant_ready = 1'b0;
    assign s_replay_grant = {PATHS{1'b0}};
    assign m_desc_valid = {PATHS{1'b0}};
    assign m_desc = {`TRO_DESC_W{1'b0}};
    assign m_replay_valid = {PATHS{1'b0}};
    assign m_replay_ref = {`TRO_REF_W{1'b0}};
    assign m_replay_desc = {`TRO_DESC_W{1'b0}};
    assign wake_req = {PATHS{1'b0}};

endmodule

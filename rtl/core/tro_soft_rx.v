`include "tro_defs.vh"

module tro_soft_rx #(
    parameter PATHS    = `TRO_PATHS,
    parameter DECODERS = `TRO_SOFT_DECODERS
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [PATHS*`TRO_BUNDLE_ID_W-1:0]     cfg_path_bundle,

    // Decoded frames from the soft decoders
    input  wire [DECODERS-1:0]                   s_out_valid,
    output wire [DECODERS-1:0]                   s_out_ready,
    input  wire [DECODERS*`TRO_BEAT_IDX_W-1:0]   s_out_beat,
    input  wire [DECODERS*`TRO_FRAME_BEAT_W-1:0] s_out_data,
    input  wire [DECODERS*`TRO_SOFT_TAG_W-1:0]   s_out_tag,
    input  wire [DECODERS-1:0]                   s_out_ok,

    // Flit store write port
    output wire                                  m_wr_req,
    input  wire                                  m_wr_grant,
    input  wire [`TRO_SLOT_ID_W-1:0]             m_wr_slot,
    output wire                                  m_wr_valid,
    output wire [`TRO_BEAT_W-1:0]                m_wr_data,
    output wire                                  m_commit_valid,
    output wire                                  m_commit_keep,
    output wire [`TRO_SLOT_ID_W-1:0]             m_commit_slot,
    output wire [`TRO_COMMIT_W-1:0]              m_commit_desc,
    input  wire                                  m_commit_done,
    input  wire [`TRO_OUTCOME_W-1:0]             m_commit_outcome,

    // Result events to the paths' link receive
    output wire [PATHS-1:0]                      event_valid,
    output wire [`TRO_SOFT_EVENT_W-1:0]          event_data,

    output wire [PATHS-1:0]                      stat_crc_error,
    output wire [PATHS-1:0]                      stat_flit_rx,
    output wire [PATHS-1:0]                      stat_soft_ok,
    output wire [PATHS-1:0]                      stat_soft_fail
);

    // Interface only: outputs held inactive until the unit is built
    assign s_out_ready = {DECODERS{1'b1}};
    assign m_wr_req = 1'b0;
    assign m_wr_valid = 1'b0;
    assign m_wr_data = {`TRO_BEAT_W{1'b0}};
    assign m_commit_valid = 1'b0;
    assign m_commit_keep = 1'b0;
    assign m_commit_slot = {`TRO_SLOT_ID_W{1'b0}};
    assign m_commit_desc = {`TRO_COMMIT_W{1'b0}};
    assign event_valid = {PATHS{1'b0}};
    assign event_data = {`TRO_SOFT_EVENT_W{1'b0}};
    assign stat_crc_error = {PATHS{1'b0}};
    assign stat_flit_rx = {PATHS{1'b0}};
    assign stat_soft_ok = {PATHS{1'b0}};
    assign stat_soft_fail = {PATHS{1'b0}};

endmodule

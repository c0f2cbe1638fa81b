`include "tro_defs.vh"

module tro_esc_queue #(
    parameter PATHS    = `TRO_PATHS,
    parameter ENTRIES  = `TRO_ESC_ENTRIES,
    parameter DECODERS = `TRO_SOFT_DECODERS
) (
    input  wire                                 clk,
    input  wire                                 rst_n,

    // Escalation copies from the paths
    input  wire [PATHS-1:0]                     s_esc_req,
    input  wire [PATHS*`TRO_ESC_TAG_W-1:0]      s_esc_tag,
    output wire [PATHS-1:0]                     s_esc_grant,
    output wire [PATHS-1:0]                     s_esc_refuse,
    input  wire [PATHS-1:0]                     s_esc_valid,
    output wire [PATHS-1:0]                     s_esc_ready,
    input  wire [PATHS*`TRO_BEAT_IDX_W-1:0]     s_esc_beat,
    input  wire [PATHS*`TRO_HOLD_W-1:0]         s_esc_data,
    input  wire [PATHS-1:0]                     s_esc_abort,

    // Block loads into the soft decoders
    output wire [DECODERS-1:0]                  m_load_valid,
    input  wire [DECODERS-1:0]                  m_load_ready,
    output wire [`TRO_BEAT_IDX_W-1:0]           m_load_beat,
    output wire [`TRO_HOLD_W-1:0]               m_load_data,
    output wire [`TRO_SOFT_TAG_W-1:0]           m_load_tag,

    // Status
    output wire [2:0]                           occupancy,
    output wire                                 stat_refuse
);

    // Interface only: every escalation is refused until the unit is built
    assign s_esc_grant = {PATHS{1'b0}};
    assign s_esc_refuse = s_esc_req;
    assign s_esc_ready = {PATHS{1'b0}};
    assign m_load_valid = {DECODERS{1'b0}};
    assign m_load_beat = {`TRO_BEAT_IDX_W{1'b0}};
    assign m_load_data = {`TRO_HOLD_W{1'b0}};
    assign m_load_tag = {`TRO_SOFT_TAG_W{1'b0}};
    assign occupancy = 3'd0;
    assign stat_refuse = |s_esc_req;

endmodule

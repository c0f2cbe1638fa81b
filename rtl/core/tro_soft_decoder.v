`include "tro_defs.vh"

module tro_soft_decoder (
    input  wire                          clk,
    input  wire                          rst_n,

    // Block load: eight hold words
    input  wire                          s_load_valid,
    output wire                          s_load_ready,
    input  wire [`TRO_BEAT_IDX_W-1:0]    s_load_beat,
    input  wire [`TRO_HOLD_W-1:0]        s_load_data,
    input  wire [`TRO_SOFT_TAG_W-1:0]    s_load_tag,

    // Decoded frame: eight frame beats and the outcome
    output wire                          m_out_valid,
    input  wire                          m_out_ready,
    output wire [`TRO_BEAT_IDX_W-1:0]    m_out_beat,
    output wire [`TRO_FRAME_BEAT_W-1:0]  m_out_data,
    output wire [`TRO_SOFT_TAG_W-1:0]    m_out_tag,
    output wire                          m_out_ok,
    output wire [3:0]                    m_out_half_iterations,

    output wire                          busy
);

    // Interface only: outputs held inactive until the unit is built
    assign s_load_ready = 1'b0;
    assign m_out_valid = 1'b0;
    assign m_out_beat = {`TRO_BEAT_IDX_W{1'b0}};
    assign m_out_data = {`TRO_FRAME_BEAT_W{1'b0}};
    assign m_out_tag = {`TRO_SOFT_TAG_W{1'b0}};
    assign m_out_ok = 1'b0;
    assign m_out_half_iterations = 4'd0;
    assign busy = 1'b0;

endmodule

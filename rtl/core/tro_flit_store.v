`include "tro_defs.vh"

module tro_flit_store #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES,
    parameter SLOTS   = `TRO_STORE_SLOTS,
    parameter WRITERS = `TRO_PATHS + 1
) (
    input  wire                                  clk,
    input  wire                                  rst_n,

    // Configuration
    input  wire [BUNDLES*`TRO_VCS*`TRO_SLOT_ID_W-1:0] cfg_reserve,
    input  wire [`TRO_NODES*(`TRO_BUNDLE_ID_W+1)-1:0] cfg_route,
    input  wire [BUNDLES-1:0]                    bundle_usable,
    input  wire [BUNDLES-1:0]                    bundle_init,
    input  wire [BUNDLES-1:0]                    bundle_flush,

    // Writers: eight paths and the soft decoders' receive
    input  wire [WRITERS-1:0]                    s_wr_req,
    output wire [WRITERS-1:0]                    s_wr_grant,
    output wire [`TRO_SLOT_ID_W-1:0]             s_wr_slot,
    input  wire [WRITERS-1:0]                    s_wr_valid,
    input  wire [WRITERS*`TRO_BEAT_W-1:0]        s_wr_data,
    input  wire [WRITERS-1:0]                    s_commit_valid,
    input  wire [WRITERS-1:0]                    s_commit_keep,
    input  wire [WRITERS*`TRO_SLOT_ID_W-1:0]     s_commit_slot,
    input  wire [WRITERS*`TRO_COMMIT_W-1:0]      s_commit_desc,
    output wire [WRITERS-1:0]                    s_commit_done,
    output wire [`TRO_OUTCOME_W-1:0]             s_commit_outcome,

    // Readers: the paths' link transmit
    input  wire [PATHS-1:0]                      s_rd_req,
    input  wire [PATHS*`TRO_SLOT_ID_W-1:0]       s_rd_slot,
    output wire [PATHS-1:0]                      s_rd_grant,
    output wire [PATHS-1:0]                      s_rd_valid,
    output wire [PATHS*`TRO_BEAT_W-1:0]          s_rd_data,

    // In-order release to the switch
    output wire                                  m_rel_valid,
    input  wire                                  m_rel_ready,
    output wire [`TRO_RELEASE_W-1:0]                 m_rel,

    // Cumulative credits granted per input bundle and VC
    output wire [BUNDLES*`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count,

    // Counter events per bundle, each a count in the cycle
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_duplicate,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_over_credit,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_unrouted,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_timeout_discard,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_init_discard
);

    // Interface only: outputs held inactive until the unit is built
    assign s_wr_grant = {WRITERS{1'b0}};
    assign s_wr_slot = {`TRO_SLOT_ID_W{1'b0}};
    assign s_commit_done = {WRITERS{1'b0}};
    assign s_commit_outcome = {`TRO_OUTCOME_W{1'b0}};
    assign s_rd_grant = {PATHS{1'b0}};
    assign s_rd_valid = {PATHS{1'b0}};
    assign s_rd_data = {(PATHS * `TRO_BEAT_W) {1'b0}};
    assign m_rel_valid = 1'b0;
    assign m_rel = {`TRO_RELEASE_W{1'b0}};
    assign credit_count = {(BUNDLES * `TRO_VCS * `TRO_CREDIT_W) {1'b0}};
    assign ev_duplicate = {(BUNDLES * `TRO_EVENT_AMOUNT_W) {1'b0}};
    assign ev_over_credit = {(BUNDLES * `TRO_EVENT_AMOUNT_W) {1'b0}};
    assign ev_unrouted = {(BUNDLES * `TRO_EVENT_AMOUNT_W) {1'b0}};
    assign ev_timeout_discard = {(BUNDLES * `TRO_EVENT_AMOUNT_W) {1'b0}};
    assign ev_init_discard = {(BUNDLES * `TRO_EVENT_AMOUNT_W) {1'b0}};

endmodule

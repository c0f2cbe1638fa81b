`include "tro_defs.vh"

module tro_switch_sched #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES,
    parameter SLOTS   = `TRO_STORE_SLOTS
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [PATHS*`TRO_BUNDLE_ID_W-1:0]     cfg_path_bundle,
    input  wire [BUNDLES-1:0]                    bundle_init,

    // Released flits from the flit store
    input  wire                                  s_rel_valid,
    output wire                                  s_rel_ready,
    input  wire [`TRO_RELEASE_W-1:0]                 s_rel,

    // Downstream credits seen by each path's link receive
    input  wire [PATHS*`TRO_VCS-1:0]             credit_valid,
    input  wire [PATHS*`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count,
    input  wire [PATHS-1:0]                      credit_load,

    // Freed replay data entries, for the 512 limit
    input  wire [PATHS-1:0]                      free_valid,
    input  wire [PATHS*`TRO_DESC_W-1:0]          free_desc,

    // Output bundles able to take a flit
    input  wire [BUNDLES-1:0]                    out_room,

    // One grant per cycle to the multipath scheduler
    output wire                                  m_grant_valid,
    input  wire                                  m_grant_ready,
    output wire [`TRO_DESC_W-1:0]                m_grant_desc,

    // Backlog per output bundle, for the power manager
    output wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] backlog
);

    // Interface only: outputs held inactive until the unit is built
    assign s_rel_ready = 1'b0;
    assign m_grant_valid = 1'b0;
    assign m_grant_desc = {`TRO_DESC_W{1'b0}};
    assign backlog = {(BUNDLES * (`TRO_SLOT_ID_W + 1)) {1'b0}};

endmodule

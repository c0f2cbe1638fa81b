`include "tro_defs.vh"

module tro_top #(
    parameter PATHS          = `TRO_PATHS,
    parameter BUNDLES        = `TRO_BUNDLES,
    parameter STORE_SLOTS    = `TRO_STORE_SLOTS,
    parameter REORDER_WINDOW = `TRO_BSN_WINDOW,
    parameter REPLAY_ENTRIES = `TRO_REPLAY_ENTRIES,
    parameter ESC_ENTRIES    = `TRO_ESC_ENTRIES,
    parameter SOFT_DECODERS  = `TRO_SOFT_DECODERS
) (
    input  wire                               clk,
    input  wire                               rst_n,

    // PHY receive, one beat per path
    input  wire [PATHS-1:0]                   s_rx_valid,
    input  wire [PATHS*`TRO_BEAT_W-1:0]       s_rx_data,
    input  wire [PATHS*`TRO_BEAT_REL_W-1:0]   s_rx_rel,

    // PHY transmit
    output wire [PATHS-1:0]                   m_tx_valid,
    input  wire [PATHS-1:0]                   m_tx_ready,
    output wire [PATHS*`TRO_BEAT_W-1:0]       m_tx_data,

    // PHY power handshake
    output wire [PATHS-1:0]                   phy_pwr_req,
    input  wire [PATHS-1:0]                   phy_pwr_ack,

    // Registers
    input  wire                               s_apb_psel,
    input  wire                               s_apb_penable,
    input  wire                               s_apb_pwrite,
    input  wire [`TRO_APB_ADDR_W-1:0]         s_apb_paddr,
    input  wire [`TRO_APB_DATA_W-1:0]         s_apb_pwdata,
    output wire [`TRO_APB_DATA_W-1:0]         s_apb_prdata,
    output wire                               s_apb_pready,
    output wire                               s_apb_pslverr,

    output wire                               irq
);

    // Interface only: outputs held inactive until the slices and shared units are joined
    assign m_tx_valid = {PATHS{1'b0}};
    assign m_tx_data = {(PATHS * `TRO_BEAT_W) {1'b0}};
    assign phy_pwr_req = {PATHS{1'b0}};
    assign s_apb_prdata = {`TRO_APB_DATA_W{1'b0}};
    assign s_apb_pready = 1'b0;
    assign s_apb_pslverr = 1'b0;
    assign irq = 1'b0;

endmodule

`include "tro_defs.vh"
`include "tro_csr_map.vh"

// Read multiplexer of the register block. It forms the identification and
// status words from the parameters and the units' status inputs, picks the
// addressed one under the registered group select, and merges it with the
// answers of the configuration registers and the counters. Every group
// answers zero unless selected, so the merge is an OR.
module tro_csr_read #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    // Registered request. Each group module reads only its own selects and
    // offsets.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`TRO_APB_ADDR_W-3:0] access_index,
    input wire [`TRO_CSR_GROUPS-1:0] access_select,
    /* verilator lint_on UNUSEDSIGNAL */

    // Answers of the other groups
    input wire                       config_mapped,
    input wire [`TRO_APB_DATA_W-1:0] config_value,
    input wire                       counters_mapped,
    input wire [`TRO_APB_DATA_W-1:0] counters_value,

    // Path status
    input wire [  PATHS*`TRO_PSTATE_W-1:0] path_state,
    input wire [                PATHS-1:0] lock,
    input wire [     PATHS*`TRO_LANES-1:0] lane_lock,
    input wire [PATHS*`TRO_TX_STATE_W-1:0] tx_state,
    input wire [PATHS*`TRO_TX_STATE_W-1:0] partner_tx_state,
    input wire [                PATHS-1:0] park,
    input wire [                PATHS-1:0] partner_park,
    input wire [                PATHS-1:0] own_degraded,
    input wire [                PATHS-1:0] partner_degraded,
    input wire [  PATHS*`TRO_HEALTH_W-1:0] health,

    // Bundle status
    input wire [    BUNDLES*`TRO_POSITIONS-1:0] bundle_usable,
    input wire [    BUNDLES*`TRO_POSITIONS-1:0] bundle_parked,
    input wire [                   BUNDLES-1:0] bundle_requesting,
    input wire [                   BUNDLES-1:0] bundle_answering,
    input wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] bundle_load,

    // Queue status
    input wire [                                    2:0] esc_occupancy,
    input wire [                 `TRO_SOFT_DECODERS-1:0] soft_busy,
    input wire [               `TRO_SOFT_DECODERS*4-1:0] soft_half_iterations,
    input wire [                            PATHS*3-1:0] path_pending,
    input wire [         PATHS*(`TRO_REPLAY_ID_W+1)-1:0] replay_data_used,
    input wire [                   PATHS*`TRO_PSN_W-1:0] replay_psn_open,
    input wire [BUNDLES*`TRO_VCS*(`TRO_SLOT_ID_W+1)-1:0] backlog,

    output wire                       read_mapped,
    output wire [`TRO_APB_DATA_W-1:0] read_value
);

  localparam DATA_W = `TRO_APB_DATA_W;
  localparam PSTATE_W = `TRO_PSTATE_W;
  localparam LANES = `TRO_LANES;
  localparam TX_STATE_W = `TRO_TX_STATE_W;
  localparam HEALTH_W = `TRO_HEALTH_W;
  localparam POSITIONS = `TRO_POSITIONS;
  localparam LOAD_W = `TRO_SLOT_ID_W + 1;
  localparam VCS = `TRO_VCS;
  localparam FLOWS = BUNDLES * VCS;
  localparam DECODERS = `TRO_SOFT_DECODERS;
  localparam PENDING_W = 3;
  localparam USED_W = `TRO_REPLAY_ID_W + 1;
  localparam OPEN_W = `TRO_PSN_W;
  localparam HALF_W = 4;
  localparam GLOBAL_SPAN_W = `TRO_CSR_GLOBAL_SPAN_W;
  localparam PATH_SPAN_W = `TRO_CSR_PATH_SPAN_W;
  localparam BUNDLE_STATUS_SPAN_W = `TRO_CSR_BUNDLE_STATUS_SPAN_W;
  localparam PATH_SPAN = 1 << PATH_SPAN_W;
  localparam BUNDLE_STATUS_SPAN = 1 << BUNDLE_STATUS_SPAN_W;

  // Identification
  localparam [DATA_W-1:0] ID_VALUE = 32'h54524C4C;
  localparam [7:0] VERSION_MAJOR = 8'd1;
  localparam [7:0] VERSION_MINOR = 8'd0;
  localparam [DATA_W-1:0] PATHS_VALUE = PATHS;
  localparam [DATA_W-1:0] BUNDLES_VALUE = BUNDLES;

  // Status fields
  localparam STATUS_STATE_LSB = 0;
  localparam STATUS_LOCK_BIT = 3;
  localparam STATUS_LANE_LOCK_LSB = 4;
  localparam STATUS_TX_STATE_LSB = 8;
  localparam STATUS_PARTNER_TX_STATE_LSB = 10;
  localparam STATUS_PARK_BIT = 12;
  localparam STATUS_PARTNER_PARK_BIT = 13;
  localparam STATUS_OWN_DEGRADED_BIT = 14;
  localparam STATUS_PARTNER_DEGRADED_BIT = 15;
  localparam STATUS_HEALTH_LSB = 16;
  localparam BUNDLE_USABLE_LSB = 0;
  localparam BUNDLE_PARKED_LSB = 4;
  localparam BUNDLE_REQUESTING_BIT = 8;
  localparam BUNDLE_ANSWERING_BIT = 9;
  localparam BUNDLE_LOAD_LSB = 16;
  localparam OCCUPANCY_LSB = 0;
  localparam SOFT_BUSY_BIT = 0;
  localparam SOFT_HALF_LSB = 4;
  localparam PENDING_LSB = 0;
  localparam REPLAY_DATA_LSB = 8;
  localparam REPLAY_PSN_LSB = 16;
  localparam BACKLOG_LSB = 0;

  localparam [GLOBAL_SPAN_W-1:0] SOFT_STATUS_WORD = `TRO_CSR_SOFT_STATUS_WORD;

  wire [GLOBAL_SPAN_W-1:0] global_offset = access_index[GLOBAL_SPAN_W-1:0];
  // The map has room for two decoders at an even word, so the low offset bit
  // picks the decoder
  wire decoder = global_offset[0];
  wire [PATH_SPAN_W-1:0] path_offset = access_index[PATH_SPAN_W-1:0];
  wire [BUNDLE_STATUS_SPAN_W-1:0] bundle_offset = access_index[BUNDLE_STATUS_SPAN_W-1:0];

  // Identification words
  wire [DATA_W-1:0] sizes_word;
  assign sizes_word[3:0]   = PATHS_VALUE[3:0];
  assign sizes_word[7:4]   = BUNDLES_VALUE[3:0];
  assign sizes_word[11:8]  = `TRO_SOFT_DECODERS;
  assign sizes_word[15:12] = `TRO_ESC_ENTRIES;
  assign sizes_word[23:16] = `TRO_REPLAY_ENTRIES;
  assign sizes_word[31:24] = 8'd0;

  wire [DATA_W-1:0] store_sizes_word;
  assign store_sizes_word[15:0]  = `TRO_STORE_SLOTS;
  assign store_sizes_word[31:16] = `TRO_BSN_WINDOW;

  // Per-path words, padded to the span of eight
  wire [PATH_SPAN*DATA_W-1:0] path_status_words;
  wire [PATH_SPAN*DATA_W-1:0] path_queue_words;
  wire [PATH_SPAN*DATA_W-1:0] backlog_words;
  wire [PATH_SPAN-1:0] path_present;
  wire [PATH_SPAN-1:0] flow_present;
  wire [BUNDLE_STATUS_SPAN*DATA_W-1:0] bundle_status_words;
  wire [BUNDLE_STATUS_SPAN-1:0] bundle_present;

  genvar entry;
  generate
    for (entry = 0; entry < PATH_SPAN; entry = entry + 1) begin : g_path_words
      if (entry < PATHS) begin : g_present
        reg [DATA_W-1:0] status_word;
        reg [DATA_W-1:0] queue_word;
        always @(*) begin
          status_word = {DATA_W{1'b0}};
          status_word[STATUS_STATE_LSB+:PSTATE_W] = path_state[entry*PSTATE_W+:PSTATE_W];
          status_word[STATUS_LOCK_BIT] = lock[entry];
          status_word[STATUS_LANE_LOCK_LSB+:LANES] = lane_lock[entry*LANES+:LANES];
          status_word[STATUS_TX_STATE_LSB+:TX_STATE_W] = tx_state[entry*TX_STATE_W+:TX_STATE_W];
          status_word[STATUS_PARTNER_TX_STATE_LSB+:TX_STATE_W] =
              partner_tx_state[entry*TX_STATE_W+:TX_STATE_W];
          status_word[STATUS_PARK_BIT] = park[entry];
          status_word[STATUS_PARTNER_PARK_BIT] = partner_park[entry];
          status_word[STATUS_OWN_DEGRADED_BIT] = own_degraded[entry];
          status_word[STATUS_PARTNER_DEGRADED_BIT] = partner_degraded[entry];
          status_word[STATUS_HEALTH_LSB+:HEALTH_W] = health[entry*HEALTH_W+:HEALTH_W];

          queue_word = {DATA_W{1'b0}};
          queue_word[PENDING_LSB+:PENDING_W] = path_pending[entry*PENDING_W+:PENDING_W];
          queue_word[REPLAY_DATA_LSB+:USED_W] = replay_data_used[entry*USED_W+:USED_W];
          queue_word[REPLAY_PSN_LSB+:OPEN_W] = replay_psn_open[entry*OPEN_W+:OPEN_W];
        end

        assign path_status_words[entry*DATA_W+:DATA_W] = status_word;
        assign path_queue_words[entry*DATA_W+:DATA_W] = queue_word;
        assign path_present[entry] = 1'b1;
      end else begin : g_hole
        assign path_status_words[entry*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign path_queue_words[entry*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign path_present[entry] = 1'b0;
      end

      // Backlog word 2b + v
      if (entry < FLOWS) begin : g_flow
        assign backlog_words[entry*DATA_W+:DATA_W] = {
          {(DATA_W - BACKLOG_LSB - LOAD_W) {1'b0}}, backlog[entry*LOAD_W+:LOAD_W]
        };
        assign flow_present[entry] = 1'b1;
      end else begin : g_no_flow
        assign backlog_words[entry*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign flow_present[entry] = 1'b0;
      end
    end

    for (entry = 0; entry < BUNDLE_STATUS_SPAN; entry = entry + 1) begin : g_bundle_words
      if (entry < BUNDLES) begin : g_present
        reg [DATA_W-1:0] status_word;
        always @(*) begin
          status_word = {DATA_W{1'b0}};
          status_word[BUNDLE_USABLE_LSB+:POSITIONS] = bundle_usable[entry*POSITIONS+:POSITIONS];
          status_word[BUNDLE_PARKED_LSB+:POSITIONS] = bundle_parked[entry*POSITIONS+:POSITIONS];
          status_word[BUNDLE_REQUESTING_BIT] = bundle_requesting[entry];
          status_word[BUNDLE_ANSWERING_BIT] = bundle_answering[entry];
          status_word[BUNDLE_LOAD_LSB+:LOAD_W] = bundle_load[entry*LOAD_W+:LOAD_W];
        end

        assign bundle_status_words[entry*DATA_W+:DATA_W] = status_word;
        assign bundle_present[entry] = 1'b1;
      end else begin : g_hole
        assign bundle_status_words[entry*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign bundle_present[entry] = 1'b0;
      end
    end
  endgenerate

  // Status and identification of the first access cycle
  reg status_mapped;
  reg [DATA_W-1:0] status_value;
  always @(*) begin
    status_mapped = 1'b0;
    status_value  = {DATA_W{1'b0}};
    if (access_select[`TRO_CSR_PATH_STATUS]) begin
      status_mapped = path_present[path_offset];
      status_value  = path_status_words[path_offset*DATA_W+:DATA_W];
    end
    if (access_select[`TRO_CSR_BUNDLE_STATUS]) begin
      status_mapped = bundle_present[bundle_offset];
      status_value  = bundle_status_words[bundle_offset*DATA_W+:DATA_W];
    end
    if (access_select[`TRO_CSR_PATH_QUEUE]) begin
      status_mapped = path_present[path_offset];
      status_value  = path_queue_words[path_offset*DATA_W+:DATA_W];
    end
    if (access_select[`TRO_CSR_BACKLOG]) begin
      status_mapped = flow_present[path_offset];
      status_value  = backlog_words[path_offset*DATA_W+:DATA_W];
    end
    if (access_select[`TRO_CSR_GLOBAL]) begin
      case (global_offset)
        `TRO_CSR_ID_WORD: begin
          status_mapped = 1'b1;
          status_value  = ID_VALUE;
        end
        `TRO_CSR_VERSION_WORD: begin
          status_mapped = 1'b1;
          status_value  = {16'd0, VERSION_MAJOR, VERSION_MINOR};
        end
        `TRO_CSR_SIZES_WORD: begin
          status_mapped = 1'b1;
          status_value  = sizes_word;
        end
        `TRO_CSR_STORE_SIZES_WORD: begin
          status_mapped = 1'b1;
          status_value  = store_sizes_word;
        end
        `TRO_CSR_ESC_STATUS_WORD: begin
          status_mapped = 1'b1;
          status_value[OCCUPANCY_LSB+:3] = esc_occupancy;
        end
        default: begin
          status_mapped = 1'b0;
        end
      endcase
      if (global_offset >= SOFT_STATUS_WORD && global_offset < SOFT_STATUS_WORD + DECODERS) begin
        status_mapped = 1'b1;
        status_value[SOFT_BUSY_BIT] = soft_busy[decoder];
        status_value[SOFT_HALF_LSB+:HALF_W] = soft_half_iterations[decoder*HALF_W+:HALF_W];
      end
    end
  end

  assign read_mapped = status_mapped || config_mapped || counters_mapped;
  assign read_value  = status_value | config_value | counters_value;

endmodule

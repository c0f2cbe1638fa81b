`include "tro_defs.vh"

// Register block behind the APB slave. Each transfer is decoded and checked
// in its setup phase, so the access phase answers from registers with no wait
// state and a write lands at the edge that ends it. A read returns the value
// of the access phase, which for counters and interrupt bits is their next
// value as seen in the setup phase.
module tro_csr #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`TRO_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`TRO_APB_DATA_W-1:0] s_apb_pwdata,
    output wire [`TRO_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // Path and bundle configuration
    output wire [                          PATHS-1:0] cfg_path_enable,
    output wire [         PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    output wire [          PATHS*`TRO_POSITION_W-1:0] cfg_path_position,
    output wire [                        BUNDLES-1:0] cfg_leader,
    output wire [`TRO_NODES*(`TRO_BUNDLE_ID_W+1)-1:0] cfg_route,
    output wire [BUNDLES*`TRO_VCS*`TRO_SLOT_ID_W-1:0] cfg_reserve,

    // Health and power settings
    output wire [              3:0] cfg_health_shift,
    output wire [              7:0] cfg_escalate_weight,
    output wire [              7:0] cfg_nak_weight,
    output wire [              7:0] cfg_timeout_weight,
    output wire [             15:0] cfg_degrade_threshold,
    output wire [             15:0] cfg_recover_threshold,
    output wire [             15:0] cfg_down_threshold,
    output wire [              3:0] cfg_down_timeouts,
    output wire [             19:0] cfg_health_hold,
    output wire [              7:0] cfg_low_load,
    output wire [              7:0] cfg_high_load,
    output wire [              7:0] cfg_park_hold,
    output wire [             19:0] cfg_drain_limit,
    output wire [ `TRO_SLOT_ID_W:0] cfg_backlog_limit,
    output wire [`TRO_WEIGHT_W-1:0] cfg_weight_active,
    output wire [`TRO_WEIGHT_W-1:0] cfg_weight_degraded,
    output wire [             15:0] cfg_timer_limit,
    output wire [             23:0] cfg_bundle_timeout,
    output wire [             19:0] cfg_power_timeout,
    output wire [             19:0] cfg_wake_timeout,
    output wire [             19:0] cfg_holdoff,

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
    input wire [                PATHS-1:0] path_pending,

    // Bundle status
    input wire [    BUNDLES*`TRO_POSITIONS-1:0] bundle_usable,
    input wire [    BUNDLES*`TRO_POSITIONS-1:0] bundle_parked,
    input wire [                   BUNDLES-1:0] bundle_requesting,
    input wire [                   BUNDLES-1:0] bundle_answering,
    input wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] bundle_load,

    // Path counter events. CRC errors and stored flits come as counts of up
    // to two, one from the path's flit check and one from the soft decoders'.
    input wire [PATHS-1:0] ev_verdict,
    input wire [PATHS*`TRO_CORRECTED_W-1:0] ev_corrected,
    input wire [PATHS-1:0] ev_escalate,
    input wire [PATHS-1:0] ev_overflow,
    input wire [PATHS-1:0] ev_soft_ok,
    input wire [PATHS-1:0] ev_soft_fail,
    input wire [PATHS*2-1:0] ev_crc_error,
    input wire [PATHS-1:0] ev_nak_sent,
    input wire [PATHS-1:0] ev_nak_received,
    input wire [PATHS-1:0] ev_replay,
    input wire [PATHS-1:0] ev_timeout,
    input wire [PATHS-1:0] ev_down,
    input wire [PATHS-1:0] ev_mismatch,
    input wire [PATHS-1:0] ev_power_timeout,
    input wire [PATHS*2-1:0] ev_flit_rx,
    input wire [PATHS-1:0] ev_flit_tx,

    // Bundle counter events, each a count of events in the cycle
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_duplicate,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_over_credit,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_unrouted,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_timeout_discard,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_init_discard,

    output wire irq
);

  localparam DATA_W = `TRO_APB_DATA_W;
  localparam INDEX_W = `TRO_APB_ADDR_W - 2;
  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
  localparam POSITION_W = `TRO_POSITION_W;
  localparam PSTATE_W = `TRO_PSTATE_W;
  localparam SLOTS_W = `TRO_SLOT_ID_W;
  localparam NODES = `TRO_NODES;
  localparam VCS = `TRO_VCS;
  localparam RESERVES = BUNDLES * VCS;
  localparam ROUTE_W = BUNDLE_W + 1;
  localparam LANES = `TRO_LANES;
  localparam TX_STATE_W = `TRO_TX_STATE_W;
  localparam HEALTH_W = `TRO_HEALTH_W;
  localparam POSITIONS = `TRO_POSITIONS;
  localparam LOAD_W = SLOTS_W + 1;

  // Word indexes of the map (byte address divided by four)
  localparam ID_INDEX = 0;
  localparam VERSION_INDEX = 1;
  localparam SIZES_INDEX = 2;
  localparam STORE_SIZES_INDEX = 3;
  localparam LEADER_INDEX = 4;
  localparam IRQ_RAW_INDEX = 5;
  localparam IRQ_ENABLE_INDEX = 6;
  localparam IRQ_STATUS_INDEX = 7;
  localparam PATH_CFG_INDEX = 16;
  localparam PATH_STATUS_INDEX = 24;
  localparam ROUTE_INDEX = 32;
  localparam RESERVE_INDEX = 48;
  localparam BUNDLE_STATUS_INDEX = 56;
  localparam SETTING_INDEX = 64;
  localparam PATH_CNT_INDEX = 128;
  localparam BUNDLE_CNT_INDEX = 256;

  // Words spanned by each array of registers, a power of two that its base
  // is aligned to
  localparam PATH_SPAN_W = 3;
  localparam ROUTE_SPAN_W = 4;
  localparam RESERVE_SPAN_W = 3;
  localparam BUNDLE_STATUS_SPAN_W = 2;
  localparam SETTING_SPAN_W = 4;
  localparam PATH_CNT_SPAN_W = 7;
  localparam BUNDLE_CNT_SPAN_W = 5;
  localparam PATH_SPAN = 1 << PATH_SPAN_W;
  localparam ROUTE_SPAN = 1 << ROUTE_SPAN_W;
  localparam RESERVE_SPAN = 1 << RESERVE_SPAN_W;
  localparam BUNDLE_STATUS_SPAN = 1 << BUNDLE_STATUS_SPAN_W;
  localparam SETTING_SPAN = 1 << SETTING_SPAN_W;
  localparam PATH_CNT_SPAN = 1 << PATH_CNT_SPAN_W;
  localparam BUNDLE_CNT_SPAN = 1 << BUNDLE_CNT_SPAN_W;

  // Counter blocks: path p owns 16 words and bundle b owns 8
  localparam PATH_CNT_STRIDE = 16;
  localparam PATH_CNT_COUNT = 15;
  localparam BUNDLE_CNT_STRIDE = 8;
  localparam BUNDLE_CNT_COUNT = 5;
  localparam PATH_COUNTERS = PATHS * PATH_CNT_COUNT;
  localparam BUNDLE_COUNTERS = BUNDLES * BUNDLE_CNT_COUNT;
  localparam STEP_W = `TRO_CORRECTED_W;
  localparam AMOUNT_W = `TRO_EVENT_AMOUNT_W;

  // Path counter numbers
  localparam CNT_CORRECTED = 0;
  localparam CNT_ESCALATED = 1;
  localparam CNT_OVERFLOW = 2;
  localparam CNT_SOFT_OK = 3;
  localparam CNT_SOFT_FAIL = 4;
  localparam CNT_CRC_ERROR = 5;
  localparam CNT_NAK_SENT = 6;
  localparam CNT_NAK_RECEIVED = 7;
  localparam CNT_REPLAY = 8;
  localparam CNT_TIMEOUT = 9;
  localparam CNT_DOWN = 10;
  localparam CNT_MISMATCH = 11;
  localparam CNT_POWER_TIMEOUT = 12;
  localparam CNT_FLIT_RX = 13;
  localparam CNT_FLIT_TX = 14;

  // Bundle counter numbers
  localparam CNT_DUPLICATE = 0;
  localparam CNT_OVER_CREDIT = 1;
  localparam CNT_UNROUTED = 2;
  localparam CNT_TIMEOUT_DISCARD = 3;
  localparam CNT_INIT_DISCARD = 4;

  // Identification
  localparam [DATA_W-1:0] ID_VALUE = 32'h54524C4C;
  localparam [7:0] VERSION_MAJOR = 8'd1;
  localparam [7:0] VERSION_MINOR = 8'd0;
  localparam REORDER_WINDOW = `TRO_BSN_WINDOW;
  localparam [DATA_W-1:0] PATHS_VALUE = PATHS;
  localparam [DATA_W-1:0] BUNDLES_VALUE = BUNDLES;

  // Interrupt bits
  localparam IRQ_W = 8;
  localparam IRQ_OVER_CREDIT = 0;
  localparam IRQ_UNROUTED = 1;
  localparam IRQ_BUNDLE_TIMEOUT = 2;
  localparam IRQ_PATH_DOWN = 3;
  localparam IRQ_MISMATCH = 4;
  localparam IRQ_POWER_TIMEOUT = 5;
  localparam IRQ_INIT_DISCARD = 6;
  localparam IRQ_SATURATED = 7;

  // Register fields
  localparam PATH_ENABLE_BIT = 0;
  localparam PATH_BUNDLE_LSB = 4;
  localparam PATH_POSITION_LSB = 8;
  localparam ROUTE_BUNDLE_LSB = 0;
  localparam ROUTE_VALID_BIT = 8;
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
  localparam [DATA_W-1:0] PLACEMENT_MASK = (((1 << BUNDLE_W) - 1) << PATH_BUNDLE_LSB) |
      (((1 << POSITION_W) - 1) << PATH_POSITION_LSB);
  localparam [SLOTS_W-1:0] RESERVE_RESET = 16;
  localparam RESERVE_SUM_W = SLOTS_W + 3;
  localparam [RESERVE_SUM_W-1:0] RESERVE_WINDOW_MAX = REORDER_WINDOW;
  localparam [DATA_W-1:0] RESERVE_SUM_LIMIT = `TRO_STORE_SLOTS - PATHS - 1;
  localparam [RESERVE_SUM_W-1:0] RESERVE_SUM_MAX = RESERVE_SUM_LIMIT[RESERVE_SUM_W-1:0];

  // Health and power settings: one word each from SETTING_INDEX upward, with
  // their writable bits and reset values
  localparam SETTINGS = 14;
  localparam HEALTH_CFG = 0;
  localparam DEGRADE = 1;
  localparam HEALTH_DOWN = 2;
  localparam HEALTH_HOLD = 3;
  localparam LOAD = 4;
  localparam PARK_HOLD = 5;
  localparam DRAIN_LIMIT = 6;
  localparam BACKLOG_LIMIT = 7;
  localparam WEIGHTS = 8;
  localparam REPLAY_TIMEOUT = 9;
  localparam BUNDLE_TIMEOUT = 10;
  localparam POWER_TIMEOUT = 11;
  localparam WAKE_TIMEOUT = 12;
  localparam RESTART_HOLDOFF = 13;

  localparam [SETTING_SPAN*DATA_W-1:0] SETTING_MASKS = {
    32'h00000000,  // unmapped
    32'h00000000,  // unmapped
    32'h000FFFFF,  // RESTART_HOLDOFF
    32'h000FFFFF,  // WAKE_TIMEOUT
    32'h000FFFFF,  // POWER_TIMEOUT
    32'h00FFFFFF,  // BUNDLE_TIMEOUT
    32'h0000FFFF,  // REPLAY_TIMEOUT
    32'h00001F1F,  // WEIGHTS
    32'h000003FF,  // BACKLOG_LIMIT
    32'h000FFFFF,  // DRAIN_LIMIT
    32'h000000FF,  // PARK_HOLD
    32'h0000FFFF,  // LOAD
    32'h000FFFFF,  // HEALTH_HOLD
    32'h000FFFFF,  // HEALTH_DOWN
    32'hFFFFFFFF,  // DEGRADE
    32'hFFFFFF0F  // HEALTH_CFG
  };

  localparam [SETTINGS*DATA_W-1:0] SETTING_RESETS = {
    32'h00000400,  // RESTART_HOLDOFF
    32'h00008000,  // WAKE_TIMEOUT
    32'h00002000,  // POWER_TIMEOUT
    32'h00010000,  // BUNDLE_TIMEOUT
    32'h000004B0,  // REPLAY_TIMEOUT
    32'h00000110,  // WEIGHTS
    32'h00000040,  // BACKLOG_LIMIT
    32'h00001000,  // DRAIN_LIMIT
    32'h00000004,  // PARK_HOLD
    32'h00005028,  // LOAD
    32'h00000400,  // HEALTH_HOLD
    32'h00044000,  // HEALTH_DOWN
    32'h00200040,  // DEGRADE
    32'h40201006  // HEALTH_CFG
  };

  // Setting fields
  localparam HEALTH_SHIFT_LSB = 0;
  localparam HEALTH_SHIFT_W = 4;
  localparam THRESHOLD_W = 16;
  localparam DEGRADE_ENTER_LSB = 0;
  localparam DEGRADE_LEAVE_LSB = 16;
  localparam DOWN_THRESHOLD_LSB = 0;
  localparam DOWN_TIMEOUTS_LSB = 16;
  localparam DOWN_TIMEOUTS_W = 4;
  localparam CYCLES_W = 20;
  localparam REPLAY_CYCLES_W = 16;
  localparam BUNDLE_CYCLES_W = 24;
  localparam LOAD_LOW_LSB = 0;
  localparam LOAD_LOW_W = 8;
  localparam LOAD_HIGH_LSB = 8;
  localparam LOAD_HIGH_W = 8;
  localparam PARK_HOLD_W = 8;
  localparam WEIGHT_ACTIVE_LSB = 0;
  localparam WEIGHT_DEGRADED_LSB = 8;
  localparam WEIGHT_FIELD_W = `TRO_WEIGHT_W;
  localparam ESC_WEIGHT_LSB = 8;
  localparam NAK_WEIGHT_LSB = 16;
  localparam TIMEOUT_WEIGHT_LSB = 24;
  localparam HEALTH_WEIGHT_W = 8;

  integer index;

  // Membership of a word number in a block aligned to its span
  function in_block;
    input [DATA_W-1:0] number;
    input [DATA_W-1:0] base;
    input [DATA_W-1:0] span;
    begin
      in_block = (number & ~(span - 1)) == base;
    end
  endfunction

  // Weights, timeouts and hold times refuse a write with any of them zero
  function zero_refused;
    input [SETTING_SPAN_W-1:0] setting;
    input [DATA_W-1:0] data;
    begin
      case (setting)
        HEALTH_CFG:
        zero_refused = data[ESC_WEIGHT_LSB+:HEALTH_WEIGHT_W] == 0 ||
            data[NAK_WEIGHT_LSB+:HEALTH_WEIGHT_W] == 0 ||
            data[TIMEOUT_WEIGHT_LSB+:HEALTH_WEIGHT_W] == 0;
        WEIGHTS:
        zero_refused = data[WEIGHT_ACTIVE_LSB+:WEIGHT_FIELD_W] == 0 ||
            data[WEIGHT_DEGRADED_LSB+:WEIGHT_FIELD_W] == 0;
        HEALTH_HOLD, PARK_HOLD, DRAIN_LIMIT, REPLAY_TIMEOUT, BUNDLE_TIMEOUT, POWER_TIMEOUT,
            WAKE_TIMEOUT, RESTART_HOLDOFF:
        zero_refused = (data & SETTING_MASKS[setting*DATA_W+:DATA_W]) == 0;
        default: zero_refused = 1'b0;
      endcase
    end
  endfunction

  // Registers
  reg pready_reg;
  reg pslverr_reg;
  reg [DATA_W-1:0] prdata_reg;
  reg commit_reg;
  reg [INDEX_W-1:0] commit_index_reg;
  wire [DATA_W-1:0] commit_number = {{(DATA_W - INDEX_W) {1'b0}}, commit_index_reg};
  reg [DATA_W-1:0] commit_data_reg;
  reg [PATHS-1:0] path_enable_reg;
  reg [PATHS*BUNDLE_W-1:0] path_bundle_reg;
  reg [PATHS*POSITION_W-1:0] path_position_reg;
  reg [BUNDLES-1:0] leader_reg;
  reg [NODES*ROUTE_W-1:0] route_reg;
  reg [RESERVES*SLOTS_W-1:0] reserve_reg;
  reg [SETTINGS*DATA_W-1:0] setting_reg;
  reg [IRQ_W-1:0] irq_raw_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;

  // Setup phase. An access phase that has no answer coming (its setup fell in
  // reset) is taken as a setup, so that transfer ends a cycle late instead of
  // hanging.
  wire setup = s_apb_psel && !(s_apb_penable && pready_reg);
  wire [INDEX_W-1:0] setup_index = s_apb_paddr[`TRO_APB_ADDR_W-1:2];
  wire setup_aligned = s_apb_paddr[1:0] == 2'b00;
  wire [DATA_W-1:0] setup_number = {{(DATA_W - INDEX_W) {1'b0}}, setup_index};
  wire setup_write = setup && s_apb_pwrite && setup_aligned;

  // Counter steps, path p counter i at p * PATH_CNT_COUNT + i
  wire [PATH_COUNTERS*STEP_W-1:0] path_steps;
  wire [BUNDLE_COUNTERS*AMOUNT_W-1:0] bundle_steps;

  genvar path;
  genvar bundle;
  genvar counter;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path_steps
      for (counter = 0; counter < PATH_CNT_COUNT; counter = counter + 1) begin : g_counter
        reg [STEP_W-1:0] step;
        always @(*) begin
          step = {STEP_W{1'b0}};
          case (counter)
            CNT_CORRECTED: step = ev_verdict[path] ? ev_corrected[path*STEP_W+:STEP_W] : step;
            CNT_ESCALATED: step[0] = ev_escalate[path];
            CNT_OVERFLOW: step[0] = ev_overflow[path];
            CNT_SOFT_OK: step[0] = ev_soft_ok[path];
            CNT_SOFT_FAIL: step[0] = ev_soft_fail[path];
            CNT_CRC_ERROR: step[1:0] = ev_crc_error[path*2+:2];
            CNT_NAK_SENT: step[0] = ev_nak_sent[path];
            CNT_NAK_RECEIVED: step[0] = ev_nak_received[path];
            CNT_REPLAY: step[0] = ev_replay[path];
            CNT_TIMEOUT: step[0] = ev_timeout[path];
            CNT_DOWN: step[0] = ev_down[path];
            CNT_MISMATCH: step[0] = ev_mismatch[path];
            CNT_POWER_TIMEOUT: step[0] = ev_power_timeout[path];
            CNT_FLIT_RX: step[1:0] = ev_flit_rx[path*2+:2];
            CNT_FLIT_TX: step[0] = ev_flit_tx[path];
            default: step = {STEP_W{1'b0}};
          endcase
        end

        assign path_steps[(path*PATH_CNT_COUNT+counter)*STEP_W+:STEP_W] = step;
      end
    end

    for (bundle = 0; bundle < BUNDLES; bundle = bundle + 1) begin : g_bundle_steps
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_DUPLICATE)*AMOUNT_W+:AMOUNT_W] =
          ev_duplicate[bundle*AMOUNT_W+:AMOUNT_W];
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_OVER_CREDIT)*AMOUNT_W+:AMOUNT_W] =
          ev_over_credit[bundle*AMOUNT_W+:AMOUNT_W];
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_UNROUTED)*AMOUNT_W+:AMOUNT_W] =
          ev_unrouted[bundle*AMOUNT_W+:AMOUNT_W];
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_TIMEOUT_DISCARD)*AMOUNT_W+:AMOUNT_W] =
          ev_timeout_discard[bundle*AMOUNT_W+:AMOUNT_W];
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_INIT_DISCARD)*AMOUNT_W+:AMOUNT_W] =
          ev_init_discard[bundle*AMOUNT_W+:AMOUNT_W];
    end
  endgenerate

  // Counters
  wire [PATH_COUNTERS-1:0] path_writes;
  wire [PATH_COUNTERS*DATA_W-1:0] path_counts_next;
  wire [PATH_COUNTERS-1:0] path_reached;
  wire [BUNDLE_COUNTERS-1:0] bundle_writes;
  wire [BUNDLE_COUNTERS*DATA_W-1:0] bundle_counts_next;
  wire [BUNDLE_COUNTERS-1:0] bundle_reached;

  // Read words of the counter blocks, with the unmapped holes at zero
  wire [PATH_CNT_SPAN*DATA_W-1:0] path_read_words;
  wire [BUNDLE_CNT_SPAN*DATA_W-1:0] bundle_read_words;
  wire [PATH_CNT_SPAN-1:0] path_cnt_present;
  wire [BUNDLE_CNT_SPAN-1:0] bundle_cnt_present;

  generate
    for (path = 0; path < PATH_CNT_SPAN / PATH_CNT_STRIDE; path = path + 1) begin : g_path_counters
      for (counter = 0; counter < PATH_CNT_STRIDE; counter = counter + 1) begin : g_counter
        localparam DENSE = path * PATH_CNT_COUNT + counter;
        localparam SLOT = path * PATH_CNT_STRIDE + counter;
        if (path < PATHS && counter < PATH_CNT_COUNT) begin : g_present
          // The write strobe is decoded in the setup phase, which keeps the
          // address decode off the path through the counter adder
          reg write_reg;
          always @(posedge clk) begin
            if (!rst_n) begin
              write_reg <= 1'b0;
            end else begin
              write_reg <= setup_write && setup_number == PATH_CNT_INDEX + SLOT;
            end
          end

          assign path_writes[DENSE] = write_reg;

          tro_csr_counter #(
              .STEP_W(STEP_W)
          ) u_counter (
              .clk        (clk),
              .rst_n      (rst_n),
              .step       (path_steps[DENSE*STEP_W+:STEP_W]),
              .write      (path_writes[DENSE]),
              .write_value(commit_data_reg),
              .count_next (path_counts_next[DENSE*DATA_W+:DATA_W]),
              .reached    (path_reached[DENSE])
          );

          assign path_read_words[SLOT*DATA_W+:DATA_W] = path_counts_next[DENSE*DATA_W+:DATA_W];
          assign path_cnt_present[SLOT] = 1'b1;
        end else begin : g_hole
          assign path_read_words[SLOT*DATA_W+:DATA_W] = {DATA_W{1'b0}};
          assign path_cnt_present[SLOT] = 1'b0;
        end
      end
    end

    for (
        bundle = 0; bundle < BUNDLE_CNT_SPAN / BUNDLE_CNT_STRIDE; bundle = bundle + 1
    ) begin : g_bundle_counters
      for (counter = 0; counter < BUNDLE_CNT_STRIDE; counter = counter + 1) begin : g_counter
        localparam DENSE = bundle * BUNDLE_CNT_COUNT + counter;
        localparam SLOT = bundle * BUNDLE_CNT_STRIDE + counter;
        if (bundle < BUNDLES && counter < BUNDLE_CNT_COUNT) begin : g_present
          reg write_reg;
          always @(posedge clk) begin
            if (!rst_n) begin
              write_reg <= 1'b0;
            end else begin
              write_reg <= setup_write && setup_number == BUNDLE_CNT_INDEX + SLOT;
            end
          end

          assign bundle_writes[DENSE] = write_reg;

          tro_csr_counter #(
              .STEP_W(AMOUNT_W)
          ) u_counter (
              .clk        (clk),
              .rst_n      (rst_n),
              .step       (bundle_steps[DENSE*AMOUNT_W+:AMOUNT_W]),
              .write      (bundle_writes[DENSE]),
              .write_value(commit_data_reg),
              .count_next (bundle_counts_next[DENSE*DATA_W+:DATA_W]),
              .reached    (bundle_reached[DENSE])
          );

          assign bundle_read_words[SLOT*DATA_W+:DATA_W] = bundle_counts_next[DENSE*DATA_W+:DATA_W];
          assign bundle_cnt_present[SLOT] = 1'b1;
        end else begin : g_hole
          assign bundle_read_words[SLOT*DATA_W+:DATA_W] = {DATA_W{1'b0}};
          assign bundle_cnt_present[SLOT] = 1'b0;
        end
      end
    end
  endgenerate

  // Interrupt events. Only a bundle timeout makes a running bundle request
  // initialization again, so the rise of requesting marks a timeout also when
  // it had no flit to discard.
  reg [BUNDLES-1:0] requesting_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      requesting_reg <= {BUNDLES{1'b1}};
    end else begin
      requesting_reg <= bundle_requesting;
    end
  end

  wire [IRQ_W-1:0] irq_set;
  assign irq_set[IRQ_OVER_CREDIT] = |ev_over_credit;
  assign irq_set[IRQ_UNROUTED] = |ev_unrouted;
  assign irq_set[IRQ_BUNDLE_TIMEOUT] = |ev_timeout_discard || |(bundle_requesting & ~requesting_reg);
  assign irq_set[IRQ_PATH_DOWN] = |ev_down;
  assign irq_set[IRQ_MISMATCH] = |ev_mismatch;
  assign irq_set[IRQ_POWER_TIMEOUT] = |ev_power_timeout;
  assign irq_set[IRQ_INIT_DISCARD] = |ev_init_discard;
  assign irq_set[IRQ_SATURATED] = |path_reached || |bundle_reached;

  wire [IRQ_W-1:0] irq_clear = (commit_reg && commit_number == IRQ_STATUS_INDEX) ?
      commit_data_reg[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_raw_next = (irq_raw_reg & ~irq_clear) | irq_set;

  // Register words
  wire [DATA_W-1:0] sizes_word;
  assign sizes_word[3:0]   = PATHS_VALUE[3:0];
  assign sizes_word[7:4]   = BUNDLES_VALUE[3:0];
  assign sizes_word[11:8]  = `TRO_SOFT_DECODERS;
  assign sizes_word[15:12] = `TRO_ESC_ENTRIES;
  assign sizes_word[23:16] = `TRO_REPLAY_ENTRIES;
  assign sizes_word[31:24] = 8'd0;

  wire [DATA_W-1:0] store_sizes_word;
  assign store_sizes_word[15:0]  = `TRO_STORE_SLOTS;
  assign store_sizes_word[31:16] = REORDER_WINDOW;

  wire [PATH_SPAN*DATA_W-1:0] path_cfg_words;
  wire [PATH_SPAN*DATA_W-1:0] path_status_words;
  wire [PATH_SPAN-1:0] path_present;
  wire [PATH_SPAN-1:0] path_busy;
  generate
    for (path = PATHS; path < PATH_SPAN; path = path + 1) begin : g_path_hole
      assign path_busy[path] = 1'b0;
      assign path_cfg_words[path*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      assign path_status_words[path*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      assign path_present[path] = 1'b0;
    end

    for (path = 0; path < PATHS; path = path + 1) begin : g_path_words
      assign path_present[path] = 1'b1;
      assign path_busy[path] = path_pending[path] ||
          path_state[path*PSTATE_W+:PSTATE_W] != `TRO_PSTATE_DOWN;

      assign path_cfg_words[path*DATA_W+:DATA_W] = {
        {(DATA_W - PATH_POSITION_LSB - POSITION_W) {1'b0}},
        path_position_reg[path*POSITION_W+:POSITION_W],
        {(PATH_POSITION_LSB - PATH_BUNDLE_LSB - BUNDLE_W) {1'b0}},
        path_bundle_reg[path*BUNDLE_W+:BUNDLE_W],
        {(PATH_BUNDLE_LSB - PATH_ENABLE_BIT - 1) {1'b0}},
        path_enable_reg[path]
      };

      reg [DATA_W-1:0] status_word;
      always @(*) begin
        status_word = {DATA_W{1'b0}};
        status_word[STATUS_STATE_LSB+:PSTATE_W] = path_state[path*PSTATE_W+:PSTATE_W];
        status_word[STATUS_LOCK_BIT] = lock[path];
        status_word[STATUS_LANE_LOCK_LSB+:LANES] = lane_lock[path*LANES+:LANES];
        status_word[STATUS_TX_STATE_LSB+:TX_STATE_W] = tx_state[path*TX_STATE_W+:TX_STATE_W];
        status_word[STATUS_PARTNER_TX_STATE_LSB+:TX_STATE_W] =
            partner_tx_state[path*TX_STATE_W+:TX_STATE_W];
        status_word[STATUS_PARK_BIT] = park[path];
        status_word[STATUS_PARTNER_PARK_BIT] = partner_park[path];
        status_word[STATUS_OWN_DEGRADED_BIT] = own_degraded[path];
        status_word[STATUS_PARTNER_DEGRADED_BIT] = partner_degraded[path];
        status_word[STATUS_HEALTH_LSB+:HEALTH_W] = health[path*HEALTH_W+:HEALTH_W];
      end

      assign path_status_words[path*DATA_W+:DATA_W] = status_word;
    end
  endgenerate

  // Reservations, bundle status and settings, padded to their spans
  wire [RESERVE_SPAN*DATA_W-1:0] reserve_words;
  wire [RESERVE_SPAN-1:0] reserve_present;
  wire [BUNDLE_STATUS_SPAN*DATA_W-1:0] bundle_status_words;
  wire [BUNDLE_STATUS_SPAN-1:0] bundle_present;
  wire [SETTING_SPAN*DATA_W-1:0] setting_words;
  wire [SETTING_SPAN-1:0] setting_present;

  genvar entry;
  generate
    for (entry = 0; entry < RESERVE_SPAN; entry = entry + 1) begin : g_reserve_words
      if (entry < RESERVES) begin : g_present
        assign reserve_words[entry*DATA_W+:DATA_W] = {
          {(DATA_W - SLOTS_W) {1'b0}}, reserve_reg[entry*SLOTS_W+:SLOTS_W]
        };
        assign reserve_present[entry] = 1'b1;
      end else begin : g_hole
        assign reserve_words[entry*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign reserve_present[entry] = 1'b0;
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

    for (entry = 0; entry < SETTING_SPAN; entry = entry + 1) begin : g_setting_words
      if (entry < SETTINGS) begin : g_present
        assign setting_words[entry*DATA_W+:DATA_W] = setting_reg[entry*DATA_W+:DATA_W];
        assign setting_present[entry] = 1'b1;
      end else begin : g_hole
        assign setting_words[entry*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign setting_present[entry] = 1'b0;
      end
    end
  endgenerate

  // Read decode of the setup phase
  wire [PATH_SPAN_W-1:0] path_offset = setup_index[PATH_SPAN_W-1:0];
  wire [ROUTE_SPAN_W-1:0] route_offset = setup_index[ROUTE_SPAN_W-1:0];
  wire [RESERVE_SPAN_W-1:0] reserve_offset = setup_index[RESERVE_SPAN_W-1:0];
  wire [BUNDLE_STATUS_SPAN_W-1:0] bundle_offset = setup_index[BUNDLE_STATUS_SPAN_W-1:0];
  wire [SETTING_SPAN_W-1:0] setting_offset = setup_index[SETTING_SPAN_W-1:0];
  wire [PATH_CNT_SPAN_W-1:0] path_cnt_slot = setup_index[PATH_CNT_SPAN_W-1:0];
  wire [BUNDLE_CNT_SPAN_W-1:0] bundle_cnt_slot = setup_index[BUNDLE_CNT_SPAN_W-1:0];

  wire in_path_cnt = in_block(setup_number, PATH_CNT_INDEX, PATH_CNT_SPAN);
  wire in_bundle_cnt = in_block(setup_number, BUNDLE_CNT_INDEX, BUNDLE_CNT_SPAN);
  wire in_path_cfg = in_block(setup_number, PATH_CFG_INDEX, PATH_SPAN);
  wire in_path_status = in_block(setup_number, PATH_STATUS_INDEX, PATH_SPAN);
  wire in_route = in_block(setup_number, ROUTE_INDEX, ROUTE_SPAN);
  wire in_reserve = in_block(setup_number, RESERVE_INDEX, RESERVE_SPAN);
  wire in_bundle_status = in_block(setup_number, BUNDLE_STATUS_INDEX, BUNDLE_STATUS_SPAN);
  wire in_setting = in_block(setup_number, SETTING_INDEX, SETTING_SPAN);

  reg read_mapped;
  reg [DATA_W-1:0] read_value;
  always @(*) begin
    read_mapped = 1'b0;
    read_value  = {DATA_W{1'b0}};
    if (in_path_cnt) begin
      read_mapped = path_cnt_present[path_cnt_slot];
      read_value  = path_read_words[path_cnt_slot*DATA_W+:DATA_W];
    end else if (in_bundle_cnt) begin
      read_mapped = bundle_cnt_present[bundle_cnt_slot];
      read_value  = bundle_read_words[bundle_cnt_slot*DATA_W+:DATA_W];
    end else if (in_path_cfg) begin
      read_mapped = path_present[path_offset];
      read_value  = path_cfg_words[path_offset*DATA_W+:DATA_W];
    end else if (in_path_status) begin
      read_mapped = path_present[path_offset];
      read_value  = path_status_words[path_offset*DATA_W+:DATA_W];
    end else if (in_route) begin
      read_mapped = 1'b1;
      read_value[ROUTE_BUNDLE_LSB+:BUNDLE_W] = route_reg[route_offset*ROUTE_W+:BUNDLE_W];
      read_value[ROUTE_VALID_BIT] = route_reg[route_offset*ROUTE_W+BUNDLE_W];
    end else if (in_reserve) begin
      read_mapped = reserve_present[reserve_offset];
      read_value  = reserve_words[reserve_offset*DATA_W+:DATA_W];
    end else if (in_bundle_status) begin
      read_mapped = bundle_present[bundle_offset];
      read_value  = bundle_status_words[bundle_offset*DATA_W+:DATA_W];
    end else if (in_setting) begin
      read_mapped = setting_present[setting_offset];
      read_value  = setting_words[setting_offset*DATA_W+:DATA_W];
    end else begin
      case (setup_number)
        ID_INDEX: begin
          read_mapped = 1'b1;
          read_value  = ID_VALUE;
        end
        VERSION_INDEX: begin
          read_mapped = 1'b1;
          read_value  = {16'd0, VERSION_MAJOR, VERSION_MINOR};
        end
        SIZES_INDEX: begin
          read_mapped = 1'b1;
          read_value  = sizes_word;
        end
        STORE_SIZES_INDEX: begin
          read_mapped = 1'b1;
          read_value  = store_sizes_word;
        end
        LEADER_INDEX: begin
          read_mapped = 1'b1;
          read_value[BUNDLES-1:0] = leader_reg;
        end
        IRQ_RAW_INDEX: begin
          read_mapped = 1'b1;
          read_value[IRQ_W-1:0] = irq_raw_next;
        end
        IRQ_ENABLE_INDEX: begin
          read_mapped = 1'b1;
          read_value[IRQ_W-1:0] = irq_enable_reg;
        end
        IRQ_STATUS_INDEX: begin
          read_mapped = 1'b1;
          read_value[IRQ_W-1:0] = irq_raw_next & irq_enable_reg;
        end
        default: begin
          read_mapped = 1'b0;
        end
      endcase
    end
  end

  // Write checks of the setup phase
  wire [BUNDLE_W-1:0] new_bundle = s_apb_pwdata[PATH_BUNDLE_LSB+:BUNDLE_W];
  wire [POSITION_W-1:0] new_position = s_apb_pwdata[PATH_POSITION_LSB+:POSITION_W];
  wire new_enable = s_apb_pwdata[PATH_ENABLE_BIT];

  wire [DATA_W-1:0] current_cfg = path_cfg_words[path_offset*DATA_W+:DATA_W];
  reg path_cfg_refused;
  always @(*) begin
    path_cfg_refused = path_busy[path_offset] &&
        ((s_apb_pwdata ^ current_cfg) & PLACEMENT_MASK) != {DATA_W{1'b0}};
    for (index = 0; index < PATHS; index = index + 1) begin
      if (new_enable && index[PATH_SPAN_W-1:0] != path_offset && path_enable_reg[index] &&
          path_bundle_reg[index*BUNDLE_W+:BUNDLE_W] == new_bundle &&
          path_position_reg[index*POSITION_W+:POSITION_W] == new_position) begin
        path_cfg_refused = 1'b1;
      end
    end
  end

  // The sum of the other reservations comes from registers only, so the
  // setup phase adds one value and compares
  reg [RESERVE_SUM_W-1:0] reserve_sum;
  always @(*) begin
    reserve_sum = {RESERVE_SUM_W{1'b0}};
    for (index = 0; index < RESERVES; index = index + 1) begin
      reserve_sum = reserve_sum + reserve_words[index*DATA_W+:RESERVE_SUM_W];
    end
  end

  wire [RESERVE_SUM_W-1:0] new_reserve = {
    {(RESERVE_SUM_W - SLOTS_W) {1'b0}}, s_apb_pwdata[SLOTS_W-1:0]
  };
  wire [RESERVE_SUM_W-1:0] reserve_others = reserve_sum -
      reserve_words[reserve_offset*DATA_W+:RESERVE_SUM_W];
  wire [RESERVE_SUM_W-1:0] reserve_total = reserve_others + new_reserve;
  wire reserve_refused = new_reserve == {RESERVE_SUM_W{1'b0}} ||
      new_reserve > RESERVE_WINDOW_MAX || reserve_total > RESERVE_SUM_MAX;

  wire setting_refused = zero_refused(setting_offset, s_apb_pwdata);

  wire write_refused = (in_path_cfg && path_cfg_refused) || (in_reserve && reserve_refused) ||
      (in_setting && setting_refused);

  wire setup_error = !setup_aligned || !read_mapped || (s_apb_pwrite && write_refused);

  // Transfer response and write capture
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg  <= {DATA_W{1'b0}};
      commit_reg  <= 1'b0;
    end else begin
      pready_reg  <= setup;
      pslverr_reg <= setup && setup_error;
      prdata_reg  <= (setup && !s_apb_pwrite && !setup_error) ? read_value : {DATA_W{1'b0}};
      commit_reg  <= setup && s_apb_pwrite && !setup_error;
    end
  end

  always @(posedge clk) begin
    if (setup) begin
      commit_index_reg <= setup_index;
      commit_data_reg  <= s_apb_pwdata;
    end
  end

  // Configuration registers
  always @(posedge clk) begin
    if (!rst_n) begin
      path_enable_reg   <= {PATHS{1'b0}};
      path_bundle_reg   <= {PATHS * BUNDLE_W{1'b0}};
      path_position_reg <= {PATHS * POSITION_W{1'b0}};
      leader_reg        <= {BUNDLES{1'b0}};
      route_reg         <= {NODES * ROUTE_W{1'b0}};
      for (index = 0; index < RESERVES; index = index + 1) begin
        reserve_reg[index*SLOTS_W+:SLOTS_W] <= RESERVE_RESET;
      end
      setting_reg    <= SETTING_RESETS;
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else if (commit_reg) begin
      for (index = 0; index < PATHS; index = index + 1) begin
        if (commit_number == PATH_CFG_INDEX + index) begin
          path_enable_reg[index] <= commit_data_reg[PATH_ENABLE_BIT];
          path_bundle_reg[index*BUNDLE_W+:BUNDLE_W] <= commit_data_reg[PATH_BUNDLE_LSB+:BUNDLE_W];
          path_position_reg[index*POSITION_W+:POSITION_W] <=
              commit_data_reg[PATH_POSITION_LSB+:POSITION_W];
        end
      end
      if (commit_number == LEADER_INDEX) begin
        leader_reg <= commit_data_reg[BUNDLES-1:0];
      end
      for (index = 0; index < NODES; index = index + 1) begin
        if (commit_number == ROUTE_INDEX + index) begin
          route_reg[index*ROUTE_W+:ROUTE_W] <= {
            commit_data_reg[ROUTE_VALID_BIT], commit_data_reg[ROUTE_BUNDLE_LSB+:BUNDLE_W]
          };
        end
      end
      for (index = 0; index < RESERVES; index = index + 1) begin
        if (commit_number == RESERVE_INDEX + index) begin
          reserve_reg[index*SLOTS_W+:SLOTS_W] <= commit_data_reg[SLOTS_W-1:0];
        end
      end
      for (index = 0; index < SETTINGS; index = index + 1) begin
        if (commit_number == SETTING_INDEX + index) begin
          setting_reg[index*DATA_W+:DATA_W] <=
              commit_data_reg & SETTING_MASKS[index*DATA_W+:DATA_W];
        end
      end
      if (commit_number == IRQ_ENABLE_INDEX) begin
        irq_enable_reg <= commit_data_reg[IRQ_W-1:0];
      end
    end
  end

  // Interrupts
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_raw_reg <= {IRQ_W{1'b0}};
      irq_reg     <= 1'b0;
    end else begin
      irq_raw_reg <= irq_raw_next;
      irq_reg     <= |(irq_raw_reg & irq_enable_reg);
    end
  end

  // Outputs
  assign s_apb_pready = rst_n && pready_reg;
  assign s_apb_pslverr = rst_n && pslverr_reg;
  assign s_apb_prdata = prdata_reg;
  assign irq = rst_n && irq_reg;

  assign cfg_path_enable = path_enable_reg;
  assign cfg_path_bundle = path_bundle_reg;
  assign cfg_path_position = path_position_reg;
  assign cfg_leader = leader_reg;
  assign cfg_route = route_reg;
  assign cfg_reserve = reserve_reg;

  assign cfg_health_shift = setting_reg[HEALTH_CFG*DATA_W+HEALTH_SHIFT_LSB+:HEALTH_SHIFT_W];
  assign cfg_escalate_weight = setting_reg[HEALTH_CFG*DATA_W+ESC_WEIGHT_LSB+:HEALTH_WEIGHT_W];
  assign cfg_nak_weight = setting_reg[HEALTH_CFG*DATA_W+NAK_WEIGHT_LSB+:HEALTH_WEIGHT_W];
  assign cfg_timeout_weight = setting_reg[HEALTH_CFG*DATA_W+TIMEOUT_WEIGHT_LSB+:HEALTH_WEIGHT_W];
  assign cfg_degrade_threshold = setting_reg[DEGRADE*DATA_W+DEGRADE_ENTER_LSB+:THRESHOLD_W];
  assign cfg_recover_threshold = setting_reg[DEGRADE*DATA_W+DEGRADE_LEAVE_LSB+:THRESHOLD_W];
  assign cfg_down_threshold = setting_reg[HEALTH_DOWN*DATA_W+DOWN_THRESHOLD_LSB+:THRESHOLD_W];
  assign cfg_down_timeouts = setting_reg[HEALTH_DOWN*DATA_W+DOWN_TIMEOUTS_LSB+:DOWN_TIMEOUTS_W];
  assign cfg_health_hold = setting_reg[HEALTH_HOLD*DATA_W+:CYCLES_W];
  assign cfg_low_load = setting_reg[LOAD*DATA_W+LOAD_LOW_LSB+:LOAD_LOW_W];
  assign cfg_high_load = setting_reg[LOAD*DATA_W+LOAD_HIGH_LSB+:LOAD_HIGH_W];
  assign cfg_park_hold = setting_reg[PARK_HOLD*DATA_W+:PARK_HOLD_W];
  assign cfg_drain_limit = setting_reg[DRAIN_LIMIT*DATA_W+:CYCLES_W];
  assign cfg_backlog_limit = setting_reg[BACKLOG_LIMIT*DATA_W+:LOAD_W];
  assign cfg_weight_active = setting_reg[WEIGHTS*DATA_W+WEIGHT_ACTIVE_LSB+:WEIGHT_FIELD_W];
  assign cfg_weight_degraded = setting_reg[WEIGHTS*DATA_W+WEIGHT_DEGRADED_LSB+:WEIGHT_FIELD_W];
  assign cfg_timer_limit = setting_reg[REPLAY_TIMEOUT*DATA_W+:REPLAY_CYCLES_W];
  assign cfg_bundle_timeout = setting_reg[BUNDLE_TIMEOUT*DATA_W+:BUNDLE_CYCLES_W];
  assign cfg_power_timeout = setting_reg[POWER_TIMEOUT*DATA_W+:CYCLES_W];
  assign cfg_wake_timeout = setting_reg[WAKE_TIMEOUT*DATA_W+:CYCLES_W];
  assign cfg_holdoff = setting_reg[RESTART_HOLDOFF*DATA_W+:CYCLES_W];

endmodule

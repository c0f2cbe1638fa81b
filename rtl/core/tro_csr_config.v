`include "tro_defs.vh"
`include "tro_csr_map.vh"

// Configuration registers of the register block: path placement, leader ends,
// route table, reservations and the health and power settings. The first
// access cycle reads them and checks a write against the refusal rules, and
// an accepted write lands at the end of the second. Every setting drives its
// port straight from its register.
module tro_csr_config #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // Registered request and commit. Each group module reads only its own
    // selects and offsets.
    input wire                       access_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`TRO_APB_ADDR_W-3:0] access_index,
    input wire [`TRO_CSR_GROUPS-1:0] access_select,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`TRO_APB_DATA_W-1:0] access_data,
    input wire                       commit,

    // Read and write checks of the first access cycle
    output reg                        read_mapped,
    output reg  [`TRO_APB_DATA_W-1:0] read_value,
    output wire                       write_refused,

    // Path state for the placement rules
    input wire [PATHS*`TRO_PSTATE_W-1:0] path_state,
    input wire [            PATHS*3-1:0] path_pending,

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
    output wire [              9:0] cfg_silence_limit
);

  localparam DATA_W = `TRO_APB_DATA_W;
  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
  localparam POSITION_W = `TRO_POSITION_W;
  localparam PSTATE_W = `TRO_PSTATE_W;
  localparam SLOTS_W = `TRO_SLOT_ID_W;
  localparam NODES = `TRO_NODES;
  localparam VCS = `TRO_VCS;
  localparam RESERVES = BUNDLES * VCS;
  localparam ROUTE_W = BUNDLE_W + 1;
  localparam LOAD_W = SLOTS_W + 1;
  localparam PENDING_W = 3;
  localparam PATH_SPAN_W = `TRO_CSR_PATH_SPAN_W;
  localparam ROUTE_SPAN_W = `TRO_CSR_ROUTE_SPAN_W;
  localparam RESERVE_SPAN_W = `TRO_CSR_RESERVE_SPAN_W;
  localparam SETTING_SPAN_W = `TRO_CSR_SETTING_SPAN_W;
  localparam PATH_SPAN = 1 << PATH_SPAN_W;
  localparam SETTING_SPAN = 1 << SETTING_SPAN_W;

  // Register fields
  localparam PATH_ENABLE_BIT = 0;
  localparam PATH_BUNDLE_LSB = 4;
  localparam PATH_POSITION_LSB = 8;
  localparam ROUTE_BUNDLE_LSB = 0;
  localparam ROUTE_VALID_BIT = 8;
  localparam [DATA_W-1:0] PLACEMENT_MASK = (((1 << BUNDLE_W) - 1) << PATH_BUNDLE_LSB) |
      (((1 << POSITION_W) - 1) << PATH_POSITION_LSB);
  localparam [SLOTS_W-1:0] RESERVE_RESET = 16;
  localparam RESERVE_SUM_W = SLOTS_W + 3;
  localparam [RESERVE_SUM_W-1:0] RESERVE_WINDOW_MAX = `TRO_BSN_WINDOW;
  localparam [DATA_W-1:0] RESERVE_SUM_LIMIT = `TRO_STORE_SLOTS - PATHS - 1;
  localparam [RESERVE_SUM_W-1:0] RESERVE_SUM_MAX = RESERVE_SUM_LIMIT[RESERVE_SUM_W-1:0];

  // Health and power settings: one word each from the group base upward,
  // with their writable bits and reset values
  localparam SETTINGS = 15;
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
  localparam SILENCE_LIMIT = 14;

  localparam [SETTING_SPAN*DATA_W-1:0] SETTING_MASKS = {
    32'h00000000,  // unmapped
    32'h000003FF,  // SILENCE_LIMIT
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
    32'h00000200,  // SILENCE_LIMIT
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
  localparam SILENCE_CYCLES_W = 10;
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

  // Weights, timeouts, hold times and limits refuse a write with any of them
  // zero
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
            WAKE_TIMEOUT, RESTART_HOLDOFF, SILENCE_LIMIT:
        zero_refused = (data & SETTING_MASKS[setting*DATA_W+:DATA_W]) == 0;
        default: zero_refused = 1'b0;
      endcase
    end
  endfunction

  // Registers
  reg [PATHS-1:0] path_enable_reg;
  reg [PATHS*BUNDLE_W-1:0] path_bundle_reg;
  reg [PATHS*POSITION_W-1:0] path_position_reg;
  reg [BUNDLES-1:0] leader_reg;
  reg [NODES*ROUTE_W-1:0] route_reg;
  reg [RESERVES*SLOTS_W-1:0] reserve_reg;
  reg [SETTINGS*DATA_W-1:0] setting_reg;

  // Word offsets within the groups
  wire [PATH_SPAN_W-1:0] path_offset = access_index[PATH_SPAN_W-1:0];
  wire [ROUTE_SPAN_W-1:0] route_offset = access_index[ROUTE_SPAN_W-1:0];
  wire [RESERVE_SPAN_W-1:0] reserve_offset = access_index[RESERVE_SPAN_W-1:0];
  wire [SETTING_SPAN_W-1:0] setting_offset = access_index[SETTING_SPAN_W-1:0];
  wire [`TRO_CSR_GLOBAL_SPAN_W-1:0] global_offset = access_index[`TRO_CSR_GLOBAL_SPAN_W-1:0];

  wire select_path_cfg = access_select[`TRO_CSR_PATH_CFG];
  wire select_route = access_select[`TRO_CSR_ROUTE];
  wire select_reserve = access_select[`TRO_CSR_RESERVE];
  wire select_setting = access_select[`TRO_CSR_SETTING];
  wire select_leader = access_select[`TRO_CSR_GLOBAL] && global_offset == `TRO_CSR_LEADER_WORD;

  // Register words
  wire [PATH_SPAN*DATA_W-1:0] path_cfg_words;
  wire [PATH_SPAN-1:0] path_present;
  wire [PATH_SPAN-1:0] path_busy;
  wire [(1<<RESERVE_SPAN_W)*RESERVE_SUM_W-1:0] reserve_values;
  wire [SETTING_SPAN*DATA_W-1:0] setting_words;

  genvar path;
  genvar entry;
  generate
    for (path = 0; path < PATH_SPAN; path = path + 1) begin : g_path_words
      if (path < PATHS) begin : g_present
        assign path_present[path] = 1'b1;
        assign path_busy[path] = path_pending[path*PENDING_W+:PENDING_W] != 0 ||
            path_state[path*PSTATE_W+:PSTATE_W] != `TRO_PSTATE_DOWN;
        assign path_cfg_words[path*DATA_W+:DATA_W] = {
          {(DATA_W - PATH_POSITION_LSB - POSITION_W) {1'b0}},
          path_position_reg[path*POSITION_W+:POSITION_W],
          {(PATH_POSITION_LSB - PATH_BUNDLE_LSB - BUNDLE_W) {1'b0}},
          path_bundle_reg[path*BUNDLE_W+:BUNDLE_W],
          {(PATH_BUNDLE_LSB - PATH_ENABLE_BIT - 1) {1'b0}},
          path_enable_reg[path]
        };
      end else begin : g_hole
        assign path_present[path] = 1'b0;
        assign path_busy[path] = 1'b0;
        assign path_cfg_words[path*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      end
    end

    for (entry = 0; entry < (1 << RESERVE_SPAN_W); entry = entry + 1) begin : g_reserve_values
      if (entry < RESERVES) begin : g_present
        assign reserve_values[entry*RESERVE_SUM_W+:RESERVE_SUM_W] = {
          {(RESERVE_SUM_W - SLOTS_W) {1'b0}}, reserve_reg[entry*SLOTS_W+:SLOTS_W]
        };
      end else begin : g_hole
        assign reserve_values[entry*RESERVE_SUM_W+:RESERVE_SUM_W] = {RESERVE_SUM_W{1'b0}};
      end
    end

    for (entry = 0; entry < SETTING_SPAN; entry = entry + 1) begin : g_setting_words
      if (entry < SETTINGS) begin : g_present
        assign setting_words[entry*DATA_W+:DATA_W] = setting_reg[entry*DATA_W+:DATA_W];
      end else begin : g_hole
        assign setting_words[entry*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      end
    end
  endgenerate

  // Read of the first access cycle
  always @(*) begin
    read_mapped = 1'b0;
    read_value  = {DATA_W{1'b0}};
    if (select_path_cfg) begin
      read_mapped = path_present[path_offset];
      read_value  = path_cfg_words[path_offset*DATA_W+:DATA_W];
    end
    if (select_route) begin
      read_mapped = 1'b1;
      read_value[ROUTE_BUNDLE_LSB+:BUNDLE_W] = route_reg[route_offset*ROUTE_W+:BUNDLE_W];
      read_value[ROUTE_VALID_BIT] = route_reg[route_offset*ROUTE_W+BUNDLE_W];
    end
    if (select_reserve) begin
      read_mapped = reserve_offset < RESERVES;
      read_value[RESERVE_SUM_W-1:0] = reserve_values[reserve_offset*RESERVE_SUM_W+:RESERVE_SUM_W];
    end
    if (select_setting) begin
      read_mapped = setting_offset < SETTINGS;
      read_value  = setting_words[setting_offset*DATA_W+:DATA_W];
    end
    if (select_leader) begin
      read_mapped = 1'b1;
      read_value[BUNDLES-1:0] = leader_reg;
    end
  end

  // Placement: bundle and position change only while the path is down with
  // no block pending, and two enabled paths never share a place
  wire [BUNDLE_W-1:0] new_bundle = access_data[PATH_BUNDLE_LSB+:BUNDLE_W];
  wire [POSITION_W-1:0] new_position = access_data[PATH_POSITION_LSB+:POSITION_W];
  wire new_enable = access_data[PATH_ENABLE_BIT];
  wire [DATA_W-1:0] current_cfg = path_cfg_words[path_offset*DATA_W+:DATA_W];

  reg path_cfg_refused;
  always @(*) begin
    path_cfg_refused = path_busy[path_offset] &&
        ((access_data ^ current_cfg) & PLACEMENT_MASK) != {DATA_W{1'b0}};
    for (index = 0; index < PATHS; index = index + 1) begin
      if (new_enable && index[PATH_SPAN_W-1:0] != path_offset && path_enable_reg[index] &&
          path_bundle_reg[index*BUNDLE_W+:BUNDLE_W] == new_bundle &&
          path_position_reg[index*POSITION_W+:POSITION_W] == new_position) begin
        path_cfg_refused = 1'b1;
      end
    end
  end

  // Reservations: the sum of the others comes from registers only, so the
  // check adds one value and compares
  reg [RESERVE_SUM_W-1:0] reserve_sum;
  always @(*) begin
    reserve_sum = {RESERVE_SUM_W{1'b0}};
    for (index = 0; index < RESERVES; index = index + 1) begin
      reserve_sum = reserve_sum + reserve_values[index*RESERVE_SUM_W+:RESERVE_SUM_W];
    end
  end

  wire [RESERVE_SUM_W-1:0] new_reserve = {
    {(RESERVE_SUM_W - SLOTS_W) {1'b0}}, access_data[SLOTS_W-1:0]
  };
  wire [RESERVE_SUM_W-1:0] reserve_others = reserve_sum -
      reserve_values[reserve_offset*RESERVE_SUM_W+:RESERVE_SUM_W];
  wire [RESERVE_SUM_W-1:0] reserve_total = reserve_others + new_reserve;
  wire reserve_refused = new_reserve == {RESERVE_SUM_W{1'b0}} ||
      new_reserve > RESERVE_WINDOW_MAX || reserve_total > RESERVE_SUM_MAX;

  wire setting_refused = zero_refused(setting_offset, access_data);

  assign write_refused = access_write && ((select_path_cfg && path_cfg_refused) ||
      (select_reserve && reserve_refused) || (select_setting && setting_refused));

  // Writes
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
      setting_reg <= SETTING_RESETS;
    end else if (commit) begin
      for (index = 0; index < PATHS; index = index + 1) begin
        if (select_path_cfg && path_offset == index[PATH_SPAN_W-1:0]) begin
          path_enable_reg[index] <= access_data[PATH_ENABLE_BIT];
          path_bundle_reg[index*BUNDLE_W+:BUNDLE_W] <= access_data[PATH_BUNDLE_LSB+:BUNDLE_W];
          path_position_reg[index*POSITION_W+:POSITION_W] <=
              access_data[PATH_POSITION_LSB+:POSITION_W];
        end
      end
      if (select_leader) begin
        leader_reg <= access_data[BUNDLES-1:0];
      end
      for (index = 0; index < NODES; index = index + 1) begin
        if (select_route && route_offset == index[ROUTE_SPAN_W-1:0]) begin
          route_reg[index*ROUTE_W+:ROUTE_W] <= {
            access_data[ROUTE_VALID_BIT], access_data[ROUTE_BUNDLE_LSB+:BUNDLE_W]
          };
        end
      end
      for (index = 0; index < RESERVES; index = index + 1) begin
        if (select_reserve && reserve_offset == index[RESERVE_SPAN_W-1:0]) begin
          reserve_reg[index*SLOTS_W+:SLOTS_W] <= access_data[SLOTS_W-1:0];
        end
      end
      for (index = 0; index < SETTINGS; index = index + 1) begin
        if (select_setting && setting_offset == index[SETTING_SPAN_W-1:0]) begin
          setting_reg[index*DATA_W+:DATA_W] <= access_data & SETTING_MASKS[index*DATA_W+:DATA_W];
        end
      end
    end
  end

  // Outputs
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
  assign cfg_silence_limit = setting_reg[SILENCE_LIMIT*DATA_W+:SILENCE_CYCLES_W];

endmodule

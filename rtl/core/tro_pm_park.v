`include "tro_defs.vh"

// Load and park control of every bundle. We count each bundle's new flits in
// fixed windows of 1,024 cycles and keep a run of low windows. The leader end
// picks the usable path with the highest figure to drain, the follower agrees
// once per park intent it sees, and either end wakes the parked path with the
// lowest figure on high load or backlog. Health orderings are registered, so
// every choice uses figures one cycle old.
module tro_pm_park #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [                 PATHS-1:0] cfg_path_enable,
    input wire [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input wire [ PATHS*`TRO_POSITION_W-1:0] cfg_path_position,
    input wire [         BUNDLES*PATHS-1:0] bundle_member,
    input wire [               BUNDLES-1:0] cfg_leader,
    input wire [                       7:0] cfg_low_load,
    input wire [                       7:0] cfg_high_load,
    input wire [                       7:0] cfg_park_hold,
    input wire [          `TRO_SLOT_ID_W:0] cfg_backlog_limit,

    // Load
    input wire                                  grant_valid,
    input wire [          `TRO_BUNDLE_ID_W-1:0] grant_bundle,
    input wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] backlog,

    // Path view
    input wire [              PATHS-1:0] usable,
    input wire [              PATHS-1:0] draining,
    input wire [              PATHS-1:0] standby,
    input wire [              PATHS-1:0] waking,
    input wire [              PATHS-1:0] view_park,
    input wire [PATHS*`TRO_HEALTH_W-1:0] health,

    // Decisions
    output wire [                     PATHS-1:0] drain_start,
    output wire [                     PATHS-1:0] wake_one,
    output wire [                   BUNDLES-1:0] wake_demand,
    output wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] load
);

  localparam H_W = `TRO_HEALTH_W;
  localparam WINDOW_W = 10;
  localparam COUNT_W = WINDOW_W + 1;
  localparam LOAD_W = `TRO_SLOT_ID_W + 1;
  localparam USE_W = 3;

  integer p;
  integer q;

  // Window timer shared by every bundle
  reg [WINDOW_W-1:0] window_reg;
  wire window_end = &window_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg <= {WINDOW_W{1'b0}};
    end else begin
      window_reg <= window_reg + 1'b1;
    end
  end

  // Health order between paths of one bundle: worse[p*PATHS+q] when p has
  // the higher figure, or the same figure and the lower position
  reg [PATHS*PATHS-1:0] worse_next;
  reg [PATHS*PATHS-1:0] better_next;
  reg [PATHS*PATHS-1:0] worse_reg;
  reg [PATHS*PATHS-1:0] better_reg;
  always @* begin
    for (p = 0; p < PATHS; p = p + 1) begin
      for (q = 0; q < PATHS; q = q + 1) begin
        worse_next[p*PATHS+q] = health[p*H_W+:H_W] > health[q*H_W+:H_W]
                    || (health[p*H_W+:H_W] == health[q*H_W+:H_W]
                        && cfg_path_position[p*`TRO_POSITION_W+:`TRO_POSITION_W]
                           < cfg_path_position[q*`TRO_POSITION_W+:`TRO_POSITION_W]);
        better_next[p*PATHS+q] = health[p*H_W+:H_W] < health[q*H_W+:H_W]
                    || (health[p*H_W+:H_W] == health[q*H_W+:H_W]
                        && cfg_path_position[p*`TRO_POSITION_W+:`TRO_POSITION_W]
                           < cfg_path_position[q*`TRO_POSITION_W+:`TRO_POSITION_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      worse_reg  <= {(PATHS * PATHS) {1'b0}};
      better_reg <= {(PATHS * PATHS) {1'b0}};
    end else begin
      worse_reg  <= worse_next;
      better_reg <= better_next;
    end
  end

  // Follower arming: one decision per park intent seen
  reg [PATHS-1:0] armed_reg;

  wire [BUNDLES-1:0] pick_ok;
  wire [BUNDLES-1:0] agree_ok;
  wire [BUNDLES-1:0] wake_ok;
  wire [BUNDLES*PATHS-1:0] member_of;

  genvar gb;
  generate
    for (gb = 0; gb < BUNDLES; gb = gb + 1) begin : bundle_load
      reg [PATHS-1:0] member;
      always @* begin
        for (p = 0; p < PATHS; p = p + 1) begin
          member[p] = cfg_path_enable[p] && bundle_member[gb*PATHS+p];
        end
      end

      wire [PATHS-1:0] usable_members = member & usable;

      reg  [USE_W-1:0] usable_count;
      always @* begin
        usable_count = {USE_W{1'b0}};
        for (p = 0; p < PATHS; p = p + 1) begin
          usable_count = usable_count + {{(USE_W - 1) {1'b0}}, usable_members[p]};
        end
      end

      reg [COUNT_W-1:0] count_reg;
      reg [LOAD_W-1:0] load_reg;
      reg [USE_W-1:0] usable_count_reg;
      reg [7:0] low_run_reg;
      reg high_reg;
      reg backlog_reg;
      reg pick_reg;

      // Load limits per usable path
      wire [COUNT_W-1:0] low_limit =
                ({COUNT_W{usable_count_reg[0]}} & {3'b000, cfg_low_load})
                + ({COUNT_W{usable_count_reg[1]}} & {2'b00, cfg_low_load, 1'b0})
                + ({COUNT_W{usable_count_reg[2]}} & {1'b0, cfg_low_load, 2'b00});
      wire [COUNT_W-1:0] high_limit =
                ({COUNT_W{usable_count_reg[0]}} & {3'b000, cfg_high_load})
                + ({COUNT_W{usable_count_reg[1]}} & {2'b00, cfg_high_load, 1'b0})
                + ({COUNT_W{usable_count_reg[2]}} & {1'b0, cfg_high_load, 2'b00});

      wire counted = grant_valid && grant_bundle == gb;
      wire [COUNT_W-1:0] count_now = count_reg + {{(COUNT_W - 1) {1'b0}}, counted};
      wire low = count_now < low_limit;
      wire high = count_now > high_limit;

      wire any_draining = |(member & draining);
      wire any_waking = |(member & waking);
      wire any_standby = |(member & standby);
      wire demand = high_reg || backlog_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
          load_reg <= {LOAD_W{1'b0}};
          usable_count_reg <= {USE_W{1'b0}};
          low_run_reg <= 8'd0;
          high_reg <= 1'b0;
          backlog_reg <= 1'b0;
          pick_reg <= 1'b0;
        end else begin
          usable_count_reg <= usable_count;
          backlog_reg <= backlog[gb*LOAD_W+:LOAD_W] > cfg_backlog_limit;
          pick_reg <= pick_ok[gb];
          if (window_end) begin
            count_reg <= {COUNT_W{1'b0}};
            load_reg  <= count_now[COUNT_W-1] ? {LOAD_W{1'b1}} : count_now[LOAD_W-1:0];
            high_reg  <= high;
            if (!low) begin
              low_run_reg <= 8'd0;
            end else if (~&low_run_reg) begin
              low_run_reg <= low_run_reg + 1'b1;
            end
          end else begin
            count_reg <= count_now;
            if (pick_reg) begin
              low_run_reg <= 8'd0;
            end

            // One wake answers one high window, so the next
            // window measures the load again before another
            if (wake_ok[gb]) begin
              high_reg <= 1'b0;
            end
          end
        end
      end

      // Two or more usable paths, from pairs rather than the count, which
      // keeps the adder off the path to the drain choice
      reg two_usable;
      always @* begin
        two_usable = 1'b0;
        for (p = 0; p < PATHS; p = p + 1) begin
          for (q = p + 1; q < PATHS; q = q + 1) begin
            if (usable_members[p] && usable_members[q]) begin
              two_usable = 1'b1;
            end
          end
        end
      end

      // The leader needs two usable paths, so one always stays up
      assign pick_ok[gb] = cfg_leader[gb] && low_run_reg >= cfg_park_hold && !pick_reg
                && usable_count_reg >= 3'd2 && two_usable && !any_draining
                && !any_waking && !demand;
      assign agree_ok[gb] = !cfg_leader[gb] && !high_reg && two_usable && !any_draining;
      assign wake_ok[gb] = demand && !any_waking && any_standby;
      assign wake_demand[gb] = demand;
      assign member_of[gb*PATHS+:PATHS] = member;
      assign load[gb*LOAD_W+:LOAD_W] = load_reg;
    end
  endgenerate

  // Choices per path. The follower agrees on the lowest path of a bundle
  // that may agree, found by priority rather than through the paths in turn.
  reg [PATHS-1:0] pick;
  reg [PATHS-1:0] agree_ready;
  reg [PATHS-1:0] agree;
  reg [PATHS-1:0] wake;
  reg [`TRO_BUNDLE_ID_W-1:0] bundle_p;
  always @* begin
    for (p = 0; p < PATHS; p = p + 1) begin
      bundle_p = cfg_path_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      pick[p] = cfg_path_enable[p] && usable[p] && pick_ok[bundle_p];
      wake[p] = cfg_path_enable[p] && standby[p] && wake_ok[bundle_p];
      agree_ready[p] = cfg_path_enable[p] && usable[p] && view_park[p] && armed_reg[p]
                && agree_ok[bundle_p];
      for (q = 0; q < PATHS; q = q + 1) begin
        if (q != p && member_of[bundle_p*PATHS+q]) begin
          if (usable[q] && !worse_reg[p*PATHS+q]) begin
            pick[p] = 1'b0;
          end
          if (standby[q] && !better_reg[p*PATHS+q]) begin
            wake[p] = 1'b0;
          end
        end
      end
    end
    for (p = 0; p < PATHS; p = p + 1) begin
      bundle_p = cfg_path_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      agree[p] = agree_ready[p];
      for (q = 0; q < p; q = q + 1) begin
        if (member_of[bundle_p*PATHS+q] && agree_ready[q]) begin
          agree[p] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= {PATHS{1'b0}};
    end else begin
      for (p = 0; p < PATHS; p = p + 1) begin
        if (!view_park[p]) begin
          armed_reg[p] <= 1'b1;
        end else if (usable[p]) begin
          armed_reg[p] <= 1'b0;
        end
      end
    end
  end

  assign drain_start = pick | agree;
  assign wake_one = wake;

endmodule

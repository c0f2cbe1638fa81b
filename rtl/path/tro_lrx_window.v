`include "tro_defs.vh"

// Receive PSN window of one path. Marks and PSN_LOW values collect in an
// accumulator, and a round of four cycles folds everything collected into the
// base and the map, which is kept relative to the base. The round takes the
// PSN_LOW jump first, then places the marks, finds the first PSN not received
// and moves the base past it, so every step stays a short shift or search.
module tro_lrx_window (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire rx_enable,
    input wire rx_epoch,
    input wire pending,

    // Updates from taken flits and from the store outcomes
    input wire                  low_valid,
    input wire [`TRO_PSN_W-1:0] low_psn,
    input wire                  next_valid,
    input wire [`TRO_PSN_W-1:0] next_psn,
    input wire                  mark_hard_valid,
    input wire [`TRO_PSN_W-1:0] mark_hard_psn,
    input wire                  mark_soft_valid,
    input wire [`TRO_PSN_W-1:0] mark_soft_psn,

    // PSNs of taken data flits still waiting for their store outcome
    input wire [(1<<`TRO_PSN_W)-1:0] held_marks,

    // Window to the transmitters
    output wire [`TRO_WIN_W-1:0] window,
    output wire                  nak_rise
);

  localparam PSN_SPACE = 1 << `TRO_PSN_W;
  localparam WINDOW = `TRO_PSN_WINDOW;
  localparam GROUP_W = 8;
  localparam GROUPS = WINDOW / GROUP_W;
  localparam RUN_W = 7;
  localparam CHANGED_CYCLES = 16;
  localparam CHANGED_W = 5;
  localparam SELECT_W = 16;
  localparam MARK_GROUPS = PSN_SPACE / SELECT_W;
  localparam MAP_GROUPS = WINDOW / SELECT_W;
  localparam [`TRO_PSN_W-1:0] HALF_SPACE = PSN_SPACE / 2;
  localparam [`TRO_PSN_W-1:0] NEXT_REACH = WINDOW;

  localparam [1:0] ROUND_IDLE = 2'd0;
  localparam [1:0] ROUND_PLACE = 2'd1;
  localparam [1:0] ROUND_SEARCH = 2'd2;
  localparam [1:0] ROUND_MOVE = 2'd3;

  // Window state, held empty while the path does not receive
  wire hold_empty = clear || !rx_enable;
  reg [`TRO_PSN_W-1:0] base_reg;
  reg [WINDOW-1:0] map_reg;
  reg [1:0] round_reg;
  reg [1:0] round_next;

  // Round decodes, formed a cycle ahead of round_reg. Each selects wide
  // words, so a decode is copied once per 16 bits it selects to keep every
  // copy near 32 loads. The last idle copy serves the narrow registers and
  // the last move copy the base.
  (* keep *) reg [MARK_GROUPS:0] idle_reg;
  (* keep *) reg [MARK_GROUPS-1:0] busy_reg;
  (* keep *) reg [MAP_GROUPS-1:0] place_reg;
  reg search_reg;
  (* keep *) reg [MAP_GROUPS:0] move_reg;

  // Accumulator
  reg [PSN_SPACE-1:0] acc_marks_reg;
  reg acc_low_valid_reg;
  reg [`TRO_PSN_W-1:0] acc_low_reg;

  wire [`TRO_PSN_W-1:0] acc_low_step = low_psn - acc_low_reg;
  wire low_newer_acc = (acc_low_step != 0) && (acc_low_step < HALF_SPACE);
  wire acc_pending = acc_low_valid_reg || (|acc_marks_reg);
  wire [MARK_GROUPS:0] round_starts = idle_reg & {(MARK_GROUPS + 1) {acc_pending}};
  wire round_start = round_starts[MARK_GROUPS];

  reg [PSN_SPACE-1:0] mark_bits;
  reg [PSN_SPACE-1:0] start_bits;
  integer m;
  always @* begin
    for (m = 0; m < PSN_SPACE; m = m + 1) begin
      mark_bits[m] = (mark_hard_valid && (mark_hard_psn == m[`TRO_PSN_W-1:0])) ||
          (mark_soft_valid && (mark_soft_psn == m[`TRO_PSN_W-1:0]));
      start_bits[m] = round_starts[m/SELECT_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || hold_empty) begin
      acc_marks_reg <= {PSN_SPACE{1'b0}};
      acc_low_valid_reg <= 1'b0;
    end else begin
      acc_marks_reg <= (acc_marks_reg & ~start_bits) | mark_bits;
      if (low_valid && (round_start || !acc_low_valid_reg || low_newer_acc)) begin
        acc_low_valid_reg <= 1'b1;
      end else if (round_start) begin
        acc_low_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (low_valid && (round_start || !acc_low_valid_reg || low_newer_acc)) begin
      acc_low_reg <= low_psn;
    end
  end

  // Round step 1: PSN_LOW jump
  wire [`TRO_PSN_W-1:0] low_step = acc_low_reg - base_reg;
  wire low_jumps = acc_low_valid_reg && (low_step != 0) && (low_step < HALF_SPACE);

  reg [`TRO_PSN_W-1:0] start_reg;
  reg [`TRO_PSN_W-1:0] jump_reg;
  reg [PSN_SPACE-1:0] marks_reg;

  always @(posedge clk) begin
    if (round_start) begin
      start_reg <= low_jumps ? acc_low_reg : base_reg;
      jump_reg  <= low_jumps ? low_step : {`TRO_PSN_W{1'b0}};
    end
  end

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < PSN_SPACE; k = k + 1) begin
      if (start_bits[k]) begin
        marks_reg[k] <= acc_marks_reg[k];
      end
    end
  end

  // Round step 2: map moved to the new start, marks placed from it. The
  // stages are split for Verilator, which otherwise takes the chain for a loop.
  wire [PSN_SPACE-1:0] marks_turn[0:`TRO_PSN_W-1]  /* verilator split_var */;

  assign marks_turn[0] = start_reg[0] ? {marks_reg[0], marks_reg[PSN_SPACE-1:1]} : marks_reg;

  genvar s;
  generate
    for (s = 1; s < `TRO_PSN_W - 1; s = s + 1) begin : g_turn
      assign marks_turn[s] = start_reg[s] ?
          {marks_turn[s-1][(1<<s)-1:0], marks_turn[s-1][PSN_SPACE-1:(1<<s)]} : marks_turn[s-1];
    end
  endgenerate

  wire [WINDOW-1:0] marks_placed = start_reg[`TRO_PSN_W-1] ?
      marks_turn[`TRO_PSN_W-2][PSN_SPACE-1:WINDOW] : marks_turn[`TRO_PSN_W-2][WINDOW-1:0];
  wire [WINDOW-1:0] map_moved = map_reg >> jump_reg;
  reg [WINDOW-1:0] placed_reg;

  wire [WINDOW-1:0] placed_next = map_moved | marks_placed;

  integer p;
  always @(posedge clk) begin
    for (p = 0; p < WINDOW; p = p + 1) begin
      if (place_reg[p/SELECT_W]) begin
        placed_reg[p] <= placed_next[p];
      end
    end
  end

  // Round step 3: run of received PSNs from the start, 0 to 64
  reg [GROUPS-1:0] group_full;
  reg [3*GROUPS-1:0] group_run;
  reg [RUN_W-1:0] run;
  integer g;
  integer b;
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_full[g] = &placed_reg[GROUP_W*g+:GROUP_W];
      group_run[3*g+:3] = 3'd0;
      for (b = GROUP_W - 1; b >= 0; b = b - 1) begin
        if (!placed_reg[GROUP_W*g+b]) begin
          group_run[3*g+:3] = b[2:0];
        end
      end
    end
    run = WINDOW;
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (!group_full[g]) begin
        run = {1'b0, g[2:0], group_run[3*g+:3]};
      end
    end
  end

  reg [RUN_W-1:0] run_reg;

  always @(posedge clk) begin
    if (search_reg) begin
      run_reg <= run;
    end
  end

  // Round step 4: base moved past the run
  wire [WINDOW-1:0] map_next = placed_reg >> run_reg;

  integer w;
  always @(posedge clk) begin
    if (!rst_n || hold_empty) begin
      base_reg <= {`TRO_PSN_W{1'b0}};
      map_reg  <= {WINDOW{1'b0}};
    end else begin
      if (move_reg[MAP_GROUPS]) begin
        base_reg <= start_reg + run_reg;
      end
      for (w = 0; w < WINDOW; w = w + 1) begin
        if (move_reg[w/SELECT_W]) begin
          map_reg[w] <= map_next[w];
        end
      end
    end
  end

  // Round state
  always @* begin
    case (round_reg)
      ROUND_IDLE:   round_next = acc_pending ? ROUND_PLACE : ROUND_IDLE;
      ROUND_PLACE:  round_next = ROUND_SEARCH;
      ROUND_SEARCH: round_next = ROUND_MOVE;
      default:      round_next = ROUND_IDLE;
    endcase
    if (hold_empty) begin
      round_next = ROUND_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      round_reg  <= ROUND_IDLE;
      idle_reg   <= {(MARK_GROUPS + 1) {1'b1}};
      busy_reg   <= {MARK_GROUPS{1'b0}};
      place_reg  <= {MAP_GROUPS{1'b0}};
      search_reg <= 1'b0;
      move_reg   <= {(MAP_GROUPS + 1) {1'b0}};
    end else begin
      round_reg  <= round_next;
      idle_reg   <= {(MARK_GROUPS + 1) {round_next == ROUND_IDLE}};
      busy_reg   <= {MARK_GROUPS{round_next != ROUND_IDLE}};
      place_reg  <= {MAP_GROUPS{round_next == ROUND_PLACE}};
      search_reg <= (round_next == ROUND_SEARCH);
      move_reg   <= {(MAP_GROUPS + 1) {round_next == ROUND_MOVE}};
    end
  end

  // Next PSN of the newest control flit
  reg next_valid_reg;
  reg [`TRO_PSN_W-1:0] next_psn_reg;

  wire [`TRO_PSN_W-1:0] next_step = next_psn_reg - base_reg;
  wire next_ahead = next_valid_reg && (next_step != 0) && (next_step <= NEXT_REACH);

  always @(posedge clk) begin
    if (!rst_n || hold_empty) begin
      next_valid_reg <= 1'b0;
    end else if (next_valid) begin
      next_valid_reg <= 1'b1;
    end else if (!next_ahead) begin
      next_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (next_valid) begin
      next_psn_reg <= next_psn;
    end
  end

  // A received PSN takes several cycles to reach the map: the store outcome,
  // the accumulator and a fold round. The NAK is held while the base's own
  // mark is on that way, or a control flit's next PSN, or the end of a soft
  // block's pending state, would have the PSN NAKed just before it lands.
  // A mark in its own cycle is covered by held_marks for a hard flit and by
  // pending for a soft one, which keeps the store outcome off this path.
  reg [PSN_SPACE-1:0] busy_bits;
  integer u;
  always @* begin
    for (u = 0; u < PSN_SPACE; u = u + 1) begin
      busy_bits[u] = busy_reg[u/SELECT_W];
    end
  end

  wire [PSN_SPACE-1:0] marks_on_way = held_marks | acc_marks_reg | (marks_reg & busy_bits);
  wire base_on_way = marks_on_way[base_reg];

  // Window output
  reg [`TRO_PSN_W-1:0] win_base_reg;
  reg [WINDOW-1:0] win_map_reg;
  reg win_nak_reg;
  reg win_valid_reg;
  reg win_epoch_reg;
  reg win_changed_reg;
  reg nak_rise_reg;
  reg [CHANGED_W-1:0] changed_count_reg;

  wire nak_next = !hold_empty && !pending && !base_on_way && ((|map_reg[WINDOW-1:1]) || next_ahead);
  wire window_moved = (base_reg != win_base_reg) || (map_reg != win_map_reg) ||
      (nak_next != win_nak_reg);

  wire [CHANGED_W-1:0] changed_count_next = window_moved ? CHANGED_CYCLES[CHANGED_W-1:0] :
      (changed_count_reg != 0) ? changed_count_reg - 1'b1 : {CHANGED_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      win_base_reg <= {`TRO_PSN_W{1'b0}};
      win_map_reg <= {WINDOW{1'b0}};
      win_nak_reg <= 1'b0;
      win_valid_reg <= 1'b0;
      win_epoch_reg <= 1'b0;
      win_changed_reg <= 1'b0;
      nak_rise_reg <= 1'b0;
      changed_count_reg <= {CHANGED_W{1'b0}};
    end else begin
      win_base_reg <= base_reg;
      win_map_reg <= map_reg;
      win_nak_reg <= nak_next;
      win_valid_reg <= !hold_empty;
      win_epoch_reg <= rx_epoch;
      win_changed_reg <= (changed_count_next != 0);
      nak_rise_reg <= nak_next && !win_nak_reg;
      changed_count_reg <= changed_count_next;
    end
  end

  assign window[`TRO_WIN_EPOCH] = win_epoch_reg;
  assign window[`TRO_WIN_BASE] = win_base_reg;
  assign window[`TRO_WIN_NAK] = win_nak_reg;
  assign window[`TRO_WIN_MAP] = win_map_reg;
  assign window[`TRO_WIN_CHANGED] = win_changed_reg;
  // The record is withdrawn in the first cycle of DOWN or STANDBY, one
  // cycle before the registers above clear, so no flit built in that cycle
  // carries it
  assign window[`TRO_WIN_VALID] = win_valid_reg && !hold_empty;
  assign nak_rise = nak_rise_reg;

endmodule

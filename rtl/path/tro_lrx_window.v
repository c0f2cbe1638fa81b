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

  // Accumulator
  reg [PSN_SPACE-1:0] acc_marks_reg;
  reg acc_low_valid_reg;
  reg [`TRO_PSN_W-1:0] acc_low_reg;

  wire [`TRO_PSN_W-1:0] acc_low_step = low_psn - acc_low_reg;
  wire low_newer_acc = (acc_low_step != 0) && (acc_low_step < HALF_SPACE);
  wire round_start = (round_reg == ROUND_IDLE) && (acc_low_valid_reg || (|acc_marks_reg));

  reg [PSN_SPACE-1:0] mark_bits;
  integer m;
  always @* begin
    for (m = 0; m < PSN_SPACE; m = m + 1) begin
      mark_bits[m] = (mark_hard_valid && (mark_hard_psn == m[`TRO_PSN_W-1:0])) ||
          (mark_soft_valid && (mark_soft_psn == m[`TRO_PSN_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || hold_empty) begin
      acc_marks_reg <= {PSN_SPACE{1'b0}};
      acc_low_valid_reg <= 1'b0;
    end else begin
      acc_marks_reg <= (round_start ? {PSN_SPACE{1'b0}} : acc_marks_reg) | mark_bits;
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
      marks_reg <= acc_marks_reg;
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

  always @(posedge clk) begin
    if (round_reg == ROUND_PLACE) begin
      placed_reg <= map_moved | marks_placed;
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
    if (round_reg == ROUND_SEARCH) begin
      run_reg <= run;
    end
  end

  // Round step 4: base moved past the run
  always @(posedge clk) begin
    if (!rst_n || hold_empty) begin
      round_reg <= ROUND_IDLE;
      base_reg  <= {`TRO_PSN_W{1'b0}};
      map_reg   <= {WINDOW{1'b0}};
    end else begin
      case (round_reg)
        ROUND_IDLE:   round_reg <= round_start ? ROUND_PLACE : ROUND_IDLE;
        ROUND_PLACE:  round_reg <= ROUND_SEARCH;
        ROUND_SEARCH: round_reg <= ROUND_MOVE;
        default: begin
          round_reg <= ROUND_IDLE;
          base_reg  <= start_reg + run_reg;
          map_reg   <= placed_reg >> run_reg;
        end
      endcase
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
  wire round_busy = (round_reg != ROUND_IDLE);
  wire [PSN_SPACE-1:0] marks_on_way = held_marks | acc_marks_reg |
      (marks_reg & {PSN_SPACE{round_busy}});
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

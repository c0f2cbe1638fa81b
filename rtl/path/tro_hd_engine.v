`include "tro_defs.vh"

// Column pass, second row pass, second column pass and residual check over a
// whole block. We keep only the row and column checks of the block and update
// them in place: fixing bit (r,c) clears the check of the line that named it
// and adds the check weight of c to row r (or of r to column c). Each pass is
// a decide step and an apply step, so a block takes eight cycles.
module tro_hd_engine #(
    parameter SLOT_W = 2,
    parameter META_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire restart,

    // Block checks after the first row pass
    input wire                               start,
    input wire                               start_next,
    input wire [`TRO_CODE_N*`TRO_SYND_W-1:0] row_checks,
    input wire [`TRO_CODE_N*`TRO_SYND_W-1:0] column_checks,
    input wire [  $clog2(`TRO_CODE_N+1)-1:0] row_corrections,
    input wire [                 SLOT_W-1:0] pass_slot,
    input wire [                 META_W-1:0] meta,

    // Fixes of the later passes, one entry {valid, position} per line
    output wire                                           fixes_valid,
    output wire                                           fixes_valid_next,
    output wire [                             SLOT_W-1:0] fixes_slot,
    output wire [                             SLOT_W-1:0] fixes_slot_next,
    output wire [`TRO_CODE_N*($clog2(`TRO_CODE_N)+1)-1:0] column_fixes_first,
    output wire [`TRO_CODE_N*($clog2(`TRO_CODE_N)+1)-1:0] row_fixes_second,
    output wire [`TRO_CODE_N*($clog2(`TRO_CODE_N)+1)-1:0] column_fixes_second,

    // Result, held until the next block's result
    output wire              result_ok,
    output wire [       7:0] result_corrected,
    output wire [META_W-1:0] result_meta
);

  localparam N = `TRO_CODE_N;
  localparam K = `TRO_CODE_K;
  localparam CHECK_W = `TRO_SYND_W;
  localparam POS_W = $clog2(N);
  localparam FIX_W = POS_W + 1;
  localparam COUNT_W = $clog2(N + 1);
  localparam TOTAL_W = COUNT_W + 2;
  localparam GROUP = 8;
  localparam GROUPS = N / GROUP;
  localparam GROUP_COUNT_W = $clog2(GROUP + 1);
  localparam [TOTAL_W-1:0] CORRECTED_MAX = 255;
  localparam SELECT_LINES = 2;
  localparam SELECT_GROUPS = N / SELECT_LINES;

  // Step of the block in the engine, one-hot. The block's checks are loaded
  // in the start cycle itself, because the row stage starts on the next
  // block right after.
  localparam STEP_COLUMN_DECIDE_FIRST = 0;
  localparam STEP_COLUMN_APPLY_FIRST = 1;
  localparam STEP_ROW_DECIDE = 2;
  localparam STEP_ROW_APPLY = 3;
  localparam STEP_COLUMN_DECIDE_SECOND = 4;
  localparam STEP_COLUMN_APPLY_SECOND = 5;
  localparam STEP_RESIDUAL = 6;
  localparam STEPS = 7;

  localparam [N-1:0] SHORTENED_COLUMNS = ({N{1'b1}} << `TRO_LAST_ROW_FRAME_COLS) & ~({N{1'b1}} << K);
  localparam [N-1:0] SHORTENED_ROW = {{(N - 1) {1'b0}}, 1'b1} << `TRO_LAST_INFO_ROW;

  wire clear = !rst_n || restart;

  reg [STEPS-1:0] step_reg;

  wire [STEPS-1:0] step_next = {step_reg[STEPS-2:0], start};

  always @(posedge clk) begin
    if (clear) begin
      step_reg <= {STEPS{1'b0}};
    end else begin
      step_reg <= step_next;
    end
  end

  // Selects of the check registers, one copy per pair of lines. Each select
  // reaches every check and fix bit, so a single flop would drive hundreds of
  // loads; the copies are kept apart in synthesis.
  (* keep *)reg [SELECT_GROUPS-1:0] start_copy_reg;
  (* keep *)reg [SELECT_GROUPS-1:0] column_decide_reg;
  (* keep *)reg [SELECT_GROUPS-1:0] row_decide_reg;
  (* keep *)reg [SELECT_GROUPS-1:0] column_apply_reg;
  (* keep *)reg [SELECT_GROUPS-1:0] row_apply_reg;

  always @(posedge clk) begin
    if (clear) begin
      start_copy_reg    <= {SELECT_GROUPS{1'b0}};
      column_decide_reg <= {SELECT_GROUPS{1'b0}};
      row_decide_reg    <= {SELECT_GROUPS{1'b0}};
      column_apply_reg  <= {SELECT_GROUPS{1'b0}};
      row_apply_reg     <= {SELECT_GROUPS{1'b0}};
    end else begin
      start_copy_reg <= {SELECT_GROUPS{start_next}};
      column_decide_reg <= {SELECT_GROUPS{
        step_next[STEP_COLUMN_DECIDE_FIRST] || step_next[STEP_COLUMN_DECIDE_SECOND]
      }};
      row_decide_reg <= {SELECT_GROUPS{step_next[STEP_ROW_DECIDE]}};
      column_apply_reg <= {SELECT_GROUPS{
        step_next[STEP_COLUMN_APPLY_FIRST] || step_next[STEP_COLUMN_APPLY_SECOND]
      }};
      row_apply_reg <= {SELECT_GROUPS{step_next[STEP_ROW_APPLY]}};
    end
  end

  wire count_step = step_reg[STEP_COLUMN_APPLY_FIRST] || step_reg[STEP_ROW_APPLY] ||
      step_reg[STEP_COLUMN_APPLY_SECOND];
  wire add_step = step_reg[STEP_ROW_DECIDE] || step_reg[STEP_COLUMN_DECIDE_SECOND] ||
      step_reg[STEP_RESIDUAL];

  reg [N*CHECK_W-1:0] row_checks_reg;
  reg [N*CHECK_W-1:0] column_checks_reg;
  reg [N*FIX_W-1:0] fixes_reg;
  reg [N*FIX_W-1:0] column_fixes_first_reg;
  reg [N*FIX_W-1:0] row_fixes_second_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [META_W-1:0] meta_reg;

  // Decide: one locate per line, on rows or on columns
  wire [N*FIX_W-1:0] decided_fixes;

  genvar line;
  genvar other;
  generate
    for (line = 0; line < N; line = line + 1) begin : g_decide
      wire [CHECK_W-1:0] line_check;
      wire [      N-1:0] forbidden;
      wire               correct;
      wire [  POS_W-1:0] position;
      wire               column_decide = column_decide_reg[line/SELECT_LINES];

      // A column 8..56 may not fix row 56, and row 56 may not fix columns 8..56
      localparam [N-1:0] COLUMN_FORBIDDEN = SHORTENED_COLUMNS[line] ? SHORTENED_ROW : {N{1'b0}};
      localparam [N-1:0] ROW_FORBIDDEN = (line == `TRO_LAST_INFO_ROW) ? SHORTENED_COLUMNS : {N{1'b0}};

      assign line_check = column_decide ? column_checks_reg[line*CHECK_W+:CHECK_W] :
          row_checks_reg[line*CHECK_W+:CHECK_W];
      assign forbidden = column_decide ? COLUMN_FORBIDDEN : ROW_FORBIDDEN;

      tro_hd_locate u_locate (
          .check    (line_check),
          .forbidden(forbidden),
          .correct  (correct),
          .position (position)
      );

      assign decided_fixes[line*FIX_W+:FIX_W] = {correct, position};
    end

    // Apply: the fixes of one direction, seen across, change the checks of
    // every crossing line by that line's word check of the fix pattern
    for (line = 0; line < N; line = line + 1) begin : g_apply
      wire [      N-1:0] crossing;
      wire [CHECK_W-1:0] delta;
      wire               line_start = start_copy_reg[line/SELECT_LINES];
      wire               column_decide = column_decide_reg[line/SELECT_LINES];
      wire               row_decide = row_decide_reg[line/SELECT_LINES];
      wire               column_apply = column_apply_reg[line/SELECT_LINES];
      wire               row_apply = row_apply_reg[line/SELECT_LINES];

      for (other = 0; other < N; other = other + 1) begin : g_crossing
        assign crossing[other] = fixes_reg[other*FIX_W+POS_W] &&
            (fixes_reg[other*FIX_W+:POS_W] == line);
      end

      tro_hd_word_check u_delta (
          .word (crossing),
          .check(delta)
      );

      wire [CHECK_W-1:0] cleared_row_check = decided_fixes[line*FIX_W+POS_W] ?
          {CHECK_W{1'b0}} : row_checks_reg[line*CHECK_W+:CHECK_W];
      wire [CHECK_W-1:0] cleared_column_check = decided_fixes[line*FIX_W+POS_W] ?
          {CHECK_W{1'b0}} : column_checks_reg[line*CHECK_W+:CHECK_W];

      always @(posedge clk) begin
        if (line_start) begin
          row_checks_reg[line*CHECK_W+:CHECK_W] <= row_checks[line*CHECK_W+:CHECK_W];
        end else if (row_decide) begin
          row_checks_reg[line*CHECK_W+:CHECK_W] <= cleared_row_check;
        end else if (column_apply) begin
          row_checks_reg[line*CHECK_W+:CHECK_W] <= row_checks_reg[line*CHECK_W+:CHECK_W] ^ delta;
        end
      end

      always @(posedge clk) begin
        if (line_start) begin
          column_checks_reg[line*CHECK_W+:CHECK_W] <= column_checks[line*CHECK_W+:CHECK_W];
        end else if (column_decide) begin
          column_checks_reg[line*CHECK_W+:CHECK_W] <= cleared_column_check;
        end else if (row_apply) begin
          column_checks_reg[line*CHECK_W+:CHECK_W] <= column_checks_reg[line*CHECK_W+:CHECK_W] ^ delta;
        end
      end

      always @(posedge clk) begin
        if (column_decide || row_decide) begin
          fixes_reg[line*FIX_W+:FIX_W] <= decided_fixes[line*FIX_W+:FIX_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (start) begin
      slot_reg <= pass_slot;
      meta_reg <= meta;
    end
    if (step_reg[STEP_COLUMN_APPLY_FIRST]) begin
      column_fixes_first_reg <= fixes_reg;
    end
    if (step_reg[STEP_ROW_APPLY]) begin
      row_fixes_second_reg <= fixes_reg;
    end
  end

  // Correction count: group counts, then their sum
  reg     [GROUPS*GROUP_COUNT_W-1:0] group_counts_reg;
  reg     [             TOTAL_W-1:0] corrected_reg;
  reg     [GROUPS*GROUP_COUNT_W-1:0] group_counts;
  reg     [             TOTAL_W-1:0] pass_count;
  integer                            group;
  integer                            member;

  always @* begin
    group_counts = {GROUPS * GROUP_COUNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < GROUP; member = member + 1) begin
        group_counts[group*GROUP_COUNT_W+:GROUP_COUNT_W] =
            group_counts[group*GROUP_COUNT_W+:GROUP_COUNT_W] +
            fixes_reg[(group*GROUP+member)*FIX_W+POS_W];
      end
    end

    pass_count = {TOTAL_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      pass_count = pass_count +
          {{(TOTAL_W - GROUP_COUNT_W) {1'b0}}, group_counts_reg[group*GROUP_COUNT_W+:GROUP_COUNT_W]};
    end
  end

  always @(posedge clk) begin
    if (count_step) begin
      group_counts_reg <= group_counts;
    end
    if (start) begin
      corrected_reg <= {{(TOTAL_W - COUNT_W) {1'b0}}, row_corrections};
    end else if (add_step) begin
      corrected_reg <= corrected_reg + pass_count;
    end
  end

  // Residual check and result
  reg                result_ok_reg;
  reg  [        7:0] result_corrected_reg;
  reg  [ META_W-1:0] result_meta_reg;

  wire [TOTAL_W-1:0] corrected_total = corrected_reg + pass_count;

  always @(posedge clk) begin
    if (step_reg[STEP_RESIDUAL]) begin
      result_ok_reg <= !(|row_checks_reg) && !(|column_checks_reg);
      result_corrected_reg <= (corrected_total > CORRECTED_MAX) ? 8'd255 : corrected_total[7:0];
      result_meta_reg <= meta_reg;
    end
  end

  assign fixes_valid         = step_reg[STEP_COLUMN_DECIDE_SECOND];
  assign fixes_valid_next    = step_next[STEP_COLUMN_DECIDE_SECOND];
  assign fixes_slot          = slot_reg;
  assign fixes_slot_next     = start ? pass_slot : slot_reg;
  assign column_fixes_first  = column_fixes_first_reg;
  assign row_fixes_second    = row_fixes_second_reg;
  assign column_fixes_second = decided_fixes;

  assign result_ok           = result_ok_reg;
  assign result_corrected    = result_corrected_reg;
  assign result_meta         = result_meta_reg;

endmodule

`include "tro_defs.vh"

module tro_hard_decoder (
    input wire clk,
    input wire rst_n,
    input wire restart,
    input wire epoch,

    // Block beats from the receive adapter
    input wire                       s_blk_valid,
    input wire [`TRO_BEAT_IDX_W-1:0] s_blk_beat,
    input wire [    `TRO_BEAT_W-1:0] s_blk_data,
    input wire [`TRO_BEAT_REL_W-1:0] s_blk_rel,
    input wire                       s_blk_abort,

    // Corrected frame to link receive
    output wire                         m_frame_valid,
    output wire [  `TRO_BEAT_IDX_W-1:0] m_frame_beat,
    output wire [`TRO_FRAME_BEAT_W-1:0] m_frame_data,

    // Block verdict
    output wire                        m_verdict_valid,
    output wire                        m_verdict_ok,
    output wire                        m_verdict_escalate,
    output wire [`TRO_CORRECTED_W-1:0] m_verdict_corrected,
    output wire [  `TRO_ARRIVAL_W-1:0] m_verdict_arrival,

    // Escalation copy to the queue
    output wire                       m_esc_req,
    output wire [ `TRO_ESC_TAG_W-1:0] m_esc_tag,
    input  wire                       m_esc_grant,
    input  wire                       m_esc_refuse,
    output wire                       m_esc_valid,
    input  wire                       m_esc_ready,
    output wire [`TRO_BEAT_IDX_W-1:0] m_esc_beat,
    output wire [    `TRO_HOLD_W-1:0] m_esc_data,
    output wire                       m_esc_abort,

    // Escalations that ended without reaching the queue
    output wire                      esc_drop_valid,
    output wire [`TRO_ARRIVAL_W-1:0] esc_drop_arrival
);


  // Hard fast-path decoder of one path. Row pass 1 runs on each beat as it
  // arrives, the pass engine then runs the column pass, the second row and
  // column passes and the residual check on the block's checks alone, and the
  // frame stream applies the later fixes to the row-corrected bits. Raw beats
  // go to the soft hold as they arrive, for escalation.

  localparam PASS_SLOTS = 3;
  localparam PASS_SLOT_W = 2;
  localparam HOLD_SLOTS = 6;
  localparam HOLD_SLOT_W = 3;
  localparam integer BEATS_MINUS_ONE = `TRO_BLOCK_BEATS - 1;
  localparam [`TRO_BEAT_IDX_W-1:0] LAST_BEAT = BEATS_MINUS_ONE[`TRO_BEAT_IDX_W-1:0];
  localparam META_W = 1 + `TRO_ARRIVAL_W + HOLD_SLOT_W;
  localparam TAG_PAD_W = `TRO_ESC_TAG_W - 1 - `TRO_ARRIVAL_W;

  wire                      run = rst_n && !restart;
  wire                      accept = run && s_blk_valid && !s_blk_abort;
  wire                      accept_first = accept && (s_blk_beat == 0);
  wire                      accept_last = accept && (s_blk_beat == LAST_BEAT);

  // Block pointers and the block's own fields
  reg  [   PASS_SLOT_W-1:0] pass_slot_reg;
  reg  [   HOLD_SLOT_W-1:0] hold_slot_reg;
  reg  [`TRO_ARRIVAL_W-1:0] arrival_reg;
  reg                       epoch_reg;
  reg  [   PASS_SLOT_W-1:0] block_pass_slot_reg;
  reg  [        META_W-1:0] block_meta_reg;

  always @(posedge clk) begin
    if (!run) begin
      pass_slot_reg <= {PASS_SLOT_W{1'b0}};
      hold_slot_reg <= {HOLD_SLOT_W{1'b0}};
      arrival_reg   <= {`TRO_ARRIVAL_W{1'b0}};
    end else if (accept_last) begin
      pass_slot_reg <= (pass_slot_reg == PASS_SLOTS - 1) ? {PASS_SLOT_W{1'b0}} : pass_slot_reg + 1'b1;
      hold_slot_reg <= (hold_slot_reg == HOLD_SLOTS - 1) ? {HOLD_SLOT_W{1'b0}} : hold_slot_reg + 1'b1;
      arrival_reg <= arrival_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept_first) begin
      epoch_reg <= epoch;
    end
    if (accept_last) begin
      block_pass_slot_reg <= pass_slot_reg;
      block_meta_reg <= {epoch_reg, arrival_reg, hold_slot_reg};
    end
  end

  // Input register
  reg                       beat_valid_reg;
  reg [`TRO_BEAT_IDX_W-1:0] beat_index_reg;
  reg [    PASS_SLOT_W-1:0] beat_slot_reg;
  reg [    `TRO_BEAT_W-1:0] beat_data_reg;

  always @(posedge clk) begin
    if (!run) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      beat_index_reg <= s_blk_beat;
      beat_slot_reg  <= pass_slot_reg;
      beat_data_reg  <= s_blk_data;
    end
  end

  // First row pass
  wire                               pass_valid;
  wire [            PASS_SLOT_W-1:0] pass_slot;
  wire [        `TRO_BEAT_IDX_W-1:0] pass_beat;
  wire [      `TRO_FRAME_BEAT_W-1:0] pass_data;
  wire                               block_done;
  wire                               block_done_next;
  wire [`TRO_CODE_N*`TRO_SYND_W-1:0] row_checks;
  wire [`TRO_CODE_N*`TRO_SYND_W-1:0] column_checks;
  wire [  $clog2(`TRO_CODE_N+1)-1:0] row_corrections;

  tro_hd_row_stage #(
      .SLOT_W(PASS_SLOT_W)
  ) u_row_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (restart),
      .s_beat_valid   (beat_valid_reg),
      .s_beat_index   (beat_index_reg),
      .s_beat_slot    (beat_slot_reg),
      .s_beat_data    (beat_data_reg),
      .m_pass_valid   (pass_valid),
      .m_pass_slot    (pass_slot),
      .m_pass_beat    (pass_beat),
      .m_pass_data    (pass_data),
      .block_done     (block_done),
      .block_done_next(block_done_next),
      .row_checks     (row_checks),
      .column_checks  (column_checks),
      .row_corrections(row_corrections)
  );

  // Column pass, second pass and residual check
  localparam FIXES_W = `TRO_CODE_N * ($clog2(`TRO_CODE_N) + 1);

  wire                   fixes_valid;
  wire                   fixes_valid_next;
  wire [PASS_SLOT_W-1:0] fixes_slot;
  wire [PASS_SLOT_W-1:0] fixes_slot_next;
  wire [    FIXES_W-1:0] column_fixes_first;
  wire [    FIXES_W-1:0] row_fixes_second;
  wire [    FIXES_W-1:0] column_fixes_second;
  wire                   result_ok;
  wire [            7:0] result_corrected;
  wire [     META_W-1:0] result_meta;

  tro_hd_engine #(
      .SLOT_W(PASS_SLOT_W),
      .META_W(META_W)
  ) u_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .restart            (restart),
      .start              (block_done),
      .start_next         (block_done_next),
      .row_checks         (row_checks),
      .column_checks      (column_checks),
      .row_corrections    (row_corrections),
      .pass_slot          (block_pass_slot_reg),
      .meta               (block_meta_reg),
      .fixes_valid        (fixes_valid),
      .fixes_valid_next   (fixes_valid_next),
      .fixes_slot         (fixes_slot),
      .fixes_slot_next    (fixes_slot_next),
      .column_fixes_first (column_fixes_first),
      .row_fixes_second   (row_fixes_second),
      .column_fixes_second(column_fixes_second),
      .result_ok          (result_ok),
      .result_corrected   (result_corrected),
      .result_meta        (result_meta)
  );

  // Corrected frame
  wire frame_valid;
  wire frame_last;

  tro_hd_frame_out #(
      .SLOTS (PASS_SLOTS),
      .SLOT_W(PASS_SLOT_W)
  ) u_frame_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .restart            (restart),
      .s_pass_valid       (pass_valid),
      .s_pass_slot        (pass_slot),
      .s_pass_beat        (pass_beat),
      .s_pass_data        (pass_data),
      .fixes_valid        (fixes_valid),
      .fixes_valid_next   (fixes_valid_next),
      .fixes_slot         (fixes_slot),
      .fixes_slot_next    (fixes_slot_next),
      .column_fixes_first (column_fixes_first),
      .row_fixes_second   (row_fixes_second),
      .column_fixes_second(column_fixes_second),
      .m_frame_valid      (frame_valid),
      .m_frame_beat       (m_frame_beat),
      .m_frame_data       (m_frame_data),
      .m_frame_last       (frame_last)
  );

  // Verdict, with frame beat 7. The engine holds its result until the next
  // block's result, which comes at least eight cycles later.
  wire                      verdict = run && frame_last;
  wire                      result_epoch;
  wire [`TRO_ARRIVAL_W-1:0] result_arrival;
  wire [   HOLD_SLOT_W-1:0] result_hold_slot;

  assign {result_epoch, result_arrival, result_hold_slot} = result_meta;

  assign m_frame_valid                                    = run && frame_valid;
  assign m_verdict_valid                                  = verdict;
  assign m_verdict_ok                                     = verdict && result_ok;
  assign m_verdict_escalate                               = verdict && !result_ok;
  assign m_verdict_corrected                              = result_corrected;
  assign m_verdict_arrival                                = result_arrival;

  // Soft hold and escalation. The push skips the reset gating of the verdict
  // to keep reset off the waiting list's data path, and the escalation unit
  // leaves a push in a reset or restart cycle out of its count.
  tro_hd_escalation #(
      .HOLD_SLOTS (HOLD_SLOTS),
      .HOLD_SLOT_W(HOLD_SLOT_W)
  ) u_escalation (
      .clk             (clk),
      .rst_n           (rst_n),
      .restart         (restart),
      .s_hold_valid    (s_blk_valid && !s_blk_abort),
      .s_hold_slot     (hold_slot_reg),
      .s_hold_beat     (s_blk_beat),
      .s_hold_data     ({s_blk_rel, s_blk_data}),
      .s_push_valid    (frame_last && !result_ok),
      .s_push_slot     (result_hold_slot),
      .s_push_tag      ({result_epoch, {TAG_PAD_W{1'b0}}, result_arrival}),
      .m_esc_req       (m_esc_req),
      .m_esc_tag       (m_esc_tag),
      .m_esc_grant     (m_esc_grant),
      .m_esc_refuse    (m_esc_refuse),
      .m_esc_valid     (m_esc_valid),
      .m_esc_ready     (m_esc_ready),
      .m_esc_beat      (m_esc_beat),
      .m_esc_data      (m_esc_data),
      .m_esc_abort     (m_esc_abort),
      .esc_drop_valid  (esc_drop_valid),
      .esc_drop_arrival(esc_drop_arrival)
  );

endmodule

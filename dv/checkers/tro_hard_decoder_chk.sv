`include "tro_defs.vh"
`include "tro_bench.svh"

// Assertions of the hard decoder's ports and of its copied selects
module tro_hard_decoder_chk #(
    parameter int LATENCY = 18,
    parameter int PENDING = 6,
    parameter int PASS_SLOTS = 3,
    parameter int ENGINE_STEPS = 7,
    parameter int ENGINE_GROUPS = `TRO_CODE_N / 2,
    parameter int WORD_SELECTS = PASS_SLOTS * (`TRO_BLOCK_BEATS - 1),
    parameter int WORD_GROUPS = (`TRO_FRAME_BEAT_W + 31) / 32,
    parameter int FIX_GROUPS = 6
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         restart,
    input logic                         epoch,
    input logic                         s_blk_valid,
    input logic [  `TRO_BEAT_IDX_W-1:0] s_blk_beat,
    input logic [      `TRO_BEAT_W-1:0] s_blk_data,
    input logic                         s_blk_abort,
    input logic                         m_frame_valid,
    input logic [  `TRO_BEAT_IDX_W-1:0] m_frame_beat,
    input logic [`TRO_FRAME_BEAT_W-1:0] m_frame_data,
    input logic                         m_verdict_valid,
    input logic                         m_verdict_ok,
    input logic                         m_verdict_escalate,
    input logic [                  7:0] m_verdict_corrected,
    input logic [   `TRO_ARRIVAL_W-1:0] m_verdict_arrival,
    input logic                         m_esc_req,
    input logic [   `TRO_ESC_TAG_W-1:0] m_esc_tag,
    input logic                         m_esc_grant,
    input logic                         m_esc_refuse,
    input logic                         m_esc_valid,
    input logic                         m_esc_ready,
    input logic [  `TRO_BEAT_IDX_W-1:0] m_esc_beat,
    input logic [      `TRO_HOLD_W-1:0] m_esc_data,
    input logic                         m_esc_abort,
    input logic                         esc_drop_valid,
    input logic [   `TRO_ARRIVAL_W-1:0] esc_drop_arrival,
    input logic [$clog2(PENDING+1)-1:0] pending_count,

    // Internal copies of wide selects and what they copy
    input logic                                  engine_start,
    input logic [              ENGINE_STEPS-1:0] engine_step,
    input logic [             ENGINE_GROUPS-1:0] engine_start_copies,
    input logic [             ENGINE_GROUPS-1:0] engine_column_decide,
    input logic [             ENGINE_GROUPS-1:0] engine_row_decide,
    input logic [             ENGINE_GROUPS-1:0] engine_column_apply,
    input logic [             ENGINE_GROUPS-1:0] engine_row_apply,
    input logic                                  frame_fixes_valid,
    input logic [      $clog2(PASS_SLOTS+1)-1:0] frame_fixes_slot,
    input logic                                  frame_stream_valid,
    input logic [           `TRO_BEAT_IDX_W-1:0] frame_stream_beat,
    input logic [      $clog2(PASS_SLOTS+1)-1:0] frame_stream_slot,
    input logic                                  frame_stream_fixes,
    input logic [               WORD_GROUPS-1:0] frame_load_copies,
    input logic [  WORD_GROUPS*WORD_SELECTS-1:0] frame_select_copies,
    input logic [                PASS_SLOTS-1:0] frame_last_selects,
    input logic [                FIX_GROUPS-1:0] frame_fix_load_copies,
    input logic [                FIX_GROUPS-1:0] frame_fix_fixes_copies,
    input logic [FIX_GROUPS*`TRO_BEAT_IDX_W-1:0] frame_fix_beat_copies
);

  localparam int N = `TRO_CODE_N;
  localparam int K = `TRO_CODE_K;
  localparam int ROWS = `TRO_ROWS_PER_BEAT;
  localparam int BEATS = `TRO_BLOCK_BEATS;
  localparam int CHECK_W = `TRO_SYND_W;
  localparam int FRAME_W = `TRO_FRAME_BEAT_W;
  localparam int LAST_W = `TRO_FRAME_LAST_BEAT_W;
  localparam logic [$clog2(PENDING+1)-1:0] PENDING_MAX = ($clog2(PENDING + 1))'(PENDING);
  localparam logic [`TRO_BEAT_IDX_W-1:0] LAST_BEAT = `TRO_BEAT_IDX_W'(BEATS - 1);

  logic run;
  logic accept;
  logic accept_last;

  assign run = rst_n && !restart;
  assign accept = run && s_blk_valid && !s_blk_abort;
  assign accept_last = accept && (s_blk_beat == LAST_BEAT);

  `TRO_CODE_POSITION_CHECK

  // Arriving blocks: checks after shortened forcing, and the frame bits
  logic [      N*CHECK_W-1:0] column_checks;
  logic                       rows_clean;
  logic [  BEATS*FRAME_W-1:0] frame_bits;
  logic [  BEATS*FRAME_W-1:0] sent_frames   [$];
  logic                       sent_clean    [$];
  logic [`TRO_BEAT_IDX_W-1:0] expected_beat;

  always @(posedge clk) begin
    logic [`TRO_BEAT_W-1:0] forced;
    logic [CHECK_W-1:0] row_check;
    logic [N*CHECK_W-1:0] next_columns;
    logic next_clean;
    logic [BEATS*FRAME_W-1:0] next_frame;

    if (!run) begin
      expected_beat <= '0;
      sent_frames.delete();
      sent_clean.delete();
    end else begin
      if (s_blk_abort) expected_beat <= '0;
      if (accept) begin
        forced = s_blk_data;
        if (s_blk_beat == LAST_BEAT) begin
          for (int column = `TRO_LAST_ROW_FRAME_COLS; column < K; column++) forced[column] = 1'b0;
        end
        next_columns = (s_blk_beat == 0) ? '0 : column_checks;
        next_clean   = (s_blk_beat == 0) ? 1'b1 : rows_clean;
        next_frame   = (s_blk_beat == 0) ? '0 : frame_bits;
        for (int row = 0; row < ROWS; row++) begin
          row_check = '0;
          for (int column = 0; column < N; column++) begin
            if (forced[row*N+column]) begin
              row_check = row_check ^ position_check(column);
              next_columns[column*CHECK_W+:CHECK_W] ^= position_check(s_blk_beat * ROWS + row);
            end
          end
          if (row_check != 0) next_clean = 1'b0;
          if (s_blk_beat != LAST_BEAT) begin
            next_frame[s_blk_beat*FRAME_W+row*K+:K] = forced[row*N+:K];
          end
        end
        if (s_blk_beat == LAST_BEAT) begin
          next_frame[LAST_BEAT*FRAME_W+:LAST_W] = forced[LAST_W-1:0];
          sent_frames.push_back(next_frame);
          sent_clean.push_back(next_clean && (next_columns == '0));
        end
        column_checks <= next_columns;
        rows_clean <= next_clean;
        frame_bits <= next_frame;
        expected_beat <= s_blk_beat + 1'b1;
      end
      if (m_verdict_valid && sent_frames.size() > 0) begin
        void'(sent_frames.pop_front());
        void'(sent_clean.pop_front());
      end
    end
  end

  // Beats of a block arrive in order
  a_beat_order :
  assert property (@(posedge clk) accept |-> s_blk_beat == expected_beat);

  // Nothing leaves during reset or restart but the drops of the restart drain
  a_quiet_in_restart :
  assert property (@(posedge clk) !run |->
      !m_frame_valid && !m_verdict_valid && !m_esc_req && !m_esc_valid);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !esc_drop_valid && !m_esc_abort);

  // Fixed latency from beat 7 to the verdict, with the block's tag
  localparam int TAG_PAD_W = `TRO_ESC_TAG_W - 1 - `TRO_ARRIVAL_W;

  logic [LATENCY:1] verdict_due;
  logic [`TRO_ESC_TAG_W-1:0] tag_due[LATENCY:1];
  logic [`TRO_ARRIVAL_W-1:0] arrival_count;
  logic block_epoch;
  logic [`TRO_ESC_TAG_W-1:0] arriving_tag;

  assign arriving_tag = {block_epoch, TAG_PAD_W'(0), arrival_count};

  always @(posedge clk) begin
    if (!run) begin
      verdict_due   <= '0;
      arrival_count <= '0;
    end else begin
      verdict_due <= {verdict_due[LATENCY-1:1], accept_last};
      if (accept && s_blk_beat == 0) block_epoch <= epoch;
      if (accept_last) arrival_count <= arrival_count + 1'b1;
    end
    tag_due[1] <= arriving_tag;
    for (int stage = 2; stage <= LATENCY; stage++) tag_due[stage] <= tag_due[stage-1];
  end

  a_fixed_latency :
  assert property (@(posedge clk) run |-> m_verdict_valid == verdict_due[LATENCY]);

  // Arrival counts completed blocks from 0 after reset or restart
  a_verdict_arrival :
  assert property (@(posedge clk)
      run && m_verdict_valid |-> m_verdict_arrival == tag_due[LATENCY][`TRO_ARRIVAL_W-1:0]);

  // Eight frame beats on consecutive cycles, the last with the verdict
  a_verdict_with_last_beat :
  assert property (@(posedge clk)
      run |-> m_verdict_valid == (m_frame_valid && m_frame_beat == LAST_BEAT));

  a_frame_beats_consecutive :
  assert property (@(posedge clk)
      run && m_frame_valid && m_frame_beat != LAST_BEAT |=>
      !run || (m_frame_valid && m_frame_beat == $past(
      m_frame_beat
  ) + 1'b1));

  a_frame_starts_at_zero :
  assert property (@(posedge clk) run && m_frame_valid && m_frame_beat != 0 |-> $past(
      m_frame_valid
  ));

  // Exactly one of ok and escalate with a verdict
  a_one_outcome :
  assert property (@(posedge clk) run && m_verdict_valid |-> m_verdict_ok != m_verdict_escalate);

  a_no_outcome_alone :
  assert property (@(posedge clk) !m_verdict_valid |-> !m_verdict_ok && !m_verdict_escalate);

  // A block with all-zero checks on arrival leaves unchanged
  a_clean_frame_unchanged :
  assert property (@(posedge clk)
      run && m_frame_valid && sent_clean.size() > 0 && sent_clean[0] |->
      m_frame_data == sent_frames[0][m_frame_beat*FRAME_W+:FRAME_W]);

  a_clean_verdict :
  assert property (@(posedge clk)
      run && m_verdict_valid && sent_clean.size() > 0 && sent_clean[0] |-> m_verdict_ok && m_verdict_corrected == 0);

  // Escalation: waiting list in arrival order, one copy at a time. The list
  // outlives a restart, since each of its blocks still ends with a drop.
  localparam int DRAIN_CYCLES = 7;
  localparam int DRAIN_AGE_W = $clog2(DRAIN_CYCLES + 2);
  localparam logic [DRAIN_AGE_W-1:0] DRAIN_DONE = DRAIN_AGE_W'(DRAIN_CYCLES);
  localparam logic [DRAIN_AGE_W-1:0] DRAIN_IDLE = DRAIN_AGE_W'(DRAIN_CYCLES + 1);

  logic [`TRO_ESC_TAG_W-1:0] escalated[$];
  logic copy_active;
  logic [`TRO_BEAT_IDX_W-1:0] copy_beat;
  logic granted;
  logic copy_last;

  assign granted   = m_esc_req && m_esc_grant;
  assign copy_last = m_esc_valid && m_esc_ready && (m_esc_beat == LAST_BEAT);

  always @(posedge clk) begin
    if (!rst_n) escalated.delete();
    else if ((copy_last || esc_drop_valid) && escalated.size() > 0) void'(escalated.pop_front());
    if (!run) begin
      copy_active <= 1'b0;
      copy_beat   <= '0;
    end else begin
      if (granted) begin
        copy_active <= 1'b1;
        copy_beat   <= '0;
      end
      if (m_esc_valid && m_esc_ready) copy_beat <= copy_beat + 1'b1;
      if (copy_last || m_esc_abort) copy_active <= 1'b0;
      if (m_verdict_escalate) begin
        escalated.push_back(tag_due[LATENCY]);
      end
    end
  end

  a_request_has_block :
  assert property (@(posedge clk)
      m_esc_req |-> escalated.size() > 0 && m_esc_tag == escalated[0] && !copy_active);

  a_request_held :
  assert property (@(posedge clk)
      m_esc_req && !m_esc_grant && !m_esc_refuse |=>
      !run || (m_esc_req && $stable(
      m_esc_tag
  )) || esc_drop_valid);

  a_no_data_before_grant :
  assert property (@(posedge clk) m_esc_valid |-> copy_active);

  a_copy_beat_order :
  assert property (@(posedge clk) m_esc_valid |-> m_esc_beat == copy_beat);

  a_copy_valid_held :
  assert property (@(posedge clk) m_esc_valid && !m_esc_ready |=> (m_esc_valid && $stable(
      m_esc_beat
  ) && $stable(
      m_esc_data
  )) || m_esc_abort || !run);

  a_abort_in_copy :
  assert property (@(posedge clk) m_esc_abort |-> copy_active);

  a_abort_drops_block :
  assert property (@(posedge clk) run && m_esc_abort |-> esc_drop_valid);

  a_drop_escalated_only :
  assert property (@(posedge clk)
      esc_drop_valid |-> escalated.size() > 0 && esc_drop_arrival == escalated[0][`TRO_ARRIVAL_W-1:0]);

  a_restart_aborts_copy :
  assert property (@(posedge clk) rst_n && restart && copy_active |-> m_esc_abort);

  // Cycles since restart rose, held at DRAIN_IDLE
  logic restart_prev;
  logic [DRAIN_AGE_W-1:0] drain_age;

  always @(posedge clk) begin
    restart_prev <= rst_n && restart;
    if (!rst_n) drain_age <= DRAIN_IDLE;
    else if (restart && !restart_prev) drain_age <= '0;
    else if (drain_age != DRAIN_IDLE) drain_age <= drain_age + 1'b1;
  end

  // Every escalated block ends exactly once, with a completed copy or a drop.
  // A drop ends only the oldest open block (a_drop_escalated_only), and the
  // ones open when restart rises have all ended seven cycles later.
  a_restart_drained :
  assert property (@(posedge clk) rst_n && drain_age == DRAIN_DONE |-> escalated.size() == 0);

  a_no_request_in_drain :
  assert property (@(posedge clk)
      rst_n && drain_age < DRAIN_DONE |-> !m_esc_req && !m_esc_valid);

  a_waiting_list_bound :
  assert property (@(posedge clk) rst_n |-> pending_count <= PENDING_MAX);

  // Copies of wide selects. Each copy, or each register formed a cycle ahead,
  // must equal what it stands for in every cycle once reset has been seen.
  localparam int STEP_COLUMN_DECIDE_FIRST = 0;
  localparam int STEP_COLUMN_APPLY_FIRST = 1;
  localparam int STEP_ROW_DECIDE = 2;
  localparam int STEP_ROW_APPLY = 3;
  localparam int STEP_COLUMN_DECIDE_SECOND = 4;
  localparam int STEP_COLUMN_APPLY_SECOND = 5;

  // The word selects are formed from the stream's own copy of fixes_valid,
  // so they hold their reset value one cycle after the other copies.
  logic reset_seen = 1'b0;
  logic select_reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (reset_seen) select_reset_seen <= 1'b1;
  end

  a_engine_start_copies :
  assert property (@(posedge clk) reset_seen |->
      engine_start_copies == {ENGINE_GROUPS{engine_start}});

  a_engine_column_decide_copies :
  assert property (@(posedge clk) reset_seen |->
      engine_column_decide == {ENGINE_GROUPS{
        engine_step[STEP_COLUMN_DECIDE_FIRST] || engine_step[STEP_COLUMN_DECIDE_SECOND]
      }});

  a_engine_row_decide_copies :
  assert property (@(posedge clk) reset_seen |->
      engine_row_decide == {ENGINE_GROUPS{engine_step[STEP_ROW_DECIDE]}});

  a_engine_column_apply_copies :
  assert property (@(posedge clk) reset_seen |->
      engine_column_apply == {ENGINE_GROUPS{
        engine_step[STEP_COLUMN_APPLY_FIRST] || engine_step[STEP_COLUMN_APPLY_SECOND]
      }});

  a_engine_row_apply_copies :
  assert property (@(posedge clk) reset_seen |->
      engine_row_apply == {ENGINE_GROUPS{engine_step[STEP_ROW_APPLY]}});

  // Next word of the frame stream: beat 0 of the new block's slot when the
  // fixes arrive, else the stream's next beat
  logic                       frame_ahead_load;
  logic [`TRO_BEAT_IDX_W-1:0] frame_stream_next_beat;
  logic [`TRO_BEAT_IDX_W-1:0] frame_ahead_beat;
  logic [$clog2(PASS_SLOTS+1)-1:0] frame_ahead_slot;

  assign frame_ahead_load = frame_fixes_valid || (frame_stream_valid && frame_stream_beat != LAST_BEAT);
  assign frame_stream_next_beat = frame_stream_beat + 1'b1;
  assign frame_ahead_beat = frame_fixes_valid ? '0 : frame_stream_next_beat;
  assign frame_ahead_slot = frame_fixes_valid ? frame_fixes_slot : frame_stream_slot;

  a_frame_stream_fixes_copy :
  assert property (@(posedge clk) reset_seen |->
      frame_stream_fixes == frame_fixes_valid);

  a_frame_load_copies :
  assert property (@(posedge clk) reset_seen |->
      frame_load_copies == {WORD_GROUPS{frame_ahead_load}});

  a_frame_fix_load_copies :
  assert property (@(posedge clk) reset_seen |->
      frame_fix_load_copies == {FIX_GROUPS{frame_ahead_load}});

  a_frame_fix_fixes_copies :
  assert property (@(posedge clk) reset_seen |->
      frame_fix_fixes_copies == {FIX_GROUPS{frame_fixes_valid}});

  a_frame_fix_beat_copies :
  assert property (@(posedge clk) reset_seen |->
      frame_fix_beat_copies == {FIX_GROUPS{frame_stream_next_beat}});

  // One-hot of the next word's slot and beat. The slot registers have no
  // reset, so before the first block the decode is checked only where known.
  logic [WORD_SELECTS-1:0] word_select;
  logic [  PASS_SLOTS-1:0] last_select;

  always_comb begin
    for (int slot = 0; slot < PASS_SLOTS; slot++) begin
      for (int beat = 0; beat < BEATS - 1; beat++) begin
        word_select[slot*(BEATS-1)+beat] = frame_ahead_slot == $bits(frame_ahead_slot)'(slot) &&
            frame_ahead_beat == `TRO_BEAT_IDX_W'(beat);
      end
      last_select[slot] = frame_ahead_slot == $bits(frame_ahead_slot)'(slot) &&
          frame_ahead_beat == LAST_BEAT;
    end
  end

  a_frame_select_copies :
  assert property (@(posedge clk)
      select_reset_seen && (frame_ahead_load || !$isunknown(word_select)) |->
      frame_select_copies == {WORD_GROUPS{word_select}});

  a_frame_last_selects :
  assert property (@(posedge clk)
      select_reset_seen && (frame_ahead_load || !$isunknown(last_select)) |->
      frame_last_selects == last_select);

endmodule

bind tro_hard_decoder tro_hard_decoder_chk u_tro_hard_decoder_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .restart               (restart),
    .epoch                 (epoch),
    .s_blk_valid           (s_blk_valid),
    .s_blk_beat            (s_blk_beat),
    .s_blk_data            (s_blk_data),
    .s_blk_abort           (s_blk_abort),
    .m_frame_valid         (m_frame_valid),
    .m_frame_beat          (m_frame_beat),
    .m_frame_data          (m_frame_data),
    .m_verdict_valid       (m_verdict_valid),
    .m_verdict_ok          (m_verdict_ok),
    .m_verdict_escalate    (m_verdict_escalate),
    .m_verdict_corrected   (m_verdict_corrected),
    .m_verdict_arrival     (m_verdict_arrival),
    .m_esc_req             (m_esc_req),
    .m_esc_tag             (m_esc_tag),
    .m_esc_grant           (m_esc_grant),
    .m_esc_refuse          (m_esc_refuse),
    .m_esc_valid           (m_esc_valid),
    .m_esc_ready           (m_esc_ready),
    .m_esc_beat            (m_esc_beat),
    .m_esc_data            (m_esc_data),
    .m_esc_abort           (m_esc_abort),
    .esc_drop_valid        (esc_drop_valid),
    .esc_drop_arrival      (esc_drop_arrival),
    .pending_count         (u_escalation.pending_count_reg),
    .engine_start          (u_engine.start),
    .engine_step           (u_engine.step_reg),
    .engine_start_copies   (u_engine.start_copy_reg),
    .engine_column_decide  (u_engine.column_decide_reg),
    .engine_row_decide     (u_engine.row_decide_reg),
    .engine_column_apply   (u_engine.column_apply_reg),
    .engine_row_apply      (u_engine.row_apply_reg),
    .frame_fixes_valid     (u_frame_out.fixes_valid),
    .frame_fixes_slot      (u_frame_out.fixes_slot),
    .frame_stream_valid    (u_frame_out.stream_valid_reg),
    .frame_stream_beat     (u_frame_out.stream_beat_reg),
    .frame_stream_slot     (u_frame_out.stream_slot_reg),
    .frame_stream_fixes    (u_frame_out.stream_fixes_reg),
    .frame_load_copies     (u_frame_out.load_copy_reg),
    .frame_select_copies   (u_frame_out.select_copy_reg),
    .frame_last_selects    (u_frame_out.last_select_reg),
    .frame_fix_load_copies (u_frame_out.fix_load_copy_reg),
    .frame_fix_fixes_copies(u_frame_out.fix_fixes_copy_reg),
    .frame_fix_beat_copies (u_frame_out.fix_beat_copy_reg)
);

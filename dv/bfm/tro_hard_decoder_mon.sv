// Hard decoder monitor and scoreboard

`include "tro_defs.vh"

module tro_hard_decoder_mon #(
    parameter int MAX_BLOCKS  = 2048,
    parameter int LATENCY_MAX = 22,
    parameter int HOLD_SLOTS  = 6,
    parameter int DROP_WINDOW = 8
) (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic epoch,

    input logic                       s_blk_valid,
    input logic [`TRO_BEAT_IDX_W-1:0] s_blk_beat,
    input logic [    `TRO_BEAT_W-1:0] s_blk_data,
    input logic [`TRO_BEAT_REL_W-1:0] s_blk_rel,
    input logic                       s_blk_abort,

    input logic                         m_frame_valid,
    input logic [  `TRO_BEAT_IDX_W-1:0] m_frame_beat,
    input logic [`TRO_FRAME_BEAT_W-1:0] m_frame_data,

    input logic                      m_verdict_valid,
    input logic                      m_verdict_ok,
    input logic                      m_verdict_escalate,
    input logic [               7:0] m_verdict_corrected,
    input logic [`TRO_ARRIVAL_W-1:0] m_verdict_arrival,

    input logic                       m_esc_req,
    input logic [ `TRO_ESC_TAG_W-1:0] m_esc_tag,
    input logic                       m_esc_grant,
    input logic                       m_esc_refuse,
    input logic                       m_esc_valid,
    input logic                       m_esc_ready,
    input logic [`TRO_BEAT_IDX_W-1:0] m_esc_beat,
    input logic [    `TRO_HOLD_W-1:0] m_esc_data,
    input logic                       m_esc_abort,

    input logic                      esc_drop_valid,
    input logic [`TRO_ARRIVAL_W-1:0] esc_drop_arrival
);

  localparam int BLOCK_WORDS = `TRO_BLOCK_BEATS;
  localparam int BLOCK_DATA_W = `TRO_BLOCK_BEATS * `TRO_BEAT_W;
  localparam int BLOCK_HOLD_W = `TRO_BLOCK_BEATS * `TRO_HOLD_W;
  localparam int ESC_RING = 32;
  localparam int ARRIVAL_MOD = 1 << `TRO_ARRIVAL_W;

  // Verdict word of the vector set
  localparam int VERDICT_CORRECTED_LSB = 0;
  localparam int VERDICT_OK_BIT = 8;
  localparam int VERDICT_KIND_LSB = 16;
  localparam int VERDICT_ORIGIN_LSB = 20;
  localparam int VERDICT_ORIGIN_W = 12;
  localparam int KIND_COUNT = 16;

  // Counters read by the bench
  int passed = 0;
  int failed = 0;
  int blocks_aborted = 0;
  int verdicts = 0;
  int verdicts_ok = 0;
  int verdicts_escalate = 0;
  int kind_seen[KIND_COUNT];
  int esc_grants = 0;
  int esc_refusals = 0;
  int esc_copies = 0;
  int esc_copy_aborts = 0;
  int esc_withdrawals = 0;
  int esc_drops = 0;
  int esc_backpressure = 0;
  int esc_same_cycle_answers = 0;
  int restart_copy_aborts = 0;
  int esc_stall_checks = 0;
  int esc_request_waits = 0;
  int unknown_blocks = 0;
  bit unknown_blocks_allowed = 1'b0;
  int latency_max_seen = 0;
  int sent_compares = 0;
  bit check_sent;

  // Vector set
  int vector_count = 0;
  logic [`TRO_HOLD_W-1:0] vector_word[MAX_BLOCKS*BLOCK_WORDS];
  logic [`TRO_FRAME_BEAT_W-1:0] vector_frame[MAX_BLOCKS*BLOCK_WORDS];
  logic [`TRO_FRAME_BEAT_W-1:0] vector_sent[MAX_BLOCKS*BLOCK_WORDS];
  logic [31:0] vector_verdict[MAX_BLOCKS];
  int vector_by_key[bit [63:0]];

  // Block being received
  int in_beats;
  logic in_epoch;
  int in_start_ordinal;
  logic [BLOCK_HOLD_W-1:0] in_words;
  int start_ordinal = 0;
  int arrival_count;

  // Completed blocks waiting for their verdict
  int pend_vector[$];
  int pend_arrival[$];
  logic pend_epoch[$];
  int pend_cycle[$];
  int pend_start[$];
  logic [BLOCK_HOLD_W-1:0] pend_words[$];

  // Frame output in progress
  int out_beats;
  int last_frame_cycle;

  // Escalations in arrival order, kept in a ring
  int esc_head;
  int esc_tail;
  int esc_arrival[ESC_RING];
  logic esc_epoch[ESC_RING];
  int esc_start[ESC_RING];
  logic [BLOCK_HOLD_W-1:0] esc_words[ESC_RING];
  bit esc_granted[ESC_RING];
  bit esc_refused[ESC_RING];
  bit esc_withdrawn[ESC_RING];
  bit esc_aborted[ESC_RING];
  bit esc_dropped[ESC_RING];
  bit esc_done[ESC_RING];
  int esc_copied[ESC_RING];
  int esc_drop_due[ESC_RING];
  int copy_queue[$];

  int cycle = 0;
  logic req_prev = 1'b0;
  logic [`TRO_ESC_TAG_W-1:0] tag_prev = '0;
  logic answer_prev = 1'b0;
  int req_index_prev = -1;
  bit restart_copy_open = 1'b0;
  int restart_abort_deadline = 0;
  int latency_fixed = -1;
  bit in_reset_prev = 1'b1;
  logic esc_valid_prev = 1'b0;
  logic esc_ready_prev = 1'b0;
  logic esc_abort_prev = 1'b0;
  logic [`TRO_BEAT_IDX_W-1:0] esc_beat_prev = '0;
  logic [`TRO_HOLD_W-1:0] esc_data_prev = '0;

  function automatic logic [63:0] block_key(input logic [BLOCK_DATA_W-1:0] data);
    logic [63:0] key;
    key = 64'h0;
    for (int i = 0; i < BLOCK_DATA_W / 64; i++) key = {key[62:0], key[63]} ^ data[i*64+:64];
    return key;
  endfunction

  function automatic logic [BLOCK_DATA_W-1:0] hold_data(input logic [BLOCK_HOLD_W-1:0] words);
    logic [BLOCK_DATA_W-1:0] data;
    for (int b = 0; b < BLOCK_WORDS; b++)
    data[b*`TRO_BEAT_W+:`TRO_BEAT_W] = words[b*`TRO_HOLD_W+:`TRO_BEAT_W];
    return data;
  endfunction

  function automatic int kind_of(input int vector);
    return int'(vector_verdict[vector][VERDICT_KIND_LSB+:4]);
  endfunction

  task automatic pass_check();
    passed++;
  endtask

  task automatic fail_check(input string what);
    failed++;
    $display("ERROR %0t cycle %0d hard_decoder_mon: %s", $time, cycle, what);
  endtask

  // Loads count.hex, blocks.hex, frames.hex, verdicts.hex (and sent.hex)
  task automatic load_vectors(input string dir);
    logic [31:0] count_word[1];
    logic [BLOCK_DATA_W-1:0] data;
    count_word[0] = 'x;
    $readmemh({dir, "/count.hex"}, count_word);
    if ($isunknown(count_word[0]) || count_word[0] == 0 || count_word[0] > MAX_BLOCKS) begin
      fail_check($sformatf("vector set %s missing or too large", dir));
      vector_count = 0;
      return;
    end
    vector_count = int'(count_word[0]);
    for (int i = 0; i < vector_count * BLOCK_WORDS; i++) begin
      vector_word[i]  = 'x;
      vector_frame[i] = 'x;
      vector_sent[i]  = 'x;
    end
    $readmemh({dir, "/blocks.hex"}, vector_word, 0, vector_count * BLOCK_WORDS - 1);
    $readmemh({dir, "/frames.hex"}, vector_frame, 0, vector_count * BLOCK_WORDS - 1);
    $readmemh({dir, "/verdicts.hex"}, vector_verdict, 0, vector_count - 1);
    if (check_sent) $readmemh({dir, "/sent.hex"}, vector_sent, 0, vector_count * BLOCK_WORDS - 1);
    if ($isunknown(
            vector_word[vector_count*BLOCK_WORDS-1]
        ) || $isunknown(
            vector_frame[vector_count*BLOCK_WORDS-1]
        ) || $isunknown(
            vector_verdict[vector_count-1]
        ) || (check_sent && $isunknown(
            vector_sent[vector_count*BLOCK_WORDS-1]
        ))) begin
      fail_check($sformatf("vector set %s is incomplete", dir));
      vector_count = 0;
      return;
    end
    for (int v = 0; v < vector_count; v++) begin
      for (int b = 0; b < BLOCK_WORDS; b++)
      data[b*`TRO_BEAT_W+:`TRO_BEAT_W] = vector_word[v*BLOCK_WORDS+b][`TRO_BEAT_W-1:0];
      if (!vector_by_key.exists(block_key(data))) vector_by_key[block_key(data)] = v;
    end
  endtask

  // Further blocks that the bench may send, from files named with the given
  // prefix. The origin field of each verdict word names the vector whose
  // frame the block carries.
  task automatic load_extra_vectors(input string dir, input string prefix);
    logic [31:0] count_word[1];
    logic [BLOCK_DATA_W-1:0] data;
    int first;
    int count;
    int origin;
    count_word[0] = 'x;
    $readmemh({dir, "/", prefix, "count.hex"}, count_word);
    first = vector_count;
    if ($isunknown(
            count_word[0]
        ) || count_word[0] == 0 || first == 0 || first + count_word[0] > MAX_BLOCKS) begin
      fail_check($sformatf("extra vector set %s/%s missing or too large", dir, prefix));
      return;
    end
    count = int'(count_word[0]);
    for (int i = first * BLOCK_WORDS; i < (first + count) * BLOCK_WORDS; i++) begin
      vector_word[i]  = 'x;
      vector_frame[i] = 'x;
    end
    vector_verdict[first+count-1] = 'x;
    $readmemh({dir, "/", prefix, "blocks.hex"}, vector_word, first * BLOCK_WORDS,
                (first + count) * BLOCK_WORDS - 1);
    $readmemh({dir, "/", prefix, "frames.hex"}, vector_frame, first * BLOCK_WORDS,
                (first + count) * BLOCK_WORDS - 1);
    $readmemh({dir, "/", prefix, "verdicts.hex"}, vector_verdict, first, first + count - 1);
    if ($isunknown(
            vector_word[(first+count)*BLOCK_WORDS-1]
        ) || $isunknown(
            vector_frame[(first+count)*BLOCK_WORDS-1]
        ) || $isunknown(
            vector_verdict[first+count-1]
        )) begin
      fail_check($sformatf("extra vector set %s/%s is incomplete", dir, prefix));
      return;
    end
    for (int v = first; v < first + count; v++) begin
      origin = int'(vector_verdict[v][VERDICT_ORIGIN_LSB+:VERDICT_ORIGIN_W]);
      if (origin >= first) begin
        fail_check($sformatf("extra vector %0d names vector %0d as its origin", v, origin));
        return;
      end
      for (int b = 0; b < BLOCK_WORDS; b++) begin
        data[b*`TRO_BEAT_W+:`TRO_BEAT_W] = vector_word[v*BLOCK_WORDS+b][`TRO_BEAT_W-1:0];
        vector_sent[v*BLOCK_WORDS+b] = vector_sent[origin*BLOCK_WORDS+b];
      end
      if (!vector_by_key.exists(block_key(data))) vector_by_key[block_key(data)] = v;
    end
    vector_count = first + count;
  endtask

  function automatic bit escalation_open(input int index);
    return !esc_dropped[index] && !esc_done[index];
  endfunction

  // Oldest escalation that still waits for an answer
  function automatic int request_candidate();
    for (int i = esc_head; i != esc_tail; i = (i + 1) % ESC_RING)
    if (escalation_open(
            i
        ) && !esc_granted[i] && !esc_refused[i] && !esc_withdrawn[i] && !esc_aborted[i])
      return i;
    return -1;
  endfunction

  function automatic logic [`TRO_ESC_TAG_W-1:0] escalation_tag(input int index);
    logic [`TRO_ESC_TAG_W-1:0] tag;
    tag = '0;
    tag[`TRO_ESC_TAG_W-1] = esc_epoch[index];
    tag[`TRO_ARRIVAL_W-1:0] = esc_arrival[index][`TRO_ARRIVAL_W-1:0];
    return tag;
  endfunction

  // A slot can only be reused once HOLD_SLOTS later blocks have started
  function automatic bit slot_reusable(input int index);
    return start_ordinal - esc_start[index] >= HOLD_SLOTS;
  endfunction

  task automatic retire_escalations();
    while (esc_head != esc_tail && !escalation_open(esc_head)) esc_head = (esc_head + 1) % ESC_RING;
  endtask

  task automatic clear_state();
    in_beats = 0;
    arrival_count = 0;
    out_beats = 0;
    pend_vector.delete();
    pend_arrival.delete();
    pend_epoch.delete();
    pend_cycle.delete();
    pend_start.delete();
    pend_words.delete();
    copy_queue.delete();
    esc_head = 0;
    esc_tail = 0;
  endtask

  // Every escalation must have ended by the end of the test
  task automatic final_check();
    if (pend_vector.size() != 0)
      fail_check($sformatf("%0d completed blocks never got a verdict", pend_vector.size()));
    else pass_check();
    retire_escalations();
    if (esc_head != esc_tail)
      fail_check($sformatf("escalation of arrival %0d never ended", esc_arrival[esc_head]));
    else pass_check();
    if (in_beats != 0) fail_check($sformatf("test ended %0d beats into a block", in_beats));
    else pass_check();
  endtask

  always @(posedge clk) begin : monitor
    bit in_reset;
    int index;
    int vector;
    logic [63:0] key;
    logic [`TRO_FRAME_BEAT_W-1:0] expected_frame;
    int latency;
    bit answered;
    int req_index_now;

    cycle++;
    in_reset = !rst_n || restart;

    // Reset and restart
    if (in_reset) begin
      if (m_frame_valid || m_verdict_valid || m_esc_req || m_esc_valid || esc_drop_valid)
        fail_check("output valid while in reset or restart");
      else pass_check();
      if (!in_reset_prev && rst_n && copy_queue.size() != 0) begin
        restart_copy_open = 1'b1;
      end
      if (m_esc_abort && restart_copy_open) begin
        restart_copy_open = 1'b0;
        restart_copy_aborts++;
        pass_check();
      end
      if (!rst_n) restart_copy_open = 1'b0;
      clear_state();
      restart_abort_deadline = cycle + 2;
      req_prev = 1'b0;
      answer_prev = 1'b0;
      esc_valid_prev = 1'b0;
      esc_abort_prev = 1'b0;
      in_reset_prev = 1'b1;
    end else begin
      in_reset_prev = 1'b0;

      // Restart abort of a copy in progress
      if (restart_copy_open) begin
        if (m_esc_abort) begin
          restart_copy_open = 1'b0;
          restart_copy_aborts++;
          pass_check();
        end else if (cycle > restart_abort_deadline) begin
          restart_copy_open = 1'b0;
          fail_check("restart during a copy gave no m_esc_abort");
        end
      end

      // Input blocks
      if (s_blk_abort) begin
        if (s_blk_valid) fail_check("s_blk_abort in a cycle with a beat");
        if (in_beats != 0) blocks_aborted++;
        in_beats = 0;
      end
      if (s_blk_valid) begin
        if (int'(s_blk_beat) != in_beats) begin
          fail_check($sformatf("s_blk_beat %0d where %0d was due", s_blk_beat, in_beats));
          in_beats = 0;
        end else begin
          if (in_beats == 0) begin
            in_epoch = epoch;
            in_start_ordinal = start_ordinal;
            start_ordinal++;
          end
          in_words[in_beats*`TRO_HOLD_W+:`TRO_HOLD_W] = {s_blk_rel, s_blk_data};
          in_beats++;
          if (in_beats == BLOCK_WORDS) begin
            in_beats = 0;
            key = block_key(hold_data(in_words));
            vector = vector_by_key.exists(key) ? vector_by_key[key] : -1;
            if (vector < 0) begin
              unknown_blocks++;
              if (!unknown_blocks_allowed) fail_check("completed block is not in the vector set");
            end
            pend_vector.push_back(vector);
            pend_arrival.push_back(arrival_count % ARRIVAL_MOD);
            pend_epoch.push_back(in_epoch);
            pend_cycle.push_back(cycle);
            pend_start.push_back(in_start_ordinal);
            pend_words.push_back(in_words);
            arrival_count++;
          end
        end
      end

      // Frame beats
      if (m_frame_valid) begin
        if (pend_vector.size() == 0) begin
          fail_check("frame beat with no completed block");
        end else begin
          if (int'(m_frame_beat) != out_beats)
            fail_check($sformatf("frame beat %0d where %0d was due", m_frame_beat, out_beats));
          else pass_check();
          if (out_beats != 0 && last_frame_cycle != cycle - 1)
            fail_check("frame beats not on consecutive cycles");
          vector = pend_vector[0];
          if (vector >= 0) begin
            expected_frame = vector_frame[vector*BLOCK_WORDS+out_beats];
            if (m_frame_data !== expected_frame)
              fail_check($sformatf(
                         "frame beat %0d of arrival %0d (vector %0d kind %0d) differs from the model",
                         out_beats,
                         pend_arrival[0],
                         vector,
                         kind_of(
                             vector
                         )
                         ));
            else pass_check();
            if (check_sent && vector_verdict[vector][VERDICT_OK_BIT]) begin
              sent_compares++;
              if (m_frame_data[`TRO_FRAME_BEAT_W-1:0] !== vector_sent[vector*BLOCK_WORDS+out_beats])
                fail_check($sformatf("ok frame beat %0d differs from the frame sent", out_beats));
              else pass_check();
            end
          end
          last_frame_cycle = cycle;
          out_beats = (out_beats + 1) % BLOCK_WORDS;
        end
      end

      // Verdicts
      if (m_verdict_valid) begin
        verdicts++;
        if (!(m_frame_valid && int'(m_frame_beat) == BLOCK_WORDS - 1))
          fail_check("verdict without frame beat 7");
        if (m_verdict_ok == m_verdict_escalate) fail_check("verdict ok and escalate not exclusive");
        else pass_check();
        if (pend_vector.size() == 0) begin
          fail_check("verdict with no completed block");
        end else begin
          vector  = pend_vector[0];
          latency = cycle - pend_cycle[0];
          if (latency > latency_max_seen) latency_max_seen = latency;
          if (latency > LATENCY_MAX)
            fail_check($sformatf("verdict latency %0d over %0d", latency, LATENCY_MAX));
          else pass_check();
          if (latency_fixed < 0) latency_fixed = latency;
          else if (latency != latency_fixed)
            fail_check($sformatf("verdict latency %0d, earlier %0d", latency, latency_fixed));
          else pass_check();
          if (int'(m_verdict_arrival) != pend_arrival[0])
            fail_check($sformatf("arrival %0d, expected %0d", m_verdict_arrival, pend_arrival[0]));
          else pass_check();
          if (vector >= 0) begin
            kind_seen[kind_of(vector)]++;
            if (m_verdict_ok !== vector_verdict[vector][VERDICT_OK_BIT])
              fail_check($sformatf(
                         "arrival %0d (vector %0d kind %0d): ok %0b, model says %0b",
                         pend_arrival[0],
                         vector,
                         kind_of(
                             vector
                         ),
                         m_verdict_ok,
                         vector_verdict[vector][VERDICT_OK_BIT]
                         ));
            else pass_check();
            if (m_verdict_corrected !== vector_verdict[vector][VERDICT_CORRECTED_LSB+:8])
              fail_check($sformatf(
                         "arrival %0d (vector %0d kind %0d): corrected %0d, model says %0d",
                         pend_arrival[0],
                         vector,
                         kind_of(
                             vector
                         ),
                         m_verdict_corrected,
                         vector_verdict[vector][VERDICT_CORRECTED_LSB+:8]
                         ));
            else pass_check();
          end
          if (m_verdict_ok) verdicts_ok++;
          if (m_verdict_escalate) begin
            verdicts_escalate++;
            if (((esc_tail + 1) % ESC_RING) == esc_head) fail_check("escalation ring overflow");
            esc_arrival[esc_tail] = pend_arrival[0];
            esc_epoch[esc_tail] = pend_epoch[0];
            esc_start[esc_tail] = pend_start[0];
            esc_words[esc_tail] = pend_words[0];
            esc_granted[esc_tail] = 1'b0;
            esc_refused[esc_tail] = 1'b0;
            esc_withdrawn[esc_tail] = 1'b0;
            esc_aborted[esc_tail] = 1'b0;
            esc_dropped[esc_tail] = 1'b0;
            esc_done[esc_tail] = 1'b0;
            esc_copied[esc_tail] = 0;
            esc_drop_due[esc_tail] = 0;
            esc_tail = (esc_tail + 1) % ESC_RING;
          end
          void'(pend_vector.pop_front());
          void'(pend_arrival.pop_front());
          void'(pend_epoch.pop_front());
          void'(pend_cycle.pop_front());
          void'(pend_start.pop_front());
          void'(pend_words.pop_front());
        end
      end else if (m_frame_valid && int'(m_frame_beat) == BLOCK_WORDS - 1) begin
        fail_check("frame beat 7 without a verdict");
      end

      // Verdict overdue
      if (pend_vector.size() != 0 && cycle - pend_cycle[0] > LATENCY_MAX && out_beats == 0) begin
        fail_check($sformatf(
                   "no verdict for arrival %0d after %0d cycles", pend_arrival[0], LATENCY_MAX));
        void'(pend_vector.pop_front());
        void'(pend_arrival.pop_front());
        void'(pend_epoch.pop_front());
        void'(pend_cycle.pop_front());
        void'(pend_start.pop_front());
        void'(pend_words.pop_front());
      end

      // Escalation request
      answered = 1'b0;
      req_index_now = -1;
      if (m_esc_req) begin
        index = request_candidate();
        req_index_now = index;
        if (index < 0) begin
          fail_check($sformatf("m_esc_req with tag %02h and no escalation waiting", m_esc_tag));
        end else begin
          if (m_esc_tag !== escalation_tag(index))
            fail_check($sformatf(
                       "m_esc_tag %02h, oldest waiting escalation has %02h",
                       m_esc_tag,
                       escalation_tag(
                           index
                       )
                       ));
          else pass_check();
          if (req_prev && !answer_prev) begin
            esc_request_waits++;
            if (m_esc_tag !== tag_prev) fail_check("m_esc_tag changed while the request waited");
            else pass_check();
          end
          if (m_esc_grant) begin
            answered = 1'b1;
            esc_grants++;
            if (!req_prev || answer_prev) esc_same_cycle_answers++;
            esc_granted[index] = 1'b1;
            copy_queue.push_back(index);
          end else if (m_esc_refuse) begin
            answered = 1'b1;
            esc_refusals++;
            if (!req_prev || answer_prev) esc_same_cycle_answers++;
            esc_refused[index]  = 1'b1;
            esc_drop_due[index] = cycle + DROP_WINDOW;
          end
        end
        if (m_esc_grant && m_esc_refuse) fail_check("grant and refuse in one cycle");
      end else if (req_prev && !answer_prev) begin
        // Withdrawal without an answer. The drop pulse may already have come.
        index = req_index_prev;
        if (index >= 0 && escalation_open(index) && !esc_withdrawn[index]) begin
          esc_withdrawals++;
          esc_withdrawn[index] = 1'b1;
          esc_drop_due[index]  = cycle + DROP_WINDOW;
          if (!slot_reusable(index))
            fail_check(
                $sformatf(
                "request of arrival %0d withdrawn while its slot was safe", esc_arrival[index]));
          else pass_check();
        end
      end

      // A stalled copy word stays put until ready, unless the copy is aborted
      if (esc_valid_prev && !esc_ready_prev && !m_esc_abort && !esc_abort_prev) begin
        esc_stall_checks++;
        if (!m_esc_valid) fail_check("m_esc_valid fell before m_esc_ready");
        else if (m_esc_beat !== esc_beat_prev || m_esc_data !== esc_data_prev)
          fail_check($sformatf("hold word %0d changed before m_esc_ready", esc_beat_prev));
        else pass_check();
      end

      // Hold copy
      if (m_esc_valid && m_esc_ready) begin
        if (copy_queue.size() == 0) begin
          fail_check("m_esc_valid with no granted copy");
        end else begin
          index = copy_queue[0];
          if (int'(m_esc_beat) != esc_copied[index])
            fail_check($sformatf("m_esc_beat %0d where %0d was due", m_esc_beat, esc_copied[index]
                       ));
          else pass_check();
          if (m_esc_data !== esc_words[index][esc_copied[index]*`TRO_HOLD_W+:`TRO_HOLD_W])
            fail_check($sformatf(
                       "hold word %0d of arrival %0d differs from the input",
                       esc_copied[index],
                       esc_arrival[index]
                       ));
          else pass_check();
          esc_copied[index]++;
          if (esc_copied[index] == BLOCK_WORDS) begin
            esc_done[index] = 1'b1;
            esc_copies++;
            void'(copy_queue.pop_front());
          end
        end
      end else if (m_esc_valid) begin
        esc_backpressure++;
        if (copy_queue.size() == 0) fail_check("m_esc_valid with no granted copy");
      end
      if (m_esc_abort) begin
        if (copy_queue.size() == 0) begin
          fail_check("m_esc_abort with no copy in progress");
        end else begin
          index = copy_queue[0];
          esc_copy_aborts++;
          esc_aborted[index]  = 1'b1;
          esc_drop_due[index] = cycle + DROP_WINDOW;
          if (!slot_reusable(index))
            fail_check($sformatf(
                       "copy of arrival %0d aborted while its slot was safe", esc_arrival[index]));
          else pass_check();
          void'(copy_queue.pop_front());
        end
      end

      // Dropped escalations
      if (esc_drop_valid) begin
        index = -1;
        for (int i = esc_head; i != esc_tail; i = (i + 1) % ESC_RING)
        if (index < 0 && escalation_open(
                i
            ) && !esc_granted[i] && esc_arrival[i] == int'(esc_drop_arrival))
          index = i;
        for (int i = esc_head; i != esc_tail; i = (i + 1) % ESC_RING)
        if (index < 0 && escalation_open(
                i
            ) && esc_aborted[i] && esc_arrival[i] == int'(esc_drop_arrival))
          index = i;
        if (index < 0) begin
          fail_check($sformatf(
                     "esc_drop for arrival %0d, which has no open escalation", esc_drop_arrival));
        end else begin
          esc_drops++;
          if (!esc_refused[index] && !esc_aborted[index] && !slot_reusable(index))
            fail_check($sformatf("arrival %0d dropped while its slot was safe", esc_arrival[index]
                       ));
          else pass_check();
          if (!esc_refused[index] && !esc_aborted[index] && !esc_withdrawn[index]) begin
            // Dropped before it was offered; it must not be offered later
            esc_withdrawn[index] = 1'b1;
          end
          esc_dropped[index] = 1'b1;
        end
      end

      // Drop pulses that never came
      for (int i = esc_head; i != esc_tail; i = (i + 1) % ESC_RING)
      if (escalation_open(
              i
          ) && (esc_refused[i] || esc_withdrawn[i] || esc_aborted[i]) &&
              cycle > esc_drop_due[i]) begin
        fail_check($sformatf("no esc_drop for arrival %0d", esc_arrival[i]));
        esc_dropped[i] = 1'b1;
      end
      retire_escalations();

      esc_valid_prev = m_esc_valid;
      esc_ready_prev = m_esc_ready;
      esc_abort_prev = m_esc_abort;
      esc_beat_prev = m_esc_beat;
      esc_data_prev = m_esc_data;
      req_prev = m_esc_req;
      req_index_prev = req_index_now;
      tag_prev = m_esc_tag;
      answer_prev = answered;
    end
  end

endmodule

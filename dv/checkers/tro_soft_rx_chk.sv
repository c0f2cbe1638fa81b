`include "tro_defs.vh"

// Assertions of the soft flit check: frames taken whole, the beat register,
// the store write port, and exactly one event per result in order
module tro_soft_rx_chk #(
    parameter int PATHS    = 8,
    parameter int BUNDLES  = 4,
    parameter int DECODERS = 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                   BUNDLES-1:0] bundle_running,
    input logic [                   BUNDLES-1:0] bundle_init,
    input logic [                   BUNDLES-1:0] bundle_flush,
    input logic [                  DECODERS-1:0] s_out_valid,
    input logic [                  DECODERS-1:0] s_out_ready,
    input logic [  DECODERS*`TRO_BEAT_IDX_W-1:0] s_out_beat,
    input logic [DECODERS*`TRO_FRAME_BEAT_W-1:0] s_out_data,
    input logic [  DECODERS*`TRO_SOFT_TAG_W-1:0] s_out_tag,
    input logic [                  DECODERS-1:0] s_out_ok,
    input logic                                  m_wr_req,
    input logic                                  m_wr_grant,
    input logic [            `TRO_SLOT_ID_W-1:0] m_wr_slot,
    input logic                                  m_wr_valid,
    input logic [               `TRO_BEAT_W-1:0] m_wr_data,
    input logic                                  m_commit_valid,
    input logic                                  m_commit_keep,
    input logic [            `TRO_SLOT_ID_W-1:0] m_commit_slot,
    input logic [             `TRO_COMMIT_W-1:0] m_commit_desc,
    input logic                                  m_commit_done,
    input logic [            `TRO_OUTCOME_W-1:0] m_commit_outcome,
    input logic [                     PATHS-1:0] event_valid,
    input logic [         `TRO_SOFT_EVENT_W-1:0] event_data,
    input logic [                     PATHS-1:0] stat_crc_error,
    input logic [                     PATHS-1:0] stat_flit_rx,
    input logic [                     PATHS-1:0] stat_soft_ok,
    input logic [                     PATHS-1:0] stat_soft_fail,
    input logic [                     PATHS-1:0] stat_discard,

    // Beat register and result entries inside the check
    input logic                         beat_valid,
    input logic [  `TRO_BEAT_IDX_W-1:0] beat_index,
    input logic [`TRO_FRAME_BEAT_W-1:0] beat_data,
    input logic [                  1:0] beat_write,
    input logic [                  2:0] beat_word,
    input logic [                  1:0] entry_busy,
    input logic [                  1:0] entry_checked,
    input logic [                  1:0] read_enable
);

  localparam int BEATS = `TRO_FRAME_BEATS;
  localparam int FRAME_BEAT_W = `TRO_FRAME_BEAT_W;
  localparam int TAG_W = `TRO_SOFT_TAG_W;
  localparam int BEAT_W = `TRO_BEAT_IDX_W;
  localparam int WORDS = `TRO_STORE_BEATS;
  localparam int RESULTS = 2;
  // Cycles from a result's beat 7 to its store request or event, at least
  localparam longint RESULT_LATENCY = 5;

  typedef struct {
    logic [TAG_W-1:0] tag;
    bit ok;
    logic [BEATS*FRAME_BEAT_W-1:0] frame;
    longint last_cycle;
  } result_t;

  result_t results[$];
  result_t open_result;
  int open_source;
  int next_beat;
  int write_words;
  int words_left;
  bit granted;
  bit outcome_seen;
  logic [`TRO_OUTCOME_W-1:0] outcome;
  logic [`TRO_SLOT_ID_W-1:0] grant_slot;
  logic [BUNDLES-1:0] running_before;
  logic [BUNDLES-1:0] steady_before;
  logic [BUNDLES-1:0] steady;
  logic [BUNDLES-1:0] pulse_before;
  bit expect_keep;
  bit tracking;
  bit window_spoiled;
  bit request_before;
  int bundle;
  logic [DECODERS-1:0] take;
  logic [BEAT_W-1:0] taken_beat;
  logic [FRAME_BEAT_W-1:0] taken_data;
  longint cycle;

  assign take = s_out_valid & s_out_ready;

  always_comb begin
    taken_beat = '0;
    taken_data = '0;
    for (int d = 0; d < DECODERS; d++) begin
      if (take[d]) begin
        taken_beat = s_out_beat[d*BEAT_W+:BEAT_W];
        taken_data = s_out_data[d*FRAME_BEAT_W+:FRAME_BEAT_W];
      end
    end
  end

  always @(posedge clk) begin
    steady = running_before & ~bundle_init & ~bundle_flush;
    cycle++;
    if (!rst_n) begin
      results.delete();
      open_source = -1;
      next_beat = 0;
      write_words = 0;
      words_left = 0;
      granted = 0;
      outcome_seen = 0;
      expect_keep = 0;
      tracking = 0;
      window_spoiled = 0;
      bundle = 0;
    end else begin
      // Keep tracking. A flit is kept only if its bundle ran, one cycle
      // late, with no initialization or timeout pulse from the cycle before
      // its first request to the cycle the store took its commit. The bundle
      // is taken at the request, because the commit port shows the next
      // result's bundle once the commit is done.
      if (m_wr_req && !request_before) begin
        bundle = int'(m_commit_desc[`TRO_COMMIT_BUNDLE]);
        expect_keep = steady_before[bundle];
        window_spoiled = pulse_before[bundle];
        tracking = 1;
      end
      if (tracking && !m_commit_done) begin
        expect_keep = expect_keep && steady[bundle];
        if (bundle_init[bundle] || bundle_flush[bundle]) window_spoiled = 1;
      end
      if (m_commit_valid) begin
        a_commit_bundle_held :
        assert (int'(m_commit_desc[`TRO_COMMIT_BUNDLE]) == bundle)
        else
          $error(
              "tro_soft_rx: commit for bundle %0d, request for bundle %0d",
              m_commit_desc[`TRO_COMMIT_BUNDLE],
              bundle
          );
      end
      if (m_commit_valid && !m_commit_done) begin
        a_commit_keep_window :
        assert (m_commit_keep == expect_keep)
        else
          $error(
              "tro_soft_rx: commit keep %0d for bundle %0d, expected %0d from the request on",
              m_commit_keep,
              bundle,
              expect_keep
          );
        a_commit_spoiled_dropped :
        assert (!(window_spoiled && m_commit_keep))
        else
          $error(
              "tro_soft_rx: flit of bundle %0d kept after an initialization or timeout in its window",
              bundle
          );
      end

      // Frame beats, one decoder at a time and in order
      for (int d = 0; d < DECODERS; d++) begin
        if (take[d]) begin
          int beat;
          beat = int'(s_out_beat[d*BEAT_W+:BEAT_W]);
          if (open_source < 0) begin
            a_frame_starts :
            assert (beat == 0)
            else $error("tro_soft_rx: frame from decoder %0d starts at beat %0d", d, beat);
            open_source = d;
            open_result.tag = s_out_tag[d*TAG_W+:TAG_W];
            open_result.ok = s_out_ok[d];
            next_beat = 0;
          end
          a_frame_source :
          assert (open_source == d)
          else $error("tro_soft_rx: beat from decoder %0d inside a frame of %0d", d, open_source);
          a_frame_order :
          assert (beat == next_beat)
          else $error("tro_soft_rx: beat %0d taken, %0d expected", beat, next_beat);
          open_result.frame[beat*FRAME_BEAT_W+:FRAME_BEAT_W] = s_out_data[d*FRAME_BEAT_W+:FRAME_BEAT_W];
          next_beat++;
          if (beat == BEATS - 1) begin
            open_result.last_cycle = cycle;
            results.push_back(open_result);
            open_source = -1;
          end
        end
      end

      a_results_bound :
      assert (results.size() <= RESULTS)
      else $error("tro_soft_rx: %0d results held", results.size());

      // Store write port
      if (m_wr_valid) begin
        a_write_expected :
        assert (words_left > 0 && results.size() > 0)
        else $error("tro_soft_rx: store word outside a granted write");
        if (results.size() > 0) begin
          a_write_data :
          assert (m_wr_data == results[0].frame[`TRO_PAYLOAD_LSB+write_words*`TRO_BEAT_W+:`TRO_BEAT_W])
          else $error("tro_soft_rx: store word %0d differs from the frame", write_words);
          a_write_head :
          assert (results[0].ok)
          else $error("tro_soft_rx: failed decode written to the store");
        end
        write_words++;
        words_left--;
      end else begin
        a_write_steady :
        assert (words_left == 0)
        else $error("tro_soft_rx: gap in the store words");
      end
      if (m_wr_req && !request_before && results.size() > 0) begin
        a_request_latency :
        assert (cycle - results[0].last_cycle >= RESULT_LATENCY)
        else
          $error(
              "tro_soft_rx: store request %0d cycles after the result's last beat",
              cycle - results[0].last_cycle
          );
      end
      if (m_wr_grant && m_wr_req) begin
        granted = 1;
        grant_slot = m_wr_slot;
        write_words = 0;
        words_left = WORDS;
      end
      if (m_commit_valid) begin
        a_commit_granted :
        assert (granted && m_commit_slot == grant_slot)
        else $error("tro_soft_rx: commit without its grant or slot");
      end
      if (m_commit_valid && m_commit_done) begin
        a_commit_keep_taken :
        assert (m_commit_keep == expect_keep)
        else $error("tro_soft_rx: keep %0d shown with done, %0d taken", m_commit_keep, expect_keep);
        outcome_seen = 1;
        outcome = m_commit_outcome;
        tracking = 0;
      end

      // Events, one per result in order
      if (|event_valid) begin
        a_event_result :
        assert (results.size() > 0)
        else $error("tro_soft_rx: event without a result");
        if (results.size() > 0) begin
          result_t head;
          head = results[0];
          a_event_latency :
          assert (cycle - head.last_cycle >= RESULT_LATENCY)
          else
            $error(
                "tro_soft_rx: event %0d cycles after the result's last beat",
                cycle - head.last_cycle
            );
          a_event_path :
          assert (event_valid == PATHS'(1) << head.tag[TAG_W-1-:3])
          else
            $error(
                "tro_soft_rx: event to %b, result of path %0d", event_valid, head.tag[TAG_W-1-:3]
            );
          a_event_arrival :
          assert (event_data[`TRO_SOFT_ARRIVAL] == head.tag[`TRO_ARRIVAL_W-1:0])
          else
            $error(
                "tro_soft_rx: event arrival %0d, result %0d",
                event_data[`TRO_SOFT_ARRIVAL],
                head.tag[`TRO_ARRIVAL_W-1:0]
            );
          a_event_ok :
          assert (event_data[`TRO_SOFT_OK] == head.ok)
          else $error("tro_soft_rx: event OK %0d, decoder %0d", event_data[`TRO_SOFT_OK], head.ok);
          a_event_after_outcome :
          assert (!event_data[`TRO_SOFT_DATA] ||
                  (outcome_seen && expect_keep && outcome != `TRO_OUTCOME_BEYOND &&
                   words_left == 0 && write_words == WORDS))
          else $error("tro_soft_rx: data event before its store outcome");
          a_event_data_psn :
          assert (!event_data[`TRO_SOFT_DATA] ||
                  event_data[`TRO_SOFT_PSN] == head.frame[`TRO_HDR_PSN] &&
                  event_data[`TRO_SOFT_EPOCH] == head.frame[`TRO_HDR_EPOCH])
          else $error("tro_soft_rx: event PSN or epoch differs from the header");
          a_stored_has_event_data :
          assert (!(granted && outcome_seen && expect_keep && outcome != `TRO_OUTCOME_BEYOND) ||
                  event_data[`TRO_SOFT_DATA])
          else $error("tro_soft_rx: stored flit without DATA in its event");
          a_dropped_counted :
          assert (!(granted && !expect_keep) || stat_discard == event_valid)
          else $error("tro_soft_rx: flit dropped in its store window and not counted");
          a_counted_dropped :
          assert (!(|stat_discard) || !(granted && expect_keep))
          else $error("tro_soft_rx: kept flit counted as a discard");
          results.pop_front();
        end
        granted = 0;
        outcome_seen = 0;
        write_words = 0;
        tracking = 0;
        window_spoiled = 0;
      end
    end
    running_before = rst_n ? bundle_running : '0;
    steady_before  = rst_n ? steady : '0;
    pulse_before   = rst_n ? bundle_init | bundle_flush : '0;
    request_before = rst_n && m_wr_req;
  end

  // Beat register: every taken beat, and nothing else, reaches the CRC and
  // the payload buffer from a flop one cycle later
  a_beat_after_take :
  assert property (@(posedge clk) rst_n |=> beat_valid == $past(|take))
  else $error("tro_soft_rx: beat register out of step with the decoder handshake");

  a_beat_reset :
  assert property (@(posedge clk) !rst_n |=> !beat_valid && beat_write == '0)
  else $error("tro_soft_rx: beat register valid after a reset cycle");

  a_beat_holds_take :
  assert property (@(posedge clk) rst_n && (|take) |=> beat_index == $past(
      taken_beat
  ) && beat_data == $past(
      taken_data
  ))
  else $error("tro_soft_rx: beat register differs from the beat taken");

  a_write_from_beat :
  assert property (@(posedge clk) rst_n && (|beat_write) |-> $onehot(
      beat_write
  ) && beat_valid && beat_index != 0 && beat_index != BEAT_W'(BEATS - 1) &&
      beat_word == beat_index - 1'b1)
  else $error("tro_soft_rx: buffer write without a payload beat in the beat register");

  a_beat_written :
  assert property (@(posedge clk) rst_n && beat_valid && beat_index != 0 &&
      beat_index != BEAT_W'(BEATS - 1) |-> |beat_write)
  else $error("tro_soft_rx: payload beat %0d not written to a buffer", beat_index);

  for (genvar e = 0; e < RESULTS; e++) begin : g_entry
    a_write_open_entry :
    assert property (@(posedge clk) rst_n && beat_write[e] |-> entry_busy[e] && !entry_checked[e])
    else $error("tro_soft_rx: write into result entry %0d, which is free or checked", e);

    a_read_checked_entry :
    assert property (@(posedge clk) rst_n && read_enable[e] |-> entry_checked[e] && !beat_write[e])
    else $error("tro_soft_rx: read of result entry %0d before its check", e);
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(|s_out_ready) && !m_wr_req && !m_wr_valid &&
      !m_commit_valid && !(|event_valid))
  else $error("tro_soft_rx: transfer offered in reset");

  a_ready_one :
  assert property (@(posedge clk) rst_n |-> $onehot0(s_out_ready))
  else $error("tro_soft_rx: two decoders ready at once");

  a_event_one :
  assert property (@(posedge clk) rst_n |-> $onehot0(event_valid))
  else $error("tro_soft_rx: two events in one cycle");

  a_request_held :
  assert property (@(posedge clk) rst_n && m_wr_req && !m_wr_grant |=> !rst_n || m_wr_req)
  else $error("tro_soft_rx: store request dropped before its grant");

  a_request_ends :
  assert property (@(posedge clk) rst_n && m_wr_req && m_wr_grant |=> !rst_n || !m_wr_req)
  else $error("tro_soft_rx: store request held after its grant");

  a_words_follow_grant :
  assert property (@(posedge clk) rst_n && m_wr_req && m_wr_grant |=> !rst_n || m_wr_valid [* 6])
  else $error("tro_soft_rx: store words not in the six cycles after the grant");

  a_commit_held :
  assert property (@(posedge clk) rst_n && m_commit_valid && !m_commit_done |=> !rst_n ||
      (m_commit_valid && $stable(
      m_commit_slot
  )))
  else $error("tro_soft_rx: commit dropped before done");

  a_commit_once :
  assert property (@(posedge clk) rst_n && m_commit_valid && m_commit_done |=> !rst_n || !m_commit_valid)
  else $error("tro_soft_rx: commit held after done");

  a_stats_with_event :
  assert property (@(posedge clk) rst_n |-> (stat_soft_ok | stat_soft_fail) == event_valid &&
      (stat_soft_ok & stat_soft_fail) == '0 && (stat_crc_error & ~stat_soft_ok) == '0)
  else $error("tro_soft_rx: result counters out of step with the event");

  a_discard_with_event :
  assert property (@(posedge clk) rst_n && (|stat_discard) |-> stat_discard == event_valid &&
      !event_data[`TRO_SOFT_DATA])
  else $error("tro_soft_rx: discard counted without its event, or with DATA set");

  a_flit_rx_data :
  assert property (@(posedge clk) rst_n && (|stat_flit_rx) |-> stat_flit_rx == event_valid &&
      event_data[`TRO_SOFT_DATA])
  else $error("tro_soft_rx: flit counted without a data event");

endmodule

bind tro_soft_rx tro_soft_rx_chk #(
    .PATHS   (PATHS),
    .BUNDLES (BUNDLES),
    .DECODERS(DECODERS)
) u_tro_soft_rx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bundle_running  (bundle_running),
    .s_out_valid     (s_out_valid),
    .s_out_ready     (s_out_ready),
    .s_out_beat      (s_out_beat),
    .s_out_data      (s_out_data),
    .s_out_tag       (s_out_tag),
    .s_out_ok        (s_out_ok),
    .m_wr_req        (m_wr_req),
    .m_wr_grant      (m_wr_grant),
    .m_wr_slot       (m_wr_slot),
    .m_wr_valid      (m_wr_valid),
    .m_wr_data       (m_wr_data),
    .m_commit_valid  (m_commit_valid),
    .m_commit_keep   (m_commit_keep),
    .m_commit_slot   (m_commit_slot),
    .m_commit_desc   (m_commit_desc),
    .m_commit_done   (m_commit_done),
    .m_commit_outcome(m_commit_outcome),
    .event_valid     (event_valid),
    .event_data      (event_data),
    .stat_crc_error  (stat_crc_error),
    .stat_flit_rx    (stat_flit_rx),
    .stat_soft_ok    (stat_soft_ok),
    .stat_soft_fail  (stat_soft_fail),
    .stat_discard    (stat_discard),
    .bundle_init     (bundle_init),
    .bundle_flush    (bundle_flush),
    .beat_valid      (beat_valid_reg),
    .beat_index      (beat_index_reg),
    .beat_data       (beat_data_reg),
    .beat_write      (beat_write_reg),
    .beat_word       (beat_word_reg),
    .entry_busy      (busy_reg),
    .entry_checked   (checked_reg),
    .read_enable     (read_enable_reg)
);

`include "tro_defs.vh"

// Link transmit handshakes, read ports, copy, frame order, PSN order and CRC
module tro_link_tx_chk #(
    parameter int WRITE_COPIES     = 8,
    parameter int ST_COPIES        = 27,
    parameter int ST_ACTIVE_COPIES = 47,
    parameter int OUT_GROUPS       = 19,
    parameter int FRAME_COPIES     = 39
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         restart,
    input logic                         flush,
    input logic                         tx_enable,
    input logic                         s_desc_valid,
    input logic                         s_desc_ready,
    input logic [      `TRO_DESC_W-1:0] s_desc,
    input logic                         s_replay_valid,
    input logic                         s_replay_ready,
    input logic [       `TRO_REF_W-1:0] s_replay_ref,
    input logic [      `TRO_DESC_W-1:0] s_replay_desc,
    input logic                         m_rd_req,
    input logic [   `TRO_SLOT_ID_W-1:0] m_rd_slot,
    input logic                         m_rd_grant,
    input logic                         m_rd_valid,
    input logic [      `TRO_BEAT_W-1:0] m_rd_data,
    input logic                         m_rbus_req,
    input logic [       `TRO_REF_W-1:0] m_rbus_ref,
    input logic                         m_rbus_grant,
    input logic                         m_rbus_valid,
    input logic                         m_sent_valid,
    input logic                         m_sent_new,
    input logic [       `TRO_REF_W-1:0] m_sent_ref,
    input logic [      `TRO_DESC_W-1:0] m_sent_desc,
    input logic [       `TRO_PSN_W-1:0] next_psn,
    input logic [ `TRO_REPLAY_ID_W-1:0] free_entry,
    input logic                         m_copy_valid,
    input logic [ `TRO_REPLAY_ID_W-1:0] m_copy_entry,
    input logic [  `TRO_BEAT_IDX_W-1:0] m_copy_beat,
    input logic [      `TRO_BEAT_W-1:0] m_copy_data,
    input logic                         m_frame_valid,
    input logic                         m_frame_ready,
    input logic [  `TRO_BEAT_IDX_W-1:0] m_frame_beat,
    input logic [`TRO_FRAME_BEAT_W-1:0] m_frame_data,
    input logic                         stat_flit_tx,
    input logic                         store_fill,
    input logic                         replay_fill,
    input logic [                  1:0] store_owner,
    input logic [                  1:0] replay_owner,
    input logic                         data_start,
    input logic                         frame_start,

    // Register copies and their sources
    input logic                                    st_active,
    input logic                                    st_orphan,
    input logic [             `TRO_BEAT_IDX_W-1:0] st_word,
    input logic [            ST_ACTIVE_COPIES-1:0] st_active_copies,
    input logic [                   ST_COPIES-1:0] st_orphan_copies,
    input logic [   ST_COPIES*`TRO_BEAT_IDX_W-1:0] st_word_copies,
    input logic [                 ST_COPIES*2-1:0] st_owner_copies,
    input logic                                    rb_busy,
    input logic                                    rb_active,
    input logic                                    rb_orphan,
    input logic [             `TRO_BEAT_IDX_W-1:0] rb_word,
    input logic [                WRITE_COPIES-1:0] rb_active_copies,
    input logic [                WRITE_COPIES-1:0] rb_orphan_copies,
    input logic [WRITE_COPIES*`TRO_BEAT_IDX_W-1:0] rb_word_copies,
    input logic [              WRITE_COPIES*2-1:0] rb_owner_copies,
    input logic                                    out_valid,
    input logic                                    frame_active,
    input logic                                    frame_data,
    input logic [                             1:0] frame_buf,
    input logic [             `TRO_BEAT_IDX_W-1:0] frame_beat,
    input logic [                             1:0] send_ptr,
    input logic [                FRAME_COPIES-1:0] out_valid_copies,
    input logic [                FRAME_COPIES-1:0] frame_active_copies,
    input logic [                  OUT_GROUPS-1:0] frame_data_copies,
    input logic [                OUT_GROUPS*2-1:0] frame_buf_copies,
    input logic [  OUT_GROUPS*`TRO_BEAT_IDX_W-1:0] frame_beat_copies,
    input logic [                OUT_GROUPS*2-1:0] send_ptr_copies
);

  localparam int WORDS = `TRO_STORE_BEATS;
  localparam int BEAT_W = `TRO_FRAME_BEAT_W;
  localparam int LAST_BEAT = `TRO_FRAME_BEATS - 1;
  localparam int READ_DELAY = 2;
  localparam int PSN_QUEUE_MAX = 3;
  localparam logic [31:0] CRC_POLY = 32'hedb88320;
  localparam int PSN_LOW_LSB = `TRO_HDR_W + `TRO_PAYLOAD_W + 24;

  // Properties guard on sampled reset and restart rather than disable iff,
  // whose condition is not sampled and misses the cycle that ends a restart
  wire active = rst_n && !restart;
  wire sending = active && tx_enable;
  wire take_new = s_desc_valid && s_desc_ready;
  wire take_replay = s_replay_valid && s_replay_ready;
  wire frame_take = m_frame_valid && m_frame_ready;
  wire frame_first = frame_take && (m_frame_beat == '0);
  wire frame_last = frame_take && (int'(m_frame_beat) == int'(LAST_BEAT));

  // CRC-32 over frame bytes 0 to count-1, as zlib computes it
  function automatic logic [31:0] crc32_bytes(input logic [`TRO_FRAME_BITS-1:0] frame,
                                              input int count);
    logic [31:0] crc;
    crc = `TRO_CRC_INIT;
    for (int j = 0; j < count; j++) begin
      crc = crc ^ {24'b0, frame[8*j+:8]};
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ CRC_POLY : crc >> 1;
    end
    return ~crc;
  endfunction

  // Store read tracking: bit i of the schedule is a word due i cycles on
  localparam int SCHED_W = READ_DELAY + WORDS;
  localparam logic [SCHED_W-1:0] READ_WORDS = SCHED_W'({WORDS{1'b1}}) << (READ_DELAY - 1);
  logic [SCHED_W-1:0] rd_sched;
  logic [`TRO_BEAT_IDX_W-1:0] rd_word;
  int rbus_owed;
  wire rd_grant_taken = m_rd_req && m_rd_grant;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_sched  <= '0;
      rd_word   <= '0;
      rbus_owed <= 0;
    end else begin
      rd_sched <= (rd_sched >> 1) | (rd_grant_taken ? READ_WORDS : '0);
      if (m_rd_valid) rd_word <= (int'(rd_word) == WORDS - 1) ? '0 : rd_word + 1'b1;
      if (m_rbus_req && m_rbus_grant) rbus_owed <= WORDS;
      else if (m_rbus_valid && rbus_owed > 0) rbus_owed <= rbus_owed - 1;
    end
  end

  // PSNs taken and not yet on the line, and the frame being collected
  logic [`TRO_PSN_W-1:0] psn_queue[$];
  logic [`TRO_FRAME_BITS-1:0] frame_bits;
  logic crc_bad;
  logic psn_bad;
  logic credit_bad;
  logic psn_overflow;
  logic last_credit_vc;
  logic credit_seen;
  logic [`TRO_HDR_W-1:0] first_header;
  logic first_owed;
  logic [`TRO_FRAME_BITS-1:0] whole;

  // PSN the next data flit carries, one after the last data flit's, and
  // whether a frame follows a flush with no data frame started since
  logic line_known;
  logic [`TRO_PSN_W-1:0] line_psn;
  logic line_bad;
  logic after_flush;
  logic start_after_flush;
  logic frame_after_flush;
  logic low_bad;
  logic low_passed;
  always_ff @(posedge clk) begin
    crc_bad <= 1'b0;
    psn_bad <= 1'b0;
    credit_bad <= 1'b0;
    psn_overflow <= 1'b0;
    line_bad <= 1'b0;
    low_bad <= 1'b0;
    low_passed <= 1'b0;
    if (!sending) begin
      psn_queue.delete();
      credit_seen <= 1'b0;
      first_owed <= 1'b0;
      line_known <= 1'b0;
      after_flush <= 1'b0;
      start_after_flush <= 1'b0;
      frame_after_flush <= 1'b0;
    end else begin
      if (data_start) first_owed <= 1'b1;
      else if (frame_first) first_owed <= 1'b0;
      if (flush) after_flush <= 1'b1;
      else if (data_start) after_flush <= 1'b0;
      if (frame_start) start_after_flush <= after_flush;
      if (frame_first) begin
        first_header = m_frame_data[`TRO_HDR_W-1:0];
        line_bad <= line_known && (first_header[`TRO_HDR_PSN] != line_psn);
        line_known <= 1'b1;
        frame_after_flush <= start_after_flush;
        if (first_header[`TRO_HDR_KIND] == `TRO_KIND_DATA) begin
          psn_bad <= psn_queue.size() == 0 || psn_queue[0] != first_header[`TRO_HDR_PSN];
          if (psn_queue.size() > 0) void'(psn_queue.pop_front());
          line_psn <= first_header[`TRO_HDR_PSN] + 1'b1;
        end else begin
          psn_bad <= first_header[`TRO_HDR_PSN] !=
              ((psn_queue.size() > 0) ? psn_queue[0] : next_psn);
          line_psn <= first_header[`TRO_HDR_PSN];
        end
        credit_bad <= credit_seen && (first_header[`TRO_HDR_CREDIT_VC] == last_credit_vc);
        last_credit_vc <= first_header[`TRO_HDR_CREDIT_VC];
        credit_seen <= 1'b1;
      end
      if (m_sent_valid) begin
        psn_queue.push_back(next_psn);
        psn_overflow <= psn_queue.size() > PSN_QUEUE_MAX;
      end

      // A flush drops every flit not yet on the line. The PSN of a data frame
      // that has started stays until its first beat is taken.
      if (flush) begin
        while (psn_queue.size() > ((data_start || (first_owed && !frame_first)) ? 1 : 0)) begin
          void'(psn_queue.pop_back());
        end
      end
    end

    if (frame_take) begin
      if (int'(m_frame_beat) == int'(LAST_BEAT)) begin
        whole = frame_bits;
        whole[BEAT_W*LAST_BEAT+:`TRO_FRAME_LAST_BEAT_W] = m_frame_data[`TRO_FRAME_LAST_BEAT_W-1:0];
        crc_bad <= sending && crc32_bytes(whole, `TRO_CRC_COVER_BYTES) != whole[`TRO_CRC_LSB+:32];
        low_bad <= sending && frame_after_flush &&
            (whole[PSN_LOW_LSB+:`TRO_PSN_W] != whole[`TRO_HDR_PSN]);
        low_passed <= sending &&
            (int'(`TRO_PSN_W'(whole[`TRO_HDR_PSN] - whole[PSN_LOW_LSB+:`TRO_PSN_W])) >
             `TRO_PSN_WINDOW);
      end else begin
        frame_bits[BEAT_W*m_frame_beat+:BEAT_W] <= m_frame_data;
      end
    end
  end

  // Idle in reset and restart. Reads already raised run on through a
  // restart, so only reset silences them.
  a_quiet_in_restart :
  assert property (@(posedge clk)
      !sending |-> !m_frame_valid && !s_desc_ready && !s_replay_ready && !m_sent_valid && !stat_flit_tx);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_rd_req && !m_rbus_req && !m_copy_valid);

  // Taking flits
  a_take_one :
  assert property (@(posedge clk) active |-> !(take_new && take_replay));

  a_replay_first :
  assert property (@(posedge clk) active && s_replay_valid |-> !s_desc_ready);

  a_sent_with_take :
  assert property (@(posedge clk)
      active |-> (m_sent_valid == (take_new || take_replay)) && (m_sent_new == take_new));

  a_sent_new :
  assert property (@(posedge clk)
      active && take_new |-> m_sent_desc == s_desc && m_sent_ref[`TRO_REF_ENTRY] == free_entry);

  a_sent_replay :
  assert property (@(posedge clk)
      active && take_replay |-> m_sent_desc == s_replay_desc && m_sent_ref == s_replay_ref);

  a_take_enabled :
  assert property (@(posedge clk) active && (take_new || take_replay) |-> tx_enable);

  a_psn_queue_bound :
  assert property (@(posedge clk) rst_n |-> !psn_overflow);

  // Flit store read port
  a_rd_req_held :
  assert property (@(posedge clk) rst_n && m_rd_req && !m_rd_grant |=> !rst_n || m_rd_req);

  a_rd_slot_stable :
  assert property (@(posedge clk) rst_n && m_rd_req && !m_rd_grant |=> !rst_n || $stable(
      m_rd_slot
  ));

  a_rd_grant_requested :
  assert property (@(posedge clk) rst_n && m_rd_grant |-> m_rd_req);

  a_rd_no_overlap :
  assert property (@(posedge clk) rst_n && rd_grant_taken |-> ((rd_sched >> 1) & READ_WORDS) == '0);

  a_rd_word_timing :
  assert property (@(posedge clk) rst_n |-> m_rd_valid == rd_sched[0]);

  // Copy of every store word, also through a restart
  a_copy_follows_word :
  assert property (@(posedge clk)
      rst_n && m_rd_valid |=> !rst_n || (m_copy_valid && m_copy_beat == $past(
      rd_word
  ) && m_copy_data == $past(
      m_rd_data
  )));

  a_copy_only_words :
  assert property (@(posedge clk) rst_n && m_copy_valid |-> $past(m_rd_valid));

  a_copy_entry_stable :
  assert property (@(posedge clk)
      rst_n && m_copy_valid && int'(m_copy_beat) != WORDS - 1 ##1 rst_n && m_copy_valid |-> $stable(
      m_copy_entry
  ));

  // Replay data bus
  a_rbus_req_held :
  assert property (@(posedge clk) rst_n && m_rbus_req && !m_rbus_grant |=> !rst_n || m_rbus_req);

  a_rbus_ref_stable :
  assert property (@(posedge clk) rst_n && m_rbus_req && !m_rbus_grant |=> !rst_n || $stable(
      m_rbus_ref
  ));

  a_rbus_grant_requested :
  assert property (@(posedge clk) rst_n && m_rbus_grant |-> m_rbus_req);

  a_rbus_one_read :
  assert property (@(posedge clk) rst_n && m_rbus_req |-> rbus_owed == 0);

  a_rbus_word_owed :
  assert property (@(posedge clk) rst_n && m_rbus_valid |-> rbus_owed > 0);

  a_one_fill_per_buffer :
  assert property (@(posedge clk)
      rst_n && store_fill && replay_fill |-> store_owner != replay_owner);

  // Frame handshake and order
  a_frame_valid_held :
  assert property (@(posedge clk)
      sending && m_frame_valid && !m_frame_ready |=> !sending || m_frame_valid);

  a_frame_data_stable :
  assert property (@(posedge clk) sending && m_frame_valid && !m_frame_ready |=> !sending || ($stable(
      m_frame_beat
  ) && $stable(
      m_frame_data
  )));

  logic [`TRO_BEAT_IDX_W-1:0] expected_beat;
  always_ff @(posedge clk) begin
    if (!sending) expected_beat <= '0;
    else if (frame_take) expected_beat <= m_frame_beat + 1'b1;
  end

  a_frame_beat_order :
  assert property (@(posedge clk) sending && frame_take |-> m_frame_beat == expected_beat);

  a_frame_last_beat_narrow :
  assert property (@(posedge clk)
      sending && frame_last |-> m_frame_data[BEAT_W-1:`TRO_FRAME_LAST_BEAT_W] == '0);

  // Beats of a frame follow each other, and frames follow each other while
  // the transmitter is on. The store delivers its words without gaps, so a
  // frame never waits for its payload once it has started.
  a_frame_no_gap :
  assert property (@(posedge clk) sending && frame_take && !frame_last |=> !sending || m_frame_valid);

  a_frames_back_to_back :
  assert property (@(posedge clk) sending && frame_last ##1 sending |-> m_frame_valid);

  a_frame_kind :
  assert property (@(posedge clk)
      sending && frame_first |-> m_frame_data[`TRO_HDR_KIND] inside {`TRO_KIND_DATA, `TRO_KIND_CONTROL});

  // Flit counter pulses as a data flit's first beat is first offered
  wire first_offered = m_frame_valid && (m_frame_beat == '0);
  wire data_offered = first_offered && (m_frame_data[`TRO_HDR_KIND] == `TRO_KIND_DATA);

  a_flit_count :
  assert property (@(posedge clk) sending && stat_flit_tx |-> data_offered);

  a_flit_counted :
  assert property (@(posedge clk)
      sending && !(m_frame_valid && !m_frame_ready) ##1 sending && data_offered |-> stat_flit_tx);

  // Content
  a_frame_crc :
  assert property (@(posedge clk) rst_n |-> !crc_bad);

  a_psn_order :
  assert property (@(posedge clk) rst_n |-> !psn_bad);

  // Data flits carry consecutive PSNs, also across a flush, whose dropped
  // flits' PSNs are used again, and a control flit names the next of them
  a_psn_line :
  assert property (@(posedge clk) rst_n |-> !line_bad);

  // From a flush up to the first data frame after it, every frame that starts
  // shows PSN_LOW equal to its PSN
  a_flush_psn_low :
  assert property (@(posedge clk) rst_n |-> !low_bad);

  // No frame shows a PSN_LOW past its own PSN, so the partner's base never
  // passes a PSN that the path still sends or has named
  a_psn_low_line :
  assert property (@(posedge clk) rst_n |-> !low_passed);

  // Nothing taken before a flush goes on the line after it, apart from the
  // data frame that had started by the flush cycle
  logic flush_seen;
  logic dropped_held;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_seen   <= 1'b0;
      dropped_held <= 1'b0;
    end else begin
      flush_seen <= flush;
      if (take_new || take_replay) dropped_held <= 1'b0;
      else if (flush_seen) dropped_held <= 1'b1;
    end
  end

  a_flush_drops :
  assert property (@(posedge clk) sending && dropped_held |-> !stat_flit_tx);

  a_flush_no_take :
  assert property (@(posedge clk) active && flush |-> !take_new && !take_replay);

  a_credit_alternates :
  assert property (@(posedge clk) rst_n |-> !credit_bad);

  // Register copies equal their sources. The owner of a read is only loaded
  // with the read, so its copies are compared while the read is on.
  a_store_read_copies :
  assert property (@(posedge clk) rst_n |-> st_active_copies == {ST_ACTIVE_COPIES{st_active}} &&
      st_orphan_copies == {ST_COPIES{st_orphan}} && st_word_copies == {ST_COPIES{st_word}});

  a_store_owner_copies :
  assert property (@(posedge clk) rst_n && st_active |-> st_owner_copies == {ST_COPIES{store_owner}});

  a_replay_read_copies :
  assert property (@(posedge clk) rst_n |-> rb_active_copies == {WRITE_COPIES{rb_active}} &&
      rb_orphan_copies == {WRITE_COPIES{rb_orphan}} && rb_word_copies == {WRITE_COPIES{rb_word}});

  a_replay_owner_copies :
  assert property (@(posedge clk)
      rst_n && rb_busy |-> rb_owner_copies == {WRITE_COPIES{replay_owner}});

  a_frame_copies :
  assert property (@(posedge clk) rst_n |-> out_valid_copies == {FRAME_COPIES{out_valid}} &&
      frame_active_copies == {FRAME_COPIES{frame_active}} &&
      frame_data_copies == {OUT_GROUPS{frame_data}} && frame_buf_copies == {OUT_GROUPS{frame_buf}} &&
      frame_beat_copies == {OUT_GROUPS{frame_beat}} && send_ptr_copies == {OUT_GROUPS{send_ptr}});

endmodule

bind tro_link_tx tro_link_tx_chk #(
    .WRITE_COPIES    (WRITE_COPIES),
    .ST_COPIES       (ST_COPIES),
    .ST_ACTIVE_COPIES(ST_ACTIVE_COPIES),
    .OUT_GROUPS      (OUT_GROUPS),
    .FRAME_COPIES    (FRAME_COPIES)
) u_tro_link_tx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .restart            (restart),
    .flush              (flush),
    .tx_enable          (tx_enable),
    .s_desc_valid       (s_desc_valid),
    .s_desc_ready       (s_desc_ready),
    .s_desc             (s_desc),
    .s_replay_valid     (s_replay_valid),
    .s_replay_ready     (s_replay_ready),
    .s_replay_ref       (s_replay_ref),
    .s_replay_desc      (s_replay_desc),
    .m_rd_req           (m_rd_req),
    .m_rd_slot          (m_rd_slot),
    .m_rd_grant         (m_rd_grant),
    .m_rd_valid         (m_rd_valid),
    .m_rd_data          (m_rd_data),
    .m_rbus_req         (m_rbus_req),
    .m_rbus_ref         (m_rbus_ref),
    .m_rbus_grant       (m_rbus_grant),
    .m_rbus_valid       (m_rbus_valid),
    .m_sent_valid       (m_sent_valid),
    .m_sent_new         (m_sent_new),
    .m_sent_ref         (m_sent_ref),
    .m_sent_desc        (m_sent_desc),
    .next_psn           (next_psn),
    .free_entry         (free_entry),
    .m_copy_valid       (m_copy_valid),
    .m_copy_entry       (m_copy_entry),
    .m_copy_beat        (m_copy_beat),
    .m_copy_data        (m_copy_data),
    .m_frame_valid      (m_frame_valid),
    .m_frame_ready      (m_frame_ready),
    .m_frame_beat       (m_frame_beat),
    .m_frame_data       (m_frame_data),
    .stat_flit_tx       (stat_flit_tx),
    .store_fill         (st_write),
    .replay_fill        (u_payload.rb_word && !u_payload.rb_orphan_reg),
    .store_owner        (st_owner_reg),
    .replay_owner       (u_payload.rb_owner_reg),
    .data_start         (start_data),
    .frame_start        (frame_start),
    .st_active          (st_active_reg),
    .st_orphan          (st_orphan_reg),
    .st_word            (st_word_reg),
    .st_active_copies   (st_active_copy_reg),
    .st_orphan_copies   (st_orphan_copy_reg),
    .st_word_copies     (st_word_copy_reg),
    .st_owner_copies    (st_owner_copy_reg),
    .rb_busy            (rb_busy),
    .rb_active          (u_payload.rb_active_reg),
    .rb_orphan          (u_payload.rb_orphan_reg),
    .rb_word            (u_payload.rb_word_reg),
    .rb_active_copies   (u_payload.rb_active_copy_reg),
    .rb_orphan_copies   (u_payload.rb_orphan_copy_reg),
    .rb_word_copies     (u_payload.rb_word_copy_reg),
    .rb_owner_copies    (u_payload.rb_owner_copy_reg),
    .out_valid          (out_valid_reg),
    .frame_active       (frame_active_reg),
    .frame_data         (frame_data_reg),
    .frame_buf          (frame_buf_reg),
    .frame_beat         (frame_beat_reg),
    .send_ptr           (send_ptr_reg),
    .out_valid_copies   (u_frame.out_valid_copy_reg),
    .frame_active_copies(u_frame.frame_active_copy_reg),
    .frame_data_copies  (u_frame.frame_data_copy_reg),
    .frame_buf_copies   (u_frame.frame_buf_copy_reg),
    .frame_beat_copies  (u_frame.frame_beat_copy_reg),
    .send_ptr_copies    (u_frame.send_ptr_copy_reg)
);

`include "tro_defs.vh"

module tro_link_rx (
    input wire clk,
    input wire rst_n,
    input wire restart,

    // Configuration and path state
    input wire [`TRO_BUNDLE_ID_W-1:0] cfg_bundle,
    // The position is checked by the path manager in the restart exchange
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `TRO_POSITION_W-1:0] cfg_position,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        rx_enable,
    input wire                        rx_epoch,
    input wire                        bundle_running,

    // Corrected frame and verdict from the hard decoder
    input wire                         s_frame_valid,
    input wire [  `TRO_BEAT_IDX_W-1:0] s_frame_beat,
    input wire [`TRO_FRAME_BEAT_W-1:0] s_frame_data,
    input wire                         s_verdict_valid,
    input wire                         s_verdict_ok,
    input wire                         s_verdict_escalate,
    input wire [   `TRO_ARRIVAL_W-1:0] s_verdict_arrival,

    // Escalations that ended without a result
    input wire                      esc_drop_valid,
    input wire [`TRO_ARRIVAL_W-1:0] esc_drop_arrival,

    // Soft result event for this path
    input wire                         soft_event_valid,
    input wire [`TRO_SOFT_EVENT_W-1:0] soft_event,

    // Flit store write port
    output wire                      m_wr_req,
    input  wire                      m_wr_grant,
    input  wire [`TRO_SLOT_ID_W-1:0] m_wr_slot,
    output wire                      m_wr_valid,
    output wire [   `TRO_BEAT_W-1:0] m_wr_data,
    output wire                      m_commit_valid,
    output wire                      m_commit_keep,
    output wire [`TRO_SLOT_ID_W-1:0] m_commit_slot,
    output wire [ `TRO_COMMIT_W-1:0] m_commit_desc,
    input  wire                      m_commit_done,
    input  wire [`TRO_OUTCOME_W-1:0] m_commit_outcome,

    // Piggybacked fields, one record per bundle position
    output wire [           `TRO_POSITIONS-1:0] m_ack_valid,
    output wire [`TRO_POSITIONS*`TRO_REC_W-1:0] m_ack_rec,
    output wire [                 `TRO_VCS-1:0] m_credit_valid,
    output wire [   `TRO_VCS*`TRO_CREDIT_W-1:0] m_credit_count,
    output wire                                 m_ls_valid,
    output wire [        `TRO_LINK_STATE_W-1:0] m_ls_word,
    output wire                                 m_rx_health_valid,
    output wire [           `TRO_POSITIONS-1:0] m_rx_health,
    output wire                                 m_ctl_valid,
    output wire [              `TRO_SLOT_W-1:0] m_ctl_info,
    output wire [           `TRO_POSITIONS-1:0] m_ctl_rec_valid,

    // Receive window offered to the bundle's transmitters
    output wire [`TRO_WIN_W-1:0] window,

    // Health events
    output wire       stat_crc_error,
    output wire       stat_nak_sent,
    output wire       stat_flit_rx,
    output wire       stat_duplicate,
    output wire       stat_beyond,
    output wire       stat_idle_discard,
    output wire [2:0] pending_count
);

  // Link receive of one path. Each hard-decoded frame takes one of four
  // entries in arrival order and one of two payload buffers, and a data frame
  // asks the flit store for a slot from beat 0 so that its words stream out
  // while the decoder's final pass runs. The flit check verdict two cycles
  // after beat 7 settles the commit, the piggybacked fields and the PSN_LOW
  // merge, and the store outcome decides whether the PSN is marked.

  localparam ENTRIES = 4;
  localparam ENTRY_W = 2;
  localparam BUFFERS = 2;
  localparam WORDS = `TRO_STORE_BEATS;
  localparam WORD_ADDR_W = 3;
  localparam PREV_W = `TRO_FRAME_BEAT_W - `TRO_HDR_W;
  localparam CHUNK_LSB_W = 6;
  localparam PENDING_W = 3;
  localparam PENDING_TOTAL_W = 5;
  localparam ARRIVALS = 1 << `TRO_ARRIVAL_W;
  localparam [`TRO_BEAT_IDX_W-1:0] FIRST_BEAT = 0;
  localparam integer LAST_BEAT_INDEX = `TRO_FRAME_BEATS - 1;
  localparam integer LAST_WORD_INDEX = WORDS - 1;
  localparam [`TRO_BEAT_IDX_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[`TRO_BEAT_IDX_W-1:0];
  localparam [WORD_ADDR_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_ADDR_W-1:0];
  localparam [WORD_ADDR_W-1:0] NEXT_REQUEST_WORD = LAST_WORD - 1'b1;
  localparam [PENDING_TOTAL_W-1:0] PENDING_SHOWN_MAX = 7;

  // Control flit fields, offsets in payload word 0 and in the info word
  localparam REC_VALID = 0;
  localparam REC_EPOCH = 1;
  localparam REC_BASE_LSB = 2;
  localparam REC_NAK = 9;
  localparam REC_MAP_LSB = 10;
  localparam REC_FIELDS_W = 74;
  localparam CREDIT_REQ_LSB = 0;
  localparam CREDIT_RSP_LSB = 16;
  localparam NEXT_PSN_LSB = 32;

  genvar p;

  // Frame input
  wire beat_valid = s_frame_valid && !restart;
  wire beat_first = beat_valid && (s_frame_beat == FIRST_BEAT);
  wire beat_last = beat_valid && (s_frame_beat == LAST_BEAT);
  wire beat_word = beat_valid && (s_frame_beat != FIRST_BEAT) && (s_frame_beat != LAST_BEAT);

  reg in_open_reg;
  reg [ENTRY_W-1:0] in_entry_reg;
  reg [ENTRY_W-1:0] alloc_reg;
  reg [PREV_W-1:0] prev_reg;

  // Entry state
  reg [ENTRIES-1:0] busy_reg;
  reg [ENTRIES-1:0] store_reg;
  reg [ENTRIES-1:0] granted_reg;
  reg [ENTRIES-1:0] streamed_reg;
  reg [ENTRIES-1:0] committed_reg;
  reg [ENTRIES-1:0] resolved_reg;
  reg [ENTRIES-1:0] killed_reg;
  reg [ENTRIES-1:0] verdict_ok_reg;
  reg [ENTRIES-1:0] taken_reg;
  reg [ENTRIES-1:0] keep_reg;
  reg [`TRO_HDR_W-1:0] header_reg[0:ENTRIES-1];
  reg [`TRO_SLOT_ID_W-1:0] slot_reg[0:ENTRIES-1];
  reg [ENTRY_W-1:0] wp_reg;
  reg req_reg;

  wire [ENTRY_W-1:0] alloc_pair = alloc_reg ^ 2'd2;
  wire pair_granted = granted_reg[alloc_pair] || (m_wr_grant && req_reg && (wp_reg == alloc_pair));

  // A buffer is free for the next frame once its frame has the store grant,
  // because the stream reads word k before the new frame writes it
  wire released_pair = !busy_reg[alloc_pair] || !store_reg[alloc_pair] || pair_granted;
  wire alloc_free = !busy_reg[alloc_reg] && released_pair;
  wire alloc_take = beat_first && alloc_free;
  wire frame_is_data = (s_frame_data[`TRO_HDR_KIND] == `TRO_KIND_DATA);
  wire in_write = beat_word && in_open_reg;
  wire in_close = beat_last && in_open_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      in_open_reg <= 1'b0;
    end else if (beat_first) begin
      in_open_reg <= alloc_free;
    end else if (beat_last) begin
      in_open_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= {ENTRY_W{1'b0}};
    end else if (alloc_take) begin
      alloc_reg <= alloc_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (alloc_take) begin
      in_entry_reg <= alloc_reg;
      header_reg[alloc_reg] <= s_frame_data[`TRO_HDR_W-1:0];
    end
    if (beat_valid) begin
      prev_reg <= s_frame_data[`TRO_FRAME_BEAT_W-1:`TRO_HDR_W];
    end
  end

  // Payload word k is the top of beat k and the bottom of beat k + 1
  reg [`TRO_BEAT_W-1:0] in_word;
  always @* begin
    case (s_frame_beat)
      3'd1: in_word = {s_frame_data[119:0], prev_reg[391:0]};
      3'd2: in_word = {s_frame_data[175:0], prev_reg[391:56]};
      3'd3: in_word = {s_frame_data[231:0], prev_reg[391:112]};
      3'd4: in_word = {s_frame_data[287:0], prev_reg[391:168]};
      3'd5: in_word = {s_frame_data[343:0], prev_reg[391:224]};
      default: in_word = {s_frame_data[399:0], prev_reg[391:280]};
    endcase
  end

  wire [WORD_ADDR_W-1:0] in_word_addr = s_frame_beat - 1'b1;

  // Control content, kept for the frame in progress
  reg [`TRO_POSITIONS*REC_FIELDS_W-1:0] ctl_records_reg;
  reg [`TRO_SLOT_W-1:0] ctl_info_reg;

  always @(posedge clk) begin
    if (in_write && (s_frame_beat == 3'd1)) begin
      ctl_records_reg <= {
        in_word[3*`TRO_CTL_RECORD_W+:REC_FIELDS_W],
        in_word[2*`TRO_CTL_RECORD_W+:REC_FIELDS_W],
        in_word[1*`TRO_CTL_RECORD_W+:REC_FIELDS_W],
        in_word[0+:REC_FIELDS_W]
      };
    end
    if (in_write && (s_frame_beat == 3'd2)) begin
      ctl_info_reg <= in_word;
    end
  end

  // Store write port
  reg stream_reg;
  reg [WORD_ADDR_W-1:0] stream_word_reg;
  reg [ENTRY_W-1:0] stream_entry_reg;
  reg wr_valid_reg;
  reg wr_buffer_reg;

  wire grant = m_wr_grant && req_reg;
  wire stream_last = stream_reg && (stream_word_reg == LAST_WORD);

  // The next request goes out with word 4, so that its grant can come in
  // cycle G + 6 and its words follow word 5 without a gap
  wire port_ready = !stream_reg || (stream_word_reg >= NEXT_REQUEST_WORD);
  wire wp_waiting = busy_reg[wp_reg] && store_reg[wp_reg] && !granted_reg[wp_reg];
  wire wp_incoming = (wp_reg == alloc_reg) && alloc_take && frame_is_data;
  wire request_next = req_reg ? !m_wr_grant : (!restart && port_ready && (wp_waiting || wp_incoming));
  wire wp_pass = busy_reg[wp_reg] ? (!store_reg[wp_reg] || granted_reg[wp_reg]) : (wp_reg != alloc_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      wp_reg <= {ENTRY_W{1'b0}};
      req_reg <= 1'b0;
      stream_reg <= 1'b0;
      stream_word_reg <= {WORD_ADDR_W{1'b0}};
      wr_valid_reg <= 1'b0;
    end else begin
      if (wp_pass) begin
        wp_reg <= wp_reg + 1'b1;
      end
      req_reg <= request_next;
      if (grant) begin
        stream_reg <= 1'b1;
        stream_word_reg <= 3'd1;
      end else if (stream_reg) begin
        stream_reg <= !stream_last;
        stream_word_reg <= stream_word_reg + 1'b1;
      end
      wr_valid_reg <= grant || stream_reg;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      stream_entry_reg <= wp_reg;
    end
    if (grant || stream_reg) begin
      wr_buffer_reg <= grant ? wp_reg[0] : stream_entry_reg[0];
    end
  end

  // Payload buffers
  wire read_issue = grant || stream_reg;
  wire read_buffer = grant ? wp_reg[0] : stream_entry_reg[0];
  wire [WORD_ADDR_W-1:0] read_addr = grant ? {WORD_ADDR_W{1'b0}} : stream_word_reg;
  wire [`TRO_BEAT_W-1:0] buffer_data[0:BUFFERS-1];

  generate
    for (p = 0; p < BUFFERS; p = p + 1) begin : g_buffer
      tro_ram_1r1w #(
          .WIDTH (`TRO_BEAT_W),
          .DEPTH (WORDS),
          .ADDR_W(WORD_ADDR_W)
      ) u_payload (
          .clk    (clk),
          .rd_en  (read_issue && (read_buffer == p)),
          .rd_addr(read_addr),
          .rd_data(buffer_data[p]),
          .wr_en  (in_write && (in_entry_reg[0] == p)),
          .wr_addr(in_word_addr),
          .wr_data(in_word)
      );
    end
  endgenerate

  // Flit check
  wire check_done;
  wire check_crc_ok;
  wire check_kind_ok;
  // The check's header copy repeats the entry's own, which the commit still
  // needs after the check has moved on to the next frame
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TRO_HDR_W-1:0] check_header;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`TRO_LINK_STATE_W-1:0] check_link_state;

  tro_flit_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (restart),
      .s_valid     (s_frame_valid),
      .s_beat      (s_frame_beat),
      .s_data      (s_frame_data),
      .m_done      (check_done),
      .m_crc_ok    (check_crc_ok),
      .m_kind_ok   (check_kind_ok),
      .m_header    (check_header),
      .m_link_state(check_link_state)
  );

  // Verdict stage 1: the piggybacked fields are prepared from the header
  // and the control words, and only wait for the CRC.
  reg res1_valid_reg;
  reg [ENTRY_W-1:0] res1_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      res1_valid_reg <= 1'b0;
    end else begin
      res1_valid_reg <= in_close;
    end
  end

  always @(posedge clk) begin
    if (in_close) begin
      res1_entry_reg <= in_entry_reg;
    end
  end

  wire [`TRO_KIND_W-1:0] res1_kind = header_reg[res1_entry_reg][`TRO_HDR_KIND];
  wire res1_epoch = header_reg[res1_entry_reg][`TRO_HDR_EPOCH];
  wire [`TRO_POSITION_W-1:0] res1_ack_path = header_reg[res1_entry_reg][`TRO_HDR_ACK_PATH];
  wire res1_ack_epoch = header_reg[res1_entry_reg][`TRO_HDR_ACK_EPOCH];
  wire [`TRO_PSN_W-1:0] res1_ack_base = header_reg[res1_entry_reg][`TRO_HDR_ACK_BASE];
  wire res1_ack_nak = header_reg[res1_entry_reg][`TRO_HDR_ACK_NAK];
  wire [`TRO_ACK_CHUNK_W-1:0] res1_ack_chunk = header_reg[res1_entry_reg][`TRO_HDR_ACK_CHUNK];
  wire [`TRO_ACK_MAP_W-1:0] res1_ack_map = header_reg[res1_entry_reg][`TRO_HDR_ACK_MAP];
  wire res1_credit_vc = header_reg[res1_entry_reg][`TRO_HDR_CREDIT_VC];
  wire [`TRO_CREDIT_W-1:0] res1_credit = header_reg[res1_entry_reg][`TRO_HDR_CREDIT_COUNT];
  wire [`TRO_POSITIONS-1:0] res1_rx_health = header_reg[res1_entry_reg][`TRO_HDR_RX_HEALTH];
  wire res1_data = (res1_kind == `TRO_KIND_DATA);
  wire res1_control = (res1_kind == `TRO_KIND_CONTROL);
  wire res1_ok = verdict_ok_reg[res1_entry_reg] && !killed_reg[res1_entry_reg] && !restart;
  wire res1_current = rx_enable && (res1_epoch == rx_epoch);
  wire [CHUNK_LSB_W-1:0] res1_chunk_lsb = {res1_ack_chunk, 3'd0};
  wire [`TRO_PSN_WINDOW-1:0] res1_map = {56'd0, res1_ack_map} << res1_chunk_lsb;
  wire [`TRO_PSN_WINDOW-1:0] res1_mask = {56'd0, 8'hff} << res1_chunk_lsb;

  reg res2_valid_reg;
  reg [ENTRY_W-1:0] res2_entry_reg;
  reg res2_ok_reg;
  reg res2_current_reg;
  reg res2_data_reg;
  reg res2_control_reg;
  reg [`TRO_POSITIONS-1:0] ack_pre_reg;
  reg [`TRO_VCS-1:0] credit_pre_reg;
  reg [`TRO_POSITIONS*`TRO_REC_W-1:0] ack_rec_reg;
  reg [`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count_reg;
  reg [`TRO_POSITIONS-1:0] rx_health_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      res2_valid_reg <= 1'b0;
      res2_ok_reg <= 1'b0;
      ack_pre_reg <= {`TRO_POSITIONS{1'b0}};
      credit_pre_reg <= {`TRO_VCS{1'b0}};
    end else begin
      res2_valid_reg <= res1_valid_reg;
      res2_ok_reg <= res1_valid_reg && res1_ok;
      ack_pre_reg <= {`TRO_POSITIONS{1'b0}};
      credit_pre_reg <= {`TRO_VCS{1'b0}};
      if (res1_valid_reg && res1_ok && res1_current) begin
        if (res1_control) begin
          ack_pre_reg <= {
            ctl_records_reg[3*REC_FIELDS_W+REC_VALID],
            ctl_records_reg[2*REC_FIELDS_W+REC_VALID],
            ctl_records_reg[1*REC_FIELDS_W+REC_VALID],
            ctl_records_reg[REC_VALID]
          };
          credit_pre_reg <= {`TRO_VCS{1'b1}};
        end else if (res1_data) begin
          ack_pre_reg[res1_ack_path] <= 1'b1;
          credit_pre_reg[res1_credit_vc] <= 1'b1;
        end
      end
    end
  end

  generate
    for (p = 0; p < `TRO_POSITIONS; p = p + 1) begin : g_record
      wire [REC_FIELDS_W-1:0] fields = ctl_records_reg[p*REC_FIELDS_W+:REC_FIELDS_W];
      always @(posedge clk) begin
        if (res1_valid_reg) begin
          if (res1_control) begin
            ack_rec_reg[p*`TRO_REC_W+:`TRO_REC_W] <= {
              {`TRO_PSN_WINDOW{1'b1}},
              fields[REC_MAP_LSB+:`TRO_PSN_WINDOW],
              fields[REC_NAK],
              fields[REC_BASE_LSB+:`TRO_PSN_W],
              fields[REC_EPOCH]
            };
          end else begin
            ack_rec_reg[p*`TRO_REC_W+:`TRO_REC_W] <= {
              res1_mask, res1_map, res1_ack_nak, res1_ack_base, res1_ack_epoch
            };
          end
        end
      end
    end
  endgenerate

  // Records present in a control flit, whatever its epoch. The restart
  // exchange reads them to match RESTART_ACK with its request.
  reg [`TRO_POSITIONS-1:0] ctl_rec_valid_reg;

  always @(posedge clk) begin
    if (res1_valid_reg && res1_control) begin
      ctl_rec_valid_reg <= {
        ctl_records_reg[3*REC_FIELDS_W+REC_VALID],
        ctl_records_reg[2*REC_FIELDS_W+REC_VALID],
        ctl_records_reg[1*REC_FIELDS_W+REC_VALID],
        ctl_records_reg[REC_VALID]
      };
    end
  end

  always @(posedge clk) begin
    if (res1_valid_reg) begin
      res2_entry_reg <= res1_entry_reg;
      res2_current_reg <= res1_current;
      res2_data_reg <= res1_data;
      res2_control_reg <= res1_control;
      rx_health_reg <= res1_rx_health;
      if (res1_control) begin
        credit_count_reg <= {
          ctl_info_reg[CREDIT_RSP_LSB+:`TRO_CREDIT_W], ctl_info_reg[CREDIT_REQ_LSB+:`TRO_CREDIT_W]
        };
      end else begin
        credit_count_reg <= {2{res1_credit}};
      end
    end
  end

  // Verdict stage 2: the flit check result settles the frame. The valid
  // outputs below are the prepared registers gated by the check registers,
  // which keeps the commit inside its two cycles after beat 7.
  wire check_pass = check_done && check_crc_ok && check_kind_ok;
  wire taken_now = res2_valid_reg && res2_ok_reg && check_pass && !restart;
  wire taken_current = taken_now && res2_current_reg;
  wire keep_now = taken_now && res2_data_reg && bundle_running;

  assign m_ls_valid = taken_now;
  assign m_ls_word = check_link_state;
  assign m_ctl_valid = taken_now && res2_control_reg;
  assign m_ctl_info = ctl_info_reg;
  assign m_ctl_rec_valid = ctl_rec_valid_reg;
  assign m_ack_valid = ack_pre_reg & {`TRO_POSITIONS{taken_now}};
  assign m_ack_rec = ack_rec_reg;
  assign m_credit_valid = credit_pre_reg & {`TRO_VCS{taken_now}};
  assign m_credit_count = credit_count_reg;
  assign m_rx_health_valid = taken_current;
  assign m_rx_health = rx_health_reg;

  // Commit
  reg [ENTRY_W-1:0] cp_reg;
  reg commit_valid_reg;
  reg commit_fresh_reg;
  reg commit_keep_reg;
  reg [`TRO_SLOT_ID_W-1:0] commit_slot_reg;
  reg [`TRO_COMMIT_W-1:0] commit_desc_reg;

  wire cp_epoch = header_reg[cp_reg][`TRO_HDR_EPOCH];
  wire [`TRO_PSN_W-1:0] cp_psn = header_reg[cp_reg][`TRO_HDR_PSN];
  wire [`TRO_BSN_W-1:0] cp_bsn = header_reg[cp_reg][`TRO_HDR_BSN];
  wire cp_vc = header_reg[cp_reg][`TRO_HDR_VC];
  wire [`TRO_NODE_W-1:0] cp_dest = header_reg[cp_reg][`TRO_HDR_DEST];
  wire cp_slot_known = granted_reg[cp_reg] || (grant && (wp_reg == cp_reg));
  wire cp_settling = res1_valid_reg && (res1_entry_reg == cp_reg);
  wire commit_start = !commit_valid_reg && busy_reg[cp_reg] && store_reg[cp_reg] &&
      !committed_reg[cp_reg] && cp_slot_known && (resolved_reg[cp_reg] || cp_settling);
  wire commit_end = commit_valid_reg && m_commit_done;
  wire cp_pass = busy_reg[cp_reg] ? (!store_reg[cp_reg] || commit_end) : (cp_reg != alloc_reg);
  wire commit_taken = commit_fresh_reg ? taken_now : taken_reg[cp_reg];
  wire commit_keep = commit_fresh_reg ? keep_now : commit_keep_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cp_reg <= {ENTRY_W{1'b0}};
      commit_valid_reg <= 1'b0;
      commit_fresh_reg <= 1'b0;
    end else begin
      if (cp_pass) begin
        cp_reg <= cp_reg + 1'b1;
      end
      if (commit_start) begin
        commit_valid_reg <= 1'b1;
        commit_fresh_reg <= cp_settling;
      end else begin
        if (commit_end) begin
          commit_valid_reg <= 1'b0;
        end
        commit_fresh_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (commit_start) begin
      commit_keep_reg <= keep_reg[cp_reg];
      commit_slot_reg <= granted_reg[cp_reg] ? slot_reg[cp_reg] : m_wr_slot;
      commit_desc_reg[`TRO_COMMIT_BUNDLE] <= cfg_bundle;
      commit_desc_reg[`TRO_COMMIT_VC] <= cp_vc;
      commit_desc_reg[`TRO_COMMIT_BSN] <= cp_bsn;
      commit_desc_reg[`TRO_COMMIT_DEST] <= cp_dest;
    end else if (commit_fresh_reg) begin
      commit_keep_reg <= keep_now;
    end
  end

  assign m_commit_valid = commit_valid_reg;
  assign m_commit_keep  = commit_keep;
  assign m_commit_slot  = commit_slot_reg;
  assign m_commit_desc  = commit_desc_reg;

  // The outcome decides the PSN mark. A flit dropped beyond credit stays
  // unmarked, and one held back while the bundle is not running is marked.
  wire beyond = (m_commit_outcome == `TRO_OUTCOME_BEYOND);
  wire duplicate = (m_commit_outcome == `TRO_OUTCOME_DUPLICATE) ||
      (m_commit_outcome == `TRO_OUTCOME_OLD);
  wire mark_hard = commit_end && commit_taken && rx_enable && !restart &&
      (cp_epoch == rx_epoch) && !(commit_keep && beyond);

  // Entry flags
  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {ENTRIES{1'b0}};
      store_reg <= {ENTRIES{1'b0}};
      granted_reg <= {ENTRIES{1'b0}};
      streamed_reg <= {ENTRIES{1'b0}};
      committed_reg <= {ENTRIES{1'b0}};
      resolved_reg <= {ENTRIES{1'b0}};
      killed_reg <= {ENTRIES{1'b0}};
      verdict_ok_reg <= {ENTRIES{1'b0}};
      taken_reg <= {ENTRIES{1'b0}};
      keep_reg <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (busy_reg[e] && resolved_reg[e] &&
            (!store_reg[e] || (streamed_reg[e] && committed_reg[e]))) begin
          busy_reg[e] <= 1'b0;
        end
        if (restart && busy_reg[e] && !resolved_reg[e]) begin
          killed_reg[e] <= 1'b1;
        end
        if (restart && !granted_reg[e] && !(req_reg && (wp_reg == e[ENTRY_W-1:0]))) begin
          store_reg[e] <= 1'b0;
        end
      end

      if (alloc_take) begin
        busy_reg[alloc_reg] <= 1'b1;
        store_reg[alloc_reg] <= frame_is_data;
        granted_reg[alloc_reg] <= 1'b0;
        streamed_reg[alloc_reg] <= 1'b0;
        committed_reg[alloc_reg] <= 1'b0;
        resolved_reg[alloc_reg] <= 1'b0;
        killed_reg[alloc_reg] <= 1'b0;
        taken_reg[alloc_reg] <= 1'b0;
        keep_reg[alloc_reg] <= 1'b0;
      end

      if (in_close) begin
        verdict_ok_reg[in_entry_reg] <= s_verdict_valid && s_verdict_ok;
      end

      if (restart && in_open_reg) begin
        resolved_reg[in_entry_reg] <= 1'b1;
      end

      if (res2_valid_reg) begin
        resolved_reg[res2_entry_reg] <= 1'b1;
        taken_reg[res2_entry_reg] <= taken_now;
        keep_reg[res2_entry_reg] <= keep_now;
      end

      if (grant) begin
        granted_reg[wp_reg] <= 1'b1;
      end

      if (stream_last) begin
        streamed_reg[stream_entry_reg] <= 1'b1;
      end

      if (commit_end) begin
        committed_reg[cp_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      slot_reg[wp_reg] <= m_wr_slot;
    end
  end

  // Blocks in the escalation queue or a soft decoder, by arrival number.
  // A restart keeps them, since their results can still come back.
  wire soft_arrival_valid = soft_event_valid;
  wire [`TRO_ARRIVAL_W-1:0] soft_arrival = soft_event[`TRO_SOFT_ARRIVAL];
  wire escalate_valid = s_verdict_valid && s_verdict_escalate;

  reg [PENDING_W-1:0] pending_reg[0:ARRIVALS-1];
  reg [PENDING_TOTAL_W-1:0] pending_total_reg;
  reg [2:0] pending_count_reg;
  reg [PENDING_W-1:0] pending_after_verdict[0:ARRIVALS-1];
  reg [PENDING_W-1:0] pending_after_drop[0:ARRIVALS-1];
  reg [PENDING_W-1:0] pending_next[0:ARRIVALS-1];
  reg drop_counted;
  reg soft_counted;
  integer a;

  always @* begin
    drop_counted = 1'b0;
    soft_counted = 1'b0;
    for (a = 0; a < ARRIVALS; a = a + 1) begin
      pending_after_verdict[a] = pending_reg[a] +
          {{(PENDING_W - 1) {1'b0}}, (escalate_valid && (s_verdict_arrival == a[`TRO_ARRIVAL_W-1:0]))};
      pending_after_drop[a] = pending_after_verdict[a];
      if (esc_drop_valid && (esc_drop_arrival == a[`TRO_ARRIVAL_W-1:0]) && (pending_after_verdict[a] != 0)) begin
        pending_after_drop[a] = pending_after_verdict[a] - 1'b1;
        drop_counted = 1'b1;
      end
      pending_next[a] = pending_after_drop[a];
      if (soft_arrival_valid && (soft_arrival == a[`TRO_ARRIVAL_W-1:0]) && (pending_after_drop[a] != 0)) begin
        pending_next[a] = pending_after_drop[a] - 1'b1;
        soft_counted = 1'b1;
      end
    end
  end

  wire [PENDING_TOTAL_W-1:0] pending_total_next = pending_total_reg +
      {{(PENDING_TOTAL_W - 1) {1'b0}}, escalate_valid} -
      {{(PENDING_TOTAL_W - 1) {1'b0}}, drop_counted} -
      {{(PENDING_TOTAL_W - 1) {1'b0}}, soft_counted};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (a = 0; a < ARRIVALS; a = a + 1) begin
        pending_reg[a] <= {PENDING_W{1'b0}};
      end
      pending_total_reg <= {PENDING_TOTAL_W{1'b0}};
      pending_count_reg <= 3'd0;
    end else begin
      for (a = 0; a < ARRIVALS; a = a + 1) begin
        pending_reg[a] <= pending_next[a];
      end
      pending_total_reg <= pending_total_next;
      pending_count_reg <= (pending_total_next > PENDING_SHOWN_MAX) ? 3'd7 :
          pending_total_next[2:0];
    end
  end

  assign pending_count = pending_count_reg;

  // PSNs of taken data flits whose mark waits for the store outcome
  localparam PSN_SPACE = 1 << `TRO_PSN_W;
  reg [PSN_SPACE-1:0] held_marks;
  integer h;

  always @* begin
    held_marks = {PSN_SPACE{1'b0}};
    for (h = 0; h < ENTRIES; h = h + 1) begin
      if (busy_reg[h] && store_reg[h] && taken_reg[h] && !committed_reg[h] &&
          (header_reg[h][`TRO_HDR_EPOCH] == rx_epoch)) begin
        held_marks[header_reg[h][`TRO_HDR_PSN]] = 1'b1;
      end
    end
  end

  // Receive window
  wire soft_mark = soft_event_valid && soft_event[`TRO_SOFT_DATA] && soft_event[`TRO_SOFT_OK] &&
      (soft_event[`TRO_SOFT_EPOCH] == rx_epoch) && rx_enable && !restart;
  wire nak_rise;

  tro_lrx_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (restart),
      .rx_enable      (rx_enable),
      .rx_epoch       (rx_epoch),
      .pending        (pending_total_reg != 0),
      .low_valid      (taken_current),
      .low_psn        (check_link_state[`TRO_LS_PSN_LOW]),
      .next_valid     (taken_current && res2_control_reg),
      .next_psn       (ctl_info_reg[NEXT_PSN_LSB+:`TRO_PSN_W]),
      .mark_hard_valid(mark_hard),
      .mark_hard_psn  (cp_psn),
      .mark_soft_valid(soft_mark),
      .mark_soft_psn  (soft_event[`TRO_SOFT_PSN]),
      .held_marks     (held_marks),
      .window         (window),
      .nak_rise       (nak_rise)
  );

  // Health events
  reg stat_crc_error_reg;
  reg stat_flit_rx_reg;
  reg stat_duplicate_reg;
  reg stat_beyond_reg;
  reg stat_idle_discard_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_crc_error_reg <= 1'b0;
      stat_flit_rx_reg <= 1'b0;
      stat_duplicate_reg <= 1'b0;
      stat_beyond_reg <= 1'b0;
      stat_idle_discard_reg <= 1'b0;
    end else begin
      stat_crc_error_reg <= res2_valid_reg && res2_ok_reg && !check_pass && !restart;
      stat_flit_rx_reg <= commit_end && commit_keep && (m_commit_outcome == `TRO_OUTCOME_STORED);
      stat_duplicate_reg <= commit_end && commit_keep && duplicate;
      stat_beyond_reg <= commit_end && commit_keep && beyond;
      stat_idle_discard_reg <= taken_now && res2_data_reg && !bundle_running;
    end
  end

  assign stat_crc_error = stat_crc_error_reg;
  assign stat_nak_sent = nak_rise;
  assign stat_flit_rx = stat_flit_rx_reg;
  assign stat_duplicate = stat_duplicate_reg;
  assign stat_beyond = stat_beyond_reg;
  assign stat_idle_discard = stat_idle_discard_reg;

  // Store data from the payload buffers
  assign m_wr_req = req_reg;
  assign m_wr_valid = wr_valid_reg;
  assign m_wr_data = wr_buffer_reg ? buffer_data[1] : buffer_data[0];

endmodule

`include "tro_defs.vh"

// Frame content and output beat of link transmit. We choose the ACK record
// and form the header, control content and link-state word of the next frame,
// fold them into the frame CRC, and build each output beat from a payload
// buffer, the control frame or a store word cutting through. Every group of
// frame bits keeps its own register copies of the frame state, so that no
// select register or late gate drives more than a few dozen loads.
module tro_ltx_frame #(
    parameter BUFFERS        = 3,
    parameter BUF_W          = 2,
    parameter OUT_GROUPS     = 19,
    parameter CONTENT_GROUPS = 20
) (
    input wire clk,
    input wire run,

    // Configuration and path state
    input wire [`TRO_BUNDLE_ID_W-1:0] cfg_bundle,
    input wire [ `TRO_POSITION_W-1:0] cfg_position,
    input wire                        tx_epoch,
    input wire [      `TRO_PSN_W-1:0] psn_low,

    // Piggybacked content
    input wire [`TRO_POSITIONS*`TRO_WIN_W-1:0] windows,
    input wire [   `TRO_VCS*`TRO_CREDIT_W-1:0] credit_count,
    input wire [        `TRO_LINK_STATE_W-1:0] ls_word,
    input wire [           `TRO_POSITIONS-1:0] rx_health,
    input wire [              `TRO_SLOT_W-1:0] ctl_info,

    // Oldest flit waiting
    input wire                                head_occupied,
    input wire                                head_new,
    input wire [         `TRO_BEAT_IDX_W-1:0] head_words_in,
    input wire [              `TRO_PSN_W-1:0] head_psn,
    input wire [1+`TRO_BSN_W+`TRO_NODE_W-1:0] head_fields,
    input wire [              `TRO_PSN_W-1:0] control_psn,
    input wire [                   BUF_W-1:0] send_ptr,
    input wire [                   BUF_W-1:0] send_ptr_next,

    // Frame in progress
    input wire                       frame_start,
    input wire                       frame_active,
    input wire                       frame_data,
    input wire [`TRO_BEAT_IDX_W-1:0] frame_beat,
    input wire [          BUF_W-1:0] frame_buf,
    input wire [`TRO_BEAT_IDX_W-1:0] frame_words_in,
    input wire                       crc_load,

    // Flit store read, with copies of the active read for the groups
    input wire                                  st_active,
    input wire                                  st_orphan,
    input wire [                     BUF_W-1:0] st_owner,
    input wire [           `TRO_BEAT_IDX_W-1:0] st_word,
    input wire [ OUT_GROUPS+CONTENT_GROUPS-1:0] st_active_copies,
    input wire [                OUT_GROUPS-1:0] st_orphan_copies,
    input wire [OUT_GROUPS*`TRO_BEAT_IDX_W-1:0] st_word_copies,
    input wire [          OUT_GROUPS*BUF_W-1:0] st_owner_copies,
    input wire                                  m_rd_valid,
    input wire [               `TRO_BEAT_W-1:0] m_rd_data,

    // Payload buffers
    input wire [BUFFERS*`TRO_PAYLOAD_W-1:0] buf_payload,
    input wire [            BUFFERS*32-1:0] buf_crc,

    // Output beat
    input  wire                         m_frame_ready,
    output wire [`TRO_FRAME_BEAT_W-1:0] out_data
);

  localparam WORDS = `TRO_STORE_BEATS;
  localparam WORD_W = `TRO_BEAT_W;
  localparam IDX_W = `TRO_BEAT_IDX_W;
  localparam BSN_W = `TRO_BSN_W;
  localparam NODE_W = `TRO_NODE_W;
  localparam FIELDS_W = 1 + BSN_W + NODE_W;
  localparam PSN_W = `TRO_PSN_W;
  localparam POSITIONS = `TRO_POSITIONS;
  localparam POSITION_W = `TRO_POSITION_W;
  localparam WIN_W = `TRO_WIN_W;
  localparam CHUNK_W = `TRO_ACK_CHUNK_W;
  localparam CHUNK_BITS = `TRO_ACK_MAP_W;
  localparam CREDIT_W = `TRO_CREDIT_W;
  localparam BEAT_W = `TRO_FRAME_BEAT_W;
  localparam HDR_W = `TRO_HDR_W;
  localparam LS_W = `TRO_LINK_STATE_W;
  localparam PAYLOAD_W = `TRO_PAYLOAD_W;
  localparam COVER_W = `TRO_CRC_LSB;
  localparam CRC_W = `TRO_CRC_W;
  localparam CTL_W = 2 * `TRO_SLOT_W;
  localparam REC_W = `TRO_CTL_RECORD_W;
  localparam REC_USED_W = `TRO_WIN_CHANGED + 1;
  localparam HEADER_REC_W = 2 + PSN_W + CHUNK_W + CHUNK_BITS;
  localparam FIRST_LOW_W = BEAT_W - HDR_W;
  localparam LAST_TAIL_W = `TRO_FRAME_LAST_BEAT_W;
  localparam LAST_BEAT_INDEX = `TRO_FRAME_BEATS - 1;
  localparam CRC_BEAT_INDEX = `TRO_FRAME_BEATS - 2;
  localparam [IDX_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[IDX_W-1:0];
  localparam [IDX_W-1:0] CRC_BEAT = CRC_BEAT_INDEX[IDX_W-1:0];
  localparam [IDX_W-1:0] ALL_WORDS = WORDS;
  localparam [31:0] CRC_POLY = 32'hedb88320;

  // Groups of frame bits
  localparam OUT_GROUP_W = BEAT_W / OUT_GROUPS;
  localparam CONTENT_W = CTL_W + HDR_W + LS_W;
  localparam CONTENT_GROUP_W = CONTENT_W / CONTENT_GROUPS;
  localparam FRAME_COPIES = OUT_GROUPS + CONTENT_GROUPS;

  // CRC register advanced over zero bits
  function [31:0] advance_zero;
    input [31:0] value;
    input integer bits;
    integer step;
    begin
      advance_zero = value;
      for (step = 0; step < bits; step = step + 1) begin
        advance_zero = advance_zero[0] ? ((advance_zero >> 1) ^ CRC_POLY) : (advance_zero >> 1);
      end
    end
  endfunction

  localparam [31:0] INIT_ADVANCED = advance_zero(`TRO_CRC_INIT, COVER_W);

  // ACK record: changed records first, round robin over the positions
  reg [POSITION_W-1:0] rr_last_reg;
  reg [POSITIONS*CHUNK_W-1:0] chunk_reg;
  reg credit_vc_reg;

  wire [POSITIONS-1:0] win_valid;
  wire [POSITIONS-1:0] win_changed;
  wire [POSITIONS-1:0] ack_candidates;
  wire [POSITIONS*REC_W-1:0] records;
  wire [POSITIONS*HEADER_REC_W-1:0] header_records;

  genvar position;
  generate
    for (position = 0; position < POSITIONS; position = position + 1) begin : g_position
      wire [WIN_W-1:0] window = windows[position*WIN_W+:WIN_W];
      assign win_valid[position] = window[`TRO_WIN_VALID];
      assign win_changed[position] = window[`TRO_WIN_CHANGED];

      // Record of the control flit: valid bit, then the window fields
      assign records[position*REC_W+:REC_W] = window[`TRO_WIN_VALID] ?
          {{(REC_W - REC_USED_W) {1'b0}}, window[`TRO_WIN_MAP], window[`TRO_WIN_NAK],
           window[`TRO_WIN_BASE], window[`TRO_WIN_EPOCH], 1'b1} : {REC_W{1'b0}};

      // Header record with this position's next chunk, formed ahead of the
      // choice to keep the window mux off the round-robin path
      wire [CHUNK_W-1:0] chunk = chunk_reg[position*CHUNK_W+:CHUNK_W];
      wire [`TRO_PSN_WINDOW-1:0] map = window[`TRO_WIN_MAP];
      assign header_records[position*HEADER_REC_W+:HEADER_REC_W] = {
        map[chunk*CHUNK_BITS+:CHUNK_BITS],
        chunk,
        window[`TRO_WIN_NAK],
        window[`TRO_WIN_BASE],
        window[`TRO_WIN_EPOCH]
      };
    end
  endgenerate

  assign ack_candidates = (|(win_valid & win_changed)) ? (win_valid & win_changed) : win_valid;

  reg     [POSITION_W-1:0] ack_position;
  reg     [POSITION_W-1:0] probe;
  integer                  offset;
  always @(*) begin
    ack_position = cfg_position;
    for (offset = POSITIONS; offset >= 1; offset = offset - 1) begin
      probe = rr_last_reg + offset[POSITION_W-1:0];
      if (ack_candidates[probe]) begin
        ack_position = probe;
      end
    end
  end

  wire [HEADER_REC_W-1:0] ack_record = header_records[ack_position*HEADER_REC_W+:HEADER_REC_W];
  wire [CHUNK_W-1:0] ack_chunk = ack_record[HEADER_REC_W-CHUNK_BITS-1-:CHUNK_W];
  wire [CREDIT_W-1:0] credit_now = credit_count[credit_vc_reg*CREDIT_W+:CREDIT_W];

  always @(posedge clk) begin
    if (!run) begin
      rr_last_reg <= {POSITION_W{1'b0}};
      chunk_reg <= {(POSITIONS * CHUNK_W) {1'b0}};
      credit_vc_reg <= 1'b0;
    end else if (frame_start) begin
      if (|ack_candidates) begin
        rr_last_reg <= ack_position;
      end
      chunk_reg[ack_position*CHUNK_W+:CHUNK_W] <= ack_chunk + 1'b1;
      credit_vc_reg <= !credit_vc_reg;
    end
  end

  // Headers of a control flit and of a data flit
  reg [HDR_W-1:0] header_control;
  reg [HDR_W-1:0] header_data;
  always @(*) begin
    header_control = {HDR_W{1'b0}};
    header_control[`TRO_HDR_KIND] = `TRO_KIND_CONTROL;
    header_control[`TRO_HDR_EPOCH] = tx_epoch;
    header_control[`TRO_HDR_PSN] = control_psn;
    header_control[`TRO_HDR_ACK_PATH] = ack_position;
    {header_control[`TRO_HDR_ACK_MAP], header_control[`TRO_HDR_ACK_CHUNK],
     header_control[`TRO_HDR_ACK_NAK], header_control[`TRO_HDR_ACK_BASE],
     header_control[`TRO_HDR_ACK_EPOCH]} = ack_record;
    header_control[`TRO_HDR_CREDIT_VC] = credit_vc_reg;
    header_control[`TRO_HDR_CREDIT_COUNT] = credit_now;
    header_control[`TRO_HDR_RX_HEALTH] = rx_health;

    header_data = header_control;
    header_data[`TRO_HDR_KIND] = `TRO_KIND_DATA;
    header_data[`TRO_HDR_PSN] = head_psn;
    header_data[`TRO_HDR_VC] = head_fields[0];
    header_data[`TRO_HDR_BSN] = head_fields[BSN_W:1];
    header_data[`TRO_HDR_DEST] = head_fields[FIELDS_W-1-:NODE_W];
  end

  // Control content: four records and the info word
  reg [`TRO_SLOT_W-1:0] info_now;
  always @(*) begin
    info_now = ctl_info;
    info_now[`TRO_CTL_CREDIT_REQ] = credit_count[`TRO_VC_REQUEST*CREDIT_W+:CREDIT_W];
    info_now[`TRO_CTL_CREDIT_RSP] = credit_count[`TRO_VC_RESPONSE*CREDIT_W+:CREDIT_W];
    info_now[`TRO_CTL_NEXT_PSN] = control_psn;
    info_now[`TRO_CTL_BUNDLE] = cfg_bundle;
    info_now[`TRO_CTL_POSITION] = cfg_position;
    info_now[`TRO_CTL_EPOCH] = tx_epoch;
  end

  wire [CTL_W-1:0] control_now = {info_now, records};

  // Trailer word with this path's PSN_LOW
  reg  [ LS_W-1:0] link_state_now;
  always @(*) begin
    link_state_now = ls_word;
    link_state_now[`TRO_LS_PSN_LOW] = psn_low;
  end

  // Frame in progress

  wire [HDR_W-1:0] frame_header;
  wire [LS_W-1:0] frame_link_state;
  wire [CTL_W-1:0] frame_control;
  reg [CRC_W-1:0] crc_term_reg;
  reg [LAST_TAIL_W-1:0] frame_crc_reg;

  // Header, control content and link-state word in the CRC. The payload of a
  // data flit adds its own term, advanced over the trailer word.
  wire [COVER_W-1:0] fixed_part = {
    frame_link_state, {(PAYLOAD_W - CTL_W) {1'b0}}, frame_control, frame_header
  };
  wire [CRC_W-1:0] fixed_term;

  tro_crc32_data #(
      .DATA_W(COVER_W)
  ) u_fixed_term (
      .data    (fixed_part),
      .crc_term(fixed_term)
  );

  always @(posedge clk) begin
    crc_term_reg <= fixed_term;
  end

  wire [CRC_W-1:0] frame_payload_crc = frame_data ? buf_crc[frame_buf*32+:32] : 32'd0;
  wire [CRC_W-1:0] payload_advanced;

  tro_crc32_state #(
      .DATA_W(LS_W)
  ) u_trailer_advance (
      .crc_in  (frame_payload_crc),
      .crc_term(payload_advanced)
  );

  wire [CRC_W-1:0] crc_now = ~(INIT_ADVANCED ^ crc_term_reg ^ payload_advanced);

  always @(posedge clk) begin
    if (crc_load) begin
      frame_crc_reg <= crc_now[CRC_W-1-:LAST_TAIL_W];
    end
  end

  // Frame state once the encoder takes the output beat, without and with a
  // store word this cycle. Each group of frame bits keeps its own copies of
  // the state, so that the frame ready and the store valid select last.
  wire st_live = st_active && !st_orphan;
  wire head_static_ready = head_occupied &&
      (head_new ? (head_words_in != {IDX_W{1'b0}}) : (head_words_in == ALL_WORDS));
  wire head_cut_ready = head_occupied && head_new && st_live && (st_owner == send_ptr) &&
      (st_word == {IDX_W{1'b0}});
  wire [1:0] head_ready_by = {head_static_ready || head_cut_ready, head_static_ready};

  wire beat_static_ready = !frame_data || (frame_beat == LAST_BEAT) ||
      ((frame_beat == CRC_BEAT) ? (frame_words_in == ALL_WORDS) :
      (frame_words_in > frame_beat));
  wire beat_cut_ready = frame_data && (frame_beat != LAST_BEAT) &&
      (frame_beat != CRC_BEAT) && st_live && (st_owner == frame_buf) &&
      (st_word == frame_beat);
  wire [1:0] beat_ready_by = {beat_static_ready || beat_cut_ready, beat_static_ready};

  wire [1:0] out_valid_advance;
  wire [1:0] frame_active_advance;
  wire [1:0] frame_data_advance;
  wire [2*IDX_W-1:0] frame_beat_advance;
  wire [2*BUF_W-1:0] send_ptr_advance;
  wire [BUF_W-1:0] frame_buf_advance = frame_active ? frame_buf : send_ptr;

  genvar arrive;
  generate
    for (arrive = 0; arrive < 2; arrive = arrive + 1) begin : g_advance
      wire load = frame_active && beat_ready_by[arrive];

      assign out_valid_advance[arrive] = !frame_active || load;
      assign frame_active_advance[arrive] = !(load && (frame_beat == LAST_BEAT));
      assign frame_data_advance[arrive] = frame_active ? frame_data : head_ready_by[arrive];
      assign frame_beat_advance[arrive*IDX_W+:IDX_W] = !frame_active ?
          {{(IDX_W - 1) {1'b0}}, 1'b1} : (load ? frame_beat + 1'b1 : frame_beat);
      assign send_ptr_advance[arrive*BUF_W+:BUF_W] =
          (!frame_active && head_ready_by[arrive]) ? send_ptr_next : send_ptr;
    end
  endgenerate

  // Frame bodies: each buffer's data frame, the control frame, and store
  // words in the place of every payload word
  localparam FRAME_W = BEAT_W * `TRO_FRAME_BEATS;

  wire [BUFFERS*FRAME_W-1:0] buffer_bodies;
  wire [FRAME_W-1:0] control_body = {
    {(BEAT_W - LAST_TAIL_W) {1'b0}},
    frame_crc_reg,
    crc_now[CRC_W-LAST_TAIL_W-1:0],
    frame_link_state,
    {(PAYLOAD_W - CTL_W) {1'b0}},
    frame_control,
    frame_header
  };
  wire [FRAME_W-1:0] store_body = {
    {(FRAME_W - PAYLOAD_W - HDR_W) {1'b0}}, {WORDS{m_rd_data}}, {HDR_W{1'b0}}
  };
  wire [BEAT_W-1:0] first_control = {control_now[FIRST_LOW_W-1:0], header_control};

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_body
      assign buffer_bodies[buffer*FRAME_W+:FRAME_W] = {
        {(BEAT_W - LAST_TAIL_W) {1'b0}},
        frame_crc_reg,
        crc_now[CRC_W-LAST_TAIL_W-1:0],
        frame_link_state,
        buf_payload[buffer*PAYLOAD_W+:PAYLOAD_W],
        frame_header
      };
    end
  endgenerate

  // Bits of each beat slice of a group that fall into each payload word
  function [`TRO_FRAME_BEATS*WORDS*OUT_GROUP_W-1:0] word_masks;
    input integer lsb;
    integer beat;
    integer word;
    integer bit_index;
    integer place;
    begin
      word_masks = {(`TRO_FRAME_BEATS * WORDS * OUT_GROUP_W) {1'b0}};
      for (beat = 0; beat < `TRO_FRAME_BEATS; beat = beat + 1) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          for (bit_index = 0; bit_index < OUT_GROUP_W; bit_index = bit_index + 1) begin
            place = beat * BEAT_W + lsb + bit_index;
            if ((place >= HDR_W + word * WORD_W) && (place < HDR_W + (word + 1) * WORD_W)) begin
              word_masks[(beat*WORDS+word)*OUT_GROUP_W+bit_index] = 1'b1;
            end
          end
        end
      end
    end
  endfunction

  // Copies of the frame state, one set per group of frame bits
  (* keep *) reg [FRAME_COPIES-1:0] out_valid_copy_reg;
  (* keep *) reg [FRAME_COPIES-1:0] frame_active_copy_reg;
  (* keep *) reg [OUT_GROUPS-1:0] frame_data_copy_reg;
  (* keep *) reg [OUT_GROUPS*BUF_W-1:0] frame_buf_copy_reg;
  (* keep *) reg [OUT_GROUPS*IDX_W-1:0] frame_beat_copy_reg;
  (* keep *) reg [OUT_GROUPS*BUF_W-1:0] send_ptr_copy_reg;

  (* keep *) wire [FRAME_COPIES-1:0] group_free = ~out_valid_copy_reg | {FRAME_COPIES{m_frame_ready}};
  (* keep *) wire [FRAME_COPIES-1:0] group_arriving = {FRAME_COPIES{m_rd_valid}} & st_active_copies;

  integer frame_copy;
  always @(posedge clk) begin
    for (frame_copy = 0; frame_copy < FRAME_COPIES; frame_copy = frame_copy + 1) begin
      if (!run) begin
        out_valid_copy_reg[frame_copy] <= 1'b0;
        frame_active_copy_reg[frame_copy] <= 1'b0;
      end else if (group_free[frame_copy]) begin
        out_valid_copy_reg[frame_copy] <= out_valid_advance[group_arriving[frame_copy]];
        frame_active_copy_reg[frame_copy] <= frame_active_advance[group_arriving[frame_copy]];
      end
    end

    for (frame_copy = 0; frame_copy < OUT_GROUPS; frame_copy = frame_copy + 1) begin
      if (!run) begin
        frame_data_copy_reg[frame_copy] <= 1'b0;
        frame_buf_copy_reg[frame_copy*BUF_W+:BUF_W] <= {BUF_W{1'b0}};
        frame_beat_copy_reg[frame_copy*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
        send_ptr_copy_reg[frame_copy*BUF_W+:BUF_W] <= {BUF_W{1'b0}};
      end else if (group_free[frame_copy]) begin
        frame_data_copy_reg[frame_copy] <= frame_data_advance[group_arriving[frame_copy]];
        frame_buf_copy_reg[frame_copy*BUF_W+:BUF_W] <= frame_buf_advance;
        frame_beat_copy_reg[frame_copy*IDX_W+:IDX_W] <=
            frame_beat_advance[group_arriving[frame_copy]*IDX_W+:IDX_W];
        send_ptr_copy_reg[frame_copy*BUF_W+:BUF_W] <=
            send_ptr_advance[group_arriving[frame_copy]*BUF_W+:BUF_W];
      end
    end
  end

  // Frame content for a control flit and for a data flit
  wire [CONTENT_W-1:0] content_control = {control_now, header_control, link_state_now};
  wire [CONTENT_W-1:0] content_data = {{CTL_W{1'b0}}, header_data, link_state_now};
  wire [CONTENT_W-1:0] content;

  assign {frame_control, frame_header, frame_link_state} = content;

  localparam SOURCES = BUFFERS + 1;
  localparam CONTROL_SOURCE = BUFFERS;

  genvar group;
  genvar select_beat;
  genvar select_source;
  generate
    for (group = 0; group < FRAME_COPIES; group = group + 1) begin : g_group
      wire free = group_free[group];
      wire arriving = group_arriving[group];
      wire start = !frame_active_copy_reg[group];
      (* keep *)wire data_start_static = start && head_ready_by[0];
      (* keep *)wire data_start_cut = start && head_ready_by[1];

      if (group < OUT_GROUPS) begin : g_out
        localparam LSB = group * OUT_GROUP_W;
        localparam [`TRO_FRAME_BEATS*WORDS*OUT_GROUP_W-1:0] MASKS = word_masks(LSB);

        wire group_data = frame_data_copy_reg[group];
        wire [BUF_W-1:0] group_buf = frame_buf_copy_reg[group*BUF_W+:BUF_W];
        wire [IDX_W-1:0] group_beat = frame_beat_copy_reg[group*IDX_W+:IDX_W];
        wire [BUF_W-1:0] group_send = send_ptr_copy_reg[group*BUF_W+:BUF_W];

        // Store read as this group sees it
        wire st_group_live = st_active_copies[group] && !st_orphan_copies[group];
        wire [BUF_W-1:0] st_group_owner = st_owner_copies[group*BUF_W+:BUF_W];
        wire [IDX_W-1:0] st_group_word = st_word_copies[group*IDX_W+:IDX_W];

        // First beat, from the store word when the head's first word cuts
        // through
        wire head_cut = st_group_live && (st_group_owner == group_send) &&
            (st_group_word == {IDX_W{1'b0}});
        reg [FIRST_LOW_W-1:0] head_low;
        integer head;
        always @(*) begin
          head_low = {FIRST_LOW_W{1'b0}};
          for (head = 0; head < BUFFERS; head = head + 1) begin
            head_low = head_low | ({FIRST_LOW_W{group_send == head[BUF_W-1:0]}} &
                buf_payload[head*PAYLOAD_W+:FIRST_LOW_W]);
          end
        end
        // Each group reads only its own slice of the first beat
        /* verilator lint_off UNUSEDSIGNAL */
        wire [BEAT_W-1:0] first_buffered = {head_low, header_data};
        wire [BEAT_W-1:0] first_store = {
          head_cut ? m_rd_data[FIRST_LOW_W-1:0] : head_low, header_data
        };
        /* verilator lint_on UNUSEDSIGNAL */
        wire [OUT_GROUP_W-1:0] first_from_buffer = first_buffered[LSB+:OUT_GROUP_W];
        wire [OUT_GROUP_W-1:0] first_from_store = first_store[LSB+:OUT_GROUP_W];

        // Next beat, with the payload word arriving this cycle passed on.
        // Source and beat are decoded together into kept selects, so that
        // each select drives only this group's bits.
        (* keep *) wire [SOURCES*`TRO_FRAME_BEATS-1:0] beat_select;

        for (
            select_beat = 0; select_beat < `TRO_FRAME_BEATS; select_beat = select_beat + 1
        ) begin : g_beat
          for (
              select_source = 0; select_source < SOURCES; select_source = select_source + 1
          ) begin : g_source
            if (select_source == CONTROL_SOURCE) begin : g_control
              assign beat_select[select_source*`TRO_FRAME_BEATS+select_beat] = !group_data &&
                  (group_beat == select_beat);
            end else begin : g_data
              assign beat_select[select_source*`TRO_FRAME_BEATS+select_beat] = group_data &&
                  (group_buf == select_source) && (group_beat == select_beat);
            end
          end
        end

        wire frame_cut = group_data && st_group_live && (st_group_owner == group_buf);
        reg [OUT_GROUP_W-1:0] beat_from_buffer;
        reg [OUT_GROUP_W-1:0] beat_from_store;
        reg [OUT_GROUP_W-1:0] store_words;
        reg [OUT_GROUP_W-1:0] cut_mask;
        integer beat;
        integer source;
        integer word;
        always @(*) begin
          beat_from_buffer = {OUT_GROUP_W{1'b0}};
          store_words = {OUT_GROUP_W{1'b0}};
          cut_mask = {OUT_GROUP_W{1'b0}};
          for (beat = 0; beat < `TRO_FRAME_BEATS; beat = beat + 1) begin
            beat_from_buffer = beat_from_buffer |
                ({OUT_GROUP_W{beat_select[CONTROL_SOURCE*`TRO_FRAME_BEATS+beat]}} &
                control_body[beat*BEAT_W+LSB+:OUT_GROUP_W]);
            for (source = 0; source < BUFFERS; source = source + 1) begin
              beat_from_buffer = beat_from_buffer |
                  ({OUT_GROUP_W{beat_select[source*`TRO_FRAME_BEATS+beat]}} &
                  buffer_bodies[source*FRAME_W+beat*BEAT_W+LSB+:OUT_GROUP_W]);
            end
            store_words = store_words | ({OUT_GROUP_W{group_beat == beat[IDX_W-1:0]}} &
                store_body[beat*BEAT_W+LSB+:OUT_GROUP_W]);
            for (word = 0; word < WORDS; word = word + 1) begin
              cut_mask = cut_mask | ({OUT_GROUP_W{frame_cut && (group_beat == beat[IDX_W-1:0]) &&
                  (st_group_word == word[IDX_W-1:0])}} &
                  MASKS[(beat*WORDS+word)*OUT_GROUP_W+:OUT_GROUP_W]);
            end
          end
          beat_from_store = (beat_from_buffer & ~cut_mask) | (store_words & cut_mask);
        end

        // Output beat. The advances are kept nets, so that the frame ready
        // and the store word valid select between them last.
        (* keep *) wire load_static = !start && beat_ready_by[0];
        (* keep *) wire load_cut = !start && beat_ready_by[1];
        reg [OUT_GROUP_W-1:0] data_reg;
        (* keep *) wire [OUT_GROUP_W-1:0] advance_static = !run ? data_reg : start ?
            (data_start_static ? first_from_buffer : first_control[LSB+:OUT_GROUP_W]) :
            (load_static ? beat_from_buffer : data_reg);
        (* keep *) wire [OUT_GROUP_W-1:0] advance_cut = !run ? data_reg : start ?
            (data_start_cut ? first_from_store : first_control[LSB+:OUT_GROUP_W]) :
            (load_cut ? beat_from_store : data_reg);

        always @(posedge clk) begin
          if (free) begin
            data_reg <= arriving ? advance_cut : advance_static;
          end
        end

        assign out_data[LSB+:OUT_GROUP_W] = data_reg;
      end else begin : g_content
        // Header, control content and link-state word of the frame
        localparam LSB = (group - OUT_GROUPS) * CONTENT_GROUP_W;

        (* keep *) wire load = free && run && start;
        reg [CONTENT_GROUP_W-1:0] data_reg;
        wire [CONTENT_GROUP_W-1:0] content_static = data_start_static ?
            content_data[LSB+:CONTENT_GROUP_W] : content_control[LSB+:CONTENT_GROUP_W];
        wire [CONTENT_GROUP_W-1:0] content_cut = data_start_cut ?
            content_data[LSB+:CONTENT_GROUP_W] : content_control[LSB+:CONTENT_GROUP_W];

        always @(posedge clk) begin
          if (load) begin
            data_reg <= arriving ? content_cut : content_static;
          end
        end

        assign content[LSB+:CONTENT_GROUP_W] = data_reg;
      end
    end
  endgenerate

endmodule

`include "tro_defs.vh"

// Link transmit of one path. We take new flits and replays into three payload
// buffers in order, fill them from the flit store or the replay data bus, and
// at every block boundary send the oldest flit whose payload has started to
// arrive (all of it for a replay), or else a control flit. With one buffer on
// the line, the other two let the next flit's read start a whole block before
// its boundary, so store arbitration rarely costs a block. A new flit's frame
// cuts through, so a payload word can go to the encoder in the cycle after it
// arrives, and the CRC is folded one payload word a cycle into the buffer.
module tro_link_tx (
    input wire clk,
    input wire rst_n,
    input wire restart,
    input wire flush,

    // Configuration and path state
    input wire [`TRO_BUNDLE_ID_W-1:0] cfg_bundle,
    input wire [ `TRO_POSITION_W-1:0] cfg_position,
    input wire                        tx_enable,
    input wire                        tx_epoch,

    // New flits from the multipath scheduler
    input  wire                   s_desc_valid,
    output wire                   s_desc_ready,
    input  wire [`TRO_DESC_W-1:0] s_desc,

    // Replays assigned to this path
    input  wire                   s_replay_valid,
    output wire                   s_replay_ready,
    input  wire [ `TRO_REF_W-1:0] s_replay_ref,
    input  wire [`TRO_DESC_W-1:0] s_replay_desc,

    // Flit store read port
    output wire                      m_rd_req,
    output wire [`TRO_SLOT_ID_W-1:0] m_rd_slot,
    input  wire                      m_rd_grant,
    input  wire                      m_rd_valid,
    input  wire [   `TRO_BEAT_W-1:0] m_rd_data,

    // Replay data read bus
    output wire                   m_rbus_req,
    output wire [ `TRO_REF_W-1:0] m_rbus_ref,
    input  wire                   m_rbus_grant,
    input  wire                   m_rbus_valid,
    input  wire [`TRO_BEAT_W-1:0] m_rbus_data,

    // Transmissions recorded by the path's replay buffer
    output wire                        m_sent_valid,
    output wire                        m_sent_new,
    output wire [      `TRO_REF_W-1:0] m_sent_ref,
    output wire [     `TRO_DESC_W-1:0] m_sent_desc,
    input  wire [      `TRO_PSN_W-1:0] next_psn,
    input  wire [      `TRO_PSN_W-1:0] psn_low,
    output wire [      `TRO_PSN_W-1:0] flush_psn,
    input  wire [`TRO_REPLAY_ID_W-1:0] free_entry,
    output wire                        m_copy_valid,
    output wire [`TRO_REPLAY_ID_W-1:0] m_copy_entry,
    output wire [ `TRO_BEAT_IDX_W-1:0] m_copy_beat,
    output wire [     `TRO_BEAT_W-1:0] m_copy_data,

    // Piggybacked content
    input wire [`TRO_POSITIONS*`TRO_WIN_W-1:0] windows,
    input wire [   `TRO_VCS*`TRO_CREDIT_W-1:0] credit_count,
    input wire [        `TRO_LINK_STATE_W-1:0] ls_word,
    input wire [           `TRO_POSITIONS-1:0] rx_health,
    input wire [              `TRO_SLOT_W-1:0] ctl_info,

    // Frame beats to the encoder
    output wire                         m_frame_valid,
    input  wire                         m_frame_ready,
    output wire [  `TRO_BEAT_IDX_W-1:0] m_frame_beat,
    output wire [`TRO_FRAME_BEAT_W-1:0] m_frame_data,

    output wire stat_flit_tx
);

  localparam BUFFERS = 3;
  localparam BUF_W = 2;
  localparam [BUF_W-1:0] LAST_BUFFER = BUFFERS - 1;
  localparam WORDS = `TRO_STORE_BEATS;
  localparam WORD_W = `TRO_BEAT_W;
  localparam IDX_W = `TRO_BEAT_IDX_W;
  localparam DESC_W = `TRO_DESC_W;
  localparam BSN_W = `TRO_BSN_W;
  localparam NODE_W = `TRO_NODE_W;
  localparam FIELDS_W = 1 + BSN_W + NODE_W;
  localparam REF_W = `TRO_REF_W;
  localparam PSN_W = `TRO_PSN_W;
  localparam ENTRY_W = `TRO_REPLAY_ID_W;
  localparam SLOT_ID_W = `TRO_SLOT_ID_W;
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
  localparam [IDX_W-1:0] LAST_WORD = WORDS - 1;
  localparam LAST_BEAT_INDEX = `TRO_FRAME_BEATS - 1;
  localparam CRC_BEAT_INDEX = `TRO_FRAME_BEATS - 2;
  localparam [IDX_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[IDX_W-1:0];
  localparam [IDX_W-1:0] CRC_BEAT = CRC_BEAT_INDEX[IDX_W-1:0];
  localparam [IDX_W-1:0] ALL_WORDS = WORDS;
  localparam [31:0] CRC_POLY = 32'hedb88320;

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

  wire run = rst_n && !restart && tx_enable;

  // Reads still open when the transmitter stops become orphans
  wire stop = restart || !tx_enable;

  // Taking flits

  reg [BUFFERS-1:0] occupied_reg;
  reg [BUF_W-1:0] take_ptr_reg;
  reg [BUF_W-1:0] send_ptr_reg;
  reg [BUFFERS-1:0] buf_new_reg;
  reg [BUFFERS*PSN_W-1:0] buf_psn_reg;
  reg [BUFFERS*FIELDS_W-1:0] buf_fields_reg;

  reg st_queue_valid_reg;
  reg st_queue_orphan_reg;
  reg st_req_reg;
  reg st_req_orphan_reg;
  reg st_pend_reg;
  reg st_pend_orphan_reg;
  reg st_active_reg;
  reg st_orphan_reg;
  reg rb_queue_valid_reg;
  reg rb_req_reg;
  reg rb_active_reg;
  reg rb_orphan_reg;

  // A flush drops every flit held here except a data frame already on the
  // line. The data frame that starts in the flush cycle counts as on the line.
  wire keep_frame;
  wire [BUF_W-1:0] keep_buf;

  // A read left over from before a restart or a flush must end before its
  // buffer is used again
  wire rb_busy = rb_req_reg || rb_active_reg;
  wire orphan_pending = (st_queue_valid_reg && st_queue_orphan_reg) ||
      (st_req_reg && st_req_orphan_reg) || (st_pend_reg && st_pend_orphan_reg) ||
      (st_active_reg && st_orphan_reg) || (rb_busy && rb_orphan_reg);
  wire take_allowed = run && !flush && !occupied_reg[take_ptr_reg] && !orphan_pending;

  assign s_replay_ready = take_allowed && !rb_queue_valid_reg;
  assign s_desc_ready   = take_allowed && !st_queue_valid_reg && !s_replay_valid;

  wire take_replay = s_replay_valid && s_replay_ready;
  wire take_new = s_desc_valid && s_desc_ready;
  wire take = take_replay || take_new;
  wire [DESC_W-1:0] take_desc = take_replay ? s_replay_desc : s_desc;
  wire [REF_W-1:0] new_ref = {
    {(REF_W - ENTRY_W - `TRO_PATH_ID_W) {1'b0}}, free_entry, {`TRO_PATH_ID_W{1'b0}}
  };

  assign m_sent_valid = take;
  assign m_sent_new   = take_new;
  assign m_sent_ref   = take_replay ? s_replay_ref : new_ref;
  assign m_sent_desc  = take_desc;

  // Flit store reads. A read waits in a queue, raises its request, waits
  // after its grant while the previous read still delivers, and then takes
  // its six words. The next request rises once the previous read is past
  // word 3, so its words cannot overlap. A read runs to its end and copies
  // into the replay RAM through a restart, because the replay buffer has
  // recorded the flit.

  reg [SLOT_ID_W-1:0] st_queue_slot_reg;
  reg [  ENTRY_W-1:0] st_queue_entry_reg;
  reg [    BUF_W-1:0] st_queue_owner_reg;
  reg [SLOT_ID_W-1:0] st_slot_reg;
  reg [  ENTRY_W-1:0] st_req_entry_reg;
  reg [    BUF_W-1:0] st_req_owner_reg;
  reg [  ENTRY_W-1:0] st_pend_entry_reg;
  reg [    BUF_W-1:0] st_pend_owner_reg;
  reg [  ENTRY_W-1:0] st_entry_reg;
  reg [    BUF_W-1:0] st_owner_reg;
  reg [    IDX_W-1:0] st_word_reg;

  localparam [IDX_W-1:0] OVERLAP_WORD = WORDS - 3;

  // Store reads of dropped flits still run, as orphans, because the store
  // frees the slot of a taken flit only when it has been read
  wire drop_queue = flush && !(keep_frame && (st_queue_owner_reg == keep_buf));
  wire drop_req = flush && !(keep_frame && (st_req_owner_reg == keep_buf));
  wire drop_pend = flush && !(keep_frame && (st_pend_owner_reg == keep_buf));
  wire drop_active = flush && !(keep_frame && (st_owner_reg == keep_buf));

  wire st_word = st_active_reg && m_rd_valid;
  wire st_last = st_word && (st_word_reg == LAST_WORD);
  wire st_write = st_word && !st_orphan_reg;
  wire st_active_free = !st_active_reg || st_last;
  wire st_near_end = (st_word_reg > OVERLAP_WORD) || (st_word && (st_word_reg == OVERLAP_WORD));
  wire st_req_free = !st_req_reg && !st_pend_reg && (!st_active_reg || st_near_end);
  wire st_load = st_req_free && (st_queue_valid_reg || take_new);
  wire st_grant = st_req_reg && m_rd_grant;
  wire st_grant_active = st_grant && st_active_free;
  wire st_pend_active = st_pend_reg && st_active_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      st_queue_valid_reg <= 1'b0;
      st_queue_orphan_reg <= 1'b0;
      st_req_reg <= 1'b0;
      st_req_orphan_reg <= 1'b0;
      st_pend_reg <= 1'b0;
      st_pend_orphan_reg <= 1'b0;
      st_active_reg <= 1'b0;
      st_orphan_reg <= 1'b0;
      st_word_reg <= {IDX_W{1'b0}};
    end else begin
      // Active read
      if (st_pend_active) begin
        st_active_reg <= 1'b1;
        st_orphan_reg <= st_pend_orphan_reg || stop || drop_pend;
        st_word_reg   <= {IDX_W{1'b0}};
      end else if (st_grant_active) begin
        st_active_reg <= 1'b1;
        st_orphan_reg <= st_req_orphan_reg || stop || drop_req;
        st_word_reg   <= {IDX_W{1'b0}};
      end else begin
        if (st_last) begin
          st_active_reg <= 1'b0;
        end
        if (st_word) begin
          st_word_reg <= st_word_reg + 1'b1;
        end
        if (stop || drop_active) begin
          st_orphan_reg <= 1'b1;
        end
      end

      // Granted read waiting for the active one
      if (st_grant && !st_grant_active) begin
        st_pend_reg <= 1'b1;
        st_pend_orphan_reg <= st_req_orphan_reg || stop || drop_req;
      end else begin
        if (st_pend_active) begin
          st_pend_reg <= 1'b0;
        end
        if (stop || drop_pend) begin
          st_pend_orphan_reg <= 1'b1;
        end
      end

      // Request
      if (st_load) begin
        st_req_reg <= 1'b1;
        st_req_orphan_reg <= st_queue_valid_reg && (st_queue_orphan_reg || stop || drop_queue);
      end else begin
        if (st_grant) begin
          st_req_reg <= 1'b0;
        end
        if (stop || drop_req) begin
          st_req_orphan_reg <= 1'b1;
        end
      end

      // Queue
      if (st_load && st_queue_valid_reg) begin
        st_queue_valid_reg <= take_new;
      end else if (take_new && !st_load) begin
        st_queue_valid_reg <= 1'b1;
      end
      if (take_new) begin
        st_queue_orphan_reg <= 1'b0;
      end else if (stop || drop_queue) begin
        st_queue_orphan_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (st_pend_active) begin
      st_entry_reg <= st_pend_entry_reg;
      st_owner_reg <= st_pend_owner_reg;
    end else if (st_grant_active) begin
      st_entry_reg <= st_req_entry_reg;
      st_owner_reg <= st_req_owner_reg;
    end

    if (st_grant && !st_grant_active) begin
      st_pend_entry_reg <= st_req_entry_reg;
      st_pend_owner_reg <= st_req_owner_reg;
    end

    if (st_load) begin
      st_slot_reg <= st_queue_valid_reg ? st_queue_slot_reg : s_desc[`TRO_DESC_SLOT];
      st_req_entry_reg <= st_queue_valid_reg ? st_queue_entry_reg : free_entry;
      st_req_owner_reg <= st_queue_valid_reg ? st_queue_owner_reg : take_ptr_reg;
    end

    if (take_new) begin
      st_queue_slot_reg  <= s_desc[`TRO_DESC_SLOT];
      st_queue_entry_reg <= free_entry;
      st_queue_owner_reg <= take_ptr_reg;
    end
  end

  // Copy into the replay RAM
  reg               copy_valid_reg;
  reg [ENTRY_W-1:0] copy_entry_reg;
  reg [  IDX_W-1:0] copy_beat_reg;
  reg [ WORD_W-1:0] copy_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_valid_reg <= 1'b0;
    end else begin
      copy_valid_reg <= st_word;
    end
  end

  always @(posedge clk) begin
    if (st_word) begin
      copy_entry_reg <= st_entry_reg;
      copy_beat_reg  <= st_word_reg;
      copy_data_reg  <= m_rd_data;
    end
  end

  assign m_rd_req = rst_n && st_req_reg;
  assign m_rd_slot = st_slot_reg;
  assign m_copy_valid = rst_n && copy_valid_reg;
  assign m_copy_entry = copy_entry_reg;
  assign m_copy_beat = copy_beat_reg;
  assign m_copy_data = copy_data_reg;

  // Replay data bus reads. A queued read is dropped by a restart, but a
  // request already raised is held to its grant and its beats are absorbed.

  reg [REF_W-1:0] rb_queue_ref_reg;
  reg [BUF_W-1:0] rb_queue_owner_reg;
  reg [REF_W-1:0] rb_ref_reg;
  reg [BUF_W-1:0] rb_owner_reg;
  reg [IDX_W-1:0] rb_word_reg;

  wire rb_word = rb_active_reg && m_rbus_valid;
  wire rb_last = rb_word && (rb_word_reg == LAST_WORD);
  wire rb_load = (!rb_busy || rb_last) && ((rb_queue_valid_reg && !stop && !flush) || take_replay);

  // A replay frame starts only with all its words in, so no replay read
  // belongs to the frame a flush keeps
  wire rb_drop = stop || flush;
  wire rb_write = rb_word && !rb_orphan_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_queue_valid_reg <= 1'b0;
      rb_req_reg <= 1'b0;
      rb_active_reg <= 1'b0;
      rb_orphan_reg <= 1'b0;
      rb_word_reg <= {IDX_W{1'b0}};
    end else begin
      if (rb_req_reg && m_rbus_grant) begin
        rb_req_reg <= 1'b0;
        rb_active_reg <= 1'b1;
        rb_word_reg <= {IDX_W{1'b0}};
      end

      if (rb_word) begin
        rb_word_reg <= rb_word_reg + 1'b1;
        if (rb_last) begin
          rb_active_reg <= 1'b0;
        end
      end

      if (rb_drop) begin
        rb_orphan_reg <= 1'b1;
      end

      if (rb_load) begin
        rb_req_reg <= 1'b1;
        rb_orphan_reg <= 1'b0;
      end

      if (rb_drop) begin
        rb_queue_valid_reg <= 1'b0;
      end else if (rb_load && rb_queue_valid_reg) begin
        rb_queue_valid_reg <= take_replay;
      end else if (take_replay && !rb_load) begin
        rb_queue_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rb_load) begin
      rb_ref_reg   <= rb_queue_valid_reg ? rb_queue_ref_reg : s_replay_ref;
      rb_owner_reg <= rb_queue_valid_reg ? rb_queue_owner_reg : take_ptr_reg;
    end

    if (take_replay) begin
      rb_queue_ref_reg   <= s_replay_ref;
      rb_queue_owner_reg <= take_ptr_reg;
    end
  end

  assign m_rbus_req = rst_n && rb_req_reg;
  assign m_rbus_ref = rb_ref_reg;

  // Payload buffers

  wire [31:0] st_term;
  wire [31:0] rb_term;

  tro_crc32_data #(
      .DATA_W(WORD_W)
  ) u_store_term (
      .data    (m_rd_data),
      .crc_term(st_term)
  );

  tro_crc32_data #(
      .DATA_W(WORD_W)
  ) u_replay_term (
      .data    (m_rbus_data),
      .crc_term(rb_term)
  );

  wire [BUFFERS*PAYLOAD_W-1:0] buf_payload;
  wire [    BUFFERS*IDX_W-1:0] buf_words_in;
  wire [       BUFFERS*32-1:0] buf_crc;

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      wire from_store = st_write && (st_owner_reg == buffer);
      wire from_replay = rb_write && (rb_owner_reg == buffer);

      tro_ltx_buffer u_buffer (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (take && (take_ptr_reg == buffer)),
          .s_word_valid(from_store || from_replay),
          .s_word_index(from_store ? st_word_reg : rb_word_reg),
          .s_word_data (from_store ? m_rd_data : m_rbus_data),
          .s_word_term (from_store ? st_term : rb_term),
          .payload     (buf_payload[buffer*PAYLOAD_W+:PAYLOAD_W]),
          .words_in    (buf_words_in[buffer*IDX_W+:IDX_W]),
          .payload_crc (buf_crc[buffer*32+:32])
      );
    end
  endgenerate

  // Buffer order and contents
  always @(posedge clk) begin
    if (take) begin
      buf_psn_reg[take_ptr_reg*PSN_W+:PSN_W] <= next_psn;
      buf_fields_reg[take_ptr_reg*FIELDS_W+:FIELDS_W] <= {
        take_desc[`TRO_DESC_DEST], take_desc[`TRO_DESC_BSN], take_desc[`TRO_DESC_VC]
      };
    end
  end

  // Next frame: the oldest flit once it can start, or a control flit

  reg out_valid_reg;
  reg [IDX_W-1:0] out_beat_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg frame_active_reg;
  reg [IDX_W-1:0] frame_beat_reg;
  reg frame_data_reg;
  reg [BUF_W-1:0] frame_buf_reg;

  wire out_free = !out_valid_reg || m_frame_ready;

  wire [BUF_W-1:0] take_ptr_next = (take_ptr_reg == LAST_BUFFER) ? {BUF_W{1'b0}} : take_ptr_reg + 1'b1;
  wire [BUF_W-1:0] send_ptr_next = (send_ptr_reg == LAST_BUFFER) ? {BUF_W{1'b0}} : send_ptr_reg + 1'b1;

  wire head_occupied = occupied_reg[send_ptr_reg];
  wire head_new = buf_new_reg[send_ptr_reg];
  wire [IDX_W-1:0] head_words_in = buf_words_in[send_ptr_reg*IDX_W+:IDX_W];
  wire                       head_first_arriving = st_write && (st_owner_reg == send_ptr_reg) &&
      (st_word_reg == {IDX_W{1'b0}});
  wire                       head_ready = head_occupied && (head_new ?
      ((head_words_in != {IDX_W{1'b0}}) || head_first_arriving) : (head_words_in == ALL_WORDS));
  wire [FIELDS_W-1:0] head_fields = buf_fields_reg[send_ptr_reg*FIELDS_W+:FIELDS_W];
  wire [PSN_W-1:0] head_psn = buf_psn_reg[send_ptr_reg*PSN_W+:PSN_W];

  wire frame_start = run && out_free && !frame_active_reg;
  wire start_data = frame_start && head_ready;

  assign keep_frame = (frame_active_reg && frame_data_reg) || start_data;
  assign keep_buf   = frame_active_reg ? frame_buf_reg : send_ptr_reg;

  // A control flit names the PSN of a flit still waiting, because that flit
  // goes out next and the partner must not read its PSN as lost
  wire [PSN_W-1:0] control_psn = head_occupied ? head_psn : next_psn;

  // PSN of the oldest flit not on the line by the end of this cycle, which a control flit
  // may have named. PSN_LOW never passes it, and the path goes on from it after a flush.
  wire [PSN_W-1:0] head_psn_next = head_psn + 1'b1;
  assign flush_psn = start_data ? head_psn_next : control_psn;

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

  // Header
  reg [HDR_W-1:0] header_now;
  always @(*) begin
    header_now = {HDR_W{1'b0}};
    header_now[`TRO_HDR_KIND] = start_data ? `TRO_KIND_DATA : `TRO_KIND_CONTROL;
    header_now[`TRO_HDR_EPOCH] = tx_epoch;
    header_now[`TRO_HDR_PSN] = start_data ? head_psn : control_psn;
    if (start_data) begin
      header_now[`TRO_HDR_VC]   = head_fields[0];
      header_now[`TRO_HDR_BSN]  = head_fields[BSN_W:1];
      header_now[`TRO_HDR_DEST] = head_fields[FIELDS_W-1-:NODE_W];
    end
    header_now[`TRO_HDR_ACK_PATH] = ack_position;
    {header_now[`TRO_HDR_ACK_MAP], header_now[`TRO_HDR_ACK_CHUNK], header_now[`TRO_HDR_ACK_NAK],
     header_now[`TRO_HDR_ACK_BASE], header_now[`TRO_HDR_ACK_EPOCH]} = ack_record;
    header_now[`TRO_HDR_CREDIT_VC] = credit_vc_reg;
    header_now[`TRO_HDR_CREDIT_COUNT] = credit_now;
    header_now[`TRO_HDR_RX_HEALTH] = rx_health;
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

  // First beat, straight from an arriving payload word when it cuts through
  wire [FIRST_LOW_W-1:0] head_word0 = head_first_arriving ? m_rd_data[FIRST_LOW_W-1:0] :
      buf_payload[send_ptr_reg*PAYLOAD_W+:FIRST_LOW_W];
  wire [FIRST_LOW_W-1:0] first_low = start_data ? head_word0 : control_now[FIRST_LOW_W-1:0];
  wire [BEAT_W-1:0] first_beat = {first_low, header_now};

  // Frame in progress

  reg [HDR_W-1:0] header_reg;
  reg [LS_W-1:0] link_state_reg;
  reg [CTL_W-1:0] control_reg;
  reg [CRC_W-1:0] crc_term_reg;
  reg [LAST_TAIL_W-1:0] frame_crc_reg;

  // Header, control content and link-state word in the CRC. The payload of a
  // data flit adds its own term, advanced over the trailer word.
  wire [COVER_W-1:0] fixed_part = {
    link_state_reg, {(PAYLOAD_W - CTL_W) {1'b0}}, control_reg, header_reg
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

  wire [CRC_W-1:0] frame_payload_crc = frame_data_reg ? buf_crc[frame_buf_reg*32+:32] : 32'd0;
  wire [CRC_W-1:0] payload_advanced;

  tro_crc32_state #(
      .DATA_W(LS_W)
  ) u_trailer_advance (
      .crc_in  (frame_payload_crc),
      .crc_term(payload_advanced)
  );

  wire    [    CRC_W-1:0] crc_now = ~(INIT_ADVANCED ^ crc_term_reg ^ payload_advanced);

  // Payload of the frame, with the word arriving this cycle passed straight on
  wire    [    IDX_W-1:0] frame_words_in = buf_words_in[frame_buf_reg*IDX_W+:IDX_W];
  wire    [PAYLOAD_W-1:0] frame_buffer = buf_payload[frame_buf_reg*PAYLOAD_W+:PAYLOAD_W];
  wire                    frame_arriving = st_write && (st_owner_reg == frame_buf_reg);
  reg     [PAYLOAD_W-1:0] frame_payload;
  integer                 word;
  always @(*) begin
    frame_payload = frame_buffer;
    for (word = 0; word < WORDS; word = word + 1) begin
      if (frame_arriving && (st_word_reg == word[IDX_W-1:0])) begin
        frame_payload[word*WORD_W+:WORD_W] = m_rd_data;
      end
    end
    if (!frame_data_reg) begin
      frame_payload = {{(PAYLOAD_W - CTL_W) {1'b0}}, control_reg};
    end
  end

  wire [BEAT_W*`TRO_FRAME_BEATS-1:0] frame_body = {
    {(BEAT_W - LAST_TAIL_W) {1'b0}},
    frame_crc_reg,
    crc_now[CRC_W-LAST_TAIL_W-1:0],
    link_state_reg,
    frame_payload,
    header_reg
  };
  wire [BEAT_W-1:0] next_beat_data = frame_body[frame_beat_reg*BEAT_W+:BEAT_W];

  // A data beat waits for the payload word it ends in, and the CRC beat for
  // the whole payload
  wire beat_word_in = (frame_words_in > frame_beat_reg) ||
      (frame_arriving && (st_word_reg == frame_beat_reg));
  wire next_beat_ready = !frame_data_reg || (frame_beat_reg == LAST_BEAT) ||
      ((frame_beat_reg == CRC_BEAT) ? (frame_words_in == ALL_WORDS) : beat_word_in);

  wire next_beat_load = run && out_free && frame_active_reg && next_beat_ready;
  wire buffer_done = next_beat_load && frame_data_reg && (frame_beat_reg == CRC_BEAT);

  // Control state

  reg stat_flit_reg;
  integer slot;
  always @(posedge clk) begin
    if (!run) begin
      occupied_reg <= {BUFFERS{1'b0}};
      take_ptr_reg <= {BUF_W{1'b0}};
      send_ptr_reg <= {BUF_W{1'b0}};
      buf_new_reg <= {BUFFERS{1'b0}};
      out_valid_reg <= 1'b0;
      out_beat_reg <= {IDX_W{1'b0}};
      frame_active_reg <= 1'b0;
      frame_beat_reg <= {IDX_W{1'b0}};
      frame_data_reg <= 1'b0;
      frame_buf_reg <= {BUF_W{1'b0}};
      rr_last_reg <= {POSITION_W{1'b0}};
      chunk_reg <= {(POSITIONS * CHUNK_W) {1'b0}};
      credit_vc_reg <= 1'b0;
      stat_flit_reg <= 1'b0;
    end else begin
      stat_flit_reg <= start_data;

      // Buffers. No flit is taken in a flush cycle, and the takes after it
      // follow the frame that the flush keeps.
      for (slot = 0; slot < BUFFERS; slot = slot + 1) begin
        if (take && (take_ptr_reg == slot[BUF_W-1:0])) begin
          occupied_reg[slot] <= 1'b1;
          buf_new_reg[slot]  <= take_new;
        end else if (buffer_done && (frame_buf_reg == slot[BUF_W-1:0])) begin
          occupied_reg[slot] <= 1'b0;
        end else if (flush && !(keep_frame && (keep_buf == slot[BUF_W-1:0]))) begin
          occupied_reg[slot] <= 1'b0;
        end
      end
      if (flush) begin
        take_ptr_reg <= start_data ? send_ptr_next : send_ptr_reg;
      end else if (take) begin
        take_ptr_reg <= take_ptr_next;
      end

      // Output register
      if (out_free) begin
        out_valid_reg <= frame_start || next_beat_load;
      end
      if (frame_start) begin
        out_beat_reg <= {IDX_W{1'b0}};
        frame_active_reg <= 1'b1;
        frame_beat_reg <= {{(IDX_W - 1) {1'b0}}, 1'b1};
        frame_data_reg <= start_data;
        frame_buf_reg <= send_ptr_reg;
        if (start_data) begin
          send_ptr_reg <= send_ptr_next;
        end
        if (|ack_candidates) begin
          rr_last_reg <= ack_position;
        end
        chunk_reg[ack_position*CHUNK_W+:CHUNK_W] <= ack_chunk + 1'b1;
        credit_vc_reg <= !credit_vc_reg;
      end else if (next_beat_load) begin
        out_beat_reg   <= frame_beat_reg;
        frame_beat_reg <= frame_beat_reg + 1'b1;
        if (frame_beat_reg == LAST_BEAT) begin
          frame_active_reg <= 1'b0;
        end
      end
    end
  end

  // Frame content
  always @(posedge clk) begin
    if (frame_start) begin
      out_data_reg <= first_beat;
      header_reg <= header_now;
      link_state_reg <= link_state_now;
      control_reg <= start_data ? {CTL_W{1'b0}} : control_now;
    end else if (next_beat_load) begin
      out_data_reg <= next_beat_data;
    end

    if (next_beat_load && (frame_beat_reg == CRC_BEAT)) begin
      frame_crc_reg <= crc_now[CRC_W-1-:LAST_TAIL_W];
    end
  end

  assign m_frame_valid = run && out_valid_reg;
  assign m_frame_beat  = out_beat_reg;
  assign m_frame_data  = out_data_reg;
  assign stat_flit_tx  = run && stat_flit_reg;

endmodule

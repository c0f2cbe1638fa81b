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

  // Register copies. A copy of a select register serves one group of bits,
  // so that no register and no late gate drives more than a few dozen loads.
  localparam WRITE_COPIES = 8;
  localparam OUT_GROUPS = 19;
  localparam OUT_GROUP_W = BEAT_W / OUT_GROUPS;
  localparam CONTENT_W = CTL_W + HDR_W + LS_W;
  localparam CONTENT_GROUPS = 20;
  localparam CONTENT_GROUP_W = CONTENT_W / CONTENT_GROUPS;
  localparam FRAME_COPIES = OUT_GROUPS + CONTENT_GROUPS;
  localparam ST_COPIES = WRITE_COPIES + OUT_GROUPS;
  localparam ST_ACTIVE_COPIES = ST_COPIES + CONTENT_GROUPS;
  localparam COPY_GROUP_W = WORD_W / WRITE_COPIES;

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

  // Active read
  reg st_active_next;
  reg st_orphan_next;
  reg [IDX_W-1:0] st_word_next;
  reg [BUF_W-1:0] st_owner_next;
  always @(*) begin
    st_active_next = st_active_reg;
    st_orphan_next = st_orphan_reg;
    st_word_next   = st_word_reg;
    st_owner_next  = st_owner_reg;
    if (st_pend_active) begin
      st_active_next = 1'b1;
      st_orphan_next = st_pend_orphan_reg || stop || drop_pend;
      st_word_next   = {IDX_W{1'b0}};
      st_owner_next  = st_pend_owner_reg;
    end else if (st_grant_active) begin
      st_active_next = 1'b1;
      st_orphan_next = st_req_orphan_reg || stop || drop_req;
      st_word_next   = {IDX_W{1'b0}};
      st_owner_next  = st_req_owner_reg;
    end else begin
      if (st_last) begin
        st_active_next = 1'b0;
      end
      if (st_word) begin
        st_word_next = st_word_reg + 1'b1;
      end
      if (stop || drop_active) begin
        st_orphan_next = 1'b1;
      end
    end
  end

  // Copies of the active read for the buffer writes and the frame groups
  (* keep *) reg [ST_ACTIVE_COPIES-1:0] st_active_copy_reg;
  (* keep *) reg [ST_COPIES-1:0] st_orphan_copy_reg;
  (* keep *) reg [ST_COPIES*IDX_W-1:0] st_word_copy_reg;
  (* keep *) reg [ST_COPIES*BUF_W-1:0] st_owner_copy_reg;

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
      st_active_copy_reg <= {ST_ACTIVE_COPIES{1'b0}};
      st_orphan_copy_reg <= {ST_COPIES{1'b0}};
      st_word_copy_reg <= {(ST_COPIES * IDX_W) {1'b0}};
    end else begin
      st_active_reg <= st_active_next;
      st_orphan_reg <= st_orphan_next;
      st_word_reg <= st_word_next;
      st_active_copy_reg <= {ST_ACTIVE_COPIES{st_active_next}};
      st_orphan_copy_reg <= {ST_COPIES{st_orphan_next}};
      st_word_copy_reg <= {ST_COPIES{st_word_next}};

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
    end else if (st_grant_active) begin
      st_entry_reg <= st_req_entry_reg;
    end
    st_owner_reg <= st_owner_next;
    st_owner_copy_reg <= {ST_COPIES{st_owner_next}};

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
  reg                copy_valid_reg;
  reg  [ENTRY_W-1:0] copy_entry_reg;
  reg  [  IDX_W-1:0] copy_beat_reg;
  wire [ WORD_W-1:0] copy_data;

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
    end
  end

  // Copy data in groups, each enabled through its own copy of the active bit
  genvar copy;
  generate
    for (copy = 0; copy < WRITE_COPIES; copy = copy + 1) begin : g_copy_data
      reg [COPY_GROUP_W-1:0] data_reg;

      always @(posedge clk) begin
        if (m_rd_valid && st_active_copy_reg[copy]) begin
          data_reg <= m_rd_data[copy*COPY_GROUP_W+:COPY_GROUP_W];
        end
      end

      assign copy_data[copy*COPY_GROUP_W+:COPY_GROUP_W] = data_reg;
    end
  endgenerate

  assign m_rd_req = rst_n && st_req_reg;
  assign m_rd_slot = st_slot_reg;
  assign m_copy_valid = rst_n && copy_valid_reg;
  assign m_copy_entry = copy_entry_reg;
  assign m_copy_beat = copy_beat_reg;
  assign m_copy_data = copy_data;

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

  // Active read
  reg rb_active_next;
  reg rb_orphan_next;
  reg [IDX_W-1:0] rb_word_next;
  reg [BUF_W-1:0] rb_owner_next;
  always @(*) begin
    rb_active_next = rb_active_reg;
    rb_orphan_next = rb_orphan_reg;
    rb_word_next   = rb_word_reg;
    rb_owner_next  = rb_owner_reg;
    if (rb_req_reg && m_rbus_grant) begin
      rb_active_next = 1'b1;
      rb_word_next   = {IDX_W{1'b0}};
    end
    if (rb_word) begin
      rb_word_next = rb_word_reg + 1'b1;
      if (rb_last) begin
        rb_active_next = 1'b0;
      end
    end
    if (rb_drop) begin
      rb_orphan_next = 1'b1;
    end
    if (rb_load) begin
      rb_orphan_next = 1'b0;
      rb_owner_next  = rb_queue_valid_reg ? rb_queue_owner_reg : take_ptr_reg;
    end
  end

  // Copies of the active read for the buffer writes
  (* keep *) reg [WRITE_COPIES-1:0] rb_active_copy_reg;
  (* keep *) reg [WRITE_COPIES-1:0] rb_orphan_copy_reg;
  (* keep *) reg [WRITE_COPIES*IDX_W-1:0] rb_word_copy_reg;
  (* keep *) reg [WRITE_COPIES*BUF_W-1:0] rb_owner_copy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_queue_valid_reg <= 1'b0;
      rb_req_reg <= 1'b0;
      rb_active_reg <= 1'b0;
      rb_orphan_reg <= 1'b0;
      rb_word_reg <= {IDX_W{1'b0}};
      rb_active_copy_reg <= {WRITE_COPIES{1'b0}};
      rb_orphan_copy_reg <= {WRITE_COPIES{1'b0}};
      rb_word_copy_reg <= {(WRITE_COPIES * IDX_W) {1'b0}};
    end else begin
      rb_active_reg <= rb_active_next;
      rb_orphan_reg <= rb_orphan_next;
      rb_word_reg <= rb_word_next;
      rb_active_copy_reg <= {WRITE_COPIES{rb_active_next}};
      rb_orphan_copy_reg <= {WRITE_COPIES{rb_orphan_next}};
      rb_word_copy_reg <= {WRITE_COPIES{rb_word_next}};

      if (rb_req_reg && m_rbus_grant) begin
        rb_req_reg <= 1'b0;
      end
      if (rb_load) begin
        rb_req_reg <= 1'b1;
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
      rb_ref_reg <= rb_queue_valid_reg ? rb_queue_ref_reg : s_replay_ref;
    end
    rb_owner_reg <= rb_owner_next;
    rb_owner_copy_reg <= {WRITE_COPIES{rb_owner_next}};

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

  // Each buffer gets the word a read writes next decoded from register
  // copies, so the word valids only gate the enables
  genvar buffer;
  genvar word_index;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      wire [WRITE_COPIES-1:0] store_target;
      wire replay_target = rb_active_reg && !rb_orphan_reg && (rb_owner_reg == buffer);
      wire [WORDS*WRITE_COPIES-1:0] store_select;
      wire [WORDS*WRITE_COPIES-1:0] replay_select;

      for (copy = 0; copy < WRITE_COPIES; copy = copy + 1) begin : g_copy
        assign store_target[copy] = st_active_copy_reg[copy] && !st_orphan_copy_reg[copy] &&
            (st_owner_copy_reg[copy*BUF_W+:BUF_W] == buffer);

        for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin : g_word
          assign store_select[word_index*WRITE_COPIES+copy] = store_target[copy] &&
              (st_word_copy_reg[copy*IDX_W+:IDX_W] == word_index);
          assign replay_select[word_index*WRITE_COPIES+copy] = rb_active_copy_reg[copy] &&
              !rb_orphan_copy_reg[copy] && (rb_owner_copy_reg[copy*BUF_W+:BUF_W] == buffer) &&
              (rb_word_copy_reg[copy*IDX_W+:IDX_W] == word_index);
        end
      end

      tro_ltx_buffer #(
          .GROUPS(WRITE_COPIES)
      ) u_buffer (
          .clk            (clk),
          .rst_n          (rst_n),
          .clear          (take && (take_ptr_reg == buffer)),
          .s_store_valid  (m_rd_valid),
          .s_store_target (store_target),
          .s_store_select (store_select),
          .s_store_data   (m_rd_data),
          .s_store_term   (st_term),
          .s_replay_valid (m_rbus_valid),
          .s_replay_target(replay_target),
          .s_replay_select(replay_select),
          .s_replay_data  (m_rbus_data),
          .s_replay_term  (rb_term),
          .payload        (buf_payload[buffer*PAYLOAD_W+:PAYLOAD_W]),
          .words_in       (buf_words_in[buffer*IDX_W+:IDX_W]),
          .payload_crc    (buf_crc[buffer*32+:32])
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
  wire [BEAT_W-1:0] out_data;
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

  wire [CRC_W-1:0] frame_payload_crc = frame_data_reg ? buf_crc[frame_buf_reg*32+:32] : 32'd0;
  wire [CRC_W-1:0] payload_advanced;

  tro_crc32_state #(
      .DATA_W(LS_W)
  ) u_trailer_advance (
      .crc_in  (frame_payload_crc),
      .crc_term(payload_advanced)
  );

  wire [CRC_W-1:0] crc_now = ~(INIT_ADVANCED ^ crc_term_reg ^ payload_advanced);

  wire [IDX_W-1:0] frame_words_in = buf_words_in[frame_buf_reg*IDX_W+:IDX_W];
  wire frame_arriving = st_write && (st_owner_reg == frame_buf_reg);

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

  always @(posedge clk) begin
    if (next_beat_load && (frame_beat_reg == CRC_BEAT)) begin
      frame_crc_reg <= crc_now[CRC_W-1-:LAST_TAIL_W];
    end
  end

  // Frame state once the encoder takes the output beat, without and with a
  // store word this cycle. Each group of frame bits keeps its own copies of
  // the state, so that the frame ready and the store valid select last.
  wire st_live = st_active_reg && !st_orphan_reg;
  wire head_static_ready = head_occupied &&
      (head_new ? (head_words_in != {IDX_W{1'b0}}) : (head_words_in == ALL_WORDS));
  wire head_cut_ready = head_occupied && head_new && st_live && (st_owner_reg == send_ptr_reg) &&
      (st_word_reg == {IDX_W{1'b0}});
  wire [1:0] head_ready_by = {head_static_ready || head_cut_ready, head_static_ready};

  wire beat_static_ready = !frame_data_reg || (frame_beat_reg == LAST_BEAT) ||
      ((frame_beat_reg == CRC_BEAT) ? (frame_words_in == ALL_WORDS) :
      (frame_words_in > frame_beat_reg));
  wire beat_cut_ready = frame_data_reg && (frame_beat_reg != LAST_BEAT) &&
      (frame_beat_reg != CRC_BEAT) && st_live && (st_owner_reg == frame_buf_reg) &&
      (st_word_reg == frame_beat_reg);
  wire [1:0] beat_ready_by = {beat_static_ready || beat_cut_ready, beat_static_ready};

  wire [1:0] out_valid_advance;
  wire [1:0] frame_active_advance;
  wire [1:0] frame_data_advance;
  wire [2*IDX_W-1:0] frame_beat_advance;
  wire [2*BUF_W-1:0] send_ptr_advance;
  wire [BUF_W-1:0] frame_buf_advance = frame_active_reg ? frame_buf_reg : send_ptr_reg;

  genvar arrive;
  generate
    for (arrive = 0; arrive < 2; arrive = arrive + 1) begin : g_advance
      wire load = frame_active_reg && beat_ready_by[arrive];

      assign out_valid_advance[arrive] = !frame_active_reg || load;
      assign frame_active_advance[arrive] = !(load && (frame_beat_reg == LAST_BEAT));
      assign frame_data_advance[arrive] = frame_active_reg ? frame_data_reg : head_ready_by[arrive];
      assign frame_beat_advance[arrive*IDX_W+:IDX_W] = !frame_active_reg ?
          {{(IDX_W - 1) {1'b0}}, 1'b1} : (load ? frame_beat_reg + 1'b1 : frame_beat_reg);
      assign send_ptr_advance[arrive*BUF_W+:BUF_W] =
          (!frame_active_reg && head_ready_by[arrive]) ? send_ptr_next : send_ptr_reg;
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
  (* keep *) wire [FRAME_COPIES-1:0] group_arriving = {FRAME_COPIES{m_rd_valid}} &
      st_active_copy_reg[ST_ACTIVE_COPIES-1:WRITE_COPIES];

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
      localparam ST_COPY = WRITE_COPIES + group;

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
        wire st_group_live = st_active_copy_reg[ST_COPY] && !st_orphan_copy_reg[ST_COPY];
        wire [BUF_W-1:0] st_group_owner = st_owner_copy_reg[ST_COPY*BUF_W+:BUF_W];
        wire [IDX_W-1:0] st_group_word = st_word_copy_reg[ST_COPY*IDX_W+:IDX_W];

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

  assign m_frame_valid = run && out_valid_reg;
  assign m_frame_beat  = out_beat_reg;
  assign m_frame_data  = out_data;
  assign stat_flit_tx  = run && stat_flit_reg;

endmodule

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
  localparam BEAT_W = `TRO_FRAME_BEAT_W;
  localparam PAYLOAD_W = `TRO_PAYLOAD_W;
  localparam [IDX_W-1:0] LAST_WORD = WORDS - 1;
  localparam LAST_BEAT_INDEX = `TRO_FRAME_BEATS - 1;
  localparam CRC_BEAT_INDEX = `TRO_FRAME_BEATS - 2;
  localparam [IDX_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[IDX_W-1:0];
  localparam [IDX_W-1:0] CRC_BEAT = CRC_BEAT_INDEX[IDX_W-1:0];
  localparam [IDX_W-1:0] ALL_WORDS = WORDS;

  // Register copies. A copy of a select register serves one group of bits,
  // so that no register and no late gate drives more than a few dozen loads.
  localparam WRITE_COPIES = 8;
  localparam OUT_GROUPS = 19;
  localparam CONTENT_GROUPS = 20;
  localparam FRAME_COPIES = OUT_GROUPS + CONTENT_GROUPS;
  localparam ST_COPIES = WRITE_COPIES + OUT_GROUPS;
  localparam ST_ACTIVE_COPIES = WRITE_COPIES + FRAME_COPIES;
  localparam COPY_GROUP_W = WORD_W / WRITE_COPIES;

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
  wire rb_queue_valid;
  wire rb_busy;
  wire rb_orphan;

  // A flush drops every flit held here except a data frame already on the
  // line. The data frame that starts in the flush cycle counts as on the line.
  wire keep_frame;
  wire [BUF_W-1:0] keep_buf;

  // A read left over from before a restart or a flush must end before its
  // buffer is used again
  wire orphan_pending = (st_queue_valid_reg && st_queue_orphan_reg) ||
      (st_req_reg && st_req_orphan_reg) || (st_pend_reg && st_pend_orphan_reg) ||
      (st_active_reg && st_orphan_reg) || (rb_busy && rb_orphan);
  wire take_allowed = run && !flush && !occupied_reg[take_ptr_reg] && !orphan_pending;

  assign s_replay_ready = take_allowed && !rb_queue_valid;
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

  // Replay data bus reads and payload buffers

  wire [BUFFERS*PAYLOAD_W-1:0] buf_payload;
  wire [    BUFFERS*IDX_W-1:0] buf_words_in;
  wire [       BUFFERS*32-1:0] buf_crc;

  tro_ltx_payload #(
      .BUFFERS     (BUFFERS),
      .BUF_W       (BUF_W),
      .WRITE_COPIES(WRITE_COPIES)
  ) u_payload (
      .clk             (clk),
      .rst_n           (rst_n),
      .stop            (stop),
      .flush           (flush),
      .take            (take),
      .take_replay     (take_replay),
      .take_ptr        (take_ptr_reg),
      .s_replay_ref    (s_replay_ref),
      .rb_queue_valid  (rb_queue_valid),
      .rb_busy         (rb_busy),
      .rb_orphan       (rb_orphan),
      .m_rbus_req      (m_rbus_req),
      .m_rbus_ref      (m_rbus_ref),
      .m_rbus_grant    (m_rbus_grant),
      .m_rbus_valid    (m_rbus_valid),
      .m_rbus_data     (m_rbus_data),
      .m_rd_valid      (m_rd_valid),
      .m_rd_data       (m_rd_data),
      .st_active_copies(st_active_copy_reg[WRITE_COPIES-1:0]),
      .st_orphan_copies(st_orphan_copy_reg[WRITE_COPIES-1:0]),
      .st_word_copies  (st_word_copy_reg[WRITE_COPIES*IDX_W-1:0]),
      .st_owner_copies (st_owner_copy_reg[WRITE_COPIES*BUF_W-1:0]),
      .buf_payload     (buf_payload),
      .buf_words_in    (buf_words_in),
      .buf_crc         (buf_crc)
  );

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

  // Frame in progress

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
      end else if (next_beat_load) begin
        out_beat_reg   <= frame_beat_reg;
        frame_beat_reg <= frame_beat_reg + 1'b1;
        if (frame_beat_reg == LAST_BEAT) begin
          frame_active_reg <= 1'b0;
        end
      end
    end
  end

  // Frame content and output beat

  wire crc_load = next_beat_load && (frame_beat_reg == CRC_BEAT);

  tro_ltx_frame #(
      .BUFFERS       (BUFFERS),
      .BUF_W         (BUF_W),
      .OUT_GROUPS    (OUT_GROUPS),
      .CONTENT_GROUPS(CONTENT_GROUPS)
  ) u_frame (
      .clk             (clk),
      .run             (run),
      .cfg_bundle      (cfg_bundle),
      .cfg_position    (cfg_position),
      .tx_epoch        (tx_epoch),
      .psn_low         (psn_low),
      .windows         (windows),
      .credit_count    (credit_count),
      .ls_word         (ls_word),
      .rx_health       (rx_health),
      .ctl_info        (ctl_info),
      .head_occupied   (head_occupied),
      .head_new        (head_new),
      .head_words_in   (head_words_in),
      .head_psn        (head_psn),
      .head_fields     (head_fields),
      .control_psn     (control_psn),
      .send_ptr        (send_ptr_reg),
      .send_ptr_next   (send_ptr_next),
      .frame_start     (frame_start),
      .frame_active    (frame_active_reg),
      .frame_data      (frame_data_reg),
      .frame_beat      (frame_beat_reg),
      .frame_buf       (frame_buf_reg),
      .frame_words_in  (frame_words_in),
      .crc_load        (crc_load),
      .st_active       (st_active_reg),
      .st_orphan       (st_orphan_reg),
      .st_owner        (st_owner_reg),
      .st_word         (st_word_reg),
      .st_active_copies(st_active_copy_reg[ST_ACTIVE_COPIES-1:WRITE_COPIES]),
      .st_orphan_copies(st_orphan_copy_reg[ST_COPIES-1:WRITE_COPIES]),
      .st_word_copies  (st_word_copy_reg[ST_COPIES*IDX_W-1:WRITE_COPIES*IDX_W]),
      .st_owner_copies (st_owner_copy_reg[ST_COPIES*BUF_W-1:WRITE_COPIES*BUF_W]),
      .m_rd_valid      (m_rd_valid),
      .m_rd_data       (m_rd_data),
      .buf_payload     (buf_payload),
      .buf_crc         (buf_crc),
      .m_frame_ready   (m_frame_ready),
      .out_data        (out_data)
  );

  assign m_frame_valid = run && out_valid_reg;
  assign m_frame_beat  = out_beat_reg;
  assign m_frame_data  = out_data;
  assign stat_flit_tx  = run && stat_flit_reg;

endmodule

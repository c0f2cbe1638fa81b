`include "tro_defs.vh"

// Payload buffers of link transmit and the replay data bus reads that fill
// them. Each buffer takes its words from the flit store read, which link
// transmit runs, or from the replay read kept here, and folds the payload CRC
// in one word a cycle. The write selects of a buffer are decoded from
// register copies of both reads, one copy per group of word bits.
module tro_ltx_payload #(
    parameter BUFFERS      = 3,
    parameter BUF_W        = 2,
    parameter WRITE_COPIES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire stop,
    input wire flush,

    // Flits taken
    input  wire                  take,
    input  wire                  take_replay,
    input  wire [     BUF_W-1:0] take_ptr,
    input  wire [`TRO_REF_W-1:0] s_replay_ref,
    output wire                  rb_queue_valid,
    output wire                  rb_busy,
    output wire                  rb_orphan,

    // Replay data read bus
    output wire                   m_rbus_req,
    output wire [ `TRO_REF_W-1:0] m_rbus_ref,
    input  wire                   m_rbus_grant,
    input  wire                   m_rbus_valid,
    input  wire [`TRO_BEAT_W-1:0] m_rbus_data,

    // Flit store read words and copies of the active read
    input wire                                    m_rd_valid,
    input wire [                 `TRO_BEAT_W-1:0] m_rd_data,
    input wire [                WRITE_COPIES-1:0] st_active_copies,
    input wire [                WRITE_COPIES-1:0] st_orphan_copies,
    input wire [WRITE_COPIES*`TRO_BEAT_IDX_W-1:0] st_word_copies,
    input wire [          WRITE_COPIES*BUF_W-1:0] st_owner_copies,

    // Buffer contents
    output wire [ BUFFERS*`TRO_PAYLOAD_W-1:0] buf_payload,
    output wire [BUFFERS*`TRO_BEAT_IDX_W-1:0] buf_words_in,
    output wire [             BUFFERS*32-1:0] buf_crc
);

  localparam WORDS = `TRO_STORE_BEATS;
  localparam WORD_W = `TRO_BEAT_W;
  localparam IDX_W = `TRO_BEAT_IDX_W;
  localparam REF_W = `TRO_REF_W;
  localparam PAYLOAD_W = `TRO_PAYLOAD_W;
  localparam [IDX_W-1:0] LAST_WORD = WORDS - 1;

  // Replay data bus reads. A queued read is dropped by a restart, but a
  // request already raised is held to its grant and its beats are absorbed.

  reg rb_queue_valid_reg;
  reg rb_req_reg;
  reg rb_active_reg;
  reg rb_orphan_reg;
  reg [REF_W-1:0] rb_queue_ref_reg;
  reg [BUF_W-1:0] rb_queue_owner_reg;
  reg [REF_W-1:0] rb_ref_reg;
  reg [BUF_W-1:0] rb_owner_reg;
  reg [IDX_W-1:0] rb_word_reg;

  assign rb_queue_valid = rb_queue_valid_reg;
  assign rb_busy = rb_req_reg || rb_active_reg;
  assign rb_orphan = rb_orphan_reg;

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
      rb_owner_next  = rb_queue_valid_reg ? rb_queue_owner_reg : take_ptr;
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
      rb_queue_owner_reg <= take_ptr;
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

  // Each buffer gets the word a read writes next decoded from register
  // copies, so the word valids only gate the enables
  genvar buffer;
  genvar copy;
  genvar word_index;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      wire [WRITE_COPIES-1:0] store_target;
      wire replay_target = rb_active_reg && !rb_orphan_reg && (rb_owner_reg == buffer);
      wire [WORDS*WRITE_COPIES-1:0] store_select;
      wire [WORDS*WRITE_COPIES-1:0] replay_select;

      for (copy = 0; copy < WRITE_COPIES; copy = copy + 1) begin : g_copy
        assign store_target[copy] = st_active_copies[copy] && !st_orphan_copies[copy] &&
            (st_owner_copies[copy*BUF_W+:BUF_W] == buffer);

        for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin : g_word
          assign store_select[word_index*WRITE_COPIES+copy] = store_target[copy] &&
              (st_word_copies[copy*IDX_W+:IDX_W] == word_index);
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
          .clear          (take && (take_ptr == buffer)),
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

endmodule

`include "tro_defs.vh"

module tro_soft_rx #(
    parameter PATHS    = `TRO_PATHS,
    parameter BUNDLES  = `TRO_BUNDLES,
    parameter DECODERS = `TRO_SOFT_DECODERS
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input wire [               BUNDLES-1:0] bundle_running,
    input wire [               BUNDLES-1:0] bundle_init,
    input wire [               BUNDLES-1:0] bundle_flush,

    // Decoded frames from the soft decoders
    input  wire [                  DECODERS-1:0] s_out_valid,
    output wire [                  DECODERS-1:0] s_out_ready,
    input  wire [  DECODERS*`TRO_BEAT_IDX_W-1:0] s_out_beat,
    input  wire [DECODERS*`TRO_FRAME_BEAT_W-1:0] s_out_data,
    input  wire [  DECODERS*`TRO_SOFT_TAG_W-1:0] s_out_tag,
    input  wire [                  DECODERS-1:0] s_out_ok,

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

    // Result events to the paths' link receive
    output wire [            PATHS-1:0] event_valid,
    output wire [`TRO_SOFT_EVENT_W-1:0] event_data,

    output wire [PATHS-1:0] stat_crc_error,
    output wire [PATHS-1:0] stat_flit_rx,
    output wire [PATHS-1:0] stat_soft_ok,
    output wire [PATHS-1:0] stat_soft_fail,
    output wire [PATHS-1:0] stat_discard
);

  // Flit check of the soft decoders' results. A frame is taken whole from
  // one decoder into one of two result entries. Each beat is registered
  // first, and from there its CRC runs and its payload words go to the
  // entry's buffer. Results then leave in order: a
  // good data flit of a running bundle asks the flit store for a slot,
  // streams its six words and commits, and every result ends with one event
  // to its path. A flit is kept only if its bundle ran, with no
  // initialization or timeout, from its slot request to its commit.

  localparam RESULTS = 2;
  localparam BEAT_W = `TRO_BEAT_IDX_W;
  localparam FRAME_BEAT_W = `TRO_FRAME_BEAT_W;
  localparam TAG_W = `TRO_SOFT_TAG_W;
  localparam PATH_W = `TRO_PATH_ID_W;
  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
  localparam WORDS = `TRO_STORE_BEATS;
  localparam WORD_ADDR_W = 3;
  localparam PREV_W = FRAME_BEAT_W - `TRO_HDR_W;
  localparam integer LAST_BEAT_INDEX = `TRO_FRAME_BEATS - 1;
  localparam integer LAST_WORD_INDEX = WORDS - 1;
  localparam [BEAT_W-1:0] FIRST_BEAT = 0;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];
  localparam [WORD_ADDR_W-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_ADDR_W-1:0];

  // Escalation tag inside the soft tag: {path, epoch, pad, arrival}
  localparam TAG_ARRIVAL_LSB = 0;
  localparam TAG_EPOCH = `TRO_ESC_TAG_W - 1;
  localparam TAG_PATH_LSB = `TRO_ESC_TAG_W;
  localparam KEPT_HDR_W = 25;

  integer d;
  genvar e;

  // Decoder choice for the next frame
  reg in_frame_reg;
  reg [DECODERS-1:0] source_reg;
  reg in_entry_reg;
  reg [RESULTS-1:0] busy_reg;

  wire start_free = rst_n && !in_frame_reg && !busy_reg[in_entry_reg];
  wire [DECODERS-1:0] pick;
  wire [DECODERS-1:0] select = in_frame_reg ? source_reg : pick;
  wire [DECODERS-1:0] ready = in_frame_reg ? (source_reg & {DECODERS{rst_n}}) :
      (pick & {DECODERS{start_free}});
  wire take = |(s_out_valid & ready);

  tro_rr_arbiter #(
      .N(DECODERS)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (s_out_valid),
      .advance(take && !in_frame_reg),
      .grant  (pick)
  );

  // Selected decoder's beat
  reg [BEAT_W-1:0] take_beat;
  reg [FRAME_BEAT_W-1:0] take_data;
  reg [TAG_W-1:0] take_tag;
  reg take_ok;

  always @* begin
    take_beat = {BEAT_W{1'b0}};
    take_data = {FRAME_BEAT_W{1'b0}};
    take_tag  = {TAG_W{1'b0}};
    take_ok   = 1'b0;
    for (d = 0; d < DECODERS; d = d + 1) begin
      take_beat = take_beat | (s_out_beat[d*BEAT_W+:BEAT_W] & {BEAT_W{select[d]}});
      take_data = take_data | (s_out_data[d*FRAME_BEAT_W+:FRAME_BEAT_W] & {FRAME_BEAT_W{select[d]}});
      take_tag = take_tag | (s_out_tag[d*TAG_W+:TAG_W] & {TAG_W{select[d]}});
      take_ok = take_ok | (s_out_ok[d] && select[d]);
    end
  end

  wire take_first = take && !in_frame_reg;
  wire take_last = take && (take_beat == LAST_BEAT);
  wire take_write = take && in_frame_reg && (take_beat != FIRST_BEAT) && (take_beat != LAST_BEAT);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg <= 1'b0;
      in_entry_reg <= 1'b0;
    end else if (take) begin
      in_frame_reg <= !take_last;
      if (take_last) begin
        in_entry_reg <= !in_entry_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (take_first) begin
      source_reg <= pick;
    end
  end

  // Beat register. The decoder select only steers the beat into these
  // flops, and the CRC and the buffer write start from them a cycle later.
  // The data is loaded in every cycle, so that the select's mux ends at D
  // with no enable on 400 flops.
  reg beat_valid_reg;
  reg [BEAT_W-1:0] beat_index_reg;
  reg [FRAME_BEAT_W-1:0] beat_data_reg;
  reg [RESULTS-1:0] beat_write_reg;
  reg [WORD_ADDR_W-1:0] beat_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_write_reg <= {RESULTS{1'b0}};
    end else begin
      beat_valid_reg <= take;
      beat_write_reg <= {in_entry_reg && take_write, !in_entry_reg && take_write};
    end
  end

  always @(posedge clk) begin
    beat_index_reg <= take_beat;
    beat_data_reg  <= take_data;
    beat_word_reg  <= take_beat - 1'b1;
  end

  // Payload words: word k is the top of frame beat k and the bottom of beat k + 1
  reg [PREV_W-1:0] prev_reg;
  reg [`TRO_BEAT_W-1:0] in_word;

  always @(posedge clk) begin
    if (beat_valid_reg) begin
      prev_reg <= beat_data_reg[FRAME_BEAT_W-1:`TRO_HDR_W];
    end
  end

  always @* begin
    case (beat_index_reg)
      3'd1: in_word = {beat_data_reg[119:0], prev_reg[391:0]};
      3'd2: in_word = {beat_data_reg[175:0], prev_reg[391:56]};
      3'd3: in_word = {beat_data_reg[231:0], prev_reg[391:112]};
      3'd4: in_word = {beat_data_reg[287:0], prev_reg[391:168]};
      3'd5: in_word = {beat_data_reg[343:0], prev_reg[391:224]};
      default: in_word = {beat_data_reg[399:0], prev_reg[391:280]};
    endcase
  end

  // Flit check
  wire check_done;
  wire check_crc_ok;
  wire check_kind_ok;
  // The piggybacked fields and link-state word of a soft-decoded flit are
  // ignored, so only the header fields up to DEST are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TRO_HDR_W-1:0] check_header;
  wire [`TRO_LINK_STATE_W-1:0] check_link_state;
  /* verilator lint_on UNUSEDSIGNAL */

  tro_flit_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (1'b0),
      .s_valid     (beat_valid_reg),
      .s_beat      (beat_index_reg),
      .s_data      (beat_data_reg),
      .m_done      (check_done),
      .m_crc_ok    (check_crc_ok),
      .m_kind_ok   (check_kind_ok),
      .m_header    (check_header),
      .m_link_state(check_link_state)
  );

  reg check_entry_reg;

  always @(posedge clk) begin
    if (take_last) begin
      check_entry_reg <= in_entry_reg;
    end
  end

  // Result entries
  reg [RESULTS-1:0] checked_reg;
  reg [RESULTS-1:0] decode_ok_reg;
  reg [RESULTS-1:0] pass_reg;
  reg [TAG_W-1:0] tag_reg[0:RESULTS-1];
  reg [KEPT_HDR_W-1:0] header_reg[0:RESULTS-1];

  reg out_entry_reg;
  wire finish;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= {RESULTS{1'b0}};
      checked_reg <= {RESULTS{1'b0}};
    end else begin
      if (take_first) begin
        busy_reg[in_entry_reg] <= 1'b1;
      end
      if (check_done) begin
        checked_reg[check_entry_reg] <= 1'b1;
      end
      if (finish) begin
        busy_reg[out_entry_reg]    <= 1'b0;
        checked_reg[out_entry_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take_first) begin
      tag_reg[in_entry_reg] <= take_tag;
      decode_ok_reg[in_entry_reg] <= take_ok;
    end
    if (check_done) begin
      pass_reg[check_entry_reg]   <= check_crc_ok && check_kind_ok;
      header_reg[check_entry_reg] <= check_header[KEPT_HDR_W-1:0];
    end
  end

  wire [`TRO_BEAT_W-1:0] buffer_data[0:RESULTS-1];
  reg [RESULTS-1:0] read_enable_reg;
  reg [WORD_ADDR_W-1:0] stream_word_reg;

  generate
    for (e = 0; e < RESULTS; e = e + 1) begin : g_buffer
      tro_ram_1r1w #(
          .WIDTH (`TRO_BEAT_W),
          .DEPTH (WORDS),
          .ADDR_W(WORD_ADDR_W)
      ) u_payload (
          .clk    (clk),
          .rd_en  (read_enable_reg[e]),
          .rd_addr(stream_word_reg),
          .rd_data(buffer_data[e]),
          .wr_en  (beat_write_reg[e]),
          .wr_addr(beat_word_reg),
          .wr_data(in_word)
      );
    end
  endgenerate

  // Bundle state, a cycle late. The path manager's bundle_running can follow
  // a link-state word that link receive offers in the same cycle, and we keep
  // that chain off the head decision. A soft-decoded flit never ends
  // answering, so a result that meets the first running cycle is discarded
  // and replayed, which costs time but loses nothing.
  reg [BUNDLES-1:0] running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= {BUNDLES{1'b0}};
    end else begin
      running_reg <= bundle_running;
    end
  end

  // Head result
  wire [TAG_W-1:0] head_tag = tag_reg[out_entry_reg];
  wire [KEPT_HDR_W-1:0] head_header = header_reg[out_entry_reg];
  wire head_ok = decode_ok_reg[out_entry_reg];
  wire head_data = head_header[`TRO_HDR_KIND] == `TRO_KIND_DATA;
  wire [PATH_W-1:0] head_path = head_tag[TAG_PATH_LSB+:PATH_W];
  wire [BUNDLE_W-1:0] head_bundle = cfg_path_bundle[head_path*BUNDLE_W+:BUNDLE_W];
  wire head_running = running_reg[head_bundle];
  wire head_steady = head_running && !bundle_init[head_bundle] && !bundle_flush[head_bundle];
  wire head_data_good = head_ok && pass_reg[out_entry_reg] && head_data;
  wire head_store = head_data_good && head_running;
  wire head_ready = checked_reg[out_entry_reg];

  // Store write and commit
  reg storing_reg;
  reg request_reg;
  reg stream_reg;
  reg write_valid_reg;
  reg commit_reg;
  reg keep_reg;
  reg done_reg;
  reg [`TRO_SLOT_ID_W-1:0] slot_reg;
  reg [`TRO_OUTCOME_W-1:0] outcome_reg;

  wire begin_store = !storing_reg && head_ready && head_store;
  wire grant = request_reg && m_wr_grant;
  wire stream_last = stream_reg && (stream_word_reg == LAST_WORD);
  wire commit_done = commit_reg && m_commit_done;
  wire store_end = storing_reg && done_reg && !request_reg && !stream_reg && !write_valid_reg;
  wire pass_on = !storing_reg && head_ready && !head_store;

  assign finish = store_end || pass_on;

  // Buffer reads, each enabled from a flop. Word 0 is read in the first
  // cycle of the request and waits in the buffer's read register until the
  // grant, so the grant input only sets up the read of word 1 in the next
  // cycle. Words 1 to 5 follow in the cycles after the grant.
  wire read_next = begin_store || grant || (stream_reg && !stream_last);

  // The store word is chosen by a copy of the head entry a cycle late,
  // which is the head entry in every word cycle. This keeps the 512-bit mux
  // off out_entry_reg, which selects the head's fields for the commit.
  reg  word_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_enable_reg <= {RESULTS{1'b0}};
      word_entry_reg  <= 1'b0;
    end else begin
      read_enable_reg <= {out_entry_reg && read_next, !out_entry_reg && read_next};
      word_entry_reg  <= out_entry_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      storing_reg     <= 1'b0;
      request_reg     <= 1'b0;
      stream_reg      <= 1'b0;
      stream_word_reg <= {WORD_ADDR_W{1'b0}};
      write_valid_reg <= 1'b0;
      commit_reg      <= 1'b0;
      done_reg        <= 1'b0;
      out_entry_reg   <= 1'b0;
    end else begin
      if (begin_store) begin
        storing_reg     <= 1'b1;
        request_reg     <= 1'b1;
        done_reg        <= 1'b0;
        stream_word_reg <= {WORD_ADDR_W{1'b0}};
      end else if (store_end) begin
        storing_reg <= 1'b0;
      end
      if (grant) begin
        request_reg     <= 1'b0;
        stream_reg      <= 1'b1;
        stream_word_reg <= 3'd1;
        commit_reg      <= 1'b1;
      end else if (stream_reg) begin
        stream_reg      <= !stream_last;
        stream_word_reg <= stream_word_reg + 1'b1;
      end
      write_valid_reg <= grant || stream_reg;
      if (commit_done) begin
        commit_reg <= 1'b0;
        done_reg   <= 1'b1;
      end
      if (finish) begin
        out_entry_reg <= !out_entry_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      slot_reg <= m_wr_slot;
    end
    if (commit_done) begin
      outcome_reg <= m_commit_outcome;
    end
  end

  // Keep tracking up to the commit. The store takes keep in the cycle it
  // accepts the commit, one cycle ahead of m_commit_done, so keep_reg follows
  // every cycle before m_commit_done and then holds what the store took,
  // which m_commit_keep shows in the m_commit_done cycle. A flit whose BSN
  // predates an initialization or timeout of its bundle is committed with
  // keep low, which frees its slot and marks nothing. Keep can therefore
  // fall while the commit waits.
  wire keep_track = (request_reg || commit_reg) && !m_commit_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      keep_reg <= 1'b0;
    end else if (begin_store) begin
      keep_reg <= head_steady;
    end else if (keep_track) begin
      keep_reg <= keep_reg && head_steady;
    end
  end

  wire [`TRO_COMMIT_W-1:0] commit_desc;

  assign commit_desc[`TRO_COMMIT_BUNDLE] = head_bundle;
  assign commit_desc[`TRO_COMMIT_VC]     = head_header[`TRO_HDR_VC];
  assign commit_desc[`TRO_COMMIT_BSN]    = head_header[`TRO_HDR_BSN];
  assign commit_desc[`TRO_COMMIT_DEST]   = head_header[`TRO_HDR_DEST];

  // Event and counters. The PSN and epoch come from the flit's own header
  // when it decoded, and the epoch falls back to the block's arrival epoch.
  // A data flit discarded because its bundle is not running leaves DATA
  // clear, so its PSN stays open and the sender replays it. The flit may
  // have been sent after the partner's initialization, and a soft-decoded
  // flit cannot end answering.
  reg [PATHS-1:0] event_valid_reg;
  reg [`TRO_SOFT_EVENT_W-1:0] event_data_reg;
  reg [PATHS-1:0] crc_error_reg;
  reg [PATHS-1:0] flit_rx_reg;
  reg [PATHS-1:0] soft_ok_reg;
  reg [PATHS-1:0] soft_fail_reg;
  reg [PATHS-1:0] idle_discard_reg;

  wire [PATHS-1:0] head_path_bit = {{(PATHS - 1) {1'b0}}, 1'b1} << head_path;
  wire store_kept = store_end && keep_reg;
  wire idle_discard = (pass_on && head_data_good) || (store_end && !keep_reg);
  wire event_data_flag = store_kept && (outcome_reg != `TRO_OUTCOME_BEYOND);
  wire [`TRO_SOFT_EVENT_W-1:0] event_next;

  assign event_next[`TRO_SOFT_ARRIVAL] = head_tag[TAG_ARRIVAL_LSB+:`TRO_ARRIVAL_W];
  assign event_next[`TRO_SOFT_EPOCH] = head_ok ? head_header[`TRO_HDR_EPOCH] : head_tag[TAG_EPOCH];
  assign event_next[`TRO_SOFT_PSN] = head_header[`TRO_HDR_PSN];
  assign event_next[`TRO_SOFT_DATA] = event_data_flag;
  assign event_next[`TRO_SOFT_OK] = head_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg  <= {PATHS{1'b0}};
      crc_error_reg    <= {PATHS{1'b0}};
      flit_rx_reg      <= {PATHS{1'b0}};
      soft_ok_reg      <= {PATHS{1'b0}};
      soft_fail_reg    <= {PATHS{1'b0}};
      idle_discard_reg <= {PATHS{1'b0}};
    end else begin
      event_valid_reg <= head_path_bit & {PATHS{finish}};
      crc_error_reg <= head_path_bit & {PATHS{finish && head_ok && !pass_reg[out_entry_reg]}};
      flit_rx_reg <= head_path_bit & {PATHS{store_kept && (outcome_reg == `TRO_OUTCOME_STORED)}};
      soft_ok_reg <= head_path_bit & {PATHS{finish && head_ok}};
      soft_fail_reg <= head_path_bit & {PATHS{finish && !head_ok}};
      idle_discard_reg <= head_path_bit & {PATHS{idle_discard}};
    end
  end

  always @(posedge clk) begin
    if (finish) begin
      event_data_reg <= event_next;
    end
  end

  // Registered outputs are gated in the first cycle of a reset
  assign s_out_ready    = ready;
  assign m_wr_req       = rst_n && request_reg;
  assign m_wr_valid     = rst_n && write_valid_reg;
  assign m_wr_data      = buffer_data[word_entry_reg];
  assign m_commit_valid = rst_n && commit_reg;
  assign m_commit_keep  = keep_reg && (head_steady || m_commit_done);
  assign m_commit_slot  = slot_reg;
  assign m_commit_desc  = commit_desc;
  assign event_valid    = event_valid_reg & {PATHS{rst_n}};
  assign event_data     = event_data_reg;
  assign stat_crc_error = crc_error_reg & {PATHS{rst_n}};
  assign stat_flit_rx   = flit_rx_reg & {PATHS{rst_n}};
  assign stat_soft_ok   = soft_ok_reg & {PATHS{rst_n}};
  assign stat_soft_fail = soft_fail_reg & {PATHS{rst_n}};
  assign stat_discard   = idle_discard_reg & {PATHS{rst_n}};

endmodule

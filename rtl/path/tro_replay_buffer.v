`include "tro_defs.vh"

// Replay buffer of one path: the data entries with their payload RAM, and the
// PSN window of the flits sent on the path (tro_rb_window). A data entry is
// freed only by an ACK of one of its transmissions whose generation matches,
// from this path's window or from another path's ACK event, or by a flush.
// NAKs, timeouts and path down mark entries for replay in the data entry, so
// the marks survive the restart, and marked entries are offered one at a time,
// in round robin from the entry after the one offered last.
module tro_replay_buffer #(
    parameter ENTRIES = `TRO_REPLAY_ENTRIES,
    parameter ENTRY_W = `TRO_REPLAY_ID_W
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      restart,
    input wire [`TRO_PATH_ID_W-1:0] path_id,
    input wire                      path_down,
    input wire                      flush,
    input wire                      tx_epoch,
    input wire [              15:0] cfg_timer_limit,

    // ACK records for this path from every link receive
    input wire [           `TRO_PATHS-1:0] s_ack_valid,
    input wire [`TRO_PATHS*`TRO_REC_W-1:0] s_ack_rec,

    // Transmissions on this path
    input  wire                   s_sent_valid,
    input  wire                   s_sent_new,
    input  wire [ `TRO_REF_W-1:0] s_sent_ref,
    input  wire [`TRO_DESC_W-1:0] s_sent_desc,
    output wire [ `TRO_PSN_W-1:0] next_psn,
    output wire [ `TRO_PSN_W-1:0] psn_low,
    input  wire [ `TRO_PSN_W-1:0] flush_psn,
    output wire [    ENTRY_W-1:0] free_entry,

    // Data RAM write from link transmit
    input wire                       s_copy_valid,
    input wire [        ENTRY_W-1:0] s_copy_entry,
    input wire [`TRO_BEAT_IDX_W-1:0] s_copy_beat,
    input wire [    `TRO_BEAT_W-1:0] s_copy_data,

    // Data RAM read for any path's replay
    input  wire                   s_rd_req,
    input  wire [    ENTRY_W-1:0] s_rd_entry,
    output wire                   s_rd_grant,
    output wire                   s_rd_valid,
    output wire [`TRO_BEAT_W-1:0] s_rd_data,

    // Data entry events between paths
    output wire                             m_entry_ack_valid,
    output wire [           `TRO_REF_W-1:0] m_entry_ack_ref,
    input  wire [           `TRO_PATHS-1:0] s_entry_ack_valid,
    input  wire [`TRO_PATHS*`TRO_REF_W-1:0] s_entry_ack_ref,
    output wire                             m_entry_mark_valid,
    output wire [           `TRO_REF_W-1:0] m_entry_mark_ref,
    input  wire [           `TRO_PATHS-1:0] s_entry_mark_valid,
    input  wire [`TRO_PATHS*`TRO_REF_W-1:0] s_entry_mark_ref,

    // Marked data entries waiting for a replay path
    output wire                   m_replay_req,
    output wire [ `TRO_REF_W-1:0] m_replay_ref,
    output wire [`TRO_DESC_W-1:0] m_replay_desc,
    input  wire                   m_replay_grant,

    // Freed data entries, for the sender's BSN limit
    output wire                   m_free_valid,
    output wire [`TRO_DESC_W-1:0] m_free_desc,

    // Status
    output wire room_new,
    output wire room_replay,
    output wire window_empty,
    output wire entries_free,
    output wire stat_nak_received,
    output wire stat_timeout,
    output wire stat_replay,
    output wire [ENTRY_W:0] stat_flush_freed,
    output wire [ENTRY_W:0] stat_data_used,
    output wire [`TRO_PSN_W-1:0] stat_psn_open
);


  localparam GEN_W = `TRO_GEN_W;
  localparam REF_W = `TRO_REF_W;
  localparam DESC_W = `TRO_DESC_W;
  localparam PATHS = `TRO_PATHS;
  localparam HIT_W = ENTRIES << GEN_W;
  localparam HIT_IDX_W = ENTRY_W + GEN_W;
  localparam BEATS = `TRO_STORE_BEATS;
  localparam RAM_DEPTH = ENTRIES * BEATS;
  localparam RAM_ADDR_W = ENTRY_W + 3;
  localparam LAST_BEAT = BEATS - 1;

  // References are {generation, entry, path}
  localparam REF_ENTRY_LSB = `TRO_PATH_ID_W;
  localparam [`TRO_REPLAY_ID_W:0] ENTRY_LIMIT = ENTRIES[`TRO_REPLAY_ID_W:0];

  integer                       e;
  integer                       k;

  // Data entries
  reg     [        ENTRIES-1:0] used_reg;
  reg     [        ENTRIES-1:0] used_next;
  reg     [        ENTRIES-1:0] marked_reg;
  reg     [        ENTRIES-1:0] marked_next;
  reg     [        ENTRIES-1:0] report_reg;
  reg     [        ENTRIES-1:0] report_next;
  reg     [          GEN_W-1:0] gen_reg           [0:ENTRIES-1];
  reg     [         DESC_W-1:0] desc_reg          [0:ENTRIES-1];

  // Replay request, read port and free report
  reg                           req_valid_reg;
  reg     [        ENTRY_W-1:0] req_entry_reg;
  reg                           rd_grant_reg;
  reg                           rd_active_reg;
  reg     [        ENTRY_W-1:0] rd_entry_reg;
  reg     [        ENTRIES-1:0] reading_reg;
  reg     [`TRO_BEAT_IDX_W-1:0] rd_beat_reg;
  reg                           rd_data_valid_reg;
  reg                           free_valid_reg;
  reg                           report_taken_reg;
  reg     [         DESC_W-1:0] taken_desc_reg;
  reg     [         DESC_W-1:0] first_desc_reg;
  reg                           replay_event_reg;

  // Free entry for the next new flit
  reg     [        ENTRY_W-1:0] free_pick;

  always @* begin
    free_pick = {ENTRY_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!used_reg[e] && !reading_reg[e]) begin
        free_pick = e[ENTRY_W-1:0];
      end
    end
  end

  // The entry being read is kept one-hot, so the free entry search starts
  // from registers alone
  wire [ENTRIES-1:0] free_avail = ~used_reg & ~reading_reg;
  wire [ENTRIES-1:0] free_hot = free_avail & (~free_avail + 1'b1);
  wire two_free = |(free_avail & ~free_hot);
  reg [ENTRIES-1:0] read_start_hot;

  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      read_start_hot[e] = (s_rd_entry == e[ENTRY_W-1:0]);
    end
  end

  // A free entry for room_new, also leaving out the entry of a read that
  // starts in this cycle. The multipath scheduler sees room_new a cycle
  // late, and the read would then hold that entry. Only a read of the last
  // free entry matters, which keeps the read port's inputs off the search.
  wire read_start = s_rd_req && !rd_active_reg && !rd_grant_reg;
  wire room_entry_valid = (|free_avail) && (!read_start || two_free || (s_rd_entry != free_pick));

  // Reference of a new flit, with the generation filled in
  wire [`TRO_REPLAY_ID_W-1:0] free_ref_entry;
  wire [`TRO_REPLAY_ID_W-1:0] req_ref_entry;
  wire [REF_W-1:0] sent_ref;
  wire sent_accept;
  wire sent_new;

  generate
    if (ENTRY_W < `TRO_REPLAY_ID_W) begin : g_entry_pad
      assign free_ref_entry = {{(`TRO_REPLAY_ID_W - ENTRY_W) {1'b0}}, free_pick};
      assign req_ref_entry  = {{(`TRO_REPLAY_ID_W - ENTRY_W) {1'b0}}, req_entry_reg};
    end else begin : g_entry_full
      assign free_ref_entry = free_pick;
      assign req_ref_entry  = req_entry_reg;
    end
  endgenerate

  assign sent_ref = s_sent_new ? {gen_reg[free_pick], free_ref_entry, path_id} : s_sent_ref;
  assign sent_new = sent_accept && s_sent_new;

  // PSN window
  wire [HIT_W-1:0] local_ack_hit;
  wire [HIT_W-1:0] local_mark_hit;
  wire             psn_room_new;
  wire             psn_room_replay;

  tro_rb_window #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W)
  ) u_window (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart           (restart),
      .path_id           (path_id),
      .path_down         (path_down),
      .flush             (flush),
      .flush_psn         (flush_psn),
      .tx_epoch          (tx_epoch),
      .cfg_timer_limit   (cfg_timer_limit),
      .s_ack_valid       (s_ack_valid),
      .s_ack_rec         (s_ack_rec),
      .s_sent_valid      (s_sent_valid),
      .s_sent_ref        (sent_ref),
      .sent_accept       (sent_accept),
      .next_psn          (next_psn),
      .psn_low           (psn_low),
      .psn_room_new      (psn_room_new),
      .psn_room_replay   (psn_room_replay),
      .window_empty      (window_empty),
      .local_ack_hit     (local_ack_hit),
      .local_mark_hit    (local_mark_hit),
      .m_entry_ack_valid (m_entry_ack_valid),
      .m_entry_ack_ref   (m_entry_ack_ref),
      .m_entry_mark_valid(m_entry_mark_valid),
      .m_entry_mark_ref  (m_entry_mark_ref),
      .stat_nak_received (stat_nak_received),
      .stat_timeout      (stat_timeout),
      .stat_open         (stat_psn_open)
  );

  // Events from other paths, registered
  reg [PATHS-1:0] event_ack_valid_reg;
  reg [PATHS*REF_W-1:0] event_ack_ref_reg;
  reg [PATHS-1:0] event_mark_valid_reg;
  reg [PATHS*REF_W-1:0] event_mark_ref_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_ack_valid_reg  <= {PATHS{1'b0}};
      event_mark_valid_reg <= {PATHS{1'b0}};
    end else begin
      event_ack_valid_reg  <= s_entry_ack_valid;
      event_mark_valid_reg <= s_entry_mark_valid;
    end
  end

  always @(posedge clk) begin
    event_ack_ref_reg  <= s_entry_ack_ref;
    event_mark_ref_reg <= s_entry_mark_ref;
  end

  reg [HIT_W-1:0] event_ack_hit;
  reg [HIT_W-1:0] event_mark_hit;
  reg [REF_W-1:0] event_ref;

  always @* begin
    event_ack_hit = {HIT_W{1'b0}};
    event_mark_hit = {HIT_W{1'b0}};
    event_ref = {REF_W{1'b0}};
    for (k = 0; k < PATHS; k = k + 1) begin
      event_ref = event_ack_ref_reg[k*REF_W+:REF_W];
      if (event_ack_valid_reg[k] && (event_ref[`TRO_REF_PATH] == path_id) &&
          ({1'b0, event_ref[`TRO_REF_ENTRY]} < ENTRY_LIMIT)) begin
        event_ack_hit[{event_ref[REF_ENTRY_LSB+:ENTRY_W], event_ref[`TRO_REF_GEN]}] = 1'b1;
      end
      event_ref = event_mark_ref_reg[k*REF_W+:REF_W];
      if (event_mark_valid_reg[k] && (event_ref[`TRO_REF_PATH] == path_id) &&
          ({1'b0, event_ref[`TRO_REF_ENTRY]} < ENTRY_LIMIT)) begin
        event_mark_hit[{event_ref[REF_ENTRY_LSB+:ENTRY_W], event_ref[`TRO_REF_GEN]}] = 1'b1;
      end
    end
  end

  // Data entry update
  wire [HIT_W-1:0] ack_hit;
  wire [HIT_W-1:0] mark_hit;
  reg [ENTRIES-1:0] entry_free;
  reg [ENTRIES-1:0] entry_mark;
  reg [HIT_IDX_W-1:0] entry_index;

  assign ack_hit  = local_ack_hit | event_ack_hit;
  assign mark_hit = local_mark_hit | event_mark_hit;

  always @* begin
    entry_index = {HIT_IDX_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_index   = {e[ENTRY_W-1:0], gen_reg[e]};
      entry_free[e] = used_reg[e] && ack_hit[entry_index];
      entry_mark[e] = used_reg[e] && !marked_reg[e] && !entry_free[e] && mark_hit[entry_index];
    end
  end

  // Free report, the entry taken by a new flit first so that its report is
  // not lost when the descriptor is overwritten. The picks are one-hot, which
  // keeps an encode and a decode off the way from the free entry search to
  // the descriptor read. A new flit arrives late in the cycle in the whole
  // block, so both descriptors are registered and the choice is applied
  // after the registers.
  wire [ENTRIES-1:0] report_first = report_reg & (~report_reg + 1'b1);
  wire report_pick_valid = |report_reg;
  wire taken_pending = |(report_reg & free_hot);
  wire report_taken = sent_new && taken_pending;
  wire [ENTRIES-1:0] report_hot = report_taken ? free_hot : report_first;
  reg [DESC_W-1:0] taken_desc;
  reg [DESC_W-1:0] first_desc;

  always @* begin
    taken_desc = {DESC_W{1'b0}};
    first_desc = {DESC_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (free_hot[e]) begin
        taken_desc = taken_desc | desc_reg[e];
      end
      if (report_first[e]) begin
        first_desc = first_desc | desc_reg[e];
      end
    end
  end

  // Marked entry to offer for replay, in round robin. The entry of the last
  // offer stays in req_entry_reg after its grant, so the first marked entry
  // above it goes next, and the lowest marked entry when none is above.
  reg  [ENTRIES-1:0] marked_above;
  reg  [ENTRY_W-1:0] above_pick;
  reg  [ENTRY_W-1:0] lowest_pick;
  wire [ENTRY_W-1:0] mark_pick;
  wire               mark_pick_valid;
  wire               replay_taken;

  assign replay_taken = req_valid_reg && m_replay_grant;

  always @* begin
    above_pick  = {ENTRY_W{1'b0}};
    lowest_pick = {ENTRY_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      marked_above[e] = marked_reg[e] && (e[ENTRY_W-1:0] > req_entry_reg);
      if (marked_above[e]) begin
        above_pick = e[ENTRY_W-1:0];
      end
      if (marked_reg[e]) begin
        lowest_pick = e[ENTRY_W-1:0];
      end
    end
  end

  assign mark_pick = (|marked_above) ? above_pick : lowest_pick;
  assign mark_pick_valid = |marked_reg;

  always @* begin
    used_next   = used_reg & ~entry_free;
    marked_next = marked_reg | entry_mark;
    report_next = report_reg | entry_free;
    report_next = report_next & ~report_hot;
    if (replay_taken) begin
      marked_next[req_entry_reg] = 1'b0;
    end
    if (flush) begin
      used_next   = {ENTRIES{1'b0}};
      marked_next = {ENTRIES{1'b0}};
      report_next = {ENTRIES{1'b0}};
    end
    if (sent_new) begin
      used_next[free_pick]   = 1'b1;
      marked_next[free_pick] = 1'b0;
      report_next[free_pick] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg   <= {ENTRIES{1'b0}};
      marked_reg <= {ENTRIES{1'b0}};
      report_reg <= {ENTRIES{1'b0}};
    end else begin
      used_reg   <= used_next;
      marked_reg <= marked_next;
      report_reg <= report_next;
    end
  end

  // Freeing bumps the generation, and so does a flush of a used entry
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        gen_reg[e] <= {GEN_W{1'b0}};
      end
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (entry_free[e] || (flush && used_reg[e])) begin
          gen_reg[e] <= gen_reg[e] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (sent_new) begin
      desc_reg[free_pick] <= s_sent_desc;
    end
  end

  // Replay request, held until the grant
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_entry_reg <= {ENTRY_W{1'b0}};
    end else if (flush || replay_taken) begin
      req_valid_reg <= 1'b0;
    end else if (!req_valid_reg && mark_pick_valid) begin
      req_valid_reg <= 1'b1;
      req_entry_reg <= mark_pick;
    end
  end

  // Free report
  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
    end else begin
      free_valid_reg <= report_pick_valid && !flush;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      report_taken_reg <= 1'b0;
    end else begin
      report_taken_reg <= report_taken;
    end
  end

  always @(posedge clk) begin
    if (report_pick_valid) begin
      taken_desc_reg <= taken_desc;
      first_desc_reg <= first_desc;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_event_reg <= 1'b0;
    end else begin
      replay_event_reg <= sent_accept && !s_sent_new;
    end
  end

  // Payload RAM: copies write in the cycle they arrive, reads use the others
  wire                   rd_issue;
  wire                   ram_en;
  wire [ RAM_ADDR_W-1:0] copy_addr;
  wire [ RAM_ADDR_W-1:0] read_addr;
  wire [ RAM_ADDR_W-1:0] ram_addr;
  wire [`TRO_BEAT_W-1:0] ram_rdata;

  assign rd_issue = rd_active_reg && !s_copy_valid;
  assign ram_en = s_copy_valid || rd_issue;
  assign copy_addr = {1'b0, s_copy_entry, 2'b00} + {2'b00, s_copy_entry, 1'b0} +
      {{ENTRY_W{1'b0}}, s_copy_beat};
  assign read_addr = {1'b0, rd_entry_reg, 2'b00} + {2'b00, rd_entry_reg, 1'b0} +
      {{ENTRY_W{1'b0}}, rd_beat_reg};
  assign ram_addr = s_copy_valid ? copy_addr : read_addr;

  tro_ram_sp #(
      .WIDTH (`TRO_BEAT_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (s_copy_valid),
      .addr (ram_addr),
      .wdata(s_copy_data),
      .rdata(ram_rdata)
  );

  // Read for a replay of any path, granted one at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_grant_reg      <= 1'b0;
      rd_active_reg     <= 1'b0;
      rd_entry_reg      <= {ENTRY_W{1'b0}};
      reading_reg       <= {ENTRIES{1'b0}};
      rd_beat_reg       <= {`TRO_BEAT_IDX_W{1'b0}};
      rd_data_valid_reg <= 1'b0;
    end else begin
      rd_grant_reg      <= 1'b0;
      rd_data_valid_reg <= rd_issue;
      if (rd_issue) begin
        rd_beat_reg <= rd_beat_reg + 1'b1;
        if (rd_beat_reg == LAST_BEAT) begin
          rd_active_reg <= 1'b0;
          reading_reg   <= {ENTRIES{1'b0}};
        end
      end
      if (read_start) begin
        rd_grant_reg  <= 1'b1;
        rd_active_reg <= 1'b1;
        rd_entry_reg  <= s_rd_entry;
        reading_reg   <= read_start_hot;
        rd_beat_reg   <= {`TRO_BEAT_IDX_W{1'b0}};
      end
    end
  end

  // Outputs
  assign free_entry = free_pick;
  assign s_rd_grant = rd_grant_reg;
  assign s_rd_valid = rd_data_valid_reg;
  assign s_rd_data = ram_rdata;
  assign m_replay_req = req_valid_reg;
  assign m_replay_ref = {gen_reg[req_entry_reg], req_ref_entry, path_id};
  assign m_replay_desc = desc_reg[req_entry_reg];
  assign m_free_valid = free_valid_reg;
  assign m_free_desc = report_taken_reg ? taken_desc_reg : first_desc_reg;
  assign room_new = psn_room_new && room_entry_valid && !restart && !path_down;
  assign room_replay = psn_room_replay && !restart && !path_down;
  assign entries_free = !(|used_reg);
  assign stat_replay = replay_event_reg;

  // Data entries a flush frees, counted as discards of the bundle
  reg [ENTRY_W:0] flush_freed_reg;
  reg [ENTRY_W:0] used_count;

  always @* begin
    used_count = {(ENTRY_W + 1) {1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      used_count = used_count + {{ENTRY_W{1'b0}}, used_reg[e]};
    end
  end

  // Data entries in use, a cycle behind, for the status registers
  reg [ENTRY_W:0] data_used_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_freed_reg <= {(ENTRY_W + 1) {1'b0}};
      data_used_reg   <= {(ENTRY_W + 1) {1'b0}};
    end else begin
      flush_freed_reg <= flush ? used_count : {(ENTRY_W + 1) {1'b0}};
      data_used_reg   <= used_count;
    end
  end

  assign stat_flush_freed = flush_freed_reg;
  assign stat_data_used   = data_used_reg;

endmodule

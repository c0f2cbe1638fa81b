`include "tro_defs.vh"

// Shared flit store: 512 payload slots in two groups of six banks, reorder
// windows per input bundle and VC, credits and the in-order release to the
// switch. Writers and readers stream six words through a group, and each
// group starts at most one transfer a cycle, a write before a read. A slot
// moves from free through written, held in its window, released, taken by a
// link transmit and read back to free, and every move is made in one per-slot
// state table in flops.
module tro_flit_store #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES,
    parameter SLOTS   = `TRO_STORE_SLOTS,
    parameter WRITERS = `TRO_PATHS + 1,
    parameter WINDOW  = `TRO_BSN_WINDOW
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [BUNDLES*`TRO_VCS*`TRO_SLOT_ID_W-1:0] cfg_reserve,
    input wire [`TRO_NODES*(`TRO_BUNDLE_ID_W+1)-1:0] cfg_route,
    input wire [                        BUNDLES-1:0] bundle_usable,
    input wire [                        BUNDLES-1:0] bundle_init,
    input wire [                        BUNDLES-1:0] bundle_flush,

    // Writers: eight paths and the soft decoders' receive
    input  wire [               WRITERS-1:0] s_wr_req,
    output wire [               WRITERS-1:0] s_wr_grant,
    output wire [        `TRO_SLOT_ID_W-1:0] s_wr_slot,
    input  wire [               WRITERS-1:0] s_wr_valid,
    input  wire [   WRITERS*`TRO_BEAT_W-1:0] s_wr_data,
    input  wire [               WRITERS-1:0] s_commit_valid,
    input  wire [               WRITERS-1:0] s_commit_keep,
    input  wire [WRITERS*`TRO_SLOT_ID_W-1:0] s_commit_slot,
    input  wire [ WRITERS*`TRO_COMMIT_W-1:0] s_commit_desc,
    output wire [               WRITERS-1:0] s_commit_done,
    output wire [        `TRO_OUTCOME_W-1:0] s_commit_outcome,

    // Readers: the paths' link transmit
    input  wire [               PATHS-1:0] s_rd_req,
    input  wire [PATHS*`TRO_SLOT_ID_W-1:0] s_rd_slot,
    output wire [               PATHS-1:0] s_rd_grant,
    output wire [               PATHS-1:0] s_rd_valid,
    output wire [   PATHS*`TRO_BEAT_W-1:0] s_rd_data,

    // Slot of a new flit that a link transmit took this cycle
    input wire                      taken_valid,
    input wire [`TRO_SLOT_ID_W-1:0] taken_slot,

    // In-order release to the switch
    output wire                      m_rel_valid,
    input  wire                      m_rel_ready,
    output wire [`TRO_RELEASE_W-1:0] m_rel,

    // Cumulative credits granted per input bundle and VC
    output wire [BUNDLES*`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count,

    // Credits of a bundle zeroed after its initialization
    output wire [BUNDLES-1:0] credit_cleared,

    // Counter events per bundle, each a count in the cycle
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_duplicate,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_over_credit,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_unrouted,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_timeout_discard,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_init_discard
);

  function integer clog2;
    input integer value;
    integer rest;
    begin
      clog2 = 0;
      for (rest = value - 1; rest > 0; rest = rest >> 1) clog2 = clog2 + 1;
    end
  endfunction

  localparam VCS = `TRO_VCS;
  localparam STREAMS = BUNDLES * VCS;
  localparam GROUPS = 2;
  localparam GROUP_SLOTS = SLOTS / GROUPS;
  localparam ADDR_W = clog2(GROUP_SLOTS);
  localparam AGENT_W = 4;
  localparam SLOT_W = `TRO_SLOT_ID_W;
  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
  localparam RET_W = 3;

  // Slot states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] SLOT_FREE = 3'd0;
  localparam [STATE_W-1:0] SLOT_WRITING = 3'd1;
  localparam [STATE_W-1:0] SLOT_HELD = 3'd2;
  localparam [STATE_W-1:0] SLOT_RELEASED = 3'd3;
  localparam [STATE_W-1:0] SLOT_READING = 3'd4;
  localparam [STATE_W-1:0] SLOT_DISCARDED = 3'd5;
  localparam [STATE_W-1:0] SLOT_TAKEN = 3'd6;

  // Slot table
  reg [SLOTS*STATE_W-1:0] state_reg;
  reg [SLOTS*STATE_W-1:0] slot_state;
  reg [SLOTS*BUNDLE_W-1:0] in_bundle_reg;
  reg [SLOTS-1:0] vc_reg;
  reg [SLOTS-1:0] credit_reg;
  reg [SLOTS*BUNDLE_W-1:0] out_bundle_reg;
  reg [SLOTS-1:0] init_kind_reg;

  integer slot_index;
  integer group_index;
  integer writer_index;
  integer stream_index;

  // Free slot candidate per group, also kept one-hot so the search can skip
  // it and the slot table can mark it without comparing addresses
  reg [GROUPS-1:0] candidate_valid_reg;
  reg [GROUPS*ADDR_W-1:0] candidate_addr_reg;
  reg [GROUPS*GROUP_SLOTS-1:0] candidate_hot_reg;
  reg [GROUPS*GROUP_SLOTS-1:0] free_bits;
  wire [GROUPS*GROUP_SLOTS-1:0] free_first;
  wire [GROUPS*ADDR_W-1:0] free_first_addr;
  wire [GROUPS-1:0] candidate_taken;

  always @(*) begin
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      for (slot_index = 0; slot_index < GROUP_SLOTS; slot_index = slot_index + 1) begin
        free_bits[group_index*GROUP_SLOTS+slot_index] =
            (slot_state[(slot_index*GROUPS+group_index)*STATE_W+:STATE_W] == SLOT_FREE) &&
            !candidate_hot_reg[group_index*GROUP_SLOTS+slot_index];
      end
    end
  end

  // First free slot of each group, lowest slot first
  wire [GROUPS-1:0] free_any;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_first_free
      tro_first_set #(
          .WIDTH  (GROUP_SLOTS),
          .INDEX_W(ADDR_W)
      ) u_first_free (
          .bits (free_bits[group*GROUP_SLOTS+:GROUP_SLOTS]),
          .any  (free_any[group]),
          .first(free_first[group*GROUP_SLOTS+:GROUP_SLOTS]),
          .index(free_first_addr[group*ADDR_W+:ADDR_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid_reg <= {GROUPS{1'b0}};
      candidate_addr_reg  <= {(GROUPS * ADDR_W) {1'b0}};
      candidate_hot_reg   <= {(GROUPS * GROUP_SLOTS) {1'b0}};
    end else begin
      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
        if (!candidate_valid_reg[group_index] || candidate_taken[group_index]) begin
          candidate_valid_reg[group_index] <= free_any[group_index];
          candidate_addr_reg[group_index*ADDR_W+:ADDR_W] <=
              free_first_addr[group_index*ADDR_W+:ADDR_W];
          candidate_hot_reg[group_index*GROUP_SLOTS+:GROUP_SLOTS] <=
              free_first[group_index*GROUP_SLOTS+:GROUP_SLOTS];
        end
      end
    end
  end

  // Write grants, one a cycle, alternating between the groups
  reg [SLOT_W-1:0] wr_slot_reg;
  reg last_group_reg;

  wire write_go;
  wire write_group = (&candidate_valid_reg) ? !last_group_reg : candidate_valid_reg[1];
  wire [ADDR_W-1:0] write_addr = candidate_addr_reg[write_group*ADDR_W+:ADDR_W];
  wire [SLOT_W-1:0] write_slot;
  wire [AGENT_W-1:0] write_agent;

  generate
    if (SLOT_W > ADDR_W + 1) begin : g_write_slot_pad
      assign write_slot = {{(SLOT_W - ADDR_W - 1) {1'b0}}, write_addr, write_group};
    end else begin : g_write_slot_full
      assign write_slot = {write_addr, write_group};
    end
  endgenerate

  tro_fs_write_arbiter #(
      .WRITERS(WRITERS),
      .AGENT_W(AGENT_W)
  ) u_write_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_wr_req   (s_wr_req),
      .s_wr_grant (s_wr_grant),
      .slot_ready (|candidate_valid_reg),
      .write_go   (write_go),
      .write_agent(write_agent)
  );

  assign candidate_taken[0] = write_go && !write_group;
  assign candidate_taken[1] = write_go && write_group;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_slot_reg <= {SLOT_W{1'b0}};
      last_group_reg <= 1'b0;
    end else begin
      if (write_go) begin
        wr_slot_reg <= write_slot;
        last_group_reg <= write_group;
      end
    end
  end

  assign s_wr_slot = wr_slot_reg;

  // Initialization and timeout pulses, taken one bundle at a time
  reg commit_valid_reg;
  wire commit_go;
  wire [GROUPS-1:0] read_go;
  wire pending;
  wire pulse_go;
  wire pulse_init;
  wire [BUNDLE_W-1:0] pulse_bundle;
  wire [BUNDLES-1:0] credit_init_reg;
  wire release_hold;

  tro_fs_pulse #(
      .BUNDLES(BUNDLES)
  ) u_pulse (
      .clk         (clk),
      .rst_n       (rst_n),
      .bundle_init (bundle_init),
      .bundle_flush(bundle_flush),
      .commit_go   (commit_go),
      .read_go     (|read_go),
      .pending     (pending),
      .pulse_go    (pulse_go),
      .pulse_init  (pulse_init),
      .pulse_bundle(pulse_bundle),
      .credit_init (credit_init_reg),
      .release_hold(release_hold)
  );

  // Read grants, one a group and cycle where no write starts
  wire [GROUPS*AGENT_W-1:0] read_agent;
  wire [ GROUPS*SLOT_W-1:0] read_slot;

  tro_fs_read_arbiter #(
      .PATHS  (PATHS),
      .AGENT_W(AGENT_W)
  ) u_read_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_rd_req   (s_rd_req),
      .s_rd_slot  (s_rd_slot),
      .s_rd_grant (s_rd_grant),
      .write_go   (write_go),
      .write_group(write_group),
      .pending    (pending),
      .read_go    (read_go),
      .read_agent (read_agent),
      .read_slot  (read_slot)
  );

  // Transfer starts, in the grant cycle
  reg [GROUPS-1:0] start_valid_reg;
  reg [GROUPS-1:0] start_write_reg;
  reg [GROUPS*AGENT_W-1:0] start_agent_reg;
  reg [GROUPS*ADDR_W-1:0] start_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid_reg <= {GROUPS{1'b0}};
      start_write_reg <= {GROUPS{1'b0}};
      start_agent_reg <= {(GROUPS * AGENT_W) {1'b0}};
      start_addr_reg  <= {(GROUPS * ADDR_W) {1'b0}};
    end else begin
      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
        if (write_go && (write_group == group_index[0])) begin
          start_valid_reg[group_index] <= 1'b1;
          start_write_reg[group_index] <= 1'b1;
          start_agent_reg[group_index*AGENT_W+:AGENT_W] <= write_agent;
          start_addr_reg[group_index*ADDR_W+:ADDR_W] <= write_addr;
        end else begin
          start_valid_reg[group_index] <= read_go[group_index];
          start_write_reg[group_index] <= 1'b0;
          start_agent_reg[group_index*AGENT_W+:AGENT_W] <= read_agent[group_index*AGENT_W+:AGENT_W];
          start_addr_reg[group_index*ADDR_W+:ADDR_W] <= read_slot[group_index*SLOT_W+1+:ADDR_W];
        end
      end
    end
  end

  // Payload banks
  wire [GROUPS-1:0] read_last;
  wire [GROUPS*ADDR_W-1:0] read_last_addr;

  tro_fs_banks #(
      .PATHS      (PATHS),
      .WRITERS    (WRITERS),
      .GROUP_SLOTS(GROUP_SLOTS),
      .ADDR_W     (ADDR_W),
      .AGENT_W    (AGENT_W)
  ) u_banks (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid_reg),
      .start_write   (start_write_reg),
      .start_agent   (start_agent_reg),
      .start_addr    (start_addr_reg),
      .s_wr_valid    (s_wr_valid),
      .s_wr_data     (s_wr_data),
      .s_rd_valid    (s_rd_valid),
      .s_rd_data     (s_rd_data),
      .read_last     (read_last),
      .read_last_addr(read_last_addr)
  );

  // Commits, one a cycle, classified in the cycle after they are taken
  reg [WRITERS-1:0] commit_done_reg;
  reg commit_keep_reg;
  reg [SLOT_W-1:0] commit_slot_reg;
  reg [`TRO_COMMIT_W-1:0] commit_desc_reg;
  reg [WINDOW-1:0] commit_hot_reg;

  // Copy of the commit destination for the route lookup alone. The
  // destination is also written into every window entry, and the lookup
  // should not wait behind that tree.
  (* keep *) reg [`TRO_NODE_W-1:0] commit_route_dest_reg;
  reg [SLOT_W-1:0] commit_slot;
  reg [`TRO_COMMIT_W-1:0] commit_desc;
  reg commit_keep;

  wire [WRITERS-1:0] commit_request = s_commit_valid & ~commit_done_reg & {WRITERS{!pending}};
  wire [WRITERS-1:0] commit_choice;
  assign commit_go = |commit_request;

  tro_rr_arbiter #(
      .N(WRITERS)
  ) u_commit_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (commit_request),
      .advance(commit_go),
      .grant  (commit_choice)
  );

  always @(*) begin
    commit_slot = {SLOT_W{1'b0}};
    commit_desc = {`TRO_COMMIT_W{1'b0}};
    commit_keep = 1'b0;
    for (writer_index = 0; writer_index < WRITERS; writer_index = writer_index + 1) begin
      if (commit_choice[writer_index]) begin
        commit_slot = commit_slot | s_commit_slot[writer_index*SLOT_W+:SLOT_W];
        commit_desc = commit_desc | s_commit_desc[writer_index*`TRO_COMMIT_W+:`TRO_COMMIT_W];
        commit_keep = commit_keep | s_commit_keep[writer_index];
      end
    end
  end

  // Window entry of the commit, one-hot, so classification reads its entry
  // with an AND-OR instead of a 2048-way select
  localparam [`TRO_BSN_W-1:0] WINDOW_MASK = WINDOW - 1;

  wire [`TRO_BSN_W-1:0] commit_index = commit_desc[`TRO_COMMIT_BSN] & WINDOW_MASK;
  wire [WINDOW-1:0] commit_hot = {{(WINDOW - 1) {1'b0}}, 1'b1} << commit_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_valid_reg <= 1'b0;
      commit_done_reg <= {WRITERS{1'b0}};
      commit_keep_reg <= 1'b0;
      commit_slot_reg <= {SLOT_W{1'b0}};
      commit_desc_reg <= {`TRO_COMMIT_W{1'b0}};
      commit_hot_reg <= {WINDOW{1'b0}};
      commit_route_dest_reg <= {`TRO_NODE_W{1'b0}};
    end else begin
      commit_valid_reg <= commit_go;
      commit_done_reg  <= commit_choice & {WRITERS{commit_go}};
      if (commit_go) begin
        commit_keep_reg <= commit_keep;
        commit_slot_reg <= commit_slot;
        commit_desc_reg <= commit_desc;
        commit_hot_reg <= commit_hot;
        commit_route_dest_reg <= commit_desc[`TRO_COMMIT_DEST];
      end
    end
  end

  assign s_commit_done = commit_done_reg;

  // Reorder windows and release
  wire commit_stored;
  wire release_offer;
  wire release_open = m_rel_ready && !release_hold;
  wire release_discard;
  wire [SLOT_W-1:0] release_discard_slot;
  wire [BUNDLE_W-1:0] release_discard_bundle;
  wire release_discard_vc;

  tro_fs_reorder #(
      .BUNDLES(BUNDLES),
      .WINDOW (WINDOW)
  ) u_reorder (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_route             (cfg_route),
      .bundle_usable         (bundle_usable),
      .commit_valid          (commit_valid_reg),
      .commit_keep           (commit_keep_reg),
      .commit_slot           (commit_slot_reg),
      .commit_desc           (commit_desc_reg),
      .commit_route_dest     (commit_route_dest_reg),
      .commit_hot            (commit_hot_reg),
      .commit_outcome        (s_commit_outcome),
      .commit_stored         (commit_stored),
      .init_valid            (pulse_go && pulse_init),
      .init_bundle           (pulse_bundle),
      .hold                  (release_hold),
      .m_rel_valid           (release_offer),
      .m_rel_ready           (release_open),
      .m_rel                 (m_rel),
      .release_discard       (release_discard),
      .release_discard_slot  (release_discard_slot),
      .release_discard_bundle(release_discard_bundle),
      .release_discard_vc    (release_discard_vc),
      .ev_duplicate          (ev_duplicate),
      .ev_over_credit        (ev_over_credit),
      .ev_unrouted           (ev_unrouted)
  );

  assign m_rel_valid = release_offer && !release_hold;

  // Sweep of discarded slots
  reg [SLOTS-1:0] discarded_bits;
  wire sweep_go;
  wire [SLOT_W-1:0] sweep_slot;
  wire [SLOTS-1:0] sweep_hot;

  always @(*) begin
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      discarded_bits[slot_index] = (state_reg[slot_index*STATE_W+:STATE_W] == SLOT_DISCARDED);
    end
  end

  tro_fs_sweep #(
      .BUNDLES(BUNDLES),
      .SLOTS  (SLOTS)
  ) u_sweep (
      .clk               (clk),
      .rst_n             (rst_n),
      .discarded         (discarded_bits),
      .out_bundle        (out_bundle_reg),
      .init_kind         (init_kind_reg),
      .sweep_go          (sweep_go),
      .sweep_slot        (sweep_slot),
      .sweep_hot         (sweep_hot),
      .ev_timeout_discard(ev_timeout_discard),
      .ev_init_discard   (ev_init_discard)
  );

  // Slots whose last word is read this cycle, and slots whose read was
  // granted in the last cycle. A read start is marked in the slot table from
  // the start registers, a cycle after the grant, to keep the readers'
  // request ports out of the table's update logic.
  wire [GROUPS*SLOT_W-1:0] read_last_slot;
  wire [GROUPS*SLOT_W-1:0] read_start_slot;
  wire [GROUPS-1:0] read_started = start_valid_reg & ~start_write_reg;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_read_last_slot
      if (SLOT_W > ADDR_W + 1) begin : g_pad
        assign read_last_slot[group*SLOT_W+:SLOT_W] = {
          {(SLOT_W - ADDR_W - 1) {1'b0}}, read_last_addr[group*ADDR_W+:ADDR_W], group[0]
        };
        assign read_start_slot[group*SLOT_W+:SLOT_W] = {
          {(SLOT_W - ADDR_W - 1) {1'b0}}, start_addr_reg[group*ADDR_W+:ADDR_W], group[0]
        };
      end else begin : g_full
        assign read_last_slot[group*SLOT_W+:SLOT_W] = {
          read_last_addr[group*ADDR_W+:ADDR_W], group[0]
        };
        assign read_start_slot[group*SLOT_W+:SLOT_W] = {
          start_addr_reg[group*ADDR_W+:ADDR_W], group[0]
        };
      end
    end
  endgenerate

  // Slots of new flits taken by a link transmit. The slot table marks them a
  // cycle late, which is still ahead of any pulse for their output, because
  // the multipath scheduler hands out nothing for a bundle in its pulse cycle.
  reg taken_valid_reg;
  reg [SLOT_W-1:0] taken_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_valid_reg <= 1'b0;
      taken_slot_reg  <= {SLOT_W{1'b0}};
    end else begin
      taken_valid_reg <= taken_valid;
      taken_slot_reg  <= taken_slot;
    end
  end

  // Release and discard marks. A slot on offer stays held in the table and
  // turns released once the switch takes it, so a pulse treats an offer like
  // the held flits of its input. The unrouted discard is combinational from
  // the commit, and it can fall in the cycle of a handshake, so each has its
  // own registers and is marked in its slot a cycle later. In that cycle
  // slot_state shows the new state to the table's readers. No pulse falls in
  // it, because the release is held while a pulse is pending.
  reg [BUNDLE_W-1:0] release_mark_bundle_reg;
  reg [SLOTS-1:0] release_mark_hot;
  reg [SLOTS-1:0] discard_mark_hot;

  // Both marks are decoded a cycle ahead into two one-hot halves of the slot
  // number, the handshake in the release's high half, so that no gate of the
  // decode drives more than 32 slots.
  localparam MARK_LOW_W = 5;
  localparam MARK_LOW = 1 << MARK_LOW_W;
  localparam MARK_HIGH = 1 << (SLOT_W - MARK_LOW_W);

  wire release_fire = m_rel_valid && m_rel_ready;
  wire [SLOT_W-1:0] release_slot = m_rel[`TRO_RELEASE_SLOT];
  reg [MARK_HIGH-1:0] release_mark_high_reg;
  reg [MARK_LOW-1:0] release_mark_low_reg;
  integer mark_index;

  // The discard comes late in the cycle, so it is not merged into the
  // decode. Its valid is copied once per high half instead.
  reg [MARK_HIGH-1:0] discard_mark_high_reg;
  reg [MARK_LOW-1:0] discard_mark_low_reg;
  (* keep *) reg [MARK_HIGH-1:0] discard_mark_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_mark_high_reg  <= {MARK_HIGH{1'b0}};
      release_mark_low_reg   <= {{(MARK_LOW - 1) {1'b0}}, 1'b1};
      discard_mark_high_reg  <= {{(MARK_HIGH - 1) {1'b0}}, 1'b1};
      discard_mark_low_reg   <= {{(MARK_LOW - 1) {1'b0}}, 1'b1};
      discard_mark_valid_reg <= {MARK_HIGH{1'b0}};
    end else begin
      for (mark_index = 0; mark_index < MARK_HIGH; mark_index = mark_index + 1) begin
        release_mark_high_reg[mark_index] <= release_fire &&
            (release_slot[SLOT_W-1:MARK_LOW_W] == mark_index[SLOT_W-MARK_LOW_W-1:0]);
      end
      for (mark_index = 0; mark_index < MARK_LOW; mark_index = mark_index + 1) begin
        release_mark_low_reg[mark_index] <=
            (release_slot[MARK_LOW_W-1:0] == mark_index[MARK_LOW_W-1:0]);
      end
      for (mark_index = 0; mark_index < MARK_HIGH; mark_index = mark_index + 1) begin
        discard_mark_high_reg[mark_index] <=
            (release_discard_slot[SLOT_W-1:MARK_LOW_W] == mark_index[SLOT_W-MARK_LOW_W-1:0]);
      end
      for (mark_index = 0; mark_index < MARK_LOW; mark_index = mark_index + 1) begin
        discard_mark_low_reg[mark_index] <=
            (release_discard_slot[MARK_LOW_W-1:0] == mark_index[MARK_LOW_W-1:0]);
      end
      discard_mark_valid_reg <= {MARK_HIGH{release_discard}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_mark_bundle_reg <= {BUNDLE_W{1'b0}};
    end else begin
      release_mark_bundle_reg <= m_rel[`TRO_RELEASE_OUT_BUNDLE];
    end
  end

  always @(*) begin
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      release_mark_hot[slot_index] = release_mark_high_reg[slot_index/MARK_LOW] &&
          release_mark_low_reg[slot_index%MARK_LOW];
      discard_mark_hot[slot_index] = discard_mark_valid_reg[slot_index/MARK_LOW] &&
          discard_mark_high_reg[slot_index/MARK_LOW] && discard_mark_low_reg[slot_index%MARK_LOW];
      if (release_mark_hot[slot_index]) begin
        slot_state[slot_index*STATE_W+:STATE_W] = SLOT_RELEASED;
      end else if (discard_mark_hot[slot_index]) begin
        slot_state[slot_index*STATE_W+:STATE_W] = SLOT_FREE;
      end else begin
        slot_state[slot_index*STATE_W+:STATE_W] = state_reg[slot_index*STATE_W+:STATE_W];
      end
    end
  end

  // Slot table updates
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= {(SLOTS * STATE_W) {1'b0}};
      in_bundle_reg <= {(SLOTS * BUNDLE_W) {1'b0}};
      vc_reg <= {SLOTS{1'b0}};
      credit_reg <= {SLOTS{1'b0}};
      out_bundle_reg <= {(SLOTS * BUNDLE_W) {1'b0}};
      init_kind_reg <= {SLOTS{1'b0}};
    end else begin
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        if (candidate_taken[slot_index%GROUPS] &&
            candidate_hot_reg[(slot_index%GROUPS)*GROUP_SLOTS+slot_index/GROUPS]) begin
          state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_WRITING;
        end

        if (commit_valid_reg && (commit_slot_reg == slot_index[SLOT_W-1:0])) begin
          if (commit_stored) begin
            state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_HELD;
            in_bundle_reg[slot_index*BUNDLE_W+:BUNDLE_W] <= commit_desc_reg[`TRO_COMMIT_BUNDLE];
            vc_reg[slot_index] <= commit_desc_reg[`TRO_COMMIT_VC];
            credit_reg[slot_index] <= 1'b1;
          end else begin
            state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_FREE;
          end
        end

        if (release_mark_hot[slot_index]) begin
          state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_RELEASED;
          out_bundle_reg[slot_index*BUNDLE_W+:BUNDLE_W] <= release_mark_bundle_reg;
        end

        if (discard_mark_hot[slot_index]) begin
          state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_FREE;
        end

        if (taken_valid_reg && (taken_slot_reg == slot_index[SLOT_W-1:0]) &&
            (slot_state[slot_index*STATE_W+:STATE_W] == SLOT_RELEASED)) begin
          state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_TAKEN;
        end

        for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
          if (read_started[group_index] &&
              ((slot_state[slot_index*STATE_W+:STATE_W] == SLOT_RELEASED) ||
               (slot_state[slot_index*STATE_W+:STATE_W] == SLOT_TAKEN)) &&
              (read_start_slot[group_index*SLOT_W+:SLOT_W] == slot_index[SLOT_W-1:0])) begin
            state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_READING;
          end
          if (read_last[group_index] && (state_reg[slot_index*STATE_W+:STATE_W] == SLOT_READING) &&
              (read_last_slot[group_index*SLOT_W+:SLOT_W] == slot_index[SLOT_W-1:0])) begin
            state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_FREE;
          end
        end

        if (sweep_hot[slot_index]) begin
          state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_FREE;
        end

        if (pulse_go) begin
          if (pulse_init && (in_bundle_reg[slot_index*BUNDLE_W+:BUNDLE_W] == pulse_bundle)) begin
            credit_reg[slot_index] <= 1'b0;
          end
          if (pulse_init && (state_reg[slot_index*STATE_W+:STATE_W] == SLOT_HELD) &&
              (in_bundle_reg[slot_index*BUNDLE_W+:BUNDLE_W] == pulse_bundle)) begin
            state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_DISCARDED;
            out_bundle_reg[slot_index*BUNDLE_W+:BUNDLE_W] <= pulse_bundle;
            init_kind_reg[slot_index] <= 1'b1;
          end
          // A taken slot is left to its read, which frees it
          if ((state_reg[slot_index*STATE_W+:STATE_W] == SLOT_RELEASED) &&
              !(taken_valid_reg && (taken_slot_reg == slot_index[SLOT_W-1:0])) &&
              (out_bundle_reg[slot_index*BUNDLE_W+:BUNDLE_W] == pulse_bundle)) begin
            state_reg[slot_index*STATE_W+:STATE_W] <= SLOT_DISCARDED;
            init_kind_reg[slot_index] <= pulse_init;
          end
        end
      end
    end
  end

  // Credit returns of freed slots
  reg [STREAMS*RET_W-1:0] return_count;
  reg [SLOTS-1:0] orphan_bits;
  reg [SLOT_W-1:0] freed_slot;
  reg freed;
  reg [STATE_W-1:0] state;

  always @(*) begin
    return_count = {(STREAMS * RET_W) {1'b0}};
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      if (release_discard && ({release_discard_bundle, release_discard_vc} == stream_index[BUNDLE_W:0])) begin
        return_count[stream_index*RET_W+:RET_W] = return_count[stream_index*RET_W+:RET_W] + 1'b1;
      end
    end
    for (group_index = 0; group_index <= GROUPS; group_index = group_index + 1) begin
      if (group_index < GROUPS) begin
        freed_slot = read_last_slot[group_index*SLOT_W+:SLOT_W];
        freed = read_last[group_index] && (state_reg[freed_slot*STATE_W+:STATE_W] == SLOT_READING);
      end else begin
        freed_slot = sweep_slot;
        freed = sweep_go;
      end
      for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
        if (freed && credit_reg[freed_slot] &&
            ({in_bundle_reg[freed_slot*BUNDLE_W+:BUNDLE_W], vc_reg[freed_slot]} == stream_index[BUNDLE_W:0]))
        begin
          return_count[stream_index*RET_W+:RET_W] = return_count[stream_index*RET_W+:RET_W] + 1'b1;
        end
      end
    end
  end

  always @(*) begin
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      state = slot_state[slot_index*STATE_W+:STATE_W];
      orphan_bits[slot_index] = !credit_reg[slot_index] &&
          ((state == SLOT_RELEASED) || (state == SLOT_TAKEN) || (state == SLOT_READING) ||
           (state == SLOT_DISCARDED));
    end
  end

  wire [SLOT_W:0] orphan_count;

  tro_fs_count #(
      .WIDTH  (SLOTS),
      .COUNT_W(SLOT_W + 1)
  ) u_orphan_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (orphan_bits),
      .count(orphan_count)
  );

  tro_fs_credit #(
      .BUNDLES(BUNDLES),
      .SLOTS  (SLOTS),
      .WRITERS(WRITERS),
      .WINDOW (WINDOW),
      .RET_W  (RET_W)
  ) u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_reserve (cfg_reserve),
      .init_bundles(credit_init_reg),
      .return_count(return_count),
      .used_valid  (commit_valid_reg && commit_stored),
      .used_bundle (commit_desc_reg[`TRO_COMMIT_BUNDLE]),
      .used_vc     (commit_desc_reg[`TRO_COMMIT_VC]),
      .orphan_count(orphan_count),
      .credit_count(credit_count)
  );

  // The credits of a bundle read zero in the cycle after its pulse
  assign credit_cleared = credit_init_reg;

endmodule

`include "tro_defs.vh"

// Reorder windows of the flit store and the in-order release to the switch.
// Each bundle and VC keeps a window of slot numbers indexed by the low BSN
// bits, classifies every commit against its head and releases its head flit
// once stored. A copy of the head entry sits in flops next to each window,
// and the entry one past the head is looked up in advance, so a step loads
// the next head without a window read in its path. A commit that lands on
// the head goes straight into the release register, so it is offered to the
// switch in the next cycle.
module tro_fs_reorder #(
    parameter BUNDLES = `TRO_BUNDLES,
    parameter WINDOW  = `TRO_BSN_WINDOW
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [`TRO_NODES*(`TRO_BUNDLE_ID_W+1)-1:0] cfg_route,
    input wire [                        BUNDLES-1:0] bundle_usable,

    // Commit being classified
    input  wire                      commit_valid,
    input  wire                      commit_keep,
    input  wire [`TRO_SLOT_ID_W-1:0] commit_slot,
    input  wire [ `TRO_COMMIT_W-1:0] commit_desc,
    input  wire [   `TRO_NODE_W-1:0] commit_route_dest,
    input  wire [        WINDOW-1:0] commit_hot,
    output wire [`TRO_OUTCOME_W-1:0] commit_outcome,
    output wire                      commit_stored,

    // Bundle initialization and release hold
    input wire                        init_valid,
    input wire [`TRO_BUNDLE_ID_W-1:0] init_bundle,
    input wire                        hold,

    // Release to the switch, through the store's hold gate
    output wire                      m_rel_valid,
    input  wire                      m_rel_ready,
    output wire [`TRO_RELEASE_W-1:0] m_rel,

    // Unrouted discards
    output wire                        release_discard,
    output wire [  `TRO_SLOT_ID_W-1:0] release_discard_slot,
    output wire [`TRO_BUNDLE_ID_W-1:0] release_discard_bundle,
    output wire                        release_discard_vc,

    // Counter events
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_duplicate,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_over_credit,
    output wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_unrouted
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
  localparam STREAM_W = (STREAMS > 1) ? clog2(STREAMS) : 1;
  localparam SLOT_W = `TRO_SLOT_ID_W;
  localparam BSN_W = `TRO_BSN_W;
  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
  localparam NODE_W = `TRO_NODE_W;
  localparam ROUTE_W = `TRO_BUNDLE_ID_W + 1;
  localparam AMOUNT_W = `TRO_EVENT_AMOUNT_W;
  localparam [BSN_W-1:0] WINDOW_SIZE = WINDOW;
  localparam LOW = 1 << (clog2(WINDOW) / 2);
  localparam HIGH = WINDOW / LOW;

  // Window state
  reg  [       STREAMS*WINDOW-1:0] win_valid_reg;
  reg  [STREAMS*WINDOW*SLOT_W-1:0] win_slot_reg;
  reg  [STREAMS*WINDOW*NODE_W-1:0] win_dest_reg;
  reg  [        STREAMS*BSN_W-1:0] head_reg;
  reg  [        STREAMS*BSN_W-1:0] ahead_reg;
  reg  [          STREAMS*LOW-1:0] ahead_low_reg;
  reg  [         STREAMS*HIGH-1:0] ahead_high_reg;
  reg  [              STREAMS-1:0] left_reg;

  // Copies of the window entry at each head
  reg  [              STREAMS-1:0] head_valid_reg;
  reg  [       STREAMS*SLOT_W-1:0] head_slot_reg;
  reg  [       STREAMS*NODE_W-1:0] head_dest_reg;

  // Commit fields
  wire [             BUNDLE_W-1:0] commit_bundle = commit_desc[`TRO_COMMIT_BUNDLE];
  wire                             commit_vc = commit_desc[`TRO_COMMIT_VC];
  wire [                BSN_W-1:0] commit_bsn = commit_desc[`TRO_COMMIT_BSN];
  wire [               NODE_W-1:0] commit_dest = commit_desc[`TRO_COMMIT_DEST];
  wire [             STREAM_W-1:0] commit_stream;
  wire [              STREAMS-1:0] commit_stream_hot;

  generate
    if (STREAMS > 2) begin : g_stream_wide
      assign commit_stream = {commit_bundle[STREAM_W-2:0], commit_vc};
    end else begin : g_stream_narrow
      assign commit_stream = commit_vc;
    end
  endgenerate

  // Classification against the head
  wire [BSN_W-1:0] commit_head = head_reg[commit_stream*BSN_W+:BSN_W];
  wire [BSN_W-1:0] distance = commit_bsn - commit_head;
  wire in_window = distance < WINDOW_SIZE;
  wire old_duplicate = distance[BSN_W-1];
  wire [STREAMS-1:0] entry_hit;
  wire entry_full = |(entry_hit & commit_stream_hot);
  wire classify = commit_valid && commit_keep;
  wire stored = classify && in_window && !entry_full;

  reg [`TRO_OUTCOME_W-1:0] outcome;

  always @(*) begin
    if (!in_window) begin
      outcome = old_duplicate ? `TRO_OUTCOME_OLD : `TRO_OUTCOME_BEYOND;
    end else if (entry_full) begin
      outcome = `TRO_OUTCOME_DUPLICATE;
    end else begin
      outcome = `TRO_OUTCOME_STORED;
    end
  end

  assign commit_outcome = classify ? outcome : `TRO_OUTCOME_STORED;
  assign commit_stored  = stored;

  // Route table, registered because every stream looks its head up in it
  // in the cycle of the release choice
  reg [`TRO_NODES*ROUTE_W-1:0] route_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      route_reg <= {(`TRO_NODES * ROUTE_W) {1'b0}};
    end else begin
      route_reg <= cfg_route;
    end
  end

  // Commit route, looked up with its own copy of the destination
  wire [ROUTE_W-1:0] commit_route = route_reg[commit_route_dest*ROUTE_W+:ROUTE_W];
  wire [BUNDLE_W-1:0] commit_out_bundle = commit_route[BUNDLE_W-1:0];
  wire commit_route_ok = commit_route[BUNDLE_W] &&
      ({1'b0, commit_out_bundle} < BUNDLES[BUNDLE_W:0]) && bundle_usable[commit_out_bundle];

  // Lookahead entry, one-hot. Its index is kept as two one-hot halves, so a
  // step moves 32 flops of a stream rather than 256, and the step enable has
  // few enough loads to settle after the release choice.
  wire [STREAMS*WINDOW-1:0] ahead_hot;

  genvar stream;
  genvar position;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_ahead
      for (position = 0; position < WINDOW; position = position + 1) begin : g_entry
        assign ahead_hot[stream*WINDOW+position] =
            ahead_high_reg[stream*HIGH+position/LOW] && ahead_low_reg[stream*LOW+position%LOW];
      end
    end
  endgenerate

  // The head entry a step leaves is cleared a cycle late, when it is two
  // entries before the lookahead, so the step does not have to reach every
  // window entry. Until then the window reads it as empty.
  wire [STREAMS*WINDOW-1:0] left_hot;
  wire [STREAMS*WINDOW-1:0] win_valid = win_valid_reg & ~left_hot;

  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_left
      for (position = 0; position < WINDOW; position = position + 1) begin : g_entry
        assign left_hot[stream*WINDOW+position] =
            left_reg[stream] && ahead_hot[stream*WINDOW+(position+2)%WINDOW];
      end
    end
  endgenerate

  // Offer of each stream. Every head is compared with the commit on its own,
  // so a commit that lands on a head is seen without the classification mux.
  // The entry one past the head is read ahead for a step through the one-hot
  // index, because a binary select of 256 entries drives too many mux inputs
  // to settle in the cycle.
  wire [STREAMS-1:0] at_head;
  wire [STREAMS-1:0] commit_write;
  wire [STREAMS-1:0] commit_next;
  wire [STREAMS-1:0] ahead_valid;
  wire [STREAMS*SLOT_W-1:0] ahead_slot;
  wire [STREAMS*NODE_W-1:0] ahead_dest;
  wire [STREAMS*SLOT_W-1:0] offer_slot;
  wire [STREAMS*NODE_W-1:0] offer_dest;
  wire [STREAMS*BUNDLE_W-1:0] offer_out_bundle;
  wire [STREAMS-1:0] offer_route_ok;

  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_offer
      localparam [STREAM_W-1:0] STREAM = stream;

      wire [BSN_W-1:0] head = head_reg[stream*BSN_W+:BSN_W];
      wire [BSN_W-1:0] ahead = ahead_reg[stream*BSN_W+:BSN_W];
      wire [WINDOW-1:0] ahead_row = ahead_hot[stream*WINDOW+:WINDOW];
      wire [WINDOW-1:0] valid_row = win_valid[stream*WINDOW+:WINDOW];
      wire [WINDOW*SLOT_W-1:0] slot_row = win_slot_reg[stream*WINDOW*SLOT_W+:WINDOW*SLOT_W];
      wire [WINDOW*NODE_W-1:0] dest_row = win_dest_reg[stream*WINDOW*NODE_W+:WINDOW*NODE_W];
      wire own_commit = classify && (commit_stream == STREAM);

      assign commit_stream_hot[stream] = commit_stream == STREAM;
      assign entry_hit[stream] = |(valid_row & commit_hot);
      assign commit_write[stream] = stored && commit_stream_hot[stream];

      reg [SLOT_W-1:0] slot_pick;
      reg [NODE_W-1:0] dest_pick;
      integer entry;

      always @(*) begin
        slot_pick = {SLOT_W{1'b0}};
        dest_pick = {NODE_W{1'b0}};
        for (entry = 0; entry < WINDOW; entry = entry + 1) begin
          slot_pick = slot_pick | ({SLOT_W{ahead_row[entry]}} & slot_row[entry*SLOT_W+:SLOT_W]);
          dest_pick = dest_pick | ({NODE_W{ahead_row[entry]}} & dest_row[entry*NODE_W+:NODE_W]);
        end
      end

      assign at_head[stream] = own_commit && (commit_bsn == head) && !head_valid_reg[stream];
      assign ahead_valid[stream] = |(valid_row & ahead_row);
      assign ahead_slot[stream*SLOT_W+:SLOT_W] = slot_pick;
      assign ahead_dest[stream*NODE_W+:NODE_W] = dest_pick;
      assign commit_next[stream] = own_commit && (commit_bsn == ahead) && !ahead_valid[stream];

      wire [NODE_W-1:0] head_dest = head_dest_reg[stream*NODE_W+:NODE_W];
      wire [ROUTE_W-1:0] head_route = route_reg[head_dest*ROUTE_W+:ROUTE_W];
      wire [BUNDLE_W-1:0] head_out_bundle = head_route[BUNDLE_W-1:0];
      wire head_route_ok = head_route[BUNDLE_W] &&
          ({1'b0, head_out_bundle} < BUNDLES[BUNDLE_W:0]) && bundle_usable[head_out_bundle];

      assign offer_slot[stream*SLOT_W+:SLOT_W] =
          at_head[stream] ? commit_slot : head_slot_reg[stream*SLOT_W+:SLOT_W];
      assign offer_dest[stream*NODE_W+:NODE_W] = at_head[stream] ? commit_dest : head_dest;
      assign offer_out_bundle[stream*BUNDLE_W+:BUNDLE_W] =
          at_head[stream] ? commit_out_bundle : head_out_bundle;
      assign offer_route_ok[stream] = at_head[stream] ? commit_route_ok : head_route_ok;
    end
  endgenerate

  // Release choice
  wire [STREAMS-1:0] candidate = (head_valid_reg | at_head) & {STREAMS{!hold}};
  wire [STREAMS-1:0] choice;
  wire step;

  tro_rr_arbiter #(
      .N(STREAMS)
  ) u_release_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (candidate),
      .advance(step),
      .grant  (choice)
  );

  reg [STREAM_W-1:0] chosen;
  reg [SLOT_W-1:0] chosen_slot;
  reg [NODE_W-1:0] chosen_dest;
  reg [BUNDLE_W-1:0] out_bundle;
  reg route_ok;

  integer stream_index;

  always @(*) begin
    chosen = {STREAM_W{1'b0}};
    chosen_slot = {SLOT_W{1'b0}};
    chosen_dest = {NODE_W{1'b0}};
    out_bundle = {BUNDLE_W{1'b0}};
    route_ok = 1'b0;
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      if (choice[stream_index]) begin
        chosen = chosen | stream_index[STREAM_W-1:0];
        chosen_slot = chosen_slot | offer_slot[stream_index*SLOT_W+:SLOT_W];
        chosen_dest = chosen_dest | offer_dest[stream_index*NODE_W+:NODE_W];
        out_bundle = out_bundle | offer_out_bundle[stream_index*BUNDLE_W+:BUNDLE_W];
        route_ok = route_ok | offer_route_ok[stream_index];
      end
    end
  end

  wire [BUNDLE_W-1:0] chosen_bundle;
  wire chosen_vc = chosen[0];

  generate
    if (STREAM_W - 1 == BUNDLE_W) begin : g_chosen_full
      assign chosen_bundle = chosen[STREAM_W-1:1];
    end else if (STREAMS > 2) begin : g_chosen_wide
      assign chosen_bundle = {{(BUNDLE_W - STREAM_W + 1) {1'b0}}, chosen[STREAM_W-1:1]};
    end else begin : g_chosen_narrow
      assign chosen_bundle = {BUNDLE_W{1'b0}};
    end
  endgenerate

  // Release register
  reg rel_valid_reg;
  reg [`TRO_RELEASE_W-1:0] rel_reg;

  wire can_load = !rel_valid_reg || m_rel_ready;
  assign step = (|candidate) && (can_load || !route_ok);
  wire load = step && route_ok;

  // The release register still belongs to its input's window, so an
  // initialization of that input drops it with the held flits. A pulse for
  // its output leaves it, because the switch has nothing of it to drop.
  wire drop = init_valid && rel_valid_reg && (rel_reg[`TRO_RELEASE_IN_BUNDLE] == init_bundle);

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_reg <= 1'b0;
      rel_reg <= {`TRO_RELEASE_W{1'b0}};
    end else begin
      if (load) begin
        rel_valid_reg <= 1'b1;
        rel_reg[`TRO_RELEASE_SLOT] <= chosen_slot;
        rel_reg[`TRO_RELEASE_IN_BUNDLE] <= chosen_bundle;
        rel_reg[`TRO_RELEASE_VC] <= chosen_vc;
        rel_reg[`TRO_RELEASE_OUT_BUNDLE] <= out_bundle;
        rel_reg[`TRO_RELEASE_DEST] <= chosen_dest;
      end else if (m_rel_ready || drop) begin
        rel_valid_reg <= 1'b0;
      end
    end
  end

  assign m_rel_valid = rel_valid_reg;
  assign m_rel = rel_reg;

  // Window and head updates
  wire [STREAMS-1:0] init_stream;

  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_init_stream
      localparam integer BUNDLE_INDEX = stream >> 1;
      localparam [BUNDLE_W-1:0] BUNDLE = BUNDLE_INDEX[BUNDLE_W-1:0];
      assign init_stream[stream] = init_valid && (init_bundle == BUNDLE);
    end
  endgenerate

  wire [STREAMS-1:0] stream_step = choice & {STREAMS{step}};
  wire [BSN_W-1:0] first_ahead = {{(BSN_W - 1) {1'b0}}, 1'b1};
  wire [LOW-1:0] first_ahead_low = {{(LOW - 1) {1'b0}}, 1'b1} << (1 % LOW);
  wire [HIGH-1:0] first_ahead_high = {{(HIGH - 1) {1'b0}}, 1'b1} << (1 / LOW);
  integer entry_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_valid_reg <= {(STREAMS * WINDOW) {1'b0}};
      head_reg <= {(STREAMS * BSN_W) {1'b0}};
      ahead_reg <= {STREAMS{first_ahead}};
      ahead_low_reg <= {STREAMS{first_ahead_low}};
      ahead_high_reg <= {STREAMS{first_ahead_high}};
      head_valid_reg <= {STREAMS{1'b0}};
      left_reg <= {STREAMS{1'b0}};
    end else begin
      left_reg <= stream_step;
      for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
        if (stream_step[stream_index]) begin
          head_reg[stream_index*BSN_W+:BSN_W] <= ahead_reg[stream_index*BSN_W+:BSN_W];
          ahead_reg[stream_index*BSN_W+:BSN_W] <= ahead_reg[stream_index*BSN_W+:BSN_W] + 1'b1;
          ahead_low_reg[stream_index*LOW+:LOW] <=
              (ahead_low_reg[stream_index*LOW+:LOW] << 1) |
              (ahead_low_reg[stream_index*LOW+:LOW] >> (LOW - 1));
          if (ahead_low_reg[stream_index*LOW+LOW-1]) begin
            ahead_high_reg[stream_index*HIGH+:HIGH] <=
                (ahead_high_reg[stream_index*HIGH+:HIGH] << 1) |
                (ahead_high_reg[stream_index*HIGH+:HIGH] >> (HIGH - 1));
          end
          head_valid_reg[stream_index] <= commit_next[stream_index] || ahead_valid[stream_index];
        end else if (at_head[stream_index]) begin
          head_valid_reg[stream_index] <= 1'b1;
        end
      end

      // A commit released straight from the head is written too, and its
      // entry is cleared with the step's left entry in the next cycle
      win_valid_reg <= win_valid;
      for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
        for (entry_index = 0; entry_index < WINDOW; entry_index = entry_index + 1) begin
          if (commit_write[stream_index] && commit_hot[entry_index]) begin
            win_valid_reg[stream_index*WINDOW+entry_index] <= 1'b1;
          end
        end
      end
      for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
        if (init_stream[stream_index]) begin
          head_reg[stream_index*BSN_W+:BSN_W] <= {BSN_W{1'b0}};
          ahead_reg[stream_index*BSN_W+:BSN_W] <= first_ahead;
          ahead_low_reg[stream_index*LOW+:LOW] <= first_ahead_low;
          ahead_high_reg[stream_index*HIGH+:HIGH] <= first_ahead_high;
          head_valid_reg[stream_index] <= 1'b0;
          win_valid_reg[stream_index*WINDOW+:WINDOW] <= {WINDOW{1'b0}};
        end
      end
    end
  end

  // Slot numbers and destinations need no reset, a valid bit guards each
  always @(posedge clk) begin
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      if (stream_step[stream_index]) begin
        head_slot_reg[stream_index*SLOT_W+:SLOT_W] <= commit_next[stream_index] ?
            commit_slot : ahead_slot[stream_index*SLOT_W+:SLOT_W];
        head_dest_reg[stream_index*NODE_W+:NODE_W] <= commit_next[stream_index] ?
            commit_dest : ahead_dest[stream_index*NODE_W+:NODE_W];
      end else if (at_head[stream_index]) begin
        head_slot_reg[stream_index*SLOT_W+:SLOT_W] <= commit_slot;
        head_dest_reg[stream_index*NODE_W+:NODE_W] <= commit_dest;
      end
    end
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      for (entry_index = 0; entry_index < WINDOW; entry_index = entry_index + 1) begin
        if (commit_write[stream_index] && commit_hot[entry_index]) begin
          win_slot_reg[(stream_index*WINDOW+entry_index)*SLOT_W+:SLOT_W] <= commit_slot;
          win_dest_reg[(stream_index*WINDOW+entry_index)*NODE_W+:NODE_W] <= commit_dest;
        end
      end
    end
  end

  // Unrouted discards
  assign release_discard = step && !route_ok;
  assign release_discard_slot = chosen_slot;
  assign release_discard_bundle = chosen_bundle;
  assign release_discard_vc = chosen_vc;

  // Counter events, one cycle late
  reg [BUNDLES*AMOUNT_W-1:0] duplicate_amount;
  reg [BUNDLES*AMOUNT_W-1:0] over_credit_amount;
  reg [BUNDLES*AMOUNT_W-1:0] unrouted_amount;
  reg [BUNDLES*AMOUNT_W-1:0] duplicate_reg;
  reg [BUNDLES*AMOUNT_W-1:0] over_credit_reg;
  reg [BUNDLES*AMOUNT_W-1:0] unrouted_reg;

  integer bundle_index;

  always @(*) begin
    duplicate_amount   = {(BUNDLES * AMOUNT_W) {1'b0}};
    over_credit_amount = {(BUNDLES * AMOUNT_W) {1'b0}};
    unrouted_amount    = {(BUNDLES * AMOUNT_W) {1'b0}};
    for (bundle_index = 0; bundle_index < BUNDLES; bundle_index = bundle_index + 1) begin
      if (classify && (commit_bundle == bundle_index[BUNDLE_W-1:0])) begin
        duplicate_amount[bundle_index*AMOUNT_W]   = (in_window && entry_full) || old_duplicate;
        over_credit_amount[bundle_index*AMOUNT_W] = !in_window && !old_duplicate;
      end
      if (release_discard && (chosen_bundle == bundle_index[BUNDLE_W-1:0])) begin
        unrouted_amount[bundle_index*AMOUNT_W] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      duplicate_reg   <= {(BUNDLES * AMOUNT_W) {1'b0}};
      over_credit_reg <= {(BUNDLES * AMOUNT_W) {1'b0}};
      unrouted_reg    <= {(BUNDLES * AMOUNT_W) {1'b0}};
    end else begin
      duplicate_reg   <= duplicate_amount;
      over_credit_reg <= over_credit_amount;
      unrouted_reg    <= unrouted_amount;
    end
  end

  assign ev_duplicate   = duplicate_reg;
  assign ev_over_credit = over_credit_reg;
  assign ev_unrouted    = unrouted_reg;

endmodule

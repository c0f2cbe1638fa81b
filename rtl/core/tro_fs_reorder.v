`include "tro_defs.vh"

// Reorder windows of the flit store and the in-order release to the switch.
// Each bundle and VC keeps a window of slot numbers indexed by the low BSN
// bits, classifies every commit against its head and releases its head flit
// once stored. A commit that lands on the head goes straight into the
// release register, so it is offered to the switch in the next cycle.
module tro_fs_reorder #(
    parameter BUNDLES = `TRO_BUNDLES,
    parameter SLOTS   = `TRO_STORE_SLOTS,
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
    output wire [`TRO_OUTCOME_W-1:0] commit_outcome,
    output wire                      commit_stored,

    // Bundle initialization, dropped output and release hold
    input wire                        init_valid,
    input wire [`TRO_BUNDLE_ID_W-1:0] init_bundle,
    input wire                        drop_valid,
    input wire [`TRO_BUNDLE_ID_W-1:0] drop_bundle,
    input wire                        hold,

    // Release to the switch
    output wire                      m_rel_valid,
    input  wire                      m_rel_ready,
    output wire [`TRO_RELEASE_W-1:0] m_rel,

    // Slot moves
    output wire                        release_load,
    output wire [  `TRO_SLOT_ID_W-1:0] release_load_slot,
    output wire [`TRO_BUNDLE_ID_W-1:0] release_load_bundle,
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
  localparam WIN_W = (WINDOW > 1) ? clog2(WINDOW) : 1;
  localparam SLOT_W = `TRO_SLOT_ID_W;
  localparam BSN_W = `TRO_BSN_W;
  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
  localparam NODE_W = `TRO_NODE_W;
  localparam ROUTE_W = `TRO_BUNDLE_ID_W + 1;
  localparam AMOUNT_W = `TRO_EVENT_AMOUNT_W;
  localparam [BSN_W-1:0] WINDOW_SIZE = WINDOW;

  // Window state
  reg  [       STREAMS*WINDOW-1:0] win_valid_reg;
  reg  [STREAMS*WINDOW*SLOT_W-1:0] win_slot_reg;
  reg  [        STREAMS*BSN_W-1:0] head_reg;
  reg  [         SLOTS*NODE_W-1:0] slot_dest_reg;

  // Commit fields
  wire [             BUNDLE_W-1:0] commit_bundle = commit_desc[`TRO_COMMIT_BUNDLE];
  wire                             commit_vc = commit_desc[`TRO_COMMIT_VC];
  wire [                BSN_W-1:0] commit_bsn = commit_desc[`TRO_COMMIT_BSN];
  wire [               NODE_W-1:0] commit_dest = commit_desc[`TRO_COMMIT_DEST];
  wire [             STREAM_W-1:0] commit_stream;
  wire [                WIN_W-1:0] commit_index = commit_bsn[WIN_W-1:0];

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
  wire entry_full = win_valid_reg[commit_stream*WINDOW+commit_index];
  wire classify = commit_valid && commit_keep;
  wire stored = classify && in_window && !entry_full;
  wire at_head = stored && (distance == {BSN_W{1'b0}});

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

  // Head entries
  reg [STREAMS-1:0] candidate;
  reg [STREAMS*SLOT_W-1:0] head_slot;

  integer stream_index;

  always @(*) begin
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      candidate[stream_index] = win_valid_reg[stream_index*WINDOW+
          {{(32 - WIN_W) {1'b0}}, head_reg[stream_index*BSN_W+:WIN_W]}] ||
          (at_head && (commit_stream == stream_index[STREAM_W-1:0]));
      head_slot[stream_index*SLOT_W+:SLOT_W] = win_slot_reg[(stream_index*WINDOW+
          {{(32 - WIN_W) {1'b0}}, head_reg[stream_index*BSN_W+:WIN_W]})*SLOT_W+:SLOT_W];
    end
  end

  // Release choice
  wire [STREAMS-1:0] choice;
  reg [STREAM_W-1:0] chosen;
  wire step;

  tro_rr_arbiter #(
      .N(STREAMS)
  ) u_release_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (candidate & {STREAMS{!hold}}),
      .advance(step),
      .grant  (choice)
  );

  always @(*) begin
    chosen = {STREAM_W{1'b0}};
    for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
      if (choice[stream_index]) chosen = chosen | stream_index[STREAM_W-1:0];
    end
  end

  wire bypass = at_head && (commit_stream == chosen);
  wire [SLOT_W-1:0] chosen_slot = bypass ? commit_slot : head_slot[chosen*SLOT_W+:SLOT_W];
  wire [NODE_W-1:0] chosen_dest = bypass ? commit_dest : slot_dest_reg[chosen_slot*NODE_W+:NODE_W];
  wire [BSN_W-1:0] chosen_head = head_reg[chosen*BSN_W+:BSN_W];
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

  // Route lookup
  wire [ROUTE_W-1:0] route = cfg_route[chosen_dest*ROUTE_W+:ROUTE_W];
  wire [BUNDLE_W-1:0] out_bundle = route[BUNDLE_W-1:0];
  wire route_ok = route[BUNDLE_W] && ({1'b0, out_bundle} < BUNDLES[BUNDLE_W:0]) &&
      bundle_usable[out_bundle];

  // Release register
  reg rel_valid_reg;
  reg [`TRO_RELEASE_W-1:0] rel_reg;

  wire can_load = !rel_valid_reg || m_rel_ready;
  wire any_candidate = |(candidate &{STREAMS{!hold}});
  assign step = any_candidate && (can_load || !route_ok);
  wire load = step && route_ok;
  wire drop = drop_valid && rel_valid_reg && (rel_reg[`TRO_RELEASE_OUT_BUNDLE] == drop_bundle);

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

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_init_stream
      localparam integer BUNDLE_INDEX = stream >> 1;
      localparam [BUNDLE_W-1:0] BUNDLE = BUNDLE_INDEX[BUNDLE_W-1:0];
      assign init_stream[stream] = init_valid && (init_bundle == BUNDLE);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      win_valid_reg <= {(STREAMS * WINDOW) {1'b0}};
      head_reg <= {(STREAMS * BSN_W) {1'b0}};
    end else begin
      if (step) begin
        head_reg[chosen*BSN_W+:BSN_W] <= chosen_head + 1'b1;
        if (!bypass) begin
          win_valid_reg[chosen*WINDOW+chosen_head[WIN_W-1:0]] <= 1'b0;
        end
      end
      if (stored && !(step && bypass)) begin
        win_valid_reg[commit_stream*WINDOW+commit_index] <= 1'b1;
      end
      for (stream_index = 0; stream_index < STREAMS; stream_index = stream_index + 1) begin
        if (init_stream[stream_index]) begin
          head_reg[stream_index*BSN_W+:BSN_W] <= {BSN_W{1'b0}};
          win_valid_reg[stream_index*WINDOW+:WINDOW] <= {WINDOW{1'b0}};
        end
      end
    end
  end

  // Slot numbers and destinations need no reset, a valid bit guards each
  always @(posedge clk) begin
    if (stored) begin
      win_slot_reg[(commit_stream*WINDOW+commit_index)*SLOT_W+:SLOT_W] <= commit_slot;
      slot_dest_reg[commit_slot*NODE_W+:NODE_W] <= commit_dest;
    end
  end

  // Slot moves
  assign release_load = load;
  assign release_load_slot = chosen_slot;
  assign release_load_bundle = out_bundle;
  assign release_discard = step && !route_ok;
  assign release_discard_slot = chosen_slot;
  assign release_discard_bundle = chosen_bundle;
  assign release_discard_vc = chosen_vc;

  // Counter events
  reg [BUNDLES*AMOUNT_W-1:0] duplicate_amount;
  reg [BUNDLES*AMOUNT_W-1:0] over_credit_amount;
  reg [BUNDLES*AMOUNT_W-1:0] unrouted_amount;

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
      if (step && !route_ok && (chosen_bundle == bundle_index[BUNDLE_W-1:0])) begin
        unrouted_amount[bundle_index*AMOUNT_W] = 1'b1;
      end
    end
  end

  assign ev_duplicate   = duplicate_amount;
  assign ev_over_credit = over_credit_amount;
  assign ev_unrouted    = unrouted_amount;

endmodule

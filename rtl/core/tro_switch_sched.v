`include "tro_defs.vh"

// Switch scheduler. Released flits wait in one virtual output queue per output
// bundle, VC and input bundle, kept as linked lists over the store slots. Each
// cycle one queue is granted: outputs in round robin, responses first with one
// grant in eight kept for waiting requests, then inputs in round robin. A grant
// takes the next outgoing BSN of its bundle and VC, which needs downstream
// credit and fewer than 512 BSNs still holding a replay data entry. An output
// is granted only while the multipath scheduler shows room for it and no
// grant of ours for it is still in the output buffer, so the scheduler's
// holding register for that bundle is always free when the grant arrives.
module tro_switch_sched #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES,
    parameter SLOTS   = `TRO_STORE_SLOTS
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input wire [               BUNDLES-1:0] bundle_init,
    input wire [               BUNDLES-1:0] bundle_flush,

    // Released flits from the flit store
    input  wire                      s_rel_valid,
    output wire                      s_rel_ready,
    input  wire [`TRO_RELEASE_W-1:0] s_rel,

    // Downstream credits seen by each path's link receive
    input wire [              PATHS*`TRO_VCS-1:0] credit_valid,
    input wire [PATHS*`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count,
    input wire [                       PATHS-1:0] credit_load,

    // Freed replay data entries, for the 512 limit
    input wire [            PATHS-1:0] free_valid,
    input wire [PATHS*`TRO_DESC_W-1:0] free_desc,

    // Output bundles able to take a flit
    input wire [BUNDLES-1:0] out_room,

    // One grant per cycle to the multipath scheduler
    output wire                   m_grant_valid,
    input  wire                   m_grant_ready,
    output wire [`TRO_DESC_W-1:0] m_grant_desc,

    // Backlog per output bundle, for the power manager
    output wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] backlog,

    // Backlog per output bundle and VC, for the status registers
    output wire [BUNDLES*`TRO_VCS*(`TRO_SLOT_ID_W+1)-1:0] flow_backlog
);

  localparam VCS = `TRO_VCS;
  localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
  localparam SLOT_W = `TRO_SLOT_ID_W;
  localparam COUNT_W = `TRO_SLOT_ID_W + 1;
  localparam BSN_W = `TRO_BSN_W;
  localparam CREDIT_W = `TRO_CREDIT_W;
  localparam NODE_W = `TRO_NODE_W;
  localparam DESC_W = `TRO_DESC_W;
  localparam AHEAD_MAX = `TRO_BSN_AHEAD_MAX;
  localparam MAP_W = 9;
  localparam FLOWS = BUNDLES * VCS;
  localparam QUEUES = FLOWS * BUNDLES;
  localparam QUEUE_W = 5;
  localparam RUN_MAX = 3'd7;

  // Grant entry without DEST, which is read from the slot table at the output
  localparam ENTRY_W = DESC_W - NODE_W;
  localparam ENTRY_SLOT_LSB = 0;
  localparam ENTRY_VC = SLOT_W;
  localparam ENTRY_BSN_LSB = SLOT_W + 1;
  localparam ENTRY_BUNDLE_LSB = SLOT_W + 1 + BSN_W;

  // Wrap-aware maximum of two sequence numbers
  function [BSN_W-1:0] wrap_max;
    input [BSN_W-1:0] a;
    input [BSN_W-1:0] b;
    reg [BSN_W-1:0] d;
    begin
      d = a - b;
      wrap_max = ((d != {BSN_W{1'b0}}) && !d[BSN_W-1]) ? a : b;
    end
  endfunction

  // Descriptor fields of a freed entry. Only the bundle, the VC and the low
  // BSN bits are needed, so the other bits are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function [BUNDLE_W-1:0] desc_bundle;
    input [DESC_W-1:0] desc;
    begin
      desc_bundle = desc[`TRO_DESC_BUNDLE];
    end
  endfunction

  function [MAP_W:0] desc_flow_index;
    input [DESC_W-1:0] desc;
    reg [BSN_W-1:0] bsn;
    begin
      bsn = desc[`TRO_DESC_BSN];
      desc_flow_index = {desc[`TRO_DESC_VC], bsn[MAP_W-1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Run flag, low in reset so that no release is taken
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  assign s_rel_ready = rst_n && run_reg;

  // Release fields
  wire rel_fire = s_rel_valid && s_rel_ready;
  wire [SLOT_W-1:0] rel_slot = s_rel[`TRO_RELEASE_SLOT];
  wire [BUNDLE_W-1:0] rel_in = s_rel[`TRO_RELEASE_IN_BUNDLE];
  wire rel_vc = s_rel[`TRO_RELEASE_VC];
  wire [BUNDLE_W-1:0] rel_out = s_rel[`TRO_RELEASE_OUT_BUNDLE];
  wire [NODE_W-1:0] rel_dest = s_rel[`TRO_RELEASE_DEST];
  wire [QUEUE_W-1:0] rel_queue = {rel_out, rel_vc, rel_in};

  // Either pulse drops the queues of its output and the grants for it that
  // are still ours. Only an initialization restarts the numbering.
  wire [BUNDLES-1:0] bundle_drop = bundle_init | bundle_flush;

  // A release for a bundle that is dropped in the same cycle goes with the
  // rest of its queues
  wire enqueue = rel_fire && !bundle_drop[rel_out];

  // Queue state. The count of a queue does not yet include the grant of the
  // previous cycle, which is held in pop_hit_reg, so the grant never reaches
  // a count in its own cycle. The empty and single flags are of that count.
  reg [SLOT_W-1:0] head_reg[0:QUEUES-1];
  reg [SLOT_W-1:0] tail_reg[0:QUEUES-1];
  reg [COUNT_W-1:0] count_reg[0:QUEUES-1];
  reg [QUEUES-1:0] empty_reg;
  reg [QUEUES-1:0] single_reg;
  reg [SLOT_W-1:0] link_low_reg[0:SLOTS/2-1];
  reg [SLOT_W-1:0] link_high_reg[0:SLOTS/2-1];
  reg [NODE_W-1:0] slot_dest_reg[0:SLOTS-1];

  // Last grant, whose queue head and count move on one cycle late
  reg [QUEUES-1:0] pop_hit_reg;
  reg [SLOT_W-1:0] pop_slot_reg;

  // Per output bundle and VC
  reg [BSN_W-1:0] next_bsn_reg[0:FLOWS-1];
  reg [CREDIT_W-1:0] credit_reg[0:FLOWS-1];
  reg [BSN_W-1:0] oldest_reg[0:FLOWS-1];
  reg [AHEAD_MAX-1:0] outstanding_reg[0:FLOWS-1];

  // Per output bundle
  reg [COUNT_W-1:0] backlog_reg[0:BUNDLES-1];
  reg [2:0] response_run_reg[0:BUNDLES-1];

  // Output buffer of two grants, head in entry 0
  reg [ENTRY_W-1:0] out_entry_reg[0:1];
  reg [1:0] out_valid_reg;

  // Registered credit and free events
  reg [PATHS*VCS-1:0] credit_valid_reg;
  reg [PATHS*VCS*CREDIT_W-1:0] credit_count_reg;
  reg [PATHS-1:0] credit_load_reg;
  reg [PATHS-1:0] free_valid_reg;
  reg [PATHS*DESC_W-1:0] free_desc_reg;

  // Queue heads with the last grant's successor
  reg [QUEUES*SLOT_W-1:0] queue_head;
  reg [QUEUES-1:0] queue_busy;
  wire [SLOT_W-1:0]   pop_successor = pop_slot_reg[SLOT_W-1] ? link_high_reg[pop_slot_reg[SLOT_W-2:0]]
        : link_low_reg[pop_slot_reg[SLOT_W-2:0]];

  always @* begin : head_select
    integer q;

    for (q = 0; q < QUEUES; q = q + 1) begin
      queue_busy[q] = !empty_reg[q] && !(pop_hit_reg[q] && single_reg[q]);
      if (pop_hit_reg[q]) begin
        queue_head[q*SLOT_W+:SLOT_W] = pop_successor;
      end else begin
        queue_head[q*SLOT_W+:SLOT_W] = head_reg[q];
      end
    end
  end

  // Outputs with a grant in the output buffer
  reg [BUNDLES-1:0] out_pending;

  always @* begin : pending
    integer o;

    for (o = 0; o < BUNDLES; o = o + 1) begin
      out_pending[o] = (out_valid_reg[0]
                && (out_entry_reg[0][ENTRY_BUNDLE_LSB+:BUNDLE_W] == o[BUNDLE_W-1:0]))
                || (out_valid_reg[1]
                && (out_entry_reg[1][ENTRY_BUNDLE_LSB+:BUNDLE_W] == o[BUNDLE_W-1:0]));
    end
  end

  // Eligibility per output bundle and VC. The credit and 512 checks are
  // registers, formed a cycle ahead for both outcomes of the grant.
  reg  [FLOWS-1:0] flow_busy;
  reg  [FLOWS-1:0] credit_ok_reg;
  reg  [FLOWS-1:0] limit_ok_reg;
  wire [FLOWS-1:0] flow_credit_ok = credit_ok_reg;
  wire [FLOWS-1:0] flow_limit_ok = limit_ok_reg;
  reg  [FLOWS-1:0] flow_eligible;

  always @* begin : flow_check
    integer f;

    for (f = 0; f < FLOWS; f = f + 1) begin
      flow_busy[f] = |queue_busy[f*BUNDLES+:BUNDLES];
      flow_eligible[f] = flow_busy[f] && flow_credit_ok[f] && flow_limit_ok[f]
                && out_room[f/VCS] && !out_pending[f/VCS];
    end
  end

  // Response first per output, requests get one grant in eight
  reg [BUNDLES-1:0] out_response;
  reg [BUNDLES-1:0] out_eligible;
  reg [BUNDLES-1:0] request_due;

  always @* begin : vc_choice
    integer o;

    for (o = 0; o < BUNDLES; o = o + 1) begin
      request_due[o]  = (response_run_reg[o] == RUN_MAX);
      out_eligible[o] = flow_eligible[o*VCS] || flow_eligible[o*VCS+1];
      out_response[o] = flow_eligible[o*VCS+1] && !(flow_eligible[o*VCS] && request_due[o]);
    end
  end

  wire               out_space = !(&out_valid_reg);
  wire [BUNDLES-1:0] out_grant;

  // A grant to a bundle that is dropped in the same cycle is cancelled. The
  // pulse arrives late, so it only stops the grant after arbitration.
  wire               grant_cancel = |(out_grant & bundle_drop);
  wire               fire = run_reg && out_space && (|out_eligible) && !grant_cancel;

  tro_rr_arbiter #(
      .N(BUNDLES)
  ) u_out_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (out_eligible),
      .advance(fire),
      .grant  (out_grant)
  );

  // Chosen output bundle and VC
  reg [FLOWS-1:0] flow_grant;

  always @* begin : flow_choice
    integer f;

    for (f = 0; f < FLOWS; f = f + 1) begin
      flow_grant[f] = fire && out_grant[f/VCS] && (out_response[f/VCS] == f[0]);
    end
  end

  // Input round robin per output bundle and VC
  wire [QUEUES-1:0] input_grant;

  genvar flow;
  generate
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin : g_flow
      tro_rr_arbiter #(
          .N(BUNDLES)
      ) u_in_arbiter (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (queue_busy[flow*BUNDLES+:BUNDLES]),
          .advance(flow_grant[flow]),
          .grant  (input_grant[flow*BUNDLES+:BUNDLES])
      );
    end
  endgenerate

  // Granted queue, slot and BSN. The successor of the last grant is read
  // late from the links, so it joins the other heads in a last select.
  reg [  QUEUES-1:0] queue_grant;
  reg [  SLOT_W-1:0] grant_head;
  reg [  SLOT_W-1:0] grant_slot;
  reg [   BSN_W-1:0] grant_bsn;
  reg [BUNDLE_W-1:0] grant_bundle;
  reg                grant_vc;

  always @* begin : grant_select
    integer f;
    integer q;

    grant_head = {SLOT_W{1'b0}};
    grant_bsn = {BSN_W{1'b0}};
    grant_bundle = {BUNDLE_W{1'b0}};
    grant_vc = 1'b0;
    for (q = 0; q < QUEUES; q = q + 1) begin
      queue_grant[q] = flow_grant[q/BUNDLES] && input_grant[q];
      if (queue_grant[q]) begin
        grant_head = grant_head | head_reg[q];
      end
    end
    grant_slot = (|(queue_grant & pop_hit_reg)) ? pop_successor : grant_head;
    for (f = 0; f < FLOWS; f = f + 1) begin
      if (flow_grant[f]) begin
        grant_bsn = grant_bsn | next_bsn_reg[f];
        grant_bundle = grant_bundle | f[BUNDLE_W:1];
        grant_vc = grant_vc | f[0];
      end
    end
  end

  // Queues: enqueue on release, pop a cycle after the grant, drop on bundle
  // init or flush. A grant in a dropped bundle is cancelled, so no pop
  // follows a drop.
  reg [ SLOT_W-1:0] head_next     [0:QUEUES-1];
  reg [COUNT_W-1:0] count_next    [0:QUEUES-1];
  reg [ QUEUES-1:0] empty_next;
  reg [ QUEUES-1:0] single_next;
  reg [ QUEUES-1:0] queue_enqueue;
  reg [ QUEUES-1:0] queue_release;

  // The count and its flags are formed from the register for each outcome
  // and chosen by the release, which arrives late. They take the release
  // without the drop, because a drop clears them anyway. A pop never meets
  // an empty count.
  always @* begin : queue_next
    integer q;

    for (q = 0; q < QUEUES; q = q + 1) begin
      queue_enqueue[q] = enqueue && (rel_queue == q[QUEUE_W-1:0]);
      queue_release[q] = rel_fire && (rel_queue == q[QUEUE_W-1:0]);

      if (queue_release[q] == pop_hit_reg[q]) begin
        count_next[q]  = count_reg[q];
        empty_next[q]  = (count_reg[q] == {COUNT_W{1'b0}});
        single_next[q] = (count_reg[q] == {{(COUNT_W - 1) {1'b0}}, 1'b1});
      end else if (queue_release[q]) begin
        count_next[q]  = count_reg[q] + {{(COUNT_W - 1) {1'b0}}, 1'b1};
        empty_next[q]  = 1'b0;
        single_next[q] = (count_reg[q] == {COUNT_W{1'b0}});
      end else begin
        count_next[q]  = count_reg[q] - {{(COUNT_W - 1) {1'b0}}, 1'b1};
        empty_next[q]  = (count_reg[q] == {{(COUNT_W - 1) {1'b0}}, 1'b1});
        single_next[q] = (count_reg[q] == {{(COUNT_W - 2) {1'b0}}, 2'd2});
      end

      if (bundle_drop[q/(VCS*BUNDLES)]) begin
        count_next[q]  = {COUNT_W{1'b0}};
        empty_next[q]  = 1'b1;
        single_next[q] = 1'b0;
      end
      if (queue_enqueue[q] && !queue_busy[q]) begin
        head_next[q] = rel_slot;
      end else begin
        head_next[q] = queue_head[q*SLOT_W+:SLOT_W];
      end
    end
  end

  always @(posedge clk) begin : queue_update
    integer q;

    for (q = 0; q < QUEUES; q = q + 1) begin
      if (!rst_n) begin
        count_reg[q]  <= {COUNT_W{1'b0}};
        empty_reg[q]  <= 1'b1;
        single_reg[q] <= 1'b0;
      end else begin
        count_reg[q]  <= count_next[q];
        empty_reg[q]  <= empty_next[q];
        single_reg[q] <= single_next[q];
      end
      head_reg[q] <= head_next[q];
      if (queue_enqueue[q]) begin
        tail_reg[q] <= rel_slot;
      end
    end
  end

  // Links and destinations per slot. A queue that holds a flit links the new
  // one behind its tail, also when that tail is granted in the same cycle,
  // because the successor of the last grant is read from the link next cycle.
  // The links are kept in two halves to stay under the flop array limit.
  wire [SLOT_W-1:0] link_tail = tail_reg[rel_queue];
  wire              link_write = enqueue && queue_busy[rel_queue];

  always @(posedge clk) begin
    if (link_write && !link_tail[SLOT_W-1]) begin
      link_low_reg[link_tail[SLOT_W-2:0]] <= rel_slot;
    end
    if (link_write && link_tail[SLOT_W-1]) begin
      link_high_reg[link_tail[SLOT_W-2:0]] <= rel_slot;
    end
    if (enqueue) begin
      slot_dest_reg[rel_slot] <= rel_dest;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_hit_reg  <= {QUEUES{1'b0}};
      pop_slot_reg <= {SLOT_W{1'b0}};
    end else begin
      pop_hit_reg  <= queue_grant;
      pop_slot_reg <= grant_slot;
    end
  end

  // Backlogs per output bundle and per output bundle and VC. Like the queue
  // counts they take in a grant one cycle late, and the ports show them
  // less the last grant.
  reg [  FLOWS-1:0] flow_pop;
  reg [BUNDLES-1:0] bundle_pop;

  always @* begin : pop_fold
    integer f;
    integer o;

    for (f = 0; f < FLOWS; f = f + 1) begin
      flow_pop[f] = |pop_hit_reg[f*BUNDLES+:BUNDLES];
    end
    for (o = 0; o < BUNDLES; o = o + 1) begin
      bundle_pop[o] = |flow_pop[o*VCS+:VCS];
    end
  end

  reg [COUNT_W-1:0] flow_backlog_reg[0:FLOWS-1];

  always @(posedge clk) begin : backlog_update
    integer f;
    integer o;

    for (o = 0; o < BUNDLES; o = o + 1) begin
      if (!rst_n || bundle_drop[o]) begin
        backlog_reg[o] <= {COUNT_W{1'b0}};
      end else begin
        backlog_reg[o] <= backlog_reg[o]
                    + {{(COUNT_W - 1) {1'b0}}, enqueue && (rel_out == o[BUNDLE_W-1:0])}
                    - {{(COUNT_W - 1) {1'b0}}, bundle_pop[o]};
      end
    end
    for (f = 0; f < FLOWS; f = f + 1) begin
      if (!rst_n || bundle_drop[f/VCS]) begin
        flow_backlog_reg[f] <= {COUNT_W{1'b0}};
      end else begin
        flow_backlog_reg[f] <= flow_backlog_reg[f]
                    + {{(COUNT_W - 1) {1'b0}}, enqueue && ({rel_out, rel_vc} == f[BUNDLE_W:0])}
                    - {{(COUNT_W - 1) {1'b0}}, flow_pop[f]};
      end
    end
  end

  genvar bundle;
  generate
    for (bundle = 0; bundle < BUNDLES; bundle = bundle + 1) begin : g_backlog
      assign backlog[bundle*COUNT_W+:COUNT_W] = backlog_reg[bundle]
          - {{(COUNT_W - 1) {1'b0}}, bundle_pop[bundle]};
    end

    for (flow = 0; flow < FLOWS; flow = flow + 1) begin : g_flow_backlog
      assign flow_backlog[flow*COUNT_W+:COUNT_W] = flow_backlog_reg[flow]
          - {{(COUNT_W - 1) {1'b0}}, flow_pop[flow]};
    end
  endgenerate

  // Response run per output bundle
  always @(posedge clk) begin : response_update
    integer o;

    for (o = 0; o < BUNDLES; o = o + 1) begin
      if (!rst_n || bundle_drop[o]) begin
        response_run_reg[o] <= 3'd0;
      end else if (fire && out_grant[o]) begin
        if (out_response[o] && flow_eligible[o*VCS]) begin
          response_run_reg[o] <= response_run_reg[o] + 3'd1;
        end else begin
          response_run_reg[o] <= 3'd0;
        end
      end
    end
  end

  // Credit and free events, registered; those of a bundle initialized in the
  // same cycle are dropped because they belong to the old numbering
  reg  [PATHS*VCS-1:0] credit_valid_in;
  reg  [PATHS-1:0]    free_valid_in;
  reg  [BUNDLE_W-1:0] path_bundle;

  always @* begin : event_qualify
    integer p;

    for (p = 0; p < PATHS; p = p + 1) begin
      path_bundle = cfg_path_bundle[p*BUNDLE_W+:BUNDLE_W];
      credit_valid_in[p*VCS+:VCS] = credit_valid[p*VCS+:VCS] & {VCS{!bundle_init[path_bundle]}};
      free_valid_in[p] = free_valid[p] && !bundle_init[desc_bundle(free_desc[p*DESC_W+:DESC_W])];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_reg <= {(PATHS * VCS) {1'b0}};
      credit_load_reg  <= {PATHS{1'b0}};
      free_valid_reg   <= {PATHS{1'b0}};
    end else begin
      credit_valid_reg <= credit_valid_in;
      credit_load_reg  <= credit_load;
      free_valid_reg   <= free_valid_in;
    end
    credit_count_reg <= credit_count;
    free_desc_reg <= free_desc;
  end

  // Path to bundle map, registered because it is static while a path
  // carries credits and would otherwise sit ahead of every credit merge
  reg [PATHS-1:0] bundle_member_reg[0:BUNDLES-1];

  always @(posedge clk) begin : bundle_map
    integer b;
    integer p;

    for (b = 0; b < BUNDLES; b = b + 1) begin
      for (p = 0; p < PATHS; p = p + 1) begin
        bundle_member_reg[b][p] <= (cfg_path_bundle[p*BUNDLE_W+:BUNDLE_W] == b[BUNDLE_W-1:0]);
      end
    end
  end

  // Credit merge per output bundle and VC: the wrap-aware maximum over the
  // paths of the bundle, one for loads and one for plain counts. Every pair
  // of paths is compared once per VC, in parallel, and the path whose count
  // is newer than or equal to every other valid count gives the result, the
  // lower path on a tie. The counts of one bundle and VC lie well within half
  // the count space of each other, so this is the maximum a tree would find.
  reg [PATHS*PATHS-1:0] credit_newer[0:VCS-1];
  reg [CREDIT_W-1:0] count_gap;

  always @* begin : credit_order
    integer v;
    integer p;
    integer q;

    for (v = 0; v < VCS; v = v + 1) begin
      credit_newer[v] = {(PATHS * PATHS) {1'b1}};
      for (p = 0; p < PATHS; p = p + 1) begin
        for (q = p + 1; q < PATHS; q = q + 1) begin
          count_gap = credit_count_reg[(p*VCS+v)*CREDIT_W+:CREDIT_W] -
              credit_count_reg[(q*VCS+v)*CREDIT_W+:CREDIT_W];
          credit_newer[v][p*PATHS+q] = !count_gap[CREDIT_W-1] || (count_gap == {CREDIT_W{1'b0}});
          credit_newer[v][q*PATHS+p] = !credit_newer[v][p*PATHS+q];
        end
      end
    end
  end

  reg [CREDIT_W-1:0] credit_next       [0:FLOWS-1];
  reg [   FLOWS-1:0] merged_load_valid;
  reg [CREDIT_W-1:0] merged_load_value [0:FLOWS-1];
  reg [   FLOWS-1:0] merged_valid;
  reg [CREDIT_W-1:0] merged_value      [0:FLOWS-1];
  reg [   PATHS-1:0] merge_hit;
  reg [   PATHS-1:0] load_hit;
  reg [   PATHS-1:0] merge_win;
  reg [   PATHS-1:0] load_win;

  always @* begin : credit_merge
    integer p;
    integer q;
    integer f;

    for (f = 0; f < FLOWS; f = f + 1) begin
      for (p = 0; p < PATHS; p = p + 1) begin
        merge_hit[p] = credit_valid_reg[p*VCS+f%VCS] && bundle_member_reg[f/VCS][p] &&
            !credit_load_reg[p];
        load_hit[p] = credit_valid_reg[p*VCS+f%VCS] && bundle_member_reg[f/VCS][p] &&
            credit_load_reg[p];
      end
      for (p = 0; p < PATHS; p = p + 1) begin
        merge_win[p] = merge_hit[p];
        load_win[p]  = load_hit[p];
        for (q = 0; q < PATHS; q = q + 1) begin
          if (merge_hit[q] && !credit_newer[f%VCS][p*PATHS+q]) begin
            merge_win[p] = 1'b0;
          end
          if (load_hit[q] && !credit_newer[f%VCS][p*PATHS+q]) begin
            load_win[p] = 1'b0;
          end
        end
      end
      merged_valid[f] = |merge_hit;
      merged_load_valid[f] = |load_hit;
      merged_value[f] = {CREDIT_W{1'b0}};
      merged_load_value[f] = {CREDIT_W{1'b0}};
      for (p = 0; p < PATHS; p = p + 1) begin
        if (merge_win[p]) begin
          merged_value[f] = merged_value[f] | credit_count_reg[(p*VCS+f%VCS)*CREDIT_W+:CREDIT_W];
        end
        if (load_win[p]) begin
          merged_load_value[f] = merged_load_value[f] |
              credit_count_reg[(p*VCS+f%VCS)*CREDIT_W+:CREDIT_W];
        end
      end
    end
  end

  // Merged counts, registered before they meet the flow's own count. A
  // merge caught by a bundle initialization is dropped with the counts.
  reg [   FLOWS-1:0] merged_load_valid_reg;
  reg [CREDIT_W-1:0] merged_load_value_reg [0:FLOWS-1];
  reg [   FLOWS-1:0] merged_valid_reg;
  reg [CREDIT_W-1:0] merged_value_reg      [0:FLOWS-1];

  always @(posedge clk) begin : credit_stage
    integer f;

    for (f = 0; f < FLOWS; f = f + 1) begin
      if (!rst_n || bundle_init[f/VCS]) begin
        merged_load_valid_reg[f] <= 1'b0;
        merged_valid_reg[f] <= 1'b0;
      end else begin
        merged_load_valid_reg[f] <= merged_load_valid[f];
        merged_valid_reg[f] <= merged_valid[f];
      end
      merged_load_value_reg[f] <= merged_load_value[f];
      merged_value_reg[f] <= merged_value[f];
    end
  end

  always @* begin : credit_apply
    integer f;

    for (f = 0; f < FLOWS; f = f + 1) begin
      if (merged_load_valid_reg[f]) begin
        credit_next[f] = merged_load_value_reg[f];
      end else if (merged_valid_reg[f]) begin
        credit_next[f] = wrap_max(credit_reg[f], merged_value_reg[f]);
      end else begin
        credit_next[f] = credit_reg[f];
      end
    end
  end

  // Outstanding map per output bundle and VC: a bit per BSN from the oldest
  // one with a data entry up to the next, which never span 512 or more
  reg [AHEAD_MAX-1:0] freed        [0:FLOWS-1];
  reg [      MAP_W:0] event_index;
  reg [ BUNDLE_W-1:0] event_bundle;

  always @* begin : free_decode
    integer p;
    integer f;

    for (f = 0; f < FLOWS; f = f + 1) begin
      freed[f] = {AHEAD_MAX{1'b0}};
    end
    for (p = 0; p < PATHS; p = p + 1) begin
      event_bundle = desc_bundle(free_desc_reg[p*DESC_W+:DESC_W]);
      event_index  = desc_flow_index(free_desc_reg[p*DESC_W+:DESC_W]);
      if (free_valid_reg[p]) begin
        freed[{event_bundle, event_index[MAP_W]}][event_index[MAP_W-1:0]] = 1'b1;
      end
    end
  end

  // Credit and 512 checks of the next cycle, with and without a grant now.
  // A grant moves the next BSN one up, so both checks of the grant come from
  // the same two differences by compares against their edge values, and no
  // carry chain waits for the grant.
  localparam [BSN_W-1:0] GAP_TOP = {BSN_W{1'b1}};
  localparam [BSN_W-1:0] GAP_HALF = {1'b0, {(BSN_W - 1) {1'b1}}};

  reg [BSN_W-1:0] oldest_next[0:FLOWS-1];
  reg [BSN_W-1:0] credit_gap;
  reg [BSN_W-1:0] ahead;
  reg [FLOWS-1:0] credit_ok_stay;
  reg [FLOWS-1:0] credit_ok_step;
  reg [FLOWS-1:0] limit_ok_stay;
  reg [FLOWS-1:0] limit_ok_step;

  always @* begin : check_next
    integer f;

    for (f = 0; f < FLOWS; f = f + 1) begin
      oldest_next[f] = oldest_reg[f];
      if ((oldest_reg[f] != next_bsn_reg[f]) && !outstanding_reg[f][oldest_reg[f][MAP_W-1:0]]) begin
        oldest_next[f] = oldest_reg[f] + {{(BSN_W - 1) {1'b0}}, 1'b1};
      end
      credit_gap = next_bsn_reg[f] - credit_next[f];
      ahead = next_bsn_reg[f] - oldest_next[f];
      credit_ok_stay[f] = credit_gap[BSN_W-1];
      credit_ok_step[f] = (credit_gap[BSN_W-1] && (credit_gap != GAP_TOP)) || (credit_gap == GAP_HALF);
      limit_ok_stay[f] = !ahead[BSN_W-1];
      limit_ok_step[f] = (!ahead[BSN_W-1] && (ahead != GAP_HALF)) || (ahead == GAP_TOP);
    end
  end

  // Counts of a flow start from zero after reset or initialization, which
  // leaves no credit and the 512 limit clear
  always @(posedge clk) begin : check_update
    integer f;

    for (f = 0; f < FLOWS; f = f + 1) begin
      if (!rst_n || bundle_init[f/VCS]) begin
        credit_ok_reg[f] <= 1'b0;
        limit_ok_reg[f]  <= 1'b1;
      end else begin
        credit_ok_reg[f] <= flow_grant[f] ? credit_ok_step[f] : credit_ok_stay[f];
        limit_ok_reg[f]  <= flow_grant[f] ? limit_ok_step[f] : limit_ok_stay[f];
      end
    end
  end

  always @(posedge clk) begin : flow_update
    integer f;

    for (f = 0; f < FLOWS; f = f + 1) begin
      if (!rst_n || bundle_init[f/VCS]) begin
        next_bsn_reg[f] <= {BSN_W{1'b0}};
        credit_reg[f] <= {CREDIT_W{1'b0}};
        oldest_reg[f] <= {BSN_W{1'b0}};
        outstanding_reg[f] <= {AHEAD_MAX{1'b0}};
      end else begin
        credit_reg[f] <= credit_next[f];
        if (flow_grant[f]) begin
          next_bsn_reg[f] <= next_bsn_reg[f] + {{(BSN_W - 1) {1'b0}}, 1'b1};
        end
        oldest_reg[f] <= oldest_next[f];
        outstanding_reg[f] <= (outstanding_reg[f] & ~freed[f])
                    | ({{(AHEAD_MAX - 1) {1'b0}}, flow_grant[f]} << next_bsn_reg[f][MAP_W-1:0]);
      end
    end
  end

  // Output buffer: pop, drop, close the gap, then append the new grant
  wire               out_pop = m_grant_valid && m_grant_ready;
  wire [ENTRY_W-1:0] grant_entry = {grant_bundle, grant_bsn, grant_vc, grant_slot};
  wire [        1:0] out_drop;
  wire [        1:0] out_keep;

  assign out_drop[0] = bundle_drop[out_entry_reg[0][ENTRY_BUNDLE_LSB+:BUNDLE_W]];
  assign out_drop[1] = bundle_drop[out_entry_reg[1][ENTRY_BUNDLE_LSB+:BUNDLE_W]];
  assign out_keep[0] = out_valid_reg[0] && !out_pop && !out_drop[0];
  assign out_keep[1] = out_valid_reg[1] && !out_drop[1];

  wire head_from_second = !out_keep[0] && out_keep[1];
  wire head_left = out_keep[0] || out_keep[1];
  wire second_left = out_keep[0] && out_keep[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 2'b00;
    end else begin
      out_valid_reg[0] <= head_left || fire;
      out_valid_reg[1] <= second_left || (head_left && fire);
    end
    if (head_from_second) begin
      out_entry_reg[0] <= out_entry_reg[1];
    end else if (!head_left && fire) begin
      out_entry_reg[0] <= grant_entry;
    end
    if (head_left && fire) begin
      out_entry_reg[1] <= grant_entry;
    end
  end

  wire [ENTRY_W-1:0] out_entry = out_entry_reg[0];
  wire [ SLOT_W-1:0] out_slot = out_entry[ENTRY_SLOT_LSB+:SLOT_W];

  assign m_grant_valid = rst_n && out_valid_reg[0];
  assign m_grant_desc[`TRO_DESC_SLOT] = out_slot;
  assign m_grant_desc[`TRO_DESC_VC] = out_entry[ENTRY_VC];
  assign m_grant_desc[`TRO_DESC_BSN] = out_entry[ENTRY_BSN_LSB+:BSN_W];
  assign m_grant_desc[`TRO_DESC_DEST] = slot_dest_reg[out_slot];
  assign m_grant_desc[`TRO_DESC_BUNDLE] = out_entry[ENTRY_BUNDLE_LSB+:BUNDLE_W];

endmodule

// Formal harness for tro_replay_buffer at 4 data entries: no loss, no duplication, bounded progress
// and fair replay offers
`include "tro_defs.vh"

module tro_replay_buffer_props #(
    parameter ENTRIES        = 4,
    parameter ENTRY_W        = 2,
    parameter TIMER_LIMIT    = 6,
    parameter GRANT_WAIT_MAX = 1,
    parameter REPLAY_BOUND   = 5 + 3 * (ENTRIES - 1),
    parameter REPORT_BOUND   = 8,
    parameter MAP_BITS       = 8
) (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic path_down,
    input logic flush,
    input logic [`TRO_PSN_W-1:0] flush_psn,
    input logic start,

    // ACK records on two link receive ports, the others idle. Each map
    // carries MAP_BITS PSNs from its base, the most a bounded run can send.
    input logic [           1:0] ack_valid,
    input logic [           1:0] ack_epoch,
    input logic [         2*7-1:0] ack_base,
    input logic [           1:0] ack_nak,
    input logic [2*MAP_BITS-1:0] ack_map,
    input logic [2*MAP_BITS-1:0] ack_mask,

    // Link transmit: a new flit, a replay of this path's granted request, or
    // a replay of another path's entry
    input logic                  sent_valid,
    input logic                  sent_new,
    input logic                  grant_here,
    input logic [`TRO_REF_W-1:0] remote_ref,
    input logic                  replay_grant,

    // Data entry events from two other paths
    input logic [             1:0] event_ack_valid,
    input logic [2*`TRO_REF_W-1:0] event_ack_ref,
    input logic [             1:0] event_mark_valid,
    input logic [2*`TRO_REF_W-1:0] event_mark_ref,

    // Data RAM traffic, which only holds entries back from new flits
    input logic                       copy_valid,
    input logic [        ENTRY_W-1:0] copy_entry,
    input logic [`TRO_BEAT_IDX_W-1:0] copy_beat,
    input logic                       rd_req,
    input logic [        ENTRY_W-1:0] rd_entry
);

  localparam PATHS = `TRO_PATHS;
  localparam REC_W = `TRO_REC_W;
  localparam REF_W = `TRO_REF_W;
  localparam DESC_W = `TRO_DESC_W;
  localparam PSN_W = `TRO_PSN_W;
  localparam GEN_W = `TRO_GEN_W;
  localparam WAIT_W = 5;

  // Ports of the buffer
  logic [PATHS-1:0] s_ack_valid;
  logic [PATHS*REC_W-1:0] s_ack_rec;
  logic [PATHS-1:0] s_entry_ack_valid;
  logic [PATHS*REF_W-1:0] s_entry_ack_ref;
  logic [PATHS-1:0] s_entry_mark_valid;
  logic [PATHS*REF_W-1:0] s_entry_mark_ref;
  logic s_sent_valid;
  logic [REF_W-1:0] s_sent_ref;
  logic [DESC_W-1:0] s_sent_desc;
  logic [PSN_W-1:0] next_psn;
  logic [PSN_W-1:0] psn_low;
  logic [ENTRY_W-1:0] free_entry;
  logic m_replay_req;
  logic [REF_W-1:0] m_replay_ref;
  logic [DESC_W-1:0] m_replay_desc;
  logic m_free_valid;
  logic [DESC_W-1:0] m_free_desc;
  logic room_new;
  logic room_replay;
  logic entries_free;
  logic stat_timeout;

  // Restart state of the harness
  logic [2:0] down_seen_reg;
  logic down_recent;
  logic tx_epoch_reg;
  logic [1:0] current_record;

  logic [2*REC_W-1:0] ack_rec;

  always_comb begin
    ack_rec = '0;
    for (int port = 0; port < 2; port++) begin
      ack_rec[port*REC_W+`TRO_REC_EPOCH] = ack_epoch[port];
      ack_rec[port*REC_W+1+:7] = ack_base[port*7+:7];
      ack_rec[port*REC_W+`TRO_REC_NAK] = ack_nak[port];
      ack_rec[port*REC_W+9+:MAP_BITS] = ack_map[port*MAP_BITS+:MAP_BITS];
      ack_rec[port*REC_W+73+:MAP_BITS] = ack_mask[port*MAP_BITS+:MAP_BITS];
    end
  end

  assign s_ack_valid = {{(PATHS - 2) {1'b0}}, ack_valid};
  assign s_ack_rec = {{((PATHS - 2) * REC_W) {1'b0}}, ack_rec};
  assign s_entry_ack_valid = {{(PATHS - 2) {1'b0}}, event_ack_valid};
  assign s_entry_ack_ref = {{((PATHS - 2) * REF_W) {1'b0}}, event_ack_ref};
  assign s_entry_mark_valid = {{(PATHS - 2) {1'b0}}, event_mark_valid};
  assign s_entry_mark_ref = {{((PATHS - 2) * REF_W) {1'b0}}, event_mark_ref};

  // Shadow state per data entry: the flit it holds (live), the count of
  // flits it has held (incarnation, carried in the descriptor) and the
  // generation the contract gives it
  logic [ENTRIES-1:0] live_reg;
  logic [ENTRIES-1:0][1:0] incarnation_reg;
  logic [ENTRIES-1:0][GEN_W-1:0] gen_reg;

  logic local_replay;
  logic new_take;
  logic [ENTRY_W-1:0] request_entry;

  assign local_replay = replay_grant && grant_here;
  assign new_take = sent_valid && sent_new;
  assign request_entry = m_replay_ref[`TRO_PATH_ID_W+:ENTRY_W];
  assign s_sent_valid = sent_valid;
  assign s_sent_ref = sent_new ? REF_W'({free_entry, 3'd0}) :
      (local_replay ? m_replay_ref : remote_ref);
  assign s_sent_desc = DESC_W'({incarnation_reg[free_entry] + 2'd1, free_entry});

  tro_replay_buffer #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W)
  ) u_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart           (restart),
      .path_id           (3'd0),
      .path_down         (path_down),
      .flush             (flush),
      .flush_psn         (flush_psn),
      .tx_epoch          (tx_epoch_reg),
      .cfg_timer_limit   (16'(TIMER_LIMIT)),
      .s_ack_valid       (s_ack_valid),
      .s_ack_rec         (s_ack_rec),
      .s_sent_valid      (s_sent_valid),
      .s_sent_new        (sent_new),
      .s_sent_ref        (s_sent_ref),
      .s_sent_desc       (s_sent_desc),
      .next_psn          (next_psn),
      .psn_low           (psn_low),
      .free_entry        (free_entry),
      .s_copy_valid      (copy_valid),
      .s_copy_entry      (copy_entry),
      .s_copy_beat       (copy_beat),
      .s_copy_data       ({`TRO_BEAT_W{1'b0}}),
      .s_rd_req          (rd_req),
      .s_rd_entry        (rd_entry),
      .s_rd_grant        (),
      .s_rd_valid        (),
      .s_rd_data         (),
      .m_entry_ack_valid (),
      .m_entry_ack_ref   (),
      .s_entry_ack_valid (s_entry_ack_valid),
      .s_entry_ack_ref   (s_entry_ack_ref),
      .m_entry_mark_valid(),
      .m_entry_mark_ref  (),
      .s_entry_mark_valid(s_entry_mark_valid),
      .s_entry_mark_ref  (s_entry_mark_ref),
      .m_replay_req      (m_replay_req),
      .m_replay_ref      (m_replay_ref),
      .m_replay_desc     (m_replay_desc),
      .m_replay_grant    (replay_grant),
      .m_free_valid      (m_free_valid),
      .m_free_desc       (m_free_desc),
      .room_new          (room_new),
      .room_replay       (room_replay),
      .window_empty      (),
      .entries_free      (entries_free),
      .stat_nak_received (),
      .stat_timeout      (stat_timeout),
      .stat_replay       (),
      .stat_flush_freed  ()
  );

  // The solver may start the design in any state, so only the harness's first
  // cycle marker has an initial value. It forces a reset in that cycle.
  logic first_cycle_reg = 1'b1;

  always @(posedge clk) begin
    first_cycle_reg <= 1'b0;
  end

  // Path down and restart as seen over the last three cycles. Every restart
  // inverts the transmit epoch.

  assign down_recent = restart || (|down_seen_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      down_seen_reg <= '0;
      tx_epoch_reg  <= 1'b0;
    end else begin
      down_seen_reg <= {down_seen_reg[1:0], restart};
      if (restart && !down_seen_reg[0]) tx_epoch_reg <= !tx_epoch_reg;
    end
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      current_record[port] = ack_valid[port] &&
          (ack_rec[port*`TRO_REC_W+`TRO_REC_EPOCH] == tx_epoch_reg);
    end
  end

  // Per-entry events seen at the ports
  logic [ENTRIES-1:0] take;
  logic [ENTRIES-1:0] granted;
  logic [ENTRIES-1:0] covered;
  logic [ENTRIES-1:0] naked;
  logic [ENTRIES-1:0] event_ack;
  logic [ENTRIES-1:0] event_mark;
  logic [ENTRIES-1:0] event_any;
  logic [ENTRIES-1:0] reported;
  logic [ENTRIES-1:0] report_due_hit;
  logic report_known;
  logic [ENTRY_W-1:0] report_entry;
  logic [1:0] report_incarnation;

  // Local transmission of each entry: its PSN, open until a grant moves the
  // data on, a timeout, a path down or a flush
  logic [ENTRIES-1:0][PSN_W-1:0] local_psn_reg;
  logic [ENTRIES-1:0] local_open_reg;
  logic [ENTRIES-1:0] local_open_before_reg;
  logic [ENTRIES-1:0] remote_out_reg;
  logic [ENTRIES-1:0] may_free_reg;
  logic [ENTRIES-1:0] free_due_reg;
  logic [ENTRIES-1:0] may_mark_reg;
  logic [ENTRIES-1:0] mark_due_reg;
  logic [ENTRIES-1:0] report_due_reg;
  logic [ENTRIES-1:0][1:0] report_incarnation_reg;
  logic [ENTRIES-1:0][WAIT_W-1:0] mark_wait_reg;
  logic [ENTRIES-1:0][WAIT_W-1:0] report_wait_reg;

  // A record covers PSN x when its map bit for x is carried and set, or x is
  // older than its base, whatever PSN_LOW the buffer held
  function automatic logic record_covers(input logic [REC_W-1:0] record,
                                         input logic [PSN_W-1:0] psn, input logic epoch);
    logic [PSN_W-1:0] offset;
    logic [PSN_W-1:0] behind;
    logic [63:0] map;
    logic [63:0] mask;
    offset = psn - record[`TRO_REC_BASE];
    behind = record[`TRO_REC_BASE] - psn;
    map = record[`TRO_REC_MAP];
    mask = record[`TRO_REC_MASK];
    record_covers = (record[`TRO_REC_EPOCH] == epoch) &&
        ((!offset[PSN_W-1] && map[offset[5:0]] && mask[offset[5:0]]) ||
         ((behind != '0) && (behind <= PSN_W'(64))));
  endfunction

  function automatic logic event_matches(input logic [REF_W-1:0] ref_value,
                                         input int entry, input logic [GEN_W-1:0] gen);
    event_matches = (ref_value[`TRO_REF_PATH] == '0) &&
        (ref_value[`TRO_REF_ENTRY] == `TRO_REPLAY_ID_W'(entry)) &&
        (ref_value[`TRO_REF_GEN] == gen);
  endfunction

  assign report_entry = m_free_desc[ENTRY_W-1:0];
  assign report_incarnation = m_free_desc[ENTRY_W+:2];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      take[entry] = new_take && (free_entry == ENTRY_W'(entry));
      granted[entry] = replay_grant && (request_entry == ENTRY_W'(entry));
      covered[entry] = 1'b0;
      naked[entry] = 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (ack_valid[port] && local_open_reg[entry] &&
            record_covers(ack_rec[port*REC_W+:REC_W], local_psn_reg[entry], tx_epoch_reg)) begin
          covered[entry] = 1'b1;
        end
        if (current_record[port] && local_open_reg[entry] &&
            ack_rec[port*REC_W+`TRO_REC_NAK] &&
            (ack_rec[port*REC_W+1+:PSN_W] == local_psn_reg[entry])) begin
          naked[entry] = 1'b1;
        end
      end
      event_ack[entry] = 1'b0;
      event_mark[entry] = 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (event_ack_valid[port] &&
            event_matches(event_ack_ref[port*REF_W+:REF_W], entry, gen_reg[entry])) begin
          event_ack[entry] = 1'b1;
        end
        if (event_mark_valid[port] &&
            event_matches(event_mark_ref[port*REF_W+:REF_W], entry, gen_reg[entry])) begin
          event_mark[entry] = 1'b1;
        end
      end
      event_any[entry] = event_ack[entry] || event_mark[entry];
      report_due_hit[entry] = m_free_valid && (report_entry == ENTRY_W'(entry)) &&
          report_due_reg[entry] && (report_incarnation == report_incarnation_reg[entry]);
      reported[entry] = m_free_valid && (report_entry == ENTRY_W'(entry)) &&
          !report_due_hit[entry];
    end
    report_known = !m_free_valid || (|report_due_hit) ||
        (live_reg[report_entry] && may_free_reg[report_entry] &&
         (report_incarnation == incarnation_reg[report_entry]));
  end

  // Shadow update. The free report of an entry, a flush and a new flit into
  // the entry can meet in one cycle, and are applied in that order.
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= '0;
      incarnation_reg <= '0;
      gen_reg <= '0;
      local_open_reg <= '0;
      local_open_before_reg <= '0;
      remote_out_reg <= '0;
      may_free_reg <= '0;
      free_due_reg <= '0;
      may_mark_reg <= '0;
      mark_due_reg <= '0;
      report_due_reg <= '0;
      mark_wait_reg <= '0;
      report_wait_reg <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic live;
        logic [GEN_W-1:0] gen;
        logic local_open;
        logic remote_out;
        logic may_free;
        logic free_due;
        logic may_mark;
        logic mark_due;
        logic report_due;
        logic request_shown;

        live = live_reg[entry];
        gen = gen_reg[entry];
        local_open = local_open_reg[entry];
        remote_out = remote_out_reg[entry];
        may_free = may_free_reg[entry];
        free_due = free_due_reg[entry];
        may_mark = may_mark_reg[entry];
        mark_due = mark_due_reg[entry];
        report_due = report_due_reg[entry];
        request_shown = m_replay_req && (request_entry == ENTRY_W'(entry));

        // ACKs and marks of the current flit
        if (live) begin
          if (covered[entry] || event_ack[entry]) may_free = 1'b1;
          if (event_ack[entry]) free_due = 1'b1;
          if (naked[entry] || event_mark[entry] ||
              ((stat_timeout || down_recent) && local_open)) begin
            may_mark = 1'b1;
          end
          if (!may_free && !covered[entry] && !event_ack[entry] &&
              ((naked[entry] && local_open) || event_mark[entry] ||
               (stat_timeout && local_open_before_reg[entry]) ||
               (restart && local_open))) begin
            mark_due = 1'b1;
          end
        end
        if (event_any[entry]) remote_out = 1'b0;
        if ((stat_timeout && local_open_before_reg[entry]) || down_seen_reg[2]) local_open = 1'b0;

        // A grant moves the flit's current transmission to the replay
        if (granted[entry]) begin
          local_open = local_replay;
          remote_out = !local_replay;
          may_mark = 1'b0;
          mark_due = 1'b0;
          local_psn_reg[entry] <= next_psn;
        end

        // Free report
        if (report_due_hit[entry]) begin
          report_due = 1'b0;
        end else if (reported[entry] && live) begin
          live = 1'b0;
          gen = gen + 1'b1;
        end

        // A flush frees every entry and drops the reports still owed. A flit
        // taken in the flush cycle keeps its entry.
        if (flush) begin
          if (live) gen = gen + 1'b1;
          live = 1'b0;
          local_open = 1'b0;
          remote_out = 1'b0;
          free_due = 1'b0;
          may_mark = 1'b0;
          mark_due = 1'b0;
          report_due = 1'b0;
        end

        // New flit
        if (take[entry]) begin
          if (live) begin
            report_due = 1'b1;
            report_incarnation_reg[entry] <= incarnation_reg[entry];
            gen = gen + 1'b1;
          end
          live = 1'b1;
          local_open = 1'b1;
          remote_out = 1'b0;
          may_free = 1'b0;
          free_due = 1'b0;
          may_mark = 1'b0;
          mark_due = 1'b0;
          local_psn_reg[entry] <= next_psn;
          incarnation_reg[entry] <= incarnation_reg[entry] + 2'd1;
        end

        if (!live) begin
          may_free = 1'b0;
        end

        live_reg[entry] <= live;
        gen_reg[entry] <= gen;
        local_open_reg[entry] <= local_open;
        local_open_before_reg[entry] <= local_open_reg[entry] && !granted[entry] && !take[entry];
        remote_out_reg[entry] <= remote_out;
        may_free_reg[entry] <= may_free;
        free_due_reg[entry] <= free_due && live;
        may_mark_reg[entry] <= may_mark;
        mark_due_reg[entry] <= mark_due && !may_free;
        report_due_reg[entry] <= report_due;

        // Waits for a replay request and for a free report
        if (!mark_due_reg[entry] || may_free_reg[entry] || request_shown || flush) begin
          mark_wait_reg[entry] <= '0;
        end else begin
          mark_wait_reg[entry] <= mark_wait_reg[entry] + 1'b1;
        end
        if (!(free_due_reg[entry] || report_due_reg[entry]) || reported[entry] ||
            report_due_hit[entry] || flush) begin
          report_wait_reg[entry] <= '0;
        end else begin
          report_wait_reg[entry] <= report_wait_reg[entry] + 1'b1;
        end
      end
    end
  end

  // Cycles the replay request has waited for its grant
  logic [1:0] grant_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !m_replay_req || replay_grant) begin
      grant_wait_reg <= '0;
    end else begin
      grant_wait_reg <= grant_wait_reg + 1'b1;
    end
  end

  // Offers of other entries taken while an entry is marked in the buffer and
  // not offered itself. The marks are read from the buffer, as the
  // specification's bound counts from the mark.
  localparam PASS_W = 3;

  logic [ENTRIES-1:0] marked;
  logic [ENTRIES-1:0][PASS_W-1:0] passed_reg;

  assign marked = u_buffer.marked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      passed_reg <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!marked[entry] || (m_replay_req && (request_entry == ENTRY_W'(entry)))) begin
          passed_reg[entry] <= '0;
        end else if (replay_grant) begin
          passed_reg[entry] <= passed_reg[entry] + 1'b1;
        end
      end
    end
  end

  // Cycles a mark due at the ports waits to show in the buffer
  localparam MARK_LAG = 3;

  logic [ENTRIES-1:0][WAIT_W-1:0] mark_lag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_lag_reg <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!mark_due_reg[entry] || may_free_reg[entry] || marked[entry] || flush ||
            (m_replay_req && (request_entry == ENTRY_W'(entry)))) begin
          mark_lag_reg[entry] <= '0;
        end else begin
          mark_lag_reg[entry] <= mark_lag_reg[entry] + 1'b1;
        end
      end
    end
  end

  // Environment
  m_start_in_reset :
  assume property (@(posedge clk) !first_cycle_reg || !rst_n);

  // Link transmit sends only with room and never while the path restarts
  m_sent_room :
  assume property (@(posedge clk) !sent_valid ||
      (!restart && !path_down && (sent_new ? room_new : room_replay)));

  // Path down comes with restart, and the restart exchange that follows takes
  // far longer than three cycles. No data flit is sent and no record of the
  // new epoch arrives before it ends.
  m_down_restarts :
  assume property (@(posedge clk) !path_down || restart);

  m_quiet_after_restart :
  assume property (@(posedge clk) !down_recent || (!sent_valid && !(|current_record)));

  // A grant answers the request, and a grant on this path comes with the send
  m_grant_requested :
  assume property (@(posedge clk) !replay_grant || m_replay_req);

  m_grant_sent :
  assume property (@(posedge clk) !local_replay || (sent_valid && !sent_new));

  // Link transmit names the PSN of its oldest flit not on the line by the
  // end of the cycle, or the next PSN when it holds none. It holds at most
  // three flits, starts them in the order taken, at most one a cycle
  // (start), and drops them all at a flush or a restart. A flit taken in the
  // flush cycle drops nothing, so the flush PSN is then the next PSN.
  logic [1:0] held_reg;
  logic [1:0] held_now;

  assign held_now = held_reg - 2'(start && (held_reg != 2'd0));

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 2'd0;
    end else if (restart || flush) begin
      held_reg <= 2'(sent_valid);
    end else begin
      held_reg <= held_now + 2'(sent_valid);
    end
  end

  m_held_three :
  assume property (@(posedge clk) !sent_valid || (held_now != 2'd3));

  m_flush_psn :
  assume property (@(posedge clk) !rst_n || (flush_psn == next_psn - PSN_W'(held_now)));

  m_flush_take :
  assume property (@(posedge clk) !flush || !sent_valid || (held_now == 2'd0));

  // Another path's replay carries a reference of that path
  m_remote_replay :
  assume property (@(posedge clk) !sent_valid || sent_new || local_replay ||
      (remote_ref[`TRO_REF_PATH] != '0));

  // The multipath scheduler grants a request within GRANT_WAIT_MAX cycles
  m_grant_fair :
  assume property (@(posedge clk) !m_replay_req || replay_grant ||
      (grant_wait_reg != 2'(GRANT_WAIT_MAX)));

  // Another path sends one event for each replay it was granted, with the
  // reference it got. A late event of an older generation may come at any
  // time, but never one of a generation not yet handed out.
  logic [3:0] event_port_valid;
  logic [3:0][REF_W-1:0] event_port_ref;
  logic [3:0] event_port_legal;

  assign event_port_valid = {event_mark_valid, event_ack_valid};
  assign event_port_ref = {event_mark_ref, event_ack_ref};

  always_comb begin
    for (int port = 0; port < 4; port++) begin
      logic [REF_W-1:0] ref_value;
      logic [GEN_W-1:0] age;
      ref_value = event_port_ref[port];
      age = gen_reg[ref_value[`TRO_PATH_ID_W+:ENTRY_W]] - ref_value[`TRO_REF_GEN];
      event_port_legal[port] = !event_port_valid[port] || (ref_value[`TRO_REF_PATH] != '0) ||
          (ref_value[`TRO_REF_ENTRY] >= `TRO_REPLAY_ID_W'(ENTRIES)) || (age == 2'd1) ||
          (age == 2'd2) ||
          ((age == 2'd0) && remote_out_reg[ref_value[`TRO_PATH_ID_W+:ENTRY_W]]);
    end
  end

  m_event_legal :
  assume property (@(posedge clk) event_port_legal == '1);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_events
    m_event_once :
    assume property (@(posedge clk) !event_any[entry] ||
        (((event_ack[entry] + event_mark[entry]) == 1) &&
         !(event_ack_valid[0] && event_ack_valid[1] &&
           (event_ack_ref[0+:REF_W] == event_ack_ref[REF_W+:REF_W])) &&
         !(event_mark_valid[0] && event_mark_valid[1] &&
           (event_mark_ref[0+:REF_W] == event_mark_ref[REF_W+:REF_W]))));
  end

  // No loss: an entry goes to a new flit, is reported free, or shows as free
  // only after an ACK of its flit or a flush
  a_reuse_acked :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !new_take ||
      !live_reg[free_entry] || may_free_reg[free_entry]);

  a_report_acked :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || report_known);

  a_entries_free_acked :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !entries_free ||
      ((live_reg & ~may_free_reg) == '0));

  // A flit taken outside a restart gets the next PSN
  logic sent_before_reg;
  logic [PSN_W-1:0] next_psn_before_reg;

  always @(posedge clk) begin
    sent_before_reg <= rst_n && sent_valid;
    next_psn_before_reg <= next_psn;
  end

  a_sent_recorded :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !sent_before_reg ||
      (next_psn == next_psn_before_reg + 1'b1));

  // PSN_LOW never passes the PSN that link transmit names, and the path goes
  // on from that PSN after a flush
  a_psn_low_held :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || down_recent ||
      (PSN_W'(flush_psn - psn_low) <= PSN_W'(next_psn - psn_low)));

  logic flush_before_reg;
  logic [PSN_W-1:0] flush_psn_before_reg;

  always @(posedge clk) begin
    flush_before_reg <= rst_n && flush && !down_recent;
    flush_psn_before_reg <= flush_psn;
  end

  a_flush_resume :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !flush_before_reg ||
      ((psn_low == flush_psn_before_reg) &&
       (next_psn == flush_psn_before_reg + PSN_W'(sent_before_reg))));

  // No duplication: a replay is requested only for a held flit after a mark,
  // with its generation and descriptor
  a_replay_marked :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !m_replay_req ||
      ((m_replay_ref[`TRO_REF_PATH] == '0) &&
       (m_replay_ref[`TRO_REF_ENTRY] < `TRO_REPLAY_ID_W'(ENTRIES)) &&
       live_reg[request_entry] && may_mark_reg[request_entry] &&
       (m_replay_ref[`TRO_REF_GEN] == gen_reg[request_entry]) &&
       (m_replay_desc[ENTRY_W+1:0] == {incarnation_reg[request_entry], request_entry})));

  // Bounded progress: a marked flit is requested, and a freed flit reported
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_progress
    a_replay_progress :
    assert property (@(posedge clk) first_cycle_reg || !rst_n ||
        (mark_wait_reg[entry] < WAIT_W'(REPLAY_BOUND)));

    a_report_progress :
    assert property (@(posedge clk) first_cycle_reg || !rst_n ||
        (report_wait_reg[entry] < WAIT_W'(REPORT_BOUND)));
  end

  // Fair offers: a marked entry is offered after at most ENTRIES - 1 offers
  // of other entries. A mark that the ports have made reaches the buffer's
  // data entry within MARK_LAG cycles, so a request's wait splits into the
  // lag, reached in full within the depth, and the wait for the offer,
  // which the offer proof bounds without a depth.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_fair
    a_replay_fair :
    assert property (@(posedge clk) first_cycle_reg || !rst_n ||
        (passed_reg[entry] < PASS_W'(ENTRIES)));

    a_mark_lag :
    assert property (@(posedge clk) first_cycle_reg || !rst_n ||
        (mark_lag_reg[entry] < WAIT_W'(MARK_LAG + 1)));
  end

  // Reachability
  always @(posedge clk) begin
    if (!first_cycle_reg && rst_n) begin
      c_reuse_after_ack : cover (new_take && live_reg[free_entry] && may_free_reg[free_entry]);
      c_report : cover (m_free_valid && !(|report_due_hit));
      c_report_after_reuse : cover (|report_due_hit);
      c_replay_here : cover (local_replay);
      c_replay_elsewhere : cover (replay_grant && !grant_here);
      c_mark_by_nak : cover (|(naked & live_reg & local_open_reg));
      c_mark_by_event : cover (|(event_mark & live_reg));
      c_ack_by_event : cover (|(event_ack & live_reg));
      c_mark_by_timeout : cover (stat_timeout && (|(live_reg & local_open_before_reg)));
      c_mark_by_down : cover (path_down && (|(live_reg & local_open_reg)));
      c_mark_by_standby : cover (restart && !path_down && (|(live_reg & local_open_reg)));
      c_replay_waits : cover ((mark_wait_reg[0] == WAIT_W'(4)) && m_replay_req && (request_entry == '0));
      c_all_used : cover (live_reg == '1);
      c_flush_live : cover (flush && (|live_reg));
      c_mark_lag : cover (mark_lag_reg[0] == WAIT_W'(MARK_LAG));
    end
  end

endmodule

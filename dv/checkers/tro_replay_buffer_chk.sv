// Checker for tro_replay_buffer: data entry freeing, PSN window and data
// entry invariants, the handshakes of its ports, and the formal properties.
// Reset is synchronous, so properties are qualified with rst_n as sampled.
`include "tro_defs.vh"

module tro_replay_buffer_chk #(
    parameter ENTRIES = `TRO_REPLAY_ENTRIES,
    parameter ENTRY_W = `TRO_REPLAY_ID_W
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     restart,
    input logic [               `TRO_PATH_ID_W-1:0] path_id,
    input logic                                     path_down,
    input logic                                     flush,
    input logic                                     tx_epoch,
    input logic [                             15:0] cfg_timer_limit,
    input logic [                   `TRO_PATHS-1:0] s_ack_valid,
    input logic [        `TRO_PATHS*`TRO_REC_W-1:0] s_ack_rec,
    input logic                                     s_sent_valid,
    input logic                                     s_sent_new,
    input logic [                   `TRO_REF_W-1:0] s_sent_ref,
    input logic [                  `TRO_DESC_W-1:0] s_sent_desc,
    input logic [                   `TRO_PSN_W-1:0] next_psn,
    input logic [                   `TRO_PSN_W-1:0] psn_low,
    input logic [                   `TRO_PSN_W-1:0] flush_psn,
    input logic [                      ENTRY_W-1:0] free_entry,
    input logic                                     s_copy_valid,
    input logic [                      ENTRY_W-1:0] s_copy_entry,
    input logic [              `TRO_BEAT_IDX_W-1:0] s_copy_beat,
    input logic                                     s_rd_req,
    input logic                                     s_rd_grant,
    input logic                                     s_rd_valid,
    input logic                                     m_entry_ack_valid,
    input logic [                   `TRO_REF_W-1:0] m_entry_ack_ref,
    input logic                                     m_entry_mark_valid,
    input logic [                   `TRO_REF_W-1:0] m_entry_mark_ref,
    input logic [                   `TRO_PATHS-1:0] s_entry_ack_valid,
    input logic [        `TRO_PATHS*`TRO_REF_W-1:0] s_entry_ack_ref,
    input logic [                   `TRO_PATHS-1:0] s_entry_mark_valid,
    input logic [        `TRO_PATHS*`TRO_REF_W-1:0] s_entry_mark_ref,
    input logic                                     m_replay_req,
    input logic [                   `TRO_REF_W-1:0] m_replay_ref,
    input logic [                  `TRO_DESC_W-1:0] m_replay_desc,
    input logic                                     m_replay_grant,
    input logic                                     m_free_valid,
    input logic [                  `TRO_DESC_W-1:0] m_free_desc,
    input logic                                     stat_timeout,
    input logic                                     room_new,
    input logic                                     room_replay,
    input logic                                     window_empty,
    input logic                                     entries_free,

    // Data entries
    input logic [                      ENTRIES-1:0] used,
    input logic [                      ENTRIES-1:0] marked,
    input logic [                 `TRO_GEN_W-1:0] gen       [ENTRIES],
    input logic [     (ENTRIES<<`TRO_GEN_W)-1:0]   ack_hit,
    input logic [                      ENTRIES-1:0] entry_free,
    input logic                                     rd_active,
    input logic [                      ENTRY_W-1:0] rd_entry,
    input logic [                      ENTRIES-1:0] reading,

    // PSN window
    input logic [              `TRO_PSN_WINDOW-1:0] open,
    input logic [              `TRO_PSN_WINDOW-1:0] lap,
    input logic [              `TRO_PSN_WINDOW-1:0] owe_ack,
    input logic [              `TRO_PSN_WINDOW-1:0] owe_mark,
    input logic [                   `TRO_REF_W-1:0] slot_ref  [`TRO_PSN_WINDOW],
    input logic [                             15:0] timer,
    input logic                                     timer_due
);

  localparam int Slots = `TRO_PSN_WINDOW;
  localparam int GenW = `TRO_GEN_W;
  localparam int Beats = `TRO_STORE_BEATS;
  localparam int ReadProgressCycles = 32;

  // Freed only by a matching ACK or a flush, with a generation bump
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic [GenW-1:0] gen_now;
    logic [GenW-1:0] gen_before;
    logic            matching_ack;
    logic            freed_before;
    logic            may_free_before;
    logic            used_before;
    logic            checked;

    assign gen_now = gen[e];
    assign matching_ack = ack_hit[{ENTRY_W'(e), gen_now}];

    always @(posedge clk) begin
      gen_before      <= gen_now;
      freed_before    <= entry_free[e];
      may_free_before <= flush || (matching_ack && entry_free[e]);
      used_before     <= used[e];
      checked         <= rst_n;
    end

    a_free_by_ack :
    assert property (@(posedge clk) rst_n && checked && used_before && !used[e] |-> may_free_before)
    else $error("tro_replay_buffer: data entry %0d freed without a matching ACK", e);

    a_gen_bump :
    assert property (@(posedge clk) rst_n && checked && freed_before |->
        gen_now == GenW'(gen_before + 1'b1))
    else $error("tro_replay_buffer: data entry %0d freed without a generation bump", e);

    a_marked_used :
    assert property (@(posedge clk) rst_n |-> !marked[e] || used[e])
    else $error("tro_replay_buffer: data entry %0d marked but not in use", e);
  end

  // Open local PSN entries point at their data entry in its current
  // generation, and at most one is open per data entry. A flush breaks the
  // link for the entries open at that time.
  logic [Slots-1:0] stale;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (flush) stale[s] <= 1'b1;
        else if (!open[s]) stale[s] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        int entry;
        entry = int'(slot_ref[s][`TRO_REF_ENTRY]);
        if (owe_ack[s] || owe_mark[s]) begin
          a_owing_remote :
          assert (slot_ref[s][`TRO_REF_PATH] != path_id)
          else $error("tro_replay_buffer: PSN slot %0d owes an event for a local entry", s);
        end
        if (open[s] && !stale[s] && (slot_ref[s][`TRO_REF_PATH] == path_id)) begin
          a_open_points_used :
          assert (entry < ENTRIES && used[entry] && gen[entry] == slot_ref[s][`TRO_REF_GEN])
          else $error("tro_replay_buffer: open PSN slot %0d points at entry %0d not in use", s,
                      entry);
          for (int t = s + 1; t < Slots; t++) begin
            a_one_open_per_entry :
            assert (!(open[t] && !stale[t] && slot_ref[t] == slot_ref[s]))
            else $error("tro_replay_buffer: PSN slots %0d and %0d open on one data entry", s, t);
          end
        end
      end
    end
  end

  // PSN window
  logic [`TRO_PSN_W-1:0] in_flight;
  logic [Slots-1:0] in_window;

  assign in_flight = next_psn - psn_low;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      logic [`TRO_PSN_W-1:0] offset;
      logic [`TRO_PSN_W-1:0] psn;
      offset = {1'b0, 6'(s)} - psn_low;
      offset[`TRO_PSN_W-1] = 1'b0;
      psn = psn_low + offset;
      in_window[s] = (offset < in_flight) && (lap[s] == psn[`TRO_PSN_W-1]);
    end
  end

  a_window_size :
  assert property (@(posedge clk) rst_n |-> int'(in_flight) <= Slots)
  else $error("tro_replay_buffer: %0d PSNs in flight", in_flight);

  a_open_inside :
  assert property (@(posedge clk) rst_n |-> (open & ~in_window) == '0)
  else $error("tro_replay_buffer: open PSN slot outside PSN_LOW to next PSN");

  a_open_or_owing :
  assert property (@(posedge clk) rst_n |-> (open & (owe_ack | owe_mark)) == '0 &&
      (owe_ack & owe_mark) == '0)
  else $error("tro_replay_buffer: PSN slot both open and owing an event");

  a_window_empty :
  assert property (@(posedge clk) rst_n |-> window_empty == (open == '0))
  else $error("tro_replay_buffer: window_empty %0d with open slots %h", window_empty, open);

  a_entries_free :
  assert property (@(posedge clk) rst_n |-> entries_free == (used == '0))
  else $error("tro_replay_buffer: entries_free %0d with entries %h", entries_free, used);

  // The window registers the expiry compare a cycle ahead. The due bit must
  // equal the compare of the timer with the limit of the cycle before, which
  // reset sets to its highest value.
  logic [15:0] limit_before;

  always @(posedge clk) begin
    limit_before <= rst_n ? cfg_timer_limit : 16'hffff;
  end

  a_timer_due :
  assert property (@(posedge clk) rst_n |-> timer_due == (16'(timer + 1'b1) >= limit_before))
  else $error("tro_replay_buffer: timer due %0d at timer %0d, limit %0d", $sampled(timer_due),
              $sampled(timer), $sampled(limit_before));

  // With no entry open, PSN_LOW is the next PSN, or the PSN that link
  // transmit named two cycles before while it held a flit
  logic named_held;

  assign named_held = (flush_psn != next_psn) && !flush;

  a_psn_low_oldest :
  assert property (@(posedge clk) rst_n && window_empty && $past(
      rst_n && window_empty
  ) && !$past(
      s_sent_valid
  ) && !$past(
      restart
  ) && !$past(
      named_held, 2
  ) |-> psn_low == next_psn)
  else $error("tro_replay_buffer: PSN_LOW %0d with an empty window, next PSN %0d", psn_low,
              next_psn);

  // A flush closes every PSN entry except one opened in the flush cycle, and
  // drops the events owed to other paths
  logic [Slots-1:0] flush_keep;

  assign flush_keep = s_sent_valid ? (Slots'(1) << next_psn[5:0]) : '0;

  a_flush_closes :
  assert property (@(posedge clk) rst_n && flush |=> !rst_n || ((open & ~$past(
      flush_keep
  )) == '0 && (owe_ack | owe_mark) == '0 && !m_entry_ack_valid && !m_entry_mark_valid))
  else $error("tro_replay_buffer: PSN entries or owed events left open by a flush");

  // Transmissions
  a_sent_room :
  assert property (@(posedge clk) rst_n && s_sent_valid |-> (s_sent_new ? room_new : room_replay))
  else $error("tro_replay_buffer: transmission without room");

  a_sent_not_in_restart :
  assert property (@(posedge clk) rst_n && (restart || path_down) |-> !s_sent_valid)
  else $error("tro_replay_buffer: transmission while the path is restarting");

  // Link transmit knows no path number, so only the entry is checked
  a_sent_new_entry :
  assert property (@(posedge clk) rst_n && s_sent_valid && s_sent_new |->
      s_sent_ref[`TRO_REF_ENTRY] == `TRO_REPLAY_ID_W'(free_entry))
  else $error("tro_replay_buffer: new flit reference is not free_entry of this path");

  a_reading_entry :
  assert property (@(posedge clk) rst_n |->
      reading == (rd_active ? (ENTRIES'(1) << rd_entry) : '0))
  else $error("tro_replay_buffer: entries %h shown as read, read of %0d active %0d", reading,
              rd_entry, rd_active);

  a_free_entry_unused :
  assert property (@(posedge clk) rst_n && room_new |-> !used[free_entry] &&
      !(rd_active && rd_entry == free_entry))
  else $error("tro_replay_buffer: free_entry %0d in use or being read", free_entry);

  // Events go to other paths, one of each kind a cycle
  a_ack_event_remote :
  assert property (@(posedge clk) rst_n && m_entry_ack_valid |->
      m_entry_ack_ref[`TRO_REF_PATH] != path_id)
  else $error("tro_replay_buffer: ACK event for this path's own entry");

  a_mark_event_remote :
  assert property (@(posedge clk) rst_n && m_entry_mark_valid |->
      m_entry_mark_ref[`TRO_REF_PATH] != path_id)
  else $error("tro_replay_buffer: mark event for this path's own entry");

  // Replay request
  logic [ENTRY_W-1:0] replay_entry;

  assign replay_entry = ENTRY_W'(m_replay_ref[`TRO_REF_ENTRY]);

  a_grant_with_request :
  assert property (@(posedge clk) rst_n && m_replay_grant |-> m_replay_req)
  else $error("tro_replay_buffer: replay grant without a request");

  a_request_held :
  assert property (@(posedge clk) rst_n && m_replay_req && !m_replay_grant |=> !rst_n || $past(
      flush
  ) || (m_replay_req && $stable(
      m_replay_ref
  ) && $stable(
      m_replay_desc
  )))
  else $error("tro_replay_buffer: replay request dropped or changed before its grant");

  a_request_marked :
  assert property (@(posedge clk) rst_n && m_replay_req |->
      m_replay_ref[`TRO_REF_PATH] == path_id && int'(m_replay_ref[`TRO_REF_ENTRY]) < ENTRIES &&
      marked[replay_entry] && used[replay_entry] && gen[replay_entry] == m_replay_ref[`TRO_REF_GEN])
  else $error("tro_replay_buffer: replay request for an entry that is not marked");


  // Read port: one grant at a time, six beats, progress past copies
  int beats_owed;
  int read_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_owed <= 0;
      read_wait  <= 0;
    end else begin
      beats_owed <= beats_owed + (s_rd_grant ? Beats : 0) - (s_rd_valid ? 1 : 0);
      read_wait  <= (beats_owed == 0 || s_rd_valid) ? 0 : read_wait + 1;
    end
  end

  a_grant_requested :
  assert property (@(posedge clk) rst_n && s_rd_grant |-> $past(
      s_rd_req
  ) && beats_owed == 0)
  else $error("tro_replay_buffer: read granted without a request or during a read");

  a_grant_pulse :
  assert property (@(posedge clk) rst_n && s_rd_grant |=> !s_rd_grant)
  else $error("tro_replay_buffer: read grant longer than one cycle");

  a_beats_in_read :
  assert property (@(posedge clk) rst_n && s_rd_valid |-> beats_owed > 0)
  else $error("tro_replay_buffer: read beat outside a granted read");

  a_read_progress :
  assert property (@(posedge clk) rst_n |-> read_wait < ReadProgressCycles)
  else $error("tro_replay_buffer: read waited %0d cycles for a beat", read_wait);

  a_copy_beat :
  assert property (@(posedge clk) rst_n && s_copy_valid |-> int'(s_copy_beat) < Beats &&
      int'(s_copy_entry) < ENTRIES)
  else $error("tro_replay_buffer: copy beat %0d of entry %0d out of range", s_copy_beat,
              s_copy_entry);


  // Properties of the formal proof, checked on every data entry. A shadow
  // model built from the ports alone keeps, for each entry, the flit it
  // holds (live), the generation the contract gives it, and what the ports
  // have shown of the flit's ACKs and marks since it was taken.
  localparam int PsnW = `TRO_PSN_W;
  localparam int RecW = `TRO_REC_W;
  localparam int RefW = `TRO_REF_W;
  localparam int Paths = `TRO_PATHS;
  localparam int GrantWaitMax = 1;
  localparam int ReplayBound = 5 + 3 * (ENTRIES - 1);
  // One report a cycle, lowest entry first, so a free waits up to two
  // cycles in the pipeline and one cycle for each other entry reported first
  localparam int ReportIdle = 3;
  localparam int ReportBound = ENTRIES + 2;

  logic              model_live             [ENTRIES];
  logic [  GenW-1:0] model_gen              [ENTRIES];
  logic [`TRO_DESC_W-1:0] model_desc        [ENTRIES];
  logic [  PsnW-1:0] local_psn              [ENTRIES];
  logic              local_open             [ENTRIES];
  logic              local_open_before      [ENTRIES];
  logic              may_free               [ENTRIES];
  logic              free_due               [ENTRIES];
  logic              may_mark               [ENTRIES];
  logic              mark_due               [ENTRIES];
  logic              report_due             [ENTRIES];
  logic [`TRO_DESC_W-1:0] report_desc       [ENTRIES];
  int                mark_wait              [ENTRIES];
  int                report_wait            [ENTRIES];
  int                report_idle            [ENTRIES];
  logic [       2:0] restart_seen;
  int                grant_wait;

  logic              restart_recent;
  logic              replay_fair;
  logic              local_replay;
  logic [ENTRY_W-1:0] request_entry;
  logic [ENTRIES-1:0] taken;
  logic [ENTRIES-1:0] granted;
  logic [ENTRIES-1:0] covered;
  logic [ENTRIES-1:0] naked;
  logic [ENTRIES-1:0] event_ack;
  logic [ENTRIES-1:0] event_mark;
  logic [ENTRIES-1:0] report_owed_match;
  logic [ENTRIES-1:0] report_live_match;
  logic [ENTRIES-1:0] report_owed_hit;
  logic [ENTRIES-1:0] report_live_hit;
  logic              report_known;
  logic              reuse_acked;
  logic              all_free_acked;
  logic              replay_marked;

  // A record covers PSN x when its map bit for x is carried and set, or x is
  // older than its base
  function automatic logic record_covers(input logic [RecW-1:0] record,
                                         input logic [PsnW-1:0] psn, input logic epoch);
    logic [PsnW-1:0] offset;
    logic [PsnW-1:0] behind;
    logic [63:0] map;
    logic [63:0] mask;
    offset = psn - record[`TRO_REC_BASE];
    behind = record[`TRO_REC_BASE] - psn;
    map = record[`TRO_REC_MAP];
    mask = record[`TRO_REC_MASK];
    return (record[`TRO_REC_EPOCH] == epoch) &&
        ((!offset[PsnW-1] && map[offset[5:0]] && mask[offset[5:0]]) ||
         ((behind != '0) && (int'(behind) <= 64)));
  endfunction

  assign restart_recent = restart || (|restart_seen);
  assign request_entry = ENTRY_W'(m_replay_ref[`TRO_REF_ENTRY]);
  assign local_replay = m_replay_grant && s_sent_valid && !s_sent_new &&
      (s_sent_ref[`TRO_REF_PATH] == path_id);
  assign replay_fair = !(m_replay_req && !m_replay_grant && (grant_wait >= GrantWaitMax));

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      taken[entry] = s_sent_valid && s_sent_new && (free_entry == ENTRY_W'(entry));
      granted[entry] = m_replay_grant && m_replay_req && (request_entry == ENTRY_W'(entry));
      covered[entry] = 1'b0;
      naked[entry] = 1'b0;
      event_ack[entry] = 1'b0;
      event_mark[entry] = 1'b0;
      for (int port = 0; port < Paths; port++) begin
        logic [RecW-1:0] record;
        logic [RefW-1:0] ack_ref;
        logic [RefW-1:0] mark_ref;
        record = s_ack_rec[port*RecW+:RecW];
        ack_ref = s_entry_ack_ref[port*RefW+:RefW];
        mark_ref = s_entry_mark_ref[port*RefW+:RefW];
        if (s_ack_valid[port] && local_open[entry] &&
            record_covers(record, local_psn[entry], tx_epoch)) begin
          covered[entry] = 1'b1;
        end
        if (s_ack_valid[port] && local_open[entry] && (record[`TRO_REC_EPOCH] == tx_epoch) &&
            record[`TRO_REC_NAK] && (record[`TRO_REC_BASE] == local_psn[entry])) begin
          naked[entry] = 1'b1;
        end
        if (s_entry_ack_valid[port] && (ack_ref[`TRO_REF_PATH] == path_id) &&
            (int'(ack_ref[`TRO_REF_ENTRY]) == entry) && (ack_ref[`TRO_REF_GEN] == model_gen[entry])) begin
          event_ack[entry] = 1'b1;
        end
        if (s_entry_mark_valid[port] && (mark_ref[`TRO_REF_PATH] == path_id) &&
            (int'(mark_ref[`TRO_REF_ENTRY]) == entry) &&
            (mark_ref[`TRO_REF_GEN] == model_gen[entry])) begin
          event_mark[entry] = 1'b1;
        end
      end
      report_owed_match[entry] = m_free_valid && report_due[entry] &&
          (report_desc[entry] == m_free_desc);
      report_live_match[entry] = m_free_valid && model_live[entry] && may_free[entry] &&
          (model_desc[entry] == m_free_desc);
    end

    // A report retires one flit, an owed report ahead of a live entry. Both
    // vectors are complete here, as a test inside the loop above would read
    // the bits of higher entries from the previous evaluation.
    report_owed_hit = report_owed_match & (~report_owed_match + 1'b1);
    report_live_hit = (report_owed_match != '0) ? '0 :
        (report_live_match & (~report_live_match + 1'b1));
    report_known = !m_free_valid || (|report_owed_hit) || (|report_live_hit);
    reuse_acked = !(s_sent_valid && s_sent_new) || !model_live[free_entry] ||
        may_free[free_entry];
    all_free_acked = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (model_live[entry] && !may_free[entry]) all_free_acked = 1'b0;
    end
    replay_marked = !m_replay_req || ((m_replay_ref[`TRO_REF_PATH] == path_id) &&
        (int'(m_replay_ref[`TRO_REF_ENTRY]) < ENTRIES) && model_live[request_entry] &&
        may_mark[request_entry] && (m_replay_ref[`TRO_REF_GEN] == model_gen[request_entry]) &&
        (m_replay_desc == model_desc[request_entry]));
  end

  // Shadow update: ACKs and marks, a grant, the free report, a flush and a
  // new flit, in that order
  always @(posedge clk) begin
    if (!rst_n) begin
      restart_seen <= '0;
      grant_wait   <= 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        model_live[entry] <= 1'b0;
        model_gen[entry] <= '0;
        local_open[entry] <= 1'b0;
        local_open_before[entry] <= 1'b0;
        may_free[entry] <= 1'b0;
        free_due[entry] <= 1'b0;
        may_mark[entry] <= 1'b0;
        mark_due[entry] <= 1'b0;
        report_due[entry] <= 1'b0;
        mark_wait[entry] <= 0;
        report_wait[entry] <= 0;
        report_idle[entry] <= 0;
      end
    end else begin
      restart_seen <= {restart_seen[1:0], restart || path_down};
      grant_wait   <= (!m_replay_req || m_replay_grant) ? 0 : grant_wait + 1;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic live;
        logic [GenW-1:0] generation;
        logic open_now;
        logic free_ok;
        logic free_owed;
        logic mark_ok;
        logic mark_owed;
        logic owed;
        logic request_shown;

        live = model_live[entry];
        generation = model_gen[entry];
        open_now = local_open[entry];
        free_ok = may_free[entry];
        free_owed = free_due[entry];
        mark_ok = may_mark[entry];
        mark_owed = mark_due[entry];
        owed = report_due[entry];
        request_shown = m_replay_req && (request_entry == ENTRY_W'(entry));

        if (live) begin
          if (covered[entry] || event_ack[entry]) free_ok = 1'b1;
          if (event_ack[entry]) free_owed = 1'b1;
          if (naked[entry] || event_mark[entry] ||
              ((stat_timeout || restart_recent || path_down) && open_now)) begin
            mark_ok = 1'b1;
          end
          if (!free_ok && ((naked[entry] && open_now) || event_mark[entry] ||
                           (stat_timeout && local_open_before[entry]) ||
                           ((restart || path_down) && open_now))) begin
            mark_owed = 1'b1;
          end
        end
        if ((stat_timeout && local_open_before[entry]) || restart_seen[2]) open_now = 1'b0;

        if (granted[entry]) begin
          open_now = local_replay;
          mark_ok = 1'b0;
          mark_owed = 1'b0;
          local_psn[entry] <= next_psn;
        end

        if (report_owed_hit[entry]) begin
          owed = 1'b0;
        end else if (report_live_hit[entry]) begin
          live = 1'b0;
          generation = generation + 1'b1;
        end

        if (flush) begin
          if (live) generation = generation + 1'b1;
          live = 1'b0;
          open_now = 1'b0;
          free_owed = 1'b0;
          mark_ok = 1'b0;
          mark_owed = 1'b0;
          owed = 1'b0;
        end

        if (taken[entry]) begin
          if (live) begin
            owed = 1'b1;
            report_desc[entry] <= model_desc[entry];
            generation = generation + 1'b1;
          end
          live = 1'b1;
          open_now = 1'b1;
          free_ok = 1'b0;
          free_owed = 1'b0;
          mark_ok = 1'b0;
          mark_owed = 1'b0;
          local_psn[entry] <= next_psn;
          model_desc[entry] <= s_sent_desc;
        end
        if (!live) free_ok = 1'b0;

        model_live[entry] <= live;
        model_gen[entry] <= generation;
        local_open[entry] <= open_now;
        local_open_before[entry] <= local_open[entry] && !granted[entry] && !taken[entry];
        may_free[entry] <= free_ok;
        free_due[entry] <= free_owed && live;
        may_mark[entry] <= mark_ok;
        mark_due[entry] <= mark_owed && !free_ok;
        report_due[entry] <= owed;

        // An unfair grant wait starts the count again, as the proof assumes
        // every request is granted within GrantWaitMax cycles
        if (!mark_due[entry] || may_free[entry] || request_shown || flush || !replay_fair) begin
          mark_wait[entry] <= 0;
        end else begin
          mark_wait[entry] <= mark_wait[entry] + 1;
        end
        if (!(free_due[entry] || report_due[entry]) || report_live_hit[entry] ||
            report_owed_hit[entry] || flush) begin
          report_wait[entry] <= 0;
        end else begin
          report_wait[entry] <= report_wait[entry] + 1;
        end
        if (!(free_due[entry] || report_due[entry]) || report_live_hit[entry] ||
            report_owed_hit[entry] || flush) begin
          report_idle[entry] <= 0;
        end else if (!m_free_valid) begin
          report_idle[entry] <= report_idle[entry] + 1;
        end
      end
    end
  end

  // Fair offers, as in the offer proof: while an entry is marked and not on
  // offer, at most ENTRIES - 1 offers of other entries are taken, and it
  // waits at most OfferWait cycles while every request is granted within
  // GrantWaitMax + 1 cycles. Offers go round robin from the entry of the
  // last offer, and the two potentials bound what is left of each count.
  localparam int OfferCycles = GrantWaitMax + 2;
  localparam int OfferWait = 1 + OfferCycles * (ENTRIES - 1);
  localparam int MarkLag = 3;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_fair
    logic waiting;
    int   offers_passed;
    int   offer_wait;
    int   distance;
    int   fair_left;
    int   wait_left;
    int   mark_lag;

    assign waiting = marked[e] && !(m_replay_req && replay_entry == ENTRY_W'(e));
    assign distance = ((e - int'(replay_entry) - 1 + ENTRIES) % ENTRIES) + 1;
    assign fair_left = offers_passed + distance + (m_replay_req ? 1 : 0);
    assign wait_left = offer_wait + 1 + OfferCycles * (distance - 1) +
        (m_replay_req ? (GrantWaitMax - grant_wait + 1) : 0);

    always @(posedge clk) begin
      if (!rst_n || !waiting) begin
        offers_passed <= 0;
        offer_wait    <= 0;
      end else begin
        offers_passed <= offers_passed + ((m_replay_req && m_replay_grant) ? 1 : 0);
        offer_wait    <= replay_fair ? offer_wait + 1 : 0;
      end
    end

    // Cycles a mark due at the ports waits to show in the data entry
    always @(posedge clk) begin
      if (!rst_n || !mark_due[e] || may_free[e] || marked[e] || flush ||
          (m_replay_req && replay_entry == ENTRY_W'(e))) begin
        mark_lag <= 0;
      end else begin
        mark_lag <= mark_lag + 1;
      end
    end

    a_replay_fair :
    assert property (@(posedge clk) rst_n |-> offers_passed < ENTRIES)
    else $error("tro_replay_buffer: marked entry %0d passed over by %0d offers", e, offers_passed);

    a_offer_wait :
    assert property (@(posedge clk) rst_n |-> offer_wait <= OfferWait)
    else $error("tro_replay_buffer: marked entry %0d waited %0d cycles for its offer", e,
                offer_wait);

    a_fair_potential :
    assert property (@(posedge clk) rst_n && waiting |-> fair_left <= ENTRIES)
    else $error("tro_replay_buffer: entry %0d has %0d offers passed at distance %0d", e,
                offers_passed, distance);

    a_wait_potential :
    assert property (@(posedge clk) rst_n && waiting |-> wait_left <= OfferWait)
    else $error("tro_replay_buffer: entry %0d has waited %0d cycles at distance %0d", e,
                offer_wait, distance);

    a_mark_lag :
    assert property (@(posedge clk) rst_n |-> mark_lag <= MarkLag)
    else $error("tro_replay_buffer: mark of entry %0d not in the data entry after %0d cycles", e,
                mark_lag);
  end

  // With no entry open, PSN_LOW is the PSN of the flit that link transmit
  // held two cycles before, also after a timeout has closed its entry
  a_psn_low_named :
  assert property (@(posedge clk) rst_n && !restart_recent && $past(
      rst_n && window_empty && !flush && !restart_recent
  ) && $past(
      rst_n && named_held, 2
  ) |-> psn_low == $past(
      flush_psn, 2
  ))
  else $error("tro_replay_buffer: PSN_LOW %0d with an empty window, link transmit holding PSN %0d",
              psn_low, $past(flush_psn, 2));

  // PSN_LOW never passes the PSN that link transmit names, so the partner's
  // base never passes a PSN that a control flit has shown
  a_psn_low_held :
  assert property (@(posedge clk) rst_n && $past(rst_n) && !restart_recent |->
      `TRO_PSN_W'(flush_psn - psn_low) <= in_flight)
  else $error("tro_replay_buffer: PSN_LOW %0d has passed PSN %0d of a flit link transmit holds",
              psn_low, flush_psn);

  // The path goes on from flush_psn after a flush and shows it as PSN_LOW
  // from the next cycle. flush_psn lies from PSN_LOW to the next PSN, and a
  // flit taken in the flush cycle drops nothing, so it comes with flush_psn
  // at the next PSN.
  a_flush_psn_range :
  assert property (@(posedge clk) rst_n && flush |->
      `TRO_PSN_W'(flush_psn - psn_low) <= in_flight && (!s_sent_valid || flush_psn == next_psn))
  else $error("tro_replay_buffer: flush at PSN %0d with PSN_LOW %0d and next PSN %0d", flush_psn,
              psn_low, next_psn);

  a_flush_resume :
  assert property (@(posedge clk) rst_n && flush && !restart_recent |=> !rst_n ||
      (psn_low == $past(flush_psn) && next_psn == $past(flush_psn) + $past(s_sent_valid)))
  else $error("tro_replay_buffer: PSN_LOW %0d and next PSN %0d after a flush to PSN %0d",
              $sampled(psn_low), $sampled(next_psn), $past(flush_psn));

  // PSN_LOW never moves back outside a restart, or the partner's base could
  // pass a PSN that is sent again
  a_psn_low_forward :
  assert property (@(posedge clk) rst_n && !restart_recent |=> !rst_n ||
      int'(`TRO_PSN_W'(psn_low - $past(psn_low))) <= Slots)
  else $error("tro_replay_buffer: PSN_LOW moved back from %0d to %0d", $past(psn_low),
              $sampled(psn_low));

  // A flit taken outside a restart gets the next PSN
  a_sent_recorded :
  assert property (@(posedge clk) rst_n && s_sent_valid |=> !rst_n || (next_psn == $past(
      next_psn
  ) + 1'b1))
  else $error("tro_replay_buffer: flit taken at PSN %0d not recorded", $past(next_psn));

  // No loss: an entry goes to a new flit, is reported free, or shows as free
  // only after an ACK of its flit or a flush
  a_reuse_acked :
  assert property (@(posedge clk) rst_n && s_sent_valid && s_sent_new |-> reuse_acked)
  else $error("tro_replay_buffer: entry %0d reused before an ACK of its flit", free_entry);

  a_report_acked :
  assert property (@(posedge clk) rst_n && m_free_valid |-> report_known)
  else $error("tro_replay_buffer: free report %h for no ACKed flit", m_free_desc);

  a_entries_free_acked :
  assert property (@(posedge clk) rst_n && entries_free |-> all_free_acked)
  else $error("tro_replay_buffer: entries_free with a flit still unACKed");

  // No duplication: a replay is requested only for a held flit after a mark,
  // with its generation and descriptor
  a_replay_marked :
  assert property (@(posedge clk) rst_n && m_replay_req |-> replay_marked)
  else $error("tro_replay_buffer: replay request %h for an entry not marked", m_replay_ref);

  // Bounded progress: a marked flit is requested, and a freed flit reported
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_port_progress
    a_replay_progress :
    assert property (@(posedge clk) rst_n |-> mark_wait[entry] < ReplayBound)
    else $error("tro_replay_buffer: marked entry %0d waited %0d cycles", entry, mark_wait[entry]);

    a_report_progress :
    assert property (@(posedge clk) rst_n |-> report_wait[entry] < ReportBound)
    else $error("tro_replay_buffer: free of entry %0d unreported for %0d cycles", entry,
                report_wait[entry]);

    a_report_idle :
    assert property (@(posedge clk) rst_n |-> report_idle[entry] < ReportIdle)
    else $error("tro_replay_buffer: free of entry %0d unreported with the report port idle", entry);
  end

endmodule

bind tro_replay_buffer tro_replay_buffer_chk #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W)
) u_tro_replay_buffer_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .restart           (restart),
    .path_id           (path_id),
    .path_down         (path_down),
    .flush             (flush),
    .tx_epoch          (tx_epoch),
    .cfg_timer_limit   (cfg_timer_limit),
    .s_ack_valid       (s_ack_valid),
    .s_ack_rec         (s_ack_rec),
    .s_sent_valid      (s_sent_valid),
    .s_sent_new        (s_sent_new),
    .s_sent_ref        (s_sent_ref),
    .s_sent_desc       (s_sent_desc),
    .next_psn          (next_psn),
    .psn_low           (psn_low),
    .flush_psn         (flush_psn),
    .free_entry        (free_entry),
    .s_copy_valid      (s_copy_valid),
    .s_copy_entry      (s_copy_entry),
    .s_copy_beat       (s_copy_beat),
    .s_rd_req          (s_rd_req),
    .s_rd_grant        (s_rd_grant),
    .s_rd_valid        (s_rd_valid),
    .m_entry_ack_valid (m_entry_ack_valid),
    .m_entry_ack_ref   (m_entry_ack_ref),
    .m_entry_mark_valid(m_entry_mark_valid),
    .m_entry_mark_ref  (m_entry_mark_ref),
    .s_entry_ack_valid (s_entry_ack_valid),
    .s_entry_ack_ref   (s_entry_ack_ref),
    .s_entry_mark_valid(s_entry_mark_valid),
    .s_entry_mark_ref  (s_entry_mark_ref),
    .m_replay_req      (m_replay_req),
    .m_replay_ref      (m_replay_ref),
    .m_replay_desc     (m_replay_desc),
    .m_replay_grant    (m_replay_grant),
    .m_free_valid      (m_free_valid),
    .m_free_desc       (m_free_desc),
    .stat_timeout      (stat_timeout),
    .room_new          (room_new),
    .room_replay       (room_replay),
    .window_empty      (window_empty),
    .entries_free      (entries_free),
    .used              (used_reg),
    .marked            (marked_reg),
    .gen               (gen_reg),
    .ack_hit           (ack_hit),
    .entry_free        (entry_free),
    .rd_active         (rd_active_reg),
    .rd_entry          (rd_entry_reg),
    .reading           (reading_reg),
    .open              (u_window.open_reg),
    .lap               (u_window.lap_reg),
    .owe_ack           (u_window.owe_ack_reg),
    .owe_mark          (u_window.owe_mark_reg),
    .slot_ref          (u_window.slot_ref_reg),
    .timer             (u_window.timer_reg),
    .timer_due         (u_window.timer_due_reg)
);

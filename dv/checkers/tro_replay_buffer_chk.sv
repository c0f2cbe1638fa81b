// Checker for tro_replay_buffer: data entry freeing, PSN window and data
// entry invariants, and the handshakes of its ports.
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
    input logic                                     s_sent_valid,
    input logic                                     s_sent_new,
    input logic [                   `TRO_REF_W-1:0] s_sent_ref,
    input logic [                   `TRO_PSN_W-1:0] next_psn,
    input logic [                   `TRO_PSN_W-1:0] psn_low,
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
    input logic                                     m_replay_req,
    input logic [                   `TRO_REF_W-1:0] m_replay_ref,
    input logic [                  `TRO_DESC_W-1:0] m_replay_desc,
    input logic                                     m_replay_grant,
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

    // PSN window
    input logic [              `TRO_PSN_WINDOW-1:0] open,
    input logic [              `TRO_PSN_WINDOW-1:0] lap,
    input logic [              `TRO_PSN_WINDOW-1:0] owe_ack,
    input logic [              `TRO_PSN_WINDOW-1:0] owe_mark,
    input logic [                   `TRO_REF_W-1:0] slot_ref  [`TRO_PSN_WINDOW]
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

  a_psn_low_oldest :
  assert property (@(posedge clk) rst_n && window_empty && $past(
      rst_n && window_empty
  ) && !$past(
      s_sent_valid
  ) && !$past(
      restart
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
    .s_sent_valid      (s_sent_valid),
    .s_sent_new        (s_sent_new),
    .s_sent_ref        (s_sent_ref),
    .next_psn          (next_psn),
    .psn_low           (psn_low),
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
    .m_replay_req      (m_replay_req),
    .m_replay_ref      (m_replay_ref),
    .m_replay_desc     (m_replay_desc),
    .m_replay_grant    (m_replay_grant),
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
    .open              (u_window.open_reg),
    .lap               (u_window.lap_reg),
    .owe_ack           (u_window.owe_ack_reg),
    .owe_mark          (u_window.owe_mark_reg),
    .slot_ref          (u_window.slot_ref_reg)
);

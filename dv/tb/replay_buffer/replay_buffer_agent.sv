// One replay buffer with its own reset, stimulus and reference model.
// The agent plays link transmit, the bundle's link receives, the other paths'
// replay buffers and readers, the multipath scheduler and the path manager.
// Each step drives one cycle of events, lets the unit settle and compares
// everything it showed against the model of the replay buffer rules.
`include "tro_defs.vh"
`include "tro_bench.svh"

module replay_buffer_agent #(
    parameter int ENTRIES = 32,
    parameter int ENTRY_W = 5,
    parameter logic [`TRO_PATH_ID_W-1:0] PATH_ID = 3'd2,
    parameter int STEPS = 600,
    parameter string NAME = "replay_buffer"
) (
    input logic clk
);

  localparam int Paths = `TRO_PATHS;
  localparam int RecW = `TRO_REC_W;
  localparam int RefW = `TRO_REF_W;
  localparam int DescW = `TRO_DESC_W;
  localparam int BeatW = `TRO_BEAT_W;
  localparam int Beats = `TRO_STORE_BEATS;
  localparam int Window = `TRO_PSN_WINDOW;
  localparam int PsnSpace = 1 << `TRO_PSN_W;
  localparam int GenSpace = 1 << `TRO_GEN_W;
  localparam logic [15:0] TimerOff = 16'hffff;
  localparam int SettleMin = 8;
  localparam int SettleQuiet = 6;
  localparam int SettleMax = 300;
  localparam int AgeLimit = 50000;
  localparam int FirstDirectedSeed = 4;

  int passed = 0;
  int failed = 0;
  bit done = 1'b0;

  // Unit ports
  logic                        rst_n = 1'b0;
  logic                        restart = 1'b0;
  logic                        path_down = 1'b0;
  logic                        flush = 1'b0;
  wire  [      `TRO_PSN_W-1:0] flush_psn;
  logic                        tx_epoch = 1'b1;
  logic [                15:0] timer_limit = TimerOff;
  logic [           Paths-1:0] ack_valid = '0;
  logic [      Paths*RecW-1:0] ack_rec = '0;
  logic                        sent_valid = 1'b0;
  logic                        sent_new = 1'b0;
  logic [            RefW-1:0] sent_ref = '0;
  logic [           DescW-1:0] sent_desc = '0;
  wire  [      `TRO_PSN_W-1:0] next_psn;
  wire  [      `TRO_PSN_W-1:0] psn_low;
  wire  [         ENTRY_W-1:0] free_entry;
  logic                        copy_valid = 1'b0;
  logic [         ENTRY_W-1:0] copy_entry = '0;
  logic [ `TRO_BEAT_IDX_W-1:0] copy_beat = '0;
  logic [           BeatW-1:0] copy_data = '0;
  logic                        rd_req = 1'b0;
  logic [         ENTRY_W-1:0] rd_entry = '0;
  wire                         rd_grant;
  wire                         rd_valid;
  wire  [           BeatW-1:0] rd_data;
  wire                         entry_ack_valid;
  wire  [            RefW-1:0] entry_ack_ref;
  logic [           Paths-1:0] event_ack_valid = '0;
  logic [      Paths*RefW-1:0] event_ack_ref = '0;
  wire                         entry_mark_valid;
  wire  [            RefW-1:0] entry_mark_ref;
  logic [           Paths-1:0] event_mark_valid = '0;
  logic [      Paths*RefW-1:0] event_mark_ref = '0;
  wire                         replay_req;
  wire  [            RefW-1:0] replay_ref;
  wire  [           DescW-1:0] replay_desc;
  logic                        replay_grant = 1'b0;
  wire                         free_valid;
  wire  [           DescW-1:0] free_desc;
  wire                         room_new;
  wire                         room_replay;
  wire                         window_empty;
  wire                         entries_free;
  wire                         stat_nak_received;
  wire                         stat_timeout;
  wire                         stat_replay;
  wire [         ENTRY_W:0]    stat_flush_freed;
  wire [         ENTRY_W:0]    stat_data_used;
  wire [      `TRO_PSN_W-1:0] stat_psn_open;

  tro_replay_buffer #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart           (restart),
      .path_id           (PATH_ID),
      .path_down         (path_down),
      .flush             (flush),
      .tx_epoch          (tx_epoch),
      .cfg_timer_limit   (timer_limit),
      .s_ack_valid       (ack_valid),
      .s_ack_rec         (ack_rec),
      .s_sent_valid      (sent_valid),
      .s_sent_new        (sent_new),
      .s_sent_ref        (sent_ref),
      .s_sent_desc       (sent_desc),
      .next_psn          (next_psn),
      .psn_low           (psn_low),
      .flush_psn         (flush_psn),
      .free_entry        (free_entry),
      .s_copy_valid      (copy_valid),
      .s_copy_entry      (copy_entry),
      .s_copy_beat       (copy_beat),
      .s_copy_data       (copy_data),
      .s_rd_req          (rd_req),
      .s_rd_entry        (rd_entry),
      .s_rd_grant        (rd_grant),
      .s_rd_valid        (rd_valid),
      .s_rd_data         (rd_data),
      .m_entry_ack_valid (entry_ack_valid),
      .m_entry_ack_ref   (entry_ack_ref),
      .s_entry_ack_valid (event_ack_valid),
      .s_entry_ack_ref   (event_ack_ref),
      .m_entry_mark_valid(entry_mark_valid),
      .m_entry_mark_ref  (entry_mark_ref),
      .s_entry_mark_valid(event_mark_valid),
      .s_entry_mark_ref  (event_mark_ref),
      .m_replay_req      (replay_req),
      .m_replay_ref      (replay_ref),
      .m_replay_desc     (replay_desc),
      .m_replay_grant    (replay_grant),
      .m_free_valid      (free_valid),
      .m_free_desc       (free_desc),
      .room_new          (room_new),
      .room_replay       (room_replay),
      .window_empty      (window_empty),
      .entries_free      (entries_free),
      .stat_nak_received (stat_nak_received),
      .stat_timeout      (stat_timeout),
      .stat_replay       (stat_replay),
      .stat_flush_freed  (stat_flush_freed),
      .stat_data_used    (stat_data_used),
      .stat_psn_open     (stat_psn_open)
  );

  // Reference model of the replay buffer rules
  int                   model_next;
  int                   model_low;
  bit                   psn_open         [PsnSpace];
  logic [     RefW-1:0] psn_ref          [PsnSpace];
  bit                   entry_used       [ ENTRIES];
  int                   entry_gen        [ ENTRIES];
  bit                   entry_marked     [ ENTRIES];
  bit                   entry_copied     [ ENTRIES];
  bit                   entry_away       [ ENTRIES];
  logic [    DescW-1:0] entry_desc       [ ENTRIES];
  logic [    BeatW-1:0] entry_data       [ ENTRIES] [Beats];
  int                   cycle_count;
  int                   low_changed_at;
  int                   psn_taken_at     [PsnSpace];

  // Link transmit holds the newest flits taken (held of them, the oldest at
  // held_head), which are not yet on the line, and names the oldest, or the
  // next PSN when it holds none. A flit starts in the cycle after its take
  // unless keep_held is set.
  int                   held = 0;
  int                   held_head = 0;
  bit                   keep_held = 1'b0;

  assign flush_psn = (held > 0) ? `TRO_PSN_W'(held_head) : next_psn;

  function automatic int named_psn();
    return (held > 0) ? held_head : model_next;
  endfunction

  // Expected and seen outputs of the step
  logic [     RefW-1:0] expect_ack       [$];
  logic [     RefW-1:0] expect_mark      [$];
  logic [    DescW-1:0] expect_free      [$];
  logic [     RefW-1:0] seen_ack         [$];
  logic [     RefW-1:0] seen_mark        [$];
  logic [    DescW-1:0] seen_free        [$];
  int                   seen_naks;
  int                   seen_timeouts;
  int                   seen_replays;
  int                   timeout_cycle;
  int                   quiet_cycles;
  int                   reading_entry = -1;
  int                   last_offered;

  // Coverage of the scenarios the bench is meant to reach
  int                   count_psn_wraps;
  int                   count_gen_wraps;
  int                   count_dup_naks;
  int                   count_remote_naks;
  int                   count_away_marks;
  int                   count_read_copy_meets;
  int                   count_down_merges;
  int                   count_flushes;
  int                   count_timeouts;
  int                   count_races;
  int                   count_held_timeouts;

  // The counts above go to the coverage data as well. The covergroup takes a
  // sample in the cycle a count rises, read at the falling edge.
  typedef enum int {
    CoverPsnWraps,
    CoverGenWraps,
    CoverDupNaks,
    CoverRemoteNaks,
    CoverAwayMarks,
    CoverReadCopyMeets,
    CoverDownMerges,
    CoverFlushes,
    CoverTimeouts,
    CoverRaces,
    CoverHeldTimeouts,
    CoverCount
  } cover_e;

  covergroup replay_buffer_cg with function sample (cover_e point);
    scenario_cp: coverpoint point {
      bins psn_wraps = {CoverPsnWraps};
      bins gen_wraps = {CoverGenWraps};
      bins dup_naks = {CoverDupNaks};
      bins remote_naks = {CoverRemoteNaks};
      bins away_marks = {CoverAwayMarks};
      bins read_copy_meets = {CoverReadCopyMeets};
      bins down_merges = {CoverDownMerges};
      bins flushes = {CoverFlushes};
      bins timeouts = {CoverTimeouts};
      bins races = {CoverRaces};
      bins held_timeouts = {CoverHeldTimeouts};
    }
  endgroup

  replay_buffer_cg replay_buffer_coverage = new();

  function automatic int cover_count(input cover_e point);
    case (point)
      CoverPsnWraps: return count_psn_wraps;
      CoverGenWraps: return count_gen_wraps;
      CoverDupNaks: return count_dup_naks;
      CoverRemoteNaks: return count_remote_naks;
      CoverAwayMarks: return count_away_marks;
      CoverReadCopyMeets: return count_read_copy_meets;
      CoverDownMerges: return count_down_merges;
      CoverFlushes: return count_flushes;
      CoverTimeouts: return count_timeouts;
      CoverRaces: return count_races;
      CoverHeldTimeouts: return count_held_timeouts;
      default: return 0;
    endcase
  endfunction

  `TRO_COVER_SAMPLE(replay_buffer_coverage)

  function automatic bit coin();
    return $urandom_range(0, 1) == 1;
  endfunction

  function automatic int psn_offset(int a, int b);
    return (a - b) & (PsnSpace - 1);
  endfunction

  function automatic logic [RefW-1:0] make_ref(int path, int entry, int gen);
    logic [RefW-1:0] reference;
    reference = '0;
    reference[`TRO_REF_PATH] = path[`TRO_PATH_ID_W-1:0];
    reference[`TRO_REF_ENTRY] = entry[`TRO_REPLAY_ID_W-1:0];
    reference[`TRO_REF_GEN] = gen[`TRO_GEN_W-1:0];
    return reference;
  endfunction

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s at %0t", NAME, what, $time);
    end
  endtask

  // Monitors, sampled on the rising edge. Entry 0 counts as the last one
  // offered after a reset.
  always @(posedge clk) begin
    if (!rst_n) last_offered <= 0;
    else if (replay_req) last_offered <= int'(replay_ref[`TRO_REF_ENTRY]);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (entry_ack_valid) seen_ack.push_back(entry_ack_ref);
      if (entry_mark_valid) seen_mark.push_back(entry_mark_ref);
      if (free_valid) seen_free.push_back(free_desc);
      if (stat_nak_received) seen_naks++;
      if (stat_timeout) begin
        seen_timeouts++;
        timeout_cycle <= cycle_count;
      end
      if (stat_replay) seen_replays++;
      quiet_cycles <= (entry_ack_valid || entry_mark_valid || free_valid) ? 0 : quiet_cycles + 1;
      cycle_count <= cycle_count + 1;
    end
  end

  // Status counts agree with the empty flags, which they trail by a cycle
  always @(negedge clk) begin
    if (rst_n && $past(rst_n) && $past(entries_free) && entries_free && stat_data_used != 0)
      check(1'b0, $sformatf("%0d data entries shown in use with every entry free", stat_data_used));
    if (rst_n && $past(rst_n) && $past(window_empty) && window_empty && stat_psn_open != 0)
      check(1'b0, $sformatf("%0d PSN entries shown open with the window empty", stat_psn_open));
  end

  // A new flit never gets an entry in use or being read
  always @(negedge clk) begin
    // The entry taken by a flit driven at this edge is already in use in the model
    if (rst_n && room_new && !(sent_valid && sent_new)) begin
      if (entry_used[free_entry] || (reading_entry == int'(free_entry))) begin
        check(1'b0, $sformatf("free_entry %0d is in use or being read", free_entry));
      end
    end
  end

  // PSN_LOW: the oldest open entry or held flit, else the next PSN. A held
  // flit keeps PSN_LOW when a timeout has closed its entry.
  function automatic void recompute_low();
    int old_low;
    int named;
    old_low = model_low;
    named = named_psn();
    model_low = model_next;
    for (int i = psn_offset(model_next, old_low) - 1; i >= 0; i--) begin
      int psn;
      psn = (old_low + i) & (PsnSpace - 1);
      if (psn_open[psn] || (held > 0 && psn == named)) model_low = psn;
    end
    if (model_low != old_low) low_changed_at = cycle_count;
  endfunction

  function automatic void free_entry_model(int entry);
    entry_used[entry] = 1'b0;
    entry_marked[entry] = 1'b0;
    entry_gen[entry] = (entry_gen[entry] + 1) % GenSpace;
    if (entry_gen[entry] == 0) count_gen_wraps++;
    expect_free.push_back(entry_desc[entry]);
  endfunction

  // ACK of one transmission
  function automatic void ack_model(logic [RefW-1:0] reference);
    int entry;
    entry = int'(reference[`TRO_REF_ENTRY]);
    if (reference[`TRO_REF_PATH] != PATH_ID) begin
      expect_ack.push_back(reference);
    end else if (entry_used[entry] && entry_gen[entry] == int'(reference[`TRO_REF_GEN])) begin
      free_entry_model(entry);
    end
  endfunction

  // NAK or timeout of one transmission
  function automatic void mark_model(logic [RefW-1:0] reference);
    int entry;
    entry = int'(reference[`TRO_REF_ENTRY]);
    if (reference[`TRO_REF_PATH] != PATH_ID) begin
      expect_mark.push_back(reference);
    end else if (entry_used[entry] && entry_gen[entry] == int'(reference[`TRO_REF_GEN]) &&
                 !entry_marked[entry]) begin
      entry_marked[entry] = 1'b1;
    end
  endfunction

  // One merged update: records of one cycle, then NAK, timeout or path down
  function automatic int update_model(logic [Paths-1:0] valid, logic [Paths*RecW-1:0] records,
                                      bit close_all);
    bit acked[PsnSpace];
    bit naked[PsnSpace];
    int in_flight;
    int nak_closed;
    in_flight = psn_offset(model_next, model_low);
    nak_closed = 0;
    for (int k = 0; k < Paths; k++) begin
      logic [RecW-1:0] record;
      logic [Window-1:0] map;
      logic [Window-1:0] mask;
      int base_off;
      record = records[k*RecW+:RecW];
      base_off = psn_offset(int'(record[`TRO_REC_BASE]), model_low);
      if (valid[k] && record[`TRO_REC_EPOCH] == tx_epoch && base_off <= in_flight) begin
        map = record[`TRO_REC_MAP];
        mask = record[`TRO_REC_MASK];
        for (int i = 0; i < in_flight; i++) begin
          int map_bit;
          map_bit = i - base_off;
          if (i < base_off) acked[(model_low+i)&(PsnSpace-1)] = 1'b1;
          else if (map_bit < Window && map[map_bit] && mask[map_bit])
            acked[(model_low+i)&(PsnSpace-1)] = 1'b1;
        end
        if (record[`TRO_REC_NAK] && base_off < in_flight) naked[record[`TRO_REC_BASE]] = 1'b1;
      end
    end
    for (int i = 0; i < in_flight; i++) begin
      int psn;
      psn = (model_low + i) & (PsnSpace - 1);
      if (psn_open[psn] && acked[psn]) begin
        psn_open[psn] = 1'b0;
        ack_model(psn_ref[psn]);
      end
    end
    for (int i = 0; i < in_flight; i++) begin
      int psn;
      psn = (model_low + i) & (PsnSpace - 1);
      if (psn_open[psn] && (naked[psn] || close_all)) begin
        psn_open[psn] = 1'b0;
        if (naked[psn]) nak_closed = 1;
        mark_model(psn_ref[psn]);
      end
    end
    recompute_low();
    return nak_closed;
  endfunction

  // Timer expiry in cycle expiry: every entry open in that cycle, so taken
  // in an earlier one, closes as a NAK would close it. Returns whether the
  // entry of a held flit closed.
  function automatic bit expire_model(input int expiry);
    bit held_closed;
    held_closed = 1'b0;
    for (int i = 0; i < psn_offset(model_next, model_low); i++) begin
      int psn;
      psn = (model_low + i) & (PsnSpace - 1);
      if (psn_open[psn] && psn_taken_at[psn] < expiry) begin
        psn_open[psn] = 1'b0;
        mark_model(psn_ref[psn]);
        if (psn_offset(psn, held_head) < held) held_closed = 1'b1;
      end
    end
    recompute_low();
    return held_closed;
  endfunction

  function automatic bit model_room_new();
    bit entry_free_found;
    entry_free_found = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (!entry_used[e] && e != reading_entry) entry_free_found = 1'b1;
    end
    return entry_free_found && psn_offset(model_next, model_low) <= Window - 2 && !restart &&
        !path_down;
  endfunction

  function automatic bit model_room_replay();
    return psn_offset(model_next, model_low) <= Window - 1 && !restart && !path_down;
  endfunction

  function automatic bit any_marked();
    for (int e = 0; e < ENTRIES; e++) if (entry_marked[e]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_open();
    for (int p = 0; p < PsnSpace; p++) if (psn_open[p]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void reset_model();
    model_next = 0;
    model_low = 0;
    held = 0;
    held_head = 0;
    keep_held = 1'b0;
    for (int p = 0; p < PsnSpace; p++) psn_open[p] = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      entry_used[e] = 1'b0;
      entry_gen[e] = 0;
      entry_marked[e] = 1'b0;
      entry_copied[e] = 1'b0;
      entry_away[e] = 1'b0;
    end
    low_changed_at = cycle_count;
  endfunction

  // Cycle helpers: inputs change and outputs are sampled at the falling edge
  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic clear_inputs();
    ack_valid = '0;
    sent_valid = 1'b0;
    sent_new = 1'b0;
    replay_grant = 1'b0;
    event_ack_valid = '0;
    event_mark_valid = '0;
    flush = 1'b0;
    if (!keep_held) start_held();
  endtask

  // Held flits go on the line, all of them or the oldest
  function automatic void start_held();
    if (held > 0) begin
      held = 0;
      recompute_low();
    end
  endfunction

  function automatic void start_oldest();
    held--;
    held_head = (held_head + 1) & (PsnSpace - 1);
    recompute_low();
  endfunction

  // Multiset comparison of what the unit sent against the model
  task automatic compare_refs(string what, ref logic [RefW-1:0] expected[$],
                              ref logic [RefW-1:0] seen[$]);
    int leftover;
    leftover = 0;
    foreach (seen[i]) begin
      int found[$];
      found = expected.find_first_index(x) with (x == seen[i]);
      if (found.size() == 0) leftover++;
      else expected.delete(found[0]);
    end
    check(leftover == 0 && expected.size() == 0,
          $sformatf("%s: %0d unexpected, %0d missing", what, leftover, expected.size()));
    expected.delete();
    seen.delete();
  endtask

  task automatic compare_descs(ref logic [DescW-1:0] expected[$], ref logic [DescW-1:0] seen[$]);
    int leftover;
    leftover = 0;
    foreach (seen[i]) begin
      int found[$];
      found = expected.find_first_index(x) with (x == seen[i]);
      if (found.size() == 0) leftover++;
      else expected.delete(found[0]);
    end
    check(leftover == 0 && expected.size() == 0,
          $sformatf("freed entries: %0d unexpected, %0d missing", leftover, expected.size()));
    expected.delete();
    seen.delete();
  endtask

  // Wait until the unit has sent every event, then compare its state
  task automatic settle_and_compare(input int naks_min, input int naks_max,
                                    input int timeouts_min, input int timeouts_max,
                                    input int replays);
    int cycles;
    cycles = 0;
    while (cycles < SettleMin || quiet_cycles < SettleQuiet) begin
      next_cycle();
      clear_inputs();
      cycles++;
      if (cycles > SettleMax) begin
        check(1'b0, "events did not settle");
        break;
      end
    end
    compare_refs("ACK events", expect_ack, seen_ack);
    compare_refs("mark events", expect_mark, seen_mark);
    compare_descs(expect_free, seen_free);
    check(next_psn == model_next[`TRO_PSN_W-1:0], $sformatf(
          "next PSN %0d, expected %0d", next_psn, model_next));
    check(psn_low == model_low[`TRO_PSN_W-1:0], $sformatf(
          "PSN_LOW %0d, expected %0d", psn_low, model_low));
    check(window_empty == !any_open(), "window_empty");
    begin
      bit none_used;
      none_used = 1'b1;
      for (int e = 0; e < ENTRIES; e++) if (entry_used[e]) none_used = 1'b0;
      check(entries_free == none_used, "entries_free");
    end
    check(room_new == model_room_new(), $sformatf("room_new %0d", room_new));
    check(room_replay == model_room_replay(), $sformatf("room_replay %0d", room_replay));
    if (any_marked()) begin
      int entry;
      entry = int'(replay_ref[`TRO_REF_ENTRY]);
      check(replay_req && replay_ref[`TRO_REF_PATH] == PATH_ID && entry < ENTRIES &&
                entry_marked[entry] && int'(replay_ref[`TRO_REF_GEN]) == entry_gen[entry] &&
                replay_desc == entry_desc[entry], "replay request for a marked entry");
    end else begin
      check(!replay_req, "replay request with no entry marked");
    end
    check(seen_naks >= naks_min && seen_naks <= naks_max, $sformatf(
          "%0d NAK counts, expected %0d to %0d", seen_naks, naks_min, naks_max));
    check(seen_timeouts >= timeouts_min && seen_timeouts <= timeouts_max, $sformatf(
          "%0d timeout counts, expected %0d to %0d", seen_timeouts, timeouts_min, timeouts_max));
    check(seen_replays == replays, $sformatf(
          "%0d replay counts, expected %0d", seen_replays, replays));
    seen_naks = 0;
    seen_timeouts = 0;
    seen_replays = 0;
  endtask

  // Payload copy of a new flit, beats in order with gaps
  task automatic copy_payload(input int entry, input int max_gap);
    for (int b = 0; b < Beats; b++) begin
      repeat ($urandom_range(0, max_gap)) begin
        next_cycle();
        clear_inputs();
        copy_valid = 1'b0;
      end
      entry_data[entry][b] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                              $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                              $urandom, $urandom, $urandom, $urandom};
      copy_valid = 1'b1;
      copy_entry = entry[ENTRY_W-1:0];
      copy_beat = b[`TRO_BEAT_IDX_W-1:0];
      copy_data = entry_data[entry][b];
      next_cycle();
      clear_inputs();
      copy_valid = 1'b0;
    end
    entry_copied[entry] = 1'b1;
  endtask

  // New flit from link transmit, in the current cycle
  task automatic drive_new_flit(output int entry);
    logic [DescW-1:0] desc;
    entry = int'(free_entry);
    desc = DescW'({$urandom, $urandom});
    check(room_new == model_room_new(), "room_new before a new flit");
    sent_valid = 1'b1;
    sent_new = 1'b1;
    sent_ref = make_ref(int'(PATH_ID), entry, 0);
    sent_desc = desc;
    entry_used[entry] = 1'b1;
    entry_marked[entry] = 1'b0;
    entry_copied[entry] = 1'b0;
    entry_away[entry] = 1'b0;
    entry_desc[entry] = desc;
    psn_open[model_next] = 1'b1;
    psn_ref[model_next] = make_ref(int'(PATH_ID), entry, entry_gen[entry]);
    psn_taken_at[model_next] = cycle_count;
    if (!any_open_before(model_next) && held == 0) model_low = model_next;
    if (held == 0) held_head = model_next;
    model_next = (model_next + 1) & (PsnSpace - 1);
    held++;
    if (model_next == 0) count_psn_wraps++;
  endtask

  function automatic bit any_open_before(int psn);
    for (int p = 0; p < PsnSpace; p++) if (psn_open[p] && p != psn) return 1'b1;
    return 1'b0;
  endfunction

  // Replay transmission on this path, in the current cycle
  task automatic drive_replay(input logic [RefW-1:0] reference);
    sent_valid = 1'b1;
    sent_new = 1'b0;
    sent_ref = reference;
    sent_desc = DescW'($urandom);
    psn_open[model_next] = 1'b1;
    psn_ref[model_next] = reference;
    psn_taken_at[model_next] = cycle_count;
    if (!any_open_before(model_next) && held == 0) model_low = model_next;
    if (held == 0) held_head = model_next;
    model_next = (model_next + 1) & (PsnSpace - 1);
    held++;
    if (model_next == 0) count_psn_wraps++;
  endtask

  // A record as link receive passes it on: base inside or outside the range
  function automatic logic [RecW-1:0] make_record(input int nak_percent);
    logic [RecW-1:0] record;
    logic [Window-1:0] map;
    logic [Window-1:0] mask;
    int in_flight;
    int base_off;
    int chunk;
    bit control;
    in_flight = psn_offset(model_next, model_low);
    record = '0;
    record[`TRO_REC_EPOCH] = ($urandom_range(0, 19) == 0) ? !tx_epoch : tx_epoch;
    if ($urandom_range(0, 9) == 0) begin
      base_off = -$urandom_range(1, 40);
    end else begin
      base_off = $urandom_range(0, in_flight);
    end
    record[`TRO_REC_BASE] = `TRO_PSN_W'((model_low + base_off) & (PsnSpace - 1));
    control = coin();
    chunk = $urandom_range(0, 7);
    map = '0;
    mask = '0;
    for (int i = 1; i < Window; i++) begin
      if ((control || i / 8 == chunk) && coin()) map[i] = 1'b1;
      if (control || i / 8 == chunk) mask[i] = 1'b1;
    end
    if (control || chunk == 0) mask[0] = 1'b1;
    record[`TRO_REC_MAP] = map;
    record[`TRO_REC_MASK] = mask;
    record[`TRO_REC_NAK] = ($urandom_range(0, 99) < nak_percent);
    return record;
  endfunction

  function automatic logic [RecW-1:0] nak_record(input int psn);
    logic [RecW-1:0] record;
    record = '0;
    record[`TRO_REC_EPOCH] = tx_epoch;
    record[`TRO_REC_BASE] = psn[`TRO_PSN_W-1:0];
    record[`TRO_REC_NAK] = 1'b1;
    record[`TRO_REC_MASK] = '1;
    return record;
  endfunction

  // Steps
  task automatic step_new_flit();
    int entry;
    if (!model_room_new()) return;
    drive_new_flit(entry);
    next_cycle();
    clear_inputs();
    copy_payload(entry, 2);
    settle_and_compare(0, 0, 0, 0, 0);
  endtask

  task automatic step_remote_replay();
    int path;
    if (!model_room_replay()) return;
    do path = $urandom_range(0, Paths - 1); while (path == int'(PATH_ID));
    drive_replay(make_ref(path, $urandom_range(0, 31), $urandom_range(0, GenSpace - 1)));
    next_cycle();
    clear_inputs();
    settle_and_compare(0, 0, 0, 0, 1);
  endtask

  task automatic step_grant(input bit force_away = 1'b0);
    int entry;
    bit here;
    if (!any_marked()) return;
    entry = int'(replay_ref[`TRO_REF_ENTRY]);
    if (!replay_req || entry >= ENTRIES || !entry_marked[entry]) begin
      check(1'b0, "replay request missing or for an entry that is not marked");
      return;
    end
    here = coin() && model_room_replay() && !force_away;
    replay_grant = 1'b1;
    entry_marked[entry] = 1'b0;
    if (here) begin
      drive_replay(replay_ref);
    end else begin
      entry_away[entry] = 1'b1;
    end
    next_cycle();
    clear_inputs();
    settle_and_compare(0, 0, 0, 0, here ? 1 : 0);
  endtask

  task automatic step_records();
    logic [Paths-1:0] valid;
    logic [Paths*RecW-1:0] records;
    int naks;
    int count;
    valid = '0;
    records = '0;
    count = $urandom_range(1, Paths);
    for (int k = 0; k < count; k++) begin
      int path;
      path = $urandom_range(0, Paths - 1);
      valid[path] = 1'b1;
      records[path*RecW+:RecW] = make_record(30);
    end
    // Duplicate NAK records of one PSN in one cycle
    if ($urandom_range(0, 3) == 0 && model_low != model_next) begin
      int psn;
      psn = (model_low + $urandom_range(0, psn_offset(model_next, model_low) - 1)) &
          (PsnSpace - 1);
      for (int k = 0; k < 2; k++) begin
        int path;
        path = $urandom_range(0, Paths - 1);
        valid[path] = 1'b1;
        records[path*RecW+:RecW] = nak_record(psn);
      end
      if (psn_open[psn]) count_dup_naks++;
    end
    for (int k = 0; k < Paths; k++) begin
      logic [RecW-1:0] record;
      record = records[k*RecW+:RecW];
      if (valid[k] && record[`TRO_REC_NAK] && psn_open[record[`TRO_REC_BASE]] &&
          psn_ref[record[`TRO_REC_BASE]][`TRO_REF_PATH] != PATH_ID)
        count_remote_naks++;
    end
    ack_valid = valid;
    ack_rec = records;
    naks = update_model(valid, records, 1'b0);
    next_cycle();
    clear_inputs();
    settle_and_compare(naks, naks, 0, 0, 0);
  endtask

  // Events from the path where this path's entries were replayed
  task automatic step_remote_events(input int force_kind = 0);
    bit freed[ENTRIES];
    int picked;
    picked = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      int path;
      if (!entry_away[e] || (force_kind == 0 && !coin()) || picked == Paths) continue;
      path = picked;
      picked++;
      if (force_kind == 1 || (force_kind == 0 && coin())) begin
        event_mark_valid[path] = 1'b1;
        event_mark_ref[path*RefW+:RefW] = make_ref(int'(PATH_ID), e, entry_gen[e]);
        count_away_marks++;
      end else begin
        event_ack_valid[path] = 1'b1;
        event_ack_ref[path*RefW+:RefW] = make_ref(int'(PATH_ID), e, entry_gen[e]);
        freed[e] = 1'b1;
      end
      entry_away[e] = 1'b0;
    end
    // Stale generation, which the owner must ignore
    if (picked < Paths) begin
      int e;
      e = $urandom_range(0, ENTRIES - 1);
      event_ack_valid[picked] = 1'b1;
      event_ack_ref[picked*RefW+:RefW] = make_ref(int'(PATH_ID), e, (entry_gen[e] + 1) % GenSpace);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (freed[e]) free_entry_model(e);
    end
    for (int k = 0; k < Paths; k++) begin
      if (event_mark_valid[k]) mark_model(event_mark_ref[k*RefW+:RefW]);
    end
    next_cycle();
    clear_inputs();
    settle_and_compare(0, 0, 0, 0, 0);
  endtask

  // Read of a copied entry for another path's replay, meeting the copy of a
  // new flit when there is room for one
  task automatic step_read();
    int entry;
    int beats;
    int waited;
    int new_entry;
    bit with_copy;
    entry = $urandom_range(0, ENTRIES - 1);
    if (!entry_copied[entry]) return;
    with_copy = model_room_new() && coin();
    rd_req = 1'b1;
    rd_entry = entry[ENTRY_W-1:0];
    waited = 0;
    while (!rd_grant) begin
      next_cycle();
      clear_inputs();
      waited++;
      if (waited > 20) begin
        check(1'b0, "read not granted");
        rd_req = 1'b0;
        return;
      end
    end
    rd_req = 1'b0;
    reading_entry = entry;
    beats = 0;
    with_copy = with_copy && model_room_new();
    if (with_copy) begin
      drive_new_flit(new_entry);
      count_read_copy_meets++;
    end
    fork
      begin
        waited = 0;
        while (beats < Beats && waited < 60) begin
          next_cycle();
          if (rd_valid) begin
            check(rd_data == entry_data[entry][beats], $sformatf(
                  "read beat %0d of entry %0d", beats, entry));
            beats++;
          end
          waited++;
          if (beats == Beats - 1) reading_entry = -1;
        end
      end
      begin
        if (with_copy) begin
          next_cycle();
          clear_inputs();
          copy_payload(new_entry, 0);
        end
      end
    join
    reading_entry = -1;
    check(beats == Beats, "read returned six beats");
    settle_and_compare(0, 0, 0, 0, 0);
  endtask

  // Link transmit can hold new flits taken just before the timeout, one to
  // three of them in half the random timeouts (hold, or a random count when
  // negative). The timeout closes and marks their entries too, PSN_LOW stays
  // at the oldest of them, and they then go on the line or a flush drops
  // them.
  task automatic step_timeout(input int hold = -1);
    bit had_open;
    int limit;
    int entry;
    if (hold < 0) hold = coin() ? $urandom_range(1, 3) : 0;
    keep_held = 1'b1;
    for (int f = 0; f < hold && model_room_new(); f++) begin
      drive_new_flit(entry);
      next_cycle();
      clear_inputs();
    end
    had_open = any_open();
    limit = $urandom_range(20, 60);
    timer_limit = limit[15:0];
    void'(update_model('0, '0, 1'b1));
    repeat (limit + 10) begin
      next_cycle();
      clear_inputs();
    end
    timer_limit = TimerOff;
    if (had_open) count_timeouts++;
    if (had_open && held > 0) count_held_timeouts++;
    settle_and_compare(0, 0, had_open ? 1 : 0, had_open ? 1 : 0, 0);
    if (held > 0 && coin()) begin
      step_flush(0);
    end else begin
      keep_held = 1'b0;
      start_held();
      settle_and_compare(0, 0, 0, 0, 0);
    end
  endtask

  // A NAK for the only open entry near the cycle its timer expires
  task automatic step_race();
    int entry;
    int psn;
    int limit;
    if (any_open()) step_timeout();
    if (!model_room_new()) return;
    limit = 24;
    timer_limit = limit[15:0];
    psn = model_next;
    drive_new_flit(entry);
    next_cycle();
    clear_inputs();
    repeat (limit + $urandom_range(0, 8) - 4) begin
      next_cycle();
      clear_inputs();
    end
    ack_valid[0] = 1'b1;
    ack_rec[0+:RecW] = nak_record(psn);
    ack_valid[Paths-1] = 1'b1;
    ack_rec[(Paths-1)*RecW+:RecW] = nak_record(psn);
    void'(update_model(ack_valid, ack_rec, 1'b1));
    next_cycle();
    clear_inputs();
    repeat (limit) next_cycle();
    timer_limit = TimerOff;
    count_races++;
    settle_and_compare(0, 1, 0, 1, 0);
    check(entry_marked[entry], "NAK meeting the timer marks the entry");
    if (!entry_copied[entry]) copy_payload(entry, 0);
  endtask

  // Path down with records in the same cycle, then the restart
  task automatic step_down(input bit with_records = 1'b0);
    logic [Paths-1:0] valid;
    logic [Paths*RecW-1:0] records;
    int naks;
    valid = '0;
    records = '0;
    if (with_records || coin()) begin
      for (int k = 0; k < 3; k++) begin
        valid[k] = 1'b1;
        records[k*RecW+:RecW] = make_record(20);
      end
      count_down_merges++;
    end
    ack_valid = valid;
    ack_rec = records;
    path_down = 1'b1;
    restart = 1'b1;
    naks = update_model(valid, records, 1'b1);
    model_next = 0;
    model_low = 0;
    next_cycle();
    clear_inputs();
    // Records while the path is down are not taken
    ack_valid[1] = 1'b1;
    ack_rec[RecW+:RecW] = make_record(50);
    settle_and_compare(naks, naks, 0, 0, 0);
    if (coin()) step_grant();
    if (coin()) step_remote_events();
    if (coin()) step_read();
    path_down = 1'b0;
    restart = 1'b0;
    tx_epoch = !tx_epoch;
    next_cycle();
    settle_and_compare(0, 0, 0, 0, 0);
  endtask

  // A flush frees every data entry and closes every open PSN entry without
  // a mark, a timeout or an event. Link transmit drops the flits it holds,
  // here up to three new ones taken just before (hold, or a random count
  // when negative), the path uses their PSNs again, and PSN_LOW moves to the
  // PSN the path goes on from in the next cycle.
  task automatic step_flush(input int hold = -1);
    int freed;
    int resume;
    int entry;
    if (hold < 0) hold = coin() ? $urandom_range(0, 3) : 0;
    keep_held = 1'b1;
    for (int f = 0; f < hold && model_room_new(); f++) begin
      drive_new_flit(entry);
      next_cycle();
      clear_inputs();
    end
    resume = named_psn();
    flush = 1'b1;
    freed = 0;
    for (int e = 0; e < ENTRIES; e++) if (entry_used[e]) freed++;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_used[e]) entry_gen[e] = (entry_gen[e] + 1) % GenSpace;
      entry_used[e] = 1'b0;
      entry_marked[e] = 1'b0;
      entry_away[e] = 1'b0;
    end
    for (int p = 0; p < PsnSpace; p++) psn_open[p] = 1'b0;
    model_next = resume;
    recompute_low();
    count_flushes++;
    next_cycle();
    held = 0;
    keep_held = 1'b0;
    check(int'(stat_flush_freed) == freed, $sformatf(
          "flush freed %0d data entries by its count, expected %0d", stat_flush_freed, freed));
    check(next_psn == resume[`TRO_PSN_W-1:0] && psn_low == resume[`TRO_PSN_W-1:0], $sformatf(
          "next PSN %0d and PSN_LOW %0d after the flush, expected %0d", next_psn, psn_low, resume));
    clear_inputs();
    settle_and_compare(0, 0, 0, 0, 0);
  endtask

  // Global reset in mid-traffic, and a new flit in the first cycle after it
  task automatic step_reset();
    int entry;
    rst_n = 1'b0;
    path_down = 1'b0;
    restart = 1'b0;
    repeat ($urandom_range(1, 3)) next_cycle();
    reset_model();
    expect_ack.delete();
    expect_mark.delete();
    expect_free.delete();
    rst_n = 1'b1;
    seen_ack.delete();
    seen_mark.delete();
    seen_free.delete();
    seen_naks = 0;
    seen_timeouts = 0;
    seen_replays = 0;
    drive_new_flit(entry);
    next_cycle();
    clear_inputs();
    copy_payload(entry, 1);
    settle_and_compare(0, 0, 0, 0, 0);
  endtask

  // A stream of new flits with cumulative ACKs, long enough to wrap the PSN
  task automatic step_stream(input int flits);
    for (int f = 0; f < flits; f++) begin
      if (!model_room_new() || coin()) begin
        logic [Paths-1:0] valid;
        logic [Paths*RecW-1:0] records;
        valid = '0;
        records = '0;
        valid[f%Paths] = 1'b1;
        records[(f%Paths)*RecW+:RecW] = nak_record(model_next);
        records[(f%Paths)*RecW+`TRO_REC_NAK] = 1'b0;
        ack_valid = valid;
        ack_rec = records;
        void'(update_model(valid, records, 1'b0));
        next_cycle();
        clear_inputs();
        settle_and_compare(0, 0, 0, 0, 0);
      end
      step_new_flit();
    end
  endtask

  // An entry NAKed here, replayed elsewhere, marked there, replayed
  // elsewhere again and acknowledged there
  task automatic step_away_scenario();
    int psn;
    if (!model_room_new()) step_timeout();
    if (!model_room_new()) step_flush();
    psn = model_next;
    step_new_flit();
    ack_valid[3] = 1'b1;
    ack_rec[3*RecW+:RecW] = nak_record(psn);
    void'(update_model(ack_valid, ack_rec, 1'b0));
    next_cycle();
    clear_inputs();
    settle_and_compare(1, 1, 0, 0, 0);
    step_grant(1'b1);
    step_remote_events(1);
    step_grant(1'b1);
    step_remote_events(2);
  endtask

  // Directed cases, one per seed from FirstDirectedSeed on

  // Nothing in use and no PSN entry open
  task automatic clean_start();
    step_flush(0);
    step_timeout(0);
  endtask

  function automatic logic [RecW-1:0] ack_record_below(input int psn);
    logic [RecW-1:0] record;
    record = nak_record(psn);
    record[`TRO_REC_NAK] = 1'b0;
    return record;
  endfunction

  task automatic drive_records(input logic [Paths-1:0] valid, input logic [Paths*RecW-1:0] records,
                               output int naks);
    ack_valid = valid;
    ack_rec = records;
    naks = update_model(valid, records, 1'b0);
    next_cycle();
    clear_inputs();
  endtask

  // Replay of the requested entry on this path in the current cycle
  task automatic grant_here(output int entry);
    entry = int'(replay_ref[`TRO_REF_ENTRY]);
    replay_grant = 1'b1;
    entry_marked[entry] = 1'b0;
    drive_replay(replay_ref);
    next_cycle();
    clear_inputs();
  endtask

  // DR-1: two NAK records for one PSN in one cycle give one mark and one
  // replay. The replay's ACK frees the entry, a new flit takes it, and the
  // ACK and mark that a second replay would have earned, with the old
  // generation, leave the new flit alone.
  task automatic directed_double_nak();
    int psn;
    int first_psn;
    int entry;
    int gen;
    int naks;
    int replayed;
    bit reused;
    logic [Paths-1:0] valid;
    logic [Paths*RecW-1:0] records;
    for (int round = 0; round < 3; round++) begin
      clean_start();
      psn = model_next;
      first_psn = psn;
      step_new_flit();
      entry = int'(psn_ref[psn][`TRO_REF_ENTRY]);
      gen = entry_gen[entry];

      valid = '0;
      records = '0;
      valid[round] = 1'b1;
      records[round*RecW+:RecW] = nak_record(psn);
      valid[Paths-1-round] = 1'b1;
      records[(Paths-1-round)*RecW+:RecW] = nak_record(psn);
      drive_records(valid, records, naks);
      settle_and_compare(1, 1, 0, 0, 0);
      check(naks == 1 && entry_marked[entry], "two NAK records in one cycle mark the entry once");
      check(replay_req && replay_ref == make_ref(int'(PATH_ID), entry, gen),
            "one replay request for the doubly NAKed entry");

      grant_here(replayed);
      settle_and_compare(0, 0, 0, 0, 1);
      check(replayed == entry && !replay_req, "no second replay of a doubly NAKed entry");

      valid = '0;
      records = '0;
      valid[(round + 2) % Paths] = 1'b1;
      records[((round+2)%Paths)*RecW+:RecW] = ack_record_below(model_next);
      drive_records(valid, records, naks);
      settle_and_compare(0, 0, 0, 0, 0);
      check(!entry_used[entry] && entry_gen[entry] == (gen + 1) % GenSpace,
            "the replay's ACK frees the entry once");

      reused = 1'b0;
      for (int f = 0; f < ENTRIES && !reused && model_room_new(); f++) begin
        psn = model_next;
        step_new_flit();
        reused = int'(psn_ref[psn][`TRO_REF_ENTRY]) == entry;
      end
      check(reused, "a new flit takes the freed entry");

      event_ack_valid[round] = 1'b1;
      event_ack_ref[round*RefW+:RefW] = make_ref(int'(PATH_ID), entry, gen);
      event_mark_valid[Paths-1] = 1'b1;
      event_mark_ref[(Paths-1)*RefW+:RefW] = make_ref(int'(PATH_ID), entry, gen);
      valid = '0;
      records = '0;
      valid[Paths-1] = 1'b1;
      records[(Paths-1)*RecW+:RecW] = nak_record(first_psn);
      ack_valid = valid;
      ack_rec = records;
      naks = update_model(valid, records, 1'b0);
      next_cycle();
      clear_inputs();
      settle_and_compare(naks, naks, 0, 0, 0);
      check(entry_used[entry] && entry_gen[entry] == (gen + 1) % GenSpace,
            "stale ACK and mark of the old generation leave the new flit");
    end
  endtask

  // DR-1: a NAK of the only open PSN entry at every cycle around its timer
  // expiry, so one of them meets it, gives one mark and one replay
  task automatic directed_nak_timer();
    int entry;
    int psn;
    int latency;
    int limit;
    int replayed;
    limit = 24;
    clean_start();

    // When the timer fires for a lone flit
    timer_limit = limit[15:0];
    drive_new_flit(entry);
    next_cycle();
    clear_inputs();
    latency = 0;
    while (seen_timeouts == 0 && latency < 4 * limit) begin
      next_cycle();
      clear_inputs();
      latency++;
    end
    check(seen_timeouts == 1 && latency >= limit - 2 && latency <= limit + 4, $sformatf(
          "timer of %0d cycles fired after %0d", limit, latency));
    void'(update_model('0, '0, 1'b1));
    settle_and_compare(0, 0, 1, 1, 0);
    step_grant(1'b1);
    step_remote_events(2);

    for (int offset = -4; offset <= 4; offset++) begin
      psn = model_next;
      drive_new_flit(entry);
      next_cycle();
      clear_inputs();
      repeat (latency + offset) begin
        next_cycle();
        clear_inputs();
      end
      ack_valid[1] = 1'b1;
      ack_rec[RecW+:RecW] = nak_record(psn);
      ack_valid[Paths-2] = 1'b1;
      ack_rec[(Paths-2)*RecW+:RecW] = nak_record(psn);
      void'(update_model(ack_valid, ack_rec, 1'b1));
      next_cycle();
      clear_inputs();
      repeat (limit + 4) next_cycle();
      check(seen_naks + seen_timeouts >= 1 && seen_naks <= 1 && seen_timeouts <= 1, $sformatf(
            "offset %0d: %0d NAK counts and %0d timeouts for one lost flit", offset, seen_naks,
            seen_timeouts));
      if (seen_naks == 1 && seen_timeouts == 1) count_races++;
      settle_and_compare(0, 1, 0, 1, 0);
      check(entry_marked[entry] && replay_req && int'(replay_ref[`TRO_REF_ENTRY]) == entry,
            $sformatf("offset %0d: the entry is marked once and requested", offset));
      grant_here(replayed);
      settle_and_compare(0, 0, 0, 0, 1);
      check(!replay_req, $sformatf("offset %0d: a second replay requested", offset));
      void'(update_model('0, '0, 1'b1));
      repeat (limit + 8) next_cycle();
      settle_and_compare(0, 0, 1, 1, 0);
      step_grant(1'b1);
      step_remote_events(2);
    end
    timer_limit = TimerOff;
  endtask

  // A replay timeout while link transmit still holds the newest flits, then
  // a flush that drops them. The timeout closes and marks the entries of the
  // held flits too, but PSN_LOW must never pass the oldest of them, whose
  // PSN a control flit names, and the path must go on from that PSN after
  // the flush. The rounds hold one to three flits, take the last one from
  // two cycles before the expiry to one cycle after it, and in the second
  // half start the oldest held flit in the flush cycle.
  task automatic directed_timeout_flush();
    int limit;
    int latency;
    int first;
    int entry;
    int expiry;
    int named;
    bit low_passed;
    limit = 32;
    clean_start();

    // Cycles from the take of a lone flit to its expiry
    timer_limit = limit[15:0];
    first = cycle_count;
    drive_new_flit(entry);
    next_cycle();
    clear_inputs();
    while (seen_timeouts == 0 && cycle_count - first < 4 * limit) begin
      next_cycle();
      clear_inputs();
    end
    check(seen_timeouts == 1, "a lone flit timed out");
    timer_limit = TimerOff;
    latency = timeout_cycle - 1 - first;
    void'(expire_model(timeout_cycle - 1));
    settle_and_compare(0, 0, 1, 1, 0);
    step_flush(0);

    for (int round = 0; round < 24; round++) begin
      int hold;
      int offset;
      hold = 1 + round % 3;
      offset = (round / 3) % 4 - 2;

      // One flit that goes on the line, then the held ones
      timer_limit = limit[15:0];
      first = cycle_count;
      drive_new_flit(entry);
      next_cycle();
      clear_inputs();
      keep_held = 1'b1;
      for (int f = 1; f < hold; f++) begin
        drive_new_flit(entry);
        next_cycle();
        clear_inputs();
      end
      while (cycle_count < first + latency + offset) begin
        next_cycle();
        clear_inputs();
      end
      drive_new_flit(entry);
      next_cycle();
      clear_inputs();
      while (seen_timeouts == 0 && cycle_count - first < 4 * limit) begin
        next_cycle();
        clear_inputs();
      end
      timer_limit = TimerOff;
      expiry = timeout_cycle - 1;
      check(seen_timeouts == 1 && expiry == first + latency, $sformatf(
            "round %0d: %0d timeouts, the expiry %0d cycles after the first take, expected %0d",
            round, seen_timeouts, expiry - first, latency));
      if (expire_model(expiry)) count_held_timeouts++;

      // PSN_LOW stays at the oldest held flit
      named = named_psn();
      low_passed = 1'b0;
      repeat (SettleMin) begin
        next_cycle();
        clear_inputs();
        if (psn_offset(named, int'(psn_low)) > psn_offset(model_next, int'(psn_low)))
          low_passed = 1'b1;
      end
      check(!low_passed, $sformatf("round %0d: PSN_LOW passed PSN %0d of a held flit", round,
                                   named));
      check(model_low == named, $sformatf("round %0d: model PSN_LOW %0d, held flit %0d", round,
                                          model_low, named));
      settle_and_compare(0, 0, 1, 1, 0);

      // The flush drops what is still held and the path goes on from it
      if (round >= 12) start_oldest();
      step_flush(0);
    end
    timer_limit = TimerOff;
  endtask

  // DR-2: marks made by a path down survive the restart, the data stays
  // readable for other paths meanwhile, and once the path is back its own
  // marks go out on it from PSN 0 and are freed by their ACKs
  task automatic directed_restart_marks();
    int entries[$];
    int psn;
    int replayed;
    int naks;
    logic [Paths-1:0] valid;
    logic [Paths*RecW-1:0] records;
    clean_start();
    repeat (ENTRIES < 4 ? ENTRIES : 4) begin
      psn = model_next;
      step_new_flit();
      entries.push_back(int'(psn_ref[psn][`TRO_REF_ENTRY]));
    end

    path_down = 1'b1;
    restart = 1'b1;
    void'(update_model('0, '0, 1'b1));
    model_next = 0;
    model_low = 0;
    next_cycle();
    clear_inputs();
    settle_and_compare(0, 0, 0, 0, 0);
    foreach (entries[i]) check(entry_marked[entries[i]], "path down marks every entry in flight");

    // A long restart: marks held, remote reads served, nothing taken here
    repeat (200) next_cycle();
    settle_and_compare(0, 0, 0, 0, 0);
    check(!room_new && !room_replay, "room shown while the path is down");
    repeat (6) step_read();
    foreach (entries[i]) check(entry_marked[entries[i]], "marks kept through the restart");

    path_down = 1'b0;
    restart = 1'b0;
    tx_epoch = !tx_epoch;
    next_cycle();
    settle_and_compare(0, 0, 0, 0, 0);
    check(next_psn == 0 && psn_low == 0, "PSN window starts again at zero");

    foreach (entries[i]) begin
      check(replay_req, "marked entry not requested after the restart");
      if (!replay_req) break;
      grant_here(replayed);
      settle_and_compare(0, 0, 0, 0, 1);
    end
    check(model_next == entries.size(), "every marked entry replayed on the original path");

    valid = '0;
    records = '0;
    valid[3] = 1'b1;
    records[3*RecW+:RecW] = ack_record_below(model_next);
    drive_records(valid, records, naks);
    settle_and_compare(0, 0, 0, 0, 0);
    foreach (entries[i]) check(!entry_used[entries[i]], "replayed entry freed by its ACK");
  endtask

  // In one cycle an ACK wins over the path down for the same PSN entry: the
  // acknowledged flit is freed, the next one is marked
  task automatic directed_ack_with_down();
    int first;
    int second;
    int psn;
    logic [Paths-1:0] valid;
    logic [Paths*RecW-1:0] records;
    for (int round = 0; round < 3; round++) begin
      clean_start();
      psn = model_next;
      step_new_flit();
      first = int'(psn_ref[psn][`TRO_REF_ENTRY]);
      step_new_flit();
      second = int'(psn_ref[(psn+1)%PsnSpace][`TRO_REF_ENTRY]);
      valid = '0;
      records = '0;
      valid[round + 4] = 1'b1;
      records[(round+4)*RecW+:RecW] = ack_record_below((psn + 1) % PsnSpace);
      ack_valid = valid;
      ack_rec = records;
      path_down = 1'b1;
      restart = 1'b1;
      void'(update_model(valid, records, 1'b1));
      model_next = 0;
      model_low = 0;
      next_cycle();
      clear_inputs();
      settle_and_compare(0, 0, 0, 0, 0);
      check(!entry_used[first] && entry_marked[second],
            "ACK in the cycle of the path down frees its entry and the other is marked");
      path_down = 1'b0;
      restart = 1'b0;
      tx_epoch = !tx_epoch;
      next_cycle();
      settle_and_compare(0, 0, 0, 0, 0);
    end
  endtask

  // The entry the specification offers next: the first marked entry after
  // the one offered last, wrapping to entry 0
  function automatic int next_offer(input int after);
    for (int step = 1; step <= ENTRIES; step++) begin
      int entry;
      entry = (after + step) % ENTRIES;
      if (entry_marked[entry]) return entry;
    end
    return -1;
  endfunction

  // Fair offers. In the first round entries 0 and 1 and the highest entry
  // are marked, in the second every entry, and each replay of another entry
  // is NAKed so that it is marked again at once. The waiting
  // entry (the highest, then the one offered last before the marks) must be
  // offered after at most ENTRIES - 1 offers of other entries, and every
  // offer must be the one the round robin gives.
  task automatic directed_fair_offers();
    int psn_of[ENTRIES];
    int waiting;
    int last_seen;
    int psn;
    int entry;
    int expected;
    int offers;
    int naks;
    bit offered;
    logic [Paths-1:0] valid;
    logic [Paths*RecW-1:0] records;
    logic [RecW-1:0] record;
    logic [Window-1:0] map;
    for (int round = 0; round < 2; round++) begin
      clean_start();
      for (int e = 0; e < ENTRIES; e++) psn_of[e] = -1;
      for (int f = 0; f < ENTRIES && model_room_new(); f++) begin
        psn = model_next;
        step_new_flit();
        psn_of[int'(psn_ref[psn][`TRO_REF_ENTRY])] = psn;
      end
      for (int e = 0; e < ENTRIES; e++) check(psn_of[e] >= 0, $sformatf("entry %0d holds a flit", e));

      // The first round ACKs every flit but those of entries 0, 1 and the
      // highest. A timeout then marks what is open. NAK records would not do
      // here, because the highest entry's base would ACK the lower PSNs.
      waiting = (round == 0) ? ENTRIES - 1 : last_offered;
      if (round == 0) begin
        record = ack_record_below(psn_of[0]);
        map = '0;
        for (int e = 2; e < waiting; e++) map[psn_offset(psn_of[e], psn_of[0])] = 1'b1;
        record[`TRO_REC_MAP] = map;
        valid = '0;
        records = '0;
        valid[0] = 1'b1;
        records[0+:RecW] = record;
        drive_records(valid, records, naks);
        settle_and_compare(0, 0, 0, 0, 0);
      end
      last_seen = last_offered;
      step_timeout(0);
      expected = next_offer(last_seen);
      for (int e = 0; e < ENTRIES; e++) begin
        if (round == 1 || e < 2 || e == waiting)
          check(entry_marked[e], $sformatf("entry %0d marked", e));
      end

      // Replay what is offered here, and NAK each replay of another entry
      offers = 0;
      offered = 1'b0;
      for (int step = 0; step < 3 * ENTRIES && !offered; step++) begin
        entry = int'(replay_ref[`TRO_REF_ENTRY]);
        check(replay_req && entry == expected, $sformatf(
              "offer of entry %0d, the round robin gives %0d", entry, expected));
        if (!replay_req) break;
        if (entry == waiting) begin
          offered = 1'b1;
        end else begin
          psn = model_next;
          grant_here(entry);
          offers++;
          expected = next_offer(entry);
          settle_and_compare(0, 0, 0, 0, 1);
          valid = '0;
          records = '0;
          valid[step%Paths] = 1'b1;
          records[(step%Paths)*RecW+:RecW] = nak_record(psn);
          drive_records(valid, records, naks);
          settle_and_compare(naks, naks, 0, 0, 0);
          check(entry_marked[entry], "a NAKed replay marks its entry again");
        end
      end
      check(offered && offers <= ENTRIES - 1, $sformatf(
            "entry %0d offered after %0d offers of others, at most %0d", waiting, offers,
            ENTRIES - 1));
      if (round == 1) begin
        check(offers == ENTRIES - 1, $sformatf(
              "entry %0d offered after %0d offers with every entry marked, expected %0d", waiting,
              offers, ENTRIES - 1));
      end

      // Replay every marked entry, then ACK everything
      while (replay_req) begin
        grant_here(entry);
        settle_and_compare(0, 0, 0, 0, 1);
      end
      valid = '0;
      records = '0;
      valid[4] = 1'b1;
      records[4*RecW+:RecW] = ack_record_below(model_next);
      drive_records(valid, records, naks);
      settle_and_compare(0, 0, 0, 0, 0);
    end
  endtask

  // Many steps of one kind in a row fill the window and the entries
  task automatic run_step(input int kind);
    case (kind)
      0: step_new_flit();
      1: step_remote_replay();
      2: step_grant();
      3: step_records();
      4: step_remote_events();
      5: step_read();
      6: step_timeout();
      7: step_race();
      8: step_down();
      9: step_flush();
      default: step_reset();
    endcase
  endtask

  function automatic int draw_kind();
    int roll;
    roll = $urandom_range(0, 999);
    if (roll < 330) return 0;
    if (roll < 430) return 1;
    if (roll < 530) return 2;
    if (roll < 800) return 3;
    if (roll < 870) return 4;
    if (roll < 930) return 5;
    if (roll < 950) return 6;
    if (roll < 970) return 7;
    if (roll < 985) return 8;
    if (roll < 996) return 9;
    return 10;
  endfunction

  initial begin
    int seed_value;
    reset_model();
    seen_naks = 0;
    seen_timeouts = 0;
    seen_replays = 0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    next_cycle();
    step_stream(140);
    step_away_scenario();
    if ($value$plusargs("seed=%d", seed_value)) begin
      case (seed_value)
        FirstDirectedSeed: directed_double_nak();
        FirstDirectedSeed + 1: directed_nak_timer();
        FirstDirectedSeed + 2: directed_restart_marks();
        FirstDirectedSeed + 3: directed_ack_with_down();
        FirstDirectedSeed + 4: directed_fair_offers();
        FirstDirectedSeed + 5: directed_timeout_flush();
        default: ;
      endcase
      if (seed_value >= FirstDirectedSeed && seed_value <= FirstDirectedSeed + 5)
        $display("%s: directed case of seed %0d done at %0t", NAME, seed_value, $time);
    end
    for (int step = 0; step < STEPS; step++) begin
      int kind;
      kind = draw_kind();
      if ($test$plusargs("trace")) $display("%s: step %0d kind %0d at %0t", NAME, step, kind, $time);
      // Bursts of new flits fill the window and all data entries
      if (kind == 0 && $urandom_range(0, 9) == 0) begin
        repeat ($urandom_range(10, 70)) step_new_flit();
      end else begin
        run_step(kind);
      end
      if (cycle_count - low_changed_at > AgeLimit) step_timeout();
    end

    // One path down with records on every seed, because the random steps
    // draw it only a few times a run
    step_down(1'b1);
    // Scenarios the run must have reached
    check(count_psn_wraps > 0, "PSN wrapped");
    check(count_gen_wraps > 0, "generation wrapped");
    check(count_dup_naks > 0, "duplicate NAK records in one cycle");
    check(count_remote_naks > 0, "NAK of another path's entry replayed here");
    check(count_away_marks > 0, "mark event for an entry replayed elsewhere");
    check(count_read_copy_meets > 0, "read meeting copies");
    check(count_down_merges > 0, "records merged with path down");
    check(count_flushes > 0, "flush");
    check(count_timeouts > 0, "timeout");
    check(count_races > 0, "NAK near the timer expiry");
    check(count_held_timeouts > 0, "timeout while link transmit holds flits");
    $display("%s: psn wraps %0d, gen wraps %0d, dup NAKs %0d, remote NAKs %0d, away marks %0d",
             NAME, count_psn_wraps, count_gen_wraps, count_dup_naks, count_remote_naks,
             count_away_marks);
    $display("%s: read-copy meets %0d, down merges %0d, flushes %0d, timeouts %0d, races %0d",
             NAME, count_read_copy_meets, count_down_merges, count_flushes, count_timeouts,
             count_races);
    $display("%s: timeouts with held flits %0d", NAME, count_held_timeouts);
    done = 1'b1;
  end

endmodule

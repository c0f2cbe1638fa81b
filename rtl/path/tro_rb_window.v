`include "tro_defs.vh"

// PSN window of one path's replay buffer, with the merge of ACK records,
// NAKs, the replay timer and path down into one update per cycle.
// Records are checked against PSN_LOW and registered in the first stage,
// placed on the window slots in the second and applied in the third,
// together with the timer and the delayed path down. Every compare against
// PSN_LOW is made in the first stage and registered as a slot vector.
// Closures of local data entries leave as per-entry, per-generation hit
// vectors, and closures of other paths' entries stay in their slots until
// their ACK or mark event has gone out. PSN_LOW never passes flush_psn, the
// PSN that link transmit names next, so a PSN that a control flit has shown
// is never skipped, whatever closed its entry.
module tro_rb_window #(
    parameter ENTRIES = `TRO_REPLAY_ENTRIES,
    parameter ENTRY_W = `TRO_REPLAY_ID_W
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      restart,
    input wire [`TRO_PATH_ID_W-1:0] path_id,
    input wire                      path_down,
    input wire                      flush,
    input wire [    `TRO_PSN_W-1:0] flush_psn,
    input wire                      tx_epoch,
    input wire [              15:0] cfg_timer_limit,

    // ACK records
    input wire [           `TRO_PATHS-1:0] s_ack_valid,
    input wire [`TRO_PATHS*`TRO_REC_W-1:0] s_ack_rec,

    // Transmissions, reference complete with generation
    input  wire                  s_sent_valid,
    input  wire [`TRO_REF_W-1:0] s_sent_ref,
    output wire                  sent_accept,
    output wire [`TRO_PSN_W-1:0] next_psn,
    output wire [`TRO_PSN_W-1:0] psn_low,
    output wire                  psn_room_new,
    output wire                  psn_room_replay,
    output wire                  window_empty,

    // Closures of local data entries, indexed by {entry, generation}
    output reg [(ENTRIES<<`TRO_GEN_W)-1:0] local_ack_hit,
    output reg [(ENTRIES<<`TRO_GEN_W)-1:0] local_mark_hit,

    // Events for data entries of other paths
    output wire                  m_entry_ack_valid,
    output wire [`TRO_REF_W-1:0] m_entry_ack_ref,
    output wire                  m_entry_mark_valid,
    output wire [`TRO_REF_W-1:0] m_entry_mark_ref,

    output wire                  stat_nak_received,
    output wire                  stat_timeout,
    output wire [`TRO_PSN_W-1:0] stat_open
);

  localparam SLOTS = `TRO_PSN_WINDOW;
  localparam SLOT_W = 6;
  localparam PSN_W = `TRO_PSN_W;
  localparam REF_W = `TRO_REF_W;
  localparam PATHS = `TRO_PATHS;
  localparam REC_W = `TRO_REC_W;
  localparam GEN_W = `TRO_GEN_W;
  localparam HIT_W = ENTRIES << GEN_W;
  localparam HIT_IDX_W = ENTRY_W + GEN_W;

  // References are {generation, entry, path}
  localparam REF_ENTRY_LSB = `TRO_PATH_ID_W;

  integer i;
  integer s;

  // Slot j of the result takes bit (j - amount) mod 64 of the vector
  function [SLOTS-1:0] rotate_up;
    input [SLOTS-1:0] vector;
    input [SLOT_W-1:0] amount;
    integer j;
    reg [SLOT_W-1:0] from;
    begin
      rotate_up = {SLOTS{1'b0}};
      for (j = 0; j < SLOTS; j = j + 1) begin
        from = j[SLOT_W-1:0] - amount;
        rotate_up[j] = vector[from];
      end
    end
  endfunction

  // Window state
  reg  [ PSN_W-1:0] next_psn_reg;
  reg  [ PSN_W-1:0] next_psn_next;
  reg  [ PSN_W-1:0] psn_low_reg;
  reg  [ PSN_W-1:0] psn_low_next;
  reg  [ SLOTS-1:0] open_reg;
  reg  [ SLOTS-1:0] open_next;
  reg  [ SLOTS-1:0] lap_reg;
  reg  [ SLOTS-1:0] owe_ack_reg;
  reg  [ SLOTS-1:0] owe_ack_next;
  reg  [ SLOTS-1:0] owe_mark_reg;
  reg  [ SLOTS-1:0] owe_mark_next;
  reg  [ REF_W-1:0] slot_ref_reg   [0:SLOTS-1];
  reg  [ SLOTS-1:0] slot_local_reg;
  reg  [      15:0] timer_reg;
  reg  [      15:0] timer_next;
  reg               timer_due_reg;
  reg               timer_due_next;
  reg  [ PSN_W-1:0] timer_low_reg;

  // Path down and restart, delayed to meet the records taken in the same cycle
  reg               down_d1_reg;
  reg               down_d2_reg;
  reg               restart_d1_reg;
  reg               restart_d2_reg;

  wire [ PSN_W-1:0] next_offset;
  wire              sent_take;
  wire [SLOT_W-1:0] next_slot;
  wire [SLOT_W-1:0] next_slot_plus;

  assign next_offset = next_psn_reg - psn_low_reg;

  // Room for the outputs without the subtract. At most SLOTS PSNs are in
  // flight, so the window is full exactly when PSN_LOW is SLOTS below the
  // next PSN, and has one entry left when it is SLOTS - 1 below.
  localparam [PSN_W-1:0] SLOTS_BACK = SLOTS;
  wire [PSN_W-1:0] next_psn_plus = next_psn_reg + 1'b1;
  wire window_full = (psn_low_reg == (next_psn_reg ^ SLOTS_BACK));
  wire window_last = (psn_low_reg == (next_psn_plus ^ SLOTS_BACK));
  assign next_slot = next_psn_reg[SLOT_W-1:0];
  assign next_slot_plus = next_slot + 1'b1;
  assign sent_take = s_sent_valid && !restart && !restart_d1_reg && !restart_d2_reg && !path_down &&
      !down_d2_reg;

  // Stage 1: each record checked against PSN_LOW and registered with its
  // masked map, its base's offset from PSN_LOW and the slot of its base.
  reg [PATHS-1:0] rec_take;
  reg [PATHS-1:0] rec_nak;
  reg [PATHS*SLOTS-1:0] rec_map;
  reg [PATHS*SLOT_W-1:0] rec_slot;
  reg [PATHS*PSN_W-1:0] rec_offset;
  reg [PSN_W-1:0] record_base;
  reg [PSN_W-1:0] base_offset;
  reg [REC_W-1:0] record;

  always @* begin
    rec_take = {PATHS{1'b0}};
    rec_nak = {PATHS{1'b0}};
    rec_map = {(PATHS * SLOTS) {1'b0}};
    rec_slot = {(PATHS * SLOT_W) {1'b0}};
    rec_offset = {(PATHS * PSN_W) {1'b0}};
    record_base = {PSN_W{1'b0}};
    base_offset = {PSN_W{1'b0}};
    record = {REC_W{1'b0}};
    // Records of the first restart cycle are still taken, because they merge
    // with path down in one update
    for (i = 0; i < PATHS; i = i + 1) begin
      record = s_ack_rec[i*REC_W+:REC_W];
      record_base = record[`TRO_REC_BASE];
      base_offset = record_base - psn_low_reg;
      rec_take[i] = s_ack_valid[i] && !restart_d1_reg && (record[`TRO_REC_EPOCH] == tx_epoch) &&
          (base_offset <= next_offset);
      rec_nak[i] = record[`TRO_REC_NAK] && (base_offset < next_offset);
      rec_map[i*SLOTS+:SLOTS] = record[`TRO_REC_MAP] & record[`TRO_REC_MASK];
      rec_slot[i*SLOT_W+:SLOT_W] = record_base[SLOT_W-1:0];
      rec_offset[i*PSN_W+:PSN_W] = base_offset;
    end
  end

  // Slots at and above PSN_LOW, and the slots sent and not yet closed
  wire [SLOT_W-1:0] low_slot = psn_low_reg[SLOT_W-1:0];
  reg  [ SLOTS-1:0] low_above;
  reg  [ SLOTS-1:0] sent_mask;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      low_above[s] = (s[SLOT_W-1:0] >= low_slot);
      sent_mask[s] = ((s[SLOT_W-1:0] - low_slot) < next_offset[SLOT_W-1:0]) || next_offset[SLOT_W];
    end
  end

  reg                    s1_valid_reg;
  reg [       PATHS-1:0] s1_take_reg;
  reg [       PATHS-1:0] s1_nak_reg;
  reg [ PATHS*SLOTS-1:0] s1_map_reg;
  reg [PATHS*SLOT_W-1:0] s1_base_reg;
  reg [ PATHS*PSN_W-1:0] s1_offset_reg;
  reg [       SLOTS-1:0] s1_sent_reg;
  reg [       SLOTS-1:0] s1_lap_reg;

  // Records of the flush cycle are dropped. Checked against the old window,
  // they could close an entry whose PSN is given again after the flush.
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_take_reg  <= {PATHS{1'b0}};
    end else begin
      s1_valid_reg <= (|rec_take) && !flush;
      s1_take_reg  <= rec_take;
    end
  end

  always @(posedge clk) begin
    s1_map_reg <= rec_map;
    s1_base_reg <= rec_slot;
    s1_offset_reg <= rec_offset;
    s1_nak_reg <= rec_nak;
    s1_sent_reg <= sent_mask;
    s1_lap_reg <= psn_low_reg[PSN_W-1] ? low_above : ~low_above;
  end

  // Stage 2: records placed on the window slots. The slots from PSN_LOW up
  // to the base go into the map as its top bits, which the rotate by the
  // base carries to the slots below the base. A base at PSN_LOW with a full
  // window sets every bit. Map bits carried past the window wrap into the
  // range below the base, which the base closes anyway. The offsets are
  // decoded here, not in stage 1, to keep the subtract from PSN_LOW and the
  // decode out of one cycle with the record's late arrival.
  reg [ SLOTS-1:0] rel_ack;
  reg [ SLOTS-1:0] rel_nak;
  reg [SLOT_W-1:0] base_slot;
  reg [ PSN_W-1:0] offset;
  reg [ SLOTS-1:0] below_base;
  reg [ SLOTS-1:0] map_carried;

  always @* begin
    rel_ack = {SLOTS{1'b0}};
    rel_nak = {SLOTS{1'b0}};
    base_slot = {SLOT_W{1'b0}};
    offset = {PSN_W{1'b0}};
    below_base = {SLOTS{1'b0}};
    map_carried = {SLOTS{1'b0}};
    for (i = 0; i < PATHS; i = i + 1) begin
      base_slot = s1_base_reg[i*SLOT_W+:SLOT_W];
      offset = s1_offset_reg[i*PSN_W+:PSN_W];
      for (s = 0; s < SLOTS; s = s + 1) begin
        below_base[s] = (offset[SLOT_W-1:0] > ~s[SLOT_W-1:0]) || (offset == SLOTS);
      end
      map_carried = rotate_up(s1_map_reg[i*SLOTS+:SLOTS] | below_base, base_slot);
      if (s1_take_reg[i]) begin
        rel_ack = rel_ack | (map_carried & s1_sent_reg);
        if (s1_nak_reg[i]) begin
          rel_nak[base_slot] = 1'b1;
        end
      end
    end
  end

  reg             s2_valid_reg;
  reg [SLOTS-1:0] s2_ack_reg;
  reg [SLOTS-1:0] s2_nak_reg;
  reg [SLOTS-1:0] s2_lap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_ack_reg <= rel_ack;
    s2_nak_reg <= rel_nak;
    s2_lap_reg <= s1_lap_reg;
  end

  // Stage 3: merged update
  wire             any_open;
  wire             expire;
  wire             close_all;
  reg  [SLOTS-1:0] slot_match;
  reg  [SLOTS-1:0] close_ack;
  reg  [SLOTS-1:0] close_nak;
  reg  [SLOTS-1:0] close_mark;

  // The closures take the due bit without the OR of the open bits, because
  // closing every open entry closes nothing while none is open
  assign any_open = |open_reg;
  assign expire = any_open && timer_due_reg;
  assign close_all = timer_due_reg || down_d2_reg || restart_d2_reg;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_match[s] = s2_valid_reg && open_reg[s] && (lap_reg[s] == s2_lap_reg[s]);
    end
    close_ack  = s2_ack_reg & slot_match;
    close_nak  = s2_nak_reg & slot_match & ~close_ack;
    close_mark = (close_nak | (close_all ? open_reg : {SLOTS{1'b0}})) & ~close_ack;
  end

  // Local closures by data entry and generation
  reg [HIT_W-1:0] ack_hit;
  reg [HIT_W-1:0] mark_hit;
  reg [HIT_IDX_W-1:0] hit_index;

  always @* begin
    ack_hit   = {HIT_W{1'b0}};
    mark_hit  = {HIT_W{1'b0}};
    hit_index = {HIT_IDX_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      hit_index = {slot_ref_reg[s][REF_ENTRY_LSB+:ENTRY_W], slot_ref_reg[s][`TRO_REF_GEN]};
      if (close_ack[s] && slot_local_reg[s]) begin
        ack_hit[hit_index] = 1'b1;
      end
      if (close_mark[s] && slot_local_reg[s]) begin
        mark_hit[hit_index] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      local_ack_hit  <= {HIT_W{1'b0}};
      local_mark_hit <= {HIT_W{1'b0}};
    end else begin
      local_ack_hit  <= flush ? {HIT_W{1'b0}} : ack_hit;
      local_mark_hit <= flush ? {HIT_W{1'b0}} : mark_hit;
    end
  end

  // Events owed to other paths, one of each kind a cycle
  reg [SLOT_W-1:0] ack_pick;
  reg              ack_pick_valid;
  reg [SLOT_W-1:0] mark_pick;
  reg              mark_pick_valid;

  always @* begin
    ack_pick = {SLOT_W{1'b0}};
    ack_pick_valid = 1'b0;
    mark_pick = {SLOT_W{1'b0}};
    mark_pick_valid = 1'b0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (owe_ack_reg[s]) begin
        ack_pick = s[SLOT_W-1:0];
        ack_pick_valid = 1'b1;
      end
      if (owe_mark_reg[s]) begin
        mark_pick = s[SLOT_W-1:0];
        mark_pick_valid = 1'b1;
      end
    end
  end

  reg             entry_ack_valid_reg;
  reg [REF_W-1:0] entry_ack_ref_reg;
  reg             entry_mark_valid_reg;
  reg [REF_W-1:0] entry_mark_ref_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_ack_valid_reg  <= 1'b0;
      entry_mark_valid_reg <= 1'b0;
    end else begin
      entry_ack_valid_reg  <= ack_pick_valid && !flush;
      entry_mark_valid_reg <= mark_pick_valid && !flush;
    end
  end

  always @(posedge clk) begin
    if (ack_pick_valid) begin
      entry_ack_ref_reg <= slot_ref_reg[ack_pick];
    end
    if (mark_pick_valid) begin
      entry_mark_ref_reg <= slot_ref_reg[mark_pick];
    end
  end

  // Slot state. A flush frees every data entry of the bundle's paths, so it
  // closes every PSN entry and drops the events owed for them. Otherwise an
  // entry opened before the flush could stay open while its data entry's
  // generation wraps, and its late ACK would free a live entry.
  always @* begin
    open_next = open_reg & ~(close_ack | close_mark);
    owe_ack_next = owe_ack_reg | (close_ack & ~slot_local_reg);
    owe_mark_next = owe_mark_reg | (close_mark & ~slot_local_reg);
    if (ack_pick_valid) begin
      owe_ack_next[ack_pick] = 1'b0;
    end
    if (mark_pick_valid) begin
      owe_mark_next[mark_pick] = 1'b0;
    end
    if (flush) begin
      open_next = {SLOTS{1'b0}};
      owe_ack_next = {SLOTS{1'b0}};
      owe_mark_next = {SLOTS{1'b0}};
    end
    if (sent_take) begin
      open_next[next_slot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg     <= {SLOTS{1'b0}};
      owe_ack_reg  <= {SLOTS{1'b0}};
      owe_mark_reg <= {SLOTS{1'b0}};
    end else begin
      open_reg     <= open_next;
      owe_ack_reg  <= owe_ack_next;
      owe_mark_reg <= owe_mark_next;
    end
  end

  // Whether the slot's data entry is local is kept with the slot, so path_id
  // does not reach the closures
  always @(posedge clk) begin
    if (sent_take) begin
      slot_ref_reg[next_slot] <= s_sent_ref;
      slot_local_reg[next_slot] <= (s_sent_ref[`TRO_REF_PATH] == path_id);
      lap_reg[next_slot] <= next_psn_reg[PSN_W-1];
    end
  end

  // PSN that link transmit names, registered. flush_psn is the PSN of its
  // oldest flit not yet on the line, or the next PSN when it holds none. That
  // flit keeps its slot in the search below even when a timeout or path down
  // has closed its entry, and a flush or restart, which drops it, ends that.
  // The register lags a cycle without a gap: a flit first held in cycle t
  // was taken in cycle t - 1, so its entry is open in cycle t whatever
  // closes then.
  reg [SLOT_W-1:0] named_slot_reg;
  reg              named_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      named_held_reg <= 1'b0;
    end else begin
      named_held_reg <= (flush_psn != next_psn_reg) && !flush && !restart_d2_reg;
    end
  end

  always @(posedge clk) begin
    named_slot_reg <= flush_psn[SLOT_W-1:0];
  end

  // Oldest open entry or held flit, one cycle behind the open bits. We
  // search the slots from PSN_LOW upward and, when none is set there, the
  // wrapped slots below it, so no rotate or add sits on the feedback into
  // PSN_LOW. The held flit lies before the next PSN, so its slot is never
  // that of the next PSN.
  reg [ SLOTS-1:0] search_slots;
  reg [ SLOTS-1:0] search_upper;
  reg [SLOT_W-1:0] upper_first;
  reg [SLOT_W-1:0] wrapped_first;
  reg [ PSN_W-1:0] oldest_psn;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      search_slots[s] = open_reg[s] || (named_held_reg && (named_slot_reg == s[SLOT_W-1:0]));
      search_upper[s] = search_slots[s] && low_above[s];
    end
    upper_first   = {SLOT_W{1'b0}};
    wrapped_first = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (search_upper[s]) begin
        upper_first = s[SLOT_W-1:0];
      end
      if (search_slots[s]) begin
        wrapped_first = s[SLOT_W-1:0];
      end
    end
    if (|search_upper) begin
      oldest_psn = {psn_low_reg[PSN_W-1], upper_first};
    end else begin
      oldest_psn = {!psn_low_reg[PSN_W-1], wrapped_first};
    end
  end

  // After a flush the path goes on from the first PSN that link transmit
  // dropped, and PSN_LOW shows it in the next cycle. PSN_LOW never passes
  // that PSN, so it never moves back here. A flit taken in the flush cycle
  // comes with flush_psn at the next PSN, which keeps the increment off the
  // flush's way.
  always @* begin
    next_psn_next = next_psn_reg;
    if (sent_take) begin
      next_psn_next = next_psn_plus;
    end else if (flush) begin
      next_psn_next = flush_psn;
    end
    psn_low_next = (any_open || named_held_reg) ? oldest_psn : next_psn_reg;
    if (flush) begin
      psn_low_next = flush_psn;
    end
    if (restart_d2_reg) begin
      next_psn_next = {PSN_W{1'b0}};
      psn_low_next  = {PSN_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      next_psn_reg <= {PSN_W{1'b0}};
      psn_low_reg  <= {PSN_W{1'b0}};
    end else begin
      next_psn_reg <= next_psn_next;
      psn_low_reg  <= psn_low_next;
    end
  end

  // Replay timer on PSN_LOW while an entry is open. The expiry fans out to
  // every slot's closure, so we compare a cycle ahead, on the timer and limit
  // of the next cycle, and keep timer_due_reg equal to (timer_reg + 1 >=
  // limit). The timer never passes 16'hfffe, where the compare holds for any
  // limit.
  wire        timer_clear;
  wire [16:0] timer_plus_two;

  assign timer_clear = !any_open || close_all || (psn_low_reg != timer_low_reg);
  assign timer_plus_two = {1'b0, timer_reg} + 17'd2;

  always @* begin
    timer_next = timer_reg + 1'b1;
    timer_due_next = (timer_plus_two >= {1'b0, cfg_timer_limit});
    if (timer_clear) begin
      timer_next = 16'd0;
      timer_due_next = (cfg_timer_limit <= 16'd1);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg      <= 16'd0;
      timer_due_reg  <= 1'b0;
      timer_low_reg  <= {PSN_W{1'b0}};
      down_d1_reg    <= 1'b0;
      down_d2_reg    <= 1'b0;
      restart_d1_reg <= 1'b0;
      restart_d2_reg <= 1'b0;
    end else begin
      timer_reg      <= timer_next;
      timer_due_reg  <= timer_due_next;
      timer_low_reg  <= psn_low_reg;
      down_d1_reg    <= path_down;
      down_d2_reg    <= down_d1_reg;
      restart_d1_reg <= restart;
      restart_d2_reg <= restart_d1_reg;
    end
  end

  // Counter events
  reg nak_event_reg;
  reg timeout_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      nak_event_reg     <= 1'b0;
      timeout_event_reg <= 1'b0;
    end else begin
      nak_event_reg     <= |close_nak;
      timeout_event_reg <= expire;
    end
  end

  // Open entries for the status registers, a cycle behind the open bits
  reg [SLOT_W:0] open_count;
  reg [SLOT_W:0] open_count_reg;
  integer c;

  always @* begin
    open_count = {(SLOT_W + 1) {1'b0}};
    for (c = 0; c < SLOTS; c = c + 1) begin
      open_count = open_count + {{SLOT_W{1'b0}}, open_reg[c]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_count_reg <= {(SLOT_W + 1) {1'b0}};
    end else begin
      open_count_reg <= open_count;
    end
  end

  // Outputs
  assign sent_accept = sent_take;
  assign next_psn = next_psn_reg;
  assign psn_low = psn_low_reg;
  assign psn_room_replay = !window_full && !owe_ack_reg[next_slot] && !owe_mark_reg[next_slot];
  assign psn_room_new = !window_full && !window_last && !owe_ack_reg[next_slot] &&
      !owe_mark_reg[next_slot] && !owe_ack_reg[next_slot_plus] && !owe_mark_reg[next_slot_plus];
  assign window_empty = !any_open;
  assign m_entry_ack_valid = entry_ack_valid_reg;
  assign m_entry_ack_ref = entry_ack_ref_reg;
  assign m_entry_mark_valid = entry_mark_valid_reg;
  assign m_entry_mark_ref = entry_mark_ref_reg;
  assign stat_nak_received = nak_event_reg;
  assign stat_timeout = timeout_event_reg;
  assign stat_open = open_count_reg;

endmodule

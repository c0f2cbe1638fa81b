// Formal harness for the replay offers of tro_replay_buffer at 4 data entries
`include "tro_defs.vh"

module tro_replay_buffer_fair_props #(
    parameter ENTRIES        = 4,
    parameter ENTRY_W        = 2,
    parameter TIMER_LIMIT    = 6,
    parameter GRANT_WAIT_MAX = 1
) (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic path_down,
    input logic flush,
    input logic [`TRO_PSN_W-1:0] flush_psn,
    input logic start,

    // Link transmit: a new flit, a replay of this path's granted request, or
    // a replay of another path's entry
    input logic                  sent_valid,
    input logic                  sent_new,
    input logic                  grant_here,
    input logic [`TRO_REF_W-1:0] remote_ref,
    input logic                  replay_grant,

    // Data entry events from two other paths, any reference
    input logic [             1:0] event_ack_valid,
    input logic [2*`TRO_REF_W-1:0] event_ack_ref,
    input logic [             1:0] event_mark_valid,
    input logic [2*`TRO_REF_W-1:0] event_mark_ref
);

  localparam PATHS = `TRO_PATHS;
  localparam REF_W = `TRO_REF_W;
  localparam DESC_W = `TRO_DESC_W;
  localparam PASS_W = 3;
  localparam WAIT_W = 5;

  // An offer takes at most OFFER_CYCLES from its request to the next request,
  // so a marked entry waits at most OFFER_WAIT cycles
  localparam OFFER_CYCLES = GRANT_WAIT_MAX + 2;
  localparam OFFER_WAIT = 1 + OFFER_CYCLES * (ENTRIES - 1);

  logic [REF_W-1:0] s_sent_ref;
  logic m_replay_req;
  logic [REF_W-1:0] m_replay_ref;
  logic room_new;
  logic room_replay;
  logic [ENTRY_W-1:0] free_entry;
  logic [`TRO_PSN_W-1:0] next_psn;
  logic [ENTRY_W-1:0] request_entry;
  logic local_replay;
  logic taken;

  assign request_entry = m_replay_ref[`TRO_PATH_ID_W+:ENTRY_W];
  assign local_replay = replay_grant && grant_here;
  assign taken = m_replay_req && replay_grant;
  assign s_sent_ref = sent_new ? REF_W'({free_entry, 3'd0}) :
      (local_replay ? m_replay_ref : remote_ref);

  // No ACK record arrives. Marks come from timeouts, restarts and mark
  // events, and frees from ACK events.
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
      .tx_epoch          (1'b0),
      .cfg_timer_limit   (16'(TIMER_LIMIT)),
      .s_ack_valid       ({PATHS{1'b0}}),
      .s_ack_rec         ({(PATHS * `TRO_REC_W) {1'b0}}),
      .s_sent_valid      (sent_valid),
      .s_sent_new        (sent_new),
      .s_sent_ref        (s_sent_ref),
      .s_sent_desc       ({DESC_W{1'b0}}),
      .next_psn          (next_psn),
      .psn_low           (),
      .free_entry        (free_entry),
      .s_copy_valid      (1'b0),
      .s_copy_entry      ({ENTRY_W{1'b0}}),
      .s_copy_beat       ({`TRO_BEAT_IDX_W{1'b0}}),
      .s_copy_data       ({`TRO_BEAT_W{1'b0}}),
      .s_rd_req          (1'b0),
      .s_rd_entry        ({ENTRY_W{1'b0}}),
      .s_rd_grant        (),
      .s_rd_valid        (),
      .s_rd_data         (),
      .m_entry_ack_valid (),
      .m_entry_ack_ref   (),
      .s_entry_ack_valid ({{(PATHS - 2) {1'b0}}, event_ack_valid}),
      .s_entry_ack_ref   ({{((PATHS - 2) * REF_W) {1'b0}}, event_ack_ref}),
      .m_entry_mark_valid(),
      .m_entry_mark_ref  (),
      .s_entry_mark_valid({{(PATHS - 2) {1'b0}}, event_mark_valid}),
      .s_entry_mark_ref  ({{((PATHS - 2) * REF_W) {1'b0}}, event_mark_ref}),
      .m_replay_req      (m_replay_req),
      .m_replay_ref      (m_replay_ref),
      .m_replay_desc     (),
      .m_replay_grant    (replay_grant),
      .m_free_valid      (),
      .m_free_desc       (),
      .room_new          (room_new),
      .room_replay       (room_replay),
      .window_empty      (),
      .entries_free      (),
      .stat_nak_received (),
      .stat_timeout      (),
      .stat_replay       (),
      .stat_flush_freed  (),
      .stat_data_used    (),
      .stat_psn_open     ()
  );

  // Only the harness's first cycle marker has an initial value. It forces a
  // reset in that cycle.
  logic first_cycle_reg = 1'b1;

  always @(posedge clk) begin
    first_cycle_reg <= 1'b0;
  end

  // The buffer's marks, which the bound counts from
  logic [ENTRIES-1:0] marked;
  logic [ENTRIES-1:0] waiting;

  assign marked = u_buffer.marked_reg;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      waiting[entry] = marked[entry] && !(m_replay_req && (request_entry == ENTRY_W'(entry)));
    end
  end

  // Offers of other entries taken, and cycles, while an entry waits
  logic [ENTRIES-1:0][PASS_W-1:0] passed_reg;
  logic [ENTRIES-1:0][WAIT_W-1:0] wait_reg;
  logic [1:0] grant_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      passed_reg <= '0;
      wait_reg <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!waiting[entry]) begin
          passed_reg[entry] <= '0;
          wait_reg[entry] <= '0;
        end else begin
          passed_reg[entry] <= passed_reg[entry] + PASS_W'(taken);
          wait_reg[entry] <= wait_reg[entry] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !m_replay_req || replay_grant) begin
      grant_wait_reg <= '0;
    end else begin
      grant_wait_reg <= grant_wait_reg + 1'b1;
    end
  end

  // Environment
  m_start_in_reset :
  assume property (@(posedge clk) !first_cycle_reg || !rst_n);

  m_sent_room :
  assume property (@(posedge clk) !sent_valid ||
      (!restart && !path_down && (sent_new ? room_new : room_replay)));

  m_down_restarts :
  assume property (@(posedge clk) !path_down || restart);

  m_grant_requested :
  assume property (@(posedge clk) !replay_grant || m_replay_req);

  m_grant_sent :
  assume property (@(posedge clk) !local_replay || (sent_valid && !sent_new));

  // Link transmit names the PSN of its oldest flit not on the line by the
  // end of the cycle, or the next PSN when it holds none. It holds at most
  // three flits, starts them in the order taken, at most one a cycle
  // (start), and drops them all at a flush or a restart. A flit taken in the
  // flush cycle drops nothing, so the flush PSN is then the next PSN. The
  // buffer records no flit in the two cycles after a restart, and those
  // count as not taken here.
  logic [1:0] held_reg;
  logic [1:0] held_now;
  logic [1:0] restart_seen_reg;
  logic recorded;

  assign held_now = held_reg - 2'(start && (held_reg != 2'd0));
  assign recorded = sent_valid && !restart && (restart_seen_reg == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 2'd0;
      restart_seen_reg <= 2'd0;
    end else begin
      restart_seen_reg <= {restart_seen_reg[0], restart};
      if (restart || flush) begin
        held_reg <= 2'(recorded);
      end else begin
        held_reg <= held_now + 2'(recorded);
      end
    end
  end

  m_held_three :
  assume property (@(posedge clk) !recorded || (held_now != 2'd3));

  m_flush_psn :
  assume property (@(posedge clk) !rst_n ||
      (flush_psn == next_psn - `TRO_PSN_W'(held_now)));

  m_flush_take :
  assume property (@(posedge clk) !flush || !recorded || (held_now == 2'd0));

  m_remote_replay :
  assume property (@(posedge clk) !sent_valid || sent_new || local_replay ||
      (remote_ref[`TRO_REF_PATH] != '0));

  // The bound in cycles holds while every request is granted within
  // GRANT_WAIT_MAX cycles. The bound in offers needs no such assumption.
  m_grant_fair :
  assume property (@(posedge clk) !m_replay_req || replay_grant ||
      (grant_wait_reg != 2'(GRANT_WAIT_MAX)));

  // Offers go round robin from the entry of the last offer (request_entry,
  // also while no request is shown). An entry that waits is at distance
  // 1 to ENTRIES from that entry, and every offer of another entry moves
  // the last offer closer. The two potentials below bound what is left of
  // each count and make the bounds inductive.
  logic [ENTRIES-1:0][PASS_W-1:0] distance;
  logic [ENTRIES-1:0] fair_potential_ok;
  logic [ENTRIES-1:0] wait_potential_ok;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [ENTRY_W-1:0] ahead;
      int fair_left;
      int wait_left;
      ahead = ENTRY_W'(entry) - request_entry - 1'b1;
      distance[entry] = PASS_W'(ahead) + 1'b1;
      fair_left = int'(passed_reg[entry]) + int'(distance[entry]) + (m_replay_req ? 1 : 0);
      wait_left = int'(wait_reg[entry]) + 1 + OFFER_CYCLES * (int'(distance[entry]) - 1) +
          (m_replay_req ? (GRANT_WAIT_MAX - int'(grant_wait_reg) + 1) : 0);
      fair_potential_ok[entry] = !waiting[entry] || (fair_left <= ENTRIES);
      wait_potential_ok[entry] = !waiting[entry] || (wait_left <= OFFER_WAIT);
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_fair
    a_replay_fair :
    assert property (@(posedge clk) first_cycle_reg || !rst_n ||
        (passed_reg[entry] < PASS_W'(ENTRIES)));

    a_offer_wait :
    assert property (@(posedge clk) first_cycle_reg || !rst_n ||
        (wait_reg[entry] <= WAIT_W'(OFFER_WAIT)));

    a_fair_potential :
    assert property (@(posedge clk) first_cycle_reg || !rst_n || fair_potential_ok[entry]);

    a_wait_potential :
    assert property (@(posedge clk) first_cycle_reg || !rst_n || wait_potential_ok[entry]);
  end

  // Both bounds are met exactly by an offer
  logic [ENTRIES-1:0] offer_at_fair_bound;
  logic [ENTRIES-1:0] offer_at_wait_bound;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      offer_at_fair_bound[entry] = m_replay_req && (request_entry == ENTRY_W'(entry)) &&
          marked[entry] && (passed_reg[entry] == PASS_W'(ENTRIES - 1));
      offer_at_wait_bound[entry] = m_replay_req && (request_entry == ENTRY_W'(entry)) &&
          marked[entry] && (wait_reg[entry] == WAIT_W'(OFFER_WAIT));
    end
  end

  always @(posedge clk) begin
    if (!first_cycle_reg && rst_n) begin
      c_offer_at_fair_bound : cover (|offer_at_fair_bound);
      c_offer_at_wait_bound : cover (|offer_at_wait_bound);
    end
  end

endmodule

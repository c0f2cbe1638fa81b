// Checker for tro_flit_store: handshakes, ownership, release order, credits, formal properties
// Reset is synchronous, so we qualify properties with rst_n as sampled rather
// than with disable iff, which reads the reset after the clock edge.
module tro_flit_store_chk #(
    parameter int PATHS   = 8,
    parameter int BUNDLES = 4,
    parameter int SLOTS   = 512,
    parameter int WRITERS = 9,
    parameter int WINDOW  = 256,
    parameter int ADDR_W  = $clog2(SLOTS / 2)
) (
    input logic clk,
    input logic rst_n,

    input logic [BUNDLES*2*9-1:0] cfg_reserve,

    input logic [WRITERS-1:0] s_wr_req,
    input logic [WRITERS-1:0] s_wr_grant,
    input logic [        8:0] s_wr_slot,
    input logic [WRITERS-1:0] s_commit_valid,
    input logic [WRITERS-1:0] s_commit_keep,
    input logic [WRITERS*9-1:0] s_commit_slot,
    input logic [WRITERS*17-1:0] s_commit_desc,
    input logic [WRITERS-1:0] s_commit_done,
    input logic [1:0] s_commit_outcome,
    input logic [  PATHS-1:0] s_rd_req,
    input logic [PATHS*9-1:0] s_rd_slot,
    input logic [  PATHS-1:0] s_rd_grant,
    input logic [  PATHS-1:0] s_rd_valid,
    input logic               taken_valid,
    input logic [        8:0] taken_slot,
    input logic               m_rel_valid,
    input logic               m_rel_ready,
    input logic [       17:0] m_rel,
    input logic [BUNDLES-1:0] bundle_init,
    input logic [BUNDLES-1:0] bundle_flush,
    input logic [BUNDLES*2*10-1:0] credit_count,
    input logic [BUNDLES-1:0] credit_cleared,

    // Internal state
    input logic [SLOTS*3-1:0] slot_state,
    input logic [SLOTS*3-1:0] table_state,
    input logic release_offer,
    input logic [15:0] release_mark_high,
    input logic [31:0] release_mark_low,
    input logic [15:0] discard_mark_copies,
    input logic [15:0] discard_mark_high,
    input logic [31:0] discard_mark_low,
    input logic [SLOTS-1:0] credit_reg,
    input logic write_go,
    input logic [8:0] write_slot,
    input logic [1:0] read_go,
    input logic [1:0] write_start,
    input logic [1:0] candidate_valid_reg,
    input logic [2*ADDR_W-1:0] candidate_addr_reg,
    input logic [SLOTS-1:0] candidate_hot_reg,
    input logic [17:0] read_slot,
    input logic release_drop,
    input logic release_step,
    input logic [BUNDLES*2*10-1:0] head_reg,
    input logic [BUNDLES*2*10-1:0] ahead_reg,
    input logic [BUNDLES*2*WINDOW-1:0] ahead_hot,
    input logic [BUNDLES*2-1:0] head_valid_reg,
    input logic [BUNDLES*2*9-1:0] head_slot_reg,
    input logic [BUNDLES*2*4-1:0] head_dest_reg,
    input logic [BUNDLES*2*WINDOW-1:0] win_valid_reg,
    input logic [BUNDLES*2-1:0] left_valid,
    input logic [BUNDLES*2*WINDOW*9-1:0] win_slot_reg,
    input logic [BUNDLES*2*WINDOW*4-1:0] win_dest_reg,
    input logic [BUNDLES*2-1:0] release_choice,
    input logic release_init,
    input logic [1:0] release_init_bundle,
    input logic [BUNDLES*2*10-1:0] settled_reg,
    input logic [BUNDLES*2-1:0] grant_last_reg,
    input logic [BUNDLES*2-1:0] credit_want,
    input logic [BUNDLES*2-1:0] credit_shared,
    input logic [BUNDLES*2*10-1:0] idle_limit_reg,
    input logic [BUNDLES*2*8-1:0] epoch_used_reg,
    input logic release_discard,
    input logic [8:0] release_discard_slot,
    input logic release_dropped,
    input logic sweep_go,
    input logic [8:0] sweep_slot,
    input logic [SLOTS-1:0] sweep_hot_reg,
    input logic commit_valid_reg,
    input logic [16:0] commit_desc_reg,
    input logic [WINDOW-1:0] commit_hot_reg,
    input logic [BUNDLES-1:0] credit_init_reg,
    input logic [3:0] commit_route_dest_reg,
    input logic [2*7-1:0] stage_valid_reg,
    input logic [2*7-1:0] stage_write_reg,
    input logic [2*7*4-1:0] stage_agent_reg,
    input logic [PATHS*2*6*16-1:0] rd_hit_reg
);

  localparam int STREAMS = BUNDLES * 2;
  localparam int POOL = SLOTS - WRITERS;
  localparam int WriteDeadline = 9;
  localparam int WriteRepeatLast = 7;
  localparam logic [2:0] SlotFree = 3'd0;
  localparam logic [2:0] SlotHeld = 3'd2;
  localparam logic [2:0] SlotReleased = 3'd3;
  localparam logic [2:0] SlotReading = 3'd4;
  localparam logic [2:0] SlotDiscarded = 3'd5;
  localparam logic [2:0] SlotTaken = 3'd6;

  // Writer handshakes
  a_wr_grant_one :
  assert property (@(posedge clk) rst_n |-> $onehot0(s_wr_grant))
  else $error("tro_flit_store: two write grants in one cycle");

  a_wr_grant_req :
  assert property (@(posedge clk) rst_n |-> (s_wr_grant & ~s_wr_req) == '0)
  else $error("tro_flit_store: write grant without a request");

  a_wr_slot_range :
  assert property (@(posedge clk) rst_n && (|s_wr_grant) |-> int'(s_wr_slot) < SLOTS)
  else $error("tro_flit_store: write slot %0d out of range", s_wr_slot);

  a_wr_slot_free :
  assert property (@(posedge clk) rst_n && write_go |-> slot_state[write_slot*3+:3] == SlotFree)
  else $error("tro_flit_store: slot %0d given to a write while owned", write_slot);

  a_write_grant_follows :
  assert property (@(posedge clk) rst_n && write_go |=> !rst_n || (|s_wr_grant))
  else $error("tro_flit_store: write decision without a grant");

  a_commit_done_one :
  assert property (@(posedge clk) rst_n |-> $onehot0(s_commit_done))
  else $error("tro_flit_store: two commits done in one cycle");

  a_commit_done_held :
  assert property (@(posedge clk) rst_n |-> (s_commit_done & ~s_commit_valid) == '0)
  else $error("tro_flit_store: commit done for a writer that does not hold a commit");

  for (genvar writer = 0; writer < WRITERS; writer++) begin : g_writer
    a_wr_grant_late :
    assert property (@(posedge clk) rst_n && $past(rst_n) && s_wr_grant[writer] |->
        $past(s_wr_req[writer]))
    else $error("tro_flit_store: writer %0d granted in the first cycle of its request", writer);

    a_commit_held :
    assert property (@(posedge clk) rst_n && s_commit_valid[writer] && !s_commit_done[writer]
        |=> !rst_n || s_commit_valid[writer])
    else $error("tro_flit_store: writer %0d dropped its commit before done", writer);

    a_wr_req_held :
    assert property (@(posedge clk) rst_n && s_wr_req[writer] && !s_wr_grant[writer]
        |=> !rst_n || s_wr_req[writer])
    else $error("tro_flit_store: writer %0d dropped its request before the grant", writer);

    // The writer's side of the deadline below: no request before G + 5
    a_wr_req_gap :
    assert property (@(posedge clk) rst_n && s_wr_grant[writer] |=>
        (!rst_n || !s_wr_req[writer]) [* 4])
    else $error("tro_flit_store: writer %0d asked again within four cycles of its grant", writer);

    // Write grant deadline: nine cycles after the writer's last grant for a
    // request raised by seven cycles after it, and nine cycles after the
    // request otherwise. Cycles left to the deadline cycle, counted down.
    int since_grant;
    bit waiting;
    int left_reg;
    int left;

    always_comb begin
      if (waiting) left = left_reg;
      else if (since_grant <= WriteRepeatLast) left = WriteDeadline - since_grant;
      else left = WriteDeadline;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_grant <= WriteDeadline + 1;
        waiting <= 1'b0;
        left_reg <= 0;
      end else begin
        if (s_wr_grant[writer]) since_grant <= 1;
        else if (since_grant <= WriteDeadline) since_grant <= since_grant + 1;
        waiting  <= s_wr_req[writer] && !s_wr_grant[writer];
        left_reg <= (left > 0) ? left - 1 : 0;
      end
    end

    a_wr_deadline :
    assert property (@(posedge clk) rst_n && s_wr_req[writer] && !s_wr_grant[writer] |->
        left != 0)
    else $error("tro_flit_store: writer %0d not granted by its deadline", writer);
  end

  // Reader handshakes
  a_rd_grant_req :
  assert property (@(posedge clk) rst_n |-> (s_rd_grant & ~s_rd_req) == '0)
  else $error("tro_flit_store: read grant without a request");

  for (genvar path = 0; path < PATHS; path++) begin : g_reader
    // Words due from G + 2 to G + 7, bit 0 this cycle. A reset in the middle
    // of a read ends it, so the words it owed are no longer due.
    logic [7:0] rd_due;

    always @(posedge clk) begin
      if (!rst_n) rd_due <= '0;
      else rd_due <= (rd_due >> 1) | (s_rd_grant[path] ? 8'b0111_1110 : 8'b0);
    end

    a_rd_words :
    assert property (@(posedge clk) rst_n && rd_due[0] |-> s_rd_valid[path])
    else $error("tro_flit_store: reader %0d did not get six words from G + 2", path);

    a_rd_gap :
    assert property (@(posedge clk) rst_n && s_rd_grant[path] |=> !s_rd_grant[path] [* 5])
    else $error("tro_flit_store: reader %0d granted again while its words flow", path);

    a_rd_req_held :
    assert property (@(posedge clk) rst_n && s_rd_req[path] && !s_rd_grant[path]
        |=> !rst_n || s_rd_req[path])
    else $error("tro_flit_store: reader %0d dropped its request before the grant", path);
  end

  // One start per group and cycle
  for (genvar group = 0; group < 2; group++) begin : g_group
    a_one_start :
    assert property (@(posedge clk) rst_n |-> !(read_go[group] && write_start[group]))
    else $error("tro_flit_store: read and write start in group %0d in one cycle", group);
  end

  // Release handshake. The offer is the reorder's release register, which
  // m_rel_valid shows outside the hold. An offer stays until the switch takes
  // it or an initialization of its input drops it.
  logic release_handshake;

  assign release_handshake = m_rel_valid && m_rel_ready;

  a_rel_held :
  assert property (@(posedge clk) rst_n && release_offer && !release_handshake && !release_drop
      |=> !rst_n || (release_offer && $stable(m_rel)))
  else $error("tro_flit_store: release withdrawn or changed before ready");

  a_rel_drop_input :
  assert property (@(posedge clk) rst_n && release_offer && release_init &&
      (m_rel[10:9] == release_init_bundle) |-> release_dropped)
  else $error("tro_flit_store: offer of slot %0d kept across the initialization of its input",
              m_rel[8:0]);

  a_rel_drop_only_input :
  assert property (@(posedge clk) rst_n && release_dropped |->
      release_offer && release_init && (m_rel[10:9] == release_init_bundle))
  else $error("tro_flit_store: offer of slot %0d dropped without an initialization of its input",
              m_rel[8:0]);

  // A slot on offer is still held in the table, and turns released only
  // once the switch has taken it
  a_rel_slot_held :
  assert property (@(posedge clk) rst_n && release_offer |-> slot_state[m_rel[8:0]*3+:3] == SlotHeld)
  else $error("tro_flit_store: offer of slot %0d that is not held (state %0d)", m_rel[8:0],
              slot_state[m_rel[8:0]*3+:3]);

  // A link transmit takes only released slots
  a_taken_released :
  assert property (@(posedge clk) rst_n && taken_valid |-> slot_state[taken_slot*3+:3] == SlotReleased)
  else $error("tro_flit_store: slot %0d taken while not released", $sampled(taken_slot));

  // Reads only of released or taken slots, writes only into free candidates
  for (genvar group = 0; group < 2; group++) begin : g_owner
    a_read_owned :
    assert property (@(posedge clk) rst_n && read_go[group] |->
        slot_state[read_slot[group*9+:9]*3+:3] inside {SlotReleased, SlotTaken})
    else
      $error(
          "tro_flit_store: read of slot %0d that was not released (state %0d)",
          $sampled(read_slot[group*9+:9]),
          $sampled(slot_state[read_slot[group*9+:9]*3+:3])
      );

    a_candidate_free :
    assert property (@(posedge clk) rst_n && candidate_valid_reg[group] |->
        slot_state[{candidate_addr_reg[group*ADDR_W+:ADDR_W], group[0]}*3+:3] == SlotFree)
    else $error("tro_flit_store: free-slot candidate of group %0d is owned", group);

    a_candidate_hot :
    assert property (@(posedge clk) rst_n |->
        candidate_hot_reg[group*(SLOTS/2)+:SLOTS/2] == (candidate_valid_reg[group] ?
        (SLOTS/2)'(1) << candidate_addr_reg[group*ADDR_W+:ADDR_W] : '0))
    else $error("tro_flit_store: one-hot candidate of group %0d differs from its address", group);
  end

  // Release in BSN order per bundle and VC
  logic [9:0] expect_head[STREAMS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) expect_head[stream] <= '0;
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (release_init && ((stream >> 1) == int'(release_init_bundle))) begin
          expect_head[stream] <= '0;
        end else if (release_step && release_choice[stream]) begin
          expect_head[stream] <= expect_head[stream] + 1'b1;
        end
      end
    end
  end

  // Outstanding credits per stream, the settled count and last cycle's grant
  logic [BUNDLES*2*10-1:0] outstanding_reg;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      outstanding_reg[stream*10+:10] = settled_reg[stream*10+:10] + 10'(grant_last_reg[stream]);
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    a_release_order :
    assert property (@(posedge clk) rst_n |-> head_reg[stream*10+:10] == expect_head[stream])
    else $error("tro_flit_store: stream %0d head %0d, releases give %0d", stream,
                head_reg[stream*10+:10], expect_head[stream]);

    // The head copies match the window entry at the head, and the lookahead
    // index is one past the head
    a_head_copy :
    assert property (@(posedge clk) rst_n |->
        (head_valid_reg[stream] == win_valid_reg[stream*WINDOW+
                                                  int'(head_reg[stream*10+:10]) % WINDOW]) &&
        (!head_valid_reg[stream] ||
         ((head_slot_reg[stream*9+:9] ==
           win_slot_reg[(stream*WINDOW+int'(head_reg[stream*10+:10])%WINDOW)*9+:9]) &&
          (head_dest_reg[stream*4+:4] ==
           win_dest_reg[(stream*WINDOW+int'(head_reg[stream*10+:10])%WINDOW)*4+:4]))))
    else $error("tro_flit_store: stream %0d head copy differs from its window entry", stream);

    // The entry a step left is empty until it is cleared, and it is the one
    // before the head
    a_left_empty :
    assert property (@(posedge clk) rst_n && left_valid[stream] |->
        !win_valid_reg[stream*WINDOW+(int'(head_reg[stream*10+:10])+WINDOW-1)%WINDOW])
    else $error("tro_flit_store: stream %0d left entry reads as valid", stream);

    a_ahead :
    assert property (@(posedge clk) rst_n |->
        (ahead_reg[stream*10+:10] == head_reg[stream*10+:10] + 10'd1) &&
        (ahead_hot[stream*WINDOW+:WINDOW] ==
         WINDOW'(1) << (int'(ahead_reg[stream*10+:10]) % WINDOW)))
    else $error("tro_flit_store: stream %0d lookahead %0d, head %0d", stream,
                ahead_reg[stream*10+:10], head_reg[stream*10+:10]);

    a_credit_cap :
    assert property (@(posedge clk) rst_n |-> int'(outstanding_reg[stream*10+:10]) <= WINDOW)
    else $error("tro_flit_store: stream %0d holds %0d credits over the window", stream,
                outstanding_reg[stream*10+:10]);
  end

  // Credits never beyond the slots that can back them
  int outstanding_sum;
  int orphans;

  always_comb begin
    outstanding_sum = 0;
    orphans = 0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      outstanding_sum += int'(outstanding_reg[stream*10+:10]);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!credit_reg[slot] && (slot_state[slot*3+:3] inside {SlotReleased, SlotTaken,
                                                              SlotReading, SlotDiscarded})) begin
        orphans++;
      end
    end
  end

  a_credit_slots :
  assert property (@(posedge clk) rst_n |-> outstanding_sum + orphans <= POOL)
  else $error("tro_flit_store: %0d credits and %0d orphaned slots exceed %0d slots",
              outstanding_sum, orphans, POOL);

  // Shared credits in turn: a stream that keeps asking is passed over by at
  // most one shared grant to each other stream
  int credit_passed[STREAMS];

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (!rst_n || !credit_want[stream] || credit_shared[stream]) begin
        credit_passed[stream] <= 0;
      end else begin
        credit_passed[stream] <= credit_passed[stream] + $countones(credit_shared);
      end
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_credit_turn
    a_credit_turn :
    assert property (@(posedge clk) rst_n |-> credit_passed[stream] < STREAMS)
    else $error("tro_flit_store: stream %0d passed over by %0d shared credits", stream,
                credit_passed[stream]);
  end

  a_sweep_hot :
  assert property (@(posedge clk) rst_n |->
      sweep_hot_reg == (sweep_go ? SLOTS'(1) << sweep_slot : '0))
  else $error("tro_flit_store: one-hot sweep slot differs from slot %0d", sweep_slot);

  // The credit unit's copy of the initialization pulse
  a_credit_init :
  assert property (@(posedge clk) rst_n |->
      credit_init_reg == (release_init ? BUNDLES'(1) << release_init_bundle : '0))
  else $error("tro_flit_store: credit unit's initialization differs from the pulse");

  // A zeroing shows on the credit port in the next cycle, and only after an
  // initialization input of its bundle
  logic [BUNDLES-1:0] init_open;

  always_ff @(posedge clk) begin
    for (int bundle = 0; bundle < BUNDLES; bundle++) begin
      if (!rst_n || credit_cleared[bundle]) begin
        init_open[bundle] <= 1'b0;
      end
      if (rst_n && bundle_init[bundle]) begin
        init_open[bundle] <= 1'b1;
      end
    end
  end

  for (genvar bundle = 0; bundle < BUNDLES; bundle++) begin : g_credit_cleared
    a_credit_cleared_zero :
    assert property (@(posedge clk) rst_n && credit_cleared[bundle] |=>
        credit_count[bundle*20+:20] == '0)
    else $error("tro_flit_store: bundle %0d credits %0d and %0d after their zeroing", bundle,
                $sampled(credit_count[bundle*20+:10]), $sampled(credit_count[bundle*20+10+:10]));

    a_credit_cleared_after_init :
    assert property (@(posedge clk) rst_n && credit_cleared[bundle] |-> init_open[bundle])
    else $error("tro_flit_store: bundle %0d credits zeroed with no initialization", bundle);

    // The idle limits and epoch counts start again with the zeroing, so
    // flits stored before it lend nothing after it
    a_credit_idle_restart :
    assert property (@(posedge clk) rst_n && credit_cleared[bundle] |=>
        idle_limit_reg[bundle*20+:20] == {2{10'd16}} && epoch_used_reg[bundle*16+:16] == '0)
    else $error("tro_flit_store: bundle %0d idle limits %0d and %0d, epoch counts %0d and %0d after the zeroing",
                bundle, $sampled(idle_limit_reg[bundle*20+:10]),
                $sampled(idle_limit_reg[bundle*20+10+:10]), $sampled(epoch_used_reg[bundle*16+:8]),
                $sampled(epoch_used_reg[bundle*16+8+:8]));
  end

  // The commit's one-hot window entry matches its BSN
  a_commit_hot :
  assert property (@(posedge clk) rst_n && commit_valid_reg |->
      commit_hot_reg == WINDOW'(1) << (int'(commit_desc_reg[12:3]) % WINDOW))
  else $error("tro_flit_store: one-hot window entry differs from BSN %0d", commit_desc_reg[12:3]);

  // A read start is marked in the slot table a cycle after its grant, so no
  // pulse may discard the slot in that cycle
  a_pulse_after_read :
  assert property (@(posedge clk) rst_n && $past(rst_n) && release_drop |-> !$past(|read_go))
  else $error("tro_flit_store: initialization or timeout pulse right after a read start");

  // Release and discard marks of the last cycle, as the checker sees them
  logic release_mark_valid;
  logic [8:0] release_mark_slot;
  logic discard_mark_valid;
  logic [8:0] discard_mark_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_mark_valid <= 1'b0;
      release_mark_slot  <= '0;
      discard_mark_valid <= 1'b0;
      discard_mark_slot  <= '0;
    end else begin
      release_mark_valid <= m_rel_valid && m_rel_ready;
      release_mark_slot  <= m_rel[8:0];
      discard_mark_valid <= release_discard;
      discard_mark_slot  <= release_discard_slot;
    end
  end

  // The store decodes the mark a cycle ahead into one-hot halves
  a_release_mark_decode :
  assert property (@(posedge clk) rst_n |->
      release_mark_high == (release_mark_valid ? 16'(1) << release_mark_slot[8:5] : 16'(0)) &&
      release_mark_low == 32'(1) << release_mark_slot[4:0])
  else $error("tro_flit_store: release mark halves %h and %h differ from slot %0d, valid %0b",
              $sampled(release_mark_high), $sampled(release_mark_low),
              $sampled(release_mark_slot), $sampled(release_mark_valid));

  a_discard_mark_decode :
  assert property (@(posedge clk) rst_n |->
      discard_mark_copies == {16{discard_mark_valid}} &&
      discard_mark_high == 16'(1) << discard_mark_slot[8:5] &&
      discard_mark_low == 32'(1) << discard_mark_slot[4:0])
  else $error("tro_flit_store: discard mark copies %h and halves %h and %h differ from slot %0d, valid %0b",
              $sampled(discard_mark_copies), $sampled(discard_mark_high),
              $sampled(discard_mark_low), $sampled(discard_mark_slot),
              $sampled(discard_mark_valid));

  // The route lookup's copy of the commit destination
  a_commit_route_dest :
  assert property (@(posedge clk) rst_n |-> commit_route_dest_reg == commit_desc_reg[16:13])
  else $error("tro_flit_store: route copy %0d of commit destination %0d",
              $sampled(commit_route_dest_reg), $sampled(commit_desc_reg[16:13]));

  // Read hits, decoded a stage ahead and copied per 32 data bits, against
  // the stages that read the banks' words last cycle
  logic [PATHS*2*6*16-1:0] rd_hit_expect;
  logic [PATHS-1:0] rd_valid_expect;

  always_comb begin
    rd_valid_expect = '0;
    for (int path = 0; path < PATHS; path++) begin
      for (int group = 0; group < 2; group++) begin
        for (int beat = 0; beat < 6; beat++) begin
          automatic int stage = group * 7 + beat + 1;
          automatic logic hit = stage_valid_reg[stage] && !stage_write_reg[stage] &&
              (int'(stage_agent_reg[stage*4+:4]) == path);
          rd_hit_expect[((path*2+group)*6+beat)*16+:16] = {16{hit}};
          rd_valid_expect[path] = rd_valid_expect[path] || hit;
        end
      end
    end
  end

  a_rd_hit_copies :
  assert property (@(posedge clk) rst_n |-> rd_hit_reg == rd_hit_expect)
  else $error("tro_flit_store: read hit copies differ from the bank stages");

  a_rd_valid_hits :
  assert property (@(posedge clk) rst_n |-> s_rd_valid == rd_valid_expect)
  else $error("tro_flit_store: read valid %b differs from the bank stages' %b",
              $sampled(s_rd_valid), $sampled(rd_valid_expect));

  // A handshake or an unrouted discard is marked in the slot table a cycle
  // late. The slot must still be held then, and no pulse may come in that
  // cycle, because the pulse reads the table without the pending mark.
  a_mark_held :
  assert property (@(posedge clk) rst_n && release_mark_valid |->
      table_state[release_mark_slot*3+:3] == SlotHeld)
  else $error("tro_flit_store: release mark of slot %0d that is not held", release_mark_slot);

  a_discard_mark_held :
  assert property (@(posedge clk) rst_n && discard_mark_valid |->
      table_state[discard_mark_slot*3+:3] == SlotHeld)
  else $error("tro_flit_store: discard mark of slot %0d that is not held", discard_mark_slot);

  a_mark_pulse :
  assert property (@(posedge clk) rst_n && (release_mark_valid || discard_mark_valid) |->
      !release_drop)
  else $error("tro_flit_store: initialization or timeout pulse with a release mark pending");

  // Initialization and timeout inputs still waiting for the table's pulse
  logic [BUNDLES-1:0] init_waiting_reg;
  logic [BUNDLES-1:0] flush_waiting_reg;

  always_ff @(posedge clk) begin
    for (int bundle = 0; bundle < BUNDLES; bundle++) begin
      if (!rst_n) begin
        init_waiting_reg[bundle]  <= 1'b0;
        flush_waiting_reg[bundle] <= 1'b0;
      end else begin
        if (release_drop && (int'(release_init_bundle) == bundle)) begin
          if (release_init) init_waiting_reg[bundle] <= 1'b0;
          else flush_waiting_reg[bundle] <= 1'b0;
        end
        if (bundle_init[bundle]) init_waiting_reg[bundle] <= 1'b1;
        if (bundle_flush[bundle]) flush_waiting_reg[bundle] <= 1'b1;
      end
    end
  end

  // The switch drops its queues in the input cycle, so nothing may be
  // released, discarded or handed over from then until the table's pulse
  logic input_hold;

  assign input_hold = (|bundle_init) || (|bundle_flush) || (|init_waiting_reg) ||
      (|flush_waiting_reg);

  a_release_held :
  assert property (@(posedge clk) rst_n && input_hold |-> !release_step)
  else $error("tro_flit_store: release between an initialization or timeout input and its pulse");

  a_handshake_held :
  assert property (@(posedge clk) rst_n && input_hold |-> !release_handshake)
  else
    $error(
        "tro_flit_store: slot %0d handed to the switch between an input and its pulse", m_rel[8:0]
    );

  // Outside the hold the offer is shown
  a_rel_shown :
  assert property (@(posedge clk) rst_n |-> m_rel_valid == (release_offer && !input_hold))
  else $error("tro_flit_store: release valid %0b with offer %0b and hold %0b", m_rel_valid,
              release_offer, input_hold);

  logic [SLOTS*3-1:0] marked_state;

  always_comb begin
    marked_state = table_state;
    if (discard_mark_valid) begin
      marked_state[discard_mark_slot*3+:3] = SlotFree;
    end
    if (release_mark_valid) begin
      marked_state[release_mark_slot*3+:3] = SlotReleased;
    end
  end

  a_mark_state :
  assert property (@(posedge clk) rst_n |-> slot_state == marked_state)
  else $error("tro_flit_store: slot state differs from the table and its marks");

  // The slot the sweep frees is a discarded one
  a_sweep_discarded :
  assert property (@(posedge clk) rst_n && sweep_go |-> slot_state[sweep_slot*3+:3] == SlotDiscarded)
  else $error("tro_flit_store: sweep frees slot %0d that is not discarded", sweep_slot);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !(|s_wr_grant) && !(|s_rd_grant) &&
      !(|s_commit_done) && !m_rel_valid && !(|s_rd_valid) || !$past(
      !rst_n
  ))
  else $error("tro_flit_store: transfer offered in the cycle after reset");

  // Properties of the formal proof, checked on every slot and BSN

  localparam logic [2:0] OwnerFree = 3'd0;
  localparam logic [2:0] OwnerWriter = 3'd1;
  localparam logic [2:0] OwnerWindow = 3'd2;
  localparam logic [2:0] OwnerSwitch = 3'd3;
  localparam logic [2:0] OwnerReader = 3'd4;
  localparam int ReadyWaitMax = 2;
  localparam int ReleaseBound = 4 * STREAMS;

  // Slot owners as seen from the ports. Discards at release, initialization
  // and timeout are not visible there, so we take them from the store.
  logic [2:0] owner[SLOTS];
  logic [8:0] reader_slot[PATHS];
  int reader_words[PATHS];
  int reader_left[PATHS];

  // A reader can be granted again while the last two words of its previous
  // read still arrive, so one granted read may wait behind the one in flight
  logic queued_valid[PATHS];
  logic [8:0] queued_slot[PATHS];

  // Flits held per bundle and VC, and the BSN each release carries. A release
  // shows on the port one cycle after the head moved, so the head is the count
  // of releases and discards plus a release that appears this cycle.
  bit held[STREAMS][1024];
  logic [8:0] held_slot[STREAMS][1024];
  logic [3:0] held_dest[STREAMS][1024];
  int slot_stream[SLOTS];
  logic [9:0] slot_bsn[SLOTS];
  logic [9:0] moved[STREAMS];
  logic [9:0] release_bsn_reg;
  logic last_valid;
  logic last_taken;

  logic release_new;
  logic release_taken;
  logic release_leaves;
  int release_stream;
  logic [8:0] release_slot;
  logic [9:0] release_bsn;
  logic [9:0] head[STREAMS];
  logic commit_done;
  logic [8:0] done_slot;
  logic done_keep;
  logic done_stored;
  int done_stream;
  logic [9:0] done_bsn;
  logic [3:0] done_dest;
  logic [9:0] done_distance;
  logic [1:0] done_expected;
  logic release_in_order;
  logic release_in_place;
  int discard_stream;
  logic [9:0] discard_bsn;
  logic discard_held;
  logic discard_in_order;
  logic grant_free;
  logic [2:0] grant_owner;
  logic release_owned;
  logic kept;
  int kept_slot;

  always_comb begin
    release_new = release_offer && (!last_valid || last_taken);
    release_taken = release_handshake;
    release_leaves = release_offer && (release_handshake || release_dropped);
    release_stream = int'({m_rel[10:9], m_rel[11]});
    release_slot = m_rel[8:0];
    release_bsn = release_new ? moved[release_stream] : release_bsn_reg;
    for (int stream = 0; stream < STREAMS; stream++) begin
      head[stream] = moved[stream] + 10'(release_new && (release_stream == stream));
    end

    commit_done = |s_commit_done;
    done_slot = '0;
    done_keep = 1'b0;
    done_stream = 0;
    done_bsn = '0;
    done_dest = '0;
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (s_commit_done[writer]) begin
        done_slot = s_commit_slot[writer*9+:9];
        done_keep = s_commit_keep[writer];
        done_stream = int'({s_commit_desc[writer*17+:2], s_commit_desc[writer*17+2]});
        done_bsn = s_commit_desc[writer*17+3+:10];
        done_dest = s_commit_desc[writer*17+13+:4];
      end
    end
    done_stored   = commit_done && done_keep && (s_commit_outcome == 2'd0);
    done_distance = done_bsn - head[done_stream];
    if (int'(done_distance) < WINDOW) begin
      done_expected = held[done_stream][done_bsn] ? 2'd1 : 2'd0;
    end else begin
      done_expected = done_distance[9] ? 2'd3 : 2'd2;
    end

    release_in_order = held[release_stream][release_bsn] &&
        (held_slot[release_stream][release_bsn] == release_slot) &&
        (held_dest[release_stream][release_bsn] == m_rel[17:14]);
    release_in_place = (slot_stream[release_slot] == release_stream) &&
        (slot_bsn[release_slot] == release_bsn);

    // A commit at the head can be discarded in the cycle it is classified
    if (done_stored && (done_slot == release_discard_slot)) begin
      discard_stream = done_stream;
      discard_bsn = done_bsn;
      discard_held = 1'b1;
    end else begin
      discard_stream = (slot_stream[release_discard_slot] >= 0) ?
          slot_stream[release_discard_slot] : 0;
      discard_bsn = slot_bsn[release_discard_slot];
      discard_held = (slot_stream[release_discard_slot] >= 0) &&
          held[discard_stream][discard_bsn] &&
          (held_slot[discard_stream][discard_bsn] == release_discard_slot);
    end
    discard_in_order = discard_held && (discard_bsn == head[discard_stream]);

    grant_owner = owner[s_wr_slot];
    grant_free = grant_owner == OwnerFree;
    release_owned = owner[release_slot] == OwnerWindow;

    // Held flits stay ahead of the release
    kept = 1'b1;
    kept_slot = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if ((owner[slot] == OwnerWindow) && (slot_stream[slot] >= 0) &&
          held[slot_stream[slot]][slot_bsn[slot]] &&
          (held_slot[slot_stream[slot]][slot_bsn[slot]] == 9'(slot)) &&
          !(release_offer && (release_slot == 9'(slot))) &&
          (int'(10'(slot_bsn[slot] - head[slot_stream[slot]])) >= WINDOW)) begin
        kept = 1'b0;
        kept_slot = slot;
      end
    end
  end

  // Words still to come of the read in flight, after this cycle's word
  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      reader_left[path] = reader_words[path] - int'((reader_words[path] != 0) && s_rd_valid[path]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        owner[slot] <= OwnerFree;
        slot_stream[slot] <= -1;
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        moved[stream] <= '0;
        for (int bsn = 0; bsn < 1024; bsn++) held[stream][bsn] <= 1'b0;
      end
      for (int path = 0; path < PATHS; path++) begin
        reader_words[path] <= 0;
        queued_valid[path] <= 1'b0;
      end
      last_valid <= 1'b0;
      last_taken <= 1'b0;
    end else begin
      last_valid <= release_offer;
      last_taken <= release_taken;
      release_bsn_reg <= release_bsn;

      if (|s_wr_grant) owner[s_wr_slot] <= OwnerWriter;

      if (commit_done) begin
        if (done_stored) begin
          owner[done_slot] <= OwnerWindow;
          held[done_stream][done_bsn] <= 1'b1;
          held_slot[done_stream][done_bsn] <= done_slot;
          held_dest[done_stream][done_bsn] <= done_dest;
          slot_stream[done_slot] <= done_stream;
          slot_bsn[done_slot] <= done_bsn;
        end else begin
          owner[done_slot] <= OwnerFree;
        end
      end

      // A release leaves when the switch takes it or an initialization of its
      // input drops it
      for (int stream = 0; stream < STREAMS; stream++) begin
        moved[stream] <= moved[stream] + 10'(release_new && (release_stream == stream)) +
            10'(release_discard && (discard_stream == stream));
      end
      if (release_taken) owner[release_slot] <= OwnerSwitch;
      if (release_leaves) held[release_stream][release_bsn] <= 1'b0;

      if (release_discard) begin
        owner[release_discard_slot] <= OwnerFree;
        held[discard_stream][discard_bsn] <= 1'b0;
      end

      for (int path = 0; path < PATHS; path++) begin
        reader_words[path] <= reader_left[path];
        if ((reader_words[path] == 1) && s_rd_valid[path] &&
            (owner[reader_slot[path]] == OwnerReader)) begin
          owner[reader_slot[path]] <= OwnerFree;
        end

        if (s_rd_grant[path]) begin
          if (owner[s_rd_slot[path*9+:9]] == OwnerSwitch)
            owner[s_rd_slot[path*9+:9]] <= OwnerReader;
          if (reader_left[path] == 0) begin
            reader_slot[path]  <= s_rd_slot[path*9+:9];
            reader_words[path] <= 6;
          end else begin
            queued_valid[path] <= 1'b1;
            queued_slot[path]  <= s_rd_slot[path*9+:9];
          end
        end else if (queued_valid[path] && (reader_left[path] == 0)) begin
          queued_valid[path] <= 1'b0;
          reader_slot[path]  <= queued_slot[path];
          reader_words[path] <= 6;
        end
      end

      if (sweep_go) owner[sweep_slot] <= OwnerFree;

      // Initialization restarts the bundle's BSNs and discards what it holds,
      // its offer included
      if (release_init) begin
        for (int stream = 0; stream < STREAMS; stream++) begin
          if ((stream >> 1) == int'(release_init_bundle)) begin
            moved[stream] <= '0;
            for (int bsn = 0; bsn < 1024; bsn++) held[stream][bsn] <= 1'b0;
          end
        end
      end
    end
  end

  // Cycles the head flit of each bundle and VC has waited while the switch
  // kept ready low for at most ReadyWaitMax cycles and nothing held the release
  int   ready_wait;
  int   head_wait  [STREAMS];
  logic fair;

  assign fair = !release_drop && (ready_wait < ReadyWaitMax || m_rel_ready || !m_rel_valid);

  always @(posedge clk) begin
    if (!rst_n || !m_rel_valid || m_rel_ready) begin
      ready_wait <= 0;
    end else begin
      ready_wait <= ready_wait + 1;
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (!rst_n || !fair || (release_taken && (release_stream == stream)) ||
          !((release_offer && (release_stream == stream)) ||
            held[stream][head[stream]])) begin
        head_wait[stream] <= 0;
      end else begin
        head_wait[stream] <= head_wait[stream] + 1;
      end
    end
  end

  a_grant_slot_free :
  assert property (@(posedge clk) rst_n && (|s_wr_grant) |-> grant_free)
  else
    $error(
        "tro_flit_store: slot %0d granted to a write while owned (%0d)",
        $sampled(s_wr_slot),
        $sampled(grant_owner)
    );

  a_release_stored :
  assert property (@(posedge clk) rst_n && release_offer |-> release_owned)
  else
    $error(
        "tro_flit_store: release of slot %0d that holds no stored flit (%0d)",
        release_slot,
        owner[release_slot]
    );

  // A slot is handed to the switch only while the table still holds it, never
  // after a pulse discarded it or anything freed it
  a_handshake_live :
  assert property (@(posedge clk) rst_n && release_handshake |->
      (slot_state[m_rel[8:0]*3+:3] == SlotHeld) && (owner[m_rel[8:0]] == OwnerWindow))
  else
    $error(
        "tro_flit_store: slot %0d handed to the switch in state %0d, owner %0d",
        m_rel[8:0],
        slot_state[m_rel[8:0]*3+:3],
        owner[m_rel[8:0]]
    );

  // Flits of a window older than the last initialization of their bundle. A
  // commit taken up to the initialization input is classified against the old
  // window, and a timeout is followed by an initialization, so the flits held
  // when the input comes and the commit done in the cycle after it are stale.
  logic [BUNDLES-1:0] init_last_reg;
  bit stale[SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_last_reg <= '0;
      for (int slot = 0; slot < SLOTS; slot++) stale[slot] <= 1'b0;
    end else begin
      init_last_reg <= bundle_init;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((owner[slot] == OwnerWindow) && (slot_stream[slot] >= 0) &&
            bundle_init[slot_stream[slot]>>1]) begin
          stale[slot] <= 1'b1;
        end
      end
      if (done_stored && (bundle_init[done_stream>>1] || init_last_reg[done_stream>>1])) begin
        stale[done_slot] <= 1'b1;
      end
      if (|s_wr_grant) stale[s_wr_slot] <= 1'b0;
    end
  end

  a_release_fresh :
  assert property (@(posedge clk) rst_n && m_rel_valid |-> !stale[m_rel[8:0]])
  else
    $error(
        "tro_flit_store: slot %0d of bundle %0d released from a window older than its last initialization",
        m_rel[8:0],
        m_rel[10:9]
    );

  a_commit_outcome :
  assert property (@(posedge clk) rst_n && commit_done && done_keep |->
      s_commit_outcome == done_expected)
  else
    $error(
        "tro_flit_store: stream %0d BSN %0d outcome %0d, expected %0d",
        done_stream,
        done_bsn,
        s_commit_outcome,
        done_expected
    );

  a_release_in_order :
  assert property (@(posedge clk) rst_n && release_offer |-> release_in_order)
  else
    $error(
        "tro_flit_store: release of slot %0d on stream %0d is not the flit of BSN %0d",
        release_slot,
        release_stream,
        release_bsn
    );

  a_release_unique :
  assert property (@(posedge clk) rst_n && release_offer |-> release_in_place)
  else
    $error(
        "tro_flit_store: slot %0d released in the place of stream %0d BSN %0d",
        release_slot,
        release_stream,
        release_bsn
    );

  a_discard_in_order :
  assert property (@(posedge clk) rst_n && release_discard |-> discard_in_order)
  else
    $error(
        "tro_flit_store: unrouted discard of slot %0d, stream %0d BSN %0d, head %0d",
        release_discard_slot,
        discard_stream,
        discard_bsn,
        head[discard_stream]
    );

  a_held_kept :
  assert property (@(posedge clk) rst_n |-> kept)
  else $error("tro_flit_store: held slot %0d fell behind the release", kept_slot);

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_progress
    a_release_progress :
    assert property (@(posedge clk) rst_n |-> head_wait[stream] < ReleaseBound)
    else
      $error(
          "tro_flit_store: head flit of stream %0d waited %0d cycles", stream, head_wait[stream]
      );
  end

endmodule

bind tro_flit_store tro_flit_store_chk #(
    .PATHS  (PATHS),
    .BUNDLES(BUNDLES),
    .SLOTS  (SLOTS),
    .WRITERS(WRITERS),
    .WINDOW (WINDOW)
) u_tro_flit_store_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_reserve        (cfg_reserve),
    .s_wr_req           (s_wr_req),
    .s_wr_grant         (s_wr_grant),
    .s_wr_slot          (s_wr_slot),
    .s_commit_valid     (s_commit_valid),
    .s_commit_keep      (s_commit_keep),
    .s_commit_slot      (s_commit_slot),
    .s_commit_desc      (s_commit_desc),
    .s_commit_done      (s_commit_done),
    .s_commit_outcome   (s_commit_outcome),
    .s_rd_req           (s_rd_req),
    .s_rd_slot          (s_rd_slot),
    .s_rd_grant         (s_rd_grant),
    .s_rd_valid         (s_rd_valid),
    .taken_valid        (taken_valid),
    .taken_slot         (taken_slot),
    .m_rel_valid        (m_rel_valid),
    .m_rel_ready        (m_rel_ready),
    .m_rel              (m_rel),
    .bundle_init        (bundle_init),
    .bundle_flush       (bundle_flush),
    .credit_count       (credit_count),
    .credit_cleared     (credit_cleared),
    .slot_state         (slot_state),
    .table_state        (state_reg),
    .release_offer      (release_offer),
    .release_mark_high  (release_mark_high_reg),
    .release_mark_low   (release_mark_low_reg),
    .discard_mark_copies(discard_mark_valid_reg),
    .discard_mark_high  (discard_mark_high_reg),
    .discard_mark_low   (discard_mark_low_reg),
    .credit_reg         (credit_reg),
    .write_go           (write_go),
    .write_slot         (write_slot),
    .read_go            (read_go),
    .write_start        (candidate_taken),
    .candidate_valid_reg(candidate_valid_reg),
    .candidate_addr_reg (candidate_addr_reg),
    .candidate_hot_reg  (candidate_hot_reg),
    .read_slot          (read_slot),
    .release_drop       (pulse_go),
    .release_step       (u_reorder.step),
    .head_reg           (u_reorder.head_reg),
    .ahead_reg          (u_reorder.ahead_reg),
    .ahead_hot          (u_reorder.ahead_hot),
    .head_valid_reg     (u_reorder.head_valid_reg),
    .head_slot_reg      (u_reorder.head_slot_reg),
    .head_dest_reg      (u_reorder.head_dest_reg),
    .win_valid_reg      (u_reorder.win_valid),
    .left_valid         (u_reorder.left_reg),
    .win_slot_reg       (u_reorder.win_slot_reg),
    .win_dest_reg       (u_reorder.win_dest_reg),
    .release_choice     (u_reorder.choice),
    .release_init       (pulse_go && pulse_init),
    .release_init_bundle(pulse_bundle),
    .settled_reg        (u_credit.settled_reg),
    .grant_last_reg     (u_credit.grant_last_reg),
    .credit_want        (u_credit.want_shared),
    .credit_shared      (u_credit.grant_shared),
    .idle_limit_reg     (u_credit.idle_limit_reg),
    .epoch_used_reg     (u_credit.epoch_used_reg),
    .release_discard    (u_reorder.release_discard),
    .release_discard_slot(u_reorder.release_discard_slot),
    .release_dropped    (u_reorder.drop),
    .sweep_go           (sweep_go),
    .sweep_slot         (sweep_slot),
    .sweep_hot_reg      (sweep_hot),
    .commit_valid_reg   (commit_valid_reg),
    .commit_desc_reg    (commit_desc_reg),
    .commit_hot_reg     (commit_hot_reg),
    .credit_init_reg    (credit_init_reg),
    .commit_route_dest_reg(commit_route_dest_reg),
    .stage_valid_reg    (u_banks.stage_valid_reg),
    .stage_write_reg    (u_banks.stage_write_reg),
    .stage_agent_reg    (u_banks.stage_agent_reg),
    .rd_hit_reg         (u_banks.hit_reg)
);

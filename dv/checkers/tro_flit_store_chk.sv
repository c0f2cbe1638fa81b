// Checker for tro_flit_store: port handshakes, slot ownership, release order and credits.
// Reset is synchronous, so we qualify properties with rst_n as sampled rather
// than with disable iff, which reads the reset after the clock edge.
module tro_flit_store_chk #(
    parameter int PATHS   = 8,
    parameter int BUNDLES = 4,
    parameter int SLOTS   = 512,
    parameter int WRITERS = 9,
    parameter int WINDOW  = 256
) (
    input logic clk,
    input logic rst_n,

    input logic [BUNDLES*2*9-1:0] cfg_reserve,

    input logic [WRITERS-1:0] s_wr_req,
    input logic [WRITERS-1:0] s_wr_grant,
    input logic [        8:0] s_wr_slot,
    input logic [WRITERS-1:0] s_commit_valid,
    input logic [WRITERS-1:0] s_commit_done,
    input logic [  PATHS-1:0] s_rd_req,
    input logic [  PATHS-1:0] s_rd_grant,
    input logic [  PATHS-1:0] s_rd_valid,
    input logic               m_rel_valid,
    input logic               m_rel_ready,
    input logic [       17:0] m_rel,
    input logic [BUNDLES-1:0] bundle_init,
    input logic [BUNDLES-1:0] bundle_flush,

    // Internal state
    input logic [SLOTS*3-1:0] state_reg,
    input logic [SLOTS-1:0] credit_reg,
    input logic write_go,
    input logic [8:0] write_slot,
    input logic [1:0] read_go,
    input logic [1:0] write_start,
    input logic [1:0] candidate_valid_reg,
    input logic [15:0] candidate_addr_reg,
    input logic [17:0] read_slot,
    input logic release_drop,
    input logic release_step,
    input logic [BUNDLES*2*10-1:0] head_reg,
    input logic [BUNDLES*2-1:0] release_choice,
    input logic release_init,
    input logic [1:0] release_init_bundle,
    input logic [BUNDLES*2*10-1:0] outstanding_reg
);

  localparam int STREAMS = BUNDLES * 2;
  localparam int POOL = SLOTS - WRITERS;
  localparam logic [2:0] SlotFree = 3'd0;
  localparam logic [2:0] SlotReleased = 3'd3;
  localparam logic [2:0] SlotReading = 3'd4;
  localparam logic [2:0] SlotDiscarded = 3'd5;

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
  assert property (@(posedge clk) rst_n && write_go |-> state_reg[write_slot*3+:3] == SlotFree)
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
    a_commit_held :
    assert property (@(posedge clk) rst_n && s_commit_valid[writer] && !s_commit_done[writer]
        |=> !rst_n || s_commit_valid[writer])
    else $error("tro_flit_store: writer %0d dropped its commit before done", writer);
  end

  // Reader handshakes
  a_rd_grant_req :
  assert property (@(posedge clk) rst_n |-> (s_rd_grant & ~s_rd_req) == '0)
  else $error("tro_flit_store: read grant without a request");

  for (genvar path = 0; path < PATHS; path++) begin : g_reader
    a_rd_words :
    assert property (@(posedge clk) rst_n && s_rd_grant[path] |=> ##1 s_rd_valid[path] [* 6])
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

  // Release handshake
  // A release for an output that is initialized or timed out is dropped
  a_rel_held :
  assert property (@(posedge clk) rst_n && m_rel_valid && !m_rel_ready && !release_drop
      |=> !rst_n || (m_rel_valid && $stable(m_rel)))
  else $error("tro_flit_store: release withdrawn or changed before ready");

  a_rel_slot_released :
  assert property (@(posedge clk) rst_n && m_rel_valid |-> state_reg[m_rel[8:0]*3+:3] == SlotReleased)
  else $error("tro_flit_store: release of slot %0d that is not in the released state", m_rel[8:0]);

  // Reads only of released slots, writes only into free candidates
  for (genvar group = 0; group < 2; group++) begin : g_owner
    a_read_owned :
    assert property (@(posedge clk) rst_n && read_go[group] |->
        state_reg[read_slot[group*9+:9]*3+:3] == SlotReleased)
    else $error("tro_flit_store: read of slot %0d that was not released", read_slot[group*9+:9]);

    a_candidate_free :
    assert property (@(posedge clk) rst_n && candidate_valid_reg[group] |->
        state_reg[{candidate_addr_reg[group*8+:8], group[0]}*3+:3] == SlotFree)
    else $error("tro_flit_store: free-slot candidate of group %0d is owned", group);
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

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    a_release_order :
    assert property (@(posedge clk) rst_n |-> head_reg[stream*10+:10] == expect_head[stream])
    else $error("tro_flit_store: stream %0d head %0d, releases give %0d", stream,
                head_reg[stream*10+:10], expect_head[stream]);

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
      if (!credit_reg[slot] && (state_reg[slot*3+:3] inside {SlotReleased, SlotReading,
                                                              SlotDiscarded})) begin
        orphans++;
      end
    end
  end

  a_credit_slots :
  assert property (@(posedge clk) rst_n |-> outstanding_sum + orphans <= POOL)
  else $error("tro_flit_store: %0d credits and %0d orphaned slots exceed %0d slots",
              outstanding_sum, orphans, POOL);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !(|s_wr_grant) && !(|s_rd_grant) &&
      !(|s_commit_done) && !m_rel_valid && !(|s_rd_valid) || !$past(
      !rst_n
  ))
  else $error("tro_flit_store: transfer offered in the cycle after reset");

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
    .s_commit_done      (s_commit_done),
    .s_rd_req           (s_rd_req),
    .s_rd_grant         (s_rd_grant),
    .s_rd_valid         (s_rd_valid),
    .m_rel_valid        (m_rel_valid),
    .m_rel_ready        (m_rel_ready),
    .m_rel              (m_rel),
    .bundle_init        (bundle_init),
    .bundle_flush       (bundle_flush),
    .state_reg          (state_reg),
    .credit_reg         (credit_reg),
    .write_go           (write_go),
    .write_slot         (write_slot),
    .read_go            (read_go),
    .write_start        (candidate_taken),
    .candidate_valid_reg(candidate_valid_reg),
    .candidate_addr_reg (16'(candidate_addr_reg)),
    .read_slot          (read_slot),
    .release_drop       (pulse_go),
    .release_step       (u_reorder.step),
    .head_reg           (u_reorder.head_reg),
    .release_choice     (u_reorder.choice),
    .release_init       (pulse_go && pulse_init),
    .release_init_bundle(pulse_bundle),
    .outstanding_reg    (u_credit.outstanding_reg)
);

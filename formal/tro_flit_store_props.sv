// Formal harness for tro_flit_store: slot ownership, in-order exactly-once release, bounded release
`include "tro_defs.vh"

module tro_flit_store_props #(
    parameter PATHS          = 2,
    parameter BUNDLES        = 1,
    parameter SLOTS          = 16,
    parameter WRITERS        = 3,
    parameter WINDOW         = 4,
    parameter READY_WAIT_MAX = 2,
    parameter RELEASE_BOUND  = 4 * 2 * BUNDLES
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the writers
    input logic [            WRITERS-1:0] writer_start,
    input logic [            WRITERS-1:0] writer_commit,
    input logic [            WRITERS-1:0] writer_keep,
    input logic [            WRITERS-1:0] writer_vc,
    input logic [ WRITERS*`TRO_BSN_W-1:0] writer_bsn,
    input logic [WRITERS*`TRO_NODE_W-1:0] writer_dest,

    // Free choices of the readers and the switch
    input logic [  PATHS-1:0] reader_start,
    input logic [PATHS*4-1:0] reader_pick,
    input logic               release_ready
);

  localparam SLOT_W = `TRO_SLOT_ID_W;
  localparam INDEX_W = 4;
  localparam BSN_W = `TRO_BSN_W;
  localparam NODE_W = `TRO_NODE_W;
  localparam BEATS = `TRO_STORE_BEATS;
  localparam VCS = `TRO_VCS;
  localparam ROUTE_W = `TRO_BUNDLE_ID_W + 1;

  // Slot owners as seen from the ports
  localparam logic [2:0] OWNER_FREE = 3'd0;
  localparam logic [2:0] OWNER_WRITER = 3'd1;
  localparam logic [2:0] OWNER_WINDOW = 3'd2;
  localparam logic [2:0] OWNER_SWITCH = 3'd3;
  localparam logic [2:0] OWNER_READER = 3'd4;

  // Ports of the store
  logic [BUNDLES*VCS*SLOT_W-1:0] cfg_reserve;
  logic [`TRO_NODES*ROUTE_W-1:0] cfg_route;
  logic [BUNDLES-1:0] bundle_usable;
  logic [WRITERS-1:0] s_wr_req;
  logic [WRITERS-1:0] s_wr_grant;
  logic [SLOT_W-1:0] s_wr_slot;
  logic [WRITERS-1:0] s_wr_valid;
  logic [WRITERS-1:0] s_commit_valid;
  logic [WRITERS-1:0] s_commit_keep;
  logic [WRITERS*SLOT_W-1:0] s_commit_slot;
  logic [WRITERS*`TRO_COMMIT_W-1:0] s_commit_desc;
  logic [WRITERS-1:0] s_commit_done;
  logic [`TRO_OUTCOME_W-1:0] s_commit_outcome;
  logic [PATHS-1:0] s_rd_req;
  logic [PATHS*SLOT_W-1:0] s_rd_slot;
  logic [PATHS-1:0] s_rd_grant;
  logic [PATHS-1:0] s_rd_valid;
  logic m_rel_valid;
  logic [`TRO_RELEASE_W-1:0] m_rel;

  // Every destination routes to bundle 0, which is always usable
  assign cfg_route = {`TRO_NODES{3'b100}};
  assign bundle_usable = {BUNDLES{1'b1}};
  assign cfg_reserve = {(BUNDLES * VCS) {9'd1}};

  tro_flit_store #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES),
      .SLOTS  (SLOTS),
      .WRITERS(WRITERS),
      .WINDOW (WINDOW)
  ) u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_reserve       (cfg_reserve),
      .cfg_route         (cfg_route),
      .bundle_usable     (bundle_usable),
      .bundle_init       ({BUNDLES{1'b0}}),
      .bundle_flush      ({BUNDLES{1'b0}}),
      .s_wr_req          (s_wr_req),
      .s_wr_grant        (s_wr_grant),
      .s_wr_slot         (s_wr_slot),
      .s_wr_valid        (s_wr_valid),
      .s_wr_data         ({(WRITERS * `TRO_BEAT_W) {1'b0}}),
      .s_commit_valid    (s_commit_valid),
      .s_commit_keep     (s_commit_keep),
      .s_commit_slot     (s_commit_slot),
      .s_commit_desc     (s_commit_desc),
      .s_commit_done     (s_commit_done),
      .s_commit_outcome  (s_commit_outcome),
      .s_rd_req          (s_rd_req),
      .s_rd_slot         (s_rd_slot),
      .s_rd_grant        (s_rd_grant),
      .s_rd_valid        (s_rd_valid),
      .s_rd_data         (),
      .taken_valid       (1'b0),
      .taken_slot        ({`TRO_SLOT_ID_W{1'b0}}),
      .m_rel_valid       (m_rel_valid),
      .m_rel_ready       (release_ready),
      .m_rel             (m_rel),
      .credit_count      (),
      .ev_duplicate      (),
      .ev_over_credit    (),
      .ev_unrouted       (),
      .ev_timeout_discard(),
      .ev_init_discard   ()
  );

  // The solver may start the design in any state, so only the harness's first
  // cycle marker has an initial value. It forces a reset in that cycle.
  logic first_cycle_reg = 1'b1;

  // Registers that only hold themselves start from any value and keep it,
  // which is how we let the solver pick the watched VC and BSN.
  logic watch_vc_reg;
  logic [BSN_W-1:0] watch_bsn_reg;

  always @(posedge clk) begin
    first_cycle_reg <= 1'b0;
    watch_vc_reg <= watch_vc_reg;
    watch_bsn_reg <= watch_bsn_reg;
  end

  logic [SLOTS*3-1:0] owner_reg;

  // Writers
  logic [WRITERS-1:0] writer_req_reg;
  logic [WRITERS-1:0] writer_busy_reg;
  logic [WRITERS-1:0] writer_commit_reg;
  logic [WRITERS-1:0] writer_done_reg;
  logic [WRITERS*3-1:0] writer_words_reg;
  logic [WRITERS*INDEX_W-1:0] writer_slot_reg;
  logic [WRITERS-1:0] writer_keep_reg;
  logic [WRITERS-1:0] writer_vc_reg;
  logic [WRITERS*BSN_W-1:0] writer_bsn_reg;
  logic [WRITERS*NODE_W-1:0] writer_dest_reg;

  always @(posedge clk) begin
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (!rst_n) begin
        writer_req_reg[writer] <= 1'b0;
        writer_busy_reg[writer] <= 1'b0;
        writer_commit_reg[writer] <= 1'b0;
        writer_done_reg[writer] <= 1'b0;
        writer_words_reg[writer*3+:3] <= 3'd0;
      end else if (s_wr_grant[writer]) begin
        writer_req_reg[writer] <= 1'b0;
        writer_busy_reg[writer] <= 1'b1;
        writer_words_reg[writer*3+:3] <= 3'(BEATS);
        writer_slot_reg[writer*INDEX_W+:INDEX_W] <= s_wr_slot[INDEX_W-1:0];
      end else if (writer_busy_reg[writer]) begin
        if (writer_words_reg[writer*3+:3] != 3'd0) begin
          writer_words_reg[writer*3+:3] <= writer_words_reg[writer*3+:3] - 3'd1;
        end
        if (!writer_commit_reg[writer] && !writer_done_reg[writer] && writer_commit[writer]) begin
          writer_commit_reg[writer] <= 1'b1;
          writer_keep_reg[writer] <= writer_keep[writer];
          writer_vc_reg[writer] <= writer_vc[writer];
          writer_bsn_reg[writer*BSN_W+:BSN_W] <= writer_bsn[writer*BSN_W+:BSN_W];
          writer_dest_reg[writer*NODE_W+:NODE_W] <= writer_dest[writer*NODE_W+:NODE_W];
        end
        if (s_commit_done[writer]) begin
          writer_commit_reg[writer] <= 1'b0;
          writer_done_reg[writer]   <= 1'b1;
        end
        if (writer_done_reg[writer] && (writer_words_reg[writer*3+:3] == 3'd0)) begin
          writer_busy_reg[writer] <= 1'b0;
          writer_done_reg[writer] <= 1'b0;
        end
      end else if (!writer_req_reg[writer] && writer_start[writer]) begin
        writer_req_reg[writer] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int writer = 0; writer < WRITERS; writer++) begin
      s_wr_req[writer] = writer_req_reg[writer];
      s_wr_valid[writer] = writer_words_reg[writer*3+:3] != 3'd0;
      s_commit_valid[writer] = writer_commit_reg[writer];
      s_commit_keep[writer] = writer_keep_reg[writer];
      s_commit_slot[writer*SLOT_W+:SLOT_W] = SLOT_W'(writer_slot_reg[writer*INDEX_W+:INDEX_W]);
      s_commit_desc[writer*`TRO_COMMIT_W+:`TRO_COMMIT_W] = {
        writer_dest_reg[writer*NODE_W+:NODE_W],
        writer_bsn_reg[writer*BSN_W+:BSN_W],
        writer_vc_reg[writer],
        2'b00
      };
    end
  end

  // Readers take any slot handed to the switch and hold the request until the grant
  logic [PATHS-1:0] reader_req_reg;
  logic [PATHS-1:0] reader_busy_reg;
  logic [PATHS*3-1:0] reader_words_reg;
  logic [PATHS*INDEX_W-1:0] reader_slot_reg;
  logic [PATHS-1:0] reader_take;

  always_comb begin
    for (int reader = 0; reader < PATHS; reader++) begin
      reader_take[reader] = rst_n && !reader_req_reg[reader] && !reader_busy_reg[reader] &&
          reader_start[reader] &&
          (owner_reg[reader_pick[reader*4+:4]*3+:3] == OWNER_SWITCH) &&
          !((reader == 1) && reader_take[0] && (reader_pick[3:0] == reader_pick[7:4]));
      s_rd_req[reader] = reader_req_reg[reader];
      s_rd_slot[reader*SLOT_W+:SLOT_W] = SLOT_W'(reader_slot_reg[reader*INDEX_W+:INDEX_W]);
    end
  end

  always @(posedge clk) begin
    for (int reader = 0; reader < PATHS; reader++) begin
      if (!rst_n) begin
        reader_req_reg[reader] <= 1'b0;
        reader_busy_reg[reader] <= 1'b0;
        reader_words_reg[reader*3+:3] <= 3'd0;
      end else if (reader_take[reader]) begin
        reader_req_reg[reader] <= 1'b1;
        reader_slot_reg[reader*INDEX_W+:INDEX_W] <= reader_pick[reader*4+:4];
      end else if (reader_req_reg[reader] && s_rd_grant[reader]) begin
        reader_req_reg[reader] <= 1'b0;
        reader_busy_reg[reader] <= 1'b1;
        reader_words_reg[reader*3+:3] <= 3'(BEATS);
      end else if (reader_busy_reg[reader] && s_rd_valid[reader]) begin
        reader_words_reg[reader*3+:3] <= reader_words_reg[reader*3+:3] - 3'd1;
        if (reader_words_reg[reader*3+:3] == 3'd1) reader_busy_reg[reader] <= 1'b0;
      end
    end
  end

  // Release handshakes and the BSN each one carries, counted per VC from reset
  logic release_taken;
  logic release_vc;
  logic [INDEX_W-1:0] release_slot;
  logic [VCS*BSN_W-1:0] released_reg;
  logic [BSN_W-1:0] watch_released;
  logic [BSN_W-1:0] watch_head;

  assign release_taken = m_rel_valid && release_ready;
  assign release_vc = m_rel[`TRO_RELEASE_VC];
  assign release_slot = m_rel[INDEX_W-1:0];
  assign watch_released = released_reg[watch_vc_reg*BSN_W+:BSN_W];
  assign watch_head = watch_released + BSN_W'(m_rel_valid && (release_vc == watch_vc_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      released_reg <= '0;
    end else if (release_taken) begin
      released_reg[release_vc*BSN_W+:BSN_W] <= released_reg[release_vc*BSN_W+:BSN_W] + 1'b1;
    end
  end

  // Commit outcomes
  logic commit_done;
  logic [INDEX_W-1:0] done_slot;
  logic done_keep;
  logic done_vc;
  logic [BSN_W-1:0] done_bsn;
  logic [NODE_W-1:0] done_dest;
  logic done_stored;

  always_comb begin
    commit_done = |s_commit_done;
    done_slot = '0;
    done_keep = 1'b0;
    done_vc = 1'b0;
    done_bsn = '0;
    done_dest = '0;
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (s_commit_done[writer]) begin
        done_slot = writer_slot_reg[writer*INDEX_W+:INDEX_W];
        done_keep = writer_keep_reg[writer];
        done_vc   = writer_vc_reg[writer];
        done_bsn  = writer_bsn_reg[writer*BSN_W+:BSN_W];
        done_dest = writer_dest_reg[writer*NODE_W+:NODE_W];
      end
    end
    done_stored = commit_done && done_keep && (s_commit_outcome == `TRO_OUTCOME_STORED);
  end

  // Slot owners
  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg <= '0;
    end else begin
      if (|s_wr_grant) owner_reg[s_wr_slot[INDEX_W-1:0]*3+:3] <= OWNER_WRITER;
      if (commit_done) owner_reg[done_slot*3+:3] <= done_stored ? OWNER_WINDOW : OWNER_FREE;
      if (release_taken) owner_reg[release_slot*3+:3] <= OWNER_SWITCH;
      for (int reader = 0; reader < PATHS; reader++) begin
        if (reader_take[reader]) owner_reg[reader_pick[reader*4+:4]*3+:3] <= OWNER_READER;
        if (reader_busy_reg[reader] && s_rd_valid[reader] &&
            (reader_words_reg[reader*3+:3] == 3'd1)) begin
          owner_reg[reader_slot_reg[reader*INDEX_W+:INDEX_W]*3+:3] <= OWNER_FREE;
        end
      end
    end
  end

  // Watched BSN of the watched VC
  logic watch_done;
  logic watch_stored_reg;
  logic [INDEX_W-1:0] watch_slot_reg;
  logic [NODE_W-1:0] watch_dest_reg;
  logic [BSN_W-1:0] watch_distance;
  logic [`TRO_OUTCOME_W-1:0] watch_expected;
  logic watch_release;
  logic [3:0] watch_wait_reg;

  assign watch_done = commit_done && done_keep && (done_vc == watch_vc_reg) &&
      (done_bsn == watch_bsn_reg);
  assign watch_distance = watch_bsn_reg - watch_head;
  assign watch_release = m_rel_valid && (release_vc == watch_vc_reg) &&
      (watch_released == watch_bsn_reg);

  always_comb begin
    if (watch_distance < BSN_W'(WINDOW)) begin
      watch_expected = watch_stored_reg ? `TRO_OUTCOME_DUPLICATE : `TRO_OUTCOME_STORED;
    end else if (watch_distance[BSN_W-1]) begin
      watch_expected = `TRO_OUTCOME_OLD;
    end else begin
      watch_expected = `TRO_OUTCOME_BEYOND;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_stored_reg <= 1'b0;
      watch_slot_reg   <= '0;
      watch_dest_reg   <= '0;
    end else if (watch_done && done_stored) begin
      watch_stored_reg <= 1'b1;
      watch_slot_reg   <= done_slot;
      watch_dest_reg   <= done_dest;
    end else if (watch_release && release_ready) begin
      watch_stored_reg <= 1'b0;
    end
  end

  // Cycles the watched flit has waited as the next flit of its VC
  always @(posedge clk) begin
    if (!rst_n || !watch_stored_reg || (watch_released != watch_bsn_reg) ||
        (watch_release && release_ready)) begin
      watch_wait_reg <= '0;
    end else if (watch_wait_reg != 4'hf) begin
      watch_wait_reg <= watch_wait_reg + 1'b1;
    end
  end

  // Cycles the switch has held ready low against a valid release
  logic [1:0] ready_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !m_rel_valid || release_ready) begin
      ready_wait_reg <= '0;
    end else begin
      ready_wait_reg <= ready_wait_reg + 1'b1;
    end
  end

  // Environment
  m_start_in_reset :
  assume property (@(posedge clk) !first_cycle_reg || !rst_n);

  // The switch keeps ready low for at most READY_WAIT_MAX cycles of a valid release
  m_ready_fair :
  assume property (@(posedge clk) !(m_rel_valid && !release_ready &&
      (ready_wait_reg == 2'(READY_WAIT_MAX))));

  // Ownership: a write is granted a slot that exists and that nobody owns
  a_grant_slot_range :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !(|s_wr_grant) ||
      (s_wr_slot < SLOT_W'(SLOTS)));

  a_grant_slot_free :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !(|s_wr_grant) ||
      (owner_reg[s_wr_slot[INDEX_W-1:0]*3+:3] == OWNER_FREE));

  // Only a stored flit is offered to the switch, and only once
  a_release_stored :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !m_rel_valid ||
      ((m_rel[SLOT_W-1:0] < SLOT_W'(SLOTS)) && (owner_reg[release_slot*3+:3] == OWNER_WINDOW)));

  // The watched commit is classified against the next BSN to release
  a_watch_outcome :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !watch_done ||
      (s_commit_outcome == watch_expected));

  // The release that carries the watched BSN is the stored flit, with its destination
  a_watch_order :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !watch_release ||
      (watch_stored_reg && (release_slot == watch_slot_reg) &&
       (m_rel[`TRO_RELEASE_DEST] == watch_dest_reg) && (m_rel[`TRO_RELEASE_IN_BUNDLE] == 2'd0) &&
       (m_rel[`TRO_RELEASE_OUT_BUNDLE] == 2'd0)));

  // The watched flit is not released in the place of another BSN
  a_watch_unique :
  assert property (@(posedge clk) first_cycle_reg || !rst_n ||
      !(m_rel_valid && watch_stored_reg && (release_slot == watch_slot_reg)) || watch_release);

  // The watched flit stays in its slot and ahead of the release until it is released
  a_watch_kept :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !watch_stored_reg ||
      ((owner_reg[watch_slot_reg*3+:3] == OWNER_WINDOW) &&
       (watch_release || (watch_distance < BSN_W'(WINDOW)))));

  // Once it is the next flit of its VC, the switch takes it within RELEASE_BOUND cycles
  a_watch_progress :
  assert property (@(posedge clk) first_cycle_reg || !rst_n ||
      (watch_wait_reg < 4'(RELEASE_BOUND)));

  // Reachability
  always @(posedge clk) begin
    if (!first_cycle_reg && rst_n) begin
      c_watch_duplicate : cover (watch_done && (s_commit_outcome == `TRO_OUTCOME_DUPLICATE));
      c_watch_beyond : cover (watch_done && (s_commit_outcome == `TRO_OUTCOME_BEYOND));
      c_watch_old : cover (watch_done && (s_commit_outcome == `TRO_OUTCOME_OLD));
      c_watch_out_of_order : cover (watch_done && done_stored && (watch_distance == 3'd3));
      c_watch_released : cover (watch_release && release_ready && (watch_bsn_reg == 10'd2));
      c_slot_read_back :
      cover (reader_busy_reg[1] && s_rd_valid[1] && (reader_words_reg[5:3] == 3'd1));
      c_watch_waits : cover ((watch_wait_reg == 4'd4) && watch_release && release_ready);
    end
  end

endmodule

// Formal harness for tro_flit_store: slot ownership, in-order exactly-once release, bounded release, write grant deadline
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

    // Free choices of the path manager
    input logic init_in,
    input logic flush_in,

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
  localparam logic [2:0] OWNER_DROPPED = 3'd5;

  // Write grant deadline of the interface specification: nine cycles after
  // the writer's previous grant when it asks again by seven cycles after that
  // grant, and nine cycles after the request otherwise
  localparam logic [3:0] WRITE_DEADLINE = 4'd9;
  localparam logic [3:0] WRITE_REPEAT_LAST = 4'd7;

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
  logic taken_valid;
  logic [SLOT_W-1:0] taken_slot;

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
      .bundle_init       ({BUNDLES{init_in}}),
      .bundle_flush      ({BUNDLES{flush_in}}),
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
      .taken_valid       (taken_valid),
      .taken_slot        (taken_slot),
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

  // Initialization and timeout inputs. A timeout of the bundle is followed by
  // its initialization in the next cycle.
  logic init_last_reg;
  logic flush_last_reg;

  logic init_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_last_reg  <= 1'b0;
      flush_last_reg <= 1'b0;
      init_seen_reg  <= 1'b0;
    end else begin
      init_last_reg  <= init_in;
      flush_last_reg <= flush_in;
      init_seen_reg  <= init_seen_reg || init_in;
    end
  end

  // Writers. A writer holds its request until the grant G, writes six words
  // from G + 1, and may ask again from G + 5 once its commit is done.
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
      end else begin
        if (writer_words_reg[writer*3+:3] != 3'd0) begin
          writer_words_reg[writer*3+:3] <= writer_words_reg[writer*3+:3] - 3'd1;
        end
        if (writer_busy_reg[writer] && !writer_commit_reg[writer] && !writer_done_reg[writer] &&
            writer_commit[writer]) begin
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

        // Word 4 is on the bus in G + 5 when three words are left in G + 4
        if (!writer_req_reg[writer] && writer_start[writer] &&
            (!writer_busy_reg[writer] ||
             (writer_done_reg[writer] && (writer_words_reg[writer*3+:3] <= 3'd3)))) begin
          writer_req_reg[writer] <= 1'b1;
        end

        if (s_wr_grant[writer]) begin
          writer_req_reg[writer] <= 1'b0;
          writer_busy_reg[writer] <= 1'b1;
          writer_done_reg[writer] <= 1'b0;
          writer_words_reg[writer*3+:3] <= 3'(BEATS);
          writer_slot_reg[writer*INDEX_W+:INDEX_W] <= s_wr_slot[INDEX_W-1:0];
        end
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

  // Readers take any slot handed to the switch and hold the request until the
  // grant. The multipath scheduler hands out one flit a cycle, and none in the
  // cycle of an initialization or timeout input, and the store sees each take.
  logic [PATHS-1:0] reader_req_reg;
  logic [PATHS-1:0] reader_busy_reg;
  logic [PATHS*3-1:0] reader_words_reg;
  logic [PATHS*INDEX_W-1:0] reader_slot_reg;
  logic [PATHS-1:0] reader_take;

  always_comb begin
    for (int reader = 0; reader < PATHS; reader++) begin
      reader_take[reader] = rst_n && !init_in && !flush_in && !reader_req_reg[reader] &&
          !reader_busy_reg[reader] && reader_start[reader] &&
          (owner_reg[reader_pick[reader*4+:4]*3+:3] == OWNER_SWITCH) &&
          !((reader == 1) && reader_take[0]);
      s_rd_req[reader] = reader_req_reg[reader];
      s_rd_slot[reader*SLOT_W+:SLOT_W] = SLOT_W'(reader_slot_reg[reader*INDEX_W+:INDEX_W]);
    end
    taken_valid = |reader_take;
    taken_slot  = SLOT_W'(reader_take[0] ? reader_pick[3:0] : reader_pick[7:4]);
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
  logic release_offer;

  // The head has moved past an offer that the release hold keeps off the port
  assign release_offer = u_store.release_offer;

  assign release_taken = m_rel_valid && release_ready;
  assign release_vc = m_rel[`TRO_RELEASE_VC];
  assign release_slot = m_rel[INDEX_W-1:0];
  assign watch_released = released_reg[watch_vc_reg*BSN_W+:BSN_W];
  assign watch_head = watch_released + BSN_W'(release_offer && (release_vc == watch_vc_reg));

  // A commit taken in the cycle of an initialization input is still classified
  // against the old window in the next cycle, and no commit is taken after it
  // until the table's pulse, so the count restarts at the end of that next cycle
  always @(posedge clk) begin
    if (!rst_n || init_last_reg) begin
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

  // Slot owners. The switch drops its queues in the cycle of an initialization
  // or timeout input, and the flits of the bundle's windows, the offer
  // included, belong to the old numbering once the commits taken up to the
  // initialization input have been classified. A dropped slot is the store's
  // to free, so a grant may take it, but it must never reach the switch.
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
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((init_in || flush_in) && (owner_reg[slot*3+:3] == OWNER_SWITCH)) begin
          owner_reg[slot*3+:3] <= OWNER_DROPPED;
        end
        if (init_last_reg && ((owner_reg[slot*3+:3] == OWNER_WINDOW) ||
                              (done_stored && (done_slot == INDEX_W'(slot))))) begin
          owner_reg[slot*3+:3] <= OWNER_DROPPED;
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
  logic watch_offered;
  logic [3:0] watch_wait_reg;

  assign watch_done = commit_done && done_keep && (done_vc == watch_vc_reg) &&
      (done_bsn == watch_bsn_reg);
  assign watch_distance = watch_bsn_reg - watch_head;
  assign watch_release = m_rel_valid && (release_vc == watch_vc_reg) &&
      (watch_released == watch_bsn_reg);
  assign watch_offered = release_offer && (release_vc == watch_vc_reg) &&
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
    if (!rst_n || init_last_reg) begin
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

  // Cycles the watched flit has waited as the next flit of its VC. An
  // initialization, or a timeout and the initialization that follows it, holds
  // the release for up to three cycles and then drops the flit, so those
  // cycles do not count.
  always @(posedge clk) begin
    if (!rst_n || !watch_stored_reg || (watch_released != watch_bsn_reg) ||
        (watch_release && release_ready) || init_in || flush_in || init_last_reg ||
        flush_last_reg) begin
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

  // Write grant deadlines, as cycles left to the deadline cycle. A request
  // that starts within seven cycles of the writer's last grant is due nine
  // cycles after that grant, and any other nine cycles after it starts.
  logic [WRITERS*4-1:0] since_grant_reg;
  logic [WRITERS-1:0] write_waiting_reg;
  logic [WRITERS*4-1:0] write_left_reg;
  logic [WRITERS*4-1:0] write_left;
  logic [WRITERS-1:0] write_late;

  always_comb begin
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (write_waiting_reg[writer]) begin
        write_left[writer*4+:4] = write_left_reg[writer*4+:4];
      end else if (since_grant_reg[writer*4+:4] <= WRITE_REPEAT_LAST) begin
        write_left[writer*4+:4] = WRITE_DEADLINE - since_grant_reg[writer*4+:4];
      end else begin
        write_left[writer*4+:4] = WRITE_DEADLINE;
      end
      write_late[writer] = s_wr_req[writer] && !s_wr_grant[writer] &&
          (write_left[writer*4+:4] == 4'd0);
    end
  end

  always @(posedge clk) begin
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (!rst_n) begin
        since_grant_reg[writer*4+:4] <= 4'hf;
        write_waiting_reg[writer] <= 1'b0;
        write_left_reg[writer*4+:4] <= 4'd0;
      end else begin
        if (s_wr_grant[writer]) begin
          since_grant_reg[writer*4+:4] <= 4'd1;
        end else if (since_grant_reg[writer*4+:4] != 4'hf) begin
          since_grant_reg[writer*4+:4] <= since_grant_reg[writer*4+:4] + 4'd1;
        end
        write_waiting_reg[writer] <= s_wr_req[writer] && !s_wr_grant[writer];
        if (write_left[writer*4+:4] != 4'd0) begin
          write_left_reg[writer*4+:4] <= write_left[writer*4+:4] - 4'd1;
        end else begin
          write_left_reg[writer*4+:4] <= 4'd0;
        end
      end
    end
  end

  // Slot states of the store's table, read for the release
  logic [SLOTS*3-1:0] table_state;

  assign table_state = u_store.state_reg;

  // Environment
  m_start_in_reset :
  assume property (@(posedge clk) !first_cycle_reg || !rst_n);

  // The switch keeps ready low for at most READY_WAIT_MAX cycles of a valid release
  m_ready_fair :
  assume property (@(posedge clk) !(m_rel_valid && !release_ready &&
      (ready_wait_reg == 2'(READY_WAIT_MAX))));

  // A bundle timeout is followed by the bundle's initialization
  m_flush_then_init :
  assume property (@(posedge clk) first_cycle_reg || !rst_n || !flush_last_reg || init_in);

  // Ownership: a write is granted a slot that exists and that nobody owns
  a_grant_slot_range :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !(|s_wr_grant) ||
      (s_wr_slot < SLOT_W'(SLOTS)));

  a_grant_slot_free :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !(|s_wr_grant) ||
      (owner_reg[s_wr_slot[INDEX_W-1:0]*3+:3] == OWNER_FREE) ||
      (owner_reg[s_wr_slot[INDEX_W-1:0]*3+:3] == OWNER_DROPPED));

  // Every writer is granted by its deadline
  a_write_deadline :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !(|write_late));

  // Only a stored flit is offered to the switch, and only once
  a_release_stored :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !m_rel_valid ||
      ((m_rel[SLOT_W-1:0] < SLOT_W'(SLOTS)) && (owner_reg[release_slot*3+:3] == OWNER_WINDOW)));

  // The offered slot is still held in the table, so nothing has freed it
  a_release_held :
  assert property (@(posedge clk) first_cycle_reg || !rst_n || !m_rel_valid ||
      (table_state[m_rel[SLOT_W-1:0]*3+:3] == 3'd2));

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
       (watch_offered || (watch_distance < BSN_W'(WINDOW)))));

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
      c_init_drops_offer : cover (init_in && u_store.u_reorder.rel_valid_reg && !release_ready);
      c_flush_then_init : cover (init_in && flush_last_reg && u_store.u_reorder.rel_valid_reg);
      c_release_after_init : cover (release_taken && init_seen_reg && !init_in && !init_last_reg);
    end
  end

endmodule

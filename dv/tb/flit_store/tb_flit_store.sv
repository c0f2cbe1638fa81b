// Testbench of tro_flit_store against a reference model of its classification, release and credits
`include "tro_defs.vh"
`include "tro_bench.svh"

module tb_flit_store;
  import flit_store_pkg::*;

  localparam int Paths = 8;
  localparam int Bundles = 4;
  localparam int Slots = 512;
  localparam int Writers = 9;
  localparam int Window = 256;
  localparam int Streams = Bundles * 2;
  localparam int Pool = Slots - Writers;
  localparam int IdleBase = 16;
  localparam int IdleBundle = 2;
  localparam int WatchdogCycles = 120000;
  localparam int WideStream = 2;
  localparam int AmountW = `TRO_EVENT_AMOUNT_W;

  localparam logic [1:0] Stored = 2'd0;
  localparam logic [1:0] Duplicate = 2'd1;
  localparam logic [1:0] Beyond = 2'd2;
  localparam logic [1:0] Old = 2'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int passed = 0;
  int failed = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports of the store
  logic [Bundles*2*9-1:0] cfg_reserve;
  logic [16*3-1:0] cfg_route;
  logic [Bundles-1:0] bundle_usable;
  logic [Bundles-1:0] bundle_init = '0;
  logic [Bundles-1:0] bundle_flush = '0;
  logic [Writers-1:0] s_wr_req;
  logic [Writers-1:0] s_wr_grant;
  logic [8:0] s_wr_slot;
  logic [Writers-1:0] s_wr_valid;
  logic [Writers*512-1:0] s_wr_data;
  logic [Writers-1:0] s_commit_valid;
  logic [Writers-1:0] s_commit_keep;
  logic [Writers*9-1:0] s_commit_slot;
  logic [Writers*17-1:0] s_commit_desc;
  logic [Writers-1:0] s_commit_done;
  logic [1:0] s_commit_outcome;
  logic [Paths-1:0] s_rd_req;
  logic [Paths*9-1:0] s_rd_slot;
  logic [Paths-1:0] s_rd_grant;
  logic [Paths-1:0] s_rd_valid;
  logic [Paths*512-1:0] s_rd_data;
  logic taken_valid = 1'b0;
  logic [8:0] taken_slot = '0;
  logic m_rel_valid;
  logic m_rel_ready = 1'b1;
  logic [17:0] m_rel;
  logic [Bundles*2*10-1:0] credit_count;
  logic [Bundles-1:0] credit_cleared;
  logic [Bundles*AmountW-1:0] ev_duplicate;
  logic [Bundles*AmountW-1:0] ev_over_credit;
  logic [Bundles*AmountW-1:0] ev_unrouted;
  logic [Bundles*AmountW-1:0] ev_timeout_discard;
  logic [Bundles*AmountW-1:0] ev_init_discard;

  tro_flit_store u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_reserve       (cfg_reserve),
      .cfg_route         (cfg_route),
      .bundle_usable     (bundle_usable),
      .bundle_init       (bundle_init),
      .bundle_flush      (bundle_flush),
      .s_wr_req          (s_wr_req),
      .s_wr_grant        (s_wr_grant),
      .s_wr_slot         (s_wr_slot),
      .s_wr_valid        (s_wr_valid),
      .s_wr_data         (s_wr_data),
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
      .s_rd_data         (s_rd_data),
      .taken_valid       (taken_valid),
      .taken_slot        (taken_slot),
      .m_rel_valid       (m_rel_valid),
      .m_rel_ready       (m_rel_ready),
      .m_rel             (m_rel),
      .credit_count      (credit_count),
      .credit_cleared    (credit_cleared),
      .ev_duplicate      (ev_duplicate),
      .ev_over_credit    (ev_over_credit),
      .ev_unrouted       (ev_unrouted),
      .ev_timeout_discard(ev_timeout_discard),
      .ev_init_discard   (ev_init_discard)
  );

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("flit_store: %s at cycle %0d", what, cycle);
    end
  endtask

  // Flits as the partner sends them
  typedef struct {
    int id;
    int stream;
    int bsn;
    int dest;
    bit keep;
    int delay;
    int gate;
  } flit_t;

  // Flits released and waiting for a reader
  typedef struct {
    int slot;
    int id;
    int stream;
    int out;
    int epoch;
  } read_t;

  flit_t writer_queue[Writers][$];
  read_t reader_queue[Paths][$];
  read_t parked[$];
  int writer_busy[Writers];
  int reader_busy[Paths];
  int reader_delay_max = 12;
  bit park_group1 = 1'b0;
  bit [Bundles-1:0] park_out = '0;

  // Reference model state per bundle and VC
  bit stored[Streams][1024];
  int stored_id[Streams][1024];
  int stored_slot[Streams][1024];
  int stored_dest[Streams][1024];
  int release_next[Streams];
  int next_bsn[Streams];
  int epoch[Streams];
  int returned[Streams];
  int recent_bsn[Streams][$];
  int recent_id[Streams][$];
  int recent_dest[Streams][$];
  int next_id = 1;
  int stream3_sent = 0;

  // Expected and seen counter events per bundle
  int expect_duplicate[Bundles];
  int expect_over[Bundles];
  int expect_unrouted[Bundles];
  int expect_init[Bundles];
  int expect_timeout[Bundles];
  int seen_duplicate[Bundles];
  int seen_over[Bundles];
  int seen_unrouted[Bundles];
  int seen_init[Bundles];
  int seen_timeout[Bundles];

  // Route table of the bench: destination n goes to bundle n mod 4, 15 has no route
  function automatic bit route_valid(input int dest);
    return cfg_route[dest*3+2] && bundle_usable[cfg_route[dest*3+:2]];
  endfunction

  function automatic int route_bundle(input int dest);
    return int'(cfg_route[dest*3+:2]);
  endfunction

  function automatic logic [16:0] commit_desc(input flit_t flit);
    logic [16:0] desc;
    desc[1:0] = 2'(flit.stream >> 1);
    desc[2] = flit.stream[0];
    desc[12:3] = 10'(flit.bsn);
    desc[16:13] = 4'(flit.dest);
    return desc;
  endfunction

  function automatic logic [1:0] classify(input int bsn, input int head, input bit full);
    int distance;
    distance = (bsn - head) & 1023;
    if (distance < Window) return full ? Duplicate : Stored;
    if (distance < 512) return Beyond;
    return Old;
  endfunction

  // Outcome and distance from the next release of every kept commit, and a
  // stored flit whose BSN lies past the wrap of the window's head
  covergroup commit_cg with function sample (logic [1:0] outcome, int distance, bit wrapped);
    outcome_cp: coverpoint outcome {
      bins stored = {Stored};
      bins duplicate = {Duplicate};
      bins beyond_credit = {Beyond};
      bins old_duplicate = {Old};
    }
    distance_cp: coverpoint distance {
      bins d_0 = {0};
      bins d_255 = {255};
      bins d_256 = {256};
      bins d_511 = {511};
      bins d_512 = {512};
      bins d_1023 = {1023};
    }
    wrap_cp: coverpoint wrapped {bins window_wrap = {1'b1};}
  endgroup

  commit_cg commit_coverage = new();

  // Commit outcome against the model. Where a release meets the commit the head
  // may already have moved past stored flits, so every head from the next one
  // to release up to the first gap is accepted.
  task automatic model_commit(input flit_t flit, input int slot, input logic [1:0] outcome);
    int stream;
    int bundle;
    int bsn;
    int frontier;
    bit allowed;
    stream = flit.stream;
    bundle = stream >> 1;
    bsn = flit.bsn & 1023;
    if (!flit.keep) return;
    commit_coverage.sample(outcome, (bsn - release_next[stream]) & 1023,
                           outcome == Stored && bsn < (release_next[stream] & 1023));
    frontier = release_next[stream];
    while (stored[stream][frontier&1023] && frontier < release_next[stream] + Window) begin
      frontier++;
    end
    allowed = 1'b0;
    for (int head = release_next[stream]; head <= frontier; head++) begin
      if (classify(bsn, head & 1023, stored[stream][bsn]) == outcome) allowed = 1'b1;
    end
    check(allowed, $sformatf("stream %0d BSN %0d outcome %0d, next release %0d", stream, bsn,
                             outcome, release_next[stream]));
    case (outcome)
      Stored: begin
        check(!stored[stream][bsn], $sformatf("stream %0d BSN %0d stored twice", stream, bsn));
        stored[stream][bsn] = 1'b1;
        stored_id[stream][bsn] = flit.id;
        stored_slot[stream][bsn] = slot;
        stored_dest[stream][bsn] = flit.dest;
      end
      Duplicate, Old: expect_duplicate[bundle]++;
      default: expect_over[bundle]++;
    endcase
  endtask

  // Unrouted head flits leave the store without a release
  task automatic drop_unrouted(input int stream);
    int bsn;
    bsn = release_next[stream] & 1023;
    while (stored[stream][bsn] && !route_valid(stored_dest[stream][bsn])) begin
      stored[stream][bsn] = 1'b0;
      expect_unrouted[stream>>1]++;
      returned[stream]++;
      release_next[stream]++;
      bsn = release_next[stream] & 1023;
    end
  endtask

  task automatic dispatch(input read_t entry);
    int reader;
    if ((park_group1 && entry.slot[0]) || park_out[entry.out]) begin
      parked.push_back(entry);
    end else begin
      reader = $urandom_range(0, Paths - 1);
      reader_queue[reader].push_back(entry);
    end
  endtask

  // Releases, checked after the commits of the same cycle
  int release_cycle = -1;
  int release_slot = -1;
  int release_at[Streams][1024];
  int commit_done_at[Streams][1024];

  // Releases already offered when an initialization or timeout input came,
  // which still leave with their old BSN, and those for the bundle itself,
  // which must be dropped
  read_t stale_offers[$];
  read_t dropped_offers[$];

  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (rst_n && m_rel_valid && m_rel_ready) begin
        int stream;
        int bsn;
        read_t entry;
        stream = int'({m_rel[10:9], m_rel[11]});
        if (stale_offers.size() != 0 && int'(m_rel[8:0]) == stale_offers[0].slot) begin
          entry = stale_offers.pop_front();
          check(stream == entry.stream && int'(m_rel[13:12]) == entry.out, $sformatf(
                "offered release of slot %0d left as stream %0d output %0d, offered as %0d and %0d",
                entry.slot, stream, m_rel[13:12], entry.stream, entry.out));
          dispatch(entry);
        end else begin
          drop_unrouted(stream);
          bsn = release_next[stream] & 1023;
          if (int'(m_rel[8:0]) == release_slot && release_cycle < 0) release_cycle = cycle;
          if (stored[stream][bsn] && stored_slot[stream][bsn] == int'(m_rel[8:0]) &&
              stored_dest[stream][bsn] == int'(m_rel[17:14]) &&
              route_bundle(stored_dest[stream][bsn]) == int'(m_rel[13:12])) begin
            passed++;
            entry.slot = int'(m_rel[8:0]);
            entry.id = stored_id[stream][bsn];
            entry.stream = stream;
            entry.out = int'(m_rel[13:12]);
            entry.epoch = epoch[stream];
            stored[stream][bsn] = 1'b0;
            release_at[stream][bsn] = cycle;
            release_next[stream]++;
            dispatch(entry);
          end else if (dropped_offers.size() != 0 && int'(m_rel[8:0]) == dropped_offers[0].slot) begin
            check(1'b0, $sformatf(
                  "slot %0d of stream %0d, on offer to output %0d when that bundle was initialized or timed out, was released after the input",
                  m_rel[8:0], stream, m_rel[13:12]));
            void'(dropped_offers.pop_front());
          end else begin
            check(1'b0, $sformatf("release of slot %0d on stream %0d, expected BSN %0d (stored %0b slot %0d)",
                                  m_rel[8:0], stream, bsn, stored[stream][bsn],
                                  stored_slot[stream][bsn]));
          end
        end
      end
    end
  end

  // The store holds its release in the cycle of an initialization or timeout input
  always @(negedge clk) begin
    #1;
    if (rst_n && ((|bundle_init) || (|bundle_flush)) && m_rel_valid && m_rel_ready) begin
      check(1'b0, $sformatf(
            "release of slot %0d (bundle %0d VC %0d to output %0d) in the cycle of an input (initialization %b, timeout %b)",
            m_rel[8:0], m_rel[10:9], m_rel[11], m_rel[13:12], bundle_init, bundle_flush));
    end
  end

  // Counter events
  always @(negedge clk) begin
    if (rst_n) begin
      for (int bundle = 0; bundle < Bundles; bundle++) begin
        seen_duplicate[bundle] += int'(ev_duplicate[bundle*AmountW+:AmountW]);
        seen_over[bundle] += int'(ev_over_credit[bundle*AmountW+:AmountW]);
        seen_unrouted[bundle] += int'(ev_unrouted[bundle*AmountW+:AmountW]);
        seen_init[bundle] += int'(ev_init_discard[bundle*AmountW+:AmountW]);
        seen_timeout[bundle] += int'(ev_timeout_discard[bundle*AmountW+:AmountW]);
      end
    end
  end

  // Writers
  int commit_cycle = -1;
  int done_cycle = -1;

  for (genvar writer = 0; writer < Writers; writer++) begin : g_writer
    flit_store_writer u_writer (
        .clk           (clk),
        .rst_n         (rst_n),
        .wr_req        (s_wr_req[writer]),
        .wr_grant      (s_wr_grant[writer]),
        .wr_slot       (s_wr_slot),
        .wr_valid      (s_wr_valid[writer]),
        .wr_data       (s_wr_data[writer*512+:512]),
        .commit_valid  (s_commit_valid[writer]),
        .commit_keep   (s_commit_keep[writer]),
        .commit_slot   (s_commit_slot[writer*9+:9]),
        .commit_desc   (s_commit_desc[writer*17+:17]),
        .commit_done   (s_commit_done[writer]),
        .commit_outcome(s_commit_outcome)
    );

    initial begin
      flit_t flit;
      logic [8:0] slot;
      logic [1:0] outcome;
      writer_busy[writer] = 0;
      forever begin
        @(negedge clk);
        if (writer_queue[writer].size() != 0) begin
          writer_busy[writer] = 1;
          flit = writer_queue[writer].pop_front();
          u_writer.request(slot);
          fork
            u_writer.drive_words(flit.id);
          join_none
          repeat (flit.delay) @(negedge clk);
          while (cycle < flit.gate) @(negedge clk);
          u_writer.commit(commit_desc(flit), flit.keep, slot, outcome);
          if (flit.keep) commit_done_at[flit.stream][flit.bsn] = u_writer.done_cycle;
          if (flit.id == 1) begin
            commit_cycle = u_writer.commit_cycle;
            done_cycle = u_writer.done_cycle;
            release_slot = int'(slot);
          end
          model_commit(flit, int'(slot), outcome);
          u_writer.wait_words();
          writer_busy[writer] = 0;
        end
      end
    end
  end

  // Directed writes that the bench starts in a given cycle, each committed
  // with keep low, so the reference model never sees them. A write may be
  // started again once the last one's commit is done.
  int bare_start[Writers];
  int bare_grant[Writers];
  bit bare_committed[Writers];

  for (genvar writer = 0; writer < Writers; writer++) begin : g_bare
    initial begin
      logic [8:0] slot;
      bare_start[writer] = -1;
      bare_grant[writer] = -1;
      bare_committed[writer] = 1'b1;
      forever begin
        @(negedge clk);
        if (bare_start[writer] >= 0 && cycle >= bare_start[writer]) begin
          bare_start[writer] = -1;
          bare_committed[writer] = 1'b0;
          g_writer[writer].u_writer.request(slot);
          bare_grant[writer] = cycle;
          fork
            begin
              logic [1:0] outcome;
              fork
                g_writer[writer].u_writer.drive_words(0);
              join_none
              g_writer[writer].u_writer.commit('0, 1'b0, slot, outcome);
              bare_committed[writer] = 1'b1;
            end
          join_none
        end
      end
    end
  end

  // Readers
  int read_latency = -1;

  for (genvar reader = 0; reader < Paths; reader++) begin : g_reader
    flit_store_reader #(
        .INDEX(reader)
    ) u_reader (
        .clk     (clk),
        .rst_n   (rst_n),
        .rd_req  (s_rd_req[reader]),
        .rd_slot (s_rd_slot[reader*9+:9]),
        .rd_grant(s_rd_grant[reader]),
        .rd_valid(s_rd_valid[reader]),
        .rd_data (s_rd_data[reader*512+:512])
    );

    initial begin
      read_t entry;
      reader_busy[reader] = 0;
      forever begin
        @(negedge clk);
        if (reader_queue[reader].size() != 0) begin
          reader_busy[reader] = 1;
          entry = reader_queue[reader].pop_front();
          repeat ($urandom_range(0, reader_delay_max)) @(negedge clk);
          u_reader.read_flit(9'(entry.slot), entry.id);
          if (read_latency < 0) read_latency = u_reader.latency;
          if (entry.epoch == epoch[entry.stream]) returned[entry.stream]++;
          reader_busy[reader] = 0;
        end
      end
    end
  end

  // Release backpressure
  int ready_percent = 100;
  bit ready_hold = 1'b0;
  int ready_hold_until = 0;

  always @(negedge clk) begin
    m_rel_ready <= ($urandom_range(1, 100) <= ready_percent) &&
        !(ready_hold && cycle < ready_hold_until);
  end

  // Sending side of the partner
  function automatic int credit(input int stream);
    return int'(credit_count[stream*10+:10]);
  endfunction

  function automatic int queued();
    int total = 0;
    for (int writer = 0; writer < Writers; writer++) begin
      total += writer_queue[writer].size() + writer_busy[writer];
    end
    return total;
  endfunction

  function automatic int idle_writer(input int avoid);
    int best = -1;
    int offset = $urandom_range(0, Writers - 1);
    for (int step = 0; step < Writers; step++) begin
      int writer = (offset + step) % Writers;
      if (writer != avoid && (best < 0 || writer_queue[writer].size() + writer_busy[writer] <
                              writer_queue[best].size() + writer_busy[best])) begin
        best = writer;
      end
    end
    return best;
  endfunction

  task automatic push_flit(input flit_t flit, input int avoid, output int writer);
    while (queued() >= 2 * Writers) @(negedge clk);
    writer = idle_writer(avoid);
    writer_queue[writer].push_back(flit);
  endtask

  task automatic report_state(input int stream);
    int states[8];
    for (int slot = 0; slot < Slots; slot++) states[u_dut.state_reg[slot*3+:3]]++;
    $display("flit_store: stream %0d credit %0d next BSN %0d next release %0d settled %h",
             stream, credit(stream), next_bsn[stream], release_next[stream],
             u_dut.u_credit.settled_reg);
    $display("flit_store: slots free %0d writing %0d held %0d released %0d reading %0d discarded %0d parked %0d",
             states[0], states[1], states[2], states[3], states[4], states[5], parked.size());
  endtask

  task automatic send(input int stream, input int bsn, input int id, input int dest, input bit keep);
    flit_t flit;
    int writer;
    flit.id = id;
    flit.stream = stream;
    flit.bsn = bsn & 1023;
    flit.dest = dest;
    flit.keep = keep;
    flit.delay = $urandom_range(0, 8);
    flit.gate = 0;
    push_flit(flit, -1, writer);
  endtask

  // A flit whose commit is raised in the cycle after `gate`
  task automatic send_gated(input int stream, input int bsn, input int id, input int dest,
                            input int gate);
    flit_t flit;
    int writer;
    flit.id = id;
    flit.stream = stream;
    flit.bsn = bsn & 1023;
    flit.dest = dest;
    flit.keep = 1'b1;
    flit.delay = 0;
    flit.gate = gate;
    push_flit(flit, -1, writer);
  endtask

  // A new BSN within the granted credit, sometimes with a replay in the same
  // cycle, a replay later, or a failed first copy
  task automatic send_new(input int stream, input int unrouted_percent);
    flit_t flit;
    int writer;
    int other;
    int dest;
    int pick;
    int waited = 0;
    while ((((credit(stream) - next_bsn[stream]) & 1023) == 0 ||
            ((credit(stream) - next_bsn[stream]) & 1023) > 512) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 2000) report_state(stream);
    check(waited < 2000, $sformatf("stream %0d got no credit", stream));
    dest = ($urandom_range(1, 100) <= unrouted_percent) ? 15 :
        ((stream >> 1) + 4 * $urandom_range(0, 2) + $urandom_range(0, 3)) % 12;
    flit.id = next_id++;
    flit.stream = stream;
    flit.bsn = next_bsn[stream] & 1023;
    flit.dest = dest;
    flit.keep = 1'b1;
    flit.delay = $urandom_range(0, 8);
    flit.gate = 0;
    pick = $urandom_range(1, 100);
    if (pick <= 5) begin
      // Failed first copy, then the good one
      flit.keep = 1'b0;
      push_flit(flit, -1, writer);
      flit.keep = 1'b1;
      push_flit(flit, writer, other);
    end else if (pick <= 12) begin
      // Flit and its replay side by side
      push_flit(flit, -1, writer);
      flit.delay = $urandom_range(0, 2);
      push_flit(flit, writer, other);
    end else begin
      push_flit(flit, -1, writer);
    end
    recent_bsn[stream].push_back(flit.bsn);
    recent_id[stream].push_back(flit.id);
    recent_dest[stream].push_back(dest);
    if (recent_bsn[stream].size() > 64) begin
      void'(recent_bsn[stream].pop_front());
      void'(recent_id[stream].pop_front());
      void'(recent_dest[stream].pop_front());
    end
    next_bsn[stream]++;
    if (stream == 3) stream3_sent++;
    if ($urandom_range(1, 100) <= 8) begin
      pick = $urandom_range(0, recent_bsn[stream].size() - 1);
      send(stream, recent_bsn[stream][pick], recent_id[stream][pick], recent_dest[stream][pick],
           1'b1);
    end
  endtask

  task automatic random_traffic(input int flits, input int heavy_stream, input int unrouted_percent);
    int stream;
    for (int index = 0; index < flits; index++) begin
      stream = ($urandom_range(1, 100) <= 35) ? heavy_stream : $urandom_range(0, Streams - 1);
      send_new(stream, unrouted_percent);
    end
  endtask

  function automatic bit has_credit(input int stream);
    int room;
    room = (credit(stream) - next_bsn[stream]) & 1023;
    return room != 0 && room <= 512;
  endfunction

  // Traffic only on bundles and VCs with credit left, for phases that hold
  // flits back and so starve some of them
  task automatic traffic_with_credit(input int flits, input int heavy_stream);
    int stream;
    int idle = 0;
    for (int index = 0; index < flits && idle < 300; index++) begin
      stream = ($urandom_range(1, 100) <= 50) ? heavy_stream : $urandom_range(0, Streams - 1);
      for (int step = 0; step < Streams && !has_credit(stream); step++) begin
        stream = (stream + 1) % Streams;
      end
      if (has_credit(stream)) begin
        idle = 0;
        send_new(stream, 0);
      end else begin
        @(negedge clk);
        idle++;
      end
    end
  endtask

  // Everything written, released and read
  task automatic drain(input string phase);
    int waited = 0;
    bit busy;
    do begin
      @(negedge clk);
      waited++;
      busy = queued() != 0;
      for (int reader = 0; reader < Paths; reader++) begin
        busy |= reader_queue[reader].size() != 0 || reader_busy[reader] != 0;
      end
    end while (busy && waited < 20000);
    repeat (40) @(negedge clk);
    for (int stream = 0; stream < Streams; stream++) drop_unrouted(stream);
    for (int stream = 0; stream < Streams; stream++) begin
      check(release_next[stream] == next_bsn[stream] || stream == WideStream && phase == "window",
            $sformatf("%s: stream %0d released up to %0d of %0d", phase, stream,
                      release_next[stream], next_bsn[stream]));
    end
    check(!busy, $sformatf("%s: traffic did not drain", phase));
  endtask

  task automatic check_events(input string phase);
    for (int bundle = 0; bundle < Bundles; bundle++) begin
      check(seen_duplicate[bundle] == expect_duplicate[bundle],
            $sformatf("%s: bundle %0d duplicates %0d, expected %0d", phase, bundle,
                      seen_duplicate[bundle], expect_duplicate[bundle]));
      check(seen_over[bundle] == expect_over[bundle],
            $sformatf("%s: bundle %0d over credit %0d, expected %0d", phase, bundle,
                      seen_over[bundle], expect_over[bundle]));
      check(seen_unrouted[bundle] == expect_unrouted[bundle],
            $sformatf("%s: bundle %0d unrouted %0d, expected %0d", phase, bundle,
                      seen_unrouted[bundle], expect_unrouted[bundle]));
      check(seen_init[bundle] == expect_init[bundle],
            $sformatf("%s: bundle %0d init discards %0d, expected %0d", phase, bundle,
                      seen_init[bundle], expect_init[bundle]));
      check(seen_timeout[bundle] == expect_timeout[bundle],
            $sformatf("%s: bundle %0d timeout discards %0d, expected %0d", phase, bundle,
                      seen_timeout[bundle], expect_timeout[bundle]));
    end
  endtask

  // With the store empty every bundle and VC holds at least its reservation or
  // the idle base, whichever is more, and never more than the window. It may
  // hold more, because credits lent while it was busy stay with the partner.
  // When those holdings do not fit the pool, the pool is lent out in full.
  task automatic check_credits(input string phase);
    int outstanding;
    int used = 0;
    int wanted = 0;
    int reserve;
    int expected[Streams];
    repeat (600) @(negedge clk);
    for (int stream = 0; stream < Streams; stream++) begin
      reserve = int'(cfg_reserve[stream*9+:9]);
      expected[stream] = reserve > IdleBase ? reserve : IdleBase;
      if (expected[stream] > Window) expected[stream] = Window;
      wanted += expected[stream];
    end
    for (int stream = 0; stream < Streams; stream++) begin
      outstanding = (credit(stream) - returned[stream]) & 1023;
      reserve = int'(cfg_reserve[stream*9+:9]);
      check(outstanding >= reserve && outstanding <= Window,
            $sformatf("%s: stream %0d holds %0d credits, reserve %0d", phase, stream,
                      outstanding, reserve));
      if (wanted <= Pool)
        check(outstanding >= expected[stream], $sformatf(
              "%s: stream %0d holds %0d credits with the store empty, expected at least %0d",
              phase, stream, outstanding, expected[stream]));
      used += (outstanding > reserve) ? outstanding : reserve;
    end
    if (wanted > Pool)
      check(used == Pool, $sformatf("%s: %0d credits lent against %0d slots", phase, used, Pool));
  endtask

  // Credits lent out over all bundles and VCs
  function automatic int lent();
    int sum = 0;
    for (int stream = 0; stream < Streams; stream++) begin
      sum += (credit(stream) - returned[stream]) & 1023;
    end
    return sum;
  endfunction

  // Window edges on one bundle and VC at rest: in window, full entry, beyond
  // credit at both ends of its range, old duplicate at both ends of its range
  task automatic window_edges();
    int stream = WideStream;
    int head;
    int order[$];
    int base_id;
    int waited = 0;
    head = release_next[stream];
    while (((credit(stream) - head) & 1023) != Window && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 2000, "window: credit did not reach the window");
    base_id = next_id;
    next_id += Window;
    send(stream, head + Window - 1, base_id + Window - 1, 5, 1'b1);
    drain_writers();
    send(stream, head + Window - 1, base_id + Window - 1, 5, 1'b1);
    send(stream, head + Window, next_id++, 5, 1'b1);
    send(stream, head + 511, next_id++, 5, 1'b1);
    send(stream, head + 512, next_id++, 5, 1'b1);
    send(stream, head - 1, next_id++, 5, 1'b1);
    drain_writers();
    check(expect_over[stream>>1] >= 2, "window: beyond-credit flits not seen");
    for (int offset = 0; offset < Window - 1; offset++) order.push_back(offset);
    order.shuffle();
    foreach (order[index]) begin
      send(stream, head + order[index], base_id + order[index], 5, 1'b1);
    end
    next_bsn[stream] = head + Window;
  endtask

  task automatic drain_writers();
    while (queued() != 0) @(negedge clk);
  endtask

  // Bundle events with flits in the store, and one writer group held full
  typedef enum int {
    EventInitWithFlits,
    EventTimeoutWithFlits,
    EventGroupFull
  } event_e;

  covergroup event_cg with function sample (event_e kind);
    event_cp: coverpoint kind {
      bins init_with_flits_held = {EventInitWithFlits};
      bins timeout_with_flits_queued = {EventTimeoutWithFlits};
      bins one_group_full = {EventGroupFull};
    }
  endgroup

  event_cg event_coverage = new();

  // Initialization of one bundle with flits held in its windows and flits
  // released to it but not read. Up to `taken` of the released flits are taken
  // by a reader first, the last in the cycle before the pulse, and are read
  // only after it, so the store must leave their slots to the read.
  task automatic init_bundle(input int bundle, input int taken = 0);
    int held;
    read_t taken_entries[$];
    for (int index = parked.size() - 1; index >= 0 && taken_entries.size() < taken; index--) begin
      if (parked[index].out == bundle) begin
        taken_entries.push_back(parked[index]);
        parked.delete(index);
      end
    end
    held = forget_bundle(bundle);
    expect_init[bundle] += held;
    if (held != 0) event_coverage.sample(EventInitWithFlits);
    check(taken_entries.size() == taken, $sformatf("init: %0d of %0d released flits to take",
                                                   taken_entries.size(), taken));
    foreach (taken_entries[index]) begin
      @(negedge clk);
      taken_valid = 1'b1;
      taken_slot  = 9'(taken_entries[index].slot);
      @(negedge clk);
      taken_valid = 1'b0;
    end
    if (taken_entries.size() == 0) @(negedge clk);
    bundle_init[bundle] = 1'b1;
    @(negedge clk);
    bundle_init[bundle] = 1'b0;
    foreach (taken_entries[index]) reader_queue[index % Paths].push_back(taken_entries[index]);
    $display("flit_store: bundle %0d initialized with %0d flits held and %0d taken", bundle, held,
             taken_entries.size());
  endtask

  // Model of an initialization: the bundle's windows and numbering restart,
  // and flits released to it and not taken are dropped. Returns the flits
  // discarded.
  function automatic int forget_bundle(input int bundle);
    int held = 0;
    for (int vc = 0; vc < 2; vc++) begin
      int stream = bundle * 2 + vc;
      for (int bsn = 0; bsn < 1024; bsn++) begin
        if (stored[stream][bsn]) held++;
        stored[stream][bsn] = 1'b0;
      end
      release_next[stream] = 0;
      next_bsn[stream] = 0;
      epoch[stream]++;
      returned[stream] = 0;
      recent_bsn[stream].delete();
      recent_id[stream].delete();
      recent_dest[stream].delete();
    end
    for (int index = parked.size() - 1; index >= 0; index--) begin
      if (parked[index].out == bundle) begin
        held++;
        if (parked[index].epoch == epoch[parked[index].stream]) returned[parked[index].stream]++;
        parked.delete(index);
      end
    end
    return held;
  endfunction

  // Model of a timeout: flits released to the bundle and not taken are dropped
  function automatic int forget_output(input int bundle);
    int held = 0;
    for (int index = parked.size() - 1; index >= 0; index--) begin
      if (parked[index].out == bundle) begin
        held++;
        if (parked[index].epoch == epoch[parked[index].stream]) returned[parked[index].stream]++;
        parked.delete(index);
      end
    end
    return held;
  endfunction

  task automatic flush_bundle(input int bundle);
    int held;
    held = forget_output(bundle);
    expect_timeout[bundle] += held;
    if (held != 0) event_coverage.sample(EventTimeoutWithFlits);
    @(negedge clk);
    bundle_flush[bundle] = 1'b1;
    @(negedge clk);
    bundle_flush[bundle] = 1'b0;
    $display("flit_store: bundle %0d timed out with %0d flits queued", bundle, held);
  endtask

  task automatic unpark();
    while (parked.size() != 0) dispatch(parked.pop_front());
  endtask

  // After a mismatch has been reported, the next directed case is judged on
  // its own events
  function automatic void settle_events();
    for (int bundle = 0; bundle < Bundles; bundle++) begin
      expect_duplicate[bundle] = seen_duplicate[bundle];
      expect_over[bundle] = seen_over[bundle];
      expect_unrouted[bundle] = seen_unrouted[bundle];
      expect_init[bundle] = seen_init[bundle];
      expect_timeout[bundle] = seen_timeout[bundle];
    end
  endfunction

  // Every flit of one bundle and VC released
  task automatic wait_released(input int stream);
    int waited = 0;
    while (release_next[stream] != next_bsn[stream] && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 2000, $sformatf("stream %0d released up to %0d of %0d", stream,
                                   release_next[stream], next_bsn[stream]));
  endtask

  // Credit for `room` new BSNs on one bundle and VC
  task automatic wait_room(input int stream, input int room);
    int waited = 0;
    int have;
    have = (credit(stream) - next_bsn[stream]) & 1023;
    while ((have < room || have > 512) && waited < 2000) begin
      @(negedge clk);
      waited++;
      have = (credit(stream) - next_bsn[stream]) & 1023;
    end
    if (waited >= 2000) report_state(stream);
    check(waited < 2000, $sformatf("stream %0d got no credit for %0d flits", stream, room));
  endtask

  // Returns in the cycle the store takes the kept commit of one BSN
  task automatic wait_commit(input int stream, input int bsn, output int done);
    int waited = 0;
    bit seen = 1'b0;
    logic [12:0] key;
    key = {10'(bsn), 1'(stream & 1), 2'(stream >> 1)};
    do begin
      @(negedge clk);
      waited++;
      for (int writer = 0; writer < Writers; writer++) begin
        if (s_commit_done[writer] && s_commit_keep[writer] &&
            s_commit_desc[writer*17+:13] == key) begin
          seen = 1'b1;
        end
      end
    end while (!seen && waited < 2000);
    check(seen, $sformatf("stream %0d BSN %0d: commit not taken", stream, bsn & 1023));
    done = cycle;
  endtask

  // Initialization or timeout input against a release of the same bundle
  typedef enum int {
    InputInit,
    InputTimeout
  } input_e;

  localparam int HeldRun = 4;

  covergroup release_input_cg with function sample (
      input_e kind, int offset, bit from_ready, int bundle, int vc
  );
    kind_cp: coverpoint kind {
      bins init = {InputInit};
      bins timeout = {InputTimeout};
    }
    offset_cp: coverpoint offset {
      bins cycle_before = {-1};
      bins same_cycle = {0};
      bins cycle_after = {1};
    }
    start_cp: coverpoint from_ready {
      bins after_commit = {1'b0};
      bins on_ready = {1'b1};
    }
    bundle_cp: coverpoint bundle {
      bins bundle_0 = {0};
      bins bundle_1 = {1};
      bins bundle_2 = {2};
      bins bundle_3 = {3};
    }
    vc_cp: coverpoint vc {
      bins vc_0 = {0};
      bins vc_1 = {1};
    }
    kind_offset: cross kind_cp, offset_cp;
  endgroup

  release_input_cg release_input_coverage = new();

  // A release on offer in the input cycle
  covergroup offer_cg with function sample (bit own);
    offer_cp: coverpoint own {
      bins to_own_output = {1'b1};
      bins to_other_output = {1'b0};
    }
  endgroup

  offer_cg offer_coverage = new();

  // A run of flits waits behind its missing head on one bundle and VC, and the
  // other VC holds flits behind a gap. The head's commit starts the release,
  // in the cycle after the commit is done, or with ready held low, in the
  // cycle ready rises. The input lands in that cycle or one either side.
  // A commit that the store takes in an input cycle comes with keep low from
  // its writer, so the input is not placed a cycle before a release that
  // follows a commit.
  task automatic release_meets_input(input int bundle, input int vc, input input_e kind,
                                     input int offset, input bit from_ready);
    int stream = bundle * 2 + vc;
    int other = bundle * 2 + 1 - vc;
    int head;
    int other_head;
    int done;
    int start;
    int input_cycle;
    int head_dest;
    bit offered;
    bit dropped;
    bit reached;
    read_t offer;
    string phase;
    string kind_name;
    string start_name;
    if (kind == InputInit) kind_name = "initialization";
    else kind_name = "timeout";
    if (from_ready) start_name = " on ready";
    else start_name = "";
    phase = $sformatf("%s of bundle %0d, VC %0d, %0d cycles from the release%s", kind_name,
                      bundle, vc, offset, start_name);

    // Held run and the gap on the other VC
    park_out[bundle] = 1'b1;
    wait_room(stream, HeldRun + 1);
    wait_room(other, 3);
    head = next_bsn[stream];
    other_head = next_bsn[other];
    for (int step = 1; step <= HeldRun; step++) begin
      send(stream, head + step, next_id++, $urandom_range(0, 14), 1'b1);
    end
    send(other, other_head + 1, next_id++, $urandom_range(0, 14), 1'b1);
    send(other, other_head + 2, next_id++, $urandom_range(0, 14), 1'b1);
    next_bsn[stream] = head + HeldRun + 1;
    next_bsn[other] = other_head + 3;
    drain_writers();
    repeat (4) @(negedge clk);

    // Head of the run
    if (from_ready) begin
      ready_hold_until = 1 << 30;
      ready_hold = 1'b1;
      repeat (2) @(negedge clk);
    end
    // On ready the head waits on offer through the input, for the bundle
    // itself on VC 0 and for another bundle on VC 1
    head_dest = 4 * $urandom_range(0, 2) + (vc == 0 ? bundle : (bundle + 1) % Bundles);
    send(stream, head, next_id++, from_ready ? head_dest : $urandom_range(0, 14), 1'b1);
    wait_commit(stream, head, done);
    start = from_ready ? done + 3 : done + 1;
    ready_hold_until = start;
    input_cycle = start + offset;

    // Head just before the input
    while (cycle < input_cycle - 1) @(negedge clk);
    #2;
    if (from_ready && offset <= 0) begin
      reached = m_rel_valid && !m_rel_ready && stored[stream][head&1023] &&
          int'(m_rel[8:0]) == stored_slot[stream][head&1023];
      check(reached, $sformatf("%s: head not offered while ready was low", phase));
    end else begin
      reached = offset == 0 || release_at[stream][head&1023] == start;
      check(reached, $sformatf("%s: head not released in cycle %0d", phase, start));
    end
    if (reached) release_input_coverage.sample(kind, offset, from_ready, bundle, vc);

    // Input. The store registers its release choice, so a release on offer in
    // the input cycle was chosen before it and keeps its old BSN. It leaves
    // after the hold, or is dropped at the table's pulse when it is for the
    // bundle itself.
    @(negedge clk);
    if (kind == InputTimeout) bundle_flush[bundle] = 1'b1;
    else bundle_init[bundle] = 1'b1;
    #2;
    offered = m_rel_valid && !m_rel_ready;
    if (offered) begin
      int offer_stream = int'({m_rel[10:9], m_rel[11]});
      int offer_bsn = release_next[offer_stream] & 1023;
      check(stored[offer_stream][offer_bsn] &&
            stored_slot[offer_stream][offer_bsn] == int'(m_rel[8:0]), $sformatf(
            "%s: offered slot %0d is not the head of stream %0d", phase, m_rel[8:0], offer_stream));
      offer.slot = int'(m_rel[8:0]);
      offer.id = stored_id[offer_stream][offer_bsn];
      offer.stream = offer_stream;
      offer.out = int'(m_rel[13:12]);
      offer.epoch = epoch[offer_stream];
      stored[offer_stream][offer_bsn] = 1'b0;
      release_next[offer_stream]++;
    end
    dropped = offered && offer.out == bundle;
    if (offered) offer_coverage.sample(dropped);
    if (offered && !dropped) stale_offers.push_back(offer);
    if (dropped) dropped_offers.push_back(offer);
    if (kind == InputTimeout) begin
      expect_timeout[bundle] += forget_output(bundle) + int'(dropped);
      @(negedge clk);
      bundle_flush[bundle] = 1'b0;
      bundle_init[bundle]  = 1'b1;
      #2;
    end else begin
      expect_init[bundle] += int'(dropped);
    end
    expect_init[bundle] += forget_bundle(bundle);
    @(negedge clk);
    bundle_init[bundle] = 1'b0;
    ready_hold = 1'b0;
    park_out[bundle] = 1'b0;
    unpark();

    // Fresh numbering on both VCs
    repeat (3) send_new(stream, 0);
    repeat (2) send_new(other, 0);
    drain(phase);
    check_events(phase);
    check(stale_offers.size() == 0, $sformatf("%s: offered release did not leave", phase));
    if (offered) begin
      $display("flit_store: %s: slot %0d on offer to output %0d", phase, offer.slot, offer.out);
    end else begin
      $display("flit_store: %s: nothing on offer", phase);
    end
    dropped_offers.delete();
    settle_events();
  endtask

  // Commit at the far end of the window, or one past it, in the cycle after
  // a release of the head has stepped the window by one
  covergroup window_step_cg with function sample (bit beyond_first);
    commit_cp: coverpoint beyond_first {
      bins far_end_after_step = {1'b0};
      bins one_beyond_after_step = {1'b1};
    }
  endgroup

  window_step_cg window_step_coverage = new();

  // The far end of the window after a step falls on the entry the step has
  // just left. Commits are raised at fixed cycles, and an attempt whose
  // release or commits were not taken when planned is filled, drained and
  // tried again.
  task automatic far_end_after_step(input bit beyond_first);
    int stream = WideStream;
    int head;
    int base_id;
    int gate;
    int first;
    int second;
    int order[$];
    bit reached = 1'b0;
    string phase;
    if (beyond_first) phase = "one beyond the window after a step";
    else phase = "far end of the window after a step";
    first = beyond_first ? Window + 1 : Window;
    second = beyond_first ? Window : Window + 1;
    for (int attempt = 0; attempt < 3 && !reached; attempt++) begin
      wait_room(stream, 1);
      head = next_bsn[stream];
      base_id = next_id;
      next_id += Window + 2;
      gate = cycle + 24;
      send_gated(stream, head, base_id, 5, gate);
      send_gated(stream, head + first, base_id + first, 5, gate + 2);
      send_gated(stream, head + second, base_id + second, 5, gate + 3);
      drain_writers();
      reached = release_at[stream][head&1023] == commit_done_at[stream][head&1023] + 1 &&
          commit_done_at[stream][(head+first)&1023] == release_at[stream][head&1023] + 1;
      if (reached) begin
        $display("flit_store: %s: commit taken in cycle %0d, the head released in cycle %0d",
                 phase, commit_done_at[stream][(head+first)&1023], release_at[stream][head&1023]);
        window_step_coverage.sample(beyond_first);
        check(stored[stream][(head+Window)&1023] &&
              stored_id[stream][(head+Window)&1023] == base_id + Window,
              $sformatf("%s: BSN %0d not stored", phase, (head + Window) & 1023));
        check(!stored[stream][(head+Window+1)&1023], $sformatf(
              "%s: BSN %0d stored", phase, (head + Window + 1) & 1023));
      end
      order.delete();
      for (int offset = 1; offset < Window; offset++) order.push_back(offset);
      order.shuffle();
      foreach (order[index]) begin
        send(stream, head + order[index], base_id + order[index], 5, 1'b1);
      end
      next_bsn[stream] = stored[stream][(head+Window)&1023] ? head + Window + 1 : head + Window;

      // The last fill commit can free up to a whole window of releases, one
      // a cycle, after the writers are idle
      drain_writers();
      for (int waited = 0; waited < 2000 && release_next[stream] != next_bsn[stream]; waited++) begin
        @(negedge clk);
      end
      drain(phase);
      check_events(phase);
    end
    check(reached, $sformatf("%s: commit never taken in the cycle after the step", phase));
  endtask

  // Writer 0 is granted in cycle G and asks again in G + 7, together with the
  // eight other writers, whose last grants lie far back. Writer 0 is due in
  // G + 9 and the others nine cycles after their request, in G + 16. A round
  // robin that starts after writer 0 serves the other eight first and grants
  // writer 0 only in G + 16.
  task automatic write_deadline();
    int first_grant;
    int last_grant;
    bit committed;
    drain_writers();
    while (s_wr_req != '0 || s_commit_valid != '0) @(negedge clk);
    repeat (20) @(negedge clk);
    bare_start[0] = cycle;
    while (bare_grant[0] < 0) @(negedge clk);
    first_grant = bare_grant[0];
    for (int writer = 0; writer < Writers; writer++) bare_grant[writer] = -1;
    while (!bare_committed[0]) @(negedge clk);
    check(cycle <= first_grant + 6, "deadline: writer 0's commit was not done by G + 6");
    while (cycle < first_grant + 6) @(negedge clk);
    for (int writer = 0; writer < Writers; writer++) bare_start[writer] = first_grant + 6;
    repeat (30) @(negedge clk);
    for (int writer = 0; writer < Writers; writer++) begin
      check(bare_grant[writer] >= 0, $sformatf("deadline: writer %0d never granted", writer));
    end
    last_grant = 0;
    for (int writer = 1; writer < Writers; writer++) begin
      if (bare_grant[writer] > last_grant) last_grant = bare_grant[writer];
    end
    $display("flit_store: writer 0 granted %0d cycles after its last grant, the others by %0d",
             bare_grant[0] - first_grant, last_grant - first_grant);
    check(bare_grant[0] - first_grant <= 9, $sformatf(
          "deadline: writer 0 asked again in G + 7 and was granted in G + %0d",
          bare_grant[0] - first_grant));
    for (int writer = 1; writer < Writers; writer++) begin
      check(bare_grant[writer] - first_grant <= 16, $sformatf(
            "deadline: writer %0d asked in G + 7 and was granted in G + %0d", writer,
            bare_grant[writer] - first_grant));
    end
    do begin
      @(negedge clk);
      committed = 1'b1;
      for (int writer = 0; writer < Writers; writer++) committed &= bare_committed[writer];
    end while (!committed);
    drain("deadline");
  endtask

  // Wait of a write for its grant
  int write_wait[Writers];
  int write_wait_max = 0;

  covergroup write_wait_cg with function sample (int waited);
    wait_cp: coverpoint waited {
      bins none = {0};
      bins short_wait = {[1 : 8]};
      bins nine = {9};
      bins longer = {[10 : $]};
    }
  endgroup

  write_wait_cg write_wait_coverage = new();

  always @(negedge clk) begin
    for (int writer = 0; writer < Writers; writer++) begin
      if (rst_n && s_wr_req[writer] && !s_wr_grant[writer]) begin
        write_wait[writer]++;
      end else begin
        // Cycles from the first request cycle to the grant cycle
        if (s_wr_grant[writer]) write_wait_coverage.sample(write_wait[writer]);
        if (s_wr_grant[writer] && write_wait[writer] > write_wait_max) begin
          write_wait_max = write_wait[writer];
        end
        write_wait[writer] = 0;
      end
    end
  end

  // One group full
  int group_full_cycles = 0;

  always @(negedge clk) begin
    if (rst_n && park_group1 && u_dut.candidate_valid_reg == 2'b01) begin
      group_full_cycles++;
      event_coverage.sample(EventGroupFull);
    end
  end

  // Watchdog
  `TRO_BENCH_WATCHDOG("flit_store", cycle, WatchdogCycles, passed, failed)

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Destination n to bundle n mod 4, 12 to 14 as well, 15 unrouted
    for (int dest = 0; dest < 16; dest++) cfg_route[dest*3+:3] = {dest != 15, 2'(dest % 4)};
    for (int stream = 0; stream < Streams; stream++) begin
      cfg_reserve[stream*9+:9] = (stream == WideStream) ? 9'(Window) : 9'd16;
    end
    bundle_usable = '1;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Latency of one flit through an idle store
    while (credit(0) == 0) @(negedge clk);
    send(0, 0, next_id++, 1, 1'b1);
    next_bsn[0]++;
    drain("latency");
    $display("flit_store: commit raised in cycle %0d, done %0d, released %0d, first word %0d cycles after the read grant",
             commit_cycle, done_cycle, release_cycle, read_latency);
    check(release_cycle == done_cycle + 1, "release one cycle after the commit is done");
    check(read_latency == 2, "first read word two cycles after the grant");

    // Random traffic with replays, failed copies, unrouted flits and backpressure
    ready_percent = 80;
    random_traffic(2500, 3, 3);
    drain("random");
    check_events("random");

    // Window edges
    ready_percent = 100;
    window_edges();
    drain("window");
    check(release_next[WideStream] == next_bsn[WideStream], "window: stream did not drain");
    check_events("window");

    // One group full: reads of group 1 slots are held back
    park_group1 = 1'b1;
    reader_delay_max = 2;
    write_wait_max = 0;
    traffic_with_credit(1500, WideStream);
    drain_writers();
    park_group1 = 1'b0;
    $display("flit_store: writes waited up to %0d cycles for a grant", write_wait_max);
    check(write_wait_max <= 9, "a write waited more than nine cycles");
    $display("flit_store: group 1 full for %0d cycles", group_full_cycles);
    check(group_full_cycles > 0, "group 1 was never full");
    unpark();
    reader_delay_max = 12;
    drain("group full");
    check_events("group full");

    // Unusable output bundle
    bundle_usable[1] = 1'b0;
    random_traffic(300, 1, 0);
    drain("unusable");
    bundle_usable[1] = 1'b1;
    check_events("unusable");

    $display("flit_store: stream 3 sent %0d flits, BSN now %0d", stream3_sent, next_bsn[3] & 1023);
    check(stream3_sent > 1024, "BSN space of stream 3 did not wrap");

    // Timeout of an output, then initialization of a bundle
    park_out = 4'b0100;
    traffic_with_credit(400, 4);
    drain_writers();
    repeat (100) @(negedge clk);
    flush_bundle(2);
    park_out = 4'b0010;
    traffic_with_credit(400, 2);
    drain_writers();
    repeat (50) @(negedge clk);
    // Leave a gap in both VCs of bundle 1 so that flits stay in its windows
    next_bsn[2]++;
    send_new(2, 0);
    next_bsn[3]++;
    send_new(3, 0);
    drain_writers();
    repeat (50) @(negedge clk);
    init_bundle(1, 3);
    park_out = '0;
    unpark();
    repeat (10) @(negedge clk);
    random_traffic(600, 2, 2);
    drain("init");
    check_events("init");
    check_credits("final");

    // A reservation raised while the pool is lent out waits for returns, and
    // one lowered again gives its slots back to the pool
    cfg_reserve[0+:9] = 9'd64;
    repeat (100) begin
      @(negedge clk);
      check(lent() <= Pool, $sformatf("raised reservation: %0d credits lent against %0d slots",
                                      lent(), Pool));
    end
    traffic_with_credit(300, 4);
    drain("reserve raised");
    check_credits("reserve raised");
    cfg_reserve[0+:9] = 9'd16;
    traffic_with_credit(300, 4);
    drain("reserve lowered");
    check_credits("reserve lowered");

    // A bundle that sends nothing after its initialization is lent only its
    // reservation or the idle base, however much of the pool is free. The
    // unused count sees a shared grant a cycle late, so one more may come.
    // Both VCs were busy up to the initialization, which must not raise
    // their idle limits afterwards.
    park_out = 4'(1 << IdleBundle);
    for (int index = 0; index < 160; index++) send_new(2 * IdleBundle + index % 2, 0);
    drain_writers();
    wait_released(2 * IdleBundle);
    wait_released(2 * IdleBundle + 1);
    init_bundle(IdleBundle);
    park_out = '0;
    unpark();
    repeat (600) @(negedge clk);
    for (int stream = 2 * IdleBundle; stream < 2 * IdleBundle + 2; stream++) begin
      automatic int reserve = int'(cfg_reserve[stream*9+:9]);
      automatic int expected = reserve > IdleBase ? reserve : IdleBase;
      automatic int held = int'((credit(stream) - returned[stream]) & 1023);
      check(held >= expected && held <= expected + 1, $sformatf(
            "idle bundle: stream %0d holds %0d credits, expected %0d or one more with %0d of %0d lent",
            stream, held, expected, lent(), Pool));
    end

    // Initialization and timeout inputs around the start of a release
    for (int bundle = 0; bundle < Bundles; bundle++) begin
      for (int vc = 0; vc < 2; vc++) begin
        for (int kind = InputInit; kind <= InputTimeout; kind++) begin
          for (int offset = 0; offset <= 1; offset++) begin
            release_meets_input(bundle, vc, input_e'(kind), offset, 1'b0);
          end
          for (int offset = -1; offset <= 1; offset++) begin
            release_meets_input(bundle, vc, input_e'(kind), offset, 1'b1);
          end
        end
      end
    end
    check_credits("release meets input");

    // Far end of the window after a step
    far_end_after_step(1'b0);
    far_end_after_step(1'b1);
    check_credits("window step");

    // Grant deadline of a writer that asks again seven cycles after its grant
    // while every other writer asks for the first time
    write_deadline();

    $display("flit_store: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

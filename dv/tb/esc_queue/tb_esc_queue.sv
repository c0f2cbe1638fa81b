// Testbench of the escalation copies: eight soft holds and the queue

`include "tro_defs.vh"
`include "tro_bench.svh"

module tb_esc_queue;

  localparam int Paths = `TRO_PATHS;
  localparam int Entries = `TRO_ESC_ENTRIES;
  localparam int Decoders = `TRO_SOFT_DECODERS;
  localparam int Beats = `TRO_BLOCK_BEATS;
  localparam int BeatW = `TRO_BEAT_IDX_W;
  localparam int HoldW = `TRO_HOLD_W;
  localparam int TagW = `TRO_ESC_TAG_W;
  localparam int SoftTagW = `TRO_SOFT_TAG_W;
  localparam int ArrivalW = `TRO_ARRIVAL_W;
  localparam int HoldSlots = 6;
  localparam int HoldSlotW = 3;

  // The hard decoder's verdict comes 18 cycles after a block's beat 7 (unit
  // interfaces, Hard decoder), and block 6 of a path overwrites block 0
  localparam int VerdictCycles = 18;
  localparam int CaseBlocks = HoldSlots + 2;
  localparam int CaseCycles = 200;
  localparam int WatchdogCycles = 5000000;

  // Copies sure to reach a decoder, from the interface specification,
  // Escalation, for escalations that arrive in one cycle
  localparam int SureSustained = 2;
  localparam int SureLineRate = 1;

  localparam int RandomCases = 250;
  localparam int TurnSpacing = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  `TRO_BENCH_CHECKS("esc_queue")
  `TRO_BENCH_FINISH("esc_queue", passed, failed)
  `TRO_BENCH_WATCHDOG("esc_queue", cycle, WatchdogCycles, passed, failed)

  // Soft holds and the queue
  logic [Paths-1:0] hold_valid;
  logic [Paths*BeatW-1:0] hold_beat;
  logic [Paths*HoldSlotW-1:0] hold_slot;
  logic [Paths*HoldW-1:0] hold_data;
  logic [Paths-1:0] push_valid;
  logic [Paths*HoldSlotW-1:0] push_slot;
  logic [Paths*TagW-1:0] push_tag;

  logic [Paths-1:0] esc_req;
  logic [Paths*TagW-1:0] esc_tag;
  logic [Paths-1:0] esc_grant;
  logic [Paths-1:0] esc_refuse;
  logic [Paths-1:0] esc_valid;
  logic [Paths-1:0] esc_ready;
  logic [Paths*BeatW-1:0] esc_beat;
  logic [Paths*HoldW-1:0] esc_data;
  logic [Paths-1:0] esc_abort;
  logic [Paths-1:0] drop_valid;
  logic [Paths*ArrivalW-1:0] drop_arrival;

  logic [Decoders-1:0] load_valid;
  logic [BeatW-1:0] load_beat;
  logic [HoldW-1:0] load_data;
  logic [SoftTagW-1:0] load_tag;
  logic [2:0] occupancy;
  logic refuse_status;
  logic [3:0] refuse_count;

  for (genvar path = 0; path < Paths; path++) begin : g_path
    tro_hd_escalation #(
        .HOLD_SLOTS (HoldSlots),
        .HOLD_SLOT_W(HoldSlotW)
    ) u_escalation (
        .clk             (clk),
        .rst_n           (rst_n),
        .restart         (1'b0),
        .s_hold_valid    (hold_valid[path]),
        .s_hold_slot     (hold_slot[path*HoldSlotW+:HoldSlotW]),
        .s_hold_beat     (hold_beat[path*BeatW+:BeatW]),
        .s_hold_data     (hold_data[path*HoldW+:HoldW]),
        .s_push_valid    (push_valid[path]),
        .s_push_slot     (push_slot[path*HoldSlotW+:HoldSlotW]),
        .s_push_tag      (push_tag[path*TagW+:TagW]),
        .m_esc_req       (esc_req[path]),
        .m_esc_tag       (esc_tag[path*TagW+:TagW]),
        .m_esc_grant     (esc_grant[path]),
        .m_esc_refuse    (esc_refuse[path]),
        .m_esc_valid     (esc_valid[path]),
        .m_esc_ready     (esc_ready[path]),
        .m_esc_beat      (esc_beat[path*BeatW+:BeatW]),
        .m_esc_data      (esc_data[path*HoldW+:HoldW]),
        .m_esc_abort     (esc_abort[path]),
        .esc_drop_valid  (drop_valid[path]),
        .esc_drop_arrival(drop_arrival[path*ArrivalW+:ArrivalW])
    );
  end

  // Both decoders are idle and take every load beat
  tro_esc_queue #(
      .PATHS   (Paths),
      .ENTRIES (Entries),
      .DECODERS(Decoders)
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_esc_req        (esc_req),
      .s_esc_tag        (esc_tag),
      .s_esc_grant      (esc_grant),
      .s_esc_refuse     (esc_refuse),
      .s_esc_valid      (esc_valid),
      .s_esc_ready      (esc_ready),
      .s_esc_beat       (esc_beat),
      .s_esc_data       (esc_data),
      .s_esc_abort      (esc_abort),
      .m_load_valid     (load_valid),
      .m_load_ready     ({Decoders{1'b1}}),
      .m_load_beat      (load_beat),
      .m_load_data      (load_data),
      .m_load_tag       (load_tag),
      .occupancy        (occupancy),
      .stat_refuse      (refuse_status),
      .stat_refuse_count(refuse_count)
  );

  // Hold word of a beat, unique to its path, block and beat
  function automatic logic [HoldW-1:0] hold_word(int path, int block, int beat);
    logic [15:0] label;
    label = 16'(path * 256 + block * 16 + beat + 16'h5a00);
    return {(HoldW / 16) {label}};
  endfunction

  // Case schedule: the block and beat that each path writes in each cycle
  int beat_at[Paths][CaseCycles];
  int block_at[Paths][CaseCycles];
  int last_beat_cycle[Paths];
  bit escalated[Paths];

  // Outcome of each escalation, and the case cycle of its last copy word
  bit loaded[Paths];
  bit dropped[Paths];
  int last_word[Paths];
  int case_cycle;

  // Block whose hold words each path's load must carry. The escalations that
  // turn the round robin write a block number that no schedule writes.
  localparam int TurnBlock = 15;
  int expected_block[Paths];

  // Order in which the copies took the write port, the path whose load runs,
  // and the last copy abandoned while the load of an earlier copy ran
  int copy_rank[Paths];
  int copies_started;
  int loading_path;
  int abort_in_load;
  int abort_path;
  int abort_load_path;
  int abort_beat;

  function automatic void clear_outcomes();
    for (int path = 0; path < Paths; path++) begin
      loaded[path] = 1'b0;
      dropped[path] = 1'b0;
      last_word[path] = -1;
      copy_rank[path] = -1;
    end
    copies_started = 0;
    loading_path = -1;
    abort_in_load = 0;
    abort_path = -1;
    abort_load_path = -1;
    abort_beat = -1;
  endfunction

  // Copies, loads and drops
  always @(posedge clk) begin
    if (rst_n) begin
      for (int path = 0; path < Paths; path++) begin
        if (esc_ready[path] && copy_rank[path] < 0) begin
          copy_rank[path] = copies_started;
          copies_started++;
        end
      end
      if (|load_valid) begin
        int path;
        path = int'(load_tag[SoftTagW-1-:3]);
        if (load_data != hold_word(path, expected_block[path], int'(load_beat))) begin
          fail_check($sformatf(
                     "path %0d load beat %0d data differs from its hold word", path, load_beat));
        end
        if (load_beat == 0) loading_path = path;
        if (load_beat == BeatW'(Beats - 1)) loaded[path] = 1'b1;
      end
      for (int path = 0; path < Paths; path++) begin
        if (esc_abort[path] && loading_path >= 0 && copy_rank[path] > copy_rank[loading_path]) begin
          abort_in_load++;
          abort_path = path;
          abort_load_path = loading_path;
          abort_beat = int'(load_beat);
        end
        if (drop_valid[path]) dropped[path] = 1'b1;
        if (esc_valid[path] && esc_ready[path] && esc_beat[path*BeatW+:BeatW] == BeatW'(Beats - 1))
          last_word[path] = case_cycle;
      end
      if (|load_valid && load_beat == BeatW'(Beats - 1)) loading_path = -1;
    end
  end

  function automatic void clear_schedule();
    for (int path = 0; path < Paths; path++) begin
      for (int t = 0; t < CaseCycles; t++) begin
        beat_at[path][t]  = -1;
        block_at[path][t] = -1;
      end
      escalated[path] = 1'b0;
    end
  endfunction

  // One block of a path in the cycles from start, with idle cycles at the
  // offsets set in idle
  function automatic void place_block(int path, int block, int start, bit idle[]);
    int beat;
    beat = 0;
    for (int offset = 0; beat < Beats; offset++) begin
      if (offset >= idle.size() || !idle[offset]) begin
        beat_at[path][start+offset]  = beat;
        block_at[path][start+offset] = block;
        if (beat == Beats - 1) begin
          if (block == 0) last_beat_cycle[path] = start + offset;
        end
        beat++;
      end
    end
  endfunction

  // Idle offsets of one path from a placement number: block 0 with its idle
  // cycle after beat 7 or inside, and blocks 3 to 5 at any offset
  function automatic void place_idle(ref int idle_offset[Paths][CaseBlocks], input int path,
                                     input int placement);
    idle_offset[path][0] = (placement % 2 == 0) ? Beats : 3;
    idle_offset[path][3] = (placement / 2) % 9;
    idle_offset[path][4] = (placement / 18) % 9;
    idle_offset[path][5] = (placement / 162) % 9;
  endfunction

  // Fastest sustained rate: a block every 9 cycles, with its one idle cycle
  // at offset idle_offset[path][block] of its window (8 leaves it after beat
  // 7). A path whose block 0 has no idle cycle inside starts a cycle later,
  // so beat 7 of block 0 comes in cycle 8 on every path.
  function automatic void sustained_schedule(int idle_offset[Paths][CaseBlocks]);
    bit idle  [];
    int phase;
    for (int path = 0; path < Paths; path++) begin
      phase = (idle_offset[path][0] == Beats) ? 1 : 0;
      for (int block = 0; block < CaseBlocks; block++) begin
        idle = new[Beats + 1];
        foreach (idle[offset]) idle[offset] = (offset == idle_offset[path][block]);
        place_block(path, block, phase + 9 * block, idle);
      end
    end
  endfunction

  // Every block's eight beats spread evenly over spacing cycles, one block
  // after another on every path
  function automatic void spread_schedule(int spacing);
    bit idle[];
    int credit;
    idle = new[spacing];
    credit = 0;
    foreach (idle[offset]) begin
      credit += Beats;
      idle[offset] = credit < spacing;
      if (!idle[offset]) credit -= spacing;
    end
    for (int path = 0; path < Paths; path++) begin
      for (int block = 0; block < CaseBlocks; block++) place_block(path, block, spacing * block, idle);
    end
  endfunction

  // Line rate: blocks at least 8 cycles apart, each window of spacing[path][block]
  // cycles with its idle cycles at random offsets. Eight blocks in 8-cycle
  // windows are within the burst bound of the interface specification.
  function automatic void line_rate_schedule(int spacing[Paths][CaseBlocks]);
    bit idle[];
    int start;
    int idle_left;
    int offset;
    for (int path = 0; path < Paths; path++) begin
      start = 0;
      for (int block = 0; block < CaseBlocks; block++) begin
        idle = new[spacing[path][block]];
        foreach (idle[index]) idle[index] = 1'b0;
        for (idle_left = spacing[path][block] - Beats; idle_left > 0;) begin
          offset = $urandom_range(spacing[path][block] - 1);
          if (!idle[offset]) begin
            idle[offset] = 1'b1;
            idle_left--;
          end
        end
        place_block(path, block, start, idle);
        start += spacing[path][block];
      end
    end
  endfunction

  // Paths escalated in one cycle, count of them, drawn at random or the
  // lowest paths
  function automatic void choose_escalated(int count, bit random_paths);
    int path;
    for (int chosen = 0; chosen < count;) begin
      path = random_paths ? $urandom_range(Paths - 1) : 2 * chosen;
      if (!escalated[path]) begin
        escalated[path] = 1'b1;
        chosen++;
      end
    end
  endfunction

  // Fewest copies that reached a decoder, by the count escalated
  localparam int KindSustained = 0;
  localparam int KindLineRate = 1;
  bit quiet = 1'b0;

  int sustained_fewest[Entries+1];
  int line_rate_fewest[Entries+1];
  int sustained_cases = 0;
  int line_rate_cases = 0;

  // Cases run, by rate, escalations of the cycle, copies lost and copies
  // abandoned while the load of an earlier copy ran
  covergroup case_cg with function sample (int kind, int count, int lost, bit abort_in_load);
    kind_cp: coverpoint kind {
      bins sustained = {KindSustained};
      bins line_rate = {KindLineRate};
    }
    count_cp: coverpoint count {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    lost_cp: coverpoint lost {
      bins none = {0};
      bins some = {[1 : Entries]};
    }
    abort_in_load_cp: coverpoint abort_in_load {
      bins none = {0};
      bins during_load = {1};
    }
    kind_count_cx: cross kind_cp, count_cp;
  endgroup

  case_cg case_coverage = new();

  // Turns the round robin to path turn (1 to 3) after reset. Paths 4 and up
  // take all entries but turn, and three cycles later paths 0 to turn ask
  // for the rest, so path turn is refused and the round robin goes on from
  // it. Every block is in slot 0 and must reach a decoder, but the refused one.
  localparam int TurnGap = 3;
  localparam int TurnLimit = 400;

  task automatic turn_round_robin(input string name, input int turn);
    bit taking[Paths];
    bit asking[Paths];
    int last;
    bit ended;
    for (int path = 0; path < Paths; path++) begin
      taking[path] = path >= 4 && path < 4 + Entries - turn;
      asking[path] = path <= turn;
      if (taking[path] || asking[path]) expected_block[path] = TurnBlock;
    end
    last = Beats - 1 + VerdictCycles + TurnGap;
    for (int t = 0; t <= last; t++) begin
      for (int path = 0; path < Paths; path++) begin
        hold_valid[path] = (taking[path] || asking[path]) && t < Beats;
        hold_beat[path*BeatW+:BeatW] = BeatW'(t < Beats ? t : 0);
        hold_slot[path*HoldSlotW+:HoldSlotW] = '0;
        hold_data[path*HoldW+:HoldW] = hold_word(path, TurnBlock, t < Beats ? t : 0);
        push_valid[path] = (taking[path] && t == Beats - 1 + VerdictCycles) ||
            (asking[path] && t == last);
        push_slot[path*HoldSlotW+:HoldSlotW] = '0;
        push_tag[path*TagW+:TagW] = TagW'(TurnBlock);
      end
      @(negedge clk);
    end
    hold_valid = '0;
    push_valid = '0;

    ended = 1'b0;
    for (int waited = 0; waited < TurnLimit && !ended; waited++) begin
      ended = occupancy == 0;
      for (int path = 0; path < Paths; path++) begin
        if ((taking[path] || asking[path]) && !loaded[path] && !dropped[path]) ended = 1'b0;
      end
      @(negedge clk);
    end
    for (int path = 0; path < Paths; path++) begin
      if (taking[path] || asking[path]) begin
        if (loaded[path] != (path != turn) || dropped[path] != (path == turn)) begin
          fail_check($sformatf(
                     "%s: turning escalation of path %0d loaded %0d and dropped %0d",
                     name,
                     path,
                     loaded[path],
                     dropped[path]
                     ));
        end else begin
          pass_check();
        end
      end
      expected_block[path] = 0;
    end
  endtask

  // Runs the schedule from reset, after turning the round robin to path turn
  // when turn is not 0. Every path pushes its block 0 when its verdict comes
  // if it is escalated, and the escalated blocks end together so their
  // verdicts come in one cycle.

  task automatic run_case(input string name, input int sure, input int kind, output int reached,
                          input int turn = 0);
    int count;
    int verdict_cycle;
    int slot[Paths];
    int first_slot[Paths];
    int ranked;
    int ranked_path;
    string outcome;

    count = 0;
    verdict_cycle = -1;
    for (int path = 0; path < Paths; path++) begin
      expected_block[path] = 0;
      slot[path] = 0;
      if (escalated[path]) begin
        count++;
        if (verdict_cycle < 0) verdict_cycle = last_beat_cycle[path] + VerdictCycles;
        if (last_beat_cycle[path] + VerdictCycles != verdict_cycle) begin
          fail_check($sformatf("%s: escalated blocks end in different cycles", name));
          return;
        end
      end
    end
    clear_outcomes();

    @(negedge clk);
    rst_n = 1'b0;
    hold_valid = '0;
    push_valid = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (turn != 0) begin
      turn_round_robin(name, turn);
      for (int path = 0; path <= turn; path++) slot[path] = 1;
      for (int path = 4; path < 4 + Entries - turn; path++) slot[path] = 1;
      clear_outcomes();
    end
    for (int path = 0; path < Paths; path++) first_slot[path] = slot[path];

    for (int t = 0; t < CaseCycles; t++) begin
      case_cycle = t;
      for (int path = 0; path < Paths; path++) begin
        hold_valid[path] = beat_at[path][t] >= 0;
        hold_beat[path*BeatW+:BeatW] = BeatW'(beat_at[path][t] < 0 ? 0 : beat_at[path][t]);
        hold_slot[path*HoldSlotW+:HoldSlotW] = HoldSlotW'(slot[path]);
        hold_data[path*HoldW+:HoldW] = hold_word(path, block_at[path][t], beat_at[path][t]);
        push_valid[path] = escalated[path] && t == verdict_cycle;
        push_slot[path*HoldSlotW+:HoldSlotW] = HoldSlotW'(first_slot[path]);
        push_tag[path*TagW+:TagW] = '0;
        if (beat_at[path][t] == Beats - 1) slot[path] = (slot[path] + 1) % HoldSlots;
      end
      @(negedge clk);
    end
    hold_valid = '0;
    push_valid = '0;

    // Every escalation ends once, and the first ones in round-robin order,
    // from path turn, reach a decoder
    ranked = 0;
    reached = 0;
    outcome = "";
    for (int step = 0; step < Paths; step++) begin
      ranked_path = (turn + step) % Paths;
      if (escalated[ranked_path]) begin
        if (loaded[ranked_path] == dropped[ranked_path]) begin
          fail_check($sformatf(
                     "%s: the escalation of path %0d ended %0d times",
                     name,
                     ranked_path,
                     loaded[ranked_path] + dropped[ranked_path]
                     ));
        end else begin
          pass_check();
        end
        if (loaded[ranked_path]) reached++;
        if (ranked < sure && !loaded[ranked_path]) begin
          fail_check($sformatf(
                     "%s: escalation %0d of %0d (path %0d) did not reach a decoder",
                     name,
                     ranked + 1,
                     count,
                     ranked_path
                     ));
        end else begin
          pass_check();
        end
        outcome = {outcome, $sformatf(
                   " %0d:%s", ranked_path, loaded[ranked_path] ? "decoded" : "dropped")};
        ranked++;
      end
    end
    case_coverage.sample(kind, count, count - reached, abort_in_load > 0);
    if (kind == KindLineRate) begin
      line_rate_cases++;
      if (reached < line_rate_fewest[count]) line_rate_fewest[count] = reached;
    end else if (kind == KindSustained) begin
      sustained_cases++;
      if (reached < sustained_fewest[count]) sustained_fewest[count] = reached;
    end
    if (!quiet)
      $display(
          "tb_esc_queue: %s, %0d escalated, %0d reached a decoder:%s", name, count, reached, outcome
      );
  endtask

  initial begin
    int idle_offset[Paths][CaseBlocks];
    int spacing[Paths][CaseBlocks];
    int finish_pattern[int];
    int seed;
    int reached;
    int second_lost;
    int cases;
    bit idle[];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int count = 0; count <= Entries; count++) begin
      sustained_fewest[count] = Paths;
      line_rate_fewest[count] = Paths;
    end
    hold_valid = '0;
    hold_beat  = '0;
    hold_slot  = '0;
    for (int path = 0; path < Paths; path++) hold_data[path*HoldW+:HoldW] = '0;
    push_valid = '0;
    push_slot  = '0;
    push_tag   = '0;

    // Sustained rate, every block with its idle cycle after beat 7 and then
    // at each other offset on every path, one to four escalations
    for (int offset = 0; offset <= Beats; offset++) begin
      for (int count = 1; count <= Entries; count++) begin
        clear_schedule();
        foreach (idle_offset[path, block])
        idle_offset[path][block] = (offset + Beats) % (Beats + 1);
        sustained_schedule(idle_offset);
        choose_escalated(count, 1'b0);
        run_case($sformatf("sustained, idle offset %0d", (offset + Beats) % (Beats + 1)),
                 SureSustained, KindSustained, reached);
      end
    end

    // Two escalations at the sustained rate, every placement of the idle
    // cycles that matter. The first copy depends only on its own path, the
    // second on its own path and the cycle in which the first ends, so every
    // placement on path 0 is run alone and one placement for each cycle in
    // which its copy ends is then run against every placement on path 1.
    // Block 0 has its idle cycle inside or after beat 7, blocks 3 to 5 meet
    // the copies, and block 6 ends the hold time.
    quiet = 1'b1;
    for (int index = 0; index < 2 * 9 * 9 * 9; index++) begin
      clear_schedule();
      foreach (idle_offset[path, block]) idle_offset[path][block] = Beats;
      place_idle(idle_offset, 0, index);
      sustained_schedule(idle_offset);
      escalated[0] = 1'b1;
      run_case("sustained, path 0 alone", SureSustained, KindSustained, reached);
      if (!finish_pattern.exists(last_word[0])) finish_pattern[last_word[0]] = index;
    end
    cases = 0;
    foreach (finish_pattern[finish]) begin
      for (int index = 0; index < 2 * 9 * 9 * 9 * 2; index++) begin
        clear_schedule();
        foreach (idle_offset[path, block]) idle_offset[path][block] = Beats;
        place_idle(idle_offset, 0, finish_pattern[finish]);
        place_idle(idle_offset, 1, index);
        idle_offset[1][6] = (index / 1458 == 0) ? Beats : 0;
        sustained_schedule(idle_offset);
        escalated[0] = 1'b1;
        escalated[1] = 1'b1;
        run_case("sustained, every placement on paths 0 and 1", SureSustained, KindSustained,
                 reached);
        cases++;
      end
    end
    quiet = 1'b0;
    $display("tb_esc_queue: the first copy alone ended in %0d different cycles, %0d cases of two",
             finish_pattern.num(), cases);

    // Line rate at its worst for the hold time, every block 8 cycles after
    // the one before
    for (int count = 1; count <= Entries; count++) begin
      clear_schedule();
      foreach (spacing[path, block]) spacing[path][block] = Beats;
      line_rate_schedule(spacing);
      choose_escalated(count, 1'b0);
      run_case("line rate, 8-cycle burst", SureLineRate, KindLineRate, reached);
    end

    // Line rate with two idle cycles in blocks 3 and 4 of path 0, every
    // placement, while path 2 runs the 8-cycle burst. Idle cycles slow the
    // first copy, so the second, whose hold time is the burst's, can be lost.
    quiet = 1'b1;
    second_lost = 0;
    cases = 0;
    for (int first = 0; first < 10 * 10; first++) begin
      for (int second = 0; second < 10 * 10; second++) begin
        if (first / 10 < first % 10 && second / 10 < second % 10) begin
          clear_schedule();
          foreach (spacing[path, block]) spacing[path][block] = Beats;
          spacing[0][3] = Beats + 2;
          spacing[0][4] = Beats + 2;
          line_rate_schedule(spacing);
          for (int t = 3 * Beats; t < 3 * Beats + 2 * (Beats + 2); t++) begin
            beat_at[0][t]  = -1;
            block_at[0][t] = -1;
          end
          for (int block = 3; block <= 4; block++) begin
            idle = new[Beats + 2];
            foreach (idle[offset]) begin
              idle[offset] = (block == 3) ? (offset == first / 10 || offset == first % 10) :
                  (offset == second / 10 || offset == second % 10);
            end
            place_block(0, block, 3 * Beats + (block - 3) * (Beats + 2), idle);
          end
          choose_escalated(2, 1'b0);
          run_case("line rate, idle cycles on path 0", SureLineRate, KindLineRate, reached);
          if (reached < 2) second_lost++;
          cases++;
        end
      end
    end
    quiet = 1'b0;
    $display(
        "tb_esc_queue: line rate, idle cycles on path 0: the second copy lost in %0d of %0d cases",
        second_lost, cases);

    // Four escalations in one cycle on paths 0 to 3 with the round robin
    // turned to path 2, so the copies go 2, 3, 0 and 1 and the last one is
    // older in grant order than the first. Blocks of eight beats in 11
    // cycles give the first three copies time to finish, and path 1's copy
    // is abandoned while path 2's load runs between the copy words.
    clear_schedule();
    spread_schedule(TurnSpacing);
    for (int path = 0; path < 4; path++) escalated[path] = 1'b1;
    run_case("blocks every 11 cycles, four after a turn to path 2", SureSustained, KindSustained,
             reached, 2);
    if (copy_rank[2] != 0 || copy_rank[3] != 1 || copy_rank[0] != 2 || copy_rank[1] != 3) begin
      fail_check($sformatf(
                 "four after a turn: paths 0 to 3 took the write port %0d, %0d, %0d and %0d, not 2, 3, 0 and 1",
                 copy_rank[0],
                 copy_rank[1],
                 copy_rank[2],
                 copy_rank[3]
                 ));
    end else begin
      pass_check();
    end
    if (abort_path != 1 || abort_load_path != 2 || !loaded[0]) begin
      fail_check($sformatf(
                 "four after a turn: copy of path %0d abandoned during the load of path %0d, not path 1 during path 2's with path 0 decoded",
                 abort_path,
                 abort_load_path
                 ));
    end else begin
      pass_check();
    end
    $display("tb_esc_queue: four after a turn: path %0d abandoned at load beat %0d of path %0d",
             abort_path, abort_beat, abort_load_path);

    // Random idle offsets and spacings on random paths
    for (int index = 0; index < RandomCases; index++) begin
      int count;
      count = $urandom_range(Entries, 2);
      clear_schedule();
      foreach (idle_offset[path, block]) idle_offset[path][block] = $urandom_range(Beats);
      sustained_schedule(idle_offset);
      choose_escalated(count, 1'b1);
      run_case($sformatf("sustained, random case %0d", index), SureSustained, KindSustained,
               reached);

      clear_schedule();
      foreach (spacing[path, block]) begin
        spacing[path][block] = (block == 0) ? Beats :
            Beats + (($urandom_range(3) == 0) ? $urandom_range(3, 1) : 0);
      end
      line_rate_schedule(spacing);
      choose_escalated(count, 1'b1);
      run_case($sformatf("line rate, random case %0d", index), SureLineRate, KindLineRate, reached);
    end

    for (int count = 1; count <= Entries; count++) begin
      $display(
          "tb_esc_queue: %0d escalated in one cycle: at least %0d reached a decoder at the sustained rate, %0d at the line rate",
          count, sustained_fewest[count], line_rate_fewest[count]);
    end
    $display("tb_esc_queue: %0d sustained and %0d line-rate cases", sustained_cases,
             line_rate_cases);
    finish_test();
  end

endmodule

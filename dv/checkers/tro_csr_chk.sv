`include "tro_defs.vh"
`include "tro_csr_map.vh"

// Checker for tro_csr: APB handshake with its wait state, response timing,
// interrupt bits and their events, status reads, settings on their ports, the
// counters against a shadow copy kept from the bus and the steps, and the
// copies of the counters' write selects.
// Reset is synchronous, so properties are qualified with rst_n as sampled.
module tro_csr_chk #(
    parameter PATHS        = `TRO_PATHS,
    parameter BUNDLES      = `TRO_BUNDLES,
    parameter WRITE_COPIES = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [`TRO_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`TRO_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [`TRO_APB_DATA_W-1:0] s_apb_prdata,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic                       irq,

    // Settings
    input logic [              3:0] cfg_health_shift,
    input logic [              7:0] cfg_escalate_weight,
    input logic [              7:0] cfg_nak_weight,
    input logic [              7:0] cfg_timeout_weight,
    input logic [             15:0] cfg_degrade_threshold,
    input logic [             15:0] cfg_recover_threshold,
    input logic [             15:0] cfg_down_threshold,
    input logic [              3:0] cfg_down_timeouts,
    input logic [             19:0] cfg_health_hold,
    input logic [              7:0] cfg_low_load,
    input logic [              7:0] cfg_high_load,
    input logic [              7:0] cfg_park_hold,
    input logic [             19:0] cfg_drain_limit,
    input logic [ `TRO_SLOT_ID_W:0] cfg_backlog_limit,
    input logic [`TRO_WEIGHT_W-1:0] cfg_weight_active,
    input logic [`TRO_WEIGHT_W-1:0] cfg_weight_degraded,
    input logic [             15:0] cfg_timer_limit,
    input logic [             23:0] cfg_bundle_timeout,
    input logic [             19:0] cfg_power_timeout,
    input logic [             19:0] cfg_wake_timeout,
    input logic [             19:0] cfg_holdoff,
    input logic [              9:0] cfg_silence_limit,
    input logic [PATHS-1:0] cfg_path_enable,
    input logic [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input logic [PATHS*`TRO_POSITION_W-1:0] cfg_path_position,

    // Status and events
    input logic [PATHS*`TRO_PSTATE_W-1:0] path_state,
    input logic [PATHS-1:0] lock,
    input logic [PATHS*`TRO_LANES-1:0] lane_lock,
    input logic [PATHS*`TRO_TX_STATE_W-1:0] tx_state,
    input logic [PATHS*`TRO_TX_STATE_W-1:0] partner_tx_state,
    input logic [PATHS-1:0] park,
    input logic [PATHS-1:0] partner_park,
    input logic [PATHS-1:0] own_degraded,
    input logic [PATHS-1:0] partner_degraded,
    input logic [PATHS*`TRO_HEALTH_W-1:0] health,
    input logic [PATHS*3-1:0] path_pending,
    input logic [BUNDLES*`TRO_POSITIONS-1:0] bundle_usable,
    input logic [BUNDLES*`TRO_POSITIONS-1:0] bundle_parked,
    input logic [BUNDLES-1:0] bundle_requesting,
    input logic [BUNDLES-1:0] bundle_answering,
    input logic [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] bundle_load,
    input logic [2:0] esc_occupancy,
    input logic [`TRO_SOFT_DECODERS-1:0] soft_busy,
    input logic [`TRO_SOFT_DECODERS*4-1:0] soft_half_iterations,
    input logic [PATHS*(`TRO_REPLAY_ID_W+1)-1:0] replay_data_used,
    input logic [PATHS*`TRO_PSN_W-1:0] replay_psn_open,
    input logic [BUNDLES*`TRO_VCS*(`TRO_SLOT_ID_W+1)-1:0] backlog,
    input logic [PATHS-1:0] ev_down,
    input logic [PATHS-1:0] ev_mismatch,
    input logic [PATHS-1:0] ev_power_timeout,
    input logic [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_over_credit,
    input logic [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_unrouted,
    input logic [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_timeout_discard,
    input logic [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_init_discard,

    // Internals
    input logic [7:0] irq_raw_reg,
    input logic [7:0] irq_enable_reg,
    input logic [7:0] irq_set,
    input logic [7:0] irq_clear,
    input logic [PATHS*15*8-1:0] path_steps,
    input logic [PATHS*15*`TRO_APB_DATA_W-1:0] path_counts,
    input logic [BUNDLES*5*`TRO_EVENT_AMOUNT_W-1:0] bundle_steps,
    input logic [BUNDLES*5*`TRO_APB_DATA_W-1:0] bundle_counts,
    input logic [PATHS*2*4-1:0] rx_steps,
    input logic [PATHS*2*`TRO_APB_DATA_W-1:0] rx_counts,
    input logic [3:0] esc_refused_step,
    input logic [`TRO_APB_DATA_W-1:0] esc_refused_count,

    // Counter write decodes and the registered copies of their selects
    input logic path_write,
    input logic [`TRO_CSR_PATH_CNT_SPAN_W-1:0] path_slot,
    input logic [PATHS*15*WRITE_COPIES-1:0] path_write_selects,
    input logic bundle_write,
    input logic [`TRO_CSR_BUNDLE_CNT_SPAN_W-1:0] bundle_slot,
    input logic [BUNDLES*5*WRITE_COPIES-1:0] bundle_write_selects,
    input logic rx_write,
    input logic [`TRO_CSR_RX_CNT_SPAN_W-1:0] rx_slot,
    input logic [PATHS*2*WRITE_COPIES-1:0] rx_write_selects,
    input logic esc_write,
    input logic [WRITE_COPIES-1:0] esc_write_selects
);

  localparam int DataW = `TRO_APB_DATA_W;
  localparam int AmountW = `TRO_EVENT_AMOUNT_W;
  localparam int PathStepW = 8;
  localparam int PathCounterCount = 15;
  localparam int BundleCounterCount = 5;
  localparam int RxCounterCount = 2;
  localparam int SmallStepW = 4;
  localparam int PathSlotW = `TRO_CSR_PATH_CNT_SPAN_W;
  localparam int BundleSlotW = `TRO_CSR_BUNDLE_CNT_SPAN_W;
  localparam int RxSlotW = `TRO_CSR_RX_CNT_SPAN_W;
  localparam int PathCounters = PATHS * PathCounterCount;
  localparam int BundleCounters = BUNDLES * BundleCounterCount;
  localparam int RxCounters = PATHS * RxCounterCount;
  localparam int RxCounterFirst = PathCounters + BundleCounters;
  localparam int EscRefusedCounter = RxCounterFirst + RxCounters;
  localparam int Counters = EscRefusedCounter + 1;
  localparam logic [DataW-1:0] CountMax = '1;

  // Word numbers of the map
  localparam int IrqRawWord = 5;
  localparam int IrqStatusWord = 7;
  localparam int PathCfgWord = 16;
  localparam int PathStatusWord = 24;
  localparam int BundleStatusWord = 56;
  localparam int HealthCfgWord = 64;
  localparam int PathCntWord = 128;
  localparam int BundleCntWord = 256;
  localparam int EscStatusWord = 8;
  localparam int EscRefusedWord = 9;
  localparam int SoftStatusWord = 10;
  localparam int SilenceLimitWord = 78;
  localparam int PathQueueWord = 320;
  localparam int BacklogWord = 336;
  localparam int RxCntWord = 352;
  localparam int Settings = 15;

  // Interrupt bits
  localparam int IrqOverCredit = 0;
  localparam int IrqUnrouted = 1;
  localparam int IrqBundleTimeout = 2;
  localparam int IrqPathDown = 3;
  localparam int IrqMismatch = 4;
  localparam int IrqPowerTimeout = 5;
  localparam int IrqInitDiscard = 6;
  localparam int IrqSaturated = 7;

  logic access;
  logic first_cycle;
  logic done;
  logic read_done;
  int word;
  int counter_number;
  logic [DataW-1:0] shadow[Counters];
  logic [DataW-1:0] expected_next[Counters];
  logic [PathStepW-1:0] steps[Counters];
  logic [DataW-1:0] counts[Counters];
  logic reached_any;

  assign access = s_apb_psel && s_apb_penable;
  assign first_cycle = access && !s_apb_pready;
  assign done = access && s_apb_pready;
  assign read_done = done && !s_apb_pwrite && !s_apb_pslverr;
  assign word = int'(s_apb_paddr[`TRO_APB_ADDR_W-1:2]);

  initial begin
    a_map_sizes :
    assert (PATHS >= 1 && PATHS <= 8 && BUNDLES >= 1 && BUNDLES <= 4)
    else $error("tro_csr: %0d paths and %0d bundles do not fit the register map", PATHS, BUNDLES);
  end

  // Counter number of the addressed word, or -1
  always_comb begin
    counter_number = -1;
    if (s_apb_paddr[1:0] == 2'b00) begin
      if (word >= PathCntWord && word < BundleCntWord && (word - PathCntWord) / 16 < PATHS &&
          (word - PathCntWord) % 16 < PathCounterCount) begin
        counter_number = ((word - PathCntWord) / 16) * PathCounterCount + (word - PathCntWord) % 16;
      end else if (word >= BundleCntWord && word < BundleCntWord + 32 &&
                   (word - BundleCntWord) / 8 < BUNDLES &&
                   (word - BundleCntWord) % 8 < BundleCounterCount) begin
        counter_number = PathCounters + ((word - BundleCntWord) / 8) * BundleCounterCount +
            (word - BundleCntWord) % 8;
      end else if (word >= RxCntWord && word < RxCntWord + RxCounters) begin
        counter_number = RxCounterFirst + word - RxCntWord;
      end else if (word == EscRefusedWord) begin
        counter_number = EscRefusedCounter;
      end
    end
  end

  // Shadow counters: a completed write loads its data plus the step of the
  // same cycle, and every value saturates
  always_comb begin
    reached_any = 1'b0;
    for (int counter = 0; counter < Counters; counter++) begin
      logic [  DataW:0] sum;
      logic [DataW-1:0] base;
      if (counter < PathCounters) begin
        steps[counter]  = path_steps[counter*PathStepW+:PathStepW];
        counts[counter] = path_counts[counter*DataW+:DataW];
      end else if (counter < RxCounterFirst) begin
        steps[counter]  = PathStepW'(bundle_steps[(counter-PathCounters)*AmountW+:AmountW]);
        counts[counter] = bundle_counts[(counter-PathCounters)*DataW+:DataW];
      end else if (counter < EscRefusedCounter) begin
        steps[counter]  = PathStepW'(rx_steps[(counter-RxCounterFirst)*SmallStepW+:SmallStepW]);
        counts[counter] = rx_counts[(counter-RxCounterFirst)*DataW+:DataW];
      end else begin
        steps[counter]  = PathStepW'(esc_refused_step);
        counts[counter] = esc_refused_count;
      end
      base = (done && s_apb_pwrite && !s_apb_pslverr && counter_number == counter) ?
          s_apb_pwdata : shadow[counter];
      sum = {1'b0, base} + {{(DataW + 1 - PathStepW) {1'b0}}, steps[counter]};
      expected_next[counter] = sum[DataW] ? CountMax : sum[DataW-1:0];
      if (expected_next[counter] == CountMax && shadow[counter] != CountMax) reached_any = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int counter = 0; counter < Counters; counter++) begin
      shadow[counter] <= rst_n ? expected_next[counter] : '0;
    end
  end

  // APB handshake
  a_enable_follows_setup :
  assert property (@(posedge clk) rst_n && s_apb_psel && !s_apb_penable |=> !rst_n || access)
  else $error("tro_csr: setup phase not followed by an access phase");

  a_enable_needs_select :
  assert property (@(posedge clk) rst_n && s_apb_penable |-> s_apb_psel)
  else $error("tro_csr: PENABLE without PSEL");

  a_request_stable :
  assert property (@(posedge clk) rst_n && s_apb_psel && !s_apb_penable |=> !rst_n || ($stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && (!s_apb_pwrite || $stable(
      s_apb_pwdata
  ))))
  else $error("tro_csr: address, direction or write data changed in the access phase");

  a_ready_in_access :
  assert property (@(posedge clk) s_apb_pready |-> access)
  else $error("tro_csr: PREADY outside an access phase");

  // One wait state: PREADY low in the first access cycle, high in the second
  a_wait_state :
  assert property (@(posedge clk) rst_n && s_apb_psel && !s_apb_penable |=> !rst_n || !s_apb_pready)
  else $error("tro_csr: access phase without its wait state");

  a_ready_second :
  assert property (@(posedge clk) rst_n && first_cycle |=> !rst_n || s_apb_pready)
  else $error("tro_csr: no PREADY in the second access cycle");

  a_ready_single :
  assert property (@(posedge clk) s_apb_pready |=> !s_apb_pready)
  else $error("tro_csr: PREADY high in two cycles running");

  a_no_error_in_wait :
  assert property (@(posedge clk) first_cycle |-> !s_apb_pslverr)
  else $error("tro_csr: PSLVERR in the wait state");

  a_error_with_ready :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_pready)
  else $error("tro_csr: PSLVERR without PREADY");

  a_error_reads_zero :
  assert property (@(posedge clk) done && s_apb_pslverr && !s_apb_pwrite |-> s_apb_prdata == 0)
  else $error("tro_csr: failed read returned %h", $sampled(s_apb_prdata));

  a_unaligned_error :
  assert property (@(posedge clk) done && s_apb_paddr[1:0] != 2'b00 |-> s_apb_pslverr)
  else $error("tro_csr: unaligned access at %h completed without PSLVERR", $sampled(s_apb_paddr));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !s_apb_pslverr && !irq)
  else $error("tro_csr: response or interrupt driven in reset");

  // Interrupt bits: a hardware set wins over a clear of the same cycle
  for (genvar bit_index = 0; bit_index < 8; bit_index++) begin : g_irq_bit
    a_set_wins :
    assert property (@(posedge clk) rst_n && irq_set[bit_index] |=> !rst_n || irq_raw_reg[bit_index])
    else $error("tro_csr: interrupt bit %0d lost its set", bit_index);

    a_clear :
    assert property (@(posedge clk) rst_n && irq_clear[bit_index] && !irq_set[bit_index] |=>
        !irq_raw_reg[bit_index])
    else $error("tro_csr: interrupt bit %0d survived its clear", bit_index);

    a_sticky :
    assert property (@(posedge clk) rst_n && irq_raw_reg[bit_index] && !irq_clear[bit_index] |=>
        !rst_n || irq_raw_reg[bit_index])
    else $error("tro_csr: interrupt bit %0d dropped without a clear", bit_index);

    a_no_spurious_set :
    assert property (@(posedge clk) rst_n && !irq_raw_reg[bit_index] && !irq_set[bit_index] |=>
        !irq_raw_reg[bit_index])
    else $error("tro_csr: interrupt bit %0d set without an event", bit_index);
  end

  // Interrupt events, each from its counter event. A bundle timeout also
  // shows as a bundle that starts requesting initialization again.
  logic [BUNDLES-1:0] requesting_before;
  always_ff @(posedge clk) requesting_before <= !rst_n ? '1 : bundle_requesting;

  a_irq_events :
  assert property (@(posedge clk) rst_n |->
      irq_set[IrqOverCredit] == (ev_over_credit != 0) &&
      irq_set[IrqUnrouted] == (ev_unrouted != 0) &&
      irq_set[IrqBundleTimeout] == (ev_timeout_discard != 0
          || (bundle_requesting & ~requesting_before) != 0) &&
      irq_set[IrqPathDown] == (ev_down != 0) &&
      irq_set[IrqMismatch] == (ev_mismatch != 0) &&
      irq_set[IrqPowerTimeout] == (ev_power_timeout != 0) &&
      irq_set[IrqInitDiscard] == (ev_init_discard != 0) &&
      irq_set[IrqSaturated] == reached_any)
  else $error("tro_csr: interrupt events %b do not follow the counter events", $sampled(irq_set));

  a_irq_level :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> irq == $past(
      |(irq_raw_reg & irq_enable_reg)
  ))
  else $error("tro_csr: irq %0d does not follow IRQ_STATUS", $sampled(irq));

  // Counters against the shadow every cycle, and reads against the values of
  // the first access cycle
  for (genvar counter = 0; counter < Counters; counter++) begin : g_counter
    a_count :
    assert property (@(posedge clk) rst_n |-> counts[counter] == shadow[counter])
    else $error("tro_csr: counter %0d holds %h, expected %h", counter, counts[counter], shadow[counter]);
  end

  // Every copy of a counter's write select equals the decode it is
  // registered from
  for (genvar counter = 0; counter < PathCounters; counter++) begin : g_path_write
    localparam int Slot = (counter / PathCounterCount) * 16 + counter % PathCounterCount;
    a_path_write_copies :
    assert property (@(posedge clk) rst_n |->
        path_write_selects[counter*WRITE_COPIES+:WRITE_COPIES] ==
        {WRITE_COPIES{$past(rst_n && path_write && path_slot == PathSlotW'(Slot))}})
    else $error("tro_csr: write select copies %b of path counter %0d", $sampled(
        path_write_selects[counter*WRITE_COPIES+:WRITE_COPIES]), counter);
  end

  for (genvar counter = 0; counter < BundleCounters; counter++) begin : g_bundle_write
    localparam int Slot = (counter / BundleCounterCount) * 8 + counter % BundleCounterCount;
    a_bundle_write_copies :
    assert property (@(posedge clk) rst_n |->
        bundle_write_selects[counter*WRITE_COPIES+:WRITE_COPIES] ==
        {WRITE_COPIES{$past(rst_n && bundle_write && bundle_slot == BundleSlotW'(Slot))}})
    else $error("tro_csr: write select copies %b of bundle counter %0d", $sampled(
        bundle_write_selects[counter*WRITE_COPIES+:WRITE_COPIES]), counter);
  end

  for (genvar counter = 0; counter < RxCounters; counter++) begin : g_rx_write
    a_rx_write_copies :
    assert property (@(posedge clk) rst_n |->
        rx_write_selects[counter*WRITE_COPIES+:WRITE_COPIES] ==
        {WRITE_COPIES{$past(rst_n && rx_write && rx_slot == RxSlotW'(counter))}})
    else $error("tro_csr: write select copies %b of receive counter %0d", $sampled(
        rx_write_selects[counter*WRITE_COPIES+:WRITE_COPIES]), counter);
  end

  a_esc_write_copies :
  assert property (@(posedge clk) rst_n |->
      esc_write_selects == {WRITE_COPIES{$past(rst_n && esc_write)}})
  else $error("tro_csr: write select copies %b of the refusal counter", $sampled(esc_write_selects));

  logic [DataW-1:0] counter_at_access;
  logic [7:0] irq_raw_at_access;
  logic [7:0] irq_enable_at_access;
  always_ff @(posedge clk) begin
    if (first_cycle) begin
      counter_at_access <= counter_number >= 0 ? shadow[counter_number] : '0;
      irq_raw_at_access <= irq_raw_reg;
      irq_enable_at_access <= irq_enable_reg;
    end
  end

  a_counter_read :
  assert property (@(posedge clk) done && !s_apb_pwrite && counter_number >= 0 |->
      !s_apb_pslverr && s_apb_prdata == counter_at_access)
  else $error("tro_csr: counter read %h at %h", $sampled(s_apb_prdata), $sampled(s_apb_paddr));

  a_irq_raw_read :
  assert property (@(posedge clk) done && !s_apb_pwrite && word == IrqRawWord &&
      s_apb_paddr[1:0] == 2'b00 |-> s_apb_prdata == {24'd0, irq_raw_at_access})
  else
    $error(
        "tro_csr: IRQ_RAW read %h, held %h", $sampled(s_apb_prdata), $sampled(irq_raw_at_access)
    );

  a_irq_status_read :
  assert property (@(posedge clk) done && !s_apb_pwrite && word == IrqStatusWord &&
      s_apb_paddr[1:0] == 2'b00 |-> s_apb_prdata == {24'd0, irq_raw_at_access & irq_enable_at_access})
  else $error("tro_csr: IRQ_STATUS read %h", $sampled(s_apb_prdata));

  // Status words as the map places the fields
  logic [DataW-1:0] path_status  [  PATHS];
  logic [DataW-1:0] bundle_status[BUNDLES];
  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      path_status[p] = {
        health[p*`TRO_HEALTH_W+:`TRO_HEALTH_W],
        partner_degraded[p],
        own_degraded[p],
        partner_park[p],
        park[p],
        partner_tx_state[p*`TRO_TX_STATE_W+:`TRO_TX_STATE_W],
        tx_state[p*`TRO_TX_STATE_W+:`TRO_TX_STATE_W],
        lane_lock[p*`TRO_LANES+:`TRO_LANES],
        lock[p],
        path_state[p*`TRO_PSTATE_W+:`TRO_PSTATE_W]
      };
    end
    for (int b = 0; b < BUNDLES; b++) begin
      bundle_status[b] = {
        6'd0,
        bundle_load[b*(`TRO_SLOT_ID_W+1)+:`TRO_SLOT_ID_W+1],
        6'd0,
        bundle_answering[b],
        bundle_requesting[b],
        bundle_parked[b*`TRO_POSITIONS+:`TRO_POSITIONS],
        bundle_usable[b*`TRO_POSITIONS+:`TRO_POSITIONS]
      };
    end
  end

  // Status reads return the inputs of the first access cycle
  logic [DataW-1:0] status_expected;
  logic status_word;
  always_comb begin
    status_word = s_apb_paddr[1:0] == 2'b00 && ((word >= PathStatusWord &&
        word < PathStatusWord + PATHS) || (word >= BundleStatusWord &&
        word < BundleStatusWord + BUNDLES) || word == EscStatusWord || (word >= SoftStatusWord &&
        word < SoftStatusWord + `TRO_SOFT_DECODERS) || (word >= PathQueueWord &&
        word < PathQueueWord + PATHS) || (word >= BacklogWord &&
        word < BacklogWord + BUNDLES * `TRO_VCS));
  end

  always_ff @(posedge clk) begin
    if (first_cycle) begin
      status_expected <= '0;
      if (word >= PathStatusWord && word < PathStatusWord + PATHS) begin
        status_expected <= path_status[word-PathStatusWord];
      end else if (word >= BundleStatusWord && word < BundleStatusWord + BUNDLES) begin
        status_expected <= bundle_status[word-BundleStatusWord];
      end else if (word == EscStatusWord) begin
        status_expected <= DataW'(esc_occupancy);
      end else if (word >= SoftStatusWord && word < SoftStatusWord + `TRO_SOFT_DECODERS) begin
        status_expected <= {
          24'd0, soft_half_iterations[(word-SoftStatusWord)*4+:4], 3'd0, soft_busy[word-SoftStatusWord]
        };
      end else if (word >= PathQueueWord && word < PathQueueWord + PATHS) begin
        status_expected <= {
          9'd0,
          replay_psn_open[(word-PathQueueWord)*`TRO_PSN_W+:`TRO_PSN_W],
          2'd0,
          replay_data_used[(word-PathQueueWord)*(`TRO_REPLAY_ID_W+1)+:`TRO_REPLAY_ID_W+1],
          5'd0,
          path_pending[(word-PathQueueWord)*3+:3]
        };
      end else if (word >= BacklogWord && word < BacklogWord + BUNDLES * `TRO_VCS) begin
        status_expected <= DataW'(
            backlog[(word-BacklogWord)*(`TRO_SLOT_ID_W+1)+:`TRO_SLOT_ID_W+1]);
      end
    end
  end

  a_status_read :
  assert property (@(posedge clk) read_done && status_word |-> s_apb_prdata == status_expected)
  else
    $error(
        "tro_csr: status read %h at %h, inputs were %h",
        $sampled(
            s_apb_prdata
        ),
        $sampled(
            s_apb_paddr
        ),
        $sampled(
            status_expected
        )
    );

  // Settings read back exactly what their ports carry
  logic [DataW-1:0] setting_ports[Settings];
  always_comb begin
    for (int setting = 0; setting < Settings; setting++) setting_ports[setting] = '0;
    setting_ports[0] = {
      cfg_timeout_weight, cfg_nak_weight, cfg_escalate_weight, 4'd0, cfg_health_shift
    };
    setting_ports[1] = {cfg_recover_threshold, cfg_degrade_threshold};
    setting_ports[2] = {12'd0, cfg_down_timeouts, cfg_down_threshold};
    setting_ports[3] = DataW'(cfg_health_hold);
    setting_ports[4] = {16'd0, cfg_high_load, cfg_low_load};
    setting_ports[5] = DataW'(cfg_park_hold);
    setting_ports[6] = DataW'(cfg_drain_limit);
    setting_ports[7] = DataW'(cfg_backlog_limit);
    setting_ports[8] = {19'd0, cfg_weight_degraded, 3'd0, cfg_weight_active};
    setting_ports[9] = DataW'(cfg_timer_limit);
    setting_ports[10] = DataW'(cfg_bundle_timeout);
    setting_ports[11] = DataW'(cfg_power_timeout);
    setting_ports[12] = DataW'(cfg_wake_timeout);
    setting_ports[13] = DataW'(cfg_holdoff);
    setting_ports[14] = DataW'(cfg_silence_limit);
  end

  a_setting_read :
  assert property (@(posedge clk) read_done && word >= HealthCfgWord &&
      word < HealthCfgWord + Settings |-> s_apb_prdata == setting_ports[word-HealthCfgWord])
  else
    $error(
        "tro_csr: setting read %h at %h, ports carry %h",
        $sampled(
            s_apb_prdata
        ),
        $sampled(
            s_apb_paddr
        ),
        setting_ports[word-HealthCfgWord]
    );

  // A zero in the receive silence limit is refused
  a_silence_zero_refused :
  assert property (@(posedge clk) done && s_apb_pwrite && word == SilenceLimitWord &&
      s_apb_paddr[1:0] == 2'b00 && s_apb_pwdata[9:0] == 0 |-> s_apb_pslverr)
  else $error("tro_csr: zero SILENCE_LIMIT accepted");

  // A placement change of a path that is not down, or has a pending block,
  // is refused as the first access cycle finds it
  logic [`TRO_PATH_ID_W-1:0] cfg_path;
  logic placement_change;
  logic path_busy;
  assign cfg_path = `TRO_PATH_ID_W'(word - PathCfgWord);
  always_comb begin
    placement_change = 1'b0;
    path_busy = 1'b0;
    if (word >= PathCfgWord && word < PathCfgWord + PATHS) begin
      placement_change =
          s_apb_pwdata[5:4] != cfg_path_bundle[cfg_path*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] ||
          s_apb_pwdata[9:8] != cfg_path_position[cfg_path*`TRO_POSITION_W+:`TRO_POSITION_W];
      path_busy = path_pending[cfg_path*3+:3] != 0 ||
          path_state[cfg_path*`TRO_PSTATE_W+:`TRO_PSTATE_W] != `TRO_PSTATE_DOWN;
    end
  end

  a_placement_refused :
  assert property (@(posedge clk) rst_n && first_cycle && s_apb_pwrite &&
      s_apb_paddr[1:0] == 2'b00 && placement_change && path_busy |=> !rst_n || s_apb_pslverr)
  else $error("tro_csr: placement change of a busy path accepted at %h", $sampled(s_apb_paddr));

  // Two enabled paths never share a bundle and position
  for (genvar first = 0; first < PATHS; first++) begin : g_first
    for (genvar second = first + 1; second < PATHS; second++) begin : g_second
      a_placement_unique :
      assert property (@(posedge clk) rst_n && cfg_path_enable[first] && cfg_path_enable[second]
          |-> cfg_path_bundle[first*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] !=
          cfg_path_bundle[second*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] ||
          cfg_path_position[first*`TRO_POSITION_W+:`TRO_POSITION_W] !=
          cfg_path_position[second*`TRO_POSITION_W+:`TRO_POSITION_W])
      else $error("tro_csr: paths %0d and %0d share a bundle and position", first, second);
    end
  end

endmodule

bind tro_csr tro_csr_chk #(
    .PATHS  (PATHS),
    .BUNDLES(BUNDLES)
) u_tro_csr_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_apb_psel           (s_apb_psel),
    .s_apb_penable        (s_apb_penable),
    .s_apb_pwrite         (s_apb_pwrite),
    .s_apb_paddr          (s_apb_paddr),
    .s_apb_pwdata         (s_apb_pwdata),
    .s_apb_prdata         (s_apb_prdata),
    .s_apb_pready         (s_apb_pready),
    .s_apb_pslverr        (s_apb_pslverr),
    .irq                  (irq),
    .cfg_health_shift     (cfg_health_shift),
    .cfg_escalate_weight  (cfg_escalate_weight),
    .cfg_nak_weight       (cfg_nak_weight),
    .cfg_timeout_weight   (cfg_timeout_weight),
    .cfg_degrade_threshold(cfg_degrade_threshold),
    .cfg_recover_threshold(cfg_recover_threshold),
    .cfg_down_threshold   (cfg_down_threshold),
    .cfg_down_timeouts    (cfg_down_timeouts),
    .cfg_health_hold      (cfg_health_hold),
    .cfg_low_load         (cfg_low_load),
    .cfg_high_load        (cfg_high_load),
    .cfg_park_hold        (cfg_park_hold),
    .cfg_drain_limit      (cfg_drain_limit),
    .cfg_backlog_limit    (cfg_backlog_limit),
    .cfg_weight_active    (cfg_weight_active),
    .cfg_weight_degraded  (cfg_weight_degraded),
    .cfg_timer_limit      (cfg_timer_limit),
    .cfg_bundle_timeout   (cfg_bundle_timeout),
    .cfg_power_timeout    (cfg_power_timeout),
    .cfg_wake_timeout     (cfg_wake_timeout),
    .cfg_holdoff          (cfg_holdoff),
    .cfg_silence_limit    (cfg_silence_limit),
    .cfg_path_enable      (cfg_path_enable),
    .cfg_path_bundle      (cfg_path_bundle),
    .cfg_path_position    (cfg_path_position),
    .path_state           (path_state),
    .lock                 (lock),
    .lane_lock            (lane_lock),
    .tx_state             (tx_state),
    .partner_tx_state     (partner_tx_state),
    .park                 (park),
    .partner_park         (partner_park),
    .own_degraded         (own_degraded),
    .partner_degraded     (partner_degraded),
    .health               (health),
    .path_pending         (path_pending),
    .bundle_usable        (bundle_usable),
    .bundle_parked        (bundle_parked),
    .bundle_requesting    (bundle_requesting),
    .bundle_answering     (bundle_answering),
    .bundle_load          (bundle_load),
    .esc_occupancy        (esc_occupancy),
    .soft_busy            (soft_busy),
    .soft_half_iterations (soft_half_iterations),
    .replay_data_used     (replay_data_used),
    .replay_psn_open      (replay_psn_open),
    .backlog              (backlog),
    .ev_down              (ev_down),
    .ev_mismatch          (ev_mismatch),
    .ev_power_timeout     (ev_power_timeout),
    .ev_over_credit       (ev_over_credit),
    .ev_unrouted          (ev_unrouted),
    .ev_timeout_discard   (ev_timeout_discard),
    .ev_init_discard      (ev_init_discard),
    .irq_raw_reg          (counters.irq_raw_reg),
    .irq_enable_reg       (counters.irq_enable_reg),
    .irq_set              (counters.irq_set),
    .irq_clear            (counters.irq_clear),
    .path_steps           (counters.path_steps),
    .path_counts          (counters.u_path_counters.counts),
    .bundle_steps         (counters.bundle_steps),
    .bundle_counts        (counters.u_bundle_counters.counts),
    .rx_steps             (counters.rx_steps),
    .rx_counts            (counters.u_rx_counters.counts),
    .esc_refused_step     (ev_esc_refused),
    .esc_refused_count    (counters.esc_refused_count),
    .path_write           (counters.u_path_counters.write),
    .path_slot            (counters.u_path_counters.slot),
    .path_write_selects   (counters.u_path_counters.write_selects),
    .bundle_write         (counters.u_bundle_counters.write),
    .bundle_slot          (counters.u_bundle_counters.slot),
    .bundle_write_selects (counters.u_bundle_counters.write_selects),
    .rx_write             (counters.u_rx_counters.write),
    .rx_slot              (counters.u_rx_counters.slot),
    .rx_write_selects     (counters.u_rx_counters.write_selects),
    .esc_write            (counters.esc_write),
    .esc_write_selects    (counters.esc_write_reg)
);

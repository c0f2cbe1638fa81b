// Testbench of tro_csr: register map, wait state, refusals, interrupts, counters and resets

`include "tro_defs.vh"
`include "tro_bench.svh"

module tb_csr;

  import csr_ref_pkg::*;

  localparam int WatchdogCycles = 100000;
  localparam int RandomAccesses = 4000;
  localparam int MessageLimit = 40;
  localparam int StateW = `TRO_PSTATE_W;
  localparam int BundleIdW = `TRO_BUNDLE_ID_W;
  localparam int PositionW = `TRO_POSITION_W;
  localparam int SlotIdW = `TRO_SLOT_ID_W;
  localparam int WeightW = `TRO_WEIGHT_W;
  localparam int RouteW = BundleIdW + 1;
  localparam int CorrectedW = 8;
  localparam int Lanes = `TRO_LANES;
  localparam int Positions = `TRO_POSITIONS;
  localparam int TxStateW = `TRO_TX_STATE_W;
  localparam int HealthW = `TRO_HEALTH_W;
  localparam int LoadW = SlotIdW + 1;
  localparam int AmountW = `TRO_EVENT_AMOUNT_W;
  localparam int CountW = 2;
  localparam int PendingW = 3;
  localparam int UsedW = `TRO_REPLAY_ID_W + 1;
  localparam int OpenW = `TRO_PSN_W;
  localparam int HalfW = 4;
  localparam int RefusedW = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles = 0;
  int   passed = 0;
  int   failed = 0;
  int   messages = 0;

  always #5 clk = !clk;

  // APB
  logic                           apb_psel;
  logic                           apb_penable;
  logic                           apb_pwrite;
  logic [              AddrW-1:0] apb_paddr;
  logic [              DataW-1:0] apb_pwdata;
  logic [              DataW-1:0] apb_prdata;
  logic                           apb_pready;
  logic                           apb_pslverr;

  // Configuration out of the register block
  logic [              Paths-1:0] cfg_path_enable;
  logic [    Paths*BundleIdW-1:0] cfg_path_bundle;
  logic [    Paths*PositionW-1:0] cfg_path_position;
  logic [            Bundles-1:0] cfg_leader;
  logic [       Nodes*RouteW-1:0] cfg_route;
  logic [Bundles*Vcs*SlotIdW-1:0] cfg_reserve;
  logic [                    3:0] cfg_health_shift;
  logic [                    7:0] cfg_escalate_weight;
  logic [                    7:0] cfg_nak_weight;
  logic [                    7:0] cfg_timeout_weight;
  logic [                   15:0] cfg_degrade_threshold;
  logic [                   15:0] cfg_recover_threshold;
  logic [                   15:0] cfg_down_threshold;
  logic [                    3:0] cfg_down_timeouts;
  logic [                   19:0] cfg_health_hold;
  logic [                    7:0] cfg_low_load;
  logic [                    7:0] cfg_high_load;
  logic [                    7:0] cfg_park_hold;
  logic [                   19:0] cfg_drain_limit;
  logic [              LoadW-1:0] cfg_backlog_limit;
  logic [            WeightW-1:0] cfg_weight_active;
  logic [            WeightW-1:0] cfg_weight_degraded;
  logic [                   15:0] cfg_timer_limit;
  logic [                   23:0] cfg_bundle_timeout;
  logic [                   19:0] cfg_power_timeout;
  logic [                   19:0] cfg_wake_timeout;
  logic [                   19:0] cfg_holdoff;
  logic [                    9:0] cfg_silence_limit;
  logic                           irq;

  // Counter events: random traffic and directed pulses, combined
  typedef struct packed {
    logic [Paths-1:0]            verdict;
    logic [Paths*CorrectedW-1:0] corrected;
    logic [Paths-1:0]            escalate;
    logic [Paths-1:0]            overflow;
    logic [Paths-1:0]            soft_ok;
    logic [Paths-1:0]            soft_fail;
    logic [Paths*CountW-1:0]     crc_error;
    logic [Paths-1:0]            nak_sent;
    logic [Paths-1:0]            nak_received;
    logic [Paths-1:0]            replay;
    logic [Paths-1:0]            timeout;
    logic [Paths-1:0]            down;
    logic [Paths-1:0]            mismatch;
    logic [Paths-1:0]            power_timeout;
    logic [Paths*CountW-1:0]     flit_rx;
    logic [Paths-1:0]            flit_tx;
    logic [Paths-1:0]            deskew_error;
    logic [Paths-1:0]            lock_loss;
    logic [RefusedW-1:0]         esc_refused;
    logic [Bundles*AmountW-1:0]  duplicate;
    logic [Bundles*AmountW-1:0]  over_credit;
    logic [Bundles*AmountW-1:0]  unrouted;
    logic [Bundles*AmountW-1:0]  timeout_discard;
    logic [Bundles*AmountW-1:0]  init_discard;
  } events_t;

  // Status inputs
  typedef struct packed {
    logic [Paths*StateW-1:0]      path_state;
    logic [Paths-1:0]             lock;
    logic [Paths*Lanes-1:0]       lane_lock;
    logic [Paths*TxStateW-1:0]    tx_state;
    logic [Paths*TxStateW-1:0]    partner_tx_state;
    logic [Paths-1:0]             park;
    logic [Paths-1:0]             partner_park;
    logic [Paths-1:0]             own_degraded;
    logic [Paths-1:0]             partner_degraded;
    logic [Paths*HealthW-1:0]     health;
    logic [Paths*PendingW-1:0]    path_pending;
    logic [Bundles*Positions-1:0] bundle_usable;
    logic [Bundles*Positions-1:0] bundle_parked;
    logic [Bundles-1:0]           bundle_requesting;
    logic [Bundles-1:0]           bundle_answering;
    logic [Bundles*LoadW-1:0]     bundle_load;
    logic [2:0]                   esc_occupancy;
    logic [Decoders-1:0]          soft_busy;
    logic [Decoders*HalfW-1:0]    soft_half_iterations;
    logic [Paths*UsedW-1:0]       replay_data_used;
    logic [Paths*OpenW-1:0]       replay_psn_open;
    logic [Bundles*Vcs*LoadW-1:0] backlog;
  } status_t;

  events_t random_events;
  events_t directed_events;
  events_t events;
  status_t random_status;
  status_t directed_status;
  status_t status;

  // Traffic settings
  int      event_permille = 0;
  int      corrected_permille = 0;
  bit      status_random = 1'b0;

  // Directed tests run with random traffic off, so the two can be ORed
  assign events = random_events | directed_events;
  assign status = status_random ? random_status : directed_status;

  tro_csr u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (apb_psel),
      .s_apb_penable        (apb_penable),
      .s_apb_pwrite         (apb_pwrite),
      .s_apb_paddr          (apb_paddr),
      .s_apb_pwdata         (apb_pwdata),
      .s_apb_prdata         (apb_prdata),
      .s_apb_pready         (apb_pready),
      .s_apb_pslverr        (apb_pslverr),
      .cfg_path_enable      (cfg_path_enable),
      .cfg_path_bundle      (cfg_path_bundle),
      .cfg_path_position    (cfg_path_position),
      .cfg_leader           (cfg_leader),
      .cfg_route            (cfg_route),
      .cfg_reserve          (cfg_reserve),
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
      .path_state           (status.path_state),
      .lock                 (status.lock),
      .lane_lock            (status.lane_lock),
      .tx_state             (status.tx_state),
      .partner_tx_state     (status.partner_tx_state),
      .park                 (status.park),
      .partner_park         (status.partner_park),
      .own_degraded         (status.own_degraded),
      .partner_degraded     (status.partner_degraded),
      .health               (status.health),
      .path_pending         (status.path_pending),
      .bundle_usable        (status.bundle_usable),
      .bundle_parked        (status.bundle_parked),
      .bundle_requesting    (status.bundle_requesting),
      .bundle_answering     (status.bundle_answering),
      .bundle_load          (status.bundle_load),
      .esc_occupancy        (status.esc_occupancy),
      .soft_busy            (status.soft_busy),
      .soft_half_iterations (status.soft_half_iterations),
      .replay_data_used     (status.replay_data_used),
      .replay_psn_open      (status.replay_psn_open),
      .backlog              (status.backlog),
      .ev_verdict           (events.verdict),
      .ev_corrected         (events.corrected),
      .ev_escalate          (events.escalate),
      .ev_overflow          (events.overflow),
      .ev_soft_ok           (events.soft_ok),
      .ev_soft_fail         (events.soft_fail),
      .ev_crc_error         (events.crc_error),
      .ev_nak_sent          (events.nak_sent),
      .ev_nak_received      (events.nak_received),
      .ev_replay            (events.replay),
      .ev_timeout           (events.timeout),
      .ev_down              (events.down),
      .ev_mismatch          (events.mismatch),
      .ev_power_timeout     (events.power_timeout),
      .ev_flit_rx           (events.flit_rx),
      .ev_flit_tx           (events.flit_tx),
      .ev_deskew_error      (events.deskew_error),
      .ev_lock_loss         (events.lock_loss),
      .ev_esc_refused       (events.esc_refused),
      .ev_duplicate         (events.duplicate),
      .ev_over_credit       (events.over_credit),
      .ev_unrouted          (events.unrouted),
      .ev_timeout_discard   (events.timeout_discard),
      .ev_init_discard      (events.init_discard),
      .irq                  (irq)
  );

  tro_apb_master_bfm u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_apb_psel   (apb_psel),
      .m_apb_penable(apb_penable),
      .m_apb_pwrite (apb_pwrite),
      .m_apb_paddr  (apb_paddr),
      .m_apb_pwdata (apb_pwdata),
      .m_apb_prdata (apb_prdata),
      .m_apb_pready (apb_pready),
      .m_apb_pslverr(apb_pslverr)
  );

  csr_ref_model model = new();

  // Checks that fail every cycle print three times and then a count
  int failures_by_check[string];

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (!failures_by_check.exists(what)) failures_by_check[what] = 0;
      failures_by_check[what]++;
      if (failures_by_check[what] <= 3) begin
        messages++;
        if (messages <= MessageLimit) $display("csr: %s at %0t", what, $time);
      end
    end
  endfunction

  function automatic bit chance(input int permille);
    return ($urandom % 1000) < permille;
  endfunction

  // Watchdog
  always @(posedge clk) cycles <= cycles + 1;

  `TRO_BENCH_WATCHDOG("csr", cycles, WatchdogCycles, passed + u_apb.passed, failed + u_apb.failed)

  // Random hardware traffic
  function automatic events_t random_event_set();
    events_t next_events;
    next_events = '0;
    for (int p = 0; p < Paths; p++) begin
      next_events.verdict[p] = chance(corrected_permille);
      if (corrected_permille != 0)
        next_events.corrected[p*CorrectedW+:CorrectedW] = CorrectedW'($urandom);
      next_events.escalate[p]  = chance(event_permille);
      next_events.overflow[p]  = chance(event_permille);
      next_events.soft_ok[p]   = chance(event_permille);
      next_events.soft_fail[p] = chance(event_permille);
      if (chance(event_permille))
        next_events.crc_error[p*CountW+:CountW] = CountW'($urandom_range(2, 1));
      next_events.nak_sent[p] = chance(event_permille);
      next_events.nak_received[p] = chance(event_permille);
      next_events.replay[p] = chance(event_permille);
      next_events.timeout[p] = chance(event_permille);
      next_events.down[p] = chance(event_permille / 4);
      next_events.mismatch[p] = chance(event_permille / 4);
      next_events.power_timeout[p] = chance(event_permille / 4);
      if (chance(event_permille * 4))
        next_events.flit_rx[p*CountW+:CountW] = CountW'($urandom_range(2, 1));
      next_events.flit_tx[p] = chance(event_permille * 4);
      next_events.deskew_error[p] = chance(event_permille / 4);
      next_events.lock_loss[p] = chance(event_permille / 4);
    end
    if (chance(event_permille)) next_events.esc_refused = RefusedW'($urandom_range(Paths, 1));
    for (int b = 0; b < Bundles; b++) begin
      if (chance(event_permille)) next_events.duplicate[b*AmountW+:AmountW] = AmountW'($urandom);
      if (chance(event_permille / 4))
        next_events.over_credit[b*AmountW+:AmountW] = AmountW'($urandom);
      if (chance(event_permille / 4)) next_events.unrouted[b*AmountW+:AmountW] = AmountW'($urandom);
      if (chance(event_permille / 4))
        next_events.timeout_discard[b*AmountW+:AmountW] = AmountW'($urandom);
      if (chance(event_permille / 4))
        next_events.init_discard[b*AmountW+:AmountW] = AmountW'($urandom);
    end
    return next_events;
  endfunction

  // A path's or a bundle's status fields change now and then
  function automatic status_t random_status_change(input status_t current, input int permille);
    status_t next_status;
    next_status = current;
    for (int p = 0; p < Paths; p++) begin
      if (chance(permille)) begin
        next_status.path_state[p*StateW+:StateW] = StateW'($urandom_range(5, 0));
        next_status.lock[p] = 1'($urandom);
        next_status.lane_lock[p*Lanes+:Lanes] = Lanes'($urandom);
        next_status.tx_state[p*TxStateW+:TxStateW] = TxStateW'($urandom);
        next_status.partner_tx_state[p*TxStateW+:TxStateW] = TxStateW'($urandom);
        next_status.park[p] = 1'($urandom);
        next_status.partner_park[p] = 1'($urandom);
        next_status.own_degraded[p] = 1'($urandom);
        next_status.partner_degraded[p] = 1'($urandom);
        next_status.health[p*HealthW+:HealthW] = HealthW'($urandom);
        next_status.path_pending[p*PendingW+:PendingW] = PendingW'($urandom);
        next_status.replay_data_used[p*UsedW+:UsedW] = UsedW'($urandom_range(32, 0));
        next_status.replay_psn_open[p*OpenW+:OpenW] = OpenW'($urandom_range(64, 0));
      end
    end
    if (chance(permille)) begin
      next_status.esc_occupancy = 3'($urandom_range(4, 0));
      next_status.soft_busy = Decoders'($urandom);
      next_status.soft_half_iterations = (Decoders * HalfW)'($urandom);
      next_status.backlog = (Bundles * Vcs * LoadW)'({$urandom, $urandom, $urandom});
    end
    for (int b = 0; b < Bundles; b++) begin
      if (chance(permille)) begin
        next_status.bundle_usable[b*Positions+:Positions] = Positions'($urandom);
        next_status.bundle_parked[b*Positions+:Positions] = Positions'($urandom);
        next_status.bundle_requesting[b] = 1'($urandom);
        next_status.bundle_answering[b] = 1'($urandom);
        next_status.bundle_load[b*LoadW+:LoadW] = LoadW'($urandom);
      end
    end
    return next_status;
  endfunction

  always @(posedge clk) begin
    random_events <= random_event_set();
    random_status <= random_status_change(random_status, 20);
  end

  // Status as it stands after a block reset: all paths down, all bundles
  // requesting initialization
  function automatic status_t reset_status();
    status_t value;
    value = '0;
    value.bundle_requesting = '1;
    return value;
  endfunction

  initial begin
    random_events   = '0;
    directed_events = '0;
    random_status   = reset_status();
    directed_status = reset_status();
  end

  // Cover points. The counts below fail the bench when a point is missed,
  // and the covergroup gives the same points to the coverage database.
  group_e sampled_group;
  bit sampled_write;
  error_e sampled_reason;

  // The enums are int-typed, so every coverpoint names its bins. Automatic
  // bins would split the whole int range, and most of them could never be hit.
  covergroup access_cg;
    group_cp: coverpoint sampled_group {
      bins ident = {GroupIdent};
      bins leader = {GroupLeader};
      bins irq = {GroupIrq};
      bins path_cfg = {GroupPathCfg};
      bins path_status = {GroupPathStatus};
      bins route = {GroupRoute};
      bins reserve = {GroupReserve};
      bins bundle_status = {GroupBundleStatus};
      bins settings = {GroupSettings};
      bins path_cnt = {GroupPathCnt};
      bins bundle_cnt = {GroupBundleCnt};
      bins unmapped = {GroupUnmapped};
    }
    write_cp: coverpoint sampled_write {
      bins read = {1'b0};
      bins write = {1'b1};
    }
    reason_cp: coverpoint sampled_reason {
      bins none = {ErrorNone};
      bins unmapped = {ErrorUnmapped};
      bins unaligned = {ErrorUnaligned};
      bins place_not_down = {ErrorPlaceNotDown};
      bins place_pending = {ErrorPlacePending};
      bins place_taken = {ErrorPlaceTaken};
      bins reserve_zero = {ErrorReserveZero};
      bins reserve_window = {ErrorReserveWindow};
      bins reserve_sum = {ErrorReserveSum};
      bins zero_setting = {ErrorZeroSetting};
    }
    group_write: cross group_cp, write_cp;
  endgroup

  access_cg access_coverage = new();

  // Events of the port protocol, the counters and the interrupt line
  typedef enum int {
    EventBackToBack,
    EventWaitState,
    EventFirstCycleRead,
    EventFirstCycleWrite,
    EventResetInSetup,
    EventResetInAccess,
    EventResetUnderEvents,
    EventSetMeetsClear,
    EventWriteMeetsIncrement,
    EventSaturation,
    EventTimeoutWithoutDiscard,
    EventIrqRise,
    EventIrqFall,
    EventWaitLow,
    EventCount
  } event_e;

  event_e sampled_event;

  covergroup event_cg;
    event_cp: coverpoint sampled_event {
      bins back_to_back = {EventBackToBack};
      bins wait_state = {EventWaitState};
      bins first_cycle_read = {EventFirstCycleRead};
      bins first_cycle_write = {EventFirstCycleWrite};
      bins reset_in_setup = {EventResetInSetup};
      bins reset_in_access = {EventResetInAccess};
      bins reset_under_events = {EventResetUnderEvents};
      bins set_meets_clear = {EventSetMeetsClear};
      bins write_meets_increment = {EventWriteMeetsIncrement};
      bins saturation = {EventSaturation};
      bins timeout_without_discard = {EventTimeoutWithoutDiscard};
      bins irq_rise = {EventIrqRise};
      bins irq_fall = {EventIrqFall};
      bins wait_low = {EventWaitLow};
    }
  endgroup

  event_cg event_coverage = new();

  int cover_read[GroupCount];
  int cover_write[GroupCount];
  int cover_error[ErrorCount];
  int unclear_zero_answers[2];

  int cover_back_to_back = 0;
  int cover_wait_states = 0;
  int cover_first_cycle_read = 0;
  int cover_first_cycle_write = 0;
  int cover_reset_in_setup = 0;
  int cover_reset_in_access = 0;
  int cover_reset_under_events = 0;
  int cover_set_meets_clear = 0;
  int cover_write_meets_increment = 0;
  int cover_saturation = 0;
  int cover_timeout_without_discard = 0;
  int cover_irq_rise = 0;
  int cover_irq_fall = 0;
  int cover_wait_low = 0;
  int saturation_notes = 0;

  // Monitor: every completed access and every cycle against the model.
  // Pins are sampled at the falling edge, and the model then takes the
  // rising edge that follows.
  answer_t access_answers[$];

  bit model_valid = 1'b0;
  bit reset_sampled = 1'b0;
  int cycles_since_reset = 0;
  bit access_open = 1'b0;
  bit access_first_cycle = 1'b0;
  bit access_in_access_phase = 1'b0;
  addr_t access_address;
  bit access_write;
  word_t access_data;
  int last_completion_cycle = -2;
  logic [Bundles-1:0] requesting_before = '1;
  bit last_irq = 1'b0;

  always @(posedge clk) reset_sampled <= !rst_n;

  // Event counts move at the falling edge. Each one that rose since the last
  // rising edge is sampled once into the event covergroup.
  int event_seen[EventCount];

  initial foreach (event_seen[kind]) event_seen[kind] = 0;

  function automatic int event_count(input event_e kind);
    case (kind)
      EventBackToBack: return cover_back_to_back;
      EventWaitState: return cover_wait_states;
      EventFirstCycleRead: return cover_first_cycle_read;
      EventFirstCycleWrite: return cover_first_cycle_write;
      EventResetInSetup: return cover_reset_in_setup;
      EventResetInAccess: return cover_reset_in_access;
      EventResetUnderEvents: return cover_reset_under_events;
      EventSetMeetsClear: return cover_set_meets_clear;
      EventWriteMeetsIncrement: return cover_write_meets_increment;
      EventSaturation: return cover_saturation;
      EventTimeoutWithoutDiscard: return cover_timeout_without_discard;
      EventIrqRise: return cover_irq_rise;
      EventIrqFall: return cover_irq_fall;
      EventWaitLow: return cover_wait_low;
      default: return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    for (int kind = 0; kind < EventCount; kind++) begin
      if (event_count(event_e'(kind)) != event_seen[kind]) begin
        event_seen[kind] = event_count(event_e'(kind));
        sampled_event = event_e'(kind);
        event_coverage.sample();
      end
    end
  end

  // Adapter from the ports to the fields, counters and bits of the map
  function automatic void load_inputs();
    model.clear_inputs();
    for (int p = 0; p < Paths; p++) begin
      word_t word;
      word = '0;
      word[2:0] = status.path_state[p*StateW+:StateW];
      word[3] = status.lock[p];
      word[7:4] = status.lane_lock[p*Lanes+:Lanes];
      word[9:8] = status.tx_state[p*TxStateW+:TxStateW];
      word[11:10] = status.partner_tx_state[p*TxStateW+:TxStateW];
      word[12] = status.park[p];
      word[13] = status.partner_park[p];
      word[14] = status.own_degraded[p];
      word[15] = status.partner_degraded[p];
      word[31:16] = status.health[p*HealthW+:HealthW];
      model.path_status[p] = word;
      model.path_pending[p] = status.path_pending[p*PendingW+:PendingW] != 0;
      word = '0;
      word[2:0] = status.path_pending[p*PendingW+:PendingW];
      word[13:8] = status.replay_data_used[p*UsedW+:UsedW];
      word[22:16] = status.replay_psn_open[p*OpenW+:OpenW];
      model.path_queue[p] = word;
      model.rx_increment[p][RxDeskewError] = longint'(events.deskew_error[p]);
      model.rx_increment[p][RxLockLoss] = longint'(events.lock_loss[p]);

      model.path_increment[p][PathCorrected] =
          events.verdict[p] ? longint'(events.corrected[p*CorrectedW+:CorrectedW]) : 0;
      model.path_increment[p][PathEscalated] = longint'(events.escalate[p]);
      model.path_increment[p][PathOverflow] = longint'(events.overflow[p]);
      model.path_increment[p][PathSoftOk] = longint'(events.soft_ok[p]);
      model.path_increment[p][PathSoftFail] = longint'(events.soft_fail[p]);
      model.path_increment[p][PathCrcError] = longint'(events.crc_error[p*CountW+:CountW]);
      model.path_increment[p][PathNakSent] = longint'(events.nak_sent[p]);
      model.path_increment[p][PathNakReceived] = longint'(events.nak_received[p]);
      model.path_increment[p][PathReplay] = longint'(events.replay[p]);
      model.path_increment[p][PathTimeout] = longint'(events.timeout[p]);
      model.path_increment[p][PathDown] = longint'(events.down[p]);
      model.path_increment[p][PathMismatch] = longint'(events.mismatch[p]);
      model.path_increment[p][PathPowerTimeout] = longint'(events.power_timeout[p]);
      model.path_increment[p][PathFlitRx] = longint'(events.flit_rx[p*CountW+:CountW]);
      model.path_increment[p][PathFlitTx] = longint'(events.flit_tx[p]);
    end
    for (int b = 0; b < Bundles; b++) begin
      word_t word;
      word = '0;
      word[3:0] = status.bundle_usable[b*Positions+:Positions];
      word[7:4] = status.bundle_parked[b*Positions+:Positions];
      word[8] = status.bundle_requesting[b];
      word[9] = status.bundle_answering[b];
      word[25:16] = status.bundle_load[b*LoadW+:LoadW];
      model.bundle_status[b] = word;

      model.bundle_increment[b][BundleDuplicate] = longint'(events.duplicate[b*AmountW+:AmountW]);
      model.bundle_increment[b][BundleOverCredit] =
          longint'(events.over_credit[b*AmountW+:AmountW]);
      model.bundle_increment[b][BundleUnrouted] = longint'(events.unrouted[b*AmountW+:AmountW]);
      model.bundle_increment[b][BundleTimeoutDiscard] =
          longint'(events.timeout_discard[b*AmountW+:AmountW]);
      model.bundle_increment[b][BundleInitDiscard] =
          longint'(events.init_discard[b*AmountW+:AmountW]);
      for (int v = 0; v < Vcs; v++)
      model.backlog[b][v] = 32'(status.backlog[(b*Vcs+v)*LoadW+:LoadW]);
    end
    model.esc_status = 32'(status.esc_occupancy);
    for (int d = 0; d < Decoders; d++) begin
      word_t word;
      word = '0;
      word[0] = status.soft_busy[d];
      word[7:4] = status.soft_half_iterations[d*HalfW+:HalfW];
      model.soft_status[d] = word;
    end
    model.esc_increment = longint'(events.esc_refused);
    model.irq_event[IrqOverCredit] = |events.over_credit;
    model.irq_event[IrqUnrouted] = |events.unrouted;
    // A bundle that starts requesting again has timed out
    model.irq_event[IrqBundleTimeout] =
        |events.timeout_discard || |(status.bundle_requesting & ~requesting_before);
    if (|(status.bundle_requesting & ~requesting_before) && events.timeout_discard == '0)
      cover_timeout_without_discard++;
    model.irq_event[IrqPathDown] = |events.down;
    model.irq_event[IrqMismatch] = |events.mismatch;
    model.irq_event[IrqPowerTimeout] = |events.power_timeout;
    model.irq_event[IrqInitDiscard] = |events.init_discard;
  endfunction

  function automatic bit answer_matches(input word_t data, input answer_t answer);
    return (data & answer.known) == (answer.data & answer.known);
  endfunction

  // Configuration outputs against the register fields
  function automatic void check_field(input word_t port_value, input addr_t address,
                                      input word_t mask, input string name);
    check(port_value == model.field(address, mask), {name, " against its register field"});
  endfunction

  function automatic void check_configuration();
    for (int p = 0; p < Paths; p++) begin
      check(cfg_path_enable[p] == model.path_cfg[p][0], $sformatf("cfg_path_enable[%0d]", p));
      check(32'(cfg_path_bundle[p*BundleIdW+:BundleIdW]) == 32'(model.path_cfg[p][5:4]), $sformatf(
            "cfg_path_bundle[%0d]", p));
      check(32'(cfg_path_position[p*PositionW+:PositionW]) == 32'(model.path_cfg[p][9:8]),
            $sformatf("cfg_path_position[%0d]", p));
    end
    for (int n = 0; n < Nodes; n++) begin
      check(32'(cfg_route[n*RouteW+:RouteW]) == 32'({model.route[n][8], model.route[n][1:0]}),
            $sformatf("cfg_route[%0d] as {valid, bundle}", n));
    end
    for (int b = 0; b < Bundles; b++) begin
      for (int v = 0; v < Vcs; v++) begin
        check(32'(cfg_reserve[(b*Vcs+v)*SlotIdW+:SlotIdW]) == model.reserve[b][v], $sformatf(
              "cfg_reserve[%0d][%0d]", b, v));
      end
    end
    check_field(32'(cfg_leader), AddrLeader, 32'h0000_000F, "cfg_leader");
    check_field(32'(cfg_health_shift), AddrHealthCfg, 32'h0000_000F, "cfg_health_shift");
    check_field(32'(cfg_escalate_weight), AddrHealthCfg, 32'h0000_FF00, "cfg_escalate_weight");
    check_field(32'(cfg_nak_weight), AddrHealthCfg, 32'h00FF_0000, "cfg_nak_weight");
    check_field(32'(cfg_timeout_weight), AddrHealthCfg, 32'hFF00_0000, "cfg_timeout_weight");
    check_field(32'(cfg_degrade_threshold), AddrDegrade, 32'h0000_FFFF, "cfg_degrade_threshold");
    check_field(32'(cfg_recover_threshold), AddrDegrade, 32'hFFFF_0000, "cfg_recover_threshold");
    check_field(32'(cfg_down_threshold), AddrHealthDown, 32'h0000_FFFF, "cfg_down_threshold");
    check_field(32'(cfg_down_timeouts), AddrHealthDown, 32'h000F_0000, "cfg_down_timeouts");
    check_field(32'(cfg_health_hold), AddrHealthHold, 32'h000F_FFFF, "cfg_health_hold");
    check_field(32'(cfg_low_load), AddrLoad, 32'h0000_00FF, "cfg_low_load");
    check_field(32'(cfg_high_load), AddrLoad, 32'h0000_FF00, "cfg_high_load");
    check_field(32'(cfg_park_hold), AddrParkHold, 32'h0000_00FF, "cfg_park_hold");
    check_field(32'(cfg_drain_limit), AddrDrainLimit, 32'h000F_FFFF, "cfg_drain_limit");
    check_field(32'(cfg_backlog_limit), AddrBacklogLimit, 32'h0000_03FF, "cfg_backlog_limit");
    check_field(32'(cfg_weight_active), AddrWeights, 32'h0000_001F, "cfg_weight_active");
    check_field(32'(cfg_weight_degraded), AddrWeights, 32'h0000_1F00, "cfg_weight_degraded");
    check_field(32'(cfg_timer_limit), AddrReplayTimeout, 32'h0000_FFFF, "cfg_timer_limit");
    check_field(32'(cfg_bundle_timeout), AddrBundleTimeout, 32'h00FF_FFFF, "cfg_bundle_timeout");
    check_field(32'(cfg_power_timeout), AddrPowerTimeout, 32'h000F_FFFF, "cfg_power_timeout");
    check_field(32'(cfg_wake_timeout), AddrWakeTimeout, 32'h000F_FFFF, "cfg_wake_timeout");
    check_field(32'(cfg_holdoff), AddrRestartHoldoff, 32'h000F_FFFF, "cfg_holdoff");
    check_field(32'(cfg_silence_limit), AddrSilenceLimit, 32'h0000_03FF, "cfg_silence_limit");
  endfunction

  // A completed access against the model. A read returns the value of the
  // first access cycle, the second answer of the access. A refusal may be
  // decided in any cycle of the access, because the status it depends on can
  // change.
  function automatic void check_completion(input bit error, input word_t data);
    bit error_ok;
    bit data_ok;
    bit error_open;
    bit refused;
    answer_t last;
    place_t place;

    place = model.locate(access_address);
    last = access_answers.size() > 1 ? access_answers[1] : access_answers[$];
    error_ok = 1'b0;
    error_open = 1'b0;
    foreach (access_answers[i]) begin
      if (!access_answers[i].error_known) error_open = 1'b1;
      else if (access_answers[i].error == error) error_ok = 1'b1;
    end
    if (error_open) begin
      error_ok = 1'b1;
      unclear_zero_answers[error]++;
      $display("csr: note: zero in an unnamed field of 0x%03h (data 0x%08h) answered %s",
               access_address, access_data, error ? "PSLVERR" : "OKAY");
    end
    check(error_ok, $sformatf(
          "%s 0x%03h data 0x%08h: PSLVERR %0d, expected %0d (%s)",
          access_write ? "write" : "read",
          access_address,
          access_data,
          error,
          last.error,
          last.reason.name()
          ));

    sampled_group  = place.group;
    sampled_write  = access_write;
    sampled_reason = last.reason;
    access_coverage.sample();

    if (access_write) begin
      cover_write[place.group]++;
      if (last.error) cover_error[last.reason]++;
      refused = error_ok ? error : last.error;
      model.write(access_address, access_data, refused);
    end else begin
      cover_read[place.group]++;
      if (last.error) cover_error[last.reason]++;

      data_ok = answer_matches(data, last);
      if (error) data_ok = data_ok && data == '0;
      check(data_ok, $sformatf(
            "read 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h",
            access_address,
            data,
            last.data,
            last.known
            ));
      if (place.group == GroupIrq && !model.irq_raw_known[IrqSaturated] &&
          (place.index == 0 || model.irq_enable()[IrqSaturated]) && saturation_notes < 4) begin
        saturation_notes++;
        $display("csr: note: SATURATED after a saturation the map leaves open reads %0d",
                 data[IrqSaturated]);
      end
      if (place.group == GroupIrq && place.index == 0) model.learn_irq_raw(data[7:0], '1);
      if (place.group == GroupIrq && place.index == 2)
        model.learn_irq_raw(data[7:0], model.irq_enable());
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      // Outputs are low from the first cycle with rst_n low, before any edge
      // has sampled it, so no transfer completes into a block in reset
      check(!apb_pready, "s_apb_pready high with rst_n low");
      check(!apb_pslverr, "s_apb_pslverr high with rst_n low");
      check(!irq, "irq high with rst_n low");
      if (reset_sampled && events != '0) cover_reset_under_events++;
      if (apb_psel && apb_penable) cover_reset_in_access++;
      if (apb_psel && !apb_penable) cover_reset_in_setup++;
      access_open = 1'b0;
      model.reset();
      requesting_before = '1;
      model_valid = 1'b1;
      cycles_since_reset = -1;
      last_irq = 1'b0;
    end else if (model_valid) begin
      cycles_since_reset++;
      load_inputs();

      // Interrupt line
      if (model.irq_reg_known)
        check(irq == model.irq_reg, $sformatf("irq %0d, expected %0d", irq, model.irq_reg));
      if (irq && !last_irq) cover_irq_rise++;
      if (!irq && last_irq) cover_irq_fall++;
      last_irq = irq;

      check_configuration();

      // APB access
      if (apb_psel && !apb_penable) begin
        if (cycles_since_reset == int'(last_completion_cycle) + 1) cover_back_to_back++;
        access_open = 1'b1;
        access_in_access_phase = 1'b0;
        access_first_cycle = cycles_since_reset == 0;
        access_address = apb_paddr;
        access_write = apb_pwrite;
        access_data = apb_pwdata;
        access_answers.delete();
        if (access_first_cycle) begin
          if (apb_pwrite) cover_first_cycle_write++;
          else cover_first_cycle_read++;
        end
      end
      if (access_open) begin
        answer_t answer;
        answer = access_write ? model.check_write(access_address, access_data) :
            model.read(access_address);
        access_answers.push_back(answer);
      end
      if (apb_psel && apb_penable && access_open) begin
        // One wait state: PREADY low in the first access cycle, high in the
        // second, and PSLVERR only with PREADY
        if (!access_in_access_phase) begin
          check(!apb_pready, "PREADY high in the first access cycle");
          check(!apb_pslverr, "PSLVERR high in the first access cycle");
          if (!apb_pready) cover_wait_low++;
        end else begin
          check(apb_pready, "PREADY low in the second access cycle");
        end
        if (!apb_pready) cover_wait_states++;
        access_in_access_phase = 1'b1;
        if (apb_pready) begin
          if (access_write) begin
            place_t place;
            place = model.locate(access_address);
            if (place.group == GroupPathCnt && model.path_increment[place.index][place.sub] != 0)
              cover_write_meets_increment++;
          end
          if (access_write && access_address == AddrIrqStatus &&
              (access_data[7:0] & model.irq_event) != 0)
            cover_set_meets_clear++;
          check_completion(apb_pslverr, apb_prdata);
          access_open = 1'b0;
          last_completion_cycle = cycles_since_reset;
        end
      end

      model.clock();
      requesting_before = status.bundle_requesting;
      if (model.irq_raw[IrqSaturated]) cover_saturation++;
    end
  end

  // Stimulus helpers

  word_t read_data;

  // Expected value from the model, read at the call
  task automatic read_expect(input addr_t address);
    answer_t answer;
    answer = model.read(address);
    u_apb.read_check(address, answer.data, answer.known, answer.error);
  endtask

  // A read whose expected value the monitor takes from the first access
  // cycle, for inputs that change while the read runs
  task automatic read_expect_at_first_cycle(input addr_t address);
    logic [DataW-1:0] data;
    logic error;
    u_apb.transfer(1'b0, address, '0, data, error);
  endtask

  task automatic write_expect(input addr_t address, input word_t data, input bit refused);
    u_apb.write(address, data, refused);
    read_expect(address & ~addr_t'(3));
  endtask

  // Write with the answer the model gives now
  task automatic write_model(input addr_t address, input word_t data);
    write_expect(address, data, model.check_write(address, data).error);
  endtask

  task automatic reset_block(input int length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // One cycle of directed events, in the cycle after the next edge
  task automatic pulse_events(input events_t pulse);
    directed_events <= pulse;
    @(posedge clk);
    directed_events <= '0;
  endtask

  function automatic addr_t path_cnt_address(input int path, input int index);
    return AddrPathCnt + addr_t'(PathCntStride * path + 4 * index);
  endfunction

  function automatic addr_t bundle_cnt_address(input int bundle, input int index);
    return AddrBundleCnt + addr_t'(BundleCntStride * bundle + 4 * index);
  endfunction

  function automatic addr_t rx_cnt_address(input int path, input int index);
    return AddrRxCnt + addr_t'(8 * path + 4 * index);
  endfunction

  function automatic addr_t reserve_address(input int bundle, input int vc);
    return AddrReserve + addr_t'(8 * bundle + 4 * vc);
  endfunction

  // Every register of the map, read against the model
  task automatic read_all_registers();
    for (int word = 0; word < 1024; word++) begin
      if (model.locate(addr_t'(4 * word)).group != GroupUnmapped) read_expect(addr_t'(4 * word));
    end
  endtask

  // A random address, mostly mapped
  function automatic addr_t random_address();
    int choice;
    addr_t address;
    choice = $urandom_range(99, 0);
    if (choice < 8) begin
      return addr_t'($urandom);
    end else if (choice < 14) begin
      address = addr_t'($urandom) & ~addr_t'(3);
      return address | addr_t'($urandom_range(3, 1));
    end else if (choice < 40) begin
      return path_cnt_address($urandom_range(Paths - 1, 0), $urandom_range(PathCounters - 1, 0));
    end else if (choice < 45) begin
      return
          bundle_cnt_address($urandom_range(Bundles - 1, 0), $urandom_range(BundleCounters - 1, 0));
    end else if (choice < 60) begin
      return SettingTable[$urandom_range(Settings-1, 0)].address;
    end else if (choice < 70) begin
      return AddrIrqRaw + addr_t'(4 * $urandom_range(2, 0));
    end else if (choice < 78) begin
      return AddrPathCfg + addr_t'(4 * $urandom_range(Paths - 1, 0));
    end else if (choice < 84) begin
      return AddrPathStatus + addr_t'(4 * $urandom_range(Paths - 1, 0));
    end else if (choice < 88) begin
      return AddrRoute + addr_t'(4 * $urandom_range(Nodes - 1, 0));
    end else if (choice < 94) begin
      return reserve_address($urandom_range(Bundles - 1, 0), $urandom_range(Vcs - 1, 0));
    end else if (choice < 96) begin
      return AddrBundleStatus + addr_t'(4 * $urandom_range(Bundles - 1, 0));
    end else if (choice < 97) begin
      return rx_cnt_address($urandom_range(Paths - 1, 0), $urandom_range(RxCounters - 1, 0));
    end else if (choice < 98) begin
      case ($urandom_range(3, 0))
        0: return AddrEscStatus;
        1: return AddrEscRefused;
        2: return AddrSoftStatus + addr_t'(4 * $urandom_range(Decoders - 1, 0));
        default: return AddrPathQueue + addr_t'(4 * $urandom_range(Paths - 1, 0));
      endcase
    end else if (choice < 99) begin
      return AddrBacklog + addr_t'(4 * $urandom_range(Bundles * Vcs - 1, 0));
    end
    return addr_t'(4 * $urandom_range(3, 0));
  endfunction

  // Random data shaped for the register, so that most writes land
  function automatic word_t random_data(input addr_t address);
    place_t place;
    place = model.locate(address);
    case (place.group)
      GroupReserve: return chance(850) ? word_t'($urandom_range(40, 1)) : word_t'($urandom);
      GroupPathCnt, GroupBundleCnt, GroupRxCnt, GroupEscRefused: begin
        if (chance(300)) return CounterMax - word_t'($urandom_range(300, 0));
        return word_t'($urandom);
      end
      GroupIrq: return chance(500) ? word_t'(1 << $urandom_range(7, 0)) : word_t'($urandom);
      default: return word_t'($urandom);
    endcase
  endfunction

  // Tests

  // Reset from any state with the APB pins and events toggling, then an
  // access in the first cycle after reset
  task automatic test_reset_start();
    event_permille = 200;
    corrected_permille = 200;
    u_apb.drive_noise(6);
    event_permille = 0;
    corrected_permille = 0;
    rst_n <= 1'b1;
    read_expect(AddrId);
    read_all_registers();
  endtask

  task automatic test_first_cycle_write();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    u_apb.write(AddrIrqEnable, 32'h0000_00A5);
    read_expect(AddrIrqEnable);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    read_expect(AddrIrqEnable);
  endtask

  // Every word and byte address: mapped ones answer, others PSLVERR
  task automatic test_address_scan();
    for (int address = 0; address < 4096; address++) begin
      answer_t answer;
      answer = model.read(addr_t'(address));
      u_apb.read_check(addr_t'(address), answer.data, answer.known, answer.error);
    end
    for (int word = 0; word < 1024; word++) begin
      addr_t address;
      address = addr_t'(4 * word);
      if (model.locate(address).group == GroupUnmapped) u_apb.write(address, $urandom, 1'b1);
      u_apb.write(address | addr_t'($urandom_range(3, 1)), $urandom, 1'b1);
    end
    read_all_registers();
  endtask

  // Read-write fields with random data, read-only registers unchanged
  task automatic test_read_write();
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < Settings; i++) begin
        word_t data;
        data = $urandom;
        write_expect(SettingTable[i].address, data, model.check_write(SettingTable[i].address, data
                     ).error);
      end
      for (int n = 0; n < Nodes; n++) begin
        write_expect(AddrRoute + addr_t'(4 * n), $urandom, 1'b0);
      end
      for (int p = 0; p < Paths; p++) begin
        word_t data;
        data = $urandom;
        write_expect(AddrPathCfg + addr_t'(4 * p), data, model.check_write(
                     AddrPathCfg + addr_t'(4 * p), data).error);
      end
      for (int b = 0; b < Bundles; b++) begin
        for (int v = 0; v < Vcs; v++) begin
          word_t data;
          data = random_data(reserve_address(b, v));
          write_expect(reserve_address(b, v), data, model.check_write(reserve_address(b, v), data
                       ).error);
        end
      end
      for (int p = 0; p < Paths; p++) begin
        for (int i = 0; i < PathCounters; i++) write_expect(path_cnt_address(p, i), $urandom, 1'b0);
      end
      for (int b = 0; b < Bundles; b++) begin
        for (int i = 0; i < BundleCounters; i++)
        write_expect(bundle_cnt_address(b, i), $urandom, 1'b0);
      end
      for (int p = 0; p < Paths; p++) begin
        for (int i = 0; i < RxCounters; i++) write_expect(rx_cnt_address(p, i), $urandom, 1'b0);
      end
      write_expect(AddrEscRefused, $urandom, 1'b0);

      // Read-only registers ignore writes without an error
      for (int word = 0; word < 4; word++) write_expect(addr_t'(4 * word), $urandom, 1'b0);
      write_expect(AddrIrqRaw, $urandom, 1'b0);
      for (int p = 0; p < Paths; p++) write_expect(AddrPathStatus + addr_t'(4 * p), $urandom, 1'b0);
      for (int b = 0; b < Bundles; b++)
      write_expect(AddrBundleStatus + addr_t'(4 * b), $urandom, 1'b0);
      write_expect(AddrEscStatus, $urandom, 1'b0);
      for (int d = 0; d < Decoders; d++)
      write_expect(AddrSoftStatus + addr_t'(4 * d), $urandom, 1'b0);
      for (int p = 0; p < Paths; p++) write_expect(AddrPathQueue + addr_t'(4 * p), $urandom, 1'b0);
      for (int f = 0; f < Bundles * Vcs; f++)
      write_expect(AddrBacklog + addr_t'(4 * f), $urandom, 1'b0);
    end
    read_all_registers();
  endtask

  // Bundle and position of a path change only while it is down, and two
  // enabled paths never share a place
  task automatic test_path_cfg();
    const word_t place_b1_p2 = 32'h0000_0210;
    const word_t place_b2_p2 = 32'h0000_0220;
    const word_t place_b1_p3 = 32'h0000_0310;
    for (int p = 0; p < Paths; p++) write_model(AddrPathCfg + addr_t'(4 * p), '0);

    write_expect(AddrPathCfg, place_b1_p2 | PathCfgEnable, 1'b0);
    write_expect(AddrPathCfg + 4, place_b1_p2 | PathCfgEnable, 1'b1);
    write_expect(AddrPathCfg + 4, place_b1_p2, 1'b0);
    write_expect(AddrPathCfg + 4, place_b1_p2 | PathCfgEnable, 1'b1);
    write_expect(AddrPathCfg + 4, place_b1_p3 | PathCfgEnable, 1'b0);

    // Path 0 leaves DOWN: the place is frozen, the enable bit is not
    for (int state = 1; state <= 5; state++) begin
      directed_status.path_state[StateW-1:0] <= StateW'(state);
      @(posedge clk);
      write_expect(AddrPathCfg, place_b2_p2 | PathCfgEnable, 1'b1);
      write_expect(AddrPathCfg, place_b2_p2, 1'b1);
      write_expect(AddrPathCfg, place_b1_p3, 1'b1);
      write_expect(AddrPathCfg, place_b1_p2, 1'b0);
      write_expect(AddrPathCfg, place_b1_p2 | PathCfgEnable, 1'b0);
    end
    directed_status.path_state[StateW-1:0] <= StateW'(`TRO_PSTATE_DOWN);
    @(posedge clk);

    // Down with a block pending: the place is frozen as well
    directed_status.path_pending[0] <= 1'b1;
    @(posedge clk);
    write_expect(AddrPathCfg, place_b2_p2 | PathCfgEnable, 1'b1);
    write_expect(AddrPathCfg, place_b1_p2, 1'b0);
    write_expect(AddrPathCfg, place_b1_p2 | PathCfgEnable, 1'b0);
    directed_status.path_pending[0] <= 1'b0;
    @(posedge clk);
    write_expect(AddrPathCfg, place_b2_p2 | PathCfgEnable, 1'b0);

    // Taking the place of a disabled path is allowed
    write_expect(AddrPathCfg + 8, place_b2_p2, 1'b0);
    write_expect(AddrPathCfg, place_b2_p2, 1'b0);
    write_expect(AddrPathCfg + 8, place_b2_p2 | PathCfgEnable, 1'b0);
    write_expect(AddrPathCfg, place_b2_p2 | PathCfgEnable, 1'b1);
    for (int p = 0; p < Paths; p++) write_model(AddrPathCfg + addr_t'(4 * p), '0);
  endtask

  // Reservation limits: zero, above the reorder window, and the sum
  task automatic test_reserve();
    for (int b = 0; b < Bundles; b++)
      for (int v = 0; v < Vcs; v++) write_model(reserve_address(b, v), ReserveReset);
    write_expect(reserve_address(0, 0), 32'h0, 1'b1);
    write_expect(reserve_address(0, 0), 32'h200, 1'b1);
    write_expect(reserve_address(0, 0), ReorderWindow + 1, 1'b1);
    write_expect(reserve_address(0, 0), 32'h1FF, 1'b1);
    write_expect(reserve_address(0, 0), ReorderWindow, 1'b0);

    // Sum at the limit is taken, one above it is refused
    write_expect(reserve_address(0, 1), ReserveSumMax - (ReorderWindow + 6 * 16), 1'b0);
    write_expect(reserve_address(1, 0), 32'd17, 1'b1);
    write_expect(reserve_address(1, 0), 32'd15, 1'b0);
    write_expect(reserve_address(1, 1), 32'd17, 1'b0);
    write_expect(reserve_address(1, 1), 32'd18, 1'b1);
    for (int b = 0; b < Bundles; b++)
      for (int v = 0; v < Vcs; v++) write_model(reserve_address(b, v), ReserveReset);
  endtask

  // A zero in a weight, timeout or hold time is refused, whole
  task automatic test_zero_settings();
    for (int i = 0; i < Settings; i++) begin
      setting_t entry;
      entry = SettingTable[i];
      foreach (entry.refuse_zero[f]) begin
        if (entry.refuse_zero[f] != 0) begin
          write_expect(entry.address, entry.mask & ~entry.refuse_zero[f], 1'b1);
          write_expect(entry.address, entry.mask, 1'b0);
        end
      end
      // Either answer is taken here, and the monitor reports which
      if (entry.unclear_zero != 0) begin
        logic error;
        u_apb.transfer(1'b1, entry.address, entry.mask & ~entry.unclear_zero, read_data, error);
        read_expect(entry.address);
      end
      write_expect(entry.address, entry.reset_value, 1'b0);
    end

    // Zero in the limit with only unused bits set, the smallest and largest
    // limits, and a zero count of timeouts, which is taken
    write_expect(AddrSilenceLimit, 32'hFFFF_FC00, 1'b1);
    write_expect(AddrSilenceLimit, 32'h0000_0001, 1'b0);
    write_expect(AddrSilenceLimit, 32'h0000_03FF, 1'b0);
    write_expect(AddrSilenceLimit, 32'h0000_0200, 1'b0);
    write_expect(AddrHealthDown, 32'h0000_4000, 1'b0);
    write_expect(AddrHealthDown, 32'h0004_4000, 1'b0);
  endtask

  // Interrupt status, enable and irq, with a set meeting a clear
  task automatic test_interrupts();
    events_t pulse;
    u_apb.write(AddrIrqEnable, '0);
    for (int bit_index = IrqPathDown; bit_index <= IrqPowerTimeout; bit_index++) begin
      pulse = '0;
      case (bit_index)
        IrqPathDown: pulse.down[$urandom_range(Paths-1, 0)] = 1'b1;
        IrqMismatch: pulse.mismatch[$urandom_range(Paths-1, 0)] = 1'b1;
        default: pulse.power_timeout[$urandom_range(Paths-1, 0)] = 1'b1;
      endcase
      pulse_events(pulse);
      repeat (2) @(posedge clk);
      read_expect(AddrIrqRaw);
      read_expect(AddrIrqStatus);
      u_apb.write(AddrIrqEnable, word_t'(1 << bit_index));
      repeat (3) @(posedge clk);
      read_expect(AddrIrqStatus);

      // A zero leaves the bit, a one clears it
      u_apb.write(AddrIrqStatus, '0);
      read_expect(AddrIrqRaw);
      u_apb.write(AddrIrqStatus, word_t'(1 << bit_index));
      read_expect(AddrIrqRaw);
      repeat (2) @(posedge clk);

      // Set in the cycle in which the clear lands, the second access cycle:
      // the bit stays set
      fork
        u_apb.write(AddrIrqStatus, word_t'(1 << bit_index));
        begin
          repeat (2) @(posedge clk);
          pulse_events(pulse);
        end
      join
      read_expect(AddrIrqRaw);
      repeat (3) @(posedge clk);

      // Clear of a bit that is not enabled
      u_apb.write(AddrIrqEnable, '0);
      read_expect(AddrIrqStatus);
      u_apb.write(AddrIrqStatus, word_t'(1 << bit_index));
      read_expect(AddrIrqRaw);
      u_apb.write(AddrIrqRaw, '1);
      read_expect(AddrIrqRaw);
    end
    u_apb.write(AddrIrqEnable, 32'hFF);
    u_apb.write(AddrIrqStatus, 32'hFF);
    repeat (3) @(posedge clk);
  endtask

  // Increments, saturation and a write meeting an increment
  task automatic test_counters();
    events_t pulse;

    // Every path event once on each path, twice in a row
    for (int p = 0; p < Paths; p++) begin
      pulse = '0;
      pulse.verdict[p] = 1'b1;
      pulse.corrected[p*CorrectedW+:CorrectedW] = CorrectedW'(p * 37 + 1);
      pulse.escalate[p] = 1'b1;
      pulse.overflow[p] = 1'b1;
      pulse.soft_ok[p] = 1'b1;
      pulse.soft_fail[p] = 1'b1;
      pulse.crc_error[p*CountW+:CountW] = CountW'(2);
      pulse.nak_sent[p] = 1'b1;
      pulse.nak_received[p] = 1'b1;
      pulse.replay[p] = 1'b1;
      pulse.timeout[p] = 1'b1;
      pulse.down[p] = 1'b1;
      pulse.mismatch[p] = 1'b1;
      pulse.power_timeout[p] = 1'b1;
      pulse.flit_rx[p*CountW+:CountW] = CountW'(1 + p % 2);
      pulse.flit_tx[p] = 1'b1;
      repeat (2) pulse_events(pulse);
      for (int i = 0; i < PathCounters; i++) read_expect(path_cnt_address(p, i));
    end

    // A corrected count without its verdict is not added
    pulse = '0;
    pulse.corrected[2*CorrectedW+:CorrectedW] = 8'd77;
    pulse_events(pulse);
    read_expect(path_cnt_address(2, PathCorrected));

    // Bundle events carry several in one cycle
    for (int b = 0; b < Bundles; b++) begin
      pulse = '0;
      pulse.duplicate[b*AmountW+:AmountW] = AmountW'(b + 1);
      pulse.over_credit[b*AmountW+:AmountW] = AmountW'(b + 2);
      pulse.unrouted[b*AmountW+:AmountW] = '1;
      pulse.timeout_discard[b*AmountW+:AmountW] = AmountW'(1);
      pulse.init_discard[b*AmountW+:AmountW] = AmountW'(b + 5);
      repeat (3) pulse_events(pulse);
      for (int i = 0; i < BundleCounters; i++) read_expect(bundle_cnt_address(b, i));
    end
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, 32'hFF);

    // Receive adapter events on each path, and refusals of several paths in
    // one cycle
    for (int p = 0; p < Paths; p++) begin
      pulse = '0;
      pulse.deskew_error[p] = 1'b1;
      pulse.lock_loss[p] = p % 2 == 0;
      pulse.lock_loss[(p+1)%Paths] = 1'b1;
      repeat (p % 3 + 1) pulse_events(pulse);
      for (int i = 0; i < RxCounters; i++) read_expect(rx_cnt_address(p, i));
    end
    for (int amount = 1; amount <= Paths; amount++) begin
      pulse = '0;
      pulse.esc_refused = RefusedW'(amount);
      pulse_events(pulse);
      read_expect(AddrEscRefused);
    end

    // Saturation of the refusal count and a receive adapter counter
    u_apb.write(AddrEscRefused, CounterMax - 3);
    pulse = '0;
    pulse.esc_refused = RefusedW'(Paths);
    pulse_events(pulse);
    repeat (2) @(posedge clk);
    read_expect(AddrEscRefused);
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, 32'hFF);
    u_apb.write(rx_cnt_address(4, RxLockLoss), CounterMax - 1);
    pulse = '0;
    pulse.lock_loss[4] = 1'b1;
    repeat (2) pulse_events(pulse);
    read_expect(rx_cnt_address(4, RxLockLoss));
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, 32'hFF);

    // Saturation by single and by wide increments
    u_apb.write(path_cnt_address(2, PathEscalated), CounterMax - 2);
    pulse = '0;
    pulse.escalate[2] = 1'b1;
    repeat (5) pulse_events(pulse);
    read_expect(path_cnt_address(2, PathEscalated));
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, word_t'(1 << IrqSaturated));
    u_apb.write(path_cnt_address(5, PathCorrected), CounterMax - 100);
    pulse = '0;
    pulse.verdict[5] = 1'b1;
    pulse.corrected[5*CorrectedW+:CorrectedW] = 8'd250;
    pulse_events(pulse);
    repeat (2) @(posedge clk);
    read_expect(path_cnt_address(5, PathCorrected));
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, word_t'(1 << IrqSaturated));
    u_apb.write(bundle_cnt_address(3, BundleDuplicate), CounterMax - 5);
    pulse = '0;
    pulse.duplicate[3*AmountW+:AmountW] = '1;
    pulse_events(pulse);
    repeat (2) @(posedge clk);
    read_expect(bundle_cnt_address(3, BundleDuplicate));
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, 32'hFF);

    // irq from a saturation: IRQ_RAW takes the bit at the edge where the
    // counter reaches its maximum
    u_apb.write(AddrIrqEnable, word_t'(1 << IrqSaturated));
    u_apb.write(path_cnt_address(3, PathReplay), CounterMax - 1);
    pulse = '0;
    pulse.replay[3] = 1'b1;
    pulse_events(pulse);
    repeat (3) @(posedge clk);
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, word_t'(1 << IrqSaturated));
    u_apb.write(AddrIrqEnable, 32'hFF);

    // Open cases: a write of the maximum, and an increment of a counter
    // that is already there
    saturation_notes = 0;
    u_apb.write(AddrIrqStatus, 32'hFF);
    u_apb.write(path_cnt_address(6, PathFlitTx), CounterMax);
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, 32'hFF);
    pulse = '0;
    pulse.flit_tx[6] = 1'b1;
    pulse_events(pulse);
    repeat (2) @(posedge clk);
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, 32'hFF);

    // Write in the same cycle as an increment of the counter
    for (int trial = 0; trial < 12; trial++) begin
      int    path;
      int    bundle;
      word_t value;
      path = $urandom_range(Paths - 1, 0);
      bundle = $urandom_range(Bundles - 1, 0);
      value = trial < 8 ? word_t'($urandom) : CounterMax - word_t'(trial - 8);
      pulse = '0;
      pulse.timeout[path] = 1'b1;
      pulse.unrouted[bundle*AmountW+:AmountW] = AmountW'($urandom_range(15, 1));
      fork
        if (trial % 2 == 0) u_apb.write(path_cnt_address(path, PathTimeout), value);
        else u_apb.write(bundle_cnt_address(bundle, BundleUnrouted), value);
        begin
          repeat (2) @(posedge clk);
          pulse_events(pulse);
        end
      join
      read_expect(path_cnt_address(path, PathTimeout));
      read_expect(bundle_cnt_address(bundle, BundleUnrouted));
    end
    read_expect(AddrIrqRaw);
    u_apb.write(AddrIrqStatus, 32'hFF);
  endtask

  // Status inputs read back
  task automatic test_status();
    for (int round = 0; round < 20; round++) begin
      directed_status <= random_status_change(directed_status, 1000);
      @(posedge clk);
      for (int p = 0; p < Paths; p++) read_expect(AddrPathStatus + addr_t'(4 * p));
      for (int b = 0; b < Bundles; b++) read_expect(AddrBundleStatus + addr_t'(4 * b));
      read_expect(AddrEscStatus);
      for (int d = 0; d < Decoders; d++) read_expect(AddrSoftStatus + addr_t'(4 * d));
      for (int p = 0; p < Paths; p++) read_expect(AddrPathQueue + addr_t'(4 * p));
      for (int f = 0; f < Bundles * Vcs; f++) read_expect(AddrBacklog + addr_t'(4 * f));
    end

    // A status input that changes in every cycle: the read returns the value
    // of the first access cycle
    for (int round = 0; round < 8; round++) begin
      fork
        read_expect_at_first_cycle(AddrPathQueue + addr_t'(4 * (round % Paths)));
        begin
          repeat (4) begin
            directed_status <= random_status_change(directed_status, 1000);
            @(posedge clk);
          end
        end
      join
    end
    directed_status <= reset_status();
    @(posedge clk);
  endtask

  // Reset in the setup phase, in the access phase and under counter traffic
  task automatic test_reset_in_access();
    for (int phase = 0; phase < 2; phase++) begin
      fork
        u_apb.write(AddrLeader, 32'h0000_000F);
        begin
          if (phase == 1) @(posedge clk);
          rst_n <= 1'b0;
        end
      join
      check(u_apb.last_aborted, "transfer with a reset in it was not abandoned");
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      read_expect(AddrLeader);
    end

    u_apb.write(path_cnt_address(1, PathReplay), 32'h0000_1234);
    event_permille = 300;
    corrected_permille = 300;
    repeat (50) @(posedge clk);
    reset_block(3);
    read_expect(AddrId);
    event_permille = 0;
    corrected_permille = 0;
    repeat (2) @(posedge clk);
    read_all_registers();
  endtask

  // Random accesses under random events and status, with resets
  task automatic test_random();
    bit done;
    done = 1'b0;
    // The select drives the block's status inputs and changes at a clock
    // edge, so it is assigned nonblocking. Set blocking, the block took the
    // new status at that edge while its checker sampled the old one.
    status_random <= 1'b1;
    event_permille = 40;
    corrected_permille = 100;
    u_apb.idle_min = 0;
    u_apb.idle_max = 3;
    fork
      begin
        for (int access = 0; access < RandomAccesses; access ++) begin
          addr_t address;
          word_t data;
          logic  error;
          address = random_address();
          data = random_data(address);
          u_apb.transfer(chance(500), address, data, read_data, error);
          u_apb.random_idle();
        end
        done = 1'b1;
      end
      begin
        while (!done) begin
          repeat ($urandom_range(
              3000, 800
          )) begin
            @(posedge clk);
            if (done) break;
          end
          if (!done) reset_block($urandom_range(3, 1));
        end
      end
    join
    status_random <= 1'b0;
    event_permille = 0;
    corrected_permille = 0;
    @(posedge clk);
    read_all_registers();
  endtask

  function automatic void run_test(input string name);
    $display("csr: test %s at %0t", name, $time);
  endfunction

  // Sequence

  initial begin
    int total_passed;
    int total_failed;
    int unhit;

    u_apb.name = "csr apb";
    u_apb.idle_max = 0;
    for (int g = 0; g < GroupCount; g++) begin
      cover_read[g]  = 0;
      cover_write[g] = 0;
    end
    for (int e = 0; e < ErrorCount; e++) cover_error[e] = 0;
    unclear_zero_answers[0] = 0;
    unclear_zero_answers[1] = 0;

    @(posedge clk);
    run_test("reset_start");
    test_reset_start();
    run_test("first_cycle_write");
    test_first_cycle_write();
    run_test("address_scan");
    test_address_scan();
    run_test("read_write");
    test_read_write();
    run_test("path_cfg");
    test_path_cfg();
    run_test("reserve");
    test_reserve();
    run_test("zero_settings");
    test_zero_settings();
    run_test("interrupts");
    test_interrupts();
    run_test("counters");
    test_counters();
    run_test("status");
    test_status();
    run_test("reset_in_access");
    test_reset_in_access();
    run_test("random");
    test_random();
    repeat (4) @(posedge clk);

    // Cover points
    unhit = 0;
    for (int g = 0; g < GroupCount; g++) begin
      group_e group;
      group = group_e'(g);
      if (cover_read[g] == 0) begin
        unhit++;
        $display("csr: cover point not hit: read of %s", group.name());
      end
      if (cover_write[g] == 0) begin
        unhit++;
        $display("csr: cover point not hit: write of %s", group.name());
      end
    end
    for (int e = 1; e < ErrorCount; e++) begin
      error_e reason;
      reason = error_e'(e);
      if (cover_error[e] == 0) begin
        unhit++;
        $display("csr: cover point not hit: PSLVERR for %s", reason.name());
      end
    end
    check(cover_back_to_back > 0, "cover point not hit: back-to-back transfers");
    check(cover_wait_low > 0, "cover point not hit: wait state");
    check(cover_first_cycle_read > 0, "cover point not hit: read in the first cycle after reset");
    check(cover_first_cycle_write > 0, "cover point not hit: write in the first cycle after reset");
    check(cover_reset_in_setup > 0, "cover point not hit: reset in a setup phase");
    check(cover_reset_in_access > 0, "cover point not hit: reset in an access phase");
    check(cover_reset_under_events > 0, "cover point not hit: reset under counter traffic");
    check(cover_set_meets_clear > 0, "cover point not hit: interrupt set meets its clear");
    check(cover_write_meets_increment > 0, "cover point not hit: counter write meets increment");
    check(cover_saturation > 0, "cover point not hit: counter saturation");
    check(cover_timeout_without_discard > 0,
          "cover point not hit: bundle timeout with no flit to discard");
    check(cover_irq_rise > 0 && cover_irq_fall > 0, "cover point not hit: irq rise and fall");
    check(unhit == 0, $sformatf("%0d register or error cover points not hit", unhit));

    $display("csr: wait states %0d", cover_wait_states);
    $display("csr: unclear zero settings answered OKAY %0d, PSLVERR %0d", unclear_zero_answers[0],
             unclear_zero_answers[1]);
    $display("csr: saturations with an unclear interrupt %0d", model.unclear_saturation_seen);

    foreach (failures_by_check[what]) begin
      if (failures_by_check[what] > 3)
        $display("csr: failed %0d times: %s", failures_by_check[what], what);
    end

    total_passed = passed + u_apb.passed;
    total_failed = failed + u_apb.failed;
    $display("csr: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "csr: failures");
    $finish;
  end

endmodule

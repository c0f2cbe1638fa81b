// Link partner: the far end of one bundle, on the PHY side of its paths

`include "tro_defs.vh"

// Path p of the model sits at bundle position position_cfg[p]. It decodes on
// hard bits only. It drains, parks and wakes its paths with the block as
// leader or follower, and its own PHY power is a delay, drawn per wake, before
// a woken path sends.
module tro_link_partner_bfm
  import tro_partner_codec_pkg::*;
#(
    parameter int PATHS = 4,
    parameter int BUNDLE = 0,
    parameter int CAPACITY = 64,
    parameter int REPLAY_ENTRIES = `TRO_REPLAY_ENTRIES,
    parameter int REPLAY_TIMEOUT = 1200,
    parameter int SEND_QUEUE_LIMIT = 4
) (
    input logic clk,
    input logic rst_n,

    // PHY side, flat per path like the block's own ports
    output logic [            PATHS-1:0] m_tx_valid,
    input  logic [            PATHS-1:0] m_tx_ready,
    output logic [PATHS*`TRO_BEAT_W-1:0] m_tx_data,

    input logic [                PATHS-1:0] s_rx_valid,
    input logic [    PATHS*`TRO_BEAT_W-1:0] s_rx_data,
    input logic [PATHS*`TRO_BEAT_REL_W-1:0] s_rx_rel,

    // New flits from the traffic source
    input  logic                      s_flit_valid,
    output logic                      s_flit_ready,
    input  logic                      s_flit_vc,
    input  logic [   `TRO_NODE_W-1:0] s_flit_dest,
    input  logic [`TRO_PAYLOAD_W-1:0] s_flit_payload,

    // Flits released in BSN order
    output logic                      m_deliver_valid,
    output logic                      m_deliver_vc,
    output logic [   `TRO_NODE_W-1:0] m_deliver_dest,
    output logic [    `TRO_BSN_W-1:0] m_deliver_bsn,
    output logic [`TRO_PAYLOAD_W-1:0] m_deliver_payload
);

  localparam int VCS = `TRO_VCS;
  localparam int POSITIONS = `TRO_POSITIONS;
  localparam int PSN_SPACE = 1 << `TRO_PSN_W;
  localparam int BSN_SPACE = 1 << `TRO_BSN_W;
  localparam int WINDOW = `TRO_PSN_WINDOW;
  localparam int REORDER = `TRO_BSN_WINDOW;
  localparam int AHEAD_MAX = `TRO_BSN_AHEAD_MAX;
  localparam int PERIOD = `TRO_AM_DATA_BEATS + 1;
  localparam int LS_HOLD = 16;
  localparam int INIT_GUARD = 1024;
  localparam int NO_PATH = -1;
  localparam logic [`TRO_BEAT_W-1:0] MARKER_BEAT = {
    `TRO_AM_LANE3, `TRO_AM_LANE2, `TRO_AM_LANE1, `TRO_AM_LANE0
  };

  // Health figure with the register defaults
  localparam int HEALTH_SHIFT = 6;
  localparam int HEALTH_ESC = 16;
  localparam int HEALTH_NAK = 32;
  localparam int HEALTH_TIMEOUT = 64;
  localparam int HEALTH_MAX = 65535;

  // Path modes
  localparam int MODE_OFF = 0;
  localparam int MODE_RESTART = 1;
  localparam int MODE_UP = 2;
  localparam int MODE_STANDBY = 3;

  // Store outcomes
  localparam int STORED = 0;
  localparam int DUPLICATE = 1;
  localparam int BEYOND = 2;
  localparam int OLD_DUPLICATE = 3;

  // Forced losses
  localparam int LOSS_DATA = 0;
  localparam int LOSS_ACK_CARRIER = 1;
  localparam int LOSS_CONTROL = 2;
  localparam int LOSS_LAST_DATA = 3;
  localparam int DAMAGE_LINE = 0;
  localparam int DAMAGE_CRC = 1;
  localparam int DAMAGE_MISCORRECT = 2;
  localparam int DAMAGE_SOFT = 3;
  localparam int DAMAGE_SOFT_POISON = 4;

  // Soft damage pattern, one entry a position: the flip in bit 15, the
  // reliability in bits 14:12, the row in bits 11:6 and the column in bits
  // 5:0, up to SOFT_PATTERN_END. The reliabilities of a damaged block wait in
  // tx_rel for the bench. A poisoned flit forges the ACK record of path
  // poison_path.
  localparam int SOFT_PATTERN_MAX = 64;
  localparam logic [15:0] SOFT_PATTERN_END = 16'hffff;
  localparam int REL_BLOCK_W = BLOCK_W * `TRO_REL_W;

  logic [15:0] soft_pattern[SOFT_PATTERN_MAX];
  int soft_pattern_size = 0;
  logic [REL_BLOCK_W-1:0] tx_rel[PATHS];
  bit tx_rel_valid[PATHS];
  int soft_damages = 0;
  int soft_escalations = 0;
  int poison_path = 0;
  logic [`TRO_PSN_W-1:0] poison_base;

  // Losses of received flits
  localparam int RX_LOSS_DATA = 0;
  localparam int RX_LOSS_ACK_CARRIER = 1;
  localparam int RX_LOSS_CONTROL = 2;

  typedef struct {
    int path;
    bit epoch;
    logic [`TRO_PSN_W-1:0] base;
    bit nak;
    logic [WINDOW-1:0] map;
    logic [WINDOW-1:0] mask;
  } record_t;

  typedef struct {
    payload_t payload;
    logic [`TRO_NODE_W-1:0] dest;
  } new_flit_t;

  typedef struct {
    payload_t payload;
    bit vc;
    logic [`TRO_NODE_W-1:0] dest;
    logic [`TRO_BSN_W-1:0] bsn;
  } delivery_t;

  typedef struct {
    int kind;
    int path;
    int vc;
    int bsn;
    int psn;
    int damage;
  } loss_t;

  typedef struct {
    int kind;
    int path;
    bit data;
    bit replay;
    int vc;
    int bsn;
    int psn;
    int record_position;
    int record_base;
    longint cycle;
  } loss_done_t;

  // Settings the bench may change before reset ends
  string name = "partner";
  int path_total = PATHS;
  int position_cfg[PATHS];
  int bundle_cfg = BUNDLE;
  bit path_enable[PATHS];
  bit new_flit_path[PATHS];

  // Test hooks: line signal per path, release held back, records ignored
  bit rx_signal[PATHS];
  bit hold_release = 1'b0;
  bit record_blind[PATHS];
  bit trace = 1'b0;

  // Test hooks: positions whose record no header carries, and paths on which
  // every control flit goes out with a bad CRC
  bit record_left_out[POSITIONS];
  bit control_lost[PATHS];
  int control_lost_sent = 0;

  // Counters
  longint cycle;
  int flits_sent[VCS];
  int replays_sent;
  int control_sent;
  int blocks_received;
  int decode_failures;
  int crc_errors;
  int corrected_bits;
  int naks_set;
  int naks_received;
  int timeouts;
  int stored;
  int duplicates;
  int old_duplicates;
  int beyond_credit;
  int delivered;
  int init_discards;
  // Bench setting: mark the PSN of a data flit discarded while the bundle is
  // not running, as the block's link receive does, and log its position and
  // PSN
  bit mark_idle_discards;
  int idle_discard_position[$];
  logic [`TRO_PSN_W-1:0] idle_discard_psn[$];
  int restarts;
  int mismatches;
  int old_epoch_flits;
  int stale_words;
  int protocol_errors;
  int initializations;
  int lock_losses;
  int rx_dropped;
  int stall_window;
  int stall_entries;
  int stall_credit;
  int stall_empty;
  int miscorrections;
  int miscorrections_checked;

  // Checks of the block's side, off unless the bench turns them on. The
  // bench copies the block's power request of each path into far_power.
  // Times are counted in check_cycle, which no reset of this end clears.
  localparam int SHARE_BASE = 16;
  localparam int CREDIT_EPOCH = 128;
  localparam int BLOCK_CYCLES_MIN = 8;
  localparam int FRAMES_WAITING = 2;
  localparam int SOFT_BLOCK_MIN = 32;
  localparam int SOFT_HELD = 2;
  bit check_credits = 1'b0;
  int credit_reserve = 16;
  bit check_records = 1'b0;
  int record_flight = 400;
  bit far_power[PATHS];
  longint check_cycle = 0;
  int credit_paths = 0;
  int credit_unused_peak[VCS];
  int credit_breaches = 0;
  // VCs on which this end has sent a new flit since the bundle was last
  // initialized here
  bit credit_carried[VCS];
  int record_checked = 0;
  int record_errors = 0;
  bit far_power_seen[PATHS];
  longint far_down_at[PATHS];
  longint far_up_at[PATHS];
  longint request_last[PATHS][2];
  longint request_before_up[PATHS][2];
  longint request_after_up[PATHS][2];
  int record_down_checks[PATHS];
  int record_waking_absent[PATHS];
  bit far_record_back[PATHS];
  longint far_record_at[PATHS];
  bit far_record_epoch[PATHS];

  // Test hooks: every block received on a path lost while its blackout is
  // set, and the wait of each lost data flit until a copy of it is stored
  typedef struct {
    bit vc;
    logic [`TRO_BSN_W-1:0] bsn;
    longint lost_at;
    bit blackout;
  } watch_t;
  typedef struct {
    bit vc;
    logic [`TRO_BSN_W-1:0] bsn;
    longint wait_cycles;
    bit blackout;
  } replay_wait_t;
  bit rx_blackout[PATHS];
  int blackout_dropped = 0;
  watch_t replay_watch[$];
  replay_wait_t replay_waits[$];

  // PSN order of the block's frames on each path, checked on every seed.
  // The bench sets rx_unheard while it keeps a path's beats from this end,
  // because blocks missed that way leave no trace here.
  bit check_psn = 1'b1;
  bit rx_unheard[PATHS];
  int psn_errors = 0;
  int psn_controls_matched = 0;
  int psn_low_checked = 0;
  int psn_naks_checked = 0;
  int psn_skips = 0;
  bit psn_track[PATHS];
  bit psn_track_epoch[PATHS];
  logic [`TRO_PSN_W-1:0] psn_expected[PATHS];
  bit psn_after_control[PATHS];
  bit psn_flushed[PATHS];
  bit psn_init_ack[PATHS];
  bit psn_skipped[PATHS][PSN_SPACE];
  bit psn_skipped_epoch[PATHS];
  logic [`TRO_PSN_W-1:0] nak_base_seen[PATHS];
  longint data_seen_at[PATHS];

  loss_t loss_requests[$];
  loss_done_t losses_done[$];
  loss_t rx_loss_requests[$];
  loss_done_t rx_losses_done[$];
  logic [`TRO_PSN_W-1:0] last_header_base[POSITIONS];

  // Transmit lanes
  int tx_position[PATHS];
  int tx_beat[PATHS];
  bit tx_block_valid[PATHS];
  block_t tx_block[PATHS];
  bit tx_presented[PATHS];

  // Path state
  int mode[PATHS];
  bit epoch_tx[PATHS];
  bit restart_req[PATHS];
  bit restart_seen_ack[PATHS];
  bit partner_restart_on_path[PATHS];
  bit credit_toggle[PATHS];
  int health[PATHS];
  int naks_since[PATHS];
  int timeouts_since[PATHS];

  // Transmit PSN window of each path
  logic [`TRO_PSN_W-1:0] next_psn[PATHS];
  logic [`TRO_PSN_W-1:0] psn_low[PATHS];
  bit psn_open[PATHS][PSN_SPACE];
  int psn_home[PATHS][PSN_SPACE];
  int psn_entry[PATHS][PSN_SPACE];
  logic [`TRO_GEN_W-1:0] psn_gen[PATHS][PSN_SPACE];
  int timer[PATHS];
  logic [`TRO_PSN_W-1:0] timer_psn[PATHS];
  bit timer_running[PATHS];

  // Replay data entries, each in the RAM of the path that first sent it
  bit data_used[PATHS][REPLAY_ENTRIES];
  logic [`TRO_GEN_W-1:0] data_gen[PATHS][REPLAY_ENTRIES];
  bit data_marked[PATHS][REPLAY_ENTRIES];
  bit data_vc[PATHS][REPLAY_ENTRIES];
  logic [`TRO_BSN_W-1:0] data_bsn[PATHS][REPLAY_ENTRIES];
  logic [`TRO_NODE_W-1:0] data_dest[PATHS][REPLAY_ENTRIES];
  payload_t data_payload[PATHS][REPLAY_ENTRIES];
  int data_current_path[PATHS][REPLAY_ENTRIES];
  logic [`TRO_PSN_W-1:0] data_current_psn[PATHS][REPLAY_ENTRIES];

  // Receive window of each path
  bit rx_accepted[PATHS];
  bit rx_epoch[PATHS];
  logic [`TRO_PSN_W-1:0] rx_base[PATHS];
  logic [WINDOW-1:0] rx_map[PATHS];
  logic [`TRO_PSN_W-1:0] rx_psn_low[PATHS];
  bit rx_psn_low_valid[PATHS];
  logic [`TRO_PSN_W-1:0] rx_control_next[PATHS];
  bit rx_control_valid[PATHS];
  bit rx_nak[PATHS];
  record_t records[$];

  // Bundle: link-state word
  logic [`TRO_LINK_STATE_W-1:0] ls_fields;
  logic [`TRO_LS_COUNTER_W-1:0] ls_counter;
  longint ls_last_bump;
  logic [`TRO_LS_COUNTER_W-1:0] ls_newest;
  bit ls_newest_valid;
  bit partner_park[POSITIONS];
  logic [`TRO_TX_STATE_W-1:0] partner_tx_state[POSITIONS];
  bit partner_restart[POSITIONS];
  int record_rotation;
  logic [`TRO_PSN_W-1:0] last_record_base[POSITIONS];

  // Bundle: initialization
  bit requesting;
  bit answering;
  longint guard_until;

  // Bundle and VC: sending and receiving
  logic [`TRO_BSN_W-1:0] next_bsn[VCS];
  logic [`TRO_BSN_W-1:0] credit_limit[VCS];
  new_flit_t request_queue[$];
  new_flit_t response_queue[$];
  logic [`TRO_BSN_W-1:0] head[VCS];
  bit store_full[VCS][BSN_SPACE];
  payload_t store_payload[VCS][BSN_SPACE];
  logic [`TRO_NODE_W-1:0] store_dest[VCS][BSN_SPACE];
  delivery_t deliver_queue[$];

  // Health and power settings, the far end's register defaults
  localparam int LOAD_WINDOW = 1024;
  localparam int PARK_CONFIRM = 256;
  localparam int RECENT_SAMPLES = 4;
  localparam int RECENT_PERIOD = 128;
  int degrade_enter = 64;
  int degrade_leave = 32;
  int health_hold = 1024;
  int load_low = 40;
  int load_high = 80;
  int park_hold = 4;
  int drain_limit = 4096;
  int health_down = 16384;
  int down_timeouts = 4;
  int weight_active = 16;
  int weight_degraded = 1;
  int backlog_limit = 64;
  int silence_limit = 512;
  bit leader = 1'b0;

  // Cycles every path stays silent after a reset, as an end whose paths
  // start DOWN and wait out the restart hold-off. Zero restarts at once.
  int reset_holdoff = 0;

  // Own PHY power-up time, drawn from this range at every wake
  int power_delay_min = 20;
  int power_delay_max = 20;

  // Flits the source may queue here, raised by tests that build a backlog
  int send_queue_limit = SEND_QUEUE_LIMIT;

  // Test hook: drains started and cancelled in turn on one path until the
  // change counter has moved churn_steps times
  int churn_path = 0;
  int churn_steps = 0;
  bit churn_active = 1'b0;
  logic [`TRO_LS_COUNTER_W-1:0] churn_counter;

  // Drain progress of an up path
  localparam int PARK_NONE = 0;
  localparam int PARK_DRAINING = 1;
  localparam int PARK_DRAINED = 2;

  // Health and power state
  bit own_degraded[PATHS];
  int degrade_run[PATHS];
  bit partner_degraded[POSITIONS];
  int park_state[PATHS];
  bit partner_park_seen[PATHS];
  longint drain_started[PATHS];
  logic [`TRO_LS_COUNTER_W-1:0] drained_counter[PATHS];
  bit drained_counter_valid[PATHS];
  longint drained_shown[PATHS];
  int power_wait[PATHS];
  logic [PATHS-1:0] rx_lock;
  int silence_count[PATHS];
  int silences[PATHS];
  int backlog_wakes;
  int new_flit_skips[PATHS];
  int timeout_run[PATHS];
  int stale_records;
  logic [`TRO_PSN_W-1:0] recent_low[PATHS][RECENT_SAMPLES];
  int window_flits;
  int low_windows;
  bit load_is_high;
  int window_load;
  int up_paths_before;

  // Power records for the bench
  int parks[PATHS];
  int wakes[PATHS];
  int drains[PATHS];
  int drains_cancelled[PATHS];
  longint parked_at[PATHS];
  longint woken_at[PATHS];
  bit partner_drained[POSITIONS];
  longint partner_drained_at[POSITIONS][$];
  int stored_path[VCS][BSN_SPACE];
  longint stored_at[VCS][BSN_SPACE];

  // Helpers

  function automatic int path_of_position(input int position);
    for (int p = 0; p < PATHS; p++) if (path_enable[p] && position_cfg[p] == position) return p;
    return NO_PATH;
  endfunction

  function automatic bit running();
    return !requesting && !answering;
  endfunction

  function automatic bit usable(input int p);
    return path_enable[p] && mode[p] == MODE_UP && park_state[p] == PARK_NONE && running();
  endfunction

  function automatic int psn_in_use(input int p);
    return int'(`TRO_PSN_W'(next_psn[p] - psn_low[p]));
  endfunction

  function automatic logic [`TRO_CREDIT_W-1:0] credit_grant(input int vc);
    return `TRO_CREDIT_W'(head[vc] + CAPACITY);
  endfunction

  function automatic void protocol_error(input string what);
    protocol_errors++;
    $display("%s: protocol error at cycle %0d: %s", name, cycle, what);
  endfunction

  // Reset

  task automatic reset_state();
    cycle = 0;
    for (int vc = 0; vc < VCS; vc++) begin
      flits_sent[vc] = 0;
      next_bsn[vc] = '0;
      credit_limit[vc] = '0;
      credit_carried[vc] = 1'b0;
      head[vc] = '0;
      for (int b = 0; b < BSN_SPACE; b++) store_full[vc][b] = 1'b0;
    end
    replays_sent = 0;
    control_sent = 0;
    blocks_received = 0;
    decode_failures = 0;
    crc_errors = 0;
    corrected_bits = 0;
    naks_set = 0;
    naks_received = 0;
    timeouts = 0;
    stored = 0;
    duplicates = 0;
    old_duplicates = 0;
    beyond_credit = 0;
    delivered = 0;
    init_discards = 0;
    restarts = 0;
    mismatches = 0;
    old_epoch_flits = 0;
    stale_words = 0;
    protocol_errors = 0;
    initializations = 0;
    lock_losses = 0;
    rx_dropped = 0;
    stall_window = 0;
    stall_entries = 0;
    stall_credit = 0;
    stall_empty = 0;
    miscorrections = 0;
    miscorrections_checked = 0;
    rx_losses_done.delete();
    for (int q = 0; q < POSITIONS; q++) last_header_base[q] = '0;
    losses_done.delete();
    request_queue.delete();
    response_queue.delete();
    deliver_queue.delete();
    records.delete();

    for (int p = 0; p < PATHS; p++) begin
      tx_position[p] = 0;
      tx_beat[p] = 0;
      tx_block_valid[p] = 1'b0;
      tx_presented[p] = 1'b0;
      mode[p] = path_enable[p] ? MODE_RESTART : MODE_OFF;
      epoch_tx[p] = 1'b1;
      restart_req[p] = 1'b1;
      restart_seen_ack[p] = 1'b0;
      partner_restart_on_path[p] = 1'b0;
      credit_toggle[p] = 1'b0;
      health[p] = 0;
      naks_since[p] = 0;
      timeouts_since[p] = 0;
      next_psn[p] = '0;
      psn_low[p] = '0;
      timer_running[p] = 1'b0;
      for (int x = 0; x < PSN_SPACE; x++) psn_open[p][x] = 1'b0;
      for (int e = 0; e < REPLAY_ENTRIES; e++) begin
        data_used[p][e] = 1'b0;
        data_gen[p][e] = '0;
        data_marked[p][e] = 1'b0;
      end
      clear_receive_window(p);
      rx_accepted[p] = 1'b0;
      rx_epoch[p] = 1'b0;
      forget_psn_order(p);
      psn_init_ack[p] = 1'b0;
      for (int x = 0; x < PSN_SPACE; x++) psn_skipped[p][x] = 1'b0;
    end

    ls_fields = '0;
    ls_counter = '0;
    ls_last_bump = -longint'(LS_HOLD);
    ls_newest = '0;
    ls_newest_valid = 1'b0;
    for (int q = 0; q < POSITIONS; q++) begin
      partner_park[q] = 1'b0;
      partner_tx_state[q] = `TRO_TX_DOWN;
      partner_restart[q] = 1'b0;
    end
    record_rotation = 0;
    for (int q = 0; q < POSITIONS; q++) last_record_base[q] = '0;
    requesting  = 1'b1;
    answering   = 1'b0;
    guard_until = 0;
    reset_power_state();
    for (int p = 0; p < PATHS; p++) power_wait[p] = reset_holdoff;
  endtask

  task automatic clear_receive_window(input int p);
    rx_base[p] = '0;
    rx_map[p] = '0;
    rx_psn_low[p] = '0;
    rx_psn_low_valid[p] = 1'b0;
    rx_control_valid[p] = 1'b0;
    rx_nak[p] = 1'b0;
  endtask

  initial begin
    for (int vc = 0; vc < VCS; vc++) credit_unused_peak[vc] = 0;
    for (int p = 0; p < PATHS; p++) begin
      far_power[p] = 1'b0;
      far_power_seen[p] = 1'b0;
      far_down_at[p] = 0;
      far_up_at[p] = -1;
      rx_blackout[p] = 1'b0;
      rx_unheard[p] = 1'b0;
      data_seen_at[p] = -1;
      record_down_checks[p] = 0;
      record_waking_absent[p] = 0;
      far_record_back[p] = 1'b0;
      far_record_at[p] = -1;
      far_record_epoch[p] = 1'b0;
      for (int e = 0; e < 2; e++) begin
        request_last[p][e] = -1;
        request_before_up[p][e] = -1;
        request_after_up[p][e] = -1;
      end
    end
  end

  initial begin
    for (int p = 0; p < PATHS; p++) begin
      position_cfg[p]  = p;
      path_enable[p]   = 1'b1;
      new_flit_path[p] = 1'b1;
      rx_signal[p]     = 1'b1;
      record_blind[p]  = 1'b0;
      control_lost[p]  = 1'b0;
    end
    for (int q = 0; q < POSITIONS; q++) record_left_out[q] = 1'b0;
  end

  // Health figure, once per decoded block

  task automatic update_health(input int p, input int corrected, input bit failed);
    int x;
    x = corrected + (failed ? HEALTH_ESC : 0) + HEALTH_NAK * naks_since[p] +
        HEALTH_TIMEOUT * timeouts_since[p];
    naks_since[p] = 0;
    timeouts_since[p] = 0;
    health[p] = health[p] - ((health[p] + (1 << HEALTH_SHIFT) - 1) >>> HEALTH_SHIFT) + x;
    if (health[p] > HEALTH_MAX) health[p] = HEALTH_MAX;
  endtask

  // Own view of each path and the block's receive health

  function automatic bit path_degraded(input int p);
    return own_degraded[p] || partner_degraded[position_cfg[p]];
  endfunction

  function automatic logic [POSITIONS-1:0] rx_health_bits();
    logic [POSITIONS-1:0] bits;
    int p;
    bits = '0;
    for (int q = 0; q < POSITIONS; q++) begin
      p = path_of_position(q);
      if (p != NO_PATH) bits[q] = own_degraded[p];
    end
    return bits;
  endfunction

  // The own-degraded flag follows H past a threshold held for health_hold cycles
  task automatic follow_health(input int p);
    bit crossing;
    crossing = own_degraded[p] ? health[p] < degrade_leave : health[p] > degrade_enter;
    degrade_run[p] = crossing ? degrade_run[p] + 1 : 0;
    if (degrade_run[p] >= health_hold) begin
      own_degraded[p] = !own_degraded[p];
      degrade_run[p] = 0;
    end
  endtask

  // New flits by weight: a DEGRADED path takes weight_degraded of every
  // weight_active turns while an ACTIVE path is usable
  function automatic bit new_flit_turn(input int p);
    bit active_left;
    if (!path_degraded(p) || (!may_send(0) && !may_send(1))) return 1'b1;
    active_left = 1'b0;
    for (int q = 0; q < PATHS; q++)
      if (q != p && usable(q) && new_flit_path[q] && !path_degraded(q)) active_left = 1'b1;
    if (!active_left) return 1'b1;
    new_flit_skips[p] += weight_degraded;
    if (new_flit_skips[p] < weight_active) return 1'b0;
    new_flit_skips[p] -= weight_active;
    return 1'b1;
  endfunction

  // Drain, park and wake

  function automatic logic [`TRO_TX_STATE_W-1:0] tx_state_of(input int p);
    if (mode[p] == MODE_STANDBY) return `TRO_TX_DRAINED;
    if (mode[p] != MODE_UP) return `TRO_TX_DOWN;
    if (park_state[p] == PARK_DRAINING) return `TRO_TX_DRAINING;
    if (park_state[p] == PARK_DRAINED) return `TRO_TX_DRAINED;
    return `TRO_TX_UP;
  endfunction

  function automatic bit park_intent(input int p);
    return mode[p] == MODE_STANDBY || (mode[p] == MODE_UP && park_state[p] != PARK_NONE);
  endfunction

  function automatic int usable_paths();
    int count;
    count = 0;
    for (int p = 0; p < PATHS; p++) if (usable(p)) count++;
    return count;
  endfunction

  // Up paths that are not draining, whether or not the bundle runs
  function automatic int up_paths();
    int count;
    count = 0;
    for (int p = 0; p < PATHS; p++)
      if (path_enable[p] && mode[p] == MODE_UP && park_state[p] == PARK_NONE) count++;
    return count;
  endfunction

  function automatic bit any_draining();
    for (int p = 0; p < PATHS; p++) if (mode[p] == MODE_UP && park_state[p] != PARK_NONE) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_waking();
    for (int p = 0; p < PATHS; p++) if (path_enable[p] && mode[p] == MODE_RESTART) return 1'b1;
    return 1'b0;
  endfunction

  // Healthiest parked path, ties to the lower position
  function automatic int parked_to_wake();
    int best;
    int p;
    best = NO_PATH;
    for (int q = 0; q < POSITIONS; q++) begin
      p = path_of_position(q);
      if (p == NO_PATH || mode[p] != MODE_STANDBY) continue;
      if (best == NO_PATH || health[p] < health[best]) best = p;
    end
    return best;
  endfunction

  // Worst usable path, ties to the lower position
  function automatic int usable_to_park();
    int worst;
    int p;
    worst = NO_PATH;
    for (int q = 0; q < POSITIONS; q++) begin
      p = path_of_position(q);
      if (p == NO_PATH || !usable(p)) continue;
      if (worst == NO_PATH || health[p] > health[worst]) worst = p;
    end
    return worst;
  endfunction

  task automatic reset_power_state();
    for (int p = 0; p < PATHS; p++) begin
      own_degraded[p] = 1'b0;
      degrade_run[p] = 0;
      park_state[p] = PARK_NONE;
      partner_park_seen[p] = 1'b0;
      drained_shown[p] = -1;
      power_wait[p] = 0;
      silence_count[p] = 0;
      silences[p] = 0;
      new_flit_skips[p] = 0;
      timeout_run[p] = 0;
      forget_recent_low(p, psn_low[p]);
      parks[p] = 0;
      wakes[p] = 0;
      drains[p] = 0;
      drains_cancelled[p] = 0;
      parked_at[p] = -1;
      woken_at[p] = -1;
    end
    for (int q = 0; q < POSITIONS; q++) begin
      partner_degraded[q] = 1'b0;
      partner_drained[q] = 1'b0;
      partner_drained_at[q].delete();
    end
    for (int vc = 0; vc < VCS; vc++)
    for (int b = 0; b < BSN_SPACE; b++) begin
      stored_path[vc][b] = NO_PATH;
      stored_at[vc][b] = -1;
    end
    stale_records = 0;
    backlog_wakes = 0;
    churn_steps = 0;
    churn_active = 1'b0;
    churn_counter = '0;
    window_flits = 0;
    low_windows = 0;
    load_is_high = 1'b0;
    window_load = 0;
    up_paths_before = 0;
  endtask

  // Entering DOWN ends any drain and marks the path degraded
  task automatic enter_down(input int p);
    park_state[p] = PARK_NONE;
    own_degraded[p] = 1'b1;
    degrade_run[p] = 0;
    power_wait[p] = 0;
    timeout_run[p] = 0;
    forget_recent_low(p, '0);
  endtask

  task automatic start_drain(input int p);
    park_state[p] = PARK_DRAINING;
    drain_started[p] = cycle;
    partner_park_seen[p] = partner_park[position_cfg[p]];
    drained_shown[p] = -1;
    drains[p]++;
    if (trace) $display("%s: cycle %0d path %0d drains", name, cycle, p);
  endtask

  task automatic cancel_drain(input int p, input string why);
    park_state[p] = PARK_NONE;
    drains_cancelled[p]++;
    $display("%s: cycle %0d path %0d cancels its drain: %s", name, cycle, p, why);
  endtask

  // The window is empty, so only a control flit can be on the line. Its
  // block is finished before the PHY powers down, so the block never sees
  // half a block from a parking partner.
  task automatic enter_standby(input int p);
    mode[p] = MODE_STANDBY;
    park_state[p] = PARK_NONE;
    timer_running[p] = 1'b0;
    rx_accepted[p] = 1'b0;
    clear_receive_window(p);
    if (tx_position[p] == 0 || !tx_block_valid[p]) restart_stream(p);
    parks[p]++;
    parked_at[p] = cycle;
    $display("%s: cycle %0d path %0d parks", name, cycle, p);
  endtask

  // Waking runs the restart exchange once this end's PHY is powered again
  task automatic wake_path(input int p, input string why);
    mode[p] = MODE_RESTART;
    epoch_tx[p] = !epoch_tx[p];
    restart_req[p] = 1'b1;
    restart_seen_ack[p] = 1'b0;
    partner_restart_on_path[p] = 1'b0;
    next_psn[p] = '0;
    psn_low[p] = '0;
    power_wait[p] = power_delay_max > power_delay_min ?
        $urandom_range(power_delay_max, power_delay_min) : power_delay_min;
    forget_recent_low(p, psn_low[p]);
    wakes[p]++;
    woken_at[p] = cycle;
    $display("%s: cycle %0d path %0d wakes: %s", name, cycle, p, why);
  endtask

  task automatic restart_stream(input int p);
    tx_position[p] = 0;
    tx_beat[p] = 0;
    tx_block_valid[p] = 1'b0;
  endtask

  // Park rules on an applied word of the block
  task automatic apply_park_word(input logic [`TRO_LS_COUNTER_W-1:0] counter);
    int p;
    bit shows_drained;
    for (int q = 0; q < POSITIONS; q++) begin
      shows_drained = partner_tx_state[q] == `TRO_TX_DRAINED;
      if (shows_drained && !partner_drained[q]) partner_drained_at[q].push_back(cycle);
      partner_drained[q] = shows_drained;
      p = path_of_position(q);
      if (p == NO_PATH) continue;
      if (mode[p] == MODE_STANDBY && !partner_park[q]) begin
        wake_path(p, "the block shows no park intent");
      end else if (mode[p] == MODE_UP && park_state[p] != PARK_NONE) begin
        if (partner_park[q]) partner_park_seen[p] = 1'b1;
        if (partner_park_seen[p] && !partner_park[q]) begin
          cancel_drain(p, "the block withdrew its park intent");
        end else if (park_state[p] == PARK_DRAINED && partner_park[q] && shows_drained &&
                     (!drained_counter_valid[p] || counter_newer(counter, drained_counter[p]))) begin
          enter_standby(p);
        end
      end else if (!leader && usable(p) && partner_park[q] && !load_is_high &&
                   usable_paths() > 1) begin
        start_drain(p);
        partner_park_seen[p] = 1'b1;
      end
    end
  endtask

  // One cycle of health, drain, load and wake
  task automatic power_step();
    int p;
    int up_now;
    bit replay_stuck;

    for (p = 0; p < path_total; p++) begin
      follow_health(p);
      if (power_wait[p] != 0) power_wait[p]--;

      // Receive silence: lock kept but no block passes the flit check
      if (!rx_lock[p] || mode[p] == MODE_STANDBY || !path_enable[p]) silence_count[p] = 0;
      else silence_count[p]++;
      if (silence_count[p] >= silence_limit) begin
        silence_count[p] = 0;
        if (mode[p] == MODE_UP || mode[p] == MODE_RESTART) begin
          silences[p]++;
          $display("%s: cycle %0d path %0d goes down: receive silence", name, cycle, p);
          go_down(p);
        end
      end

      // A path whose figure or replay timer says it is lost goes down
      if (mode[p] == MODE_UP &&
          (health[p] > health_down || (down_timeouts != 0 && timeout_run[p] >= down_timeouts))) begin
        $display("%s: cycle %0d path %0d goes down: figure %0d, %0d timeouts in a row", name,
                 cycle, p, health[p], timeout_run[p]);
        go_down(p);
      end
      if (mode[p] != MODE_UP || park_state[p] == PARK_NONE) continue;

      // Drained once no PSN is open and no data entry of the path is in use
      if (park_state[p] == PARK_DRAINING && psn_in_use(p) == 0 && entries_of(p) == 0) begin
        park_state[p] = PARK_DRAINED;
        drained_counter[p] = ls_newest;
        drained_counter_valid[p] = ls_newest_valid;
      end
      if (park_state[p] == PARK_DRAINED && drained_shown[p] < 0 &&
          ls_fields[position_cfg[p]*`TRO_LS_PATH_W+1+:`TRO_TX_STATE_W] == `TRO_TX_DRAINED &&
          ls_fields[position_cfg[p]*`TRO_LS_PATH_W+`TRO_LS_PARK])
        drained_shown[p] = cycle;

      // The block may have applied this end's last word before it parked
      if (park_state[p] == PARK_DRAINED && drained_shown[p] >= 0 &&
          cycle - drained_shown[p] >= longint'(PARK_CONFIRM) &&
          partner_park[position_cfg[p]] &&
          partner_tx_state[position_cfg[p]] == `TRO_TX_DRAINED)
        enter_standby(p);
      else if (cycle - drain_started[p] >= longint'(drain_limit))
        cancel_drain(p, "drain limit");
    end

    if (cycle % longint'(RECENT_PERIOD) == 0) sample_recent_low();

    // Load windows: the leader parks after park_hold low ones, high load wakes
    if (cycle % longint'(LOAD_WINDOW) == 0) begin
      window_load = flits_sent[0] + flits_sent[1] - window_flits;
      window_flits = flits_sent[0] + flits_sent[1];
      load_is_high = window_load > load_high * usable_paths();
      if (window_load < load_low * usable_paths()) low_windows++;
      else low_windows = 0;
      if (load_is_high) begin
        p = parked_to_wake();
        if (p != NO_PATH) wake_path(p, "high load");
        for (int q = 0; q < path_total; q++)
          if (mode[q] == MODE_UP && park_state[q] != PARK_NONE) cancel_drain(q, "high load");
      end
      if (leader && low_windows >= park_hold && usable_paths() >= 2 && !any_draining()) begin
        p = usable_to_park();
        start_drain(p);
        low_windows = 0;
      end
    end

    // A backlog over the limit wakes the healthiest parked path and cancels drains
    if (request_queue.size() + response_queue.size() > backlog_limit) begin
      p = parked_to_wake();
      if (p != NO_PATH && !any_waking()) begin
        backlog_wakes++;
        wake_path(p, "backlog");
      end
      for (int q = 0; q < path_total; q++)
        if (mode[q] == MODE_UP && park_state[q] != PARK_NONE) cancel_drain(q, "backlog");
    end

    // Churn hook: counter steps are counted as they go out, and the churn
    // ends with the path draining
    if (ls_counter != churn_counter) begin
      churn_counter = ls_counter;
      if (churn_steps != 0) churn_steps--;
    end
    if (churn_active && churn_steps == 0 && park_state[churn_path] != PARK_NONE &&
        ls_fields == wanted_fields())
      churn_active = 1'b0;
    if (churn_active && mode[churn_path] == MODE_UP && ls_fields == wanted_fields() &&
        cycle - ls_last_bump >= longint'(LS_HOLD)) begin
      if (park_state[churn_path] == PARK_NONE) start_drain(churn_path);
      else cancel_drain(churn_path, "churn");
    end

    // Every parked path wakes when the last usable one is lost
    up_now = up_paths();
    if (up_paths_before != 0 && up_now == 0)
      for (p = 0; p < path_total; p++)
        if (mode[p] == MODE_STANDBY) wake_path(p, "last usable path lost");
    up_paths_before = up_now;

    // A replay with no other usable path wakes a parked one
    replay_stuck = 1'b0;
    for (int hp = 0; hp < PATHS; hp++)
    for (int e = 0; e < REPLAY_ENTRIES; e++)
    if (data_used[hp][e] && data_marked[hp][e] && !other_usable(data_current_path[hp][e]))
      replay_stuck = 1'b1;
    if (replay_stuck && !any_waking()) begin
      p = parked_to_wake();
      if (p != NO_PATH) wake_path(p, "a replay needs it");
    end
  endtask

  // A record applies only with its base from PSN_LOW to the next PSN. One
  // sent before a NAK moved PSN_LOW on can trail the next PSN by more than
  // the window and read as newer, so such a base counts as beyond the next
  // PSN only when it also lies outside every PSN_LOW of the last few hundred
  // cycles.
  function automatic bit record_current(input int p, input logic [`TRO_PSN_W-1:0] base);
    return int'(`TRO_PSN_W'(base - psn_low[p])) <= psn_in_use(p);
  endfunction

  function automatic bit record_stale(input int p, input logic [`TRO_PSN_W-1:0] base);
    logic [`TRO_PSN_W-1:0] oldest;
    oldest = recent_low[p][RECENT_SAMPLES-1];
    return int'(`TRO_PSN_W'(base - oldest)) <= int'(`TRO_PSN_W'(next_psn[p] - oldest));
  endfunction

  task automatic forget_recent_low(input int p, input logic [`TRO_PSN_W-1:0] low);
    for (int i = 0; i < RECENT_SAMPLES; i++) recent_low[p][i] = low;
  endtask

  task automatic sample_recent_low();
    for (int p = 0; p < PATHS; p++) begin
      for (int i = RECENT_SAMPLES - 1; i > 0; i--) recent_low[p][i] = recent_low[p][i-1];
      recent_low[p][0] = psn_low[p];
    end
  endtask

  function automatic bit other_usable(input int current);
    for (int p = 0; p < PATHS; p++) if (p != current && usable(p)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int entries_of(input int p);
    int count;
    count = 0;
    for (int e = 0; e < REPLAY_ENTRIES; e++) if (data_used[p][e]) count++;
    return count;
  endfunction

  // Replay buffer

  task automatic free_data(input int home, input int entry);
    data_used[home][entry] = 1'b0;
    data_marked[home][entry] = 1'b0;
    data_gen[home][entry] = data_gen[home][entry] + 1'b1;
  endtask

  // NAK or timeout on one open PSN entry
  task automatic lose_entry(input int p, input logic [`TRO_PSN_W-1:0] x);
    int home;
    int entry;
    home  = psn_home[p][x];
    entry = psn_entry[p][x];
    if (data_used[home][entry] && data_gen[home][entry] == psn_gen[p][x] &&
        data_current_path[home][entry] == p && data_current_psn[home][entry] == x)
      data_marked[home][entry] = 1'b1;
    psn_open[p][x] = 1'b0;
  endtask

  task automatic advance_psn_low(input int p);
    while (psn_low[p] != next_psn[p] && !psn_open[p][psn_low[p]]) psn_low[p]++;
  endtask

  // Path DOWN: every open entry handled as a timeout, and a new restart
  task automatic go_down(input int p);
    logic [`TRO_PSN_W-1:0] x;
    x = psn_low[p];
    while (x != next_psn[p]) begin
      if (psn_open[p][x]) lose_entry(p, x);
      x++;
    end
    restarts++;
    enter_down(p);
    mode[p] = MODE_RESTART;
    epoch_tx[p] = !epoch_tx[p];
    restart_req[p] = 1'b1;
    restart_seen_ack[p] = 1'b0;
    next_psn[p] = '0;
    psn_low[p] = '0;
    timer_running[p] = 1'b0;
    rx_accepted[p] = 1'b0;
    clear_receive_window(p);
  endtask

  // All records of this cycle as one update: ACKs first, then NAKs
  task automatic apply_records();
    logic [`TRO_PSN_W-1:0] x;
    logic [`TRO_PSN_W-1:0] distance;
    int q;
    int home;
    int entry;
    bit acked;

    // A path in its restart exchange has no open entry. After a reset its
    // epoch can equal the one the partner still holds, so its stale records
    // are skipped here.
    foreach (records[i]) begin
      q = records[i].path;
      if (q == NO_PATH || mode[q] != MODE_UP || records[i].epoch != epoch_tx[q]) continue;
      if (record_blind[q]) continue;
      if (!record_current(q, records[i].base)) begin
        if (record_stale(q, records[i].base) || !psn_newer(records[i].base, next_psn[q]))
          stale_records++;
        else
          protocol_error($sformatf(
                         "path %0d: ACK base %0d beyond next PSN %0d", q, records[i].base, next_psn[q]
                         ));
        continue;
      end
      x = psn_low[q];
      while (x != next_psn[q]) begin
        if (psn_open[q][x]) begin
          distance = x - records[i].base;
          acked = int'(distance) >= WINDOW ||
              (records[i].mask[distance[5:0]] && records[i].map[distance[5:0]]);
          if (acked) begin
            home = psn_home[q][x];
            entry = psn_entry[q][x];
            psn_open[q][x] = 1'b0;
            timeout_run[q] = 0;
            if (data_used[home][entry] && data_gen[home][entry] == psn_gen[q][x])
              free_data(home, entry);
          end
        end
        x++;
      end
    end

    foreach (records[i]) begin
      q = records[i].path;
      if (q == NO_PATH || mode[q] != MODE_UP || records[i].epoch != epoch_tx[q]) continue;
      if (record_blind[q] || !records[i].nak || !record_current(q, records[i].base)) continue;
      x = records[i].base;
      if (psn_in_use(
              q
          ) != 0 && int'(`TRO_PSN_W'(x - psn_low[q])) < psn_in_use(
              q
          ) && psn_open[q][x]) begin
        naks_received++;
        lose_entry(q, x);
      end
    end
    records.delete();
    for (int p = 0; p < PATHS; p++) advance_psn_low(p);
  endtask

  task automatic run_timers();
    logic [`TRO_PSN_W-1:0] x;
    for (int p = 0; p < PATHS; p++) begin
      if (mode[p] != MODE_UP || psn_in_use(p) == 0) begin
        timer_running[p] = 1'b0;
        continue;
      end
      if (!timer_running[p] || timer_psn[p] != psn_low[p]) begin
        timer_running[p] = 1'b1;
        timer_psn[p] = psn_low[p];
        timer[p] = 0;
        continue;
      end
      timer[p]++;
      if (timer[p] >= REPLAY_TIMEOUT) begin
        timeouts++;
        timeouts_since[p]++;
        timeout_run[p]++;
        x = psn_low[p];
        while (x != next_psn[p]) begin
          if (psn_open[p][x]) lose_entry(p, x);
          x++;
        end
        advance_psn_low(p);
        timer_running[p] = 1'b0;
      end
    end
  endtask

  // Receive window

  task automatic settle_window(input int p);
    int shift;
    bit nak;
    logic [`TRO_PSN_W-1:0] old_base;
    old_base = rx_base[p];
    if (rx_psn_low_valid[p] && psn_newer(rx_psn_low[p], rx_base[p])) begin
      shift = int'(`TRO_PSN_W'(rx_psn_low[p] - rx_base[p]));
      rx_map[p] = shift >= WINDOW ? '0 : rx_map[p] >> shift;
      rx_base[p] = rx_psn_low[p];
    end
    while (rx_map[p][0]) begin
      rx_map[p] = rx_map[p] >> 1;
      rx_base[p]++;
    end
    for (logic [`TRO_PSN_W-1:0] x = old_base; x != rx_base[p]; x++) psn_skipped[p][x] = 1'b0;

    // A control flit's next PSN counts only until the base reaches it, or
    // after half the PSN space it would look newer again
    if (rx_control_valid[p] && !psn_newer(rx_control_next[p], rx_base[p]))
      rx_control_valid[p] = 1'b0;
    nak = rx_map[p] != 0 || (rx_control_valid[p] && psn_newer(rx_control_next[p], rx_base[p]));
    if (nak && !rx_nak[p]) begin
      naks_set++;
      naks_since[p]++;
    end
    if (nak && (!rx_nak[p] || rx_base[p] != nak_base_seen[p])) check_nak_base(p);
    rx_nak[p] = nak;
    nak_base_seen[p] = rx_base[p];
  endtask

  // A NAK must name a PSN that the block sent on the path
  task automatic check_nak_base(input int p);
    if (!check_psn || rx_epoch[p] != psn_skipped_epoch[p]) return;
    psn_naks_checked++;
    if (psn_skipped[p][rx_base[p]]) psn_error($sformatf(
        "path %0d: about to NAK PSN %0d, which the block never sent on the path", p, rx_base[p]));
  endtask

  task automatic mark_received(input int p, input logic [`TRO_PSN_W-1:0] psn);
    logic [`TRO_PSN_W-1:0] distance;
    distance = psn - rx_base[p];
    if (int'(distance) < WINDOW) rx_map[p][distance[5:0]] = 1'b1;
  endtask

  // Flit store

  function automatic void release_in_order(input int vc);
    delivery_t flit;
    if (hold_release) return;
    while (store_full[vc][head[vc]]) begin
      flit.payload = store_payload[vc][head[vc]];
      flit.vc = vc[0];
      flit.dest = store_dest[vc][head[vc]];
      flit.bsn = head[vc];
      deliver_queue.push_back(flit);
      store_full[vc][head[vc]] = 1'b0;
      head[vc]++;
    end
  endfunction

  function automatic int offer_to_store(input header_t h, input payload_t payload);
    int distance;
    distance = int'(`TRO_BSN_W'(h.bsn - head[h.vc]));
    if (distance < REORDER) begin
      if (store_full[h.vc][h.bsn]) begin
        duplicates++;
        return DUPLICATE;
      end
      if (distance >= CAPACITY)
        protocol_error($sformatf(
                       "VC %0d BSN %0d beyond the %0d credits granted from head %0d",
                       h.vc,
                       h.bsn,
                       CAPACITY,
                       head[h.vc]
                       ));
      store_full[h.vc][h.bsn] = 1'b1;
      store_payload[h.vc][h.bsn] = payload;
      store_dest[h.vc][h.bsn] = h.dest;
      stored++;
      if (replay_watch.size() != 0) note_stored(h);
      release_in_order(int'(h.vc));
      return STORED;
    end
    if (distance < AHEAD_MAX) begin
      beyond_credit++;
      protocol_error($sformatf("VC %0d BSN %0d beyond credit, head %0d", h.vc, h.bsn, head[h.vc]));
      return BEYOND;
    end
    old_duplicates++;
    return OLD_DUPLICATE;
  endfunction

  // Unused credits this end may hold on one VC (interface specification,
  // Credits and BSNs): a reserved credit never lifts them above the
  // reservation, and a shared one above 16 plus one late grant plus the
  // flits of the previous epoch. An epoch stores at most 16 blocks of each
  // path at the line rate and two more that link receive held, and each
  // soft decoder finishes a block at most every 32 cycles, with one result
  // of each waiting for the soft flit check.
  function automatic int credit_bound();
    int stored_max;
    stored_max = credit_paths * (CREDIT_EPOCH / BLOCK_CYCLES_MIN + FRAMES_WAITING) +
        `TRO_SOFT_DECODERS * CREDIT_EPOCH / SOFT_BLOCK_MIN + SOFT_HELD;
    return credit_reserve > SHARE_BASE + 1 + stored_max ? credit_reserve :
        SHARE_BASE + 1 + stored_max;
  endfunction

  // A VC that has carried nothing since the initialization has had no flit
  // stored in any epoch, so only the reservation or 16 plus one late grant
  // can bound it
  function automatic int idle_credit_bound();
    return credit_reserve > SHARE_BASE + 1 ? credit_reserve : SHARE_BASE + 1;
  endfunction

  // The bound counts every path the bundle has had since reset, because
  // flits of a path stored in the last epoch count after it goes
  task automatic check_credit_bound();
    int enabled;
    int unused;
    int bound;
    if (!running()) return;
    enabled = 0;
    for (int p = 0; p < PATHS; p++) if (path_enable[p]) enabled++;
    if (enabled > credit_paths) credit_paths = enabled;
    for (int vc = 0; vc < VCS; vc++) begin
      unused = int'(`TRO_BSN_W'(credit_limit[vc] - next_bsn[vc]));
      if (unused > credit_unused_peak[vc]) credit_unused_peak[vc] = unused;
      bound = credit_carried[vc] ? credit_bound() : idle_credit_bound();
      if (check_credits && unused > bound) begin
        credit_breaches++;
        if (credit_breaches <= 5)
          protocol_error($sformatf("%0d unused VC %0d credits, above the bound of %0d%s", unused,
                                   vc, bound, credit_carried[vc] ? "" :
                                   " for a VC idle since the initialization"));
      end
    end
  endtask

  // Edges of the block's power request on each path
  task automatic follow_far_power();
    for (int p = 0; p < PATHS; p++) begin
      if (far_power[p] && !far_power_seen[p]) begin
        far_up_at[p] = check_cycle;
        far_record_back[p] = 1'b0;
        for (int e = 0; e < 2; e++) begin
          request_before_up[p][e] = request_last[p][e];
          request_after_up[p][e]  = -1;
        end
      end
      if (!far_power[p] && far_power_seen[p]) far_down_at[p] = check_cycle;
      far_power_seen[p] = far_power[p];
    end
  endtask

  task automatic note_request_sent(input int p, input bit epoch);
    request_last[p][epoch] = check_cycle;
    if (far_power_seen[p] && request_after_up[p][epoch] < 0) request_after_up[p][epoch] = check_cycle;
  endtask

  task automatic psn_error(input string what);
    psn_errors++;
    if (psn_errors <= 10) protocol_error(what);
    else protocol_errors++;
  endtask

  task automatic forget_psn_order(input int p);
    psn_track[p]   = 1'b0;
    psn_flushed[p] = 1'b0;
  endtask

  // PSNs of the block's frames on one path (interface specification,
  // Header, Link-state word and Bundle initialization exchange). A control
  // flit names the PSN that the path's next data flit will carry, so with no
  // block lost in between the next frame shows that PSN again. A data flit
  // takes the path's next PSN. A flit dropped before it started gives its
  // PSN to the path's next data flit, timeout or not, so no frame may pass a
  // PSN over. After one that does, the PSNs passed over were never sent, so
  // no PSN_LOW may still hold one open and no NAK may name one. From a
  // control flit with INIT_ACK until the next data flit no PSN entry of the
  // path is open, so PSN_LOW equals the frame's next PSN. Restart flits are
  // left out, because the exchange sets new PSNs.
  task automatic check_psn_order(input int p, input header_t h, input frame_t frame);
    logic [63:0] info;
    logic [`TRO_LINK_STATE_W-1:0] word;
    logic [`TRO_PSN_W-1:0] low;
    logic [`TRO_PSN_W-1:0] x;
    bit control;
    control = h.kind == `TRO_KIND_CONTROL;
    info = frame[`TRO_PAYLOAD_LSB+`TRO_CTL_INFO_LSB+:64];
    word = frame[`TRO_LINK_STATE_LSB+:`TRO_LINK_STATE_W];
    low = word[`TRO_LS_PSN_LOW];
    if (!control) data_seen_at[p] = check_cycle;
    if (!check_psn || rx_unheard[p] || word[position_cfg[p]*`TRO_LS_PATH_W+`TRO_LS_RESTART] ||
        (control && (info[`TRO_CTL_RESTART_REQ] || info[`TRO_CTL_RESTART_ACK]))) begin
      forget_psn_order(p);
      return;
    end

    if (control && info[`TRO_CTL_NEXT_PSN] != h.psn)
      psn_error($sformatf("path %0d: control flit with PSN %0d in its header and NEXT_PSN %0d", p,
                          h.psn, info[`TRO_CTL_NEXT_PSN]));
    if (psn_skipped_epoch[p] != h.epoch) begin
      for (int i = 0; i < PSN_SPACE; i++) psn_skipped[p][i] = 1'b0;
      psn_skipped_epoch[p] = h.epoch;
    end

    // Against the frame before
    if (psn_track[p] && psn_track_epoch[p] == h.epoch) begin
      if (psn_after_control[p] && h.psn != psn_expected[p])
        psn_error($sformatf("path %0d: a control flit named next PSN %0d, and the next %s flit shows %0d",
                            p, psn_expected[p], control ? "control" : "data", h.psn));
      else if (psn_newer(psn_expected[p], h.psn))
        psn_error($sformatf("path %0d: %s flit shows PSN %0d, older than %0d after the data flit before it",
                            p, control ? "control" : "data", h.psn, psn_expected[p]));
      else if (h.psn != psn_expected[p])
        psn_error($sformatf("path %0d: %s flit shows PSN %0d after data flit %0d, so PSN %0d was never sent",
                            p, control ? "control" : "data", h.psn, psn_expected[p] - 1'b1,
                            psn_expected[p]));
      else if (psn_after_control[p] && !control)
        psn_controls_matched++;
      if (psn_newer(h.psn, psn_expected[p])) begin
        psn_skips++;
        for (x = psn_expected[p]; x != h.psn; x++) psn_skipped[p][x] = 1'b1;
      end
    end

    // PSN_LOW against the PSNs never sent
    for (x = low; x != h.psn && int'(`TRO_PSN_W'(h.psn - low)) <= WINDOW; x++)
      if (psn_skipped[p][x]) begin
        psn_error($sformatf("path %0d: %s flit with next PSN %0d shows PSN_LOW %0d, which holds PSN %0d open though it was never sent",
                            p, control ? "control" : "data", h.psn, low, x));
        break;
      end

    // Only the first control flit with INIT_ACK in a run marks the
    // initialization. Data flits can come between the later ones, and their
    // PSN entries stay open.
    if (control && info[`TRO_CTL_INIT_ACK] && !psn_init_ack[p]) psn_flushed[p] = 1'b1;
    if (control) psn_init_ack[p] = info[`TRO_CTL_INIT_ACK];
    if (psn_flushed[p]) begin
      psn_low_checked++;
      if (low != h.psn)
        psn_error($sformatf("path %0d: %s flit after INIT_ACK shows PSN_LOW %0d with next PSN %0d",
                            p, control ? "control" : "data", low, h.psn));
      if (!control) psn_flushed[p] = 1'b0;
    end

    // Marks fall away long before their PSN comes round again
    if (!control) psn_skipped[p][h.psn] = 1'b0;
    for (int i = WINDOW - 16; i < WINDOW; i++) psn_skipped[p][`TRO_PSN_W'(h.psn + i)] = 1'b0;
    psn_track[p] = 1'b1;
    psn_track_epoch[p] = h.epoch;
    psn_expected[p] = control ? h.psn : h.psn + 1'b1;
    psn_after_control[p] = control;
  endtask

  // The records of a control flit from the block (interface specification,
  // Control flits). A missing record is zero throughout. A present one names
  // a path that is powered at the block, and once that path has been DOWN or
  // STANDBY it needs a request of this end of its epoch, sent from a flight
  // before the path powered up again until before this flit arrived. Flits
  // built before a power-down can arrive up to record_flight cycles later.
  // A control flit that names another bundle or position than this path's
  // is left alone, because the mismatch tests wire such paths on purpose.
  task automatic check_control_records(input int p, input logic [`TRO_PAYLOAD_W-1:0] content);
    logic [`TRO_CTL_RECORD_W-1:0] record;
    logic [WINDOW-1:0] map;
    logic [63:0] info;
    int q_path;
    bit valid;
    bit epoch;
    bit requested;
    info = content[`TRO_CTL_INFO_LSB+:64];
    for (int q = 0; q < POSITIONS; q++) begin
      record = content[q*`TRO_CTL_RECORD_W+:`TRO_CTL_RECORD_W];
      valid = record[`TRO_CTL_REC_VALID];
      map = record[`TRO_CTL_REC_MAP];
      record_checked++;
      if (!valid && record != '0) begin
        record_errors++;
        protocol_error($sformatf("path %0d: missing record of position %0d is not zero: %032h", p, q,
                                 record));
      end
      if (valid && map[0]) begin
        record_errors++;
        protocol_error($sformatf("path %0d: record of position %0d has bit 0 of its map set", p, q));
      end
      if (!check_records || int'(info[`TRO_CTL_BUNDLE]) != bundle_cfg ||
          int'(info[`TRO_CTL_POSITION]) != position_cfg[p])
        continue;
      q_path = path_of_position(q);
      if (q_path == NO_PATH || check_cycle - far_down_at[q_path] < longint'(record_flight)) continue;

      // Down or parked at the block
      if (!far_power[q_path]) begin
        record_down_checks[q_path]++;
        if (valid) begin
          record_errors++;
          protocol_error($sformatf(
                         "path %0d: record of position %0d present while its path at the block has been DOWN or STANDBY since cycle %0d",
                         p, q, far_down_at[q_path]));
        end
        continue;
      end

      // Powered again: absent until an accept, then of a requested epoch
      if (!valid) begin
        if (!far_record_back[q_path]) record_waking_absent[q_path]++;
        continue;
      end
      epoch = record[`TRO_CTL_REC_EPOCH];
      if (!far_record_back[q_path]) begin
        far_record_back[q_path]  = 1'b1;
        far_record_at[q_path]    = check_cycle;
        far_record_epoch[q_path] = epoch;
      end
      requested = request_before_up[q_path][epoch] >= far_up_at[q_path] - longint'(record_flight) ||
          (request_after_up[q_path][epoch] >= 0 && request_after_up[q_path][epoch] < check_cycle);
      if (!requested) begin
        record_errors++;
        protocol_error($sformatf(
                       "path %0d: record of position %0d with epoch %0d present after its path at the block powered up at cycle %0d, before any request of that epoch",
                       p, q, epoch, far_up_at[q_path]));
      end
    end
  endtask

  // A lost data flit that no copy has reached the store for yet is watched
  // until one does
  task automatic note_lost(input header_t h, input bit blackout);
    watch_t watch;
    int distance;
    if (h.kind != `TRO_KIND_DATA || !running()) return;
    distance = int'(`TRO_BSN_W'(h.bsn - head[h.vc]));
    if (distance >= REORDER || store_full[h.vc][h.bsn]) return;
    foreach (replay_watch[i])
      if (replay_watch[i].vc == h.vc && replay_watch[i].bsn == h.bsn) return;
    watch.vc = h.vc;
    watch.bsn = h.bsn;
    watch.lost_at = check_cycle;
    watch.blackout = blackout;
    replay_watch.push_back(watch);
  endtask

  function automatic void note_stored(input header_t h);
    replay_wait_t done;
    foreach (replay_watch[i]) begin
      if (replay_watch[i].vc != h.vc || replay_watch[i].bsn != h.bsn) continue;
      done.vc = h.vc;
      done.bsn = h.bsn;
      done.wait_cycles = check_cycle - replay_watch[i].lost_at;
      done.blackout = replay_watch[i].blackout;
      replay_waits.push_back(done);
      replay_watch.delete(i);
      return;
    end
  endfunction

  // Bundle initialization at this end
  task automatic initialize_bundle();
    initializations++;
    for (int vc = 0; vc < VCS; vc++) begin
      for (int b = 0; b < BSN_SPACE; b++) begin
        if (store_full[vc][b]) init_discards++;
        store_full[vc][b] = 1'b0;
      end
      next_bsn[vc] = '0;
      credit_limit[vc] = '0;
      credit_carried[vc] = 1'b0;
      head[vc] = '0;
    end
    for (int p = 0; p < PATHS; p++)
      for (int e = 0; e < REPLAY_ENTRIES; e++)
        if (data_used[p][e]) begin
          init_discards++;
          free_data(p, e);
        end
  endtask

  // Link-state word of a flit of the current epoch
  task automatic take_link_state(input int p, input logic [`TRO_LINK_STATE_W-1:0] word,
                                 input bit data);
    int own;
    bit carried_restart;
    logic [`TRO_LS_COUNTER_W-1:0] counter;
    own = position_cfg[p];
    carried_restart = word[own*`TRO_LS_PATH_W+`TRO_LS_RESTART];
    counter = word[`TRO_LS_COUNTER];

    // PSN_LOW always merges
    if (!rx_psn_low_valid[p] || psn_newer(word[`TRO_LS_PSN_LOW], rx_psn_low[p]))
      rx_psn_low[p] = word[`TRO_LS_PSN_LOW];
    rx_psn_low_valid[p] = 1'b1;

    if (!ls_newest_valid || counter == ls_newest || counter_newer(
            counter, ls_newest
        ) || carried_restart || word[`TRO_LS_INIT]) begin
      ls_newest = counter;
      ls_newest_valid = 1'b1;
      for (int q = 0; q < POSITIONS; q++) begin
        partner_park[q] = word[q*`TRO_LS_PATH_W+`TRO_LS_PARK];
        partner_tx_state[q] = word[q*`TRO_LS_PATH_W+1+:`TRO_TX_STATE_W];
        partner_restart[q] = word[q*`TRO_LS_PATH_W+`TRO_LS_RESTART];
      end
      apply_park_word(counter);
    end else if (counter != ls_newest) begin
      stale_words++;
    end
    partner_restart_on_path[p] = carried_restart;

    // Bundle initialization
    if (word[`TRO_LS_INIT] && !answering && cycle >= guard_until) begin
      initialize_bundle();
      answering = 1'b1;
    end else if (answering && (!word[`TRO_LS_INIT] || data)) begin
      // A data flit ends answering even while its word still holds INIT
      answering   = 1'b0;
      guard_until = cycle + longint'(INIT_GUARD);
    end
  endtask

  // Restart request on a control flit
  task automatic take_restart_request(input int p, input logic [63:0] info);
    if (int'(info[`TRO_CTL_BUNDLE]) != bundle_cfg || int'(info[`TRO_CTL_POSITION]) != position_cfg[p]) begin
      mismatches++;
      if (mode[p] == MODE_UP) go_down(p);
      return;
    end
    if (!rx_accepted[p] || rx_epoch[p] != info[`TRO_CTL_EPOCH]) begin
      // The other epoch after an accept: the block restarted since it was
      // answered here and lost this end's epoch, so this end asks again
      if (rx_accepted[p] && mode[p] == MODE_RESTART) begin
        restart_seen_ack[p] = 1'b0;
        restart_req[p] = 1'b1;
      end
      rx_accepted[p] = 1'b1;
      rx_epoch[p] = info[`TRO_CTL_EPOCH];
      clear_receive_window(p);
    end
  endtask

  // Answer on a control flit. It counts only with this path's record of the
  // new epoch, because the block keeps answering a request from before a
  // down. It counts whether or not this end has accepted the block's
  // request yet, as step 3 of the exchange has it, so a block that answered
  // this end's previous request and stopped requesting is still heard.
  task automatic take_restart_answer(input int p, input logic [`TRO_PAYLOAD_W-1:0] content);
    logic [63:0] info;
    int own;
    info = content[`TRO_CTL_INFO_LSB+:64];
    own  = position_cfg[p];
    if (info[`TRO_CTL_RESTART_ACK] && mode[p] == MODE_RESTART &&
        content[own*`TRO_CTL_RECORD_W+`TRO_CTL_REC_VALID] &&
        content[own*`TRO_CTL_RECORD_W+`TRO_CTL_REC_EPOCH] == epoch_tx[p]) begin
      restart_seen_ack[p] = 1'b1;
      restart_req[p] = 1'b0;
    end
  endtask

  task automatic queue_record(input int position, input bit epoch,
                              input logic [`TRO_PSN_W-1:0] base, input bit nak,
                              input logic [WINDOW-1:0] map, input logic [WINDOW-1:0] mask);
    record_t record;
    record.path  = path_of_position(position);
    record.epoch = epoch;
    record.base  = base;
    record.nak   = nak;
    record.map   = map;
    record.mask  = mask;
    records.push_back(record);
  endtask

  task automatic take_credit(input int vc, input logic [`TRO_CREDIT_W-1:0] count);
    if (bsn_newer(count, credit_limit[vc])) credit_limit[vc] = count;
  endtask

  // Received flits the bench asked to lose, as if the line had destroyed them
  function automatic bit rx_loss_taken(input int p, input header_t h);
    bit data;
    bit news;
    bit hit;
    loss_done_t done;
    data = h.kind == `TRO_KIND_DATA;
    news = data && h.ack_base != last_header_base[h.ack_path];
    last_header_base[h.ack_path] = h.ack_base;
    hit = 1'b0;
    foreach (rx_loss_requests[i]) begin
      loss_t loss;
      loss = rx_loss_requests[i];
      if (loss.path != NO_PATH && loss.path != p) continue;
      case (loss.kind)
        RX_LOSS_DATA:
        hit = data && (loss.vc < 0 || loss.vc == int'(h.vc)) &&
            (loss.bsn < 0 || loss.bsn == int'(h.bsn)) && (loss.psn < 0 || loss.psn == int'(h.psn));
        RX_LOSS_ACK_CARRIER: hit = news;
        RX_LOSS_CONTROL: hit = !data;
        default: hit = 1'b0;
      endcase
      if (hit) begin
        done.kind = loss.kind;
        done.path = p;
        done.data = data;
        done.replay = 1'b0;
        done.vc = int'(h.vc);
        done.bsn = int'(h.bsn);
        done.psn = int'(h.psn);
        done.record_position = int'(h.ack_path);
        done.record_base = int'(h.ack_base);
        done.cycle = cycle;
        rx_losses_done.push_back(done);
        $display("%s: cycle %0d loses a received flit on path %0d: kind %0d PSN %0d BSN %0d VC %0d",
                 name, cycle, p, h.kind, h.psn, h.bsn, h.vc);
        rx_loss_requests.delete(i);
        rx_dropped++;
        break;
      end
    end
    return hit;
  endfunction

  // One decoded block from path p
  task automatic receive_block(input int p, input block_t block);
    frame_t frame;
    header_t h;
    int corrected;
    bit ok;
    bit control;
    logic [63:0] info;
    logic [`TRO_LINK_STATE_W-1:0] word;
    payload_t payload;
    int own;
    int outcome;
    logic [`TRO_PAYLOAD_W-1:0] content;
    logic [`TRO_LS_COUNTER_W-1:0] counter;
    bit credit_fresh;

    // A parked receiver is off
    if (mode[p] == MODE_STANDBY) begin
      forget_psn_order(p);
      return;
    end
    ok = hard_decode(block, frame, corrected);
    blocks_received++;
    corrected_bits += corrected;
    update_health(p, corrected, !ok);
    if (!ok) begin
      decode_failures++;
      forget_psn_order(p);
      return;
    end
    if (!crc_ok(frame)) begin
      crc_errors++;
      forget_psn_order(p);
      return;
    end
    h = unpack_header(frame[`TRO_HDR_W-1:0]);
    if (h.kind != `TRO_KIND_DATA && h.kind != `TRO_KIND_CONTROL) begin
      crc_errors++;
      forget_psn_order(p);
      return;
    end
    check_psn_order(p, h, frame);

    // The block's control flits are checked whether or not they are lost here
    if (h.kind == `TRO_KIND_CONTROL) check_control_records(p, frame[`TRO_PAYLOAD_LSB+:`TRO_PAYLOAD_W]);
    if (rx_blackout[p]) begin
      blackout_dropped++;
      note_lost(h, 1'b1);
      return;
    end
    silence_count[p] = 0;
    if (mode[p] == MODE_OFF) return;
    if (trace)
      $display(
          "%s: cycle %0d path %0d got kind %0d epoch %0d PSN %0d BSN %0d VC %0d record %0d/%0d base %0d nak %0d credit %0d/%0d word %08h info %016h",
          name, cycle, p, h.kind, h.epoch, h.psn, h.bsn, h.vc, h.ack_path, h.ack_epoch, h.ack_base,
          h.ack_nak, h.credit_vc, h.credit_count, frame[`TRO_LINK_STATE_LSB+:`TRO_LINK_STATE_W],
          frame[`TRO_PAYLOAD_LSB+`TRO_CTL_INFO_LSB+:64]);
    if (rx_loss_taken(p, h)) begin
      note_lost(h, 1'b0);
      return;
    end
    for (int q = 0; q < POSITIONS; q++) partner_degraded[q] = h.rx_health[q];

    control = h.kind == `TRO_KIND_CONTROL;
    content = frame[`TRO_PAYLOAD_LSB+:`TRO_PAYLOAD_W];
    payload = content;
    info = content[`TRO_CTL_INFO_LSB+:64];
    word = frame[`TRO_LINK_STATE_LSB+:`TRO_LINK_STATE_W];
    own = position_cfg[p];

    // A new restart of the partner takes a finished path down first
    if (mode[p] == MODE_UP && word[own*`TRO_LS_PATH_W+`TRO_LS_RESTART]) go_down(p);
    if (control && info[`TRO_CTL_RESTART_REQ]) take_restart_request(p, info);
    if (control) take_restart_answer(p, content);

    if (!rx_accepted[p] || h.epoch != rx_epoch[p]) begin
      old_epoch_flits++;
      if (!control && running()) void'(offer_to_store(h, payload));
      return;
    end

    // Credits count only from a word at least as new as the newest applied,
    // judged before the word itself is applied, and never while requesting
    counter = word[`TRO_LS_COUNTER];
    credit_fresh = !requesting &&
        (!ls_newest_valid || counter == ls_newest || counter_newer(counter, ls_newest));

    // Link-state word, then the piggybacked record and credit
    take_link_state(p, word, !control);
    queue_record(int'(h.ack_path), h.ack_epoch, h.ack_base, h.ack_nak,
                 WINDOW'(h.ack_map) << (`TRO_ACK_MAP_W * h.ack_chunk),
                 WINDOW'({`TRO_ACK_MAP_W{1'b1}}) << (`TRO_ACK_MAP_W * h.ack_chunk));
    if (credit_fresh) take_credit(int'(h.credit_vc), h.credit_count);

    if (control) begin
      for (int q = 0; q < POSITIONS; q++) begin
        if (!content[q*`TRO_CTL_RECORD_W+`TRO_CTL_REC_VALID]) continue;
        queue_record(q, content[q*`TRO_CTL_RECORD_W+`TRO_CTL_REC_EPOCH],
                     content[q*`TRO_CTL_RECORD_W+2+:`TRO_PSN_W],
                     content[q*`TRO_CTL_RECORD_W+`TRO_CTL_REC_NAK],
                     content[q*`TRO_CTL_RECORD_W+10+:WINDOW], '1);
      end
      if (credit_fresh) begin
        take_credit(0, info[`TRO_CTL_CREDIT_REQ]);
        take_credit(1, info[`TRO_CTL_CREDIT_RSP]);
      end
      rx_control_next[p]  = info[`TRO_CTL_NEXT_PSN];
      rx_control_valid[p] = 1'b1;
      // The answer that ends requesting loads the fresh counts
      if (info[`TRO_CTL_INIT_ACK] && requesting) begin
        requesting = 1'b0;
        credit_limit[0] = info[`TRO_CTL_CREDIT_REQ];
        credit_limit[1] = info[`TRO_CTL_CREDIT_RSP];
      end
    end

    // Restart finishes on a flit with RESTART clear after both halves
    if (mode[p] == MODE_RESTART && rx_accepted[p] && restart_seen_ack[p] &&
        !word[own*`TRO_LS_PATH_W+`TRO_LS_RESTART]) begin
      mode[p] = MODE_UP;
      next_psn[p] = '0;
      psn_low[p] = '0;
    end

    if (!control) begin
      if (!running()) begin
        init_discards++;
        if (mark_idle_discards) begin
          mark_received(p, h.psn);
          idle_discard_position.push_back(int'(position_cfg[p]));
          idle_discard_psn.push_back(h.psn);
        end
      end else begin
        outcome = offer_to_store(h, payload);
        if (outcome != BEYOND) mark_received(p, h.psn);
        if (outcome == STORED) begin
          stored_path[h.vc][h.bsn] = p;
          stored_at[h.vc][h.bsn] = cycle;
        end
      end
    end
    settle_window(p);
  endtask

  // Own link-state word, held 16 cycles between changes
  function automatic logic [`TRO_LINK_STATE_W-1:0] wanted_fields();
    logic [`TRO_LINK_STATE_W-1:0] fields;
    int p;
    fields = '0;
    for (int q = 0; q < POSITIONS; q++) begin
      p = path_of_position(q);
      if (p == NO_PATH) continue;
      fields[q*`TRO_LS_PATH_W+1+:`TRO_TX_STATE_W] = tx_state_of(p);
      fields[q*`TRO_LS_PATH_W+`TRO_LS_PARK] = park_intent(p);
      fields[q*`TRO_LS_PATH_W+`TRO_LS_RESTART] = mode[p] == MODE_RESTART && restart_req[p];
    end
    fields[`TRO_LS_INIT] = requesting;
    return fields;
  endfunction

  task automatic update_link_state();
    logic [`TRO_LINK_STATE_W-1:0] fields;
    fields = wanted_fields();
    if (fields != ls_fields && cycle - ls_last_bump >= longint'(LS_HOLD)) begin
      ls_fields = fields;
      ls_counter++;
      ls_last_bump = cycle;
    end
  endtask

  function automatic logic [`TRO_LINK_STATE_W-1:0] link_state_word(input int p);
    logic [`TRO_LINK_STATE_W-1:0] word;
    word = ls_fields;
    word[`TRO_LS_COUNTER] = ls_counter;
    word[`TRO_LS_PSN_LOW] = psn_low[p];
    return word;
  endfunction

  // Transmit: the record a header carries rotates over positions and chunks
  task automatic pick_record(input int p, inout header_t h);
    int accepted[$];
    int q;
    int chunk;
    int rx_path;
    for (int position = 0; position < POSITIONS; position++) begin
      rx_path = path_of_position(position);
      if (rx_path != NO_PATH && rx_accepted[rx_path] && !record_left_out[position])
        accepted.push_back(rx_path);
    end
    if (accepted.size() == 0) accepted.push_back(p);
    q = accepted[record_rotation%accepted.size()];
    chunk = (record_rotation / accepted.size()) % (WINDOW / `TRO_ACK_MAP_W);
    record_rotation++;
    h.ack_path  = `TRO_POSITION_W'(position_cfg[q]);
    h.ack_epoch = rx_epoch[q];

    // With no receive side accepted no record is current, and the sending
    // path's own one has a cleared base. Its epoch is inverted, because the
    // partner's path can still be up on the old epoch and would take base 0
    // as an ACK beyond its next PSN.
    if (!rx_accepted[q]) h.ack_epoch = !rx_epoch[q];
    h.ack_base  = rx_base[q];
    h.ack_nak   = rx_nak[q];
    h.ack_chunk = `TRO_ACK_CHUNK_W'(chunk);
    h.ack_map   = rx_map[q][`TRO_ACK_MAP_W*chunk+:`TRO_ACK_MAP_W];

    // A left-out position that the sending path falls back on goes as no
    // record at all, with the other epoch and nothing received
    if (record_left_out[position_cfg[q]]) begin
      h.ack_epoch = !rx_epoch[q];
      h.ack_base  = '0;
      h.ack_nak   = 1'b0;
      h.ack_map   = '0;
    end
  endtask

  // Replay target of a marked entry: the healthiest other usable path
  function automatic int replay_target(input int home, input int entry);
    int current;
    int best;
    current = data_current_path[home][entry];
    best = NO_PATH;
    for (int position = 0; position < POSITIONS; position++) begin
      int q;
      q = path_of_position(position);
      if (q == NO_PATH || q == current || !usable(q)) continue;
      if (best == NO_PATH || health[q] < health[best]) best = q;
    end
    if (best == NO_PATH && current != NO_PATH && usable(current)) best = current;
    return best;
  endfunction

  function automatic logic [`TRO_BSN_W-1:0] oldest_unacked(input int vc);
    int oldest_age;
    int age;
    oldest_age = 0;
    for (int p = 0; p < PATHS; p++)
    for (int e = 0; e < REPLAY_ENTRIES; e++)
    if (data_used[p][e] && int'(data_vc[p][e]) == vc) begin
      age = int'(`TRO_BSN_W'(next_bsn[vc] - data_bsn[p][e]));
      if (age > oldest_age) oldest_age = age;
    end
    return `TRO_BSN_W'(next_bsn[vc] - oldest_age);
  endfunction

  function automatic bit may_send(input int vc);
    logic [`TRO_BSN_W-1:0] distance;
    if (vc == 0 ? request_queue.size() == 0 : response_queue.size() == 0) return 1'b0;
    // n must be older than the credit limit G
    distance = next_bsn[vc] - credit_limit[vc];
    if (distance == 0 || int'(distance) < BSN_SPACE / 2) return 1'b0;
    return int'(`TRO_BSN_W'(next_bsn[vc] - oldest_unacked(vc))) < AHEAD_MAX;
  endfunction

  function automatic int free_entry(input int p);
    for (int e = 0; e < REPLAY_ENTRIES; e++) if (!data_used[p][e]) return e;
    return NO_PATH;
  endfunction

  task automatic open_psn(input int p, input int home, input int entry);
    logic [`TRO_PSN_W-1:0] x;
    x = next_psn[p];
    psn_open[p][x] = 1'b1;
    psn_home[p][x] = home;
    psn_entry[p][x] = entry;
    psn_gen[p][x] = data_gen[home][entry];
    data_current_path[home][entry] = p;
    data_current_psn[home][entry] = x;
    next_psn[p]++;
  endtask

  function automatic bit loss_matches(input loss_t loss, input int p, input header_t h,
                                      input bit replay, input bit record_news);
    if (loss.path != NO_PATH && loss.path != p) return 1'b0;
    case (loss.kind)
      LOSS_DATA:
      return h.kind == `TRO_KIND_DATA && !replay && (loss.vc < 0 || loss.vc == int'(h.vc)) &&
          (loss.bsn < 0 || loss.bsn == int'(h.bsn)) &&
          (loss.psn < 0 || loss.psn == int'(h.psn));
      LOSS_ACK_CARRIER: return h.kind == `TRO_KIND_DATA && record_news;
      LOSS_LAST_DATA:
      return h.kind == `TRO_KIND_DATA && !replay && request_queue.size() == 0 &&
          response_queue.size() == 0 && !s_flit_valid;
      LOSS_CONTROL: return h.kind == `TRO_KIND_CONTROL;
      default: return 1'b0;
    endcase
  endfunction

  task automatic build_block(input int p);
    header_t h;
    frame_t frame;
    payload_t payload;
    logic [`TRO_PAYLOAD_W-1:0] content;
    logic [63:0] info;
    int home;
    int entry;
    int oldest_age;
    int age;
    int vc;
    bit replay;
    bit data;
    bit record_news;
    int rx_path;
    int damage;
    loss_done_t done;

    h = unpack_header('0);
    replay = 1'b0;
    data = 1'b0;
    payload = '0;
    h.epoch = epoch_tx[p];

    if (usable(p) && psn_in_use(p) < WINDOW) begin
      // Oldest marked entry whose target is this path
      home = NO_PATH;
      oldest_age = -1;
      for (int hp = 0; hp < PATHS; hp++)
      for (int e = 0; e < REPLAY_ENTRIES; e++)
      if (data_used[hp][e] && data_marked[hp][e] && replay_target(hp, e) == p) begin
        age = int'(`TRO_BSN_W'(next_bsn[data_vc[hp][e]] - data_bsn[hp][e]));
        if (age > oldest_age) begin
          oldest_age = age;
          home = hp;
          entry = e;
        end
      end
      if (home != NO_PATH) begin
        replay = 1'b1;
        data = 1'b1;
        data_marked[home][entry] = 1'b0;
        h.psn = next_psn[p];
        h.bsn = data_bsn[home][entry];
        h.vc = data_vc[home][entry];
        h.dest = data_dest[home][entry];
        payload = data_payload[home][entry];
        open_psn(p, home, entry);
        replays_sent++;
      end
    end

    // Block times in which a queued flit could not go out, by reason
    if (!replay && usable(p) && new_flit_path[p] &&
        (request_queue.size() != 0 || response_queue.size() != 0)) begin
      if (psn_in_use(p) >= WINDOW - 1) stall_window++;
      else if (free_entry(p) == NO_PATH) stall_entries++;
      else if (!may_send(0) && !may_send(1)) stall_credit++;
    end else if (!replay && usable(p) && new_flit_path[p]) begin
      stall_empty++;
    end

    if (!replay && usable(p) && new_flit_path[p] && psn_in_use(p) < WINDOW - 1 &&
        new_flit_turn(p)) begin
      entry = free_entry(p);
      vc = may_send(1) ? 1 : may_send(0) ? 0 : -1;
      if (entry != NO_PATH && vc >= 0) begin
        new_flit_t flit;
        flit = vc == 1 ? response_queue.pop_front() : request_queue.pop_front();
        data = 1'b1;
        data_used[p][entry] = 1'b1;
        data_marked[p][entry] = 1'b0;
        data_vc[p][entry] = vc[0];
        data_bsn[p][entry] = next_bsn[vc];
        data_dest[p][entry] = flit.dest;
        data_payload[p][entry] = flit.payload;
        h.psn = next_psn[p];
        h.bsn = next_bsn[vc];
        h.vc = vc[0];
        h.dest = flit.dest;
        payload = flit.payload;
        open_psn(p, p, entry);
        next_bsn[vc]++;
        flits_sent[vc]++;
        credit_carried[vc] = 1'b1;
      end
    end

    // Header and trailer
    h.kind = data ? `TRO_KIND_DATA : `TRO_KIND_CONTROL;
    if (!data) h.psn = next_psn[p];
    pick_record(p, h);
    record_news = h.ack_base != last_record_base[h.ack_path];
    last_record_base[h.ack_path] = h.ack_base;
    h.credit_vc = credit_toggle[p];
    h.credit_count = credit_grant(int'(credit_toggle[p]));
    credit_toggle[p] = !credit_toggle[p];
    h.rx_health = rx_health_bits();

    if (data) begin
      content = payload;
    end else begin
      content = '0;
      for (int q = 0; q < POSITIONS; q++) begin
        rx_path = path_of_position(q);
        if (rx_path == NO_PATH || !rx_accepted[rx_path]) continue;
        content[q*`TRO_CTL_RECORD_W+`TRO_CTL_REC_VALID] = 1'b1;
        content[q*`TRO_CTL_RECORD_W+`TRO_CTL_REC_EPOCH] = rx_epoch[rx_path];
        content[q*`TRO_CTL_RECORD_W+2+:`TRO_PSN_W] = rx_base[rx_path];
        content[q*`TRO_CTL_RECORD_W+`TRO_CTL_REC_NAK] = rx_nak[rx_path];
        content[q*`TRO_CTL_RECORD_W+10+:WINDOW] = rx_map[rx_path];
      end
      info = '0;
      info[`TRO_CTL_CREDIT_REQ] = credit_grant(0);
      info[`TRO_CTL_CREDIT_RSP] = credit_grant(1);
      info[`TRO_CTL_NEXT_PSN] = next_psn[p];
      info[`TRO_CTL_BUNDLE] = `TRO_BUNDLE_ID_W'(bundle_cfg);
      info[`TRO_CTL_POSITION] = `TRO_POSITION_W'(position_cfg[p]);
      info[`TRO_CTL_RESTART_REQ] = mode[p] == MODE_RESTART && restart_req[p];
      if (info[`TRO_CTL_RESTART_REQ]) note_request_sent(p, epoch_tx[p]);
      info[`TRO_CTL_RESTART_ACK] = rx_accepted[p] &&
          (mode[p] == MODE_RESTART || partner_restart_on_path[p]);
      info[`TRO_CTL_INIT_REQ] = requesting;
      info[`TRO_CTL_INIT_ACK] = answering;
      info[`TRO_CTL_EPOCH] = epoch_tx[p];
      content[`TRO_CTL_INFO_LSB+:64] = info;
      control_sent++;
    end

    frame = '0;
    frame[`TRO_HDR_W-1:0] = pack_header(h);
    frame[`TRO_PAYLOAD_LSB+:`TRO_PAYLOAD_W] = content;
    frame[`TRO_LINK_STATE_LSB+:`TRO_LINK_STATE_W] = link_state_word(p);
    frame = seal_frame(frame);

    // Forced losses: line damage, or a clean code block with a bad CRC
    damage = -1;
    foreach (loss_requests[i]) begin
      if (loss_matches(loss_requests[i], p, h, replay, record_news)) begin
        damage = loss_requests[i].damage;
        done.kind = loss_requests[i].kind;
        done.path = p;
        done.data = data;
        done.replay = replay;
        done.vc = int'(h.vc);
        done.bsn = int'(h.bsn);
        done.psn = int'(h.psn);
        done.record_position = int'(h.ack_path);
        done.record_base = int'(h.ack_base);
        done.cycle = cycle;
        losses_done.push_back(done);
        $display("%s: cycle %0d damages a sent flit on path %0d: data %0d replay %0d PSN %0d BSN %0d VC %0d",
                 name, cycle, p, data, replay, h.psn, h.bsn, h.vc);
        loss_requests.delete(i);
        break;
      end
    end
    if (!data && control_lost[p] && damage < 0) begin
      damage = DAMAGE_CRC;
      control_lost_sent++;
    end
    if (damage == DAMAGE_CRC) frame[`TRO_PAYLOAD_LSB] = !frame[`TRO_PAYLOAD_LSB];
    if (damage == DAMAGE_SOFT_POISON) poison(p, frame);
    tx_block[p] = encode(frame);
    if (damage == DAMAGE_LINE)
      for (int i = 0; i < BLOCK_W; i += 32) tx_block[p][i+:32] = tx_block[p][i+:32] ^ $urandom;
    if (damage == DAMAGE_MISCORRECT) miscorrect(tx_block[p], frame);
    tx_rel_valid[p] = damage == DAMAGE_SOFT || damage == DAMAGE_SOFT_POISON;
    if (tx_rel_valid[p]) soft_damage(p);
    tx_block_valid[p] = 1'b1;
  endtask

  // Fifteen errors on a 4x4 product codeword: the row with three of them is
  // completed to four, so both decoders see a clean block with a wrong frame
  function automatic int remainder_of(input int position);
    return int'(POWERS[(OVERALL-1-position)*PARITY_BITS+:PARITY_BITS]);
  endfunction

  function automatic void four_positions(input int limit, output int positions[4]);
    int sum;
    bit found;
    found = 1'b0;
    while (!found) begin
      positions[0] = int'($urandom % limit);
      positions[1] = int'($urandom % limit);
      positions[2] = int'($urandom % limit);
      if (positions[0] == positions[1] || positions[0] == positions[2] ||
          positions[1] == positions[2])
        continue;
      sum = remainder_of(positions[0]) ^ remainder_of(positions[1]) ^ remainder_of(positions[2]);
      positions[3] = sum == 0 ? OVERALL : position_of_remainder(PARITY_BITS'(sum));
      found = positions[3] != positions[0] && positions[3] != positions[1] &&
          positions[3] != positions[2] && positions[3] != LAST_INFO_ROW;
    end
  endfunction

  task automatic miscorrect(inout block_t block, input frame_t frame);
    int rows[4];
    int columns[4];
    frame_t decoded;
    int corrected;
    four_positions(LAST_INFO_ROW, rows);
    four_positions(INFO_COLS, columns);
    for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++)
    if (i != 0 || j != 0)
      block[`TRO_ROW_W*rows[i]+columns[j]] = !block[`TRO_ROW_W*rows[i]+columns[j]];
    miscorrections++;
    if (hard_decode(block, decoded, corrected) && decoded != frame && !crc_ok(decoded))
      miscorrections_checked++;
  endtask

  // Soft-path damage: the loaded pattern flips hard bits and gives
  // reliabilities, which the bench puts on the line beside the block's beats
  task automatic load_soft_pattern(input string path);
    foreach (soft_pattern[i]) soft_pattern[i] = SOFT_PATTERN_END;
    $readmemh(path, soft_pattern);
    soft_pattern_size = 0;
    while (soft_pattern_size < SOFT_PATTERN_MAX && soft_pattern[soft_pattern_size] != SOFT_PATTERN_END)
      soft_pattern_size++;
  endtask

  task automatic soft_damage(input int p);
    int position;
    frame_t decoded;
    int corrected;
    for (int i = 0; i < REL_BLOCK_W; i += 32) tx_rel[p][i+:32] = '1;
    for (int i = 0; i < soft_pattern_size; i++) begin
      position = `TRO_ROW_W * int'(soft_pattern[i][11:6]) + int'(soft_pattern[i][5:0]);
      if (soft_pattern[i][15]) tx_block[p][position] = !tx_block[p][position];
      tx_rel[p][position*`TRO_REL_W+:`TRO_REL_W] = soft_pattern[i][14:12];
    end
    soft_damages++;
    if (soft_pattern_size != 0 && !hard_decode(tx_block[p], decoded, corrected)) soft_escalations++;
  endtask

  // Header and link-state fields that would do harm if the receiver took
  // them from a soft-decoded flit: an ACK record of path poison_path that
  // covers PSNs not yet received, credits far beyond the store, PSN_LOW far
  // ahead of this path's next PSN and RESTART for this path's position
  localparam int POISON_BASE_AHEAD = 2;
  localparam logic [`TRO_ACK_MAP_W-1:0] POISON_MAP = 8'hfe;
  localparam int POISON_CREDIT_AHEAD = 200;
  localparam int POISON_PSN_LOW_AHEAD = 40;

  task automatic poison(input int p, inout frame_t frame);
    header_t h;
    logic [`TRO_LINK_STATE_W-1:0] word;
    h = unpack_header(frame[`TRO_HDR_W-1:0]);
    h.ack_path = `TRO_POSITION_W'(position_cfg[poison_path]);
    h.ack_epoch = rx_epoch[poison_path];
    h.ack_base = rx_base[poison_path] + `TRO_PSN_W'(POISON_BASE_AHEAD);
    poison_base = h.ack_base;
    h.ack_nak = 1'b0;
    h.ack_chunk = '0;
    h.ack_map = POISON_MAP;
    h.credit_vc = 1'b0;
    h.credit_count = credit_grant(0) + `TRO_CREDIT_W'(POISON_CREDIT_AHEAD);
    word = frame[`TRO_LINK_STATE_LSB+:`TRO_LINK_STATE_W];
    word[position_cfg[p]*`TRO_LS_PATH_W+`TRO_LS_RESTART] = 1'b1;
    word[`TRO_LS_PSN_LOW] = next_psn[p] + `TRO_PSN_W'(POISON_PSN_LOW_AHEAD);
    frame[`TRO_HDR_W-1:0] = pack_header(h);
    frame[`TRO_LINK_STATE_LSB+:`TRO_LINK_STATE_W] = word;
    frame = seal_frame(frame);
  endtask

  task automatic transmit(input int p, output logic valid, output logic [`TRO_BEAT_W-1:0] beat);
    valid = 1'b0;
    beat  = '0;
    if (!path_enable[p]) return;
    if (power_wait[p] != 0 || (mode[p] == MODE_STANDBY && (tx_position[p] == 0 || !tx_block_valid[p]))) begin
      restart_stream(p);
      return;
    end

    if (tx_presented[p] && m_tx_ready[p]) begin
      if (tx_position[p] != 0) begin
        tx_beat[p]++;
        if (tx_beat[p] == `TRO_BLOCK_BEATS) begin
          tx_beat[p] = 0;
          tx_block_valid[p] = 1'b0;
        end
      end
      tx_position[p] = (tx_position[p] + 1) % PERIOD;
    end

    if (mode[p] == MODE_STANDBY && !tx_block_valid[p]) begin
      restart_stream(p);
      return;
    end
    if (tx_position[p] == 0) begin
      beat = MARKER_BEAT;
    end else begin
      if (!tx_block_valid[p]) build_block(p);
      beat = tx_block[p][tx_beat[p]*`TRO_BEAT_W+:`TRO_BEAT_W];
    end
    valid = 1'b1;
  endtask

  // Bench requests

  task automatic request_rx_loss(input int kind, input int path, input int vc, input int bsn,
                                 input int psn);
    loss_t loss;
    loss.kind = kind;
    loss.path = path;
    loss.vc = vc;
    loss.bsn = bsn;
    loss.psn = psn;
    loss.damage = DAMAGE_LINE;
    rx_loss_requests.push_back(loss);
  endtask

  task automatic request_loss(input int kind, input int path, input int vc, input int bsn,
                              input int psn, input int damage);
    loss_t loss;
    loss.kind = kind;
    loss.path = path;
    loss.vc = vc;
    loss.bsn = bsn;
    loss.psn = psn;
    loss.damage = damage;
    loss_requests.push_back(loss);
  endtask

  // The bundle starts again from BSN 0 here, as after a bundle timeout, while
  // its paths stay up
  task automatic request_initialization();
    initialize_bundle();
    requesting = 1'b1;
    answering  = 1'b0;
  endtask

  task automatic force_restart(input int p);
    if (mode[p] == MODE_UP) go_down(p);
  endtask

  // The model's enable cleared and set again: a path that is up or in its
  // restart exchange goes DOWN and starts a new exchange at once, with or
  // without lock. Its stream runs on, as after any DOWN here.
  task automatic force_down(input int p);
    if (mode[p] == MODE_UP || mode[p] == MODE_RESTART) go_down(p);
  endtask

  // The block's request is taken, but not yet its RESTART_ACK
  function automatic bit restart_answering(input int p);
    return mode[p] == MODE_RESTART && rx_accepted[p] && !restart_seen_ack[p];
  endfunction

  // The block's RESTART_ACK is taken, but no word with RESTART clear yet
  function automatic bit restart_half_done(input int p);
    return mode[p] == MODE_RESTART && rx_accepted[p] && restart_seen_ack[p];
  endfunction

  function automatic bit bundle_up();
    if (!running()) return 1'b0;
    for (int p = 0; p < PATHS; p++) if (path_enable[p] && mode[p] != MODE_UP) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit idle();
    if (request_queue.size() != 0 || response_queue.size() != 0 || deliver_queue.size() != 0)
      return 1'b0;
    for (int p = 0; p < PATHS; p++) begin
      if (psn_in_use(p) != 0) return 1'b0;
      for (int e = 0; e < REPLAY_ENTRIES; e++) if (data_used[p][e]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int entries_in_use();
    int count;
    count = 0;
    for (int p = 0; p < PATHS; p++)
    for (int e = 0; e < REPLAY_ENTRIES; e++) if (data_used[p][e]) count++;
    return count;
  endfunction

  // Receive lanes per path

  logic [PATHS-1:0] blk_valid;
  logic [PATHS*BLOCK_W-1:0] blk_data;
  logic [PATHS-1:0] rx_lock_seen;

  for (genvar p = 0; p < PATHS; p++) begin : g_rx
    tro_partner_rx_lanes u_lanes (
        .clk        (clk),
        .rst_n      (rst_n && rx_signal[p]),
        .s_rx_valid (s_rx_valid[p]),
        .s_rx_data  (s_rx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W]),
        .m_blk_valid(blk_valid[p]),
        .m_blk_data (blk_data[p*BLOCK_W+:BLOCK_W]),
        .lock       (rx_lock[p])
    );
  end

  // One cycle of the model: receive, merged ACK update, timers, link-state
  // word, then transmit
  always @(posedge clk) begin
    logic valid;
    logic [`TRO_BEAT_W-1:0] beat;
    new_flit_t flit;
    delivery_t out;

    check_cycle++;
    follow_far_power();
    if (!rst_n) begin
      reset_state();
      rx_lock_seen = '0;
      m_tx_valid <= '0;
      m_tx_data <= '0;
      s_flit_ready <= 1'b0;
      m_deliver_valid <= 1'b0;
    end else begin
      cycle++;

      if (s_flit_valid && s_flit_ready) begin
        flit.payload = s_flit_payload;
        flit.dest = s_flit_dest;
        if (s_flit_vc) response_queue.push_back(flit);
        else request_queue.push_back(flit);
      end

      // A variable bound keeps the simulator from copying the path loop
      for (int p = 0; p < path_total; p++) begin
        // A drained path loses lock when the block parks first, and parks
        // on the block's next word. A path in its restart exchange goes
        // down on a lock loss too, because the block then starts a new
        // exchange that a half-finished one here would never answer.
        if (rx_lock_seen[p] && !rx_lock[p] && ((mode[p] == MODE_UP &&
            park_state[p] != PARK_DRAINED) || mode[p] == MODE_RESTART)) begin
          lock_losses++;
          go_down(p);
        end
        rx_lock_seen[p] = rx_lock[p];
        if (!rx_lock[p] || rx_unheard[p]) forget_psn_order(p);
        if (blk_valid[p]) receive_block(p, blk_data[p*BLOCK_W+:BLOCK_W]);
      end
      apply_records();
      run_timers();
      update_link_state();
      power_step();
      check_credit_bound();
      if (!hold_release) for (int vc = 0; vc < VCS; vc++) release_in_order(vc);

      for (int p = 0; p < path_total; p++) begin
        transmit(p, valid, beat);
        tx_presented[p] = valid;
        m_tx_valid[p] <= valid;
        m_tx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W] <= beat;
      end

      s_flit_ready <= request_queue.size() < send_queue_limit &&
          response_queue.size() < send_queue_limit;

      m_deliver_valid <= 1'b0;
      if (deliver_queue.size() != 0) begin
        out = deliver_queue.pop_front();
        delivered++;
        m_deliver_valid <= 1'b1;
        m_deliver_vc <= out.vc;
        m_deliver_dest <= out.dest;
        m_deliver_bsn <= out.bsn;
        m_deliver_payload <= out.payload;
      end
    end
  end

endmodule

// Top-level link tests: the block between link partners, one per bundle

`include "tro_defs.vh"

`define PARTNER(b) g_bundle[b].u_partner
`define ON_PARTNER(index, statement) \
  case (index) \
    0: `PARTNER(0).statement; \
    1: `PARTNER(1).statement; \
    2: `PARTNER(2).statement; \
    default: `PARTNER(3).statement; \
  endcase

module tb_top_link;
  import tro_partner_codec_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int PATHS = `TRO_PATHS;
  localparam int BUNDLES = `TRO_BUNDLES;
  localparam int POSITIONS = `TRO_POSITIONS;
  localparam int NODES = `TRO_NODES;
  localparam int VCS = `TRO_VCS;
  localparam int NONE = -1;
  localparam int ANY = -1;

  // Tests, chosen by the seed; seeds past the last directed test are random
  localparam int TEST_SMOKE = 1;
  localparam int TEST_EIGHT_PATHS = 2;
  localparam int TEST_LATENCY = 3;
  localparam int TEST_LOSS = 4;
  localparam int TEST_SHORT_BUNDLES = 5;
  localparam int TEST_LOST_ACK = 6;
  localparam int TEST_WRAP_TAIL = 7;
  localparam int TEST_DUPLICATES = 8;
  localparam int TEST_CREDITS = 9;
  localparam int TEST_RESET = 10;
  localparam int TEST_RESTART = 11;
  localparam int TEST_THROUGHPUT = 12;
  localparam int TEST_RANDOM = 13;

  // Seeds of the test groups kept in their own files; seeds from
  // SEED_GROUPS_END on are random again
  localparam int SEED_SOFT = 20;
  localparam int SEED_POWER = 40;
  localparam int SEED_CONTROL = 60;
  localparam int SEED_CLOSURE = 80;
  localparam int SEED_GROUPS_END = 100;

  // Time limits in cycles
  localparam int BRING_UP_LIMIT = 12000;
  localparam int DRAIN_LIMIT = 12000;
  localparam int DEFAULT_WATCHDOG = 60000;
  localparam int STATUS_POLL = 64;

  // Settings the bench programs
  localparam int RESTART_HOLDOFF = 400;
  localparam int LINE_RATE_PERMILLE = 779;
  localparam int LATENCY_LIMIT = 48;
  localparam int LATENCY_FLITS = 64;
  localparam int THROUGHPUT_WARMUP = 3000;
  localparam int THROUGHPUT_CYCLES = 10000;
  localparam int THROUGHPUT_TARGET_PERMILLE = 980;
  localparam real BER_LOW = 1e-5;

  // Retransmission across both wraps: requests alone on partner path 0, so
  // BSN 1020 goes out with PSN 1020 mod 128 = 124
  localparam int WRAP_BSN = 1020;
  localparam int WRAP_PSN = WRAP_BSN % (1 << `TRO_PSN_W);
  localparam int WRAP_FLITS = WRAP_BSN + 24;
  localparam int TAIL_RECOVERY_LIMIT = 800;

  // Loss kinds and damage of the partner model
  localparam int LOSS_DATA = 0;
  localparam int LOSS_ACK_CARRIER = 1;
  localparam int LOSS_CONTROL = 2;
  localparam int LOSS_LAST_DATA = 3;
  localparam int DAMAGE_LINE = 0;
  localparam int DAMAGE_CRC = 1;
  localparam int DAMAGE_MISCORRECT = 2;
  localparam int RX_LOSS_DATA = 0;
  localparam int RX_LOSS_ACK_CARRIER = 1;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_LEADER = 12'h010;
  localparam logic [11:0] REG_IRQ_RAW = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_RESTART_HOLDOFF = 12'h134;
  localparam logic [31:0] ID_VALUE = 32'h54524c4c;
  localparam int IRQ_OVER_CREDIT = 0;
  localparam int IRQ_MISMATCH = 4;
  localparam int CNT_CRC_ERROR = 5;
  localparam int CNT_NAK_RECEIVED = 7;
  localparam int CNT_REPLAY = 8;
  localparam int CNT_TIMEOUT = 9;
  localparam int CNT_DOWN = 10;
  localparam int CNT_MISMATCH = 11;
  localparam int CNT_FLIT_RX = 13;
  localparam int CNT_FLIT_TX = 14;
  localparam int BCNT_DUPLICATE = 0;
  localparam int BCNT_OVER_CREDIT = 1;
  localparam int STATE_ACTIVE = 2;
  localparam int STATE_DEGRADED = 3;

  function automatic logic [11:0] reg_path_cfg(input int p);
    return 12'(32'h040 + 4 * p);
  endfunction
  function automatic logic [11:0] reg_path_status(input int p);
    return 12'(32'h060 + 4 * p);
  endfunction
  function automatic logic [11:0] reg_route(input int n);
    return 12'(32'h080 + 4 * n);
  endfunction
  function automatic logic [11:0] reg_bundle_status(input int b);
    return 12'(32'h0e0 + 4 * b);
  endfunction
  function automatic logic [11:0] reg_path_cnt(input int p, input int i);
    return 12'(32'h200 + 32'h40 * p + 4 * i);
  endfunction
  function automatic logic [11:0] reg_bundle_cnt(input int b, input int i);
    return 12'(32'h400 + 32'h20 * b + 4 * i);
  endfunction
  function automatic logic [31:0] path_cfg_value(input bit enable, input int b, input int position);
    return 32'(enable) | (32'(b) << 4) | (32'(position) << 8);
  endfunction

  logic clk;
  logic rst_n;
  logic dut_rst_n;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int seed_value;
  int test;
  string test_name;
  longint watchdog_limit = longint'(DEFAULT_WATCHDOG);

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Block ports
  logic [PATHS-1:0] s_rx_valid;
  logic [PATHS-1:0] up_rx_valid;
  // A deaf block path receives no beat
  bit blk_deaf[PATHS];
  logic [PATHS*`TRO_BEAT_W-1:0] s_rx_data;
  logic [PATHS*`TRO_BEAT_REL_W-1:0] s_rx_rel;
  logic [PATHS-1:0] m_tx_valid;
  logic [PATHS-1:0] m_tx_ready;
  logic [PATHS*`TRO_BEAT_W-1:0] m_tx_data;
  logic [PATHS-1:0] phy_pwr_req;
  logic [PATHS-1:0] phy_pwr_ack;
  logic apb_psel, apb_penable, apb_pwrite, apb_pready, apb_pslverr;
  logic [`TRO_APB_ADDR_W-1:0] apb_paddr;
  logic [`TRO_APB_DATA_W-1:0] apb_pwdata, apb_prdata;
  logic irq;

  tro_top u_dut (
      .clk          (clk),
      .rst_n        (dut_rst_n),
      .s_rx_valid   (s_rx_valid),
      .s_rx_data    (s_rx_data),
      .s_rx_rel     (s_rx_rel),
      .m_tx_valid   (m_tx_valid),
      .m_tx_ready   (m_tx_ready),
      .m_tx_data    (m_tx_data),
      .phy_pwr_req  (phy_pwr_req),
      .phy_pwr_ack  (phy_pwr_ack),
      .s_apb_psel   (apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite (apb_pwrite),
      .s_apb_paddr  (apb_paddr),
      .s_apb_pwdata (apb_pwdata),
      .s_apb_prdata (apb_prdata),
      .s_apb_pready (apb_pready),
      .s_apb_pslverr(apb_pslverr),
      .irq          (irq)
  );

  tro_apb_master_bfm u_apb (
      .clk          (clk),
      .rst_n        (dut_rst_n),
      .m_apb_psel   (apb_psel),
      .m_apb_penable(apb_penable),
      .m_apb_pwrite (apb_pwrite),
      .m_apb_paddr  (apb_paddr),
      .m_apb_pwdata (apb_pwdata),
      .m_apb_prdata (apb_prdata),
      .m_apb_pready (apb_pready),
      .m_apb_pslverr(apb_pslverr)
  );

  // Layout: the bundle and position software gives each path, and the
  // partner path each block path is wired to (bundle, index), fixed per test
  int path_bundle[PATHS];
  int path_position[PATHS];
  bit path_used[PATHS];
  int wire_bundle[PATHS];
  int wire_index[PATHS];
  int route_bundle[NODES];

  // Lines, one per path and direction: down from the block, up into it
  logic [PATHS-1:0] down_rx_valid;
  logic [`TRO_BEAT_W-1:0] down_rx_data[PATHS];
  logic [PATHS-1:0] up_tx_valid;
  logic [PATHS-1:0] up_tx_ready;
  logic [`TRO_BEAT_W-1:0] up_tx_data[PATHS];

  real ber_down[PATHS];
  real ber_up[PATHS];
  int skew_down[PATHS][`TRO_LANES];
  int skew_up[PATHS][`TRO_LANES];
  int valid_down[PATHS];
  int valid_up[PATHS];
  int ready_down[PATHS];
  int ready_up[PATHS];
  int line_serial = 0;
  int skew_serial = 0;
  bit slip_request[PATHS];

  // PHY power model
  int power_delay[PATHS];
  bit power_dead[PATHS];

  for (genvar p = 0; p < PATHS; p++) begin : g_path
    tro_partner_line u_down (
        .clk       (clk),
        .s_tx_valid(m_tx_valid[p]),
        .s_tx_ready(m_tx_ready[p]),
        .s_tx_data (m_tx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W]),
        .m_rx_valid(down_rx_valid[p]),
        .m_rx_data (down_rx_data[p]),
        .m_rx_rel  ()
    );

    tro_partner_line u_up (
        .clk       (clk),
        .s_tx_valid(up_tx_valid[p]),
        .s_tx_ready(up_tx_ready[p]),
        .s_tx_data (up_tx_data[p]),
        .m_rx_valid(up_rx_valid[p]),
        .m_rx_data (s_rx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W]),
        .m_rx_rel  (s_rx_rel[p*`TRO_BEAT_REL_W+:`TRO_BEAT_REL_W])
    );

    assign s_rx_valid[p] = up_rx_valid[p] && !blk_deaf[p];

    int line_applied = 0;
    int skew_applied = 0;
    int power_count = 0;
    int slip_index;

    always @(posedge clk) begin
      if (skew_serial != skew_applied) begin
        skew_applied = skew_serial;
        u_down.set_skews(skew_down[p][0], skew_down[p][1], skew_down[p][2], skew_down[p][3]);
        u_up.set_skews(skew_up[p][0], skew_up[p][1], skew_up[p][2], skew_up[p][3]);
      end
      if (line_serial != line_applied) begin
        line_applied = line_serial;
        u_down.set_ber(ber_down[p]);
        u_up.set_ber(ber_up[p]);
        u_down.set_rates(valid_down[p], ready_down[p]);
        u_up.set_rates(valid_up[p], ready_up[p]);
      end
      if (slip_request[p]) begin
        slip_request[p] = 1'b0;
        u_up.u_lanes.slip_lane(2, 1'b0, slip_index);
      end
    end

    // The acknowledgment follows the request after a delay, or never rises
    always @(posedge clk) begin
      if (phy_pwr_ack[p] == phy_pwr_req[p] || (phy_pwr_req[p] && power_dead[p])) begin
        power_count = 0;
      end else begin
        power_count++;
        if (power_count >= power_delay[p]) phy_pwr_ack[p] <= phy_pwr_req[p];
      end
    end
    initial phy_pwr_ack[p] = 1'b0;
  end

  // Partners, their sources and deliveries
  logic [POSITIONS-1:0] pt_tx_valid[BUNDLES];
  logic [POSITIONS-1:0] pt_tx_ready[BUNDLES];
  logic [POSITIONS*`TRO_BEAT_W-1:0] pt_tx_data[BUNDLES];
  logic [POSITIONS-1:0] pt_rx_valid[BUNDLES];
  logic [POSITIONS*`TRO_BEAT_W-1:0] pt_rx_data[BUNDLES];

  logic [BUNDLES-1:0] flit_valid, flit_ready, flit_vc;
  logic [`TRO_NODE_W-1:0] flit_dest[BUNDLES];
  logic [`TRO_PAYLOAD_W-1:0] flit_payload[BUNDLES];
  logic [BUNDLES-1:0] deliver_valid, deliver_vc;
  logic [`TRO_NODE_W-1:0] deliver_dest[BUNDLES];
  logic [`TRO_BSN_W-1:0] deliver_bsn[BUNDLES];
  logic [`TRO_PAYLOAD_W-1:0] deliver_payload[BUNDLES];

  // Partner settings and figures, copied every cycle
  bit pt_enable[BUNDLES][POSITIONS];
  int pt_position[BUNDLES][POSITIONS];
  bit pt_new_flits[BUNDLES][POSITIONS];
  bit pt_blind[BUNDLES][POSITIONS];
  bit pt_hold[BUNDLES];
  // A deaf partner path keeps its lock but receives no beat, and a dropped
  // one loses its lock
  bit pt_deaf[BUNDLES][POSITIONS];
  bit pt_drop_lock[BUNDLES][POSITIONS];
  // The block's LEADER bits, which the partners take inverted
  logic [BUNDLES-1:0] block_leader = '0;
  // A partner reset alone, on top of rst_n
  logic [BUNDLES-1:0] partner_rst_n = '1;
  bit pt_signal[BUNDLES][POSITIONS];
  bit pt_up[BUNDLES];
  bit pt_idle[BUNDLES];
  int pt_replays[BUNDLES];
  int pt_timeouts[BUNDLES];
  int pt_errors[BUNDLES];
  int pt_beyond[BUNDLES];
  int pt_inits[BUNDLES];
  int pt_restarts[BUNDLES];
  int pt_mismatches[BUNDLES];
  int pt_losses_left[BUNDLES];
  int pt_rx_losses_left[BUNDLES];
  int pt_rx_dropped[BUNDLES];
  int pt_miscorrections[BUNDLES];
  int pt_miscorrections_checked[BUNDLES];
  int pt_entries[BUNDLES];
  bit pt_credit_stall[BUNDLES];
  int pt_head_request[BUNDLES];
  int pt_sent_request[BUNDLES];

  // Credits the block has granted that a partner has not used yet, as the
  // partner sees them, with their largest values since the last clear, and
  // the flits each partner has delivered
  int credit_unused[BUNDLES][VCS];
  int credit_unused_max[BUNDLES][VCS];
  int credit_unused_total_max = 0;
  longint delivered_at[BUNDLES];

  for (genvar b = 0; b < BUNDLES; b++) begin : g_bundle
    tro_link_partner_bfm #(
        .PATHS (POSITIONS),
        .BUNDLE(b)
    ) u_partner (
        .clk              (clk),
        .rst_n            (rst_n && partner_rst_n[b]),
        .m_tx_valid       (pt_tx_valid[b]),
        .m_tx_ready       (pt_tx_ready[b]),
        .m_tx_data        (pt_tx_data[b]),
        .s_rx_valid       (pt_rx_valid[b]),
        .s_rx_data        (pt_rx_data[b]),
        .s_rx_rel         ('1),
        .s_flit_valid     (flit_valid[b]),
        .s_flit_ready     (flit_ready[b]),
        .s_flit_vc        (flit_vc[b]),
        .s_flit_dest      (flit_dest[b]),
        .s_flit_payload   (flit_payload[b]),
        .m_deliver_valid  (deliver_valid[b]),
        .m_deliver_vc     (deliver_vc[b]),
        .m_deliver_dest   (deliver_dest[b]),
        .m_deliver_bsn    (deliver_bsn[b]),
        .m_deliver_payload(deliver_payload[b])
    );

    tro_traffic_source_bfm #(
        .SOURCE(b)
    ) u_source (
        .clk           (clk),
        .rst_n         (rst_n),
        .m_flit_valid  (flit_valid[b]),
        .m_flit_ready  (flit_ready[b]),
        .m_flit_vc     (flit_vc[b]),
        .m_flit_dest   (flit_dest[b]),
        .m_flit_payload(flit_payload[b])
    );

    initial begin
      u_partner.name  = $sformatf("partner%0d", b);
      u_partner.trace = $test$plusargs("trace");
    end

    always @(negedge clk) begin
      u_partner.bundle_cfg   = b;
      u_partner.hold_release = pt_hold[b];
      u_partner.leader       = !block_leader[b];
      for (int i = 0; i < POSITIONS; i++) begin
        u_partner.path_enable[i]   = pt_enable[b][i];
        u_partner.position_cfg[i]  = pt_position[b][i];
        u_partner.new_flit_path[i] = pt_new_flits[b][i];
        u_partner.record_blind[i]  = pt_blind[b][i];
        u_partner.rx_signal[i]     = pt_signal[b][i];
        u_partner.rx_unheard[i]    = pt_deaf[b][i];
      end
      pt_up[b] = u_partner.bundle_up();
      pt_idle[b] = u_partner.idle();
      pt_replays[b] = u_partner.replays_sent;
      pt_timeouts[b] = u_partner.timeouts;
      pt_errors[b] = u_partner.protocol_errors;
      pt_beyond[b] = u_partner.beyond_credit;
      pt_inits[b] = u_partner.initializations;
      pt_restarts[b] = u_partner.restarts;
      pt_mismatches[b] = u_partner.mismatches;
      pt_losses_left[b] = u_partner.loss_requests.size();
      pt_rx_losses_left[b] = u_partner.rx_loss_requests.size();
      pt_rx_dropped[b] = u_partner.rx_dropped;
      pt_miscorrections[b] = u_partner.miscorrections;
      pt_miscorrections_checked[b] = u_partner.miscorrections_checked;
      pt_entries[b] = u_partner.entries_in_use();
      pt_head_request[b] = int'(u_partner.head[0]);
      pt_sent_request[b] = u_partner.flits_sent[0];
      for (int vc = 0; vc < VCS; vc++)
        credit_unused[b][vc] = int'(`TRO_BSN_W'(u_partner.credit_limit[vc] - u_partner.next_bsn[vc]));
      for (int vc = 0; vc < VCS; vc++)
      if (u_partner.next_bsn[vc] == u_partner.credit_limit[vc] &&
          (vc == 0 ? u_partner.request_queue.size() : u_partner.response_queue.size()) != 0)
        pt_credit_stall[b] = 1'b1;
    end
  end

  initial begin
    for (int b = 0; b < BUNDLES; b++) begin
      delivered_at[b] = 0;
      for (int vc = 0; vc < VCS; vc++) credit_unused_max[b][vc] = 0;
    end
  end

  // The partners' figures of the last falling edge are settled here
  always @(posedge clk) begin
    int total;
    total = 0;
    for (int b = 0; b < BUNDLES; b++) begin
      if (deliver_valid[b]) delivered_at[b]++;
      for (int vc = 0; vc < VCS; vc++) begin
        total += credit_unused[b][vc];
        if (credit_unused[b][vc] > credit_unused_max[b][vc])
          credit_unused_max[b][vc] = credit_unused[b][vc];
      end
    end
    if (total > credit_unused_total_max) credit_unused_total_max = total;
  end

  task automatic clear_credit_maxima();
    credit_unused_total_max = 0;
    for (int b = 0; b < BUNDLES; b++)
    for (int vc = 0; vc < VCS; vc++) credit_unused_max[b][vc] = 0;
  endtask

  // Wiring between block paths and partner paths
  always_comb begin
    for (int b = 0; b < BUNDLES; b++) begin
      pt_rx_valid[b] = '0;
      pt_rx_data[b]  = '0;
      pt_tx_ready[b] = '0;
    end
    for (int p = 0; p < PATHS; p++) begin
      up_tx_valid[p] = 1'b0;
      up_tx_data[p]  = '0;
      if (wire_bundle[p] != NONE) begin
        pt_rx_valid[wire_bundle[p]][wire_index[p]] =
            down_rx_valid[p] && !pt_deaf[wire_bundle[p]][wire_index[p]];
        pt_rx_data[wire_bundle[p]][wire_index[p]*`TRO_BEAT_W+:`TRO_BEAT_W] = down_rx_data[p];
        up_tx_valid[p] = pt_tx_valid[wire_bundle[p]][wire_index[p]];
        up_tx_data[p] = pt_tx_data[wire_bundle[p]][wire_index[p]*`TRO_BEAT_W+:`TRO_BEAT_W];
        pt_tx_ready[wire_bundle[p]][wire_index[p]] = up_tx_ready[p];
      end
    end
  end

  // A partner path hears its line only while the block's end of it is
  // powered, unless a test holds it deaf
  always @(posedge clk) begin
    for (int b = 0; b < BUNDLES; b++) for (int i = 0; i < POSITIONS; i++) pt_signal[b][i] = 1'b0;
    for (int p = 0; p < PATHS; p++)
    if (wire_bundle[p] != NONE)
      pt_signal[wire_bundle[p]][wire_index[p]] =
          ((phy_pwr_req[p] && phy_pwr_ack[p]) || pt_deaf[wire_bundle[p]][wire_index[p]]) &&
          !pt_drop_lock[wire_bundle[p]][wire_index[p]];
  end

  tro_delivery_scoreboard #(
      .SENDERS  (BUNDLES),
      .RECEIVERS(BUNDLES)
  ) u_scoreboard (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_sent_valid  (flit_valid & flit_ready),
      .s_sent_payload({flit_payload[3], flit_payload[2], flit_payload[1], flit_payload[0]}),
      .s_got_valid   (deliver_valid),
      .s_got_vc      (deliver_vc),
      .s_got_dest    ({deliver_dest[3], deliver_dest[2], deliver_dest[1], deliver_dest[0]}),
      .s_got_payload ({
        deliver_payload[3], deliver_payload[2], deliver_payload[1], deliver_payload[0]
      })
  );

  tro_fast_path_mon u_latency (
      .clk       (clk),
      .rst_n     (dut_rst_n),
      .s_rx_valid(s_rx_valid),
      .s_rx_data (s_rx_data),
      .m_tx_valid(m_tx_valid),
      .m_tx_ready(m_tx_ready),
      .m_tx_data (m_tx_data)
  );

  // Checks and the final line

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR cycle %0d tb_top_link %s: %s", cycle, test_name, what);
    end
  endtask

  task automatic finish_test();
    int total_passed;
    int total_failed;
    total_passed = passed + u_scoreboard.passed + u_apb.passed;
    total_failed = failed + u_scoreboard.failed + u_apb.failed;
    $display("top_link: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $error("top_link %s failed", test_name);
    $finish;
  endtask

  initial begin : watchdog
    wait (cycle >= watchdog_limit);
    check(1'b0, $sformatf("cycle watchdog expired at %0d cycles", watchdog_limit));
    finish_test();
  end

  // Port rules: outputs low in reset, known after it, transmit data held
  // while not ready, and transmit valid never dropped while powered
  int port_errors = 0;
  logic dut_rst_q = 1'b0;
  logic [PATHS-1:0] m_tx_valid_q = '0;
  logic [PATHS-1:0] m_tx_ready_q = '0;
  logic [PATHS*`TRO_BEAT_W-1:0] m_tx_data_q;
  logic [PATHS-1:0] phy_pwr_req_q = '0;
  logic [31:0] valid_history[PATHS];
  int valid_beats[PATHS];

  // Sampled at the falling edge, where every port is settled
  always @(negedge clk) begin
    if (!dut_rst_q) begin
      if (m_tx_valid != 0 || phy_pwr_req != 0 || apb_pready || apb_pslverr || irq) begin
        port_errors++;
        if (port_errors <= 5) $display("ERROR cycle %0d: outputs not low in reset", cycle);
      end
    end
    if (dut_rst_q) begin
      if ($isunknown({m_tx_valid, phy_pwr_req, apb_pready, apb_pslverr, irq})) begin
        port_errors++;
        if (port_errors <= 5) $display("ERROR cycle %0d: control output unknown", cycle);
      end
      for (int p = 0; p < PATHS; p++) begin
        // The stream ends, beat or no beat, in the cycle the power request falls
        if (m_tx_valid_q[p] && !m_tx_ready_q[p] &&
            !(!m_tx_valid[p] && phy_pwr_req_q[p] && !phy_pwr_req[p]) &&
            (!m_tx_valid[p] ||
             m_tx_data[p*`TRO_BEAT_W+:`TRO_BEAT_W] != m_tx_data_q[p*`TRO_BEAT_W+:`TRO_BEAT_W])) begin
          port_errors++;
          if (port_errors <= 5)
            $display("ERROR cycle %0d: path %0d beat dropped or changed while not ready", cycle, p);
        end
        if (m_tx_valid_q[p] && !m_tx_valid[p] && phy_pwr_req[p] && phy_pwr_req_q[p]) begin
          port_errors++;
          if (port_errors <= 5)
            $display(
                "ERROR cycle %0d: path %0d transmit valid fell while powered after %0d beats, valid over the last 32 cycles %b",
                cycle, p, valid_beats[p], valid_history[p]);
        end
      end
    end
    for (int p = 0; p < PATHS; p++) begin
      if ($test$plusargs("trace") && m_tx_valid[p] != m_tx_valid_q[p])
        $display("tb_top_link: cycle %0d path %0d transmit valid %0d, power request %0d ack %0d",
                 cycle, p, m_tx_valid[p], phy_pwr_req[p], phy_pwr_ack[p]);
      valid_history[p] = {valid_history[p][30:0], m_tx_valid[p]};
      if (!phy_pwr_req[p]) valid_beats[p] = 0;
      else if (m_tx_valid[p] && m_tx_ready[p]) valid_beats[p]++;
    end
    m_tx_valid_q = m_tx_valid;
    m_tx_ready_q = m_tx_ready;
    m_tx_data_q = m_tx_data;
    phy_pwr_req_q = phy_pwr_req;
  end

  // Reset as seen by the block at the last rising edge
  always @(posedge clk) dut_rst_q <= dut_rst_n;

  // Registers

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    u_apb.write(address, data, expect_error);
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    u_apb.read(address, data);
  endtask

  function automatic int path_field(input logic [31:0] value, input int lsb, input int width);
    return int'((value >> lsb) & ((32'd1 << width) - 1));
  endfunction

  task automatic program_block();
    logic [31:0] leader;
    reg_write(REG_RESTART_HOLDOFF, RESTART_HOLDOFF);
    for (int n = 0; n < NODES; n++)
      if (route_bundle[n] != NONE) reg_write(reg_route(n), 32'h100 | 32'(route_bundle[n]));
    leader = '0;
    for (int b = 0; b < BUNDLES; b += 2) leader[b] = 1'b1;
    reg_write(REG_LEADER, leader);
    block_leader = leader[BUNDLES-1:0];
    reg_write(REG_IRQ_ENABLE, 32'hff);
    for (int p = 0; p < PATHS; p++)
      if (path_used[p]) reg_write(reg_path_cfg(p), path_cfg_value(1'b0, path_bundle[p], path_position[p]));
    for (int p = 0; p < PATHS; p++)
      if (path_used[p]) reg_write(reg_path_cfg(p), path_cfg_value(1'b1, path_bundle[p], path_position[p]));
  endtask

  task automatic read_counter(input int p, input int i, output int value);
    logic [31:0] data;
    reg_read(reg_path_cnt(p, i), data);
    value = int'(data);
  endtask

  task automatic sum_counter(input int i, output int total);
    int value;
    total = 0;
    for (int p = 0; p < PATHS; p++) begin
      if (!path_used[p]) continue;
      read_counter(p, i, value);
      total += value;
    end
  endtask

  task automatic check_path_state(input int p, input int wanted, input string when);
    logic [31:0] status;
    reg_read(reg_path_status(p), status);
    check(path_field(status, 0, 3) == wanted && status[3], $sformatf(
          "%s: path %0d status 0x%08h, expected state %0d and lock", when, p, status, wanted));
  endtask

  // The own-degraded flag set on entering DOWN may clear while the path is
  // still down, when its figure stays low for the hold time
  task automatic check_path_usable(input int p, input string when);
    logic [31:0] status;
    reg_read(reg_path_status(p), status);
    check((path_field(status, 0, 3) == STATE_ACTIVE || path_field(status, 0, 3) == STATE_DEGRADED) &&
              status[3], $sformatf(
          "%s: path %0d status 0x%08h, expected ACTIVE or DEGRADED and lock", when, p, status));
  endtask

  // Layouts

  task automatic clear_layout();
    for (int p = 0; p < PATHS; p++) begin
      blk_deaf[p] = 1'b0;
      path_used[p] = 1'b0;
      path_bundle[p] = 0;
      path_position[p] = 0;
      wire_bundle[p] = NONE;
      wire_index[p] = 0;
    end
    for (int n = 0; n < NODES; n++) route_bundle[n] = NONE;
  endtask

  task automatic add_path(input int p, input int b, input int position);
    path_used[p] = 1'b1;
    path_bundle[p] = b;
    path_position[p] = position;
    wire_bundle[p] = b;
    wire_index[p] = position;
  endtask

  // Destinations spread over the bundles in use
  task automatic route_over_bundles();
    int used[$];
    for (int b = 0; b < BUNDLES; b++) begin
      for (int p = 0; p < PATHS; p++)
        if (path_used[p] && path_bundle[p] == b) begin
          used.push_back(b);
          break;
        end
    end
    for (int n = 0; n < NODES; n++) route_bundle[n] = used[n%used.size()];
    for (int n = 0; n < NODES; n++) u_scoreboard.receiver_of_dest[n] = route_bundle[n];
  endtask

  function automatic bit bundle_used(input int b);
    for (int p = 0; p < PATHS; p++) if (path_used[p] && path_bundle[p] == b) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [NODES-1:0] dests_of(input int b);
    logic [NODES-1:0] mask;
    mask = '0;
    for (int n = 0; n < NODES; n++) mask[n] = route_bundle[n] == b;
    return mask;
  endfunction

  task automatic set_all_lines(input real ber, input int valid_permille, input int ready_permille);
    for (int p = 0; p < PATHS; p++) begin
      ber_down[p]   = ber;
      ber_up[p]     = ber;
      valid_down[p] = 1000;
      valid_up[p]   = valid_permille;
      ready_down[p] = ready_permille;
      ready_up[p]   = ready_permille;
    end
    line_serial++;
  endtask

  // Lane skew up to max_skew beats on every line, in the partner's lanes too
  task automatic set_all_skews(input int max_skew);
    for (int p = 0; p < PATHS; p++)
    for (int lane = 0; lane < `TRO_LANES; lane++) begin
      skew_down[p][lane] = max_skew == 0 ? 0 : int'($urandom % (max_skew + 1));
      skew_up[p][lane]   = max_skew == 0 ? 0 : int'($urandom % (max_skew + 1));
    end
    skew_serial++;
  endtask

  task automatic partners_from_layout();
    for (int b = 0; b < BUNDLES; b++) begin
      pt_hold[b] = 1'b0;
      for (int i = 0; i < POSITIONS; i++) begin
        pt_enable[b][i] = 1'b0;
        pt_position[b][i] = i;
        pt_new_flits[b][i] = 1'b1;
        pt_blind[b][i] = 1'b0;
        pt_deaf[b][i] = 1'b0;
        pt_drop_lock[b][i] = 1'b0;
      end
    end
    for (int p = 0; p < PATHS; p++) begin
      if (!path_used[p]) continue;
      pt_enable[wire_bundle[p]][wire_index[p]]   = 1'b1;
      pt_position[wire_bundle[p]][wire_index[p]] = path_position[p];
    end
  endtask

  task automatic set_traffic(input bit enable, input int gap_max, input int response_permille);
    `define SOURCE_SETTINGS(b) \
      g_bundle[b].u_source.enable = enable && bundle_used(b); \
      g_bundle[b].u_source.gap_max = gap_max; \
      g_bundle[b].u_source.response_permille = response_permille;
    `SOURCE_SETTINGS(0)
    `SOURCE_SETTINGS(1)
    `SOURCE_SETTINGS(2)
    `SOURCE_SETTINGS(3)
    `undef SOURCE_SETTINGS
  endtask

  function automatic bit all_partners_up();
    for (int b = 0; b < BUNDLES; b++) if (bundle_used(b) && !pt_up[b]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit all_partners_idle();
    for (int b = 0; b < BUNDLES; b++) if (!pt_idle[b]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int sum_of(input int values[BUNDLES]);
    int total;
    total = 0;
    for (int b = 0; b < BUNDLES; b++) total += values[b];
    return total;
  endfunction

  // Bring-up and drain

  task automatic wait_until_up(input string when, output bit up);
    int waited;
    logic [31:0] status;
    logic [3:0] usable;
    // The partners' figures are copied at the falling edge
    run_cycles(2);
    waited = 0;
    while (!all_partners_up() && waited < BRING_UP_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    up = all_partners_up();
    check(up, $sformatf("%s: partners not up after %0d cycles", when, BRING_UP_LIMIT));
    if (!up) return;
    $display("tb_top_link: %s: up at cycle %0d", when, cycle);

    // The block's own view of every bundle, which may finish a little later
    for (int b = 0; b < BUNDLES; b++) begin
      if (!bundle_used(b)) continue;
      usable = '0;
      for (int p = 0; p < PATHS; p++)
        if (path_used[p] && path_bundle[p] == b) usable[path_position[p]] = 1'b1;
      reg_read(reg_bundle_status(b), status);
      while (!(status[3:0] == usable && !status[8] && !status[9]) && waited < BRING_UP_LIMIT) begin
        run_cycles(STATUS_POLL);
        waited += STATUS_POLL;
        reg_read(reg_bundle_status(b), status);
      end
      check(status[3:0] == usable && !status[8] && !status[9], $sformatf(
            "%s: bundle %0d status 0x%08h, expected usable 0x%0h and running", when, b, status,
            usable));
    end
  endtask

  task automatic start(input string when, output bit up);
    rst_n = 1'b0;
    dut_rst_n = 1'b0;
    partners_from_layout();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    dut_rst_n = 1'b1;
    @(posedge clk);
    program_block();
    wait_until_up(when, up);
  endtask

  task automatic drain(input string when, output bit drained);
    int waited;
    set_traffic(1'b0, 0, 0);
    waited = 0;
    while (!(all_partners_idle() && u_scoreboard.outstanding() == 0 && flit_valid == 0) &&
           waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    drained = all_partners_idle() && u_scoreboard.outstanding() == 0;
    check(drained, $sformatf(
          "%s: not drained after %0d cycles, %0d flits outstanding", when, DRAIN_LIMIT,
          u_scoreboard.outstanding()));
  endtask

  `define REPORT_PARTNER(b) \
    if (bundle_used(b)) \
      $display( \
          "tb_top_link: partner %0d: %0d + %0d new flits, %0d replays, %0d control, %0d stored, %0d + %0d duplicates, %0d old epoch, %0d init discards, %0d decode failures, %0d CRC errors, %0d timeouts, %0d NAKs received, %0d restarts; block times without a new flit: %0d PSN window, %0d data entries, %0d credit, %0d nothing queued", \
          b, `PARTNER(b).flits_sent[0], `PARTNER(b).flits_sent[1], `PARTNER(b).replays_sent, \
          `PARTNER(b).control_sent, `PARTNER(b).stored, `PARTNER(b).duplicates, \
          `PARTNER(b).old_duplicates, `PARTNER(b).old_epoch_flits, `PARTNER(b).init_discards, \
          `PARTNER(b).decode_failures, `PARTNER(b).crc_errors, `PARTNER(b).timeouts, \
          `PARTNER(b).naks_received, `PARTNER(b).restarts, `PARTNER(b).stall_window, \
          `PARTNER(b).stall_entries, `PARTNER(b).stall_credit, `PARTNER(b).stall_empty);

  task automatic final_checks();
    `REPORT_PARTNER(0)
    `REPORT_PARTNER(1)
    `REPORT_PARTNER(2)
    `REPORT_PARTNER(3)
    u_scoreboard.final_check();
    check(u_scoreboard.sent > 0 && u_scoreboard.delivered > 0, $sformatf(
          "no traffic: %0d sent, %0d delivered", u_scoreboard.sent, u_scoreboard.delivered));
    check(sum_of(pt_errors) == 0, $sformatf("%0d protocol errors seen by the partners", sum_of(
          pt_errors)));
    check(sum_of(pt_beyond) == 0, "the block sent flits beyond the partners' credit");
    check(port_errors == 0, $sformatf("%0d port rule violations", port_errors));
  endtask

  task automatic run_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_losses_applied(input int limit, input string what);
    int waited;
    waited = 0;
    while ((sum_of(pt_losses_left) != 0 || sum_of(pt_rx_losses_left) != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(sum_of(pt_losses_left) == 0 && sum_of(pt_rx_losses_left) == 0, $sformatf(
          "%s: %0d line losses and %0d receive losses not applied", what, sum_of(pt_losses_left),
          sum_of(pt_rx_losses_left)));
  endtask

  // Tests

  task automatic test_smoke();
    bit up;
    bit drained;
    logic [31:0] data;
    int flits_rx;
    int flits_tx;
    clear_layout();
    add_path(0, 0, 0);
    add_path(1, 0, 1);
    route_over_bundles();
    set_all_lines(0.0, 1000, 1000);
    set_all_skews(0);
    start("bring-up", up);
    u_apb.read_check(REG_ID, ID_VALUE);
    if (!up) return;
    check_path_state(0, STATE_ACTIVE, "after bring-up");
    check_path_state(1, STATE_ACTIVE, "after bring-up");
    set_traffic(1'b1, 4, 500);
    run_cycles(4000);
    drain("smoke", drained);
    sum_counter(CNT_FLIT_RX, flits_rx);
    sum_counter(CNT_FLIT_TX, flits_tx);
    check(flits_rx == u_scoreboard.sent && flits_tx == u_scoreboard.delivered, $sformatf(
          "counters: %0d flits received and %0d sent, bench sent %0d and got %0d", flits_rx,
          flits_tx, u_scoreboard.sent, u_scoreboard.delivered));
    reg_read(REG_IRQ_RAW, data);
    check(data == 0, $sformatf("interrupt events 0x%02h on clean lines", data));
  endtask

  task automatic test_eight_paths();
    bit up;
    bit drained;
    clear_layout();
    for (int p = 0; p < PATHS; p++) add_path(p, p / 2, p % 2);
    route_over_bundles();
    set_all_lines(BER_LOW, 950, 1000);
    set_all_skews(`TRO_DESKEW_MAX);
    start("bring-up", up);
    if (!up) return;
    set_traffic(1'b1, 2, 500);
    run_cycles(6000);
    drain("eight paths", drained);
  endtask

  task automatic test_latency();
    bit up;
    bit drained;
    int flits;
    int waited;
    int phases_seen;
    clear_layout();
    add_path(0, 0, 0);
    add_path(1, 0, 1);
    add_path(2, 1, 0);
    add_path(3, 1, 1);
    route_over_bundles();
    // Input gaps move each flit's arrival against the output's block times
    set_all_lines(0.0, 1000, 1000);
    for (int p = 0; p < PATHS; p++) valid_up[p] = 900;
    line_serial++;
    set_all_skews(0);
    start("bring-up", up);
    if (!up) return;
    u_latency.clear();
    u_latency.enable = 1'b1;
    g_bundle[0].u_source.dest_mask = dests_of(1);
    g_bundle[1].u_source.dest_mask = dests_of(0);
    g_bundle[0].u_source.flit_limit = 0;
    g_bundle[1].u_source.flit_limit = 0;
    g_bundle[0].u_source.size_limit = 1;
    g_bundle[1].u_source.size_limit = 1;
    set_traffic(1'b1, 0, 500);

    // Lone flits, each sent when the one before it has been delivered
    for (flits = 0; flits < LATENCY_FLITS; flits++) begin
      if (flits % 2 == 0) g_bundle[0].u_source.flit_limit++;
      else g_bundle[1].u_source.flit_limit++;
      waited = 0;
      while (u_scoreboard.delivered <= flits && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (u_scoreboard.delivered <= flits) break;
      run_cycles(int'($urandom % 23));
    end
    check(flits == LATENCY_FLITS, $sformatf("only %0d of %0d lone flits delivered", flits,
                                            LATENCY_FLITS));
    phases_seen = 0;
    for (int phase = 0; phase <= `TRO_BLOCK_BEATS; phase++) begin
      if (u_latency.samples_of_phase[phase] != 0) phases_seen++;
      $display("tb_top_link: output block beat %0d at arrival: %0d flits, worst %0d cycles", phase,
               u_latency.samples_of_phase[phase], u_latency.worst_of_phase[phase]);
    end
    $display("top_link: fast-path latency %0d cycles, worst of %0d lone flits (mean %0.1f), limit %0d",
             u_latency.worst, u_latency.samples,
             u_latency.samples == 0 ? 0.0 : real'(u_latency.total) / u_latency.samples,
             LATENCY_LIMIT);
    check(u_latency.samples == flits && flits > 0, $sformatf(
          "latency measured on %0d of %0d flits", u_latency.samples, flits));
    check(phases_seen >= `TRO_BLOCK_BEATS, $sformatf(
          "arrivals met only %0d of the output's %0d block beats", phases_seen, `TRO_BLOCK_BEATS));
    check(u_latency.worst <= LATENCY_LIMIT, $sformatf(
          "fast-path latency %0d cycles above %0d", u_latency.worst, LATENCY_LIMIT));
    u_latency.enable = 1'b0;
    g_bundle[0].u_source.flit_limit = -1;
    g_bundle[1].u_source.flit_limit = -1;
    drain("latency", drained);
  endtask

  task automatic test_loss();
    bit up;
    bit drained;
    int replays[PATHS];
    int crc_errors;
    clear_layout();
    for (int p = 0; p < 4; p++) add_path(p, p / 2, p % 2);
    route_over_bundles();
    set_all_lines(0.0, 1000, 1000);
    set_all_skews(4);
    // Path 0 runs 40 beats behind path 1 in both directions, so flits cross
    for (int lane = 0; lane < `TRO_LANES; lane++) begin
      skew_up[0][lane]   = 40;
      skew_down[0][lane] = 40;
    end
    skew_serial++;
    start("bring-up", up);
    if (!up) return;
    set_traffic(1'b1, 0, 500);
    run_cycles(1000);

    // Single losses on the line into the block, then a burst of four
    g_bundle[0].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_LINE);
    g_bundle[1].u_partner.request_loss(LOSS_DATA, 1, ANY, ANY, ANY, DAMAGE_CRC);
    run_cycles(800);
    repeat (4) g_bundle[0].u_partner.request_loss(LOSS_DATA, 1, ANY, ANY, ANY, DAMAGE_LINE);
    repeat (2) g_bundle[1].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_CRC);

    // Losses of the block's own flits, single and a burst
    g_bundle[0].u_partner.request_rx_loss(RX_LOSS_DATA, 0, ANY, ANY, ANY);
    run_cycles(800);
    repeat (4) g_bundle[1].u_partner.request_rx_loss(RX_LOSS_DATA, 1, ANY, ANY, ANY);
    wait_losses_applied(4000, "loss");
    run_cycles(2000);
    drain("loss", drained);

    for (int p = 0; p < 4; p++) read_counter(p, CNT_REPLAY, replays[p]);
    check(replays[1] >= 1 && replays[2] >= 1, $sformatf(
          "block replays on the alternate paths: %0d on path 1, %0d on path 2", replays[1],
          replays[2]));
    check(replays[0] + replays[1] + replays[2] + replays[3] >= 5, $sformatf(
          "block replays %0d, %0d, %0d and %0d on paths 0 to 3 for 5 lost flits", replays[0],
          replays[1], replays[2], replays[3]));
    check(sum_of(pt_replays) >= 8, $sformatf("partners replayed %0d of 8 lost flits", sum_of(
          pt_replays)));
    sum_counter(CNT_CRC_ERROR, crc_errors);
    check(crc_errors >= 3, $sformatf("%0d CRC errors counted for 3 bad-CRC flits", crc_errors));
    check(sum_of(pt_timeouts) == 0, $sformatf("%0d partner replay timeouts", sum_of(pt_timeouts)));
  endtask

  // A one-path bundle, and a two-path bundle that loses one path
  task automatic test_short_bundles();
    bit up;
    bit drained;
    int replays[PATHS];
    clear_layout();
    add_path(0, 0, 0);
    add_path(1, 1, 0);
    add_path(2, 1, 1);
    route_over_bundles();
    set_all_lines(0.0, 1000, 1000);
    set_all_skews(4);
    start("bring-up", up);
    if (!up) return;
    set_traffic(1'b1, 2, 500);
    run_cycles(1000);
    g_bundle[0].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_LINE);
    g_bundle[0].u_partner.request_rx_loss(RX_LOSS_DATA, 0, ANY, ANY, ANY);
    wait_losses_applied(3000, "one-path bundle");
    run_cycles(1500);

    // Path 2 goes down: bundle 1 has no alternate left
    reg_write(reg_path_cfg(2), path_cfg_value(1'b0, 1, 1));
    run_cycles(200);
    g_bundle[1].u_partner.request_loss(LOSS_DATA, 0, ANY, ANY, ANY, DAMAGE_LINE);
    g_bundle[1].u_partner.request_rx_loss(RX_LOSS_DATA, 0, ANY, ANY, ANY);
    wait_losses_applied(3000, "alternate down");
    run_cycles(2000);
    for (int p = 0; p < 3; p++) read_counter(p, CNT_REPLAY, replays[p]);
    check(replays[0] >= 1 && replays[1] >= 1, $sformatf(
          "replays on the only usable path: %0d on path 0, %0d on path 1", replays[0], replays[1]));

    reg_write(reg_path_cfg(2), path_cfg_value(1'b1, 1, 1));
    wait_until_up("path 2 back", up);
    run_cycles(1000);
    drain("short bundles", drained);
  endtask

  task automatic test_lost_ack();
    bit up;
    bit drained;
    int replays;
    int timeouts;
    int crc_errors;
    clear_layout();
    add_path(0, 0, 0);
    add_path(1, 0, 1);
    route_over_bundles();
    set_all_lines(0.0, 1000, 1000);
    set_all_skews(8);
    start("bring-up", up);
    if (!up) return;
    set_traffic(1'b1, 2, 500);
    run_cycles(1000);
    repeat (3) g_bundle[0].u_partner.request_loss(LOSS_ACK_CARRIER, ANY, ANY, ANY, ANY, DAMAGE_LINE);
    repeat (3) g_bundle[0].u_partner.request_rx_loss(RX_LOSS_ACK_CARRIER, ANY, ANY, ANY, ANY);
    wait_losses_applied(3000, "lost ACK");
    run_cycles(1500);

    // A miscorrection: the decoders see a clean block, the CRC does not
    g_bundle[0].u_partner.request_loss(LOSS_DATA, 1, ANY, ANY, ANY, DAMAGE_MISCORRECT);
    wait_losses_applied(2000, "miscorrection");
    run_cycles(1500);
    drain("lost ACK", drained);

    // Every lost flit goes out again exactly once, and no timer expires
    sum_counter(CNT_REPLAY, replays);
    sum_counter(CNT_TIMEOUT, timeouts);
    sum_counter(CNT_CRC_ERROR, crc_errors);
    check(pt_miscorrections[0] == 1 && pt_miscorrections_checked[0] == 1,
          "the miscorrection pattern does not decode clean with a bad CRC");
    check(crc_errors >= 1, "the miscorrected flit was not counted as a CRC error");
    check(replays == 3, $sformatf("block replayed %0d flits for 3 lost", replays));
    check(pt_replays[0] == 4, $sformatf("partner replayed %0d flits for 4 lost", pt_replays[0]));
    check(timeouts == 0 && pt_timeouts[0] == 0, $sformatf(
          "replay timeouts: %0d in the block, %0d in the partner", timeouts, pt_timeouts[0]));
  endtask

  task automatic test_wrap_tail();
    bit up;
    bit drained;
    int waited;
    int timeouts;
    int next_bsn;
    longint started;
    clear_layout();
    add_path(0, 0, 0);
    add_path(1, 0, 1);
    route_over_bundles();
    set_all_lines(0.0, 1000, 1000);
    set_all_skews(4);
    start("bring-up", up);
    if (!up) return;
    pt_new_flits[0][1] = 1'b0;

    // Requests only, the partner's new flits on its path 0
    g_bundle[0].u_partner.request_loss(LOSS_DATA, 0, int'(`TRO_VC_REQUEST), WRAP_BSN, ANY,
                                       DAMAGE_LINE);
    g_bundle[0].u_partner.request_rx_loss(RX_LOSS_DATA, ANY, int'(`TRO_VC_REQUEST), WRAP_BSN, ANY);
    set_traffic(1'b1, 0, 0);
    waited = 0;
    while ((pt_sent_request[0] < WRAP_FLITS || pt_rx_losses_left[0] != 0) && waited < 30000) begin
      @(posedge clk);
      waited++;
    end
    check(g_bundle[0].u_partner.losses_done.size() == 1, "wrap loss was not applied");
    if (g_bundle[0].u_partner.losses_done.size() == 1)
      check(g_bundle[0].u_partner.losses_done[0].psn == WRAP_PSN, $sformatf(
            "wrap loss hit PSN %0d, not %0d", g_bundle[0].u_partner.losses_done[0].psn, WRAP_PSN));
    check(pt_rx_losses_left[0] == 0, "the block's BSN 1020 was never seen");
    pt_new_flits[0][1] = 1'b1;
    drain("wrap", drained);
    if (!drained) return;

    // Tail loss: the last flit each way, then only control flits follow
    next_bsn = pt_head_request[0];
    g_bundle[0].u_partner.request_rx_loss(RX_LOSS_DATA, ANY, int'(`TRO_VC_REQUEST), next_bsn, ANY);
    g_bundle[0].u_partner.request_loss(LOSS_LAST_DATA, ANY, ANY, ANY, ANY, DAMAGE_LINE);
    g_bundle[0].u_source.flit_limit = g_bundle[0].u_source.flits_sent[0] +
        g_bundle[0].u_source.flits_sent[1] + 1;
    started = cycle;
    set_traffic(1'b1, 0, 0);
    run_cycles(2);
    waited = 0;
    while ((u_scoreboard.outstanding() != 0 || sum_of(pt_losses_left) != 0 ||
            sum_of(pt_rx_losses_left) != 0 || flit_valid != 0 || !all_partners_idle()) &&
           waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    $display("tb_top_link: tail losses recovered in %0d cycles", cycle - started);
    check(u_scoreboard.outstanding() == 0 && all_partners_idle(), "tail losses not recovered");
    check(sum_of(pt_losses_left) == 0 && sum_of(pt_rx_losses_left) == 0,
          "tail losses not applied");
    check(cycle - started <= longint'(TAIL_RECOVERY_LIMIT), $sformatf(
          "tail losses took %0d cycles, more than %0d", cycle - started, TAIL_RECOVERY_LIMIT));
    sum_counter(CNT_TIMEOUT, timeouts);
    check(timeouts == 0 && pt_timeouts[0] == 0, $sformatf(
          "replay timeouts: %0d in the block, %0d in the partner", timeouts, pt_timeouts[0]));
    g_bundle[0].u_source.flit_limit = -1;
    drain("tail", drained);
  endtask

  task automatic test_duplicates();
    bit up;
    bit drained;
    logic [31:0] duplicates;
    int downs;
    clear_layout();
    add_path(0, 0, 0);
    add_path(1, 0, 1);
    route_over_bundles();
    set_all_lines(0.0, 1000, 1000);
    set_all_skews(4);
    start("bring-up", up);
    if (!up) return;
    set_traffic(1'b1, 0, 500);
    run_cycles(1000);

    // The partner misses every ACK of its path 0, then the path goes down:
    // flits the block has already delivered are replayed on path 1
    pt_blind[0][0] = 1'b1;
    run_cycles(400);
    g_bundle[0].u_partner.force_restart(0);
    pt_blind[0][0] = 1'b0;
    wait_until_up("path 0 back", up);
    check_path_usable(0, "path 0 back from its restart");
    run_cycles(1500);
    drain("duplicates", drained);
    reg_read(reg_bundle_cnt(0, BCNT_DUPLICATE), duplicates);
    read_counter(0, CNT_DOWN, downs);
    check(duplicates >= 1, "no duplicate counted for the replays of delivered flits");
    check(downs >= 1, "path 0 did not go down");
  endtask

  task automatic test_credits();
    bit up;
    bit drained;
    logic [31:0] over_credit;
    clear_layout();
    for (int p = 0; p < 4; p++) add_path(p, p / 2, p % 2);
    route_over_bundles();
    set_all_lines(BER_LOW, 1000, 1000);
    set_all_skews(8);
    start("bring-up", up);
    if (!up) return;

    // Backpressure on every transmit port
    for (int p = 0; p < PATHS; p++) ready_down[p] = 300 + int'($urandom % 600);
    line_serial++;
    set_traffic(1'b1, 0, 500);
    run_cycles(3000);

    // Partner 1 stops releasing, so its credits run out, the store fills
    // with flits for bundle 1 and the block's own credits run out
    for (int p = 0; p < PATHS; p++) ready_down[p] = 1000;
    line_serial++;
    g_bundle[0].u_source.dest_mask = dests_of(1);
    g_bundle[1].u_source.dest_mask = dests_of(1);
    pt_credit_stall[0] = 1'b0;
    pt_hold[1] = 1'b1;
    run_cycles(4000);
    check(pt_credit_stall[0], "partner 0 never ran out of the block's credits");
    pt_hold[1] = 1'b0;
    run_cycles(2000);
    drain("credits", drained);
    reg_read(reg_bundle_cnt(0, BCNT_OVER_CREDIT), over_credit);
    check(over_credit == 0, $sformatf("%0d flits counted beyond credit", over_credit));
  endtask

  task automatic test_reset();
    bit up;
    bit drained;
    int inits;
    int waited;
    logic [31:0] data;
    logic [31:0] raw;
    clear_layout();
    add_path(0, 0, 0);
    add_path(1, 0, 1);
    route_over_bundles();
    set_all_lines(BER_LOW, 980, 1000);
    set_all_skews(8);
    start("bring-up", up);
    if (!up) return;
    set_traffic(1'b1, 0, 500);
    run_cycles(2000);

    // The block alone is reset under traffic, and software reads a register
    // in the first cycle after reset
    inits = pt_inits[0];
    @(posedge clk);
    #1 dut_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    fork
      #1 dut_rst_n = 1'b1;
      u_apb.read_check(reg_path_cfg(0), 32'h0);
    join
    check(u_apb.last_completed && u_apb.last_wait_states == 1,
          "APB read in the first cycle after reset did not complete in three cycles");
    program_block();
    waited = 0;
    while (pt_inits[0] == inits && waited < BRING_UP_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(pt_inits[0] == inits + 1, "the partner did not initialize the bundle");
    u_scoreboard.allow_initialization_loss();
    wait_until_up("after reset", up);
    if (!up) return;
    run_cycles(2000);
    drain("reset", drained);
    reg_read(reg_bundle_cnt(0, BCNT_OVER_CREDIT), data);
    reg_read(REG_IRQ_RAW, raw);
    check(data == 0 && !raw[IRQ_OVER_CREDIT], $sformatf(
          "after the initialization: %0d flits beyond credit, interrupt events 0x%02h", data, raw));
    $display("tb_top_link: reset discarded %0d flits", u_scoreboard.discarded);
  endtask

  task automatic test_restart();
    bit up;
    bit drained;
    int downs[PATHS];
    int mismatches;
    logic [31:0] raw;
    clear_layout();
    add_path(0, 0, 0);
    add_path(1, 0, 1);
    add_path(2, 0, 2);
    route_over_bundles();
    set_all_lines(BER_LOW, 1000, 1000);
    set_all_skews(8);
    start("bring-up", up);
    if (!up) return;
    set_traffic(1'b1, 0, 500);
    run_cycles(1000);

    // The partner restarts path 2, then lane 2 into path 1 slips a word
    g_bundle[0].u_partner.force_restart(2);
    wait_until_up("path 2 back", up);
    check_path_usable(2, "path 2 back from its restart");
    run_cycles(500);
    slip_request[1] = 1'b1;
    run_cycles(4000);
    wait_until_up("path 1 back", up);
    for (int p = 0; p < 3; p++) read_counter(p, CNT_DOWN, downs[p]);
    check(downs[1] >= 1 && downs[2] >= 1, $sformatf(
          "restarts: %0d on path 1, %0d on path 2", downs[1], downs[2]));

    // Position changes: refused while up, taken while down
    reg_write(reg_path_cfg(2), path_cfg_value(1'b1, 0, 3), 1'b1);
    reg_write(reg_path_cfg(2), path_cfg_value(1'b0, 0, 2));
    run_cycles(50);
    reg_write(reg_path_cfg(2), path_cfg_value(1'b1, 0, 3));
    path_position[2] = 3;
    run_cycles(5000);
    read_counter(2, CNT_MISMATCH, mismatches);
    reg_read(REG_IRQ_RAW, raw);
    check(mismatches >= 1 && raw[IRQ_MISMATCH] && pt_mismatches[0] >= 1, $sformatf(
          "position mismatch: %0d counted, interrupt events 0x%02h, %0d at the partner",
          mismatches, raw, pt_mismatches[0]));
    pt_position[0][2] = 3;
    wait_until_up("path 2 at position 3", up);
    run_cycles(1000);
    drain("restart", drained);
  endtask

  task automatic test_throughput();
    bit up;
    bit drained;
    int window;
    int delivered_start;
    int beats_start[PATHS];
    int beats;
    real capacity;
    real figure;
    int reserve;
    clear_layout();
    for (int p = 0; p < PATHS; p++) add_path(p, p / 2, p % 2);
    route_over_bundles();
    set_all_lines(BER_LOW, 1000, LINE_RATE_PERMILLE);
    set_all_skews(8);
    if (!$value$plusargs("throughput_cycles=%d", window)) window = THROUGHPUT_CYCLES;
    watchdog_limit = longint'(window) + 40000;
    start("bring-up", up);
    if (!up) return;

    // Reservations other than the reset value, for diagnosis only
    if ($value$plusargs("reserve=%d", reserve)) begin
      for (int b = 0; b < BUNDLES; b++)
      for (int vc = 0; vc < VCS; vc++) reg_write(12'(32'h0c0 + 8 * b + 4 * vc), 32'(reserve));
      $display("tb_top_link: reservations set to %0d slots", reserve);
    end
    set_traffic(1'b1, 0, 500);
    run_cycles(THROUGHPUT_WARMUP);

    // Capacity is what the lines took from the block: one flit per 8 data beats
    delivered_start = u_scoreboard.delivered;
    for (int p = 0; p < PATHS; p++) beats_start[p] = int'(g_path_beats(p));
    u_latency.clear();
    run_cycles(window);
    for (int p = 0; p < PATHS; p++)
      $display("tb_top_link: path %0d sent %0d data and %0d other blocks in the window", p,
               u_latency.tx_data_blocks[p], u_latency.tx_other_blocks[p]);
    beats = 0;
    for (int p = 0; p < PATHS; p++) beats += int'(g_path_beats(p)) - beats_start[p];
    capacity = real'(beats) * `TRO_AM_DATA_BEATS / (`TRO_AM_DATA_BEATS + 1) / `TRO_BLOCK_BEATS;
    figure = capacity == 0.0 ? 0.0 : 100.0 * (u_scoreboard.delivered - delivered_start) / capacity;
    $display("top_link: throughput %0.2f%% of payload capacity over %0d cycles (%0d flits, capacity %0.0f, raw BER %0.0e)",
             figure, window, u_scoreboard.delivered - delivered_start, capacity, BER_LOW);
    check(figure * 10.0 >= THROUGHPUT_TARGET_PERMILLE, $sformatf(
          "throughput %0.2f%% below %0.1f%%", figure, THROUGHPUT_TARGET_PERMILLE / 10.0));
    drain("throughput", drained);
  endtask

  function automatic longint g_path_beats(input int p);
    case (p)
      0: return g_path[0].u_down.beats;
      1: return g_path[1].u_down.beats;
      2: return g_path[2].u_down.beats;
      3: return g_path[3].u_down.beats;
      4: return g_path[4].u_down.beats;
      5: return g_path[5].u_down.beats;
      6: return g_path[6].u_down.beats;
      default: return g_path[7].u_down.beats;
    endcase
  endfunction

  // Random layout, noise, skew, gaps, backpressure and losses
  task automatic test_random();
    bit up;
    bit drained;
    int bundles;
    int next_path;
    int size;
    clear_layout();
    bundles = 1 + int'($urandom % BUNDLES);
    next_path = 0;
    for (int b = 0; b < bundles; b++) begin
      size = 1 + int'($urandom % 2);
      if (next_path + size > PATHS) size = PATHS - next_path;
      for (int i = 0; i < size; i++) add_path(next_path + i, b, i);
      next_path += size;
    end
    route_over_bundles();
    set_all_lines($urandom_range(1) == 1 ? BER_LOW : 0.0, 900 + int'($urandom % 101), 1000);
    for (int p = 0; p < PATHS; p++) ready_down[p] = 600 + int'($urandom % 401);
    line_serial++;
    set_all_skews(`TRO_DESKEW_MAX);
    $display("tb_top_link: random layout of %0d bundles on %0d paths", bundles, next_path);
    start("bring-up", up);
    if (!up) return;
    set_traffic(1'b1, int'($urandom % 6), int'($urandom % 1001));
    for (int round = 0; round < 4; round++) begin
      run_cycles(1000);
      for (int b = 0; b < bundles; b++) begin
        `ON_PARTNER(b, request_loss(LOSS_DATA, ANY, ANY, ANY, ANY, int'($urandom % 2)))
        `ON_PARTNER(b, request_rx_loss(RX_LOSS_DATA, ANY, ANY, ANY, ANY))
      end
    end
    wait_losses_applied(4000, "random");
    run_cycles(1000);
    drain("random", drained);
  endtask

  // Test groups: soft path, health and power, registers and control, closure
  `include "top_link_soft.svh"
  `include "top_link_power.svh"
  `include "top_link_control.svh"
  `include "top_link_closure.svh"
  `include "top_link_random.svh"
  `include "top_link_release.svh"

  function automatic int group_of(input int seed);
    if (seed >= SEED_SOFT && seed < SEED_POWER) return SEED_SOFT;
    if (seed >= SEED_POWER && seed < SEED_CONTROL) return SEED_POWER;
    if (seed >= SEED_CONTROL && seed < SEED_CLOSURE) return SEED_CONTROL;
    if (seed >= SEED_CLOSURE && seed < SEED_GROUPS_END) return SEED_CLOSURE;
    if (seed >= SEED_RELEASE && seed < SEED_RELEASE_END) return SEED_RELEASE;
    if (seed >= SEED_MIXED) return SEED_MIXED;
    return 0;
  endfunction

  initial begin : main
    bit up;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    test = seed_value < TEST_RANDOM ? seed_value : TEST_RANDOM;
    if (group_of(seed_value) != 0) test = group_of(seed_value);
    case (test)
      SEED_SOFT: test_name = soft_test_name(seed_value - SEED_SOFT);
      SEED_POWER: test_name = power_test_name(seed_value - SEED_POWER);
      SEED_CONTROL: test_name = control_test_name(seed_value - SEED_CONTROL);
      SEED_CLOSURE: test_name = closure_test_name(seed_value - SEED_CLOSURE);
      SEED_RELEASE: test_name = release_test_name(seed_value - SEED_RELEASE);
      SEED_MIXED: test_name = "random_mixed";
      TEST_SMOKE: test_name = "smoke";
      TEST_EIGHT_PATHS: test_name = "eight_paths";
      TEST_LATENCY: test_name = "latency";
      TEST_LOSS: test_name = "loss";
      TEST_SHORT_BUNDLES: test_name = "short_bundles";
      TEST_LOST_ACK: test_name = "lost_ack";
      TEST_WRAP_TAIL: test_name = "wrap_tail";
      TEST_DUPLICATES: test_name = "duplicates";
      TEST_CREDITS: test_name = "credits";
      TEST_RESET: test_name = "reset";
      TEST_RESTART: test_name = "restart";
      TEST_THROUGHPUT: test_name = "throughput";
      default: test_name = "random";
    endcase
    $display("tb_top_link: seed %0d runs test %s", seed_value, test_name);

    rst_n = 1'b0;
    dut_rst_n = 1'b0;
    for (int p = 0; p < PATHS; p++) begin
      power_delay[p]  = 4 + int'($urandom % 37);
      power_dead[p]   = 1'b0;
      slip_request[p] = 1'b0;
    end
    for (int b = 0; b < BUNDLES; b++) pt_credit_stall[b] = 1'b0;
    clear_layout();
    partners_from_layout();
    for (int s = 0; s < BUNDLES; s++) u_scoreboard.receiver_of_source[s] = -1;

    case (test)
      TEST_SMOKE: test_smoke();
      TEST_EIGHT_PATHS: test_eight_paths();
      TEST_LATENCY: test_latency();
      TEST_LOSS: test_loss();
      TEST_SHORT_BUNDLES: test_short_bundles();
      TEST_LOST_ACK: test_lost_ack();
      TEST_WRAP_TAIL: test_wrap_tail();
      TEST_DUPLICATES: test_duplicates();
      TEST_CREDITS: test_credits();
      TEST_RESET: test_reset();
      TEST_RESTART: test_restart();
      TEST_THROUGHPUT: test_throughput();
      SEED_SOFT: soft_test(seed_value - SEED_SOFT);
      SEED_POWER: power_test(seed_value - SEED_POWER);
      SEED_CONTROL: control_test(seed_value - SEED_CONTROL);
      SEED_CLOSURE: closure_test(seed_value - SEED_CLOSURE);
      SEED_RELEASE: release_test(seed_value - SEED_RELEASE);
      SEED_MIXED: test_mixed();
      default: test_random();
    endcase
    final_checks();
    finish_test();
  end

endmodule

`include "tro_defs.vh"
`include "tro_csr_map.vh"

// Counters and interrupts of the register block. Every counter adds its
// events each cycle and saturates, and a write loads the written value plus
// the events of its cycle. The interrupt bits latch their events until a one
// is written to IRQ_STATUS, a set winning over a clear of the same cycle, and
// irq follows the enabled bits a cycle later.
module tro_csr_counters #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // Registered request and commit. Each group module reads only its own
    // selects and offsets.
    input wire                       access,
    input wire                       access_write,
    input wire                       access_aligned,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`TRO_APB_ADDR_W-3:0] access_index,
    input wire [`TRO_CSR_GROUPS-1:0] access_select,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`TRO_APB_DATA_W-1:0] access_data,
    input wire                       commit,

    // Read of the first access cycle
    output reg                       read_mapped,
    output reg [`TRO_APB_DATA_W-1:0] read_value,

    // Path counter events. CRC errors and stored flits come as counts of up
    // to two, one from the path's flit check and one from the soft decoders'.
    input wire [PATHS-1:0] ev_verdict,
    input wire [PATHS*`TRO_CORRECTED_W-1:0] ev_corrected,
    input wire [PATHS-1:0] ev_escalate,
    input wire [PATHS-1:0] ev_overflow,
    input wire [PATHS-1:0] ev_soft_ok,
    input wire [PATHS-1:0] ev_soft_fail,
    input wire [PATHS*2-1:0] ev_crc_error,
    input wire [PATHS-1:0] ev_nak_sent,
    input wire [PATHS-1:0] ev_nak_received,
    input wire [PATHS-1:0] ev_replay,
    input wire [PATHS-1:0] ev_timeout,
    input wire [PATHS-1:0] ev_down,
    input wire [PATHS-1:0] ev_mismatch,
    input wire [PATHS-1:0] ev_power_timeout,
    input wire [PATHS*2-1:0] ev_flit_rx,
    input wire [PATHS-1:0] ev_flit_tx,

    // Receive adapter events
    input wire [PATHS-1:0] ev_deskew_error,
    input wire [PATHS-1:0] ev_lock_loss,

    // Escalation requests refused in the cycle
    input wire [3:0] ev_esc_refused,

    // Bundle counter events, each a count of events in the cycle
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_duplicate,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_over_credit,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_unrouted,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_timeout_discard,
    input wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_init_discard,

    // A bundle that starts requesting again has timed out
    input wire [BUNDLES-1:0] bundle_requesting,

    output wire irq
);

  localparam DATA_W = `TRO_APB_DATA_W;
  localparam IRQ_W = `TRO_CSR_IRQ_W;
  localparam GLOBAL_SPAN_W = `TRO_CSR_GLOBAL_SPAN_W;
  localparam PATH_CNT_SPAN_W = `TRO_CSR_PATH_CNT_SPAN_W;
  localparam BUNDLE_CNT_SPAN_W = `TRO_CSR_BUNDLE_CNT_SPAN_W;
  localparam RX_CNT_SPAN_W = `TRO_CSR_RX_CNT_SPAN_W;

  // Counter blocks: path p owns 16 words, bundle b 8 and the receive
  // adapter of path p 2
  localparam PATH_CNT_STRIDE = 16;
  localparam PATH_CNT_COUNT = 15;
  localparam BUNDLE_CNT_STRIDE = 8;
  localparam BUNDLE_CNT_COUNT = 5;
  localparam RX_CNT_STRIDE = 2;
  localparam RX_CNT_COUNT = 2;
  localparam PATH_COUNTERS = PATHS * PATH_CNT_COUNT;
  localparam BUNDLE_COUNTERS = BUNDLES * BUNDLE_CNT_COUNT;
  localparam RX_COUNTERS = PATHS * RX_CNT_COUNT;
  localparam STEP_W = `TRO_CORRECTED_W;
  localparam AMOUNT_W = `TRO_EVENT_AMOUNT_W;
  localparam SMALL_STEP_W = 4;
  localparam WRITE_COPIES = 3;

  // Path counter numbers
  localparam CNT_CORRECTED = 0;
  localparam CNT_ESCALATED = 1;
  localparam CNT_OVERFLOW = 2;
  localparam CNT_SOFT_OK = 3;
  localparam CNT_SOFT_FAIL = 4;
  localparam CNT_CRC_ERROR = 5;
  localparam CNT_NAK_SENT = 6;
  localparam CNT_NAK_RECEIVED = 7;
  localparam CNT_REPLAY = 8;
  localparam CNT_TIMEOUT = 9;
  localparam CNT_DOWN = 10;
  localparam CNT_MISMATCH = 11;
  localparam CNT_POWER_TIMEOUT = 12;
  localparam CNT_FLIT_RX = 13;
  localparam CNT_FLIT_TX = 14;

  // Bundle counter numbers
  localparam CNT_DUPLICATE = 0;
  localparam CNT_OVER_CREDIT = 1;
  localparam CNT_UNROUTED = 2;
  localparam CNT_TIMEOUT_DISCARD = 3;
  localparam CNT_INIT_DISCARD = 4;

  // Receive adapter counter numbers
  localparam CNT_DESKEW_ERROR = 0;
  localparam CNT_LOCK_LOSS = 1;

  // Interrupt bits
  localparam IRQ_OVER_CREDIT = 0;
  localparam IRQ_UNROUTED = 1;
  localparam IRQ_BUNDLE_TIMEOUT = 2;
  localparam IRQ_PATH_DOWN = 3;
  localparam IRQ_MISMATCH = 4;
  localparam IRQ_POWER_TIMEOUT = 5;
  localparam IRQ_INIT_DISCARD = 6;
  localparam IRQ_SATURATED = 7;

  // Word offsets within the groups
  wire [GLOBAL_SPAN_W-1:0] global_offset = access_index[GLOBAL_SPAN_W-1:0];
  wire [PATH_CNT_SPAN_W-1:0] path_cnt_slot = access_index[PATH_CNT_SPAN_W-1:0];
  wire [BUNDLE_CNT_SPAN_W-1:0] bundle_cnt_slot = access_index[BUNDLE_CNT_SPAN_W-1:0];
  wire [RX_CNT_SPAN_W-1:0] rx_cnt_slot = access_index[RX_CNT_SPAN_W-1:0];

  wire select_global = access_select[`TRO_CSR_GLOBAL];
  wire select_path_cnt = access_select[`TRO_CSR_PATH_CNT];
  wire select_bundle_cnt = access_select[`TRO_CSR_BUNDLE_CNT];
  wire select_rx_cnt = access_select[`TRO_CSR_RX_CNT];

  // A counter write is decoded in the first access cycle and registered,
  // which keeps the decode off the path through the counter adder. Counter
  // words never refuse a write, so the aligned check is the whole answer.
  wire counter_write = access && access_write && access_aligned;

  // Counter steps, path p counter i at p * PATH_CNT_COUNT + i
  wire [PATH_COUNTERS*STEP_W-1:0] path_steps;
  wire [BUNDLE_COUNTERS*AMOUNT_W-1:0] bundle_steps;
  wire [RX_COUNTERS*SMALL_STEP_W-1:0] rx_steps;

  genvar path;
  genvar bundle;
  genvar counter;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_path_steps
      for (counter = 0; counter < PATH_CNT_COUNT; counter = counter + 1) begin : g_counter
        reg [STEP_W-1:0] step;
        always @(*) begin
          step = {STEP_W{1'b0}};
          case (counter)
            CNT_CORRECTED: step = ev_verdict[path] ? ev_corrected[path*STEP_W+:STEP_W] : step;
            CNT_ESCALATED: step[0] = ev_escalate[path];
            CNT_OVERFLOW: step[0] = ev_overflow[path];
            CNT_SOFT_OK: step[0] = ev_soft_ok[path];
            CNT_SOFT_FAIL: step[0] = ev_soft_fail[path];
            CNT_CRC_ERROR: step[1:0] = ev_crc_error[path*2+:2];
            CNT_NAK_SENT: step[0] = ev_nak_sent[path];
            CNT_NAK_RECEIVED: step[0] = ev_nak_received[path];
            CNT_REPLAY: step[0] = ev_replay[path];
            CNT_TIMEOUT: step[0] = ev_timeout[path];
            CNT_DOWN: step[0] = ev_down[path];
            CNT_MISMATCH: step[0] = ev_mismatch[path];
            CNT_POWER_TIMEOUT: step[0] = ev_power_timeout[path];
            CNT_FLIT_RX: step[1:0] = ev_flit_rx[path*2+:2];
            CNT_FLIT_TX: step[0] = ev_flit_tx[path];
            default: step = {STEP_W{1'b0}};
          endcase
        end

        assign path_steps[(path*PATH_CNT_COUNT+counter)*STEP_W+:STEP_W] = step;
      end

      assign rx_steps[(path*RX_CNT_COUNT+CNT_DESKEW_ERROR)*SMALL_STEP_W+:SMALL_STEP_W] = {
        {(SMALL_STEP_W - 1) {1'b0}}, ev_deskew_error[path]
      };
      assign rx_steps[(path*RX_CNT_COUNT+CNT_LOCK_LOSS)*SMALL_STEP_W+:SMALL_STEP_W] = {
        {(SMALL_STEP_W - 1) {1'b0}}, ev_lock_loss[path]
      };
    end

    for (bundle = 0; bundle < BUNDLES; bundle = bundle + 1) begin : g_bundle_steps
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_DUPLICATE)*AMOUNT_W+:AMOUNT_W] =
          ev_duplicate[bundle*AMOUNT_W+:AMOUNT_W];
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_OVER_CREDIT)*AMOUNT_W+:AMOUNT_W] =
          ev_over_credit[bundle*AMOUNT_W+:AMOUNT_W];
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_UNROUTED)*AMOUNT_W+:AMOUNT_W] =
          ev_unrouted[bundle*AMOUNT_W+:AMOUNT_W];
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_TIMEOUT_DISCARD)*AMOUNT_W+:AMOUNT_W] =
          ev_timeout_discard[bundle*AMOUNT_W+:AMOUNT_W];
      assign bundle_steps[(bundle*BUNDLE_CNT_COUNT+CNT_INIT_DISCARD)*AMOUNT_W+:AMOUNT_W] =
          ev_init_discard[bundle*AMOUNT_W+:AMOUNT_W];
    end
  endgenerate

  // Counter blocks
  wire path_mapped;
  wire [DATA_W-1:0] path_value;
  wire path_reached;
  wire bundle_mapped;
  wire [DATA_W-1:0] bundle_value;
  wire bundle_reached;
  wire rx_mapped;
  wire [DATA_W-1:0] rx_value;
  wire rx_reached;

  tro_csr_counter_block #(
      .GROUPS(PATHS),
      .STRIDE(PATH_CNT_STRIDE),
      .COUNT(PATH_CNT_COUNT),
      .SPAN_W(PATH_CNT_SPAN_W),
      .STEP_W(STEP_W),
      .WRITE_COPIES(WRITE_COPIES)
  ) u_path_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (counter_write && select_path_cnt),
      .slot       (path_cnt_slot),
      .write_value(access_data),
      .steps      (path_steps),
      .read_mapped(path_mapped),
      .read_value (path_value),
      .reached    (path_reached)
  );

  tro_csr_counter_block #(
      .GROUPS(BUNDLES),
      .STRIDE(BUNDLE_CNT_STRIDE),
      .COUNT(BUNDLE_CNT_COUNT),
      .SPAN_W(BUNDLE_CNT_SPAN_W),
      .STEP_W(AMOUNT_W),
      .WRITE_COPIES(WRITE_COPIES)
  ) u_bundle_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (counter_write && select_bundle_cnt),
      .slot       (bundle_cnt_slot),
      .write_value(access_data),
      .steps      (bundle_steps),
      .read_mapped(bundle_mapped),
      .read_value (bundle_value),
      .reached    (bundle_reached)
  );

  tro_csr_counter_block #(
      .GROUPS(PATHS),
      .STRIDE(RX_CNT_STRIDE),
      .COUNT(RX_CNT_COUNT),
      .SPAN_W(RX_CNT_SPAN_W),
      .STEP_W(SMALL_STEP_W),
      .WRITE_COPIES(WRITE_COPIES)
  ) u_rx_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (counter_write && select_rx_cnt),
      .slot       (rx_cnt_slot),
      .write_value(access_data),
      .steps      (rx_steps),
      .read_mapped(rx_mapped),
      .read_value (rx_value),
      .reached    (rx_reached)
  );

  // Escalation refusals of all paths. The write select is copied as in the
  // counter blocks.
  wire esc_write = counter_write && select_global && global_offset == `TRO_CSR_ESC_REFUSED_WORD;

  (* keep *) reg [WRITE_COPIES-1:0] esc_write_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      esc_write_reg <= {WRITE_COPIES{1'b0}};
    end else begin
      esc_write_reg <= {WRITE_COPIES{esc_write}};
    end
  end

  wire [DATA_W-1:0] esc_refused_count;
  wire esc_refused_reached;

  // The refusal count takes the bundle counters' step width, which keeps the
  // carry into the high part short
  tro_csr_counter #(
      .STEP_W      (AMOUNT_W),
      .WRITE_COPIES(WRITE_COPIES)
  ) u_esc_refused (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       ({{(AMOUNT_W - SMALL_STEP_W) {1'b0}}, ev_esc_refused}),
      .write      (esc_write_reg),
      .write_value(access_data),
      .count      (esc_refused_count),
      .reached    (esc_refused_reached)
  );

  // Interrupt events. Only a bundle timeout makes a running bundle request
  // initialization again, so the rise of requesting marks a timeout also when
  // it had no flit to discard.
  reg [BUNDLES-1:0] requesting_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      requesting_reg <= {BUNDLES{1'b1}};
    end else begin
      requesting_reg <= bundle_requesting;
    end
  end

  wire [IRQ_W-1:0] irq_set;
  assign irq_set[IRQ_OVER_CREDIT] = |ev_over_credit;
  assign irq_set[IRQ_UNROUTED] = |ev_unrouted;
  assign irq_set[IRQ_BUNDLE_TIMEOUT] = |ev_timeout_discard || |(bundle_requesting & ~requesting_reg);
  assign irq_set[IRQ_PATH_DOWN] = |ev_down;
  assign irq_set[IRQ_MISMATCH] = |ev_mismatch;
  assign irq_set[IRQ_POWER_TIMEOUT] = |ev_power_timeout;
  assign irq_set[IRQ_INIT_DISCARD] = |ev_init_discard;
  assign irq_set[IRQ_SATURATED] = path_reached || bundle_reached || rx_reached ||
      esc_refused_reached;

  // Interrupt registers
  reg [IRQ_W-1:0] irq_raw_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;

  wire commit_global = commit && select_global;
  wire [IRQ_W-1:0] irq_clear = (commit_global && global_offset == `TRO_CSR_IRQ_STATUS_WORD) ?
      access_data[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_raw_next = (irq_raw_reg & ~irq_clear) | irq_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_raw_reg    <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_raw_reg <= irq_raw_next;
      irq_reg     <= |(irq_raw_reg & irq_enable_reg);
      if (commit_global && global_offset == `TRO_CSR_IRQ_ENABLE_WORD) begin
        irq_enable_reg <= access_data[IRQ_W-1:0];
      end
    end
  end

  assign irq = rst_n && irq_reg;

  // Read of the first access cycle
  always @(*) begin
    read_mapped = 1'b0;
    read_value  = {DATA_W{1'b0}};
    if (select_path_cnt) begin
      read_mapped = path_mapped;
      read_value  = path_value;
    end
    if (select_bundle_cnt) begin
      read_mapped = bundle_mapped;
      read_value  = bundle_value;
    end
    if (select_rx_cnt) begin
      read_mapped = rx_mapped;
      read_value  = rx_value;
    end
    if (select_global) begin
      case (global_offset)
        `TRO_CSR_IRQ_RAW_WORD: begin
          read_mapped = 1'b1;
          read_value[IRQ_W-1:0] = irq_raw_reg;
        end
        `TRO_CSR_IRQ_ENABLE_WORD: begin
          read_mapped = 1'b1;
          read_value[IRQ_W-1:0] = irq_enable_reg;
        end
        `TRO_CSR_IRQ_STATUS_WORD: begin
          read_mapped = 1'b1;
          read_value[IRQ_W-1:0] = irq_raw_reg & irq_enable_reg;
        end
        `TRO_CSR_ESC_REFUSED_WORD: begin
          read_mapped = 1'b1;
          read_value  = esc_refused_count;
        end
        default: begin
          read_mapped = 1'b0;
        end
      endcase
    end
  end

endmodule

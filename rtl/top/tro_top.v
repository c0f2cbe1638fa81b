`include "tro_defs.vh"

// Troilite-LL top: eight path slices around the shared units. Besides the
// port-by-name joins, the top routes what crosses between paths: ACK records
// to the replay buffer of the path they describe, data-entry events to the
// owner path, receive windows to the transmitters of the bundle, and replay
// reads over the replay data bus. Credits reach the switch one cycle late,
// next to the path manager's registered qualification.
module tro_top #(
    parameter PATHS          = `TRO_PATHS,
    parameter BUNDLES        = `TRO_BUNDLES,
    parameter STORE_SLOTS    = `TRO_STORE_SLOTS,
    parameter REORDER_WINDOW = `TRO_BSN_WINDOW,
    parameter REPLAY_ENTRIES = `TRO_REPLAY_ENTRIES,
    parameter ESC_ENTRIES    = `TRO_ESC_ENTRIES,
    parameter SOFT_DECODERS  = `TRO_SOFT_DECODERS
) (
    input wire clk,
    input wire rst_n,

    // PHY receive, one beat per path
    input wire [                PATHS-1:0] s_rx_valid,
    input wire [    PATHS*`TRO_BEAT_W-1:0] s_rx_data,
    input wire [PATHS*`TRO_BEAT_REL_W-1:0] s_rx_rel,

    // PHY transmit
    output wire [            PATHS-1:0] m_tx_valid,
    input  wire [            PATHS-1:0] m_tx_ready,
    output wire [PATHS*`TRO_BEAT_W-1:0] m_tx_data,

    // PHY power handshake
    output wire [PATHS-1:0] phy_pwr_req,
    input  wire [PATHS-1:0] phy_pwr_ack,

    // Registers
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`TRO_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`TRO_APB_DATA_W-1:0] s_apb_pwdata,
    output wire [`TRO_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    output wire irq
);


  localparam WRITERS = PATHS + 1;
  localparam SOFT_WRITER = PATHS;

  genvar gp;
  genvar gd;

  // Configuration
  wire [PATHS-1:0] cfg_path_enable;
  wire [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle;
  wire [PATHS*`TRO_POSITION_W-1:0] cfg_path_position;
  wire [BUNDLES-1:0] cfg_leader;
  wire [`TRO_NODES*(`TRO_BUNDLE_ID_W+1)-1:0] cfg_route;
  wire [BUNDLES*`TRO_VCS*`TRO_SLOT_ID_W-1:0] cfg_reserve;
  wire [3:0] cfg_health_shift;
  wire [7:0] cfg_escalate_weight;
  wire [7:0] cfg_nak_weight;
  wire [7:0] cfg_timeout_weight;
  wire [15:0] cfg_degrade_threshold;
  wire [15:0] cfg_recover_threshold;
  wire [15:0] cfg_down_threshold;
  wire [3:0] cfg_down_timeouts;
  wire [19:0] cfg_health_hold;
  wire [7:0] cfg_low_load;
  wire [7:0] cfg_high_load;
  wire [7:0] cfg_park_hold;
  wire [19:0] cfg_drain_limit;
  wire [`TRO_SLOT_ID_W:0] cfg_backlog_limit;
  wire [`TRO_WEIGHT_W-1:0] cfg_weight_active;
  wire [`TRO_WEIGHT_W-1:0] cfg_weight_degraded;
  wire [15:0] cfg_timer_limit;
  wire [23:0] cfg_bundle_timeout;
  wire [19:0] cfg_power_timeout;
  wire [19:0] cfg_wake_timeout;
  wire [19:0] cfg_holdoff;
  wire [9:0] cfg_silence_limit;

  // Path control from the path manager
  wire [PATHS*`TRO_PSTATE_W-1:0] path_state;
  wire [PATHS*`TRO_WEIGHT_W-1:0] path_weight;
  wire [PATHS-1:0] path_usable;
  wire [PATHS-1:0] path_standby;
  wire [PATHS-1:0] path_restart;
  wire [PATHS-1:0] path_down;
  wire [PATHS-1:0] tx_enable;
  wire [PATHS-1:0] tx_epoch;
  wire [PATHS-1:0] rx_enable;
  wire [PATHS-1:0] rx_epoch;
  wire [PATHS-1:0] credit_take;
  wire [PATHS-1:0] credit_load;
  wire [PATHS*`TRO_LINK_STATE_W-1:0] ls_word_tx;
  wire [PATHS*`TRO_POSITIONS-1:0] rx_health_tx;
  wire [PATHS*`TRO_SLOT_W-1:0] ctl_info_tx;
  wire [PATHS*`TRO_TX_STATE_W-1:0] tx_state;
  wire [PATHS*`TRO_TX_STATE_W-1:0] partner_tx_state;
  wire [PATHS-1:0] park;
  wire [PATHS-1:0] partner_park;
  wire [PATHS-1:0] own_degraded;
  wire [PATHS-1:0] partner_degraded;
  wire [PATHS*`TRO_HEALTH_W-1:0] health;
  wire [BUNDLES-1:0] bundle_usable;
  wire [BUNDLES*`TRO_POSITIONS-1:0] bundle_usable_positions;
  wire [BUNDLES*`TRO_POSITIONS-1:0] bundle_parked;
  wire [BUNDLES-1:0] bundle_requesting;
  wire [BUNDLES-1:0] bundle_answering;
  wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] bundle_load;
  wire [BUNDLES-1:0] bundle_running;
  wire [BUNDLES-1:0] bundle_init;
  wire [BUNDLES-1:0] bundle_flush;
  wire [PATHS-1:0] ev_power_timeout;
  wire [PATHS-1:0] ev_mismatch;
  wire [PATHS-1:0] ev_down;

  // Slice clocks, stopped while a path is parked. Every slice output read
  // by the ungated logic is low by the time the manager stops the clock.
  wire [PATHS-1:0] slice_clock_enable;

  // Receive status and piggybacked fields from the slices
  wire [PATHS-1:0] lock;
  wire [PATHS*`TRO_LANES-1:0] lane_lock;
  wire [PATHS-1:0] lock_lost;
  wire [PATHS-1:0] deskew_error;
  wire [PATHS-1:0] verdict_valid;
  wire [PATHS*`TRO_CORRECTED_W-1:0] verdict_corrected;
  wire [PATHS-1:0] verdict_escalate;
  wire [PATHS*`TRO_POSITIONS-1:0] ack_valid;
  wire [PATHS*`TRO_POSITIONS*`TRO_REC_W-1:0] ack_rec;
  wire [PATHS*`TRO_VCS-1:0] credit_valid;
  wire [PATHS*`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count_rx;
  wire [PATHS-1:0] ls_valid;
  wire [PATHS*`TRO_LINK_STATE_W-1:0] ls_word_rx;
  wire [PATHS-1:0] rx_health_valid;
  wire [PATHS*`TRO_POSITIONS-1:0] rx_health_rx;
  wire [PATHS-1:0] ctl_valid;
  wire [PATHS*`TRO_SLOT_W-1:0] ctl_info_rx;
  wire [PATHS*`TRO_POSITIONS-1:0] ctl_rec_valid;
  wire [PATHS*`TRO_WIN_W-1:0] window;

  // Escalation copies
  wire [PATHS-1:0] esc_req;
  wire [PATHS*`TRO_ESC_TAG_W-1:0] esc_tag;
  wire [PATHS-1:0] esc_grant;
  wire [PATHS-1:0] esc_refuse;
  wire [PATHS-1:0] esc_valid;
  wire [PATHS-1:0] esc_ready;
  wire [PATHS*`TRO_BEAT_IDX_W-1:0] esc_beat;
  wire [PATHS*`TRO_HOLD_W-1:0] esc_data;
  wire [PATHS-1:0] esc_abort;
  wire [PATHS-1:0] esc_drop_valid;

  // Soft decoding
  wire [SOFT_DECODERS-1:0] load_valid;
  wire [SOFT_DECODERS-1:0] load_ready;
  wire [`TRO_BEAT_IDX_W-1:0] load_beat;
  wire [`TRO_HOLD_W-1:0] load_data;
  wire [`TRO_SOFT_TAG_W-1:0] load_tag;
  wire [SOFT_DECODERS-1:0] out_valid;
  wire [SOFT_DECODERS-1:0] out_ready;
  wire [SOFT_DECODERS*`TRO_BEAT_IDX_W-1:0] out_beat;
  wire [SOFT_DECODERS*`TRO_FRAME_BEAT_W-1:0] out_data;
  wire [SOFT_DECODERS*`TRO_SOFT_TAG_W-1:0] out_tag;
  wire [SOFT_DECODERS-1:0] out_ok;
  wire [PATHS-1:0] soft_event_valid;
  wire [`TRO_SOFT_EVENT_W-1:0] soft_event;
  wire [PATHS-1:0] soft_crc_error;
  wire [PATHS-1:0] soft_flit_rx;
  wire [PATHS-1:0] soft_ok;
  wire [PATHS-1:0] soft_fail;
  wire [PATHS-1:0] soft_idle_discard;

  // Queue and decoder status. The refusals reach the path counters through
  // the drop pulses, and the register block counts them from the queue.
  /* verilator lint_off UNUSEDSIGNAL */
  wire esc_refuse_any;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] esc_occupancy;
  wire [3:0] esc_refuse_count;
  wire [SOFT_DECODERS*4-1:0] out_half_iterations;
  wire [SOFT_DECODERS-1:0] soft_busy;
  wire [SOFT_DECODERS-1:0] soft_status_busy;

  // Flit store writers (the paths, then the soft flit check) and readers
  wire [WRITERS-1:0] wr_req;
  wire [WRITERS-1:0] wr_grant;
  wire [`TRO_SLOT_ID_W-1:0] wr_slot;
  wire [WRITERS-1:0] wr_valid;
  wire [WRITERS*`TRO_BEAT_W-1:0] wr_data;
  wire [WRITERS-1:0] commit_valid;
  wire [WRITERS-1:0] commit_keep;
  wire [WRITERS*`TRO_SLOT_ID_W-1:0] commit_slot;
  wire [WRITERS*`TRO_COMMIT_W-1:0] commit_desc;
  wire [WRITERS-1:0] commit_done;
  wire [`TRO_OUTCOME_W-1:0] commit_outcome;
  wire [PATHS-1:0] rd_req;
  wire [PATHS*`TRO_SLOT_ID_W-1:0] rd_slot;
  wire [PATHS-1:0] rd_grant;
  wire [PATHS-1:0] rd_valid;
  wire [PATHS*`TRO_BEAT_W-1:0] rd_data;
  wire rel_valid;
  wire rel_ready;
  wire [`TRO_RELEASE_W-1:0] rel;
  wire [BUNDLES*`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count_tx;
  wire [BUNDLES-1:0] credit_cleared;
  wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_duplicate;
  wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_over_credit;
  wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_unrouted;
  wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_timeout_discard;
  wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] ev_init_discard;
  wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] store_timeout_discard;
  wire [BUNDLES*`TRO_EVENT_AMOUNT_W-1:0] store_init_discard;

  // Switch and multipath scheduler
  wire grant_valid;
  wire grant_ready;
  wire [`TRO_DESC_W-1:0] grant_desc;
  wire [BUNDLES-1:0] out_room;
  wire [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] backlog;
  wire [BUNDLES*`TRO_VCS*(`TRO_SLOT_ID_W+1)-1:0] flow_backlog;
  wire [PATHS-1:0] wake_req;
  wire [PATHS-1:0] desc_valid;
  wire [PATHS-1:0] desc_ready;
  wire [`TRO_DESC_W-1:0] desc;
  wire [PATHS-1:0] replay_valid;
  wire [PATHS-1:0] replay_ready;
  wire [`TRO_REF_W-1:0] replay_ref;
  wire [`TRO_DESC_W-1:0] replay_desc;

  // Replay buffers
  wire [PATHS-1:0] replay_req;
  wire [PATHS*`TRO_REF_W-1:0] replay_req_ref;
  wire [PATHS*`TRO_DESC_W-1:0] replay_req_desc;
  wire [PATHS-1:0] replay_grant;
  wire [PATHS-1:0] free_valid;
  wire [PATHS*`TRO_DESC_W-1:0] free_desc;
  wire [PATHS-1:0] entry_ack_valid;
  wire [PATHS*`TRO_REF_W-1:0] entry_ack_ref;
  wire [PATHS-1:0] entry_mark_valid;
  wire [PATHS*`TRO_REF_W-1:0] entry_mark_ref;
  wire [PATHS-1:0] room_new;
  wire [PATHS-1:0] room_replay;
  wire [PATHS-1:0] window_empty;
  wire [PATHS-1:0] entries_free;
  wire [PATHS*3-1:0] pending_count;

  // Replay data bus
  wire [PATHS-1:0] rbus_req;
  wire [PATHS*`TRO_REF_W-1:0] rbus_ref;
  wire [PATHS-1:0] rbus_grant;
  wire [PATHS-1:0] rbus_valid;
  wire [PATHS*`TRO_BEAT_W-1:0] rbus_data;
  wire [PATHS-1:0] buffer_rd_req;
  wire [PATHS*`TRO_REPLAY_ID_W-1:0] buffer_rd_entry;
  wire [PATHS-1:0] buffer_rd_grant;
  wire [PATHS-1:0] buffer_rd_valid;
  wire [PATHS*`TRO_BEAT_W-1:0] buffer_rd_data;

  // Path events for the registers
  wire [PATHS-1:0] stat_crc_error;
  wire [PATHS-1:0] stat_nak_sent;
  wire [PATHS-1:0] stat_nak_received;
  wire [PATHS-1:0] stat_flit_rx;
  wire [PATHS-1:0] stat_flit_tx;
  wire [PATHS-1:0] stat_timeout;
  wire [PATHS-1:0] stat_replay;
  wire [PATHS-1:0] stat_idle_discard;
  wire [PATHS*(`TRO_REPLAY_ID_W+1)-1:0] stat_flush_freed;
  wire [PATHS*(`TRO_REPLAY_ID_W+1)-1:0] stat_data_used;
  wire [PATHS*`TRO_PSN_W-1:0] stat_psn_open;

  // Credits wait one cycle for their qualification
  reg [PATHS*`TRO_VCS-1:0] credit_valid_reg;
  reg [PATHS*`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_reg <= {(PATHS * `TRO_VCS) {1'b0}};
    end else begin
      credit_valid_reg <= credit_valid;
    end
  end

  always @(posedge clk) begin
    credit_count_reg <= credit_count_rx;
  end

  wire [PATHS*`TRO_VCS-1:0] switch_credit_valid;
  generate
    for (gp = 0; gp < PATHS; gp = gp + 1) begin : credit_gate
      assign switch_credit_valid[gp*`TRO_VCS+:`TRO_VCS] =
                credit_valid_reg[gp*`TRO_VCS+:`TRO_VCS]
                & {`TRO_VCS{credit_take[gp] || credit_load[gp]}};
    end
  endgenerate

  // The multipath scheduler drops the grants it holds for a bundle on
  // either pulse
  wire [BUNDLES-1:0] bundle_drop = bundle_init | bundle_flush;

  // No new flit is granted for an output bundle that is requesting or
  // answering, so its paths send only control flits during the exchange. A
  // partner still requesting would discard such a flit and acknowledge it.
  // Running is registered to keep link receive's late answer end off the
  // switch, and the pulses cover the cycle before the register falls.
  reg  [BUNDLES-1:0] out_running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_running_reg <= {BUNDLES{1'b0}};
    end else begin
      out_running_reg <= bundle_running;
    end
  end

  wire [BUNDLES-1:0] switch_room = out_room & out_running_reg & ~bundle_drop;

  // Path slices
  generate
    for (gp = 0; gp < PATHS; gp = gp + 1) begin : slice
      wire [`TRO_BUNDLE_ID_W-1:0] bundle = cfg_path_bundle[gp*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      wire [`TRO_POSITION_W-1:0] position = cfg_path_position[gp*`TRO_POSITION_W+:`TRO_POSITION_W];

      // ACK records of every path of the bundle for this path's position
      reg [`TRO_PATHS-1:0] ack_in_valid;
      reg [`TRO_PATHS*`TRO_REC_W-1:0] ack_in_rec;

      // Data-entry events naming this path
      reg [`TRO_PATHS-1:0] entry_ack_in_valid;
      reg [`TRO_PATHS*`TRO_REF_W-1:0] entry_ack_in_ref;
      reg [`TRO_PATHS-1:0] entry_mark_in_valid;
      reg [`TRO_PATHS*`TRO_REF_W-1:0] entry_mark_in_ref;

      // Windows of the bundle by position
      reg [`TRO_POSITIONS*`TRO_WIN_W-1:0] windows;

      // Bundle membership from registers. The path configuration fans out to
      // every slice, so its compares get a cycle of their own, and a change
      // reaches the records and windows a cycle after it takes effect.
      reg [`TRO_PATHS-1:0] ack_member_reg;
      reg [`TRO_POSITIONS*`TRO_PATHS-1:0] window_member_reg;
      integer member;
      integer slot;
      always @(posedge clk) begin
        if (!rst_n) begin
          ack_member_reg    <= {`TRO_PATHS{1'b0}};
          window_member_reg <= {(`TRO_POSITIONS * `TRO_PATHS) {1'b0}};
        end else begin
          for (member = 0; member < PATHS; member = member + 1) begin
            ack_member_reg[member] <= cfg_path_enable[gp]
                && cfg_path_bundle[member*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == bundle;
            for (slot = 0; slot < `TRO_POSITIONS; slot = slot + 1) begin
              window_member_reg[slot*`TRO_PATHS+member] <= cfg_path_enable[member]
                  && cfg_path_bundle[member*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == bundle
                  && cfg_path_position[member*`TRO_POSITION_W+:`TRO_POSITION_W]
                      == slot[`TRO_POSITION_W-1:0];
            end
          end
        end
      end

      reg [`TRO_POSITIONS-1:0] ack_group;
      reg [`TRO_POSITIONS*`TRO_REC_W-1:0] rec_group;
      integer q;
      integer k;
      always @* begin
        ack_group = {`TRO_POSITIONS{1'b0}};
        rec_group = {(`TRO_POSITIONS * `TRO_REC_W) {1'b0}};
        ack_in_valid = {`TRO_PATHS{1'b0}};
        ack_in_rec = {(`TRO_PATHS * `TRO_REC_W) {1'b0}};
        entry_ack_in_valid = {`TRO_PATHS{1'b0}};
        entry_ack_in_ref = {(`TRO_PATHS * `TRO_REF_W) {1'b0}};
        entry_mark_in_valid = {`TRO_PATHS{1'b0}};
        entry_mark_in_ref = {(`TRO_PATHS * `TRO_REF_W) {1'b0}};
        windows = {(`TRO_POSITIONS * `TRO_WIN_W) {1'b0}};
        for (q = 0; q < PATHS; q = q + 1) begin
          ack_group = ack_valid[q*`TRO_POSITIONS+:`TRO_POSITIONS];
          rec_group = ack_rec[q*`TRO_POSITIONS*`TRO_REC_W+:`TRO_POSITIONS*`TRO_REC_W];
          if (ack_member_reg[q]) begin
            ack_in_valid[q] = ack_group[position];
          end
          ack_in_rec[q*`TRO_REC_W+:`TRO_REC_W] = rec_group[position*`TRO_REC_W+:`TRO_REC_W];
          entry_ack_in_valid[q] = entry_ack_valid[q]
                        && entry_ack_ref[q*`TRO_REF_W+:`TRO_PATH_ID_W] == gp;
          entry_ack_in_ref[q*`TRO_REF_W+:`TRO_REF_W] = entry_ack_ref[q*`TRO_REF_W+:`TRO_REF_W];
          entry_mark_in_valid[q] = entry_mark_valid[q]
                        && entry_mark_ref[q*`TRO_REF_W+:`TRO_PATH_ID_W] == gp;
          entry_mark_in_ref[q*`TRO_REF_W+:`TRO_REF_W] = entry_mark_ref[q*`TRO_REF_W+:`TRO_REF_W];
          for (k = 0; k < `TRO_POSITIONS; k = k + 1) begin
            if (window_member_reg[k*`TRO_PATHS+q]) begin
              windows[k*`TRO_WIN_W+:`TRO_WIN_W] = windows[k*`TRO_WIN_W+:`TRO_WIN_W]
                                | window[q*`TRO_WIN_W+:`TRO_WIN_W];
            end
          end
        end
      end

      // Slice clock, stopped while the path is parked
      wire slice_clk;
      tro_clock_gate slice_gate (
          .clk        (clk),
          .enable     (slice_clock_enable[gp]),
          .test_enable(1'b0),
          .gclk       (slice_clk)
      );

      tro_path #(
          .REPLAY_ENTRIES(REPLAY_ENTRIES)
      ) path (
          .clk(slice_clk),
          .rst_n(rst_n),
          .path_id(gp[`TRO_PATH_ID_W-1:0]),
          .s_rx_valid(s_rx_valid[gp] && phy_pwr_req[gp] && phy_pwr_ack[gp]),
          .s_rx_data(s_rx_data[gp*`TRO_BEAT_W+:`TRO_BEAT_W]),
          .s_rx_rel(s_rx_rel[gp*`TRO_BEAT_REL_W+:`TRO_BEAT_REL_W]),
          .m_tx_valid(m_tx_valid[gp]),
          .m_tx_ready(m_tx_ready[gp]),
          .m_tx_data(m_tx_data[gp*`TRO_BEAT_W+:`TRO_BEAT_W]),
          .cfg_bundle(bundle),
          .cfg_position(position),
          .cfg_timer_limit(cfg_timer_limit),
          .path_restart(path_restart[gp]),
          .path_down(path_down[gp]),
          .tx_enable(tx_enable[gp]),
          .tx_epoch(tx_epoch[gp]),
          .rx_enable(rx_enable[gp]),
          .rx_epoch(rx_epoch[gp]),
          .bundle_running(bundle_running[bundle]),
          .path_flush(bundle_init[bundle] || bundle_flush[bundle]),
          .lock(lock[gp]),
          .lane_lock(lane_lock[gp*`TRO_LANES+:`TRO_LANES]),
          .lock_lost(lock_lost[gp]),
          .deskew_error(deskew_error[gp]),
          .verdict_valid(verdict_valid[gp]),
          .verdict_corrected(verdict_corrected[gp*`TRO_CORRECTED_W+:`TRO_CORRECTED_W]),
          .verdict_escalate(verdict_escalate[gp]),
          .m_esc_req(esc_req[gp]),
          .m_esc_tag(esc_tag[gp*`TRO_ESC_TAG_W+:`TRO_ESC_TAG_W]),
          .m_esc_grant(esc_grant[gp]),
          .m_esc_refuse(esc_refuse[gp]),
          .m_esc_valid(esc_valid[gp]),
          .m_esc_ready(esc_ready[gp]),
          .m_esc_beat(esc_beat[gp*`TRO_BEAT_IDX_W+:`TRO_BEAT_IDX_W]),
          .m_esc_data(esc_data[gp*`TRO_HOLD_W+:`TRO_HOLD_W]),
          .m_esc_abort(esc_abort[gp]),
          .esc_drop_valid(esc_drop_valid[gp]),
          .soft_event_valid(soft_event_valid[gp]),
          .soft_event(soft_event),
          .m_wr_req(wr_req[gp]),
          .m_wr_grant(wr_grant[gp]),
          .m_wr_slot(wr_slot),
          .m_wr_valid(wr_valid[gp]),
          .m_wr_data(wr_data[gp*`TRO_BEAT_W+:`TRO_BEAT_W]),
          .m_commit_valid(commit_valid[gp]),
          .m_commit_keep(commit_keep[gp]),
          .m_commit_slot(commit_slot[gp*`TRO_SLOT_ID_W+:`TRO_SLOT_ID_W]),
          .m_commit_desc(commit_desc[gp*`TRO_COMMIT_W+:`TRO_COMMIT_W]),
          .m_commit_done(commit_done[gp]),
          .m_commit_outcome(commit_outcome),
          .m_rd_req(rd_req[gp]),
          .m_rd_slot(rd_slot[gp*`TRO_SLOT_ID_W+:`TRO_SLOT_ID_W]),
          .m_rd_grant(rd_grant[gp]),
          .m_rd_valid(rd_valid[gp]),
          .m_rd_data(rd_data[gp*`TRO_BEAT_W+:`TRO_BEAT_W]),
          .ack_valid(ack_valid[gp*`TRO_POSITIONS+:`TRO_POSITIONS]),
          .ack_rec(ack_rec[gp*`TRO_POSITIONS*`TRO_REC_W+:`TRO_POSITIONS*`TRO_REC_W]),
          .credit_valid(credit_valid[gp*`TRO_VCS+:`TRO_VCS]),
          .credit_count_rx(credit_count_rx[gp*`TRO_VCS*`TRO_CREDIT_W+:`TRO_VCS*`TRO_CREDIT_W]),
          .ls_valid(ls_valid[gp]),
          .ls_word_rx(ls_word_rx[gp*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W]),
          .rx_health_valid(rx_health_valid[gp]),
          .rx_health_rx(rx_health_rx[gp*`TRO_POSITIONS+:`TRO_POSITIONS]),
          .ctl_valid(ctl_valid[gp]),
          .ctl_info_rx(ctl_info_rx[gp*`TRO_SLOT_W+:`TRO_SLOT_W]),
          .ctl_rec_valid(ctl_rec_valid[gp*`TRO_POSITIONS+:`TRO_POSITIONS]),
          .window(window[gp*`TRO_WIN_W+:`TRO_WIN_W]),
          .s_ack_valid(ack_in_valid),
          .s_ack_rec(ack_in_rec),
          .windows(windows),
          .credit_count_tx(credit_count_tx[bundle*`TRO_VCS*`TRO_CREDIT_W+:`TRO_VCS*`TRO_CREDIT_W]),
          .ls_word_tx(ls_word_tx[gp*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W]),
          .rx_health_tx(rx_health_tx[gp*`TRO_POSITIONS+:`TRO_POSITIONS]),
          .ctl_info_tx(ctl_info_tx[gp*`TRO_SLOT_W+:`TRO_SLOT_W]),
          .s_desc_valid(desc_valid[gp]),
          .s_desc_ready(desc_ready[gp]),
          .s_desc(desc),
          .s_replay_valid(replay_valid[gp]),
          .s_replay_ready(replay_ready[gp]),
          .s_replay_ref(replay_ref),
          .s_replay_desc(replay_desc),
          .m_rbus_req(rbus_req[gp]),
          .m_rbus_ref(rbus_ref[gp*`TRO_REF_W+:`TRO_REF_W]),
          .m_rbus_grant(rbus_grant[gp]),
          .m_rbus_valid(rbus_valid[gp]),
          .m_rbus_data(rbus_data[gp*`TRO_BEAT_W+:`TRO_BEAT_W]),
          .s_rd_req(buffer_rd_req[gp]),
          .s_rd_entry(buffer_rd_entry[gp*`TRO_REPLAY_ID_W+:`TRO_REPLAY_ID_W]),
          .s_rd_grant(buffer_rd_grant[gp]),
          .s_rd_valid(buffer_rd_valid[gp]),
          .s_rd_data(buffer_rd_data[gp*`TRO_BEAT_W+:`TRO_BEAT_W]),
          .m_entry_ack_valid(entry_ack_valid[gp]),
          .m_entry_ack_ref(entry_ack_ref[gp*`TRO_REF_W+:`TRO_REF_W]),
          .s_entry_ack_valid(entry_ack_in_valid),
          .s_entry_ack_ref(entry_ack_in_ref),
          .m_entry_mark_valid(entry_mark_valid[gp]),
          .m_entry_mark_ref(entry_mark_ref[gp*`TRO_REF_W+:`TRO_REF_W]),
          .s_entry_mark_valid(entry_mark_in_valid),
          .s_entry_mark_ref(entry_mark_in_ref),
          .m_replay_req(replay_req[gp]),
          .m_replay_ref(replay_req_ref[gp*`TRO_REF_W+:`TRO_REF_W]),
          .m_replay_desc(replay_req_desc[gp*`TRO_DESC_W+:`TRO_DESC_W]),
          .m_replay_grant(replay_grant[gp]),
          .m_free_valid(free_valid[gp]),
          .m_free_desc(free_desc[gp*`TRO_DESC_W+:`TRO_DESC_W]),
          .room_new(room_new[gp]),
          .room_replay(room_replay[gp]),
          .window_empty(window_empty[gp]),
          .entries_free(entries_free[gp]),
          .pending_count(pending_count[gp*3+:3]),
          .stat_crc_error(stat_crc_error[gp]),
          .stat_nak_sent(stat_nak_sent[gp]),
          .stat_nak_received(stat_nak_received[gp]),
          .stat_flit_rx(stat_flit_rx[gp]),
          .stat_flit_tx(stat_flit_tx[gp]),
          .stat_timeout(stat_timeout[gp]),
          .stat_replay(stat_replay[gp]),
          .stat_idle_discard(stat_idle_discard[gp]),
          .stat_flush_freed(stat_flush_freed[gp*(`TRO_REPLAY_ID_W+1)+:`TRO_REPLAY_ID_W+1]),
          .stat_data_used(stat_data_used[gp*(`TRO_REPLAY_ID_W+1)+:`TRO_REPLAY_ID_W+1]),
          .stat_psn_open(stat_psn_open[gp*`TRO_PSN_W+:`TRO_PSN_W])
      );
    end
  endgenerate

  tro_replay_bus #(
      .PATHS(PATHS)
  ) replay_bus (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_rbus_req  (rbus_req),
      .s_rbus_ref  (rbus_ref),
      .s_rbus_grant(rbus_grant),
      .s_rbus_valid(rbus_valid),
      .s_rbus_data (rbus_data),
      .m_rd_req    (buffer_rd_req),
      .m_rd_entry  (buffer_rd_entry),
      .m_rd_grant  (buffer_rd_grant),
      .m_rd_valid  (buffer_rd_valid),
      .m_rd_data   (buffer_rd_data)
  );

  tro_esc_queue #(
      .PATHS   (PATHS),
      .ENTRIES (ESC_ENTRIES),
      .DECODERS(SOFT_DECODERS)
  ) esc_queue (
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
      .m_load_ready     (load_ready),
      .m_load_beat      (load_beat),
      .m_load_data      (load_data),
      .m_load_tag       (load_tag),
      .occupancy        (esc_occupancy),
      .stat_refuse      (esc_refuse_any),
      .stat_refuse_count(esc_refuse_count)
  );

  generate
    for (gd = 0; gd < SOFT_DECODERS; gd = gd + 1) begin : soft_decoding
      // Decoder clock, running while a block is offered or held and
      // through every reset
      wire decoder_clk;
      tro_clock_gate decoder_gate (
          .clk        (clk),
          .enable     (soft_busy[gd] || load_valid[gd] || !rst_n),
          .test_enable(1'b0),
          .gclk       (decoder_clk)
      );

      tro_soft_decoder decoder (
          .clk                  (decoder_clk),
          .rst_n                (rst_n),
          .s_load_valid         (load_valid[gd]),
          .s_load_ready         (load_ready[gd]),
          .s_load_beat          (load_beat),
          .s_load_data          (load_data),
          .s_load_tag           (load_tag),
          .m_out_valid          (out_valid[gd]),
          .m_out_ready          (out_ready[gd]),
          .m_out_beat           (out_beat[gd*`TRO_BEAT_IDX_W+:`TRO_BEAT_IDX_W]),
          .m_out_data           (out_data[gd*`TRO_FRAME_BEAT_W+:`TRO_FRAME_BEAT_W]),
          .m_out_tag            (out_tag[gd*`TRO_SOFT_TAG_W+:`TRO_SOFT_TAG_W]),
          .m_out_ok             (out_ok[gd]),
          .m_out_half_iterations(out_half_iterations[gd*4+:4]),
          .busy                 (soft_busy[gd]),
          .status_busy          (soft_status_busy[gd])
      );
    end
  endgenerate

  tro_soft_rx #(
      .PATHS   (PATHS),
      .BUNDLES (BUNDLES),
      .DECODERS(SOFT_DECODERS)
  ) soft_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_path_bundle (cfg_path_bundle),
      .bundle_running  (bundle_running),
      .bundle_init     (bundle_init),
      .bundle_flush    (bundle_flush),
      .s_out_valid     (out_valid),
      .s_out_ready     (out_ready),
      .s_out_beat      (out_beat),
      .s_out_data      (out_data),
      .s_out_tag       (out_tag),
      .s_out_ok        (out_ok),
      .m_wr_req        (wr_req[SOFT_WRITER]),
      .m_wr_grant      (wr_grant[SOFT_WRITER]),
      .m_wr_slot       (wr_slot),
      .m_wr_valid      (wr_valid[SOFT_WRITER]),
      .m_wr_data       (wr_data[SOFT_WRITER*`TRO_BEAT_W+:`TRO_BEAT_W]),
      .m_commit_valid  (commit_valid[SOFT_WRITER]),
      .m_commit_keep   (commit_keep[SOFT_WRITER]),
      .m_commit_slot   (commit_slot[SOFT_WRITER*`TRO_SLOT_ID_W+:`TRO_SLOT_ID_W]),
      .m_commit_desc   (commit_desc[SOFT_WRITER*`TRO_COMMIT_W+:`TRO_COMMIT_W]),
      .m_commit_done   (commit_done[SOFT_WRITER]),
      .m_commit_outcome(commit_outcome),
      .event_valid     (soft_event_valid),
      .event_data      (soft_event),
      .stat_crc_error  (soft_crc_error),
      .stat_flit_rx    (soft_flit_rx),
      .stat_soft_ok    (soft_ok),
      .stat_soft_fail  (soft_fail),
      .stat_discard    (soft_idle_discard)
  );

  // New flits taken by a link transmit
  wire desc_taken = |(desc_valid & desc_ready);

  tro_flit_store #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES),
      .SLOTS  (STORE_SLOTS),
      .WRITERS(WRITERS),
      .WINDOW (REORDER_WINDOW)
  ) flit_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_reserve       (cfg_reserve),
      .cfg_route         (cfg_route),
      .bundle_usable     (bundle_usable),
      .bundle_init       (bundle_init),
      .bundle_flush      (bundle_flush),
      .s_wr_req          (wr_req),
      .s_wr_grant        (wr_grant),
      .s_wr_slot         (wr_slot),
      .s_wr_valid        (wr_valid),
      .s_wr_data         (wr_data),
      .s_commit_valid    (commit_valid),
      .s_commit_keep     (commit_keep),
      .s_commit_slot     (commit_slot),
      .s_commit_desc     (commit_desc),
      .s_commit_done     (commit_done),
      .s_commit_outcome  (commit_outcome),
      .s_rd_req          (rd_req),
      .s_rd_slot         (rd_slot),
      .s_rd_grant        (rd_grant),
      .s_rd_valid        (rd_valid),
      .s_rd_data         (rd_data),
      .taken_valid       (desc_taken),
      .taken_slot        (desc[`TRO_DESC_SLOT]),
      .m_rel_valid       (rel_valid),
      .m_rel_ready       (rel_ready),
      .m_rel             (rel),
      .credit_count      (credit_count_tx),
      .credit_cleared    (credit_cleared),
      .ev_duplicate      (ev_duplicate),
      .ev_over_credit    (ev_over_credit),
      .ev_unrouted       (ev_unrouted),
      .ev_timeout_discard(store_timeout_discard),
      .ev_init_discard   (store_init_discard)
  );

  tro_switch_sched #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES),
      .SLOTS  (STORE_SLOTS)
  ) switch_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_path_bundle(cfg_path_bundle),
      .bundle_init    (bundle_init),
      .bundle_flush   (bundle_flush),
      .s_rel_valid    (rel_valid),
      .s_rel_ready    (rel_ready),
      .s_rel          (rel),
      .credit_valid   (switch_credit_valid),
      .credit_count   (credit_count_reg),
      .credit_load    (credit_load),
      .free_valid     (free_valid),
      .free_desc      (free_desc),
      .out_room       (switch_room),
      .m_grant_valid  (grant_valid),
      .m_grant_ready  (grant_ready),
      .m_grant_desc   (grant_desc),
      .backlog        (backlog),
      .flow_backlog   (flow_backlog)
  );

  tro_multipath_sched #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) multipath_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_path_bundle(cfg_path_bundle),
      .bundle_init    (bundle_drop),
      .path_weight    (path_weight),
      .path_state     (path_state),
      .path_health    (health),
      .path_position  (cfg_path_position),
      .path_usable    (path_usable),
      .path_standby   (path_standby),
      .room_new       (room_new),
      .room_replay    (room_replay),
      .out_room       (out_room),
      .s_grant_valid  (grant_valid),
      .s_grant_ready  (grant_ready),
      .s_grant_desc   (grant_desc),
      .s_replay_req   (replay_req),
      .s_replay_ref   (replay_req_ref),
      .s_replay_desc  (replay_req_desc),
      .s_replay_grant (replay_grant),
      .m_desc_valid   (desc_valid),
      .m_desc_ready   (desc_ready),
      .m_desc         (desc),
      .m_replay_valid (replay_valid),
      .m_replay_ready (replay_ready),
      .m_replay_ref   (replay_ref),
      .m_replay_desc  (replay_desc),
      .wake_req       (wake_req)
  );

  tro_path_manager #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) path_manager (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_path_enable        (cfg_path_enable),
      .cfg_path_bundle        (cfg_path_bundle),
      .cfg_path_position      (cfg_path_position),
      .cfg_leader             (cfg_leader),
      .cfg_health_shift       (cfg_health_shift),
      .cfg_escalate_weight    (cfg_escalate_weight),
      .cfg_nak_weight         (cfg_nak_weight),
      .cfg_timeout_weight     (cfg_timeout_weight),
      .cfg_degrade_threshold  (cfg_degrade_threshold),
      .cfg_recover_threshold  (cfg_recover_threshold),
      .cfg_down_threshold     (cfg_down_threshold),
      .cfg_down_timeouts      (cfg_down_timeouts),
      .cfg_health_hold        (cfg_health_hold),
      .cfg_low_load           (cfg_low_load),
      .cfg_high_load          (cfg_high_load),
      .cfg_park_hold          (cfg_park_hold),
      .cfg_drain_limit        (cfg_drain_limit),
      .cfg_backlog_limit      (cfg_backlog_limit),
      .cfg_weight_active      (cfg_weight_active),
      .cfg_weight_degraded    (cfg_weight_degraded),
      .cfg_bundle_timeout     (cfg_bundle_timeout),
      .cfg_power_timeout      (cfg_power_timeout),
      .cfg_wake_timeout       (cfg_wake_timeout),
      .cfg_holdoff            (cfg_holdoff),
      .cfg_silence_limit      (cfg_silence_limit),
      .phy_pwr_req            (phy_pwr_req),
      .phy_pwr_ack            (phy_pwr_ack),
      .lock                   (lock),
      .lock_lost              (lock_lost),
      .verdict_valid          (verdict_valid),
      .verdict_corrected      (verdict_corrected),
      .verdict_escalate       (verdict_escalate),
      .nak_event              (stat_nak_sent),
      .timeout_event          (stat_timeout),
      .ack_valid              (ack_valid),
      .ack_rec                (ack_rec),
      .ls_valid               (ls_valid),
      .ls_word                (ls_word_rx),
      .rx_health_valid        (rx_health_valid),
      .rx_health_in           (rx_health_rx),
      .ctl_valid              (ctl_valid),
      .ctl_info_in            (ctl_info_rx),
      .ctl_rec_valid          (ctl_rec_valid),
      .window_empty           (window_empty),
      .entries_free           (entries_free),
      .pending_count          (pending_count),
      .credit_cleared         (credit_cleared),
      .grant_valid            (grant_valid && grant_ready),
      .grant_bundle           (grant_desc[`TRO_DESC_BUNDLE]),
      .backlog                (backlog),
      .wake_req               (wake_req),
      .path_state             (path_state),
      .path_weight            (path_weight),
      .path_usable            (path_usable),
      .path_standby           (path_standby),
      .path_restart           (path_restart),
      .path_down              (path_down),
      .tx_enable              (tx_enable),
      .tx_epoch               (tx_epoch),
      .rx_enable              (rx_enable),
      .rx_epoch               (rx_epoch),
      .credit_take            (credit_take),
      .credit_load            (credit_load),
      .slice_clock_enable     (slice_clock_enable),
      .ls_word_out            (ls_word_tx),
      .rx_health_out          (rx_health_tx),
      .ctl_info_out           (ctl_info_tx),
      .tx_state               (tx_state),
      .partner_tx_state       (partner_tx_state),
      .park                   (park),
      .partner_park           (partner_park),
      .own_degraded           (own_degraded),
      .partner_degraded       (partner_degraded),
      .health                 (health),
      .bundle_usable          (bundle_usable),
      .bundle_usable_positions(bundle_usable_positions),
      .bundle_parked          (bundle_parked),
      .bundle_requesting      (bundle_requesting),
      .bundle_answering       (bundle_answering),
      .bundle_load            (bundle_load),
      .bundle_running         (bundle_running),
      .bundle_init            (bundle_init),
      .bundle_flush           (bundle_flush),
      .ev_power_timeout       (ev_power_timeout),
      .ev_mismatch            (ev_mismatch),
      .ev_down                (ev_down)
  );

  // Events counted from two flit checks arrive as counts of up to two
  wire [PATHS*2-1:0] ev_crc_error;
  wire [PATHS*2-1:0] ev_flit_rx;
  generate
    for (gp = 0; gp < PATHS; gp = gp + 1) begin : path_event
      assign ev_crc_error[gp*2+:2] = {1'b0, stat_crc_error[gp]} + {1'b0, soft_crc_error[gp]};
      assign ev_flit_rx[gp*2+:2]   = {1'b0, stat_flit_rx[gp]} + {1'b0, soft_flit_rx[gp]};
    end
  endgenerate

  // Discards at initialization and timeout
  // The store counts the flits it holds, each replay buffer the data entries
  // a flush frees and link receive the data flits it drops while the bundle
  // is not running, and the soft flit check those it drops for the same
  // reason. At a timeout bundle_flush comes one cycle ahead of
  // bundle_init and the replay buffers free their entries on the first, so
  // a registered copy of bundle_flush tells which count a freed amount joins.
  localparam AMOUNT_W = `TRO_EVENT_AMOUNT_W;
  localparam FREED_W = `TRO_REPLAY_ID_W + 1;

  reg     [         BUNDLES-1:0] flush_timeout_reg;
  reg     [BUNDLES*AMOUNT_W-1:0] init_discard_reg;
  reg     [BUNDLES*AMOUNT_W-1:0] timeout_discard_reg;
  reg     [BUNDLES*AMOUNT_W-1:0] freed_amount;
  reg     [BUNDLES*AMOUNT_W-1:0] idle_amount;
  integer                        discard_bundle;
  integer                        discard_path;

  always @* begin
    freed_amount = {(BUNDLES * AMOUNT_W) {1'b0}};
    idle_amount  = {(BUNDLES * AMOUNT_W) {1'b0}};
    for (discard_bundle = 0; discard_bundle < BUNDLES; discard_bundle = discard_bundle + 1) begin
      for (discard_path = 0; discard_path < PATHS; discard_path = discard_path + 1) begin
        if (cfg_path_bundle[discard_path*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] ==
              discard_bundle[`TRO_BUNDLE_ID_W-1:0]) begin
          freed_amount[discard_bundle*AMOUNT_W+:AMOUNT_W] =
                freed_amount[discard_bundle*AMOUNT_W+:AMOUNT_W] +
                {{(AMOUNT_W - FREED_W) {1'b0}}, stat_flush_freed[discard_path*FREED_W+:FREED_W]};
          idle_amount[discard_bundle*AMOUNT_W+:AMOUNT_W] =
                idle_amount[discard_bundle*AMOUNT_W+:AMOUNT_W] +
                {{(AMOUNT_W - 1) {1'b0}}, stat_idle_discard[discard_path]} +
                {{(AMOUNT_W - 1) {1'b0}}, soft_idle_discard[discard_path]};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_timeout_reg   <= {BUNDLES{1'b0}};
      init_discard_reg    <= {(BUNDLES * AMOUNT_W) {1'b0}};
      timeout_discard_reg <= {(BUNDLES * AMOUNT_W) {1'b0}};
    end else begin
      flush_timeout_reg <= bundle_flush;
      for (discard_bundle = 0; discard_bundle < BUNDLES; discard_bundle = discard_bundle + 1) begin
        init_discard_reg[discard_bundle*AMOUNT_W+:AMOUNT_W] <=
              store_init_discard[discard_bundle*AMOUNT_W+:AMOUNT_W] +
              idle_amount[discard_bundle*AMOUNT_W+:AMOUNT_W] +
              (flush_timeout_reg[discard_bundle] ? {AMOUNT_W{1'b0}} :
                  freed_amount[discard_bundle*AMOUNT_W+:AMOUNT_W]);
        timeout_discard_reg[discard_bundle*AMOUNT_W+:AMOUNT_W] <=
              store_timeout_discard[discard_bundle*AMOUNT_W+:AMOUNT_W] +
              (flush_timeout_reg[discard_bundle] ? freed_amount[discard_bundle*AMOUNT_W+:AMOUNT_W] :
                  {AMOUNT_W{1'b0}});
      end
    end
  end

  assign ev_init_discard    = init_discard_reg;
  assign ev_timeout_discard = timeout_discard_reg;

  tro_csr #(
      .PATHS  (PATHS),
      .BUNDLES(BUNDLES)
  ) csr (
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
      .path_pending         (pending_count),
      .bundle_usable        (bundle_usable_positions),
      .bundle_parked        (bundle_parked),
      .bundle_requesting    (bundle_requesting),
      .bundle_answering     (bundle_answering),
      .bundle_load          (bundle_load),
      .esc_occupancy        (esc_occupancy),
      .soft_busy            (soft_status_busy),
      .soft_half_iterations (out_half_iterations),
      .replay_data_used     (stat_data_used),
      .replay_psn_open      (stat_psn_open),
      .backlog              (flow_backlog),
      .ev_verdict           (verdict_valid),
      .ev_corrected         (verdict_corrected),
      .ev_escalate          (verdict_valid & verdict_escalate),
      .ev_overflow          (esc_drop_valid),
      .ev_soft_ok           (soft_ok),
      .ev_soft_fail         (soft_fail),
      .ev_crc_error         (ev_crc_error),
      .ev_nak_sent          (stat_nak_sent),
      .ev_nak_received      (stat_nak_received),
      .ev_replay            (stat_replay),
      .ev_timeout           (stat_timeout),
      .ev_down              (ev_down),
      .ev_mismatch          (ev_mismatch),
      .ev_power_timeout     (ev_power_timeout),
      .ev_flit_rx           (ev_flit_rx),
      .ev_flit_tx           (stat_flit_tx),
      .ev_deskew_error      (deskew_error),
      .ev_lock_loss         (lock_lost),
      .ev_esc_refused       (esc_refuse_count),
      .ev_duplicate         (ev_duplicate),
      .ev_over_credit       (ev_over_credit),
      .ev_unrouted          (ev_unrouted),
      .ev_timeout_discard   (ev_timeout_discard),
      .ev_init_discard      (ev_init_discard),
      .irq                  (irq)
  );

endmodule

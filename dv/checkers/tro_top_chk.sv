`include "tro_defs.vh"

// Top checks: a gated slice or soft decoder leaves nothing pending for the
// ungated logic, and INIT_ACK goes out only with zeroed credits
module tro_top_chk #(
    parameter PATHS         = `TRO_PATHS,
    parameter BUNDLES       = `TRO_BUNDLES,
    parameter SOFT_DECODERS = `TRO_SOFT_DECODERS
) (
    input logic clk,
    input logic rst_n,

    // Clock enables of the slices and the soft decoders
    input logic [PATHS-1:0] slice_clock_enable,
    input logic [SOFT_DECODERS-1:0] soft_busy,
    input logic [SOFT_DECODERS-1:0] load_valid,

    // Slice outputs read by ungated logic
    input logic [PATHS-1:0] m_tx_valid,
    input logic [PATHS-1:0] lock_lost,
    input logic [PATHS-1:0] verdict_valid,
    input logic [PATHS-1:0] esc_req,
    input logic [PATHS-1:0] esc_valid,
    input logic [PATHS-1:0] esc_abort,
    input logic [PATHS-1:0] esc_drop_valid,
    input logic [PATHS:0] wr_req,
    input logic [PATHS:0] wr_valid,
    input logic [PATHS:0] commit_valid,
    input logic [PATHS-1:0] rd_req,
    input logic [PATHS*`TRO_POSITIONS-1:0] ack_valid,
    input logic [PATHS*`TRO_VCS-1:0] credit_valid,
    input logic [PATHS-1:0] ls_valid,
    input logic [PATHS-1:0] rx_health_valid,
    input logic [PATHS-1:0] ctl_valid,
    input logic [PATHS-1:0] desc_valid,
    input logic [PATHS-1:0] desc_ready,
    input logic [PATHS-1:0] replay_valid,
    input logic [PATHS-1:0] replay_ready,
    input logic [PATHS-1:0] rbus_req,
    input logic [PATHS-1:0] buffer_rd_grant,
    input logic [PATHS-1:0] buffer_rd_valid,
    input logic [PATHS-1:0] entry_ack_valid,
    input logic [PATHS-1:0] entry_mark_valid,
    input logic [PATHS-1:0] replay_req,
    input logic [PATHS-1:0] free_valid,
    input logic [PATHS-1:0] stat_crc_error,
    input logic [PATHS-1:0] stat_nak_sent,
    input logic [PATHS-1:0] stat_nak_received,
    input logic [PATHS-1:0] stat_flit_rx,
    input logic [PATHS-1:0] stat_flit_tx,
    input logic [PATHS-1:0] stat_timeout,
    input logic [PATHS-1:0] stat_replay,

    // Soft decoder output
    input logic [SOFT_DECODERS-1:0] out_valid,

    // Initialization and the control content that link transmit sends
    input logic [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input logic [PATHS-1:0] tx_enable,
    input logic [BUNDLES-1:0] bundle_init,
    input logic [BUNDLES-1:0] bundle_flush,
    input logic [BUNDLES-1:0] credit_cleared,
    input logic [BUNDLES*`TRO_VCS*`TRO_CREDIT_W-1:0] credit_count_tx,
    input logic [PATHS*`TRO_SLOT_W-1:0] ctl_info_tx,
    input logic [BUNDLES-1:0] bundle_running
);

  // A gated slice holds the values of its last clock edge, so whatever it
  // shows in a cycle whose edge is stopped would be seen again in every
  // following cycle. Every event, request and valid must already be low.
  genvar gp;
  generate
    for (gp = 0; gp < PATHS; gp++) begin : path_check
      wire [`TRO_POSITIONS-1:0] acks = ack_valid[gp*`TRO_POSITIONS+:`TRO_POSITIONS];
      wire [`TRO_VCS-1:0] credits = credit_valid[gp*`TRO_VCS+:`TRO_VCS];
      wire [7:0] receive_events = {
        lock_lost[gp], verdict_valid[gp], |acks, |credits, ls_valid[gp], rx_health_valid[gp],
        ctl_valid[gp], m_tx_valid[gp]
      };
      wire [6:0] store_and_queue = {
        esc_req[gp], esc_valid[gp], esc_abort[gp], esc_drop_valid[gp], wr_req[gp], wr_valid[gp],
        commit_valid[gp]
      };
      wire [8:0] replay_events = {
        rd_req[gp], rbus_req[gp], buffer_rd_grant[gp], buffer_rd_valid[gp], entry_ack_valid[gp],
        entry_mark_valid[gp], replay_req[gp], free_valid[gp], desc_valid[gp] && desc_ready[gp]
      };
      wire [7:0] counted = {
        replay_valid[gp] && replay_ready[gp], stat_crc_error[gp], stat_nak_sent[gp],
        stat_nak_received[gp], stat_flit_rx[gp], stat_flit_tx[gp], stat_timeout[gp],
        stat_replay[gp]
      };

      a_gated_receive_quiet :
      assert property (@(posedge clk) rst_n && !slice_clock_enable[gp] |-> receive_events == '0)
      else $error("tro_top: path %0d gated with receive events %b", gp, receive_events);

      a_gated_store_quiet :
      assert property (@(posedge clk) rst_n && !slice_clock_enable[gp] |-> store_and_queue == '0)
      else $error("tro_top: path %0d gated with store or queue requests %b", gp, store_and_queue);

      a_gated_replay_quiet :
      assert property (@(posedge clk) rst_n && !slice_clock_enable[gp] |-> replay_events == '0)
      else $error("tro_top: path %0d gated with replay events %b", gp, replay_events);

      a_gated_counters_quiet :
      assert property (@(posedge clk) rst_n && !slice_clock_enable[gp] |-> counted == '0)
      else $error("tro_top: path %0d gated with counted events %b", gp, counted);
    end
  endgenerate

  // A decoder's clock runs while it is busy or offered a block, and an
  // idle decoder offers no output
  genvar gd;
  generate
    for (gd = 0; gd < SOFT_DECODERS; gd++) begin : decoder_check
      a_gated_decoder_quiet :
      assert property (@(posedge clk) rst_n && !(soft_busy[gd] || load_valid[gd]) |-> !out_valid[gd])
      else $error("tro_top: soft decoder %0d gated with its output valid", gd);
    end
  endgenerate

  // Link transmit builds a control flit from ctl_info_tx and the credit
  // counts of the same cycle, and the partner loads its credit maximum from
  // the flit with INIT_ACK. So INIT_ACK may show only once the counts of the
  // bundle's last initialization have been zeroed, from the cycle after the
  // store's zeroing pulse, and never in the cycle of a timeout's flush or of
  // bundle_init, whose zeroing is still to come. A pulse in the cycle of
  // bundle_init belongs to an earlier initialization.
  logic [BUNDLES-1:0] credit_fresh;
  logic [PATHS-1:0] init_ack_offered;

  always_ff @(posedge clk) begin
    for (int bundle = 0; bundle < BUNDLES; bundle++) begin
      if (!rst_n) begin
        credit_fresh[bundle] <= 1'b1;
      end else if (bundle_init[bundle]) begin
        credit_fresh[bundle] <= 1'b0;
      end else if (credit_cleared[bundle]) begin
        credit_fresh[bundle] <= 1'b1;
      end
    end
  end

  generate
    for (gp = 0; gp < PATHS; gp++) begin : init_ack_check
      wire [`TRO_BUNDLE_ID_W-1:0] bundle = cfg_path_bundle[gp*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      wire [`TRO_SLOT_W-1:0] info = ctl_info_tx[gp*`TRO_SLOT_W+:`TRO_SLOT_W];
      wire [`TRO_VCS*`TRO_CREDIT_W-1:0] counts =
          credit_count_tx[bundle*`TRO_VCS*`TRO_CREDIT_W+:`TRO_VCS*`TRO_CREDIT_W];

      assign init_ack_offered[gp] = info[`TRO_CTL_INIT_ACK];

      a_init_ack_fresh_credits :
      assert property (@(posedge clk) rst_n && tx_enable[gp] && info[`TRO_CTL_INIT_ACK] |->
          credit_fresh[bundle] && !bundle_init[bundle] && !bundle_flush[bundle])
      else
        $error(
            "tro_top: path %0d offers INIT_ACK with credits %0d and %0d of bundle %0d before zeroing",
            gp, $sampled(counts[`TRO_CREDIT_W-1:0]),
            $sampled(counts[`TRO_CREDIT_W+:`TRO_CREDIT_W]), bundle);
    end
  endgenerate

  // A new flit goes to link transmit only while its bundle runs, so no
  // data flit of a bundle starts during its initialization exchange
  generate
    for (gp = 0; gp < PATHS; gp++) begin : running_check
      wire [`TRO_BUNDLE_ID_W-1:0] bundle = cfg_path_bundle[gp*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];

      a_new_flit_running :
      assert property (@(posedge clk) rst_n && desc_valid[gp] && desc_ready[gp] |->
          bundle_running[bundle])
      else $error("tro_top: path %0d takes a new flit while bundle %0d is not running", gp, bundle);
    end
  endgenerate

  // Cover: INIT_ACK offered on a path
  c_init_ack_offered :
  cover property (@(posedge clk) rst_n && (tx_enable & init_ack_offered) != '0);

  // Cover: a slice clock stops
  c_slice_gated :
  cover property (@(posedge clk) rst_n && slice_clock_enable != '1);

endmodule

bind tro_top tro_top_chk #(
    .PATHS        (PATHS),
    .BUNDLES      (BUNDLES),
    .SOFT_DECODERS(SOFT_DECODERS)
) u_tro_top_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .slice_clock_enable(slice_clock_enable),
    .soft_busy         (soft_busy),
    .load_valid        (load_valid),
    .m_tx_valid        (m_tx_valid),
    .lock_lost         (lock_lost),
    .verdict_valid     (verdict_valid),
    .esc_req           (esc_req),
    .esc_valid         (esc_valid),
    .esc_abort         (esc_abort),
    .esc_drop_valid    (esc_drop_valid),
    .wr_req            (wr_req),
    .wr_valid          (wr_valid),
    .commit_valid      (commit_valid),
    .rd_req            (rd_req),
    .ack_valid         (ack_valid),
    .credit_valid      (credit_valid),
    .ls_valid          (ls_valid),
    .rx_health_valid   (rx_health_valid),
    .ctl_valid         (ctl_valid),
    .desc_valid        (desc_valid),
    .desc_ready        (desc_ready),
    .replay_valid      (replay_valid),
    .replay_ready      (replay_ready),
    .rbus_req          (rbus_req),
    .buffer_rd_grant   (buffer_rd_grant),
    .buffer_rd_valid   (buffer_rd_valid),
    .entry_ack_valid   (entry_ack_valid),
    .entry_mark_valid  (entry_mark_valid),
    .replay_req        (replay_req),
    .free_valid        (free_valid),
    .stat_crc_error    (stat_crc_error),
    .stat_nak_sent     (stat_nak_sent),
    .stat_nak_received (stat_nak_received),
    .stat_flit_rx      (stat_flit_rx),
    .stat_flit_tx      (stat_flit_tx),
    .stat_timeout      (stat_timeout),
    .stat_replay       (stat_replay),
    .out_valid         (out_valid),
    .cfg_path_bundle   (cfg_path_bundle),
    .tx_enable         (tx_enable),
    .bundle_init       (bundle_init),
    .bundle_flush      (bundle_flush),
    .credit_cleared    (credit_cleared),
    .credit_count_tx   (credit_count_tx),
    .ctl_info_tx       (ctl_info_tx),
    .bundle_running    (bundle_running)
);

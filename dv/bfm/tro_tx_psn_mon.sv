// Flits that link transmit takes and frames that it starts on one watched path, its
// flushes and its PSN window, while the path's transmitter is on

`include "tro_defs.vh"

package tro_tx_psn_pkg;
  // Watched path by bundle and position, none while the bundle is negative
  int watch_bundle = -1;
  int watch_position = 0;

  // Frames in the order they start, at the time beat 0 is first offered
  longint frame_at[$];
  bit frame_data[$];
  logic [`TRO_PSN_W-1:0] frame_psn[$];

  longint flush_at[$];

  // Flushes since the start, which clear() leaves alone
  int flushes = 0;

  // Flits taken, new or replayed, with the PSN each gets
  longint take_at[$];
  logic [`TRO_PSN_W-1:0] take_psn[$];

  // PSN_LOW as link transmit is given it: every change, with the next PSN
  // in the same cycle
  longint low_at[$];
  logic [`TRO_PSN_W-1:0] low_to[$];
  logic [`TRO_PSN_W-1:0] low_next[$];

  // Last time the oldest open PSN entry changed, which restarts the replay
  // timer, or -1 while none is open
  longint oldest_since = -1;

  // Times are simulation times of rising clock edges
  function automatic void clear();
    frame_at.delete();
    frame_data.delete();
    frame_psn.delete();
    flush_at.delete();
    take_at.delete();
    take_psn.delete();
    low_at.delete();
    low_to.delete();
    low_next.delete();
  endfunction
endpackage

module tro_tx_psn_mon (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic                         tx_enable,
    input logic [ `TRO_BUNDLE_ID_W-1:0] cfg_bundle,
    input logic [  `TRO_POSITION_W-1:0] cfg_position,
    input logic                         m_sent_valid,
    input logic [       `TRO_PSN_W-1:0] next_psn,
    input logic [       `TRO_PSN_W-1:0] psn_low,
    input logic                         m_frame_valid,
    input logic                         m_frame_ready,
    input logic [  `TRO_BEAT_IDX_W-1:0] m_frame_beat,
    input logic [`TRO_FRAME_BEAT_W-1:0] m_frame_data
);
  import tro_tx_psn_pkg::*;

  bit offered_q = 1'b0;
  bit open_q = 1'b0;
  logic [`TRO_PSN_W-1:0] low_q = '0;

  always @(posedge clk) begin
    longint now;
    bit open;
    bit watched;
    logic [`TRO_HDR_W-1:0] header;
    now = longint'($time);
    // Paths that are not configured keep bundle 0 and position 0, so only
    // a transmitter that is on counts
    watched = watch_bundle >= 0 && tx_enable && int'(cfg_bundle) == watch_bundle &&
        int'(cfg_position) == watch_position;
    if (!rst_n || !watched) begin
      offered_q = 1'b0;
      open_q = 1'b0;
      low_q = psn_low;
    end else begin
      // Beat 0 held while not ready is the same frame
      if (m_frame_valid && m_frame_beat == '0 && !offered_q) begin
        header = m_frame_data[`TRO_HDR_W-1:0];
        frame_at.push_back(now);
        frame_data.push_back(header[`TRO_HDR_KIND] == `TRO_KIND_DATA);
        frame_psn.push_back(header[`TRO_HDR_PSN]);
      end
      offered_q = m_frame_valid && m_frame_beat == '0 && !m_frame_ready;

      if (flush) begin
        flush_at.push_back(now);
        flushes++;
      end
      if (m_sent_valid) begin
        take_at.push_back(now);
        take_psn.push_back(next_psn);
      end

      if (psn_low != low_q) begin
        low_at.push_back(now);
        low_to.push_back(psn_low);
        low_next.push_back(next_psn);
      end
      open = psn_low != next_psn;
      if (!open) oldest_since = -1;
      else if (!open_q || psn_low != low_q) oldest_since = now;
      open_q = open;
      low_q = psn_low;
    end
  end
endmodule

bind tro_link_tx tro_tx_psn_mon u_tx_psn_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .tx_enable    (tx_enable),
    .cfg_bundle   (cfg_bundle),
    .cfg_position (cfg_position),
    .m_sent_valid (m_sent_valid),
    .next_psn     (next_psn),
    .psn_low      (psn_low),
    .m_frame_valid(m_frame_valid),
    .m_frame_ready(m_frame_ready),
    .m_frame_beat (m_frame_beat),
    .m_frame_data (m_frame_data)
);

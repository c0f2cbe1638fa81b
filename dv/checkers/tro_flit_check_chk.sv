`include "tro_defs.vh"

// Checker for tro_flit_check: verdict timing, header decode and a bit-serial CRC model.
// Properties take rst_n as sampled because the reset is synchronous.
module tro_flit_check_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic                         s_valid,
    input logic [  `TRO_BEAT_IDX_W-1:0] s_beat,
    input logic [`TRO_FRAME_BEAT_W-1:0] s_data,
    input logic                         m_done,
    input logic                         m_crc_ok,
    input logic                         m_kind_ok,
    input logic [       `TRO_HDR_W-1:0] m_header,
    input logic [`TRO_LINK_STATE_W-1:0] m_link_state
);

  localparam int BeatWidth = `TRO_FRAME_BEAT_W;
  localparam int LastBeatWidth = `TRO_FRAME_LAST_BEAT_W;
  localparam int LastBeat = `TRO_FRAME_BEATS - 1;
  localparam int LinkStateBeat = `TRO_LINK_STATE_LSB / `TRO_FRAME_BEAT_W;
  localparam int LinkStateOffset = `TRO_LINK_STATE_LSB % `TRO_FRAME_BEAT_W;

  function automatic logic [31:0] serial_update(input logic [31:0] state,
                                                input logic [BeatWidth-1:0] bits, input int count);
    logic [31:0] crc = state;
    for (int index = 0; index < count; index++) begin
      logic feedback = crc[0] ^ bits[index];
      crc = crc >> 1;
      if (feedback) crc = crc ^ 32'hedb88320;
    end
    return crc;
  endfunction

  // Frame model
  logic open_frame;
  logic order_bad;
  int expect_beat;
  logic [31:0] crc;
  logic [`TRO_HDR_W-1:0] header;
  logic [`TRO_LINK_STATE_W-1:0] link_state;
  logic close_frame;
  logic done_expect;
  logic crc_ok_expect;
  logic [`TRO_HDR_W-1:0] header_expect;
  logic [`TRO_LINK_STATE_W-1:0] link_state_expect;

  wire take = s_valid && !clear;
  wire accept_first = take && (s_beat == 0);
  wire accept_more = take && open_frame && (s_beat != 0);
  wire accept_last = (accept_first || accept_more) && (int'(s_beat) == LastBeat);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_frame  <= 1'b0;
      close_frame <= 1'b0;
      done_expect <= 1'b0;
    end else begin
      close_frame <= accept_last;
      done_expect <= close_frame;
      if (clear) begin
        open_frame <= 1'b0;
      end else if (accept_first || accept_more) begin
        logic [31:0] crc_start;
        crc_start = accept_first ? 32'hffffffff : crc;
        crc <= serial_update(
            crc_start, s_data, (int'(s_beat) == LastBeat) ? LastBeatWidth : BeatWidth
        );
        order_bad <= accept_more && (order_bad || (int'(s_beat) != expect_beat));
        expect_beat <= int'(s_beat) + 1;
        open_frame <= (int'(s_beat) != LastBeat);
        if (accept_first) header <= s_data[`TRO_HDR_W-1:0];
        if (int'(s_beat) == LinkStateBeat) link_state <= s_data[LinkStateOffset+:`TRO_LINK_STATE_W];
      end
    end
    if (close_frame) begin
      crc_ok_expect     <= (crc == ~`TRO_CRC_RESIDUE) && !order_bad;
      header_expect     <= header;
      link_state_expect <= link_state;
    end
  end

  a_done_timing :
  assert property (@(posedge clk) rst_n |-> m_done == done_expect)
  else $error("tro_flit_check: m_done %0d, expected %0d", m_done, done_expect);

  a_done_after_last :
  assert property (@(posedge clk) rst_n && accept_last ##1 rst_n |=> m_done)
  else $error("tro_flit_check: no verdict two cycles after beat 7");

  a_verdict_known :
  assert property (@(posedge clk) rst_n && m_done |-> !$isunknown(
      {m_crc_ok, m_kind_ok, m_header, m_link_state}
  ))
  else $error("tro_flit_check: unknown verdict");

  a_crc_verdict :
  assert property (@(posedge clk) rst_n && m_done |-> m_crc_ok == crc_ok_expect)
  else $error("tro_flit_check: m_crc_ok %0d, expected %0d", m_crc_ok, crc_ok_expect);

  a_header :
  assert property (@(posedge clk) rst_n && m_done |-> m_header == header_expect && m_link_state == link_state_expect)
  else $error("tro_flit_check: header or link state differs from the frame");

  a_kind :
  assert property (@(posedge clk) rst_n && m_done |-> m_kind_ok == (m_header[`TRO_HDR_RESERVED] == '0 &&
      (m_header[`TRO_HDR_KIND] == `TRO_KIND_DATA || m_header[`TRO_HDR_KIND] == `TRO_KIND_CONTROL)))
  else $error("tro_flit_check: m_kind_ok %0d for header %h", m_kind_ok, m_header);

  a_beat_known :
  assert property (@(posedge clk) rst_n && s_valid |-> !$isunknown(s_beat))
  else $error("tro_flit_check: unknown beat index");

endmodule

bind tro_flit_check tro_flit_check_chk u_tro_flit_check_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .s_valid     (s_valid),
    .s_beat      (s_beat),
    .s_data      (s_data),
    .m_done      (m_done),
    .m_crc_ok    (m_crc_ok),
    .m_kind_ok   (m_kind_ok),
    .m_header    (m_header),
    .m_link_state(m_link_state)
);

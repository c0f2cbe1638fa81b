// Escalation grants, and copies abandoned while an earlier copy loads

`include "tro_defs.vh"

package tro_esc_load_pkg;
  // Filled by the monitor, read by the top bench
  longint grant_cycles[$];
  logic [`TRO_PATHS-1:0] grant_paths[$];
  logic [`TRO_PATHS-1:0] refuse_paths[$];

  // One entry per abort of a copy that had the write port while a decoder
  // load of a copy granted in the same cycle, which had the port before it,
  // was between its beat 0 and its last beat
  longint abort_cycles[$];
  longint abort_grant_cycles[$];
  int abort_paths[$];
  int abort_load_paths[$];
  int abort_load_taken[$];
endpackage

module tro_esc_load_mon #(
    parameter int PATHS    = `TRO_PATHS,
    parameter int DECODERS = `TRO_SOFT_DECODERS
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [           PATHS-1:0] s_esc_grant,
    input logic [           PATHS-1:0] s_esc_refuse,
    input logic [           PATHS-1:0] s_esc_ready,
    input logic [           PATHS-1:0] s_esc_abort,
    input logic [        DECODERS-1:0] m_load_valid,
    input logic [        DECODERS-1:0] m_load_ready,
    input logic [`TRO_BEAT_IDX_W-1:0]  m_load_beat,
    input logic [`TRO_SOFT_TAG_W-1:0]  m_load_tag
);
  import tro_esc_load_pkg::*;

  localparam logic [`TRO_BEAT_IDX_W-1:0] LAST_BEAT = `TRO_BEAT_IDX_W'(`TRO_BLOCK_BEATS - 1);

  longint cycle = 0;
  longint granted_at[PATHS];
  longint port_at[PATHS];
  bit port_seen[PATHS];

  // The load that runs: its path, the grant and port cycles of its copy and
  // the beats it has taken
  int loading = -1;
  longint load_granted;
  longint load_port;
  int load_taken;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      loading = -1;
      for (int p = 0; p < PATHS; p++) begin
        granted_at[p] = -1;
        port_seen[p]  = 1'b0;
      end
    end else begin
      for (int p = 0; p < PATHS; p++) begin
        if (s_esc_abort[p] && port_seen[p] && loading >= 0 && granted_at[p] == load_granted &&
            port_at[p] > load_port) begin
          abort_cycles.push_back(cycle);
          abort_grant_cycles.push_back(load_granted);
          abort_paths.push_back(p);
          abort_load_paths.push_back(loading);
          abort_load_taken.push_back(load_taken);
        end
        if (s_esc_ready[p] && !port_seen[p]) begin
          port_seen[p] = 1'b1;
          port_at[p]   = cycle;
        end
      end

      if (|(m_load_valid & m_load_ready)) begin
        if (m_load_beat == 0) begin
          loading = int'(m_load_tag[`TRO_SOFT_TAG_W-1-:3]);
          load_granted = granted_at[loading];
          load_port = port_at[loading];
        end
        load_taken = int'(m_load_beat) + 1;
        if (m_load_beat == LAST_BEAT) loading = -1;
      end

      if (|(s_esc_grant | s_esc_refuse)) begin
        grant_cycles.push_back(cycle);
        grant_paths.push_back(s_esc_grant);
        refuse_paths.push_back(s_esc_refuse);
      end
      for (int p = 0; p < PATHS; p++) begin
        if (s_esc_grant[p]) begin
          granted_at[p] = cycle;
          port_seen[p]  = 1'b0;
        end
      end
    end
  end
endmodule

bind tro_esc_queue tro_esc_load_mon #(
    .PATHS   (PATHS),
    .DECODERS(DECODERS)
) u_esc_load_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_esc_grant (s_esc_grant),
    .s_esc_refuse(s_esc_refuse),
    .s_esc_ready (s_esc_ready),
    .s_esc_abort (s_esc_abort),
    .m_load_valid(m_load_valid),
    .m_load_ready(m_load_ready),
    .m_load_beat (m_load_beat),
    .m_load_tag  (m_load_tag)
);

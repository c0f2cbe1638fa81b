// Soft flit check commits and INIT arrivals, seen against the bundle state

`include "tro_defs.vh"

package tro_soft_commit_pkg;
  // Filled by the monitor, read and cleared by the top bench
  longint grant_cycles[$];
  longint commit_cycles[$];
  bit commit_keeps[$];
  bit commit_stopped[$];
  int commit_bundles[$];
  longint stop_cycles[$];
  int stop_bundles[$];
  int violations = 0;

  // INIT words seen by the bundle control, with the pending state of the bundle
  longint init_cycles[$];
  int init_bundles[$];
  bit init_pending[$];

  // Last cycle in which each path's link receive handed over a link-state word
  longint ls_last[`TRO_PATHS];
endpackage

module tro_soft_commit_mon #(
    parameter int BUNDLES = `TRO_BUNDLES
) (
    input logic               clk,
    input logic               rst_n,
    input logic [BUNDLES-1:0] bundle_running,
    input logic               m_wr_grant,
    input logic               m_commit_valid,
    input logic               m_commit_keep,
    input logic [`TRO_COMMIT_W-1:0] m_commit_desc,
    input logic               m_commit_done
);
  import tro_soft_commit_pkg::*;

  longint cycle = 0;
  bit open = 1'b0;
  logic [BUNDLES-1:0] running_q = '0;

  // Bundles that stopped running in some cycle since the open grant
  logic [BUNDLES-1:0] stopped;

  always @(posedge clk) begin
    int bundle;
    cycle++;
    if (!rst_n) begin
      open = 1'b0;
      running_q = '0;
    end else begin
      for (int b = 0; b < BUNDLES; b++)
        if (running_q[b] && !bundle_running[b]) begin
          stop_cycles.push_back(cycle);
          stop_bundles.push_back(b);
        end
      running_q = bundle_running;

      // The commit cycle itself is left out of the running test
      if (m_commit_valid && m_commit_done) begin
        bundle = int'(m_commit_desc[`TRO_COMMIT_BUNDLE]);
        commit_cycles.push_back(cycle);
        commit_keeps.push_back(m_commit_keep);
        commit_stopped.push_back(open && stopped[bundle]);
        commit_bundles.push_back(bundle);
        if (m_commit_keep && open && stopped[bundle]) begin
          violations++;
          $display("ERROR soft commit monitor: cycle %0d kept a flit of bundle %0d that stopped running after its slot grant",
                   cycle, bundle);
        end
        open = 1'b0;
      end
      if (open) stopped = stopped | ~bundle_running;
      if (m_wr_grant) begin
        open = 1'b1;
        stopped = ~bundle_running;
        grant_cycles.push_back(cycle);
      end
    end
  end
endmodule

bind tro_soft_rx tro_soft_commit_mon u_soft_commit_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .bundle_running(bundle_running),
    .m_wr_grant    (m_wr_grant),
    .m_commit_valid(m_commit_valid),
    .m_commit_keep (m_commit_keep),
    .m_commit_desc (m_commit_desc),
    .m_commit_done (m_commit_done)
);

// INIT words as the bundle control sees them, one entry per bundle and cycle
module tro_init_seen_mon #(
    parameter int PATHS   = `TRO_PATHS,
    parameter int BUNDLES = `TRO_BUNDLES
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input logic [                 PATHS-1:0] pending,
    input logic [                 PATHS-1:0] ls_valid,
    input logic [                 PATHS-1:0] word_init
);
  import tro_soft_commit_pkg::*;

  longint cycle = 0;

  always @(posedge clk) begin
    bit seen;
    bit held;
    cycle++;
    if (rst_n) begin
      for (int p = 0; p < PATHS; p++) if (ls_valid[p]) ls_last[p] = cycle;
      for (int b = 0; b < BUNDLES; b++) begin
        seen = 1'b0;
        held = 1'b0;
        for (int p = 0; p < PATHS; p++) begin
          if (int'(cfg_path_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]) == b) begin
            seen = seen || (ls_valid[p] && word_init[p]);
            held = held || pending[p];
          end
        end
        if (seen) begin
          init_cycles.push_back(cycle);
          init_bundles.push_back(b);
          init_pending.push_back(held);
        end
      end
    end
  end
endmodule

bind tro_pm_bundle tro_init_seen_mon #(
    .PATHS  (PATHS),
    .BUNDLES(BUNDLES)
) u_init_seen_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_path_bundle(cfg_path_bundle),
    .pending        (pending),
    .ls_valid       (ls_valid),
    .word_init      (word_init)
);

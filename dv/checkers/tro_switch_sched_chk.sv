`include "tro_defs.vh"

// Checker for tro_switch_sched: handshakes, queue order, BSN rules, priority and drops.
// Properties take rst_n as sampled because the reset is synchronous.
module tro_switch_sched_chk #(
    parameter PATHS   = 8,
    parameter BUNDLES = 4,
    parameter SLOTS   = 512
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [BUNDLES-1:0]                    bundle_init,
    input logic [BUNDLES-1:0]                    bundle_flush,
    input logic                                  s_rel_valid,
    input logic                                  s_rel_ready,
    input logic [`TRO_RELEASE_W-1:0]             s_rel,
    input logic [BUNDLES-1:0]                    out_room,
    input logic                                  m_grant_valid,
    input logic                                  m_grant_ready,
    input logic [`TRO_DESC_W-1:0]                m_grant_desc,
    input logic [BUNDLES*(`TRO_SLOT_ID_W+1)-1:0] backlog,
    input logic [PATHS-1:0]                      free_valid,

    // Internal state
    input logic                                  fire,
    input logic [BUNDLES*`TRO_VCS-1:0]           flow_grant,
    input logic [BUNDLES*`TRO_VCS-1:0]           flow_eligible,
    input logic [BUNDLES*`TRO_VCS-1:0]           flow_credit_ok,
    input logic [BUNDLES*`TRO_VCS-1:0]           flow_limit_ok,
    input logic [BUNDLES-1:0]                    out_grant,
    input logic [BUNDLES-1:0]                    out_response,
    input logic [BUNDLES*`TRO_VCS*BUNDLES-1:0]   queue_grant,
    input logic [BUNDLES*`TRO_VCS*BUNDLES-1:0]   queue_busy,
    input logic [`TRO_SLOT_ID_W:0]               count_reg    [BUNDLES*`TRO_VCS*BUNDLES],
    input logic [BUNDLES*`TRO_VCS*BUNDLES-1:0]   empty_reg,
    input logic [BUNDLES*`TRO_VCS*BUNDLES-1:0]   single_reg,
    input logic [BUNDLES*`TRO_VCS*BUNDLES-1:0]   pop_hit_reg,
    input logic [`TRO_SLOT_ID_W-1:0]             grant_slot,
    input logic [`TRO_BSN_W-1:0]                 grant_bsn,
    input logic                                  enqueue,
    input logic [1:0]                            out_valid_reg
);

  localparam int Vcs = `TRO_VCS;
  localparam int Flows = BUNDLES * Vcs;
  localparam int Queues = Flows * BUNDLES;
  localparam int CountW = `TRO_SLOT_ID_W + 1;

  // Granted queue
  logic [4:0] grant_queue;

  always_comb begin
    grant_queue = '0;
    for (int q = 0; q < Queues; q++) begin
      if (queue_grant[q]) grant_queue = grant_queue | 5'(q);
    end
  end

  // Release fields
  logic [`TRO_SLOT_ID_W-1:0] rel_slot;
  logic [4:0] rel_queue;
  assign rel_slot  = s_rel[`TRO_RELEASE_SLOT];
  assign rel_queue = {s_rel[`TRO_RELEASE_OUT_BUNDLE], s_rel[`TRO_RELEASE_VC], s_rel[`TRO_RELEASE_IN_BUNDLE]};

  // Reference queues of slots, and the next BSN per output bundle and VC
  typedef struct packed {
    logic [`TRO_BUNDLE_ID_W-1:0] bundle;
    logic [`TRO_BSN_W-1:0]       bsn;
    logic                        vc;
    logic [`TRO_SLOT_ID_W-1:0]   slot;
  } grant_t;

  logic [BUNDLES-1:0] bundle_drop;
  assign bundle_drop = bundle_init | bundle_flush;

  int unsigned model_queue[Queues][$];
  grant_t model_out[$];
  logic [BUNDLES-1:0] model_pending;
  logic out_ok;
  int unsigned model_bsn[Flows];
  int model_run[BUNDLES];
  logic [BUNDLES-1:0] queue_order_ok;
  logic order_ok;
  logic bsn_ok;

  always @(posedge clk) begin
    order_ok <= 1'b1;
    bsn_ok   <= 1'b1;
    if (!rst_n) begin
      model_out.delete();
      for (int q = 0; q < Queues; q++) model_queue[q].delete();
      for (int f = 0; f < Flows; f++) model_bsn[f] = 0;
      for (int o = 0; o < BUNDLES; o++) model_run[o] = 0;
    end else begin
      if (fire) begin
        if (model_queue[grant_queue].size() == 0 || model_queue[grant_queue][0] != int'(grant_slot)) begin
          order_ok <= 1'b0;
        end else begin
          void'(model_queue[grant_queue].pop_front());
        end
        if (grant_bsn != model_bsn[grant_queue[4:2]][`TRO_BSN_W-1:0]) bsn_ok <= 1'b0;
        model_bsn[grant_queue[4:2]] = (model_bsn[grant_queue[4:2]] + 1) % 1024;
      end
      if (enqueue) model_queue[rel_queue].push_back(int'(rel_slot));

      // Output buffer: a grant leaves when taken or when its bundle is dropped
      if (m_grant_valid && m_grant_ready && model_out.size() > 0) void'(model_out.pop_front());
      for (int i = model_out.size() - 1; i >= 0; i--) begin
        if (bundle_drop[model_out[i].bundle]) model_out.delete(i);
      end
      if (fire) model_out.push_back({grant_queue[4:3], grant_bsn, grant_queue[2], grant_slot});

      for (int o = 0; o < BUNDLES; o++) begin
        if (fire && out_grant[o]) begin
          model_run[o] = (out_response[o] && flow_eligible[o*Vcs]) ? model_run[o] + 1 : 0;
        end
        if (bundle_drop[o]) begin
          for (int q = o * Vcs * BUNDLES; q < (o + 1) * Vcs * BUNDLES; q++) model_queue[q].delete();
          model_run[o] = 0;
        end
        if (bundle_init[o]) begin
          model_bsn[o*Vcs]   = 0;
          model_bsn[o*Vcs+1] = 0;
        end
      end
    end
  end

  // Output buffer against its model
  always_comb begin
    model_pending = '0;
    foreach (model_out[i]) model_pending[model_out[i].bundle] = 1'b1;
    if (model_out.size() == 0) begin
      out_ok = !m_grant_valid;
    end else begin
      out_ok = m_grant_valid && m_grant_desc[`TRO_DESC_BUNDLE] == model_out[0].bundle
          && m_grant_desc[`TRO_DESC_BSN] == model_out[0].bsn && m_grant_desc[`TRO_DESC_VC] == model_out[0].vc
          && m_grant_desc[`TRO_DESC_SLOT] == model_out[0].slot;
    end
  end

  // Backlog against the reference queues
  always_comb begin
    for (int o = 0; o < BUNDLES; o++) begin
      int sum;
      sum = 0;
      for (int q = o * Vcs * BUNDLES; q < (o + 1) * Vcs * BUNDLES; q++) sum += model_queue[q].size();
      queue_order_ok[o] = (int'(backlog[o*CountW+:CountW]) == sum);
    end
  end

  // Queue counts, which take in each grant one cycle late, and the busy
  // flags formed from them, against the reference queues
  logic [Queues-1:0] queue_state_ok;

  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      int size;
      size = model_queue[q].size();
      queue_state_ok[q] = (queue_busy[q] == (size != 0))
          && (int'(count_reg[q]) - int'(pop_hit_reg[q]) == size)
          && (empty_reg[q] == (count_reg[q] == '0)) && (single_reg[q] == (count_reg[q] == 1));
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_rel_ready && !m_grant_valid)
  else $error("tro_switch_sched: transfer offered in reset");

  a_release_held :
  assert property (@(posedge clk) rst_n && s_rel_valid && !s_rel_ready |=> !rst_n || (s_rel_valid && $stable(
      s_rel
  )))
  else $error("tro_switch_sched: release withdrawn before it was taken");

  // A grant may only go untaken when its bundle is initialized or flushed
  a_grant_held :
  assert property (@(posedge clk) rst_n && m_grant_valid && !m_grant_ready
      && !bundle_drop[m_grant_desc[`TRO_DESC_BUNDLE]] |=> !rst_n || (m_grant_valid && $stable(
      m_grant_desc
  )))
  else $error("tro_switch_sched: grant dropped before it was taken");

  a_grant_buffer :
  assert property (@(posedge clk) rst_n |-> out_ok)
  else $error("tro_switch_sched: output buffer differs from the grants made, taken and dropped");

  a_grant_dropped :
  assert property (@(posedge clk) rst_n && fire |-> (out_grant & bundle_drop) == '0)
  else $error("tro_switch_sched: grant to a bundle dropped in the same cycle");

  a_grant_one :
  assert property (@(posedge clk) rst_n |-> $onehot0(flow_grant) && $onehot0(out_grant & {BUNDLES{fire}}))
  else $error("tro_switch_sched: more than one grant in a cycle");

  a_grant_space :
  assert property (@(posedge clk) rst_n && fire |-> out_valid_reg != 2'b11)
  else $error("tro_switch_sched: grant with the output buffer full");

  a_grant_allowed :
  assert property (@(posedge clk) rst_n |-> (flow_grant & ~(flow_credit_ok & flow_limit_ok)) == '0)
  else $error("tro_switch_sched: grant without credit or past the 512 limit");

  a_grant_room :
  assert property (@(posedge clk) rst_n && fire |-> (out_grant & ~out_room) == '0)
  else $error("tro_switch_sched: grant to an output without room");

  // One grant at most per output between the switch and the holding register
  a_grant_pending :
  assert property (@(posedge clk) rst_n && fire |-> (out_grant & model_pending) == '0)
  else $error("tro_switch_sched: grant to an output that has one in the output buffer");

  a_queue_order :
  assert property (@(posedge clk) rst_n |-> order_ok)
  else $error("tro_switch_sched: granted slot is not the head of its queue");

  a_bsn_step :
  assert property (@(posedge clk) rst_n |-> bsn_ok)
  else $error("tro_switch_sched: BSN out of sequence");

  a_queue_state :
  assert property (@(posedge clk) rst_n |-> &queue_state_ok)
  else $error("tro_switch_sched: queue count or busy flag differs from the queued flits");

  a_pop_one :
  assert property (@(posedge clk) rst_n |-> $onehot0(pop_hit_reg))
  else $error("tro_switch_sched: more than one queue popped in a cycle");

  a_backlog :
  assert property (@(posedge clk) rst_n |-> &queue_order_ok)
  else $error("tro_switch_sched: backlog differs from the queued flits");

  // Responses first, and requests get one grant in eight while they wait
  genvar out;
  generate
    for (out = 0; out < BUNDLES; out++) begin : g_out
      a_response_first :
      assert property (@(posedge clk) rst_n && fire && out_grant[out] && !out_response[out]
          && flow_eligible[out*Vcs+1] |-> model_run[out] == 7)
      else $error("tro_switch_sched: request granted ahead of a response at output %0d", out);

      a_request_share :
      assert property (@(posedge clk) rst_n |-> model_run[out] <= 7)
      else $error("tro_switch_sched: requests waited %0d responses at output %0d", model_run[out], out);
    end
  endgenerate

endmodule

bind tro_switch_sched tro_switch_sched_chk #(
    .PATHS  (PATHS),
    .BUNDLES(BUNDLES),
    .SLOTS  (SLOTS)
) u_tro_switch_sched_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .bundle_init   (bundle_init),
    .bundle_flush  (bundle_flush),
    .s_rel_valid   (s_rel_valid),
    .s_rel_ready   (s_rel_ready),
    .s_rel         (s_rel),
    .out_room      (out_room),
    .m_grant_valid (m_grant_valid),
    .m_grant_ready (m_grant_ready),
    .m_grant_desc  (m_grant_desc),
    .backlog       (backlog),
    .free_valid    (free_valid),
    .fire          (fire),
    .flow_grant    (flow_grant),
    .flow_eligible (flow_eligible),
    .flow_credit_ok(flow_credit_ok),
    .flow_limit_ok (flow_limit_ok),
    .out_grant     (out_grant),
    .out_response  (out_response),
    .queue_grant   (queue_grant),
    .queue_busy    (queue_busy),
    .count_reg     (count_reg),
    .empty_reg     (empty_reg),
    .single_reg    (single_reg),
    .pop_hit_reg   (pop_hit_reg),
    .grant_slot    (grant_slot),
    .grant_bsn     (grant_bsn),
    .enqueue       (enqueue),
    .out_valid_reg (out_valid_reg)
);

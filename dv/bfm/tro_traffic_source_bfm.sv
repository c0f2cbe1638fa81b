// Memory traffic source: requests and responses of random sizes and gaps

`include "tro_defs.vh"

module tro_traffic_source_bfm
  import tro_partner_codec_pkg::*;
#(
    parameter int SOURCE   = 0,
    parameter int SIZE_MAX = 4
) (
    input logic clk,
    input logic rst_n,

    output logic                      m_flit_valid,
    input  logic                      m_flit_ready,
    output logic                      m_flit_vc,
    output logic [   `TRO_NODE_W-1:0] m_flit_dest,
    output logic [`TRO_PAYLOAD_W-1:0] m_flit_payload
);

  localparam int VCS = `TRO_VCS;
  localparam int NODES = `TRO_NODES;

  // Settings
  bit enable = 1'b0;
  int gap_max = 4;
  int response_permille = 500;
  logic [NODES-1:0] dest_mask = '1;
  int flit_limit = -1;
  int size_limit = SIZE_MAX;

  // Progress
  int flits_sent[VCS];
  int transactions;
  int serial_of[VCS][NODES];

  tag_t tag;
  int remaining;
  int gap;

  // Each source draws from a generator of its own, seeded from the run's seed
  // and its source number, because a simulator may seed the processes of
  // every instance alike and the sources would then repeat one another
  int unsigned random_state;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = (32'h9e37_79b9 * (SOURCE + 1)) ^ (32'h85eb_ca6b * seed);
    if (random_state == 0) random_state = 1;
  end

  function automatic int unsigned draw();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int pick_dest();
    int dest;
    if (dest_mask == 0) return 0;
    do dest = int'(draw() % NODES); while (!dest_mask[dest]);
    return dest;
  endfunction

  task automatic present();
    m_flit_valid <= 1'b1;
    m_flit_vc <= tag.vc;
    m_flit_dest <= `TRO_NODE_W'(tag.dest);
    m_flit_payload <= make_payload(tag);
  endtask

  // A transaction is one to SIZE_MAX flits to one destination on one VC:
  // a read request is one flit, a write request or a read response carries data
  task automatic start_transaction();
    tag.source = SOURCE;
    tag.vc = (draw() % 1000) < response_permille;
    tag.dest = pick_dest();
    tag.count = tag.vc || draw() % 2 == 1 ? 1 + int'(draw() % size_limit) : 1;
    tag.index = 0;
    tag.transaction = transactions;
    tag.serial = serial_of[tag.vc][tag.dest];
    transactions++;
    remaining = tag.count;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      m_flit_valid <= 1'b0;
      m_flit_vc <= 1'b0;
      m_flit_dest <= '0;
      m_flit_payload <= '0;
      for (int vc = 0; vc < VCS; vc++) begin
        flits_sent[vc] = 0;
        for (int n = 0; n < NODES; n++) serial_of[vc][n] = 0;
      end
      transactions = 0;
      remaining = 0;
      gap = 0;
    end else begin
      if (m_flit_valid && m_flit_ready) begin
        flits_sent[tag.vc]++;
        serial_of[tag.vc][tag.dest]++;
        remaining--;
        m_flit_valid <= 1'b0;
        if (remaining > 0) begin
          tag.index++;
          tag.serial = serial_of[tag.vc][tag.dest];
          present();
        end else begin
          gap = gap_max > 0 ? int'(draw() % (gap_max + 1)) : 0;
        end
      end else if (!m_flit_valid) begin
        if (gap > 0) begin
          gap--;
        end else if (enable && (flit_limit < 0 || flits_sent[0] + flits_sent[1] < flit_limit)) begin
          start_transaction();
          present();
        end
      end
    end
  end

endmodule

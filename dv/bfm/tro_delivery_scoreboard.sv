// Delivery scoreboard: exactly-once, in-order delivery per source, VC and destination

`include "tro_defs.vh"

module tro_delivery_scoreboard
  import tro_partner_codec_pkg::*;
#(
    parameter int SENDERS = 2,
    parameter int RECEIVERS = 2,
    parameter string NAME = "scoreboard"
) (
    input logic clk,
    input logic rst_n,

    // Flits taken from the sources
    input logic [               SENDERS-1:0] s_sent_valid,
    input logic [SENDERS*`TRO_PAYLOAD_W-1:0] s_sent_payload,

    // Flits delivered at the far ends
    input logic [               RECEIVERS-1:0] s_got_valid,
    input logic [               RECEIVERS-1:0] s_got_vc,
    input logic [   RECEIVERS*`TRO_NODE_W-1:0] s_got_dest,
    input logic [RECEIVERS*`TRO_PAYLOAD_W-1:0] s_got_payload
);

  localparam int SOURCES_MAX = 16;
  localparam int STREAMS = SOURCES_MAX * `TRO_VCS * `TRO_NODES;
  localparam int ANY = -1;
  localparam int REPORT_LIMIT = 20;

  // Expected receiver of each source's flits, or of each destination
  int receiver_of_source[SOURCES_MAX];
  int receiver_of_dest[`TRO_NODES];

  int expected[STREAMS][$];

  // Progress: when each expected flit was taken, and each stream's last
  // delivery, in cycles of this scoreboard
  longint now;
  longint taken_at[STREAMS][$];
  longint last_delivery[STREAMS];
  longint longest_wait[`TRO_VCS];
  int longest_wait_stream[`TRO_VCS];

  // Flits an initialization of the bundle may discard: the first
  // may_lose[stream] entries of each queue
  int may_lose[STREAMS];
  int discarded;
  int sent;
  int delivered;
  int passed;
  int failed;
  int lost;
  int duplicated;
  int reordered;
  int corrupted;
  int misrouted;

  initial begin
    for (int s = 0; s < SOURCES_MAX; s++) receiver_of_source[s] = ANY;
    for (int n = 0; n < `TRO_NODES; n++) receiver_of_dest[n] = ANY;
  end

  function automatic int stream_of(input tag_t tag);
    return (tag.source * `TRO_VCS + int'(tag.vc)) * `TRO_NODES + tag.dest;
  endfunction

  task automatic fail(input string what);
    failed++;
    if (failed <= REPORT_LIMIT) $display("%s: ERROR at %0t: %s", NAME, $time, what);
  endtask

  task automatic take_sent(input payload_t payload);
    tag_t tag;
    if (!read_tag(payload, tag) || tag.source >= SOURCES_MAX) begin
      fail("source sent a flit without a valid tag");
      return;
    end
    sent++;
    expected[stream_of(tag)].push_back(tag.serial);
    taken_at[stream_of(tag)].push_back(now);
  endtask

  // Exactly-once delivery holds only between initializations of a bundle, so
  // what is outstanding now may be missing, but never reordered or doubled
  task automatic allow_initialization_loss();
    foreach (expected[stream]) may_lose[stream] = expected[stream].size();
  endtask

  // A stream waits from its last delivery, or from when its oldest expected
  // flit was taken if that is later, until its next delivery
  function automatic longint wait_of(input int stream);
    if (taken_at[stream].size() == 0) return 0;
    return now - (taken_at[stream][0] > last_delivery[stream] ?
                  taken_at[stream][0] : last_delivery[stream]);
  endfunction

  task automatic note_wait(input int stream);
    int vc;
    longint waited;
    vc = (stream / `TRO_NODES) % `TRO_VCS;
    waited = wait_of(stream);
    if (waited > longest_wait[vc]) begin
      longest_wait[vc] = waited;
      longest_wait_stream[vc] = stream;
    end
  endtask

  // Longest waits from here on. A stream already waiting counts in full at
  // its next delivery or look.
  task automatic clear_waits();
    for (int vc = 0; vc < `TRO_VCS; vc++) begin
      longest_wait[vc] = 0;
      longest_wait_stream[vc] = -1;
    end
  endtask

  // Waits of the streams still waiting now, taken into the longest
  task automatic note_open_waits();
    foreach (expected[stream]) if (expected[stream].size() != 0) note_wait(stream);
  endtask

  task automatic take_delivered(input int receiver, input bit vc, input int dest,
                                input payload_t payload);
    tag_t tag;
    int   stream;
    int   found;
    delivered++;
    if (!read_tag(payload, tag) || tag.source >= SOURCES_MAX) begin
      corrupted++;
      fail($sformatf("receiver %0d: delivered payload does not match its tag", receiver));
      return;
    end
    if (tag.vc != vc || tag.dest != dest) begin
      corrupted++;
      fail($sformatf(
           "receiver %0d: header VC %0d dest %0d, payload says VC %0d dest %0d",
           receiver,
           vc,
           dest,
           tag.vc,
           tag.dest
           ));
    end
    if ((receiver_of_source[tag.source] != ANY && receiver_of_source[tag.source] != receiver) ||
        (receiver_of_dest[tag.dest] != ANY && receiver_of_dest[tag.dest] != receiver)) begin
      misrouted++;
      fail($sformatf("source %0d dest %0d delivered at receiver %0d", tag.source, tag.dest, receiver
           ));
    end

    stream = stream_of(tag);
    found  = -1;
    for (int i = 0; i < expected[stream].size(); i++)
      if (expected[stream][i] == tag.serial) found = i;

    // In order, possibly behind flits an initialization discarded
    if (found >= 0 && found <= may_lose[stream]) begin
      discarded += found;
      may_lose[stream] -= found;
      for (int i = 0; i < found; i++) void'(taken_at[stream].pop_front());
      note_wait(stream);
      last_delivery[stream] = now;
      void'(taken_at[stream].pop_front());
      for (int i = 0; i <= found; i++) void'(expected[stream].pop_front());
      if (may_lose[stream] > 0) may_lose[stream]--;
      passed++;
      return;
    end
    if (found > 0) begin
      reordered++;
      expected[stream].delete(found);
      taken_at[stream].delete(found);
      fail($sformatf(
           "source %0d VC %0d dest %0d: serial %0d overtook %0d",
           tag.source,
           tag.vc,
           tag.dest,
           tag.serial,
           expected[stream][0]
           ));
    end else begin
      duplicated++;
      fail($sformatf(
           "source %0d VC %0d dest %0d: serial %0d delivered again or never sent",
           tag.source,
           tag.vc,
           tag.dest,
           tag.serial
           ));
    end
  endtask

  // Flits still expected are lost
  task automatic final_check();
    foreach (expected[stream]) begin
      discarded += may_lose[stream];
      repeat (may_lose[stream]) begin
        void'(expected[stream].pop_front());
        void'(taken_at[stream].pop_front());
      end
      may_lose[stream] = 0;
      if (expected[stream].size() == 0) continue;
      lost += expected[stream].size();
      fail($sformatf(
           "stream %0d (source %0d VC %0d dest %0d): %0d flits never delivered, first %0d",
           stream,
           stream / (`TRO_VCS * `TRO_NODES),
           (stream / `TRO_NODES) % `TRO_VCS,
           stream % `TRO_NODES,
           expected[stream].size(),
           expected[stream][0]
           ));
    end
    $display(
        "%s: %0d sent, %0d delivered, %0d discarded by initialization, %0d lost, %0d duplicated, %0d reordered, %0d corrupted, %0d misrouted",
        NAME, sent, delivered, discarded, lost, duplicated, reordered, corrupted, misrouted);
  endtask

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (expected[stream]) count += expected[stream].size() - may_lose[stream];
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (expected[stream]) begin
        expected[stream].delete();
        taken_at[stream].delete();
        may_lose[stream] = 0;
        last_delivery[stream] = 0;
      end
      now = 0;
      clear_waits();
      discarded = 0;
      sent = 0;
      delivered = 0;
      passed = 0;
      failed = 0;
      lost = 0;
      duplicated = 0;
      reordered = 0;
      corrupted = 0;
      misrouted = 0;
    end else begin
      now++;
      for (int s = 0; s < SENDERS; s++)
      if (s_sent_valid[s]) take_sent(s_sent_payload[s*`TRO_PAYLOAD_W+:`TRO_PAYLOAD_W]);
      for (int r = 0; r < RECEIVERS; r++)
      if (s_got_valid[r])
        take_delivered(r, s_got_vc[r], int'(s_got_dest[r*`TRO_NODE_W+:`TRO_NODE_W]),
                       s_got_payload[r*`TRO_PAYLOAD_W+:`TRO_PAYLOAD_W]);
    end
  end

endmodule

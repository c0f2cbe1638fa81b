`include "tro_defs.vh"

// Assertions of the escalation queue: answers, copies, loads and the life of
// every granted block
module tro_esc_queue_chk #(
    parameter int PATHS    = 8,
    parameter int ENTRIES  = 4,
    parameter int DECODERS = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                PATHS-1:0] s_esc_req,
    input logic [ PATHS*`TRO_ESC_TAG_W-1:0] s_esc_tag,
    input logic [                PATHS-1:0] s_esc_grant,
    input logic [                PATHS-1:0] s_esc_refuse,
    input logic [                PATHS-1:0] s_esc_valid,
    input logic [                PATHS-1:0] s_esc_ready,
    input logic [PATHS*`TRO_BEAT_IDX_W-1:0] s_esc_beat,
    input logic [    PATHS*`TRO_HOLD_W-1:0] s_esc_data,
    input logic [                PATHS-1:0] s_esc_abort,
    input logic [             DECODERS-1:0] m_load_valid,
    input logic [             DECODERS-1:0] m_load_ready,
    input logic [      `TRO_BEAT_IDX_W-1:0] m_load_beat,
    input logic [          `TRO_HOLD_W-1:0] m_load_data,
    input logic [      `TRO_SOFT_TAG_W-1:0] m_load_tag,
    input logic [                      2:0] occupancy,
    input logic                             stat_refuse,
    // Internal state
    input logic [              ENTRIES-1:0] busy,
    input logic [              ENTRIES-1:0] granted_entries,
    input logic [              ENTRIES-1:0] candidate,
    input logic                             load_start,
    input logic [      $clog2(ENTRIES)-1:0] load_pick
);

  localparam int BEATS = `TRO_BLOCK_BEATS;
  localparam int TAG_W = `TRO_ESC_TAG_W;
  localparam int BEAT_W = `TRO_BEAT_IDX_W;
  localparam int HOLD_W = `TRO_HOLD_W;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  typedef struct {
    int path;
    logic [TAG_W-1:0] tag;
    logic [HOLD_W-1:0] words[BEATS];
    int next_beat;
    bit complete;
    longint seq;
    longint serial;
  } block_t;

  // Granted blocks still held by the queue, in grant order. A load names its
  // block by serial number, because an abort can delete an older block while
  // the load runs and shift every index behind it.
  block_t blocks[$];
  longint cycle;
  longint next_serial;
  logic [DECODERS-1:0] load_accept;
  longint load_serial;
  int expected_load_beat;
  longint entry_seq[ENTRIES];
  logic [PATHS-1:0] ready_before;
  logic [PATHS-1:0] copy_ends;

  assign load_accept = m_load_valid & m_load_ready;

  always_comb begin
    for (int p = 0; p < PATHS; p++) begin
      copy_ends[p] = s_esc_abort[p] ||
          (s_esc_valid[p] && s_esc_ready[p] && s_esc_beat[p*BEAT_W+:BEAT_W] == LAST_BEAT);
    end
  end

  function automatic int find_copy(int path);
    for (int k = 0; k < blocks.size(); k++) begin
      if (blocks[k].path == path && !blocks[k].complete) return k;
    end
    return -1;
  endfunction

  function automatic int find_loaded(logic [`TRO_SOFT_TAG_W-1:0] soft_tag);
    for (int k = 0; k < blocks.size(); k++) begin
      if (blocks[k].complete && {3'(blocks[k].path), blocks[k].tag} == soft_tag) return k;
    end
    return -1;
  endfunction

  function automatic int find_serial(longint serial);
    for (int k = 0; k < blocks.size(); k++) begin
      if (blocks[k].serial == serial) return k;
    end
    return -1;
  endfunction

  // Reference of the granted blocks. Each cycle first checks the signals
  // against the blocks held after the previous cycle, then applies the cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      blocks.delete();
      cycle = 0;
      next_serial = 0;
      load_serial = -1;
      expected_load_beat = 0;
      ready_before = '0;
    end else begin
      cycle++;

      a_occupancy_model :
      assert (int'(occupancy) == blocks.size())
      else $error("tro_esc_queue: occupancy %0d, model holds %0d", occupancy, blocks.size());

      for (int p = 0; p < PATHS; p++) begin
        a_no_request_while_copying :
        assert (!s_esc_req[p] || find_copy(p) < 0)
        else $error("tro_esc_queue: path %0d requests with a copy open", p);

        a_abort_open :
        assert (!s_esc_abort[p] || find_copy(p) >= 0)
        else $error("tro_esc_queue: path %0d aborts without an open copy", p);

        a_ready_open :
        assert (!s_esc_ready[p] || find_copy(p) >= 0)
        else $error("tro_esc_queue: ready to path %0d without an open copy", p);
      end

      // Oldest complete entry goes first
      if (load_start) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          a_oldest_first :
          assert (!candidate[entry] || entry_seq[entry] >= entry_seq[load_pick])
          else $error("tro_esc_queue: entry %0d loaded ahead of older entry %0d", load_pick, entry);
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (granted_entries[entry]) entry_seq[entry] = cycle;
      end

      // The write port goes to the oldest open copy
      for (int p = 0; p < PATHS; p++) begin
        if (s_esc_ready[p] && !ready_before[p]) begin
          int k;
          k = find_copy(p);
          for (int m = 0; m < blocks.size(); m++) begin
            if (k >= 0 && m != k && !blocks[m].complete) begin
              a_port_oldest :
              assert (blocks[m].seq >= blocks[k].seq)
              else
                $error(
                    "tro_esc_queue: write port to path %0d ahead of the older copy of path %0d",
                    p,
                    blocks[m].path
                );
            end
          end
        end
      end
      ready_before = s_esc_ready;

      // Copy words and aborts
      for (int p = 0; p < PATHS; p++) begin
        int k;
        k = find_copy(p);
        if (s_esc_valid[p] && s_esc_ready[p]) begin
          a_word_open :
          assert (k >= 0)
          else $error("tro_esc_queue: word taken from path %0d without an open copy", p);
          if (k >= 0) begin
            a_word_order :
            assert (int'(s_esc_beat[p*BEAT_W+:BEAT_W]) == blocks[k].next_beat)
            else
              $error(
                  "tro_esc_queue: path %0d word %0d taken, %0d expected",
                  p,
                  s_esc_beat[p*BEAT_W+:BEAT_W],
                  blocks[k].next_beat
              );
            blocks[k].words[blocks[k].next_beat] = s_esc_data[p*HOLD_W+:HOLD_W];
            blocks[k].next_beat++;
            if (blocks[k].next_beat == BEATS) blocks[k].complete = 1'b1;
          end
        end
        if (s_esc_abort[p]) begin
          k = find_copy(p);
          if (k >= 0) blocks.delete(k);
        end
      end

      // Loads
      for (int dec = 0; dec < DECODERS; dec++) begin
        if (load_accept[dec]) begin
          int load_block;
          if (m_load_beat == 0) begin
            load_block = find_loaded(m_load_tag);
            a_load_known :
            assert (load_block >= 0)
            else $error("tro_esc_queue: load of tag %h that no complete copy holds", m_load_tag);
            load_serial = (load_block >= 0) ? blocks[load_block].serial : -1;
            expected_load_beat = 0;
          end
          load_block = find_serial(load_serial);
          a_load_kept :
          assert (load_serial < 0 || load_block >= 0)
          else $error("tro_esc_queue: load beat %0d of a block no longer held", m_load_beat);
          a_load_order :
          assert (int'(m_load_beat) == expected_load_beat)
          else
            $error("tro_esc_queue: load beat %0d, %0d expected", m_load_beat, expected_load_beat);
          if (load_block >= 0) begin
            a_load_data :
            assert (m_load_data == blocks[load_block].words[m_load_beat])
            else $error("tro_esc_queue: load beat %0d data differs from its copy", m_load_beat);
          end
          expected_load_beat++;
          if (m_load_beat == LAST_BEAT && load_block >= 0) begin
            blocks.delete(load_block);
            load_serial = -1;
          end
        end
      end

      // New grants
      for (int p = 0; p < PATHS; p++) begin
        if (s_esc_grant[p]) begin
          block_t fresh;
          fresh.path = p;
          fresh.tag = s_esc_tag[p*TAG_W+:TAG_W];
          fresh.next_beat = 0;
          fresh.complete = 1'b0;
          fresh.seq = cycle;
          fresh.serial = next_serial;
          next_serial++;
          blocks.push_back(fresh);
        end
      end
    end
  end

  // Reset and answers
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(|s_esc_grant) && !(|s_esc_refuse) &&
      !(|s_esc_ready) && !(|m_load_valid))
  else $error("tro_esc_queue: transfer offered in reset");

  a_answer_same_cycle :
  assert property (@(posedge clk) rst_n |-> (s_esc_grant | s_esc_refuse) == s_esc_req)
  else $error("tro_esc_queue: request %b not answered in its cycle", s_esc_req);

  a_answer_once :
  assert property (@(posedge clk) rst_n |-> (s_esc_grant & s_esc_refuse) == '0)
  else $error("tro_esc_queue: grant and refuse together");

  a_grant_room :
  assert property (@(posedge clk) rst_n |-> $countones(s_esc_grant) + int'(occupancy) <= ENTRIES)
  else $error("tro_esc_queue: more grants than free entries");

  a_refuse_full :
  assert property (@(posedge clk) rst_n && (|s_esc_refuse) |-> $countones(
      s_esc_grant
  ) + int'(occupancy) == ENTRIES)
  else $error("tro_esc_queue: refused with an entry free");

  a_refuse_count :
  assert property (@(posedge clk) rst_n |=> !rst_n || stat_refuse == $past(|s_esc_refuse))
  else $error("tro_esc_queue: refusal count out of step");

  a_entry_given_free :
  assert property (@(posedge clk) rst_n |-> (granted_entries & busy) == '0)
  else $error("tro_esc_queue: entry %b given while taken", granted_entries & busy);

  a_grants_have_entries :
  assert property (@(posedge clk) rst_n |-> $countones(granted_entries) == $countones(s_esc_grant))
  else $error("tro_esc_queue: grants and entries given differ");

  // Copies
  a_port_kept :
  assert property (@(posedge clk) rst_n && (|(s_esc_ready & ~copy_ends)) |=> !rst_n ||
      s_esc_ready == $past(
      s_esc_ready
  ))
  else $error("tro_esc_queue: write port taken from copy %b before its end", $past(s_esc_ready));

  a_one_word_a_cycle :
  assert property (@(posedge clk) rst_n |-> $onehot0(s_esc_valid & s_esc_ready))
  else $error("tro_esc_queue: two copy words in one cycle");

  // Loads
  a_load_one :
  assert property (@(posedge clk) rst_n |-> $onehot0(m_load_valid))
  else $error("tro_esc_queue: two decoders loaded at once");

  a_load_held :
  assert property (@(posedge clk) rst_n && (|(m_load_valid & ~m_load_ready)) |=> !rst_n ||
      (m_load_valid == $past(
      m_load_valid
  ) && $stable(
      m_load_beat
  ) && $stable(
      m_load_data
  ) && $stable(
      m_load_tag
  )))
  else $error("tro_esc_queue: load beat withdrawn or changed before it was taken");

  a_occupancy_range :
  assert property (@(posedge clk) rst_n |-> int'(occupancy) <= ENTRIES)
  else $error("tro_esc_queue: occupancy %0d", occupancy);

endmodule

bind tro_esc_queue tro_esc_queue_chk #(
    .PATHS   (PATHS),
    .ENTRIES (ENTRIES),
    .DECODERS(DECODERS)
) u_tro_esc_queue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_esc_req      (s_esc_req),
    .s_esc_tag      (s_esc_tag),
    .s_esc_grant    (s_esc_grant),
    .s_esc_refuse   (s_esc_refuse),
    .s_esc_valid    (s_esc_valid),
    .s_esc_ready    (s_esc_ready),
    .s_esc_beat     (s_esc_beat),
    .s_esc_data     (s_esc_data),
    .s_esc_abort    (s_esc_abort),
    .m_load_valid   (m_load_valid),
    .m_load_ready   (m_load_ready),
    .m_load_beat    (m_load_beat),
    .m_load_data    (m_load_data),
    .m_load_tag     (m_load_tag),
    .occupancy      (occupancy),
    .stat_refuse    (stat_refuse),
    .busy           (busy_reg),
    .granted_entries(entry_granted),
    .candidate      (candidate),
    .load_start     (load_start),
    .load_pick      (oldest_entry)
);

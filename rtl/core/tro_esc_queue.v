`include "tro_defs.vh"

module tro_esc_queue #(
    parameter PATHS    = `TRO_PATHS,
    parameter ENTRIES  = `TRO_ESC_ENTRIES,
    parameter DECODERS = `TRO_SOFT_DECODERS
) (
    input wire clk,
    input wire rst_n,

    // Escalation copies from the paths
    input  wire [                PATHS-1:0] s_esc_req,
    input  wire [ PATHS*`TRO_ESC_TAG_W-1:0] s_esc_tag,
    output wire [                PATHS-1:0] s_esc_grant,
    output wire [                PATHS-1:0] s_esc_refuse,
    input  wire [                PATHS-1:0] s_esc_valid,
    output wire [                PATHS-1:0] s_esc_ready,
    input  wire [PATHS*`TRO_BEAT_IDX_W-1:0] s_esc_beat,
    input  wire [    PATHS*`TRO_HOLD_W-1:0] s_esc_data,
    input  wire [                PATHS-1:0] s_esc_abort,

    // Block loads into the soft decoders
    output wire [       DECODERS-1:0] m_load_valid,
    input  wire [       DECODERS-1:0] m_load_ready,
    output wire [`TRO_BEAT_IDX_W-1:0] m_load_beat,
    output wire [    `TRO_HOLD_W-1:0] m_load_data,
    output wire [`TRO_SOFT_TAG_W-1:0] m_load_tag,

    // Status
    output wire [2:0] occupancy,
    output wire       stat_refuse,
    output wire [3:0] stat_refuse_count
);

  // Escalation queue shared by the paths. Every request is answered in its
  // first cycle: the requesters are ranked round robin and as many as there
  // are free entries are granted, the rest refused. Copies are written through
  // a one-word register into a single-port entry RAM, one whole copy after
  // another, and complete entries are read out oldest first into whichever
  // decoder is free.

  function integer clog2;
    input integer value;
    integer rest;
    begin
      clog2 = 0;
      for (rest = value - 1; rest > 0; rest = rest >> 1) clog2 = clog2 + 1;
    end
  endfunction

  localparam PATH_W = (PATHS > 1) ? clog2(PATHS) : 1;
  localparam ENTRY_W = (ENTRIES > 1) ? clog2(ENTRIES) : 1;
  localparam COUNT_W = clog2(PATHS + 1);
  localparam BEAT_W = `TRO_BEAT_IDX_W;
  localparam TAG_W = `TRO_ESC_TAG_W;
  localparam HOLD_W = `TRO_HOLD_W;
  localparam WORDS = `TRO_BLOCK_BEATS;
  localparam RAM_DEPTH = ENTRIES * WORDS;
  localparam RAM_ADDR_W = ENTRY_W + BEAT_W;
  localparam integer LAST_WORD_INDEX = WORDS - 1;
  localparam [BEAT_W-1:0] LAST_WORD = LAST_WORD_INDEX[BEAT_W-1:0];

  integer i;
  integer j;

  // Entry state
  reg [ENTRIES-1:0] busy_reg;
  reg [ENTRIES-1:0] complete_reg;
  reg [ENTRIES-1:0] loading_reg;
  reg [ENTRIES*ENTRIES-1:0] older_reg;
  reg [PATH_W-1:0] entry_path_reg[0:ENTRIES-1];
  reg [TAG_W-1:0] entry_tag_reg[0:ENTRIES-1];

  // Copies in progress, one per path at most
  reg [PATHS-1:0] copy_open_reg;
  reg [ENTRY_W-1:0] copy_entry_reg[0:PATHS-1];

  // Requester ranks. ahead_reg[i*PATHS+j] is set when path j comes before
  // path i in the current round-robin order, so no rotation sits in the
  // answer path. A rank is kept as a saturating thermometer (bit k set when
  // at least k + 1 requests are ahead), merged over a balanced tree, and is
  // only ever compared with constants under a registered one-hot count of
  // free entries. Counting busy entries and comparing two sums in the
  // answer cycle left no time for the path's own logic behind the answer.
  localparam LEAVES = 1 << PATH_W;
  localparam RANK_T = ENTRIES + 1;

  reg [PATH_W-1:0] first_reg;
  reg [PATHS*PATHS-1:0] ahead_reg;
  reg [ENTRIES:0] free_onehot_reg;
  reg [RANK_T-1:0] node[1:2*LEAVES-1];
  reg [RANK_T-1:0] ahead_count[0:PATHS-1];
  reg [COUNT_W-1:0] free_count;
  reg [COUNT_W-1:0] free_rank[0:ENTRIES-1];
  wire [PATHS-1:0] request = s_esc_req & {PATHS{rst_n}};
  reg [PATHS-1:0] grant;
  reg [PATHS-1:0] refuse;
  integer k;
  integer n;

  function [RANK_T-1:0] merge;
    input [RANK_T-1:0] left;
    input [RANK_T-1:0] right;
    integer x;
    integer y;
    begin
      merge = left | right;
      for (x = 0; x < RANK_T; x = x + 1) begin
        for (y = 0; x + y + 1 < RANK_T; y = y + 1) begin
          merge[x+y+1] = merge[x+y+1] | (left[x] & right[y]);
        end
      end
    end
  endfunction

  // Thermometer rank equal to a value from 0 to ENTRIES
  function rank_is;
    input [RANK_T-1:0] count;
    input integer value;
    begin
      if (value == 0) begin
        rank_is = !count[0];
      end else begin
        rank_is = count[value-1] && !count[value];
      end
    end
  endfunction

  always @* begin
    free_count = {COUNT_W{1'b0}};
    for (j = 0; j < ENTRIES; j = j + 1) begin
      free_rank[j] = free_count;
      free_count   = free_count + {{(COUNT_W - 1) {1'b0}}, !busy_reg[j]};
    end
    for (i = 0; i < PATHS; i = i + 1) begin
      for (n = 1; n < 2 * LEAVES; n = n + 1) begin
        node[n] = {RANK_T{1'b0}};
      end
      for (j = 0; j < PATHS; j = j + 1) begin
        node[LEAVES+j][0] = request[j] && ahead_reg[i*PATHS+j];
      end
      for (n = LEAVES - 1; n > 0; n = n - 1) begin
        node[n] = merge(node[2*n], node[2*n+1]);
      end
      ahead_count[i] = node[1];
      grant[i] = 1'b0;
      for (k = 1; k <= ENTRIES; k = k + 1) begin
        grant[i] = grant[i] || (free_onehot_reg[k] && !ahead_count[i][k-1]);
      end
      grant[i]  = grant[i] && request[i];
      refuse[i] = request[i] && !grant[i];
    end
  end

  // The request of rank r takes the free entry of rank r
  reg [ENTRIES-1:0] grant_entry[0:PATHS-1];
  reg [ENTRIES-1:0] entry_granted;
  reg [PATH_W-1:0] entry_new_path[0:ENTRIES-1];
  reg [TAG_W-1:0] entry_new_tag[0:ENTRIES-1];
  reg [ENTRY_W-1:0] path_new_entry[0:PATHS-1];

  always @* begin
    entry_granted = {ENTRIES{1'b0}};
    for (j = 0; j < ENTRIES; j = j + 1) begin
      entry_new_path[j] = {PATH_W{1'b0}};
      entry_new_tag[j]  = {TAG_W{1'b0}};
    end
    for (i = 0; i < PATHS; i = i + 1) begin
      path_new_entry[i] = {ENTRY_W{1'b0}};
      for (j = 0; j < ENTRIES; j = j + 1) begin
        grant_entry[i][j] = 1'b0;
        for (k = 0; k < ENTRIES; k = k + 1) begin
          grant_entry[i][j] = grant_entry[i][j] ||
              ((free_rank[j] == k[COUNT_W-1:0]) && rank_is(ahead_count[i], k));
        end
        grant_entry[i][j] = grant_entry[i][j] && grant[i] && !busy_reg[j];
        if (grant_entry[i][j]) begin
          path_new_entry[i] = path_new_entry[i] | j[ENTRY_W-1:0];
          entry_new_path[j] = entry_new_path[j] | i[PATH_W-1:0];
          entry_new_tag[j]  = entry_new_tag[j] | s_esc_tag[i*TAG_W+:TAG_W];
        end
      end
      entry_granted = entry_granted | grant_entry[i];
    end
  end

  // The first refused request leads the order. The order moves a cycle
  // late to keep it off the request path, so a refusal in the next cycle
  // still ranks by the old order.
  reg any_refused;
  reg [PATH_W-1:0] first_refused;

  always @* begin
    any_refused   = |refuse;
    first_refused = {PATH_W{1'b0}};
    for (i = 0; i < PATHS; i = i + 1) begin
      for (k = 0; k <= ENTRIES; k = k + 1) begin
        if (refuse[i] && (free_count == k[COUNT_W-1:0]) && rank_is(ahead_count[i], k)) begin
          first_refused = first_refused | i[PATH_W-1:0];
        end
      end
    end
  end

  function [PATHS*PATHS-1:0] ahead_of;
    input [PATH_W-1:0] first;
    integer x;
    integer y;
    integer distance_x;
    integer distance_y;
    integer start;
    begin
      start = {{(32 - PATH_W) {1'b0}}, first};
      ahead_of = {PATHS * PATHS{1'b0}};
      for (x = 0; x < PATHS; x = x + 1) begin
        for (y = 0; y < PATHS; y = y + 1) begin
          distance_x = (x >= start) ? x - start : x + PATHS - start;
          distance_y = (y >= start) ? y - start : y + PATHS - start;
          ahead_of[x*PATHS+y] = distance_y < distance_x;
        end
      end
    end
  endfunction

  reg moved_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      moved_reg <= 1'b0;
      first_reg <= {PATH_W{1'b0}};
      ahead_reg <= ahead_of({PATH_W{1'b0}});
    end else begin
      moved_reg <= any_refused;
      if (any_refused) begin
        first_reg <= first_refused;
      end
      if (moved_reg) begin
        ahead_reg <= ahead_of(first_reg);
      end
    end
  end

  // Copy words: the write port belongs to one path at a time
  reg  [PATHS-1:0] owner_reg;
  wire [PATHS-1:0] ready = owner_reg & copy_open_reg & {PATHS{rst_n}};
  wire [PATHS-1:0] accept = s_esc_valid & ready;
  reg  [PATHS-1:0] accept_last;
  wire [PATHS-1:0] abort = s_esc_abort & copy_open_reg;

  always @* begin
    for (i = 0; i < PATHS; i = i + 1) begin
      accept_last[i] = accept[i] && (s_esc_beat[i*BEAT_W+:BEAT_W] == LAST_WORD);
    end
  end

  // Copy age. copy_older_reg[i*PATHS+j] is set when the copy of path j was
  // granted before that of path i, or in the same cycle and ranked ahead. A
  // row is written at every request, not only at a grant, to keep the
  // matrix off the answer path. The row of a refused request is never read,
  // because its path has no open copy until a grant writes the row again.
  reg [PATHS*PATHS-1:0] copy_older_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_older_reg <= {PATHS * PATHS{1'b0}};
    end else begin
      for (i = 0; i < PATHS; i = i + 1) begin
        for (j = 0; j < PATHS; j = j + 1) begin
          if (request[i]) begin
            copy_older_reg[i*PATHS+j] <= (i != j) &&
                (copy_open_reg[j] || (request[j] && ahead_reg[i*PATHS+j]));
          end else if (request[j]) begin
            copy_older_reg[i*PATHS+j] <= 1'b0;
          end
        end
      end
    end
  end

  // Next owner. A copy keeps the port until its last word or its abort, and
  // the port then goes to the oldest open copy. Copies granted together thus
  // finish one after another, so the first of them meet their hold deadlines.
  wire owner_keeps = |(owner_reg & copy_open_reg & ~accept_last & ~abort);
  wire [PATHS-1:0] others = copy_open_reg & ~owner_reg & ~abort;
  reg [PATHS-1:0] oldest_other;

  always @* begin
    for (i = 0; i < PATHS; i = i + 1) begin
      oldest_other[i] = others[i] && !(|(copy_older_reg[i*PATHS+:PATHS] & others));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg <= {PATHS{1'b0}};
    end else if (!owner_keeps) begin
      owner_reg <= oldest_other;
    end
  end

  // Write register in front of the RAM
  reg write_valid_reg;
  reg [RAM_ADDR_W-1:0] write_addr_reg;
  reg [HOLD_W-1:0] write_data_reg;
  reg [HOLD_W-1:0] owner_data;
  reg [RAM_ADDR_W-1:0] owner_addr;

  always @* begin
    owner_data = {HOLD_W{1'b0}};
    owner_addr = {RAM_ADDR_W{1'b0}};
    for (i = 0; i < PATHS; i = i + 1) begin
      owner_data = owner_data | (s_esc_data[i*HOLD_W+:HOLD_W] & {HOLD_W{owner_reg[i]}});
      owner_addr = owner_addr |
          ({copy_entry_reg[i], s_esc_beat[i*BEAT_W+:BEAT_W]} & {RAM_ADDR_W{owner_reg[i]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= |accept;
    end
  end

  always @(posedge clk) begin
    if (|accept) begin
      write_addr_reg <= owner_addr;
      write_data_reg <= owner_data;
    end
  end

  // Copy state per path
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_open_reg <= {PATHS{1'b0}};
    end else begin
      copy_open_reg <= (copy_open_reg & ~accept_last & ~abort) | grant;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PATHS; i = i + 1) begin
      if (grant[i]) begin
        copy_entry_reg[i] <= path_new_entry[i];
      end
    end
  end

  // Entries finished or abandoned by their copy
  reg [ENTRIES-1:0] entry_filled;
  reg [ENTRIES-1:0] entry_abandoned;

  always @* begin
    entry_filled = {ENTRIES{1'b0}};
    entry_abandoned = {ENTRIES{1'b0}};
    for (i = 0; i < PATHS; i = i + 1) begin
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (copy_open_reg[i] && (copy_entry_reg[i] == j[ENTRY_W-1:0])) begin
          entry_filled[j] = entry_filled[j] | accept_last[i];
          entry_abandoned[j] = entry_abandoned[j] | abort[i];
        end
      end
    end
  end

  // Load of the oldest complete entry
  reg load_active_reg;
  reg [ENTRY_W-1:0] load_entry_reg;
  reg [DECODERS-1:0] load_decoder_reg;
  reg [`TRO_SOFT_TAG_W-1:0] load_tag_reg;
  reg [BEAT_W:0] read_word_reg;
  reg [BEAT_W-1:0] capture_word_reg;
  reg read_arrive_reg;
  reg [BEAT_W-1:0] arrive_word_reg;
  reg out_valid_reg;
  reg [BEAT_W-1:0] out_beat_reg;
  reg [HOLD_W-1:0] out_data_reg;

  wire [ENTRIES-1:0] candidate = complete_reg & ~loading_reg;
  reg [ENTRIES-1:0] oldest;
  reg [ENTRY_W-1:0] oldest_entry;

  always @* begin
    oldest_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      oldest[i] = candidate[i];
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if ((j != i) && candidate[j] &&
            (older_reg[j*ENTRIES+i] || (!older_reg[i*ENTRIES+j] && (j < i)))) begin
          oldest[i] = 1'b0;
        end
      end
      if (oldest[i]) begin
        oldest_entry = oldest_entry | i[ENTRY_W-1:0];
      end
    end
  end

  wire [DECODERS-1:0] free_decoder = m_load_ready & (~m_load_ready + 1'b1);
  wire load_start = rst_n && !load_active_reg && (|candidate) && (|m_load_ready);
  wire load_accept = out_valid_reg && (|(m_load_ready & load_decoder_reg));
  wire load_done = load_accept && (out_beat_reg == LAST_WORD);

  reg [`TRO_SOFT_TAG_W-1:0] oldest_tag;

  always @* begin
    oldest_tag = {`TRO_SOFT_TAG_W{1'b0}};
    for (j = 0; j < ENTRIES; j = j + 1) begin
      if (oldest[j]) begin
        oldest_tag = oldest_tag | {entry_path_reg[j], entry_tag_reg[j]};
      end
    end
  end

  // Reads use the port in cycles without a write. A word that comes back
  // while the output register still holds an untaken word is dropped and read
  // again, and reads already issued behind it are ignored by their word number.
  wire read_issue = load_active_reg && !read_word_reg[BEAT_W] && !write_valid_reg;
  wire capture_match = read_arrive_reg && (arrive_word_reg == capture_word_reg);
  wire capture = capture_match && (!out_valid_reg || load_accept);
  wire capture_miss = capture_match && !capture;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_active_reg <= 1'b0;
      read_arrive_reg <= 1'b0;
      out_valid_reg   <= 1'b0;
    end else begin
      if (load_start) begin
        load_active_reg <= 1'b1;
      end else if (load_done) begin
        load_active_reg <= 1'b0;
      end
      read_arrive_reg <= read_issue;
      if (capture) begin
        out_valid_reg <= 1'b1;
      end else if (load_accept) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_start) begin
      load_entry_reg   <= oldest_entry;
      load_decoder_reg <= free_decoder;
      load_tag_reg     <= oldest_tag;
      read_word_reg    <= {(BEAT_W + 1) {1'b0}};
      capture_word_reg <= {BEAT_W{1'b0}};
    end else begin
      if (capture_miss) begin
        read_word_reg <= {1'b0, capture_word_reg};
      end else if (read_issue) begin
        read_word_reg <= read_word_reg + 1'b1;
      end
      if (capture) begin
        capture_word_reg <= capture_word_reg + 1'b1;
      end
    end
    if (read_issue) begin
      arrive_word_reg <= read_word_reg[BEAT_W-1:0];
    end
  end

  // Entry RAM
  wire [HOLD_W-1:0] ram_rdata;

  tro_ram_sp #(
      .WIDTH (HOLD_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_entries (
      .clk  (clk),
      .en   (write_valid_reg || read_issue),
      .we   (write_valid_reg),
      .addr (write_valid_reg ? write_addr_reg : {load_entry_reg, read_word_reg[BEAT_W-1:0]}),
      .wdata(write_data_reg),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (capture) begin
      out_beat_reg <= arrive_word_reg;
      out_data_reg <= ram_rdata;
    end
  end

  // Entry state updates
  reg [ENTRIES-1:0] entry_loaded;

  always @* begin
    for (j = 0; j < ENTRIES; j = j + 1) begin
      entry_loaded[j] = load_done && (load_entry_reg == j[ENTRY_W-1:0]);
    end
  end

  wire [ENTRIES-1:0] busy_next = (busy_reg & ~entry_abandoned & ~entry_loaded) | entry_granted;
  reg  [COUNT_W-1:0] free_next_count;

  always @* begin
    free_next_count = {COUNT_W{1'b0}};
    for (j = 0; j < ENTRIES; j = j + 1) begin
      free_next_count = free_next_count + {{(COUNT_W - 1) {1'b0}}, !busy_next[j]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_onehot_reg <= {1'b1, {ENTRIES{1'b0}}};
    end else begin
      for (k = 0; k <= ENTRIES; k = k + 1) begin
        free_onehot_reg[k] <= ({{(32 - COUNT_W) {1'b0}}, free_next_count} == k);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= {ENTRIES{1'b0}};
      complete_reg <= {ENTRIES{1'b0}};
      loading_reg  <= {ENTRIES{1'b0}};
    end else begin
      busy_reg <= busy_next;
      complete_reg <= (complete_reg | entry_filled) & ~entry_loaded & ~entry_granted;
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (load_start && oldest[j]) begin
          loading_reg[j] <= 1'b1;
        end else if (entry_loaded[j] || entry_granted[j]) begin
          loading_reg[j] <= 1'b0;
        end
      end
    end
  end

  // A new entry is younger than every entry already held. The order is
  // updated a cycle after the grant to keep it off the request path, which is
  // safe because an entry is compared only once its copy is complete.
  reg [ENTRIES-1:0] aged_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aged_reg  <= {ENTRIES{1'b0}};
      older_reg <= {ENTRIES * ENTRIES{1'b0}};
    end else begin
      aged_reg <= entry_granted;
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (aged_reg[j]) begin
          for (i = 0; i < ENTRIES; i = i + 1) begin
            older_reg[j*ENTRIES+i] <= 1'b0;
            older_reg[i*ENTRIES+j] <= busy_reg[i] && !aged_reg[i];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < ENTRIES; j = j + 1) begin
      if (entry_granted[j]) begin
        entry_path_reg[j] <= entry_new_path[j];
        entry_tag_reg[j]  <= entry_new_tag[j];
      end
    end
  end

  // Refusal count
  reg refuse_reg;
  reg [3:0] refuse_count_reg;
  reg [3:0] refuse_count;

  always @* begin
    refuse_count = 4'd0;
    for (i = 0; i < PATHS; i = i + 1) begin
      refuse_count = refuse_count + {3'd0, refuse[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      refuse_reg       <= 1'b0;
      refuse_count_reg <= 4'd0;
    end else begin
      refuse_reg       <= any_refused;
      refuse_count_reg <= refuse_count;
    end
  end

  reg [2:0] occupancy_count;

  always @* begin
    occupancy_count = 3'd0;
    for (j = 0; j < ENTRIES; j = j + 1) begin
      occupancy_count = occupancy_count + {2'd0, busy_reg[j]};
    end
  end

  assign s_esc_grant  = grant;
  assign s_esc_refuse = refuse;
  assign s_esc_ready  = ready;
  assign m_load_valid = load_decoder_reg & {DECODERS{out_valid_reg && rst_n}};
  assign m_load_beat  = out_beat_reg;
  assign m_load_data  = out_data_reg;
  assign m_load_tag   = load_tag_reg;
  assign occupancy    = occupancy_count;
  assign stat_refuse  = rst_n && refuse_reg;
  assign stat_refuse_count = rst_n ? refuse_count_reg : 4'd0;

endmodule

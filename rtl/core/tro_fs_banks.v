`include "tro_defs.vh"

// Payload banks of the flit store: two groups of six single-port banks, beat
// k of a slot in bank k of its group. A transfer started in a group visits
// bank k k + 1 cycles after its start, so two starts in one group never meet
// on a bank. Writes take their words straight from the writer's port, and a
// reader gets word k on its own bus one cycle after bank k was read.
module tro_fs_banks #(
    parameter PATHS       = `TRO_PATHS,
    parameter WRITERS     = `TRO_PATHS + 1,
    parameter GROUP_SLOTS = `TRO_STORE_SLOTS / 2,
    parameter ADDR_W      = 8,
    parameter AGENT_W     = 4
) (
    input wire clk,
    input wire rst_n,

    // Transfer starts per group, in the grant cycle
    input wire [          1:0] start_valid,
    input wire [          1:0] start_write,
    input wire [2*AGENT_W-1:0] start_agent,
    input wire [ 2*ADDR_W-1:0] start_addr,

    // Writer words
    input wire [            WRITERS-1:0] s_wr_valid,
    input wire [WRITERS*`TRO_BEAT_W-1:0] s_wr_data,

    // Reader words
    output wire [            PATHS-1:0] s_rd_valid,
    output wire [PATHS*`TRO_BEAT_W-1:0] s_rd_data,

    // Last bank of a read is being read this cycle
    output wire [         1:0] read_last,
    output wire [2*ADDR_W-1:0] read_last_addr
);

  localparam GROUPS = 2;
  localparam BEATS = `TRO_STORE_BEATS;
  localparam STAGES = BEATS + 1;
  localparam BEAT_W = `TRO_BEAT_W;

  // Access pipeline per group, stage k at bank k
  reg [GROUPS*STAGES-1:0] stage_valid_reg;
  reg [GROUPS*STAGES-1:0] stage_write_reg;
  reg [GROUPS*STAGES*AGENT_W-1:0] stage_agent_reg;
  reg [GROUPS*STAGES*ADDR_W-1:0] stage_addr_reg;

  integer group_index;
  integer stage_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {(GROUPS * STAGES) {1'b0}};
      stage_write_reg <= {(GROUPS * STAGES) {1'b0}};
      stage_agent_reg <= {(GROUPS * STAGES * AGENT_W) {1'b0}};
      stage_addr_reg  <= {(GROUPS * STAGES * ADDR_W) {1'b0}};
    end else begin
      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
        stage_valid_reg[group_index*STAGES] <= start_valid[group_index];
        stage_write_reg[group_index*STAGES] <= start_write[group_index];
        stage_agent_reg[group_index*STAGES*AGENT_W+:AGENT_W] <=
            start_agent[group_index*AGENT_W+:AGENT_W];
        stage_addr_reg[group_index*STAGES*ADDR_W+:ADDR_W] <= start_addr[group_index*ADDR_W+:ADDR_W];
        for (stage_index = 1; stage_index < STAGES; stage_index = stage_index + 1) begin
          stage_valid_reg[group_index*STAGES+stage_index] <=
              stage_valid_reg[group_index*STAGES+stage_index-1];
          stage_write_reg[group_index*STAGES+stage_index] <=
              stage_write_reg[group_index*STAGES+stage_index-1];
          stage_agent_reg[(group_index*STAGES+stage_index)*AGENT_W+:AGENT_W] <=
              stage_agent_reg[(group_index*STAGES+stage_index-1)*AGENT_W+:AGENT_W];
          stage_addr_reg[(group_index*STAGES+stage_index)*ADDR_W+:ADDR_W] <=
              stage_addr_reg[(group_index*STAGES+stage_index-1)*ADDR_W+:ADDR_W];
        end
      end
    end
  end

  // Writer ports padded to every agent code, so a select never leaves the vector
  localparam AGENTS = 1 << AGENT_W;

  wire [AGENTS-1:0] padded_valid;
  wire [AGENTS*BEAT_W-1:0] padded_data;

  generate
    if (AGENTS > WRITERS) begin : g_pad
      assign padded_valid = {{(AGENTS - WRITERS) {1'b0}}, s_wr_valid};
      assign padded_data  = {{((AGENTS - WRITERS) * BEAT_W) {1'b0}}, s_wr_data};
    end else begin : g_exact
      assign padded_valid = s_wr_valid;
      assign padded_data  = s_wr_data;
    end
  endgenerate

  // Banks
  wire [GROUPS*BEATS*BEAT_W-1:0] bank_rdata;

  genvar group;
  genvar beat;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_bank
        localparam STAGE = group * STAGES + beat;

        wire [AGENT_W-1:0] agent = stage_agent_reg[STAGE*AGENT_W+:AGENT_W];
        wire is_write = stage_write_reg[STAGE];
        wire writer_valid = padded_valid[agent];
        wire [BEAT_W-1:0] writer_data = padded_data[agent*BEAT_W+:BEAT_W];
        wire enable = stage_valid_reg[STAGE] && (!is_write || writer_valid);

        tro_ram_sp #(
            .WIDTH (BEAT_W),
            .DEPTH (GROUP_SLOTS),
            .ADDR_W(ADDR_W)
        ) u_ram (
            .clk  (clk),
            .en   (enable),
            .we   (is_write),
            .addr (stage_addr_reg[STAGE*ADDR_W+:ADDR_W]),
            .wdata(writer_data),
            .rdata(bank_rdata[(group*BEATS+beat)*BEAT_W+:BEAT_W])
        );
      end

      assign read_last[group] = stage_valid_reg[group*STAGES+BEATS-1] &&
          !stage_write_reg[group*STAGES+BEATS-1];
      assign read_last_addr[group*ADDR_W+:ADDR_W] =
          stage_addr_reg[(group*STAGES+BEATS-1)*ADDR_W+:ADDR_W];
    end
  endgenerate

  // Read words to their readers, one word per reader a cycle. The hit of a
  // path on a bank is decoded from the stage before and held in flops, one
  // copy per 32 data bits, because a single hit net would drive every bit of
  // the word. The keep attribute stops synthesis from merging the copies.
  localparam COPY_W = 32;
  localparam COPIES = (BEAT_W + COPY_W - 1) / COPY_W;
  localparam HITS = PATHS * GROUPS * BEATS;

  reg [HITS-1:0] hit_next;
  reg [PATHS-1:0] rd_valid_next;
  (* keep *) reg [HITS*COPIES-1:0] hit_reg;
  reg [PATHS-1:0] rd_valid_reg;

  integer path_index;
  integer beat_index;
  integer hit_index;
  integer copy_index;

  // Hits of the next cycle
  always @(*) begin
    rd_valid_next = {PATHS{1'b0}};
    for (path_index = 0; path_index < PATHS; path_index = path_index + 1) begin
      for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
        for (beat_index = 0; beat_index < BEATS; beat_index = beat_index + 1) begin
          hit_index = (path_index * GROUPS + group_index) * BEATS + beat_index;
          hit_next[hit_index] = stage_valid_reg[group_index*STAGES+beat_index] &&
              !stage_write_reg[group_index*STAGES+beat_index] &&
              (stage_agent_reg[(group_index*STAGES+beat_index)*AGENT_W+:AGENT_W] ==
               path_index[AGENT_W-1:0]);
          rd_valid_next[path_index] = rd_valid_next[path_index] || hit_next[hit_index];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_reg <= {(HITS * COPIES) {1'b0}};
      rd_valid_reg <= {PATHS{1'b0}};
    end else begin
      for (hit_index = 0; hit_index < HITS; hit_index = hit_index + 1) begin
        for (copy_index = 0; copy_index < COPIES; copy_index = copy_index + 1) begin
          hit_reg[hit_index*COPIES+copy_index] <= hit_next[hit_index];
        end
      end
      rd_valid_reg <= rd_valid_next;
    end
  end

  // Word select, each part of a word by its own copy of the hits
  wire [PATHS*BEAT_W-1:0] rd_data;

  genvar path;
  genvar copy;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_reader
      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_part
        localparam LSB = copy * COPY_W;
        localparam WIDTH = (BEAT_W - LSB < COPY_W) ? BEAT_W - LSB : COPY_W;

        reg [WIDTH-1:0] part;
        integer source;

        always @(*) begin
          part = {WIDTH{1'b0}};
          for (source = 0; source < GROUPS * BEATS; source = source + 1) begin
            part = part | ({WIDTH{hit_reg[(path*GROUPS*BEATS+source)*COPIES+copy]}} &
                bank_rdata[source*BEAT_W+LSB+:WIDTH]);
          end
        end

        assign rd_data[path*BEAT_W+LSB+:WIDTH] = part;
      end
    end
  endgenerate

  assign s_rd_valid = rd_valid_reg;
  assign s_rd_data  = rd_data;

endmodule

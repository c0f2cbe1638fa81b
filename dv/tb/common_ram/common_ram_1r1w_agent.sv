// Random reads and writes and a shadow array around one tro_ram_1r1w

`include "tro_bench.svh"
`include "common_ram_agent.svh"

module common_ram_1r1w_agent #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input logic clk,
    input int   accesses
);

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  int                passed = 0;
  int                failed = 0;
  int                checked_reads = 0;
  int                collisions = 0;
  logic              done = 1'b0;

  logic [ WIDTH-1:0] shadow            [DEPTH];
  logic              written           [DEPTH];
  logic              read_check = 1'b0;
  logic [ WIDTH-1:0] read_expect;

  tro_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  `TRO_BENCH_CHECK($sformatf("common_ram 1r1w W%0d D%0d", WIDTH, DEPTH))

  `TRO_BENCH_RANDOM_WORD(WIDTH)

  `COMMON_RAM_RANDOM_ADDRESS

  initial begin
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;
    rd_en   = 1'b0;
    wr_en   = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;

    // Accesses start in the very first cycle, with reads of the word being written
    for (int access = 0; access < accesses; access ++) begin
      rd_en   = ($urandom_range(0, 99) < 70);
      wr_en   = ($urandom_range(0, 99) < 60);
      rd_addr = random_address();
      wr_addr = ($urandom_range(0, 9) == 0) ? rd_addr : random_address();
      wr_data = random_word();
      @(negedge clk);
    end
    rd_en = 1'b0;
    wr_en = 1'b0;
    @(negedge clk);
    done = 1'b1;
  end

  // Ports used in every cycle, a read meeting the write of its word, and both end addresses
  covergroup ram_1r1w_cg with function sample (bit read, bit write, bit same_address, int address);
    ports_cp: coverpoint {read, write} {
      bins idle = {2'b00};
      bins write_only = {2'b01};
      bins read_only = {2'b10};
      bins read_and_write = {2'b11};
    }
    collision_cp: coverpoint read && write && same_address {bins read_meets_write = {1'b1};}
    address_cp: coverpoint address {
      bins first = {0};
      bins last = {DEPTH - 1};
    }
  endgroup

  ram_1r1w_cg ram_1r1w_coverage = new();

  always @(posedge clk)
    ram_1r1w_coverage.sample(rd_en, wr_en, rd_addr == wr_addr, rd_en ? int'(rd_addr) : -1);

  always @(posedge clk) begin
    if (read_check) begin
      check(rd_data == read_expect, "read data");
      checked_reads++;
    end
    read_check <= 1'b0;
    if (rd_en) begin
      if (wr_en && (wr_addr == rd_addr)) begin
        read_check  <= 1'b1;
        read_expect <= wr_data;
        collisions++;
      end else if (written[rd_addr]) begin
        read_check  <= 1'b1;
        read_expect <= shadow[rd_addr];
      end
    end
    if (wr_en) begin
      shadow[wr_addr]  <= wr_data;
      written[wr_addr] <= 1'b1;
    end
  end

endmodule

// Random accesses and a shadow array around one tro_ram_sp

`include "tro_bench.svh"
`include "common_ram_agent.svh"

module common_ram_sp_agent #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input logic clk,
    input int   accesses
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  int                passed = 0;
  int                failed = 0;
  int                checked_reads = 0;
  logic              done = 1'b0;

  logic [ WIDTH-1:0] shadow            [DEPTH];
  logic              written           [DEPTH];
  logic              read_check = 1'b0;
  logic [ WIDTH-1:0] read_expect;

  tro_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  `TRO_BENCH_CHECK($sformatf("common_ram sp W%0d D%0d", WIDTH, DEPTH))

  `TRO_BENCH_RANDOM_WORD(WIDTH)

  `COMMON_RAM_RANDOM_ADDRESS

  initial begin
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Accesses start in the very first cycle
    for (int access = 0; access < accesses; access ++) begin
      en = ($urandom_range(0, 99) < 80);
      we = ($urandom_range(0, 99) < 45);
      addr = random_address();
      wdata = random_word();
      @(negedge clk);
    end
    en = 1'b0;
    @(negedge clk);
    done = 1'b1;
  end

  // Operation of every cycle, reads of a word just written, and both end addresses
  localparam int OperationIdle = 0;
  localparam int OperationRead = 1;
  localparam int OperationWrite = 2;

  covergroup ram_sp_cg with function sample (int operation, bit after_write, int address);
    operation_cp: coverpoint operation {
      bins idle = {OperationIdle};
      bins read = {OperationRead};
      bins write = {OperationWrite};
    }
    after_write_cp: coverpoint after_write {bins read_after_write = {1'b1};}
    address_cp: coverpoint address {
      bins first = {0};
      bins last = {DEPTH - 1};
    }
  endgroup

  ram_sp_cg ram_sp_coverage = new();

  logic              last_write = 1'b0;
  logic [ADDR_W-1:0] last_write_addr;

  always @(posedge clk) begin
    if (!en) ram_sp_coverage.sample(OperationIdle, 1'b0, -1);
    else
      ram_sp_coverage.sample(we ? OperationWrite : OperationRead,
                             !we && last_write && last_write_addr == addr, int'(addr));
    last_write <= en && we;
    last_write_addr <= addr;
  end

  always @(posedge clk) begin
    if (read_check) begin
      check(rdata == read_expect, "read data");
      checked_reads++;
    end
    read_check <= 1'b0;
    if (en) begin
      if (we) begin
        shadow[addr]  <= wdata;
        written[addr] <= 1'b1;
      end else if (written[addr]) begin
        read_check  <= 1'b1;
        read_expect <= shadow[addr];
      end
    end
  end

endmodule

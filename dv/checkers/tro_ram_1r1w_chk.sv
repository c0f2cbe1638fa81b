// Checker for tro_ram_1r1w: address range and read data, new data on a collision

// The wrapper has no reset, so the bench names the net that resets the logic
// around it (TRO_RAM_CHK_RESET_N in its file list). Until that net has been
// low at a clock edge the controls may hold a random start state, and the
// checker neither tracks writes nor checks anything.
module tro_ram_1r1w_chk #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data
);

  logic [WIDTH-1:0] shadow[DEPTH];
  logic written[DEPTH];
  logic read_check;
  logic [WIDTH-1:0] read_expect;
  logic reset_seen;

  initial begin
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;
    read_check = 1'b0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) if (!`TRO_RAM_CHK_RESET_N) reset_seen <= 1'b1;

  // Shadow array
  always @(posedge clk) begin
    read_check <= 1'b0;
    if (reset_seen && rd_en && (int'(rd_addr) < DEPTH)) begin
      if (wr_en && (wr_addr == rd_addr)) begin
        read_check  <= 1'b1;
        read_expect <= wr_data;
      end else begin
        read_check  <= written[rd_addr];
        read_expect <= shadow[rd_addr];
      end
    end
    if (reset_seen && wr_en && (int'(wr_addr) < DEPTH)) begin
      shadow[wr_addr]  <= wr_data;
      written[wr_addr] <= 1'b1;
    end
  end

  initial begin
    a_address_width :
    assert (DEPTH >= 1 && (1 << ADDR_W) >= DEPTH)
    else $error("tro_ram_1r1w: ADDR_W %0d too narrow for DEPTH %0d", ADDR_W, DEPTH);
  end

  a_control_known :
  assert property (@(posedge clk) reset_seen |->
      !$isunknown({rd_en, wr_en}) && (rd_en -> !$isunknown(rd_addr)) &&
      (wr_en -> !$isunknown(wr_addr)))
  else $error("tro_ram_1r1w: unknown control");

  a_read_range :
  assert property (@(posedge clk) reset_seen && rd_en |-> int'(rd_addr) < DEPTH)
  else $error("tro_ram_1r1w: read address %0d beyond depth %0d", rd_addr, DEPTH);

  a_write_range :
  assert property (@(posedge clk) reset_seen && wr_en |-> int'(wr_addr) < DEPTH)
  else $error("tro_ram_1r1w: write address %0d beyond depth %0d", wr_addr, DEPTH);

  a_read_data :
  assert property (@(posedge clk) read_check |-> rd_data == read_expect)
  else $error("tro_ram_1r1w: read data %h, expected %h", $sampled(rd_data), $sampled(read_expect));

endmodule

bind tro_ram_1r1w tro_ram_1r1w_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_tro_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);

// Checker for tro_ram_sp: address range and read data against a shadow array

// The wrapper has no reset, so the bench names the net that resets the logic
// around it (TRO_RAM_CHK_RESET_N in its file list). Until that net has been
// low at a clock edge the controls may hold a random start state, and the
// checker neither tracks writes nor checks anything.
module tro_ram_sp_chk #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] rdata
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
    if (reset_seen && en && (int'(addr) < DEPTH)) begin
      if (we) begin
        shadow[addr]  <= wdata;
        written[addr] <= 1'b1;
      end else begin
        read_check  <= written[addr];
        read_expect <= shadow[addr];
      end
    end
  end

  initial begin
    a_address_width :
    assert (DEPTH >= 1 && (1 << ADDR_W) >= DEPTH)
    else $error("tro_ram_sp: ADDR_W %0d too narrow for DEPTH %0d", ADDR_W, DEPTH);
  end

  a_control_known :
  assert property (@(posedge clk) reset_seen |-> !$isunknown(en) && (en -> !$isunknown({we, addr})))
  else $error("tro_ram_sp: unknown control");

  a_address_range :
  assert property (@(posedge clk) reset_seen && en |-> int'(addr) < DEPTH)
  else $error("tro_ram_sp: address %0d beyond depth %0d", addr, DEPTH);

  a_read_data :
  assert property (@(posedge clk) read_check |-> rdata == read_expect)
  else $error("tro_ram_sp: read data %h, expected %h", $sampled(rdata), $sampled(read_expect));

endmodule

bind tro_ram_sp tro_ram_sp_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_tro_ram_sp_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);

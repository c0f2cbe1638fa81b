// Reader of the flit store: slot request and the check of six words against the payload
module flit_store_reader
  import flit_store_pkg::*;
#(
    parameter int INDEX = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         rd_req,
    output logic [  8:0] rd_slot,
    input  logic         rd_grant,
    input  logic         rd_valid,
    input  logic [511:0] rd_data
);

  int passed = 0;
  int failed = 0;
  int latency = -1;
  bit busy = 1'b0;

  initial begin
    rd_req  = 1'b0;
    rd_slot = '0;
  end

  // Words outside a read of ours are an error
  always @(negedge clk) begin
    if (rst_n && rd_valid && !busy) begin
      failed++;
      $error("flit_store reader %0d: word without a read at %0t", INDEX, $time);
    end
  end

  task automatic read_flit(input logic [8:0] slot, input int id);
    int cycles;
    @(negedge clk);
    rd_req  = 1'b1;
    rd_slot = slot;
    while (!rd_grant) @(negedge clk);
    // Grant cycle G
    busy = 1'b1;
    cycles = 0;
    for (int word = 0; word < 6; word++) begin
      @(negedge clk);
      rd_req = 1'b0;
      cycles++;
      while (!rd_valid && cycles < 4) begin
        @(negedge clk);
        cycles++;
      end
      if (word == 0) latency = cycles;
      if (rd_valid && rd_data == flit_store_payload(id, word) && cycles == word + 2) begin
        passed++;
      end else begin
        failed++;
        $error("flit_store reader %0d: slot %0d flit %0d word %0d valid %0b after %0d cycles",
               INDEX, slot, id, word, rd_valid, cycles);
      end
    end
    @(negedge clk);
    busy = 1'b0;
  endtask

endmodule

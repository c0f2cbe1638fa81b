// Writer of the flit store: slot request, six streamed words and the commit
module flit_store_writer
  import flit_store_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output logic         wr_req,
    input  logic         wr_grant,
    input  logic [  8:0] wr_slot,
    output logic         wr_valid,
    output logic [511:0] wr_data,
    output logic         commit_valid,
    output logic         commit_keep,
    output logic [  8:0] commit_slot,
    output logic [ 16:0] commit_desc,
    input  logic         commit_done,
    input  logic [  1:0] commit_outcome
);

  int cycle = 0;
  int done_cycle;
  int commit_cycle;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wr_req = 1'b0;
    wr_valid = 1'b0;
    wr_data = '0;
    commit_valid = 1'b0;
    commit_keep = 1'b0;
    commit_slot = '0;
    commit_desc = '0;
  end

  bit words_busy = 1'b0;

  // Slot request, returning in the grant cycle G; all driving is on the falling edge
  task automatic request(output logic [8:0] slot);
    wr_req = 1'b1;
    while (!wr_grant) @(negedge clk);
    slot = wr_slot;
    words_busy = 1'b1;
  endtask

  // Word k in cycle G + 1 + k. The request falls after the grant and may rise
  // again while the words flow.
  task automatic drive_words(input int id);
    for (int word = 0; word < 6; word++) begin
      @(negedge clk);
      if (word == 0) wr_req = 1'b0;
      wr_valid = 1'b1;
      wr_data  = flit_store_payload(id, word);
    end
    @(negedge clk);
    wr_valid = 1'b0;
    wr_data = '0;
    words_busy = 1'b0;
  endtask

  task automatic wait_words();
    while (words_busy) @(negedge clk);
  endtask

  // Commit held until done, returning in the done cycle
  task automatic commit(input logic [16:0] desc, input bit keep, input logic [8:0] slot,
                        output logic [1:0] outcome);
    @(negedge clk);
    commit_valid = 1'b1;
    commit_keep = keep;
    commit_slot = slot;
    commit_desc = desc;
    commit_cycle = cycle;
    @(negedge clk);
    while (!commit_done) @(negedge clk);
    outcome = commit_outcome;
    done_cycle = cycle;
    fork
      begin
        @(negedge clk);
        commit_valid = 1'b0;
      end
    join_none
  endtask

endmodule

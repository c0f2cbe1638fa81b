// APB3 master bus-functional model

`include "tro_defs.vh"

module tro_apb_master_bfm #(
    parameter int ADDR_W = `TRO_APB_ADDR_W,
    parameter int DATA_W = `TRO_APB_DATA_W,
    parameter int READY_TIMEOUT = 64
) (
    input logic clk,
    input logic rst_n,

    output logic              m_apb_psel,
    output logic              m_apb_penable,
    output logic              m_apb_pwrite,
    output logic [ADDR_W-1:0] m_apb_paddr,
    output logic [DATA_W-1:0] m_apb_pwdata,
    input  logic [DATA_W-1:0] m_apb_prdata,
    input  logic              m_apb_pready,
    input  logic              m_apb_pslverr
);

  // Results of the checking tasks
  int passed = 0;
  int failed = 0;
  int message_limit = 20;
  string name = "apb";

  // Idle cycles drawn by random_idle, zero for back-to-back transfers
  int idle_min = 0;
  int idle_max = 3;

  // Outcome of the last transfer
  bit last_completed = 1'b0;
  bit last_aborted = 1'b0;
  int last_wait_states = 0;

  // Pins change one time unit after the rising edge, away from every
  // sampling point. They fall back to idle unless a task holds them, so a
  // transfer that follows another with no gap keeps PSEL high.
  bit busy = 1'b0;

  initial begin
    m_apb_psel    = 1'b0;
    m_apb_penable = 1'b0;
    m_apb_pwrite  = 1'b0;
    m_apb_paddr   = '0;
    m_apb_pwdata  = '0;
  end

  always @(posedge clk) begin
    #1;
    if (!busy) begin
      m_apb_psel    = 1'b0;
      m_apb_penable = 1'b0;
    end
  end

  function automatic void note_result(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= message_limit) $display("%s: %s at %0t", name, what, $time);
    end
  endfunction

  // One transfer, called after a rising edge and before the falling edge.
  // Pins are sampled at the falling edge, where every input of the coming
  // rising edge is stable. A reset seen during the transfer abandons it.
  task automatic transfer(input bit write, input logic [ADDR_W-1:0] address,
                          input logic [DATA_W-1:0] write_data, output logic [DATA_W-1:0] read_data,
                          output logic error);
    bit ready;
    bit in_reset;
    int waits;

    read_data = '0;
    error = 1'b0;
    waits = 0;
    last_completed = 1'b0;
    last_aborted = 1'b0;

    // Setup phase
    busy = 1'b1;
    #1;
    m_apb_psel    = 1'b1;
    m_apb_penable = 1'b0;
    m_apb_pwrite  = write;
    m_apb_paddr   = address;
    m_apb_pwdata  = write_data;
    @(negedge clk);
    in_reset = !rst_n;
    @(posedge clk);

    // Access phase
    if (!in_reset) begin
      #1;
      m_apb_penable = 1'b1;
      forever begin
        @(negedge clk);
        in_reset  = !rst_n;
        ready     = m_apb_pready;
        read_data = m_apb_prdata;
        error     = m_apb_pslverr;
        @(posedge clk);
        if (in_reset || ready) break;
        waits++;
        if (waits > READY_TIMEOUT) begin
          note_result(1'b0, $sformatf(
                      "no PREADY within %0d cycles at 0x%03h", READY_TIMEOUT, address));
          break;
        end
      end
    end

    last_wait_states = waits;
    last_aborted = in_reset;
    last_completed = !in_reset && ready;
    if (!last_completed) begin
      read_data = '0;
      error = 1'b0;
    end
    busy = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic random_idle();
    idle($urandom_range(idle_max, idle_min));
  endtask

  task automatic write(input logic [ADDR_W-1:0] address, input logic [DATA_W-1:0] data,
                       input bit expect_error = 1'b0);
    logic [DATA_W-1:0] unused_data;
    logic              error;
    transfer(1'b1, address, data, unused_data, error);
    if (last_completed) begin
      note_result(
          error == expect_error, $sformatf(
          "write 0x%08h to 0x%03h: PSLVERR %0d, expected %0d", data, address, error, expect_error));
    end
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, output logic [DATA_W-1:0] data,
                      input bit expect_error = 1'b0);
    logic error;
    transfer(1'b0, address, '0, data, error);
    if (last_completed) begin
      note_result(error == expect_error, $sformatf(
                  "read of 0x%03h: PSLVERR %0d, expected %0d", address, error, expect_error));
    end
  endtask

  task automatic read_check(input logic [ADDR_W-1:0] address, input logic [DATA_W-1:0] expected,
                            input logic [DATA_W-1:0] mask = '1, input bit expect_error = 1'b0);
    logic [DATA_W-1:0] data;
    read(address, data, expect_error);
    if (last_completed) begin
      note_result(
          (data & mask) == (expected & mask), $sformatf(
          "read of 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h", address, data, expected, mask
          ));
    end
  endtask

  // A write followed by a read of the same address with no idle cycle
  task automatic write_read_check(input logic [ADDR_W-1:0] address, input logic [DATA_W-1:0] data,
                                  input logic [DATA_W-1:0] expected,
                                  input logic [DATA_W-1:0] mask = '1);
    write(address, data);
    read_check(address, expected, mask);
  endtask

  // Random pins with no protocol, for cycles in which the slave is in reset
  task automatic drive_noise(input int cycles);
    busy = 1'b1;
    repeat (cycles) begin
      #1;
      m_apb_psel    = 1'($urandom);
      m_apb_penable = 1'($urandom);
      m_apb_pwrite  = 1'($urandom);
      m_apb_paddr   = ADDR_W'($urandom);
      m_apb_pwdata  = DATA_W'($urandom);
      @(posedge clk);
    end
    busy = 1'b0;
  endtask

endmodule

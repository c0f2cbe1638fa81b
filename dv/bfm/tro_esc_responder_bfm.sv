// Escalation queue responder: grant, refuse, late answers and backpressure

`include "tro_defs.vh"

module tro_esc_responder_bfm (
    input logic clk,
    input logic rst_n,

    input  logic                      m_esc_req,
    input  logic [`TRO_ESC_TAG_W-1:0] m_esc_tag,
    output logic                      m_esc_grant,
    output logic                      m_esc_refuse,
    input  logic                      m_esc_valid,
    output logic                      m_esc_ready
);

  // Answer policy, in parts per thousand of requests
  int   grant_permille = 1000;
  int   refuse_permille = 0;
  int   same_cycle_permille = 0;
  int   delay_max = 0;
  int   ready_permille = 1000;
  int   spurious_permille = 0;
  bit   hold_ready_low = 1'b0;

  logic grant_reg = 1'b0;
  logic refuse_reg = 1'b0;
  logic armed_grant_reg = 1'b0;
  logic armed_refuse_reg = 1'b0;
  logic ready_reg = 1'b0;
  int   wait_cycles = 0;

  // An armed answer meets a rising request combinationally, in its first cycle
  assign m_esc_grant  = grant_reg | (armed_grant_reg & m_esc_req);
  assign m_esc_refuse = refuse_reg | (armed_refuse_reg & m_esc_req);
  assign m_esc_ready  = ready_reg;

  function automatic bit chance(input int permille);
    return ($urandom % 1000) < permille;
  endfunction

  task automatic set_policy(input int grant, input int refuse, input int same_cycle,
                            input int delay, input int ready, input int spurious);
    grant_permille = grant;
    refuse_permille = refuse;
    same_cycle_permille = same_cycle;
    delay_max = delay;
    ready_permille = ready;
    spurious_permille = spurious;
  endtask

  always @(posedge clk) begin
    bit answered;
    answered = m_esc_req && (m_esc_grant || m_esc_refuse);
    grant_reg <= 1'b0;
    refuse_reg <= 1'b0;
    armed_grant_reg <= 1'b0;
    armed_refuse_reg <= 1'b0;
    ready_reg <= !hold_ready_low && chance(ready_permille);
    if (!rst_n) begin
      wait_cycles = 0;
    end else if (m_esc_req && !answered) begin
      // Late answer after a random wait
      if (wait_cycles == 0) begin
        wait_cycles = 1 + (delay_max > 0 ? int'($urandom % (delay_max + 1)) : 0);
      end
      wait_cycles--;
      if (wait_cycles == 0) begin
        if (chance(grant_permille)) grant_reg <= 1'b1;
        else if (chance(refuse_permille)) refuse_reg <= 1'b1;
        else wait_cycles = 1;
      end
    end else begin
      wait_cycles = 0;
      if (chance(same_cycle_permille)) begin
        if (chance(grant_permille)) armed_grant_reg <= 1'b1;
        else armed_refuse_reg <= 1'b1;
      end else if (chance(spurious_permille)) begin
        // Pulses without a request must be ignored
        if (chance(500)) grant_reg <= 1'b1;
        else refuse_reg <= 1'b1;
      end
    end
  end

endmodule

`include "tro_defs.vh"

// Soft hold and escalation copy. Every arriving beat is written into the hold
// at once, in one of two banks by beat parity, so a copy can read the other
// bank in the same cycle. Escalated blocks wait in arrival order, and the
// oldest is offered to the queue and, once granted, copied through a two-beat
// buffer. A new block that starts writing into the slot of the waiting block
// ends its request or its copy. A restart drains the list with one drop a
// cycle, so every block that had its escalate verdict ends exactly once.
module tro_hd_escalation #(
    parameter HOLD_SLOTS  = 6,
    parameter HOLD_SLOT_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire restart,

    // Arrival writes
    input wire                       s_hold_valid,
    input wire [    HOLD_SLOT_W-1:0] s_hold_slot,
    input wire [`TRO_BEAT_IDX_W-1:0] s_hold_beat,
    input wire [    `TRO_HOLD_W-1:0] s_hold_data,

    // Escalated blocks, in arrival order
    input wire                      s_push_valid,
    input wire [   HOLD_SLOT_W-1:0] s_push_slot,
    input wire [`TRO_ESC_TAG_W-1:0] s_push_tag,

    // Escalation copy to the queue
    output wire                       m_esc_req,
    output wire [ `TRO_ESC_TAG_W-1:0] m_esc_tag,
    input  wire                       m_esc_grant,
    input  wire                       m_esc_refuse,
    output wire                       m_esc_valid,
    input  wire                       m_esc_ready,
    output wire [`TRO_BEAT_IDX_W-1:0] m_esc_beat,
    output wire [    `TRO_HOLD_W-1:0] m_esc_data,
    output wire                       m_esc_abort,

    // Escalations that ended without reaching the queue
    output wire                      esc_drop_valid,
    output wire [`TRO_ARRIVAL_W-1:0] esc_drop_arrival
);

  localparam BANKS = 2;
  localparam BANK_DEPTH = HOLD_SLOTS * `TRO_BLOCK_BEATS / BANKS;
  localparam BANK_ADDR_W = HOLD_SLOT_W + `TRO_BEAT_IDX_W - 1;
  localparam PENDING = HOLD_SLOTS;
  localparam PENDING_W = $clog2(PENDING + 1);
  localparam TAG_W = `TRO_ESC_TAG_W;
  localparam BEAT_W = `TRO_BEAT_IDX_W;
  localparam integer BEATS_MINUS_ONE = `TRO_BLOCK_BEATS - 1;
  localparam [`TRO_BEAT_IDX_W-1:0] LAST_BEAT = BEATS_MINUS_ONE[`TRO_BEAT_IDX_W-1:0];
  localparam BUFFER_BEATS = 2;
  localparam BUFFER_COUNT_W = $clog2(BUFFER_BEATS + 1);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_REQUEST = 2'd1;
  localparam [STATE_W-1:0] STATE_COPY = 2'd2;

  wire clear = !rst_n || restart;
  wire run = !clear;

  // Restart drain. It runs on past a restart shorter than the list, with
  // requests held off until the list is empty.
  reg drain_reg;
  wire drain = restart || drain_reg;

  // Waiting escalations, oldest at entry 0
  reg [PENDING_W-1:0] pending_count_reg;
  reg [PENDING*HOLD_SLOT_W-1:0] pending_slot_reg;
  reg [PENDING*TAG_W-1:0] pending_tag_reg;

  wire head_valid = pending_count_reg != 0;
  wire [HOLD_SLOT_W-1:0] head_slot = pending_slot_reg[HOLD_SLOT_W-1:0];
  wire [TAG_W-1:0] head_tag = pending_tag_reg[TAG_W-1:0];

  reg [STATE_W-1:0] state_reg;
  reg [BEAT_W:0] read_beat_reg;
  reg [BEAT_W-1:0] send_beat_reg;
  reg read_pending_reg;
  reg read_bank_reg;
  reg [BUFFER_COUNT_W-1:0] buffer_count_reg;
  reg [`TRO_HOLD_W-1:0] send_data_reg;
  reg [`TRO_HOLD_W-1:0] spare_data_reg;
  reg drop_valid_reg;
  reg [`TRO_ARRIVAL_W-1:0] drop_arrival_reg;
  reg abort_reg;

  // Handshake events. A restart clears the state they change, so they leave
  // it out and only the outputs are gated, which keeps restart off these paths.
  wire request = state_reg == STATE_REQUEST;
  wire grant = request && m_esc_grant;
  wire refuse = request && m_esc_refuse && !m_esc_grant;
  wire copying = state_reg == STATE_COPY;
  wire send_valid = copying && (buffer_count_reg != 0);
  wire send = send_valid && m_esc_ready;
  wire send_last = send && (send_beat_reg == LAST_BEAT);

  // The head's slot is about to be overwritten by a new block. Arrivals come
  // in ungated by restart and only the RAM write is gated, because a restart
  // clears the state that overwrite changes and drains the head anyway.
  wire overwrite = s_hold_valid && (s_hold_beat == 0) && head_valid && (s_hold_slot == head_slot);

  wire copy_done = copying && send_last;
  wire copy_lost = copying && overwrite && !send_last;
  wire request_lost = (state_reg == STATE_REQUEST) && overwrite;
  wire idle_lost = (state_reg == STATE_IDLE) && overwrite;
  wire drain_drop = drain && head_valid;
  wire head_drop = drain_drop || copy_lost || request_lost || idle_lost || (refuse && !overwrite);
  wire pop = copy_done || head_drop;

  // Hold banks by beat parity, arrival writes first
  wire write_bank = s_hold_beat[0];
  wire [BANK_ADDR_W-1:0] write_addr = {s_hold_slot, s_hold_beat[BEAT_W-1:1]};
  wire [BANK_ADDR_W-1:0] read_addr = {head_slot, read_beat_reg[BEAT_W-1:1]};
  wire read_bank = read_beat_reg[0];
  wire [BUFFER_COUNT_W:0] buffer_claims = buffer_count_reg + read_pending_reg - send;
  wire read_issue = copying && !overwrite && !read_beat_reg[BEAT_W] &&
      (buffer_claims < BUFFER_BEATS) && !(s_hold_valid && (write_bank == read_bank));
  wire [`TRO_HOLD_W-1:0] bank_rdata[0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_write = run && s_hold_valid && (write_bank == bank);
      wire bank_read = read_issue && (read_bank == bank);

      tro_ram_sp #(
          .WIDTH (`TRO_HOLD_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W)
      ) u_hold (
          .clk  (clk),
          .en   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_write ? write_addr : read_addr),
          .wdata(s_hold_data),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // Escalation state
  always @(posedge clk) begin
    if (clear) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (head_valid && !overwrite && !drain) begin
            state_reg <= STATE_REQUEST;
          end
        end
        STATE_REQUEST: begin
          if (overwrite || refuse) begin
            state_reg <= STATE_IDLE;
          end else if (grant) begin
            state_reg <= STATE_COPY;
          end
        end
        STATE_COPY: begin
          if (copy_done || copy_lost) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // Waiting list. A push in a restart cycle is left out, because the decoder
  // gives no verdict for it and link receive never counts it as pending.
  wire [PENDING_W-1:0] kept_count = pending_count_reg - pop;
  wire push = s_push_valid && !restart;
  wire [PENDING_W-1:0] next_count = kept_count + push;
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_count_reg <= {PENDING_W{1'b0}};
      drain_reg         <= 1'b0;
    end else begin
      pending_count_reg <= next_count;
      drain_reg         <= drain && (next_count != 0);
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < PENDING; entry = entry + 1) begin
      if (s_push_valid && (kept_count == entry[PENDING_W-1:0])) begin
        pending_slot_reg[entry*HOLD_SLOT_W+:HOLD_SLOT_W] <= s_push_slot;
        pending_tag_reg[entry*TAG_W+:TAG_W] <= s_push_tag;
      end else if (pop && (entry < PENDING - 1)) begin
        pending_slot_reg[entry*HOLD_SLOT_W+:HOLD_SLOT_W] <=
            pending_slot_reg[(entry+1)*HOLD_SLOT_W+:HOLD_SLOT_W];
        pending_tag_reg[entry*TAG_W+:TAG_W] <= pending_tag_reg[(entry+1)*TAG_W+:TAG_W];
      end
    end
  end

  // Copy reads and the two-beat send buffer
  wire buffer_push = read_pending_reg && copying;

  // The beat on offer sits in its own register, and a beat read while it
  // waits goes to the spare one
  wire send_free = (buffer_count_reg == 0) || send;

  always @(posedge clk) begin
    if (clear || !copying || copy_lost) begin
      read_beat_reg    <= {(BEAT_W + 1) {1'b0}};
      send_beat_reg    <= {BEAT_W{1'b0}};
      read_pending_reg <= 1'b0;
      buffer_count_reg <= {BUFFER_COUNT_W{1'b0}};
    end else begin
      read_pending_reg <= read_issue;
      if (read_issue) begin
        read_beat_reg <= read_beat_reg + 1'b1;
      end
      if (send) begin
        send_beat_reg <= send_beat_reg + 1'b1;
      end
      buffer_count_reg <= buffer_count_reg + buffer_push - send;
    end
  end

  always @(posedge clk) begin
    if (send_free) begin
      if (buffer_count_reg == BUFFER_BEATS) begin
        send_data_reg <= spare_data_reg;
      end else if (buffer_push) begin
        send_data_reg <= bank_rdata[read_bank_reg];
      end
    end
    if (buffer_push && !(send_free && (buffer_count_reg != BUFFER_BEATS))) begin
      spare_data_reg <= bank_rdata[read_bank_reg];
    end
    if (read_issue) begin
      read_bank_reg <= read_bank;
    end
  end

  // Drops and aborts. Drops run on through a restart, and the abort of a copy
  // that a restart ends is driven at the output.
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_reg <= 1'b0;
    end else begin
      drop_valid_reg <= head_drop;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      abort_reg <= 1'b0;
    end else begin
      abort_reg <= copy_lost || (request_lost && grant);
    end
  end

  always @(posedge clk) begin
    if (head_drop) begin
      drop_arrival_reg <= head_tag[`TRO_ARRIVAL_W-1:0];
    end
  end

  assign m_esc_req        = run && request;
  assign m_esc_tag        = head_tag;
  assign m_esc_valid      = run && send_valid;
  assign m_esc_beat       = send_beat_reg;
  assign m_esc_data       = send_data_reg;

  // A restart ends a copy in progress at once, so the queue sees the abort in
  // the restart cycle
  assign m_esc_abort      = rst_n && (abort_reg || (restart && copying));
  assign esc_drop_valid   = rst_n && drop_valid_reg;
  assign esc_drop_arrival = drop_arrival_reg;

endmodule

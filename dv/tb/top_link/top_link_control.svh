// Register and control tests: the register map at the top, interrupts, protocol model cases

// Register access kinds of the map
localparam int CONTROL_UNMAPPED = 0;
localparam int CONTROL_RO = 1;
localparam int CONTROL_RW = 2;
localparam int CONTROL_W1C = 3;
localparam int CONTROL_COUNTER = 4;

localparam logic [11:0] CONTROL_IRQ_STATUS = 12'h01c;
localparam logic [11:0] CONTROL_HEALTH_DOWN = 12'h108;
localparam logic [11:0] CONTROL_BUNDLE_TIMEOUT = 12'h128;
localparam logic [11:0] CONTROL_POWER_TIMEOUT = 12'h12c;
localparam int CONTROL_ADDRESSES = 1024;

// Settings whose zero is refused
localparam int CONTROL_NONZERO_COUNT = 11;
localparam logic [11:0] CONTROL_NONZERO[CONTROL_NONZERO_COUNT] = '{
    12'h100, 12'h10c, 12'h114, 12'h118, 12'h120, 12'h124, 12'h128, 12'h12c, 12'h130, 12'h134, 12'h138
};

// Interrupt bits and counters
localparam int CONTROL_IRQ_UNROUTED = 1;
localparam int CONTROL_IRQ_BUNDLE_TIMEOUT = 2;
localparam int CONTROL_IRQ_PATH_DOWN = 3;
localparam int CONTROL_IRQ_POWER_TIMEOUT = 5;
localparam int CONTROL_IRQ_INIT_DISCARD = 6;
localparam int CONTROL_IRQ_SATURATED = 7;
localparam int CONTROL_CNT_ESCALATED = 1;
localparam int CONTROL_CNT_OVERFLOW = 2;
localparam int CONTROL_CNT_SOFT_OK = 3;
localparam int CONTROL_CNT_SOFT_FAIL = 4;
localparam int CONTROL_CNT_POWER_TIMEOUT = 12;
localparam int CONTROL_BCNT_UNROUTED = 2;
localparam int CONTROL_BCNT_TIMEOUT_DISCARD = 3;
localparam int CONTROL_BCNT_INIT_DISCARD = 4;
localparam int CONTROL_IRQ_OVER_CREDIT = 0;
localparam int CONTROL_STATE_DOWN = 0;
localparam int CONTROL_TX_UP = 1;
localparam int CONTROL_RX_LOSS_CONTROL = 2;

// Test settings
localparam int CONTROL_POWER_LIMIT = 200;
localparam int CONTROL_BUNDLE_LIMIT = 1500;
localparam int CONTROL_EVENT_LIMIT = 3000;
localparam int CONTROL_LOCK_LOSS_LIMIT = 8000;
localparam int CONTROL_UNROUTED_FLITS = 6;
localparam int CONTROL_QUEUED_FLITS = 10;
localparam int CONTROL_SATURATE_FROM = 32'hfffffff0;
localparam int CONTROL_PERIOD = `TRO_AM_DATA_BEATS + 1;
localparam int CONTROL_LATE_SKEW = 96;
localparam real CONTROL_ESCALATING_BER = 1.5e-2;

// Everything the partners saw, summed over their own resets
int control_partner_errors = 0;
int control_partner_beyond = 0;

function automatic string control_test_name(input int index);
  case (index)
    0: return "register_map";
    1: return "path_interrupts";
    2: return "bundle_interrupts";
    3: return "init_ack_cleared";
    4: return "init_after_soft_result";
    5: return "stale_credit";
    6: return "over_credit";
    default: return $sformatf("control_%0d", index);
  endcase
endfunction

task automatic control_test(input int index);
  case (index)
    0: control_register_map();
    1: control_path_interrupts();
    2: control_bundle_interrupts();
    3: control_init_ack_cleared();
    4: control_init_after_soft_result();
    5: control_stale_credit();
    6: control_over_credit();
    default: check(1'b0, $sformatf("no control test %0d", index));
  endcase
  check(control_partner_errors == 0 && control_partner_beyond == 0, $sformatf(
        "partners before their resets: %0d protocol errors, %0d flits beyond credit",
        control_partner_errors, control_partner_beyond));
endtask

function automatic bit control_both_down(input logic [31:0] status0, input logic [31:0] status1);
  return path_field(status0, 0, 3) == CONTROL_STATE_DOWN && path_field(status1, 0, 3) == CONTROL_STATE_DOWN;
endfunction

// The partner model neither parks nor drains, so this end leads no bundle:
// as a leader it would drain a path in every idle stretch of a test
task automatic control_no_leader();
  reg_write(REG_LEADER, 32'h0);
endtask

// Register map

typedef struct {
  int access;
  logic [31:0] reset;
  logic [31:0] mask;
} control_reg_t;

function automatic control_reg_t control_reg_of(input int address);
  control_reg_t r;
  int offset;
  r.access = CONTROL_UNMAPPED;
  r.reset = '0;
  r.mask = '0;
  if (address[1:0] != 0) return r;
  case (address)
    'h000: begin r.access = CONTROL_RO; r.reset = 32'h54524c4c; end
    'h004: begin r.access = CONTROL_RO; r.reset = 32'h00000100; end
    'h008: begin r.access = CONTROL_RO; r.reset = 32'h00204248; end
    'h00c: begin r.access = CONTROL_RO; r.reset = 32'h01000200; end
    'h010: begin r.access = CONTROL_RW; r.mask = 32'h0000000f; end
    'h014: r.access = CONTROL_RO;
    'h018: begin r.access = CONTROL_RW; r.mask = 32'h000000ff; end
    'h01c: r.access = CONTROL_W1C;
    'h020: r.access = CONTROL_RO;
    'h024: r.access = CONTROL_COUNTER;
    'h028: r.access = CONTROL_RO;
    'h02c: r.access = CONTROL_RO;
    'h100: begin r.access = CONTROL_RW; r.reset = 32'h40201006; r.mask = 32'hffffff0f; end
    'h104: begin r.access = CONTROL_RW; r.reset = 32'h00200040; r.mask = 32'hffffffff; end
    'h108: begin r.access = CONTROL_RW; r.reset = 32'h00044000; r.mask = 32'h000fffff; end
    'h10c: begin r.access = CONTROL_RW; r.reset = 32'h00000400; r.mask = 32'h000fffff; end
    'h110: begin r.access = CONTROL_RW; r.reset = 32'h00005028; r.mask = 32'h0000ffff; end
    'h114: begin r.access = CONTROL_RW; r.reset = 32'h00000004; r.mask = 32'h000000ff; end
    'h118: begin r.access = CONTROL_RW; r.reset = 32'h00001000; r.mask = 32'h000fffff; end
    'h11c: begin r.access = CONTROL_RW; r.reset = 32'h00000040; r.mask = 32'h000003ff; end
    'h120: begin r.access = CONTROL_RW; r.reset = 32'h00000110; r.mask = 32'h00001f1f; end
    'h124: begin r.access = CONTROL_RW; r.reset = 32'h000004b0; r.mask = 32'h0000ffff; end
    'h128: begin r.access = CONTROL_RW; r.reset = 32'h00010000; r.mask = 32'h00ffffff; end
    'h12c: begin r.access = CONTROL_RW; r.reset = 32'h00002000; r.mask = 32'h000fffff; end
    'h130: begin r.access = CONTROL_RW; r.reset = 32'h00008000; r.mask = 32'h000fffff; end
    'h134: begin r.access = CONTROL_RW; r.reset = 32'h00000400; r.mask = 32'h000fffff; end
    'h138: begin r.access = CONTROL_RW; r.reset = 32'h00000200; r.mask = 32'h000003ff; end
    default: ;
  endcase
  if (address >= 'h040 && address < 'h060) begin
    r.access = CONTROL_RW;
    r.mask = 32'h00000331;
  end
  if (address >= 'h060 && address < 'h080) r.access = CONTROL_RO;
  if (address >= 'h080 && address < 'h0c0) begin
    r.access = CONTROL_RW;
    r.mask = 32'h00000103;
  end
  if (address >= 'h0c0 && address < 'h0e0) begin
    r.access = CONTROL_RW;
    r.reset = 32'h00000010;
    r.mask = 32'h000001ff;
  end
  if (address >= 'h0e0 && address < 'h0f0) begin
    r.access = CONTROL_RO;
    r.reset = 32'h00000100;
  end
  if (address >= 'h200 && address < 'h400) begin
    offset = (address - 'h200) % 'h40;
    if (offset < 4 * 15) r.access = CONTROL_COUNTER;
  end
  if (address >= 'h400 && address < 'h480) begin
    offset = (address - 'h400) % 'h20;
    if (offset < 4 * 5) r.access = CONTROL_COUNTER;
  end
  if (address >= 'h500 && address < 'h520) r.access = CONTROL_RO;
  if (address >= 'h540 && address < 'h560) r.access = CONTROL_RO;
  if (address >= 'h580 && address < 'h5c0) r.access = CONTROL_COUNTER;
  return r;
endfunction

// Every word address against the map: reset values, and PSLVERR with zero
// data where nothing is mapped
task automatic control_scan(input string when);
  control_reg_t r;
  logic [31:0] data;
  int mismatches;
  mismatches = 0;
  for (int address = 0; address < 4 * CONTROL_ADDRESSES; address += 4) begin
    r = control_reg_of(address);
    u_apb.read(12'(address), data, r.access == CONTROL_UNMAPPED);
    if (r.access == CONTROL_UNMAPPED ? data != 0 : data != r.reset) begin
      mismatches++;
      if (mismatches <= 10)
        $display("tb_top_link: %s: 0x%03h reads 0x%08h, expected 0x%08h", when, address, data,
                 r.access == CONTROL_UNMAPPED ? 32'h0 : r.reset);
    end
  end
  check(mismatches == 0, $sformatf("%s: %0d addresses differ from the map", when, mismatches));
endtask

// A write to a setting, then a read of what it kept
task automatic control_write_read(input int address, input logic [31:0] value,
                                  input logic [31:0] expected, input string what);
  logic [31:0] data;
  reg_write(12'(address), value);
  reg_read(12'(address), data);
  check(data == expected, $sformatf("%s: 0x%03h wrote 0x%08h, reads 0x%08h, expected 0x%08h", what,
                                    address, value, data, expected));
endtask

// Written patterns of every RW register and counter, and writes to the
// read-only ones, with every path disabled
task automatic control_access_rules();
  control_reg_t r;
  logic [31:0] data;
  logic [31:0] pattern;
  for (int address = 0; address < 4 * CONTROL_ADDRESSES; address += 4) begin
    r = control_reg_of(address);
    case (r.access)
      CONTROL_RO: begin
        reg_write(12'(address), ~r.reset);
        reg_read(12'(address), data);
        check(data == r.reset, $sformatf("RO 0x%03h changed to 0x%08h by a write", address, data));
      end
      CONTROL_RW: begin
        // Paths stay disabled, and reservations within the window
        if (address >= 'h040 && address < 'h060) begin
          control_write_read(address, 32'hfffffffe, 32'h330, "path configuration");
          control_write_read(address, 32'h5a5a5a5a, 32'h5a5a5a5a & 32'h330, "path configuration");
        end else if (address >= 'h0c0 && address < 'h0e0) begin
          control_write_read(address, 32'hfffffe40, 32'h40, "reservation");
          control_write_read(address, 32'h5a5a5a5a & 32'hffffff7f, 32'h5a, "reservation");
        end else begin
          control_write_read(address, 32'hffffffff, r.mask, "all ones");
          pattern = 32'h5a5a5a5a;
          control_write_read(address, pattern, pattern & r.mask, "pattern");
          pattern = 32'ha5a5a5a5;
          control_write_read(address, pattern, pattern & r.mask, "inverse pattern");
        end
        reg_write(12'(address), r.reset);
      end
      CONTROL_COUNTER: begin
        control_write_read(address, 32'hfffffffe, 32'hfffffffe, "counter");
        control_write_read(address, 32'h5a5a5a5a ^ 32'(address), 32'h5a5a5a5a ^ 32'(address),
                           "counter");
        reg_write(12'(address), 32'h0);
      end
      CONTROL_W1C: begin
        reg_write(12'(address), 32'hffffffff);
        reg_read(12'(address), data);
        check(data == 0, $sformatf("IRQ_STATUS reads 0x%08h with no event", data));
      end
      default: ;
    endcase
  end
  reg_read(REG_IRQ_RAW, data);
  check(data == 0, $sformatf("register writes raised interrupt events 0x%02h", data));
endtask

// Writes to unmapped and unaligned addresses answer PSLVERR and read zero
task automatic control_unmapped_writes();
  control_reg_t r;
  logic [31:0] data;
  int offset;
  for (int address = 0; address < 4 * CONTROL_ADDRESSES; address += 4) begin
    r = control_reg_of(address);
    if (r.access == CONTROL_UNMAPPED) begin
      reg_write(12'(address), 32'hffffffff, 1'b1);
    end else begin
      offset = 1 + int'($urandom % 3);
      reg_write(12'(address + offset), ~r.reset, 1'b1);
      u_apb.read(12'(address + offset), data, 1'b1);
      check(data == 0, $sformatf("unaligned read of 0x%03h returned 0x%08h", address + offset,
                                 data));
    end
  end
endtask

// Refused writes: PSLVERR, and the register keeps its value
task automatic control_refused(input int address, input logic [31:0] value, input string what);
  logic [31:0] old_value;
  logic [31:0] new_value;
  reg_read(12'(address), old_value);
  reg_write(12'(address), value, 1'b1);
  reg_read(12'(address), new_value);
  check(new_value == old_value, $sformatf("%s: refused write of 0x%08h to 0x%03h changed it from 0x%08h to 0x%08h",
                                   what, value, address, old_value, new_value));
endtask

task automatic control_refusals_idle();
  logic [31:0] data;
  for (int i = 0; i < CONTROL_NONZERO_COUNT; i++)
    control_refused(int'(CONTROL_NONZERO[i]), 32'h0, "zero setting");

  // A zero timeout count is taken: it turns the consecutive-timeout rule off
  control_write_read(int'(CONTROL_HEALTH_DOWN), 32'h00004000, 32'h00004000, "timeout rule off");
  reg_write(CONTROL_HEALTH_DOWN, 32'h00044000);

  // Reservations: zero, above the window, and a sum above 512 - 8 - 1
  control_refused('h0c0, 32'h0, "reservation of zero");
  control_refused('h0c0, 32'h101, "reservation above the window");
  control_write_read('h0c0, 32'h100, 32'h100, "reservation of the whole window");
  control_write_read('h0c4, 32'h097, 32'h097, "reservations summing to 503");
  control_refused('h0c8, 32'h11, "reservations summing to 504");
  reg_write('h0c4, 32'h10);
  reg_write('h0c0, 32'h10);

  // Two enabled paths on one bundle and position
  control_write_read('h040, 32'h00000011, 32'h00000011, "path 0 enabled on bundle 1");
  control_write_read('h044, 32'h00000010, 32'h00000010, "path 1 disabled on the same position");
  control_refused('h044, 32'h00000011, "second enabled path on bundle 1 position 0");
  control_write_read('h040, 32'h00000010, 32'h00000010, "path 0 disabled");
  run_cycles(RESTART_HOLDOFF);
  reg_write('h040, 32'h0);
  reg_write('h044, 32'h0);
  reg_read(REG_IRQ_RAW, data);
  // Path 0 was enabled, so only a path entering DOWN may have been latched
  check((data & ~(32'h1 << CONTROL_IRQ_PATH_DOWN) & ~(32'h1 << CONTROL_IRQ_POWER_TIMEOUT)) == 0,
        $sformatf("refused writes raised interrupt events 0x%02h", data));
  reg_write(CONTROL_IRQ_STATUS, 32'hff);
  reg_write(REG_IRQ_ENABLE, 32'hff);
  reg_write(CONTROL_IRQ_STATUS, 32'hff);
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// irq in the cycle of the register change and in the cycle after it, the
// write having ended at the last rising edge
task automatic control_irq_edges(input bit previous, input bit next_level, input string what);
  @(negedge clk);
  check(irq === previous, $sformatf("%s: irq %b in the cycle after the write, expected %b", what, irq,
                                  previous));
  @(negedge clk);
  check(irq === next_level, $sformatf("%s: irq %b one cycle later, expected %b", what, irq, next_level));
  @(posedge clk);
endtask

task automatic control_wait_raw(input int bit_index, input int limit, output bit seen);
  logic [31:0] raw;
  int waited;
  waited = 0;
  seen = 1'b0;
  while (waited < limit) begin
    reg_read(REG_IRQ_RAW, raw);
    if (raw[bit_index]) begin
      seen = 1'b1;
      return;
    end
    run_cycles(8);
    waited += 10;
  end
endtask

// An event was latched with every enable clear: it shows in IRQ_RAW only,
// then on irq once enabled, and a write of one clears it
task automatic control_irq_round(input int bit_index, input string what);
  logic [31:0] raw;
  logic [31:0] status;
  reg_read(REG_IRQ_RAW, raw);
  check(raw[bit_index], $sformatf("%s: IRQ_RAW 0x%02h without bit %0d", what, raw, bit_index));
  reg_read(CONTROL_IRQ_STATUS, status);
  check(status == 0, $sformatf("%s: IRQ_STATUS 0x%02h with every enable clear", what, status));
  @(negedge clk);
  check(!irq, $sformatf("%s: irq high with every enable clear", what));
  @(posedge clk);
  reg_write(REG_IRQ_ENABLE, 32'h1 << bit_index);
  control_irq_edges(1'b0, 1'b1, {what, ", enabled"});
  reg_read(CONTROL_IRQ_STATUS, status);
  check(status == (32'h1 << bit_index), $sformatf("%s: IRQ_STATUS 0x%02h with enable 0x%02h", what,
                                                  status, 32'h1 << bit_index));

  // A zero written leaves the bit, a one clears it
  reg_write(CONTROL_IRQ_STATUS, 32'h0);
  reg_read(REG_IRQ_RAW, raw);
  check(raw[bit_index] && irq, $sformatf("%s: writing zero cleared the bit", what));
  reg_write(CONTROL_IRQ_STATUS, 32'h1 << bit_index);
  control_irq_edges(1'b1, 1'b0, {what, ", cleared"});
  reg_read(REG_IRQ_RAW, raw);
  check(!raw[bit_index], $sformatf("%s: IRQ_RAW 0x%02h after the clear", what, raw));
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// A cleared event with its enable clear: the write of one clears the raw bit
task automatic control_clear_disabled(input int bit_index, input string what);
  logic [31:0] raw;
  reg_read(REG_IRQ_RAW, raw);
  check(raw[bit_index], $sformatf("%s: IRQ_RAW 0x%02h without bit %0d", what, raw, bit_index));
  reg_write(CONTROL_IRQ_STATUS, 32'h1 << bit_index);
  reg_read(REG_IRQ_RAW, raw);
  check(!raw[bit_index], $sformatf("%s: disabled bit not cleared, IRQ_RAW 0x%02h", what, raw));
endtask

task automatic control_clear_all();
  reg_write(CONTROL_IRQ_STATUS, 32'hff);
endtask

task automatic control_path_status(input int p, input string when);
  logic [31:0] status;
  reg_read(reg_path_status(p), status);
  check(path_field(status, 0, 3) == STATE_ACTIVE && status[3] && path_field(status, 4, 4) == 32'hf &&
            path_field(status, 8, 2) == CONTROL_TX_UP && path_field(status, 10, 2) == CONTROL_TX_UP &&
            status[15:12] == 0 && status[31:16] == 0, $sformatf(
        "%s: path %0d status 0x%08h, expected ACTIVE, locked, both ends UP, no flag, health 0", when,
        p, status));
endtask

// A value other than the reset value that every register takes, all paths
// disabled
function automatic logic [31:0] control_other_value(input int address);
  control_reg_t r;
  r = control_reg_of(address);
  case (r.access)
    CONTROL_COUNTER: return 32'h77;
    CONTROL_RW: begin
      if (address >= 'h040 && address < 'h060) return 32'h120;
      if (address >= 'h0c0 && address < 'h0e0) return 32'h11;
      return r.reset == 32'h3 ? 32'h5 & r.mask : 32'h01010103 & r.mask;
    end
    default: return r.reset;
  endcase
endfunction

// Reset with a register access in the first cycle after it
task automatic control_reset_with_access(input bit write, input string when);
  logic [31:0] data;
  @(posedge clk);
  #1;
  rst_n = 1'b0;
  dut_rst_n = 1'b0;
  partners_from_layout();
  repeat (4) @(posedge clk);
  fork
    #1 begin
      rst_n = 1'b1;
      dut_rst_n = 1'b1;
    end
    if (write) u_apb.write(REG_LEADER, 32'h5);
    else u_apb.read_check(reg_bundle_status(0), 32'h100);
  join
  check(u_apb.last_completed && u_apb.last_wait_states == 1, $sformatf(
        "%s: APB access in the first cycle after reset did not complete in three cycles", when));
  if (write) begin
    reg_read(REG_LEADER, data);
    check(data == 32'h5, $sformatf("%s: LEADER written in the first cycle reads 0x%08h", when, data));
    reg_write(REG_LEADER, 32'h0);
  end
endtask

task automatic control_register_map();
  bit up;
  bit drained;
  logic [31:0] data;
  logic [31:0] load;
  bit seen;
  watchdog_limit = 80000;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(0);

  // The whole map after reset, its access rules, and reset again
  control_reset_with_access(1'b0, "first reset");
  control_scan("after reset");
  control_access_rules();
  control_unmapped_writes();
  control_scan("after unmapped and unaligned writes");
  control_refusals_idle();
  for (int address = 'h010; address < 'h480; address += 4)
    if (control_reg_of(address).access inside {CONTROL_RW, CONTROL_COUNTER})
      control_write_read(address, control_other_value(address), control_other_value(address),
                         "before the second reset");
  control_reset_with_access(1'b1, "second reset");
  control_scan("after writes and a second reset");

  // Bring-up, then status and refusals while the paths run
  program_block();
  wait_until_up("bring-up", up);
  if (!up) return;
  control_no_leader();
  for (int p = 0; p < 2; p++) control_path_status(p, "after bring-up");
  reg_read(reg_bundle_status(0), data);
  check(data[9:0] == 10'h003, $sformatf("bundle 0 status 0x%08h, expected usable 0x3, nothing parked",
                                         data));
  control_refused(int'(reg_path_cfg(0)), path_cfg_value(1'b1, 0, 2), "position change while up");
  control_refused(int'(reg_path_cfg(1)), path_cfg_value(1'b1, 1, 1), "bundle change while up");
  control_refused(int'(reg_path_cfg(2)), path_cfg_value(1'b1, 0, 0), "enabled path on a used position");
  control_write_read(int'(reg_path_cfg(2)), path_cfg_value(1'b0, 0, 0), path_cfg_value(1'b0, 0, 0),
                     "disabled path on a used position");
  reg_write(reg_path_cfg(2), 32'h0);

  // Load of a complete window under traffic: no more than both paths can send
  set_traffic(1'b1, 2, 500);
  run_cycles(2200);
  reg_read(reg_bundle_status(0), load);
  check(path_field(load, 16, 10) > 0 && path_field(load, 16, 10) <= 2 * 1024 / `TRO_BLOCK_BEATS,
        $sformatf("bundle 0 load %0d flits in a window under traffic", path_field(load, 16, 10)));

  // A counter loaded near the top saturates under traffic and raises SATURATED
  reg_write(REG_IRQ_ENABLE, 32'h0);
  control_clear_all();
  reg_write(reg_path_cnt(0, CNT_FLIT_TX), CONTROL_SATURATE_FROM);
  reg_read(reg_path_cnt(0, CNT_FLIT_TX), data);
  check(data >= CONTROL_SATURATE_FROM, $sformatf("loaded counter reads 0x%08h", data));
  control_wait_raw(CONTROL_IRQ_SATURATED, CONTROL_EVENT_LIMIT, seen);
  check(seen, "no SATURATED event from a counter loaded 16 below the top");
  run_cycles(300);
  reg_read(reg_path_cnt(0, CNT_FLIT_TX), data);
  check(data == 32'hffffffff, $sformatf("counter at 0x%08h, expected saturated", data));
  reg_write(reg_path_cnt(0, CNT_FLIT_TX), 32'h0);
  control_irq_round(CONTROL_IRQ_SATURATED, "SATURATED");

  drain("register map", drained);
  run_cycles(2 * 1024 + 64);
  reg_read(reg_bundle_status(0), load);
  check(path_field(load, 16, 10) == 0, $sformatf("bundle 0 load %0d after two idle windows",
                                                  path_field(load, 16, 10)));
  reg_read(REG_IRQ_RAW, data);
  check(data == 0, $sformatf("interrupt events 0x%02h on clean lines", data));
endtask

// Path down, position mismatch and power timeout
task automatic control_path_interrupts();
  bit up;
  bit drained;
  bit seen;
  int downs;
  int mismatches;
  int power_timeouts;
  longint rise;
  longint fall;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_IRQ_ENABLE, 32'h0);
  set_traffic(1'b1, 2, 500);
  run_cycles(500);

  // Path 1 disabled: DOWN, counted once
  reg_write(reg_path_cfg(1), path_cfg_value(1'b0, 0, 1));
  control_wait_raw(CONTROL_IRQ_PATH_DOWN, CONTROL_EVENT_LIMIT, seen);
  check(seen, "no PATH_DOWN event for a disabled path");
  read_counter(1, CNT_DOWN, downs);
  check(downs == 1, $sformatf("path 1 counted %0d entries into DOWN", downs));
  control_irq_round(CONTROL_IRQ_PATH_DOWN, "PATH_DOWN");

  // Position 2 against the partner's 1: the restart exchange refuses it
  reg_write(reg_path_cfg(1), path_cfg_value(1'b0, 0, 2));
  reg_write(reg_path_cfg(1), path_cfg_value(1'b1, 0, 2));
  control_wait_raw(IRQ_MISMATCH, CONTROL_LOCK_LOSS_LIMIT, seen);
  check(seen, "no MISMATCH event for a refused position");
  reg_write(reg_path_cfg(1), path_cfg_value(1'b0, 0, 2));
  read_counter(1, CNT_MISMATCH, mismatches);
  check(mismatches >= 1 && pt_mismatches[0] >= 1, $sformatf(
        "mismatch counted %0d times here and %0d times at the partner", mismatches,
        pt_mismatches[0]));
  run_cycles(20);
  control_irq_round(IRQ_MISMATCH, "MISMATCH");
  control_clear_disabled(CONTROL_IRQ_PATH_DOWN, "PATH_DOWN after the mismatch");

  // No acknowledgment: the request falls POWER_TIMEOUT cycles after it rose
  reg_write(CONTROL_POWER_TIMEOUT, CONTROL_POWER_LIMIT);
  reg_write(reg_path_cfg(1), path_cfg_value(1'b0, 0, 1));
  power_dead[1] = 1'b1;
  run_cycles(20);
  reg_write(reg_path_cfg(1), path_cfg_value(1'b1, 0, 1));
  rise = 0;
  fall = 0;
  fork
    begin
      wait (phy_pwr_req[1]);
      rise = cycle;
      wait (!phy_pwr_req[1]);
      fall = cycle;
    end
    run_cycles(RESTART_HOLDOFF + CONTROL_POWER_LIMIT + 200);
  join_any
  disable fork;
  check(rise != 0 && fall != 0 && fall - rise >= longint'(CONTROL_POWER_LIMIT) &&
            fall - rise <= longint'(CONTROL_POWER_LIMIT) + 4, $sformatf(
        "power request high from cycle %0d to %0d, expected %0d cycles", rise, fall,
        CONTROL_POWER_LIMIT));
  control_wait_raw(CONTROL_IRQ_POWER_TIMEOUT, 200, seen);
  check(seen, "no POWER_TIMEOUT event");
  reg_write(reg_path_cfg(1), path_cfg_value(1'b0, 0, 1));
  power_dead[1] = 1'b0;
  read_counter(1, CONTROL_CNT_POWER_TIMEOUT, power_timeouts);
  check(power_timeouts >= 1, "power timeout not counted");
  run_cycles(20);
  control_irq_round(CONTROL_IRQ_POWER_TIMEOUT, "POWER_TIMEOUT");
  control_clear_disabled(CONTROL_IRQ_PATH_DOWN, "PATH_DOWN after the power timeout");

  // Path 1 back at its position, and everything delivered
  reg_write(CONTROL_POWER_TIMEOUT, 32'h2000);
  reg_write(reg_path_cfg(1), path_cfg_value(1'b1, 0, 1));
  wait_until_up("path 1 back", up);
  run_cycles(1000);
  drain("path interrupts", drained);
endtask

// Expected flits of one source to one destination, both VCs
function automatic int control_expected_to(input int source, input int dest);
  int count;
  count = 0;
  for (int vc = 0; vc < VCS; vc++)
    count += u_scoreboard.expected[(source * VCS + vc) * NODES + dest].size();
  return count;
endfunction

task automatic control_forget_to(input int source, input int dest);
  for (int vc = 0; vc < VCS; vc++) u_scoreboard.expected[(source * VCS + vc) * NODES + dest].delete();
endtask

// Unrouted destinations and a bundle timeout
task automatic control_bundle_interrupts();
  bit up;
  bit drained;
  bit seen;
  int waited;
  logic [31:0] unrouted;
  logic [31:0] discarded;
  int inits;
  int dropped;
  int dropped_total;
  int sent_before;
  int queued;
  logic [31:0] raw;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  add_path(2, 1, 0);
  add_path(3, 1, 1);
  route_over_bundles();

  // Node 14 has no route, node 15 goes to bundle 3, which has no path.
  // Delivery of either is a misroute.
  route_bundle[14] = NONE;
  route_bundle[15] = 3;
  u_scoreboard.receiver_of_dest[14] = BUNDLES;
  u_scoreboard.receiver_of_dest[15] = BUNDLES;
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  g_bundle[0].u_source.dest_mask = dests_of(0) | dests_of(1);
  g_bundle[1].u_source.dest_mask = dests_of(0) | dests_of(1);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_IRQ_ENABLE, 32'h0);
  set_traffic(1'b1, 2, 500);
  run_cycles(500);

  // A few flits from bundle 0 to each unrouted node
  dropped_total = 0;
  for (int dest = 14; dest < 16; dest++) begin
    g_bundle[0].u_source.dest_mask = '0;
    g_bundle[0].u_source.dest_mask[dest] = 1'b1;
    g_bundle[0].u_source.flit_limit = g_bundle[0].u_source.flits_sent[0] +
        g_bundle[0].u_source.flits_sent[1] + CONTROL_UNROUTED_FLITS;
    waited = 0;
    while (control_expected_to(0, dest) < CONTROL_UNROUTED_FLITS && waited < CONTROL_EVENT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    run_cycles(600);
    reg_read(reg_bundle_cnt(0, CONTROL_BCNT_UNROUTED), unrouted);
    dropped = control_expected_to(0, dest);
    dropped_total += dropped;
    check(dropped > 0 && unrouted == 32'(dropped_total), $sformatf(
          "node %0d: %0d flits sent there, %0d discarded at release of %0d sent to both nodes", dest,
          dropped, unrouted, dropped_total));
    control_forget_to(0, dest);
    g_bundle[0].u_source.flit_limit = -1;
    g_bundle[0].u_source.dest_mask = dests_of(0) | dests_of(1);
    control_irq_round(CONTROL_IRQ_UNROUTED, $sformatf("UNROUTED to node %0d", dest));
  end

  // Both paths of bundle 1 go DOWN and stay there for a long hold-off while
  // enabled, then a few flits for it wait here until its timer runs out.
  // Disabled paths would make the flits unrouted instead.
  drain("before the bundle timeout", drained);
  if (!drained) return;
  reg_write(CONTROL_BUNDLE_TIMEOUT, CONTROL_BUNDLE_LIMIT);
  reg_write(REG_RESTART_HOLDOFF, 4 * CONTROL_BUNDLE_LIMIT);
  inits = pt_inits[1];
  g_bundle[1].u_partner.force_restart(0);
  g_bundle[1].u_partner.force_restart(1);
  waited = 0;
  raw = '0;
  while (waited < CONTROL_EVENT_LIMIT) begin
    reg_read(reg_path_status(2), raw);
    reg_read(reg_path_status(3), discarded);
    waited += 4;
    if (control_both_down(raw, discarded)) break;
  end
  check(control_both_down(raw, discarded), "bundle 1's paths did not go DOWN on the partner's restart");
  g_bundle[0].u_source.dest_mask = dests_of(1);
  sent_before = g_bundle[0].u_source.flits_sent[0] + g_bundle[0].u_source.flits_sent[1];
  g_bundle[0].u_source.flit_limit = sent_before + CONTROL_QUEUED_FLITS;
  set_traffic(1'b1, 0, 500);
  g_bundle[1].u_source.enable = 1'b0;
  waited = 0;
  while (!(g_bundle[0].u_source.flits_sent[0] + g_bundle[0].u_source.flits_sent[1] >=
           g_bundle[0].u_source.flit_limit && flit_valid == 0 && pt_idle[0]) &&
         waited < CONTROL_BUNDLE_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  queued = g_bundle[0].u_source.flits_sent[0] + g_bundle[0].u_source.flits_sent[1] - sent_before;
  check(waited < CONTROL_BUNDLE_LIMIT, "flits for bundle 1 not all taken by the block");
  set_traffic(1'b0, 0, 0);
  u_scoreboard.allow_initialization_loss();
  control_wait_raw(CONTROL_IRQ_BUNDLE_TIMEOUT, CONTROL_BUNDLE_LIMIT + 600, seen);
  check(seen, "no BUNDLE_TIMEOUT event");
  run_cycles(20);
  reg_read(reg_bundle_cnt(1, CONTROL_BCNT_TIMEOUT_DISCARD), discarded);
  check(discarded == 32'(queued), $sformatf(
        "bundle timeout discarded %0d flits of %0d waiting for bundle 1", discarded, queued));
  reg_read(reg_bundle_status(1), unrouted);
  check(unrouted[8], $sformatf("bundle 1 status 0x%08h after its timeout, expected requesting",
                               unrouted));
  control_irq_round(CONTROL_IRQ_BUNDLE_TIMEOUT, "BUNDLE_TIMEOUT");

  // Further timer expiries with nothing left to discard raise nothing
  reg_read(reg_bundle_cnt(1, CONTROL_BCNT_TIMEOUT_DISCARD), discarded);
  control_clear_all();
  run_cycles(2 * CONTROL_BUNDLE_LIMIT);
  reg_read(reg_bundle_cnt(1, CONTROL_BCNT_TIMEOUT_DISCARD), unrouted);
  reg_read(REG_IRQ_RAW, raw);
  check(unrouted != discarded || !raw[CONTROL_IRQ_BUNDLE_TIMEOUT], $sformatf(
        "BUNDLE_TIMEOUT raised again with no flit discarded (%0d discards, IRQ_RAW 0x%02h)",
        unrouted, raw));
  control_clear_all();

  // Bundle 1 comes back through an initialization
  reg_write(CONTROL_BUNDLE_TIMEOUT, 32'h10000);
  reg_write(REG_RESTART_HOLDOFF, RESTART_HOLDOFF);
  wait_until_up("bundle 1 back", up);
  check(pt_inits[1] > inits, "partner 1 did not initialize bundle 1 again");
  g_bundle[0].u_source.dest_mask = dests_of(0) | dests_of(1);
  set_traffic(1'b1, 2, 500);
  run_cycles(1500);
  drain("bundle interrupts", drained);
endtask

// Partner resets

task automatic control_partner_reset_begin();
  control_partner_errors += pt_errors[0];
  control_partner_beyond += pt_beyond[0];
  partner_rst_n[0] = 1'b0;
  g_bundle[0].u_partner.rx_loss_requests.delete();
  g_bundle[0].u_partner.loss_requests.delete();
endtask

task automatic control_partner_reset_end();
  repeat (3) @(posedge clk);
  @(negedge clk);
  partner_rst_n[0] = 1'b1;
  @(posedge clk);
endtask

// Reset partner 0 just after it sent the last data beat of a marker period,
// so its lanes go on with a marker where the block expects one
task automatic control_partner_reset_aligned(output bit aligned);
  int waited;
  waited = 0;
  aligned = 1'b0;
  while (waited < 2 * CONTROL_PERIOD) begin
    @(negedge clk);
    waited++;
    if (g_bundle[0].u_partner.tx_position[0] == CONTROL_PERIOD - 1 &&
        g_bundle[0].u_partner.tx_position[1] == CONTROL_PERIOD - 1 && pt_tx_valid[0][1:0] == 2'b11 &&
        pt_tx_ready[0][1:0] == 2'b11) begin
      aligned = 1'b1;
      break;
    end
  end
  check(aligned, "partner 0 never reached the end of a marker period on both paths");
  control_partner_reset_begin();
  control_partner_reset_end();
endtask

// PM-1: the partner is reset twice, the second time while this end still
// answers the first initialization. Once every path of the bundle is DOWN
// this end must no longer answer, and it must take the new request.
task automatic control_init_ack_cleared();
  bit up;
  bit drained;
  bit aligned;
  bit answering_seen;
  bit partner_requesting;
  bit down_seen;
  bit seen;
  int waited;
  logic [31:0] bundle_status;
  logic [31:0] status0;
  logic [31:0] status1;
  logic [31:0] discards;
  int sent_at_reset;
  int sent_unheard;
  watchdog_limit = 80000;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_IRQ_ENABLE, 32'h0);
  set_traffic(1'b1, 0, 500);
  run_cycles(800);

  // One path restarts first
  g_bundle[0].u_partner.force_restart(1);
  wait_until_up("path 1 restarted", up);
  if (!up) return;
  run_cycles(400);
  control_clear_all();

  // First reset of the partner under traffic: this end initializes and
  // discards what it held
  u_scoreboard.allow_initialization_loss();
  control_partner_reset_aligned(aligned);
  sum_counter(CNT_FLIT_TX, sent_at_reset);
  answering_seen = 1'b0;
  partner_requesting = 1'b0;
  waited = 0;
  while (!answering_seen && waited < BRING_UP_LIMIT) begin
    reg_read(reg_bundle_status(0), bundle_status);
    waited += 2;
    answering_seen = bundle_status[9];
  end
  partner_requesting = g_bundle[0].u_partner.requesting;
  sum_counter(CNT_FLIT_TX, sent_unheard);
  sent_unheard -= sent_at_reset;
  check(answering_seen && partner_requesting, $sformatf(
        "partner reset: answering %0d while the partner still requests %0d", answering_seen,
        partner_requesting));

  // Second reset while this end answers and the partner never saw INIT_ACK
  u_scoreboard.allow_initialization_loss();
  control_partner_reset_begin();
  control_partner_reset_end();
  $display("tb_top_link: partner 0 reset again at cycle %0d while the block answers", cycle);
  // Flits sent while the partner was in reset or searching for lock were
  // never acknowledged, so they were held in data entries when this end
  // initialized
  reg_read(reg_bundle_cnt(0, CONTROL_BCNT_INIT_DISCARD), discards);
  $display("tb_top_link: %0d flits sent after the partner reset, %0d initialization discards",
           sent_unheard, discards);
  check(sent_unheard > 0 && discards >= 32'(sent_unheard), $sformatf(
        "the first initialization discarded %0d flits, but %0d were sent unheard after the partner reset",
        discards, sent_unheard));
  control_irq_round(CONTROL_IRQ_INIT_DISCARD, "INIT_DISCARD");

  // The block loses lock on both paths; while both are DOWN it answers no more
  down_seen = 1'b0;
  waited = 0;
  while (!down_seen && waited < CONTROL_LOCK_LOSS_LIMIT) begin
    reg_read(reg_path_status(0), status0);
    reg_read(reg_path_status(1), status1);
    waited += 4;
    if (!control_both_down(status0, status1)) continue;
    reg_read(reg_bundle_status(0), bundle_status);
    reg_read(reg_path_status(0), status0);
    reg_read(reg_path_status(1), status1);
    down_seen = control_both_down(status0, status1);
  end
  check(down_seen, "the partner's reset did not take both paths DOWN");
  if (down_seen)
    check(!bundle_status[9], $sformatf(
          "bundle 0 status 0x%08h with every path DOWN: INIT_ACK of the first initialization kept",
          bundle_status));

  // The new request is answered and the bundle runs again
  wait_until_up("after the second partner reset", up);
  check(!g_bundle[0].u_partner.requesting, "the partner's second request was never answered");
  control_clear_all();
  if (!up) return;
  run_cycles(2000);
  drain("INIT_ACK cleared", drained);
endtask

// Keeps partner 0 losing every control flit it receives on its path 1
task automatic control_drop_path1_control();
  while (g_bundle[0].u_partner.rx_loss_requests.size() < 64)
    g_bundle[0].u_partner.request_rx_loss(CONTROL_RX_LOSS_CONTROL, 1, ANY, ANY, ANY);
endtask

// PM-2: the partner is reset while one of its blocks sits in the soft
// decoder here, and path 1, still in its restart exchange, brings the new
// request first. The late result must not land in the fresh window.
task automatic control_init_after_soft_result();
  bit up;
  bit drained;
  bit aligned;
  bit pending;
  int escalated;
  int finished;
  int soft_ok;
  int soft_fail;
  int overflow;
  int old_next[VCS];
  int waited;
  logic [31:0] status;
  watchdog_limit = 80000;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(0);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_IRQ_ENABLE, 32'h0);
  set_traffic(1'b1, 0, 500);
  run_cycles(600);

  // Path 1 restarts, but the partner drops its control flits, so the block
  // keeps it in the exchange
  pt_new_flits[0][1] = 1'b0;
  g_bundle[0].u_partner.force_restart(1);
  waited = 0;
  status = '0;
  while (waited < BRING_UP_LIMIT) begin
    control_drop_path1_control();
    run_cycles(16);
    waited += 16;
    if (waited % 256 == 0) begin
      reg_read(reg_path_status(1), status);
      if (path_field(status, 0, 3) == 1 && status[3]) break;
    end
  end
  check(path_field(status, 0, 3) == 1 && status[3], $sformatf(
        "path 1 status 0x%08h, expected WAKING with lock", status));

  // Noise on path 0 into the block escalates blocks while path 1 waits
  ber_up[0] = CONTROL_ESCALATING_BER;
  line_serial++;
  for (int i = 0; i < 200; i++) begin
    control_drop_path1_control();
    run_cycles(10);
  end

  // Partner reset at a marker boundary with a block of path 0 pending
  pending = 1'b0;
  for (int attempt = 0; attempt < 8 && !pending; attempt++) begin
    while (g_bundle[0].u_partner.tx_position[0] < CONTROL_PERIOD - 40 ||
           g_bundle[0].u_partner.tx_position[0] == CONTROL_PERIOD - 1) begin
      control_drop_path1_control();
      @(posedge clk);
    end
    read_counter(0, CONTROL_CNT_ESCALATED, escalated);
    read_counter(0, CONTROL_CNT_SOFT_OK, soft_ok);
    read_counter(0, CONTROL_CNT_SOFT_FAIL, soft_fail);
    read_counter(0, CONTROL_CNT_OVERFLOW, overflow);
    pending = escalated > soft_ok + soft_fail + overflow;
    $display("tb_top_link: cycle %0d path 0: %0d escalated, %0d soft OK, %0d soft failed, %0d overflows",
             cycle, escalated, soft_ok, soft_fail, overflow);
    if (!pending) run_cycles(60);
  end
  check(pending, "no block of path 0 in soft decoding at any marker boundary");
  for (int vc = 0; vc < VCS; vc++) old_next[vc] = int'(g_bundle[0].u_partner.next_bsn[vc]);
  u_scoreboard.allow_initialization_loss();
  control_partner_reset_aligned(aligned);
  ber_up[0] = 0.0;
  line_serial++;
  finished = soft_ok + soft_fail + overflow;
  run_cycles(600);
  read_counter(0, CONTROL_CNT_SOFT_OK, soft_ok);
  read_counter(0, CONTROL_CNT_SOFT_FAIL, soft_fail);
  read_counter(0, CONTROL_CNT_OVERFLOW, overflow);
  check(soft_ok + soft_fail + overflow > finished, $sformatf(
        "no soft result of path 0 after the partner reset (%0d before, %0d after)", finished,
        soft_ok + soft_fail + overflow));
  pt_new_flits[0][1] = 1'b1;
  wait_until_up("after the partner reset", up);
  if (!up) return;

  // New flits run past the BSNs of the pending block's numbering
  waited = 0;
  while ((int'(g_bundle[0].u_partner.next_bsn[0]) <= old_next[0] + 8 ||
          int'(g_bundle[0].u_partner.next_bsn[1]) <= old_next[1] + 8) && waited < 20000) begin
    run_cycles(100);
    waited += 100;
  end
  check(waited < 20000, $sformatf("new BSNs %0d and %0d did not pass the old %0d and %0d",
                                  g_bundle[0].u_partner.next_bsn[0], g_bundle[0].u_partner.next_bsn[1],
                                  old_next[0], old_next[1]));
  drain("initialization after a soft result", drained);
  control_clear_all();
endtask

// Flits partner 0 holds unreleased, the larger of its two VCs
function automatic int control_partner_held();
  int count[VCS];
  for (int vc = 0; vc < VCS; vc++) begin
    count[vc] = 0;
    for (int bsn = 0; bsn < (1 << `TRO_BSN_W); bsn++)
      if (g_bundle[0].u_partner.store_full[vc][bsn]) count[vc]++;
  end
  return count[0] > count[1] ? count[0] : count[1];
endfunction

// PM-3: this end is reset alone, and path 1 into it runs CONTROL_LATE_SKEW
// beats behind, so control flits the partner sent before it initialized
// arrive after INIT_ACK. Their old credit must not raise the fresh count.
task automatic control_stale_credit();
  bit up;
  bit drained;
  int inits;
  int waited;
  int heads[VCS];
  longint init_cycle;
  int held;
  logic [31:0] data;
  watchdog_limit = 80000;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(0);
  for (int lane = 0; lane < `TRO_LANES; lane++) skew_up[1][lane] = CONTROL_LATE_SKEW;
  skew_serial++;
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  set_traffic(1'b1, 0, 500);
  run_cycles(1500);

  // Old heads in 1 to 511 make the old credit look newer than the fresh one
  for (int vc = 0; vc < VCS; vc++) heads[vc] = int'(g_bundle[0].u_partner.head[vc]);
  check(heads[0] > 0 && heads[0] < 448 && heads[1] > 0 && heads[1] < 448, $sformatf(
        "partner heads %0d and %0d outside the range that tests the old credit", heads[0],
        heads[1]));

  // This end alone is reset, with a read in the first cycle after
  inits = pt_inits[0];
  @(posedge clk);
  #1 dut_rst_n = 1'b0;
  repeat (5) @(posedge clk);
  fork
    #1 dut_rst_n = 1'b1;
    u_apb.read_check(reg_bundle_status(0), 32'h100);
  join
  check(u_apb.last_completed && u_apb.last_wait_states == 1,
        "APB read in the first cycle after reset did not complete in three cycles");
  pt_hold[0] = 1'b1;
  program_block();
  control_no_leader();
  waited = 0;
  while (pt_inits[0] == inits && waited < BRING_UP_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  init_cycle = cycle;
  check(pt_inits[0] == inits + 1, "the partner did not initialize the bundle");
  $display("tb_top_link: partner initialized at cycle %0d, path 1 into the block %0d beats late",
           init_cycle, CONTROL_LATE_SKEW);
  u_scoreboard.allow_initialization_loss();
  wait_until_up("after reset", up);
  if (!up) return;

  // The partner holds its releases, so only its credit limits what is sent
  run_cycles(1500);
  held = control_partner_held();
  check(held >= `TRO_BSN_WINDOW / 8, $sformatf("the partner held only %0d flits, credit not reached",
                                              held));
  pt_hold[0] = 1'b0;
  run_cycles(1000);
  drain("stale credit", drained);
  reg_read(reg_bundle_cnt(0, BCNT_OVER_CREDIT), data);
  check(data == 0, $sformatf("%0d flits counted beyond credit", data));
endtask

// A protocol-correct partner never exceeds its credit, so partner 0 is made
// to skip 300 BSNs of its request VC: the next request it sends lies 256 to
// 511 ahead of this end's head. A reset of the partner then starts the
// bundle afresh.
localparam int CONTROL_BSN_SKIP = 300;

task automatic control_over_credit();
  bit up;
  bit drained;
  bit aligned;
  bit seen;
  logic [31:0] counted;
  logic [`TRO_BSN_W-1:0] skipped;
  watchdog_limit = 80000;
  clear_layout();
  add_path(0, 0, 0);
  add_path(1, 0, 1);
  route_over_bundles();
  set_all_lines(0.0, 1000, 1000);
  set_all_skews(4);
  start("bring-up", up);
  if (!up) return;
  control_no_leader();
  reg_write(REG_IRQ_ENABLE, 32'h0);
  set_traffic(1'b1, 2, 500);
  run_cycles(800);
  drain("before the skip", drained);
  if (!drained) return;

  skipped = g_bundle[0].u_partner.next_bsn[0] + `TRO_BSN_W'(CONTROL_BSN_SKIP);
  g_bundle[0].u_partner.next_bsn[0] = skipped;
  g_bundle[0].u_partner.credit_limit[0] = skipped + 1'b1;
  g_bundle[0].u_source.size_limit = 1;
  g_bundle[0].u_source.flit_limit = g_bundle[0].u_source.flits_sent[0] +
      g_bundle[0].u_source.flits_sent[1] + 1;
  set_traffic(1'b1, 0, 0);
  control_wait_raw(CONTROL_IRQ_OVER_CREDIT, CONTROL_EVENT_LIMIT, seen);
  check(seen, $sformatf("no OVER_CREDIT event for BSN %0d, %0d ahead of the head", skipped,
                        CONTROL_BSN_SKIP));
  reg_read(reg_bundle_cnt(0, BCNT_OVER_CREDIT), counted);
  check(counted >= 1, "flit beyond credit not counted");
  if (seen) control_irq_round(CONTROL_IRQ_OVER_CREDIT, "OVER_CREDIT");

  // The partner is reset, the block initializes the bundle again
  set_traffic(1'b0, 0, 0);
  u_scoreboard.allow_initialization_loss();
  control_partner_reset_aligned(aligned);
  g_bundle[0].u_source.size_limit = 4;
  g_bundle[0].u_source.flit_limit = -1;
  wait_until_up("after the partner reset", up);
  control_clear_all();
  if (!up) return;
  set_traffic(1'b1, 2, 500);
  run_cycles(1500);
  drain("over credit", drained);
endtask

`include "tro_defs.vh"
`include "tro_csr_map.vh"

// APB front end of the register block. A transfer starts in any cycle with
// PSEL high while none is open, and its address is decoded into one select per
// register group and registered with the direction and write data. The first
// access cycle reads and checks against those registers, and the second
// answers with PREADY high and commits an accepted write at its end.
module tro_csr_apb (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_pwrite,
    input  wire [`TRO_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`TRO_APB_DATA_W-1:0] s_apb_pwdata,
    output wire [`TRO_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // Registered request, valid from the first access cycle to the end
    output wire                       access,
    output wire                       access_write,
    output wire                       access_aligned,
    output wire [`TRO_APB_ADDR_W-3:0] access_index,
    output wire [`TRO_CSR_GROUPS-1:0] access_select,
    output wire [`TRO_APB_DATA_W-1:0] access_data,

    // Answer of the register groups in the first access cycle
    input wire                       read_mapped,
    input wire [`TRO_APB_DATA_W-1:0] read_value,
    input wire                       write_refused,

    // Accepted write, in the second access cycle
    output wire commit
);

  localparam DATA_W = `TRO_APB_DATA_W;
  localparam INDEX_W = `TRO_APB_ADDR_W - 2;
  localparam GROUPS = `TRO_CSR_GROUPS;

  // Groups: first word and span width
  localparam GLOBAL_BASE = `TRO_CSR_GLOBAL_BASE;
  localparam GLOBAL_SPAN_W = `TRO_CSR_GLOBAL_SPAN_W;
  localparam PATH_CFG_BASE = `TRO_CSR_PATH_CFG_BASE;
  localparam PATH_STATUS_BASE = `TRO_CSR_PATH_STATUS_BASE;
  localparam PATH_SPAN_W = `TRO_CSR_PATH_SPAN_W;
  localparam ROUTE_BASE = `TRO_CSR_ROUTE_BASE;
  localparam ROUTE_SPAN_W = `TRO_CSR_ROUTE_SPAN_W;
  localparam RESERVE_BASE = `TRO_CSR_RESERVE_BASE;
  localparam RESERVE_SPAN_W = `TRO_CSR_RESERVE_SPAN_W;
  localparam BUNDLE_STATUS_BASE = `TRO_CSR_BUNDLE_STATUS_BASE;
  localparam BUNDLE_STATUS_SPAN_W = `TRO_CSR_BUNDLE_STATUS_SPAN_W;
  localparam SETTING_BASE = `TRO_CSR_SETTING_BASE;
  localparam SETTING_SPAN_W = `TRO_CSR_SETTING_SPAN_W;
  localparam PATH_CNT_BASE = `TRO_CSR_PATH_CNT_BASE;
  localparam PATH_CNT_SPAN_W = `TRO_CSR_PATH_CNT_SPAN_W;
  localparam BUNDLE_CNT_BASE = `TRO_CSR_BUNDLE_CNT_BASE;
  localparam BUNDLE_CNT_SPAN_W = `TRO_CSR_BUNDLE_CNT_SPAN_W;
  localparam PATH_QUEUE_BASE = `TRO_CSR_PATH_QUEUE_BASE;
  localparam BACKLOG_BASE = `TRO_CSR_BACKLOG_BASE;
  localparam RX_CNT_BASE = `TRO_CSR_RX_CNT_BASE;
  localparam RX_CNT_SPAN_W = `TRO_CSR_RX_CNT_SPAN_W;

  // Membership of a word number in a group aligned to its span
  function in_group;
    input [DATA_W-1:0] number;
    input [DATA_W-1:0] base;
    input [DATA_W-1:0] span_w;
    begin
      in_group = (number >> span_w) == (base >> span_w);
    end
  endfunction

  reg wait_reg;
  reg pready_reg;
  reg pslverr_reg;
  reg [DATA_W-1:0] prdata_reg;
  reg commit_reg;
  reg write_reg;
  reg aligned_reg;
  reg [INDEX_W-1:0] index_reg;
  reg [GROUPS-1:0] select_reg;
  reg [DATA_W-1:0] data_reg;

  // A transfer starts wherever PSEL finds none open. An access phase whose
  // setup fell in reset is then taken as a setup, so that transfer ends two
  // cycles late instead of hanging.
  wire start = s_apb_psel && !wait_reg && !pready_reg;

  // Group decode of the setup phase
  wire [INDEX_W-1:0] setup_index = s_apb_paddr[`TRO_APB_ADDR_W-1:2];
  wire [DATA_W-1:0] setup_number = {{(DATA_W - INDEX_W) {1'b0}}, setup_index};
  wire [GROUPS-1:0] setup_select;
  assign setup_select[`TRO_CSR_GLOBAL] = in_group(setup_number, GLOBAL_BASE, GLOBAL_SPAN_W);
  assign setup_select[`TRO_CSR_PATH_CFG] = in_group(setup_number, PATH_CFG_BASE, PATH_SPAN_W);
  assign setup_select[`TRO_CSR_PATH_STATUS] = in_group(setup_number, PATH_STATUS_BASE, PATH_SPAN_W);
  assign setup_select[`TRO_CSR_ROUTE] = in_group(setup_number, ROUTE_BASE, ROUTE_SPAN_W);
  assign setup_select[`TRO_CSR_RESERVE] = in_group(setup_number, RESERVE_BASE, RESERVE_SPAN_W);
  assign setup_select[`TRO_CSR_BUNDLE_STATUS] = in_group(
      setup_number, BUNDLE_STATUS_BASE, BUNDLE_STATUS_SPAN_W
  );
  assign setup_select[`TRO_CSR_SETTING] = in_group(setup_number, SETTING_BASE, SETTING_SPAN_W);
  assign setup_select[`TRO_CSR_PATH_CNT] = in_group(setup_number, PATH_CNT_BASE, PATH_CNT_SPAN_W);
  assign setup_select[`TRO_CSR_BUNDLE_CNT] = in_group(
      setup_number, BUNDLE_CNT_BASE, BUNDLE_CNT_SPAN_W
  );
  assign setup_select[`TRO_CSR_PATH_QUEUE] = in_group(setup_number, PATH_QUEUE_BASE, PATH_SPAN_W);
  assign setup_select[`TRO_CSR_BACKLOG] = in_group(setup_number, BACKLOG_BASE, PATH_SPAN_W);
  assign setup_select[`TRO_CSR_RX_CNT] = in_group(setup_number, RX_CNT_BASE, RX_CNT_SPAN_W);

  // Request capture
  always @(posedge clk) begin
    if (!rst_n) begin
      select_reg <= {GROUPS{1'b0}};
    end else if (start) begin
      select_reg <= setup_select;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      write_reg   <= s_apb_pwrite;
      aligned_reg <= s_apb_paddr[1:0] == 2'b00;
      index_reg   <= setup_index;
      data_reg    <= s_apb_pwdata;
    end
  end

  // Answer of the first access cycle, given in the second
  wire error = !aligned_reg || !read_mapped || (write_reg && write_refused);

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg    <= 1'b0;
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg  <= {DATA_W{1'b0}};
      commit_reg  <= 1'b0;
    end else begin
      wait_reg    <= start;
      pready_reg  <= wait_reg;
      pslverr_reg <= wait_reg && error;
      prdata_reg  <= (wait_reg && !write_reg && !error) ? read_value : {DATA_W{1'b0}};
      commit_reg  <= wait_reg && write_reg && !error;
    end
  end

  // Outputs
  assign s_apb_pready = rst_n && pready_reg;
  assign s_apb_pslverr = rst_n && pslverr_reg;
  assign s_apb_prdata = prdata_reg;

  assign access = wait_reg;
  assign access_write = write_reg;
  assign access_aligned = aligned_reg;
  assign access_index = index_reg;
  assign access_select = select_reg;
  assign access_data = data_reg;
  assign commit = commit_reg;

endmodule

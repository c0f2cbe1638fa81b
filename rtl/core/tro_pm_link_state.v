`include "tro_defs.vh"

// Link-state words of the path manager. We keep one word per bundle, bump its
// change counter whenever another field changes and hold every value for 16
// cycles, merging changes that come sooner. Received words are applied in path
// order against the newest counter of their bundle, and each flit's credit is
// qualified against the counter that was newest before its own word. The
// results are registered, so credit_take comes one cycle after the flit.
module tro_pm_link_state #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [                 PATHS-1:0] cfg_path_enable,
    input wire [PATHS*`TRO_BUNDLE_ID_W-1:0] cfg_path_bundle,
    input wire [ PATHS*`TRO_POSITION_W-1:0] cfg_path_position,

    // Own view of every path and bundle
    input  wire [                    PATHS-1:0] own_park,
    input  wire [    PATHS*`TRO_TX_STATE_W-1:0] own_tx_state,
    input  wire [                    PATHS-1:0] own_restart,
    input  wire [                  BUNDLES-1:0] own_init,
    output wire [BUNDLES*`TRO_LINK_STATE_W-1:0] word_out,

    // Words received on the paths
    input  wire [                  PATHS-1:0] ls_valid,
    input  wire [PATHS*`TRO_LINK_STATE_W-1:0] ls_word,
    input  wire [                BUNDLES-1:0] requesting,
    output wire [                  PATHS-1:0] credit_take,

    // Partner view per bundle position, from the newest applied word
    output wire [                BUNDLES*`TRO_POSITIONS-1:0] partner_park,
    output wire [BUNDLES*`TRO_POSITIONS*`TRO_TX_STATE_W-1:0] partner_tx_state,
    output wire [                BUNDLES*`TRO_POSITIONS-1:0] partner_restart,
    output wire [             BUNDLES*`TRO_LS_COUNTER_W-1:0] newest
);

  localparam FIELDS_W = `TRO_POSITIONS * `TRO_LS_PATH_W;
  localparam COUNT_W = `TRO_LS_COUNTER_W;
  localparam COUNT_LSB = FIELDS_W;
  localparam HOLD_W = 4;
  localparam [HOLD_W-1:0] HOLD_LAST = 4'd15;

  integer p;
  integer q;
  integer b;
  integer k;

  // Newer-or-equal of two change counters: the modular distance lies in
  // the lower half of the counter space
  function newer_or_equal;
    input [COUNT_W-1:0] a;
    input [COUNT_W-1:0] c;
    reg [COUNT_W-1:0] distance;
    begin
      distance = a - c;
      newer_or_equal = ~distance[COUNT_W-1];
    end
  endfunction

  // Own word fields wanted this cycle
  reg [BUNDLES*FIELDS_W-1:0] wanted_fields;
  always @* begin
    wanted_fields = {(BUNDLES * FIELDS_W) {1'b0}};
    for (b = 0; b < BUNDLES; b = b + 1) begin
      for (k = 0; k < `TRO_POSITIONS; k = k + 1) begin
        for (p = 0; p < PATHS; p = p + 1) begin
          if (cfg_path_enable[p]
                        && cfg_path_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == b[`TRO_BUNDLE_ID_W-1:0]
                        && cfg_path_position[p*`TRO_POSITION_W+:`TRO_POSITION_W] == k[`TRO_POSITION_W-1:0]) begin
            wanted_fields[b*FIELDS_W+k*`TRO_LS_PATH_W+:`TRO_LS_PATH_W] = {
              own_restart[p], own_tx_state[p*`TRO_TX_STATE_W+:`TRO_TX_STATE_W], own_park[p]
            };
          end
        end
      end
    end
  end

  // Own words with counter and hold
  reg [BUNDLES*FIELDS_W-1:0] fields_reg;
  reg [BUNDLES-1:0] init_reg;
  reg [BUNDLES*COUNT_W-1:0] counter_reg;
  reg [BUNDLES*HOLD_W-1:0] hold_reg;

  genvar gb;
  generate
    for (gb = 0; gb < BUNDLES; gb = gb + 1) begin : bundle_word
      wire [FIELDS_W-1:0] wanted = wanted_fields[gb*FIELDS_W+:FIELDS_W];
      wire held = hold_reg[gb*HOLD_W+:HOLD_W] == HOLD_LAST;
      wire change = held && (wanted != fields_reg[gb*FIELDS_W+:FIELDS_W]
                                   || own_init[gb] != init_reg[gb]);

      always @(posedge clk) begin
        if (!rst_n) begin
          fields_reg[gb*FIELDS_W+:FIELDS_W] <= {FIELDS_W{1'b0}};
          init_reg[gb] <= 1'b1;
          counter_reg[gb*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          hold_reg[gb*HOLD_W+:HOLD_W] <= {HOLD_W{1'b0}};
        end else if (change) begin
          fields_reg[gb*FIELDS_W+:FIELDS_W] <= wanted;
          init_reg[gb] <= own_init[gb];
          counter_reg[gb*COUNT_W+:COUNT_W] <= counter_reg[gb*COUNT_W+:COUNT_W] + 1'b1;
          hold_reg[gb*HOLD_W+:HOLD_W] <= {HOLD_W{1'b0}};
        end else if (!held) begin
          hold_reg[gb*HOLD_W+:HOLD_W] <= hold_reg[gb*HOLD_W+:HOLD_W] + 1'b1;
        end
      end

      // PSN_LOW is filled in by each path's transmitter
      assign word_out[gb*`TRO_LINK_STATE_W+:`TRO_LINK_STATE_W] = {
        init_reg[gb],
        {`TRO_PSN_W{1'b0}},
        counter_reg[gb*COUNT_W+:COUNT_W],
        fields_reg[gb*FIELDS_W+:FIELDS_W]
      };
    end
  endgenerate

  // Received words use a registered copy of the configuration, which
  // takes the configuration decode off the path-order chain. A path takes
  // a new bundle or position only while it is DOWN and receives nothing,
  // so the copy is never late for a word.
  reg [PATHS*`TRO_BUNDLE_ID_W-1:0] rx_bundle;
  reg [ PATHS*`TRO_POSITION_W-1:0] rx_position;
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_bundle   <= {(PATHS * `TRO_BUNDLE_ID_W) {1'b0}};
      rx_position <= {(PATHS * `TRO_POSITION_W) {1'b0}};
    end else begin
      rx_bundle   <= cfg_path_bundle;
      rx_position <= cfg_path_position;
    end
  end

  // Received word fields
  reg [PATHS*COUNT_W-1:0] rx_counter;
  reg [PATHS-1:0] rx_forced;
  always @* begin
    for (p = 0; p < PATHS; p = p + 1) begin
      rx_counter[p*COUNT_W+:COUNT_W] = ls_word[p*`TRO_LINK_STATE_W+COUNT_LSB+:COUNT_W];
      rx_forced[p] = ls_word[p*`TRO_LINK_STATE_W+`TRO_LS_INIT] || ls_word[p*
      `TRO_LINK_STATE_W
      +rx_position[p*`TRO_POSITION_W+:`TRO_POSITION_W]*
      `TRO_LS_PATH_W
      +`TRO_LS_RESTART];
    end
  end

  // Comparisons done side by side: each word against the registered newest
  // counter of its bundle and against every lower path's word, so the
  // path-order chain below only selects among ready results
  reg [BUNDLES*COUNT_W-1:0] newest_reg;
  reg [PATHS-1:0] ge_newest;
  reg [PATHS*PATHS-1:0] ge_pair;
  reg [PATHS*PATHS-1:0] same_bundle_next;
  reg [PATHS*PATHS-1:0] same_bundle;
  always @* begin
    ge_pair = {(PATHS * PATHS) {1'b0}};
    same_bundle_next = {(PATHS * PATHS) {1'b0}};
    for (p = 0; p < PATHS; p = p + 1) begin
      ge_newest[p] = newer_or_equal(
        rx_counter[p*COUNT_W+:COUNT_W],
        newest_reg[rx_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]*COUNT_W+:COUNT_W]
      );
      for (q = 0; q < p; q = q + 1) begin
        ge_pair[p*PATHS+q] =
            newer_or_equal(rx_counter[p*COUNT_W+:COUNT_W], rx_counter[q*COUNT_W+:COUNT_W]);
        same_bundle_next[p*PATHS+q] =
                    cfg_path_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]
                    == cfg_path_bundle[q*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      same_bundle <= {(PATHS * PATHS) {1'b0}};
    end else begin
      same_bundle <= same_bundle_next;
    end
  end

  // Path-order chain
  reg [PATHS-1:0] applied;
  reg [PATHS-1:0] take;
  reg ge_before;
  always @* begin
    applied = {PATHS{1'b0}};
    take = {PATHS{1'b0}};
    for (p = 0; p < PATHS; p = p + 1) begin
      ge_before = ge_newest[p];
      for (q = 0; q < p; q = q + 1) begin
        if (same_bundle[p*PATHS+q] && applied[q]) begin
          ge_before = ge_pair[p*PATHS+q];
        end
      end
      applied[p] = ls_valid[p] && (rx_forced[p] || ge_before);
      take[p] = ls_valid[p] && ge_before
                && !requesting[rx_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]];
    end
  end

  // Last applied word of each bundle
  reg [ BUNDLES*COUNT_W-1:0] newest_next;
  reg [BUNDLES*FIELDS_W-1:0] view_next;
  reg [BUNDLES*FIELDS_W-1:0] view_reg;
  always @* begin
    newest_next = newest_reg;
    view_next   = view_reg;
    for (b = 0; b < BUNDLES; b = b + 1) begin
      for (p = 0; p < PATHS; p = p + 1) begin
        if (applied[p] && rx_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == b[`TRO_BUNDLE_ID_W-1:0]) begin
          newest_next[b*COUNT_W+:COUNT_W] = rx_counter[p*COUNT_W+:COUNT_W];
          view_next[b*FIELDS_W+:FIELDS_W] = ls_word[p*`TRO_LINK_STATE_W+:FIELDS_W];
        end
      end
    end
  end

  reg [PATHS-1:0] take_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      newest_reg <= {(BUNDLES * COUNT_W) {1'b0}};
      view_reg   <= {(BUNDLES * FIELDS_W) {1'b0}};
      take_reg   <= {PATHS{1'b0}};
    end else begin
      newest_reg <= newest_next;
      view_reg   <= view_next;
      take_reg   <= take;
    end
  end

  assign credit_take = take_reg;
  assign newest = newest_reg;

  // Partner view fields
  genvar gk;
  generate
    for (gk = 0; gk < BUNDLES * `TRO_POSITIONS; gk = gk + 1) begin : view_field
      assign partner_park[gk] = view_reg[gk*`TRO_LS_PATH_W+`TRO_LS_PARK];
      assign partner_tx_state[gk*`TRO_TX_STATE_W+:`TRO_TX_STATE_W] =
                view_reg[gk*`TRO_LS_PATH_W+1+:`TRO_TX_STATE_W];
      assign partner_restart[gk] = view_reg[gk*`TRO_LS_PATH_W+`TRO_LS_RESTART];
    end
  endgenerate

endmodule

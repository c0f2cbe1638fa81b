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

    // Configuration, bundle and position as a registered copy
    input wire [                 PATHS-1:0] cfg_path_enable,
    input wire [PATHS*`TRO_BUNDLE_ID_W-1:0] path_bundle,
    input wire [ PATHS*`TRO_POSITION_W-1:0] path_position,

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
  integer f;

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

  // Boolean product of two maps between paths: row i of the result holds
  // every path that the second map reaches from a path the first reaches
  // from i
  function [PATHS*PATHS-1:0] compose;
    input [PATHS*PATHS-1:0] first_map;
    input [PATHS*PATHS-1:0] second_map;
    integer i;
    integer j;
    integer m;
    begin
      compose = {(PATHS * PATHS) {1'b0}};
      for (i = 0; i < PATHS; i = i + 1) begin
        for (j = 0; j < PATHS; j = j + 1) begin
          for (m = 0; m < PATHS; m = m + 1) begin
            if (first_map[i*PATHS+m] && second_map[m*PATHS+j]) begin
              compose[i*PATHS+j] = 1'b1;
            end
          end
        end
      end
    end
  endfunction

  // Path at each bundle position, decoded into a register so that the
  // fields below see no configuration decode. The own word thus follows a
  // configuration change a cycle later, which its 16-cycle hold hides.
  localparam OWNERS = BUNDLES * `TRO_POSITIONS;
  reg [OWNERS*PATHS-1:0] owner_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg <= {(OWNERS * PATHS) {1'b0}};
    end else begin
      for (b = 0; b < BUNDLES; b = b + 1) begin
        for (k = 0; k < `TRO_POSITIONS; k = k + 1) begin
          for (p = 0; p < PATHS; p = p + 1) begin
            owner_reg[(b*`TRO_POSITIONS+k)*PATHS+p] <= cfg_path_enable[p]
                && path_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == b[`TRO_BUNDLE_ID_W-1:0]
                && path_position[p*`TRO_POSITION_W+:`TRO_POSITION_W] == k[`TRO_POSITION_W-1:0];
          end
        end
      end
    end
  end

  // Own word fields wanted this cycle
  reg [BUNDLES*FIELDS_W-1:0] wanted_fields;
  always @* begin
    wanted_fields = {(BUNDLES * FIELDS_W) {1'b0}};
    for (b = 0; b < BUNDLES; b = b + 1) begin
      for (k = 0; k < `TRO_POSITIONS; k = k + 1) begin
        for (p = 0; p < PATHS; p = p + 1) begin
          if (owner_reg[(b*`TRO_POSITIONS+k)*PATHS+p]) begin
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

  // Received words use the registered copy of the configuration, which
  // keeps the configuration decode off the path-order logic. A path takes a
  // new bundle or position only while it is DOWN and receives nothing, so
  // the copy is never late for a word.
  wire [PATHS*`TRO_BUNDLE_ID_W-1:0] rx_bundle = path_bundle;
  wire [PATHS*`TRO_POSITION_W-1:0] rx_position = path_position;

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

  // Compares, all side by side: each word against the newest counter of
  // every bundle and against every lower path's word. The word's own bundle
  // picks one result afterwards, which keeps the bundle decode and an
  // eight-bit multiplexer off the loop through newest_reg.
  reg [BUNDLES*COUNT_W-1:0] newest_reg;
  reg [PATHS-1:0] ge_newest;
  reg [PATHS*PATHS-1:0] ge_pair;
  reg [PATHS*PATHS-1:0] same_bundle;
  always @* begin
    ge_pair = {(PATHS * PATHS) {1'b0}};
    same_bundle = {(PATHS * PATHS) {1'b0}};
    for (p = 0; p < PATHS; p = p + 1) begin
      ge_newest[p] = 1'b0;
      for (b = 0; b < BUNDLES; b = b + 1) begin
        if (rx_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == b[`TRO_BUNDLE_ID_W-1:0]
            && newer_or_equal(
                rx_counter[p*COUNT_W+:COUNT_W], newest_reg[b*COUNT_W+:COUNT_W]
            )) begin
          ge_newest[p] = 1'b1;
        end
      end
      for (q = 0; q < p; q = q + 1) begin
        ge_pair[p*PATHS+q] =
            newer_or_equal(rx_counter[p*COUNT_W+:COUNT_W], rx_counter[q*COUNT_W+:COUNT_W]);
        same_bundle[p*PATHS+q] = rx_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]
            == rx_bundle[q*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W];
      end
    end
  end

  // Path order as a list. Once the word of path f is applied, the next word
  // applied in its bundle is the first higher one that is forced or newer
  // than or equal to f's, whatever the newest counter was. So the successor
  // of every word (step, itself at the end of its list) and the words each
  // list reaches come from the received words alone, and the newest counter
  // only picks where its bundle's list starts. This keeps the eight-step
  // path-order chain off the loop through newest_reg.
  reg [PATHS*PATHS-1:0] follows;
  reg [PATHS*PATHS-1:0] step;
  reg [PATHS*PATHS-1:0] adjacent;
  reg [PATHS*PATHS-1:0] reach_one;
  reg found;
  always @* begin
    follows   = {(PATHS * PATHS) {1'b0}};
    step      = {(PATHS * PATHS) {1'b0}};
    adjacent  = {(PATHS * PATHS) {1'b0}};
    reach_one = {(PATHS * PATHS) {1'b0}};
    for (f = 0; f < PATHS; f = f + 1) begin
      found = 1'b0;
      for (p = f + 1; p < PATHS; p = p + 1) begin
        follows[f*PATHS+p] = ls_valid[p] && same_bundle[p*PATHS+f]
            && (rx_forced[p] || ge_pair[p*PATHS+f]);
        adjacent[f*PATHS+p] = !found;
        step[f*PATHS+p] = follows[f*PATHS+p] && !found;
        reach_one[f*PATHS+p] = step[f*PATHS+p];
        found = found || follows[f*PATHS+p];
      end
      step[f*PATHS+f] = !found;
      reach_one[f*PATHS+f] = 1'b1;
    end
  end

  // Words each list reaches, by doubling the reach of one step. Only an
  // enabled path that is not DOWN receives words, and a bundle has at most
  // four enabled paths, so a list takes at most three steps and two
  // doublings cover it.
  wire [PATHS*PATHS-1:0] reach_two = compose(reach_one, reach_one);
  wire [PATHS*PATHS-1:0] reach = compose(reach_two, reach_two);

  // Start of each bundle's list: the lowest word that is forced or newer
  // than or equal to the newest counter
  reg [PATHS-1:0] hit;
  reg [PATHS-1:0] first;
  always @* begin
    for (p = 0; p < PATHS; p = p + 1) begin
      hit[p] = ls_valid[p] && (rx_forced[p] || ge_newest[p]);
    end
    for (p = 0; p < PATHS; p = p + 1) begin
      first[p] = hit[p];
      for (q = 0; q < p; q = q + 1) begin
        if (hit[q] && same_bundle[p*PATHS+q]) begin
          first[p] = 1'b0;
        end
      end
    end
  end

  // Applied words and credit qualification. A word's credit is judged
  // against the last word applied below it in its bundle, or against the
  // newest counter when there is none.
  reg [PATHS-1:0] applied;
  reg [PATHS-1:0] started_below;
  reg [PATHS-1:0] ge_before;
  reg [PATHS-1:0] take;
  always @* begin
    for (p = 0; p < PATHS; p = p + 1) begin
      applied[p] = 1'b0;
      for (f = 0; f <= p; f = f + 1) begin
        if (first[f] && reach[f*PATHS+p]) begin
          applied[p] = 1'b1;
        end
      end
    end
    for (p = 0; p < PATHS; p = p + 1) begin
      started_below[p] = 1'b0;
      ge_before[p] = 1'b0;
      for (q = 0; q < p; q = q + 1) begin
        if (first[q] && same_bundle[p*PATHS+q]) begin
          started_below[p] = 1'b1;
        end
        if (applied[q] && same_bundle[p*PATHS+q] && adjacent[q*PATHS+p] && ge_pair[p*PATHS+q]) begin
          ge_before[p] = 1'b1;
        end
      end
      if (!started_below[p]) begin
        ge_before[p] = ge_newest[p];
      end
      take[p] = ls_valid[p] && ge_before[p]
          && !requesting[rx_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W]];
    end
  end

  // Last applied word of each bundle, the end of the list from its start
  reg [ BUNDLES*COUNT_W-1:0] newest_next;
  reg [BUNDLES*FIELDS_W-1:0] view_next;
  reg [BUNDLES*FIELDS_W-1:0] view_reg;
  reg [           PATHS-1:0] last_applied;
  reg [         BUNDLES-1:0] started;
  reg [ BUNDLES*COUNT_W-1:0] last_counter;
  reg [BUNDLES*FIELDS_W-1:0] last_fields;
  always @* begin
    started = {BUNDLES{1'b0}};
    last_counter = {(BUNDLES * COUNT_W) {1'b0}};
    last_fields = {(BUNDLES * FIELDS_W) {1'b0}};
    for (p = 0; p < PATHS; p = p + 1) begin
      last_applied[p] = applied[p] && step[p*PATHS+p];
    end
    for (b = 0; b < BUNDLES; b = b + 1) begin
      for (p = 0; p < PATHS; p = p + 1) begin
        if (last_applied[p] && rx_bundle[p*`TRO_BUNDLE_ID_W+:`TRO_BUNDLE_ID_W] == b[`TRO_BUNDLE_ID_W-1:0]) begin
          started[b] = 1'b1;
          last_counter[b*COUNT_W+:COUNT_W] = last_counter[b*COUNT_W+:COUNT_W]
              | rx_counter[p*COUNT_W+:COUNT_W];
          last_fields[b*FIELDS_W+:FIELDS_W] = last_fields[b*FIELDS_W+:FIELDS_W]
              | ls_word[p*`TRO_LINK_STATE_W+:FIELDS_W];
        end
      end
      newest_next[b*COUNT_W+:COUNT_W] = started[b] ? last_counter[b*COUNT_W+:COUNT_W]
          : newest_reg[b*COUNT_W+:COUNT_W];
      view_next[b*FIELDS_W+:FIELDS_W] = started[b] ? last_fields[b*FIELDS_W+:FIELDS_W]
          : view_reg[b*FIELDS_W+:FIELDS_W];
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

`include "tro_defs.vh"

// Multipath scheduler. Each grant from the switch is offered to one path of
// its output bundle, picked by smooth weighted round robin among the usable
// paths with room for a new flit. Replay requests of marked data entries are
// offered, one at a time, to the healthiest usable path of the bundle other
// than the original, to the original when no other is usable, and wake a
// standby path when it is the only alternate.
module tro_multipath_sched #(
    parameter PATHS   = `TRO_PATHS,
    parameter BUNDLES = `TRO_BUNDLES
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [PATHS*`TRO_BUNDLE_ID_W-1:0]     cfg_path_bundle,

    // Path state from the path manager and the paths
    input  wire [PATHS*`TRO_WEIGHT_W-1:0]        path_weight,
    input  wire [PATHS-1:0]                      path_usable,
    input  wire [PATHS-1:0]                      path_standby,
    input  wire [PATHS-1:0]                      room_new,
    input  wire [PATHS-1:0]                      room_replay,
    output wire [BUNDLES-1:0]                    out_room,

    // New flits from the switch
    input  wire                                  s_grant_valid,
    output wire                                  s_grant_ready,
    input  wire [`TRO_DESC_W-1:0]                s_grant_desc,

    // Replay requests of marked data entries
    input  wire [PATHS-1:0]                      s_replay_req,
    input  wire [PATHS*`TRO_REF_W-1:0]           s_replay_ref,
    input  wire [PATHS*`TRO_DESC_W-1:0]          s_replay_desc,
    output wire [PATHS-1:0]                      s_replay_grant,

    // Per path: new flits and replays to link transmit
    output wire [PATHS-1:0]                      m_desc_valid,
    input  wire [PATHS-1:0]                      m_desc_ready,
    output wire [`TRO_DESC_W-1:0]                m_desc,
    output wire [PATHS-1:0]                      m_replay_valid,
    input  wire [PATHS-1:0]                      m_replay_ready,
    output wire [`TRO_REF_W-1:0]                 m_replay_ref,
    output wire [`TRO_DESC_W-1:0]                m_replay_desc,

    // Wake of a standby path needed for a replay
    output wire [PATHS-1:0]                      wake_req
);

    localparam BUNDLE_W = `TRO_BUNDLE_ID_W;
    localparam PATH_W = `TRO_PATH_ID_W;
    localparam WEIGHT_W = `TRO_WEIGHT_W;
    localparam DESC_W = `TRO_DESC_W;
    localparam REF_W = `TRO_REF_W;

    // Round-robin state, signed, wide enough for eight paths of weight 31
    localparam SCORE_W = 11;
    localparam SUM_W = 9;
    localparam [SCORE_W-1:0] SCORE_MAX = {1'b0, {(SCORE_W - 1) {1'b1}}};
    localparam [SCORE_W-1:0] SCORE_MIN = {1'b1, {(SCORE_W - 1) {1'b0}}};

    // Descriptor and reference fields
    /* verilator lint_off UNUSEDSIGNAL */
    function [BUNDLE_W-1:0] desc_bundle;
        input [DESC_W-1:0] desc;
        begin
            desc_bundle = desc[`TRO_DESC_BUNDLE];
        end
    endfunction

    function [PATH_W-1:0] ref_path;
        input [REF_W-1:0] reference;
        begin
            ref_path = reference[`TRO_REF_PATH];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Saturating signed add of the score and a signed step
    function [SCORE_W-1:0] score_add;
        input [SCORE_W-1:0] score;
        input [SCORE_W-1:0] step;
        reg   [SCORE_W-1:0] sum;
        begin
            sum = score + step;
            if (!score[SCORE_W-1] && !step[SCORE_W-1] && sum[SCORE_W-1]) begin
                score_add = SCORE_MAX;
            end else if (score[SCORE_W-1] && step[SCORE_W-1] && !sum[SCORE_W-1]) begin
                score_add = SCORE_MIN;
            end else begin
                score_add = sum;
            end
        end
    endfunction

    // Run flag, low in reset so that no grant is taken
    reg run_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            run_reg <= 1'b0;
        end else begin
            run_reg <= 1'b1;
        end
    end

    // Path table
    reg  [BUNDLE_W-1:0] path_bundle [0:PATHS-1];
    reg  [WEIGHT_W-1:0] weight      [0:PATHS-1];

    always @* begin : path_table
        integer p;

        for (p = 0; p < PATHS; p = p + 1) begin
            path_bundle[p] = cfg_path_bundle[p*BUNDLE_W+:BUNDLE_W];
            weight[p] = path_weight[p*WEIGHT_W+:WEIGHT_W];
        end
    end

    // Room per output bundle
    reg  [BUNDLES-1:0]  bundle_room;

    always @* begin : room
        integer b;
        integer p;

        for (b = 0; b < BUNDLES; b = b + 1) begin
            bundle_room[b] = 1'b0;
            for (p = 0; p < PATHS; p = p + 1) begin
                if ((path_bundle[p] == b[BUNDLE_W-1:0]) && path_usable[p] && room_new[p]) begin
                    bundle_room[b] = 1'b1;
                end
            end
        end
    end

    assign out_room = bundle_room;

    // New flit offer
    reg                 offer_valid_reg;
    reg  [PATHS-1:0]    offer_path_reg;
    reg  [DESC_W-1:0]   offer_desc_reg;

    assign m_desc_valid = offer_path_reg & path_usable & {PATHS{rst_n}};
    assign m_desc = offer_desc_reg;

    wire                offer_taken = |(m_desc_valid & m_desc_ready);
    wire                offer_held = offer_valid_reg && !offer_taken;

    // An offer whose path is no longer usable is withdrawn and made again
    wire                offer_move = offer_held && !(|(offer_path_reg & path_usable));

    assign s_grant_ready = rst_n && run_reg && !offer_held;

    wire                grant_take = s_grant_valid && s_grant_ready;
    wire                choose = grant_take || offer_move;
    wire [DESC_W-1:0]   choose_desc = offer_held ? offer_desc_reg : s_grant_desc;
    wire [BUNDLE_W-1:0] choose_bundle = desc_bundle(choose_desc);

    // Smooth weighted round robin: every candidate gains its weight, and the
    // one with the highest score, which is picked, loses the candidates' total
    reg  [SCORE_W-1:0]  score_reg   [0:PATHS-1];
    reg  [PATHS-1:0]    candidate;
    reg  [PATHS-1:0]    pick;
    reg  [SUM_W-1:0]    total;
    reg  [PATHS*PATHS-1:0] score_beats;

    always @* begin : score_order
        integer p;
        integer other;

        for (p = 0; p < PATHS; p = p + 1) begin
            for (other = 0; other < PATHS; other = other + 1) begin
                if (other == p) begin
                    score_beats[p*PATHS+other] = 1'b1;
                end else if ($signed(score_reg[p]) == $signed(score_reg[other])) begin
                    score_beats[p*PATHS+other] = (p < other);
                end else begin
                    score_beats[p*PATHS+other] = ($signed(score_reg[p]) > $signed(score_reg[other]));
                end
            end
        end
    end

    always @* begin : new_choice
        integer p;
        integer other;

        total = {SUM_W{1'b0}};
        for (p = 0; p < PATHS; p = p + 1) begin
            candidate[p] = (path_bundle[p] == choose_bundle) && path_usable[p] && room_new[p];
            if (candidate[p]) begin
                total = total + {{(SUM_W - WEIGHT_W) {1'b0}}, weight[p]};
            end
        end
        for (p = 0; p < PATHS; p = p + 1) begin
            pick[p] = candidate[p];
            for (other = 0; other < PATHS; other = other + 1) begin
                if (candidate[other] && !score_beats[p*PATHS+other]) begin
                    pick[p] = 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin : score_update
        integer p;
        reg [SCORE_W-1:0] step;

        for (p = 0; p < PATHS; p = p + 1) begin
            step = {SCORE_W{1'b0}};
            if (choose && candidate[p]) begin
                step = {{(SCORE_W - WEIGHT_W) {1'b0}}, weight[p]};
                if (pick[p]) begin
                    step = step - {{(SCORE_W - SUM_W) {1'b0}}, total};
                end
            end
            if (!rst_n || !path_usable[p]) begin
                score_reg[p] <= {SCORE_W{1'b0}};
            end else begin
                score_reg[p] <= score_add(score_reg[p], step);
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            offer_valid_reg <= 1'b0;
            offer_path_reg <= {PATHS{1'b0}};
        end else if (choose) begin
            offer_valid_reg <= 1'b1;
            offer_path_reg <= pick;
        end else if (offer_taken) begin
            offer_valid_reg <= 1'b0;
            offer_path_reg <= {PATHS{1'b0}};
        end
        if (grant_take) begin
            offer_desc_reg <= s_grant_desc;
        end
    end

    // Replay target of each requester
    reg  [PATHS*PATHS-1:0] weight_beats;

    always @* begin : weight_order
        integer p;
        integer other;

        for (p = 0; p < PATHS; p = p + 1) begin
            for (other = 0; other < PATHS; other = other + 1) begin
                if (other == p) begin
                    weight_beats[p*PATHS+other] = 1'b1;
                end else if (weight[p] == weight[other]) begin
                    weight_beats[p*PATHS+other] = (p < other);
                end else begin
                    weight_beats[p*PATHS+other] = (weight[p] > weight[other]);
                end
            end
        end
    end

    reg  [PATHS*PATHS-1:0] replay_target;
    reg  [PATHS*PATHS-1:0] replay_wake;
    reg  [PATHS-1:0]    replay_ready;

    always @* begin : replay_choice
        integer r;
        integer p;
        integer other;
        reg [BUNDLE_W-1:0] bundle;
        reg [PATH_W-1:0]   original;
        reg [PATHS-1:0]    same;
        reg [PATHS-1:0]    alternate;
        reg [PATHS-1:0]    parked;
        reg [PATHS-1:0]    best;
        reg [PATHS-1:0]    first_parked;
        reg [PATHS-1:0]    home;

        for (r = 0; r < PATHS; r = r + 1) begin
            bundle = desc_bundle(s_replay_desc[r*DESC_W+:DESC_W]);
            original = ref_path(s_replay_ref[r*REF_W+:REF_W]);
            for (p = 0; p < PATHS; p = p + 1) begin
                same[p] = (path_bundle[p] == bundle);
                home[p] = same[p] && path_usable[p] && (original == p[PATH_W-1:0]);
                alternate[p] = same[p] && path_usable[p] && (original != p[PATH_W-1:0]);
                parked[p] = same[p] && path_standby[p] && (original != p[PATH_W-1:0]);
            end

            // Highest weight, ties to the lower path
            for (p = 0; p < PATHS; p = p + 1) begin
                best[p] = alternate[p];
                for (other = 0; other < PATHS; other = other + 1) begin
                    if (alternate[other] && !weight_beats[p*PATHS+other]) begin
                        best[p] = 1'b0;
                    end
                end
            end
            first_parked = parked & (~parked + 1'b1);

            if (|alternate) begin
                replay_target[r*PATHS+:PATHS] = best;
                replay_wake[r*PATHS+:PATHS] = {PATHS{1'b0}};
            end else begin
                replay_target[r*PATHS+:PATHS] = home;
                replay_wake[r*PATHS+:PATHS] = first_parked & {PATHS{s_replay_req[r]}};
            end
            replay_ready[r] = s_replay_req[r] && (|(replay_target[r*PATHS+:PATHS] & room_replay));
        end
    end

    // Replay offer, loaded one at a time from the requesters in round robin
    reg                 replay_valid_reg;
    reg  [PATHS-1:0]    replay_path_reg;
    reg  [PATHS-1:0]    replay_source_reg;
    reg  [REF_W-1:0]    replay_ref_reg;
    reg  [DESC_W-1:0]   replay_desc_reg;
    reg  [PATHS-1:0]    wake_reg;

    // The offer is withdrawn when its path is no longer usable, and also when
    // the request drops, which a bundle flush can do to a marked entry
    wire                replay_requested = |(replay_source_reg & s_replay_req);

    assign m_replay_valid = replay_path_reg & path_usable & {PATHS{replay_requested && rst_n}};
    assign m_replay_ref = replay_ref_reg;
    assign m_replay_desc = replay_desc_reg;

    wire                replay_taken = |(m_replay_valid & m_replay_ready);

    assign s_replay_grant = replay_source_reg & {PATHS{replay_taken}};

    wire                replay_load = run_reg && !replay_valid_reg && (|replay_ready);
    wire [PATHS-1:0]    replay_pick;

    tro_rr_arbiter #(
        .N(PATHS)
    ) u_replay_arbiter (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (replay_ready),
        .advance(replay_load),
        .grant  (replay_pick)
    );

    reg  [PATHS-1:0]    pick_target;
    reg  [REF_W-1:0]    pick_ref;
    reg  [DESC_W-1:0]   pick_desc;
    reg  [PATHS-1:0]    wake_next;

    always @* begin : replay_select
        integer r;

        pick_target = {PATHS{1'b0}};
        pick_ref = {REF_W{1'b0}};
        pick_desc = {DESC_W{1'b0}};
        wake_next = {PATHS{1'b0}};
        for (r = 0; r < PATHS; r = r + 1) begin
            if (replay_pick[r]) begin
                pick_target = pick_target | replay_target[r*PATHS+:PATHS];
                pick_ref = pick_ref | s_replay_ref[r*REF_W+:REF_W];
                pick_desc = pick_desc | s_replay_desc[r*DESC_W+:DESC_W];
            end
            wake_next = wake_next | replay_wake[r*PATHS+:PATHS];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            replay_valid_reg <= 1'b0;
            replay_path_reg <= {PATHS{1'b0}};
            replay_source_reg <= {PATHS{1'b0}};
            wake_reg <= {PATHS{1'b0}};
        end else begin
            if (replay_load) begin
                replay_valid_reg <= 1'b1;
                replay_path_reg <= pick_target;
                replay_source_reg <= replay_pick;
            end else if (replay_valid_reg && !(|m_replay_valid)) begin
                replay_valid_reg <= 1'b0;
                replay_path_reg <= {PATHS{1'b0}};
                replay_source_reg <= {PATHS{1'b0}};
            end else if (replay_taken) begin
                replay_valid_reg <= 1'b0;
                replay_path_reg <= {PATHS{1'b0}};
                replay_source_reg <= {PATHS{1'b0}};
            end
            wake_reg <= wake_next;
        end
        if (replay_load) begin
            replay_ref_reg <= pick_ref;
            replay_desc_reg <= pick_desc;
        end
    end

    assign wake_req = wake_reg & {PATHS{rst_n}};

endmodule

// ============================================================================
// lv_intra_pred8.v : intra 8x8 prediction from filtered references
// ============================================================================
module lv_intra_pred8 (
    // Filtered edge e[k]: left column bottom-up in 0..7, corner in 8, top row
    // in 9..24
    input  wire [25*8-1:0] edge_samples,
    input  wire            top_available,
    input  wire            left_available,
    input  wire [     3:0] mode,
    output wire [64*8-1:0] pred
);
    genvar g;
    genvar h;

    // Candidate index per (mode, sample): e[0..24], two-tap 25..48, three-tap
    // 50..72, the two corner cases 73 and 74, DC 75. Generated from the
    // prediction equations of the standard.
    localparam [4031:0] CAND_MAP = {
        224'h00000000000000000000000025190000000946591a0002519646999b,
        224'h946591a666da1c646999b6871a9d666da1c6a75b1e6871a9d6c79b9f,
        224'h8b121c28301fbe58ad529509d325890e14180fdf3d56a94a84e992a4,
        224'h870a0c07ef9ebc54a54274c95223850603f7cf5e3b52a13a64a911a2,
        224'h6a71a1b66699196c75a9c686d99a6e79b1d6a71a1b707db9e6c75a9c,
        224'h7281c1f6e79b1d76e9ca0707db9e7af1dba7281c1f7ef9ebc76e9ca0,
        224'h7af1dba72ddab34a911a242e1b347cf5e3b74e5bb54c952234485c36,
        224'h7ef9ebc76e9cb74e992a446890b880fdf3d78edd39509d325488d121,
        224'h72e1bb66ad19b274e5c376cd5a3376e9cb86ed9ab478edd3970ddb35,
        224'h7af1dba72e1bb67cf5e3b74e5c377ef9ebc76e9cb880fdf3d78edd39,
        224'h93223c68b121c2911e345890e1418f1a2c4870a0c08d16243850603f,
        224'h8b121c28301fbe890e14180fdf3d870a0c07ef9ebc850603f7cf5e3b,
        224'h972e5cb972e5cb972e5cb972e5cb972e5cb972e5cb972e5cb972e5cb,
        224'h972e5cb972e5cb972e5cb972e5cb972e5cb972e5cb972e5cb972e5cb,
        224'h000000000000000204081020408104081020408102060c183060c183,
        224'h081020408102040a142850a142850c183060c183060e1c3870e1c387,
        224'h203c70d182c509203c70d182c509203c70d182c509203c70d182c509,
        224'h203c70d182c509203c70d182c509203c70d182c509203c70d182c509
    };

    // Rounded averages drop their fraction bits
    // verilator lint_off UNUSEDSIGNAL
    wire [7:0] e[0:24];
    wire [7:0] cand[0:75];

    generate
        for (g = 0; g < 25; g = g + 1) begin : g_edge
            assign e[g]    = edge_samples[8*g+:8];
            assign cand[g] = e[g];
        end
        for (g = 0; g < 24; g = g + 1) begin : g_two
            wire [8:0] sum = {1'b0, e[g]} + {1'b0, e[g+1]} + 9'd1;
            assign cand[25+g] = sum[8:1];
        end
        for (g = 1; g < 24; g = g + 1) begin : g_three
            wire [9:0] sum = {2'b00, e[g-1]} + {1'b0, e[g], 1'b0} + {2'b00, e[g+1]} + 10'd2;
            assign cand[49+g] = sum[9:2];
        end
    endgenerate

    wire [9:0] corner_ddl = {2'b00, e[23]} + {1'b0, e[24], 1'b0} + {2'b00, e[24]} + 10'd2;
    wire [9:0] corner_hu = {2'b00, e[1]} + {1'b0, e[0], 1'b0} + {2'b00, e[0]} + 10'd2;
    assign cand[49] = 8'd0;
    assign cand[73] = corner_ddl[9:2];
    assign cand[74] = corner_hu[9:2];

    // DC with its fallbacks
    reg [10:0] sum_top;
    reg [10:0] sum_left;
    integer k;

    always @(*) begin
        sum_top  = 11'd0;
        sum_left = 11'd0;
        for (k = 0; k < 8; k = k + 1) begin
            sum_top  = sum_top + {3'b000, e[9+k]};
            sum_left = sum_left + {3'b000, e[k]};
        end
    end

    wire [11:0] sum_both = {1'b0, sum_top} + {1'b0, sum_left} + 12'd8;
    wire [10:0] round_top = sum_top + 11'd4;
    wire [10:0] round_left = sum_left + 11'd4;
    assign cand[75] = (top_available && left_available) ? sum_both[11:4] :
        top_available ? round_top[10:3] : left_available ? round_left[10:3] : 8'd128;
    // verilator lint_on UNUSEDSIGNAL

    generate
        for (g = 0; g < 64; g = g + 1) begin : g_sample
            wire [7:0] per_mode[0:8];
            for (h = 0; h < 9; h = h + 1) begin : g_mode
                assign per_mode[h] = cand[CAND_MAP[7*(64*h+g)+:7]];
            end
            assign pred[8*g+:8] = (mode > 4'd8) ? 8'd128 : per_mode[mode];
        end
    endgenerate
endmodule

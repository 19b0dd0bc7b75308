// ============================================================================
// lv_intra_pred4.v : intra 4x4 prediction, nine modes
// ============================================================================
module lv_intra_pred4 (
    // Edge e[k]: left column bottom-up in 0..3, corner in 4, top row in 5..12
    input  wire [13*8-1:0] edge_samples,
    input  wire            top_available,
    input  wire            left_available,
    input  wire [     3:0] mode,
    output wire [16*8-1:0] pred
);
    genvar g;
    genvar h;

    // Rounded averages drop their fraction bits
    // verilator lint_off UNUSEDSIGNAL

    // Candidate index per (mode, sample): e[0..12], two-tap 13..24, three-tap
    // 25..35, the two corner cases 36 and 37, DC 38.
    localparam [863:0] CAND_MAP = {
        216'h00000000094d94d64e64e68f8a181f5955138607de5544d268e64d,
        216'h6cf68e7106cf79d71079d71a4d245b7de75c51349171b69975c6da,
        216'h79d71b7de75c9238a18e28608a181f8607de9a69a69a69a69a69a6,
        216'h9a69a60000000410410820820c30c3207185207185207185207185
    };

    wire [7:0] e[0:12];
    wire [7:0] cand[0:38];

    generate
        for (g = 0; g < 13; g = g + 1) begin : g_edge
            assign e[g]    = edge_samples[8*g+:8];
            assign cand[g] = e[g];
        end
        for (g = 0; g < 12; g = g + 1) begin : g_two
            wire [8:0] sum = {1'b0, e[g]} + {1'b0, e[g+1]} + 9'd1;
            assign cand[13+g] = sum[8:1];
        end
        for (g = 1; g < 12; g = g + 1) begin : g_three
            wire [9:0] sum = {2'b00, e[g-1]} + {1'b0, e[g], 1'b0} + {2'b00, e[g+1]} + 10'd2;
            assign cand[24+g] = sum[9:2];
        end
    endgenerate

    wire [9:0] corner_ddl = {2'b00, e[11]} + {1'b0, e[12], 1'b0} + {2'b00, e[12]} + 10'd2;
    wire [9:0] corner_hu = {2'b00, e[1]} + {1'b0, e[0], 1'b0} + {2'b00, e[0]} + 10'd2;
    assign cand[36] = corner_ddl[9:2];
    assign cand[37] = corner_hu[9:2];

    // DC with its fallbacks
    wire [ 9:0] sum_top = {2'b00, e[5]} + {2'b00, e[6]} + {2'b00, e[7]} + {2'b00, e[8]};
    wire [ 9:0] sum_left = {2'b00, e[0]} + {2'b00, e[1]} + {2'b00, e[2]} + {2'b00, e[3]};
    wire [10:0] sum_both = {1'b0, sum_top} + {1'b0, sum_left} + 11'd4;
    wire [ 9:0] round_top = sum_top + 10'd2;
    wire [ 9:0] round_left = sum_left + 10'd2;
    assign cand[38] = (top_available && left_available) ? sum_both[10:3] :
        top_available ? round_top[9:2] : left_available ? round_left[9:2] : 8'd128;

    generate
        for (g = 0; g < 16; g = g + 1) begin : g_sample
            wire [7:0] per_mode[0:8];
            for (h = 0; h < 9; h = h + 1) begin : g_mode
                assign per_mode[h] = cand[CAND_MAP[6*(16*h+g)+:6]];
            end
            assign pred[8*g+:8] = (mode > 4'd8) ? 8'd128 : per_mode[mode];
        end
    endgenerate
    // verilator lint_on UNUSEDSIGNAL
endmodule

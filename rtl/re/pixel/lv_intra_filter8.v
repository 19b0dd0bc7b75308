// ============================================================================
// lv_intra_filter8.v : reference sample filter of intra 8x8
// ============================================================================
module lv_intra_filter8 (
    input  wire [ 8*8-1:0] left_samples,
    input  wire [     7:0] corner,
    input  wire [16*8-1:0] top_samples,
    input  wire            left_available,
    input  wire            top_available,
    input  wire            corner_available,
    // Filtered edge e[k]: left column bottom-up in 0..7, corner in 8, top row
    // in 9..24
    output wire [25*8-1:0] edge_samples
);
    genvar g;

    // Rounded averages drop their fraction bits
    // verilator lint_off UNUSEDSIGNAL
    function [7:0] tap3;
        input [7:0] a;
        input [7:0] b;
        input [7:0] c;
        reg [9:0] sum;
        begin
            sum  = {2'b00, a} + {1'b0, b, 1'b0} + {2'b00, c} + 10'd2;
            tap3 = sum[9:2];
        end
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    wire [7:0] l[ 0:7];
    wire [7:0] t[0:15];

    generate
        for (g = 0; g < 8; g = g + 1) begin : g_left
            assign l[g] = left_samples[8*g+:8];
        end
        for (g = 0; g < 16; g = g + 1) begin : g_top
            assign t[g] = top_samples[8*g+:8];
        end
    endgenerate

    // Top row
    assign edge_samples[8*9+:8] = corner_available ? tap3(
        corner, t[0], t[1]
    ) : tap3(
        t[0], t[0], t[1]
    );
    generate
        for (g = 1; g < 15; g = g + 1) begin : g_top_filter
            assign edge_samples[8*(9+g)+:8] = tap3(t[g-1], t[g], t[g+1]);
        end
    endgenerate
    assign edge_samples[8*24+:8] = tap3(t[14], t[15], t[15]);

    // Corner
    assign edge_samples[8*8+:8] = (top_available && left_available) ? tap3(
        t[0], corner, l[0]
    ) : top_available ? tap3(
        corner, corner, t[0]
    ) : tap3(
        corner, corner, l[0]
    );

    // Left column, bottom-up
    assign edge_samples[8*7+:8] = corner_available ? tap3(
        corner, l[0], l[1]
    ) : tap3(
        l[0], l[0], l[1]
    );
    generate
        for (g = 1; g < 7; g = g + 1) begin : g_left_filter
            assign edge_samples[8*(7-g)+:8] = tap3(l[g-1], l[g], l[g+1]);
        end
    endgenerate
    assign edge_samples[7:0] = tap3(l[6], l[7], l[7]);
endmodule

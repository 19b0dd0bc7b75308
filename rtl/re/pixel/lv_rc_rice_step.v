// ============================================================================
// lv_rc_rice_step.v : one Golomb-Rice code from a bit window
// ============================================================================
`include "lv_defs.vh"

module lv_rc_rice_step (
    // Next bits of the row code, the first in the top bit
    input  wire [`LV_CMP_ESC_ONES+`LV_CMP_ESC_BITS-1:0] window,
    input  wire [                      `LV_CMP_K_W-1:0] k,
    // A corrupt code can give a value past the escape range, so it is kept
    // whole for the range check of the sample.
    output wire [                   `LV_RC_VALUE_W-1:0] value,
    output wire [                                  4:0] length,
    // One-hot count of leading ones, bit 16 for an escape
    output wire [                    `LV_CMP_ESC_ONES:0] run
);
    localparam ESC = `LV_CMP_ESC_ONES;
    localparam CODE_W = `LV_CMP_ESC_ONES + `LV_CMP_ESC_BITS;
    localparam U_W = `LV_CMP_ESC_BITS;
    localparam VALUE_W = `LV_RC_VALUE_W;

    // ------------------------------------------------------------------------
    // Leading ones, one-hot
    // ------------------------------------------------------------------------
    // Each run is its own AND of the window's top bits, so the count is a
    // tree rather than a chain of increments.
    genvar n;
    generate
        for (n = 0; n < ESC; n = n + 1) begin : g_run
            if (n == 0) begin : g_first
                assign run[n] = !window[CODE_W-1];
            end else begin : g_later
                assign run[n] = (&window[CODE_W-1-:n]) && !window[CODE_W-1-n];
            end
        end
    endgenerate

    assign run[ESC] = &window[CODE_W-1-:ESC];

    reg [4:0] ones;
    reg [U_W-1:0] tail;
    integer i;

    always @(*) begin
        ones = 5'd0;
        tail = {U_W{1'b0}};
        for (i = 0; i < ESC; i = i + 1) begin
            ones = ones | (run[i] ? i[4:0] : 5'd0);
            tail = tail | (run[i] ? window[CODE_W-2-i-:U_W] : {U_W{1'b0}});
        end
    end

    // ------------------------------------------------------------------------
    // Value and code length
    // ------------------------------------------------------------------------
    // The value is the count followed by the k bits after the zero, which
    // is the count and the whole tail shifted right by U_W - k. The shift is
    // at least two, so the top two bits of the result are zero.
    // verilator lint_off UNUSEDSIGNAL
    wire [5+U_W-1:0] joined = {ones, tail} >> (U_W[3:0] - {1'b0, k});
    // verilator lint_on UNUSEDSIGNAL

    assign value = run[ESC] ? {{(VALUE_W - U_W) {1'b0}}, window[U_W-1:0]} : joined[VALUE_W-1:0];
    assign length = run[ESC] ? CODE_W[4:0] : ones + 5'd1 + {2'd0, k};
endmodule

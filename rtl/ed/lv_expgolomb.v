// ============================================================================
// lv_expgolomb.v : Exp-Golomb decode of the bit window head
// ============================================================================
module lv_expgolomb (
    input  wire [31:0] bits,
    input  wire        te_max_one,
    output wire        code_fits,
    output wire [ 5:0] code_length,
    output wire [15:0] ue_value,
    output wire [16:0] se_value,
    output wire [ 5:0] te_length,
    output wire [15:0] te_value
);

    // ------------------------------------------------------------------------
    // Leading zeros
    // ------------------------------------------------------------------------
    reg [5:0] lead;
    integer i;
    always @(*) begin
        lead = 6'd32;
        for (i = 0; i < 32; i = i + 1) begin
            if (bits[i]) begin
                lead = 6'd31 - i[5:0];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Code value, codes of up to 31 bits
    // ------------------------------------------------------------------------
    // Longer codes are split by the caller, so the upper bits stay unused
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] code_top = bits >> (6'd31 - {lead[4:0], 1'b0});
    /* verilator lint_on UNUSEDSIGNAL */
    wire [16:0] code_num = code_top[16:0] - 17'd1;

    assign code_fits   = (lead <= 6'd15);
    assign code_length = {lead[4:0], 1'b1};
    assign ue_value    = code_num[15:0];

    // Odd code numbers map to positive values
    wire [16:0] half = {1'b0, code_num[16:1]};
    assign se_value  = code_num[0] ? (half + 17'd1) : (17'd0 - half);

    // Truncated Exp-Golomb with a range of one is the inverted bit
    assign te_length = te_max_one ? 6'd1 : code_length;
    assign te_value  = te_max_one ? {15'd0, !bits[31]} : ue_value;

endmodule

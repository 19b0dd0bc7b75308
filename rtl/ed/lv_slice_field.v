// ============================================================================
// lv_slice_field.v : slice header field decode from the window head
// ============================================================================
module lv_slice_field (
    input  wire [ 5:0] state_reg,
    input  wire [ 4:0] log2_fn,
    input  wire [ 4:0] log2_poc,
    input  wire [ 2:0] bw_bit_phase,
    input  wire [31:0] head,
    input  wire        bw_valid,
    input  wire        act_reg,
    input  wire        long_reg,
    input  wire [ 4:0] lead_reg,
    output wire [ 2:0] align_bits,
    output wire [ 4:0] long_lead,
    output reg  [ 5:0] consume,
    output reg         decode_done,
    output reg         decode_long,
    output reg         decode_bad,
    output reg  [31:0] decode_value
);

    // verilator lint_off UNUSEDPARAM
    `include "lv_slice_hdr_states.vh"
    // verilator lint_on UNUSEDPARAM

    // ------------------------------------------------------------------------
    // Field of the current state
    // ------------------------------------------------------------------------
    reg [1:0] field_kind;
    reg [4:0] field_bits;
    assign align_bits = 3'd0 - bw_bit_phase;
    always @(*) begin
        field_bits = 5'd1;
        case (state_reg)
            S_FIRST_MB, S_SLICE_TYPE, S_PPS_ID, S_IDR_ID, S_REDUNDANT, S_NREF0, S_NREF1,
            S_MOD_IDC, S_MOD_VALUE, S_WT_LDENOM, S_WT_CDENOM, S_MMCO, S_MMCO_A, S_MMCO_B,
            S_CABAC_INIT, S_DBK_IDC:
            field_kind = F_UE;
            S_DPOC_BOTTOM, S_DPOC0, S_DPOC1, S_WT_LW, S_WT_LO, S_WT_CW, S_WT_CO, S_QP, S_ALPHA,
            S_BETA:
            field_kind = F_SE;
            S_FRAME_NUM: begin
                field_kind = F_U;
                field_bits = log2_fn;
            end
            S_POC_LSB: begin
                field_kind = F_U;
                field_bits = log2_poc;
            end
            S_MARK_IDR: begin
                field_kind = F_U;
                field_bits = 5'd2;
            end
            S_FIELD_PIC, S_DIRECT, S_OVERRIDE, S_MOD_FLAG, S_WT_LFLAG, S_WT_CFLAG, S_MARK_ADAPT:
            field_kind = F_U;
            S_ALIGN: begin
                field_kind = F_U;
                field_bits = {2'd0, align_bits};
            end
            default: field_kind = F_NONE;
        endcase
    end

    // ------------------------------------------------------------------------
    // Field decode from the window head
    // ------------------------------------------------------------------------
    integer i;
    reg [5:0] lead;

    assign long_lead = lead[4:0];

    always @(*) begin
        lead = 6'd32;
        for (i = 0; i < 32; i = i + 1) begin
            if (head[i]) begin
                lead = 6'd31 - i[5:0];
            end
        end
    end

    wire [31:0] short_code = head >> (5'd31 - {lead[3:0], 1'b0});
    wire [31:0] long_code = head >> (5'd31 - lead_reg);
    wire [31:0] fixed_bits = (field_bits == 5'd0) ? 32'd0 : (head >> (6'd32 - {1'b0, field_bits}));

    wire        decode = !act_reg && (field_kind != F_NONE) && bw_valid;
    always @(*) begin
        consume      = 6'd0;
        decode_done  = 1'b0;
        decode_long  = 1'b0;
        decode_bad   = 1'b0;
        decode_value = 32'd0;
        if (decode) begin
            if (field_kind == F_U) begin
                consume      = {1'b0, field_bits};
                decode_done  = 1'b1;
                decode_value = fixed_bits;
            end else if (long_reg) begin
                consume      = {1'b0, lead_reg} + 6'd1;
                decode_done  = 1'b1;
                decode_value = long_code - 32'd1;
            end else if (lead[5]) begin
                decode_bad = 1'b1;
            end else if (lead[4]) begin
                // Codes over 31 bits take two cycles
                consume     = lead;
                decode_long = 1'b1;
            end else begin
                consume      = {lead[4:0], 1'b1};
                decode_done  = 1'b1;
                decode_value = short_code - 32'd1;
            end
        end
    end

endmodule

// ============================================================================
// lv_cabac_coef_ctx.v : contexts of the bins inside a residual block
// ============================================================================
module lv_cabac_coef_ctx (
    input  wire [2:0] cat,
    input  wire [5:0] coef,
    input  wire       last,
    input  wire [3:0] abs_bin,
    input  wire [2:0] gt1,
    input  wire [2:0] eq1,
    output wire [9:0] map_ctx,
    output wire [9:0] level_ctx
);

    // ------------------------------------------------------------------------
    // 8x8 block increments
    // ------------------------------------------------------------------------
    function [3:0] sig_8x8_inc;
        input [5:0] index;
        begin
            case (index)
                6'd0: sig_8x8_inc = 4'd0;
                6'd1: sig_8x8_inc = 4'd1;
                6'd2: sig_8x8_inc = 4'd2;
                6'd3: sig_8x8_inc = 4'd3;
                6'd4: sig_8x8_inc = 4'd4;
                6'd5: sig_8x8_inc = 4'd5;
                6'd6: sig_8x8_inc = 4'd5;
                6'd7: sig_8x8_inc = 4'd4;
                6'd8: sig_8x8_inc = 4'd4;
                6'd9: sig_8x8_inc = 4'd3;
                6'd10: sig_8x8_inc = 4'd3;
                6'd11: sig_8x8_inc = 4'd4;
                6'd12: sig_8x8_inc = 4'd4;
                6'd13: sig_8x8_inc = 4'd4;
                6'd14: sig_8x8_inc = 4'd5;
                6'd15: sig_8x8_inc = 4'd5;
                6'd16: sig_8x8_inc = 4'd4;
                6'd17: sig_8x8_inc = 4'd4;
                6'd18: sig_8x8_inc = 4'd4;
                6'd19: sig_8x8_inc = 4'd4;
                6'd20: sig_8x8_inc = 4'd3;
                6'd21: sig_8x8_inc = 4'd3;
                6'd22: sig_8x8_inc = 4'd6;
                6'd23: sig_8x8_inc = 4'd7;
                6'd24: sig_8x8_inc = 4'd7;
                6'd25: sig_8x8_inc = 4'd7;
                6'd26: sig_8x8_inc = 4'd8;
                6'd27: sig_8x8_inc = 4'd9;
                6'd28: sig_8x8_inc = 4'd10;
                6'd29: sig_8x8_inc = 4'd9;
                6'd30: sig_8x8_inc = 4'd8;
                6'd31: sig_8x8_inc = 4'd7;
                6'd32: sig_8x8_inc = 4'd7;
                6'd33: sig_8x8_inc = 4'd6;
                6'd34: sig_8x8_inc = 4'd11;
                6'd35: sig_8x8_inc = 4'd12;
                6'd36: sig_8x8_inc = 4'd13;
                6'd37: sig_8x8_inc = 4'd11;
                6'd38: sig_8x8_inc = 4'd6;
                6'd39: sig_8x8_inc = 4'd7;
                6'd40: sig_8x8_inc = 4'd8;
                6'd41: sig_8x8_inc = 4'd9;
                6'd42: sig_8x8_inc = 4'd14;
                6'd43: sig_8x8_inc = 4'd10;
                6'd44: sig_8x8_inc = 4'd9;
                6'd45: sig_8x8_inc = 4'd8;
                6'd46: sig_8x8_inc = 4'd6;
                6'd47: sig_8x8_inc = 4'd11;
                6'd48: sig_8x8_inc = 4'd12;
                6'd49: sig_8x8_inc = 4'd13;
                6'd50: sig_8x8_inc = 4'd11;
                6'd51: sig_8x8_inc = 4'd6;
                6'd52: sig_8x8_inc = 4'd9;
                6'd53: sig_8x8_inc = 4'd14;
                6'd54: sig_8x8_inc = 4'd10;
                6'd55: sig_8x8_inc = 4'd9;
                6'd56: sig_8x8_inc = 4'd11;
                6'd57: sig_8x8_inc = 4'd12;
                6'd58: sig_8x8_inc = 4'd13;
                6'd59: sig_8x8_inc = 4'd11;
                6'd60: sig_8x8_inc = 4'd14;
                6'd61: sig_8x8_inc = 4'd10;
                6'd62: sig_8x8_inc = 4'd12;
                default: sig_8x8_inc = 4'd0;
            endcase
        end
    endfunction

    function [3:0] last_8x8_inc;
        input [5:0] index;
        begin
            case (index)
                6'd0: last_8x8_inc = 4'd0;
                6'd1: last_8x8_inc = 4'd1;
                6'd2: last_8x8_inc = 4'd1;
                6'd3: last_8x8_inc = 4'd1;
                6'd4: last_8x8_inc = 4'd1;
                6'd5: last_8x8_inc = 4'd1;
                6'd6: last_8x8_inc = 4'd1;
                6'd7: last_8x8_inc = 4'd1;
                6'd8: last_8x8_inc = 4'd1;
                6'd9: last_8x8_inc = 4'd1;
                6'd10: last_8x8_inc = 4'd1;
                6'd11: last_8x8_inc = 4'd1;
                6'd12: last_8x8_inc = 4'd1;
                6'd13: last_8x8_inc = 4'd1;
                6'd14: last_8x8_inc = 4'd1;
                6'd15: last_8x8_inc = 4'd1;
                6'd16: last_8x8_inc = 4'd2;
                6'd17: last_8x8_inc = 4'd2;
                6'd18: last_8x8_inc = 4'd2;
                6'd19: last_8x8_inc = 4'd2;
                6'd20: last_8x8_inc = 4'd2;
                6'd21: last_8x8_inc = 4'd2;
                6'd22: last_8x8_inc = 4'd2;
                6'd23: last_8x8_inc = 4'd2;
                6'd24: last_8x8_inc = 4'd2;
                6'd25: last_8x8_inc = 4'd2;
                6'd26: last_8x8_inc = 4'd2;
                6'd27: last_8x8_inc = 4'd2;
                6'd28: last_8x8_inc = 4'd2;
                6'd29: last_8x8_inc = 4'd2;
                6'd30: last_8x8_inc = 4'd2;
                6'd31: last_8x8_inc = 4'd2;
                6'd32: last_8x8_inc = 4'd3;
                6'd33: last_8x8_inc = 4'd3;
                6'd34: last_8x8_inc = 4'd3;
                6'd35: last_8x8_inc = 4'd3;
                6'd36: last_8x8_inc = 4'd3;
                6'd37: last_8x8_inc = 4'd3;
                6'd38: last_8x8_inc = 4'd3;
                6'd39: last_8x8_inc = 4'd3;
                6'd40: last_8x8_inc = 4'd4;
                6'd41: last_8x8_inc = 4'd4;
                6'd42: last_8x8_inc = 4'd4;
                6'd43: last_8x8_inc = 4'd4;
                6'd44: last_8x8_inc = 4'd4;
                6'd45: last_8x8_inc = 4'd4;
                6'd46: last_8x8_inc = 4'd4;
                6'd47: last_8x8_inc = 4'd4;
                6'd48: last_8x8_inc = 4'd5;
                6'd49: last_8x8_inc = 4'd5;
                6'd50: last_8x8_inc = 4'd5;
                6'd51: last_8x8_inc = 4'd5;
                6'd52: last_8x8_inc = 4'd6;
                6'd53: last_8x8_inc = 4'd6;
                6'd54: last_8x8_inc = 4'd6;
                6'd55: last_8x8_inc = 4'd6;
                6'd56: last_8x8_inc = 4'd7;
                6'd57: last_8x8_inc = 4'd7;
                6'd58: last_8x8_inc = 4'd7;
                6'd59: last_8x8_inc = 4'd7;
                6'd60: last_8x8_inc = 4'd8;
                6'd61: last_8x8_inc = 4'd8;
                6'd62: last_8x8_inc = 4'd8;
                default: last_8x8_inc = 4'd0;
            endcase
        end
    endfunction

    // ------------------------------------------------------------------------
    // Category offsets
    // ------------------------------------------------------------------------
    reg [9:0] cat_base;
    reg [9:0] abs_base;
    always @* begin
        case (cat)
            3'd0:    cat_base = 10'd0;
            3'd1:    cat_base = 10'd15;
            3'd2:    cat_base = 10'd29;
            3'd3:    cat_base = 10'd44;
            default: cat_base = 10'd47;
        endcase
        case (cat)
            3'd0:    abs_base = 10'd227;
            3'd1:    abs_base = 10'd237;
            3'd2:    abs_base = 10'd247;
            3'd3:    abs_base = 10'd257;
            3'd4:    abs_base = 10'd266;
            default: abs_base = 10'd426;
        endcase
    end

    // ------------------------------------------------------------------------
    // significant_coeff_flag and last_significant_coeff_flag
    // ------------------------------------------------------------------------
    wire [9:0] sig_ctx = (cat == 3'd5) ? (10'd402 + {6'd0, sig_8x8_inc(
        coef
    )}) : (10'd105 + cat_base + {4'd0, coef});
    wire [9:0] last_ctx = (cat == 3'd5) ? (10'd417 + {6'd0, last_8x8_inc(
        coef
    )}) : (10'd166 + cat_base + {4'd0, coef});

    assign map_ctx = last ? last_ctx : sig_ctx;

    // ------------------------------------------------------------------------
    // coeff_abs_level_minus1
    // ------------------------------------------------------------------------
    wire [2:0] gt1_limit = (cat == 3'd3) ? 3'd3 : 3'd4;

    assign level_ctx = (abs_bin == 4'd0) ?
        (abs_base + ((gt1 != 3'd0) ? 10'd0 : ((eq1 >= 3'd3) ? 10'd4 : {7'd0, eq1} + 10'd1))) :
        (abs_base + 10'd5 + {7'd0, (gt1 > gt1_limit) ? gt1_limit : gt1});

endmodule

// ============================================================================
// lv_cabac_mb_func.vh : MB parser helper functions
// ============================================================================
// Included inside a module body, so it has no include guard.
// {part, pred0, pred1} of a B mb_type 1 to 22
function [5:0] b_type_info;
    input [4:0] mb_type;
    reg [4:0] pair;
    begin
        if (mb_type == 5'd22) begin
            b_type_info = {`LV_PART_8X8, `LV_PRED_DIRECT, `LV_PRED_DIRECT};
        end else if (mb_type <= 5'd3) begin
            b_type_info = {`LV_PART_16X16, mb_type[1:0], `LV_PRED_DIRECT};
        end else begin
            pair = (mb_type - 5'd4) >> 1;
            b_type_info[5:4] = mb_type[0] ? `LV_PART_8X16 : `LV_PART_16X8;
            case (pair)
                5'd0:    b_type_info[3:0] = {`LV_PRED_L0, `LV_PRED_L0};
                5'd1:    b_type_info[3:0] = {`LV_PRED_L1, `LV_PRED_L1};
                5'd2:    b_type_info[3:0] = {`LV_PRED_L0, `LV_PRED_L1};
                5'd3:    b_type_info[3:0] = {`LV_PRED_L1, `LV_PRED_L0};
                5'd4:    b_type_info[3:0] = {`LV_PRED_L0, `LV_PRED_BI};
                5'd5:    b_type_info[3:0] = {`LV_PRED_L1, `LV_PRED_BI};
                5'd6:    b_type_info[3:0] = {`LV_PRED_BI, `LV_PRED_L0};
                5'd7:    b_type_info[3:0] = {`LV_PRED_BI, `LV_PRED_L1};
                default: b_type_info[3:0] = {`LV_PRED_BI, `LV_PRED_BI};
            endcase
        end
    end
endfunction

// {shape, pred} of a B sub_mb_type
function [3:0] b_sub_info;
    input [3:0] sub_type;
    begin
        case (sub_type)
            4'd0:    b_sub_info = {`LV_SHAPE_8X8, `LV_PRED_DIRECT};
            4'd1:    b_sub_info = {`LV_SHAPE_8X8, `LV_PRED_L0};
            4'd2:    b_sub_info = {`LV_SHAPE_8X8, `LV_PRED_L1};
            4'd3:    b_sub_info = {`LV_SHAPE_8X8, `LV_PRED_BI};
            4'd4:    b_sub_info = {`LV_SHAPE_8X4, `LV_PRED_L0};
            4'd5:    b_sub_info = {`LV_SHAPE_4X8, `LV_PRED_L0};
            4'd6:    b_sub_info = {`LV_SHAPE_8X4, `LV_PRED_L1};
            4'd7:    b_sub_info = {`LV_SHAPE_4X8, `LV_PRED_L1};
            4'd8:    b_sub_info = {`LV_SHAPE_8X4, `LV_PRED_BI};
            4'd9:    b_sub_info = {`LV_SHAPE_4X8, `LV_PRED_BI};
            4'd10:   b_sub_info = {`LV_SHAPE_4X4, `LV_PRED_L0};
            4'd11:   b_sub_info = {`LV_SHAPE_4X4, `LV_PRED_L1};
            default: b_sub_info = {`LV_SHAPE_4X4, `LV_PRED_BI};
        endcase
    end
endfunction

// First set bit of an 8-bit mask at or above a position, 8 when none
function [3:0] first_from;
    input [7:0] mask;
    input [3:0] from;
    integer j;
    reg found;
    begin
        first_from = 4'd8;
        found = 1'b0;
        for (j = 0; j < 8; j = j + 1) begin
            if (!found && mask[j] && (j >= from)) begin
                first_from = j[3:0];
                found = 1'b1;
            end
        end
    end
endfunction

// Saturated magnitude kept for the mvd context
function [5:0] mvd_mag;
    input [16:0] magnitude;
    begin
        mvd_mag = (magnitude > 17'd33) ? 6'd33 : magnitude[5:0];
    end
endfunction

// Lists used by each partition, bit list*4+index
function [7:0] use_mask;
    input [1:0] part;
    input [1:0] pred0;
    input [1:0] pred1;
    input [15:0] subs;
    integer j;
    begin
        for (j = 0; j < 8; j = j + 1) begin
            if (part == `LV_PART_8X8) begin
                use_mask[j] = subs[4*(j%4)+(j/4)];
            end else if (j % 4 == 0) begin
                use_mask[j] = pred0[j/4];
            end else if ((j % 4 == 1) && (part != `LV_PART_16X16)) begin
                use_mask[j] = pred1[j/4];
            end else begin
                use_mask[j] = 1'b0;
            end
        end
    end
endfunction

// {x, y, width - 1, height - 1} of a partition in 4x4 units
function [7:0] part_loc;
    input [1:0] part;
    input [15:0] subs;
    input [1:0] index;
    input [1:0] sub;
    reg [1:0] shape;
    begin
        shape = subs[4*index+2+:2];
        case (part)
            `LV_PART_16X16: part_loc = {2'd0, 2'd0, 2'd3, 2'd3};
            `LV_PART_16X8:  part_loc = {2'd0, index[0], 1'b0, 2'd3, 2'd1};
            `LV_PART_8X16:  part_loc = {index[0], 1'b0, 2'd0, 2'd1, 2'd3};
            default: begin
                case (shape)
                    `LV_SHAPE_8X8: part_loc = {index[0], 1'b0, index[1], 1'b0, 2'd1, 2'd1};
                    `LV_SHAPE_8X4: part_loc = {index[0], 1'b0, index[1], sub[0], 2'd1, 2'd0};
                    `LV_SHAPE_4X8: part_loc = {index[0], sub[0], index[1], 1'b0, 2'd0, 2'd1};
                    default:       part_loc = {index[0], sub[0], index[1], sub[1], 2'd0, 2'd0};
                endcase
            end
        endcase
    end
endfunction

function [2:0] sub_count;
    input [1:0] part;
    input [15:0] subs;
    input [1:0] index;
    begin
        if (part != `LV_PART_8X8) begin
            sub_count = 3'd1;
        end else begin
            case (subs[4*index+2+:2])
                `LV_SHAPE_8X8: sub_count = 3'd1;
                `LV_SHAPE_4X4: sub_count = 3'd4;
                default:       sub_count = 3'd2;
            endcase
        end
    end
endfunction

// Byte order of PCM samples: the first sample in the low byte
function [31:0] byte_swap;
    input [31:0] word;
    begin
        byte_swap = {word[7:0], word[15:8], word[23:16], word[31:24]};
    end
endfunction

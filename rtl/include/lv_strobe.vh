// ============================================================================
// lv_strobe.vh : byte-strobe merge of a register write
// ============================================================================
// Included inside the body of each register module that takes strobed writes.

function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
        merge = (old_value & ~mask) | (new_value & mask);
    end
endfunction

function [15:0] merge16;
    input [15:0] old_value;
    input [15:0] new_value;
    input [15:0] mask;
    begin
        merge16 = (old_value & ~mask) | (new_value & mask);
    end
endfunction

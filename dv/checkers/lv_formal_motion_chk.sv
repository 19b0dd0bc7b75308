// ============================================================================
// lv_formal_motion_chk.sv : reference fetch fence rule, proof twin
// ============================================================================
`include "lv_defs.vh"

module lv_formal_ref_fetch_chk (
    input wire                              clk,
    input wire                              rst_n,
    input wire [`LV_MAX_DPB*`LV_ADDR_W-1:0] ref_base,
    input wire [           `LV_MAX_DPB-1:0] ref_fenced,
    input wire                              fence_active,
    input wire [            `LV_TROW_W-1:0] partner_progress,
    input wire [             `LV_MBX_W-1:0] width_reg,
    input wire [             `LV_MBY_W-1:0] height_reg,
    input wire                              check_go,
    input wire [            `LV_ADDR_W-1:0] check_addr_reg,
    input wire                              pic_start,
    input wire                              s_win_valid,
    input wire                              input_valid,
    input wire                              iter_valid_reg,
    input wire                              check_valid_reg
);
    function automatic longint roundup(input longint value, input longint step);
        return ((value + step - 1) / step) * step;
    endfunction

    // ------------------------------------------------------------------------
    // Row of a tile read in a fenced entry, and the progress it needs
    // ------------------------------------------------------------------------
    // A read outside the raw planes of a fenced buffer needs more progress
    // than any picture publishes, so it fails too.
    function automatic bit fence_broken();
        longint pitch;
        longint chroma;
        longint size;
        longint w;
        longint h;
        w      = width_reg;
        h      = height_reg;
        pitch  = roundup(w, 4) * 64;
        chroma = roundup(4 * h * pitch, 4096);
        size   = chroma + roundup(2 * h * pitch, 4096);
        fence_broken = 1'b0;
        for (int entry = 0; entry < `LV_MAX_DPB; entry++) begin
            longint offset;
            longint need;
            offset = longint'(check_addr_reg) - longint'(ref_base[entry*`LV_ADDR_W+:`LV_ADDR_W]);
            if (fence_active && ref_fenced[entry] && offset >= 0 && offset < size) begin
                if (offset < 4 * h * pitch) begin
                    need = offset / pitch;
                end else if (offset >= chroma && offset < chroma + 2 * h * pitch) begin
                    need = 2 * ((offset - chroma) / pitch) + 1;
                end else begin
                    need = 1 << `LV_TROW_W;
                end
                if (!(longint'(partner_progress) > need)) begin
                    fence_broken = 1'b1;
                end
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // F1: a tile of a fenced entry at the tag check only below the partner's
    // progress, and the L1 answers only a presented check, hit or miss
    // ------------------------------------------------------------------------
    a_f1_fence: assert property (@(posedge clk) disable iff (!rst_n)
        check_valid_reg |-> !fence_broken());

    a_f1_go: assert property (@(posedge clk) disable iff (!rst_n)
        check_go |-> check_valid_reg);

    // ------------------------------------------------------------------------
    // Assumptions of the lane proof
    // ------------------------------------------------------------------------
    a_f1_start_idle: assert property (@(posedge clk) disable iff (!rst_n)
        pic_start |-> !s_win_valid && !input_valid && !iter_valid_reg && !check_valid_reg);

    a_f1_progress_grows: assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && fence_active && !pic_start |-> partner_progress >= $past(partner_progress));
endmodule

// ============================================================================
// Assumption of the fetch geometry proof
// ============================================================================
module lv_formal_ref_geo_chk (
    input wire clk,
    input wire rst_n,
    input wire pic_start,
    input wire job_valid,
    input wire geo_valid_reg,
    input wire addr_valid_reg,
    input wire ar_valid
);
    a_f1_geo_idle: assert property (@(posedge clk) disable iff (!rst_n)
        pic_start |-> !job_valid && !geo_valid_reg && !addr_valid_reg && !ar_valid);
endmodule

bind lv_ref_lane lv_formal_ref_fetch_chk u_lv_formal_ref_fetch_chk (.*);
bind lv_ref_fetch lv_formal_ref_geo_chk u_lv_formal_ref_geo_chk (.*);

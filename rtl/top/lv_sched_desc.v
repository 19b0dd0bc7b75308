// ============================================================================
// lv_sched_desc.v : descriptor capture, field checks and sizes
// ============================================================================
`include "lv_defs.vh"

module lv_sched_desc #(
    parameter MAX_WIDTH_MBS  = 480,
    parameter MAX_HEIGHT_MBS = 270,
    parameter PAGES_W        = 16
) (
    input wire clk,

    // Descriptor beats
    input wire                  beat_valid,
    input wire [           4:0] beat_index,
    input wire [`LV_MEM_DW-1:0] beat_data,
    input wire [          31:0] wd_limit,

    // Admission steps
    input wire fields,
    input wire sizes,

    // Picture fields
    output wire [                       8:0] width,
    output wire [                       8:0] height,
    output wire [            `LV_SLOT_W-1:0] conceal,
    output wire [            `LV_SLOT_W-1:0] out_slot,
    output wire [           `LV_ADDR_W-13:0] out_base,
    output reg  [`LV_MAX_DPB*`LV_SLOT_W-1:0] d_dpb_slot_reg,
    output reg  [           `LV_MAX_DPB-1:0] used_reg,
    output wire [               PAGES_W-1:0] buffer_pages,
    output wire [                      31:0] wd_budget,

    // Field checks, one flag per reject reason
    output reg chk_magic_reg,
    output reg chk_geometry_reg,
    output reg chk_unsupported_reg,
    output reg chk_range_reg,
    output reg chk_out_slot_reg,
    output reg chk_out_align_reg,
    output reg chk_dpb_count_reg,
    output reg chk_bitstream_reg,
    output reg chk_conceal_reg
);
    localparam ADDR_W = `LV_ADDR_W;
    localparam SLOT_W = `LV_SLOT_W;

    integer                     cj2;
    integer                     cj3;
    integer                     j;

    // Captured words of the first 192 bytes
    reg     [             31:0] d_magic_reg;
    reg     [             31:0] d_flags_reg;
    reg     [             31:0] d_geometry_reg;
    reg     [             31:0] d_sps_reg;
    reg     [             31:0] d_pps_reg;
    reg     [             31:0] d_qpofs_reg;
    reg     [             31:0] d_frame_num_reg;
    reg     [             31:0] d_out_slot_reg;
    reg     [             31:0] d_out_lo_reg;
    reg     [             31:0] d_out_hi_reg;
    reg     [             31:0] d_conceal_reg;
    reg     [             31:0] d_bs_lo_reg;
    reg     [             31:0] d_bs_hi_reg;
    reg     [             31:0] d_bs_len_reg;
    reg     [             31:0] d_num_dpb_reg;
    reg     [`LV_MAX_DPB*2-1:0] d_dpb_mark_reg;
    reg                         scaling_zero_reg;

    wire    [              1:0] dpb_group = beat_index[1:0] ^ 2'd2;

    // Scaling lists occupy bytes 0x100 to 0x1DF, beats 8 to 14
    reg                         beat_has_zero;

    always @(*) begin
        beat_has_zero = 1'b0;
        for (cj2 = 0; cj2 < `LV_MEM_DW / 8; cj2 = cj2 + 1) begin
            if (beat_data[8*cj2+:8] == 8'd0) begin
                beat_has_zero = 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (beat_valid) begin
            if (beat_index == 5'd0) begin
                d_magic_reg     <= beat_data[32*0+:32];
                d_flags_reg     <= beat_data[32*1+:32];
                d_geometry_reg  <= beat_data[32*2+:32];
                d_sps_reg       <= beat_data[32*3+:32];
                d_pps_reg       <= beat_data[32*4+:32];
                d_qpofs_reg     <= beat_data[32*5+:32];
                d_frame_num_reg <= beat_data[32*7+:32];
            end
            if (beat_index == 5'd1) begin
                d_out_slot_reg <= beat_data[32*0+:32];
                d_out_lo_reg   <= beat_data[32*1+:32];
                d_out_hi_reg   <= beat_data[32*2+:32];
                d_conceal_reg  <= beat_data[32*3+:32];
                d_bs_lo_reg    <= beat_data[32*4+:32];
                d_bs_hi_reg    <= beat_data[32*5+:32];
                d_bs_len_reg   <= beat_data[32*6+:32];
                d_num_dpb_reg  <= beat_data[32*7+:32];
            end
            for (j = 0; j < 4; j = j + 1) begin
                if ((beat_index >= 5'd2) && (beat_index <= 5'd5)) begin
                    d_dpb_slot_reg[(dpb_group*4+j)*SLOT_W+:SLOT_W] <= beat_data[64*j+:SLOT_W];
                    d_dpb_mark_reg[(dpb_group*4+j)*2+:2] <= beat_data[64*j+5+:2];
                end
            end
            if (beat_index == 5'd0) begin
                scaling_zero_reg <= 1'b0;
            end else if ((beat_index >= 5'd8) && (beat_index <= 5'd14) && beat_has_zero) begin
                scaling_zero_reg <= 1'b1;
            end
        end
    end


    // ------------------------------------------------------------------------
    // Field checks
    // ------------------------------------------------------------------------
    wire [15:0] f_width = d_geometry_reg[`LV_DG_WIDTH];
    wire [15:0] f_height = d_geometry_reg[`LV_DG_HEIGHT];
    wire [ 4:0] f_cqp0 = d_qpofs_reg[`LV_DQ_CQP_OFFSET];
    wire [ 4:0] f_cqp1 = d_qpofs_reg[`LV_DQ_CQP_OFFSET2];
    wire [ 4:0] f_nal_type = d_sps_reg[`LV_DS_NAL_TYPE];
    wire [ 1:0] f_nal_ref = d_sps_reg[`LV_DS_NAL_REF_IDC];
    wire [ 3:0] f_log2_fn = d_sps_reg[`LV_DS_LOG2_FN];
    wire        f_idr = d_flags_reg[`LV_DF_IDR];
    wire        f_reference = d_flags_reg[`LV_DF_REFERENCE];
    wire [ 4:0] f_conceal = d_conceal_reg[`LV_DC_REF];
    wire [ 4:0] f_fn_bits = {1'b0, f_log2_fn} + 5'd4;

    function offset_ok;
        input [4:0] value;
        begin
            offset_ok = ($signed(value) >= -5'sd12) && ($signed(value) <= 5'sd12);
        end
    endfunction

    // Used DPB entries: below the count and marked
    reg [`LV_MAX_DPB-1:0] entry_used;
    reg                   mark_bad;

    always @(*) begin
        mark_bad = 1'b0;
        for (cj3 = 0; cj3 < `LV_MAX_DPB; cj3 = cj3 + 1) begin
            entry_used[cj3] = (cj3 < d_num_dpb_reg) && (d_dpb_mark_reg[cj3*2+:2] != `LV_MARK_UNUSED);
            if (entry_used[cj3] && (d_dpb_mark_reg[cj3*2+:2] == 2'd3)) begin
                mark_bad = 1'b1;
            end
        end
    end


    always @(posedge clk) begin
        if (fields) begin
            chk_magic_reg <= d_magic_reg != `LV_DESC_MAGIC_VALUE;
            chk_geometry_reg <= (f_width == 16'd0) || (f_width > MAX_WIDTH_MBS) ||
                (f_height == 16'd0) || (f_height > MAX_HEIGHT_MBS);
            chk_unsupported_reg <= (d_sps_reg[`LV_DS_CHROMA_FMT] != 2'd1) ||
                (d_sps_reg[`LV_DS_BIT_DEPTH_L] != 3'd0) ||
                (d_sps_reg[`LV_DS_BIT_DEPTH_C] != 3'd0) ||
                !d_flags_reg[`LV_DF_FRAME_MBS_ONLY] ||
                ((f_nal_type != 5'd1) && (f_nal_type != 5'd5));
            chk_range_reg <= (f_log2_fn > 4'd12) || (d_sps_reg[`LV_DS_LOG2_POC] > 4'd12) ||
                (d_sps_reg[`LV_DS_POC_TYPE] == 2'd3) || (d_pps_reg[`LV_DP_INIT_QP] > 6'd51) ||
                !offset_ok(
                f_cqp0
            ) || !offset_ok(
                f_cqp1
            ) || (d_flags_reg[`LV_DF_WBIPRED] == 2'd3) ||
                ((d_frame_num_reg >> f_fn_bits) != 32'd0) || (f_idr != (f_nal_type == 5'd5)) ||
                (f_idr && ((d_frame_num_reg != 32'd0) || (f_nal_ref == 2'd0))) ||
                (f_reference != (f_nal_ref != 2'd0)) || mark_bad ||
                (d_flags_reg[`LV_DF_SCALING] && scaling_zero_reg);
            chk_out_slot_reg <= d_out_slot_reg > 32'd31;
            chk_dpb_count_reg <= d_num_dpb_reg > `LV_MAX_DPB;
            chk_conceal_reg <= (f_conceal != `LV_DC_NONE) &&
                (({27'd0, f_conceal} >= d_num_dpb_reg) || (f_conceal[4] != 1'b0) ||
                 (d_dpb_mark_reg[f_conceal[3:0]*2+:2] == `LV_MARK_UNUSED));
            used_reg <= entry_used;
        end
    end

    // ------------------------------------------------------------------------
    // Buffer size in 4 KB pages, range ends and watchdog budget
    // ------------------------------------------------------------------------
    wire [ADDR_W:0] out_end;
    wire [ADDR_W:0] bs_end;

    lv_sched_size #(
        .PAGES_W(PAGES_W)
    ) u_size (
        .clk        (clk),
        .width      (f_width[8:0]),
        .height     (f_height[8:0]),
        .out_addr   ({d_out_hi_reg[ADDR_W-33:0], d_out_lo_reg}),
        .bs_addr    ({d_bs_hi_reg[ADDR_W-33:0], d_bs_lo_reg}),
        .bs_len     (d_bs_len_reg),
        .wd_limit   (wd_limit),
        .pages_reg  (buffer_pages),
        .out_end_reg(out_end),
        .bs_end_reg (bs_end),
        .budget_reg (wd_budget)
    );

    // A range may end exactly at the top of the address space
    wire out_past_top = out_end[ADDR_W] && (out_end[ADDR_W-1:0] != {ADDR_W{1'b0}});
    wire bs_past_top = bs_end[ADDR_W] && (bs_end[ADDR_W-1:0] != {ADDR_W{1'b0}});

    always @(posedge clk) begin
        if (sizes) begin
            chk_out_align_reg <= (d_out_lo_reg[11:0] != 12'd0) || out_past_top ||
                (d_out_hi_reg[31:ADDR_W-32] != 0);
            chk_bitstream_reg <= (d_bs_len_reg == 32'd0) || bs_past_top ||
                (d_bs_hi_reg[31:ADDR_W-32] != 0);
        end
    end

    assign width    = f_width[8:0];
    assign height   = f_height[8:0];
    assign conceal  = f_conceal;
    assign out_slot = d_out_slot_reg[SLOT_W-1:0];
    assign out_base = {d_out_hi_reg[ADDR_W-33:0], d_out_lo_reg[31:12]};

    wire unused_desc = &{1'b0, d_flags_reg, d_sps_reg, d_pps_reg, d_qpofs_reg, d_conceal_reg,
        d_out_lo_reg, d_bs_lo_reg, d_geometry_reg, f_width[15:9], f_height[15:9]};

endmodule

// ============================================================================
// lv_ed_desc.v : picture descriptor fields
// ============================================================================
`include "lv_defs.vh"

module lv_ed_desc (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     load_first,
    input  wire                     load_pic,
    // The beats hold fields this unit does not keep
    // verilator lint_off UNUSEDSIGNAL
    input  wire [   `LV_MEM_DW-1:0] data,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [  `LV_FLAGS_W-1:0] desc_flags_reg,
    output reg  [    `LV_MBX_W-1:0] desc_width_reg,
    output reg  [    `LV_MBY_W-1:0] desc_height_reg,
    output reg  [             31:0] desc_sps_reg,
    output reg  [             31:0] desc_pps_reg,
    output reg  [              4:0] desc_cqp_offset_reg,
    output reg  [              4:0] desc_cqp_offset2_reg,
    output reg  [    `LV_POC_W-1:0] desc_poc_reg,
    output reg  [             15:0] desc_frame_num_reg,
    output reg  [   `LV_ADDR_W-1:0] desc_bs_addr_reg,
    output reg  [             31:0] desc_bs_len_reg,
    output reg  [`LV_DPB_CNT_W-1:0] desc_num_dpb_reg,
    output reg  [   `LV_ADDR_W-1:0] desc_bs_last_reg
);

    // End of the bitstream buffer, summed a half at a time
    localparam LOW_W = 20;
    reg [       LOW_W:0] desc_bs_low_reg;
    reg [`LV_ADDR_W-1:0] desc_bs_end_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            desc_flags_reg       <= {`LV_FLAGS_W{1'b0}};
            desc_width_reg       <= {`LV_MBX_W{1'b0}};
            desc_height_reg      <= {`LV_MBY_W{1'b0}};
            desc_sps_reg         <= 32'd0;
            desc_pps_reg         <= 32'd0;
            desc_cqp_offset_reg  <= 5'd0;
            desc_cqp_offset2_reg <= 5'd0;
            desc_poc_reg         <= {`LV_POC_W{1'b0}};
            desc_frame_num_reg   <= 16'd0;
            desc_bs_addr_reg     <= {`LV_ADDR_W{1'b0}};
            desc_bs_len_reg      <= 32'd0;
            desc_num_dpb_reg     <= {`LV_DPB_CNT_W{1'b0}};
            desc_bs_low_reg      <= {(LOW_W + 1) {1'b0}};
            desc_bs_end_reg      <= {`LV_ADDR_W{1'b0}};
            desc_bs_last_reg     <= {`LV_ADDR_W{1'b0}};
        end else begin
            // Beat 0: picture fields
            if (load_first) begin
                desc_flags_reg       <= data[32*1+:`LV_FLAGS_W];
                desc_width_reg       <= data[32*2+:`LV_MBX_W];
                desc_height_reg      <= data[32*2+16+:`LV_MBY_W];
                desc_sps_reg         <= data[32*3+:32];
                desc_pps_reg         <= data[32*4+:32];
                desc_cqp_offset_reg  <= data[32*5+:5];
                desc_cqp_offset2_reg <= data[32*5+8+:5];
                desc_poc_reg         <= data[32*6+:32];
                desc_frame_num_reg   <= data[32*7+:16];
            end

            // Beat 1: bitstream and DPB size
            if (load_pic) begin
                desc_bs_addr_reg <= {data[32*5+:8], data[32*4+:32]};
                desc_bs_len_reg  <= data[32*6+:32];
                desc_num_dpb_reg <= data[32*7+:`LV_DPB_CNT_W];
            end

            // Last byte of the bitstream buffer, three cycles after its fields
            // and long before the read starts. The carry out is dropped, so a
            // buffer that ends exactly at 2^40 has an end of zero and still
            // the right last byte.
            desc_bs_low_reg <= {1'b0, desc_bs_addr_reg[LOW_W-1:0]} +
                {1'b0, desc_bs_len_reg[LOW_W-1:0]};
            desc_bs_end_reg <= {
                desc_bs_addr_reg[`LV_ADDR_W-1:LOW_W] +
                    {{(`LV_ADDR_W - 32) {1'b0}}, desc_bs_len_reg[31:LOW_W]} +
                    {{(`LV_ADDR_W - LOW_W - 1) {1'b0}}, desc_bs_low_reg[LOW_W]},
                desc_bs_low_reg[LOW_W-1:0]
            };
            desc_bs_last_reg <= desc_bs_end_reg - 1'b1;
        end
    end

endmodule

// ============================================================================
// lv_cabac_mb_nbr.v : neighbor entries and the MB column line buffer
// ============================================================================
`include "lv_cabac_mb_defs.vh"

module lv_cabac_mb_nbr #(
    parameter MAX_WIDTH_MBS = 480
) (
    input  wire                clk,
    input  wire                skip,
    input  wire                inxn,
    input  wire                bdir,
    input  wire                t8x8,
    input  wire                intra,
    input  wire                pcm,
    input  wire [         1:0] chroma_mode,
    input  wire [         3:0] cbp_luma,
    input  wire [         1:0] cbp_chroma,
    input  wire                resid_ran,
    input  wire [        15:0] resid_cbf_luma,
    input  wire                resid_cbf_luma_dc,
    input  wire [         1:0] resid_cbf_chroma_dc,
    input  wire [         7:0] resid_cbf_chroma_ac,
    input  wire [       383:0] absmvd,
    input  wire [         7:0] refgt0,
    input  wire                wr_en,
    // Column bits above the line buffer's depth are unused in narrow builds.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         8:0] wr_col,
    input  wire                rd_en,
    input  wire [         8:0] rd_col,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [`LV_NB_W-1:0] entry_bottom,
    output reg  [`LV_NB_W-1:0] entry_right,
    output wire [`LV_NB_W-1:0] rd_data
);

    localparam NB_SKIP = `LV_NB_SKIP;
    localparam NB_INXN = `LV_NB_INXN;
    localparam NB_BDIR = `LV_NB_BDIR;
    localparam NB_T8 = `LV_NB_T8;
    localparam NB_CNZ = `LV_NB_CNZ;
    localparam NB_CBPL = `LV_NB_CBPL;
    localparam NB_CBPC = `LV_NB_CBPC;
    localparam NB_LDC = `LV_NB_LDC;
    localparam NB_CDC = `LV_NB_CDC;
    localparam NB_LUMA = `LV_NB_LUMA;
    localparam NB_CAC = `LV_NB_CAC;
    localparam NB_MVD = `LV_NB_MVD;
    localparam NB_REF = `LV_NB_REF;
    localparam NB_W = `LV_NB_W;

    localparam ADDR_W = (MAX_WIDTH_MBS <= 2) ? 1 : $clog2(MAX_WIDTH_MBS);

    // Only the bottom row and right column of the flags go to the neighbors.
    /* verilator lint_off UNUSEDSIGNAL */
    reg     [15:0] cbf_luma_mb;
    reg     [ 7:0] cbf_cac_mb;
    /* verilator lint_on UNUSEDSIGNAL */
    reg            cbf_dc_mb;
    reg     [ 1:0] cbf_cdc_mb;
    integer        l;
    integer        e;
    integer        c;

    // Neighbor entries of the current MB, bottom row and right column
    always @* begin
        if (pcm) begin
            cbf_luma_mb = 16'hFFFF;
            cbf_dc_mb   = 1'b1;
            cbf_cdc_mb  = 2'b11;
            cbf_cac_mb  = 8'hFF;
        end else if (resid_ran) begin
            cbf_luma_mb = resid_cbf_luma;
            cbf_dc_mb   = resid_cbf_luma_dc;
            cbf_cdc_mb  = resid_cbf_chroma_dc;
            cbf_cac_mb  = resid_cbf_chroma_ac;
        end else begin
            cbf_luma_mb = 16'h0;
            cbf_dc_mb   = 1'b0;
            cbf_cdc_mb  = 2'b00;
            cbf_cac_mb  = 8'h0;
        end
        entry_bottom = {NB_W{1'b0}};
        entry_bottom[NB_SKIP] = skip;
        entry_bottom[NB_INXN] = inxn;
        entry_bottom[NB_BDIR] = bdir;
        entry_bottom[NB_T8] = t8x8;
        entry_bottom[NB_CNZ] = intra && !pcm && (chroma_mode != 2'd0);
        entry_bottom[NB_CBPL+:4] = pcm ? 4'hF : cbp_luma;
        entry_bottom[NB_CBPC+:2] = pcm ? 2'd2 : cbp_chroma;
        entry_bottom[NB_LDC] = cbf_dc_mb;
        entry_bottom[NB_CDC+:2] = cbf_cdc_mb;
        entry_right = entry_bottom;
        entry_bottom[NB_LUMA+:4] = cbf_luma_mb[15:12];
        entry_right[NB_LUMA+:4] = {
            cbf_luma_mb[15], cbf_luma_mb[11], cbf_luma_mb[7], cbf_luma_mb[3]
        };
        entry_bottom[NB_CAC+:4] = {cbf_cac_mb[7], cbf_cac_mb[6], cbf_cac_mb[3], cbf_cac_mb[2]};
        entry_right[NB_CAC+:4] = {cbf_cac_mb[7], cbf_cac_mb[5], cbf_cac_mb[3], cbf_cac_mb[1]};
        for (l = 0; l < 2; l = l + 1) begin
            for (e = 0; e < 4; e = e + 1) begin
                for (c = 0; c < 2; c = c + 1) begin
                    entry_bottom[NB_MVD+((l*4+e)*2+c)*6+:6] = absmvd[((l*16+12+e)*2+c)*6+:6];
                    entry_right[NB_MVD+((l*4+e)*2+c)*6+:6]  = absmvd[((l*16+e*4+3)*2+c)*6+:6];
                end
            end
            for (e = 0; e < 2; e = e + 1) begin
                entry_bottom[NB_REF+l*2+e] = refgt0[l*4+2+e];
                entry_right[NB_REF+l*2+e]  = refgt0[l*4+e*2+1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Line buffer, one entry per MB column
    // ------------------------------------------------------------------------
    lv_ram_tp #(
        .WIDTH(NB_W),
        .DEPTH(MAX_WIDTH_MBS)
    ) u_line (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_col[ADDR_W-1:0]),
        .wr_data(entry_bottom),
        .rd_en  (rd_en),
        .rd_addr(rd_col[ADDR_W-1:0]),
        .rd_data(rd_data)
    );

endmodule

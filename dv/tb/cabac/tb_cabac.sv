// ============================================================================
// tb_cabac.sv : CABAC slice-data parser against the encoder model
// ============================================================================
`include "lv_defs.vh"
`define SD_HAS_BINS

module tb_cabac;

    localparam string SD_STIM_FILE = "cabac_slices.txt";
    localparam string SD_UNIT_NAME = "CABAC";
    localparam real   SD_MIN_BINS_PER_CYCLE = 0.9;

    wire [1:0] bins_count;

`include "tb_sd_check.svh"

    lv_cabac u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .bw_valid         (bw_valid),
        .bw_bits          (bw_bits),
        .bw_rbsp_left     (bw_rbsp_left),
        .bw_consume       (bw_consume),
        .bw_overrun       (bw_overrun),
        .sd_start         (sd_start),
        .sd_slice_type    (sd_slice_type),
        .sd_first_mb      (sd_first_mb),
        .sd_slice_qp      (sd_slice_qp),
        .sd_cabac_init_idc(sd_cabac_init_idc),
        .sd_nref0         (sd_nref0),
        .sd_nref1         (sd_nref1),
        .sd_direct_spatial(sd_direct_spatial),
        .sd_width_mbs     (sd_width_mbs),
        .sd_height_mbs    (sd_height_mbs),
        .sd_t8x8_mode     (sd_t8x8_mode),
        .sd_direct_8x8    (sd_direct_8x8),
        .sd_cip           (sd_cip),
        .sd_done          (sd_done),
        .sd_done_error    (sd_done_error),
        .sd_done_code     (sd_done_code),
        .sd_done_last_mb  (sd_done_last_mb),
        .m_rw_valid       (m_rw_valid),
        .m_rw_ready       (m_rw_ready),
        .m_rw_data        (m_rw_data),
        .m_rw_last        (m_rw_last),
        .bins_count       (bins_count)
    );

endmodule

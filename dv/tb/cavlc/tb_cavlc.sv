// ============================================================================
// tb_cavlc.sv : CAVLC slice-data parser against the encoder model
// ============================================================================
`include "lv_defs.vh"

module tb_cavlc;

    localparam string SD_STIM_FILE = "cavlc_slices.txt";
    localparam string SD_UNIT_NAME = "CAVLC";

`include "tb_sd_check.svh"

    lv_cavlc u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .bw_valid         (bw_valid),
        .bw_bits          (bw_bits),
        .bw_rbsp_left     (bw_rbsp_left),
        .bw_consume       (bw_consume),
        .bw_overrun       (bw_overrun),
        .bw_bit_phase     (bw_bit_phase),
        .sd_start         (sd_start),
        .sd_slice_type    (sd_slice_type),
        .sd_first_mb      (sd_first_mb),
        .sd_slice_qp      (sd_slice_qp),
        .sd_cabac_init_idc(sd_cabac_init_idc),
        .sd_direct_spatial(sd_direct_spatial),
        .sd_cip           (sd_cip),
        .sd_nref0         (sd_nref0),
        .sd_nref1         (sd_nref1),
        .sd_width_mbs     (sd_width_mbs),
        .sd_height_mbs    (sd_height_mbs),
        .sd_t8x8_mode     (sd_t8x8_mode),
        .sd_direct_8x8    (sd_direct_8x8),
        .sd_done          (sd_done),
        .sd_done_error    (sd_done_error),
        .sd_done_code     (sd_done_code),
        .sd_done_last_mb  (sd_done_last_mb),
        .m_rw_valid       (m_rw_valid),
        .m_rw_ready       (m_rw_ready),
        .m_rw_data        (m_rw_data),
        .m_rw_last        (m_rw_last)
    );

endmodule

// ============================================================================
// lv_ram_tp_free.v : RAM wrapper cut for proofs, read data free
// ============================================================================
// The proofs that read this file in place of the RAM wrapper hold for any
// word read, so they hold for the stored ones too.
module lv_ram_tp #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);
endmodule

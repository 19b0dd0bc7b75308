// ============================================================================
// lv_ram_tp.v : one-read one-write RAM wrapper, one-cycle read
// ============================================================================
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
    output reg  [ WIDTH-1:0] rd_data
);

    // A read of the address written in the same cycle returns the old word,
    // as the register-file macros do.
    reg [WIDTH-1:0] mem[0:DEPTH-1];

    always @(posedge clk) begin
        if (wr_en) begin
            mem[wr_addr] <= wr_data;
        end
    end

    always @(posedge clk) begin
        if (rd_en) begin
            rd_data <= mem[rd_addr];
        end
    end

endmodule

// ============================================================================
// lv_ram_sp.v : one-port RAM wrapper, one-cycle read
// ============================================================================
module lv_ram_sp #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

    // Behavioral array. Arrays over 4,096 bits are mapped to the PDK's
    // macros by the layout configuration, which replaces this body.
    reg [WIDTH-1:0] mem[0:DEPTH-1];

    always @(posedge clk) begin
        if (en) begin
            if (we) begin
                mem[addr] <= wdata;
            end else begin
                rdata <= mem[addr];
            end
        end
    end

endmodule

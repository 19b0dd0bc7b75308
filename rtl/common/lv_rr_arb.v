// ============================================================================
// lv_rr_arb.v : round-robin arbiter with one-hot grant
// ============================================================================
module lv_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant,
    output wire         grant_valid
);

    // ------------------------------------------------------------------------
    // Priority mask from the last grant
    // ------------------------------------------------------------------------
    reg  [N-1:0] mask_reg;
    wire [N-1:0] masked_request = request & mask_reg;
    wire [N-1:0] masked_grant = masked_request & (~masked_request + 1'b1);
    wire [N-1:0] plain_grant = request & (~request + 1'b1);

    assign grant       = (|masked_request) ? masked_grant : plain_grant;
    assign grant_valid = |request;

    always @(posedge clk) begin
        if (!rst_n) begin
            mask_reg <= {N{1'b1}};
        end else if (advance && grant_valid) begin
            // Requests above the granted one keep priority next time.
            mask_reg <= ~((grant << 1) - 1'b1);
        end
    end

endmodule

// ============================================================================
// lv_rec_mbpos.v : expected MB position and picture MB counts
// ============================================================================
`include "lv_defs.vh"

module lv_rec_mbpos (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 start,
    input wire [`LV_MBX_W-1:0] width,

    // One MB taken: concealed or from its record
    input wire advance,
    input wire conceal,
    input wire decoded,

    output reg [`LV_MBADDR_W-1:0] expected,
    output reg [   `LV_MBX_W-1:0] expected_x,
    output reg [   `LV_MBY_W-1:0] expected_y,
    output reg [`LV_MBADDR_W-1:0] decoded_count,
    output reg [`LV_MBADDR_W-1:0] concealed_count,
    output reg [`LV_ERRMAP_W-1:0] error_map
);
    wire [`LV_MBX_W-1:0] last_x = width - 1'b1;

    always @(posedge clk) begin
        if (!rst_n || start) begin
            expected        <= {`LV_MBADDR_W{1'b0}};
            expected_x      <= {`LV_MBX_W{1'b0}};
            expected_y      <= {`LV_MBY_W{1'b0}};
            decoded_count   <= {`LV_MBADDR_W{1'b0}};
            concealed_count <= {`LV_MBADDR_W{1'b0}};
            error_map       <= {`LV_ERRMAP_W{1'b0}};
        end else begin
            if (advance) begin
                expected <= expected + 1'b1;
                if (expected_x == last_x) begin
                    expected_x <= {`LV_MBX_W{1'b0}};
                    expected_y <= expected_y + 1'b1;
                end else begin
                    expected_x <= expected_x + 1'b1;
                end
            end
            if (conceal) begin
                concealed_count       <= concealed_count + 1'b1;
                error_map[expected_y] <= 1'b1;
            end else if (decoded) begin
                decoded_count <= decoded_count + 1'b1;
            end
        end
    end

endmodule

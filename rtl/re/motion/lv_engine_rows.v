// ============================================================================
// lv_engine_rows.v : decoded MBs above the abort fill's first row
// ============================================================================
`include "lv_defs.vh"

module lv_engine_rows #(
    parameter DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    // Picture start
    input wire                 start,
    input wire [`LV_MBX_W-1:0] start_width_mbs,
    input wire [`LV_MBX_W-1:0] width_mbs,

    // MBs taken by deblocking
    input  wire mb_taken,
    input  wire mb_concealed,
    output wire room,

    // Write-back progress, taken as the fill boundary at fill_sample and
    // replaced by the fill's own first row
    input wire [`LV_TROW_W-1:0] progress,
    input wire                  fill_sample,
    input wire                  fill_rows_valid,
    input wire [ `LV_MBY_W-1:0] fill_first_row,

    // Rows left to the fill and the decoded MBs above them
    output wire [   `LV_MBY_W-1:0] fill_row,
    output wire [`LV_MBADDR_W-1:0] decoded,
    output wire                    settled
);
    localparam PTR_W = $clog2(DEPTH);
    localparam [PTR_W:0] FULL = DEPTH;

    // ------------------------------------------------------------------------
    // Rows entering deblocking
    // ------------------------------------------------------------------------
    reg [`LV_MBX_W-1:0] columns_left_reg;
    reg [`LV_MBX_W-1:0] row_decoded_reg;
    reg [`LV_MBX_W-1:0] entry_reg[0:DEPTH-1];
    reg [PTR_W-1:0] write_ptr_reg;
    reg [PTR_W-1:0] read_ptr_reg;
    reg [PTR_W:0] count_reg;

    wire row_end = (columns_left_reg == {`LV_MBX_W{1'b0}});
    wire push = mb_taken && row_end;
    wire [    `LV_MBX_W-1:0] row_decoded_next = row_decoded_reg + {{(`LV_MBX_W - 1) {1'b0}},
        !mb_concealed};

    // Deblocking waits while DEPTH rows are ahead of the write-back. The
    // flag falls only in the cycle after a row's last MB is taken, so no
    // offer is withdrawn.
    assign room = (count_reg != FULL);

    // ------------------------------------------------------------------------
    // Rows completed by the write-back
    // ------------------------------------------------------------------------
    reg                     held_reg;
    reg  [   `LV_MBY_W-1:0] fill_row_reg;
    reg  [   `LV_MBY_W-1:0] follow_row_reg;
    reg  [`LV_MBADDR_W-1:0] decoded_reg;

    // A row's decoded count is added once the write-back has finished the
    // row, and from fill_sample on only up to the fill row. progress
    // counts luma tile rows, four to an MB row.
    wire [   `LV_MBY_W-1:0] progress_row = progress[`LV_TROW_W-1:2];
    wire [   `LV_MBY_W-1:0] limit = held_reg ? fill_row_reg : progress_row;
    wire                    pop = (count_reg != {(PTR_W + 1) {1'b0}}) && (follow_row_reg < limit);

    always @(posedge clk) begin
        if (push) begin
            entry_reg[write_ptr_reg] <= row_decoded_next;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            columns_left_reg <= {`LV_MBX_W{1'b0}};
            row_decoded_reg  <= {`LV_MBX_W{1'b0}};
            write_ptr_reg    <= {PTR_W{1'b0}};
            read_ptr_reg     <= {PTR_W{1'b0}};
            count_reg        <= {(PTR_W + 1) {1'b0}};
            held_reg         <= 1'b0;
            fill_row_reg     <= {`LV_MBY_W{1'b0}};
            follow_row_reg   <= {`LV_MBY_W{1'b0}};
            decoded_reg      <= {`LV_MBADDR_W{1'b0}};
        end else if (start) begin
            columns_left_reg <= start_width_mbs - 1'b1;
            row_decoded_reg  <= {`LV_MBX_W{1'b0}};
            write_ptr_reg    <= {PTR_W{1'b0}};
            read_ptr_reg     <= {PTR_W{1'b0}};
            count_reg        <= {(PTR_W + 1) {1'b0}};
            held_reg         <= 1'b0;
            fill_row_reg     <= {`LV_MBY_W{1'b0}};
            follow_row_reg   <= {`LV_MBY_W{1'b0}};
            decoded_reg      <= {`LV_MBADDR_W{1'b0}};
        end else begin
            // Column and row counts
            if (mb_taken) begin
                if (row_end) begin
                    columns_left_reg <= width_mbs - 1'b1;
                    row_decoded_reg  <= {`LV_MBX_W{1'b0}};
                    write_ptr_reg    <= write_ptr_reg + 1'b1;
                end else begin
                    columns_left_reg <= columns_left_reg - 1'b1;
                    row_decoded_reg  <= row_decoded_next;
                end
            end
            count_reg <= count_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};

            // Follower
            if (pop) begin
                read_ptr_reg <= read_ptr_reg + 1'b1;
                follow_row_reg <= follow_row_reg + 1'b1;
                decoded_reg    <= decoded_reg + {{(`LV_MBADDR_W - `LV_MBX_W) {1'b0}},
                    entry_reg[read_ptr_reg]};
            end

            // Boundary
            if (fill_sample) begin
                held_reg     <= 1'b1;
                fill_row_reg <= progress_row;
            end else if (fill_rows_valid) begin
                fill_row_reg <= fill_first_row;
            end
        end
    end

    assign fill_row = fill_row_reg;
    assign decoded  = decoded_reg;
    assign settled  = held_reg && (follow_row_reg == fill_row_reg);

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, progress[1:0]};
    // verilator lint_on UNUSEDSIGNAL
endmodule

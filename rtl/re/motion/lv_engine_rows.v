// ============================================================================
// lv_engine_rows.v : decoded MBs ahead of the abort fill boundary
// ============================================================================
`include "lv_defs.vh"

module lv_engine_rows #(
    parameter DEPTH         = 16,
    parameter MAX_WIDTH_MBS = `LV_MAX_WIDTH_MBS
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
    // replaced by the fill's own first incomplete MB
    input wire [`LV_TROW_W-1:0] progress,
    input wire                  fill_sample,
    input wire                  fill_rows_valid,
    input wire [ `LV_MBY_W-1:0] fill_first_row,
    input wire [ `LV_MBX_W-1:0] fill_first_col,

    // Rows left to the fill and the decoded MBs ahead of its boundary
    output wire [   `LV_MBY_W-1:0] fill_row,
    output wire [`LV_MBADDR_W-1:0] decoded,
    output wire                    settled
);
    localparam PTR_W = $clog2(DEPTH);
    localparam [PTR_W:0] FULL = DEPTH;

    // One decoded bit per MB of the queued rows, 64 to a word
    localparam WORD_BITS = 64;
    localparam WORDS = (MAX_WIDTH_MBS + WORD_BITS - 1) / WORD_BITS;
    localparam WORD_INDEX_W = (WORDS <= 2) ? 1 : $clog2(WORDS);
    localparam BIT_ADDR_W = PTR_W + WORD_INDEX_W;
    localparam BIT_DEPTH = DEPTH << WORD_INDEX_W;

    // ------------------------------------------------------------------------
    // Rows entering deblocking
    // ------------------------------------------------------------------------
    reg [`LV_MBX_W-1:0] columns_left_reg;
    reg [`LV_MBX_W-1:0] column_reg;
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
    // Decoded bits of the queued rows
    // ------------------------------------------------------------------------
    // Row k keeps slot k mod DEPTH. The word under assembly is written
    // whole a cycle after each MB, so the RAM holds every bit taken so far.
    reg                     bit_write_reg;
    reg  [  BIT_ADDR_W-1:0] bit_addr_reg;
    reg  [   WORD_BITS-1:0] bits_reg;
    wire [             5:0] bit_index = column_reg[5:0];
    wire [WORD_INDEX_W-1:0] word_index = column_reg[6+:WORD_INDEX_W];

    always @(posedge clk) begin
        if (!rst_n) begin
            bit_write_reg <= 1'b0;
            bit_addr_reg  <= {BIT_ADDR_W{1'b0}};
            bits_reg      <= {WORD_BITS{1'b0}};
        end else begin
            bit_write_reg <= mb_taken;
            if (mb_taken) begin
                bit_addr_reg <= {write_ptr_reg, word_index};
                if (bit_index == 6'd0) begin
                    bits_reg <= {{(WORD_BITS - 1) {1'b0}}, !mb_concealed};
                end else begin
                    bits_reg[bit_index] <= !mb_concealed;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Decoded MBs of the boundary row before the fill's first column
    // ------------------------------------------------------------------------
    // The boundary row is never popped, so its slot keeps its bits. Its
    // words are read one a cycle, registered, counted and then added.
    reg sum_busy_reg;
    reg [WORD_INDEX_W-1:0] sum_word_reg;
    reg [WORD_INDEX_W-1:0] sum_last_reg;
    reg [PTR_W-1:0] sum_slot_reg;
    reg [WORD_BITS-1:0] last_mask_reg;
    reg read_valid_reg;
    reg read_last_reg;
    reg word_valid_reg;
    reg word_last_reg;
    reg [WORD_BITS-1:0] word_reg;
    reg ones_valid_reg;
    reg [6:0] ones_reg;
    reg [`LV_MBX_W-1:0] partial_reg;
    wire [WORD_BITS-1:0] bit_word;

    wire [WORD_BITS-1:0] counted = word_reg & (word_last_reg ? last_mask_reg : {WORD_BITS{1'b1}});
    wire sum_idle = !fill_rows_valid && !sum_busy_reg && !read_valid_reg && !word_valid_reg
        && !ones_valid_reg;

    // The last word holds MBs 0 to (fill_first_col - 1) mod 64 of it
    wire [`LV_MBX_W-1:0] col_top = fill_first_col - 1'b1;
    reg [WORD_BITS-1:0] col_mask;

    integer position;
    always @(*) begin
        for (position = 0; position < WORD_BITS; position = position + 1) begin
            col_mask[position] = (position[5:0] <= col_top[5:0]);
        end
    end

    function [3:0] ones8;
        input [7:0] b;
        begin
            ones8 = (({3'd0, b[0]} + {3'd0, b[1]}) + ({3'd0, b[2]} + {3'd0, b[3]}))
                + (({3'd0, b[4]} + {3'd0, b[5]}) + ({3'd0, b[6]} + {3'd0, b[7]}));
        end
    endfunction

    function [6:0] ones64;
        input [63:0] w;
        begin
            ones64 = (({3'd0, ones8(w[7:0])} + {3'd0, ones8(w[15:8])}) +
                      ({3'd0, ones8(w[23:16])} + {3'd0, ones8(w[31:24])})) +
                (({3'd0, ones8(w[39:32])} + {3'd0, ones8(w[47:40])}) +
                 ({3'd0, ones8(w[55:48])} + {3'd0, ones8(w[63:56])}));
        end
    endfunction

    lv_ram_tp #(
        .WIDTH(WORD_BITS),
        .DEPTH(BIT_DEPTH)
    ) u_bits (
        .clk    (clk),
        .wr_en  (bit_write_reg),
        .wr_addr(bit_addr_reg),
        .wr_data(bits_reg),
        .rd_en  (sum_busy_reg),
        .rd_addr({sum_slot_reg, sum_word_reg}),
        .rd_data(bit_word)
    );

    always @(posedge clk) begin
        if (!rst_n || start) begin
            sum_busy_reg   <= 1'b0;
            sum_word_reg   <= {WORD_INDEX_W{1'b0}};
            sum_last_reg   <= {WORD_INDEX_W{1'b0}};
            sum_slot_reg   <= {PTR_W{1'b0}};
            last_mask_reg  <= {WORD_BITS{1'b0}};
            read_valid_reg <= 1'b0;
            read_last_reg  <= 1'b0;
            word_valid_reg <= 1'b0;
            word_last_reg  <= 1'b0;
            word_reg       <= {WORD_BITS{1'b0}};
            ones_valid_reg <= 1'b0;
            ones_reg       <= 7'd0;
            partial_reg    <= {`LV_MBX_W{1'b0}};
        end else begin
            // Reads
            if (fill_rows_valid) begin
                sum_busy_reg  <= (fill_first_col != {`LV_MBX_W{1'b0}});
                sum_word_reg  <= {WORD_INDEX_W{1'b0}};
                sum_last_reg  <= col_top[6+:WORD_INDEX_W];
                sum_slot_reg  <= fill_first_row[PTR_W-1:0];
                last_mask_reg <= col_mask;
            end else if (sum_busy_reg) begin
                sum_word_reg <= sum_word_reg + 1'b1;
                if (sum_word_reg == sum_last_reg) begin
                    sum_busy_reg <= 1'b0;
                end
            end
            read_valid_reg <= sum_busy_reg && !fill_rows_valid;
            read_last_reg  <= sum_word_reg == sum_last_reg;

            // Counts
            word_valid_reg <= read_valid_reg;
            word_last_reg  <= read_last_reg;
            word_reg       <= bit_word;
            ones_valid_reg <= word_valid_reg;
            ones_reg       <= ones64(counted);
            if (fill_rows_valid) begin
                partial_reg <= {`LV_MBX_W{1'b0}};
            end else if (ones_valid_reg) begin
                partial_reg <= partial_reg + {{(`LV_MBX_W - 7) {1'b0}}, ones_reg};
            end
        end
    end

    // ------------------------------------------------------------------------
    // Rows completed by the write-back
    // ------------------------------------------------------------------------
    reg                     held_reg;
    reg  [   `LV_MBY_W-1:0] fill_row_reg;
    reg  [   `LV_MBY_W-1:0] follow_row_reg;
    reg  [`LV_MBADDR_W-1:0] decoded_reg;
    reg  [`LV_MBADDR_W-1:0] decoded_out_reg;
    reg                     settled_reg;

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
            column_reg       <= {`LV_MBX_W{1'b0}};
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
            column_reg       <= {`LV_MBX_W{1'b0}};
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
                    column_reg       <= {`LV_MBX_W{1'b0}};
                    row_decoded_reg  <= {`LV_MBX_W{1'b0}};
                    write_ptr_reg    <= write_ptr_reg + 1'b1;
                end else begin
                    columns_left_reg <= columns_left_reg - 1'b1;
                    column_reg       <= column_reg + 1'b1;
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

    // The count and its settled flag are registered together, off the
    // follower's adder.
    always @(posedge clk) begin
        if (!rst_n || start) begin
            decoded_out_reg <= {`LV_MBADDR_W{1'b0}};
            settled_reg     <= 1'b0;
        end else begin
            decoded_out_reg <= decoded_reg + {{(`LV_MBADDR_W - `LV_MBX_W) {1'b0}}, partial_reg};
            settled_reg     <= held_reg && (follow_row_reg == fill_row_reg) && sum_idle;
        end
    end

    assign fill_row = fill_row_reg;
    assign decoded  = decoded_out_reg;
    assign settled  = settled_reg;

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, progress[1:0], col_top};
    // verilator lint_on UNUSEDSIGNAL
endmodule

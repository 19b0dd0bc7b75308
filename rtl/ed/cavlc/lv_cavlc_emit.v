// ============================================================================
// lv_cavlc_emit.v : coefficient banks and MB record word output
// ============================================================================
`include "lv_defs.vh"

module lv_cavlc_emit (
    input  wire        clk,
    input  wire        rst_n,
    // Commands
    input  wire        s_cmd_valid,
    output wire        s_cmd_ready,
    input  wire [65:0] s_cmd_data,
    // Bank writes
    input  wire [ 1:0] bank_sel,
    input  wire [ 1:0] bank_group,
    input  wire        t1_wr_en,
    input  wire [ 1:0] t1_count,
    input  wire [ 2:0] t1_signs,
    input  wire        level_wr_en,
    input  wire [ 3:0] level_wr_index,
    input  wire [15:0] level_wr_value,
    input  wire        run_clear,
    input  wire        run_wr_en,
    input  wire [ 3:0] run_wr_index,
    input  wire [ 3:0] run_wr_value,
    input  wire        count_wr_en,
    input  wire [ 4:0] count_wr_value,
    input  wire        start_wr_en,
    input  wire [ 3:0] start_wr_value,
    input  wire        bank_claim,
    output wire [ 3:0] bank_free,
    // Record words
    output wire        m_rw_valid,
    input  wire        m_rw_ready,
    output wire [63:0] m_rw_data,
    output wire        m_rw_last,
    output wire        idle
);

    // ------------------------------------------------------------------------
    // Command codes
    // ------------------------------------------------------------------------
    localparam [1:0] CMD_WORD = 2'd0;
    localparam [1:0] CMD_BLOCK = 2'd1;
    localparam [1:0] CMD_END = 2'd2;
    localparam [1:0] CMD_ERR = 2'd3;

    localparam [0:0] E_IDLE = 1'b0;
    localparam [0:0] E_COEF = 1'b1;

    // ------------------------------------------------------------------------
    // Coefficient banks
    // ------------------------------------------------------------------------
    // Entry 64b + 16g + i holds level i (reverse scan order) of group g, and
    // the start of a group is the position of its lowest level
    reg [15:0] level_reg[0:255];
    reg [3:0] run_reg[0:255];
    reg [4:0] count_reg[0:15];
    reg [3:0] start_reg[0:15];
    reg [3:0] busy_reg;

    wire [3:0] wr_group_index = {bank_sel, bank_group};
    wire [7:0] wr_base = {bank_sel, bank_group, 4'd0};
    integer k;

    always @(posedge clk) begin
        if (t1_wr_en) begin
            for (k = 0; k < 3; k = k + 1) begin
                if (k < t1_count) begin
                    level_reg[wr_base+k[7:0]] <= t1_signs[k] ? 16'hFFFF : 16'h0001;
                end
            end
        end
        if (level_wr_en) begin
            level_reg[wr_base+{4'd0, level_wr_index}] <= level_wr_value;
        end
    end

    always @(posedge clk) begin
        if (run_clear) begin
            for (k = 0; k < 16; k = k + 1) begin
                run_reg[wr_base+k[7:0]] <= 4'd0;
            end
        end else if (run_wr_en) begin
            run_reg[wr_base+{4'd0, run_wr_index}] <= run_wr_value;
        end
    end

    always @(posedge clk) begin
        if (count_wr_en) begin
            count_reg[wr_group_index] <= count_wr_value;
        end
        if (start_wr_en) begin
            start_reg[wr_group_index] <= start_wr_value;
        end
    end

    assign bank_free = ~busy_reg;

    // ------------------------------------------------------------------------
    // Command queue
    // ------------------------------------------------------------------------
    wire        cmd_valid;
    wire        cmd_pop;
    wire [65:0] cmd_data;
    wire [ 2:0] cmd_count;

    lv_fifo #(
        .WIDTH(66),
        .DEPTH(4)
    ) u_cmd_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_cmd_valid),
        .s_ready(s_cmd_ready),
        .s_data (s_cmd_data),
        .m_valid(cmd_valid),
        .m_ready(cmd_pop),
        .m_data (cmd_data),
        .count  (cmd_count)
    );

    wire [ 1:0] cmd_type = cmd_data[65:64];
    wire [63:0] cmd_word = cmd_data[63:0];

    // ------------------------------------------------------------------------
    // Output queue
    // ------------------------------------------------------------------------
    reg         out_push;
    reg  [64:0] out_data;
    wire        out_ready;
    wire [ 1:0] out_count;

    lv_fifo #(
        .WIDTH(65),
        .DEPTH(2)
    ) u_out_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(out_push),
        .s_ready(out_ready),
        .s_data (out_data),
        .m_valid(m_rw_valid),
        .m_ready(m_rw_ready),
        .m_data ({m_rw_last, m_rw_data}),
        .count  (out_count)
    );

    // ------------------------------------------------------------------------
    // Entry walk
    // ------------------------------------------------------------------------
    reg state_reg;
    reg [1:0] bank_reg;
    reg eight_reg;
    reg [1:0] group_reg;
    reg [3:0] index_reg;
    reg [3:0] pos_reg;
    reg [6:0] left_reg;

    // Counts and starts of the bank being walked
    wire [19:0] walk_counts = {
        count_reg[{bank_reg, 2'd3}],
        count_reg[{bank_reg, 2'd2}],
        count_reg[{bank_reg, 2'd1}],
        count_reg[{bank_reg, 2'd0}]
    };
    wire [15:0] walk_starts = {
        start_reg[{bank_reg, 2'd3}],
        start_reg[{bank_reg, 2'd2}],
        start_reg[{bank_reg, 2'd1}],
        start_reg[{bank_reg, 2'd0}]
    };

    // Step from one entry to the next in ascending scan order: within a group
    // the walk goes from the last decoded level back to the first, so the
    // position rises by one plus the run, then it moves to the next group.
    function [9:0] walk_step;
        input [1:0] group;
        input [3:0] index;
        input [3:0] pos;
        input [3:0] run;
        input [19:0] counts;
        input [15:0] starts;
        input eight;
        reg     [3:0] last_index;
        reg     [1:0] next_group;
        reg           found;
        integer       g;
        begin
            if (index != 4'd0) begin
                walk_step = {group, index - 4'd1, pos + 4'd1 + run};
            end else begin
                found      = 1'b0;
                next_group = group;
                for (g = 3; g >= 0; g = g - 1) begin
                    if (eight && (g > group) && (counts[5*g+:5] != 5'd0)) begin
                        next_group = g[1:0];
                        found      = 1'b1;
                    end
                end
                // A group holds 16 levels at most, so its last index fits four bits
                last_index = counts[5*next_group+:4] - 4'd1;
                walk_step  = {next_group, last_index, starts[4*next_group+:4]};
                if (!found) begin
                    walk_step = {group, index, pos};
                end
            end
        end
    endfunction

    function [31:0] coef_entry;
        input [1:0] group;
        input [3:0] pos;
        input [15:0] level;
        input eight;
        begin
            coef_entry                 = 32'd0;
            coef_entry[`LV_COEF_POS]   = eight ? {pos, group} : {2'd0, pos};
            coef_entry[`LV_COEF_LEVEL] = level;
        end
    endfunction

    wire [3:0] first_run = run_reg[{bank_reg, group_reg, index_reg-4'd1}];
    wire [9:0] second = walk_step(
        group_reg, index_reg, pos_reg, first_run, walk_counts, walk_starts, eight_reg
    );
    wire [3:0] second_run = run_reg[{bank_reg, second[9:8], second[7:4]-4'd1}];
    wire [9:0] third = walk_step(
        second[9:8], second[7:4], second[3:0], second_run, walk_counts, walk_starts, eight_reg
    );
    wire [15:0] first_level = level_reg[{bank_reg, group_reg, index_reg}];
    wire [15:0] second_level = level_reg[{bank_reg, second[9:8], second[7:4]}];
    wire [31:0] entry_low = coef_entry(group_reg, pos_reg, first_level, eight_reg);
    wire [31:0] entry_high = coef_entry(second[9:8], second[3:0], second_level, eight_reg);
    wire last_pair = (left_reg <= 7'd2);
    wire [63:0] pair_word = {(left_reg >= 7'd2) ? entry_high : 32'd0, entry_low};

    // First group of a block
    reg [1:0] first_group;
    wire [3:0] first_index = count_reg[{cmd_word[1:0], first_group}][3:0] - 4'd1;
    integer g2;

    always @(*) begin
        first_group = 2'd0;
        for (g2 = 3; g2 >= 0; g2 = g2 - 1) begin
            if (count_reg[{cmd_word[1:0], g2[1:0]}] != 5'd0) begin
                first_group = g2[1:0];
            end
        end
        if (!cmd_word[2]) begin
            first_group = 2'd0;
        end
    end

    // ------------------------------------------------------------------------
    // Held word: the last flag of a record is known only at its end
    // ------------------------------------------------------------------------
    reg        hold_valid_reg;
    reg [63:0] hold_data_reg;
    reg        hold_load;
    reg [63:0] hold_next;
    reg        hold_clear;
    reg        walk_start;
    reg        walk_next;
    reg        bank_release;
    reg        pop;

    assign cmd_pop = pop;

    always @(*) begin
        out_push     = 1'b0;
        out_data     = {1'b0, hold_data_reg};
        hold_load    = 1'b0;
        hold_next    = cmd_word;
        hold_clear   = 1'b0;
        walk_start   = 1'b0;
        walk_next    = 1'b0;
        bank_release = 1'b0;
        pop          = 1'b0;
        if (out_ready) begin
            if (state_reg == E_COEF) begin
                walk_next = 1'b1;
                hold_load = 1'b1;
                hold_next = pair_word;
                out_push  = hold_valid_reg;
                if (last_pair) begin
                    bank_release = 1'b1;
                end
            end else if (cmd_valid) begin
                pop = 1'b1;
                case (cmd_type)
                    CMD_WORD: begin
                        hold_load = 1'b1;
                        out_push  = hold_valid_reg;
                    end
                    CMD_BLOCK: begin
                        hold_load  = 1'b1;
                        hold_next  = {cmd_word[63:3], 3'd0};
                        out_push   = hold_valid_reg;
                        walk_start = 1'b1;
                    end
                    CMD_END: begin
                        out_push   = hold_valid_reg;
                        out_data   = {1'b1, hold_data_reg};
                        hold_clear = 1'b1;
                    end
                    CMD_ERR: begin
                        out_push  = hold_valid_reg;
                        out_data  = {1'b1, hold_data_reg};
                        hold_load = 1'b1;
                    end
                    default: ;
                endcase
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            hold_valid_reg <= 1'b0;
            hold_data_reg  <= 64'd0;
        end else if (hold_load) begin
            hold_valid_reg <= 1'b1;
            hold_data_reg  <= hold_next;
        end else if (hold_clear) begin
            hold_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= E_IDLE;
            bank_reg  <= 2'd0;
            eight_reg <= 1'b0;
            group_reg <= 2'd0;
            index_reg <= 4'd0;
            pos_reg   <= 4'd0;
            left_reg  <= 7'd0;
        end else if (walk_start) begin
            state_reg <= E_COEF;
            bank_reg  <= cmd_word[1:0];
            eight_reg <= cmd_word[2];
            group_reg <= first_group;
            index_reg <= first_index;
            pos_reg   <= start_reg[{cmd_word[1:0], first_group}];
            left_reg  <= cmd_word[`LV_BLK_NCOEF];
        end else if (walk_next) begin
            group_reg <= third[9:8];
            index_reg <= third[7:4];
            pos_reg   <= third[3:0];
            left_reg  <= left_reg - 7'd2;
            if (last_pair) begin
                state_reg <= E_IDLE;
            end
        end
    end

    // Bank ownership: claimed when the block command is queued
    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg <= 4'b0000;
        end else begin
            if (bank_release) begin
                busy_reg[bank_reg] <= 1'b0;
            end
            if (bank_claim) begin
                busy_reg[bank_sel] <= 1'b1;
            end
        end
    end

    assign idle = (state_reg == E_IDLE) && (cmd_count == 3'd0) && !hold_valid_reg &&
        (out_count == 2'd0);

endmodule

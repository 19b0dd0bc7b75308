// ============================================================================
// lv_sched_ed.v : entropy decoder dispatch in admission order
// ============================================================================
`include "lv_defs.vh"

module lv_sched_ed #(
    parameter NUM_ED = 4
) (
    input wire clk,
    input wire rst_n,

    // Admitted pictures
    input  wire                 pic_valid,
    input  wire [`LV_TAG_W-1:0] pic_tag,
    output wire [          2:0] ed_avail,

    // Entropy decoders
    input  wire [   NUM_ED-1:0] ring_room,
    output wire [   NUM_ED-1:0] ed_start_valid,
    input  wire [   NUM_ED-1:0] ed_start_ready,
    output wire [`LV_TAG_W-1:0] ed_start_tag,
    input  wire [   NUM_ED-1:0] ed_done_valid,
    output reg  [   NUM_ED-1:0] ed_done_ready
);

    localparam TAGS = 1 << `LV_TAG_W;
    localparam TAG_W = `LV_TAG_W;
    localparam ED_W = `LV_ED_W;

    integer              ce1;
    integer              ce2;
    integer              ce3;
    integer              e;

    // ------------------------------------------------------------------------
    // Queue and decoder pick
    // ------------------------------------------------------------------------
    wire                 edq_valid;
    wire    [   TAG_W:0] edq_count;
    wire    [ TAG_W-1:0] edq_tag;
    reg     [NUM_ED-1:0] ed_busy_reg;
    reg     [NUM_ED-1:0] ed_start_reg;
    reg     [ TAG_W-1:0] ed_tag_reg;
    reg     [  ED_W-1:0] ed_pick;
    reg                  ed_pick_valid;
    wire                 ed_start_take = |(ed_start_valid & ed_start_ready);

    always @(*) begin
        ed_pick = {ED_W{1'b0}};
        ed_pick_valid = 1'b0;
        for (ce1 = NUM_ED - 1; ce1 >= 0; ce1 = ce1 - 1) begin
            if (!ed_busy_reg[ce1] && ring_room[ce1]) begin
                ed_pick = ce1[ED_W-1:0];
                ed_pick_valid = 1'b1;
            end
        end
    end

    lv_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(TAGS)
    ) u_ed_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(pic_valid),
        // verilator lint_off PINCONNECTEMPTY
        // The queue holds one entry per decode tag, so it never refuses one.
        .s_ready(),
        // verilator lint_on PINCONNECTEMPTY
        .s_data (pic_tag),
        .m_valid(edq_valid),
        .m_ready(ed_start_take),
        .m_data (edq_tag),
        .count  (edq_count)
    );

    // Decoders free for new admissions
    reg [2:0] ed_free_count;

    always @(*) begin
        ed_free_count = 3'd0;
        for (ce2 = 0; ce2 < NUM_ED; ce2 = ce2 + 1) begin
            if (!ed_busy_reg[ce2] && !ed_start_reg[ce2] && ring_room[ce2]) begin
                ed_free_count = ed_free_count + 1'b1;
            end
        end
    end

    wire [TAG_W+1:0] ed_free_wide = {{(TAG_W - 1) {1'b0}}, ed_free_count};
    wire [TAG_W+1:0] ed_left = ed_free_wide - {1'b0, edq_count};

    assign ed_avail       = (ed_free_wide > {1'b0, edq_count}) ? ed_left[2:0] : 3'd0;

    assign ed_start_valid = ed_start_reg;
    assign ed_start_tag   = ed_tag_reg;

    // Done of one decoder per cycle, lowest index first
    always @(*) begin
        ed_done_ready = {NUM_ED{1'b0}};
        for (ce3 = NUM_ED - 1; ce3 >= 0; ce3 = ce3 - 1) begin
            if (ed_done_valid[ce3]) begin
                ed_done_ready = {NUM_ED{1'b0}};
                ed_done_ready[ce3] = 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Sequencing
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            ed_busy_reg  <= {NUM_ED{1'b0}};
            ed_start_reg <= {NUM_ED{1'b0}};
            ed_tag_reg   <= {TAG_W{1'b0}};
        end else begin
            if (ed_start_take) begin
                ed_start_reg <= {NUM_ED{1'b0}};
            end else if ((ed_start_reg == {NUM_ED{1'b0}}) && edq_valid && ed_pick_valid) begin
                for (e = 0; e < NUM_ED; e = e + 1) begin
                    ed_start_reg[e] <= (ed_pick == e[ED_W-1:0]);
                end
                ed_tag_reg <= edq_tag;
            end
            for (e = 0; e < NUM_ED; e = e + 1) begin
                if (ed_start_valid[e] && ed_start_ready[e]) begin
                    ed_busy_reg[e] <= 1'b1;
                end
                if (ed_done_valid[e] && ed_done_ready[e]) begin
                    ed_busy_reg[e] <= 1'b0;
                end
            end
        end
    end

    wire unused_ed = &{1'b0, ed_left[TAG_W+1:3], ed_pick};

endmodule

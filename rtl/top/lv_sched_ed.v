// ============================================================================
// lv_sched_ed.v : entropy decoder claim, descriptor copy and start
// ============================================================================
`include "lv_defs.vh"

module lv_sched_ed #(
    parameter NUM_ED = 4
) (
    input wire clk,
    input wire rst_n,

    // Admission
    input  wire                 claim,
    input  wire                 claim_drop,
    input  wire                 pic_valid,
    input  wire [`LV_TAG_W-1:0] pic_tag,
    output wire [          2:0] ed_avail,

    // Descriptor beats of the fetch
    input wire                  beat_valid,
    input wire [           4:0] beat_index,
    input wire [`LV_MEM_DW-1:0] beat_data,

    // Entropy decoders
    input  wire [            NUM_ED-1:0] ring_room,
    output reg  [            NUM_ED-1:0] desc_wr_en,
    output reg  [`LV_ED_DESC_BEAT_W-1:0] desc_wr_beat,
    output reg  [        `LV_MEM_DW-1:0] desc_wr_data,
    output wire [            NUM_ED-1:0] ed_start_valid,
    input  wire [            NUM_ED-1:0] ed_start_ready,
    output wire [         `LV_TAG_W-1:0] ed_start_tag,
    input  wire [            NUM_ED-1:0] ed_done_valid,
    output reg  [            NUM_ED-1:0] ed_done_ready
);

    localparam TAG_W = `LV_TAG_W;
    localparam BEAT_W = `LV_ED_DESC_BEAT_W;
    localparam [4:0] BEATS = `LV_ED_DESC_BEATS;

    integer ce1;
    integer ce2;
    integer ce3;
    integer e;

    // ------------------------------------------------------------------------
    // Decoder claim
    // ------------------------------------------------------------------------
    // A fetch claims a free decoder and copies the descriptor beats into it,
    // so the decoder never reads the ring entry that RC_DESC_CONS releases at
    // the end of the fetch. No decoder is offered while a start waits, which
    // keeps one start in flight and admission order.
    reg [NUM_ED-1:0] ed_busy_reg;
    reg [NUM_ED-1:0] ed_claim_reg;
    reg [NUM_ED-1:0] ed_start_reg;
    reg [TAG_W-1:0] ed_tag_reg;
    reg [NUM_ED-1:0] ed_pick;
    reg [2:0] ed_free_count;
    wire ed_start_take = |(ed_start_valid & ed_start_ready);
    wire    [NUM_ED-1:0] ed_free = ~ed_busy_reg & ~ed_claim_reg & ring_room &
        {NUM_ED{ed_start_reg == {NUM_ED{1'b0}}}};

    always @(*) begin
        ed_pick = {NUM_ED{1'b0}};
        for (ce1 = NUM_ED - 1; ce1 >= 0; ce1 = ce1 - 1) begin
            if (ed_free[ce1]) begin
                ed_pick = {NUM_ED{1'b0}};
                ed_pick[ce1] = 1'b1;
            end
        end
        ed_free_count = 3'd0;
        for (ce2 = 0; ce2 < NUM_ED; ce2 = ce2 + 1) begin
            ed_free_count = ed_free_count + {2'd0, ed_free[ce2]};
        end
    end

    assign ed_avail       = ed_free_count;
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
    // Descriptor copy
    // ------------------------------------------------------------------------
    // The beats up to the scaling lists go to the claimed decoder a cycle
    // after they arrive. The later beats are reserved and not kept.
    always @(posedge clk) begin
        if (!rst_n) begin
            desc_wr_en <= {NUM_ED{1'b0}};
        end else begin
            desc_wr_en <= (beat_valid && (beat_index < BEATS)) ? ed_claim_reg : {NUM_ED{1'b0}};
        end
        desc_wr_beat <= beat_index[BEAT_W-1:0];
        desc_wr_data <= beat_data;
    end

    // ------------------------------------------------------------------------
    // Sequencing
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            ed_busy_reg  <= {NUM_ED{1'b0}};
            ed_claim_reg <= {NUM_ED{1'b0}};
            ed_start_reg <= {NUM_ED{1'b0}};
            ed_tag_reg   <= {TAG_W{1'b0}};
        end else begin
            if (claim) begin
                ed_claim_reg <= ed_pick;
            end else if (pic_valid || claim_drop) begin
                ed_claim_reg <= {NUM_ED{1'b0}};
            end

            if (ed_start_take) begin
                ed_start_reg <= {NUM_ED{1'b0}};
            end else if (pic_valid) begin
                ed_start_reg <= ed_claim_reg;
                ed_tag_reg   <= pic_tag;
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

    wire unused_ed = &{1'b0, beat_index[4:BEAT_W]};

endmodule

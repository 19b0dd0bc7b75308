// ============================================================================
// lv_regs_perf.v : performance counters and their read words
// ============================================================================
`include "lv_defs.vh"

module lv_regs_perf (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire clear,

    // Events of this cycle
    input wire [2:0] perf_mbs,
    input wire       perf_pic,
    input wire [3:0] perf_bins,
    input wire [2:0] perf_ref_beats,
    input wire [1:0] perf_stall_rec,
    input wire [1:0] perf_stall_fence,
    input wire [1:0] perf_stall_rws,
    input wire [1:0] perf_stall_write,
    input wire [1:0] perf_stall_read,
    input wire [1:0] perf_re_busy,
    input wire [3:0] perf_l2_hits,
    input wire [3:0] perf_l2_misses,
    input wire       perf_l2_fills,

    // Read of one register offset
    input  wire [15:0] rd_offset,
    input  wire        rd_capture,
    output reg         rd_hit,
    output reg  [31:0] rd_word
);

    // ------------------------------------------------------------------------
    // Events, registered
    // ------------------------------------------------------------------------
    // Events and the run bit are counted one cycle late. The events of a
    // clear cycle are dropped, as they were before the register.
    reg       run_reg;
    reg [2:0] mbs_event_reg;
    reg       pic_event_reg;
    reg [3:0] bins_event_reg;
    reg [2:0] ref_beats_event_reg;
    reg [1:0] stall_rec_event_reg;
    reg [1:0] stall_fence_event_reg;
    reg [1:0] stall_rws_event_reg;
    reg [1:0] stall_write_event_reg;
    reg [1:0] stall_read_event_reg;
    reg [1:0] re_busy_event_reg;
    reg [3:0] l2_hits_event_reg;
    reg [3:0] l2_misses_event_reg;
    reg       l2_fills_event_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            run_reg               <= 1'b0;
            mbs_event_reg         <= 3'd0;
            pic_event_reg         <= 1'b0;
            bins_event_reg        <= 4'd0;
            ref_beats_event_reg   <= 3'd0;
            stall_rec_event_reg   <= 2'd0;
            stall_fence_event_reg <= 2'd0;
            stall_rws_event_reg   <= 2'd0;
            stall_write_event_reg <= 2'd0;
            stall_read_event_reg  <= 2'd0;
            re_busy_event_reg     <= 2'd0;
            l2_hits_event_reg     <= 4'd0;
            l2_misses_event_reg   <= 4'd0;
            l2_fills_event_reg    <= 1'b0;
        end else begin
            run_reg               <= run;
            mbs_event_reg         <= perf_mbs;
            pic_event_reg         <= perf_pic;
            bins_event_reg        <= perf_bins;
            ref_beats_event_reg   <= perf_ref_beats;
            stall_rec_event_reg   <= perf_stall_rec;
            stall_fence_event_reg <= perf_stall_fence;
            stall_rws_event_reg   <= perf_stall_rws;
            stall_write_event_reg <= perf_stall_write;
            stall_read_event_reg  <= perf_stall_read;
            re_busy_event_reg     <= perf_re_busy;
            l2_hits_event_reg     <= perf_l2_hits;
            l2_misses_event_reg   <= perf_l2_misses;
            l2_fills_event_reg    <= perf_l2_fills;
        end
    end

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------
    // A 64-bit counter is two 32-bit halves. The carry out of the low half
    // reaches the high half a cycle later and is held in a carry register
    // until then, so the high half plus the carry is the true high word.
    reg [31:0] cycles_lo_reg;
    reg [31:0] cycles_hi_reg;
    reg        cycles_carry_reg;
    reg [31:0] bins_lo_reg;
    reg [31:0] bins_hi_reg;
    reg        bins_carry_reg;
    reg [31:0] ref_bytes_lo_reg;
    reg [31:0] ref_bytes_hi_reg;
    reg        ref_bytes_carry_reg;
    reg [31:0] mbs_reg;
    reg [31:0] pics_reg;
    reg [31:0] stall_rec_reg;
    reg [31:0] stall_fence_reg;
    reg [31:0] stall_rws_reg;
    reg [31:0] stall_write_reg;
    reg [31:0] stall_read_reg;
    reg [31:0] re_busy_reg;
    reg [31:0] l2_hits_reg;
    reg [31:0] l2_misses_reg;
    reg [31:0] l2_fills_reg;

    wire [32:0] cycles_lo_sum = {1'b0, cycles_lo_reg} + 33'd1;
    wire [32:0] bins_lo_sum = {1'b0, bins_lo_reg} + {29'd0, bins_event_reg};
    wire [32:0] ref_bytes_lo_sum = {1'b0, ref_bytes_lo_reg} + {25'd0, ref_beats_event_reg, 5'd0};

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            cycles_lo_reg       <= 32'd0;
            cycles_hi_reg       <= 32'd0;
            cycles_carry_reg    <= 1'b0;
            bins_lo_reg         <= 32'd0;
            bins_hi_reg         <= 32'd0;
            bins_carry_reg      <= 1'b0;
            ref_bytes_lo_reg    <= 32'd0;
            ref_bytes_hi_reg    <= 32'd0;
            ref_bytes_carry_reg <= 1'b0;
            mbs_reg             <= 32'd0;
            pics_reg            <= 32'd0;
            stall_rec_reg       <= 32'd0;
            stall_fence_reg     <= 32'd0;
            stall_rws_reg       <= 32'd0;
            stall_write_reg     <= 32'd0;
            stall_read_reg      <= 32'd0;
            re_busy_reg         <= 32'd0;
            l2_hits_reg         <= 32'd0;
            l2_misses_reg       <= 32'd0;
            l2_fills_reg        <= 32'd0;
        end else begin
            // Carries
            cycles_hi_reg       <= cycles_hi_reg + {31'd0, cycles_carry_reg};
            bins_hi_reg         <= bins_hi_reg + {31'd0, bins_carry_reg};
            ref_bytes_hi_reg    <= ref_bytes_hi_reg + {31'd0, ref_bytes_carry_reg};
            cycles_carry_reg    <= 1'b0;
            bins_carry_reg      <= 1'b0;
            ref_bytes_carry_reg <= 1'b0;

            if (run_reg) begin
                cycles_lo_reg       <= cycles_lo_sum[31:0];
                cycles_carry_reg    <= cycles_lo_sum[32];
                bins_lo_reg         <= bins_lo_sum[31:0];
                bins_carry_reg      <= bins_lo_sum[32];
                ref_bytes_lo_reg    <= ref_bytes_lo_sum[31:0];
                ref_bytes_carry_reg <= ref_bytes_lo_sum[32];
                mbs_reg             <= mbs_reg + {29'd0, mbs_event_reg};
                pics_reg            <= pics_reg + {31'd0, pic_event_reg};
                stall_rec_reg       <= stall_rec_reg + {30'd0, stall_rec_event_reg};
                stall_fence_reg     <= stall_fence_reg + {30'd0, stall_fence_event_reg};
                stall_rws_reg       <= stall_rws_reg + {30'd0, stall_rws_event_reg};
                stall_write_reg     <= stall_write_reg + {30'd0, stall_write_event_reg};
                stall_read_reg      <= stall_read_reg + {30'd0, stall_read_event_reg};
                re_busy_reg         <= re_busy_reg + {30'd0, re_busy_event_reg};
                l2_hits_reg         <= l2_hits_reg + {28'd0, l2_hits_event_reg};
                l2_misses_reg       <= l2_misses_reg + {28'd0, l2_misses_event_reg};
                l2_fills_reg        <= l2_fills_reg + {31'd0, l2_fills_event_reg};
            end
        end
    end

    // ------------------------------------------------------------------------
    // High halves, captured when the low half is read
    // ------------------------------------------------------------------------
    reg [31:0] cycles_read_hi_reg;
    reg [31:0] bins_read_hi_reg;
    reg [31:0] ref_bytes_read_hi_reg;

    always @(posedge clk) begin
        if (rd_capture) begin
            if (rd_offset == `LV_R_PERF_CYCLES_LO) begin
                cycles_read_hi_reg <= cycles_hi_reg + {31'd0, cycles_carry_reg};
            end
            if (rd_offset == `LV_R_PERF_BINS_LO) begin
                bins_read_hi_reg <= bins_hi_reg + {31'd0, bins_carry_reg};
            end
            if (rd_offset == `LV_R_PERF_REF_BYTES_LO) begin
                ref_bytes_read_hi_reg <= ref_bytes_hi_reg + {31'd0, ref_bytes_carry_reg};
            end
        end
    end

    // ------------------------------------------------------------------------
    // Read words
    // ------------------------------------------------------------------------
    always @(*) begin
        rd_hit = 1'b1;
        case (rd_offset)
            `LV_R_PERF_CYCLES_LO:    rd_word = cycles_lo_reg;
            `LV_R_PERF_CYCLES_HI:    rd_word = cycles_read_hi_reg;
            `LV_R_PERF_MBS:          rd_word = mbs_reg;
            `LV_R_PERF_PICS:         rd_word = pics_reg;
            `LV_R_PERF_BINS_LO:      rd_word = bins_lo_reg;
            `LV_R_PERF_BINS_HI:      rd_word = bins_read_hi_reg;
            `LV_R_PERF_REF_BYTES_LO: rd_word = ref_bytes_lo_reg;
            `LV_R_PERF_REF_BYTES_HI: rd_word = ref_bytes_read_hi_reg;
            `LV_R_PERF_STALL_REC:    rd_word = stall_rec_reg;
            `LV_R_PERF_STALL_FENCE:  rd_word = stall_fence_reg;
            `LV_R_PERF_STALL_RWS:    rd_word = stall_rws_reg;
            `LV_R_PERF_STALL_WRITE:  rd_word = stall_write_reg;
            `LV_R_PERF_STALL_READ:   rd_word = stall_read_reg;
            `LV_R_PERF_RE_BUSY:      rd_word = re_busy_reg;
            `LV_R_PERF_L2_HITS:      rd_word = l2_hits_reg;
            `LV_R_PERF_L2_MISSES:    rd_word = l2_misses_reg;
            `LV_R_PERF_L2_FILLS:     rd_word = l2_fills_reg;
            default: begin
                rd_hit  = 1'b0;
                rd_word = 32'd0;
            end
        endcase
    end

endmodule

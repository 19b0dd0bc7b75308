// ============================================================================
// lv_rec_job.v : emitter jobs, concealment runs and slice numbering
// ============================================================================
`include "lv_defs.vh"

module lv_rec_job #(
    parameter JOB_W = 265
) (
    input wire clk,
    input wire rst_n,

    // Picture
    input wire                 start,
    input wire [`LV_MBX_W-1:0] start_width,
    input wire [         16:0] total,

    // Record walk
    input wire                      conceal_phase,
    input wire                      body_job,
    input wire [               3:0] rec_type,
    input wire                      rec_good,
    input wire                      mb_ok,
    input wire                      rec_half,
    input wire [`LV_REC_WORD_W-1:0] rec_header,
    input wire [              15:0] nz,
    input wire [`LV_REC_WORD_W-1:0] word1,
    input wire [`LV_REC_WORD_W-1:0] word2,

    // Concealment targets
    input wire        eop_target,
    input wire        slice_target,
    input wire [16:0] slice_first_mb,
    input wire        err_cover,
    input wire [16:0] err_addr,
    input wire        cover_close,

    // Jobs to the emitter
    output reg              job_push,
    output reg  [JOB_W-1:0] job_data,
    input  wire             job_ready,
    output wire             run_end,

    // Position and counts
    output wire [`LV_MBADDR_W-1:0] expected,
    output wire                    missing,
    output wire [`LV_MBADDR_W-1:0] decoded_count,
    output wire [`LV_MBADDR_W-1:0] concealed_count,
    output wire [`LV_ERRMAP_W-1:0] error_map
);
    localparam JOB_PIC = 3'd0;
    localparam JOB_SLICE = 3'd1;
    localparam JOB_MB = 3'd2;
    localparam JOB_CONCEAL = 3'd3;
    localparam JOB_END = 3'd4;

    localparam FOLLOW_SLICE = 1'b0;
    localparam FOLLOW_EOP = 1'b1;

    reg  [          2:0] job_type;
    reg  [         16:0] target_reg;
    reg                  follow_reg;
    reg                  cover_open_reg;
    reg  [         16:0] cover_from_reg;
    reg  [         16:0] cover_last_reg;
    reg  [         16:0] cover_end_reg;
    reg  [         15:0] slice_no_reg;
    reg                  missing_reg;
    wire [`LV_MBX_W-1:0] expected_x;
    wire [`LV_MBY_W-1:0] expected_y;

    wire                 conceal_go = conceal_phase && (expected != target_reg) && job_ready;
    wire                 run_done = conceal_phase && (expected == target_reg) && job_ready;
    wire                 concealed_last = (expected == total - 1'b1);
    wire                 closed_cover = (expected < cover_end_reg);
    wire                 open_cover = cover_open_reg && (expected >= cover_from_reg);
    wire                 covered = closed_cover || open_cover;

    // ------------------------------------------------------------------------
    // Job contents
    // ------------------------------------------------------------------------
    always @(*) begin
        job_push = 1'b0;
        job_type = JOB_MB;
        if (conceal_go) begin
            job_push = 1'b1;
            job_type = JOB_CONCEAL;
        end else if (body_job) begin
            case (rec_type)
                `LV_REC_PIC: begin
                    job_push = rec_good;
                    job_type = JOB_PIC;
                end
                `LV_REC_MB: begin
                    job_push = mb_ok;
                    job_type = JOB_MB;
                end
                default: begin
                    job_push = 1'b0;
                end
            endcase
        end else if (run_done) begin
            job_push = 1'b1;
            job_type = (follow_reg == FOLLOW_EOP) ? JOB_END : JOB_SLICE;
        end
        job_data = {
            job_type,
            rec_half,
            expected,
            expected_x,
            expected_y,
            slice_no_reg,
            expected == 17'd0,
            concealed_last,
            nz,
            rec_header,
            word1,
            word2
        };
    end

    // A run is done only in the concealment phase, in which no record body is
    // walked, so its end is taken from run_done alone, off the paths of the
    // body checks.
    assign run_end = run_done;
    assign missing = missing_reg;

    // ------------------------------------------------------------------------
    // MB position
    // ------------------------------------------------------------------------
    wire decoded = job_push && (job_type == JOB_MB);

    lv_rec_mbpos u_mbpos (
        .clk            (clk),
        .rst_n          (rst_n),
        .start          (start),
        .start_width    (start_width),
        .advance        (conceal_go || decoded),
        .conceal        (conceal_go),
        .decoded        (decoded),
        .expected       (expected),
        .expected_x     (expected_x),
        .expected_y     (expected_y),
        .decoded_count  (decoded_count),
        .concealed_count(concealed_count),
        .error_map      (error_map)
    );

    // ------------------------------------------------------------------------
    // Error record covers
    // ------------------------------------------------------------------------
    // A cover is open from its error record to the next record, and
    // covering error records in a row join it. A cover closed before the next
    // concealment run spans its first to its last ERR_MB_ADDR. It is added
    // to the covered MBs below cover_end_reg only when it meets them, since
    // the first MB after a gap sets ERRF_MISSING_MB anyway.
    wire [16:0] cover_next = cover_last_reg + 1'b1;
    wire cover_joins = (cover_from_reg <= cover_end_reg) || (cover_from_reg == expected);

    always @(posedge clk) begin
        if (!rst_n || start || (run_done && (follow_reg == FOLLOW_SLICE))) begin
            cover_open_reg <= 1'b0;
            cover_from_reg <= 17'd0;
            cover_last_reg <= 17'd0;
            cover_end_reg  <= 17'd0;
        end else if (err_cover) begin
            cover_open_reg <= 1'b1;
            cover_last_reg <= err_addr;
            if (!cover_open_reg || (err_addr < cover_from_reg)) begin
                cover_from_reg <= err_addr;
            end
        end else if (cover_close && cover_open_reg) begin
            cover_open_reg <= 1'b0;
            if (cover_joins && (cover_next > cover_end_reg)) begin
                cover_end_reg <= cover_next;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Concealment target and slice number
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            target_reg   <= 17'd0;
            follow_reg   <= FOLLOW_SLICE;
            slice_no_reg <= 16'd0;
            missing_reg  <= 1'b0;
        end else if (start) begin
            slice_no_reg <= 16'd0;
            missing_reg  <= 1'b0;
        end else begin
            if (eop_target) begin
                target_reg <= total;
                follow_reg <= FOLLOW_EOP;
                if (expected != total) begin
                    slice_no_reg <= slice_no_reg + 1'b1;
                end
            end
            if (slice_target) begin
                target_reg <= slice_first_mb;
                follow_reg <= FOLLOW_SLICE;
                if (expected != slice_first_mb) begin
                    slice_no_reg <= slice_no_reg + 1'b1;
                end
            end
            if (run_done && (follow_reg == FOLLOW_SLICE)) begin
                slice_no_reg <= slice_no_reg + 1'b1;
            end
            if (conceal_go && !covered) begin
                missing_reg <= 1'b1;
            end
        end
    end

endmodule

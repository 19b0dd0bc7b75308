// ============================================================================
// lv_rec_rd.v : record reader, checker and concealment insertion
// ============================================================================
`include "lv_defs.vh"

module lv_rec_rd (
    input wire clk,
    input wire rst_n,

    // Picture start
    input  wire                 s_start_valid,
    output wire                 s_start_ready,
    input  wire [`LV_TAG_W-1:0] s_start_tag,
    input  wire [`LV_POS_W-1:0] s_start_pos,
    input  wire [`LV_MBX_W-1:0] s_start_width_mbs,
    input  wire [`LV_MBY_W-1:0] s_start_height_mbs,
    input  wire                 s_start_conceal_copy,
    input  wire                 abort_request,
    input  wire                 flush,

    // Ring
    input  wire [`LV_ADDR_W-1:0] ring_base,
    input  wire [           4:0] ring_size_log2,
    input  wire [ `LV_POS_W-1:0] ring_ack_pos,
    input  wire                  ring_final,
    output wire [ `LV_POS_W-1:0] ring_consumed_pos,
    output reg                   ring_eop_seen,

    // Record read port
    output wire                     m_rec_arvalid,
    input  wire                     m_rec_arready,
    output wire [   `LV_ADDR_W-1:0] m_rec_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_rec_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_rec_arid,
    input  wire                     m_rec_rvalid,
    output wire                     m_rec_rready,
    input  wire                     m_rec_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_rec_rdata,
    input  wire [   `LV_RESP_W-1:0] m_rec_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_rec_rid,

    // MB information
    output wire                 m_mbi_valid,
    input  wire                 m_mbi_ready,
    output wire [`LV_MBI_W-1:0] m_mbi_data,

    // Coefficients
    output wire                       m_coef_valid,
    input  wire                       m_coef_ready,
    output wire [`LV_COEF_BEAT_W-1:0] m_coef_data,
    output wire [      `LV_CAT_W-1:0] m_coef_cat,
    output wire [                3:0] m_coef_idx,
    output wire [                2:0] m_coef_beat,
    output wire                       m_coef_blk_last,
    output wire                       m_coef_mb_last,

    // Motion syntax
    output wire                      m_mvs_valid,
    input  wire                      m_mvs_ready,
    output wire [`LV_REC_WORD_W-1:0] m_mvs_data,
    output wire [               1:0] m_mvs_kind,
    output wire                      m_mvs_last,

    // Scaling lists
    output wire                      sl_wr_valid,
    output wire [               4:0] sl_wr_index,
    output wire [`LV_REC_WORD_W-1:0] sl_wr_data,
    output wire                      sl_flat,

    // Picture results
    output wire                    pic_done,
    output wire [`LV_MBADDR_W-1:0] decoded_count,
    output wire [`LV_MBADDR_W-1:0] concealed_count,
    output wire [`LV_ERRMAP_W-1:0] error_map,
    output wire [ `LV_FLAGS_W-1:0] error_flags,
    output wire [ `LV_MAX_DPB-1:0] ref_used,
    output wire                    axi_idle,
    output wire                    starved
);
    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    localparam WORD_W = `LV_REC_WORD_W;
    localparam ROW_W = 7;

    localparam MODE_IDLE = 3'd0;
    localparam MODE_PIC = 3'd1;
    localparam MODE_SLICE = 3'd2;
    localparam MODE_SKIP = 3'd3;
    localparam MODE_DISCARD = 3'd4;
    localparam MODE_END = 3'd5;

    localparam PHASE_HEADER = 2'd0;
    localparam PHASE_BODY = 2'd1;
    localparam PHASE_CONCEAL = 2'd2;

    // Job: type, half, address, x, y, slice, first, last, nz, words 0 to 2
    localparam JOB_W = 3 + 1 + 17 + 9 + 9 + 16 + 1 + 1 + 16 + 3 * WORD_W;

    // ------------------------------------------------------------------------
    // Ring prefetch
    // ------------------------------------------------------------------------
    wire                  beat_valid;
    wire                  beat_ready;
    wire [`LV_MEM_DW-1:0] beat_data;
    wire                  ring_error;
    wire                  ring_stop;
    wire                  ring_final_reg;
    wire                  start_go = s_start_valid && s_start_ready;

    lv_rec_ring u_ring (
        .clk           (clk),
        .rst_n         (rst_n),
        .start         (start_go),
        .start_pos     (s_start_pos),
        .stop          (ring_stop),
        .ring_base     (ring_base),
        .ring_size_log2(ring_size_log2),
        .ring_ack_pos  (ring_ack_pos),
        .ring_final    (ring_final),
        .ring_final_reg(ring_final_reg),
        .m_rec_arvalid (m_rec_arvalid),
        .m_rec_arready (m_rec_arready),
        .m_rec_araddr  (m_rec_araddr),
        .m_rec_arlen   (m_rec_arlen),
        .m_rec_arid    (m_rec_arid),
        .m_rec_rvalid  (m_rec_rvalid),
        .m_rec_rready  (m_rec_rready),
        .m_rec_rlast   (m_rec_rlast),
        .m_rec_rdata   (m_rec_rdata),
        .m_rec_rresp   (m_rec_rresp),
        .m_rec_rid     (m_rec_rid),
        .m_beat_valid  (beat_valid),
        .m_beat_ready  (beat_ready),
        .m_beat_data   (beat_data),
        .axi_idle      (axi_idle),
        .axi_error     (ring_error),
        .starved       (starved)
    );

    // ------------------------------------------------------------------------
    // Picture state
    // ------------------------------------------------------------------------
    reg  [          2:0] mode_reg;
    reg  [          1:0] phase_reg;
    reg  [`LV_TAG_W-1:0] tag_reg;
    reg  [`LV_MBX_W-1:0] width_reg;
    reg  [`LV_MBY_W-1:0] height_reg;
    reg  [         16:0] total_reg;
    reg                  conceal_copy_reg;
    reg  [`LV_POS_W-1:0] consumed_pos_reg;
    wire [         16:0] expected_reg;
    reg  [         16:0] mb_records_reg;
    reg                  record_error_reg;
    wire                 missing;
    wire [          1:0] slice_type;
    wire [          4:0] nref0;
    wire [          4:0] nref1;

    assign s_start_ready     = (mode_reg == MODE_IDLE);
    assign ring_consumed_pos = consumed_pos_reg;
    assign ring_stop         = ring_eop_seen;

    // ------------------------------------------------------------------------
    // Current word window of the beat
    // ------------------------------------------------------------------------
    reg [1:0] word_ptr_reg;
    wire [WORD_W-1:0] head_word = beat_data[WORD_W*word_ptr_reg+:WORD_W];
    wire [3:0] head_type = head_word[`LV_REC_TYPE];
    wire [8:0] head_len = head_word[`LV_REC_LEN];
    wire [8:0] head_span = (head_len == 9'd0) ? 9'd1 : head_len;
    // The words taken in a cycle are added to the consumed position in the
    // next, because their count comes late from the block walk. The position
    // therefore trails by one cycle, which only holds ring space a cycle
    // longer, and is exact when the end of picture is seen.
    reg [2:0] consumed_last_reg;
    // The low bits of the rounded end position are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`LV_POS_W-1:0] eop_sum = consumed_pos_reg + {26'd0, consumed_last_reg, 3'd0} + 32'd39;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`LV_POS_W-1:0] eop_end_pos = {eop_sum[31:5], 5'd0};

    // ------------------------------------------------------------------------
    // Record in progress
    // ------------------------------------------------------------------------
    reg [3:0] rec_type_reg;
    reg [8:0] rec_len_reg;
    reg [8:0] rec_index_reg;
    reg rec_store_reg;
    reg rec_ok_reg;
    reg rec_half_reg;
    reg [WORD_W-1:0] rec_header_reg;
    reg [8:0] next_block_reg;
    reg [15:0] nz_reg;

    // ------------------------------------------------------------------------
    // Body walk and checks
    // ------------------------------------------------------------------------
    wire body_end;
    wire [2:0] body_count;
    wire header_ok;
    wire [8:0] first_block;
    wire is_pcm;
    wire walk_ok;
    wire block_a_valid;
    wire block_b_valid;
    wire [`LV_BLK_ENTRY_W-1:0] block_a_entry;
    wire [`LV_BLK_ENTRY_W-1:0] block_b_entry;
    wire [8:0] walk_next;
    wire walk_split;
    wire [15:0] walk_nz;
    wire [WORD_W-1:0] word1_now;
    wire [WORD_W-1:0] word2_now;
    wire word1_ok_final;
    wire [127:0] list0;
    wire [127:0] list1;
    wire header_go;
    wire body_go;

    // The MB header under test is the new header word in the header phase.
    wire [WORD_W-1:0] check_header = (phase_reg == PHASE_HEADER) ? head_word : rec_header_reg;

    lv_rec_walk u_walk (
        .clk           (clk),
        .beat_data     (beat_data),
        .word_ptr      (word_ptr_reg),
        .rec_index     (rec_index_reg),
        .rec_len       (rec_len_reg),
        .next_block    (next_block_reg),
        .mb_record     ((rec_type_reg == `LV_REC_MB) && rec_store_reg),
        .header_go     (header_go),
        .body_go       (body_go),
        .check_header  (check_header),
        .slice_type    (slice_type),
        .nref0         (nref0),
        .nref1         (nref1),
        .body_end      (body_end),
        .body_count    (body_count),
        .header_ok     (header_ok),
        .first_block   (first_block),
        .is_pcm        (is_pcm),
        .walk_ok       (walk_ok),
        .walk_next     (walk_next),
        .walk_split    (walk_split),
        .walk_nz       (walk_nz),
        .block_a_valid (block_a_valid),
        .block_b_valid (block_b_valid),
        .block_a_entry (block_a_entry),
        .block_b_entry (block_b_entry),
        .word1_now     (word1_now),
        .word2_now     (word2_now),
        .word1_ok_final(word1_ok_final),
        .list0         (list0),
        .list1         (list1)
    );

    // Block list: every block of an MB record has an entry, at most
    // LV_BLK_LIST_MAX, and a longer list fails the record. The count and the
    // writes stop at the last entry, also for the rest of a failed record.
    reg [5:0] list_count_reg;
    wire list_room_a = (list_count_reg < `LV_BLK_LIST_MAX);
    wire list_room_b = (list_count_reg < `LV_BLK_LIST_MAX - 1);
    wire list_fits = block_b_valid ? list_room_b : (!block_a_valid || list_room_a);
    wire [5:0] list_count_next = list_count_reg + {5'd0, block_a_valid} + {5'd0, block_b_valid};
    wire walk_fits = walk_ok && list_fits;
    wire list_write = body_go && rec_store_reg && (rec_type_reg == `LV_REC_MB);
    wire list_write_a = list_write && block_a_valid && list_room_a;
    wire list_write_b = list_write && block_b_valid && list_room_b;

    // ------------------------------------------------------------------------
    // Slice and picture record checks
    // ------------------------------------------------------------------------
    wire mb_head_ok = header_ok && (head_word[`LV_MB_ADDR] == expected_reg) && (head_len <= 9'd256);

    // ------------------------------------------------------------------------
    // Record buffer: two halves of 256 words in four word banks
    // ------------------------------------------------------------------------
    reg [1:0] half_busy_reg;
    wire half_free = !half_busy_reg[0] || !half_busy_reg[1];
    wire half_pick = half_busy_reg[0];
    wire release_valid;
    wire release_half;

    wire [3:0] bank_rd_en;
    wire [4*ROW_W-1:0] bank_rd_row;
    wire [4*WORD_W-1:0] bank_rd_data;
    wire list_half;
    wire [4:0] list_ordinal;
    wire [`LV_BLK_ENTRY_W-1:0] list_entry;
    wire [`LV_BLK_ENTRY_W-1:0] list_next_entry;
    // The walk starts from the head copies below and needs no third entry.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`LV_BLK_ENTRY_W-1:0] list_third_entry;
    /* verilator lint_on UNUSEDSIGNAL */

    // First three list entries of each half, kept beside the list so a
    // walk can start with its block in hand. The entries are written a cycle
    // after the walk, as in the list, and a job can be taken in the cycle
    // they land, so the registered write is forwarded.
    reg head_write_a_reg;
    reg head_write_b_reg;
    reg [5:0] head_slot_reg;
    reg [`LV_BLK_ENTRY_W-1:0] head_entry_a_reg;
    reg [`LV_BLK_ENTRY_W-1:0] head_entry_b_reg;
    reg [`LV_BLK_ENTRY_W-1:0] head_copy_reg[0:7];
    wire [4:0] head_after = head_slot_reg[4:0] + 1'b1;
    wire [3*`LV_BLK_ENTRY_W-1:0] list_heads0;
    wire [3*`LV_BLK_ENTRY_W-1:0] list_heads1;

    always @(posedge clk) begin
        if (!rst_n) begin
            head_write_a_reg <= 1'b0;
            head_write_b_reg <= 1'b0;
        end else begin
            head_write_a_reg <= list_write_a;
            head_write_b_reg <= list_write_b;
        end
    end

    always @(posedge clk) begin
        head_slot_reg    <= {rec_half_reg, list_count_reg[4:0]};
        head_entry_a_reg <= block_a_entry;
        head_entry_b_reg <= block_b_entry;
        if (head_write_a_reg && (head_slot_reg[4:0] < 5'd3)) begin
            head_copy_reg[{head_slot_reg[5], head_slot_reg[1:0]}] <= head_entry_a_reg;
        end
        if (head_write_b_reg && (head_after < 5'd3)) begin
            head_copy_reg[{head_slot_reg[5], head_after[1:0]}] <= head_entry_b_reg;
        end
    end

    genvar head;
    generate
        for (head = 0; head < 3; head = head + 1) begin : g_head
            assign list_heads0[`LV_BLK_ENTRY_W*head+:`LV_BLK_ENTRY_W] =
                (head_write_a_reg && (head_slot_reg == head)) ? head_entry_a_reg :
                (head_write_b_reg && !head_slot_reg[5] && (head_after == head)) ?
                head_entry_b_reg : head_copy_reg[head];
            assign list_heads1[`LV_BLK_ENTRY_W*head+:`LV_BLK_ENTRY_W] =
                (head_write_a_reg && (head_slot_reg == 32 + head)) ? head_entry_a_reg :
                (head_write_b_reg && head_slot_reg[5] && (head_after == head)) ?
                head_entry_b_reg : head_copy_reg[4+head];
        end
    endgenerate

    lv_rec_buf u_buf (
        .clk               (clk),
        .rst_n             (rst_n),
        .write             (body_go && rec_store_reg),
        .write_index       (rec_index_reg),
        .write_count       (body_count),
        .write_half        (rec_half_reg),
        .beat_data         (beat_data),
        .word_ptr          (word_ptr_reg),
        .bank_rd_en        (bank_rd_en),
        .bank_rd_row       (bank_rd_row),
        .bank_rd_data      (bank_rd_data),
        .list_write_a      (list_write_a),
        .list_write_b      (list_write_b),
        .list_write_ordinal(list_count_reg[4:0]),
        .list_entry_a      (block_a_entry),
        .list_entry_b      (block_b_entry),
        .list_rd_half      (list_half),
        .list_rd_ordinal   (list_ordinal),
        .list_rd_entry     (list_entry),
        .list_rd_next      (list_next_entry),
        .list_rd_third     (list_third_entry)
    );

    // ------------------------------------------------------------------------
    // Picture, slice and list checks
    // ------------------------------------------------------------------------
    wire slice_head_ok;
    wire pic_head_ok;
    wire list_ok;

    // ------------------------------------------------------------------------
    // Jobs to the emitter
    // ------------------------------------------------------------------------
    wire job_push;
    wire [JOB_W-1:0] job_data;
    wire job_ready;
    wire run_end;

    // ------------------------------------------------------------------------
    // Step decision
    // ------------------------------------------------------------------------
    wire discard = (mode_reg == MODE_DISCARD);
    // A record stored before an abort is walked to its end but acts no
    // further, so that no job of it reaches the emitter after the flush.
    wire store_live = rec_store_reg && !discard;
    // After a read error record lengths are no longer trusted: every word is
    // taken alone until an end-of-picture record with the picture's tag.
    wire scan = ring_error;
    wire header_phase = (phase_reg == PHASE_HEADER) && beat_valid
        && (mode_reg != MODE_IDLE) && (mode_reg != MODE_END);
    // Without a checked picture record no slice of the picture is taken.
    reg pic_failed_reg;
    wire pic_open = (mode_reg != MODE_PIC) && !pic_failed_reg;
    wire head_stores = !discard && !scan && (((head_type == `LV_REC_PIC) && (mode_reg == MODE_PIC)
        && pic_head_ok) || ((head_type == `LV_REC_SLICE) && pic_open
        && slice_head_ok) || ((head_type == `LV_REC_MB) && (mode_reg == MODE_SLICE)
        && mb_head_ok));
    wire head_eop = (head_type == `LV_REC_EOP)
        && (!scan || ((head_len == 9'd1) && (head_word[`LV_EOP_TAG] == tag_reg)));
    wire [3:0] head_kind = ((head_type == `LV_REC_EOP) && !head_eop) ? 4'hF : head_type;

    // A header whose length lies outside the range of its type, or of a type
    // without a body, is taken as one word. Its length cannot be trusted to
    // find the next record and could pass the end of the picture.
    wire head_len_fits = ((head_type == `LV_REC_PIC) && (head_len == 9'd46))
        || ((head_type == `LV_REC_SLICE) && (head_len >= 9'd5) && (head_len <= 9'd37))
        || ((head_type == `LV_REC_MB) && (head_len >= 9'd3) && (head_len <= 9'd256));
    wire head_walk = head_len_fits && !scan;

    // Error records are checked a cycle after their header, from the held
    // header word, to keep the checks off the header paths. The expected MB
    // cannot move in the header cycle, and the concealment run that can use
    // the cover starts two cycles after the header at the earliest.
    reg err_slice_reg;
    reg err_skip_reg;
    wire [16:0] err_addr = rec_header_reg[`LV_ERR_MB_ADDR];
    wire err_one_word = (rec_header_reg[`LV_REC_LEN] == 9'd1);
    wire err_cover = (err_slice_reg || (err_skip_reg && !pic_failed_reg)) && err_one_word
        && (err_addr >= expected_reg) && (err_addr <= total_reg);

    // The first record after a covering error record, pad words aside,
    // closes its cover unless it is a checked slice record, a covering error
    // record or an end-of-picture word. Each close is found a cycle late from
    // the registers of the record, to keep it off the header and walk paths.
    // A concealment run starting then cannot tell, because an open and a
    // closed cover treat its first MB alike.
    reg header_taken_reg;
    reg body_phase_reg;
    reg end_mode_reg;
    wire end_entered = (mode_reg == MODE_END) && !end_mode_reg;
    wire other_taken = header_taken_reg && (rec_header_reg != {WORD_W{1'b0}})
        && (rec_type_reg != `LV_REC_ERR) && !((rec_type_reg == `LV_REC_SLICE) && rec_store_reg)
        && (mode_reg != MODE_END);
    // A checked slice record always moves on to its concealment run
    wire slice_failed = body_phase_reg && (phase_reg == PHASE_HEADER)
        && (rec_type_reg == `LV_REC_SLICE) && rec_store_reg && (mode_reg == MODE_SKIP);
    wire lost_closed = end_entered && !header_taken_reg;
    wire cover_close = other_taken || slice_failed || lost_closed
        || ((err_slice_reg || err_skip_reg) && !err_cover);

    // A read error can zero the end-of-picture record. A word that looks like
    // the next picture's record, 32-byte aligned with another tag, then ends
    // this picture without being consumed.
    // With the ED finished and every acknowledged word taken, no record of
    // the picture can follow, so the walk ends there as well.
    wire exhausted = ring_final_reg && starved && (mode_reg != MODE_IDLE) && (mode_reg != MODE_END)
        && (discard || (ring_error && (mode_reg != MODE_PIC) && (phase_reg == PHASE_HEADER)));
    wire lost_end_seen = (header_phase && ring_error && (head_type == `LV_REC_PIC)
        && (head_len == 9'd46) && (word_ptr_reg == 2'd0) && (head_word[3:0] == 4'd0)
        && (mode_reg != MODE_PIC) && (head_word[`LV_PIC_TAG] != tag_reg)) || exhausted;
    wire lost_end = lost_end_seen && (discard || job_ready);

    // The end of picture needs a job slot for the concealment that follows.
    assign header_go = header_phase && !lost_end_seen && (!head_stores || half_free)
        && (!head_eop || job_ready);

    wire body_phase = (phase_reg == PHASE_BODY) && beat_valid;
    wire body_final = body_end && !walk_split;
    wire body_needs_job = body_final && store_live && (rec_type_reg != `LV_REC_SLICE);
    assign body_go = body_phase && (!body_needs_job || job_ready);

    wire [2:0] consumed = header_go ? 3'd1 : (body_go ? body_count : 3'd0);
    wire [2:0] word_next = {1'b0, word_ptr_reg} + consumed;
    assign beat_ready = word_next[2];

    // After a read error the rest of the picture is concealed, from the
    // record in progress on.
    wire rec_good = rec_ok_reg && !ring_error;
    wire slice_final_ok = rec_good && list_ok;
    wire       mb_final_ok = rec_good && walk_fits && word1_ok_final
        && (is_pcm || (walk_next == rec_len_reg));

    // Picture, slice and list checks
    wire slice_take = body_go && body_final && store_live && (rec_type_reg == `LV_REC_SLICE)
        && slice_final_ok;

    lv_rec_hdr u_hdr (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (start_go),
        .pic_take     (header_go && (head_type == `LV_REC_PIC) && head_stores),
        .dpb_take     (body_go && (rec_type_reg == `LV_REC_PIC) && store_live),
        .slice_take   (slice_take),
        .head_word    (head_word),
        .head_len     (head_len),
        .expected     (expected_reg),
        .total        (total_reg),
        .ring_error   (ring_error),
        .tag          (tag_reg),
        .width        (width_reg),
        .height       (height_reg),
        .slice_header (rec_header_reg),
        .list0        (list0),
        .list1        (list1),
        .beat_data    (beat_data),
        .word_ptr     (word_ptr_reg),
        .rec_index    (rec_index_reg),
        .body_count   (body_count),
        .slice_head_ok(slice_head_ok),
        .pic_head_ok  (pic_head_ok),
        .list_ok      (list_ok),
        .slice_type   (slice_type),
        .nref0        (nref0),
        .nref1        (nref1),
        .ref_used     (ref_used)
    );

    // ------------------------------------------------------------------------
    // Jobs, concealment runs and MB position
    // ------------------------------------------------------------------------
    wire body_job = body_go && body_final && store_live;

    lv_rec_job #(
        .JOB_W(JOB_W)
    ) u_job (
        .clk            (clk),
        .rst_n          (rst_n),
        .start          (start_go),
        .start_width    (s_start_width_mbs),
        .total          (total_reg),
        .conceal_phase  (phase_reg == PHASE_CONCEAL),
        .body_job       (body_job),
        .rec_type       (rec_type_reg),
        .rec_good       (rec_good),
        .mb_ok          (mb_final_ok),
        .rec_half       (rec_half_reg),
        .rec_header     (rec_header_reg),
        .nz             (nz_reg | walk_nz),
        .word1          (word1_now),
        .word2          (word2_now),
        .eop_target     (((lost_end && !discard) || (header_go && head_eop && !discard))),
        .slice_target   (body_job && (rec_type_reg == `LV_REC_SLICE) && slice_final_ok),
        .slice_first_mb (rec_header_reg[`LV_SLC_FIRST_MB]),
        .err_cover      (err_cover),
        .err_addr       (err_addr),
        .cover_close    (cover_close),
        .job_push       (job_push),
        .job_data       (job_data),
        .job_ready      (job_ready),
        .run_end        (run_end),
        .expected       (expected_reg),
        .missing        (missing),
        .decoded_count  (decoded_count),
        .concealed_count(concealed_count),
        .error_map      (error_map)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            mode_reg         <= MODE_IDLE;
            phase_reg        <= PHASE_HEADER;
            word_ptr_reg     <= 2'd0;
            half_busy_reg    <= 2'b00;
            ring_eop_seen    <= 1'b0;
            record_error_reg <= 1'b0;
            pic_failed_reg   <= 1'b0;
            err_slice_reg    <= 1'b0;
            err_skip_reg     <= 1'b0;
            header_taken_reg <= 1'b0;
            body_phase_reg   <= 1'b0;
            end_mode_reg     <= 1'b0;
        end else begin
            ring_eop_seen <= 1'b0;
            if (start_go) begin
                mode_reg         <= MODE_PIC;
                phase_reg        <= PHASE_HEADER;
                word_ptr_reg     <= 2'd0;
                record_error_reg <= 1'b0;
                pic_failed_reg   <= 1'b0;
                half_busy_reg    <= 2'b00;
            end else begin
                // An abort walks the rest of the records to the end of
                // picture without output.
                if (abort_request && (mode_reg != MODE_IDLE) && (mode_reg != MODE_DISCARD)) begin
                    mode_reg <= (mode_reg == MODE_END) ? MODE_IDLE : MODE_DISCARD;
                    if (phase_reg == PHASE_CONCEAL) begin
                        phase_reg <= PHASE_HEADER;
                    end
                end
                if (beat_valid && beat_ready) begin
                    word_ptr_reg <= 2'd0;
                end else begin
                    word_ptr_reg <= word_next[1:0];
                end
                if (lost_end) begin
                    record_error_reg <= 1'b1;
                    ring_eop_seen    <= 1'b1;
                    mode_reg         <= discard ? MODE_IDLE : MODE_END;
                    phase_reg        <= discard ? PHASE_HEADER : PHASE_CONCEAL;
                end

                // Header word
                if (header_go) begin
                    if (discard) begin
                        if (head_eop) begin
                            mode_reg      <= MODE_IDLE;
                            ring_eop_seen <= 1'b1;
                        end else if (head_walk) begin
                            phase_reg <= PHASE_BODY;
                        end
                    end else begin
                        if ((mode_reg == MODE_PIC) && !head_stores) begin
                            pic_failed_reg <= 1'b1;
                        end
                        case (head_kind)
                            `LV_REC_PIC, `LV_REC_SLICE, `LV_REC_MB: begin
                                if (head_walk) begin
                                    phase_reg <= PHASE_BODY;
                                end
                                if (!head_stores) begin
                                    mode_reg         <= MODE_SKIP;
                                    record_error_reg <= 1'b1;
                                end
                            end
                            `LV_REC_ERR: begin
                                if (mode_reg == MODE_PIC) begin
                                    record_error_reg <= 1'b1;
                                end
                                mode_reg <= MODE_SKIP;
                            end
                            // An end-of-picture word that fails its checks
                            // still ends the picture, because the walk must
                            // end and the words after it need not be records.
                            `LV_REC_EOP: begin
                                if ((head_word[`LV_EOP_TAG] != tag_reg) || (head_len != 9'd1)
                                        || (mode_reg == MODE_PIC)
                                        || (head_word[`LV_EOP_MB_COUNT] != mb_records_reg)) begin
                                    record_error_reg <= 1'b1;
                                end
                                mode_reg      <= MODE_END;
                                phase_reg     <= PHASE_CONCEAL;
                                ring_eop_seen <= 1'b1;
                            end
                            default: begin
                                record_error_reg <= 1'b1;
                                mode_reg         <= MODE_SKIP;
                                if (head_walk) begin
                                    phase_reg <= PHASE_BODY;
                                end
                            end
                        endcase
                        if (head_stores) begin
                            half_busy_reg[half_pick] <= 1'b1;
                        end
                    end
                end

                // Error record check. The entropy decoder also writes an
                // error record alone in place of a slice whose header failed,
                // so a one-word error record between slices covers as one
                // that ends a slice.
                err_slice_reg <= header_go && !discard && (head_kind == `LV_REC_ERR)
                    && (mode_reg == MODE_SLICE);
                err_skip_reg <= header_go && !discard && (head_kind == `LV_REC_ERR)
                    && (mode_reg == MODE_SKIP);
                if ((err_slice_reg && !err_cover) || (err_skip_reg && !err_one_word)) begin
                    record_error_reg <= 1'b1;
                end

                // Cover ends
                header_taken_reg <= header_go && !discard;
                body_phase_reg   <= (phase_reg == PHASE_BODY);
                end_mode_reg     <= (mode_reg == MODE_END);

                // Record body
                if (body_go && body_final) begin
                    phase_reg <= PHASE_HEADER;
                    if (store_live) begin
                        case (rec_type_reg)
                            `LV_REC_PIC: begin
                                mode_reg <= MODE_SKIP;
                                if (!rec_good) begin
                                    pic_failed_reg              <= 1'b1;
                                    record_error_reg            <= 1'b1;
                                    half_busy_reg[rec_half_reg] <= 1'b0;
                                end
                            end
                            `LV_REC_SLICE: begin
                                if (slice_final_ok) begin
                                    phase_reg <= PHASE_CONCEAL;
                                    mode_reg  <= MODE_SLICE;
                                end else begin
                                    record_error_reg            <= 1'b1;
                                    mode_reg                    <= MODE_SKIP;
                                    half_busy_reg[rec_half_reg] <= 1'b0;
                                end
                            end
                            default: begin
                                if (!mb_final_ok) begin
                                    record_error_reg            <= 1'b1;
                                    mode_reg                    <= MODE_SKIP;
                                    half_busy_reg[rec_half_reg] <= 1'b0;
                                end
                            end
                        endcase
                    end
                end

                // Concealment run and its follow-up job
                if (run_end) begin
                    phase_reg <= PHASE_HEADER;
                end
                if (pic_done && (mode_reg == MODE_END)) begin
                    mode_reg <= MODE_IDLE;
                end

                if (release_valid) begin
                    half_busy_reg[release_half] <= 1'b0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Record and picture registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            tag_reg           <= {`LV_TAG_W{1'b0}};
            width_reg         <= {`LV_MBX_W{1'b0}};
            height_reg        <= {`LV_MBY_W{1'b0}};
            total_reg         <= 17'd0;
            conceal_copy_reg  <= 1'b0;
            consumed_pos_reg  <= {`LV_POS_W{1'b0}};
            consumed_last_reg <= 3'd0;
            mb_records_reg    <= 17'd0;
            list_count_reg    <= 6'd0;
        end else if (start_go) begin
            tag_reg           <= s_start_tag;
            width_reg         <= s_start_width_mbs;
            height_reg        <= s_start_height_mbs;
            conceal_copy_reg  <= s_start_conceal_copy;
            consumed_pos_reg  <= s_start_pos;
            consumed_last_reg <= 3'd0;
            mb_records_reg    <= 17'd0;
        end else begin
            total_reg <= width_reg * height_reg;
            // The pad words after the end of picture are consumed with it, so
            // the next picture starts on a 32-byte boundary.
            if (header_go && head_eop) begin
                consumed_pos_reg  <= eop_end_pos;
                consumed_last_reg <= 3'd0;
            end else begin
                consumed_pos_reg  <= consumed_pos_reg + {26'd0, consumed_last_reg, 3'd0};
                consumed_last_reg <= consumed;
            end

            if (header_go) begin
                rec_type_reg   <= head_type;
                rec_len_reg    <= head_span;
                rec_index_reg  <= 9'd1;
                rec_store_reg  <= head_stores;
                rec_ok_reg     <= 1'b1;
                rec_half_reg   <= half_pick;
                rec_header_reg <= head_word;
                next_block_reg <= first_block;
                nz_reg         <= 16'd0;
                list_count_reg <= 6'd0;
                if (head_type == `LV_REC_MB) begin
                    mb_records_reg <= mb_records_reg + 1'b1;
                end
            end

            if (body_go) begin
                rec_index_reg  <= rec_index_reg + {6'd0, body_count};
                next_block_reg <= walk_next;
                nz_reg         <= nz_reg | walk_nz;
                if (list_fits) begin
                    list_count_reg <= list_count_next;
                end
                if (!walk_fits) begin
                    rec_ok_reg <= 1'b0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Emitter
    // ------------------------------------------------------------------------
    lv_rec_emit u_emit (
        .clk            (clk),
        .rst_n          (rst_n && !flush),
        .conceal_copy   (conceal_copy_reg),
        .s_job_valid    (job_push),
        .s_job_ready    (job_ready),
        .s_job_data     (job_data),
        .bank_rd_en     (bank_rd_en),
        .bank_rd_row    (bank_rd_row),
        .bank_rd_data   (bank_rd_data),
        .list_half      (list_half),
        .list_ordinal   (list_ordinal),
        .list_entry     (list_entry),
        .list_next_entry(list_next_entry),
        .list_heads0    (list_heads0),
        .list_heads1    (list_heads1),
        .release_valid  (release_valid),
        .release_half   (release_half),
        .pic_done       (pic_done),
        .m_mbi_valid    (m_mbi_valid),
        .m_mbi_ready    (m_mbi_ready),
        .m_mbi_data     (m_mbi_data),
        .m_coef_valid   (m_coef_valid),
        .m_coef_ready   (m_coef_ready),
        .m_coef_data    (m_coef_data),
        .m_coef_cat     (m_coef_cat),
        .m_coef_idx     (m_coef_idx),
        .m_coef_beat    (m_coef_beat),
        .m_coef_blk_last(m_coef_blk_last),
        .m_coef_mb_last (m_coef_mb_last),
        .m_mvs_valid    (m_mvs_valid),
        .m_mvs_ready    (m_mvs_ready),
        .m_mvs_data     (m_mvs_data),
        .m_mvs_kind     (m_mvs_kind),
        .m_mvs_last     (m_mvs_last),
        .sl_wr_valid    (sl_wr_valid),
        .sl_wr_index    (sl_wr_index),
        .sl_wr_data     (sl_wr_data),
        .sl_flat        (sl_flat)
    );

    // ------------------------------------------------------------------------
    // Flags
    // ------------------------------------------------------------------------
    reg [`LV_FLAGS_W-1:0] flags;
    always @(*) begin
        flags                      = {`LV_FLAGS_W{1'b0}};
        flags[`LV_ERRF_RECORD]     = record_error_reg;
        flags[`LV_ERRF_MISSING_MB] = missing;
        flags[`LV_ERRF_AXI]        = ring_error;
    end
    assign error_flags = flags;

endmodule

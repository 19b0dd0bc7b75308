// ============================================================================
// lv_l2_chk.sv : bound checker of the L2 ports
// ============================================================================
`include "lv_defs.vh"

module lv_l2_chk #(
    parameter NP = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [              NP-1:0] s_arvalid,
    input wire [              NP-1:0] s_arready,
    input wire [   NP*`LV_ADDR_W-1:0] s_araddr,
    input wire [NP*`LV_MEM_LEN_W-1:0] s_arlen,
    input wire [NP*`LV_MEM_LID_W-1:0] s_arid,
    input wire [              NP-1:0] s_rvalid,
    input wire [              NP-1:0] s_rready,
    input wire [              NP-1:0] s_rlast,
    input wire [   NP*`LV_MEM_DW-1:0] s_rdata,
    input wire [   NP*`LV_RESP_W-1:0] s_rresp,
    input wire [NP*`LV_MEM_LID_W-1:0] s_rid,

    input wire [NP-1:0] rws_block,

    input wire                  l2_inval_valid,
    input wire                  l2_inval_ready,
    input wire [`LV_ADDR_W-1:0] l2_inval_base,
    input wire [          15:0] l2_inval_pages,

    input wire                     m_arvalid,
    input wire                     m_arready,
    input wire [   `LV_ADDR_W-1:0] m_araddr,
    input wire [`LV_MEM_LEN_W-1:0] m_arlen,
    input wire [`LV_MEM_LID_W-1:0] m_arid,
    input wire                     m_rvalid,
    input wire                     m_rready,
    input wire                     m_rlast,
    input wire [`LV_MEM_LID_W-1:0] m_rid
);

    // A read leaves its port queue when its last sector read is requested.
    // Its beats then wait in the read register, the bank's RAM command and
    // read stages and the six-beat output FIFO, which hold six beats at most.
    localparam int PORT_QUEUE = 32;
    localparam int PORT_OUTSTANDING = PORT_QUEUE + 6;
    localparam int FILLS = 48;
    localparam int FILL_ID = 0;
    // Reads in the port queues, plus the fills, bound the fabric reads
    localparam int FABRIC_READS = FILLS + NP * PORT_QUEUE;
    // A read waits at most for the fills ahead of it; far beyond any memory
    // latency of the testbenches, so only a lost read reaches it.
    localparam int STUCK_CYCLES = 200000;

    // ------------------------------------------------------------------------
    // Engine ports: stable requests and responses, in-order data, one
    // response beat for each requested beat, and at most a queue of reads
    // ------------------------------------------------------------------------
    typedef struct {
        logic [`LV_MEM_LID_W-1:0] id;
        int                       beats;
        longint                   since;
    } read_t;

    longint cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_port
            wire [   `LV_ADDR_W-1:0] araddr = s_araddr[p*`LV_ADDR_W+:`LV_ADDR_W];
            wire [`LV_MEM_LEN_W-1:0] arlen = s_arlen[p*`LV_MEM_LEN_W+:`LV_MEM_LEN_W];
            wire [`LV_MEM_LID_W-1:0] arid = s_arid[p*`LV_MEM_LID_W+:`LV_MEM_LID_W];
            wire [   `LV_MEM_DW-1:0] rdata = s_rdata[p*`LV_MEM_DW+:`LV_MEM_DW];
            wire [   `LV_RESP_W-1:0] rresp = s_rresp[p*`LV_RESP_W+:`LV_RESP_W];
            wire [`LV_MEM_LID_W-1:0] rid = s_rid[p*`LV_MEM_LID_W+:`LV_MEM_LID_W];

            read_t reads[$];
            int    beat = 0;
            bit    stray = 1'b0;
            bit    wrong_id = 1'b0;
            bit    wrong_last = 1'b0;
            bit    too_many = 1'b0;
            bit    stuck = 1'b0;
            int    most = 0;

            final $display("l2 checker: port %0d held %0d reads at most", p, most);

            always @(posedge clk) begin
                stray <= 1'b0;
                wrong_id <= 1'b0;
                wrong_last <= 1'b0;
                too_many <= 1'b0;
                stuck <= 1'b0;
                if (!rst_n) begin
                    reads.delete();
                    beat = 0;
                end else begin
                    if (s_rvalid[p] && s_rready[p]) begin
                        if (reads.size() == 0) stray <= 1'b1;
                        else begin
                            if (rid != reads[0].id) wrong_id <= 1'b1;
                            if (s_rlast[p] != (beat == reads[0].beats - 1)) wrong_last <= 1'b1;
                            beat++;
                            if (beat == reads[0].beats) begin
                                void'(reads.pop_front());
                                beat = 0;
                            end
                        end
                    end
                    if (s_arvalid[p] && s_arready[p]) begin
                        read_t read;
                        read.id = arid;
                        read.beats = int'(arlen) + 1;
                        read.since = cycles;
                        reads.push_back(read);
                    end
                    too_many <= reads.size() > PORT_OUTSTANDING;
                    if (reads.size() > most) most = reads.size();
                    stuck <= reads.size() != 0 && cycles - reads[0].since >= STUCK_CYCLES;
                end
            end

            // Requests held until accepted
            logic                     ar_held = 1'b0;
            logic [   `LV_ADDR_W-1:0] held_addr;
            logic [`LV_MEM_LEN_W-1:0] held_len;
            logic [`LV_MEM_LID_W-1:0] held_arid;
            bit                       ar_moved = 1'b0;

            always @(posedge clk) begin
                ar_moved <= 1'b0;
                if (!rst_n) begin
                    ar_held <= 1'b0;
                end else begin
                    if (ar_held && !(s_arvalid[p] && araddr == held_addr && arlen == held_len &&
                                     arid == held_arid))
                        ar_moved <= 1'b1;
                    ar_held <= s_arvalid[p] && !s_arready[p];
                end
                held_addr <= araddr;
                held_len  <= arlen;
                held_arid <= arid;
            end

            a_ar_hold :
            assert property (@(posedge clk) disable iff (!rst_n) !ar_moved);

            // Sectors of one 256-byte block
            a_ar_block :
            assert property (@(posedge clk) disable iff (!rst_n)
                s_arvalid[p] |->
                    araddr[4:0] == 5'd0 && {1'b0, araddr[7:5]} + {1'b0, arlen} <= 4'd7);

            // Responses held under backpressure. Both hold checks compare with
            // a copy taken in a clocked block: with $stable the coverage
            // simulator failed them on beats that were held.
            logic                     held = 1'b0;
            logic                     held_last;
            logic [   `LV_MEM_DW-1:0] held_data;
            logic [   `LV_RESP_W-1:0] held_resp;
            logic [`LV_MEM_LID_W-1:0] held_id;
            bit                       moved = 1'b0;

            always @(posedge clk) begin
                moved <= 1'b0;
                if (!rst_n) begin
                    held <= 1'b0;
                end else begin
                    if (held && !(s_rvalid[p] && rdata == held_data && rresp == held_resp &&
                                  rid == held_id && s_rlast[p] == held_last))
                        moved <= 1'b1;
                    held <= s_rvalid[p] && !s_rready[p];
                end
                held_data <= rdata;
                held_resp <= rresp;
                held_id   <= rid;
                held_last <= s_rlast[p];
            end

            a_r_hold :
            assert property (@(posedge clk) disable iff (!rst_n) !moved);

            // Nothing returned that was not asked for, in acceptance order
            a_r_requested :
            assert property (@(posedge clk) disable iff (!rst_n) !stray);
            a_r_order :
            assert property (@(posedge clk) disable iff (!rst_n) !wrong_id);
            a_r_last :
            assert property (@(posedge clk) disable iff (!rst_n) !wrong_last);

            // At most a queue of reads outstanding
            a_outstanding :
            assert property (@(posedge clk) disable iff (!rst_n) !too_many);

            // Nothing lost: the oldest read is answered in bounded time
            a_answered :
            assert property (@(posedge clk) disable iff (!rst_n) !stuck);

            // A port held by RWS accepts no read
            a_rws_held :
            assert property (@(posedge clk) disable iff (!rst_n)
                rws_block[p] |-> !(s_arvalid[p] && s_arready[p]));

            // Quiet in reset
            a_reset :
            assert property (@(posedge clk) !rst_n |-> !s_rvalid[p]);
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Fabric port
    // ------------------------------------------------------------------------
    read_t fabric[1 << `LV_MEM_LID_W][$];
    int    fabric_beat[1 << `LV_MEM_LID_W];
    int    fabric_count = 0;
    int    fill_count = 0;
    bit    fabric_stray = 1'b0;
    bit    fabric_wrong_last = 1'b0;
    bit    fills_over = 1'b0;
    bit    fabric_over = 1'b0;

    always @(posedge clk) begin
        fabric_stray <= 1'b0;
        fabric_wrong_last <= 1'b0;
        fills_over <= 1'b0;
        fabric_over <= 1'b0;
        if (!rst_n) begin
            for (int i = 0; i < 1 << `LV_MEM_LID_W; i++) begin
                fabric[i].delete();
                fabric_beat[i] = 0;
            end
            fabric_count = 0;
            fill_count   = 0;
        end else begin
            if (m_rvalid && m_rready) begin
                if (fabric[m_rid].size() == 0) fabric_stray <= 1'b1;
                else begin
                    if (m_rlast != (fabric_beat[m_rid] == fabric[m_rid][0].beats - 1))
                        fabric_wrong_last <= 1'b1;
                    fabric_beat[m_rid]++;
                    if (fabric_beat[m_rid] == fabric[m_rid][0].beats) begin
                        void'(fabric[m_rid].pop_front());
                        fabric_beat[m_rid] = 0;
                        fabric_count--;
                        if (m_rid == FILL_ID) fill_count--;
                    end
                end
            end
            if (m_arvalid && m_arready) begin
                read_t read;
                read.id = m_arid;
                read.beats = int'(m_arlen) + 1;
                read.since = cycles;
                fabric[m_arid].push_back(read);
                fabric_count++;
                if (m_arid == FILL_ID) fill_count++;
            end
            fills_over  <= fill_count > FILLS;
            fabric_over <= fabric_count > FABRIC_READS;
        end
    end

    a_m_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_arvalid && !m_arready |=>
            m_arvalid && $stable(
        m_araddr
    ) && $stable(
        m_arlen
    ) && $stable(
        m_arid
    ));

    a_m_ar_block :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_arvalid |-> m_araddr[4:0] == 5'd0 && {1'b0, m_araddr[7:5]} + {1'b0, m_arlen} <= 4'd7);

    a_m_r_requested :
    assert property (@(posedge clk) disable iff (!rst_n) !fabric_stray);
    a_m_r_last :
    assert property (@(posedge clk) disable iff (!rst_n) !fabric_wrong_last);

    // Fills in flight bounded by the miss entries, all reads by the queues
    a_m_fills :
    assert property (@(posedge clk) disable iff (!rst_n) !fills_over);
    a_m_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) !fabric_over);

    a_m_reset :
    assert property (@(posedge clk) !rst_n |-> !m_arvalid);

    // ------------------------------------------------------------------------
    // Invalidation handshake
    // ------------------------------------------------------------------------
    a_inval_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        l2_inval_valid && !l2_inval_ready |=>
            l2_inval_valid && $stable(
        l2_inval_base
    ) && $stable(
        l2_inval_pages
    ));

    a_inval_ready :
    assert property (@(posedge clk) disable iff (!rst_n) l2_inval_ready |-> l2_inval_valid);

    a_inval_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) l2_inval_ready |=> !l2_inval_ready);

endmodule

bind lv_l2 lv_l2_chk #(
    .NP(NP)
) u_lv_l2_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_arvalid     (s_arvalid),
    .s_arready     (s_arready),
    .s_araddr      (s_araddr),
    .s_arlen       (s_arlen),
    .s_arid        (s_arid),
    .s_rvalid      (s_rvalid),
    .s_rready      (s_rready),
    .s_rlast       (s_rlast),
    .s_rdata       (s_rdata),
    .s_rresp       (s_rresp),
    .s_rid         (s_rid),
    .rws_block     (rws_block),
    .l2_inval_valid(l2_inval_valid),
    .l2_inval_ready(l2_inval_ready),
    .l2_inval_base (l2_inval_base),
    .l2_inval_pages(l2_inval_pages),
    .m_arvalid     (m_arvalid),
    .m_arready     (m_arready),
    .m_araddr      (m_araddr),
    .m_arlen       (m_arlen),
    .m_arid        (m_arid),
    .m_rvalid      (m_rvalid),
    .m_rready      (m_rready),
    .m_rlast       (m_rlast),
    .m_rid         (m_rid)
);

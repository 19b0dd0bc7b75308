// ============================================================================
// lv_ref_merge.v : engine reference reads onto the L2 requester
// ============================================================================
`include "lv_defs.vh"

module lv_ref_merge #(
    parameter NUM_RE = 2,
    parameter DEPTH  = 64
) (
    input wire clk,
    input wire rst_n,

    // Engine reference read ports
    input  wire [              NUM_RE-1:0] s_arvalid,
    output wire [              NUM_RE-1:0] s_arready,
    input  wire [   NUM_RE*`LV_ADDR_W-1:0] s_araddr,
    input  wire [NUM_RE*`LV_MEM_LEN_W-1:0] s_arlen,
    input  wire [NUM_RE*`LV_MEM_LID_W-1:0] s_arid,
    output wire [              NUM_RE-1:0] s_rvalid,
    input  wire [              NUM_RE-1:0] s_rready,
    output wire                            s_rlast,
    output wire [          `LV_MEM_DW-1:0] s_rdata,
    output wire [          `LV_RESP_W-1:0] s_rresp,
    output wire [       `LV_MEM_LID_W-1:0] s_rid,

    // Merged read port
    output wire                     m_arvalid,
    input  wire                     m_arready,
    output wire [   `LV_ADDR_W-1:0] m_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_arid,
    input  wire                     m_rvalid,
    output wire                     m_rready,
    input  wire                     m_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_rdata,
    input  wire [   `LV_RESP_W-1:0] m_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_rid
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    localparam ADDR_W = `LV_ADDR_W;
    localparam LEN_W = `LV_MEM_LEN_W;
    localparam LID_W = `LV_MEM_LID_W;
    localparam CNT_W = (DEPTH <= 2) ? 2 : $clog2(DEPTH) + 1;

    integer              k;

    // ------------------------------------------------------------------------
    // Address arbitration
    // ------------------------------------------------------------------------
    // Each engine gets one merged ID, so its bursts return in issue order and
    // the engine's own local IDs are replayed from a FIFO.
    wire    [NUM_RE-1:0] lid_room;
    wire    [NUM_RE-1:0] arb_grant;
    wire                 arb_valid;
    reg                  arb_index;
    reg                  hold_reg;
    reg                  hold_index_reg;

    always @(*) begin
        arb_index = 1'b0;
        for (k = 0; k < NUM_RE; k = k + 1) begin
            if (arb_grant[k]) begin
                arb_index = k[0];
            end
        end
    end

    // A presented address stays with its engine until it is taken
    wire grant_index = hold_reg ? hold_index_reg : arb_index;
    wire grant_valid = hold_reg || arb_valid;
    wire [NUM_RE-1:0] grant = hold_reg ? ({{(NUM_RE - 1) {1'b0}}, 1'b1} << hold_index_reg) :
        arb_grant;

    always @(posedge clk) begin
        if (!rst_n) begin
            hold_reg       <= 1'b0;
            hold_index_reg <= 1'b0;
        end else begin
            hold_reg       <= grant_valid && !m_arready;
            hold_index_reg <= grant_index;
        end
    end

    // While an address is held only its engine requests, so the pointer
    // moves past the engine whose address is taken, held or not.
    wire [NUM_RE-1:0] arb_request = hold_reg ?
        ({{(NUM_RE - 1) {1'b0}}, 1'b1} << hold_index_reg) : (s_arvalid & lid_room);

    lv_rr_arb #(
        .N(NUM_RE)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (arb_request),
        .advance    (m_arready),
        .grant      (arb_grant),
        .grant_valid(arb_valid)
    );

    assign m_arvalid = grant_valid;
    assign m_araddr  = s_araddr[grant_index*ADDR_W+:ADDR_W];
    assign m_arlen   = s_arlen[grant_index*LEN_W+:LEN_W];
    assign m_arid    = {grant_index, {(LID_W - 1) {1'b0}}};
    assign s_arready = grant & {NUM_RE{m_arready}};

    // ------------------------------------------------------------------------
    // Local IDs in issue order, and read data routing
    // ------------------------------------------------------------------------
    wire              r_engine = m_rid[LID_W-1];
    wire [NUM_RE-1:0] lid_valid;
    wire [ LID_W-1:0] lid_head                  [0:NUM_RE-1];

    genvar g;
    generate
        for (g = 0; g < NUM_RE; g = g + 1) begin : g_lid
            wire [CNT_W-1:0] count;

            lv_fifo #(
                .WIDTH(LID_W),
                .DEPTH(DEPTH)
            ) u_lid_fifo (
                .clk    (clk),
                .rst_n  (rst_n),
                .s_valid(s_arvalid[g] && s_arready[g]),
                .s_ready(lid_room[g]),
                .s_data (s_arid[g*LID_W+:LID_W]),
                .m_valid(lid_valid[g]),
                .m_ready(s_rvalid[g] && s_rready[g] && m_rlast),
                .m_data (lid_head[g]),
                .count  (count)
            );

            assign s_rvalid[g] = m_rvalid && (r_engine == g[0]);

            wire unused_count = &{1'b0, count, lid_valid[g]};
        end
    endgenerate

    assign m_rready = s_rready[r_engine];
    assign s_rid    = lid_head[r_engine];
    assign s_rlast  = m_rlast;
    assign s_rdata  = m_rdata;
    assign s_rresp  = m_rresp;

    wire unused_rid = &{1'b0, m_rid[LID_W-2:0]};

endmodule

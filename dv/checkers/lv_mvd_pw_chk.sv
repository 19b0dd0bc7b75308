// ============================================================================
// lv_mvd_pw_chk.sv : bound checker of the MV unit's weight FIFO
// ============================================================================
`include "lv_defs.vh"

module lv_mvd_pw_chk #(
    parameter PW_DEPTH = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire                compute_go,
    input wire                pw_in_valid,
    input wire                pw_in_ready,
    input wire [         3:0] pw_count,
    input wire [         2:0] pw_pending,
    input wire                m_pw_valid,
    input wire                m_pw_ready,
    input wire [`LV_PW_W-1:0] m_pw_data
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle. The weight pipe is four cycles long.
    reg       rst_seen_reg;
    reg [2:0] age_reg;
    wire      active = rst_n && rst_seen_reg;
    wire      settled = active && (age_reg == 3'd4);

    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
        if (!rst_n) begin
            age_reg <= 3'd0;
        end else if (age_reg != 3'd4) begin
            age_reg <= age_reg + 3'd1;
        end
    end

    // Pushes are never refused: a partition waits for room before it starts
    a_push_room: assert property (@(posedge clk) disable iff (!active)
        pw_in_valid |-> pw_in_ready);

    // Entries in the FIFO and in the weight pipe stay within the depth
    a_depth: assert property (@(posedge clk) disable iff (!active)
        ({1'b0, pw_count} + {2'd0, pw_pending}) <= PW_DEPTH);

    // Exactly one weight entry per computed partition, four cycles later
    a_push_follows: assert property (@(posedge clk) disable iff (!active)
        compute_go |-> ##4 pw_in_valid);
    a_push_caused: assert property (@(posedge clk) disable iff (!settled)
        pw_in_valid |-> $past(compute_go, 4));

    // Output handshake
    a_out_hold: assert property (@(posedge clk) disable iff (!active)
        (m_pw_valid && !m_pw_ready) |=> (m_pw_valid && $stable(m_pw_data)));

endmodule

bind lv_mvd_out lv_mvd_pw_chk #(
    .PW_DEPTH(PW_DEPTH)
) u_lv_mvd_pw_chk (
    .*
);

// ============================================================================
// tb_perf_fetch.sv : tag check waits and fill latency of the fetch
// ============================================================================
module tb_perf_fetch #(
    parameter int ENGINE = 0,
    parameter int LANE   = 0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       iter_valid,
    input logic       stall_fence,
    input logic       window_full,
    input logic       check_valid,
    input logic       check_go,
    input logic       check_miss,
    input logic [7:0] miss_id,
    input logic       fill_done,
    input logic [7:0] fill_id,
    input logic       check_hit,
    input logic       slot_held,
    input logic       miss_limit,
    input logic       ar_full,
    input logic       queue_full,
    input logic       read_wait
);

    // Misses of this lane outstanding, by read ID
    bit mine[256];
    int misses = 0;

    // Cycles of the tag check by cause, one cause a cycle in this order
    longint checked;
    longint missed;
    longint fence;
    longint window;
    longint held_slot;
    longint held_limit;
    longint held_port;
    longint held_queue;
    longint read_waits;
    longint miss_cycles;

    always @(posedge clk) begin
        if (rst_n) begin
            if (check_go) checked <= checked + 1;
            if (check_miss) missed <= missed + 1;
            if (stall_fence) fence <= fence + 1;
            if (window_full) window <= window + 1;
            if (check_valid && !check_go) begin
                if (queue_full) held_queue <= held_queue + 1;
                else if (!check_hit && slot_held) held_slot <= held_slot + 1;
                else if (!check_hit && miss_limit) held_limit <= held_limit + 1;
                else if (!check_hit && ar_full) held_port <= held_port + 1;
            end
            if (read_wait) read_waits <= read_waits + 1;
            if (check_miss) begin
                mine[miss_id] = 1'b1;
                misses++;
            end
            if (fill_done && mine[fill_id]) begin
                mine[fill_id] = 1'b0;
                misses--;
            end
            miss_cycles <= miss_cycles + misses;
        end
    end

    initial begin
        checked = 0;
        missed = 0;
        fence = 0;
        window = 0;
        held_slot = 0;
        held_limit = 0;
        held_port = 0;
        held_queue = 0;
        read_waits = 0;
        miss_cycles = 0;
    end

    final begin
        $display("PERF_FETCH engine=%0d lane=%0d tiles=%0d misses=%0d fence=%0d window=%0d slot=%0d limit=%0d port=%0d queue=%0d read=%0d outstanding=%0d",
                 ENGINE, LANE, checked, missed, fence, window, held_slot, held_limit, held_port,
                 held_queue, read_waits, miss_cycles);
    end

endmodule

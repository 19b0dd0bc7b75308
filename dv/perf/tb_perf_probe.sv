// ============================================================================
// tb_perf_probe.sv : stage handshake and MB class counts of one RE
// ============================================================================
module tb_perf_probe #(
    parameter int ENGINE = 0,
    parameter int STAGES = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                run,
    input logic                waiting,
    input logic [STAGES-1:0]   stage_in,
    input logic [STAGES-1:0]   stage_stall,
    input logic [STAGES-1:0]   stage_held,
    input logic                mbi_fire,
    input logic [`LV_MBI_W-1:0] mbi_data,
    input logic                mb_fire
);

    localparam int CLASSES = 10;

    localparam string STAGE_NAME[STAGES] = '{
        "rec_rd", "mvd", "ref_fetch", "inter", "iqit", "intra", "deblock", "writeback"
    };
    localparam string CLASS_NAME[CLASSES] = '{
        "I4x4", "I8x8", "I16x16", "I_PCM", "P16x16", "P16x8", "P8x16", "P8x8", "P_Skip",
        "other"
    };

    // ------------------------------------------------------------------------
    // Stage cycle counts while the engine runs a picture
    // ------------------------------------------------------------------------
    longint run_cycles;
    longint wait_cycles;
    longint busy_cycles   [STAGES];
    longint stall_cycles  [STAGES];
    longint idle_cycles[STAGES];
    longint held_cycles   [STAGES];

    always @(posedge clk) begin
        if (rst_n && run) begin
            run_cycles <= run_cycles + 1;
            if (waiting) wait_cycles <= wait_cycles + 1;
            for (int s = 0; s < STAGES; s++) begin
                if (stage_in[s]) busy_cycles[s] <= busy_cycles[s] + 1;
                else if (stage_stall[s]) stall_cycles[s] <= stall_cycles[s] + 1;
                else if (stage_held[s]) held_cycles[s] <= held_cycles[s] + 1;
                else idle_cycles[s] <= idle_cycles[s] + 1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // MB classes, in record order, charged at reconstruction
    // ------------------------------------------------------------------------
    // Each reconstructed MB is charged the running cycles since the previous
    // one, so a class's figure is the engine's throughput on that class, not
    // the latency of one MB.
    int     class_queue[$];
    longint class_mbs     [CLASSES];
    longint class_cycles  [CLASSES];
    longint class_wait[CLASSES];
    longint since_last;
    longint wait_since_last;
    longint mbs;

    function automatic int mb_class(logic [`LV_MBI_W-1:0] mbi);
        logic [3:0] kind;
        kind = mbi[`LV_MBI_KIND];
        case (kind)
            `LV_KIND_I_NXN:   return mbi[`LV_MBI_T8X8] ? 1 : 0;
            `LV_KIND_I_16X16: return 2;
            `LV_KIND_I_PCM:   return 3;
            `LV_KIND_P:       return 4 + int'(mbi[`LV_MBI_PART]);
            `LV_KIND_P_SKIP:  return 8;
            default:          return 9;
        endcase
    endfunction

    always @(posedge clk) begin
        int cls;
        if (!rst_n) begin
            class_queue.delete();
        end else begin
            if (run) begin
                since_last = since_last + 1;
                if (waiting) wait_since_last = wait_since_last + 1;
            end
            if (mb_fire) begin
                cls = (class_queue.size() != 0) ? class_queue.pop_front() : CLASSES - 1;
                class_mbs[cls]      += 1;
                class_cycles[cls]   += since_last;
                class_wait[cls] += wait_since_last;
                since_last          = 0;
                wait_since_last = 0;
                mbs                 = mbs + 1;
            end
            if (mbi_fire) class_queue.push_back(mb_class(mbi_data));
        end
    end

    initial begin
        run_cycles = 0;
        wait_cycles = 0;
        since_last = 0;
        wait_since_last = 0;
        mbs = 0;
        for (int s = 0; s < STAGES; s++) begin
            busy_cycles[s] = 0;
            stall_cycles[s] = 0;
            idle_cycles[s] = 0;
            held_cycles[s] = 0;
        end
        for (int c = 0; c < CLASSES; c++) begin
            class_mbs[c] = 0;
            class_cycles[c] = 0;
            class_wait[c] = 0;
        end
    end

    // ------------------------------------------------------------------------
    // Report
    // ------------------------------------------------------------------------
    final begin
        $display("PERF_ENGINE engine=%0d run=%0d wait=%0d mbs=%0d", ENGINE, run_cycles,
                 wait_cycles, mbs);
        for (int s = 0; s < STAGES; s++)
            $display("PERF_STAGE engine=%0d stage=%s busy=%0d held=%0d stall=%0d idle=%0d",
                     ENGINE, STAGE_NAME[s], busy_cycles[s], held_cycles[s], stall_cycles[s],
                     idle_cycles[s]);
        for (int c = 0; c < CLASSES; c++)
            if (class_mbs[c] != 0)
                $display("PERF_CLASS engine=%0d class=%s mbs=%0d cycles=%0d wait=%0d",
                         ENGINE, CLASS_NAME[c], class_mbs[c], class_cycles[c],
                         class_wait[c]);
    end

endmodule

// ============================================================================
// tb_wr_hold.sv : buffer write responses held across an RE abort
// ============================================================================
`include "lv_defs.vh"

module tb_wr_hold #(
    parameter int AW = 40,
    parameter int IW = 6,
    parameter int DW = 256
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          awvalid,
    input  logic          awready,
    input  logic [AW-1:0] awaddr,
    input  logic [   7:0] awlen,
    input  logic [IW-1:0] awid,
    input  logic          mem_bvalid,
    output logic          mem_bready,
    input  logic [IW-1:0] mem_bid,
    input  logic [   1:0] mem_bresp,
    output logic          dut_bvalid,
    input  logic          dut_bready,
    output logic [IW-1:0] dut_bid,
    output logic [   1:0] dut_bresp,
    input  logic [  10:0] progress0,
    input  logic [  10:0] progress1
);

    localparam int BEAT = DW / 8;
    localparam int SECTIONS = tb_layout_pkg::SECTIONS;
    localparam int MOTION = tb_layout_pkg::MOTION;

    longint cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    // ------------------------------------------------------------------------
    // Hold setting and the one picture buffer of the test
    // ------------------------------------------------------------------------
    bit     active = 1'b0;
    int     hold_row = 0;
    longint release_cycle = 0;
    int     width = 0;
    int     height = 0;
    longint pitch = 0;
    longint header_pitch = 0;
    bit     records = 1'b0;
    longint section_base[SECTIONS+1];

    // Hold from now until hold_cycles have passed. The command must come before
    // the first doorbell, so that no response is in flight when the B channel
    // changes from pass-through to the queue below. With all_records the
    // picture must have had every MB record taken before the abort.
    function automatic string start(int row, longint hold_cycles, bit all_records,
                                    bit doorbell_seen);
        tb_layout_pkg::buffer_t buffers[$];
        if (doorbell_seen) return "BHOLD after the first doorbell";
        if (!tb_layout_pkg::read_buffers(buffers)) return "BHOLD: no layout.txt";
        if (buffers.size() != 1)
            return $sformatf("BHOLD needs one picture buffer, layout.txt has %0d", buffers.size());
        width = buffers[0].width;
        height = buffers[0].height;
        section_base[0] = buffers[0].base;

        // sections of the picture buffer in order
        pitch = tb_layout_pkg::tile_pitch(width);
        header_pitch = tb_layout_pkg::header_pitch(width);
        for (int s = 0; s < SECTIONS; s++)
            section_base[s+1] = section_base[s] + tb_layout_pkg::section_size(s, width, height);

        hold_row = row;
        records = all_records;
        release_cycle = cycles + hold_cycles;
        active = 1'b1;
        $display("[%0d] BHOLD: responses of RE pixel writes from luma tile row %0d held until cycle %0d",
                 cycles, hold_row, release_cycle);
        return "";
    endfunction

    function automatic int section_of(longint address);
        for (int s = 0; s < SECTIONS; s++)
            if (address >= section_base[s] && address < section_base[s+1]) return s;
        return -1;
    endfunction

    // Luma tile row that progress must pass before a pixel byte is read, and
    // -1 for motion records and outside the buffer. Motion records are never
    // held: the record of an MB row is written ahead of the pixel rows above
    // it under the same ID, so holding it would hold those rows as well.
    function automatic longint release_row(longint address);
        longint offset;
        int s;
        s = section_of(address);
        if (s < 0 || s == MOTION) return -1;
        offset = address - section_base[s];
        return tb_layout_pkg::release_row(s, width, offset);
    endfunction

    function automatic int mb_of(longint address);
        int s;
        s = section_of(address);
        if (s < 0) return -1;
        return tb_layout_pkg::mb_of(s, width, height, address - section_base[s]);
    endfunction

    function automatic bit engine_write(logic [IW-1:0] id);
        return id[IW-1:2] >= `LV_WID_WB0 && id[IW-1:2] <= `LV_WID_RC0 + 4'd1;
    endfunction

    // ------------------------------------------------------------------------
    // Responses queued in per-ID order, late rows held until the release
    // ------------------------------------------------------------------------
    typedef struct {
        logic [IW-1:0] id;
        logic [1:0]    resp;
        bit            late;
    } response_t;

    bit            late_of[int][$];
    response_t     waiting[$];
    logic          out_valid;
    logic [IW-1:0] out_id;
    logic [1:0]    out_resp;
    int            held = 0;
    bit            released = 1'b0;

    assign mem_bready = active ? 1'b1 : dut_bready;
    assign dut_bvalid = active ? out_valid : mem_bvalid;
    assign dut_bid = active ? out_id : mem_bid;
    assign dut_bresp = active ? out_resp : mem_bresp;

    always @(posedge clk) begin
        if (!rst_n) begin
            late_of.delete();
            waiting.delete();
            out_valid <= 1'b0;
            out_id <= '0;
            out_resp <= 2'b00;
        end else begin
            if (awvalid && awready) begin
                longint last;
                last = longint'(awaddr) + (int'(awlen) + 1) * BEAT - 1;
                late_of[int'(awid)].push_back(active && engine_write(awid) &&
                                              release_row(last) >= hold_row);
            end
            if (mem_bvalid && mem_bready) begin
                response_t response;
                response.id = mem_bid;
                response.resp = mem_bresp;
                response.late = 1'b0;
                if (late_of[int'(mem_bid)].size() == 0)
                    u_top.fail($sformatf("write hold: response of ID %h without a write", mem_bid));
                else response.late = late_of[int'(mem_bid)].pop_front();
                if (active) begin
                    if (response.late) held++;
                    waiting.push_back(response);
                end
            end

            if (active && !released && cycles >= release_cycle) begin
                released = 1'b1;
                $display("[%0d] BHOLD released, %0d responses held", cycles, held);
            end
            if (active) begin
                if (out_valid && dut_bready) out_valid <= 1'b0;
                if (!out_valid || dut_bready) begin
                    bit seen[logic [IW-1:0]];
                    seen.delete();
                    foreach (waiting[i]) begin
                        if (seen.exists(waiting[i].id)) continue;
                        seen[waiting[i].id] = 1'b1;
                        if (!waiting[i].late || released) begin
                            out_valid <= 1'b1;
                            out_id <= waiting[i].id;
                            out_resp <= waiting[i].resp;
                            waiting.delete(i);
                            break;
                        end
                    end
                end
            end
        end
    end

    // Late responses queued and not yet passed on
    function automatic int late_waiting();
        int count;
        count = 0;
        foreach (waiting[i]) count += waiting[i].late;
        return count;
    endfunction

    // ------------------------------------------------------------------------
    // Progress and the last MB's motion record while the responses were held
    // ------------------------------------------------------------------------
    logic [10:0] last_progress[2] = '{default: '0};
    int          held_progress = 0;
    longint      last_motion = -1;
    longint      last_write = -1;

    always @(posedge clk) begin
        if (rst_n && active && (progress0 != last_progress[0] || progress1 != last_progress[1]))
            $display("[%0d] BHOLD: progress %0d and %0d", cycles, progress0, progress1);
        last_progress[0] <= progress0;
        last_progress[1] <= progress1;
        if (rst_n && active && !released) begin
            if (int'(progress0) > held_progress) held_progress = int'(progress0);
            if (int'(progress1) > held_progress) held_progress = int'(progress1);
            if (awvalid && awready && engine_write(awid)) last_write = cycles;
            if (awvalid && awready && awid[IW-1:2] >= `LV_WID_WB0 &&
                awid[IW-1:2] <= `LV_WID_WB0 + 4'd1 && last_motion < 0 &&
                mb_of(longint'(awaddr)) == width * height - 1 &&
                section_of(longint'(awaddr)) == MOTION)
                last_motion = cycles;
        end
    end

    // The RE counts at most one cycle per cycle from its start, so it aborts a
    // budget or more after the doorbell. With every MB record taken, no RE
    // write between then and the release shows that the write-back had not
    // finished at the abort, and the motion record of the last MB that its
    // record was taken before it.
    task automatic finish(longint doorbell, longint unsigned limit);
        longint budget;
        if (!active) return;
        budget = longint'(limit) * width * height;
        $display("write hold: %0d responses held, progress %0d, last motion record at cycle %0d, last write at %0d, earliest abort at %0d",
                 held, held_progress, last_motion, last_write, doorbell + budget);
        if (!released)
            u_top.fail($sformatf("write hold: never released, release at cycle %0d",
                                 release_cycle));
        else if (held == 0) u_top.fail("write hold: no response was held");
        else if (held_progress >= 4 * height)
            u_top.fail($sformatf("write hold: progress %0d of %0d rows before the release",
                                 held_progress, 4 * height));
        else if (records && last_motion < 0)
            u_top.fail("write hold: no motion record write of the last MB before the release");
        else if (records && last_write >= doorbell + budget)
            u_top.fail($sformatf("write hold: an RE write at cycle %0d, after the earliest abort at %0d",
                                 last_write, doorbell + budget));
        else u_top.pass();
    endtask

endmodule

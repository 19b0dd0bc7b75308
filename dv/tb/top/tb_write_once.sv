// ============================================================================
// tb_write_once.sv : picture buffer bytes written once per picture
// ============================================================================
`include "lv_defs.vh"

module tb_write_once #(
    parameter int AW = 40,
    parameter int IW = 6,
    parameter int DW = 256
) (
    input logic            clk,
    input logic            rst_n,
    input logic            awvalid,
    input logic            awready,
    input logic [  AW-1:0] awaddr,
    input logic [     7:0] awlen,
    input logic [  IW-1:0] awid,
    input logic            wvalid,
    input logic            wready,
    input logic [DW/8-1:0] wstrb,
    input logic [    10:0] progress0,
    input logic [    10:0] progress1
);

    localparam int BEAT = DW / 8;
    localparam int WORD = 32;
    localparam int SECTIONS = tb_layout_pkg::SECTIONS;
    localparam int REPORTED = 8;

    longint cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    // ------------------------------------------------------------------------
    // Picture buffers of layout.txt
    // ------------------------------------------------------------------------
    tb_layout_pkg::buffer_t buffers[$];

    initial void'(tb_layout_pkg::read_buffers(buffers));

    function automatic int buffer_of(longint address);
        foreach (buffers[i])
            if (address >= buffers[i].base && address < buffers[i].base + buffers[i].size)
                return i;
        return -1;
    endfunction

    // Section, plane row and column of a byte, for the messages
    function automatic string place_of(int index, longint address);
        longint offset;
        longint section_base;
        int width;
        width = buffers[index].width;
        offset = address - buffers[index].base;
        section_base = 0;
        for (int s = 0; s < SECTIONS; s++) begin
            longint size;
            size = tb_layout_pkg::section_size(s, width, buffers[index].height);
            if (offset < section_base + size)
                return tb_layout_pkg::describe(s, width, offset - section_base);
            section_base += size;
        end
        return "past the sections";
    endfunction

    // ------------------------------------------------------------------------
    // Pictures of each engine
    // ------------------------------------------------------------------------
    // An engine's progress returns to zero when it is assigned its next
    // picture, and only after every write of the last one was acknowledged,
    // so a fall of progress separates two pictures of the engine. A reset
    // abandons every picture.
    int          picture_of[2] = '{0, 1};
    int          next_picture = 2;
    logic [10:0] last_progress[2] = '{default: '0};

    function automatic void follow_pictures();
        if (!rst_n) begin
            picture_of[0] = next_picture;
            picture_of[1] = next_picture + 1;
            next_picture += 2;
            return;
        end
        if (progress0 < last_progress[0]) picture_of[0] = next_picture++;
        if (progress1 < last_progress[1]) picture_of[1] = next_picture++;
    endfunction

    function automatic int engine_of(logic [IW-1:0] id);
        case (int'(id[IW-1:2]))
            `LV_WID_WB0, `LV_WID_RC0:               return 0;
            `LV_WID_WB0 + 1, `LV_WID_RC0 + 1:       return 1;
            default:                                return -1;
        endcase
    endfunction

    // ------------------------------------------------------------------------
    // Written bytes by 32-byte word
    // ------------------------------------------------------------------------
    typedef struct {
        int          picture;
        logic [31:0] mask;
        longint      cycle;
        longint      earlier;
    } word_t;

    typedef struct {
        longint addr;
        int     beats;
        int     picture;
        int     engine;
        longint cycle;
    } burst_t;

    word_t           words[longint];
    burst_t          bursts[$];
    logic [DW/8-1:0] strobes[$];
    int              errors = 0;
    longint          bytes_checked = 0;

    int bursts_reported = 0;

    // True when the byte was written before in the burst's picture
    function automatic bit written_again(burst_t burst, longint address, output longint last);
        longint key;
        int lane;
        bit again;
        if (buffer_of(address) < 0) return 1'b0;
        key = address - address % WORD;
        lane = int'(address % WORD);
        bytes_checked++;
        if (!words.exists(key) || words[key].picture != burst.picture) begin
            words[key].picture = burst.picture;
            words[key].mask = '0;
            words[key].cycle = -1;
        end

        // A narrow beat may have written the word's other half in this burst
        if (words[key].cycle != burst.cycle) begin
            words[key].earlier = words[key].cycle;
            words[key].cycle = burst.cycle;
        end
        again = words[key].mask[lane];
        last = words[key].earlier;
        words[key].mask[lane] = 1'b1;
        return again;
    endfunction

    function automatic void check_beat(burst_t burst, int beat, logic [DW/8-1:0] strobe);
        longint first;
        longint last;
        longint previous;
        int count;
        count = 0;
        for (int b = 0; b < BEAT; b++) begin
            longint address;
            address = burst.addr + BEAT * beat + b;
            if (!strobe[b] || !written_again(burst, address, previous)) continue;
            if (count == 0) begin
                first = address;
                last = previous;
            end
            count++;
        end
        if (count == 0) return;
        errors += count;
        bursts_reported++;
        if (bursts_reported <= REPORTED)
            $display("write once: RE %0d wrote %0d bytes from %010x (%s) again at cycle %0d, written before at cycle %0d",
                     burst.engine, count, first, place_of(buffer_of(first), first), burst.cycle,
                     last);
    endfunction

    // Data follows the order of the addresses, so the bursts of other
    // requesters are queued too and their beats dropped
    always @(posedge clk) begin
        follow_pictures();
        last_progress[0] <= progress0;
        last_progress[1] <= progress1;
        if (!rst_n) begin
            bursts.delete();
            strobes.delete();
        end else begin
            if (awvalid && awready) begin
                burst_t burst;
                burst.addr = longint'(awaddr);
                burst.beats = int'(awlen) + 1;
                burst.engine = engine_of(awid);
                burst.picture = burst.engine < 0 ? -1 : picture_of[burst.engine];
                burst.cycle = cycles;
                bursts.push_back(burst);
            end
            if (wvalid && wready) strobes.push_back(wstrb);
            while (bursts.size() > 0 && strobes.size() >= bursts[0].beats) begin
                burst_t burst;
                burst = bursts.pop_front();
                for (int beat = 0; beat < burst.beats; beat++) begin
                    logic [DW/8-1:0] strobe;
                    strobe = strobes.pop_front();
                    if (burst.engine >= 0) check_beat(burst, beat, strobe);
                end
            end
        end
    end

endmodule

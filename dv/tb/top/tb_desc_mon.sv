// ============================================================================
// tb_desc_mon.sv : descriptor entry reads against their release
// ============================================================================
`include "lv_defs.vh"

module tb_desc_mon #(
    parameter int AW = 40,
    parameter int IW = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   lite_awvalid,
    input logic                   lite_awready,
    input logic [`LV_AXIL_AW-1:0] lite_awaddr,
    input logic                   lite_wvalid,
    input logic                   lite_wready,
    input logic [           31:0] lite_wdata,
    input logic                   lite_bvalid,
    input logic                   lite_bready,
    input logic                   lite_arvalid,
    input logic                   lite_arready,
    input logic [`LV_AXIL_AW-1:0] lite_araddr,
    input logic                   lite_rvalid,
    input logic                   lite_rready,
    input logic [           31:0] lite_rdata,
    input logic                   arvalid,
    input logic                   arready,
    input logic [         IW-1:0] arid,
    input logic [         AW-1:0] araddr
);

    localparam int MAX_CTX = `LV_MAX_CTX;
    localparam int INDEX_MOD = 1 << `LV_RING_INDEX_W;
    localparam int SCHED_BURSTS = `LV_DESC_BYTES / 256;

    longint cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    // ------------------------------------------------------------------------
    // Ring state as the host has written and read it
    // ------------------------------------------------------------------------
    // Indices are kept unwrapped. prod counts the entries queued by accepted
    // doorbells and cons the entries that a read of RC_DESC_CONS has shown
    // released, after which software may rewrite them.
    logic [AW-1:0] base[MAX_CTX];
    longint        size[MAX_CTX];
    longint        prod[MAX_CTX];
    longint        cons[MAX_CTX];
    int            fetch_bursts[MAX_CTX][longint];

    int            fetches = 0;
    int            released = 0;

    function automatic void clear(int ctx);
        size[ctx] = 0;
        prod[ctx] = 0;
        cons[ctx] = 0;
        fetch_bursts[ctx].delete();
    endfunction

    initial begin
        for (int c = 0; c < MAX_CTX; c++) begin
            base[c] = '0;
            clear(c);
        end
    end

    function automatic int ctx_of(logic [15:0] address, output int offset);
        int ctx;
        if (address < `LV_R_CTX_BASE) return -1;
        ctx = (address - `LV_R_CTX_BASE) / `LV_R_CTX_STRIDE;
        offset = (address - `LV_R_CTX_BASE) % `LV_R_CTX_STRIDE;
        return ctx < MAX_CTX ? ctx : -1;
    endfunction

    function automatic void host_write(logic [15:0] address, logic [31:0] value);
        int offset;
        int ctx;
        longint step;
        ctx = ctx_of(address, offset);
        if (ctx < 0) return;
        case (offset)
            `LV_RC_DESC_BASE_LO: base[ctx][31:0] = value;
            `LV_RC_DESC_BASE_HI: base[ctx][AW-1:32] = value[AW-33:0];
            `LV_RC_DESC_SIZE: begin
                clear(ctx);
                size[ctx] = value;
            end
            `LV_RC_DESC_PROD: begin
                step = (longint'(value[15:0]) - prod[ctx]) % INDEX_MOD;
                if (step < 0) step += INDEX_MOD;
                prod[ctx] += step;
            end
            default: ;
        endcase
    endfunction

    function automatic void host_read(logic [15:0] address, logic [31:0] value);
        int offset;
        int ctx;
        longint step;
        ctx = ctx_of(address, offset);
        if (ctx < 0 || offset != `LV_RC_DESC_CONS) return;
        step = (longint'(value[15:0]) - cons[ctx]) % INDEX_MOD;
        if (step < 0) step += INDEX_MOD;
        if (cons[ctx] + step > prod[ctx]) begin
            u_top.fail($sformatf("desc mon: ctx %0d RC_DESC_CONS %0d is past RC_DESC_PROD %0d",
                                 ctx, value[15:0], prod[ctx] % INDEX_MOD));
            return;
        end
        for (longint i = cons[ctx]; i < cons[ctx] + step; i++) begin
            fetch_bursts[ctx].delete(i);
            released++;
        end
        cons[ctx] += step;
    endfunction

    // ------------------------------------------------------------------------
    // Register transfers of the host
    // ------------------------------------------------------------------------
    logic [15:0] write_address[$];
    logic [31:0] write_data[$];
    logic [15:0] read_address[$];

    // ------------------------------------------------------------------------
    // Memory reads of descriptor entries
    // ------------------------------------------------------------------------
    // An entry is read only by the descriptor fetch, in its four bursts, once
    // for each index that it holds, and only while that index is queued and
    // not yet seen released.
    function automatic void entry_read(logic [AW-1:0] address, logic [3:0] requester);
        for (int c = 0; c < MAX_CTX; c++) begin
            longint offset;
            longint entry;
            longint index;
            if (size[c] == 0 || address < base[c]) continue;
            offset = longint'(address) - longint'(base[c]);
            if (offset >= size[c] * `LV_DESC_BYTES) continue;
            entry = offset / `LV_DESC_BYTES;
            if (prod[c] - 1 - entry < 0) begin
                u_top.fail($sformatf("desc mon: ctx %0d entry %0d read at %h, never queued", c,
                                     entry, address));
                return;
            end
            index = prod[c] - 1 - ((prod[c] - 1 - entry) % size[c]);
            if (index < cons[c]) begin
                u_top.fail($sformatf({"desc mon: ctx %0d entry %0d read at %h by requester %0d ",
                                      "after RC_DESC_CONS %0d released descriptor %0d"},
                                     c, entry, address, requester, cons[c] % INDEX_MOD,
                                     index % INDEX_MOD));
                return;
            end
            if (requester != `LV_RID_SCHED) begin
                u_top.fail($sformatf({"desc mon: requester %0d read ctx %0d entry %0d at %h, ",
                                      "which holds descriptor %0d"},
                                     requester, c, entry, address, index % INDEX_MOD));
                return;
            end
            if (!fetch_bursts[c].exists(index)) fetch_bursts[c][index] = 0;
            fetch_bursts[c][index]++;
            if (fetch_bursts[c][index] > SCHED_BURSTS) begin
                u_top.fail($sformatf("desc mon: ctx %0d descriptor %0d read a second time at %h",
                                     c, index % INDEX_MOD, address));
                return;
            end
            if (fetch_bursts[c][index] == SCHED_BURSTS) begin
                fetches++;
                u_top.pass();
            end
            return;
        end
    endfunction

    // Memory reads are taken before the register reads of the same cycle, so
    // a read issued as the host sees the release still counts as before it.
    always @(posedge clk) begin
        if (!rst_n) begin
            write_address.delete();
            write_data.delete();
            read_address.delete();
            for (int c = 0; c < MAX_CTX; c++) clear(c);
        end else begin
            if (arvalid && arready) entry_read(araddr, arid[IW-1:2]);
            if (lite_awvalid && lite_awready) write_address.push_back(lite_awaddr[15:0]);
            if (lite_wvalid && lite_wready) write_data.push_back(lite_wdata);
            if (lite_bvalid && lite_bready && write_address.size() != 0 &&
                write_data.size() != 0)
                host_write(write_address.pop_front(), write_data.pop_front());
            if (lite_arvalid && lite_arready) read_address.push_back(lite_araddr[15:0]);
            if (lite_rvalid && lite_rready && read_address.size() != 0)
                host_read(read_address.pop_front(), lite_rdata);
        end
    end

endmodule

// ============================================================================
// tb_axil_master.sv : AXI4-Lite host tasks with backpressure
// ============================================================================
// The tasks queue a request and wait for its result. One clocked process
// drives the bus and samples handshakes, so every simulator sees the same
// values at the edge.
module tb_axil_master #(
    parameter int AW = 16,
    parameter int DW = 32
) (
    input  logic            clk,
    output logic            m_axil_awvalid,
    input  logic            m_axil_awready,
    output logic [AW-1:0]   m_axil_awaddr,
    output logic [2:0]      m_axil_awprot,
    output logic            m_axil_wvalid,
    input  logic            m_axil_wready,
    output logic [DW-1:0]   m_axil_wdata,
    output logic [DW/8-1:0] m_axil_wstrb,
    input  logic            m_axil_bvalid,
    output logic            m_axil_bready,
    input  logic [1:0]      m_axil_bresp,
    output logic            m_axil_arvalid,
    input  logic            m_axil_arready,
    output logic [AW-1:0]   m_axil_araddr,
    output logic [2:0]      m_axil_arprot,
    input  logic            m_axil_rvalid,
    output logic            m_axil_rready,
    input  logic [DW-1:0]   m_axil_rdata,
    input  logic [1:0]      m_axil_rresp
);

    // ------------------------------------------------------------------------
    // Settings
    // ------------------------------------------------------------------------
    // order: 0 random, 1 address first, 2 data first, 3 both in one cycle
    int unsigned order     = 0;
    int unsigned max_skew  = 3;
    int unsigned max_stall = 3;
    int unsigned timeout   = 10000;
    int unsigned timeouts  = 0;

    // ------------------------------------------------------------------------
    // Requests and results
    // ------------------------------------------------------------------------
    typedef struct {
        bit              is_write;
        logic [AW-1:0]   addr;
        logic [DW-1:0]   data;
        logic [DW/8-1:0] strb;
        int              tag;
        bit              pair;
        bit              held;
        logic [AW-1:0]   next_addr;
        logic [DW-1:0]   next_data;
        logic [AW-1:0]   probe_addr;
        int unsigned     hold;
    } request_t;

    request_t        requests[$];
    logic [DW-1:0]   pair_data;
    logic [1:0]      pair_resp;
    logic [1:0]      held_next_resp;
    logic [DW-1:0]   held_probe_data;
    logic [1:0]      held_probe_resp;
    int              next_tag = 0;
    bit              done[int];
    logic [DW-1:0]   done_data[int];
    logic [1:0]      done_resp[int];

    function automatic int unsigned upto(int unsigned limit);
        return limit == 0 ? 0 : $urandom % (limit + 1);
    endfunction

    task automatic write(input logic [AW-1:0] address, input logic [DW-1:0] data,
                         input logic [DW/8-1:0] strobe, output logic [1:0] resp);
        int tag;
        tag = post(1'b1, address, data, strobe);
        while (!done.exists(tag)) @(posedge clk);
        resp = done_resp[tag];
        done.delete(tag);
    endtask

    task automatic read(input logic [AW-1:0] address, output logic [DW-1:0] data,
                        output logic [1:0] resp);
        int tag;
        tag = post(1'b0, address, '0, '0);
        while (!done.exists(tag)) @(posedge clk);
        data = done_data[tag];
        resp = done_resp[tag];
        done.delete(tag);
    endtask

    // A write and a read of one address, both presented in one cycle
    task automatic write_read(input logic [AW-1:0] address, input logic [DW-1:0] data,
                              output logic [1:0] write_resp, output logic [DW-1:0] read_data,
                              output logic [1:0] read_resp);
        int tag;
        tag = post(1'b1, address, data, '1);
        requests[requests.size()-1].pair = 1'b1;
        while (!done.exists(tag)) @(posedge clk);
        write_resp = done_resp[tag];
        read_data = pair_data;
        read_resp = pair_resp;
        done.delete(tag);
    endtask

    // A write whose response is held for at least hold cycles. From the cycle
    // after BVALID is seen, the next write offers its address and data, and
    // once the slave has taken both, or the hold has run out, a read of
    // probe_address is made. BREADY rises only after that read is answered,
    // so the read shows the register before the next write may be carried out.
    task automatic write_held(input logic [AW-1:0] address, input logic [DW-1:0] data,
                              input logic [AW-1:0] next_address,
                              input logic [DW-1:0] next_data,
                              input logic [AW-1:0] probe_address, input int unsigned hold,
                              output logic [1:0] resp, output logic [1:0] next_resp,
                              output logic [DW-1:0] probe_data, output logic [1:0] probe_resp);
        int tag;
        tag = post(1'b1, address, data, '1);
        requests[requests.size()-1].held = 1'b1;
        requests[requests.size()-1].next_addr = next_address;
        requests[requests.size()-1].next_data = next_data;
        requests[requests.size()-1].probe_addr = probe_address;
        requests[requests.size()-1].hold = hold;
        while (!done.exists(tag)) @(posedge clk);
        resp = done_resp[tag];
        next_resp = held_next_resp;
        probe_data = held_probe_data;
        probe_resp = held_probe_resp;
        done.delete(tag);
    endtask

    // queue a request without waiting; it starts at the next clock edge
    function automatic int post(bit is_write, logic [AW-1:0] address, logic [DW-1:0] data,
                                logic [DW/8-1:0] strobe);
        request_t request;
        request.is_write = is_write;
        request.addr = address;
        request.data = data;
        request.strb = strobe;
        request.tag = next_tag++;
        request.pair = 1'b0;
        request.held = 1'b0;
        request.next_addr = '0;
        request.next_data = '0;
        request.probe_addr = '0;
        request.hold = 0;
        requests.push_back(request);
        return request.tag;
    endfunction

    // ------------------------------------------------------------------------
    // Bus engine
    // ------------------------------------------------------------------------
    bit          busy = 1'b0;
    request_t    current;
    bit          aw_open;
    bit          w_open;
    bit          resp_phase;
    int unsigned aw_wait;
    int unsigned w_wait;
    int unsigned resp_wait;
    int unsigned elapsed;
    bit          pair_ar_open;
    bit          pair_read_done;
    bit          pair_write_done;
    logic [1:0]  pair_write_resp;

    // held write: 0 before its response, 1 holding it, 2 running the next write
    int unsigned held_phase;
    int unsigned hold_left;
    bit          next_aw_open;
    bit          next_w_open;
    int unsigned probe_phase;
    logic [1:0]  held_first_resp;

    initial begin
        m_axil_awvalid = 1'b0;
        m_axil_awaddr  = '0;
        m_axil_awprot  = '0;
        m_axil_wvalid  = 1'b0;
        m_axil_wdata   = '0;
        m_axil_wstrb   = '0;
        m_axil_bready  = 1'b0;
        m_axil_arvalid = 1'b0;
        m_axil_araddr  = '0;
        m_axil_arprot  = '0;
        m_axil_rready  = 1'b0;
    end

    always @(posedge clk) begin
        if (busy) begin
            elapsed++;

            // address and data phases
            if (current.is_write) begin
                if (aw_open) begin
                    if (m_axil_awvalid && m_axil_awready) begin
                        m_axil_awvalid <= 1'b0;
                        aw_open = 1'b0;
                    end else if (!m_axil_awvalid) begin
                        if (aw_wait == 0) m_axil_awvalid <= 1'b1;
                        else aw_wait--;
                    end
                end
                if (w_open) begin
                    if (m_axil_wvalid && m_axil_wready) begin
                        m_axil_wvalid <= 1'b0;
                        w_open = 1'b0;
                    end else if (!m_axil_wvalid) begin
                        if (w_wait == 0) m_axil_wvalid <= 1'b1;
                        else w_wait--;
                    end
                end
                if (!aw_open && !w_open && !pair_write_done) resp_phase = 1'b1;

                // the read of a pair, with no stall on its response
                if (current.pair && pair_ar_open && m_axil_arvalid && m_axil_arready) begin
                    m_axil_arvalid <= 1'b0;
                    m_axil_rready <= 1'b1;
                    pair_ar_open = 1'b0;
                end else if (current.pair && !pair_ar_open && !pair_read_done &&
                             m_axil_rvalid && m_axil_rready) begin
                    m_axil_rready <= 1'b0;
                    pair_data = m_axil_rdata;
                    pair_resp = m_axil_rresp;
                    pair_read_done = 1'b1;
                end
            end else if (aw_open) begin
                if (m_axil_arvalid && m_axil_arready) begin
                    m_axil_arvalid <= 1'b0;
                    aw_open = 1'b0;
                    resp_phase = 1'b1;
                end
            end

            // held write and the write behind it
            if (resp_phase && current.held) begin
                if (held_phase == 0 && m_axil_bvalid) begin
                    held_phase = 1;
                    hold_left = current.hold;
                    m_axil_awaddr <= current.next_addr;
                    m_axil_wdata <= current.next_data;
                    m_axil_wstrb <= '1;
                    m_axil_awvalid <= 1'b1;
                    m_axil_wvalid <= 1'b1;
                    next_aw_open = 1'b1;
                    next_w_open = 1'b1;
                    probe_phase = 0;
                end else if (held_phase != 0) begin
                    if (next_aw_open && m_axil_awvalid && m_axil_awready) begin
                        m_axil_awvalid <= 1'b0;
                        next_aw_open = 1'b0;
                    end
                    if (next_w_open && m_axil_wvalid && m_axil_wready) begin
                        m_axil_wvalid <= 1'b0;
                        next_w_open = 1'b0;
                    end
                end
                if (held_phase == 1) begin
                    if (hold_left != 0) hold_left--;
                    if (probe_phase == 0 &&
                        (hold_left == 0 || (!next_aw_open && !next_w_open))) begin
                        m_axil_araddr <= current.probe_addr;
                        m_axil_arvalid <= 1'b1;
                        probe_phase = 1;
                    end else if (probe_phase == 1 && m_axil_arvalid && m_axil_arready) begin
                        m_axil_arvalid <= 1'b0;
                        m_axil_rready <= 1'b1;
                        probe_phase = 2;
                    end else if (probe_phase == 2 && m_axil_rvalid && m_axil_rready) begin
                        m_axil_rready <= 1'b0;
                        held_probe_data = m_axil_rdata;
                        held_probe_resp = m_axil_rresp;
                        probe_phase = 3;
                    end
                    if (m_axil_bvalid && m_axil_bready) begin
                        m_axil_bready <= 1'b0;
                        held_first_resp = m_axil_bresp;
                        held_phase = 2;
                    end else if (probe_phase == 3 && hold_left == 0) begin
                        m_axil_bready <= 1'b1;
                    end
                end else if (held_phase == 2) begin
                    if (m_axil_bvalid && m_axil_bready) begin
                        m_axil_bready <= 1'b0;
                        held_next_resp = m_axil_bresp;
                        finish(held_first_resp, '0);
                    end else if (!next_aw_open && !next_w_open) begin
                        m_axil_bready <= 1'b1;
                    end
                end
            end else if (resp_phase) begin
                // response phase after a random stall
                if (current.is_write && current.pair && m_axil_bvalid && m_axil_bready) begin
                    m_axil_bready <= 1'b0;
                    pair_write_resp = m_axil_bresp;
                    pair_write_done = 1'b1;
                    resp_phase = 1'b0;
                end else if (current.is_write && m_axil_bvalid && m_axil_bready) begin
                    m_axil_bready <= 1'b0;
                    finish(m_axil_bresp, '0);
                end else if (!current.is_write && m_axil_rvalid && m_axil_rready) begin
                    m_axil_rready <= 1'b0;
                    finish(m_axil_rresp, m_axil_rdata);
                end else if (resp_wait == 0) begin
                    if (current.is_write) m_axil_bready <= 1'b1;
                    else m_axil_rready <= 1'b1;
                end else begin
                    resp_wait--;
                end
            end

            if (busy && current.pair && pair_write_done && pair_read_done)
                finish(pair_write_resp, '0);

            if (busy && elapsed > timeout) begin
                timeouts++;
                m_axil_awvalid <= 1'b0;
                m_axil_wvalid <= 1'b0;
                m_axil_arvalid <= 1'b0;
                m_axil_bready <= 1'b0;
                m_axil_rready <= 1'b0;
                finish(2'bxx, 'x);
            end
        end

        // start the next request in the same edge as the previous one ends
        if (!busy && requests.size() > 0) begin
            int unsigned mode;
            current = requests.pop_front();
            busy = 1'b1;
            elapsed = 0;
            aw_open = 1'b1;
            w_open = current.is_write;
            resp_phase = 1'b0;
            resp_wait = upto(max_stall);
            mode = order == 0 ? 1 + $urandom % 3 : order;
            aw_wait = mode == 2 ? 1 + upto(max_skew) : 0;
            w_wait = mode == 1 ? 1 + upto(max_skew) : 0;
            pair_ar_open = current.pair;
            pair_read_done = !current.pair;
            pair_write_done = 1'b0;
            held_phase = 0;
            if (current.pair) begin
                aw_wait = 0;
                w_wait = 0;
                m_axil_araddr <= current.addr;
                m_axil_arvalid <= 1'b1;
            end
            if (current.is_write) begin
                m_axil_awaddr <= current.addr;
                m_axil_wdata <= current.data;
                m_axil_wstrb <= current.strb;
                if (aw_wait == 0) m_axil_awvalid <= 1'b1;
                if (w_wait == 0) m_axil_wvalid <= 1'b1;
            end else begin
                m_axil_araddr <= current.addr;
                m_axil_arvalid <= 1'b1;
            end
        end
    end

    function automatic void finish(logic [1:0] resp, logic [DW-1:0] data);
        done_resp[current.tag] = resp;
        done_data[current.tag] = data;
        done[current.tag] = 1'b1;
        busy = 1'b0;
    endfunction

endmodule

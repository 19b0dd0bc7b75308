// ============================================================================
// tb_top.sv : top-level testbench driven by host model files
// ============================================================================
`include "lv_defs.vh"

module tb_top #(
    parameter int NUM_RE = 2
);

`ifdef LV_TB_EDGE
    localparam int DW = 128;
`else
    localparam int DW = 256;
`endif
    localparam int AW = `LV_ADDR_W;
    localparam int IW = `LV_AXI_ID_W;
    localparam int MAX_CTX = `LV_MAX_CTX;
    localparam int ST_WORDS = `LV_STATUS_BYTES / 4;

    // ------------------------------------------------------------------------
    // Clock, reset and cycle count
    // ------------------------------------------------------------------------
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    initial forever #1 clk = ~clk;

    longint cycles = 0;
    longint max_cycles = 2000000;
    always @(posedge clk) cycles <= cycles + 1;

    int checks = 0;
    int errors = 0;

    // ------------------------------------------------------------------------
    // Buses
    // ------------------------------------------------------------------------
    logic                        s_axil_awvalid;
    logic                        s_axil_awready;
    logic [`LV_AXIL_AW-1:0]      s_axil_awaddr;
    logic [2:0]                  s_axil_awprot;
    logic                        s_axil_wvalid;
    logic                        s_axil_wready;
    logic [`LV_AXIL_DW-1:0]      s_axil_wdata;
    logic [`LV_AXIL_DW/8-1:0]    s_axil_wstrb;
    logic                        s_axil_bvalid;
    logic                        s_axil_bready;
    logic [1:0]                  s_axil_bresp;
    logic                        s_axil_arvalid;
    logic                        s_axil_arready;
    logic [`LV_AXIL_AW-1:0]      s_axil_araddr;
    logic [2:0]                  s_axil_arprot;
    logic                        s_axil_rvalid;
    logic                        s_axil_rready;
    logic [`LV_AXIL_DW-1:0]      s_axil_rdata;
    logic [1:0]                  s_axil_rresp;
    logic                        irq;

    logic                        m_axi_awvalid;
    logic                        m_axi_awready;
    logic [IW-1:0]               m_axi_awid;
    logic [AW-1:0]               m_axi_awaddr;
    logic [7:0]                  m_axi_awlen;
    logic [2:0]                  m_axi_awsize;
    logic [1:0]                  m_axi_awburst;
    logic                        m_axi_awlock;
    logic [3:0]                  m_axi_awcache;
    logic [2:0]                  m_axi_awprot;
    logic                        m_axi_wvalid;
    logic                        m_axi_wready;
    logic [DW-1:0]               m_axi_wdata;
    logic [DW/8-1:0]             m_axi_wstrb;
    logic                        m_axi_wlast;
    logic                        m_axi_bvalid;
    logic                        m_axi_bready;
    logic [IW-1:0]               m_axi_bid;
    logic [1:0]                  m_axi_bresp;
    logic                        m_axi_arvalid;
    logic                        m_axi_arready;
    logic [IW-1:0]               m_axi_arid;
    logic [AW-1:0]               m_axi_araddr;
    logic [7:0]                  m_axi_arlen;
    logic [2:0]                  m_axi_arsize;
    logic [1:0]                  m_axi_arburst;
    logic                        m_axi_arlock;
    logic [3:0]                  m_axi_arcache;
    logic [2:0]                  m_axi_arprot;
    logic                        m_axi_rvalid;
    logic                        m_axi_rready;
    logic [IW-1:0]               m_axi_rid;
    logic [DW-1:0]               m_axi_rdata;
    logic [1:0]                  m_axi_rresp;
    logic                        m_axi_rlast;

    logic                        mem_bvalid;
    logic                        mem_bready;
    logic [IW-1:0]               mem_bid;
    logic [1:0]                  mem_bresp;

    // ------------------------------------------------------------------------
    // Design under test
    // ------------------------------------------------------------------------
    // The full build with fewer engines is the core with the full build's
    // parameters, because the wrapper fixes NUM_RE.
`ifdef LV_TB_EDGE
    lv_vdec_edge u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(s_axil_awready),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_awprot (s_axil_awprot),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (s_axil_wready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_wstrb  (s_axil_wstrb),
        .s_axil_bvalid (s_axil_bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_bresp  (s_axil_bresp),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(s_axil_arready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_arprot (s_axil_arprot),
        .s_axil_rvalid (s_axil_rvalid),
        .s_axil_rready (s_axil_rready),
        .s_axil_rdata  (s_axil_rdata),
        .s_axil_rresp  (s_axil_rresp),
        .irq           (irq),
        .m_axi_awvalid (m_axi_awvalid),
        .m_axi_awready (m_axi_awready),
        .m_axi_awid    (m_axi_awid),
        .m_axi_awaddr  (m_axi_awaddr),
        .m_axi_awlen   (m_axi_awlen),
        .m_axi_awsize  (m_axi_awsize),
        .m_axi_awburst (m_axi_awburst),
        .m_axi_awlock  (m_axi_awlock),
        .m_axi_awcache (m_axi_awcache),
        .m_axi_awprot  (m_axi_awprot),
        .m_axi_wvalid  (m_axi_wvalid),
        .m_axi_wready  (m_axi_wready),
        .m_axi_wdata   (m_axi_wdata),
        .m_axi_wstrb   (m_axi_wstrb),
        .m_axi_wlast   (m_axi_wlast),
        .m_axi_bvalid  (m_axi_bvalid),
        .m_axi_bready  (m_axi_bready),
        .m_axi_bid     (m_axi_bid),
        .m_axi_bresp   (m_axi_bresp),
        .m_axi_arvalid (m_axi_arvalid),
        .m_axi_arready (m_axi_arready),
        .m_axi_arid    (m_axi_arid),
        .m_axi_araddr  (m_axi_araddr),
        .m_axi_arlen   (m_axi_arlen),
        .m_axi_arsize  (m_axi_arsize),
        .m_axi_arburst (m_axi_arburst),
        .m_axi_arlock  (m_axi_arlock),
        .m_axi_arcache (m_axi_arcache),
        .m_axi_arprot  (m_axi_arprot),
        .m_axi_rvalid  (m_axi_rvalid),
        .m_axi_rready  (m_axi_rready),
        .m_axi_rid     (m_axi_rid),
        .m_axi_rdata   (m_axi_rdata),
        .m_axi_rresp   (m_axi_rresp),
        .m_axi_rlast   (m_axi_rlast)
    );
`else
    if (NUM_RE == 2) begin : g_full
        lv_vdec_full u_dut (
            .clk           (clk),
            .rst_n         (rst_n),
            .s_axil_awvalid(s_axil_awvalid),
            .s_axil_awready(s_axil_awready),
            .s_axil_awaddr (s_axil_awaddr),
            .s_axil_awprot (s_axil_awprot),
            .s_axil_wvalid (s_axil_wvalid),
            .s_axil_wready (s_axil_wready),
            .s_axil_wdata  (s_axil_wdata),
            .s_axil_wstrb  (s_axil_wstrb),
            .s_axil_bvalid (s_axil_bvalid),
            .s_axil_bready (s_axil_bready),
            .s_axil_bresp  (s_axil_bresp),
            .s_axil_arvalid(s_axil_arvalid),
            .s_axil_arready(s_axil_arready),
            .s_axil_araddr (s_axil_araddr),
            .s_axil_arprot (s_axil_arprot),
            .s_axil_rvalid (s_axil_rvalid),
            .s_axil_rready (s_axil_rready),
            .s_axil_rdata  (s_axil_rdata),
            .s_axil_rresp  (s_axil_rresp),
            .irq           (irq),
            .m_axi_awvalid (m_axi_awvalid),
            .m_axi_awready (m_axi_awready),
            .m_axi_awid    (m_axi_awid),
            .m_axi_awaddr  (m_axi_awaddr),
            .m_axi_awlen   (m_axi_awlen),
            .m_axi_awsize  (m_axi_awsize),
            .m_axi_awburst (m_axi_awburst),
            .m_axi_awlock  (m_axi_awlock),
            .m_axi_awcache (m_axi_awcache),
            .m_axi_awprot  (m_axi_awprot),
            .m_axi_wvalid  (m_axi_wvalid),
            .m_axi_wready  (m_axi_wready),
            .m_axi_wdata   (m_axi_wdata),
            .m_axi_wstrb   (m_axi_wstrb),
            .m_axi_wlast   (m_axi_wlast),
            .m_axi_bvalid  (m_axi_bvalid),
            .m_axi_bready  (m_axi_bready),
            .m_axi_bid     (m_axi_bid),
            .m_axi_bresp   (m_axi_bresp),
            .m_axi_arvalid (m_axi_arvalid),
            .m_axi_arready (m_axi_arready),
            .m_axi_arid    (m_axi_arid),
            .m_axi_araddr  (m_axi_araddr),
            .m_axi_arlen   (m_axi_arlen),
            .m_axi_arsize  (m_axi_arsize),
            .m_axi_arburst (m_axi_arburst),
            .m_axi_arlock  (m_axi_arlock),
            .m_axi_arcache (m_axi_arcache),
            .m_axi_arprot  (m_axi_arprot),
            .m_axi_rvalid  (m_axi_rvalid),
            .m_axi_rready  (m_axi_rready),
            .m_axi_rid     (m_axi_rid),
            .m_axi_rdata   (m_axi_rdata),
            .m_axi_rresp   (m_axi_rresp),
            .m_axi_rlast   (m_axi_rlast)
        );
    end else begin : g_core
        lv_vdec_core #(
            .NUM_ED        (4),
            .NUM_RE        (NUM_RE),
            .NUM_CTX       (32),
            .HAS_L2        (1),
            .AXI_DW        (DW),
            .MAX_WIDTH_MBS (480),
            .MAX_HEIGHT_MBS(270)
        ) u_dut (
            .clk           (clk),
            .rst_n         (rst_n),
            .s_axil_awvalid(s_axil_awvalid),
            .s_axil_awready(s_axil_awready),
            .s_axil_awaddr (s_axil_awaddr),
            .s_axil_awprot (s_axil_awprot),
            .s_axil_wvalid (s_axil_wvalid),
            .s_axil_wready (s_axil_wready),
            .s_axil_wdata  (s_axil_wdata),
            .s_axil_wstrb  (s_axil_wstrb),
            .s_axil_bvalid (s_axil_bvalid),
            .s_axil_bready (s_axil_bready),
            .s_axil_bresp  (s_axil_bresp),
            .s_axil_arvalid(s_axil_arvalid),
            .s_axil_arready(s_axil_arready),
            .s_axil_araddr (s_axil_araddr),
            .s_axil_arprot (s_axil_arprot),
            .s_axil_rvalid (s_axil_rvalid),
            .s_axil_rready (s_axil_rready),
            .s_axil_rdata  (s_axil_rdata),
            .s_axil_rresp  (s_axil_rresp),
            .irq           (irq),
            .m_axi_awvalid (m_axi_awvalid),
            .m_axi_awready (m_axi_awready),
            .m_axi_awid    (m_axi_awid),
            .m_axi_awaddr  (m_axi_awaddr),
            .m_axi_awlen   (m_axi_awlen),
            .m_axi_awsize  (m_axi_awsize),
            .m_axi_awburst (m_axi_awburst),
            .m_axi_awlock  (m_axi_awlock),
            .m_axi_awcache (m_axi_awcache),
            .m_axi_awprot  (m_axi_awprot),
            .m_axi_wvalid  (m_axi_wvalid),
            .m_axi_wready  (m_axi_wready),
            .m_axi_wdata   (m_axi_wdata),
            .m_axi_wstrb   (m_axi_wstrb),
            .m_axi_wlast   (m_axi_wlast),
            .m_axi_bvalid  (m_axi_bvalid),
            .m_axi_bready  (m_axi_bready),
            .m_axi_bid     (m_axi_bid),
            .m_axi_bresp   (m_axi_bresp),
            .m_axi_arvalid (m_axi_arvalid),
            .m_axi_arready (m_axi_arready),
            .m_axi_arid    (m_axi_arid),
            .m_axi_araddr  (m_axi_araddr),
            .m_axi_arlen   (m_axi_arlen),
            .m_axi_arsize  (m_axi_arsize),
            .m_axi_arburst (m_axi_arburst),
            .m_axi_arlock  (m_axi_arlock),
            .m_axi_arcache (m_axi_arcache),
            .m_axi_arprot  (m_axi_arprot),
            .m_axi_rvalid  (m_axi_rvalid),
            .m_axi_rready  (m_axi_rready),
            .m_axi_rid     (m_axi_rid),
            .m_axi_rdata   (m_axi_rdata),
            .m_axi_rresp   (m_axi_rresp),
            .m_axi_rlast   (m_axi_rlast)
        );
    end
`endif

    // ------------------------------------------------------------------------
    // Host and memory models
    // ------------------------------------------------------------------------
    tb_axil_master #(
        .AW(`LV_AXIL_AW),
        .DW(`LV_AXIL_DW)
    ) u_host (
        .clk           (clk),
        .m_axil_awvalid(s_axil_awvalid),
        .m_axil_awready(s_axil_awready),
        .m_axil_awaddr (s_axil_awaddr),
        .m_axil_awprot (s_axil_awprot),
        .m_axil_wvalid (s_axil_wvalid),
        .m_axil_wready (s_axil_wready),
        .m_axil_wdata  (s_axil_wdata),
        .m_axil_wstrb  (s_axil_wstrb),
        .m_axil_bvalid (s_axil_bvalid),
        .m_axil_bready (s_axil_bready),
        .m_axil_bresp  (s_axil_bresp),
        .m_axil_arvalid(s_axil_arvalid),
        .m_axil_arready(s_axil_arready),
        .m_axil_araddr (s_axil_araddr),
        .m_axil_arprot (s_axil_arprot),
        .m_axil_rvalid (s_axil_rvalid),
        .m_axil_rready (s_axil_rready),
        .m_axil_rdata  (s_axil_rdata),
        .m_axil_rresp  (s_axil_rresp)
    );

    tb_axi_dram #(
        .DW(DW),
        .IW(IW),
        .AW(AW)
    ) u_dram (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axi_awvalid(m_axi_awvalid),
        .s_axi_awready(m_axi_awready),
        .s_axi_awid   (m_axi_awid),
        .s_axi_awaddr (m_axi_awaddr),
        .s_axi_awlen  (m_axi_awlen),
        .s_axi_awsize (m_axi_awsize),
        .s_axi_awburst(m_axi_awburst),
        .s_axi_wvalid (m_axi_wvalid),
        .s_axi_wready (m_axi_wready),
        .s_axi_wdata  (m_axi_wdata),
        .s_axi_wstrb  (m_axi_wstrb),
        .s_axi_wlast  (m_axi_wlast),
        .s_axi_bvalid (mem_bvalid),
        .s_axi_bready (mem_bready),
        .s_axi_bid    (mem_bid),
        .s_axi_bresp  (mem_bresp),
        .s_axi_arvalid(m_axi_arvalid),
        .s_axi_arready(m_axi_arready),
        .s_axi_arid   (m_axi_arid),
        .s_axi_araddr (m_axi_araddr),
        .s_axi_arlen  (m_axi_arlen),
        .s_axi_arsize (m_axi_arsize),
        .s_axi_arburst(m_axi_arburst),
        .s_axi_rvalid (m_axi_rvalid),
        .s_axi_rready (m_axi_rready),
        .s_axi_rid    (m_axi_rid),
        .s_axi_rdata  (m_axi_rdata),
        .s_axi_rresp  (m_axi_rresp),
        .s_axi_rlast  (m_axi_rlast)
    );

    // ------------------------------------------------------------------------
    // Write IDs and progress against the buffer layout
    // ------------------------------------------------------------------------
    logic [10:0] re_progress[2];

`ifdef LV_TB_EDGE
    assign re_progress[0] = u_dut.u_core.g_re[0].u_engine.progress;
    assign re_progress[1] = '0;
`else
    if (NUM_RE == 2) begin : g_progress_full
        assign re_progress[0] = g_full.u_dut.u_core.g_re[0].u_engine.progress;
        assign re_progress[1] = g_full.u_dut.u_core.g_re[1].u_engine.progress;
    end else begin : g_progress_core
        assign re_progress[0] = g_core.u_dut.g_re[0].u_engine.progress;
        assign re_progress[1] = '0;
    end
`endif

    tb_fence_mon #(
        .AW    (AW),
        .IW    (IW),
        .DW    (DW),
        .WATCH (1'b0),
        .LAYOUT(1'b1)
    ) u_layout (
        .clk      (clk),
        .rst_n    (rst_n),
        .arvalid  (m_axi_arvalid),
        .arready  (m_axi_arready),
        .araddr   (m_axi_araddr),
        .arlen    (m_axi_arlen),
        .awvalid  (m_axi_awvalid),
        .awready  (m_axi_awready),
        .awaddr   (m_axi_awaddr),
        .awlen    (m_axi_awlen),
        .awid     (m_axi_awid),
        .wvalid   (m_axi_wvalid),
        .wready   (m_axi_wready),
        .wstrb    (m_axi_wstrb),
        .wdata    (m_axi_wdata),
        .bvalid   (m_axi_bvalid),
        .bready   (m_axi_bready),
        .bid      (m_axi_bid),
        .progress0(re_progress[0]),
        .progress1(re_progress[1])
    );

    tb_write_once #(
        .AW(AW),
        .IW(IW),
        .DW(DW)
    ) u_once (
        .clk      (clk),
        .rst_n    (rst_n),
        .awvalid  (m_axi_awvalid),
        .awready  (m_axi_awready),
        .awaddr   (m_axi_awaddr),
        .awlen    (m_axi_awlen),
        .awid     (m_axi_awid),
        .wvalid   (m_axi_wvalid),
        .wready   (m_axi_wready),
        .wstrb    (m_axi_wstrb),
        .progress0(re_progress[0]),
        .progress1(re_progress[1])
    );

    // Write responses pass straight through unless a script holds them
    tb_wr_hold #(
        .AW(AW),
        .IW(IW),
        .DW(DW)
    ) u_hold (
        .clk       (clk),
        .rst_n     (rst_n),
        .awvalid   (m_axi_awvalid),
        .awready   (m_axi_awready),
        .awaddr    (m_axi_awaddr),
        .awlen     (m_axi_awlen),
        .awid      (m_axi_awid),
        .mem_bvalid(mem_bvalid),
        .mem_bready(mem_bready),
        .mem_bid   (mem_bid),
        .mem_bresp (mem_bresp),
        .dut_bvalid(m_axi_bvalid),
        .dut_bready(m_axi_bready),
        .dut_bid   (m_axi_bid),
        .dut_bresp (m_axi_bresp),
        .progress0 (re_progress[0]),
        .progress1 (re_progress[1])
    );

    tb_fill_mon #(
        .AW(AW),
        .IW(IW),
        .DW(DW)
    ) u_fill (
        .clk    (clk),
        .rst_n  (rst_n),
        .arvalid(m_axi_arvalid),
        .arready(m_axi_arready),
        .arid   (m_axi_arid),
        .rvalid (m_axi_rvalid),
        .rready (m_axi_rready),
        .rid    (m_axi_rid),
        .rlast  (m_axi_rlast),
        .awvalid(m_axi_awvalid),
        .awready(m_axi_awready),
        .awaddr (m_axi_awaddr),
        .awlen  (m_axi_awlen),
        .awid   (m_axi_awid),
        .wvalid (m_axi_wvalid),
        .wready (m_axi_wready),
        .wstrb  (m_axi_wstrb),
        .wdata  (m_axi_wdata),
        .bvalid (m_axi_bvalid),
        .bready (m_axi_bready),
        .bid    (m_axi_bid)
    );

    // ------------------------------------------------------------------------
    // Checks and watchdog
    // ------------------------------------------------------------------------
    function automatic void fail(string message);
        errors++;
        $error("%s", message);
    endfunction

    function automatic void pass();
        checks++;
    endfunction

    // Lines of a file in the run folder, counted for a test's own monitor
    function automatic int run_file_lines(string name, string monitor);
        string out_dir;
        string line;
        int fd;
        int count = 0;
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        fd = $fopen({out_dir, "/", name}, "r");
        if (fd == 0) begin
            fail({monitor, ": no ", name});
            return 0;
        end
        while ($fgets(line, fd) > 0) count++;
        $fclose(fd);
        return count;
    endfunction

    always @(posedge clk) begin
        if (cycles > max_cycles) begin
            $display("TEST FAILED watchdog: no end after %0d cycles", max_cycles);
            $fatal(1, "cycle watchdog expired");
        end
    end

    // Fixed attributes and requester indices of the memory port
`ifdef LV_TB_EDGE
    localparam logic [3:0] RID_UNUSED = `LV_RID_L2;
`else
    localparam logic [3:0] RID_UNUSED = `LV_RID_REF0;
`endif

    ar_attributes :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> m_axi_arlock == 1'b0 && m_axi_arcache == 4'b0011 &&
            m_axi_arprot == 3'b000)
    else $error("read attributes lock %b cache %b prot %b",
                $sampled(m_axi_arlock), $sampled(m_axi_arcache),
                $sampled(m_axi_arprot));

    aw_attributes :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> m_axi_awlock == 1'b0 && m_axi_awcache == 4'b0011 &&
            m_axi_awprot == 3'b000)
    else $error("write attributes lock %b cache %b prot %b",
                $sampled(m_axi_awlock), $sampled(m_axi_awcache),
                $sampled(m_axi_awprot));

    ar_requester :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> m_axi_arid[IW-1:2] <= `LV_RID_L2 &&
            m_axi_arid[IW-1:2] != RID_UNUSED && m_axi_arid[IW-1:2] != RID_UNUSED + 4'd1)
    else $error("read ID %h names no requester of this build", $sampled(m_axi_arid));

    aw_requester :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> m_axi_awid[IW-1:2] <= `LV_WID_RC0 + 4'd1)
    else $error("write ID %h names no requester", $sampled(m_axi_awid));

    // no memory transaction before a descriptor has been queued
    bit doorbell_seen = 1'b0;

    quiet_until_doorbell :
    assert property (@(posedge clk) disable iff (!rst_n)
        !doorbell_seen |-> !m_axi_arvalid && !m_axi_awvalid)
    else $error("memory transaction before any descriptor was queued");

    // no port accepts or presents a transfer while in reset
    reset_quiet :
    assert property (@(posedge clk)
        !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
            !s_axil_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
            !m_axi_bready && !m_axi_rready && !irq)
    else $error("a port is active during reset");

    irq_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
    else $error("irq unknown after reset");

    // ------------------------------------------------------------------------
    // Register shadow of the status rings
    // ------------------------------------------------------------------------
    logic [AW-1:0] stat_base[MAX_CTX];
    int unsigned   stat_size[MAX_CTX];
    logic [AW-1:0] desc_base[MAX_CTX];
    int unsigned   desc_size[MAX_CTX];
    int unsigned   fetch_next[MAX_CTX];
    int unsigned   fetch_bursts[MAX_CTX];
    int unsigned   stat_rd[MAX_CTX];
    int unsigned   stat_got[MAX_CTX];
    int unsigned   prod_index[MAX_CTX];
    int unsigned   produced[MAX_CTX];

    function automatic void shadow_reset();
        for (int c = 0; c < MAX_CTX; c++) begin
            stat_base[c] = '0;
            stat_size[c] = 0;
            desc_base[c] = '0;
            desc_size[c] = 0;
            fetch_next[c] = 0;
            fetch_bursts[c] = 0;
            stat_rd[c] = 0;
            stat_got[c] = 0;
            prod_index[c] = 0;
            produced[c] = 0;
        end
    endfunction

    function automatic bit pictures_in_flight();
        for (int c = 0; c < MAX_CTX; c++) begin
            if (produced[c] > stat_got[c]) return 1'b1;
        end
        return 1'b0;
    endfunction

    function automatic void shadow_write(logic [15:0] address, logic [31:0] value);
        int ctx;
        int offset;
        if (address < `LV_R_CTX_BASE) return;
        ctx = (address - `LV_R_CTX_BASE) / `LV_R_CTX_STRIDE;
        offset = (address - `LV_R_CTX_BASE) % `LV_R_CTX_STRIDE;
        if (ctx >= MAX_CTX) return;
        case (offset)
            `LV_RC_STAT_BASE_LO: stat_base[ctx][31:0] = value;
            `LV_RC_STAT_BASE_HI: stat_base[ctx][AW-1:32] = value[AW-33:0];
            `LV_RC_STAT_SIZE:    stat_size[ctx] = value;
            `LV_RC_DESC_BASE_LO: desc_base[ctx][31:0] = value;
            `LV_RC_DESC_BASE_HI: desc_base[ctx][AW-1:32] = value[AW-33:0];
            `LV_RC_DESC_PROD: begin
                produced[ctx] += (value - prod_index[ctx]) % (1 << `LV_RING_INDEX_W);
                prod_index[ctx] = value;
            end
            `LV_RC_DESC_SIZE: begin
                desc_size[ctx] = value;
                fetch_next[ctx] = 0;
                fetch_bursts[ctx] = 0;
            end
            default: ;
        endcase
    endfunction

    // ------------------------------------------------------------------------
    // Scheduler traffic: descriptor fetches and status writes
    // ------------------------------------------------------------------------
    // Descriptors are read in four 256-byte bursts and in ring order per
    // context; a status entry is one 64-byte burst inside its ring.
    int          fetch_errors = 0;
    int          fetches = 0;
    int          status_writes = 0;

    function automatic int ring_of(logic [AW-1:0] address, bit status, output int unsigned index);
        for (int c = 0; c < MAX_CTX; c++) begin
            logic [AW-1:0] base;
            int unsigned entries;
            int unsigned bytes;
            base = status ? stat_base[c] : desc_base[c];
            entries = status ? stat_size[c] : desc_size[c];
            bytes = status ? `LV_STATUS_BYTES : `LV_DESC_BYTES;
            // in 64 bits, because a ring may end exactly at 2^40
            if (entries != 0 && address >= base &&
                longint'(address) < longint'(base) + longint'(entries) * bytes) begin
                index = (address - base) / bytes;
                return c;
            end
        end
        return -1;
    endfunction

    always @(posedge clk) begin
        if (rst_n && m_axi_arvalid && m_axi_arready &&
            m_axi_arid[IW-1:2] == `LV_RID_SCHED) begin
            int ctx;
            int unsigned index;
            ctx = ring_of(m_axi_araddr, 1'b0, index);
            fetches++;
            if (ctx < 0) begin
                fetch_errors++;
                $error("descriptor read at %h outside every descriptor ring", m_axi_araddr);
            end else if ((int'(m_axi_arlen) + 1) * DW / 8 != 256 || m_axi_araddr[7:0] != 0) begin
                fetch_errors++;
                $error("descriptor read at %h is not one 256-byte block", m_axi_araddr);
            end else if (index != fetch_next[ctx] % desc_size[ctx]) begin
                fetch_errors++;
                $error("ctx %0d read descriptor %0d, next in order is %0d", ctx, index,
                       fetch_next[ctx] % desc_size[ctx]);
            end else begin
                fetch_bursts[ctx]++;
                if (fetch_bursts[ctx] == 4) begin
                    fetch_bursts[ctx] = 0;
                    fetch_next[ctx]++;
                end
            end
        end
        if (rst_n && m_axi_awvalid && m_axi_awready &&
            m_axi_awid[IW-1:2] == `LV_WID_SCHED) begin
            int ctx;
            int unsigned index;
            ctx = ring_of(m_axi_awaddr, 1'b1, index);
            status_writes++;
            if (ctx < 0 || m_axi_awaddr[5:0] != 0 ||
                (int'(m_axi_awlen) + 1) * DW / 8 != `LV_STATUS_BYTES) begin
                fetch_errors++;
                $error("status write at %h, %0d beats, is not one entry of a status ring",
                       m_axi_awaddr, m_axi_awlen + 1);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Expected status entries
    // ------------------------------------------------------------------------
    typedef struct {
        int                          ctx;
        int                          seq;
        logic [ST_WORDS*32-1:0]      words;
        logic [ST_WORDS*32-1:0]      masks;
        int                          total;
        logic [31:0]                 anyof;
        int                          width;
        int                          height;
        bit                          used;
    } status_exp_t;
    status_exp_t st_exp[$];

    task automatic load_status(string path);
        int fd;
        int count;
        status_exp_t entry;
        logic [31:0] word;
        logic [31:0] mask;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            fail({"cannot open ", path});
            return;
        end
        while ($fscanf(fd, "%d %d", entry.ctx, entry.seq) == 2) begin
            for (int w = 0; w < ST_WORDS; w++) begin
                count = $fscanf(fd, "%h %h", word, mask);
                entry.words[32*w+:32] = word;
                entry.masks[32*w+:32] = mask;
            end
            count = $fscanf(fd, "%d %h %d %d", entry.total, entry.anyof, entry.width,
                            entry.height);
            if (count != 4) fail({"unparsed line in ", path});
            entry.used = 1'b0;
            st_exp.push_back(entry);
        end
        $fclose(fd);
    endtask

    // ------------------------------------------------------------------------
    // Performance
    // ------------------------------------------------------------------------
    longint first_prod_cycle = -1;
    longint last_status_cycle = 0;
    longint total_mbs = 0;

    // ------------------------------------------------------------------------
    // Register access
    // ------------------------------------------------------------------------
    // Watchdog limit as last written, for the counted-cycle check of status
    // entries; a limit changed while pictures are in flight turns it off.
    longint unsigned wd_limit_value = `LV_WD_LIMIT_RESET;
    bit wd_limit_changed = 1'b0;

    task automatic reg_write(logic [15:0] address, logic [31:0] value);
        logic [1:0] resp;
        u_host.write(address, value, 4'hF, resp);
        shadow_write(address, value);
        if (address == `LV_R_WD_LIMIT) begin
            if (pictures_in_flight()) wd_limit_changed = 1'b1;
            wd_limit_value = value;
        end
        if (address >= `LV_R_CTX_BASE &&
            (address - `LV_R_CTX_BASE) % `LV_R_CTX_STRIDE == `LV_RC_DESC_PROD &&
            first_prod_cycle < 0)
            first_prod_cycle = cycles;
        if (address >= `LV_R_CTX_BASE &&
            (address - `LV_R_CTX_BASE) % `LV_R_CTX_STRIDE == `LV_RC_DESC_PROD)
            doorbell_seen = 1'b1;
        if (resp !== `LV_RESP_OKAY) fail($sformatf("write %h: response %b", address, resp));
        else pass();
    endtask

    task automatic reg_read(logic [15:0] address, output logic [31:0] value);
        logic [1:0] resp;
        u_host.read(address, value, resp);
        if (resp !== `LV_RESP_OKAY) fail($sformatf("read %h: response %b", address, resp));
        else if ($isunknown(value)) fail($sformatf("read %h: unknown data %h", address, value));
    endtask

    // Register handshakes: the cycle a write took both channels, and of a read
    longint lite_aw_cycle = -1;
    longint lite_w_only = -1;
    longint lite_w_cycle;
    longint lite_ar_cycle = -1;

    always @(posedge clk) begin
        if (s_axil_awvalid && s_axil_awready) lite_aw_cycle <= cycles;
        if (s_axil_wvalid && s_axil_wready) lite_w_only <= cycles;
        if (s_axil_arvalid && s_axil_arready) lite_ar_cycle <= cycles;
    end

    always_comb lite_w_cycle = lite_aw_cycle > lite_w_only ? lite_aw_cycle : lite_w_only;

    // ------------------------------------------------------------------------
    // Status collection
    // ------------------------------------------------------------------------
    bit use_irq = 1'b0;
    int poll_gap = 64;
    logic [31:0] saved_value = '0;
    longint unsigned marked_beats = 0;
    longint unsigned marked_bursts = 0;

    function automatic logic [15:0] ctx_reg(int ctx, int offset);
        return `LV_R_CTX_BASE + ctx * `LV_R_CTX_STRIDE + offset;
    endfunction

    // Counts and error map of one entry against each other and the picture size
    function automatic string status_rules(logic [ST_WORDS*32-1:0] seen, int width,
                                           int height);
        longint decoded;
        longint concealed;
        logic [319:0] map;
        longint rows;
        decoded = seen[32*`LV_ST_WORD_DECODED+:32];
        concealed = seen[32*`LV_ST_WORD_CONCEALED+:32];
        map = seen[32*`LV_ST_WORD_MAP0+:320];
        if (seen[`LV_ST_W0_RESULT] == `LV_RESULT_REJECTED ||
            seen[`LV_ST_W0_RESULT] == `LV_RESULT_FLUSHED) begin
            if (seen[ST_WORDS*32-1:32] != '0)
                return "words 1 to 15 of a rejected or flushed entry are not zero";
            return "";
        end
        if (decoded + concealed != longint'(width) * height)
            return $sformatf("decoded %0d plus concealed %0d is not the %0dx%0d MBs of the picture",
                             decoded, concealed, width, height);
        rows = 0;
        for (int r = 0; r < 320; r++) begin
            if (!map[r]) continue;
            if (r >= height)
                return $sformatf("error map bit %0d set in a picture of %0d MB rows", r, height);
            rows++;
        end
        if (rows > concealed)
            return $sformatf("%0d error map rows but %0d concealed MBs", rows, concealed);
        if (concealed > longint'(width) * rows)
            return $sformatf("%0d concealed MBs in %0d error map rows of %0d MBs", concealed, rows,
                             width);
        return "";
    endfunction

    task automatic check_entry(int ctx, int unsigned index);
        logic [AW-1:0] address;
        logic [ST_WORDS*32-1:0] seen;
        int found;
        int sum;
        found = -1;
        address = stat_base[ctx] + (index % stat_size[ctx]) * `LV_STATUS_BYTES;
        for (int w = 0; w < ST_WORDS; w++) seen[32*w+:32] = u_dram.peek32(address + 4 * w);
        for (int n = 0; n < st_exp.size(); n++) begin
            if (!st_exp[n].used && st_exp[n].ctx == ctx) begin
                found = n;
                break;
            end
        end
        total_mbs += seen[32*`LV_ST_WORD_DECODED+:32] + seen[32*`LV_ST_WORD_CONCEALED+:32];
        last_status_cycle = cycles;
        if (found < 0) begin
            fail($sformatf("ctx %0d: status entry %0d not expected, word 0 %h", ctx, index,
                           seen[31:0]));
            return;
        end
        st_exp[found].used = 1'b1;
        begin
            string problem;
            // An entry that the model leaves open, such as one whose write
            // is lost, holds older bytes and is not held to the rules
            problem = (st_exp[found].masks == '0) ? "" :
                status_rules(seen, st_exp[found].width, st_exp[found].height);
            if (problem == "" && u_fill.active &&
                seen[`LV_ST_W0_RESULT] == `LV_RESULT_TIMEOUT)
                problem = u_fill.abort_relations(seen[32*`LV_ST_WORD_DECODED+:32],
                                                 seen[32*`LV_ST_WORD_CONCEALED+:32],
                                                 seen[32*`LV_ST_WORD_MAP0+:320]);
            if (problem != "")
                fail($sformatf("ctx %0d status %0d: %s (map bits 63:0 %h)", ctx,
                               st_exp[found].seq, problem, seen[32*`LV_ST_WORD_MAP0+:64]));
            else pass();
        end
        for (int w = 0; w < ST_WORDS; w++) begin
            if (((seen[32*w+:32] ^ st_exp[found].words[32*w+:32]) &
                 st_exp[found].masks[32*w+:32]) != 0) begin
                fail($sformatf("ctx %0d status %0d word %0d: expected %h (mask %h), seen %h",
                               ctx, st_exp[found].seq, w, st_exp[found].words[32*w+:32],
                               st_exp[found].masks[32*w+:32], seen[32*w+:32]));
                return;
            end
        end
        sum = seen[32*`LV_ST_WORD_DECODED+:32] + seen[32*`LV_ST_WORD_CONCEALED+:32];
        if (st_exp[found].total != 0 && sum != st_exp[found].total) begin
            fail($sformatf("ctx %0d status %0d: decoded plus concealed %0d, expected %0d", ctx,
                           st_exp[found].seq, sum, st_exp[found].total));
            return;
        end
        // A picture stopped by the engine's watchdog has counted its budget
        if (seen[`LV_ST_W0_RESULT] == `LV_RESULT_TIMEOUT &&
            seen[32*`LV_ST_WORD_FLAGS+`LV_ERRF_WD_RE] && !wd_limit_changed &&
            wd_limit_value != 0) begin
            longint unsigned budget = wd_limit_value * longint'(sum);
            if (budget > 64'hFFFF_FFFF) budget = 64'hFFFF_FFFF;
            if (longint'(seen[32*`LV_ST_WORD_RE_CYCLES+:32]) < budget) begin
                fail($sformatf("ctx %0d status %0d: timed out after %0d counted cycles, budget %0d",
                               ctx, st_exp[found].seq, seen[32*`LV_ST_WORD_RE_CYCLES+:32],
                               budget));
                return;
            end
            pass();
        end
        if (st_exp[found].anyof != 0 &&
            (seen[32*`LV_ST_WORD_FLAGS+:32] & st_exp[found].anyof) == 0) begin
            fail($sformatf("ctx %0d status %0d: flags %h hold none of %h", ctx,
                           st_exp[found].seq, seen[32*`LV_ST_WORD_FLAGS+:32],
                           st_exp[found].anyof));
            return;
        end
        $display("[%0d] ctx %0d status %0d: result %0d reject %0d flags %h mbs %0d+%0d %s %0d,%0d",
                 cycles, ctx, st_exp[found].seq,
                 seen[`LV_ST_W0_RESULT], seen[`LV_ST_W0_REJECT], seen[63:32],
                 seen[32*`LV_ST_WORD_DECODED+:32], seen[32*`LV_ST_WORD_CONCEALED+:32], "cycles",
                 seen[32*`LV_ST_WORD_ED_CYCLES+:32], seen[32*`LV_ST_WORD_RE_CYCLES+:32]);
        pass();
    endtask

    task automatic collect(int ctx, int unsigned target);
        logic [31:0] value;
        int unsigned written;
        while (stat_got[ctx] < target) begin
            if (use_irq) begin
                while (irq !== 1'b1) @(posedge clk);
                reg_read(`LV_R_CTX_PENDING, value);
                if (!value[ctx]) begin
                    repeat (poll_gap) @(posedge clk);
                    continue;
                end
            end
            reg_read(ctx_reg(ctx, `LV_RC_STAT_WR), value);
            written = value[`LV_RING_INDEX_W-1:0];
            if (written == stat_rd[ctx]) begin
                repeat (poll_gap) @(posedge clk);
                continue;
            end
            while (stat_rd[ctx] != written) begin
                check_entry(ctx, stat_rd[ctx]);
                stat_rd[ctx] = (stat_rd[ctx] + 1) % (1 << `LV_RING_INDEX_W);
                stat_got[ctx]++;
            end
            reg_write(ctx_reg(ctx, `LV_RC_STAT_RD), stat_rd[ctx]);
            if (use_irq) reg_write(`LV_R_CTX_PENDING, 32'd1 << ctx);
        end
    endtask

    // ------------------------------------------------------------------------
    // Picture comparison
    // ------------------------------------------------------------------------
    int          pic_fd = 0;
    int          dump_fd = 0;
    bit          pic_have = 1'b0;
    int          pic_number;
    logic [AW-1:0] pic_addr;
    logic [255:0] pic_data;
    logic [31:0]  pic_mask;

    function automatic bit pic_next();
        if (pic_fd == 0) return 1'b0;
        pic_have = $fscanf(pic_fd, "%d %h %h %h", pic_number, pic_addr, pic_data, pic_mask) == 4;
        return pic_have;
    endfunction

    // values: compare with ffmpeg; otherwise only require every byte written
    task automatic check_picture(int number, bit values);
        int words;
        int bad;
        bit word_bad;
        logic [255:0] seen;
        words = 0;
        bad = 0;
        if (dump_fd != 0) $fdisplay(dump_fd, "# picture %0d", number);
        while (pic_have && pic_number < number) void'(pic_next());
        while (pic_have && pic_number == number) begin
            word_bad = 1'b0;
            for (int b = 0; b < 32; b++) begin
                // bytes outside the mask are not compared
                seen[8*b+:8] = pic_mask[b] ? u_dram.peek(pic_addr + b) : pic_data[8*b+:8];
                if (pic_mask[b] && (values ? seen[8*b+:8] !== pic_data[8*b+:8] :
                                    !u_dram.written(pic_addr + b)))
                    word_bad = 1'b1;
            end
            if (dump_fd != 0) $fdisplay(dump_fd, "%0d %h %h %h", number, pic_addr, seen, pic_mask);
            if (word_bad) begin
                if (bad < 4)
                    $display("picture %0d word %h: expected %h seen %h", number, pic_addr,
                             pic_data, seen);
                bad++;
            end
            words++;
            void'(pic_next());
        end
        if (words == 0) fail($sformatf("picture %0d: no expected data", number));
        else if (bad != 0)
            fail($sformatf("picture %0d: %0d of %0d words differ%s", number, bad, words,
                           values ? " from the expected picture" : " (never written)"));
        else begin
            $display("[%0d] picture %0d: %0d words %s", cycles, number, words,
                     values ? "match the expected picture" : "written");
            pass();
        end
    endtask

    // ------------------------------------------------------------------------
    // Reset with an optional access in the first cycle after it
    // ------------------------------------------------------------------------
    task automatic do_reset(int length, int access);
        logic [31:0] value;
        logic [1:0] resp;
        rst_n <= 1'b0;
        repeat (length) @(posedge clk);
        shadow_reset();
        doorbell_seen = 1'b0;
        wd_limit_value = `LV_WD_LIMIT_RESET;
        wd_limit_changed = 1'b0;
        case (access)
            1: begin
                fork
                    rst_n <= 1'b1;
                    u_host.read(`LV_R_ID, value, resp);
                join
                if (resp !== `LV_RESP_OKAY || value !== `LV_ID_VALUE)
                    fail($sformatf("first-cycle read of ID: %h response %b", value, resp));
                else pass();
            end
            2: begin
                fork
                    rst_n <= 1'b1;
                    u_host.write(`LV_R_WD_LIMIT, 32'h0000_1234, 4'hF, resp);
                join
                if (resp !== `LV_RESP_OKAY) fail($sformatf("first-cycle write: response %b", resp));
                reg_read(`LV_R_WD_LIMIT, value);
                if (value !== 32'h0000_1234)
                    fail($sformatf("first-cycle write of WD_LIMIT read back as %h", value));
                else pass();
            end
            default: rst_n <= 1'b1;
        endcase
    endtask

    // ------------------------------------------------------------------------
    // Command script
    // ------------------------------------------------------------------------
    string out_dir;

    // Descriptors that REFILL writes into a ring entry, from refill.hex:
    // context, ring index, then a memory word as in mem.hex
    typedef struct {
        int            ctx;
        int unsigned   index;
        logic [AW-1:0] address;
        logic [255:0]  data;
    } refill_word_t;
    refill_word_t refill_words[$];

    task automatic load_refills(string path);
        int fd;
        refill_word_t word;
        fd = $fopen(path, "r");
        if (fd == 0) return;
        while ($fscanf(fd, "%d %d %h %h", word.ctx, word.index, word.address, word.data) == 4)
            refill_words.push_back(word);
        $fclose(fd);
    endtask

    // Poll RC_DESC_CONS until the ring has room for the index, then write the
    // descriptor into its entry at once and ring the doorbell. The entry is
    // rewritten in the cycle the read returns, as software may do.
    task automatic refill(int ctx, int unsigned index);
        logic [31:0] value;
        int words = 0;
        if (desc_size[ctx] == 0) begin
            fail($sformatf("refill: ctx %0d has no descriptor ring", ctx));
            return;
        end
        do reg_read(ctx_reg(ctx, `LV_RC_DESC_CONS), value);
        while (((index - value) % (1 << `LV_RING_INDEX_W)) >= desc_size[ctx]);
        foreach (refill_words[n]) begin
            if (refill_words[n].ctx == ctx && refill_words[n].index == index) begin
                for (int b = 0; b < 32; b++)
                    u_dram.poke(refill_words[n].address + b, refill_words[n].data[8*b+:8]);
                words++;
            end
        end
        if (words != `LV_DESC_BYTES / 32)
            fail($sformatf("refill: %0d words of ctx %0d descriptor %0d in refill.hex", words,
                           ctx, index));
        $display("[%0d] refill: ctx %0d descriptor %0d after RC_DESC_CONS %0d", cycles, ctx,
                 index, value[`LV_RING_INDEX_W-1:0]);
        reg_write(ctx_reg(ctx, `LV_RC_DESC_PROD), (index + 1) % (1 << `LV_RING_INDEX_W));
    endtask

    task automatic load_memory(string path);
        int fd;
        logic [AW-1:0] address;
        logic [255:0] data;
        int words;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            fail({"cannot open ", path});
            return;
        end
        words = 0;
        while ($fscanf(fd, "%h %h", address, data) == 2) begin
            for (int b = 0; b < 32; b++) u_dram.poke(address + b, data[8*b+:8]);
            words++;
        end
        $fclose(fd);
        $display("memory image: %0d words", words);
    endtask

    task automatic load_regions(string path);
        int fd;
        string kind;
        logic [AW-1:0] low;
        logic [AW-1:0] high;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            fail({"cannot open ", path});
            return;
        end
        while ($fscanf(fd, "%s %h %h", kind, low, high) == 3) begin
            if (kind == "W") u_dram.writable.push_back('{low, high});
            else if (kind == "R") u_dram.readable.push_back('{low, high});
            else if (kind == "N") u_dram.forbidden.push_back('{low, high});
            else fail({"unknown region kind ", kind});
        end
        $fclose(fd);
    endtask

    // performance counters of the specification, read low word first
    task automatic report_counters();
        logic [31:0] busy;
        logic [31:0] mbs;
        logic [31:0] low;
        logic [31:0] high;
        logic [31:0] pics;
        logic [31:0] hits;
        logic [31:0] misses;
        logic [31:0] fills;
        logic [31:0] rws;
        reg_read(`LV_R_PERF_RE_BUSY, busy);
        reg_read(`LV_R_PERF_MBS, mbs);
        reg_read(`LV_R_PERF_PICS, pics);
        reg_read(`LV_R_PERF_BINS_LO, low);
        reg_read(`LV_R_PERF_BINS_HI, high);
        $display("PERF counters: re_busy=%0d mbs=%0d pics=%0d bins=%0d re_cycles_per_mb=%0.1f",
                 busy, mbs, pics, {high, low}, mbs == 0 ? 0.0 : real'(busy) / real'(mbs));
        reg_read(`LV_R_PERF_REF_BYTES_LO, low);
        reg_read(`LV_R_PERF_REF_BYTES_HI, high);
        reg_read(`LV_R_PERF_L2_HITS, hits);
        reg_read(`LV_R_PERF_L2_MISSES, misses);
        reg_read(`LV_R_PERF_L2_FILLS, fills);
        reg_read(`LV_R_PERF_STALL_RWS, rws);
        $display("PERF memory: ref_bytes=%0d l2_hits=%0d l2_misses=%0d l2_fills=%0d stall_rws=%0d",
                 {high, low}, hits, misses, fills, rws);
    endtask

    task automatic run_script(string path);
        int fd;
        int count;
        string command;
        string name;
        logic [63:0] a;
        logic [63:0] b;
        logic [63:0] c;
        logic [63:0] d;
        logic [63:0] e;
        logic [31:0] value;
        fd = $fopen(path, "r");
        if (fd == 0) begin
            fail({"cannot open ", path});
            return;
        end
        while ($fscanf(fd, "%s", command) == 1) begin
            if (command == "W") begin
                count = $fscanf(fd, "%h %h", a, b);
                reg_write(a[15:0], b[31:0]);
            end else if (command == "R") begin
                count = $fscanf(fd, "%h %h %h", a, b, c);
                reg_read(a[15:0], value);
                if (((value ^ b[31:0]) & c[31:0]) != 0)
                    fail($sformatf("read %h: expected %h mask %h, seen %h", a[15:0], b[31:0],
                                   c[31:0], value));
                else pass();
            end else if (command == "RANGE") begin
                // RANGE addr mask low high: the masked read value within [low, high]
                count = $fscanf(fd, "%h %h %h %h", a, b, c, d);
                reg_read(a[15:0], value);
                if ((value & b[31:0]) < c[31:0] || (value & b[31:0]) > d[31:0])
                    fail($sformatf("read %h: %h mask %h outside %h to %h", a[15:0], value,
                                   b[31:0], c[31:0], d[31:0]));
                else pass();
            end else if (command == "REFMARK") begin
                // REFMARK: start counting reference beats and L2 bursts at the memory
                marked_beats = u_dram.ref_read_beats;
                marked_bursts = u_dram.l2_read_bursts;
            end else if (command == "REFCHECK") begin
                // REFCHECK fills: R_PERF_REF_BYTES against the beats seen since REFMARK, and
                // with fills 1 R_PERF_L2_FILLS against the RID_L2 bursts
                count = $fscanf(fd, "%d", a);
                begin
                    logic [31:0] low;
                    logic [31:0] high;
                    longint unsigned bytes;
                    reg_read(`LV_R_PERF_REF_BYTES_LO, low);
                    reg_read(`LV_R_PERF_REF_BYTES_HI, high);
                    bytes = (u_dram.ref_read_beats - marked_beats) * (DW / 8);
                    if ({high, low} != bytes)
                        fail($sformatf("R_PERF_REF_BYTES %0d, the memory returned %0d", {high, low},
                                       bytes));
                    else pass();
                    if (a[0]) begin
                        reg_read(`LV_R_PERF_L2_FILLS, low);
                        if (longint'(low) != u_dram.l2_read_bursts - marked_bursts)
                            fail($sformatf("R_PERF_L2_FILLS %0d, the memory saw %0d L2 bursts",
                                           low, u_dram.l2_read_bursts - marked_bursts));
                        else pass();
                    end
                end
            end else if (command == "SAVE") begin
                // SAVE addr: keep a register value for RATIO
                count = $fscanf(fd, "%h", a);
                reg_read(a[15:0], saved_value);
                $display("SAVE %h = %0d", a[15:0], saved_value);
            end else if (command == "RATIO") begin
                // RATIO addr num den: the read value at most num/den of the saved one
                count = $fscanf(fd, "%h %d %d", a, b, c);
                reg_read(a[15:0], value);
                $display("RATIO %h = %0d against %0d saved (%0.3f)", a[15:0], value, saved_value,
                         saved_value == 0 ? 0.0 : real'(value) / real'(saved_value));
                if (saved_value == 0 || longint'(value) * c > longint'(saved_value) * b)
                    fail($sformatf("read %h: %0d is above %0d/%0d of %0d", a[15:0], value, b, c,
                                   saved_value));
                else pass();
            end else if (command == "WAIT") begin
                count = $fscanf(fd, "%d %d", a, b);
                collect(int'(a), int'(b));
            end else if (command == "PIC") begin
                count = $fscanf(fd, "%d", a);
                check_picture(int'(a), 1'b1);
            end else if (command == "PICW") begin
                count = $fscanf(fd, "%d", a);
                check_picture(int'(a), 1'b0);
            end else if (command == "POLL") begin
                // POLL addr value mask cycles: read until the masked value matches
                count = $fscanf(fd, "%h %h %h %d", a, b, c, d);
                begin
                    longint start;
                    start = cycles;
                    reg_read(a[15:0], value);
                    while (((value ^ b[31:0]) & c[31:0]) != 0 && cycles - start < longint'(d)) begin
                        repeat (poll_gap) @(posedge clk);
                        reg_read(a[15:0], value);
                    end
                    if (((value ^ b[31:0]) & c[31:0]) != 0)
                        fail($sformatf("poll %h: %h after %0d cycles, waiting for %h mask %h",
                                       a[15:0], value, d, b[31:0], c[31:0]));
                    else pass();
                end
            end else if (command == "RW") begin
                // RW addr data: a write and a read of one register presented in one
                // cycle; a read taken in the write's cycle or before returns the old value
                count = $fscanf(fd, "%h %h", a, b);
                begin
                    logic [31:0] old_value;
                    logic [31:0] seen;
                    logic [1:0]  resp;
                    logic [1:0]  write_resp;
                    reg_read(a[15:0], old_value);
                    u_host.write_read(a[15:0], b[31:0], write_resp, seen, resp);
                    shadow_write(a[15:0], b[31:0]);
                    if (a[15:0] == `LV_R_WD_LIMIT) begin
                        if (pictures_in_flight()) wd_limit_changed = 1'b1;
                        wd_limit_value = b[31:0];
                    end
                    if (write_resp !== `LV_RESP_OKAY)
                        fail($sformatf("write %h beside a read: response %b", a[15:0],
                                       write_resp));
                    else if (resp !== `LV_RESP_OKAY)
                        fail($sformatf("read %h beside a write: response %b", a[15:0], resp));
                    else if (lite_ar_cycle <= lite_w_cycle ? seen !== old_value : seen !== b[31:0])
                        fail($sformatf("read %h beside a write of %h: %h, value before %h",
                                       a[15:0], b[31:0], seen, old_value));
                    else begin
                        if (lite_ar_cycle == lite_w_cycle)
                            $display("[%0d] RW %h: read and write in one cycle", cycles, a[15:0]);
                        pass();
                    end
                end
            end else if (command == "WREPEAT") begin
                // WREPEAT addr data count: the same write, back to back
                count = $fscanf(fd, "%h %h %d", a, b, c);
                repeat (int'(c)) reg_write(a[15:0], b[31:0]);
            end else if (command == "PERF") begin
                report_counters();
            end else if (command == "IDLE") begin
                count = $fscanf(fd, "%d", a);
                repeat (int'(a)) @(posedge clk);
            end else if (command == "RESET") begin
                count = $fscanf(fd, "%d %d", a, b);
                do_reset(int'(a), int'(b));
            end else if (command == "MODE") begin
                count = $fscanf(fd, "%s", name);
                use_irq = name == "irq";
            end else if (command == "WDOG") begin
                count = $fscanf(fd, "%d", a);
                max_cycles = longint'(a);
            end else if (command == "DRAM") begin
                count = $fscanf(fd, "%s %d", name, a);
                if (name == "latency") u_dram.read_latency = int'(a);
                else if (name == "wlatency") u_dram.write_latency = int'(a);
                else if (name == "ready") u_dram.ready_pct = int'(a);
                else if (name == "data") u_dram.data_pct = int'(a);
                else if (name == "reorder") u_dram.reorder = a[0];
                else fail({"unknown DRAM setting ", name});
            end else if (command == "MEMRAND") begin
                // MEMRAND addr bytes seed: overwrite memory with random bytes
                count = $fscanf(fd, "%h %h %d", a, b, c);
                begin
                    logic [31:0] state;
                    state = c[31:0] ^ 32'h9e37_79b9;
                    for (longint i = 0; i < longint'(b); i++) begin
                        state = state * 32'd1664525 + 32'd1013904223;
                        u_dram.poke(a[AW-1:0] + AW'(i), state[31:24]);
                    end
                end
            end else if (command == "MEMWORD") begin
                // MEMWORD addr word: overwrite eight bytes, byte 0 from bits 7:0
                count = $fscanf(fd, "%h %h", a, b);
                for (int i = 0; i < 8; i++) begin
                    u_dram.poke(a[AW-1:0] + AW'(i), b[8*i+:8]);
                end
            end else if (command == "DRAMERR") begin
                count = $fscanf(fd, "%h %h %d %d %d", a, b, c, d, e);
                u_dram.add_error(a[AW-1:0], b[AW-1:0], c[0], d[0], e[1:0]);
            end else if (command == "DRAMERRN") begin
                // DRAMERRN low high rd wr resp percent count
                begin
                    int percent;
                    int limit;
                    count = $fscanf(fd, "%h %h %d %d %d %d %d", a, b, c, d, e, percent, limit);
                    u_dram.add_error_limited(a[AW-1:0], b[AW-1:0], c[0], d[0], e[1:0], percent,
                                             limit);
                end
            end else if (command == "DRAMCLR") begin
                u_dram.clear_errors();
            end else if (command == "BHOLD") begin
                // BHOLD row cycles records: hold the responses of RE writes to late rows
                count = $fscanf(fd, "%d %d %d", a, b, c);
                begin
                    string problem;
                    problem = u_hold.start(int'(a), longint'(b), c[0], doorbell_seen);
                    if (count != 3) problem = "BHOLD needs a row, cycles and a records flag";
                    if (problem != "") fail(problem);
                end
            end else if (command == "FILL") begin
                // FILL need: watch the abort fill of the one picture buffer
                count = $fscanf(fd, "%d", a);
                begin
                    string problem;
                    problem = u_fill.start(int'(a), doorbell_seen);
                    if (count != 1) problem = "FILL needs its requirement bits";
                    if (problem != "") fail(problem);
                end
            end else if (command == "AXIL") begin
                count = $fscanf(fd, "%d %d %d", a, b, c);
                u_host.order = int'(a);
                u_host.max_skew = int'(b);
                u_host.max_stall = int'(c);
            end else if (command == "REFILL") begin
                // REFILL ctx index: write the descriptor once its entry is free
                count = $fscanf(fd, "%d %d", a, b);
                refill(int'(a), int'(b));
            end else if (command == "END") begin
                break;
            end else begin
                fail({"unknown command ", command});
                break;
            end
        end
        $fclose(fd);
    endtask

    // ------------------------------------------------------------------------
    // Main
    // ------------------------------------------------------------------------
    initial begin
        int value;
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
        if ($value$plusargs("dram_latency=%d", value)) begin
            u_dram.read_latency = value;
            u_dram.write_latency = value;
        end
        if ($value$plusargs("dram_ready=%d", value)) u_dram.ready_pct = value;
        if ($test$plusargs("dram_trace")) u_dram.trace = 1'b1;
        shadow_reset();
        load_memory({out_dir, "/mem.hex"});
        load_status({out_dir, "/status.hex"});
        load_regions({out_dir, "/regions.txt"});
        load_refills({out_dir, "/refill.hex"});
        pic_fd = $fopen({out_dir, "/expect.hex"}, "r");
        if ($test$plusargs("dump_pictures")) dump_fd = $fopen({out_dir, "/seen.hex"}, "w");
        void'(pic_next());
        do_reset(16, 0);
        repeat (4) @(posedge clk);
        run_script({out_dir, "/cmd.txt"});

        foreach (st_exp[n]) begin
            if (!st_exp[n].used)
                fail($sformatf("ctx %0d status %0d never arrived", st_exp[n].ctx, st_exp[n].seq));
        end
        if (u_host.timeouts != 0) fail($sformatf("%0d register accesses timed out",
                                                 u_host.timeouts));
        if (u_dram.protocol_errors != 0) fail("AXI protocol errors on the memory port");
        if (u_dram.unknown_writes != 0)
            fail($sformatf("%0d write beats with unknown data", u_dram.unknown_writes));
        if (u_dram.region_errors != 0)
            fail($sformatf("%0d writes outside the buffers or into padding",
                           u_dram.region_errors));
        else if (u_dram.write_beats > 0) pass();
        if (u_layout.layout_errors != 0)
            fail($sformatf("%0d writes with the wrong requester or after progress passed them (%0d after progress)",
                           u_layout.layout_errors, u_layout.progress_errors));
        else if (u_layout.layout_beats > 0) pass();
        if (u_once.errors != 0)
            fail($sformatf("%0d picture buffer bytes written twice in one picture",
                           u_once.errors));
        else if (u_once.bytes_checked > 0) pass();
        if (fetch_errors != 0) fail($sformatf("%0d bad descriptor or status transfers",
                                              fetch_errors));
        else if (fetches > 0) pass();
        u_hold.finish(first_prod_cycle, wd_limit_value);
        u_fill.finish();
        if (total_mbs > 0 && first_prod_cycle >= 0)
            $display("PERF cycles=%0d mbs=%0d cycles_per_mb=%0.1f read_beats=%0d write_beats=%0d",
                     last_status_cycle - first_prod_cycle, total_mbs,
                     real'(last_status_cycle - first_prod_cycle) / real'(total_mbs),
                     u_dram.read_beats, u_dram.write_beats);
        if (dump_fd != 0) $fclose(dump_fd);
        if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
        else begin
            $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
            $fatal(1, "test failed");
        end
        $finish;
    end

endmodule

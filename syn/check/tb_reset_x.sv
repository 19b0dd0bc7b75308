// ============================================================================
// tb_reset_x.sv : netlist control outputs known after reset from X
// ============================================================================
`timescale 1ns / 1ps

module tb_reset_x;

    localparam int DW = 128;
    localparam int RESET_CYCLES = 16;
    localparam int IDLE_CYCLES = 32;
    localparam int DATA_W = 313;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    // ------------------------------------------------------------------------
    // Netlist with idle inputs
    // ------------------------------------------------------------------------
    wire          s_axil_awready;
    wire          s_axil_wready;
    wire          s_axil_bvalid;
    wire [   1:0] s_axil_bresp;
    wire          s_axil_arready;
    wire          s_axil_rvalid;
    wire [  31:0] s_axil_rdata;
    wire [   1:0] s_axil_rresp;
    wire          irq;
    wire          m_axi_awvalid;
    wire [   5:0] m_axi_awid;
    wire [  39:0] m_axi_awaddr;
    wire [   7:0] m_axi_awlen;
    wire [   2:0] m_axi_awsize;
    wire [   1:0] m_axi_awburst;
    wire          m_axi_awlock;
    wire [   3:0] m_axi_awcache;
    wire [   2:0] m_axi_awprot;
    wire          m_axi_wvalid;
    wire [DW-1:0] m_axi_wdata;
    wire [DW/8-1:0] m_axi_wstrb;
    wire          m_axi_wlast;
    wire          m_axi_bready;
    wire          m_axi_arvalid;
    wire [   5:0] m_axi_arid;
    wire [  39:0] m_axi_araddr;
    wire [   7:0] m_axi_arlen;
    wire [   2:0] m_axi_arsize;
    wire [   1:0] m_axi_arburst;
    wire          m_axi_arlock;
    wire [   3:0] m_axi_arcache;
    wire [   2:0] m_axi_arprot;
    wire          m_axi_rready;

    lv_vdec_edge u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axil_awvalid(1'b0),
        .s_axil_awready(s_axil_awready),
        .s_axil_awaddr ('0),
        .s_axil_awprot (3'd0),
        .s_axil_wvalid (1'b0),
        .s_axil_wready (s_axil_wready),
        .s_axil_wdata  ('0),
        .s_axil_wstrb  ('0),
        .s_axil_bvalid (s_axil_bvalid),
        .s_axil_bready (1'b1),
        .s_axil_bresp  (s_axil_bresp),
        .s_axil_arvalid(1'b0),
        .s_axil_arready(s_axil_arready),
        .s_axil_araddr ('0),
        .s_axil_arprot (3'd0),
        .s_axil_rvalid (s_axil_rvalid),
        .s_axil_rready (1'b1),
        .s_axil_rdata  (s_axil_rdata),
        .s_axil_rresp  (s_axil_rresp),
        .irq           (irq),
        .m_axi_awvalid (m_axi_awvalid),
        .m_axi_awready (1'b1),
        .m_axi_awid    (m_axi_awid),
        .m_axi_awaddr  (m_axi_awaddr),
        .m_axi_awlen   (m_axi_awlen),
        .m_axi_awsize  (m_axi_awsize),
        .m_axi_awburst (m_axi_awburst),
        .m_axi_awlock  (m_axi_awlock),
        .m_axi_awcache (m_axi_awcache),
        .m_axi_awprot  (m_axi_awprot),
        .m_axi_wvalid  (m_axi_wvalid),
        .m_axi_wready  (1'b1),
        .m_axi_wdata   (m_axi_wdata),
        .m_axi_wstrb   (m_axi_wstrb),
        .m_axi_wlast   (m_axi_wlast),
        .m_axi_bvalid  (1'b0),
        .m_axi_bready  (m_axi_bready),
        .m_axi_bid     (6'd0),
        .m_axi_bresp   (2'd0),
        .m_axi_arvalid (m_axi_arvalid),
        .m_axi_arready (1'b1),
        .m_axi_arid    (m_axi_arid),
        .m_axi_araddr  (m_axi_araddr),
        .m_axi_arlen   (m_axi_arlen),
        .m_axi_arsize  (m_axi_arsize),
        .m_axi_arburst (m_axi_arburst),
        .m_axi_arlock  (m_axi_arlock),
        .m_axi_arcache (m_axi_arcache),
        .m_axi_arprot  (m_axi_arprot),
        .m_axi_rvalid  (1'b0),
        .m_axi_rready  (m_axi_rready),
        .m_axi_rid     (6'd0),
        .m_axi_rdata   ('0),
        .m_axi_rresp   (2'd0),
        .m_axi_rlast   (1'b0)
    );

    // ------------------------------------------------------------------------
    // Control outputs, and the data outputs for the record
    // ------------------------------------------------------------------------
    wire [12:0] control = {
        s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq,
        m_axi_awvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready, m_axi_arvalid, m_axi_rready,
        m_axi_awlock
    };
    string control_names[13] = '{
        "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
        "irq", "m_axi_awvalid", "m_axi_wvalid", "m_axi_wlast", "m_axi_bready",
        "m_axi_arvalid", "m_axi_rready", "m_axi_awlock"
    };
    wire [DATA_W-1:0] data = {
        s_axil_bresp, s_axil_rdata, s_axil_rresp, m_axi_awid, m_axi_awaddr, m_axi_awlen,
        m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot, m_axi_wdata, m_axi_wstrb,
        m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
        m_axi_arcache, m_axi_arprot
    };

    int checks = 0;
    int errors = 0;

    task automatic check_control(input string when);
        for (int i = 0; i < 13; i++) begin
            checks++;
            if ($isunknown(control[12-i])) begin
                errors++;
                $display("X on %s %s", control_names[i], when);
            end
        end
    endtask

    initial begin
        int unknown_data;
        $display("control outputs at the start: %b", control);
        repeat (RESET_CYCLES) @(posedge clk);
        #0.5 check_control("at the end of reset");
        rst_n = 1'b1;
        repeat (IDLE_CYCLES) begin
            @(posedge clk);
            #0.5 check_control("after reset");
        end
        unknown_data = 0;
        foreach (data[i]) unknown_data += $isunknown(data[i]);
        $display("data output bits still unknown after reset: %0d of %0d", unknown_data,
                 $bits(data));
        if (errors == 0) begin
            $display("TEST PASSED checks=%0d", checks);
        end else begin
            $display("TEST FAILED errors=%0d of %0d checks", errors, checks);
            $fatal(1, "control outputs unknown after reset");
        end
        $finish;
    end

endmodule

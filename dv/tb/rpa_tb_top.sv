module rpa_tb_top #(
    parameter int NumEngines = rpa_tb_pkg::NumCopies  // 1 for the netlist build
);
  import rpa_pkg::*;
  import rpa_tb_pkg::*;
  import rpa_tb_tests_pkg::*;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  rpa_tb_ctrl_if ctrl[NumCopies] (.clk(clk));
  rpa_tb_port_cfg_if port_cfg[NumCopies] ();

  // ENGINE COPIES AND MEMORY PORTS
  for (genvar copy = 0; copy < NumEngines; copy++) begin : g_copy
    logic                 arvalid;
    logic                 arready;
    logic [  IdWidth-1:0] arid;
    logic [AddrWidth-1:0] araddr;
    logic [          7:0] arlen;
    logic [          2:0] arsize;
    logic [          1:0] arburst;
    logic [          3:0] arcache;
    logic [          2:0] arprot;
    logic                 rvalid;
    logic                 rready;
    logic [  IdWidth-1:0] rid;
    logic [DataWidth-1:0] rdata;
    logic [          1:0] rresp;
    logic                 rlast;
    logic                 awvalid;
    logic                 awready;
    logic [  IdWidth-1:0] awid;
    logic [AddrWidth-1:0] awaddr;
    logic [          7:0] awlen;
    logic [          2:0] awsize;
    logic [          1:0] awburst;
    logic [          3:0] awcache;
    logic [          2:0] awprot;
    logic                 wvalid;
    logic                 wready;
    logic [DataWidth-1:0] wdata;
    logic [StrbWidth-1:0] wstrb;
    logic                 wlast;
    logic                 bvalid;
    logic                 bready;
    logic [  IdWidth-1:0] bid;
    logic [          1:0] bresp;

    rpa_top u_dut (
        .clk          (clk),
        .rst_n        (ctrl[copy].rst_n),
        .s_apb_psel   (ctrl[copy].psel),
        .s_apb_penable(ctrl[copy].penable),
        .s_apb_pwrite (ctrl[copy].pwrite),
        .s_apb_paddr  (ctrl[copy].paddr),
        .s_apb_pwdata (ctrl[copy].pwdata),
        .s_apb_pstrb  (ctrl[copy].pstrb),
        .s_apb_pprot  (ctrl[copy].pprot),
        .s_apb_prdata (ctrl[copy].prdata),
        .s_apb_pready (ctrl[copy].pready),
        .s_apb_pslverr(ctrl[copy].pslverr),
        .m_axi_arvalid(arvalid),
        .m_axi_arready(arready),
        .m_axi_arid   (arid),
        .m_axi_araddr (araddr),
        .m_axi_arlen  (arlen),
        .m_axi_arsize (arsize),
        .m_axi_arburst(arburst),
        .m_axi_arcache(arcache),
        .m_axi_arprot (arprot),
        .m_axi_rvalid (rvalid),
        .m_axi_rready (rready),
        .m_axi_rid    (rid),
        .m_axi_rdata  (rdata),
        .m_axi_rresp  (rresp),
        .m_axi_rlast  (rlast),
        .m_axi_awvalid(awvalid),
        .m_axi_awready(awready),
        .m_axi_awid   (awid),
        .m_axi_awaddr (awaddr),
        .m_axi_awlen  (awlen),
        .m_axi_awsize (awsize),
        .m_axi_awburst(awburst),
        .m_axi_awcache(awcache),
        .m_axi_awprot (awprot),
        .m_axi_wvalid (wvalid),
        .m_axi_wready (wready),
        .m_axi_wdata  (wdata),
        .m_axi_wstrb  (wstrb),
        .m_axi_wlast  (wlast),
        .m_axi_bvalid (bvalid),
        .m_axi_bready (bready),
        .m_axi_bid    (bid),
        .m_axi_bresp  (bresp),
        .irq          (ctrl[copy].irq)
    );

    rpa_tb_axi_mem #(
        .Port(copy)
    ) u_mem (
        .clk    (clk),
        .rst_n  (ctrl[copy].rst_n),
        .cfg    (port_cfg[copy]),
        .arvalid(arvalid),
        .arready(arready),
        .arid   (arid),
        .araddr (araddr),
        .arlen  (arlen),
        .arsize (arsize),
        .arburst(arburst),
        .arcache(arcache),
        .arprot (arprot),
        .rvalid (rvalid),
        .rready (rready),
        .rid    (rid),
        .rdata  (rdata),
        .rresp  (rresp),
        .rlast  (rlast),
        .awvalid(awvalid),
        .awready(awready),
        .awid   (awid),
        .awaddr (awaddr),
        .awlen  (awlen),
        .awsize (awsize),
        .awburst(awburst),
        .awcache(awcache),
        .awprot (awprot),
        .wvalid (wvalid),
        .wready (wready),
        .wdata  (wdata),
        .wstrb  (wstrb),
        .wlast  (wlast),
        .bvalid (bvalid),
        .bready (bready),
        .bid    (bid),
        .bresp  (bresp)
    );

    // Outputs are checked from the second reset edge on, because a
    // synchronous reset takes one edge to reach them.
    int unsigned reset_edges = 0;

    always @(posedge clk) reset_edges <= ctrl[copy].rst_n ? 0 : reset_edges + 1;

    a_reset_quiet :
    assert property (@(posedge clk) reset_edges != 0 && !ctrl[copy].rst_n |->
      !ctrl[copy].pready && !arvalid && !rready && !awvalid && !wvalid && !bready && !ctrl[copy].irq);
  end

  // COPIES WITHOUT AN ENGINE
  // An APB access to such a copy never completes, so a test that uses it
  // fails on the driver time-out.
  for (genvar copy = NumEngines; copy < NumCopies; copy++) begin : g_absent
    assign ctrl[copy].prdata  = '0;
    assign ctrl[copy].pready  = 1'b0;
    assign ctrl[copy].pslverr = 1'b0;
    assign ctrl[copy].irq     = 1'b0;
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > watchdog_cycles)
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_cycles);
  end

  // TEST SEQUENCE
  initial begin
    string name;
    rpa_tb_env env;
    rpa_tb_test test;
    ctrl[0].rst_n = 1'b0;
    ctrl[1].rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=<name> given");
    void'($value$plusargs("JSON=%s", json_path));
    env  = new(ctrl[0], ctrl[1], port_cfg[0], port_cfg[1]);
    test = create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("TEST %s start", name);
    test.run();
    if (error_count != 0) $fatal(1, "TEST %s FAILED with %0d errors", name, error_count);
    $display("TEST %s PASSED after %0d cycles", name, cycle_count);
    $finish;
  end

endmodule

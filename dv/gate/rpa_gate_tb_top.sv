module rpa_gate_tb_top;
  import rpa_pkg::*;
  import rpa_tb_pkg::*;
  import rpa_tb_tests_pkg::*;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  // Both control interfaces exist because the environment is built for two
  // copies. Only copy 0 has an engine, and copy 1 stays in reset untouched.
  rpa_tb_ctrl_if ctrl[NumCopies] (.clk(clk));
  rpa_tb_port_cfg_if port_cfg[NumCopies] ();

  // MEMORY PORT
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

  // NETLIST
  rpa_top u_dut (
      .clk          (clk),
      .rst_n        (ctrl[0].rst_n),
      .s_apb_psel   (ctrl[0].psel),
      .s_apb_penable(ctrl[0].penable),
      .s_apb_pwrite (ctrl[0].pwrite),
      .s_apb_paddr  (ctrl[0].paddr),
      .s_apb_pwdata (ctrl[0].pwdata),
      .s_apb_pstrb  (ctrl[0].pstrb),
      .s_apb_pprot  (ctrl[0].pprot),
      .s_apb_prdata (ctrl[0].prdata),
      .s_apb_pready (ctrl[0].pready),
      .s_apb_pslverr(ctrl[0].pslverr),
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
      .irq          (ctrl[0].irq)
  );

  rpa_tb_axi_mem #(
      .Port(0)
  ) u_mem (
      .clk    (clk),
      .rst_n  (ctrl[0].rst_n),
      .cfg    (port_cfg[0]),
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

  assign ctrl[1].prdata  = '0;
  assign ctrl[1].pready  = 1'b0;
  assign ctrl[1].pslverr = 1'b0;
  assign ctrl[1].irq     = 1'b0;

  // RESET OUTPUTS
  int unsigned reset_edges = 0;

  always @(posedge clk) reset_edges <= ctrl[0].rst_n ? 0 : reset_edges + 1;

  a_reset_quiet :
  assert property (@(posedge clk) reset_edges != 0 && !ctrl[0].rst_n |->
    !ctrl[0].pready && !arvalid && !rready && !awvalid && !wvalid && !bready && !ctrl[0].irq);

  // WATCHDOG
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > watchdog_cycles)
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_cycles);
  end

  // JOB
  initial begin
    rpa_tb_env env;
    rpa_tb_job job;
    int outstanding;
    ctrl[0].rst_n = 1'b0;
    ctrl[1].rst_n = 1'b0;
    watchdog_cycles = 100_000;
    env = new(ctrl[0], ctrl[1], port_cfg[0], port_cfg[1]);
    $display("TEST gate start");

    env.reset_copy(0, 10);
    env.apb[0].expect_read(AddrId, IdValue, "ID");
    env.busy_port(0);

    job = env.builder.attention("gate_fp8_d128_g3", 0, OpNorm, Fp8, 128, 3, 5, 45);
    env.run_job(job);

    if (env.board.jobs_checked != 1)
      tb_error($sformatf("%0d jobs checked, the test submitted 1", env.board.jobs_checked));
    outstanding = tb_port_outstanding(0);
    if (outstanding != 0) tb_error($sformatf("%0d read bursts still outstanding", outstanding));
    if (error_count != 0) $fatal(1, "TEST gate FAILED with %0d errors", error_count);
    $display("TEST gate PASSED after %0d cycles", cycle_count);
    $finish;
  end

endmodule

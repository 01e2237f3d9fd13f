`timescale 1ns / 1ps

module rpa_gate_reset_tb;

  localparam int ApbAddrWidth = 12;
  localparam int IdWidth = 3;
  localparam int AddrWidth = 40;
  localparam int DataWidth = 256;
  localparam int StrbWidth = 32;

  localparam int ResetCycles = 4;
  localparam int ReadyTimeout = 16;
  localparam int IdleCycles = 32;

  localparam bit [11:0] AddrId = 12'h000;
  localparam bit [11:0] AddrQueue = 12'h004;
  localparam bit [11:0] AddrIrqStatus = 12'h010;
  localparam bit [11:0] AddrIrqEnable = 12'h014;
  localparam bit [11:0] AddrRefused = 12'h018;
  localparam bit [11:0] AddrCntCycles = 12'h020;
  localparam bit [11:0] AddrCntRbeats = 12'h024;
  localparam bit [11:0] AddrCntScore = 12'h028;
  localparam bit [11:0] AddrJobStatus = 12'h100;
  localparam bit [31:0] IdValue = 32'h5250_4131;
  localparam bit [31:0] QueueCountMask = 32'h0100_001F;  // occupied entries and full flag

  reg clk = 1'b0;

  always #5 clk = ~clk;

  // PORTS
  reg                     rst_n = 1'b0;
  reg                     psel = 1'b0;
  reg                     penable = 1'b0;
  reg                     pwrite = 1'b0;
  reg  [ApbAddrWidth-1:0] paddr = '0;
  reg  [            31:0] pwdata = '0;
  reg  [             3:0] pstrb = '0;
  reg  [             2:0] pprot = '0;
  wire [            31:0] prdata;
  wire                    pready;
  wire                    pslverr;
  wire                    arvalid;
  wire [     IdWidth-1:0] arid;
  wire [   AddrWidth-1:0] araddr;
  wire [             7:0] arlen;
  wire [             2:0] arsize;
  wire [             1:0] arburst;
  wire [             3:0] arcache;
  wire [             2:0] arprot;
  wire                    rready;
  wire                    awvalid;
  wire [     IdWidth-1:0] awid;
  wire [   AddrWidth-1:0] awaddr;
  wire [             7:0] awlen;
  wire [             2:0] awsize;
  wire [             1:0] awburst;
  wire [             3:0] awcache;
  wire [             2:0] awprot;
  wire                    wvalid;
  wire [   DataWidth-1:0] wdata;
  wire [   StrbWidth-1:0] wstrb;
  wire                    wlast;
  wire                    bready;
  wire                    irq;

  // The memory side is idle, so every input of the engine is a known constant.
  rpa_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_pstrb  (pstrb),
      .s_apb_pprot  (pprot),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(1'b1),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (rready),
      .m_axi_rid    ({IdWidth{1'b0}}),
      .m_axi_rdata  ({DataWidth{1'b0}}),
      .m_axi_rresp  (2'b00),
      .m_axi_rlast  (1'b0),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(1'b1),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (1'b1),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (bready),
      .m_axi_bid    ({IdWidth{1'b0}}),
      .m_axi_bresp  (2'b00),
      .irq          (irq)
  );

  // CHECKS
  integer errors = 0;
  integer cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic expect_known(input [8*16-1:0] name, input value);
    if (value !== 1'b0 && value !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR [%0d] %0s is %b", cycle, name, value);
    end
  endtask

  task automatic expect_level(input [8*16-1:0] name, input value, input expected);
    if (value !== expected) begin
      errors = errors + 1;
      $display("ERROR [%0d] %0s is %b, expected %b", cycle, name, value, expected);
    end
  endtask

  task automatic check_controls_known;
    begin
      expect_known("s_apb_pready", pready);
      expect_known("s_apb_pslverr", pslverr);
      expect_known("m_axi_arvalid", arvalid);
      expect_known("m_axi_rready", rready);
      expect_known("m_axi_awvalid", awvalid);
      expect_known("m_axi_wvalid", wvalid);
      expect_known("m_axi_bready", bready);
      expect_known("irq", irq);
    end
  endtask

  task automatic check_in_reset;
    begin
      check_controls_known;
      expect_level("s_apb_pready", pready, 1'b0);
      expect_level("m_axi_arvalid", arvalid, 1'b0);
      expect_level("m_axi_rready", rready, 1'b0);
      expect_level("m_axi_awvalid", awvalid, 1'b0);
      expect_level("m_axi_wvalid", wvalid, 1'b0);
      expect_level("m_axi_bready", bready, 1'b0);
      expect_level("irq", irq, 1'b0);
    end
  endtask

  // No job is queued after reset, so nothing is read or written and no
  // interrupt is pending. R stays ready in every cycle outside reset.
  task automatic check_idle;
    begin
      check_controls_known;
      expect_level("m_axi_arvalid", arvalid, 1'b0);
      expect_level("m_axi_rready", rready, 1'b1);
      expect_level("m_axi_awvalid", awvalid, 1'b0);
      expect_level("m_axi_wvalid", wvalid, 1'b0);
      expect_level("irq", irq, 1'b0);
    end
  endtask

  // Inputs change on the falling edge and outputs are checked 1 ns before
  // the rising edge, so no check races the netlist.
  task automatic next_cycle;
    begin
      @(negedge clk);
      #4;
    end
  endtask

  // APB READ
  // The caller drives the setup phase, so the first read can start in the
  // same cycle that rst_n rises.
  task automatic finish_read(input [11:0] addr, output [31:0] data, output slverr);
    integer waited;
    begin
      #4;
      check_idle;
      @(negedge clk);
      penable = 1'b1;
      waited  = 0;
      #4;
      check_idle;
      while (pready !== 1'b1 && waited < ReadyTimeout) begin
        next_cycle;
        check_idle;
        waited = waited + 1;
      end
      if (pready !== 1'b1) begin
        errors = errors + 1;
        $display("ERROR [%0d] read of 0x%03h never completed", cycle, addr);
      end
      data   = prdata;
      slverr = pslverr;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic start_read(input [11:0] addr);
    begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = addr;
    end
  endtask

  task automatic expect_read(input [11:0] addr, input [31:0] mask, input [31:0] expected);
    reg [31:0] data;
    reg slverr;
    begin
      @(negedge clk);
      start_read(addr);
      finish_read(addr, data, slverr);
      check_read(addr, data, slverr, mask, expected);
    end
  endtask

  task automatic check_read(input [11:0] addr, input [31:0] data, input slverr, input [31:0] mask,
                            input [31:0] expected);
    begin
      if ((^data) === 1'bx || slverr !== 1'b0 || (data & mask) !== expected) begin
        errors = errors + 1;
        $display(
            "ERROR [%0d] read of 0x%03h: data 0x%08h PSLVERR %b, expected 0x%08h under mask 0x%08h",
            cycle, addr, data, slverr, expected, mask);
      end
    end
  endtask

  // SEQUENCE
  initial begin
    reg [31:0] data;
    reg slverr;
    integer index;

    // reset from an unknown state
    // A synchronous reset needs one edge to reach the outputs, so the checks
    // start in the second cycle.
    for (index = 0; index < ResetCycles; index = index + 1) begin
      next_cycle;
      check_in_reset;
    end

    // read ID in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    start_read(AddrId);
    finish_read(AddrId, data, slverr);
    check_read(AddrId, data, slverr, 32'hFFFF_FFFF, IdValue);

    // registers with a reset value
    expect_read(AddrIrqStatus, 32'hFFFF_FFFF, 32'h0);
    expect_read(AddrIrqEnable, 32'hFFFF_FFFF, 32'h0);
    expect_read(AddrQueue, QueueCountMask, 32'h0);
    expect_read(AddrRefused, 32'hFFFF_FFFF, 32'h0);
    expect_read(AddrCntCycles, 32'hFFFF_FFFF, 32'h0);
    expect_read(AddrCntRbeats, 32'hFFFF_FFFF, 32'h0);
    expect_read(AddrCntScore, 32'hFFFF_FFFF, 32'h0);
    for (index = 0; index < 16; index = index + 1) begin
      expect_read(AddrJobStatus + 4 * index, 32'hFFFF_FFFF, 32'h0);
    end

    // idle port
    for (index = 0; index < IdleCycles; index = index + 1) begin
      next_cycle;
      check_idle;
    end

    if (errors != 0) $fatal(1, "TEST gate_reset FAILED with %0d errors", errors);
    $display("TEST gate_reset PASSED after %0d cycles", cycle);
    $finish;
  end

endmodule

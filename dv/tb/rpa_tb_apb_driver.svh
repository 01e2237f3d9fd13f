typedef struct {
  bit        write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [3:0]  strb;
  bit [31:0] rdata;
  bit        slverr;
} apb_transfer_t;

class rpa_tb_apb_driver;
  virtual rpa_tb_ctrl_if vif;
  int copy;
  bit busy;
  int ready_timeout = 64;

  function new(virtual rpa_tb_ctrl_if vif, int copy);
    this.vif = vif;
    this.copy = copy;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  task automatic cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  task automatic setup(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'($urandom);
    vif.pstrb = write ? strb : 4'b0000;
    vif.pprot = 3'($urandom);
  endtask

  task automatic finish(output bit [31:0] rdata, output bit slverr);
    int waited = 0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    do begin
      @(negedge vif.clk);
      if (++waited > ready_timeout) begin
        tb_error($sformatf("copy %0d: APB access to 0x%03h never completed", copy, vif.paddr));
        break;
      end
    end while (!vif.done);
    rdata = vif.done_rdata;
    slverr = vif.done_slverr;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
  endtask

  task automatic access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                         output bit [31:0] rdata, output bit slverr);
    while (busy) @(negedge vif.clk);
    busy = 1'b1;
    @(negedge vif.clk);
    setup(write, addr, wdata, strb);
    finish(rdata, slverr);
    busy = 1'b0;
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    access (1'b1, addr, data, 4'b1111, unused, slverr);
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    access (1'b0, addr, 32'h0, 4'b0000, data, slverr);
  endtask

  task automatic write_ok(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr)
      tb_error($sformatf("copy %0d: write 0x%08h to 0x%03h got PSLVERR", copy, data, addr));
  endtask

  task automatic read_ok(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) tb_error($sformatf("copy %0d: read of 0x%03h got PSLVERR", copy, addr));
  endtask

  task automatic expect_read(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    read_ok(addr, data);
    if (data !== expected)
      tb_error(
          $sformatf(
          "copy %0d: %s (0x%03h) reads 0x%08h, expected 0x%08h", copy, what, addr, data, expected));
  endtask

  // Runs the transfers back to back, psel staying high from one access phase
  // into the next setup phase. With reset_hold above zero, reset is held for
  // that many cycles first and the first setup phase is the cycle in which
  // rst_n rises.
  task automatic chain(ref apb_transfer_t transfers[$], input int reset_hold = 0);
    while (busy) @(negedge vif.clk);
    busy = 1'b1;
    @(negedge vif.clk);
    if (reset_hold > 0) begin
      vif.rst_n = 1'b0;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      cycles(reset_hold);
      vif.rst_n = 1'b1;
    end
    foreach (transfers[i]) begin
      setup(transfers[i].write, transfers[i].addr, transfers[i].wdata, transfers[i].strb);
      finish(transfers[i].rdata, transfers[i].slverr);
    end
    busy = 1'b0;
  endtask

  // Holds reset for the given cycles. With access_after set, an access
  // starts in the same cycle that rst_n rises.
  task automatic reset(int hold, bit access_after = 0, bit write = 0, bit [11:0] addr = 0,
                       bit [31:0] wdata = 0, output bit [31:0] rdata, output bit slverr);
    while (busy) @(negedge vif.clk);
    busy = 1'b1;
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    cycles(hold);
    vif.rst_n = 1'b1;
    rdata = '0;
    slverr = 1'b0;
    if (access_after) begin
      setup(write, addr, wdata, 4'b1111);
      finish(rdata, slverr);
    end
    busy = 1'b0;
  endtask
endclass

interface rpa_tb_ctrl_if (
    input logic clk
);
  import rpa_pkg::*;

  logic                    rst_n;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [            31:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  // COMPLETED TRANSFER
  // Sampled on the edge, so the driver never races the design for pready.
  logic                    done;
  logic [            31:0] done_rdata;
  logic                    done_slverr;

  always @(posedge clk) begin
    done <= psel && penable && pready;
    done_rdata <= prdata;
    done_slverr <= pslverr;
  end

  // ACCESS MONITOR
  // The cycle numbers match cycle_count of the testbench package. An access
  // phase is counted from psel and penable alone, so a phase held across
  // the release of reset starts again in the first cycle after it.
  longint                  cycle = 0;
  bit                      log_accesses = 0;
  longint                  access_cycles[$];  // first access-phase cycle of every access
  logic [ApbAddrWidth-1:0] access_addrs[$];
  longint                  irq_rises[$];  // first cycle of every irq pulse
  longint                  irq_falls[$];
  longint                  ready_checked = 0;
  longint                  ready_wrong = 0;  // pready off the one-wait-state pattern
  longint                  reset_checked = 0;
  longint                  reset_driven = 0;  // rst_n low and pready or irq high
  longint                  reset_regs_checked = 0;
  longint                  reset_regs = 0;  // prdata or pslverr set after a reset edge
  bit                      first_phase = 0;
  bit                      rst_n_before = 1;  // no edge before the first cycle
  bit                      irq_before = 0;
  bit                      ready_expected;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_checked++;
      if (pready || irq) reset_driven++;
      first_phase = 1'b0;
    end else begin
      ready_expected = 1'b0;
      if (psel && penable) begin
        ready_expected = first_phase;
        if (!first_phase && log_accesses) begin
          access_cycles.push_back(cycle);
          access_addrs.push_back(paddr);
        end
        first_phase = !first_phase;
      end else first_phase = 1'b0;
      ready_checked++;
      if (pready !== ready_expected) ready_wrong++;
    end
    if (!rst_n_before) begin
      reset_regs_checked++;
      if (prdata !== '0 || pslverr !== 1'b0) reset_regs++;
    end
    if (irq === 1'b1 && !irq_before && log_accesses) irq_rises.push_back(cycle);
    if (irq !== 1'b1 && irq_before && log_accesses) irq_falls.push_back(cycle);
    rst_n_before <= rst_n;
    irq_before <= irq === 1'b1;
  end

endinterface

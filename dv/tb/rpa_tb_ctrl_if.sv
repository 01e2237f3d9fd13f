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

endinterface

// Read port of a staging ring. Data follows one cycle after the enable.
interface rpa_stage_if;
  import rpa_pkg::*;

  logic                      ren;
  logic [StageAddrWidth-1:0] addr;
  data_t                     rdata;

  modport owner(input ren, input addr, output rdata);
  modport reader(output ren, output addr, input rdata);
endinterface

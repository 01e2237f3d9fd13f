// Read port of a staging ring: one row of all sixteen macros, data one cycle after the enable.
interface rpa_stage_if #(
    parameter int unsigned ReadWidth = rpa_pkg::StageReadWidth
);
  import rpa_pkg::*;

  logic                     ren;
  logic [StageRowWidth-1:0] addr;
  logic [    ReadWidth-1:0] rdata;

  modport owner(input ren, input addr, output rdata);
  modport reader(output ren, output addr, input rdata);
endinterface

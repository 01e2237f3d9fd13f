// RAM wrapper rule: a cycle never reads the word that it writes.
module rpa_ram_1r1w_chk #(
    parameter int unsigned AddrWidth = 8
) (
    input logic                 clk,
    input logic                 we,
    input logic [AddrWidth-1:0] waddr,
    input logic                 re,
    input logic [AddrWidth-1:0] raddr
);

  no_read_during_write :
  assert property (@(posedge clk) we && re |-> waddr != raddr);

  write_address_known :
  assert property (@(posedge clk) we |-> !$isunknown(waddr));

  read_address_known :
  assert property (@(posedge clk) re |-> !$isunknown(raddr));

endmodule

bind rpa_ram_1r1w rpa_ram_1r1w_chk #(
    .AddrWidth (AddrWidth)
) u_ram_chk (
    .clk   (clk),
    .we    (we),
    .waddr (waddr),
    .re    (re),
    .raddr (raddr)
);

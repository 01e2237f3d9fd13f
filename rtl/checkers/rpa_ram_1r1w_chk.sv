// RAM wrapper rules: a cycle never reads the word that it writes, and read data is not held.
module rpa_ram_1r1w_chk #(
    parameter int unsigned AddrWidth = 8,
    parameter int unsigned Width = 64
) (
    input logic                 clk,
    input logic                 we,
    input logic [AddrWidth-1:0] waddr,
    input logic                 re,
    input logic [AddrWidth-1:0] raddr,
    input logic [Width-1:0]     rdata
);

  no_read_during_write :
  assert property (@(posedge clk) we && re |-> waddr != raddr);

  write_address_known :
  assert property (@(posedge clk) we |-> !$isunknown(waddr));

  read_address_known :
  assert property (@(posedge clk) re |-> !$isunknown(raddr));

  // IDLE READ DATA
  // Noise on a narrow RAM can match the last read word by chance, so the
  // check fires only after enough matching idle cycles in a row to push that
  // chance below 2^-64.
  localparam int unsigned HeldLimit = (64 + Width - 1) / Width;
  localparam int unsigned CountWidth = $clog2(HeldLimit + 1);

  logic                  read_q;  // rdata is the word of a read
  logic [Width-1:0]      read_data;
  logic                  held;
  logic [CountWidth-1:0] held_count;

  assign held = !read_q && rdata == read_data;

  always_ff @(posedge clk) begin
    read_q <= re;
    if (read_q) read_data <= rdata;
    if (!read_q) begin
      if (!held) held_count <= '0;
      else if (held_count < CountWidth'(HeldLimit)) held_count <= held_count + 1'b1;
    end
  end

  idle_read_data_not_held :
  assert property (@(posedge clk) held |-> 32'(held_count) + 1 < HeldLimit);

endmodule

bind rpa_ram_1r1w rpa_ram_1r1w_chk #(
    .AddrWidth (AddrWidth),
    .Width     (Width)
) u_ram_chk (
    .clk   (clk),
    .we    (we),
    .waddr (waddr),
    .re    (re),
    .raddr (raddr),
    .rdata (rdata)
);

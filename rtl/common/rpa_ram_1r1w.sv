// One-read one-write RAM with a registered read port, mapped to 128x64 register-file macros.
module rpa_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,

    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [Width-1:0]     wdata,

    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [Width-1:0]     rdata
);

`ifdef RPA_MACROS
  // MACRO TILING
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowSelWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  logic [PaddedWidth-1:0] wdata_padded;
  logic [Rows-1:0][PaddedWidth-1:0] rdata_rows;
  logic [RowSelWidth-1:0] read_row_q;
  logic [RowSelWidth-1:0] write_row;
  logic [RowSelWidth-1:0] read_row;

  assign wdata_padded = PaddedWidth'(wdata);

  if (Rows > 1) begin : g_row_select
    assign write_row = waddr[AddrWidth-1:MacroAddrWidth];
    assign read_row  = raddr[AddrWidth-1:MacroAddrWidth];
  end else begin : g_row_single
    assign write_row = '0;
    assign read_row  = '0;
  end

  always_ff @(posedge clk) begin
    if (re) read_row_q <= read_row;
  end

  for (genvar row = 0; row < Rows; row++) begin : g_rows
    for (genvar column = 0; column < Columns; column++) begin : g_columns
      fakeregfile_128x64 u_macro (
          .rclk      (clk),
          .ren_in    (re && (read_row == RowSelWidth'(row))),
          .raddr_in  (MacroAddrWidth'(raddr)),
          .rdata_out (rdata_rows[row][column*MacroWidth+:MacroWidth]),
          .wclk      (clk),
          .wen_in    (we && (write_row == RowSelWidth'(row))),
          .waddr_in  (MacroAddrWidth'(waddr)),
          .wdata_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
          .wmask_in  ({MacroWidth{1'b1}})
      );
    end
  end

  assign rdata = rdata_rows[read_row_q][Width-1:0];
`else
  // BEHAVIOURAL ARRAY
  logic [Width-1:0] memory[Depth];

  always_ff @(posedge clk) begin
    if (we) memory[waddr] <= wdata;
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= memory[raddr];
  end
`endif

endmodule

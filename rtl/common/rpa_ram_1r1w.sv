// One-read one-write RAM with a registered read port and a bit write mask, tiled from register-file macros.
module rpa_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256,
    parameter int unsigned MacroDepth = 128,  // 64 or 128 rows of 64 bits
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,

    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [Width-1:0]     wdata,
    input  logic [Width-1:0]     wmask,

    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [Width-1:0]     rdata
);

`ifdef RPA_MACROS
  // MACRO TILING
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowSelWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  logic [PaddedWidth-1:0] wdata_padded;
  logic [PaddedWidth-1:0] wmask_padded;
  logic [Rows-1:0][PaddedWidth-1:0] rdata_rows;
  logic [RowSelWidth-1:0] read_row_q;
  logic [RowSelWidth-1:0] write_row;
  logic [RowSelWidth-1:0] read_row;
  logic [MacroAddrWidth-1:0] macro_waddr;
  logic [MacroAddrWidth-1:0] macro_raddr;

  assign wdata_padded = PaddedWidth'(wdata);
  assign wmask_padded = PaddedWidth'(wmask);

  if (Rows > 1) begin : g_row_select
    assign write_row   = waddr[AddrWidth-1:MacroAddrWidth];
    assign read_row    = raddr[AddrWidth-1:MacroAddrWidth];
    assign macro_waddr = waddr[MacroAddrWidth-1:0];
    assign macro_raddr = raddr[MacroAddrWidth-1:0];

    always_ff @(posedge clk) begin
      if (re) read_row_q <= read_row;
    end
  end else begin : g_row_single
    // A single row has no row register. Its one-bit select would start at a
    // random value and pick a row that does not exist until the first read.
    assign write_row   = '0;
    assign read_row    = '0;
    assign read_row_q  = '0;
    assign macro_waddr = MacroAddrWidth'(waddr);
    assign macro_raddr = MacroAddrWidth'(raddr);
  end

  for (genvar row = 0; row < Rows; row++) begin : g_rows
    for (genvar column = 0; column < Columns; column++) begin : g_columns
      if (MacroDepth == 64) begin : g_64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (re && (read_row == RowSelWidth'(row))),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_rows[row][column*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (we && (write_row == RowSelWidth'(row))),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in (wmask_padded[column*MacroWidth+:MacroWidth])
        );
      end else begin : g_128
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (re && (read_row == RowSelWidth'(row))),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_rows[row][column*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (we && (write_row == RowSelWidth'(row))),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in (wmask_padded[column*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  assign rdata = rdata_rows[read_row_q][Width-1:0];
`else
  // BEHAVIOURAL ARRAY
  logic [Width-1:0] memory[Depth];

  always_ff @(posedge clk) begin
    if (we) memory[waddr] <= (memory[waddr] & ~wmask) | (wdata & wmask);
  end

`ifdef SYNTHESIS
  always_ff @(posedge clk) begin
    if (re) rdata <= memory[raddr];
  end
`else
  // IDLE READ NOISE
  // Read data is noise in every cycle that does not follow a read, as in the
  // macro models. Yosys defines SYNTHESIS and keeps the plain registered read.
  // The generator is private and starts from the random initial value of its
  // state in Verilator, because $urandom would shift the random sequence of
  // the testbench.
  localparam int unsigned NoiseWords = (Width + 63) / 64;
  localparam logic [63:0] Golden = 64'h9E37_79B9_7F4A_7C15;

  logic [63:0] noise_state;

  function automatic logic [63:0] mix(logic [63:0] value);
    logic [63:0] bits = value;
    bits = (bits ^ (bits >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    bits = (bits ^ (bits >> 27)) * 64'h94D0_49BB_1331_11EB;
    return bits ^ (bits >> 31);
  endfunction

  function automatic logic [Width-1:0] noise(logic [63:0] state);
    logic [Width-1:0] bits = '0;
    for (int word = 0; word < NoiseWords; word++) bits = Width'({bits, mix(state + 64'(word) * Golden)});
    return bits;
  endfunction

  always_ff @(posedge clk) begin
    noise_state <= noise_state + 64'(NoiseWords) * Golden;
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= memory[raddr];
    else rdata <= noise(noise_state);
  end
`endif
`endif

endmodule

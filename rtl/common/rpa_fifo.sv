// Synchronous flip-flop FIFO with valid/ready on both sides.
module rpa_fifo #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,

    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [Width-1:0]      in_data,

    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [Width-1:0]      out_data,

    output logic [CountWidth-1:0] count
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] entries[Depth];
  logic [PtrWidth-1:0] read_ptr;
  logic [PtrWidth-1:0] write_ptr;
  logic push;
  logic pop;

  assign in_ready  = (count != CountWidth'(Depth));
  assign out_valid = (count != '0);
  assign out_data  = entries[read_ptr];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= (write_ptr == PtrWidth'(Depth - 1)) ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= (read_ptr == PtrWidth'(Depth - 1)) ? '0 : read_ptr + 1'b1;
      count <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= in_data;
  end

endmodule

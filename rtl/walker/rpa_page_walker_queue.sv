// Read command queue of the page walker, with removal of a failed job's commands.
module rpa_page_walker_queue
  import rpa_pkg::*;
#(
    parameter int unsigned Depth = 8,  // power of two
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    // PUSH
    input logic    in_valid,
    input logic    in_live,
    input rd_cmd_t in_cmd,

    // FAILURE
    input logic kill,
    input tag_t kill_tag,

    // COMMAND LINK
    output logic    out_valid,
    input  logic    out_ready,
    output rd_cmd_t out_cmd,

    output logic                  pop,
    output logic [CountWidth-1:0] count
);

  rd_cmd_t                entries    [Depth];
  logic    [   Depth-1:0] live;
  logic    [PtrWidth-1:0] read_ptr;
  logic    [PtrWidth-1:0] write_ptr;
  logic                   head_valid;

  assign head_valid = (count != '0);
  assign out_valid  = head_valid && live[read_ptr];
  assign out_cmd    = entries[read_ptr];

  // Dead entries leave the head without a handshake.
  assign pop = head_valid && (!live[read_ptr] || out_ready);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (in_valid) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
      count <= count + CountWidth'(in_valid) - CountWidth'(pop);
    end
  end

  // LIVE FLAGS
  // The head stays live because it may already be presented on the link.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (kill && (entries[slot].tag == kill_tag) && (entries[slot].kind != RD_END)
            && !(head_valid && (read_ptr == PtrWidth'(slot)))) begin
          live[slot] <= 1'b0;
        end
      end
      if (in_valid) live[write_ptr] <= in_live;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (in_valid) entries[write_ptr] <= in_cmd;
  end

endmodule

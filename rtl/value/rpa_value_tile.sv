// Double-buffered probability tile written by the softmax and read one head at a time.
module rpa_value_tile
  import rpa_pkg::*;
#(
    localparam int unsigned Buffers = 2
) (
    input logic clk,

    // SOFTMAX WRITES
    input logic  we,
    input logic  wbuf,
    input head_t whead,
    input row_t  wtoken,
    input logic  wpair,
    input prob_t wprob0,
    input prob_t wprob1,

    // HEAD READ
    input  logic                   rbuf,
    input  head_t                  rhead,
    output prob_t [PageTokens-1:0] rprobs
);

  // Declared packed to keep synthesis from inferring a memory for the tile.
  prob_t [Buffers-1:0][NumHeads-1:0][PageTokens-1:0] tile;
  head_t pair_head;

  assign pair_head = whead + head_t'(1);

  // WRITE PORT
  always_ff @(posedge clk) begin
    if (we) begin
      tile[wbuf][whead][wtoken] <= wprob0;
      if (wpair) tile[wbuf][pair_head][wtoken] <= wprob1;
    end
  end

  // READ PORT
  always_comb begin
    for (int token = 0; token < PageTokens; token++) begin
      rprobs[token] = tile[rbuf][rhead][token];
    end
  end

endmodule

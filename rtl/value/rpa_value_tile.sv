// Double-buffered probability tile in eight register-file macros, read one head at a time.
module rpa_value_tile
  import rpa_pkg::*;
#(
    localparam int unsigned Macros = 8,
    localparam int unsigned Depth = 16,  // two buffers of eight heads
    localparam int unsigned TileAddrWidth = $clog2(Depth),
    localparam int unsigned MacroSelWidth = $clog2(Macros),
    localparam int unsigned FractionWidth = ProbSigWidth - 1,
    localparam int unsigned StoredWidth = 1 + ProbExpWidth + FractionWidth,
    localparam int unsigned WordWidth = 2 * StoredWidth,
    localparam int unsigned WriteLanes = 2
) (
    input logic clk,

    // SOFTMAX WRITES
    input logic  [WriteLanes-1:0] we,
    input logic                   wbuf,
    input head_t [WriteLanes-1:0] whead,
    input row_t  [WriteLanes-1:0] wtoken,
    input prob_t [WriteLanes-1:0] wprob,

    // HEAD READ, DATA ONE CYCLE LATER
    input  logic                   re,
    input  logic                   rbuf,
    input  head_t                  rhead,
    input  row_t                   rrotate,  // lane m takes the probability at position m - rrotate
    output prob_t [PageTokens-1:0] rprobs
);

  // Token t of head h sits in macro (t / 2 + h) mod 8, in word half t mod 2, at row
  // {buffer, h}. Heads h and h + 1 of one token then land in two macros, and tokens 2i
  // and 2i + 1 of one head share a word, so either pair of softmax writes takes one
  // write per macro. A read of head h returns token t at position (t + 2 h) mod 16.

  // STORED FORM
  // A word half keeps a probability in 32 bits. The leading significand bit is left
  // out, because it is set exactly when the probability is not zero. A zero or a
  // token that is not attended carries no exponent, so its exponent field holds the
  // attended bit instead.
  typedef struct packed {
    logic                     zero;
    logic [ProbExpWidth-1:0]  nexp;
    logic [FractionWidth-1:0] fraction;
  } stored_t;

  function automatic stored_t store(input prob_t prob);
    stored_t stored;
    stored.zero = prob.zero || !prob.attended;
    stored.nexp = stored.zero ? ProbExpWidth'(prob.attended) : prob.nexp;
    stored.fraction = stored.zero ? '0 : prob.sig[FractionWidth-1:0];
    return stored;
  endfunction

  function automatic prob_t restore(input stored_t stored);
    prob_t prob;
    prob.attended = !stored.zero || stored.nexp[0];
    prob.zero = stored.zero;
    prob.nexp = stored.zero ? '0 : stored.nexp;
    prob.sig = {!stored.zero, stored.fraction};
    return prob;
  endfunction

  logic [WriteLanes-1:0][MacroSelWidth-1:0] target;
  stored_t [WriteLanes-1:0] wstored;
  logic [Macros-1:0][WordWidth-1:0] macro_rdata;
  row_t rotate_q;

  for (genvar lane = 0; lane < WriteLanes; lane++) begin : g_target
    assign target[lane]  = wtoken[lane][RowWidth-1:1] + MacroSelWidth'(whead[lane]);
    assign wstored[lane] = store(wprob[lane]);
  end

  // MACROS
  for (genvar macro = 0; macro < Macros; macro++) begin : g_macro
    logic [WriteLanes-1:0] hit;
    logic macro_we;
    logic [TileAddrWidth-1:0] macro_waddr;
    logic [WordWidth-1:0] macro_wdata;
    logic [WordWidth-1:0] macro_wmask;

    for (genvar lane = 0; lane < WriteLanes; lane++) begin : g_hit
      assign hit[lane] = we[lane] && (target[lane] == MacroSelWidth'(macro));
    end

    assign macro_we = |hit;
    assign macro_waddr = hit[0] ? {wbuf, whead[0]} : {wbuf, whead[1]};

    for (genvar half = 0; half < 2; half++) begin : g_half
      logic from_first;
      logic from_second;

      assign from_first = hit[0] && (wtoken[0][0] == 1'(half));
      assign from_second = hit[1] && (wtoken[1][0] == 1'(half));
      assign macro_wdata[half*StoredWidth+:StoredWidth] = from_first ? wstored[0] : wstored[1];
      assign macro_wmask[half*StoredWidth+:StoredWidth] = {StoredWidth{from_first || from_second}};
    end

    rpa_ram_1r1w #(
        .Depth     (Depth),
        .Width     (WordWidth),
        .MacroDepth(StageRows)
    ) u_ram (
        .clk  (clk),
        .we   (macro_we),
        .waddr(macro_waddr),
        .wdata(macro_wdata),
        .wmask(macro_wmask),
        .re   (re),
        .raddr({rbuf, rhead}),
        .rdata(macro_rdata[macro])
    );
  end

  always_ff @(posedge clk) begin
    if (re) rotate_q <= rrotate;
  end

  // ROTATION
  stored_t [RowWidth:0][PageTokens-1:0] level;

  for (genvar position = 0; position < PageTokens; position++) begin : g_unpack
    assign level[0][position] = macro_rdata[position/2][(position%2)*StoredWidth+:StoredWidth];
  end

  for (genvar step = 0; step < RowWidth; step++) begin : g_rotate
    for (genvar position = 0; position < PageTokens; position++) begin : g_position
      localparam int unsigned Source = (position + PageTokens - (1 << step)) % PageTokens;
      assign level[step+1][position] = rotate_q[step] ? level[step][Source] : level[step][position];
    end
  end

  for (genvar position = 0; position < PageTokens; position++) begin : g_restore
    assign rprobs[position] = restore(level[RowWidth][position]);
  end

endmodule

// Running maximum of each head and the page buffer reads for the exponentials, by head pair.
module rpa_softmax_reader
  import rpa_pkg::*;
  import rpa_softmax_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,  // job end
    input logic [HeadCountWidth-1:0] heads,

    // COMPLETE HEAD PAIRS
    input  logic   group_valid,
    output logic   group_take,
    input  group_t group,

    // P TILE ALLOCATION
    input  logic [1:0] tile_free,
    output logic       allocate,   // the first head pair of a page takes a tile
    output logic       alloc_tile,

    // PAGE START CONTEXT OF THE HEAD PAIR
    output logic                              start,
    output logic                              start_page_first,
    output logic                              start_tile,
    output shift_t [Lanes-1:0]                start_shift,
    output logic   [Lanes-1:0]                start_fresh,
    output shift_t [Lanes-1:0]                group_shift,       // held while the pair is read
    output logic   [Lanes-1:0][NexpWidth-1:0] group_nexp,

    // PAGE BUFFER READ PORT
    output logic                     buffer_re,
    output logic [WordAddrWidth-1:0] buffer_raddr,
    output logic                     release_valid,
    output logic                     release_bank,

    // EXPONENTIAL INPUT, ALIGNED WITH THE READ DATA
    output logic                    exp_valid,
    output logic    [    Lanes-1:0] exp_masked,
    output runmax_t [    Lanes-1:0] exp_runmax,
    output logic    [PairWidth-1:0] exp_pair,
    output row_t                    exp_token,
    output logic                    exp_present1,
    output logic                    exp_tile,
    output logic                    exp_page_last,
    output logic                    busy,

    // HEAD STATE
    output runmax_t [NumHeads-1:0] runmax,
    output logic    [NumHeads-1:0] empty,
    output logic    [NumHeads-1:0] poison
);

  localparam row_t LastToken = row_t'(PageTokens - 1);
  localparam int unsigned RiseWidth = RunMaxWidth + 1;
  localparam int unsigned DepthWidth = FloorWidth + 1;
  localparam int unsigned NexpCutoff = (1 << ProbExpWidth) - 1;

  typedef logic signed [RiseWidth-1:0] rise_t;
  typedef logic signed [DepthWidth-1:0] depth_t;

  // ISSUE STATE
  logic reading;
  logic tile;  // tile of the page being read
  row_t issue_token;
  logic issue_last;
  logic [PairWidth-1:0] read_pair;
  logic read_bank;
  logic read_page_last;
  row_t read_row_first;
  row_t read_row_last;
  logic [Lanes-1:0] read_present;
  runmax_t [Lanes-1:0] read_runmax;

  assign issue_last = reading && issue_token == LastToken;
  assign start_page_first = group.pair == '0;
  assign start = group_valid && (!reading || issue_last)
      && (!start_page_first || tile_free[alloc_tile]);
  assign group_take = start;
  assign allocate = start && start_page_first;
  assign start_tile = start_page_first ? alloc_tile : tile;

  // PAGE START OF EACH LANE
  runmax_t [Lanes-1:0] start_runmax;
  logic [Lanes-1:0] start_present;
  logic [Lanes-1:0] start_live;
  logic [Lanes-1:0] start_poison;
  logic [Lanes-1:0][NexpWidth-1:0] start_nexp;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    head_t head;
    runmax_t previous;
    lane_bounds_t bounds;
    rise_t rise;
    depth_t depth_ceiling;
    depth_t depth_previous;
    depth_t depth;
    logic raise;

    assign head = {group.pair, 1'(lane)};
    assign bounds = group.lanes[lane];
    assign previous = runmax[head];
    assign start_present[lane] = HeadCountWidth'(head) < heads;
    assign start_live[lane] = start_present[lane] && bounds.live;
    assign start_poison[lane] = start_present[lane] && bounds.poison;

    // The probability exponent of the page's largest score is formed from
    // both candidates at once, so it does not wait for the maximum.
    assign rise = rise_t'(bounds.ceiling) - rise_t'(previous);
    assign depth_ceiling = depth_t'(bounds.ceiling) - depth_t'(bounds.floor);
    assign depth_previous = depth_t'(previous) - depth_t'(bounds.floor);
    assign raise = empty[head] || rise > 0;
    assign depth = raise ? depth_ceiling : depth_previous;

    always_comb begin
      start_runmax[lane] = raise ? bounds.ceiling : previous;
      start_fresh[lane]  = start_live[lane] && empty[head];
      start_shift[lane]  = '0;
      if (start_live[lane] && !empty[head] && rise > 0) begin
        start_shift[lane] = (rise > rise_t'(ShiftMax)) ? shift_t'(ShiftMax) : shift_t'(rise);
      end
      if (depth < 0) start_nexp[lane] = '0;
      else if (depth >= depth_t'(NexpCutoff)) start_nexp[lane] = NexpWidth'(NexpCutoff);
      else start_nexp[lane] = NexpWidth'(depth);
    end
  end

  // HEAD STATE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      runmax <= '0;
      empty  <= '1;
      poison <= '0;
    end else if (start) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (start_live[lane]) begin
          runmax[{group.pair, 1'(lane)}] <= start_runmax[lane];
          empty[{group.pair, 1'(lane)}]  <= 1'b0;
        end
        if (start_poison[lane]) poison[{group.pair, 1'(lane)}] <= 1'b1;
      end
    end
  end

  // ISSUE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reading     <= 1'b0;
      issue_token <= '0;
      tile        <= 1'b0;
      alloc_tile  <= 1'b0;
    end else begin
      if (reading) begin
        issue_token <= issue_token + row_t'(1);
        if (issue_last) reading <= 1'b0;
      end
      if (start) begin
        reading     <= 1'b1;
        issue_token <= '0;
      end
      if (allocate) begin
        tile       <= alloc_tile;
        alloc_tile <= !alloc_tile;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      read_pair      <= group.pair;
      read_bank      <= group.bank;
      read_page_last <= group.page_last;
      read_row_first <= group.row_first;
      read_row_last  <= group.row_last;
      read_present   <= start_present;
      read_runmax    <= start_runmax;
      group_shift    <= start_shift;
      group_nexp     <= start_nexp;
    end
  end

  logic in_rows;

  assign in_rows = issue_token >= read_row_first && issue_token <= read_row_last;
  assign buffer_re = reading && in_rows;
  assign buffer_raddr = {read_bank, read_pair, issue_token};
  assign release_valid = issue_last && read_page_last;
  assign release_bank = read_bank;

  // READ STAGE
  logic in_rows_q;
  logic [Lanes-1:0] present_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      exp_valid <= 1'b0;
    end else begin
      exp_valid <= reading;
    end
  end

  always_ff @(posedge clk) begin
    in_rows_q     <= in_rows;
    present_q     <= read_present;
    exp_runmax    <= read_runmax;
    exp_pair      <= read_pair;
    exp_token     <= issue_token;
    exp_tile      <= tile;
    exp_page_last <= read_page_last;
  end

  assign exp_masked = ~present_q | {Lanes{!in_rows_q}};
  assign exp_present1 = present_q[1];
  assign busy = reading || exp_valid;

endmodule

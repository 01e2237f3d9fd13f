// Score intake that writes the page buffer and collects the page maximum of each head pair.
module rpa_softmax_intake
  import rpa_pkg::*;
  import rpa_softmax_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,  // job end
    input logic [HeadCountWidth-1:0] heads,

    // SCORE LINK
    input  head_t head,
    input  row_t  token,
    input  row_t  row_first,
    input  row_t  row_last,
    input  logic  pair,
    input  logic  last,
    input  score_t score0,
    input  score_t score1,
    output logic   accept,     // the data transfer on the link may be taken
    input  logic   take,
    output logic   busy,

    // PAGE BUFFER WRITE PORT
    output logic                     buffer_we,
    output logic [WordAddrWidth-1:0] buffer_waddr,
    output logic [    WordWidth-1:0] buffer_wdata,
    output logic [    WordWidth-1:0] buffer_wmask,

    // BANK RELEASE
    input logic release_valid,  // the reader is done with a page
    input logic release_bank,

    // COMPLETE HEAD PAIRS
    output logic   group_valid,
    input  logic   group_take,
    output group_t group
);

  localparam int unsigned Banks = 2;
  localparam int unsigned ScoreBits = $bits(score_t);

  // BANK STATE
  // A bank is held from the first transfer of its page until the reader has
  // issued the page's last read.
  logic write_bank;
  logic page_open;
  logic [Banks-1:0] held;
  logic ends_group;
  logic group_room;

  logic take_q1;
  logic group_end_q1;
  logic complete_q2;

  // The transfer that ends a head pair waits while an earlier pair still
  // occupies the single group register or is on its way there.
  assign ends_group = token == row_last
      && (pair || head[0] || HeadCountWidth'(head) == heads - HeadCountWidth'(1));
  assign group_room = !group_valid && !(take_q1 && group_end_q1) && !complete_q2;
  assign accept = (page_open || !held[write_bank]) && (!ends_group || group_room);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_bank <= 1'b0;
      page_open  <= 1'b0;
      held       <= '0;
    end else begin
      if (release_valid) held[release_bank] <= 1'b0;
      if (take) begin
        if (!page_open) held[write_bank] <= 1'b1;
        page_open <= !last;
        if (last) write_bank <= !write_bank;
      end
    end
  end

  // STAGE 1: ACCEPTED TRANSFER
  head_t  head_q1;
  row_t   token_q1;
  row_t   row_first_q1;
  row_t   row_last_q1;
  logic   pair_q1;
  logic   pair_select_q1;  // copy for the score select
  logic   last_q1;
  logic   bank_q1;
  score_t score0_q1;
  score_t score1_q1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      take_q1 <= 1'b0;
    end else begin
      take_q1 <= take;
    end
  end

  always_ff @(posedge clk) begin
    head_q1      <= head;
    token_q1     <= token;
    row_first_q1 <= row_first;
    row_last_q1  <= row_last;
    last_q1      <= last;
    bank_q1      <= write_bank;
    score0_q1    <= score0;
    score1_q1    <= score1;
  end

  // The score select has its own copy of the pair flag, so that the flag that
  // feeds the group end and the stall drives a handful of loads. The write
  // mask has its own lane valid bits, because each of them drives the mask
  // pins of a whole score in the macros. The copies carry keep because yosys
  // merges flip-flops that share a D input.
  logic [Lanes-1:0] mask_valid_q1;

  (* keep *)
  always_ff @(posedge clk) pair_q1 <= pair;

  (* keep *)
  always_ff @(posedge clk) pair_select_q1 <= pair;

  (* keep *)
  always_ff @(posedge clk) mask_valid_q1 <= {pair || head[0], pair || !head[0]};

  logic [Lanes-1:0] lane_valid;
  score_t [Lanes-1:0] lane_score;
  logic group_start_q1;

  assign lane_valid[0] = pair_q1 || !head_q1[0];
  assign lane_valid[1] = pair_q1 || head_q1[0];
  assign lane_score[0] = score0_q1;
  assign lane_score[1] = pair_select_q1 ? score1_q1 : score0_q1;
  assign group_start_q1 = token_q1 == row_first_q1 && !head_q1[0];
  assign group_end_q1 = token_q1 == row_last_q1
      && (pair_q1 || head_q1[0] || HeadCountWidth'(head_q1) == heads - HeadCountWidth'(1));

  // A single score goes to its half of the word under the write mask.
  assign buffer_we = take_q1;
  assign buffer_waddr = {bank_q1, head_q1[HeadWidth-1:1], token_q1};
  assign buffer_wdata = {lane_score[1], lane_score[0]};
  assign buffer_wmask = {{ScoreBits{mask_valid_q1[1]}}, {ScoreBits{mask_valid_q1[0]}}};

  // HEAD PAIR MAXIMUM
  logic [Lanes-1:0] acc_live;
  logic [Lanes-1:0] acc_poison;
  score_value_t [Lanes-1:0] acc_max;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    score_value_t value;
    score_value_t largest;
    logic finite;
    logic base_live;
    logic base_poison;
    logic larger;

    assign value = lane_score[lane].value;
    assign largest = acc_max[lane];
    assign finite = !lane_score[lane].poison && !lane_score[lane].neg_inf;
    assign base_live = acc_live[lane] && !group_start_q1;
    assign base_poison = acc_poison[lane] && !group_start_q1;
    assign larger = value > largest;

    always_ff @(posedge clk) begin
      if (take_q1) begin
        if (lane_valid[lane]) begin
          acc_live[lane]   <= base_live || finite;
          acc_poison[lane] <= base_poison || lane_score[lane].poison;
          if (finite && (!base_live || larger)) acc_max[lane] <= value;
        end else if (group_start_q1) begin
          acc_live[lane]   <= 1'b0;
          acc_poison[lane] <= 1'b0;
        end
      end
    end
  end

  // STAGE 2: COMPLETE HEAD PAIR
  logic [PairWidth-1:0] pair_q2;
  logic                 bank_q2;
  logic                 last_q2;
  row_t                 row_first_q2;
  row_t                 row_last_q2;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      complete_q2 <= 1'b0;
    end else begin
      complete_q2 <= take_q1 && group_end_q1;
    end
  end

  always_ff @(posedge clk) begin
    pair_q2      <= head_q1[HeadWidth-1:1];
    bank_q2      <= bank_q1;
    last_q2      <= last_q1;
    row_first_q2 <= row_first_q1;
    row_last_q2  <= row_last_q1;
  end

  group_t group_d;

  always_comb begin
    group_d.pair = pair_q2;
    group_d.bank = bank_q2;
    group_d.page_last = last_q2;
    group_d.row_first = row_first_q2;
    group_d.row_last = row_last_q2;
    for (int lane = 0; lane < Lanes; lane++) begin
      group_d.lanes[lane] = score_bounds(acc_max[lane]);
      group_d.lanes[lane].live = acc_live[lane];
      group_d.lanes[lane].poison = acc_poison[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_valid <= 1'b0;
    end else if (complete_q2) begin
      group_valid <= 1'b1;
    end else if (group_take) begin
      group_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (complete_q2) group <= group_d;
  end

  assign busy = take_q1 || complete_q2;

endmodule

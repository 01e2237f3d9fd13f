// Score intake that packs scores into page buffer words and tracks each head's page maximum.
module rpa_softmax_intake
  import rpa_pkg::*;
#(
    localparam int unsigned HeadCountWidth = HeadWidth + 1,
    localparam int unsigned WordAddrWidth = 1 + RowWidth + HeadWidth - 1,
    localparam int unsigned WordWidth = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,  // job end
    input logic [HeadCountWidth-1:0] heads,

    // ACCEPTED TRANSFERS
    input  logic  take,
    input  head_t head,
    input  row_t  token,
    input  logic  pair,
    input  logic  last,
    input  fp32_t score0,
    input  fp32_t score1,
    output logic  write_bank,  // bank of the page being received
    output logic  busy,

    // PAGE BUFFER WRITE PORT
    output logic                     buffer_we,
    output logic [WordAddrWidth-1:0] buffer_waddr,
    output logic [    WordWidth-1:0] buffer_wdata,

    // PAGE STATISTICS
    input  logic                        release_valid,  // a page read has started
    input  logic                        release_bank,
    output logic                        complete,       // last transfer of a page merged
    output logic                        complete_bank,
    output logic    [1:0][NumHeads-1:0] page_live,
    output logic    [1:0][NumHeads-1:0] page_poison,
    output runmax_t [1:0][NumHeads-1:0] page_ceiling
);

  localparam int unsigned Banks = 2;
  localparam runmax_t CeilingMax = runmax_t'(16'sh7FFF);
  localparam runmax_t CeilingMin = runmax_t'(-16'sh8000);

  // SCORE CLASSES AND CEILING
  localparam int unsigned SigBits = 24;
  localparam int unsigned FracBits = SigBits - 1;
  localparam int unsigned FieldBits = 8;
  localparam logic [FieldBits-1:0] FieldMax = '1;
  localparam logic [FieldBits-1:0] FieldOne = 8'd127;
  localparam logic [FieldBits-1:0] FieldSaturate = 8'd142;
  localparam logic [FieldBits-1:0] FieldWhole = 8'd150;
  localparam int unsigned CeilBits = RunMaxWidth + 2;

  typedef struct packed {
    logic    live;    // finite, counts toward the page maximum
    logic    poison;  // NaN or plus infinity
    runmax_t ceiling;
  } class_t;

  function automatic class_t classify(input fp32_t score);
    class_t result;
    logic [FieldBits-1:0] field;
    logic [FracBits-1:0] frac;
    logic [SigBits-1:0] sig;
    logic [CeilBits-1:0] whole;
    logic fraction;
    logic signed [CeilBits-1:0] ceiling;
    field = score[30:FracBits];
    frac = score[FracBits-1:0];
    sig = {field != '0, frac};
    result.poison = (field == FieldMax) && (frac != '0 || !score[31]);
    result.live = (field != FieldMax);
    whole = CeilBits'(sig >> (FieldWhole - field));
    fraction = (sig & ~({SigBits{1'b1}} << (FieldWhole - field))) != '0;
    ceiling = score[31] ? -whole : whole + CeilBits'(fraction);
    if (field >= FieldSaturate) begin
      result.ceiling = score[31] ? CeilingMin : CeilingMax;
    end else if (field < FieldOne) begin
      result.ceiling = (!score[31] && sig != '0) ? runmax_t'(1) : runmax_t'(0);
    end else if (ceiling > CeilBits'(CeilingMax)) begin
      result.ceiling = CeilingMax;
    end else begin
      result.ceiling = runmax_t'(ceiling);
    end
    return result;
  endfunction

  // STAGE 1: ACCEPTED TRANSFER
  logic  take_q1;
  head_t head_q1;
  row_t  token_q1;
  logic  pair_q1;
  logic  last_q1;
  logic  bank_q1;
  fp32_t score0_q1;
  fp32_t score1_q1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      take_q1 <= 1'b0;
    end else begin
      take_q1 <= take;
    end
  end

  always_ff @(posedge clk) begin
    head_q1   <= head;
    token_q1  <= token;
    pair_q1   <= pair;
    last_q1   <= last;
    bank_q1   <= write_bank;
    score0_q1 <= score0;
    score1_q1 <= score1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_bank <= 1'b0;
    end else if (take && last) begin
      write_bank <= !write_bank;
    end
  end

  // STAGE 2: WORD ASSEMBLY AND CLASSES
  // A single score of an even head waits for its odd neighbour, because the
  // page buffer has no write mask. The last head of an odd G goes alone.
  fp32_t even_hold;
  logic  odd_single;
  logic  lone_even;

  assign odd_single = !pair_q1 && head_q1[0];
  assign lone_even = !pair_q1 && !head_q1[0]
      && (HeadCountWidth'(head_q1) == heads - HeadCountWidth'(1));

  always_ff @(posedge clk) begin
    if (take_q1 && !pair_q1 && !head_q1[0]) even_hold <= score0_q1;
  end

  always_comb begin
    buffer_we = take_q1 && (pair_q1 || odd_single || lone_even);
    buffer_waddr = {bank_q1, token_q1, head_q1[HeadWidth-1:1]};
    if (pair_q1) buffer_wdata = {score1_q1, score0_q1};
    else if (odd_single) buffer_wdata = {score0_q1, even_hold};
    else buffer_wdata = {Fp32PosZero, score0_q1};
  end

  logic   take_q2;
  head_t  head_q2;
  logic   pair_q2;
  logic   last_q2;
  logic   bank_q2;
  class_t class0_q2;
  class_t class1_q2;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      take_q2 <= 1'b0;
    end else begin
      take_q2 <= take_q1;
    end
  end

  always_ff @(posedge clk) begin
    head_q2   <= head_q1;
    pair_q2   <= pair_q1;
    last_q2   <= last_q1;
    bank_q2   <= bank_q1;
    class0_q2 <= classify(score0_q1);
    class1_q2 <= classify(score1_q1);
  end

  // STAGE 3: PAGE STATISTICS
  head_t head_next;

  assign head_next = head_q2 + head_t'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      page_live    <= '0;
      page_poison  <= '0;
      page_ceiling <= {(Banks * NumHeads) {CeilingMin}};
    end else begin
      if (release_valid) begin
        page_live[release_bank]    <= '0;
        page_poison[release_bank]  <= '0;
        page_ceiling[release_bank] <= {NumHeads{CeilingMin}};
      end
      if (take_q2) begin
        if (class0_q2.live) begin
          page_live[bank_q2][head_q2] <= 1'b1;
          if (class0_q2.ceiling > page_ceiling[bank_q2][head_q2]) begin
            page_ceiling[bank_q2][head_q2] <= class0_q2.ceiling;
          end
        end
        if (class0_q2.poison) page_poison[bank_q2][head_q2] <= 1'b1;
        if (pair_q2 && class1_q2.live) begin
          page_live[bank_q2][head_next] <= 1'b1;
          if (class1_q2.ceiling > page_ceiling[bank_q2][head_next]) begin
            page_ceiling[bank_q2][head_next] <= class1_q2.ceiling;
          end
        end
        if (pair_q2 && class1_q2.poison) page_poison[bank_q2][head_next] <= 1'b1;
      end
    end
  end

  assign complete = take_q2 && last_q2;
  assign complete_bank = bank_q2;
  assign busy = take_q1 || take_q2;

endmodule

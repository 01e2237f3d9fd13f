// Resolves one element's carry-save sum and rounds it to an FP32 partial in two stages.
module rpa_value_round
  import rpa_pkg::*;
#(
    parameter bit Merge = 1'b0,  // BF16 sums the tree of the pair's high byte in
    localparam int unsigned SumWidth = ProbSigWidth + 17,
    localparam int unsigned ExpWidth = 11
) (
    input logic clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic bf16, // read only with Merge set
    /* verilator lint_on UNUSEDSIGNAL */

    // GROUP SUM AND EXPONENT
    input logic [SumWidth-1:0] sum,
    input logic [SumWidth-1:0] carry,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SumWidth-1:0] other_sum,    // read only with Merge set
    input logic [SumWidth-1:0] other_carry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ExpWidth-1:0] limit,        // left shift that puts 2^-149 on the LSB
    input logic                nan,
    input logic                pos_inf,
    input logic                neg_inf,

    // PARTIAL, TWO CYCLES LATER
    output fp32_t partial
);

  localparam int unsigned MagWidth = SumWidth - 1;
  localparam int unsigned CountWidth = $clog2(MagWidth + 1);

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
  } special_t;

  // STAGE 1: CARRY-PROPAGATE ADD, MAGNITUDE AND LEADING ZEROS
  logic [SumWidth-1:0] final_sum;
  logic [SumWidth-1:0] final_carry;
  logic [SumWidth-1:0] total_d;

  if (Merge) begin : g_merge
    logic [SumWidth-1:0] first_sum;
    logic [SumWidth-1:0] first_carry;
    logic [SumWidth-1:0] other_sum_used;
    logic [SumWidth-1:0] other_carry_used;

    assign other_sum_used = bf16 ? other_sum : '0;
    assign other_carry_used = bf16 ? other_carry : '0;
    assign first_sum = sum ^ carry ^ other_sum_used;
    assign first_carry = ((sum & carry) | (sum & other_sum_used) | (carry & other_sum_used)) << 1;
    assign final_sum = first_sum ^ first_carry ^ other_carry_used;
    assign final_carry = ((first_sum & first_carry) | (first_sum & other_carry_used)
        | (first_carry & other_carry_used)) << 1;
  end else begin : g_single
    assign final_sum   = sum;
    assign final_carry = carry;
  end

  assign total_d = final_sum + final_carry;

  logic negative_d;
  logic [MagWidth-1:0] magnitude_d;
  logic [CountWidth-1:0] leading_zeros_d;

  assign negative_d  = total_d[SumWidth-1];
  assign magnitude_d = negative_d ? MagWidth'(~total_d) + MagWidth'(1) : total_d[MagWidth-1:0];

  always_comb begin
    leading_zeros_d = CountWidth'(MagWidth);
    for (int position = 0; position < MagWidth; position++) begin
      if (magnitude_d[position]) leading_zeros_d = CountWidth'(MagWidth - 1 - position);
    end
  end

  logic [MagWidth-1:0] magnitude_q;
  logic [CountWidth-1:0] leading_zeros_q;
  logic negative_q;
  exp_t limit_q;
  special_t special_q;

  always_ff @(posedge clk) begin
    magnitude_q     <= magnitude_d;
    leading_zeros_q <= leading_zeros_d;
    negative_q      <= negative_d;
    limit_q         <= limit;
    special_q       <= '{nan: nan, pos_inf: pos_inf, neg_inf: neg_inf};
  end

  // STAGE 2: NORMALIZE OR DENORMALIZE, ROUND TO NEAREST EVEN
  fp32_t partial_d;

  rpa_value_pack #(
      .MagWidth(MagWidth),
      .ExpWidth(ExpWidth)
  ) u_pack (
      .magnitude    (magnitude_q),
      .leading_zeros(leading_zeros_q),
      .limit        (limit_q),
      .negative     (negative_q),
      .nan          (special_q.nan),
      .pos_inf      (special_q.pos_inf),
      .neg_inf      (special_q.neg_inf),
      .result       (partial_d)
  );

  always_ff @(posedge clk) begin
    partial <= partial_d;
  end

endmodule

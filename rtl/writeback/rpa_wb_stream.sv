// Output beats of a job: partial header and FP32 rows, or BF16 rows, read from the accumulators.
module rpa_wb_stream
  import rpa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic                 start,
    input  logic                 partial,
    input  logic  [         3:0] heads,
    input  logic                 dim128,
    input  logic  [NumHeads-1:0] nan_heads,
    input  logic  [NumHeads-1:0] zero_heads,
    input  fp32_t [NumHeads-1:0] weight,
    input  logic  [NumHeads-1:0] weight_ready,
    input  fp32_t                v_scale,
    input  fp32_t [NumHeads-1:0] header_m,
    input  fp32_t [NumHeads-1:0] header_l,
    output logic                 nan_seen,

    // ACCUMULATOR READ
    output logic                    acc_ren,
    output logic  [AccRowWidth-1:0] acc_raddr,
    input  data_t                   acc_rdata,

    // BEATS
    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned CreditWidth = $clog2(FifoDepth + 1);
  localparam int unsigned HeaderBeats = 8;
  localparam int unsigned HeaderWidth = $clog2(HeaderBeats + 1);
  localparam int unsigned RowCountWidth = $clog2(AccRows + 1);
  localparam int unsigned HalfWidth = DataWidth / 2;
  localparam logic [15:0] Bf16Zero = 16'h0000;

  typedef struct packed {
    logic  half;
    logic  nan;
    logic  zero;
    fp32_t weight;
  } read_side_t;

  typedef struct packed {
    logic half;
    logic nan;
    logic zero;
  } lane_side_t;

  typedef struct packed {
    logic nan;
    logic zero;
  } override_t;

  logic running;
  logic [HeaderWidth-1:0] header_index;
  logic [RowCountWidth-1:0] row;
  logic [RowCountWidth-1:0] body_rows;
  logic [CreditWidth-1:0] reserved;
  head_t row_head;
  logic in_header;
  logic starts_beat;
  logic credit;
  logic header_push;
  logic row_issue;
  logic reserve;
  logic pop;

  read_side_t issue_side;
  logic [AccReadLatency-1:0] read_valid_pipe;
  read_side_t [AccReadLatency-1:0] read_side_pipe;
  read_side_t read_side;
  logic read_valid;

  logic [AccPerRow-1:0] mul_valid;
  fp32_t [AccPerRow-1:0] mul_result;
  override_t [Fp32MulLatency-1:0] mul_side_pipe;
  override_t mul_side;
  data_t partial_row;

  logic round_valid;
  logic [AccPerRow-1:0][15:0] round_row;
  lane_side_t round_side;
  logic [AccPerRow-1:0][15:0] bf16_row;
  logic [HalfWidth-1:0] low_half;

  logic push;
  data_t push_data;
  logic push_nan;
  logic unused_fifo_ready;
  logic [CreditWidth-1:0] unused_fifo_count;

  // ISSUE
  assign body_rows = RowCountWidth'({heads, 3'b000}) << dim128;
  assign in_header = partial && (header_index != HeaderWidth'(HeaderBeats));
  assign row_head = dim128 ? head_t'(row >> 4) : head_t'(row >> 3);
  assign starts_beat = partial || !row[0];
  assign credit = (reserved != CreditWidth'(FifoDepth));

  assign header_push = running && in_header && credit;
  assign row_issue = running && !in_header && (row != body_rows)
      && (partial || weight_ready[row_head]) && (!starts_beat || credit);
  assign reserve = header_push || (row_issue && starts_beat);
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running      <= 1'b0;
      header_index <= '0;
      row          <= '0;
      reserved     <= '0;
    end else begin
      if (start) begin
        running      <= 1'b1;
        header_index <= '0;
        row          <= '0;
      end else begin
        if (header_push) header_index <= header_index + 1'b1;
        if (row_issue) row <= row + 1'b1;
        if (row_issue && row == body_rows - 1'b1) running <= 1'b0;
      end
      reserved <= reserved + CreditWidth'(reserve) - CreditWidth'(pop);
    end
  end

  assign acc_ren = row_issue;
  assign acc_raddr = AccRowWidth'(row);

  // READ LATENCY
  assign issue_side.half = row[0];
  assign issue_side.nan = nan_heads[row_head];
  assign issue_side.zero = zero_heads[row_head];
  assign issue_side.weight = weight[row_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_pipe <= '0;
    end else begin
      read_valid_pipe <= {read_valid_pipe[AccReadLatency-2:0], row_issue};
    end
  end

  always_ff @(posedge clk) begin
    read_side_pipe <= {read_side_pipe[AccReadLatency-2:0], issue_side};
  end

  assign read_valid = read_valid_pipe[AccReadLatency-1];
  assign read_side  = read_side_pipe[AccReadLatency-1];

  // FP32 ROWS
  for (genvar lane = 0; lane < AccPerRow; lane++) begin : g_mul
    rpa_fp32_mul u_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (read_valid && partial),
        .a        (acc_rdata[32*lane+:32]),
        .b        (v_scale),
        .out_valid(mul_valid[lane]),
        .result   (mul_result[lane])
    );
  end

  always_ff @(posedge clk) begin
    mul_side_pipe <= {
      mul_side_pipe[Fp32MulLatency-2:0], override_t'({read_side.nan, read_side.zero})
    };
  end

  assign mul_side = mul_side_pipe[Fp32MulLatency-1];

  always_comb begin
    for (int lane = 0; lane < AccPerRow; lane++) begin
      if (mul_side.nan) begin
        partial_row[32*lane+:32] = Fp32QuietNan;
      end else if (mul_side.zero) begin
        partial_row[32*lane+:32] = Fp32PosZero;
      end else begin
        partial_row[32*lane+:32] = mul_result[lane];
      end
    end
  end

  // BF16 ROWS
  rpa_wb_round #(
      .SideWidth($bits(lane_side_t))
  ) u_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid && !partial),
      .in_row   (acc_rdata),
      .in_weight(read_side.weight),
      .in_side  (lane_side_t'({read_side.half, read_side.nan, read_side.zero})),
      .out_valid(round_valid),
      .out_row  (round_row),
      .out_side (round_side)
  );

  always_comb begin
    for (int lane = 0; lane < AccPerRow; lane++) begin
      if (round_side.nan) begin
        bf16_row[lane] = Bf16QuietNan;
      end else if (round_side.zero) begin
        bf16_row[lane] = Bf16Zero;
      end else begin
        bf16_row[lane] = round_row[lane];
      end
    end
  end

  // Rows pair up into beats, and a pair never straddles two heads.
  always_ff @(posedge clk) begin
    if (round_valid && !round_side.half) low_half <= bf16_row;
  end

  // BEAT QUEUE
  always_comb begin
    push = 1'b0;
    push_data = '0;
    if (header_push) begin
      push = 1'b1;
      if (header_index == HeaderWidth'(0)) push_data = header_m;
      if (header_index == HeaderWidth'(1)) push_data = header_l;
    end else if (&mul_valid) begin
      push = 1'b1;
      push_data = partial_row;
    end else if (round_valid && round_side.half) begin
      push = 1'b1;
      push_data = {bf16_row, low_half};
    end
  end

  always_comb begin
    push_nan = 1'b0;
    if (partial) begin
      for (int word = 0; word < AccPerRow; word++) begin
        push_nan |= (push_data[32*word+23+:8] == 8'hFF) && (push_data[32*word+:23] != '0);
      end
    end else begin
      for (int half = 0; half < 2 * AccPerRow; half++) begin
        push_nan |= (push_data[16*half+7+:8] == 8'hFF) && (push_data[16*half+:7] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      nan_seen <= 1'b0;
    end else if (push && push_nan) begin
      nan_seen <= 1'b1;
    end
  end

  rpa_fifo #(
      .Depth(FifoDepth),
      .Width(DataWidth)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (unused_fifo_ready),
      .in_data  (push_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (unused_fifo_count)
  );

endmodule

// Per-head output weight: the reciprocal of the head sum, times the value scale for attention.
module rpa_wb_weight
  import rpa_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 start,
    input  logic  [NumHeads-1:0] need,    // heads whose output is a product
    input  fp32_t [NumHeads-1:0] sum,
    input  logic                 scaled,  // multiply by the value scale
    input  fp32_t                scale,
    output fp32_t [NumHeads-1:0] weight,
    output logic  [NumHeads-1:0] ready,
    output logic                 idle
);

  logic running;
  logic [HeadWidth:0] head;
  logic [NumHeads-1:0] pending;
  head_t recip_head;
  head_t [Fp32MulLatency-1:0] scale_head;
  head_t scaled_head;
  logic recip_in_valid;
  logic recip_in_ready;
  logic recip_out_valid;
  fp32_t recip_value;
  logic scale_out_valid;
  fp32_t scaled_value;
  head_t current;

  assign current = head_t'(head);
  assign recip_in_valid = running && need[current] && recip_in_ready;

  // HEAD SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      running <= 1'b0;
      head    <= '0;
      pending <= '0;
      ready   <= '0;
    end else begin
      if (start) begin
        running <= 1'b1;
        head    <= '0;
        pending <= need;
        ready   <= ~need;
      end else if (running && (!need[current] || recip_in_ready)) begin
        head <= head + 1'b1;
        if (head == (HeadWidth + 1)'(NumHeads - 1)) running <= 1'b0;
      end

      if (recip_out_valid && !scaled) begin
        ready[recip_head]   <= 1'b1;
        pending[recip_head] <= 1'b0;
      end
      if (scale_out_valid) begin
        ready[scaled_head]   <= 1'b1;
        pending[scaled_head] <= 1'b0;
      end
    end
  end

  // Carry the head index down the multiply pipeline, because a zero or
  // infinite sum leaves the reciprocal in two cycles and overtakes it.
  always_ff @(posedge clk) begin
    if (recip_in_valid) recip_head <= current;
    scale_head <= {scale_head[Fp32MulLatency-2:0], recip_head};
    if (recip_out_valid && !scaled) weight[recip_head] <= recip_value;
    if (scale_out_valid) weight[scaled_head] <= scaled_value;
  end

  assign scaled_head = scale_head[Fp32MulLatency-1];

  assign idle = !running && (pending == '0);

  // RECIPROCAL
  rpa_wb_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .in_ready (recip_in_ready),
      .in_value (sum[current]),
      .out_valid(recip_out_valid),
      .out_value(recip_value)
  );

  // VALUE SCALE
  rpa_fp32_mul u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_out_valid && scaled),
      .a        (scale),
      .b        (recip_value),
      .out_valid(scale_out_valid),
      .result   (scaled_value)
  );

endmodule

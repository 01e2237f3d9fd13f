// Per-head output weights: reciprocals of the head sums, scaled through the lanes for attention.
module rpa_wb_weight
  import rpa_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic start,
    input logic scaled,  // attention: the reciprocal is multiplied by the value scale
    input logic [NumHeads-1:0] need,  // heads whose output is a product
    input fp32_t [NumHeads-1:0] sum,

    // MERGE WEIGHTS
    output logic  write_valid,
    output head_t write_head,
    output fp32_t write_value,

    // RECIPROCALS FOR THE VALUE SCALE PRODUCT
    output logic  op_valid,
    input  logic  op_ready,
    output head_t op_head,
    output fp32_t op_value
);

  logic running;
  logic [HeadWidth:0] head;
  head_t current;
  head_t recip_head;
  logic issue;
  logic recip_in_ready;
  logic recip_out_valid;
  logic recip_out_ready;
  fp32_t recip_value;

  assign current = head_t'(head);
  assign issue   = running && need[current] && recip_in_ready;

  // HEAD SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      running <= 1'b0;
      head    <= '0;
    end else if (start) begin
      running <= 1'b1;
      head    <= '0;
    end else if (running && (!need[current] || recip_in_ready)) begin
      head <= head + 1'b1;
      if (head == (HeadWidth + 1)'(NumHeads - 1)) running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) recip_head <= current;
  end

  // RECIPROCAL
  rpa_wb_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (issue),
      .in_ready (recip_in_ready),
      .in_value (sum[current]),
      .out_valid(recip_out_valid),
      .out_ready(recip_out_ready),
      .out_value(recip_value)
  );

  assign recip_out_ready = scaled ? op_ready : 1'b1;

  assign write_valid = recip_out_valid && !scaled;
  assign write_head = recip_head;
  assign write_value = recip_value;

  assign op_valid = recip_out_valid && scaled;
  assign op_head = recip_head;
  assign op_value = recip_value;

endmodule

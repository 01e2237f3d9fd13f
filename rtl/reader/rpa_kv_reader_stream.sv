// Credit-checked output queue of one beat stream of the KV read engine.
module rpa_kv_reader_stream
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // HEAD CYCLE
    output logic ready,         // a queue entry is free for the head
    input  logic beat,
    input  logic marker,
    input  logic marker_abort,
    input  tag_t tag,

    // RELEASE DATA
    input data_t release_data,

    rpa_beat_if.src out
);

  localparam int unsigned ReservedWidth = $clog2(BeatQueueDepth + 1);
  localparam int unsigned ItemWidth = $bits(beat_item_t);

  logic       [ReservedWidth-1:0] reserved;
  logic                           push_q;
  mark_e                          mark_q;
  tag_t                           tag_q;
  beat_item_t                     in_item;
  beat_item_t                     out_item;
  logic                           pop;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                           queue_ready;  // room is reserved at the head
  logic       [ReservedWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // CREDITS
  assign ready = (reserved < ReservedWidth'(BeatQueueDepth));
  assign pop   = out.valid && out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      push_q   <= 1'b0;
    end else begin
      reserved <= reserved + ReservedWidth'(beat || marker) - ReservedWidth'(pop);
      push_q   <= beat || marker;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) mark_q <= MARK_DATA;
    else mark_q <= marker_abort ? MARK_ABORT : MARK_END;
    tag_q <= tag;
  end

  // OUTPUT QUEUE
  assign in_item.mark = mark_q;
  assign in_item.tag  = tag_q;
  assign in_item.data = release_data;

  rpa_fifo #(
      .Depth(BeatQueueDepth),
      .Width(ItemWidth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_q),
      .in_ready (queue_ready),
      .in_data  (in_item),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (out_item),
      .count    (queue_count)
  );

  assign out.mark = out_item.mark;
  assign out.tag  = out_item.tag;
  assign out.data = out_item.data;

endmodule

// Bound checker of the command front end: APB, ring invariants and both job links.
module rpa_cmd_frontend_chk
  import rpa_pkg::*;
#(
    localparam int unsigned CountWidth = TagWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,

    // RING
    input logic [CountWidth-1:0] count,
    input logic [CountWidth-1:0] read_backlog,
    input logic [CountWidth-1:0] compute_backlog,
    input logic                  doorbell,
    input logic                  retire,
    input logic                  head_done,
    input logic [QueueDepth-1:0] entry_bad,
    input logic [QueueDepth-1:0] entry_merge,
    input logic [QueueDepth-1:0] entry_dispatched,
    input tag_t                  compute_ptr,

    // READ JOB
    input logic  read_valid,
    input logic  read_ready,
    input tag_t  read_tag,
    input desc_t read_desc,

    // COMPUTE JOB
    input logic  loading,
    input logic  active,
    input tag_t  compute_tag,
    input desc_t compute_desc,
    input logic  done,
    input err_e  done_err,
    input logic  done_nan
);

  // RESET VALUES
  pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // APB
  pready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |-> !$isunknown(prdata));

  response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}));

  // RING
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(QueueDepth));

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      doorbell |-> count != CountWidth'(QueueDepth));

  retire_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> count != '0 && head_done);

  read_backlog_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) read_backlog <= count);

  compute_backlog_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) compute_backlog <= count);

  // READ JOB
  rpa_handshake_chk #(
      .Width(TagWidth + $bits(desc_t))
  ) u_read_job_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (read_valid),
      .ready  (read_ready),
      .payload({read_tag, read_desc})
  );

  no_bad_descriptor_offered :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !entry_bad[read_tag]);

  merge_after_earlier_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && entry_merge[read_tag] |-> compute_ptr == read_tag);

  // COMPUTE JOB
  active_holds :
  assert property (@(posedge clk) disable iff (!rst_n) active && !done |=> active);

  active_payload_holds :
  assert property (@(posedge clk) disable iff (!rst_n) active && !done |=> $stable(
      {compute_tag, compute_desc}
  ));

  // The fields are loaded from the store into a register once per job.
  active_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) loading |=> active);

  load_only_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) loading |-> !active);

  compute_desc_changes_only_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(compute_desc) |-> $past(loading));

  active_drops_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) active && done |=> !active);

  active_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> !$isunknown(
      {compute_tag, compute_desc}
  ));

  done_only_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> active);

  done_after_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && active |-> entry_dispatched[compute_tag]);

  done_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown({done_err, done_nan}));

endmodule

bind rpa_cmd_frontend rpa_cmd_frontend_chk u_cmd_frontend_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .count           (count),
    .read_backlog    (read_backlog),
    .compute_backlog (compute_backlog),
    .doorbell        (doorbell),
    .retire          (retire),
    .head_done       (entry_state[head] == JOB_DONE),
    .entry_bad       (entry_bad),
    .entry_merge     (entry_merge),
    .entry_dispatched(entry_dispatched),
    .compute_ptr     (compute_ptr),
    .read_valid      (read_job.valid),
    .read_ready      (read_job.ready),
    .read_tag        (read_job.tag),
    .read_desc       (read_job.desc),
    .loading         (compute_loading),
    .active          (compute_job.active),
    .compute_tag     (compute_job.tag),
    .compute_desc    (compute_job.desc),
    .done            (compute_job.done),
    .done_err        (compute_job.done_err),
    .done_nan        (compute_job.done_nan)
);

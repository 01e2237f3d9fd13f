// Burst issue rules of the KV read engine: slot allocation and AR requests against a command model.
module rpa_kv_reader_issue_chk
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    parameter int unsigned Ids = NumIds,
    localparam int unsigned IdBits = $clog2(Ids),
    localparam int unsigned BeatWidth = $clog2(BurstBeats)
) (
    input logic clk,
    input logic rst_n,

    // COMMANDS
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input rd_cmd_t               cmd,
    input logic [QueueDepth-1:0] failed_jobs,

    // SLOT ALLOCATION
    input logic                       alloc,
    input logic                       alloc_end,
    input tag_t                       alloc_tag,
    input logic       [BeatWidth-1:0] alloc_len,
    input slot_info_t                 alloc_info,
    input logic                       slot_free,
    input logic       [   IdBits-1:0] alloc_id,

    // AR CHANNEL
    input logic                arvalid,
    input logic                arready,
    input logic  [IdWidth-1:0] arid,
    input addr_t               araddr,
    input logic  [        7:0] arlen
);

  localparam int unsigned BlockWidth = AddrWidth - $clog2(BurstBytes);
  localparam int unsigned RemainWidth = $bits(cmd.beats);

  // COMMAND MODEL
  logic                      next_valid;
  rd_kind_e                  current_kind;
  tag_t                      current_tag;
  fmt_e                      current_fmt;
  logic                      current_dim128;
  row_t                      current_first;
  row_t                      current_last;
  logic [PageBurstWidth-1:0] current_burst;
  logic [PageBurstWidth-1:0] current_burst_first;
  logic [PageBurstWidth-1:0] current_burst_last;
  logic                      current_value_phase;
  logic                      is_page;
  logic                      is_end;
  logic                      is_linear;
  logic [               3:0] length;
  logic                      emit;
  logic                      load;

  // AR QUEUE MODEL
  logic [               1:0] pending_count;
  logic [        IdBits-1:0] expected_id;
  addr_t                     expected_addr;
  logic [               7:0] expected_len;

  // The checker reads only part of the model outputs
  /* verilator lint_off UNUSEDSIGNAL */
  rd_cmd_t                   next_cmd;
  logic                      current_valid;
  logic [    BlockWidth-1:0] current_block;
  logic [               2:0] current_offset;
  logic [   RemainWidth-1:0] current_remaining;
  logic [    BlockWidth-1:0] current_value_block;
  logic                      last_burst;
  logic                      drop;
  logic [1:0][IdBits-1:0]    pending_id;
  addr_t [1:0]               pending_addr;
  logic [1:0][7:0]           pending_len;
  logic                      pending_write;
  logic                      pending_read;
  /* verilator lint_on UNUSEDSIGNAL */

  rpa_kv_reader_issue_model #(
      .SlotWidth(IdBits)
  ) u_model (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_valid          (cmd_valid),
      .cmd_ready          (cmd_ready),
      .cmd                (cmd),
      .failed_jobs        (failed_jobs),
      .slot_free          (slot_free),
      .alloc              (alloc),
      .alloc_end          (alloc_end),
      .alloc_slot         (alloc_id),
      .arvalid            (arvalid),
      .arready            (arready),
      .next_valid         (next_valid),
      .next_cmd           (next_cmd),
      .current_valid      (current_valid),
      .current_kind       (current_kind),
      .current_tag        (current_tag),
      .current_fmt        (current_fmt),
      .current_dim128     (current_dim128),
      .current_first      (current_first),
      .current_last       (current_last),
      .current_block      (current_block),
      .current_offset     (current_offset),
      .current_remaining  (current_remaining),
      .current_burst      (current_burst),
      .current_burst_first(current_burst_first),
      .current_burst_last (current_burst_last),
      .current_value_phase(current_value_phase),
      .current_value_block(current_value_block),
      .is_page            (is_page),
      .is_end             (is_end),
      .is_linear          (is_linear),
      .length             (length),
      .last_burst         (last_burst),
      .drop               (drop),
      .emit               (emit),
      .load               (load),
      .pending_slot       (pending_id),
      .pending_addr       (pending_addr),
      .pending_len        (pending_len),
      .pending_write      (pending_write),
      .pending_read       (pending_read),
      .pending_count      (pending_count),
      .expected_slot      (expected_id),
      .expected_addr      (expected_addr),
      .expected_len       (expected_len)
  );

  // SLOT ALLOCATION
  alloc_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> slot_free);

  cmd_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready == (!next_valid || load));

  alloc_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) alloc == emit);

  alloc_of_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> alloc_end == is_end && alloc_tag == current_tag);

  alloc_burst_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && !is_end |-> alloc_len == BeatWidth'(length - 1'b1)
                           && alloc_info.fmt == current_fmt && alloc_info.dim128 == current_dim128
                           && alloc_info.first == current_first && alloc_info.last == current_last
                           && alloc_info.page_start == (is_page && current_burst == current_burst_first)
                           && alloc_info.page_end == (is_page && current_burst == current_burst_last));

  alloc_page_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && is_page |-> alloc_info.burst == current_burst
                           && alloc_info.dest == (current_value_phase ? DEST_VALUE : DEST_KEY));

  alloc_linear_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && is_linear |-> alloc_info.dest == (current_kind == RD_TABLE ? DEST_TABLE
                                                 : current_kind == RD_QUERY ? DEST_QUERY
                                                 : DEST_PARTIAL));

  // AR REQUESTS
  ar_when_queued :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid == (pending_count != '0));

  ar_of_allocated_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arid == IdWidth'(expected_id) && araddr == expected_addr && arlen == expected_len);

endmodule

bind rpa_kv_reader_issue rpa_kv_reader_issue_chk #(
    .Ids(Ids)
) u_issue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (cmd_valid),
    .cmd_ready  (cmd_ready),
    .cmd        (cmd),
    .failed_jobs(failed_jobs),
    .alloc      (alloc),
    .alloc_end  (alloc_end),
    .alloc_tag  (alloc_tag),
    .alloc_len  (alloc_len),
    .alloc_info (alloc_info),
    .slot_free  (slot_free),
    .alloc_id   (alloc_id),
    .arvalid    (arvalid),
    .arready    (arready),
    .arid       (arid),
    .araddr     (araddr),
    .arlen      (arlen)
);

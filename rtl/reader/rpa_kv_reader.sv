// KV read engine: AXI4 read master, reorder buffer and K and V staging rings.
module rpa_kv_reader
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    parameter int unsigned Slots = RobSlots,
    parameter int unsigned Ids   = NumIds
) (
    input logic clk,
    input logic rst_n,

    rpa_rdcmd_if.dst read_cmd,

    // AXI4 READ MASTER
    output logic                arvalid,
    input  logic                arready,
    output logic  [IdWidth-1:0] arid,
    output addr_t               araddr,
    output logic  [        7:0] arlen,
    output logic  [        2:0] arsize,
    output logic  [        1:0] arburst,
    output logic  [        3:0] arcache,
    output logic  [        2:0] arprot,
    input  logic                rvalid,
    output logic                rready,
    input  logic  [IdWidth-1:0] rid,
    input  data_t               rdata,
    input  logic  [        1:0] rresp,
    input  logic                rlast,

    // RELEASE STREAMS
    rpa_beat_if.src    table_out,
    rpa_beat_if.src    query_out,
    rpa_beat_if.src    partial_out,
    rpa_page_if.src    key_pages,
    rpa_stage_if.owner key_stage,
    rpa_page_if.src    value_pages,
    rpa_stage_if.owner value_stage
);

  localparam int unsigned IdBits = $clog2(Ids);
  localparam int unsigned BeatWidth = $clog2(BurstBeats);

  logic                           alloc;
  logic                           alloc_end;
  tag_t                           alloc_tag;
  logic       [    BeatWidth-1:0] alloc_len;
  slot_info_t                     alloc_info;
  logic                           slot_free;
  logic       [       IdBits-1:0] alloc_id;
  logic       [   QueueDepth-1:0] failed_jobs;

  logic                           head_valid;
  logic                           head_ready;
  logic                           head_end;
  logic                           head_abort;
  tag_t                           head_tag;
  logic       [    BeatWidth-1:0] head_beat;
  logic                           head_last;
  logic       [SlotInfoWidth-1:0] head_info;
  logic                           head_drop;
  data_t                          release_data;

  // R CHANNEL
  assign rready = rst_n;

  // BURST ISSUE
  rpa_kv_reader_issue #(
      .Ids(Ids)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (read_cmd.valid),
      .cmd_ready  (read_cmd.ready),
      .cmd        (read_cmd.cmd),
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
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .arcache    (arcache),
      .arprot     (arprot)
  );

  // REORDER BUFFER
  rpa_kv_reader_rob #(
      .Slots    (Slots),
      .Ids      (Ids),
      .Beats    (BurstBeats),
      .Width    (DataWidth),
      .InfoWidth(SlotInfoWidth)
  ) u_rob (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (alloc),
      .alloc_end   (alloc_end),
      .alloc_tag   (alloc_tag),
      .alloc_len   (alloc_len),
      .alloc_info  (alloc_info),
      .slot_free   (slot_free),
      .alloc_id    (alloc_id),
      .rvalid      (rvalid && rready),
      .rid         (rid[IdBits-1:0]),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .fail        (read_cmd.fail),
      .fail_tag    (read_cmd.fail_tag),
      .failed_jobs (failed_jobs),
      .head_valid  (head_valid),
      .head_ready  (head_ready),
      .head_end    (head_end),
      .head_abort  (head_abort),
      .head_tag    (head_tag),
      .head_beat   (head_beat),
      .head_last   (head_last),
      .head_info   (head_info),
      .head_drop   (head_drop),
      .release_data(release_data)
  );

  // RELEASE
  rpa_kv_reader_release u_release (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_valid  (head_valid),
      .head_ready  (head_ready),
      .head_end    (head_end),
      .head_abort  (head_abort),
      .head_tag    (head_tag),
      .head_beat   (head_beat),
      .head_last   (head_last),
      .head_info   (head_info),
      .head_drop   (head_drop),
      .release_data(release_data),
      .table_out   (table_out),
      .query_out   (query_out),
      .partial_out (partial_out),
      .key_pages   (key_pages),
      .key_stage   (key_stage),
      .value_pages (value_pages),
      .value_stage (value_stage)
  );

endmodule

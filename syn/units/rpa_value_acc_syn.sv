// Flat-port wrapper of the value accumulator for synthesis on its own.
module rpa_value_acc_syn
  import rpa_pkg::*;
#(
    parameter int unsigned Lanes = 32,
    localparam int unsigned ReadWidth = 8 * Lanes,
    localparam int unsigned RowDataWidth = 32 * (Lanes / PageTokens)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        compute_job_active,
    input  tag_t                        compute_job_tag,
    input  desc_t                       compute_job_desc,
    input  logic   [               1:0] tile_we,
    input  logic                        tile_wbuf,
    input  head_t  [               1:0] tile_whead,
    input  row_t   [               1:0] tile_wtoken,
    input  prob_t  [               1:0] tile_wprob,
    input  logic                        tile_valid,
    output logic                        tile_ready,
    input  mark_e                       tile_mark,
    input  tag_t                        tile_tag,
    input  logic                        tile_buffer,
    input  shift_t [      NumHeads-1:0] tile_shift,
    input  logic   [      NumHeads-1:0] tile_fresh,
    input  logic                        page_valid,
    output logic                        page_ready,
    input  mark_e                       page_mark,
    input  tag_t                        page_tag,
    input  logic   [StageSlotWidth-1:0] page_slot,
    input  row_t                        page_first,
    input  row_t                        page_last,
    output logic                        stage_ren,
    output logic   [ StageRowWidth-1:0] stage_addr,
    input  logic   [     ReadWidth-1:0] stage_rdata,
    input  logic                        acc_ren,
    input  logic   [   AccRowWidth-1:0] acc_raddr,
    output logic   [  RowDataWidth-1:0] acc_rdata,
    input  logic                        acc_avalid,
    output logic                        acc_aready,
    input  logic   [   AccRowWidth-1:0] acc_arow,
    input  logic   [  RowDataWidth-1:0] acc_adata,
    input  shift_t                      acc_ashift,
    input  logic                        acc_afresh,
    output logic                        acc_busy,
    output logic                        acc_evalid,
    input  logic                        acc_eready,
    output mark_e                       acc_emark,
    output tag_t                        acc_etag
);

  rpa_cjob_if compute_job ();
  rpa_ptile_if prob_tiles ();
  rpa_page_if value_pages ();
  rpa_stage_if #(.ReadWidth(ReadWidth)) value_stage ();
  rpa_acc_if #(.RowDataWidth(RowDataWidth)) acc ();

  assign compute_job.active = compute_job_active;
  assign compute_job.tag = compute_job_tag;
  assign compute_job.desc = compute_job_desc;

  // Completion belongs to the write-back, which is not in this wrapper.
  assign compute_job.done = 1'b0;
  assign compute_job.done_err = ERR_NONE;
  assign compute_job.done_nan = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic completion_unused;
  assign completion_unused = ^{compute_job.done, compute_job.done_err, compute_job.done_nan};
  /* verilator lint_on UNUSEDSIGNAL */

  assign prob_tiles.we = tile_we;
  assign prob_tiles.wbuf = tile_wbuf;
  assign prob_tiles.whead = tile_whead;
  assign prob_tiles.wtoken = tile_wtoken;
  assign prob_tiles.wprob = tile_wprob;
  assign prob_tiles.valid = tile_valid;
  assign tile_ready = prob_tiles.ready;
  assign prob_tiles.mark = tile_mark;
  assign prob_tiles.tag = tile_tag;
  assign prob_tiles.buffer = tile_buffer;
  assign prob_tiles.shift = tile_shift;
  assign prob_tiles.fresh = tile_fresh;

  assign value_pages.valid = page_valid;
  assign page_ready = value_pages.ready;
  assign value_pages.mark = page_mark;
  assign value_pages.tag = page_tag;
  assign value_pages.slot = page_slot;
  assign value_pages.first = page_first;
  assign value_pages.last = page_last;

  assign stage_ren = value_stage.ren;
  assign stage_addr = value_stage.addr;
  assign value_stage.rdata = stage_rdata;

  assign acc.ren = acc_ren;
  assign acc.raddr = acc_raddr;
  assign acc_rdata = acc.rdata;
  assign acc.avalid = acc_avalid;
  assign acc_aready = acc.aready;
  assign acc.arow = acc_arow;
  assign acc.adata = acc_adata;
  assign acc.ashift = acc_ashift;
  assign acc.afresh = acc_afresh;
  assign acc_busy = acc.busy;
  assign acc_evalid = acc.evalid;
  assign acc.eready = acc_eready;
  assign acc_emark = acc.emark;
  assign acc_etag = acc.etag;

  rpa_value_acc #(
      .Lanes(Lanes)
  ) u_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .compute_job(compute_job),
      .prob_tiles (prob_tiles),
      .value_pages(value_pages),
      .value_stage(value_stage),
      .acc        (acc)
  );

endmodule

// Flat-port wrapper of merge and write-back for synthesis on its own.
module rpa_merge_wb_syn
  import rpa_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      compute_job_active,
    input  tag_t                      compute_job_tag,
    input  desc_t                     compute_job_desc,
    output logic                      compute_job_done,
    output err_e                      compute_job_done_err,
    output logic                      compute_job_done_nan,
    input  logic                      partial_valid,
    output logic                      partial_ready,
    input  mark_e                     partial_mark,
    input  tag_t                      partial_tag,
    input  data_t                     partial_data,
    input  logic                      head_valid,
    output logic                      head_ready,
    input  mark_e                     head_mark,
    input  tag_t                      head_tag,
    input  runmax_t [   NumHeads-1:0] head_runmax,
    input  fp32_t   [   NumHeads-1:0] head_sum,
    input  logic    [   NumHeads-1:0] head_empty,
    input  logic    [   NumHeads-1:0] head_poison,
    output logic                      acc_ren,
    output logic    [AccRowWidth-1:0] acc_raddr,
    input  data_t                     acc_rdata,
    output logic                      acc_avalid,
    input  logic                      acc_aready,
    output logic    [AccRowWidth-1:0] acc_arow,
    output data_t                     acc_adata,
    output shift_t                    acc_ashift,
    output logic                      acc_afresh,
    input  logic                      acc_busy,
    input  logic                      acc_evalid,
    output logic                      acc_eready,
    input  mark_e                     acc_emark,
    input  tag_t                      acc_etag,
    output logic                      awvalid,
    input  logic                      awready,
    output logic    [    IdWidth-1:0] awid,
    output logic    [  AddrWidth-1:0] awaddr,
    output logic    [            7:0] awlen,
    output logic    [            2:0] awsize,
    output logic    [            1:0] awburst,
    output logic    [            3:0] awcache,
    output logic    [            2:0] awprot,
    output logic                      wvalid,
    input  logic                      wready,
    output logic    [  DataWidth-1:0] wdata,
    output logic    [  StrbWidth-1:0] wstrb,
    output logic                      wlast,
    input  logic                      bvalid,
    output logic                      bready,
    input  logic    [    IdWidth-1:0] bid,
    input  logic    [            1:0] bresp
);

  rpa_cjob_if compute_job ();
  rpa_beat_if partial_in ();
  rpa_head_if head_state ();
  rpa_acc_if acc ();

  assign compute_job.active = compute_job_active;
  assign compute_job.tag = compute_job_tag;
  assign compute_job.desc = compute_job_desc;
  assign compute_job_done = compute_job.done;
  assign compute_job_done_err = compute_job.done_err;
  assign compute_job_done_nan = compute_job.done_nan;

  assign partial_in.valid = partial_valid;
  assign partial_in.mark = partial_mark;
  assign partial_in.tag = partial_tag;
  assign partial_in.data = partial_data;
  assign partial_ready = partial_in.ready;

  assign head_state.valid = head_valid;
  assign head_state.mark = head_mark;
  assign head_state.tag = head_tag;
  assign head_state.runmax = head_runmax;
  assign head_state.sum = head_sum;
  assign head_state.empty = head_empty;
  assign head_state.poison = head_poison;
  assign head_ready = head_state.ready;

  assign acc_ren = acc.ren;
  assign acc_raddr = acc.raddr;
  assign acc.rdata = acc_rdata;
  assign acc_avalid = acc.avalid;
  assign acc.aready = acc_aready;
  assign acc_arow = acc.arow;
  assign acc_adata = acc.adata;
  assign acc_ashift = acc.ashift;
  assign acc_afresh = acc.afresh;
  assign acc.busy = acc_busy;
  assign acc.evalid = acc_evalid;
  assign acc_eready = acc.eready;
  assign acc.emark = acc_emark;
  assign acc.etag = acc_etag;

  rpa_merge_wb u_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .compute_job(compute_job),
      .partial_in (partial_in),
      .head_state (head_state),
      .acc        (acc),
      .awvalid    (awvalid),
      .awready    (awready),
      .awid       (awid),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awsize     (awsize),
      .awburst    (awburst),
      .awcache    (awcache),
      .awprot     (awprot),
      .wvalid     (wvalid),
      .wready     (wready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .bvalid     (bvalid),
      .bready     (bready),
      .bid        (bid),
      .bresp      (bresp)
  );

endmodule

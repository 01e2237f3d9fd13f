// Flat-port wrapper of the command front end for synthesis on its own.
module rpa_cmd_frontend_syn
  import rpa_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [31:0]             pwdata,
    input  logic [3:0]              pstrb,
    input  logic [2:0]              pprot,
    output logic [31:0]             prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    read_job_valid,
    input  logic                    read_job_ready,
    output tag_t                    read_job_tag,
    output desc_t                   read_job_desc,
    output logic                    compute_job_active,
    output tag_t                    compute_job_tag,
    output desc_t                   compute_job_desc,
    input  logic                    compute_job_done,
    input  err_e                    compute_job_done_err,
    input  logic                    compute_job_done_nan,
    input  logic                    perf_r_beat,
    input  logic                    perf_score,
    output logic                    irq
);

  rpa_job_if read_job ();
  rpa_cjob_if compute_job ();

  assign read_job_valid = read_job.valid;
  assign read_job.ready = read_job_ready;
  assign read_job_tag = read_job.tag;
  assign read_job_desc = read_job.desc;

  assign compute_job_active = compute_job.active;
  assign compute_job_tag = compute_job.tag;
  assign compute_job_desc = compute_job.desc;
  assign compute_job.done = compute_job_done;
  assign compute_job.done_err = compute_job_done_err;
  assign compute_job.done_nan = compute_job_done_nan;

  rpa_cmd_frontend u_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .read_job   (read_job),
      .compute_job(compute_job),
      .perf_r_beat(perf_r_beat),
      .perf_score (perf_score),
      .irq        (irq)
  );

endmodule

// Flat-port wrapper of the page walker for synthesis on its own.
module rpa_page_walker_syn
  import rpa_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    job_valid,
    output logic    job_ready,
    input  tag_t    job_tag,
    input  desc_t   job_desc,
    output logic    read_cmd_valid,
    input  logic    read_cmd_ready,
    output rd_cmd_t read_cmd_cmd,
    input  logic    read_cmd_fail,
    input  tag_t    read_cmd_fail_tag,
    input  logic    table_valid,
    output logic    table_ready,
    input  mark_e   table_mark,
    input  tag_t    table_tag,
    input  data_t   table_data
);

  rpa_job_if job ();
  rpa_rdcmd_if read_cmd ();
  rpa_beat_if table_in ();

  assign job.valid = job_valid;
  assign job_ready = job.ready;
  assign job.tag = job_tag;
  assign job.desc = job_desc;

  assign read_cmd_valid = read_cmd.valid;
  assign read_cmd.ready = read_cmd_ready;
  assign read_cmd_cmd = read_cmd.cmd;
  assign read_cmd.fail = read_cmd_fail;
  assign read_cmd.fail_tag = read_cmd_fail_tag;

  assign table_in.valid = table_valid;
  assign table_ready = table_in.ready;
  assign table_in.mark = table_mark;
  assign table_in.tag = table_tag;
  assign table_in.data = table_data;

  rpa_page_walker u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (job),
      .read_cmd(read_cmd),
      .table_in(table_in)
  );

endmodule

// Current compute job, held steady while it runs, and its completion report.
interface rpa_cjob_if;
  import rpa_pkg::*;

  logic  active;     // a compute job is running
  tag_t  tag;
  desc_t desc;

  logic  done;       // one-cycle completion pulse
  err_e  done_err;
  logic  done_nan;   // an output or partial element is NaN

  modport src(output active, output tag, output desc, input done, input done_err, input done_nan);
  modport unit(input active, input tag, input desc);
  modport sink(input active, input tag, input desc, output done, output done_err, output done_nan);
endinterface

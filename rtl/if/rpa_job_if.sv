// Job hand-off from the descriptor queue to the read side.
interface rpa_job_if;
  import rpa_pkg::*;

  logic  valid;
  logic  ready;
  tag_t  tag;
  desc_t desc;

  modport src(output valid, output tag, output desc, input ready);
  modport dst(input valid, input tag, input desc, output ready);
endinterface

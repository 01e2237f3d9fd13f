// Read commands from the page walker, and the read engine's failure notice.
interface rpa_rdcmd_if;
  import rpa_pkg::*;

  logic    valid;
  logic    ready;
  rd_cmd_t cmd;

  logic    fail;       // a read of job fail_tag returned an error response
  tag_t    fail_tag;

  modport src(output valid, output cmd, input ready, input fail, input fail_tag);
  modport dst(input valid, input cmd, output ready, output fail, output fail_tag);
endinterface

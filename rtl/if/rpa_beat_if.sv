// In-order stream of 256-bit read beats with job end and abort markers.
interface rpa_beat_if;
  import rpa_pkg::*;

  logic  valid;
  logic  ready;
  mark_e mark;
  tag_t  tag;
  data_t data;

  modport src(output valid, output mark, output tag, output data, input ready);
  modport dst(input valid, input mark, input tag, input data, output ready);
endinterface

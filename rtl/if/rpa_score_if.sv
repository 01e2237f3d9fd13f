// Scaled base-2 scores, one or two heads of one token a transfer.
interface rpa_score_if;
  import rpa_pkg::*;

  logic  valid;
  logic  ready;
  mark_e mark;
  tag_t  tag;
  head_t head;     // head of score0; score1 belongs to head + 1
  row_t  token;
  logic  pair;     // score1 is valid
  logic  last;     // last transfer of the page
  fp32_t score0;
  fp32_t score1;

  modport src(
      output valid,
      output mark,
      output tag,
      output head,
      output token,
      output pair,
      output last,
      output score0,
      output score1,
      input ready
  );
  modport dst(
      input valid,
      input mark,
      input tag,
      input head,
      input token,
      input pair,
      input last,
      input score0,
      input score1,
      output ready
  );
endinterface

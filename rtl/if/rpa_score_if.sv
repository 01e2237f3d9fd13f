// Scaled base-2 scores in page, head, token order: one or two heads of one token a transfer.
interface rpa_score_if;
  import rpa_pkg::*;

  logic  valid;
  logic  ready;
  mark_e mark;
  tag_t  tag;
  head_t head;       // head of score0; score1 belongs to head + 1
  row_t  token;
  row_t  row_first;  // attended rows of the page, the same on every transfer of the page
  row_t  row_last;
  logic  pair;       // score1 is valid
  logic  last;       // last transfer of the page
  score_t score0;
  score_t score1;

  modport src(
      output valid,
      output mark,
      output tag,
      output head,
      output token,
      output row_first,
      output row_last,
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
      input row_first,
      input row_last,
      input pair,
      input last,
      input score0,
      input score1,
      output ready
  );
  modport monitor(
      input valid,
      input ready,
      input mark,
      input tag,
      input head,
      input token,
      input row_first,
      input row_last,
      input pair,
      input last,
      input score0,
      input score1
  );
endinterface

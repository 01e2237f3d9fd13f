// Probability tiles from the softmax into the value accumulator's double buffer.
interface rpa_ptile_if;
  import rpa_pkg::*;

  // TILE WRITES
  // The two writes of one cycle are either heads h and h + 1 of one token or
  // tokens 2i and 2i + 1 of one head, so the owner's layout can take both.
  logic  [1:0] we;
  logic        wbuf;
  head_t [1:0] whead;
  row_t  [1:0] wtoken;
  prob_t [1:0] wprob;

  // PAGE HAND-OFF
  logic                  valid;
  logic                  ready;   // the value work of the tile is done and its buffer is free
  mark_e                 mark;
  tag_t                  tag;
  logic                  buffer;
  shift_t [NumHeads-1:0] shift;   // accumulator rescale 2^-shift
  logic [NumHeads-1:0]   fresh;   // first contribution of the head: overwrite

  modport src(
      output we,
      output wbuf,
      output whead,
      output wtoken,
      output wprob,
      output valid,
      output mark,
      output tag,
      output buffer,
      output shift,
      output fresh,
      input ready
  );
  modport dst(
      input we,
      input wbuf,
      input whead,
      input wtoken,
      input wprob,
      input valid,
      input mark,
      input tag,
      input buffer,
      input shift,
      input fresh,
      output ready
  );
endinterface

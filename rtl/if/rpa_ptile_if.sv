// Probability tiles from the softmax into the value accumulator's double buffer.
interface rpa_ptile_if;
  import rpa_pkg::*;

  // TILE WRITES
  logic  we;
  logic  wbuf;
  head_t whead;    // head of wprob0; wprob1 belongs to whead + 1
  row_t  wtoken;
  logic  wpair;
  prob_t wprob0;
  prob_t wprob1;

  // PAGE HAND-OFF
  logic                 valid;
  logic                 ready;   // the value work of the tile is done and its buffer is free
  mark_e                mark;
  tag_t                 tag;
  logic                 buffer;
  shift_t [NumHeads-1:0] shift;  // accumulator rescale 2^-shift
  logic [NumHeads-1:0]  fresh;   // first contribution of the head: overwrite

  modport src(
      output we,
      output wbuf,
      output whead,
      output wtoken,
      output wpair,
      output wprob0,
      output wprob1,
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
      input wpair,
      input wprob0,
      input wprob1,
      input valid,
      input mark,
      input tag,
      input buffer,
      input shift,
      input fresh,
      output ready
  );
endinterface

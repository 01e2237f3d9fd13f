// Final per-head softmax state of a job.
interface rpa_head_if;
  import rpa_pkg::*;

  logic                   valid;
  logic                   ready;
  mark_e                  mark;
  tag_t                   tag;
  runmax_t [NumHeads-1:0] runmax;   // integer running maximum
  fp32_t [NumHeads-1:0]   sum;      // running sum of exponentials
  logic [NumHeads-1:0]    empty;    // no unmasked score reached the head
  logic [NumHeads-1:0]    poison;   // a NaN or plus-infinity score reached the head

  modport src(
      output valid,
      output mark,
      output tag,
      output runmax,
      output sum,
      output empty,
      output poison,
      input ready
  );
  modport dst(
      input valid,
      input mark,
      input tag,
      input runmax,
      input sum,
      input empty,
      input poison,
      output ready
  );
endinterface

// A staged K or V page. Ready retires the item and frees its staging slot.
interface rpa_page_if;
  import rpa_pkg::*;

  logic                      valid;
  logic                      ready;
  mark_e                     mark;
  tag_t                      tag;
  logic [StageSlotWidth-1:0] slot;
  row_t                      first;   // first valid token row
  row_t                      last;    // last valid token row

  modport src(output valid, output mark, output tag, output slot, output first, output last, input ready);
  modport dst(input valid, input mark, input tag, input slot, input first, input last, output ready);
endinterface

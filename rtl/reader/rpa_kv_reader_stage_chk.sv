// Staging ring invariants: live pages never overlap and writes stay inside the filling page.
module rpa_kv_reader_stage_chk
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input fmt_e                       head_fmt,
    input logic                       head_dim128,
    input logic  [StageSlotWidth-1:0] fill_slot,
    input logic  [StageAddrWidth-1:0] head_addr,
    input logic                       write,
    input logic                       open,
    input logic                       close,
    input logic                       cancel,
    input logic                       marker,
    input logic                       push,
    input mark_e                      push_mark,
    input logic  [StageSlotWidth-1:0] push_slot,
    input logic                       pop,
    input logic                       pop_data,
    input logic  [StageSlotWidth-1:0] pop_slot
);

  typedef logic [StageBeats-1:0] beat_mask_t;

  beat_mask_t fill_mask;
  beat_mask_t open_mask;
  beat_mask_t live_mask;
  beat_mask_t closed_masks[$];
  logic [StageSlotWidth-1:0] closed_slots[$];
  logic retire_matches;
  int unsigned pushed_items;
  int unsigned popped_items;

  function automatic beat_mask_t page_mask(logic [StageSlotWidth-1:0] page_slot, fmt_e fmt,
                                           logic dim128);
    beat_mask_t  mask = '0;
    int unsigned page_beats = PageTokens << row_beats_log2(fmt, dim128);
    for (int unsigned beat = 0; beat < page_beats; beat++)
    mask[int'(page_slot)*page_beats+beat] = 1'b1;
    return mask;
  endfunction

  assign open_mask = page_mask(fill_slot, head_fmt, head_dim128);

  always_comb begin
    live_mask = fill_mask;
    foreach (closed_masks[i]) live_mask |= closed_masks[i];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_mask <= '0;
      closed_masks.delete();
      closed_slots.delete();
      pushed_items <= 0;
      popped_items <= 0;
    end else begin
      if (open) fill_mask <= open_mask;
      if (close) begin
        closed_masks.push_back(open ? open_mask : fill_mask);
        closed_slots.push_back(fill_slot);
        fill_mask <= '0;
      end
      if (cancel) fill_mask <= '0;
      if (pop_data && closed_masks.size() != 0) begin
        void'(closed_masks.pop_front());
        void'(closed_slots.pop_front());
      end
      pushed_items <= pushed_items + ((close || marker) ? 1 : 0);
      popped_items <= popped_items + (pop ? 1 : 0);
    end
  end

  always_comb begin
    retire_matches = 1'b0;
    if (closed_slots.size() != 0) retire_matches = (closed_slots[0] == pop_slot);
  end

  // PAGE PLACEMENT
  open_on_free_beats :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> (open_mask & live_mask) == '0);

  write_inside_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> (open ? open_mask[head_addr] : fill_mask[head_addr]));

  open_once :
  assert property (@(posedge clk) disable iff (!rst_n) open && !close |-> fill_mask == '0);

  // PAGE ITEMS
  item_names_page_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      close |=> push && push_mark == MARK_DATA && push_slot == $past(
      fill_slot
  ));

  retire_in_page_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_data |-> retire_matches);

  items_not_invented :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> popped_items < pushed_items);

endmodule

bind rpa_kv_reader_stage rpa_kv_reader_stage_chk u_stage_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_fmt   (head_fmt),
    .head_dim128(head_dim128),
    .fill_slot  (fill_slot),
    .head_addr  (head_addr),
    .write      (write),
    .open       (open),
    .close      (close),
    .cancel     (cancel),
    .marker     (marker),
    .push       (push_q),
    .push_mark  (push_item_q.mark),
    .push_slot  (push_item_q.slot),
    .pop        (pop),
    .pop_data   (pop_data),
    .pop_slot   (pages.slot)
);

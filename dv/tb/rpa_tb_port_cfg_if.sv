interface rpa_tb_port_cfg_if;

  // READ CHANNELS
  int     read_latency = 200;
  int     ar_ready_pct = 100;
  int     r_gap_pct = 0;
  bit     reorder = 0;  // pick among ready IDs at random instead of oldest first
  bit     interleave = 0;  // switch ID between beats of one burst
  bit     hold_reads = 0;  // keep arready low
  bit     hold_responses = 0;  // keep rvalid low once the shown beat is taken
  bit [7:0] hold_read_ids = '0;  // IDs whose bursts may not start on R

  // WRITE CHANNELS
  int     aw_ready_pct = 100;
  int     w_ready_pct = 100;
  int     b_delay_min = 0;
  int     b_delay_max = 0;
  int     aw_hold = 0;  // 1 awready low until the burst's first W beat is valid, 2 until its wlast is taken
  int     b_credit = -1;  // B responses still allowed out, -1 for no limit

  // STATISTICS
  longint r_beats = 0;
  longint aw_bursts = 0;
  int     max_reads_outstanding = 0;
  longint w_beats = 0;
  bit     w_in_burst = 0;  // a W beat without wlast has been taken
  int     writes_outstanding = 0;  // AW taken, B not yet taken
  int     max_writes_outstanding = 0;
  int     b_queued = 0;  // responses with their last W beat taken, waiting for B

  // ERROR BURST
  // The last accepted read burst that answers with an error, and the bursts
  // issued before and after it that are still open.
  longint error_ars = 0;
  int     error_ar_id = -1;
  bit     error_burst_open = 0;
  int     reads_before_error = 0;
  int     reads_after_error = 0;

  // LAST RESET
  longint reset_edge = -1;  // cycle_count at its first edge
  bit     bvalid_at_reset = 0;  // bvalid in the cycle ending at that edge

  // PORT RULES
  // The counts are kept always. An early W beat is an error only with
  // strict_w_order set, and the cycle logs fill only with log_events set.
  bit     strict_w_order = 0;
  bit     log_events = 0;
  longint r_beat_cycles[$];
  longint ar_cycles[$];  // cycle in which arvalid first went high
  longint ar_addrs[$];
  longint b_cycles[$];
  longint w_first_beats = 0;
  longint w_early = 0;  // first beats valid before their AWVALID was high a cycle
  longint aw_held = 0;  // cycles with awvalid high and awready held back by aw_hold
  longint ready_checked = 0;
  longint ready_first_checked = 0;  // first cycles after a reset
  longint ready_low = 0;  // rst_n high and rready or bready low
  longint reset_checked = 0;
  longint reset_driven = 0;  // rst_n low and an AXI valid or ready high
  longint reset_entries = 0;
  bit [2:0] valids_now = '0;  // arvalid, awvalid and wvalid in the last cycle
  bit [2:0] valids_at_reset = '0;  // arvalid, awvalid and wvalid in the cycle before the last reset

endinterface

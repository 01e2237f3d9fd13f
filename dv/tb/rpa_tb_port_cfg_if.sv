interface rpa_tb_port_cfg_if;

  // READ CHANNELS
  int     read_latency = 200;
  int     ar_ready_pct = 100;
  int     r_gap_pct = 0;
  bit     reorder = 0;  // pick among ready IDs at random instead of oldest first
  bit     interleave = 0;  // switch ID between beats of one burst
  bit     hold_reads = 0;  // keep arready low
  bit     hold_responses = 0;  // keep rvalid low once the shown beat is taken

  // WRITE CHANNELS
  int     aw_ready_pct = 100;
  int     w_ready_pct = 100;
  int     b_delay_min = 0;
  int     b_delay_max = 0;

  // STATISTICS
  longint r_beats = 0;
  longint aw_bursts = 0;
  int     max_reads_outstanding = 0;
  longint w_beats = 0;
  bit     w_in_burst = 0;  // a W beat without wlast has been taken
  int     writes_outstanding = 0;  // AW taken, B not yet taken
  int     max_writes_outstanding = 0;

endinterface

class rpa_tb_env;
  rpa_tb_apb_driver apb[NumCopies];
  virtual rpa_tb_port_cfg_if port[NumCopies];
  rpa_tb_job_builder builder;
  rpa_tb_scoreboard board;

  function new(virtual rpa_tb_ctrl_if ctrl0, virtual rpa_tb_ctrl_if ctrl1,
               virtual rpa_tb_port_cfg_if port0, virtual rpa_tb_port_cfg_if port1);
    apb[0]  = new(ctrl0, 0);
    apb[1]  = new(ctrl1, 1);
    port[0] = port0;
    port[1] = port1;
    builder = new(40'h31_2000_0000);
    board   = new(apb[0], apb[1]);
  endfunction

  task automatic reset_copy(int copy, int hold);
    bit [31:0] unused_data;
    bit unused_slverr;
    apb[copy].reset(hold, 1'b0, 1'b0, 12'h0, 32'h0, unused_data, unused_slverr);
    board.forget_copy(copy);
  endtask

  function void quiet_port(int copy);
    port[copy].ar_ready_pct = 100;
    port[copy].r_gap_pct = 0;
    port[copy].reorder = 1'b0;
    port[copy].interleave = 1'b0;
    port[copy].hold_reads = 1'b0;
    port[copy].hold_responses = 1'b0;
    port[copy].hold_read_ids = '0;
    port[copy].aw_ready_pct = 100;
    port[copy].w_ready_pct = 100;
    port[copy].b_delay_min = 0;
    port[copy].b_delay_max = 0;
    port[copy].b_credit = -1;
    port[copy].read_latency = 200;
  endfunction

  function void busy_port(int copy);
    port[copy].ar_ready_pct = rand_range(30, 100);
    port[copy].r_gap_pct = rand_range(0, 40);
    port[copy].reorder = 1'b1;
    port[copy].interleave = 1'b1;
    port[copy].hold_reads = 1'b0;
    port[copy].hold_responses = 1'b0;
    port[copy].hold_read_ids = '0;
    port[copy].aw_ready_pct = rand_range(30, 100);
    port[copy].w_ready_pct = rand_range(30, 100);
    port[copy].b_delay_min = 0;
    port[copy].b_delay_max = rand_range(0, 40);
    port[copy].b_credit = -1;
    port[copy].read_latency = chance(50) ? 200 : rand_range(1, 60);
  endfunction

  task automatic run_job(rpa_tb_job job);
    board.submit(job);
    board.drain(job.copy);
  endtask

  task automatic read_counters(int copy, output longint cycles, output longint rbeats,
                               output longint score);
    bit [31:0] value;
    apb[copy].read_ok(AddrCntCycles, value);
    cycles = value;
    apb[copy].read_ok(AddrCntRbeats, value);
    rbeats = value;
    apb[copy].read_ok(AddrCntScore, value);
    score = value;
  endtask

  function void target(string name, real value, real limit);
    bit pass = value >= limit;
    $display("TARGET %s %0.4f %0.2f %s", name, value, limit, pass ? "PASS" : "FAIL");
    if (!pass) tb_error($sformatf("%s: %0.4f below %0.2f", name, value, limit));
  endfunction
endclass

class rpa_test_smoke extends rpa_tb_test;
  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  task run();
    int head_dims[2] = '{64, 128};
    int groups[3] = '{1, 3, 8};
    int count = 0;
    watchdog_cycles = 400_000;
    power_on();
    env.quiet_port(0);
    for (int fmt = Fp8; fmt <= Bf16; fmt++)
      foreach (head_dims[di])
        foreach (groups[gi]) begin
          int tokens = rand_range(20, 40);
          int unsigned first = rand_range(0, 40);
          string name = $sformatf("smoke_%s_d%0d_g%0d", fmt_name(fmt), head_dims[di], groups[gi]);
          env.run_job(builder.attention(
                      name, 0, OpNorm, fmt, head_dims[di], groups[gi], first, first + tokens));
          count++;
        end
    finish_checks(count);
  endtask
endclass

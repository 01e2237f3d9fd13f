class rpa_test_modes extends rpa_tb_test;
  function new(rpa_tb_env env);
    super.new(env);
  endfunction

  task run();
    tb_error("rpa_test_modes: no test body yet");
  endtask
endclass

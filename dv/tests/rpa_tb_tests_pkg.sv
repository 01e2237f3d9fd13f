package rpa_tb_tests_pkg;
  import rpa_pkg::*;
  import rpa_tb_pkg::*;

  localparam int Fp8 = 0;
  localparam int Bf16 = 1;
  localparam int OpNorm = 0;
  localparam int OpPartial = 1;

  function automatic string fmt_name(int fmt);
    string name = "fp8";
    if (fmt == Bf16) name = "bf16";
    return name;
  endfunction

  class rpa_tb_test;
    rpa_tb_env env;
    rpa_tb_job_builder builder;
    rpa_tb_scoreboard board;

    function new(rpa_tb_env env);
      this.env = env;
      builder = env.builder;
      board = env.board;
    endfunction

    virtual task run();
    endtask

    task automatic power_on();
      fork
        env.reset_copy(0, 10);
        env.reset_copy(1, 10);
      join
      for (int copy = 0; copy < NumCopies; copy++) env.apb[copy].expect_read(AddrId, IdValue, "ID");
    endtask

    // K row (value = 0) or V row (value = 1) of a token, through the block table
    function automatic longint row_addr(rpa_tb_job job, bit value, longint token);
      longint table_addr = job.get_addr(REG_BT_LO);
      longint page = {32'h0, tb_mem_read32(table_addr + 4 * (token / 16))};
      longint row_bytes = job.head_dim() * (job.fmt() == Bf16 ? 2 : 1);
      longint base = job.get_addr(value ? REG_V_LO : REG_K_LO);
      return (base + page * job.regs[REG_PAGE_STRIDE] + (token % 16) * row_bytes) & AddrMask;
    endfunction

    // KV burst of a job that falls in its K pages
    function automatic bit key_burst(rpa_tb_job job, int index);
      longint addr = tb_job_burst_addr(job.model_id, CatKv, index);
      return ((addr - job.k_region) & AddrMask) < job.k_span;
    endfunction

    function automatic void set_elem(longint row, int fmt, int index, int bits);
      if (fmt == Bf16) begin
        tb_mem_write8(row + 2 * index, bits & 255);
        tb_mem_write8(row + 2 * index + 1, (bits >> 8) & 255);
      end else tb_mem_write8(row + index, bits & 255);
    endfunction

    function automatic void set_row(longint row, int fmt, int count, int bits);
      for (int j = 0; j < count; j++) set_elem(row, fmt, j, bits);
    endfunction

    function automatic int status_error(rpa_tb_job job);
      return job.status < 0 ? -1 : (job.status >> 4) & 3;
    endfunction

    function automatic void expect_error(rpa_tb_job job, int expected);
      int seen = status_error(job);
      if (seen != expected)
        tb_error(
            $sformatf(
            "%s: finished with error code %0d, the test needs %0d", job.describe(), seen, expected
            ));
    endfunction

    task automatic run_all(rpa_tb_job jobs[$]);
      foreach (jobs[i]) board.submit(jobs[i]);
      for (int copy = 0; copy < NumCopies; copy++) board.drain(copy);
    endtask

    // end of test checks
    function automatic void finish_checks(int expected_jobs);
      if (board.jobs_checked != expected_jobs)
        tb_error($sformatf(
                 "%0d jobs checked, the test submitted %0d", board.jobs_checked, expected_jobs));
      for (int copy = 0; copy < NumCopies; copy++) begin
        int outstanding = tb_port_outstanding(copy);
        if (outstanding != 0)
          tb_error($sformatf("port %0d still has %0d read bursts outstanding", copy, outstanding));
      end
      tb_note($sformatf("%0d jobs checked, %0d failed", board.jobs_checked, board.jobs_failed));
    endfunction
  endclass

  `include "rpa_test_smoke.svh"
  `include "rpa_test_corners.svh"
  `include "rpa_test_random.svh"
  `include "rpa_test_errors.svh"
  `include "rpa_test_reset.svh"
  `include "rpa_test_split_merge.svh"
  `include "rpa_test_perf.svh"
  `include "rpa_test_online.svh"
  `include "rpa_test_stale_staging.svh"
  `include "rpa_test_underflow.svh"
  `include "rpa_test_queue_order.svh"
  `include "rpa_test_gate.svh"
  `include "rpa_test_modes.svh"
  `include "rpa_test_error_points.svh"
  `include "rpa_test_error_soak.svh"
  `include "rpa_test_error_reset.svh"
  `include "rpa_test_bus_edges.svh"
  `include "rpa_test_numerics_extremes.svh"
  `include "rpa_test_rules.svh"
  `include "rpa_test_accuracy.svh"
  `include "rpa_test_accuracy_edges.svh"

  function automatic rpa_tb_test create_test(string name, rpa_tb_env env);
    rpa_test_smoke smoke;
    rpa_test_corners corners;
    rpa_test_random random;
    rpa_test_errors errors;
    rpa_test_reset reset;
    rpa_test_split_merge split_merge;
    rpa_test_perf_port perf_port;
    rpa_test_perf_mult perf_mult;
    rpa_test_online online;
    rpa_test_stale_staging stale_staging;
    rpa_test_underflow underflow;
    rpa_test_queue_order queue_order;
    rpa_test_gate gate;
    rpa_test_modes modes;
    rpa_test_modes_pairs modes_pairs;
    rpa_test_error_points error_points;
    rpa_test_error_soak error_soak;
    rpa_test_error_reset error_reset;
    rpa_test_bus_edges bus_edges;
    rpa_test_numerics_extremes numerics_extremes;
    rpa_test_rules rules;
    rpa_test_accuracy accuracy;
    rpa_test_accuracy_edges accuracy_edges;
    case (name)
      "smoke": begin
        smoke = new(env);
        return smoke;
      end
      "corners": begin
        corners = new(env);
        return corners;
      end
      "random": begin
        random = new(env);
        return random;
      end
      "errors": begin
        errors = new(env);
        return errors;
      end
      "reset": begin
        reset = new(env);
        return reset;
      end
      "split_merge": begin
        split_merge = new(env);
        return split_merge;
      end
      "perf_port": begin
        perf_port = new(env);
        return perf_port;
      end
      "perf_mult": begin
        perf_mult = new(env);
        return perf_mult;
      end
      "online": begin
        online = new(env);
        return online;
      end
      "stale_staging": begin
        stale_staging = new(env);
        return stale_staging;
      end
      "underflow": begin
        underflow = new(env);
        return underflow;
      end
      "queue_order": begin
        queue_order = new(env);
        return queue_order;
      end
      "gate": begin
        gate = new(env);
        return gate;
      end
      "modes": begin
        modes = new(env);
        return modes;
      end
      "modes_pairs": begin
        modes_pairs = new(env);
        return modes_pairs;
      end
      "error_points": begin
        error_points = new(env);
        return error_points;
      end
      "error_soak": begin
        error_soak = new(env);
        return error_soak;
      end
      "error_reset_read": begin
        error_reset = new(env, '{"read"});
        return error_reset;
      end
      "error_reset_write": begin
        error_reset = new(env, '{"write"});
        return error_reset;
      end
      "error_reset_irq": begin
        error_reset = new(env, '{"irq"});
        return error_reset;
      end
      "error_reset_descriptor": begin
        error_reset = new(env, '{"descriptor"});
        return error_reset;
      end
      "bus_edges": begin
        bus_edges = new(env);
        return bus_edges;
      end
      "numerics_extremes": begin
        numerics_extremes = new(env);
        return numerics_extremes;
      end
      "rules": begin
        rules = new(env, '{"ready_rules", "apb_timing", "reset_access", "counter_clear",
                           "cycle_window", "irq_meet", "reset_outputs_read"});
        return rules;
      end
      "rules_reset_outputs": begin
        rules = new(env, '{"reset_outputs"});
        return rules;
      end
      "rules_aw_after_w": begin
        rules = new(env, '{"write_order_w"});
        return rules;
      end
      "rules_aw_after_wlast": begin
        rules = new(env, '{"write_order_wlast"});
        return rules;
      end
      "accuracy_recipe": begin
        accuracy = new(env, "recipe");
        return accuracy;
      end
      "accuracy_gaussian": begin
        accuracy = new(env, "gaussian");
        return accuracy;
      end
      "accuracy_channel": begin
        accuracy = new(env, "channel");
        return accuracy;
      end
      "accuracy_subnormal_k": begin
        accuracy_edges = new(env, "subnormal_k");
        return accuracy_edges;
      end
      "accuracy_tiny_scores": begin
        accuracy_edges = new(env, "tiny_scores");
        return accuracy_edges;
      end
      "accuracy_subnormal_v": begin
        accuracy_edges = new(env, "subnormal_v");
        return accuracy_edges;
      end
      default: return null;
    endcase
  endfunction

endpackage

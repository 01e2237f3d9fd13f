package rpa_tb_pkg;
  import rpa_pkg::*;

  // DPI: MEMORY STORE
  import "DPI-C" function void tb_mem_write8(
    input longint addr,
    input int value
  );
  import "DPI-C" function void tb_mem_write32(
    input longint addr,
    input int value
  );
  import "DPI-C" function int tb_mem_read32(input longint addr);
  import "DPI-C" function void tb_mem_read_beat(
    input longint addr,
    output bit [DataWidth-1:0] data
  );
  import "DPI-C" function void tb_mem_fill_bytes(
    input longint addr,
    input int count,
    input int seed
  );
  import "DPI-C" function void tb_mem_fill(
    input longint addr,
    input int count,
    input int fmt,
    input int exp_lo,
    input int exp_hi,
    input int sign_mode,
    input int special_permille,
    input int special_mask,
    input int seed
  );

  // DPI: JOBS AND PORTS
  import "DPI-C" function int tb_job_register(
    input int port,
    input bit [32*21-1:0] regs
  );
  import "DPI-C" function void tb_job_inject_read(
    input int id,
    input int category,
    input int index,
    input int resp,
    input int later
  );
  import "DPI-C" function void tb_job_inject_read_beat(
    input int id,
    input int beat
  );
  import "DPI-C" function void tb_job_inject_write(
    input int id,
    input int index,
    input int resp
  );
  import "DPI-C" function void tb_job_inject_write_last(
    input int id,
    input int resp
  );
  import "DPI-C" function int tb_job_burst_count(
    input int id,
    input int category
  );
  import "DPI-C" function longint tb_job_burst_addr(
    input int id,
    input int category,
    input int index
  );
  import "DPI-C" function int tb_job_burst_beats(
    input int id,
    input int category,
    input int index
  );
  import "DPI-C" function int tb_job_beats_expected(input int id);
  import "DPI-C" function int tb_job_reads_outstanding(input int id);
  import "DPI-C" function int tb_job_inject_outstanding(input int id);
  import "DPI-C" function int tb_job_inject_owed_ahead(input int id);
  import "DPI-C" function int tb_job_reads_issued(input int id);
  import "DPI-C" function void tb_job_forget(input int id);
  import "DPI-C" function int tb_job_evaluate(
    input  int id,
    output int nan
  );
  import "DPI-C" function int tb_job_check_output(input int id);
  import "DPI-C" function int tb_job_written_bytes(input int id);
  import "DPI-C" function int tb_job_check_reads(input int id);
  import "DPI-C" function int tb_job_writes_done(input int id);
  import "DPI-C" function void tb_job_retire(input int id);
  import "DPI-C" function void tb_json_dump(
    input string path,
    input string name,
    input bit [32*21-1:0] regs,
    input longint out_addr
  );
  import "DPI-C" function int tb_port_ar(
    input int port,
    input longint addr,
    input int beats,
    output int id,
    output int resp
  );
  import "DPI-C" function void tb_port_rdone(
    input int port,
    input int id
  );
  import "DPI-C" function int tb_port_outstanding(input int port);
  import "DPI-C" function int tb_port_ar_error_beat(input int port);
  import "DPI-C" function int tb_port_aw(
    input int port,
    input longint addr,
    input int beats,
    output int id,
    output int resp
  );
  import "DPI-C" function int tb_port_wbeat(
    input int port,
    input int id,
    input longint addr,
    input bit [DataWidth-1:0] data
  );
  import "DPI-C" function void tb_port_bresp(
    input int port,
    input int id
  );
  import "DPI-C" function void tb_port_reset(input int port);

  // TESTBENCH CONSTANTS
  localparam int NumCopies = 2;
  localparam int NumDescRegs = 21;
  localparam longint AddrMask = (longint'(1) << AddrWidth) - 1;

  localparam int RespSlverr = 2;
  localparam int RespDecerr = 3;

  localparam int CatTable = 0;
  localparam int CatQuery = 1;
  localparam int CatKv = 2;
  localparam int CatPartial = 3;

  // REGISTER MAP
  localparam bit [11:0] AddrId = 12'h000;
  localparam bit [11:0] AddrQueue = 12'h004;
  localparam bit [11:0] AddrDoorbell = 12'h008;
  localparam bit [11:0] AddrRetire = 12'h00C;
  localparam bit [11:0] AddrIrqStatus = 12'h010;
  localparam bit [11:0] AddrIrqEnable = 12'h014;
  localparam bit [11:0] AddrRefused = 12'h018;
  localparam bit [11:0] AddrCntCycles = 12'h020;
  localparam bit [11:0] AddrCntRbeats = 12'h024;
  localparam bit [11:0] AddrCntScore = 12'h028;
  localparam bit [11:0] AddrCntClear = 12'h02C;
  localparam bit [11:0] AddrDesc = 12'h040;
  localparam bit [11:0] AddrJobStatus = 12'h100;
  localparam bit [31:0] IdValue = 32'h5250_4131;

  typedef enum int {
    REG_CFG,
    REG_TOK_BEGIN,
    REG_TOK_END,
    REG_WIN_BEGIN,
    REG_BT_LO,
    REG_BT_HI,
    REG_K_LO,
    REG_K_HI,
    REG_V_LO,
    REG_V_HI,
    REG_PAGE_STRIDE,
    REG_K_SCALE,
    REG_V_SCALE,
    REG_Q_LO,
    REG_Q_HI,
    REG_OUT_LO,
    REG_OUT_HI,
    REG_PART_LO,
    REG_PART_HI,
    REG_PART_COUNT,
    REG_PART_STRIDE
  } desc_reg_e;

  // STAGING READ-BACK MASKS
  function automatic bit [31:0] desc_reg_mask(int index);
    case (index)
      REG_CFG: return 32'h010F_FF33;
      REG_BT_HI, REG_K_HI, REG_V_HI, REG_Q_HI, REG_OUT_HI, REG_PART_HI: return 32'h0000_00FF;
      REG_PART_COUNT: return 32'h0000_001F;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // RUN STATE
  longint watchdog_cycles = 2_000_000;
  longint cycle_count = 0;
  int error_count = 0;
  int error_limit = 20;
  string json_path = "";

  function automatic void tb_error(string message);
    error_count++;
    $display("ERROR [%0d] %s", cycle_count, message);
    if (error_count >= error_limit) $fatal(1, "too many errors");
  endfunction

  function automatic void tb_note(string message);
    $display("NOTE  [%0d] %s", cycle_count, message);
  endfunction

  // RANDOM VALUES
  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo, 0));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit [31:0] rand_fp32(int exp_lo, int exp_hi, bit negative_allowed);
    bit sign = negative_allowed ? 1'($urandom) : 1'b0;
    return {sign, 8'(rand_range(exp_lo, exp_hi)), 23'($urandom)};
  endfunction

  function automatic longint align_up(longint value, longint align);
    return (value + align - 1) / align * align;
  endfunction

  `include "rpa_tb_apb_driver.svh"
  `include "rpa_tb_job.svh"
  `include "rpa_tb_job_builder.svh"
  `include "rpa_tb_scoreboard.svh"
  `include "rpa_tb_env.svh"

endpackage

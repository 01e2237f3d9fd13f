class rpa_tb_job;
  string name;
  int copy;
  bit [31:0] regs[NumDescRegs];
  longint k_region;  // K pages the job may read
  longint k_span;

  int model_id = -1;
  int slot = -1;
  bit dump_json;
  bit refused;
  int status = -1;
  longint doorbell_cycle = -1;  // cycle in which the doorbell access completed

  int read_inject_category = -1;
  int read_inject_index;
  int read_inject_resp;
  bit read_inject_later;
  int read_inject_beat = -1;  // the one failing beat, -1 for every beat of the burst
  int write_inject_index = -1;
  int write_inject_resp;
  bit write_inject_last;  // fail the write burst that ends the output

  function new(string name);
    this.name = name;
  endfunction

  function void set_cfg(int op, int fmt, int head_dim, int heads, bit irq_enable);
    regs[REG_CFG] = 32'(op & 3) | (32'(fmt & 3) << 4) | (32'(head_dim & 255) << 8) | (32'(heads & 15) << 16) |
        (32'(irq_enable) << 24);
  endfunction

  function void set_addr(int lo, longint addr);
    regs[lo]   = addr[31:0];
    regs[lo+1] = {24'h0, addr[39:32]};
  endfunction

  function longint get_addr(int lo);
    return {24'h0, regs[lo+1][7:0], regs[lo]};
  endfunction

  function int op();
    return int'(regs[REG_CFG][1:0]);
  endfunction

  function int fmt();
    return int'(regs[REG_CFG][5:4]);
  endfunction

  function int head_dim();
    return int'(regs[REG_CFG][15:8]);
  endfunction

  function int heads();
    return int'(regs[REG_CFG][19:16]);
  endfunction

  function int out_bytes();
    return op() == 1 ? 256 + 4 * heads() * head_dim() : 2 * heads() * head_dim();
  endfunction

  function bit [32*NumDescRegs-1:0] packed_regs();
    bit [32*NumDescRegs-1:0] value;
    foreach (regs[i]) value[32*i+:32] = regs[i];
    return value;
  endfunction

  function rpa_tb_job clone(string new_name);
    rpa_tb_job job = new(new_name);
    job.copy = copy;
    job.regs = regs;
    job.k_region = k_region;
    job.k_span = k_span;
    return job;
  endfunction

  function string describe();
    return $sformatf(
        "%s (copy %0d op %0d fmt %0d d %0d G %0d tokens %0d..%0d win %0d)",
        name,
        copy,
        op(),
        fmt(),
        head_dim(),
        heads(),
        regs[REG_TOK_BEGIN],
        regs[REG_TOK_END],
        regs[REG_WIN_BEGIN]
    );
  endfunction
endclass

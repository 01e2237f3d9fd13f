// Formal harness of the front end's APB slave against a step model of its registers.
module rpa_cmd_frontend_apb_formal
  import rpa_pkg::*;
#(
    localparam int unsigned CountWidth = TagWidth + 1,
    localparam int unsigned StagingWords = 21
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [             2:0] pprot,
    input logic                    read_ready,
    input logic                    done,
    input logic [             1:0] done_err,
    input logic                    done_nan,
    input logic                    perf_r_beat,
    input logic                    perf_score
);

  // DESIGN UNDER PROOF
  rpa_job_if read_job ();
  rpa_cjob_if compute_job ();

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  assign read_job.ready       = read_ready;
  assign compute_job.done     = done;
  assign compute_job.done_err = err_e'(done_err);
  assign compute_job.done_nan = done_nan;

  rpa_cmd_frontend u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .read_job   (read_job),
      .compute_job(compute_job),
      .perf_r_beat(perf_r_beat),
      .perf_score (perf_score),
      .irq        (irq)
  );

  // REGISTER MAP
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrQueue = 12'h004;
  localparam logic [11:0] AddrDoorbell = 12'h008;
  localparam logic [11:0] AddrRetire = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrRefused = 12'h018;
  localparam logic [11:0] AddrCntCycles = 12'h020;
  localparam logic [11:0] AddrCntRbeats = 12'h024;
  localparam logic [11:0] AddrCntScore = 12'h028;
  localparam logic [11:0] AddrCntClear = 12'h02C;
  localparam logic [11:0] AddrStaging = 12'h040;
  localparam logic [11:0] AddrStagingLast = 12'h090;
  localparam logic [11:0] AddrJobStatus = 12'h100;
  localparam logic [11:0] AddrJobStatusLast = 12'h13C;
  localparam logic [31:0] IdValue = 32'h5250_4131;

  function automatic logic [31:0] staging_mask(input int word);
    case (word)
      0:                      return 32'h010F_FF33;
      5, 7, 9, 14, 16, 18:    return 32'h0000_00FF;
      19:                     return 32'h0000_001F;
      default:                return 32'hFFFF_FFFF;
    endcase
  endfunction

  // ACCESS PHASES
  // A first access-phase cycle is one with psel and penable that does not follow another, so an
  // access held across reset starts again in the first cycle after it.
  logic                  started = 1'b0;
  logic                  first;
  logic                  waiting;
  logic [          11:0] address;
  logic                  full_strobe;

  assign address     = {paddr[11:2], 2'b00};
  assign full_strobe = (pstrb == 4'b1111);
  assign first       = rst_n && psel && penable && !waiting;

  // DECODE
  logic                  mapped;
  logic                  writable;
  logic                  staging;
  logic                  job_status;
  int unsigned           staging_word;
  tag_t                  status_entry;

  assign staging      = (address >= AddrStaging) && (address <= AddrStagingLast);
  assign job_status   = (address >= AddrJobStatus) && (address <= AddrJobStatusLast);
  assign staging_word = 32'(address - AddrStaging) >> 2;
  assign status_entry = tag_t'(address >> 2);

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    case (address)
      AddrId, AddrQueue, AddrRefused, AddrCntCycles, AddrCntRbeats, AddrCntScore: ;
      AddrDoorbell, AddrRetire, AddrIrqStatus, AddrIrqEnable, AddrCntClear: writable = 1'b1;
      default: begin
        if (staging) writable = 1'b1;
        else if (!job_status) mapped = 1'b0;
      end
    endcase
  end

  // DESIGN STATE
  logic        [StagingWords-1:0][31:0] stage;
  logic        [StagingWords-1:0][31:0] shadow;  // staging words as the accepted writes left them
  logic        [    CountWidth-1:0]     count;
  tag_t                                 head;
  tag_t                                 tail;
  logic        [               1:0]     irq_status;
  logic        [               1:0]     irq_enable;
  logic        [              31:0]     refused;
  logic        [              31:0]     cnt_cycles;
  logic        [              31:0]     cnt_rbeats;
  logic        [              31:0]     cnt_score;
  job_state_e                           entry_state     [QueueDepth];
  err_e                                 entry_error     [QueueDepth];
  logic        [    QueueDepth-1:0]     entry_nan;

  always_comb begin
    stage[0]    = {7'd0, u_dut.u_regs.cfg_irq_en, 4'd0, u_dut.u_regs.cfg_heads,
                   u_dut.u_regs.cfg_head_dim, 2'd0, u_dut.u_regs.cfg_fmt, 2'd0,
                   u_dut.u_regs.cfg_op};
    stage[1]    = u_dut.u_regs.tok_begin;
    stage[2]    = u_dut.u_regs.tok_end;
    stage[3]    = u_dut.u_regs.win_begin;
    stage[4]    = u_dut.u_regs.bt_addr[31:0];
    stage[5]    = 32'(u_dut.u_regs.bt_addr[AddrWidth-1:32]);
    stage[6]    = u_dut.u_regs.k_base[31:0];
    stage[7]    = 32'(u_dut.u_regs.k_base[AddrWidth-1:32]);
    stage[8]    = u_dut.u_regs.v_base[31:0];
    stage[9]    = 32'(u_dut.u_regs.v_base[AddrWidth-1:32]);
    stage[10]   = u_dut.u_regs.page_stride;
    stage[11]   = u_dut.u_regs.k_scale;
    stage[12]   = u_dut.u_regs.v_scale;
    stage[13]   = u_dut.u_regs.q_addr[31:0];
    stage[14]   = 32'(u_dut.u_regs.q_addr[AddrWidth-1:32]);
    stage[15]   = u_dut.u_regs.out_addr[31:0];
    stage[16]   = 32'(u_dut.u_regs.out_addr[AddrWidth-1:32]);
    stage[17]   = u_dut.u_regs.part_addr[31:0];
    stage[18]   = 32'(u_dut.u_regs.part_addr[AddrWidth-1:32]);
    stage[19]   = 32'(u_dut.u_regs.part_count);
    stage[20]   = u_dut.u_regs.part_stride;
    count       = u_dut.count;
    head        = u_dut.head;
    tail        = u_dut.tail;
    irq_status  = u_dut.u_regs.irq_status;
    irq_enable  = u_dut.u_regs.irq_enable;
    refused     = u_dut.u_regs.refused;
    cnt_cycles  = u_dut.u_regs.cnt_cycles;
    cnt_rbeats  = u_dut.u_regs.cnt_rbeats;
    cnt_score   = u_dut.u_regs.cnt_score;
    entry_nan   = u_dut.entry_nan;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      entry_state[entry] = u_dut.entry_state[entry];
      entry_error[entry] = u_dut.entry_error[entry];
    end
  end

  // EXPECTED OUTCOME
  // The oldest entry counts as done when its JOB_STATUS state is done. That state belongs to the
  // queue and dispatch logic, which this proof does not check.
  logic                  full;
  logic                  oldest_done;
  logic                  write_ok;
  logic                  push;
  logic                  pop;
  logic                  refuse_doorbell;
  logic                  refuse_retire;
  logic                  error;
  logic                  clear_counters;
  logic [           1:0] irq_clear;
  logic [          31:0] read_value;

  assign full            = (count == CountWidth'(QueueDepth));
  assign oldest_done     = (entry_state[head] == JOB_DONE);
  assign write_ok        = first && pwrite && writable && full_strobe;
  assign refuse_doorbell = write_ok && (address == AddrDoorbell) && full;
  assign refuse_retire   = write_ok && (address == AddrRetire) && (count == '0 || !oldest_done);
  assign push            = write_ok && (address == AddrDoorbell) && !full;
  assign pop             = write_ok && (address == AddrRetire) && !refuse_retire;
  assign error           = !mapped || (pwrite && writable && !full_strobe) || refuse_doorbell
      || refuse_retire;
  assign clear_counters  = write_ok && (address == AddrCntClear) && pwdata[0];
  assign irq_clear       = (write_ok && address == AddrIrqStatus) ? pwdata[1:0] : 2'b00;

  always_comb begin
    read_value = '0;
    case (address)
      AddrId:        read_value = IdValue;
      AddrQueue:     read_value = {7'd0, full, 4'd0, tail, 4'd0, head, 3'd0, 5'(count)};
      AddrIrqStatus: read_value = 32'(irq_status);
      AddrIrqEnable: read_value = 32'(irq_enable);
      AddrRefused:   read_value = refused;
      AddrCntCycles: read_value = cnt_cycles;
      AddrCntRbeats: read_value = cnt_rbeats;
      AddrCntScore:  read_value = cnt_score;
      default: begin
        if (staging) read_value = shadow[staging_word];
        else if (job_status)
          read_value = {23'd0, entry_nan[status_entry], 2'd0, entry_error[status_entry], 2'd0,
                        entry_state[status_entry]};
      end
    endcase
    if (pwrite || !mapped) read_value = '0;
  end

  // STAGING SHADOW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      for (int word = 0; word < StagingWords; word++) begin
        if (write_ok && staging && staging_word == word)
          shadow[word] <= pwdata & staging_mask(word);
      end
    end
  end

  // EXPECTED DESCRIPTOR
  desc_t       expected;
  logic        expected_bad;
  logic [ 1:0] op;
  logic [ 1:0] format;
  logic [ 7:0] head_dim;
  logic [ 3:0] group;

  assign op       = shadow[0][1:0];
  assign format   = shadow[0][5:4];
  assign head_dim = shadow[0][15:8];
  assign group    = shadow[0][19:16];

  always_comb begin
    expected.op          = op_e'(op);
    expected.fmt         = fmt_e'(format);
    expected.dim128      = (head_dim == 8'd128);
    expected.heads       = group;
    expected.irq_en      = shadow[0][24];
    expected.tok_begin   = shadow[1];
    expected.tok_end     = shadow[2];
    expected.win_begin   = shadow[3];
    expected.bt_addr     = {shadow[5][7:0], shadow[4]};
    expected.k_base      = {shadow[7][7:0], shadow[6]};
    expected.v_base      = {shadow[9][7:0], shadow[8]};
    expected.page_stride = shadow[10];
    expected.k_scale     = shadow[11];
    expected.v_scale     = shadow[12];
    expected.q_addr      = {shadow[14][7:0], shadow[13]};
    expected.out_addr    = {shadow[16][7:0], shadow[15]};
    expected.part_addr   = {shadow[18][7:0], shadow[17]};
    expected.part_count  = shadow[19][4:0];
    expected.part_stride = shadow[20];
  end

  // DESCRIPTOR CHECKS
  always_comb begin
    expected_bad = (op == 2'd3) || (format > 2'd1) || (head_dim != 8'd64 && head_dim != 8'd128)
        || (group == 4'd0) || (group > 4'd8);
    if (op == 2'd0 || op == 2'd1) begin
      if (expected.tok_end < expected.tok_begin) expected_bad = 1'b1;
      if (expected.bt_addr[7:0] != '0 || expected.k_base[7:0] != '0) expected_bad = 1'b1;
      if (expected.v_base[7:0] != '0 || expected.page_stride[7:0] != '0) expected_bad = 1'b1;
      if (expected.q_addr[6:0] != '0) expected_bad = 1'b1;
    end
    if ((op == 2'd0 || op == 2'd2) && expected.out_addr[6:0] != '0) expected_bad = 1'b1;
    if (op == 2'd1 && expected.out_addr[7:0] != '0) expected_bad = 1'b1;
    if (op == 2'd2) begin
      if (expected.part_count == '0 || expected.part_count > 5'd16) expected_bad = 1'b1;
      if (expected.part_addr[7:0] != '0 || expected.part_stride[7:0] != '0) expected_bad = 1'b1;
    end
  end

  // COMPLETIONS AND DISPATCH
  // The interrupt and busy events are taken at the register file's own inputs, because where they
  // come from belongs to the queue and dispatch logic. The harness only remembers which jobs the
  // read side has taken, so that the compute side completes no job before that.
  logic [QueueDepth-1:0] dispatched;
  logic [           1:0] irq_set;
  logic                  busy;

  assign irq_set = {u_dut.u_regs.complete_error, u_dut.u_regs.complete_ok};
  assign busy    = u_dut.u_regs.busy;

  // PREVIOUS CYCLE
  logic                                   rst_q;
  logic                                   write_ok_q;
  logic                                   push_q;
  logic                                   pop_q;
  logic                                   refuse_doorbell_q;
  logic                                   error_q;
  logic                                   clear_counters_q;
  logic                  [           1:0] irq_clear_q;
  logic                  [           1:0] irq_set_q;
  logic                  [          31:0] read_value_q;
  logic                  [          11:0] address_q;
  logic                  [          31:0] pwdata_q;
  logic                                   staging_q;
  int unsigned                            staging_word_q;
  logic                                   busy_q;
  logic                                   perf_r_beat_q;
  logic                                   perf_score_q;
  logic                  [StagingWords-1:0][31:0] stage_q;
  logic                  [    CountWidth-1:0] count_q;
  tag_t                                   head_q;
  tag_t                                   tail_q;
  logic                  [           1:0] irq_status_q;
  logic                  [           1:0] irq_enable_q;
  logic                  [          31:0] refused_q;
  logic                  [          31:0] cnt_cycles_q;
  logic                  [          31:0] cnt_rbeats_q;
  logic                  [          31:0] cnt_score_q;
  logic                                   psel_q;
  logic                                   penable_q;
  logic                                   pready_q;
  logic                                   pwrite_q;
  logic                  [ApbAddrWidth-1:0] paddr_q;
  logic                  [           3:0] pstrb_q;
  logic                  [           2:0] pprot_q;

  always_ff @(posedge clk) begin
    started           <= 1'b1;
    waiting           <= first;
    rst_q             <= rst_n;
    write_ok_q        <= write_ok;
    push_q            <= push;
    pop_q             <= pop;
    refuse_doorbell_q <= refuse_doorbell;
    error_q           <= error;
    clear_counters_q  <= clear_counters;
    irq_clear_q       <= irq_clear;
    irq_set_q         <= irq_set;
    read_value_q      <= read_value;
    address_q         <= address;
    pwdata_q          <= pwdata;
    staging_q         <= staging;
    staging_word_q    <= staging_word;
    busy_q            <= busy;
    perf_r_beat_q     <= perf_r_beat;
    perf_score_q      <= perf_score;
    stage_q           <= stage;
    count_q           <= count;
    head_q            <= head;
    tail_q            <= tail;
    irq_status_q      <= irq_status;
    irq_enable_q      <= irq_enable;
    refused_q         <= refused;
    cnt_cycles_q      <= cnt_cycles;
    cnt_rbeats_q      <= cnt_rbeats;
    cnt_score_q       <= cnt_score;
    psel_q            <= psel;
    penable_q         <= penable;
    pready_q          <= pready;
    pwrite_q          <= pwrite;
    paddr_q           <= paddr;
    pstrb_q           <= pstrb;
    pprot_q           <= pprot;
    if (!rst_n) begin
      dispatched <= '0;
    end else begin
      if (done && compute_job.active) dispatched[compute_job.tag] <= 1'b0;
      if (read_job.valid && read_job.ready) dispatched[read_job.tag] <= 1'b1;
    end
  end

  // ENVIRONMENT
  // An APB4 master that may start an access in the cycle after the last one completes. Reset may
  // fall in any cycle, and the master may hold its access across it. The compute side completes
  // only the active job, and only after the read side has taken it.
  always_comb begin
    if (!started) assume (!rst_n);
    if (penable) assume (psel);
    if (started && rst_q && rst_n) begin
      if (psel_q && !(penable_q && pready_q)) begin
        assume (psel && penable);
        assume (pwrite == pwrite_q && paddr == paddr_q && pwdata == pwdata_q);
        assume (pstrb == pstrb_q && pprot == pprot_q);
      end
      if (penable) assume (psel_q && !(penable_q && pready_q));
    end
    if (done) assume (compute_job.active && dispatched[compute_job.tag]);
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // one wait state, and no completion in reset
      assert (pready == (rst_n && waiting));

      // response of the first access-phase cycle
      if (pready) assert (pslverr == error_q);
      if (pready && !pwrite) assert (prdata == read_value_q);

      // irq follows the two registers without a register between
      assert (irq == (rst_n && (irq_status & irq_enable) != '0));
    end

    if (started && !rst_q) begin
      // reset values
      assert (!pslverr && prdata == '0);
      assert (stage == '0 && irq_status == '0 && irq_enable == '0 && refused == '0);
      assert (cnt_cycles == '0 && cnt_rbeats == '0 && cnt_score == '0);
      assert (count == '0 && head == '0 && tail == '0);
      for (int entry = 0; entry < QueueDepth; entry++)
        assert (entry_state[entry] == JOB_FREE && entry_error[entry] == ERR_NONE);
      assert (entry_nan == '0);
    end

    if (started) begin
      // staging registers hold what the accepted writes put there
      assert (stage == shadow);
    end

    if (started && rst_n && push) begin
      // the doorbell pushes the decode of the staging words
      assert (u_dut.staged == expected);
      assert (u_dut.staged_error == expected_bad);
    end

    if (started && rst_q) begin
      // staging and enables change only by a write that is accepted
      for (int word = 0; word < StagingWords; word++) begin
        if (write_ok_q && staging_q && staging_word_q == word)
          assert (stage[word] == (pwdata_q & staging_mask(word)));
        else assert (stage[word] == stage_q[word]);
      end
      if (write_ok_q && address_q == AddrIrqEnable) assert (irq_enable == pwdata_q[1:0]);
      else assert (irq_enable == irq_enable_q);

      // a set beats a clear of the same bit
      assert (irq_status == ((irq_status_q & ~irq_clear_q) | irq_set_q));

      // queue pointers move only on an accepted doorbell or retire
      assert (count == count_q + CountWidth'(push_q) - CountWidth'(pop_q));
      assert (tail == tail_q + tag_t'(push_q));
      assert (head == head_q + tag_t'(pop_q));

      // counters
      assert (refused == refused_q + 32'(refuse_doorbell_q && refused_q != '1));
      if (clear_counters_q) begin
        assert (cnt_cycles == '0 && cnt_rbeats == '0 && cnt_score == '0);
      end else begin
        assert (cnt_cycles == cnt_cycles_q + 32'(busy_q));
        assert (cnt_rbeats == cnt_rbeats_q + 32'(perf_r_beat_q));
        assert (cnt_score == cnt_score_q + 32'(perf_score_q));
      end
    end

    // helpers for induction
    if (started && rst_n) begin
      assert (u_dut.doorbell == push && u_dut.retire == pop);
      assert (u_dut.u_regs.pready_q == waiting);
    end
  end

  // REACHABILITY
  logic [2:0] pready_back;  // pready one to three cycles ago

  always_ff @(posedge clk) pready_back <= {pready_back[1:0], pready};

  always_comb begin
    if (started && rst_q && rst_n) begin
      cover (pready && pready_back[2]);
      cover (pready && pslverr && refuse_doorbell_q);
      cover (pready && !pslverr && pop_q);
      cover (read_job.valid && read_job.ready && count_q == CountWidth'(QueueDepth));
      cover (pready && pslverr && !mapped && !pwrite);
      cover (pready && irq_set != '0 && irq_clear_q != '0);
      cover (clear_counters_q && busy_q);
      cover (push && !expected_bad && expected.dim128 && expected.fmt == FMT_BF16);
      cover (push && !expected_bad && !expected.dim128 && expected.op == OP_MERGE);
      cover (push && expected_bad && head_dim == 8'd128);
    end
    if (started && rst_q && !rst_n) cover (psel && penable && waiting);
    if (started && !rst_q && rst_n) cover (pready_q == 1'b0 && psel_q && penable_q && first);
  end

endmodule

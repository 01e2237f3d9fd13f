// APB register file of the command front end.
module rpa_cmd_frontend_regs
  import rpa_pkg::*;
#(
    localparam int unsigned CountWidth = TagWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // APB4 SLAVE
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // QUEUE
    input  logic  [CountWidth-1:0]      queue_count,
    input  tag_t                        queue_head,
    input  tag_t                        queue_tail,
    input  logic                        head_done,
    input  logic  [QueueDepth-1:0][1:0] job_state,
    input  logic  [QueueDepth-1:0][1:0] job_error,
    input  logic  [QueueDepth-1:0]      job_nan,
    output logic                        doorbell,
    output logic                        retire,
    output desc_t                       staged,
    output logic                        staged_error,

    // EVENTS
    input  logic complete_ok,     // sets IRQ_STATUS[0]
    input  logic complete_error,  // sets IRQ_STATUS[1]
    input  logic busy,
    input  logic perf_r_beat,
    input  logic perf_score,
    output logic irq
);

  localparam int unsigned WordWidth = ApbAddrWidth - 2;
  localparam int unsigned IrqBits = 2;

  localparam logic [31:0] IdValue = 32'h5250_4131;

  // REGISTER MAP
  typedef enum logic [WordWidth-1:0] {
    WORD_ID           = WordWidth'(12'h000 >> 2),
    WORD_QUEUE        = WordWidth'(12'h004 >> 2),
    WORD_DOORBELL     = WordWidth'(12'h008 >> 2),
    WORD_RETIRE       = WordWidth'(12'h00C >> 2),
    WORD_IRQ_STATUS   = WordWidth'(12'h010 >> 2),
    WORD_IRQ_ENABLE   = WordWidth'(12'h014 >> 2),
    WORD_REFUSED      = WordWidth'(12'h018 >> 2),
    WORD_CNT_CYCLES   = WordWidth'(12'h020 >> 2),
    WORD_CNT_RBEATS   = WordWidth'(12'h024 >> 2),
    WORD_CNT_SCORE    = WordWidth'(12'h028 >> 2),
    WORD_CNT_CLEAR    = WordWidth'(12'h02C >> 2),
    WORD_CFG          = WordWidth'(12'h040 >> 2),
    WORD_TOK_BEGIN    = WordWidth'(12'h044 >> 2),
    WORD_TOK_END      = WordWidth'(12'h048 >> 2),
    WORD_WIN_BEGIN    = WordWidth'(12'h04C >> 2),
    WORD_BT_ADDR_LO   = WordWidth'(12'h050 >> 2),
    WORD_BT_ADDR_HI   = WordWidth'(12'h054 >> 2),
    WORD_K_BASE_LO    = WordWidth'(12'h058 >> 2),
    WORD_K_BASE_HI    = WordWidth'(12'h05C >> 2),
    WORD_V_BASE_LO    = WordWidth'(12'h060 >> 2),
    WORD_V_BASE_HI    = WordWidth'(12'h064 >> 2),
    WORD_PAGE_STRIDE  = WordWidth'(12'h068 >> 2),
    WORD_K_SCALE      = WordWidth'(12'h06C >> 2),
    WORD_V_SCALE      = WordWidth'(12'h070 >> 2),
    WORD_Q_ADDR_LO    = WordWidth'(12'h074 >> 2),
    WORD_Q_ADDR_HI    = WordWidth'(12'h078 >> 2),
    WORD_OUT_ADDR_LO  = WordWidth'(12'h07C >> 2),
    WORD_OUT_ADDR_HI  = WordWidth'(12'h080 >> 2),
    WORD_PART_ADDR_LO = WordWidth'(12'h084 >> 2),
    WORD_PART_ADDR_HI = WordWidth'(12'h088 >> 2),
    WORD_PART_COUNT   = WordWidth'(12'h08C >> 2),
    WORD_PART_STRIDE  = WordWidth'(12'h090 >> 2)
  } word_e;

  localparam logic [WordWidth-1:0] StatusWordBase = WordWidth'(12'h100 >> 2);
  localparam int unsigned StatusIndexWidth = $clog2(QueueDepth);

  localparam logic [3:0] FullStrobe = 4'b1111;

  // APB PHASES
  logic                 access;
  logic                 pready_q;
  logic [WordWidth-1:0] word;
  logic                 full_strobe;

  assign access      = psel && penable && !pready_q;
  assign word        = paddr[ApbAddrWidth-1:2];
  assign full_strobe = (pstrb == FullStrobe);
  assign pready      = pready_q && rst_n;

  // STAGING REGISTERS
  logic  [                 1:0] cfg_op;
  logic  [                 1:0] cfg_fmt;
  logic  [                 7:0] cfg_head_dim;
  logic  [                 3:0] cfg_heads;
  logic                         cfg_irq_en;
  logic  [                31:0] tok_begin;
  logic  [                31:0] tok_end;
  logic  [                31:0] win_begin;
  addr_t                        bt_addr;
  addr_t                        k_base;
  addr_t                        v_base;
  logic  [                31:0] page_stride;
  fp32_t                        k_scale;
  fp32_t                        v_scale;
  addr_t                        q_addr;
  addr_t                        out_addr;
  addr_t                        part_addr;
  logic  [                 4:0] part_count;
  logic  [                31:0] part_stride;

  // CONTROL AND STATUS REGISTERS
  logic  [         IrqBits-1:0] irq_status;
  logic  [         IrqBits-1:0] irq_enable;
  logic  [                31:0] refused;
  logic  [                31:0] cnt_cycles;
  logic  [                31:0] cnt_rbeats;
  logic  [                31:0] cnt_score;

  // ADDRESS DECODE
  logic                         mapped;
  logic                         writable;
  logic  [                31:0] read_value;
  logic                         status_word;
  logic  [StatusIndexWidth-1:0] status_index;

  assign status_word = (word[WordWidth-1:StatusIndexWidth]
      == StatusWordBase[WordWidth-1:StatusIndexWidth]);
  assign status_index = word[StatusIndexWidth-1:0];

  always_comb begin
    mapped     = 1'b1;
    writable   = 1'b1;
    read_value = '0;
    if (status_word) begin
      writable = 1'b0;
      read_value[1:0] = job_state[status_index];
      read_value[5:4] = job_error[status_index];
      read_value[8] = job_nan[status_index];
    end else begin
      unique case (word)
        WORD_ID: begin
          writable   = 1'b0;
          read_value = IdValue;
        end
        WORD_QUEUE: begin
          writable          = 1'b0;
          read_value[4:0]   = 5'(queue_count);
          read_value[11:8]  = queue_head;
          read_value[19:16] = queue_tail;
          read_value[24]    = (queue_count == CountWidth'(QueueDepth));
        end
        WORD_DOORBELL, WORD_RETIRE, WORD_CNT_CLEAR: ;
        WORD_IRQ_STATUS:                            read_value[IrqBits-1:0] = irq_status;
        WORD_IRQ_ENABLE:                            read_value[IrqBits-1:0] = irq_enable;
        WORD_REFUSED: begin
          writable   = 1'b0;
          read_value = refused;
        end
        WORD_CNT_CYCLES: begin
          writable   = 1'b0;
          read_value = cnt_cycles;
        end
        WORD_CNT_RBEATS: begin
          writable   = 1'b0;
          read_value = cnt_rbeats;
        end
        WORD_CNT_SCORE: begin
          writable   = 1'b0;
          read_value = cnt_score;
        end
        WORD_CFG: begin
          read_value[1:0]   = cfg_op;
          read_value[5:4]   = cfg_fmt;
          read_value[15:8]  = cfg_head_dim;
          read_value[19:16] = cfg_heads;
          read_value[24]    = cfg_irq_en;
        end
        WORD_TOK_BEGIN:                             read_value = tok_begin;
        WORD_TOK_END:                               read_value = tok_end;
        WORD_WIN_BEGIN:                             read_value = win_begin;
        WORD_BT_ADDR_LO:                            read_value = bt_addr[31:0];
        WORD_BT_ADDR_HI:                            read_value[7:0] = bt_addr[AddrWidth-1:32];
        WORD_K_BASE_LO:                             read_value = k_base[31:0];
        WORD_K_BASE_HI:                             read_value[7:0] = k_base[AddrWidth-1:32];
        WORD_V_BASE_LO:                             read_value = v_base[31:0];
        WORD_V_BASE_HI:                             read_value[7:0] = v_base[AddrWidth-1:32];
        WORD_PAGE_STRIDE:                           read_value = page_stride;
        WORD_K_SCALE:                               read_value = k_scale;
        WORD_V_SCALE:                               read_value = v_scale;
        WORD_Q_ADDR_LO:                             read_value = q_addr[31:0];
        WORD_Q_ADDR_HI:                             read_value[7:0] = q_addr[AddrWidth-1:32];
        WORD_OUT_ADDR_LO:                           read_value = out_addr[31:0];
        WORD_OUT_ADDR_HI:                           read_value[7:0] = out_addr[AddrWidth-1:32];
        WORD_PART_ADDR_LO:                          read_value = part_addr[31:0];
        WORD_PART_ADDR_HI:                          read_value[7:0] = part_addr[AddrWidth-1:32];
        WORD_PART_COUNT:                            read_value[4:0] = part_count;
        WORD_PART_STRIDE:                           read_value = part_stride;
        default: begin
          mapped   = 1'b0;
          writable = 1'b0;
        end
      endcase
    end
  end

  // ACCESS OUTCOME
  logic write_ok;
  logic doorbell_write;
  logic retire_write;
  logic doorbell_refused;
  logic retire_refused;
  logic access_error;

  assign write_ok = access && pwrite && writable && full_strobe;
  assign doorbell_write = write_ok && (word == WORD_DOORBELL);
  assign retire_write = write_ok && (word == WORD_RETIRE);
  assign doorbell_refused = doorbell_write && (queue_count == CountWidth'(QueueDepth));
  assign retire_refused = retire_write && ((queue_count == '0) || !head_done);
  assign doorbell = doorbell_write && !doorbell_refused;
  assign retire = retire_write && !retire_refused;

  assign access_error = !mapped || (pwrite && writable && !full_strobe)
      || doorbell_refused || retire_refused;

  // APB RESPONSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
      pslverr  <= 1'b0;
      prdata   <= '0;
    end else begin
      pready_q <= access;
      if (access) begin
        pslverr <= access_error;
        prdata  <= pwrite ? '0 : read_value;
      end
    end
  end

  // STAGING WRITES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_op       <= '0;
      cfg_fmt      <= '0;
      cfg_head_dim <= '0;
      cfg_heads    <= '0;
      cfg_irq_en   <= 1'b0;
      tok_begin    <= '0;
      tok_end      <= '0;
      win_begin    <= '0;
      bt_addr      <= '0;
      k_base       <= '0;
      v_base       <= '0;
      page_stride  <= '0;
      k_scale      <= '0;
      v_scale      <= '0;
      q_addr       <= '0;
      out_addr     <= '0;
      part_addr    <= '0;
      part_count   <= '0;
      part_stride  <= '0;
    end else if (write_ok) begin
      unique case (word)
        WORD_CFG: begin
          cfg_op       <= pwdata[1:0];
          cfg_fmt      <= pwdata[5:4];
          cfg_head_dim <= pwdata[15:8];
          cfg_heads    <= pwdata[19:16];
          cfg_irq_en   <= pwdata[24];
        end
        WORD_TOK_BEGIN:    tok_begin <= pwdata;
        WORD_TOK_END:      tok_end <= pwdata;
        WORD_WIN_BEGIN:    win_begin <= pwdata;
        WORD_BT_ADDR_LO:   bt_addr[31:0] <= pwdata;
        WORD_BT_ADDR_HI:   bt_addr[AddrWidth-1:32] <= pwdata[7:0];
        WORD_K_BASE_LO:    k_base[31:0] <= pwdata;
        WORD_K_BASE_HI:    k_base[AddrWidth-1:32] <= pwdata[7:0];
        WORD_V_BASE_LO:    v_base[31:0] <= pwdata;
        WORD_V_BASE_HI:    v_base[AddrWidth-1:32] <= pwdata[7:0];
        WORD_PAGE_STRIDE:  page_stride <= pwdata;
        WORD_K_SCALE:      k_scale <= pwdata;
        WORD_V_SCALE:      v_scale <= pwdata;
        WORD_Q_ADDR_LO:    q_addr[31:0] <= pwdata;
        WORD_Q_ADDR_HI:    q_addr[AddrWidth-1:32] <= pwdata[7:0];
        WORD_OUT_ADDR_LO:  out_addr[31:0] <= pwdata;
        WORD_OUT_ADDR_HI:  out_addr[AddrWidth-1:32] <= pwdata[7:0];
        WORD_PART_ADDR_LO: part_addr[31:0] <= pwdata;
        WORD_PART_ADDR_HI: part_addr[AddrWidth-1:32] <= pwdata[7:0];
        WORD_PART_COUNT:   part_count <= pwdata[4:0];
        WORD_PART_STRIDE:  part_stride <= pwdata;
        default:           ;
      endcase
    end
  end

  // INTERRUPT
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;

  assign irq_set   = {complete_error, complete_ok};
  assign irq_clear = (write_ok && (word == WORD_IRQ_STATUS)) ? pwdata[IrqBits-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (write_ok && (word == WORD_IRQ_ENABLE)) irq_enable <= pwdata[IrqBits-1:0];
    end
  end

  assign irq = |(irq_status & irq_enable) && rst_n;

  // COUNTERS
  logic counter_clear;

  assign counter_clear = write_ok && (word == WORD_CNT_CLEAR) && pwdata[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused    <= '0;
      cnt_cycles <= '0;
      cnt_rbeats <= '0;
      cnt_score  <= '0;
    end else begin
      if (doorbell_refused && (refused != '1)) refused <= refused + 1'b1;
      if (counter_clear) begin
        cnt_cycles <= '0;
        cnt_rbeats <= '0;
        cnt_score  <= '0;
      end else begin
        cnt_cycles <= cnt_cycles + 32'(busy);
        cnt_rbeats <= cnt_rbeats + 32'(perf_r_beat);
        cnt_score  <= cnt_score + 32'(perf_score);
      end
    end
  end

  // STAGED DESCRIPTOR
  always_comb begin
    staged             = '0;
    staged.op          = op_e'(cfg_op);
    staged.fmt         = fmt_e'(cfg_fmt);
    staged.dim128      = (cfg_head_dim == 8'd128);
    staged.heads       = cfg_heads;
    staged.irq_en      = cfg_irq_en;
    staged.tok_begin   = tok_begin;
    staged.tok_end     = tok_end;
    staged.win_begin   = win_begin;
    staged.bt_addr     = bt_addr;
    staged.k_base      = k_base;
    staged.v_base      = v_base;
    staged.page_stride = page_stride;
    staged.k_scale     = k_scale;
    staged.v_scale     = v_scale;
    staged.q_addr      = q_addr;
    staged.out_addr    = out_addr;
    staged.part_addr   = part_addr;
    staged.part_count  = part_count;
    staged.part_stride = part_stride;
  end

  rpa_cmd_frontend_check u_check (
      .staged  (staged),
      .head_dim(cfg_head_dim),
      .bad     (staged_error)
  );

  // UNUSED INPUTS
  logic unused_inputs;

  assign unused_inputs = ^{pprot, paddr[1:0]};

endmodule

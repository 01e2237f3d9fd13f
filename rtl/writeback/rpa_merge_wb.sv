// Merge and write-back: job end events, merge, normalization and the AXI4 write port.
module rpa_merge_wb
  import rpa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rpa_cjob_if.sink compute_job,
    rpa_beat_if.dst  partial_in,
    rpa_head_if.dst  head_state,
    rpa_acc_if.user  acc,

    // AXI4 WRITE MASTER
    output logic                 awvalid,
    input  logic                 awready,
    output logic [  IdWidth-1:0] awid,
    output logic [AddrWidth-1:0] awaddr,
    output logic [          7:0] awlen,
    output logic [          2:0] awsize,
    output logic [          1:0] awburst,
    output logic [          3:0] awcache,
    output logic [          2:0] awprot,
    output logic                 wvalid,
    input  logic                 wready,
    output logic [DataWidth-1:0] wdata,
    output logic [StrbWidth-1:0] wstrb,
    output logic                 wlast,
    input  logic                 bvalid,
    output logic                 bready,
    input  logic [  IdWidth-1:0] bid,
    input  logic [          1:0] bresp
);

  localparam int unsigned Slots = 16;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned StoreRows = 2 * MaxPartials;
  localparam int unsigned StoreAddrWidth = $clog2(StoreRows);
  localparam int unsigned StoreMacroDepth = 64;
  localparam int unsigned BeatCountWidth = 8;
  localparam int unsigned PartCountWidth = $clog2(MaxPartials + 1);
  localparam int unsigned HeaderBeats = 8;
  localparam int unsigned MagnitudeWidth = RunMaxWidth;
  localparam int unsigned LeadWidth = $clog2(RunMaxWidth);
  localparam int Bias = 127;

  typedef enum logic [2:0] {
    WB_IDLE,
    WB_COLLECT,
    WB_OUTPUT,
    WB_REPORT,
    WB_RELEASE
  } wb_state_e;

  typedef struct packed {
    mark_e mark;
    tag_t  tag;
    data_t data;
  } partial_beat_t;

  // Exact FP32 value of a running maximum
  function automatic fp32_t fp32_from_runmax(input runmax_t value);
    logic [MagnitudeWidth-1:0] magnitude;
    logic [LeadWidth-1:0] lead;
    logic [MagnitudeWidth-2:0] fraction;
    magnitude = value[RunMaxWidth-1] ? MagnitudeWidth'(-value) : MagnitudeWidth'(value);
    lead = '0;
    for (int bit_index = 0; bit_index < MagnitudeWidth; bit_index++) begin
      if (magnitude[bit_index]) lead = LeadWidth'(bit_index);
    end
    fraction = (MagnitudeWidth - 1)'(magnitude << (LeadWidth'(MagnitudeWidth - 1) - lead));
    if (magnitude == '0) return Fp32PosZero;
    return {value[RunMaxWidth-1], 8'(Bias + int'(lead)), fraction, 8'h00};
  endfunction

  wb_state_e state;

  // PARTIAL SKID
  rpa_beat_if partial_beat ();
  partial_beat_t skid_in;
  partial_beat_t skid_out;

  // JOB
  logic job_start;
  logic collect;
  op_e job_op;
  tag_t job_tag;
  logic [PartCountWidth-1:0] job_part_count;
  logic merge_phase;
  logic job_merge;
  logic job_partial;
  logic [3:0] job_heads;
  logic job_dim128;
  logic [NumHeads-1:0] head_used;
  logic [BeatCountWidth-1:0] job_beats;

  // END EVENTS
  logic head_seen;
  logic head_abort;
  logic head_abort_q;
  logic acc_taken;
  logic acc_abort;
  logic marker_seen;
  logic marker_abort;
  logic events_done;
  logic aborted;

  // MERGE
  logic totals_done;
  logic merged;
  logic merge_quiet;
  logic [NumHeads-1:0] merge_poison;
  logic [NumHeads-1:0] merge_live;
  logic merge_we;
  logic [StoreAddrWidth-1:0] merge_waddr;
  logic merge_re;
  logic [StoreAddrWidth-1:0] merge_raddr;
  logic total_valid;
  head_t total_head;
  fp32_t total_value;

  // HEADS
  fp32_t [NumHeads-1:0] head_sums;
  logic [NumHeads-1:0] nan_heads;
  logic [NumHeads-1:0] zero_heads;
  logic [NumHeads-1:0] need;
  fp32_t [NumHeads-1:0] head_total;  // merged sums
  rpa_fp32_pkg::fp32_operand_t [NumHeads-1:0] head_weight;
  logic [NumHeads-1:0] weight_ready;
  logic weight_started;
  logic weight_start;
  logic weight_write;
  head_t weight_head;
  fp32_t weight_value;
  logic op_valid;
  logic op_ready;
  head_t op_head;
  fp32_t op_value;
  logic result_valid;
  head_t result_head;
  rpa_fp32_pkg::fp32_operand_t result_weight;

  // OUTPUT
  logic header_enable;
  logic header_done;
  logic [3:0] header_index;
  fp32_t header_word;
  logic body_start;
  logic stream_nan;
  logic stream_we;
  logic [SlotWidth-1:0] stream_slot;
  data_t stream_wdata;
  data_t stream_wmask;
  logic beat_done;
  logic beat_free;
  logic axi_re;
  logic [SlotWidth-1:0] axi_raddr;
  logic write_complete;
  logic write_error;

  // STORE
  logic store_we;
  logic [StoreAddrWidth-1:0] store_waddr;
  data_t store_wdata;
  data_t store_wmask;
  logic store_re;
  logic [StoreAddrWidth-1:0] store_raddr;
  data_t store_rdata;

  // JOB CONTROL
  // The descriptor is held steady while the job is active. The fields that
  // steer the handshakes and the store ports are still copied at job start, so
  // that no job input reaches an output port of the unit in the same cycle.
  assign job_start = (state == WB_IDLE) && compute_job.active;
  assign collect = (state == WB_COLLECT);
  assign job_merge = (job_op == OP_MERGE);
  assign job_partial = (job_op == OP_ATTN_PARTIAL);

  always_ff @(posedge clk) begin
    if (job_start) begin
      job_op         <= compute_job.desc.op;
      job_tag        <= compute_job.tag;
      job_heads      <= compute_job.desc.heads;
      job_dim128     <= compute_job.desc.dim128;
      job_part_count <= compute_job.desc.part_count;
    end
  end

  assign head_used = NumHeads'((1 << job_heads) - 1);

  assign events_done = head_seen && acc_taken && marker_seen;
  assign aborted = head_abort || acc_abort || marker_abort;
  assign body_start = collect && events_done && !aborted && (!job_merge || merged) && !acc.busy
      && (!job_partial || header_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WB_IDLE;
      compute_job.done <= 1'b0;
      compute_job.done_err <= ERR_NONE;
      compute_job.done_nan <= 1'b0;
    end else begin
      compute_job.done <= 1'b0;
      case (state)
        WB_IDLE: begin
          if (compute_job.active) state <= WB_COLLECT;
        end
        WB_COLLECT: begin
          if (events_done && aborted && merge_quiet && !acc.busy) begin
            state <= WB_REPORT;
            compute_job.done_err <= ERR_READ;
            compute_job.done_nan <= 1'b0;
          end else if (body_start) begin
            state <= WB_OUTPUT;
          end
        end
        WB_OUTPUT: begin
          if (write_complete) begin
            state <= WB_REPORT;
            compute_job.done_err <= write_error ? ERR_WRITE : ERR_NONE;
            compute_job.done_nan <= stream_nan;
          end
        end
        WB_REPORT: begin
          state <= WB_RELEASE;
          compute_job.done <= 1'b1;
        end
        WB_RELEASE: begin
          if (!compute_job.active) state <= WB_IDLE;
        end
        default: state <= WB_IDLE;
      endcase
    end
  end

  // Output size in beats: 8 + G d / 8 for a partial record, G d / 16 otherwise
  always_comb begin
    job_beats = BeatCountWidth'({job_heads, 2'b00}) << job_dim128;
    if (job_partial) job_beats = (job_beats << 1) + BeatCountWidth'(HeaderBeats);
  end

  // HEAD STATE
  // The head state stays on its link until the job reports, and its fields are
  // read from there. Taking it only at the end saves a copy and costs nothing,
  // because the softmax has no other job to start before this one is done.
  // The report is reached only after the head state has been seen, and the
  // state is held on its link until taken, so the ready needs no other term.
  assign head_seen = (state != WB_IDLE) && (state != WB_RELEASE) && head_state.valid
      && (head_state.tag == job_tag);
  assign head_abort = head_seen && (head_state.mark == MARK_ABORT);
  assign head_sums = head_state.sum;
  assign head_state.ready = (state == WB_REPORT);

  // The merge is stopped by a registered copy of the abort, so that the head
  // state link does not reach the add request. The abort stays on its link, and
  // a row already offered is kept until taken, so the delay changes no result.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_abort_q <= 1'b0;
    end else begin
      head_abort_q <= head_abort;
    end
  end

  // ACCUMULATOR END EVENT
  assign acc.eready = collect && !acc_taken && (acc.etag == job_tag);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      acc_taken <= 1'b0;
      acc_abort <= 1'b0;
    end else if (acc.evalid && acc.eready) begin
      acc_taken <= 1'b1;
      acc_abort <= (acc.emark == MARK_ABORT);
    end
  end

  // PARTIAL SKID
  assign skid_in = '{mark: partial_in.mark, tag: partial_in.tag, data: partial_in.data};

  rpa_skid #(
      .Depth(2),
      .Width($bits(partial_beat_t))
  ) u_partial_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .close    (1'b0),
      .in_valid (partial_in.valid),
      .in_ready (partial_in.ready),
      .in_data  (skid_in),
      .out_valid(partial_beat.valid),
      .out_ready(partial_beat.ready),
      .out_data (skid_out)
  );

  assign partial_beat.mark = skid_out.mark;
  assign partial_beat.tag  = skid_out.tag;
  assign partial_beat.data = skid_out.data;

  // MERGE
  rpa_wb_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (job_start),
      .collect     (collect),
      .tag         (job_tag),
      .merge_job   (job_merge),
      .heads       (job_heads),
      .dim128      (job_dim128),
      .part_count  (job_part_count),
      .discard     (head_abort_q || acc_abort),
      .partial_in  (partial_beat),
      .add_valid   (acc.avalid),
      .add_ready   (acc.aready),
      .add_row     (acc.arow),
      .add_data    (acc.adata),
      .add_shift   (acc.ashift),
      .add_fresh   (acc.afresh),
      .store_we    (merge_we),
      .store_waddr (merge_waddr),
      .store_re    (merge_re),
      .store_raddr (merge_raddr),
      .store_rdata (store_rdata),
      .total       (head_total),
      .total_valid (total_valid),
      .total_head  (total_head),
      .total_value (total_value),
      .marker_seen (marker_seen),
      .marker_abort(marker_abort),
      .totals_done (totals_done),
      .merged      (merged),
      .quiet       (merge_quiet),
      .poison      (merge_poison),
      .live        (merge_live)
  );

  // HEAD RESULTS
  // A poisoned head reads NaN even when it is also empty.
  always_comb begin
    for (int head = 0; head < NumHeads; head++) begin
      if (job_merge) begin
        nan_heads[head]  = merge_poison[head];
        zero_heads[head] = !merge_live[head];
      end else begin
        nan_heads[head] = head_used[head] && head_state.poison[head];
        zero_heads[head] = head_state.empty[head]
            || (!job_partial && head_sums[head] == Fp32PosZero);
      end
    end
  end

  assign need = head_used & ~nan_heads & ~zero_heads;

  // WEIGHTS
  // Reciprocals start as soon as the sums are known: with the head state for
  // attention, and once the merged sums are final for a merge, while the last
  // bodies are still being added.
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      weight_started <= 1'b0;
      weight_start   <= 1'b0;
    end else begin
      weight_start <= 1'b0;
      if (!weight_started && !job_partial && !aborted
          && (job_merge ? totals_done : head_seen)) begin
        weight_started <= 1'b1;
        weight_start   <= 1'b1;
      end
    end
  end

  rpa_wb_weight u_weight (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (job_start),
      .start      (weight_start),
      .scaled     (!job_merge),
      .need       (need),
      .sum        (job_merge ? head_total : head_sums),
      .write_valid(weight_write),
      .write_head (weight_head),
      .write_value(weight_value),
      .op_valid   (op_valid),
      .op_ready   (op_ready),
      .op_head    (op_head),
      .op_value   (op_value)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      weight_ready <= '0;
    end else begin
      if (weight_start) weight_ready <= ~need;
      if (weight_write) weight_ready[weight_head] <= 1'b1;
      if (result_valid) weight_ready[result_head] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (total_valid) head_total[total_head] <= total_value;
  end

  // A merge weight is the reciprocal alone, and an attention weight keeps the
  // exponent of its value scale product.
  always_ff @(posedge clk) begin
    if (weight_write) head_weight[weight_head] <= rpa_fp32_pkg::fp32_unpack(weight_value);
    if (result_valid) head_weight[result_head] <= result_weight;
  end

  // PARTIAL HEADER
  always_comb begin
    head_t head;
    logic  blank;
    head  = head_t'(header_index);
    blank = !head_used[head] || (head_state.empty[head] && !head_state.poison[head]);
    if (blank) begin
      header_word = header_index[HeadWidth] ? Fp32PosZero : Fp32NegInf;
    end else if (head_state.poison[head]) begin
      header_word = Fp32QuietNan;
    end else begin
      header_word = header_index[HeadWidth] ? head_sums[head] :
          fp32_from_runmax(head_state.runmax[head]);
    end
  end

  // The enable is registered so that the store writes of the header do not wait
  // on the head state link.
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      header_enable <= 1'b0;
    end else begin
      header_enable <= job_partial && collect && head_seen && !head_abort;
    end
  end

  // OUTPUT STREAM
  rpa_wb_stream #(
      .Slots(Slots)
  ) u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (job_start),
      .partial      (job_partial),
      .heads        (job_heads),
      .dim128       (job_dim128),
      .v_scale      (compute_job.desc.v_scale),
      .header_enable(header_enable),
      .header_done  (header_done),
      .body_start   (body_start),
      .nan_heads    (nan_heads),
      .zero_heads   (zero_heads),
      .weight       (head_weight),
      .weight_ready (weight_ready),
      .nan_seen     (stream_nan),
      .header_index (header_index),
      .header_word  (header_word),
      .op_valid     (op_valid),
      .op_ready     (op_ready),
      .op_head      (op_head),
      .op_value     (op_value),
      .result_valid (result_valid),
      .result_head  (result_head),
      .result_weight(result_weight),
      .acc_ren      (acc.ren),
      .acc_raddr    (acc.raddr),
      .acc_rdata    (acc.rdata),
      .store_we     (stream_we),
      .store_slot   (stream_slot),
      .store_wdata  (stream_wdata),
      .store_wmask  (stream_wmask),
      .beat_done    (beat_done),
      .beat_free    (beat_free)
  );

  // RECORD AND BEAT STORE
  // Record headers live here while a merge collects its inputs and output beats
  // afterwards, so one store serves both.
  assign merge_phase = job_merge && collect;
  // The store enables are gated with rst_n because state is random during the
  // first reset cycle.
  assign store_we = (merge_we || stream_we) && rst_n;
  assign store_waddr = merge_phase ? merge_waddr : StoreAddrWidth'(stream_slot);
  assign store_wdata = merge_phase ? partial_beat.data : stream_wdata;
  assign store_wmask = merge_phase ? '1 : stream_wmask;
  assign store_re = (merge_re || axi_re) && rst_n;
  assign store_raddr = merge_phase ? merge_raddr : StoreAddrWidth'(axi_raddr);

  rpa_ram_1r1w #(
      .Depth     (StoreRows),
      .Width     (DataWidth),
      .MacroDepth(StoreMacroDepth)
  ) u_store (
      .clk  (clk),
      .we   (store_we),
      .waddr(store_waddr),
      .wdata(store_wdata),
      .wmask(store_wmask),
      .re   (store_re),
      .raddr(store_raddr),
      .rdata(store_rdata)
  );

  // AXI WRITE PORT
  rpa_wb_axi #(
      .Slots(Slots)
  ) u_axi (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (job_start),
      .start      (body_start),
      .base       (compute_job.desc.out_addr),
      .beats      (job_beats),
      .complete   (write_complete),
      .write_error(write_error),
      .beat_done  (beat_done),
      .beat_free  (beat_free),
      .store_re   (axi_re),
      .store_raddr(axi_raddr),
      .store_rdata(store_rdata),
      .awvalid    (awvalid),
      .awready    (awready),
      .awid       (awid),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awsize     (awsize),
      .awburst    (awburst),
      .awcache    (awcache),
      .awprot     (awprot),
      .wvalid     (wvalid),
      .wready     (wready),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .bvalid     (bvalid),
      .bready     (bready),
      .bid        (bid),
      .bresp      (bresp)
  );

endmodule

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

  localparam int unsigned CountWidth = $clog2(MaxPartials + 1);
  localparam int unsigned BeatCountWidth = 8;
  localparam int unsigned HeaderBeats = 8;
  localparam int unsigned MagnitudeWidth = RunMaxWidth;
  localparam int unsigned LeadWidth = $clog2(RunMaxWidth);
  localparam int Bias = 127;

  typedef enum logic [2:0] {
    WB_IDLE,
    WB_COLLECT,
    WB_SETTLE,
    WB_OUTPUT,
    WB_REPORT,
    WB_RELEASE
  } wb_state_e;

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

  // JOB FIELDS
  op_e job_op;
  logic [3:0] job_heads;
  logic job_dim128;
  fp32_t job_v_scale;
  addr_t job_out_addr;
  logic [CountWidth-1:0] job_part_count;
  logic job_merge;
  logic job_partial;
  logic [NumHeads-1:0] head_used;
  logic [BeatCountWidth-1:0] job_beats;

  // END EVENTS
  logic head_taken;
  logic head_abort;
  logic acc_taken;
  logic acc_abort;
  logic events_done;
  logic aborted;
  runmax_t [NumHeads-1:0] head_runmax;
  fp32_t [NumHeads-1:0] head_sum;
  logic [NumHeads-1:0] head_empty;
  logic [NumHeads-1:0] head_poison;
  logic job_start;
  logic collect;

  // MERGE
  logic marker_seen;
  logic marker_abort;
  logic merged;
  logic merge_quiet;
  logic [NumHeads-1:0] merge_poison;
  logic [NumHeads-1:0] merge_live;
  fp32_t [NumHeads-1:0] merge_total;

  // HEAD RESULTS
  logic [NumHeads-1:0] nan_heads;
  logic [NumHeads-1:0] zero_heads;
  fp32_t [NumHeads-1:0] head_denominator;
  fp32_t [NumHeads-1:0] header_m;
  fp32_t [NumHeads-1:0] header_l;
  logic weight_start;
  logic weight_started;
  logic weight_idle;
  fp32_t [NumHeads-1:0] weight;
  logic [NumHeads-1:0] weight_ready;

  // OUTPUT
  logic output_start;
  logic output_quiet;
  logic stream_nan;
  logic beat_valid;
  logic beat_ready;
  data_t beat_data;
  logic write_complete;
  logic write_error;

  // JOB CONTROL
  assign job_start = (state == WB_IDLE) && compute_job.active;
  assign collect = (state == WB_COLLECT);
  assign events_done = head_taken && acc_taken && marker_seen;
  assign aborted = head_abort || acc_abort || marker_abort;
  assign output_quiet = merge_quiet && weight_idle && !acc.busy;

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
          if (events_done && aborted && output_quiet) begin
            state <= WB_REPORT;
            compute_job.done_err <= ERR_READ;
            compute_job.done_nan <= 1'b0;
          end else if (events_done && !aborted && (!job_merge || merged)) begin
            state <= WB_SETTLE;
          end
        end
        // One cycle lets the busy flag follow the last merge add before rows are read.
        WB_SETTLE: begin
          if (!acc.busy) state <= WB_OUTPUT;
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

  // DESCRIPTOR FIELDS
  always_ff @(posedge clk) begin
    if (job_start) begin
      job_op         <= compute_job.desc.op;
      job_heads      <= compute_job.desc.heads;
      job_dim128     <= compute_job.desc.dim128;
      job_v_scale    <= compute_job.desc.v_scale;
      job_out_addr   <= compute_job.desc.out_addr;
      job_part_count <= compute_job.desc.part_count;
    end
  end

  assign job_merge   = (job_op == OP_MERGE);
  assign job_partial = (job_op == OP_ATTN_PARTIAL);
  assign head_used   = NumHeads'((1 << job_heads) - 1);

  // Output size in beats: 8 + G d / 8 for a partial record, G d / 16 otherwise
  always_comb begin
    job_beats = BeatCountWidth'({job_heads, 2'b00}) << job_dim128;
    if (job_partial) job_beats = (job_beats << 1) + BeatCountWidth'(HeaderBeats);
  end

  // HEAD STATE EVENT
  assign head_state.ready = collect && !head_taken && (head_state.tag == compute_job.tag);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      head_taken <= 1'b0;
      head_abort <= 1'b0;
    end else if (head_state.valid && head_state.ready) begin
      head_taken <= 1'b1;
      head_abort <= (head_state.mark == MARK_ABORT);
    end
  end

  always_ff @(posedge clk) begin
    if (head_state.valid && head_state.ready) begin
      head_runmax <= head_state.runmax;
      head_sum    <= head_state.sum;
      head_empty  <= head_state.empty;
      head_poison <= head_state.poison;
    end
  end

  // ACCUMULATOR END EVENT
  assign acc.eready = collect && !acc_taken && (acc.etag == compute_job.tag);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      acc_taken <= 1'b0;
      acc_abort <= 1'b0;
    end else if (acc.evalid && acc.eready) begin
      acc_taken <= 1'b1;
      acc_abort <= (acc.emark == MARK_ABORT);
    end
  end

  // MERGE
  rpa_wb_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (job_start),
      .collect     (collect),
      .tag         (compute_job.tag),
      .merge_job   (job_merge),
      .heads       (job_heads),
      .dim128      (job_dim128),
      .part_count  (job_part_count),
      .discard     (head_abort || acc_abort),
      .partial_in  (partial_in),
      .add_valid   (acc.avalid),
      .add_ready   (acc.aready),
      .add_row     (acc.arow),
      .add_data    (acc.adata),
      .add_shift   (acc.ashift),
      .add_fresh   (acc.afresh),
      .marker_seen (marker_seen),
      .marker_abort(marker_abort),
      .merged      (merged),
      .quiet       (merge_quiet),
      .poison      (merge_poison),
      .live        (merge_live),
      .total       (merge_total)
  );

  // HEAD RESULTS
  // A poisoned head reads NaN even when it is also empty.
  always_ff @(posedge clk) begin
    for (int head = 0; head < NumHeads; head++) begin
      if (job_merge) begin
        nan_heads[head] <= merge_poison[head];
        zero_heads[head] <= !merge_live[head];
        head_denominator[head] <= merge_total[head];
      end else begin
        nan_heads[head] <= head_used[head] && head_poison[head];
        zero_heads[head] <= head_empty[head] || (!job_partial && head_sum[head] == Fp32PosZero);
        head_denominator[head] <= head_sum[head];
      end

      if (!head_used[head] || (head_empty[head] && !head_poison[head])) begin
        header_m[head] <= Fp32NegInf;
        header_l[head] <= Fp32PosZero;
      end else if (head_poison[head]) begin
        header_m[head] <= Fp32QuietNan;
        header_l[head] <= Fp32QuietNan;
      end else begin
        header_m[head] <= fp32_from_runmax(head_runmax[head]);
        header_l[head] <= head_sum[head];
      end
    end
  end

  // WEIGHTS
  // Start the weights one cycle after their inputs are final, because the
  // head results above are registered.
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      weight_started <= 1'b0;
      weight_start   <= 1'b0;
    end else begin
      weight_start <= 1'b0;
      if (!weight_started && !job_partial && !aborted && (job_merge ? merged : head_taken)) begin
        weight_started <= 1'b1;
        weight_start   <= 1'b1;
      end
    end
  end

  rpa_wb_weight u_weight (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (job_start),
      .start (weight_start),
      .need  (head_used & ~nan_heads & ~zero_heads),
      .sum   (head_denominator),
      .scaled(!job_merge),
      .scale (job_v_scale),
      .weight(weight),
      .ready (weight_ready),
      .idle  (weight_idle)
  );

  // OUTPUT STREAM
  assign output_start = (state == WB_SETTLE) && !acc.busy;

  rpa_wb_stream u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (output_start),
      .partial     (job_partial),
      .heads       (job_heads),
      .dim128      (job_dim128),
      .nan_heads   (nan_heads),
      .zero_heads  (zero_heads),
      .weight      (weight),
      .weight_ready(weight_ready),
      .v_scale     (job_v_scale),
      .header_m    (header_m),
      .header_l    (header_l),
      .nan_seen    (stream_nan),
      .acc_ren     (acc.ren),
      .acc_raddr   (acc.raddr),
      .acc_rdata   (acc.rdata),
      .out_valid   (beat_valid),
      .out_ready   (beat_ready),
      .out_data    (beat_data)
  );

  // AXI WRITE PORT
  rpa_wb_axi u_axi (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (output_start),
      .base       (job_out_addr),
      .beats      (job_beats),
      .complete   (write_complete),
      .write_error(write_error),
      .in_valid   (beat_valid),
      .in_ready   (beat_ready),
      .in_data    (beat_data),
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

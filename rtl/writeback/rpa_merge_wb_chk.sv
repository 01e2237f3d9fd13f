// Write-back checks: AXI write rules, link handshakes and job completion.
module rpa_merge_wb_chk
  import rpa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMPUTE JOB
    input logic active,
    input logic done,
    input err_e done_err,

    // LINKS
    input logic                                                        head_valid,
    input logic                                                        head_ready,
    input logic [$bits(mark_e)+TagWidth+NumHeads*(RunMaxWidth+34)-1:0] head_payload,
    input logic                                                        partial_valid,
    input logic                                                        partial_ready,
    input logic [                $bits(mark_e)+TagWidth+DataWidth-1:0] partial_payload,
    input logic                                                        event_valid,
    input logic                                                        event_ready,
    input logic [                          $bits(mark_e)+TagWidth-1:0] event_payload,
    input logic                                                        add_valid,
    input logic                                                        add_ready,
    input logic [                  AccRowWidth+DataWidth+ShiftWidth:0] add_payload,
    input logic                                                        acc_ren,
    input logic                                                        acc_busy,

    // AXI4 WRITE
    input logic                 awvalid,
    input logic                 awready,
    input logic [  IdWidth-1:0] awid,
    input logic [AddrWidth-1:0] awaddr,
    input logic [          7:0] awlen,
    input logic [          2:0] awsize,
    input logic [          1:0] awburst,
    input logic [          3:0] awcache,
    input logic [          2:0] awprot,
    input logic                 wvalid,
    input logic                 wready,
    input logic [DataWidth-1:0] wdata,
    input logic [StrbWidth-1:0] wstrb,
    input logic                 wlast,
    input logic                 bvalid,
    input logic                 bready,
    input logic [  IdWidth-1:0] bid,
    input logic [          1:0] bresp,

    // INTERNAL
    input logic in_report,
    input logic merge_store_we,
    input logic stream_store_we,
    input logic merge_store_re,
    input logic axi_store_re,
    input logic header_write,
    input logic body_write,
    input logic [4:0] free_slots,
    input logic reserve,
    input logic [4:0] available,
    input logic body_issue,
    input logic issue_weight_ready,
    input logic result_late,
    input logic merge_add_hold,
    input logic sum_request,
    input logic [ScaleAddLatency-1:0] sum_flight,
    input head_t [ScaleAddLatency-1:0] sum_flight_head,
    input head_t sum_head,
    input logic job_start,
    input logic op_valid,
    input logic op_ready
);

  localparam int unsigned TrackDepth = 8;
  localparam int unsigned TrackWidth = $clog2(TrackDepth);
  localparam int unsigned OpenWidth = 4;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BoundaryBeats = 8;

  logic aw_fire;
  logic aw_waiting;
  logic aw_request;
  logic w_fire;
  logic b_fire;
  logic [OpenWidth-1:0] open_bursts;
  logic [OpenWidth-1:0] open_requests;
  logic [7:0] burst_len[TrackDepth];
  logic [TrackWidth-1:0] len_head;
  logic [TrackWidth-1:0] len_tail;
  logic [TrackWidth:0] len_count;
  logic [7:0] beat_index;
  logic have_next;
  logic [AddrWidth-1:0] next_addr;
  logic done_seen;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  // HANDSHAKES
  rpa_handshake_chk #(
      .Width(IdWidth + AddrWidth + 8 + 3 + 2 + 4 + 3)
  ) u_aw_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (awvalid),
      .ready  (awready),
      .payload({awid, awaddr, awlen, awsize, awburst, awcache, awprot})
  );

  rpa_handshake_chk #(
      .Width(DataWidth + StrbWidth + 1)
  ) u_w_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wvalid),
      .ready  (wready),
      .payload({wdata, wstrb, wlast})
  );

  rpa_handshake_chk #(
      .Width(IdWidth + 2)
  ) u_b_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bvalid),
      .ready  (bready),
      .payload({bid, bresp})
  );

  rpa_handshake_chk #(
      .Width($bits(head_payload))
  ) u_head_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (head_valid),
      .ready  (head_ready),
      .payload(head_payload)
  );

  rpa_handshake_chk #(
      .Width($bits(partial_payload))
  ) u_partial_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (partial_valid),
      .ready  (partial_ready),
      .payload(partial_payload)
  );

  rpa_handshake_chk #(
      .Width($bits(event_payload))
  ) u_event_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (event_valid),
      .ready  (event_ready),
      .payload(event_payload)
  );

  rpa_handshake_chk #(
      .Width($bits(add_payload))
  ) u_add_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (add_valid),
      .ready  (add_ready),
      .payload(add_payload)
  );

  // RESET VALUES
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !bready);

  bready_outside_reset :
  assert property (@(posedge clk) rst_n |-> bready);

  // AW FIELDS
  aw_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awsize == 3'($clog2(
      BeatBytes
  )) && awburst == 2'b01 && awcache == 4'b0011 && awprot == '0);

  aw_within_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awaddr[BeatShift-1:0] == '0 && awlen < 8'(BoundaryBeats)
          && 9'(awaddr[BeatShift+:3]) + 9'(awlen) < 9'(BoundaryBeats));

  w_all_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1);

  // OUTSTANDING BURSTS
  // The limit is counted from the first cycle of each AW request, as the
  // master counts it, which is stricter than counting from the handshake.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_bursts   <= '0;
      open_requests <= '0;
    end else begin
      open_bursts   <= open_bursts + OpenWidth'(aw_fire) - OpenWidth'(b_fire);
      open_requests <= open_requests + OpenWidth'(aw_request) - OpenWidth'(b_fire);
    end
  end

  outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_requests <= OpenWidth'(MaxWriteBursts));

  b_only_when_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> open_bursts != '0);

  // W BEATS AGAINST THEIR AW
  // A burst is counted from the first cycle of its AW request, because its
  // beats may go out before the handshake.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting <= 1'b0;
    end else begin
      aw_waiting <= awvalid && !awready;
    end
  end

  assign aw_request = awvalid && !aw_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_head   <= '0;
      len_tail   <= '0;
      len_count  <= '0;
      beat_index <= '0;
    end else begin
      if (aw_request) begin
        burst_len[len_tail] <= awlen;
        len_tail <= len_tail + 1'b1;
      end
      if (w_fire) begin
        if (wlast) begin
          beat_index <= '0;
          len_head   <= len_head + 1'b1;
        end else begin
          beat_index <= beat_index + 1'b1;
        end
      end
      len_count <= len_count + (TrackWidth + 1)'(aw_request) - (TrackWidth + 1)'(w_fire && wlast);
    end
  end

  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> len_count != '0);

  w_last_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && len_count != '0 |-> wlast == (beat_index == burst_len[len_head]));

  // ADDRESS ORDER
  always_ff @(posedge clk) begin
    if (!rst_n || done) begin
      have_next <= 1'b0;
    end else if (aw_fire) begin
      have_next <= 1'b1;
      next_addr <= awaddr + AddrWidth'({awlen, BeatShift'(0)}) + AddrWidth'(BeatBytes);
    end
  end

  aw_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && have_next |-> awaddr == next_addr);

  // COMPLETION
  always_ff @(posedge clk) begin
    if (!rst_n || !active) begin
      done_seen <= 1'b0;
    end else if (done) begin
      done_seen <= 1'b1;
    end
  end

  done_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> active);

  one_done_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !done_seen);

  done_error_code :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_err != ERR_DESC);

  done_after_last_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> open_bursts == '0 && !awvalid && !wvalid);

  // ACCUMULATOR ACCESS
  read_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) acc_ren |-> !acc_busy && !add_valid);

  // HEAD STATE
  head_taken_at_report :
  assert property (@(posedge clk) disable iff (!rst_n) head_ready |-> in_report);

  // RECORD AND BEAT STORE
  one_store_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(merge_store_we && stream_store_we));

  one_store_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(merge_store_re && axi_store_re));

  one_stream_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(header_write && body_write));

  // BEAT CREDITS
  credit_for_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> free_slots != '0);

  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) free_slots <= 5'd16);

  store_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) available <= 5'd16);

  // WEIGHTS
  rows_after_weight :
  assert property (@(posedge clk) disable iff (!rst_n) body_issue |-> issue_weight_ready);

  one_result_per_head :
  assert property (@(posedge clk) disable iff (!rst_n) !result_late);

  // A new job clears an offered weight product of the previous one.
  weight_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op_ready && !job_start |=> op_valid);

  // MERGED SUMS
  // A merged sum reads the total that the previous sum of its head writes.
  logic sum_hazard;

  always_comb begin
    sum_hazard = 1'b0;
    for (int stage = 0; stage < ScaleAddLatency; stage++) begin
      sum_hazard |= sum_flight[stage] && (sum_flight_head[stage] == sum_head);
    end
  end

  sum_after_previous_total :
  assert property (@(posedge clk) disable iff (!rst_n) sum_request |-> !sum_hazard);

  // ACCUMULATOR ADDS
  add_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) merge_add_hold |-> add_valid);

endmodule

bind rpa_merge_wb rpa_merge_wb_chk u_merge_wb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .active(compute_job.active),
    .done(compute_job.done),
    .done_err(compute_job.done_err),
    .head_valid(head_state.valid),
    .head_ready(head_state.ready),
    .head_payload({
      head_state.mark,
      head_state.tag,
      head_state.runmax,
      head_state.sum,
      head_state.empty,
      head_state.poison
    }),
    .partial_valid(partial_in.valid),
    .partial_ready(partial_in.ready),
    .partial_payload({partial_in.mark, partial_in.tag, partial_in.data}),
    .event_valid(acc.evalid),
    .event_ready(acc.eready),
    .event_payload({acc.emark, acc.etag}),
    .add_valid(acc.avalid),
    .add_ready(acc.aready),
    .add_payload({acc.arow, acc.adata, acc.ashift, acc.afresh}),
    .acc_ren(acc.ren),
    .acc_busy(acc.busy),
    .awvalid(awvalid),
    .awready(awready),
    .awid(awid),
    .awaddr(awaddr),
    .awlen(awlen),
    .awsize(awsize),
    .awburst(awburst),
    .awcache(awcache),
    .awprot(awprot),
    .wvalid(wvalid),
    .wready(wready),
    .wdata(wdata),
    .wstrb(wstrb),
    .wlast(wlast),
    .bvalid(bvalid),
    .bready(bready),
    .bid(bid),
    .bresp(bresp),
    .in_report(state == WB_REPORT),
    .merge_store_we(merge_we),
    .stream_store_we(stream_we),
    .merge_store_re(merge_re),
    .axi_store_re(axi_re),
    .header_write(u_stream.header_write),
    .body_write(u_stream.body_write),
    .free_slots(u_stream.free_slots),
    .reserve(u_stream.reserve),
    .available(u_axi.available),
    .body_issue(u_stream.body_issue),
    .issue_weight_ready(u_stream.partial || u_stream.weight_ready[u_stream.row_head]),
    .result_late(result_valid && weight_ready[result_head]),
    .merge_add_hold(u_merge.add_hold),
    .sum_request(u_merge.sum_request),
    .sum_flight(u_merge.sum_flight),
    .sum_flight_head(u_merge.sum_head_pipe),
    .sum_head(u_merge.next_head),
    .job_start(job_start),
    .op_valid(op_valid),
    .op_ready(op_ready)
);

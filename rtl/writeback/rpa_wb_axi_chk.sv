// Write master checks: job and beat store inputs, burst order and size, job result.
module rpa_wb_axi_chk
  import rpa_pkg::*;
#(
    parameter  int unsigned Slots          = 16,
    localparam int unsigned SlotWidth      = $clog2(Slots),
    localparam int unsigned BeatCountWidth = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // JOB
    input logic                      start,
    input addr_t                     base,
    input logic [BeatCountWidth-1:0] beats,
    input logic                      complete,
    input logic                      write_error,

    // BEAT STORE
    input logic                 beat_done,
    input logic                 beat_free,
    input logic                 store_re,
    input logic [SlotWidth-1:0] store_raddr,
    input data_t                store_rdata,

    // AXI4 WRITE
    input logic       awvalid,
    input logic       awready,
    input addr_t      awaddr,
    input logic [7:0] awlen,
    input logic       wvalid,
    input logic       wready,
    input logic       wlast,
    input logic       bvalid,
    input logic       bready,
    input logic       bresp_error  // SLVERR or DECERR
);

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned OpenWidth = 4;

  logic aw_waiting;
  logic aw_request;
  logic w_fire;
  logic b_fire;

  assign aw_request = awvalid && !aw_waiting;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;

  // JOB STATE
  logic armed;
  logic job_open;
  logic first_request;
  addr_t job_base;
  logic [BeatCountWidth-1:0] job_left;
  logic error_seen;
  logic [OpenWidth-1:0] open_requests;
  logic [OpenWidth-1:0] w_unanswered;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      armed      <= 1'b1;
      job_open   <= 1'b0;
      error_seen <= 1'b0;
    end else begin
      if (start) begin
        armed         <= 1'b0;
        job_open      <= 1'b1;
        first_request <= 1'b1;
        job_base      <= base;
        job_left      <= beats;
      end else if (complete) begin
        job_open <= 1'b0;
      end
      if (aw_request) begin
        first_request <= 1'b0;
        job_left      <= job_left - BeatCountWidth'(awlen + 1'b1);
      end
      if (b_fire && bresp_error) error_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting    <= 1'b0;
      open_requests <= '0;
      w_unanswered  <= '0;
    end else begin
      aw_waiting    <= awvalid && !awready;
      open_requests <= open_requests + OpenWidth'(aw_request) - OpenWidth'(b_fire);
      w_unanswered  <= w_unanswered + OpenWidth'(w_fire && wlast) - OpenWidth'(b_fire);
    end
  end

  // JOB INPUTS
  clear_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !job_open && !start);

  start_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> armed && !job_open);

  base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> base[BeatShift-1:0] == '0);

  base_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_open |-> base == job_base);

  // BEAT STORE
  // Complete beats sit in a ring from free_slot on, and the store rewrites a
  // slot only after its beat is freed. The clear cycle is left out of the ring
  // because the stream restarts at slot 0 after it.
  logic [SlotWidth-1:0] free_slot;
  logic [SlotWidth:0] held_beats;
  logic read_occupied;
  logic read_q;
  logic read_qq;
  logic [SlotWidth-1:0] read_addr_q;
  logic [SlotWidth-1:0] read_addr_qq;
  logic read_occupied_q;
  logic read_occupied_qq;
  data_t read_data_q;

  assign read_occupied = (SlotWidth + 1)'(SlotWidth'(store_raddr - free_slot)) < held_beats;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      free_slot  <= '0;
      held_beats <= '0;
    end else begin
      if (beat_free) free_slot <= free_slot + 1'b1;
      held_beats <= held_beats + (SlotWidth + 1)'(beat_done) - (SlotWidth + 1)'(beat_free);
    end
    read_q           <= store_re;
    read_qq          <= read_q;
    read_addr_q      <= store_raddr;
    read_addr_qq     <= read_addr_q;
    read_occupied_q  <= read_occupied && rst_n && !clear;
    read_occupied_qq <= read_occupied_q;
    read_data_q      <= store_rdata;
  end

  beat_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_done |-> held_beats < (SlotWidth + 1)'(Slots));

  free_of_held_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat_free |-> held_beats != '0);

  w_data_from_oldest_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> read_q && read_addr_q == free_slot && read_occupied_q);

  store_read_repeats :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q && read_qq && read_addr_q == read_addr_qq && read_occupied_q && read_occupied_qq
      |-> store_rdata == read_data_q);

  // BURSTS OF THE JOB
  aw_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) aw_request |-> job_open);

  first_burst_at_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_request && first_request |-> awaddr == job_base);

  burst_within_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_request |-> 9'(awlen) + 9'd1 <= 9'(job_left));

  // RESPONSES
  response_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> w_unanswered != '0);

  complete_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete |-> job_open && job_left == '0 && open_requests == '0 && !awvalid && !wvalid);

  error_from_responses :
  assert property (@(posedge clk) disable iff (!rst_n) write_error == error_seen);

endmodule

bind rpa_wb_axi rpa_wb_axi_chk #(
    .Slots(Slots)
) u_axi_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .start      (start),
    .base       (base),
    .beats      (beats),
    .complete   (complete),
    .write_error(write_error),
    .beat_done  (beat_done),
    .beat_free  (beat_free),
    .store_re   (store_re),
    .store_raddr(store_raddr),
    .store_rdata(store_rdata),
    .awvalid    (awvalid),
    .awready    (awready),
    .awaddr     (awaddr),
    .awlen      (awlen),
    .wvalid     (wvalid),
    .wready     (wready),
    .wlast      (wlast),
    .bvalid     (bvalid),
    .bready     (bready),
    .bresp_error(bresp[1])
);

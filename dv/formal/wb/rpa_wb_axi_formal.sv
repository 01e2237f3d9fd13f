// Formal harness of the AXI write master with a free slave, a free job side and a beat store model.
module rpa_wb_axi_formal
  import rpa_pkg::*;
#(
    parameter  int unsigned Slots          = 16,
    localparam int unsigned SlotWidth      = $clog2(Slots),
    localparam int unsigned BeatCountWidth = 8,
    localparam int unsigned BeatShift      = $clog2(BeatBytes),
    localparam int unsigned TrackDepth     = MaxWriteBursts,
    localparam int unsigned TrackWidth     = $clog2(TrackDepth),
    localparam int unsigned OpenWidth      = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,
    input logic                      start,
    input addr_t                     base,
    input logic [BeatCountWidth-1:0] beats,
    input logic                      beat_done,
    input data_t                     store_rdata,
    input logic                      awready,
    input logic                      wready,
    input logic                      bvalid,
    input logic [       IdWidth-1:0] bid,
    input logic [               1:0] bresp,
    input logic [               7:0] data_bit
);

  // DESIGN UNDER PROOF
  logic                  complete;
  logic                  write_error;
  logic                  beat_free;
  logic                  store_re;
  logic [ SlotWidth-1:0] store_raddr;
  logic                  awvalid;
  logic [   IdWidth-1:0] awid;
  addr_t                 awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  wvalid;
  data_t                 wdata;
  logic [ StrbWidth-1:0] wstrb;
  logic                  wlast;
  logic                  bready;

  rpa_wb_axi #(
      .Slots(Slots)
  ) u_axi (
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

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  logic aw_waiting;
  logic aw_request;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign aw_request = awvalid && !aw_waiting;

  // JOB SIDE
  logic          started = 1'b0;
  logic          armed;  // cleared since the last start
  logic          job_open;
  addr_t         job_base;
  logic [BeatCountWidth-1:0] job_total;
  logic [BeatCountWidth-1:0] job_left;  // beats not yet requested on AW
  logic [BeatCountWidth-1:0] job_sent;  // W handshakes of the job
  logic          have_last;
  addr_t         last_addr;
  logic [   7:0] last_len;
  addr_t         next_addr;
  logic          error_seen;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n || clear) begin
      armed      <= 1'b1;
      job_open   <= 1'b0;
      error_seen <= 1'b0;
    end else begin
      if (start) begin
        armed     <= 1'b0;
        job_open  <= 1'b1;
        job_base  <= base;
        job_total <= beats;
        job_left  <= beats;
        job_sent  <= '0;
        have_last <= 1'b0;
      end else if (complete) begin
        job_open <= 1'b0;
      end
      if (aw_request) begin
        job_left  <= job_left - BeatCountWidth'(awlen + 1'b1);
        have_last <= 1'b1;
        last_addr <= awaddr;
        last_len  <= awlen;
      end
      if (w_fire) job_sent <= job_sent + 1'b1;
      if (b_fire && bresp[1]) error_seen <= 1'b1;
    end
  end

  assign next_addr = have_last ? last_addr + {last_len + 1'b1, BeatShift'(0)} : job_base;

  // SLAVE SIDE
  // Bursts are counted from the first cycle of their AW request, and a
  // response is owed once a burst has both its AW and its last W handshake.
  logic [           7:0] burst_len [TrackDepth];
  logic [BeatCountWidth-1:0] burst_first[TrackDepth];  // job beat index of the first beat
  logic [TrackWidth-1:0] len_head;
  logic [TrackWidth-1:0] len_tail;
  logic [TrackWidth:0]   len_count;
  logic [           7:0] beat_index;
  logic [ OpenWidth-1:0] open_requests;
  logic [ OpenWidth-1:0] aw_unanswered;
  logic [ OpenWidth-1:0] w_unanswered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting    <= 1'b0;
      len_head      <= '0;
      len_tail      <= '0;
      len_count     <= '0;
      beat_index    <= '0;
      open_requests <= '0;
      aw_unanswered <= '0;
      w_unanswered  <= '0;
    end else begin
      aw_waiting <= awvalid && !awready;
      if (aw_request) begin
        burst_len[len_tail]   <= awlen;
        burst_first[len_tail] <= job_total - job_left;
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
      open_requests <= open_requests + OpenWidth'(aw_request) - OpenWidth'(b_fire);
      aw_unanswered <= aw_unanswered + OpenWidth'(aw_fire) - OpenWidth'(b_fire);
      w_unanswered <= w_unanswered + OpenWidth'(w_fire && wlast) - OpenWidth'(b_fire);
    end
  end

  // BEAT STORE
  // Complete beats sit in a ring from free_slot on. The store may rewrite a
  // slot only after its beat is freed, so two reads of an occupied slot in a
  // row return the same data.
  logic [SlotWidth-1:0] free_slot;
  logic [  SlotWidth:0] held_beats;
  logic                 read_occupied;
  logic                 read_q;
  logic                 read_qq;
  logic [SlotWidth-1:0] read_addr_q;
  logic [SlotWidth-1:0] read_addr_qq;
  logic                 read_occupied_q;
  logic                 read_occupied_qq;
  // Data is followed at one bit, chosen freely and held for the whole trace,
  // which covers every bit position without a copy of the full beat.
  logic [         7:0] data_bit_q;
  logic                 read_bit_q;
  logic                 same_read;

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
    data_bit_q       <= data_bit;
    read_bit_q       <= store_rdata[data_bit];
  end

  assign same_read = read_q && read_qq && (read_addr_q == read_addr_qq) && read_occupied_q
      && read_occupied_qq;

  // PREVIOUS CYCLE
  logic                 aw_hold_q;
  logic                 w_hold_q;
  logic [IdWidth+AddrWidth+8+3+2+4+3-1:0] aw_payload_q;
  logic [StrbWidth:0]   w_control_q;

  always_ff @(posedge clk) begin
    aw_hold_q    <= awvalid && !awready;
    w_hold_q     <= wvalid && !wready;
    aw_payload_q <= {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
    w_control_q  <= {wstrb, wlast};
  end

  // ENVIRONMENT
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (data_bit == data_bit_q);
    if (started && rst_n) begin
      if (clear) assume (!job_open && !start);
      if (start) assume (armed && !job_open);
      if (job_open) assume (base == job_base);
      if (start) assume (base[BeatShift-1:0] == '0);
      if (beat_done) assume (held_beats < (SlotWidth + 1)'(Slots));
      if (same_read) assume (store_rdata[data_bit] == read_bit_q);
      if (bvalid) assume (aw_unanswered != '0 && w_unanswered != '0);
    end
  end

  // PROPERTIES
  always_comb begin
    if (!rst_n) assert (!awvalid && !wvalid && !bready);

    if (started && rst_n) begin
      // handshakes hold
      if (aw_hold_q) begin
        assert (awvalid);
        assert ({awid, awaddr, awlen, awsize, awburst, awcache, awprot} == aw_payload_q);
      end
      if (w_hold_q) begin
        assert (wvalid);
        assert ({wstrb, wlast} == w_control_q);
        assert (wdata[data_bit] == read_bit_q);
      end

      // fixed fields and the 256-byte block
      if (awvalid) begin
        assert (awid == '0 && awsize == 3'd5 && awburst == 2'b01);
        assert (awcache == 4'b0011 && awprot == 3'b000);
        assert (awaddr[BeatShift-1:0] == '0);
        assert (awlen < 8'd8);
        assert (9'(awaddr[BeatShift+:3]) + 9'(awlen) < 9'd8);
      end
      if (wvalid) assert (wstrb == '1);

      // W data read from the oldest complete beat
      if (wvalid) assert (read_q && read_addr_q == free_slot && read_occupied_q);

      // W beats against requested bursts
      if (wvalid) begin
        assert (len_count != '0);
        assert (beat_index <= burst_len[len_head]);
        assert (wlast == (beat_index == burst_len[len_head]));
      end

      // outstanding bursts and responses
      assert (open_requests <= OpenWidth'(MaxWriteBursts));
      assert (bready);

      // job order, size and result
      if (aw_request) begin
        assert (job_open);
        assert (awaddr == next_addr);
        assert (9'(awlen) + 9'd1 <= 9'(job_left));
      end
      if (complete) begin
        assert (job_open && job_left == '0 && open_requests == '0);
        assert (!awvalid && !wvalid);
      end
      assert (write_error == error_seen);
    end
  end

  // INDUCTION INVARIANTS
  // These tie the harness counters to the state of the write master, which
  // makes the whole set inductive in a single step.
  logic                      request_open;
  logic [               8:0] queued_beats;
  logic [               8:0] request_beats;
  logic [               2:0] block_start;
  logic [TrackWidth-1:0]     entry     [TrackDepth];
  logic [               2:0] entry_block[TrackDepth];  // block beat of the first beat
  logic [BeatCountWidth-1:0] requested;

  assign request_open = u_axi.aw_pending && !aw_waiting;
  assign request_beats = request_open ? 9'(u_axi.aw_len) + 9'd1 : 9'd0;
  assign block_start = job_base[BeatShift+:3];
  assign requested = job_total - job_left;

  always_comb begin
    queued_beats = '0;
    for (int k = 0; k < TrackDepth; k++) begin
      entry[k] = len_head + TrackWidth'(k);
      entry_block[k] = block_start + burst_first[entry[k]][2:0];
      if (k < int'(len_count)) queued_beats = queued_beats + 9'(burst_len[entry[k]]) + 9'd1;
    end
  end

  always_comb begin
    if (started) begin
      // AW requests and responses
      if (aw_waiting) assert (u_axi.aw_pending);
      assert (4'(u_axi.open_bursts) == open_requests + 4'(request_open));
      assert (aw_unanswered == open_requests - 4'(u_axi.aw_pending && aw_waiting));
      assert (open_requests == 4'(len_count) + w_unanswered);
      assert (aw_unanswered <= open_requests && w_unanswered <= open_requests);
      assert (u_axi.open_bursts <= 3'(MaxWriteBursts));
      if (u_axi.aw_pending) assert (u_axi.open_bursts != '0);
      assert (len_count <= (TrackWidth + 1)'(TrackDepth));
      assert (len_tail == len_head + TrackWidth'(len_count));
      if (len_count == '0) assert (beat_index == '0);
      if (len_count != '0) assert (beat_index <= burst_len[len_head]);

      // job state
      assert (job_open == (u_axi.busy || complete));
      if (complete) assert (!u_axi.busy);
      if (u_axi.busy) assert (!armed);
      if (armed) assert (u_axi.first_burst);
      if (!u_axi.busy) begin
        assert (u_axi.beats_left == '0 && !u_axi.aw_pending && u_axi.open_bursts == '0);
        assert (u_axi.allowed == '0 && !u_axi.w_valid);
        assert (open_requests == '0 && aw_unanswered == '0 && w_unanswered == '0);
        assert (len_count == '0 && !aw_waiting);
      end
      if (u_axi.busy) assert (u_axi.first_burst == !(have_last || u_axi.aw_pending));
      if (u_axi.busy && aw_waiting) assert (have_last);

      // burst addresses
      if (job_open && have_last && !request_open) assert (last_addr == awaddr && last_len == awlen);
      if (u_axi.busy && !u_axi.first_burst) begin
        assert (awaddr[BeatShift-1:0] == '0);
        assert (4'(awaddr[BeatShift+:3]) + 4'(u_axi.aw_len) <= 4'd7);
        if (u_axi.beats_left != '0) assert (4'(awaddr[BeatShift+:3]) + 4'(u_axi.aw_len) == 4'd7);
        if (!have_last) assert (awaddr == job_base);
        assert (awaddr[BeatShift+:3]
                == block_start + 3'(job_total - u_axi.beats_left - BeatCountWidth'(u_axi.aw_len) - 1'b1));
      end
      if (job_open) begin
        assert (job_base[BeatShift-1:0] == '0);
        assert (9'(job_left) == 9'(u_axi.beats_left) + request_beats);
        assert (job_left <= job_total);
        if (u_axi.first_burst) assert (u_axi.beats_left == job_total);
      end

      // beat ring
      assert (held_beats <= (SlotWidth + 1)'(Slots));
      assert ((SlotWidth + 2)'(held_beats) == (SlotWidth + 2)'(u_axi.available) + (SlotWidth + 2)'(u_axi.w_valid));
      assert (u_axi.next_slot == free_slot + SlotWidth'(u_axi.w_valid));
      if (u_axi.w_valid) begin
        assert (u_axi.slot == free_slot);
        assert (read_q && read_addr_q == u_axi.slot && read_occupied_q);
      end
      if (w_hold_q) begin
        assert (u_axi.w_valid);
        assert (read_qq && read_addr_qq == read_addr_q && read_occupied_qq);
      end

      // W beats of the job
      assert (9'(u_axi.allowed) + 9'(u_axi.w_valid) + 9'(beat_index) == queued_beats + request_beats);
      if (job_open) begin
        assert (u_axi.unsent == u_axi.beats_left + BeatCountWidth'(u_axi.allowed));
        assert (u_axi.block_beat == block_start + 3'(job_total - u_axi.unsent));
        assert (job_sent + BeatCountWidth'(u_axi.w_valid) == job_total - u_axi.unsent);
        if (u_axi.w_valid) begin
          assert (u_axi.w_last == ((block_start + 3'(job_sent)) == 3'd7 || job_sent + 1'b1 == job_total));
        end
        if (len_count == '0) begin
          assert (job_sent == requested);
        end else begin
          assert (job_sent == burst_first[len_head] + beat_index);
        end
      end

      // requested bursts in the queue
      for (int k = 0; k < TrackDepth; k++) begin
        if (job_open && k < int'(len_count)) begin
          assert (burst_len[entry[k]] < 8'd8);
          assert (4'(entry_block[k]) + 4'(burst_len[entry[k]]) <= 4'd7);
          assert (9'(burst_first[entry[k]]) + 9'(burst_len[entry[k]]) + 9'd1 <= 9'(job_total));
          assert ((4'(entry_block[k]) + 4'(burst_len[entry[k]]) == 4'd7)
                  || (9'(burst_first[entry[k]]) + 9'(burst_len[entry[k]]) + 9'd1 == 9'(job_total)));
          if (k + 1 < int'(len_count)) begin
            assert (9'(burst_first[entry[(k+1)%TrackDepth]]) == 9'(burst_first[entry[k]]) + 9'(burst_len[entry[k]]) + 9'd1);
          end else begin
            assert (9'(requested) == 9'(burst_first[entry[k]]) + 9'(burst_len[entry[k]]) + 9'd1);
          end
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (started && rst_n) begin
      cover (open_requests == OpenWidth'(MaxWriteBursts) && aw_unanswered == OpenWidth'(MaxWriteBursts));
      cover (w_fire && awvalid && !awready && len_count == (TrackWidth + 1)'(1));
      cover (b_fire && bresp == 2'b10);
      cover (b_fire && bresp == 2'b11);
      cover (aw_fire && awlen == 8'd7);
      cover (w_fire && wlast && beat_index == 8'd7);
      cover (complete && write_error);
    end
  end

  logic reset_in_burst;
  logic burst_after_reset;

  always_ff @(posedge clk) begin
    if (!started) begin
      reset_in_burst    <= 1'b0;
      burst_after_reset <= 1'b0;
    end else begin
      if (!rst_n && (aw_hold_q || w_hold_q || len_count != '0)) reset_in_burst <= 1'b1;
      if (reset_in_burst && rst_n && w_fire && wlast) burst_after_reset <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) cover (burst_after_reset && complete);
  end

endmodule

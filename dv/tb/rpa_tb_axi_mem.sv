module rpa_tb_axi_mem
  import rpa_pkg::*;
  import rpa_tb_pkg::*;
#(
    parameter int Port = 0
) (
    input logic clk,
    input logic rst_n,
    rpa_tb_port_cfg_if cfg,

    // READ CHANNELS
    input  logic                 arvalid,
    output logic                 arready,
    input  logic [  IdWidth-1:0] arid,
    input  logic [AddrWidth-1:0] araddr,
    input  logic [          7:0] arlen,
    input  logic [          2:0] arsize,
    input  logic [          1:0] arburst,
    input  logic [          3:0] arcache,
    input  logic [          2:0] arprot,
    output logic                 rvalid,
    input  logic                 rready,
    output logic [  IdWidth-1:0] rid,
    output logic [DataWidth-1:0] rdata,
    output logic [          1:0] rresp,
    output logic                 rlast,

    // WRITE CHANNELS
    input  logic                 awvalid,
    output logic                 awready,
    input  logic [  IdWidth-1:0] awid,
    input  logic [AddrWidth-1:0] awaddr,
    input  logic [          7:0] awlen,
    input  logic [          2:0] awsize,
    input  logic [          1:0] awburst,
    input  logic [          3:0] awcache,
    input  logic [          2:0] awprot,
    input  logic                 wvalid,
    output logic                 wready,
    input  logic [DataWidth-1:0] wdata,
    input  logic [StrbWidth-1:0] wstrb,
    input  logic                 wlast,
    output logic                 bvalid,
    input  logic                 bready,
    output logic [  IdWidth-1:0] bid,
    output logic [          1:0] bresp
);

  localparam int MaxReadBursts = RobSlots;
  localparam int MemoryDepth = 64;  // read bursts the port accepts

  typedef struct {
    longint order;
    int     id;
    longint addr;
    int     beats;
    int     sent;
    int     job;
    int     resp;
    int     error_beat;  // -1 when every beat carries resp
    longint ready_at;
  } read_burst_t;

  typedef struct {
    longint addr;
    int     id;
    int     beats;
    int     received;
    int     job;
    int     resp;
  } write_burst_t;

  typedef struct {
    bit [DataWidth-1:0] data;
    bit                 last;
  } write_beat_t;

  typedef struct {
    int     id;
    int     job;
    int     resp;
    longint due;
  } write_resp_t;

  read_burst_t  reads                                                         [$];
  write_burst_t writes                                                        [$];
  write_beat_t  early_beats                                                   [$];
  write_resp_t  responses                                                     [$];
  longint       cycle = 0;
  longint       next_order = 0;
  longint       shown_order = -1;  // burst whose beat is on R, -1 for none
  longint       locked_order = -1;  // burst that keeps R without interleaving
  longint       error_order = -1;  // last accepted burst that answers with an error
  int           writes_open = 0;  // AW taken, B not yet taken
  bit           ar_waiting = 0;  // arvalid high and not yet taken
  bit           aw_waiting = 0;
  longint       aw_rise[$];  // cycle in which awvalid first went high, per burst not yet on W
  bit           w_shown = 0;  // first beat of the current W burst has been valid
  longint       aw_taken = 0;
  longint       w_started = 0;
  longint       w_done = 0;

  function automatic int find_read(longint order);
    foreach (reads[i]) if (reads[i].order == order) return i;
    return -1;
  endfunction

  // AR CHANNEL
  task automatic take_read_request();
    int job;
    int resp;
    int beats = int'(arlen) + 1;
    if (arvalid && !ar_waiting && cfg.log_events) begin
      cfg.ar_cycles.push_back(cycle_count);
      cfg.ar_addrs.push_back(longint'(araddr));
    end
    ar_waiting = arvalid && !arready;
    if (arvalid && arready) begin
      if (tb_port_ar(Port, longint'(araddr), beats, job, resp) != 0)
        tb_error($sformatf(
                 "port %0d: unexpected read burst 0x%010h x%0d id %0d", Port, araddr, beats, arid));
      reads.push_back('{order: next_order, id: int'(arid), addr: longint'(araddr), beats: beats,
                      sent: 0, job: job, resp: resp, error_beat: tb_port_ar_error_beat(Port),
                      ready_at: cycle + cfg.read_latency});
      if (resp != 0) begin
        error_order = next_order;
        cfg.error_ar_id = int'(arid);
        cfg.error_ars++;
      end
      next_order++;
      if (reads.size() > MaxReadBursts)
        tb_error($sformatf("port %0d: %0d read bursts outstanding", Port, reads.size()));
      if (reads.size() > cfg.max_reads_outstanding) cfg.max_reads_outstanding = reads.size();
    end
    arready <= !cfg.hold_reads && reads.size() < MemoryDepth && chance(cfg.ar_ready_pct);
  endtask

  // R CHANNEL
  // Only the oldest burst of each ID may send, so one ID stays in order while
  // different IDs overtake each other.
  task automatic send_read_beat();
    int pick = -1;
    if (rvalid && rready) begin
      int index = find_read(shown_order);
      reads[index].sent++;
      cfg.r_beats++;
      if (cfg.log_events) cfg.r_beat_cycles.push_back(cycle_count);
      if (reads[index].sent == reads[index].beats) begin
        tb_port_rdone(Port, reads[index].job);
        if (locked_order == shown_order) locked_order = -1;
        reads.delete(index);
      end
      shown_order = -1;
    end
    if (shown_order >= 0) return;

    rvalid <= 1'b0;
    if (cfg.hold_responses) return;
    if (chance(cfg.r_gap_pct)) return;
    if (!cfg.interleave && locked_order >= 0) pick = find_read(locked_order);
    else begin
      int candidates[$];
      bit seen[NumIds];
      foreach (reads[i])
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1'b1;
        if (cycle >= reads[i].ready_at && !cfg.hold_read_ids[reads[i].id]) candidates.push_back(i);
      end
      if (candidates.size() > 0)
        pick = cfg.reorder ? candidates[$urandom_range(candidates.size()-1, 0)] : candidates[0];
    end
    if (pick < 0) return;

    begin
      bit [DataWidth-1:0] data;
      read_burst_t burst = reads[pick];
      tb_mem_read_beat(burst.addr + 32 * burst.sent, data);
      rvalid <= 1'b1;
      rid <= IdWidth'(burst.id);
      rdata <= data;
      rresp <= burst.error_beat < 0 || burst.sent == burst.error_beat ? 2'(burst.resp) : 2'b00;
      rlast <= burst.sent == burst.beats - 1;
      shown_order = burst.order;
      if (!cfg.interleave) locked_order = burst.order;
    end
  endtask

  task automatic count_reads();
    cfg.error_burst_open = 1'b0;
    cfg.reads_before_error = 0;
    cfg.reads_after_error = 0;
    if (error_order < 0) return;
    foreach (reads[i])
      if (reads[i].order < error_order) cfg.reads_before_error++;
      else if (reads[i].order > error_order) cfg.reads_after_error++;
      else cfg.error_burst_open = 1'b1;
  endtask

  // AW CHANNEL
  task automatic take_write_request();
    int job;
    int resp;
    int beats = int'(awlen) + 1;
    if (awvalid && awready) begin
      if (tb_port_aw(Port, longint'(awaddr), beats, job, resp) != 0)
        tb_error($sformatf("port %0d: unexpected write burst 0x%010h x%0d", Port, awaddr, beats));
      writes.push_back('{addr: longint'(awaddr), id: int'(awid), beats: beats, received: 0,
                       job: job, resp: resp});
      writes_open++;
      cfg.aw_bursts++;
      cfg.writes_outstanding = writes_open;
      if (writes_open > cfg.max_writes_outstanding) cfg.max_writes_outstanding = writes_open;
      if (writes_open > MaxWriteBursts)
        tb_error($sformatf("port %0d: %0d write bursts outstanding", Port, writes_open));
    end
    awready <= chance(cfg.aw_ready_pct);
  endtask

  // W CHANNEL
  // W beats taken ahead of their AW wait in early_beats, as an interconnect
  // may accept them. The engine itself must not raise wvalid before awvalid.
  task automatic take_write_beat();
    if (wvalid && writes.size() == 0 && !awvalid)
      tb_error($sformatf("port %0d: wvalid ahead of its AW", Port));
    if (wvalid && wready) begin
      early_beats.push_back('{data: wdata, last: wlast});
      cfg.w_beats++;
      cfg.w_in_burst = !wlast;
    end
    while (early_beats.size() > 0 && writes.size() > 0) begin
      write_burst_t burst = writes[0];
      write_beat_t beat = early_beats.pop_front();
      bit last = burst.received == burst.beats - 1;
      if (beat.last != last)
        tb_error(
            $sformatf(
            "port %0d: wlast %0d on beat %0d of %0d", Port, beat.last, burst.received, burst.beats
            ));
      if (tb_port_wbeat(Port, burst.job, burst.addr + 32 * burst.received, beat.data) != 0)
        tb_error($sformatf(
                 "port %0d: bad write beat at 0x%010h", Port, burst.addr + 32 * burst.received));
      writes[0].received++;
      if (last) begin
        responses.push_back('{id: burst.id, job: burst.job, resp: burst.resp,
                            due: cycle + rand_range(cfg.b_delay_min, cfg.b_delay_max)});
        void'(writes.pop_front());
      end
    end
    wready <= chance(cfg.w_ready_pct);
  endtask

  // W AFTER AW
  // Bursts are counted on both channels, so the first W beat of each burst
  // is matched with the cycle in which its AWVALID went high. With aw_hold
  // set, awready is overridden low until W has reached that burst.
  task automatic write_order();
    if (awvalid && !aw_waiting) aw_rise.push_back(cycle_count);
    aw_waiting = awvalid && !awready;
    if (wvalid && !w_shown) begin
      cfg.w_first_beats++;
      if (aw_rise.size() == 0 || aw_rise[0] >= cycle_count) begin
        cfg.w_early++;
        if (cfg.strict_w_order)
          tb_error($sformatf("port %0d: first W beat of burst %0d valid before its AWVALID was high a cycle",
                             Port, w_started));
      end
      if (aw_rise.size() > 0) void'(aw_rise.pop_front());
      w_shown = 1'b1;
      w_started++;
    end
    if (wvalid && wready && wlast) begin
      w_shown = 1'b0;
      w_done++;
    end
    if (awvalid && awready) aw_taken++;
    if (cfg.aw_hold != 0 && (cfg.aw_hold == 1 ? w_started <= aw_taken : w_done <= aw_taken)) begin
      awready <= 1'b0;
      if (awvalid) cfg.aw_held++;
    end
  endtask

  // B CHANNEL
  // A b_credit of zero holds B, so that a test can release one response
  // into a cycle of its choice.
  task automatic send_write_response();
    if (bvalid && bready) begin
      if (cfg.log_events) cfg.b_cycles.push_back(cycle_count);
      tb_port_bresp(Port, responses[0].job);
      void'(responses.pop_front());
      writes_open--;
      cfg.writes_outstanding = writes_open;
      if (cfg.b_credit > 0) cfg.b_credit--;
    end
    cfg.b_queued = responses.size();
    if (responses.size() > 0 && cycle >= responses[0].due && cfg.b_credit != 0) begin
      bvalid <= 1'b1;
      bid <= IdWidth'(responses[0].id);
      bresp <= 2'(responses[0].resp);
    end else bvalid <= 1'b0;
  endtask

  // PORT SEQUENCE
  // A port reset drops every transaction in flight, as the interconnect port
  // of a copy must when the copy is reset.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      early_beats.delete();
      responses.delete();
      shown_order  = -1;
      locked_order = -1;
      error_order  = -1;
      writes_open  = 0;
      ar_waiting   = 1'b0;
      aw_waiting   = 1'b0;
      aw_rise.delete();
      w_shown   = 1'b0;
      aw_taken  = 0;
      w_started = 0;
      w_done    = 0;
      cfg.writes_outstanding = 0;
      cfg.w_in_burst = 1'b0;
      cfg.b_queued = 0;
      count_reads();
      arready <= 1'b0;
      rvalid  <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      tb_port_reset(Port);
    end else begin
      take_read_request();
      send_read_beat();
      take_write_request();
      take_write_beat();
      write_order();
      send_write_response();
      count_reads();
    end
  end

  // READY AND RESET RULES
  bit rst_n_before = 1'b0;
  bit [2:0] valids_before = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      cfg.ready_checked++;
      if (!rst_n_before) cfg.ready_first_checked++;
      if (!(rready && bready)) cfg.ready_low++;
    end else begin
      cfg.reset_checked++;
      if (rst_n_before) begin
        cfg.reset_entries++;
        cfg.reset_edge = cycle_count;
        cfg.bvalid_at_reset = bvalid;
        cfg.valids_at_reset = valids_before;
      end
      if (arvalid || rready || awvalid || wvalid || bready) cfg.reset_driven++;
    end
    rst_n_before <= rst_n;
    valids_before <= {arvalid, awvalid, wvalid};
    cfg.valids_now = {arvalid, awvalid, wvalid};
  end

  // PROTOCOL ASSERTIONS
  localparam int ArPayloadWidth = IdWidth + AddrWidth + 20;
  localparam int WPayloadWidth = DataWidth + StrbWidth + 1;

  logic [ArPayloadWidth-1:0] ar_payload;
  logic [ArPayloadWidth-1:0] aw_payload;
  logic [ WPayloadWidth-1:0] w_payload;

  assign ar_payload = {arid, araddr, arlen, arsize, arburst, arcache, arprot};
  assign aw_payload = {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
  assign w_payload  = {wdata, wstrb, wlast};

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      ar_payload
  ));

  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arsize == 3'd5 && arburst == 2'b01 && arlen <= 8'd7 && arcache == 4'b0011 && arprot == 3'b000);

  a_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> 32'(araddr[7:0]) + (32'(arlen) + 1) * 32 <= 256);

  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rready);

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      aw_payload
  ));

  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awid == '0 && awsize == 3'd5 && awburst == 2'b01 && awlen <= 8'd7 && awcache == 4'b0011 &&
        awprot == 3'b000);

  a_aw_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> 32'(awaddr[7:0]) + (32'(awlen) + 1) * 32 <= 256);

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      w_payload
  ));

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1);

endmodule

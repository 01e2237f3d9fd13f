// Formal harness of the KV read engine's burst issue and reorder buffer against a legal AXI slave.
module rpa_kv_reader_ar_formal
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    parameter int unsigned Slots = 4,
    parameter int unsigned Ids = 2,
    parameter int unsigned Group = 0,  // 0 AR channel, 1 allocation, 2 induction, others none
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned IdBits = $clog2(Ids),
    localparam int unsigned Rounds = Slots / Ids,
    localparam int unsigned RoundWidth = (Rounds > 1) ? $clog2(Rounds) : 1,
    localparam int unsigned CountWidth = $clog2(Slots + 1),
    localparam int unsigned RoundCountWidth = $clog2(Rounds + 1),
    localparam int unsigned ArrivedWidth = $clog2(BurstBeats + 1),
    localparam int unsigned BeatWidth = $clog2(BurstBeats),
    localparam int unsigned BlockWidth = AddrWidth - $clog2(BurstBytes)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cmd_valid,
    input rd_cmd_t             cmd,
    input logic                arready,
    input logic                rvalid,
    input logic  [IdWidth-1:0] rid,
    input logic  [        1:0] rresp,
    input logic                head_ready
);

  localparam int unsigned RemainWidth = $bits(cmd.beats);
  localparam int unsigned ArWidth = IdWidth + AddrWidth + 8 + 3 + 2 + 4 + 3;

  // DESIGN UNDER PROOF
  logic                                  cmd_ready;
  logic                                  alloc;
  logic                                  alloc_end;
  tag_t                                  alloc_tag;
  logic                  [BeatWidth-1:0] alloc_len;
  slot_info_t                            alloc_info;
  logic                                  slot_free;
  logic                  [   IdBits-1:0] alloc_id;
  logic                  [QueueDepth-1:0] failed_jobs;
  logic                                  arvalid;
  logic                  [  IdWidth-1:0] arid;
  addr_t                                 araddr;
  logic                  [          7:0] arlen;
  logic                  [          2:0] arsize;
  logic                  [          1:0] arburst;
  logic                  [          3:0] arcache;
  logic                  [          2:0] arprot;
  logic                                  rready;
  logic                                  rlast;
  logic                                  fail;
  tag_t                                  fail_tag;
  logic                                  head_valid;
  logic                                  head_end;
  logic                                  head_abort;
  tag_t                                  head_tag;
  logic                  [BeatWidth-1:0] head_beat;
  logic                                  head_last;
  slot_info_t                            head_info;
  logic                                  head_drop;
  logic                                  release_data;

  // Same gating as the engine top, whose own line is proved by the ports task.
  assign rready = rst_n;

  rpa_kv_reader_issue #(
      .Ids(Ids)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (cmd_valid),
      .cmd_ready  (cmd_ready),
      .cmd        (cmd),
      .failed_jobs(failed_jobs),
      .alloc      (alloc),
      .alloc_end  (alloc_end),
      .alloc_tag  (alloc_tag),
      .alloc_len  (alloc_len),
      .alloc_info (alloc_info),
      .slot_free  (slot_free),
      .alloc_id   (alloc_id),
      .arvalid    (arvalid),
      .arready    (arready),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .arcache    (arcache),
      .arprot     (arprot)
  );

  rpa_kv_reader_rob #(
      .Slots    (Slots),
      .Ids      (Ids),
      .Beats    (BurstBeats),
      .Width    (1),
      .InfoWidth(SlotInfoWidth)
  ) u_rob (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (alloc),
      .alloc_end   (alloc_end),
      .alloc_tag   (alloc_tag),
      .alloc_len   (alloc_len),
      .alloc_info  (alloc_info),
      .slot_free   (slot_free),
      .alloc_id    (alloc_id),
      .rvalid      (rvalid && rready),
      .rid         (rid[IdBits-1:0]),
      .rdata       (1'b0),
      .rresp       (rresp),
      .rlast       (rlast),
      .fail        (fail),
      .fail_tag    (fail_tag),
      .failed_jobs (failed_jobs),
      .head_valid  (head_valid),
      .head_ready  (head_ready),
      .head_end    (head_end),
      .head_abort  (head_abort),
      .head_tag    (head_tag),
      .head_beat   (head_beat),
      .head_last   (head_last),
      .head_info   (head_info),
      .head_drop   (head_drop),
      .release_data(release_data)
  );

  // COMMAND MODEL
  logic                      started = 1'b0;
  logic                      next_valid;  // accepted, waiting for the generator
  rd_cmd_t                   next_cmd;
  logic                      current_valid;
  rd_kind_e                  current_kind;
  tag_t                      current_tag;
  fmt_e                      current_fmt;
  logic                      current_dim128;
  row_t                      current_first;
  row_t                      current_last;
  logic [    BlockWidth-1:0] current_block;
  logic [               2:0] current_offset;
  logic [   RemainWidth-1:0] current_remaining;
  logic [PageBurstWidth-1:0] current_burst;
  logic [PageBurstWidth-1:0] current_burst_first;
  logic [PageBurstWidth-1:0] current_burst_last;
  logic                      current_value_phase;
  logic [    BlockWidth-1:0] current_value_block;
  logic                      is_page;
  logic                      is_end;
  logic                      is_linear;
  logic [               3:0] length;
  logic                      last_burst;
  logic                      drop;
  logic                      emit;
  logic                      load;

  // SLOTS AND AR QUEUE
  logic [ SlotWidth-1:0]          slot_tail;
  logic [ SlotWidth-1:0]          slot_head;
  logic [CountWidth-1:0]          occupied;
  logic                           slot_release;
  logic [1:0][SlotWidth-1:0]      pending_slot;
  addr_t [1:0]                    pending_addr;
  logic [1:0][7:0]                pending_len;
  logic                           pending_write;
  logic                           pending_read;
  logic [1:0]                     pending_count;
  logic [ SlotWidth-1:0]          expected_slot;
  addr_t                          expected_addr;
  logic [7:0]                     expected_len;
  logic                           ar_taken;

  // Queued bursts carry the slot of the harness counter because the reorder buffer helpers
  // index by slot.
  rpa_kv_reader_issue_model #(
      .SlotWidth(SlotWidth)
  ) u_model (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_valid          (cmd_valid),
      .cmd_ready          (cmd_ready),
      .cmd                (cmd),
      .failed_jobs        (failed_jobs),
      .slot_free          (slot_free),
      .alloc              (alloc),
      .alloc_end          (alloc_end),
      .alloc_slot         (slot_tail),
      .arvalid            (arvalid),
      .arready            (arready),
      .next_valid         (next_valid),
      .next_cmd           (next_cmd),
      .current_valid      (current_valid),
      .current_kind       (current_kind),
      .current_tag        (current_tag),
      .current_fmt        (current_fmt),
      .current_dim128     (current_dim128),
      .current_first      (current_first),
      .current_last       (current_last),
      .current_block      (current_block),
      .current_offset     (current_offset),
      .current_remaining  (current_remaining),
      .current_burst      (current_burst),
      .current_burst_first(current_burst_first),
      .current_burst_last (current_burst_last),
      .current_value_phase(current_value_phase),
      .current_value_block(current_value_block),
      .is_page            (is_page),
      .is_end             (is_end),
      .is_linear          (is_linear),
      .length             (length),
      .last_burst         (last_burst),
      .drop               (drop),
      .emit               (emit),
      .load               (load),
      .pending_slot       (pending_slot),
      .pending_addr       (pending_addr),
      .pending_len        (pending_len),
      .pending_write      (pending_write),
      .pending_read       (pending_read),
      .pending_count      (pending_count),
      .expected_slot      (expected_slot),
      .expected_addr      (expected_addr),
      .expected_len       (expected_len)
  );

  assign slot_release = (head_valid && head_ready && (head_end || head_last)) || head_drop;
  assign ar_taken     = arvalid && arready;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      slot_tail <= '0;
      slot_head <= '0;
      occupied  <= '0;
    end else begin
      if (alloc) slot_tail <= slot_tail + 1'b1;
      if (slot_release) slot_head <= slot_head + 1'b1;
      occupied <= occupied + CountWidth'(alloc) - CountWidth'(slot_release);
    end
  end

  // SLAVE MODEL
  // One queue of accepted burst lengths per ID, so beats interleave across IDs and keep order
  // within one. Reset empties the queues.
  logic [      BeatWidth-1:0] accepted_len    [Ids][Rounds];
  logic [     RoundWidth-1:0] accepted_write  [Ids];
  logic [     RoundWidth-1:0] accepted_read   [Ids];
  logic [RoundCountWidth-1:0] accepted_count  [Ids];
  logic [      BeatWidth-1:0] beat_count      [Ids];
  logic [     CountWidth-1:0] outstanding;
  logic [         IdBits-1:0] ar_index;
  logic [         IdBits-1:0] r_index;
  logic                       r_taken;

  assign ar_index = arid[IdBits-1:0];
  assign r_index  = rid[IdBits-1:0];
  assign r_taken  = rvalid && rready;
  assign rlast    = (beat_count[r_index] == accepted_len[r_index][accepted_read[r_index]]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < Ids; id++) begin
        accepted_write[id] <= '0;
        accepted_read[id]  <= '0;
        accepted_count[id] <= '0;
        beat_count[id]     <= '0;
      end
      outstanding <= '0;
    end else begin
      for (int id = 0; id < Ids; id++) begin
        if (ar_taken && ar_index == IdBits'(id)) begin
          accepted_len[id][accepted_write[id]] <= BeatWidth'(arlen);
          accepted_write[id] <= accepted_write[id] + 1'b1;
        end
        if (r_taken && r_index == IdBits'(id)) begin
          beat_count[id] <= rlast ? '0 : beat_count[id] + 1'b1;
          if (rlast) accepted_read[id] <= accepted_read[id] + 1'b1;
        end
        accepted_count[id] <= accepted_count[id]
            + RoundCountWidth'(ar_taken && ar_index == IdBits'(id))
            - RoundCountWidth'(r_taken && rlast && r_index == IdBits'(id));
      end
      outstanding <= outstanding + CountWidth'(ar_taken) - CountWidth'(r_taken && rlast);
    end
  end

  // PREVIOUS CYCLE
  logic    prev_rst_n;
  logic    prev_arvalid;
  logic    prev_arready;
  logic    prev_cmd_valid;
  logic    prev_cmd_ready;
  rd_cmd_t prev_cmd;
  logic [ArWidth-1:0] prev_ar;
  logic [ArWidth-1:0] ar_fields;

  assign ar_fields = {arid, araddr, arlen, arsize, arburst, arcache, arprot};

  always_ff @(posedge clk) begin
    prev_rst_n     <= rst_n;
    prev_arvalid   <= arvalid;
    prev_arready   <= arready;
    prev_ar        <= ar_fields;
    prev_cmd_valid <= cmd_valid;
    prev_cmd_ready <= cmd_ready;
    prev_cmd       <= cmd;
  end

  // ENVIRONMENT
  // Reset in the first cycle, then in any cycle. A held command keeps its payload, and a page
  // command names its rows in order. The slave returns beats of accepted bursts only.
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && prev_rst_n && rst_n && prev_cmd_valid && !prev_cmd_ready)
      assume (cmd_valid && cmd == prev_cmd);
    if (cmd_valid && cmd.kind == RD_PAGE) assume (cmd.first <= cmd.last);
    if (started && rst_n && rvalid) assume (int'(rid) < Ids && accepted_count[r_index] != '0);
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (Group == 0 && started && !rst_n) assert (!arvalid);

    if (Group == 0 && started && rst_n) begin
      // AR handshake
      if (prev_rst_n && prev_arvalid && !prev_arready) begin
        assert (arvalid);
        assert (ar_fields == prev_ar);
      end

      // AR fields
      if (arvalid) begin
        assert (arsize == 3'd5 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000);
        assert (araddr[4:0] == '0 && arlen < 8'd8 && 4'(araddr[7:5]) + 4'(arlen) < 4'd8);
        assert (int'(arid) < Ids);
      end
    end

    if (Group == 1 && started && rst_n) begin
      // Bursts as the commands give them
      assert (arvalid == (pending_count != '0));
      if (arvalid) begin
        assert (arid == IdWidth'(expected_slot % Ids));
        assert (arlen == expected_len);
      end

      // Slot allocation
      assert (cmd_ready == (!next_valid || load));
      assert (alloc == emit);
      if (alloc) begin
        assert (alloc_end == is_end);
        assert (alloc_tag == current_tag);
      end
      if (alloc && !is_end) begin
        assert (alloc_len == BeatWidth'(length - 1'b1));
        assert (alloc_info.fmt == current_fmt && alloc_info.dim128 == current_dim128);
        assert (alloc_info.first == current_first && alloc_info.last == current_last);
        assert (alloc_info.page_start == (is_page && current_burst == current_burst_first));
        assert (alloc_info.page_end == (is_page && current_burst == current_burst_last));
        if (is_page) begin
          assert (alloc_info.dest == (current_value_phase ? DEST_VALUE : DEST_KEY));
          assert (alloc_info.burst == current_burst);
        end
        if (current_kind == RD_TABLE) assert (alloc_info.dest == DEST_TABLE);
        if (current_kind == RD_QUERY) assert (alloc_info.dest == DEST_QUERY);
        if (current_kind == RD_PARTIAL) assert (alloc_info.dest == DEST_PARTIAL);
      end
    end

    if (Group == 2 && started && rst_n) begin
      // Outstanding bursts and slots
      assert (outstanding <= CountWidth'(Slots));
      if (ar_taken) assert (accepted_count[ar_index] != RoundCountWidth'(Rounds));
      if (alloc) assert (occupied != CountWidth'(Slots));
    end
  end

  // INDUCTION HELPERS
  // The AR address and the outstanding bounds are proved by induction, with the model held equal
  // to the command register, the generator and the AR queue of the design. The helpers are
  // asserted and proved with them.
  logic [1:0] pending_valid;

  assign pending_valid[0] = (pending_count == 2'd2) || (pending_count == 2'd1 && !pending_read);
  assign pending_valid[1] = (pending_count == 2'd2) || (pending_count == 2'd1 && pending_read);

  always_ff @(posedge clk) begin
    if (Group == 2 && started && rst_n && arvalid) assert (araddr == expected_addr);

    if (Group == 2 && started && rst_n) begin

      assert (next_valid == u_issue.cmd_held);
      if (next_valid) assert (next_cmd == u_issue.cmd_q);
      assert (current_valid == u_issue.gen_valid);
      if (current_valid) begin
        assert (current_kind == u_issue.gen_kind && current_tag == u_issue.gen_tag);
        assert (current_fmt == u_issue.gen_fmt && current_dim128 == u_issue.gen_dim128);
        assert (current_first == u_issue.gen_first && current_last == u_issue.gen_last);
        assert (current_block == u_issue.gen_block && current_offset == u_issue.gen_offset);
        assert (current_remaining == u_issue.gen_remaining);
        assert (current_burst == u_issue.gen_burst);
        assert (current_burst_first == u_issue.gen_burst_first);
        assert (current_burst_last == u_issue.gen_burst_last);
        assert (current_value_phase == u_issue.gen_value_phase);
        assert (current_value_block == u_issue.gen_value_block);
      end
      assert (pending_count == u_issue.u_ar_queue.count && pending_count != 2'd3);
      assert (pending_read == u_issue.u_ar_queue.read_ptr);
      assert (pending_write == u_issue.u_ar_queue.write_ptr);
      assert (pending_write == (pending_read ^ pending_count[0]));
      for (int entry = 0; entry < 2; entry++) begin
        if (pending_valid[entry])
          assert (u_issue.u_ar_queue.entries[entry]
                  == {IdWidth'(pending_slot[entry] % Ids), pending_addr[entry], pending_len[entry]});
      end
      assert (slot_tail == u_rob.tail);
    end
  end

  // SLOT HELPERS
  // The outstanding bounds are proved by induction too. Every ID queue entry of the reorder buffer
  // is an occupied, incomplete burst slot, and the slave holds exactly its accepted part.
  logic [CountWidth-1:0] accepted_total;

  always_comb begin
    accepted_total = '0;
    for (int id = 0; id < Ids; id++) accepted_total += CountWidth'(accepted_count[id]);
  end

  always_ff @(posedge clk) begin
    if (Group == 2 && started && rst_n) begin
      assert (outstanding == accepted_total);
      assert (occupied == u_rob.occupied && occupied <= CountWidth'(Slots));
      assert (slot_head == u_rob.head);
      assert (SlotWidth'(slot_head + occupied) == slot_tail);
      if (alloc && !alloc_end) assert (alloc_len == BeatWidth'(length - 1'b1));
      for (int entry = 0; entry < 2; entry++) begin
        if (pending_valid[entry]) begin
          assert (!u_rob.slot_end[pending_slot[entry]]);
          assert (u_rob.slot_len[pending_slot[entry]] == BeatWidth'(pending_len[entry]));
          assert (u_rob.arrived[pending_slot[entry]] == '0);
        end
      end
    end
  end

  for (genvar id = 0; id < Ids; id++) begin : g_slot_helpers
    logic [RoundCountWidth-1:0] queued;
    logic [     RoundWidth-1:0] queue_read;
    logic                       last_held;
    logic                       beat_held;
    int                         pending_here;
    logic [      SlotWidth-1:0] queued_slot [Rounds];
    logic [RoundCountWidth-1:0] older_position;
    logic [RoundCountWidth-1:0] newer_position;

    assign queued     = u_rob.g_id[id].u_id_queue.count;
    assign queue_read = u_rob.g_id[id].u_id_queue.read_ptr;
    assign beat_held  = u_rob.r_valid_q && u_rob.r_id_q == IdBits'(id);
    assign last_held  = beat_held && u_rob.r_last_q;

    always_comb begin
      for (int position = 0; position < Rounds; position++) begin
        queued_slot[position] = {
          u_rob.g_id[id].u_id_queue.entries[RoundWidth'((queue_read + position) % Rounds)],
          IdBits'(id)
        };
      end
      pending_here = '0;
      for (int entry = 0; entry < 2; entry++) begin
        if (pending_valid[entry] && pending_slot[entry] % Ids == id) pending_here++;
      end
      older_position = accepted_count[id] + RoundCountWidth'(last_held);
      newer_position = older_position
          + RoundCountWidth'(pending_valid[pending_read] && expected_slot % Ids == id);
    end

    always_ff @(posedge clk) begin
      if (Group == 2 && started && rst_n) begin
        assert (int'(queued) == int'(accepted_count[id]) + pending_here + int'(last_held));
        assert (queued <= RoundCountWidth'(Rounds) && accepted_count[id] <= RoundCountWidth'(Rounds));
        assert (RoundWidth'(accepted_read[id] + accepted_count[id]) == accepted_write[id]);
        assert (RoundWidth'(queue_read + queued) == u_rob.g_id[id].u_id_queue.write_ptr);
        if (beat_held) assert (queued != '0);
        if (accepted_count[id] == '0 && !last_held) assert (u_rob.id_beat[id] == '0 && !beat_held);
        if (last_held) assert (beat_count[id] == '0);
        else assert (beat_count[id] == u_rob.id_beat[id] + BeatWidth'(beat_held));

        for (int position = 0; position < Rounds; position++) begin
          if (position < int'(queued)) begin
            assert (SlotWidth'(queued_slot[position] - slot_head) < occupied);
            assert (!u_rob.slot_end[queued_slot[position]]);
            if (position == 0) begin
              assert (u_rob.arrived[queued_slot[0]] == ArrivedWidth'(u_rob.id_beat[id]));
              assert (u_rob.id_beat[id] <= u_rob.slot_len[queued_slot[0]]);
              if (beat_held)
                assert (u_rob.r_last_q == (u_rob.id_beat[id] == u_rob.slot_len[queued_slot[0]]));
            end else begin
              assert (u_rob.arrived[queued_slot[position]] == '0);
            end
            for (int other = 0; other < position; other++) begin
              assert (queued_slot[other] != queued_slot[position]);
            end
          end
          if (position < int'(accepted_count[id])) begin
            assert (accepted_len[id][RoundWidth'((accepted_read[id] + position) % Rounds)]
                    == u_rob.slot_len[queued_slot[position+int'(last_held)]]);
          end
        end

        if (pending_valid[pending_read] && expected_slot % Ids == id) begin
          assert (queued_slot[older_position] == expected_slot);
          if (older_position == '0) assert (u_rob.id_beat[id] == '0 && !beat_held);
        end
        if (pending_valid[!pending_read] && pending_slot[!pending_read] % Ids == id) begin
          assert (queued_slot[newer_position] == pending_slot[!pending_read]);
          if (newer_position == '0) assert (u_rob.id_beat[id] == '0 && !beat_held);
        end
      end
    end
  end

  // REACHABILITY
  logic [2:0] hold_cycles;
  logic       reset_with_bursts;
  logic       interleaved;

  always_ff @(posedge clk) begin
    if (!rst_n) hold_cycles <= '0;
    else if (arvalid && !arready) hold_cycles <= (hold_cycles == 3'd7) ? hold_cycles : hold_cycles + 1'b1;
    else hold_cycles <= '0;

    if (!started) reset_with_bursts <= 1'b0;
    else if (!rst_n && outstanding != '0) reset_with_bursts <= 1'b1;
  end

  always_comb begin
    interleaved = 1'b0;
    for (int id = 0; id < Ids; id++) begin
      if (r_taken && r_index != IdBits'(id) && beat_count[id] != '0) interleaved = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      cover (outstanding == CountWidth'(Slots));
      cover (arvalid && !arready && hold_cycles == 3'd3);
      cover (r_taken && rresp[1]);
      cover (interleaved);
      cover (reset_with_bursts && ar_taken);
      cover (drop && failed_jobs[current_tag]);
      cover (alloc && is_page && current_value_phase && last_burst);
      cover (cmd_valid && !cmd_ready);
    end
  end

endmodule

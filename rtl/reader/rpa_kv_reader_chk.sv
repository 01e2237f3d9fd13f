// Port rules of the KV read engine: handshakes, AXI read protocol and job markers.
module rpa_kv_reader_chk
  import rpa_pkg::*;
  import rpa_kv_reader_pkg::*;
#(
    parameter int unsigned Slots = RobSlots,
    parameter int unsigned Ids   = NumIds
) (
    input logic clk,
    input logic rst_n,

    // READ COMMANDS
    input logic    cmd_valid,
    input logic    cmd_ready,
    input rd_cmd_t cmd,
    input logic    fail,
    input tag_t    fail_tag,

    // AXI4 READ
    input logic                arvalid,
    input logic                arready,
    input logic  [IdWidth-1:0] arid,
    input addr_t               araddr,
    input logic  [        7:0] arlen,
    input logic  [        2:0] arsize,
    input logic  [        1:0] arburst,
    input logic  [        3:0] arcache,
    input logic  [        2:0] arprot,
    input logic                rvalid,
    input logic                rready,
    input logic  [IdWidth-1:0] rid,
    input logic                rlast,

    // STREAMS, in dest_e order
    input logic       [NumStreams-1:0] stream_valid,
    input logic       [NumStreams-1:0] stream_ready,
    input mark_e      [NumStreams-1:0] stream_mark,
    input tag_t       [NumStreams-1:0] stream_tag,
    input data_t                       table_data,
    input data_t                       query_data,
    input data_t                       partial_data,
    input page_item_t                  key_item,
    input page_item_t                  value_item
);

  localparam int unsigned Rounds = Slots / Ids;
  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam int unsigned ArWidth = IdWidth + AddrWidth + 8 + 3 + 2 + 4 + 3;
  localparam int unsigned BeatItemWidth = $bits(beat_item_t);
  localparam int unsigned PageItemWidth = $bits(page_item_t);

  // OUTSTANDING BURSTS
  logic [CountWidth-1:0] outstanding       [    NumIds];
  logic [CountWidth-1:0] outstanding_total;
  logic                  ar_taken;
  logic                  r_taken;

  // OPEN JOBS
  logic [QueueDepth-1:0] marker_due        [NumStreams];
  logic                  end_taken;

  assign ar_taken  = arvalid && arready;
  assign r_taken   = rvalid && rready;
  assign end_taken = cmd_valid && cmd_ready && (cmd.kind == RD_END);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NumIds; id++) outstanding[id] <= '0;
      outstanding_total <= '0;
      for (int stream = 0; stream < NumStreams; stream++) marker_due[stream] <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        outstanding[id] <= outstanding[id]
            + CountWidth'(ar_taken && arid == IdWidth'(id))
            - CountWidth'(r_taken && rlast && rid == IdWidth'(id));
      end
      outstanding_total <= outstanding_total + CountWidth'(ar_taken)
          - CountWidth'(r_taken && rlast);
      for (int stream = 0; stream < NumStreams; stream++) begin
        if (end_taken) marker_due[stream][cmd.tag] <= 1'b1;
        if (stream_valid[stream] && stream_ready[stream] && stream_mark[stream] != MARK_DATA) begin
          marker_due[stream][stream_tag[stream]] <= 1'b0;
        end
      end
    end
  end

  // HANDSHAKES
  rpa_handshake_chk #(
      .Width($bits(rd_cmd_t))
  ) u_cmd_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cmd_valid),
      .ready  (cmd_ready),
      .payload(cmd)
  );

  rpa_handshake_chk #(
      .Width(ArWidth)
  ) u_ar_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (arvalid),
      .ready  (arready),
      .payload({arid, araddr, arlen, arsize, arburst, arcache, arprot})
  );

  rpa_handshake_chk #(
      .Width(BeatItemWidth)
  ) u_table_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stream_valid[DEST_TABLE]),
      .ready  (stream_ready[DEST_TABLE]),
      .payload({stream_mark[DEST_TABLE], stream_tag[DEST_TABLE], table_data})
  );

  rpa_handshake_chk #(
      .Width(BeatItemWidth)
  ) u_query_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stream_valid[DEST_QUERY]),
      .ready  (stream_ready[DEST_QUERY]),
      .payload({stream_mark[DEST_QUERY], stream_tag[DEST_QUERY], query_data})
  );

  rpa_handshake_chk #(
      .Width(BeatItemWidth)
  ) u_partial_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stream_valid[DEST_PARTIAL]),
      .ready  (stream_ready[DEST_PARTIAL]),
      .payload({stream_mark[DEST_PARTIAL], stream_tag[DEST_PARTIAL], partial_data})
  );

  rpa_handshake_chk #(
      .Width(PageItemWidth)
  ) u_key_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stream_valid[DEST_KEY]),
      .ready  (stream_ready[DEST_KEY]),
      .payload(key_item)
  );

  rpa_handshake_chk #(
      .Width(PageItemWidth)
  ) u_value_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stream_valid[DEST_VALUE]),
      .ready  (stream_ready[DEST_VALUE]),
      .payload(value_item)
  );

  // RESET BEHAVIOUR
  rready_follows_reset :
  assert property (@(posedge clk) rready == rst_n);

  arvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid);

  // AR REQUESTS
  ar_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arsize == 3'd5 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000);

  ar_within_256_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> araddr[4:0] == '0 && arlen < 8'd8 && 9'(araddr[7:5]) + 9'(arlen) < 9'd8);

  ar_id_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> int'(arid) < Ids);

  // OUTSTANDING BURSTS
  for (genvar id = 0; id < NumIds; id++) begin : g_outstanding
    outstanding_per_id_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[id] <= CountWidth'(Rounds));
  end

  outstanding_total_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_total <= CountWidth'(Slots));

  ar_with_room_for_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_taken |-> outstanding[arid] < CountWidth'(Rounds));

  // An R beat must belong to an accepted burst of its ID.
  r_beat_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) r_taken |-> outstanding[rid] != '0);

  // COMMANDS
  cmd_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd.kind inside {RD_TABLE, RD_QUERY, RD_PAGE, RD_PARTIAL, RD_END});

  page_rows_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.kind == RD_PAGE |-> cmd.first <= cmd.last);

  // A tag is reused only after the previous job of that tag has all five markers.
  job_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_taken |-> !marker_due[DEST_TABLE][cmd.tag] && !marker_due[DEST_QUERY][cmd.tag]
                    && !marker_due[DEST_PARTIAL][cmd.tag] && !marker_due[DEST_KEY][cmd.tag]
                    && !marker_due[DEST_VALUE][cmd.tag]);

  // MARKERS
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_markers
    marker_once_per_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] && stream_mark[stream] != MARK_DATA
        |-> marker_due[stream][stream_tag[stream]]);

    mark_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] |-> stream_mark[stream] inside {MARK_DATA, MARK_END, MARK_ABORT});
  end

  key_page_rows_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid[DEST_KEY] && key_item.mark == MARK_DATA |-> key_item.first <= key_item.last);

  value_page_rows_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid[DEST_VALUE] && value_item.mark == MARK_DATA
      |-> value_item.first <= value_item.last);

  // FAILURE NOTICE
  fail_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fail |=> !fail || fail_tag != $past(
      fail_tag
  ));

endmodule

bind rpa_kv_reader rpa_kv_reader_chk #(
    .Slots(Slots),
    .Ids  (Ids)
) u_kv_reader_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(read_cmd.valid),
    .cmd_ready(read_cmd.ready),
    .cmd(read_cmd.cmd),
    .fail(read_cmd.fail),
    .fail_tag(read_cmd.fail_tag),
    .arvalid(arvalid),
    .arready(arready),
    .arid(arid),
    .araddr(araddr),
    .arlen(arlen),
    .arsize(arsize),
    .arburst(arburst),
    .arcache(arcache),
    .arprot(arprot),
    .rvalid(rvalid),
    .rready(rready),
    .rid(rid),
    .rlast(rlast),
    .stream_valid({
      value_pages.valid, key_pages.valid, partial_out.valid, query_out.valid, table_out.valid
    }),
    .stream_ready({
      value_pages.ready, key_pages.ready, partial_out.ready, query_out.ready, table_out.ready
    }),
    .stream_mark({
      value_pages.mark, key_pages.mark, partial_out.mark, query_out.mark, table_out.mark
    }),
    .stream_tag({value_pages.tag, key_pages.tag, partial_out.tag, query_out.tag, table_out.tag}),
    .table_data(table_out.data),
    .query_data(query_out.data),
    .partial_data(partial_out.data),
    .key_item({key_pages.mark, key_pages.tag, key_pages.slot, key_pages.first, key_pages.last}),
    .value_item({
      value_pages.mark, value_pages.tag, value_pages.slot, value_pages.first, value_pages.last
    })
);

// Formal harness of the KV read engine top for the reset gating of its AXI read outputs.
module rpa_kv_reader_ar_ports_formal
  import rpa_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                cmd_valid,
    input rd_cmd_t             cmd,
    input logic                arready,
    input logic                rvalid,
    input logic  [IdWidth-1:0] rid,
    input data_t               rdata,
    input logic  [        1:0] rresp,
    input logic                rlast,
    input logic  [        4:0] stream_ready,
    input logic                key_ren,
    input logic  [StageRowWidth-1:0] key_addr,
    input logic                value_ren,
    input logic  [StageRowWidth-1:0] value_addr
);

  // DESIGN UNDER PROOF
  rpa_rdcmd_if read_cmd ();
  rpa_beat_if table_out ();
  rpa_beat_if query_out ();
  rpa_beat_if partial_out ();
  rpa_page_if key_pages ();
  rpa_page_if value_pages ();
  rpa_stage_if key_stage ();
  rpa_stage_if value_stage ();

  logic                arvalid;
  logic  [IdWidth-1:0] arid;
  addr_t               araddr;
  logic  [        7:0] arlen;
  logic  [        2:0] arsize;
  logic  [        1:0] arburst;
  logic  [        3:0] arcache;
  logic  [        2:0] arprot;
  logic                rready;

  assign read_cmd.valid    = cmd_valid;
  assign read_cmd.cmd      = cmd;
  assign table_out.ready   = stream_ready[0];
  assign query_out.ready   = stream_ready[1];
  assign partial_out.ready = stream_ready[2];
  assign key_pages.ready   = stream_ready[3];
  assign value_pages.ready = stream_ready[4];
  assign key_stage.ren     = key_ren;
  assign key_stage.addr    = key_addr;
  assign value_stage.ren   = value_ren;
  assign value_stage.addr  = value_addr;

  rpa_kv_reader u_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_cmd   (read_cmd),
      .arvalid    (arvalid),
      .arready    (arready),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .arcache    (arcache),
      .arprot     (arprot),
      .rvalid     (rvalid),
      .rready     (rready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .table_out  (table_out),
      .query_out  (query_out),
      .partial_out(partial_out),
      .key_pages  (key_pages),
      .key_stage  (key_stage),
      .value_pages(value_pages),
      .value_stage(value_stage)
  );

  // PROPERTIES
  // These hold in every state, so one step of induction proves them at full size.
  always_comb begin
    assert (rready == rst_n);
    if (!rst_n) assert (!arvalid);
    if (arvalid)
      assert (arsize == 3'd5 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000);
  end

endmodule

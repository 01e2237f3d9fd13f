// Flat-port wrapper of the KV read engine for synthesis on its own.
module rpa_kv_reader_syn
  import rpa_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cmd_valid,
    output logic                         cmd_ready,
    input  rd_cmd_t                      cmd,
    output logic                         fail,
    output tag_t                         fail_tag,
    output logic                         arvalid,
    input  logic                         arready,
    output logic    [       IdWidth-1:0] arid,
    output addr_t                        araddr,
    output logic    [               7:0] arlen,
    output logic    [               2:0] arsize,
    output logic    [               1:0] arburst,
    output logic    [               3:0] arcache,
    output logic    [               2:0] arprot,
    input  logic                         rvalid,
    output logic                         rready,
    input  logic    [       IdWidth-1:0] rid,
    input  data_t                        rdata,
    input  logic    [               1:0] rresp,
    input  logic                         rlast,
    output logic                         table_valid,
    input  logic                         table_ready,
    output mark_e                        table_mark,
    output tag_t                         table_tag,
    output data_t                        table_data,
    output logic                         query_valid,
    input  logic                         query_ready,
    output mark_e                        query_mark,
    output tag_t                         query_tag,
    output data_t                        query_data,
    output logic                         partial_valid,
    input  logic                         partial_ready,
    output mark_e                        partial_mark,
    output tag_t                         partial_tag,
    output data_t                        partial_data,
    output logic                         key_valid,
    input  logic                         key_ready,
    output mark_e                        key_mark,
    output tag_t                         key_tag,
    output logic    [StageSlotWidth-1:0] key_slot,
    output row_t                         key_first,
    output row_t                         key_last,
    input  logic                         key_ren,
    input  logic    [ StageRowWidth-1:0] key_addr,
    output logic    [StageReadWidth-1:0] key_rdata,
    output logic                         value_valid,
    input  logic                         value_ready,
    output mark_e                        value_mark,
    output tag_t                         value_tag,
    output logic    [StageSlotWidth-1:0] value_slot,
    output row_t                         value_first,
    output row_t                         value_last,
    input  logic                         value_ren,
    input  logic    [ StageRowWidth-1:0] value_addr,
    output logic    [StageReadWidth-1:0] value_rdata
);

  rpa_rdcmd_if read_cmd ();
  rpa_beat_if table_out ();
  rpa_beat_if query_out ();
  rpa_beat_if partial_out ();
  rpa_page_if key_pages ();
  rpa_page_if value_pages ();
  rpa_stage_if key_stage ();
  rpa_stage_if value_stage ();

  assign read_cmd.valid = cmd_valid;
  assign read_cmd.cmd = cmd;
  assign cmd_ready = read_cmd.ready;
  assign fail = read_cmd.fail;
  assign fail_tag = read_cmd.fail_tag;

  assign table_valid = table_out.valid;
  assign table_out.ready = table_ready;
  assign table_mark = table_out.mark;
  assign table_tag = table_out.tag;
  assign table_data = table_out.data;

  assign query_valid = query_out.valid;
  assign query_out.ready = query_ready;
  assign query_mark = query_out.mark;
  assign query_tag = query_out.tag;
  assign query_data = query_out.data;

  assign partial_valid = partial_out.valid;
  assign partial_out.ready = partial_ready;
  assign partial_mark = partial_out.mark;
  assign partial_tag = partial_out.tag;
  assign partial_data = partial_out.data;

  assign key_valid = key_pages.valid;
  assign key_pages.ready = key_ready;
  assign key_mark = key_pages.mark;
  assign key_tag = key_pages.tag;
  assign key_slot = key_pages.slot;
  assign key_first = key_pages.first;
  assign key_last = key_pages.last;
  assign key_stage.ren = key_ren;
  assign key_stage.addr = key_addr;
  assign key_rdata = key_stage.rdata;

  assign value_valid = value_pages.valid;
  assign value_pages.ready = value_ready;
  assign value_mark = value_pages.mark;
  assign value_tag = value_pages.tag;
  assign value_slot = value_pages.slot;
  assign value_first = value_pages.first;
  assign value_last = value_pages.last;
  assign value_stage.ren = value_ren;
  assign value_stage.addr = value_addr;
  assign value_rdata = value_stage.rdata;

  rpa_kv_reader u_unit (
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

endmodule

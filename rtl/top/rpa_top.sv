// Paged-attention decode engine: one KV head per job, flat APB and AXI4 ports.
module rpa_top
  import rpa_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,

    // APB4 SLAVE
    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [ApbAddrWidth-1:0] s_apb_paddr,
    input  logic [31:0]             s_apb_pwdata,
    input  logic [3:0]              s_apb_pstrb,
    input  logic [2:0]              s_apb_pprot,
    output logic [31:0]             s_apb_prdata,
    output logic                    s_apb_pready,
    output logic                    s_apb_pslverr,

    // AXI4 READ MASTER
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [IdWidth-1:0]      m_axi_arid,
    output logic [AddrWidth-1:0]    m_axi_araddr,
    output logic [7:0]              m_axi_arlen,
    output logic [2:0]              m_axi_arsize,
    output logic [1:0]              m_axi_arburst,
    output logic [3:0]              m_axi_arcache,
    output logic [2:0]              m_axi_arprot,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [IdWidth-1:0]      m_axi_rid,
    input  logic [DataWidth-1:0]    m_axi_rdata,
    input  logic [1:0]              m_axi_rresp,
    input  logic                    m_axi_rlast,

    // AXI4 WRITE MASTER
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [IdWidth-1:0]      m_axi_awid,
    output logic [AddrWidth-1:0]    m_axi_awaddr,
    output logic [7:0]              m_axi_awlen,
    output logic [2:0]              m_axi_awsize,
    output logic [1:0]              m_axi_awburst,
    output logic [3:0]              m_axi_awcache,
    output logic [2:0]              m_axi_awprot,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [DataWidth-1:0]    m_axi_wdata,
    output logic [StrbWidth-1:0]    m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [IdWidth-1:0]      m_axi_bid,
    input  logic [1:0]              m_axi_bresp,

    output logic                    irq
);

  // UNIT LINKS
  rpa_job_if    read_job ();
  rpa_cjob_if   compute_job ();
  rpa_rdcmd_if  read_cmd ();
  rpa_beat_if   table_beats ();
  rpa_beat_if   query_beats ();
  rpa_beat_if   partial_beats ();
  rpa_page_if   key_pages ();
  rpa_page_if   value_pages ();
  rpa_stage_if  key_stage ();
  rpa_stage_if  value_stage ();
  rpa_score_if  scores ();
  rpa_ptile_if  prob_tiles ();
  rpa_head_if   head_state ();
  rpa_acc_if    acc ();

  logic r_beat_count;
  logic score_row_start;

  assign r_beat_count = m_axi_rvalid && m_axi_rready;

  // COMMAND FRONT END
  rpa_cmd_frontend u_cmd_frontend (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (s_apb_psel),
      .penable      (s_apb_penable),
      .pwrite       (s_apb_pwrite),
      .paddr        (s_apb_paddr),
      .pwdata       (s_apb_pwdata),
      .pstrb        (s_apb_pstrb),
      .pprot        (s_apb_pprot),
      .prdata       (s_apb_prdata),
      .pready       (s_apb_pready),
      .pslverr      (s_apb_pslverr),
      .read_job     (read_job),
      .compute_job  (compute_job),
      .perf_r_beat  (r_beat_count),
      .perf_score   (score_row_start),
      .irq          (irq)
  );

  // PAGE WALKER
  rpa_page_walker u_page_walker (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (read_job),
      .read_cmd   (read_cmd),
      .table_in   (table_beats)
  );

  // KV READ ENGINE
  rpa_kv_reader u_kv_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_cmd      (read_cmd),
      .arvalid       (m_axi_arvalid),
      .arready       (m_axi_arready),
      .arid          (m_axi_arid),
      .araddr        (m_axi_araddr),
      .arlen         (m_axi_arlen),
      .arsize        (m_axi_arsize),
      .arburst       (m_axi_arburst),
      .arcache       (m_axi_arcache),
      .arprot        (m_axi_arprot),
      .rvalid        (m_axi_rvalid),
      .rready        (m_axi_rready),
      .rid           (m_axi_rid),
      .rdata         (m_axi_rdata),
      .rresp         (m_axi_rresp),
      .rlast         (m_axi_rlast),
      .table_out     (table_beats),
      .query_out     (query_beats),
      .partial_out   (partial_beats),
      .key_pages     (key_pages),
      .key_stage     (key_stage),
      .value_pages   (value_pages),
      .value_stage   (value_stage)
  );

  // SCORE UNIT
  rpa_score_unit u_score_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .compute_job  (compute_job),
      .query_in     (query_beats),
      .key_pages    (key_pages),
      .key_stage    (key_stage),
      .scores       (scores),
      .row_start    (score_row_start)
  );

  // ONLINE SOFTMAX
  rpa_softmax u_softmax (
      .clk          (clk),
      .rst_n        (rst_n),
      .compute_job  (compute_job),
      .scores       (scores),
      .prob_tiles   (prob_tiles),
      .head_state   (head_state)
  );

  // VALUE ACCUMULATOR
  rpa_value_acc u_value_acc (
      .clk          (clk),
      .rst_n        (rst_n),
      .compute_job  (compute_job),
      .prob_tiles   (prob_tiles),
      .value_pages  (value_pages),
      .value_stage  (value_stage),
      .acc          (acc)
  );

  // MERGE AND WRITE-BACK
  rpa_merge_wb u_merge_wb (
      .clk          (clk),
      .rst_n        (rst_n),
      .compute_job  (compute_job),
      .partial_in   (partial_beats),
      .head_state   (head_state),
      .acc          (acc),
      .awvalid      (m_axi_awvalid),
      .awready      (m_axi_awready),
      .awid         (m_axi_awid),
      .awaddr       (m_axi_awaddr),
      .awlen        (m_axi_awlen),
      .awsize       (m_axi_awsize),
      .awburst      (m_axi_awburst),
      .awcache      (m_axi_awcache),
      .awprot       (m_axi_awprot),
      .wvalid       (m_axi_wvalid),
      .wready       (m_axi_wready),
      .wdata        (m_axi_wdata),
      .wstrb        (m_axi_wstrb),
      .wlast        (m_axi_wlast),
      .bvalid       (m_axi_bvalid),
      .bready       (m_axi_bready),
      .bid          (m_axi_bid),
      .bresp        (m_axi_bresp)
  );

endmodule

// Accumulator access for write-back and the merge add path.
interface rpa_acc_if #(
    parameter int unsigned RowDataWidth = rpa_pkg::DataWidth
);
  import rpa_pkg::*;

  // ROW READ, data AccReadLatency cycles after ren
  logic                   ren;
  logic [AccRowWidth-1:0] raddr;
  logic [RowDataWidth-1:0] rdata;

  // MERGE ADD: acc = fresh ? round(in * 2^-shift) : round(acc + in * 2^-shift)
  logic                   avalid;
  logic                   aready;
  logic [AccRowWidth-1:0] arow;
  logic [RowDataWidth-1:0] adata;
  shift_t                 ashift;
  logic                   afresh;

  logic                   busy;     // an accumulator update is in flight

  // END OF THE JOB'S VALUE WORK
  logic                   evalid;
  logic                   eready;
  mark_e                  emark;
  tag_t                   etag;

  modport owner(
      input ren,
      input raddr,
      output rdata,
      input avalid,
      output aready,
      input arow,
      input adata,
      input ashift,
      input afresh,
      output busy,
      output evalid,
      input eready,
      output emark,
      output etag
  );
  modport user(
      output ren,
      output raddr,
      input rdata,
      output avalid,
      input aready,
      output arow,
      output adata,
      output ashift,
      output afresh,
      input busy,
      input evalid,
      output eready,
      input emark,
      input etag
  );
endinterface

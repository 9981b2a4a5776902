// Sizes and the job format of the AXI4 write master.
package ib_axw_pkg;
  import ib_pkg::*;

  // AXI4 WIDTHS
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam logic [AXI_ID_W-1:0] AXW_ID = '0;
  localparam logic [2:0] AXW_SIZE = 3'($clog2(AXI_STRB_W));  // one full beat
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXW_CACHE = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AXW_PROT = 3'b000;

  // BURSTS
  // A burst never leaves its aligned 16-beat chunk, so it cannot cross a
  // 4 KB page either.
  localparam int unsigned AXW_BEAT_LSB = $clog2(AXI_STRB_W);
  localparam int unsigned AXW_BEAT_AW = AXI_ADDR_W - AXW_BEAT_LSB;  // beat address, bits 31:4
  localparam int unsigned AXW_BURST_MAX = 16;
  localparam int unsigned AXW_CHUNK_W = $clog2(AXW_BURST_MAX);
  localparam int unsigned AXW_BLEN_W = AXW_CHUNK_W + 1;  // 1..AXW_BURST_MAX
  localparam int unsigned AXW_OUTSTANDING = 4;  // bursts offered and not answered
  localparam int unsigned AXW_BUF_BEATS = 2 * AXW_BURST_MAX;

  // JOB LENGTH
  // A state dump carries one beat per state entry and one more per bin, and
  // a scan one binary32 per direction and bin.
  localparam int unsigned AXW_DUMP_BEATS = STATE_ENTRIES_MAX + K_MAX;
  localparam int unsigned AXW_SCAN_BEATS = SCAN_DIRS * K_MAX * 32 / AXI_DATA_W;
  localparam int unsigned AXW_BEATS_MAX =
      (AXW_DUMP_BEATS > AXW_SCAN_BEATS) ? AXW_DUMP_BEATS : AXW_SCAN_BEATS;
  localparam int unsigned AXW_LEN_W = $clog2(AXW_BEATS_MAX + 1);

  typedef struct packed {
    logic [AXW_LEN_W-1:0]   beats;  // 0..AXW_BEATS_MAX
    logic [AXW_BEAT_AW-1:0] addr;   // byte address bits 31:4
  } ib_axw_job_t;

endpackage

// Statistics definitions

package mzp_stats_pkg;

  import mzp_pkg::*;

  // Statistics counter map, by bank in index bits 10:9
  localparam int unsigned STAT_INDEX_W = 12;
  localparam int unsigned STAT_BANKS = 4;
  localparam int unsigned STAT_BANK_WORDS = 512;
  localparam int unsigned STAT_BYTES_W = 16;
  localparam logic [STAT_INDEX_W-1:0] STAT_LINE_RX = 12'h000;
  localparam logic [STAT_INDEX_W-1:0] STAT_LINE_TX = 12'h200;
  localparam logic [STAT_INDEX_W-1:0] STAT_PROC_RX = 12'h300;
  localparam logic [STAT_INDEX_W-1:0] STAT_PROC_TX = 12'h301;
  localparam logic [STAT_INDEX_W-1:0] STAT_FAB_RX = 12'h400;
  localparam logic [STAT_INDEX_W-1:0] STAT_FAB_TX = 12'h600;
  localparam logic [STAT_INDEX_W-1:0] STAT_INDEX_END = 12'h800;

  // Port taps, as statistics sources
  localparam int unsigned TAP_LINE_RX = 0;
  localparam int unsigned TAP_LINE_TX = 1;
  localparam int unsigned TAP_FAB_RX = 2;
  localparam int unsigned TAP_FAB_TX = 3;
  localparam int unsigned TAP_PROC_RX = 4;
  localparam int unsigned TAP_PROC_TX = 5;
  localparam int unsigned NUM_TAPS = 6;

  // Counter update: bytes, and one packet when count is set
  typedef struct packed {
    logic [STAT_INDEX_W-1:0] index;
    logic count;
    logic [STAT_BYTES_W-1:0] bytes;
  } mzp_stat_upd_t;

  // A unit's event counts one packet
  function automatic mzp_stat_upd_t mzp_stat_from_evt(mzp_stat_evt_t evt);
    mzp_stat_upd_t upd;
    upd.index = evt.index;
    upd.count = 1'b1;
    upd.bytes = STAT_BYTES_W'(evt.bytes);
    return upd;
  endfunction

endpackage

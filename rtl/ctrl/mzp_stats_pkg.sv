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

  // Unit counters, each one event of the unit event vector, at STAT_EVT_BASE + number
  localparam logic [STAT_INDEX_W-1:0] STAT_EVT_BASE = 12'h380;
  localparam int unsigned NUM_EVT = 80;

  localparam int unsigned EVT_REASM_ABORT = 0;
  localparam int unsigned EVT_REASM_OVERLEN = 1;
  localparam int unsigned EVT_REASM_TRUNC = 2;
  localparam int unsigned EVT_REASM_MISMATCH = 3;
  localparam int unsigned EVT_REASM_HDR = 4;
  localparam int unsigned EVT_REASM_TIMEOUT = 5;
  localparam int unsigned EVT_REASM_NOBUF = 6;
  localparam int unsigned EVT_REASM_WRERR = 7;
  localparam int unsigned EVT_REASM_SEQUENCE = 8;
  localparam int unsigned EVT_REASM_ECC = 9;
  localparam int unsigned EVT_REASM_FAB_OVERFLOW = 10;

  localparam int unsigned EVT_RESOLVE_NOROUTE = 16;
  localparam int unsigned EVT_RESOLVE_ROUTE = 17;
  localparam int unsigned EVT_RESOLVE_EXCEPTION = 18;
  localparam int unsigned EVT_RESOLVE_CMD = 19;
  localparam int unsigned EVT_RESOLVE_ACTION = 20;
  localparam int unsigned EVT_RESOLVE_RECORD_ERR = 21;
  localparam int unsigned EVT_RESOLVE_GROUP_ERR = 22;
  localparam int unsigned EVT_RESOLVE_LIST_ERR = 23;
  localparam int unsigned EVT_RESOLVE_MON_SKIP = 24;

  localparam int unsigned EVT_QM_QLIMIT = 32;
  localparam int unsigned EVT_QM_CLASS = 33;
  localparam int unsigned EVT_QM_DESC = 34;
  localparam int unsigned EVT_QM_CHUNK = 35;
  localparam int unsigned EVT_QM_PUSHOUT = 36;
  localparam int unsigned EVT_QM_DESC_ERR = 37;
  localparam int unsigned EVT_QM_LINK_ERR = 38;
  localparam int unsigned EVT_QM_LEAK_DESC = 39;
  localparam int unsigned EVT_QM_LEAK_CHUNK = 40;
  localparam int unsigned EVT_QM_BROKEN = 41;
  localparam int unsigned EVT_QM_ADMIT_CLASS = 48;

  localparam int unsigned EVT_BUF_LEAKED = 56;
  localparam int unsigned EVT_BUF_RING_WR_ERR = 57;
  localparam int unsigned EVT_BUF_RING_RD_ERR = 58;
  localparam int unsigned EVT_BUF_UNDERFLOW = 59;
  localparam int unsigned EVT_MEM_RD_ERR = 60;
  localparam int unsigned EVT_MEM_WR_ERR = 62;

  localparam int unsigned EVT_LINE_EXCESS_CREDIT = 64;
  localparam int unsigned EVT_FAB_CTRL_LOST = 65;
  localparam int unsigned EVT_OSEG_LINE_ERR = 66;
  localparam int unsigned EVT_OSEG_PROC_ERR = 67;
  localparam int unsigned EVT_OSEG_FAB_ERR = 68;
  localparam int unsigned EVT_OSEG_PARK_LOST = 69;

  // Pending counts of a unit counter between its events and its turn in bank 1
  localparam int unsigned STAT_PEND_PKTS_W = 24;
  localparam int unsigned STAT_PEND_BYTES_W = 26;

  // Merged update of a unit counter
  typedef struct packed {
    logic [STAT_INDEX_W-1:0] index;
    logic [STAT_PEND_PKTS_W-1:0] packets;
    logic [STAT_PEND_BYTES_W-1:0] bytes;
  } mzp_stat_merged_t;

endpackage

// Fabric scheduler definitions

package mzp_fabsched_pkg;

  localparam int unsigned FAB_CLASSES = 8;
  localparam int unsigned FAB_RATE_W = 16;
  localparam int unsigned FAB_BACKLOG_W = 24;
  localparam int unsigned FAB_BACKLOG_LANES = 2;
  localparam int unsigned FAB_PERIOD_W = 8;

  // Longest crossing of a control cell that the exchange allows, credit waits included
  localparam int unsigned FAB_CROSS_PERIODS = 16;

  // Silent periods before fallback, and before an output counts an input at its base rate. The
  // count waits for the input's own fallback and for the valid cells still crossing.
  localparam int unsigned FAB_FALLBACK_PERIODS = 4;
  localparam int unsigned FAB_COUNTED_PERIODS = 2 * FAB_FALLBACK_PERIODS + FAB_CROSS_PERIODS;

  // Periods since a set was first sent in which its cells still carry report numbers
  localparam int unsigned FAB_REPORT_PERIODS = 64;

  // Periods after the last carried release after which a report without an echo can have no
  // released set still crossing toward its input
  localparam int unsigned FAB_LATE_REPORT_PERIODS = 2 * FAB_CROSS_PERIODS + 2;

  // A set held this long keeps its number from new sets until it has not been sent for the
  // second count of periods, because its echoes may still come back
  localparam int unsigned FAB_LONG_HOLD_PERIODS = 128;
  localparam int unsigned FAB_NUMBER_GUARD_PERIODS = 40;

  // Periods after its reset before an input takes acknowledgments, so that no cell carrying a
  // report number from before the reset is still crossing
  localparam int unsigned FAB_ACK_OPEN_PERIODS =
      FAB_REPORT_PERIODS + FAB_COUNTED_PERIODS + 2 * FAB_CROSS_PERIODS + 4;

  // Silent periods before an input applies zero, and periods after its reset before an output
  // releases its first set without every input's zero
  localparam int unsigned FAB_ZERO_PERIODS = 16;
  localparam int unsigned FAB_RESTART_PERIODS = 16;

  // Rate sets an output keeps for the release rule
  localparam int unsigned FAB_HISTORY = 4;

  // Cycles from a read of the snapshot backlogs to its word at the allocator
  localparam int unsigned FAB_BACKLOG_READ_DELAY = 2;

  // Control cell payload
  localparam int unsigned CC_PERIOD = 0;
  localparam int unsigned CC_SET = 8;
  localparam int unsigned CC_RELEASED = 16;
  localparam int unsigned CC_ECHO = 24;
  localparam int unsigned CC_RATES_VALID = 32;
  localparam int unsigned CC_RELEASED_VALID = 33;
  localparam int unsigned CC_ECHO_VALID = 34;
  localparam int unsigned CC_OVERSUB = 35;
  localparam int unsigned CC_ZERO = 36;
  localparam int unsigned CC_REPORT_VALID = 37;
  localparam int unsigned CC_REPORT = 40;
  localparam int unsigned CC_BACKLOG = 64;
  localparam int unsigned CC_RESERVED = 256;
  localparam int unsigned CC_RATE = 384;

  // Payload fields
  typedef struct packed {
    logic [FAB_PERIOD_W-1:0] period;
    logic [FAB_PERIOD_W-1:0] set;
    logic [FAB_PERIOD_W-1:0] released;
    logic [FAB_PERIOD_W-1:0] echo;
    logic rates_valid;
    logic released_valid;
    logic echo_valid;
    logic oversub;
    logic zero;
    logic report_valid;
    logic [FAB_PERIOD_W-1:0] report;
    logic [FAB_CLASSES-1:0][FAB_BACKLOG_W-1:0] backlog;
    logic [FAB_CLASSES-1:0][FAB_RATE_W-1:0] reserved;
    logic [FAB_CLASSES-1:0][FAB_RATE_W-1:0] rate;
  } fab_cc_t;

endpackage

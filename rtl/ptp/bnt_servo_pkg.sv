// Widths and records of the servo.
package bnt_servo_pkg;

  import bnt_pkg::*;

  localparam int US_CYCLES = 384;  // core cycles per microsecond
  localparam int US_W = $clog2(US_CYCLES);
  localparam int TIMER_W = 24;  // as the window and holdover registers
  localparam int FINE_W = 48;  // sub-second offset part, 2^-16 ns
  localparam int NEAR_W = 4;  // seconds difference of a near offset, -8 to 7
  localparam int OFF_W = 51;  // near offset, 2^-16 ns
  localparam int SUM_W = 64;  // loop arithmetic
  localparam int ADDEND_W = ADDEND_INT_W + ADDEND_FRAC_W;
  localparam int INTEG_W = 48;  // integrator, 2^-48 ns per cycle
  localparam int GAIN_W = 32;
  localparam int ERR_W = 31;  // loop input magnitude, 2^-16 ns
  localparam int AVG_W = 53;  // magnitude of a sum of three near offsets
  localparam logic [46:0] SEC_UNITS = 47'd65_536_000_000_000;  // one second in 2^-16 ns
  localparam logic [29:0] NS_PER_SEC_30 = 30'd1_000_000_000;
  localparam logic [15:0] THIRD = 16'd21845;  // 1/3 in 2^-16
  localparam int LOCK_COUNT = 4;  // updates below LOCK_NS that set the lock
  localparam int LOCK_NS = 100;
  localparam int UNLOCK_NS = 1000;
  localparam int SPAN_W = 36;  // residence ns that time the intervals, 68.7 s
  localparam int LOG_W = 6;  // interval octave
  localparam int LOG_MIN = 10;  // shorter intervals count as 1,024 ns
  localparam int LOG_MAX = SPAN_W - 1;  // no interval known

  // Offsets of one Sync handed to the loop
  typedef struct packed {
    logic [NUM_EGRESS-1:0]            mask;  // paths present
    logic [NUM_EGRESS-1:0][OFF_W-1:0] off;
    logic                             far_path;  // a path was 8 s or more away
    logic [SEC_W-1:0]                 far_sec;  // seconds difference of the first far path
    logic [FINE_W-1:0]                far_fine;  // and its sub-second part
    logic [EPOCH_W-1:0]               epoch;
    logic [LOG_W-1:0]                 log;  // octave of the Sync interval in ns
  } servo_job_t;

endpackage

// Types and constants of the duplicate table.
package bnt_dup_pkg;

  import bnt_pkg::*;

  localparam int DUP_HASH_W = 10;  // width of the per-way CRC
  localparam int DUP_KEY_W = MAC_W + SEQ_W;

  // Scrub pacing. Three set visits are owed per age tick, so a pass over
  // 1,024 sets ends within about 345 ticks, well inside half the 1,024-tick
  // age-stamp period.
  localparam int SCRUB_PER_TICK = 3;
  localparam int SCRUB_STEAL = SCRUB_PER_TICK + 1;  // debt at which a request slot is taken
  localparam int SCRUB_DEBT_MAX = 2 * SCRUB_STEAL;
  localparam int SCRUB_DEBT_W = 4;

  localparam int COPY_W = 2;  // copies of one key from one port, saturating at 3
  localparam int LRE_ACC_W = 13;  // counts owed to one LRE counter, at most every entry and then some

  typedef logic [NUM_EGRESS-1:0][COPY_W-1:0] copy_counts_t;  // index 0 A, 1 B, 2 C

  // Class of an entry that left the table, by its copies from all ports
  typedef struct packed {
    logic multi;   // three or more
    logic duplicate;  // two
    logic unique_entry;  // one
  } lre_class_t;

  typedef struct packed {
    logic                 valid;
    logic [MAC_W-1:0]     mac;
    logic [SEQ_W-1:0]     seq;
    dup_bits_t            bits;
    logic [DUP_AGE_W-1:0] stamp;  // age tick at allocation
    copy_counts_t         copies;
  } dup_entry_t;

  localparam int DUP_ENTRY_W = $bits(dup_entry_t);

  typedef enum logic [1:0] {
    TABLE_DRAIN = 2'd0,  // flush requested, requests in flight finish
    TABLE_CLEAR = 2'd1,  // one set of every way read and invalidated per two cycles
    TABLE_RUN   = 2'd2,
    TABLE_COUNT = 2'd3   // counts of the flushed entries still on their way out
  } table_state_e;

endpackage

// Types shared by the foreign master tables, the dataset comparison and the state decision.
package bnt_bmca_pkg;

  import bnt_pkg::*;
  import bnt_ptp_pkg::*;

  localparam int NUM_FM = 4;  // foreign masters per port
  localparam int FM_W = $clog2(NUM_FM);
  localparam int US_CYCLES = 384;  // core cycles per microsecond
  localparam int AGE_CYCLES = 93_750;  // core cycles per age tick of 2^-12 s
  localparam int AGE_TICK_LOG = 12;
  localparam int AGE_W = 24;
  localparam int INTERVAL_W = 24;  // as cfg_t.sync_interval_us
  localparam int LOG_W = 4;  // logMessageInterval of a foreign master, clamped to -8..7
  localparam int WINDOW_LOG = 2;  // FOREIGN_MASTER_TIME_WINDOW of 4 intervals
  localparam logic [7:0] STEPS_LIMIT = 8'd255;  // stepsRemoved at or above is not qualified
  localparam logic [15:0] OWN_PORT_NUMBER = 16'd1;  // portNumber of every own message
  localparam int TIME_FLAGS_W = 6;  // flagField octet 1, bits 0 to 5
  localparam int FLAG_UTC_VALID = 2;  // currentUtcOffsetValid
  localparam int FLAG_PTP_TIMESCALE = 3;

  // Grandmaster fields in the order of the dataset comparison, identity last
  typedef struct packed {
    logic [7:0]            priority1;
    logic [7:0]            clock_class;
    logic [7:0]            clock_accuracy;
    logic [15:0]           variance;
    logic [7:0]            priority2;
    logic [CLOCK_ID_W-1:0] gm_id;
  } gm_vec_t;

  // Foreign master record as compared and as passed down the selection tree
  typedef struct packed {
    logic                    valid;          // qualified
    gm_vec_t                 gm;
    logic [15:0]             steps_removed;
    logic [PORT_ID_W-1:0]    sender;         // sourcePortIdentity of the Announce
    logic                    rx_below;       // own clockIdentity below the sender's
    port_e                   port;           // receiving port
    logic [15:0]             utc_offset;
    logic [7:0]              time_source;
    logic [TIME_FLAGS_W-1:0] time_flags;
  } fm_rec_t;

  // Senders held in one port's table
  typedef logic [NUM_FM-1:0][PORT_ID_W-1:0] fm_senders_t;

  // Result of comparing record A with record B
  typedef struct packed {
    logic a_wins;  // A better, or better by topology
    logic topo;  // the result is by topology
    logic same_sender;
  } fm_cmp_t;

  // Fields of an own Sync that its Follow_Up repeats
  typedef struct packed {
    logic [SEQ_W-1:0]      seq_id;
    logic [7:0]            domain;
    logic [7:0]            log_interval;
    logic [CLOCK_ID_W-1:0] clock_id;
  } sync_fields_t;

  // Dataset sent in own Announce messages
  typedef struct packed {
    announce_t               ann;
    logic [TIME_FLAGS_W-1:0] time_flags;
  } ann_ds_t;

  localparam int BELOW_W = 128;
  localparam int NIBBLES = BELOW_W / 4;

  // Unsigned a < b as a balanced tree of nibble compares. Synthesis keeps a plain wide
  // compare as a ripple chain, far too slow for one cycle at 112 bits.
  function automatic logic below(logic [BELOW_W-1:0] a, logic [BELOW_W-1:0] b);
    logic [NIBBLES-1:0] lt;
    logic [NIBBLES-1:0] eq;
    for (int k = 0; k < NIBBLES; k++) begin
      lt[k] = a[4*k+:4] < b[4*k+:4];
      eq[k] = a[4*k+:4] == b[4*k+:4];
    end
    for (int n = NIBBLES / 2; n >= 1; n = n / 2) begin
      for (int k = 0; k < n; k++) begin
        lt[k] = lt[2*k+1] || (eq[2*k+1] && lt[2*k]);
        eq[k] = eq[2*k+1] && eq[2*k];
      end
    end
    return lt[0];
  endfunction

  function automatic logic [PORT_ID_W-1:0] own_port_id(logic [CLOCK_ID_W-1:0] clock_id);
    return {clock_id, OWN_PORT_NUMBER};
  endfunction

  // Announce body in wire order, PTP bytes 44 to 63
  function automatic logic [BODY_W-1:0] announce_body(announce_t ann);
    return {
      ann.utc_offset,
      8'h00,
      ann.priority1,
      ann.clock_class,
      ann.clock_accuracy,
      ann.variance,
      ann.priority2,
      ann.gm_id,
      ann.steps_removed,
      ann.time_source
    };
  endfunction

endpackage

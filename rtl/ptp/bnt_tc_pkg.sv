// Types shared by the context table, the held Syncs and the Follow_Up requests.
package bnt_tc_pkg;

  import bnt_pkg::*;
  import bnt_ptp_pkg::*;

  localparam int US_CYCLES = 384;  // core cycles per microsecond
  localparam int US_W = $clog2(US_CYCLES);
  localparam int HELD_W = $clog2(NUM_HELD);
  localparam int TIMER_W = 16;  // as cfg_t.fu_timeout_us
  localparam int FU_FIFO_DEPTH = 4;  // Follow_Up requests per egress port
  localparam int EV_PEND_W = 4;  // counter strobes owed per event

  // Key of a held Sync and of a Follow_Up, the ingress port aside
  typedef struct packed {
    logic [7:0]           domain;
    logic [PORT_ID_W-1:0] src_port_id;
    logic [SEQ_W-1:0]     seq_id;
  } sync_key_t;

  // Data parts of the context table and their writers: the ports' fill or end
  // writes, then the fold and the generator take
  localparam int BASE_W = 2 * CF_W;  // base, Follow_Up base
  localparam int ORIGIN_W = $bits(ptp_ts_t) + $bits(sync_key_t);  // origin, Sync key
  localparam int NUM_WR = NUM_EGRESS + 2;
  localparam int WR_FOLD = NUM_EGRESS;
  localparam int WR_GEN = NUM_EGRESS + 1;

  // Entry fields a Follow_Up request needs
  typedef struct packed {
    logic            owned;
    logic            ready;         // no fill or fold of the base pending
    logic            origin_known;  // the frame end has been seen
    logic            bad;           // the frame ended bad
    port_e           in_port;
    logic [3:0]      msg_type;
    sync_key_t       key;
    ptp_ts_t         origin;
    logic [7:0]      log_interval;  // the Sync's logMessageInterval
    logic [CF_W-1:0] fu_base;       // Follow_Up cf less the egress residence counter
  } entry_view_t;

  // Held slot reservation for a two-step Sync
  typedef struct packed {
    ptp_ctx_t  ctx;
    sync_key_t key;
    tstamp_t   ts;  // the Sync's ingress timestamp, for its servo sample
  } rsv_req_t;

  // Matched Follow_Up folded into its Sync's entry
  typedef struct packed {
    ptp_ctx_t        ctx;
    logic [CF_W-1:0] cf;
    ptp_ts_t         origin;
    sync_key_t       key;  // of the held Sync
    tstamp_t         ts;
  } fold_req_t;

  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_WAIT    = 3'd1,  // reserved, neither parked nor matched
    SLOT_PARKED  = 3'd2,  // work item stored, Follow_Up awaited
    SLOT_MATCHED = 3'd3,  // Follow_Up folded, work item awaited
    SLOT_EXPIRED = 3'd4,  // timed out or superseded, work item awaited
    SLOT_RELEASE = 3'd5,  // work item ready to go back
    SLOT_FETCH   = 3'd6   // work item being read out of the register file
  } slot_state_e;

  // Follow_Up request queued per egress port
  typedef struct packed {
    port_e           port;
    sync_key_t       key;
    logic [CF_W-1:0] cf;
    ptp_ts_t         ts;
    logic [7:0]      log_interval;
  } fu_item_t;

  // Round robin over the three ingress ports, starting after the port served last
  function automatic egress_mask_t rr_pick(input egress_mask_t want,
                                           input logic [PORT_W-1:0] last);
    egress_mask_t order[NUM_EGRESS];
    egress_mask_t pick;
    unique case (last)
      2'd0: order = '{3'b010, 3'b100, 3'b001};
      2'd1: order = '{3'b100, 3'b001, 3'b010};
      default: order = '{3'b001, 3'b010, 3'b100};
    endcase
    pick = '0;
    for (int k = NUM_EGRESS - 1; k >= 0; k--) begin
      if ((want & order[k]) != '0) begin
        pick = order[k];
      end
    end
    return pick;
  endfunction

endpackage

// Register-driven configuration, status and event records shared by every unit.
package bnt_cfg_pkg;

  import bnt_pkg::*;
  import bnt_ptp_pkg::*;

  localparam int NUM_MCAST = 4;

  typedef struct packed {
    logic             valid;
    logic [MAC_W-1:0] mac;
  } mcast_entry_t;

  // ---------------------------------------------------------------------------
  // CONFIGURATION (registers to units)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // mode, applied by the forwarding engine through its sequenced transition
    mode_e                   mode;
    logic [NET_ID_W-1:0]     net_id;
    logic                    lan_b;  // this RedBox serves LAN B
    logic                    mode_write;  // one-cycle strobe on a MODE write
    logic [MAC_W-1:0]        own_mac;
    // ports
    logic [NUM_EGRESS-1:0]   port_en;  // A, B, C
    speed_e                  speed_a;
    speed_e                  speed_b;
    // address filter
    logic                    promisc;
    logic                    all_multi;
    mcast_entry_t [NUM_MCAST-1:0] mcast;
    // buffer
    logic [QLIM_W-1:0]       queue_frame_limit;
    logic [QLIM_W-1:0]       port_cell_limit;
    logic [PCP_W-1:0]        default_pcp;
    // duplicate table
    logic [DUP_AGE_W-1:0]    forget_ticks;
    logic [23:0]             tick_cycles;
    // time base
    logic [ADDEND_INT_W-1:0] addend_int;
    logic [ADDEND_FRAC_W-1:0] addend_frac;
    logic                    tb_step;  // strobe, sets time of day to tb_set
    tod_t                    tb_set;
    logic                    tb_slew;  // strobe, starts a slew of tb_slew_ns
    logic signed [31:0]      tb_slew_ns;
    logic [15:0]             tb_slew_rate;  // 2^-16 ns per cycle
    logic                    pps_en;
    logic                    sample_en;
    logic [NS_W-1:0]         pulse_width_ns;
    logic [NS_W-1:0]         sample_period_ns;
    logic [31:0]             sample_period_frac;
    // PHY latencies, 2^-16 ns
    logic [31:0]             rx_lat_a;
    logic [31:0]             tx_lat_a;
    logic [31:0]             rx_lat_b;
    logic [31:0]             tx_lat_b;
    // PTP
    logic [NUM_EGRESS-1:0]   two_step;  // egress step mode of A, B, C
    logic [NUM_RING-1:0]     pdelay_en;  // Pdelay requester of A, B
    logic [7:0]              ptp_domain;  // domainNumber of own Pdelay messages
    logic [CLOCK_ID_W-1:0]   clock_id;  // own clockIdentity
    logic signed [31:0]      asym_a;  // delayAsymmetry of A, 2^-16 ns
    logic signed [31:0]      asym_b;
    logic [15:0]             fu_timeout_us;
    logic [23:0]             pdelay_interval_us;
    logic [23:0]             pdelay_timeout_us;
    logic [3:0]              pdelay_filter;  // filter weight 2^-n
    // BMCA: own dataset and message intervals
    logic [NUM_EGRESS-1:0]   ptp_port_en;  // ports that take part in the BMCA
    logic                    slave_only;
    logic [7:0]              priority1;
    logic [7:0]              priority2;
    logic [7:0]              clock_class;
    logic [7:0]              clock_accuracy;
    logic [15:0]             clock_variance;
    logic [7:0]              time_source;
    logic [15:0]             utc_offset;
    logic [23:0]             sync_interval_us;
    logic [23:0]             announce_interval_us;
    logic [3:0]              announce_timeout;  // announceReceiptTimeout, in intervals
    // servo
    logic                    servo_en;
    logic [31:0]             servo_kp;  // proportional gain per Sync, 2^-32 per unit
    logic [31:0]             servo_ki;  // integral gain per Sync, 2^-32 per unit
    logic [31:0]             step_threshold_ns;
    logic [23:0]             combine_window_us;
    logic [23:0]             holdover_us;  // no sample for this long enters holdover
    // supervision and node table
    logic                    sup_en;
    logic [23:0]             node_tick_cycles;  // core cycles per node tick, 0 stops the tick
    logic [NODE_FORGET_W-1:0] life_check;  // ticks between supervision rounds
    logic [NODE_FORGET_W-1:0] node_forget;  // ticks
    logic [NODE_FORGET_W-1:0] path_forget;  // ticks
    nt_cmd_t                 nt_cmd;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // STATUS (units to registers)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  mode_busy;
    logic                  mode_done;  // strobe at the end of a transition
    mode_e                 mode_active;
    logic [NUM_RING-1:0]   link_up;  // synchronized i_a_link_up, i_b_link_up
    logic                  reboot_hold;  // own sequence numbers held after core reset
    logic [NUM_RING-1:0]   link_delay_valid;
    logic [NUM_RING-1:0][LINK_DELAY_W-1:0] link_delay;  // filtered mean link delay, 2^-16 ns
    bmca_sel_t             bmca;
    logic [NUM_EGRESS-1:0][31:0] path_offset;  // last offset per ingress port, signed ns
    logic                  servo_lock;
    logic                  holdover;
    logic [ADDEND_INT_W-1:0]  addend_int;  // addend in force
    logic [ADDEND_FRAC_W-1:0] addend_frac;
    logic                  nt_busy;  // software access or the reset clear in progress
    nt_result_t            nt_result;
    logic [NODE_COUNT_W-1:0]  node_count;
    logic [PROXY_COUNT_W-1:0] proxy_count;
  } status_t;

  // ---------------------------------------------------------------------------
  // COUNTER EVENTS
  // ---------------------------------------------------------------------------
  // One strobe per counter; each strobe has exactly one driving unit.
  typedef struct packed {
    logic tx_bad;  // copy whose frame ended bad, sent with an inverted FCS and tx_er
    logic tx_tail_drop;  // queue or port limit refused a copy
    logic tx_underrun;
    logic tx_frames;  // copies sent
    logic rx_adm_drop;  // no free cells at admission
    logic rx_own_drop;  // own frame returned from the ring
    logic rx_wrong_lan;
    logic rx_lsdu_err;  // HSR LSDU size mismatch
    logic rx_ts_mismatch;  // SFD pairing mismatch
    logic rx_trunc;
    logic rx_oversize;
    logic rx_runt;
    logic rx_align_err;
    logic rx_err;
    logic rx_fcs_err;
    logic rx_good;
  } port_ev_t;

  localparam int PORT_CNT = $bits(port_ev_t);  // 16 counters per port

  typedef struct packed {
    logic untagged_rx;  // untagged frame on a ring port in an HSR mode
    logic mode_drop;  // frame dropped while a mode transition ran
    logic dup_deliv_discard;  // delivery suppressed as duplicate
    logic dup_fwd_discard;  // forwarding suppressed as duplicate
  } global_ev_t;

  localparam int GLOBAL_CNT = $bits(global_ev_t);

  // LRE counters of IEC 62439-3 that the port counters do not already hold
  typedef struct packed {
    logic multi;  // later copy whose test found a forward bit set
    logic duplicate;  // later copy whose test found no forward bit set
    logic unique_copy;  // first copy, no live entry
    logic errors;  // frame in one of the ordered receive error counters
  } lre_ev_t;

  localparam int LRE_CNT = $bits(lre_ev_t);

  typedef struct packed {
    logic [NUM_RING-1:0] path_lost;  // A, B
    logic                table_full;
    logic                node_removed;
    logic                node_added;
    logic                sup_rx;  // supervision frame taken into the node table
    logic                sup_sent;  // supervision frame taken by the generator
  } node_cnt_ev_t;

  localparam int NODE_CNT = $bits(node_cnt_ev_t);

  typedef struct packed {
    node_cnt_ev_t                node;
    lre_ev_t [NUM_EGRESS-1:0]    lre;  // index 0 A, 1 B, 2 C
    servo_ev_t                   servo;
    bmca_ev_t                    bmca;
    pdelay_ev_t [NUM_RING-1:0]   pdelay;  // index 0 A, 1 B
    tc_ev_t                      tc;
    global_ev_t                  glb;
    port_ev_t [NUM_EGRESS-1:0]   port;  // index 0 A, 1 B, 2 C
  } stat_ev_t;

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  localparam int IRQ_W = 24;
  localparam int IRQ_MODE_DONE = 0;
  localparam int IRQ_LINK_A = 1;
  localparam int IRQ_LINK_B = 2;
  localparam int IRQ_ADM_DROP = 3;
  localparam int IRQ_UNDERRUN = 4;
  localparam int IRQ_TS_MISMATCH = 5;
  localparam int IRQ_RX_ERROR = 6;
  localparam int IRQ_FU_TIMEOUT = 7;
  localparam int IRQ_PDELAY_LOST = 8;
  localparam int IRQ_PTP_DROP = 9;
  localparam int IRQ_GM_CHANGE = 10;
  localparam int IRQ_STATE_CHANGE = 11;
  localparam int IRQ_ANNOUNCE_TIMEOUT = 12;
  localparam int IRQ_HOLDOVER = 13;
  localparam int IRQ_NODE_ADDED = 14;
  localparam int IRQ_NODE_REMOVED = 15;
  localparam int IRQ_PATH_LOST = 16;
  localparam int IRQ_NODE_TABLE_FULL = 17;
  localparam int IRQ_TAIL_DROP = 18;
  localparam int IRQ_TX_BAD = 19;
  localparam int IRQ_MODE_DROP = 20;
  localparam int IRQ_SERVO_STEP = 21;
  localparam int IRQ_WRONG_LAN = 22;
  localparam int IRQ_LSDU_ERR = 23;

endpackage

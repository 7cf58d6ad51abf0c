// Shared types, widths and records of the Bitternut-HSR node.
package bnt_pkg;

  // ---------------------------------------------------------------------------
  // DATA PATH WIDTHS
  // ---------------------------------------------------------------------------
  localparam int WORD_W = 64;
  localparam int WORD_BYTES = 8;
  localparam int NBYTES_W = 4;  // 0..8 valid bytes in a word
  localparam int LEN_W = 12;  // frame length in bytes, FCS excluded
  localparam int MAX_FRAME_BYTES = 2048;  // on the wire, FCS included
  localparam int MIN_FRAME_BYTES = 60;  // FCS excluded
  localparam int FCS_BYTES = 4;
  localparam int MAC_W = 48;
  localparam int SEQ_W = 16;
  localparam int ETYPE_W = 16;
  localparam int PCP_W = 3;
  localparam int FNUM_W = 4;  // receive frame number for SFD pairing
  localparam int NET_ID_W = 3;  // NetId of the HSR path and of NET_ID
  localparam int LAN_ID_W = 4;
  localparam int HSR_PATH_W = NET_ID_W + 1;  // path field of the HSR tag: NetId and LanId
  localparam int PTP_MSG_W = 4;  // PTP messageType
  localparam int IN_SEC_W = 16;  // low seconds of the ingress time of day

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  localparam int NUM_RING = 2;
  localparam int NUM_EGRESS = 3;  // A, B, C
  localparam int NUM_INGRESS = 4;  // A, B, C, local generator
  localparam int PORT_W = 2;

  typedef enum logic [PORT_W-1:0] {
    PORT_A     = 2'd0,
    PORT_B     = 2'd1,
    PORT_C     = 2'd2,
    PORT_LOCAL = 2'd3
  } port_e;

  typedef logic [NUM_EGRESS-1:0] egress_mask_t;  // bit 0 A, bit 1 B, bit 2 C

  typedef enum logic [1:0] {
    SPEED_1000 = 2'd0,
    SPEED_100  = 2'd1,
    SPEED_10   = 2'd2
  } speed_e;

  typedef enum logic [1:0] {
    MODE_DANH    = 2'd0,
    MODE_DANP    = 2'd1,
    MODE_HSR_SAN = 2'd2,
    MODE_HSR_PRP = 2'd3
  } mode_e;

  // ---------------------------------------------------------------------------
  // ENCODINGS
  // ---------------------------------------------------------------------------
  localparam logic [ETYPE_W-1:0] ETYPE_VLAN = 16'h8100;
  localparam logic [ETYPE_W-1:0] ETYPE_HSR = 16'h892F;
  localparam logic [ETYPE_W-1:0] ETYPE_PRP_SUP = 16'h88FB;  // supervision and RCT suffix
  localparam logic [ETYPE_W-1:0] ETYPE_PTP = 16'h88F7;
  localparam int HSR_TAG_BYTES = 6;
  localparam int RCT_BYTES = 6;
  localparam int VLAN_TAG_BYTES = 4;
  localparam logic [LAN_ID_W-1:0] LAN_ID_A = 4'hA;
  localparam logic [LAN_ID_W-1:0] LAN_ID_B = 4'hB;

  // PTP messageType values
  localparam logic [PTP_MSG_W-1:0] PTP_SYNC = 4'h0;
  localparam logic [PTP_MSG_W-1:0] PTP_DELAY_REQ = 4'h1;
  localparam logic [PTP_MSG_W-1:0] PTP_PDELAY_REQ = 4'h2;
  localparam logic [PTP_MSG_W-1:0] PTP_PDELAY_RESP = 4'h3;
  localparam logic [PTP_MSG_W-1:0] PTP_FOLLOW_UP = 4'h8;
  localparam logic [PTP_MSG_W-1:0] PTP_DELAY_RESP = 4'h9;
  localparam logic [PTP_MSG_W-1:0] PTP_PDELAY_RESP_FU = 4'hA;
  localparam logic [PTP_MSG_W-1:0] PTP_ANNOUNCE = 4'hB;

  typedef enum logic [3:0] {
    CLASS_PLAIN      = 4'd0,  // any frame not listed below
    CLASS_SUPERVISION = 4'd1,  // EtherType 0x88FB to 01-15-4E-00-01-xx
    CLASS_LINK_LOCAL = 4'd2,  // DA 01-80-C2-00-00-00 to -0F, not PTP
    CLASS_PTP_EVENT  = 4'd3,  // Sync, Delay_Req
    CLASS_PTP_GENERAL = 4'd4,  // Follow_Up, Delay_Resp, Announce, others
    CLASS_PDELAY     = 4'd5,  // Pdelay_Req, Pdelay_Resp, Pdelay_Resp_Follow_Up
    CLASS_RUNT       = 4'd6   // ended before the header was complete
  } frame_class_e;

  // ---------------------------------------------------------------------------
  // TIME
  // ---------------------------------------------------------------------------
  // Residence counter and correctionField share one unit, 2^-16 ns.
  localparam int RTIME_W = 64;
  localparam int SEC_W = 48;
  localparam int NS_W = 30;
  localparam int SUBNS_W = 16;
  localparam int EPOCH_W = 4;
  localparam int ADDEND_FRAC_W = 32;
  localparam int ADDEND_INT_W = 4;
  localparam logic [31:0] NS_PER_SEC = 32'd1_000_000_000;
  // Nominal core period 2.604166 ns in 2^-16 ns, used for fixed delay compensation
  localparam logic [31:0] CORE_PERIOD_CF = 32'd170_667;
  // Slew part of one time of day increment, signed, in 2^-16 ns
  localparam int SLEW_INC_W = 18;

  typedef logic [RTIME_W-1:0] rtime_t;

  typedef struct packed {
    logic [SEC_W-1:0]   sec;
    logic [NS_W-1:0]    ns;
    logic [SUBNS_W-1:0] subns;
  } tod_t;

  typedef struct packed {
    rtime_t             rtime;  // residence counter, never stepped
    tod_t               tod;  // time of day
    logic [EPOCH_W-1:0] epoch;  // incremented by every step and slew start
  } tstamp_t;

  // ---------------------------------------------------------------------------
  // RECEIVE WORD STREAM
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic fcs_err;
    logic rx_err;  // rx_er while rx_dv
    logic align_err;  // odd nibble count at MII speeds
    logic runt;  // under 64 bytes on the wire, or under 60 on the interlink
    logic oversize;  // over 2,048 bytes on the wire
    logic trunc;  // cut by reset, link loss or interlink abort
    logic lsdu_err;  // HSR tag LSDU size differs from the frame length
  } rx_status_t;

  // Byte n of the frame sits in data[8n+7:8n] of word n/8. The FCS is never in the stream.
  typedef struct packed {
    logic [WORD_W-1:0]   data;
    logic                sof;
    logic                eof;
    logic [NBYTES_W-1:0] nbytes;  // 8 except on an eof word, which may hold 0 to 8
    logic [FNUM_W-1:0]   fnum;  // on the sof word
    rx_status_t          status;  // on the eof word
  } rx_word_t;

  localparam int RX_WORD_W = $bits(rx_word_t);

  // ---------------------------------------------------------------------------
  // PARSER RECORDS
  // ---------------------------------------------------------------------------
  // PTP context table, one entry per event message in flight
  localparam int PTP_CTX_ENTRIES = 32;
  localparam int PTP_CTX_W = 5;

  typedef logic [PTP_CTX_W-1:0] ptp_ctx_t;

  // PTP timestamp as carried in a message body
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [31:0]      ns;
  } ptp_ts_t;

  typedef struct packed {
    logic [PTP_MSG_W-1:0] msg_type;
    logic [7:0]      domain;
    logic [15:0]     flags;
    logic [63:0]     cf;
    logic [79:0]     src_port_id;  // clockIdentity and portNumber
    logic [15:0]     seq_id;
    logic [5:0]      hdr_offset;  // byte offset of the PTP header in the stored frame
  } ptp_fields_t;

  // PTP message body, issued with the end record of a PTP frame. Fields that lie past
  // the frame end read 0.
  typedef struct packed {
    logic [7:0]  log_interval;  // PTP byte 33: logMessageInterval
    ptp_ts_t     ts;  // PTP bytes 34 to 43: the message's timestamp
    logic [79:0] req_port_id;  // PTP bytes 44 to 53: requestingPortIdentity
    logic [79:0] ext;  // PTP bytes 54 to 63: the rest of an Announce
  } ptp_body_t;

  // Header record, issued once per frame at the decision word.
  typedef struct packed {
    port_e                 port;
    logic [MAC_W-1:0]      da;
    logic [MAC_W-1:0]      sa;
    logic                  vlan;
    logic [PCP_W-1:0]      pcp;
    logic                  hsr;  // HSR tag present
    logic [HSR_PATH_W-1:0] hsr_path;
    logic [11:0]           hsr_lsdu;
    logic [SEQ_W-1:0]      hsr_seq;
    logic [ETYPE_W-1:0]    etype;  // encapsulated EtherType
    frame_class_e          cls;
    logic                  two_step;  // PTP flagField twoStepFlag
    logic [PTP_MSG_W-1:0]  ptp_msg;  // PTP messageType
    tstamp_t               ts;  // ingress timestamp
    logic                  ts_valid;  // pairing matched
    logic                  ctx_valid;  // local frames: context taken by the generator
    ptp_ctx_t              ctx;
    egress_mask_t          egress;  // local frames: egress set asked for
  } hdr_rec_t;

  // End record, issued once per frame after its eof word.
  typedef struct packed {
    port_e            port;
    logic [LEN_W-1:0] len;  // bytes, FCS excluded
    rx_status_t       status;
    logic             hsr_lsdu_ok;  // LSDU size of the HSR tag matches
    logic             rct;  // valid RCT: suffix and LSDU size match
    logic [SEQ_W-1:0] rct_seq;
    logic [LAN_ID_W-1:0] rct_lan;
  } eof_rec_t;

  // ---------------------------------------------------------------------------
  // BUFFER AND QUEUES
  // ---------------------------------------------------------------------------
  localparam int BUF_WORDS = 8192;
  localparam int BUF_ADDR_W = 13;
  localparam int CELL_BYTES = 128;
  localparam int CELL_WORDS = 16;
  localparam int NUM_CELLS = 512;
  localparam int CELL_W = 9;
  localparam int FRAME_RSV_CELLS = 16;  // one maximum frame
  localparam int NUM_PRIO = 8;
  localparam int PRIO_W = 3;
  localparam int QLIM_W = 10;

  typedef logic [CELL_W-1:0] handle_t;  // frame handle is its head cell

  typedef enum logic [1:0] {
    TAG_KEEP   = 2'd0,
    TAG_INSERT = 2'd1,
    TAG_REMOVE = 2'd2
  } tag_op_e;

  typedef enum logic [1:0] {
    RCT_KEEP   = 2'd0,
    RCT_APPEND = 2'd1,
    RCT_REMOVE = 2'd2
  } rct_op_e;

  // Edit command carried by every queued copy.
  typedef struct packed {
    tag_op_e          tag_op;
    logic [HSR_PATH_W-1:0] tag_path;
    logic [SEQ_W-1:0] seq;  // for an inserted tag or an appended RCT
    rct_op_e          rct_op;
    logic [LAN_ID_W-1:0] rct_lan;
    logic             vlan;  // tag sits after the VLAN tag
  } edit_t;

  // Descriptor of one queued copy.
  typedef struct packed {
    handle_t          handle;
    port_e            in_port;
    frame_class_e     cls;
    logic             cut;  // cut-through
    logic [LEN_W-1:0] len;  // stored length, valid for store-and-forward copies
    edit_t            edit;
    logic [IN_SEC_W-1:0] in_sec;  // ingress time of day, low seconds
    logic [NS_W-1:0]  in_ns;
    logic             ctx_valid;  // PTP event message with a context entry
    ptp_ctx_t         ctx;
  } tx_desc_t;

  // Enqueue request from the forwarding engine.
  typedef struct packed {
    port_e             port;  // egress
    logic [PRIO_W-1:0] prio;
    logic              transit;  // ring to ring, ahead of local copies
    tx_desc_t          desc;
  } enq_req_t;

  // Word stream from a buffer reader to a transmit path.
  typedef struct packed {
    logic [WORD_W-1:0]   data;
    logic                sof;
    logic                eof;
    logic [NBYTES_W-1:0] nbytes;
    logic                bad;  // on eof: frame ended bad or was cut, FCS must go out bad
  } tx_word_t;

  // Word stream from a transmit path to a transmit MAC or the interlink sender.
  typedef tx_word_t mac_word_t;

  // ---------------------------------------------------------------------------
  // DUPLICATE DISCARD
  // ---------------------------------------------------------------------------
  localparam int DUP_WAYS = 4;
  localparam int DUP_SETS = 1024;
  localparam int DUP_SET_W = 10;
  localparam int DUP_AGE_W = 10;
  localparam int DUP_TAG_W = 4;

  typedef struct packed {
    logic deliv;
    logic fwd_b;
    logic fwd_a;
  } dup_bits_t;

  typedef enum logic {
    DUP_OP_SET   = 1'b0,  // test and set the mask
    DUP_OP_CLEAR = 1'b1   // test and clear the mask
  } dup_op_e;

  typedef struct packed {
    logic [MAC_W-1:0]     mac;
    logic [SEQ_W-1:0]     seq;
    dup_bits_t            mask;
    dup_op_e              op;
    logic                 count;  // add one to the copy count of in_port
    port_e                in_port;
    logic [DUP_TAG_W-1:0] tag;
  } dup_req_t;

  typedef struct packed {
    logic [DUP_TAG_W-1:0] tag;
    logic                 hit;  // a live entry held the key
    dup_bits_t            old_bits;  // zero on a miss
  } dup_rsp_t;

  // ---------------------------------------------------------------------------
  // INTERLINK SIDEBAND
  // ---------------------------------------------------------------------------
  localparam int S_TUSER_W = 2;
  localparam int M_TUSER_W = 56;
  localparam int TUSER_ABORT = 0;  // last beat: frame is bad
  localparam int TUSER_SOF = 1;  // first beat of a frame

  typedef struct packed {
    logic [1:0]      rsvd;
    logic [IN_SEC_W-1:0] in_sec;
    logic [NS_W-1:0] in_ns;
    frame_class_e    cls;
    port_e           in_port;
    logic            sof;
    logic            abort;
  } m_tuser_t;

  // ---------------------------------------------------------------------------
  // SUPERVISION AND NODE TABLE
  // ---------------------------------------------------------------------------
  localparam int NODE_WAYS = 4;
  localparam int NODE_SETS = 64;
  localparam int NODE_SET_W = 6;
  localparam int NODE_INDEX_W = 8;  // 4 * set + way
  localparam int NODE_COUNT_W = 9;  // 0 to 256 entries
  localparam int NODE_TICK_W = 17;  // last-seen stamps and ages, in node ticks
  localparam int NODE_FORGET_W = 16;
  localparam int PROXY_ENTRIES = 64;
  localparam int PROXY_INDEX_W = 6;
  localparam int PROXY_COUNT_W = 7;

  typedef enum logic [1:0] {
    NODE_DANH   = 2'd0,
    NODE_DANP   = 2'd1,
    NODE_VDAN   = 2'd2,
    NODE_REDBOX = 2'd3
  } node_type_e;

  // Frame from A or B that the node table takes, issued by the forwarding engine at the
  // frame's end decision.
  typedef struct packed {
    logic [MAC_W-1:0] sa;
    logic             prp;  // valid RCT of the port's LAN, else HSR tag
    logic             sup;  // class SUPERVISION
  } nt_note_t;

  // Node table update from one ring port
  typedef struct packed {
    logic [MAC_W-1:0] mac;
    node_type_e       node_type;
    logic             sup;  // from a supervision frame: its type replaces the entry's
  } nt_learn_t;

  // Software access to the node table
  typedef struct packed {
    logic                    read_index;  // strobe: read entry index
    logic                    read_mac;  // strobe: look up mac
    logic [NODE_INDEX_W-1:0] index;
    logic [MAC_W-1:0]        mac;
  } nt_cmd_t;

  typedef struct packed {
    logic                    found;  // entry valid or key present
    logic [NODE_INDEX_W-1:0] index;
    node_type_e              node_type;
    logic [NUM_RING-1:0]     alive;  // A, B: path within PATH_FORGET at the last scan
    logic [NUM_RING-1:0]     seen;  // A, B: path has had a frame since the entry was made
    logic [MAC_W-1:0]        mac;
    logic [NUM_RING-1:0][31:0] count;  // frames per path
    logic [NUM_RING-1:0][NODE_TICK_W-1:0] age;  // ticks since the last frame per path
  } nt_result_t;

  typedef struct packed {
    logic [NUM_RING-1:0] path_lost;  // A, B
    logic                full;  // new node dropped, its set was full
    logic                removed;  // node forgotten
    logic                added;
  } node_ev_t;

endpackage

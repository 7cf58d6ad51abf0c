// Local types and widths of the buffer and queue manager.
package bnt_bqm_pkg;

  import bnt_pkg::*;

  // ---------------------------------------------------------------------------
  // TDM FRAME
  // ---------------------------------------------------------------------------
  localparam int SLOT_W = 3;
  localparam int NUM_SLOTS = 8;

  typedef logic [NUM_SLOTS-1:0] slot_mask_t;  // one bit per slot, one-hot

  typedef enum logic [SLOT_W-1:0] {
    SLOT_WR_A     = 3'd0,
    SLOT_WR_B     = 3'd1,
    SLOT_WR_C     = 3'd2,
    SLOT_WR_LOCAL = 3'd3,
    SLOT_RD_A     = 3'd4,
    SLOT_RD_B     = 3'd5,
    SLOT_RD_C     = 3'd6,
    SLOT_LINK     = 3'd7
  } slot_e;

  localparam int READ_SLOT_BASE = 4;

  // ---------------------------------------------------------------------------
  // FRAMES AND CELLS
  // ---------------------------------------------------------------------------
  localparam int CELL_IDX_W = 4;  // word within a cell
  localparam int FRAME_WORDS = FRAME_RSV_CELLS * CELL_WORDS;
  localparam int WCOUNT_W = 9;  // 0 to FRAME_WORDS
  localparam int NCELL_W = 5;  // 0 to FRAME_RSV_CELLS
  localparam int FREE_W = 10;  // 0 to NUM_CELLS
  localparam int REF_W = 3;  // writer plus one copy per egress port

  // Frame record written at the eof word, read by readers and by the free process.
  typedef struct packed {
    logic [LEN_W-1:0]   len;
    logic               bad;
    handle_t            tail;
    logic [NCELL_W-1:0] ncells;
  } frame_info_t;

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  // Per egress port: index {prio, transit} for the priority queues, then the local and
  // the transit half of the PTP queue, then the supervision queue of a ring port.
  localparam int PTP_QUEUE = 2 * NUM_PRIO;
  localparam int SUP_QUEUE = PTP_QUEUE + 2;
  localparam int NUM_QUEUES = PTP_QUEUE + 3;
  localparam int QUEUE_W = PRIO_W + 2;
  localparam int RSV_DEPTH = 8;
  localparam int RSV_PTR_W = 3;
  localparam int RSV_MAX_OPEN = 4;
  localparam int STALL_W = 14;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // Part of PORT_CELL_LIMIT that store-and-forward copies of priorities 0 to 6 never
  // take, so that lower priorities alone cannot fill a port against priority 7.
  localparam int PRIO7_RESERVE_CELLS = FRAME_RSV_CELLS;

  // Fixed share of the PTP queue of each port, outside QUEUE_FRAME_LIMIT and PORT_CELL_LIMIT.
  localparam int PTP_QUEUE_FRAMES = 32;
  localparam int PTP_SHARE_CELLS = 32;

  // Store-and-forward PTP copies with a context entry that one egress port may hold, so
  // that a port that stops sending cannot keep the whole context table.
  localparam int PTP_CTX_COPIES = 8;
  localparam int CTX_COPY_W = 4;  // 0 to PTP_CTX_COPIES

  // Supervision share of a ring port: copies of one cell each
  localparam int SUP_SHARE_COPIES = 2;
  localparam int SUP_SHARE_BYTES = CELL_BYTES - 1;

  // BUFFER SPLIT
  // The writers' reservations and the shares are set aside, frames in flight get an
  // allowance, and the rest is what other frames can keep.
  localparam int WRITER_CELLS = NUM_INGRESS * FRAME_RSV_CELLS;
  localparam int SHARE_CELLS = NUM_EGRESS * PTP_SHARE_CELLS + NUM_RING * SUP_SHARE_COPIES;
  localparam int FLIGHT_CELLS = 124;
  localparam int KEEP_CELLS = NUM_CELLS - WRITER_CELLS - SHARE_CELLS - FLIGHT_CELLS;  // 224
  localparam int KEEP_LOW_CELLS = KEEP_CELLS - PRIO7_RESERVE_CELLS;

  typedef enum logic [1:0] {
    ENTRY_RESERVED  = 2'd0,
    ENTRY_COMMITTED = 2'd1,
    ENTRY_CANCELLED = 2'd2
  } entry_state_e;

  typedef struct packed {
    entry_state_e state;
    enq_req_t     req;
  } rsv_entry_t;

  typedef enum logic [1:0] {
    FREE_IDLE,
    FREE_INFO,
    FREE_CAPTURE,
    FREE_SPLICE
  } free_state_e;

  typedef enum logic {
    RD_IDLE,
    RD_RUN
  } rd_state_e;

  // Free cells that no open frame has reserved, with the admission flags.
  typedef struct packed {
    logic [FREE_W-1:0] count;
    logic              frame;  // room for a frame without a spare
    logic              spare;  // room for a frame that holds a spare
    logic              any;
  } slack_t;

  function automatic slack_t slack_of(input logic [FREE_W-1:0] count);
    slack_t slack;
    slack.count = count;
    slack.frame = count >= FREE_W'(FRAME_RSV_CELLS);
    slack.spare = count >= FREE_W'(FRAME_RSV_CELLS - 1);
    slack.any   = count != '0;
    return slack;
  endfunction

  function automatic logic is_ptp(input frame_class_e cls);
    return cls inside {CLASS_PTP_EVENT, CLASS_PTP_GENERAL, CLASS_PDELAY};
  endfunction

  // Copy admitted by the supervision share and queued in the supervision queue
  function automatic logic is_sup_copy(input frame_class_e cls, input port_e in_port,
                                       input port_e port);
    return (cls == CLASS_SUPERVISION) && (in_port == PORT_LOCAL) && (port != PORT_C);
  endfunction

  // Supervision frame of the node itself, whose copies pace the supervision rounds
  function automatic logic is_own_sup(input frame_class_e cls, input port_e in_port);
    return (cls == CLASS_SUPERVISION) && (in_port == PORT_LOCAL);
  endfunction

  function automatic logic [QUEUE_W-1:0] queue_of(input frame_class_e cls, input logic sup,
                                                   input logic [PRIO_W-1:0] prio,
                                                   input logic transit);
    if (is_ptp(cls)) begin
      return QUEUE_W'(PTP_QUEUE) | QUEUE_W'(transit);
    end else if (sup) begin
      return QUEUE_W'(SUP_QUEUE);
    end
    return {1'b0, prio, transit};
  endfunction

  // Copy counted against PTP_CTX_COPIES of its port
  function automatic logic is_ctx_copy(input frame_class_e cls, input logic ctx_valid,
                                       input logic cut);
    return is_ptp(cls) && ctx_valid && !cut;
  endfunction

  function automatic logic is_ptp_queue(input logic [QUEUE_W-1:0] queue);
    return (queue == QUEUE_W'(PTP_QUEUE)) || (queue == QUEUE_W'(PTP_QUEUE + 1));
  endfunction

  // Cells charged to the port limit by a store-and-forward copy.
  function automatic logic [NCELL_W-1:0] cells_of_len(input logic [LEN_W-1:0] len);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, len} + (LEN_W + 1)'(CELL_BYTES - 1);
    return NCELL_W'(rounded >> $clog2(CELL_BYTES));
  endfunction

  // Cells a kept frame or a share charge counts: the stored length over 128, plus one.
  // This covers the empty end word of a frame whose length is a multiple of 8 bytes.
  function automatic logic [NCELL_W-1:0] frame_cells(input logic [LEN_W-1:0] len);
    return NCELL_W'(len >> $clog2(CELL_BYTES)) + NCELL_W'(1);
  endfunction

  // Writer stall time, about four word times of the ingress speed.
  function automatic logic [STALL_W-1:0] stall_cycles(input speed_e speed);
    case (speed)
      SPEED_100: return STALL_W'(1_000);
      SPEED_10:  return STALL_W'(10_000);
      default:   return STALL_W'(100);
    endcase
  endfunction

endpackage

`timescale 1ps / 1ps
// Unit testbench of the transmit path with its PTP patch, on a ring MAC and on the interlink.
module tb_tx_path;

  import bnt_pkg::*;
  import bnt_ptp_pkg::*;

  localparam int CORE_HALF_PS = 1302;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int IDLE_LIMIT = 200_000;  // cycles without an output frame
  localparam int NUM_PATHS = 2;  // 0 ring A, 1 interlink C
  localparam int RING = 0;
  localparam int LINK = 1;
  localparam longint NS_PER_SEC_L = 64'd1_000_000_000;
  localparam longint TOD_START_NS = 64'd999_000_000;  // crosses a second early in the run
  localparam longint TOD_START_SEC = 64'd7;
  localparam real RING_TOLERANCE_NS = 1.7;
  localparam int LATE_BYTES = 60;  // late part of a cut-through copy, up to its last FCS byte

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  int     frames;
  bit     two_step;
  bit     toggle_enable;
  bit     short_disable;
  bit     pulse_disable;
  bit     tx_reset;
  bit     cut_reset;
  bit     cut_disable;
  bit     mii;
  int     tx_half_ps;

  initial begin
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 300;
    two_step      = $test$plusargs("TWO_STEP");
    toggle_enable = $test$plusargs("TOGGLE");
    short_disable = $test$plusargs("SHORT_DISABLE");
    pulse_disable = $test$plusargs("PULSE_DISABLE");
    cut_reset     = $test$plusargs("CUT_RESET");
    cut_disable   = $test$plusargs("CUT_DISABLE");
    tx_reset      = $test$plusargs("TX_RESET") || cut_reset;
    mii           = $test$plusargs("MII");
    tx_half_ps    = mii ? 20000 : 4000;
  end

  // ---------------------------------------------------------------------------
  // CLOCKS AND TIME BASE
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   tx_clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   tx_rst_n = 1'b0;
  longint cycle = 0;
  tstamp_t now;

  initial forever #(CORE_HALF_PS) clk = ~clk;
  initial begin
    #1;
    forever #(tx_half_ps) tx_clk = ~tx_clk;
  end

  function automatic longint rtime_at(longint t_ps);
    return (t_ps * 65536) / 1000;
  endfunction

  function automatic tstamp_t stamp_at(longint t_ps);
    tstamp_t stamp;
    longint  ns;
    ns              = TOD_START_NS + t_ps / 1000;
    stamp.rtime     = rtime_at(t_ps);
    stamp.tod.sec   = SEC_W'(TOD_START_SEC + ns / NS_PER_SEC_L);
    stamp.tod.ns    = NS_W'(ns % NS_PER_SEC_L);
    stamp.tod.subns = SUBNS_W'(((t_ps % 1000) * 65536) / 1000);
    stamp.epoch     = '0;
    return stamp;
  endfunction

  // A time base value stands for the core edge that starts its cycle.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= stamp_at($time);
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: run hung at cycle %0d", cycle);
  end

  initial begin
    now = stamp_at(0);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    repeat (4) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // MODEL RECORDS
  // ---------------------------------------------------------------------------
  class frame_c;
    int           id;
    byte unsigned data[];  // as stored in the buffer
    byte unsigned expect_data[];  // after the edit, before the patch
    bit           dont_care[];  // inserted tag bytes
    tx_desc_t     desc;
    bit           bad;
    int           stored_offset;
    int           out_offset;
    logic [3:0]   msg_type;
    ptp_patch_t   patch;
    int           ready_delay;
  endclass

  // A cut-through copy from its first word at the MAC to its verdict
  class cut_copy_c;
    int          id;
    int          len;
    logic [47:0] sa;
    logic [15:0] seq;
    longint      first_cycle;  // first word taken by the MAC
    longint      last_cycle = -1;
    longint      end_cycle = -1;
    longint      tail_cycle = -1;
    longint      wire_cycle = -1;  // preamble start, known once its id is on the wire
    bit          end_bad;
    bit          end_open;
    bit          tail_bad;
    bit          left_good;  // whole on the wire with a good FCS and no tx_er
    bit          dropped_first;  // the MAC was closed at its first word
    bit          behind_open;  // an older copy still owed its tail report then
  endclass

  frame_c sent[NUM_PATHS][$];  // in the order given to the path
  bit     cut_next = 1'b0;  // build the next ring frame as a cut-through copy
  ptp_ctx_t dropped_ctx[NUM_PATHS][$];  // context copies that never reached the wire
  egress_report_t reports[NUM_PATHS][$];
  int report_ids[NUM_PATHS][$];  // frame of each report
  int checked[NUM_PATHS];
  int dropped[NUM_PATHS];
  int reported[NUM_PATHS];
  int errors = 0;
  bit driven = 1'b0;
  real ring_err_min = 1.0e9;
  real ring_err_max = -1.0e9;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // FRAME BUILDER
  // ---------------------------------------------------------------------------
  function automatic frame_c build(int path, int id);
    frame_c    frame = new();
    bit        cut = (path == RING) && (cut_next || $urandom_range(0, 2) == 0);
    bit        vlan = $urandom_range(0, 3) == 0;
    bit        has_tag = (path == RING) && (cut || $urandom_range(0, 1) == 1);
    bit        ctx_valid = $urandom_range(0, 9) < 7;
    int        etype_at;
    int        len;
    tag_op_e   tag_op;
    int        tag_at;
    byte unsigned body[$];
    logic [3:0] msg_list[4] = '{PTP_SYNC, PTP_DELAY_REQ, PTP_PDELAY_RESP, PTP_SYNC};
    patch_op_e op;

    if (path == RING) cut_next = 1'b0;
    frame.id  = id;
    etype_at  = 12 + (vlan ? 4 : 0) + (has_tag ? 6 : 0);
    frame.stored_offset = etype_at + 2;
    len       = frame.stored_offset + 44 + $urandom_range(6, 80);
    frame.data = new[len];
    foreach (frame.data[index]) frame.data[index] = 8'($urandom);
    frame.data[0] = 8'h01;
    frame.data[6] = 8'h02;
    frame.data[7] = 8'(path);
    {frame.data[8], frame.data[9], frame.data[10], frame.data[11]} = 32'(id);
    if (vlan) {frame.data[12], frame.data[13]} = ETYPE_VLAN;
    if (has_tag) begin
      {frame.data[etype_at-6], frame.data[etype_at-5]} = ETYPE_HSR;
    end
    {frame.data[etype_at], frame.data[etype_at+1]} = ETYPE_PTP;
    frame.msg_type = msg_list[$urandom_range(0, 3)];
    frame.data[frame.stored_offset] = {4'h0, frame.msg_type};
    // a two-step Sync with an entry is never cut through
    if (two_step && ctx_valid && frame.msg_type == PTP_SYNC) cut = 1'b0;

    // edit: the ring inserts or removes the tag, the interlink and cut-through copies send as stored
    tag_at = vlan ? 16 : 12;
    tag_op = TAG_KEEP;
    if (path == RING && !cut) begin
      if (has_tag && $urandom_range(0, 1)) tag_op = TAG_REMOVE;
      if (!has_tag && $urandom_range(0, 1)) tag_op = TAG_INSERT;
    end
    frame.out_offset = frame.stored_offset + (tag_op == TAG_INSERT ? 6 : 0) -
        (tag_op == TAG_REMOVE ? 6 : 0);
    body = {};
    for (int index = 0; index < len; index++) body.push_back(frame.data[index]);
    if (tag_op == TAG_INSERT) begin
      for (int index = 0; index < 6; index++) body.insert(tag_at, 8'h00);
    end
    if (tag_op == TAG_REMOVE) begin
      for (int index = 0; index < 6; index++) body.delete(tag_at);
    end
    frame.expect_data = new[body.size()];
    frame.dont_care = new[body.size()];
    foreach (body[index]) begin
      frame.expect_data[index] = body[index];
      frame.dont_care[index] = (tag_op == TAG_INSERT) && (index >= tag_at) && (index < tag_at + 6);
    end

    frame.desc             = '0;
    frame.desc.in_port     = PORT_B;
    frame.desc.cls         = CLASS_PTP_EVENT;
    frame.desc.cut         = cut;
    frame.desc.len         = LEN_W'(len);
    frame.desc.edit.tag_op = tag_op;
    frame.desc.edit.tag_path = 4'h1;
    frame.desc.edit.seq    = 16'(id);
    frame.desc.edit.vlan   = vlan;
    frame.desc.in_sec      = 16'($urandom);
    frame.desc.in_ns       = NS_W'($urandom_range(0, 999_999_999));
    frame.desc.ctx_valid   = ctx_valid;
    frame.desc.ctx         = ptp_ctx_t'(id);
    frame.bad              = (path == RING) && ($urandom_range(0, 9) == 0);

    op = patch_op_e'($urandom_range(0, 3));
    frame.patch.op         = op;
    frame.patch.ready      = 1'b1;
    frame.patch.msg_type   = frame.msg_type;
    frame.patch.hdr_offset = 6'(frame.stored_offset);
    frame.patch.base       = {$urandom, $urandom};
    frame.patch.origin     = '{sec: {16'($urandom), $urandom}, ns: $urandom_range(0, 999_999_999)};
    // A ring word on MII takes ten times as long, so the delay is scaled with it. Else the
    // entry is nearly always ready before word 2 reaches the patch.
    frame.ready_delay      = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 40);
    if (path == RING && mii) frame.ready_delay *= 10;
    return frame;
  endfunction

  // ---------------------------------------------------------------------------
  // DEVICES
  // ---------------------------------------------------------------------------
  tx_word_t       in_word        [NUM_PATHS];
  logic           in_valid       [NUM_PATHS];
  logic           in_ready       [NUM_PATHS];
  tx_desc_t       in_desc        [NUM_PATHS];
  mac_word_t      mac_word       [NUM_PATHS];
  logic           mac_valid      [NUM_PATHS];
  logic           mac_ready      [NUM_PATHS];
  logic           mac_word_cut   [NUM_PATHS];
  logic           mac_cut_done   [NUM_PATHS];
  logic           mac_cut_bad    [NUM_PATHS];
  m_tuser_t       tuser          [NUM_PATHS];
  logic           start          [NUM_PATHS];
  logic           skip           [NUM_PATHS];
  logic           open           [NUM_PATHS];
  logic           active         [NUM_PATHS];
  ptp_ctx_t       patch_ctx      [NUM_PATHS];
  ptp_patch_t     patch          [NUM_PATHS];
  logic           report_valid   [NUM_PATHS];
  egress_report_t report         [NUM_PATHS];
  logic           report_owed    [NUM_PATHS];
  logic [PTP_CTX_ENTRIES-1:0] ctx_hold [NUM_PATHS];
  logic [PTP_CTX_ENTRIES-1:0] ctx_lost [NUM_PATHS];
  int             in_id          [NUM_PATHS];  // frame of in_word
  logic           ring_enable = 1'b1;
  logic           pulse_low = 1'b0;
  logic           cut_low = 1'b0;
  logic           port_enable;
  logic           ring_flush;
  logic           ring_frame;
  logic           ring_tail_drop;
  logic           ring_bad;
  logic     [7:0] txd;
  logic           tx_en;
  logic           tx_er;
  logic    [31:0] tdata;
  logic     [3:0] tkeep;
  logic           tvalid;
  logic           tready;
  logic           tlast;
  logic [M_TUSER_W-1:0] m_tuser;

  for (genvar path = 0; path < NUM_PATHS; path++) begin : g_path
    /* verilator lint_off UNUSEDSIGNAL */
    logic            cut_end;
    logic            cut_end_bad;
    logic            cut_end_open;
    logic            cut_tail;
    logic            cut_tail_bad;
    logic     [47:0] cut_end_sa;
    logic     [15:0] cut_end_seq;
    logic            tx_frame;
    logic            tx_bad;
    logic            busy;
    /* verilator lint_on UNUSEDSIGNAL */

    bnt_tx_path #(
        .PORT(path == RING ? PORT_A : PORT_C)
    ) u_path (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_word        (in_word[path]),
        .i_word_valid  (in_valid[path]),
        .o_word_ready  (in_ready[path]),
        .i_desc        (in_desc[path]),
        .o_word        (mac_word[path]),
        .o_word_cut    (mac_word_cut[path]),
        .o_word_valid  (mac_valid[path]),
        .i_word_ready  (mac_ready[path]),
        .o_tuser       (tuser[path]),
        .i_start       (start[path]),
        .i_start_skip  (skip[path]),
        .i_mac_open    (open[path]),
        .i_mac_active  (active[path]),
        .i_mac_cut_done(mac_cut_done[path]),
        .i_mac_cut_bad (mac_cut_bad[path]),
        .i_speed       (path == RING && mii ? SPEED_100 : SPEED_1000),
        .i_tx_latency  (32'd0),
        .i_now         (now),
        .i_two_step    (two_step),
        .o_patch_ctx   (patch_ctx[path]),
        .i_patch       (patch[path]),
        .o_report_valid(report_valid[path]),
        .o_report      (report[path]),
        .o_report_owed (report_owed[path]),
        .o_ctx_hold    (ctx_hold[path]),
        .o_ctx_lost    (ctx_lost[path]),
        .o_cut_end     (cut_end),
        .o_cut_end_bad (cut_end_bad),
        .o_cut_end_open(cut_end_open),
        .o_cut_tail    (cut_tail),
        .o_cut_tail_bad(cut_tail_bad),
        .o_cut_end_sa  (cut_end_sa),
        .o_cut_end_seq (cut_end_seq),
        .o_tx_frame    (tx_frame),
        .o_tx_bad      (tx_bad),
        .o_busy        (busy)
    );
  end

  // The ring driver stands in for the buffer reader, which holds a copy from the cycle it
  // takes it off the queue to its last word, so the MAC's flush lasts until then. Copies
  // taken and ended are counted apart, because the end of one copy and the take of the
  // next can fall in one time step, and Verilator was seen to keep the first of two
  // nonblocking writes to one flag there.
  int   ring_taken_off = 0;
  int   ring_ended = 0;
  logic ring_busy;

  assign ring_busy = g_path[RING].busy || in_valid[RING] || (ring_taken_off != ring_ended);

  // The writer here never stalls a frame for longer than the transmit FIFO holds, so the
  // MAC must never run dry, with or without port disables.
  logic underrun;
  int   underruns = 0;

  always @(posedge clk) if (rst_n && underrun) underruns++;

  bnt_tx_mac u_mac (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_word      (mac_word[RING]),
      .i_word_cut  (mac_word_cut[RING]),
      .i_word_valid(mac_valid[RING]),
      .o_word_ready(mac_ready[RING]),
      .i_enable    (port_enable),
      .i_speed     (mii ? SPEED_100 : SPEED_1000),
      .o_start     (start[RING]),
      .o_skip      (skip[RING]),
      .o_open      (open[RING]),
      .o_underrun  (underrun),
      .o_bad       (ring_bad),
      .o_frame     (ring_frame),
      .o_tail_drop (ring_tail_drop),
      .i_drop_busy (1'b0),
      .o_cut_done  (mac_cut_done[RING]),
      .o_cut_bad   (mac_cut_bad[RING]),
      .o_active    (active[RING]),
      .i_path_busy (ring_busy),
      .o_flush     (ring_flush),
      .i_tx_clk    (tx_clk),
      .i_tx_rst_n  (tx_rst_n),
      .o_txd       (txd),
      .o_tx_en     (tx_en),
      .o_tx_er     (tx_er)
  );

  bnt_axis_tx u_axis (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_word      (mac_word[LINK]),
      .i_word_valid(mac_valid[LINK]),
      .o_word_ready(mac_ready[LINK]),
      .i_tuser     (tuser[LINK]),
      .o_tdata     (tdata),
      .o_tkeep     (tkeep),
      .o_tvalid    (tvalid),
      .i_tready    (tready),
      .o_tlast     (tlast),
      .o_tuser     (m_tuser),
      .o_start     (start[LINK])
  );

  assign mac_cut_done[LINK] = 1'b0;
  assign mac_cut_bad[LINK]  = 1'b0;
  assign skip[LINK]   = 1'b0;
  assign open[LINK]   = 1'b1;
  assign active[LINK] = 1'b1;

  // ---------------------------------------------------------------------------
  // TRANSPARENT CLOCK STAND-IN
  // ---------------------------------------------------------------------------
  // Entries by context; ready rises a random delay after the copy's sof reached the path.
  ptp_patch_t entry      [NUM_PATHS][PTP_CTX_ENTRIES];
  longint     ready_at   [NUM_PATHS][PTP_CTX_ENTRIES];

  for (genvar path = 0; path < NUM_PATHS; path++) begin : g_tc
    always @(posedge clk) begin
      patch[path] <= entry[path][patch_ctx[path]];
      patch[path].ready <= entry[path][patch_ctx[path]].ready && (cycle >= ready_at[path][patch_ctx[path]]);
      if (rst_n && report_valid[path]) begin
        reports[path].push_back(report[path]);
        reported[path]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  // In a flush the ring driver does what the buffer's reader does: a copy taken off the
  // queue is dropped there, and the copy being read ends with an empty bad eof word in
  // place of its next word. The reader reads the descriptor, frame information and link
  // before the first word, up to three slots of eight cycles, so that word can be the
  // empty one. Only one copy is dropped per flush, so that a long reset at 100 Mb/s does
  // not empty the run.
  event   ring_dequeued;
  longint ring_first_word_at = 0;  // cycle the header reads of the copy end
  bit     ring_emptied[int];  // first word made empty by the flush
  int     ring_short_at[int];  // word made empty by the flush, by frame
  frame_c cut_frames[int];  // ring frames built as cut-through copies
  int     dequeue_drops = 0;
  int     flush_ends = 0;

  task automatic drive(int path);
    for (int id = 0; id < frames; id++) begin
      frame_c frame = build(path, id);
      int     words = (frame.data.size() + 7) / 8;
      if (frame.desc.cut) cut_frames[id] = frame;
      // a context is reused only after its copy has left
      wait (!report_owed[path] || patch_ctx[path] != frame.desc.ctx);
      entry[path][frame.desc.ctx] = frame.patch;
      ready_at[path][frame.desc.ctx] = 64'h7FFF_FFFF_FFFF_FFFF;
      sent[path].push_back(frame);
      if (path == RING) begin
        if (ring_flush) begin
          dequeue_drops++;
          wait (!ring_flush);
          continue;
        end
        ring_taken_off <= ring_taken_off + 1;
        ring_first_word_at = cycle + $urandom_range(0, 24);
        -> ring_dequeued;
        while (cycle < ring_first_word_at) @(posedge clk);
      end
      for (int index = 0; index < words; index++) begin
        tx_word_t word = '0;
        bit       flushed;
        for (int lane = 0; lane < 8; lane++) begin
          if (index * 8 + lane < frame.data.size()) begin
            word.data[8*lane+:8] = frame.data[index*8+lane];
          end
        end
        word.sof    = index == 0;
        word.eof    = index == words - 1;
        word.nbytes = word.eof ? NBYTES_W'(frame.data.size() - index * 8) : NBYTES_W'(8);
        word.bad    = word.eof && frame.bad;
        while ($urandom_range(0, 3) == 0) @(posedge clk);
        flushed = (path == RING) && ring_flush;
        if (flushed) begin
          word     = '0;
          word.sof = index == 0;
          word.eof = 1'b1;
          word.bad = 1'b1;
          if (index == 0) ring_emptied[id] = 1'b1;
          ring_short_at[id] = index;
          flush_ends++;
        end
        in_word[path]  <= word;
        in_desc[path]  <= frame.desc;
        in_id[path]    <= id;
        in_valid[path] <= 1'b1;
        @(posedge clk);
        while (!in_ready[path]) @(posedge clk);
        if (index == 0) ready_at[path][frame.desc.ctx] = cycle + frame.ready_delay;
        in_valid[path] <= 1'b0;
        if (path == RING && word.eof) ring_ended <= ring_ended + 1;
        if (flushed) break;
      end
      // Some gaps let the ring path drain, so that a copy meets an entry that is not ready
      if ($urandom_range(0, 7) == 0) begin
        repeat ($urandom_range(1, 300) * ((path == RING && mii) ? 10 : 1)) @(posedge clk);
      end
    end
  endtask

  initial begin
    foreach (in_valid[path]) begin
      in_valid[path] = 1'b0;
      in_word[path]  = '0;
      in_desc[path]  = '0;
      in_id[path]    = 0;
    end
    foreach (entry[path, ctx]) begin
      entry[path][ctx] = '0;
      ready_at[path][ctx] = 0;
    end
    wait (rst_n);
    wait (active[RING]);
    repeat (50) @(posedge clk);
    fork
      drive(RING);
      drive(LINK);
    join
    driven = 1'b1;
  end

  // Port enable drops now and then, so frames are dropped before and after their start.
  initial begin
    wait (rst_n);
    if (toggle_enable) begin
      automatic bit aimed = 1'b0;
      forever begin
        aimed = !aimed;
        repeat ($urandom_range(2000, 20000) * (mii ? 10 : 1)) @(posedge clk);
        // Every other drop comes just after a copy that owes its report entered the MAC,
        // mostly behind the frame on the wire, and lasts until that copy ends. Random
        // drops alone rarely make the MAC drop an owed copy before its start.
        if (aimed) @(posedge report_owed[RING]);
        ring_enable <= 1'b0;
        if (aimed) @(negedge report_owed[RING]);
        repeat ($urandom_range(1, 2000)) @(posedge clk);
        ring_enable <= 1'b1;
      end
    end
  end

  // With +SHORT_DISABLE the enable drops for the one core cycle in which the MAC takes a
  // word in mid-frame, between two transmit clock edges. The transmit clock side never
  // sees such a drop, so the core side alone must close the frame it cuts.
  bit      ring_open_taken = 1'b0;  // first word of a frame taken, not its last
  bit      short_low = 1'b0;
  realtime tx_rise = 0;
  longint  last_short = 0;
  int      short_disables = 0;

  always @(posedge tx_clk) tx_rise = $realtime;

  always @(posedge clk) if (mac_valid[RING] && mac_ready[RING]) ring_open_taken <= !mac_word[RING].eof;

  always @(negedge clk) begin
    if (short_low) begin
      ring_enable = 1'b1;
      short_low   = 1'b0;
    end else if (short_disable && ring_enable && ring_open_taken && mac_valid[RING]
                 && mac_ready[RING] && !mac_word[RING].sof && cycle - last_short > 3000
                 && $realtime - tx_rise < 2 * tx_half_ps - 4 * CORE_HALF_PS) begin
      ring_enable = 1'b0;
      short_low   = 1'b1;
      last_short  = cycle;
      short_disables++;
    end
  end

  // With +PULSE_DISABLE the enable also drops for one core cycle at random times, whether
  // or not the MAC takes a word in it. Most of these fall while the patch holds a word.
  int pulse_disables = 0;

  assign port_enable = ring_enable && !pulse_low && !cut_low;

  initial begin
    wait (rst_n);
    if (pulse_disable) begin
      forever begin
        repeat ($urandom_range(500, 5000) * (mii ? 5 : 1)) @(posedge clk);
        @(negedge clk);
        pulse_low = 1'b1;
        pulse_disables++;
        @(negedge clk);
        pulse_low = 1'b0;
      end
    end
  end

  // With +TX_RESET the transmit clock domain is reset now and then, for 1 to 20 edges,
  // which takes the MAC's crossings down under a copy that still owes its report and cuts
  // a frame on the wire. Every other reset comes within a few transmit cycles of the start
  // of a copy that owes its report, so that the crossing sometimes goes down in the cycle
  // of the report. The others take four moments in turn:
  //   - at random
  //   - just after the MAC takes the first word of a copy
  //   - as a long copy that the edit stage rewrites enters the path, so that its words
  //     are still in the edit stage when the crossing is back
  //   - shortly before the reader stand-in gives the first word of a copy, so that the
  //     flush makes it empty and it reaches the MAC about when the crossing is back
  // The last three hold the reset for exactly one edge or two, in turn. +CUT_RESET implies
  // +TX_RESET and aims every other one of the resets near a start at a cut-through copy on
  // the wire instead, from LATE_BYTES byte times before its last FCS byte to 4 byte times
  // after it. Half of these fall in the last 2 byte times or after.
  int tx_resets = 0;
  int cut_resets = 0;
  int wire_cut_len = 0;  // of the cut-through copy whose id just showed on the wire
  event cut_on_wire;
  int reset_edges = 0;  // length of the last reset
  int first_word_resets[3];  // by length
  int path_resets[3];
  int dequeue_resets[3];

  initial begin
    wait (active[RING]);
    if (tx_reset) begin
      for (int turn = 0;; turn++) begin
        automatic int edges = $urandom_range(1, 20);
        automatic int short_edges = (turn / 8) % 2 + 1;
        automatic int aim = (turn % 2) ? 0 : (turn / 2) % 4 + 1;
        if (cut_reset && turn % 4 == 1) aim = 5;
        repeat ($urandom_range(500, 5000) * (mii ? 10 : 1)) @(posedge clk);
        case (aim)
          0: begin
            do @(posedge tx_en); while (!report_owed[RING]);
            repeat ($urandom_range(0, 3)) @(posedge tx_clk);
            @(posedge tx_clk);
          end
          2: begin
            do @(posedge clk); while (!(mac_valid[RING] && mac_ready[RING] && mac_word[RING].sof));
            edges = short_edges;
            first_word_resets[edges]++;
          end
          3: begin
            do @(posedge clk);
            while (!(in_valid[RING] && in_ready[RING] && in_word[RING].sof
                     && in_desc[RING].len >= 128 && in_desc[RING].edit.tag_op != TAG_KEEP));
            edges = short_edges;
            path_resets[edges]++;
          end
          4: begin
            automatic int lead = 9 + 3 * short_edges + $urandom_range(0, 7);
            do @(ring_dequeued); while (ring_first_word_at - cycle < lead);
            while (cycle < ring_first_word_at - lead) @(posedge clk);
            edges = short_edges;
            dequeue_resets[edges]++;
          end
          5: begin
            automatic int left = $urandom_range(0, 1) == 1 ? $urandom_range(0, LATE_BYTES + 4) - 4
                                                      : $urandom_range(0, 6) - 4;
            automatic int wait_bytes;
            @(cut_on_wire);
            wait_bytes = wire_cut_len + 4 - 12 - left;
            repeat ((wait_bytes > 0 ? wait_bytes : 0) * (mii ? 2 : 1)) @(posedge tx_clk);
            cut_resets++;
          end
          default: @(posedge tx_clk);
        endcase
        tx_rst_n <= 1'b0;
        tx_resets++;
        reset_edges = edges;
        repeat (edges) @(posedge tx_clk);
        tx_rst_n <= 1'b1;
      end
    end
  end

  always @(posedge clk) tready <= $urandom_range(0, 3) != 0;

  // ---------------------------------------------------------------------------
  // FRAME COUNTS
  // ---------------------------------------------------------------------------
  // Every ring copy given to the path counts once, in TX_FRAMES or TX_TAIL_DROP, and one
  // whose first word the MAC takes in a flush never leaves.
  bit ring_flushed[int];
  int ring_taken = 0;  // first words the MAC took
  int flush_taken = 0;
  int flush_taken_up = 0;  // with the crossing up again
  int emptied_taken_up = 0;
  int frame_count = 0;
  int tail_drop_count = 0;
  int bad_count = 0;
  int wire_whole = 0;  // frames on the wire not cut by a reset
  int wire_reset_cut = 0;
  int wire_er = 0;  // frames on the wire with tx_er
  int busy_returns[3];  // crossing up with a copy in the edit stage, by reset length
  bit count_ahead = 1'b0;
  bit ring_active_last = 1'b0;

  function automatic void take_ring_copy(int id);
    ring_taken++;
    if (ring_flush) begin
      ring_flushed[id] = 1'b1;
      flush_taken++;
      if (active[RING]) flush_taken_up++;
    end
    if (ring_emptied.exists(id) && active[RING]) begin
      emptied_taken_up++;
      if (open[RING]) begin
        fail($sformatf("ring frame %0d: first word emptied by the flush taken by the open MAC", id));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      frame_count     += ring_frame;
      tail_drop_count += ring_tail_drop;
      bad_count       += ring_bad;
      if (!count_ahead && frame_count + tail_drop_count > ring_taken) begin
        count_ahead = 1'b1;
        fail($sformatf("ring: %0d copies counted, only %0d first words taken",
                       frame_count + tail_drop_count, ring_taken));
      end
      if (active[RING] && !ring_active_last && reset_edges <= 2 && g_path[RING].busy) begin
        busy_returns[reset_edges]++;
      end
      ring_active_last = active[RING];
    end
  end

  // ---------------------------------------------------------------------------
  // CUT-THROUGH ENDS
  // ---------------------------------------------------------------------------
  // Every cut-through copy whose first word reaches the MAC gets one end report and, when
  // that is open, one tail report, both in the order of the copies. The verdicts are held
  // against the wire at the end of the run, because a good verdict can reach the core a
  // few cycles before the monitor sees tx_en fall.
  localparam int END_LATENCY = 2;  // cycles from the last word out to its end report
  localparam int NUM_PHASES = 5;

  typedef enum int {
    PHASE_FIRST,  // the MAC takes the first word
    PHASE_ENTER,  // words enter the MAC
    PHASE_OPEN,  // end reported, more than LATE_BYTES before the last FCS byte
    PHASE_LATE,  // the last LATE_BYTES byte times up to the last FCS byte
    PHASE_AFTER  // after the last FCS byte, before the verdict
  } phase_e;

  typedef struct {
    longint first;
    longint last;
  } span_t;

  cut_copy_c cut_log[$];  // in the order of their first words at the MAC
  cut_copy_c cut_by_id[int];
  cut_copy_c cut_passing;  // first word at the MAC, last word not yet
  cut_copy_c wait_end[$];
  cut_copy_c wait_tail[$];
  int        ring_out_ids[$];  // ring copies between the path input and output
  bit        ring_out_cut = 1'b0;
  span_t     disable_spans[$];
  span_t     reset_spans[$];
  longint    disabled_from = 0;
  longint    reset_from = 0;
  bit        disabled_last = 1'b0;
  bit        reset_last = 1'b0;
  int        cut_good = 0;
  int        cut_closed = 0;
  int        cut_bad_end = 0;  // bad last word, tail still owed
  int        cut_bad_tail = 0;
  int        disable_phases[NUM_PHASES];
  int        reset_phases[NUM_PHASES];
  int        drops_behind = 0;  // first word dropped while an older copy owed its tail
  int        overtakes = 0;  // and the next copy written before that tail
  longint    longest_tail = 0;

  function automatic string cut_text(cut_copy_c copy);
    return $sformatf("first word at %0d, last at %0d, end at %0d bad %0d open %0d, tail at %0d bad %0d, wire start %0d",
                     copy.first_cycle, copy.last_cycle, copy.end_cycle, copy.end_bad, copy.end_open,
                     copy.tail_cycle, copy.tail_bad, copy.wire_cycle);
  endfunction

  function automatic void cut_first_word(int id);
    frame_c    frame = cut_frames[id];
    cut_copy_c copy = new();
    int        seq_at = frame.desc.edit.vlan ? 20 : 16;
    copy.id          = id;
    copy.len         = frame.data.size();
    copy.sa          = {frame.data[6], frame.data[7], frame.data[8], frame.data[9], frame.data[10],
                        frame.data[11]};
    copy.seq         = {frame.data[seq_at], frame.data[seq_at+1]};
    copy.first_cycle = cycle;
    copy.dropped_first = !open[RING];
    copy.behind_open = wait_tail.size() > 0;
    cut_log.push_back(copy);
    cut_by_id[id] = copy;
    cut_passing = copy;
  endfunction

  // The key is checked only when the flush left words 0 to 2 of the copy as built.
  function automatic void cut_end_report(bit bad, bit open, logic [47:0] sa, logic [15:0] seq);
    cut_copy_c copy;
    if (wait_end.size() == 0) begin
      fail($sformatf("ring: cut-through end report at cycle %0d with no copy owing one", cycle));
      return;
    end
    copy = wait_end.pop_front();
    copy.end_cycle = cycle;
    copy.end_bad   = bad;
    copy.end_open  = open;
    if (!open && !bad) begin
      fail($sformatf("ring cut-through frame %0d: closed end report not bad at cycle %0d", copy.id,
                     cycle));
    end
    if ((!ring_short_at.exists(copy.id) || ring_short_at[copy.id] >= 3)
        && (sa != copy.sa || seq != copy.seq)) begin
      fail($sformatf("ring cut-through frame %0d: end report key %012x %04x, want %012x %04x",
                     copy.id, sa, seq, copy.sa, copy.seq));
    end
    if (open) wait_tail.push_back(copy);
  endfunction

  function automatic void cut_tail_report(bit bad);
    cut_copy_c copy;
    if (wait_tail.size() == 0) begin
      fail($sformatf("ring: cut-through tail report at cycle %0d with no open end report", cycle));
      return;
    end
    copy = wait_tail.pop_front();
    copy.tail_cycle = cycle;
    copy.tail_bad   = bad;
    if (cycle - copy.end_cycle > longest_tail) longest_tail = cycle - copy.end_cycle;
  endfunction

  // Called by the wire monitor for every ring frame with an SFD and an FCS.
  function automatic void cut_wire(byte unsigned payload[$], bit bad_fcs, bit er, longint start);
    int id;
    if (payload.size() < 12) return;
    id = int'({payload[8], payload[9], payload[10], payload[11]});
    if (!cut_by_id.exists(id)) return;
    cut_by_id[id].wire_cycle = start;
    cut_by_id[id].left_good  = !bad_fcs && !er && payload.size() == cut_by_id[id].len;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // tails before ends, so a tail in the cycle of its own end fails
      if (g_path[RING].cut_tail) cut_tail_report(g_path[RING].cut_tail_bad);
      if (g_path[RING].cut_end) begin
        cut_end_report(g_path[RING].cut_end_bad, g_path[RING].cut_end_open, g_path[RING].cut_end_sa,
                       g_path[RING].cut_end_seq);
      end
      while (wait_end.size() > 0 && cycle - wait_end[0].last_cycle > END_LATENCY) begin
        automatic cut_copy_c late = wait_end.pop_front();
        fail($sformatf("ring cut-through frame %0d: no end report %0d cycles after its last word",
                       late.id, END_LATENCY));
      end

      // path output
      if (mac_valid[RING] && mac_ready[RING]) begin
        if (mac_word[RING].sof) begin
          if (ring_out_ids.size() == 0) begin
            fail("ring: first word out with no copy in the path");
          end else begin
            automatic int id = ring_out_ids.pop_front();
            ring_out_cut = cut_frames.exists(id);
            cut_passing  = null;
            if (ring_out_cut) cut_first_word(id);
          end
        end
        if (mac_word_cut[RING] !== ring_out_cut) begin
          fail($sformatf("ring: word at cycle %0d marked cut-through %0b, want %0b", cycle,
                         mac_word_cut[RING], ring_out_cut));
        end
        if (mac_word[RING].eof && cut_passing != null) begin
          cut_passing.last_cycle = cycle;
          wait_end.push_back(cut_passing);
          cut_passing = null;
        end
      end

      // path input
      if (in_valid[RING] && in_ready[RING] && in_word[RING].sof) ring_out_ids.push_back(in_id[RING]);

      if (g_path[LINK].cut_end || g_path[LINK].cut_tail || (mac_valid[LINK] && mac_word_cut[LINK])) begin
        fail("interlink: cut-through mark or report");
      end

      // disable and transmit reset spans
      if (!port_enable && !disabled_last) disabled_from = cycle;
      if (port_enable && disabled_last) disable_spans.push_back('{disabled_from, cycle - 1});
      disabled_last = !port_enable;
      if (!tx_rst_n && !reset_last) reset_from = cycle;
      if (tx_rst_n && reset_last) reset_spans.push_back('{reset_from, cycle - 1});
      reset_last = !tx_rst_n;
    end
  end

  // With +CUT_DISABLE the enable drops at two kinds of instants in turn. One is the core
  // cycle in which the MAC takes the first word of a cut-through copy while an older one
  // still owes its tail report. It is placed between transmit clock edges, so the older
  // copy runs on and the next copy can enter behind it. The other is a random point of a
  // cut-through copy, from its first word at the MAC to past its last FCS byte, for 1 to 3
  // cycles or up to 100 byte times. The ring frame built after the first kind is cut-through
  // too.
  bit cut_aim_first = 1'b0;
  int cut_first_disables = 0;
  int cut_disables = 0;

  always @(negedge clk) begin
    if (cut_aim_first && port_enable && mac_valid[RING] && mac_ready[RING] && mac_word[RING].sof
        && mac_word_cut[RING] && wait_tail.size() > 0
        && $realtime - tx_rise < 2 * tx_half_ps - 4 * CORE_HALF_PS) begin
      cut_aim_first = 1'b0;
      cut_next = 1'b1;
      cut_first_disables++;
      cut_low = 1'b1;
      @(negedge clk);
      cut_low = 1'b0;
    end
  end

  initial begin
    wait (rst_n);
    if (cut_disable) begin
      for (int turn = 0;; turn++) begin
        repeat ($urandom_range(500, 5000) * (mii ? 10 : 1)) @(posedge clk);
        if (turn % 2 == 0) begin
          cut_aim_first = 1'b1;
          wait (!cut_aim_first);
        end else begin
          automatic real byte_cycles = (mii ? 80000.0 : 8000.0) / (2.0 * CORE_HALF_PS);
          automatic int  life;
          do @(posedge clk);
          while (!(mac_valid[RING] && mac_ready[RING] && mac_word[RING].sof && mac_word_cut[RING]));
          @(negedge clk);
          life = int'(real'(cut_log[$].len + 8 + 4 + 64) * byte_cycles);
          repeat ($urandom_range(0, life)) @(negedge clk);
          cut_low = 1'b1;
          cut_disables++;
          repeat ($urandom_range(0, 1) == 1 ? $urandom_range(1, 3) : $urandom_range(4, int'(100.0 * byte_cycles)))
            @(negedge clk);
          cut_low = 1'b0;
        end
      end
    end
  end

  // Where the first span that meets the copy between its first word and its verdict hits it.
  function automatic int cut_phase(cut_copy_c copy, span_t spans[$]);
    real    byte_cycles = (mii ? 80000.0 : 8000.0) / (2.0 * CORE_HALF_PS);
    longint verdict = copy.end_open ? copy.tail_cycle : copy.end_cycle;
    foreach (spans[index]) begin
      longint at;
      real    last_fcs;
      if (spans[index].last < copy.first_cycle || spans[index].first > verdict) continue;
      at = spans[index].first > copy.first_cycle ? spans[index].first : copy.first_cycle;
      if (at == copy.first_cycle) return PHASE_FIRST;
      if (copy.wire_cycle >= 0) begin
        last_fcs = real'(copy.wire_cycle) + real'(8 + copy.len + 3) * byte_cycles;
        if (real'(at) > last_fcs) return PHASE_AFTER;
        if (real'(at) >= last_fcs - LATE_BYTES * byte_cycles) return PHASE_LATE;
      end
      return at <= copy.last_cycle ? PHASE_ENTER : PHASE_OPEN;
    end
    return -1;
  endfunction

  // A copy left good when it was whole on the wire with a good FCS and no tx_er, and only
  // then may its verdict be good. A closed end is the verdict, else the tail report is.
  function automatic void judge_cut_copies();
    if (disabled_last) disable_spans.push_back('{disabled_from, cycle});
    if (reset_last) reset_spans.push_back('{reset_from, cycle});
    if (cut_passing != null) fail($sformatf("ring cut-through frame %0d: last word never left", cut_passing.id));
    foreach (wait_tail[index]) begin
      fail($sformatf("ring cut-through frame %0d: end report still open at the end (%s)", wait_tail[index].id,
                     cut_text(wait_tail[index])));
    end
    foreach (cut_log[index]) begin
      automatic cut_copy_c copy = cut_log[index];
      automatic bit        good;
      automatic int        phase;
      if (copy.end_cycle < 0 || (copy.end_open && copy.tail_cycle < 0)) begin
        if (copy.end_cycle < 0) fail($sformatf("ring cut-through frame %0d: no end report", copy.id));
        continue;
      end
      good = !copy.end_bad && !(copy.end_open && copy.tail_bad);
      if (copy.end_open && copy.tail_bad == copy.left_good) begin
        fail($sformatf("ring cut-through frame %0d: tail report bad %0d, but it %s the wire good (%s)",
                       copy.id, copy.tail_bad, copy.left_good ? "left" : "never left", cut_text(copy)));
      end else if (good != copy.left_good) begin
        fail($sformatf("ring cut-through frame %0d: verdict good %0d, but it %s the wire good (%s)",
                       copy.id, good, copy.left_good ? "left" : "never left", cut_text(copy)));
      end
      if (good) cut_good++;
      else if (!copy.end_open) cut_closed++;
      else if (copy.end_bad) cut_bad_end++;
      else cut_bad_tail++;
      if (copy.dropped_first && copy.behind_open) begin
        drops_behind++;
        if (index > 0 && index + 1 < cut_log.size() && cut_log[index-1].end_open
            && !cut_log[index+1].dropped_first
            && cut_log[index+1].first_cycle < cut_log[index-1].tail_cycle) begin
          overtakes++;
        end
      end
      phase = cut_phase(copy, disable_spans);
      if (phase >= 0) disable_phases[phase]++;
      phase = cut_phase(copy, reset_spans);
      if (phase >= 0) reset_phases[phase]++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKERS
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] crc32(byte unsigned data[$]);
    logic [31:0] crc = '1;
    foreach (data[index]) begin
      crc ^= 32'(data[index]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic longint unsigned get_be(byte unsigned data[$], int at, int count);
    longint unsigned value = 0;
    for (int index = 0; index < count; index++) value = (value << 8) | data[at+index];
    return value;
  endfunction

  // Compares one frame with its model, given the egress report when it carries a context.
  function automatic void check_frame(int path, byte unsigned got[$], egress_report_t rep,
                                      bit have_report, frame_c frame, bit cut, bit reset_cut);
    byte unsigned want[$];
    bit           mask[$];
    int           p = frame.out_offset;
    bit           sync_two_step = two_step && frame.msg_type == PTP_SYNC;
    bit           let_go;
    bit           two_step_wrong;
    longint unsigned cf_in;
    longint unsigned cf_out;

    foreach (frame.expect_data[index]) begin
      want.push_back(frame.expect_data[index]);
      mask.push_back(frame.dont_care[index]);
    end
    cf_in = get_be(want, p + PTP_OFF_CF, 8);
    if (frame.desc.ctx_valid) begin
      // A transmit reset can take the crossing down before the copy's start event is back.
      if (!have_report) begin
        if (!reset_cut) begin
          fail($sformatf("path %0d frame %0d: context copy sent without a report", path, frame.id));
        end
        return;
      end
      // A copy cut by a disable before its flagField word left was let go unpatched. It
      // reports two_step only if it had read its entry before the disable, which the wire
      // does not show.
      let_go = cut && got.size() <= p + PTP_OFF_FLAGS;
      two_step_wrong = let_go ? rep.two_step && !sync_two_step : rep.two_step != sync_two_step;
      if (rep.ctx != frame.desc.ctx || two_step_wrong) begin
        fail($sformatf("path %0d frame %0d: report ctx %0d two_step %0d, want %0d %0d", path,
                       frame.id, rep.ctx, rep.two_step, frame.desc.ctx, sync_two_step));
      end
      if (sync_two_step) begin
        want[p+PTP_OFF_FLAGS] |= 8'h02;
        if (frame.patch.op == PATCH_ORIGIN) begin
          for (int index = 0; index < 6; index++) want[p+34+index] = rep.ts.tod.sec[8*(5-index)+:8];
          for (int index = 0; index < 4; index++) want[p+40+index] = 8'(32'(rep.ts.tod.ns) >> (8 * (3 - index)));
        end
      end else begin
        cf_out = cf_in;
        case (frame.patch.op)
          PATCH_CF: cf_out = frame.patch.base + rep.ts.rtime;
          PATCH_FOLD: begin
            cf_out = frame.patch.base + rep.ts.rtime;
            want[p+PTP_OFF_FLAGS] &= 8'hFD;
            for (int index = 0; index < 6; index++) want[p+34+index] = frame.patch.origin.sec[8*(5-index)+:8];
            for (int index = 0; index < 4; index++) want[p+40+index] = frame.patch.origin.ns[8*(3-index)+:8];
          end
          PATCH_ORIGIN: begin
            cf_out = 64'(rep.ts.tod.subns);
            for (int index = 0; index < 6; index++) want[p+34+index] = rep.ts.tod.sec[8*(5-index)+:8];
            for (int index = 0; index < 4; index++) want[p+40+index] = 8'(32'(rep.ts.tod.ns) >> (8 * (3 - index)));
          end
          default: ;
        endcase
        for (int index = 0; index < 8; index++) want[p+PTP_OFF_CF+index] = 8'(cf_out >> (8 * (7 - index)));
      end
    end
    if (!cut && got.size() != want.size()) begin
      fail($sformatf("path %0d frame %0d: %0d bytes, want %0d", path, frame.id, got.size(), want.size()));
      return;
    end
    foreach (got[index]) begin
      if (index < want.size() && !mask[index] && got[index] != want[index]) begin
        fail($sformatf("path %0d frame %0d byte %0d: %02x, want %02x (ptp header at %0d, op %s)",
                       path, frame.id, index, got[index], want[index], p, frame.patch.op.name()));
        return;
      end
    end
  endfunction

  // Frames are named by the id in their SA, so frames the MAC dropped are skipped.
  function automatic frame_c match(int path, int id);
    int waiting[$] = sent[path].find_first_index(x) with (x.id == id);
    if (waiting.size() == 0) begin
      fail($sformatf("path %0d: frame %0d was never sent", path, id));
      return null;
    end
    while (sent[path].size() > 0 && sent[path][0].id != id) begin
      frame_c gone = sent[path].pop_front();
      if (path == LINK) fail($sformatf("interlink frame %0d missing", gone.id));
      if (gone.desc.ctx_valid) dropped_ctx[path].push_back(gone.desc.ctx);
      dropped[path]++;
    end
    if (sent[path].size() == 0) begin
      fail($sformatf("path %0d: frame %0d was never sent", path, id));
      return null;
    end
    return sent[path].pop_front();
  endfunction

  function automatic void finish_frame(int path, byte unsigned got[$], real out_ps, bit bad_fcs,
                                       bit cut, bit reset_cut);
    frame_c         frame;
    egress_report_t rep = '0;
    bit             have_report = 1'b0;
    int             id;
    if (got.size() < 12) begin
      if (!cut) fail($sformatf("path %0d: frame of %0d bytes", path, got.size()));
      return;
    end
    id = int'(get_be(got, 8, 4));
    if (path == RING && ring_flushed.exists(id)) begin
      fail($sformatf("ring frame %0d: on the wire, its first word taken in a flush", id));
    end
    frame = match(path, id);
    if (frame == null) return;
    // A copy cut in its preamble has its report but never shows on the wire. Reports are
    // matched by frame, because a long flush drops enough copies for a context to return.
    while (reports[path].size() > 0 && frame.desc.ctx_valid) begin
      int found[$];
      rep = reports[path].pop_front();
      if (report_ids[path].pop_front() == frame.id) begin
        have_report = 1'b1;
        break;
      end
      found = dropped_ctx[path].find_first_index(x) with (x == rep.ctx);
      if (found.size() == 0) begin
        fail($sformatf("path %0d: report of context %0d matches no copy", path, rep.ctx));
      end else begin
        dropped_ctx[path].delete(found[0]);
      end
    end
    check_frame(path, got, rep, have_report, frame, cut, reset_cut);
    if (path == RING && !cut && bad_fcs != frame.bad) begin
      fail($sformatf("ring frame %0d: FCS bad %0d, want %0d", id, bad_fcs, frame.bad));
    end
    if (have_report) begin
      real err_ns = (real'(rep.ts.rtime) - out_ps * 65.536) / 65536.0;
      if (path == LINK && rep.ts.rtime != rtime_at(longint'(out_ps))) begin
        fail($sformatf("interlink frame %0d: egress %0d, presented at %0d", id, rep.ts.rtime,
                       rtime_at(longint'(out_ps))));
      end
      if (path == RING) begin
        if (err_ns < ring_err_min) ring_err_min = err_ns;
        if (err_ns > ring_err_max) ring_err_max = err_ns;
        if (err_ns > RING_TOLERANCE_NS || err_ns < -RING_TOLERANCE_NS) begin
          fail($sformatf("ring frame %0d: egress time off by %0.3f ns", id, err_ns));
        end
      end
    end
    checked[path]++;
  endfunction

  // ring: bytes on GMII or MII, sampled between edges; the SFD launch edge is half a cycle earlier
  byte unsigned ring_bytes[$];
  bit           ring_in_frame = 1'b0;
  bit           ring_low_nibble = 1'b1;
  logic [3:0]   ring_nibble;
  int           ring_preamble = 0;
  real          ring_sfd_ps = 0.0;
  bit           ring_sfd_seen = 1'b0;
  bit           ring_er_seen = 1'b0;
  bit           ring_disabled_in_frame = 1'b0;
  bit           ring_reset_in_frame = 1'b0;
  longint       ring_start_cycle = 0;
  longint       last_output_cycle = 0;
  longint       last_disable_cycle = -1_000_000;

  always @(posedge clk) if (!port_enable) last_disable_cycle <= cycle;

  // A reset low at one edge only is high again at the falling edge that ends the frame, so the
  // monitor keeps the value the last rising edge sampled.
  bit tx_reset_taken = 1'b0;

  always @(posedge tx_clk) tx_reset_taken <= !tx_rst_n;

  always @(negedge tx_clk) begin
    if (tx_en) begin
      byte unsigned value;
      automatic bit           have_byte = 1'b0;
      if (!ring_in_frame) begin
        ring_in_frame = 1'b1;
        ring_start_cycle = cycle;
        ring_bytes = {};
        ring_sfd_seen = 1'b0;
        ring_er_seen = 1'b0;
        ring_low_nibble = 1'b1;
      end
      if (tx_er) ring_er_seen = 1'b1;
      if (mii) begin
        if (ring_low_nibble) begin
          ring_nibble = txd[3:0];
          ring_low_nibble = 1'b0;
        end else begin
          value = {txd[3:0], ring_nibble};
          have_byte = 1'b1;
          ring_low_nibble = 1'b1;
          if (!ring_sfd_seen && value == 8'hD5) ring_sfd_ps = $realtime - tx_half_ps;
        end
      end else begin
        value = txd;
        have_byte = 1'b1;
        if (!ring_sfd_seen && value == 8'hD5) ring_sfd_ps = $realtime - tx_half_ps;
      end
      if (have_byte) begin
        if (ring_sfd_seen) ring_bytes.push_back(value);
        else if (value == 8'hD5) ring_sfd_seen = 1'b1;
        if (ring_sfd_seen && ring_bytes.size() == 12) begin
          automatic int id = int'({ring_bytes[8], ring_bytes[9], ring_bytes[10], ring_bytes[11]});
          if (cut_frames.exists(id)) begin
            wire_cut_len = cut_frames[id].data.size();
            -> cut_on_wire;
          end
        end
      end
    end else if (ring_in_frame) begin
      ring_in_frame = 1'b0;
      // a disable shortly before or during the frame may cut it
      ring_disabled_in_frame = cycle - last_disable_cycle < 4000 * (mii ? 5 : 1);
      // a transmit reset ends the frame at once, without tx_er
      ring_reset_in_frame = tx_reset_taken;
      last_output_cycle = cycle;
      if (ring_reset_in_frame) wire_reset_cut++;
      else wire_whole++;
      if (ring_er_seen) wire_er++;
      if (ring_sfd_seen && ring_bytes.size() >= 4) begin
        automatic byte unsigned payload[$] = ring_bytes[0:ring_bytes.size()-5];
        automatic logic [31:0]  fcs = get_be(ring_bytes, ring_bytes.size() - 4, 4);
        automatic logic [31:0]  good = crc32(payload);
        automatic logic [31:0]  good_wire = {good[7:0], good[15:8], good[23:16], good[31:24]};
        automatic bit           bad_fcs = fcs != good_wire;
        if (bad_fcs && fcs != ~good_wire) begin
          if (!ring_disabled_in_frame && !ring_reset_in_frame) begin
            automatic string text = "";
            foreach (ring_bytes[index]) text = {text, $sformatf("%02x", ring_bytes[index])};
            fail($sformatf("ring: FCS is neither good nor inverted: %s", text));
          end
        end
        if (!ring_reset_in_frame && bad_fcs != ring_er_seen) fail("ring: tx_er does not match the FCS");
        cut_wire(payload, bad_fcs, ring_er_seen, ring_start_cycle);
        finish_frame(RING, payload, ring_sfd_ps, bad_fcs,
                     ring_disabled_in_frame || ring_reset_in_frame, ring_reset_in_frame);
      end
    end
  end

  // interlink: the egress instant is the first cycle a first beat is presented
  byte unsigned link_bytes[$];
  real          link_first_ps = 0.0;
  bit           link_presenting = 1'b0;
  m_tuser_t     link_tuser;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tvalid && !link_presenting && m_tuser[TUSER_SOF]) begin
        link_first_ps = $realtime - 2 * CORE_HALF_PS;
        link_tuser = m_tuser_t'(m_tuser);
        link_bytes = {};
      end
      link_presenting = tvalid && !tready;
      if (tvalid && tready) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (tkeep[lane]) link_bytes.push_back(tdata[8*lane+:8]);
        end
        if (tlast) begin
          last_output_cycle = cycle;
          finish_frame(LINK, link_bytes, link_first_ps, 1'b0, 1'b0, 1'b0);
        end
      end
      if (!driven && cycle - last_output_cycle > IDLE_LIMIT) begin
        $display("ring patch: patch %0d owed %0d pending %0d event %0d captured %0d index %0d in_valid %0d sof %0d",
                 g_path[RING].u_path.u_patch.patch_r, g_path[RING].u_path.u_patch.owed_r,
                 g_path[RING].u_path.u_patch.pending_r, g_path[RING].u_path.u_patch.event_r,
                 g_path[RING].u_path.u_patch.captured_r, g_path[RING].u_path.u_patch.index_r,
                 g_path[RING].u_path.u_patch.i_word_valid, g_path[RING].u_path.u_patch.i_word.sof);
        $display("ring mac: open %0d active %0d enable %0d frame_open %0d cut %0d gmii state %s level %0d",
                 open[RING], active[RING], port_enable, u_mac.frame_open_r, u_mac.cut_r,
                 u_mac.u_gmii.state_r.name(), u_mac.u_gmii.i_level);
        $fatal(1, "watchdog: no frame out for %0d cycles", IDLE_LIMIT);
      end
    end
  end

  // Cycles in which a word waited for the entry, and for the egress time alone
  int wait_ready[NUM_PATHS];
  int wait_event[NUM_PATHS];

  for (genvar path = 0; path < NUM_PATHS; path++) begin : g_cover
    always @(posedge clk) begin
      if (g_path[path].u_path.u_patch.hold_patch) begin
        if (!g_path[path].u_path.u_patch.captured_r) wait_ready[path]++;
        else wait_event[path]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT COPY ENDS
  // ---------------------------------------------------------------------------
  // Every copy is followed from its first word at the path input. One with a context must
  // end in exactly one report or one lost strobe, before its hold on the entry drops or
  // in the same cycle. The patch keeps the next first word back while a copy owes its
  // report, so the copy that ends is always the oldest one past the path output.
  typedef struct {
    int       id;
    bit       has_ctx;
    ptp_ctx_t ctx;
    bit       closed;  // the MAC was closed at its first word
    bit       skipped;  // the MAC dropped a frame since
    bit       unheld;  // its entry was seen without a hold
  } copy_t;

  copy_t in_path       [NUM_PATHS][$];  // first word in, not yet out
  copy_t owing         [NUM_PATHS][$];  // out with a context, not yet ended
  int    copies_in     [NUM_PATHS];
  int    lost_closed   [NUM_PATHS];
  int    lost_inactive [NUM_PATHS];
  int    lost_skip     [NUM_PATHS];
  int    report_at_fall[NUM_PATHS];  // reports in the cycle after the crossing went down
  bit    active_last   [NUM_PATHS];
  bit    active_before [NUM_PATHS];

  function automatic ptp_ctx_t lost_entry(logic [PTP_CTX_ENTRIES-1:0] lost);
    foreach (lost[entry]) if (lost[entry]) return ptp_ctx_t'(entry);
    return '0;
  endfunction

  function automatic void end_copy(int path, ptp_ctx_t entry, bit lost);
    copy_t copy;
    string what = lost ? "lost strobe" : "report";
    if (owing[path].size() == 0) begin
      fail($sformatf("path %0d: %s on entry %0d with no context copy owing one", path, what,
                     entry));
      if (!lost) report_ids[path].push_back(-1);
      return;
    end
    copy = owing[path].pop_front();
    if (!lost) report_ids[path].push_back(copy.id);
    if (entry != copy.ctx) begin
      fail($sformatf("path %0d frame %0d: %s on entry %0d, want %0d", path, copy.id, what, entry,
                     copy.ctx));
    end

    // cause of a lost copy
    if (!lost) begin
      if (copy.closed) begin
        fail($sformatf("path %0d frame %0d: report of a copy the closed MAC let go", path,
                       copy.id));
      end
    end else if (copy.closed) begin
      lost_closed[path]++;
    end else if (!active_last[path]) begin
      lost_inactive[path]++;
    end else begin
      lost_skip[path]++;
      if (!copy.skipped) begin
        fail($sformatf("path %0d frame %0d: lost with the crossing up and no frame dropped",
                       path, copy.id));
      end
    end
  endfunction

  for (genvar path = 0; path < NUM_PATHS; path++) begin : g_ends
    always @(posedge clk) begin
      if (rst_n) begin
        // ends
        if (report_valid[path] && ctx_lost[path] != '0) begin
          fail($sformatf("path %0d: report on entry %0d and lost strobe on entry %0d at once",
                         path, report[path].ctx, lost_entry(ctx_lost[path])));
        end
        if ($countones(ctx_lost[path]) > 1) begin
          fail($sformatf("path %0d: lost strobe on entries %h", path, ctx_lost[path]));
        end
        if (report_valid[path] && !active_last[path] && active_before[path]) begin
          report_at_fall[path]++;
        end
        if (report_valid[path]) end_copy(path, report[path].ctx, 1'b0);
        else if (ctx_lost[path] != '0) end_copy(path, lost_entry(ctx_lost[path]), 1'b1);

        if (skip[path]) begin
          foreach (owing[path][index]) owing[path][index].skipped = 1'b1;
        end

        // path output
        if (mac_valid[path] && mac_ready[path] && mac_word[path].sof) begin
          if (owing[path].size() != 0) begin
            fail($sformatf("path %0d: a copy left while frame %0d owed its end", path,
                           owing[path][0].id));
          end
          if (in_path[path].size() == 0) begin
            fail($sformatf("path %0d: first word out with no copy in the path", path));
          end else begin
            automatic copy_t copy = in_path[path].pop_front();
            copy.closed = !open[path];
            if (path == RING) take_ring_copy(copy.id);
            if (copy.has_ctx) owing[path].push_back(copy);
          end
        end

        // path input
        if (in_valid[path] && in_ready[path] && in_word[path].sof) begin
          in_path[path].push_back('{id: in_id[path], has_ctx: in_desc[path].ctx_valid,
                                    ctx: in_desc[path].ctx, closed: 1'b0, skipped: 1'b0,
                                    unheld: 1'b0});
          copies_in[path]++;
        end

        // A copy out of the path whose hold dropped is taken off, so that one missing end
        // does not shift every later one.
        foreach (in_path[path][index]) begin
          if (in_path[path][index].has_ctx && !in_path[path][index].unheld
              && !ctx_hold[path][in_path[path][index].ctx]) begin
            fail($sformatf("path %0d frame %0d: no hold on entry %0d in the path", path,
                           in_path[path][index].id, in_path[path][index].ctx));
            in_path[path][index].unheld = 1'b1;
          end
        end
        for (int index = owing[path].size() - 1; index >= 0; index--) begin
          if (!ctx_hold[path][owing[path][index].ctx]) begin
            fail($sformatf("path %0d frame %0d: hold on entry %0d dropped before its end", path,
                           owing[path][index].id, owing[path][index].ctx));
            owing[path].delete(index);
          end
        end

        active_before[path] = active_last[path];
        active_last[path]   = active[path];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // END
  // ---------------------------------------------------------------------------
  initial begin
    wait (driven);
    repeat (50000 * (mii ? 5 : 1)) @(posedge clk);
    while (sent[RING].size() > 0) begin
      automatic frame_c gone = sent[RING].pop_front();
      if (gone.desc.ctx_valid) dropped_ctx[RING].push_back(gone.desc.ctx);
      dropped[RING]++;
    end
    if (sent[LINK].size() != 0) fail("interlink frames missing at the end");
    if (!toggle_enable && !short_disable && !pulse_disable && !tx_reset && !cut_disable
        && dropped[RING] != 0)
      fail("ring frames dropped with the port enabled");
    if (short_disable && short_disables == 0) fail("no short disable in mid-frame");
    if (pulse_disable && pulse_disables == 0) fail("no one-cycle disable");
    if (tx_reset && tx_resets == 0) fail("no transmit reset");
    if (underruns != 0) fail($sformatf("ring: %0d transmit underruns", underruns));
    foreach (reports[path]) begin
      foreach (reports[path][index]) begin
        automatic int found[$] = dropped_ctx[path].find_first_index(x) with (x == reports[path][index].ctx);
        if (found.size() == 0) fail($sformatf("path %0d: report of context %0d left over", path,
                                              reports[path][index].ctx));
        else dropped_ctx[path].delete(found[0]);
      end
    end
    $display("ring: %0d checked, %0d dropped, %0d reports, egress error %0.3f to %0.3f ns",
             checked[RING], dropped[RING], reported[RING], ring_err_min, ring_err_max);
    $display("interlink: %0d checked, %0d reports", checked[LINK], reported[LINK]);
    if (short_disable) $display("ring: %0d short disables in mid-frame", short_disables);
    if (pulse_disable) $display("ring: %0d one-cycle disables at random", pulse_disables);
    if (tx_reset) begin
      $display("ring: %0d transmit resets, %0d reports as the crossing went down", tx_resets,
               report_at_fall[RING]);
    end

    // context copy ends
    foreach (in_path[path]) begin
      foreach (in_path[path][index]) begin
        fail($sformatf("path %0d frame %0d: still in the path at the end", path,
                       in_path[path][index].id));
      end
      foreach (owing[path][index]) begin
        fail($sformatf("path %0d frame %0d: entry %0d never ended", path, owing[path][index].id,
                       owing[path][index].ctx));
      end
      $display("path %0d: %0d copies, lost %0d with the MAC closed, %0d with the crossing down, %0d to a drop event",
               path, copies_in[path], lost_closed[path], lost_inactive[path], lost_skip[path]);
    end
    if (lost_closed[LINK] + lost_inactive[LINK] + lost_skip[LINK] != 0) begin
      fail("interlink copies lost");
    end
    if (!toggle_enable && !short_disable && !pulse_disable && !tx_reset && !cut_disable
        && lost_closed[RING] + lost_inactive[RING] + lost_skip[RING] != 0) begin
      fail("ring copies lost with the port enabled");
    end
    if (toggle_enable && (lost_closed[RING] == 0 || lost_skip[RING] == 0)) begin
      fail("a lost copy case of the enable toggle was never reached");
    end
    if (tx_reset && (lost_closed[RING] == 0 || lost_inactive[RING] == 0)) begin
      fail("a lost copy case of the transmit reset was never reached");
    end

    // cut-through ends
    judge_cut_copies();
    $display("ring: %0d cut-through copies, %0d good, %0d bad closed, %0d bad with a tail owed, %0d bad tail, longest end to tail %0d cycles",
             cut_log.size(), cut_good, cut_closed, cut_bad_end, cut_bad_tail, longest_tail);
    $display("ring: cut-through copies met by a disable at the first word %0d, entering %0d, open %0d, in the last %0d byte times %0d, after the last FCS byte %0d",
             disable_phases[PHASE_FIRST], disable_phases[PHASE_ENTER], disable_phases[PHASE_OPEN],
             LATE_BYTES, disable_phases[PHASE_LATE], disable_phases[PHASE_AFTER]);
    $display("ring: cut-through copies met by a transmit reset at the first word %0d, entering %0d, open %0d, in the last %0d byte times %0d, after the last FCS byte %0d",
             reset_phases[PHASE_FIRST], reset_phases[PHASE_ENTER], reset_phases[PHASE_OPEN],
             LATE_BYTES, reset_phases[PHASE_LATE], reset_phases[PHASE_AFTER]);
    $display("ring: %0d cut-through first words dropped behind an open copy, %0d of them overtaken by the next copy",
             drops_behind, overtakes);
    if (cut_log.size() == 0) fail("no cut-through copy reached the MAC");
    if (cut_reset) begin
      $display("ring: %0d transmit resets aimed late in cut-through copies", cut_resets);
      if (reset_phases[PHASE_LATE] == 0 || reset_phases[PHASE_AFTER] == 0) begin
        fail("no transmit reset late in a cut-through copy or just after it");
      end
    end
    if (cut_disable) begin
      $display("ring: %0d disables at a cut-through first word behind an open copy, %0d at random points",
               cut_first_disables, cut_disables);
      if (disable_phases[PHASE_FIRST] == 0 || disable_phases[PHASE_ENTER] == 0
          || disable_phases[PHASE_OPEN] == 0 || disable_phases[PHASE_LATE] == 0) begin
        fail("a disable phase of the cut-through copies was never reached");
      end
      if (overtakes == 0) fail("no cut-through copy overtook one dropped at its first word");
    end

    // frame counts
    $display("ring: %0d copies given, %0d counted sent, %0d tail drops, %0d bad", copies_in[RING],
             frame_count, tail_drop_count, bad_count);
    $display("ring: %0d first words taken in a flush, %0d of them with the crossing up",
             flush_taken, flush_taken_up);
    $display("ring: %0d copies ended by the flush, %0d at their first word, %0d of these taken with the crossing up, %0d dropped at the dequeue",
             flush_ends, ring_emptied.num(), emptied_taken_up, dequeue_drops);
    if (frame_count + tail_drop_count != copies_in[RING]) begin
      fail($sformatf("ring: %0d copies given, %0d counted", copies_in[RING],
                     frame_count + tail_drop_count));
    end
    if (tail_drop_count < flush_taken) fail("ring: a copy taken in a flush counts sent");
    if (frame_count < wire_whole) begin
      fail($sformatf("ring: %0d frames on the wire, %0d counted sent", wire_whole, frame_count));
    end
    if (bad_count < wire_er || bad_count > wire_er + wire_reset_cut) begin
      fail($sformatf("ring: %0d bad counted, %0d frames on the wire with tx_er, %0d cut by a reset",
                     bad_count, wire_er, wire_reset_cut));
    end
    if (tx_reset) begin
      $display("ring: resets of one and two edges after a first word %0d %0d, at a long copy %0d %0d, before a first word %0d %0d",
               first_word_resets[1], first_word_resets[2], path_resets[1], path_resets[2],
               dequeue_resets[1], dequeue_resets[2]);
      $display("ring: crossing up with a copy in the edit stage after one edge %0d, after two %0d",
               busy_returns[1], busy_returns[2]);
    end
    // At 100 Mb/s a reset of one edge keeps the crossing down for about 47 cycles, longer
    // than the path takes to drain, so these cases are reached at 1 Gb/s only.
    if (tx_reset && !mii) begin
      if (first_word_resets[1] == 0 || first_word_resets[2] == 0 || path_resets[1] == 0
          || path_resets[2] == 0 || dequeue_resets[1] == 0 || dequeue_resets[2] == 0
          || busy_returns[1] == 0 || busy_returns[2] == 0) begin
        fail("a short transmit reset case was never reached");
      end
      if (flush_taken_up == 0 || emptied_taken_up == 0) fail("a flush case was never reached");
    end

    foreach (wait_ready[path]) begin
      $display("path %0d: %0d cycles waiting for the entry, %0d for the egress time or values",
               path, wait_ready[path], wait_event[path]);
      if (wait_ready[path] == 0 || wait_event[path] == 0) fail("a hold case was never reached");
    end
    if (errors != 0) $fatal(1, "TEST tx_path FAILED with %0d errors", errors);
    $display("TEST tx_path PASSED");
    $finish;
  end

endmodule

module tb_bqm;

  import bnt_pkg::*;
  import bnt_cfg_pkg::*;
  import bnt_bqm_pkg::PRIO7_RESERVE_CELLS;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int DRAIN_CYCLES = 200_000;
  localparam int PRIO_SLACK = 48;  // dequeue to first valid word, with margin
  localparam int FLUSH_SLACK = 64;
  localparam int FLUSH_END_CYCLES = 200;  // FIFO drain under random ready, then the end word
  localparam int STALL_PAUSE = 400;
  localparam int HEADER_WORD = 1;
  // PTP and supervision queues, their shares and the kept cells, from the specification
  localparam int PTP_QUEUE = 2 * NUM_PRIO;
  localparam int SUP_QUEUE = PTP_QUEUE + 2;
  localparam int MODEL_QUEUES = PTP_QUEUE + 3;  // PTP local and transit half, supervision
  localparam int TOP_QUEUE = PTP_QUEUE - 2;  // local half of priority 7
  localparam int TRANSIT_RUN = 4;  // transit PTP copies in a row while the local half waits
  localparam int PTP_QUEUE_FRAMES = 32;
  localparam int PTP_SHARE_CELLS = 32;
  localparam int PTP_CTX_COPIES = 8;
  localparam int SUP_SHARE_COPIES = 2;
  localparam int SUP_SHARE_BYTES = 127;
  localparam int KEEP_CELLS = 224;
  localparam int KEEP_RESERVE_CELLS = 16;
  // A frame reported free gives its kept cells back only when the free list takes it,
  // which is at most one frame later.
  localparam int FREE_LAG_CELLS = 16;

  // ---------------------------------------------------------------------------
  // MODEL RECORDS
  // ---------------------------------------------------------------------------
  class frame_c;
    int           id;
    int           in_port;
    int           len;
    byte unsigned data                                        [];
    bit           bad;
    bit           stall;
    bit           empty_tail;  // extra eof word with no bytes
    bit           admitted;
    handle_t      handle;
    rx_status_t   status;
    bit           kept;  // counted in the kept cells of the reference
    bit           ptp_held[NUM_EGRESS];  // counted in the PTP share of each port
    bit           released;
  endclass

  // How a copy with a context is lost, for the tallies
  typedef enum int {
    LOST_SHARE,
    LOST_CTX_COPIES,
    LOST_FLUSHING,
    LOST_REFUSED,  // refused by a rule the reference cannot name
    LOST_CANCEL,
    LOST_COMMIT_FLUSH,
    LOST_FLUSH_DROP
  } loss_e;
  localparam int LOSS_KINDS = 7;

  class copy_c;
    frame_c   frame;
    int       port;
    int       queue;
    bit       transit;
    int       prio;
    tx_desc_t desc;
    bit       ok;
    bit       answered;
    bit       cancel;
    longint   commit_time;
    int       cell_limit;  // limits and queue fill when the reservation was asked
    int       queue_limit;
    int       queue_count;
    bit       queue_checked;
    bit       own_sup;  // copy of a supervision frame from the local writer
    bit       sup_share;  // such a copy to a ring port, admitted by the supervision share
    bit       room;  // every rule had room at the request, by the reference
    bit       flush_rsv;  // its port flushed at the request
    bit       ctx_room;  // PTP_CTX_COPIES surely had room at the request
    bit       share_room;  // so had the frames and cells of the PTP share
    bit       lost;  // a lost strobe is owed for it
    longint   lost_time;
    loss_e    loss;
  endclass

  typedef enum int {
    ACT_RSV,
    ACT_RELEASE
  } act_e;

  class action_c;
    act_e   kind;
    copy_c  copy;
    frame_c frame;
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;
  cfg_t                       cfg;
  rx_word_t [NUM_INGRESS-1:0] wr_word;
  logic     [NUM_INGRESS-1:0] wr_valid;
  logic     [NUM_INGRESS-1:0] wr_ready;
  logic     [NUM_INGRESS-1:0] wr_start;
  logic     [NUM_INGRESS-1:0] wr_admit;
  handle_t  [NUM_INGRESS-1:0] wr_handle;
  logic                       rsv_valid;
  enq_req_t                   rsv_req;
  logic                       rsv_done;
  logic                       rsv_ok;
  logic                       enq_commit;
  logic                       enq_cancel;
  logic                       release_valid;
  handle_t                    release_handle;
  logic     [ NUM_EGRESS-1:0] egress_idle;
  tx_word_t [ NUM_EGRESS-1:0] rd_word;
  logic     [ NUM_EGRESS-1:0] rd_valid;
  logic     [ NUM_EGRESS-1:0] rd_ready;
  tx_desc_t [ NUM_EGRESS-1:0] rd_desc;
  logic     [ NUM_EGRESS-1:0] egress_flush;
  logic     [ NUM_EGRESS-1:0] tail_drop;
  logic     [ NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] ctx_lost;
  logic     [NUM_INGRESS-1:0] adm_drop;
  logic                       frame_free;
  handle_t                    frame_free_handle;
  logic     [   NUM_RING-1:0] sup_held;

  // One driver variable per writer, because NBAs from several processes to bits of one
  // packed vector can overwrite each other in some simulators.
  rx_word_t                   drv_word          [NUM_INGRESS];
  logic                       drv_valid         [NUM_INGRESS];

  for (genvar w = 0; w < NUM_INGRESS; w++) begin : g_drive
    assign wr_word[w]  = drv_word[w];
    assign wr_valid[w] = drv_valid[w];
  end

  bnt_bqm u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_wr_word          (wr_word),
      .i_wr_valid         (wr_valid),
      .o_wr_ready         (wr_ready),
      .o_wr_start         (wr_start),
      .o_wr_admit         (wr_admit),
      .o_wr_handle        (wr_handle),
      .i_rsv_valid        (rsv_valid),
      .i_rsv_req          (rsv_req),
      .o_rsv_done         (rsv_done),
      .o_rsv_ok           (rsv_ok),
      .i_enq_commit       (enq_commit),
      .i_enq_cancel       (enq_cancel),
      .i_release_valid    (release_valid),
      .i_release_handle   (release_handle),
      .o_egress_idle      (egress_idle),
      .o_rd_word          (rd_word),
      .o_rd_valid         (rd_valid),
      .i_rd_ready         (rd_ready),
      .o_rd_desc          (rd_desc),
      .i_egress_flush     (egress_flush),
      .o_tail_drop        (tail_drop),
      .o_ctx_lost         (ctx_lost),
      .o_adm_drop         (adm_drop),
      .o_frame_free       (frame_free),
      .o_frame_free_handle(frame_free_handle),
      .o_sup_held         (sup_held)
  );

  // Flush drops and the queue head they take, seen inside the egress queues
  logic     [ NUM_EGRESS-1:0] drop_fire;
  handle_t                    drop_head         [NUM_EGRESS];

  for (genvar p = 0; p < NUM_EGRESS; p++) begin : g_probe
    assign drop_fire[p] = u_dut.g_egress[p].u_egress_queue.o_flush_drop;
    assign drop_head[p] = u_dut.g_egress[p].u_egress_queue.sel_head;
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  longint cycle;
  int errors;
  int frame_ids;

  // knobs of the running phase
  bit stop;
  bit abort;
  int running;
  int ready_pct[NUM_EGRESS];
  int bad_pct;
  int stall_pct;
  int copy_pct;
  int cut_pct;
  int cancel_pct;
  bit flush_on;
  bit local_on;  // interlink and generator writers send frames
  int commit_delay;  // most cycles from a reservation answer to its commit
  int ring_gap_min;  // cycles between ring words
  int ring_gap_span;
  int stall_pause;
  int len_max;
  int prio_max;
  bit fwd_hold;  // the forwarding side decides nothing
  bit commit_hold;  // the forwarding side holds back its commits and cancels
  bit writer_gate;  // a writer waits for the release of its previous frame

  // forwarding side
  action_c act_q[$];
  copy_c rsv_issued[$];
  copy_c open_rsv[$];

  // egress model
  copy_c model_q[NUM_EGRESS][MODEL_QUEUES][$];
  bit last_ptp[NUM_EGRESS];  // last copy started was a PTP copy
  int transit_all[NUM_EGRESS];  // transit PTP copies since the last local one
  int transit_waited[NUM_EGRESS];  // of those, while a local PTP copy surely waited
  int local_turns[NUM_EGRESS];  // local PTP copies sent while a transit one waited
  int sup_model[NUM_RING];  // own supervision copies reserved and not yet gone
  bit sup_zero_r[NUM_RING];  // sup_model was zero at the previous edge
  copy_c cur_copy[NUM_EGRESS];
  byte unsigned rx_bytes[NUM_EGRESS][$];
  longint sof_valid_time[NUM_EGRESS];
  bit sof_seen[NUM_EGRESS];
  longint flush_time[NUM_EGRESS];  // last cycle with the flush high
  longint flush_rise[NUM_EGRESS];
  int last_cell_limit;  // PORT_CELL_LIMIT at the previous edge
  copy_c flush_dropped[NUM_EGRESS][$];  // dropped by the running flush
  copy_c ctx_owner[NUM_EGRESS][PTP_CTX_ENTRIES];  // copies with a context not yet ended
  copy_c lost_q[$];  // copies whose lost strobe is still to come

  // tallies
  int refusals[NUM_EGRESS];
  int commit_drops[NUM_EGRESS];
  int flushed[NUM_EGRESS];
  int tail_drops[NUM_EGRESS];
  int delivered[NUM_EGRESS];
  int delivered_bad[NUM_EGRESS];
  int adm_drops[NUM_INGRESS];
  int adm_seen[NUM_INGRESS];
  int open_words[NUM_INGRESS];  // words of the admitted frame in progress, or -1
  int commits;
  int cancels;
  int cut_copies;
  int stall_cuts;
  int total_delivered;
  int total_adm_drops;
  int total_tail_drops;
  int total_commit_drops;
  int losses[LOSS_KINDS];
  bit held[NUM_CELLS];  // admitted frames not yet reported free, by handle
  int frees;

  // kept cells of the reference
  frame_c frame_at[NUM_CELLS];
  int keep_model;
  int ptp_model[NUM_EGRESS];  // PTP share cells of the reference
  int keep_refusals;
  bit check_room;  // every refusal must have a cause in the reference

  // ---------------------------------------------------------------------------
  // CLOCK, WATCHDOG, READY
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: run hung at cycle %0d", cycle);
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_EGRESS; p++) begin
      rd_ready[p] <= ($urandom_range(99) < ready_pct[p]);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  // Everything the DUT reports is sampled here, at the clock edge, so the model
  // sees commits, drops and words in the same order as the DUT.
  always @(posedge clk) begin
    if (rst_n) begin
      // reservations and commits
      if (rsv_done) begin
        copy_c c;
        if (rsv_issued.size() == 0) begin
          fail("reservation answer without a request");
        end else begin
          c = rsv_issued.pop_front();
          c.ok = rsv_ok;
          c.answered = 1'b1;
          check_keep(c);
          if (!rsv_ok && check_room && c.room) begin
            fail($sformatf(
                 "port %0d refused a copy of %0d bytes, class %0d, with room for it",
                 c.port,
                 c.frame.len,
                 c.desc.cls
                 ));
          end
          if (rsv_ok && !c.desc.cut && (copy_cells(c) > c.cell_limit)) begin
            fail($sformatf(
                 "port %0d took a copy of %0d bytes over a limit of %0d cells",
                 c.port,
                 c.frame.len,
                 c.cell_limit
                 ));
          end
          if (rsv_ok && c.queue_checked && (c.queue_count > c.queue_limit)) begin
            fail($sformatf(
                 "port %0d queue %0d took a copy with %0d of %0d frames held",
                 c.port,
                 c.queue,
                 c.queue_count,
                 c.queue_limit
                 ));
          end
          if (rsv_ok) begin
            open_rsv.push_back(c);
            sup_count(c, 1);
          end else begin
            refusals[c.port]++;
            lose(c, refusal_cause(c), 0);
          end
        end
      end
      if (enq_commit) begin
        copy_c c;
        c = open_rsv.pop_front();
        if (egress_flush[c.port]) begin
          commit_drops[c.port]++;
          sup_count(c, -1);
          lose(c, LOST_COMMIT_FLUSH, 1);
        end else begin
          c.commit_time = cycle;
          model_q[c.port][c.queue].push_back(c);
          commits++;
        end
      end
      if (enq_cancel) begin
        copy_c c;
        c = open_rsv.pop_front();
        sup_count(c, -1);
        lose(c, LOST_CANCEL, 1);
        cancels++;
      end

      // Limits seen by a new request. The model holds a dequeued copy until its first
      // word, so it may count one frame more than the DUT, never less.
      if (rsv_valid) begin
        copy_c c;
        c = rsv_issued[0];
        // Priorities 0 to 6 see a limit change one cycle late, through the lowered limit.
        c.cell_limit = int'(cfg.port_cell_limit);
        if ((c.prio != NUM_PRIO - 1) && (last_cell_limit - PRIO7_RESERVE_CELLS < c.cell_limit))
            begin
          c.cell_limit = (last_cell_limit > PRIO7_RESERVE_CELLS) ?
              last_cell_limit - PRIO7_RESERVE_CELLS : 0;
        end
        c.queue_limit = int'(cfg.queue_frame_limit);
        c.queue_count = model_q[c.port][c.queue].size();
        foreach (open_rsv[i]) begin
          if ((open_rsv[i].port == c.port) && (open_rsv[i].queue == c.queue)) begin
            c.queue_count++;
          end
        end
        // both halves of the PTP queue share one limit
        if (ptp_queue(c.queue)) begin
          c.cell_limit  = PTP_SHARE_CELLS;
          c.queue_limit = PTP_QUEUE_FRAMES;
          c.queue_count = model_q[c.port][PTP_QUEUE].size() + model_q[c.port][PTP_QUEUE+1].size();
          foreach (open_rsv[i]) begin
            if ((open_rsv[i].port == c.port) && ptp_queue(open_rsv[i].queue)) begin
              c.queue_count++;
            end
          end
        end
        // the supervision share counts its copies until they have left
        if (c.sup_share) begin
          c.cell_limit  = 1;
          c.queue_limit = SUP_SHARE_COPIES;
          c.queue_count = sup_model[c.port];
        end
        c.queue_checked = cycle - flush_time[c.port] > FLUSH_SLACK;
        c.room = has_room(c);
        c.flush_rsv = egress_flush[c.port];
        c.ctx_room = (cycle - flush_time[c.port] > FLUSH_SLACK + 64)
            && (!ctx_copy(c) || (ctx_held(c.port) < PTP_CTX_COPIES));
        c.share_room = (cycle - flush_time[c.port] > FLUSH_SLACK + 64) && ptp_share_room(c);
      end

      for (int p = 0; p < NUM_EGRESS; p++) begin
        if (tail_drop[p]) begin
          tail_drops[p]++;
        end
        if (egress_flush[p]) begin
          if (flush_time[p] != cycle - 1) begin
            flush_rise[p] = cycle;
          end
          flush_time[p] = cycle;
          // a copy in progress must end at once, bad
          if ((cur_copy[p] != null) && (cycle - flush_rise[p] > FLUSH_END_CYCLES)) begin
            fail($sformatf(
                 "port %0d copy still running %0d cycles into a flush", p, cycle - flush_rise[p]));
            cur_copy[p] = null;
          end
        end
        if (rd_valid[p] && rd_word[p].sof && !sof_seen[p]) begin
          sof_seen[p] = 1'b1;
          sof_valid_time[p] = cycle;
        end
        if (rd_valid[p] && rd_ready[p]) begin
          check_word(p);
        end
        if (drop_fire[p]) begin
          flush_drop(p);
        end
      end
      check_lost();
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (adm_drop[w]) begin
          adm_drops[w]++;
        end
      end

      last_cell_limit = int'(cfg.port_cell_limit);

      // The buffer lets go of a supervision copy when its read ends, before the model
      // sees its last word, and takes one a cycle after the answer, so a port whose
      // model count stayed zero over two edges must show none.
      for (int p = 0; p < NUM_RING; p++) begin
        if (sup_held[p] && (sup_model[p] == 0) && sup_zero_r[p]) begin
          fail($sformatf("port %0d shows a supervision copy the model does not hold", p));
        end
        if (sup_model[p] < 0) begin
          fail($sformatf("port %0d supervision copy count below zero", p));
        end
        sup_zero_r[p] = sup_model[p] == 0;
      end

      // every admitted frame is reported free exactly once
      if (frame_free) begin
        if (!held[frame_free_handle]) begin
          fail($sformatf("frame %0d reported free but not held", frame_free_handle));
        end
        held[frame_free_handle] = 1'b0;
        frees++;
        if ((frame_at[frame_free_handle] != null) && frame_at[frame_free_handle].kept) begin
          keep_model -= share_cells(frame_at[frame_free_handle].len);
          frame_at[frame_free_handle].kept = 1'b0;
        end
        for (int e = 0; e < NUM_EGRESS; e++) begin
          if ((frame_at[frame_free_handle] != null) && frame_at[frame_free_handle].ptp_held[e]) begin
            ptp_model[e] -= share_cells(frame_at[frame_free_handle].len);
            frame_at[frame_free_handle].ptp_held[e] = 1'b0;
          end
        end
        frame_at[frame_free_handle] = null;
      end
      for (int w = 0; w < NUM_INGRESS; w++) begin
        if (wr_admit[w]) begin
          if (held[wr_handle[w]]) begin
            fail($sformatf("writer %0d admitted frame %0d before it was free", w, wr_handle[w]));
          end
          held[wr_handle[w]] = 1'b1;
        end
      end
    end else begin
      held = '{default: 1'b0};
      last_ptp = '{default: 1'b0};
      transit_all = '{default: 0};
      transit_waited = '{default: 0};
    end
  end

  // Find the copy at the head of its queue and check order and priority.
  function automatic void start_copy(int p);
    int found_q;
    bit local_waits;
    found_q = -1;
    // A short copy can be read whole into the output FIFO, and its frame freed and its
    // handle taken again, before its first word shows here, so the queue heads are
    // searched first. They are matched by the whole descriptor, because a copy of the
    // new frame can head another queue by then.
    for (int q = 0; q < MODEL_QUEUES; q++) begin
      if ((model_q[p][q].size() != 0) && (model_q[p][q][0].desc == rd_desc[p])) begin
        found_q = q;
        cur_copy[p] = model_q[p][q][0];
        model_q[p][q].delete(0);
        break;
      end
    end
    for (int q = 0; q < MODEL_QUEUES && found_q < 0; q++) begin
      for (int i = 0; i < model_q[p][q].size(); i++) begin
        if (model_q[p][q][i].desc.handle == rd_desc[p].handle) begin
          if (i != 0) begin
            fail($sformatf("port %0d queue %0d copy out of order (position %0d)", p, q, i));
          end
          found_q = q;
          cur_copy[p] = model_q[p][q][i];
          model_q[p][q].delete(i);
          break;
        end
      end
      if (found_q >= 0) begin
        break;
      end
    end
    if (found_q < 0) begin
      fail($sformatf("port %0d unexpected copy of handle %0d", p, rd_desc[p].handle));
      cur_copy[p] = null;
      return;
    end
    if (rd_desc[p] != cur_copy[p].desc) begin
      fail($sformatf("port %0d descriptor mismatch", p));
    end
    // After a PTP copy one copy of the supervision queue or priority 7 may go ahead of the
    // PTP queue, and must when one waits. The supervision queue goes ahead of priority 7. The lower priorities never go ahead of it. The local half of the
    // PTP queue may go ahead of its transit half after TRANSIT_RUN transit copies, and
    // must when it waited through them.
    local_waits = (model_q[p][PTP_QUEUE].size() != 0)
        && (model_q[p][PTP_QUEUE][0].commit_time + PRIO_SLACK < sof_valid_time[p]);
    for (int q = 0; q < MODEL_QUEUES; q++) begin
      bit waits;
      waits = (model_q[p][q].size() != 0)
          && (model_q[p][q][0].commit_time + PRIO_SLACK < sof_valid_time[p]);
      if (!waits) begin
        continue;
      end
      if (ptp_queue(found_q) && top_queue(q) && last_ptp[p]) begin
        fail($sformatf("port %0d two PTP copies in a row while queue %0d waits", p, q));
      end else if ((queue_rank(q) > queue_rank(found_q))
                   && !(top_queue(found_q) && ptp_queue(q) && last_ptp[p])
                   && !((found_q == PTP_QUEUE) && (transit_all[p] >= TRANSIT_RUN))) begin
        fail($sformatf("port %0d queue %0d sent ahead of waiting queue %0d", p, found_q, q));
      end
    end
    last_ptp[p] = ptp_queue(found_q);
    if (found_q == PTP_QUEUE + 1) begin
      transit_all[p]++;
      if (local_waits) begin
        transit_waited[p]++;
      end
      if (transit_waited[p] > TRANSIT_RUN) begin
        fail($sformatf("port %0d local PTP copy passed over %0d times", p, transit_waited[p]));
      end
    end
    if (found_q == PTP_QUEUE) begin
      transit_all[p] = 0;
      if ((model_q[p][PTP_QUEUE+1].size() != 0)
          && (model_q[p][PTP_QUEUE+1][0].commit_time + PRIO_SLACK < sof_valid_time[p])) begin
        local_turns[p]++;
      end
    end
    if ((found_q == PTP_QUEUE) || (model_q[p][PTP_QUEUE].size() == 0)) begin
      transit_waited[p] = 0;
    end
  endfunction

  function automatic void check_word(int p);
    tx_word_t word;
    word = rd_word[p];
    if (word.sof) begin
      if (cur_copy[p] != null) begin
        fail($sformatf("port %0d sof inside a copy", p));
      end
      rx_bytes[p].delete();
      start_copy(p);
      sof_seen[p] = 1'b0;
    end else if (cur_copy[p] == null) begin
      fail($sformatf("port %0d word outside a copy", p));
      return;
    end
    if (cur_copy[p] == null) begin
      return;
    end
    if (word.nbytes > WORD_BYTES) begin
      fail($sformatf("port %0d nbytes %0d", p, word.nbytes));
    end
    if (!word.eof && (word.nbytes != NBYTES_W'(WORD_BYTES))) begin
      fail($sformatf("port %0d short word inside a copy", p));
    end
    for (int b = 0; b < int'(word.nbytes); b++) begin
      rx_bytes[p].push_back(word.data[8*b+:8]);
    end
    if (word.eof) begin
      finish_copy(p, word.bad);
    end
  endfunction

  function automatic void finish_copy(int p, bit bad);
    frame_c f;
    bit     may_cut;
    f = cur_copy[p].frame;
    may_cut = (cur_copy[p].desc.cut && f.stall) || (cycle - flush_time[p] < FLUSH_SLACK + 64)
        || (flush_time[p] >= cur_copy[p].commit_time);
    if (rx_bytes[p].size() > f.len) begin
      fail($sformatf(
           "port %0d frame %0d copy longer than the frame (%0d > %0d)",
           p,
           f.id,
           rx_bytes[p].size(),
           f.len
           ));
    end
    for (int i = 0; i < rx_bytes[p].size() && i < f.len; i++) begin
      if (rx_bytes[p][i] != f.data[i]) begin
        fail($sformatf(
             "port %0d frame %0d byte %0d is %02x, expected %02x",
             p,
             f.id,
             i,
             rx_bytes[p][i],
             f.data[i]
             ));
        break;
      end
    end
    if (bad) begin
      if (!f.bad && !may_cut) begin
        fail($sformatf("port %0d frame %0d good frame sent bad", p, f.id));
      end
      if (f.bad && !may_cut && (rx_bytes[p].size() != f.len)) begin
        fail($sformatf("port %0d frame %0d bad copy cut short without cause", p, f.id));
      end
      if (f.stall && !f.bad && cur_copy[p].desc.cut && (rx_bytes[p].size() < f.len)
          && (flush_time[p] < cur_copy[p].commit_time)) begin
        stall_cuts++;
      end
      delivered_bad[p]++;
    end else begin
      if (f.bad) begin
        fail($sformatf("port %0d frame %0d bad frame sent good", p, f.id));
      end
      if (rx_bytes[p].size() != f.len) begin
        fail($sformatf(
             "port %0d frame %0d length %0d, expected %0d", p, f.id, rx_bytes[p].size(), f.len));
      end
    end
    delivered[p]++;
    total_delivered++;
    sup_count(cur_copy[p], -1);
    free_ctx(cur_copy[p]);
    cur_copy[p] = null;
  endfunction

  function automatic void sup_count(copy_c c, int step);
    if (c.own_sup && (c.port < NUM_RING)) begin
      sup_model[c.port] += step;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // COPIES LOST WITH A CONTEXT
  // ---------------------------------------------------------------------------
  // No two copies of one port hold the same entry until both have ended, as in the node,
  // where an entry belongs to one frame. Every strobe then names exactly one copy. A copy
  // that finds no free entry goes without a context.
  function automatic void take_ctx(copy_c c);
    for (int n = 0; n < PTP_CTX_ENTRIES; n++) begin
      ptp_ctx_t entry;
      entry = c.desc.ctx + ptp_ctx_t'(n);
      if (ctx_owner[c.port][entry] == null) begin
        c.desc.ctx = entry;
        ctx_owner[c.port][entry] = c;
        return;
      end
    end
    c.desc.ctx_valid = 1'b0;
  endfunction

  function automatic void free_ctx(copy_c c);
    if (c.desc.ctx_valid && (ctx_owner[c.port][c.desc.ctx] == c)) begin
      ctx_owner[c.port][c.desc.ctx] = null;
    end
  endfunction

  // A strobe is owed in the cycle of a refusal, one cycle after a give-back and two
  // cycles after a flush drop.
  function automatic void lose(copy_c c, loss_e cause, int delay);
    if (!c.desc.ctx_valid) begin
      return;
    end
    c.lost = 1'b1;
    c.loss = cause;
    c.lost_time = cycle + delay;
    lost_q.push_back(c);
    losses[cause]++;
  endfunction

  // A PTP copy is decided by the flush, its share and PTP_CTX_COPIES alone, and the
  // reference never counts less than the buffer, so a refusal with surely enough room
  // under all but one rule was made by that rule.
  function automatic loss_e refusal_cause(copy_c c);
    if (c.flush_rsv) begin
      return LOST_FLUSHING;
    end
    if (!ptp_queue(c.queue)) begin
      return LOST_REFUSED;
    end
    if (c.share_room && !c.ctx_room) begin
      return LOST_CTX_COPIES;
    end
    if (c.ctx_room && !c.share_room) begin
      return LOST_SHARE;
    end
    return LOST_REFUSED;
  endfunction

  // The flush takes the head the scheduler picked. Its supervision count is kept to the
  // end of the flush, because the buffer lets go of the copy two cycles later.
  function automatic void flush_drop(int p);
    copy_c c;
    for (int q = 0; q < MODEL_QUEUES && c == null; q++) begin
      for (int i = 0; i < model_q[p][q].size(); i++) begin
        if (model_q[p][q][i].desc.handle == drop_head[p]) begin
          c = model_q[p][q][i];
          model_q[p][q].delete(i);
          break;
        end
      end
    end
    if (c == null) begin
      fail($sformatf("port %0d flush dropped handle %0d, which it did not hold", p, drop_head[p]));
      return;
    end
    flushed[p]++;
    flush_dropped[p].push_back(c);
    lose(c, LOST_FLUSH_DROP, 2);
  endfunction

  function automatic void check_lost();
    logic [NUM_EGRESS-1:0][PTP_CTX_ENTRIES-1:0] due;
    due = '0;
    foreach (lost_q[i]) begin
      if (lost_q[i].lost_time == cycle) begin
        due[lost_q[i].port][lost_q[i].desc.ctx] = 1'b1;
      end
    end

    // strobes with no copy owed one now
    if (ctx_lost != due) begin
      for (int p = 0; p < NUM_EGRESS; p++) begin
        for (int e = 0; e < PTP_CTX_ENTRIES; e++) begin
          copy_c c;
          c = ctx_owner[p][e];
          if (!ctx_lost[p][e] || due[p][e]) begin
            continue;
          end
          if (c == null) begin
            fail($sformatf("port %0d lost strobe on entry %0d, which no copy holds", p, e));
          end else if (c.lost) begin
            fail($sformatf(
                 "port %0d lost strobe on entry %0d, %0d cycles ahead of its %s",
                 p,
                 e,
                 c.lost_time - cycle,
                 c.loss.name()
                 ));
          end else begin
            fail($sformatf(
                 "port %0d lost strobe on entry %0d of frame %0d, which is queued or read",
                 p,
                 e,
                 c.frame.id
                 ));
          end
        end
      end
    end

    // copies owed a strobe now
    for (int i = lost_q.size() - 1; i >= 0; i--) begin
      copy_c c;
      c = lost_q[i];
      if (c.lost_time != cycle) begin
        continue;
      end
      if (!ctx_lost[c.port][c.desc.ctx]) begin
        fail($sformatf(
             "port %0d entry %0d of frame %0d, %s, without a lost strobe",
             c.port,
             c.desc.ctx,
             c.frame.id,
             c.loss.name()
             ));
      end
      free_ctx(c);
      lost_q.delete(i);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // FORWARDING SIDE
  // ---------------------------------------------------------------------------
  function automatic copy_c make_copy(frame_c f, int port, bit cut, bit transit);
    copy_c c;
    c = new();
    c.frame = f;
    c.port = port;
    c.transit = transit;
    c.prio = $urandom_range(prio_max);
    c.desc = '0;
    c.desc.handle = f.handle;
    c.desc.in_port = port_e'(f.in_port);
    c.desc.cls = frame_class_e'($urandom_range(6));
    set_class(c, c.desc.cls);
    c.desc.ctx_valid = (c.desc.cls == CLASS_PTP_EVENT) && ($urandom_range(1) == 1);
    c.desc.ctx = ptp_ctx_t'($urandom);
    c.desc.cut = cut;
    c.desc.len = cut ? '0 : LEN_W'(f.len);
    c.desc.edit.tag_op = tag_op_e'($urandom_range(2));
    c.desc.edit.seq = SEQ_W'($urandom);
    c.desc.in_sec = 16'($urandom);
    c.desc.in_ns = NS_W'($urandom);
    return c;
  endfunction

  // Queue of the model: PTP_EVENT, PTP_GENERAL and PDELAY copies go to the PTP queue, and
  // supervision frames of the local writer to the supervision queue of a ring port.
  function automatic void set_class(copy_c c, frame_class_e cls);
    c.desc.cls = cls;
    c.own_sup = (cls == CLASS_SUPERVISION) && (c.desc.in_port == PORT_LOCAL);
    c.sup_share = c.own_sup && (c.port < NUM_RING);
    if (is_ptp_class(cls)) begin
      c.queue = PTP_QUEUE + int'(c.transit);
    end else if (c.sup_share) begin
      c.queue = SUP_QUEUE;
    end else begin
      c.queue = 2 * c.prio + int'(c.transit);
    end
  endfunction

  function automatic bit is_ptp_class(frame_class_e cls);
    return cls inside {CLASS_PTP_EVENT, CLASS_PTP_GENERAL, CLASS_PDELAY};
  endfunction

  function automatic bit ptp_queue(int q);
    return (q == PTP_QUEUE) || (q == PTP_QUEUE + 1);
  endfunction

  // store-and-forward PTP copy with a context entry, counted against PTP_CTX_COPIES
  function automatic bit ctx_copy(copy_c c);
    return ptp_queue(c.queue) && c.desc.ctx_valid && !c.desc.cut;
  endfunction

  // Such copies of one port that the reference holds, from the answer to their last word
  function automatic int ctx_held(int port);
    int count;
    count = 0;
    foreach (open_rsv[i]) begin
      count += int'((open_rsv[i].port == port) && ctx_copy(open_rsv[i]));
    end
    for (int q = PTP_QUEUE; q <= PTP_QUEUE + 1; q++) begin
      foreach (model_q[port][q][i]) begin
        count += int'(ctx_copy(model_q[port][q][i]));
      end
    end
    if (cur_copy[port] != null) begin
      count += int'(ctx_copy(cur_copy[port]));
    end
    return count;
  endfunction

  // priority 7 and the supervision queue, which take turns with the PTP queue
  function automatic bit top_queue(int q);
    return (q == SUP_QUEUE) || ((q >= TOP_QUEUE) && (q < PTP_QUEUE));
  endfunction

  // service order outside the turns: PTP transit, PTP local, supervision, then priorities
  function automatic int queue_rank(int q);
    if (q == SUP_QUEUE) begin
      return PTP_QUEUE;
    end else if (ptp_queue(q)) begin
      return q + 1;
    end
    return q;
  endfunction

  // Cells a kept frame or a share copy counts: the length divided by 128, plus one
  function automatic int share_cells(int len);
    return len / CELL_BYTES + 1;
  endfunction

  function automatic int copy_cells(copy_c c);
    if (ptp_queue(c.queue) || c.sup_share) begin
      return share_cells(c.frame.len);
    end
    return (c.frame.len + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  function automatic bit keep_rule(copy_c c);
    return !c.desc.cut && !ptp_queue(c.queue) && !c.sup_share;
  endfunction

  function automatic int keep_limit(copy_c c);
    return (c.prio == NUM_PRIO - 1) ? KEEP_CELLS : KEEP_CELLS - KEEP_RESERVE_CELLS;
  endfunction

  // Kept cells of the reference, charged at the first copy that keeps a frame and given
  // back when the frame is reported free.
  function automatic void check_keep(copy_c c);
    int cells;
    // the PTP share holds a frame's cells per port until the frame is freed
    if (ptp_queue(c.queue) && !c.desc.cut && c.ok && !c.frame.ptp_held[c.port]) begin
      cells = share_cells(c.frame.len);
      if (ptp_model[c.port] + cells > PTP_SHARE_CELLS) begin
        fail($sformatf(
             "port %0d PTP share took %0d cells with %0d held", c.port, cells, ptp_model[c.port]));
      end
      c.frame.ptp_held[c.port] = 1'b1;
      ptp_model[c.port] += cells;
    end
    if (!keep_rule(c) || c.frame.kept) begin
      return;
    end
    cells = share_cells(c.frame.len);
    if (c.ok) begin
      if (keep_model + cells > keep_limit(c)) begin
        fail($sformatf(
             "port %0d kept frame %0d of %0d cells past %0d with %0d kept",
             c.port,
             c.frame.id,
             cells,
             keep_limit(c),
             keep_model
             ));
      end
      c.frame.kept = 1'b1;
      keep_model += cells;
    end else if (keep_model + cells > keep_limit(c)) begin
      keep_refusals++;
    end
  endfunction

  // Whether every rule surely admits a copy. The reference holds copies until they have
  // left, so its counts are never below the buffer's, and only the kept cells of a frame
  // on its way to the free list can be missing from it.
  function automatic bit has_room(copy_c c);
    int port_cells;
    int limit;
    if (c.desc.cut || (cycle - flush_time[c.port] <= FLUSH_SLACK + 64)) begin
      return 1'b0;
    end
    if (c.sup_share) begin
      return (c.frame.len <= SUP_SHARE_BYTES) && (sup_model[c.port] < SUP_SHARE_COPIES);
    end
    if (ptp_queue(c.queue)) begin
      return (!ctx_copy(c) || (ctx_held(c.port) < PTP_CTX_COPIES)) && ptp_share_room(c);
    end
    port_cells = 0;
    for (int q = 0; q < MODEL_QUEUES; q++) begin
      foreach (model_q[c.port][q][i]) begin
        port_cells += keep_rule(model_q[c.port][q][i]) ? copy_cells(model_q[c.port][q][i]) : 0;
      end
    end
    foreach (open_rsv[i]) begin
      if (open_rsv[i].port == c.port) begin
        port_cells += keep_rule(open_rsv[i]) ? copy_cells(open_rsv[i]) : 0;
      end
    end
    if (cur_copy[c.port] != null) begin
      port_cells += keep_rule(cur_copy[c.port]) ? copy_cells(cur_copy[c.port]) : 0;
    end
    limit = c.cell_limit;
    return (c.queue_count < c.queue_limit) && (port_cells + copy_cells(c) <= limit)
        && (c.frame.kept || (keep_model + share_cells(c.frame.len) + FREE_LAG_CELLS
                             <= keep_limit(c)));
  endfunction

  // Frames and cells of the PTP share, for a copy of the PTP queue
  function automatic bit ptp_share_room(copy_c c);
    return (c.queue_count < PTP_QUEUE_FRAMES) && (c.desc.cut || c.frame.ptp_held[c.port]
        || (ptp_model[c.port] + share_cells(c.frame.len) + FREE_LAG_CELLS <= PTP_SHARE_CELLS));
  endfunction

  function automatic void post_rsv(copy_c c);
    action_c a;
    if (c.desc.ctx_valid) begin
      take_ctx(c);
    end
    a = new();
    a.kind = ACT_RSV;
    a.copy = c;
    act_q.push_back(a);
    if (c.desc.cut) begin
      cut_copies++;
    end
  endfunction

  function automatic void post_release(frame_c f);
    action_c a;
    a = new();
    a.kind = ACT_RELEASE;
    a.frame = f;
    act_q.push_back(a);
  endfunction

  // Directed phases run with no cancels, no commit delay and every reader stopped
  function automatic void quiet_rates();
    cancel_pct   = 0;
    commit_delay = 0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      ready_pct[p] = 0;
    end
  endfunction

  task automatic start_forwarder();
    stop  = 1'b0;
    abort = 1'b0;
    fork
      fwd_proc();
    join_none
  endtask

  task automatic fwd_proc();
    running++;
    while (!abort) begin
      if (fwd_hold) begin
        @(posedge clk);
        continue;
      end
      if (act_q.size() == 0) begin
        if (stop && (running == 1)) begin
          break;
        end
        @(posedge clk);
        continue;
      end
      if (act_q[0].kind == ACT_RELEASE) begin
        action_c a;
        a = act_q.pop_front();
        a.frame.released = 1'b1;
        release_valid  <= 1'b1;
        release_handle <= a.frame.handle;
        @(posedge clk);
        release_valid <= 1'b0;
        @(posedge clk);
      end else begin
        copy_c batch[$];
        int    size;
        size = 1 + $urandom_range(2);
        while ((act_q.size() != 0) && (act_q[0].kind == ACT_RSV) && (batch.size() < size)) begin
          action_c a;
          a = act_q.pop_front();
          batch.push_back(a.copy);
        end
        // drive each strobe once per cycle: a 0 and a 1 in the same time step are
        // not ordered alike by every simulator
        foreach (batch[i]) begin
          rsv_valid       <= 1'b1;
          rsv_req.port    <= port_e'(batch[i].port);
          rsv_req.prio    <= PRIO_W'(batch[i].prio);
          rsv_req.transit <= batch[i].transit;
          rsv_req.desc    <= batch[i].desc;
          rsv_issued.push_back(batch[i]);
          @(posedge clk);
        end
        rsv_valid <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        foreach (batch[i]) begin
          int gap;
          if (!batch[i].answered) begin
            fail("reservation not answered");
          end
          if (batch[i].ok) begin
            if (commit_hold) begin
              enq_cancel <= 1'b0;
              enq_commit <= 1'b0;
              while (commit_hold && !abort) begin
                @(posedge clk);
              end
            end
            gap = $urandom_range(commit_delay);
            if (gap != 0) begin
              enq_cancel <= 1'b0;
              enq_commit <= 1'b0;
              repeat (gap) @(posedge clk);
            end
            if ($urandom_range(99) < cancel_pct) begin
              enq_cancel <= 1'b1;
              enq_commit <= 1'b0;
            end else begin
              enq_cancel <= 1'b0;
              enq_commit <= 1'b1;
            end
            @(posedge clk);
          end
        end
        enq_cancel <= 1'b0;
        enq_commit <= 1'b0;
      end
    end
    rsv_valid <= 1'b0;
    enq_commit <= 1'b0;
    enq_cancel <= 1'b0;
    release_valid <= 1'b0;
    running--;
  endtask

  // ---------------------------------------------------------------------------
  // WRITERS
  // ---------------------------------------------------------------------------
  function automatic frame_c make_frame(int w);
    frame_c f;
    int     kind;
    f = new();
    f.id = frame_ids++;
    f.in_port = w;
    kind = $urandom_range(9);
    if (kind < 3) begin
      f.len = $urandom_range(127);
    end else if (kind < 6) begin
      f.len = 60 + $urandom_range(400);
    end else if (kind < 9) begin
      f.len = $urandom_range(2044);
    end else begin
      f.len = 2040 + $urandom_range(4);
    end
    if (f.len > len_max) begin
      f.len = len_max;
    end
    f.data = new[f.len];
    foreach (f.data[i]) begin
      f.data[i] = 8'($urandom);
    end
    f.bad = $urandom_range(99) < bad_pct;
    f.status = '0;
    if (f.bad) begin
      f.status = rx_status_t'($bits(rx_status_t)'(1) << $urandom_range($bits(rx_status_t) - 1));
    end
    f.stall = (w == int'(PORT_A)) && (f.len > 64) && ($urandom_range(99) < stall_pct);
    f.empty_tail = (f.len != 0) && (f.len % 8 == 0) && ($urandom_range(3) == 0);
    return f;
  endfunction

  function automatic rx_word_t frame_word(frame_c f, int index, int nwords);
    rx_word_t word;
    int       nbytes;
    word = '0;
    word.sof = (index == 0);
    word.eof = (index == nwords - 1);
    nbytes = f.len - 8 * index;
    if (nbytes > 8) begin
      nbytes = 8;
    end
    if (nbytes < 0) begin
      nbytes = 0;
    end
    word.nbytes = NBYTES_W'(nbytes);
    for (int b = 0; b < nbytes; b++) begin
      word.data[8*b+:8] = f.data[8*index+b];
    end
    // lanes past the frame carry junk that must never reach a copy
    for (int b = nbytes; b < 8; b++) begin
      word.data[8*b+:8] = 8'($urandom);
    end
    word.fnum = FNUM_W'(f.id);
    if (word.eof) begin
      word.status = f.status;
    end
    return word;
  endfunction

  // Admission must hold one maximum frame beyond the cells other open frames may
  // still take. Spares parked at idle writers are the only slack allowed.
  function automatic void check_admission(int w, bit admitted);
    int pool;
    int reserved;
    pool = int'(u_dut.u_cell_alloc.free_count_r) + int'(u_dut.u_cell_alloc.spare_total);
    reserved = 0;
    for (int o = 0; o < NUM_INGRESS; o++) begin
      if ((o != w) && (open_words[o] >= 0)) begin
        reserved += FRAME_RSV_CELLS - (open_words[o] + CELL_WORDS - 1) / CELL_WORDS;
      end
    end
    if (admitted && (pool - reserved < FRAME_RSV_CELLS)) begin
      fail($sformatf("writer %0d admitted with %0d cells beyond reservations", w, pool - reserved));
    end
    if (!admitted && (pool - reserved >= FRAME_RSV_CELLS + NUM_INGRESS - 1)) begin
      fail($sformatf("writer %0d dropped with %0d cells beyond reservations", w, pool - reserved));
    end
  endfunction

  task automatic writer_proc(int w);
    frame_c last;
    running++;
    while (!stop && !abort) begin
      frame_c f;
      int     nwords;
      bit     want    [NUM_EGRESS];
      bit     cut_done[NUM_EGRESS];
      int     gap;
      int     pace;

      // A forwarding engine decides a frame end long before the writer ends another
      // frame, so the frames in flight stay within their allowance.
      while (writer_gate && (last != null) && !last.released && !abort) begin
        @(posedge clk);
      end
      gap = (w <= int'(PORT_B)) ? 20 + $urandom_range(300) : $urandom_range(200);
      repeat (gap) @(posedge clk);
      if (stop || abort) begin
        break;
      end
      if ((w > int'(PORT_B)) && !local_on) begin
        continue;
      end

      f = make_frame(w);
      nwords = (f.len == 0) ? 1 : (f.len + 7) / 8;
      if (f.empty_tail) begin
        nwords++;
      end
      for (int p = 0; p < NUM_EGRESS; p++) begin
        want[p] = (p != w) && ($urandom_range(99) < copy_pct);
        cut_done[p] = 1'b0;
      end

      for (int i = 0; i < nwords; i++) begin
        drv_word[w]  <= frame_word(f, i, nwords);
        drv_valid[w] <= 1'b1;
        // sample in mid-cycle, where the ready and start strobes have settled
        forever begin
          @(negedge clk);
          if (wr_ready[w]) begin
            break;
          end
          if (wr_start[w]) begin
            fail($sformatf("writer %0d start without a fired word", w));
          end
        end
        // on abort the word still fires, then the writer stops in mid-frame
        if (abort) begin
          @(posedge clk);
          drv_valid[w] <= 1'b0;
          break;
        end

        if (i == 0) begin
          if (!wr_start[w]) begin
            fail($sformatf("writer %0d sof fired without start", w));
          end
          f.admitted = wr_admit[w];
          f.handle   = wr_handle[w];
          if (f.admitted) begin
            frame_at[f.handle] = f;
          end
          // a bad frame of one word is never stored and is no admission drop
          if ((nwords == 1) && (f.status != '0)) begin
            if (f.admitted || adm_drop[w]) begin
              fail($sformatf("writer %0d stored or dropped a one-word bad frame", w));
            end
          end else begin
            check_admission(w, f.admitted);
            if (adm_drop[w] == f.admitted) begin
              fail($sformatf("writer %0d admission drop strobe disagrees", w));
            end
            if (!f.admitted) begin
              adm_seen[w]++;
            end
          end
        end else if (wr_start[w]) begin
          fail($sformatf("writer %0d start on a later word", w));
        end
        @(posedge clk);

        // a forwarding engine cuts through to the other ring port at the header word
        // when that port is idle, and sends the rest after the frame end
        if (f.admitted && (i == HEADER_WORD) && (w <= int'(PORT_B))) begin
          int other;
          other = 1 - w;
          if (want[other] && egress_idle[other] && (($urandom_range(
                  99
              ) < cut_pct) || f.stall)) begin
            post_rsv(make_copy(f, other, 1'b1, 1'b1));
            cut_done[other] = 1'b1;
          end
        end
        // the reservation ends with the eof word, not after the pacing that follows it
        if (f.admitted) begin
          open_words[w] = (i == nwords - 1) ? -1 : i + 1;
        end

        // pacing: ring ports near 1 Gb/s, interlink and generator in bursts
        pace = 0;
        if (i == nwords - 1) begin
          pace = 1;
        end else if (f.stall && (i == 4)) begin
          pace = stall_pause;
        end else if (w <= int'(PORT_B)) begin
          pace = ring_gap_min + $urandom_range(ring_gap_span);
        end else if ($urandom_range(9) == 0) begin
          pace = $urandom_range(40);
        end
        if (pace != 0) begin
          drv_valid[w] <= 1'b0;
          repeat (pace) @(posedge clk);
        end
      end
      open_words[w] = -1;
      if (abort) begin
        break;
      end

      if (f.admitted) begin
        if (!f.bad) begin
          for (int p = 0; p < NUM_EGRESS; p++) begin
            if (want[p] && !cut_done[p]) begin
              post_rsv(make_copy(f, p, 1'b0, (w <= int'(PORT_B)) && (p <= int'(PORT_B))));
            end
          end
        end
        post_release(f);
        last = f;
      end
    end
    if (!abort) begin
      drv_valid[w] <= 1'b0;
    end
    running--;
  endtask

  // ---------------------------------------------------------------------------
  // FLUSH
  // ---------------------------------------------------------------------------
  task automatic flush_proc();
    running++;
    while (!stop && !abort) begin
      int p;
      int guard;
      repeat (500 + $urandom_range(3000)) @(posedge clk);
      if (stop || abort) begin
        break;
      end
      // rise while a reservation of that port waits for its commit, if there is one
      p = $urandom_range(NUM_EGRESS - 1);
      guard = $urandom_range(1) ? 0 : 2000;
      while ((open_rsv.size() == 0) && (guard < 2000) && !abort) begin
        @(posedge clk);
        guard++;
      end
      if (open_rsv.size() != 0) begin
        p = open_rsv[0].port;
      end
      egress_flush[p] <= 1'b1;
      repeat (20 + $urandom_range(100)) @(posedge clk);
      end_flush(p);
      repeat ($urandom_range(300)) @(posedge clk);
      egress_flush[p] <= 1'b0;
      @(posedge clk);
    end
    running--;
  endtask

  // Wait for the flushing port to go idle. By then the reader has ended every copy it
  // held or the flush has dropped it.
  task automatic end_flush(int p);
    int guard;
    guard = 0;
    @(negedge clk);
    while (!egress_idle[p] && !abort && (guard < 20_000)) begin
      @(negedge clk);
      guard++;
    end
    @(posedge clk);
    if (guard >= 20_000) begin
      fail($sformatf("port %0d not idle under flush", p));
    end
    for (int q = 0; q < MODEL_QUEUES; q++) begin
      if (!abort && (model_q[p][q].size() != 0)) begin
        fail($sformatf(
             "port %0d queue %0d idle under flush with %0d copies neither read nor dropped",
             p,
             q,
             model_q[p][q].size()
             ));
      end
      for (int i = 0; i < model_q[p][q].size(); i++) begin
        sup_count(model_q[p][q][i], -1);
      end
      model_q[p][q].delete();
    end
    for (int i = 0; i < flush_dropped[p].size(); i++) begin
      sup_count(flush_dropped[p][i], -1);
    end
    flush_dropped[p].delete();
  endtask

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  task automatic clear_model();
    act_q.delete();
    rsv_issued.delete();
    open_rsv.delete();
    lost_q.delete();
    for (int p = 0; p < NUM_EGRESS; p++) begin
      for (int q = 0; q < MODEL_QUEUES; q++) begin
        model_q[p][q].delete();
      end
      cur_copy[p] = null;
      rx_bytes[p].delete();
      sof_seen[p] = 1'b0;
      if (p < NUM_RING) begin
        sup_model[p]  = 0;
        sup_zero_r[p] = 1'b0;
      end
      flush_dropped[p].delete();
      for (int e = 0; e < PTP_CTX_ENTRIES; e++) begin
        ctx_owner[p][e] = null;
      end
      refusals[p] = 0;
      total_tail_drops += tail_drops[p];
      total_commit_drops += commit_drops[p];
      commit_drops[p] = 0;
      flushed[p] = 0;
      tail_drops[p] = 0;
    end
    keep_model = 0;
    ptp_model  = '{default: 0};
    frame_at   = '{default: null};
    for (int w = 0; w < NUM_INGRESS; w++) begin
      open_words[w] = -1;
      total_adm_drops += adm_drops[w];
      adm_drops[w] = 0;
      adm_seen[w]  = 0;
    end
  endtask

  task automatic idle_inputs();
    for (int w = 0; w < NUM_INGRESS; w++) begin
      drv_valid[w] <= 1'b0;
      drv_word[w]  <= '0;
    end
    rsv_valid      <= 1'b0;
    rsv_req        <= '0;
    enq_commit     <= 1'b0;
    enq_cancel     <= 1'b0;
    release_valid  <= 1'b0;
    release_handle <= '0;
    egress_flush   <= '0;
  endtask

  task automatic set_defaults();
    cfg = '0;
    cfg.speed_a = SPEED_1000;
    cfg.speed_b = SPEED_1000;
    cfg.port_en = '1;
    cfg.queue_frame_limit = QLIM_W'(64);
    cfg.port_cell_limit = QLIM_W'(192);
    for (int p = 0; p < NUM_EGRESS; p++) begin
      ready_pct[p] = 80;
    end
    bad_pct = 10;
    stall_pct = 0;
    copy_pct = 60;
    cut_pct = 70;
    cancel_pct = 10;
    flush_on = 1'b0;
    local_on = 1'b1;
    commit_delay = 3;
    ring_gap_min = 12;
    ring_gap_span = 14;
    stall_pause = STALL_PAUSE;
    len_max = 2044;
    prio_max = NUM_PRIO - 1;
    fwd_hold = 1'b0;
    commit_hold = 1'b0;
    writer_gate = 1'b1;
  endtask

  task automatic start_traffic();
    stop  = 1'b0;
    abort = 1'b0;
    for (int w = 0; w < NUM_INGRESS; w++) begin
      automatic int ww = w;
      fork
        writer_proc(ww);
      join_none
    end
    fork
      fwd_proc();
    join_none
    if (flush_on) begin
      fork
        flush_proc();
      join_none
    end
    #0;
  endtask

  task automatic check_all_free(string phase);
    int free_cells;
    int unfreed;
    free_cells = int'(u_dut.u_cell_alloc.free_count_r) + int'(u_dut.u_cell_alloc.spare_total);
    if ((free_cells != NUM_CELLS) || (u_dut.u_cell_alloc.alloc_count_r != '0)) begin
      fail($sformatf(
           "%s: %0d cells free, %0d allocated", phase, free_cells, u_dut.u_cell_alloc.alloc_count_r
           ));
    end
    unfreed = 0;
    foreach (held[c]) begin
      unfreed += int'(held[c]);
    end
    if (unfreed != 0) begin
      fail($sformatf("%s: %0d admitted frames never reported free", phase, unfreed));
    end
    if ((u_dut.keep_cells_r != '0) || (keep_model != 0)) begin
      fail($sformatf(
           "%s: %0d kept cells left, %0d in the reference", phase, u_dut.keep_cells_r, keep_model));
    end
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if ((u_dut.ptp_cells_r[p] != '0) || (ptp_model[p] != 0)) begin
        fail($sformatf(
             "%s: port %0d PTP share holds %0d cells, %0d in the reference",
             phase,
             p,
             u_dut.ptp_cells_r[p],
             ptp_model[p]
             ));
      end
    end
  endtask

  // Stop the sources, let every copy leave, then check the books.
  task automatic drain(string phase);
    int guard;
    bit empty;
    stop  = 1'b1;
    guard = 0;
    while ((running != 0) && (guard < DRAIN_CYCLES)) begin
      @(posedge clk);
      guard++;
    end
    for (int p = 0; p < NUM_EGRESS; p++) begin
      ready_pct[p] = 100;
    end
    do begin
      @(posedge clk);
      guard++;
      empty = (running == 0) && (open_rsv.size() == 0) && (&egress_idle);
      for (int p = 0; p < NUM_EGRESS; p++) begin
        for (int q = 0; q < MODEL_QUEUES; q++) begin
          empty &= model_q[p][q].size() == 0;
        end
        empty &= cur_copy[p] == null;
      end
    end while (!empty && (guard < DRAIN_CYCLES));
    if (!empty) begin
      fail($sformatf("%s: traffic did not drain", phase));
      for (int p = 0; p < NUM_EGRESS; p++) begin
        for (int q = 0; q < MODEL_QUEUES; q++) begin
          if (model_q[p][q].size() != 0) begin
            $display("  port %0d queue %0d holds %0d copies", p, q, model_q[p][q].size());
          end
        end
      end
    end
    repeat (3000) @(posedge clk);
    check_all_free(phase);
    for (int p = 0; p < NUM_EGRESS; p++) begin
      for (int e = 0; e < PTP_CTX_ENTRIES; e++) begin
        if (ctx_owner[p][e] != null) begin
          fail($sformatf(
               "%s: port %0d entry %0d of frame %0d neither read out nor lost",
               phase,
               p,
               e,
               ctx_owner[p][e].frame.id
               ));
        end
      end
    end
    for (int p = 0; p < NUM_EGRESS; p++) begin
      if (tail_drops[p] != refusals[p] + commit_drops[p] + flushed[p]) begin
        fail($sformatf(
             "%s: port %0d tail drops %0d, expected %0d + %0d + %0d",
             phase,
             p,
             tail_drops[p],
             refusals[p],
             commit_drops[p],
             flushed[p]
             ));
      end
    end
    for (int w = 0; w < NUM_INGRESS; w++) begin
      if (adm_drops[w] != adm_seen[w]) begin
        fail($sformatf(
             "%s: writer %0d admission drops %0d, seen %0d", phase, w, adm_drops[w], adm_seen[w]));
      end
    end
    $display("[%0d] %s: delivered A %0d B %0d C %0d, bad %0d/%0d/%0d, tail drops %0d/%0d/%0d,",
             cycle, phase, delivered[0], delivered[1], delivered[2], delivered_bad[0],
             delivered_bad[1], delivered_bad[2], tail_drops[0], tail_drops[1], tail_drops[2]);
    $display("    admission drops %0d/%0d/%0d/%0d, flushed %0d/%0d/%0d, frames freed %0d",
             adm_drops[0], adm_drops[1], adm_drops[2], adm_drops[3], flushed[0], flushed[1],
             flushed[2], frees);
    for (int p = 0; p < NUM_EGRESS; p++) begin
      delivered[p] = 0;
      delivered_bad[p] = 0;
    end
    clear_model();
  endtask

  task automatic run_phase(string phase, int cycles);
    $display("[%0d] phase %s", cycle, phase);
    start_traffic();
    repeat (cycles) @(posedge clk);
    drain(phase);
  endtask

  // ---------------------------------------------------------------------------
  // PRIORITY-7 RESERVE
  // ---------------------------------------------------------------------------
  function automatic frame_c fixed_frame(int w, int len);
    frame_c f;
    f = new();
    f.id = frame_ids++;
    f.in_port = w;
    f.len = len;
    f.data = new[len];
    foreach (f.data[i]) begin
      f.data[i] = 8'($urandom);
    end
    f.status = '0;
    return f;
  endfunction

  task automatic write_frame(int w, frame_c f);
    int nwords;
    nwords = (f.len + 7) / 8;
    @(posedge clk);
    for (int i = 0; i < nwords; i++) begin
      drv_word[w]  <= frame_word(f, i, nwords);
      drv_valid[w] <= 1'b1;
      do begin
        @(negedge clk);
      end while (!wr_ready[w]);
      if (i == 0) begin
        f.admitted = wr_admit[w];
        f.handle   = wr_handle[w];
        if (f.admitted) begin
          frame_at[f.handle] = f;
        end
      end
      @(posedge clk);
    end
    drv_valid[w] <= 1'b0;
  endtask

  // One copy at a given priority, answered before the next is asked. A frame has at most
  // one copy per port, so each copy takes a frame of its own.
  task automatic ask_copy(ref frame_c frames[$], input int port, int prio, output bit ok,
                          input frame_class_e cls = CLASS_PLAIN, input bit transit = 1'b0,
                          input bit ctx = 1'b0, input bit cut = 1'b0);
    frame_c f;
    copy_c  c;
    int     guard;
    f = frames.pop_front();
    c = make_copy(f, port, cut, transit);
    c.prio = prio;
    set_class(c, cls);
    c.desc.ctx_valid = ctx;
    post_rsv(c);
    guard = 0;
    while (!c.answered && (guard < 100)) begin
      @(posedge clk);
      guard++;
    end
    if (!c.answered) begin
      fail("reserve: reservation not answered");
    end
    ok = c.ok;
    repeat (8) @(posedge clk);
  endtask

  // Nothing is read, so the port counts stay exact: 8 cells per copy of a 1,000-byte frame.
  task automatic reserve_check();
    localparam int COPY_CELLS = 8;
    localparam int FRAMES = 5;
    frame_c frames  [$];
    frame_c copies_a[$];
    frame_c copies_b[$];
    bit     ok;
    $display("[%0d] phase priority-7 reserve", cycle);
    quiet_rates();
    // The limit changes at a falling edge and holds for two rising edges before any
    // request, so every flop and the assertions see the same value.
    repeat (2) @(posedge clk);
    @(negedge clk);
    cfg.port_cell_limit = QLIM_W'(PRIO7_RESERVE_CELLS + COPY_CELLS);
    start_forwarder();
    for (int n = 0; n < FRAMES; n++) begin
      frames.push_back(fixed_frame(int'(PORT_C), COPY_CELLS * CELL_BYTES - 24));
      write_frame(int'(PORT_C), frames[n]);
      if (!frames[n].admitted) begin
        fail("reserve: frame not admitted to an empty buffer");
      end
    end
    copies_a = frames;
    copies_b = frames;

    // below the reserve
    ask_copy(copies_a, int'(PORT_A), 0, ok);
    if (!ok) begin
      fail("reserve: priority-0 copy refused below the reserve");
    end

    // the reserve: priority 6 refused, priority 7 of the same size taken up to the limit
    ask_copy(copies_a, int'(PORT_A), 6, ok);
    if (ok) begin
      fail("reserve: priority-6 copy taken into the reserve");
    end
    ask_copy(copies_a, int'(PORT_A), 7, ok);
    if (!ok) begin
      fail("reserve: priority-7 copy refused where priority 6 was refused");
    end
    ask_copy(copies_a, int'(PORT_A), 7, ok);
    if (!ok) begin
      fail("reserve: priority-7 copy refused within PORT_CELL_LIMIT");
    end
    ask_copy(copies_a, int'(PORT_A), 7, ok);
    if (ok) begin
      fail("reserve: priority-7 copy taken over PORT_CELL_LIMIT");
    end

    // a limit below the reserve leaves priorities 0 to 6 no room on an empty port
    @(negedge clk);
    cfg.port_cell_limit = QLIM_W'(PRIO7_RESERVE_CELLS - 4);
    repeat (3) @(posedge clk);
    ask_copy(copies_b, int'(PORT_B), 6, ok);
    if (ok) begin
      fail("reserve: priority-6 copy taken with the limit below the reserve");
    end
    ask_copy(copies_b, int'(PORT_B), 7, ok);
    if (!ok) begin
      fail("reserve: priority-7 copy refused on an empty port");
    end

    foreach (frames[n]) begin
      post_release(frames[n]);
    end
    drain("priority-7 reserve");
  endtask

  // ---------------------------------------------------------------------------
  // PTP SHARE
  // ---------------------------------------------------------------------------
  // Priority 7 is refused at tiny limits while PTP copies still fill their own share.
  // Nothing is read, so the counts stay exact.
  task automatic ptp_share_check();
    localparam int BIG_CELLS = 8;
    frame_c frames[$];
    frame_c copies[$];
    bit     ok;
    int     taken;
    $display("[%0d] phase PTP share", cycle);
    quiet_rates();
    repeat (2) @(posedge clk);
    @(negedge clk);
    cfg.port_cell_limit = QLIM_W'(2);
    cfg.queue_frame_limit = QLIM_W'(1);
    start_forwarder();
    // three single cells for priority 7, three of 8 cells, then single cells
    for (int n = 0; n < 3; n++) begin
      frames.push_back(fixed_frame(int'(PORT_LOCAL), 60));
    end
    for (int n = 0; n < 3; n++) begin
      frames.push_back(fixed_frame(int'(PORT_LOCAL), BIG_CELLS * CELL_BYTES - 24));
    end
    for (int n = 0; n < PTP_SHARE_CELLS - 3 * BIG_CELLS + 2; n++) begin
      frames.push_back(fixed_frame(int'(PORT_LOCAL), 60));
    end
    foreach (frames[n]) begin
      write_frame(int'(PORT_LOCAL), frames[n]);
      if (!frames[n].admitted) begin
        fail("PTP share: frame not admitted to an empty buffer");
      end
    end
    copies = frames;

    // Priority 7 fills the cell limit and its queue. The reader takes the first copy off
    // the queue at once but holds its cells.
    for (int n = 0; n < 2; n++) begin
      ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PLAIN);
      if (!ok) begin
        fail("PTP share: priority-7 copy refused within the limits");
      end
    end
    ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PLAIN);
    if (ok) begin
      fail("PTP share: priority-7 copy taken over the limits");
    end

    // PTP copies up to the share: three of 8 cells, then single cells to 32
    taken = 0;
    for (int n = 0; n < 3; n++) begin
      ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PTP_GENERAL);
      taken += int'(ok);
    end
    if (taken != 3) begin
      fail($sformatf("PTP share: %0d of 3 large PTP copies taken past a full priority 7", taken));
    end
    taken = 0;
    for (int n = 0; n < PTP_SHARE_CELLS - 3 * BIG_CELLS; n++) begin
      ask_copy(copies, int'(PORT_A), 7, ok,
               (n % 3 == 0) ? CLASS_PTP_EVENT : ((n % 3 == 1) ? CLASS_PDELAY : CLASS_PTP_GENERAL));
      taken += int'(ok);
    end
    if (taken != PTP_SHARE_CELLS - 3 * BIG_CELLS) begin
      fail($sformatf(
           "PTP share: %0d of %0d single-cell PTP copies taken",
           taken,
           PTP_SHARE_CELLS - 3 * BIG_CELLS
           ));
    end
    // this one carries a context, and PTP_CTX_COPIES has room for it
    ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
    if (ok) begin
      fail("PTP share: PTP copy taken over its share of cells");
    end

    // port B untouched: priority 7 and PTP both taken
    ask_copy(copies, int'(PORT_B), 7, ok, CLASS_PTP_EVENT);
    if (!ok) begin
      fail("PTP share: PTP copy refused on another port");
    end

    // read everything, PTP first
    foreach (frames[n]) begin
      post_release(frames[n]);
    end
    drain("PTP share");
  endtask

  // ---------------------------------------------------------------------------
  // LOCAL TURN OF THE PTP QUEUE
  // ---------------------------------------------------------------------------
  // Port A holds nine transit and three local PTP copies behind a stalled reader. The
  // model checks that the local half gets a copy after every TRANSIT_RUN transit copies,
  // which happens twice while transit copies still wait.
  task automatic ptp_turn_check();
    localparam int TRANSIT_COPIES = 2 * TRANSIT_RUN + 1;
    localparam int LOCAL_COPIES = 3;
    frame_c frames       [$];
    frame_c copies       [$];
    bit     ok;
    int     turns_before;
    $display("[%0d] phase PTP local turn", cycle);
    quiet_rates();
    start_forwarder();
    for (int n = 0; n < 1 + TRANSIT_COPIES + LOCAL_COPIES; n++) begin
      frames.push_back(fixed_frame(int'(PORT_LOCAL), 60));
    end
    foreach (frames[n]) begin
      write_frame(int'(PORT_LOCAL), frames[n]);
      if (!frames[n].admitted) begin
        fail("PTP local turn: frame not admitted to an empty buffer");
      end
    end
    copies = frames;

    // the first copy fills the stalled reader, the rest wait in the two halves
    ask_copy(copies, int'(PORT_A), 0, ok);
    for (int n = 0; n < LOCAL_COPIES; n++) begin
      ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PTP_EVENT, 1'b0);
      if (!ok) begin
        fail("PTP local turn: local PTP copy refused");
      end
    end
    for (int n = 0; n < TRANSIT_COPIES; n++) begin
      ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PTP_EVENT, 1'b1);
      if (!ok) begin
        fail("PTP local turn: transit PTP copy refused");
      end
    end
    repeat (PRIO_SLACK + 10) @(posedge clk);
    turns_before = local_turns[PORT_A];
    foreach (frames[n]) begin
      post_release(frames[n]);
    end
    ready_pct[PORT_A] = 100;
    drain("PTP local turn");
    if (local_turns[PORT_A] - turns_before != 2) begin
      fail($sformatf(
           "PTP local turn: %0d local turns, expected 2", local_turns[PORT_A] - turns_before));
    end
  endtask

  // ---------------------------------------------------------------------------
  // PTP COPIES WITH A CONTEXT
  // ---------------------------------------------------------------------------
  // Port A stops reading. It takes PTP_CTX_COPIES store-and-forward PTP copies with a
  // context entry and refuses the next, while a cut-through copy, copies without a context
  // and copies to B and C are still taken. A cancel on B and the reads on A give their
  // copies back.
  task automatic ctx_copies_check();
    frame_c frames[$];
    frame_c copies[$];
    frame_c ring  [$];
    frame_c ring_frame;
    bit     ok;
    int     taken;
    $display("[%0d] phase PTP copies with a context", cycle);
    quiet_rates();
    start_forwarder();
    ring_frame = fixed_frame(int'(PORT_B), 60);
    write_frame(int'(PORT_B), ring_frame);
    ring.push_back(ring_frame);
    // one frame per store-and-forward copy asked below
    for (int n = 0; n < 3 * PTP_CTX_COPIES + 8; n++) begin
      frames.push_back(fixed_frame(int'(PORT_LOCAL), 60));
      write_frame(int'(PORT_LOCAL), frames[n]);
    end
    foreach (frames[n]) begin
      if (!frames[n].admitted) begin
        fail("context copies: frame not admitted to an empty buffer");
      end
    end
    copies = frames;

    // a cut-through copy is not counted
    ask_copy(ring, int'(PORT_A), 7, ok, CLASS_PTP_EVENT, 1'b1, 1'b1, 1'b1);
    if (!ok) begin
      fail("context copies: cut-through copy refused on an idle port");
    end

    taken = 0;
    for (int n = 0; n < PTP_CTX_COPIES; n++) begin
      ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PTP_EVENT, n % 2, 1'b1);
      taken += int'(ok);
    end
    if (taken != PTP_CTX_COPIES) begin
      fail($sformatf("context copies: %0d of %0d copies taken on A", taken, PTP_CTX_COPIES));
    end
    ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
    if (ok) begin
      fail("context copies: copy taken on A past the limit");
    end

    // copies without a context, and copies to the other ports
    ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PTP_EVENT, 1'b1, 1'b0);
    if (!ok) begin
      fail("context copies: event copy without a context refused on A");
    end
    ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PLAIN);
    if (!ok) begin
      fail("context copies: priority-7 copy refused on A");
    end
    ask_copy(copies, int'(PORT_B), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
    if (!ok) begin
      fail("context copies: copy refused on B");
    end
    ask_copy(copies, int'(PORT_C), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
    if (!ok) begin
      fail("context copies: copy refused on C");
    end

    // a cancelled copy gives its place back
    cancel_pct = 100;
    ask_copy(copies, int'(PORT_B), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
    cancel_pct = 0;
    if (!ok) begin
      fail("context copies: copy to be cancelled refused on B");
    end
    taken = 0;
    for (int n = 1; n < PTP_CTX_COPIES; n++) begin
      ask_copy(copies, int'(PORT_B), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
      taken += int'(ok);
    end
    if (taken != PTP_CTX_COPIES - 1) begin
      fail($sformatf(
           "context copies: %0d of %0d copies taken on B after a cancel",
           taken,
           PTP_CTX_COPIES - 1
           ));
    end
    ask_copy(copies, int'(PORT_B), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
    if (ok) begin
      fail("context copies: copy taken on B past the limit");
    end

    // A reads everything, then takes the full number again
    ready_pct[PORT_A] = 100;
    begin
      int guard;
      guard = 0;
      @(negedge clk);
      while (!(egress_idle[PORT_A] && (cur_copy[PORT_A] == null)) && (guard < 20_000)) begin
        @(negedge clk);
        guard++;
      end
      if (guard >= 20_000) begin
        fail("context copies: port A did not empty");
      end
    end
    ready_pct[PORT_A] = 0;
    taken = 0;
    for (int n = 0; n < PTP_CTX_COPIES; n++) begin
      ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
      taken += int'(ok);
    end
    if (taken != PTP_CTX_COPIES) begin
      fail($sformatf(
           "context copies: %0d of %0d copies taken on A after its reads", taken, PTP_CTX_COPIES));
    end
    ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
    if (ok) begin
      fail("context copies: copy taken on A past the limit after its reads");
    end

    post_release(ring_frame);
    foreach (frames[n]) begin
      post_release(frames[n]);
    end
    drain("PTP copies with a context");
  endtask

  // ---------------------------------------------------------------------------
  // PTP COPIES LOST TO A FLUSH
  // ---------------------------------------------------------------------------
  // Port C stops reading with QUEUED PTP copies with a context, the first of them in its
  // reader. Its flush refuses one more and drops the others once the reader has ended the
  // first. A copy to B is answered, then B flushes before the forwarder commits it. The
  // monitor checks the lost strobe of every one of them.
  task automatic ctx_flush_check();
    localparam int QUEUED = 4;
    frame_c frames[$];
    frame_c copies[$];
    bit     ok;
    int     drops_before;
    int     guard;
    $display("[%0d] phase PTP copies lost to a flush", cycle);
    quiet_rates();
    start_forwarder();
    for (int n = 0; n < QUEUED + 2; n++) begin
      frames.push_back(fixed_frame(int'(PORT_LOCAL), 60));
      write_frame(int'(PORT_LOCAL), frames[n]);
      if (!frames[n].admitted) begin
        fail("flush losses: frame not admitted to an empty buffer");
      end
    end
    copies = frames;

    // queued copies, and one refused by the flushing port
    for (int n = 0; n < QUEUED; n++) begin
      ask_copy(copies, int'(PORT_C), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
      if (!ok) begin
        fail("flush losses: copy refused on an idle port");
      end
    end
    drops_before = losses[LOST_FLUSH_DROP];
    egress_flush[PORT_C] <= 1'b1;
    repeat (2) @(posedge clk);
    ask_copy(copies, int'(PORT_C), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
    if (ok) begin
      fail("flush losses: copy taken on a flushing port");
    end
    ready_pct[PORT_C] = 100;
    end_flush(int'(PORT_C));
    egress_flush[PORT_C] <= 1'b0;
    if (losses[LOST_FLUSH_DROP] - drops_before != QUEUED - 1) begin
      fail($sformatf(
           "flush losses: %0d of %0d queued copies dropped",
           losses[LOST_FLUSH_DROP] - drops_before,
           QUEUED - 1
           ));
    end

    // a commit into a flush
    drops_before = losses[LOST_COMMIT_FLUSH];
    commit_hold = 1'b1;
    ask_copy(copies, int'(PORT_B), 7, ok, CLASS_PTP_EVENT, 1'b0, 1'b1);
    if (!ok) begin
      fail("flush losses: copy refused on an idle port");
    end
    egress_flush[PORT_B] <= 1'b1;
    @(posedge clk);
    commit_hold = 1'b0;
    guard = 0;
    while ((open_rsv.size() != 0) && (guard < 100)) begin
      @(posedge clk);
      guard++;
    end
    if (losses[LOST_COMMIT_FLUSH] - drops_before != 1) begin
      fail("flush losses: commit on B not given back under its flush");
    end
    end_flush(int'(PORT_B));
    egress_flush[PORT_B] <= 1'b0;

    foreach (frames[n]) begin
      post_release(frames[n]);
    end
    drain("PTP copies lost to a flush");
  endtask

  // ---------------------------------------------------------------------------
  // SUPERVISION COPIES HELD
  // ---------------------------------------------------------------------------
  task automatic sup_held_check();
    frame_c frames[$];
    frame_c copies[$];
    frame_c other [$];
    bit     ok;
    $display("[%0d] phase supervision copies held", cycle);
    quiet_rates();
    start_forwarder();
    for (int n = 0; n < 4; n++) begin
      frames.push_back(fixed_frame(int'(PORT_LOCAL), 60));
      write_frame(int'(PORT_LOCAL), frames[n]);
    end
    frames.push_back(fixed_frame(int'(PORT_C), 60));
    write_frame(int'(PORT_C), frames[4]);
    other.push_back(frames[4]);
    copies = frames[0:3];

    // a supervision frame from the interlink does not count
    ask_copy(other, int'(PORT_A), 7, ok, CLASS_SUPERVISION);
    if (!ok || (sup_held != '0)) begin
      fail($sformatf("sup held: interlink supervision copy shows %b", sup_held));
    end
    ask_copy(copies, int'(PORT_A), 7, ok, CLASS_SUPERVISION);
    if (!ok || (sup_held != 2'b01)) begin
      fail($sformatf("sup held: one copy on A shows %b", sup_held));
    end

    // a cancelled copy lets go at once
    cancel_pct = 100;
    ask_copy(copies, int'(PORT_B), 7, ok, CLASS_SUPERVISION);
    cancel_pct = 0;
    if (!ok || (sup_held != 2'b01)) begin
      fail($sformatf("sup held: cancelled copy on B shows %b", sup_held));
    end

    ask_copy(copies, int'(PORT_B), 7, ok, CLASS_SUPERVISION);
    if (!ok || (sup_held != 2'b11)) begin
      fail($sformatf("sup held: copies on A and B show %b", sup_held));
    end

    // read A only
    ready_pct[PORT_A] = 100;
    repeat (400) @(posedge clk);
    if (sup_held != 2'b10) begin
      fail($sformatf("sup held: A read, B waiting shows %b", sup_held));
    end
    foreach (frames[n]) begin
      post_release(frames[n]);
    end
    drain("supervision copies held");
    if (sup_held != '0) begin
      fail($sformatf("sup held: %b after the drain", sup_held));
    end
  endtask

  // ---------------------------------------------------------------------------
  // SUPERVISION QUEUE AND SHARE
  // ---------------------------------------------------------------------------
  // Port A holds priority-7 copies behind a stalled reader. Supervision copies of the local
  // writer take their share of two copies whatever the port limits say, a third and a long
  // one are refused, and once the reader runs the queue model checks that both leave
  // ahead of the waiting priority-7 copies.
  task automatic sup_queue_check();
    frame_c frames[$];
    frame_c copies[$];
    frame_c big   [$];
    frame_c long_frame;
    bit     ok;
    $display("[%0d] phase supervision queue", cycle);
    quiet_rates();
    repeat (2) @(posedge clk);
    @(negedge clk);
    cfg.port_cell_limit = QLIM_W'(3);
    cfg.queue_frame_limit = QLIM_W'(3);
    start_forwarder();
    for (int n = 0; n < 7; n++) begin
      frames.push_back(fixed_frame(int'(PORT_LOCAL), 60));
      write_frame(int'(PORT_LOCAL), frames[n]);
    end
    long_frame = fixed_frame(int'(PORT_LOCAL), SUP_SHARE_BYTES + 1);
    write_frame(int'(PORT_LOCAL), long_frame);
    big.push_back(long_frame);
    copies = frames;

    // the first copy fills the stalled reader, two more wait in priority 7, the limits full
    for (int n = 0; n < 3; n++) begin
      ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PLAIN);
      if (!ok) begin
        fail("sup queue: priority-7 copy refused within the limits");
      end
    end
    ask_copy(copies, int'(PORT_A), 7, ok, CLASS_PLAIN);
    if (ok) begin
      fail("sup queue: priority-7 copy taken over the limits");
    end

    // the share takes two copies past full limits, and no third or long one
    for (int n = 0; n < SUP_SHARE_COPIES; n++) begin
      ask_copy(copies, int'(PORT_A), 0, ok, CLASS_SUPERVISION);
      if (!ok) begin
        fail($sformatf("sup queue: supervision copy %0d refused within its share", n));
      end
    end
    ask_copy(copies, int'(PORT_A), 0, ok, CLASS_SUPERVISION);
    if (ok) begin
      fail("sup queue: third supervision copy taken");
    end
    ask_copy(big, int'(PORT_B), 0, ok, CLASS_SUPERVISION);
    if (ok) begin
      fail("sup queue: supervision copy of more than one cell taken");
    end
    repeat (PRIO_SLACK + 10) @(posedge clk);

    foreach (frames[n]) begin
      post_release(frames[n]);
    end
    post_release(long_frame);
    ready_pct[PORT_A] = 100;
    drain("supervision queue");
  endtask

  // ---------------------------------------------------------------------------
  // CONGESTION
  // ---------------------------------------------------------------------------
  // Nothing is read until the kept cells have refused frames. No frame may be dropped at
  // admission, and every refusal must have a cause in the reference: the kept cells, a
  // port limit, or the PTP or supervision share.
  task automatic congest_check(string phase, int queue_limit, int cell_limit);
    int guard;
    int refusals_before;
    cfg.queue_frame_limit = QLIM_W'(queue_limit);
    cfg.port_cell_limit = QLIM_W'(cell_limit);
    copy_pct = 90;
    bad_pct = 0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      ready_pct[p] = 0;
    end
    check_room = 1'b1;
    refusals_before = keep_refusals;
    $display("[%0d] phase %s", cycle, phase);
    repeat (2) @(posedge clk);
    start_traffic();
    guard = 0;
    while ((keep_refusals - refusals_before < 20) && (guard < 200_000)) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 200_000) begin
      fail($sformatf("%s: the kept cells refused no frame", phase));
    end
    for (int w = 0; w < NUM_INGRESS; w++) begin
      if (adm_drops[w] != 0) begin
        fail($sformatf("%s: writer %0d dropped %0d frames at admission", phase, w, adm_drops[w]));
      end
    end
    for (int p = 0; p < NUM_EGRESS; p++) begin
      ready_pct[p] = 70;
    end
    repeat (5000) @(posedge clk);
    drain(phase);
    check_room = 1'b0;
    $display("    refused by the kept cells %0d", keep_refusals - refusals_before);
  endtask

  // ---------------------------------------------------------------------------
  // FRAMES IN FLIGHT PAST THEIR ALLOWANCE
  // ---------------------------------------------------------------------------
  // The forwarding side stops deciding while the writers go on, so ended frames pile up
  // undecided until the buffer drops frames at admission. Each drop must leave fewer
  // than one maximum frame beyond the open reservations (check_admission), and the
  // buffer's own assertion finds the frames in flight past their allowance.
  task automatic flight_check();
    int guard;
    $display("[%0d] phase frames in flight", cycle);
    fwd_hold = 1'b1;
    writer_gate = 1'b0;
    start_traffic();
    guard = 0;
    while ((adm_drops[0] + adm_drops[1] + adm_drops[2] + adm_drops[3] < 20)
           && (guard < 200_000)) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 200_000) begin
      fail("frames in flight: no admission drop");
    end
    fwd_hold = 1'b0;
    drain("frames in flight");
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    cycle = 0;
    errors = 0;
    frame_ids = 0;
    frees = 0;
    losses = '{default: 0};
    running = 0;
    rd_ready = '0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      flush_time[p] = -1000;
    end
    set_defaults();
    idle_inputs();
    clear_model();
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_all_free("reset");

    // mixed traffic
    run_phase("random", 40_000);

    // tail drops on small limits
    cfg.queue_frame_limit = QLIM_W'(2);
    cfg.port_cell_limit = QLIM_W'(24);
    copy_pct = 90;
    prio_max = 1;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      ready_pct[p] = 30;
    end
    $display("[%0d] phase small limits", cycle);
    start_traffic();
    repeat (10_000) @(posedge clk);
    // limits lowered below the occupancy drop nothing already queued
    @(negedge clk);
    cfg.queue_frame_limit = QLIM_W'(1);
    cfg.port_cell_limit   = QLIM_W'(4);
    repeat (8_000) @(posedge clk);
    @(negedge clk);
    cfg.queue_frame_limit = QLIM_W'(2);
    cfg.port_cell_limit   = QLIM_W'(24);
    repeat (12_000) @(posedge clk);
    drain("small limits");
    set_defaults();

    reserve_check();
    set_defaults();

    ptp_share_check();
    set_defaults();

    ptp_turn_check();
    set_defaults();

    ctx_copies_check();
    set_defaults();

    ctx_flush_check();
    set_defaults();

    sup_held_check();
    set_defaults();

    sup_queue_check();
    set_defaults();

    // all three egress ports congested, with the reset limits and the largest ones
    congest_check("congested, reset limits", 64, 192);
    set_defaults();
    congest_check("congested, largest limits", 1023, 1023);
    set_defaults();

    flight_check();
    set_defaults();

    // egress flush under traffic
    flush_on = 1'b1;
    commit_delay = 60;
    run_phase("flush", 80_000);
    set_defaults();

    // writer stall under cut-through readers
    stall_pct = 40;
    cut_pct   = 100;
    local_on  = 1'b0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      ready_pct[p] = 100;
    end
    copy_pct = 100;
    run_phase("stall", 120_000);
    if (stall_cuts == 0) begin
      fail("stall: no cut-through copy ended by the stall timer");
    end
    set_defaults();

    // stall timer at 100 Mb/s, where a word takes about 246 cycles
    cfg.speed_a = SPEED_100;
    cfg.speed_b = SPEED_100;
    ring_gap_min = 220;
    ring_gap_span = 40;
    stall_pause = 1600;
    len_max = 300;
    stall_pct = 50;
    cut_pct = 100;
    copy_pct = 100;
    local_on = 1'b0;
    for (int p = 0; p < NUM_EGRESS; p++) begin
      ready_pct[p] = 100;
    end
    begin
      int cuts_before;
      cuts_before = stall_cuts;
      run_phase("stall 100M", 150_000);
      if (stall_cuts == cuts_before) begin
        fail("stall 100M: no cut-through copy ended by the stall timer");
      end
    end
    set_defaults();

    // reset in mid-traffic
    $display("[%0d] phase reset", cycle);
    start_traffic();
    repeat (15_000 + $urandom_range(5000)) @(posedge clk);
    abort = 1'b1;
    while (running != 0) begin
      @(posedge clk);
    end
    rst_n <= 1'b0;
    idle_inputs();
    repeat (5) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    @(posedge clk);
    check_all_free("reset in traffic");
    run_phase("after reset", 30_000);

    $display("[%0d] frames %0d, copies delivered %0d, commits %0d, cancels %0d, cut %0d", cycle,
             frame_ids, total_delivered, commits, cancels, cut_copies);
    $display("    stall cuts %0d, admission drops %0d, tail drops %0d, commits under flush %0d",
             stall_cuts, total_adm_drops, total_tail_drops, total_commit_drops);
    $display("    copies with a context lost: refused by the PTP share %0d, PTP_CTX_COPIES %0d,",
             losses[LOST_SHARE], losses[LOST_CTX_COPIES]);
    $display("    a flush %0d, another rule %0d, cancelled %0d, committed into a flush %0d,",
             losses[LOST_FLUSHING], losses[LOST_REFUSED], losses[LOST_CANCEL],
             losses[LOST_COMMIT_FLUSH]);
    $display("    dropped by a flush %0d", losses[LOST_FLUSH_DROP]);
    for (int k = 0; k < LOSS_KINDS; k++) begin
      loss_e kind;
      kind = loss_e'(k);
      if ((kind != LOST_REFUSED) && (losses[k] == 0)) begin
        fail($sformatf("no copy with a context lost by %s", kind.name()));
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_bqm failed");
    end
    $finish;
  end

endmodule

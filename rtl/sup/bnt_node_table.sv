// Node table: 64 sets of four ways keyed on MAC, with learning, aging scans and software reads.
module bnt_node_table
  import bnt_pkg::*;
  import bnt_node_table_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic       [             23:0] i_tick_cycles,
    input  logic       [NODE_FORGET_W-1:0] i_node_forget,
    input  logic       [NODE_FORGET_W-1:0] i_path_forget,
    input  nt_learn_t  [     NUM_RING-1:0] i_learn,
    input  logic       [     NUM_RING-1:0] i_learn_valid,
    input  nt_cmd_t                        i_cmd,
    output logic                           o_busy,
    output nt_result_t                     o_result,
    output logic       [ NODE_COUNT_W-1:0] o_node_count,
    output logic                           o_tick,
    output node_ev_t                       o_ev
);

  localparam int WAYS = NODE_WAYS;
  localparam int WAY_W = NT_WAY_W;
  localparam int SET_W = NODE_SET_W;
  localparam int AGE_W = NODE_TICK_W;
  localparam int PENDING_W = NODE_COUNT_W;
  localparam int SET_BITS = $bits(nt_set_t);
  localparam logic [SET_W-1:0] LAST_SET = '1;
  localparam logic [AGE_W-1:0] AGE_CAP = AGE_W'(1) << (AGE_W - 1);

  typedef logic [WAYS-1:0] way_vec_t;
  typedef logic [WAYS-1:0][NUM_RING-1:0][AGE_W-1:0] way_age_t;
  typedef logic [WAYS-1:0][NUM_RING-1:0] way_path_t;

  // ---------------------------------------------------------------------------
  // NODE TICK
  // ---------------------------------------------------------------------------
  logic                     tick_on_r;
  logic [             23:0] tick_limit_r;
  logic [             23:0] tick_count_r;
  logic                     tick;
  logic                     tick_r;
  logic [        AGE_W-1:0] now_r;
  logic [NODE_FORGET_W-1:0] node_forget_r;
  logic [NODE_FORGET_W-1:0] path_forget_r;

  assign tick = tick_on_r && (tick_count_r >= tick_limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_on_r     <= 1'b0;
      tick_limit_r  <= '0;
      tick_count_r  <= '0;
      tick_r        <= 1'b0;
      now_r         <= '0;
      node_forget_r <= '0;
      path_forget_r <= '0;
    end else begin
      tick_on_r     <= (i_tick_cycles != '0);
      tick_limit_r  <= i_tick_cycles - 24'd1;
      tick_count_r  <= (tick || !tick_on_r) ? '0 : tick_count_r + 24'd1;
      tick_r        <= tick;
      node_forget_r <= i_node_forget;
      path_forget_r <= i_path_forget;
      if (tick) begin
        now_r <= now_r + 1'b1;
      end
    end
  end

  assign o_tick = tick_r;

  // ---------------------------------------------------------------------------
  // RESET CLEAR
  // ---------------------------------------------------------------------------
  nt_state_e             state_r;
  logic      [SET_W-1:0] clear_set_r;
  logic                  clearing;

  assign clearing = (state_r == NT_CLEAR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= NT_CLEAR;
      clear_set_r <= '0;
    end else if (clearing) begin
      clear_set_r <= clear_set_r + 1'b1;
      if (clear_set_r == LAST_SET) begin
        state_r <= NT_RUN;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  // Learns wait in one register per port, a command in its own, and the scan
  // walks the sets after each tick. Every other cycle is an issue slot, taken
  // by the first of the older learn, the younger learn, the command and the
  // scan. Learns of one cycle go A first.
  logic                                slot_r;
  logic                                issue;
  logic      [NUM_RING-1:0]            learn_pending_r;
  nt_learn_t [NUM_RING-1:0]            learn_r;
  logic      [NUM_RING-1:0][SET_W-1:0] learn_set_r;
  logic      [NUM_RING-1:0]            learn_take;
  logic      [NUM_RING-1:0]            learn_stay;
  logic                                learn_b_first;
  logic                                b_first_r;  // learn B waits longer than learn A
  logic                                cmd_start;
  logic                                cmd_pending_r;
  logic                                cmd_take;
  nt_op_e                              cmd_op_r;
  logic      [   SET_W-1:0]            cmd_set_r;
  logic      [   WAY_W-1:0]            cmd_way_r;
  logic      [   MAC_W-1:0]            cmd_mac_r;
  logic                                busy_r;
  logic                                cmd_done;
  logic                                scan_active_r;
  logic      [   SET_W-1:0]            scan_set_r;
  logic                                scan_take;

  assign issue = slot_r && !clearing;
  assign learn_b_first = learn_pending_r[1] && (!learn_pending_r[0] || b_first_r);
  assign learn_take[0] = issue && learn_pending_r[0] && !learn_b_first;
  assign learn_take[1] = issue && learn_b_first;
  assign learn_stay = learn_pending_r & ~learn_take;
  assign cmd_take = issue && cmd_pending_r && (learn_pending_r == '0);
  assign scan_take = issue && scan_active_r && (learn_pending_r == '0) && !cmd_pending_r;
  assign cmd_start = !clearing && !busy_r && (i_cmd.read_index || i_cmd.read_mac);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r          <= 1'b0;
      learn_pending_r <= '0;
      learn_r         <= '0;
      learn_set_r     <= '0;
      b_first_r       <= 1'b0;
    end else begin
      slot_r    <= !slot_r;
      b_first_r <= learn_stay[1] && (learn_stay[0] ? b_first_r : 1'b1);
      for (int p = 0; p < NUM_RING; p++) begin
        if (clearing) begin
          learn_pending_r[p] <= 1'b0;
        end else if (i_learn_valid[p]) begin
          learn_pending_r[p] <= 1'b1;
          learn_r[p]         <= i_learn[p];
          learn_set_r[p]     <= node_set(i_learn[p].mac);
        end else if (learn_take[p]) begin
          learn_pending_r[p] <= 1'b0;
        end
      end
    end
  end

  // Software command. READ_INDEX wins when both bits are written together.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      cmd_pending_r <= 1'b0;
      cmd_op_r      <= NT_OP_READ_INDEX;
      cmd_set_r     <= '0;
      cmd_way_r     <= '0;
      cmd_mac_r     <= '0;
    end else begin
      if (cmd_start) begin
        busy_r        <= 1'b1;
        cmd_pending_r <= 1'b1;
        cmd_op_r      <= i_cmd.read_index ? NT_OP_READ_INDEX : NT_OP_READ_MAC;
        cmd_set_r     <= i_cmd.read_index ? i_cmd.index[WAY_W+:SET_W] : node_set(i_cmd.mac);
        cmd_way_r     <= i_cmd.index[WAY_W-1:0];
        cmd_mac_r     <= i_cmd.mac;
      end else begin
        if (cmd_take) begin
          cmd_pending_r <= 1'b0;
        end
        if (cmd_done) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  assign o_busy = busy_r || clearing || cmd_start;

  // Aging scan, restarted by every tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_active_r <= 1'b0;
      scan_set_r    <= '0;
    end else if (clearing) begin
      scan_active_r <= 1'b0;
    end else if (tick_r) begin
      scan_active_r <= 1'b1;
      scan_set_r    <= '0;
    end else if (scan_take) begin
      scan_set_r <= scan_set_r + 1'b1;
      if (scan_set_r == LAST_SET) begin
        scan_active_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 1, ISSUE AND RAM READ
  // ---------------------------------------------------------------------------
  // An operation is issued in a slot cycle, reads its set in the next cycle
  // and writes it back six cycles after issue, again in a slot cycle, so a
  // read never meets a write. The two operations ahead of it write after its
  // read: the older one is merged from the write stage in stage 2, the newer
  // one from the hold stage in stage 3.
  nt_op_t              issue_op;
  nt_op_t              s1_r;
  nt_op_t              s2_r;
  nt_op_t              s3_r;
  nt_op_t              s4_r;
  logic                s5_valid_r;
  logic                s5_we_r;
  logic    [SET_W-1:0] s5_set_r;
  nt_set_t             s5_data_r;
  logic                s6_we_r;
  logic                s6_valid_r;
  logic    [SET_W-1:0] s6_set_r;
  nt_set_t             s6_data_r;

  always_comb begin
    issue_op       = '0;
    issue_op.valid = (learn_take != '0) || cmd_take || scan_take;
    issue_op.now   = now_r;
    if (learn_take[0]) begin
      issue_op.op    = NT_OP_LEARN;
      issue_op.path  = 1'b0;
      issue_op.set   = learn_set_r[0];
      issue_op.learn = learn_r[0];
    end else if (learn_take[1]) begin
      issue_op.op    = NT_OP_LEARN;
      issue_op.path  = 1'b1;
      issue_op.set   = learn_set_r[1];
      issue_op.learn = learn_r[1];
    end else if (cmd_take) begin
      issue_op.op        = cmd_op_r;
      issue_op.set       = cmd_set_r;
      issue_op.way       = cmd_way_r;
      issue_op.learn.mac = cmd_mac_r;
    end else begin
      issue_op.op  = NT_OP_SCAN;
      issue_op.set = scan_set_r;
    end
  end

  logic                ram_en;
  logic                ram_we;
  logic [   SET_W-1:0] ram_addr;
  logic [SET_BITS-1:0] ram_wdata;
  logic [SET_BITS-1:0] ram_rdata;

  assign ram_we    = clearing || s6_we_r;
  assign ram_en    = ram_we || s1_r.valid;
  assign ram_addr  = clearing ? clear_set_r : (s6_we_r ? s6_set_r : s1_r.set);
  assign ram_wdata = clearing ? '0 : s6_data_r;

  bnt_ram_sp #(
      .DEPTH(NODE_SETS),
      .WIDTH(SET_BITS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // STAGE 2, MERGE OF THE WRITE STAGE
  // ---------------------------------------------------------------------------
  logic    s2_merge_r;  // stage 6 holds this set in the stage 2 cycle
  logic    s3_forward_r;  // stage 5 holds this set in the stage 3 cycle
  nt_set_t s3_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r         <= '0;
      s2_r         <= '0;
      s2_merge_r   <= 1'b0;
      s3_r         <= '0;
      s3_forward_r <= 1'b0;
      s3_data_r    <= '0;
    end else begin
      s1_r         <= issue_op;
      s2_r         <= s1_r;
      s2_merge_r   <= s5_valid_r && (s5_set_r == s1_r.set);
      s3_r         <= s2_r;
      s3_forward_r <= s4_r.valid && (s4_r.set == s2_r.set);
      s3_data_r    <= s2_merge_r ? s6_data_r : nt_set_t'(ram_rdata);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3, FORWARD, MATCH, AGES AND INCREMENTS
  // ---------------------------------------------------------------------------
  nt_set_t                              s3_set;
  way_vec_t                             s3_match;
  way_age_t                             s3_age;
  logic     [WAYS-1:0][NT_FRAMES_W-1:0] s3_inc;

  assign s3_set = s3_forward_r ? s5_data_r : s3_data_r;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      s3_match[w] = (s3_set[w].mac == s3_r.learn.mac);
      s3_inc[w]   = s3_set[w].count[s3_r.path] + NT_FRAMES_W'(1);
      for (int p = 0; p < NUM_RING; p++) begin
        s3_age[w][p] = s3_r.now - s3_set[w].stamp[p];
      end
    end
  end

  nt_set_t                              s4_data_r;
  way_vec_t                             s4_match_r;
  way_age_t                             s4_age_r;
  logic     [WAYS-1:0][NT_FRAMES_W-1:0] s4_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_r       <= '0;
      s4_data_r  <= '0;
      s4_match_r <= '0;
      s4_age_r   <= '0;
      s4_inc_r   <= '0;
    end else begin
      s4_r       <= s3_r;
      s4_data_r  <= s3_set;
      s4_match_r <= s3_match;
      s4_age_r   <= s3_age;
      s4_inc_r   <= s3_inc;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4, DECIDE
  // ---------------------------------------------------------------------------
  way_vec_t              hit_vec;
  logic                  hit;
  logic      [WAY_W-1:0] hit_way;
  logic                  any_free;
  logic      [WAY_W-1:0] free_way;
  logic      [WAY_W-1:0] learn_way;
  way_path_t             node_old;  // older than NODE_FORGET
  way_path_t             path_old;  // older than PATH_FORGET
  way_vec_t              remove;
  way_path_t             lost;  // path lost while the other path stays alive
  logic                  learn_op;
  logic                  scan_op;
  logic                  read_op;
  logic                  added;
  logic                  full;
  nt_set_t               learned_set;
  nt_set_t               scanned_set;
  nt_entry_t             learn_entry;

  assign learn_op = s4_r.valid && (s4_r.op == NT_OP_LEARN);
  assign scan_op  = s4_r.valid && (s4_r.op == NT_OP_SCAN);
  assign read_op  = s4_r.valid && ((s4_r.op == NT_OP_READ_INDEX) || (s4_r.op == NT_OP_READ_MAC));

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      hit_vec[w] = s4_data_r[w].valid && s4_match_r[w];
      for (int p = 0; p < NUM_RING; p++) begin
        node_old[w][p] = s4_age_r[w][p] > AGE_W'(node_forget_r);
        path_old[w][p] = s4_age_r[w][p] > AGE_W'(path_forget_r);
      end
    end
  end

  assign hit = (hit_vec != '0);

  // Lowest hit and lowest free way
  always_comb begin
    hit_way  = '0;
    any_free = 1'b0;
    free_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (hit_vec[w]) begin
        hit_way = WAY_W'(w);
      end
      if (!s4_data_r[w].valid) begin
        any_free = 1'b1;
        free_way = WAY_W'(w);
      end
    end
  end

  assign learn_way = hit ? hit_way : free_way;
  assign added = learn_op && !hit && any_free;
  assign full = learn_op && !hit && !any_free;

  // Learn
  always_comb begin
    learn_entry = hit ? s4_data_r[learn_way] : '0;
    learn_entry.valid = 1'b1;
    learn_entry.mac = s4_r.learn.mac;
    if (!hit || s4_r.learn.sup) begin
      learn_entry.node_type = s4_r.learn.node_type;
    end
    learn_entry.seen[s4_r.path] = 1'b1;
    learn_entry.alive[s4_r.path] = 1'b1;
    learn_entry.count[s4_r.path] = hit ? s4_inc_r[learn_way] : NT_FRAMES_W'(1);
    learn_entry.stamp[s4_r.path] = s4_r.now;

    learned_set = s4_data_r;
    if (hit || any_free) begin
      learned_set[learn_way] = learn_entry;
    end
  end

  // Scan. A stamp of a path silent for 2^16 ticks or more is pulled up to
  // that age at every scan, so the age never wraps and a node whose other
  // path stays alive keeps its silent path old.
  always_comb begin
    scanned_set = s4_data_r;
    for (int w = 0; w < WAYS; w++) begin
      remove[w] = s4_data_r[w].valid && (!s4_data_r[w].seen[0] || node_old[w][0])
          && (!s4_data_r[w].seen[1] || node_old[w][1]);
      for (int p = 0; p < NUM_RING; p++) begin
        lost[w][p] = s4_data_r[w].valid && !remove[w] && s4_data_r[w].alive[p] && path_old[w][p]
            && s4_data_r[w].alive[1-p] && !path_old[w][1-p];
        if (path_old[w][p]) begin
          scanned_set[w].alive[p] = 1'b0;
        end
        if (s4_age_r[w][p] >= AGE_CAP) begin
          scanned_set[w].stamp[p] = s4_r.now - AGE_CAP;
        end
      end
      if (remove[w]) begin
        scanned_set[w].valid = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ RESULT
  // ---------------------------------------------------------------------------
  nt_result_t             result;
  nt_result_t             result_r;
  logic                   read_found;
  logic       [WAY_W-1:0] read_way;

  assign read_way   = (s4_r.op == NT_OP_READ_INDEX) ? s4_r.way : hit_way;
  assign read_found = (s4_r.op == NT_OP_READ_INDEX) ? s4_data_r[read_way].valid : hit;
  assign cmd_done   = read_op;

  always_comb begin
    result = '0;
    if (read_found) begin
      result.found     = 1'b1;
      result.index     = {s4_r.set, read_way};
      result.node_type = s4_data_r[read_way].node_type;
      result.alive     = s4_data_r[read_way].alive;
      result.seen      = s4_data_r[read_way].seen;
      result.mac       = s4_data_r[read_way].mac;
      for (int p = 0; p < NUM_RING; p++) begin
        if (s4_data_r[read_way].seen[p]) begin
          result.count[p] = s4_data_r[read_way].count[p];
          result.age[p]   = s4_age_r[read_way][p][AGE_W-1] ? AGE_CAP : s4_age_r[read_way][p];
        end
      end
    end else if (s4_r.op == NT_OP_READ_MAC) begin
      result.index = {s4_r.set, WAY_W'(0)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
    end else if (read_op) begin
      result_r <= result;
    end
  end

  assign o_result = result_r;

  // ---------------------------------------------------------------------------
  // STAGES 5 AND 6, HOLD AND RAM WRITE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
      s5_we_r    <= 1'b0;
      s5_set_r   <= '0;
      s5_data_r  <= '0;
      s6_valid_r <= 1'b0;
      s6_we_r    <= 1'b0;
      s6_set_r   <= '0;
      s6_data_r  <= '0;
    end else begin
      s5_valid_r <= s4_r.valid;
      s5_we_r    <= scan_op || (learn_op && !full);
      s5_set_r   <= s4_r.set;
      s5_data_r  <= scan_op ? scanned_set : (learn_op ? learned_set : s4_data_r);
      s6_valid_r <= s5_valid_r;
      s6_we_r    <= s5_we_r;
      s6_set_r   <= s5_set_r;
      s6_data_r  <= s5_data_r;
    end
  end

  // ---------------------------------------------------------------------------
  // NODE COUNT AND EVENTS
  // ---------------------------------------------------------------------------
  // A scan can remove or lose paths of all four ways at once. Those events
  // queue in counters and leave as one strobe per cycle.
  logic     [             2:0]                remove_count;
  logic     [    NUM_RING-1:0][          2:0] lost_count;
  logic     [NODE_COUNT_W-1:0]                node_count_r;
  logic     [   PENDING_W-1:0]                removed_pending_r;
  logic     [    NUM_RING-1:0][PENDING_W-1:0] lost_pending_r;
  node_ev_t                                   ev_r;

  always_comb begin
    remove_count = '0;
    lost_count   = '0;
    if (scan_op) begin
      for (int w = 0; w < WAYS; w++) begin
        remove_count = remove_count + 3'(remove[w]);
        for (int p = 0; p < NUM_RING; p++) begin
          lost_count[p] = lost_count[p] + 3'(lost[w][p]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_count_r      <= '0;
      removed_pending_r <= '0;
      lost_pending_r    <= '0;
      ev_r              <= '0;
    end else begin
      node_count_r <= node_count_r + NODE_COUNT_W'(added) - NODE_COUNT_W'(remove_count);
      removed_pending_r <= removed_pending_r - PENDING_W'(removed_pending_r != '0)
          + PENDING_W'(remove_count);
      ev_r.added <= added;
      ev_r.full <= full;
      ev_r.removed <= (removed_pending_r != '0);
      for (int p = 0; p < NUM_RING; p++) begin
        lost_pending_r[p] <= lost_pending_r[p] - PENDING_W'(lost_pending_r[p] != '0)
            + PENDING_W'(lost_count[p]);
        ev_r.path_lost[p] <= (lost_pending_r[p] != '0);
      end
    end
  end

  assign o_node_count = node_count_r;
  assign o_ev = ev_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Slots
  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_r.valid |-> !s6_we_r && !clearing);
  a_issue_every_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_r.valid |=> !s1_r.valid);
  a_write_has_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s6_we_r |-> s6_valid_r);

  // Interface: a port learns at most once per issue of its previous learn
  a_learn_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_learn_valid & learn_pending_r & ~learn_take) == '0);

  // Table contents
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (learn_op || (read_op && s4_r.op == NT_OP_READ_MAC)) |-> $onehot0(
      hit_vec
  ));
  function automatic logic unique_macs(nt_set_t set);
    unique_macs = 1'b1;
    for (int a = 0; a < WAYS; a++) begin
      for (int b = a + 1; b < WAYS; b++) begin
        if (set[a].valid && set[b].valid && set[a].mac == set[b].mac) unique_macs = 1'b0;
      end
    end
  endfunction

  a_set_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s6_we_r |-> unique_macs(s6_data_r));
  a_node_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_count_r <= NODE_COUNT_W'(256));
  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      removed_pending_r <= PENDING_W'(256) && lost_pending_r[0] <= PENDING_W'(256)
      && lost_pending_r[1] <= PENDING_W'(256));

  // Result changes only when a command ends, and a command ends within 32 cycles
  logic [5:0] busy_cycles_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy_r) begin
      busy_cycles_r <= '0;
    end else if (busy_cycles_r != '1) begin
      busy_cycles_r <= busy_cycles_r + 1'b1;
    end
  end

  a_result_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      result_r
  ) |-> $fell(
      busy_r
  ));
  a_command_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_cycles_r < 6'd32);
  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_done |-> busy_r && !cmd_pending_r);

  // A scan ends within 256 cycles of its tick
  logic [8:0] scan_cycles_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || tick_r) begin
      scan_cycles_r <= '0;
    end else if (scan_cycles_r != '1) begin
      scan_cycles_r <= scan_cycles_r + 1'b1;
    end
  end

  a_scan_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (scan_op && s4_r.set == LAST_SET) |-> scan_cycles_r < 9'd256);

  // Control state known out of reset
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        state_r,
        slot_r,
        learn_pending_r,
        cmd_pending_r,
        busy_r,
        scan_active_r,
        s1_r.valid,
        s4_r.valid,
        s6_we_r,
        node_count_r,
        ev_r
      }
  ));
`endif

endmodule

// Every domain reset alone in mid-frame, between frames and with a transfer in the first cycle
// after it, the PTP units busy in the first of each
class test_reset_cover extends tb_test;
  localparam int MID_FRAME = 0;
  localparam int BETWEEN = 1;
  localparam int FIRST_CYCLE = 2;
  localparam int CNT_PTP_SYNC_HELD = 0;
  localparam int CNT_PTP_FU_MATCHED = 1;
  localparam int CNT_PTP_FU_TIMEOUT = 2;

  string domains[5] = '{"core", "A rx", "A tx", "B rx", "B tx"};
  string bin_names[3] = '{"mid-frame", "between frames", "transfer in the first cycle after"};
  bit hit[5][3];
  bit busy[5];
  int seq = 0;
  bit [15:0] ptp_seq = 16'h0400;
  bit follow_pending = 0;
  bit core_held;
  bit core_open[2];

  task automatic configure_node();
    env.configure(MODE_DANH);
    env.wait_reboot();
    ptp_configure(env, 3'b010, 2'b11, 200);
    env.reg_write(REG_PDELAY_INTERVAL, 200);
    env.reg_write(REG_PDELAY_TIMEOUT, 190);
  endtask

  function automatic tb_ptp_msg sync_msg(bit two_step, int port);
    tb_ptp_msg m = new();
    m.msg = MSG_SYNC;
    m.two_step = two_step;
    m.seq = ptp_seq++;
    m.src = {64'h0200_00FF_FE00_9001, 16'h1};
    m.sa = 48'h0200_0000_9001;
    m.hsr = port != PORT_C;
    m.hsr_seq = 16'h8000 + m.seq;
    m.ts = ptp_time($time / 1000 + 2_000_000_000);
    return m;
  endfunction

  function tb_frame send_msg(int port, tb_ptp_msg m, int flags);
    tb_frame frame = new(build_ptp(m));
    frame.flags = flags;
    if (port == PORT_C) env.send_c(frame);
    else env.send_ring(port, frame);
    return frame;
  endfunction

  // A held two-step Sync from A whose Follow_Up comes 100 us later, and a Sync from C behind a
  // long frame to B, a two-step port, so that its report is owed while the long frame leaves.
  // Pdelay runs on A and B with nobody answering, every 200 us with a time-out of 190 us, so a
  // request waits for its response most of the time.
  task automatic make_busy();
    tb_ptp_msg sync = sync_msg(1, PORT_A);
    tb_ptp_msg follow;
    tb_frame frame;
    follow = new();
    follow.msg = MSG_FOLLOW_UP;
    follow.seq = sync.seq;
    follow.src = sync.src;
    follow.sa = sync.sa;
    follow.hsr = 1;
    follow.hsr_seq = sync.hsr_seq + 16'h4000;
    follow.ts = sync.ts;
    frame = plain_frame(LOCAL_SA + 7, BROADCAST, 1400);
    frame.flags = FL_UNSURE;
    env.send_c(frame);
    void'(send_msg(PORT_C, sync_msg(0, PORT_C), FL_UNSURE));
    frame = send_msg(PORT_A, sync, FL_UNSURE);
    wait (frame.sfd_in_ps != 0);
    env.delay_ns(2000);
    follow_pending = 1;
    fork
      begin
        env.delay_ns(100_000);
        void'(send_msg(PORT_A, follow, FL_UNSURE));
        follow_pending = 0;
      end
    join_none
  endtask

  // Pdelay_Req frames leaving each ring port, seen at the transmit pins
  longint last_request_ps[2] = '{-1, -1};

  task automatic request_tap(int port);
    virtual tb_gmii_if vif = env.gmii[port];
    bytes_t octets;
    bit was_en = 0;
    bit low_half = 1;
    bit [3:0] low = 0;
    longint start_ps = 0;
    forever begin
      @(negedge vif.tx_clk);
      if (vif.tx_en === 1'b1) begin
        if (!was_en) begin
          octets.delete();
          low_half = 1;
          start_ps = $time;
        end
        was_en = 1;
        if (vif.speed == 0) octets.push_back(vif.txd);
        else if (low_half) begin
          low = vif.txd[3:0];
          low_half = 0;
        end else begin
          octets.push_back({vif.txd[3:0], low});
          low_half = 1;
        end
      end else if (was_en) begin
        was_en = 0;
        // Preamble, then an untagged frame: EtherType at 20, messageType at 22
        if (octets.size() > 24 && {octets[20], octets[21]} == 16'h88F7 && octets[22][3:0] == 2)
          last_request_ps[port] = start_ps;
      end
    end
  endtask

  // Held Syncs from the PTP counters, and the last Pdelay_Req of each port, which stays open for
  // PDELAY_TIMEOUT because nobody answers
  task automatic busy_now(output bit held, output bit open[2], output longint marks[3]);
    bit [31:0] value;
    longint count[3];
    int k_held[3] = '{CNT_PTP_SYNC_HELD, CNT_PTP_FU_MATCHED, CNT_PTP_FU_TIMEOUT};
    foreach (k_held[i]) begin
      env.reg_read(REG_PTP_CNT + 4 * k_held[i], value);
      count[i] = value;
    end
    held = count[0] > count[1] + count[2];
    marks[0] = count[0];
    for (int port = 0; port < 2; port++) begin
      marks[1 + port] = last_request_ps[port];
      open[port] = last_request_ps[port] >= 0 && $time - last_request_ps[port] < 180_000_000;
    end
  endtask

  function void background(int count);
    tb_frame frame;
    for (int n = 0; n < count; n++) begin
      frame = ring_frame(REMOTE_SA + n % 3, 16'(seq++), BROADCAST, tb_rand::range(60, 900));
      frame.flags = FL_UNSURE;
      env.send_ring(n % 2, frame);
      if (n % 3 == 0) begin
        frame = plain_frame(LOCAL_SA, BROADCAST, tb_rand::range(60, 500));
        frame.flags = FL_UNSURE;
        env.send_c(frame);
      end
    end
  endfunction

  // Frames to one port from the other ring port and the interlink while its transmit side is in
  // reset, so that a copy waits when the crossing comes back
  function void feed_port(int port, int count);
    tb_frame frame;
    for (int n = 0; n < count; n++) begin
      frame = ring_frame(REMOTE_SA + 4, 16'(seq++), OTHER_DA, 300);
      frame.flags = FL_UNSURE;
      env.send_ring(1 - port, frame);
      frame = plain_frame(LOCAL_SA + 3, BROADCAST, 200);
      frame.flags = FL_UNSURE;
      env.send_c(frame);
    end
  endfunction

  // RECEIVE RESETS
  task automatic rx_reset(int which, int bin);
    int port = (which - 1) / 2;
    virtual tb_gmii_if vif = env.gmii[port];
    tb_frame frame;
    bit sent = 0;
    case (bin)
      MID_FRAME: begin
        frame = ring_frame(REMOTE_SA + 1, 16'(seq++), BROADCAST, 1400);
        frame.to_model = 0;
        env.send_ring(port, frame);
        wait (frame.sfd_in_ps != 0);
        env.delay_ns(port == 0 ? 2000 : 3000);
        @(posedge vif.rx_clk);
        hit[which][bin] = vif.rx_dv === 1'b1;
        env.pulse_reset(which, 4);
        env.scoreboard.ingress(port, frame.bytes, ST_TRUNC, $time, FL_UNSURE);
      end
      BETWEEN: begin
        env.phy[port].wait_idle();
        env.delay_ns(2000);
        @(posedge vif.rx_clk);
        hit[which][bin] = vif.rx_dv === 1'b0;
        env.pulse_reset(which, 4);
      end
      default: begin
        // The preamble starts in the first receive cycle after the reset. The frame is ignored
        // whole, because the crossing is not yet active again.
        env.phy[port].wait_idle();
        env.delay_ns(2000);
        frame = ring_frame(REMOTE_SA + 2, 16'(seq++), BROADCAST, 200);
        frame.to_model = 0;
        fork
          env.pulse_reset(which, 8);
          begin
            wait (vif.rx_rst_n === 1'b0);
            repeat (7) @(posedge vif.rx_clk);
            env.phy[port].idle_bytes = 100;
            env.phy[port].send(frame);
            sent = 1;
          end
          begin
            wait (vif.rx_rst_n === 1'b0);
            wait (vif.rx_rst_n === 1'b1);
            @(posedge vif.rx_clk);
            hit[which][bin] = vif.rx_dv === 1'b1;
          end
        join
        wait (sent);
      end
    endcase
  endtask

  // TRANSMIT RESETS
  task automatic tx_reset(int which, int bin);
    int port = (which - 2) / 2;
    virtual tb_gmii_if vif = env.gmii[port];
    tb_frame frame;
    env.phy[port].cut_allowed = 1;
    case (bin)
      MID_FRAME: begin
        int run_cycles = 0;
        frame = ring_frame(REMOTE_SA + 1, 16'(seq++), OTHER_DA, 1400);
        frame.flags = FL_UNSURE;
        env.send_ring(1 - port, frame);
        wait (frame.sfd_in_ps != 0);
        // Into a frame that has been on the wire for 2 us
        while (run_cycles < 250) begin
          @(posedge vif.tx_clk);
          run_cycles = vif.tx_en === 1'b1 ? run_cycles + 1 : 0;
        end
        hit[which][bin] = vif.tx_en === 1'b1;
        bnt_model_tx_reset(port, 1);
        env.pulse_reset(which, 40);
        bnt_model_tx_reset(port, 0);
      end
      BETWEEN: begin
        env.wait_sent();
        env.delay_ns(20_000);
        do @(posedge vif.tx_clk); while (vif.tx_en === 1'b1);
        hit[which][bin] = vif.tx_en === 1'b0;
        bnt_model_tx_reset(port, 1);
        env.pulse_reset(which, 40);
        bnt_model_tx_reset(port, 0);
      end
      default: begin
        // Copies keep arriving during the reset, so one waits when it ends. The MAC must send
        // nothing while its crossing is inactive, and the first copy once it is active again.
        longint release_cycle;
        int low = 0;
        int reset_cycles = port == 0 ? 200 : 300;
        feed_port(port, 4);
        wait (env.gmii[1 - port].rx_dv === 1'b1);
        env.delay_ns(300);
        // Copies decided while the crossing is inactive are dropped, so short frames from the
        // interlink keep coming across the end of the reset and its 32-cycle crossing restart
        fork
          begin
            tb_frame late;
            env.delay_ns(8 * reset_cycles - 200);
            for (int n = 0; n < 12; n++) begin
              late = plain_frame(LOCAL_SA + 5, BROADCAST, 60);
              late.flags = FL_UNSURE;
              env.send_c(late);
              env.delay_ns(100);
            end
          end
        join_none
        bnt_model_tx_reset(port, 1);
        env.pulse_reset(which, reset_cycles);
        bnt_model_tx_reset(port, 0);
        release_cycle = 0;
        while (vif.tx_en !== 1'b1 && release_cycle < 400) begin
          @(posedge vif.tx_clk);
          release_cycle++;
          if (vif.tx_en !== 1'b1) low++;
        end
        hit[which][bin] = vif.tx_en === 1'b1 && low >= 1;
        $display("%t %s: first frame after the reset starts %0d transmit cycles after it ended",
                 $time, domains[which], release_cycle);
      end
    endcase
  endtask

  // CORE RESETS
  task automatic core_reset(int bin);
    virtual tb_gmii_if vif = env.gmii[0];
    tb_frame frame;
    int cycles = 0;
    bit [31:0] id;
    env.phy[0].cut_allowed = 1;
    env.phy[1].cut_allowed = 1;
    env.sink.cut_allowed = 1;
    case (bin)
      MID_FRAME: begin
        frame = ring_frame(REMOTE_SA + 1, 16'(seq++), BROADCAST, 1400);
        frame.to_model = 0;
        env.send_ring(PORT_A, frame);
        wait (frame.sfd_in_ps != 0);
        env.delay_ns(2000);
        begin
          longint marks[3];
          busy_now(core_held, core_open, marks);
        end
        @(posedge env.core.clk);
        hit[0][bin] = vif.rx_dv === 1'b1 && env.gmii[1].tx_en === 1'b1;
        env.pulse_reset(0, 16);
        bnt_model_time($time);
        bnt_model_core_reset();
        env.phy[0].wait_idle();
      end
      BETWEEN: begin
        env.wait_sent();
        env.delay_ns(30_000);
        // Pdelay requests keep going out, so wait for a cycle with every interface quiet
        do @(posedge env.core.clk);
        while (env.gmii[0].tx_en === 1'b1 || env.gmii[1].tx_en === 1'b1 ||
               env.gmii[0].rx_dv === 1'b1 || env.gmii[1].rx_dv === 1'b1);
        hit[0][bin] = vif.rx_dv !== 1'b1 && env.gmii[1].rx_dv !== 1'b1 &&
            env.gmii[0].tx_en !== 1'b1 && env.gmii[1].tx_en !== 1'b1 &&
            env.source.vif.tvalid !== 1'b1 && env.sink.vif.tvalid !== 1'b1;
        env.pulse_reset(0, 16);
        bnt_model_time($time);
        bnt_model_core_reset();
      end
      default: begin
        // An AXI4-Lite read and an interlink beat wait for the first cycle after the reset
        @(posedge env.core.clk);
        #100;
        env.core.rst_n = 0;
        bnt_model_time($time);
        bnt_model_core_reset();
        repeat (24) @(posedge env.core.clk);
        frame = plain_frame(LOCAL_SA + 2, BROADCAST, 100);
        frame.flags = FL_UNSURE;
        env.source.tx_queue.put(frame);
        #100;
        env.core.rst_n = 1;
        env.axil.vif.araddr = 16'(REG_ID);
        env.axil.vif.arvalid = 1;
        env.axil.vif.rready = 1;
        // The edge after the release is the first to sample the reset high, and the handshake
        // of the first cycle after the reset is sampled at the edge after that
        @(posedge env.core.clk);
        @(posedge env.core.clk);
        hit[0][bin] = env.axil.vif.arvalid === 1'b1 && env.axil.vif.arready === 1'b1;
        $display("%t core reset: first cycle after it, AR valid %0d ready %0d, interlink tvalid %0d tready %0d",
                 $time, env.axil.vif.arvalid, env.axil.vif.arready, env.source.vif.tvalid,
                 env.source.vif.tready);
        if (!hit[0][bin]) begin
          #1;
          while (env.axil.vif.arready !== 1'b1 && cycles < 1000) begin
            @(negedge env.core.clk);
            cycles++;
          end
          @(posedge env.core.clk);
        end
        #100;
        env.axil.vif.arvalid = 0;
        while (env.axil.vif.rvalid !== 1'b1 && cycles < 1000) begin
          @(negedge env.core.clk);
          cycles++;
        end
        id = env.axil.vif.rdata;
        @(posedge env.core.clk);
        #100;
        env.axil.vif.rready = 0;
        if (id != 32'h424E_5448)
          env.scoreboard.error($sformatf("ID read in the first cycle after core reset: %h", id));
      end
    endcase
    env.delay_ns(2000);
    bnt_model_flush_expect();
    env.wait_sent();
    env.delay_ns(20_000);
    bnt_model_time($time);
    bnt_model_core_reset();
    bnt_model_flush_expect();
    configure_node();
  endtask

  // After each reset the node works as before: frames checked strictly, and a two-step Sync
  // from A folded with its Follow_Up
  task automatic recovery(string name);
    bit [31:0] count_before;
    bit [31:0] count_after;
    tb_frame frame;
    tb_ptp_msg sync;
    tb_ptp_msg follow;
    // The late Follow_Up of the held Sync must not fall into the count below
    wait (!follow_pending);
    env.phy[PORT_A].wait_idle();
    env.delay_ns(5000);
    env.reg_read(REG_PTP_CNT + 4 * CNT_PTP_FU_MATCHED, count_before);
    for (int n = 0; n < 8; n++) begin
      frame = ring_frame(REMOTE_SA + 5, 16'(seq++), n % 2 ? BROADCAST : env.own_mac,
                         tb_rand::range(60, 700));
      frame.gap = 150;
      env.send_ring(n % 2, frame);
      env.phy[n%2].wait_idle();
      if (n % 4 == 0) begin
        env.send_c(plain_frame(LOCAL_SA + 1, BROADCAST, tb_rand::range(60, 400)));
        env.source.wait_idle();
      end
    end
    sync = sync_msg(1, PORT_A);
    follow = new();
    follow.msg = MSG_FOLLOW_UP;
    follow.seq = sync.seq;
    follow.src = sync.src;
    follow.sa = sync.sa;
    follow.hsr = 1;
    follow.hsr_seq = sync.hsr_seq + 16'h4000;
    follow.ts = sync.ts;
    void'(send_msg(PORT_A, sync, 0));
    env.delay_ns(2000);
    void'(send_msg(PORT_A, follow, 0));
    env.delay_ns(20_000);
    env.drain(100);
    env.reg_read(REG_PTP_CNT + 4 * CNT_PTP_FU_MATCHED, count_after);
    if (count_after != count_before + 1)
      env.scoreboard.error($sformatf("%s: FU_MATCHED went from %0d to %0d over one Sync and its Follow_Up",
                                     name, count_before, count_after));
  endtask

  // Peer delay requests still go out of both ports
  task automatic pdelay_alive();
    bit [31:0] count_before[2];
    bit [31:0] value;
    for (int port = 0; port < 2; port++)
      env.reg_read(REG_PTP_CNT + 4 * pdelay_counter(port, 0), count_before[port]);
    env.delay_ns(250_000);
    for (int port = 0; port < 2; port++) begin
      env.reg_read(REG_PTP_CNT + 4 * pdelay_counter(port, 0), value);
      if (value == count_before[port])
        env.scoreboard.error($sformatf("no Pdelay_Req from %s over 250 us after the resets",
                                       port_name(port)));
    end
  endtask

  task run();
    int order[5] = '{1, 3, 2, 4, 0};
    int missing = 0;
    env.reset_all();
    configure_node();
    fork
      request_tap(PORT_A);
      request_tap(PORT_B);
    join_none

    foreach (order[i]) begin
      int which = order[i];
      for (int bin = 0; bin < 3; bin++) begin
        string name = $sformatf("%s reset %s", domains[which], bin_names[bin]);
        bit held = 0;
        bit pdelay = 0;
        bit open[2];
        longint marks[3];
        $display("%t %s", $time, name);
        background(12);
        env.delay_ns(tb_rand::range(2000, 5000));
        if (bin == MID_FRAME) begin
          // Start right after a Pdelay_Req, so the exchange is still open at the reset
          for (int wait_us = 0; wait_us < 2000; wait_us++) begin
            if ((last_request_ps[0] >= 0 && $time - last_request_ps[0] < 20_000_000)
                || (last_request_ps[1] >= 0 && $time - last_request_ps[1] < 20_000_000)) break;
            env.delay_ns(1000);
          end
          make_busy();
          busy_now(held, open, marks);
          pdelay = open[0] || open[1];
        end
        case (which)
          0: core_reset(bin);
          1, 3: rx_reset(which, bin);
          default: tx_reset(which, bin);
        endcase
        // Outside the core, the PTP units keep their state through the reset, so a Sync still
        // held and a Pdelay request of one port still open with the same counts were so during it
        if (bin == MID_FRAME) begin
          if (which == 0) begin
            held = core_held;
            pdelay = core_open[0] || core_open[1];
          end else begin
            bit held_after;
            bit open_after[2];
            longint marks_after[3];
            busy_now(held_after, open_after, marks_after);
            held = held && held_after && marks_after[0] == marks[0];
            pdelay = 0;
            for (int port = 0; port < 2; port++)
              if (open[port] && open_after[port] && marks_after[1 + port] == marks[1 + port])
                pdelay = 1;
          end
          busy[which] = held && pdelay;
          $display("%t %s: held Sync %0d, Pdelay exchange open %0d (A %0d, B %0d before the reset), Sync from C behind a long frame to B",
                   $time, name, held, pdelay, open[0], open[1]);
        end
        env.wait_sent();
        env.delay_ns(40_000);
        env.drain(100, 10);
        env.phy[0].cut_allowed = 0;
        env.phy[1].cut_allowed = 0;
        env.sink.cut_allowed = 0;
        env.reg_write(REG_CTRL, 1);
        recovery(name);
        env.check_counters(0);
      end
    end

    pdelay_alive();
    env.drain(100);
    env.check_counters(0);

    foreach (hit[which]) begin
      for (int bin = 0; bin < 3; bin++) begin
        $display("COVER reset %-5s %-34s %s", domains[which], bin_names[bin], hit[which][bin] ? "hit" : "MISSED");
        if (!hit[which][bin]) missing++;
      end
      $display("COVER reset %-5s with the PTP units busy        %s", domains[which],
               busy[which] ? "hit" : "MISSED");
      if (!busy[which]) missing++;
    end
    if (missing != 0) env.scoreboard.error($sformatf("%0d reset cover bins missed", missing));
  endtask
endclass

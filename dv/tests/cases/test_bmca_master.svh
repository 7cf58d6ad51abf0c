// With no foreign master the node leaves LISTENING and becomes master on A and B: one-step Syncs
// on A, two-step Syncs with Follow_Ups on B, and Announces of its own dataset. Every message is
// checked here and decoded by the capture check.
class test_bmca_master extends tb_test;
  localparam int SYNC_US = 125;
  localparam int ANNOUNCE_US = 250;
  localparam int EGRESS_BOUND_PS = 1500;  // transmit synchronizer and quantization

  virtual tb_clock_if vif;
  tb_clock_history history;
  int syncs[2];
  int follow_ups;
  int announces[2];

  tb_tod_t pending_sync;
  longint pending_seq = -1;
  int checked[2];
  int missed = 0;

  // The time of day at an SFD is only kept for a few microseconds, so every frame is checked
  // soon after it leaves
  task automatic watch_egress();
    forever begin
      #(2_000_000);
      for (int port = PORT_A; port <= PORT_B; port++)
        while (checked[port] < env.phy[port].out_log.size()) begin
          check_frame(port, env.phy[port].out_log[checked[port]],
                      env.phy[port].sfd_out_log[checked[port]]);
          checked[port]++;
        end
    end
  endtask

  function void check_frame(int port, bytes_t frame, longint sfd_ps);
    int at = 12;
    int msg;
    bit [79:0] src;
    bit [47:0] sec;
    bit [31:0] ns;
    longint cf;
    bit [15:0] flags;
    bit [15:0] seq;
    tb_tod_t egress;
    tb_tod_t stamped;
    longint unused;
    if (get16(frame, at) == 16'h892F) at += 6;
    if (get16(frame, at) != 16'h88F7) return;
    at += 2;
    msg = int'(frame[at][3:0]);
    flags = get16(frame, at + 6);
    for (int i = 0; i < 8; i++) cf = {cf[55:0], frame[at+8+i]};
    for (int i = 0; i < 10; i++) src = {src[71:0], frame[at+20+i]};
    seq = get16(frame, at + 30);
    for (int i = 0; i < 6; i++) sec = {sec[39:0], frame[at+34+i]};
    for (int i = 0; i < 4; i++) ns = {ns[23:0], frame[at+40+i]};
    if (msg inside {MSG_SYNC, MSG_FOLLOW_UP, MSG_ANNOUNCE} && src != {NODE_ID, 16'h0001})
      env.scoreboard.error($sformatf("%s: message %0d with sourcePortIdentity %h", port_name(port),
                                     msg, src));
    case (msg)
      MSG_SYNC: begin
        syncs[port]++;
        if (frame[at+33] != 8'(-13))
          env.scoreboard.error($sformatf("Sync logMessageInterval %0d", $signed(frame[at+33])));
        if (!history.at(sfd_ps, egress, unused)) begin
          missed++;
          return;
        end
        if (flags[9] != (port == PORT_B))
          env.scoreboard.error($sformatf("%s: Sync twoStepFlag %0d", port_name(port), flags[9]));
        if (port == PORT_B) begin
          pending_sync = egress;
          pending_seq = seq;
          return;
        end
        stamped = tod_make(sec, ns, (cf & 16'hFFFF) * LSB);
        if (tod_diff(stamped, egress) > EGRESS_BOUND_PS * SUB_PER_NS / 1000 ||
            tod_diff(egress, stamped) > EGRESS_BOUND_PS * SUB_PER_NS / 1000)
          env.scoreboard.error($sformatf("A: Sync origin %s, time of day at SFD out %s",
                                         tod_text(stamped), tod_text(egress)));
      end
      MSG_FOLLOW_UP: begin
        follow_ups++;
        if (port != PORT_B || seq != pending_seq) begin
          env.scoreboard.error($sformatf("%s: Follow_Up %0d without its Sync", port_name(port),
                                         seq));
          return;
        end
        stamped = tod_make(sec, ns, (cf & 16'hFFFF) * LSB);
        if (tod_diff(stamped, pending_sync) > EGRESS_BOUND_PS * SUB_PER_NS / 1000 ||
            tod_diff(pending_sync, stamped) > EGRESS_BOUND_PS * SUB_PER_NS / 1000)
          env.scoreboard.error($sformatf("B: Follow_Up origin %s, Sync SFD out at %s",
                                         tod_text(stamped), tod_text(pending_sync)));
      end
      MSG_ANNOUNCE: begin
        announces[port]++;
        if (frame[at+33] != 8'(-12))
          env.scoreboard.error($sformatf("Announce logMessageInterval %0d", $signed(frame[at+33])));
        // priority1, clockClass, accuracy, variance, priority2, identity, steps, timeSource
        if (frame[at+47] != 8'h80 || frame[at+48] != 8'hF8 || frame[at+49] != 8'hFE ||
            get16(frame, at + 50) != 16'hFFFF || frame[at+52] != 8'h80 ||
            get16(frame, at + 61) != 0 || frame[at+63] != 8'hA0 || get16(frame, at + 44) != 37)
          env.scoreboard.error($sformatf("%s: Announce body not the own dataset", port_name(port)));
        if (flags[3:2] != 2'b11)
          env.scoreboard.error($sformatf("Announce flagField %h", flags));
      end
      default: ;
    endcase
  endfunction

  task run();
    bit [31:0] status;
    bit [31:0] later_status;
    bit [31:0] value;
    bit [31:0] changes;
    bit [31:0] later_changes;

    env.reset_all();
    vif = tb_clock_probes::find("tb_node");
    history = new(vif);
    history.start();
    env.phy[PORT_A].model_port = -1;
    env.phy[PORT_B].model_port = -1;
    env.sink.model_port = -1;
    env.configure(MODE_DANH);
    env.reg_write(ADDR_CLOCK_ID_HI, NODE_ID[63:32]);
    env.reg_write(ADDR_CLOCK_ID_LO, NODE_ID[31:0]);
    env.reg_write(ADDR_PTP_CTRL, 32'h0000_0002);  // B two-step
    env.reg_write(ADDR_SYNC_INTERVAL, SYNC_US);
    env.reg_write(ADDR_ANNOUNCE_INTERVAL, ANNOUNCE_US);
    env.reg_write(ADDR_BMCA_CTRL, 32'h0000_0207);  // A, B, C, ANNOUNCE_TIMEOUT 2
    fork
      watch_egress();
    join_none
    #(64'd3_000_000_000);

    clock_status(env.axil, status);
    $display("MASTER states A %s, B %s, C %s", state_name(port_state(status, PORT_A)),
             state_name(port_state(status, PORT_B)), state_name(port_state(status, PORT_C)));
    for (int port = PORT_A; port <= PORT_C; port++)
      if (port_state(status, port) != STATE_MASTER)
        env.scoreboard.error($sformatf("%s is %s, not MASTER", port_name(port),
                                       state_name(port_state(status, port))));

    // STATE_CHANGE counts only cycles with a change, so it stands still while the states hold
    env.reg_read(ADDR_PTP_COUNTER + 4 * COUNT_STATE_CHANGE, changes);
    #(64'd4_000_000);
    env.reg_read(ADDR_PTP_COUNTER + 4 * COUNT_STATE_CHANGE, later_changes);
    clock_status(env.axil, later_status);
    $display("MASTER STATE_CHANGE %0d, then %0d after 4 us", changes, later_changes);
    if (changes == 0) env.scoreboard.error("STATE_CHANGE did not count the change to MASTER");
    if (later_status[10:0] == status[10:0] && later_changes != changes)
      env.scoreboard.error($sformatf("STATE_CHANGE went from %0d to %0d while no state changed",
                                     changes, later_changes));
    if (missed != 0)
      env.scoreboard.error($sformatf("%0d Syncs left before the time of day at their SFD could be read",
                                     missed));
    env.reg_read(ADDR_PTP_COUNTER + 4 * COUNT_SYNC_SENT, value);
    $display("MASTER Syncs A %0d B %0d, Follow_Ups %0d, Announces A %0d B %0d, SYNC_SENT %0d",
             syncs[0], syncs[1], follow_ups, announces[0], announces[1], value);
    if (syncs[0] < 10 || syncs[1] < 10 || follow_ups < 10 || announces[0] < 5)
      env.scoreboard.error("too few own messages");
    if (follow_ups != syncs[1]) env.scoreboard.error("a two-step Sync on B has no Follow_Up");
  endtask
endclass

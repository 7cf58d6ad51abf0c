// rx_er high for one receive clock of the preamble or SFD, while rx_dv is high, makes the frame
// count RX_ERR. It is neither delivered nor enqueued, and a copy cut through to the other ring
// port leaves bad.
class test_rx_er_preamble extends tb_test;
  localparam int FRAME_LEN = 70;

  int seq = 0;
  string speed_names[3] = '{"1000", "100", "10"};

  task read_rx(int port, output int unsigned good, output int unsigned errors);
    bit [31:0] value;
    env.reg_read(port_counter(port, CNT_RX_GOOD), value);
    good = value;
    env.reg_read(port_counter(port, CNT_RX_ERR), value);
    errors = value;
  endtask

  function string position_name(int speed, int position);
    if (speed == SPEED_1000) return position < 7 ? $sformatf("preamble byte %0d", position) : "SFD";
    if (position < 14) return $sformatf("preamble nibble %0d", position);
    return position == 14 ? "SFD low nibble" : "SFD high nibble";
  endfunction

  // One frame alone on an idle node, with rx_er on the given position or on none when it is
  // negative, checked against the rules once the node is quiet again
  task send_checked(int speed, int port, bit [47:0] da, int position);
    tb_frame frame;
    int other = 1 - port;
    int delivered = env.sink.out_log.size();
    int copies = env.phy[other].out_log.size();
    int good_copies = 0;
    int unsigned good_before;
    int unsigned errors_before;
    int unsigned good_after;
    int unsigned errors_after;
    bit bad = position >= 0;
    string kind;
    string where;
    string name;

    kind = da == BROADCAST ? "broadcast" : "own MAC";
    where = bad ? position_name(speed, position) : "no position";
    name = $sformatf("%s at %s Mb/s, %s frame, rx_er on %s", port_name(port), speed_names[speed],
                     kind, where);
    read_rx(port, good_before, errors_before);
    frame = ring_frame(REMOTE_SA + port, 16'(seq++), da, FRAME_LEN);
    env.phy[port].wait_idle();
    env.phy[port].er_at = position;
    env.phy[port].send(frame);
    env.phy[port].er_at = -1;
    env.drain(speed == SPEED_10 ? 600 : 200);
    read_rx(port, good_after, errors_after);

    for (int i = copies; i < env.phy[other].out_log.size(); i++)
      if (!env.phy[other].bad_log[i]) good_copies++;
    if (bad) begin
      if (errors_after != errors_before + 1 || good_after != good_before)
        env.scoreboard.error($sformatf(
                             "%s: RX_ERR +%0d and RX_GOOD +%0d, expected +1 and +0",
                             name,
                             errors_after - errors_before,
                             good_after - good_before
                             ));
      if (env.sink.out_log.size() != delivered)
        env.scoreboard.error($sformatf("%s: delivered to C", name));
      if (good_copies != 0)
        env.scoreboard.error($sformatf(
                             "%s: %0d good copies on %s", name, good_copies, port_name(other)));
    end else begin
      if (errors_after != errors_before || good_after != good_before + 1)
        env.scoreboard.error($sformatf(
                             "%s: RX_ERR +%0d and RX_GOOD +%0d, expected +0 and +1",
                             name,
                             errors_after - errors_before,
                             good_after - good_before
                             ));
      if (env.sink.out_log.size() != delivered + 1)
        env.scoreboard.error($sformatf(
                             "%s: %0d deliveries to C", name, env.sink.out_log.size() - delivered));
      if (good_copies != (da == BROADCAST ? 1 : 0))
        env.scoreboard.error($sformatf(
                             "%s: %0d good copies on %s", name, good_copies, port_name(other)));
    end
  endtask

  // Every preamble byte and the SFD at 1 Gb/s with both addresses, every nibble at 100 Mb/s,
  // and the first nibble, one inside the preamble and both SFD nibbles at 10 Mb/s, where a
  // frame takes about 75 us
  task speed_run(int speed);
    int positions[$];
    bit [47:0] da;
    if (speed == SPEED_1000) for (int i = 0; i < 16; i++) positions.push_back(i % 8);
    else if (speed == SPEED_100) for (int i = 0; i < 16; i++) positions.push_back(i);
    else positions = '{0, int'(tb_rand::range(1, 13)), 14, 15};

    for (int port = 0; port < 2; port++) begin
      send_checked(speed, port, BROADCAST, -1);
      foreach (positions[i]) begin
        da = (speed == SPEED_1000 ? i / 8 : i + port) % 2 ? BROADCAST : env.own_mac;
        send_checked(speed, port, da, positions[i]);
        send_checked(speed, port, da, -1);
      end
    end
    env.check_counters(0);
  endtask

  task run();
    bit [31:0] irq;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    speed_run(SPEED_1000);
    env.set_speeds(SPEED_100, SPEED_100);
    speed_run(SPEED_100);
    env.set_speeds(SPEED_10, SPEED_10);
    speed_run(SPEED_10);

    env.reg_read(REG_IRQ_STATUS, irq);
    if (!irq[6]) env.scoreboard.error($sformatf("IRQ_STATUS %h lacks RX_ERROR", irq));
  endtask
endclass

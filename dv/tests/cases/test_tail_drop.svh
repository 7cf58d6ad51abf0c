class test_tail_drop extends tb_test;
  int seq = 0;

  function bit [47:0] sa_of(bytes_t frame);
    bit [47:0] sa;
    for (int i = 0; i < 6; i++) sa = {sa[39:0], frame[6+i]};
    return sa;
  endfunction

  // Deliveries of one source, and the ingress ports they came from
  function int deliveries(bit [47:0] sa, output int last_in_port);
    int count = 0;
    last_in_port = -1;
    foreach (env.sink.out_log[i]) begin
      if (sa_of(env.sink.out_log[i]) != sa) continue;
      count++;
      last_in_port = int'(env.sink.user_log[i][3:2]);
    end
    return count;
  endfunction

  function tb_frame filler(int len);
    tb_frame frame = ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, len);
    frame.flags = FL_LOSSY;
    return frame;
  endfunction

  // A delivery copy refused by a limit while m_axis is stalled, then its twin on B
  task delivery_case(string name, bit [47:0] sa, int filler_len);
    tb_frame frame;
    tb_frame twin;
    bit [31:0] tail_c;
    int count;
    int in_port;
    env.sink.hold = 1;
    for (int n = 0; n < 8; n++) env.send_ring(PORT_A, filler(filler_len));
    frame = ring_frame(sa, 16'(seq++), BROADCAST, 200);
    frame.flags = FL_LOSSY;
    twin = copy_frame(frame);
    env.send_ring(PORT_A, frame);
    env.wait_sent();
    env.delay_ns(2000);
    env.sink.hold = 0;
    env.drain(200);
    env.reg_read(port_counter(PORT_C, CNT_TX_TAIL_DROP), tail_c);
    if (deliveries(sa, in_port) != 0)
      env.scoreboard.error($sformatf("%s: the first copy was not tail dropped", name));

    twin.gap = 100;
    env.send_ring(PORT_B, twin);
    env.drain(100);
    count = deliveries(sa, in_port);
    $display("%s: TX_TAIL_DROP on C %0d, twin from B delivered %0d times (ingress %0d)", name,
             tail_c, count, in_port);
    if (count != 1 || in_port != PORT_B)
      env.scoreboard.error($sformatf(
                           "%s: twin delivered %0d times, last from port %0d", name, count, in_port
                           ));
    env.check_counters(0);
  endtask

  // HSR-PRP: the forward copy to a busy 100 Mb/s B is refused by the queue limit, then the LAN
  // twin of the same key arrives on C and must still reach B
  task forward_case();
    localparam bit [47:0] SA = REMOTE_SA + 16'h30;
    tb_frame frame;
    bytes_t frame_b;
    bit [31:0] tail_b;
    bit [15:0] key_seq;
    int copies = 0;
    int injected = 0;
    env.set_speeds(SPEED_1000, SPEED_100);
    env.set_mode(MODE_HSR_PRP, 1);
    env.reg_write(REG_CTRL, 1);
    env.reg_write(REG_QUEUE_FRAME_LIMIT, 2);
    for (int n = 0; n < 6; n++) env.send_ring(PORT_A, filler(300));
    key_seq = 16'(seq++);
    frame = ring_frame(SA, key_seq, BROADCAST, 300);
    frame.flags = FL_LOSSY;
    env.send_ring(PORT_A, frame);
    env.drain(400, 40);
    env.reg_read(port_counter(PORT_B, CNT_TX_TAIL_DROP), tail_b);
    foreach (env.phy[PORT_B].out_log[i]) begin
      frame_b = env.phy[PORT_B].out_log[i];
      if (sa_of(frame_b) == SA && get16(frame_b, 16) == key_seq) copies++;
    end
    if (copies != 0) env.scoreboard.error("forward: the ring copy to B was not tail dropped");

    env.send_c(prp_frame(SA, key_seq, 4'hA, BROADCAST, 300));
    env.drain(200, 40);
    copies = 0;
    foreach (env.phy[PORT_B].out_log[i]) begin
      frame_b = env.phy[PORT_B].out_log[i];
      if (sa_of(frame_b) != SA || get16(frame_b, 16) != key_seq) continue;
      copies++;
      if (frame_b[14][7:5] == 3'd1) injected++;
    end
    $display("forward: TX_TAIL_DROP on B %0d, key left B %0d times, %0d of them the injection",
             tail_b, copies, injected);
    if (copies != 1 || injected != 1)
      env.scoreboard.error($sformatf(
                           "forward: key left B %0d times, %0d of them the injection",
                           copies,
                           injected
                           ));
    env.check_counters(0);
    env.reg_write(REG_QUEUE_FRAME_LIMIT, 64);
  endtask

  task run();
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // QUEUE FRAME LIMIT
    env.reg_write(REG_QUEUE_FRAME_LIMIT, 2);
    delivery_case("queue limit", REMOTE_SA + 16'h10, 200);
    env.reg_write(REG_QUEUE_FRAME_LIMIT, 64);

    // PORT CELL LIMIT: 6 cells for these priority-0 copies above the 16-cell reserve
    env.reg_write(REG_CTRL, 1);
    env.reg_write(REG_PORT_CELL_LIMIT, 22);
    delivery_case("cell limit", REMOTE_SA + 16'h20, 600);
    env.reg_write(REG_PORT_CELL_LIMIT, 192);

    // FORWARD COPY ON A BUSY EGRESS
    forward_case();
  endtask
endclass

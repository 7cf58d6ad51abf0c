class test_runts extends tb_test;
  // Driven on the PHY pins without the capture, which would report these stubs as malformed
  task automatic send_ring_raw(int port, bytes_t bytes);
    bytes_t octets = bytes;
    bit [31:0] fcs = crc32(bytes, bytes.size());
    for (int i = 0; i < 4; i++) octets.push_back(fcs[8*i+:8]);
    env.phy[port].wait_idle();
    env.phy[port].idle(40);
    repeat (7) env.phy[port].rx_byte(8'h55, 1, 0);
    env.phy[port].rx_byte(8'hD5, 1, 0);
    foreach (octets[i]) env.phy[port].rx_byte(octets[i], 1, 0);
    env.phy[port].rx_cycle(8'h00, 0, 0);
    env.phy[port].idle_bytes = 1;
    env.scoreboard.ingress(port, bytes, 0, $time, 0);
  endtask

  task automatic send_cut(int port, tb_frame frame, int len);
    bytes_t bytes = frame.bytes;
    while (bytes.size() > len) void'(bytes.pop_back());
    send_ring_raw(port, bytes);
    env.delay_ns(400);
  endtask

  task run();
    int seq = 0;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();

    // Every stub ends before the bytes its header decision needs, so none is forwarded
    for (int port = 0; port < 2; port++) begin
      for (int len = 12; len <= 19; len++)
      send_cut(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 60), len);
      for (int len = 16; len <= 23; len++)
      send_cut(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 60, CLS_PLAIN, 1), len);
      for (int len = 12; len <= 21; len++)
      send_cut(port, plain_frame(REMOTE_SA, BROADCAST, 60, CLS_PTP_EVENT), len);
      env.send_ring(port, ring_frame(REMOTE_SA, 16'(seq++), BROADCAST, 80));
      env.drain(50);
      env.check_counters(0);
    end
  endtask
endclass

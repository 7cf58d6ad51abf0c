class test_classes extends tb_test;
  int speed;

  function new(int speed);
    this.speed = speed;
  endfunction

  task run();
    int lengths[$];
    int classes[$] = '{
        CLS_PLAIN,
        CLS_SUPERVISION,
        CLS_LINK_LOCAL,
        CLS_PTP_EVENT,
        CLS_PTP_GENERAL,
        CLS_PDELAY
    };
    int c_lengths[$];
    tb_frame frame;
    int port;
    int count = 0;
    bit [47:0] da;
    case (speed)
      SPEED_1000: begin
        lengths = '{
            60,
            61,
            62,
            63,
            64,
            65,
            66,
            67,
            68,
            100,
            127,
            128,
            129,
            511,
            1000,
            1514,
            1522,
            2000,
            2044
        };
        c_lengths = '{60, 61, 62, 63, 64, 65, 66, 67, 500, 1514, 2038};
      end
      SPEED_100: begin
        lengths   = '{60, 67, 129, 600};
        c_lengths = '{60, 63, 300};
      end
      default: begin
        // Fewer classes at 10 Mb/s, where one minimum frame takes 67 us
        lengths   = '{60, 71};
        c_lengths = '{61};
        classes   = '{CLS_PLAIN, CLS_LINK_LOCAL, CLS_PTP_EVENT};
      end
    endcase
    env.reset_all();
    env.configure(MODE_DANH, speed, speed);
    env.wait_reboot();

    // RING INGRESS, every class and length, with and without VLAN
    foreach (classes[c])
      foreach (lengths[l]) begin
        port = count % 2;
        da = count % 3 == 0 ? BROADCAST : (count % 3 == 1 ? env.own_mac : OTHER_DA);
        frame = ring_frame(REMOTE_SA + c, 16'(count), da, lengths[l], classes[c], count % 4 >= 2,
                           3'(count));
        frame.gap = speed == SPEED_1000 ? 120 : 40;
        env.send_ring(port, frame);
        env.phy[port].wait_idle();
        count++;
      end

    // UNTAGGED RING FRAMES
    foreach (classes[c]) begin
      frame = plain_frame(REMOTE_SA + 8, BROADCAST, lengths[c%lengths.size()], classes[c], c % 2);
      frame.gap = 40;
      env.send_ring(c % 2, frame);
    end

    // INTERLINK INGRESS
    foreach (classes[c])
      foreach (c_lengths[l]) begin
        frame = plain_frame(LOCAL_SA + c, BROADCAST, c_lengths[l], classes[c], l % 2, 3'(l));
        env.send_c(frame);
        env.source.wait_idle();
        if (speed != SPEED_1000) env.delay_ns(speed == SPEED_100 ? 8000 : 80000);
      end
    env.drain(speed == SPEED_10 ? 3000 : 500);
    env.check_counters(0);
  endtask
endclass

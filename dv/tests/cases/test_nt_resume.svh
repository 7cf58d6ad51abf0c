// A node learned from a frame that a reset may have cut may or may not be in the table, which
// leaves its set open: a new node of that set is optional and the entries are not read back.
// Once every node of the set has aged out, the set is checked again.
class test_nt_resume extends tb_test;
  localparam int PATH_FORGET = 3;
  localparam int NODE_FORGET = 6;
  int seq = 0;

  task expect_open(bit [47:0] mac, bit open, string when);
    bnt_model_time($time);
    if (bnt_model_nt_open(longint'(mac)) != open)
      env.scoreboard.error($sformatf("%s: the set of %012h is %s in the model", when, mac,
                                     open ? "checked" : "open"));
  endtask

  task run();
    tb_frame frame;
    bit [47:0] cut_node = NODE_BASE + 48'h500;
    bit [47:0] neighbour = same_set(cut_node, 1);
    bit [47:0] bystander = cut_node ^ 48'h1;
    bit [47:0] macs[$];
    bit found;
    macs.push_back(cut_node);
    macs.push_back(neighbour);
    macs.push_back(bystander);
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    short_tick(env, 1024, 0, PATH_FORGET, NODE_FORGET);

    // The first frame of a node, as a reset in mid-frame would leave it, then a new node of the
    // same set and one of another set
    mid_tick(env);
    frame = ring_frame(cut_node, 16'(seq++), OTHER_DA);
    frame.flags = FL_MAYBE_BAD;
    env.send_ring(PORT_A, frame);
    env.send_ring(PORT_B, ring_frame(neighbour, 16'(seq++), OTHER_DA));
    env.send_ring(PORT_B, ring_frame(bystander, 16'(seq++), OTHER_DA));
    env.wait_sent();
    env.delay_ns(2000);
    expect_open(cut_node, 1, "after the cut frame");
    expect_open(bystander, 0, "after the cut frame");
    nt_check_all(env, macs);

    // Every node of the open set ages out, and the set is checked again
    repeat (NODE_FORGET + 4) mid_tick(env);
    expect_open(cut_node, 0, "after the nodes aged out");
    env.send_ring(PORT_B, ring_frame(neighbour, 16'(seq++), OTHER_DA));
    env.wait_sent();
    env.delay_ns(2000);
    env.nt_read(1, 0, neighbour, found);
    if (!found) env.scoreboard.error("the node learned again after its set aged out is not found");
    nt_check_all(env, macs);
    env.drain(100);
    env.check_counters(0);
    env.check_irq_node();
  endtask
endclass

// The topology part of the dataset comparison on a DANP node, with Announces of one grandmaster on
// both LANs: from one sender with equal steps, A must be SLAVE and B PASSIVE_SLAVE. From two
// senders whose steps differ by two, the record with fewer steps must win whatever its port.
virtual class test_bmca_topology extends tb_test;
  localparam bit [63:0] GM_ID = 64'h0200_00FF_FE00_0D01;
  localparam bit [63:0] RELAY_ID = 64'h0200_00FF_FE00_0D02;

  virtual tb_clock_if vif;
  tb_clock_history history;
  tb_gm gm[$];

  function tb_gm make_gm(string name, bit [63:0] sender, int steps, int ports[$]);
    tb_gm g = new(name, GM_ID, 48'h0200_0000_0D00 + gm.size());
    g.sender = sender;
    g.dataset.priority1 = 100;
    g.dataset.clock_class = 6;
    g.dataset.steps = 16'(steps);
    g.clock.base = tod_make(1500, 2_000_000);
    foreach (ports[n]) begin
      tb_gm_path p = g.add_path(port_name(ports[n]), ports[n], env.phy[ports[n]].tx_queue, history,
                                0, 0);
      p.delay_ns = 600;
    end
    gm.push_back(g);
    return g;
  endfunction

  task automatic start_node();
    env.reset_all();
    vif = tb_clock_probes::find("tb_node");
    history = new(vif);
    history.start();
    env.phy[PORT_A].model_port = -1;
    env.phy[PORT_B].model_port = -1;
    env.sink.model_port = -1;
    env.configure(MODE_DANP);
    env.reg_write(ADDR_CLOCK_ID_HI, NODE_ID[63:32]);
    env.reg_write(ADDR_CLOCK_ID_LO, NODE_ID[31:0]);
    env.reg_write(ADDR_BMCA_CTRL, 32'h0000_0303);  // A and B
  endtask

  // Polls until A and B show the expected states, then checks the grandmaster and the parent
  task automatic expect_selection(string phase, int state_b, bit [63:0] parent_id);
    bit [31:0] status;
    bit [31:0] value;
    bit [63:0] gm_id;
    bit [63:0] parent;
    bit [15:0] parent_port;
    int polls = 0;
    #(longint'(gm[0].announce_ns) * 1000 * 4);
    do begin
      #(20_000_000);
      clock_status(env.axil, status);
    end while ((port_state(status, PORT_A) != STATE_SLAVE || port_state(status, PORT_B) != state_b)
               && ++polls < 50);
    env.reg_read(ADDR_GM_ID_HI, value);
    gm_id[63:32] = value;
    env.reg_read(ADDR_GM_ID_LO, value);
    gm_id[31:0] = value;
    env.reg_read(ADDR_PARENT_ID_HI, value);
    parent[63:32] = value;
    env.reg_read(ADDR_PARENT_ID_LO, value);
    parent[31:0] = value;
    env.reg_read(ADDR_PARENT_PORT, value);
    parent_port = value[15:0];
    $display("TOPOLOGY %s: A %s, B %s, grandmaster %h, parent %h port %0d after %0d polls", phase,
             state_name(port_state(status, PORT_A)), state_name(port_state(status, PORT_B)), gm_id,
             parent, parent_port, polls);
    if (port_state(status, PORT_A) != STATE_SLAVE)
      env.scoreboard.error($sformatf("%s: A is %s, not SLAVE", phase,
                                     state_name(port_state(status, PORT_A))));
    if (port_state(status, PORT_B) != state_b)
      env.scoreboard.error($sformatf("%s: B is %s, not %s", phase,
                                     state_name(port_state(status, PORT_B)), state_name(state_b)));
    if (gm_id != GM_ID)
      env.scoreboard.error($sformatf("%s: grandmaster %h, expected %h", phase, gm_id, GM_ID));
    if (parent != parent_id || parent_port != 1)
      env.scoreboard.error($sformatf("%s: parent %h port %0d, expected %h port 1", phase, parent,
                                     parent_port, parent_id));
    foreach (gm[n]) gm[n].running = 0;
  endtask
endclass

// One sender heard on both LANs with the same steps: the receiver port number decides
class test_bmca_same_sender extends test_bmca_topology;
  task run();
    start_node();
    void'(make_gm("gm", 0, 0, '{PORT_A, PORT_B}));
    gm[0].start();
    expect_selection("one sender on A and B", STATE_PASSIVE_SLAVE, GM_ID);
  endtask
endclass

// The grandmaster itself on A, and a relay two steps further away on B. Steps that differ by more
// than one make the A record plainly better, not better by topology (IEEE 1588-2008 9.3.4), so B
// is MASTER rather than PASSIVE.
class test_bmca_steps extends test_bmca_topology;
  task run();
    start_node();
    void'(make_gm("gm_a", 0, 0, '{PORT_A}));
    void'(make_gm("relay_b", RELAY_ID, 2, '{PORT_B}));
    gm[0].start();
    gm[1].start();
    expect_selection("steps 0 on A and 2 on B", STATE_MASTER, GM_ID);
  endtask
endclass

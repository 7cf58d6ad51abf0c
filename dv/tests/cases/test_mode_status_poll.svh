// MODE_STATUS polled back to back after MODE writes on an idle node. Each read shows BUSY with
// the old ACTIVE_MODE, or DONE with the new one, and never BUSY and DONE both clear.
class test_mode_status_poll extends tb_test;
  localparam int MAX_READS = 4000;
  localparam int READS_AFTER_DONE = 4;

  longint read_cycles[$];  // cycle of every read address fired
  longint commit_cycle;
  int spacing;
  int active_mode = MODE_DANH;
  bit sampled[longint];  // read cycles after the commit, over every write
  longint last_busy[$];  // per write, the last read with BUSY, after the commit
  longint first_done[$];  // per write, the first read with DONE, after the commit

  // Read cycles and the commit cycle of every write. AW and W fire together with this driver.
  task automatic watch();
    virtual tb_axil_if vif = env.axil.vif;
    forever begin
      @(negedge vif.clk);
      if (vif.arvalid && vif.arready === 1'b1) read_cycles.push_back(env.core.cycles);
      if (vif.wvalid && vif.wready === 1'b1) commit_cycle = env.core.cycles;
    end
  endtask

  task timed_read(int addr, output bit [31:0] data, output longint cycle);
    read_cycles.delete();
    env.reg_read(addr, data);
    if (read_cycles.size() != 1) begin
      env.scoreboard.error($sformatf(
                           "read of %h: %0d read addresses fired", addr, read_cycles.size()));
      cycle = -1;
      return;
    end
    cycle = read_cycles[0];
  endtask

  // Cycles from one read to the next, with reads issued back to back
  task measure_spacing();
    bit [31:0] value;
    longint cycles[4];
    for (int i = 0; i < 4; i++) timed_read(REG_ID, value, cycles[i]);
    spacing = int'(cycles[1] - cycles[0]);
    for (int i = 2; i < 4; i++)
      if (cycles[i] - cycles[i-1] != spacing)
        env.scoreboard.error($sformatf(
                             "reads %0d and %0d cycles apart", spacing, cycles[i] - cycles[i-1]));
    $display("MODE_STATUS_POLL reads are %0d core cycles apart", spacing);
  endtask

  function void fail(string name, longint relative, string text);
    env.scoreboard.error($sformatf("%s: %s at + %0d", name, text, relative));
  endfunction

  // One MODE write, then reads from the given cycle offset after the response until a few
  // reads past DONE. With with_irq, IRQ_STATUS is read between the MODE_STATUS reads.
  task poll_write(bit [31:0] value, int offset, bit with_irq);
    bit [31:0] status;
    bit [31:0] irq;
    longint cycle;
    longint relative;  // cycles after the commit of the MODE write
    longint done_cycle = -1;
    longint irq_cycle = -1;
    longint busy_cycle = -1;
    int new_mode = int'(value[1:0]);
    int reads = 0;
    int after_done = 0;
    string name;

    name = $sformatf("MODE %h from ACTIVE_MODE %0d, offset %0d", value, active_mode, offset);
    if (with_irq) name = {name, " with IRQ_STATUS"};
    env.reg_write(REG_IRQ_STATUS, 32'h1);
    env.reg_read(REG_IRQ_STATUS, irq);
    if (irq[0]) env.scoreboard.error($sformatf("%s: MODE_DONE still set after its clear", name));
    env.reg_write(REG_MODE, value);
    repeat (offset) @(posedge env.core.clk);

    while (after_done < READS_AFTER_DONE) begin
      if (++reads > MAX_READS) begin
        env.scoreboard.error($sformatf("%s: no DONE after %0d reads", name, MAX_READS));
        break;
      end
      timed_read(REG_MODE_STATUS, status, cycle);
      relative = cycle - commit_cycle;
      if (!with_irq) sampled[relative] = 1;
      if (status[0]) begin
        busy_cycle = relative;
        if (status != {26'h0, 2'(active_mode), 4'h1})
          fail(name, relative, $sformatf("MODE_STATUS %h, BUSY in mode %0d", status, active_mode));
        if (done_cycle >= 0) fail(name, relative, "BUSY again");
        if (irq_cycle >= 0) fail(name, relative, "BUSY after MODE_DONE");
      end else if (status[1]) begin
        if (done_cycle < 0) done_cycle = relative;
        if (status != {26'h0, 2'(new_mode), 4'h2})
          fail(name, relative, $sformatf("MODE_STATUS %h, DONE in mode %0d", status, new_mode));
      end else begin
        fail(name, relative, $sformatf("MODE_STATUS %h, BUSY and DONE both clear", status));
      end
      if (done_cycle >= 0) after_done++;

      if (with_irq) begin
        timed_read(REG_IRQ_STATUS, irq, cycle);
        relative = cycle - commit_cycle;
        if (irq[0] && irq_cycle < 0) irq_cycle = relative;
        if (!irq[0] && done_cycle >= 0) fail(name, relative, "MODE_DONE clear after DONE");
      end
    end

    env.reg_read(REG_IRQ_STATUS, irq);
    if (!irq[0]) env.scoreboard.error($sformatf("%s: MODE_DONE clear after DONE", name));
    if (busy_cycle < 0) env.scoreboard.error($sformatf("%s: no read saw BUSY", name));
    if (!with_irq && busy_cycle >= 0 && done_cycle >= 0) begin
      last_busy.push_back(busy_cycle);
      first_done.push_back(done_cycle);
    end
    $display("MODE_STATUS_POLL %s: last BUSY at + %0d, first DONE at + %0d, %0d reads", name,
             busy_cycle, done_cycle, reads);
    active_mode = new_mode;
  endtask

  // Every cycle between the earliest last BUSY and the latest first DONE over all writes must
  // have been sampled by some read, so that no cycle around the end escapes.
  function void check_cover();
    longint low;
    longint high;
    int missed = 0;
    if (last_busy.size() == 0) begin
      env.scoreboard.error("no transition was bracketed by its reads");
      return;
    end
    low  = last_busy[0];
    high = first_done[0];
    foreach (last_busy[i]) if (last_busy[i] < low) low = last_busy[i];
    foreach (first_done[i]) if (first_done[i] > high) high = first_done[i];
    for (longint cycle = low; cycle <= high; cycle++)
    if (!sampled.exists(cycle)) begin
      missed++;
      env.scoreboard.error($sformatf("no read sampled the cycle at + %0d", cycle));
    end
    $display("MODE_STATUS_POLL cycles at + %0d to + %0d sampled, %0d missed", low, high, missed);
  endfunction

  task run();
    bit [31:0] value;
    int writes;
    env.reset_all();
    env.configure(MODE_DANH);
    env.wait_reboot();
    fork
      watch();
    join_none
    measure_spacing();

    // Two writes per offset, so every residue of the read spacing meets two modes. Every
    // fourth write repeats the value before it.
    writes = 0;
    for (int round = 0; round < 2; round++)
      for (int offset = 0; offset < spacing; offset++) begin
        if (writes % 4 != 3) begin
          value = {23'h0, 1'(writes % 2), 1'b0, 3'(writes % 8), 4'h0};
          value[1:0] = 2'((active_mode + 1 + round) % 4);
        end
        poll_write(value, offset, 0);
        writes++;
      end

    // MODE_STATUS and IRQ_STATUS in turn
    for (int offset = 0; offset < spacing; offset++) begin
      value = {23'h0, 1'b0, 1'b0, 3'(offset % 8), 2'b0, 2'(offset % 4)};
      poll_write(value, offset, 1);
    end
    check_cover();

    env.set_mode(MODE_DANH);
    env.check_counters(0);
  endtask
endclass

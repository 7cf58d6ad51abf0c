`timescale 1ps / 1ps

package tb_ptp_pkg;

  import tb_pkg::*;
  import tb_env_pkg::*;

  // ---------------------------------------------------------------------------
  // RESIDENCE CHECKER MODEL
  // ---------------------------------------------------------------------------
  import "DPI-C" function void bnt_ptp_byte_clear();
  import "DPI-C" function void bnt_ptp_byte_push(input int value);
  import "DPI-C" function void bnt_ptp_now(input longint time_ps);
  import "DPI-C" function void bnt_ptp_released(
    input int port,
    input longint time_ps
  );
  import "DPI-C" function int bnt_model_ctx_limited(input int port);
  import "DPI-C" function int bnt_ptp_ingress(
    input int port,
    input longint sfd_ps,
    input longint end_ps,
    input int good,
    input longint tod_sec,
    input int tod_ns,
    input int tod_frac,
    input longint tod_offset_ps
  );
  import "DPI-C" function int bnt_ptp_egress(
    input int port,
    input longint sfd_ps,
    input longint end_ps,
    input int good,
    input int in_port,
    input int in_sec,
    input int in_ns
  );
  import "DPI-C" function string bnt_ptp_message();
  import "DPI-C" function int bnt_ptp_pending(input int port);
  import "DPI-C" function int bnt_ptp_missing();
  import "DPI-C" function longint bnt_ptp_stat(
    input int kind,
    input int in_port,
    input int out_port
  );
  import "DPI-C" function longint bnt_ptp_link_delay(input int port);
  import "DPI-C" function int bnt_ptp_link_delay_valid(input int port);
  import "DPI-C" function longint bnt_ptp_counter(input int k);
  import "DPI-C" function longint bnt_ptp_counter_slack(input int k);
  import "DPI-C" function void bnt_ptp_reset_stats();

  localparam int STAT_COUNT = 0;
  localparam int STAT_SUM = 1;
  localparam int STAT_MAX_ABS = 2;
  localparam int STAT_TUSER_COUNT = 3;
  localparam int STAT_TUSER_SUM = 4;
  localparam int STAT_TUSER_MAX_ABS = 5;
  localparam int STAT_WINDOW_COUNT = 6;
  localparam int STAT_PDELAY_SAMPLES = 7;
  localparam int STAT_PDELAY_LOST = 8;
  localparam int STAT_FU_COUNT = 9;
  localparam int STAT_CUT_COUNT = 10;
  localparam int STAT_TUSER_PORT_COUNT = 11;
  localparam int STAT_TUSER_PORT_SUM = 12;
  localparam int STAT_TUSER_PORT_SQUARES = 13;
  localparam int STAT_TUSER_PORT_MIN = 14;
  localparam int STAT_TUSER_PORT_MAX = 15;
  localparam int STAT_TUSER_SKIPPED = 16;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  localparam int REG_TB_CTRL = 'h080;
  localparam int REG_TB_ADDEND_FRAC = 'h084;
  localparam int REG_TB_ADDEND_INT = 'h088;
  localparam int REG_TB_SET_SEC_LO = 'h08C;
  localparam int REG_TB_SET_SEC_HI = 'h090;
  localparam int REG_TB_SET_NS = 'h094;
  localparam int REG_TB_SLEW_NS = 'h098;
  localparam int REG_TB_SLEW_RATE = 'h09C;
  localparam int REG_TB_EPOCH = 'h0B8;
  localparam int REG_A_RX_LAT = 'h0D0;
  localparam int REG_A_TX_LAT = 'h0D4;
  localparam int REG_B_RX_LAT = 'h0D8;
  localparam int REG_B_TX_LAT = 'h0DC;
  localparam int REG_PTP_CTRL = 'h0E0;
  localparam int REG_CLOCK_ID_LO = 'h0E4;
  localparam int REG_CLOCK_ID_HI = 'h0E8;
  localparam int REG_A_ASYM = 'h0EC;
  localparam int REG_B_ASYM = 'h0F0;
  localparam int REG_FU_TIMEOUT = 'h0F4;
  localparam int REG_PDELAY_INTERVAL = 'h0F8;
  localparam int REG_PDELAY_TIMEOUT = 'h0FC;
  localparam int REG_PTP_IRQ_STATUS = 'h100;
  localparam int REG_PDELAY_FILTER = 'h108;
  localparam int REG_PDELAY_STATUS = 'h10C;
  localparam int REG_A_LINK_DELAY = 'h110;
  localparam int REG_B_LINK_DELAY = 'h114;
  localparam int REG_PTP_CNT = 'h2D0;

  localparam int PTP_CTRL_A_TWO_STEP = 0;
  localparam int PTP_CTRL_B_TWO_STEP = 1;
  localparam int PTP_CTRL_C_TWO_STEP = 2;
  localparam int PTP_CTRL_A_PDELAY_EN = 4;
  localparam int PTP_CTRL_B_PDELAY_EN = 5;
  localparam int TB_CTRL_STEP = 1;
  localparam int TB_CTRL_SLEW = 2;
  localparam int IRQ_FU_TIMEOUT = 7;
  localparam int IRQ_PDELAY_LOST = 8;
  localparam int IRQ_PTP_DROP = 9;

  localparam int PTP_CNT_SYNC_HELD = 0;
  localparam int PTP_CNT_FU_MATCHED = 1;
  localparam int PTP_CNT_FU_TIMEOUT = 2;
  localparam int PTP_CNT_FU_UNMATCHED = 3;
  localparam int PTP_CNT_CTX_FULL = 4;
  localparam int PTP_CNT_HELD_FULL = 5;
  localparam int PTP_CNT_GEN_FRAMES = 7;

  localparam int PTP_CNT_PDELAY_LAST = 17;  // B_PDELAY_DROP

  // k 0 REQ, 1 SAMPLE, 2 LOST, 3 RESP, 4 DROP
  function automatic int pdelay_counter(int port, int k);
    return 8 + 5 * port + k;
  endfunction

  // ---------------------------------------------------------------------------
  // PTP MESSAGES
  // ---------------------------------------------------------------------------
  localparam int MSG_SYNC = 0;
  localparam int MSG_DELAY_REQ = 1;
  localparam int MSG_PDELAY_REQ = 2;
  localparam int MSG_PDELAY_RESP = 3;
  localparam int MSG_FOLLOW_UP = 8;
  localparam int MSG_DELAY_RESP = 9;
  localparam int MSG_PDELAY_RESP_FU = 10;
  localparam int MSG_ANNOUNCE = 11;

  localparam bit [47:0] PTP_MCAST = 48'h011B_1900_0000;
  localparam bit [47:0] PDELAY_MCAST = 48'h0180_C200_000E;
  localparam bit [63:0] NODE_CLOCK_ID = 64'h0200_00FF_FEAA_0001;
  localparam bit [47:0] OTHER_DA_LOAD = 48'h0200_0000_3001;

  class tb_ptp_msg;
    int          msg = MSG_SYNC;
    bit   [ 7:0] domain = 0;
    bit          two_step = 0;
    longint      cf = 0;  // 2^-16 ns
    bit   [79:0] src = 80'h0;
    bit   [15:0] seq = 0;
    bit   [79:0] ts = 80'h0;  // 48-bit seconds, 32-bit ns
    bit   [79:0] req = 80'h0;  // requestingPortIdentity
    bit   [47:0] da;
    bit   [47:0] sa = 48'h0200_0000_4000;
    bit          vlan = 0;
    bit   [ 2:0] pcp = 0;
    bit          hsr = 0;
    bit   [15:0] hsr_seq = 0;
    bit   [ 3:0] path = 0;
    int          pad_to = 0;  // frame length without FCS, padding after the message
  endclass

  function automatic int ptp_length(int msg);
    case (msg)
      MSG_SYNC, MSG_DELAY_REQ, MSG_FOLLOW_UP: return 44;
      MSG_ANNOUNCE: return 64;
      default: return 54;
    endcase
  endfunction

  function automatic bit [79:0] ptp_time(longint ns);
    return {48'(ns / 1_000_000_000), 32'(ns % 1_000_000_000)};
  endfunction

  function automatic bytes_t build_ptp(tb_ptp_msg m);
    bytes_t data;
    int     tag_at;
    int     length;
    bit     [47:0] da;
    da = m.da;
    if (da == 0) da = m.msg inside {MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FU} ?
        PDELAY_MCAST : PTP_MCAST;
    push_mac(data, da);
    push_mac(data, m.sa);
    if (m.vlan) begin
      push16(data, 16'h8100);
      push16(data, {m.pcp, 1'b0, 12'd10});
    end
    tag_at = data.size();
    if (m.hsr) begin
      push16(data, 16'h892F);
      push16(data, 16'h0);
      push16(data, m.hsr_seq);
    end
    push16(data, 16'h88F7);
    length = ptp_length(m.msg);
    data.push_back(8'(m.msg));
    data.push_back(8'h02);
    push16(data, 16'(length));
    data.push_back(m.domain);
    data.push_back(8'h00);
    data.push_back({6'h0, m.two_step, 1'b0});
    data.push_back(8'h00);
    for (int i = 7; i >= 0; i--) data.push_back(m.cf[8*i+:8]);
    for (int i = 0; i < 4; i++) data.push_back(8'h00);
    for (int i = 9; i >= 0; i--) data.push_back(m.src[8*i+:8]);
    push16(data, m.seq);
    case (m.msg)
      MSG_SYNC: data.push_back(8'h00);
      MSG_DELAY_REQ: data.push_back(8'h01);
      MSG_FOLLOW_UP: data.push_back(8'h02);
      MSG_DELAY_RESP: data.push_back(8'h03);
      default: data.push_back(8'h05);
    endcase
    data.push_back(m.msg inside {MSG_SYNC, MSG_FOLLOW_UP} ? 8'hFD : 8'h7F);
    for (int i = 9; i >= 0; i--) data.push_back(m.ts[8*i+:8]);
    if (length >= 54) for (int i = 9; i >= 0; i--) data.push_back(m.req[8*i+:8]);
    while (data.size() < tag_at + (m.hsr ? 8 : 2) + length) data.push_back(8'h00);
    while (data.size() < 60 || data.size() < m.pad_to) data.push_back(8'h00);
    if (m.hsr) put16(data, tag_at + 2, {m.path, 12'(data.size() - 14 - (m.vlan ? 4 : 0))});
    return data;
  endfunction

  // Fields the residence and the peer models read back
  class tb_ptp_view;
    bit           valid;
    int           off;
    int           msg;
    bit   [ 7:0]  domain;
    bit           two_step;
    longint       cf;
    bit   [79:0]  src;
    bit   [15:0]  seq;
    bit   [79:0]  ts;
    bit   [79:0]  req;
    bit   [47:0]  sa;
  endclass

  function automatic tb_ptp_view parse_ptp(const ref bytes_t data);
    tb_ptp_view view = new();
    int offset = 12;
    view.valid = 0;
    if (data.size() < 60) return view;
    for (int i = 0; i < 6; i++) view.sa = {view.sa[39:0], data[6+i]};
    if (get16(data, offset) == 16'h8100) offset += 4;
    if (get16(data, offset) == 16'h892F) offset += 6;
    if (get16(data, offset) != 16'h88F7 || data.size() < offset + 2 + 54) return view;
    view.off = offset + 2;
    view.valid = 1;
    view.msg = int'(data[view.off][3:0]);
    view.domain = data[view.off+4];
    view.two_step = data[view.off+6][1];
    for (int i = 0; i < 8; i++) view.cf = {view.cf[55:0], data[view.off+8+i]};
    for (int i = 0; i < 10; i++) view.src = {view.src[71:0], data[view.off+20+i]};
    view.seq = get16(data, view.off + 30);
    for (int i = 0; i < 10; i++) view.ts = {view.ts[71:0], data[view.off+34+i]};
    for (int i = 0; i < 10; i++) view.req = {view.req[71:0], data[view.off+44+i]};
    return view;
  endfunction

  // A frame seen at the pins
  class tb_ptp_seen;
    bytes_t bytes;
    longint sfd_ps;
    longint end_ps;
    bit good;
  endclass

  // ---------------------------------------------------------------------------
  // TIME OF DAY AT AN INSTANT
  // ---------------------------------------------------------------------------
  class tb_ptp_top;
    static virtual tb_ptp_if tod;
  endclass

  class tb_ptp_tod;
    longint sec = -1;
    int ns;
    int frac;
    longint offset_ps;

    // Reads the outputs at the next falling core edge, where they are stable, together with the
    // rising edge that started their cycle.
    task automatic take(longint instant_ps);
      virtual tb_ptp_if vif = tb_ptp_top::tod;
      if (vif == null) return;
      @(negedge vif.clk);
      sec = longint'(vif.tod_sec);
      ns = int'(vif.tod_ns);
      frac = int'(vif.tod_frac);
      offset_ps = instant_ps - vif.edge_ps;
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // RESIDENCE CHECKER
  // ---------------------------------------------------------------------------
  class tb_ptp_checker;
    tb_env env;
    mailbox #(tb_ptp_seen) node_out[2];  // PTP frames the node sent on A and B, for the peers
    bit listen[2];
    int errors = 0;

    function new(tb_env env);
      this.env = env;
      node_out[0] = new();
      node_out[1] = new();
    endfunction

    function void start();
      bnt_ptp_reset_stats();
      fork
        rx_tap(PORT_A);
        rx_tap(PORT_B);
        tx_tap(PORT_A);
        tx_tap(PORT_B);
        s_axis_tap();
        m_axis_tap();
      join_none
    endfunction

    function void fail(string text);
      errors++;
      env.scoreboard.error({"ptp: ", text});
    endfunction

    function void stage(const ref bytes_t data);
      bnt_ptp_byte_clear();
      foreach (data[i]) bnt_ptp_byte_push(int'(data[i]));
    endfunction

    function void ingress(int port, const ref bytes_t data, input longint sfd_ps,
                          input longint end_ps, input bit good, input tb_ptp_tod tod);
      stage(data);
      void'(bnt_ptp_ingress(port, sfd_ps, end_ps, int'(good), tod.sec, tod.ns, tod.frac,
                            tod.offset_ps));
    endfunction

    function void egress(int port, const ref bytes_t data, input longint sfd_ps,
                         input longint end_ps, input bit good, input int in_port, input int in_sec,
                         input int in_ns);
      tb_ptp_view view;
      stage(data);
      if (bnt_ptp_egress(port, sfd_ps, end_ps, int'(good), in_port, in_sec, in_ns) != 0)
        fail(bnt_ptp_message());
      if (port < 2 && listen[port]) begin
        view = parse_ptp(data);
        if (view.valid) begin
          tb_ptp_seen seen = new();
          seen.bytes = data;
          seen.sfd_ps = sfd_ps;
          seen.end_ps = end_ps;
          seen.good = good;
          void'(node_out[port].try_put(seen));
        end
      end
    endfunction

    // Ring receive pins: the SFD-in instant is the edge that samples the SFD (its upper nibble at
    // MII speeds).
    task automatic rx_tap(int port);
      virtual tb_gmii_if vif = env.gmii[port];
      bytes_t octets;
      bit in_burst = 0;
      bit sfd_seen = 0;
      bit error = 0;
      bit low_half = 1;
      bit [3:0] low = 0;
      bit [3:0] last_nibble = 0;
      longint sfd_ps = 0;
      tb_ptp_tod tod;
      forever begin
        @(posedge vif.rx_clk);
        if (vif.rx_dv !== 1'b1) begin
          if (sfd_seen) finish_rx(port, octets, sfd_ps, error || !low_half, tod);
          in_burst = 0;
          sfd_seen = 0;
          continue;
        end
        if (!in_burst) begin
          in_burst = 1;
          octets.delete();
          error = 0;
          low_half = 1;
          last_nibble = 0;
        end
        if (vif.rx_er === 1'b1) error = 1;
        if (!sfd_seen) begin
          if (vif.speed == 0 ? vif.rxd == 8'hD5 : (last_nibble == 4'h5 && vif.rxd[3:0] == 4'hD))
          begin
            sfd_seen = 1;
            sfd_ps = $time;
            tod = new();
            fork
              tod.take(sfd_ps);
            join_none
          end
          last_nibble = vif.rxd[3:0];
        end else if (vif.speed == 0) begin
          octets.push_back(vif.rxd);
        end else if (low_half) begin
          low = vif.rxd[3:0];
          low_half = 0;
        end else begin
          octets.push_back({vif.rxd[3:0], low});
          low_half = 1;
        end
      end
    endtask

    function void finish_rx(int port, bytes_t octets, longint sfd_ps, bit error, tb_ptp_tod tod);
      bytes_t frame;
      bit [31:0] fcs;
      bit good;
      if (octets.size() < 18) return;
      for (int i = 0; i < octets.size() - 4; i++) frame.push_back(octets[i]);
      for (int i = 0; i < 4; i++) fcs[8*i+:8] = octets[octets.size()-4+i];
      good = !error && fcs == crc32(frame, frame.size());
      ingress(port, frame, sfd_ps, $time, good, tod);
    endfunction

    // Ring transmit pins, decoded on the falling edge like the PHY model does
    task automatic tx_tap(int port);
      virtual tb_gmii_if vif = env.gmii[port];
      bytes_t octets;
      bit was_en = 0;
      bit error = 0;
      bit low_half = 1;
      bit [3:0] low = 0;
      longint sfd_ps = 0;
      forever begin
        @(negedge vif.tx_clk);
        if (vif.tx_en === 1'b1) begin
          if (!was_en) begin
            octets.delete();
            error = 0;
            low_half = 1;
            sfd_ps = 0;
          end
          was_en = 1;
          if (vif.tx_er === 1'b1) error = 1;
          if (vif.speed == 0) begin
            octets.push_back(vif.txd);
            if (octets.size() == 8) sfd_ps = vif.tx_edge_ps;
          end else if (low_half) begin
            low = vif.txd[3:0];
            low_half = 0;
          end else begin
            octets.push_back({vif.txd[3:0], low});
            low_half = 1;
            if (octets.size() == 8) sfd_ps = vif.tx_edge_ps;
          end
        end else if (was_en) begin
          was_en = 0;
          finish_tx(port, octets, sfd_ps, vif.tx_edge_ps, error);
        end
      end
    endtask

    function void finish_tx(int port, bytes_t octets, longint sfd_ps, longint end_ps, bit error);
      bytes_t frame;
      bit [31:0] fcs;
      if (octets.size() < 8 + 18 || octets[7] != 8'hD5) return;
      for (int i = 8; i < octets.size() - 4; i++) frame.push_back(octets[i]);
      for (int i = 0; i < 4; i++) fcs[8*i+:8] = octets[octets.size()-4+i];
      egress(port, frame, sfd_ps, end_ps, !error && fcs == crc32(frame, frame.size()), -1, 0, 0);
    endfunction

    // Interlink in: the reference instant is the first cycle the first beat is presented
    task automatic s_axis_tap();
      virtual tb_axis_if #(2) vif = env.source.vif;
      virtual tb_ptp_if top = tb_ptp_top::tod;
      bytes_t frame;
      bit open = 0;
      bit presented = 0;
      longint present_ps = 0;
      longint start_ps = 0;
      tb_ptp_tod tod;
      if (top == null) return;
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          open = 0;
          presented = 0;
          continue;
        end
        if (vif.tvalid === 1'b1 && vif.tuser[1] && !presented) begin
          presented  = 1;
          present_ps = top.edge_ps;
        end
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          if (vif.tuser[1]) begin
            frame.delete();
            open = 1;
            start_ps = present_ps;
            presented = 0;
          end
          if (open) begin
            for (int i = 0; i < 4; i++) if (vif.tkeep[i]) frame.push_back(vif.tdata[8*i+:8]);
            if (vif.tlast) begin
              open = 0;
              tod = new();
              ingress(PORT_C, frame, start_ps, top.edge_ps, !vif.tuser[0], tod);
            end
          end
        end
      end
    endtask

    // Interlink out: the egress instant is the first cycle the first beat is presented, and the
    // tuser of that beat carries the ingress time of day
    task automatic m_axis_tap();
      virtual tb_axis_if #(56) vif = env.sink.vif;
      virtual tb_ptp_if top = tb_ptp_top::tod;
      bytes_t frame;
      bit open = 0;
      bit presented = 0;
      longint present_ps = 0;
      longint start_ps = 0;
      bit [55:0] user;
      bit [55:0] start_user;
      if (top == null) return;
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          open = 0;
          presented = 0;
          continue;
        end
        if (vif.tvalid === 1'b1 && vif.tuser[1] && !presented) begin
          presented  = 1;
          present_ps = top.edge_ps;
          user = vif.tuser;
        end
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          if (vif.tuser[1]) begin
            frame.delete();
            open = 1;
            start_ps = present_ps;
            start_user = user;
            presented = 0;
          end
          if (open) begin
            for (int i = 0; i < 4; i++) if (vif.tkeep[i]) frame.push_back(vif.tdata[8*i+:8]);
            if (vif.tlast) begin
              open = 0;
              egress(PORT_C, frame, start_ps, top.edge_ps, 1, int'(start_user[3:2]),
                     int'(start_user[53:38]), int'(start_user[37:8]));
            end
          end
        end
      end
    endtask

    // Waits for the generated frames still due, then reports those that never came
    task automatic finish(int timeout_us = 100);
      longint limit = $time + longint'(timeout_us) * 1_000_000;
      while ($time < limit && (bnt_ptp_pending(0) + bnt_ptp_pending(1) + bnt_ptp_pending(2)) != 0)
        #(100_000);
      bnt_ptp_now($time);
      while (bnt_ptp_missing() != 0) fail(bnt_ptp_message());
    endtask

    // Prints the residence figures and fails outside the target. Returns the number of checks.
    function longint summary(string tag, int speed_mbps, int min_checks = 1);
      longint count;
      longint total = 0;
      real sum = 0.0;
      real worst = 0.0;
      real pair_sum;
      real pair_max;
      real mean;
      string names[3] = '{"A", "B", "C"};
      for (int in_port = 0; in_port < 3; in_port++)
        for (int out_port = 0; out_port < 3; out_port++) begin
          count = bnt_ptp_stat(STAT_COUNT, in_port, out_port);
          if (count == 0) continue;
          pair_sum = bnt_ptp_stat(STAT_SUM, in_port, out_port) / 1000.0;
          pair_max = bnt_ptp_stat(STAT_MAX_ABS, in_port, out_port) / 1000.0;
          total += count;
          sum += pair_sum;
          if (pair_max > worst) worst = pair_max;
          $display("RESIDENCE %s speed %0d pair %s->%s count %0d sum_ns %0.4f max_ns %0.3f mean_ns %0.3f",
                   tag, speed_mbps, names[in_port], names[out_port], count, pair_sum, pair_max,
                   pair_sum / count);
          if (count >= 100 && (pair_sum / count > 1.0 || pair_sum / count < -1.0))
            fail($sformatf("residence mean %0.3f ns on %s->%s over %0d messages exceeds 1 ns",
                           pair_sum / count, names[in_port], names[out_port], count));
        end
      mean = total != 0 ? sum / total : 0.0;
      $display("RESIDENCE %s speed %0d total count %0d sum_ns %0.4f max_ns %0.3f mean_ns %0.3f",
               tag, speed_mbps, total, sum, worst, mean);
      count = bnt_ptp_stat(STAT_TUSER_COUNT, 0, 0);
      if (count != 0)
        $display("TUSER %s count %0d mean_ns %0.3f max_ns %0.3f", tag, count,
                 bnt_ptp_stat(STAT_TUSER_SUM, 0, 0) / 1000.0 / count,
                 bnt_ptp_stat(STAT_TUSER_MAX_ABS, 0, 0) / 1000.0);
      if (bnt_ptp_stat(STAT_TUSER_SKIPPED, 0, 0) != 0)
        $display("TUSER %s %0d deliveries not compared, a step fell between their SFD and its capture",
                 tag, bnt_ptp_stat(STAT_TUSER_SKIPPED, 0, 0));
      $display("WINDOW %s checked %0d departures", tag, bnt_ptp_stat(STAT_WINDOW_COUNT, 0, 0));
      if (total < min_checks)
        fail($sformatf("only %0d event messages checked, at least %0d expected", total,
                       min_checks));
      if (mean > 1.0 || mean < -1.0)
        fail($sformatf("residence mean %0.3f ns over %0d messages exceeds 1 ns", mean, total));
      return total;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // CONFIGURATION HELPERS
  // ---------------------------------------------------------------------------
  task automatic ptp_configure(tb_env env, bit [2:0] two_step = 3'b000, bit [1:0] pdelay_en = 2'b00,
                               int fu_timeout_us = 1000);
    env.reg_write(REG_CLOCK_ID_HI, NODE_CLOCK_ID[63:32]);
    env.reg_write(REG_CLOCK_ID_LO, NODE_CLOCK_ID[31:0]);
    env.reg_write(REG_FU_TIMEOUT, fu_timeout_us);
    env.reg_write(REG_PTP_CTRL, {16'h0, 8'h00, 2'b00, pdelay_en, 1'b0, two_step});
  endtask

  task automatic ptp_set_addend(tb_env env, bit [3:0] whole, bit [31:0] fraction);
    // The write commits a few cycles before the call returns; the model takes the change from the
    // time given here.
    bnt_ptp_now($time + 30_000);
    env.reg_write(REG_TB_ADDEND_FRAC, fraction);
    bnt_ptp_now($time + 30_000);
    env.reg_write(REG_TB_ADDEND_INT, {28'h0, whole});
  endtask

  task automatic ptp_step(tb_env env, longint sec, int ns);
    env.reg_write(REG_TB_SET_SEC_LO, sec[31:0]);
    env.reg_write(REG_TB_SET_SEC_HI, {16'h0, sec[47:32]});
    env.reg_write(REG_TB_SET_NS, ns);
    bnt_ptp_now($time + 30_000);
    env.reg_write(REG_TB_CTRL, 32'h1 << TB_CTRL_STEP);
  endtask

  task automatic ptp_slew(tb_env env, int ns, int rate = 'h10000);
    env.reg_write(REG_TB_SLEW_RATE, rate);
    env.reg_write(REG_TB_SLEW_NS, ns);
    bnt_ptp_now($time + 30_000);
    env.reg_write(REG_TB_CTRL, 32'h1 << TB_CTRL_SLEW);
  endtask

  // Compares the PTP counters with the model
  task automatic ptp_check_counters(tb_env env, tb_ptp_checker residence);
    bit [31:0] value;
    longint expected;
    longint slack;
    bnt_ptp_now($time);
    for (int k = 0; k <= PTP_CNT_PDELAY_LAST; k++) begin
      env.reg_read(REG_PTP_CNT + 4 * k, value);
      expected = bnt_ptp_counter(k);
      slack = bnt_ptp_counter_slack(k);
      if (expected >= 0 && (longint'(value) < expected || longint'(value) > expected + slack))
        residence.fail($sformatf("PTP counter %0d reads %0d, model %0d%s", k, value, expected,
                                 slack != 0 ? $sformatf(" to %0d", expected + slack) : ""));
    end
  endtask

  // ---------------------------------------------------------------------------
  // GRANDMASTER AND SLAVE MODELS
  // ---------------------------------------------------------------------------
  // Sends Syncs (one-step, or two-step with Follow_Ups) or Delay_Reqs into the node. A message
  // reaches each port after its own path delay with seeded variation, and its correctionField holds
  // the residence the upstream clocks added on that path.
  class tb_ptp_gm;
    tb_env env;
    int ports[$];
    bit hsr = 1;  // ring copies carry an HSR tag
    bit two_step = 0;
    int msg = MSG_SYNC;
    bit [7:0] domain = 0;
    bit [79:0] src;
    bit [47:0] sa;
    bit vlan = 0;
    int interval_ns = 4000;
    int path_ns[3] = '{300, 900, 200};
    int jitter_ns = 200;
    int fu_gap_ns = 600;
    bit [15:0] seq = 0;
    bit [15:0] hsr_seq = 0;
    longint offset_ns = 1_000_000_000;  // grandmaster time minus simulation time
    int sent = 0;
    int drop_fu_port = -1;  // Follow_Ups on this port are lost
    int drop_fu_percent = 0;
    int pad_to = 0;
    int flags = 0;  // model flags of every frame sent
    tb_rand_stream rng;  // own random stream, else tb_rand

    function new(tb_env env, bit [47:0] sa, bit [79:0] src);
      this.env = env;
      this.sa = sa;
      this.src = src;
    endfunction

    function tb_ptp_msg message(int port, int kind);
      tb_ptp_msg m = new();
      m.msg = kind;
      m.domain = domain;
      m.src = src;
      m.seq = seq;
      m.sa = sa;
      m.vlan = vlan;
      m.hsr = hsr && port != PORT_C;
      m.two_step = kind == MSG_SYNC && two_step;
      m.pad_to = pad_to;
      m.cf = longint'(tb_rand_stream::range_of(rng, 0, 3_000)) * 65536
          + tb_rand_stream::range_of(rng, 0, 65535);
      return m;
    endfunction

    function tb_frame frame_of(tb_ptp_msg m);
      tb_frame frame = new(build_ptp(m));
      frame.flags = flags;
      return frame;
    endfunction

    function void put(int port, tb_frame frame);
      if (port == PORT_C) env.send_c(frame);
      else env.send_ring(port, frame);
    endfunction

    task automatic send_one();
      longint origin_ns = $time / 1000 + offset_ns;
      bit [15:0] sync_hsr = hsr_seq;
      bit [15:0] fu_hsr = hsr_seq + 1;
      hsr_seq += two_step ? 2 : 1;
      foreach (ports[i]) begin
        automatic int port = ports[i];
        automatic int delay = path_ns[port] + int'(tb_rand_stream::range_of(rng, 0, 2 * jitter_ns))
            - jitter_ns;
        automatic tb_ptp_msg event_msg = message(port, msg);
        automatic tb_ptp_msg follow = message(port, MSG_FOLLOW_UP);
        automatic bit lose = port == drop_fu_port
            || tb_rand_stream::chance_of(rng, drop_fu_percent);
        event_msg.hsr_seq = sync_hsr;
        follow.hsr_seq = fu_hsr;
        event_msg.ts = two_step ? ptp_time(origin_ns - 5) : ptp_time(origin_ns);
        follow.ts = ptp_time(origin_ns);
        if (delay < 0) delay = 0;
        fork
          begin
            #(longint'(delay) * 1000);
            if (port == PORT_C) begin
              // Adjacent on the interlink, so no other injection falls between them
              put(port, frame_of(event_msg));
              if (two_step && !lose) put(port, frame_of(follow));
            end else begin
              put(port, frame_of(event_msg));
              if (two_step && !lose) begin
                #(longint'(fu_gap_ns) * 1000);
                put(port, frame_of(follow));
              end
            end
          end
        join_none
      end
      seq++;
      sent++;
    endtask

    task automatic run(int count);
      repeat (count) begin
        send_one();
        #(longint'(interval_ns + int'(tb_rand_stream::range_of(rng, 0, interval_ns / 4))) * 1000);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // PEER DELAY NEIGHBOR
  // ---------------------------------------------------------------------------
  // Answers the node's Pdelay_Req messages on one ring port as the neighbor at the far end of a
  // link with the given delays, one-step or two-step, and may lose responses.
  class tb_ptp_peer;
    tb_env env;
    tb_ptp_checker residence;
    int port;
    bit two_step = 0;
    int delay_ns = 500;  // mean link delay
    int asym_ns = 0;  // request direction longer by this, response shorter
    int jitter_ns = 4;
    int lose_percent = 0;
    int lose_fu_percent = 0;
    bit [79:0] identity;
    bit [47:0] sa;
    longint offset_ns = 64'd5_000_000_000;  // neighbor time minus simulation time
    int answered = 0;
    int lost = 0;
    bit [15:0] req_seq = 0;
    bit wrap_second = 0;  // every other two-step answer has t2 and t3 in different seconds
    tb_rand_stream rng;  // own random stream, else tb_rand

    function new(tb_env env, tb_ptp_checker residence, int port);
      this.env = env;
      this.residence = residence;
      this.port = port;
      identity = {64'h0200_00FF_FE00_0100 + port, 16'h0001};
      sa = 48'h0200_0000_0500 + port;
      residence.listen[port] = 1;
    endfunction

    task automatic run();
      tb_ptp_seen seen;
      tb_ptp_view view;
      forever begin
        residence.node_out[port].get(seen);
        view = parse_ptp(seen.bytes);
        if (!view.valid || view.msg != MSG_PDELAY_REQ || !seen.good) continue;
        if (tb_rand_stream::chance_of(rng, lose_percent)) begin
          lost++;
          continue;
        end
        fork
          answer(view, seen.sfd_ps);
        join_none
      end
    endtask

    // A one-step answer must know its SFD instant before it is queued. Waits for an idle line
    // at a receive clock edge and counts the edges of the PHY model's idle gap, preamble and SFD.
    task automatic sfd_ahead_ps(output longint instant_ps);
      virtual tb_gmii_if vif = env.gmii[port];
      int gap;
      int edges;
      do @(posedge vif.rx_clk); while (env.phy[port].busy || env.phy[port].tx_queue.num() != 0);
      gap = 12 - env.phy[port].idle_bytes;
      if (gap < 0) gap = 0;
      edges = vif.speed == 0 ? gap + 9 : 2 * gap + 17;
      instant_ps = $time + longint'($floor(edges * vif.period_ps(vif.rx_ppm) + 0.5));
    endtask

    task automatic answer(tb_ptp_view request, longint t1_ps);
      int jitter = int'(tb_rand_stream::range_of(rng, 0, 2 * jitter_ns)) - jitter_ns;
      longint t2_ps = t1_ps + (longint'(delay_ns + asym_ns / 2 + jitter)) * 1000;
      longint back_ps = longint'(delay_ns - asym_ns / 2) * 1000;
      longint predicted_ps;
      longint t3_ps;
      tb_ptp_msg resp = new();
      tb_ptp_msg follow;
      tb_frame frame;
      // The far end receives the request after the link delay, and its response is not
      // seen at the node before the delay of the way back
      while ($time < t2_ps + back_ps) #(1000);
      resp.msg = MSG_PDELAY_RESP;
      resp.domain = request.domain;
      resp.src = identity;
      resp.seq = request.seq;
      resp.req = request.src;
      resp.sa = sa;
      resp.two_step = two_step;
      if (!two_step) begin
        sfd_ahead_ps(predicted_ps);
        t3_ps = predicted_ps - back_ps;
        resp.cf = ((t3_ps - t2_ps) * 65536) / 1000;
        frame = new(build_ptp(resp));
        env.send_ring(port, frame);
        while (!frame.sent) #(10_000);
        if (frame.sfd_in_ps - predicted_ps > 10 || predicted_ps - frame.sfd_in_ps > 10)
          residence.fail($sformatf("peer on %s put its SFD at %0d ps, its cf assumed %0d ps",
                                   port_name(port), frame.sfd_in_ps, predicted_ps));
      end else begin
        // The neighbor's clock is moved so that t2 falls 1 ns before a second boundary
        if (wrap_second && answered % 2 == 0)
          offset_ns = 64'd1_000_000_000 * (t2_ps / 64'd1_000_000_000_000 + 2) - t2_ps / 1000 - 1;
        resp.ts = ptp_time(t2_ps / 1000 + offset_ns);
        resp.cf = ((t2_ps % 1000) * -65536) / 1000;
        frame = new(build_ptp(resp));
        env.send_ring(port, frame);
        while (!frame.sent) #(10_000);
        t3_ps = frame.sfd_in_ps - back_ps;
        if (tb_rand_stream::chance_of(rng, lose_fu_percent)) begin
          lost++;
          return;
        end
        follow = new();
        follow.msg = MSG_PDELAY_RESP_FU;
        follow.domain = request.domain;
        follow.src = identity;
        follow.seq = request.seq;
        follow.req = request.src;
        follow.sa = sa;
        follow.ts = ptp_time(t3_ps / 1000 + offset_ns);
        follow.cf = ((t3_ps % 1000) * 65536) / 1000;
        frame = new(build_ptp(follow));
        env.send_ring(port, frame);
      end
      answered++;
    endtask

    // A Pdelay_Req of the neighbor, which the node must answer
    function void request(bit [7:0] domain = 0);
      tb_ptp_msg m = new();
      tb_frame frame;
      m.msg = MSG_PDELAY_REQ;
      m.domain = domain;
      m.src = identity;
      m.seq = req_seq++;
      m.sa = sa;
      m.cf = longint'(tb_rand_stream::range_of(rng, 0, 1000)) * 65536;
      frame = new(build_ptp(m));
      env.send_ring(port, frame);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // BACKGROUND LOAD
  // ---------------------------------------------------------------------------
  // Plain HSR frames on a ring port at up to the given share of its line rate: most go on to the
  // other ring port, the rest are addressed to the node and only delivered. Interlink frames are
  // injected into both ring ports.
  class tb_ptp_load;
    tb_env env;
    bit stop = 0;
    int percent = 90;
    int forward_percent = 70;
    int c_percent = 20;  // interlink load against the ring line rate
    bit [15:0] seq[2] = '{16'h4000, 16'h8000};
    int sent[3] = '{0, 0, 0};

    function new(tb_env env);
      this.env = env;
    endfunction

    task automatic ring(int port);
      tb_frame frame;
      int len;
      int gap;
      bit [47:0] da;
      while (!stop) begin
        len = int'(tb_rand::range(60, 1514));
        da  = tb_rand::chance(forward_percent) ? OTHER_DA_LOAD : env.own_mac;
        frame = ring_frame(48'h0200_0000_6000 + port, seq[port]++, da, len);
        // On the wire a frame takes len + 24 byte times with the PHY model's minimum gap
        gap = (len + 12) * 100 / percent - len - 24;
        frame.gap = gap < 0 ? 0 : gap;
        frame.flags = FL_LOSSY;
        env.send_ring(port, frame);
        sent[port]++;
        while (env.phy[port].tx_queue.num() > 1 && !stop) #(200_000);
      end
    endtask

    task automatic interlink(longint byte_ps);
      tb_frame frame;
      int len;
      longint period_ps;
      while (!stop) begin
        len = int'(tb_rand::range(60, 1514));
        frame = plain_frame(48'h0200_0000_7000, OTHER_DA_LOAD, len);
        frame.flags = FL_LOSSY;
        env.send_c(frame);
        sent[PORT_C]++;
        period_ps = longint'(len + 24) * byte_ps * 100 / c_percent;
        #(period_ps);
        while (env.source.tx_queue.num() > 1 && !stop) #(200_000);
      end
    endtask

    function void start(int speed_mbps);
      longint byte_ps = speed_mbps == 1000 ? 8000 : (speed_mbps == 100 ? 80000 : 800000);
      fork
        ring(PORT_A);
        ring(PORT_B);
        if (c_percent > 0) interlink(byte_ps);
      join_none
    endfunction
  endclass

endpackage

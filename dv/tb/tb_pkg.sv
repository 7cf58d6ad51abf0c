`timescale 1ps / 1ps

package tb_pkg;

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  import "DPI-C" function void bnt_model_init(input int verbose);
  import "DPI-C" function void bnt_model_time(input longint time_ps);
  import "DPI-C" function void bnt_model_core_reset();
  import "DPI-C" function void bnt_model_flush_expect();
  import "DPI-C" function void bnt_model_reg_write(
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function void bnt_model_link(
    input int port,
    input int up
  );
  import "DPI-C" function void bnt_model_tx_reset(
    input int port,
    input int in_reset
  );
  import "DPI-C" function void bnt_model_byte_clear();
  import "DPI-C" function void bnt_model_byte_push(input int value);
  import "DPI-C" function int bnt_model_ingress(
    input int port,
    input int status,
    input longint time_ps,
    input int flags
  );
  import "DPI-C" function int bnt_model_observe(
    input int port,
    input int bad,
    input int in_port,
    input int cls,
    input longint time_ps
  );
  import "DPI-C" function string bnt_model_message();
  import "DPI-C" function int bnt_model_outstanding(input int port);
  import "DPI-C" function int bnt_model_drop_optional(input int port);
  import "DPI-C" function int bnt_model_lossy_dropped(input int port);
  import "DPI-C" function int unsigned bnt_model_counter(input int addr);
  import "DPI-C" function void bnt_model_dont_care(input int addr);
  import "DPI-C" function int unsigned bnt_model_counter_slack(input int addr);
  import "DPI-C" function int bnt_model_sup_missing(
    input int port,
    input longint time_ps
  );
  import "DPI-C" function string bnt_model_sup_message();
  import "DPI-C" function longint bnt_model_tick_time(
    input longint after_ps,
    input int ahead
  );
  import "DPI-C" function int bnt_model_nt_check(
    input int by_mac,
    input int index,
    input longint mac,
    input longint time_ps,
    input int status,
    input int mac_lo,
    input int mac_hi,
    input int count_a,
    input int count_b,
    input int age_a,
    input int age_b
  );
  import "DPI-C" function int bnt_model_nt_mac(
    input int index,
    output longint mac
  );
  import "DPI-C" function int bnt_model_nt_open(input longint mac);
  import "DPI-C" function int unsigned bnt_model_irq_node(output int unsure);
  import "DPI-C" function int bnt_model_unmatched(input int port);
  import "DPI-C" function void bnt_model_dump(input int port);
  import "DPI-C" function int bnt_model_lre_held();
  import "DPI-C" function int bnt_model_mode_value();
  import "DPI-C" function void bnt_model_stop_egress(
      input int port,
      input int stop
  );
  import "DPI-C" function int bnt_model_undecided();

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int PORT_A = 0;
  localparam int PORT_B = 1;
  localparam int PORT_C = 2;

  localparam int ST_FCS = 1;
  localparam int ST_RXER = 2;
  localparam int ST_ALIGN = 4;
  localparam int ST_TRUNC = 8;

  localparam int FL_CUT_UNKNOWN = 1;
  localparam int FL_LOSSY = 2;
  localparam int FL_MODE_UNSURE = 4;
  localparam int FL_ANY_INPORT = 16;
  localparam int FL_MAYBE_BAD = 32;
  localparam int FL_LINK_UNSURE = 64;
  localparam int FL_UNDERRUN = 128;
  localparam int FL_PORT_DISABLE = 256;  // a port disable may end the cut-through copy bad
  localparam int FL_UNSURE = FL_CUT_UNKNOWN | FL_LOSSY | FL_MAYBE_BAD;

  localparam int MODE_DANH = 0;
  localparam int MODE_DANP = 1;
  localparam int MODE_HSR_SAN = 2;
  localparam int MODE_HSR_PRP = 3;

  localparam int SPEED_1000 = 0;
  localparam int SPEED_100 = 1;
  localparam int SPEED_10 = 2;

  localparam int CLS_PLAIN = 0;
  localparam int CLS_SUPERVISION = 1;
  localparam int CLS_LINK_LOCAL = 2;
  localparam int CLS_PTP_EVENT = 3;
  localparam int CLS_PTP_GENERAL = 4;
  localparam int CLS_PDELAY = 5;

  localparam int unsigned DONT_CARE = 32'hFFFF_FFFF;
  localparam real CORE_PERIOD_PS = 1.0e6 / 384.0;

  // Register addresses
  localparam int REG_ID = 'h000;
  localparam int REG_VERSION = 'h004;
  localparam int REG_CTRL = 'h008;
  localparam int REG_MODE = 'h010;
  localparam int REG_MODE_STATUS = 'h014;
  localparam int REG_MAC_LO = 'h018;
  localparam int REG_MAC_HI = 'h01C;
  localparam int REG_PORT_CTRL = 'h020;
  localparam int REG_PORT_STATUS = 'h024;
  localparam int REG_FILTER_CTRL = 'h028;
  localparam int REG_MCAST_LO0 = 'h030;
  localparam int REG_QUEUE_FRAME_LIMIT = 'h050;
  localparam int REG_PORT_CELL_LIMIT = 'h054;
  localparam int REG_PRIO_CTRL = 'h058;
  localparam int REG_DUP_FORGET = 'h060;
  localparam int REG_DUP_TICK = 'h064;
  localparam int REG_IRQ_STATUS = 'h100;
  localparam int REG_SUP_CTRL = 'h190;
  localparam int REG_NODE_TICK = 'h194;
  localparam int REG_LIFE_CHECK = 'h198;
  localparam int REG_NODE_FORGET = 'h19C;
  localparam int REG_PATH_FORGET = 'h1A0;
  localparam int REG_NT_CTRL = 'h1A4;
  localparam int REG_NT_INDEX = 'h1A8;
  localparam int REG_NT_KEY_LO = 'h1AC;
  localparam int REG_NT_KEY_HI = 'h1B0;
  localparam int REG_NT_STATUS = 'h1B4;
  localparam int REG_NT_MAC_LO = 'h1B8;
  localparam int REG_NT_MAC_HI = 'h1BC;
  localparam int REG_NT_COUNT_A = 'h1C0;
  localparam int REG_NT_COUNT_B = 'h1C4;
  localparam int REG_NT_AGE_A = 'h1C8;
  localparam int REG_NT_AGE_B = 'h1CC;
  localparam int REG_NODE_COUNT = 'h1D0;
  localparam int REG_PROXY_COUNT = 'h1D4;
  localparam int REG_PORT_CNT = 'h200;
  localparam int REG_GLOBAL_CNT = 'h2C0;
  localparam int REG_LRE_CNT = 'h340;
  localparam int REG_NODE_CNT = 'h3A0;

  localparam int LRE_ERRORS = 0;
  localparam int LRE_UNIQUE = 1;
  localparam int LRE_DUPLICATE = 2;
  localparam int LRE_MULTI = 3;

  localparam int NODE_SUP_SENT = 0;
  localparam int NODE_SUP_RX = 1;
  localparam int NODE_ADDED = 2;
  localparam int NODE_REMOVED = 3;
  localparam int NODE_TABLE_FULL = 4;
  localparam int NODE_A_PATH_LOST = 5;
  localparam int NODE_B_PATH_LOST = 6;

  localparam int IRQ_NODE_ADDED = 14;
  localparam int IRQ_NODE_REMOVED = 15;
  localparam int IRQ_PATH_LOST = 16;
  localparam int IRQ_NODE_TABLE_FULL = 17;

  localparam int CNT_RX_GOOD = 0;
  localparam int CNT_RX_FCS_ERR = 1;
  localparam int CNT_RX_ERR = 2;
  localparam int CNT_RX_ALIGN_ERR = 3;
  localparam int CNT_RX_RUNT = 4;
  localparam int CNT_RX_OVERSIZE = 5;
  localparam int CNT_RX_TRUNC = 6;
  localparam int CNT_RX_TS_MISMATCH = 7;
  localparam int CNT_RX_LSDU_ERR = 8;
  localparam int CNT_RX_WRONG_LAN = 9;
  localparam int CNT_RX_OWN_DROP = 10;
  localparam int CNT_RX_ADM_DROP = 11;
  localparam int CNT_TX_FRAMES = 12;
  localparam int CNT_TX_UNDERRUN = 13;
  localparam int CNT_TX_TAIL_DROP = 14;
  localparam int CNT_TX_BAD = 15;

  typedef byte unsigned bytes_t[$];

  function automatic int port_counter(int port, int k);
    return REG_PORT_CNT + 'h40 * port + 4 * k;
  endfunction

  function automatic int global_counter(int k);
    return REG_GLOBAL_CNT + 4 * k;
  endfunction

  function automatic int lre_counter(int port, int k);
    return REG_LRE_CNT + 'h20 * port + 4 * k;
  endfunction

  function automatic int node_counter(int k);
    return REG_NODE_CNT + 4 * k;
  endfunction

  function automatic string lre_name(int k);
    case (k)
      LRE_ERRORS: return "LRE_ERRORS";
      LRE_UNIQUE: return "LRE_UNIQUE";
      LRE_DUPLICATE: return "LRE_DUPLICATE";
      default: return "LRE_MULTI";
    endcase
  endfunction

  function automatic string node_counter_name(int k);
    case (k)
      NODE_SUP_SENT: return "SUP_SENT";
      NODE_SUP_RX: return "SUP_RX";
      NODE_ADDED: return "NODE_ADDED";
      NODE_REMOVED: return "NODE_REMOVED";
      NODE_TABLE_FULL: return "NODE_TABLE_FULL";
      NODE_A_PATH_LOST: return "A_PATH_LOST";
      default: return "B_PATH_LOST";
    endcase
  endfunction

  function automatic string port_name(int port);
    return port == PORT_A ? "a" : (port == PORT_B ? "b" : "c");
  endfunction

  // ---------------------------------------------------------------------------
  // RANDOM NUMBERS
  // ---------------------------------------------------------------------------
  // Own generator, so both simulators draw the same sequence for one seed.
  class tb_rand;
    static bit [63:0] state = 64'h9E37_79B9_7F4A_7C15;
    static int unsigned seed_value = 1;

    static function void seed(int unsigned value);
      seed_value = value;
      state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, value} ^ ({32'h0, value} << 29);
      void'(next());
      void'(next());
    endfunction

    static function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[47:16];
    endfunction

    static function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + next() % (high - low + 1);
    endfunction

    static function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // Values drawn from tb_rand by two processes in one time step come in the simulator's order of
  // the two, so a process that runs beside others and whose values shape the stimulus takes a
  // stream of its own, numbered within the test and seeded from the test seed.
  class tb_rand_stream;
    bit [63:0] state;

    function new(int unsigned number);
      state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, tb_rand::seed_value}
          ^ ({32'h0, tb_rand::seed_value} << 29) ^ ({32'h0, number} << 40);
      void'(next());
      void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[47:16];
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + next() % (high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction

    // From the stream given, or from tb_rand where there is none
    static function int unsigned range_of(tb_rand_stream stream, int unsigned low,
                                          int unsigned high);
      return stream != null ? stream.range(low, high) : tb_rand::range(low, high);
    endfunction

    static function bit chance_of(tb_rand_stream stream, int unsigned percent);
      return stream != null ? stream.chance(percent) : tb_rand::chance(percent);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // FRAME BUILDING
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] crc32(const ref bytes_t data, input int count);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ {24'h0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic void put16(ref bytes_t data, input int offset, input bit [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  function automatic bit [15:0] get16(const ref bytes_t data, input int offset);
    return {data[offset], data[offset+1]};
  endfunction

  // HSR-tagged frame of one key
  function automatic bit is_hsr_key(bytes_t frame, bit [47:0] sa, bit [15:0] seq);
    bit [47:0] frame_sa;
    if (frame.size() < 20) return 0;
    for (int i = 0; i < 6; i++) frame_sa = {frame_sa[39:0], frame[6+i]};
    return frame_sa == sa && get16(frame, 12) == 16'h892F && get16(frame, 16) == seq;
  endfunction

  // Whether seen is expected whole, or with bad set a prefix of it
  function automatic bit same_or_prefix(bytes_t seen, bytes_t expected, bit bad);
    if (bad ? seen.size() > expected.size() : seen.size() != expected.size()) return 0;
    foreach (seen[i]) if (seen[i] != expected[i]) return 0;
    return 1;
  endfunction

  function automatic void push_mac(ref bytes_t data, input bit [47:0] mac);
    for (int i = 5; i >= 0; i--) data.push_back(mac[8*i+:8]);
  endfunction

  function automatic void push16(ref bytes_t data, input bit [15:0] value);
    data.push_back(value[15:8]);
    data.push_back(value[7:0]);
  endfunction

  // Frame description handed to a builder
  class tb_frame_spec;
    bit          [47:0] da         = 48'hFFFF_FFFF_FFFF;
    bit          [47:0] sa         = 48'h0200_0000_0100;
    bit                 vlan       = 0;
    bit          [ 2:0] pcp        = 0;
    bit          [11:0] vid        = 12'd10;
    bit                 hsr        = 0;
    bit          [ 3:0] path       = 0;
    bit          [15:0] seq        = 0;
    int                 cls        = CLS_PLAIN;
    bit          [ 3:0] ptp_type   = 0;
    int                 len        = 60;  // bytes without FCS, after any tag
    int unsigned        id         = 0;
    bit                 rct        = 0;
    bit          [ 3:0] rct_lan    = 4'hA;
    bit          [15:0] rct_seq    = 0;
    int                 lsdu_delta = 0;  // deliberate LSDU error
  endclass

  // Builds a frame that tshark decodes completely: IPv4/UDP for plain frames, so a PRP trailer is
  // seen as an Ethernet trailer, and full PTP headers for PTP classes.
  function automatic bytes_t build_frame(tb_frame_spec spec);
    bytes_t             data;
    int                 tag_at;
    int                 body_start;
    int                 target;
    bit          [15:0] etype;
    bit          [15:0] sum;
    int unsigned        acc;
    int                 ip_len;
    int                 ptp_len;

    push_mac(data, spec.da);
    push_mac(data, spec.sa);
    if (spec.vlan) begin
      push16(data, 16'h8100);
      push16(data, {spec.pcp, 1'b0, spec.vid});
    end
    tag_at = data.size();
    if (spec.hsr) begin
      push16(data, 16'h892F);
      push16(data, 16'h0);
      push16(data, spec.seq);
    end

    case (spec.cls)
      CLS_PTP_EVENT, CLS_PTP_GENERAL, CLS_PDELAY: etype = 16'h88F7;
      CLS_SUPERVISION: etype = 16'h88FB;
      default: etype = 16'h0800;
    endcase
    push16(data, etype);
    body_start = data.size();
    target = spec.len - (spec.rct ? 6 : 0);

    if (etype == 16'h88F7) begin
      // PTP header, 34 bytes, then the message body (Announce 30, Pdelay and Delay_Resp 20, others 10)
      ptp_len = 44;
      if (spec.ptp_type inside {4'h2, 4'h3, 4'h9, 4'hA}) ptp_len = 54;
      if (spec.ptp_type == 4'hB) ptp_len = 64;
      data.push_back({4'h0, spec.ptp_type});
      data.push_back(8'h02);
      push16(data, 16'(ptp_len));
      data.push_back(8'h00);
      data.push_back(8'h00);
      push16(data, 16'h0000);  // flagField, one-step
      for (int i = 0; i < 8; i++) data.push_back(8'h00);  // correctionField
      for (int i = 0; i < 4; i++) data.push_back(8'h00);
      push_mac(data, {spec.sa[47:24], 16'hFFFE, spec.sa[23:16]});
      push16(data, {spec.sa[15:0]});
      push16(data, 16'h0001);
      push16(data, spec.id[15:0]);
      data.push_back(8'h00);
      data.push_back(8'h7F);
      for (int i = 34; i < ptp_len; i++) data.push_back(8'h00);
    end else if (etype == 16'h88FB) begin
      // Supervision: path and version, sequence, TLV type 23 with the MAC, then TLV 0
      push16(data, 16'h0001);
      push16(data, spec.id[15:0]);
      data.push_back(8'd23);
      data.push_back(8'd6);
      push_mac(data, spec.sa);
      data.push_back(8'd0);
      data.push_back(8'd0);
    end else begin
      // IPv4/UDP sized to fill the frame
      ip_len = target - body_start;
      if (ip_len < 28) ip_len = 28;
      data.push_back(8'h45);
      data.push_back(8'h00);
      push16(data, ip_len[15:0]);
      push16(data, spec.id[15:0]);
      push16(data, 16'h0000);
      data.push_back(8'd64);
      data.push_back(8'd17);
      push16(data, 16'h0000);
      for (int i = 0; i < 4; i++) data.push_back(8'(192 - i * 24));
      for (int i = 0; i < 4; i++) data.push_back(8'(192 - i * 24 + 1));
      acc = 0;
      for (int i = 0; i < 20; i += 2) acc += get16(data, body_start + i);
      acc = (acc & 16'hFFFF) + (acc >> 16);
      acc = (acc & 16'hFFFF) + (acc >> 16);
      sum = ~acc[15:0];
      put16(data, body_start + 10, sum);
      push16(data, 16'd49200);  // ports without a dissector
      push16(data, 16'd49201);
      push16(data, 16'(ip_len - 20));
      push16(data, 16'h0000);
      push16(data, spec.id[31:16]);
      push16(data, spec.id[15:0]);
    end
    if (etype == 16'h0800) while (data.size() < target) data.push_back(8'(data.size() ^ spec.id));
    else while (data.size() < target) data.push_back(8'h00);

    if (spec.hsr) begin
      int lsdu = data.size() + (spec.rct ? 6 : 0) - 14 - (spec.vlan ? 4 : 0) + spec.lsdu_delta;
      put16(data, tag_at + 2, {spec.path, 12'(lsdu)});
    end
    if (spec.rct) begin
      int lsdu = data.size() + 6 - 14 - (spec.vlan ? 4 : 0);
      push16(data, spec.rct_seq);
      push16(data, {spec.rct_lan, 12'(lsdu)});
      push16(data, 16'h88FB);
    end
    return data;
  endfunction

  function automatic bit [47:0] class_da(int cls, bit [47:0] da);
    case (cls)
      CLS_PTP_EVENT, CLS_PTP_GENERAL: return 48'h011B_1900_0000;
      CLS_PDELAY: return 48'h0180_C200_000E;
      CLS_LINK_LOCAL: return 48'h0180_C200_0003;
      CLS_SUPERVISION: return 48'h0115_4E00_0100;
      default: return da;
    endcase
  endfunction

  // Sets class-dependent DA and message type
  function automatic void spec_class(tb_frame_spec spec, int cls);
    spec.cls = cls;
    spec.da  = class_da(cls, spec.da);
    case (cls)
      CLS_PTP_EVENT: spec.ptp_type = 4'h0;
      CLS_PTP_GENERAL: spec.ptp_type = 4'hB;
      CLS_PDELAY: spec.ptp_type = 4'h2;
      default: spec.ptp_type = 4'h0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // FRAMES IN FLIGHT
  // ---------------------------------------------------------------------------
  typedef enum int {
    ERR_NONE,
    ERR_FCS,
    ERR_RXER,
    ERR_ODD_NIBBLE,
    ERR_LINK_CUT,
    ERR_CLOCK_STOP,
    ERR_ABORT,
    ERR_NO_SOF,
    ERR_NO_LAST,
    ERR_TKEEP,
    ERR_CLOCK_PAUSE
  } err_e;

  class tb_frame;
    bytes_t bytes;
    err_e err = ERR_NONE;
    int err_at = 20;  // byte of the error, cut or stop
    longint stop_ps = 0;
    int flags = 0;
    int gap = 0;  // extra idle bytes or beats before the frame
    string mark = "";  // pcap mark of a frame corrupted on purpose
    bit to_model = 1;
    int unsigned id;
    longint sfd_in_ps;
    longint first_fire_ps;  // interlink: when the first beat was taken
    bit sent;

    function new(bytes_t data = {});
      bytes = data;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // PCAP
  // ---------------------------------------------------------------------------
  class tb_pcap;
    int fd;
    int marks_fd;
    int count;

    function new(string path);
      fd = $fopen(path, "wb");
      marks_fd = $fopen({path, ".marks"}, "w");
      count = 0;
      put32(32'hA1B2_3C4D);  // nanosecond timestamps
      put16le(2);
      put16le(4);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    endfunction

    function void put8(int value);
      $fwrite(fd, "%c", value[7:0]);
    endfunction

    function void put16le(int value);
      put8(value);
      put8(value >> 8);
    endfunction

    function void put32(bit [31:0] value);
      for (int i = 0; i < 4; i++) put8(value[8*i+:8]);
    endfunction

    // A record shorter than orig_len is a frame cut short, and it is marked as such.
    function void write(const ref bytes_t data, input longint time_ps, input int orig_len,
                        input string mark = "");
      longint ns;
      ns = time_ps / 1000;
      count++;
      put32(32'(ns / 1_000_000_000));
      put32(32'(ns % 1_000_000_000));
      put32(data.size());
      put32(orig_len > data.size() ? orig_len : data.size());
      foreach (data[i]) put8(data[i]);
      if (orig_len > data.size()) $fwrite(marks_fd, "%0d trunc\n", count);
      else if (mark != "") $fwrite(marks_fd, "%0d %s\n", count, mark);
    endfunction

    function void close();
      $fclose(fd);
      $fclose(marks_fd);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  class tb_scoreboard;
    int errors = 0;
    longint last_activity_ps = 0;

    function void error(string text);
      errors++;
      $display("%t ERROR %s", $time, text);
    endfunction

    function void stage(const ref bytes_t data);
      bnt_model_byte_clear();
      foreach (data[i]) bnt_model_byte_push(int'(data[i]));
    endfunction

    function void ingress(int port, const ref bytes_t data, input int status, input longint time_ps,
                          input int flags);
      stage(data);
      void'(bnt_model_ingress(port, status, time_ps, flags));
    endfunction

    function void observe(int port, const ref bytes_t data, input bit bad, input int in_port,
                          input int cls, input longint time_ps);
      last_activity_ps = $time;
      stage(data);
      if (bnt_model_observe(port, int'(bad), in_port, cls, time_ps) != 0)
        error($sformatf("egress %s: %s", port_name(port), bnt_model_message()));
    endfunction

    function int outstanding();
      int total = 0;
      for (int port = 0; port < 3; port++) total += bnt_model_outstanding(port);
      return total;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // GMII/MII PHY
  // ---------------------------------------------------------------------------
  class tb_phy;
    virtual tb_gmii_if vif;
    int port;
    tb_scoreboard scoreboard;
    tb_pcap pcap_in;
    tb_pcap pcap_out;
    mailbox #(tb_frame) tx_queue;
    longint sfd_out_log[$];
    bytes_t out_log[$];
    bit bad_log[$];  // per frame of out_log: ended with an inverted FCS and tx_er
    bit busy = 0;
    bit out_open = 0;  // a frame from the node is on the wire
    int idle_bytes = 100;
    longint link_restore_ps = 20_000_000;
    int model_port;  // scoreboard port, -1 when this PHY has no model
    bit cut_allowed = 0;  // a reset may cut a frame on the wire
    int cut_frames = 0;
    int extra_flags = 0;  // added to the flags of every frame that ends meanwhile
    int gap_bytes = 12;  // least idle byte times between two frames
    int preamble_bytes = 7;
    int er_at = -1;  // preamble or SFD position with rx_er high, when not negative

    function new(virtual tb_gmii_if vif, int port, tb_scoreboard scoreboard, string prefix);
      this.vif = vif;
      this.port = port;
      this.model_port = port;
      this.scoreboard = scoreboard;
      tx_queue = new();
      pcap_in = new($sformatf("%s_in.pcap", prefix));
      pcap_out = new($sformatf("%s_out.pcap", prefix));
    endfunction

    function void start();
      vif.rxd = 0;
      vif.rx_dv = 0;
      vif.rx_er = 0;
      vif.link_up = 1;
      fork
        drive_loop();
        monitor_loop();
      join_none
    endfunction

    task automatic rx_cycle(bit [7:0] value, bit dv, bit er);
      @(posedge vif.rx_clk);
      #1;
      vif.rxd   = value;
      vif.rx_dv = dv;
      vif.rx_er = er;
    endtask

    // One byte on the wire: one clock at GMII, two nibbles low first at MII
    task automatic rx_byte(bit [7:0] value, bit dv, bit er);
      if (vif.speed == 0) begin
        rx_cycle(value, dv, er);
      end else begin
        rx_cycle({4'h0, value[3:0]}, dv, er);
        rx_cycle({4'h0, value[7:4]}, dv, er);
      end
    endtask

    task automatic idle(int count);
      repeat (count) rx_byte(8'h00, 0, 0);
    endtask

    // A position of er_at is a byte at 1 Gb/s and a nibble at MII speeds, counted from the first
    // preamble byte, so the SFD holds the last position (the last two at MII).
    task automatic preamble_sfd();
      if (vif.speed == 0) begin
        for (int i = 0; i < preamble_bytes; i++) rx_cycle(8'h55, 1, er_at == i);
        rx_cycle(8'hD5, 1, er_at == preamble_bytes);
      end else begin
        for (int i = 0; i < 2 * preamble_bytes; i++) rx_cycle(8'h05, 1, er_at == i);
        rx_cycle(8'h05, 1, er_at == 2 * preamble_bytes);
        rx_cycle(8'h0D, 1, er_at == 2 * preamble_bytes + 1);
      end
    endtask

    // Bytes after the SFD with no FCS added. The model takes them as a frame, and the capture
    // leaves them out, because such stubs decode as malformed.
    task automatic send_burst(bytes_t octets, int flags = 0);
      int status = er_at >= 0 ? ST_RXER : 0;
      if (idle_bytes < gap_bytes) idle(gap_bytes - idle_bytes);
      preamble_sfd();
      foreach (octets[i]) rx_byte(octets[i], 1, 0);
      rx_cycle(8'h00, 0, 0);
      if (vif.speed != 0) rx_cycle(8'h00, 0, 0);
      idle_bytes = 1;
      if (model_port >= 0)
        scoreboard.ingress(model_port, octets, status, $time, flags | extra_flags);
    endtask

    task automatic drive_loop();
      tb_frame frame;
      forever begin
        tx_queue.get(frame);
        busy = 1;
        send(frame);
        busy = 0;
      end
    endtask

    task automatic send(tb_frame frame);
      bytes_t octets;
      bit [31:0] fcs;
      int status = 0;
      int count;
      bytes_t seen;

      if (idle_bytes < gap_bytes + frame.gap) idle(gap_bytes + frame.gap - idle_bytes);
      fcs = crc32(frame.bytes, frame.bytes.size());
      if (frame.err == ERR_FCS) begin
        fcs = fcs ^ 32'h0000_0100;
        status = ST_FCS;
      end
      octets = frame.bytes;
      for (int i = 0; i < 4; i++) octets.push_back(fcs[8*i+:8]);

      preamble_sfd();
      if (er_at >= 0) status |= ST_RXER;
      @(posedge vif.rx_clk);
      frame.sfd_in_ps = $time;
      #1;
      vif.rx_er = 0;
      if (vif.speed == 0) begin
        vif.rxd = octets[0];
      end else begin
        vif.rxd = {4'h0, octets[0][3:0]};
        rx_cycle({4'h0, octets[0][7:4]}, 1, 0);
      end
      count = 1;

      for (int i = count; i < octets.size(); i++) begin
        if (frame.err == ERR_CLOCK_STOP && i == frame.err_at) break;
        // The receive clock stands still for stop_ps and the frame then goes on to a good end
        if (frame.err == ERR_CLOCK_PAUSE && i == frame.err_at) begin
          vif.rx_stop = 1;
          #(frame.stop_ps);
          vif.rx_stop = 0;
        end
        if (frame.err == ERR_LINK_CUT && i == frame.err_at) vif.link_up = 0;
        if (frame.err == ERR_LINK_CUT && i == frame.err_at + 4) break;
        rx_byte(octets[i], 1, frame.err == ERR_RXER && i == frame.err_at);
      end
      if (frame.err == ERR_RXER) status = ST_RXER;

      if (frame.err == ERR_ODD_NIBBLE && vif.speed != 0) begin
        rx_cycle(8'h0A, 1, 0);
        status = ST_ALIGN;
      end

      if (frame.err == ERR_LINK_CUT) begin
        for (int i = 0; i < frame.err_at + 4 && i < frame.bytes.size(); i++)
        seen.push_back(octets[i]);
        rx_cycle(8'h00, 0, 0);
        bnt_model_link(port, 0);
        if (frame.to_model && model_port >= 0)
          scoreboard.ingress(model_port, seen, ST_TRUNC, $time, frame.flags | extra_flags);
        pcap_in.write(seen, frame.sfd_in_ps, frame.bytes.size());
        frame.sent = 1;
        #(link_restore_ps);
        vif.link_up = 1;
        // Copies to this port are made again once the core has seen the link
        #(2_000_000);
        bnt_model_link(port, 1);
        idle_bytes = 100;
        return;
      end

      // The frame ends where rx_dv falls after the stop, and its last four bytes fail as FCS. The
      // model is given them as frame bytes, so a copy cut anywhere matches as a prefix.
      if (frame.err == ERR_CLOCK_STOP) begin
        for (int i = 0; i < frame.err_at && i < frame.bytes.size(); i++) seen.push_back(octets[i]);
        vif.rx_stop = 1;
        #(frame.stop_ps);
        vif.rx_stop = 0;
        rx_cycle(8'h00, 0, 0);
        if (vif.speed != 0) rx_cycle(8'h00, 0, 0);
        if (frame.to_model && model_port >= 0)
          scoreboard.ingress(model_port, seen, ST_FCS, $time, frame.flags | extra_flags);
        pcap_in.write(seen, frame.sfd_in_ps, frame.bytes.size());
        frame.sent = 1;
        idle_bytes = 1;
        return;
      end

      rx_cycle(8'h00, 0, 0);
      if (vif.speed != 0) rx_cycle(8'h00, 0, 0);
      idle_bytes = 1;
      if (frame.to_model && model_port >= 0)
        scoreboard.ingress(model_port, frame.bytes, status, $time, frame.flags | extra_flags);
      pcap_in.write(frame.bytes, frame.sfd_in_ps, frame.bytes.size(), frame.mark);
      frame.sent = 1;
    endtask

    // Decodes o_txd on the falling edge, where the bytes launched by the last rising edge are stable.
    task automatic monitor_loop();
      bytes_t       octets;
      bit           er_last;
      bit           er_any;
      bit           low_half;
      bit     [3:0] low_nibble;
      bit           was_en = 0;
      longint       sfd_ps = 0;
      longint       last_end_ps = 0;
      int           gap_cycles = 100;
      forever begin
        @(negedge vif.tx_clk);
        if (vif.tx_en === 1'b1) begin
          if (!was_en) begin
            octets.delete();
            er_any   = 0;
            low_half = 1;
            sfd_ps   = 0;
            if (gap_cycles < (vif.speed == 0 ? 12 : 24))
              scoreboard.error($sformatf(
                               "tx %s: inter-frame gap %0d clocks", port_name(port), gap_cycles));
          end
          was_en   = 1;
          out_open = 1;
          if (vif.tx_er === 1'b1) er_any = 1;
          if (vif.speed == 0) begin
            octets.push_back(vif.txd);
            er_last = vif.tx_er;
            if (octets.size() == 8 && sfd_ps == 0) sfd_ps = vif.tx_edge_ps;
          end else if (low_half) begin
            low_nibble = vif.txd[3:0];
            low_half   = 0;
          end else begin
            octets.push_back({vif.txd[3:0], low_nibble});
            er_last  = vif.tx_er;
            low_half = 1;
            if (octets.size() == 8 && sfd_ps == 0) sfd_ps = vif.tx_edge_ps;
          end
          if ($isunknown(vif.txd))
            scoreboard.error($sformatf("tx %s: unknown txd", port_name(port)));
          if (vif.speed != 0 && vif.txd[7:4] != 4'h0)
            scoreboard.error($sformatf(
                             "tx %s: txd[7:4] %h at MII speed", port_name(port), vif.txd[7:4]));
        end else begin
          if (was_en) begin
            finish_frame(octets, er_any, er_last, sfd_ps);
            gap_cycles = 0;
          end
          was_en   = 0;
          out_open = 0;
          if (gap_cycles < 1000) gap_cycles++;
        end
      end
    endtask

    function void finish_frame(bytes_t octets, bit er_any, bit er_last, longint sfd_ps);
      bytes_t frame;
      bit [31:0] fcs;
      bit [31:0] crc;
      bit bad;
      int orig;
      bit [15:0] path_lsdu;
      if (octets.size() < 12 && cut_allowed) begin
        cut_frames++;
        return;
      end
      if (octets.size() < 12) begin
        scoreboard.error($sformatf("tx %s: fragment of %0d bytes", port_name(port), octets.size()));
        return;
      end
      for (int i = 0; i < 7; i++)
      if (octets[i] != 8'h55) begin
        scoreboard.error($sformatf("tx %s: preamble byte %0d is %h", port_name(port), i, octets[i]
                         ));
        return;
      end
      if (octets[7] != 8'hD5) begin
        scoreboard.error($sformatf("tx %s: SFD is %h", port_name(port), octets[7]));
        return;
      end
      for (int i = 8; i < octets.size() - 4; i++) frame.push_back(octets[i]);
      for (int i = 0; i < 4; i++) fcs[8*i+:8] = octets[octets.size()-4+i];
      crc = crc32(frame, frame.size());
      if (fcs == crc && !er_any) begin
        bad = 0;
      end else if (fcs == ~crc && er_last) begin
        bad = 1;
      end else if (cut_allowed) begin
        cut_frames++;
        pcap_out.write(frame, sfd_ps, frame.size() + 1);
        return;
      end else begin
        scoreboard.error($sformatf(
                         "tx %s: frame of %0d bytes ends with FCS %h (crc %h) tx_er %0d",
                         port_name(
                             port
                         ),
                         frame.size(),
                         fcs,
                         crc,
                         er_last
                         ));
        bad = 1;
      end
      // A bad HSR copy cut short keeps the length of the whole frame in its LSDU
      orig = frame.size();
      if (bad && frame.size() >= 20) begin
        path_lsdu = get16(frame, 14);
        if (get16(frame, 12) == 16'h892F) orig = 14 + int'(path_lsdu[11:0]);
      end
      pcap_out.write(frame, sfd_ps, orig);
      sfd_out_log.push_back(sfd_ps);
      out_log.push_back(frame);
      bad_log.push_back(bad);
      if (model_port >= 0) scoreboard.observe(model_port, frame, bad, -1, 0, sfd_ps);
    endfunction

    task automatic wait_idle();
      while (tx_queue.num() != 0 || busy) @(posedge vif.rx_clk);
    endtask

    // Waits for the frame on the wire to end, for at most two maximum frames at the port speed
    task automatic wait_out_closed();
      longint limit_ps;
      limit_ps = $time + 2 * 2100 * (vif.speed == 0 ? 8_000 : (vif.speed == 1 ? 80_000 : 800_000));
      while (out_open && $time < limit_ps) #(100_000);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // AXI4-STREAM SOURCE (interlink in)
  // ---------------------------------------------------------------------------
  class tb_axis_src;
    virtual tb_axis_if #(2) vif;
    tb_scoreboard scoreboard;
    tb_pcap pcap;
    mailbox #(tb_frame) tx_queue;
    int idle_percent = 0;
    bit busy = 0;
    int model_port = PORT_C;

    function new(virtual tb_axis_if #(2) vif, tb_scoreboard scoreboard, string prefix);
      this.vif = vif;
      this.scoreboard = scoreboard;
      tx_queue = new();
      pcap = new($sformatf("%s_in.pcap", prefix));
    endfunction

    function void start();
      vif.tvalid = 0;
      vif.tdata  = 0;
      vif.tkeep  = 0;
      vif.tlast  = 0;
      vif.tuser  = 0;
      fork
        drive_loop();
      join_none
    endfunction

    task automatic drive_loop();
      tb_frame frame;
      forever begin
        tx_queue.get(frame);
        busy = 1;
        send(frame);
        busy = 0;
      end
    endtask

    // Presents one beat and waits until it fires
    task automatic beat(bit [31:0] data, bit [3:0] keep, bit last, bit [1:0] user);
      while (tb_rand::chance(idle_percent)) @(posedge vif.clk);
      #100;
      vif.tdata  = data;
      vif.tkeep  = keep;
      vif.tlast  = last;
      vif.tuser  = user;
      vif.tvalid = 1;
      forever begin
        @(negedge vif.clk);
        if (vif.tready === 1'b1) break;
      end
      @(posedge vif.clk);
      #100;
      vif.tvalid = 0;
    endtask

    task automatic send(tb_frame frame);
      int size;
      int beats;
      int status = 0;
      bytes_t seen;
      // The beat handshake below samples tready at the negative edge, so a frame
      // must start on a clock edge and never mid-cycle.
      repeat (frame.gap + 1) @(posedge vif.clk);
      size  = frame.bytes.size();
      beats = (size + 3) / 4;
      if (frame.err == ERR_NO_LAST) beats = (frame.err_at + 3) / 4;
      frame.sfd_in_ps = $time;
      for (int n = 0; n < beats; n++) begin
        bit [31:0] data = 0;
        bit [ 3:0] keep = 0;
        bit        last = n == beats - 1 && frame.err != ERR_NO_LAST;
        bit [ 1:0] user = 0;
        for (int i = 0; i < 4; i++)
        if (4 * n + i < size) begin
          data[8*i+:8] = frame.bytes[4*n+i];
          keep[i] = 1;
          seen.push_back(frame.bytes[4*n+i]);
        end
        user[1] = n == 0 && frame.err != ERR_NO_SOF;
        user[0] = last && frame.err == ERR_ABORT;
        if (frame.err == ERR_TKEEP && n == frame.err_at / 4 && !last) keep = 4'b0111;
        beat(data, keep, last, user);
        if (n == 0) frame.first_fire_ps = $time;
      end
      if (frame.err == ERR_ABORT || frame.err == ERR_TKEEP || frame.err == ERR_NO_LAST)
        status = ST_TRUNC;
      if (frame.to_model && model_port >= 0 && frame.err != ERR_NO_SOF)
        scoreboard.ingress(model_port, seen, status, $time, frame.flags);
      pcap.write(seen, frame.sfd_in_ps, status != 0 ? frame.bytes.size() + 1 : seen.size());
      frame.sent = 1;
    endtask

    task automatic wait_idle();
      while (tx_queue.num() != 0 || busy) @(posedge vif.clk);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // AXI4-STREAM SINK (interlink out)
  // ---------------------------------------------------------------------------
  class tb_axis_sink;
    virtual tb_axis_if #(56) vif;
    tb_scoreboard scoreboard;
    tb_pcap pcap;
    int ready_percent = 100;
    bit hold = 0;  // tready low until released
    bytes_t out_log[$];
    longint start_log[$];  // first beat fired, per frame of out_log
    bit [55:0] user_log[$];  // first-beat tuser, per frame of out_log
    longint fired_beats = 0;
    longint valid_cycles = 0;
    int model_port = PORT_C;
    bit cut_allowed = 0;  // a core reset may cut the frame on the bus
    int cut_frames = 0;
    bit out_open = 0;  // a frame from the node is on the bus
    longint last_beat_ps = 0;

    function new(virtual tb_axis_if #(56) vif, tb_scoreboard scoreboard, string prefix);
      this.vif = vif;
      this.scoreboard = scoreboard;
      pcap = new($sformatf("%s_out.pcap", prefix));
    endfunction

    function void start();
      vif.tready = 0;
      fork
        ready_loop();
        monitor_loop();
      join_none
    endfunction

    task automatic ready_loop();
      forever begin
        @(posedge vif.clk);
        #100;
        vif.tready = !hold && tb_rand::chance(ready_percent);
      end
    endtask

    task automatic monitor_loop();
      bytes_t frame;
      bit first = 1;
      int in_port;
      int cls;
      bit [55:0] user;
      bit [55:0] first_user;
      longint start_ps;
      forever begin
        @(negedge vif.clk);
        // A core reset cuts the frame on the bus; the SOF rule lets the receiver drop it
        if (vif.rst_n !== 1'b1) begin
          if (!first) cut_open_frame(frame, start_ps, "core reset");
          first = 1;
          out_open = 0;
          continue;
        end
        if (vif.tvalid === 1'b1) valid_cycles++;
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          fired_beats++;
          last_beat_ps = $time;
          user = vif.tuser;
          if (!first && user[1]) begin
            cut_open_frame(frame, start_ps, "SOF inside an open frame");
            first = 1;
          end
          if (first) begin
            if (!user[1]) scoreboard.error("m_axis: first beat without SOF");
            in_port    = int'(user[3:2]);
            cls        = int'(user[7:4]);
            start_ps   = $time;
            first_user = user;
          end else if (user != 0) begin
            scoreboard.error($sformatf("m_axis: tuser %h on a later beat", user));
          end
          if (user[0]) scoreboard.error("m_axis: the node sent ABORT");
          if (!vif.tlast && vif.tkeep != 4'hF)
            scoreboard.error($sformatf("m_axis: tkeep %b before the last beat", vif.tkeep));
          if (vif.tlast && !(vif.tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}))
            scoreboard.error($sformatf("m_axis: tkeep %b on the last beat", vif.tkeep));
          for (int i = 0; i < 4; i++) if (vif.tkeep[i]) frame.push_back(vif.tdata[8*i+:8]);
          first = 0;
          out_open = !vif.tlast;
          if (vif.tlast) begin
            pcap.write(frame, start_ps, frame.size());
            out_log.push_back(frame);
            start_log.push_back(start_ps);
            user_log.push_back(first_user);
            if (model_port >= 0) scoreboard.observe(model_port, frame, 0, in_port, cls, start_ps);
            frame.delete();
            first = 1;
          end
        end
      end
    endtask

    function void cut_open_frame(ref bytes_t frame, input longint start_ps, input string why);
      cut_frames++;
      if (!cut_allowed) scoreboard.error($sformatf("m_axis: frame cut by %s", why));
      pcap.write(frame, start_ps, frame.size() + 1);
      frame.delete();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // AXI4-LITE MASTER
  // ---------------------------------------------------------------------------
  class tb_axil;
    virtual tb_axil_if vif;
    tb_scoreboard scoreboard;
    int timeout_cycles = 2000;
    bit mixed_order = 0;  // +AXIL_ORDER=mixed
    int unsigned writes = 0;

    function new(virtual tb_axil_if vif, tb_scoreboard scoreboard);
      string order;
      this.vif = vif;
      this.scoreboard = scoreboard;
      if ($value$plusargs("AXIL_ORDER=%s", order)) begin
        if (order == "mixed") mixed_order = 1;
        else if (order != "together") $error("+AXIL_ORDER=%s: expected mixed or together", order);
      end
    endfunction

    function void start();
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.bready  = 0;
      vif.arvalid = 0;
      vif.rready  = 0;
      vif.awaddr  = 0;
      vif.wdata   = 0;
      vif.wstrb   = 0;
      vif.araddr  = 0;
    endfunction

    // With mixed_order the writes take turns at AW with W, AW ahead of W and W ahead of AW, the
    // late channel following one cycle after the early one fired. Every fourth write also has a
    // read of ID presented in its first cycle, beside AW and W.
    task automatic write(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit aw_done = 0;
      bit w_done = 0;
      int cycles = 0;
      int order = 0;  // 0 together, 1 AW first, 2 W first
      bit beside = 0;
      bit beside_done = 0;
      if (mixed_order) begin
        beside = writes % 4 == 3;
        order  = beside ? 0 : writes % 3;
        writes++;
      end
      if (beside)
        fork
          begin
            bit [31:0] id;
            read(REG_ID, id);
            beside_done = 1;
          end
        join_none
      @(posedge vif.clk);
      #100;
      vif.awaddr = 16'(addr);
      vif.wdata  = data;
      vif.wstrb  = strb;
      vif.bready = 1;
      if (order != 2) vif.awvalid = 1;
      if (order != 1) vif.wvalid = 1;
      while (!(aw_done && w_done)) begin
        @(negedge vif.clk);
        if (vif.awvalid && vif.awready === 1'b1) aw_done = 1;
        if (vif.wvalid && vif.wready === 1'b1) w_done = 1;
        @(posedge vif.clk);
        #100;
        vif.awvalid = !aw_done && (order != 2 || w_done);
        vif.wvalid  = !w_done && (order != 1 || aw_done);
        if (++cycles > timeout_cycles) begin
          scoreboard.error($sformatf("AXI4-Lite write %h: no ready", addr));
          return;
        end
      end
      forever begin
        @(negedge vif.clk);
        if (vif.bvalid === 1'b1) break;
        if (++cycles > timeout_cycles) begin
          scoreboard.error($sformatf("AXI4-Lite write %h: no response", addr));
          return;
        end
      end
      if (vif.bresp != 2'b00)
        scoreboard.error($sformatf("AXI4-Lite write %h: bresp %0d", addr, vif.bresp));
      @(posedge vif.clk);
      #100;
      vif.bready = 0;
      if (beside) wait (beside_done);
    endtask

    task automatic read(int addr, output bit [31:0] data);
      int cycles = 0;
      @(posedge vif.clk);
      #100;
      vif.araddr  = 16'(addr);
      vif.arvalid = 1;
      vif.rready  = 1;
      forever begin
        @(negedge vif.clk);
        if (vif.arready === 1'b1) break;
        if (++cycles > timeout_cycles) begin
          scoreboard.error($sformatf("AXI4-Lite read %h: no ready", addr));
          data = 0;
          return;
        end
      end
      @(posedge vif.clk);
      #100;
      vif.arvalid = 0;
      // The response may come in the cycle of the address or later
      forever begin
        if (vif.rvalid === 1'b1) break;
        @(negedge vif.clk);
        if (vif.rvalid === 1'b1) break;
        if (++cycles > timeout_cycles) begin
          scoreboard.error($sformatf("AXI4-Lite read %h: no response", addr));
          data = 0;
          return;
        end
      end
      data = vif.rdata;
      if (vif.rresp != 2'b00)
        scoreboard.error($sformatf("AXI4-Lite read %h: rresp %0d", addr, vif.rresp));
      @(posedge vif.clk);
      #100;
      vif.rready = 0;
    endtask
  endclass

endpackage

// Register map of the AXI4-Lite register file: addresses, reset values and fields.
package bnt_regs_pkg;

  import bnt_pkg::*;
  import bnt_cfg_pkg::*;

  localparam int ADDR_W = 16;
  localparam int WORD_ADDR_W = ADDR_W - 2;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  function automatic word_addr_t word(addr_t byte_addr);
    return word_addr_t'(byte_addr >> 2);
  endfunction

  // ---------------------------------------------------------------------------
  // ADDRESSES
  // ---------------------------------------------------------------------------
  localparam addr_t ADDR_ID = 16'h000;
  localparam addr_t ADDR_VERSION = 16'h004;
  localparam addr_t ADDR_CTRL = 16'h008;
  localparam addr_t ADDR_MODE = 16'h010;
  localparam addr_t ADDR_MODE_STATUS = 16'h014;
  localparam addr_t ADDR_MAC_LO = 16'h018;
  localparam addr_t ADDR_MAC_HI = 16'h01C;
  localparam addr_t ADDR_PORT_CTRL = 16'h020;
  localparam addr_t ADDR_PORT_STATUS = 16'h024;
  localparam addr_t ADDR_FILTER_CTRL = 16'h028;
  localparam addr_t ADDR_MCAST_LO0 = 16'h030;
  localparam addr_t ADDR_QUEUE_FRAME_LIMIT = 16'h050;
  localparam addr_t ADDR_PORT_CELL_LIMIT = 16'h054;
  localparam addr_t ADDR_PRIO_CTRL = 16'h058;
  localparam addr_t ADDR_DUP_FORGET = 16'h060;
  localparam addr_t ADDR_DUP_TICK = 16'h064;
  localparam addr_t ADDR_TB_CTRL = 16'h080;
  localparam addr_t ADDR_TB_ADDEND_FRAC = 16'h084;
  localparam addr_t ADDR_TB_ADDEND_INT = 16'h088;
  localparam addr_t ADDR_TB_SET_SEC_LO = 16'h08C;
  localparam addr_t ADDR_TB_SET_SEC_HI = 16'h090;
  localparam addr_t ADDR_TB_SET_NS = 16'h094;
  localparam addr_t ADDR_TB_SLEW_NS = 16'h098;
  localparam addr_t ADDR_TB_SLEW_RATE = 16'h09C;
  localparam addr_t ADDR_TB_SNAP_SEC_LO = 16'h0A0;
  localparam addr_t ADDR_TB_SNAP_SEC_HI = 16'h0A4;
  localparam addr_t ADDR_TB_SNAP_NS = 16'h0A8;
  localparam addr_t ADDR_TB_SNAP_SUBNS = 16'h0AC;
  localparam addr_t ADDR_TB_SNAP_RES_LO = 16'h0B0;
  localparam addr_t ADDR_TB_SNAP_RES_HI = 16'h0B4;
  localparam addr_t ADDR_TB_EPOCH = 16'h0B8;
  localparam addr_t ADDR_PULSE_CTRL = 16'h0C0;
  localparam addr_t ADDR_PULSE_WIDTH = 16'h0C4;
  localparam addr_t ADDR_SAMPLE_PERIOD_NS = 16'h0C8;
  localparam addr_t ADDR_SAMPLE_PERIOD_FRAC = 16'h0CC;
  localparam addr_t ADDR_A_RX_LAT = 16'h0D0;
  localparam addr_t ADDR_A_TX_LAT = 16'h0D4;
  localparam addr_t ADDR_B_RX_LAT = 16'h0D8;
  localparam addr_t ADDR_B_TX_LAT = 16'h0DC;
  localparam addr_t ADDR_PTP_CTRL = 16'h0E0;
  localparam addr_t ADDR_CLOCK_ID_LO = 16'h0E4;
  localparam addr_t ADDR_CLOCK_ID_HI = 16'h0E8;
  localparam addr_t ADDR_A_ASYM = 16'h0EC;
  localparam addr_t ADDR_B_ASYM = 16'h0F0;
  localparam addr_t ADDR_FU_TIMEOUT = 16'h0F4;
  localparam addr_t ADDR_PDELAY_INTERVAL = 16'h0F8;
  localparam addr_t ADDR_PDELAY_TIMEOUT = 16'h0FC;
  localparam addr_t ADDR_IRQ_STATUS = 16'h100;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h104;
  localparam addr_t ADDR_PDELAY_FILTER = 16'h108;
  localparam addr_t ADDR_PDELAY_STATUS = 16'h10C;
  localparam addr_t ADDR_A_LINK_DELAY = 16'h110;
  localparam addr_t ADDR_B_LINK_DELAY = 16'h114;
  localparam addr_t ADDR_BMCA_CTRL = 16'h120;
  localparam addr_t ADDR_DATASET_0 = 16'h124;
  localparam addr_t ADDR_DATASET_1 = 16'h128;
  localparam addr_t ADDR_UTC_OFFSET = 16'h12C;
  localparam addr_t ADDR_SYNC_INTERVAL = 16'h130;
  localparam addr_t ADDR_ANNOUNCE_INTERVAL = 16'h134;
  localparam addr_t ADDR_SERVO_CTRL = 16'h140;
  localparam addr_t ADDR_SERVO_KP = 16'h144;
  localparam addr_t ADDR_SERVO_KI = 16'h148;
  localparam addr_t ADDR_STEP_THRESHOLD = 16'h14C;
  localparam addr_t ADDR_COMBINE_WINDOW = 16'h150;
  localparam addr_t ADDR_HOLDOVER_TIME = 16'h154;
  localparam addr_t ADDR_PTP_STATUS = 16'h160;
  localparam addr_t ADDR_GM_ID_LO = 16'h164;
  localparam addr_t ADDR_GM_ID_HI = 16'h168;
  localparam addr_t ADDR_PARENT_ID_LO = 16'h16C;
  localparam addr_t ADDR_PARENT_ID_HI = 16'h170;
  localparam addr_t ADDR_PARENT_PORT = 16'h174;
  localparam addr_t ADDR_A_OFFSET = 16'h178;
  localparam addr_t ADDR_B_OFFSET = 16'h17C;
  localparam addr_t ADDR_C_OFFSET = 16'h180;
  localparam addr_t ADDR_ADDEND_FRAC_NOW = 16'h184;
  localparam addr_t ADDR_ADDEND_INT_NOW = 16'h188;
  localparam addr_t ADDR_SUP_CTRL = 16'h190;
  localparam addr_t ADDR_NODE_TICK = 16'h194;
  localparam addr_t ADDR_LIFE_CHECK = 16'h198;
  localparam addr_t ADDR_NODE_FORGET = 16'h19C;
  localparam addr_t ADDR_PATH_FORGET = 16'h1A0;
  localparam addr_t ADDR_NT_CTRL = 16'h1A4;
  localparam addr_t ADDR_NT_INDEX = 16'h1A8;
  localparam addr_t ADDR_NT_KEY_LO = 16'h1AC;
  localparam addr_t ADDR_NT_KEY_HI = 16'h1B0;
  localparam addr_t ADDR_NT_STATUS = 16'h1B4;
  localparam addr_t ADDR_NT_MAC_LO = 16'h1B8;
  localparam addr_t ADDR_NT_MAC_HI = 16'h1BC;
  localparam addr_t ADDR_NT_COUNT_A = 16'h1C0;
  localparam addr_t ADDR_NT_COUNT_B = 16'h1C4;
  localparam addr_t ADDR_NT_AGE_A = 16'h1C8;
  localparam addr_t ADDR_NT_AGE_B = 16'h1CC;
  localparam addr_t ADDR_NODE_COUNT = 16'h1D0;
  localparam addr_t ADDR_PROXY_COUNT = 16'h1D4;

  // ---------------------------------------------------------------------------
  // COUNTER SLOTS
  // ---------------------------------------------------------------------------
  // Counters sit in one word per slot from 0x200, slot = (address - 0x200) / 4.
  localparam addr_t ADDR_COUNTERS = 16'h200;
  localparam int COUNTER_SLOT_W = 7;  // 0x200 to 0x3FC
  localparam int PORT_SLOT = 0;  // 16 per port
  localparam int GLOBAL_SLOT = 48;
  localparam int PTP_SLOT = 52;
  localparam int LRE_SLOT = 80;  // 0x340
  localparam int LRE_SLOT_STRIDE = 8;  // 0x20 per port
  localparam int NODE_SLOT = 104;  // 0x3A0

  // Port, global and PTP counters keep the order of stat_ev_t, so their slot is their bit.
  localparam int DIRECT_CNT = $bits(stat_ev_t) - NUM_EGRESS * LRE_CNT - NODE_CNT;

  // ---------------------------------------------------------------------------
  // FIXED VALUES AND RESET VALUES
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h424E_5448;  // "BNTH"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [31:0] RESET_QUEUE_FRAME_LIMIT = 32'd64;
  localparam logic [31:0] RESET_PORT_CELL_LIMIT = 32'd192;
  localparam logic [31:0] RESET_DUP_FORGET = 32'd400;
  localparam logic [31:0] RESET_DUP_TICK = 32'd384_000;
  localparam logic [31:0] RESET_TB_ADDEND_FRAC = 32'h9AAA_AAAB;
  localparam logic [31:0] RESET_TB_ADDEND_INT = 32'd2;
  localparam logic [31:0] RESET_TB_SLEW_RATE = 32'h0001_0000;
  localparam logic [31:0] RESET_PULSE_WIDTH = 32'd1000;
  localparam logic [31:0] RESET_SAMPLE_PERIOD_NS = 32'd208_333;
  localparam logic [31:0] RESET_SAMPLE_PERIOD_FRAC = 32'h5555_5555;
  localparam logic [31:0] RESET_FU_TIMEOUT = 32'd1000;
  localparam logic [31:0] RESET_PDELAY_INTERVAL = 32'd1_000_000;
  localparam logic [31:0] RESET_PDELAY_TIMEOUT = 32'd10_000;
  localparam logic [31:0] RESET_PDELAY_FILTER = 32'd3;
  localparam logic [31:0] RESET_BMCA_CTRL = 32'h0000_0300;  // announceReceiptTimeout 3
  localparam logic [31:0] RESET_DATASET_0 = 32'hFEF8_8080;  // accuracy, class 248, priorities 128
  localparam logic [31:0] RESET_DATASET_1 = 32'h00A0_FFFF;  // internal oscillator, variance
  localparam logic [31:0] RESET_UTC_OFFSET = 32'd37;
  localparam logic [31:0] RESET_SYNC_INTERVAL = 32'd125_000;
  localparam logic [31:0] RESET_ANNOUNCE_INTERVAL = 32'd1_000_000;
  localparam logic [31:0] RESET_SERVO_KP = 32'h8000_0000;  // per Sync, 2^-32 per unit
  localparam logic [31:0] RESET_SERVO_KI = 32'h1000_0000;
  localparam logic [31:0] RESET_STEP_THRESHOLD = 32'd20_000;
  localparam logic [31:0] RESET_COMBINE_WINDOW = 32'd100;
  localparam logic [31:0] RESET_HOLDOVER_TIME = 32'd3_000_000;
  localparam logic [31:0] RESET_NODE_TICK = 32'd384_000;  // 1 ms
  localparam logic [31:0] RESET_LIFE_CHECK = 32'd2000;
  localparam logic [31:0] RESET_NODE_FORGET = 32'd60_000;
  localparam logic [31:0] RESET_PATH_FORGET = 32'd6000;

  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------
  // Implemented bits of each read/write register
  localparam logic [31:0] MASK_MODE = 32'h0000_0173;
  localparam logic [31:0] MASK_MAC_HI = 32'h0000_FFFF;
  localparam logic [31:0] MASK_PORT_CTRL = 32'h0000_00F7;
  localparam logic [31:0] MASK_FILTER_CTRL = 32'h0000_0003;
  localparam logic [31:0] MASK_MCAST_HI = 32'h8000_FFFF;
  localparam logic [31:0] MASK_LIMIT = 32'h0000_03FF;
  localparam logic [31:0] MASK_PRIO_CTRL = 32'h0000_0007;
  localparam logic [31:0] MASK_TICK = 32'h00FF_FFFF;
  localparam logic [31:0] MASK_TB_ADDEND_INT = 32'h0000_000F;
  localparam logic [31:0] MASK_SEC_HI = 32'h0000_FFFF;
  localparam logic [31:0] MASK_NS = 32'h3FFF_FFFF;
  localparam logic [31:0] MASK_TB_SLEW_RATE = 32'h0001_FFFF;
  localparam logic [31:0] MASK_PULSE_CTRL = 32'h0000_0003;
  localparam logic [31:0] MASK_IRQ = 32'(2 ** IRQ_W - 1);
  localparam logic [31:0] MASK_PTP_CTRL = 32'h0000_FF37;
  localparam logic [31:0] MASK_US_24 = 32'h00FF_FFFF;
  localparam logic [31:0] MASK_PDELAY_FILTER = 32'h0000_000F;
  localparam logic [31:0] MASK_BMCA_CTRL = 32'h0000_0F17;
  localparam logic [31:0] MASK_DATASET_1 = 32'h00FF_FFFF;
  localparam logic [31:0] MASK_HALF = 32'h0000_FFFF;
  localparam logic [31:0] MASK_NT_INDEX = 32'h0000_00FF;
  localparam logic [31:0] MASK_BIT0 = 32'h0000_0001;
  localparam logic [31:0] MASK_ALL = 32'hFFFF_FFFF;

  // Field positions
  localparam int CTRL_CLEAR_COUNTERS = 0;
  localparam int MODE_NET_ID_LSB = 4;
  localparam int MODE_LAN_B_BIT = 8;
  localparam int PORT_SPEED_A_LSB = 4;
  localparam int PORT_SPEED_B_LSB = 6;
  localparam int MCAST_VALID_BIT = 31;
  localparam int TB_CTRL_SNAPSHOT = 0;
  localparam int TB_CTRL_STEP = 1;
  localparam int TB_CTRL_SLEW = 2;
  localparam int SLEW_RATE_ONE_NS = 16;
  localparam int PTP_PDELAY_EN_LSB = 4;
  localparam int PTP_DOMAIN_LSB = 8;
  localparam int BMCA_SLAVE_ONLY_BIT = 4;
  localparam int BMCA_TIMEOUT_LSB = 8;
  localparam int NT_CTRL_READ_INDEX = 0;
  localparam int NT_CTRL_READ_MAC = 1;

  // ---------------------------------------------------------------------------
  // READ/WRITE REGISTERS
  // ---------------------------------------------------------------------------
  // In map order. The four PHY latencies are kept apart because they have no mask.
  typedef enum logic [5:0] {
    RW_MODE,
    RW_MAC_LO,
    RW_MAC_HI,
    RW_PORT_CTRL,
    RW_FILTER_CTRL,
    RW_MCAST_LO0,
    RW_MCAST_HI0,
    RW_MCAST_LO1,
    RW_MCAST_HI1,
    RW_MCAST_LO2,
    RW_MCAST_HI2,
    RW_MCAST_LO3,
    RW_MCAST_HI3,
    RW_QUEUE_FRAME_LIMIT,
    RW_PORT_CELL_LIMIT,
    RW_PRIO_CTRL,
    RW_DUP_FORGET,
    RW_DUP_TICK,
    RW_TB_ADDEND_FRAC,
    RW_TB_ADDEND_INT,
    RW_TB_SET_SEC_LO,
    RW_TB_SET_SEC_HI,
    RW_TB_SET_NS,
    RW_TB_SLEW_NS,
    RW_TB_SLEW_RATE,
    RW_PULSE_CTRL,
    RW_PULSE_WIDTH,
    RW_SAMPLE_PERIOD_NS,
    RW_SAMPLE_PERIOD_FRAC,
    RW_PTP_CTRL,
    RW_CLOCK_ID_LO,
    RW_CLOCK_ID_HI,
    RW_A_ASYM,
    RW_B_ASYM,
    RW_FU_TIMEOUT,
    RW_PDELAY_INTERVAL,
    RW_PDELAY_TIMEOUT,
    RW_IRQ_ENABLE,
    RW_PDELAY_FILTER,
    RW_BMCA_CTRL,
    RW_DATASET_0,
    RW_DATASET_1,
    RW_UTC_OFFSET,
    RW_SYNC_INTERVAL,
    RW_ANNOUNCE_INTERVAL,
    RW_SERVO_CTRL,
    RW_SERVO_KP,
    RW_SERVO_KI,
    RW_STEP_THRESHOLD,
    RW_COMBINE_WINDOW,
    RW_HOLDOVER_TIME,
    RW_SUP_CTRL,
    RW_NODE_TICK,
    RW_LIFE_CHECK,
    RW_NODE_FORGET,
    RW_PATH_FORGET,
    RW_NT_INDEX,
    RW_NT_KEY_LO,
    RW_NT_KEY_HI,
    RW_COUNT
  } rw_e;

  localparam int NUM_RW = int'(RW_COUNT);
  localparam int NUM_LAT = 4;

  function automatic addr_t rw_addr(int index);
    addr_t addr;
    case (rw_e'(index))
      RW_MODE: addr = ADDR_MODE;
      RW_MAC_LO: addr = ADDR_MAC_LO;
      RW_MAC_HI: addr = ADDR_MAC_HI;
      RW_PORT_CTRL: addr = ADDR_PORT_CTRL;
      RW_FILTER_CTRL: addr = ADDR_FILTER_CTRL;
      RW_QUEUE_FRAME_LIMIT: addr = ADDR_QUEUE_FRAME_LIMIT;
      RW_PORT_CELL_LIMIT: addr = ADDR_PORT_CELL_LIMIT;
      RW_PRIO_CTRL: addr = ADDR_PRIO_CTRL;
      RW_DUP_FORGET: addr = ADDR_DUP_FORGET;
      RW_DUP_TICK: addr = ADDR_DUP_TICK;
      RW_TB_ADDEND_FRAC: addr = ADDR_TB_ADDEND_FRAC;
      RW_TB_ADDEND_INT: addr = ADDR_TB_ADDEND_INT;
      RW_TB_SET_SEC_LO: addr = ADDR_TB_SET_SEC_LO;
      RW_TB_SET_SEC_HI: addr = ADDR_TB_SET_SEC_HI;
      RW_TB_SET_NS: addr = ADDR_TB_SET_NS;
      RW_TB_SLEW_NS: addr = ADDR_TB_SLEW_NS;
      RW_TB_SLEW_RATE: addr = ADDR_TB_SLEW_RATE;
      RW_PULSE_CTRL: addr = ADDR_PULSE_CTRL;
      RW_PULSE_WIDTH: addr = ADDR_PULSE_WIDTH;
      RW_SAMPLE_PERIOD_NS: addr = ADDR_SAMPLE_PERIOD_NS;
      RW_SAMPLE_PERIOD_FRAC: addr = ADDR_SAMPLE_PERIOD_FRAC;
      RW_PTP_CTRL: addr = ADDR_PTP_CTRL;
      RW_CLOCK_ID_LO: addr = ADDR_CLOCK_ID_LO;
      RW_CLOCK_ID_HI: addr = ADDR_CLOCK_ID_HI;
      RW_A_ASYM: addr = ADDR_A_ASYM;
      RW_B_ASYM: addr = ADDR_B_ASYM;
      RW_FU_TIMEOUT: addr = ADDR_FU_TIMEOUT;
      RW_PDELAY_INTERVAL: addr = ADDR_PDELAY_INTERVAL;
      RW_PDELAY_TIMEOUT: addr = ADDR_PDELAY_TIMEOUT;
      RW_IRQ_ENABLE: addr = ADDR_IRQ_ENABLE;
      RW_PDELAY_FILTER: addr = ADDR_PDELAY_FILTER;
      RW_BMCA_CTRL: addr = ADDR_BMCA_CTRL;
      RW_DATASET_0: addr = ADDR_DATASET_0;
      RW_DATASET_1: addr = ADDR_DATASET_1;
      RW_UTC_OFFSET: addr = ADDR_UTC_OFFSET;
      RW_SYNC_INTERVAL: addr = ADDR_SYNC_INTERVAL;
      RW_ANNOUNCE_INTERVAL: addr = ADDR_ANNOUNCE_INTERVAL;
      RW_SERVO_CTRL: addr = ADDR_SERVO_CTRL;
      RW_SERVO_KP: addr = ADDR_SERVO_KP;
      RW_SERVO_KI: addr = ADDR_SERVO_KI;
      RW_STEP_THRESHOLD: addr = ADDR_STEP_THRESHOLD;
      RW_COMBINE_WINDOW: addr = ADDR_COMBINE_WINDOW;
      RW_HOLDOVER_TIME: addr = ADDR_HOLDOVER_TIME;
      RW_SUP_CTRL: addr = ADDR_SUP_CTRL;
      RW_NODE_TICK: addr = ADDR_NODE_TICK;
      RW_LIFE_CHECK: addr = ADDR_LIFE_CHECK;
      RW_NODE_FORGET: addr = ADDR_NODE_FORGET;
      RW_PATH_FORGET: addr = ADDR_PATH_FORGET;
      RW_NT_INDEX: addr = ADDR_NT_INDEX;
      RW_NT_KEY_LO: addr = ADDR_NT_KEY_LO;
      RW_NT_KEY_HI: addr = ADDR_NT_KEY_HI;
      default: addr = ADDR_MCAST_LO0 + ADDR_W'(4 * (index - int'(RW_MCAST_LO0)));
    endcase
    return addr;
  endfunction

  function automatic logic [31:0] rw_mask(rw_e index);
    logic [31:0] mask;
    case (index)
      RW_MODE: mask = MASK_MODE;
      RW_MAC_HI, RW_NT_KEY_HI: mask = MASK_MAC_HI;
      RW_PORT_CTRL: mask = MASK_PORT_CTRL;
      RW_FILTER_CTRL: mask = MASK_FILTER_CTRL;
      RW_MCAST_HI0, RW_MCAST_HI1, RW_MCAST_HI2, RW_MCAST_HI3: mask = MASK_MCAST_HI;
      RW_QUEUE_FRAME_LIMIT, RW_PORT_CELL_LIMIT, RW_DUP_FORGET: mask = MASK_LIMIT;
      RW_PRIO_CTRL: mask = MASK_PRIO_CTRL;
      RW_DUP_TICK, RW_NODE_TICK: mask = MASK_TICK;
      RW_TB_ADDEND_INT: mask = MASK_TB_ADDEND_INT;
      RW_TB_SET_SEC_HI: mask = MASK_SEC_HI;
      RW_TB_SET_NS, RW_PULSE_WIDTH, RW_SAMPLE_PERIOD_NS: mask = MASK_NS;
      RW_TB_SLEW_RATE: mask = MASK_TB_SLEW_RATE;
      RW_PULSE_CTRL: mask = MASK_PULSE_CTRL;
      RW_IRQ_ENABLE: mask = MASK_IRQ;
      RW_PTP_CTRL: mask = MASK_PTP_CTRL;
      RW_FU_TIMEOUT, RW_UTC_OFFSET: mask = MASK_HALF;
      RW_LIFE_CHECK, RW_NODE_FORGET, RW_PATH_FORGET: mask = MASK_HALF;
      RW_PDELAY_INTERVAL, RW_PDELAY_TIMEOUT: mask = MASK_US_24;
      RW_PDELAY_FILTER: mask = MASK_PDELAY_FILTER;
      RW_BMCA_CTRL: mask = MASK_BMCA_CTRL;
      RW_DATASET_1: mask = MASK_DATASET_1;
      RW_SYNC_INTERVAL, RW_ANNOUNCE_INTERVAL, RW_COMBINE_WINDOW, RW_HOLDOVER_TIME: mask = MASK_US_24;
      RW_SERVO_CTRL, RW_SUP_CTRL: mask = MASK_BIT0;
      RW_NT_INDEX: mask = MASK_NT_INDEX;
      default: mask = MASK_ALL;
    endcase
    return mask;
  endfunction

  function automatic logic [31:0] rw_reset(rw_e index);
    logic [31:0] value;
    case (index)
      RW_QUEUE_FRAME_LIMIT: value = RESET_QUEUE_FRAME_LIMIT;
      RW_PORT_CELL_LIMIT: value = RESET_PORT_CELL_LIMIT;
      RW_DUP_FORGET: value = RESET_DUP_FORGET;
      RW_DUP_TICK: value = RESET_DUP_TICK;
      RW_TB_ADDEND_FRAC: value = RESET_TB_ADDEND_FRAC;
      RW_TB_ADDEND_INT: value = RESET_TB_ADDEND_INT;
      RW_TB_SLEW_RATE: value = RESET_TB_SLEW_RATE;
      RW_PULSE_WIDTH: value = RESET_PULSE_WIDTH;
      RW_SAMPLE_PERIOD_NS: value = RESET_SAMPLE_PERIOD_NS;
      RW_SAMPLE_PERIOD_FRAC: value = RESET_SAMPLE_PERIOD_FRAC;
      RW_FU_TIMEOUT: value = RESET_FU_TIMEOUT;
      RW_PDELAY_INTERVAL: value = RESET_PDELAY_INTERVAL;
      RW_PDELAY_TIMEOUT: value = RESET_PDELAY_TIMEOUT;
      RW_PDELAY_FILTER: value = RESET_PDELAY_FILTER;
      RW_BMCA_CTRL: value = RESET_BMCA_CTRL;
      RW_DATASET_0: value = RESET_DATASET_0;
      RW_DATASET_1: value = RESET_DATASET_1;
      RW_UTC_OFFSET: value = RESET_UTC_OFFSET;
      RW_SYNC_INTERVAL: value = RESET_SYNC_INTERVAL;
      RW_ANNOUNCE_INTERVAL: value = RESET_ANNOUNCE_INTERVAL;
      RW_SERVO_KP: value = RESET_SERVO_KP;
      RW_SERVO_KI: value = RESET_SERVO_KI;
      RW_STEP_THRESHOLD: value = RESET_STEP_THRESHOLD;
      RW_COMBINE_WINDOW: value = RESET_COMBINE_WINDOW;
      RW_HOLDOVER_TIME: value = RESET_HOLDOVER_TIME;
      RW_NODE_TICK: value = RESET_NODE_TICK;
      RW_LIFE_CHECK: value = RESET_LIFE_CHECK;
      RW_NODE_FORGET: value = RESET_NODE_FORGET;
      RW_PATH_FORGET: value = RESET_PATH_FORGET;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic addr_t lat_addr(int index);
    addr_t addr;
    case (index)
      0: addr = ADDR_A_RX_LAT;
      1: addr = ADDR_A_TX_LAT;
      2: addr = ADDR_B_RX_LAT;
      default: addr = ADDR_B_TX_LAT;
    endcase
    return addr;
  endfunction

endpackage

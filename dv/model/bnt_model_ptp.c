#include "bnt_model_ptp.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bnt_model_sup.h"
#include "bnt_node_regs.h"

#define PORTS 3
#define RING_PORTS 2
#define PORT_C 2
#define MAX_BYTES 4096
#define RECORDS 8192
#define SEARCH_DEPTH 4096
#define HELD_MAX 64
#define HELD_SLOTS 8
#define EXPECT_MAX 256
#define REQUEST_MAX 64
#define SEGMENT_MAX 256
#define STEP_MAX 256
#define STEP_MARGIN_PS 40000LL  // uncertainty of a step instant against the pins

#define ETYPE_VLAN 0x8100
#define ETYPE_HSR 0x892F
#define ETYPE_PTP 0x88F7
#define ETYPE_PRP_SUP 0x88FB

#define MSG_SYNC 0x0
#define MSG_DELAY_REQ 0x1
#define MSG_PDELAY_REQ 0x2
#define MSG_PDELAY_RESP 0x3
#define MSG_FOLLOW_UP 0x8
#define MSG_PDELAY_RESP_FU 0xA
#define MSG_ANNOUNCE 0xB

#define FLAG_TWO_STEP 0x0200u
#define PTP_MCAST 0x011B19000000ull
#define PDELAY_MCAST 0x0180C200000Eull

// Residence error target, 2^-16 ns
#define UNIT_NS 65536.0L
#define ERROR_LIMIT_NS 6.0L
#define TUSER_LIMIT_NS 6.0L
// The specification bounds ring-to-ring latency at 1 Gb/s only (600 ns). Copies with a slower
// ingress or egress use the same bound scaled by the slower byte time.
#define WINDOW_1G_PS 600000LL

enum {
  CNT_SYNC_HELD,
  CNT_FU_MATCHED,
  CNT_FU_TIMEOUT,
  CNT_FU_UNMATCHED,
  CNT_CTX_FULL,
  CNT_HELD_FULL,
  CNT_REPORT_CANCEL,
  CNT_GEN_FRAMES,
  PTP_COUNTERS = BNT_CNT_PDELAY_DROP(1) + 1
};

/* PARSED VIEW */
typedef struct {
  int off;  // PTP header offset, -1 for any other frame
  int vlan;
  int hsr;
  int hsr_path;
  unsigned hsr_lsdu;
  int tag_at;
  uint64_t da;
  uint64_t sa;
  int msg;
  int domain;
  unsigned flags;
  int64_t cf;
  uint8_t src[10];
  unsigned seq;
  uint8_t ts[10];   // origin, preciseOrigin, requestReceipt or responseOrigin timestamp
  uint8_t req[10];  // requestingPortIdentity
  int msg_len;
  uint64_t inner;   // hash of the bytes every copy keeps: addresses, VLAN, and what follows the tag
} view_t;

/* REGISTERS */
typedef struct {
  int two_step[PORTS];
  int pdelay_en[RING_PORTS];
  int pdelay_late[RING_PORTS];  // a Pdelay_Req started before PDELAY_EN was cleared may follow
  int domain;
  uint8_t clock_id[8];
  int32_t asym[RING_PORTS];
  unsigned fu_timeout_us;
  unsigned pdelay_interval_us;
  unsigned pdelay_timeout_us;
  unsigned pdelay_filter;
  uint32_t rx_lat[RING_PORTS];
  uint32_t tx_lat[RING_PORTS];
  uint32_t addend_frac;
  uint32_t addend_int;
  unsigned ptp_ctrl;
  unsigned clock_lo;
  unsigned clock_hi;
  unsigned mac_lo;
  unsigned mac_hi;
  uint64_t own_mac;
  int speed[RING_PORTS];
  int mode;
} ptp_regs_t;

/* HELD TWO-STEP SYNCS (frame prediction) */
typedef struct {
  int used;
  int port;
  view_t view;
  uint8_t bytes[MAX_BYTES];
  int len;
  int flags;
  long long park_ps;
} held_t;

/* PIN RECORDS */
typedef struct {
  int used;
  int port;
  long long sfd_ps;
  long long end_ps;
  int good;
  int len;
  view_t view;
  int tod_valid;
  long double tod_ns;  // time of day at the reference instant, ns
  unsigned taken;      // egress ports that already matched this record
} record_t;

/* EXPECTED GENERATED FRAMES */
enum { EXP_FOLLOW_UP, EXP_PDELAY_RESP, EXP_PDELAY_RESP_FU };

typedef struct {
  int used;
  int kind;
  int port;
  int in_port;
  int domain;
  uint8_t src[10];  // Follow_Up: the Sync's identity; Pdelay: requestingPortIdentity
  unsigned seq;
  int64_t cf;       // expected cf (Follow_Up, Resp_FU) or Req cf (responder)
  uint8_t ts[10];   // expected preciseOriginTimestamp
  long long t2_ps;  // responder: Req SFD-in instant
  int two_step;     // responder: step mode of the port when the Req arrived
  long long since_ps;
  int optional;     // may or may not come
  int cut;          // Follow_Up of a Sync cut short: contents not predicted
  int own;          // Follow_Up of an own Sync: timestamp and cf hold its egress time of day
  int tx_reset;     // a transmit reset of its port may have dropped it
  int reset_open;   // a Pdelay response that a transmit reset may have dropped
} expect_t;

/* REQUESTER EXCHANGES */
typedef struct {
  int used;
  unsigned seq;
  long long t1_ps;
  int have_resp;
  long long t4_ps;
  int64_t resp_cf;
  uint8_t t2[10];
} request_t;

typedef struct {
  long long time_ps;
  uint64_t addend;  // 2^-32 ns per core cycle
} segment_t;

static ptp_regs_t regs;
static held_t held[HELD_MAX];
static record_t records[PORTS][RECORDS];
static int record_next[PORTS];
static expect_t expects[EXPECT_MAX];
static request_t requests[RING_PORTS][REQUEST_MAX];
static segment_t segments[SEGMENT_MAX];
static int segment_count;
static long long steps[STEP_MAX];
static int step_count;
static long long now_ps;
static long long last_end[PORTS];
static long long counters[PTP_COUNTERS];
static int64_t link_delay[RING_PORTS];
static int req_seq_valid[RING_PORTS];
static unsigned req_seq[RING_PORTS];
static int link_valid[RING_PORTS];
static uint8_t staged[MAX_BYTES];
static int staged_len;
static char message[8192];
static int message_used;

static long long stat_count[PORTS][PORTS];
static long double stat_sum[PORTS][PORTS];
static long double stat_max[PORTS][PORTS];
static long long tuser_count;
static long double tuser_sum;
static long double tuser_max;
static long long tuser_skipped;
static long long tuser_port_count[PORTS];
static long double tuser_port_sum[PORTS];
static long double tuser_port_squares[PORTS];
static long double tuser_port_min[PORTS];
static long double tuser_port_max[PORTS];
static long long window_count;
static long long pdelay_samples[RING_PORTS];
static long long pdelay_lost[RING_PORTS];
static long long fu_count;
static long long cut_count;
static int fu_open;        // Follow_Ups a transmit reset may have dropped, still unsettled
static long long fu_lost;  // Follow_Ups written and then dropped by a transmit reset
static int gen_open;                // other generated frames a transmit reset may have dropped
static int resp_open[RING_PORTS];   // Pdelay_Resp messages among them
static int req_open[RING_PORTS];    // Pdelay_Req messages among them
static int sample_open[RING_PORTS]; // Pdelay samples a step fell too near to call
static long long released_ps[PORTS]; // the test last let a held egress port send again
static int master_seen;             // own Sync or Announce seen: GEN_FRAMES is not predicted

/* HELPERS */
static void report(const char *format, ...) {
  va_list args;
  if (message_used > 0 && message_used < (int)sizeof message - 2) {
    message[message_used++] = ';';
    message[message_used++] = ' ';
  }
  va_start(args, format);
  int wrote = vsnprintf(message + message_used, sizeof message - (size_t)message_used, format, args);
  va_end(args);
  if (wrote > 0) message_used += wrote;
  if (message_used >= (int)sizeof message) message_used = (int)sizeof message - 1;
}

static uint64_t get_n(const uint8_t *bytes, int count) {
  uint64_t value = 0;
  for (int i = 0; i < count; i++) value = (value << 8) | bytes[i];
  return value;
}

static unsigned get16(const uint8_t *bytes, int offset) {
  return ((unsigned)bytes[offset] << 8) | bytes[offset + 1];
}

static uint64_t hash_bytes(uint64_t hash, const uint8_t *bytes, int count) {
  for (int i = 0; i < count; i++) {
    hash ^= bytes[i];
    hash *= 0x100000001B3ull;
  }
  return hash;
}

static const char *port_name(int port) { return port == 0 ? "A" : (port == 1 ? "B" : "C"); }

static long double cf_ns(int64_t cf) { return (long double)cf / UNIT_NS; }

static void view_parse(const uint8_t *bytes, int len, view_t *view) {
  memset(view, 0, sizeof *view);
  view->off = -1;
  if (len < 14) return;
  view->da = get_n(bytes, 6);
  view->sa = get_n(bytes + 6, 6);
  int offset = 12;
  if (get16(bytes, offset) == ETYPE_VLAN && len >= 18) {
    view->vlan = 1;
    offset = 16;
  }
  view->tag_at = offset;
  uint64_t hash = hash_bytes(0xCBF29CE484222325ull, bytes, offset);
  if (len >= offset + 8 && get16(bytes, offset) == ETYPE_HSR) {
    view->hsr = 1;
    view->hsr_path = bytes[offset + 2] >> 4;
    view->hsr_lsdu = ((bytes[offset + 2] & 0xFu) << 8) | bytes[offset + 3];
    offset += 6;
  }
  int tail = len - offset < 24 ? len - offset : 24;
  view->inner = hash_bytes(hash, bytes + offset, tail);
  if (len < offset + 2 + 34 || get16(bytes, offset) != ETYPE_PTP) return;
  const uint8_t *ptp = bytes + offset + 2;
  view->off = offset + 2;
  view->msg = ptp[0] & 0xF;
  view->msg_len = (int)get16(ptp, 2);
  view->domain = ptp[4];
  view->flags = get16(ptp, 6);
  view->cf = (int64_t)get_n(ptp + 8, 8);
  memcpy(view->src, ptp + 20, 10);
  view->seq = get16(ptp, 30);
  if (len >= view->off + 44) memcpy(view->ts, ptp + 34, 10);
  if (len >= view->off + 54) memcpy(view->req, ptp + 44, 10);
}

static int same_key(const view_t *a, const view_t *b) {
  return a->msg == b->msg && a->domain == b->domain && a->seq == b->seq &&
         memcmp(a->src, b->src, 10) == 0;
}

static void own_port_identity(int port, uint8_t *identity) {
  memcpy(identity, regs.clock_id, 8);
  identity[8] = 0;
  identity[9] = (uint8_t)(port + 1);
}

static long long byte_ps(int port) {
  if (port >= RING_PORTS) return 0;
  if (regs.speed[port] == 1) return 80000;
  if (regs.speed[port] == 2) return 800000;
  return 8000;
}

/* TIME BASE */
static uint64_t addend_now(void) { return ((uint64_t)regs.addend_int << 32) | regs.addend_frac; }

// Residence counter advance between two instants at the pins, in 2^-16 ns
static long double counter_units(long long from_ps, long long to_ps) {
  int sign = 1;
  if (to_ps < from_ps) {
    long long swap = from_ps;
    from_ps = to_ps;
    to_ps = swap;
    sign = -1;
  }
  long double total = 0;
  for (int i = 0; i < segment_count; i++) {
    long long start = segments[i].time_ps > from_ps ? segments[i].time_ps : from_ps;
    long long stop = i + 1 < segment_count && segments[i + 1].time_ps < to_ps
                         ? segments[i + 1].time_ps
                         : to_ps;
    if (stop <= start) continue;
    // core cycles (384 per us) times the addend in 2^-32 ns, in 2^-16 ns
    total += (long double)(stop - start) * 384.0e-6L * (long double)segments[i].addend / 65536.0L;
  }
  return sign * total;
}

static int epoch_at(long long time_ps) {
  int epoch = 0;
  for (int i = 0; i < step_count; i++)
    if (steps[i] <= time_ps) epoch++;
  return epoch;
}

/* REGISTERS */
static void regs_reset(void) {
  memset(&regs, 0, sizeof regs);
  regs.fu_timeout_us = BNT_FU_TIMEOUT_RESET;
  regs.pdelay_interval_us = BNT_PDELAY_INTERVAL_RESET;
  regs.pdelay_timeout_us = BNT_PDELAY_TIMEOUT_RESET;
  regs.pdelay_filter = BNT_PDELAY_FILTER_RESET;
  regs.addend_frac = BNT_TB_ADDEND_FRAC_RESET;
  regs.addend_int = BNT_TB_ADDEND_INT_RESET;
}

static unsigned merge(unsigned old, unsigned value, unsigned mask) {
  return (old & ~mask) | (value & mask);
}

void bnt_model_ptp_reg_write(unsigned addr, unsigned value, unsigned mask) {
  uint64_t old_addend = addend_now();
  switch (addr) {
    case BNT_PTP_CTRL:
      regs.ptp_ctrl = merge(regs.ptp_ctrl, value, mask) & BNT_PTP_CTRL_MASK;
      for (int port = 0; port < PORTS; port++) regs.two_step[port] = (int)((regs.ptp_ctrl >> port) & 1);
      for (int port = 0; port < RING_PORTS; port++) {
        unsigned bit = port == 0 ? BNT_PTP_CTRL_A_PDELAY_EN : BNT_PTP_CTRL_B_PDELAY_EN;
        int enabled = (regs.ptp_ctrl & bit) != 0;
        if (enabled || regs.pdelay_en[port]) regs.pdelay_late[port] = !enabled;
        regs.pdelay_en[port] = enabled;
      }
      regs.domain = (int)((regs.ptp_ctrl & BNT_PTP_CTRL_DOMAIN_MASK) >> BNT_PTP_CTRL_DOMAIN_SHIFT);
      break;
    case BNT_CLOCK_ID_LO: regs.clock_lo = merge(regs.clock_lo, value, mask); break;
    case BNT_CLOCK_ID_HI: regs.clock_hi = merge(regs.clock_hi, value, mask); break;
    case BNT_A_ASYM: regs.asym[0] = (int32_t)merge((unsigned)regs.asym[0], value, mask); break;
    case BNT_B_ASYM: regs.asym[1] = (int32_t)merge((unsigned)regs.asym[1], value, mask); break;
    case BNT_FU_TIMEOUT:
      regs.fu_timeout_us = merge(regs.fu_timeout_us, value, mask) & BNT_FU_TIMEOUT_MASK;
      break;
    case BNT_PDELAY_INTERVAL:
      regs.pdelay_interval_us = merge(regs.pdelay_interval_us, value, mask) & BNT_PDELAY_INTERVAL_MASK;
      break;
    case BNT_PDELAY_TIMEOUT:
      regs.pdelay_timeout_us = merge(regs.pdelay_timeout_us, value, mask) & BNT_PDELAY_TIMEOUT_MASK;
      break;
    case BNT_PDELAY_FILTER:
      regs.pdelay_filter = merge(regs.pdelay_filter, value, mask) & BNT_PDELAY_FILTER_MASK;
      break;
    case BNT_A_RX_LAT: regs.rx_lat[0] = merge(regs.rx_lat[0], value, mask); break;
    case BNT_A_TX_LAT: regs.tx_lat[0] = merge(regs.tx_lat[0], value, mask); break;
    case BNT_B_RX_LAT: regs.rx_lat[1] = merge(regs.rx_lat[1], value, mask); break;
    case BNT_B_TX_LAT: regs.tx_lat[1] = merge(regs.tx_lat[1], value, mask); break;
    case BNT_TB_ADDEND_FRAC: regs.addend_frac = merge(regs.addend_frac, value, mask); break;
    case BNT_TB_ADDEND_INT:
      regs.addend_int = merge(regs.addend_int, value, mask) & BNT_TB_ADDEND_INT_MASK;
      break;
    case BNT_TB_CTRL:
      if ((value & mask) & (BNT_TB_CTRL_STEP | BNT_TB_CTRL_SLEW)) {
        if (step_count < STEP_MAX) steps[step_count++] = now_ps;
      }
      break;
    case BNT_MAC_LO: regs.mac_lo = merge(regs.mac_lo, value, mask); break;
    case BNT_MAC_HI: regs.mac_hi = merge(regs.mac_hi, value, mask); break;
    case BNT_PORT_CTRL: {
      unsigned old = (unsigned)(regs.speed[0] << 4 | regs.speed[1] << 6);
      unsigned merged = merge(old, value, mask);
      regs.speed[0] = (int)((merged >> 4) & 3);
      regs.speed[1] = (int)((merged >> 6) & 3);
      break;
    }
    // A transition drops every frame decided while it runs, generated ones too, so a running
    // requester may lose a request and the next one skips its sequenceId
    case BNT_MODE:
      regs.mode = (int)(merge((unsigned)regs.mode, value, mask) & 3);
      for (int port = 0; port < RING_PORTS; port++) {
        if (!regs.pdelay_en[port]) continue;
        req_seq_valid[port] = 0;
        req_open[port]++;
        gen_open++;
      }
      break;
    default: break;
  }
  for (int i = 0; i < 4; i++) {
    regs.clock_id[i] = (uint8_t)(regs.clock_hi >> (24 - 8 * i));
    regs.clock_id[4 + i] = (uint8_t)(regs.clock_lo >> (24 - 8 * i));
  }
  regs.own_mac = ((uint64_t)(regs.mac_hi & 0xFFFF) << 32) | regs.mac_lo;
  if (addend_now() != old_addend && segment_count < SEGMENT_MAX) {
    segments[segment_count].time_ps = now_ps;
    segments[segment_count].addend = addend_now();
    segment_count++;
  }
}

/* RESET */
static void checker_clear(void) {
  memset(records, 0, sizeof records);
  memset(record_next, 0, sizeof record_next);
  memset(expects, 0, sizeof expects);
  memset(requests, 0, sizeof requests);
  memset(last_end, 0, sizeof last_end);
  memset(link_delay, 0, sizeof link_delay);
  memset(link_valid, 0, sizeof link_valid);
  memset(req_seq_valid, 0, sizeof req_seq_valid);
  fu_open = 0;
  fu_lost = 0;
  gen_open = 0;
  memset(resp_open, 0, sizeof resp_open);
  memset(req_open, 0, sizeof req_open);
  memset(sample_open, 0, sizeof sample_open);
  memset(released_ps, 0, sizeof released_ps);
}

void bnt_model_ptp_reset(void) {
  regs_reset();
  memset(held, 0, sizeof held);
  memset(counters, 0, sizeof counters);
  checker_clear();
  master_seen = 0;
  step_count = 0;
  segment_count = 1;
  segments[0].time_ps = 0;
  segments[0].addend = addend_now();
}

void bnt_ptp_reset_stats(void) {
  memset(stat_count, 0, sizeof stat_count);
  memset(stat_sum, 0, sizeof stat_sum);
  memset(stat_max, 0, sizeof stat_max);
  tuser_count = 0;
  tuser_sum = 0;
  tuser_max = 0;
  tuser_skipped = 0;
  memset(tuser_port_count, 0, sizeof tuser_port_count);
  memset(tuser_port_sum, 0, sizeof tuser_port_sum);
  memset(tuser_port_squares, 0, sizeof tuser_port_squares);
  window_count = 0;
  memset(pdelay_samples, 0, sizeof pdelay_samples);
  memset(pdelay_lost, 0, sizeof pdelay_lost);
  fu_count = 0;
  cut_count = 0;
}

/* FRAME PREDICTION HOOKS */
static void held_expire(long long time_ps) {
  for (int i = 0; i < HELD_MAX; i++) {
    if (!held[i].used) continue;
    if (time_ps - held[i].park_ps <= (long long)regs.fu_timeout_us * 1000000LL) continue;
    held[i].used = 0;
    counters[CNT_FU_TIMEOUT]++;
  }
}

// Returns 1 when the frame is consumed here: a Follow_Up, or a two-step Sync held for its Follow_Up.
int bnt_model_ptp_ingress(int port, const uint8_t *bytes, int len, int good, long long time_ps,
                          int flags) {
  view_t view;
  if (time_ps > now_ps) now_ps = time_ps;
  held_expire(time_ps);
  view_parse(bytes, len, &view);
  if (view.off < 0) return 0;

  if (view.msg == MSG_FOLLOW_UP) {
    if (!good) return 1;
    for (int i = 0; i < HELD_MAX; i++) {
      held_t *item = &held[i];
      if (!item->used || item->port != port) continue;
      if (item->view.domain != view.domain || item->view.seq != view.seq ||
          memcmp(item->view.src, view.src, 10) != 0)
        continue;
      item->used = 0;
      counters[CNT_FU_MATCHED]++;
      bnt_model_release(port, item->bytes, item->len, time_ps, item->flags);
      return 1;
    }
    counters[CNT_FU_UNMATCHED]++;
    return 1;
  }

  if (view.msg == MSG_SYNC && (view.flags & FLAG_TWO_STEP)) {
    if (!good) return 1;

    // A second Sync with the key of a waiting one releases the older one without copies
    int busy = 0;
    for (int i = 0; i < HELD_MAX; i++) {
      held_t *item = &held[i];
      if (!item->used) continue;
      if (item->port == port && item->view.domain == view.domain && item->view.seq == view.seq &&
          memcmp(item->view.src, view.src, 10) == 0) {
        item->used = 0;
        counters[CNT_FU_TIMEOUT]++;
        continue;
      }
      busy++;
    }
    if (busy >= HELD_SLOTS) {
      counters[CNT_HELD_FULL]++;
      return 1;
    }

    counters[CNT_SYNC_HELD]++;
    for (int i = 0; i < HELD_MAX; i++) {
      if (held[i].used) continue;
      held[i].used = 1;
      held[i].port = port;
      held[i].view = view;
      memcpy(held[i].bytes, bytes, (size_t)len);
      held[i].len = len;
      held[i].flags = flags;
      held[i].park_ps = time_ps;
      return 1;
    }
    fprintf(stderr, "bnt_model_ptp: more than %d held Syncs\n", HELD_MAX);
    return 1;
  }
  return 0;
}

// Frames the node generates itself: the residence checker checks them at the pins. A Follow_Up
// goes to one port only and is claimed as BNT_MODEL_CLAIM_ONE_PORT. The port sets of the own
// Syncs and Announces are not predicted here.
int bnt_model_ptp_claim(int port, const uint8_t *bytes, int len) {
  view_t view;
  (void)port;
  view_parse(bytes, len, &view);
  if (view.off < 0 || view.sa != regs.own_mac) return 0;
  if (view.msg == MSG_FOLLOW_UP) return BNT_MODEL_CLAIM_ONE_PORT;
  return view.msg == MSG_PDELAY_REQ || view.msg == MSG_PDELAY_RESP ||
         view.msg == MSG_PDELAY_RESP_FU || view.msg == MSG_SYNC || view.msg == MSG_ANNOUNCE;
}

// Own event messages that may still wait for a ring port: the Pdelay responses due there and,
// while the requester runs, its Pdelay_Req
int bnt_model_ptp_events_owed(int port) {
  int count = port < RING_PORTS && (regs.pdelay_en[port] || regs.pdelay_late[port]);
  for (int i = 0; i < EXPECT_MAX; i++)
    count += expects[i].used && expects[i].port == port && expects[i].kind == EXP_PDELAY_RESP;
  return count;
}

int bnt_model_ptp_event_offset(const uint8_t *bytes, int len) {
  view_t view;
  view_parse(bytes, len, &view);
  if (view.off < 0) return -1;
  return view.msg == MSG_SYNC || view.msg == MSG_DELAY_REQ ? view.off : -1;
}

// Bits of an event message that the transparent clock may rewrite, by header offset:
// the twoStepFlag, the correctionField and the originTimestamp.
unsigned bnt_model_ptp_free_bits(int offset) {
  if (offset == 6) return 0x02;
  if (offset >= 8 && offset < 16) return 0xFF;
  if (offset >= 34 && offset < 44) return 0xFF;
  return 0;
}

/* TRANSMIT RESET */
// A Follow_Up owed on a port whose transmit side is reset may be written and then dropped. It
// still counts GEN_FRAMES and takes an own sequence number, which the main model finds as a gap.
// A Pdelay response owed on the port and a Pdelay_Req in flight may be dropped the same way.
// They take no sequence number, so they leave GEN_FRAMES and the Pdelay counters open by one each,
// and the next Pdelay_Req may skip a sequenceId.
int bnt_model_ptp_tx_reset(int port) {
  int marked = 0;
  for (int i = 0; i < EXPECT_MAX; i++) {
    expect_t *item = &expects[i];
    if (!item->used || item->port != port || item->tx_reset || item->reset_open) continue;
    item->optional = 1;
    if (item->kind == EXP_FOLLOW_UP) {
      item->tx_reset = 1;
      marked++;
      continue;
    }
    item->reset_open = 1;
    gen_open++;
    if (item->kind == EXP_PDELAY_RESP) resp_open[port]++;
  }
  fu_open += marked;
  if (port < RING_PORTS) {
    req_seq_valid[port] = 0;
    req_open[port]++;
    gen_open++;
  }
  return marked;
}

int bnt_model_ptp_fu_open(void) { return fu_open; }

int bnt_model_ptp_two_step(int port) { return port >= 0 && port < PORTS ? regs.two_step[port] : 0; }

// Two-step Syncs waiting for their Follow_Up, each holding its frame in the buffer
int bnt_model_ptp_held_frames(void) {
  int count = 0;
  for (int i = 0; i < HELD_MAX; i++) count += held[i].used;
  return count;
}

// Settles the oldest Follow_Ups that a transmit reset may have dropped as dropped
void bnt_model_ptp_fu_lost(int count) {
  for (; count > 0; count--) {
    expect_t *oldest = NULL;
    for (int i = 0; i < EXPECT_MAX; i++)
      if (expects[i].used && expects[i].tx_reset &&
          (oldest == NULL || expects[i].since_ps < oldest->since_ps))
        oldest = &expects[i];
    if (oldest) oldest->used = 0;
    fu_lost++;
    fu_open--;
  }
}

/* PIN RECORDS */
void bnt_ptp_byte_clear(void) { staged_len = 0; }

void bnt_ptp_byte_push(int value) {
  if (staged_len < MAX_BYTES) staged[staged_len++] = (uint8_t)value;
}

void bnt_ptp_now(long long time_ps) {
  if (time_ps > now_ps) now_ps = time_ps;
}

const char *bnt_ptp_message(void) { return message; }

// A copy that waited on a held egress port is due from the release on
void bnt_ptp_released(int port, long long time_ps) {
  bnt_ptp_now(time_ps);
  if (port >= 0 && port < PORTS) released_ps[port] = time_ps;
}

static record_t *record_find(int port, const view_t *view, int egress, int ptp_key) {
  record_t *found = NULL;
  for (int back = 1; back <= SEARCH_DEPTH; back++) {
    record_t *item = &records[port][(record_next[port] - back + RECORDS) % RECORDS];
    if (!item->used) break;
    if (egress >= 0 && (item->taken & (1u << egress))) continue;
    if (ptp_key ? (item->view.off >= 0 && same_key(&item->view, view))
                : item->view.inner == view->inner)
      found = item;  // keep looking for an older one
  }
  return found;
}

static record_t *follow_up_of(const record_t *sync) {
  view_t key = sync->view;
  key.msg = MSG_FOLLOW_UP;
  for (int back = 1; back <= SEARCH_DEPTH; back++) {
    record_t *item = &records[sync->port][(record_next[sync->port] - back + RECORDS) % RECORDS];
    if (!item->used) break;
    if (item->sfd_ps < sync->sfd_ps) break;
    if (item->good && item->view.off >= 0 && same_key(&item->view, &key)) return item;
  }
  return NULL;
}

static expect_t *expect_add(int kind, int port) {
  for (int i = 0; i < EXPECT_MAX; i++) {
    if (expects[i].used) continue;
    memset(&expects[i], 0, sizeof expects[i]);
    expects[i].used = 1;
    expects[i].kind = kind;
    expects[i].port = port;
    expects[i].since_ps = now_ps;
    return &expects[i];
  }
  report("more than %d generated frames outstanding", EXPECT_MAX);
  return NULL;
}

/* PEER DELAY, REQUESTER SIDE */
// t3 - t2 of a two-step response in ns, or -1 where the node drops the sample: the seconds
// must differ by at most one and the difference must lie in [0, 2^30) ns.
static long long pdelay_turn_ns(const uint8_t *t3, const uint8_t *t2) {
  long long seconds = (long long)get_n(t3, 6) - (long long)get_n(t2, 6);
  if (seconds < -1 || seconds > 1) return -1;
  long long ns = seconds * 1000000000LL + (long long)get_n(t3 + 6, 4);
  ns -= (long long)get_n(t2 + 6, 4);
  return ns >= 0 && ns < (1LL << 30) ? ns : -1;
}

// The epoch of t1 is that of the cycle that schedules the SFD-out, which sees the preamble start
// through its synchronizer, and the epoch of t4 that of the capture cycle after the SFD-in. The
// step instants are known to within a few core cycles. A step or slew that falls that near t1 or
// t4 may land on either side, so the node may take or drop the sample.
static int step_near_exchange(int port, long long t1_ps, long long t4_ps) {
  long long byte = byte_ps(port);
  for (int i = 0; i < step_count; i++) {
    if (steps[i] >= t1_ps - 10 * byte - STEP_MARGIN_PS && steps[i] <= t1_ps + STEP_MARGIN_PS)
      return 1;
    if (steps[i] >= t4_ps - STEP_MARGIN_PS && steps[i] <= t4_ps + 2 * byte + STEP_MARGIN_PS)
      return 1;
  }
  return 0;
}

static void pdelay_sample(int port, request_t *request, long long t4_ps, long double turnaround) {
  long double round_trip = counter_units(request->t1_ps, t4_ps) - (long double)regs.tx_lat[port] -
                           (long double)regs.rx_lat[port];
  request->used = 0;
  if (step_near_exchange(port, request->t1_ps, t4_ps)) {
    sample_open[port]++;
    return;
  }
  if (epoch_at(request->t1_ps) != epoch_at(t4_ps)) return;
  // The node drops a sample outside the signed 32-bit link delay
  long double half = (round_trip - turnaround) / 2.0L;
  if (half < -2147483648.0L || half >= 2147483648.0L) return;
  int64_t sample = (int64_t)half;
  if (!link_valid[port]) {
    link_delay[port] = sample;
    link_valid[port] = 1;
  } else {
    link_delay[port] += (sample - link_delay[port]) >> regs.pdelay_filter;
  }
  pdelay_samples[port]++;
  counters[BNT_CNT_PDELAY_SAMPLE(port)]++;
}

static void pdelay_expire(long long time_ps) {
  for (int port = 0; port < RING_PORTS; port++)
    for (int i = 0; i < REQUEST_MAX; i++) {
      request_t *request = &requests[port][i];
      if (!request->used) continue;
      if (time_ps - request->t1_ps <= (long long)regs.pdelay_timeout_us * 1000000LL) continue;
      request->used = 0;
      pdelay_lost[port]++;
      counters[BNT_CNT_PDELAY_LOST(port)]++;
    }
}

static void requester_response(int port, const record_t *record) {
  const view_t *view = &record->view;
  uint8_t own[10];
  own_port_identity(port, own);
  if (memcmp(view->req, own, 10) != 0) return;
  for (int i = 0; i < REQUEST_MAX; i++) {
    request_t *request = &requests[port][i];
    if (!request->used || request->seq != view->seq) continue;
    if (view->msg == MSG_PDELAY_RESP) {
      if (!(view->flags & FLAG_TWO_STEP)) {
        pdelay_sample(port, request, record->sfd_ps, (long double)view->cf);
      } else {
        request->have_resp = 1;
        request->t4_ps = record->sfd_ps;
        request->resp_cf = view->cf;
        memcpy(request->t2, view->ts, 10);
      }
    } else if (request->have_resp) {
      long long turn_ns = pdelay_turn_ns(view->ts, request->t2);
      if (turn_ns < 0) {
        request->used = 0;
        return;
      }
      long double turnaround = (long double)turn_ns * UNIT_NS + (long double)request->resp_cf +
                               (long double)view->cf;
      pdelay_sample(port, request, request->t4_ps, turnaround);
    }
    return;
  }
}

/* INGRESS AT THE PINS */
int bnt_ptp_ingress(int port, long long sfd_ps, long long end_ps, int good, long long tod_sec,
                    int tod_ns, int tod_frac, long long tod_offset_ps) {
  message_used = 0;
  message[0] = 0;
  bnt_ptp_now(end_ps);
  pdelay_expire(end_ps);
  record_t *record = &records[port][record_next[port]];
  record_next[port] = (record_next[port] + 1) % RECORDS;
  memset(record, 0, sizeof *record);
  record->used = 1;
  record->port = port;
  record->sfd_ps = sfd_ps;
  record->end_ps = end_ps;
  record->good = good;
  record->len = staged_len;
  view_parse(staged, staged_len, &record->view);
  if (tod_sec >= 0) {
    record->tod_valid = 1;
    record->tod_ns = (long double)tod_sec * 1.0e9L + (long double)(unsigned)tod_ns +
                     (long double)tod_frac / UNIT_NS + (long double)tod_offset_ps / 1000.0L;
  }

  const view_t *view = &record->view;
  if (view->off < 0 || port >= RING_PORTS || !good) return 0;
  if (view->msg == MSG_PDELAY_REQ && view->sa != regs.own_mac) {
    expect_t *item = expect_add(EXP_PDELAY_RESP, port);
    if (item) {
      memcpy(item->src, view->src, 10);
      item->seq = view->seq;
      item->domain = view->domain;
      item->cf = view->cf;
      item->t2_ps = sfd_ps;
      item->two_step = regs.two_step[port];
    }
  } else if (view->msg == MSG_PDELAY_RESP || view->msg == MSG_PDELAY_RESP_FU) {
    requester_response(port, record);
  }
  return 0;
}

/* EGRESS CHECKS */
static void stat_add(int in_port, int out_port, long double error) {
  stat_count[in_port][out_port]++;
  stat_sum[in_port][out_port] += error;
  long double size = error < 0 ? -error : error;
  if (size > stat_max[in_port][out_port]) stat_max[in_port][out_port] = size;
}

static int check_error(const char *what, int in_port, int out_port, const view_t *view,
                       long double expected, long double seen) {
  long double error = (seen - expected) / UNIT_NS;
  stat_add(in_port, out_port, error);
  if (error > ERROR_LIMIT_NS || error < -ERROR_LIMIT_NS) {
    report("%s %s->%s seq %u: correctionField %.3Lf ns, expected %.3Lf ns, error %.3Lf ns", what,
           port_name(in_port), port_name(out_port), view->seq, seen / UNIT_NS,
           expected / UNIT_NS, error);
    return 1;
  }
  return 0;
}

// A step between the SFD-in instant and its capture (two receive cycles and up to three core
// cycles later) is not taken off, so the timestamp lies on the stepped time line, which the time
// of day read at the SFD does not show. Such a frame is counted and not compared.
static int step_in_capture(const record_t *record) {
  long long cycle_ps = 0;
  if (record->port < RING_PORTS)
    cycle_ps = regs.speed[record->port] == 2 ? 400000 : (regs.speed[record->port] == 1 ? 40000 : 8000);
  for (int i = 0; i < step_count; i++)
    if (steps[i] >= record->sfd_ps - STEP_MARGIN_PS &&
        steps[i] <= record->sfd_ps + 2 * cycle_ps + STEP_MARGIN_PS)
      return 1;
  return 0;
}

static int check_tuser(const record_t *record, int in_sec, int in_ns) {
  if (!record->tod_valid) return 0;
  if (step_in_capture(record)) {
    tuser_skipped++;
    return 0;
  }
  long double period = 65536.0L * 1.0e9L;
  long double expected = record->tod_ns - (long double)regs.rx_lat[record->port] / UNIT_NS;
  long double seen = (long double)(unsigned)in_sec * 1.0e9L + (long double)(unsigned)in_ns;
  long double wrapped = expected - period * (long double)(long long)(expected / period);
  long double error = seen - wrapped;
  if (error > period / 2) error -= period;
  if (error < -period / 2) error += period;
  tuser_count++;
  tuser_sum += error;
  int port = record->port;
  if (tuser_port_count[port] == 0 || error < tuser_port_min[port]) tuser_port_min[port] = error;
  if (tuser_port_count[port] == 0 || error > tuser_port_max[port]) tuser_port_max[port] = error;
  tuser_port_count[port]++;
  tuser_port_sum[port] += error;
  tuser_port_squares[port] += error * error;
  long double size = error < 0 ? -error : error;
  if (size > tuser_max) tuser_max = size;
  if (size > TUSER_LIMIT_NS) {
    report("m_axis tuser of a frame from %s: ingress time %u.%09u, SFD-in instant says %.3Lf ns, "
           "error %.3Lf ns", port_name(record->port), (unsigned)in_sec, (unsigned)in_ns, wrapped,
           error);
    return 1;
  }
  return 0;
}

static int decision_bytes(const record_t *record) {
  int last = record->view.off >= 0 ? record->view.off + 7 : record->view.tag_at + 8;
  return (last / 8 + 1) * 8;
}

// Earliest and latest SFD-out (or first presentation) instant of a copy
static int check_window(const record_t *record, const record_t *release, int egress,
                        long long out_ps) {
  int in_port = record->port;
  int hsr_mode = regs.mode != 1;
  int event = record->view.msg == MSG_SYNC || record->view.msg == MSG_DELAY_REQ;
  int cut = in_port < RING_PORTS && egress < RING_PORTS && hsr_mode && release == NULL &&
            regs.speed[0] == regs.speed[1] && !(event && regs.speed[in_port] == 2);
  long long decision_ps = record->sfd_ps + decision_bytes(record) * byte_ps(in_port);
  long long earliest;
  long long ready;
  if (release != NULL) {
    earliest = release->end_ps;
    ready = release->end_ps;
  } else if (cut) {
    earliest = decision_ps;
    ready = last_end[egress] <= decision_ps ? record->sfd_ps : record->end_ps;
  } else {
    earliest = record->end_ps;
    ready = record->end_ps;
  }
  long long slowest = byte_ps(egress) > byte_ps(in_port) ? byte_ps(egress) : byte_ps(in_port);
  long long scale = slowest > 8000 ? slowest / 8000 : 1;
  long long start = ready > last_end[egress] ? ready : last_end[egress];
  if (start < released_ps[egress]) start = released_ps[egress];
  long long latest = start + WINDOW_1G_PS * scale;
  window_count++;
  if (out_ps < record->end_ps) cut_count++;
  if (out_ps < earliest) {
    report("%s->%s seq %u left at %lld ps, before its earliest instant %lld ps",
           port_name(in_port), port_name(egress), record->view.seq, out_ps, earliest);
    return 1;
  }
  if (out_ps > latest) {
    report("%s->%s seq %u left at %lld ps, after its latest instant %lld ps (ready %lld ps, "
           "egress free %lld ps)", port_name(in_port), port_name(egress), record->view.seq,
           out_ps, latest, ready, last_end[egress]);
    return 1;
  }
  return 0;
}

static int check_forwarded(int port, const view_t *view, long long out_ps, int in_port, int good) {
  int errors = 0;
  record_t *record = NULL;
  if (!good) {
    // A copy cut short by a reset or ended bad: its Follow_Up may still be sent
    if (view->msg != MSG_SYNC || port >= RING_PORTS || !regs.two_step[port]) return 0;
    record = record_find(1 - port, view, port, 1);
    if (record == NULL) record = record_find(PORT_C, view, port, 1);
    if (record == NULL) return 0;
    expect_t *item = expect_add(EXP_FOLLOW_UP, port);
    if (item) {
      item->optional = 1;
      item->cut = 1;
      item->in_port = record->port;
      item->domain = view->domain;
      memcpy(item->src, view->src, 10);
      item->seq = view->seq;
      item->cf = 0;
    }
    return 0;
  }
  if (view->msg == MSG_FOLLOW_UP) {
    report("Follow_Up seq %u left %s", view->seq, port_name(port));
    return 1;
  }
  if (view->msg == MSG_PDELAY_REQ || view->msg == MSG_PDELAY_RESP ||
      view->msg == MSG_PDELAY_RESP_FU) {
    report("Pdelay message type %d seq %u from another node left %s", view->msg, view->seq,
           port_name(port));
    return 1;
  }
  if (port == PORT_C) {
    if (in_port >= 0 && in_port < RING_PORTS) record = record_find(in_port, view, port, 1);
  } else {
    record_t *ring = record_find(1 - port, view, port, 1);
    record_t *inter = record_find(PORT_C, view, port, 1);
    if (ring && inter) {
      report("PTP message type %d seq %u on %s matches frames from both %s and C", view->msg,
             view->seq, port_name(port), port_name(1 - port));
      return 1;
    }
    record = ring ? ring : inter;
  }
  if (record == NULL) {
    report("PTP message type %d seq %u left %s without a matching ingress frame", view->msg,
           view->seq, port_name(port));
    return 1;
  }
  record->taken |= 1u << port;
  int source = record->port;

  int fold = view->msg == MSG_SYNC && (record->view.flags & FLAG_TWO_STEP);
  record_t *follow_up = fold ? follow_up_of(record) : NULL;
  if (fold && follow_up == NULL) {
    report("two-step Sync seq %u left %s before its Follow_Up arrived on %s", view->seq,
           port_name(port), port_name(source));
    return 1;
  }
  errors += check_window(record, follow_up, port, out_ps);
  if (view->msg != MSG_SYNC && view->msg != MSG_DELAY_REQ) return errors;

  // Correction the node owes this copy, 2^-16 ns
  long double owed = counter_units(record->sfd_ps, out_ps);
  if (source < RING_PORTS) {
    owed += (long double)regs.rx_lat[source];
    if (link_valid[source] && link_delay[source] > 0) owed += (long double)link_delay[source];
    owed += (long double)regs.asym[source];
  }
  if (port < RING_PORTS) owed += (long double)regs.tx_lat[port];
  if (fold) owed += (long double)follow_up->view.cf;
  const uint8_t *origin = fold ? follow_up->view.ts : record->view.ts;

  if (view->msg == MSG_SYNC && regs.two_step[port]) {
    if (!(view->flags & FLAG_TWO_STEP)) {
      report("Sync seq %u left two-step port %s without twoStepFlag", view->seq, port_name(port));
      errors++;
    }
    if (view->cf != record->view.cf) {
      report("Sync seq %u left two-step port %s with cf %.3Lf ns, its own cf is %.3Lf ns",
             view->seq, port_name(port), cf_ns(view->cf), cf_ns(record->view.cf));
      errors++;
    }
    if (memcmp(view->ts, record->view.ts, 10) != 0) {
      report("Sync seq %u left two-step port %s with a changed originTimestamp", view->seq,
             port_name(port));
      errors++;
    }
    expect_t *item = expect_add(EXP_FOLLOW_UP, port);
    if (item) {
      item->in_port = source;
      item->domain = view->domain;
      memcpy(item->src, view->src, 10);
      item->seq = view->seq;
      item->cf = (int64_t)(owed + 0.5L);
      memcpy(item->ts, origin, 10);
    }
    return errors;
  }

  unsigned flag_expected = view->msg == MSG_SYNC ? 0 : (record->view.flags & FLAG_TWO_STEP);
  if ((view->flags & FLAG_TWO_STEP) != flag_expected) {
    report("%s seq %u left %s with twoStepFlag %d", view->msg == MSG_SYNC ? "Sync" : "Delay_Req",
           view->seq, port_name(port), (view->flags & FLAG_TWO_STEP) != 0);
    errors++;
  }
  if (memcmp(view->ts, origin, 10) != 0) {
    report("%s seq %u left %s with originTimestamp %012llx.%08llx, expected %012llx.%08llx",
           fold ? "folded Sync" : "event message", view->seq, port_name(port),
           (unsigned long long)get_n(view->ts, 6), (unsigned long long)get_n(view->ts + 6, 4),
           (unsigned long long)get_n(origin, 6), (unsigned long long)get_n(origin + 6, 4));
    errors++;
  }
  errors += check_error(fold ? "folded Sync" : "event message", source, port, view,
                        (long double)record->view.cf + owed, (long double)view->cf);
  return errors;
}

static int check_local_frame(int port, const uint8_t *bytes, int len, const view_t *view) {
  int errors = 0;
  int link_local = view->msg == MSG_PDELAY_REQ || view->msg == MSG_PDELAY_RESP ||
                   view->msg == MSG_PDELAY_RESP_FU;
  uint64_t da = link_local ? PDELAY_MCAST : PTP_MCAST;
  if (view->da != da) {
    report("own PTP message type %d on %s has DA %012llx", view->msg, port_name(port),
           (unsigned long long)view->da);
    errors++;
  }
  if (link_local || port == PORT_C || regs.mode == 1) {
    if (view->hsr) {
      report("own PTP message type %d on %s carries an HSR tag", view->msg, port_name(port));
      errors++;
    }
  } else {
    unsigned lsdu = (unsigned)(len - 14 - (view->vlan ? 4 : 0));
    if (!view->hsr || view->hsr_lsdu != lsdu) {
      report("own PTP message type %d on %s: HSR tag %d LSDU %u, expected a tag with LSDU %u",
             view->msg, port_name(port), view->hsr, view->hsr_lsdu, lsdu);
      errors++;
    }
  }
  if (!link_local && port < RING_PORTS && regs.mode == 1) {
    unsigned lan = port == 0 ? 0xA : 0xB;
    if (len < 66 || get16(bytes, len - 2) != ETYPE_PRP_SUP || (bytes[len - 4] >> 4) != lan) {
      report("own PTP message type %d on %s lacks its RCT of LAN %X", view->msg, port_name(port),
             lan);
      errors++;
    }
  }
  return errors;
}

// Own Pdelay message against the frame the generator must build: untagged, 68 bytes, every
// byte known except a correctionField that the caller checks against its error limit.
static int check_pdelay_bytes(int port, const uint8_t *bytes, int len, int msg, int two_step,
                              int domain, unsigned seq, const uint8_t *requesting, int cf_exact) {
  uint8_t expected[68];
  int ptp = 14;
  memset(expected, 0, sizeof expected);
  for (int i = 0; i < 6; i++) {
    expected[i] = (uint8_t)(PDELAY_MCAST >> (40 - 8 * i));
    expected[6 + i] = (uint8_t)(regs.own_mac >> (40 - 8 * i));
  }
  expected[12] = ETYPE_PTP >> 8;
  expected[13] = ETYPE_PTP & 0xFF;
  expected[ptp] = (uint8_t)msg;
  expected[ptp + 1] = 2;
  expected[ptp + 3] = 54;
  expected[ptp + 4] = (uint8_t)domain;
  if (two_step) expected[ptp + 6] = FLAG_TWO_STEP >> 8;
  own_port_identity(port, expected + ptp + 20);
  expected[ptp + 30] = (uint8_t)(seq >> 8);
  expected[ptp + 31] = (uint8_t)seq;
  expected[ptp + 32] = 5;
  expected[ptp + 33] = 0x7F;
  if (requesting) memcpy(expected + ptp + 44, requesting, 10);
  if (len != (int)sizeof expected) {
    report("own Pdelay message type %d seq %u on %s is %d bytes long, expected %d", msg, seq,
           port_name(port), len, (int)sizeof expected);
    return 1;
  }
  for (int i = 0; i < len; i++) {
    if (!cf_exact && i >= ptp + 8 && i < ptp + 16) continue;
    if (bytes[i] == expected[i]) continue;
    report("own Pdelay message type %d seq %u on %s: byte %d is %02x, expected %02x", msg, seq,
           port_name(port), i, bytes[i], expected[i]);
    return 1;
  }
  return 0;
}

// Own Sync or Announce of the BMCA. The test checks on which ports and how often they leave. A
// Sync to a two-step port owes that port a Follow_Up with its own key.
static int check_master_message(int port, const view_t *view) {
  uint8_t own[10];
  own_port_identity(0, own);
  master_seen = 1;
  if (memcmp(view->src, own, 10) != 0 || view->domain != regs.domain) {
    report("own PTP message type %d seq %u on %s: wrong sourcePortIdentity or domain %d",
           view->msg, view->seq, port_name(port), view->domain);
    return 1;
  }
  if (view->msg != MSG_SYNC) return 0;
  if (((view->flags & FLAG_TWO_STEP) != 0) != regs.two_step[port]) {
    report("own Sync seq %u left %s with twoStepFlag %d", view->seq, port_name(port),
           (view->flags & FLAG_TWO_STEP) != 0);
    return 1;
  }
  if (!regs.two_step[port]) return 0;
  expect_t *item = expect_add(EXP_FOLLOW_UP, port);
  if (item) {
    item->own = 1;
    item->in_port = port;
    item->domain = view->domain;
    memcpy(item->src, view->src, 10);
    item->seq = view->seq;
  }
  return 0;
}

static int check_generated(int port, const uint8_t *bytes, int len, const view_t *view,
                           long long out_ps) {
  int errors = check_local_frame(port, bytes, len, view);
  uint8_t own[10];
  if (view->msg == MSG_SYNC || view->msg == MSG_ANNOUNCE)
    return errors + check_master_message(port, view);
  own_port_identity(port < RING_PORTS ? port : 0, own);
  counters[CNT_GEN_FRAMES]++;

  if (view->msg == MSG_PDELAY_REQ) {
    if (port >= RING_PORTS) {
      report("own Pdelay_Req left the interlink");
      return errors + 1;
    }
    counters[BNT_CNT_PDELAY_REQ(port)]++;
    if (!regs.pdelay_en[port] && !regs.pdelay_late[port]) {
      report("Pdelay_Req seq %u left %s with its requester disabled", view->seq, port_name(port));
      errors++;
    }
    regs.pdelay_late[port] = 0;
    if (memcmp(view->src, own, 10) != 0 || view->domain != regs.domain || view->cf != 0) {
      report("Pdelay_Req seq %u on %s: wrong sourcePortIdentity, domain %d or cf %.3Lf ns",
             view->seq, port_name(port), view->domain, cf_ns(view->cf));
      errors++;
    }
    if (req_seq_valid[port] && view->seq != ((req_seq[port] + 1) & 0xFFFFu)) {
      report("Pdelay_Req seq %u on %s follows seq %u", view->seq, port_name(port), req_seq[port]);
      errors++;
    }
    req_seq_valid[port] = 1;
    req_seq[port] = view->seq;
    errors +=
        check_pdelay_bytes(port, bytes, len, MSG_PDELAY_REQ, 0, regs.domain, view->seq, NULL, 1);
    for (int i = 0; i < REQUEST_MAX; i++) {
      request_t *request = &requests[port][i];
      if (request->used) continue;
      memset(request, 0, sizeof *request);
      request->used = 1;
      request->seq = view->seq;
      request->t1_ps = out_ps;
      break;
    }
    return errors;
  }

  int kind = view->msg == MSG_FOLLOW_UP ? EXP_FOLLOW_UP
             : view->msg == MSG_PDELAY_RESP ? EXP_PDELAY_RESP
                                            : EXP_PDELAY_RESP_FU;
  expect_t *item = NULL;
  for (int i = 0; i < EXPECT_MAX && item == NULL; i++) {
    expect_t *candidate = &expects[i];
    if (!candidate->used || candidate->kind != kind || candidate->port != port) continue;
    if (candidate->seq != view->seq) continue;
    if (kind == EXP_FOLLOW_UP) {
      if (candidate->domain != view->domain || memcmp(candidate->src, view->src, 10) != 0) continue;
    } else if (memcmp(candidate->src, view->req, 10) != 0) {
      continue;
    }
    item = candidate;
  }
  if (item == NULL) {
    report("own PTP message type %d seq %u left %s, where none was due", view->msg, view->seq,
           port_name(port));
    return errors + 1;
  }
  item->used = 0;
  if (item->tx_reset) fu_open--;
  if (item->reset_open) {
    gen_open--;
    if (kind == EXP_PDELAY_RESP) resp_open[port]--;
  }

  if (kind == EXP_FOLLOW_UP && (item->cut || item->own)) return errors;
  if (kind == EXP_FOLLOW_UP) {
    fu_count++;
    if (memcmp(view->ts, item->ts, 10) != 0) {
      report("Follow_Up seq %u on %s: preciseOriginTimestamp %012llx.%08llx, expected "
             "%012llx.%08llx", view->seq, port_name(port),
             (unsigned long long)get_n(view->ts, 6), (unsigned long long)get_n(view->ts + 6, 4),
             (unsigned long long)get_n(item->ts, 6), (unsigned long long)get_n(item->ts + 6, 4));
      errors++;
    }
    errors += check_error("Follow_Up", item->in_port, port, view, (long double)item->cf,
                          (long double)view->cf);
    return errors;
  }

  if (memcmp(view->src, own, 10) != 0 || view->domain != item->domain) {
    report("Pdelay response seq %u on %s: wrong sourcePortIdentity or domain %d", view->seq,
           port_name(port), view->domain);
    errors++;
  }
  uint8_t zero[10] = {0};
  if (memcmp(view->ts, zero, 10) != 0) {
    report("Pdelay response type %d seq %u on %s carries a nonzero timestamp", view->msg,
           view->seq, port_name(port));
    errors++;
  }
  long double turnaround = counter_units(item->t2_ps, out_ps) + (long double)regs.rx_lat[port] +
                           (long double)regs.tx_lat[port];
  int two_step = kind == EXP_PDELAY_RESP && item->two_step;
  errors += check_pdelay_bytes(port, bytes, len, view->msg, two_step, item->domain, item->seq,
                               item->src, two_step);
  if (kind == EXP_PDELAY_RESP) {
    counters[BNT_CNT_PDELAY_RESP(port)]++;
    if (two_step) {
      if (!(view->flags & FLAG_TWO_STEP) || view->cf != 0) {
        report("two-step Pdelay_Resp seq %u on %s: twoStepFlag %d cf %.3Lf ns", view->seq,
               port_name(port), (view->flags & FLAG_TWO_STEP) != 0, cf_ns(view->cf));
        errors++;
      }
      // The slot just freed may be taken again here, so copy what the Follow_Up needs first
      expect_t due = *item;
      expect_t *follow = expect_add(EXP_PDELAY_RESP_FU, port);
      if (follow) {
        memcpy(follow->src, due.src, 10);
        follow->seq = due.seq;
        follow->domain = due.domain;
        follow->cf = due.cf + (int64_t)(turnaround + 0.5L);
      }
      return errors;
    }
    if (view->flags & FLAG_TWO_STEP) {
      report("one-step Pdelay_Resp seq %u on %s has twoStepFlag", view->seq, port_name(port));
      errors++;
    }
    errors += check_error("Pdelay_Resp", port, port, view,
                          (long double)item->cf + turnaround, (long double)view->cf);
    return errors;
  }
  errors += check_error("Pdelay_Resp_Follow_Up", port, port, view, (long double)item->cf,
                        (long double)view->cf);
  return errors;
}

int bnt_ptp_egress(int port, long long sfd_ps, long long end_ps, int good, int in_port,
                   int in_sec, int in_ns) {
  view_t view;
  int errors = 0;
  message_used = 0;
  message[0] = 0;
  bnt_ptp_now(end_ps);
  pdelay_expire(end_ps);
  view_parse(staged, staged_len, &view);

  if (port == PORT_C && in_port >= 0 && in_port < RING_PORTS) {
    record_t *record = view.off >= 0 ? record_find(in_port, &view, -1, 1)
                                     : record_find(in_port, &view, -1, 0);
    if (record == NULL) {
      report("delivery from %s without a matching ingress frame", port_name(in_port));
      errors++;
    } else {
      errors += check_tuser(record, in_sec, in_ns);
    }
  }

  if (view.off >= 0) {
    if (view.sa == regs.own_mac && regs.own_mac != 0) {
      if (good) errors += check_generated(port, staged, staged_len, &view, sfd_ps);
    } else {
      errors += check_forwarded(port, &view, sfd_ps, in_port, good);
    }
  }
  last_end[port] = end_ps;
  return errors;
}

/* REPORTS */
int bnt_ptp_pending(int port) {
  int count = 0;
  for (int i = 0; i < EXPECT_MAX; i++)
    if (expects[i].used && !expects[i].optional && expects[i].port == port) count++;
  return count;
}

// Reports and drops the oldest generated frame that never came
int bnt_ptp_missing(void) {
  static const char *kinds[] = {"Follow_Up", "Pdelay_Resp", "Pdelay_Resp_Follow_Up"};
  message_used = 0;
  message[0] = 0;
  expect_t *oldest = NULL;
  for (int i = 0; i < EXPECT_MAX; i++) {
    if (expects[i].used && expects[i].optional) expects[i].used = 0;
    if (expects[i].used && (oldest == NULL || expects[i].since_ps < oldest->since_ps))
      oldest = &expects[i];
  }
  if (oldest == NULL) return 0;
  report("%s seq %u due on %s since %lld ps never left", kinds[oldest->kind], oldest->seq,
         port_name(oldest->port), oldest->since_ps);
  oldest->used = 0;
  return 1;
}

long long bnt_ptp_stat(int kind, int in_port, int out_port) {
  switch (kind) {
    case BNT_PTP_STAT_COUNT: return stat_count[in_port][out_port];
    case BNT_PTP_STAT_SUM: return (long long)(stat_sum[in_port][out_port] * 1000.0L);
    case BNT_PTP_STAT_MAX_ABS: return (long long)(stat_max[in_port][out_port] * 1000.0L);
    case BNT_PTP_STAT_TUSER_COUNT: return tuser_count;
    case BNT_PTP_STAT_TUSER_SUM: return (long long)(tuser_sum * 1000.0L);
    case BNT_PTP_STAT_TUSER_MAX_ABS: return (long long)(tuser_max * 1000.0L);
    case BNT_PTP_STAT_WINDOW_COUNT: return window_count;
    case BNT_PTP_STAT_PDELAY_SAMPLES: return pdelay_samples[in_port];
    case BNT_PTP_STAT_PDELAY_LOST: return pdelay_lost[in_port];
    case BNT_PTP_STAT_FU_COUNT: return fu_count;
    case BNT_PTP_STAT_CUT_COUNT: return cut_count;
    case BNT_PTP_STAT_TUSER_PORT_COUNT: return tuser_port_count[in_port];
    case BNT_PTP_STAT_TUSER_PORT_SUM: return (long long)(tuser_port_sum[in_port] * 1000.0L);
    case BNT_PTP_STAT_TUSER_PORT_SQUARES:
      return (long long)(tuser_port_squares[in_port] * 1000000.0L);
    case BNT_PTP_STAT_TUSER_PORT_MIN: return (long long)(tuser_port_min[in_port] * 1000.0L);
    case BNT_PTP_STAT_TUSER_PORT_MAX: return (long long)(tuser_port_max[in_port] * 1000.0L);
    case BNT_PTP_STAT_TUSER_SKIPPED: return tuser_skipped;
    default: return 0;
  }
}

long long bnt_ptp_link_delay(int port) { return link_delay[port] < 0 ? 0 : link_delay[port]; }

int bnt_ptp_link_delay_valid(int port) { return link_valid[port]; }

// Model value of PTP counter k, or -1 where the model does not predict it
long long bnt_ptp_counter(int k) {
  held_expire(now_ps);
  pdelay_expire(now_ps);
  if (k == CNT_REPORT_CANCEL) return -1;
  if (k < 0 || k >= PTP_COUNTERS) return -1;
  // An own Sync or Announce is one generated frame whatever the number of ports it leaves
  if (k == CNT_GEN_FRAMES && master_seen) return -1;
  uint32_t extra;
  if (k == CNT_GEN_FRAMES) return counters[k] + fu_lost + bnt_model_sup_generated(&extra);
  return counters[k];
}

// How far above bnt_ptp_counter a counter may read, for frames a transmit reset may have dropped
// after they were written
long long bnt_ptp_counter_slack(int k) {
  if (k == CNT_GEN_FRAMES) {
    uint32_t extra;
    bnt_model_sup_generated(&extra);
    return fu_open + gen_open + extra;
  }
  for (int port = 0; port < RING_PORTS; port++) {
    if (k == (int)BNT_CNT_PDELAY_RESP(port)) return resp_open[port];
    if (k == (int)BNT_CNT_PDELAY_SAMPLE(port)) return sample_open[port];
    if (k == (int)BNT_CNT_PDELAY_REQ(port) || k == (int)BNT_CNT_PDELAY_LOST(port))
      return req_open[port];
  }
  return 0;
}

#include "bnt_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bnt_model_ptp.h"
#include "bnt_model_sup.h"
#include "bnt_node_regs.h"

/* REGISTER MAP */
#define REG_CTRL BNT_CTRL
#define REG_MODE BNT_MODE
#define REG_MAC_LO BNT_MAC_LO
#define REG_MAC_HI BNT_MAC_HI
#define REG_PORT_CTRL BNT_PORT_CTRL
#define REG_FILTER_CTRL BNT_FILTER_CTRL
#define REG_MCAST_LO(n) BNT_MCAST_LO(n)
#define REG_MCAST_HI(n) BNT_MCAST_HI(n)
#define REG_QUEUE_FRAME_LIMIT BNT_QUEUE_FRAME_LIMIT
#define REG_PORT_CELL_LIMIT BNT_PORT_CELL_LIMIT
#define REG_PRIO_CTRL BNT_PRIO_CTRL
#define REG_DUP_FORGET BNT_DUP_FORGET
#define REG_DUP_TICK BNT_DUP_TICK
#define REG_PORT_CNT(p, k) BNT_PORT_CNT(p, k)
#define REG_GLOBAL_CNT(k) BNT_GLOBAL_CNT(k)
#define REG_LRE_CNT(p, k) (0x340u + 0x20u * (unsigned)(p) + 4u * (unsigned)(k))
#define REG_PROXY_COUNT 0x1D4u

/* COUNTER INDICES */
enum {
  CNT_RX_GOOD,
  CNT_RX_FCS_ERR,
  CNT_RX_ERR,
  CNT_RX_ALIGN_ERR,
  CNT_RX_RUNT,
  CNT_RX_OVERSIZE,
  CNT_RX_TRUNC,
  CNT_RX_TS_MISMATCH,
  CNT_RX_LSDU_ERR,
  CNT_RX_WRONG_LAN,
  CNT_RX_OWN_DROP,
  CNT_RX_ADM_DROP,
  CNT_TX_FRAMES,
  CNT_TX_UNDERRUN,
  CNT_TX_TAIL_DROP,
  CNT_TX_BAD,
  PORT_COUNTERS
};

enum { GLB_DUP_FWD_DISCARD, GLB_DUP_DELIV_DISCARD, GLB_MODE_DROP, GLB_UNTAGGED_RX, GLOBAL_COUNTERS };

enum { LRE_ERRORS, LRE_UNIQUE, LRE_DUPLICATE, LRE_MULTI, LRE_COUNTERS };

enum { MODE_DANH = 0, MODE_DANP = 1, MODE_HSR_SAN = 2, MODE_HSR_PRP = 3 };

#define MAX_BYTES 4096
#define MIN_FRAME 60
#define WIRE_MAX 2048
#define C_MAX_LEN 2038
#define ETYPE_VLAN 0x8100
#define ETYPE_HSR 0x892F
#define ETYPE_PRP_SUP 0x88FB
#define ETYPE_PTP 0x88F7
#define CORE_MHZ 384
#define DUP_SLOTS 65536
#define PROXY_MAX 64

#define BIT_FWD_A 1
#define BIT_FWD_B 2
#define BIT_DELIV 4

typedef struct {
  uint8_t bytes[MAX_BYTES];
  int len;
  int bad;
  int in_port;  // -1 matches any
  int cls;
  int queue;    // ingress * 16 + transit * 8 + prio
  int optional;
  int lossy;
  int maybe_bad;
  int cf_offset;  // -1 without a masked correctionField
  int ptp_offset;  // PTP header of an event message, -1 otherwise
  unsigned id;
  int dup_link;  // the copy holds an uncertain bit of this key until it is seen or dropped
  uint64_t dup_sa;
  unsigned dup_seq;
  unsigned dup_bit;
  int own_at;          // offset of an own sequence number, -1 without one
  unsigned own_rank;   // its rank among the interlink injections
  int cut_clear;       // a cut-through copy that may leave bad: it then clears this bit of its key
  int underrun;        // and it may have underrun
  uint64_t key_sa;
  unsigned key_seq;
  unsigned key_bit;
  unsigned frame;   // ingress frame it is a copy of
  int stored_len;   // that frame's length in the buffer, without its FCS
  int refused;      // refused by a limit of a held egress port: counted and removed at once
} expect_t;

typedef struct {
  expect_t *items;
  int count;
  int capacity;
} expect_list_t;

typedef struct {
  int used;
  uint64_t sa;
  unsigned seq;
  unsigned bits;         // bits set
  unsigned maybe;        // bits that may or may not be set
  long long alloc_lo_ps;  // the allocation lies in this window
  long long alloc_hi_ps;
  int alloc_open;        // the allocation may also come with the next request
  int revive;            // expired before DUP_FORGET was raised: liveness left open
  int deliv_port;        // ring port whose copy set the delivered bit, -1 for none
  long long deliv_ps;    // and the end of that copy
  unsigned deliv_id;
  unsigned copies[3];    // copy count of each ingress port, saturating at 3
  unsigned extra[3];     // copies that may have been counted as well
  int split;             // the copies may be spread over two entries of the node
  int in_table;          // holds a place in the node's table, not yet counted as gone
  unsigned sets[4];      // set index in each way
} dup_entry_t;

// The age clock: ticks since core reset as a function of time, one segment per DUP_TICK value
typedef struct {
  long long start_ps;
  double start_tick;
  double tick_ps;  // 0 while the clock is stopped
} tick_segment_t;

#define MAX_TICK_SEGMENTS 32

typedef struct {
  int mode;
  int net_id;
  int lan_b;
  uint64_t own_mac;
  int port_en[BNT_MODEL_PORTS];
  int speed[2];
  int promisc;
  int all_multi;
  int mcast_valid[4];
  uint64_t mcast[4];
  unsigned mac_lo;
  unsigned mac_hi;
  unsigned mcast_lo[4];
  unsigned mcast_hi[4];
  unsigned queue_limit;
  unsigned cell_limit;
  unsigned default_pcp;
  unsigned forget;
  unsigned tick;
} regs_t;

// Read-write registers of the PTP units, kept with their reset values and field masks
typedef struct {
  unsigned addr;
  unsigned reset;
  unsigned mask;
} ptp_reg_t;

static const ptp_reg_t ptp_regs[] = {
    {BNT_PTP_CTRL, BNT_PTP_CTRL_RESET, BNT_PTP_CTRL_MASK},
    {BNT_CLOCK_ID_LO, 0, 0xFFFFFFFFu},
    {BNT_CLOCK_ID_HI, 0, 0xFFFFFFFFu},
    {BNT_A_ASYM, 0, 0xFFFFFFFFu},
    {BNT_B_ASYM, 0, 0xFFFFFFFFu},
    {BNT_FU_TIMEOUT, BNT_FU_TIMEOUT_RESET, BNT_FU_TIMEOUT_MASK},
    {BNT_PDELAY_INTERVAL, BNT_PDELAY_INTERVAL_RESET, BNT_PDELAY_INTERVAL_MASK},
    {BNT_PDELAY_TIMEOUT, BNT_PDELAY_TIMEOUT_RESET, BNT_PDELAY_TIMEOUT_MASK},
    {BNT_PDELAY_FILTER, BNT_PDELAY_FILTER_RESET, BNT_PDELAY_FILTER_MASK},
    {BNT_BMCA_CTRL, BNT_BMCA_CTRL_RESET, BNT_BMCA_CTRL_MASK},
    {BNT_DATASET_0, BNT_DATASET_0_RESET, 0xFFFFFFFFu},
    {BNT_DATASET_1, BNT_DATASET_1_RESET, BNT_DATASET_1_MASK},
    {BNT_UTC_OFFSET, BNT_UTC_OFFSET_RESET, 0x0000FFFFu},
    {BNT_SYNC_INTERVAL, BNT_SYNC_INTERVAL_RESET, 0x00FFFFFFu},
    {BNT_ANNOUNCE_INTERVAL, BNT_ANNOUNCE_INTERVAL_RESET, 0x00FFFFFFu},
    {BNT_SERVO_CTRL, 0, BNT_SERVO_CTRL_EN},
    {BNT_SERVO_KP, BNT_SERVO_KP_RESET, 0xFFFFFFFFu},
    {BNT_SERVO_KI, BNT_SERVO_KI_RESET, 0xFFFFFFFFu},
    {BNT_STEP_THRESHOLD, BNT_STEP_THRESHOLD_RESET, 0xFFFFFFFFu},
    {BNT_COMBINE_WINDOW, BNT_COMBINE_WINDOW_RESET, 0x00FFFFFFu},
    {BNT_HOLDOVER_TIME, BNT_HOLDOVER_TIME_RESET, 0x00FFFFFFu},
};

#define PTP_REGS ((int)(sizeof ptp_regs / sizeof ptp_regs[0]))
static unsigned ptp_values[PTP_REGS];

typedef struct {
  int len;
  uint64_t da;
  uint64_t sa;
  int vlan;
  int pcp;
  int tag_offset;  // where an HSR tag sits or would be inserted
  int hsr;
  int hsr_path;
  unsigned hsr_lsdu;
  unsigned hsr_seq;
  unsigned etype;
  int payload_offset;  // first byte after the encapsulated EtherType
  int decided;         // the frame reached its decision word
  int cls;
  int rct;
  unsigned rct_seq;
  int rct_lan;
} parse_t;

static regs_t regs;
static int link_up[2];
static int tx_reset[2];
static unsigned own_seq;
static dup_entry_t *dup_table;
static dup_entry_t *dup_saved;
static uint64_t proxy[PROXY_MAX * 4];
static int proxy_count;
static int proxy_next;
static tick_segment_t tick_segments[MAX_TICK_SEGMENTS];
static int tick_segment_count;
static long long req_lo_ps;  // the duplicate requests of the frame in hand fall in this window
static long long req_hi_ps;
static uint32_t port_cnt[BNT_MODEL_PORTS][PORT_COUNTERS];
static uint32_t glb_cnt[GLOBAL_COUNTERS];
static int port_dont_care[BNT_MODEL_PORTS][PORT_COUNTERS];
static int glb_dont_care[GLOBAL_COUNTERS];
static uint32_t lre_cnt[BNT_MODEL_PORTS][LRE_COUNTERS];
static uint32_t lre_slack[BNT_MODEL_PORTS][LRE_COUNTERS];
static int lre_dont_care[BNT_MODEL_PORTS][LRE_COUNTERS];
static int lre_port = -1;  // port of the frame in hand until its first duplicate test has counted
static int lre_open;       // the frame in hand may have been dropped whole before any test
// Where the copy of the frame in hand was counted, so that a later test can take it along
static dup_entry_t *lre_entry;
static int lre_entry_port;
static int lre_entry_added;  // the count rose, it was not already saturated
static int lre_entry_extra;  // counted as a copy that may have been made
static expect_list_t expects[BNT_MODEL_PORTS];

// Observations that arrived before their prediction: a copy cut short by the node can leave
// before the testbench has ended the ingress frame.
typedef struct {
  uint8_t bytes[MAX_BYTES];
  int len;
  int bad;
  int in_port;
  int cls;
  long long time_ps;
} observed_t;

#define MAX_PENDING 64
static observed_t pending[BNT_MODEL_PORTS][MAX_PENDING];
static int pending_count[BNT_MODEL_PORTS];

static void retry_pending(void);
static int lossy_dropped[BNT_MODEL_PORTS];
static uint8_t staged[MAX_BYTES];
static int staged_len;
static char message[8192];
static int verbose;
static int force_optional;
static int maybe_bad_flag;
static int link_unsure_flag;
static int prev_mode;
static unsigned next_id;
static long long now_ps;

// Injections that kept an RCT sequence number, remembered for the hold rule
typedef struct {
  int used;
  uint64_t sa;
  unsigned seq;
  int egress;
  long long time_ps;
  unsigned id;
} injection_t;

#define MAX_INJECTIONS 16
static injection_t injections[MAX_INJECTIONS];
static int injection_next;

/* HELPERS */
static void say(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(message, sizeof message, format, args);
  va_end(args);
}

static uint64_t get_mac(const uint8_t *bytes) {
  uint64_t value = 0;
  for (int i = 0; i < 6; i++) value = (value << 8) | bytes[i];
  return value;
}

static unsigned get16(const uint8_t *bytes, int offset) {
  return ((unsigned)bytes[offset] << 8) | bytes[offset + 1];
}

static void put16(uint8_t *bytes, int offset, unsigned value) {
  bytes[offset] = (uint8_t)(value >> 8);
  bytes[offset + 1] = (uint8_t)value;
}

static int is_multicast(uint64_t mac) { return (int)((mac >> 40) & 1); }

static void regs_reset(void) {
  memset(&regs, 0, sizeof regs);
  regs.queue_limit = 64;
  regs.cell_limit = 192;
  regs.forget = 400;
  regs.tick = 384000;
  for (int i = 0; i < PTP_REGS; i++) ptp_values[i] = ptp_regs[i].reset;
}

static unsigned merge(unsigned old, unsigned value, unsigned strobes, unsigned field) {
  return ((old & ~strobes) | (value & strobes)) & field;
}

static void counters_clear(void) {
  memset(port_cnt, 0, sizeof port_cnt);
  memset(glb_cnt, 0, sizeof glb_cnt);
  memset(port_dont_care, 0, sizeof port_dont_care);
  memset(glb_dont_care, 0, sizeof glb_dont_care);
  memset(lossy_dropped, 0, sizeof lossy_dropped);
  memset(lre_cnt, 0, sizeof lre_cnt);
  memset(lre_slack, 0, sizeof lre_slack);
  memset(lre_dont_care, 0, sizeof lre_dont_care);
}

/* LRE COUNTERS */
// LRE_UNIQUE, LRE_DUPLICATE and LRE_MULTI count table entries as they leave the table, by the
// copy counts they hold. Each good frame that makes a test asking for a bit counts one copy of its
// ingress port, once. Where the node may differ, the entry keeps the copies that may have counted
// (admission drop) or is marked split (a test at the end of the forget time, or an eviction).
#define COPY_MAX 3
#define SCRUB_TICKS 346

static int copy_counter(unsigned total) {
  if (total == 1) return LRE_UNIQUE;
  if (total == 2) return LRE_DUPLICATE;
  return LRE_MULTI;
}

// The counters a port may count for an entry: exact when the entry is sure and whole, else one
// count of slack for each counter that one of its possible copy counts reaches. A split entry
// can count twice on one port.
static void lre_leave(dup_entry_t *entry, int sure) {
  unsigned low = 0;
  unsigned high = 0;
  for (int port = 0; port < BNT_MODEL_PORTS; port++) {
    low += entry->copies[port];
    high += entry->copies[port] + entry->extra[port];
  }
  int exact = sure && !entry->split && low == high;
  for (int port = 0; port < BNT_MODEL_PORTS; port++) {
    unsigned own_low = entry->copies[port];
    unsigned own_high = entry->copies[port] + entry->extra[port];
    if (own_high == 0) continue;
    if (exact) {
      lre_cnt[port][copy_counter(low)]++;
      continue;
    }
    unsigned reach = entry->split ? 2 : 1;
    int hit[LRE_COUNTERS] = {0};
    unsigned first = own_low ? low : low + 1;
    if (entry->split) first = 1;
    for (unsigned total = first; total <= high; total++) hit[copy_counter(total)] = 1;
    for (int k = LRE_UNIQUE; k <= LRE_MULTI; k++)
      if (hit[k]) lre_slack[port][k] += reach;
  }
}

static unsigned way_set(uint64_t sa, unsigned seq, int way) {
  static const unsigned poly[4] = {0x233, 0x3D9, 0x175, 0x2B3};
  static const unsigned start[4] = {0x000, 0x155, 0x2AA, 0x3FF};
  uint64_t key = (sa << 16) | (seq & 0xFFFF);
  unsigned reg = start[way];
  for (int bit = 63; bit >= 0; bit--) {
    unsigned feedback = ((reg >> 9) ^ (unsigned)(key >> bit)) & 1;
    reg = (reg << 1) & 0x3FF;
    if (feedback) reg ^= poly[way];
  }
  return reg;
}

// Entries of the model that may hold a way of the node, per way and set
static unsigned short way_users[4][1024];

static void table_enter(dup_entry_t *entry) {
  if (entry->in_table) return;
  entry->in_table = 1;
  for (int way = 0; way < 4; way++) way_users[way][entry->sets[way]]++;
}

// The entry leaves the node's table: its copies count now
static void table_leave(dup_entry_t *entry, int sure) {
  if (!entry->in_table) return;
  entry->in_table = 0;
  for (int way = 0; way < 4; way++) way_users[way][entry->sets[way]]--;
  lre_leave(entry, sure);
  memset(entry->copies, 0, sizeof entry->copies);
  memset(entry->extra, 0, sizeof entry->extra);
  entry->split = 0;
}

static void lre_copy(dup_entry_t *entry) {
  if (lre_port < 0) return;
  int port = lre_port;
  lre_port = -1;
  lre_entry = entry;
  lre_entry_port = port;
  lre_entry_extra = lre_open;
  lre_entry_added = 0;
  if (lre_open) {
    if (entry->copies[port] + entry->extra[port] < COPY_MAX) {
      entry->extra[port]++;
      lre_entry_added = 1;
    }
    return;
  }
  if (entry->copies[port] < COPY_MAX) {
    entry->copies[port]++;
    lre_entry_added = 1;
  }
}

// The node counts a frame's copy with the frame's last request, not its first. When a later
// test of the same frame finds the entry of an earlier one surely expired (always with
// DUP_FORGET 0), it allocates a new entry, and the copy goes with it rather than with the old
// entry as that leaves.
static void lre_move(dup_entry_t *entry) {
  if (entry != lre_entry) return;
  lre_entry = NULL;
  if (lre_entry_added) {
    if (lre_entry_extra) entry->extra[lre_entry_port]--;
    else entry->copies[lre_entry_port]--;
  }
  lre_port = lre_entry_port;
}

/* DUPLICATE TABLE */
static unsigned dup_hash(uint64_t sa, unsigned seq) {
  uint64_t key = (sa << 16) ^ seq;
  key ^= key >> 29;
  key *= 0x9E3779B97F4A7C15ull;
  key ^= key >> 32;
  return (unsigned)(key & (DUP_SLOTS - 1));
}

static dup_entry_t *dup_find(uint64_t sa, unsigned seq, int create) {
  unsigned slot = dup_hash(sa, seq);
  for (int probe = 0; probe < DUP_SLOTS; probe++) {
    dup_entry_t *entry = &dup_table[(slot + probe) & (DUP_SLOTS - 1)];
    if (!entry->used) {
      if (!create) return NULL;
      memset(entry, 0, sizeof *entry);
      entry->used = 1;
      entry->sa = sa;
      entry->seq = seq;
      entry->alloc_lo_ps = req_lo_ps;
      entry->alloc_hi_ps = req_hi_ps;
      for (int way = 0; way < 4; way++) entry->sets[way] = way_set(sa, seq, way);
      return entry;
    }
    if (entry->sa == sa && entry->seq == seq) return entry;
  }
  fprintf(stderr, "bnt_model: duplicate table full\n");
  exit(2);
}

/* AGING */
static double core_period_ps(void) { return 1.0e6 / CORE_MHZ; }

static void ticks_reset(long long time_ps) {
  tick_segments[0].start_ps = time_ps;
  tick_segments[0].start_tick = 0.0;
  tick_segments[0].tick_ps = regs.tick * core_period_ps();
  tick_segment_count = 1;
}

static int tick_segment(long long time_ps) {
  int index = 0;
  for (int i = 1; i < tick_segment_count; i++)
    if (tick_segments[i].start_ps <= time_ps) index = i;
  return index;
}

static double tick_at(long long time_ps) {
  const tick_segment_t *segment = &tick_segments[tick_segment(time_ps)];
  if (segment->tick_ps == 0.0) return segment->start_tick;
  return segment->start_tick + (double)(time_ps - segment->start_ps) / segment->tick_ps;
}

static void ticks_rate(long long time_ps) {
  if (tick_segment_count == MAX_TICK_SEGMENTS) {
    memmove(&tick_segments[0], &tick_segments[1], sizeof(tick_segment_t) * (MAX_TICK_SEGMENTS - 1));
    tick_segment_count--;
  }
  tick_segment_t *segment = &tick_segments[tick_segment_count++];
  segment->start_tick = tick_at(time_ps);
  segment->start_ps = time_ps;
  segment->tick_ps = regs.tick * core_period_ps();
}

static unsigned forget_ticks(void) { return regs.forget > 511 ? 512 : regs.forget; }

enum { AGE_LIVE, AGE_DEAD, AGE_UNSURE };

// An entry is live while fewer than DUP_FORGET ticks have passed since its allocation. The tick
// phase is unknown, so an elapsed time d (in ticks) is surely live for d <= forget - 1, surely
// expired for d >= forget, and either in between. d spans the earliest allocation to the latest
// request and the latest allocation to the earliest request, and a DUP_TICK change in between
// widens it by one tick on each side.
static int dup_age(const dup_entry_t *entry) {
  unsigned forget = forget_ticks();
  if (forget == 0) return AGE_DEAD;
  double low = entry->alloc_open ? 0.0 : tick_at(req_lo_ps) - tick_at(entry->alloc_hi_ps);
  double high = tick_at(req_hi_ps) - tick_at(entry->alloc_lo_ps);
  if (tick_segment(entry->alloc_lo_ps) != tick_segment(req_hi_ps)) {
    low -= 1.0;
    high += 1.0;
  }
  int state = AGE_UNSURE;
  if (high <= forget - 1.0) state = AGE_LIVE;
  else if (low >= forget) state = AGE_DEAD;
  if (entry->revive && state != AGE_DEAD) state = AGE_UNSURE;
  return state;
}

// An allocation whose four candidate ways may all hold live keys evicts one of them, which then
// counts early, and its later copies start an entry of their own.
static void eviction_check(const dup_entry_t *entry) {
  for (int way = 0; way < 4; way++)
    if (way_users[way][entry->sets[way]] == 0) return;
  for (int i = 0; i < DUP_SLOTS; i++) {
    dup_entry_t *other = &dup_table[i];
    if (!other->used || !other->in_table || other == entry) continue;
    int shared = 0;
    for (int way = 0; way < 4; way++) shared |= other->sets[way] == entry->sets[way];
    if (shared && dup_age(other) != AGE_DEAD) {
      if (verbose && !other->split)
        printf("bnt_model: seq %u may be evicted by seq %u\n", other->seq, entry->seq);
      other->split = 1;
    }
  }
}

// A new entry, or a key whose entry had surely expired and counted when it left
static void dup_allocate(dup_entry_t *entry, unsigned bits, int open) {
  table_leave(entry, 1);
  eviction_check(entry);
  table_enter(entry);
  entry->bits = bits;
  entry->maybe = 0;
  entry->alloc_lo_ps = req_lo_ps;
  entry->alloc_hi_ps = req_hi_ps;
  entry->alloc_open = open;
  entry->revive = 0;
  entry->deliv_port = -1;
}

// Either the entry lived on or a new one was allocated by this request: every bit outside the
// mask becomes uncertain, and the allocation window covers both.
static void dup_merge(dup_entry_t *entry, unsigned mask) {
  entry->maybe = (entry->maybe | entry->bits) & ~mask;
  entry->bits |= mask;
  entry->alloc_hi_ps = req_hi_ps;
  entry->alloc_open = 0;
}

// Test-and-set within the request window of the frame in hand: returns the old bits of the mask,
// and sets *unsure when the node may have seen them otherwise.
static unsigned dup_test_set(uint64_t sa, unsigned seq, unsigned mask, int *unsure) {
  dup_entry_t *entry = dup_find(sa, seq, 0);
  if (entry == NULL) {
    entry = dup_find(sa, seq, 1);
    dup_allocate(entry, mask, 0);
    lre_copy(entry);
    return 0;
  }
  int age = dup_age(entry);
  if (age == AGE_DEAD) {
    lre_move(entry);
    dup_allocate(entry, mask, 0);
    lre_copy(entry);
    return 0;
  }
  unsigned old = entry->bits & mask;
  // At the end of the forget time the copy may start a new entry
  if (age == AGE_UNSURE && lre_port >= 0) entry->split = 1;
  lre_copy(entry);
  if (age == AGE_UNSURE || (entry->maybe & mask)) *unsure = 1;
  if (age == AGE_UNSURE) {
    dup_merge(entry, mask);
    return old;
  }
  entry->bits |= mask;
  entry->maybe &= ~mask;
  if (entry->alloc_open) {
    entry->alloc_hi_ps = req_hi_ps;
    entry->alloc_open = 0;
  }
  return old;
}

// A cut-through copy of a bad frame: test-and-set at the decision, test-and-clear at the end.
// A miss allocates an entry with no bit set. When the copy may have been store-and-forward
// instead, no request was made, and the allocation may come with the next request.
static unsigned dup_cut_bad(uint64_t sa, unsigned seq, unsigned bit, int maybe_store,
                            int *unsure) {
  // A bad frame counts no copy
  lre_port = -1;
  dup_entry_t *entry = dup_find(sa, seq, 0);
  if (entry == NULL) {
    entry = dup_find(sa, seq, 1);
    dup_allocate(entry, 0, maybe_store);
    return 0;
  }
  int age = dup_age(entry);
  if (age == AGE_DEAD) {
    dup_allocate(entry, 0, maybe_store);
    return 0;
  }
  unsigned old = entry->bits & bit;
  if (age == AGE_UNSURE || (entry->maybe & bit)) *unsure = 1;
  if (age == AGE_UNSURE) {
    entry->maybe |= entry->bits;
    entry->alloc_hi_ps = req_hi_ps;
  }
  return old;
}

// A raised forget time may or may not bring back entries that had expired under the old one.
static void dup_forget_raised(unsigned old_forget) {
  unsigned forget = regs.forget;
  regs.forget = old_forget;
  long long saved_lo = req_lo_ps;
  long long saved_hi = req_hi_ps;
  req_lo_ps = req_hi_ps = now_ps;
  for (int i = 0; i < DUP_SLOTS; i++)
    if (dup_table[i].used && dup_age(&dup_table[i]) != AGE_LIVE) dup_table[i].revive = 1;
  req_lo_ps = saved_lo;
  req_hi_ps = saved_hi;
  regs.forget = forget;
}

// A copy whose bit was set in the model but which the node may not have made: the bit stays
// uncertain until the copy is seen or known to be dropped.
static void dup_resolve(uint64_t sa, unsigned seq, unsigned bit, int sent) {
  dup_entry_t *entry = dup_find(sa, seq, 0);
  if (entry == NULL || !(entry->maybe & bit)) return;
  entry->maybe &= ~bit;
  if (!sent) entry->bits &= ~bit;
}

// A mode transition counts every entry as it flushes the table, a core reset counts none
static void dup_flush_count(void) {
  for (int i = 0; i < DUP_SLOTS; i++)
    if (dup_table[i].used) table_leave(&dup_table[i], 1);
}

static void dup_flush(void) {
  memset(dup_table, 0, sizeof(dup_entry_t) * DUP_SLOTS);
  memset(way_users, 0, sizeof way_users);
  proxy_count = 0;
  proxy_next = 0;
}

static int proxy_has(uint64_t mac) {
  for (int i = 0; i < proxy_count; i++)
    if (proxy[i] == mac) return 1;
  return 0;
}

// A full table replaces the entry learned longest ago
static void proxy_learn(uint64_t mac) {
  if (proxy_has(mac)) return;
  if (proxy_count < PROXY_MAX) {
    proxy[proxy_count++] = mac;
    return;
  }
  proxy[proxy_next] = mac;
  proxy_next = (proxy_next + 1) % PROXY_MAX;
}

/* SUPERVISION AND NODE TABLE */
static void sup_sync(long long time_ps) {
  bnt_sup_state_t state;
  state.mode = regs.mode;
  state.own_mac = regs.own_mac;
  for (int port = 0; port < 2; port++) {
    state.usable[port] = regs.port_en[port] && link_up[port];
    state.speed[port] = regs.speed[port];
  }
  state.proxy_count = regs.mode == MODE_HSR_SAN || regs.mode == MODE_HSR_PRP ? proxy_count : 0;
  state.proxy = proxy;
  bnt_model_sup_advance(time_ps, &state);
}

/* PARSER */
static int classify(const uint8_t *bytes, const parse_t *parse) {
  if (!parse->decided) return BNT_CLS_RUNT;
  if (parse->etype == ETYPE_PTP) {
    unsigned type = bytes[parse->payload_offset] & 0xF;
    if (type == 0 || type == 1) return BNT_CLS_PTP_EVENT;
    if (type == 2 || type == 3 || type == 0xA) return BNT_CLS_PDELAY;
    return BNT_CLS_PTP_GENERAL;
  }
  if ((parse->da >> 4) == (0x0180C2000000ull >> 4)) return BNT_CLS_LINK_LOCAL;
  if (parse->etype == ETYPE_PRP_SUP && (parse->da >> 8) == (0x01154E000100ull >> 8))
    return BNT_CLS_SUPERVISION;
  return BNT_CLS_PLAIN;
}

static void parse_frame(const uint8_t *bytes, int len, parse_t *parse) {
  memset(parse, 0, sizeof *parse);
  parse->len = len;
  if (len < 14) {
    parse->cls = BNT_CLS_RUNT;
    return;
  }
  parse->da = get_mac(bytes);
  parse->sa = get_mac(bytes + 6);
  int offset = 12;
  if (get16(bytes, offset) == ETYPE_VLAN && len >= 18) {
    parse->vlan = 1;
    parse->pcp = bytes[14] >> 5;
    offset = 16;
  }
  parse->tag_offset = offset;
  if (len >= offset + 2 && get16(bytes, offset) == ETYPE_HSR) {
    parse->hsr = 1;
    if (len >= offset + 8) {
      parse->hsr_path = bytes[offset + 2] >> 4;
      parse->hsr_lsdu = ((bytes[offset + 2] & 0xFu) << 8) | bytes[offset + 3];
      parse->hsr_seq = get16(bytes, offset + 4);
    }
    offset += 6;
  }
  if (len >= offset + 2) {
    parse->etype = get16(bytes, offset);
    parse->payload_offset = offset + 2;
    parse->decided = 1;
    if (parse->etype == ETYPE_PTP && len < parse->payload_offset + 8) parse->decided = 0;
  }
  parse->cls = classify(bytes, parse);

  if (len >= 14 + 6) {
    unsigned lsdu_field = get16(bytes, len - 4);
    unsigned expected = (unsigned)(len - 14 - (parse->vlan ? 4 : 0));
    if (get16(bytes, len - 2) == ETYPE_PRP_SUP && (lsdu_field & 0xFFFu) == expected) {
      parse->rct = 1;
      parse->rct_seq = get16(bytes, len - 6);
      parse->rct_lan = (int)(lsdu_field >> 12);
    }
  }
}

static unsigned frame_prio(const parse_t *parse) {
  if (parse->cls == BNT_CLS_PTP_EVENT || parse->cls == BNT_CLS_PTP_GENERAL ||
      parse->cls == BNT_CLS_PDELAY || parse->cls == BNT_CLS_SUPERVISION)
    return 7;
  return parse->vlan ? (unsigned)parse->pcp : regs.default_pcp;
}

static int addressed(uint64_t da) {
  if (regs.promisc) return 1;
  if (da == regs.own_mac) return 1;
  if (da == 0xFFFFFFFFFFFFull) return 1;
  if (is_multicast(da)) {
    if (regs.all_multi) return 1;
    for (int i = 0; i < 4; i++)
      if (regs.mcast_valid[i] && regs.mcast[i] == da) return 1;
    return 0;
  }
  // The nodes behind a RedBox get their unicast frames without PROMISC
  if (regs.mode == MODE_HSR_SAN || regs.mode == MODE_HSR_PRP) return proxy_has(da);
  return 0;
}

/* FRAME EDITS */
static int pad_to_min(uint8_t *bytes, int len) {
  while (len < MIN_FRAME) bytes[len++] = 0;
  return len;
}

static int remove_tag(uint8_t *bytes, int len, int offset) {
  memmove(bytes + offset, bytes + offset + 6, (size_t)(len - offset - 6));
  return pad_to_min(bytes, len - 6);
}

static int insert_tag(uint8_t *bytes, int len, int offset, int vlan, int path, unsigned seq) {
  memmove(bytes + offset + 6, bytes + offset, (size_t)(len - offset));
  len += 6;
  unsigned lsdu = (unsigned)(len - 14 - (vlan ? 4 : 0));
  bytes[offset] = 0x89;
  bytes[offset + 1] = 0x2F;
  bytes[offset + 2] = (uint8_t)((path << 4) | ((lsdu >> 8) & 0xF));
  bytes[offset + 3] = (uint8_t)lsdu;
  put16(bytes, offset + 4, seq);
  return len;
}

static int append_rct(uint8_t *bytes, int len, int vlan, int lan, unsigned seq) {
  len = pad_to_min(bytes, len);
  unsigned lsdu = (unsigned)(len + 6 - 14 - (vlan ? 4 : 0));
  put16(bytes, len, seq);
  put16(bytes, len + 2, ((unsigned)lan << 12) | (lsdu & 0xFFF));
  put16(bytes, len + 4, ETYPE_PRP_SUP);
  return len + 6;
}

static int remove_rct(uint8_t *bytes, int len) { return pad_to_min(bytes, len - 6); }

// The correctionField of an event message is rewritten in flight, so it is left out of the compare.
static int cf_offset_of(const uint8_t *bytes, int len) {
  parse_t parse;
  parse_frame(bytes, len, &parse);
  if (parse.decided && (parse.cls == BNT_CLS_PTP_EVENT || parse.cls == BNT_CLS_PDELAY))
    return parse.payload_offset + 8;
  return -1;
}

/* OWN SEQUENCE NUMBERS OF LOCAL FRAMES */
// The generator's frames to A and B take own sequence numbers from the counter of the interlink,
// at their frame end inside the node. The model learns such a number only when the frame leaves,
// so an injection is predicted with its rank among the interlink frames (own_seq), and its number
// is the rank plus the local numbers at or below it.
#define LOCAL_MAX 8192
static unsigned local_numbers[LOCAL_MAX];  // unwrapped, ascending
static int local_count;

static unsigned own_number(unsigned rank) {
  unsigned number = rank;
  for (int i = 0; i < local_count && local_numbers[i] <= number; i++) number++;
  return number;
}

// Last number that left A or B in each of the 65536 values, unwrapped and plus one (0 for none)
static unsigned own_used[0x10000];

// The unwrapped value nearest the next number the node gives out
static unsigned own_unwrap(unsigned seq) {
  unsigned head = own_number(own_seq);
  unsigned number = (head & ~0xFFFFu) | (seq & 0xFFFFu);
  if ((int)(number - head) > 32768) number -= 0x10000u;
  else if ((int)(head - number) >= 32768) number += 0x10000u;
  return number;
}

// Adds a number taken by a generated frame. Returns 0 if it was known.
static int local_insert(unsigned number) {
  int at = local_count;
  while (at > 0 && local_numbers[at - 1] >= number) at--;
  if (at < local_count && local_numbers[at] == number) return 0;
  if (local_count == LOCAL_MAX) {
    say("more than %d generated frames with own sequence numbers", LOCAL_MAX);
    return 0;
  }
  memmove(&local_numbers[at + 1], &local_numbers[at], sizeof(unsigned) * (size_t)(local_count - at));
  local_numbers[at] = number;
  local_count++;
  return 1;
}

static void local_erase(unsigned number) {
  for (int at = 0; at < local_count; at++) {
    if (local_numbers[at] != number) continue;
    memmove(&local_numbers[at], &local_numbers[at + 1],
            sizeof(unsigned) * (size_t)(local_count - at - 1));
    local_count--;
    return;
  }
}

// Records the number of a generated frame seen on a ring port. Returns 1 if it was new, and -1
// if the frame goes to one port only and an earlier frame carried its number.
static int local_number_seen(const uint8_t *bytes, int len, int one_port) {
  parse_t parse;
  unsigned seq;
  parse_frame(bytes, len, &parse);
  if (regs.mode == MODE_DANP) {
    if (!parse.rct) return 0;
    seq = parse.rct_seq;
  } else {
    if (!parse.hsr) return 0;
    seq = parse.hsr_seq;
  }
  unsigned number = own_unwrap(seq);
  if (one_port && own_used[number & 0xFFFF] == number + 1) {
    say("generated frame carries own sequence number %u, which an earlier frame carried",
        number & 0xFFFF);
    return -1;
  }
  own_used[number & 0xFFFF] = number + 1;
  if (!local_insert(number)) return 0;
  if (verbose) printf("bnt_model: generated frame took own sequence number %u\n", number & 0xFFFF);
  return 1;
}

// Marks the copy just predicted on a ring port as carrying an own sequence number at this offset
static void own_mark(int port, int at, unsigned rank) {
  expect_list_t *list = &expects[port];
  if (list->count == 0) return;
  list->items[list->count - 1].own_at = at;
  list->items[list->count - 1].own_rank = rank;
}

static void own_left(const expect_t *item) {
  if (item->own_at < 0) return;
  unsigned number = own_number(item->own_rank);
  own_used[number & 0xFFFF] = number + 1;
}

static void own_refresh(expect_t *item) {
  if (item->own_at < 0) return;
  unsigned number = own_number(item->own_rank) & 0xFFFF;
  item->bytes[item->own_at] = (uint8_t)(number >> 8);
  item->bytes[item->own_at + 1] = (uint8_t)number;
}

/* EXPECTATIONS */
// Whether the copies still predicted may leave no room for one more under a limit. Each copy is
// counted with a tag and its FCS. The node frees a copy's cells as it reads them and the model
// only when the copy has left, so the count here is never below the node's, and a copy that fits
// here surely fits there.
#define CELL_BYTES 128
// A queue is ingress * 32 + transit * 16 + level, where the level is the priority, or PTP_LEVEL
// for PTP messages, which have a queue of their own per egress port ahead of priority 7.
#define QUEUES 128
#define PTP_LEVEL 8
#define PTP_SHARE_FRAMES 32
#define PTP_SHARE_CELLS 32
#define PTP_CTX_COPIES 8  // copies that carry a context entry, per egress port
#define PRIO7_RESERVE_CELLS 16
// Cells that the buffer lets frames other than PTP messages and the node's supervision frames
// keep, each frame counted once. Frames read but not yet back on the free list still count in
// the node, so the model's tally gets a margin.
#define KEEP_CELLS 224
#define KEEP_MARGIN_CELLS 16

static int queue_of(int ingress, int transit, int cls, unsigned prio) {
  int ptp = cls == BNT_CLS_PTP_EVENT || cls == BNT_CLS_PTP_GENERAL || cls == BNT_CLS_PDELAY;
  return (ingress * 32 + transit * 16 + (ptp ? PTP_LEVEL : (int)prio)) & (QUEUES - 1);
}

static unsigned cells_of(int bytes) { return (unsigned)(bytes + CELL_BYTES - 1) / CELL_BYTES; }

// A kept frame and a PTP copy count one cell more than their whole cells, which covers an
// empty end word
static unsigned share_cells(int bytes) { return (unsigned)bytes / CELL_BYTES + 1; }

// The frame in hand and its length in the buffer, without its FCS
static unsigned frame_serial;
static int frame_stored_len;

// Kept cells: the frames with a copy still predicted that is not a PTP copy, each once, by
// their stored length. *kept is set when the frame in hand is one of them.
static unsigned keep_tally(int *kept) {
  static unsigned marked_pass[0x10000];
  static unsigned marked_frame[0x10000];
  static unsigned pass;
  unsigned cells = 0;
  pass++;
  *kept = 0;
  for (int port = 0; port < BNT_MODEL_PORTS; port++) {
    const expect_list_t *list = &expects[port];
    for (int i = 0; i < list->count; i++) {
      const expect_t *item = &list->items[i];
      if ((item->queue & 15) == PTP_LEVEL || item->refused) continue;
      unsigned slot = item->frame & 0xFFFF;
      if (marked_pass[slot] == pass && marked_frame[slot] == item->frame) continue;
      marked_pass[slot] = pass;
      marked_frame[slot] = item->frame;
      if (item->frame == frame_serial) *kept = 1;
      cells += share_cells(item->stored_len);
    }
  }
  return cells;
}

static unsigned keep_limit(int level) {
  return level < 7 ? KEEP_CELLS - PRIO7_RESERVE_CELLS : KEEP_CELLS;
}

static int ctx_limited[BNT_MODEL_PORTS];  // copies that the context count made lossy or refused

static unsigned ptp_value(unsigned addr) {
  for (int i = 0; i < PTP_REGS; i++)
    if (ptp_regs[i].addr == addr) return ptp_values[i];
  return 0;
}

// Every copy of an event message carries its frame's context entry
static int carries_context(int queue, int cls) {
  return (queue & 15) == PTP_LEVEL && cls == BNT_CLS_PTP_EVENT;
}

static unsigned context_copies(int port) {
  const expect_list_t *list = &expects[port];
  unsigned count = 0;
  for (int i = 0; i < list->count; i++)
    count += !list->items[i].refused && carries_context(list->items[i].queue, list->items[i].cls);
  return count;
}

// Event messages of the generator that may wait in a port's PTP queue without a prediction
// here: own Syncs while the port may be MASTER, and on A and B an own Pdelay_Req and the
// Pdelay responses still owed. An own Sync goes to no port that still owes the report of an
// earlier one. A port that stops sending can still hold two: one whose report came as it
// started (on C at its first presentation) and whose read has not ended, and one behind it.
#define OWN_SYNC_COPIES 2

static unsigned own_event_copies(int port) {
  unsigned bmca = ptp_value(BNT_BMCA_CTRL);
  unsigned count = 0;
  if ((bmca & BNT_BMCA_CTRL_PORT_EN(port)) && !(bmca & BNT_BMCA_CTRL_SLAVE_ONLY) &&
      ptp_value(BNT_SYNC_INTERVAL) != 0)
    count += OWN_SYNC_COPIES;
  if (port < 2) count += (unsigned)bnt_model_ptp_events_owed(port);
  return count;
}

// PTP copies are admitted against their own share and are not counted in QUEUE_FRAME_LIMIT,
// PORT_CELL_LIMIT or the kept cells. The limits count a queue by transit or local and priority,
// whatever the ingress. The node's own supervision copies have a share of their own and are not
// in these lists. Generated PTP messages are not in them either, so the share is counted short by
// those still queued. A copy that carries a context is refused while its port counts
// PTP_CTX_COPIES such copies from their reservation until their read ends. The model keeps each
// until it has left, so its count is never below the node's, except for the generator's event
// messages, which are allowed for.
static int port_may_refuse(int port, int len, int queue, int context) {
  const expect_list_t *list = &expects[port];
  unsigned cells = (unsigned)(len + 10 + CELL_BYTES - 1) / CELL_BYTES;
  unsigned frames = 0;
  int level = queue & 15;
  int transit = (queue >> 4) & 1;
  int ptp = level == PTP_LEVEL;
  for (int i = 0; i < list->count; i++) {
    const expect_t *item = &list->items[i];
    int item_level = item->queue & 15;
    if ((item_level == PTP_LEVEL) != ptp) continue;
    cells += (unsigned)(item->len + 10 + CELL_BYTES - 1) / CELL_BYTES;
    if (ptp || (((item->queue >> 4) & 1) == transit && item_level == level)) frames++;
  }
  if (ptp && context && context_copies(port) + own_event_copies(port) >= PTP_CTX_COPIES) {
    ctx_limited[port]++;
    return 1;
  }
  if (ptp) return frames >= PTP_SHARE_FRAMES || cells > PTP_SHARE_CELLS;

  // Priorities 0 to 6 stop 16 cells short of the limit, priority 7 may use all of it
  unsigned cell_limit = regs.cell_limit;
  if (level < 7)
    cell_limit = cell_limit > PRIO7_RESERVE_CELLS ? cell_limit - PRIO7_RESERVE_CELLS : 0;
  if (cells > cell_limit || frames >= regs.queue_limit) return 1;

  int kept;
  unsigned kept_cells = keep_tally(&kept);
  return !kept &&
         kept_cells + share_cells(frame_stored_len) + KEEP_MARGIN_CELLS > keep_limit(level);
}

// Whether the frame buffer may lack the 16 free cells that a frame reserves at its first word.
// The copies still expected on every port stand in for the cells held. A frame with two copies
// counts twice, which errs towards a possible drop.
#define BUFFER_CELLS 512
#define RESERVE_CELLS 16
#define UNSEEN_CELLS 8  // held by frames the model does not predict, such as generated ones

static int buffer_may_refuse(void) {
  unsigned cells = 0;
  for (int port = 0; port < BNT_MODEL_PORTS; port++)
    for (int i = 0; i < expects[port].count; i++)
      cells += (unsigned)(expects[port].items[i].len + 10 + CELL_BYTES - 1) / CELL_BYTES;
  return cells + RESERVE_CELLS + UNSEEN_CELLS > BUFFER_CELLS;
}

/* HELD EGRESS PORTS */
// While the testbench holds every egress port (transmit clocks stopped, tready low on C), the
// ports read no more than the first words of their head copies and no frame is freed. The
// copies still predicted are then exactly the copies held, so the model decides the limits
// itself: a refused copy counts TX_TAIL_DROP at once, and a copy that fits must leave. The head
// copies and generated PTP messages give each tally a range, and a decision that falls inside
// it is counted as undecided. A test that holds its ports requires none.
#define HEAD_READ_CELLS 1  // the transmit side may have taken the first cell of the head copy
enum { VERDICT_FITS, VERDICT_REFUSED, VERDICT_OPEN };

static int stopped[BNT_MODEL_PORTS];
static int undecided;

static int all_stopped(void) {
  for (int port = 0; port < BNT_MODEL_PORTS; port++)
    if (!stopped[port]) return 0;
  return 1;
}

// Cells and copies held on one port by PTP copies (ptp set) or by the other copies, and the
// copies of one queue among the latter. A copy is charged its stored length in whole cells, and
// a PTP frame its share cells once per port. The reader may have taken the head copy out of its
// queue and read its first cell.
static void port_tally(int port, int ptp, int queue, unsigned *lo, unsigned *hi,
                       unsigned *frames_lo, unsigned *frames_hi, int *charged) {
  const expect_list_t *list = &expects[port];
  int level = queue & 15;
  int transit = (queue >> 4) & 1;
  *lo = *frames_hi = 0;
  *charged = 0;
  for (int i = 0; i < list->count; i++) {
    const expect_t *item = &list->items[i];
    int item_level = item->queue & 15;
    if ((item_level == PTP_LEVEL) != ptp || item->refused) continue;
    if (ptp || (((item->queue >> 4) & 1) == transit && item_level == level)) (*frames_hi)++;
    if (!ptp) {
      *lo += cells_of(item->stored_len);
      continue;
    }
    if (item->frame == frame_serial) *charged = 1;
    int again = 0;
    for (int k = 0; k < i && !again; k++)
      again = list->items[k].frame == item->frame && !list->items[k].refused &&
              (list->items[k].queue & 15) == PTP_LEVEL;
    if (!again) *lo += share_cells(item->stored_len);
  }
  *hi = *lo;
  *frames_lo = *frames_hi;
  if (ptp && port < 2) {
    // Generated Follow_Ups and Pdelay messages
    unsigned generated = (unsigned)bnt_ptp_pending(port);
    *hi += generated;
    *frames_hi += generated;
  }
  if (list->count > 0) {
    *lo = *lo > HEAD_READ_CELLS ? *lo - HEAD_READ_CELLS : 0;
    *frames_lo = *frames_lo > 0 ? *frames_lo - 1 : 0;
  }
}

// Copies with a context that a held ring port holds beyond its count: its cut-through copy,
// one its MAC started before the hold, one past the patch stage that owes its report and one
// ahead of it, each read to its end. The interlink's transmit path may hold more, so a context
// copy to C is never taken as refused.
#define HELD_READ_CONTEXTS 4

static int held_port_verdict(int port, int queue, int context) {
  int level = queue & 15;
  int ptp = level == PTP_LEVEL;
  unsigned lo;
  unsigned hi;
  unsigned frames_lo;
  unsigned frames_hi;
  int charged;
  port_tally(port, ptp, queue, &lo, &hi, &frames_lo, &frames_hi, &charged);
  unsigned own = cells_of(frame_stored_len);
  if (ptp) own = charged ? 0 : share_cells(frame_stored_len);
  unsigned cell_limit;
  unsigned frame_limit;
  if (ptp) {
    cell_limit = PTP_SHARE_CELLS;
    frame_limit = PTP_SHARE_FRAMES;
  } else {
    cell_limit = regs.cell_limit;
    if (level < 7)
      cell_limit = cell_limit > PRIO7_RESERVE_CELLS ? cell_limit - PRIO7_RESERVE_CELLS : 0;
    frame_limit = regs.queue_limit;
  }
  int refused = lo + own > cell_limit || frames_lo >= frame_limit;
  int open = hi + own > cell_limit || frames_hi >= frame_limit;
  if (ptp && context) {
    unsigned contexts = context_copies(port);
    unsigned least = port < 2 && contexts > HELD_READ_CONTEXTS ? contexts - HELD_READ_CONTEXTS : 0;
    unsigned most = contexts + own_event_copies(port);
    if (most >= PTP_CTX_COPIES && !refused) ctx_limited[port]++;
    refused |= least >= PTP_CTX_COPIES;
    open |= most >= PTP_CTX_COPIES;
  }
  if (!ptp && all_stopped()) {
    // No frame is freed, so the kept cells are exact
    int kept;
    unsigned kept_cells = keep_tally(&kept);
    if (!kept) refused |= kept_cells + share_cells(frame_stored_len) > keep_limit(level);
  } else if (!ptp) {
    open = 1;
  }
  if (refused) return VERDICT_REFUSED;
  if (open) return VERDICT_OPEN;
  return VERDICT_FITS;
}

void bnt_model_stop_egress(int port, int stop) {
  if (port >= 0 && port < BNT_MODEL_PORTS) stopped[port] = stop != 0;
  bnt_model_sup_stopped(port, stop != 0, now_ps);
}

int bnt_model_undecided(void) { return undecided; }

int bnt_model_ctx_limited(int port) {
  return port >= 0 && port < BNT_MODEL_PORTS ? ctx_limited[port] : 0;
}

static void expect_push(int port, const uint8_t *bytes, int len, int bad, int in_port, int cls,
                        int ingress, int transit, unsigned prio, int optional, int lossy) {
  expect_list_t *list = &expects[port];
  int queue = queue_of(ingress, transit, cls, prio);
  int context = carries_context(queue, cls);
  int refused = 0;
  if (stopped[port] && !lossy) {
    int verdict = held_port_verdict(port, queue, context);
    if (verdict == VERDICT_REFUSED) {
      refused = 1;
      lossy = 1;
    } else if (verdict == VERDICT_OPEN) {
      if (verbose) printf("bnt_model: port %d undecided on a copy of %d bytes\n", port, len);
      undecided++;
      lossy = 1;
    }
  } else if (!lossy && port_may_refuse(port, len, queue, context)) {
    if (verbose) printf("bnt_model: port %d may be full, copy of %d bytes may be dropped\n", port, len);
    lossy = 1;
  }
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? list->capacity * 2 : 64;
    list->items = (expect_t *)realloc(list->items, sizeof(expect_t) * (size_t)list->capacity);
  }
  expect_t *item = &list->items[list->count++];
  memcpy(item->bytes, bytes, (size_t)len);
  item->len = len;
  item->bad = bad;
  item->in_port = in_port;
  item->cls = cls;
  item->queue = queue;
  item->optional = optional || force_optional;
  item->lossy = lossy;
  item->maybe_bad = maybe_bad_flag;
  item->cf_offset = cf_offset_of(bytes, len);
  item->ptp_offset = bnt_model_ptp_event_offset(bytes, len);
  item->id = next_id++;
  item->dup_link = 0;
  item->own_at = -1;
  item->own_rank = 0;
  item->cut_clear = 0;
  item->underrun = 0;
  item->frame = frame_serial;
  item->stored_len = frame_stored_len;
  item->refused = refused;
  if (verbose)
    printf("bnt_model: expect port %d entry %u len %d bad %d queue %d%s%s\n", port, item->id, len,
           bad, item->queue, item->optional ? " optional" : "", lossy ? " lossy" : "");
}

// Settles the uncertain bit of a copy that was seen (sent) or is known to be dropped
static void expect_settle(const expect_t *item, int sent) {
  if (item->dup_link) dup_resolve(item->dup_sa, item->dup_seq, item->dup_bit, sent);
}

static void expect_remove(int port, int index) {
  expect_list_t *list = &expects[port];
  memmove(&list->items[index], &list->items[index + 1],
          sizeof(expect_t) * (size_t)(list->count - index - 1));
  list->count--;
}

// Copies refused by a limit of a held port count now and are not awaited
static void refused_sweep(void) {
  for (int port = 0; port < BNT_MODEL_PORTS; port++) {
    expect_list_t *list = &expects[port];
    for (int i = 0; i < list->count; i++) {
      if (!list->items[i].refused) continue;
      if (verbose) printf("bnt_model: port %d refuses entry %u of %d bytes\n", port,
                          list->items[i].id, list->items[i].len);
      lossy_dropped[port]++;
      expect_settle(&list->items[i], 0);
      expect_remove(port, i);
      i--;
    }
  }
}

// Index of the entry with this id on one port, or -1 once it has been matched
static int expect_index(int port, unsigned id) {
  for (int i = 0; i < expects[port].count; i++)
    if (expects[port].items[i].id == id) return i;
  return -1;
}

static int frame_matches(expect_t *item, int port, int len, int bad, int in_port, int cls) {
  own_refresh(item);
  if (bad != item->bad && !(bad && item->maybe_bad)) return 0;
  if (port == BNT_MODEL_PORT_C) {
    if (item->in_port >= 0 && in_port != item->in_port) return 0;
    if (cls != item->cls) return 0;
  }
  if (bad) {
    if (len > item->len) return 0;
  } else if (len != item->len) {
    return 0;
  }
  for (int i = 0; i < len; i++) {
    if (item->cf_offset >= 0 && i >= item->cf_offset && i < item->cf_offset + 8) continue;
    unsigned diff = staged[i] ^ item->bytes[i];
    if (item->ptp_offset >= 0 && i >= item->ptp_offset)
      diff &= ~bnt_model_ptp_free_bits(i - item->ptp_offset);
    if (diff) return 0;
  }
  return 1;
}

/* INGRESS */
typedef struct {
  int port;
  int good;
  int status;
  int runt;  // short by length: its LSDU size is not checked
  int flags;
  long long time_ps;
  uint8_t *bytes;
  parse_t parse;
} ingress_t;

static int egress_usable(int port) {
  if (!regs.port_en[port]) return 0;
  if (port < 2 && !link_up[port] && !link_unsure_flag) return 0;
  return 1;
}

static void deliver(const ingress_t *in, const uint8_t *bytes, int len, int optional) {
  if (!egress_usable(BNT_MODEL_PORT_C)) return;
  int lossy = (in->flags & BNT_MODEL_FL_LOSSY) != 0;
  int in_port = (in->flags & BNT_MODEL_FL_ANY_INPORT) ? -1 : in->port;
  int ingress = (in->flags & BNT_MODEL_FL_ANY_INPORT) ? 0 : in->port;
  expect_push(BNT_MODEL_PORT_C, bytes, len, 0, in_port, in->parse.cls, ingress, 0,
              frame_prio(&in->parse), optional, lossy);
}

// An event message whose PTP header never came whole keeps PATCH_NONE. Its copy leaves with
// the received cf and originTimestamp, and only a Sync to a two-step port gets twoStepFlag.
#define PTP_HEADER_BYTES 34
#define PTP_FLAG_TWO_STEP 0x02

static void runt_event_fix(const ingress_t *in, int egress, unsigned id) {
  const parse_t *parse = &in->parse;
  if (parse->cls != BNT_CLS_PTP_EVENT || parse->len >= parse->payload_offset + PTP_HEADER_BYTES)
    return;
  expect_list_t *list = &expects[egress];
  if (list->count == 0 || list->items[list->count - 1].id != id) return;
  expect_t *item = &list->items[list->count - 1];
  item->cf_offset = -1;
  item->ptp_offset = -1;
  int flag_at = parse->payload_offset + 6;
  int sync = (in->bytes[parse->payload_offset] & 0xF) == 0;
  if (sync && egress < BNT_MODEL_PORT_C && bnt_model_ptp_two_step(egress) && flag_at < item->len)
    item->bytes[flag_at] |= PTP_FLAG_TWO_STEP;
}

static void ring_copy(const ingress_t *in, int egress, const uint8_t *bytes, int len, int bad,
                      int transit, int optional) {
  int lossy = (in->flags & BNT_MODEL_FL_LOSSY) != 0 || tx_reset[egress];
  unsigned id = next_id;
  expect_push(egress, bytes, len, bad, in->port, in->parse.cls, in->port, transit,
              frame_prio(&in->parse), optional || link_unsure_flag, lossy);
  runt_event_fix(in, egress, id);
}

// The cut-through copy of a frame that ends bad. It is made only on an idle egress, where no limit
// refuses it, so a copy that does not leave was never made and counts no TX_TAIL_DROP. Only a
// transmit reset can drop it.
static void cut_bad_copy(const ingress_t *in, int egress, int optional) {
  unsigned id = next_id;
  ring_copy(in, egress, in->bytes, in->parse.len, 1, 1, optional);
  expect_list_t *list = &expects[egress];
  if (list->count == 0 || list->items[list->count - 1].id != id) return;
  list->items[list->count - 1].lossy = tx_reset[egress];
}

// A copy that may be tail dropped, or whose ring link may be down, sets its bit in the model,
// but the node sets it only if the copy was really made. The bit stays uncertain until then.
static void link_last(int port, unsigned id, uint64_t sa, unsigned seq, unsigned bit) {
  expect_list_t *list = &expects[port];
  if (list->count == 0) return;
  expect_t *item = &list->items[list->count - 1];
  if (item->id != id) return;
  if (!item->lossy && !(link_unsure_flag && port < 2)) return;
  dup_entry_t *entry = dup_find(sa, seq, 0);
  if (entry == NULL) return;
  entry->maybe |= bit;
  item->dup_link = 1;
  item->dup_sa = sa;
  item->dup_seq = seq;
  item->dup_bit = bit;
}

// A cut-through copy of a frame that ends good may still leave bad, and then clears its forwarded
// bit. Behind a stalled writer it may run dry on the wire and count TX_UNDERRUN instead of TX_BAD.
// A port disable may end it with a bad end word. Under FL_MAYBE_BAD the frame may have been cut
// after all, and a store-and-forward copy of a cut frame is never made, so a bad copy was cut
// through.
#define CUT_CLEAR_FLAGS \
  (BNT_MODEL_FL_UNDERRUN | BNT_MODEL_FL_PORT_DISABLE | BNT_MODEL_FL_MAYBE_BAD)

static void cut_clear_mark(const ingress_t *in, int port, unsigned id, unsigned bit) {
  if (!(in->flags & CUT_CLEAR_FLAGS) || port > BNT_MODEL_PORT_B) return;
  expect_list_t *list = &expects[port];
  if (list->count == 0) return;
  expect_t *item = &list->items[list->count - 1];
  if (item->id != id) return;
  item->maybe_bad = 1;
  item->cut_clear = 1;
  item->underrun = (in->flags & BNT_MODEL_FL_UNDERRUN) != 0;
  item->key_sa = in->parse.sa;
  item->key_seq = in->parse.hsr_seq;
  item->key_bit = bit;
}

// Whether the stall timeout also ended an underrun copy, which counts TX_BAD, depends on how far
// the MAC ran ahead, so both counters are left open.
static void cut_clear_seen(int port, const expect_t *item, int bad) {
  if (!item->cut_clear || !bad || item->bad) return;
  if (item->underrun) {
    port_dont_care[port][CNT_TX_BAD] = 1;
    port_dont_care[port][CNT_TX_UNDERRUN] = 1;
  }
  dup_entry_t *entry = dup_find(item->key_sa, item->key_seq, 0);
  if (entry == NULL) return;
  entry->bits &= ~item->key_bit;
  entry->maybe &= ~item->key_bit;
  if (verbose)
    printf("bnt_model: port %d copy of seq %u left bad and cleared its bit\n", port,
           item->key_seq);
}

/* HOLD RULE */
// The model sees a ring frame only at its end, but its cut-through copy took the forwarded bit at
// the header decision. An injection decided between the two was held behind that copy, so it is
// looked up here when the ring frame ends. Times are estimated from the frame end and the line
// rate, and an injection too close to the decision gives an unsure outcome.
#define DECISION_SLACK_PS 300000
#define INJECTION_SLACK_PS 100000

enum { HOLD_NONE, HOLD_SURE, HOLD_UNSURE };

static void injection_record(uint64_t sa, unsigned seq, int egress, long long time_ps,
                             unsigned id) {
  injection_t *item = &injections[injection_next];
  injection_next = (injection_next + 1) % MAX_INJECTIONS;
  item->used = 1;
  item->sa = sa;
  item->seq = seq;
  item->egress = egress;
  item->time_ps = time_ps;
  item->id = id;
}

static void injections_clear(void) {
  memset(injections, 0, sizeof injections);
  injection_next = 0;
}

static long long byte_time_ps(int port) {
  if (regs.speed[port] == 1) return 80000;
  if (regs.speed[port] == 2) return 800000;
  return 8000;
}

static int hold_lookup(const ingress_t *in, int egress, injection_t **found) {
  const parse_t *parse = &in->parse;
  long long byte_ps = byte_time_ps(in->port);
  long long sfd_ps = in->time_ps - (long long)(parse->len + 4) * byte_ps;
  int decision_byte = parse->cls == BNT_CLS_PTP_EVENT ? parse->payload_offset + 8
                                                      : parse->payload_offset;
  long long early_ps = sfd_ps + (long long)(((decision_byte + 7) / 8) * 8) * byte_ps;
  long long late_ps = early_ps + DECISION_SLACK_PS;
  *found = NULL;
  for (int i = 0; i < MAX_INJECTIONS; i++) {
    injection_t *item = &injections[i];
    if (!item->used || item->egress != egress || item->sa != parse->sa ||
        item->seq != parse->hsr_seq)
      continue;
    if (item->time_ps < sfd_ps || item->time_ps > in->time_ps) continue;
    if (item->time_ps + INJECTION_SLACK_PS < early_ps) continue;
    *found = item;
    return item->time_ps > late_ps ? HOLD_SURE : HOLD_UNSURE;
  }
  return HOLD_NONE;
}

// Applies the outcome to a ring frame whose cut-through copy an injection waited on
static void hold_apply(ingress_t *in, int egress, int good, int hold, injection_t *injection) {
  int index = expect_index(egress, injection->id);
  if (verbose)
    printf("bnt_model: port %d frame seq %u holds the injection to port %d (%s)\n", in->port,
           in->parse.hsr_seq, egress, hold == HOLD_SURE ? "sure" : "unsure");
  injection->used = 0;
  // The ring frame tested at its decision, so a good one counts its copy in the key's entry
  dup_entry_t *entry = good ? dup_find(in->parse.sa, in->parse.hsr_seq, 0) : NULL;
  if (entry != NULL) lre_copy(entry);
  lre_port = -1;
  if (hold == HOLD_UNSURE) {
    // Either copy may have taken the port first
    if (good) ring_copy(in, egress, in->bytes, in->parse.len, 0, 1, 1);
    else cut_bad_copy(in, egress, 1);
    if (good && index >= 0) expects[egress].items[index].optional = 1;
    glb_dont_care[GLB_DUP_FWD_DISCARD] = 1;
    return;
  }
  if (!good) {
    cut_bad_copy(in, egress, 0);
    return;
  }
  ring_copy(in, egress, in->bytes, in->parse.len, 0, 1, 0);
  // The cut-through copy ended good, so the waiting injection was dropped
  if (index >= 0) expect_remove(egress, index);
  glb_cnt[GLB_DUP_FWD_DISCARD]++;
}

/* DELIVERY RACE */
// Each ring port writes the buffer in its own slot of the eight-cycle TDM, behind its own receive
// crossing, so two copies of one frame whose ends at the pins lie this close together reach the
// duplicate table in either order.
#define DELIV_RACE_PS 41667

static void deliv_note(uint64_t sa, unsigned seq, int port, long long time_ps, unsigned id) {
  dup_entry_t *entry = dup_find(sa, seq, 0);
  if (entry == NULL) return;
  entry->deliv_port = port;
  entry->deliv_ps = time_ps;
  entry->deliv_id = id;
}

// A copy found the delivered bit set. If it raced the copy that set it, the prediction of that
// copy takes either of the two.
static void deliv_race(const ingress_t *in, uint64_t sa, unsigned seq, const uint8_t *out,
                       int len) {
  dup_entry_t *entry = dup_find(sa, seq, 0);
  if (entry == NULL || entry->deliv_port < 0 || entry->deliv_port == in->port) return;
  long long gap = in->time_ps - entry->deliv_ps;
  if (gap < 0) gap = -gap;
  if (gap > DELIV_RACE_PS) return;
  int index = expect_index(BNT_MODEL_PORT_C, entry->deliv_id);
  if (index < 0) return;
  expect_t *item = &expects[BNT_MODEL_PORT_C].items[index];
  int same = item->len == len;
  for (int i = 0; same && i < len; i++) {
    if (item->cf_offset >= 0 && i >= item->cf_offset && i < item->cf_offset + 8) continue;
    unsigned diff = out[i] ^ item->bytes[i];
    if (item->ptp_offset >= 0 && i >= item->ptp_offset)
      diff &= ~bnt_model_ptp_free_bits(i - item->ptp_offset);
    if (diff) same = 0;
  }
  if (verbose)
    printf("bnt_model: port %d copy of seq %u raced the delivered copy from port %d\n", in->port,
           seq, entry->deliv_port);
  if (same) {
    item->in_port = -1;
    return;
  }
  item->optional = 1;
  deliver(in, out, len, 1);
}

static void ring_in_hsr(ingress_t *in) {
  parse_t *parse = &in->parse;
  int mode = regs.mode;
  int other = in->port == BNT_MODEL_PORT_A ? BNT_MODEL_PORT_B : BNT_MODEL_PORT_A;
  unsigned other_bit = other == BNT_MODEL_PORT_A ? BIT_FWD_A : BIT_FWD_B;
  int unsure = 0;

  if (!parse->hsr) {
    if (in->good) glb_cnt[GLB_UNTAGGED_RX]++;
    if (in->good && addressed(parse->da) && parse->cls != BNT_CLS_PDELAY)
      deliver(in, in->bytes, parse->len, 0);
    return;
  }

  int lsdu_ok = parse->len >= parse->tag_offset + 8 &&
                parse->hsr_lsdu == (unsigned)(parse->len - 14 - (parse->vlan ? 4 : 0));
  if (!lsdu_ok && parse->decided) {
    if (in->status) port_dont_care[in->port][CNT_RX_LSDU_ERR] = 1;
    else if (!in->runt) port_cnt[in->port][CNT_RX_LSDU_ERR]++;
  }
  int good = in->good && lsdu_ok;

  if (parse->sa == regs.own_mac || (mode == MODE_HSR_SAN && proxy_has(parse->sa))) {
    port_cnt[in->port][CNT_RX_OWN_DROP]++;
    return;
  }

  // Forward to the other ring port
  int sole = parse->da == regs.own_mac ||
             (mode == MODE_HSR_SAN && !is_multicast(parse->da) && proxy_has(parse->da));
  int forward = !sole && parse->cls != BNT_CLS_LINK_LOCAL && parse->cls != BNT_CLS_PDELAY &&
                egress_usable(other) && parse->decided;
  // A copy to a port in transmit reset is refused, so the frame counts a copy only when it is
  // also delivered. The model does not know when the node saw the reset, so the copy is lossy.
  int delivered = good && addressed(parse->da) && parse->cls != BNT_CLS_PDELAY &&
                  !(mode == MODE_HSR_PRP && (parse->hsr_path >> 1) == regs.net_id) &&
                  egress_usable(BNT_MODEL_PORT_C);
  if (forward && tx_reset[other] && !delivered) lre_open = 1;
  if (forward) {
    int cut = regs.speed[0] == regs.speed[1];
    int cut_unknown = (in->flags & BNT_MODEL_FL_CUT_UNKNOWN) != 0;
    injection_t *injection = NULL;
    int hold = cut && !cut_unknown ? hold_lookup(in, other, &injection) : HOLD_NONE;
    if (hold != HOLD_NONE) {
      hold_apply(in, other, good, hold, injection);
    } else if (good) {
      unsigned old = dup_test_set(parse->sa, parse->hsr_seq, other_bit, &unsure);
      unsigned id = next_id;
      if (unsure) {
        ring_copy(in, other, in->bytes, parse->len, 0, 1, 1);
        glb_dont_care[GLB_DUP_FWD_DISCARD] = 1;
      } else if (old) {
        glb_cnt[GLB_DUP_FWD_DISCARD]++;
      } else {
        ring_copy(in, other, in->bytes, parse->len, 0, 1, 0);
      }
      if (!old) link_last(other, id, parse->sa, parse->hsr_seq, other_bit);
      if (cut && (!old || unsure)) cut_clear_mark(in, other, id, other_bit);
    } else if (cut) {
      unsigned old = dup_cut_bad(parse->sa, parse->hsr_seq, other_bit, cut_unknown, &unsure);
      if (cut_unknown || unsure) {
        cut_bad_copy(in, other, 1);
        glb_dont_care[GLB_DUP_FWD_DISCARD] = 1;
      } else if (old) {
        glb_cnt[GLB_DUP_FWD_DISCARD]++;
      } else {
        cut_bad_copy(in, other, 0);
      }
    }
  }

  // Deliver to the interlink
  if (!good || !addressed(parse->da) || parse->cls == BNT_CLS_PDELAY) return;
  if (mode == MODE_HSR_PRP && (parse->hsr_path >> 1) == regs.net_id) return;
  if (!egress_usable(BNT_MODEL_PORT_C)) return;
  unsure = 0;
  unsigned old = dup_test_set(parse->sa, parse->hsr_seq, BIT_DELIV, &unsure);
  uint8_t out[MAX_BYTES];
  memcpy(out, in->bytes, (size_t)parse->len);
  int len = remove_tag(out, parse->len, parse->tag_offset);
  if (mode == MODE_HSR_PRP)
    len = append_rct(out, len, parse->vlan, regs.lan_b ? 0xB : 0xA, parse->hsr_seq);
  if (old && !unsure) {
    glb_cnt[GLB_DUP_DELIV_DISCARD]++;
    deliv_race(in, parse->sa, parse->hsr_seq, out, len);
    return;
  }
  if (unsure) glb_dont_care[GLB_DUP_DELIV_DISCARD] = 1;
  unsigned id = next_id;
  deliver(in, out, len, unsure);
  if (!old) {
    link_last(BNT_MODEL_PORT_C, id, parse->sa, parse->hsr_seq, BIT_DELIV);
    if (next_id != id) deliv_note(parse->sa, parse->hsr_seq, in->port, in->time_ps, id);
  }
}

static void ring_in_prp(ingress_t *in) {
  parse_t *parse = &in->parse;
  int unsure = 0;
  if (parse->sa == regs.own_mac) {
    port_cnt[in->port][CNT_RX_OWN_DROP]++;
    return;
  }
  int port_lan = in->port == BNT_MODEL_PORT_A ? 0xA : 0xB;
  if (parse->rct && parse->rct_lan != port_lan) {
    port_cnt[in->port][CNT_RX_WRONG_LAN]++;
    if (!in->good) port_dont_care[in->port][CNT_RX_WRONG_LAN] = 1;
  }
  if (!in->good || !addressed(parse->da) || parse->cls == BNT_CLS_PDELAY) return;
  if (!egress_usable(BNT_MODEL_PORT_C)) return;
  if (parse->rct && parse->rct_lan == port_lan) {
    unsigned old = dup_test_set(parse->sa, parse->rct_seq, BIT_DELIV, &unsure);
    uint8_t out[MAX_BYTES];
    memcpy(out, in->bytes, (size_t)parse->len);
    int len = remove_rct(out, parse->len);
    if (old && !unsure) {
      glb_cnt[GLB_DUP_DELIV_DISCARD]++;
      deliv_race(in, parse->sa, parse->rct_seq, out, len);
      return;
    }
    if (unsure) glb_dont_care[GLB_DUP_DELIV_DISCARD] = 1;
    unsigned id = next_id;
    deliver(in, out, len, unsure);
    if (!old) {
      link_last(BNT_MODEL_PORT_C, id, parse->sa, parse->rct_seq, BIT_DELIV);
      if (next_id != id) deliv_note(parse->sa, parse->rct_seq, in->port, in->time_ps, id);
    }
    return;
  }
  deliver(in, in->bytes, parse->len, 0);
}

static void interlink_in(ingress_t *in) {
  parse_t *parse = &in->parse;
  int mode = regs.mode;
  uint8_t out[MAX_BYTES];
  int unsure = 0;

  // Link-local DAs and Pdelay frames belong to the link to the interlink neighbour
  if ((parse->da >> 4) == (0x0180C2000000ull >> 4) || parse->cls == BNT_CLS_PDELAY) return;

  // A frame that takes the own sequence number sets its bits and tests nothing
  if (mode == MODE_DANP) {
    unsigned rank = own_seq++;
    unsigned seq = own_number(rank) & 0xFFFF;
    lre_port = -1;
    dup_test_set(parse->sa, seq, BIT_DELIV | BIT_FWD_A | BIT_FWD_B, &unsure);
    for (int egress = 0; egress < 2; egress++) {
      if (!egress_usable(egress)) continue;
      memcpy(out, in->bytes, (size_t)parse->len);
      int len = append_rct(out, parse->len, parse->vlan, egress == 0 ? 0xA : 0xB, seq);
      ring_copy(in, egress, out, len, 0, 0, 0);
      own_mark(egress, len - 6, rank);
    }
    return;
  }

  if (mode == MODE_HSR_SAN || mode == MODE_HSR_PRP) proxy_learn(parse->sa);

  if (mode == MODE_HSR_PRP && parse->rct) {
    unsigned seq = parse->rct_seq;
    int path = (regs.net_id << 1) | regs.lan_b;
    memcpy(out, in->bytes, (size_t)parse->len);
    int len = remove_rct(out, parse->len);
    len = insert_tag(out, len, parse->tag_offset, parse->vlan, path, seq);
    // The store-and-forward copies test their bits in one request
    unsigned asked = (egress_usable(0) ? BIT_FWD_A : 0) | (egress_usable(1) ? BIT_FWD_B : 0);
    // The injection counts its copy on C with the first of them
    if (!asked) lre_port = -1;
    for (int egress = 0; egress < 2; egress++) {
      if (!egress_usable(egress)) continue;
      unsigned bit = egress == 0 ? BIT_FWD_A : BIT_FWD_B;
      unsure = 0;
      unsigned old = dup_test_set(parse->sa, seq, bit, &unsure);
      if (!old || unsure) {
        ring_copy(in, egress, out, len, 0, 0, unsure);
        injection_record(parse->sa, seq, egress, in->time_ps, next_id - 1);
        if (!old) link_last(egress, next_id - 1, parse->sa, seq, bit);
      }
      // Whether a suppressed injection counts as a forwarding discard is not specified
      if (old) glb_dont_care[GLB_DUP_FWD_DISCARD] = 1;
    }
    lre_port = -1;
    return;
  }

  unsigned rank = own_seq++;
  unsigned seq = own_number(rank) & 0xFFFF;
  lre_port = -1;
  dup_test_set(parse->sa, seq, BIT_DELIV | BIT_FWD_A | BIT_FWD_B, &unsure);
  memcpy(out, in->bytes, (size_t)parse->len);
  int len = insert_tag(out, parse->len, parse->tag_offset, parse->vlan, 0, seq);
  for (int egress = 0; egress < 2; egress++) {
    if (!egress_usable(egress)) continue;
    ring_copy(in, egress, out, len, 0, 0, 0);
    own_mark(egress, parse->tag_offset + 4, rank);
  }
}

// The interlink receiver checks the LSDU size of an HSR tag like the ring receivers do, and a
// mismatch makes the frame bad, so it is not injected.
static void interlink_lsdu_check(ingress_t *in) {
  const parse_t *parse = &in->parse;
  if (!parse->hsr || !parse->decided) return;
  int lsdu_ok = parse->len >= parse->tag_offset + 8 &&
                parse->hsr_lsdu == (unsigned)(parse->len - 14 - (parse->vlan ? 4 : 0));
  if (lsdu_ok) return;
  if (in->status) port_dont_care[in->port][CNT_RX_LSDU_ERR] = 1;
  else if (!in->runt) port_cnt[in->port][CNT_RX_LSDU_ERR]++;
  in->good = 0;
}

static void ring_in(ingress_t *in) {
  if (regs.mode == MODE_DANP) ring_in_prp(in);
  else ring_in_hsr(in);
}

// Whether the node table takes a ring frame in this mode: good, an HSR tag in an HSR mode or a
// valid RCT of the port's LAN in DANP, and not an own frame. *prp tells which.
static int node_table_takes(const ingress_t *in, int mode, int *prp) {
  const parse_t *parse = &in->parse;
  *prp = 0;
  if (in->port > BNT_MODEL_PORT_B || !in->good || !parse->decided) return 0;
  if (parse->cls == BNT_CLS_PDELAY || parse->cls == BNT_CLS_LINK_LOCAL) return 0;
  if (parse->sa == regs.own_mac) return 0;
  if (parse->hsr) {
    int lsdu_ok = parse->len >= parse->tag_offset + 8 &&
                  parse->hsr_lsdu == (unsigned)(parse->len - 14 - (parse->vlan ? 4 : 0));
    if (!lsdu_ok) return 0;
  }
  if (mode == MODE_DANP) {
    *prp = 1;
    return parse->rct && parse->rct_lan == (in->port == BNT_MODEL_PORT_A ? 0xA : 0xB);
  }
  if (!parse->hsr) return 0;
  return !(mode == MODE_HSR_SAN && proxy_has(parse->sa));
}

// A reset that cuts the frame makes it truncated, so the node table may not take it
static void node_table_learn(const ingress_t *in, int prp, int maybe) {
  const parse_t *parse = &in->parse;
  bnt_model_sup_learn(in->port, in->bytes, parse->len, parse->payload_offset,
                      parse->cls == BNT_CLS_SUPERVISION, parse->sa, prp, regs.own_mac,
                      in->time_ps, maybe || (in->flags & BNT_MODEL_FL_MAYBE_BAD) != 0);
}

// The node makes the duplicate requests of a frame between its header decision and shortly after
// its end, and the model sees only the end. The interlink byte time is taken as at 1 Gb/s, to
// cover a sender with gaps.
#define REQUEST_SLACK_PS 1000000

static void request_window(int port, int len, long long end_ps) {
  long long byte_ps = port == BNT_MODEL_PORT_C ? 8000 : byte_time_ps(port);
  req_lo_ps = end_ps - (long long)(len + 12) * byte_ps;
  req_hi_ps = end_ps + REQUEST_SLACK_PS;
}

// A held two-step Sync released by its Follow_Up, run through the rules as a good frame. It was
// parked, not cut through, so its copies never clear a bit.
void bnt_model_release(int port, const uint8_t *bytes, int len, long long time_ps, int flags) {
  ingress_t in;
  uint8_t copy[MAX_BYTES];
  memcpy(copy, bytes, (size_t)len);
  in.port = port;
  in.status = 0;
  in.runt = 0;
  in.flags = flags & ~CUT_CLEAR_FLAGS;
  in.time_ps = time_ps;
  in.bytes = copy;
  in.good = 1;
  parse_frame(copy, len, &in.parse);
  request_window(port, len, time_ps);
  maybe_bad_flag = 0;
  link_unsure_flag = 0;
  frame_serial++;
  frame_stored_len = len;
  lre_port = port;
  lre_entry = NULL;
  if (port == BNT_MODEL_PORT_C) {
    interlink_lsdu_check(&in);
    if (in.good) interlink_in(&in);
  } else {
    ring_in(&in);
  }
  lre_port = -1;
  lre_entry = NULL;
  refused_sweep();
}

/* DPI ENTRY POINTS */
void bnt_model_init(int level) {
  verbose = level;
  if (dup_table == NULL) dup_table = (dup_entry_t *)calloc(DUP_SLOTS, sizeof(dup_entry_t));
  for (int port = 0; port < BNT_MODEL_PORTS; port++) {
    expects[port].count = 0;
    pending_count[port] = 0;
    ctx_limited[port] = 0;
  }
  link_up[0] = link_up[1] = 0;
  tx_reset[0] = tx_reset[1] = 0;
  bnt_model_core_reset();
}

void bnt_model_flush_expect(void) {
  for (int port = 0; port < BNT_MODEL_PORTS; port++) {
    expects[port].count = 0;
    pending_count[port] = 0;
  }
  injections_clear();
}

void bnt_model_time(long long time_ps) {
  now_ps = time_ps;
  sup_sync(time_ps);
}

void bnt_model_core_reset(void) {
  regs_reset();
  ticks_reset(now_ps);
  own_seq = 0;
  local_count = 0;
  memset(own_used, 0, sizeof own_used);
  dup_flush();
  injections_clear();
  counters_clear();
  lre_port = -1;
  bnt_model_ptp_reset();
  bnt_model_sup_reset(now_ps);
}

void bnt_model_reg_write(int addr, int data, int strb) {
  unsigned value = (unsigned)data;
  unsigned raw = (unsigned)data;
  unsigned mask = 0;
  for (int i = 0; i < 4; i++)
    if (strb & (1 << i)) mask |= 0xFFu << (8 * i);
  unsigned a = (unsigned)addr;
  sup_sync(now_ps);

  if (a == REG_CTRL) {
    if ((value & mask) & 1) counters_clear();
  } else if (a == REG_MODE) {
    unsigned old = (unsigned)(regs.mode | (regs.net_id << 4) | (regs.lan_b << 8));
    value = (old & ~mask) | (value & mask);
    regs.mode = (int)(value & 3);
    regs.net_id = (int)((value >> 4) & 7);
    regs.lan_b = (int)((value >> 8) & 1);
    prev_mode = (int)(old & 3);
    dup_flush_count();
    dup_flush();
    injections_clear();
  } else if (a == REG_MAC_LO) {
    regs.mac_lo = (regs.mac_lo & ~mask) | (value & mask);
  } else if (a == REG_MAC_HI) {
    regs.mac_hi = (regs.mac_hi & ~mask) | (value & mask);
  } else if (a == REG_PORT_CTRL) {
    unsigned old = (unsigned)(regs.port_en[0] | (regs.port_en[1] << 1) | (regs.port_en[2] << 2) |
                              (regs.speed[0] << 4) | (regs.speed[1] << 6));
    value = (old & ~mask) | (value & mask);
    for (int i = 0; i < 3; i++) regs.port_en[i] = (int)((value >> i) & 1);
    regs.speed[0] = (int)((value >> 4) & 3);
    regs.speed[1] = (int)((value >> 6) & 3);
  } else if (a == REG_FILTER_CTRL) {
    unsigned old = (unsigned)(regs.promisc | (regs.all_multi << 1));
    value = (old & ~mask) | (value & mask);
    regs.promisc = (int)(value & 1);
    regs.all_multi = (int)((value >> 1) & 1);
  } else if (a == REG_QUEUE_FRAME_LIMIT) {
    regs.queue_limit = ((regs.queue_limit & ~mask) | (value & mask)) & 0x3FF;
  } else if (a == REG_PORT_CELL_LIMIT) {
    regs.cell_limit = ((regs.cell_limit & ~mask) | (value & mask)) & 0x3FF;
  } else if (a == REG_PRIO_CTRL) {
    regs.default_pcp = ((regs.default_pcp & ~mask) | (value & mask)) & 7;
  } else if (a == REG_DUP_FORGET) {
    unsigned old_forget = forget_ticks();
    regs.forget = ((regs.forget & ~mask) | (value & mask)) & 0x3FF;
    if (forget_ticks() > old_forget) dup_forget_raised(old_forget);
  } else if (a == REG_DUP_TICK) {
    regs.tick = ((regs.tick & ~mask) | (value & mask)) & 0xFFFFFF;
    ticks_rate(now_ps);
  } else {
    for (int n = 0; n < 4; n++) {
      if (a == REG_MCAST_LO(n)) regs.mcast_lo[n] = (regs.mcast_lo[n] & ~mask) | (value & mask);
      if (a == REG_MCAST_HI(n)) regs.mcast_hi[n] = (regs.mcast_hi[n] & ~mask) | (value & mask);
    }
  }

  for (int i = 0; i < PTP_REGS; i++)
    if (a == ptp_regs[i].addr) ptp_values[i] = merge(ptp_values[i], value, mask, ptp_regs[i].mask);

  regs.own_mac = ((uint64_t)(regs.mac_hi & 0xFFFF) << 32) | regs.mac_lo;
  for (int n = 0; n < 4; n++) {
    regs.mcast[n] = ((uint64_t)(regs.mcast_hi[n] & 0xFFFF) << 32) | regs.mcast_lo[n];
    regs.mcast_valid[n] = (int)(regs.mcast_hi[n] >> 31);
  }
  bnt_model_ptp_reg_write(a, raw, mask);
  bnt_model_sup_reg_write(a, raw, mask, now_ps);
}

void bnt_model_link(int port, int up) {
  if (port >= 0 && port < 2) link_up[port] = up;
}

void bnt_model_tx_reset(int port, int in_reset) {
  if (port < 0 || port >= 2) return;
  if (in_reset && !tx_reset[port]) bnt_model_ptp_tx_reset(port);
  tx_reset[port] = in_reset;
}

void bnt_model_byte_clear(void) { staged_len = 0; }

void bnt_model_byte_push(int value) {
  if (staged_len < MAX_BYTES) staged[staged_len++] = (uint8_t)value;
}

int bnt_model_ingress(int port, int status, long long time_ps, int flags) {
  ingress_t in;
  uint8_t bytes[MAX_BYTES];
  memcpy(bytes, staged, (size_t)staged_len);
  in.port = port;
  in.status = status;
  in.flags = flags;
  in.time_ps = time_ps;
  in.bytes = bytes;
  now_ps = time_ps;
  sup_sync(time_ps);
  parse_frame(bytes, staged_len, &in.parse);
  request_window(port, staged_len, time_ps);

  if (!regs.port_en[port]) return 0;

  // Receive counters, the first that applies
  int len = staged_len;
  int runt = port == BNT_MODEL_PORT_C ? len < MIN_FRAME : len + 4 < 64;
  int oversize = port == BNT_MODEL_PORT_C ? len > C_MAX_LEN : len + 4 > WIRE_MAX;
  int counter = CNT_RX_GOOD;
  if (status & BNT_MODEL_ST_TRUNC) counter = CNT_RX_TRUNC;
  else if (oversize) counter = CNT_RX_OVERSIZE;
  else if (runt) counter = CNT_RX_RUNT;
  else if (status & BNT_MODEL_ST_ALIGN) counter = CNT_RX_ALIGN_ERR;
  else if (status & BNT_MODEL_ST_RXER) counter = CNT_RX_ERR;
  else if (status & BNT_MODEL_ST_FCS) counter = CNT_RX_FCS_ERR;
  port_cnt[port][counter]++;
  in.good = counter == CNT_RX_GOOD;
  in.runt = runt;
  if (!in.good) lre_cnt[port][LRE_ERRORS]++;

  frame_serial++;
  frame_stored_len = staged_len;

  // The node table takes the frame whatever later becomes of it
  int prp = 0;
  int takes = node_table_takes(&in, regs.mode, &prp);
  int either = 0;
  if (flags & BNT_MODEL_FL_MODE_UNSURE) {
    // Taken under one of the two modes only, or with another node type: learned as a node the
    // table may or may not hold
    int prp_before = 0;
    int takes_before = node_table_takes(&in, prev_mode, &prp_before);
    if (takes != takes_before || prp != prp_before) {
      either = 1;
      if (!takes) prp = prp_before;
      takes = 1;
    }
  }
  if (takes) node_table_learn(&in, prp, either);

  // Follow_Ups are consumed and two-step Syncs wait for theirs
  if (bnt_model_ptp_ingress(port, bytes, staged_len, in.good, time_ps, flags)) {
    retry_pending();
    return 0;
  }

  maybe_bad_flag = (flags & BNT_MODEL_FL_MAYBE_BAD) != 0;
  link_unsure_flag = (flags & BNT_MODEL_FL_LINK_UNSURE) != 0;
  if (flags & BNT_MODEL_FL_MODE_UNSURE) {
    // Decided near a mode write: dropped whole, or handled under either mode, so every copy of
    // both outcomes is optional and the counters are not pinned.
    glb_dont_care[GLB_MODE_DROP] = 1;
    glb_dont_care[GLB_DUP_FWD_DISCARD] = 1;
    glb_dont_care[GLB_DUP_DELIV_DISCARD] = 1;
    glb_dont_care[GLB_UNTAGGED_RX] = 1;
    for (int k = LRE_UNIQUE; k < LRE_COUNTERS; k++) lre_dont_care[port][k] = 1;
    for (int k = CNT_RX_TS_MISMATCH; k < PORT_COUNTERS; k++) port_dont_care[port][k] = 1;
    for (int k = CNT_TX_FRAMES; k < PORT_COUNTERS; k++)
      for (int p = 0; p < BNT_MODEL_PORTS; p++) port_dont_care[p][k] = 1;
    if (port == BNT_MODEL_PORT_C) return 0;
    int mode = regs.mode;
    if (verbose)
      printf("bnt_model: port %d frame of %d bytes near a mode write, modes %d and %d\n", port,
             staged_len, prev_mode, mode);
    // Each outcome starts from the same duplicate table
    if (dup_saved == NULL) dup_saved = (dup_entry_t *)calloc(DUP_SLOTS, sizeof(dup_entry_t));
    memcpy(dup_saved, dup_table, sizeof(dup_entry_t) * DUP_SLOTS);
    force_optional = 1;
    regs.mode = prev_mode;
    ring_in(&in);
    memcpy(dup_table, dup_saved, sizeof(dup_entry_t) * DUP_SLOTS);
    regs.mode = mode;
    ring_in(&in);
    force_optional = 0;
    retry_pending();
    return 0;
  }

  // Whether the frame counts a copy is open when it may be dropped at admission (a lossy frame
  // that meets a full buffer), when it may be cut by a reset and so not good, and when its only
  // copy may find its egress down, so that it asks for no bit. It is open as well while a port is
  // held, because a copy refused there is known only after the frame's duplicate test.
  lre_port = port;
  lre_entry = NULL;
  lre_open = ((flags & BNT_MODEL_FL_LOSSY) != 0 && buffer_may_refuse()) ||
             (flags & (BNT_MODEL_FL_LINK_UNSURE | BNT_MODEL_FL_MAYBE_BAD)) != 0 ||
             stopped[BNT_MODEL_PORT_A] || stopped[BNT_MODEL_PORT_B] || stopped[BNT_MODEL_PORT_C];
  if (port == BNT_MODEL_PORT_C) {
    interlink_lsdu_check(&in);
    if (in.good) interlink_in(&in);
  } else {
    ring_in(&in);
  }
  lre_port = -1;
  lre_open = 0;
  lre_entry = NULL;
  refused_sweep();
  retry_pending();
  return 0;
}

// A Follow_Up that a transmit reset dropped took an own number that never shows on a ring port.
// While such numbers may be missing, an injection whose number lies above its prediction by no
// more than that settles the numbers it skipped as taken by the dropped Follow_Ups.
#define GAP_MAX 16

static int own_gap_matches(expect_t *item, int port, int bad, int in_port, int cls) {
  int open = bnt_model_ptp_fu_open();
  if (item->own_at < 0 || open <= 0 || staged_len < item->own_at + 2) return 0;
  unsigned seen = own_unwrap((unsigned)(staged[item->own_at] << 8) | staged[item->own_at + 1]);
  unsigned lost[GAP_MAX];
  int count = 0;
  while (count < open && count < GAP_MAX) {
    unsigned number = own_number(item->own_rank);
    if ((int)(seen - number) <= 0) break;
    if (!local_insert(number)) break;
    lost[count++] = number;
  }
  if (count > 0 && frame_matches(item, port, staged_len, bad, in_port, cls)) {
    if (verbose)
      printf("bnt_model: own sequence numbers %u to %u were taken by dropped Follow_Ups\n",
             lost[0] & 0xFFFF, lost[count - 1] & 0xFFFF);
    bnt_model_ptp_fu_lost(count);
    return 1;
  }
  while (count > 0) local_erase(lost[--count]);
  own_refresh(item);
  return 0;
}

// Matches the staged frame against the entries each queue offers: its head, and behind optional
// heads the next entry as well. Returns 1 on a match. The gap pass allows for own numbers lost
// to a transmit reset.
static int try_match_pass(int port, int bad, int in_port, int cls, int gap) {
  expect_list_t *list = &expects[port];
  int blocked[QUEUES];
  memset(blocked, 0, sizeof blocked);
  for (int i = 0; i < list->count; i++) {
    expect_t *item = &list->items[i];
    int queue = item->queue & (QUEUES - 1);
    if (blocked[queue]) continue;
    if (gap ? own_gap_matches(item, port, bad, in_port, cls)
            : frame_matches(item, port, staged_len, bad, in_port, cls)) {
      // Earlier optional entries of this queue were skipped: they were dropped.
      for (int j = i - 1; j >= 0; j--) {
        if ((list->items[j].queue & (QUEUES - 1)) != queue) continue;
        if (list->items[j].lossy) lossy_dropped[port]++;
        if (verbose)
          printf("bnt_model: port %d skips entry %u of %d bytes\n", port, list->items[j].id,
                 list->items[j].len);
        expect_settle(&list->items[j], 0);
        expect_remove(port, j);
        i--;
      }
      if (verbose)
        printf("bnt_model: port %d matches entry %u of %d bytes\n", port, list->items[i].id,
               list->items[i].len);
      own_left(&list->items[i]);
      cut_clear_seen(port, &list->items[i], bad);
      expect_settle(&list->items[i], 1);
      expect_remove(port, i);
      return 1;
    }
    if (!item->optional && !item->lossy) blocked[queue] = 1;
  }
  return 0;
}

static int try_match(int port, int bad, int in_port, int cls) {
  return try_match_pass(port, bad, in_port, cls, 0) || try_match_pass(port, bad, in_port, cls, 1);
}

static void describe_mismatch(int port, int len, int bad, int in_port, int cls) {
  expect_list_t *list = &expects[port];
  char heads[4096];
  int used = 0;
  int seen_queue[QUEUES];
  memset(seen_queue, 0, sizeof seen_queue);
  heads[0] = 0;
  for (int i = 0; i < list->count && used < 3800; i++) {
    expect_t *item = &list->items[i];
    int queue = item->queue & (QUEUES - 1);
    if (seen_queue[queue]) continue;
    seen_queue[queue] = 1;
    int first = -1;
    own_refresh(item);
    for (int k = 0; k < len && k < item->len; k++)
      if (staged[k] != item->bytes[k]) {
        first = k;
        break;
      }
    used += snprintf(heads + used, sizeof heads - (size_t)used,
                     " [queue %d len %d bad %d in %d cls %d first diff %d]", queue, item->len,
                     item->bad, item->in_port, item->cls, first);
  }
  say("port %d: unexpected frame len %d bad %d in_port %d cls %d; queue heads:%s", port, len,
      bad, in_port, cls, list->count ? heads : " none");
}

// A head whose bytes match but whose bad flag does not is consumed with the error, so that one
// wrong frame does not block its queue for every later one.
static int consume_flag_mismatch(int port, int bad) {
  expect_list_t *list = &expects[port];
  int seen_queue[QUEUES];
  memset(seen_queue, 0, sizeof seen_queue);
  for (int i = 0; i < list->count; i++) {
    expect_t *item = &list->items[i];
    int queue = item->queue & (QUEUES - 1);
    if (seen_queue[queue]) continue;
    seen_queue[queue] = 1;
    if (item->bad == bad) continue;
    int len = staged_len < item->len ? staged_len : item->len;
    if (!item->bad && staged_len != item->len) continue;
    if (memcmp(staged, item->bytes, (size_t)len) != 0) continue;
    expect_remove(port, i);
    return 1;
  }
  return 0;
}

// A good frame that matches an entry behind an earlier entry of its queue left out of order:
// both came from one ingress port at one priority. It is reported and consumed. Entries that
// may come from either ring port, and bad copies, which can be short prefixes, are left to the
// pending list instead.
static int order_violation(int port, int in_port, int cls) {
  expect_list_t *list = &expects[port];
  for (int i = 0; i < list->count; i++) {
    expect_t *item = &list->items[i];
    if (item->in_port < 0 || !frame_matches(item, port, staged_len, 0, in_port, cls)) continue;
    int queue = item->queue & (QUEUES - 1);
    for (int j = 0; j < i; j++) {
      const expect_t *ahead = &list->items[j];
      if ((ahead->queue & (QUEUES - 1)) != queue || ahead->optional || ahead->lossy || ahead->in_port < 0)
        continue;
      say("port %d: frame of %d bytes from port %d left ahead of an earlier frame of its queue "
          "%d (%d bytes, entry %u)",
          port, staged_len, item->in_port, queue, ahead->len, ahead->id);
      expect_settle(item, 1);
      expect_remove(port, i);
      return 1;
    }
  }
  return 0;
}

int bnt_model_observe(int port, int bad, int in_port, int cls, long long time_ps) {
  now_ps = time_ps;
  sup_sync(time_ps);
  port_cnt[port][CNT_TX_FRAMES]++;
  if (bad) port_cnt[port][CNT_TX_BAD]++;

  // Own supervision copies still waiting may have been held up by a PTP message
  if (port < 2) {
    parse_t parse;
    parse_frame(staged, staged_len, &parse);
    if (parse.cls == BNT_CLS_PTP_EVENT || parse.cls == BNT_CLS_PTP_GENERAL ||
        parse.cls == BNT_CLS_PDELAY)
      bnt_model_sup_overtaken(port, staged_len);
  }

  int claim = bnt_model_ptp_claim(port, staged, staged_len);
  if (claim) {
    if (port >= 2) return 0;
    int seen = local_number_seen(staged, staged_len, claim == BNT_MODEL_CLAIM_ONE_PORT);
    if (seen > 0) retry_pending();
    return seen < 0;
  }
  int own = bnt_model_sup_claim(port, staged, staged_len, regs.own_mac, time_ps, message,
                                (int)sizeof message);
  if (own != 0) {
    int seen = bad ? 0 : local_number_seen(staged, staged_len, 0);
    if (seen > 0) retry_pending();
    if (bad && own > 0) {
      say("port %d: own supervision frame left bad", port);
      return 1;
    }
    return own < 0;
  }
  if (try_match(port, bad, in_port, cls)) return 0;

  if (consume_flag_mismatch(port, bad)) {
    say("port %d: frame of %d bytes left %s but must leave %s", port, staged_len,
        bad ? "bad" : "good", bad ? "good" : "bad");
    return 1;
  }

  if (!bad && order_violation(port, in_port, cls)) return 1;

  if (pending_count[port] < MAX_PENDING) {
    observed_t *item = &pending[port][pending_count[port]++];
    memcpy(item->bytes, staged, (size_t)staged_len);
    item->len = staged_len;
    item->bad = bad;
    item->in_port = in_port;
    item->cls = cls;
    item->time_ps = time_ps;
    if (verbose) printf("bnt_model: port %d frame of %d bytes held for a later prediction\n", port,
                        staged_len);
    return 0;
  }
  describe_mismatch(port, staged_len, bad, in_port, cls);
  return 1;
}

static void retry_pending(void) {
  uint8_t saved[MAX_BYTES];
  int saved_len = staged_len;
  memcpy(saved, staged, (size_t)staged_len);
  for (int port = 0; port < BNT_MODEL_PORTS; port++) {
    int kept = 0;
    for (int i = 0; i < pending_count[port]; i++) {
      observed_t *item = &pending[port][i];
      memcpy(staged, item->bytes, (size_t)item->len);
      staged_len = item->len;
      if (!try_match(port, item->bad, item->in_port, item->cls)) pending[port][kept++] = *item;
    }
    pending_count[port] = kept;
  }
  memcpy(staged, saved, (size_t)saved_len);
  staged_len = saved_len;
}

// Observations still without a prediction are errors; each call reports and drops the oldest.
int bnt_model_unmatched(int port) {
  if (pending_count[port] == 0) return 0;
  observed_t *item = &pending[port][0];
  memcpy(staged, item->bytes, (size_t)item->len);
  staged_len = item->len;
  describe_mismatch(port, item->len, item->bad, item->in_port, item->cls);
  size_t used = strlen(message);
  snprintf(message + used, sizeof message - used, " (seen at %lld ps)", item->time_ps);
  memmove(&pending[port][0], &pending[port][1], sizeof(observed_t) * (size_t)(pending_count[port] - 1));
  pending_count[port]--;
  return 1;
}

// Lists the predictions still waiting on one port
void bnt_model_dump(int port) {
  expect_list_t *list = &expects[port];
  for (int i = 0; i < list->count; i++) {
    expect_t *item = &list->items[i];
    parse_t parse;
    parse_frame(item->bytes, item->len, &parse);
    printf("bnt_model: port %d waits for len %d bad %d queue %d%s%s sa %012llx seq %u id %02x%02x\n",
           port, item->len, item->bad, item->queue, item->optional ? " optional" : "",
           item->lossy ? " lossy" : "", (unsigned long long)parse.sa, parse.hsr_seq,
           item->len > 47 ? item->bytes[46] : 0, item->len > 47 ? item->bytes[47] : 0);
  }
}

const char *bnt_model_message(void) { return message; }

int bnt_model_outstanding(int port) {
  int count = 0;
  for (int i = 0; i < expects[port].count; i++)
    if (!expects[port].items[i].optional && !expects[port].items[i].lossy) count++;
  return count;
}

int bnt_model_drop_optional(int port) {
  expect_list_t *list = &expects[port];
  int kept = 0;
  for (int i = 0; i < list->count; i++) {
    expect_t *item = &list->items[i];
    if (item->optional || item->lossy) {
      if (item->lossy) lossy_dropped[port]++;
      expect_settle(item, 0);
      continue;
    }
    list->items[kept++] = *item;
  }
  list->count = kept;
  return kept;
}

int bnt_model_lossy_dropped(int port) { return lossy_dropped[port]; }

/* LRE COUNTERS AT A READ */
// Entries that the scrubber has surely visited since they expired count as gone. Entries that
// may have expired count as slack of each counter they may reach.
static uint32_t lre_gone_slack[BNT_MODEL_PORTS][LRE_COUNTERS];

static void lre_settle(void) {
  long long saved_lo = req_lo_ps;
  long long saved_hi = req_hi_ps;
  uint32_t saved_slack[BNT_MODEL_PORTS][LRE_COUNTERS];
  req_lo_ps = req_hi_ps = now_ps;
  memset(lre_gone_slack, 0, sizeof lre_gone_slack);
  double now_tick = tick_at(now_ps);
  for (int i = 0; i < DUP_SLOTS; i++) {
    dup_entry_t *entry = &dup_table[i];
    if (!entry->used || !entry->in_table) continue;
    if (now_tick - tick_at(entry->alloc_hi_ps) >= forget_ticks() + SCRUB_TICKS + 1.0) {
      table_leave(entry, 1);
      continue;
    }
    if (dup_age(entry) == AGE_LIVE) continue;
    memcpy(saved_slack, lre_slack, sizeof saved_slack);
    memset(lre_slack, 0, sizeof lre_slack);
    lre_leave(entry, 0);
    for (int port = 0; port < BNT_MODEL_PORTS; port++)
      for (int k = 0; k < LRE_COUNTERS; k++) lre_gone_slack[port][k] += lre_slack[port][k];
    memcpy(lre_slack, saved_slack, sizeof saved_slack);
  }
  req_lo_ps = saved_lo;
  req_hi_ps = saved_hi;
}

// Entries whose copies have not counted yet, and the MODE value that flushes them unchanged
int bnt_model_lre_held(void) {
  int held = 0;
  for (int i = 0; i < DUP_SLOTS; i++) {
    const dup_entry_t *entry = &dup_table[i];
    if (!entry->used || !entry->in_table) continue;
    for (int port = 0; port < BNT_MODEL_PORTS; port++)
      if (entry->copies[port] + entry->extra[port] != 0) {
        held++;
        break;
      }
  }
  return held;
}

int bnt_model_mode_value(void) { return regs.mode | (regs.net_id << 4) | (regs.lan_b << 8); }

uint32_t bnt_model_counter(int addr) {
  for (int port = 0; port < BNT_MODEL_PORTS; port++)
    for (int k = 0; k < PORT_COUNTERS; k++)
      if ((unsigned)addr == REG_PORT_CNT(port, k)) {
        if (port_dont_care[port][k]) return BNT_MODEL_DONT_CARE;
        if (k == CNT_TX_TAIL_DROP) return (uint32_t)lossy_dropped[port];
        return port_cnt[port][k];
      }
  for (int k = 0; k < GLOBAL_COUNTERS; k++)
    if ((unsigned)addr == REG_GLOBAL_CNT(k))
      return glb_dont_care[k] ? BNT_MODEL_DONT_CARE : glb_cnt[k];
  for (int port = 0; port < BNT_MODEL_PORTS; port++)
    for (int k = 0; k < LRE_COUNTERS; k++)
      if ((unsigned)addr == REG_LRE_CNT(port, k)) {
        if (k != LRE_ERRORS) lre_settle();
        int unknown = lre_dont_care[port][k];
        if (k == LRE_ERRORS)
          for (int c = CNT_RX_FCS_ERR; c <= CNT_RX_TRUNC; c++) unknown |= port_dont_care[port][c];
        return unknown ? BNT_MODEL_DONT_CARE : lre_cnt[port][k];
      }
  if ((unsigned)addr == REG_PROXY_COUNT) return (uint32_t)proxy_count;
  uint32_t value;
  uint32_t extra;
  if (bnt_model_sup_counter((unsigned)addr, &value, &extra)) return value;
  return BNT_MODEL_DONT_CARE;
}

// How far above bnt_model_counter a counter may read, for outcomes the model cannot pin
uint32_t bnt_model_counter_slack(int addr) {
  for (int port = 0; port < BNT_MODEL_PORTS; port++)
    for (int k = 0; k < LRE_COUNTERS; k++)
      if ((unsigned)addr == REG_LRE_CNT(port, k)) {
        if (k != LRE_ERRORS) lre_settle();
        return lre_slack[port][k] + lre_gone_slack[port][k];
      }
  uint32_t value;
  uint32_t extra;
  if (bnt_model_sup_counter((unsigned)addr, &value, &extra)) return extra;
  return 0;
}

void bnt_model_dont_care(int addr) {
  for (int port = 0; port < BNT_MODEL_PORTS; port++)
    for (int k = 0; k < PORT_COUNTERS; k++)
      if ((unsigned)addr == REG_PORT_CNT(port, k)) port_dont_care[port][k] = 1;
  for (int k = 0; k < GLOBAL_COUNTERS; k++)
    if ((unsigned)addr == REG_GLOBAL_CNT(k)) glb_dont_care[k] = 1;
  for (int port = 0; port < BNT_MODEL_PORTS; port++)
    for (int k = 0; k < LRE_COUNTERS; k++)
      if ((unsigned)addr == REG_LRE_CNT(port, k)) lre_dont_care[port][k] = 1;
}

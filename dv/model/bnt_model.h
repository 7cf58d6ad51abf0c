#ifndef BNT_MODEL_H
#define BNT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Port numbers, as bnt_pkg::port_e
#define BNT_MODEL_PORT_A 0
#define BNT_MODEL_PORT_B 1
#define BNT_MODEL_PORT_C 2
#define BNT_MODEL_PORTS 3

// Receive status given with an ingress frame; runt and oversize follow from the length
#define BNT_MODEL_ST_FCS 0x01
#define BNT_MODEL_ST_RXER 0x02
#define BNT_MODEL_ST_ALIGN 0x04
#define BNT_MODEL_ST_TRUNC 0x08

// Ingress flags: what the testbench cannot pin down for this frame
#define BNT_MODEL_FL_CUT_UNKNOWN 0x01   // egress may be busy: a bad cut-through copy is optional
#define BNT_MODEL_FL_LOSSY 0x02         // copies may be tail dropped
#define BNT_MODEL_FL_MODE_UNSURE 0x04   // header decided near a mode write
#define BNT_MODEL_FL_ANY_INPORT 0x10    // duplicate twins close together: either copy may win
#define BNT_MODEL_FL_MAYBE_BAD 0x20     // a reset may cut the frame: a bad prefix also matches
#define BNT_MODEL_FL_LINK_UNSURE 0x40   // a ring link may change near the decision: ring copies optional
#define BNT_MODEL_FL_UNDERRUN 0x80      // the writer stalls: a cut-through copy may underrun
#define BNT_MODEL_FL_PORT_DISABLE 0x100 // a disable may end the cut-through copy: TX_BAD, bit cleared

// Counter returned when the model cannot predict it
#define BNT_MODEL_DONT_CARE 0xFFFFFFFFu

// Frame classes, as bnt_pkg::frame_class_e
enum bnt_model_class {
  BNT_CLS_PLAIN = 0,
  BNT_CLS_SUPERVISION = 1,
  BNT_CLS_LINK_LOCAL = 2,
  BNT_CLS_PTP_EVENT = 3,
  BNT_CLS_PTP_GENERAL = 4,
  BNT_CLS_PDELAY = 5,
  BNT_CLS_RUNT = 6
};

// DPI-C entry points
void bnt_model_init(int verbose);
void bnt_model_time(long long time_ps);
void bnt_model_core_reset(void);
void bnt_model_flush_expect(void);
void bnt_model_reg_write(int addr, int data, int strb);
void bnt_model_link(int port, int up);
void bnt_model_tx_reset(int port, int in_reset);
void bnt_model_byte_clear(void);
void bnt_model_byte_push(int value);
int bnt_model_ingress(int port, int status, long long time_ps, int flags);
int bnt_model_observe(int port, int bad, int in_port, int cls, long long time_ps);
const char *bnt_model_message(void);
int bnt_model_outstanding(int port);
int bnt_model_lossy_dropped(int port);
int bnt_model_drop_optional(int port);
uint32_t bnt_model_counter(int addr);
uint32_t bnt_model_counter_slack(int addr);
void bnt_model_dont_care(int addr);
int bnt_model_unmatched(int port);
void bnt_model_dump(int port);
int bnt_model_lre_held(void);
int bnt_model_mode_value(void);
void bnt_model_stop_egress(int port, int stop);
int bnt_model_undecided(void);
int bnt_model_ctx_limited(int port);

#ifdef __cplusplus
}
#endif

#endif

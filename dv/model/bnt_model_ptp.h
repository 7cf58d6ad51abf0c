#ifndef BNT_MODEL_PTP_H
#define BNT_MODEL_PTP_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Hooks called by the main model
void bnt_model_ptp_reset(void);
void bnt_model_ptp_reg_write(unsigned addr, unsigned value, unsigned mask);
int bnt_model_ptp_ingress(int port, const uint8_t *bytes, int len, int good, long long time_ps,
                          int flags);
int bnt_model_ptp_claim(int port, const uint8_t *bytes, int len);
#define BNT_MODEL_CLAIM_ONE_PORT 2
int bnt_model_ptp_event_offset(const uint8_t *bytes, int len);
unsigned bnt_model_ptp_free_bits(int offset);
int bnt_model_ptp_tx_reset(int port);
int bnt_model_ptp_fu_open(void);
void bnt_model_ptp_fu_lost(int count);
int bnt_model_ptp_two_step(int port);
int bnt_model_ptp_held_frames(void);
int bnt_model_ptp_events_owed(int port);

// Provided by the main model: runs the forwarding rules for a released two-step Sync
void bnt_model_release(int port, const uint8_t *bytes, int len, long long time_ps, int flags);

// DPI-C entry points of the residence checker
void bnt_ptp_byte_clear(void);
void bnt_ptp_byte_push(int value);
void bnt_ptp_now(long long time_ps);
void bnt_ptp_released(int port, long long time_ps);
int bnt_ptp_ingress(int port, long long sfd_ps, long long end_ps, int good, long long tod_sec,
                    int tod_ns, int tod_frac, long long tod_offset_ps);
int bnt_ptp_egress(int port, long long sfd_ps, long long end_ps, int good, int in_port,
                   int in_sec, int in_ns);
const char *bnt_ptp_message(void);
int bnt_ptp_pending(int port);
int bnt_ptp_missing(void);
long long bnt_ptp_stat(int kind, int in_port, int out_port);
long long bnt_ptp_counter_slack(int k);
long long bnt_ptp_link_delay(int port);
int bnt_ptp_link_delay_valid(int port);
long long bnt_ptp_counter(int k);
void bnt_ptp_reset_stats(void);

// Statistic kinds of bnt_ptp_stat (times in 2^-16 ns)
#define BNT_PTP_STAT_COUNT 0
#define BNT_PTP_STAT_SUM 1
#define BNT_PTP_STAT_MAX_ABS 2
#define BNT_PTP_STAT_TUSER_COUNT 3
#define BNT_PTP_STAT_TUSER_SUM 4
#define BNT_PTP_STAT_TUSER_MAX_ABS 5
#define BNT_PTP_STAT_WINDOW_COUNT 6
#define BNT_PTP_STAT_PDELAY_SAMPLES 7
#define BNT_PTP_STAT_PDELAY_LOST 8
#define BNT_PTP_STAT_FU_COUNT 9
#define BNT_PTP_STAT_CUT_COUNT 10
// m_tuser_t ingress time error of the deliveries from one port (in_port), in ps and ps^2
#define BNT_PTP_STAT_TUSER_PORT_COUNT 11
#define BNT_PTP_STAT_TUSER_PORT_SUM 12
#define BNT_PTP_STAT_TUSER_PORT_SQUARES 13
#define BNT_PTP_STAT_TUSER_PORT_MIN 14
#define BNT_PTP_STAT_TUSER_PORT_MAX 15
// deliveries whose ingress time a step near the SFD left uncompared
#define BNT_PTP_STAT_TUSER_SKIPPED 16

#ifdef __cplusplus
}
#endif

#endif

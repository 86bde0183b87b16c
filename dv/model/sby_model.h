#ifndef SBY_MODEL_H
#define SBY_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* LIMITS */
#define SBY_MAX_CCOL 48
#define SBY_MAX_QROW 192
#define SBY_MAX_REGIONS (SBY_MAX_CCOL * SBY_MAX_QROW)
#define SBY_MAX_EVENTS_PER_STREAM 16

/* DECODER ERRORS */
#define SBY_DEC_OK 0
#define SBY_DEC_ERR_NO_NS (-1)      /* stream start without NS */
#define SBY_DEC_ERR_CCOL (-2)       /* ccol code 49..54, or a second 55 */
#define SBY_DEC_ERR_QROW (-3)       /* qrow above 191 */
#define SBY_DEC_ERR_ORDER (-4)      /* region out of order */
#define SBY_DEC_ERR_HITMAP (-5)     /* hit map code invalid */
#define SBY_DEC_ERR_TAG (-6)        /* internal tag prefix wrong */
#define SBY_DEC_ERR_TRUNCATED (-7)  /* stream ends inside a record */
#define SBY_DEC_ERR_PADDING (-8)    /* non-zero bits after the end */
#define SBY_DEC_ERR_CHIPID (-9)     /* chip ID changes within a stream */
#define SBY_DEC_ERR_STATE (-10)     /* decoder already failed */

/* ENCODER */
void sby_model_enc_stream_begin(int tree, int tot_en, int chipid_en,
                                int chip_id, int hit_limit);
/* ts_en puts each event's timestamp after its tag (FORMAT.TIMESTAMP) */
void sby_model_enc_stream_begin_ts(int tree, int tot_en, int chipid_en,
                                   int chip_id, int hit_limit, int ts_en);
void sby_model_enc_event_begin(int tag);
void sby_model_enc_event_begin_ts(int tag, int ts);
void sby_model_enc_region(int ccol, int qrow, int hitmap, uint64_t tot);
int sby_model_enc_event_end(int truncated);
int sby_model_enc_stream_end(void);
uint64_t sby_model_enc_get_block(int index);
int sby_model_enc_stream_bits(void);
int sby_model_enc_hitmap(int tree, int hitmap, uint32_t *code);
int sby_model_enc_tot(int tot_en, int hitmap, uint64_t tot, uint64_t *field);
int sby_model_enc_errors(void); /* calls out of order or out of range */

/* DECODER */
void sby_model_dec_reset(void);
void sby_model_dec_format(int tree, int tot_en, int chipid_en);
void sby_model_dec_format_ts(int tree, int tot_en, int chipid_en, int ts_en);
/* A format marker sets the format of the next stream and returns its bits
   7:0. Any other block returns -1 and changes nothing. */
int sby_model_dec_marker(uint64_t block);
int sby_model_dec_block(uint64_t block);
void sby_model_dec_flush(void);
int sby_model_dec_num_events(void);
void sby_model_dec_get_event(int ev, int *tag, int *truncated,
                             int *num_regions, int *stream,
                             int *first_in_stream);
void sby_model_dec_get_region(int ev, int r, int *ccol, int *qrow,
                              int *hitmap, uint64_t *tot);
int sby_model_dec_num_streams(void);
void sby_model_dec_get_stream(int s, int *num_events, int *num_blocks,
                              int *payload_bits);
int sby_model_dec_get_event_ts(int ev); /* -1 without timestamps */
int sby_model_dec_stream_ts_en(int s);
int sby_model_dec_stream_chip_id(int s);
int sby_model_dec_stream_error(int s); /* stream closed by an error */
int sby_model_dec_errors(void);
int sby_model_dec_last_error(void);

/* Regions parsed so far in stream order, those of an unfinished event too.
   ev is the number the event has or will have. */
int sby_model_dec_num_parsed(void);
void sby_model_dec_get_parsed(int index, int *ev, int *ccol, int *qrow,
                              int *hitmap, uint64_t *tot);

/* LINK TEST PATTERNS */
#define SBY_LINK_OFF 0
#define SBY_LINK_PRBS7 1
#define SBY_LINK_PRBS15 2
#define SBY_LINK_PRBS23 3
#define SBY_LINK_PRBS31 4
#define SBY_LINK_CLOCK 5
#define SBY_LINK_FIXED 6
#define SBY_LINK_COUNTER 7
#define SBY_LINK_SYNC_SLOTS 8 /* self-synchronizing checkers */

int sby_model_link_taps(int code, int *n, int *m); /* 0 unless a PRBS */
uint64_t sby_model_link_block(int code, int word, uint64_t index);
uint64_t sby_model_link_start_block(int code, int word);
int sby_model_link_start_decode(uint64_t block, int *code, int *word);
void sby_model_link_sync_reset(int slot, int code);
int sby_model_link_sync_block(int slot, uint64_t block, uint64_t *errors);

/* TOT HISTOGRAM */
#define SBY_HIST_ROWS 256
#define SBY_HIST_BINS 16
#define SBY_HIST_COUNTERS (SBY_HIST_ROWS * SBY_HIST_BINS)
#define SBY_HIST_CNT_MAX 4095
#define SBY_HIST_REGIONS_MAX 0xffff
#define SBY_HIST_FIRST_MAX (SBY_MAX_REGIONS - SBY_HIST_ROWS) /* 8960 */

/* Counters, HIST_REGIONS and SATURATED to zero, as the walk of a clear */
void sby_model_hist_clear(void);
/* As after reset: cleared, window at 0 */
void sby_model_hist_reset(void);
/* HIST_FIRST write, returns the value stored (above 8960 stores 8960) */
int sby_model_hist_set_first(int first);
int sby_model_hist_first(void);
/* (ccol - 1) x 192 + qrow, -1 off the matrix */
int sby_model_hist_region_number(int ccol, int qrow);
/* One region handed on with ENABLE set. Returns its row, or -1 when it
   lies outside the window and is not counted. */
int sby_model_hist_count(int ccol, int qrow, int hitmap, uint64_t tot);
/* Counter of sel = row x 16 + bin (HIST_ADDR), -1 for a sel out of range */
int sby_model_hist_counter(int sel);
int sby_model_hist_regions(void);
/* HIST_REGIONS written, any value clears it */
void sby_model_hist_write_regions(void);
int sby_model_hist_saturated(void);

/* SELF-TRIGGERED MODE */
#define SBY_REG_SELF_TRIG 0x20
#define SBY_REG_SELF_TRIG_DELAY 0x21
#define SBY_REG_SELF_TRIG_DEAD 0x22
#define SBY_REG_TIMESTAMP 0x23
#define SBY_ST_ENABLE 0x0001
#define SBY_ST_GROUPS_MASK 0xff00
#define SBY_ST_DELAY_MIN 4
#define SBY_ST_DELAY_MAX 1023
#define SBY_ST_DEAD_MIN 2
#define SBY_ST_DEAD_MAX 255

/* candidate states */
#define SBY_ST_PENDING 0
#define SBY_ST_DUE 1
#define SBY_ST_DROPPED 2

void sby_model_st_init(void);
/* One clock cycle with the inputs and voted register values seen in it.
   st_written marks cycle W of a SELF_TRIG, SELF_TRIG_DELAY or SELF_TRIG_DEAD
   write, ts_load cycle W of a TIMESTAMP write (the counter holds ts_value).
   A gap in cycle numbers is filled with idle cycles under the last settings.
   Returns the candidate due in this cycle (decided, strobe next cycle), or
   -1. */
int sby_model_st_step(long long cycle, int rst_n, uint64_t hit_or, int enable,
                      int groups, int delay, int dead, int st_written,
                      int ts_load, int ts_value);
int sby_model_st_num_candidates(void);
/* Returns the state, tag and ts are -1 until the candidate falls due */
int sby_model_st_get_candidate(int index, long long *pulse, long long *strobe,
                               int *tag, int *ts);
int sby_model_st_find(int tag, int ts, int from);
/* Counter value in a cycle already stepped, -1 otherwise */
int sby_model_st_timestamp(long long cycle);
/* Timestamp of a trigger decided in cycle: count + 1 - delay */
int sby_model_st_event_ts(long long cycle, int delay);
/* Value stored by a write, -1 for an address outside the mode */
int sby_model_st_stored(int addr, int data);
int sby_model_st_errors(void);

/* AGGREGATION INPUT */
#define SBY_NUM_AGG 3
#define SBY_NB_MAX 3
#define SBY_RX_CHIPS (1 + SBY_NUM_AGG) /* ours, then one per input */

/* block classes of the input filter */
#define SBY_AGG_IDLE 0    /* dropped, never counted */
#define SBY_AGG_DATA 1    /* forwarded unchanged */
#define SBY_AGG_CONTROL 2 /* read-back or marker, forwarded with a new type */
#define SBY_AGG_TEST 3    /* neighbor link test start */
#define SBY_AGG_ERROR 4   /* other control type, AGG_ERRORS */

/* fate of a sent block or stream in a check */
#define SBY_AGG_IGNORED 0
#define SBY_AGG_FORWARDED 1
#define SBY_AGG_DROPPED 2
#define SBY_AGG_COUNTED_ERROR 3
/* streams only */
#define SBY_AGG_STREAM_OUTSIDE 0
#define SBY_AGG_STREAM_DELIVERED 1
#define SBY_AGG_STREAM_CUT 2
#define SBY_AGG_STREAM_DROPPED 3
#define SBY_AGG_STREAM_FORMAT_LOST 4 /* decoded in a format it does not have */
#define SBY_AGG_STREAM_IN_FLIGHT 5   /* the log ends inside it */

/* receiver errors */
#define SBY_RX_ERR_TYPE (-20)    /* control type of no source */
#define SBY_RX_ERR_CUT (-21)     /* cut block with stray bits */
#define SBY_RX_ERR_NO_OPEN (-22) /* cut with no open stream of the chip */
#define SBY_RX_ERR_UNFILED (-23) /* data block of no known chip */

/* Type byte of a read-back (2) or marker (3) forwarded by input */
int sby_model_agg_type(int input, int type);
uint64_t sby_model_agg_cut_block(int input);
int sby_model_agg_filter(int input, int ctrl, uint64_t block, uint64_t *out);

typedef struct {
  int forwarded;  /* neighbor blocks seen, cuts excluded */
  int missing;    /* forwardable blocks not seen */
  int uncertain;  /* may be counted as dropped or not taken at all */
  int errors;     /* blocks of other control types */
  int cuts;       /* cut blocks seen */
  int mismatches; /* 0 when the seen blocks follow the rules */
  char message[256];
} sby_agg_result_t;

/* Walks the sent blocks of one neighbor (with the cycle each was on the
   port) through the filter and the data states, against the blocks of input
   seen in the dealt sequence. Period k runs from the first cycle in which
   the enable bit reads set to the first in which it reads clear (-1 while
   set). fate (one per sent block) may be NULL. Returns the mismatches. */
int sby_model_agg_check_blocks(int input, const uint64_t *sent,
                               const int *sent_ctrl, const long long *cycle,
                               int num_sent, const uint64_t *seen,
                               const int *seen_ctrl, int num_seen,
                               const long long *set_cycle,
                               const long long *clear_cycle, int num_periods,
                               int *fate, sby_agg_result_t *result);

/* NEIGHBOR CHIPS */
/* format is a marker byte, chip-ID enable forced on, lane code one lane */
void sby_model_nb_init(int n, uint64_t seed, int chip_id, int format);
void sby_model_nb_workload(int n, double occupancy, int events_per_stream,
                           int hit_limit, double trigger_rate);
void sby_model_nb_cluster_sizes_clear(int n);
void sby_model_nb_cluster_size_add(int n, int size);
void sby_model_nb_traffic(int n, double gap_rate, double readback_rate,
                          double format_rate, double test_rate);
void sby_model_nb_trigger(int n);
void sby_model_nb_set_format(int n, int format);
void sby_model_nb_readback(int n, int addr, int data);
void sby_model_nb_link_test(int n, int code, int word, int length);
/* One cycle of the neighbor's lane. Returns valid. */
int sby_model_nb_cycle(int n, long long cycle, uint64_t *data, int *ctrl);
/* The next block with no gap, four cycles on. Returns ctrl. */
int sby_model_nb_next_block(int n, uint64_t *data);
int sby_model_nb_num_sent(int n);
int sby_model_nb_get_sent(int n, int index, uint64_t *data, long long *cycle);
int sby_model_nb_sent_index(int n, long long cycle);
int sby_model_nb_num_idle(int n);
int sby_model_nb_format(int n);
int sby_model_nb_refused(int n);
int sby_model_nb_num_streams(int n);
int sby_model_nb_stream_format(int n, int s);
int sby_model_nb_num_events(int n);
void sby_model_nb_get_event(int n, int ev, int *tag, int *ts, int *truncated,
                            int *num_regions, int *stream);
void sby_model_nb_get_region(int n, int ev, int r, int *ccol, int *qrow,
                             int *hitmap, uint64_t *tot);

/* Checks neighbor n against the blocks the receiver filed under input.
   set_cycle < 0 takes the periods given by sby_model_agg_period_add. */
void sby_model_agg_period_add(long long set_cycle, long long clear_cycle);
int sby_model_agg_check(int n, int input, long long set_cycle,
                        long long clear_cycle, sby_agg_result_t *result);
/* After a check of n: decoded streams of input against n's delivered ones */
int sby_model_agg_compare_events(int n, int input, int *streams, int *events);
int sby_model_agg_stream_fate(int n, int s);
const char *sby_model_agg_message(void);

/* RECEIVER */
void sby_model_rx_reset(void);
void sby_model_rx_format(int chip, int format);
/* One block of the dealt sequence, or one of our format markers */
int sby_model_rx_block(int ctrl, uint64_t block);
void sby_model_rx_flush(void);
int sby_model_rx_num_events(int chip);
void sby_model_rx_get_event(int chip, int ev, int *tag, int *truncated,
                            int *num_regions, int *stream,
                            int *first_in_stream);
int sby_model_rx_get_event_ts(int chip, int ev);
void sby_model_rx_get_region(int chip, int ev, int r, int *ccol, int *qrow,
                             int *hitmap, uint64_t *tot);
int sby_model_rx_num_streams(int chip);
int sby_model_rx_stream_chip_id(int chip, int s);
int sby_model_rx_stream_error(int chip, int s);
int sby_model_rx_dec_errors(int chip);
int sby_model_rx_num_seen(int input);
int sby_model_rx_get_seen(int input, int index, uint64_t *block);
int sby_model_rx_num_cuts(int input);
int sby_model_rx_unfiled(void);
int sby_model_rx_errors(void);
const char *sby_model_rx_message(void);

/* DPI-C */
#ifdef SBY_MODEL_DPI
#include "svdpi.h"
void sby_enc_stream_begin(int tree, int tot_en, int chipid_en, int chip_id,
                          int hit_limit);
void sby_enc_event_begin(int tag);
void sby_enc_region(int ccol, int qrow, int hitmap, const svBitVecVal *tot);
int sby_enc_event_end(int truncated);
int sby_enc_stream_end(void);
void sby_enc_stream_begin_ts(int tree, int tot_en, int chipid_en, int chip_id,
                             int hit_limit, int ts_en);
void sby_enc_event_begin_ts(int tag, int ts);
void sby_enc_get_block(int index, svBitVecVal *block);
int sby_enc_stream_bits(void);
int sby_enc_hitmap(int tree, int hitmap, svBitVecVal *code);
int sby_enc_tot(int tot_en, int hitmap, const svBitVecVal *tot,
                svBitVecVal *field);
void sby_dec_reset(void);
void sby_dec_format(int tree, int tot_en, int chipid_en);
void sby_dec_format_ts(int tree, int tot_en, int chipid_en, int ts_en);
int sby_dec_marker(const svBitVecVal *block);
int sby_dec_get_event_ts(int ev);
int sby_dec_stream_ts_en(int s);
int sby_dec_block(const svBitVecVal *block);
void sby_dec_flush(void);
int sby_dec_num_events(void);
void sby_dec_get_event(int ev, int *tag, int *truncated, int *num_regions,
                       int *stream, int *first_in_stream);
void sby_dec_get_region(int ev, int r, int *ccol, int *qrow, int *hitmap,
                        svBitVecVal *tot);
int sby_dec_num_streams(void);
void sby_dec_get_stream(int s, int *num_events, int *num_blocks,
                        int *payload_bits);
int sby_enc_errors(void);
int sby_dec_errors(void);
int sby_dec_last_error(void);
int sby_dec_stream_chip_id(int s);
int sby_dec_num_parsed(void);
void sby_dec_get_parsed(int index, int *ev, int *ccol, int *qrow, int *hitmap,
                        svBitVecVal *tot);
void sby_hist_clear(void);
void sby_hist_reset(void);
int sby_hist_set_first(int first);
int sby_hist_count(int ccol, int qrow, int hitmap, const svBitVecVal *tot);
int sby_hist_counter(int sel);
int sby_hist_regions(void);
void sby_hist_write_regions(void);
int sby_hist_saturated(void);
void sby_link_block(int code, int word, long long index, svBitVecVal *block);
void sby_link_start_block(int code, int word, svBitVecVal *block);
int sby_link_start_decode(const svBitVecVal *block, int *code, int *word);
void sby_link_sync_reset(int slot, int code);
int sby_link_sync_block(int slot, const svBitVecVal *block,
                        svBitVecVal *errors);
void sby_st_init(void);
int sby_st_step(long long cycle, int rst_n, long long hit_or, int enable,
                int groups, int delay, int dead, int st_written, int ts_load,
                int ts_value);
int sby_st_num_candidates(void);
int sby_st_get_candidate(int index, long long *pulse, long long *strobe,
                         int *tag, int *ts);
int sby_st_find(int tag, int ts, int from);
int sby_st_timestamp(long long cycle);
int sby_st_event_ts(long long cycle, int delay);
int sby_st_stored(int addr, int data);
int sby_st_errors(void);
void sby_nb_init(int n, int seed, int chip_id, int format);
void sby_nb_workload(int n, double occupancy, int events_per_stream,
                     int hit_limit, double trigger_rate);
void sby_nb_cluster_sizes_clear(int n);
void sby_nb_cluster_size_add(int n, int size);
void sby_nb_traffic(int n, double gap_rate, double readback_rate,
                    double format_rate, double test_rate);
void sby_nb_trigger(int n);
void sby_nb_set_format(int n, int format);
void sby_nb_readback(int n, int addr, int data);
void sby_nb_link_test(int n, int code, int word, int length);
void sby_nb_cycle(int n, long long cycle, int *valid, svBitVecVal *data,
                  int *ctrl);
int sby_nb_next_block(int n, svBitVecVal *data);
int sby_nb_num_sent(int n);
int sby_nb_get_sent(int n, int index, svBitVecVal *data, long long *cycle);
int sby_nb_sent_index(int n, long long cycle);
int sby_nb_num_idle(int n);
int sby_nb_format(int n);
int sby_nb_refused(int n);
int sby_nb_num_streams(int n);
int sby_nb_num_events(int n);
void sby_nb_get_event(int n, int ev, int *tag, int *ts, int *truncated,
                      int *num_regions, int *stream);
void sby_nb_get_region(int n, int ev, int r, int *ccol, int *qrow, int *hitmap,
                       svBitVecVal *tot);
int sby_agg_filter(int input, int ctrl, const svBitVecVal *block,
                   svBitVecVal *out);
void sby_agg_period_add(long long set_cycle, long long clear_cycle);
int sby_agg_check(int n, int input, long long set_cycle, long long clear_cycle,
                  int *forwarded, int *missing, int *uncertain, int *errors,
                  int *cuts);
int sby_agg_compare_events(int n, int input, int *streams, int *events);
int sby_agg_stream_fate(int n, int s);
const char *sby_agg_message(void);
void sby_rx_reset(void);
void sby_rx_format(int chip, int format);
int sby_rx_block(int ctrl, const svBitVecVal *block);
void sby_rx_flush(void);
int sby_rx_num_events(int chip);
void sby_rx_get_event(int chip, int ev, int *tag, int *truncated,
                      int *num_regions, int *stream, int *first_in_stream);
int sby_rx_get_event_ts(int chip, int ev);
void sby_rx_get_region(int chip, int ev, int r, int *ccol, int *qrow,
                       int *hitmap, svBitVecVal *tot);
int sby_rx_num_streams(int chip);
int sby_rx_stream_chip_id(int chip, int s);
int sby_rx_dec_errors(int chip);
int sby_rx_num_seen(int input);
int sby_rx_get_seen(int input, int index, svBitVecVal *block);
int sby_rx_num_cuts(int input);
int sby_rx_unfiled(void);
int sby_rx_errors(void);
const char *sby_rx_message(void);
#endif

#ifdef __cplusplus
}
#endif

#endif

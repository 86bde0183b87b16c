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
#endif

#ifdef __cplusplus
}
#endif

#endif

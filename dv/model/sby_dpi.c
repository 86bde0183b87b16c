#define SBY_MODEL_DPI
#include "svdpi.h"
#include "sby_model.h"

/* 64-bit vectors are two 32-bit words, low word first */
static uint64_t vec64_get(const svBitVecVal *vec) {
  return (uint64_t)vec[0] | ((uint64_t)vec[1] << 32);
}

static void vec64_put(svBitVecVal *vec, uint64_t value) {
  vec[0] = (svBitVecVal)(value & 0xffffffffu);
  vec[1] = (svBitVecVal)(value >> 32);
}

/* ENCODER */
void sby_enc_stream_begin(int tree, int tot_en, int chipid_en, int chip_id,
                          int hit_limit) {
  sby_model_enc_stream_begin(tree, tot_en, chipid_en, chip_id, hit_limit);
}

void sby_enc_event_begin(int tag) { sby_model_enc_event_begin(tag); }

void sby_enc_region(int ccol, int qrow, int hitmap, const svBitVecVal *tot) {
  sby_model_enc_region(ccol, qrow, hitmap, vec64_get(tot));
}

void sby_enc_stream_begin_ts(int tree, int tot_en, int chipid_en, int chip_id,
                             int hit_limit, int ts_en) {
  sby_model_enc_stream_begin_ts(tree, tot_en, chipid_en, chip_id, hit_limit,
                                ts_en);
}

void sby_enc_event_begin_ts(int tag, int ts) {
  sby_model_enc_event_begin_ts(tag, ts);
}

int sby_enc_event_end(int truncated) {
  return sby_model_enc_event_end(truncated);
}

int sby_enc_stream_end(void) { return sby_model_enc_stream_end(); }

void sby_enc_get_block(int index, svBitVecVal *block) {
  vec64_put(block, sby_model_enc_get_block(index));
}

int sby_enc_stream_bits(void) { return sby_model_enc_stream_bits(); }

int sby_enc_hitmap(int tree, int hitmap, svBitVecVal *code) {
  uint32_t value = 0;
  int length = sby_model_enc_hitmap(tree, hitmap, &value);
  code[0] = (svBitVecVal)value;
  return length;
}

int sby_enc_tot(int tot_en, int hitmap, const svBitVecVal *tot,
                svBitVecVal *field) {
  uint64_t value = 0;
  int length = sby_model_enc_tot(tot_en, hitmap, vec64_get(tot), &value);
  vec64_put(field, value);
  return length;
}

/* DECODER */
void sby_dec_reset(void) { sby_model_dec_reset(); }

void sby_dec_format(int tree, int tot_en, int chipid_en) {
  sby_model_dec_format(tree, tot_en, chipid_en);
}

void sby_dec_format_ts(int tree, int tot_en, int chipid_en, int ts_en) {
  sby_model_dec_format_ts(tree, tot_en, chipid_en, ts_en);
}

int sby_dec_marker(const svBitVecVal *block) {
  return sby_model_dec_marker(vec64_get(block));
}

int sby_dec_block(const svBitVecVal *block) {
  return sby_model_dec_block(vec64_get(block));
}

void sby_dec_flush(void) { sby_model_dec_flush(); }

int sby_dec_num_events(void) { return sby_model_dec_num_events(); }

void sby_dec_get_event(int ev, int *tag, int *truncated, int *num_regions,
                       int *stream, int *first_in_stream) {
  sby_model_dec_get_event(ev, tag, truncated, num_regions, stream,
                          first_in_stream);
}

void sby_dec_get_region(int ev, int r, int *ccol, int *qrow, int *hitmap,
                        svBitVecVal *tot) {
  uint64_t value = 0;
  sby_model_dec_get_region(ev, r, ccol, qrow, hitmap, &value);
  vec64_put(tot, value);
}

int sby_dec_get_event_ts(int ev) { return sby_model_dec_get_event_ts(ev); }

int sby_dec_num_streams(void) { return sby_model_dec_num_streams(); }

int sby_dec_stream_ts_en(int s) { return sby_model_dec_stream_ts_en(s); }

void sby_dec_get_stream(int s, int *num_events, int *num_blocks,
                        int *payload_bits) {
  sby_model_dec_get_stream(s, num_events, num_blocks, payload_bits);
}

/* ADDITIONS */
int sby_enc_errors(void) { return sby_model_enc_errors(); }

int sby_dec_errors(void) { return sby_model_dec_errors(); }

int sby_dec_last_error(void) { return sby_model_dec_last_error(); }

int sby_dec_stream_chip_id(int s) { return sby_model_dec_stream_chip_id(s); }

int sby_dec_num_parsed(void) { return sby_model_dec_num_parsed(); }

void sby_dec_get_parsed(int index, int *ev, int *ccol, int *qrow, int *hitmap,
                        svBitVecVal *tot) {
  uint64_t value = 0;
  sby_model_dec_get_parsed(index, ev, ccol, qrow, hitmap, &value);
  vec64_put(tot, value);
}

/* LINK TEST PATTERNS */
void sby_link_block(int code, int word, long long index, svBitVecVal *block) {
  vec64_put(block, sby_model_link_block(code, word, (uint64_t)index));
}

void sby_link_start_block(int code, int word, svBitVecVal *block) {
  vec64_put(block, sby_model_link_start_block(code, word));
}

int sby_link_start_decode(const svBitVecVal *block, int *code, int *word) {
  return sby_model_link_start_decode(vec64_get(block), code, word);
}

void sby_link_sync_reset(int slot, int code) {
  sby_model_link_sync_reset(slot, code);
}

int sby_link_sync_block(int slot, const svBitVecVal *block,
                        svBitVecVal *errors) {
  uint64_t mask = 0;
  int count = sby_model_link_sync_block(slot, vec64_get(block), &mask);
  vec64_put(errors, mask);
  return count;
}

/* TOT HISTOGRAM */
void sby_hist_clear(void) { sby_model_hist_clear(); }

void sby_hist_reset(void) { sby_model_hist_reset(); }

int sby_hist_set_first(int first) { return sby_model_hist_set_first(first); }

int sby_hist_count(int ccol, int qrow, int hitmap, const svBitVecVal *tot) {
  return sby_model_hist_count(ccol, qrow, hitmap, vec64_get(tot));
}

int sby_hist_counter(int sel) { return sby_model_hist_counter(sel); }

int sby_hist_regions(void) { return sby_model_hist_regions(); }

void sby_hist_write_regions(void) { sby_model_hist_write_regions(); }

int sby_hist_saturated(void) { return sby_model_hist_saturated(); }

/* SELF-TRIGGERED MODE */
void sby_st_init(void) { sby_model_st_init(); }

int sby_st_step(long long cycle, int rst_n, long long hit_or, int enable,
                int groups, int delay, int dead, int st_written, int ts_load,
                int ts_value) {
  return sby_model_st_step(cycle, rst_n, (uint64_t)hit_or, enable, groups,
                           delay, dead, st_written, ts_load, ts_value);
}

int sby_st_num_candidates(void) { return sby_model_st_num_candidates(); }

int sby_st_get_candidate(int index, long long *pulse, long long *strobe,
                         int *tag, int *ts) {
  return sby_model_st_get_candidate(index, pulse, strobe, tag, ts);
}

int sby_st_find(int tag, int ts, int from) {
  return sby_model_st_find(tag, ts, from);
}

int sby_st_timestamp(long long cycle) { return sby_model_st_timestamp(cycle); }

int sby_st_event_ts(long long cycle, int delay) {
  return sby_model_st_event_ts(cycle, delay);
}

int sby_st_stored(int addr, int data) { return sby_model_st_stored(addr, data); }

int sby_st_errors(void) { return sby_model_st_errors(); }

/* NEIGHBOR CHIPS */
void sby_nb_init(int n, int seed, int chip_id, int format) {
  sby_model_nb_init(n, (uint64_t)(uint32_t)seed, chip_id, format);
}

void sby_nb_workload(int n, double occupancy, int events_per_stream,
                     int hit_limit, double trigger_rate) {
  sby_model_nb_workload(n, occupancy, events_per_stream, hit_limit,
                        trigger_rate);
}

void sby_nb_cluster_sizes_clear(int n) { sby_model_nb_cluster_sizes_clear(n); }

void sby_nb_cluster_size_add(int n, int size) {
  sby_model_nb_cluster_size_add(n, size);
}

void sby_nb_traffic(int n, double gap_rate, double readback_rate,
                    double format_rate, double test_rate) {
  sby_model_nb_traffic(n, gap_rate, readback_rate, format_rate, test_rate);
}

void sby_nb_trigger(int n) { sby_model_nb_trigger(n); }

void sby_nb_set_format(int n, int format) { sby_model_nb_set_format(n, format); }

void sby_nb_readback(int n, int addr, int data) {
  sby_model_nb_readback(n, addr, data);
}

void sby_nb_link_test(int n, int code, int word, int length) {
  sby_model_nb_link_test(n, code, word, length);
}

void sby_nb_cycle(int n, long long cycle, int *valid, svBitVecVal *data,
                  int *ctrl) {
  uint64_t value = 0;
  *valid = sby_model_nb_cycle(n, cycle, &value, ctrl);
  vec64_put(data, value);
}

int sby_nb_next_block(int n, svBitVecVal *data) {
  uint64_t value = 0;
  int ctrl = sby_model_nb_next_block(n, &value);
  vec64_put(data, value);
  return ctrl;
}

int sby_nb_num_sent(int n) { return sby_model_nb_num_sent(n); }

int sby_nb_get_sent(int n, int index, svBitVecVal *data, long long *cycle) {
  uint64_t value = 0;
  int ctrl = sby_model_nb_get_sent(n, index, &value, cycle);
  vec64_put(data, value);
  return ctrl;
}

int sby_nb_sent_index(int n, long long cycle) {
  return sby_model_nb_sent_index(n, cycle);
}

int sby_nb_num_idle(int n) { return sby_model_nb_num_idle(n); }

int sby_nb_format(int n) { return sby_model_nb_format(n); }

int sby_nb_refused(int n) { return sby_model_nb_refused(n); }

int sby_nb_num_streams(int n) { return sby_model_nb_num_streams(n); }

int sby_nb_num_events(int n) { return sby_model_nb_num_events(n); }

void sby_nb_get_event(int n, int ev, int *tag, int *ts, int *truncated,
                      int *num_regions, int *stream) {
  sby_model_nb_get_event(n, ev, tag, ts, truncated, num_regions, stream);
}

void sby_nb_get_region(int n, int ev, int r, int *ccol, int *qrow, int *hitmap,
                       svBitVecVal *tot) {
  uint64_t value = 0;
  sby_model_nb_get_region(n, ev, r, ccol, qrow, hitmap, &value);
  vec64_put(tot, value);
}

/* FORWARDING */
int sby_agg_filter(int input, int ctrl, const svBitVecVal *block,
                   svBitVecVal *out) {
  uint64_t value = 0;
  int kind = sby_model_agg_filter(input, ctrl, vec64_get(block), &value);
  vec64_put(out, value);
  return kind;
}

void sby_agg_period_add(long long set_cycle, long long clear_cycle) {
  sby_model_agg_period_add(set_cycle, clear_cycle);
}

int sby_agg_check(int n, int input, long long set_cycle, long long clear_cycle,
                  int *forwarded, int *missing, int *uncertain, int *errors,
                  int *cuts) {
  sby_agg_result_t result;
  int mismatches =
      sby_model_agg_check(n, input, set_cycle, clear_cycle, &result);
  *forwarded = result.forwarded;
  *missing = result.missing;
  *uncertain = result.uncertain;
  *errors = result.errors;
  *cuts = result.cuts;
  return mismatches;
}

int sby_agg_compare_events(int n, int input, int *streams, int *events) {
  return sby_model_agg_compare_events(n, input, streams, events);
}

int sby_agg_stream_fate(int n, int s) { return sby_model_agg_stream_fate(n, s); }

const char *sby_agg_message(void) { return sby_model_agg_message(); }

/* RECEIVER */
void sby_rx_reset(void) { sby_model_rx_reset(); }

void sby_rx_format(int chip, int format) { sby_model_rx_format(chip, format); }

int sby_rx_block(int ctrl, const svBitVecVal *block) {
  return sby_model_rx_block(ctrl, vec64_get(block));
}

void sby_rx_flush(void) { sby_model_rx_flush(); }

int sby_rx_num_events(int chip) { return sby_model_rx_num_events(chip); }

void sby_rx_get_event(int chip, int ev, int *tag, int *truncated,
                      int *num_regions, int *stream, int *first_in_stream) {
  sby_model_rx_get_event(chip, ev, tag, truncated, num_regions, stream,
                         first_in_stream);
}

int sby_rx_get_event_ts(int chip, int ev) {
  return sby_model_rx_get_event_ts(chip, ev);
}

void sby_rx_get_region(int chip, int ev, int r, int *ccol, int *qrow,
                       int *hitmap, svBitVecVal *tot) {
  uint64_t value = 0;
  sby_model_rx_get_region(chip, ev, r, ccol, qrow, hitmap, &value);
  vec64_put(tot, value);
}

int sby_rx_num_streams(int chip) { return sby_model_rx_num_streams(chip); }

int sby_rx_stream_chip_id(int chip, int s) {
  return sby_model_rx_stream_chip_id(chip, s);
}

int sby_rx_dec_errors(int chip) { return sby_model_rx_dec_errors(chip); }

int sby_rx_num_seen(int input) { return sby_model_rx_num_seen(input); }

int sby_rx_get_seen(int input, int index, svBitVecVal *block) {
  uint64_t value = 0;
  int ctrl = sby_model_rx_get_seen(input, index, &value);
  vec64_put(block, value);
  return ctrl;
}

int sby_rx_num_cuts(int input) { return sby_model_rx_num_cuts(input); }

int sby_rx_unfiled(void) { return sby_model_rx_unfiled(); }

int sby_rx_errors(void) { return sby_model_rx_errors(); }

const char *sby_rx_message(void) { return sby_model_rx_message(); }

#include "sby_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* STREAM CODES */
#define CCOL_W 6
#define CCOL_END 0
#define CCOL_TRUNC 55
#define CCOL_ITAG_MIN 56
#define TAG_W 8
#define ITAG_FIELD 0x700u /* 3'b111 above the 8-bit tag */
#define ITAG_FIELD_W 11
#define TS_W 16
#define QROW_W 8
#define PLAIN_W 16
#define TOT_W 4
#define BLOCK_NS (1ull << 63)
#define MARKER_TYPE 0x03ull /* bits 63:56 of a format marker */
#define FMT_TREE 0x01
#define FMT_TOT_EN 0x02
#define FMT_CHIPID_EN 0x04
#define FMT_CHIP_ID_LSB 3
#define FMT_LANE_CODE 0x60
#define FMT_TS_EN 0x80
#define PAYLOAD_W 63
#define PAYLOAD_CHIPID_W 61

typedef struct {
  int ccol;
  int qrow;
  int hitmap;
  uint64_t tot;
  int event; /* decoder: the event that holds it */
} region_t;

/* BIT BUFFER */
typedef struct {
  uint8_t *bit;
  int len;
  int cap;
} bitbuf_t;

static void bits_put(bitbuf_t *buf, uint64_t value, int width) {
  if (buf->len + width > buf->cap) {
    int cap = buf->cap ? buf->cap : 4096;
    while (cap < buf->len + width) cap *= 2;
    buf->bit = (uint8_t *)realloc(buf->bit, (size_t)cap);
    if (!buf->bit) abort();
    buf->cap = cap;
  }
  for (int i = width - 1; i >= 0; i--) buf->bit[buf->len++] = (value >> i) & 1;
}

static int popcount16(int value) {
  int count = 0;
  for (int i = 0; i < 16; i++) count += (value >> i) & 1;
  return count;
}

/* HIT MAP AND TOT CODES */
static void tree_pair(uint32_t *code, int *len, int left, int right) {
  if (!left) {
    *code = *code << 1;
    *len += 1;
  } else {
    *code = (*code << 2) | (right ? 3u : 2u);
    *len += 2;
  }
}

int sby_model_enc_hitmap(int tree, int hitmap, uint32_t *code) {
  uint32_t value = 0;
  int len = 0;

  hitmap &= 0xffff;
  if (!tree) {
    *code = (uint32_t)hitmap;
    return PLAIN_W;
  }
  if (hitmap == 0) {
    *code = 0;
    return 0;
  }

  tree_pair(&value, &len, hitmap & 0xff, hitmap & 0xff00);
  for (int row = 0; row < 2; row++) {
    int bits = (hitmap >> (8 * row)) & 0xff;
    if (!bits) continue;
    tree_pair(&value, &len, bits & 0x0f, bits & 0xf0);
    for (int half = 0; half < 2; half++) {
      int part = (bits >> (4 * half)) & 0xf;
      if (part) tree_pair(&value, &len, part & 0x3, part & 0xc);
    }
    for (int quarter = 0; quarter < 4; quarter++) {
      int part = (bits >> (2 * quarter)) & 0x3;
      if (part) tree_pair(&value, &len, part & 0x1, part & 0x2);
    }
  }
  *code = value;
  return len;
}

int sby_model_enc_tot(int tot_en, int hitmap, uint64_t tot, uint64_t *field) {
  uint64_t value = 0;
  int len = 0;

  if (tot_en) {
    for (int pixel = 0; pixel < 16; pixel++) {
      if (!((hitmap >> pixel) & 1)) continue;
      value = (value << TOT_W) | ((tot >> (TOT_W * pixel)) & 0xf);
      len += TOT_W;
    }
  }
  *field = value;
  return len;
}

/* ENCODER */
typedef struct {
  int tree;
  int tot_en;
  int chipid_en;
  int chip_id;
  int hit_limit;
  int ts_en;
  int num_events;
  int in_event;
  int tag;
  int ts;
  int num_regions;
  region_t region[SBY_MAX_REGIONS];
  bitbuf_t bits;

  uint64_t *block; /* last closed stream */
  int num_blocks;
  int block_cap;
  int stream_bits;
  int errors;
} enc_t;

/* The neighbor chips encode with their own instance, so that they never
   disturb a stream the testbench is building. */
static enc_t enc_slot[2];
static enc_t *enc = &enc_slot[0];

void sby_model_enc_stream_begin(int tree, int tot_en, int chipid_en,
                                int chip_id, int hit_limit) {
  sby_model_enc_stream_begin_ts(tree, tot_en, chipid_en, chip_id, hit_limit, 0);
}

void sby_model_enc_stream_begin_ts(int tree, int tot_en, int chipid_en,
                                   int chip_id, int hit_limit, int ts_en) {
  enc->tree = tree != 0;
  enc->tot_en = tot_en != 0;
  enc->chipid_en = chipid_en != 0;
  enc->chip_id = chip_id & 0x3;
  enc->hit_limit = hit_limit > 0 ? hit_limit : 0;
  enc->ts_en = ts_en != 0;
  enc->num_events = 0;
  enc->in_event = 0;
  enc->num_regions = 0;
  enc->bits.len = 0;
}

void sby_model_enc_event_begin(int tag) { sby_model_enc_event_begin_ts(tag, 0); }

void sby_model_enc_event_begin_ts(int tag, int ts) {
  if (enc->in_event || enc->num_events >= SBY_MAX_EVENTS_PER_STREAM)
    enc->errors++;
  enc->in_event = 1;
  enc->tag = tag & 0xff;
  enc->ts = ts & 0xffff;
  enc->num_regions = 0;
}

void sby_model_enc_region(int ccol, int qrow, int hitmap, uint64_t tot) {
  region_t *last = enc->num_regions ? &enc->region[enc->num_regions - 1] : NULL;
  int in_order = !last || ccol > last->ccol ||
                 (ccol == last->ccol && qrow > last->qrow);

  hitmap &= 0xffff;
  if (!enc->in_event || ccol < 1 || ccol > SBY_MAX_CCOL || qrow < 0 ||
      qrow >= SBY_MAX_QROW || hitmap == 0 || !in_order ||
      enc->num_regions >= SBY_MAX_REGIONS) {
    enc->errors++;
    return;
  }
  enc->region[enc->num_regions].ccol = ccol;
  enc->region[enc->num_regions].qrow = qrow;
  enc->region[enc->num_regions].hitmap = hitmap;
  enc->region[enc->num_regions].tot = tot;
  enc->num_regions++;
}

int sby_model_enc_event_end(int truncated) {
  int kept = enc->num_regions;
  int hits = 0;

  /* hit limit */
  if (enc->hit_limit > 0) {
    for (int r = 0; r < enc->num_regions; r++) {
      hits += popcount16(enc->region[r].hitmap);
      if (hits > enc->hit_limit) {
        kept = r;
        break;
      }
    }
  }
  truncated = truncated || kept < enc->num_regions;

  /* tag */
  if (enc->num_events == 0)
    bits_put(&enc->bits, (uint64_t)enc->tag, TAG_W);
  else
    bits_put(&enc->bits, ITAG_FIELD | (uint64_t)enc->tag, ITAG_FIELD_W);
  if (enc->ts_en) bits_put(&enc->bits, (uint64_t)enc->ts, TS_W);

  /* region records */
  for (int r = 0; r < kept; r++) {
    const region_t *region = &enc->region[r];
    int first = r == 0 || enc->region[r - 1].ccol != region->ccol;
    int islast = r == kept - 1 || enc->region[r + 1].ccol != region->ccol;
    int neighbor = !first && region->qrow == enc->region[r - 1].qrow + 1;
    uint32_t code;
    uint64_t field;
    int len;

    if (first) bits_put(&enc->bits, (uint64_t)region->ccol, CCOL_W);
    bits_put(&enc->bits, (uint64_t)islast, 1);
    bits_put(&enc->bits, (uint64_t)neighbor, 1);
    if (!neighbor) bits_put(&enc->bits, (uint64_t)region->qrow, QROW_W);
    len = sby_model_enc_hitmap(enc->tree, region->hitmap, &code);
    bits_put(&enc->bits, code, len);
    len = sby_model_enc_tot(enc->tot_en, region->hitmap, region->tot, &field);
    bits_put(&enc->bits, field, len);
  }

  if (truncated) bits_put(&enc->bits, CCOL_TRUNC, CCOL_W);

  enc->in_event = 0;
  enc->num_regions = 0;
  enc->num_events++;
  return truncated;
}

int sby_model_enc_stream_end(void) {
  int payload = enc->chipid_en ? PAYLOAD_CHIPID_W : PAYLOAD_W;
  int count = (enc->bits.len + payload - 1) / payload;

  if (enc->in_event || enc->num_events == 0) enc->errors++;
  if (count > enc->block_cap) {
    enc->block =
        (uint64_t *)realloc(enc->block, sizeof(uint64_t) * (size_t)count);
    if (!enc->block) abort();
    enc->block_cap = count;
  }

  /* cut into blocks */
  for (int b = 0; b < count; b++) {
    uint64_t block = b == 0 ? BLOCK_NS : 0;
    if (enc->chipid_en) block |= (uint64_t)enc->chip_id << PAYLOAD_CHIPID_W;
    for (int i = 0; i < payload; i++) {
      int pos = b * payload + i;
      if (pos < enc->bits.len && enc->bits.bit[pos])
        block |= 1ull << (payload - 1 - i);
    }
    enc->block[b] = block;
  }
  enc->num_blocks = count;
  enc->stream_bits = enc->bits.len;
  enc->num_events = 0;
  enc->bits.len = 0;
  return count;
}

uint64_t sby_model_enc_get_block(int index) {
  if (index < 0 || index >= enc->num_blocks) return 0;
  return enc->block[index];
}

int sby_model_enc_stream_bits(void) { return enc->stream_bits; }

int sby_model_enc_errors(void) { return enc->errors; }

/* DECODER */
enum { ST_TAG, ST_CCOL, ST_AFTER_EVENT, ST_IN_CCOL };
enum { STEP_NEED = 0, STEP_DONE = 1, STEP_ENDED = 2 };

typedef struct {
  int tag;
  int ts; /* -1 without timestamps */
  int truncated;
  int first_region;
  int num_regions;
  int stream;
  int first_in_stream;
} dec_event_t;

typedef struct {
  int num_events;
  int num_blocks;
  int payload_bits;
  int chip_id;
  int ts_en;
  int error;
} dec_stream_t;

typedef struct {
  const bitbuf_t *buf;
  int pos;
  int short_read;
} reader_t;

typedef struct {
  int ready;
  int tree; /* format of the next stream */
  int tot_en;
  int chipid_en;
  int ts_en;

  int open; /* open stream */
  int resync;
  int s_tree;
  int s_tot_en;
  int s_chipid_en;
  int s_ts_en;
  int chip_id;
  int payload;
  int num_blocks;
  bitbuf_t bits;
  int pos;
  int state;
  int event_open;
  int event_tag;
  int event_ts;
  int event_first;
  int event_region;
  int stream_events; /* started */
  int stream_done;   /* completed */
  int ccol;
  int qrow;

  dec_event_t *event;
  int num_events;
  int event_cap;
  region_t *region;
  int num_regions;
  int region_cap;
  dec_stream_t *stream;
  int num_streams;
  int stream_cap;
  int errors;
  int last_error;

  /* receiver */
  int chip_id_cfg; /* chip ID of the next stream's format */
  int format_known;
  int current;     /* a stream started and not yet cut */
  int event_base;  /* counts when the current stream started */
  int region_base;
  int stream_base;
  int num_cut;
} dec_t;

#define RX_CHIPS SBY_RX_CHIPS
static dec_t dec_slot[RX_CHIPS];
static dec_t *dec = &dec_slot[0];

static uint64_t read_bits(reader_t *rd, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = 0;
    if (rd->pos < rd->buf->len)
      bit = rd->buf->bit[rd->pos];
    else
      rd->short_read = 1;
    rd->pos++;
    value = (value << 1) | (uint64_t)bit;
  }
  return value;
}

static int read_pair(reader_t *rd) {
  if (!read_bits(rd, 1)) return 0x2; /* (0, 1) */
  return read_bits(rd, 1) ? 0x3 : 0x1;
}

static int read_tree(reader_t *rd) {
  int rows = read_pair(rd);
  int hitmap = 0;

  for (int row = 0; row < 2; row++) {
    int halves;
    int quarters = 0;
    int columns = 0;
    if (!((rows >> row) & 1)) continue;
    halves = read_pair(rd);
    for (int half = 0; half < 2; half++)
      if ((halves >> half) & 1) quarters |= read_pair(rd) << (2 * half);
    for (int quarter = 0; quarter < 4; quarter++)
      if ((quarters >> quarter) & 1) columns |= read_pair(rd) << (2 * quarter);
    hitmap |= columns << (8 * row);
  }
  return hitmap;
}

static void dec_add_event(int truncated) {
  if (dec->num_events == dec->event_cap) {
    dec->event_cap = dec->event_cap ? 2 * dec->event_cap : 1024;
    dec->event = (dec_event_t *)realloc(
        dec->event, sizeof(dec_event_t) * (size_t)dec->event_cap);
    if (!dec->event) abort();
  }
  dec->event[dec->num_events].tag = dec->event_tag;
  dec->event[dec->num_events].ts = dec->event_ts;
  dec->event[dec->num_events].truncated = truncated;
  dec->event[dec->num_events].first_region = dec->event_region;
  dec->event[dec->num_events].num_regions = dec->num_regions - dec->event_region;
  dec->event[dec->num_events].stream = dec->num_streams;
  dec->event[dec->num_events].first_in_stream = dec->event_first;
  dec->num_events++;
  dec->stream_done++;
  dec->event_open = 0;
}

static void dec_add_region(int ccol, int qrow, int hitmap, uint64_t tot) {
  if (dec->num_regions == dec->region_cap) {
    dec->region_cap = dec->region_cap ? 2 * dec->region_cap : 16384;
    dec->region = (region_t *)realloc(
        dec->region, sizeof(region_t) * (size_t)dec->region_cap);
    if (!dec->region) abort();
  }
  dec->region[dec->num_regions].ccol = ccol;
  dec->region[dec->num_regions].qrow = qrow;
  dec->region[dec->num_regions].hitmap = hitmap;
  dec->region[dec->num_regions].tot = tot;
  dec->region[dec->num_regions].event = dec->num_events;
  dec->num_regions++;
}

static void dec_start_event(int tag, int ts, int first) {
  dec->event_open = 1;
  dec->event_tag = tag;
  dec->event_ts = ts;
  dec->event_first = first;
  dec->event_region = dec->num_regions;
  dec->ccol = 0;
  dec->stream_events++;
}

static void dec_close_stream(int end_pos, int error) {
  if (dec->num_streams == dec->stream_cap) {
    dec->stream_cap = dec->stream_cap ? 2 * dec->stream_cap : 256;
    dec->stream = (dec_stream_t *)realloc(
        dec->stream, sizeof(dec_stream_t) * (size_t)dec->stream_cap);
    if (!dec->stream) abort();
  }
  if (error) {
    /* drop the regions of the unfinished event */
    if (dec->event_open) dec->num_regions = dec->event_region;
    dec->event_open = 0;
  } else if (dec->event_open) {
    dec_add_event(0);
  }
  dec->stream[dec->num_streams].num_events = dec->stream_done;
  dec->stream[dec->num_streams].num_blocks = dec->num_blocks;
  dec->stream[dec->num_streams].payload_bits = end_pos;
  dec->stream[dec->num_streams].chip_id = dec->chip_id;
  dec->stream[dec->num_streams].ts_en = dec->s_ts_en;
  dec->stream[dec->num_streams].error = error;
  dec->num_streams++;
  dec->open = 0;
}

static int all_zero(int from, int to) {
  for (int pos = from; pos < to; pos++)
    if (dec->bits.bit[pos]) return 0;
  return 1;
}

static int dec_fail(int code) {
  dec->errors++;
  dec->last_error = code;
  return code;
}

/* One region record, its ccol field already read when first is set. */
static int dec_region(reader_t *rd, int ccol, int first, int closed) {
  int islast = (int)read_bits(rd, 1);
  int neighbor = (int)read_bits(rd, 1);
  int qrow = neighbor ? dec->qrow + 1 : (int)read_bits(rd, QROW_W);
  int hitmap = dec->s_tree ? read_tree(rd) : (int)read_bits(rd, PLAIN_W);
  uint64_t tot = 0;

  if (dec->s_tot_en) {
    for (int pixel = 0; pixel < 16; pixel++)
      if ((hitmap >> pixel) & 1)
        tot |= read_bits(rd, TOT_W) << (TOT_W * pixel);
  }
  if (rd->short_read) return closed ? SBY_DEC_ERR_TRUNCATED : STEP_NEED;

  if (first && neighbor) return SBY_DEC_ERR_ORDER;
  if (qrow >= SBY_MAX_QROW) return SBY_DEC_ERR_QROW;
  if (!first && !neighbor && qrow <= dec->qrow + 1) return SBY_DEC_ERR_ORDER;
  if (hitmap == 0) return SBY_DEC_ERR_HITMAP;

  dec_add_region(ccol, qrow, hitmap, tot);
  dec->ccol = ccol;
  dec->qrow = qrow;
  dec->state = islast ? ST_CCOL : ST_IN_CCOL;
  dec->pos = rd->pos;
  return STEP_DONE;
}

/* Parses one item at dec->pos: a tag, a ccol position or a region record.
   Nothing is consumed unless the whole item is present. */
static int dec_step(int closed) {
  reader_t rd = {&dec->bits, dec->pos, 0};
  int code;
  int ts;

  if (dec->state == ST_TAG) {
    int tag = (int)read_bits(&rd, TAG_W);
    int ts = dec->s_ts_en ? (int)read_bits(&rd, TS_W) : -1;
    if (rd.short_read) return closed ? SBY_DEC_ERR_TRUNCATED : STEP_NEED;
    dec_start_event(tag, ts, 1);
    dec->state = ST_CCOL;
    dec->pos = rd.pos;
    return STEP_DONE;
  }

  if (dec->state == ST_IN_CCOL) return dec_region(&rd, dec->ccol, 0, closed);

  /* ccol position */
  if (dec->bits.len - dec->pos < CCOL_W) {
    if (!closed) return STEP_NEED;
    if (!all_zero(dec->pos, dec->bits.len)) return SBY_DEC_ERR_PADDING;
    dec_close_stream(dec->pos, 0);
    return STEP_ENDED;
  }
  code = (int)read_bits(&rd, CCOL_W);

  if (code == CCOL_END) {
    /* the end code must start inside the last block, after its first bit */
    if (dec->pos / dec->payload != dec->num_blocks - 1 ||
        dec->pos % dec->payload == 0)
      return SBY_DEC_ERR_PADDING;
    if (!all_zero(rd.pos, dec->bits.len)) return SBY_DEC_ERR_PADDING;
    dec_close_stream(dec->pos, 0);
    return STEP_ENDED;
  }

  if (code <= SBY_MAX_CCOL) {
    if (dec->state == ST_AFTER_EVENT || code <= dec->ccol)
      return SBY_DEC_ERR_ORDER;
    return dec_region(&rd, code, 1, closed);
  }

  if (code < CCOL_TRUNC) return SBY_DEC_ERR_CCOL;

  if (code == CCOL_TRUNC) {
    if (dec->state == ST_AFTER_EVENT) return SBY_DEC_ERR_CCOL;
    dec_add_event(1);
    dec->state = ST_AFTER_EVENT;
    dec->pos = rd.pos;
    return STEP_DONE;
  }

  /* internal tag */
  code = (code << (ITAG_FIELD_W - CCOL_W)) |
         (int)read_bits(&rd, ITAG_FIELD_W - CCOL_W);
  ts = dec->s_ts_en ? (int)read_bits(&rd, TS_W) : -1;
  if (rd.short_read) return closed ? SBY_DEC_ERR_TRUNCATED : STEP_NEED;
  if (dec->stream_events >= SBY_MAX_EVENTS_PER_STREAM) return SBY_DEC_ERR_TAG;
  if (dec->event_open) dec_add_event(0);
  dec_start_event(code & 0xff, ts, 0);
  dec->state = ST_CCOL;
  dec->pos = rd.pos;
  return STEP_DONE;
}

/* Parses the open stream as far as the bits allow. */
static int dec_parse(int closed) {
  for (;;) {
    int step = dec_step(closed);
    if (step == STEP_DONE) continue;
    if (step == STEP_NEED || step == STEP_ENDED) return 0;
    dec_close_stream(dec->pos, 1);
    dec->resync = 1;
    return dec_fail(step);
  }
}

void sby_model_dec_reset(void) {
  free(dec->event);
  free(dec->region);
  free(dec->stream);
  free(dec->bits.bit);
  memset(dec, 0, sizeof(*dec));
  dec->ready = 1;
  dec->tot_en = 1; /* FORMAT reset value */
  dec->format_known = 1;
}

void sby_model_dec_format(int tree, int tot_en, int chipid_en) {
  sby_model_dec_format_ts(tree, tot_en, chipid_en, 0);
}

void sby_model_dec_format_ts(int tree, int tot_en, int chipid_en, int ts_en) {
  if (!dec->ready) sby_model_dec_reset();
  dec->tree = tree != 0;
  dec->tot_en = tot_en != 0;
  dec->chipid_en = chipid_en != 0;
  dec->ts_en = ts_en != 0;
  dec->format_known = 1;
}

int sby_model_dec_marker(uint64_t block) {
  int format = (int)(block & 0xff);
  if (block >> 8 != MARKER_TYPE << 48) return -1;
  sby_model_dec_format_ts(format & FMT_TREE, format & FMT_TOT_EN,
                          format & FMT_CHIPID_EN, format & FMT_TS_EN);
  dec->chip_id_cfg = (format >> FMT_CHIP_ID_LSB) & 0x3;
  return format;
}

int sby_model_dec_block(uint64_t block) {
  int result = 0;
  int chip_id;

  if (!dec->ready) sby_model_dec_reset();
  if (block & BLOCK_NS) {
    if (dec->open) result = dec_parse(1);
    dec->current = 1;
    dec->event_base = dec->num_events;
    dec->region_base = dec->num_regions;
    dec->stream_base = dec->num_streams;
    dec->open = 1;
    dec->resync = 0;
    dec->s_tree = dec->tree;
    dec->s_tot_en = dec->tot_en;
    dec->s_chipid_en = dec->chipid_en;
    dec->s_ts_en = dec->ts_en;
    dec->payload = dec->chipid_en ? PAYLOAD_CHIPID_W : PAYLOAD_W;
    dec->chip_id = dec->chipid_en ? (int)(block >> PAYLOAD_CHIPID_W) & 0x3 : 0;
    dec->num_blocks = 0;
    dec->bits.len = 0;
    dec->pos = 0;
    dec->state = ST_TAG;
    dec->event_open = 0;
    dec->stream_events = 0;
    dec->stream_done = 0;
    dec->ccol = 0;
  } else {
    if (dec->resync) return 0;
    if (!dec->open) {
      dec->resync = 1;
      return dec_fail(SBY_DEC_ERR_NO_NS);
    }
  }

  chip_id = dec->s_chipid_en ? (int)(block >> PAYLOAD_CHIPID_W) & 0x3 : 0;
  if (chip_id != dec->chip_id) {
    dec_close_stream(dec->pos, 1);
    dec->resync = 1;
    return dec_fail(SBY_DEC_ERR_CHIPID);
  }

  bits_put(&dec->bits, block, dec->payload);
  dec->num_blocks++;

  chip_id = dec_parse(0);
  return result ? result : chip_id;
}

void sby_model_dec_flush(void) {
  if (dec->open && !dec->resync) dec_parse(1);
  dec->open = 0;
}

int sby_model_dec_num_events(void) { return dec->num_events; }

void sby_model_dec_get_event(int ev, int *tag, int *truncated,
                             int *num_regions, int *stream,
                             int *first_in_stream) {
  static const dec_event_t none = {0, -1, 0, 0, 0, 0, 0};
  const dec_event_t *event =
      ev >= 0 && ev < dec->num_events ? &dec->event[ev] : &none;
  *tag = event->tag;
  *truncated = event->truncated;
  *num_regions = event->num_regions;
  *stream = event->stream;
  *first_in_stream = event->first_in_stream;
}

void sby_model_dec_get_region(int ev, int r, int *ccol, int *qrow,
                              int *hitmap, uint64_t *tot) {
  static const region_t none = {0, 0, 0, 0, 0};
  const region_t *region = &none;
  if (ev >= 0 && ev < dec->num_events && r >= 0 &&
      r < dec->event[ev].num_regions)
    region = &dec->region[dec->event[ev].first_region + r];
  *ccol = region->ccol;
  *qrow = region->qrow;
  *hitmap = region->hitmap;
  *tot = region->tot;
}

int sby_model_dec_num_streams(void) { return dec->num_streams; }

int sby_model_dec_num_parsed(void) { return dec->num_regions; }

void sby_model_dec_get_parsed(int index, int *ev, int *ccol, int *qrow,
                              int *hitmap, uint64_t *tot) {
  static const region_t none = {0, 0, 0, 0, -1};
  const region_t *region =
      index >= 0 && index < dec->num_regions ? &dec->region[index] : &none;
  *ev = region->event;
  *ccol = region->ccol;
  *qrow = region->qrow;
  *hitmap = region->hitmap;
  *tot = region->tot;
}

void sby_model_dec_get_stream(int s, int *num_events, int *num_blocks,
                              int *payload_bits) {
  static const dec_stream_t none = {0, 0, 0, 0, 0, 0};
  const dec_stream_t *stream =
      s >= 0 && s < dec->num_streams ? &dec->stream[s] : &none;
  *num_events = stream->num_events;
  *num_blocks = stream->num_blocks;
  *payload_bits = stream->payload_bits;
}

int sby_model_dec_stream_chip_id(int s) {
  return s >= 0 && s < dec->num_streams ? dec->stream[s].chip_id : 0;
}

int sby_model_dec_get_event_ts(int ev) {
  return ev >= 0 && ev < dec->num_events ? dec->event[ev].ts : -1;
}

int sby_model_dec_stream_ts_en(int s) {
  return s >= 0 && s < dec->num_streams ? dec->stream[s].ts_en : 0;
}

int sby_model_dec_stream_error(int s) {
  return s >= 0 && s < dec->num_streams ? dec->stream[s].error : 0;
}

int sby_model_dec_errors(void) { return dec->errors; }

int sby_model_dec_last_error(void) { return dec->last_error; }

/* LINK TEST PATTERNS */
#define LINK_CLOCK_BLOCK 0xAAAAAAAAAAAAAAAAull
#define LINK_START_TYPE 0x04ull
#define LINK_START_CODE_LSB 16
#define LINK_CURSORS 16

int sby_model_link_taps(int code, int *n, int *m) {
  static const int taps[5][2] = {{0, 0}, {7, 6}, {15, 14}, {23, 18}, {31, 28}};
  if (code < SBY_LINK_PRBS7 || code > SBY_LINK_PRBS31) return 0;
  *n = taps[code][0];
  *m = taps[code][1];
  return 1;
}

/* Bit i of the history is b(k - 1 - i), so the seed is all ones. */
static int prbs_step(uint32_t *history, int n, int m) {
  int bit = (int)(((*history >> (n - 1)) ^ (*history >> (m - 1))) & 1u);
  *history = ((*history << 1) | (uint32_t)bit) & (uint32_t)((1ull << n) - 1);
  return bit;
}

/* Generators parked after a block, so that lanes reading their patterns in
   order cost one block each. */
static struct {
  int code;
  uint64_t next; /* block the history leads to */
  uint32_t history;
  uint64_t last; /* block next - 1 */
  uint64_t used;
} cursor[LINK_CURSORS];
static uint64_t cursor_clock;

static uint64_t prbs_block(int code, uint64_t index) {
  int n = 0, m = 0, best = -1, victim = 0;
  uint64_t block = 0;

  sby_model_link_taps(code, &n, &m);
  for (int c = 0; c < LINK_CURSORS; c++) {
    if (cursor[c].code == code && cursor[c].next == index + 1) {
      cursor[c].used = ++cursor_clock;
      return cursor[c].last;
    }
  }
  for (int c = 0; c < LINK_CURSORS; c++) {
    if (cursor[c].code == code && cursor[c].next <= index &&
        (best < 0 || cursor[c].next > cursor[best].next))
      best = c;
    if (cursor[c].used < cursor[victim].used) victim = c;
  }
  if (best < 0) {
    best = victim;
    cursor[best].code = code;
    cursor[best].next = 0;
    cursor[best].history = (uint32_t)((1ull << n) - 1);
  }

  for (; cursor[best].next <= index; cursor[best].next++) {
    block = 0;
    for (int i = 0; i < 64; i++)
      block = (block << 1) | (uint64_t)prbs_step(&cursor[best].history, n, m);
  }
  cursor[best].last = block;
  cursor[best].used = ++cursor_clock;
  return block;
}

uint64_t sby_model_link_block(int code, int word, uint64_t index) {
  uint64_t half = (uint64_t)(word & 0xffff);
  switch (code) {
    case SBY_LINK_PRBS7:
    case SBY_LINK_PRBS15:
    case SBY_LINK_PRBS23:
    case SBY_LINK_PRBS31:
      return prbs_block(code, index);
    case SBY_LINK_CLOCK:
      return LINK_CLOCK_BLOCK;
    case SBY_LINK_FIXED:
      return half << 48 | half << 32 | half << 16 | half;
    case SBY_LINK_COUNTER:
      return index;
    default:
      return 0;
  }
}

uint64_t sby_model_link_start_block(int code, int word) {
  return LINK_START_TYPE << 56 | (uint64_t)(code & 0x7) << LINK_START_CODE_LSB |
         (uint64_t)(word & 0xffff);
}

/* Returns 0 for a well-formed test-start block, -1 otherwise. */
int sby_model_link_start_decode(uint64_t block, int *code, int *word) {
  *code = (int)(block >> LINK_START_CODE_LSB) & 0x7;
  *word = (int)(block & 0xffff);
  return block == sby_model_link_start_block(*code, *word) ? 0 : -1;
}

/* SELF-SYNCHRONIZING CHECKER */
/* Each received bit is predicted from the n bits received before it, the
   first ones from the seed. */
static struct {
  int n;
  int m;
  uint32_t history;
} sync_checker[SBY_LINK_SYNC_SLOTS];

void sby_model_link_sync_reset(int slot, int code) {
  int n = 0, m = 0;
  if (slot < 0 || slot >= SBY_LINK_SYNC_SLOTS) return;
  sby_model_link_taps(code, &n, &m);
  sync_checker[slot].n = n;
  sync_checker[slot].m = m;
  sync_checker[slot].history = n ? (uint32_t)((1ull << n) - 1) : 0;
}

int sby_model_link_sync_block(int slot, uint64_t block, uint64_t *errors) {
  int count = 0;
  uint64_t mask = 0;
  if (slot >= 0 && slot < SBY_LINK_SYNC_SLOTS && sync_checker[slot].n) {
    int n = sync_checker[slot].n;
    int m = sync_checker[slot].m;
    uint32_t *history = &sync_checker[slot].history;
    for (int i = 63; i >= 0; i--) {
      int received = (int)(block >> i) & 1;
      int predicted = (int)((*history >> (n - 1)) ^ (*history >> (m - 1))) & 1;
      if (received != predicted) {
        mask |= 1ull << i;
        count++;
      }
      *history = ((*history << 1) | (uint32_t)received) &
                 (uint32_t)((1ull << n) - 1);
    }
  }
  if (errors) *errors = mask;
  return count;
}

/* TOT HISTOGRAM */
static struct {
  int first;
  uint16_t counter[SBY_HIST_COUNTERS]; /* row above bin */
  int regions;
  int saturated;
} hist;

void sby_model_hist_clear(void) {
  memset(hist.counter, 0, sizeof(hist.counter));
  hist.regions = 0;
  hist.saturated = 0;
}

void sby_model_hist_reset(void) {
  sby_model_hist_clear();
  hist.first = 0;
}

/* The whole written word is compared with the range, as for every numeric
   register. */
int sby_model_hist_set_first(int first) {
  int word = first & 0xffff;
  hist.first = word > SBY_HIST_FIRST_MAX ? SBY_HIST_FIRST_MAX : word;
  return hist.first;
}

int sby_model_hist_first(void) { return hist.first; }

int sby_model_hist_region_number(int ccol, int qrow) {
  if (ccol < 1 || ccol > SBY_MAX_CCOL || qrow < 0 || qrow >= SBY_MAX_QROW)
    return -1;
  return (ccol - 1) * SBY_MAX_QROW + qrow;
}

int sby_model_hist_count(int ccol, int qrow, int hitmap, uint64_t tot) {
  int number = sby_model_hist_region_number(ccol, qrow);
  int row = number - hist.first;
  int add[SBY_HIST_BINS] = {0};

  if (number < 0 || row < 0 || row >= SBY_HIST_ROWS) return -1;

  for (int pixel = 0; pixel < 16; pixel++)
    if ((hitmap >> pixel) & 1) add[(tot >> (TOT_W * pixel)) & 0xf]++;

  for (int bin = 0; bin < SBY_HIST_BINS; bin++) {
    uint16_t *counter = &hist.counter[row * SBY_HIST_BINS + bin];
    int sum;
    if (add[bin] == 0) continue;
    sum = *counter + add[bin];
    if (sum >= SBY_HIST_CNT_MAX) {
      sum = SBY_HIST_CNT_MAX;
      hist.saturated = 1;
    }
    *counter = (uint16_t)sum;
  }
  if (hist.regions < SBY_HIST_REGIONS_MAX) hist.regions++;
  return row;
}

int sby_model_hist_counter(int sel) {
  if (sel < 0 || sel >= SBY_HIST_COUNTERS) return -1;
  return hist.counter[sel];
}

int sby_model_hist_regions(void) { return hist.regions; }

void sby_model_hist_write_regions(void) { hist.regions = 0; }

int sby_model_hist_saturated(void) { return hist.saturated; }

/* SELF-TRIGGER PREDICTOR */
#define ST_GROUP_BITS 0x3full /* six ccols per group */
#define ST_TAG_MASK 0xff
#define TS_MASK 0xffff

typedef struct {
  long long pulse;
  long long strobe;
  int tag;
  int ts;
  int state;
} st_candidate_t;

/* The counter holds value from start through hold_end, then counts on. */
typedef struct {
  long long start;
  long long hold_end;
  int value;
} ts_segment_t;

static struct {
  int started;
  long long cycle; /* last cycle stepped */
  uint64_t port;   /* port register in the next cycle */
  long long dead_end;
  int tag;
  int prev_reset;
  int enable;
  int groups;
  int delay;
  int dead;

  st_candidate_t *cand;
  int num_cand;
  int cand_cap;
  int head; /* oldest pending candidate */

  ts_segment_t *seg;
  int num_seg;
  int seg_cap;
  int errors;
} st;

void sby_model_st_init(void) {
  free(st.cand);
  free(st.seg);
  memset(&st, 0, sizeof(st));
}

static int clamp(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

int sby_model_st_stored(int addr, int data) {
  int word = data & 0xffff;
  switch (addr) {
    case SBY_REG_SELF_TRIG:
      return word & (SBY_ST_GROUPS_MASK | SBY_ST_ENABLE);
    case SBY_REG_SELF_TRIG_DELAY:
      return clamp(word, SBY_ST_DELAY_MIN, SBY_ST_DELAY_MAX);
    case SBY_REG_SELF_TRIG_DEAD:
      return clamp(word, SBY_ST_DEAD_MIN, SBY_ST_DEAD_MAX);
    case SBY_REG_TIMESTAMP:
      return word;
    default:
      return -1;
  }
}

static void ts_push(long long start, int value) {
  if (st.num_seg == st.seg_cap) {
    st.seg_cap = st.seg_cap ? 2 * st.seg_cap : 64;
    st.seg = (ts_segment_t *)realloc(st.seg,
                                     sizeof(ts_segment_t) * (size_t)st.seg_cap);
    if (!st.seg) abort();
  }
  st.seg[st.num_seg].start = start;
  st.seg[st.num_seg].hold_end = start;
  st.seg[st.num_seg].value = value & TS_MASK;
  st.num_seg++;
}

static int ts_of(const ts_segment_t *seg, long long cycle) {
  if (cycle <= seg->hold_end) return seg->value;
  return (int)(((long long)seg->value + (cycle - seg->hold_end)) & TS_MASK);
}

int sby_model_st_timestamp(long long cycle) {
  int low = 0, high = st.num_seg - 1;
  if (!st.started || st.num_seg == 0 || cycle < st.seg[0].start ||
      cycle > st.cycle)
    return -1;
  while (low < high) {
    int mid = (low + high + 1) / 2;
    if (st.seg[mid].start <= cycle)
      low = mid;
    else
      high = mid - 1;
  }
  return ts_of(&st.seg[low], cycle);
}

int sby_model_st_event_ts(long long cycle, int delay) {
  int count = sby_model_st_timestamp(cycle);
  if (count < 0) return -1;
  return (count + 1 - delay) & TS_MASK;
}

static void st_drop_pending(void) {
  for (; st.head < st.num_cand; st.head++)
    st.cand[st.head].state = SBY_ST_DROPPED;
}

static void st_add(long long pulse, long long strobe) {
  if (st.num_cand == st.cand_cap) {
    st.cand_cap = st.cand_cap ? 2 * st.cand_cap : 1024;
    st.cand = (st_candidate_t *)realloc(
        st.cand, sizeof(st_candidate_t) * (size_t)st.cand_cap);
    if (!st.cand) abort();
  }
  st.cand[st.num_cand] =
      (st_candidate_t){pulse, strobe, -1, -1, SBY_ST_PENDING};
  st.num_cand++;
}

static uint64_t st_group_mask(int groups) {
  uint64_t mask = 0;
  for (int group = 0; group < 8; group++)
    if ((groups >> group) & 1) mask |= ST_GROUP_BITS << (6 * group);
  return mask;
}

static int st_cycle(long long t, int reset, uint64_t hit_or, int st_written,
                    int ts_load, int ts_value) {
  int due = -1;
  int count;

  /* timestamp counter */
  if (ts_load) {
    ts_push(t, ts_value);
  } else if (st.num_seg == 0) {
    ts_push(t, 0);
  } else if (st.prev_reset) {
    ts_segment_t *last = &st.seg[st.num_seg - 1];
    if (last->hold_end == t - 1 && last->value == 0)
      last->hold_end = t;
    else
      ts_push(t, 0);
  }
  count = ts_of(&st.seg[st.num_seg - 1], t);
  st.cycle = t;
  st.prev_reset = reset;

  if (reset) {
    st_drop_pending();
    st.port = 0;
    st.dead_end = t;
    st.tag = 0;
    return -1;
  }

  /* due flop */
  if (st.head < st.num_cand && st.cand[st.head].strobe - 1 == t) {
    st_candidate_t *cand = &st.cand[st.head];
    cand->state = SBY_ST_DUE;
    cand->tag = st.tag;
    cand->ts = (count + 1 - st.delay) & TS_MASK;
    st.tag = (st.tag + 1) & ST_TAG_MASK;
    due = st.head++;
  }

  /* candidate from the port register */
  if (!st_written && st.enable && (st.port & st_group_mask(st.groups)) &&
      t > st.dead_end) {
    st_add(t - 1, t - 1 + st.delay);
    st.dead_end = t + st.dead;
  }

  if (st_written) {
    st_drop_pending();
    st.port = 0;
    st.dead_end = t;
  } else {
    st.port = hit_or & ((1ull << SBY_MAX_CCOL) - 1);
  }
  return due;
}

int sby_model_st_step(long long cycle, int rst_n, uint64_t hit_or, int enable,
                      int groups, int delay, int dead, int st_written,
                      int ts_load, int ts_value) {
  int due;

  if (st.started && cycle <= st.cycle) {
    st.errors++;
    return -1;
  }
  if (delay < SBY_ST_DELAY_MIN || delay > SBY_ST_DELAY_MAX || dead < SBY_ST_DEAD_MIN ||
      dead > SBY_ST_DEAD_MAX)
    st.errors++;
  delay = clamp(delay, SBY_ST_DELAY_MIN, SBY_ST_DELAY_MAX);
  dead = clamp(dead, SBY_ST_DEAD_MIN, SBY_ST_DEAD_MAX);

  /* a gap is filled with idle cycles under the last settings */
  if (st.started)
    for (long long t = st.cycle + 1; t < cycle; t++) st_cycle(t, 0, 0, 0, 0, 0);

  /* Pending candidates keep their order only while the delay stays, and the
     delay changes only with a clearing write. */
  if (st.started && delay != st.delay && !st_written && rst_n &&
      st.head < st.num_cand)
    st.errors++;

  st.started = 1;
  st.enable = enable != 0;
  st.groups = groups & 0xff;
  st.delay = delay;
  st.dead = dead;
  due = st_cycle(cycle, !rst_n, hit_or, st_written != 0, ts_load != 0, ts_value);
  return due;
}

int sby_model_st_num_candidates(void) { return st.num_cand; }

int sby_model_st_get_candidate(int index, long long *pulse, long long *strobe,
                               int *tag, int *ts) {
  if (index < 0 || index >= st.num_cand) {
    *pulse = -1;
    *strobe = -1;
    *tag = -1;
    *ts = -1;
    return -1;
  }
  *pulse = st.cand[index].pulse;
  *strobe = st.cand[index].strobe;
  *tag = st.cand[index].tag;
  *ts = st.cand[index].ts;
  return st.cand[index].state;
}

int sby_model_st_find(int tag, int ts, int from) {
  for (int index = from < 0 ? 0 : from; index < st.num_cand; index++)
    if (st.cand[index].state == SBY_ST_DUE && st.cand[index].tag == tag &&
        st.cand[index].ts == ts)
      return index;
  return -1;
}

int sby_model_st_errors(void) { return st.errors; }

/* AGGREGATION INPUT FILTER */
#define CTRL_IDLE 0x01
#define CTRL_READBACK 0x02
#define CTRL_MARKER 0x03
#define CTRL_TEST 0x04
#define CTRL_CUT 0x05
#define CTRL_AGG_BASE 0x80
#define CTRL_TYPE_LSB 56
#define BELOW_TYPE ((1ull << CTRL_TYPE_LSB) - 1)
#define AGG_INPUT_MASK 0x3ull

static int block_type(uint64_t block) { return (int)(block >> CTRL_TYPE_LSB); }

int sby_model_agg_type(int input, int type) {
  return CTRL_AGG_BASE + 16 * (input + 1) + type;
}

uint64_t sby_model_agg_cut_block(int input) {
  return (uint64_t)CTRL_CUT << CTRL_TYPE_LSB |
         ((uint64_t)input & AGG_INPUT_MASK);
}

int sby_model_agg_filter(int input, int ctrl, uint64_t block, uint64_t *out) {
  int type = block_type(block);

  *out = block;
  if (!ctrl) return SBY_AGG_DATA;
  switch (type) {
    case CTRL_IDLE:
      return SBY_AGG_IDLE;
    case CTRL_READBACK:
    case CTRL_MARKER:
      *out = (block & BELOW_TYPE) |
             (uint64_t)sby_model_agg_type(input, type) << CTRL_TYPE_LSB;
      return SBY_AGG_CONTROL;
    case CTRL_TEST:
      return SBY_AGG_TEST;
    default:
      return SBY_AGG_ERROR;
  }
}

/* FORWARDING CHECK */
enum { DATA_WAIT_MARKER, DATA_WAIT_START, DATA_FORWARD, DATA_DROP };

typedef struct {
  const uint64_t *seen;
  const int *seen_ctrl;
  int num_seen;
  int pos;
  int input;
  sby_agg_result_t *result;
} walk_t;

static void walk_fail(walk_t *walk, int sent, const char *what) {
  sby_agg_result_t *result = walk->result;
  if (result->mismatches++ == 0)
    snprintf(result->message, sizeof(result->message),
             "input %d, sent block %d, seen block %d: %s", walk->input, sent,
             walk->pos, what);
}

static int walk_next_is(const walk_t *walk, int ctrl, uint64_t block) {
  return walk->pos < walk->num_seen && walk->seen_ctrl[walk->pos] == ctrl &&
         walk->seen[walk->pos] == block;
}

/* An owed cut is taken wherever it shows, as it is written ahead of every
   later forwarded block. */
static void walk_take_cut(walk_t *walk, int *cut_owed) {
  if (*cut_owed &&
      walk_next_is(walk, 1, sby_model_agg_cut_block(walk->input))) {
    walk->pos++;
    walk->result->cuts++;
    *cut_owed = 0;
  }
}

int sby_model_agg_check_blocks(int input, const uint64_t *sent,
                               const int *sent_ctrl, const long long *cycle,
                               int num_sent, const uint64_t *seen,
                               const int *seen_ctrl, int num_seen,
                               const long long *set_cycle,
                               const long long *clear_cycle, int num_periods,
                               int *fate, sby_agg_result_t *result) {
  walk_t walk = {seen, seen_ctrl, num_seen, 0, input, result};
  int cut_owed = 0;
  int last_end = 0;

  memset(result, 0, sizeof(*result));
  if (fate)
    for (int i = 0; i < num_sent; i++) fate[i] = SBY_AGG_IGNORED;

  for (int k = 0; k < num_periods; k++) {
    long long clear = clear_cycle[k];
    int state = DATA_WAIT_MARKER;
    int in_test = 0;
    int uncertain = 0;
    int i = last_end;

    while (i < num_sent && cycle[i] < set_cycle[k]) i++;
    for (; i < num_sent; i++) {
      uint64_t block = sent[i];
      uint64_t out;
      int kind = sby_model_agg_filter(input, sent_ctrl[i], block, &out);
      int verdict = SBY_AGG_IGNORED;
      int ns = (int)(block >> 63);
      int bit_clear;

      /* A bit set again while the input still forwards the stream of the
         clear never left it inactive, so the next period goes on without the
         start rule. */
      while (k + 1 < num_periods && clear >= 0 && cycle[i] >= set_cycle[k + 1] - 1 &&
             state == DATA_FORWARD && !cut_owed) {
        k++;
        clear = clear_cycle[k];
      }
      bit_clear = clear >= 0 && cycle[i] >= clear - 1;

      /* After the clear the port is taken while a stream is forwarded or a
         cut is owed. The cycle the cut is written is not seen, so blocks
         that meet an owed cut may or may not be taken. */
      if (clear >= 0 && cycle[i] >= clear) {
        if (cut_owed)
          uncertain = 1;
        else if (state != DATA_FORWARD)
          break;
      }

      switch (kind) {
        case SBY_AGG_TEST:
          in_test = 1;
          break;
        case SBY_AGG_ERROR:
          if (!uncertain) {
            result->errors++;
            verdict = SBY_AGG_COUNTED_ERROR;
          }
          break;
        case SBY_AGG_CONTROL:
          if (block_type(block) == CTRL_MARKER) in_test = 0;
          if (state == DATA_WAIT_MARKER) state = DATA_WAIT_START;
          walk_take_cut(&walk, &cut_owed);
          if (walk_next_is(&walk, 1, out))
            verdict = SBY_AGG_FORWARDED;
          else if (uncertain)
            result->uncertain++;
          else
            verdict = SBY_AGG_DROPPED;
          break;
        case SBY_AGG_DATA:
          if (in_test || state == DATA_WAIT_MARKER) break;
          if (ns && bit_clear) {
            state = DATA_WAIT_START;
          } else if (ns) {
            walk_take_cut(&walk, &cut_owed);
            if (walk_next_is(&walk, 0, block)) {
              if (cut_owed)
                walk_fail(&walk, i, "stream start forwarded ahead of its cut");
              verdict = SBY_AGG_FORWARDED;
              state = DATA_FORWARD;
            } else {
              verdict = SBY_AGG_DROPPED;
              state = DATA_DROP;
            }
          } else if (state == DATA_FORWARD) {
            if (walk_next_is(&walk, 0, block)) {
              verdict = SBY_AGG_FORWARDED;
            } else {
              verdict = SBY_AGG_DROPPED;
              state = DATA_DROP;
              cut_owed = 1;
            }
          } else if (state == DATA_DROP) {
            if (uncertain)
              result->uncertain++;
            else
              verdict = SBY_AGG_DROPPED;
            if (walk_next_is(&walk, 0, block)) {
              walk_fail(&walk, i, "block forwarded after its stream was dropped");
              walk.pos++;
            }
          } else if (walk_next_is(&walk, 0, block)) {
            walk_fail(&walk, i, "block forwarded ahead of a stream start");
            walk.pos++;
          }
          break;
        default:
          break;
      }

      if (verdict == SBY_AGG_FORWARDED) {
        walk.pos++;
        result->forwarded++;
      } else if (verdict == SBY_AGG_DROPPED) {
        result->missing++;
      }
      if (fate) fate[i] = verdict;

      /* the input waits for a stream start it will never take */
      if (kind == SBY_AGG_DATA && ns && bit_clear && !in_test &&
          (uncertain || !cut_owed)) {
        i++;
        break;
      }
    }
    last_end = i;
  }

  walk_take_cut(&walk, &cut_owed);
  if (cut_owed) walk_fail(&walk, num_sent, "owed cut never seen");
  if (walk.pos < num_seen) {
    char what[96];
    snprintf(what, sizeof(what),
             "%d seen blocks match no sent block, first %d %016llx",
             num_seen - walk.pos, seen_ctrl[walk.pos],
             (unsigned long long)seen[walk.pos]);
    walk_fail(&walk, num_sent, what);
  }
  return result->mismatches;
}

/* NEIGHBOR CHIPS */
#define NB_EVENT_QUEUE 64
#define NB_MATRIX 384
#define NB_MAX_SIZES 16
#define NB_TEST_MAX 40
#define NB_SLOT_CYCLES 4
#define FMT_CHOSEN (FMT_TREE | FMT_TOT_EN | FMT_TS_EN)
#define FMT_DECODE (FMT_CHOSEN | FMT_CHIPID_EN | (0x3 << FMT_CHIP_ID_LSB))
#define FMT_RESET FMT_TOT_EN
#define IDLE_BLOCK ((uint64_t)CTRL_IDLE << CTRL_TYPE_LSB)
#define READBACK_ADDR_LSB 48
#define READBACK_DATA_LSB 32

typedef struct {
  int tag;
  int ts;
  int truncated;
  int first_region;
  int num_regions;
  int stream;
} nb_event_t;

typedef struct {
  int format;
  int first_event;
  int num_events;
  int num_blocks;
  int fate;
} nb_stream_t;

typedef struct {
  uint64_t data;
  int ctrl;
  int stream;
} nb_block_t;

typedef struct {
  uint64_t rng;
  int chip_id;
  int next_format;   /* format of the next stream */
  int queued_format; /* format of the newest marker queued */
  int dealt_format;  /* format of the newest marker sent */

  /* workload */
  double occupancy;
  int events_per_stream;
  int hit_limit;
  double trigger_rate;
  int size[NB_MAX_SIZES];
  int num_sizes;
  double gap_rate;
  double readback_rate;
  double format_rate;
  double test_rate;

  /* lane */
  int started;
  int has_sent;
  long long cycle;
  long long last_block;
  int last_valid;
  uint64_t last_data;
  int last_ctrl;

  /* triggers waiting for a stream */
  int tag;
  int wait_ts[NB_EVENT_QUEUE];
  int wait_head;
  int wait_count;
  int refused;

  nb_block_t *queue;
  int queue_head;
  int queue_len;
  int queue_cap;
  uint64_t *readback;
  int readback_head;
  int readback_len;
  int readback_cap;

  /* link test */
  int test_pending;
  int test_code;
  int test_word;
  int test_length;
  int in_test;
  int test_left;
  uint64_t test_index;

  /* what went out, idle blocks only counted */
  uint64_t *sent;
  int *sent_ctrl;
  int *sent_stream;
  long long *sent_cycle;
  int *fate;
  int num_sent;
  int sent_cap;
  int num_idle;

  nb_event_t *event;
  int num_events;
  int event_cap;
  region_t *region;
  int num_regions;
  int region_cap;
  nb_stream_t *stream;
  int num_streams;
  int stream_cap;

  /* hit generation */
  uint16_t hitmap[SBY_MAX_REGIONS];
  uint64_t tot[SBY_MAX_REGIONS];
  int touched[SBY_MAX_REGIONS];
  int num_touched;
} nb_t;

static nb_t nb_chip[SBY_NB_MAX];

static void *grow(void *ptr, int *cap, int need, size_t size) {
  int new_cap;
  if (need <= *cap) return ptr;
  new_cap = *cap ? *cap : 256;
  while (new_cap < need) new_cap *= 2;
  ptr = realloc(ptr, size * (size_t)new_cap);
  if (!ptr) abort();
  *cap = new_cap;
  return ptr;
}

static nb_t *nb_get(int n) {
  return n >= 0 && n < SBY_NB_MAX ? &nb_chip[n] : NULL;
}

static uint64_t nb_rand(nb_t *nb) {
  uint64_t x = nb->rng;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  nb->rng = x;
  return x * 0x2545f4914f6cdd1dull;
}

static double nb_uniform(nb_t *nb) {
  return (double)(nb_rand(nb) >> 11) * (1.0 / 9007199254740992.0);
}

static int nb_below(nb_t *nb, int limit) {
  return limit > 0 ? (int)(nb_rand(nb) % (uint64_t)limit) : 0;
}

static int nb_draw(nb_t *nb, double rate) {
  return rate > 0.0 && nb_uniform(nb) < rate;
}

static int nb_format_of(const nb_t *nb, int format) {
  return (format & FMT_CHOSEN) | FMT_CHIPID_EN | nb->chip_id << FMT_CHIP_ID_LSB;
}

static uint64_t marker_block(int format) {
  return (uint64_t)CTRL_MARKER << CTRL_TYPE_LSB | (uint64_t)(format & 0xff);
}

static void nb_queue(nb_t *nb, uint64_t data, int ctrl, int stream) {
  if (nb->queue_len == 0) nb->queue_head = 0;
  nb->queue = (nb_block_t *)grow(nb->queue, &nb->queue_cap,
                                 nb->queue_head + nb->queue_len + 1,
                                 sizeof(nb_block_t));
  nb->queue[nb->queue_head + nb->queue_len] = (nb_block_t){data, ctrl, stream};
  nb->queue_len++;
}

static void nb_queue_marker(nb_t *nb, int format) {
  nb_queue(nb, marker_block(format), 1, -1);
  nb->queued_format = format;
}

void sby_model_nb_init(int n, uint64_t seed, int chip_id, int format) {
  nb_t *nb = nb_get(n);
  if (!nb) return;
  free(nb->queue);
  free(nb->readback);
  free(nb->sent);
  free(nb->sent_ctrl);
  free(nb->sent_stream);
  free(nb->sent_cycle);
  free(nb->fate);
  free(nb->event);
  free(nb->region);
  free(nb->stream);
  memset(nb, 0, sizeof(*nb));

  nb->rng = (seed + 1) * 0x9e3779b97f4a7c15ull + (uint64_t)n + 1;
  if (!nb->rng) nb->rng = 1;
  nb->chip_id = chip_id & 0x3;
  nb->next_format = nb_format_of(nb, format);
  nb->dealt_format = FMT_RESET;
  nb->events_per_stream = SBY_MAX_EVENTS_PER_STREAM;
  nb->size[0] = 1;
  nb->size[1] = 2;
  nb->size[2] = 3;
  nb->size[3] = 5;
  nb->size[4] = 10;
  nb->num_sizes = 5;

  /* the chip was configured away from its reset format */
  nb_queue_marker(nb, nb->next_format);
}

void sby_model_nb_workload(int n, double occupancy, int events_per_stream,
                           int hit_limit, double trigger_rate) {
  nb_t *nb = nb_get(n);
  if (!nb) return;
  nb->occupancy = occupancy;
  nb->events_per_stream =
      events_per_stream < 1 ? 1
      : events_per_stream > SBY_MAX_EVENTS_PER_STREAM ? SBY_MAX_EVENTS_PER_STREAM
                                                      : events_per_stream;
  nb->hit_limit = hit_limit > 0 ? hit_limit : 0;
  nb->trigger_rate = trigger_rate;
}

void sby_model_nb_cluster_sizes_clear(int n) {
  nb_t *nb = nb_get(n);
  if (nb) nb->num_sizes = 0;
}

void sby_model_nb_cluster_size_add(int n, int size) {
  nb_t *nb = nb_get(n);
  if (nb && size > 0 && nb->num_sizes < NB_MAX_SIZES)
    nb->size[nb->num_sizes++] = size;
}

void sby_model_nb_traffic(int n, double gap_rate, double readback_rate,
                          double format_rate, double test_rate) {
  nb_t *nb = nb_get(n);
  if (!nb) return;
  nb->gap_rate = gap_rate;
  nb->readback_rate = readback_rate;
  nb->format_rate = format_rate;
  nb->test_rate = test_rate;
}

static void nb_accept_trigger(nb_t *nb, long long cycle) {
  if (nb->wait_count >= NB_EVENT_QUEUE) {
    nb->refused++;
    return;
  }
  nb->wait_ts[(nb->wait_head + nb->wait_count) % NB_EVENT_QUEUE] =
      (int)(cycle & 0xffff);
  nb->wait_count++;
}

void sby_model_nb_trigger(int n) {
  nb_t *nb = nb_get(n);
  if (nb) nb_accept_trigger(nb, nb->cycle);
}

void sby_model_nb_set_format(int n, int format) {
  nb_t *nb = nb_get(n);
  if (nb) nb->next_format = nb_format_of(nb, format);
}

static uint64_t readback_block(int addr, int data) {
  return (uint64_t)CTRL_READBACK << CTRL_TYPE_LSB |
         (uint64_t)(addr & 0xff) << READBACK_ADDR_LSB |
         (uint64_t)(data & 0xffff) << READBACK_DATA_LSB;
}

void sby_model_nb_readback(int n, int addr, int data) {
  nb_t *nb = nb_get(n);
  if (!nb) return;
  if (nb->readback_len == 0) nb->readback_head = 0;
  nb->readback = (uint64_t *)grow(nb->readback, &nb->readback_cap,
                                  nb->readback_head + nb->readback_len + 1,
                                  sizeof(uint64_t));
  nb->readback[nb->readback_head + nb->readback_len++] =
      readback_block(addr, data);
}

void sby_model_nb_link_test(int n, int code, int word, int length) {
  nb_t *nb = nb_get(n);
  if (!nb) return;
  nb->test_pending = 1;
  nb->test_code = code < SBY_LINK_PRBS7 || code > SBY_LINK_COUNTER ? SBY_LINK_PRBS7
                                                                  : code;
  nb->test_word = word & 0xffff;
  nb->test_length = length < 0 ? 0 : length;
}

/* Clusters along eta (rows) or phi (columns) around random centres, as the
   testbench's hit generator draws them */
static void nb_add_pixel(nb_t *nb, int row, int column, int tot) {
  int number;
  int pixel;
  if (row < 0 || row >= NB_MATRIX || column < 0 || column >= NB_MATRIX) return;
  number = (column / 8) * SBY_MAX_QROW + row / 2;
  pixel = (row % 2) * 8 + column % 8;
  if ((nb->hitmap[number] >> pixel) & 1) return;
  if (!nb->hitmap[number]) nb->touched[nb->num_touched++] = number;
  nb->hitmap[number] |= (uint16_t)(1u << pixel);
  nb->tot[number] |= (uint64_t)(tot & 0xf) << (TOT_W * pixel);
}

static int int_order(const void *a, const void *b) {
  return *(const int *)a - *(const int *)b;
}

static void nb_make_hits(nb_t *nb) {
  double mean_size = 0.0;
  double mean_clusters;
  int clusters;

  for (int t = 0; t < nb->num_touched; t++) {
    nb->hitmap[nb->touched[t]] = 0;
    nb->tot[nb->touched[t]] = 0;
  }
  nb->num_touched = 0;
  if (nb->occupancy <= 0.0 || nb->num_sizes == 0) return;

  for (int s = 0; s < nb->num_sizes; s++) mean_size += nb->size[s];
  mean_size /= nb->num_sizes;
  mean_clusters = nb->occupancy * NB_MATRIX * NB_MATRIX / mean_size;
  clusters = (int)mean_clusters;
  if (nb_uniform(nb) < mean_clusters - clusters) clusters++;

  for (int c = 0; c < clusters; c++) {
    int size = nb->size[nb_below(nb, nb->num_sizes)];
    int along_eta = nb_below(nb, 2);
    int row = nb_below(nb, NB_MATRIX);
    int column = nb_below(nb, NB_MATRIX);
    for (int i = 0; i < size; i++) {
      if (along_eta)
        nb_add_pixel(nb, row + i - size / 2, column, nb_below(nb, 16));
      else
        nb_add_pixel(nb, row, column + i - size / 2, nb_below(nb, 16));
    }
  }
  qsort(nb->touched, (size_t)nb->num_touched, sizeof(int), int_order);
}

static void nb_form_stream(nb_t *nb) {
  int count = nb->wait_count < nb->events_per_stream ? nb->wait_count
                                                     : nb->events_per_stream;
  int format;
  int blocks;
  int s = nb->num_streams;
  enc_t *saved = enc;

  if (nb_draw(nb, nb->format_rate))
    nb->next_format = nb_format_of(nb, nb_below(nb, 256));
  format = nb->next_format;
  if (format != nb->queued_format) nb_queue_marker(nb, format);

  nb->stream = (nb_stream_t *)grow(nb->stream, &nb->stream_cap, s + 1,
                                   sizeof(nb_stream_t));
  nb->stream[s] = (nb_stream_t){format, nb->num_events, count, 0, 0};
  nb->num_streams++;

  enc = &enc_slot[1];
  sby_model_enc_stream_begin_ts(format & FMT_TREE, format & FMT_TOT_EN, 1,
                                nb->chip_id, nb->hit_limit, format & FMT_TS_EN);
  for (int e = 0; e < count; e++) {
    nb_event_t *event;
    int hits = 0;
    int ts = nb->wait_ts[nb->wait_head];

    nb->wait_head = (nb->wait_head + 1) % NB_EVENT_QUEUE;
    nb->wait_count--;
    nb_make_hits(nb);

    nb->event = (nb_event_t *)grow(nb->event, &nb->event_cap,
                                   nb->num_events + 1, sizeof(nb_event_t));
    event = &nb->event[nb->num_events++];
    event->tag = nb->tag;
    event->ts = format & FMT_TS_EN ? ts : -1;
    event->first_region = nb->num_regions;
    event->num_regions = 0;
    event->stream = s;
    nb->tag = (nb->tag + 1) & 0xff;

    sby_model_enc_event_begin_ts(event->tag, ts);
    for (int t = 0; t < nb->num_touched; t++) {
      int number = nb->touched[t];
      int ccol = number / SBY_MAX_QROW + 1;
      int qrow = number % SBY_MAX_QROW;
      region_t *region;
      sby_model_enc_region(ccol, qrow, nb->hitmap[number], nb->tot[number]);

      /* the expected event keeps what survives the hit limit */
      hits += popcount16(nb->hitmap[number]);
      if (nb->hit_limit > 0 && hits > nb->hit_limit) continue;
      nb->region = (region_t *)grow(nb->region, &nb->region_cap,
                                    nb->num_regions + 1, sizeof(region_t));
      region = &nb->region[nb->num_regions++];
      *region = (region_t){ccol, qrow, nb->hitmap[number],
                           format & FMT_TOT_EN ? nb->tot[number] : 0,
                           nb->num_events - 1};
      event->num_regions++;
    }
    event->truncated = sby_model_enc_event_end(0);
  }
  blocks = sby_model_enc_stream_end();
  nb->stream[s].num_blocks = blocks;
  for (int b = 0; b < blocks; b++)
    nb_queue(nb, sby_model_enc_get_block(b), 0, s);
  enc = saved;
}

/* The neighbor's next block in its one-lane deal */
static int nb_next(nb_t *nb, uint64_t *data, int *stream) {
  int head_is_marker = nb->queue_len > 0 && nb->queue[nb->queue_head].ctrl;

  *stream = -1;
  if (nb->in_test) {
    if (nb->test_left > 0) {
      *data = sby_model_link_block(nb->test_code, nb->test_word, nb->test_index++);
      nb->test_left--;
      return 0;
    }
    nb->in_test = 0;
    *data = marker_block(nb->dealt_format);
    return 1;
  }

  /* a test never starts while a format change is under way */
  if (!head_is_marker && (nb->test_pending || nb_draw(nb, nb->test_rate))) {
    if (!nb->test_pending) {
      nb->test_code = SBY_LINK_PRBS7 + nb_below(nb, SBY_LINK_COUNTER);
      nb->test_word = nb_below(nb, 0x10000);
      nb->test_length = 1 + nb_below(nb, NB_TEST_MAX);
    }
    nb->test_pending = 0;
    nb->in_test = 1;
    nb->test_left = nb->test_length;
    nb->test_index = 0;
    *data = sby_model_link_start_block(nb->test_code, nb->test_word);
    return 1;
  }

  if (nb->readback_len > 0) {
    *data = nb->readback[nb->readback_head++];
    nb->readback_len--;
    return 1;
  }
  if (nb_draw(nb, nb->readback_rate)) {
    *data = readback_block(nb_below(nb, 0x40), nb_below(nb, 0x10000));
    return 1;
  }

  if (nb->queue_len == 0 && nb->wait_count > 0) nb_form_stream(nb);
  if (nb->queue_len > 0) {
    nb_block_t *block = &nb->queue[nb->queue_head++];
    nb->queue_len--;
    *data = block->data;
    *stream = block->stream;
    if (block->ctrl) nb->dealt_format = (int)(block->data & 0xff);
    return block->ctrl;
  }

  *data = IDLE_BLOCK;
  return 1;
}

static void nb_log(nb_t *nb, uint64_t data, int ctrl, int stream,
                   long long cycle) {
  int i = nb->num_sent;
  int cap = nb->sent_cap;
  if (ctrl && data == IDLE_BLOCK) {
    nb->num_idle++;
    return;
  }
  if (i + 1 > cap) {
    int c = cap;
    nb->sent = (uint64_t *)grow(nb->sent, &c, i + 1, sizeof(uint64_t));
    c = cap;
    nb->sent_ctrl = (int *)grow(nb->sent_ctrl, &c, i + 1, sizeof(int));
    c = cap;
    nb->sent_stream = (int *)grow(nb->sent_stream, &c, i + 1, sizeof(int));
    c = cap;
    nb->sent_cycle =
        (long long *)grow(nb->sent_cycle, &c, i + 1, sizeof(long long));
    nb->sent_cap = c;
  }
  nb->sent[i] = data;
  nb->sent_ctrl[i] = ctrl;
  nb->sent_stream[i] = stream;
  nb->sent_cycle[i] = cycle;
  nb->num_sent++;
}

static void nb_advance(nb_t *nb, long long cycle) {
  long long t = nb->started ? nb->cycle + 1 : cycle;
  for (; t <= cycle; t++)
    if (nb_draw(nb, nb->trigger_rate)) nb_accept_trigger(nb, t);
  nb->cycle = cycle;
  nb->started = 1;
}

static int nb_send(nb_t *nb, uint64_t *data, int *ctrl) {
  int stream;
  *ctrl = nb_next(nb, data, &stream);
  nb_log(nb, *data, *ctrl, stream, nb->cycle);
  nb->has_sent = 1;
  nb->last_block = nb->cycle;
  return 1;
}

int sby_model_nb_cycle(int n, long long cycle, uint64_t *data, int *ctrl) {
  nb_t *nb = nb_get(n);
  *data = 0;
  *ctrl = 0;
  if (!nb) return 0;
  if (nb->started && cycle == nb->cycle) {
    *data = nb->last_data;
    *ctrl = nb->last_ctrl;
    return nb->last_valid;
  }
  if (nb->started && cycle < nb->cycle) return 0;

  nb_advance(nb, cycle);
  nb->last_valid = 0;
  if ((!nb->has_sent || cycle - nb->last_block >= NB_SLOT_CYCLES) &&
      !nb_draw(nb, nb->gap_rate))
    nb->last_valid = nb_send(nb, data, ctrl);
  nb->last_data = nb->last_valid ? *data : 0;
  nb->last_ctrl = nb->last_valid ? *ctrl : 0;
  *data = nb->last_data;
  *ctrl = nb->last_ctrl;
  return nb->last_valid;
}

int sby_model_nb_next_block(int n, uint64_t *data) {
  nb_t *nb = nb_get(n);
  int ctrl = 0;
  long long cycle;
  *data = 0;
  if (!nb) return 0;
  cycle = !nb->started ? 0
          : nb->has_sent && nb->last_block + NB_SLOT_CYCLES > nb->cycle
              ? nb->last_block + NB_SLOT_CYCLES
              : nb->cycle + 1;
  nb_advance(nb, cycle);
  nb_send(nb, data, &ctrl);
  nb->last_valid = 1;
  nb->last_data = *data;
  nb->last_ctrl = ctrl;
  return ctrl;
}

int sby_model_nb_num_sent(int n) {
  nb_t *nb = nb_get(n);
  return nb ? nb->num_sent : 0;
}

int sby_model_nb_get_sent(int n, int index, uint64_t *data, long long *cycle) {
  nb_t *nb = nb_get(n);
  *data = 0;
  *cycle = -1;
  if (!nb || index < 0 || index >= nb->num_sent) return -1;
  *data = nb->sent[index];
  *cycle = nb->sent_cycle[index];
  return nb->sent_ctrl[index];
}

int sby_model_nb_sent_index(int n, long long cycle) {
  nb_t *nb = nb_get(n);
  int low = 0;
  int high;
  if (!nb) return 0;
  high = nb->num_sent;
  while (low < high) {
    int mid = (low + high) / 2;
    if (nb->sent_cycle[mid] < cycle)
      low = mid + 1;
    else
      high = mid;
  }
  return low;
}

int sby_model_nb_num_idle(int n) {
  nb_t *nb = nb_get(n);
  return nb ? nb->num_idle : 0;
}

int sby_model_nb_format(int n) {
  nb_t *nb = nb_get(n);
  return nb ? nb->queued_format : 0;
}

int sby_model_nb_refused(int n) {
  nb_t *nb = nb_get(n);
  return nb ? nb->refused : 0;
}

int sby_model_nb_num_streams(int n) {
  nb_t *nb = nb_get(n);
  return nb ? nb->num_streams : 0;
}

int sby_model_nb_stream_format(int n, int s) {
  nb_t *nb = nb_get(n);
  return nb && s >= 0 && s < nb->num_streams ? nb->stream[s].format : -1;
}

int sby_model_nb_num_events(int n) {
  nb_t *nb = nb_get(n);
  return nb ? nb->num_events : 0;
}

void sby_model_nb_get_event(int n, int ev, int *tag, int *ts, int *truncated,
                            int *num_regions, int *stream) {
  nb_t *nb = nb_get(n);
  static const nb_event_t none = {0, -1, 0, 0, 0, -1};
  const nb_event_t *event =
      nb && ev >= 0 && ev < nb->num_events ? &nb->event[ev] : &none;
  *tag = event->tag;
  *ts = event->ts;
  *truncated = event->truncated;
  *num_regions = event->num_regions;
  *stream = event->stream;
}

void sby_model_nb_get_region(int n, int ev, int r, int *ccol, int *qrow,
                             int *hitmap, uint64_t *tot) {
  nb_t *nb = nb_get(n);
  static const region_t none = {0, 0, 0, 0, -1};
  const region_t *region = &none;
  if (nb && ev >= 0 && ev < nb->num_events && r >= 0 &&
      r < nb->event[ev].num_regions)
    region = &nb->region[nb->event[ev].first_region + r];
  *ccol = region->ccol;
  *qrow = region->qrow;
  *hitmap = region->hitmap;
  *tot = region->tot;
}

/* RECEIVER */
typedef struct {
  uint64_t *block;
  int *ctrl;
  int num;
  int cap;
} block_list_t;

static struct {
  int ready;
  int initial_format[SBY_NUM_AGG]; /* -1 unknown */
  block_list_t seen[SBY_NUM_AGG];
  int cuts[SBY_NUM_AGG];
  int unfiled;
  int errors;
  char message[256];
} rx;

static void list_add(block_list_t *list, int ctrl, uint64_t block) {
  int cap = list->cap;
  list->block = (uint64_t *)grow(list->block, &cap, list->num + 1,
                                 sizeof(uint64_t));
  cap = list->cap;
  list->ctrl = (int *)grow(list->ctrl, &cap, list->num + 1, sizeof(int));
  list->cap = cap;
  list->block[list->num] = block;
  list->ctrl[list->num] = ctrl;
  list->num++;
}

static void dec_select(int chip) { dec = &dec_slot[chip]; }

static int rx_chip(int chip) { return chip >= 0 && chip < RX_CHIPS; }

static int rx_fail(int code, uint64_t block, const char *what) {
  if (rx.errors++ == 0)
    snprintf(rx.message, sizeof(rx.message), "block %016llx: %s",
             (unsigned long long)block, what);
  return code;
}

void sby_model_rx_reset(void) {
  for (int c = RX_CHIPS - 1; c >= 0; c--) {
    dec_select(c);
    sby_model_dec_reset();
    dec->format_known = c == 0;
  }
  for (int i = 0; i < SBY_NUM_AGG; i++) {
    free(rx.seen[i].block);
    free(rx.seen[i].ctrl);
  }
  memset(&rx, 0, sizeof(rx));
  for (int i = 0; i < SBY_NUM_AGG; i++) rx.initial_format[i] = -1;
  rx.ready = 1;
}

static void rx_start(void) {
  if (!rx.ready) sby_model_rx_reset();
}

static void rx_set_format(int chip, int format) {
  dec_select(chip);
  if (!dec->ready) sby_model_dec_reset();
  sby_model_dec_marker(marker_block(format));
  dec_select(0);
}

void sby_model_rx_format(int chip, int format) {
  rx_start();
  if (!rx_chip(chip)) return;
  rx_set_format(chip, format);
  if (chip > 0) rx.initial_format[chip - 1] = format & 0xff;
}

/* The open stream of a chip is dropped with every event it has given */
static int rx_cut(int input, uint64_t block) {
  dec_t *chip = &dec_slot[1 + input];
  rx.cuts[input]++;
  if (!chip->current) return rx_fail(SBY_RX_ERR_NO_OPEN, block, "cut with no open stream");
  chip->num_events = chip->event_base;
  chip->num_regions = chip->region_base;
  chip->num_streams = chip->stream_base;
  chip->open = 0;
  chip->resync = 0;
  chip->event_open = 0;
  chip->current = 0;
  chip->num_cut++;
  return 0;
}

static int rx_control(uint64_t block) {
  int type = block_type(block);

  switch (type) {
    case CTRL_MARKER:
      rx_set_format(0, (int)(block & 0xff));
      return 0;
    case CTRL_READBACK:
    case CTRL_IDLE:
      return 0;
    case CTRL_CUT: {
      int input = (int)(block & AGG_INPUT_MASK);
      if ((block & BELOW_TYPE & ~AGG_INPUT_MASK) || input >= SBY_NUM_AGG)
        return rx_fail(SBY_RX_ERR_CUT, block, "malformed cut block");
      list_add(&rx.seen[input], 1, block);
      return rx_cut(input, block);
    }
    default:
      break;
  }

  for (int input = 0; input < SBY_NUM_AGG; input++) {
    if (type == sby_model_agg_type(input, CTRL_READBACK)) {
      list_add(&rx.seen[input], 1, block);
      return 0;
    }
    if (type == sby_model_agg_type(input, CTRL_MARKER)) {
      list_add(&rx.seen[input], 1, block);
      rx_set_format(1 + input, (int)(block & 0xff));
      return 0;
    }
  }
  return rx_fail(SBY_RX_ERR_TYPE, block, "control type of no source");
}

int sby_model_rx_block(int ctrl, uint64_t block) {
  int chip = 0;
  int result;

  rx_start();
  if (ctrl) return rx_control(block);

  if (dec_slot[0].chipid_en) {
    int chip_id = (int)(block >> PAYLOAD_CHIPID_W) & 0x3;
    if (chip_id != dec_slot[0].chip_id_cfg) {
      chip = -1;
      for (int input = 0; input < SBY_NUM_AGG; input++) {
        const dec_t *slot = &dec_slot[1 + input];
        if (slot->format_known && slot->chipid_en &&
            slot->chip_id_cfg == chip_id) {
          chip = 1 + input;
          break;
        }
      }
      if (chip < 0) {
        rx.unfiled++;
        return rx_fail(SBY_RX_ERR_UNFILED, block, "data block of no known chip");
      }
      list_add(&rx.seen[chip - 1], 0, block);
    }
  }

  dec_select(chip);
  result = sby_model_dec_block(block);
  dec_select(0);
  return result;
}

void sby_model_rx_flush(void) {
  rx_start();
  for (int c = RX_CHIPS - 1; c >= 0; c--) {
    dec_select(c);
    sby_model_dec_flush();
  }
}

int sby_model_rx_num_events(int chip) {
  int count;
  if (!rx_chip(chip)) return 0;
  dec_select(chip);
  count = sby_model_dec_num_events();
  dec_select(0);
  return count;
}

void sby_model_rx_get_event(int chip, int ev, int *tag, int *truncated,
                            int *num_regions, int *stream,
                            int *first_in_stream) {
  dec_select(rx_chip(chip) ? chip : 0);
  sby_model_dec_get_event(rx_chip(chip) ? ev : -1, tag, truncated, num_regions,
                          stream, first_in_stream);
  dec_select(0);
}

int sby_model_rx_get_event_ts(int chip, int ev) {
  int ts;
  if (!rx_chip(chip)) return -1;
  dec_select(chip);
  ts = sby_model_dec_get_event_ts(ev);
  dec_select(0);
  return ts;
}

void sby_model_rx_get_region(int chip, int ev, int r, int *ccol, int *qrow,
                             int *hitmap, uint64_t *tot) {
  dec_select(rx_chip(chip) ? chip : 0);
  sby_model_dec_get_region(rx_chip(chip) ? ev : -1, r, ccol, qrow, hitmap, tot);
  dec_select(0);
}

int sby_model_rx_num_streams(int chip) {
  return rx_chip(chip) ? dec_slot[chip].num_streams : 0;
}

int sby_model_rx_stream_chip_id(int chip, int s) {
  return rx_chip(chip) && s >= 0 && s < dec_slot[chip].num_streams
             ? dec_slot[chip].stream[s].chip_id
             : 0;
}

int sby_model_rx_stream_error(int chip, int s) {
  return rx_chip(chip) && s >= 0 && s < dec_slot[chip].num_streams
             ? dec_slot[chip].stream[s].error
             : 0;
}

int sby_model_rx_dec_errors(int chip) {
  return rx_chip(chip) ? dec_slot[chip].errors : 0;
}

int sby_model_rx_num_seen(int input) {
  return input >= 0 && input < SBY_NUM_AGG ? rx.seen[input].num : 0;
}

int sby_model_rx_get_seen(int input, int index, uint64_t *block) {
  *block = 0;
  if (input < 0 || input >= SBY_NUM_AGG || index < 0 ||
      index >= rx.seen[input].num)
    return -1;
  *block = rx.seen[input].block[index];
  return rx.seen[input].ctrl[index];
}

int sby_model_rx_num_cuts(int input) {
  return input >= 0 && input < SBY_NUM_AGG ? rx.cuts[input] : 0;
}

int sby_model_rx_unfiled(void) { return rx.unfiled; }

int sby_model_rx_errors(void) { return rx.errors; }

const char *sby_model_rx_message(void) { return rx.message; }

/* NEIGHBOR CHECKS */
#define AGG_MAX_PERIODS 64

static struct {
  long long set_cycle[AGG_MAX_PERIODS];
  long long clear_cycle[AGG_MAX_PERIODS];
  int num_periods;
  int checked[SBY_NB_MAX]; /* input + 1 of the last check */
  char message[256];
} agg;

void sby_model_agg_period_add(long long set_cycle, long long clear_cycle) {
  if (agg.num_periods >= AGG_MAX_PERIODS) return;
  agg.set_cycle[agg.num_periods] = set_cycle;
  agg.clear_cycle[agg.num_periods] = clear_cycle;
  agg.num_periods++;
}

/* Stream fates follow from the fates of their blocks. The receiver decodes a
   stream in the format of the newest marker it was given for the input. */
static void agg_stream_fates(nb_t *nb, int input) {
  int assumed = rx.initial_format[input];
  int forwarded = 0;

  for (int s = 0; s < nb->num_streams; s++)
    nb->stream[s].fate = SBY_AGG_STREAM_OUTSIDE;
  for (int i = 0; i < nb->num_sent; i++) {
    int s = nb->sent_stream[i];
    nb_stream_t *stream;
    if (nb->sent_ctrl[i]) {
      if (block_type(nb->sent[i]) == CTRL_MARKER &&
          nb->fate[i] == SBY_AGG_FORWARDED)
        assumed = (int)(nb->sent[i] & 0xff);
      continue;
    }
    if (s < 0) continue;
    stream = &nb->stream[s];
    if (nb->sent[i] & BLOCK_NS) {
      forwarded = 0;
      if (nb->fate[i] == SBY_AGG_FORWARDED)
        stream->fate = assumed >= 0 && ((assumed ^ stream->format) & FMT_DECODE) == 0
                           ? SBY_AGG_STREAM_DELIVERED
                           : SBY_AGG_STREAM_FORMAT_LOST;
      else if (nb->fate[i] == SBY_AGG_DROPPED)
        stream->fate = SBY_AGG_STREAM_DROPPED;
    } else if (nb->fate[i] != SBY_AGG_FORWARDED &&
               (stream->fate == SBY_AGG_STREAM_DELIVERED ||
                stream->fate == SBY_AGG_STREAM_FORMAT_LOST)) {
      stream->fate = SBY_AGG_STREAM_CUT;
    }
    if (nb->fate[i] == SBY_AGG_FORWARDED) forwarded++;
  }

  /* a stream still being sent at the end of the log */
  for (int s = nb->num_streams - 1; s >= 0; s--) {
    nb_stream_t *stream = &nb->stream[s];
    if (stream->fate == SBY_AGG_STREAM_OUTSIDE) continue;
    if ((stream->fate == SBY_AGG_STREAM_DELIVERED ||
         stream->fate == SBY_AGG_STREAM_FORMAT_LOST) &&
        forwarded < stream->num_blocks)
      stream->fate = SBY_AGG_STREAM_IN_FLIGHT;
    break;
  }
}

int sby_model_agg_check(int n, int input, long long set_cycle,
                        long long clear_cycle, sby_agg_result_t *result) {
  nb_t *nb = nb_get(n);
  long long period_set[AGG_MAX_PERIODS];
  long long period_clear[AGG_MAX_PERIODS];
  int periods = 1;
  int cap = 0;

  memset(result, 0, sizeof(*result));
  rx_start();
  if (!nb || input < 0 || input >= SBY_NUM_AGG) {
    result->mismatches = 1;
    snprintf(result->message, sizeof(result->message),
             "no neighbor %d or input %d", n, input);
    snprintf(agg.message, sizeof(agg.message), "%s", result->message);
    agg.num_periods = 0;
    return 1;
  }
  if (set_cycle >= 0) {
    period_set[0] = set_cycle;
    period_clear[0] = clear_cycle;
  } else {
    periods = agg.num_periods;
    memcpy(period_set, agg.set_cycle, sizeof(period_set));
    memcpy(period_clear, agg.clear_cycle, sizeof(period_clear));
  }
  agg.num_periods = 0;

  free(nb->fate);
  nb->fate = NULL;
  nb->fate = (int *)grow(nb->fate, &cap, nb->num_sent + 1, sizeof(int));
  sby_model_agg_check_blocks(input, nb->sent, nb->sent_ctrl, nb->sent_cycle,
                             nb->num_sent, rx.seen[input].block,
                             rx.seen[input].ctrl, rx.seen[input].num,
                             period_set, period_clear, periods, nb->fate,
                             result);
  agg_stream_fates(nb, input);
  agg.checked[n] = input + 1;
  snprintf(agg.message, sizeof(agg.message), "%s", result->message);
  return result->mismatches;
}

int sby_model_agg_stream_fate(int n, int s) {
  nb_t *nb = nb_get(n);
  return nb && s >= 0 && s < nb->num_streams ? nb->stream[s].fate : -1;
}

const char *sby_model_agg_message(void) { return agg.message; }

static void agg_mismatch(int *count, const char *what, int stream, int ev) {
  if ((*count)++ == 0)
    snprintf(agg.message, sizeof(agg.message),
             "neighbor stream %d, event %d: %s", stream, ev, what);
}

/* One event of a delivered stream against the one the receiver decoded */
static void agg_compare_event(const nb_t *nb, int chip, int ev, int decoded,
                              int *count) {
  const nb_event_t *want = &nb->event[ev];
  int tag, truncated, num_regions, stream, first;

  sby_model_rx_get_event(chip, decoded, &tag, &truncated, &num_regions, &stream,
                         &first);
  if (tag != want->tag) agg_mismatch(count, "tag differs", want->stream, ev);
  if (truncated != want->truncated)
    agg_mismatch(count, "truncation differs", want->stream, ev);
  if (sby_model_rx_get_event_ts(chip, decoded) != want->ts)
    agg_mismatch(count, "timestamp differs", want->stream, ev);
  if (num_regions != want->num_regions) {
    agg_mismatch(count, "region count differs", want->stream, ev);
    return;
  }
  for (int r = 0; r < num_regions; r++) {
    const region_t *region = &nb->region[want->first_region + r];
    int ccol, qrow, hitmap;
    uint64_t tot;
    sby_model_rx_get_region(chip, decoded, r, &ccol, &qrow, &hitmap, &tot);
    if (ccol != region->ccol || qrow != region->qrow ||
        hitmap != region->hitmap || tot != region->tot)
      agg_mismatch(count, "region differs", want->stream, ev);
  }
}

int sby_model_agg_compare_events(int n, int input, int *streams, int *events) {
  nb_t *nb = nb_get(n);
  int chip = 1 + input;
  int count = 0;
  int decoded_streams;
  int decoded_events;
  int next_event = 0;
  int d = 0;

  *streams = 0;
  *events = 0;
  if (!nb || input < 0 || input >= SBY_NUM_AGG || agg.checked[n] != input + 1) {
    snprintf(agg.message, sizeof(agg.message),
             "neighbor %d was not checked against input %d", n, input);
    return 1;
  }
  decoded_streams = sby_model_rx_num_streams(chip);
  decoded_events = sby_model_rx_num_events(chip);

  for (int s = 0; s < nb->num_streams; s++) {
    const nb_stream_t *stream = &nb->stream[s];
    int first_event = next_event;

    if (stream->fate != SBY_AGG_STREAM_DELIVERED &&
        stream->fate != SBY_AGG_STREAM_FORMAT_LOST &&
        stream->fate != SBY_AGG_STREAM_IN_FLIGHT)
      continue;
    if (d >= decoded_streams) {
      agg_mismatch(&count, "delivered stream never decoded", s, stream->first_event);
      break;
    }

    /* the decoder's events of stream d */
    while (next_event < decoded_events) {
      int tag, truncated, num_regions, owner, first;
      sby_model_rx_get_event(chip, next_event, &tag, &truncated, &num_regions,
                             &owner, &first);
      if (owner != d) break;
      next_event++;
    }

    if (stream->fate == SBY_AGG_STREAM_DELIVERED) {
      if (sby_model_rx_stream_error(chip, d))
        agg_mismatch(&count, "decoder error in a delivered stream", s,
                     stream->first_event);
      if (next_event - first_event != stream->num_events)
        agg_mismatch(&count, "event count differs", s, stream->first_event);
      else
        for (int e = 0; e < stream->num_events; e++)
          agg_compare_event(nb, chip, stream->first_event + e, first_event + e,
                            &count);
      (*events) += stream->num_events;
    }
    (*streams)++;
    d++;
  }
  if (count == 0 && d < decoded_streams)
    agg_mismatch(&count, "decoded streams beyond the delivered ones", d, -1);
  return count;
}

#include "sby_model.h"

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
static struct {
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
} enc;

void sby_model_enc_stream_begin(int tree, int tot_en, int chipid_en,
                                int chip_id, int hit_limit) {
  sby_model_enc_stream_begin_ts(tree, tot_en, chipid_en, chip_id, hit_limit, 0);
}

void sby_model_enc_stream_begin_ts(int tree, int tot_en, int chipid_en,
                                   int chip_id, int hit_limit, int ts_en) {
  enc.tree = tree != 0;
  enc.tot_en = tot_en != 0;
  enc.chipid_en = chipid_en != 0;
  enc.chip_id = chip_id & 0x3;
  enc.hit_limit = hit_limit > 0 ? hit_limit : 0;
  enc.ts_en = ts_en != 0;
  enc.num_events = 0;
  enc.in_event = 0;
  enc.num_regions = 0;
  enc.bits.len = 0;
}

void sby_model_enc_event_begin(int tag) { sby_model_enc_event_begin_ts(tag, 0); }

void sby_model_enc_event_begin_ts(int tag, int ts) {
  if (enc.in_event || enc.num_events >= SBY_MAX_EVENTS_PER_STREAM)
    enc.errors++;
  enc.in_event = 1;
  enc.tag = tag & 0xff;
  enc.ts = ts & 0xffff;
  enc.num_regions = 0;
}

void sby_model_enc_region(int ccol, int qrow, int hitmap, uint64_t tot) {
  region_t *last = enc.num_regions ? &enc.region[enc.num_regions - 1] : NULL;
  int in_order = !last || ccol > last->ccol ||
                 (ccol == last->ccol && qrow > last->qrow);

  hitmap &= 0xffff;
  if (!enc.in_event || ccol < 1 || ccol > SBY_MAX_CCOL || qrow < 0 ||
      qrow >= SBY_MAX_QROW || hitmap == 0 || !in_order ||
      enc.num_regions >= SBY_MAX_REGIONS) {
    enc.errors++;
    return;
  }
  enc.region[enc.num_regions].ccol = ccol;
  enc.region[enc.num_regions].qrow = qrow;
  enc.region[enc.num_regions].hitmap = hitmap;
  enc.region[enc.num_regions].tot = tot;
  enc.num_regions++;
}

int sby_model_enc_event_end(int truncated) {
  int kept = enc.num_regions;
  int hits = 0;

  /* hit limit */
  if (enc.hit_limit > 0) {
    for (int r = 0; r < enc.num_regions; r++) {
      hits += popcount16(enc.region[r].hitmap);
      if (hits > enc.hit_limit) {
        kept = r;
        break;
      }
    }
  }
  truncated = truncated || kept < enc.num_regions;

  /* tag */
  if (enc.num_events == 0)
    bits_put(&enc.bits, (uint64_t)enc.tag, TAG_W);
  else
    bits_put(&enc.bits, ITAG_FIELD | (uint64_t)enc.tag, ITAG_FIELD_W);
  if (enc.ts_en) bits_put(&enc.bits, (uint64_t)enc.ts, TS_W);

  /* region records */
  for (int r = 0; r < kept; r++) {
    const region_t *region = &enc.region[r];
    int first = r == 0 || enc.region[r - 1].ccol != region->ccol;
    int islast = r == kept - 1 || enc.region[r + 1].ccol != region->ccol;
    int neighbor = !first && region->qrow == enc.region[r - 1].qrow + 1;
    uint32_t code;
    uint64_t field;
    int len;

    if (first) bits_put(&enc.bits, (uint64_t)region->ccol, CCOL_W);
    bits_put(&enc.bits, (uint64_t)islast, 1);
    bits_put(&enc.bits, (uint64_t)neighbor, 1);
    if (!neighbor) bits_put(&enc.bits, (uint64_t)region->qrow, QROW_W);
    len = sby_model_enc_hitmap(enc.tree, region->hitmap, &code);
    bits_put(&enc.bits, code, len);
    len = sby_model_enc_tot(enc.tot_en, region->hitmap, region->tot, &field);
    bits_put(&enc.bits, field, len);
  }

  if (truncated) bits_put(&enc.bits, CCOL_TRUNC, CCOL_W);

  enc.in_event = 0;
  enc.num_regions = 0;
  enc.num_events++;
  return truncated;
}

int sby_model_enc_stream_end(void) {
  int payload = enc.chipid_en ? PAYLOAD_CHIPID_W : PAYLOAD_W;
  int count = (enc.bits.len + payload - 1) / payload;

  if (enc.in_event || enc.num_events == 0) enc.errors++;
  if (count > enc.block_cap) {
    enc.block =
        (uint64_t *)realloc(enc.block, sizeof(uint64_t) * (size_t)count);
    if (!enc.block) abort();
    enc.block_cap = count;
  }

  /* cut into blocks */
  for (int b = 0; b < count; b++) {
    uint64_t block = b == 0 ? BLOCK_NS : 0;
    if (enc.chipid_en) block |= (uint64_t)enc.chip_id << PAYLOAD_CHIPID_W;
    for (int i = 0; i < payload; i++) {
      int pos = b * payload + i;
      if (pos < enc.bits.len && enc.bits.bit[pos])
        block |= 1ull << (payload - 1 - i);
    }
    enc.block[b] = block;
  }
  enc.num_blocks = count;
  enc.stream_bits = enc.bits.len;
  enc.num_events = 0;
  enc.bits.len = 0;
  return count;
}

uint64_t sby_model_enc_get_block(int index) {
  if (index < 0 || index >= enc.num_blocks) return 0;
  return enc.block[index];
}

int sby_model_enc_stream_bits(void) { return enc.stream_bits; }

int sby_model_enc_errors(void) { return enc.errors; }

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

static struct {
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
} dec;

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
  if (dec.num_events == dec.event_cap) {
    dec.event_cap = dec.event_cap ? 2 * dec.event_cap : 1024;
    dec.event = (dec_event_t *)realloc(
        dec.event, sizeof(dec_event_t) * (size_t)dec.event_cap);
    if (!dec.event) abort();
  }
  dec.event[dec.num_events].tag = dec.event_tag;
  dec.event[dec.num_events].ts = dec.event_ts;
  dec.event[dec.num_events].truncated = truncated;
  dec.event[dec.num_events].first_region = dec.event_region;
  dec.event[dec.num_events].num_regions = dec.num_regions - dec.event_region;
  dec.event[dec.num_events].stream = dec.num_streams;
  dec.event[dec.num_events].first_in_stream = dec.event_first;
  dec.num_events++;
  dec.stream_done++;
  dec.event_open = 0;
}

static void dec_add_region(int ccol, int qrow, int hitmap, uint64_t tot) {
  if (dec.num_regions == dec.region_cap) {
    dec.region_cap = dec.region_cap ? 2 * dec.region_cap : 16384;
    dec.region = (region_t *)realloc(
        dec.region, sizeof(region_t) * (size_t)dec.region_cap);
    if (!dec.region) abort();
  }
  dec.region[dec.num_regions].ccol = ccol;
  dec.region[dec.num_regions].qrow = qrow;
  dec.region[dec.num_regions].hitmap = hitmap;
  dec.region[dec.num_regions].tot = tot;
  dec.region[dec.num_regions].event = dec.num_events;
  dec.num_regions++;
}

static void dec_start_event(int tag, int ts, int first) {
  dec.event_open = 1;
  dec.event_tag = tag;
  dec.event_ts = ts;
  dec.event_first = first;
  dec.event_region = dec.num_regions;
  dec.ccol = 0;
  dec.stream_events++;
}

static void dec_close_stream(int end_pos, int error) {
  if (dec.num_streams == dec.stream_cap) {
    dec.stream_cap = dec.stream_cap ? 2 * dec.stream_cap : 256;
    dec.stream = (dec_stream_t *)realloc(
        dec.stream, sizeof(dec_stream_t) * (size_t)dec.stream_cap);
    if (!dec.stream) abort();
  }
  if (error) {
    /* drop the regions of the unfinished event */
    if (dec.event_open) dec.num_regions = dec.event_region;
    dec.event_open = 0;
  } else if (dec.event_open) {
    dec_add_event(0);
  }
  dec.stream[dec.num_streams].num_events = dec.stream_done;
  dec.stream[dec.num_streams].num_blocks = dec.num_blocks;
  dec.stream[dec.num_streams].payload_bits = end_pos;
  dec.stream[dec.num_streams].chip_id = dec.chip_id;
  dec.stream[dec.num_streams].ts_en = dec.s_ts_en;
  dec.stream[dec.num_streams].error = error;
  dec.num_streams++;
  dec.open = 0;
}

static int all_zero(int from, int to) {
  for (int pos = from; pos < to; pos++)
    if (dec.bits.bit[pos]) return 0;
  return 1;
}

static int dec_fail(int code) {
  dec.errors++;
  dec.last_error = code;
  return code;
}

/* One region record, its ccol field already read when first is set. */
static int dec_region(reader_t *rd, int ccol, int first, int closed) {
  int islast = (int)read_bits(rd, 1);
  int neighbor = (int)read_bits(rd, 1);
  int qrow = neighbor ? dec.qrow + 1 : (int)read_bits(rd, QROW_W);
  int hitmap = dec.s_tree ? read_tree(rd) : (int)read_bits(rd, PLAIN_W);
  uint64_t tot = 0;

  if (dec.s_tot_en) {
    for (int pixel = 0; pixel < 16; pixel++)
      if ((hitmap >> pixel) & 1)
        tot |= read_bits(rd, TOT_W) << (TOT_W * pixel);
  }
  if (rd->short_read) return closed ? SBY_DEC_ERR_TRUNCATED : STEP_NEED;

  if (first && neighbor) return SBY_DEC_ERR_ORDER;
  if (qrow >= SBY_MAX_QROW) return SBY_DEC_ERR_QROW;
  if (!first && !neighbor && qrow <= dec.qrow + 1) return SBY_DEC_ERR_ORDER;
  if (hitmap == 0) return SBY_DEC_ERR_HITMAP;

  dec_add_region(ccol, qrow, hitmap, tot);
  dec.ccol = ccol;
  dec.qrow = qrow;
  dec.state = islast ? ST_CCOL : ST_IN_CCOL;
  dec.pos = rd->pos;
  return STEP_DONE;
}

/* Parses one item at dec.pos: a tag, a ccol position or a region record.
   Nothing is consumed unless the whole item is present. */
static int dec_step(int closed) {
  reader_t rd = {&dec.bits, dec.pos, 0};
  int code;
  int ts;

  if (dec.state == ST_TAG) {
    int tag = (int)read_bits(&rd, TAG_W);
    int ts = dec.s_ts_en ? (int)read_bits(&rd, TS_W) : -1;
    if (rd.short_read) return closed ? SBY_DEC_ERR_TRUNCATED : STEP_NEED;
    dec_start_event(tag, ts, 1);
    dec.state = ST_CCOL;
    dec.pos = rd.pos;
    return STEP_DONE;
  }

  if (dec.state == ST_IN_CCOL) return dec_region(&rd, dec.ccol, 0, closed);

  /* ccol position */
  if (dec.bits.len - dec.pos < CCOL_W) {
    if (!closed) return STEP_NEED;
    if (!all_zero(dec.pos, dec.bits.len)) return SBY_DEC_ERR_PADDING;
    dec_close_stream(dec.pos, 0);
    return STEP_ENDED;
  }
  code = (int)read_bits(&rd, CCOL_W);

  if (code == CCOL_END) {
    /* the end code must start inside the last block, after its first bit */
    if (dec.pos / dec.payload != dec.num_blocks - 1 ||
        dec.pos % dec.payload == 0)
      return SBY_DEC_ERR_PADDING;
    if (!all_zero(rd.pos, dec.bits.len)) return SBY_DEC_ERR_PADDING;
    dec_close_stream(dec.pos, 0);
    return STEP_ENDED;
  }

  if (code <= SBY_MAX_CCOL) {
    if (dec.state == ST_AFTER_EVENT || code <= dec.ccol)
      return SBY_DEC_ERR_ORDER;
    return dec_region(&rd, code, 1, closed);
  }

  if (code < CCOL_TRUNC) return SBY_DEC_ERR_CCOL;

  if (code == CCOL_TRUNC) {
    if (dec.state == ST_AFTER_EVENT) return SBY_DEC_ERR_CCOL;
    dec_add_event(1);
    dec.state = ST_AFTER_EVENT;
    dec.pos = rd.pos;
    return STEP_DONE;
  }

  /* internal tag */
  code = (code << (ITAG_FIELD_W - CCOL_W)) |
         (int)read_bits(&rd, ITAG_FIELD_W - CCOL_W);
  ts = dec.s_ts_en ? (int)read_bits(&rd, TS_W) : -1;
  if (rd.short_read) return closed ? SBY_DEC_ERR_TRUNCATED : STEP_NEED;
  if (dec.stream_events >= SBY_MAX_EVENTS_PER_STREAM) return SBY_DEC_ERR_TAG;
  if (dec.event_open) dec_add_event(0);
  dec_start_event(code & 0xff, ts, 0);
  dec.state = ST_CCOL;
  dec.pos = rd.pos;
  return STEP_DONE;
}

/* Parses the open stream as far as the bits allow. */
static int dec_parse(int closed) {
  for (;;) {
    int step = dec_step(closed);
    if (step == STEP_DONE) continue;
    if (step == STEP_NEED || step == STEP_ENDED) return 0;
    dec_close_stream(dec.pos, 1);
    dec.resync = 1;
    return dec_fail(step);
  }
}

void sby_model_dec_reset(void) {
  free(dec.event);
  free(dec.region);
  free(dec.stream);
  free(dec.bits.bit);
  memset(&dec, 0, sizeof(dec));
  dec.ready = 1;
  dec.tot_en = 1; /* FORMAT reset value */
}

void sby_model_dec_format(int tree, int tot_en, int chipid_en) {
  sby_model_dec_format_ts(tree, tot_en, chipid_en, 0);
}

void sby_model_dec_format_ts(int tree, int tot_en, int chipid_en, int ts_en) {
  if (!dec.ready) sby_model_dec_reset();
  dec.tree = tree != 0;
  dec.tot_en = tot_en != 0;
  dec.chipid_en = chipid_en != 0;
  dec.ts_en = ts_en != 0;
}

int sby_model_dec_marker(uint64_t block) {
  int format = (int)(block & 0xff);
  if (block >> 8 != MARKER_TYPE << 48) return -1;
  sby_model_dec_format_ts(format & FMT_TREE, format & FMT_TOT_EN,
                          format & FMT_CHIPID_EN, format & FMT_TS_EN);
  return format;
}

int sby_model_dec_block(uint64_t block) {
  int result = 0;
  int chip_id;

  if (!dec.ready) sby_model_dec_reset();
  if (block & BLOCK_NS) {
    if (dec.open) result = dec_parse(1);
    dec.open = 1;
    dec.resync = 0;
    dec.s_tree = dec.tree;
    dec.s_tot_en = dec.tot_en;
    dec.s_chipid_en = dec.chipid_en;
    dec.s_ts_en = dec.ts_en;
    dec.payload = dec.chipid_en ? PAYLOAD_CHIPID_W : PAYLOAD_W;
    dec.chip_id = dec.chipid_en ? (int)(block >> PAYLOAD_CHIPID_W) & 0x3 : 0;
    dec.num_blocks = 0;
    dec.bits.len = 0;
    dec.pos = 0;
    dec.state = ST_TAG;
    dec.event_open = 0;
    dec.stream_events = 0;
    dec.stream_done = 0;
    dec.ccol = 0;
  } else {
    if (dec.resync) return 0;
    if (!dec.open) {
      dec.resync = 1;
      return dec_fail(SBY_DEC_ERR_NO_NS);
    }
  }

  chip_id = dec.s_chipid_en ? (int)(block >> PAYLOAD_CHIPID_W) & 0x3 : 0;
  if (chip_id != dec.chip_id) {
    dec_close_stream(dec.pos, 1);
    dec.resync = 1;
    return dec_fail(SBY_DEC_ERR_CHIPID);
  }

  bits_put(&dec.bits, block, dec.payload);
  dec.num_blocks++;

  chip_id = dec_parse(0);
  return result ? result : chip_id;
}

void sby_model_dec_flush(void) {
  if (dec.open && !dec.resync) dec_parse(1);
  dec.open = 0;
}

int sby_model_dec_num_events(void) { return dec.num_events; }

void sby_model_dec_get_event(int ev, int *tag, int *truncated,
                             int *num_regions, int *stream,
                             int *first_in_stream) {
  static const dec_event_t none = {0, -1, 0, 0, 0, 0, 0};
  const dec_event_t *event =
      ev >= 0 && ev < dec.num_events ? &dec.event[ev] : &none;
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
  if (ev >= 0 && ev < dec.num_events && r >= 0 &&
      r < dec.event[ev].num_regions)
    region = &dec.region[dec.event[ev].first_region + r];
  *ccol = region->ccol;
  *qrow = region->qrow;
  *hitmap = region->hitmap;
  *tot = region->tot;
}

int sby_model_dec_num_streams(void) { return dec.num_streams; }

int sby_model_dec_num_parsed(void) { return dec.num_regions; }

void sby_model_dec_get_parsed(int index, int *ev, int *ccol, int *qrow,
                              int *hitmap, uint64_t *tot) {
  static const region_t none = {0, 0, 0, 0, -1};
  const region_t *region =
      index >= 0 && index < dec.num_regions ? &dec.region[index] : &none;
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
      s >= 0 && s < dec.num_streams ? &dec.stream[s] : &none;
  *num_events = stream->num_events;
  *num_blocks = stream->num_blocks;
  *payload_bits = stream->payload_bits;
}

int sby_model_dec_stream_chip_id(int s) {
  return s >= 0 && s < dec.num_streams ? dec.stream[s].chip_id : 0;
}

int sby_model_dec_get_event_ts(int ev) {
  return ev >= 0 && ev < dec.num_events ? dec.event[ev].ts : -1;
}

int sby_model_dec_stream_ts_en(int s) {
  return s >= 0 && s < dec.num_streams ? dec.stream[s].ts_en : 0;
}

int sby_model_dec_stream_error(int s) {
  return s >= 0 && s < dec.num_streams ? dec.stream[s].error : 0;
}

int sby_model_dec_errors(void) { return dec.errors; }

int sby_model_dec_last_error(void) { return dec.last_error; }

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
  int n, m, best = -1, victim = 0;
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

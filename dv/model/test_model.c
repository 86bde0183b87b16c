#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "sby_model.h"

#define MAX_TEST_EVENTS 64
#define MAX_TEST_REGIONS 2048
#define MAX_BITS 200000
#define MAX_BLOCKS 4096

static int passed;
static int failed;

static void check(int condition, const char *name, const char *format, ...) {
  va_list args;
  if (condition) return;
  failed++;
  printf("FAIL %s: ", name);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static void result(const char *name, int failures_before) {
  if (failed == failures_before) {
    passed++;
    printf("PASS %s\n", name);
  }
}

/* RANDOM */
static uint64_t rng_state = 0x5eed5b01cafef00dull;

static uint64_t rng(void) {
  rng_state ^= rng_state >> 12;
  rng_state ^= rng_state << 25;
  rng_state ^= rng_state >> 27;
  return rng_state * 0x2545f4914f6cdd1dull;
}

static int rng_below(int limit) { return (int)(rng() % (uint64_t)limit); }

static int popcount16(int value) {
  int count = 0;
  for (int i = 0; i < 16; i++) count += (value >> i) & 1;
  return count;
}

static uint64_t tot_mask(int hitmap) {
  uint64_t mask = 0;
  for (int i = 0; i < 16; i++)
    if ((hitmap >> i) & 1) mask |= 0xfull << (4 * i);
  return mask;
}

/* TEST EVENTS */
typedef struct {
  int ccol;
  int qrow;
  int hitmap;
  uint64_t tot;
} test_region_t;

typedef struct {
  int tag;
  int ts;
  int truncated; /* cause outside the model */
  int num_regions;
  test_region_t region[MAX_TEST_REGIONS];
} test_event_t;

typedef struct {
  int tree;
  int tot_en;
  int chipid_en;
  int chip_id;
  int hit_limit;
  int ts_en;
} test_format_t;

static test_event_t events[MAX_TEST_EVENTS];
static uint64_t blocks[MAX_BLOCKS];

/* Encodes events into blocks[]. Returns the number of blocks. */
static int encode(const test_format_t *fmt, int count, int *sent_truncated) {
  int num_blocks;
  sby_model_enc_stream_begin_ts(fmt->tree, fmt->tot_en, fmt->chipid_en,
                                fmt->chip_id, fmt->hit_limit, fmt->ts_en);
  for (int e = 0; e < count; e++) {
    sby_model_enc_event_begin_ts(events[e].tag, events[e].ts);
    for (int r = 0; r < events[e].num_regions; r++)
      sby_model_enc_region(events[e].region[r].ccol, events[e].region[r].qrow,
                           events[e].region[r].hitmap, events[e].region[r].tot);
    int sent = sby_model_enc_event_end(events[e].truncated);
    if (sent_truncated) sent_truncated[e] = sent;
  }
  num_blocks = sby_model_enc_stream_end();
  for (int b = 0; b < num_blocks && b < MAX_BLOCKS; b++)
    blocks[b] = sby_model_enc_get_block(b);
  return num_blocks;
}

/* Regions that survive the hit limit, counted independently. */
static int surviving(const test_event_t *event, int hit_limit) {
  int hits = 0;
  if (hit_limit <= 0) return event->num_regions;
  for (int r = 0; r < event->num_regions; r++) {
    hits += popcount16(event->region[r].hitmap);
    if (hits > hit_limit) return r;
  }
  return event->num_regions;
}

/* Compares decoded event ev with the expected event. Returns the hits
   compared. */
static int compare_event(const char *name, int ev, const test_event_t *event,
                         const test_format_t *fmt, int first_in_stream) {
  int tag, truncated, num_regions, stream, first;
  int kept = surviving(event, fmt->hit_limit);
  int hits = 0;
  int expect_trunc = event->truncated || kept < event->num_regions;

  sby_model_dec_get_event(ev, &tag, &truncated, &num_regions, &stream, &first);
  int ts = sby_model_dec_get_event_ts(ev);
  int want_ts = fmt->ts_en ? event->ts : -1;
  check(tag == event->tag, name, "event %d tag %02x, expected %02x", ev, tag,
        event->tag);
  check(ts == want_ts, name, "event %d timestamp %d, expected %d", ev, ts,
        want_ts);
  check(truncated == expect_trunc, name, "event %d truncated %d, expected %d",
        ev, truncated, expect_trunc);
  check(first == first_in_stream, name, "event %d first_in_stream %d", ev,
        first);
  check(num_regions == kept, name, "event %d has %d regions, expected %d", ev,
        num_regions, kept);
  if (num_regions != kept) return 0;

  for (int r = 0; r < kept; r++) {
    const test_region_t *want = &event->region[r];
    int ccol, qrow, hitmap;
    uint64_t tot;
    uint64_t want_tot = fmt->tot_en ? want->tot & tot_mask(want->hitmap) : 0;
    sby_model_dec_get_region(ev, r, &ccol, &qrow, &hitmap, &tot);
    if (ccol != want->ccol || qrow != want->qrow || hitmap != want->hitmap ||
        tot != want_tot) {
      check(0, name,
            "event %d region %d: got (%d, %d, %04x, %016llx), expected (%d, "
            "%d, %04x, %016llx)",
            ev, r, ccol, qrow, hitmap, (unsigned long long)tot, want->ccol,
            want->qrow, want->hitmap, (unsigned long long)want_tot);
      return hits;
    }
    hits += popcount16(hitmap);
  }
  return hits;
}

/* BIT STRINGS */
/* Expected streams are written by hand as strings of '0' and '1'. */
typedef struct {
  char bit[MAX_BITS];
  int len;
} bitstr_t;

static void str_add(bitstr_t *str, const char *bits) {
  for (; *bits; bits++)
    if (*bits == '0' || *bits == '1') str->bit[str->len++] = *bits;
}

static void str_add_value(bitstr_t *str, uint64_t value, int width) {
  for (int i = width - 1; i >= 0; i--)
    str->bit[str->len++] = ((value >> i) & 1) ? '1' : '0';
}

/* Cuts a bit string into blocks, as the block rules say. */
static int str_blocks(const bitstr_t *str, int chipid_en, int chip_id,
                      uint64_t *out) {
  int payload = chipid_en ? 61 : 63;
  int count = (str->len + payload - 1) / payload;
  for (int b = 0; b < count; b++) {
    uint64_t block = b == 0 ? 1ull << 63 : 0;
    if (chipid_en) block |= (uint64_t)chip_id << 61;
    for (int i = 0; i < payload; i++) {
      int pos = b * payload + i;
      if (pos < str->len && str->bit[pos] == '1')
        block |= 1ull << (payload - 1 - i);
    }
    out[b] = block;
  }
  return count;
}

static void check_blocks(const char *name, const bitstr_t *want, int chipid_en,
                         int chip_id, int num_blocks) {
  static uint64_t expect[MAX_BLOCKS];
  int count = str_blocks(want, chipid_en, chip_id, expect);
  check(num_blocks == count, name, "%d blocks, expected %d", num_blocks, count);
  check(sby_model_enc_stream_bits() == want->len, name,
        "%d stream bits, expected %d", sby_model_enc_stream_bits(), want->len);
  for (int b = 0; b < count && b < num_blocks; b++)
    check(blocks[b] == expect[b], name, "block %d is %016llx, expected %016llx",
          b, (unsigned long long)blocks[b], (unsigned long long)expect[b]);
}

static int decode_blocks(const test_format_t *fmt, const uint64_t *data,
                         int count) {
  int error = 0;
  sby_model_dec_format_ts(fmt->tree, fmt->tot_en, fmt->chipid_en, fmt->ts_en);
  for (int b = 0; b < count; b++) {
    int code = sby_model_dec_block(data[b]);
    if (code < 0 && !error) error = code;
  }
  return error;
}

/* Encodes, decodes and compares one stream, decoder already reset. */
static int round_trip(const char *name, const test_format_t *fmt, int count) {
  int first_event = sby_model_dec_num_events();
  int num_blocks = encode(fmt, count, NULL);
  int error = decode_blocks(fmt, blocks, num_blocks);
  int hits = 0;
  sby_model_dec_flush();
  check(error == 0, name, "decoder error %d", error);
  check(sby_model_dec_num_events() == first_event + count, name,
        "%d events decoded, expected %d", sby_model_dec_num_events() - first_event,
        count);
  if (sby_model_dec_num_events() != first_event + count) return 0;
  for (int e = 0; e < count; e++)
    hits += compare_event(name, first_event + e, &events[e], fmt, e == 0);
  return hits;
}

/* EXPECTED STREAM */
/* A second writer of the stream format, kept apart from the model. The tree
   code is produced breadth first from a queue of nodes. */
static void expect_tree(bitstr_t *str, int hitmap) {
  int rows[2] = {hitmap & 0xff, (hitmap >> 8) & 0xff};
  str_add(str, rows[0] ? (rows[1] ? "11" : "10") : "0");
  for (int row = 0; row < 2; row++) {
    int queue_base[16], queue_size[16];
    int head = 0, tail = 0;
    if (!rows[row]) continue;
    queue_base[tail] = 0;
    queue_size[tail++] = 8;
    while (head < tail) {
      int base = queue_base[head];
      int size = queue_size[head++] / 2;
      int mask = (1 << size) - 1;
      int left = (rows[row] >> base) & mask;
      int right = (rows[row] >> (base + size)) & mask;
      str_add(str, left ? (right ? "11" : "10") : "0");
      if (size == 1) continue;
      if (left) {
        queue_base[tail] = base;
        queue_size[tail++] = size;
      }
      if (right) {
        queue_base[tail] = base + size;
        queue_size[tail++] = size;
      }
    }
  }
}

static void expect_stream(bitstr_t *str, const test_format_t *fmt, int count) {
  str->len = 0;
  for (int e = 0; e < count; e++) {
    const test_event_t *event = &events[e];
    int kept = surviving(event, fmt->hit_limit);
    if (e == 0)
      str_add_value(str, (uint64_t)event->tag, 8);
    else
      str_add_value(str, 0x700u | (uint64_t)event->tag, 11);
    if (fmt->ts_en) str_add_value(str, (uint64_t)event->ts, 16);
    for (int r = 0; r < kept; r++) {
      const test_region_t *region = &event->region[r];
      int new_ccol = r == 0 || event->region[r - 1].ccol != region->ccol;
      int end_ccol = r == kept - 1 || event->region[r + 1].ccol != region->ccol;
      int neighbor = !new_ccol && event->region[r - 1].qrow + 1 == region->qrow;
      if (new_ccol) str_add_value(str, (uint64_t)region->ccol, 6);
      str_add(str, end_ccol ? "1" : "0");
      str_add(str, neighbor ? "1" : "0");
      if (!neighbor) str_add_value(str, (uint64_t)region->qrow, 8);
      if (fmt->tree)
        expect_tree(str, region->hitmap);
      else
        for (int pixel = 15; pixel >= 0; pixel--)
          str_add(str, (region->hitmap >> pixel) & 1 ? "1" : "0");
      if (fmt->tot_en)
        for (int pixel = 0; pixel < 16; pixel++)
          if ((region->hitmap >> pixel) & 1)
            str_add_value(str, (region->tot >> (4 * pixel)) & 0xf, 4);
    }
    if (event->truncated || kept < event->num_regions) str_add(str, "110111");
  }
}

/* TESTS */
static void test_reference_example(void) {
  const char *name = "reference_example";
  int before = failed;
  int hitmap = (1 << 2) | (1 << 3) | (1 << 11) | (1 << 12);
  uint32_t code;
  int len;
  static bitstr_t want_bits;
  bitstr_t *want = &want_bits;

  len = sby_model_enc_hitmap(1, hitmap, &code);
  check(len == 15 && code == 0x73d2, name, "tree code %x length %d", code, len);
  len = sby_model_enc_hitmap(0, hitmap, &code);
  check(len == 16 && code == 0x180c, name, "plain code %x length %d", code,
        len);

  /* the example region in a stream, tree mode with ToT */
  test_format_t fmt = {1, 1, 0, 0, 0, 0};
  events[0].tag = 0xa5;
  events[0].truncated = 0;
  events[0].num_regions = 1;
  events[0].region[0] = (test_region_t){3, 10, hitmap, 0x0009800000007600ull};
  int num_blocks = encode(&fmt, 1, NULL);
  str_add(want, "10100101 000011 1 0 00001010");
  str_add(want, "11 10 0 11 11 0 10 0 10");
  str_add(want, "0110 0111 1000 1001");
  check_blocks(name, want, 0, 0, num_blocks);
  result(name, before);
}

/* Tree code length from the pair costs alone, order aside. */
static int tree_length(int hitmap) {
  int len = 0;
  for (int size = 8; size >= 1; size /= 2) {
    int mask = (1 << size) - 1;
    for (int base = 0; base < 16; base += 2 * size) {
      int left = (hitmap >> base) & mask;
      int right = (hitmap >> (base + size)) & mask;
      if (left)
        len += 2;
      else if (right)
        len += 1;
    }
  }
  return len;
}

static void test_all_hitmaps(void) {
  const char *name = "all_hitmaps";
  int before = failed;

  for (int tree = 0; tree < 2; tree++) {
    test_format_t fmt = {tree, 1, 0, 0, 0, 0};
    sby_model_dec_reset();
    for (int hitmap = 1; hitmap <= 0xffff && failed - before < 10; hitmap++) {
      uint32_t code;
      int len = sby_model_enc_hitmap(tree, hitmap, &code);
      int want = tree ? tree_length(hitmap) : 16;
      int min = tree ? 4 : 16;
      int max = tree ? 30 : 16;
      check(len == want && len >= min && len <= max, name,
            "map %04x mode %d length %d, expected %d", hitmap, tree, len, want);
      events[0].tag = hitmap & 0xff;
      events[0].truncated = 0;
      events[0].num_regions = 1;
      events[0].region[0] =
          (test_region_t){1 + hitmap % 48, hitmap % 192, hitmap, rng()};
      round_trip(name, &fmt, 1);
    }
  }
  result(name, before);
}

static void make_event(test_event_t *event, int max_regions) {
  int count = rng_below(10) == 0 ? 0 : 1 + rng_below(max_regions);
  int ccol = 1 + rng_below(48);
  int qrow = rng_below(192);

  event->tag = rng_below(256);
  event->ts = rng_below(65536);
  event->truncated = rng_below(10) == 0;
  event->num_regions = 0;
  while (event->num_regions < count && ccol <= 48) {
    test_region_t *region = &event->region[event->num_regions++];
    int choice = rng_below(10);
    region->ccol = ccol;
    region->qrow = qrow;
    if (rng_below(3) == 0)
      region->hitmap = (int)(rng() & 0xffff);
    else
      region->hitmap = 1 << rng_below(16) | 1 << rng_below(16);
    if (rng_below(50) == 0) region->hitmap = 0xffff;
    if (region->hitmap == 0) region->hitmap = 0x8000;
    region->tot = rng();

    if (choice < 5 && qrow < 191) {
      qrow++;
    } else if (choice < 7 && qrow < 170) {
      qrow += 2 + rng_below(20);
    } else {
      ccol += 1 + rng_below(5);
      qrow = rng_below(192);
    }
  }
}

static test_event_t previous[MAX_TEST_EVENTS];

/* Checks the events of a stream that the decoder has completed. */
static int check_stream(const char *name, int stream, const test_format_t *fmt,
                        int first_event, int count, int num_blocks, int bits) {
  int hits = 0;
  int stream_events, stream_blocks, stream_bits;

  check(sby_model_dec_num_events() >= first_event + count, name,
        "stream %d: %d events decoded, expected %d", stream,
        sby_model_dec_num_events() - first_event, count);
  if (sby_model_dec_num_events() < first_event + count) return 0;
  for (int e = 0; e < count; e++)
    hits += compare_event(name, first_event + e, &previous[e], fmt, e == 0);

  sby_model_dec_get_stream(stream, &stream_events, &stream_blocks,
                           &stream_bits);
  check(stream_events == count && stream_blocks == num_blocks &&
            stream_bits == bits,
        name, "stream %d record (%d, %d, %d), expected (%d, %d, %d)", stream,
        stream_events, stream_blocks, stream_bits, count, num_blocks, bits);
  check(sby_model_dec_stream_chip_id(stream) == (fmt->chipid_en ? fmt->chip_id : 0),
        name, "stream %d chip ID %d", stream,
        sby_model_dec_stream_chip_id(stream));
  check(sby_model_dec_stream_ts_en(stream) == fmt->ts_en, name,
        "stream %d timestamp flag %d", stream, sby_model_dec_stream_ts_en(stream));
  return hits;
}

static bitstr_t random_bits;

/* ts_mode 0 sends no timestamps, 1 draws FORMAT.TIMESTAMP per stream and
   sets the decoder's format from the stream's format marker. */
static void random_round_trip(const char *name, int ts_mode) {
  int before = failed;
  int hits = 0;
  int exact_end = 0;
  int short_tail = 0;
  int with_limit = 0;
  int multi_block = 0;
  test_format_t last_fmt = {0, 0, 0, 0, 0, 0};
  int last_first = 0, last_count = 0, last_blocks = 0, last_bits = 0;

  sby_model_dec_reset();
  for (int stream = 0; stream < 4000 && failed - before < 10; stream++) {
    test_format_t fmt;
    int count = 1 + rng_below(16);
    int payload;
    int first_event = last_first + last_count;
    int num_blocks;
    int error;

    fmt.tree = rng_below(2);
    fmt.tot_en = rng_below(2);
    fmt.chipid_en = rng_below(2);
    fmt.chip_id = rng_below(4);
    fmt.hit_limit = rng_below(4) == 0 ? 1 + rng_below(60) : 0;
    fmt.ts_en = ts_mode ? rng_below(4) != 0 : 0;
    with_limit += fmt.hit_limit > 0;
    for (int e = 0; e < count; e++) make_event(&events[e], 30);

    num_blocks = encode(&fmt, count, NULL);
    expect_stream(&random_bits, &fmt, count);
    check_blocks(name, &random_bits, fmt.chipid_en, fmt.chip_id, num_blocks);
    payload = fmt.chipid_en ? 61 : 63;
    exact_end += sby_model_enc_stream_bits() % payload == 0;
    short_tail += sby_model_enc_stream_bits() % payload > payload - 6;
    multi_block += num_blocks > 1;

    /* the NS block of this stream completes the previous one */
    if (ts_mode) {
      int format = fmt.ts_en << 7 | rng_below(3) << 5 | fmt.chip_id << 3 |
                   fmt.chipid_en << 2 | fmt.tot_en << 1 | fmt.tree;
      int got = sby_model_dec_marker(0x03ull << 56 | (uint64_t)format);
      check(got == format, name, "marker %02x decoded as %d", format, got);
      error = 0;
      for (int b = 0; b < num_blocks; b++) {
        int code = sby_model_dec_block(blocks[b]);
        if (code < 0 && !error) error = code;
      }
    } else {
      error = decode_blocks(&fmt, blocks, num_blocks);
    }
    check(error == 0, name, "stream %d decoder error %d", stream, error);
    if (stream > 0)
      hits += check_stream(name, stream - 1, &last_fmt, last_first,
                           last_count, last_blocks, last_bits);

    memcpy(previous, events, sizeof(test_event_t) * (size_t)count);
    last_fmt = fmt;
    last_first = first_event;
    last_count = count;
    last_blocks = num_blocks;
    last_bits = sby_model_enc_stream_bits();
  }
  sby_model_dec_flush();
  hits += check_stream(name, sby_model_dec_num_streams() - 1, &last_fmt,
                       last_first, last_count, last_blocks, last_bits);
  check(sby_model_dec_errors() == 0, name, "%d decoder errors",
        sby_model_dec_errors());
  check(hits >= 50000, name, "only %d hits compared", hits);
  check(exact_end > 0 && short_tail > 0 && with_limit > 0 && multi_block > 0,
        name, "corners not reached: %d exact ends, %d short tails, %d limited",
        exact_end, short_tail, with_limit);
  printf("  %d hits, %d exact ends, %d short tails, %d multi-block\n", hits,
         exact_end, short_tail, multi_block);
  result(name, before);
}

static void test_random_round_trip(void) {
  random_round_trip("random_round_trip", 0);
}

static void test_chip_id(void) {
  const char *name = "chip_id";
  int before = failed;
  static bitstr_t want;

  for (int mode = 0; mode < 4; mode++) {
    int chipid_en = mode & 1;
    test_format_t fmt = {0, 1, chipid_en, 2, 0, mode >> 1};
    events[0].tag = 0x5a;
    events[0].ts = 0xbeef;
    events[0].truncated = 0;
    events[0].num_regions = 12;
    for (int r = 0; r < 12; r++)
      events[0].region[r] = (test_region_t){4 + r / 3, 7 + 2 * r, 0x0101 << (r % 8), rng()};
    int num_blocks = encode(&fmt, 1, NULL);
    expect_stream(&want, &fmt, 1);
    check_blocks(name, &want, chipid_en, 2, num_blocks);
    check(num_blocks > 3, name, "event fits in %d blocks", num_blocks);
    for (int b = 0; b < num_blocks; b++) {
      check((blocks[b] >> 63) == (b == 0), name, "NS wrong on block %d", b);
      if (chipid_en)
        check(((blocks[b] >> 61) & 3) == 2, name, "chip ID wrong on block %d", b);
    }
    sby_model_dec_reset();
    round_trip(name, &fmt, 1);
    check(sby_model_dec_stream_chip_id(0) == (chipid_en ? 2 : 0), name,
          "decoded chip ID %d", sby_model_dec_stream_chip_id(0));
  }
  result(name, before);
}

static void test_events_per_stream(void) {
  const char *name = "events_per_stream";
  int before = failed;
  static bitstr_t want;
  int counts[2] = {1, 16};

  sby_model_dec_reset();
  for (int i = 0; i < 2; i++) {
    test_format_t fmt = {i, 1, 0, 0, 0, 0};
    for (int e = 0; e < counts[i]; e++) make_event(&events[e], 8);
    int num_blocks = encode(&fmt, counts[i], NULL);
    expect_stream(&want, &fmt, counts[i]);
    check_blocks(name, &want, 0, 0, num_blocks);
    round_trip(name, &fmt, counts[i]);
  }
  check(sby_model_dec_num_streams() == 2, name, "%d streams",
        sby_model_dec_num_streams());

  /* a 17th event is refused */
  int errors = sby_model_enc_errors();
  sby_model_enc_stream_begin(0, 1, 0, 0, 0);
  for (int e = 0; e < 17; e++) {
    sby_model_enc_event_begin(e);
    sby_model_enc_event_end(0);
  }
  sby_model_enc_stream_end();
  check(sby_model_enc_errors() > errors, name, "17 events accepted");
  result(name, before);
}

/* Finds small random streams of exactly the wanted length. */
static void test_payload_boundary(void) {
  const char *name = "payload_boundary";
  int before = failed;
  static bitstr_t want;

  for (int mode = 0; mode < 4; mode++) {
    int chipid_en = mode & 1;
    int ts_en = mode >> 1;
    int payload = chipid_en ? 61 : 63;
    for (int length = 1; length <= 2; length++) {
      int found = 0;
      for (int trial = 0; trial < 200000 && !found; trial++) {
        test_format_t fmt = {rng_below(2), rng_below(2), chipid_en, 1, 0, ts_en};
        int count = 1 + rng_below(2);
        for (int e = 0; e < count; e++) make_event(&events[e], 3);
        int num_blocks = encode(&fmt, count, NULL);
        if (sby_model_enc_stream_bits() != length * payload) continue;
        found = 1;
        check(num_blocks == length, name, "%d bits in %d blocks",
              length * payload, num_blocks);
        expect_stream(&want, &fmt, count);
        check_blocks(name, &want, chipid_en, 1, num_blocks);

        /* closed by flush */
        sby_model_dec_reset();
        round_trip(name, &fmt, count);

        /* closed by the next stream's NS block */
        static uint64_t saved[MAX_BLOCKS];
        memcpy(saved, blocks, sizeof(uint64_t) * (size_t)num_blocks);
        sby_model_dec_reset();
        check(decode_blocks(&fmt, saved, num_blocks) == 0, name, "decoder error");
        check(sby_model_dec_num_streams() == 0, name, "stream closed too early");
        uint64_t next = (1ull << 63) | ((uint64_t)chipid_en << 61) |
                        (0x3cull << (payload - 8));
        check(sby_model_dec_block(next) == 0, name, "next stream refused");
        int stream_events, stream_blocks, stream_bits;
        sby_model_dec_get_stream(0, &stream_events, &stream_blocks, &stream_bits);
        check(sby_model_dec_num_streams() == 2 && stream_events == count &&
                  stream_blocks == length && stream_bits == length * payload,
              name, "stream record (%d, %d, %d)", stream_events, stream_blocks,
              stream_bits);
        sby_model_dec_flush();
        check(sby_model_dec_num_events() == count + 1, name, "%d events",
              sby_model_dec_num_events());
        for (int e = 0; e < count && sby_model_dec_num_events() == count + 1; e++)
          compare_event(name, e, &events[e], &fmt, e == 0);
      }
      check(found, name, "no stream of %d bits found (chip ID %d, timestamps %d)",
            length * payload, chipid_en, ts_en);
    }
  }
  result(name, before);
}

static void test_full_region(void) {
  const char *name = "full_region";
  int before = failed;
  test_format_t fmt = {1, 1, 0, 0, 0, 0};
  uint32_t code;
  int len = sby_model_enc_hitmap(1, 0xffff, &code);

  check(len == 30 && code == 0x3fffffff, name, "code %x length %d", code, len);
  events[0].tag = 0xff;
  events[0].truncated = 0;
  events[0].num_regions = 2;
  events[0].region[0] = (test_region_t){48, 190, 0xffff, 0xfedcba9876543210ull};
  events[0].region[1] = (test_region_t){48, 191, 0xffff, 0x0123456789abcdefull};
  sby_model_dec_reset();
  round_trip(name, &fmt, 1);
  result(name, before);
}

static void test_empty_event(void) {
  const char *name = "empty_event";
  int before = failed;
  static bitstr_t want;
  test_format_t fmt = {1, 1, 0, 0, 0, 0};

  /* one empty event alone */
  events[0].tag = 0x81;
  events[0].truncated = 0;
  events[0].num_regions = 0;
  int num_blocks = encode(&fmt, 1, NULL);
  want.len = 0;
  str_add(&want, "10000001");
  check_blocks(name, &want, 0, 0, num_blocks);
  sby_model_dec_reset();
  round_trip(name, &fmt, 1);

  /* empty, full, empty truncated, empty */
  events[1].tag = 0x02;
  events[1].truncated = 0;
  events[1].num_regions = 1;
  events[1].region[0] = (test_region_t){9, 0, 0x0100, 0x0000000500000000ull};
  events[2].tag = 0x03;
  events[2].truncated = 1;
  events[2].num_regions = 0;
  events[3].tag = 0x04;
  events[3].truncated = 0;
  events[3].num_regions = 0;
  num_blocks = encode(&fmt, 4, NULL);
  want.len = 0;
  str_add(&want, "10000001 11100000010 001001 1 0 00000000 0 10 10 10 0101");
  str_add(&want, "11100000011 110111 11100000100");
  check_blocks(name, &want, 0, 0, num_blocks);
  round_trip(name, &fmt, 4);
  result(name, before);
}

static void test_hit_limit(void) {
  const char *name = "hit_limit";
  int before = failed;
  static bitstr_t want;
  int sent[1];
  int limits[3] = {5, 9, 10};
  int kept[3] = {2, 3, 4};

  events[0].tag = 0x3c;
  events[0].truncated = 0;
  events[0].num_regions = 4;
  events[0].region[0] = (test_region_t){2, 5, 0x0007, 0};
  events[0].region[1] = (test_region_t){2, 6, 0x0300, 0};
  events[0].region[2] = (test_region_t){2, 7, 0x000f, 0};
  events[0].region[3] = (test_region_t){4, 0, 0x0001, 0};

  test_format_t fmt = {0, 0, 0, 0, 5, 0};
  int num_blocks = encode(&fmt, 1, sent);
  str_add(&want, "00111100 000010 0 0 00000101 0000000000000111");
  str_add(&want, "1 1 0000001100000000 110111");
  check_blocks(name, &want, 0, 0, num_blocks);
  check(sent[0] == 1, name, "limited event not reported truncated");

  sby_model_dec_reset();
  for (int i = 0; i < 3; i++) {
    fmt.hit_limit = limits[i];
    encode(&fmt, 1, sent);
    check(sent[0] == (kept[i] < 4), name, "limit %d truncation %d", limits[i],
          sent[0]);
    check(surviving(&events[0], limits[i]) == kept[i], name,
          "limit %d keeps %d regions", limits[i], surviving(&events[0], limits[i]));
    round_trip(name, &fmt, 1);
  }
  result(name, before);
}

/* CLUSTERS */
static int matrix[192][48]; /* hit maps by qrow and ccol - 1 */

static void make_cluster_event(double occupancy, int size) {
  double mean = occupancy * 384.0 * 384.0 / size;
  int clusters = (int)mean;
  test_event_t *event = &events[0];

  if ((double)(rng() % 1000000) / 1e6 < mean - clusters) clusters++;
  memset(matrix, 0, sizeof(matrix));
  for (int c = 0; c < clusters; c++) {
    int row = rng_below(384);
    int col = rng_below(384);
    int along_rows = rng_below(2);
    for (int p = 0; p < size; p++) {
      int r = along_rows ? row + p : row;
      int k = along_rows ? col : col + p;
      if (r >= 384 || k >= 384) break;
      matrix[r / 2][k / 8] |= 1 << ((r % 2) * 8 + k % 8);
    }
  }

  event->tag = rng_below(256);
  event->truncated = 0;
  event->num_regions = 0;
  for (int ccol = 1; ccol <= 48; ccol++)
    for (int qrow = 0; qrow < 192; qrow++)
      if (matrix[qrow][ccol - 1] && event->num_regions < MAX_TEST_REGIONS) {
        test_region_t *region = &event->region[event->num_regions++];
        *region = (test_region_t){ccol, qrow, matrix[qrow][ccol - 1], rng()};
      }
}

static void test_cluster_size(void) {
  const char *name = "cluster_size";
  int before = failed;
  double occupancy[5] = {1e-6, 1e-5, 1e-4, 1e-3, 1e-2};
  int sizes[4] = {2, 3, 5, 10};
  int hits = 0;

  sby_model_dec_reset();
  for (int o = 0; o < 5; o++) {
    for (int s = 0; s < 4; s++) {
      long plain_bits = 0;
      long tree_bits = 0;
      for (int e = 0; e < 40; e++) {
        make_cluster_event(occupancy[o], sizes[s]);
        for (int tree = 0; tree < 2; tree++) {
          test_format_t fmt = {tree, 1, 0, 0, 0, 0};
          hits += round_trip(name, &fmt, 1);
          if (tree)
            tree_bits += sby_model_enc_stream_bits();
          else
            plain_bits += sby_model_enc_stream_bits();
        }
      }
      check(tree_bits <= plain_bits, name,
            "occupancy %g size %d: tree %ld bits, plain %ld", occupancy[o],
            sizes[s], tree_bits, plain_bits);
      if (o == 3)
        printf("  occupancy %g size %2d: tree %ld, plain %ld bits\n",
               occupancy[o], sizes[s], tree_bits, plain_bits);
    }
  }
  printf("  %d clustered hits round-tripped\n", hits);
  result(name, before);
}

/* MALFORMED STREAMS */
typedef struct {
  const char *what;
  const char *bits;
  int tot_en;
  int expect;
} bad_stream_t;

/* Decodes a hand-written stream, plain mode, no chip ID, then a good stream
   to show that the decoder recovers. Returns the first error. */
static int decode_string(const char *bits, int tot_en, int drop_ns) {
  static bitstr_t str;
  static uint64_t data[MAX_BLOCKS];
  test_format_t fmt = {0, tot_en, 0, 0, 0, 0};
  int count;
  int error;

  str.len = 0;
  str_add(&str, bits);
  count = str_blocks(&str, 0, 0, data);
  if (drop_ns) data[0] &= ~(1ull << 63);
  sby_model_dec_reset();
  error = decode_blocks(&fmt, data, count);
  sby_model_dec_flush();
  if (!error) error = sby_model_dec_last_error();
  return error;
}

static void test_decoder_rejects(void) {
  const char *name = "decoder_rejects";
  int before = failed;
  static char text[4096];
  static const bad_stream_t cases[] = {
      {"ccol 49", "00000001 110001", 0, SBY_DEC_ERR_CCOL},
      {"ccol 54", "00000001 110110", 0, SBY_DEC_ERR_CCOL},
      {"qrow 192", "00000001 000001 1 0 11000000 0000000000000001", 0,
       SBY_DEC_ERR_QROW},
      {"neighbor past 191",
       "00000001 000001 0 0 10111111 0000000000000001 1 1 0000000000000001", 0,
       SBY_DEC_ERR_QROW},
      {"ccol backwards",
       "00000001 000101 1 0 00000011 0000000000000001"
       " 000011 1 0 00000011 0000000000000001",
       0, SBY_DEC_ERR_ORDER},
      {"ccol repeated",
       "00000001 000101 1 0 00000011 0000000000000001"
       " 000101 1 0 00000100 0000000000000001",
       0, SBY_DEC_ERR_ORDER},
      {"qrow backwards",
       "00000001 000001 0 0 00001010 0000000000000001"
       " 1 0 00001001 0000000000000001",
       0, SBY_DEC_ERR_ORDER},
      {"neighbor not flagged",
       "00000001 000001 0 0 00001010 0000000000000001"
       " 1 0 00001011 0000000000000001",
       0, SBY_DEC_ERR_ORDER},
      {"neighbor on first region", "00000001 000001 1 1 0000000000000001", 0,
       SBY_DEC_ERR_ORDER},
      {"empty hit map", "00000001 000001 1 0 00000000 0000000000000000", 0,
       SBY_DEC_ERR_HITMAP},
      {"region after marker",
       "00000001 110111 000001 1 0 00000000 0000000000000001", 0,
       SBY_DEC_ERR_ORDER},
      {"two markers", "00000001 110111 110111", 0, SBY_DEC_ERR_CCOL},
      {"record cut short",
       "00000001 000001 1 0 00000000 1111111111111111 0001 0010 0011", 1,
       SBY_DEC_ERR_TRUNCATED},
      {"bits after the end code", "00000001 000000 0001", 0,
       SBY_DEC_ERR_PADDING},
  };

  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    int error = decode_string(cases[i].bits, cases[i].tot_en, 0);
    check(error == cases[i].expect, name, "%s: error %d, expected %d",
          cases[i].what, error, cases[i].expect);
  }

  /* stream start without NS */
  check(decode_string("00000001", 0, 1) == SBY_DEC_ERR_NO_NS, name,
        "missing NS accepted");

  /* 17 events in one stream */
  strcpy(text, "00000001");
  for (int e = 0; e < 16; e++) strcat(text, " 11100000001");
  check(decode_string(text, 0, 0) == SBY_DEC_ERR_TAG, name,
        "17 events accepted");
  strcpy(text, "00000001");
  for (int e = 0; e < 15; e++) strcat(text, " 11100000001");
  check(decode_string(text, 0, 0) == 0 && sby_model_dec_num_events() == 16, name,
        "16 events refused");

  /* internal tags 0 to 31 start with code 56 */
  check(decode_string("00010000 11100000101 11100011111", 0, 0) == 0, name,
        "code 56 refused as an internal tag");
  int tag, truncated, num_regions, stream, first;
  sby_model_dec_get_event(2, &tag, &truncated, &num_regions, &stream, &first);
  check(sby_model_dec_num_events() == 3 && tag == 0x1f && !first, name,
        "internal tag 1f decoded as %02x", tag);

  /* a block of padding alone, and a data block after the end code */
  test_format_t fmt = {0, 0, 0, 0, 0, 0};
  uint64_t data[3];
  strcpy(text, "00000001");
  for (int e = 0; e < 5; e++) strcat(text, " 11100000001");
  static bitstr_t str;
  str.len = 0;
  str_add(&str, text);
  check(str.len == 63, name, "directed stream is %d bits", str.len);
  str_blocks(&str, 0, 0, data);
  data[1] = 0;
  sby_model_dec_reset();
  check(decode_blocks(&fmt, data, 2) == SBY_DEC_ERR_PADDING, name,
        "padding-only block accepted");
  str.len = 0;
  str_add(&str, "00000001 000000");
  str_blocks(&str, 0, 0, data);
  data[1] = 1;
  sby_model_dec_reset();
  check(decode_blocks(&fmt, data, 2) == SBY_DEC_ERR_NO_NS, name,
        "block after the end code accepted");

  /* recovery at the next NS block */
  data[2] = (1ull << 63) | (0x42ull << 55);
  check(sby_model_dec_block(data[2]) == 0, name, "no recovery at NS");
  sby_model_dec_flush();
  sby_model_dec_get_event(sby_model_dec_num_events() - 1, &tag, &truncated,
                          &num_regions, &stream, &first);
  check(tag == 0x42 && first, name, "recovered stream decoded as tag %02x", tag);

  /* chip ID changes inside a stream */
  fmt.chipid_en = 1;
  strcat(text, " 11100000001");
  str.len = 0;
  str_add(&str, text);
  check(str_blocks(&str, 1, 1, data) == 2, name, "chip ID stream length");
  data[1] ^= 3ull << 61;
  sby_model_dec_reset();
  check(decode_blocks(&fmt, data, 2) == SBY_DEC_ERR_CHIPID, name,
        "chip ID change accepted");
  result(name, before);
}

static void test_encoder_checks(void) {
  const char *name = "encoder_checks";
  int before = failed;
  int errors = sby_model_enc_errors();

  sby_model_enc_stream_begin(0, 1, 0, 0, 0);
  sby_model_enc_event_begin(1);
  sby_model_enc_region(3, 10, 1, 0);
  sby_model_enc_region(3, 10, 1, 0); /* repeated */
  sby_model_enc_region(2, 11, 1, 0); /* ccol backwards */
  sby_model_enc_region(49, 0, 1, 0);
  sby_model_enc_region(4, 192, 1, 0);
  sby_model_enc_region(5, 0, 0, 0);
  sby_model_enc_event_end(0);
  sby_model_enc_stream_end();
  check(sby_model_enc_errors() == errors + 5, name, "%d errors counted",
        sby_model_enc_errors() - errors);
  result(name, before);
}

/* LINK TEST PATTERNS */
/* Polynomials and first blocks as the specification gives them */
static const int link_n[5] = {0, 7, 15, 23, 31};
static const int link_m[5] = {0, 6, 14, 18, 28};

/* Direct recurrence over an array, b(-n) to b(-1) set */
static uint8_t reference_bits[64 * 1200 + 32];

static void reference_prbs(int code, int bits) {
  int n = link_n[code];
  int m = link_m[code];
  uint8_t *b = reference_bits + n;
  for (int k = -n; k < 0; k++) b[k] = 1;
  for (int k = 0; k < bits; k++) b[k] = b[k - n] ^ b[k - m];
}

static uint64_t reference_block(int code, int index) {
  uint64_t block = 0;
  const uint8_t *b = reference_bits + link_n[code] + 64 * index;
  for (int i = 0; i < 64; i++) block = (block << 1) | b[i];
  return block;
}

static int prbs_bit(int code, uint64_t k) {
  return (int)(sby_model_link_block(code, 0, k / 64) >> (63 - k % 64)) & 1;
}

static void test_link_examples(void) {
  const char *name = "link_examples";
  int before = failed;
  uint64_t block;

  block = sby_model_link_block(SBY_LINK_PRBS7, 0, 0);
  check(block == 0x020C28F22CEA7D0Eull, name, "first PRBS7 block %016llx",
        (unsigned long long)block);
  block = sby_model_link_block(SBY_LINK_PRBS7, 0, 1);
  check(block == 0x24DADEC697732AFEull, name, "second PRBS7 block %016llx",
        (unsigned long long)block);
  block = sby_model_link_block(SBY_LINK_PRBS31, 0, 0);
  check(block == 0x0000000E000000FCull, name, "first PRBS31 block %016llx",
        (unsigned long long)block);

  /* clock, fixed word and counter */
  for (int k = 0; k < 3; k++)
    check(sby_model_link_block(SBY_LINK_CLOCK, 0x1234, (uint64_t)k) ==
              0xAAAAAAAAAAAAAAAAull,
          name, "clock block %d", k);
  check(sby_model_link_block(SBY_LINK_FIXED, 0xBEEF, 9) == 0xBEEFBEEFBEEFBEEFull,
        name, "fixed word 0xBEEF");
  check(sby_model_link_block(SBY_LINK_FIXED, 0x0001, 0) == 0x0001000100010001ull,
        name, "fixed word 0x0001");
  check(sby_model_link_block(SBY_LINK_COUNTER, 0xFFFF, 0) == 0, name,
        "counter block 0");
  check(sby_model_link_block(SBY_LINK_COUNTER, 0, 1) == 1, name,
        "counter block 1");
  check(sby_model_link_block(SBY_LINK_COUNTER, 0, 123456789) == 123456789,
        name, "counter block 123456789");
  result(name, before);
}

/* The model against the direct recurrence, read in order and at random */
static void test_link_prbs_reference(void) {
  const char *name = "link_prbs_reference";
  int before = failed;
  for (int code = SBY_LINK_PRBS7; code <= SBY_LINK_PRBS31; code++) {
    reference_prbs(code, 64 * 1200);
    for (int k = 0; k < 1200; k++) {
      uint64_t got = sby_model_link_block(code, 0, (uint64_t)k);
      if (got != reference_block(code, k)) {
        check(0, name, "code %d block %d is %016llx, recurrence gives %016llx",
              code, k, (unsigned long long)got,
              (unsigned long long)reference_block(code, k));
        break;
      }
    }
    for (int i = 0; i < 200; i++) {
      int k = rng_below(1200);
      uint64_t got = sby_model_link_block(code, 0, (uint64_t)k);
      check(got == reference_block(code, k), name,
            "code %d block %d read out of order", code, k);
    }
  }
  result(name, before);
}

/* The n-bit window first returns to the seed after 2^n - 1 bits */
static void test_link_prbs_period(void) {
  const char *name = "link_prbs_period";
  int before = failed;
  for (int code = SBY_LINK_PRBS7; code <= SBY_LINK_PRBS23; code++) {
    int n = link_n[code];
    uint64_t full = (1ull << n) - 1;
    uint64_t window = full;
    uint64_t period = 0;
    for (uint64_t k = 0; k <= full; k++) {
      window = ((window << 1) | (uint64_t)prbs_bit(code, k)) & full;
      if (window == full) {
        period = k + 1;
        break;
      }
    }
    check(period == full, name, "PRBS%d repeats after %llu bits", n,
          (unsigned long long)period);
  }

  /* PRBS7 bit by bit */
  for (uint64_t k = 0; k < 1000; k++)
    if (prbs_bit(SBY_LINK_PRBS7, k) != prbs_bit(SBY_LINK_PRBS7, k + 127)) {
      check(0, name, "PRBS7 bit %llu differs from bit %llu",
            (unsigned long long)k, (unsigned long long)(k + 127));
      break;
    }
  for (int p = 1; p < 127; p++) {
    int repeats = 1;
    for (uint64_t k = 0; k < 254 && repeats; k++)
      repeats = prbs_bit(SBY_LINK_PRBS7, k) == prbs_bit(SBY_LINK_PRBS7, k + p);
    check(!repeats, name, "PRBS7 repeats after %d bits", p);
  }
  result(name, before);
}

/* One flipped bit 63: one error for a seeded checker, three for a
   self-synchronizing one */
static void test_link_flip_errors(void) {
  const char *name = "link_flip_errors";
  int before = failed;
  static const int positions[5][3] = {
      {0, 0, 0}, {63, 57, 56}, {63, 49, 48}, {63, 45, 40}, {63, 35, 32}};
  for (int code = SBY_LINK_PRBS7; code <= SBY_LINK_PRBS31; code++) {
    uint64_t want = (1ull << positions[code][0]) | (1ull << positions[code][1]) |
                    (1ull << positions[code][2]);
    for (int flipped = -1; flipped < 4; flipped++) {
      int total = 0;
      int seeded = 0;
      sby_model_link_sync_reset(0, code);
      for (int k = 0; k < 4; k++) {
        uint64_t block = sby_model_link_block(code, 0, (uint64_t)k);
        uint64_t received = block ^ (k == flipped ? 1ull << 63 : 0);
        uint64_t errors;
        int count = sby_model_link_sync_block(0, received, &errors);
        total += count;
        for (uint64_t diff = block ^ received; diff; diff &= diff - 1) seeded++;
        if (k == flipped)
          check(count == 3 && errors == want, name,
                "code %d, block %d flipped: %d errors at %016llx", code, k,
                count, (unsigned long long)errors);
      }
      check(total == (flipped < 0 ? 0 : 3), name,
            "code %d, block %d flipped: %d errors in four blocks", code,
            flipped, total);
      check(seeded == (flipped < 0 ? 0 : 1), name,
            "code %d: seeded checker sees %d errors", code, seeded);
    }
  }
  result(name, before);
}

static void test_link_start_block(void) {
  const char *name = "link_start_block";
  int before = failed;
  int code;
  int word;

  check(sby_model_link_start_block(6, 0x1234) == 0x0400000000061234ull, name,
        "fixed word 0x1234 start block");
  check(sby_model_link_start_block(1, 0) == 0x0400000000010000ull, name,
        "PRBS7 start block");
  for (int c = 0; c < 8; c++) {
    int w = rng_below(0x10000);
    check(sby_model_link_start_decode(sby_model_link_start_block(c, w), &code,
                                      &word) == 0 &&
              code == c && word == w,
          name, "code %d word %04x round trip", c, w);
  }
  check(sby_model_link_start_decode(0x0300000000010000ull, &code, &word) < 0,
        name, "format marker taken for a start block");
  check(sby_model_link_start_decode(0x0400000000110000ull, &code, &word) < 0,
        name, "bit 20 set accepted");
  check(sby_model_link_start_decode(0x0480000000010000ull, &code, &word) < 0,
        name, "bit 55 set accepted");
  result(name, before);
}

/* TOT HISTOGRAM */
static uint64_t same_tot(int value) {
  uint64_t tot = 0;
  for (int i = 0; i < 16; i++) tot |= (uint64_t)(value & 0xf) << (4 * i);
  return tot;
}

static int hist_row_sum(int row) {
  int sum = 0;
  for (int bin = 0; bin < SBY_HIST_BINS; bin++)
    sum += sby_model_hist_counter(row * SBY_HIST_BINS + bin);
  return sum;
}

static int hist_nonzero(void) {
  int count = 0;
  for (int sel = 0; sel < SBY_HIST_COUNTERS; sel++)
    if (sby_model_hist_counter(sel) != 0) count++;
  return count;
}

static void test_hist_full_region(void) {
  const char *name = "hist_full_region";
  int before = failed;
  uint64_t ramp = 0;

  sby_model_hist_reset();
  check(sby_model_hist_count(1, 10, 0xffff, same_tot(7)) == 10, name,
        "region (1, 10) not counted in row 10");
  for (int bin = 0; bin < SBY_HIST_BINS; bin++)
    check(sby_model_hist_counter(10 * SBY_HIST_BINS + bin) == (bin == 7 ? 16 : 0),
          name, "row 10 bin %d holds %d", bin,
          sby_model_hist_counter(10 * SBY_HIST_BINS + bin));
  check(hist_nonzero() == 1, name, "%d counters nonzero", hist_nonzero());
  check(sby_model_hist_regions() == 1 && !sby_model_hist_saturated(), name,
        "regions %d saturated %d", sby_model_hist_regions(),
        sby_model_hist_saturated());

  /* pixel i with ToT i, then a partial map */
  for (int i = 0; i < 16; i++) ramp |= (uint64_t)i << (4 * i);
  sby_model_hist_count(2, 0, 0xffff, ramp);
  for (int bin = 0; bin < SBY_HIST_BINS; bin++)
    check(sby_model_hist_counter(192 * SBY_HIST_BINS + bin) == 1, name,
          "ramp: row 192 bin %d holds %d", bin,
          sby_model_hist_counter(192 * SBY_HIST_BINS + bin));
  sby_model_hist_count(2, 0, 0x8001, ramp | 0xf0);
  check(sby_model_hist_counter(192 * SBY_HIST_BINS + 0) == 2 &&
            sby_model_hist_counter(192 * SBY_HIST_BINS + 15) == 2 &&
            hist_row_sum(192) == 18,
        name, "pixels 0 and 15 of a partial map not counted alone");
  check(sby_model_hist_regions() == 3, name, "regions %d",
        sby_model_hist_regions());

  sby_model_hist_clear();
  check(hist_nonzero() == 0 && sby_model_hist_regions() == 0 &&
            !sby_model_hist_saturated(),
        name, "clear left counts");
  result(name, before);
}

static void test_hist_saturation(void) {
  const char *name = "hist_saturation";
  int before = failed;
  int sel = 5 * SBY_HIST_BINS + 3;

  sby_model_hist_reset();
  for (int i = 0; i < 255; i++) sby_model_hist_count(1, 5, 0xffff, same_tot(3));
  check(sby_model_hist_counter(sel) == 4080 && !sby_model_hist_saturated(),
        name, "255 full regions: %d, saturated %d",
        sby_model_hist_counter(sel), sby_model_hist_saturated());
  sby_model_hist_count(1, 5, 0x7fff, same_tot(3));
  check(sby_model_hist_counter(sel) == 4095 && sby_model_hist_saturated(),
        name, "4080 + 15: %d, saturated %d", sby_model_hist_counter(sel),
        sby_model_hist_saturated());
  sby_model_hist_count(1, 5, 0xffff, same_tot(3));
  check(sby_model_hist_counter(sel) == 4095, name, "past 4095: %d",
        sby_model_hist_counter(sel));

  /* one short of the top, then past it in one region */
  sby_model_hist_clear();
  for (int i = 0; i < 255; i++) sby_model_hist_count(1, 6, 0xffff, same_tot(9));
  sby_model_hist_count(1, 6, 0x3fff, same_tot(9));
  check(sby_model_hist_counter(6 * SBY_HIST_BINS + 9) == 4094 &&
            !sby_model_hist_saturated(),
        name, "4080 + 14: %d, saturated %d",
        sby_model_hist_counter(6 * SBY_HIST_BINS + 9),
        sby_model_hist_saturated());
  sby_model_hist_count(1, 6, 0xffff, same_tot(9));
  check(sby_model_hist_counter(6 * SBY_HIST_BINS + 9) == 4095 &&
            sby_model_hist_saturated() && hist_row_sum(6) == 4095,
        name, "4094 + 16: %d, saturated %d",
        sby_model_hist_counter(6 * SBY_HIST_BINS + 9),
        sby_model_hist_saturated());

  /* HIST_REGIONS saturates at 0xffff and is cleared by a write */
  for (int i = 0; i < 70000; i++) sby_model_hist_count(1, 7, 0x1, 0);
  check(sby_model_hist_regions() == 0xffff, name, "regions %d",
        sby_model_hist_regions());
  sby_model_hist_write_regions();
  check(sby_model_hist_regions() == 0 && sby_model_hist_saturated(), name,
        "regions write: regions %d, saturated %d", sby_model_hist_regions(),
        sby_model_hist_saturated());
  result(name, before);
}

static void test_hist_window_edges(void) {
  const char *name = "hist_window_edges";
  int before = failed;
  const int firsts[] = {1, 191, 1000, 4480, 8959, 8960};

  check(sby_model_hist_region_number(1, 0) == 0 &&
            sby_model_hist_region_number(48, 191) == 9215 &&
            sby_model_hist_region_number(2, 0) == 192 &&
            sby_model_hist_region_number(0, 5) < 0 &&
            sby_model_hist_region_number(49, 0) < 0 &&
            sby_model_hist_region_number(3, 192) < 0,
        name, "region numbers");

  for (size_t f = 0; f < sizeof(firsts) / sizeof(firsts[0]); f++) {
    int first = firsts[f];
    int offsets[4] = {-1, 0, 255, 256};
    int rows[4] = {-1, 0, 255, -1};
    sby_model_hist_reset();
    check(sby_model_hist_set_first(first) == first, name, "first %d stored",
          first);
    for (int k = 0; k < 4; k++) {
      int number = first + offsets[k];
      int row;
      if (number < 0 || number >= SBY_MAX_REGIONS) continue;
      row = sby_model_hist_count(number / 192 + 1, number % 192, 0x0101,
                                 same_tot(k + 1));
      check(row == rows[k], name, "first %d, region %d: row %d, expected %d",
            first, number, row, rows[k]);
    }
    check(sby_model_hist_counter(0 * SBY_HIST_BINS + 2) == 2 &&
              sby_model_hist_counter(255 * SBY_HIST_BINS + 3) == 2 &&
              hist_nonzero() == 2 && sby_model_hist_regions() == 2,
          name, "first %d: rows 0 and 255 alone hold counts", first);
  }

  /* region 0 and region 9215 */
  sby_model_hist_reset();
  check(sby_model_hist_count(1, 0, 0xffff, same_tot(15)) == 0 &&
            sby_model_hist_counter(15) == 16,
        name, "region 0 with the window at 0");
  check(sby_model_hist_count(48, 191, 0xffff, 0) < 0, name,
        "region 9215 counted with the window at 0");
  sby_model_hist_set_first(8960);
  check(sby_model_hist_count(48, 191, 0xffff, 0) == 255 &&
            sby_model_hist_counter(255 * SBY_HIST_BINS) == 16,
        name, "region 9215 with the window at 8960");
  check(sby_model_hist_count(1, 0, 0xffff, 0) < 0, name,
        "region 0 counted with the window at 8960");

  /* clamped writes */
  check(sby_model_hist_set_first(8961) == 8960 &&
            sby_model_hist_set_first(0x3fff) == 8960 &&
            sby_model_hist_set_first(0xffff) == 8960 &&
            sby_model_hist_set_first(0x10005) == 5 &&
            sby_model_hist_first() == 5,
        name, "HIST_FIRST clamping");
  result(name, before);
}

/* Against a plain sum of pixels, on random regions that stay far from 4095 */
static void test_hist_random(void) {
  const char *name = "hist_random";
  int before = failed;
  static int want[SBY_HIST_COUNTERS];
  int regions = 0;
  int first = 3000 + rng_below(1000);

  memset(want, 0, sizeof(want));
  sby_model_hist_reset();
  sby_model_hist_set_first(first);
  for (int i = 0; i < 20000; i++) {
    int number = first - 20 + rng_below(296);
    int hitmap = 1 + rng_below(0xffff);
    uint64_t tot = rng();
    sby_model_hist_count(number / 192 + 1, number % 192, hitmap, tot);
    if (number < first || number >= first + 256) continue;
    regions++;
    for (int pixel = 0; pixel < 16; pixel++)
      if ((hitmap >> pixel) & 1)
        want[(number - first) * 16 + (int)((tot >> (4 * pixel)) & 0xf)]++;
  }
  for (int sel = 0; sel < SBY_HIST_COUNTERS; sel++)
    check(sby_model_hist_counter(sel) == want[sel], name,
          "counter %d: %d, sum of pixels %d", sel, sby_model_hist_counter(sel),
          want[sel]);
  check(sby_model_hist_regions() == regions && !sby_model_hist_saturated(),
        name, "regions %d of %d", sby_model_hist_regions(), regions);
  result(name, before);
}

/* Regions parsed so far carry the number of their event */
static void test_dec_parsed(void) {
  const char *name = "dec_parsed";
  int before = failed;
  test_format_t fmt = {1, 1, 0, 0, 0, 0};
  int count = 6;
  int parsed = 0;

  for (int ev = 0; ev < count; ev++) make_event(&events[ev], 30);
  events[2].num_regions = 0;
  sby_model_enc_stream_begin(fmt.tree, fmt.tot_en, 0, 0, 0);
  for (int ev = 0; ev < count; ev++) {
    sby_model_enc_event_begin(events[ev].tag);
    for (int r = 0; r < events[ev].num_regions; r++)
      sby_model_enc_region(events[ev].region[r].ccol, events[ev].region[r].qrow,
                           events[ev].region[r].hitmap,
                           events[ev].region[r].tot);
    sby_model_enc_event_end(0);
  }
  sby_model_dec_reset();
  sby_model_dec_format(fmt.tree, fmt.tot_en, 0);
  for (int b = 0, n = sby_model_enc_stream_end(); b < n; b++) {
    sby_model_dec_block(sby_model_enc_get_block(b));
    check(sby_model_dec_num_parsed() >= parsed, name, "parsed count fell");
    parsed = sby_model_dec_num_parsed();
  }
  for (int ev = 0, index = 0; ev < count; ev++) {
    for (int r = 0; r < events[ev].num_regions; r++, index++) {
      int got_ev, ccol, qrow, hitmap;
      uint64_t tot;
      sby_model_dec_get_parsed(index, &got_ev, &ccol, &qrow, &hitmap, &tot);
      check(got_ev == ev && ccol == events[ev].region[r].ccol &&
                qrow == events[ev].region[r].qrow &&
                hitmap == events[ev].region[r].hitmap &&
                tot == (events[ev].region[r].tot & tot_mask(hitmap)),
            name, "parsed region %d is event %d (%d, %d), expected event %d",
            index, got_ev, ccol, qrow, ev);
    }
  }
  result(name, before);
}


/* TIMESTAMP FIELD */
static void test_ts_stream(void) {
  const char *name = "ts_stream";
  int before = failed;
  static bitstr_t want;
  test_format_t fmt = {1, 1, 0, 0, 0, 1};

  /* empty, one region, empty truncated, empty */
  events[0] = (test_event_t){.tag = 0x81, .ts = 0x1234};
  events[1] = (test_event_t){.tag = 0x02, .ts = 0xfffe, .num_regions = 1};
  events[1].region[0] = (test_region_t){9, 0, 0x0100, 0x0000000500000000ull};
  events[2] = (test_event_t){.tag = 0x03, .ts = 0x0001, .truncated = 1};
  events[3] = (test_event_t){.tag = 0x04, .ts = 0x8000};
  int num_blocks = encode(&fmt, 4, NULL);
  want.len = 0;
  str_add(&want, "10000001 0001001000110100");
  str_add(&want, "11100000010 1111111111111110");
  str_add(&want, "001001 1 0 00000000 0 10 10 10 0101");
  str_add(&want, "11100000011 0000000000000001 110111");
  str_add(&want, "11100000100 1000000000000000");
  check_blocks(name, &want, 0, 0, num_blocks);
  sby_model_dec_reset();
  round_trip(name, &fmt, 4);

  /* first event truncated after a region, plain without ToT */
  fmt = (test_format_t){0, 0, 0, 0, 0, 1};
  events[0] = (test_event_t){.tag = 0x3c, .ts = 0x00ff, .truncated = 1,
                             .num_regions = 1};
  events[0].region[0] = (test_region_t){2, 5, 0x0007, 0};
  num_blocks = encode(&fmt, 1, NULL);
  want.len = 0;
  str_add(&want, "00111100 0000000011111111");
  str_add(&want, "000010 1 0 00000101 0000000000000111 110111");
  check_blocks(name, &want, 0, 0, num_blocks);
  round_trip(name, &fmt, 1);

  /* an empty first event truncated right after its timestamp */
  fmt = (test_format_t){0, 1, 0, 0, 0, 1};
  events[0] = (test_event_t){.tag = 0xaa, .ts = 0xf0f0, .truncated = 1};
  num_blocks = encode(&fmt, 1, NULL);
  want.len = 0;
  str_add(&want, "10101010 1111000011110000 110111");
  check_blocks(name, &want, 0, 0, num_blocks);
  round_trip(name, &fmt, 1);

  /* the same events without the field decode with ts -1 */
  fmt.ts_en = 0;
  round_trip(name, &fmt, 1);

  /* the old calls send no timestamp */
  sby_model_enc_stream_begin(0, 0, 0, 0, 0);
  sby_model_enc_event_begin(0x3c);
  sby_model_enc_event_end(0);
  sby_model_enc_stream_end();
  check(sby_model_enc_stream_bits() == 8, name, "old calls give %d bits",
        sby_model_enc_stream_bits());
  result(name, before);
}

/* Streams of exactly one and two full blocks, with timestamps and chip ID.
   Tree mode without ToT: empty events, then one event whose single-pixel
   regions are a new ccol and its neighbours. */
static void test_ts_boundary(void) {
  const char *name = "ts_boundary";
  int before = failed;
  static bitstr_t want;

  for (int chipid_en = 0; chipid_en < 2; chipid_en++) {
    int payload = chipid_en ? 61 : 63;
    test_format_t fmt = {1, 0, chipid_en, 3, 0, 1};
    for (int length = 1; length <= 2; length++) {
      int target = length * payload;
      int found = 0;
      for (int count = 1; count <= 16 && !found; count++)
        for (int first = 0; first < 16 && !found; first++)
          for (int others = 0; others <= 4 && !found; others++)
            for (int pixel = 0; pixel < 16 && !found; pixel++) {
              int bits = 24 + 27 * (count - 1) + 16 + tree_length(1 << first) +
                         others * (2 + tree_length(1 << pixel));
              if (bits != target) continue;
              found = 1;
              for (int e = 0; e < count; e++)
                events[e] = (test_event_t){.tag = 0xf0 + e,
                                           .ts = 0xa5a5 ^ (e * 0x1111)};
              test_event_t *last = &events[count - 1];
              last->num_regions = 1 + others;
              last->region[0] = (test_region_t){17, 100, 1 << first, 0};
              for (int r = 1; r <= others; r++)
                last->region[r] = (test_region_t){17, 100 + r, 1 << pixel, 0};
              int num_blocks = encode(&fmt, count, NULL);
              check(num_blocks == length && sby_model_enc_stream_bits() == target,
                    name, "%d bits in %d blocks, expected %d in %d",
                    sby_model_enc_stream_bits(), num_blocks, target, length);
              expect_stream(&want, &fmt, count);
              check_blocks(name, &want, chipid_en, 3, num_blocks);
              sby_model_dec_reset();
              round_trip(name, &fmt, count);
              check(sby_model_dec_stream_chip_id(0) == (chipid_en ? 3 : 0),
                    name, "chip ID %d", sby_model_dec_stream_chip_id(0));
              printf("  %d bits: %d events, %d regions\n", target, count,
                     1 + others);
            }
      check(found, name, "no directed stream of %d bits", target);
    }
  }
  result(name, before);
}

static void test_ts_random_round_trip(void) {
  random_round_trip("ts_random_round_trip", 1);
}

/* Decodes a stream of one block without chip ID */
static void decode_one_block(const char *name, const char *bits) {
  static bitstr_t str;
  uint64_t data[2];
  str.len = 0;
  str_add(&str, bits);
  str_blocks(&str, 0, 0, data);
  check(sby_model_dec_block(data[0]) == 0, name, "stream %s refused", bits);
  sby_model_dec_flush();
}

static void test_ts_decoder(void) {
  const char *name = "ts_decoder";
  int before = failed;
  static bitstr_t str;
  uint64_t data[2];
  int tag, truncated, num_regions, stream, first;

  /* markers */
  sby_model_dec_reset();
  check(sby_model_dec_marker(0x0300000000000080ull) == 0x80, name,
        "timestamp marker refused");
  check(sby_model_dec_marker(0x0300000000000180ull) == -1, name,
        "marker with bit 8 set taken");
  check(sby_model_dec_marker(0x0100000000000000ull) == -1, name,
        "idle block taken as a marker");
  check(sby_model_dec_marker(0x0400000000000080ull) == -1, name,
        "test-start block taken as a marker");

  /* the last marker taken holds: tag 0x12, timestamp 0x3456, end */
  decode_one_block(name, "00010010 0011010001010110 000000");
  sby_model_dec_get_event(0, &tag, &truncated, &num_regions, &stream, &first);
  check(sby_model_dec_num_events() == 1 && tag == 0x12 &&
            sby_model_dec_get_event_ts(0) == 0x3456 && first,
        name, "event %02x ts %d", tag, sby_model_dec_get_event_ts(0));
  check(sby_model_dec_stream_ts_en(0) == 1, name, "stream flag not kept");

  /* a marker without the bit turns the field off for the next stream */
  check(sby_model_dec_marker(0x0300000000000002ull) == 0x02, name,
        "plain marker refused");
  decode_one_block(name, "00010010 000000");
  check(sby_model_dec_num_events() == 2 &&
            sby_model_dec_get_event_ts(1) == -1 &&
            sby_model_dec_stream_ts_en(1) == 0,
        name, "field read without FORMAT.TIMESTAMP");

  /* lane code 1 sets bit 5, which is not the timestamp bit of a marker */
  check(sby_model_dec_marker(0x0300000000000022ull) == 0x22, name,
        "marker with lane code 1 refused");
  decode_one_block(name, "00010011 000000");
  sby_model_dec_get_event(2, &tag, &truncated, &num_regions, &stream, &first);
  check(sby_model_dec_num_events() == 3 && tag == 0x13 &&
            sby_model_dec_get_event_ts(2) == -1 &&
            sby_model_dec_stream_ts_en(2) == 0,
        name, "lane code bit read as FORMAT.TIMESTAMP");

  /* an internal tag whose timestamp is cut by the end of the stream */
  str.len = 0;
  str_add(&str, "00000001 0000000000000001 11100000010 0000000000000010");
  str_add(&str, "11100000011 0");
  check(str.len == 63, name, "directed stream is %d bits", str.len);
  str_blocks(&str, 0, 0, data);
  sby_model_dec_reset();
  sby_model_dec_format_ts(0, 0, 0, 1);
  check(sby_model_dec_block(data[0]) == 0, name, "open stream refused");
  sby_model_dec_flush();
  check(sby_model_dec_last_error() == SBY_DEC_ERR_TRUNCATED, name,
        "cut timestamp gives error %d", sby_model_dec_last_error());
  result(name, before);
}

/* SELF-TRIGGER PREDICTOR */
typedef struct {
  int enable;
  int groups;
  int delay;
  int dead;
} st_regs_t;

static const st_regs_t st_reset_regs = {0, 0xff, 128, 16};
static st_regs_t st_regs;
static long long st_now;
static int st_due; /* index due in the last cycle, -1 */

static int st_cycle_in(int rst_n, uint64_t hit_or, int written, int load,
                       int value) {
  st_due = sby_model_st_step(st_now, rst_n, hit_or, st_regs.enable,
                             st_regs.groups, st_regs.delay, st_regs.dead,
                             written, load, value);
  st_now++;
  return st_due;
}

static int st_pulse(uint64_t hit_or) { return st_cycle_in(1, hit_or, 0, 0, 0); }

/* Returns the number of self-triggers due in n idle cycles */
static int st_idle(int n) {
  int due = 0;
  for (int i = 0; i < n; i++) due += st_pulse(0) >= 0;
  return due;
}

/* Reset for four cycles, then the given settings as if written while idle */
static void st_start(int enable, int groups, int delay, int dead) {
  sby_model_st_init();
  st_now = 0;
  st_regs = st_reset_regs;
  for (int i = 0; i < 4; i++) st_cycle_in(0, 0, 0, 0, 0);
  st_regs = (st_regs_t){enable, groups, delay, dead};
  st_cycle_in(1, 0, 1, 0, 0);
}

static void st_run_to(long long cycle) {
  while (st_now < cycle) st_pulse(0);
}

static int st_state(int index, long long *pulse, long long *strobe, int *tag,
                    int *ts) {
  return sby_model_st_get_candidate(index, pulse, strobe, tag, ts);
}

static void st_result(const char *name, int before) {
  check(sby_model_st_errors() == 0, name, "%d model errors",
        sby_model_st_errors());
  result(name, before);
}

static void test_st_single(void) {
  const char *name = "st_single";
  int before = failed;
  long long pulse, strobe;
  int tag, ts;

  st_start(1, 0xff, 10, 16);
  long long p = 100;
  st_run_to(p);
  check(st_pulse(1) < 0, name, "due in the pulse cycle");
  for (long long t = p + 1; t < p + 9; t++)
    check(st_pulse(0) < 0, name, "due in cycle P + %lld", t - p);
  check(st_pulse(0) == 0, name, "candidate not due in P + 9");
  check(st_idle(50) == 0, name, "second self-trigger");
  check(sby_model_st_num_candidates() == 1, name, "%d candidates",
        sby_model_st_num_candidates());
  check(st_state(0, &pulse, &strobe, &tag, &ts) == SBY_ST_DUE, name,
        "candidate not due");
  check(pulse == p && strobe == p + 10 && tag == 0, name,
        "pulse %lld strobe %lld tag %d", pulse, strobe, tag);
  /* counter 0 in the first cycle after reset (cycle 4) */
  check(ts == (int)(p - 4) && ts == sby_model_st_timestamp(p) &&
            ts == sby_model_st_event_ts(p + 9, 10),
        name, "timestamp %d, counter in P %d", ts, sby_model_st_timestamp(p));
  check(sby_model_st_timestamp(3) == 0 && sby_model_st_timestamp(4) == 0 &&
            sby_model_st_timestamp(5) == 1 && sby_model_st_timestamp(st_now) == -1,
        name, "counter around reset");

  /* the highest ccol, and every group alone */
  for (int group = 0; group < 8; group++) {
    st_start(1, 1 << group, 10, 2);
    st_pulse(~(0x3full << (6 * group)) & ((1ull << 48) - 1));
    st_idle(20);
    check(sby_model_st_num_candidates() == 0, name,
          "group %d alone: masked pulses give a candidate", group);
    st_pulse(1ull << (6 * group + 5));
    st_idle(20);
    check(sby_model_st_num_candidates() == 1, name,
          "group %d alone: ccol %d gives %d candidates", group, 6 * group + 6,
          sby_model_st_num_candidates());
    st_pulse(1ull << (6 * group));
    st_idle(20);
    check(sby_model_st_num_candidates() == 2, name,
          "group %d alone: ccol %d gives %d candidates", group, 6 * group + 1,
          sby_model_st_num_candidates() - 1);
  }

  /* every column in one cycle */
  st_start(1, 0xff, 10, 2);
  p = st_now;
  st_pulse((1ull << 48) - 1);
  st_idle(20);
  st_state(0, &pulse, &strobe, &tag, &ts);
  check(sby_model_st_num_candidates() == 1 && pulse == p && tag == 0, name,
        "48 columns in one cycle: %d candidates",
        sby_model_st_num_candidates());

  /* ENABLE clear */
  st_start(0, 0xff, 10, 2);
  for (int i = 0; i < 100; i++) st_pulse((uint64_t)rng() & ((1ull << 48) - 1));
  check(sby_model_st_num_candidates() == 0, name, "candidate with ENABLE clear");
  st_result(name, before);
}

static void test_st_dead_edges(void) {
  const char *name = "st_dead_edges";
  int before = failed;
  int deads[3] = {2, 16, 255};

  for (int i = 0; i < 3; i++) {
    int dead = deads[i];
    long long pulse, strobe;
    int tag, ts;

    /* P, P + DEAD refused, P + DEAD + 1 a candidate */
    st_start(1, 0xff, 300, dead);
    long long p = st_now + 5;
    st_run_to(p);
    st_pulse(1ull << 47);
    st_run_to(p + dead);
    st_pulse(1ull << 20);
    st_pulse(1ull << 3);
    st_idle(600);
    check(sby_model_st_num_candidates() == 2, name, "dead %d: %d candidates",
          dead, sby_model_st_num_candidates());
    st_state(1, &pulse, &strobe, &tag, &ts);
    check(pulse == p + dead + 1 && strobe == p + dead + 301 && tag == 1, name,
          "dead %d: second pulse %lld, strobe %lld, tag %d", dead, pulse - p,
          strobe - p, tag);

    /* pulses in every cycle of the dead time do not extend it */
    st_start(1, 0xff, 300, dead);
    p = st_now + 5;
    st_run_to(p);
    for (int k = 0; k <= dead + 1; k++) st_pulse(1);
    st_idle(600);
    st_state(1, &pulse, &strobe, &tag, &ts);
    check(sby_model_st_num_candidates() == 2 && pulse == p + dead + 1, name,
          "dead %d, pulse in every cycle: %d candidates, second at P + %lld",
          dead, sby_model_st_num_candidates(), pulse - p);
  }
  st_result(name, before);
}

static void test_st_delay_range(void) {
  const char *name = "st_delay_range";
  int before = failed;
  int delays[2] = {SBY_ST_DELAY_MIN, SBY_ST_DELAY_MAX};

  for (int i = 0; i < 2; i++) {
    int delay = delays[i];
    int count = 400;
    int ok = 1;
    long long p;

    /* one candidate, due in P + D - 1 and no other cycle */
    st_start(1, 0xff, delay, 2);
    p = st_now + 3;
    st_run_to(p);
    st_pulse(1);
    int dues = 0;
    long long due_cycle = -1;
    for (int k = 0; k < delay + 10; k++)
      if (st_pulse(0) >= 0) {
        dues++;
        due_cycle = st_now - 1;
      }
    check(dues == 1 && due_cycle == p + delay - 1, name,
          "delay %d: %d due, last in P + %lld", delay, dues, due_cycle - p);

    /* a burst at the dead-time spacing, every candidate due on time */
    st_start(1, 0xff, delay, 2);
    p = st_now + 3;
    st_run_to(p);
    for (int k = 0; k < count; k++) {
      st_pulse(1ull << (k % 48));
      st_idle(2);
    }
    st_idle(delay + 5);
    check(sby_model_st_num_candidates() == count, name, "delay %d: %d candidates",
          delay, sby_model_st_num_candidates());
    for (int k = 0; k < count && ok; k++) {
      long long pulse, strobe;
      int tag, ts;
      int state = st_state(k, &pulse, &strobe, &tag, &ts);
      ok = state == SBY_ST_DUE && pulse == p + 3 * k && strobe == pulse + delay &&
           tag == (k & 0xff) && ts == sby_model_st_timestamp(pulse);
      check(ok, name, "delay %d candidate %d: state %d pulse %lld strobe %lld tag %d",
            delay, k, state, pulse - p, strobe - pulse, tag);
    }
  }

  /* stored values, the whole word compared with the range (0x0405 holds 5 in
     the DELAY field) */
  static const int writes[][3] = {
      {SBY_REG_SELF_TRIG_DELAY, 0, 4},        {SBY_REG_SELF_TRIG_DELAY, 3, 4},
      {SBY_REG_SELF_TRIG_DELAY, 4, 4},        {SBY_REG_SELF_TRIG_DELAY, 1023, 1023},
      {SBY_REG_SELF_TRIG_DELAY, 1024, 1023},  {SBY_REG_SELF_TRIG_DELAY, 0xffff, 1023},
      {SBY_REG_SELF_TRIG_DEAD, 0, 2},         {SBY_REG_SELF_TRIG_DEAD, 1, 2},
      {SBY_REG_SELF_TRIG_DEAD, 255, 255},     {SBY_REG_SELF_TRIG_DEAD, 256, 255},
      {SBY_REG_SELF_TRIG_DEAD, 0xffff, 255},  {SBY_REG_SELF_TRIG, 0xffff, 0xff01},
      {SBY_REG_SELF_TRIG, 0x00fe, 0},         {SBY_REG_SELF_TRIG, 0xa5ff, 0xa501},
      {SBY_REG_SELF_TRIG_DELAY, 0x0405, 1023}, {SBY_REG_SELF_TRIG_DELAY, 0x8005, 1023},
      {SBY_REG_SELF_TRIG_DEAD, 0x0103, 255},  {SBY_REG_SELF_TRIG_DEAD, 0x8003, 255},
      {SBY_REG_TIMESTAMP, 0xfedc, 0xfedc},
      {SBY_REG_TIMESTAMP, 0x12345, 0x2345},   {0x24, 1, -1},
  };
  for (size_t i = 0; i < sizeof(writes) / sizeof(writes[0]); i++) {
    int got = sby_model_st_stored(writes[i][0], writes[i][1]);
    check(got == writes[i][2], name, "write %x to %02x stores %x, expected %x",
          writes[i][1], writes[i][0], got, writes[i][2]);
  }
  st_result(name, before);
}

/* Delay 50 and dead 2, then one pulse, whose cycle is returned */
static long long st_start_pulse(void) {
  st_start(1, 0xff, 50, 2);
  long long pulse = st_now + 10;
  st_run_to(pulse);
  st_pulse(1);
  return pulse;
}

static void test_st_clearing_write(void) {
  const char *name = "st_clearing_write";
  int before = failed;
  long long pulse, strobe;
  int tag, ts;

  /* due in W still goes out, the rest pending is dropped */
  long long a = st_start_pulse();
  st_idle(2);
  st_pulse(1); /* a + 3, due a + 52 */
  st_run_to(a + 49);
  check(st_cycle_in(1, 0, 1, 0, 0) == 0, name, "due in W not sent");
  st_idle(100);
  check(st_state(0, &pulse, &strobe, &tag, &ts) == SBY_ST_DUE && tag == 0, name,
        "first candidate state");
  check(st_state(1, &pulse, &strobe, &tag, &ts) == SBY_ST_DROPPED && tag == -1,
        name, "pending candidate survived the write");
  long long p = st_now;
  st_pulse(1);
  st_idle(60);
  check(st_state(2, &pulse, &strobe, &tag, &ts) == SBY_ST_DUE && pulse == p &&
            tag == 1,
        name, "after the write: tag %d, expected 1", tag);

  /* due in W + 1 is dropped */
  a = st_start_pulse();
  st_run_to(a + 48);
  check(st_cycle_in(1, 0, 1, 0, 0) < 0, name, "due one cycle early");
  check(st_idle(100) == 0, name, "candidate due in W + 1 sent");
  check(st_state(0, &pulse, &strobe, &tag, &ts) == SBY_ST_DROPPED, name,
        "candidate due in W + 1 not dropped");

  /* pulses of W - 1 and W dropped, W + 1 taken inside the old dead time, and
     the tag counter keeps counting */
  st_start(1, 0xff, 20, 200);
  a = st_now + 10;
  st_run_to(a);
  st_pulse(1);
  st_idle(40); /* due, tag 0 */
  long long w = st_now + 1;
  st_pulse(1ull << 10);             /* W - 1 */
  st_cycle_in(1, 1ull << 11, 1, 0, 0); /* W */
  st_pulse(1ull << 12);             /* W + 1 */
  st_idle(40);
  check(sby_model_st_num_candidates() == 2, name, "%d candidates",
        sby_model_st_num_candidates());
  st_state(1, &pulse, &strobe, &tag, &ts);
  check(pulse == w + 1 && strobe == w + 21 && tag == 1, name,
        "after the write: pulse W + %lld, tag %d", pulse - w, tag);

  /* a write that clears ENABLE in the due cycle still has it decided */
  a = st_start_pulse();
  st_run_to(a + 49);
  st_regs.enable = 0;
  check(st_cycle_in(1, 0, 1, 0, 0) == 0, name, "due in W with ENABLE clear");
  st_pulse(1);
  check(st_idle(60) == 0 && sby_model_st_num_candidates() == 1, name,
        "candidate with ENABLE clear");

  /* DELAY writes in the due cycle: strobe from the old value, timestamp
     C(P) + old - new, with C(a) = a - 4 after the four reset cycles */
  static const int new_delays[2] = {20, 1023};
  for (int i = 0; i < 2; i++) {
    a = st_start_pulse();
    st_run_to(a + 49);
    st_regs.delay = new_delays[i];
    check(st_cycle_in(1, 0, 1, 0, 0) == 0, name, "delay write: due in W not sent");
    st_state(0, &pulse, &strobe, &tag, &ts);
    int want = (int)((a - 4 + 50 - new_delays[i]) & 0xffff);
    check(strobe == a + 50 && ts == want, name,
          "delay 50 to %d in W: strobe P + %lld, ts %d, expected %d",
          new_delays[i], strobe - a, ts, want);
  }

  /* a write of the same values clears as well */
  st_start(1, 0xff, 30, 2);
  st_pulse(1);
  st_idle(5);
  st_cycle_in(1, 0, 1, 0, 0);
  check(st_idle(60) == 0, name, "candidate survived a write of equal values");
  st_result(name, before);
}

static void test_st_reset(void) {
  const char *name = "st_reset";
  int before = failed;
  long long pulse, strobe;
  int tag, ts;

  st_start(1, 0xff, 30, 2);
  for (int k = 0; k < 5; k++) {
    st_pulse(1);
    st_idle(2);
  }
  st_idle(30); /* tags 0 to 4 */
  st_pulse(1); /* pending at the reset */
  st_idle(3);
  st_regs = st_reset_regs;
  st_cycle_in(0, 1, 0, 0, 0);
  st_cycle_in(0, 1, 0, 0, 0); /* pulse in the last reset cycle */
  long long first = st_now;
  st_pulse(0);
  check(sby_model_st_num_candidates() == 6 &&
            st_state(5, &pulse, &strobe, &tag, &ts) == SBY_ST_DROPPED,
        name, "pending candidate survived reset");
  check(sby_model_st_timestamp(first) == 0 &&
            sby_model_st_timestamp(first - 1) == 0,
        name, "counter %d after reset", sby_model_st_timestamp(first));

  /* registers at reset values after reset: ENABLE clear */
  st_pulse(1);
  st_idle(200);
  check(sby_model_st_num_candidates() == 6, name, "candidate with ENABLE reset");

  /* command timestamps below zero wrap: 5 + 1 - 128 and 0 + 1 - 4 */
  check(sby_model_st_event_ts(first + 5, 128) == 65414 &&
            sby_model_st_event_ts(first, 4) == 65533,
        name, "command timestamps %d %d after reset",
        sby_model_st_event_ts(first + 5, 128), sby_model_st_event_ts(first, 4));
  st_regs = (st_regs_t){1, 0xff, 30, 2};
  st_cycle_in(1, 0, 1, 0, 0);
  long long p = st_now;
  st_pulse(1);
  st_idle(40);
  check(st_state(6, &pulse, &strobe, &tag, &ts) == SBY_ST_DUE && pulse == p &&
            tag == 0 && ts == (int)(p - first),
        name, "after reset: pulse %lld tag %d ts %d", pulse - p, tag, ts);
  st_result(name, before);
}

static void test_st_tag_wrap(void) {
  const char *name = "st_tag_wrap";
  int before = failed;
  int ok = 1;

  st_start(1, 0xff, 4, 2);
  for (int k = 0; k < 600; k++) {
    st_pulse(1ull << 30);
    st_idle(2);
  }
  st_idle(10);
  check(sby_model_st_num_candidates() == 600, name, "%d candidates",
        sby_model_st_num_candidates());
  for (int k = 0; k < 600 && ok; k++) {
    long long pulse, strobe;
    int tag, ts;
    st_state(k, &pulse, &strobe, &tag, &ts);
    ok = tag == (k & 0xff);
    check(ok, name, "candidate %d has tag %d", k, tag);
    ok = ok && sby_model_st_find(tag, ts, k > 0 ? k - 1 : 0) == k;
    check(ok, name, "candidate %d not found by tag and timestamp", k);
  }
  st_result(name, before);
}

static void test_st_timestamp(void) {
  const char *name = "st_timestamp";
  int before = failed;
  long long pulse, strobe;
  int tag, ts;

  st_start(1, 0xff, 10, 2);
  st_idle(20);

  /* a load with a candidate pending: C(t) + 1 - D, not the count at the pulse */
  long long p0 = st_now;
  st_pulse(1);
  st_idle(2);
  long long w = st_now;
  st_cycle_in(1, 0, 0, 1, 65530);
  check(sby_model_st_timestamp(w) == 65530 && sby_model_st_timestamp(w - 1) ==
            (int)(w - 1 - 4),
        name, "load: %d in W", sby_model_st_timestamp(w));

  /* pulses on both sides of the wrap */
  st_run_to(w + 3);
  st_pulse(1);   /* count 65533 */
  st_run_to(w + 8);
  st_pulse(1);   /* count 2 */
  st_idle(30);
  check(sby_model_st_timestamp(w + 5) == 65535 &&
            sby_model_st_timestamp(w + 6) == 0 &&
            sby_model_st_timestamp(w + 7) == 1,
        name, "wrap: %d %d %d", sby_model_st_timestamp(w + 5),
        sby_model_st_timestamp(w + 6), sby_model_st_timestamp(w + 7));
  st_state(0, &pulse, &strobe, &tag, &ts);
  check(pulse == p0 && ts == (int)((65530 + (p0 + 9 - w) + 1 - 10) & 0xffff),
        name, "candidate pending at the load has ts %d", ts);
  st_state(1, &pulse, &strobe, &tag, &ts);
  check(pulse == w + 3 && ts == 65533, name, "before the wrap: ts %d", ts);
  st_state(2, &pulse, &strobe, &tag, &ts);
  check(pulse == w + 8 && ts == 2 && tag == 2, name, "after the wrap: ts %d", ts);

  /* command trigger timestamps and a full lap */
  check(sby_model_st_event_ts(w + 20, 10) == (int)((20 + 1 - 10 + 65530) & 0xffff),
        name, "event ts %d", sby_model_st_event_ts(w + 20, 10));
  st_idle(65536);
  check(sby_model_st_timestamp(st_now - 1) == sby_model_st_timestamp(st_now - 65537),
        name, "no lap of 65536");
  st_result(name, before);
}

/* The plan's register-level unit: port register, dead counter, a ring of
   1024 bits with its own pointer, the due flop and the tag counter, and the
   timestamp counter. Run against the predictor on random traffic. */
static struct {
  uint64_t port;
  int dead_count;
  uint8_t ring[1024];
  int ptr;
  int due_flop;
  int tag;
  int count;
} ring_ref;

static int ring_ref_cycle(int rst_n, uint64_t hit_or, const st_regs_t *regs,
                          int written, int load, int value, int *tag, int *ts) {
  int count = load ? value : ring_ref.count;
  int due = rst_n && ring_ref.due_flop;
  uint64_t mask = 0;

  for (int group = 0; group < 8; group++)
    if ((regs->groups >> group) & 1) mask |= 0x3full << (6 * group);
  *tag = ring_ref.tag;
  *ts = (count + 1 - regs->delay) & 0xffff;

  if (!rst_n) {
    memset(&ring_ref, 0, sizeof(ring_ref));
    return 0;
  }
  int candidate = !written && regs->enable && (ring_ref.port & mask) &&
                  ring_ref.dead_count == 0;
  int read = (ring_ref.ptr + 1) % 1024;
  ring_ref.due_flop = ring_ref.ring[read];
  ring_ref.ring[read] = 0;
  if (candidate) ring_ref.ring[(ring_ref.ptr + regs->delay - 2) % 1024] = 1;
  ring_ref.dead_count = candidate ? regs->dead
                                  : ring_ref.dead_count ? ring_ref.dead_count - 1 : 0;
  if (written) {
    memset(ring_ref.ring, 0, sizeof(ring_ref.ring));
    ring_ref.port = 0;
    ring_ref.dead_count = 0;
    ring_ref.due_flop = 0;
  } else {
    ring_ref.port = hit_or;
  }
  if (due) ring_ref.tag = (ring_ref.tag + 1) & 0xff;
  ring_ref.ptr = (ring_ref.ptr + 1) % 1024;
  ring_ref.count = (count + 1) & 0xffff;
  return due;
}

static void test_st_ring_reference(void) {
  const char *name = "st_ring_reference";
  int before = failed;
  int dues = 0, drops = 0, writes = 0, resets = 0, loads = 0;
  int reset_left = 3;
  int density = 8;

  sby_model_st_init();
  memset(&ring_ref, 0, sizeof(ring_ref));
  st_regs = st_reset_regs;
  st_now = 1000;
  for (int t = 0; t < 1500000 && failed - before < 10; t++) {
    int rst_n = 1, written = 0, load = 0, value = 0;
    uint64_t hit_or = 0;
    int ref_tag, ref_ts;

    if (reset_left > 0) {
      rst_n = 0;
      reset_left--;
      st_regs = st_reset_regs;
    } else if (rng_below(200000) == 0) {
      reset_left = 1 + rng_below(3);
      rst_n = 0;
      reset_left--;
      st_regs = st_reset_regs;
      resets++;
    } else if (rng_below(3000) == 0) {
      int choice = rng_below(4);
      written = 1;
      writes++;
      if (choice == 0) st_regs.enable = rng_below(8) != 0;
      if (choice == 1) st_regs.groups = (int)(rng() & 0xff);
      if (choice == 2)
        st_regs.delay = sby_model_st_stored(SBY_REG_SELF_TRIG_DELAY,
                                            rng_below(3) ? rng_below(1100) : 0xffff);
      if (choice == 3)
        st_regs.dead = sby_model_st_stored(SBY_REG_SELF_TRIG_DEAD, rng_below(300));
      density = 2 + rng_below(100);
    } else if (rng_below(20000) == 0) {
      load = 1;
      value = rng_below(65536);
      loads++;
    }
    if (rng_below(density) == 0) hit_or = rng() & rng() & ((1ull << 48) - 1);

    int expect_count = load ? value : ring_ref.count;
    int ref_due = ring_ref_cycle(rst_n, hit_or, &st_regs, written, load, value,
                                 &ref_tag, &ref_ts);
    int due = st_cycle_in(rst_n, hit_or, written, load, value);
    int ts_now = sby_model_st_timestamp(st_now - 1);
    check(ts_now == expect_count, name, "cycle %lld: counter %d, reference %d",
          st_now - 1, ts_now, expect_count);
    check((due >= 0) == ref_due, name, "cycle %lld: due %d, reference %d",
          st_now - 1, due >= 0, ref_due);
    if (due >= 0 && ref_due) {
      long long pulse, strobe;
      int tag, ts;
      st_state(due, &pulse, &strobe, &tag, &ts);
      check(tag == ref_tag && ts == ref_ts && strobe == st_now, name,
            "cycle %lld: tag %d ts %d strobe %lld, reference %d %d", st_now - 1,
            tag, ts, strobe, ref_tag, ref_ts);
      dues++;
    }
  }
  for (int k = 0; k < sby_model_st_num_candidates(); k++) {
    long long pulse, strobe;
    int tag, ts;
    drops += st_state(k, &pulse, &strobe, &tag, &ts) == SBY_ST_DROPPED;
  }
  check(sby_model_st_errors() == 0, name, "%d model errors",
        sby_model_st_errors());
  check(dues > 5000 && drops > 50 && writes > 100 && resets > 0 && loads > 10,
        name, "corners not reached: %d due, %d dropped, %d writes, %d resets, %d loads",
        dues, drops, writes, resets, loads);
  printf("  %d due, %d dropped, %d writes, %d resets, %d loads\n", dues, drops,
         writes, resets, loads);
  result(name, before);
}

static void test_st_model_checks(void) {
  const char *name = "st_model_checks";
  int before = failed;
  long long pulse, strobe;
  int tag, ts;

  /* a gap is idle cycles */
  st_start(1, 0xff, 10, 2);
  long long p = st_now;
  st_pulse(1);
  st_now += 30;
  st_pulse(0);
  check(sby_model_st_num_candidates() == 1 &&
            st_state(0, &pulse, &strobe, &tag, &ts) == SBY_ST_DUE && pulse == p,
        name, "gap lost the candidate");
  check(sby_model_st_timestamp(st_now - 1) == sby_model_st_timestamp(p) + 31,
        name, "gap not counted");
  check(sby_model_st_errors() == 0, name, "gap counted as an error");

  /* a repeated cycle, values out of range, a delay change with no write */
  st_now--;
  st_pulse(0);
  check(sby_model_st_errors() == 1, name, "repeated cycle taken");
  st_regs.delay = 3;
  st_pulse(0);
  check(sby_model_st_errors() == 2, name, "delay 3 taken");
  st_regs.delay = 10;
  st_pulse(0);
  st_pulse(1);
  st_idle(2);
  st_regs.delay = 11;
  st_pulse(0);
  check(sby_model_st_errors() == 3, name, "delay change without a write taken");
  result(name, before);
}

/* AGGREGATION INPUT */
#define AGG_FIFO 8
#define AGG_MAX_SEEN 400000
#define OWN_MAX_EVENTS 4096

enum { SIM_WAIT_MARKER, SIM_WAIT_START, SIM_FORWARD, SIM_DROP };

/* A plain input unit that forwards in the cycle a block arrives */
typedef struct {
  int state;
  int in_test;
  int cut_owed;
  uint64_t fifo[AGG_FIFO];
  int fifo_ctrl[AGG_FIFO];
  int head;
  int count;
  int forwarded;
  int dropped;
  int errors;
  int cuts;
} agg_sim_t;

static void sim_push(agg_sim_t *sim, uint64_t block, int ctrl) {
  int tail = (sim->head + sim->count) % AGG_FIFO;
  sim->fifo[tail] = block;
  sim->fifo_ctrl[tail] = ctrl;
  sim->count++;
}

static void sim_cycle(agg_sim_t *sim, int input, int valid, int ctrl,
                      uint64_t block) {
  int room = AGG_FIFO - sim->count;
  int type = (int)(block >> 56);

  if (sim->cut_owed && room > 0) {
    sim_push(sim, 0x05ull << 56 | (uint64_t)input, 1);
    sim->cut_owed = 0;
    sim->cuts++;
    room--;
  }
  if (!valid) return;

  if (ctrl) {
    if (type == 0x01) return;
    if (type == 0x04) {
      sim->in_test = 1;
      return;
    }
    if (type == 0x02 || type == 0x03) {
      if (type == 0x03) sim->in_test = 0;
      if (sim->state == SIM_WAIT_MARKER) sim->state = SIM_WAIT_START;
      if (room > 0) {
        sim_push(sim, (block & 0x00ffffffffffffffull) |
                          (uint64_t)(0x80 + 0x10 * (input + 1) + type) << 56,
                 1);
        sim->forwarded++;
      } else {
        sim->dropped++;
      }
      return;
    }
    sim->errors++;
    return;
  }

  if (sim->in_test || sim->state == SIM_WAIT_MARKER) return;
  if (block >> 63) {
    if (room > 0) {
      sim_push(sim, block, 0);
      sim->forwarded++;
      sim->state = SIM_FORWARD;
    } else {
      sim->dropped++;
      sim->state = SIM_DROP;
    }
  } else if (sim->state == SIM_FORWARD) {
    if (room > 0) {
      sim_push(sim, block, 0);
      sim->forwarded++;
    } else {
      sim->dropped++;
      sim->state = SIM_DROP;
      sim->cut_owed = 1;
    }
  } else if (sim->state == SIM_DROP) {
    sim->dropped++;
  }
}

typedef struct {
  int num_nb;
  int own_format;       /* marker byte of our deal */
  double own_rate;      /* own streams per cycle */
  long long cycles;
  long long set_cycle;
  long long stall_from; /* no deal in [stall_from, stall_to) */
  long long stall_to;
} agg_run_t;

static agg_sim_t agg_sim[SBY_NUM_AGG];
static int own_tag[OWN_MAX_EVENTS];
static int own_regions[OWN_MAX_EVENTS];
static int own_events;

/* One event of ours, one to three regions, in a stream of its own */
static int own_stream(int format, uint64_t *own_queue, int queued) {
  int regions = 1 + rng_below(3);
  int blocks;
  sby_model_enc_stream_begin(format & 1, (format >> 1) & 1, (format >> 2) & 1,
                             (format >> 3) & 3, 0);
  sby_model_enc_event_begin(own_events & 0xff);
  for (int r = 0; r < regions; r++)
    sby_model_enc_region(1 + 10 * r + rng_below(10), rng_below(192),
                         1 + rng_below(0xffff), rng());
  sby_model_enc_event_end(0);
  blocks = sby_model_enc_stream_end();
  own_tag[own_events] = own_events & 0xff;
  own_regions[own_events] = regions;
  own_events++;
  for (int b = 0; b < blocks; b++)
    own_queue[queued + b] = sby_model_enc_get_block(b);
  return queued + blocks;
}

static uint64_t own_queue[1 << 16];

/* Neighbors already set up. Runs the inputs and a deal of one block per cycle
   into the receiver, then drains. */
static void agg_run(const agg_run_t *run) {
  int own_head = 0;
  int own_len = 0;
  int share = 0;
  int pointer = 0;
  long long t;

  memset(agg_sim, 0, sizeof(agg_sim));
  own_events = 0;
  sby_model_rx_reset();
  sby_model_rx_format(0, run->own_format);
  for (int i = 0; i < run->num_nb; i++)
    sby_model_rx_format(1 + i, sby_model_nb_format(i));

  for (t = 0;; t++) {
    int busy = 0;
    int waiting = 0;
    for (int i = 0; i < run->num_nb; i++) {
      uint64_t data = 0;
      int ctrl = 0;
      int valid = t < run->cycles ? sby_model_nb_cycle(i, t, &data, &ctrl) : 0;
      sim_cycle(&agg_sim[i], i, valid && t >= run->set_cycle, ctrl, data);
      busy |= agg_sim[i].count > 0 || agg_sim[i].cut_owed;
      waiting |= agg_sim[i].count > 0;
    }
    if (t < run->cycles && own_len < (1 << 15) &&
        (double)(rng() % 1000000) / 1e6 < run->own_rate) {
      if (own_head == own_len) own_head = own_len = 0;
      own_len = own_stream(run->own_format, own_queue, own_len);
    }
    if (t >= run->cycles && !busy && own_head == own_len) break;
    if (t >= run->stall_from && t < run->stall_to) continue;

    /* deal */
    if (own_head < own_len && (share == 3 || !waiting)) {
      sby_model_rx_block(0, own_queue[own_head++]);
      share = 0;
    } else if (waiting) {
      for (int k = 0; k < run->num_nb; k++) {
        agg_sim_t *sim = &agg_sim[(pointer + k) % run->num_nb];
        if (!sim->count) continue;
        sby_model_rx_block(sim->fifo_ctrl[sim->head], sim->fifo[sim->head]);
        sim->head = (sim->head + 1) % AGG_FIFO;
        sim->count--;
        pointer = (pointer + k + 1) % run->num_nb;
        if (own_head < own_len) share++;
        break;
      }
    }
  }
  sby_model_rx_flush();
}

/* Our own events against what we encoded */
static void check_own_events(const char *name) {
  int count = sby_model_rx_num_events(0);
  check(count == own_events, name, "our chip: %d events decoded, %d encoded",
        count, own_events);
  for (int ev = 0; ev < count && ev < own_events; ev++) {
    int tag, truncated, regions, stream, first;
    sby_model_rx_get_event(0, ev, &tag, &truncated, &regions, &stream, &first);
    if (tag != own_tag[ev] || regions != own_regions[ev]) {
      check(0, name, "our event %d: tag %d regions %d, want %d and %d", ev, tag,
            regions, own_tag[ev], own_regions[ev]);
      break;
    }
  }
}

/* Check of neighbor n on input n, against the plain input unit */
static void check_neighbor(const char *name, int n, long long set_cycle,
                           int *streams) {
  sby_agg_result_t res;
  int events = 0;
  int mismatches = sby_model_agg_check(n, n, set_cycle, -1, &res);
  check(mismatches == 0, name, "neighbor %d: %s", n, res.message);
  check(res.forwarded == agg_sim[n].forwarded, name,
        "neighbor %d: %d forwarded, input unit %d", n, res.forwarded,
        agg_sim[n].forwarded);
  check(res.missing == agg_sim[n].dropped && res.uncertain == 0, name,
        "neighbor %d: %d missing (%d uncertain), input unit dropped %d", n,
        res.missing, res.uncertain, agg_sim[n].dropped);
  check(res.cuts == agg_sim[n].cuts, name, "neighbor %d: %d cuts, input unit %d",
        n, res.cuts, agg_sim[n].cuts);
  check(res.errors == agg_sim[n].errors, name,
        "neighbor %d: %d errors, input unit %d", n, res.errors,
        agg_sim[n].errors);
  mismatches = sby_model_agg_compare_events(n, n, streams, &events);
  check(mismatches == 0, name, "neighbor %d events: %s", n,
        sby_model_agg_message());
  check(*streams > 0 && events > 0, name,
        "neighbor %d: %d streams and %d events compared", n, *streams, events);
}

static int count_fate(int n, int fate) {
  int count = 0;
  for (int s = 0; s < sby_model_nb_num_streams(n); s++)
    count += sby_model_agg_stream_fate(n, s) == fate;
  return count;
}

/* The checker on the receiver's blocks of input n, with one seen block
   removed, replaced or added at index */
static uint64_t alt_sent[AGG_MAX_SEEN], alt_seen[AGG_MAX_SEEN];
static int alt_sent_ctrl[AGG_MAX_SEEN], alt_seen_ctrl[AGG_MAX_SEEN];
static long long alt_cycle[AGG_MAX_SEEN];

enum { EDIT_NONE, EDIT_REMOVE, EDIT_INSERT };

static int check_edited(int n, long long set_cycle, int edit, int index,
                        int ctrl, uint64_t block) {
  int num_sent = sby_model_nb_num_sent(n);
  int num_seen = 0;
  long long set = set_cycle;
  long long clear = -1;
  sby_agg_result_t res;

  for (int i = 0; i < num_sent && i < AGG_MAX_SEEN; i++)
    alt_sent_ctrl[i] = sby_model_nb_get_sent(n, i, &alt_sent[i], &alt_cycle[i]);
  for (int i = 0; i < sby_model_rx_num_seen(n) && num_seen < AGG_MAX_SEEN - 1;
       i++) {
    if (i == index && edit == EDIT_INSERT) {
      alt_seen[num_seen] = block;
      alt_seen_ctrl[num_seen++] = ctrl;
    }
    if (i == index && edit == EDIT_REMOVE) continue;
    alt_seen_ctrl[num_seen] = sby_model_rx_get_seen(n, i, &alt_seen[num_seen]);
    num_seen++;
  }
  return sby_model_agg_check_blocks(n, alt_sent, alt_sent_ctrl, alt_cycle,
                                    num_sent, alt_seen, alt_seen_ctrl, num_seen,
                                    &set, &clear, 1, NULL, &res);
}

static int find_seen(int n, int ctrl, uint64_t mask, uint64_t value, int from) {
  for (int i = from; i < sby_model_rx_num_seen(n); i++) {
    uint64_t block;
    if (sby_model_rx_get_seen(n, i, &block) == ctrl && (block & mask) == value)
      return i;
  }
  return -1;
}

static void test_agg_filter(void) {
  const char *name = "agg_filter";
  int before = failed;
  uint64_t out;

  for (int n = 0; n < SBY_NUM_AGG; n++) {
    int base = 0x92 + 0x10 * n;
    check(sby_model_agg_filter(n, 1, 0x0200123400000000ull, &out) ==
                  SBY_AGG_CONTROL &&
              out == ((uint64_t)base << 56 | 0x00123400000000ull),
          name, "input %d read-back %016llx", n, (unsigned long long)out);
    check(sby_model_agg_filter(n, 1, 0x03000000000000d7ull, &out) ==
                  SBY_AGG_CONTROL &&
              out == ((uint64_t)(base + 1) << 56 | 0xd7),
          name, "input %d marker %016llx", n, (unsigned long long)out);
    check(sby_model_agg_filter(n, 1, 0x0100000000000000ull, &out) == SBY_AGG_IDLE,
          name, "idle");
    check(sby_model_agg_filter(n, 1, 0x0400000000051234ull, &out) == SBY_AGG_TEST,
          name, "test start");
    check(sby_model_agg_filter(n, 0, 0x0400000000051234ull, &out) ==
                  SBY_AGG_DATA &&
              out == 0x0400000000051234ull,
          name, "data block with a control type byte");
    for (int type = 0; type < 256; type++)
      if (type < 1 || type > 4)
        check(sby_model_agg_filter(n, 1, (uint64_t)type << 56, &out) ==
                  SBY_AGG_ERROR,
              name, "type %02x is an error", type);
    check(sby_model_agg_cut_block(n) == (0x05ull << 56 | (uint64_t)n), name,
          "cut block of input %d", n);
  }
  result(name, before);
}

static void test_agg_round_trip(void) {
  const char *name = "agg_round_trip";
  int before = failed;
  agg_run_t run = {1, 0x06, 0.002, 60000, 0, -1, -1};
  int streams = 0;
  int index;

  sby_model_nb_init(0, 11, 1, 0x03);
  sby_model_nb_workload(0, 2e-4, 4, 0, 1.0 / 80);
  sby_model_nb_traffic(0, 0.2, 0.05, 0.2, 0.0);
  agg_run(&run);

  check(agg_sim[0].dropped == 0, name, "input unit dropped %d",
        agg_sim[0].dropped);
  check_neighbor(name, 0, run.set_cycle, &streams);
  check(count_fate(0, SBY_AGG_STREAM_DELIVERED) == streams, name,
        "%d streams delivered, %d compared",
        count_fate(0, SBY_AGG_STREAM_DELIVERED), streams);
  check(sby_model_rx_errors() == 0, name, "receiver: %s", sby_model_rx_message());
  check_own_events(name);
  check(find_seen(0, 1, 0xffull << 56, 0x93ull << 56, 1) > 0, name,
        "no format change forwarded");

  /* a data block lost without a trace must be seen */
  index = find_seen(0, 0, 1ull << 63, 0, 100);
  check(index > 0 && check_edited(0, run.set_cycle, EDIT_REMOVE, index, 0, 0) > 0,
        name, "a lost data block passes the check");
  index = find_seen(0, 1, 0xffull << 56, 0x92ull << 56, 0);
  check(index >= 0 && check_edited(0, run.set_cycle, EDIT_REMOVE, index, 0, 0) == 0,
        name, "a lost read-back is a drop, not a mismatch");
  check(check_edited(0, run.set_cycle, EDIT_NONE, -1, 0, 0) == 0, name,
        "the unedited blocks fail");
  result(name, before);
}

static void test_agg_full_fifo(void) {
  const char *name = "agg_full_fifo";
  int before = failed;
  agg_run_t run = {2, 0x04, 0.0, 40000, 0, 9000, 9400};
  int streams = 0;
  int cut;

  for (int n = 0; n < 2; n++) {
    sby_model_nb_init(n, 20 + n, 1 + n, n ? 0x83 : 0x01);
    sby_model_nb_workload(n, 1e-4, 2, 0, 1.0);
    sby_model_nb_traffic(n, 0.0, 0.02, 0.0, 0.0);
  }
  agg_run(&run);

  for (int n = 0; n < 2; n++) {
    check(agg_sim[n].dropped > 0 && agg_sim[n].cuts > 0, name,
          "input %d: %d dropped, %d cuts", n, agg_sim[n].dropped,
          agg_sim[n].cuts);
    check_neighbor(name, n, run.set_cycle, &streams);
    check(count_fate(n, SBY_AGG_STREAM_CUT) == agg_sim[n].cuts, name,
          "input %d: %d cut streams, %d cuts", n, count_fate(n, SBY_AGG_STREAM_CUT),
          agg_sim[n].cuts);
    check(count_fate(n, SBY_AGG_STREAM_DROPPED) > 0, name,
          "input %d: no stream dropped whole", n);
  }
  check(sby_model_rx_errors() == 0, name, "receiver: %s", sby_model_rx_message());
  check(sby_model_rx_num_cuts(0) == agg_sim[0].cuts, name, "receiver cuts");

  /* the cut is needed, and only where it is owed */
  cut = find_seen(0, 1, ~0ull, 0x05ull << 56, 0);
  check(cut > 0 && check_edited(0, run.set_cycle, EDIT_REMOVE, cut, 0, 0) > 0,
        name, "a missing cut passes the check");
  check(cut > 0 && check_edited(0, run.set_cycle, EDIT_INSERT, cut + 2, 1,
                                0x05ull << 56) > 0,
        name, "a second cut passes the check");
  check(cut > 0 && check_edited(0, run.set_cycle, EDIT_INSERT, cut, 1,
                                0x05ull << 56 | 1) > 0,
        name, "a cut of another input passes the check");
  result(name, before);
}

/* A stream that fills its last block exactly, whose successor is dropped
   whole: no cut, and the first stream is complete */
static void test_agg_boundary(void) {
  const char *name = "agg_boundary";
  int before = failed;
  uint64_t sent[64];
  int sent_ctrl[64];
  long long cycle[64];
  uint64_t seen[64];
  int seen_ctrl[64];
  int num_sent = 0;
  int num_seen = 0;
  int a_blocks = 0;
  int a_events = 0;
  int tries;
  long long set = 0;
  long long clear = -1;
  sby_agg_result_t res;
  int fate[64];
  const int chip = 2;

  for (tries = 0; tries < 5000; tries++) {
    int regions = 1 + rng_below(6);
    sby_model_enc_stream_begin(1, 1, 1, chip, 0);
    sby_model_enc_event_begin(0x5a);
    for (int r = 0; r < regions; r++)
      sby_model_enc_region(1 + 8 * r + rng_below(8), rng_below(192),
                           1 + rng_below(0xffff), rng());
    sby_model_enc_event_end(0);
    a_blocks = sby_model_enc_stream_end();
    if (sby_model_enc_stream_bits() % 61 == 0 && a_blocks >= 2) break;
  }
  check(tries < 5000, name, "no stream ends on a block boundary");
  a_events = 1;

  sent[num_sent] = 0x0300000000000000ull | 0x07 | chip << 3;
  sent_ctrl[num_sent++] = 1;
  for (int b = 0; b < a_blocks; b++) {
    sent[num_sent] = sby_model_enc_get_block(b);
    sent_ctrl[num_sent++] = 0;
  }

  /* B, dropped whole, then C */
  for (int s = 0; s < 2; s++) {
    int blocks;
    sby_model_enc_stream_begin(1, 1, 1, chip, 0);
    sby_model_enc_event_begin(0x60 + s);
    sby_model_enc_region(3, 7, 0x0101, 0x55);
    sby_model_enc_region(9, 100, 0xf00f, 0x1234);
    sby_model_enc_event_end(0);
    blocks = sby_model_enc_stream_end();
    for (int b = 0; b < blocks; b++) {
      sent[num_sent] = sby_model_enc_get_block(b);
      sent_ctrl[num_sent++] = 0;
    }
  }
  for (int i = 0; i < num_sent; i++) cycle[i] = 4 * i;

  /* seen: the marker, all of A, none of B, all of C */
  sby_model_agg_filter(0, 1, sent[0], &seen[0]);
  seen_ctrl[num_seen++] = 1;
  for (int i = 1; i < num_sent; i++) {
    int in_b = i > a_blocks && i <= a_blocks + (num_sent - 1 - a_blocks) / 2;
    if (in_b) continue;
    seen[num_seen] = sent[i];
    seen_ctrl[num_seen++] = 0;
  }
  check(sby_model_agg_check_blocks(0, sent, sent_ctrl, cycle, num_sent, seen,
                                   seen_ctrl, num_seen, &set, &clear, 1, fate,
                                   &res) == 0,
        name, "%s", res.message);
  check(res.missing == (num_sent - 1 - a_blocks) / 2 && res.cuts == 0, name,
        "%d missing, %d cuts", res.missing, res.cuts);
  check(fate[1 + a_blocks] == SBY_AGG_DROPPED, name, "B's start not dropped");

  /* a cut after A would discard a whole stream */
  seen[num_seen] = seen[num_seen - 1];
  seen_ctrl[num_seen] = 0;
  for (int i = num_seen - 1; i > a_blocks + 1; i--) {
    seen[i] = seen[i - 1];
    seen_ctrl[i] = seen_ctrl[i - 1];
  }
  seen[a_blocks + 1] = sby_model_agg_cut_block(0);
  seen_ctrl[a_blocks + 1] = 1;
  check(sby_model_agg_check_blocks(0, sent, sent_ctrl, cycle, num_sent, seen,
                                   seen_ctrl, num_seen + 1, &set, &clear, 1,
                                   NULL, &res) > 0,
        name, "a cut after a whole stream passes the check");

  /* the receiver keeps A whole and decodes C */
  sby_model_rx_reset();
  sby_model_rx_format(0, 0x04);
  sby_model_rx_format(1, 0x07 | chip << 3);
  for (int i = 0; i <= num_seen; i++)
    if (i != a_blocks + 1) sby_model_rx_block(seen_ctrl[i], seen[i]);
  sby_model_rx_flush();
  check(sby_model_rx_num_streams(1) == 2 && sby_model_rx_num_events(1) == a_events + 1,
        name, "receiver: %d streams, %d events", sby_model_rx_num_streams(1),
        sby_model_rx_num_events(1));
  check(sby_model_rx_stream_error(1, 0) == 0 && sby_model_rx_dec_errors(1) == 0,
        name, "stream ending on the boundary decoded with an error");
  {
    int tag, truncated, regions, stream, first;
    sby_model_rx_get_event(1, 1, &tag, &truncated, &regions, &stream, &first);
    check(tag == 0x61 && regions == 2, name, "stream C: tag %02x, %d regions",
          tag, regions);
  }
  result(name, before);
}

static void test_agg_link_test(void) {
  const char *name = "agg_link_test";
  int before = failed;
  agg_run_t run = {1, 0x04, 0.0, 60000, 40, -1, -1};
  int streams = 0;
  int starts_in_test = 0;
  int tests = 0;
  int pattern = -1;

  sby_model_nb_init(0, 5, 3, 0x02);
  sby_model_nb_workload(0, 1e-4, 3, 0, 1.0 / 40);
  sby_model_nb_traffic(0, 0.1, 0.02, 0.1, 0.004);
  sby_model_nb_link_test(0, SBY_LINK_PRBS7, 0, 30);
  agg_run(&run);
  check_neighbor(name, 0, run.set_cycle, &streams);
  check(sby_model_rx_errors() == 0, name, "receiver: %s", sby_model_rx_message());

  for (int i = 0, in_test = 0; i < sby_model_nb_num_sent(0); i++) {
    uint64_t block;
    long long cycle;
    int ctrl = sby_model_nb_get_sent(0, i, &block, &cycle);
    if (ctrl && block >> 56 == 0x04) {
      in_test = 1;
      tests++;
    } else if (ctrl && block >> 56 == 0x03) {
      in_test = 0;
    } else if (!ctrl && in_test) {
      if (block >> 63) starts_in_test++;
      if (pattern < 0 && cycle > run.set_cycle + 400) pattern = i;
    }
  }
  check(tests > 3 && starts_in_test > 10, name,
        "%d tests, %d pattern blocks with NS", tests, starts_in_test);

  /* a pattern block forwarded is a mismatch */
  if (pattern >= 0) {
    uint64_t block;
    long long cycle;
    int at = 0;
    sby_model_nb_get_sent(0, pattern, &block, &cycle);
    while (at < sby_model_rx_num_seen(0)) {
      uint64_t seen;
      sby_model_rx_get_seen(0, at, &seen);
      if (seen == block) break;
      at++;
    }
    check(at == sby_model_rx_num_seen(0), name, "pattern block forwarded");
    check(check_edited(0, run.set_cycle, EDIT_INSERT, 200, 0, block) > 0, name,
          "an inserted pattern block passes the check");
  }
  check(pattern >= 0, name, "no pattern block to insert");
  result(name, before);
}

static void test_agg_three_chips(void) {
  const char *name = "agg_three_chips";
  int before = failed;
  agg_run_t run = {3, 0x06, 0.004, 60000, 0, -1, -1};
  static const int formats[3] = {0x00, 0x83, 0x01};
  int streams = 0;

  /* the second run gives neighbor 2 the chip ID of neighbor 1 */
  for (int shared = 0; shared < 2; shared++) {
    for (int n = 0; n < 3; n++) {
      sby_model_nb_init(n, 40 + n, shared && n == 2 ? 2 : 1 + n, formats[n]);
      sby_model_nb_workload(n, 1e-4 * (n + 1), 1 + 5 * n, n == 2 ? 20 : 0,
                            1.0 / 200);
      sby_model_nb_traffic(n, 0.3, 0.01, 0.1, 0.002);
    }
    agg_run(&run);
    if (shared) {
      sby_agg_result_t res;
      check(sby_model_agg_check(1, 1, run.set_cycle, -1, &res) > 0, name,
            "neighbor 1 passes with neighbor 2's blocks under its input");
      check(sby_model_agg_check(2, 2, run.set_cycle, -1, &res) > 0 ||
                res.missing != agg_sim[2].dropped,
            name, "neighbor 2 passes with its blocks filed elsewhere");
      continue;
    }
    {
      sby_agg_result_t res;
      check(sby_model_agg_check(0, 1, run.set_cycle, -1, &res) > 0, name,
            "neighbor 0 passes against input 1");
    }
    for (int n = 0; n < 3; n++) check_neighbor(name, n, run.set_cycle, &streams);
    check(sby_model_rx_errors() == 0 && sby_model_rx_unfiled() == 0, name,
          "receiver: %s", sby_model_rx_message());
    check_own_events(name);
    check(own_events > 50, name, "%d own events", own_events);
  }
  result(name, before);
}

/* Clear of the enable: the stream in flight goes whole, a stream start from
   E - 1 on is ignored, and blocks that meet an owed cut are uncertain */
static int clear_case(long long clear, const int *seen_index, int num_seen,
                      sby_agg_result_t *res) {
  static const uint64_t sent[6] = {
      0x0300000000000015ull, 0xa000000000000001ull, 0x2000000000000002ull,
      0x2000000000000003ull, 0xa000000000000004ull, 0x2000000000000005ull};
  static const int sent_ctrl[6] = {1, 0, 0, 0, 0, 0};
  static const long long cycle[6] = {0, 4, 8, 12, 16, 20};
  uint64_t seen[8];
  int seen_ctrl[8];
  long long set = 0;

  for (int i = 0; i < num_seen; i++) {
    if (seen_index[i] < 0) {
      seen[i] = sby_model_agg_cut_block(0);
      seen_ctrl[i] = 1;
    } else {
      sby_model_agg_filter(0, sent_ctrl[seen_index[i]], sent[seen_index[i]],
                           &seen[i]);
      seen_ctrl[i] = sent_ctrl[seen_index[i]];
    }
  }
  return sby_model_agg_check_blocks(0, sent, sent_ctrl, cycle, 6, seen,
                                    seen_ctrl, num_seen, &set, &clear, 1, NULL,
                                    res);
}

static void test_agg_enable_clear(void) {
  const char *name = "agg_enable_clear";
  int before = failed;
  static const int whole_a[4] = {0, 1, 2, 3};
  static const int a_and_b[6] = {0, 1, 2, 3, 4, 5};
  static const int cut_a[3] = {0, 1, -1};
  sby_agg_result_t res;
  int bad;

  bad = clear_case(10, whole_a, 4, &res);
  check(!bad && res.forwarded == 4 && res.missing == 0, name,
        "clear in a stream: %s, %d forwarded", res.message, res.forwarded);
  check(clear_case(10, a_and_b, 6, &res) > 0, name,
        "a stream start after the clear passes");
  bad = clear_case(17, whole_a, 4, &res);
  check(!bad, name, "stream start in E - 1 not ignored: %s", res.message);
  bad = clear_case(21, a_and_b, 6, &res);
  check(!bad && res.forwarded == 6, name,
        "stream start before E - 1 not taken: %s", res.message);
  bad = clear_case(21, whole_a, 4, &res);
  check(bad || res.missing > 0, name,
        "a stream start before E - 1 may go missing");
  bad = clear_case(10, cut_a, 3, &res);
  check(!bad && res.missing == 1 && res.uncertain == 1 && res.cuts == 1, name,
        "owed cut at the clear: %s, %d missing, %d uncertain", res.message,
        res.missing, res.uncertain);
  check(clear_case(10, cut_a, 2, &res) > 0, name, "an owed cut may be left out");
  result(name, before);
}

int main(void) {
  test_reference_example();
  test_all_hitmaps();
  test_full_region();
  test_empty_event();
  test_hit_limit();
  test_chip_id();
  test_events_per_stream();
  test_payload_boundary();
  test_random_round_trip();
  test_cluster_size();
  test_decoder_rejects();
  test_encoder_checks();
  test_link_examples();
  test_link_prbs_reference();
  test_link_prbs_period();
  test_link_flip_errors();
  test_link_start_block();
  test_hist_full_region();
  test_hist_saturation();
  test_hist_window_edges();
  test_hist_random();
  test_dec_parsed();
  test_ts_stream();
  test_ts_boundary();
  test_ts_random_round_trip();
  test_ts_decoder();
  test_st_single();
  test_st_dead_edges();
  test_st_delay_range();
  test_st_clearing_write();
  test_st_reset();
  test_st_tag_wrap();
  test_st_timestamp();
  test_st_ring_reference();
  test_st_model_checks();
  test_agg_filter();
  test_agg_round_trip();
  test_agg_full_fifo();
  test_agg_boundary();
  test_agg_link_test();
  test_agg_three_chips();
  test_agg_enable_clear();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

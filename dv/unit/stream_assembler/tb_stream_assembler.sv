// Stream assembler and block splitter against the reference encoder, block for block.
module tb_stream_assembler;
  import sby_pkg::*;

  import "DPI-C" function void sby_enc_stream_begin(
    input int tree,
    input int tot_en,
    input int chipid_en,
    input int chip_id,
    input int hit_limit
  );
  import "DPI-C" function void sby_enc_event_begin(input int tag);
  import "DPI-C" function void sby_enc_stream_begin_ts(
    input int tree,
    input int tot_en,
    input int chipid_en,
    input int chip_id,
    input int hit_limit,
    input int ts_en
  );
  import "DPI-C" function void sby_enc_event_begin_ts(
    input int tag,
    input int ts
  );
  import "DPI-C" function void sby_enc_region(
    input int ccol,
    input int qrow,
    input int hitmap,
    input bit [63:0] tot
  );
  import "DPI-C" function int sby_enc_event_end(input int truncated);
  import "DPI-C" function int sby_enc_stream_end();
  import "DPI-C" function void sby_enc_get_block(
    input int index,
    output bit [63:0] block
  );
  import "DPI-C" function int sby_enc_stream_bits();
  import "DPI-C" function int sby_enc_hitmap(
    input int tree,
    input int hitmap,
    output bit [31:0] code
  );
  import "DPI-C" function int sby_enc_tot(
    input int tot_en,
    input int hitmap,
    input bit [63:0] tot,
    output bit [63:0] field
  );

  localparam int unsigned STALL_LIMIT = 20_000;
  localparam int unsigned BOUNDARY_TRIES = 5_000;

  // workload kinds
  localparam int MIX = 0;
  localparam int LARGE = 1;
  localparam int SMALL = 2;
  localparam int EMPTY = 3;  // no regions, four event starts per beat

  // item kinds
  localparam int ITEM_START = 0;
  localparam int ITEM_REGION = 1;
  localparam int ITEM_END = 2;

  typedef struct {
    int ccol;
    int qrow;
    int hitmap;
    bit [63:0] tot;
  } region_t;

  typedef struct {
    int tag;
    int ts;
    bit trunc;
    int first;
    int count;
  } event_t;

  typedef struct {
    int kind;
    int ev;
    int index;
  } item_t;

  typedef struct {
    bit [63:0] data;
    bit first;
    bit last;
    sby_fmt_t fmt;
    int stream;
    int index;
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic beat_valid;
  sby_beat_t beat;
  logic beat_ready;
  logic chunk_valid;
  sby_chunk_t chunk;
  logic chunk_ready;
  logic block_valid;
  sby_block_t block;
  logic block_ready;
  logic asm_clk_req;
  logic split_clk_req;

  // stream under construction
  sby_fmt_t st_fmt;
  event_t st_event[$];
  region_t st_region[$];
  int st_blocks;
  int st_bits;

  block_t expected[$];
  sby_beat_t pending[$];

  int unsigned cycle = 0;
  int unsigned idle_cycles = 0;
  int streams = 0;
  int blocks_out = 0;
  int ready_pct = 100;
  int gap_pct = 0;
  int boundary_hits[2][3];
  int boundary_ts_hits[3];
  int ts_streams = 0;
  int slots_per_beat = 0;  // 0 draws 1 to BEAT_SLOTS per beat
  bit prev_rst_n = 1'b1;
  int resets = 0;
  int resets_seen = 0;

  // throughput counters, cleared per phase
  int out_first_cycle = -1;
  int out_last_cycle = 0;
  int out_blocks = 0;
  int in_offered = 0;
  int in_taken = 0;

  always #5 clk = ~clk;

  // DUT
  sby_stream_assembler u_assembler (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (beat_valid),
      .i_beat   (beat),
      .o_ready  (beat_ready),
      .o_valid  (chunk_valid),
      .o_chunk  (chunk),
      .i_ready  (chunk_ready),
      .o_clk_req(asm_clk_req)
  );

  sby_block_splitter u_splitter (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (chunk_valid),
      .i_chunk  (chunk),
      .o_ready  (chunk_ready),
      .o_valid  (block_valid),
      .o_block  (block),
      .i_ready  (block_ready),
      .o_clk_req(split_clk_req)
  );

  task automatic fail(input string reason);
    $display("TEST stream_assembler FAIL: %s", reason);
    $fatal(1, reason);
  endtask

  // EVENT GENERATION
  function automatic int random_hitmap();
    int map;
    case ($urandom_range(
        0, 6
    ))
      0: map = 1 << $urandom_range(0, 15);
      1: map = (1 << $urandom_range(0, 15)) | (1 << $urandom_range(0, 15));
      2: map = 16'hFFFF;
      3: map = 8'hFF << (8 * $urandom_range(0, 1));
      4:
      map = $urandom_range(1, 16'hFFFF) & $urandom_range(1, 16'hFFFF) & $urandom_range(1, 16'hFFFF);
      default: map = $urandom_range(1, 16'hFFFF);
    endcase
    return (map == 0) ? 1 : map;
  endfunction

  function automatic void add_ccol(input int ccol, input int regions, input int kind);
    region_t region;
    int qrow;
    qrow = $urandom_range(0, NUM_QROW - 1 - regions);
    for (int r = 0; r < regions && qrow < NUM_QROW; r++) begin
      region.ccol = ccol;
      region.qrow = qrow;
      if (kind == LARGE) begin
        region.hitmap = ($urandom_range(0, 1) == 0) ? 16'hFFFF : $urandom_range(16'h0FFF, 16'hFFFF);
      end else if (kind == SMALL) begin
        region.hitmap = 1 << $urandom_range(0, 15);
      end else begin
        region.hitmap = random_hitmap();
      end
      region.tot = {$urandom, $urandom};
      st_region.push_back(region);
      // neighbors half of the time
      if (kind == SMALL || $urandom_range(0, 1) == 0) qrow = qrow + 1;
      else qrow = qrow + $urandom_range(2, 12);
    end
  endfunction

  function automatic void add_event(input int kind);
    event_t ev;
    int ccols;
    int ccol;
    ev.tag   = $urandom_range(0, 255);
    ev.ts    = $urandom_range(0, 16'hFFFF);
    ev.trunc = ($urandom_range(0, 6) == 0);
    ev.first = st_region.size();
    case (kind)
      LARGE: ccols = $urandom_range(1, 6);
      SMALL: ccols = 1;
      EMPTY: ccols = 0;
      default: begin
        case ($urandom_range(
            0, 9
        ))
          0, 1: ccols = 0;
          2, 3, 4, 5, 6: ccols = $urandom_range(1, 3);
          default: ccols = $urandom_range(4, 12);
        endcase
      end
    endcase
    ccol = 0;
    for (int c = 0; c < ccols; c++) begin
      ccol = ccol + $urandom_range(1, (NUM_CCOL - ccol) / (ccols - c));
      if (ccol > NUM_CCOL) break;
      case (kind)
        LARGE:   add_ccol(ccol, $urandom_range(2, 6), kind);
        SMALL:   add_ccol(ccol, $urandom_range(8, 24), kind);
        default: add_ccol(ccol, $urandom_range(1, 4), kind);
      endcase
    end
    ev.count = st_region.size() - ev.first;
    st_event.push_back(ev);
  endfunction

  function automatic void new_stream(input int events, input int kind);
    st_fmt = '0;
    st_fmt.lane_code = LANE_CODE_W'($urandom_range(0, 2));
    st_fmt.chip_id = CHIPID_W'($urandom);
    st_fmt.chipid_en = 1'($urandom);
    st_fmt.tot_en = (kind == LARGE) ? 1'b1 : 1'($urandom);
    // small records are tree-coded so four of them fit in one payload
    st_fmt.tree = (kind == SMALL) ? 1'b1 : (kind == LARGE) ? 1'b0 : 1'($urandom);
    st_fmt.ts_en = (kind == EMPTY) ? 1'b1 : 1'($urandom);
    st_event.delete();
    st_region.delete();
    for (int e = 0; e < events; e++) add_event(kind);
  endfunction

  // REFERENCE MODEL
  function automatic void run_model();
    sby_enc_stream_begin_ts(int'(st_fmt.tree), int'(st_fmt.tot_en), int'(st_fmt.chipid_en),
                            int'(st_fmt.chip_id), 0, int'(st_fmt.ts_en));
    foreach (st_event[e]) begin
      sby_enc_event_begin_ts(st_event[e].tag, st_event[e].ts);
      for (int r = st_event[e].first; r < st_event[e].first + st_event[e].count; r++) begin
        sby_enc_region(st_region[r].ccol, st_region[r].qrow, st_region[r].hitmap, st_region[r].tot);
      end
      st_event[e].trunc = (sby_enc_event_end(int'(st_event[e].trunc)) != 0);
    end
    st_blocks = sby_enc_stream_end();
    st_bits   = sby_enc_stream_bits();
  endfunction

  function automatic int payload_bits(input sby_fmt_t fmt);
    return fmt.chipid_en ? PAYLOAD_CHIPID_W : PAYLOAD_W;
  endfunction

  // SLOTS AND BEATS
  function automatic sby_slot_t garbage_slot();
    sby_slot_t slot;
    slot = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    slot.valid = 1'b0;
    slot.ev_start = 1'b0;
    slot.has_region = 1'b0;
    slot.ev_end = 1'b0;
    slot.stream_end = 1'b0;
    return slot;
  endfunction

  function automatic void fill_region(inout sby_slot_t slot, input int r, input int first,
                                      input int last);
    bit [31:0] code;
    bit [63:0] field;
    int len;
    slot.has_region = 1'b1;
    slot.ccol = CCOL_W'(st_region[r].ccol);
    slot.qrow = QROW_W'(st_region[r].qrow);
    slot.hitmap = HITMAP_W'(st_region[r].hitmap);
    slot.tot = st_region[r].tot;
    slot.first_in_ccol = (r == first) || (st_region[r-1].ccol != st_region[r].ccol);
    slot.islast = (r == last) || (st_region[r+1].ccol != st_region[r].ccol);
    slot.isneighbor = !slot.first_in_ccol && (st_region[r-1].qrow + 1 == st_region[r].qrow);
    len = sby_enc_hitmap(int'(st_fmt.tree), st_region[r].hitmap, code);
    slot.hmap_code = HMAP_CODE_W'(code);
    slot.hmap_len = HMAP_LEN_W'(len);
    len = sby_enc_tot(int'(st_fmt.tot_en), st_region[r].hitmap, st_region[r].tot, field);
    slot.tot_field = field;
    slot.tot_len = TOT_LEN_W'(len);
  endfunction

  // Items go into slots in order, at most one start, region and end each.
  function automatic void make_beats();
    item_t item[$];
    item_t it;
    sby_slot_t slot[$];
    sby_slot_t one;
    sby_beat_t next;
    int taken;
    int count;

    foreach (st_event[e]) begin
      item.push_back('{ITEM_START, e, 0});
      for (int r = st_event[e].first; r < st_event[e].first + st_event[e].count; r++) begin
        item.push_back('{ITEM_REGION, e, r});
      end
      item.push_back('{ITEM_END, e, 0});
    end

    while (item.size() != 0) begin
      one = garbage_slot();
      one.valid = 1'b1;
      taken = 0;
      if (item[0].kind == ITEM_START) begin
        it = item.pop_front();
        one.ev_start = 1'b1;
        one.first_in_stream = (it.ev == 0);
        one.tag = TAG_W'(st_event[it.ev].tag);
        one.ts = TS_W'(st_event[it.ev].ts);
        taken++;
      end
      if (item.size() != 0 && item[0].kind == ITEM_REGION && (taken == 0 || $urandom_range(
              0, 3
          ) != 0)) begin
        it = item.pop_front();
        fill_region(one, it.index, st_event[it.ev].first,
                    st_event[it.ev].first + st_event[it.ev].count - 1);
        taken++;
      end
      if (item.size() != 0 && item[0].kind == ITEM_END && (taken == 0 || slots_per_beat > 0 ||
          $urandom_range(
              0, 2
          ) != 0)) begin
        it = item.pop_front();
        one.ev_end = 1'b1;
        one.ev_trunc = st_event[it.ev].trunc;
        taken++;
      end
      slot.push_back(one);
    end
    slot[slot.size()-1].stream_end = 1'b1;

    while (slot.size() != 0) begin
      next.fmt = st_fmt;
      count = (slots_per_beat > 0) ? slots_per_beat : $urandom_range(1, BEAT_SLOTS);
      for (int k = 0; k < BEAT_SLOTS; k++) begin
        if (k < count && slot.size() != 0) next.slot[k] = slot.pop_front();
        else next.slot[k] = garbage_slot();
      end
      pending.push_back(next);
    end
  endfunction

  function automatic void expect_blocks();
    bit [63:0] data;
    for (int b = 0; b < st_blocks; b++) begin
      sby_enc_get_block(b, data);
      expected.push_back('{data, b == 0, b == st_blocks - 1, st_fmt, streams, b});
    end
  endfunction

  // DRIVER
  task automatic send_pending();
    sby_beat_t next;
    while (pending.size() != 0) begin
      next = pending.pop_front();
      while ($urandom_range(
          0, 99
      ) < gap_pct) begin
        beat_valid   <= 1'b0;
        beat.slot[0] <= garbage_slot();
        @(posedge clk);
      end
      beat_valid <= 1'b1;
      beat <= next;
      in_offered++;
      @(posedge clk);
      while (!beat_ready) begin
        in_offered++;
        @(posedge clk);
      end
      in_taken++;
    end
  endtask

  task automatic run_stream(input int events, input int kind, input int target);
    int tries;
    int residue;
    tries = 0;
    forever begin
      new_stream(events, kind);
      run_model();
      if (target == -1) break;
      residue = (target == -2) ? payload_bits(st_fmt) - 1 : target;
      if (st_bits % payload_bits(st_fmt) == residue) break;
      tries++;
      if (tries > BOUNDARY_TRIES) fail($sformatf("no stream found with residue %0d", target));
    end
    if (st_bits % payload_bits(st_fmt) == 0) boundary_hits[st_fmt.chipid_en][0]++;
    else if (st_bits % payload_bits(st_fmt) == 1) boundary_hits[st_fmt.chipid_en][1]++;
    else if (st_bits % payload_bits(st_fmt) == payload_bits(st_fmt) - 1)
      boundary_hits[st_fmt.chipid_en][2]++;
    if (st_fmt.ts_en) begin
      ts_streams++;
      if (st_bits % payload_bits(st_fmt) == 0) boundary_ts_hits[0]++;
      else if (st_bits % payload_bits(st_fmt) == 1) boundary_ts_hits[1]++;
      else if (st_bits % payload_bits(st_fmt) == payload_bits(st_fmt) - 1) boundary_ts_hits[2]++;
    end
    if (st_blocks != (st_bits + payload_bits(st_fmt) - 1) / payload_bits(st_fmt)) begin
      fail($sformatf("model gives %0d blocks for %0d bits", st_blocks, st_bits));
    end
    expect_blocks();
    make_beats();
    send_pending();
    streams++;
  endtask

  // The valid is dropped only here and never in the step that raises it,
  // because Verilator may commit two NBAs of one step in source order.
  task automatic drain();
    beat_valid <= 1'b0;
    while (expected.size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
    if (block_valid) fail("block out with none expected");
  endtask

  task automatic clear_rates();
    out_first_cycle = -1;
    out_blocks = 0;
    in_offered = 0;
    in_taken = 0;
  endtask

  // SINK
  always @(posedge clk) begin
    cycle <= cycle + 1;
    idle_cycles <= idle_cycles + 1;
    if (rst_n && block_valid && block_ready) begin : check
      block_t want;
      idle_cycles <= 0;
      if (expected.size() == 0) fail("block out with none expected");
      want = expected.pop_front();
      if (block.data[BLOCK_W-1] != (want.index == 0)) begin
        fail($sformatf(
             "stream %0d block %0d: NS is %0d", want.stream, want.index, block.data[BLOCK_W-1]));
      end
      if (block.data !== want.data || block.first !== want.first || block.last !== want.last ||
          block.fmt !== want.fmt) begin
        fail($sformatf(
             "stream %0d block %0d of fmt %h: got %h first %0d last %0d, model %h first %0d last %0d",
             want.stream,
             want.index,
             want.fmt,
             block.data,
             block.first,
             block.last,
             want.data,
             want.first,
             want.last
             ));
      end
      if (resets_seen != resets && !want.first)
        fail("first block after reset is not a stream start");
      resets_seen = resets;
      blocks_out <= blocks_out + 1;
      if (out_first_cycle < 0) out_first_cycle <= cycle;
      out_last_cycle <= cycle;
      out_blocks <= out_blocks + 1;
    end : check
    if (!rst_n && !prev_rst_n && (block_valid || chunk_valid)) fail("output valid during reset");
    prev_rst_n  <= rst_n;
    block_ready <= ($urandom_range(0, 99) < ready_pct);
    if (idle_cycles > STALL_LIMIT) fail("watchdog: no block for too long");
  end

  // PHASES
  initial begin
    real out_rate;
    real in_rate;
    real start_rate;
    int unsigned seed;

    // Stimulus seed. The draws of this process follow it.
    if ($value$plusargs("SEED=%d", seed)) begin
      if (seed == 0) fail("+SEED=0 is not a reproducible seed");
      $display("seed %0d", seed);
      void'($urandom(seed));
    end

    beat_valid = 1'b0;
    beat = '0;
    block_ready = 1'b0;
    boundary_hits = '{default: 0};
    boundary_ts_hits = '{default: 0};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // random events, gaps and back-pressure
    gap_pct   = 30;
    ready_pct = 60;
    for (int s = 0; s < 300; s++) begin
      case ($urandom_range(
          0, 4
      ))
        0, 1: run_stream(1, MIX, -1);
        2, 3: run_stream(MAX_EPS, MIX, -1);
        default: run_stream($urandom_range(2, MAX_EPS - 1), MIX, -1);
      endcase
    end
    drain();

    // payload boundaries: exact end, one bit over, one bit short
    gap_pct   = 10;
    ready_pct = 80;
    for (int s = 0; s < 150; s++) begin
      case (s % 3)
        0: run_stream(($urandom_range(0, 1) == 0) ? 1 : MAX_EPS, MIX, 0);
        1: run_stream($urandom_range(1, 4), MIX, 1);
        default: run_stream($urandom_range(1, 4), MIX, -2);
      endcase
    end
    drain();
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 3; t++) begin
        if (boundary_hits[c][t] == 0)
          fail($sformatf("no boundary case %0d with chip ID %0d", t, c));
      end
    end
    for (int t = 0; t < 3; t++) begin
      if (boundary_ts_hits[t] == 0) fail($sformatf("no boundary case %0d with timestamps", t));
    end

    // reset in mid-stream, then a beat in the first cycle after it
    gap_pct   = 0;
    ready_pct = 70;
    for (int s = 0; s < 10; s++) begin
      new_stream(MAX_EPS, MIX);
      run_model();
      expect_blocks();
      make_beats();
      for (int b = $urandom_range(1, 3); b > 0 && pending.size() > 1; b--) begin
        sby_beat_t next;
        next = pending.pop_front();
        beat_valid <= 1'b1;
        beat <= next;
        @(posedge clk);
        while (!beat_ready) @(posedge clk);
      end
      beat_valid <= 1'b0;
      repeat ($urandom_range(0, 12)) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      expected.delete();
      pending.delete();
      repeat ($urandom_range(1, 4)) @(posedge clk);
      rst_n <= 1'b1;
      resets++;
      run_stream(MAX_EPS, MIX, -1);
    end
    drain();

    // dense large records: one chunk per cycle
    gap_pct   = 0;
    ready_pct = 100;
    repeat (4) @(posedge clk);
    clear_rates();
    for (int s = 0; s < 20; s++) run_stream(MAX_EPS, LARGE, -1);
    drain();
    out_rate = real'(out_blocks) / real'(out_last_cycle - out_first_cycle + 1);

    // dense small records: one beat per cycle
    clear_rates();
    for (int s = 0; s < 20; s++) run_stream(MAX_EPS, SMALL, -1);
    in_rate = real'(in_taken) / real'(in_offered);
    drain();

    // empty events with timestamps, four event starts in every beat: one chunk per cycle
    clear_rates();
    slots_per_beat = BEAT_SLOTS;
    for (int s = 0; s < 40; s++) run_stream(MAX_EPS, EMPTY, -1);
    drain();
    slots_per_beat = 0;
    start_rate = real'(out_blocks) / real'(out_last_cycle - out_first_cycle + 1);

    $display("stream_assembler: %0d streams, %0d blocks", streams, blocks_out);
    $display("boundary streams (exact, +1, -1): chip ID off %0d %0d %0d, on %0d %0d %0d",
             boundary_hits[0][0], boundary_hits[0][1], boundary_hits[0][2], boundary_hits[1][0],
             boundary_hits[1][1], boundary_hits[1][2]);
    $display("dense large records: %0.3f blocks per cycle", out_rate);
    $display("dense small records: %0.3f beats taken per cycle offered", in_rate);
    $display("empty events with timestamps, four starts per beat: %0.3f blocks per cycle",
             start_rate);
    $display("streams with timestamps: %0d, boundary streams (exact, +1, -1) %0d %0d %0d",
             ts_streams, boundary_ts_hits[0], boundary_ts_hits[1], boundary_ts_hits[2]);
    if (out_rate < 0.95) fail($sformatf("chunk rate %0.3f below 0.95", out_rate));
    if (in_rate < 0.90) fail($sformatf("beat rate %0.3f below 0.90", in_rate));
    if (start_rate < 0.95) fail($sformatf("chunk rate %0.3f below 0.95 with four starts per beat",
                                          start_rate));
    $display("TEST stream_assembler PASS");
    $finish;
  end

endmodule

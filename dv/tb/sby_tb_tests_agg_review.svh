  // AGGREGATION REVIEW TESTS
  localparam int REVIEW_CHIP_ID = 0;  // ours, every neighbor has another
  localparam int REVIEW_FRAMER_BLOCKS = 2;  // blocks a lane's framer holds
  localparam longint REVIEW_WAIT_LIMIT = 200_000;
  localparam int REVIEW_PAYLOAD_CHIPID = 61;  // payload bits of a block with chip ID
  localparam bit [63:0] REVIEW_CLOCK_BLOCK = 64'hAAAA_AAAA_AAAA_AAAA;

  import "DPI-C" function int sby_nb_next_block(
    input int n,
    output bit [63:0] data
  );
  import "DPI-C" function void sby_nb_get_event(
    input int n,
    input int ev,
    output int tag,
    output int ts,
    output int truncated,
    output int num_regions,
    output int stream
  );
  import "DPI-C" function void sby_nb_get_region(
    input int n,
    input int ev,
    input int r,
    output int ccol,
    output int qrow,
    output int hitmap,
    output bit [63:0] tot
  );

  typedef enum int {
    SENT_START,  // data block with NS
    SENT_DATA,
    SENT_READBACK,
    SENT_MARKER,
    SENT_TEST_START,
    SENT_PATTERN,
    SENT_OTHER
  } review_kind_e;

  // One block of a neighbor's log. Streams are numbered as the neighbor
  // numbers them, pattern and control blocks have stream -1.
  typedef struct {
    bit ctrl;
    bit [63:0] data;
    longint at;
    review_kind_e kind;
    int stream;
  } review_sent_t;

  // LANE RECORD
  bit review_recording = 0;
  bit [64:0] review_lane_block[$];  // every block other than idle that a lane gave
  int review_lane_number[$];
  longint review_lane_cycle[$];

  always @(posedge tb_top.smp) begin
    if (review_recording && tb_top.rst_n)
      for (int l = 0; l < LANE_PORTS; l++)
      if (tb_top.lane_valid[l] && tb_top.lane_ready[l] &&
          !(tb_top.lane_ctrl[l] && tb_top.lane_data[l][63:56] == 8'(BLOCK_IDLE))) begin
        review_lane_block.push_back({tb_top.lane_ctrl[l], tb_top.lane_data[l]});
        review_lane_number.push_back(l);
        review_lane_cycle.push_back(cycle);
      end
  end

  task automatic review_record();
    /*verilator no_inline_task*/
    review_lane_block.delete();
    review_lane_number.delete();
    review_lane_cycle.delete();
    review_recording = 1;
  endtask

  // NEIGHBOR LOG
  function automatic void review_read_log(int n, ref review_sent_t log[$]);
    /*verilator no_inline_task*/
    review_sent_t entry;
    bit in_test = 0;
    int streams = 0;
    int current = -1;
    int ctrl;
    log.delete();
    for (int i = 0; i < sby_nb_num_sent(n); i++) begin
      ctrl = sby_nb_get_sent(n, i, entry.data, entry.at);
      entry.ctrl = ctrl != 0;
      entry.stream = -1;
      if (entry.ctrl) begin
        case (int'(entry.data[63:56]))
          BLOCK_READBACK: entry.kind = SENT_READBACK;
          BLOCK_FORMAT: begin
            entry.kind = SENT_MARKER;
            in_test = 0;
          end
          BLOCK_TEST_START: begin
            entry.kind = SENT_TEST_START;
            in_test = 1;
          end
          default: entry.kind = SENT_OTHER;
        endcase
      end else if (in_test) begin
        entry.kind = SENT_PATTERN;
      end else begin
        if (entry.data[63]) begin
          current = streams;
          streams++;
          entry.kind = SENT_START;
        end else begin
          entry.kind = SENT_DATA;
        end
        entry.stream = current;
      end
      log.push_back(entry);
    end
  endfunction

  // Index of the first block of the given kind at or after from, -1 if none
  function automatic int review_find(ref review_sent_t log[$], input int from,
                                     input review_kind_e kind);
    /*verilator no_inline_task*/
    for (int i = from; i < log.size(); i++) if (log[i].kind == kind) return i;
    return -1;
  endfunction

  // Data blocks of one stream, in sent order
  function automatic void review_stream(ref review_sent_t log[$], input int stream,
                                       ref int blocks[$]);
    /*verilator no_inline_task*/
    blocks.delete();
    foreach (log[i])
    if ((log[i].kind == SENT_START || log[i].kind == SENT_DATA) && log[i].stream == stream)
      blocks.push_back(i);
  endfunction

  // A block as input n forwards it, sideband on top
  function automatic bit [64:0] review_forwarded(int n, review_sent_t entry);
    /*verilator no_inline_task*/
    if (!entry.ctrl) return {1'b0, entry.data};
    return {1'b1, entry.data[63:56] + 8'('h80 + 16 * (n + 1)), entry.data[55:0]};
  endfunction

  // Cut, or a read-back block or marker that an input forwards
  function automatic bit review_neighbor_control(bit [7:0] block_type);
    /*verilator no_inline_task*/
    return block_type == 8'(BLOCK_CUT) || (block_type[7:4] >= 4'h9 && block_type[7:4] <= 4'hB);
  endfunction

  function automatic bit [64:0] review_cut(int n);
    /*verilator no_inline_task*/
    return {1'b1, 8'(BLOCK_CUT), 54'h0, 2'(n)};
  endfunction

  function automatic void review_push_stream(int n, ref review_sent_t log[$], input int stream,
                                             input int count, ref bit [64:0] expected[$]);
    /*verilator no_inline_task*/
    int blocks[$];
    review_stream(log, stream, blocks);
    if (count < 0) count = blocks.size();
    for (int i = 0; i < count; i++) expected.push_back(review_forwarded(n, log[blocks[i]]));
  endfunction

  // Blocks the receiver filed under input n from index first on, in dealt order
  function automatic void review_expect_seen(int n, int first, bit [64:0] expected[$], string what);
    /*verilator no_inline_task*/
    bit [63:0] block;
    int ctrl;
    int count = sby_rx_num_seen(n) - first;
    for (int i = 0; i < expected.size() && i < count; i++) begin
      ctrl = sby_rx_get_seen(n, first + i, block);
      if ({ctrl[0], block} != expected[i])
        tb_fail($sformatf(
                "%s: block %0d dealt for input %0d is %0d:%016h, expected %0d:%016h",
                what,
                i,
                n,
                ctrl,
                block,
                expected[i][64],
                expected[i][63:0]
                ));
    end
    if (count != expected.size())
      tb_fail($sformatf(
              "%s: %0d blocks dealt for input %0d, expected %0d", what, count, n, expected.size()));
  endfunction

  function automatic void review_expect_counters(int n, int forwarded, int dropped, int errors,
                                                 string what);
    /*verilator no_inline_task*/
    if (agg_forwarded_read[n] != forwarded || agg_dropped_read[n] != dropped ||
        agg_errors_read[n] != errors)
      tb_fail($sformatf(
              "%s: input %0d reads AGG_FORWARDED %0d, AGG_DROPPED %0d, AGG_ERRORS %0d, expected %0d, %0d, %0d",
              what,
              n,
              agg_forwarded_read[n],
              agg_dropped_read[n],
              agg_errors_read[n],
              forwarded,
              dropped,
              errors
              ));
  endfunction

  function automatic void review_expect_fate(int n, int stream, int fate, string what);
    /*verilator no_inline_task*/
    string names[] = '{"out of scope", "whole", "cut", "dropped whole", "whole without its marker"};
    int seen = sby_agg_stream_fate(n, stream);
    if (seen != fate)
      tb_fail($sformatf(
              "%s: stream %0d of neighbor %0d is %s, expected %s",
              what,
              stream,
              n,
              (seen >= 0 && seen < 5) ? names[seen] : "unknown",
              names[fate]
              ));
  endfunction

  // WAITS
  task automatic review_wait_sent(int n, int count, string what);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (sby_nb_num_sent(n) < count) begin
      @(negedge i_clk);
      if (cycle - start > REVIEW_WAIT_LIMIT)
        tb_fail($sformatf("neighbor %0d never sent %s", n, what));
    end
  endtask

  // Everything the neighbor had queued has gone once it sends an idle block
  task automatic review_wait_idle(int n);
    /*verilator no_inline_task*/
    longint start = cycle;
    int idle = sby_nb_num_idle(n);
    while (sby_nb_num_idle(n) == idle) begin
      @(negedge i_clk);
      if (cycle - start > REVIEW_WAIT_LIMIT) tb_fail($sformatf("neighbor %0d never went idle", n));
    end
  endtask

  task automatic review_wait_lanes(bit chipid_en, int lanes, string what);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (reasm.fmt.chipid_en != chipid_en || reasm.active_lanes != lanes) begin
      @(negedge i_clk);
      if (cycle - start > 50_000) tb_fail($sformatf("%s never reached the lanes", what));
    end
  endtask

  // OUR CHIP
  // Chip ID on, and one event of ours so that the deal carries it
  task automatic review_our_chip(int lane_code);
    /*verilator no_inline_task*/
    reg_write(ADDR_LANES, lane_code);
    reg_write(ADDR_FORMAT, 'h06 | (REVIEW_CHIP_ID << 3));
    sb.gen.push_directed(region_set(1 + test_rng.below(48), test_rng.below(190), 2));
    send_trigger(test_rng.below(256));
    review_wait_lanes(1'b1, lanes_of_code(2'(lane_code)), "our format with chip ID");
    wait_quiet(200);
  endtask

  task automatic review_our_events(int count, real occupancy);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) begin
      sb.gen.push_directed(sb.gen.random_hits(occupancy));
      send_trigger(test_rng.below(256));
    end
    wait_cmds();
  endtask

  task automatic review_counters(int n, output int forwarded, output int dropped,
                                 output int errors);
    /*verilator no_inline_task*/
    reg_read(ADDR_AGG_FORWARDED + n, forwarded);
    reg_read(ADDR_AGG_DROPPED + n, dropped);
    reg_read(ADDR_AGG_ERRORS + n, errors);
  endtask


  // Clock request of a branch, as the power controller enables it
  function automatic bit review_branch_on(int branch);
    /*verilator no_inline_task*/
`ifdef SBY_NETLIST
    return tb_top.u_gls_probe.branch_en[branch];
`else
    return tb_top.u_dut.u_power_ctrl.o_en[branch];
`endif
  endfunction

  // Both branches of input n stay off for a while, as with its enable clear
  // and its FIFO empty, whatever its port carries
  task automatic review_expect_branches_off(int n, int cycles, string what);
    /*verilator no_inline_task*/
    for (int i = 0; i < cycles; i++) begin
      @(negedge i_clk);
      if (review_branch_on(sby_pkg::BR_AGG_PORT + n) || review_branch_on(sby_pkg::BR_AGG_FIFO + n))
        tb_fail($sformatf(
                "%s: branches of input %0d on in cycle %0d (port %0d, FIFO %0d)",
                what,
                n,
                cycle,
                review_branch_on(
                    sby_pkg::BR_AGG_PORT + n
                ),
                review_branch_on(
                    sby_pkg::BR_AGG_FIFO + n
                )
                ));
    end
  endtask

  // Blocks dealt for input n since a snapshot, and its counters against it
  typedef struct {
    int seen;
    int forwarded;
    int dropped;
    int errors;
  } review_snapshot_t;

  task automatic review_snapshot(int n, output review_snapshot_t snapshot);
    /*verilator no_inline_task*/
    wait_quiet(100);
    review_counters(n, snapshot.forwarded, snapshot.dropped, snapshot.errors);
    snapshot.seen = sby_rx_num_seen(n);
  endtask

  // Counters read after the blocks were dealt: forwarded as expected (cuts
  // left out), and the given drops
  task automatic review_check_part(int n, review_snapshot_t snapshot, bit [64:0] expected[$],
                                   int dropped, string what);
    /*verilator no_inline_task*/
    int forwarded;
    int dropped_now;
    int errors;
    int cuts = 0;
    wait_quiet(100);
    review_expect_seen(n, snapshot.seen, expected, what);
    foreach (expected[i]) if (expected[i] == review_cut(n)) cuts++;
    review_counters(n, forwarded, dropped_now, errors);
    if (forwarded - snapshot.forwarded != expected.size() - cuts ||
        dropped_now - snapshot.dropped != dropped || errors != snapshot.errors)
      tb_fail($sformatf(
              "%s: input %0d counts AGG_FORWARDED +%0d, AGG_DROPPED +%0d, AGG_ERRORS +%0d, expected +%0d, +%0d, +0",
              what,
              n,
              forwarded - snapshot.forwarded,
              dropped_now - snapshot.dropped,
              errors - snapshot.errors,
              expected.size() - cuts,
              dropped
              ));
  endtask

  // Stream fates, checked once the C model has walked the neighbor's log
  int review_fate_neighbor[$];
  int review_fate_stream[$];
  int review_fate_expected[$];
  string review_fate_what[$];

  function automatic void review_fate_later(int n, int stream, int fate, string what);
    /*verilator no_inline_task*/
    review_fate_neighbor.push_back(n);
    review_fate_stream.push_back(stream);
    review_fate_expected.push_back(fate);
    review_fate_what.push_back(what);
  endfunction

  function automatic void review_fates();
    /*verilator no_inline_task*/
    foreach (review_fate_stream[i])
    review_expect_fate(
        review_fate_neighbor[i], review_fate_stream[i], review_fate_expected[i], review_fate_what[i]
    );
  endfunction

  // Blocks of the log from first to last, as the input forwards them, with
  // test-start and pattern blocks left out
  function automatic void review_push_range(int n, ref review_sent_t log[$], input int first,
                                            input int last, ref bit [64:0] expected[$]);
    /*verilator no_inline_task*/
    for (int i = first; i <= last; i++)
    if (log[i].kind != SENT_TEST_START && log[i].kind != SENT_PATTERN)
      expected.push_back(review_forwarded(n, log[i]));
  endfunction

  // READ-BACK INSIDE A CUT STREAM
  // One lane is held while neighbor 0 sends a long stream S, so its first
  // blocks fill the framer and the FIFO and the rest is dropped. A read-back
  // R1 then meets the full FIFO, and a read-back R2, sent once the lane has
  // emptied the FIFO, is forwarded. Neither may end the drop, so input 0
  // deals the head of S, its cut, R2 and then the next stream T. Input 1 is
  // then enabled during a stream U of neighbor 1. A read-back meets the start
  // rule, and nothing of the tail of U is forwarded or counted.
  task automatic test_agg_cut_readback();
    /*verilator no_inline_task*/
    review_sent_t log[$];
    bit [64:0] expected[$];
    int blocks[$];
    int u_blocks[$];
    int capacity = sby_pkg::AGG_FIFO_DEPTH + REVIEW_FRAMER_BLOCKS;
    review_snapshot_t snapshot;
    int sent_first;
    int first_r1;
    int first_r2;
    int s_start;
    int t_start;
    int s_stream;
    int t_stream;
    int u_start;
    int u_readback;
    int before_r1 = 0;
    int after_r2 = 0;
    int tail = 0;
    longint release_cycle;
    longint set_at;

    agg_neighbor(0, 1, 'h02);
    agg_workload(0, 4e-3, 1, 0.0);
    agg_neighbor(1, 2, 'h03);
    agg_workload(1, 2e-3, 1, 0.0);
    agg_start(0);
    agg_start(1);
    review_our_chip(int'(sby_pkg::LANES_1));
    agg_start_input(0);
    drain();
    review_snapshot(0, snapshot);

    // Held lane while S fills the framer and the FIFO
    ser_hold = 1;
    wait_cycles(8);
    sent_first = sby_nb_num_sent(0);
    sby_nb_trigger(0);
    review_wait_sent(0, sent_first + capacity + 4, "the blocks of S that fill the FIFO");
    sby_nb_readback(0, ADDR_EOC_WATERMARK, 'h1234);
    review_wait_sent(0, sent_first + capacity + 8, "the read-back R1");
    review_our_events(2, 3e-4);
    wait_cycles(40);
    ser_hold = 0;
    release_cycle = cycle;

    // R2 once the FIFO is empty, then the rest of S and T
    wait_cycles(150);
    sby_nb_readback(0, ADDR_SERVICE_PERIOD, 'h00A5);
    review_wait_sent(0, sby_nb_num_sent(0) + 1, "the read-back R2");
    sby_nb_trigger(0);
    review_wait_idle(0);

    // Stimulus as intended
    review_read_log(0, log);
    s_start = review_find(log, sent_first, SENT_START);
    first_r1 = review_find(log, sent_first, SENT_READBACK);
    first_r2 = review_find(log, first_r1 + 1, SENT_READBACK);
    if (s_start < 0 || first_r1 < 0 || first_r2 < 0) tb_fail("stimulus: S, R1 or R2 never sent");
    s_stream = log[s_start].stream;
    t_start  = review_find(log, first_r2, SENT_START);
    if (t_start < 0) tb_fail("stimulus: T never sent");
    t_stream = log[t_start].stream;
    review_stream(log, s_stream, blocks);
    foreach (blocks[i]) begin
      if (blocks[i] < first_r1) before_r1++;
      if (blocks[i] > first_r2) after_r2++;
    end
    $display("S: %0d blocks, R1 after %0d of them, R2 %0d cycles after the lane was let go, with %0d after it",
             blocks.size(), before_r1, log[first_r2].at - release_cycle, after_r2);
    if (before_r1 <= capacity || after_r2 == 0 || t_stream != s_stream + 1 ||
        log[first_r2].at < release_cycle + 120)
      tb_fail("stimulus: S does not span the full FIFO, R1 and R2 as intended");

    // Head of S, its cut, R2 and T whole
    review_push_stream(0, log, s_stream, capacity, expected);
    expected.push_back(review_cut(0));
    expected.push_back(review_forwarded(0, log[first_r2]));
    review_push_stream(0, log, t_stream, -1, expected);
    review_check_part(0, snapshot, expected, blocks.size() - capacity + 1,
                      "read-back inside a cut stream");
    review_fate_later(0, s_stream, 2, "stream with the read-backs");
    review_fate_later(0, t_stream, 1, "stream after the cut");

    // Input 1 enabled during U, a read-back, the tail of U, then V
    review_snapshot(1, snapshot);
    sent_first = sby_nb_num_sent(1);
    sby_nb_trigger(1);
    review_wait_sent(1, sent_first + 5, "the head of U");
    agg_enable(sb.shadow[ADDR_AGG_CTRL] | 2);
    set_at = sb.value_from[ADDR_AGG_CTRL][sb.value_from[ADDR_AGG_CTRL].size()-1];
    review_wait_sent(1, sby_nb_num_sent(1) + 3, "more of U");
    sby_nb_readback(1, ADDR_LANES, 'h0000);
    sby_nb_trigger(1);
    review_wait_idle(1);
    review_read_log(1, log);
    u_start = review_find(log, sent_first, SENT_START);
    u_readback = review_find(log, sent_first, SENT_READBACK);
    review_stream(log, log[u_start].stream, u_blocks);
    foreach (u_blocks[i]) if (u_blocks[i] > u_readback) tail++;
    if (log[u_start].at >= set_at - 1 || u_readback < 0 || tail == 0)
      tb_fail("stimulus: the enable and the read-back are not inside U");
    expected.delete();
    expected.push_back(review_forwarded(1, log[u_readback]));
    review_push_stream(1, log, log[u_start].stream + 1, -1, expected);
    review_check_part(1, snapshot, expected, 0, "enable inside a stream, then a read-back");
    review_fate_later(1, log[u_start].stream, 0, "stream in flight at the enable");
    review_fate_later(1, log[u_start].stream + 1, 1, "stream after the read-back");

    agg_finish(1, 0);
    review_fates();
  endtask

  // CUT AFTER A STREAM ENDING ON A BLOCK BOUNDARY
  // Payload bits of event ev of neighbor n, encoded again as one stream
  function automatic int review_event_bits(int n, int ev, int chip_id, int format);
    /*verilator no_inline_task*/
    bit [63:0] tot;
    int tag;
    int ts;
    int truncated;
    int regions;
    int stream;
    int ccol;
    int qrow;
    int hitmap;
    sby_nb_get_event(n, ev, tag, ts, truncated, regions, stream);
    sby_enc_stream_begin(format & 1, (format >> 1) & 1, 1, chip_id, 0);
    sby_enc_event_begin(tag);
    for (int r = 0; r < regions; r++) begin
      sby_nb_get_region(n, ev, r, ccol, qrow, hitmap, tot);
      sby_enc_region(ccol, qrow, hitmap, tot);
    end
    void'(sby_enc_event_end(truncated));
    void'(sby_enc_stream_end());
    return sby_enc_stream_bits();
  endfunction

  // A seed of neighbor n whose first stream P ends exactly on a payload
  // boundary and fits the room of the held lane, and whose second stream has six blocks
  // or more. Only the cluster generator draws from the neighbor's generator
  // in these tests, so the run sends the same streams.
  function automatic int review_boundary_seed(int n, int chip_id, int format, real occupancy,
                                              int room, output int p_count);
    /*verilator no_inline_task*/
    review_sent_t log[$];
    bit [63:0] block;
    int p_blocks[$];
    int q_blocks[$];
    int r_blocks[$];
    int bits;
    int candidate;
    for (int attempt = 0; attempt < 20_000; attempt++) begin
      candidate = seed * 7919 + attempt;
      sby_nb_init(n, candidate, chip_id, format);
      sby_nb_workload(n, occupancy, 1, 0, 0.0);
      for (int t = 0; t < 3; t++) sby_nb_trigger(n);
      for (int b = 0; b < 600; b++) begin
        void'(sby_nb_next_block(n, block));
        if (sby_nb_num_streams(n) == 3 && block == {8'(BLOCK_IDLE), 56'h0}) break;
      end
      review_read_log(n, log);
      review_stream(log, 0, p_blocks);
      review_stream(log, 1, q_blocks);
      review_stream(log, 2, r_blocks);
      if (p_blocks.size() < 2 || p_blocks.size() > room || q_blocks.size() < 6 ||
          r_blocks.size() < 1)
        continue;
      bits = review_event_bits(n, 0, chip_id, format);
      if (bits == REVIEW_PAYLOAD_CHIPID * p_blocks.size()) begin
        p_count = p_blocks.size();
        return candidate;
      end
    end
    tb_fail("no neighbor stream found that ends on a block boundary");
    return -1;
  endfunction

  // Read-backs and P fill the held lane exactly, and Q follows. When first
  // is 0, Q1 finds the FIFO full. Otherwise Q1 takes the last entry and Q2
  // finds it full. The lane is let go right after the first dropped block,
  // so later blocks of Q find room and must still be dropped.
  task automatic review_boundary_case(int n, int chip_id, int format, int p_count, int first,
                                      string what);
    /*verilator no_inline_task*/
    review_sent_t log[$];
    bit [64:0] expected[$];
    int p_blocks[$];
    int q_blocks[$];
    int r_blocks[$];
    int capacity = sby_pkg::AGG_FIFO_DEPTH + REVIEW_FRAMER_BLOCKS;
    review_snapshot_t snapshot;
    int fill = capacity - p_count - first;
    int sent_first;
    int p_start;
    int p;
    int q_after_release = 0;
    longint release_cycle;

    agg_start_input(n);
    drain();
    review_snapshot(n, snapshot);
    ser_hold = 1;
    wait_cycles(8);
    sent_first = sby_nb_num_sent(n);
    for (int i = 0; i < fill; i++) sby_nb_readback(n, ADDR_HIT_LIMIT, 'h100 + i);
    sby_nb_trigger(n);
    sby_nb_trigger(n);
    review_wait_sent(n, sent_first + fill + p_count + first + 1, "the first dropped block of Q");
    wait_cycles(1);
    ser_hold = 0;
    release_cycle = cycle;
    review_wait_idle(n);
    sby_nb_trigger(n);
    review_wait_idle(n);

    // Stimulus as intended
    review_read_log(n, log);
    p_start = review_find(log, sent_first, SENT_START);
    if (p_start != sent_first + fill)
      tb_fail($sformatf("stimulus: %s: P does not follow the read-backs", what));
    p = log[p_start].stream;
    review_stream(log, p, p_blocks);
    review_stream(log, p + 1, q_blocks);
    review_stream(log, p + 2, r_blocks);
    foreach (q_blocks[i]) if (log[q_blocks[i]].at >= release_cycle + 12) q_after_release++;
    $display("%s: P %0d blocks, %0d payload bits, after %0d read-backs; Q %0d blocks, %0d after the lane was let go; R %0d blocks",
             what, p_blocks.size(), review_event_bits(n, p, chip_id, format), fill, q_blocks.size(),
             q_after_release, r_blocks.size());
    if (p_blocks.size() != p_count || q_blocks.size() < 6 || r_blocks.size() < 1 ||
        q_blocks[0] != p_blocks[p_count-1] + 1 || q_after_release == 0 ||
        review_event_bits(n, p, chip_id, format) != REVIEW_PAYLOAD_CHIPID * p_count)
      tb_fail($sformatf("stimulus: %s: P does not end on a block boundary with Q right behind it",
                        what));

    // Read-backs and P whole, Q1 and a cut when it fits, R whole
    for (int i = 0; i < fill; i++) expected.push_back(review_forwarded(n, log[sent_first+i]));
    review_push_stream(n, log, p, -1, expected);
    if (first > 0) begin
      review_push_stream(n, log, p + 1, first, expected);
      expected.push_back(review_cut(n));
    end
    review_push_stream(n, log, p + 2, -1, expected);
    review_check_part(n, snapshot, expected, q_blocks.size() - first, what);
    review_fate_later(n, p, 1, $sformatf("%s, stream ending on a block boundary", what));
    review_fate_later(n, p + 1, first > 0 ? 2 : 3, $sformatf("%s, stream behind it", what));
    review_fate_later(n, p + 2, 1, $sformatf("%s, next stream", what));
  endtask

  // Input 0 sees Q1 meet the full FIFO, input 1 sees Q2 meet it
  task automatic test_agg_cut_boundary();
    /*verilator no_inline_task*/
    localparam real OCCUPANCY = 1.5e-4;
    int capacity = sby_pkg::AGG_FIFO_DEPTH + REVIEW_FRAMER_BLOCKS;
    int formats[2] = '{'h02, 'h03};
    int neighbor_seed[2];
    int p_count[2];

    for (int n = 0; n < 2; n++)
      neighbor_seed[n] = review_boundary_seed(n, n + 1, formats[n], OCCUPANCY, capacity - n,
                                              p_count[n]);
    for (int n = 0; n < 2; n++) begin
      agg_neighbor(n, n + 1, formats[n]);
      sby_nb_init(n, neighbor_seed[n], n + 1, formats[n]);
      agg_workload(n, OCCUPANCY, 1, 0.0);
      agg_start(n);
    end
    review_our_chip(int'(sby_pkg::LANES_1));
    review_boundary_case(0, 1, formats[0], p_count[0], 0,
                         "stream start on the full FIFO after a stream ending on a block boundary");
    review_boundary_case(1, 2, formats[1], p_count[1], 1,
                         "second block on the full FIFO after a stream ending on a block boundary");
    agg_finish(1, 0);
    review_fates();
  endtask

  // ENABLE CLEARED IN MID-STREAM
  task automatic review_wait_streams(int n, int count, string what);
    /*verilator no_inline_task*/
    longint start = cycle;
    while (sby_nb_num_streams(n) < count) begin
      @(negedge i_clk);
      if (cycle - start > REVIEW_WAIT_LIMIT) tb_fail($sformatf("neighbor %0d never sent %s", n, what));
    end
  endtask

  function automatic longint review_last_set();
    /*verilator no_inline_task*/
    return sb.value_from[ADDR_AGG_CTRL][sb.value_from[ADDR_AGG_CTRL].size()-1];
  endfunction

  // Cycles from a write whose symbols start in the cycle after a rising edge
  // to the first cycle E in which the register holds the value
  task automatic review_write_offset(output longint offset);
    /*verilator no_inline_task*/
    longint start;
    next_cycle();
    start = cycle;
    cmd_write(ADDR_AGG_CTRL, sb.shadow[ADDR_AGG_CTRL]);
    wait_cmds();
    offset = review_last_set() - start;
  endtask

  // Bit n cleared so that neighbor n's next stream start, triggered just in
  // time, is on the port in E - ahead. The neighbor's blocks keep a period
  // of four cycles, so its latest block gives the phase of its slots.
  task automatic review_timed_clear(int n, int ahead, longint offset, output longint clear_at);
    /*verilator no_inline_task*/
    review_sent_t log[$];
    longint phase;
    longint start_at;
    review_read_log(n, log);
    phase = log[log.size()-1].at % 4;
    next_cycle();
    while ((cycle + offset - longint'(ahead) - phase) % 4 != 0) next_cycle();
    cmd_write(ADDR_AGG_CTRL, sb.shadow[ADDR_AGG_CTRL] & ~(1 << n));
    clear_at = cycle + offset;
    start_at = clear_at - longint'(ahead);
    while (cycle < start_at - 1) next_cycle();
    sby_nb_trigger(n);
    wait_cmds();
    if (review_last_set() != clear_at)
      tb_fail($sformatf("stimulus: AGG_CTRL cleared from cycle %0d, %0d was intended",
                        review_last_set(), clear_at));
  endtask

  // Input n forwarding after a whole stream, nothing waiting
  task automatic review_forwarding(int n);
    /*verilator no_inline_task*/
    agg_start_input(n);
    sby_nb_trigger(n);
    review_wait_idle(n);
  endtask

  // The stream start in E - 2, E - 1 or E of a clear that meets a forwarding
  // input. From E - 2 its stream is forwarded whole and the next stream start
  // is ignored. From E - 1 or E it is ignored itself. Nothing follows the
  // ignored stream start, and the input's branches go off.
  task automatic review_clear_edge(int n, int ahead, longint offset);
    /*verilator no_inline_task*/
    review_sent_t log[$];
    bit [64:0] expected[$];
    int at_clear[$];
    int ignored[$];
    review_snapshot_t snapshot;
    string what = $sformatf("stream start in E - %0d of a clear", ahead);
    int streams;
    int ignored_stream;
    longint clear_at;

    review_forwarding(n);
    review_snapshot(n, snapshot);
    streams = sby_nb_num_streams(n);
    review_timed_clear(n, ahead, offset, clear_at);
    review_wait_streams(n, streams + 1, "the stream start at the clear");
    if (ahead == 2) begin
      sby_nb_trigger(n);
      review_wait_streams(n, streams + 2, "the stream start after the clear");
    end
    ignored_stream = (ahead == 2) ? streams + 1 : streams;
    wait_cycles(16);
    review_expect_branches_off(n, 40, what);
    review_wait_idle(n);

    review_read_log(n, log);
    review_stream(log, streams, at_clear);
    review_stream(log, ignored_stream, ignored);
    if (log[at_clear[0]].at != clear_at - longint'(ahead) || ignored.size() < 16)
      tb_fail($sformatf("stimulus: %s: stream start in cycle %0d, E is %0d, %0d blocks ignored",
                        what, log[at_clear[0]].at, clear_at, ignored.size()));
    if (ahead == 2) begin
      review_push_stream(n, log, streams, -1, expected);
      review_fate_later(n, streams, 1, what);
    end
    review_check_part(n, snapshot, expected, 0, what);
    review_fate_later(n, ignored_stream, 0, $sformatf("%s, ignored stream", what));
  endtask

  // The enable is cleared in P and set again in V. P leaves whole with a
  // read-back sent after the clear, Q behind it is ignored. After the set the
  // rest of V and W1 are ignored until a read-back R2 inside W, and the data
  // start again with X. Then the stream start is placed in E - 2, E - 1 and
  // E of a clear, the enable is cleared while the input waits for a stream
  // start, and it is cleared and set again in mid-stream.
  task automatic test_agg_enable_clear_mid();
    /*verilator no_inline_task*/
    localparam int N = 0;
    review_sent_t log[$];
    bit [64:0] expected[$];
    int p_blocks[$];
    int q_blocks[$];
    int v_blocks[$];
    int w_blocks[$];
    int x_blocks[$];
    review_snapshot_t snapshot;
    int sent_first;
    int sent_second;
    int streams_first;
    int p_start;
    int p;
    int readback_in_p;
    int after_q;
    int r2;
    longint clear_at;
    longint set_at;
    longint offset;

    agg_neighbor(N, 1, 'h03);
    agg_workload(N, 2e-3, 1, 0.0);
    agg_start(N);
    review_our_chip(int'(sby_pkg::LANES_4));
    agg_start_input(N);
    drain();
    review_snapshot(N, snapshot);
    sent_first = sby_nb_num_sent(N);
    streams_first = sby_nb_num_streams(N);

    // Clear in P, a read-back inside P after it, Q and a read-back inside Q
    sby_nb_trigger(N);
    sby_nb_trigger(N);
    review_wait_sent(N, sent_first + 5, "the head of P");
    agg_enable(0);
    clear_at = review_last_set();
    sby_nb_readback(N, ADDR_POWER, 'h0001);
    review_wait_streams(N, streams_first + 2, "Q");
    review_wait_sent(N, sby_nb_num_sent(N) + 3, "the head of Q");
    sby_nb_readback(N, ADDR_POWER, 'h0002);
    review_wait_idle(N);

    // Set in V, W right behind it, R2 inside W, then X
    sent_second = sby_nb_num_sent(N);
    sby_nb_trigger(N);
    sby_nb_trigger(N);
    review_wait_sent(N, sent_second + 5, "the head of V");
    agg_enable(1);
    set_at = review_last_set();
    review_wait_streams(N, streams_first + 4, "W");
    review_wait_sent(N, sby_nb_num_sent(N) + 3, "the head of W");
    sby_nb_readback(N, ADDR_POWER, 'h0003);
    sby_nb_trigger(N);
    review_wait_idle(N);

    // Stimulus as intended
    review_read_log(N, log);
    p_start = review_find(log, sent_first, SENT_START);
    p = log[p_start].stream;
    review_stream(log, p, p_blocks);
    review_stream(log, p + 1, q_blocks);
    review_stream(log, p + 2, v_blocks);
    review_stream(log, p + 3, w_blocks);
    review_stream(log, p + 4, x_blocks);
    readback_in_p = review_find(log, sent_first, SENT_READBACK);
    after_q = review_find(log, readback_in_p + 1, SENT_READBACK);
    r2 = review_find(log, after_q + 1, SENT_READBACK);
    if (x_blocks.size() == 0 || r2 < 0) tb_fail("stimulus: X or R2 never sent");
    $display("P %0d blocks, cycles %0d to %0d, clear from %0d; V %0d blocks, cycles %0d to %0d, set from %0d",
             p_blocks.size(), log[p_blocks[0]].at, log[p_blocks[p_blocks.size()-1]].at, clear_at,
             v_blocks.size(), log[v_blocks[0]].at, log[v_blocks[v_blocks.size()-1]].at, set_at);
    if (log[p_blocks[0]].at >= clear_at - 1 || log[p_blocks[p_blocks.size()-1]].at < clear_at ||
        log[readback_in_p].at < clear_at || readback_in_p > q_blocks[0] || after_q < q_blocks[0] ||
        log[v_blocks[0]].at >= set_at - 1 || log[v_blocks[v_blocks.size()-1]].at < set_at ||
        r2 < w_blocks[0] || r2 > w_blocks[w_blocks.size()-1] || x_blocks[0] < r2)
      tb_fail("stimulus: the clear, the set and the read-backs are not where intended");

    // P whole with its read-back, then R2 and X
    review_push_range(N, log, p_start, q_blocks[0] - 1, expected);
    expected.push_back(review_forwarded(N, log[r2]));
    review_push_stream(N, log, p + 4, -1, expected);
    review_check_part(N, snapshot, expected, 0, "enable cleared in P and set in V");
    review_fate_later(N, p, 1, "stream in flight at the clear");
    review_fate_later(N, p + 1, 0, "stream after the clear");
    review_fate_later(N, p + 4, 1, "first stream after the start rule");

    // Stream start at the edge of a clear
    review_write_offset(offset);
    for (int ahead = 2; ahead >= 0; ahead--) review_clear_edge(N, ahead, offset);

    // Clear while the input waits for a stream start
    agg_start_input(N);
    review_snapshot(N, snapshot);
    agg_enable(0);
    sby_nb_readback(N, ADDR_POWER, 'h0004);
    sby_nb_trigger(N);
    review_wait_sent(N, sby_nb_num_sent(N) + 6, "the stream after the clear");
    review_expect_branches_off(N, 40, "clear while the input waits for a stream start");
    review_wait_idle(N);
    expected.delete();
    review_check_part(N, snapshot, expected, 0, "clear while the input waits for a stream start");

    // Cleared and set again inside P: no start rule, P and Q whole
    agg_start_input(N);
    review_snapshot(N, snapshot);
    sent_first = sby_nb_num_sent(N);
    sby_nb_trigger(N);
    review_wait_sent(N, sent_first + 5, "the head of P");
    agg_enable(0);
    clear_at = review_last_set();
    reg_write(ADDR_AGG_CTRL, 1);
    set_at = review_last_set();
    sby_nb_trigger(N);
    review_wait_idle(N);
    review_read_log(N, log);
    p_start = review_find(log, sent_first, SENT_START);
    p = log[p_start].stream;
    review_stream(log, p, p_blocks);
    review_stream(log, p + 1, q_blocks);
    if (log[p_blocks[p_blocks.size()-1]].at <= set_at || q_blocks.size() == 0)
      tb_fail("stimulus: P does not span the clear and the set");
    expected.delete();
    review_push_stream(N, log, p, -1, expected);
    review_push_stream(N, log, p + 1, -1, expected);
    review_check_part(N, snapshot, expected, 0, "enable cleared and set again in mid-stream");
    review_fate_later(N, p, 1, "stream with the enable cleared and set again");
    review_fate_later(N, p + 1, 1, "stream after it");

    agg_finish(1, 1);
    review_fates();
  endtask

  // CHIP ID TURNED OFF WITH NEIGHBOR BLOCKS WAITING
  // Two lanes are held. Neighbor 0's short stream P and the head of its long
  // stream Q fill the framers and FIFO 0, and the head of neighbor 1's stream
  // U fills FIFO 1, so both inputs owe a cut. Our FORMAT write turns chip ID
  // off with a stream of ours waiting. Once the lanes go, the FIFOs and the
  // cuts leave in the old deal ahead of our markers, nothing of a neighbor is
  // dealt after them, and the neighbor blocks of the deal without chip ID
  // are dropped and counted. With chip ID on again, each input forwards from
  // the next stream start.
  function automatic bit review_neighbor_block(bit [64:0] entry, bit chipid_en);
    /*verilator no_inline_task*/
    if (entry[64]) return review_neighbor_control(entry[63:56]);
    return chipid_en && int'(entry[62:61]) != REVIEW_CHIP_ID;
  endfunction

  task automatic test_agg_chipid_off();
    /*verilator no_inline_task*/
    localparam int LANES = 2;
    review_sent_t log[$];
    bit [64:0] expected[2][$];
    bit [64:0] entry;
    int p_blocks[$];
    int q_blocks[$];
    int u_blocks[$];
    int s_blocks[$];
    int t_blocks[$];
    int framers = REVIEW_FRAMER_BLOCKS * LANES;
    review_snapshot_t snapshot[2];
    int sent_first[2];
    int start[2];
    int late[2];
    int dropped[2];
    int first_stream[2];
    int head;
    int neighbor_blocks;
    int marker_index[LANES];
    bit chipid_en[LANES];
    longint release_cycle;
    longint open_cycle;

    agg_neighbor(0, 1, 'h02);
    agg_workload(0, 3e-5, 1, 0.0);
    agg_neighbor(1, 2, 'h03);
    agg_workload(1, 2e-3, 1, 0.0);
    for (int n = 0; n < 2; n++) agg_start(n);
    review_our_chip(int'(sby_pkg::LANES_2));
    for (int n = 0; n < 2; n++) agg_start_input(n);
    drain();
    for (int n = 0; n < 2; n++) review_snapshot(n, snapshot[n]);
    review_record();

    // P and the head of Q in the framers and FIFO 0, the head of U in FIFO 1
    ser_hold = 1;
    wait_cycles(8);
    for (int n = 0; n < 2; n++) sent_first[n] = sby_nb_num_sent(n);
    sby_nb_trigger(0);
    review_wait_sent(0, sent_first[0] + 1, "P");
    agg_workload(0, 2e-3, 1, 0.0);
    sby_nb_trigger(0);
    review_wait_sent(0, sent_first[0] + framers + sby_pkg::AGG_FIFO_DEPTH + 4, "the head of Q");
    sby_nb_trigger(1);
    review_wait_sent(1, sent_first[1] + sby_pkg::AGG_FIFO_DEPTH + 4, "the head of U");

    // Chip ID off, with a stream of ours in the new format waiting
    reg_write(ADDR_FORMAT, 'h02 | (REVIEW_CHIP_ID << 3));
    review_our_events(1, 1e-4);
    wait_cycles(1000);
    ser_hold = 0;
    release_cycle = cycle;
    review_wait_lanes(1'b0, LANES, "our format without chip ID");

    // A read-back and a stream of each neighbor in the deal without chip ID
    wait_cycles(40);
    for (int n = 0; n < 2; n++) sby_nb_readback(n, ADDR_FORMAT, 'h0002);
    for (int n = 0; n < 2; n++) review_wait_idle(n);
    for (int n = 0; n < 2; n++) sby_nb_trigger(n);
    for (int n = 0; n < 2; n++) review_wait_idle(n);
    review_our_events(2, 1e-4);

    // Chip ID on again, then a stream of each neighbor
    reg_write(ADDR_FORMAT, 'h06 | (REVIEW_CHIP_ID << 3));
    review_our_events(1, 1e-4);
    review_wait_lanes(1'b1, LANES, "our format with chip ID again");
    open_cycle = cycle;
    wait_cycles(40);
    for (int n = 0; n < 2; n++) sby_nb_trigger(n);
    for (int n = 0; n < 2; n++) review_wait_idle(n);
    wait_quiet(200);
    review_recording = 0;

    // Stimulus as intended, and the blocks each input deals
    for (int n = 0; n < 2; n++) begin
      review_read_log(n, log);
      start[n] = review_find(log, sent_first[n], SENT_START);
      first_stream[n] = log[start[n]].stream;
      late[n] = review_find(log, sent_first[n], SENT_READBACK);
      if (start[n] != sent_first[n] || late[n] < 0 || log[late[n]].at < release_cycle)
        tb_fail($sformatf("stimulus: neighbor %0d's first stream or read-back is not where intended",
                          n));
      if (n == 0) begin
        review_stream(log, first_stream[0], p_blocks);
        review_stream(log, first_stream[0] + 1, q_blocks);
        review_stream(log, first_stream[0] + 2, s_blocks);
        review_stream(log, first_stream[0] + 3, t_blocks);
        $display("neighbor 0: P %0d blocks, Q %0d, S %0d, T %0d", p_blocks.size(),
                 q_blocks.size(), s_blocks.size(), t_blocks.size());
        if (p_blocks.size() >= framers + sby_pkg::AGG_FIFO_DEPTH ||
            q_blocks.size() <= framers + sby_pkg::AGG_FIFO_DEPTH - p_blocks.size() ||
            s_blocks.size() == 0 || t_blocks.size() == 0 || log[t_blocks[0]].at < open_cycle)
          tb_fail("stimulus: neighbor 0's streams are not where intended");
        review_push_stream(0, log, first_stream[0], -1, expected[0]);
        review_push_stream(0, log, first_stream[0] + 1,
                           framers + sby_pkg::AGG_FIFO_DEPTH - p_blocks.size(), expected[0]);
        dropped[0] = q_blocks.size() - (framers + sby_pkg::AGG_FIFO_DEPTH - p_blocks.size()) + 1 +
            s_blocks.size();
      end else begin
        review_stream(log, first_stream[1], u_blocks);
        review_stream(log, first_stream[1] + 1, s_blocks);
        review_stream(log, first_stream[1] + 2, t_blocks);
        $display("neighbor 1: U %0d blocks, S %0d, T %0d", u_blocks.size(), s_blocks.size(),
                 t_blocks.size());
        if (u_blocks.size() <= sby_pkg::AGG_FIFO_DEPTH || s_blocks.size() == 0 ||
            t_blocks.size() == 0 || log[t_blocks[0]].at < open_cycle)
          tb_fail("stimulus: neighbor 1's streams are not where intended");
        review_push_stream(1, log, first_stream[1], sby_pkg::AGG_FIFO_DEPTH, expected[1]);
        dropped[1] = u_blocks.size() - sby_pkg::AGG_FIFO_DEPTH + 1 + s_blocks.size();
      end
      expected[n].push_back(review_cut(n));
    end
    head = expected[0].size() + expected[1].size();

    // On each lane the neighbor blocks, then our markers, then ours only
    // until the markers of chip ID on, and neighbor blocks again after them
    neighbor_blocks = 0;
    for (int l = 0; l < LANES; l++) begin
      marker_index[l] = -1;
      chipid_en[l] = 1'b1;
    end
    foreach (review_lane_block[i]) begin
      int l = review_lane_number[i];
      entry = review_lane_block[i];
      if (entry[64] && entry[63:56] == 8'(BLOCK_FORMAT)) begin
        chipid_en[l] = entry[2];
        if (!entry[2] && marker_index[l] < 0) marker_index[l] = i;
        continue;
      end
      if (review_neighbor_block(entry, 1'b1) && chipid_en[l] && marker_index[l] < 0)
        neighbor_blocks++;
      if (!chipid_en[l] && review_neighbor_block(entry, 1'b0))
        tb_fail($sformatf(
                "chip ID turned off: neighbor block %017h on lane %0d in cycle %0d, in the deal without chip ID",
                entry,
                l,
                review_lane_cycle[i]
                ));
    end
    $display("chip ID turned off: %0d neighbor blocks ahead of our markers, %0d expected",
             neighbor_blocks, head);
    for (int l = 0; l < LANES; l++)
      if (marker_index[l] < 0) tb_fail($sformatf("chip ID turned off: no marker on lane %0d", l));
    if (neighbor_blocks != head)
      tb_fail($sformatf("chip ID turned off: %0d neighbor blocks ahead of our markers, %0d expected",
                        neighbor_blocks, head));

    // Per input, the blocks of the old deal and then the stream of the new
    for (int n = 0; n < 2; n++) begin
      review_read_log(n, log);
      review_push_stream(n, log, first_stream[n] + (n == 0 ? 3 : 2), -1, expected[n]);
      review_check_part(n, snapshot[n], expected[n], dropped[n], "chip ID turned off and on");
      review_fate_later(n, first_stream[n] + (n == 0 ? 2 : 1), 3,
                        "stream in the deal without chip ID");
      review_fate_later(n, first_stream[n] + (n == 0 ? 3 : 2), 1, "stream after chip ID is on");
    end
    review_fate_later(0, first_stream[0], 1, "stream waiting at the format change");
    review_fate_later(0, first_stream[0] + 1, 2, "stream cut at the format change");
    review_fate_later(1, first_stream[1], 2, "stream cut at the format change");
    agg_finish(1, 0);
    review_fates();
  endtask

  // ENABLE DURING A NEIGHBOR LINK TEST
  // Neighbor n's link test inside its stream P, Q behind it. The input was
  // enabled after the test-start block, or before P when set_early. It deals
  // the marker that ends the test, then what follows, and Q whole, nothing of
  // P or the pattern, and counts nothing dropped.
  task automatic review_after_test(int n, review_snapshot_t snapshot, int sent_first,
                                   longint set_at, bit set_early, longint open_at,
                                   bit [64:0] extra[$], string what);
    /*verilator no_inline_task*/
    review_sent_t log[$];
    bit [64:0] expected[$];
    int p_blocks[$];
    int q_blocks[$];
    int p_start;
    int test;
    int marker;
    int p;
    int pattern_starts = 0;
    int tail = 0;
    review_read_log(n, log);
    p_start = review_find(log, sent_first, SENT_START);
    test = review_find(log, sent_first, SENT_TEST_START);
    marker = review_find(log, test + 1, SENT_MARKER);
    if (p_start < 0 || test < 0 || marker < 0)
      tb_fail($sformatf("stimulus: %s, input %0d: no test", what, n));
    p = log[p_start].stream;
    review_stream(log, p, p_blocks);
    review_stream(log, p + 1, q_blocks);
    for (int i = test + 1; i < marker; i++)
    if (log[i].at >= set_at && log[i].data[63]) pattern_starts++;
    foreach (p_blocks[i]) if (p_blocks[i] > marker) tail++;
    $display("%s, input %0d: test-start block in cycle %0d, enable from %0d, %0d pattern blocks with bit 63 set after it, marker in cycle %0d, %0d blocks of P after the marker, Q %0d blocks",
             what, n, log[test].at, set_at, pattern_starts, log[marker].at, tail, q_blocks.size());
    if ((set_early ? set_at >= log[p_start].at - 1 : set_at <= log[test].at + 1) ||
        (!set_early && pattern_starts == 0) || tail == 0 || q_blocks.size() == 0 ||
        test < p_start || log[marker].at < open_at + 8)
      tb_fail($sformatf("stimulus: %s, input %0d: the test is not where intended", what, n));
    expected.push_back(review_forwarded(n, log[marker]));
    foreach (extra[i]) expected.push_back(extra[i]);
    review_push_stream(n, log, p + 1, -1, expected);
    review_check_part(n, snapshot, expected, 0, what);
    review_fate_later(n, p, 0, $sformatf("%s, stream the test interrupts", what));
    review_fate_later(n, p + 1, 1, $sformatf("%s, stream after the test", what));
  endtask

  // Inputs 0 (clock pattern) and 1 (PRBS7) are enabled among the pattern
  // blocks, input 2 (PRBS15) before P, so that it sees the test-start block
  // before the start rule is met. Then neighbor 0 runs a test inside a
  // stream V that input 0 forwards, and V must leave whole around it.
  task automatic test_agg_enable_during_test();
    /*verilator no_inline_task*/
    int codes[AGG_INPUTS] = '{
        int'(sby_pkg::LINK_CLOCK),
        int'(sby_pkg::LINK_PRBS7),
        int'(sby_pkg::LINK_PRBS15)
    };
    review_sent_t log[$];
    bit [64:0] expected[$];
    bit [64:0] none[$];
    int v_blocks[$];
    int sent_first[AGG_INPUTS];
    review_snapshot_t snapshot[AGG_INPUTS];
    longint set_at[AGG_INPUTS];
    int v_start;
    int test;
    int marker;
    int after_test = 0;

    for (int n = 0; n < AGG_INPUTS; n++) begin
      agg_neighbor(n, n + 1, 'h02 | (n & 1));
      agg_workload(n, 2e-3, 1, 0.0);
      agg_start(n);
    end
    review_our_chip(int'(sby_pkg::LANES_4));
    for (int n = 0; n < AGG_INPUTS; n++) begin
      review_snapshot(n, snapshot[n]);
      sent_first[n] = sby_nb_num_sent(n);
    end

    // Input 2 before its stream, the tests inside every P
    agg_enable(4);
    set_at[2] = review_last_set();
    wait_cycles(8);
    for (int n = 0; n < AGG_INPUTS; n++) sby_nb_trigger(n);
    for (int n = 0; n < AGG_INPUTS; n++) review_wait_sent(n, sent_first[n] + 3, "the head of P");
    for (int n = 0; n < AGG_INPUTS; n++) begin
      sby_nb_link_test(n, codes[n], 'h5A5A, 80);
      sby_nb_trigger(n);
    end

    // Inputs 0 and 1 among the pattern blocks
    for (int n = 0; n < 2; n++) review_wait_sent(n, sent_first[n] + 16, "pattern blocks");
    agg_enable(7);
    set_at[0] = review_last_set();
    set_at[1] = set_at[0];
    for (int n = 0; n < AGG_INPUTS; n++) review_wait_idle(n);
    for (int n = 0; n < AGG_INPUTS; n++)
      review_after_test(n, snapshot[n], sent_first[n], set_at[n], n == 2, -100, none,
                        "enable during a neighbor link test");

    // A test inside a forwarded stream
    review_snapshot(0, snapshot[0]);
    sent_first[0] = sby_nb_num_sent(0);
    sby_nb_trigger(0);
    review_wait_sent(0, sent_first[0] + 4, "the head of V");
    sby_nb_link_test(0, int'(sby_pkg::LINK_CLOCK), 0, 30);
    review_wait_idle(0);
    review_read_log(0, log);
    v_start = review_find(log, sent_first[0], SENT_START);
    test = review_find(log, sent_first[0], SENT_TEST_START);
    marker = review_find(log, test + 1, SENT_MARKER);
    review_stream(log, log[v_start].stream, v_blocks);
    foreach (v_blocks[i]) if (v_blocks[i] > marker) after_test++;
    if (test < v_start || marker < 0 || after_test == 0)
      tb_fail("stimulus: the test is not inside V");
    review_push_range(0, log, v_start, v_blocks[v_blocks.size()-1], expected);
    review_check_part(0, snapshot[0], expected, 0, "neighbor link test inside a forwarded stream");
    review_fate_later(0, log[v_start].stream, 1, "stream around a neighbor link test");

    agg_finish(1, 1);
    review_fates();
  endtask

  // RESET DURING A NEIGHBOR LINK TEST
  // Our chip alone is reset, for 1 and then for 6 cycles, while neighbor 0
  // runs a PRBS31 test and neighbor 1 a clock-pattern test inside their
  // streams. Sync comes in the first cycle after the reset, and port 0 shows
  // a pattern-like block in that cycle. FORMAT with chip ID, four lanes, a
  // trigger, AGG_CTRL and a read follow at once, and every input must then
  // behave as one enabled during the test, with the read-back after the
  // marker.
  task automatic test_agg_reset_during_test();
    /*verilator no_inline_task*/
    localparam int INPUTS = 2;
    int codes[INPUTS] = '{int'(sby_pkg::LINK_PRBS31), int'(sby_pkg::LINK_CLOCK)};
    int resets[2] = '{1, 6};
    review_sent_t log[$];
    bit [64:0] extra[$];
    review_snapshot_t zero = '{0, 0, 0, 0};
    int sent_first[INPUTS];
    int first_read;
    int readback;
    longint start;
    longint set_at;
    longint open_at;

    for (int n = 0; n < INPUTS; n++) begin
      agg_neighbor(n, n + 1, 'h02);
      agg_workload(n, 5e-4, 2, 0.0);
      agg_start(n);
    end
    review_our_chip(int'(sby_pkg::LANES_4));
    for (int n = 0; n < INPUTS; n++) agg_start_input(n);

    // Traffic before the first reset
    for (int n = 0; n < INPUTS; n++) for (int i = 0; i < 3; i++) sby_nb_trigger(n);
    review_our_events(3, 1e-4);
    for (int n = 0; n < INPUTS; n++) review_wait_idle(n);
    drain();

    foreach (resets[r]) begin
      // Only the epoch after the last reset is walked by the C model
      review_fate_neighbor.delete();
      review_fate_stream.delete();
      review_fate_expected.delete();
      review_fate_what.delete();

      // Long tests inside P
      for (int n = 0; n < INPUTS; n++) begin
        agg_workload(n, 2e-3, 1, 0.0);
        sent_first[n] = sby_nb_num_sent(n);
        sby_nb_trigger(n);
      end
      for (int n = 0; n < INPUTS; n++) review_wait_sent(n, sent_first[n] + 2, "the head of P");
      for (int n = 0; n < INPUTS; n++) begin
        sby_nb_link_test(n, codes[n], 'h0F0F, 300);
        sby_nb_trigger(n);
      end
      for (int n = 0; n < INPUTS; n++) review_wait_sent(n, sent_first[n] + 24, "pattern blocks");

      // Reset, and every access from the first cycle after it
      agg_force_after_reset(0, 1'b0, REVIEW_CLOCK_BLOCK);
      cmd_reset(resets[r]);
      cmd_sync();
      cmd_write(ADDR_FORMAT, 'h06 | (REVIEW_CHIP_ID << 3));
      cmd_write(ADDR_LANES, int'(sby_pkg::LANES_4));
      sb.gen.push_directed(region_set(1 + test_rng.below(48), test_rng.below(190), 2));
      send_trigger(test_rng.below(256));
      cmd_write(ADDR_AGG_CTRL, (1 << INPUTS) - 1);
      first_read = sb.next_read_id;
      cmd_read(ADDR_AGG_CTRL);
      wait_cmds();
      if (sb.next_read_id != first_read + 1 || sb.trigger_outcome.size() != 1 ||
          sb.trigger_outcome[0] != 1)
        tb_fail($sformatf("commands right after a reset of %0d cycles were not decoded", resets[r]));
      set_at = review_last_set();
      for (int n = 0; n < INPUTS; n++) begin
        sby_nb_readback(n, ADDR_AGG_CTRL, (1 << INPUTS) - 1);
        sby_rx_format(1 + n, sby_nb_format(n));
      end
      review_wait_lanes(1'b1, 4, "chip ID and four lanes after the reset");
      open_at = cycle;
      start   = cycle;
      while (!sb.read_value.exists(first_read)) begin
        @(negedge i_clk);
        if (cycle - start > 50_000) tb_fail("the read right after the reset got no read-back block");
      end
      if (sb.read_value[first_read] != (1 << INPUTS) - 1)
        tb_fail($sformatf("AGG_CTRL right after the reset reads %0d", sb.read_value[first_read]));
      for (int n = 0; n < INPUTS; n++) review_wait_idle(n);

      // Marker, the neighbor's read-back, then Q, in the epoch after the reset
      for (int n = 0; n < INPUTS; n++) begin
        review_read_log(n, log);
        readback = review_find(log, sent_first[n], SENT_READBACK);
        if (readback < 0) tb_fail("stimulus: the neighbor never answered the read");
        extra.delete();
        extra.push_back(review_forwarded(n, log[readback]));
        review_after_test(n, zero, sent_first[n], set_at, 1'b0, open_at, extra,
                          $sformatf("reset of %0d cycles during a neighbor link test", resets[r]));
      end
    end
    agg_finish(1, 1);
    review_fates();
  endtask

  // TWO FULL-RATE NEIGHBORS ON ONE LANE
  // The neighbors bring twice what one lane deals while a backlog of ours
  // waits. Their streams are cut and counted, between two blocks of one
  // stream of ours at most three neighbor blocks are dealt, a read is
  // answered within the service period at our share, and a LANES write
  // takes effect. On four lanes the same neighbors are below the capacity
  // and nothing more is dropped.
  task automatic test_agg_share_one_lane();
    /*verilator no_inline_task*/
    localparam int INPUTS = 2;
    localparam real NEIGHBOR_OCCUPANCY = 1e-4;
    localparam real OUR_OCCUPANCY = 3e-4;
    int sent_first[INPUTS];
    int forwarded_before[INPUTS];
    int dropped_before[INPUTS];
    int errors_before[INPUTS];
    int dropped_mid[INPUTS];
    int dropped_end[INPUTS];
    int cuts_mid[INPUTS];
    int forwarded_unused;
    int errors_unused;
    int id;
    int run = 0;
    int longest = 0;
    int continued = 0;
    int turns = 0;
    int blocks;
    bit [64:0] entry;
    longint latency;
    longint bound;

    for (int n = 0; n < INPUTS; n++) begin
      agg_neighbor(n, n + 1, 'h02 | n);
      agg_workload(n, NEIGHBOR_OCCUPANCY, 4, 0.0);
      agg_start(n);
    end
    review_our_chip(int'(sby_pkg::LANES_1));
    reg_write(ADDR_EVENTS_PER_STREAM, 2);
    for (int n = 0; n < INPUTS; n++) agg_start_input(n);
    drain();
    for (int n = 0; n < INPUTS; n++) begin
      review_counters(n, forwarded_before[n], dropped_before[n], errors_before[n]);
      sent_first[n] = sby_nb_num_sent(n);
    end

    // Full rate on one lane with our backlog
    review_record();
    for (int n = 0; n < INPUTS; n++) agg_workload(n, NEIGHBOR_OCCUPANCY, 4, 1.0);
    wait_cycles(400);
    review_our_events(40, OUR_OCCUPANCY);
    wait_cycles(1500);

    // A read while ours wait: at most SERVICE_PERIOD data blocks of ours
    // precede its read-back, one in four deals is ours, and a lane deals
    // one block every four cycles
    id = sb.next_read_id;
    reg_expect(ADDR_CHIP_ID_CODE, 'h5B01, "while two full-rate neighbors share one lane");
    latency = sb.read_taken_cycle[id] - sb.read_cmd_cycle[id];
    bound = longint'(4 * int'(sby_pkg::SERDES_PERIOD) * (sb.shadow[ADDR_SERVICE_PERIOD] + 1) + 64);
    $display("read answered %0d cycles after its command, bound %0d", latency, bound);
    if (latency > bound)
      tb_fail($sformatf("read answered %0d cycles after its command, at our share at most %0d",
                        latency, bound));

    // LANES write with the backlog still there
    reg_write(ADDR_LANES, int'(sby_pkg::LANES_4));
    review_our_events(4, OUR_OCCUPANCY);
    review_wait_lanes(1'b1, 4, "the LANES write");
    review_recording = 0;
    reg_expect(ADDR_LANES, int'(sby_pkg::LANES_4), "after the lane-count change");

    // Four lanes: once the streams cut before have ended, no more drops
    wait_cycles(1500);
    for (int n = 0; n < INPUTS; n++) begin
      review_counters(n, forwarded_unused, dropped_mid[n], errors_unused);
      cuts_mid[n] = sby_rx_num_cuts(n);
    end
    review_our_events(40, OUR_OCCUPANCY);
    wait_cycles(4000);
    for (int n = 0; n < INPUTS; n++) review_counters(n, forwarded_unused, dropped_end[n], errors_unused);
    agg_finish(1, 0);

    // Cuts on one lane, none on four
    for (int n = 0; n < INPUTS; n++) begin
      $display("input %0d: %0d cuts and AGG_DROPPED %0d on one lane, %0d cuts and %0d dropped after the change",
               n, cuts_mid[n], dropped_mid[n] - dropped_before[n], sby_rx_num_cuts(n) - cuts_mid[n],
               dropped_end[n] - dropped_mid[n]);
      if (cuts_mid[n] == 0 || dropped_mid[n] == dropped_before[n])
        tb_fail($sformatf("input %0d: no stream cut with two full-rate neighbors on one lane", n));
      if (agg_errors_read[n] != errors_before[n])
        tb_fail($sformatf("input %0d: AGG_ERRORS went from %0d to %0d", n, errors_before[n],
                          agg_errors_read[n]));
      if (dropped_end[n] != dropped_mid[n] || sby_rx_num_cuts(n) != cuts_mid[n])
        tb_fail($sformatf(
                "input %0d: %0d more blocks dropped and %0d more cuts on four lanes, where two full-rate neighbors fit",
                n,
                dropped_end[n] - dropped_mid[n],
                sby_rx_num_cuts(n) - cuts_mid[n]
                ));

      // Every block after the start is forwarded or dropped
      blocks = sby_nb_num_sent(n) - sent_first[n];
      if (agg_forwarded_read[n] - forwarded_before[n] + agg_dropped_read[n] - dropped_before[n] !=
          blocks)
        tb_fail($sformatf(
                "input %0d: %0d blocks sent, AGG_FORWARDED +%0d and AGG_DROPPED +%0d",
                n,
                blocks,
                agg_forwarded_read[n] - forwarded_before[n],
                agg_dropped_read[n] - dropped_before[n]
                ));
    end

    // Own share on lane 0, up to our markers of the lane-count change
    foreach (review_lane_block[i]) begin
      // Lanes 1 to 3 only come up with the markers on lane 0
      if (review_lane_number[i] != 0) continue;
      entry = review_lane_block[i];
      if (entry[64] && entry[63:56] == 8'(BLOCK_FORMAT)) break;
      if (entry[64] ? review_neighbor_control(entry[63:56]) :
          (int'(entry[62:61]) != REVIEW_CHIP_ID)) begin
        run++;
        continue;
      end
      if (!entry[64] && !entry[63]) begin
        continued++;
        if (run == 3) turns++;
        if (run > longest) longest = run;
        if (run > 3)
          tb_fail($sformatf(
                  "%0d neighbor blocks dealt in a row in cycle %0d while a stream of ours waited",
                  run,
                  review_lane_cycle[i]
                  ));
      end
      run = 0;
    end
    $display("one lane: %0d blocks of our streams after their first, %0d of them right after three neighbor blocks, longest neighbor run before one %0d",
             continued, turns, longest);
    if (continued < 40 || 2 * turns < continued)
      tb_fail($sformatf(
              "neighbor blocks waited, yet only %0d of %0d blocks of our streams followed three of them",
              turns,
              continued
              ));
  endtask

  task automatic run_agg_review_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "agg_cut_readback": test_agg_cut_readback();
      "agg_cut_boundary": test_agg_cut_boundary();
      "agg_enable_clear_mid": test_agg_enable_clear_mid();
      "agg_chipid_off": test_agg_chipid_off();
      "agg_enable_during_test": test_agg_enable_during_test();
      "agg_reset_during_test": test_agg_reset_during_test();
      "agg_share_one_lane": test_agg_share_one_lane();
      default: found = 1'b0;
    endcase
  endtask

class sby_tb_reassembler;
  bit [65:0] lane_queue[LANE_PORTS][$];  // bit 65 a marker that closes a link test, bit 64 control
  int next_lane;
  int active_lanes;
  sby_tb_format_t fmt;
  int markers_seen;  // marker sets of format changes
  int test_marker_sets;  // marker sets that closed a link test
  int readbacks_seen;
  int data_seen;
  int data_since_readback;  // data blocks dealt since the last read-back block or reset
  int readback_gap[$];  // per read-back block, data blocks dealt since the previous one
  int readback_data_index[$];  // per read-back block, data blocks dealt before it

  // NEIGHBOR BLOCKS IN THE DEAL, KEPT ACROSS EPOCHS FOR THE COVER
  int agg_run;  // neighbor blocks and cuts dealt since our last block
  int agg_longest_run;
  int agg_longest_inner_run;  // of those followed by a block of ours that is not a stream start
  int agg_own_turns;  // blocks of ours dealt right after three neighbor blocks
  int agg_data_dealt;
  int agg_control_dealt[AGG_INPUTS];  // forwarded read-back blocks and markers
  int agg_cuts[AGG_INPUTS];
  int agg_drain_blocks;  // dealt with chip ID on in the deal and off in FORMAT

  function new();
    reset();
  endfunction

  function void reset();
    foreach (lane_queue[l]) lane_queue[l].delete();
    next_lane = 0;
    test_marker_sets = 0;
    active_lanes = 1;
    fmt = RESET_FORMAT;
    first_block_lane = -1;
    data_since_readback = 0;
    readback_gap.delete();
    readback_data_index.delete();
    agg_run = 0;
  endfunction

  static function bit is_marker(bit [65:0] entry);
    return entry[64] && entry[63:56] == 8'(BLOCK_FORMAT);
  endfunction

  // A block taken by lane's serializer. Idle blocks never enter the deal.
  function void take(int lane, bit ctrl, bit [63:0] data, longint now, bit closes_test = 0);
    if (ctrl) begin
      case (int'(data[63:56]))
        BLOCK_IDLE: begin
          if (data[55:0] != '0) tb_fail($sformatf("lane %0d idle block %016h", lane, data));
          return;
        end
        BLOCK_READBACK: begin
          if (data[31:READBACK_SEL_W] != '0 ||
              (data[55:48] != 8'(ADDR_HIST_DATA) && data[READBACK_SEL_W-1:0] != '0))
            tb_fail($sformatf("lane %0d read-back block %016h has stray bits", lane, data));
        end
        BLOCK_FORMAT: begin
          if (data[55:8] != '0)
            tb_fail($sformatf("lane %0d format marker %016h has stray bits", lane, data));
        end
        BLOCK_CUT: begin
          if (data[55:2] != '0 || data[1:0] >= 2'(AGG_INPUTS))
            tb_fail($sformatf("lane %0d stream cut %016h", lane, data));
        end
        'h92, 'h93, 'hA2, 'hA3, 'hB2, 'hB3: ;
        default: tb_fail($sformatf("lane %0d control block of unknown type %016h", lane, data));
      endcase
    end
    if (first_block_lane < 0) first_block_lane = lane;
    lane_queue[lane].push_back({closes_test, ctrl, data});
    process(now);
  endfunction

  // Once every lane of the current format shows a format marker, the deal
  // restarts at lane 0 with the marker's format.
  function void process(longint now);
    bit [65:0] entry;
    forever begin
      drop_outside_markers();
      if (markers_ready()) begin
        restart_deal();
        continue;
      end
      if (lane_queue[next_lane].size() == 0) return;
      entry = lane_queue[next_lane][0];

      // The lane is done with this deal, so no other lane may hold a later block
      if (is_marker(entry)) begin
        for (int l = 0; l < active_lanes; l++)
        if (lane_queue[l].size() > 0 && !is_marker(lane_queue[l][0]))
          tb_fail($sformatf(
                  "lane %0d has a block of the old deal after lane %0d's marker", l, next_lane));
        return;
      end

      void'(lane_queue[next_lane].pop_front());
      next_lane = (next_lane + 1) % active_lanes;
      deal(entry, now);
    end
  endfunction

  // Every dealt block goes to the C receiver when neighbors run. A data
  // block is ours unless our deal carries chip IDs and its chip ID differs.
  function void deal(bit [65:0] entry, longint now);
    int code = 0;
    bit ours;
    if (sb.agg_receiver) code = sby_rx_block(int'(entry[64]), entry[63:0]);
    ours = entry[64] ? entry[63:56] == 8'(BLOCK_READBACK) :
        !(fmt.chipid_en && entry[62:61] != fmt.chip_id);
    if (!ours) begin
      neighbor_block(entry, code);
      return;
    end
    if (agg_run == 3) agg_own_turns++;
    if (!entry[64] && !entry[63] && agg_run > agg_longest_inner_run)
      agg_longest_inner_run = agg_run;
    agg_run = 0;
    if (entry[64]) begin
      readbacks_seen++;
      readback_gap.push_back(data_since_readback);
      readback_data_index.push_back(data_seen);
      data_since_readback = 0;
      sb.on_readback(int'(entry[55:48]), int'(entry[47:32]), now, int'(entry[READBACK_SEL_W-1:0]));
    end else begin
      data_seen++;
      data_since_readback++;
      sb.data_block(entry[63:0], now, sb.agg_receiver, code);
    end
  endfunction

  function void neighbor_block(bit [65:0] entry, int code);
    if (!sb.agg_receiver)
      tb_fail($sformatf(
              "%s block %016h of a neighbor dealt with no neighbor set up",
              entry[64] ? "control" : "data",
              entry[63:0]
              ));
    if (code < 0)
      tb_fail($sformatf(
              "C receiver rejects neighbor block %016h (ctrl %0d): code %0d, %s",
              entry[63:0],
              entry[64],
              code,
              sby_rx_message()
              ));
    if (!entry[64]) agg_data_dealt++;
    else if (entry[63:56] == 8'(BLOCK_CUT)) agg_cuts[entry[1:0]]++;
    else agg_control_dealt[int'(entry[63:60])-9]++;
    agg_run++;
    if (agg_run > agg_longest_run) agg_longest_run = agg_run;
    if (fmt.chipid_en && (sb.shadow[ADDR_FORMAT] & 'h04) == 0) agg_drain_blocks++;
  endfunction

  function bit markers_ready();
    for (int l = 0; l < active_lanes; l++)
    if (lane_queue[l].size() == 0 || !is_marker(lane_queue[l][0])) return 0;
    return 1;
  endfunction

  // A set that keeps the format closes a link test, every other one changes it
  function void restart_deal();
    bit [65:0] entry = lane_queue[0][0];
    sby_tb_format_t new_fmt = entry[7:0];
    for (int l = 0; l < active_lanes; l++)
    if (lane_queue[l][0][64:0] != entry[64:0])
      tb_fail($sformatf(
              "format markers differ: lane %0d %016h, lane 0 %016h",
              l,
              lane_queue[l][0][63:0],
              entry[63:0]
              ));
    for (int l = 0; l < active_lanes; l++) void'(lane_queue[l].pop_front());
    if (new_fmt.lane_code == 2'd3) tb_fail($sformatf("format marker %016h", entry[63:0]));
    if (sb.agg_receiver && sby_rx_block(1, entry[63:0]) < 0)
      tb_fail($sformatf(
              "C receiver rejects our format marker %016h: %s", entry[63:0], sby_rx_message()));
    if (new_fmt == fmt) begin
      if (test_marker_sets >= link.stops)
        tb_fail($sformatf(
                "format marker repeats the current format (%s) and no link test was stopped",
                fmt_str(
                    fmt
                )
                ));
      test_marker_sets++;
    end else begin
      if (!sb.format_was_written(new_fmt))
        tb_fail($sformatf("format marker %016h holds a format never written", entry[63:0]));
      fmt = new_fmt;
      active_lanes = lanes_of_code(fmt.lane_code);
      markers_seen++;
      sb.set_format(fmt);
    end
    next_lane = 0;
    drop_outside_markers();
    for (int l = active_lanes; l < LANE_PORTS; l++)
    if (lane_queue[l].size() != 0)
      tb_fail($sformatf("lane %0d holds blocks after it left the deal", l));
  endfunction

  // A test lane outside the current format closes its test with a marker of
  // that format, which is not part of any deal. Blocks of a later deal may
  // already wait behind them.
  function void drop_outside_markers();
    for (int l = active_lanes; l < LANE_PORTS; l++)
    while (lane_queue[l].size() > 0 && lane_queue[l][0][65] &&
           sby_tb_format_t'(lane_queue[l][0][7:0]) == fmt)
    void'(lane_queue[l].pop_front());
  endfunction

  function void check_empty();
    link.check_done();
    if (test_marker_sets != link.stops)
      tb_fail($sformatf(
              "%0d link tests stopped, %0d sets of format markers closed one",
              link.stops,
              test_marker_sets
              ));
    foreach (lane_queue[l])
    if (lane_queue[l].size() != 0)
      tb_fail($sformatf(
              "lane %0d holds %0d blocks that the deal never reached (next lane %0d)",
              l,
              lane_queue[l].size(),
              next_lane
              ));
  endfunction
endclass

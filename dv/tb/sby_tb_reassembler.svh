class sby_tb_reassembler;
  bit [64:0] lane_queue[LANE_PORTS][$];  // bit 64 is the control sideband
  int next_lane;
  int active_lanes;
  sby_tb_format_t fmt;
  int markers_seen;
  int readbacks_seen;
  int data_seen;
  int data_since_readback;  // data blocks dealt since the last read-back block or reset
  int readback_gap[$];  // per read-back block, data blocks dealt since the previous one
  int readback_data_index[$];  // per read-back block, data blocks dealt before it

  function new();
    reset();
  endfunction

  function void reset();
    foreach (lane_queue[l]) lane_queue[l].delete();
    next_lane = 0;
    active_lanes = 1;
    fmt = RESET_FORMAT;
    first_block_lane = -1;
    data_since_readback = 0;
    readback_gap.delete();
    readback_data_index.delete();
  endfunction

  static function bit is_marker(bit [64:0] entry);
    return entry[64] && entry[63:56] == 8'(BLOCK_FORMAT);
  endfunction

  // A block taken by lane's serializer. Idle blocks never enter the deal.
  function void take(int lane, bit ctrl, bit [63:0] data, longint now);
    if (ctrl) begin
      case (int'(data[63:56]))
        BLOCK_IDLE: begin
          if (data[55:0] != '0) tb_fail($sformatf("lane %0d idle block %016h", lane, data));
          return;
        end
        BLOCK_READBACK: begin
          if (data[31:0] != '0)
            tb_fail($sformatf("lane %0d read-back block %016h has stray bits", lane, data));
        end
        BLOCK_FORMAT: begin
          if (data[55:7] != '0)
            tb_fail($sformatf("lane %0d format marker %016h has stray bits", lane, data));
        end
        default: tb_fail($sformatf("lane %0d control block of unknown type %016h", lane, data));
      endcase
    end
    if (first_block_lane < 0) first_block_lane = lane;
    lane_queue[lane].push_back({ctrl, data});
    process(now);
  endfunction

  function void process(longint now);
    bit [64:0] entry;
    sby_tb_format_t new_fmt;
    forever begin
      if (lane_queue[next_lane].size() == 0) return;
      entry = lane_queue[next_lane][0];
      if (is_marker(entry)) begin
        // Every lane of the old deal must show its marker next
        for (int l = 0; l < active_lanes; l++) begin
          if (lane_queue[l].size() == 0) return;
          if (!is_marker(lane_queue[l][0]))
            tb_fail($sformatf(
                    "lane %0d has a block of the old deal after lane %0d's marker", l, next_lane));
          if (lane_queue[l][0] != entry)
            tb_fail($sformatf(
                    "format markers differ: lane %0d %016h, lane %0d %016h",
                    l,
                    lane_queue[l][0][63:0],
                    next_lane,
                    entry[63:0]
                    ));
        end
        for (int l = 0; l < active_lanes; l++) void'(lane_queue[l].pop_front());
        new_fmt = entry[6:0];
        if (new_fmt.lane_code == 2'd3) tb_fail($sformatf("format marker %016h", entry[63:0]));
        if (!sb.format_was_written(new_fmt))
          tb_fail($sformatf("format marker %016h holds a format never written", entry[63:0]));
        if (new_fmt == fmt)
          tb_fail($sformatf("format marker repeats the current format (%s)", fmt_str(fmt)));
        fmt = new_fmt;
        active_lanes = lanes_of_code(fmt.lane_code);
        next_lane = 0;
        markers_seen++;
        sb.set_format(fmt);
        for (int l = active_lanes; l < LANE_PORTS; l++)
        if (lane_queue[l].size() != 0)
          tb_fail($sformatf("lane %0d holds blocks after it left the deal", l));
      end else begin
        void'(lane_queue[next_lane].pop_front());
        next_lane = (next_lane + 1) % active_lanes;
        if (entry[64]) begin
          readbacks_seen++;
          readback_gap.push_back(data_since_readback);
          readback_data_index.push_back(data_seen);
          data_since_readback = 0;
          sb.on_readback(int'(entry[55:48]), int'(entry[47:32]), now);
        end else begin
          data_seen++;
          data_since_readback++;
          sb.data_block(entry[63:0], now);
        end
      end
    end
  endfunction

  function void check_empty();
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

// AGGREGATION INPUT
localparam int AGG_INPUTS = 3;
localparam int ADDR_AGG_CTRL = 'h24;
localparam int ADDR_AGG_FORWARDED = 'h28;  // + n
localparam int ADDR_AGG_DROPPED = 'h2C;  // + n
localparam int ADDR_AGG_ERRORS = 'h30;  // + n
localparam int BLOCK_CUT = 'h05;  // bits 1:0 the input
localparam int AGG_COUNTER_MAX = 'hFFFF;

// Reasons of a dropped neighbor block
localparam int AGG_DROP_FULL = 0;  // no room, or anything else the ports cannot tell apart
localparam int AGG_DROP_CHIPID_OFF = 1;  // FORMAT held chip ID off
localparam int AGG_DROP_OUR_CHIP_ID = 2;  // a stream start with our chip ID
localparam int AGG_DROP_TO_STREAM_START = 3;  // an earlier block of its stream was dropped

// Forwarded type of a neighbor's read-back (2) or marker (3) on input n
function automatic int agg_forwarded_type(int n, int neighbor_type);
  return 'h80 + 16 * (n + 1) + neighbor_type;
endfunction

// C NEIGHBOR CHIPS, FORWARDING CHECK AND RECEIVER
import "DPI-C" function void sby_nb_init(
  input int n,
  input int seed,
  input int chip_id,
  input int format
);
import "DPI-C" function void sby_nb_workload(
  input int n,
  input real occupancy,
  input int events_per_stream,
  input int hit_limit,
  input real trigger_rate
);
import "DPI-C" function void sby_nb_cluster_sizes_clear(input int n);
import "DPI-C" function void sby_nb_cluster_size_add(
  input int n,
  input int size
);
import "DPI-C" function void sby_nb_traffic(
  input int n,
  input real gap_rate,
  input real readback_rate,
  input real format_rate,
  input real test_rate
);
import "DPI-C" function void sby_nb_trigger(input int n);
import "DPI-C" function void sby_nb_set_format(
  input int n,
  input int format
);
import "DPI-C" function void sby_nb_readback(
  input int n,
  input int addr,
  input int data
);
import "DPI-C" function void sby_nb_link_test(
  input int n,
  input int code,
  input int word,
  input int length
);
import "DPI-C" function void sby_nb_cycle(
  input int n,
  input longint cycle,
  output int valid,
  output bit [63:0] data,
  output int ctrl
);
import "DPI-C" function int sby_nb_num_sent(input int n);
import "DPI-C" function int sby_nb_get_sent(
  input int n,
  input int index,
  output bit [63:0] data,
  output longint cycle
);
import "DPI-C" function int sby_nb_sent_index(
  input int n,
  input longint cycle
);
import "DPI-C" function int sby_nb_num_idle(input int n);
import "DPI-C" function int sby_nb_format(input int n);
import "DPI-C" function int sby_nb_refused(input int n);
import "DPI-C" function int sby_nb_num_streams(input int n);
import "DPI-C" function int sby_nb_num_events(input int n);
import "DPI-C" function int sby_agg_filter(
  input int agg_input,
  input int ctrl,
  input bit [63:0] block,
  output bit [63:0] out
);
import "DPI-C" function void sby_agg_period_add(
  input longint set_cycle,
  input longint clear_cycle
);
import "DPI-C" function int sby_agg_check(
  input int n,
  input int agg_input,
  input longint set_cycle,
  input longint clear_cycle,
  output int forwarded,
  output int missing,
  output int uncertain,
  output int errors,
  output int cuts
);
import "DPI-C" function int sby_agg_compare_events(
  input int n,
  input int agg_input,
  output int streams,
  output int events
);
import "DPI-C" function int sby_agg_stream_fate(
  input int n,
  input int s
);
import "DPI-C" function string sby_agg_message();
import "DPI-C" function void sby_rx_reset();
import "DPI-C" function void sby_rx_format(
  input int chip,
  input int format
);
import "DPI-C" function int sby_rx_block(
  input int ctrl,
  input bit [63:0] block
);
import "DPI-C" function void sby_rx_flush();
import "DPI-C" function int sby_rx_num_events(input int chip);
import "DPI-C" function int sby_rx_num_streams(input int chip);
import "DPI-C" function int sby_rx_dec_errors(input int chip);
import "DPI-C" function int sby_rx_num_seen(input int agg_input);
import "DPI-C" function int sby_rx_get_seen(
  input int agg_input,
  input int index,
  output bit [63:0] block
);
import "DPI-C" function int sby_rx_num_cuts(input int agg_input);
import "DPI-C" function int sby_rx_unfiled();
import "DPI-C" function int sby_rx_errors();
import "DPI-C" function string sby_rx_message();

class sby_tb_scoreboard;
  typedef struct {
    int tag;
    longint cycle;
    bit decoded;
  } trig_cmd_t;

  typedef struct {
    int addr;
    int id;
  } read_cmd_t;

  sby_tb_hit_gen gen;

  // TRIGGERS
  trig_cmd_t pending_triggers[$];
  sby_tb_trigger accepted[$];
  int trigger_outcome[$];  // per decoded trigger command: 1 accepted, 0 refused
  longint refusal_cycle[$];  // decision cycle of each refused trigger
  int refusal_accepted[$];  // triggers accepted before it
  int next_itagl;
  longint clear_cycles[$];

  // REGISTERS
  int shadow[int];
  int format_history[$];
  int lanes_history[$];
  longint value_from[int][$];  // per configuration register, first cycle each value holds
  int value_held[int][$];
  read_cmd_t pending_reads[$];
  int read_value[int];
  int read_sel[int];  // bits 11:0 of the read-back block, the row and bin of a HIST_DATA read
  int read_expected[int];  // -1 where the value is not predicted
  longint read_cmd_cycle[int];  // cycle of the read's last symbol
  longint read_taken_cycle[int];  // cycle its read-back block was taken
  int next_read_id;
  int dropped_reads;
  int dropped_addrs[$];  // address of every read known to be dropped, in order
  int allowed_read_drops;
  int predicted_cmd_errors;

  // TOT HISTOGRAM
  int hist_parsed;  // decoded regions already offered to the C histogram
  int hist_sel_seen[$];  // bits 11:0 of each HIST_DATA read-back block, in dealt order
  int hist_data_seen[$];

  // DATA BLOCKS
  bit [63:0] blocks[$];
  sby_tb_format_t block_format[$];
  longint block_cycle[$];
  sby_tb_format_t dec_format;

  // RESULTS OF THE LAST CHECKED EPOCH
  int stream_first[$];
  int stream_events[$];
  int stream_blocks[$];
  int stream_bits[$];
  longint event_done[$];  // cycle its stream's last block was taken, so the event had retired
  bit event_truncated[$];
  int event_regions[$];
  longint hits_checked;
  longint events_checked;
  longint streams_checked;
  longint blocks_checked;
  longint truncated_events;

  // SELF-TRIGGERED MODE
  typedef struct {
    longint pulse;  // cycle of the pulse on i_hit_or
    longint strobe;  // P + D, o_mat_trig if accepted, decided in the cycle before
    int tag;
    int ts;
    int outcome;  // -1 not yet decided, 1 accepted, 0 refused
    int index;  // accepted-trigger number
    int model_index;  // the C predictor's number for it
  } st_candidate_t;

  st_candidate_t st_candidates[$];
  int st_next;  // first candidate not yet decided
  int st_accepted_count;
  int st_refused_count;
  int cmd_refused_count;  // trigger commands refused by the mode or by a due self-trigger
  int st_found_count;  // events found again by tag and timestamp
  int st_output_refusals;  // candidates that no event carries, -1 where not every event has a timestamp
  sby_tb_region_t st_refused_regions[$];  // injected hits of the refused cycles
  int st_refused_owner[$];  // candidate of each of those regions
  bit last_slot_self;  // the strobe of the last slot was a self-trigger
  longint st_write_cycles[$];  // first cycle of every SELF_TRIG, SELF_TRIG_DELAY or SELF_TRIG_DEAD write

  // Reference predictor state, from the cycle rules of the mode
  bit [MATRIX_CCOLS-1:0] st_port;
  longint st_dead_until;  // last pulse cycle that the dead time blocks
  longint st_pending_pulse[$];
  longint st_pending_decision[$];
  int st_tag;
  bit st_model_started;
  int st_model_base;  // first C candidate of the epoch

  // Timestamp counter model: from cycle ts_from[i] it counts on from ts_value[i]
  longint epoch_start;
  longint ts_from[$];
  int ts_value[$];

  // Per accepted trigger
  int event_ts[$];
  longint event_pulse[$];  // pulse cycle, or the crossing a command trigger selects
  bit event_self[$];
  longint event_lane[int];  // cycle of the block that holds the event's last region
  int lane_parsed;  // decoded regions already given a block cycle
  longint pulse_to_lane_max;  // over every epoch
  string pulse_to_lane_where;

  // AGGREGATION INPUT
  bit agg_receiver;  // every dealt block goes to the C receiver, which splits it by chip
  bit agg_used[AGG_INPUTS];  // neighbor model n feeds input n
  int agg_drop_log[$];  // reason of every dropped neighbor block checked, kept for the cover

  // TRUNCATED EVENTS IN CHECK ORDER, KEPT ACROSS EPOCHS FOR THE COVER
  sby_tb_trigger checked_truncated[$];
  bit checked_after_tag[$];

  function new();
    gen = new();
    pulse_to_lane_max = -1;
    reset_epoch();
  endfunction

  // EPOCH STATE
  function void reset_epoch();
    pending_triggers.delete();
    accepted.delete();
    trigger_outcome.delete();
    refusal_cycle.delete();
    refusal_accepted.delete();
    clear_cycles.delete();
    next_itagl = 0;
    pending_reads.delete();
    blocks.delete();
    block_format.delete();
    block_cycle.delete();
    shadow.delete();
    shadow[ADDR_FORMAT] = 'h0002;
    shadow[ADDR_LANES] = 0;
    shadow[ADDR_EVENTS_PER_STREAM] = 16;
    shadow[ADDR_HIT_LIMIT] = 0;
    shadow[ADDR_COL_TIMEOUT] = 32;
    shadow[ADDR_EOC_WATERMARK] = 192;
    shadow[ADDR_SERVICE_PERIOD] = 8;
    shadow[ADDR_POWER] = 1;
    shadow[ADDR_LINK_TEST] = 0;
    shadow[ADDR_LINK_WORD] = 0;
    shadow[ADDR_HIST_CTRL] = 0;
    shadow[ADDR_HIST_FIRST] = 0;
    shadow[ADDR_SELF_TRIG] = 'hFF00;
    shadow[ADDR_SELF_TRIG_DELAY] = 128;
    shadow[ADDR_SELF_TRIG_DEAD] = 16;
    shadow[ADDR_AGG_CTRL] = 0;
    value_from.delete();
    value_held.delete();
    foreach (shadow[addr]) begin
      value_from[addr] = '{-1};
      value_held[addr] = '{shadow[addr]};
    end
    format_history = '{'h0002};
    lanes_history = '{0};
    hist_model_on = 0;
    hist_parsed = 0;
    hist_sel_seen.delete();
    hist_data_seen.delete();
    sby_hist_reset();
    if (agg_receiver) sby_rx_reset();
    else sby_dec_reset();
    set_format(RESET_FORMAT);
    st_reset();
  endfunction

  function void st_reset();
    st_candidates.delete();
    st_next = 0;
    st_accepted_count = 0;
    st_refused_count = 0;
    cmd_refused_count = 0;
    st_found_count = 0;
    st_output_refusals = -1;
    st_refused_regions.delete();
    st_refused_owner.delete();
    st_write_cycles.delete();
    st_port = '0;
    st_dead_until = -1_000_000;
    st_pending_pulse.delete();
    st_pending_decision.delete();
    st_tag = 0;
    epoch_start = cycle;
    ts_from = '{cycle};
    ts_value = '{0};
    event_ts.delete();
    event_pulse.delete();
    event_self.delete();
    event_lane.delete();
    lane_parsed = 0;
    st_model_base = st_model_started ? sby_st_num_candidates() : 0;
  endfunction

  function void set_format(sby_tb_format_t fmt);
    dec_format = fmt;
    sby_dec_format_ts(int'(fmt.tree), int'(fmt.tot_en), int'(fmt.chipid_en), int'(fmt.ts_en));
    if (agg_receiver) sby_rx_format(0, int'(fmt));
  endfunction

  // FORMAT holds TIMESTAMP in bit 5, the marker in bit 7
  static function int format_register(sby_tb_format_t fmt);
    return int'(fmt[4:0]) | (fmt.ts_en ? FORMAT_TIMESTAMP : 0);
  endfunction

  // COMMANDS, AS PREDICTED BY THE DRIVER'S DECODER MODEL
  function void on_trigger_cmd(int tag, longint now, bit decoded);
    trig_cmd_t entry;
    entry.tag = tag;
    entry.cycle = now;
    entry.decoded = decoded;
    pending_triggers.push_back(entry);
  endfunction

  // Numeric registers compare the whole written word with their range, and
  // only FORMAT, POWER, LINK_TEST and HIST_CTRL ignore the bits above their
  // fields. INJECT and CLEAR read as 0.
  static function int clamp(int addr, int data);
    int word = data & 'hFFFF;
    case (addr)
      ADDR_FORMAT: return word & 'h3F;
      ADDR_LANES: return (word > 2) ? 2 : word;
      ADDR_EVENTS_PER_STREAM: return (word < 1) ? 1 : (word > 16) ? 16 : word;
      ADDR_HIT_LIMIT: return word;
      ADDR_COL_TIMEOUT: return (word < 4) ? 4 : (word > 255) ? 255 : word;
      ADDR_EOC_WATERMARK: return (word > 512) ? 512 : word;
      ADDR_SERVICE_PERIOD: return (word < 1) ? 1 : (word > 255) ? 255 : word;
      ADDR_POWER: return word & 1;
      ADDR_LINK_TEST: return word & 'h7;
      ADDR_LINK_WORD: return word;
      ADDR_HIST_CTRL: return word & HIST_ENABLE;
      ADDR_HIST_FIRST: return (word > HIST_FIRST_LIMIT) ? HIST_FIRST_LIMIT : word;
      ADDR_SELF_TRIG: return word & ('hFF00 | SELF_TRIG_ENABLE);
      ADDR_SELF_TRIG_DELAY:
      return (word < ST_DELAY_MIN) ? ST_DELAY_MIN : (word > ST_DELAY_MAX) ? ST_DELAY_MAX : word;
      ADDR_SELF_TRIG_DEAD:
      return (word < ST_DEAD_MIN) ? ST_DEAD_MIN : (word > ST_DEAD_MAX) ? ST_DEAD_MAX : word;
      ADDR_AGG_CTRL: return word & 'h7;
      default: return 0;
    endcase
  endfunction

  // The C histogram takes the window, CLEAR and HIST_REGIONS writes when the
  // driver decodes them, which is exact on an idle chip.
  function void on_write_cmd(int addr, int data);
    if (addr == ADDR_HIST_FIRST) void'(sby_hist_set_first(data & 'hFFFF));
    if (addr == ADDR_HIST_CTRL && (data & HIST_CLEAR) != 0) sby_hist_clear();
    if (addr == ADDR_HIST_REGIONS) sby_hist_write_regions();
    if (addr == ADDR_TIMESTAMP) begin
      ts_from.push_back(cycle + 2);
      ts_value.push_back(data & 'hFFFF);
    end
    if (addr inside {ADDR_SELF_TRIG, ADDR_SELF_TRIG_DELAY, ADDR_SELF_TRIG_DEAD})
      st_write_cycles.push_back(cycle + 2);
    if (addr inside {ADDR_SELF_TRIG, ADDR_SELF_TRIG_DELAY, ADDR_SELF_TRIG_DEAD} &&
        sby_st_stored(addr, data & 'hFFFF) != clamp(addr, data))
      tb_fail($sformatf("C model stores 0x%04h for a write of 0x%04h to 0x%02h, the testbench 0x%04h",
                        sby_st_stored(addr, data & 'hFFFF), data & 'hFFFF, addr, clamp(addr, data)));
    if (!shadow.exists(addr)) return;
    shadow[addr] = clamp(addr, data);
    value_from[addr].push_back(cycle + 2);
    value_held[addr].push_back(shadow[addr]);
    if (addr == ADDR_FORMAT) format_history.push_back(shadow[addr]);
    if (addr == ADDR_LANES) lanes_history.push_back(shadow[addr]);
    link.on_write(addr, data, cycle + 2, shadow[ADDR_LANES]);
  endfunction

  // Configuration registers, unmapped addresses and the ID code; counters
  // and status are checked by the tests that drive them
  function int expected_read(int addr);
    if (shadow.exists(addr)) return shadow[addr];
    if (addr == ADDR_CHIP_ID_CODE) return 'h5B01;
    if (addr == ADDR_TIMESTAMP) return ts_of(cycle + 1);
    if (addr >= ADDR_TRIG_ACCEPTED && addr <= ADDR_CHIP_STATUS) return -1;
    if (addr inside {ADDR_HIST_ADDR, ADDR_HIST_DATA, ADDR_HIST_STATUS, ADDR_HIST_REGIONS})
      return -1;
    if (addr >= ADDR_AGG_FORWARDED && addr < ADDR_AGG_ERRORS + AGG_INPUTS &&
        (addr & 3) < AGG_INPUTS)
      return -1;
    return 0;
  endfunction

  function int on_read_cmd(int addr);
    read_cmd_t entry;
    entry.addr = addr;
    entry.id = next_read_id++;
    read_cmd_cycle[entry.id] = cycle;
    read_expected[entry.id] = expected_read(addr);
    pending_reads.push_back(entry);
    return entry.id;
  endfunction

  // Reads dropped by a full read-back queue leave gaps in the order. Reads of
  // HIST_DATA all look alike here, so their blocks are also kept apart with
  // the row and bin they carry.
  function void on_readback(int addr, int data, longint now = -1, int hist_sel = 0);
    read_cmd_t entry;
    if (addr == ADDR_HIST_DATA) begin
      hist_sel_seen.push_back(hist_sel);
      hist_data_seen.push_back(data);
    end
    while (pending_reads.size() > 0 && pending_reads[0].addr != addr) begin
      dropped_addrs.push_back(pending_reads[0].addr);
      void'(pending_reads.pop_front());
      dropped_reads++;
    end
    if (pending_reads.size() == 0)
      tb_fail($sformatf("read-back block for address 0x%02h that no read asked for", addr));
    entry = pending_reads.pop_front();
    if (read_expected[entry.id] >= 0 && data != read_expected[entry.id])
      tb_fail($sformatf(
              "read-back of 0x%02h gives 0x%04h, the register holds 0x%04h",
              addr,
              data,
              read_expected[entry.id]
              ));
    read_value[entry.id] = data;
    read_sel[entry.id] = hist_sel;
    read_taken_cycle[entry.id] = now;
  endfunction

  // A format marker carries values that were written to FORMAT and LANES
  function bit format_was_written(sby_tb_format_t fmt);
    bit format_found = 0;
    bit lanes_found = 0;
    foreach (format_history[i]) if (format_history[i] == format_register(fmt)) format_found = 1;
    foreach (lanes_history[i]) if (lanes_history[i] == int'(fmt.lane_code)) lanes_found = 1;
    return format_found && lanes_found;
  endfunction

  // Values a snapshot taken between two cycles can see, one cycle of slack
  // on either side
  function void values_between(int addr, longint from, longint to, ref int values[$]);
    int count = value_from[addr].size();
    values.delete();
    for (int i = 0; i < count; i++) begin
      if (value_from[addr][i] > to + 1) continue;
      if (i + 1 < count && value_from[addr][i+1] <= from - 1) continue;
      if (!(value_held[addr][i] inside {values})) values.push_back(value_held[addr][i]);
    end
  endfunction

  function int col_timeout();
    return shadow[ADDR_COL_TIMEOUT];
  endfunction

  // REGISTER VALUES AND THE TIMESTAMP COUNTER
  function int value_at(int addr, longint when);
    int value = value_held[addr][0];
    foreach (value_from[addr][i]) if (value_from[addr][i] <= when) value = value_held[addr][i];
    return value;
  endfunction

  function int ts_of(longint when);
    longint from = ts_from[0];
    int value = ts_value[0];
    foreach (ts_from[i])
    if (ts_from[i] <= when) begin
      from  = ts_from[i];
      value = ts_value[i];
    end
    return int'((longint'(value) + when - from) & 'hFFFF);
  endfunction

  // Timestamp of a trigger decided in the given cycle
  function int decision_ts(longint decision);
    return (ts_of(decision) + 1 - value_at(ADDR_SELF_TRIG_DELAY, decision)) & 'hFFFF;
  endfunction

  function bit st_written_in(longint when);
    foreach (st_write_cycles[i]) if (st_write_cycles[i] == when) return 1;
    return 0;
  endfunction

  static function bit [MATRIX_CCOLS-1:0] group_columns(int groups);
    bit [MATRIX_CCOLS-1:0] columns = '0;
    for (int g = 0; g < COLUMN_GROUPS; g++)
    if (groups[g]) columns[g*GROUP_CCOLS+:GROUP_CCOLS] = '1;
    return columns;
  endfunction

  // No trigger command can own a strobe when none was decided in the cycle
  // before, or when ENABLE refused the one decided there
  function bit strobe_is_self(longint now);
    if ((value_at(ADDR_SELF_TRIG, now - 1) & SELF_TRIG_ENABLE) != 0) return 1;
    foreach (pending_triggers[i])
    if (pending_triggers[i].cycle == now - 2 && pending_triggers[i].decoded) return 0;
    return 1;
  endfunction

  // Columns whose pulses a candidate of the given cycle sees
  function bit [MATRIX_CCOLS-1:0] enabled_columns(longint when);
    return group_columns(value_at(ADDR_SELF_TRIG, when) >> SELF_TRIG_GROUPS_LSB);
  endfunction

  // SELF-TRIGGER PREDICTION, ONE CALL PER CYCLE
  // Candidates come from the C predictor. The scoreboard keeps the same cycle
  // rules as a second implementation and fails where the two disagree: the
  // port register holds the pulses of the cycle before, a candidate needs an
  // unmasked pulse, ENABLE and no dead time, and a clearing write drops the
  // candidate of its cycle and everything not yet due.
  function void st_cycle(longint now, bit [MATRIX_CCOLS-1:0] pulses, bit in_reset);
    int control;
    int delay;
    bit written;
    bit ts_load = 0;
    int ts_load_value = 0;
    int due;
    bit rules_due = 0;
    st_candidate_t by_rules;
    st_candidate_t candidate;
    longint strobe;
    if (!st_model_started) begin
      sby_st_init();
      st_model_started = 1;
    end
    control = value_at(ADDR_SELF_TRIG, now);
    delay = value_at(ADDR_SELF_TRIG_DELAY, now);
    written = !in_reset && st_written_in(now);
    for (int i = 1; i < ts_from.size(); i++)
    if (ts_from[i] == now) begin
      ts_load = 1;
      ts_load_value = ts_value[i];
    end
    due = sby_st_step(now, in_reset ? 0 : 1, longint'(pulses), control & SELF_TRIG_ENABLE,
                      (control >> SELF_TRIG_GROUPS_LSB) & 'hFF, delay,
                      value_at(ADDR_SELF_TRIG_DEAD, now), int'(written), int'(ts_load),
                      ts_load_value);
    if (in_reset) begin
      st_port = '0;
      if (due >= 0) tb_fail($sformatf("C predictor gives a self-trigger due in reset cycle %0d", now));
      return;
    end

    // Due flop of this cycle
    while (st_pending_decision.size() > 0 && st_pending_decision[0] <= now) begin
      if (st_pending_decision[0] != now)
        tb_fail($sformatf("predictor: candidate of cycle %0d passed its due cycle %0d",
                          st_pending_pulse[0], st_pending_decision[0]));
      by_rules.pulse = st_pending_pulse.pop_front();
      by_rules.strobe = st_pending_decision.pop_front() + 1;
      by_rules.tag = st_tag;
      by_rules.ts = decision_ts(now);
      rules_due = 1;
      st_tag = (st_tag + 1) % 256;
    end

    // Candidate from the port register
    if ((st_port & enabled_columns(now)) != 0 && (control & SELF_TRIG_ENABLE) != 0 &&
        now - 1 > st_dead_until && !written) begin
      st_pending_pulse.push_back(now - 1);
      st_pending_decision.push_back(now - 1 + longint'(delay) - 1);
      st_dead_until = now - 1 + longint'(value_at(ADDR_SELF_TRIG_DEAD, now));
    end

    if (written) begin
      st_pending_pulse.delete();
      st_pending_decision.delete();
      st_dead_until = -1_000_000;
      st_port = '0;
    end else begin
      st_port = pulses;
    end

    if (due >= 0) begin
      if (sby_st_get_candidate(due, candidate.pulse, strobe, candidate.tag, candidate.ts) != 1)
        tb_fail($sformatf("C predictor's candidate %0d, due in cycle %0d, is not in its due state",
                          due, now));
      candidate.strobe = strobe;
      candidate.model_index = due;
      candidate.outcome = -1;
      candidate.index = -1;
      if (strobe != now + 1)
        tb_fail($sformatf("C predictor's candidate of cycle %0d is due in cycle %0d, strobe in %0d",
                          candidate.pulse, now, strobe));
      if (!rules_due || by_rules.pulse != candidate.pulse || by_rules.tag != candidate.tag ||
          by_rules.ts != candidate.ts)
        tb_fail($sformatf(
                "cycle %0d: C predictor has the self-trigger of cycle %0d (tag 0x%02h, ts 0x%04h) due, the testbench rules %s",
                now,
                candidate.pulse,
                candidate.tag,
                candidate.ts,
                rules_due ? $sformatf(
                    "the one of cycle %0d (tag 0x%02h, ts 0x%04h)",
                    by_rules.pulse,
                    by_rules.tag,
                    by_rules.ts
                ) : "none"
                ));
      st_candidates.push_back(candidate);
    end else if (rules_due) begin
      tb_fail($sformatf(
              "cycle %0d: the testbench rules have the self-trigger of cycle %0d due, the C predictor none",
              now,
              by_rules.pulse
              ));
    end
  endfunction

  // The C predictor's candidates of the epoch end in the same state as the
  // scoreboard's, and it saw no call out of order
  function void st_model_compare();
    longint pulse;
    longint strobe;
    int tag;
    int ts;
    int state;
    int due = 0;
    if (!st_model_started) return;
    if (sby_st_errors() != 0)
      tb_fail($sformatf("C predictor reports %0d calls out of order or out of range",
                        sby_st_errors()));
    for (int i = st_model_base; i < sby_st_num_candidates(); i++) begin
      state = sby_st_get_candidate(i, pulse, strobe, tag, ts);
      if (state == 0)
        tb_fail($sformatf("self-trigger of cycle %0d still pending at the end", pulse));
      if (state == 1) due++;
    end
    if (due != st_candidates.size())
      tb_fail($sformatf("C predictor has %0d self-triggers due in the epoch, the scoreboard %0d",
                        due, st_candidates.size()));
  endfunction

  // TRIGGER STROBES, CHECKED EVERY CYCLE
  // In self-triggered mode the matrix passes the hits of cycle T - L, which
  // any strobe in T marks.
  function sby_tb_trigger trigger_slot(longint now, bit strobe, int itagl,
                                       sby_tb_hit_set latency_hits = null);
    trig_cmd_t command;
    sby_tb_trigger trig;
    sby_tb_hit_set hits;
    sby_tb_region_t refused[$];
    bit has_command = 0;
    bit has_due = 0;
    bit mode_on;
    int due;
    last_slot_self = 0;
    while (pending_triggers.size() > 0 && pending_triggers[0].cycle < now - 2)
    void'(pending_triggers.pop_front());
    if (pending_triggers.size() > 0 && pending_triggers[0].cycle == now - 2) begin
      command = pending_triggers.pop_front();
      has_command = 1;
      if (!command.decoded && strobe)
        tb_fail($sformatf("o_mat_trig in cycle %0d for a trigger the decoder must ignore", now));
      has_command = command.decoded;
    end
    if (st_next < st_candidates.size() && st_candidates[st_next].strobe < now)
      tb_fail($sformatf("self-trigger of cycle %0d was never decided",
                        st_candidates[st_next].pulse));
    has_due = st_next < st_candidates.size() && st_candidates[st_next].strobe == now;

    // A trigger command meets the mode or a due self-trigger
    mode_on = (value_at(ADDR_SELF_TRIG, now - 1) & SELF_TRIG_ENABLE) != 0;
    if (has_command && (has_due || mode_on)) begin
      trigger_outcome.push_back(0);
      cmd_refused_count++;
      has_command = 0;
    end

    if (has_due) begin
      due = st_next++;
      if (!strobe) begin
        st_candidates[due].outcome = 0;
        st_refused_count++;
        refusal_cycle.push_back(now - 1);
        refusal_accepted.push_back(accepted.size());
        if (latency_hits != null) latency_hits.to_regions(refused);
        foreach (refused[i]) begin
          st_refused_regions.push_back(refused[i]);
          st_refused_owner.push_back(due);
        end
        return null;
      end
      if (itagl != next_itagl)
        tb_fail($sformatf("self-trigger accepted with ITAGL %0d, expected %0d", itagl, next_itagl));
      next_itagl = (next_itagl + 1) % NUM_ITAGL;
      trig = new(accepted.size(), st_candidates[due].tag, itagl, now - 2, now);
      hits = (latency_hits != null) ? latency_hits : gen.next_hits();
      hits.to_regions(trig.regions);
      trig.num_hits = hits.num_hits();
      trig.count_regions();
      st_candidates[due].outcome = 1;
      st_candidates[due].index = accepted.size();
      st_accepted_count++;
      if (st_candidates[due].ts != decision_ts(now - 1))
        tb_fail($sformatf("predictor gives timestamp 0x%04h to the self-trigger of cycle %0d, the counter model 0x%04h",
                          st_candidates[due].ts, st_candidates[due].pulse, decision_ts(now - 1)));
      event_ts.push_back(st_candidates[due].ts);
      event_pulse.push_back(st_candidates[due].pulse);
      event_self.push_back(1);
      accepted.push_back(trig);
      last_slot_self = 1;
      return trig;
    end

    if (!has_command) begin
      if (strobe) tb_fail($sformatf("o_mat_trig in cycle %0d with no trigger to strobe", now));
      return null;
    end
    trigger_outcome.push_back(strobe ? 1 : 0);
    if (!strobe) begin
      refusal_cycle.push_back(command.cycle + 1);
      refusal_accepted.push_back(accepted.size());
      return null;
    end
    if (itagl != next_itagl)
      tb_fail($sformatf("trigger accepted with ITAGL %0d, expected %0d", itagl, next_itagl));
    next_itagl = (next_itagl + 1) % NUM_ITAGL;
    trig = new(accepted.size(), command.tag, itagl, command.cycle, now);
    hits = (latency_hits != null) ? latency_hits : gen.next_hits();
    hits.to_regions(trig.regions);
    trig.num_hits = hits.num_hits();
    trig.count_regions();
    if (st_model_started &&
        sby_st_event_ts(now - 1, value_at(ADDR_SELF_TRIG_DELAY, now - 1)) != decision_ts(now - 1))
      tb_fail($sformatf("C model gives timestamp 0x%04h to the trigger decided in cycle %0d, the counter model 0x%04h",
                        sby_st_event_ts(now - 1, value_at(ADDR_SELF_TRIG_DELAY, now - 1)), now - 1,
                        decision_ts(now - 1)));
    event_ts.push_back(decision_ts(now - 1));
    event_pulse.push_back(now - longint'(value_at(ADDR_SELF_TRIG_DELAY, now - 1)));
    event_self.push_back(0);
    accepted.push_back(trig);
    return trig;
  endfunction

  function void on_clear(longint now);
    clear_cycles.push_back(now);
    // An event the decoder has completed had left before the clear
    for (int i = sby_dec_num_events(); i < accepted.size(); i++) accepted[i].cause_clear = 1;
  endfunction

  // DATA BLOCKS IN DEALT ORDER
  // With neighbors the C receiver has already decoded the block and gives its code.
  function void data_block(bit [63:0] data, longint now, bit decoded = 0, int code = 0);
    blocks.push_back(data);
    block_format.push_back(dec_format);
    block_cycle.push_back(now);
    if (!decoded) code = sby_dec_block(data);
    if (code < 0)
      tb_fail($sformatf(
              "C decoder rejects data block %0d (%016h, %s): code %0d",
              blocks.size() - 1,
              data,
              fmt_str(
                  dec_format
              ),
              code
              ));
    lane_feed(now);
    hist_feed();
  endfunction

  function string trigger_kind(int ev);
    if (ev < event_self.size() && event_self[ev]) return "self";
    return "command";
  endfunction

  // The decoder parses a region once its last bit has arrived
  function void lane_feed(longint now);
    int parsed = sby_dec_num_parsed();
    int ev;
    int ccol;
    int qrow;
    int hitmap;
    bit [63:0] tot;
    for (int i = lane_parsed; i < parsed; i++) begin
      sby_dec_get_parsed(i, ev, ccol, qrow, hitmap, tot);
      event_lane[ev] = now;
    end
    lane_parsed = parsed;
  endfunction

  // TOT HISTOGRAM FEED
  // Every region the decoder parses while hist_model_on is set counts once.
  // A stream without ToT counts the injected ToT of the pixels that the
  // decoder reproduced, since the histogram counts the region's own ToT.
  function void hist_feed();
    int parsed = sby_dec_num_parsed();
    for (int i = hist_parsed; i < parsed; i++) if (hist_model_on) hist_count_parsed(i);
    hist_parsed = parsed;
  endfunction

  function void hist_count_parsed(int index);
    int ev;
    int ccol;
    int qrow;
    int hitmap;
    int reproduced = 0;
    bit [63:0] tot;
    sby_dec_get_parsed(index, ev, ccol, qrow, hitmap, tot);
    if (!dec_format.tot_en) begin
      tot = '0;
      if (ev < accepted.size())
        foreach (accepted[ev].regions[i])
        if (accepted[ev].regions[i].ccol == ccol && accepted[ev].regions[i].qrow == qrow) begin
          reproduced = hitmap & accepted[ev].regions[i].hitmap;
          tot = accepted[ev].regions[i].tot & tot_mask(reproduced);
        end
      hitmap = reproduced;
    end
    void'(sby_hist_count(ccol, qrow, hitmap, tot));
  endfunction

  // EVENT CHECK AGAINST THE INJECTED HITS
  function void get_decoded(int ev, ref sby_tb_region_t regions[$], output int tag,
                            output int truncated, output int stream, output int first);
    int num_regions;
    sby_tb_region_t region;
    sby_dec_get_event(ev, tag, truncated, num_regions, stream, first);
    regions.delete();
    for (int r = 0; r < num_regions; r++) begin
      sby_dec_get_region(ev, r, region.ccol, region.qrow, region.hitmap, region.tot);
      regions.push_back(region);
    end
  endfunction

  static function bit [63:0] tot_mask(int hitmap);
    bit [63:0] mask = '0;
    for (int i = 0; i < 16; i++) if (hitmap[i]) mask[4*i+:4] = 4'hF;
    return mask;
  endfunction

  static function string region_str(sby_tb_region_t r);
    return $sformatf("(ccol %0d qrow %0d map %04h tot %016h)", r.ccol, r.qrow, r.hitmap, r.tot);
  endfunction

  function bit same_region(sby_tb_region_t got, sby_tb_region_t want, bit tot_en);
    if (got.ccol != want.ccol || got.qrow != want.qrow || got.hitmap != want.hitmap) return 0;
    if (tot_en && ((got.tot & tot_mask(got.hitmap)) != want.tot)) return 0;
    return 1;
  endfunction

  function void check_event(int ev, int stream_index, bit first_expected, sby_tb_format_t fmt,
                            bit limit_possible);
    sby_tb_region_t got[$];
    sby_tb_trigger trig;
    int tag;
    int truncated;
    int stream;
    int first;
    int want_index;
    int key;
    int last_key;
    bit found;
    string where;
    get_decoded(ev, got, tag, truncated, stream, first);
    if (ev >= accepted.size())
      tb_fail($sformatf(
              "event %0d (tag 0x%02h) decoded but only %0d triggers were accepted",
              ev,
              tag,
              accepted.size()
              ));
    trig  = accepted[ev];
    where = $sformatf("event %0d (trigger tag 0x%02h, ITAGL %0d)", ev, trig.tag, trig.itagl);
    if (stream != stream_index)
      tb_fail($sformatf(
              "%s: decoder puts it in stream %0d, expected %0d", where, stream, stream_index));
    if ((first != 0) != first_expected) tb_fail($sformatf("%s: first-in-stream %0d", where, first));
    if (tag != trig.tag)
      tb_fail($sformatf("%s: stream carries tag 0x%02h, events out of trigger order?", where, tag));
    if (fmt.ts_en && sby_dec_get_event_ts(ev) != event_ts[ev])
      tb_fail($sformatf(
              "%s: timestamp 0x%04h, expected 0x%04h (%s trigger decided in cycle %0d)",
              where,
              sby_dec_get_event_ts(ev),
              event_ts[ev],
              trigger_kind(ev),
              trig.accept_cycle - 1
              ));
    last_key = -1;
    foreach (got[i]) begin
      key = got[i].ccol * 256 + got[i].qrow;
      if (key <= last_key)
        tb_fail($sformatf("%s: region %s out of order or repeated", where, region_str(got[i])));
      last_key = key;
      if (got[i].hitmap == 0)
        tb_fail($sformatf("%s: region %s with an empty map", where, region_str(got[i])));
    end
    if (truncated == 0) begin
      if (got.size() != trig.regions.size())
        tb_fail($sformatf(
                "%s: %0d regions decoded, %0d injected, event not truncated",
                where,
                got.size(),
                trig.regions.size()
                ));
      foreach (got[i])
      if (!same_region(got[i], trig.regions[i], fmt.tot_en))
        tb_fail($sformatf(
                "%s: region %0d is %s, injected %s",
                where,
                i,
                region_str(
                    got[i]
                ),
                region_str(
                    trig.regions[i]
                )
                ));
    end else begin
      want_index = 0;
      foreach (got[i]) begin
        while (want_index < trig.regions.size() &&
               trig.regions[want_index].ccol * 256 + trig.regions[want_index].qrow <
               got[i].ccol * 256 + got[i].qrow)
        want_index++;
        if (want_index >= trig.regions.size() || !same_region(
                got[i], trig.regions[want_index], fmt.tot_en
            ))
          tb_fail($sformatf(
                  "%s: truncated event holds %s, which was not injected", where, region_str(got[i])
                  ));
      end

      // Segments without a cause keep every region, up to a hit-limit cut
      if (!trig.cause_clear) begin
        last_key = (got.size() > 0) ? got[$].ccol * 256 + got[$].qrow : -1;
        foreach (trig.regions[i]) begin
          key = trig.regions[i].ccol * 256 + trig.regions[i].qrow;
          if (trig.cause_groups[(trig.regions[i].ccol-1)/GROUP_CCOLS]) continue;
          if (limit_possible && key > last_key) continue;
          found = 0;
          foreach (got[k]) if (got[k].ccol * 256 + got[k].qrow == key) found = 1;
          if (!found)
            tb_fail($sformatf(
                    "%s: region %s is missing and its group %0d has no cause (causes:%s)",
                    where,
                    region_str(
                        trig.regions[i]
                    ),
                    (trig.regions[i].ccol - 1) / GROUP_CCOLS,
                    trig.causes()
                    ));
        end
      end
      truncated_events++;
    end
    check_overflow_prefix(trig, got, truncated != 0, fmt.tot_en, where);

    // Causes are final here, because predict_overflow has run for the stream
    if (truncated != 0 && !trig.truncation_logged) begin
      checked_truncated.push_back(trig);
      checked_after_tag.push_back(got.size() == 0);
      trig.truncation_logged = 1;
    end
    foreach (got[i]) hits_checked += longint'(popcount16(got[i].hitmap));
    event_truncated.push_back(truncated != 0);
    event_regions.push_back(got.size());
    events_checked++;
  endfunction

  // An overflowed segment keeps a prefix of its regions in ccol and qrow
  // order, and in the exact capacity case the first EOC_GROUP_CAPACITY of them
  function void check_overflow_prefix(sby_tb_trigger trig, sby_tb_region_t got[$],
                                      bit truncated, bit tot_en, string where);
    sby_tb_region_t injected_group[$];
    sby_tb_region_t got_group[$];
    int kept;
    for (int g = 0; g < COLUMN_GROUPS; g++) begin
      if (!trig.overflow_groups[g] || trig.fault_groups[g]) continue;
      injected_group.delete();
      got_group.delete();
      foreach (trig.regions[i])
      if ((trig.regions[i].ccol - 1) / GROUP_CCOLS == g) injected_group.push_back(trig.regions[i]);
      foreach (got[i]) if ((got[i].ccol - 1) / GROUP_CCOLS == g) got_group.push_back(got[i]);
      foreach (got_group[i])
      if (i >= injected_group.size() || !same_region(got_group[i], injected_group[i], tot_en))
        tb_fail($sformatf(
                "%s: group %0d keeps %s as its region %0d, so its regions are not a prefix of the segment",
                where,
                g,
                region_str(
                    got_group[i]
                ),
                i
                ));
      if (!trig.exact_groups[g]) continue;
      kept = (injected_group.size() > EOC_GROUP_CAPACITY) ? EOC_GROUP_CAPACITY : injected_group.size();
      if (got_group.size() != kept)
        tb_fail($sformatf(
                "%s: group %0d keeps %0d of its %0d regions, the group capacity keeps %0d",
                where,
                g,
                got_group.size(),
                injected_group.size(),
                kept
                ));
      if (injected_group.size() > EOC_GROUP_CAPACITY && !truncated)
        tb_fail($sformatf("%s: group %0d overflowed and the event has no marker", where, g));
    end
  endfunction

  // The test holds the builder in an older event with no region in the
  // group, and the group holds nothing else when the segment starts.
  // Returns the regions the overflow must drop.
  function int expect_exact_overflow(int ev, int group);
    sby_tb_trigger trig = accepted[ev];
    trig.exact_groups[group] = 1;
    return (trig.group_regions[group] > EOC_GROUP_CAPACITY) ?
        trig.group_regions[group] - EOC_GROUP_CAPACITY : 0;
  endfunction

  // BIT-FOR-BIT COMPARISON WITH THE C ENCODER
  function string encode_compare(int first_event, int num_events, int first_block, int num_blocks,
                                 int payload_bits, int hit_limit);
    sby_tb_format_t fmt;
    sby_tb_region_t got[$];
    sby_tb_trigger trig;
    int tag;
    int truncated;
    int stream;
    int first;
    int sent_truncated;
    int model_blocks;
    bit [63:0] block;
    fmt = block_format[first_block];
    sby_enc_stream_begin_ts(int'(fmt.tree), int'(fmt.tot_en), int'(fmt.chipid_en),
                            int'(fmt.chip_id), hit_limit, int'(fmt.ts_en));
    for (int ev = first_event; ev < first_event + num_events; ev++) begin
      trig = accepted[ev];
      get_decoded(ev, got, tag, truncated, stream, first);
      sby_enc_event_begin_ts(trig.tag, event_ts[ev]);
      if (truncated != 0 && trig.external_cause()) begin
        foreach (got[i]) sby_enc_region(got[i].ccol, got[i].qrow, got[i].hitmap, got[i].tot);
        void'(sby_enc_event_end(1));
      end else begin
        foreach (trig.regions[i])
        sby_enc_region(trig.regions[i].ccol, trig.regions[i].qrow, trig.regions[i].hitmap,
                       trig.regions[i].tot);
        sent_truncated = sby_enc_event_end(0);
        if (truncated != 0 && sent_truncated == 0) begin
          void'(sby_enc_stream_end());
          return $sformatf(
              "event %0d (tag 0x%02h) carries the truncation marker with no cause (causes:%s, hit limit %0d)",
              ev,
              trig.tag,
              trig.causes(),
              hit_limit
          );
        end
        if (truncated == 0 && sent_truncated != 0) begin
          void'(sby_enc_stream_end());
          return $sformatf(
              "event %0d (tag 0x%02h) should be cut by hit limit %0d", ev, trig.tag, hit_limit
          );
        end
      end
    end
    model_blocks = sby_enc_stream_end();
    if (model_blocks != num_blocks)
      return $sformatf("%0d blocks, C encoder gives %0d", num_blocks, model_blocks);
    if (sby_enc_stream_bits() != payload_bits)
      return $sformatf(
          "%0d payload bits decoded, C encoder gives %0d", payload_bits, sby_enc_stream_bits()
      );
    for (int b = 0; b < num_blocks; b++) begin
      sby_enc_get_block(b, block);
      if (block != blocks[first_block+b])
        return $sformatf(
            "block %0d of the stream is %016h, C encoder gives %016h",
            b,
            blocks[first_block+b],
            block
        );
    end
    return "";
  endfunction

  // A column read waits for EOC_WATERMARK free slots, except for the oldest
  // trigger, and the buffer shows at most EOC_SHOWN_FREE. A group can
  // therefore overflow only with more regions than that in one segment, or
  // with a column larger than the watermark while the regions of the
  // triggers that may still be in flight exceed it. Every segment starts a
  // new row of two slots, so an odd segment is counted one slot larger.
  function void predict_overflow(int ev);
    sby_tb_trigger trig = accepted[ev];
    int watermarks[$];
    int lowest = EOC_BUFFER_SLOTS;
    int held;
    values_between(ADDR_EOC_WATERMARK, trig.accept_cycle, event_done[ev], watermarks);
    foreach (watermarks[i]) if (watermarks[i] < lowest) lowest = watermarks[i];
    for (int g = 0; g < COLUMN_GROUPS; g++) begin
      if (trig.group_regions[g] > EOC_SHOWN_FREE) begin
        trig.cause_overflow = 1;
        trig.cause_groups[g] = 1;
        trig.overflow_groups[g] = 1;
        continue;
      end
      if (trig.group_widest[g] <= lowest) continue;
      held = 0;
      for (int i = (ev >= TRIGGERS_IN_FLIGHT) ? ev - TRIGGERS_IN_FLIGHT + 1 : 0; i <= ev; i++)
      if (event_done[i] >= trig.accept_cycle)
        held += accepted[i].group_regions[g] + accepted[i].group_regions[g] % 2;
      if (held > EOC_SHOWN_FREE) begin
        trig.cause_overflow = 1;
        trig.cause_groups[g] = 1;
        trig.overflow_groups[g] = 1;
      end
    end
  endfunction

  function void check_stream(int s, int first_event, int first_block, output int num_events,
                             output int num_blocks);
    int payload_bits;
    int max_eps = 0;
    int candidates[$];
    int eps_values[$];
    int format_values[$];
    int lanes_values[$];
    bit limit_possible = 0;
    longint admitted_from;
    longint admitted_by;
    string first_reason;
    string reason;
    sby_tb_format_t fmt;
    sby_dec_get_stream(s, num_events, num_blocks, payload_bits);
    if (num_events < 1) tb_fail($sformatf("stream %0d holds no event", s));
    if (first_event + num_events > accepted.size())
      tb_fail($sformatf(
              "stream %0d ends with event %0d, only %0d triggers accepted",
              s,
              first_event + num_events - 1,
              accepted.size()
              ));
    if (first_block + num_blocks > blocks.size())
      tb_fail($sformatf(
              "stream %0d needs %0d blocks, only %0d received",
              s,
              num_blocks,
              blocks.size() - first_block
              ));
    fmt = block_format[first_block];

    // The snapshot is taken between the first trigger and the first block
    admitted_from = accepted[first_event].accept_cycle;
    admitted_by = block_cycle[first_block];
    values_between(ADDR_EVENTS_PER_STREAM, admitted_from, admitted_by, eps_values);
    foreach (eps_values[i]) if (eps_values[i] > max_eps) max_eps = eps_values[i];
    if (num_events > max_eps)
      tb_fail(
          $sformatf(
          "stream %0d holds %0d events, EVENTS_PER_STREAM is at most %0d", s, num_events, max_eps));
    values_between(ADDR_FORMAT, admitted_from, admitted_by, format_values);
    values_between(ADDR_LANES, admitted_from, admitted_by, lanes_values);
    if (!(format_register(fmt) inside {format_values}) ||
        !(int'(fmt.lane_code) inside {lanes_values}))
      tb_fail($sformatf(
              "stream %0d has the format %s, which FORMAT and LANES did not hold at its admission",
              s,
              fmt_str(
                  fmt
              )
              ));

    // Events have retired by the time their stream's last block is taken
    for (int ev = first_event; ev < first_event + num_events; ev++)
    event_done.push_back(block_cycle[first_block+num_blocks-1]);
    for (int ev = first_event; ev < first_event + num_events; ev++) predict_overflow(ev);
    values_between(ADDR_HIT_LIMIT, admitted_from, admitted_by, candidates);
    foreach (candidates[i]) if (candidates[i] != 0) limit_possible = 1;

    for (int b = 0; b < num_blocks; b++) begin
      if (blocks[first_block+b][63] != (b == 0))
        tb_fail($sformatf("stream %0d block %0d has NS=%0d", s, b, blocks[first_block+b][63]));
      if (block_format[first_block+b] != fmt)
        tb_fail($sformatf("stream %0d changes format at block %0d", s, b));
    end
    for (int ev = first_event; ev < first_event + num_events; ev++)
    check_event(ev, s, ev == first_event, fmt, limit_possible);

    first_reason = "";
    foreach (candidates[i]) begin
      reason = encode_compare(first_event, num_events, first_block, num_blocks, payload_bits,
                              candidates[i]);
      if (reason == "") begin
        first_reason = "";
        break;
      end
      if (i == 0) first_reason = reason;
    end
    if (first_reason != "")
      tb_fail($sformatf(
              "stream %0d (events %0d to %0d, %s): %s",
              s,
              first_event,
              first_event + num_events - 1,
              fmt_str(
                  fmt
              ),
              first_reason
              ));
    stream_first.push_back(first_event);
    stream_events.push_back(num_events);
    stream_blocks.push_back(num_blocks);
    stream_bits.push_back(payload_bits);
    streams_checked++;
    blocks_checked += longint'(num_blocks);
  endfunction

  // SELF-TRIGGERED CHECKS
  // The hits of a refused cycle must be absent from every event that did not
  // inject the same pixel itself.
  function void check_refused_hits();
    int num_events = (event_regions.size() < accepted.size()) ? event_regions.size() : accepted.size();
    sby_tb_region_t got[$];
    int tag;
    int truncated;
    int stream;
    int first;
    bit injected;
    for (int ev = 0; ev < num_events; ev++) begin
      get_decoded(ev, got, tag, truncated, stream, first);
      foreach (got[r])
      foreach (st_refused_regions[i]) begin
        if (got[r].ccol != st_refused_regions[i].ccol || got[r].qrow != st_refused_regions[i].qrow)
          continue;
        if ((got[r].hitmap & st_refused_regions[i].hitmap) == 0) continue;
        injected = 0;
        foreach (accepted[ev].regions[k])
        if (accepted[ev].regions[k].ccol == got[r].ccol &&
            accepted[ev].regions[k].qrow == got[r].qrow &&
            (accepted[ev].regions[k].hitmap & got[r].hitmap & st_refused_regions[i].hitmap) ==
            (got[r].hitmap & st_refused_regions[i].hitmap))
          injected = 1;
        if (!injected)
          tb_fail($sformatf(
                  "event %0d holds %s, a hit of the refused self-trigger of cycle %0d",
                  ev,
                  region_str(
                      got[r]
                  ),
                  st_candidates[st_refused_owner[i]].pulse
                  ));
      end
    end
  endfunction

  // Every candidate is decided, the accepted ones in trigger order, and the
  // C predictor saw the same candidates. An event with a timestamp in the
  // stream is found again among the C predictor's candidates by its tag and
  // timestamp, which must give the candidate whose strobe the matrix saw.
  function void check_candidates();
    int index = -1;
    int found = st_model_base - 1;
    foreach (st_candidates[c]) begin
      if (st_candidates[c].outcome < 0)
        tb_fail($sformatf(
                "self-trigger of cycle %0d (tag 0x%02h), strobe in cycle %0d, was never decided",
                st_candidates[c].pulse,
                st_candidates[c].tag,
                st_candidates[c].strobe
                ));
      if (st_candidates[c].outcome == 1) begin
        if (st_candidates[c].index <= index)
          tb_fail($sformatf("self-trigger of cycle %0d accepted out of order",
                            st_candidates[c].pulse));
        index = st_candidates[c].index;
        if (accepted[index].tag != st_candidates[c].tag)
          tb_fail($sformatf("self-trigger of cycle %0d has tag 0x%02h, predicted 0x%02h",
                            st_candidates[c].pulse, accepted[index].tag, st_candidates[c].tag));
        if (index < sby_dec_num_events() && sby_dec_get_event_ts(index) >= 0) begin
          found = sby_st_find(accepted[index].tag, sby_dec_get_event_ts(index), found + 1);
          st_found_count++;
          if (found != st_candidates[c].model_index)
            tb_fail($sformatf(
                    "event %0d (tag 0x%02h, timestamp 0x%04h) is the C predictor's candidate %0d, the strobe was for candidate %0d",
                    index,
                    accepted[index].tag,
                    sby_dec_get_event_ts(index),
                    found,
                    st_candidates[c].model_index
                    ));
        end
      end
    end
    check_output_refusals();
    st_model_compare();
  endfunction

  // Refusals from the output. Walking the decoded events in order, an event
  // takes the next due candidate with its tag and timestamp, and a candidate
  // that no event takes was refused. The walk needs a timestamp in every
  // event, and it must give exactly the candidates without a strobe.
  function void check_output_refusals();
    int candidate_of[int];  // the C predictor's number to the scoreboard's
    bit has_event[int];
    int num_events = sby_dec_num_events();
    int found = st_model_base - 1;
    int model;
    int c;
    int refused = 0;
    int tag;
    int truncated;
    int regions;
    int stream;
    int first;
    if (st_candidates.size() == 0) return;
    for (int ev = 0; ev < num_events; ev++) if (sby_dec_get_event_ts(ev) < 0) return;
    foreach (st_candidates[i]) candidate_of[st_candidates[i].model_index] = i;

    // Events of trigger commands match no candidate and are passed over
    for (int ev = 0; ev < num_events; ev++) begin
      sby_dec_get_event(ev, tag, truncated, regions, stream, first);
      model = sby_st_find(tag, sby_dec_get_event_ts(ev), found + 1);
      if (model < 0) continue;
      found = model;
      if (!candidate_of.exists(model))
        tb_fail($sformatf("event %0d (tag 0x%02h, timestamp 0x%04h) is the C predictor's candidate %0d, which the scoreboard never saw due",
                          ev, tag, sby_dec_get_event_ts(ev), model));
      c = candidate_of[model];
      has_event[c] = 1;
      if (st_candidates[c].outcome != 1)
        tb_fail($sformatf(
                "event %0d (tag 0x%02h, timestamp 0x%04h) belongs to the self-trigger of cycle %0d, which had no strobe in cycle %0d",
                ev,
                tag,
                sby_dec_get_event_ts(ev),
                st_candidates[c].pulse,
                st_candidates[c].strobe
                ));
      if (st_candidates[c].index != ev)
        tb_fail($sformatf(
                "event %0d (tag 0x%02h, timestamp 0x%04h) belongs to the self-trigger of cycle %0d, which strobed as trigger %0d",
                ev,
                tag,
                sby_dec_get_event_ts(ev),
                st_candidates[c].pulse,
                st_candidates[c].index
                ));
    end

    foreach (st_candidates[i])
    if (!has_event.exists(i)) begin
      refused++;
      if (st_candidates[i].outcome == 1)
        tb_fail($sformatf(
                "self-trigger of cycle %0d (tag 0x%02h, timestamp 0x%04h) strobed in cycle %0d and no event carries its tag and timestamp",
                st_candidates[i].pulse,
                st_candidates[i].tag,
                st_candidates[i].ts,
                st_candidates[i].strobe
                ));
    end
    if (refused != st_refused_count)
      tb_fail($sformatf("%0d self-triggers have no event, %0d had no strobe", refused,
                        st_refused_count));
    st_output_refusals = refused;
  endfunction

  // Longest time from a pulse to the last block that holds a bit of its
  // event. An empty or truncated event ends in a field after its last region,
  // so it is timed to the last block of its stream, which is later or the same.
  function void pulse_to_lane(int num_events);
    longint time_taken;
    longint last_block;
    for (int ev = 0; ev < num_events && ev < event_done.size() && ev < event_pulse.size(); ev++)
    begin
      last_block = event_done[ev];
      if (event_lane.exists(ev) && ev < event_truncated.size() && !event_truncated[ev])
        last_block = event_lane[ev];
      time_taken = last_block - event_pulse[ev];
      if (time_taken > pulse_to_lane_max) begin
        pulse_to_lane_max   = time_taken;
        pulse_to_lane_where = $sformatf(
            "event %0d (%s trigger, tag 0x%02h, pulse in cycle %0d)",
            ev,
            trigger_kind(ev),
            accepted[ev].tag,
            event_pulse[ev]
        );
      end
    end
  endfunction

  // Checks every complete stream. At the end of a test every accepted
  // trigger must have its event and every block must belong to a stream.
  function void check_epoch(bit final_check);
    int num_streams;
    int num_decoded;
    int ev = 0;
    int blk = 0;
    int num_events;
    int num_blocks;
    int in_flight;
    stream_first.delete();
    stream_events.delete();
    stream_blocks.delete();
    stream_bits.delete();
    event_done.delete();
    event_truncated.delete();
    event_regions.delete();
    if (final_check && agg_receiver) sby_rx_flush();
    else if (final_check) sby_dec_flush();
    if (!final_check && agg_receiver) agg_epoch_check();
    num_streams = sby_dec_num_streams();
    for (int s = 0; s < num_streams; s++) begin
      check_stream(s, ev, blk, num_events, num_blocks);
      ev += num_events;
      blk += num_blocks;
    end

    // A refusal needs 64 in flight: at least 64 earlier events not yet known
    // to have retired
    foreach (refusal_cycle[r]) begin
      in_flight = 0;
      for (int i = 0; i < refusal_accepted[r]; i++)
      if (i >= event_done.size() || event_done[i] >= refusal_cycle[r]) in_flight++;
      if (in_flight < TRIGGERS_IN_FLIGHT)
        tb_fail($sformatf(
                "trigger refused in cycle %0d with at most %0d in flight",
                refusal_cycle[r],
                in_flight
                ));
    end

    check_refused_hits();
    if (final_check) check_candidates();
    pulse_to_lane(ev);

    if (final_check) begin
      num_decoded = sby_dec_num_events();
      if (num_decoded != ev)
        tb_fail($sformatf("decoder completed %0d events but its streams hold %0d", num_decoded, ev
                ));
      if (ev != accepted.size())
        tb_fail($sformatf("%0d triggers accepted, %0d events received", accepted.size(), ev));
      if (blk != blocks.size())
        tb_fail($sformatf(
                "%0d data blocks received, the streams account for %0d", blocks.size(), blk));
      dropped_reads += pending_reads.size();
      pending_reads.delete();
      if (dropped_reads != allowed_read_drops)
        tb_fail($sformatf(
                "%0d register reads got no read-back block, %0d expected",
                dropped_reads,
                allowed_read_drops
                ));
    end
  endfunction

  // AGGREGATION INPUT
  // Enable periods of input n: the first cycle in which AGG_CTRL holds bit n
  // set, and the first in which it holds it clear (-1 while set)
  function void agg_periods(int n, ref longint set_cycle[$], ref longint clear_cycle[$]);
    bit on = 0;
    bit bit_n;
    set_cycle.delete();
    clear_cycle.delete();
    foreach (value_from[ADDR_AGG_CTRL][i]) begin
      bit_n = value_held[ADDR_AGG_CTRL][i][n];
      if (bit_n && !on) begin
        set_cycle.push_back(value_from[ADDR_AGG_CTRL][i]);
        clear_cycle.push_back(-1);
      end
      if (!bit_n && on) clear_cycle[clear_cycle.size()-1] = value_from[ADDR_AGG_CTRL][i];
      on = bit_n;
    end
  endfunction

  // A reset loses what the FIFOs and framers held, so an epoch that a reset
  // ends only has to show each input's blocks in their sent order, as
  // forwarded, with nothing invented.
  function void agg_epoch_check();
    longint set_cycle[$];
    longint clear_cycle[$];
    int seen_count;
    int next_seen;
    int seen_ctrl;
    int sent_ctrl;
    int kind;
    bit [63:0] seen;
    bit [63:0] sent;
    bit [63:0] forwarded;
    longint at;
    for (int n = 0; n < AGG_INPUTS; n++) begin
      if (!agg_used[n]) continue;
      agg_periods(n, set_cycle, clear_cycle);
      seen_count = sby_rx_num_seen(n);
      next_seen  = 0;
      if (set_cycle.size() > 0) begin
        for (
            int i = sby_nb_sent_index(n, set_cycle[0]);
            i < sby_nb_num_sent(n) && next_seen < seen_count;
            i++
        ) begin
          seen_ctrl = sby_rx_get_seen(n, next_seen, seen);
          while (seen_ctrl == 1 && seen[63:56] == 8'(BLOCK_CUT) && next_seen < seen_count) begin
            agg_expect_cut(n, seen);
            next_seen++;
            if (next_seen < seen_count) seen_ctrl = sby_rx_get_seen(n, next_seen, seen);
          end
          if (next_seen >= seen_count) break;
          sent_ctrl = sby_nb_get_sent(n, i, sent, at);
          kind = sby_agg_filter(n, sent_ctrl, sent, forwarded);
          if ((kind == 1 || kind == 2) && forwarded == seen && (seen_ctrl == 1) == (kind == 2))
            next_seen++;
        end
      end
      while (next_seen < seen_count && sby_rx_get_seen(n, next_seen, seen) == 1 &&
             seen[63:56] == 8'(BLOCK_CUT)) begin
        agg_expect_cut(n, seen);
        next_seen++;
      end
      if (next_seen != seen_count)
        tb_fail($sformatf(
                "input %0d: dealt block %0d of %0d before the reset (%016h) is not one that neighbor %0d sent in an enable period, in order",
                n,
                next_seen,
                seen_count,
                seen,
                n
                ));
    end
  endfunction

  function void agg_expect_cut(int n, bit [63:0] block);
    if (block != {8'(BLOCK_CUT), 54'h0, 2'(n)})
      tb_fail($sformatf("input %0d: stream cut %016h", n, block));
  endfunction
endclass

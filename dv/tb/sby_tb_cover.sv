// Cover points of the test plan, sampled at the top's ports and from the testbench transactions.
module sby_tb_cover
  import sby_tb_pkg::*;
(
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic [                 7:0]                       i_cmd,
    input logic                                              i_mat_trig,
    input logic [sby_pkg::ITAGL_W-1:0]                       i_mat_trig_itag,
    input logic                                              i_mat_clear,
    input logic [      COLUMN_GROUPS-1:0]                       i_col_probe,
    input logic [      COLUMN_GROUPS-1:0][sby_pkg::ITAGL_W-1:0] i_col_probe_itag,
    input logic [        MATRIX_CCOLS-1:0]                       i_col_read,
    input logic [      COLUMN_GROUPS-1:0][sby_pkg::ITAGL_W-1:0] i_col_read_itag,
    input logic [        MATRIX_CCOLS-1:0]                       i_col_abort,
    input logic [      COLUMN_GROUPS-1:0][sby_pkg::ITAGL_W-1:0] i_col_abort_itag,
    input logic [        MATRIX_CCOLS-1:0]                       i_col_stat_valid,
    input logic [        MATRIX_CCOLS-1:0]                       i_col_stat_hits,
    input logic [        MATRIX_CCOLS-1:0][sby_pkg::ITAGL_W-1:0] i_col_stat_itag,
    input logic [        MATRIX_CCOLS-1:0]                       i_col_beat_valid,
    input logic [        MATRIX_CCOLS-1:0][sby_pkg::ITAGL_W-1:0] i_col_beat_itag,
    input logic [        MATRIX_CCOLS-1:0][ sby_pkg::QROW_W-1:0] i_col_beat_qrow,
    input logic [        MATRIX_CCOLS-1:0]                       i_col_beat_last,
    input logic [       LANE_PORTS-1:0]                       i_lane_valid,
    input logic [       LANE_PORTS-1:0][sby_pkg::BLOCK_W-1:0] i_lane_data,
    input logic [       LANE_PORTS-1:0]                       i_lane_ctrl,
    input logic [       LANE_PORTS-1:0]                       i_lane_ready,
    input logic [       LANE_PORTS-1:0]                       i_lane_pd,
    input logic [       AGG_INPUTS-1:0]                       i_agg_valid,
    input logic [       AGG_INPUTS-1:0][sby_pkg::BLOCK_W-1:0] i_agg_data,
    input logic [       AGG_INPUTS-1:0]                       i_agg_ctrl
);

  localparam longint NOMINAL_LATENCY = 2;
  localparam longint BUSY_WINDOW = 32;  // cycles of bus or lane activity that make a reset or clear mid-traffic
  localparam int BACKLOG_MIN = 4;  // accepted triggers whose events have not been decoded
  localparam longint FASTEST_TRIGGER_SPACING = 3;
  localparam int STALL_CYCLES = 4;  // ready low this long with a block held means a skipped slot
  localparam int COUNTER_SATURATED = 'hFFFF;
  localparam int MAX_EVENTS = 16;

  typedef enum int {
    SYMBOL_UNLOCKED_SYNC,
    SYMBOL_UNLOCKED_OTHER,
    SYMBOL_IDLE,
    SYMBOL_SYNC,
    SYMBOL_TRIGGER,
    SYMBOL_READ,
    SYMBOL_WRITE,
    SYMBOL_CLEAR,
    SYMBOL_DATA
  } symbol_e;

  typedef enum int {
    ERROR_INVALID_HEADER,
    ERROR_DATA_HEADER,
    ERROR_CUT_BY_HEADER,
    ERROR_CUT_BY_SYNC,
    ERROR_INVALID_IN_COMMAND
  } command_error_e;

  typedef enum int {
    CLAMP_FORMAT_EXTRA_BITS,
    CLAMP_LANES_THREE,
    CLAMP_EPS_LOW,
    CLAMP_EPS_HIGH,
    CLAMP_EPS_UPPER_BITS,
    CLAMP_TIMEOUT_LOW,
    CLAMP_WATERMARK_HIGH,
    CLAMP_SERVICE_LOW,
    CLAMP_POWER_EXTRA_BITS,
    CLAMP_HIST_CTRL_EXTRA_BITS,
    CLAMP_HIST_FIRST_HIGH,
    CLAMP_HIST_ADDR_HIGH,
    CLAMP_ST_DELAY_LOW,
    CLAMP_ST_DELAY_HIGH,
    CLAMP_ST_DEAD_LOW,
    CLAMP_ST_DEAD_HIGH,
    CLAMP_NONE
  } clamp_e;

  typedef enum int {
    ANSWER_NOMINAL,
    ANSWER_LATE,
    ANSWER_WRONG_ITAG,
    ANSWER_UNEXPECTED
  } answer_e;

  typedef enum int {
    BEAT_FIRST_NOMINAL,
    BEAT_FIRST_LATE,
    BEAT_NEXT,
    BEAT_AFTER_GAP,
    BEAT_OTHER_COLUMN,
    BEAT_WRONG_ITAG,
    BEAT_QROW_NOT_ASCENDING,
    BEAT_AFTER_ABORT
  } beat_e;

  typedef enum int {
    BLOCK_DATA_FIRST,
    BLOCK_DATA_LATER,
    BLOCK_IDLE,
    BLOCK_READBACK,
    BLOCK_MARKER
  } block_e;

  typedef enum int {
    CAUSE_OVERFLOW,
    CAUSE_TIMEOUT,
    CAUSE_COLUMN_ERROR,
    CAUSE_HIT_LIMIT,
    CAUSE_CLEAR
  } cause_e;

  // COMMANDS
  covergroup command_symbols_cg with function sample (symbol_e symbol, int nibble);
    symbol: coverpoint symbol {
      bins unlocked_sync = {SYMBOL_UNLOCKED_SYNC};
      bins unlocked_other = {SYMBOL_UNLOCKED_OTHER};
      bins idle = {SYMBOL_IDLE};
      bins sync = {SYMBOL_SYNC};
      bins trigger = {SYMBOL_TRIGGER};
      bins read = {SYMBOL_READ};
      bins write = {SYMBOL_WRITE};
      bins clear = {SYMBOL_CLEAR};
      bins data = {SYMBOL_DATA};
    }
    nibble: coverpoint nibble {bins value[] = {[0 : 15]};}
  endgroup

  covergroup command_errors_cg with function sample (command_error_e kind, symbol_e cut);
    kind: coverpoint kind {
      bins invalid_header = {ERROR_INVALID_HEADER};
      bins data_header = {ERROR_DATA_HEADER};
      bins cut_by_header = {ERROR_CUT_BY_HEADER};
      bins cut_by_sync = {ERROR_CUT_BY_SYNC};
      bins invalid_in_command = {ERROR_INVALID_IN_COMMAND};
    }
    cut_command: coverpoint cut {
      bins trigger = {SYMBOL_TRIGGER}; bins read = {SYMBOL_READ}; bins write = {SYMBOL_WRITE};
    }
  endgroup

  // TRIGGERS AND IN FLIGHT
  covergroup triggers_cg with function sample (bit accepted, int itagl, bit fastest);
    decision: coverpoint accepted {bins refused = {0}; bins accepted = {1};}
    itagl: coverpoint itagl iff (accepted) {
      bins first = {0}; bins lap_end = {63}; bins lap_start = {64}; bins wrap = {127};
    }
    fastest_rate: coverpoint fastest iff (accepted) {bins three_cycles = {1};}
  endgroup

  covergroup in_flight_cg with function sample (int count);
    count: coverpoint count {bins none = {0}; bins some = {[1 : 63]}; bins full = {64};}
  endgroup

  // REGISTERS
  covergroup register_access_cg with function sample (bit write, int address);
    read: coverpoint address iff (!write) {
      bins format = {ADDR_FORMAT};
      bins lanes = {ADDR_LANES};
      bins events_per_stream = {ADDR_EVENTS_PER_STREAM};
      bins hit_limit = {ADDR_HIT_LIMIT};
      bins col_timeout = {ADDR_COL_TIMEOUT};
      bins eoc_watermark = {ADDR_EOC_WATERMARK};
      bins service_period = {ADDR_SERVICE_PERIOD};
      bins power = {ADDR_POWER};
      bins link_test = {ADDR_LINK_TEST};
      bins link_word = {ADDR_LINK_WORD};
      bins hist_ctrl = {sby_pkg::REG_HIST_CTRL};
      bins hist_first = {sby_pkg::REG_HIST_FIRST};
      bins hist_addr = {sby_pkg::REG_HIST_ADDR};
      bins hist_data = {sby_pkg::REG_HIST_DATA};
      bins trig_accepted = {ADDR_TRIG_ACCEPTED};
      bins trig_refused = {ADDR_TRIG_REFUSED};
      bins eoc_overflow = {ADDR_EOC_OVERFLOW};
      bins col_timeouts = {ADDR_COL_TIMEOUTS};
      bins col_errors = {ADDR_COL_ERRORS};
      bins hit_limit_trunc = {ADDR_HIT_LIMIT_TRUNC};
      bins cmd_errors = {ADDR_CMD_ERRORS};
      bins seu_corrected = {ADDR_SEU_CORRECTED};
      bins readback_dropped = {ADDR_READBACK_DROPPED};
      bins in_flight = {ADDR_IN_FLIGHT};
      bins chip_status = {ADDR_CHIP_STATUS};
      bins hist_status = {sby_pkg::REG_HIST_STATUS};
      bins hist_regions = {sby_pkg::REG_HIST_REGIONS};
      bins chip_id_code = {ADDR_CHIP_ID_CODE};
      bins self_trig = {sby_pkg::REG_SELF_TRIG};
      bins self_trig_delay = {sby_pkg::REG_SELF_TRIG_DELAY};
      bins self_trig_dead = {sby_pkg::REG_SELF_TRIG_DEAD};
      bins timestamp = {sby_pkg::REG_TIMESTAMP};
      bins agg_counters = {[sby_pkg::REG_AGG_FORWARDED : sby_pkg::REG_AGG_FORWARDED + 2],
                           [sby_pkg::REG_AGG_DROPPED : sby_pkg::REG_AGG_DROPPED + 2],
                           [sby_pkg::REG_AGG_ERRORS : sby_pkg::REG_AGG_ERRORS + 2]};
      bins unmapped = {'h0A, 'h0F, 'h1B, 'h1E, ['h25 : 'h27], 'h2B, 'h2F, ['h33 : 'hFF]};
    }
    written: coverpoint address iff (write) {
      bins format = {ADDR_FORMAT};
      bins lanes = {ADDR_LANES};
      bins events_per_stream = {ADDR_EVENTS_PER_STREAM};
      bins hit_limit = {ADDR_HIT_LIMIT};
      bins col_timeout = {ADDR_COL_TIMEOUT};
      bins eoc_watermark = {ADDR_EOC_WATERMARK};
      bins service_period = {ADDR_SERVICE_PERIOD};
      bins power = {ADDR_POWER};
      bins link_test = {ADDR_LINK_TEST};
      bins link_word = {ADDR_LINK_WORD};
      bins hist_ctrl = {sby_pkg::REG_HIST_CTRL};
      bins hist_first = {sby_pkg::REG_HIST_FIRST};
      bins hist_addr = {sby_pkg::REG_HIST_ADDR};
      bins trig_accepted = {ADDR_TRIG_ACCEPTED};
      bins trig_refused = {ADDR_TRIG_REFUSED};
      bins eoc_overflow = {ADDR_EOC_OVERFLOW};
      bins col_timeouts = {ADDR_COL_TIMEOUTS};
      bins col_errors = {ADDR_COL_ERRORS};
      bins hit_limit_trunc = {ADDR_HIT_LIMIT_TRUNC};
      bins cmd_errors = {ADDR_CMD_ERRORS};
      bins seu_corrected = {ADDR_SEU_CORRECTED};
      bins readback_dropped = {ADDR_READBACK_DROPPED};
      bins hist_regions = {sby_pkg::REG_HIST_REGIONS};
      bins read_only = {ADDR_IN_FLIGHT, ADDR_CHIP_STATUS, ADDR_CHIP_ID_CODE};
      bins hist_read_only = {sby_pkg::REG_HIST_DATA, sby_pkg::REG_HIST_STATUS};
      bins self_trig = {sby_pkg::REG_SELF_TRIG};
      bins self_trig_delay = {sby_pkg::REG_SELF_TRIG_DELAY};
      bins self_trig_dead = {sby_pkg::REG_SELF_TRIG_DEAD};
      bins timestamp = {sby_pkg::REG_TIMESTAMP};
      bins agg_ctrl = {sby_pkg::REG_AGG_CTRL};
      bins unmapped = {'h0A, 'h0F, 'h1B, 'h1E, ['h25 : 'h27], 'h2B, 'h2F, ['h33 : 'hFF]};
    }
  endgroup

  covergroup register_clamps_cg with function sample (clamp_e kind);
    kind: coverpoint kind {
      bins format_extra_bits = {CLAMP_FORMAT_EXTRA_BITS};
      bins lanes_three = {CLAMP_LANES_THREE};
      bins events_per_stream_low = {CLAMP_EPS_LOW};
      bins events_per_stream_high = {CLAMP_EPS_HIGH};
      bins events_per_stream_upper_bits = {CLAMP_EPS_UPPER_BITS};
      bins col_timeout_low = {CLAMP_TIMEOUT_LOW};
      bins eoc_watermark_high = {CLAMP_WATERMARK_HIGH};
      bins service_period_low = {CLAMP_SERVICE_LOW};
      bins power_extra_bits = {CLAMP_POWER_EXTRA_BITS};
      bins hist_ctrl_extra_bits = {CLAMP_HIST_CTRL_EXTRA_BITS};
      bins hist_first_high = {CLAMP_HIST_FIRST_HIGH};
      bins hist_addr_high = {CLAMP_HIST_ADDR_HIGH};
      bins self_trig_delay_low = {CLAMP_ST_DELAY_LOW};
      bins self_trig_delay_high = {CLAMP_ST_DELAY_HIGH};
      bins self_trig_dead_low = {CLAMP_ST_DEAD_LOW};
      bins self_trig_dead_high = {CLAMP_ST_DEAD_HIGH};
    }
  endgroup

  // Counters seen above zero in a read-back block
  covergroup counters_cg with function sample (int address, int value);
    counted: coverpoint address iff (value != 0) {
      bins trig_accepted = {ADDR_TRIG_ACCEPTED};
      bins trig_refused = {ADDR_TRIG_REFUSED};
      bins eoc_overflow = {ADDR_EOC_OVERFLOW};
      bins col_timeouts = {ADDR_COL_TIMEOUTS};
      bins col_errors = {ADDR_COL_ERRORS};
      bins hit_limit_trunc = {ADDR_HIT_LIMIT_TRUNC};
      bins cmd_errors = {ADDR_CMD_ERRORS};
      bins seu_corrected = {ADDR_SEU_CORRECTED};
      bins readback_dropped = {ADDR_READBACK_DROPPED};
      bins hist_regions = {sby_pkg::REG_HIST_REGIONS};
      bins agg_forwarded = {[sby_pkg::REG_AGG_FORWARDED : sby_pkg::REG_AGG_FORWARDED + 2]};
      bins agg_dropped = {[sby_pkg::REG_AGG_DROPPED : sby_pkg::REG_AGG_DROPPED + 2]};
      bins agg_errors = {[sby_pkg::REG_AGG_ERRORS : sby_pkg::REG_AGG_ERRORS + 2]};
    }
    saturated: coverpoint value iff (address inside {[ADDR_TRIG_ACCEPTED : ADDR_READBACK_DROPPED]}) {
      bins any_counter = {COUNTER_SATURATED};
    }
  endgroup

  covergroup readback_cg with function sample (int event_kind);
    kind: coverpoint event_kind {
      bins back_to_back = {0};  // no data block dealt since the last read-back
      bins with_backlog = {1};
      bins dropped_queue_full = {2};
    }
  endgroup

  // COLUMN BUS
  covergroup column_requests_cg with function sample (int group, bit overlap, int column);
    probe_group: coverpoint group iff (column < 0) {bins group[] = {[0 : COLUMN_GROUPS - 1]};}
    second_probe: coverpoint overlap iff (column < 0) {bins outstanding = {1};}
    read_column: coverpoint column iff (column >= 0) {bins ccol[] = {[0 : MATRIX_CCOLS - 1]};}
  endgroup

  covergroup column_answers_cg with function sample (answer_e kind, bit hits);
    kind: coverpoint kind {
      bins nominal = {ANSWER_NOMINAL};
      bins late = {ANSWER_LATE};
      bins wrong_itag = {ANSWER_WRONG_ITAG};
      bins unexpected = {ANSWER_UNEXPECTED};
    }
    hits: coverpoint hits {bins empty = {0}; bins hits = {1};}
  endgroup

  covergroup column_beats_cg with function sample (beat_e kind, int qrow, bit last);
    kind: coverpoint kind {
      bins first_nominal = {BEAT_FIRST_NOMINAL};
      bins first_late = {BEAT_FIRST_LATE};
      bins next = {BEAT_NEXT};
      bins after_gap = {BEAT_AFTER_GAP};
      bins other_column = {BEAT_OTHER_COLUMN};
      bins wrong_itag = {BEAT_WRONG_ITAG};
      bins qrow_not_ascending = {BEAT_QROW_NOT_ASCENDING};
      bins after_abort = {BEAT_AFTER_ABORT};
    }
    qrow: coverpoint qrow iff (kind <= BEAT_AFTER_GAP) {
      bins first = {0}; bins middle = {[1 : MATRIX_QROWS - 2]}; bins last = {MATRIX_QROWS - 1};
    }
    last_beat: coverpoint last iff (kind <= BEAT_AFTER_GAP) {bins last = {1};}
  endgroup

  covergroup column_events_cg with function sample (int kind);
    kind: coverpoint kind {
      bins answer_and_beat_in_group = {0}; bins two_beats_in_group = {1}; bins timeout_abort = {2};
    }
  endgroup

  // LANES
  covergroup lane_blocks_cg with function sample (int lane, block_e kind);
    lane: coverpoint lane {bins lane[] = {[0 : LANE_PORTS - 1]};}
    kind: coverpoint kind {
      bins data_first = {BLOCK_DATA_FIRST};
      bins data_later = {BLOCK_DATA_LATER};
      bins idle = {BLOCK_IDLE};
      bins readback = {BLOCK_READBACK};
      bins marker = {BLOCK_MARKER};
    }
    lane_x_kind: cross lane, kind;
  endgroup

  covergroup lane_stalls_cg with function sample (int lane);
    lane: coverpoint lane {bins lane[] = {[0 : LANE_PORTS - 1]};}
  endgroup

  covergroup lane_power_cg with function sample (int lane, bit down);
    lane: coverpoint lane {bins lane_1 = {1}; bins lane_2 = {2}; bins lane_3 = {3};}
    edge_kind: coverpoint down {bins powered_up = {0}; bins powered_down = {1};}
    lane_x_edge: cross lane, edge_kind;
  endgroup

  covergroup format_changes_cg with function sample (
      int old_lanes,
      int new_lanes,
      bit backlog,
      bit tree_changed,
      bit tot_changed,
      bit chipid_changed
  );
    old_lanes: coverpoint old_lanes {bins one = {1}; bins two = {2}; bins four = {4};}
    new_lanes: coverpoint new_lanes {bins one = {1}; bins two = {2}; bins four = {4};}
    lanes_change: cross old_lanes, new_lanes;
    backlog_lane_change: coverpoint backlog iff (old_lanes != new_lanes) {bins waiting = {1};}
    tree_changed: coverpoint tree_changed {bins changed = {1};}
    tot_changed: coverpoint tot_changed {bins changed = {1};}
    chipid_changed: coverpoint chipid_changed {bins changed = {1};}
  endgroup

  // STREAMS, EVENTS AND REGIONS
  covergroup streams_cg with function sample (
      int events,
      bit early,
      int mode,
      int lanes,
      int blocks,
      bit chipid_en,
      int chip_id,
      bit boundary
  );
    events: coverpoint events {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
      bins five = {5};
      bins six = {6};
      bins seven = {7};
      bins eight = {8};
      bins nine = {9};
      bins ten = {10};
      bins eleven = {11};
      bins twelve = {12};
      bins thirteen = {13};
      bins fourteen = {14};
      bins fifteen = {15};
      bins sixteen = {16};
    }
    closed_early: coverpoint early {bins early = {1};}
    mode: coverpoint mode {
      bins plain_tot_off = {0};
      bins tree_tot_off = {1};
      bins plain_tot_on = {2};
      bins tree_tot_on = {3};
    }
    lanes: coverpoint lanes {bins one = {1}; bins two = {2}; bins four = {4};}
    mode_x_lanes: cross mode, lanes;
    blocks: coverpoint blocks {bins one = {1}; bins two = {2}; bins more = {[3 : $]};}
    chipid: coverpoint chipid_en {bins off = {0}; bins on = {1};}
    chipid_x_blocks: cross chipid, blocks;
    chip_id: coverpoint chip_id iff (chipid_en) {bins value[] = {[0 : 3]};}
    boundary: coverpoint boundary iff (blocks > 1) {bins exact = {1};}
    boundary_x_chipid: cross boundary, chipid;
    chipid_single_event: coverpoint blocks iff (chipid_en && events == 1) {
      bins multi_block = {[2 : $]};
    }
  endgroup

  covergroup events_cg with function sample (bit first, int regions, bit truncated);
    tag_field: coverpoint first {bins internal_tag = {0}; bins trigger_tag = {1};}
    regions: coverpoint regions {
      bins empty = {0}; bins one = {1}; bins some = {[2 : 15]}; bins many = {[16 : $]};
    }
    truncated: coverpoint truncated {bins whole = {0}; bins truncated = {1};}
    regions_x_truncated: cross regions, truncated;
  endgroup

  covergroup truncation_cg with function sample (cause_e cause, bit after_tag);
    cause: coverpoint cause {
      bins overflow = {CAUSE_OVERFLOW};
      bins timeout = {CAUSE_TIMEOUT};
      bins column_error = {CAUSE_COLUMN_ERROR};
      bins hit_limit = {CAUSE_HIT_LIMIT};
      bins clear = {CAUSE_CLEAR};
    }
    marker: coverpoint after_tag {bins after_region = {0}; bins after_tag = {1};}
    cause_x_marker: cross cause, marker;
  endgroup

  covergroup regions_cg with function sample (
      bit tree, int hits, int ccol, int qrow, bit neighbor, int tot_extremes
  );
    mode: coverpoint tree {bins plain = {0}; bins tree = {1};}
    hits: coverpoint hits {bins single = {1}; bins some = {[2 : 15]}; bins full = {16};}
    mode_x_hits: cross mode, hits;
    ccol: coverpoint ccol {
      bins first = {1}; bins middle = {[2 : MATRIX_CCOLS - 1]}; bins last = {MATRIX_CCOLS};
    }
    qrow: coverpoint qrow {
      bins first = {0}; bins middle = {[1 : MATRIX_QROWS - 2]}; bins last = {MATRIX_QROWS - 1};
    }
    neighbor: coverpoint neighbor {bins qrow_sent = {0}; bins neighbor = {1};}
    tot: coverpoint tot_extremes {bins zero = {1}; bins fifteen = {2}; bins both = {3};}
  endgroup

  // LINK TEST PATTERNS
  // Per lane and pattern setting with pattern blocks, and per flipped block
  covergroup link_tests_cg with function sample (int code, int lanes);
    pattern: coverpoint code {
      bins prbs7 = {1};
      bins prbs15 = {2};
      bins prbs23 = {3};
      bins prbs31 = {4};
      bins clock = {5};
      bins fixed_word = {6};
      bins counter = {7};
    }
    test_lanes: coverpoint lanes {bins one = {1}; bins two = {2}; bins four = {4};}
    pattern_x_lanes: cross pattern, test_lanes;
  endgroup

  covergroup link_injects_cg with function sample (int writes);
    writes: coverpoint writes {
      bins outside_test = {0}; bins one_write = {1}; bins merged = {[2 : $]};
    }
  endgroup

  // CLEAR AND RESET
  covergroup clears_cg with function sample (bit waiting, bit busy);
    triggers_waiting: coverpoint waiting {bins none = {0}; bins waiting = {1};}
    bus_busy: coverpoint busy {bins quiet = {0}; bins busy = {1};}
  endgroup

  covergroup resets_cg with function sample (bit waiting, bit busy);
    triggers_waiting: coverpoint waiting {bins none = {0}; bins waiting = {1};}
    bus_busy: coverpoint busy {bins busy = {1};}
  endgroup

  command_symbols_cg command_symbols = new();
  command_errors_cg command_errors = new();
  triggers_cg triggers = new();
  in_flight_cg in_flight = new();
  register_access_cg register_access = new();
  register_clamps_cg register_clamps = new();
  counters_cg counters = new();
  readback_cg readback = new();
  column_requests_cg column_requests = new();
  column_answers_cg column_answers = new();
  column_beats_cg column_beats = new();
  column_events_cg column_events = new();
  lane_blocks_cg lane_blocks = new();
  lane_stalls_cg lane_stalls = new();
  lane_power_cg lane_power = new();
  format_changes_cg format_changes = new();
  streams_cg streams = new();
  events_cg events = new();
  truncation_cg truncation = new();
  regions_cg regions = new();
  link_tests_cg link_tests = new();
  link_injects_cg link_injects = new();
  clears_cg clears = new();
  resets_cg resets = new();

  // MONITOR STATE
  longint now = 0;
  longint last_busy = -1000;
  bit previous_rst_n = 1'b0;

  bit locked = 1'b0;
  symbol_e header = SYMBOL_IDLE;
  int needed = 0;
  int value = 0;
  longint trigger_due[$];  // cycle of the strobe of a decoded trigger
  longint last_trigger_end = -1000;
  bit fastest_of[longint];  // per strobe cycle, the trigger came at the fastest rate

  int probe_itagl[MATRIX_CCOLS][$];
  longint probe_cycle[MATRIX_CCOLS][$];
  longint last_probe[COLUMN_GROUPS];
  int read_column[COLUMN_GROUPS];
  int read_itagl[COLUMN_GROUPS];
  longint read_cycle[COLUMN_GROUPS];
  int read_beats[COLUMN_GROUPS];
  int last_qrow[COLUMN_GROUPS];
  longint last_beat[COLUMN_GROUPS];
  int aborted_itagl[MATRIX_CCOLS];

  int held_cycles[LANE_PORTS];
  bit previous_pd[LANE_PORTS];
  sby_tb_format_t lane_format;

  int events_seen = 0;
  int streams_seen = 0;
  int stream_start[$];
  int readbacks_seen = 0;
  int drops_seen = 0;
  int truncations_seen = 0;
  int link_tests_seen = 0;
  int link_injects_seen = 0;

  initial begin
    foreach (last_probe[g]) last_probe[g] = -1000;
    foreach (read_column[g]) read_column[g] = -1;
    foreach (aborted_itagl[c]) aborted_itagl[c] = -1;
    foreach (previous_pd[l]) previous_pd[l] = (l != 0);
    lane_format  = RESET_FORMAT;
    stream_start = '{0};
  end

  // TOT HISTOGRAM
  // ENABLE and the window are those held from two cycles after a write. A
  // scan is ENABLE held with triggers outstanding, which is how the ports
  // show regions that may be taken. A walk runs for 256 cycles from the
  // cycle after a clear strobe, or from the first cycle after reset, and a
  // clear inside it adds nothing.
  localparam longint HIST_WALK = sby_pkg::HIST_ROWS;

  typedef enum int {
    HIST_READ_ROW_COUNTING,
    HIST_READ_DROPPED,
    HIST_READ_IN_WALK,
    HIST_ADDR_AFTER_READ,
    HIST_READ_AFTER_ADDR,
    HIST_FIRST_IN_SCAN,
    HIST_ENABLE_FALL_IN_SCAN,
    HIST_CLEAR_IN_SCAN,
    HIST_CLEAR_IN_WALK,
    HIST_REGIONS_WRITE_IN_SCAN,
    HIST_LINK_TEST_IN_SCAN,
    HIST_LANES_IN_SCAN,
    HIST_CHIP_CLEAR_IN_SCAN,
    HIST_RESET_IN_WALK,
    HIST_RESET_IN_SCAN
  } hist_case_e;

  typedef enum int {
    HIST_ENABLE_RISE,
    HIST_ENABLE_FALL,
    HIST_CLEAR_ENABLE_CLEAR,
    HIST_CLEAR_WITH_ENABLE,
    HIST_CLEAR_IDLE
  } hist_control_e;

  typedef enum int {
    HIST_COMMAND_OTHER,
    HIST_COMMAND_DATA_READ,
    HIST_COMMAND_ADDR_WRITE
  } hist_command_e;

  covergroup hist_cases_cg with function sample (hist_case_e kind);
    kind: coverpoint kind {
      bins read_row_counting = {HIST_READ_ROW_COUNTING};
      bins read_dropped = {HIST_READ_DROPPED};
      bins read_in_walk = {HIST_READ_IN_WALK};
      bins addr_write_after_read = {HIST_ADDR_AFTER_READ};
      bins read_after_addr_write = {HIST_READ_AFTER_ADDR};
      bins first_write_in_scan = {HIST_FIRST_IN_SCAN};
      bins enable_fall_in_scan = {HIST_ENABLE_FALL_IN_SCAN};
      bins clear_in_scan = {HIST_CLEAR_IN_SCAN};
      bins clear_in_walk = {HIST_CLEAR_IN_WALK};
      bins regions_write_in_scan = {HIST_REGIONS_WRITE_IN_SCAN};
      bins link_test_in_scan = {HIST_LINK_TEST_IN_SCAN};
      bins lanes_write_in_scan = {HIST_LANES_IN_SCAN};
      bins chip_clear_in_scan = {HIST_CHIP_CLEAR_IN_SCAN};
      bins reset_in_walk = {HIST_RESET_IN_WALK};
      bins reset_in_scan = {HIST_RESET_IN_SCAN};
    }
  endgroup

  covergroup hist_control_cg with function sample (hist_control_e kind);
    kind: coverpoint kind {
      bins enable_rise = {HIST_ENABLE_RISE};
      bins enable_fall = {HIST_ENABLE_FALL};
      bins clear_enable_clear = {HIST_CLEAR_ENABLE_CLEAR};
      bins clear_with_enable = {HIST_CLEAR_WITH_ENABLE};
      bins clear_idle = {HIST_CLEAR_IDLE};
    }
  endgroup

  // Read-back blocks of HIST_DATA and HIST_STATUS
  covergroup hist_readbacks_cg with function sample (
      int address, int value, bit wrapped, bit busy, bit saturated
  );
    count: coverpoint value iff (address == int'(sby_pkg::REG_HIST_DATA)) {
      bins zero = {0};
      bins some = {[1 : sby_pkg::HIST_CNT_MAX - 1]};
      bins saturated = {sby_pkg::HIST_CNT_MAX};
    }
    wrap: coverpoint wrapped iff (address == int'(sby_pkg::REG_HIST_DATA)) {bins wrapped = {1};}
    busy: coverpoint busy iff (address == int'(sby_pkg::REG_HIST_STATUS)) {bins busy = {1};}
    saturated: coverpoint saturated iff (address == int'(sby_pkg::REG_HIST_STATUS)) {
      bins saturated = {1};
    }
  endgroup

  hist_cases_cg hist_cases = new();
  hist_control_cg hist_control = new();
  hist_readbacks_cg hist_readbacks = new();
  bit hist_enable = 1'b0;
  bit hist_enable_next = 1'b0;
  longint hist_enable_from = -1;
  longint hist_walk_from = 0;
  longint hist_walk_to = -1;
  longint hist_clear_due[$];  // clear strobes still to come
  hist_command_e hist_previous = HIST_COMMAND_OTHER;
  int hist_last_sel = -1;
  int hist_drops_seen = 0;

  function automatic bit hist_scanning();
    return hist_enable && outstanding() > 0;
  endfunction

  function automatic bit hist_in_walk(longint at);
    return at >= hist_walk_from && at <= hist_walk_to;
  endfunction

  function automatic void hist_read(int address);
    if (address == int'(sby_pkg::REG_HIST_DATA)) begin
      if (hist_in_walk(now + 1)) hist_cases.sample(HIST_READ_IN_WALK);
      if (hist_scanning()) hist_cases.sample(HIST_READ_ROW_COUNTING);
      if (hist_previous == HIST_COMMAND_ADDR_WRITE) hist_cases.sample(HIST_READ_AFTER_ADDR);
      hist_previous = HIST_COMMAND_DATA_READ;
    end else begin
      hist_previous = HIST_COMMAND_OTHER;
    end
  endfunction

  function automatic void hist_write(int address, int data);
    hist_command_e previous = hist_previous;
    hist_previous = HIST_COMMAND_OTHER;
    case (address)
      int'(sby_pkg::REG_HIST_CTRL): begin
        hist_enable_next = data[sby_pkg::HIST_CTRL_ENABLE_BIT];
        hist_enable_from = now + 2;
        if (data[sby_pkg::HIST_CTRL_CLEAR_BIT]) hist_clear_due.push_back(now + 2);
      end
      int'(sby_pkg::REG_HIST_FIRST): if (hist_scanning()) hist_cases.sample(HIST_FIRST_IN_SCAN);
      int'(sby_pkg::REG_HIST_ADDR): begin
        if (previous == HIST_COMMAND_DATA_READ) hist_cases.sample(HIST_ADDR_AFTER_READ);
        hist_previous = HIST_COMMAND_ADDR_WRITE;
      end
      int'(sby_pkg::REG_HIST_REGIONS):
      if (hist_scanning()) hist_cases.sample(HIST_REGIONS_WRITE_IN_SCAN);
      int'(sby_pkg::REG_LINK_TEST):
      if (hist_scanning() && (data & 'h7) != 0) hist_cases.sample(HIST_LINK_TEST_IN_SCAN);
      int'(sby_pkg::REG_LANES): if (hist_scanning()) hist_cases.sample(HIST_LANES_IN_SCAN);
      default: ;
    endcase
  endfunction

  function automatic void hist_readback(logic [sby_pkg::BLOCK_W-1:0] block);
    int address = int'(block[55:48]);
    int sel = int'(block[11:0]);
    bit wrapped = 1'b0;
    if (address == int'(sby_pkg::REG_HIST_DATA)) begin
      wrapped = (sel == 0 && hist_last_sel == HIST_COUNTERS - 1);
      hist_last_sel = sel;
    end
    hist_readbacks.sample(address, int'(block[47:32]), wrapped,
                          block[32+sby_pkg::HIST_STATUS_BUSY_BIT],
                          block[32+sby_pkg::HIST_STATUS_SATURATED_BIT]);
  endfunction

  function automatic void monitor_hist();
    if (!i_rst_n) begin
      if (previous_rst_n) begin
        if (hist_in_walk(now)) hist_cases.sample(HIST_RESET_IN_WALK);
        if (hist_scanning()) hist_cases.sample(HIST_RESET_IN_SCAN);
      end
      hist_enable = 1'b0;
      hist_enable_from = -1;
      hist_clear_due.delete();
      hist_walk_from = now + 1;
      hist_walk_to   = now + HIST_WALK;
      hist_previous  = HIST_COMMAND_OTHER;
      hist_last_sel  = -1;
      return;
    end
    if (hist_clear_due.size() > 0 && hist_clear_due[0] == now) begin
      void'(hist_clear_due.pop_front());
      if (hist_in_walk(now)) begin
        hist_cases.sample(HIST_CLEAR_IN_WALK);
      end else begin
        if (hist_enable_from == now ? hist_enable_next : hist_enable) begin
          hist_control.sample(HIST_CLEAR_WITH_ENABLE);
          if (outstanding() > 0) hist_cases.sample(HIST_CLEAR_IN_SCAN);
        end else begin
          hist_control.sample(HIST_CLEAR_ENABLE_CLEAR);
        end
        if (outstanding() == 0 && (now - last_busy) >= BUSY_WINDOW)
          hist_control.sample(HIST_CLEAR_IDLE);
        hist_walk_from = now + 1;
        hist_walk_to   = now + HIST_WALK;
      end
    end
    if (now == hist_enable_from) begin
      if (hist_enable_next && !hist_enable) hist_control.sample(HIST_ENABLE_RISE);
      if (!hist_enable_next && hist_enable) begin
        hist_control.sample(HIST_ENABLE_FALL);
        if (outstanding() > 0) hist_cases.sample(HIST_ENABLE_FALL_IN_SCAN);
      end
      hist_enable = hist_enable_next;
    end
  endfunction

  // HELPERS
  function automatic symbol_e header_of(logic [7:0] symbol, output bit valid);
    valid = 1'b1;
    case (symbol)
      sby_tb_pkg::SYMBOL_IDLE: return SYMBOL_IDLE;
      sby_tb_pkg::SYMBOL_SYNC: return SYMBOL_SYNC;
      sby_tb_pkg::SYMBOL_TRIGGER: return SYMBOL_TRIGGER;
      sby_tb_pkg::SYMBOL_READ:   return SYMBOL_READ;
      sby_tb_pkg::SYMBOL_WRITE:   return SYMBOL_WRITE;
      sby_tb_pkg::SYMBOL_CLEAR:  return SYMBOL_CLEAR;
      default:  valid = 1'b0;
    endcase
    return SYMBOL_DATA;
  endfunction

  function automatic clamp_e clamp_of(int address, int data);
    case (address)
      ADDR_FORMAT: if (data > 'h1F) return CLAMP_FORMAT_EXTRA_BITS;
      ADDR_LANES: if (data > 2) return CLAMP_LANES_THREE;
      ADDR_EVENTS_PER_STREAM: begin
        if (data == 0) return CLAMP_EPS_LOW;
        if (data > 'h1F) return CLAMP_EPS_UPPER_BITS;
        if (data > MAX_EVENTS) return CLAMP_EPS_HIGH;
      end
      ADDR_COL_TIMEOUT: if (data < 4) return CLAMP_TIMEOUT_LOW;
      ADDR_EOC_WATERMARK: if (data > EOC_BUFFER_SLOTS) return CLAMP_WATERMARK_HIGH;
      ADDR_SERVICE_PERIOD: if (data == 0) return CLAMP_SERVICE_LOW;
      ADDR_POWER: if (data > 1) return CLAMP_POWER_EXTRA_BITS;
      sby_pkg::REG_HIST_CTRL: if (data > 3) return CLAMP_HIST_CTRL_EXTRA_BITS;
      sby_pkg::REG_HIST_FIRST: if (data > sby_pkg::HIST_FIRST_MAX) return CLAMP_HIST_FIRST_HIGH;
      sby_pkg::REG_HIST_ADDR: if (data >= HIST_COUNTERS) return CLAMP_HIST_ADDR_HIGH;
      sby_pkg::REG_SELF_TRIG_DELAY: begin
        if (data < sby_pkg::ST_DELAY_MIN) return CLAMP_ST_DELAY_LOW;
        if (data > sby_pkg::ST_DELAY_MAX) return CLAMP_ST_DELAY_HIGH;
      end
      sby_pkg::REG_SELF_TRIG_DEAD: begin
        if (data < sby_pkg::ST_DEAD_MIN) return CLAMP_ST_DEAD_LOW;
        if (data > sby_pkg::ST_DEAD_MAX) return CLAMP_ST_DEAD_HIGH;
      end
      default: ;
    endcase
    return CLAMP_NONE;
  endfunction

  function automatic int outstanding();
    return sb.accepted.size() - sby_dec_num_events();
  endfunction

  // Commands whose last symbol is in this cycle
  function automatic void command_done(symbol_e command);
    int address;
    int data;
    case (command)
      SYMBOL_TRIGGER: begin
        trigger_due.push_back(now + 2);
        fastest_of[now+2] = (now - last_trigger_end == FASTEST_TRIGGER_SPACING);
        last_trigger_end  = now;
      end
      SYMBOL_READ: begin
        register_access.sample(1'b0, value & 'hFF);
        hist_read(value & 'hFF);
      end
      SYMBOL_WRITE: begin
        address = (value >> 16) & 'hFF;
        data = value & 'hFFFF;
        register_access.sample(1'b1, address);
        link_write(address, data);
        hist_write(address, data);
        st_write(address, data);
        if (clamp_of(address, data) != CLAMP_NONE) register_clamps.sample(clamp_of(address, data));
      end
      default: ;
    endcase
  endfunction

  function automatic void command_error(command_error_e kind, logic [7:0] symbol);
    command_errors.sample(kind, needed > 0 ? header : SYMBOL_IDLE);
    needed = 0;
    locked = (symbol == sby_tb_pkg::SYMBOL_SYNC);
  endfunction

  // COMMAND PORT
  function automatic void monitor_command();
    symbol_e symbol;
    bit valid;
    symbol = header_of(i_cmd, valid);
    if (!i_rst_n) begin
      locked = 1'b0;
      needed = 0;
    end else if (!locked) begin
      command_symbols.sample(i_cmd == sby_tb_pkg::SYMBOL_SYNC ? SYMBOL_UNLOCKED_SYNC : SYMBOL_UNLOCKED_OTHER, 0);
      locked = (i_cmd == sby_tb_pkg::SYMBOL_SYNC);
    end else if (needed == 0) begin
      if (valid) begin
        command_symbols.sample(symbol, 0);
        header = symbol;
        value = 0;
        needed = (symbol == SYMBOL_WRITE) ? 6 : (symbol inside {SYMBOL_TRIGGER, SYMBOL_READ}) ? 2 : 0;
        if (symbol == SYMBOL_CLEAR) monitor_clear();
      end else if (i_cmd[7:4] == 4'h4) begin
        command_error(ERROR_DATA_HEADER, i_cmd);
      end else begin
        command_error(ERROR_INVALID_HEADER, i_cmd);
      end
    end else if (i_cmd[7:4] == 4'h4) begin
      command_symbols.sample(SYMBOL_DATA, int'(i_cmd[3:0]));
      value = (value << 4) | int'(i_cmd[3:0]);
      needed--;
      if (needed == 0) command_done(header);
    end else if (i_cmd == sby_tb_pkg::SYMBOL_SYNC) begin
      command_error(ERROR_CUT_BY_SYNC, i_cmd);
    end else if (valid) begin
      command_error(ERROR_CUT_BY_HEADER, i_cmd);
    end else begin
      command_error(ERROR_INVALID_IN_COMMAND, i_cmd);
    end
  endfunction

  // Strobe two cycles after the last symbol, or a refusal
  function automatic void monitor_trigger();
    bit fastest;
    while (trigger_due.size() > 0 && trigger_due[0] < now) void'(trigger_due.pop_front());
    if (trigger_due.size() > 0 && trigger_due[0] == now) begin
      void'(trigger_due.pop_front());
      fastest = fastest_of.exists(now) ? fastest_of[now] : 1'b0;
      triggers.sample(i_mat_trig, int'(i_mat_trig_itag), fastest);
    end
    if (fastest_of.exists(now)) fastest_of.delete(now);
  endfunction

  function automatic void monitor_clear();
    bit busy = (now - last_busy) < BUSY_WINDOW;
    clears.sample(outstanding() > 0, busy);
    if (hist_scanning()) hist_cases.sample(HIST_CHIP_CLEAR_IN_SCAN);
    hist_previous = HIST_COMMAND_OTHER;
  endfunction

  // COLUMN BUS
  function automatic void monitor_columns();
    int group;
    int itagl;
    bit stat_in_group[COLUMN_GROUPS];
    int beats_in_group[COLUMN_GROUPS];
    answer_e answer;
    beat_e beat;

    foreach (stat_in_group[g]) begin
      stat_in_group[g]  = 1'b0;
      beats_in_group[g] = 0;
    end

    // Status answers, checked against the probes each column still owes
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      if (!i_col_stat_valid[c]) continue;
      group = c / GROUP_CCOLS;
      stat_in_group[group] = 1'b1;
      if (probe_itagl[c].size() == 0) begin
        answer = ANSWER_UNEXPECTED;
      end else begin
        itagl = probe_itagl[c].pop_front();
        answer = (itagl != int'(i_col_stat_itag[c])) ? ANSWER_WRONG_ITAG :
            (now - probe_cycle[c].pop_front() > NOMINAL_LATENCY) ? ANSWER_LATE : ANSWER_NOMINAL;
        if (answer == ANSWER_WRONG_ITAG) void'(probe_cycle[c].pop_front());
      end
      column_answers.sample(answer, i_col_stat_hits[c]);
    end

    // Region beats, checked against the read of their group
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      if (!i_col_beat_valid[c]) continue;
      group = c / GROUP_CCOLS;
      beats_in_group[group]++;
      itagl = int'(i_col_beat_itag[c]);
      if (read_column[group] != c) begin
        beat = (aborted_itagl[c] == itagl) ? BEAT_AFTER_ABORT : BEAT_OTHER_COLUMN;
      end else if (itagl != read_itagl[group]) begin
        beat = BEAT_WRONG_ITAG;
      end else if (read_beats[group] > 0 && int'(i_col_beat_qrow[c]) <= last_qrow[group]) begin
        beat = BEAT_QROW_NOT_ASCENDING;
      end else begin
        if (read_beats[group] == 0)
          beat = (now - read_cycle[group] > NOMINAL_LATENCY) ? BEAT_FIRST_LATE : BEAT_FIRST_NOMINAL;
        else beat = (now - last_beat[group] > 1) ? BEAT_AFTER_GAP : BEAT_NEXT;
        read_beats[group]++;
        last_qrow[group] = int'(i_col_beat_qrow[c]);
        last_beat[group] = now;
        if (i_col_beat_last[c]) read_column[group] = -1;
      end
      column_beats.sample(beat, int'(i_col_beat_qrow[c]), i_col_beat_last[c]);
    end

    for (int g = 0; g < COLUMN_GROUPS; g++) begin
      if (stat_in_group[g] && beats_in_group[g] > 0) column_events.sample(0);
      if (beats_in_group[g] > 1) column_events.sample(1);
    end

    // Requests of this cycle
    for (int g = 0; g < COLUMN_GROUPS; g++) begin
      if (!i_col_probe[g]) continue;
      column_requests.sample(g, now - last_probe[g] <= NOMINAL_LATENCY, -1);
      last_probe[g] = now;
      for (int k = 0; k < GROUP_CCOLS; k++) begin
        probe_itagl[g*GROUP_CCOLS+k].push_back(int'(i_col_probe_itag[g]));
        probe_cycle[g*GROUP_CCOLS+k].push_back(now);
      end
    end
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      if (!i_col_read[c]) continue;
      group = c / GROUP_CCOLS;
      column_requests.sample(group, 1'b0, c);
      read_column[group] = c;
      read_itagl[group]  = int'(i_col_read_itag[group]);
      read_cycle[group]  = now;
      read_beats[group]  = 0;
      aborted_itagl[c]   = -1;
    end
    for (int c = 0; c < MATRIX_CCOLS; c++) begin
      if (!i_col_abort[c]) continue;
      group = c / GROUP_CCOLS;
      itagl = int'(i_col_abort_itag[group]);
      if (i_rst_n && !i_mat_clear) column_events.sample(2);
      aborted_itagl[c] = itagl;
      if (read_column[group] == c && read_itagl[group] == itagl) read_column[group] = -1;
      for (int i = probe_itagl[c].size() - 1; i >= 0; i--)
      if (probe_itagl[c][i] == itagl) begin
        probe_itagl[c].delete(i);
        probe_cycle[c].delete(i);
      end
    end
    if (i_mat_clear) begin
      foreach (probe_itagl[c]) begin
        probe_itagl[c].delete();
        probe_cycle[c].delete();
      end
      foreach (read_column[g]) read_column[g] = -1;
    end
    if (i_col_probe != 0 || i_col_read != 0 || i_col_beat_valid != 0) last_busy = now;
  endfunction

  // LANES
  function automatic void monitor_lanes();
    block_e kind;
    sby_tb_format_t marker;
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (i_lane_pd[l] != previous_pd[l] && i_rst_n && l > 0) lane_power.sample(l, i_lane_pd[l]);
      previous_pd[l] = i_lane_pd[l];
      if (!i_lane_valid[l]) begin
        held_cycles[l] = 0;
        continue;
      end
      if (!i_lane_ctrl[l]) kind = i_lane_data[l][63] ? BLOCK_DATA_FIRST : BLOCK_DATA_LATER;
      else if (i_lane_data[l][63:56] == 8'(sby_tb_pkg::BLOCK_READBACK)) kind = BLOCK_READBACK;
      else if (i_lane_data[l][63:56] == 8'(BLOCK_FORMAT)) kind = BLOCK_MARKER;
      else kind = BLOCK_IDLE;
      if (kind != BLOCK_IDLE) last_busy = now;
      if (!i_lane_ready[l]) begin
        if (kind != BLOCK_IDLE) held_cycles[l]++;
        if (held_cycles[l] == STALL_CYCLES) lane_stalls.sample(l);
        continue;
      end
      held_cycles[l] = 0;
      if (link.took_test_block[l]) continue;
      lane_blocks.sample(l, kind);
      if (kind == BLOCK_READBACK)
        counters.sample(int'(i_lane_data[l][55:48]), int'(i_lane_data[l][47:32]));
      if (kind == BLOCK_READBACK) hist_readback(i_lane_data[l]);
      if (kind == BLOCK_READBACK && i_lane_data[l][55:48] == 8'(ADDR_IN_FLIGHT))
        in_flight.sample(int'(i_lane_data[l][47:32]));
      if (kind == BLOCK_MARKER && l == 0 && i_lane_data[l][6:0] != lane_format) begin
        marker = i_lane_data[l][6:0];
        format_changes.sample(lanes_of_code(lane_format.lane_code), lanes_of_code(marker.lane_code),
                              outstanding() >= BACKLOG_MIN, marker.tree != lane_format.tree,
                              marker.tot_en != lane_format.tot_en,
                              marker.chipid_en != lane_format.chipid_en);
        lane_format = marker;
      end
    end
  endfunction

  // DECODED STREAMS AND EVENTS
  function automatic sby_tb_format_t format_of_stream(int stream);
    if (stream < stream_start.size() && stream_start[stream] < sb.block_format.size())
      return sb.block_format[stream_start[stream]];
    return sb.dec_format;
  endfunction

  function automatic void sample_stream(int stream);
    int num_events;
    int num_blocks;
    int payload_bits;
    int width;
    int smallest = MAX_EVENTS;
    sby_tb_format_t fmt;
    sby_dec_get_stream(stream, num_events, num_blocks, payload_bits);
    fmt = format_of_stream(stream);
    stream_start.push_back(stream_start[stream] + num_blocks);
    foreach (sb.value_held[ADDR_EVENTS_PER_STREAM][i])
      if (sb.value_held[ADDR_EVENTS_PER_STREAM][i] < smallest) smallest = sb.value_held[ADDR_EVENTS_PER_STREAM][i];
    width = fmt.chipid_en ? 61 : 63;
    streams.sample(num_events, num_events < smallest, int'(fmt.tree) + 2 * int'(fmt.tot_en),
                   lanes_of_code(fmt.lane_code), num_blocks, fmt.chipid_en, int'(fmt.chip_id),
                   payload_bits % width == 0);
  endfunction

  function automatic void sample_event(int index);
    int tag;
    int truncated;
    int num_regions;
    int stream;
    int first;
    int ccol;
    int qrow;
    int hitmap;
    int previous_ccol;
    int previous_qrow;
    int extremes;
    bit [63:0] tot;
    sby_tb_format_t fmt;
    sby_dec_get_event(index, tag, truncated, num_regions, stream, first);
    fmt = format_of_stream(stream);
    events.sample(first != 0, num_regions, truncated != 0);

    previous_ccol = 0;
    previous_qrow = -2;
    for (int r = 0; r < num_regions; r++) begin
      sby_dec_get_region(index, r, ccol, qrow, hitmap, tot);
      extremes = 0;
      if (fmt.tot_en)
        for (int i = 0; i < 16; i++)
        if (hitmap[i]) extremes |= (tot[4*i+:4] == 4'h0) ? 1 : (tot[4*i+:4] == 4'hF) ? 2 : 0;
      regions.sample(fmt.tree, popcount16(hitmap), ccol, qrow,
                     ccol == previous_ccol && qrow == previous_qrow + 1, extremes);
      previous_ccol = ccol;
      previous_qrow = qrow;
    end
  endfunction

  // The scoreboard predicts an overflow only when it checks the stream, so
  // the causes are taken from its list of checked events, not at decoding.
  function automatic void sample_truncation(sby_tb_trigger trig, bit after_tag);
    if (trig.cause_overflow) truncation.sample(CAUSE_OVERFLOW, after_tag);
    if (trig.cause_late) truncation.sample(CAUSE_TIMEOUT, after_tag);
    if (trig.cause_column_error) truncation.sample(CAUSE_COLUMN_ERROR, after_tag);
    if (trig.cause_clear) truncation.sample(CAUSE_CLEAR, after_tag);
    if (!trig.external_cause()) truncation.sample(CAUSE_HIT_LIMIT, after_tag);
  endfunction

  // Completed streams first, so every event finds its stream's first block
  function automatic void monitor_transactions();
    int num_streams = sby_dec_num_streams();
    int num_events = sby_dec_num_events();
    if (num_events < events_seen || num_streams < streams_seen) begin
      events_seen  = 0;
      streams_seen = 0;
      stream_start = '{0};
    end
    while (streams_seen < num_streams) sample_stream(streams_seen++);
    while (events_seen < num_events) sample_event(events_seen++);
    for (; truncations_seen < sb.checked_truncated.size(); truncations_seen++)
    sample_truncation(sb.checked_truncated[truncations_seen],
                      sb.checked_after_tag[truncations_seen]);

    if (reasm.readback_gap.size() < readbacks_seen) readbacks_seen = 0;
    for (; readbacks_seen < reasm.readback_gap.size(); readbacks_seen++) begin
      if (reasm.readback_gap[readbacks_seen] == 0) readback.sample(0);
      if (outstanding() >= BACKLOG_MIN) readback.sample(1);
    end
    for (; link_tests_seen < link.tested_code.size(); link_tests_seen++)
    link_tests.sample(link.tested_code[link_tests_seen], link.tested_lanes[link_tests_seen]);
    for (; link_injects_seen < link.inject_kind.size(); link_injects_seen++)
    link_injects.sample(link.inject_kind[link_injects_seen]);

    if (sb.dropped_addrs.size() < hist_drops_seen) hist_drops_seen = 0;
    for (; hist_drops_seen < sb.dropped_addrs.size(); hist_drops_seen++)
    if (sb.dropped_addrs[hist_drops_seen] == int'(sby_pkg::REG_HIST_DATA))
      hist_cases.sample(HIST_READ_DROPPED);
    if (sb.dropped_reads < drops_seen) drops_seen = 0;
    if (sb.dropped_reads > drops_seen) readback.sample(2);
    drops_seen = sb.dropped_reads;
  endfunction

  // RESET
  function automatic void monitor_reset();
    if (!i_rst_n && previous_rst_n)
      resets.sample(outstanding() > 0, (now - last_busy) < BUSY_WINDOW);
    if (!i_rst_n) begin
      trigger_due.delete();
      fastest_of.delete();
      lane_format = RESET_FORMAT;
      foreach (held_cycles[l]) held_cycles[l] = 0;
    end
    previous_rst_n = i_rst_n;
  endfunction

  // LINK TESTS
  // A lane is in a test from its test-start block to its next format marker.
  // The stop is the first cycle in which LINK_TEST holds off again, and a
  // start waits from the first cycle in which it holds a code.
  typedef enum int {
    LINK_STOP_HELD_DATA,
    LINK_LANE_OUTSIDE_FORMAT,
    LINK_START_MEETS_MARKERS
  } link_case_e;

  covergroup link_cases_cg with function sample (link_case_e kind);
    kind: coverpoint kind {
      bins stop_held_data = {LINK_STOP_HELD_DATA};
      bins lane_outside_format = {LINK_LANE_OUTSIDE_FORMAT};
      bins start_meets_markers = {LINK_START_MEETS_MARKERS};
    }
  endgroup

  link_cases_cg link_cases = new();

  int link_code = 0;
  int link_code_next = 0;
  longint link_code_from = -1;  // cycle from which LINK_TEST holds link_code_next
  bit link_in_test[LANE_PORTS];
  bit link_start_wait = 1'b0;
  bit link_marker_waited = 1'b0;  // a format-change marker came while the start waited

  function automatic void link_write(int address, int data);
    if (address != int'(sby_pkg::REG_LINK_TEST)) return;
    link_code_next = data & 'h7;
    link_code_from = now + 2;
  endfunction

  // Called before monitor_lanes, so that lane_format is still the old
  // format while a marker of a change is presented
  function automatic void monitor_link();
    int previous = link_code;
    logic [7:0] kind;
    sby_tb_format_t marker;
    if (!i_rst_n) begin
      link_code = 0;
      link_code_from = -1;
      link_start_wait = 1'b0;
      foreach (link_in_test[l]) link_in_test[l] = 1'b0;
      return;
    end
    if (now == link_code_from) link_code = link_code_next;
    if (previous == 0 && link_code != 0) begin
      link_start_wait = 1'b1;
      link_marker_waited = 1'b0;
    end
    if (previous != 0 && link_code == 0)
      for (int l = 0; l < LANE_PORTS; l++)
        if (i_lane_valid[l] && !i_lane_ctrl[l] && !i_lane_ready[l] && !link_in_test[l])
          link_cases.sample(LINK_STOP_HELD_DATA);
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (!i_lane_valid[l] || !i_lane_ctrl[l]) continue;
      kind = i_lane_data[l][63:56];
      if (kind == sby_pkg::CTRL_TEST_START && !link_in_test[l]) begin
        if (l >= lanes_of_code(lane_format.lane_code)) link_cases.sample(LINK_LANE_OUTSIDE_FORMAT);
        if (link_start_wait && link_marker_waited) link_cases.sample(LINK_START_MEETS_MARKERS);
        link_start_wait = 1'b0;
        link_in_test[l] = 1'b1;
      end
      if (kind == 8'(BLOCK_FORMAT)) begin
        marker = i_lane_data[l][6:0];
        if (link_start_wait && marker != lane_format) link_marker_waited = 1'b1;
        link_in_test[l] = 1'b0;
      end
    end
  endfunction

  always @(posedge i_clk) begin
    monitor_hist();
    monitor_columns();
    monitor_link();
    monitor_lanes();
    monitor_self_trigger();
    monitor_trigger();
    monitor_command();
    monitor_reset();
    monitor_transactions();
    monitor_aggregation();
    now++;
  end

  // SELF-TRIGGERED MODE
  // A self-trigger's strobe is o_mat_trig with no trigger command due in
  // that cycle. Candidates, with their pulse and strobe cycles, come from
  // the C predictor, which the scoreboard steps in every cycle. A write is
  // held from two cycles after its last symbol (W), and a pulse is a cycle
  // in which an unmasked i_hit_or bit is high. A candidate is pending from
  // its pulse to its strobe unless a clearing write came after its pulse.
  typedef enum int {
    ST_PULSE_BEFORE_WRITE,
    ST_PULSE_IN_WRITE,
    ST_STROBE_WITH_CLEAR,
    ST_STROBE_IN_DRAIN,
    ST_LOAD_WITH_STROBE,
    ST_LOAD_WITH_PENDING,
    ST_DELAY_WRITE_PENDING,
    ST_STROBE_IN_LINK_TEST,
    ST_FORMAT_TS_BACKLOG,
    ST_COMMAND_WITH_DUE,
    ST_TWO_REFUSED,
    ST_NEXT_AT_DEAD_EDGE,
    ST_PULSE_AT_DEAD_END,
    ST_DELAY_MIN,
    ST_DELAY_MAX
  } st_case_e;

  covergroup st_cases_cg with function sample (st_case_e kind);
    kind: coverpoint kind {
      bins pulse_before_write = {ST_PULSE_BEFORE_WRITE};
      bins pulse_in_write = {ST_PULSE_IN_WRITE};
      bins strobe_with_clear = {ST_STROBE_WITH_CLEAR};
      bins strobe_in_drain = {ST_STROBE_IN_DRAIN};
      bins load_with_strobe = {ST_LOAD_WITH_STROBE};
      bins load_with_pending = {ST_LOAD_WITH_PENDING};
      bins delay_write_pending = {ST_DELAY_WRITE_PENDING};
      bins strobe_in_link_test = {ST_STROBE_IN_LINK_TEST};
      bins format_ts_backlog = {ST_FORMAT_TS_BACKLOG};
      bins command_with_due = {ST_COMMAND_WITH_DUE};
      bins two_refused = {ST_TWO_REFUSED};
      bins next_at_dead_edge = {ST_NEXT_AT_DEAD_EDGE};
      bins pulse_at_dead_end = {ST_PULSE_AT_DEAD_END};
      bins delay_min = {ST_DELAY_MIN};
      bins delay_max = {ST_DELAY_MAX};
    }
  endgroup

  st_cases_cg st_cases = new();

  localparam longint ST_PULSE_HISTORY = 2100;  // cycles of pulses kept, past the largest delay

  typedef struct {
    longint pulse;
    longint strobe;
    int dead;  // SELF_TRIG_DEAD of its candidate cycle
  } st_candidate_t;

  longint st_trig_held[$];  // SELF_TRIG writes
  longint st_delay_held[$];  // SELF_TRIG_DELAY writes
  longint st_dead_held[$];  // SELF_TRIG_DEAD writes
  longint st_load_held[$];  // TIMESTAMP writes
  longint st_last_clearing = -1;  // W of the last clearing write
  int st_dead_value[$];
  int st_dead = sby_pkg::RST_SELF_TRIG_DEAD;
  logic [COLUMN_GROUPS-1:0] st_groups_value[$];
  logic [COLUMN_GROUPS-1:0] st_groups = '1;
  bit st_format_ts = 1'b0;
  int st_clear_backlog = 0;  // accepted triggers at the last o_mat_clear
  int st_model_seen = 0;  // C predictor candidates taken
  st_candidate_t st_window[$];  // candidates whose strobe can still come, and the one before
  bit st_pulse_cycle[longint];

  function automatic void st_write(int address, int data);
    case (address)
      int'(sby_pkg::REG_SELF_TRIG): begin
        st_trig_held.push_back(now + 2);
        st_groups_value.push_back(data[sby_pkg::SELF_TRIG_GROUPS_LSB+:COLUMN_GROUPS]);
      end
      int'(sby_pkg::REG_SELF_TRIG_DELAY): st_delay_held.push_back(now + 2);
      int'(sby_pkg::REG_SELF_TRIG_DEAD): begin
        st_dead_held.push_back(now + 2);
        st_dead_value.push_back((data < sby_pkg::ST_DEAD_MIN) ? sby_pkg::ST_DEAD_MIN :
                                (data > sby_pkg::ST_DEAD_MAX) ? sby_pkg::ST_DEAD_MAX : data);
      end
      int'(sby_pkg::REG_TIMESTAMP): st_load_held.push_back(now + 2);
      ADDR_FORMAT: begin
        if (data[sby_pkg::FORMAT_TIMESTAMP_BIT] != st_format_ts && outstanding() >= BACKLOG_MIN)
          st_cases.sample(ST_FORMAT_TS_BACKLOG);
        st_format_ts = data[sby_pkg::FORMAT_TIMESTAMP_BIT];
      end
      default: ;
    endcase
  endfunction

  // Drops the writes held before this cycle and tells whether one is held from it
  function automatic bit st_held_now(ref longint held[$]);
    while (held.size() > 0 && held[0] < now) void'(held.pop_front());
    return held.size() > 0 && held[0] == now;
  endfunction

  function automatic bit st_pending();
    foreach (st_window[i])
      if (st_window[i].pulse < now && st_window[i].strobe > now &&
          st_window[i].pulse >= st_last_clearing)
        return 1;
    return 0;
  endfunction

  function automatic bit st_due_now();
    foreach (st_window[i])
      if (st_window[i].strobe == now && st_window[i].pulse >= st_last_clearing) return 1;
    return 0;
  endfunction

  function automatic bit st_pulse_now();
    for (int g = 0; g < COLUMN_GROUPS; g++)
      if (st_groups[g] && tb_top.hit_or[g*GROUP_CCOLS+:GROUP_CCOLS] != 0) return 1;
    return 0;
  endfunction

  // New candidates of the C predictor, against the one before them
  function automatic void st_new_candidates();
    st_candidate_t candidate;
    st_candidate_t previous;
    int tag;
    int ts;
    if (sby_st_num_candidates() < st_model_seen) st_model_seen = 0;
    for (; st_model_seen < sby_st_num_candidates(); st_model_seen++) begin
      void'(sby_st_get_candidate(st_model_seen, candidate.pulse, candidate.strobe, tag, ts));
      candidate.dead = st_dead;
      if (candidate.strobe - candidate.pulse == sby_pkg::ST_DELAY_MIN) st_cases.sample(ST_DELAY_MIN);
      if (candidate.strobe - candidate.pulse == sby_pkg::ST_DELAY_MAX) st_cases.sample(ST_DELAY_MAX);
      if (st_window.size() > 0) begin
        previous = st_window[$];
        if (candidate.pulse - previous.pulse == longint'(previous.dead) + 1)
          st_cases.sample(ST_NEXT_AT_DEAD_EDGE);
        if (st_pulse_cycle.exists(previous.pulse + longint'(previous.dead)) &&
            previous.pulse + longint'(previous.dead) < candidate.pulse)
          st_cases.sample(ST_PULSE_AT_DEAD_END);
      end
      st_window.push_back(candidate);
    end
    while (st_window.size() > 1 && st_window[0].strobe < now) void'(st_window.pop_front());
  endfunction

  function automatic void monitor_self_trigger();
    bit command_now = 1'b0;
    bit self_strobe;
    if (!i_rst_n) begin
      st_trig_held.delete();
      st_delay_held.delete();
      st_dead_held.delete();
      st_load_held.delete();
      st_dead_value.delete();
      st_groups_value.delete();
      st_dead = sby_pkg::RST_SELF_TRIG_DEAD;
      st_groups = '1;
      st_format_ts = 1'b0;
      st_clear_backlog = 0;
      st_last_clearing = now;
      st_window.delete();
      st_pulse_cycle.delete();
      return;
    end
    if (st_held_now(st_dead_held)) begin
      st_dead = st_dead_value[$];
      st_last_clearing = now;
    end
    if (st_pulse_now()) st_pulse_cycle[now] = 1'b1;
    if (st_pulse_cycle.exists(now - ST_PULSE_HISTORY)) st_pulse_cycle.delete(now - ST_PULSE_HISTORY);
    st_new_candidates();

    foreach (trigger_due[i]) if (trigger_due[i] == now) command_now = 1'b1;
    self_strobe = i_mat_trig && !command_now;
    if (st_held_now(st_load_held)) begin
      if (i_mat_trig) st_cases.sample(ST_LOAD_WITH_STROBE);
      if (st_pending()) st_cases.sample(ST_LOAD_WITH_PENDING);
    end
    if (st_held_now(st_delay_held)) begin
      if (st_pending()) st_cases.sample(ST_DELAY_WRITE_PENDING);
      st_last_clearing = now;
    end
    if (st_held_now(st_trig_held)) begin
      if (st_pulse_cycle.exists(now - 1)) st_cases.sample(ST_PULSE_BEFORE_WRITE);
      if (st_pulse_cycle.exists(now)) st_cases.sample(ST_PULSE_IN_WRITE);
      st_groups = st_groups_value[$];
      st_last_clearing = now;
    end
    if (self_strobe && i_mat_clear) st_cases.sample(ST_STROBE_WITH_CLEAR);
    if (self_strobe && !i_mat_clear && sby_dec_num_events() < st_clear_backlog)
      st_cases.sample(ST_STROBE_IN_DRAIN);
    if (self_strobe && link_code != 0) st_cases.sample(ST_STROBE_IN_LINK_TEST);
    if (command_now && st_due_now()) begin
      if (i_mat_trig) st_cases.sample(ST_COMMAND_WITH_DUE);
      else st_cases.sample(ST_TWO_REFUSED);
    end
    if (i_mat_clear) st_clear_backlog = sb.accepted.size();
  endfunction

  // The last stream is decoded when the test ends, after the last clock edge
  final monitor_transactions();

  // AGGREGATION INPUT
  // Filter outcomes are sampled at the input ports while the AGG_CTRL bit is
  // set, and at the lanes for forwarded blocks. Drop reasons come from the
  // scoreboard's walk of each input after its check, and the own share and
  // the chip-ID-off drain from the dealt sequence.
  typedef enum int {
    AGG_IDLE_DROPPED,
    AGG_DATA_FORWARDED,
    AGG_READBACK_FORWARDED,
    AGG_MARKER_FORWARDED,
    AGG_TEST_START,
    AGG_PATTERN_DROPPED,
    AGG_UNKNOWN_COUNTED,
    AGG_DROPPED_FULL,
    AGG_DROPPED_CHIPID_OFF,
    AGG_DROPPED_OUR_CHIP_ID,
    AGG_DROPPED_TO_STREAM_START,
    AGG_CUT,
    AGG_OWN_SHARE,
    AGG_CHIPID_OFF_DRAIN
  } agg_case_e;

  covergroup agg_cases_cg with function sample (agg_case_e kind, int input_number);
    kind: coverpoint kind {
      bins idle_dropped = {AGG_IDLE_DROPPED};
      bins data_forwarded = {AGG_DATA_FORWARDED};
      bins readback_forwarded = {AGG_READBACK_FORWARDED};
      bins marker_forwarded = {AGG_MARKER_FORWARDED};
      bins test_start = {AGG_TEST_START};
      bins pattern_dropped = {AGG_PATTERN_DROPPED};
      bins unknown_counted = {AGG_UNKNOWN_COUNTED};
      bins dropped_full = {AGG_DROPPED_FULL};
      bins dropped_chipid_off = {AGG_DROPPED_CHIPID_OFF};
      bins dropped_our_chip_id = {AGG_DROPPED_OUR_CHIP_ID};
      bins dropped_to_stream_start = {AGG_DROPPED_TO_STREAM_START};
      bins cut = {AGG_CUT};
      bins own_share = {AGG_OWN_SHARE};
      bins chipid_off_drain = {AGG_CHIPID_OFF_DRAIN};
    }
    input_number: coverpoint input_number {
      bins number[] = {[0 : AGG_INPUTS - 1]}; bins none = {-1};
    }
  endgroup

  agg_cases_cg agg_cases = new();
  bit agg_in_test[AGG_INPUTS];
  int agg_drops_seen = 0;
  int agg_data_seen = 0;
  int agg_turns_seen = 0;
  int agg_drain_seen = 0;

  function automatic void monitor_aggregation();
    logic [7:0] block_type;
    int enables = sb.value_at(ADDR_AGG_CTRL, cycle);
    for (int n = 0; n < AGG_INPUTS; n++) begin
      if (!i_rst_n) agg_in_test[n] = 0;
      if (!i_rst_n || !i_agg_valid[n] || !enables[n]) continue;
      block_type = i_agg_data[n][63:56];
      // The package's type codes, not this module's block kinds of the same names
      if (i_agg_ctrl[n]) begin
        if (block_type == 8'(sby_tb_pkg::BLOCK_IDLE)) agg_cases.sample(AGG_IDLE_DROPPED, n);
        else if (block_type == 8'(sby_tb_pkg::BLOCK_TEST_START)) begin
          agg_cases.sample(AGG_TEST_START, n);
          agg_in_test[n] = 1;
        end else if (block_type == 8'(sby_tb_pkg::BLOCK_FORMAT)) agg_in_test[n] = 0;
        else if (block_type != 8'(sby_tb_pkg::BLOCK_READBACK))
          agg_cases.sample(AGG_UNKNOWN_COUNTED, n);
      end else if (agg_in_test[n]) begin
        agg_cases.sample(AGG_PATTERN_DROPPED, n);
      end else if (i_agg_data[n][63] && reasm.fmt.chipid_en &&
                   i_agg_data[n][62:61] == reasm.fmt.chip_id) begin
        // A neighbor's own streams never carry our chip ID, so only the
        // tests' injected ones land here.
        agg_cases.sample(AGG_DROPPED_OUR_CHIP_ID, n);
      end
    end
    for (int l = 0; l < LANE_PORTS; l++) begin
      if (!i_rst_n || !i_lane_valid[l] || !i_lane_ready[l] || !i_lane_ctrl[l]) continue;
      block_type = i_lane_data[l][63:56];
      if (block_type == 8'(BLOCK_CUT)) agg_cases.sample(AGG_CUT, int'(i_lane_data[l][1:0]));
      if (block_type[7:4] inside {4'h9, 4'hA, 4'hB} &&
          block_type[3:0] == 4'(sby_tb_pkg::BLOCK_READBACK))
        agg_cases.sample(AGG_READBACK_FORWARDED, int'(block_type[7:4]) - 9);
      if (block_type[7:4] inside {4'h9, 4'hA, 4'hB} &&
          block_type[3:0] == 4'(sby_tb_pkg::BLOCK_FORMAT))
        agg_cases.sample(AGG_MARKER_FORWARDED, int'(block_type[7:4]) - 9);
    end
    sample_agg_logs();
  endfunction

  // The scoreboard logs the drops when it checks an input at the end of a
  // test, after the last clock edge, so the logs are read once more then.
  function automatic void sample_agg_logs();
    for (; agg_drops_seen < sb.agg_drop_log.size(); agg_drops_seen++)
    agg_cases.sample(agg_case_e'(int'(AGG_DROPPED_FULL) + sb.agg_drop_log[agg_drops_seen]), -1);
    for (; agg_data_seen < reasm.agg_data_dealt; agg_data_seen++)
    agg_cases.sample(AGG_DATA_FORWARDED, -1);
    for (; agg_turns_seen < reasm.agg_own_turns; agg_turns_seen++)
    agg_cases.sample(AGG_OWN_SHARE, -1);
    for (; agg_drain_seen < reasm.agg_drain_blocks; agg_drain_seen++)
    agg_cases.sample(AGG_CHIPID_OFF_DRAIN, -1);
  endfunction

  final sample_agg_logs();

  // UNITS BUSY AT A CLEAR
  // Sampled in the cycle in which the units see the clear, from the
  // handshakes between the unit instances of sby_top. These are the only
  // points that look inside the design, and the netlist does not keep them.
  // The column buses count as busy while a probe is owed or a read is open.
  localparam int CLEAR_STAGES = 15;

  typedef enum int {
    STAGE_TRIGGER_TABLE,
    STAGE_COLUMN_BUSES,
    STAGE_SEQUENCER_WRITE,
    STAGE_EOC_ENTRIES,
    STAGE_BUILDER,
    STAGE_ENCODER_SKID,
    STAGE_ENCODER,
    STAGE_PACKER,
    STAGE_ASSEMBLER_SKID,
    STAGE_ASSEMBLER,
    STAGE_SPLITTER_SKID,
    STAGE_SPLITTER,
    STAGE_DISTRIBUTOR_SKID,
    STAGE_DISTRIBUTOR,
    STAGE_FRAMERS
  } clear_stage_e;

  covergroup clear_stages_cg with function sample (clear_stage_e stage);
    stage: coverpoint stage {
      bins trigger_table = {STAGE_TRIGGER_TABLE};
      bins column_buses = {STAGE_COLUMN_BUSES};
      bins sequencer_write = {STAGE_SEQUENCER_WRITE};
      bins eoc_entries = {STAGE_EOC_ENTRIES};
      bins builder = {STAGE_BUILDER};
      bins encoder_skid = {STAGE_ENCODER_SKID};
      bins encoder = {STAGE_ENCODER};
      bins packer = {STAGE_PACKER};
      bins assembler_skid = {STAGE_ASSEMBLER_SKID};
      bins assembler = {STAGE_ASSEMBLER};
      bins splitter_skid = {STAGE_SPLITTER_SKID};
      bins splitter = {STAGE_SPLITTER};
      bins distributor_skid = {STAGE_DISTRIBUTOR_SKID};
      bins distributor = {STAGE_DISTRIBUTOR};
      bins framers = {STAGE_FRAMERS};
    }
  endgroup

  clear_stages_cg clear_stages = new();

  string clear_stage_names[CLEAR_STAGES] = '{
      "trigger_table",
      "column_buses",
      "sequencer_write",
      "eoc_entries",
      "builder",
      "encoder_skid",
      "encoder",
      "packer",
      "assembler_skid",
      "assembler",
      "splitter_skid",
      "splitter",
      "distributor_skid",
      "distributor",
      "framers"
  };
  logic [CLEAR_STAGES-1:0] clear_busy_record[$];  // per clear, the stages busy at it
  longint clear_cycle_record[$];
  logic previous_clear = 1'b0;

`ifndef SBY_NETLIST
  function automatic logic [CLEAR_STAGES-1:0] stages_busy();
    logic [CLEAR_STAGES-1:0] busy = '0;
    busy[STAGE_TRIGGER_TABLE] = tb_top.u_dut.in_flight != 0;
    foreach (probe_itagl[c]) if (probe_itagl[c].size() > 0) busy[STAGE_COLUMN_BUSES] = 1'b1;
    foreach (read_column[g]) if (read_column[g] >= 0) busy[STAGE_COLUMN_BUSES] = 1'b1;
    busy[STAGE_SEQUENCER_WRITE] = |tb_top.u_dut.eoc_wr_valid;
    busy[STAGE_EOC_ENTRIES] = |tb_top.u_dut.ent_valid;
    busy[STAGE_BUILDER] = tb_top.u_dut.build_valid;
    busy[STAGE_ENCODER_SKID] = tb_top.u_dut.enc_in_valid;
    busy[STAGE_ENCODER] = tb_top.u_dut.enc_valid;
    busy[STAGE_PACKER] = tb_top.u_dut.pack_valid;
    busy[STAGE_ASSEMBLER_SKID] = tb_top.u_dut.asm_in_valid;
    busy[STAGE_ASSEMBLER] = tb_top.u_dut.chunk_valid;
    busy[STAGE_SPLITTER_SKID] = tb_top.u_dut.split_in_valid;
    busy[STAGE_SPLITTER] = tb_top.u_dut.block_valid;
    busy[STAGE_DISTRIBUTOR_SKID] = tb_top.u_dut.dist_in_valid;
    busy[STAGE_DISTRIBUTOR] = |tb_top.u_dut.fr_valid;
    busy[STAGE_FRAMERS] = !(&tb_top.u_dut.fr_empty);
    return busy;
  endfunction

  always @(posedge tb_top.smp) begin
    logic [CLEAR_STAGES-1:0] busy;
    if (i_rst_n && tb_top.u_dut.clear && !previous_clear) begin
      busy = stages_busy();
      clear_busy_record.push_back(busy);
      clear_cycle_record.push_back(cycle);
      for (int s = 0; s < CLEAR_STAGES; s++) if (busy[s]) clear_stages.sample(clear_stage_e'(s));
    end
    previous_clear = i_rst_n && tb_top.u_dut.clear;
  end
`endif

  // CYCLE-LEVEL COVER PROPERTIES
  logic [COLUMN_GROUPS-1:0] group_answer;
  logic [COLUMN_GROUPS-1:0] group_beat;
  always_comb begin
    for (int g = 0; g < COLUMN_GROUPS; g++) begin
      group_answer[g] = |i_col_stat_valid[g*GROUP_CCOLS+:GROUP_CCOLS];
      group_beat[g]   = |i_col_beat_valid[g*GROUP_CCOLS+:GROUP_CCOLS];
    end
  end

  sync_first_after_reset :
  cover property (@(posedge i_clk) !i_rst_n ##1 (i_rst_n && i_cmd == sby_tb_pkg::SYMBOL_SYNC));

  command_second_after_reset :
  cover property (@(posedge i_clk) !i_rst_n ##1 (i_rst_n && i_cmd == sby_tb_pkg::SYMBOL_SYNC) ##1
      (i_cmd == sby_tb_pkg::SYMBOL_READ || i_cmd == sby_tb_pkg::SYMBOL_TRIGGER || i_cmd == sby_tb_pkg::SYMBOL_WRITE));

  command_straddles_reset :
  cover property (@(posedge i_clk) (!i_rst_n && i_cmd != sby_tb_pkg::SYMBOL_IDLE) ##1
      (i_rst_n && i_cmd[7:4] == 4'h4));

  block_first_after_reset :
  cover property (@(posedge i_clk) !i_rst_n ##1 (i_rst_n && i_lane_valid[0] && i_lane_ready[0]));

  strobe_with_clear :
  cover property (@(posedge i_clk) i_rst_n && i_mat_trig && i_mat_clear);

  answer_and_beat_in_group :
  cover property (@(posedge i_clk) i_rst_n && (group_answer & group_beat) != 0);
endmodule

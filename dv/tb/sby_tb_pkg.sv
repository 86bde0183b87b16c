package sby_tb_pkg;

  // C REFERENCE MODEL
  import "DPI-C" function void sby_enc_stream_begin(
    input int tree,
    input int tot_en,
    input int chipid_en,
    input int chip_id,
    input int hit_limit
  );
  import "DPI-C" function void sby_enc_event_begin(input int tag);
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
  import "DPI-C" function void sby_dec_reset();
  import "DPI-C" function void sby_dec_format(
    input int tree,
    input int tot_en,
    input int chipid_en
  );
  import "DPI-C" function int sby_dec_block(input bit [63:0] block);
  import "DPI-C" function void sby_dec_flush();
  import "DPI-C" function int sby_dec_num_events();
  import "DPI-C" function void sby_dec_get_event(
    input  int ev,
    output int tag,
    output int truncated,
    output int num_regions,
    output int stream,
    output int first_in_stream
  );
  import "DPI-C" function void sby_dec_get_region(
    input int ev,
    input int r,
    output int ccol,
    output int qrow,
    output int hitmap,
    output bit [63:0] tot
  );
  import "DPI-C" function int sby_dec_num_streams();
  import "DPI-C" function void sby_dec_get_stream(
    input  int s,
    output int num_events,
    output int num_blocks,
    output int payload_bits
  );
  import "DPI-C" function int sby_dec_num_parsed();
  import "DPI-C" function void sby_dec_get_parsed(
    input int index,
    output int ev,
    output int ccol,
    output int qrow,
    output int hitmap,
    output bit [63:0] tot
  );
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
  import "DPI-C" function void sby_dec_format_ts(
    input int tree,
    input int tot_en,
    input int chipid_en,
    input int ts_en
  );
  import "DPI-C" function int sby_dec_get_event_ts(input int ev);
  import "DPI-C" function int sby_dec_stream_ts_en(input int s);
  import "DPI-C" function void sby_st_init();
  import "DPI-C" function int sby_st_step(
    input longint cycle,
    input int rst_n,
    input longint hit_or,
    input int enable,
    input int groups,
    input int delay,
    input int dead,
    input int st_written,
    input int ts_load,
    input int ts_value
  );
  import "DPI-C" function int sby_st_num_candidates();
  import "DPI-C" function int sby_st_get_candidate(
    input int index,
    output longint pulse,
    output longint strobe,
    output int tag,
    output int ts
  );
  import "DPI-C" function int sby_st_find(
    input int tag,
    input int ts,
    input int from
  );
  import "DPI-C" function int sby_st_timestamp(input longint cycle);
  import "DPI-C" function int sby_st_event_ts(
    input longint cycle,
    input int delay
  );
  import "DPI-C" function int sby_st_stored(
    input int addr,
    input int data
  );
  import "DPI-C" function int sby_st_errors();
  import "DPI-C" function void sby_hist_clear();
  import "DPI-C" function void sby_hist_reset();
  import "DPI-C" function int sby_hist_set_first(input int first);
  import "DPI-C" function int sby_hist_count(
    input int ccol,
    input int qrow,
    input int hitmap,
    input bit [63:0] tot
  );
  import "DPI-C" function int sby_hist_counter(input int sel);
  import "DPI-C" function int sby_hist_regions();
  import "DPI-C" function void sby_hist_write_regions();
  import "DPI-C" function int sby_hist_saturated();
  import "DPI-C" function void sby_link_block(
    input int code,
    input int word,
    input longint index,
    output bit [63:0] block
  );
  import "DPI-C" function void sby_link_start_block(
    input int code,
    input int word,
    output bit [63:0] block
  );
  import "DPI-C" function int sby_link_start_decode(
    input bit [63:0] block,
    output int code,
    output int word
  );
  import "DPI-C" function void sby_link_sync_reset(
    input int slot,
    input int code
  );
  import "DPI-C" function int sby_link_sync_block(
    input int slot,
    input bit [63:0] block,
    output bit [63:0] errors
  );

  // SPECIFICATION CONSTANTS
  localparam int MATRIX_CCOLS = 48;
  localparam int COLUMN_GROUPS = 8;
  localparam int GROUP_CCOLS = 6;
  localparam int MATRIX_QROWS = 192;
  localparam int MATRIX_ROWS = 384;
  localparam int MATRIX_COLS = 384;
  localparam int NUM_ITAGL = 128;
  localparam int LANE_PORTS = 4;
  localparam int EOC_BUFFER_SLOTS = 512;
  localparam int EOC_SHOWN_FREE = 384;  // free slots the watermark can see at most
  localparam int EOC_GROUP_CAPACITY = 396;  // regions a group holds that the builder has not sent on
  localparam int TRIGGERS_IN_FLIGHT = 64;

  localparam byte SYMBOL_IDLE = 8'h6A;
  localparam byte SYMBOL_SYNC = 8'h81;
  localparam byte SYMBOL_TRIGGER = 8'h2B;
  localparam byte SYMBOL_READ = 8'h2D;
  localparam byte SYMBOL_WRITE = 8'h33;
  localparam byte SYMBOL_CLEAR = 8'h35;

  localparam int ADDR_FORMAT = 'h00;
  localparam int ADDR_LANES = 'h01;
  localparam int ADDR_EVENTS_PER_STREAM = 'h02;
  localparam int ADDR_HIT_LIMIT = 'h03;
  localparam int ADDR_COL_TIMEOUT = 'h04;
  localparam int ADDR_EOC_WATERMARK = 'h05;
  localparam int ADDR_SERVICE_PERIOD = 'h06;
  localparam int ADDR_POWER = 'h07;
  localparam int ADDR_LINK_TEST = 'h08;
  localparam int ADDR_LINK_WORD = 'h09;
  localparam int ADDR_HIST_CTRL = 'h0B;
  localparam int ADDR_HIST_FIRST = 'h0C;
  localparam int ADDR_HIST_ADDR = 'h0D;
  localparam int ADDR_HIST_DATA = 'h0E;
  localparam int ADDR_TRIG_ACCEPTED = 'h10;
  localparam int ADDR_TRIG_REFUSED = 'h11;
  localparam int ADDR_EOC_OVERFLOW = 'h12;
  localparam int ADDR_COL_TIMEOUTS = 'h13;
  localparam int ADDR_COL_ERRORS = 'h14;
  localparam int ADDR_HIT_LIMIT_TRUNC = 'h15;
  localparam int ADDR_CMD_ERRORS = 'h16;
  localparam int ADDR_SEU_CORRECTED = 'h17;
  localparam int ADDR_READBACK_DROPPED = 'h18;
  localparam int ADDR_IN_FLIGHT = 'h19;
  localparam int ADDR_CHIP_STATUS = 'h1A;
  localparam int ADDR_HIST_STATUS = 'h1C;
  localparam int ADDR_HIST_REGIONS = 'h1D;
  localparam int ADDR_CHIP_ID_CODE = 'h1F;
  localparam int ADDR_SELF_TRIG = 'h20;
  localparam int ADDR_SELF_TRIG_DELAY = 'h21;
  localparam int ADDR_SELF_TRIG_DEAD = 'h22;
  localparam int ADDR_TIMESTAMP = 'h23;

  localparam int BLOCK_IDLE = 'h01;
  localparam int BLOCK_READBACK = 'h02;
  localparam int BLOCK_FORMAT = 'h03;
  localparam int BLOCK_TEST_START = 'h04;
  localparam int READBACK_SEL_W = 12;  // bits 11:0 of a HIST_DATA read-back block

  // TOT HISTOGRAM
  localparam int HIST_WINDOW = 256;
  localparam int HIST_TOT_BINS = 16;
  localparam int HIST_COUNTERS = HIST_WINDOW * HIST_TOT_BINS;
  localparam int HIST_COUNT_MAX = 4095;
  localparam int HIST_FIRST_LIMIT = MATRIX_CCOLS * MATRIX_QROWS - HIST_WINDOW;  // 8960
  localparam int HIST_ENABLE = 'h1;  // HIST_CTRL
  localparam int HIST_CLEAR = 'h2;  // HIST_CTRL action, reads as 0
  localparam int HIST_BUSY = 'h1;  // HIST_STATUS
  localparam int HIST_SATURATED = 'h2;  // HIST_STATUS

  // SELF-TRIGGERED MODE
  localparam int FORMAT_TIMESTAMP = 'h20;  // FORMAT bit 5, format marker bit 7
  localparam int SELF_TRIG_ENABLE = 'h1;
  localparam int SELF_TRIG_GROUPS_LSB = 8;
  localparam int ST_DELAY_MIN = 4;
  localparam int ST_DELAY_MAX = 1023;
  localparam int ST_DEAD_MIN = 2;
  localparam int ST_DEAD_MAX = 255;
  localparam int TS_MODULUS = 65536;
  localparam int TS_EXTEND_BOUND = 32768;  // pulse to lane, for a receiver to extend the timestamp

  // TYPES
  typedef struct {
    int ccol;
    int qrow;
    int hitmap;
    bit [63:0] tot;
  } sby_tb_region_t;

  // Same bit order as the format marker
  typedef struct packed {
    bit ts_en;
    bit [1:0] lane_code;
    bit [1:0] chip_id;
    bit chipid_en;
    bit tot_en;
    bit tree;
  } sby_tb_format_t;

  localparam sby_tb_format_t RESET_FORMAT = 8'b0_00_00_0_1_0;

  // One beat that a test places on a column in a chosen cycle
  typedef struct {
    longint at;
    int ccol;
    int itagl;
    int qrow;
    int hitmap;
    bit last;
  } sby_tb_extra_beat_t;

  typedef enum int {
    STALL_NONE,
    STALL_STATUS,
    STALL_BEAT,
    STALL_FIRST_BEAT
  } sby_tb_stall_e;

  typedef enum int {
    BEAT_ERROR_NONE,
    BEAT_ERROR_SECOND_COLUMN,  // the same beat also on another column of the group
    BEAT_ERROR_REPEAT_QROW,  // the beat is sent twice
    BEAT_ERROR_WRONG_ITAG  // an extra beat with another ITAGL
  } sby_tb_beat_error_e;

  // RUN STATE
  string test_name = "unnamed";
  longint cycle = 0;
  longint last_activity = 0;
  bit lane_pd_now[4];
  longint max_cycles = 3_000_000;
  longint idle_limit = 100_000;
  longint blocks_taken = 0;  // every block the serializers took, idle ones too
  int overlap_cycles = 0;  // cycles with a status answer and a beat in one group
  int aborts_seen = 0;
  bit hist_model_on = 0;  // regions decoded from the stream count into the C histogram

  // Stimulus knobs
  int col_extra_latency = 0;  // random extra cycles on top of the nominal two
  int col_gap_percent = 0;  // chance of a gap cycle between two beats
  int ser_stall_percent = 0;  // chance of a skipped serializer slot
  bit ser_hold = 0;  // every serializer holds ready low
  bit [LANE_PORTS-1:0] ser_hold_lane = '0;  // these serializers hold ready low
  int stall_use = -1;  // trigger index (in the epoch) whose column stalls
  int stall_ccol = 0;
  sby_tb_stall_e stall_kind = STALL_NONE;
  int stall_cycles = 0;
  int beat_error_use = -1;  // trigger index with one bus error, at the second beat of a read
  sby_tb_beat_error_e beat_error_kind = BEAT_ERROR_NONE;
  int stray_beat_ccol = 0;  // gets a copy of its group's beat in stray_beat_cycle
  longint stray_beat_cycle = -1;
  longint stray_beat_sent = -1;  // cycle the copy went out
  int hold_status_use = -1;  // trigger index whose status answer on hold_status_ccol waits
  int hold_status_ccol = 0;
  longint hold_status_until = 0;  // first cycle the held answer may be seen
  longint beat_cycle[MATRIX_CCOLS];  // last cycle with a region beat, per column
  longint probe_cycle[MATRIX_CCOLS];  // last probe seen, per column
  longint read_cycle[MATRIX_CCOLS];  // last read seen, per column
  longint abort_cycle[MATRIX_CCOLS];  // last abort seen, per column
  longint burst_cycle = -1;  // cycle of a burst of bus errors in burst_group
  int burst_group = 0;
  int burst_status_itagl = 0;  // ITAGL of the stray status answers
  bit burst_beats = 0;  // the burst also copies the read column's beat to the others
  int burst_errors = 0;  // answers and beats the burst put on the bus
  int gap_beat_use = -1;  // trigger index whose read gets one beat with gap_beat_itagl in a gap
  int gap_beat_ccol = 0;
  int gap_beat_after = 1;  // beats of the read before that gap
  int gap_beat_itagl = 0;
  longint gap_beat_sent = -1;  // cycle the beat went out
  bit launch_through_clear = 0;  // beats due in the two cycles after o_mat_clear still arrive
  int launched_beats = 0;  // beats sent that way
  sby_tb_extra_beat_t extra_beats[$];  // in cycle order
  bit ser_ready_after_reset = 0;  // lane 0 is ready in the first cycle after a reset
  longint ser_ready_taken = -1;  // cycle lane 0 took a block on that forced ready
  int first_block_lane = -1;  // lane of the first block of the epoch other than idle

  // CLOCK-ENABLED FLOPS
  `include "sby_flop_counts.svh"
  longint power_from = -1;  // first sampled cycle
  longint power_to = -1;  // first cycle past the window
  longint power_cycles = 0;
  longint branch_on_cycles[$size(SBY_BRANCH_FLOPS)];

  // COMMAND SYMBOLS WAITING FOR THE DRIVER
  byte cmd_symbols[$];
  bit cmd_rst_n[$];  // reset input for the same cycle
  bit cmd_locked = 0;  // decoder state predicted by the driver
  int cmd_errors = 0;  // command errors predicted by the driver

  function automatic void cmd_raw(byte symbol);
    cmd_symbols.push_back(symbol);
    cmd_rst_n.push_back(1'b1);
  endfunction

  function automatic void cmd_idle(int count);
    for (int i = 0; i < count; i++) cmd_raw(SYMBOL_IDLE);
  endfunction

  function automatic void cmd_sync();
    cmd_raw(SYMBOL_SYNC);
  endfunction

  function automatic void cmd_clear();
    cmd_raw(SYMBOL_CLEAR);
  endfunction

  function automatic void cmd_nibbles(int value, int count);
    for (int i = count - 1; i >= 0; i--) cmd_raw(byte'('h40 | ((value >> (4 * i)) & 'hF)));
  endfunction

  function automatic void cmd_trigger(int tag);
    cmd_raw(SYMBOL_TRIGGER);
    cmd_nibbles(tag, 2);
  endfunction

  function automatic void cmd_read(int addr);
    cmd_raw(SYMBOL_READ);
    cmd_nibbles(addr, 2);
  endfunction

  function automatic void cmd_write(int addr, int data);
    cmd_raw(SYMBOL_WRITE);
    cmd_nibbles(addr, 2);
    cmd_nibbles(data, 4);
  endfunction

  // Reset low for the given cycles, then high from the next symbol on
  function automatic void cmd_reset(int cycles, byte symbol = SYMBOL_IDLE);
    for (int i = 0; i < cycles; i++) begin
      cmd_symbols.push_back(symbol);
      cmd_rst_n.push_back(1'b0);
    end
  endfunction

  function automatic void tb_fail(string reason);
    $display("TEST %s FAIL: %s", test_name, reason);
    $fatal(1);
  endfunction

  function automatic int popcount16(int value);
    int count = 0;
    for (int i = 0; i < 16; i++) count += value[i];
    return count;
  endfunction

  function automatic int lanes_of_code(bit [1:0] code);
    return (code == 0) ? 1 : (code == 1) ? 2 : 4;
  endfunction

  function automatic string fmt_str(sby_tb_format_t fmt);
    return $sformatf(
        "tree=%0d tot=%0d chipid_en=%0d chip_id=%0d lanes=%0d ts=%0d",
        fmt.tree,
        fmt.tot_en,
        fmt.chipid_en,
        fmt.chip_id,
        lanes_of_code(
            fmt.lane_code
        ),
        fmt.ts_en
    );
  endfunction

  `include "sby_tb_rng.svh"
  `include "sby_tb_trigger.svh"
  `include "sby_tb_hit_set.svh"
  `include "sby_tb_hit_gen.svh"
  `include "sby_tb_drain.svh"
  `include "sby_tb_link_monitor.svh"

  sby_tb_link_monitor link = new();

  `include "sby_tb_scoreboard.svh"

sby_tb_rng timing_rng = new(1);
  sby_tb_scoreboard sb = new();

  `include "sby_tb_reassembler.svh"

sby_tb_reassembler reasm = new();

  // Closes the checks of one reset epoch and starts the next
  function automatic void tb_epoch_end(bit final_check);
    if (final_check) reasm.check_empty();
    sb.check_epoch(final_check);
    sb.reset_epoch();
    reasm.reset();
    link.reset();
  endfunction

endpackage

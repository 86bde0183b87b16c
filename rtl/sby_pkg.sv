// Types, widths, field codes and register map shared by every Sibuyan-ROC unit.
package sby_pkg;

  // MATRIX GEOMETRY
  localparam int unsigned NUM_CCOL = 48;
  localparam int unsigned NUM_GROUPS = 8;
  localparam int unsigned CCOL_PER_GROUP = 6;
  localparam int unsigned NUM_QROW = 192;
  localparam int unsigned CCOL_W = 6;  // stream ccol, 1 to 48
  localparam int unsigned GCOL_W = 3;  // column within a group, 0 to 5
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned QROW_W = 8;
  localparam int unsigned HITMAP_W = 16;  // bit i is pixel (i / 8, i % 8)
  localparam int unsigned TOT_W = 4;
  localparam int unsigned TOTS_W = 64;  // nibble i is the ToT of pixel i
  localparam int unsigned COL_ERRORS_W = 4;  // 0 to 12 answers and beats dropped per group

  // TAGS
  localparam int unsigned TAG_W = 8;  // trigger tag, carried by the stream
  localparam int unsigned ITAG_W = 6;  // internal tag, never in the stream
  localparam int unsigned ITAGL_W = 7;  // ITAG with its lap bit on top
  localparam int unsigned MAX_IN_FLIGHT = 64;
  localparam int unsigned IN_FLIGHT_W = 7;
  localparam int unsigned SEU_COUNT_W = 7;  // 0 to 66 trigger manager registers repaired

  // COMMAND SYMBOLS
  localparam logic [7:0] SYM_IDLE = 8'h6A;
  localparam logic [7:0] SYM_SYNC = 8'h81;
  localparam logic [7:0] SYM_TRIG = 8'h2B;
  localparam logic [7:0] SYM_RD = 8'h2D;
  localparam logic [7:0] SYM_WR = 8'h33;
  localparam logic [7:0] SYM_CLR = 8'h35;
  localparam logic [3:0] SYM_DATA_HI = 4'h4;  // data symbol is 8'h4N, nibble N
  localparam int unsigned REG_ADDR_W = 8;
  localparam int unsigned REG_DATA_W = 16;

  // STREAM FIELDS
  localparam int unsigned BLOCK_W = 64;
  localparam int unsigned PAYLOAD_W = 63;
  localparam int unsigned PAYLOAD_CHIPID_W = 61;
  localparam int unsigned CHIPID_W = 2;
  localparam int unsigned CHUNK_LEN_W = 6;
  localparam int unsigned ITAG_FIELD_W = 11;  // 3'b111 + trigger tag
  localparam logic [2:0] ITAG_FIELD_PREFIX = 3'b111;
  localparam logic [CCOL_W-1:0] CCOL_END = 6'd0;  // zero padding ends a stream
  localparam logic [CCOL_W-1:0] CCOL_TRUNC = 6'd55;  // truncated-event marker
  localparam int unsigned HMAP_CODE_W = 30;
  localparam int unsigned HMAP_LEN_W = 5;
  localparam int unsigned TOT_LEN_W = 7;
  localparam int unsigned REGION_REC_MAX_W = 110;

  // LANES AND CONTROL BLOCKS
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned LANE_CODE_W = 2;
  localparam logic [1:0] LANES_1 = 2'd0;
  localparam logic [1:0] LANES_2 = 2'd1;
  localparam logic [1:0] LANES_4 = 2'd2;
  localparam logic [7:0] CTRL_IDLE = 8'h01;
  localparam logic [7:0] CTRL_READBACK = 8'h02;
  localparam logic [7:0] CTRL_FORMAT = 8'h03;
  localparam logic [7:0] CTRL_TEST_START = 8'h04;
  localparam int unsigned READBACK_DEPTH = 4;
  localparam int unsigned SERDES_PERIOD = 4;

  // LINK TEST PATTERNS
  localparam int unsigned LINK_CODE_W = 3;
  localparam int unsigned LINK_WORD_W = 16;
  localparam logic [2:0] LINK_OFF = 3'd0;
  localparam logic [2:0] LINK_PRBS7 = 3'd1;
  localparam logic [2:0] LINK_PRBS15 = 3'd2;
  localparam logic [2:0] LINK_PRBS23 = 3'd3;
  localparam logic [2:0] LINK_PRBS31 = 3'd4;
  localparam logic [2:0] LINK_CLOCK = 3'd5;
  localparam logic [2:0] LINK_FIXED = 3'd6;
  localparam logic [2:0] LINK_COUNTER = 3'd7;
  localparam int unsigned LINK_INJECT_BIT = 3;  // LINK_TEST write action, reads as 0
  localparam int unsigned PRBS_MAX_W = 31;
  localparam int unsigned START_CODE_LSB = 16;  // start block bits 18:16 code, 15:0 word
  localparam logic [BLOCK_W-1:0] LINK_CLOCK_BLOCK = {(BLOCK_W / 2) {2'b10}};

  // EOC BUFFER
  localparam int unsigned EOC_ROWS = 256;
  localparam int unsigned EOC_ADDR_W = 8;
  localparam int unsigned EOC_ROW_W = 192;
  localparam int unsigned EOC_MACROS = 3;
  localparam int unsigned EOC_MACRO_W = 64;
  localparam int unsigned EOC_SLOTS = 2 * EOC_ROWS;
  localparam int unsigned EOC_FREE_W = 10;  // 0 to 512 free region slots
  localparam int unsigned EOC_VIEW = 4;  // entries shown to the builder
  localparam int unsigned POP_W = 3;  // 0 to 4 entries popped per cycle

  // BACK END
  localparam int unsigned BEAT_SLOTS = 4;
  localparam int unsigned EPS_W = 5;  // events per stream, 1 to 16
  localparam int unsigned MAX_EPS = 16;
  localparam int unsigned HIT_LIMIT_W = 16;

  // TOT HISTOGRAM
  localparam int unsigned HIST_ROWS = 256;  // regions in the window
  localparam int unsigned HIST_ROW_W = 8;
  localparam int unsigned HIST_BINS = 16;  // one per ToT value
  localparam int unsigned HIST_BIN_W = 4;
  localparam int unsigned HIST_CNT_W = 12;
  localparam logic [HIST_CNT_W-1:0] HIST_CNT_MAX = '1;
  localparam int unsigned HIST_INC_W = 5;  // 0 to 16 pixels of one ToT in a region
  localparam int unsigned HIST_DATA_W = HIST_BINS * HIST_CNT_W;  // one SRAM row, 192 bits
  localparam int unsigned HIST_SEL_W = HIST_ROW_W + HIST_BIN_W;  // HIST_ADDR, row above bin
  localparam int unsigned REGION_W = 14;  // region number, (ccol - 1) x 192 + qrow
  localparam int unsigned HIST_FIRST_MAX = NUM_CCOL * NUM_QROW - HIST_ROWS;  // 8960
  localparam int unsigned HIST_CTRL_ENABLE_BIT = 0;
  localparam int unsigned HIST_CTRL_CLEAR_BIT = 1;  // action, reads as 0
  localparam int unsigned HIST_STATUS_BUSY_BIT = 0;
  localparam int unsigned HIST_STATUS_SATURATED_BIT = 1;

  // SELF-TRIGGERED MODE
  localparam int unsigned TS_W = 16;  // event timestamp, clock cycles
  localparam int unsigned ST_RING = 1024;  // delay ring, one bit per cycle
  localparam int unsigned ST_DELAY_W = 10;
  localparam int unsigned ST_DELAY_MIN = 4;  // port register, ring, due flop, strobe
  localparam int unsigned ST_DELAY_MAX = 1023;
  localparam int unsigned ST_DEAD_W = 8;
  localparam int unsigned ST_DEAD_MIN = 2;
  localparam int unsigned ST_DEAD_MAX = 255;
  localparam int unsigned SELF_TRIG_ENABLE_BIT = 0;
  localparam int unsigned SELF_TRIG_GROUPS_LSB = 8;  // bits 15:8, one per column group
  localparam int unsigned FORMAT_TIMESTAMP_BIT = 5;

  // AGGREGATION INPUT
  localparam int unsigned NUM_AGG = 3;  // neighbor inputs
  localparam int unsigned AGG_W = 2;  // input number
  localparam int unsigned AGG_FIFO_DEPTH = 8;
  localparam logic [7:0] CTRL_CUT = 8'h05;  // bits 1:0 the input number
  localparam logic [7:0] CTRL_AGG_BASE = 8'h80;  // forwarded type 8'h80 + 16 x (n + 1) + type
  localparam int unsigned CTRL_TYPE_LSB = 56;  // bits 63:56 of a control block
  localparam int unsigned NS_BIT = 63;

  // REGISTER MAP
  localparam logic [7:0] REG_FORMAT = 8'h00;
  localparam logic [7:0] REG_LANES = 8'h01;
  localparam logic [7:0] REG_EVENTS_PER_STREAM = 8'h02;
  localparam logic [7:0] REG_HIT_LIMIT = 8'h03;
  localparam logic [7:0] REG_COL_TIMEOUT = 8'h04;
  localparam logic [7:0] REG_EOC_WATERMARK = 8'h05;
  localparam logic [7:0] REG_SERVICE_PERIOD = 8'h06;
  localparam logic [7:0] REG_POWER = 8'h07;
  localparam logic [7:0] REG_LINK_TEST = 8'h08;
  localparam logic [7:0] REG_LINK_WORD = 8'h09;
  localparam logic [7:0] REG_HIST_CTRL = 8'h0B;
  localparam logic [7:0] REG_HIST_FIRST = 8'h0C;
  localparam logic [7:0] REG_HIST_ADDR = 8'h0D;
  localparam logic [7:0] REG_HIST_DATA = 8'h0E;
  localparam logic [7:0] REG_TRIG_ACCEPTED = 8'h10;
  localparam logic [7:0] REG_TRIG_REFUSED = 8'h11;
  localparam logic [7:0] REG_EOC_OVERFLOW = 8'h12;
  localparam logic [7:0] REG_COL_TIMEOUTS = 8'h13;
  localparam logic [7:0] REG_COL_ERRORS = 8'h14;
  localparam logic [7:0] REG_HIT_LIMIT_TRUNC = 8'h15;
  localparam logic [7:0] REG_CMD_ERRORS = 8'h16;
  localparam logic [7:0] REG_SEU_CORRECTED = 8'h17;
  localparam logic [7:0] REG_READBACK_DROPPED = 8'h18;
  localparam logic [7:0] REG_IN_FLIGHT = 8'h19;
  localparam logic [7:0] REG_CHIP_STATUS = 8'h1A;
  localparam logic [7:0] REG_HIST_STATUS = 8'h1C;
  localparam logic [7:0] REG_HIST_REGIONS = 8'h1D;
  localparam logic [7:0] REG_CHIP_ID_CODE = 8'h1F;
  localparam logic [7:0] REG_SELF_TRIG = 8'h20;
  localparam logic [7:0] REG_SELF_TRIG_DELAY = 8'h21;
  localparam logic [7:0] REG_SELF_TRIG_DEAD = 8'h22;
  localparam logic [7:0] REG_TIMESTAMP = 8'h23;
  localparam logic [7:0] REG_AGG_CTRL = 8'h24;
  localparam logic [7:0] REG_AGG_FORWARDED = 8'h28;  // 8'h28 + n
  localparam logic [7:0] REG_AGG_DROPPED = 8'h2C;  // 8'h2C + n
  localparam logic [7:0] REG_AGG_ERRORS = 8'h30;  // 8'h30 + n
  localparam logic [15:0] CHIP_ID_CODE = 16'h5B01;

  localparam logic [15:0] RST_FORMAT = 16'h0002;  // plain, ToT on, no chip ID
  localparam logic [15:0] RST_LANES = 16'h0000;
  localparam logic [15:0] RST_EVENTS_PER_STREAM = 16'd16;
  localparam logic [15:0] RST_HIT_LIMIT = 16'd0;
  localparam logic [15:0] RST_COL_TIMEOUT = 16'd32;
  localparam logic [15:0] RST_EOC_WATERMARK = 16'd192;
  localparam logic [15:0] RST_SERVICE_PERIOD = 16'd8;
  localparam logic [15:0] RST_POWER = 16'h0001;
  localparam logic [15:0] RST_LINK_TEST = 16'h0000;
  localparam logic [15:0] RST_LINK_WORD = 16'h0000;
  localparam logic [15:0] RST_HIST_CTRL = 16'h0000;
  localparam logic [15:0] RST_HIST_FIRST = 16'h0000;
  localparam logic [15:0] RST_HIST_ADDR = 16'h0000;
  localparam logic [15:0] RST_SELF_TRIG = 16'hFF00;  // off, every group unmasked
  localparam logic [15:0] RST_SELF_TRIG_DELAY = 16'd128;
  localparam logic [15:0] RST_SELF_TRIG_DEAD = 16'd16;
  localparam logic [15:0] RST_TIMESTAMP = 16'h0000;
  localparam logic [15:0] RST_AGG_CTRL = 16'h0000;
  localparam int unsigned MIN_COL_TIMEOUT = 4;

  // CLOCK BRANCHES
  localparam int unsigned BR_SEQ = 0;  // 8 branches, one per group
  localparam int unsigned BR_EOC = 8;  // 8 branches, one per group
  localparam int unsigned BR_BUILDER = 16;
  localparam int unsigned BR_ENCODE = 17;  // hit-map encoder and ToT packer
  localparam int unsigned BR_ASSEMBLER = 18;
  localparam int unsigned BR_SPLITTER = 19;
  localparam int unsigned BR_DISTRIB = 20;
  localparam int unsigned BR_FRAMER = 21;  // 4 branches, one per lane
  localparam int unsigned BR_TRIG_TABLE = 25;
  localparam int unsigned BR_REGS = 26;
  localparam int unsigned BR_HIST = 27;
  localparam int unsigned BR_SELF_TRIG = 28;
  localparam int unsigned BR_AGG_PORT = 29;  // 3 branches, one per input
  localparam int unsigned BR_AGG_FIFO = 32;  // 3 branches, one per input
  localparam int unsigned NUM_BRANCHES = 35;

  // TYPES
  typedef logic [ITAGL_W-1:0] itagl_t;

  // Bits 7:0 of the format marker
  typedef struct packed {
    logic ts_en;
    logic [LANE_CODE_W-1:0] lane_code;
    logic [CHIPID_W-1:0] chip_id;
    logic chipid_en;
    logic tot_en;
    logic tree;
  } sby_fmt_t;

  typedef struct packed {
    sby_fmt_t fmt;
    logic [EPS_W-1:0] events_per_stream;
    logic [HIT_LIMIT_W-1:0] hit_limit;
    logic [7:0] col_timeout;
    logic [EOC_FREE_W-1:0] eoc_watermark;
    logic [7:0] service_period;
    logic gate_en;
  } sby_cfg_t;

  // Link test settings, apart from sby_cfg_t so that the units that take the
  // whole configuration do not see them.
  typedef struct packed {
    logic [LINK_CODE_W-1:0] code;
    logic [LINK_WORD_W-1:0] word;
  } sby_link_cfg_t;

  // Self-trigger settings, voted
  typedef struct packed {
    logic enable;
    logic [NUM_GROUPS-1:0] groups;
    logic [ST_DELAY_W-1:0] delay;
    logic [ST_DEAD_W-1:0] dead;
  } sby_st_cfg_t;

  // Sequencer to EoC buffer, at most one per cycle, never back-pressured.
  typedef struct packed {
    itagl_t itag;
    logic has_region;
    logic [GCOL_W-1:0] gcol;
    logic [QROW_W-1:0] qrow;
    logic [HITMAP_W-1:0] hitmap;
    logic [TOTS_W-1:0] tot;
    logic seg_end;
    logic seg_trunc;
  } sby_eoc_wr_t;

  // EoC buffer to builder. A truncated segment ends with a flag-only entry.
  typedef struct packed {
    itagl_t itag;
    logic flag_only;
    logic [GCOL_W-1:0] gcol;
    logic [QROW_W-1:0] qrow;
    logic [HITMAP_W-1:0] hitmap;
    logic [TOTS_W-1:0] tot;
    logic seg_end;
  } sby_entry_t;

  // One slot of a back-end beat: optional event start, optional region,
  // optional event end, in that order.
  typedef struct packed {
    logic valid;
    logic ev_start;
    logic first_in_stream;
    logic [TAG_W-1:0] tag;
    logic [TS_W-1:0] ts;
    logic has_region;
    logic [CCOL_W-1:0] ccol;
    logic first_in_ccol;
    logic [QROW_W-1:0] qrow;
    logic islast;
    logic isneighbor;
    logic [HITMAP_W-1:0] hitmap;
    logic [TOTS_W-1:0] tot;
    logic ev_end;
    logic ev_trunc;
    logic stream_end;
    logic [HMAP_CODE_W-1:0] hmap_code;  // right-aligned, bit len-1 sent first
    logic [HMAP_LEN_W-1:0] hmap_len;
    logic [TOTS_W-1:0] tot_field;  // right-aligned, bit len-1 sent first
    logic [TOT_LEN_W-1:0] tot_len;
  } sby_slot_t;

  typedef struct packed {
    sby_fmt_t fmt;
    sby_slot_t [BEAT_SLOTS-1:0] slot;
  } sby_beat_t;

  // Payload chunk, left-aligned: data[62] is sent first.
  typedef struct packed {
    sby_fmt_t fmt;
    logic first;
    logic last;
    logic [CHUNK_LEN_W-1:0] len;
    logic [PAYLOAD_W-1:0] data;
  } sby_chunk_t;

  typedef struct packed {
    sby_fmt_t fmt;
    logic first;
    logic last;
    logic [BLOCK_W-1:0] data;
  } sby_block_t;

  // hist_sel is the HIST_ADDR of a HIST_DATA read and zero for any other read.
  typedef struct packed {
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] data;
    logic [HIST_SEL_W-1:0] hist_sel;
  } sby_readback_t;

  // HELPERS
  function automatic logic [2:0] lanes_active(input logic [LANE_CODE_W-1:0] code);
    case (code)
      LANES_1: lanes_active = 3'd1;
      LANES_2: lanes_active = 3'd2;
      default: lanes_active = 3'd4;
    endcase
  endfunction

  // True when ITAG a was allocated before b. Both must lie within one
  // window of 64 in-flight ITAGs, so the distance is 1 to 64.
  function automatic logic itag_older(input itagl_t a, input itagl_t b);
    itagl_t diff;
    diff = b - a;
    itag_older = (diff != '0) && (diff <= itagl_t'(MAX_IN_FLIGHT));
  endfunction

endpackage

// ToT histogram of a 256-region window, counted from the builder's beats.
module sby_tot_hist
  import sby_pkg::*;
#(
    parameter int unsigned ROWS  = HIST_ROWS,  // fewer only for the formal proof
    parameter int unsigned CNT_W = HIST_CNT_W  // narrower only for the formal proof
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_enable,
    input  logic      [  REGION_W-1:0] i_first,
    input  logic                       i_clear,
    input  logic                       i_valid,
    // Only the region fields of each slot are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sby_beat_t                  i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_ready,
    input  logic                       i_rd,
    input  logic      [HIST_SEL_W-1:0] i_rd_sel,
    output logic      [HIST_CNT_W-1:0] o_rd_data,
    output logic                       o_count,
    output logic                       o_saturated,
    output logic                       o_walk_start,
    output logic                       o_busy,
    output logic                       o_clk_req
);

  // SIZES
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned SLOT_W = $clog2(BEAT_SLOTS);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_CNT_W = 2;
  localparam int unsigned OFFSET_W = REGION_W + 1;  // top bit set below the window
  localparam int unsigned SUM_W = ((CNT_W > HIST_INC_W) ? CNT_W : HIST_INC_W) + 1;
  localparam int unsigned DATA_W = HIST_BINS * CNT_W;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  typedef struct packed {
    logic [ROW_W-1:0]    row;
    logic [HITMAP_W-1:0] hitmap;
    logic [TOTS_W-1:0]   tot;
  } region_t;

  typedef logic [HIST_BINS-1:0][CNT_W-1:0] counts_t;
  typedef logic [HIST_BINS-1:0][HIST_INC_W-1:0] incs_t;

  // STATE
  region_t [QUEUE_DEPTH-1:0][BEAT_SLOTS-1:0] queue_region_r;
  logic [QUEUE_DEPTH-1:0][BEAT_SLOTS-1:0] queue_pending_r;  // regions not yet issued
  logic [QUEUE_DEPTH-1:0][BEAT_SLOTS-1:0] queue_pending_nxt;
  logic queue_head_r;
  logic queue_head_nxt;
  logic [QUEUE_CNT_W-1:0] queue_count_r;
  logic [QUEUE_CNT_W-1:0] queue_count_nxt;
  logic ready_r;
  logic ready_nxt;

  logic read_flight_r;  // macro output holds the issued row
  logic read_flight_nxt;
  logic add_valid_r;
  logic add_valid_nxt;
  logic [ROW_W-1:0] add_row_r;
  incs_t add_inc_r;
  counts_t read_counts_r;

  logic write_pending_r;  // sum waits for its write
  logic write_pending_nxt;
  logic last_valid_r;  // sum of the latest region since the walk
  logic last_valid_nxt;
  logic [ROW_W-1:0] last_row_r;
  counts_t last_counts_r;

  logic walk_r;
  logic walk_nxt;
  logic [ROW_W-1:0] walk_row_r;
  logic [ROW_W-1:0] walk_row_nxt;
  logic clear_pending_r;
  logic clear_pending_nxt;

  logic count_r;
  logic count_nxt;
  logic saturated_r;
  logic saturated_nxt;
  logic walk_start_r;
  logic walk_start_nxt;
  logic busy_r;
  logic busy_nxt;

  logic rd_forward_r;  // read answered from the pending sum
  logic [CNT_W-1:0] rd_forward_value_r;
  logic [HIST_BIN_W-1:0] rd_bin_r;

  // HELPERS
  // Offset of a region from the window start, with the top bit set when the
  // region lies below it.
  function automatic logic [OFFSET_W-1:0] window_offset(input logic [CCOL_W-1:0] ccol,
                                                        input logic [QROW_W-1:0] qrow,
                                                        input logic [REGION_W-1:0] first);
    logic [REGION_W-1:0] number;
    number = REGION_W'(ccol - CCOL_W'(1)) * REGION_W'(NUM_QROW) + REGION_W'(qrow);
    window_offset = {1'b0, number} - {1'b0, first};
  endfunction

  function automatic incs_t tot_increments(input logic [HITMAP_W-1:0] hitmap,
                                           input logic [TOTS_W-1:0] tot);
    for (int b = 0; b < HIST_BINS; b++) begin
      tot_increments[b] = '0;
      for (int p = 0; p < HITMAP_W; p++) begin
        tot_increments[b] += HIST_INC_W'(hitmap[p] && (tot[p*TOT_W+:TOT_W] == TOT_W'(b)));
      end
    end
  endfunction

  // WINDOW
  logic [BEAT_SLOTS-1:0] in_window;
  region_t [BEAT_SLOTS-1:0] beat_region;

  always_comb begin
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      logic [OFFSET_W-1:0] offset;
      offset = window_offset(i_beat.slot[s].ccol, i_beat.slot[s].qrow, i_first);
      in_window[s] = i_beat.slot[s].valid && i_beat.slot[s].has_region &&
          (offset < OFFSET_W'(ROWS));
      beat_region[s].row = offset[ROW_W-1:0];
      beat_region[s].hitmap = i_beat.slot[s].hitmap;
      beat_region[s].tot = i_beat.slot[s].tot;
    end
  end

  // INPUT QUEUE
  // A beat with no region in the window is taken and not stored.
  logic take;
  logic store;
  logic queue_tail;
  logic head_valid;

  assign take = i_valid && i_enable && ready_r;
  assign store = take && (in_window != '0);
  assign queue_tail = queue_head_r ^ queue_count_r[0];
  assign head_valid = queue_count_r != '0;

  // FILTER
  // The head beat's regions go to the pipeline in slot order.
  logic [BEAT_SLOTS-1:0] head_pending;
  logic [SLOT_W-1:0] head_slot;
  logic [BEAT_SLOTS-1:0] head_left;
  region_t head_region;
  logic issue;
  logic queue_pop;

  assign head_pending = queue_pending_r[queue_head_r];

  always_comb begin
    head_slot = '0;
    for (int s = BEAT_SLOTS - 1; s >= 0; s--) begin
      if (head_pending[s]) begin
        head_slot = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    head_left = head_pending;
    head_left[head_slot] = 1'b0;
  end

  assign head_region = queue_region_r[queue_head_r][head_slot];
  assign queue_pop   = issue && (head_left == '0);

  always_comb begin
    queue_pending_nxt = queue_pending_r;
    if (issue) begin
      queue_pending_nxt[queue_head_r] = head_left;
    end
    if (store) begin
      queue_pending_nxt[queue_tail] = in_window;
    end
  end

  assign queue_head_nxt  = queue_head_r ^ queue_pop;
  assign queue_count_nxt = queue_count_r + QUEUE_CNT_W'(store) - QUEUE_CNT_W'(queue_pop);

  // PORT SCHEDULE
  // A register read takes the port ahead of the pipeline. A region is issued
  // when the add stage is empty or frees itself without the port, and it goes
  // ahead of a waiting write, which then has the next cycle. The add needs
  // the write of the sum before it, so that at most one sum waits.
  logic port_free;
  logic stage_free;
  logic write_fire;
  logic add_fire;
  logic rd_access;
  logic walk_write;

  assign port_free = !walk_r && !i_rd;
  assign stage_free = !read_flight_r && (!add_valid_r || !write_pending_r);
  assign issue = head_valid && stage_free && port_free;
  assign write_fire = write_pending_r && port_free && !issue;
  assign add_fire = add_valid_r && (!write_pending_r || write_fire);
  assign rd_access = i_rd && !walk_r;
  assign walk_write = walk_r && i_rst_n;

  // SRAM
  logic sram_cs;
  logic sram_we;
  logic [EOC_ADDR_W-1:0] sram_addr;
  logic [HIST_DATA_W-1:0] sram_wdata;
  logic [HIST_DATA_W-1:0] sram_rdata;
  logic [HIST_ROW_W-1:0] rd_row;
  logic [HIST_BIN_W-1:0] rd_bin;

  assign rd_row  = i_rd_sel[HIST_SEL_W-1-:HIST_ROW_W];
  assign rd_bin  = i_rd_sel[HIST_BIN_W-1:0];

  assign sram_cs = walk_write || rd_access || write_fire || issue;
  assign sram_we = walk_write || write_fire;

  always_comb begin
    if (walk_r) begin
      sram_addr = EOC_ADDR_W'(walk_row_r);
    end else if (i_rd) begin
      sram_addr = EOC_ADDR_W'(rd_row);
    end else if (write_fire) begin
      sram_addr = EOC_ADDR_W'(last_row_r);
    end else begin
      sram_addr = EOC_ADDR_W'(head_region.row);
    end
  end

  assign sram_wdata = walk_r ? '0 : HIST_DATA_W'(last_counts_r);

  sby_sram_1p u_sram (
      .i_clk  (i_clk),
      .i_cs   (sram_cs),
      .i_we   (sram_we),
      .i_addr (sram_addr),
      .i_wdata(sram_wdata),
      .o_rdata(sram_rdata)
  );

  // COUNTING PIPELINE
  // The macro output settles about 5.3 ns after the edge, so it is registered
  // before the add.
  counts_t add_base;
  counts_t add_counts;
  logic [HIST_BINS-1:0] add_saturated;

  assign read_flight_nxt = issue;
  assign add_valid_nxt = read_flight_r || (add_valid_r && !add_fire);

  // The latest sum is the newest value of its row whether or not it has been
  // written, and every older sum was written before this region's read.
  assign add_base = (last_valid_r && (last_row_r == add_row_r)) ? last_counts_r : read_counts_r;

  always_comb begin
    for (int b = 0; b < HIST_BINS; b++) begin
      logic [SUM_W-1:0] sum;
      sum = SUM_W'(add_base[b]) + SUM_W'(add_inc_r[b]);
      if (sum > SUM_W'(CNT_MAX)) begin
        add_counts[b] = CNT_MAX;
      end else begin
        add_counts[b] = sum[CNT_W-1:0];
      end
      add_saturated[b] = (add_counts[b] == CNT_MAX) && (add_inc_r[b] != '0);
    end
  end

  assign write_pending_nxt = !walk_start_nxt && (add_fire || (write_pending_r && !write_fire));
  assign last_valid_nxt = !walk_start_nxt && (add_fire || last_valid_r);
  assign count_nxt = add_fire;
  assign saturated_nxt = add_fire && (add_saturated != '0);

  // CLEAR AND WALK
  // A clear waits until the regions taken up to it have had their o_count,
  // so that the registers never see a count and the walk start together. A
  // sum still waiting for its write is dropped, since the walk erases it.
  logic clear_new;
  logic clear_want;
  logic walk_last;
  logic drained_nxt;

  assign clear_new = i_clear && !walk_r && !clear_pending_r;
  assign clear_want = clear_new || clear_pending_r;
  assign walk_last = walk_r && (walk_row_r == LAST_ROW);
  assign drained_nxt = (queue_count_nxt == '0) && !read_flight_nxt && !add_valid_nxt && !add_fire;
  assign walk_start_nxt = clear_want && drained_nxt;
  assign clear_pending_nxt = clear_want && !drained_nxt;
  assign walk_nxt = walk_start_nxt || (walk_r && !walk_last);

  always_comb begin
    walk_row_nxt = walk_row_r;
    if (walk_last) begin
      walk_row_nxt = '0;
    end else if (walk_r) begin
      walk_row_nxt = walk_row_r + ROW_W'(1);
    end
  end

  // HANDSHAKE AND STATUS
  assign ready_nxt = !walk_nxt && !clear_pending_nxt && (queue_count_nxt < QUEUE_CNT_W'(QUEUE_DEPTH));
  assign busy_nxt = (queue_count_nxt != '0) || read_flight_nxt || add_valid_nxt || walk_nxt ||
      clear_pending_nxt;

  // REGISTER READ
  // The read sees the sums of the regions already counted. Only the latest
  // one can still wait for its write, and during a walk the answer is 0.
  logic rd_forward;
  logic [CNT_W-1:0] rd_forward_value;
  counts_t sram_counts;

  assign rd_forward = walk_r || (write_pending_r && (HIST_ROW_W'(last_row_r) == rd_row));
  assign rd_forward_value = walk_r ? '0 : last_counts_r[rd_bin];
  assign sram_counts = sram_rdata[DATA_W-1:0];

  assign o_rd_data = HIST_CNT_W'(rd_forward_r ? rd_forward_value_r : sram_counts[rd_bin_r]);

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_pending_r <= '0;
      queue_head_r <= 1'b0;
      queue_count_r <= '0;
      ready_r <= 1'b0;
      read_flight_r <= 1'b0;
      add_valid_r <= 1'b0;
      write_pending_r <= 1'b0;
      last_valid_r <= 1'b0;
      walk_r <= 1'b1;
      walk_row_r <= '0;
      clear_pending_r <= 1'b0;
      count_r <= 1'b0;
      saturated_r <= 1'b0;
      walk_start_r <= 1'b0;
      busy_r <= 1'b1;
    end else begin
      queue_pending_r <= queue_pending_nxt;
      queue_head_r <= queue_head_nxt;
      queue_count_r <= queue_count_nxt;
      ready_r <= ready_nxt;
      read_flight_r <= read_flight_nxt;
      add_valid_r <= add_valid_nxt;
      write_pending_r <= write_pending_nxt;
      last_valid_r <= last_valid_nxt;
      walk_r <= walk_nxt;
      walk_row_r <= walk_row_nxt;
      clear_pending_r <= clear_pending_nxt;
      count_r <= count_nxt;
      saturated_r <= saturated_nxt;
      walk_start_r <= walk_start_nxt;
      busy_r <= busy_nxt;
    end
  end

  // Data registers need no reset, each is qualified by a valid or a count.
  always_ff @(posedge i_clk) begin
    if (store) begin
      queue_region_r[queue_tail] <= beat_region;
    end
    if (issue) begin
      add_row_r <= head_region.row;
      add_inc_r <= tot_increments(head_region.hitmap, head_region.tot);
    end
    if (read_flight_r) begin
      read_counts_r <= sram_counts;
    end
    if (add_fire) begin
      last_row_r <= add_row_r;
      last_counts_r <= add_counts;
    end
    if (i_rd) begin
      rd_forward_r <= rd_forward;
      rd_forward_value_r <= rd_forward_value;
      rd_bin_r <= rd_bin;
    end
  end

  // OUTPUTS
  assign o_ready = ready_r;
  assign o_count = count_r;
  assign o_saturated = saturated_r;
  assign o_walk_start = walk_start_r;
  assign o_busy = busy_r;

  // Every flop changes only on a beat, a clear, a read, or while the queue,
  // the pipeline, a waiting write, a clear or a walk holds something, or a
  // count strobe falls.
  assign o_clk_req = i_valid || i_clear || i_rd || head_valid || read_flight_r || add_valid_r ||
      write_pending_r || clear_pending_r || walk_r || count_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    store |-> queue_count_r < QUEUE_CNT_W'(QUEUE_DEPTH));

  a_stored_beat_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> head_pending != '0);

  a_ready_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_r && !ready_nxt |-> store || clear_new);

  a_ready_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ready == (!walk_r && !clear_pending_r && (queue_count_r < QUEUE_CNT_W'(QUEUE_DEPTH))));

  a_issue_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |=> !issue);

  a_stage_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_flight_r |-> !add_valid_r);

  a_write_before_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    add_fire |-> !write_pending_r || write_fire);

  a_count_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count |=> !o_count);

  a_saturated_with_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_saturated |-> o_count);

  a_cs_with_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sram_cs |-> $onehot(
      {walk_write, rd_access, write_fire, issue}
  ));

  a_walk_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r |-> !head_valid && !read_flight_r && !add_valid_r && !write_pending_r &&
        !clear_pending_r && sram_cs && sram_we);

  a_walk_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_r && !walk_last |=> walk_r && (walk_row_r == $past(
      walk_row_r
  ) + ROW_W'(1)));

  a_walk_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_last |=> !walk_r);

  a_walk_start_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_start |-> walk_r && (walk_row_r == '0));

  a_walk_after_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_start |-> !o_count);

  a_busy_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy == (head_valid || read_flight_r || add_valid_r || walk_r || clear_pending_r));

  a_no_take_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (walk_r || clear_pending_r) |-> !take);

  a_gated_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> (queue_pending_nxt == queue_pending_r) && (queue_head_nxt == queue_head_r) &&
        (queue_count_nxt == queue_count_r) && (ready_nxt == ready_r) &&
        (read_flight_nxt == read_flight_r) && (add_valid_nxt == add_valid_r) &&
        (write_pending_nxt == write_pending_r) && (last_valid_nxt == last_valid_r) &&
        (walk_nxt == walk_r) && (walk_row_nxt == walk_row_r) &&
        (clear_pending_nxt == clear_pending_r) && (count_nxt == count_r) &&
        (saturated_nxt == saturated_r) && (walk_start_nxt == walk_start_r) &&
        (busy_nxt == busy_r) && !store && !issue && !add_fire && !read_flight_r && !sram_cs);
`endif

endmodule

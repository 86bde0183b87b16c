// End-of-column buffer of one column group, a FIFO of region rows in ITAG order.
module sby_eoc_buffer
  import sby_pkg::*;
#(
    parameter int unsigned ROWS = EOC_ROWS,  // fewer only for the formal proof
    parameter int unsigned FLAG_ROWS = MAX_IN_FLIGHT,  // kept back for segment flags
    parameter int unsigned RING_ENTRIES = 12  // fewer only for the formal proof
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    input  itagl_t                       i_alloc_ptr,
    input  logic                         i_wr_valid,
    input  sby_eoc_wr_t                  i_wr,
    output logic        [EOC_FREE_W-1:0] o_free_slots,
    output logic        [  EOC_VIEW-1:0] o_ent_valid,
    output sby_entry_t  [  EOC_VIEW-1:0] o_ent,
    input  logic        [     POP_W-1:0] i_pop,
    output itagl_t                       o_commit_ptr,
    output logic                         o_empty,
    output logic                         o_overflow,
    output logic                         o_clk_req
);

  // ROW LAYOUT
  localparam int unsigned SLOTS = 2;

  typedef struct packed {
    logic [GCOL_W-1:0]   gcol;
    logic [QROW_W-1:0]   qrow;
    logic [HITMAP_W-1:0] hitmap;
    logic [TOTS_W-1:0]   tot;
  } region_t;

  // A slot with an all-zero hit map is empty. A row whose slot 0 is empty is
  // a flag-only row, and trunc puts a flag-only entry in place of slot 1.
  typedef struct packed {
    logic                spare;
    logic                trunc;
    itagl_t              itag;
    logic                seg_end;
    region_t [SLOTS-1:0] slot;     // slot 0 fills first
  } row_t;

  // SIZES
  localparam int unsigned COMBINE_CNT_W = 2;
  localparam int unsigned QUEUE_DEPTH = 2;  // writes win the port when it is full
  localparam int unsigned QUEUE_PTR_W = 1;
  localparam int unsigned QUEUE_CNT_W = 2;
  localparam int unsigned ENTRY_CNT_W = 2;  // entries of one row
  localparam int unsigned RING_CNT_W = $clog2(RING_ENTRIES + 1);
  localparam int unsigned ROOM_W = RING_CNT_W + 3;  // ring count plus rows in flight
  localparam int unsigned ADDR_W = $clog2(ROWS);
  localparam int unsigned SRAM_CNT_W = ADDR_W + 1;
  localparam int unsigned USED_W = ADDR_W + 2;
  localparam int unsigned END_CNT_W = 3;

  // Every ITAG in flight may still need one flag-only row, so rows holding
  // regions stop 64 rows short of the SRAM size.
  localparam int unsigned REGION_ROWS = ROWS - FLAG_ROWS;

  // STATE
  logic [COMBINE_CNT_W-1:0] combine_count_r;  // regions of the open row
  logic [COMBINE_CNT_W-1:0] combine_count_nxt;
  region_t [SLOTS-1:0] combine_slot_r;
  region_t [SLOTS-1:0] combine_slot_nxt;
  logic held_r;  // closing row of the last segment waits in slot 0
  logic held_nxt;
  logic held_region_r;
  logic held_region_nxt;
  logic held_trunc_r;
  logic held_trunc_nxt;
  logic seg_lost_r;
  logic seg_lost_nxt;
  logic seg_cut_r;  // segment has lost a region to overflow
  logic seg_cut_nxt;

  row_t [QUEUE_DEPTH-1:0] queue_row_r;
  row_t [QUEUE_DEPTH-1:0] queue_row_nxt;
  logic [QUEUE_PTR_W-1:0] queue_head_r;
  logic [QUEUE_PTR_W-1:0] queue_head_nxt;
  logic [QUEUE_PTR_W-1:0] queue_tail_r;
  logic [QUEUE_PTR_W-1:0] queue_tail_nxt;
  logic [QUEUE_CNT_W-1:0] queue_count_r;
  logic [QUEUE_CNT_W-1:0] queue_count_nxt;

  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] wr_addr_nxt;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [ADDR_W-1:0] rd_addr_nxt;
  logic [SRAM_CNT_W-1:0] sram_count_r;
  logic [SRAM_CNT_W-1:0] sram_count_nxt;

  logic rd_pending_r;  // macro output is valid in this cycle
  logic rd_pending_nxt;
  logic rd_row_valid_r;
  logic rd_row_valid_nxt;
  row_t rd_row_r;
  row_t rd_row_nxt;

  itagl_t commit_r;
  itagl_t commit_nxt;
  logic overflow_r;
  logic overflow_nxt;
  logic [EOC_FREE_W-1:0] free_slots_r;
  logic [EOC_FREE_W-1:0] free_slots_nxt;

  // HELPERS
  function automatic logic [ENTRY_CNT_W-1:0] row_entries(input logic [HITMAP_W-1:0] second_hitmap,
                                                         input logic trunc);
    if (second_hitmap != '0 || trunc) begin
      row_entries = ENTRY_CNT_W'(2);
    end else begin
      row_entries = ENTRY_CNT_W'(1);
    end
  endfunction

  function automatic sby_entry_t slot_entry(input itagl_t itag, input region_t region,
                                            input logic seg_end);
    slot_entry.itag = itag;
    slot_entry.flag_only = 1'b0;
    slot_entry.gcol = region.gcol;
    slot_entry.qrow = region.qrow;
    slot_entry.hitmap = region.hitmap;
    slot_entry.tot = region.tot;
    slot_entry.seg_end = seg_end;
  endfunction

  function automatic sby_entry_t flag_entry(input itagl_t itag);
    flag_entry = '0;
    flag_entry.itag = itag;
    flag_entry.flag_only = 1'b1;
    flag_entry.seg_end = 1'b1;
  endfunction

  // WRITE SIDE
  logic write;
  region_t wr_region;
  logic [USED_W-1:0] rows_used;
  logic need_row;
  logic space_ok;
  logic trunc_in;
  logic accept;
  logic drop;
  logic trunc;

  assign write = i_wr_valid && !i_clear;
  assign wr_region.gcol = i_wr.gcol;
  assign wr_region.qrow = i_wr.qrow;
  assign wr_region.hitmap = i_wr.hitmap;
  assign wr_region.tot = i_wr.tot;

  assign rows_used = USED_W'(sram_count_r) + USED_W'(queue_count_r) +
      USED_W'((combine_count_r != '0) || held_r);
  assign need_row = combine_count_r != COMBINE_CNT_W'(1);
  assign space_ok = !need_row || (rows_used < USED_W'(REGION_ROWS));
  assign trunc_in = seg_lost_r || i_wr.seg_trunc;

  // Only a lack of SRAM rows refuses a region. The queue takes one row per
  // cycle and a full queue wins the port, so queue room is never checked.
  // Once a segment has lost a region, its later regions are dropped even if
  // rows have been freed since, so a truncated segment keeps a prefix.
  assign accept = write && i_wr.has_region && space_ok && !seg_cut_r;
  assign drop = write && i_wr.has_region && !accept;
  assign trunc = trunc_in || drop;

  // ROW TO PUSH
  // A segment end that closes two rows pushes the first and holds the second
  // in slot 0. The held row goes first in the next cycle, so the queue takes
  // at most one row per cycle.
  logic end_write;
  logic [END_CNT_W-1:0] end_entries;
  logic two_rows;
  logic push;
  logic hold;
  logic first_valid;
  logic second_valid;
  row_t push_row;

  assign end_write = write && i_wr.seg_end;
  assign end_entries = END_CNT_W'(combine_count_r) + END_CNT_W'(accept) + END_CNT_W'(trunc);
  assign two_rows = end_entries > END_CNT_W'(2);
  assign hold = end_write && (held_r ? (end_entries != '0) : two_rows);
  assign push = !i_clear && (held_r || (accept && !i_wr.seg_end &&
      combine_count_r == COMBINE_CNT_W'(2)) || (end_write && end_entries != '0));

  always_comb begin
    if (held_r) begin
      first_valid  = held_region_r;
      second_valid = 1'b0;
    end else begin
      first_valid = (combine_count_r != '0) || accept;
      second_valid = (combine_count_r == COMBINE_CNT_W'(2)) ||
          ((combine_count_r == COMBINE_CNT_W'(1)) && accept);
    end

    push_row = '0;
    push_row.slot[0] = (combine_count_r == '0 && !held_r) ? wr_region : combine_slot_r[0];
    push_row.slot[1] = (combine_count_r == COMBINE_CNT_W'(1)) ? wr_region : combine_slot_r[1];
    if (!first_valid) push_row.slot[0].hitmap = '0;
    if (!second_valid) push_row.slot[1].hitmap = '0;
    if (held_r) begin
      push_row.itag = commit_r - itagl_t'(1);  // the segment just committed
      push_row.seg_end = 1'b1;
      push_row.trunc = held_trunc_r;
    end else begin
      push_row.itag = i_wr.itag;
      push_row.seg_end = end_write && !two_rows;
      push_row.trunc = end_write && !two_rows && trunc && first_valid;
    end
  end

  // COMBINING REGISTER
  // A full pair stays here until the next region or the end arrives, so a
  // region-less end can still mark the last region of its segment.
  always_comb begin
    combine_slot_nxt = combine_slot_r;
    if (accept && combine_count_r != COMBINE_CNT_W'(1)) begin
      combine_slot_nxt[0] = wr_region;
    end
    if (accept && combine_count_r == COMBINE_CNT_W'(1)) begin
      combine_slot_nxt[1] = wr_region;
    end

    combine_count_nxt = combine_count_r;
    seg_lost_nxt = seg_lost_r;
    seg_cut_nxt = seg_cut_r;
    if (i_clear || end_write) begin
      combine_count_nxt = '0;
      seg_lost_nxt = 1'b0;
      seg_cut_nxt = 1'b0;
    end else if (write) begin
      seg_lost_nxt = trunc;
      seg_cut_nxt  = seg_cut_r || drop;
      if (accept && combine_count_r == COMBINE_CNT_W'(2)) begin
        combine_count_nxt = COMBINE_CNT_W'(1);
      end else if (accept) begin
        combine_count_nxt = combine_count_r + COMBINE_CNT_W'(1);
      end
    end

    held_nxt = hold;
    held_region_nxt = held_region_r;
    held_trunc_nxt = held_trunc_r;
    if (hold) begin
      held_region_nxt = accept && combine_count_r != COMBINE_CNT_W'(1);
      held_trunc_nxt  = held_region_nxt && trunc;
    end
  end

  // PORT ARBITER
  // The choice reads the ring's registered count as if nothing were popped
  // in this cycle, so the late pop reaches only the ring's pointers. A read
  // is issued while the ring has room for it and for every row in flight.
  logic [RING_CNT_W-1:0] ring_count;
  logic sram_empty;
  logic rd_pipe_empty;
  logic queue_full;
  row_t queue_head_row;
  logic [ENTRY_CNT_W-1:0] head_entries;
  logic [ROOM_W-1:0] ring_claimed;  // entries held and in flight, and one more row
  logic bypass;
  logic rd_want;
  logic wr_sel;
  logic rd_sel;
  logic queue_pop;

  assign sram_empty = sram_count_r == '0;
  assign rd_pipe_empty = !rd_pending_r && !rd_row_valid_r;
  assign queue_full = queue_count_r == QUEUE_CNT_W'(QUEUE_DEPTH);
  assign queue_head_row = queue_row_r[queue_head_r];
  assign head_entries = row_entries(queue_head_row.slot[1].hitmap, queue_head_row.trunc);
  assign ring_claimed = ROOM_W'(ring_count) + ROOM_W'({rd_pending_r, 1'b0}) +
      ROOM_W'({rd_row_valid_r, 1'b0}) + ROOM_W'(2);

  // A row goes straight to the ring while nothing is stored ahead of it.
  // With the SRAM empty and the ring full it waits in the queue until the
  // queue is full, which saves a write and a read.
  assign bypass = !i_clear && (queue_count_r != '0) && sram_empty && rd_pipe_empty &&
      (ROOM_W'(ring_count) + ROOM_W'(head_entries) <= ROOM_W'(RING_ENTRIES));
  assign rd_want = !sram_empty && (ring_claimed <= ROOM_W'(RING_ENTRIES));
  assign wr_sel = !i_clear && (queue_count_r != '0) && !bypass &&
      (queue_full || (!rd_want && !sram_empty));
  assign rd_sel = !i_clear && rd_want && !wr_sel;
  assign queue_pop = bypass || wr_sel;

  // WRITE QUEUE
  always_comb begin
    queue_row_nxt = queue_row_r;
    if (push) begin
      queue_row_nxt[queue_tail_r] = push_row;
    end
    if (i_clear) begin
      queue_head_nxt  = '0;
      queue_tail_nxt  = '0;
      queue_count_nxt = '0;
    end else begin
      queue_head_nxt  = queue_head_r + QUEUE_PTR_W'(queue_pop);
      queue_tail_nxt  = queue_tail_r + QUEUE_PTR_W'(push);
      queue_count_nxt = queue_count_r + QUEUE_CNT_W'(push) - QUEUE_CNT_W'(queue_pop);
    end
  end

  // SRAM
  logic sram_cs;
  logic [EOC_ADDR_W-1:0] sram_addr;
  row_t sram_rdata;

  // No access while in reset. The empty buffer requests no clock after it,
  // so the read register would miss the output of an access at the reset edge.
  assign sram_cs   = i_rst_n && (wr_sel || rd_sel);
  assign sram_addr = EOC_ADDR_W'(wr_sel ? wr_addr_r : rd_addr_r);

  sby_sram_1p u_sram (
      .i_clk  (i_clk),
      .i_cs   (sram_cs),
      .i_we   (wr_sel),
      .i_addr (sram_addr),
      .i_wdata(queue_head_row),
      .o_rdata(sram_rdata)
  );

  always_comb begin
    wr_addr_nxt = wr_addr_r + ADDR_W'(wr_sel);
    rd_addr_nxt = rd_addr_r + ADDR_W'(rd_sel);
    sram_count_nxt = sram_count_r + SRAM_CNT_W'(wr_sel) - SRAM_CNT_W'(rd_sel);
    if (i_clear) begin
      wr_addr_nxt = '0;
      rd_addr_nxt = '0;
      sram_count_nxt = '0;
    end
  end

  // READ PIPELINE
  // The macro output settles about 5.3 ns after the edge, so it is registered
  // before the ring's slot muxes. The register loads in every clocked cycle
  // without a hold mux. The output changes after every read or write, and the
  // clock request stays up past each access until its output is loaded.
  assign rd_pending_nxt = rd_sel;
  assign rd_row_valid_nxt = rd_pending_r && !i_clear;
  assign rd_row_nxt = sram_rdata;

  // ENTRY RING
  logic append;
  row_t append_row;
  logic [ENTRY_CNT_W-1:0] append_count;
  logic [ENTRY_CNT_W-1:0] ring_append_count;
  sby_entry_t [1:0] append_ent;

  assign append = !i_clear && (rd_row_valid_r || bypass);
  assign append_row = rd_row_valid_r ? rd_row_r : queue_head_row;
  assign append_count = row_entries(append_row.slot[1].hitmap, append_row.trunc);
  assign ring_append_count = append ? append_count : '0;

  always_comb begin
    if (append_row.slot[0].hitmap == '0) begin
      append_ent[0] = flag_entry(append_row.itag);
    end else begin
      append_ent[0] = slot_entry(append_row.itag, append_row.slot[0],
                                 append_row.seg_end && (append_count == ENTRY_CNT_W'(1)));
    end
    if (append_row.trunc) begin
      append_ent[1] = flag_entry(append_row.itag);
    end else begin
      append_ent[1] = slot_entry(append_row.itag, append_row.slot[1], append_row.seg_end);
    end
  end

  sby_entry_ring #(
      .ENTRIES(RING_ENTRIES)
  ) u_ring (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_append_count(ring_append_count),
      .i_append_ent  (append_ent),
      .i_pop         (i_pop),
      .o_count       (ring_count),
      .o_ent_valid   (o_ent_valid),
      .o_ent         (o_ent)
  );

  // COMMIT AND OVERFLOW
  always_comb begin
    if (i_clear) begin
      commit_nxt = i_alloc_ptr;
    end else if (write && i_wr.seg_end) begin
      commit_nxt = commit_r + itagl_t'(1);
    end else begin
      commit_nxt = commit_r;
    end
  end

  assign overflow_nxt = drop;

  // FREE SLOTS
  // The free count is registered from the next state, so the output leaves a
  // flop. The used rows move by -2 to +2 in a cycle, and the saturated free
  // rows of each step are prepared from the current registers before the
  // writes and the port choice pick one.
  localparam int unsigned STEPS = 5;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned STEP_ZERO = 2;  // index of an unchanged row count

  logic row_open;
  logic row_open_nxt;
  logic [STEP_W-1:0] rows_in;
  logic [STEP_W-1:0] step;
  logic [STEPS-1:0][USED_W-1:0] free_rows_step;
  logic [USED_W-1:0] free_rows_nxt;

  assign row_open = (combine_count_r != '0) || held_r;
  assign row_open_nxt = (combine_count_nxt != '0) || held_nxt;

  assign rows_in = STEP_W'(push) + STEP_W'(row_open_nxt);

  always_comb begin
    for (int d = 0; d < STEPS; d++) begin
      if (rows_used >= USED_W'(REGION_ROWS + STEP_ZERO - d)) begin
        free_rows_step[d] = '0;
      end else begin
        free_rows_step[d] = USED_W'(REGION_ROWS + STEP_ZERO - d) - rows_used;
      end
    end

    // Bypass needs an empty SRAM and a read a full one, so at most one is set
    step = STEP_W'(STEP_ZERO) + rows_in - STEP_W'(rd_sel) - STEP_W'(bypass) - STEP_W'(row_open);
    free_rows_nxt = free_rows_step[step];
  end

  always_comb begin
    if (i_clear) begin
      free_slots_nxt = EOC_FREE_W'({USED_W'(REGION_ROWS), 1'b0});
    end else begin
      free_slots_nxt = EOC_FREE_W'({free_rows_nxt, combine_count_nxt == COMBINE_CNT_W'(1)});
    end
  end

  // EMPTY FLAG
  // The open combining row is left out. Its regions belong to the segment
  // being written, which the committed pointer has not passed, so they can
  // never be the builder's next ones, and counting them would keep the
  // builder waiting on a younger trigger's read.
  // The flag reaches the builder's pop within the cycle, so it leaves a flop.
  // Every store but the ring is taken from its next state. The ring's next
  // count depends on the late pop, so whether the ring is left empty is
  // formed for every pop count from the registered count and the append, and
  // the pop picks one, as it does in the ring.
  logic empty_r;
  logic empty_nxt;
  logic rest_empty_nxt;
  logic [EOC_VIEW:0] ring_empty_step;
  logic ring_empty_nxt;

  assign rest_empty_nxt = !held_nxt && (queue_count_nxt == '0) && (sram_count_nxt == '0) &&
      !rd_pending_nxt && !rd_row_valid_nxt;

  always_comb begin
    for (int p = 0; p <= EOC_VIEW; p++) begin
      ring_empty_step[p] = (ROOM_W'(ring_count) + ROOM_W'(ring_append_count)) == ROOM_W'(p);
    end
    ring_empty_nxt = ring_empty_step[0];
    for (int p = 1; p <= EOC_VIEW; p++) begin
      if (i_pop == POP_W'(p)) begin
        ring_empty_nxt = ring_empty_step[p];
      end
    end
  end

  assign empty_nxt = rest_empty_nxt && (i_clear || ring_empty_nxt);

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      combine_count_r <= '0;
      held_r <= 1'b0;
      held_region_r <= 1'b0;
      held_trunc_r <= 1'b0;
      seg_lost_r <= 1'b0;
      seg_cut_r <= 1'b0;
      queue_head_r <= '0;
      queue_tail_r <= '0;
      queue_count_r <= '0;
      wr_addr_r <= '0;
      rd_addr_r <= '0;
      sram_count_r <= '0;
      rd_pending_r <= 1'b0;
      rd_row_valid_r <= 1'b0;
      commit_r <= '0;
      overflow_r <= 1'b0;
      free_slots_r <= EOC_FREE_W'({USED_W'(REGION_ROWS), 1'b0});
      empty_r <= 1'b1;
    end else begin
      combine_count_r <= combine_count_nxt;
      held_r <= held_nxt;
      held_region_r <= held_region_nxt;
      held_trunc_r <= held_trunc_nxt;
      seg_lost_r <= seg_lost_nxt;
      seg_cut_r <= seg_cut_nxt;
      queue_head_r <= queue_head_nxt;
      queue_tail_r <= queue_tail_nxt;
      queue_count_r <= queue_count_nxt;
      wr_addr_r <= wr_addr_nxt;
      rd_addr_r <= rd_addr_nxt;
      sram_count_r <= sram_count_nxt;
      rd_pending_r <= rd_pending_nxt;
      rd_row_valid_r <= rd_row_valid_nxt;
      commit_r <= commit_nxt;
      overflow_r <= overflow_nxt;
      free_slots_r <= free_slots_nxt;
      empty_r <= empty_nxt;
    end
  end

  // Data registers need no reset, every one is qualified by a count or valid.
  always_ff @(posedge i_clk) begin
    combine_slot_r <= combine_slot_nxt;
    queue_row_r <= queue_row_nxt;
    rd_row_r <= rd_row_nxt;
  end

  // OUTPUTS
  assign o_free_slots = free_slots_r;

  assign o_commit_ptr = commit_r;
  assign o_empty = empty_r;
  assign o_overflow = overflow_r;

  // Every flop changes only on a write, a pop, a clear, a held row, a queue
  // pop, a read in flight or a falling overflow strobe. A pop needs an entry
  // in the ring, so the ring's count covers it and keeps the pop input off
  // the clock request.
  assign o_clk_req = i_wr_valid || i_clear || (ring_count != '0) || held_r ||
      (queue_count_r != '0) || !sram_empty || rd_pending_r || rd_row_valid_r || overflow_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  property p_queue_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    (4'(queue_count_r) + 4'(push) - 4'(queue_pop)) <= 4'(QUEUE_DEPTH);
  endproperty
  a_queue_no_overflow :
  assert property (p_queue_no_overflow);

  property p_queue_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> queue_count_r != '0;
  endproperty
  a_queue_no_underflow :
  assert property (p_queue_no_underflow);

  property p_region_fits;
    @(posedge i_clk) disable iff (!i_rst_n) drop |-> (o_free_slots == '0) || seg_cut_r;
  endproperty
  a_region_fits :
  assert property (p_region_fits);

  property p_held_alone;
    @(posedge i_clk) disable iff (!i_rst_n) held_r |-> combine_count_r == '0;
  endproperty
  a_held_alone :
  assert property (p_held_alone);

  property p_sram_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) wr_sel |-> sram_count_r < SRAM_CNT_W'(ROWS);
  endproperty
  a_sram_no_overflow :
  assert property (p_sram_no_overflow);

  property p_sram_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) rd_sel |-> !sram_empty;
  endproperty
  a_sram_no_underflow :
  assert property (p_sram_no_underflow);

  // The ring takes a row only where it fits before this cycle's pop
  property p_ring_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    append |-> (ROOM_W'(ring_count) + ROOM_W'(append_count)) <= ROOM_W'(RING_ENTRIES);
  endproperty
  a_ring_no_overflow :
  assert property (p_ring_no_overflow);

  property p_ring_room;
    @(posedge i_clk) disable iff (!i_rst_n)
    (ROOM_W'(ring_count) + ROOM_W'({rd_pending_r, 1'b0}) + ROOM_W'({rd_row_valid_r, 1'b0})) <=
        ROOM_W'(RING_ENTRIES);
  endproperty
  a_ring_room :
  assert property (p_ring_room);

  property p_pop_within_valid;
    @(posedge i_clk) disable iff (!i_rst_n) int'(i_pop) <= int'(ring_count);
  endproperty
  a_pop_within_valid :
  assert property (p_pop_within_valid);

  property p_pop_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop <= POP_W'(EOC_VIEW);
  endproperty
  a_pop_range :
  assert property (p_pop_range);

  property p_write_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) write |-> i_wr.itag == commit_r;
  endproperty
  a_write_in_order :
  assert property (p_write_in_order);

  property p_commit_forward;
    @(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> (o_commit_ptr - $past(
        o_commit_ptr
    )) <= itagl_t'(1);
  endproperty
  a_commit_forward :
  assert property (p_commit_forward);

  property p_spare_zero;
    @(posedge i_clk) disable iff (!i_rst_n) append |-> append_row.spare == 1'b0;
  endproperty
  a_spare_zero :
  assert property (p_spare_zero);

  property p_slot_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    append |-> (append_row.slot[1].hitmap == '0) || (append_row.slot[0].hitmap != '0);
  endproperty
  a_slot_order :
  assert property (p_slot_order);

  property p_trunc_after_region;
    @(posedge i_clk) disable iff (!i_rst_n)
    append && append_row.trunc |-> append_row.seg_end && (append_row.slot[0].hitmap != '0) &&
        (append_row.slot[1].hitmap == '0);
  endproperty
  a_trunc_after_region :
  assert property (p_trunc_after_region);

  for (genvar k = 0; k + 1 < EOC_VIEW; k++) begin : g_view_order
    property p_view_order;
      @(posedge i_clk) disable iff (!i_rst_n) o_ent_valid[k+1] |-> o_ent_valid[k] && !itag_older(
          o_ent[k+1].itag, o_ent[k].itag
      );
    endproperty
    a_view_order :
    assert property (p_view_order);
  end

  property p_head_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_ent_valid[0] && !i_clear) |=> !o_ent_valid[0] || !itag_older(
        o_ent[0].itag, $past(o_ent[0].itag)
    );
  endproperty
  a_head_order :
  assert property (p_head_order);

  property p_cs_only_with_access;
    @(posedge i_clk) disable iff (!i_rst_n) sram_cs |-> (wr_sel ^ rd_sel);
  endproperty
  a_cs_only_with_access :
  assert property (p_cs_only_with_access);

  property p_clock_request;
    @(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> (combine_count_nxt == combine_count_r) && (combine_slot_nxt == combine_slot_r) &&
        (held_nxt == held_r) && (held_region_nxt == held_region_r) &&
        (held_trunc_nxt == held_trunc_r) && (seg_lost_nxt == seg_lost_r) &&
        (seg_cut_nxt == seg_cut_r) &&
        (queue_row_nxt == queue_row_r) && (queue_head_nxt == queue_head_r) &&
        (queue_tail_nxt == queue_tail_r) && (queue_count_nxt == queue_count_r) &&
        (wr_addr_nxt == wr_addr_r) && (rd_addr_nxt == rd_addr_r) &&
        (sram_count_nxt == sram_count_r) && (rd_pending_nxt == rd_pending_r) &&
        (rd_row_valid_nxt == rd_row_valid_r) && (rd_row_nxt == rd_row_r) &&
        !append && (i_pop == '0) &&
        (commit_nxt == commit_r) && (overflow_nxt == overflow_r) &&
        (free_slots_nxt == free_slots_r) && (empty_nxt == empty_r) && !sram_cs;
  endproperty
  a_clock_request :
  assert property (p_clock_request);

  property p_pop_clocked;
    @(posedge i_clk) disable iff (!i_rst_n) (i_pop != '0) |-> o_clk_req;
  endproperty
  a_pop_clocked :
  assert property (p_pop_clocked);

  // The empty flag against the stores it counts, as the output was before it
  // was registered
  property p_empty;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_empty == (!held_r && (queue_count_r == '0) && sram_empty && rd_pipe_empty &&
        (ring_count == '0));
  endproperty
  a_empty :
  assert property (p_empty);

  // Reference count over the current registers, as the output was before it
  // was registered
  logic [USED_W-1:0] sva_free_rows;

  assign sva_free_rows = (rows_used >= USED_W'(REGION_ROWS)) ? '0 :
      USED_W'(REGION_ROWS) - rows_used;

  property p_free_slots;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_free_slots == EOC_FREE_W'({sva_free_rows, 1'b0}) +
        EOC_FREE_W'(combine_count_r == COMBINE_CNT_W'(1));
  endproperty
  a_free_slots :
  assert property (p_free_slots);

  // PORT MODEL
  // Regions and entries owed to the builder, kept from the ports alone, so
  // that the properties of the formal check also run in simulation.
  region_t sva_region_q[$];
  itagl_t sva_itag_q[$];
  int sva_owed[1<<ITAGL_W];
  int sva_delta[EOC_VIEW+1];
  itagl_t sva_commit_r;
  logic sva_cut_r;
  logic sva_lost_r;
  logic sva_drop;
  logic sva_drop_r;
  logic sva_trunc;
  logic sva_pop_ok;
  logic sva_rule_ok_r;
  int sva_taken;

  assign sva_drop  = write && i_wr.has_region && ((o_free_slots == '0) || sva_cut_r);
  assign sva_trunc = sva_lost_r || i_wr.seg_trunc || sva_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sva_region_q.delete();
      sva_itag_q.delete();
      sva_commit_r <= i_rst_n ? i_alloc_ptr : '0;
      sva_cut_r <= 1'b0;
      sva_lost_r <= 1'b0;
    end else begin
      for (int k = 0; k < EOC_VIEW; k++) begin
        if (k < int'(i_pop)) begin
          if (!o_ent[k].flag_only && sva_region_q.size() > 0) begin
            sva_region_q.pop_front();
            sva_itag_q.pop_front();
          end
        end
      end
      if (write) begin
        if (i_wr.has_region && !sva_drop) begin
          sva_region_q.push_back(wr_region);
          sva_itag_q.push_back(i_wr.itag);
        end
        if (i_wr.seg_end) begin
          sva_commit_r <= sva_commit_r + itagl_t'(1);
          sva_cut_r <= 1'b0;
          sva_lost_r <= 1'b0;
        end else begin
          sva_cut_r  <= sva_cut_r || sva_drop;
          sva_lost_r <= sva_trunc;
        end
      end
    end
  end

  // Pops and the write of one cycle may name the same ITAGL, so their counts
  // are summed at the first slot that names it.
  always_comb begin
    for (int k = 0; k <= EOC_VIEW; k++) begin
      sva_delta[k] = 0;
    end
    for (int k = 0; k < EOC_VIEW; k++) begin
      if (k < int'(i_pop)) begin
        for (int j = 0; j <= k; j++) begin
          if (o_ent[j].itag == o_ent[k].itag) begin
            sva_delta[j] -= 1;
            break;
          end
        end
      end
    end
    if (write) begin
      sva_delta[EOC_VIEW] = int'(i_wr.has_region && !sva_drop) + int'(i_wr.seg_end && sva_trunc);
      for (int j = 0; j < EOC_VIEW; j++) begin
        if (j < int'(i_pop) && o_ent[j].itag == i_wr.itag) begin
          sva_delta[j] += sva_delta[EOC_VIEW];
          sva_delta[EOC_VIEW] = 0;
          break;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      foreach (sva_owed[e]) sva_owed[e] <= 0;
    end else begin
      for (int k = 0; k < EOC_VIEW; k++) begin
        if (sva_delta[k] != 0) sva_owed[o_ent[k].itag] <= sva_owed[o_ent[k].itag] + sva_delta[k];
      end
      if (sva_delta[EOC_VIEW] != 0) begin
        sva_owed[i_wr.itag] <= sva_owed[i_wr.itag] + sva_delta[EOC_VIEW];
      end
    end
  end

  // The rule is evaluated once per edge and checked a cycle later, because a
  // scan of every ITAGL in a combinational block slows the simulation down.
  always_ff @(posedge i_clk) begin
    sva_rule_ok_r <= 1'b1;
    if (o_empty || o_ent_valid[0]) begin
      for (int d = 1; d <= int'(MAX_IN_FLIGHT); d++) begin
        if (sva_owed[o_commit_ptr-itagl_t'(d)] != 0 && (o_empty || itag_older(
                o_commit_ptr - itagl_t'(d), o_ent[0].itag
            ))) begin
          sva_rule_ok_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_drop_r <= 1'b0;
    end else begin
      sva_drop_r <= sva_drop;
    end
  end

  always_comb begin
    sva_pop_ok = 1'b1;
    sva_taken  = 0;
    for (int k = 0; k < EOC_VIEW; k++) begin
      if (k < int'(i_pop)) begin
        if (!o_ent_valid[k]) begin
          sva_pop_ok = 1'b0;
        end else if (o_ent[k].flag_only) begin
          sva_pop_ok = sva_pop_ok && o_ent[k].seg_end;
        end else begin
          if (sva_taken >= sva_region_q.size()) begin
            sva_pop_ok = 1'b0;
          end else begin
            sva_pop_ok = sva_pop_ok && (o_ent[k].itag == sva_itag_q[sva_taken]) &&
                (o_ent[k].gcol == sva_region_q[sva_taken].gcol) &&
                (o_ent[k].qrow == sva_region_q[sva_taken].qrow) &&
                (o_ent[k].hitmap == sva_region_q[sva_taken].hitmap) &&
                (o_ent[k].tot == sva_region_q[sva_taken].tot);
          end
          sva_taken++;
        end
      end
    end
  end

  // Regions not yet popped while the flag is high are those of the open row
  logic sva_open_only;

  always_comb begin
    sva_open_only = sva_region_q.size() <= SLOTS;
    foreach (sva_itag_q[k]) begin
      if (sva_itag_q[k] != o_commit_ptr) sva_open_only = 1'b0;
    end
  end

  // FORMAL CHECK PROPERTIES
  a_pop_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) sva_pop_ok);
  a_empty_all_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> sva_open_only);
  a_commit_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_ptr == sva_commit_r);
  a_builder_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> sva_rule_ok_r);
  a_overflow_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow == sva_drop_r);
`endif

endmodule

// End-of-column buffer of one column group, a FIFO of region rows in ITAG order.
module sby_eoc_buffer
  import sby_pkg::*;
#(
    parameter int unsigned ROWS = EOC_ROWS,  // fewer only for the formal proof
    parameter int unsigned FLAG_ROWS = MAX_IN_FLIGHT,  // kept back for segment flags
    parameter int unsigned PREFETCH_ROWS = 3  // fewer only for the formal proof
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
  localparam int unsigned PREFETCH_ENTRIES = 2 * PREFETCH_ROWS;
  localparam int unsigned PREFETCH_CNT_W = 3;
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

  sby_entry_t [PREFETCH_ENTRIES-1:0] prefetch_ent_r;
  sby_entry_t [PREFETCH_ENTRIES-1:0] prefetch_ent_nxt;
  logic [PREFETCH_CNT_W-1:0] prefetch_count_r;
  logic [PREFETCH_CNT_W-1:0] prefetch_count_nxt;

  itagl_t commit_r;
  itagl_t commit_nxt;
  logic overflow_r;
  logic overflow_nxt;
  logic [EOC_FREE_W-1:0] free_slots_r;
  logic [EOC_FREE_W-1:0] free_slots_nxt;

  // HELPERS
  function automatic logic [PREFETCH_CNT_W-1:0] row_entries(
      input logic [HITMAP_W-1:0] second_hitmap, input logic trunc);
    if (second_hitmap != '0 || trunc) begin
      row_entries = PREFETCH_CNT_W'(2);
    end else begin
      row_entries = PREFETCH_CNT_W'(1);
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
  // The pop arrives late in the cycle, so the port choice is made for every
  // legal pop count from registered values and the decoded pop selects one.
  localparam int unsigned POP_CHOICES = EOC_VIEW + 1;

  logic [PREFETCH_CNT_W-1:0] prefetch_rem;
  logic sram_empty;
  logic rd_pipe_empty;
  logic queue_full;
  row_t queue_head_row;
  logic [PREFETCH_CNT_W-1:0] head_entries;
  logic bypass_ready;  // bypass apart from prefetch room
  logic [POP_CHOICES-1:0] pop_is;
  logic [POP_CHOICES-1:0][PREFETCH_CNT_W-1:0] choice_rem;
  logic [POP_CHOICES-1:0] choice_bypass;
  logic [POP_CHOICES-1:0] choice_rd_want;
  logic [POP_CHOICES-1:0] choice_wr_sel;
  logic [POP_CHOICES-1:0] choice_rd_sel;
  logic bypass;
  logic wr_sel;
  logic rd_sel;
  logic queue_pop;

  assign prefetch_rem = prefetch_count_r - PREFETCH_CNT_W'(i_pop);
  assign sram_empty = sram_count_r == '0;
  assign rd_pipe_empty = !rd_pending_r && !rd_row_valid_r;
  assign queue_full = queue_count_r == QUEUE_CNT_W'(QUEUE_DEPTH);
  assign queue_head_row = queue_row_r[queue_head_r];
  assign head_entries = row_entries(queue_head_row.slot[1].hitmap, queue_head_row.trunc);

  // A row goes straight to the prefetch while nothing is stored ahead of it.
  // With the SRAM empty and the prefetch full it waits in the queue until the
  // queue is full, which saves a write and a read.
  assign bypass_ready = !i_clear && (queue_count_r != '0) && sram_empty && rd_pipe_empty;

  always_comb begin
    for (int p = 0; p < POP_CHOICES; p++) begin
      pop_is[p] = i_pop == POP_W'(p);
      choice_rem[p] = prefetch_count_r - PREFETCH_CNT_W'(p);
      choice_bypass[p] = bypass_ready && ((PREFETCH_CNT_W + 1)'(choice_rem[p]) +
          (PREFETCH_CNT_W + 1)'(head_entries) <= (PREFETCH_CNT_W + 1)'(PREFETCH_ENTRIES));
      choice_rd_want[p] = !sram_empty && ((PREFETCH_CNT_W + 2)'(choice_rem[p]) +
          (PREFETCH_CNT_W + 2)'({rd_pending_r, 1'b0}) +
          (PREFETCH_CNT_W + 2)'({rd_row_valid_r, 1'b0}) + (PREFETCH_CNT_W + 2)'(2) <=
          (PREFETCH_CNT_W + 2)'(PREFETCH_ENTRIES));
      choice_wr_sel[p] = !i_clear && (queue_count_r != '0) && !choice_bypass[p] &&
          (queue_full || (!choice_rd_want[p] && !sram_empty));
      choice_rd_sel[p] = !i_clear && choice_rd_want[p] && !choice_wr_sel[p];
    end
  end

  assign bypass = |(pop_is & choice_bypass);
  assign wr_sel = |(pop_is & choice_wr_sel);
  assign rd_sel = |(pop_is & choice_rd_sel);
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

  assign sram_cs   = wr_sel || rd_sel;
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
  // before the realignment muxes. The register loads in every clocked cycle
  // without a hold mux, because the macro output only changes after a read.
  assign rd_pending_nxt = rd_sel;
  assign rd_row_valid_nxt = rd_pending_r && !i_clear;
  assign rd_row_nxt = sram_rdata;

  // PREFETCH
  logic append;
  row_t append_row;
  logic [PREFETCH_CNT_W-1:0] append_count;
  sby_entry_t append_first;
  sby_entry_t append_second;

  assign append = !i_clear && (rd_row_valid_r || bypass);
  assign append_row = rd_row_valid_r ? rd_row_r : queue_head_row;
  assign append_count = row_entries(append_row.slot[1].hitmap, append_row.trunc);

  always_comb begin
    if (append_row.slot[0].hitmap == '0) begin
      append_first = flag_entry(append_row.itag);
    end else begin
      append_first = slot_entry(append_row.itag, append_row.slot[0],
                                append_row.seg_end && (append_count == 3'd1));
    end
    if (append_row.trunc) begin
      append_second = flag_entry(append_row.itag);
    end else begin
      append_second = slot_entry(append_row.itag, append_row.slot[1], append_row.seg_end);
    end
  end

  // Entries stay packed from slot 0, so the view is the first four slots and
  // a half row never leaves a hole. The pop shift is built from steps of one,
  // two and four entries to save muxes. The places of the appended entries
  // are prepared for every pop count, as the port choice is.
  sby_entry_t [PREFETCH_ENTRIES-1:0] shift_one;
  sby_entry_t [PREFETCH_ENTRIES-1:0] shift_two;
  sby_entry_t [PREFETCH_ENTRIES-1:0] shift_four;
  logic [POP_CHOICES-1:0][PREFETCH_ENTRIES-1:0] choice_first_at;
  logic [POP_CHOICES-1:0][PREFETCH_ENTRIES-1:0] choice_second_at;
  logic [PREFETCH_ENTRIES-1:0] first_at;
  logic [PREFETCH_ENTRIES-1:0] second_at;

  always_comb begin
    first_at  = '0;
    second_at = '0;
    for (int p = 0; p < POP_CHOICES; p++) begin
      for (int k = 0; k < PREFETCH_ENTRIES; k++) begin
        choice_first_at[p][k] = !i_clear && (rd_row_valid_r || choice_bypass[p]) &&
            k == int'(choice_rem[p]);
        choice_second_at[p][k] = !i_clear && (rd_row_valid_r || choice_bypass[p]) &&
            append_count == 3'd2 && k == int'(choice_rem[p]) + 1;
      end
      first_at |= choice_first_at[p] & {PREFETCH_ENTRIES{pop_is[p]}};
      second_at |= choice_second_at[p] & {PREFETCH_ENTRIES{pop_is[p]}};
    end
  end

  always_comb begin
    shift_one = prefetch_ent_r;
    for (int k = 0; k + 1 < PREFETCH_ENTRIES; k++) begin
      if (i_pop[0]) shift_one[k] = prefetch_ent_r[k+1];
    end
    shift_two = shift_one;
    for (int k = 0; k + 2 < PREFETCH_ENTRIES; k++) begin
      if (i_pop[1]) shift_two[k] = shift_one[k+2];
    end
    shift_four = shift_two;
    for (int k = 0; k + 4 < PREFETCH_ENTRIES; k++) begin
      if (i_pop[2]) shift_four[k] = shift_two[k+4];
    end

    for (int k = 0; k < PREFETCH_ENTRIES; k++) begin
      prefetch_ent_nxt[k] = shift_four[k];
      if (first_at[k]) begin
        prefetch_ent_nxt[k] = append_first;
      end
      if (second_at[k]) begin
        prefetch_ent_nxt[k] = append_second;
      end
    end
    if (i_clear) begin
      prefetch_count_nxt = '0;
    end else if (append) begin
      prefetch_count_nxt = prefetch_rem + append_count;
    end else begin
      prefetch_count_nxt = prefetch_rem;
    end
  end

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
  // rows of each step are prepared from the current registers. The writes
  // and the port choice of each pop count then pick one, and the pop last.
  localparam int unsigned STEPS = 5;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned STEP_ZERO = 2;  // index of an unchanged row count

  logic row_open;
  logic row_open_nxt;
  logic [STEP_W-1:0] rows_in;
  logic [POP_CHOICES-1:0][STEP_W-1:0] choice_step;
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
    free_rows_nxt = '0;
    for (int p = 0; p < POP_CHOICES; p++) begin
      choice_step[p] = STEP_W'(STEP_ZERO) + rows_in - STEP_W'(choice_rd_sel[p]) -
          STEP_W'(choice_bypass[p]) - STEP_W'(row_open);
      free_rows_nxt |= free_rows_step[choice_step[p]] & {USED_W{pop_is[p]}};
    end
  end

  always_comb begin
    if (i_clear) begin
      free_slots_nxt = EOC_FREE_W'({USED_W'(REGION_ROWS), 1'b0});
    end else begin
      free_slots_nxt = EOC_FREE_W'({free_rows_nxt, combine_count_nxt == COMBINE_CNT_W'(1)});
    end
  end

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
      prefetch_count_r <= '0;
      commit_r <= '0;
      overflow_r <= 1'b0;
      free_slots_r <= EOC_FREE_W'({USED_W'(REGION_ROWS), 1'b0});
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
      prefetch_count_r <= prefetch_count_nxt;
      commit_r <= commit_nxt;
      overflow_r <= overflow_nxt;
      free_slots_r <= free_slots_nxt;
    end
  end

  // Data registers need no reset, every one is qualified by a count or valid.
  always_ff @(posedge i_clk) begin
    combine_slot_r <= combine_slot_nxt;
    queue_row_r <= queue_row_nxt;
    rd_row_r <= rd_row_nxt;
    prefetch_ent_r <= prefetch_ent_nxt;
  end

  // OUTPUTS
  assign o_free_slots = free_slots_r;

  // A reduced prefetch of one row shows only its two entries
  always_comb begin
    for (int k = 0; k < EOC_VIEW; k++) begin
      o_ent_valid[k] = k < int'(prefetch_count_r);
      o_ent[k] = '0;
    end
    for (int k = 0; k < EOC_VIEW && k < PREFETCH_ENTRIES; k++) begin
      o_ent[k] = prefetch_ent_r[k];
    end
  end

  assign o_commit_ptr = commit_r;
  assign o_empty = (combine_count_r == '0) && !held_r && (queue_count_r == '0) && sram_empty &&
      rd_pipe_empty && (prefetch_count_r == '0);
  assign o_overflow = overflow_r;

  // Every flop above changes only on a write, a pop, a clear, a held row, a
  // queue pop, a read in flight or a falling overflow strobe. The pop, the
  // queue pop and the read all depend on i_pop, so they are covered by the
  // counts they need (a shown entry, a queued row, a stored row). This keeps
  // the pop input off the clock request.
  assign o_clk_req = i_wr_valid || i_clear || (prefetch_count_r != '0) || held_r ||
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

  property p_prefetch_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    append |-> (4'(prefetch_rem) + 4'(append_count)) <= 4'(PREFETCH_ENTRIES);
  endproperty
  a_prefetch_no_overflow :
  assert property (p_prefetch_no_overflow);

  property p_pop_within_valid;
    @(posedge i_clk) disable iff (!i_rst_n) PREFETCH_CNT_W'(i_pop) <= prefetch_count_r;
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
        (prefetch_ent_nxt == prefetch_ent_r) && (prefetch_count_nxt == prefetch_count_r) &&
        (commit_nxt == commit_r) && (overflow_nxt == overflow_r) &&
        (free_slots_nxt == free_slots_r) && !sram_cs;
  endproperty
  a_clock_request :
  assert property (p_clock_request);

  property p_pop_clocked;
    @(posedge i_clk) disable iff (!i_rst_n) (i_pop != '0) |-> o_clk_req;
  endproperty
  a_pop_clocked :
  assert property (p_pop_clocked);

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

  // FORMAL CHECK PROPERTIES
  a_pop_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) sva_pop_ok);
  a_empty_all_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> sva_region_q.size() == 0);
  a_commit_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit_ptr == sva_commit_r);
  a_builder_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> sva_rule_ok_r);
  a_overflow_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow == sva_drop_r);
`endif

endmodule

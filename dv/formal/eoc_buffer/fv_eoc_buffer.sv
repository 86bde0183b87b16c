// Formal harness of the end-of-column buffer: entry order, no loss and the committed pointer.
module fv_eoc_buffer
  import sby_pkg::*;
#(
    parameter int unsigned ROWS = EOC_ROWS,
    parameter int unsigned FLAG_ROWS = MAX_IN_FLIGHT,
    parameter int unsigned RING_ENTRIES = 12,
    parameter int unsigned SEQ_W = QROW_W
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_clear,
    input itagl_t                     i_alloc_ptr,
    input logic                       i_wr_valid,
    input logic                       i_wr_region,
    input logic                       i_wr_seg_end,
    input logic                       i_wr_seg_trunc,
    input logic        [   POP_W-1:0] i_pop,
    input itagl_t                     i_watch_itag   // held constant
);

  localparam int unsigned SEQ_COUNT = 1 << SEQ_W;
  localparam int unsigned ADDR_W = $clog2(ROWS);
  localparam int unsigned PENDING_W = 8;
  localparam logic [HITMAP_W-1:0] REGION_HITMAP = 16'h0001;

  sby_eoc_wr_t wr;
  logic [EOC_FREE_W-1:0] free_slots;
  logic [EOC_VIEW-1:0] ent_valid;
  sby_entry_t [EOC_VIEW-1:0] ent;
  itagl_t commit_ptr;
  logic empty;
  logic overflow;
  logic clk_req;

  // WRITES
  // Each region carries its write sequence number in the qrow field, and the
  // segment ITAGL follows the sequencer's order.
  logic [SEQ_W-1:0] wr_seq_r;
  itagl_t seg_itag_r;
  logic write;

  assign write = i_rst_n && i_wr_valid && !i_clear;

  always_comb begin
    wr            = '0;
    wr.itag       = seg_itag_r;
    wr.has_region = i_wr_region;
    wr.qrow       = QROW_W'(wr_seq_r);
    wr.hitmap     = i_wr_region ? REGION_HITMAP : '0;
    wr.seg_end    = i_wr_seg_end;
    wr.seg_trunc  = i_wr_seg_trunc;
  end

  // DUT
  sby_eoc_buffer #(
      .ROWS     (ROWS),
      .FLAG_ROWS(FLAG_ROWS),
      .RING_ENTRIES(RING_ENTRIES)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_alloc_ptr (i_alloc_ptr),
      .i_wr_valid  (i_wr_valid),
      .i_wr        (wr),
      .o_free_slots(free_slots),
      .o_ent_valid (ent_valid),
      .o_ent       (ent),
      .i_pop       (i_pop),
      .o_commit_ptr(commit_ptr),
      .o_empty     (empty),
      .o_overflow  (overflow),
      .o_clk_req   (clk_req)
  );

  // REFERENCE
  // The ITAGL of every written region, by sequence number, and the entries
  // still owed to the builder for the watched ITAGL.
  itagl_t seq_itag_r[SEQ_COUNT];
  logic [SEQ_W-1:0] expect_seq_r;
  logic [PENDING_W-1:0] written_r;
  logic [PENDING_W-1:0] popped_r;
  logic seg_trunc_r;
  logic [PENDING_W-1:0] watch_owed_r;
  logic cut_r;  // the open segment has lost a region
  logic expect_overflow_r;
  logic seg_region_r;  // the open segment has written a region
  logic [1:0] open_row_r;  // regions waiting in the open combining row
  logic [PENDING_W-1:0] held_segs_r;  // segments with entries not yet all popped
  logic sram_appended_r;

  logic seg_trunc;
  logic watch_write;
  logic [PENDING_W-1:0] watch_added;
  logic [PENDING_W-1:0] watch_popped;
  logic [PENDING_W-1:0] regions_popped;
  logic [SEQ_W-1:0] expect_seq;
  logic pop_ok;
  logic expect_drop;
  logic seg_has_entries;
  logic [PENDING_W-1:0] ends_popped;

  assign seg_trunc = seg_trunc_r || i_wr_seg_trunc;
  assign watch_write = write && (seg_itag_r == i_watch_itag);
  assign watch_added = PENDING_W'(watch_write && i_wr_region) +
      PENDING_W'(watch_write && i_wr_seg_end && seg_trunc);

  // A region is dropped when no slot is free, and so is the rest of its
  // segment.
  assign expect_drop = write && i_wr_region && ((free_slots == '0) || cut_r);
  assign seg_has_entries = seg_region_r || i_wr_region || seg_trunc;

  // Popped entries, oldest first: regions in write order with their ITAGL, and
  // flag-only entries closing a segment.
  always_comb begin
    pop_ok = 1'b1;
    expect_seq = expect_seq_r;
    watch_popped = '0;
    regions_popped = '0;
    ends_popped = '0;
    for (int k = 0; k < EOC_VIEW; k++) begin
      if (k < int'(i_pop)) begin
        if (!ent_valid[k]) begin
          pop_ok = 1'b0;
        end
        if (ent[k].itag == i_watch_itag) begin
          watch_popped = watch_popped + PENDING_W'(1);
        end
        if (ent[k].seg_end) begin
          ends_popped = ends_popped + PENDING_W'(1);
        end
        if (ent[k].flag_only) begin
          if (!ent[k].seg_end) begin
            pop_ok = 1'b0;
          end
        end else begin
          if (ent[k].qrow != expect_seq || expect_seq == wr_seq_r ||
              ent[k].itag != seq_itag_r[expect_seq] || ent[k].hitmap != REGION_HITMAP) begin
            pop_ok = 1'b0;
          end
          expect_seq = expect_seq + SEQ_W'(1);
          regions_popped = regions_popped + PENDING_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_seq_r     <= '0;
      seg_itag_r   <= '0;
      expect_seq_r <= '0;
      written_r    <= '0;
      popped_r     <= '0;
      seg_trunc_r  <= 1'b0;
      watch_owed_r <= '0;
      cut_r        <= 1'b0;
      seg_region_r <= 1'b0;
      open_row_r   <= '0;
      held_segs_r  <= '0;
    end else if (i_clear) begin
      seg_itag_r   <= i_alloc_ptr;
      expect_seq_r <= wr_seq_r;
      written_r    <= '0;
      popped_r     <= '0;
      seg_trunc_r  <= 1'b0;
      watch_owed_r <= '0;
      cut_r        <= 1'b0;
      seg_region_r <= 1'b0;
      open_row_r   <= '0;
      held_segs_r  <= '0;
    end else begin
      if (write && i_wr_seg_end) begin
        cut_r <= 1'b0;
        seg_region_r <= 1'b0;
        open_row_r <= '0;
      end else if (write) begin
        cut_r <= cut_r || expect_drop;
        seg_region_r <= seg_has_entries;
        if (i_wr_region && !expect_drop) begin
          open_row_r <= (open_row_r == 2'd2) ? 2'd1 : open_row_r + 2'd1;
        end
      end
      held_segs_r <= held_segs_r + PENDING_W'(write && i_wr_seg_end && seg_has_entries) -
          ends_popped;
      if (write && i_wr_region) begin
        wr_seq_r <= wr_seq_r + SEQ_W'(1);
        written_r <= written_r + PENDING_W'(1);
      end
      if (write && i_wr_seg_end) begin
        seg_itag_r  <= seg_itag_r + itagl_t'(1);
        seg_trunc_r <= 1'b0;
      end else if (write) begin
        seg_trunc_r <= seg_trunc;
      end
      expect_seq_r <= expect_seq;
      popped_r <= popped_r + regions_popped;
      watch_owed_r <= watch_owed_r + watch_added - watch_popped;
    end
    if (write && i_wr_region) begin
      seq_itag_r[wr_seq_r] <= seg_itag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_overflow_r <= 1'b0;
      sram_appended_r   <= 1'b0;
    end else begin
      expect_overflow_r <= expect_drop && !i_clear;
      sram_appended_r   <= sram_appended_r || u_dut.rd_row_valid_r;
    end
  end

  // CHECKS
  logic view_ok;
  logic commit_ok;
  logic builder_rule_ok;

  always_comb begin
    view_ok = 1'b1;
    for (int k = 0; k + 1 < EOC_VIEW; k++) begin
      if (ent_valid[k+1] && !ent_valid[k]) begin
        view_ok = 1'b0;
      end
    end
  end

  assign commit_ok = commit_ptr == seg_itag_r;

  logic sram_ok;

  assign sram_ok = (u_dut.sram_count_r <= (ADDR_W + 1)'(ROWS)) &&
      !(u_dut.wr_sel && u_dut.sram_count_r == (ADDR_W + 1)'(ROWS));

  // Once the committed pointer has passed the watched ITAGL, a high empty
  // flag or a later ITAGL at the head means that nothing of it is left to pop.
  assign builder_rule_ok = !itag_older(i_watch_itag, commit_ptr) ||
      !(empty || (ent_valid[0] && itag_older(i_watch_itag, ent[0].itag))) || (watch_owed_r == '0);

  // The empty flag leaves out the open row, which pairs the open segment's
  // regions and keeps a full pair until the next region or the end. Every
  // region not yet popped must then be one of the newest that row holds.
  logic [PENDING_W-1:0] unpopped;
  logic open_only;

  assign unpopped = written_r - popped_r;
  assign open_only = (unpopped <= PENDING_W'(open_row_r)) &&
      ((unpopped < PENDING_W'(1)) || (seq_itag_r[expect_seq_r] == seg_itag_r)) &&
      ((unpopped < PENDING_W'(2)) || (seq_itag_r[expect_seq_r+SEQ_W'(1)] == seg_itag_r));

  // PROPERTIES
`ifdef FORMAL
  logic first_r = 1'b1;
  logic live_r = 1'b0;
  itagl_t watch_itag_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    watch_itag_r <= i_watch_itag;
    if (!i_rst_n) begin
      live_r <= 1'b1;
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  // The deep tasks start the data registers at zero and leave out clear and
  // later resets, to reach the SRAM round trip within the time limit. The
  // shallow full-size task keeps both.
`ifdef FV_DATA_ZERO
  m_data_zero :
  assume property (@(posedge i_clk) !first_r || (u_dut.u_ring.ent_r == '0 &&
      u_dut.queue_row_r == '0 && u_dut.combine_slot_r == '0 && u_dut.rd_row_r == '0));
`endif
`ifdef FV_DEEP
  m_deep_no_reset :
  assume property (@(posedge i_clk) first_r || i_rst_n);
  m_deep_no_clear :
  assume property (@(posedge i_clk) !i_clear);
`endif
  m_watch_constant :
  assume property (@(posedge i_clk) first_r || i_watch_itag == watch_itag_r);
`ifdef FV_OVERFLOW
`ifdef FV_NO_TRUNC
  m_no_trunc :
  assume property (@(posedge i_clk) !i_wr_seg_trunc);
`endif
`else
  // Regions dropped by the buffer are left to the overflow tasks, so the
  // order checks see every region that was written.
  m_no_drop :
  assume property (@(posedge i_clk) !u_dut.drop);
`endif

  m_pop_range :
  assume property (@(posedge i_clk) i_pop <= POP_W'(EOC_VIEW));
  m_pop_valid :
  assume property (@(posedge i_clk) (i_pop == '0) || ent_valid[i_pop-POP_W'(1)]);
  m_no_pop_in_clear :
  assume property (@(posedge i_clk) !i_clear || i_pop == '0);
  m_clear_window :
  assume property (@(posedge i_clk) !i_clear || (i_alloc_ptr - seg_itag_r) <= 7'd8);
  // The trigger window: no more segments with entries than flag rows
  m_flag_rows :
  assume property (@(posedge i_clk) !write || held_segs_r < PENDING_W'(FLAG_ROWS));

  a_sram_bound :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || sram_ok);
`ifdef FV_OVERFLOW
  a_overflow_exact :
  assert property (@(posedge i_clk) !live_r || overflow == expect_overflow_r);
`else
`ifndef FV_SKIP_ORDER
  a_pop_order :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || i_clear || pop_ok);
`endif
`ifndef FV_ORDER_ONLY
  a_view_prefix :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || view_ok);
  a_empty_all_popped :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || !empty || open_only);
  a_commit_ptr :
  assert property (@(posedge i_clk) !live_r || commit_ok);
  a_builder_rule :
  assert property (@(posedge i_clk) !live_r || !i_rst_n || builder_rule_ok);
`endif
`endif

  c_drained :
  cover property (@(posedge i_clk) live_r && i_rst_n && empty && popped_r >= PENDING_W'(6));
  c_empty_open_pair :
  cover property (@(posedge i_clk) live_r && i_rst_n && empty && popped_r != '0 &&
      unpopped == PENDING_W'(2));
  c_sram_read :
  cover property (@(posedge i_clk) live_r && i_rst_n && u_dut.rd_row_valid_r);
`ifdef FV_OVERFLOW
  c_cut_drop :
  cover property (@(posedge i_clk) live_r && i_rst_n && cut_r && free_slots != '0 && expect_drop);
`endif
  c_round_trip :
  cover property (@(posedge i_clk) live_r && i_rst_n && sram_appended_r && i_pop != '0 &&
      u_dut.sram_count_r != '0);
  c_watch_flag_popped :
  cover property (@(posedge i_clk) live_r && i_rst_n && watch_popped >= PENDING_W'(2) &&
      ent[1].flag_only && i_pop == POP_W'(2));
`else
  a_pop_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) pop_ok);
  a_view_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) view_ok);
  a_empty_all_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty |-> open_only);
  a_overflow_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow == expect_overflow_r);
  a_sram_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sram_ok);
  a_commit_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_ok);
  a_builder_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) builder_rule_ok);
`endif

endmodule

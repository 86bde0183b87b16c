// Formal harness of the entry ring: arrival order, single delivery and the held count.
module fv_entry_ring
  import sby_pkg::*;
#(
    parameter int unsigned ENTRIES = 12,
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1),
    localparam int unsigned APPEND_MAX = 2,
    localparam int unsigned APPEND_W = 2
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_clear,
    input logic       [  APPEND_W-1:0] i_append_count,
    input sby_entry_t [APPEND_MAX-1:0] i_append_ent,    // qrow replaced by the sequence
    input logic       [     POP_W-1:0] i_pop,
    input logic                        i_watch          // follow the first entry appended
);

  localparam int unsigned SEQ_W = QROW_W;

  logic [COUNT_W-1:0] count;
  logic [EOC_VIEW-1:0] ent_valid;
  sby_entry_t [EOC_VIEW-1:0] ent;

  // DUT
  sby_entry_ring #(
      .ENTRIES(ENTRIES)
  ) u_ring (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_append_count(i_append_count),
      .i_append_ent  (i_append_ent),
      .i_pop         (i_pop),
      .o_count       (count),
      .o_ent_valid   (ent_valid),
      .o_ent         (ent)
  );

  // SEQUENCE
  // Every entry carries its arrival number in the qrow field, which the ring
  // never reads, so order, loss and repeats all show as a wrong number.
  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] out_seq_r;
  logic [SEQ_W-1:0] held;

  assign held = in_seq_r - out_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r  <= '0;
      out_seq_r <= '0;
    end else if (i_clear) begin
      out_seq_r <= in_seq_r;
    end else begin
      in_seq_r  <= in_seq_r + SEQ_W'(i_append_count);
      out_seq_r <= out_seq_r + SEQ_W'(i_pop);
    end
  end

  // WATCHED ENTRY
  // Every field of one entry is followed from its append to its pop, so a
  // slot overwritten while held shows even where the sequence is right.
  logic watch_r;
  sby_entry_t watch_ent_r;
  logic [SEQ_W-1:0] watch_pos;
  logic watch_popped;

  assign watch_pos = watch_ent_r.qrow - out_seq_r;
  assign watch_popped = watch_pos < SEQ_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      watch_r <= 1'b0;
      watch_ent_r <= '0;
    end else if (watch_r && watch_popped) begin
      watch_r <= 1'b0;
    end else if (!watch_r && i_watch && (i_append_count != '0)) begin
      watch_r <= 1'b1;
      watch_ent_r <= i_append_ent[0];
    end
  end

  // CHECKS
  // The slots are read inside the ring, so the checks are inductive and the
  // proof does not stop at a depth.
  logic pointers_ok;
  logic order_ok;
  logic view_ok;
  logic pop_ok;
  logic watch_ok;
  logic count_ok;
  logic view_regs_ok;

  always_comb begin
    pointers_ok = 1'b0;
    for (int s = 0; s < ENTRIES; s++) begin
      pointers_ok = pointers_ok || (u_ring.head_r == ENTRIES'(1) << s);
    end
    for (int s = 0; s < ENTRIES; s++) begin
      for (int c = 0; c <= ENTRIES; c++) begin
        if (u_ring.count_r == COUNT_W'(c)) begin
          pointers_ok = pointers_ok &&
              (u_ring.tail_r[s] == u_ring.head_r[(s+ENTRIES-c%ENTRIES)%ENTRIES]);
        end
      end
    end

    // Slot s holds position k when the head is k slots before it
    order_ok = 1'b1;
    watch_ok = !watch_r || (watch_pos < held);
    for (int s = 0; s < ENTRIES; s++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (u_ring.head_r[(s+ENTRIES-k)%ENTRIES] && SEQ_W'(k) < held) begin
          order_ok = order_ok && (u_ring.ent_r[s].qrow == out_seq_r + SEQ_W'(k));
          if (watch_r && watch_pos == SEQ_W'(k)) begin
            watch_ok = watch_ok && (u_ring.ent_r[s] == watch_ent_r);
          end
        end
      end
    end

    view_ok = 1'b1;
    for (int j = 0; j < EOC_VIEW; j++) begin
      view_ok = view_ok && (ent_valid[j] == (SEQ_W'(j) < held));
      for (int s = 0; s < ENTRIES; s++) begin
        if (u_ring.head_r[(s+ENTRIES-j%ENTRIES)%ENTRIES] && SEQ_W'(j) < held) begin
          view_ok = view_ok && (ent[j] == u_ring.ent_r[s]);
        end
      end
    end

    // Popped entries leave in arrival order, and the watched one unchanged
    pop_ok = 1'b1;
    for (int j = 0; j < EOC_VIEW; j++) begin
      if (j < int'(i_pop)) begin
        pop_ok = pop_ok && (ent[j].qrow == out_seq_r + SEQ_W'(j));
        if (watch_r && watch_pos == SEQ_W'(j)) begin
          pop_ok = pop_ok && (ent[j] == watch_ent_r);
        end
      end
    end

    count_ok = (held <= SEQ_W'(ENTRIES)) && (SEQ_W'(count) == held);

    // The view's ordering fields and valids leave flops, which hold what the
    // view mux of the head flops shows and the count's valid prefix
    view_regs_ok = 1'b1;
    for (int j = 0; j < EOC_VIEW; j++) begin
      view_regs_ok = view_regs_ok && (ent[j] == sby_entry_t'(u_ring.view[j])) &&
          (ent_valid[j] == (j < int'(count)));
    end
  end

  // PROPERTIES
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_append_range :
  assume property (@(posedge i_clk) i_append_count <= APPEND_W'(APPEND_MAX));
  m_pop_held :
  assume property (@(posedge i_clk) i_pop <= POP_W'(EOC_VIEW) && SEQ_W'(i_pop) <= held);
  m_no_overflow :
  assume property (@(posedge i_clk) i_clear || (held - SEQ_W'(i_pop) + SEQ_W'(i_append_count)) <=
      SEQ_W'(ENTRIES));

  for (genvar a = 0; a < APPEND_MAX; a++) begin : g_append
    m_sequence :
    assume property (@(posedge i_clk) i_append_ent[a].qrow == in_seq_r + SEQ_W'(a));
  end

  // The slot invariants and the view flops' match with the head's view mux
  // are proved by the prove task. The view task takes them as given, which
  // keeps each induction within the time limit.
`ifdef FV_VIEW
  m_pointers :
  assume property (@(posedge i_clk) !i_rst_n || pointers_ok);
  m_order :
  assume property (@(posedge i_clk) !i_rst_n || order_ok);
  m_count :
  assume property (@(posedge i_clk) !i_rst_n || count_ok);
  m_view_regs :
  assume property (@(posedge i_clk) !i_rst_n || view_regs_ok);
  a_view :
  assert property (@(posedge i_clk) !i_rst_n || view_ok);
  a_pop :
  assert property (@(posedge i_clk) !i_rst_n || pop_ok);
  a_watch :
  assert property (@(posedge i_clk) !i_rst_n || watch_ok);
`else
  a_pointers :
  assert property (@(posedge i_clk) !i_rst_n || pointers_ok);
  a_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);
  a_count :
  assert property (@(posedge i_clk) !i_rst_n || count_ok);
  a_view_regs :
  assert property (@(posedge i_clk) !i_rst_n || view_regs_ok);
`endif

  // COVERS
  c_full_turn :
  cover property (@(posedge i_clk) i_rst_n && !i_clear && count == COUNT_W'(ENTRIES) &&
      i_pop == POP_W'(EOC_VIEW) && u_ring.head_r[ENTRIES-1]);
  c_watch_last_view :
  cover property (@(posedge i_clk) i_rst_n && !i_clear && watch_r && watch_popped &&
      watch_pos == SEQ_W'(EOC_VIEW - 1) && i_append_count == APPEND_W'(APPEND_MAX));

endmodule

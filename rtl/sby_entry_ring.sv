// Ring of entries that shows a group's oldest entries to the event builder.
module sby_entry_ring
  import sby_pkg::*;
#(
    parameter int unsigned ENTRIES = 12,  // fewer only for the formal proof
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1),
    localparam int unsigned APPEND_MAX = 2,
    localparam int unsigned APPEND_W = $clog2(APPEND_MAX + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic       [  APPEND_W-1:0] i_append_count,  // 0 to 2
    input  sby_entry_t [APPEND_MAX-1:0] i_append_ent,
    input  logic       [     POP_W-1:0] i_pop,
    output logic       [   COUNT_W-1:0] o_count,
    output logic       [  EOC_VIEW-1:0] o_ent_valid,
    output sby_entry_t [  EOC_VIEW-1:0] o_ent
);

  localparam int unsigned POP_CHOICES = EOC_VIEW + 1;
  localparam int unsigned FILL_W = $clog2(ENTRIES + APPEND_MAX + 1);
  localparam int unsigned ENTRY_W = $bits(sby_entry_t);
  localparam logic [ENTRIES-1:0] FIRST_SLOT = ENTRIES'(1);
  localparam int unsigned ORDER_POS = EOC_VIEW + EOC_VIEW;  // head + 0 to head + 7

  // The fields of an entry that reach the builder's pop within the cycle
  typedef struct packed {
    itagl_t itag;
    logic   flag_only;
    logic   seg_end;
  } order_t;

  // STATE
  // Both pointers are one-hot. A move is then a rotation, and the view mux
  // is an AND-OR whose selects come straight from the head flops.
  logic [ENTRIES-1:0] head_r;  // oldest entry
  logic [ENTRIES-1:0] head_nxt;
  logic [ENTRIES-1:0] tail_r;  // next slot written
  logic [ENTRIES-1:0] tail_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  sby_entry_t [ENTRIES-1:0] ent_r;
  sby_entry_t [ENTRIES-1:0] ent_nxt;

  // APPEND
  logic write_first;
  logic write_second;

  assign write_first  = !i_clear && (i_append_count != '0);
  assign write_second = !i_clear && (i_append_count == APPEND_W'(2));

  always_comb begin
    ent_nxt = ent_r;
    for (int k = 0; k < ENTRIES; k++) begin
      if (write_first && tail_r[k]) begin
        ent_nxt[k] = i_append_ent[0];
      end
      if (write_second && tail_r[(k+ENTRIES-1)%ENTRIES]) begin
        ent_nxt[k] = i_append_ent[1];
      end
    end
  end

  // POINTERS AND COUNT
  // The pop arrives late, so the head and count of every pop count are
  // formed from registers and the appended count, and the pop picks one.
  logic [FILL_W-1:0] filled;
  logic [POP_CHOICES-1:0][ENTRIES-1:0] head_step;
  logic [POP_CHOICES-1:0][COUNT_W-1:0] count_step;

  assign filled = FILL_W'(count_r) + FILL_W'(write_first) + FILL_W'(write_second);

  always_comb begin
    for (int p = 0; p < POP_CHOICES; p++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        head_step[p][(k+p)%ENTRIES] = head_r[k];
      end
      count_step[p] = COUNT_W'(filled - FILL_W'(p));
    end

    head_nxt  = head_step[0];
    count_nxt = count_step[0];
    for (int p = 1; p < POP_CHOICES; p++) begin
      if (i_pop == POP_W'(p)) begin
        head_nxt  = head_step[p];
        count_nxt = count_step[p];
      end
    end

    tail_nxt = tail_r;
    for (int k = 0; k < ENTRIES; k++) begin
      if (write_second) begin
        tail_nxt[(k+2)%ENTRIES] = tail_r[k];
      end else if (write_first) begin
        tail_nxt[(k+1)%ENTRIES] = tail_r[k];
      end
    end

    // A clear also puts both pointers back on the first slot, so that no
    // entry from before it can reappear behind the head.
    if (i_clear) begin
      head_nxt  = FIRST_SLOT;
      tail_nxt  = FIRST_SLOT;
      count_nxt = '0;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= FIRST_SLOT;
      tail_r  <= FIRST_SLOT;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // Slots need no reset, the count qualifies them
  always_ff @(posedge i_clk) begin
    ent_r <= ent_nxt;
  end

  // REGISTERED VIEW
  // The ordering fields and the valids of the view reach the builder's pop
  // within the cycle, so they leave from flops. The ordering fields of the
  // entries at head + 0 to head + 7 are formed from the slots as this cycle's
  // appends leave them, and the late pop picks which four load the view, as
  // it picks the head and the count. A clear or a reset puts the head on the
  // first slot, so the view then loads the first slots. The flops thus always
  // hold what the view mux of the head flops would show, valid or not.
  order_t [ENTRIES-1:0] order_nxt;  // of every slot after the appends
  order_t [ORDER_POS-1:0] order_pos;
  order_t [POP_CHOICES-1:0][EOC_VIEW-1:0] order_step;
  order_t [EOC_VIEW-1:0] order_first;
  order_t [EOC_VIEW-1:0] view_order_r;
  order_t [EOC_VIEW-1:0] view_order_nxt;
  logic [POP_CHOICES-1:0][EOC_VIEW-1:0] valid_step;
  logic [EOC_VIEW-1:0] view_valid_r;
  logic [EOC_VIEW-1:0] view_valid_nxt;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      order_nxt[k].itag = ent_nxt[k].itag;
      order_nxt[k].flag_only = ent_nxt[k].flag_only;
      order_nxt[k].seg_end = ent_nxt[k].seg_end;
    end
    for (int i = 0; i < ORDER_POS; i++) begin
      order_pos[i] = '0;
      for (int k = 0; k < ENTRIES; k++) begin
        order_pos[i] = order_pos[i] | (order_nxt[(k+i)%ENTRIES] & {$bits(order_t){head_r[k]}});
      end
    end
    for (int j = 0; j < EOC_VIEW; j++) begin
      order_first[j] = order_nxt[j%ENTRIES];
    end

    for (int p = 0; p < POP_CHOICES; p++) begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        order_step[p][j] = order_pos[j+p];
        valid_step[p][j] = COUNT_W'(j) < count_step[p];
      end
    end

    view_order_nxt = order_step[0];
    view_valid_nxt = valid_step[0];
    for (int p = 1; p < POP_CHOICES; p++) begin
      if (i_pop == POP_W'(p)) begin
        view_order_nxt = order_step[p];
        view_valid_nxt = valid_step[p];
      end
    end

    if (i_clear) begin
      view_order_nxt = order_first;
      view_valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_valid_r <= '0;
    end else begin
      view_valid_r <= view_valid_nxt;
    end
  end

  // The ordering fields follow the slots, which have no reset either
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_order_r <= order_first;
    end else begin
      view_order_r <= view_order_nxt;
    end
  end

  // VIEW
  // The payload fields go only to the builder's beat registers, so they keep
  // the 12:1 mux from the head flops.
  logic [EOC_VIEW-1:0][ENTRY_W-1:0] view;

  always_comb begin
    for (int j = 0; j < EOC_VIEW; j++) begin
      view[j] = '0;
      for (int k = 0; k < ENTRIES; k++) begin
        view[j] = view[j] | (ent_r[(k+j)%ENTRIES] & {ENTRY_W{head_r[k]}});
      end
      o_ent[j] = sby_entry_t'(view[j]);
      o_ent[j].itag = view_order_r[j].itag;
      o_ent[j].flag_only = view_order_r[j].flag_only;
      o_ent[j].seg_end = view_order_r[j].seg_end;
    end
  end

  assign o_ent_valid = view_valid_r;

  assign o_count = count_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [ENTRIES-1:0] sva_tail;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      sva_tail[(k+int'(count_r))%ENTRIES] = head_r[k];
    end
  end

  a_append_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_append_count <= APPEND_W'(APPEND_MAX));

  a_pop_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop <= POP_W'(EOC_VIEW));

  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_pop) <= int'(count_r));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear |-> int'(count_r) - int'(i_pop) + int'(i_append_count) <= int'(ENTRIES));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(ENTRIES));

  a_head_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(head_r));

  a_tail_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == sva_tail);

  for (genvar j = 0; j + 1 < EOC_VIEW; j++) begin : g_view
    a_view_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ent_valid[j+1] |-> o_ent_valid[j]);
  end

  a_idle_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_clear && (i_append_count == '0) && (i_pop == '0)) |->
      (head_nxt == head_r) && (tail_nxt == tail_r) && (count_nxt == count_r) && (ent_nxt == ent_r) &&
      (view_order_nxt == view_order_r) && (view_valid_nxt == view_valid_r));

  // The view flops show what the view mux of the head flops shows
  logic sva_view_regs_ok;

  always_comb begin
    sva_view_regs_ok = 1'b1;
    for (int j = 0; j < EOC_VIEW; j++) begin
      sva_view_regs_ok = sva_view_regs_ok && (o_ent[j] == sby_entry_t'(view[j])) &&
          (o_ent_valid[j] == (j < int'(count_r)));
    end
  end

  a_view_regs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_view_regs_ok);

  // Entries in arrival order, kept outside the ring, against which the view
  // and the count are compared
  sby_entry_t sva_model_q[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sva_model_q.delete();
    end else begin
      for (int j = 0; j < EOC_VIEW; j++) begin
        if (j < int'(i_pop) && sva_model_q.size() > 0) sva_model_q.pop_front();
      end
      for (int a = 0; a < int'(APPEND_MAX); a++) begin
        if (a < int'(i_append_count)) sva_model_q.push_back(i_append_ent[a]);
      end
    end
  end

  logic sva_order_ok;

  always_comb begin
    sva_order_ok = int'(count_r) == sva_model_q.size();
    for (int j = 0; j < EOC_VIEW; j++) begin
      if (j < sva_model_q.size()) begin
        sva_order_ok = sva_order_ok && (o_ent[j] == sva_model_q[j]);
      end
    end
  end

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_order_ok);
`endif

endmodule

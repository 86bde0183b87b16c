// Entry queue between one group's end-of-column view and the event select.
module sby_event_queue
  import sby_pkg::*;
#(
    parameter int unsigned HEAD_STEP_MAX = 2,  // ITAGs the head passes per cycle
    localparam int unsigned HEAD_STEP_W = $clog2(HEAD_STEP_MAX + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    input  itagl_t                       i_head,
    input  logic       [HEAD_STEP_W-1:0] i_head_step,
    // END-OF-COLUMN VIEW
    input  logic       [   EOC_VIEW-1:0] i_view_valid,
    input  sby_entry_t [   EOC_VIEW-1:0] i_view,
    output logic       [      POP_W-1:0] o_view_pop,
    input  logic                         i_eoc_empty,
    // SELECT VIEW
    output logic       [   EOC_VIEW-1:0] o_valid,
    output sby_entry_t [   EOC_VIEW-1:0] o_ent,
    output logic       [   EOC_VIEW-1:0] o_at_head,
    output logic       [   EOC_VIEW-1:0] o_at_next,
    input  logic       [   EOC_VIEW-1:0] i_pop,
    output logic                         o_empty,
    output logic                         o_clk_req
);

  localparam int unsigned QUEUE_DEPTH = 6;  // entries held per group
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned NEAR_W = HEAD_STEP_MAX + 2;  // distances 0 to HEAD_STEP_MAX + 1

  // STATE
  logic [QUEUE_CNT_W-1:0] count_r;
  logic [QUEUE_CNT_W-1:0] count_nxt;
  sby_entry_t [QUEUE_DEPTH-1:0] ent_r;
  sby_entry_t [QUEUE_DEPTH-1:0] ent_nxt;
  logic [QUEUE_DEPTH-1:0] at_head_r;  // entry belongs to the head event
  logic [QUEUE_DEPTH-1:0] at_head_nxt;
  logic [QUEUE_DEPTH-1:0] at_next_r;  // entry belongs to the event after it
  logic [QUEUE_DEPTH-1:0] at_next_nxt;

  // REFILL
  // The pop to the buffer depends only on the queue's own count and the
  // view's valid prefix, so the select works on registered entries.
  logic [QUEUE_CNT_W-1:0] room;
  logic [QUEUE_CNT_W-1:0] kept;
  logic [POP_W-1:0] shown;
  logic [POP_W-1:0] popped;

  always_comb begin
    popped = '0;
    shown  = '0;
    for (int j = 0; j < EOC_VIEW; j++) begin
      popped = popped + POP_W'(i_pop[j]);
      shown  = shown + POP_W'(i_view_valid[j]);
    end
  end

  assign room = QUEUE_CNT_W'(QUEUE_DEPTH) - count_r;
  assign kept = count_r - QUEUE_CNT_W'(popped);

  always_comb begin
    if (i_clear) begin
      o_view_pop = '0;
    end else if (QUEUE_CNT_W'(shown) > room) begin
      o_view_pop = POP_W'(room);
    end else begin
      o_view_pop = shown;
    end
  end

  assign count_nxt = i_clear ? '0 : kept + QUEUE_CNT_W'(o_view_pop);

  // HEAD DISTANCE
  // Every held and shown entry is compared with the head and the next few
  // ITAGs, and the head's step picks the two flags kept for the next cycle.
  // This keeps the ITAG compare off the select's path into the pop.
  logic [QUEUE_DEPTH-1:0][NEAR_W-1:0] held_near;
  logic [EOC_VIEW-1:0][NEAR_W-1:0] view_near;

  always_comb begin
    for (int d = 0; d < NEAR_W; d++) begin
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        held_near[k][d] = ent_r[k].itag == (i_head + itagl_t'(d));
      end
      for (int j = 0; j < EOC_VIEW; j++) begin
        view_near[j][d] = i_view[j].itag == (i_head + itagl_t'(d));
      end
    end
  end

  // SHIFT
  // The next queue is formed for every pop count first, so the select's
  // pop, which arrives last, only drives the final mux. A place at or past
  // the new count is never read, so it takes the last view entry and the
  // view pop is not compared.
  sby_entry_t [EOC_VIEW:0][QUEUE_DEPTH-1:0] shifted;
  logic [EOC_VIEW:0][QUEUE_DEPTH-1:0][NEAR_W-1:0] shifted_near;
  logic [EOC_VIEW:0] pop_is;
  logic [POP_W-1:0] pop_count;
  logic [QUEUE_DEPTH-1:0][NEAR_W-1:0] near_nxt;

  always_comb begin
    for (int p = 0; p <= EOC_VIEW; p++) begin
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        shifted[p][k] = i_view[EOC_VIEW-1];
        shifted_near[p][k] = view_near[EOC_VIEW-1];
        if (k + p < int'(count_r)) begin
          shifted[p][k] = ent_r[(k+p)%QUEUE_DEPTH];
          shifted_near[p][k] = held_near[(k+p)%QUEUE_DEPTH];
        end else begin
          for (int j = 0; j < EOC_VIEW - 1; j++) begin
            if (k + p == int'(count_r) + j) begin
              shifted[p][k] = i_view[j];
              shifted_near[p][k] = view_near[j];
            end
          end
        end
      end
    end

    // The select pops a prefix of the view, so its count is a few ORs
    pop_is[0] = !i_pop[0];
    for (int p = 1; p < EOC_VIEW; p++) begin
      pop_is[p] = i_pop[p-1] && !i_pop[p];
    end
    pop_is[EOC_VIEW] = i_pop[EOC_VIEW-1];

    pop_count = '0;
    for (int p = 1; p <= EOC_VIEW; p++) begin
      if (pop_is[p]) begin
        pop_count = pop_count | POP_W'(p);
      end
    end

    ent_nxt  = shifted[0];
    near_nxt = shifted_near[0];
    for (int p = 1; p <= EOC_VIEW; p++) begin
      if (pop_count == POP_W'(p)) begin
        ent_nxt  = shifted[p];
        near_nxt = shifted_near[p];
      end
    end

    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      at_head_nxt[k] = near_nxt[k][i_head_step];
      at_next_nxt[k] = near_nxt[k][i_head_step+HEAD_STEP_W'(1)];
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // Entries and their flags are qualified by the count, so they need no reset
  always_ff @(posedge i_clk) begin
    ent_r <= ent_nxt;
    at_head_r <= at_head_nxt;
    at_next_r <= at_next_nxt;
  end

  always_comb begin
    for (int j = 0; j < EOC_VIEW; j++) begin
      o_valid[j]   = QUEUE_CNT_W'(j) < count_r;
      o_ent[j]     = ent_r[j];
      o_at_head[j] = at_head_r[j];
      o_at_next[j] = at_next_r[j];
    end
  end

  assign o_empty   = (count_r == '0) && i_eoc_empty;
  assign o_clk_req = i_clear || (o_view_pop != '0) || (i_pop != '0) || (i_head_step != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [QUEUE_DEPTH-1:0] flags_checked;

  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      flags_checked[k] = (QUEUE_CNT_W'(k) >= count_r) ||
          ((at_head_r[k] == (ent_r[k].itag == i_head)) &&
           (at_next_r[k] == (ent_r[k].itag == (i_head + itagl_t'(1)))));
    end
  end

  for (genvar j = 1; j < EOC_VIEW; j++) begin : g_entry
    a_pop_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[j] |-> i_pop[j-1]);
  end

  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) QUEUE_CNT_W'(popped) <= count_r);

  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= QUEUE_CNT_W'(QUEUE_DEPTH));

  a_view_pop_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_view_pop <= shown);

  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_step <= HEAD_STEP_W'(HEAD_STEP_MAX));

  a_flags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &flags_checked);

  // Flags of empty entries follow the head, which a reset moves without a
  // step, so only held entries are checked
  logic [QUEUE_DEPTH-1:0] held;
  logic [QUEUE_DEPTH-1:0] held_kept;

  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      held[k] = QUEUE_CNT_W'(k) < count_r;
      held_kept[k] = !held[k] || (ent_nxt[k] == ent_r[k]);
    end
  end

  a_clock_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_clk_req |->
      ((count_nxt == count_r) && (&held_kept) &&
       (((at_head_nxt ^ at_head_r) & held) == '0) && (((at_next_nxt ^ at_next_r) & held) == '0)));
`endif

endmodule

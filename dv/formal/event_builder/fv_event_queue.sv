// Formal harness of one entry queue: arrival order, single delivery and true head flags.
module fv_event_queue
  import sby_pkg::*;
#(
    localparam int unsigned HEAD_STEP_W = 2
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_clear,
    input itagl_t                       i_clear_head,  // head after a clear
    input logic       [HEAD_STEP_W-1:0] i_head_step,
    input logic       [   EOC_VIEW-1:0] i_view_valid,
    input sby_entry_t [   EOC_VIEW-1:0] i_view,        // qrow replaced by the sequence
    input logic                         i_eoc_empty,
    input logic       [   EOC_VIEW-1:0] i_pop,
    input logic                         i_watch        // follow the entry taken at view 0
);

  localparam int unsigned SEQ_W = QROW_W;
  localparam int unsigned QUEUE_DEPTH = 6;
  localparam int unsigned QUEUE_CNT_W = 3;

  // SEQUENCE
  // Every entry carries its arrival number in the qrow field, which the
  // queue never reads, so order, loss and repeats all show as a wrong number.
  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] out_seq_r;
  itagl_t head_r;

  logic [EOC_VIEW-1:0] valid;
  sby_entry_t [EOC_VIEW-1:0] ent;
  logic [EOC_VIEW-1:0] at_head;
  logic [EOC_VIEW-1:0] at_next;
  logic [POP_W-1:0] view_pop;
  logic empty;
  logic clk_req;
  logic [POP_W-1:0] popped;

  // DUT
  sby_event_queue u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_head      (head_r),
      .i_head_step (i_head_step),
      .i_view_valid(i_view_valid),
      .i_view      (i_view),
      .o_view_pop  (view_pop),
      .i_eoc_empty (i_eoc_empty),
      .o_valid     (valid),
      .o_ent       (ent),
      .o_at_head   (at_head),
      .o_at_next   (at_next),
      .i_pop       (i_pop),
      .o_empty     (empty),
      .o_clk_req   (clk_req)
  );

  always_comb begin
    popped = '0;
    for (int j = 0; j < EOC_VIEW; j++) begin
      popped = popped + POP_W'(i_pop[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r <= '0;
      out_seq_r <= '0;
      head_r <= '0;
    end else if (i_clear) begin
      in_seq_r <= in_seq_r;
      out_seq_r <= in_seq_r;
      head_r <= i_clear_head;
    end else begin
      in_seq_r <= in_seq_r + SEQ_W'(view_pop);
      out_seq_r <= out_seq_r + SEQ_W'(popped);
      head_r <= head_r + itagl_t'(i_head_step);
    end
  end

  // WATCHED ENTRY
  // The watch ends when its entry is popped, so that a later entry with the
  // same arrival number is never mistaken for it.
  logic watch_r;
  sby_entry_t watch_ent_r;
  logic watch_popped;

  assign watch_popped = SEQ_W'(watch_ent_r.qrow - out_seq_r) < SEQ_W'(popped);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      watch_r <= 1'b0;
      watch_ent_r <= '0;
    end else if (watch_r && watch_popped) begin
      watch_r <= 1'b0;
    end else if (!watch_r && i_watch && (view_pop != '0)) begin
      watch_r <= 1'b1;
      watch_ent_r <= i_view[0];
    end
  end

  // CHECKS
  // The held entries are read inside the queue, so the checks are inductive
  // and the proof does not stop at a depth.
  logic [SEQ_W-1:0] held;
  logic watch_held;

  logic order_ok;
  logic watch_ok;
  logic flags_ok;
  logic count_ok;

  assign held = in_seq_r - out_seq_r;
  assign watch_held = watch_r && (SEQ_W'(watch_ent_r.qrow - out_seq_r) < held);

  always_comb begin
    order_ok = 1'b1;
    watch_ok = !watch_r || watch_held;
    flags_ok = 1'b1;
    for (int j = 0; j < EOC_VIEW; j++) begin
      order_ok = order_ok && (valid[j] == (SEQ_W'(j) < held)) && (ent[j] == u_queue.ent_r[j]) &&
          (at_head[j] == u_queue.at_head_r[j]) && (at_next[j] == u_queue.at_next_r[j]);
    end
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (SEQ_W'(k) < held) begin
        order_ok = order_ok && (u_queue.ent_r[k].qrow == out_seq_r + SEQ_W'(k));
        flags_ok = flags_ok && (u_queue.at_head_r[k] == (u_queue.ent_r[k].itag == head_r)) &&
            (u_queue.at_next_r[k] == (u_queue.ent_r[k].itag == (head_r + itagl_t'(1))));
        if (watch_held && (u_queue.ent_r[k].qrow == watch_ent_r.qrow)) begin
          watch_ok = watch_ok && (u_queue.ent_r[k].itag == watch_ent_r.itag) &&
              (u_queue.ent_r[k].flag_only == watch_ent_r.flag_only) &&
              (u_queue.ent_r[k].gcol == watch_ent_r.gcol) &&
              (u_queue.ent_r[k].seg_end == watch_ent_r.seg_end);
        end
      end
    end
    count_ok = (held <= SEQ_W'(QUEUE_DEPTH)) && (SEQ_W'(u_queue.count_r) == held) &&
        (empty == ((held == '0) && i_eoc_empty));
  end

  // PROPERTIES
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  m_view_prefix :
  assume property (@(posedge i_clk) (i_view_valid & (i_view_valid + 1'b1)) == '0);
  m_pop_prefix :
  assume property (@(posedge i_clk) (i_pop & (i_pop + 1'b1)) == '0);
  m_pop_valid :
  assume property (@(posedge i_clk) (i_pop & ~valid) == '0);
  m_no_pop_on_clear :
  assume property (@(posedge i_clk) !i_clear || (i_pop == '0));
  m_step :
  assume property (@(posedge i_clk) i_head_step <= 2'd2);
  m_empty :
  assume property (@(posedge i_clk) !i_eoc_empty || (i_view_valid == '0));

  for (genvar j = 0; j < EOC_VIEW; j++) begin : g_view
    m_sequence :
    assume property (@(posedge i_clk) !i_view_valid[j] || (i_view[j].qrow == in_seq_r + SEQ_W'(j)));
  end

  a_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);
  a_watch :
  assert property (@(posedge i_clk) !i_rst_n || watch_ok);
  a_flags :
  assert property (@(posedge i_clk) !i_rst_n || flags_ok);
  a_count :
  assert property (@(posedge i_clk) !i_rst_n || count_ok);

endmodule

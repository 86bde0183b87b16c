// Self-trigger unit: hit-or candidates, dead time and the delay ring.
module sby_self_trigger
  import sby_pkg::*;
#(
    parameter int unsigned RING = ST_RING
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic        [NUM_CCOL-1:0] i_hit_or,
    input  sby_st_cfg_t                i_cfg,
    input  logic                       i_cfg_written,
    output logic                       o_trig_valid,
    output logic        [   TAG_W-1:0] o_trig_tag,
    output logic                       o_clk_req
);

  localparam int unsigned PTR_W = $clog2(RING);
  localparam int unsigned WORD_W = 16;
  localparam int unsigned WORDS = RING / WORD_W;
  localparam int unsigned BIT_SEL_W = $clog2(WORD_W);
  localparam logic [PTR_W-1:0] WORD_SELECT = ~PTR_W'(WORD_W - 1);  // pointer bits above the word
  localparam logic [PTR_W-1:0] READ_AHEAD = PTR_W'(1);
  localparam logic [PTR_W-1:0] WRITE_OFFSET = PTR_W'(2);  // a candidate falls due D - 2 later

  if ((RING < WORD_W) || ((RING & (RING - 1)) != 0)) begin : g_ring_size
    $error("RING must be a power of two of at least one word");
  end

  logic [NUM_CCOL-1:0] port_r;
  logic [NUM_GROUPS-1:0] group_hit;
  logic hit;
  logic candidate;

  logic [ST_DEAD_W-1:0] dead_r;
  logic [ST_DEAD_W-1:0] dead_nxt;

  logic [PTR_W-1:0] ptr_r;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_base;
  logic [PTR_W-1:0] write_base;
  logic [WORD_W-1:0] read_mask;
  logic [WORD_W-1:0] write_mask;
  logic [WORDS-1:0][WORD_W-1:0] ring_r;
  logic [RING-1:0] ring_bits;

  logic due_r;
  logic [TAG_W-1:0] tag_r;

  // PORT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_r <= '0;
    end else if (i_cfg_written) begin
      port_r <= '0;
    end else begin
      port_r <= i_hit_or;
    end
  end

  // CANDIDATE
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign group_hit[g] = |port_r[g*CCOL_PER_GROUP+:CCOL_PER_GROUP];
  end

  assign hit = |(group_hit & i_cfg.groups);

  // A candidate in the cycle of a clearing write is dropped, since the
  // write's clear at the same edge empties the ring and the dead time.
  assign candidate = hit && i_cfg.enable && (dead_r == '0) && !i_cfg_written;

  // DEAD TIME
  always_comb begin
    if (candidate) begin
      dead_nxt = i_cfg.dead;
    end else if (dead_r != '0) begin
      dead_nxt = dead_r - 1'b1;
    end else begin
      dead_nxt = dead_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r <= '0;
    end else if (i_cfg_written) begin
      dead_r <= '0;
    end else begin
      dead_r <= dead_nxt;
    end
  end

  // RING POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else begin
      ptr_r <= ptr_r + 1'b1;
    end
  end

  assign read_ptr   = ptr_r + READ_AHEAD;
  assign write_ptr  = ptr_r + PTR_W'(i_cfg.delay) - WRITE_OFFSET;

  assign read_base  = read_ptr & WORD_SELECT;
  assign write_base = write_ptr & WORD_SELECT;
  assign read_mask  = WORD_W'(1) << read_ptr[BIT_SEL_W-1:0];
  assign write_mask = WORD_W'(1) << write_ptr[BIT_SEL_W-1:0];

  // RING
  // Words of 16 bits keep the write decode small. The flop table counts the
  // whole branch, so the words save no counted flops.
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    logic word_read;
    logic word_write;

    assign word_read  = read_base == PTR_W'(w * WORD_W);
    assign word_write = candidate && (write_base == PTR_W'(w * WORD_W));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ring_r[w] <= '0;
      end else if (i_cfg_written) begin
        ring_r[w] <= '0;
      end else if (word_read || word_write) begin
        ring_r[w] <= (ring_r[w] & ~(word_read ? read_mask : '0)) | (word_write ? write_mask : '0);
      end
    end
  end

  assign ring_bits = ring_r;

  // DUE FLOP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r <= 1'b0;
    end else if (i_cfg_written) begin
      due_r <= 1'b0;
    end else begin
      due_r <= ring_bits[read_ptr];
    end
  end

  // TAG COUNTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else if (due_r) begin
      tag_r <= tag_r + 1'b1;
    end
  end

  // OUTPUTS
  assign o_trig_valid = due_r;
  assign o_trig_tag = tag_r;
  assign o_clk_req = i_cfg.enable || i_cfg_written || due_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // PORT MODEL
  // Candidates from the ports and a shift register of them. A candidate
  // k + 1 cycles ago sits in bit k and falls due when k + 3 equals the delay
  // of the previous cycle, which is the delay it was taken under.
  localparam int unsigned SINCE_W = ST_DEAD_W + 1;
  localparam logic [SINCE_W-1:0] SINCE_LONG = {1'b1, {ST_DEAD_W{1'b0}}};
  localparam logic [ST_DELAY_W-1:0] DUE_LAG = ST_DELAY_W'(3);

  logic [NUM_CCOL-1:0] sva_port_r;
  logic [SINCE_W-1:0] sva_since_r;  // cycles since the last candidate
  logic [RING-1:0] sva_hist_r;
  logic [ST_DELAY_W-1:0] sva_delay_r;
  logic [ST_DEAD_W-1:0] sva_dead_r;
  logic [SINCE_W-1:0] sva_since_due_r;  // cycles since the last request
  logic [TAG_W-1:0] sva_tag_r;
  logic sva_pulse;
  logic sva_candidate;
  logic sva_due;

  always_comb begin
    sva_pulse = 1'b0;
    for (int c = 0; c < NUM_CCOL; c++) begin
      sva_pulse = sva_pulse || (sva_port_r[c] && i_cfg.groups[c/CCOL_PER_GROUP]);
    end
  end

  assign sva_candidate = sva_pulse && i_cfg.enable && (sva_since_r > SINCE_W'(i_cfg.dead)) &&
      !i_cfg_written;
  assign sva_due = sva_hist_r[PTR_W'(sva_delay_r-DUE_LAG)];

  always_ff @(posedge i_clk) begin
    sva_delay_r <= i_cfg.delay;
    sva_dead_r  <= i_cfg.dead;
    if (!i_rst_n || i_cfg_written) begin
      sva_port_r <= '0;
      sva_since_r <= SINCE_LONG;
      sva_hist_r <= '0;
      sva_since_due_r <= SINCE_LONG;
    end else begin
      sva_port_r <= i_hit_or;
      if (sva_candidate) begin
        sva_since_r <= SINCE_W'(1);
      end else if (sva_since_r < SINCE_LONG) begin
        sva_since_r <= sva_since_r + 1'b1;
      end
      sva_hist_r <= {sva_hist_r[RING-2:0], sva_candidate};
      if (o_trig_valid) begin
        sva_since_due_r <= SINCE_W'(1);
      end else if (sva_since_due_r < SINCE_LONG) begin
        sva_since_due_r <= sva_since_due_r + 1'b1;
      end
    end
    if (!i_rst_n) begin
      sva_tag_r <= '0;
    end else begin
      sva_tag_r <= sva_tag_r + TAG_W'(o_trig_valid);
    end
  end

`ifdef FORMAL
  // FORMAL CHECK PROPERTIES
  // The proof starts in reset, and no register holds a value before it.
  logic live_r = 1'b0;
  logic sva_cleared_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b1;
    end
    sva_cleared_r <= !i_rst_n || i_cfg_written;
  end

  a_candidate :
  assert property (@(posedge i_clk) !live_r || candidate == sva_candidate);
  a_dead_time :
  assert property (@(posedge i_clk) !live_r || !candidate || sva_since_r > SINCE_W'(i_cfg.dead));
  a_due :
  assert property (@(posedge i_clk) !live_r || o_trig_valid == sva_due);
  a_cleared :
  assert property (@(posedge i_clk) !live_r || !sva_cleared_r ||
      (!o_trig_valid && port_r == '0 && dead_r == '0 && ring_r == '0));
  a_write_misses_read :
  assert property (@(posedge i_clk) !live_r || !candidate || write_ptr != read_ptr);
  a_tag :
  assert property (@(posedge i_clk) !live_r || o_trig_tag == sva_tag_r);
  a_clk_req :
  assert property (@(posedge i_clk) !live_r ||
      o_clk_req == (i_cfg.enable || i_cfg_written || o_trig_valid));
  a_off_empty :
  assert property (@(posedge i_clk) !live_r || o_clk_req || (ring_r == '0 && dead_r == '0));
`else
  // ENVIRONMENT
  // The settings change only with a clearing write, and the registers keep
  // them in range.
  a_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !i_cfg_written |-> $stable(
      i_cfg
  ));
  a_cfg_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cfg.delay >= ST_DELAY_W'(ST_DELAY_MIN) && 32'(i_cfg.delay) < RING &&
        i_cfg.dead >= ST_DEAD_W'(ST_DEAD_MIN));

  // UNIT
  a_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate == sva_candidate);
  a_dead_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    candidate |-> sva_since_r > SINCE_W'(i_cfg.dead));
  a_request_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trig_valid |-> sva_since_due_r > SINCE_W'(sva_dead_r));
  a_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig_valid == sva_due);
  a_write_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cfg_written |=> !o_trig_valid && port_r == '0 && dead_r == '0 && ring_r == '0);
  a_reset_clears :
  assert property (@(posedge i_clk)
    !i_rst_n |=> !o_trig_valid && port_r == '0 && dead_r == '0 && ring_r == '0 && tag_r == '0);
  a_write_misses_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate |-> write_ptr != read_ptr);
  a_tag_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig_valid |=> o_trig_tag == $past(
      o_trig_tag
  ) + 1'b1);
  a_tag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_trig_valid |=> $stable(o_trig_tag));
  a_clk_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clk_req == (i_cfg.enable || i_cfg_written || o_trig_valid));
  a_off_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> ring_r == '0 && dead_r == '0 && !candidate);
`endif
`endif

endmodule

// Stream assembler: slot records, beat merge and payload chunks.
module sby_stream_assembler
  import sby_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  sby_beat_t  i_beat,
    output logic       o_ready,
    output logic       o_valid,
    output sby_chunk_t o_chunk,
    input  logic       i_ready,
    output logic       o_clk_req
);

  localparam int unsigned START_W = ITAG_FIELD_W + TS_W;  // internal tag and timestamp
  localparam int unsigned HEAD_W = CCOL_W + 2 + QROW_W;
  localparam int unsigned PREFIX_W = START_W + HEAD_W;
  localparam int unsigned SLOT_REC_W = START_W + REGION_REC_MAX_W + CCOL_W;
  localparam int unsigned SLOT_LEN_W = $clog2(SLOT_REC_W + 1);
  localparam int unsigned PAIRS = BEAT_SLOTS / 2;
  localparam int unsigned PAIR_W = 2 * SLOT_REC_W;
  localparam int unsigned PAIR_LEN_W = $clog2(PAIR_W + 1);
  localparam int unsigned MERGE_W = BEAT_SLOTS * SLOT_REC_W;
  localparam int unsigned MERGE_LEN_W = $clog2(MERGE_W + 1);
  localparam int unsigned ACC_W = MERGE_W + PAYLOAD_W;
  localparam int unsigned FILL_W = $clog2(ACC_W + 1);
  localparam int unsigned SHIFT_W = $clog2(PAYLOAD_W + 1);

  localparam logic [SLOT_LEN_W-1:0] TAG_LEN = SLOT_LEN_W'(TAG_W);
  localparam logic [SLOT_LEN_W-1:0] ITAG_LEN = SLOT_LEN_W'(ITAG_FIELD_W);
  localparam logic [SLOT_LEN_W-1:0] TAG_TS_LEN = SLOT_LEN_W'(TAG_W + TS_W);
  localparam logic [SLOT_LEN_W-1:0] ITAG_TS_LEN = SLOT_LEN_W'(ITAG_FIELD_W + TS_W);
  localparam logic [SLOT_LEN_W-1:0] MARKER_LEN = SLOT_LEN_W'(CCOL_W);
  localparam logic [FILL_W-1:0] POP_PLAIN = FILL_W'(PAYLOAD_W);
  localparam logic [FILL_W-1:0] POP_CHIPID = FILL_W'(PAYLOAD_CHIPID_W);

  // Left-aligned, first bit sent in the top bit.
  typedef struct packed {
    logic [SLOT_REC_W-1:0] data;
    logic [SLOT_LEN_W-1:0] len;
  } record_t;

  typedef struct packed {
    logic [PAIR_W-1:0]     data;
    logic [PAIR_LEN_W-1:0] len;
  } pair_t;

  // Moves a right-aligned field so that it ends field_end bits into the record.
  function automatic logic [SLOT_REC_W-1:0] place(input logic [SLOT_REC_W-1:0] field,
                                                  input logic [SLOT_LEN_W-1:0] field_end);
    return field << (SLOT_LEN_W'(SLOT_REC_W) - field_end);
  endfunction

  // STAGE 1 SIGNALS
  record_t [BEAT_SLOTS-1:0] record;
  logic beat_end;
  logic s1_valid_r;
  logic s1_ready;
  logic s1_accept;
  record_t [BEAT_SLOTS-1:0] s1_record_r;
  logic s1_end_r;
  sby_fmt_t s1_fmt_r;

  // STAGE 2 SIGNALS
  pair_t [PAIRS-1:0] pair;
  logic s2_valid_r;
  logic s2_ready;
  logic s2_accept;
  pair_t [PAIRS-1:0] s2_pair_r;
  logic s2_end_r;
  sby_fmt_t s2_fmt_r;

  // STAGE 3 SIGNALS
  logic [MERGE_W-1:0] merge_data;
  logic [MERGE_LEN_W-1:0] merge_len;
  logic s3_valid_r;
  logic s3_ready;
  logic s3_accept;
  logic [MERGE_W-1:0] s3_data_r;
  logic [MERGE_LEN_W-1:0] s3_len_r;
  logic s3_end_r;
  sby_fmt_t s3_fmt_r;

  // ACCUMULATOR SIGNALS
  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] acc_pop;
  logic [ACC_W-1:0] acc_nxt;
  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_pop;
  logic [FILL_W-1:0] fill_nxt;
  logic [FILL_W-1:0] pop_size;
  logic [FILL_W-1:0] take;
  logic end_r;
  logic end_pop;
  logic end_nxt;
  logic first_r;
  logic first_nxt;
  sby_fmt_t fmt_r;
  sby_fmt_t fmt_nxt;
  logic out_free;
  logic pop_want;
  logic pop;
  logic pop_last;
  logic room;
  logic append;

  // OUTPUT SIGNALS
  logic out_valid_r;
  logic out_valid_nxt;
  sby_chunk_t chunk_nxt;
  sby_chunk_t chunk_r;

  // SLOT RECORDS
  // Each field is shifted straight to its end offset, so the fields are
  // placed by parallel shifters behind one short adder chain.
  always_comb begin
    beat_end = 1'b0;
    for (int unsigned k = 0; k < BEAT_SLOTS; k++) begin
      logic live;
      logic region;
      logic [START_W-1:0] start;
      logic [SLOT_LEN_W-1:0] start_len;
      logic [HEAD_W-1:0] head;
      logic [SLOT_LEN_W-1:0] head_len;
      logic [PREFIX_W-1:0] prefix;
      logic [SLOT_LEN_W-1:0] prefix_len;
      logic [HMAP_CODE_W-1:0] hmap;
      logic [SLOT_LEN_W-1:0] hmap_len;
      logic [TOTS_W-1:0] tot;
      logic [SLOT_LEN_W-1:0] tot_len;
      logic [CCOL_W-1:0] marker;
      logic [SLOT_LEN_W-1:0] marker_len;
      logic [SLOT_LEN_W-1:0] hmap_end;
      logic [SLOT_LEN_W-1:0] tot_end;
      logic [SLOT_LEN_W-1:0] marker_end;

      live = i_beat.slot[k].valid;
      region = live && i_beat.slot[k].has_region;
      beat_end = beat_end || (live && i_beat.slot[k].stream_end);

      // tag and timestamp
      // They form one field of constant length, which keeps the timestamp
      // out of the adder chain.
      start = '0;
      start_len = '0;
      if (live && i_beat.slot[k].ev_start) begin
        case ({
          i_beat.fmt.ts_en, i_beat.slot[k].first_in_stream
        })
          2'b01: begin
            start = START_W'(i_beat.slot[k].tag);
            start_len = TAG_LEN;
          end
          2'b00: begin
            start = START_W'({ITAG_FIELD_PREFIX, i_beat.slot[k].tag});
            start_len = ITAG_LEN;
          end
          2'b11: begin
            start = START_W'({i_beat.slot[k].tag, i_beat.slot[k].ts});
            start_len = TAG_TS_LEN;
          end
          default: begin
            start = {ITAG_FIELD_PREFIX, i_beat.slot[k].tag, i_beat.slot[k].ts};
            start_len = ITAG_TS_LEN;
          end
        endcase
      end

      // ccol, islast, isneighbor, qrow
      head = '0;
      head_len = '0;
      if (region) begin
        case ({
          i_beat.slot[k].first_in_ccol, i_beat.slot[k].isneighbor
        })
          2'b10: begin
            head = {
              i_beat.slot[k].ccol,
              i_beat.slot[k].islast,
              i_beat.slot[k].isneighbor,
              i_beat.slot[k].qrow
            };
            head_len = SLOT_LEN_W'(HEAD_W);
          end
          2'b11: begin
            head = HEAD_W'({i_beat.slot[k].ccol, i_beat.slot[k].islast, i_beat.slot[k].isneighbor});
            head_len = SLOT_LEN_W'(CCOL_W + 2);
          end
          2'b00: begin
            head = HEAD_W'({i_beat.slot[k].islast, i_beat.slot[k].isneighbor, i_beat.slot[k].qrow});
            head_len = SLOT_LEN_W'(2 + QROW_W);
          end
          default: begin
            head = HEAD_W'({i_beat.slot[k].islast, i_beat.slot[k].isneighbor});
            head_len = SLOT_LEN_W'(2);
          end
        endcase
      end

      prefix = (PREFIX_W'(start) << head_len) | PREFIX_W'(head);
      prefix_len = start_len + head_len;

      // hit map and ToT, cleared above their lengths
      hmap_len = region ? SLOT_LEN_W'(i_beat.slot[k].hmap_len) : '0;
      hmap = i_beat.slot[k].hmap_code & ~({HMAP_CODE_W{1'b1}} << hmap_len);
      tot_len = region ? SLOT_LEN_W'(i_beat.slot[k].tot_len) : '0;
      tot = i_beat.slot[k].tot_field & ~({TOTS_W{1'b1}} << tot_len);

      // truncation marker
      marker = '0;
      marker_len = '0;
      if (live && i_beat.slot[k].ev_end && i_beat.slot[k].ev_trunc) begin
        marker = CCOL_TRUNC;
        marker_len = MARKER_LEN;
      end

      hmap_end = prefix_len + hmap_len;
      tot_end = hmap_end + tot_len;
      marker_end = tot_end + marker_len;

      record[k].data = place(SLOT_REC_W'(prefix), prefix_len) | place(SLOT_REC_W'(hmap), hmap_end) |
          place(SLOT_REC_W'(tot), tot_end) | place(SLOT_REC_W'(marker), marker_end);
      record[k].len = marker_end;
    end
  end

  // STAGE 1
  assign s1_ready  = !s1_valid_r || s2_ready;
  assign s1_accept = i_valid && s1_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_accept) begin
      s1_record_r <= record;
      s1_end_r    <= beat_end;
      s1_fmt_r    <= i_beat.fmt;
    end
  end

  // PAIR MERGE
  always_comb begin
    for (int unsigned p = 0; p < PAIRS; p++) begin
      pair[p].data = {s1_record_r[2*p].data, SLOT_REC_W'(0)} |
          ({s1_record_r[2*p+1].data, SLOT_REC_W'(0)} >> s1_record_r[2*p].len);
      pair[p].len = PAIR_LEN_W'(s1_record_r[2*p].len) + PAIR_LEN_W'(s1_record_r[2*p+1].len);
    end
  end

  // STAGE 2
  assign s2_ready  = !s2_valid_r || s3_ready;
  assign s2_accept = s1_valid_r && s2_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_accept) begin
      s2_pair_r <= pair;
      s2_end_r  <= s1_end_r;
      s2_fmt_r  <= s1_fmt_r;
    end
  end

  // BEAT MERGE
  assign merge_data = {s2_pair_r[0].data, PAIR_W'(0)} |
      ({s2_pair_r[1].data, PAIR_W'(0)} >> s2_pair_r[0].len);
  assign merge_len = MERGE_LEN_W'(s2_pair_r[0].len) + MERGE_LEN_W'(s2_pair_r[1].len);

  // STAGE 3
  assign s3_ready = !s3_valid_r || append;
  assign s3_accept = s2_valid_r && s3_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else if (s3_ready) begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_accept) begin
      s3_data_r <= merge_data;
      s3_len_r  <= merge_len;
      s3_end_r  <= s2_end_r;
      s3_fmt_r  <= s2_fmt_r;
    end
  end

  // CHUNK POP
  // The last payload of a stream stays in the accumulator until the stream
  // end is known, so a stream that ends on a payload boundary still flags
  // its last full chunk instead of sending an empty one.
  assign pop_size = fmt_r.chipid_en ? POP_CHIPID : POP_PLAIN;
  assign out_free = !out_valid_r || i_ready;
  assign pop_want = (fill_r > pop_size) || (end_r && fill_r != '0);
  assign pop = out_free && pop_want;
  assign pop_last = end_r && (fill_r <= pop_size);
  assign take = pop_last ? fill_r : pop_size;
  assign fill_pop = pop ? fill_r - take : fill_r;
  assign acc_pop = pop ? acc_r << pop_size : acc_r;
  assign end_pop = end_r && !(pop && pop_last);

  // APPEND
  // A beat enters only when at most one payload is left, so it is shifted
  // by at most 63 bits and always fits. A closing stream blocks the next one
  // until its last chunk has left.
  assign room = !end_pop && (fill_pop <= pop_size);
  assign append = s3_valid_r && room;

  always_comb begin
    acc_nxt  = acc_pop;
    fill_nxt = fill_pop;
    end_nxt  = end_pop;
    fmt_nxt  = fmt_r;
    if (append) begin
      acc_nxt  = acc_pop | ({s3_data_r, PAYLOAD_W'(0)} >> fill_pop[SHIFT_W-1:0]);
      fill_nxt = fill_pop + FILL_W'(s3_len_r);
      end_nxt  = s3_end_r;
      fmt_nxt  = s3_fmt_r;
    end
  end

  assign first_nxt = pop ? pop_last : first_r;

  // The accumulator is reset with the control state because a beat is ORed
  // into it and every bit past the fill level must read zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      fill_r  <= '0;
      end_r   <= 1'b0;
      first_r <= 1'b1;
      fmt_r   <= '0;
    end else begin
      acc_r   <= acc_nxt;
      fill_r  <= fill_nxt;
      end_r   <= end_nxt;
      first_r <= first_nxt;
      fmt_r   <= fmt_nxt;
    end
  end

  // OUTPUT REGISTER
  always_comb begin
    chunk_nxt.fmt   = fmt_r;
    chunk_nxt.first = first_r;
    chunk_nxt.last  = pop_last;
    chunk_nxt.len   = CHUNK_LEN_W'(take);
    chunk_nxt.data  = acc_r[ACC_W-1-:PAYLOAD_W];
  end

  assign out_valid_nxt = pop || (out_valid_r && !i_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      chunk_r <= chunk_nxt;
    end
  end

  assign o_ready   = s1_ready;
  assign o_valid   = out_valid_r;
  assign o_chunk   = chunk_r;

  // CLOCK REQUEST
  assign o_clk_req = i_valid || s1_valid_r || s2_valid_r || s3_valid_r || pop_want || out_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BEAT_SLOTS-1:0] in_slot_valid;
  logic [BEAT_SLOTS-1:0] in_slot_end;
  logic [BEAT_SLOTS-1:0] in_slot_region;
  logic [BEAT_SLOTS-1:0] in_slot_fits;  // region fields within the record width

  always_comb begin
    for (int unsigned k = 0; k < BEAT_SLOTS; k++) begin
      in_slot_valid[k] = i_beat.slot[k].valid;
      in_slot_end[k] = i_beat.slot[k].valid && i_beat.slot[k].stream_end;
      in_slot_region[k] = i_beat.slot[k].valid && i_beat.slot[k].has_region;
      in_slot_fits[k] = (i_beat.slot[k].hmap_len <= HMAP_LEN_W'(HMAP_CODE_W)) &&
          (i_beat.slot[k].tot_len <= TOT_LEN_W'(TOTS_W));
    end
  end

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_chunk
  ));
  a_in_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(
      i_beat
  ));
  a_in_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> in_slot_valid[0] && ((in_slot_valid & (in_slot_valid + 1'b1)) == '0));
  a_in_one_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (in_slot_end & (in_slot_valid >> 1)) == '0);
  a_in_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (in_slot_region & ~in_slot_fits) == '0);
  a_chunk_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_chunk.len != '0 &&
        o_chunk.len <= (o_chunk.fmt.chipid_en ? CHUNK_LEN_W'(PAYLOAD_CHIPID_W) : CHUNK_LEN_W'(PAYLOAD_W)));
  a_chunk_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !o_chunk.last |->
        o_chunk.len == (o_chunk.fmt.chipid_en ? CHUNK_LEN_W'(PAYLOAD_CHIPID_W) : CHUNK_LEN_W'(PAYLOAD_W)));
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(ACC_W));
  a_append_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    append |-> fill_pop <= FILL_W'(PAYLOAD_W));
  a_end_has_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_r |-> fill_r != '0);
  a_first_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && pop_last |=> first_r);
  a_clk_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> !s1_accept && !append && !pop && acc_nxt == acc_r && fill_nxt == fill_r &&
        end_nxt == end_r && first_nxt == first_r && fmt_nxt == fmt_r && out_valid_nxt == out_valid_r);
`endif

endmodule

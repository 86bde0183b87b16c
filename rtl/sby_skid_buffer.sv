// Two-entry skid buffer that cuts the ready path between two units.
module sby_skid_buffer #(
    parameter type T = logic
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_valid,
    input  T     i_data,
    output logic o_ready,
    output logic o_valid,
    output T     o_data,
    input  logic i_ready,
    output logic o_clk_req
);

  // STATE
  logic out_valid_r;  // output entry holds data
  logic out_valid_nxt;
  logic skid_valid_r;  // second entry holds data, input stalled
  logic skid_valid_nxt;
  T out_data_r;
  T skid_data_r;

  logic push;
  logic pop;
  logic load_out;
  logic load_skid;
  logic move_skid;

  // HANDSHAKES
  // Ready comes from the skid flop alone, so i_ready never reaches o_ready.
  assign o_ready   = !skid_valid_r;
  assign push      = i_valid && !skid_valid_r;
  assign pop       = out_valid_r && i_ready;

  // ENTRY MOVES
  assign move_skid = pop && skid_valid_r;
  assign load_out  = push && (!out_valid_r || pop);
  assign load_skid = push && out_valid_r && !pop;

  always_comb begin
    out_valid_nxt  = out_valid_r;
    skid_valid_nxt = skid_valid_r;
    if (move_skid) begin
      skid_valid_nxt = 1'b0;
    end else if (load_out) begin
      out_valid_nxt = 1'b1;
    end else if (load_skid) begin
      skid_valid_nxt = 1'b1;
    end else if (pop) begin
      out_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  // Payload needs no reset, since the valid flops qualify it.
  always_ff @(posedge i_clk) begin
    if (move_skid) begin
      out_data_r <= skid_data_r;
    end else if (load_out) begin
      out_data_r <= i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_skid) begin
      skid_data_r <= i_data;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data = out_data_r;

  // CLOCK REQUEST
  assign o_clk_req = i_valid || out_valid_r || skid_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Sequence numbers follow each entry, to check that data leaves in order.
  logic [31:0] in_seq_r;
  logic [31:0] out_seq_r;
  logic [31:0] head_seq_r;
  logic [31:0] skid_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r  <= '0;
      out_seq_r <= '0;
    end else begin
      in_seq_r  <= in_seq_r + 32'(push);
      out_seq_r <= out_seq_r + 32'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (move_skid) begin
      head_seq_r <= skid_seq_r;
    end else if (load_out) begin
      head_seq_r <= in_seq_r;
    end
    if (load_skid) begin
      skid_seq_r <= in_seq_r;
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_seq_r == out_seq_r);
  a_skid_after_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r |-> skid_seq_r == head_seq_r + 32'd1);
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_seq_r - out_seq_r == 32'(out_valid_r) + 32'(skid_valid_r));
  a_clk_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> !push && !pop && out_valid_nxt == out_valid_r && skid_valid_nxt == skid_valid_r);
`endif

endmodule

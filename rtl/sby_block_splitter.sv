// Block splitter: NS bit, optional chip ID and zero padding around a payload chunk.
module sby_block_splitter
  import sby_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  sby_chunk_t i_chunk,
    output logic       o_ready,
    output logic       o_valid,
    output sby_block_t o_block,
    input  logic       i_ready,
    output logic       o_clk_req
);

  logic [PAYLOAD_W-1:0] keep_mask;
  logic [PAYLOAD_W-1:0] payload;
  sby_block_t block_nxt;
  sby_block_t block_r;
  logic valid_r;
  logic valid_nxt;
  logic accept;

  // PADDING
  // A chunk of 61 bits still carries the first two bits of the next one, and
  // they are cleared here with the padding.
  assign keep_mask = ~({PAYLOAD_W{1'b1}} >> i_chunk.len);
  assign payload   = i_chunk.data & keep_mask;

  // BLOCK
  always_comb begin
    block_nxt.fmt   = i_chunk.fmt;
    block_nxt.first = i_chunk.first;
    block_nxt.last  = i_chunk.last;
    if (i_chunk.fmt.chipid_en) begin
      block_nxt.data = {i_chunk.first, i_chunk.fmt.chip_id, payload[PAYLOAD_W-1-:PAYLOAD_CHIPID_W]};
    end else begin
      block_nxt.data = {i_chunk.first, payload};
    end
  end

  // HANDSHAKE
  assign o_ready   = !valid_r || i_ready;
  assign accept    = i_valid && o_ready;
  assign valid_nxt = accept || (valid_r && !i_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      block_r <= block_nxt;
    end
  end

  assign o_valid   = valid_r;
  assign o_block   = block_r;

  // CLOCK REQUEST
  assign o_clk_req = i_valid || valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_block
  ));
  a_chunk_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_chunk.len != '0 &&
        i_chunk.len <= (i_chunk.fmt.chipid_en ? CHUNK_LEN_W'(PAYLOAD_CHIPID_W) : CHUNK_LEN_W'(PAYLOAD_W)));
  a_chunk_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_chunk.last |->
        i_chunk.len == (i_chunk.fmt.chipid_en ? CHUNK_LEN_W'(PAYLOAD_CHIPID_W) : CHUNK_LEN_W'(PAYLOAD_W)));
  a_ns_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_block.data[BLOCK_W-1] == o_block.first);
  a_clk_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clk_req |-> !accept && valid_nxt == valid_r);
`endif

endmodule

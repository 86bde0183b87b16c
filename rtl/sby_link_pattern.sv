// Link test pattern generator of one lane, with its one-bit error injection.
module sby_link_pattern
  import sby_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_load,
    input  logic                   i_seed,
    input  logic [LINK_CODE_W-1:0] i_code,
    input  logic [LINK_WORD_W-1:0] i_word,
    input  logic                   i_inject,
    input  logic                   i_clear,
    output logic [    BLOCK_W-1:0] o_block
);

  localparam int unsigned WORDS_PER_BLOCK = BLOCK_W / LINK_WORD_W;
  localparam int unsigned FLIP_BIT = BLOCK_W - 1;

  // One PRBS step per bit: b(k) = b(k-n) ^ b(k-m), with state[i] = b(k-1-i).
  // The state enters as the low n bits of the previous block, bit 0 the
  // latest, so an all-ones state gives the first block after the seed.
  function automatic logic [BLOCK_W-1:0] prbs_block(input logic [PRBS_MAX_W-1:0] last,
                                                    input int unsigned n, input int unsigned m);
    logic [PRBS_MAX_W-1:0] state;
    logic bit_k;
    state = last;
    for (int k = 0; k < BLOCK_W; k++) begin
      bit_k = state[n-1] ^ state[m-1];
      prbs_block[BLOCK_W-1-k] = bit_k;
      state = {state[PRBS_MAX_W-2:0], bit_k};
    end
  endfunction

  // STATE
  logic [BLOCK_W-1:0] block_r;  // clean block, as the generator made it
  logic [BLOCK_W-1:0] block_nxt;
  logic [LINK_CODE_W-1:0] code_r;
  logic [LINK_CODE_W-1:0] code_nxt;
  logic pending_r;  // injection waiting for the next loaded block
  logic pending_nxt;
  logic flip_r;  // bit 63 of the shown block inverted
  logic flip_nxt;

  // NEXT BLOCK
  logic [PRBS_MAX_W-1:0] prbs_last;
  logic [BLOCK_W-1:0] prbs7;
  logic [BLOCK_W-1:0] prbs15;
  logic [BLOCK_W-1:0] prbs23;
  logic [BLOCK_W-1:0] prbs31;

  assign code_nxt  = i_seed ? i_code : code_r;
  assign prbs_last = i_seed ? '1 : block_r[PRBS_MAX_W-1:0];
  assign prbs7     = prbs_block(prbs_last, 7, 6);
  assign prbs15    = prbs_block(prbs_last, 15, 14);
  assign prbs23    = prbs_block(prbs_last, 23, 18);
  assign prbs31    = prbs_block(prbs_last, 31, 28);

  always_comb begin
    block_nxt = block_r;
    if (i_load) begin
      unique case (code_nxt)
        LINK_PRBS7:   block_nxt = prbs7;
        LINK_PRBS15:  block_nxt = prbs15;
        LINK_PRBS23:  block_nxt = prbs23;
        LINK_PRBS31:  block_nxt = prbs31;
        LINK_CLOCK:   block_nxt = LINK_CLOCK_BLOCK;
        LINK_FIXED:   block_nxt = i_seed ? {WORDS_PER_BLOCK{i_word}} : block_r;
        LINK_COUNTER: block_nxt = i_seed ? '0 : block_r + BLOCK_W'(1);
        default:      block_nxt = block_r;
      endcase
    end
  end

  // INJECTION
  // The flip goes to the block loaded while the flag is set and leaves the
  // stored block clean, so the sequence after it is undisturbed.
  always_comb begin
    pending_nxt = pending_r | i_inject;
    flip_nxt    = flip_r;
    if (i_load) begin
      flip_nxt    = pending_nxt;
      pending_nxt = 1'b0;
    end
    if (i_clear) begin
      pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r    <= LINK_OFF;
      pending_r <= 1'b0;
      flip_r    <= 1'b0;
    end else begin
      code_r    <= i_load ? code_nxt : code_r;
      pending_r <= pending_nxt;
      flip_r    <= flip_nxt;
    end
  end

  // Block storage needs no reset, since a block is shown only after a load.
  always_ff @(posedge i_clk) begin
    block_r <= block_nxt;
  end

  // OUTPUT
  always_comb begin
    o_block           = block_r;
    o_block[FLIP_BIT] = block_r[FLIP_BIT] ^ flip_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [BLOCK_W-1:0] FIRST_PRBS7 = 64'h020C_28F2_2CEA_7D0E;
  localparam logic [BLOCK_W-1:0] FIRST_PRBS31 = 64'h0000_000E_0000_00FC;

  a_held_without_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable({block_r, flip_r}));
  a_code_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> $stable(code_r));
  a_flip_needs_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load && !pending_r && !i_inject |=> !flip_r);
  a_flag_used_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load || i_clear |=> !pending_r);
  a_code_not_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> code_nxt != LINK_OFF);
  a_first_prbs7 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load && i_seed && (i_code == LINK_PRBS7) |=> block_r == FIRST_PRBS7);
  a_first_prbs31 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load && i_seed && (i_code == LINK_PRBS31) |=> block_r == FIRST_PRBS31);
`endif

endmodule

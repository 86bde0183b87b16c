// Command port decoder: symbols to trigger, register, clear and sync commands.
module sby_cmd_decoder
  import sby_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [           7:0] i_cmd,
    output logic                  o_trig_valid,
    output logic [     TAG_W-1:0] o_trig_tag,
    output logic                  o_reg_wr,
    output logic                  o_reg_rd,
    output logic [REG_ADDR_W-1:0] o_reg_addr,
    output logic [REG_DATA_W-1:0] o_reg_wdata,
    output logic                  o_clear,
    output logic                  o_mat_clear,
    output logic                  o_locked,
    output logic                  o_cmd_error
);

  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned ARG_NIBBLES = (REG_ADDR_W + REG_DATA_W) / NIBBLE_W;
  localparam int unsigned ARG_W = ARG_NIBBLES * NIBBLE_W;
  localparam int unsigned COUNT_W = 3;
  localparam logic [COUNT_W-1:0] TRIG_NIBBLES = COUNT_W'(TAG_W / NIBBLE_W);
  localparam logic [COUNT_W-1:0] RD_NIBBLES = COUNT_W'(REG_ADDR_W / NIBBLE_W);
  localparam logic [COUNT_W-1:0] WR_NIBBLES = COUNT_W'(ARG_NIBBLES);

  typedef enum logic [1:0] {
    ST_UNLOCKED,
    ST_HEADER,
    ST_DATA
  } state_e;

  typedef enum logic [1:0] {
    KIND_TRIG,
    KIND_RD,
    KIND_WR
  } kind_e;

  state_e state_r, state_nxt;
  kind_e kind_r, kind_nxt;
  logic [COUNT_W-1:0] remain_r, remain_nxt;  // data symbols still to come
  logic [ARG_W-1:0] arg_r, arg_nxt;  // nibbles shifted in from the right
  logic trig_r, trig_nxt;
  logic rd_r, rd_nxt;
  logic wr_r, wr_nxt;
  logic clear_r, clear_nxt;
  logic error_r, error_nxt;

  logic is_data;

  // SYMBOL CLASS
  assign is_data = i_cmd[7:4] == SYM_DATA_HI;

  // DECODE
  always_comb begin
    state_nxt  = state_r;
    kind_nxt   = kind_r;
    remain_nxt = remain_r;
    arg_nxt    = arg_r;
    trig_nxt   = 1'b0;
    rd_nxt     = 1'b0;
    wr_nxt     = 1'b0;
    clear_nxt  = 1'b0;
    error_nxt  = 1'b0;

    unique case (state_r)
      ST_UNLOCKED: begin
        if (i_cmd == SYM_SYNC) begin
          state_nxt = ST_HEADER;
        end
      end

      ST_HEADER: begin
        unique case (i_cmd)
          SYM_IDLE, SYM_SYNC: ;
          SYM_TRIG: begin
            state_nxt  = ST_DATA;
            kind_nxt   = KIND_TRIG;
            remain_nxt = TRIG_NIBBLES;
          end
          SYM_RD: begin
            state_nxt  = ST_DATA;
            kind_nxt   = KIND_RD;
            remain_nxt = RD_NIBBLES;
          end
          SYM_WR: begin
            state_nxt  = ST_DATA;
            kind_nxt   = KIND_WR;
            remain_nxt = WR_NIBBLES;
          end
          SYM_CLR: clear_nxt = 1'b1;
          default: begin
            state_nxt = ST_UNLOCKED;
            error_nxt = 1'b1;
          end
        endcase
      end

      ST_DATA: begin
        if (is_data) begin
          arg_nxt    = {arg_r[ARG_W-NIBBLE_W-1:0], i_cmd[NIBBLE_W-1:0]};
          remain_nxt = remain_r - 1'b1;
          if (remain_r == COUNT_W'(1)) begin
            state_nxt = ST_HEADER;
            trig_nxt  = kind_r == KIND_TRIG;
            rd_nxt    = kind_r == KIND_RD;
            wr_nxt    = kind_r == KIND_WR;
          end
        end else begin
          // A sync that cuts a command short is still a sync, so the decoder
          // counts the error and stays locked.
          state_nxt = (i_cmd == SYM_SYNC) ? ST_HEADER : ST_UNLOCKED;
          error_nxt = 1'b1;
        end
      end

      default: state_nxt = ST_UNLOCKED;
    endcase
  end

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_UNLOCKED;
      kind_r   <= KIND_TRIG;
      remain_r <= '0;
      arg_r    <= '0;
      trig_r   <= 1'b0;
      rd_r     <= 1'b0;
      wr_r     <= 1'b0;
      clear_r  <= 1'b0;
      error_r  <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      kind_r   <= kind_nxt;
      remain_r <= remain_nxt;
      arg_r    <= arg_nxt;
      trig_r   <= trig_nxt;
      rd_r     <= rd_nxt;
      wr_r     <= wr_nxt;
      clear_r  <= clear_nxt;
      error_r  <= error_nxt;
    end
  end

  // OUTPUTS
  assign o_trig_valid = trig_r;
  assign o_trig_tag   = arg_r[TAG_W-1:0];
  assign o_reg_rd     = rd_r;
  assign o_reg_wr     = wr_r;
  assign o_reg_addr   = wr_r ? arg_r[REG_DATA_W+:REG_ADDR_W] : arg_r[REG_ADDR_W-1:0];
  assign o_reg_wdata  = arg_r[REG_DATA_W-1:0];
  assign o_clear      = clear_r;
  assign o_locked     = state_r != ST_UNLOCKED;
  assign o_cmd_error  = error_r;

  // The matrix clear is held through reset, so no mark survives it.
  assign o_mat_clear  = !i_rst_n || clear_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {trig_r, rd_r, wr_r, clear_r, error_r}
  ));
  a_strobe_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_r || rd_r || wr_r |=> !(trig_r || rd_r || wr_r));
  a_error_unlocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    error_r && (state_r == ST_UNLOCKED) |-> !$past(
      i_cmd == SYM_SYNC
  ));
  a_unlocked_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_UNLOCKED |=> !(trig_r || rd_r || wr_r || clear_r || error_r));
  a_remain_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_DATA |-> remain_r != '0 && remain_r <= WR_NIBBLES);
  a_mat_clear_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_mat_clear);

  // PORT MODEL
  sby_cmd_decoder_check u_port_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd       (i_cmd),
      .i_trig_valid(o_trig_valid),
      .i_trig_tag  (o_trig_tag),
      .i_reg_wr    (o_reg_wr),
      .i_reg_rd    (o_reg_rd),
      .i_reg_addr  (o_reg_addr),
      .i_reg_wdata (o_reg_wdata),
      .i_clear     (o_clear),
      .i_mat_clear (o_mat_clear),
      .i_locked    (o_locked),
      .i_cmd_error (o_cmd_error)
  );
`endif

endmodule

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
  // The command port rules written out once more, from the ports only, so
  // that the properties of the formal check also run in simulation.
  logic sva_data;
  logic sva_header;
  logic sva_locked_r;
  logic [COUNT_W-1:0] sva_remain_r;
  logic [7:0] sva_kind_r;
  logic [ARG_W-1:0] sva_arg_r;
  logic sva_header_expected;
  logic sva_last_data;
  logic sva_trig_r;
  logic sva_rd_r;
  logic sva_wr_r;
  logic sva_clear_r;
  logic sva_error_r;

  assign sva_data = i_cmd[7:4] == SYM_DATA_HI;
  assign sva_header = (i_cmd == SYM_IDLE) || (i_cmd == SYM_SYNC) || (i_cmd == SYM_TRIG) ||
      (i_cmd == SYM_RD) || (i_cmd == SYM_WR) || (i_cmd == SYM_CLR);
  assign sva_header_expected = sva_locked_r && (sva_remain_r == '0);
  assign sva_last_data = sva_locked_r && (sva_remain_r == COUNT_W'(1)) && sva_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_locked_r <= 1'b0;
      sva_remain_r <= '0;
      sva_kind_r   <= SYM_IDLE;
      sva_trig_r   <= 1'b0;
      sva_rd_r     <= 1'b0;
      sva_wr_r     <= 1'b0;
      sva_clear_r  <= 1'b0;
      sva_error_r  <= 1'b0;
    end else begin
      sva_trig_r  <= sva_last_data && (sva_kind_r == SYM_TRIG);
      sva_rd_r    <= sva_last_data && (sva_kind_r == SYM_RD);
      sva_wr_r    <= sva_last_data && (sva_kind_r == SYM_WR);
      sva_clear_r <= sva_header_expected && (i_cmd == SYM_CLR);
      sva_error_r <= 1'b0;
      if (!sva_locked_r) begin
        sva_locked_r <= i_cmd == SYM_SYNC;
      end else if (sva_remain_r == '0) begin
        if (i_cmd == SYM_TRIG || i_cmd == SYM_RD || i_cmd == SYM_WR) begin
          sva_remain_r <= (i_cmd == SYM_WR) ? COUNT_W'(6) : COUNT_W'(2);
          sva_kind_r   <= i_cmd;
        end else if (!sva_header) begin
          sva_locked_r <= 1'b0;
          sva_error_r  <= 1'b1;
        end
      end else if (sva_data) begin
        sva_remain_r <= sva_remain_r - COUNT_W'(1);
      end else begin
        sva_remain_r <= '0;
        sva_locked_r <= i_cmd == SYM_SYNC;
        sva_error_r  <= 1'b1;
      end
    end
    if (sva_data) begin
      sva_arg_r <= {sva_arg_r[ARG_W-NIBBLE_W-1:0], i_cmd[NIBBLE_W-1:0]};
    end
  end

  // FORMAL CHECK PROPERTIES
  a_trig_exactly :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig_valid == ($past(
      i_cmd, 3
  ) == SYM_TRIG && $past(
      sva_header_expected, 3
  ) && $past(
      i_cmd[7:4], 2
  ) == SYM_DATA_HI && $past(
      i_cmd[7:4]
  ) == SYM_DATA_HI && $past(
      i_rst_n, 3
  ) && $past(
      i_rst_n, 2
  ) && $past(
      i_rst_n
  )));
  a_trig_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig_valid |-> o_trig_tag == {$past(
      i_cmd[NIBBLE_W-1:0], 2
  ), $past(
      i_cmd[NIBBLE_W-1:0]
  )});
  a_trig_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig_valid |-> $past(
      o_locked
  ) && $past(
      o_locked, 2
  ) && $past(
      o_locked, 3
  ));
  a_invalid_unlocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sva_data && !sva_header && o_locked |=> !o_locked && o_cmd_error);
  a_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_locked == sva_locked_r);
  a_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trig_valid == sva_trig_r && o_reg_rd == sva_rd_r && o_reg_wr == sva_wr_r &&
        o_clear == sva_clear_r && o_cmd_error == sva_error_r);
  a_read_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reg_rd |-> o_reg_addr == sva_arg_r[REG_ADDR_W-1:0]);
  a_write_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reg_wr |-> o_reg_addr == sva_arg_r[REG_DATA_W+:REG_ADDR_W] &&
        o_reg_wdata == sva_arg_r[REG_DATA_W-1:0]);
  a_mat_clear :
  assert property (@(posedge i_clk) o_mat_clear == (!i_rst_n || sva_clear_r));
`endif

endmodule

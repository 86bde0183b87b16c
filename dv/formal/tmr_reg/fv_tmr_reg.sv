// Formal harness of the triplicated register: vote, repair and write.
module fv_tmr_reg #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned UPSET_SEL_W = 4
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_we,
    input logic [      WIDTH-1:0] i_wd,
    input logic [UPSET_SEL_W-1:0] i_upset_sel  // one copy bit flipped, 0 for none
);

  localparam logic [WIDTH-1:0] RESET = 4'hA;
  localparam int unsigned COPIES = 3;
  localparam int unsigned UPSET_SITES = COPIES * WIDTH;

  logic [WIDTH-1:0] q;
  logic disagree;

  // DUT
  sby_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET(RESET)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (i_we),
      .i_wd      (i_wd),
      .o_q       (q),
      .o_disagree(disagree)
  );

  // REFERENCE
  logic upset;
  logic [WIDTH-1:0] expect_r;
  logic upset_r;
  logic clean_write_r;
  logic [WIDTH-1:0] wd_r;
  logic disagree_r;

  assign upset = i_upset_sel != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_r      <= RESET;
      upset_r       <= 1'b0;
      clean_write_r <= 1'b0;
      disagree_r    <= 1'b0;
    end else begin
      if (i_we) begin
        expect_r <= i_wd;
      end
      upset_r       <= upset;
      clean_write_r <= i_we && !upset;
      disagree_r    <= disagree;
    end
    wd_r <= i_wd;
  end

  // PROPERTIES
`ifdef FORMAL
  logic live;

  fv_upset_site #(
      .UPSET_SEL_W(UPSET_SEL_W),
      .UPSET_SITES(UPSET_SITES)
  ) u_upset_site (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_upset_sel(i_upset_sel),
      .i_disagree (disagree),
      .o_live     (live)
  );

  a_vote :
  assert property (@(posedge i_clk) !live || q == expect_r);
  a_disagree_on_upset :
  assert property (@(posedge i_clk) !live || disagree == upset_r);
  a_repair :
  assert property (@(posedge i_clk) !live || !disagree_r || !disagree);
  a_write_all :
  assert property (@(posedge i_clk) !live || !clean_write_r || (q == wd_r && !disagree));

  c_upset :
  cover property (@(posedge i_clk) live && upset_r && disagree && i_we);
  c_write :
  cover property (@(posedge i_clk) live && clean_write_r && q != RESET);
`else
  // Simulation has no upset sites, so the copies always agree.
  a_vote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q == expect_r);
  a_no_disagree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !disagree);
  a_repair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disagree |=> !disagree);
  a_write_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |=> q == $past(i_wd) && !disagree);
`endif

endmodule

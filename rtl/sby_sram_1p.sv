// Single-port 256 x 192 SRAM built from three IHP 256 x 64 macros.
module sby_sram_1p
  import sby_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_cs,
    input  logic                  i_we,
    input  logic [EOC_ADDR_W-1:0] i_addr,
    input  logic [ EOC_ROW_W-1:0] i_wdata,
    output logic [ EOC_ROW_W-1:0] o_rdata
);

  logic men;
  logic wen;
  logic ren;

  assign men = i_cs;
  assign wen = i_cs & i_we;
  assign ren = i_cs & ~i_we;

  // MACROS
  for (genvar m = 0; m < EOC_MACROS; m++) begin : g_macro
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (men),
        .A_WEN      (wen),
        .A_REN      (ren),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata[m*EOC_MACRO_W+:EOC_MACRO_W]),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata[m*EOC_MACRO_W+:EOC_MACRO_W]),
        .A_BM       ({EOC_MACRO_W{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  property p_cs_with_access;
    @(posedge i_clk) men |-> (wen ^ ren);
  endproperty
  a_cs_with_access :
  assert property (p_cs_with_access);

  property p_access_with_cs;
    @(posedge i_clk) (wen | ren) |-> men;
  endproperty
  a_access_with_cs :
  assert property (p_access_with_cs);
`endif

endmodule

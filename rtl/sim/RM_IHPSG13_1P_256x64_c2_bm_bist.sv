// Behavioural simulation model of the IHP SG13G2 256 x 64 single-port SRAM macro.
module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    // The model runs BIST accesses on A_CLK, so the BIST clock is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        A_BIST_CLK,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned ADDR_W = 8;
  localparam int unsigned DATA_W = 64;

  logic [DATA_W-1:0] array  [WORDS];

  // PORT SELECT
  logic              men;
  logic              wen;
  logic              ren;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] din;
  logic [DATA_W-1:0] bm;
  logic [DATA_W-1:0] merged;

  assign men = A_BIST_EN ? A_BIST_MEN : A_MEN;
  assign wen = A_BIST_EN ? A_BIST_WEN : A_WEN;
  assign ren = A_BIST_EN ? A_BIST_REN : A_REN;
  assign addr = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  assign din = A_BIST_EN ? A_BIST_DIN : A_DIN;
  assign bm = A_BIST_EN ? A_BIST_BM : A_BM;
  assign merged = (array[addr] & ~bm) | (din & bm);

  always_ff @(posedge A_CLK) begin
    if (men && wen) begin
      array[addr] <= merged;
    end
    if (men && ren) begin
      A_DOUT <= wen ? merged : array[addr];
    end
  end

`ifndef SYNTHESIS
  // DELAY SETTING
  // A plain check rather than a concurrent assertion, so that Icarus also
  // runs the model with a gate-level netlist.
  always @(posedge A_CLK) begin
    if (men && A_DLY !== 1'b1) begin
      $error("A_DLY must be tied high");
    end
  end
`endif

endmodule

// ToT field of one region: the nibbles of its hit pixels, small index first.
module sby_tot_slice
  import sby_pkg::*;
(
    input  logic                 i_tot_en,
    input  logic [ HITMAP_W-1:0] i_hitmap,
    input  logic [   TOTS_W-1:0] i_tot,
    output logic [   TOTS_W-1:0] o_field,
    output logic [TOT_LEN_W-1:0] o_len
);

  localparam int unsigned COUNT_W = $clog2(HITMAP_W + 1);  // nibbles, 0 to 16
  localparam int unsigned LEVEL1 = HITMAP_W / 2;
  localparam int unsigned LEVEL2 = HITMAP_W / 4;
  localparam int unsigned LEVEL3 = HITMAP_W / 8;

  typedef struct packed {
    logic [TOTS_W-1:0]  field;
    logic [COUNT_W-1:0] count;
  } nibbles_t;

  // The first part is sent first, so it goes above the second.
  function automatic nibbles_t cat(input nibbles_t first, input nibbles_t second);
    nibbles_t result;
    result.field = (first.field << {second.count, 2'b00}) | second.field;
    result.count = first.count + second.count;
    return result;
  endfunction

  nibbles_t [HITMAP_W-1:0] pixel;
  nibbles_t [  LEVEL1-1:0] level1;
  nibbles_t [  LEVEL2-1:0] level2;
  nibbles_t [  LEVEL3-1:0] level3;
  nibbles_t                packed_tot;

  // PIXELS
  always_comb begin
    for (int unsigned i = 0; i < HITMAP_W; i++) begin
      pixel[i].field = i_hitmap[i] ? TOTS_W'(i_tot[i*TOT_W+:TOT_W]) : '0;
      pixel[i].count = COUNT_W'(i_hitmap[i]);
    end
  end

  // COMPACTION TREE
  always_comb begin
    for (int unsigned i = 0; i < LEVEL1; i++) begin
      level1[i] = cat(pixel[2*i], pixel[2*i+1]);
    end
    for (int unsigned i = 0; i < LEVEL2; i++) begin
      level2[i] = cat(level1[2*i], level1[2*i+1]);
    end
    for (int unsigned i = 0; i < LEVEL3; i++) begin
      level3[i] = cat(level2[2*i], level2[2*i+1]);
    end
    packed_tot = cat(level3[0], level3[1]);
  end

  // ToT-off mode drops the field.
  assign o_field = i_tot_en ? packed_tot.field : '0;
  assign o_len   = i_tot_en ? {packed_tot.count, 2'b00} : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    a_count_hits : assert (32'(packed_tot.count) == unsigned'($countones(i_hitmap)));
  end
`endif

endmodule

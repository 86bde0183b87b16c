// Hit-map code of one region, plain or binary tree.
module sby_hitmap_slice
  import sby_pkg::*;
(
    input  logic                   i_tree,
    input  logic [   HITMAP_W-1:0] i_hitmap,
    output logic [HMAP_CODE_W-1:0] o_code,
    output logic [ HMAP_LEN_W-1:0] o_len
);

  localparam int unsigned ROW_W = 8;
  localparam int unsigned PAIR_W = 2;
  localparam logic [HMAP_LEN_W-1:0] PLAIN_LEN = HMAP_LEN_W'(HITMAP_W);
  localparam logic [HMAP_LEN_W-1:0] TREE_MIN_LEN = HMAP_LEN_W'(4);  // a single pixel
  localparam logic [HMAP_LEN_W-1:0] TREE_MAX_LEN = HMAP_LEN_W'(HMAP_CODE_W);

  typedef struct packed {
    logic [HMAP_CODE_W-1:0] code;
    logic [HMAP_LEN_W-1:0]  len;
  } field_t;

  // Pair (left, right) of non-empty flags: 01 is 0, 10 is 10, 11 is 11.
  function automatic field_t pair_code(input logic left, input logic right);
    field_t result;
    result.code = HMAP_CODE_W'({left, left && right});
    result.len  = left ? HMAP_LEN_W'(PAIR_W) : HMAP_LEN_W'(right);
    return result;
  endfunction

  // First field is sent first, so it goes above the second.
  function automatic field_t cat(input field_t first, input field_t second);
    field_t result;
    result.code = (first.code << second.len) | second.code;
    result.len  = first.len + second.len;
    return result;
  endfunction

  function automatic field_t row_code(input logic [ROW_W-1:0] row);
    field_t halves;
    field_t quarters;
    field_t columns;
    field_t result;
    halves = pair_code(|row[3:0], |row[7:4]);
    quarters = cat(pair_code(|row[1:0], |row[3:2]), pair_code(|row[5:4], |row[7:6]));
    columns = cat(
        cat(
            pair_code(row[0], row[1]), pair_code(row[2], row[3])
        ),
        cat(
            pair_code(row[4], row[5]), pair_code(row[6], row[7]))
    );
    result = cat(cat(halves, quarters), columns);
    return result;
  endfunction

  field_t tree;
  logic [ROW_W-1:0] row0;
  logic [ROW_W-1:0] row1;

  // BINARY TREE
  assign row0 = i_hitmap[ROW_W-1:0];
  assign row1 = i_hitmap[HITMAP_W-1:ROW_W];
  assign tree = cat(cat(pair_code(|row0, |row1), row_code(row0)), row_code(row1));

  // SELECT
  // Plain mode sends pixel 15 first, which is already the map's top bit.
  always_comb begin
    if (i_tree) begin
      o_code = tree.code;
      o_len  = tree.len;
    end else begin
      o_code = HMAP_CODE_W'(i_hitmap);
      o_len  = PLAIN_LEN;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (i_tree && i_hitmap != '0) begin
      a_tree_len_range : assert (o_len >= TREE_MIN_LEN && o_len <= TREE_MAX_LEN);
    end
  end
`endif

endmodule

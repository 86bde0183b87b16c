class sby_tb_hit_set;
  bit [3:0] tot_of_pixel[int];  // key row * MATRIX_COLS + column

  function void add_pixel(int row, int column, int tot);
    int key;
    if (row < 0 || row >= MATRIX_ROWS || column < 0 || column >= MATRIX_COLS) return;
    key = row * MATRIX_COLS + column;
    if (!tot_of_pixel.exists(key)) tot_of_pixel[key] = 4'(tot);
  endfunction

  // Pixel i of region (ccol, qrow) is row i / 8, column i % 8
  function void add_hit(int ccol, int qrow, int pixel, int tot);
    add_pixel(qrow * 2 + pixel / 8, (ccol - 1) * 8 + pixel % 8, tot);
  endfunction

  function void add_region(int ccol, int qrow, int hitmap, bit [63:0] tot);
    for (int i = 0; i < 16; i++) if (hitmap[i]) add_hit(ccol, qrow, i, int'(tot[4*i+:4]));
  endfunction

  function int num_hits();
    return tot_of_pixel.num();
  endfunction

  function void to_regions(ref sby_tb_region_t regions[$]);
    sby_tb_region_t by_key[int];
    int row;
    int column;
    int key;
    int pixel;
    regions.delete();
    foreach (tot_of_pixel[p]) begin
      row = p / MATRIX_COLS;
      column = p % MATRIX_COLS;
      key = (column / 8 + 1) * 256 + row / 2;
      pixel = (row % 2) * 8 + column % 8;
      if (!by_key.exists(key)) begin
        by_key[key].ccol = column / 8 + 1;
        by_key[key].qrow = row / 2;
        by_key[key].hitmap = 0;
        by_key[key].tot = '0;
      end
      by_key[key].hitmap[pixel]   = 1'b1;
      by_key[key].tot[4*pixel+:4] = tot_of_pixel[p];
    end
    foreach (by_key[k]) regions.push_back(by_key[k]);
  endfunction
endclass

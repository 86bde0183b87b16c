class sby_tb_hit_gen;
  sby_tb_rng rng;
  real occupancy;  // hit pixels per pixel and trigger
  int cluster_sizes[$];
  sby_tb_hit_set directed[$];  // used first, one per accepted trigger

  function new();
    rng = new(1);
    occupancy = 0.0;
    cluster_sizes = '{1, 2, 3, 5, 10};
  endfunction

  function void push_directed(sby_tb_hit_set hits);
    directed.push_back(hits);
  endfunction

  function void push_empty(int count);
    sby_tb_hit_set hits;
    for (int i = 0; i < count; i++) begin
      hits = new();
      directed.push_back(hits);
    end
  endfunction

  // Clusters along eta (rows) or phi (columns) around random centres
  function sby_tb_hit_set random_hits(real occ);
    sby_tb_hit_set hits = new();
    real mean_size = 0.0;
    real mean_clusters;
    int num_clusters;
    int size;
    int row;
    int column;
    bit along_eta;
    if (occ <= 0.0) return hits;
    foreach (cluster_sizes[i]) mean_size += real'(cluster_sizes[i]);
    mean_size = mean_size / real'(cluster_sizes.size());
    mean_clusters = occ * real'(MATRIX_ROWS * MATRIX_COLS) / mean_size;
    num_clusters = int'($floor(mean_clusters));
    if (rng.uniform() < mean_clusters - $floor(mean_clusters)) num_clusters++;
    for (int n = 0; n < num_clusters; n++) begin
      size = cluster_sizes[rng.below(cluster_sizes.size())];
      along_eta = rng.below(2) == 1;
      row = rng.below(MATRIX_ROWS);
      column = rng.below(MATRIX_COLS);
      for (int i = 0; i < size; i++) begin
        if (along_eta) hits.add_pixel(row + i - size / 2, column, rng.below(16));
        else hits.add_pixel(row, column + i - size / 2, rng.below(16));
      end
    end
    return hits;
  endfunction

  function sby_tb_hit_set next_hits();
    if (directed.size() > 0) return directed.pop_front();
    return random_hits(occupancy);
  endfunction
endclass

// SENSOR AND FRONT END
typedef struct {
  int pixel;
  int length;
} pulse_t;

typedef struct {
  int row;
  int col;
  bit level;
} pixel_change_t;

class omr_sensor;
  int rows;
  int cols;
  pix_row_t level[MAX_PIX_ROWS];
  int last_high[];  // last crossing each pixel is high
  pulse_t starts[int][$];
  int ends[int][$];
  real density;  // hits per pixel per crossing
  real walk_probability;
  int walk_tot;
  bit random_on;
  int row_low;  // random hits are placed in these pixel rows and columns
  int row_high;
  int col_low;
  int col_high;
  int seed_tot_low;
  int seed_tot_high;
  real overflow_probability;
  int pulses;
  int clusters;
  int cluster_pixels;
  int dropped;

  function new(int pixel_rows, int pixel_cols);
    rows = pixel_rows;
    cols = pixel_cols;
    last_high = new[rows * cols];
    foreach (last_high[i]) last_high[i] = -1000000;
    for (int r = 0; r < MAX_PIX_ROWS; r++) level[r] = '0;
    density = 0.00094;
    walk_probability = 0.5;
    walk_tot = 2;
    row_low = 0;
    row_high = rows - 1;
    col_low = 0;
    col_high = cols - 1;
    seed_tot_low = 4;
    seed_tot_high = 14;
    overflow_probability = 0.05;
  endfunction

  function bit pixel_free(int row, int col, int start);
    return start >= last_high[row*cols+col] + 2;
  endfunction

  function bit add_pulse(int row, int col, int start, int length);
    pulse_t pulse;
    int index;
    if (row < 0 || row >= rows || col < 0 || col >= cols || length < 1) return 0;
    index = row * cols + col;
    if (!pixel_free(row, col, start)) begin
      dropped++;
      return 0;
    end
    pulse.pixel = index;
    pulse.length = length;
    starts[start].push_back(pulse);
    last_high[index] = start + length - 1;
    pulses++;
    return 1;
  endfunction

  function int cluster_size();
    int draw = int'(urand(100));
    if (draw < 10) return 1;
    if (draw < 25) return 2;
    if (draw < 45) return 3;
    if (draw < 65) return 4;
    if (draw < 80) return 5;
    if (draw < 90) return 6;
    if (draw < 95) return 7;
    return 8;
  endfunction

  function int seed_tot();
    if (urand_real() < overflow_probability) return urand_between(16, 30);
    return urand_between(seed_tot_low, seed_tot_high);
  endfunction

  // Charge shared with the neighbours is small, so their pulses are short and late.
  function void add_cluster(int n);
    int pixel_row[$];
    int pixel_col[$];
    int size = cluster_size();
    int attempts = 0;
    pixel_row.push_back(urand_between(row_low, row_high));
    pixel_col.push_back(urand_between(col_low, col_high));
    while (pixel_row.size() < size && attempts < 30) begin
      int pick = int'(urand(pixel_row.size()));
      int direction = int'(urand(4));
      int row = pixel_row[pick] + ((direction == 0) ? 1 : (direction == 1) ? -1 : 0);
      int col = pixel_col[pick] + ((direction == 2) ? 1 : (direction == 3) ? -1 : 0);
      bit present = 0;
      attempts++;
      if (row < row_low || row > row_high || col < col_low || col > col_high) continue;
      foreach (pixel_row[i]) if (pixel_row[i] == row && pixel_col[i] == col) present = 1;
      if (present) continue;
      pixel_row.push_back(row);
      pixel_col.push_back(col);
    end
    clusters++;
    foreach (pixel_row[i]) begin
      int tot = (i == 0) ? seed_tot() : 1 + int'(urand(4)) + int'(urand(4));
      int start = n;
      if (i > 0 && tot <= walk_tot && urand_real() < walk_probability) start = n + 1;
      if (add_pulse(pixel_row[i], pixel_col[i], start, tot)) cluster_pixels++;
    end
  endfunction

  function void generate_hits(int n);
    int area = (row_high - row_low + 1) * (col_high - col_low + 1);
    int count = poisson(density * area / 3.9);
    repeat (count) add_cluster(n);
  endfunction

  function void step(int n, ref pixel_change_t changes[$]);
    pixel_change_t change;
    changes.delete();
    if (random_on) generate_hits(n);
    if (ends.exists(n)) begin
      foreach (ends[n][i]) begin
        change.row = ends[n][i] / cols;
        change.col = ends[n][i] % cols;
        change.level = 0;
        level[change.row][change.col] = 0;
        changes.push_back(change);
      end
      ends.delete(n);
    end
    if (starts.exists(n)) begin
      foreach (starts[n][i]) begin
        change.row = starts[n][i].pixel / cols;
        change.col = starts[n][i].pixel % cols;
        change.level = 1;
        level[change.row][change.col] = 1;
        changes.push_back(change);
        ends[n+starts[n][i].length].push_back(starts[n][i].pixel);
      end
      starts.delete(n);
    end
  endfunction

  function bit busy();
    return starts.num() > 0 || ends.num() > 0;
  endfunction
endclass

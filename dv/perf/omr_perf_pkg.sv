// Cluster source, region bookkeeping and statistics for the performance benches.
package omr_perf_pkg;
  import omr_pkg::*;

  // DESIGN POINT
  localparam real HIT_RATE = 1.5e9;  // pixel hits per cm2 per second
  localparam real PIXEL_AREA = 2.5e-5;  // cm2, 50 x 50 um
  localparam real CROSSING_TIME = 25.0e-9;  // s
  localparam real HITS_PER_PIXEL = HIT_RATE * PIXEL_AREA * CROSSING_TIME;
  localparam real MEAN_CLUSTER = 3.9;  // mean of the size table below
  localparam int unsigned TRIGGER_ODDS = 40;  // 1 MHz of random triggers
  localparam int unsigned LATENCY = 500;
  localparam int unsigned HOLD = LATENCY + EXPIRY_MARGIN;

  // FRONT END
  localparam int unsigned TOT_LIMIT = 15;  // FRONTEND reset value
  localparam int unsigned TW_THRESHOLD = 2;
  localparam int unsigned WALK_TOT = 2;  // neighbours at or below this may fire one crossing late
  localparam real WALK_PROBABILITY = 0.5;
  localparam real OVERFLOW_PROBABILITY = 0.05;

  typedef logic [PIXELS_PER_REGION-1:0] pixel_mask_t;

  // RANDOM NUMBERS
  function automatic real urand_real();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic int urand_between(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int poisson(real mean);
    real limit;
    real product;
    int  count;
    if (mean > 50.0) return poisson(mean / 2.0) + poisson(mean / 2.0);
    limit   = $exp(-mean);
    product = urand_real();
    count   = 0;
    while (product > limit) begin
      count++;
      product = product * urand_real();
    end
    return count;
  endfunction

  function automatic int unsigned tot_code(int length);
    return (length < TOT_LIMIT) ? length : TOT_OVERFLOW;
  endfunction

  // CLUSTERS
  typedef struct {
    int row;
    int col;
    int length;  // crossings high
    bit walked;  // fires one crossing after the seed
  } cluster_pixel_t;

  function automatic int cluster_size();
    int draw = urand_between(0, 99);
    if (draw < 10) return 1;
    if (draw < 25) return 2;
    if (draw < 45) return 3;
    if (draw < 65) return 4;
    if (draw < 80) return 5;
    if (draw < 90) return 6;
    if (draw < 95) return 7;
    return 8;
  endfunction

  // Clusters grow by random steps from the seed on a torus, so a small
  // patch sees the same neighbourhood as the middle of the matrix.
  function automatic void make_cluster(int rows, int cols, ref cluster_pixel_t pixels[$]);
    cluster_pixel_t pixel;
    int size = cluster_size();
    int attempts = 0;
    pixels.delete();
    pixel.row = urand_between(0, rows - 1);
    pixel.col = urand_between(0, cols - 1);
    pixel.walked = 0;
    pixel.length = (urand_real() < OVERFLOW_PROBABILITY) ? urand_between(16, 30) :
        urand_between(4, 14);
    pixels.push_back(pixel);
    while (pixels.size() < size && attempts < 30) begin
      int pick = urand_between(0, pixels.size() - 1);
      int direction = urand_between(0, 3);
      bit present = 0;
      attempts++;
      pixel.row = (pixels[pick].row + rows + ((direction == 0) ? 1 : (direction == 1) ? -1 : 0))
          % rows;
      pixel.col = (pixels[pick].col + cols + ((direction == 2) ? 1 : (direction == 3) ? -1 : 0))
          % cols;
      foreach (pixels[index]) begin
        if (pixels[index].row == pixel.row && pixels[index].col == pixel.col) present = 1;
      end
      if (present) continue;
      pixel.length = 1 + urand_between(0, 3) + urand_between(0, 3);
      pixel.walked = (pixel.length <= WALK_TOT) && (urand_real() < WALK_PROBABILITY);
      pixels.push_back(pixel);
    end
  endfunction

  // PIXEL FIELD
  typedef struct {
    int pixel;
    int length;
  } pulse_t;

  class pixel_field;
    int rows;
    int cols;
    real clusters_per_crossing;
    int last_high[];
    pulse_t rises[int][$];
    int falls[int][$];
    longint clusters;
    longint pulses;
    longint busy_drops;  // pixel still high from an earlier pulse

    function new(int rows, int cols, real rate_scale);
      this.rows = rows;
      this.cols = cols;
      clusters_per_crossing = rate_scale * HITS_PER_PIXEL * rows * cols / MEAN_CLUSTER;
      last_high = new[rows * cols];
      foreach (last_high[index]) last_high[index] = -1000;
    endfunction

    function void add_pulse(int row, int col, int start, int length);
      int index = row * cols + col;
      if (start < last_high[index] + 2) begin
        busy_drops++;
        return;
      end
      rises[start].push_back('{pixel: index, length: length});
      falls[start+length].push_back(index);
      last_high[index] = start + length - 1;
      pulses++;
    endfunction

    // Draws the clusters of crossing n and returns its level changes.
    function void step(int n, ref pulse_t edges[$], ref int ends[$]);
      cluster_pixel_t pixels[$];
      repeat (poisson(
          clusters_per_crossing
      )) begin
        make_cluster(rows, cols, pixels);
        clusters++;
        foreach (pixels[index]) begin
          add_pulse(pixels[index].row, pixels[index].col, n + int'(pixels[index].walked),
                    pixels[index].length);
        end
      end
      edges.delete();
      ends.delete();
      if (rises.exists(n)) begin
        edges = rises[n];
        rises.delete(n);
      end
      if (falls.exists(n)) begin
        ends = falls[n];
        falls.delete(n);
      end
    endfunction
  endclass

  // LEADING EDGES PER REGION AND CROSSING
  typedef struct {
    pixel_mask_t edges;
    pixel_mask_t over;  // count passes the association threshold
    pixel_mask_t under;  // ends at or below it
    logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot;
  } region_edges_t;

  class edge_book;
    region_edges_t crossings[int][int];  // crossing, region

    function void add(int n, int region, int pixel, int length);
      region_edges_t entry;
      if (crossings.exists(n) && crossings[n].exists(region)) entry = crossings[n][region];
      else entry = '{default: '0};
      entry.edges[pixel] = 1'b1;
      if (tot_code(length) > TW_THRESHOLD) entry.over[pixel] = 1'b1;
      else entry.under[pixel] = 1'b1;
      entry.tot[pixel] = TOT_W'(tot_code(length));
      crossings[n][region] = entry;
    endfunction

    function region_edges_t get(int n, int region);
      if (crossings.exists(n) && crossings[n].exists(region)) return crossings[n][region];
      return '{default: '0};
    endfunction

    // Pixels that the time-walk rule leaves in the entry of crossing n.
    function pixel_mask_t expected(int n, int region);
      region_edges_t earlier = get(n - 1, region);
      region_edges_t current = get(n, region);
      region_edges_t later = get(n + 1, region);
      pixel_mask_t   moved_out = (earlier.over != 0) ? current.under : '0;
      pixel_mask_t   moved_in = (current.over != 0) ? later.under : '0;
      return (current.edges & ~moved_out) | moved_in;
    endfunction

    // Group member kind of the entry opened in crossing n: a leader, a
    // follower that keeps its entry, or one emptied by association.
    function byte member(int n, int region);
      region_edges_t earlier = get(n - 1, region);
      region_edges_t current = get(n, region);
      if (earlier.edges == 0) return "L";
      if (earlier.over != 0 && (current.edges & ~current.under) == 0) return "S";
      return "F";
    endfunction

    function void forget_before(int n);
      int oldest;
      while (crossings.first(oldest) && oldest < n) crossings.delete(oldest);
    endfunction
  endclass

  // STATISTICS
  function automatic real percentile(ref longint values[$], input real fraction);
    longint sorted[$] = values;
    int index;
    if (sorted.size() == 0) return 0.0;
    sorted.sort();
    index = int'($ceil(fraction * sorted.size())) - 1;
    if (index < 0) index = 0;
    if (index >= sorted.size()) index = sorted.size() - 1;
    return real'(sorted[index]);
  endfunction

  // Value and count pairs in rising order, so that runs can be merged exactly.
  function automatic string histogram(ref longint values[$]);
    int counts[longint];
    string text = "";
    foreach (values[index]) counts[values[index]]++;
    foreach (counts[value]) text = {text, $sformatf(" %0d:%0d", value, counts[value])};
    return text;
  endfunction

endpackage

// Formal harness of the merge tree run under random stimulus, so its properties also run as SVA.
module tb_merge_tree_props;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned SIZES = 6;
  localparam int unsigned LEAF_COUNT[SIZES] = '{2, 3, 4, 5, 8, 13};

  logic clk = 1'b0;
  int unsigned cycle;
  int unsigned ready_percent;
  int unsigned offer_percent;

  always #1 clk = ~clk;

  int unsigned tokens [SIZES];
  int unsigned records[SIZES];

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int unsigned LEAVES = LEAF_COUNT[size];

    logic [LEAVES-1:0]      offer;
    logic [LEAVES-1:0][1:0] shape;
    logic                   root_ready;

    omr_merge_harness #(
        .LEAVES(LEAVES),
        .SEQ_W (4),
        .SLOT_W(4)
    ) u_harness (
        .clk_i       (clk),
        .offer_i     (offer),
        .shape_i     (shape),
        .root_ready_i(root_ready)
    );

    always @(posedge clk) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        offer[leaf] <= $urandom_range(99) < offer_percent;
        shape[leaf] <= 2'($urandom);
      end
      root_ready <= $urandom_range(99) < ready_percent;
      if (u_harness.fire) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (u_harness.root.valid[slot]) begin
            if (u_harness.root.word[slot].token) tokens[size]++;
            else records[size]++;
          end
        end
      end
    end
  end

  initial begin
    bit quiet;
    quiet = 1'b0;
    ready_percent = 100;
    offer_percent = 100;
    while (cycle < CYCLES) begin
      @(posedge clk);
      cycle++;
      if (cycle % 5000 == 0) begin
        ready_percent = $urandom_range(100, 20);
        offer_percent = $urandom_range(100, 20);
      end
    end
    for (int size = 0; size < SIZES; size++) begin
      $display("%0d leaves: %0d tokens, %0d records checked", LEAF_COUNT[size], tokens[size],
               records[size]);
      if (tokens[size] < 1000 || records[size] < 1000) begin
        $display("FAIL %0d leaves: too little traffic", LEAF_COUNT[size]);
        quiet = 1'b1;
      end
    end
    if (!quiet) $display("TEST PASSED");
    $finish;
  end

endmodule

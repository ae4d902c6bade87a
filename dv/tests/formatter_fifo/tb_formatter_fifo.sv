// Block FIFO against a queue: random traffic, exact capacity, full-rate drain and reset.
module tb_formatter_fifo;
  import omr_pkg::*;
  import fmt_tb_pkg::*;

  localparam longint MAX_CYCLES = 200_000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycle);
  end

  // DESIGN
  logic   push_valid = 1'b0;
  logic   push_ready;
  block_t push_block;
  logic   pop_valid;
  logic   pop_ready = 1'b0;
  block_t pop_block;

  omr_block_fifo u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_block_i(push_block),
      .push_ready_o(push_ready),
      .pop_valid_o (pop_valid),
      .pop_block_o (pop_block),
      .pop_ready_i (pop_ready)
  );

  // MODEL
  tb_check fifo_check = new("fifo");
  block_t model[$];
  int push_percent = 50;
  int pop_percent = 50;
  int pushes = 0;
  int pops = 0;

  function automatic block_t random_block();
    return block_t'({$urandom, $urandom, $urandom});
  endfunction

  // Handshakes are judged on the values before the edge, then the next
  // request is driven for the following cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      fifo_check.check(push_ready == (model.size() < BLOCK_FIFO_DEPTH), $sformatf(
                       "push_ready %0d with %0d blocks held", push_ready, model.size()));
      if (push_valid && push_ready) begin
        model.push_back(push_block);
        pushes++;
      end
      if (pop_valid && pop_ready) begin
        fifo_check.check(model.size() != 0, "pop from an empty model");
        if (model.size() != 0) begin
          fifo_check.check(pop_block == model[0], $sformatf(
                           "pop %0d: %h, expected %h", pops, pop_block, model[0]));
          void'(model.pop_front());
        end
        pops++;
      end
      if (!(push_valid && !push_ready)) begin
        push_valid <= ($urandom_range(0, 99) < push_percent);
        push_block <= random_block();
      end
      pop_ready <= ($urandom_range(0, 99) < pop_percent);
    end
  end

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int count;
    #0 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (4) @(posedge clk);
    fifo_check.check(!pop_valid && push_ready, "empty after reset");

    // RANDOM TRAFFIC
    for (int round = 0; round < 6; round++) begin
      push_percent = (round % 3 == 0) ? 20 : (round % 3 == 1) ? 50 : 90;
      pop_percent  = (round % 2 == 0) ? 85 : 30;
      settle(4000);
    end

    // EXACT CAPACITY
    pop_percent  = 0;
    push_percent = 100;
    settle(BLOCK_FIFO_DEPTH + 50);
    fifo_check.check(model.size() == BLOCK_FIFO_DEPTH, $sformatf(
                     "held %0d blocks when full", model.size()));
    fifo_check.check(!push_ready, "push_ready while full");

    // FULL-RATE DRAIN WHILE PUSHING
    // The FIFO starts full, so every cycle must pop and every freed place
    // must take a push.
    pop_percent = 100;
    count = 0;
    repeat (3 * BLOCK_FIFO_DEPTH) begin
      @(posedge clk);
      if (pop_ready) begin
        fifo_check.check(pop_valid, "bubble at full rate");
        count++;
      end
    end
    fifo_check.check(count > 2 * BLOCK_FIFO_DEPTH, "full-rate cycles");

    // FULL-RATE DRAIN TO EMPTY
    push_percent = 0;
    settle(2);
    count = 0;
    while (model.size() > 1) begin
      @(posedge clk);
      fifo_check.check(pop_valid, $sformatf("bubble with %0d blocks left", model.size()));
      count++;
    end
    settle(10);
    fifo_check.check(model.size() == 0 && !pop_valid, "empty after draining");

    // RESET WITH DATA INSIDE
    push_percent = 100;
    pop_percent  = 0;
    settle(100);
    @(negedge clk) rst_n = 1'b0;
    model.delete();
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    settle(3);
    @(negedge clk) rst_n = 1'b1;
    settle(3);
    fifo_check.check(!pop_valid && push_ready, "empty after a reset with data");
    push_percent = 50;
    pop_percent  = 50;
    settle(3000);
    pop_percent  = 100;
    push_percent = 0;
    settle(BLOCK_FIFO_DEPTH + 20);
    fifo_check.check(model.size() == 0, "data left at the end");

    $display("pushes %0d, pops %0d, checks %0d", pushes, pops, fifo_check.checks);
    if (fifo_check.errors == 0 && fifo_check.checks > 0 && pops > 1000) $display("TEST PASSED");
    else $display("FAIL: %0d errors", fifo_check.errors);
    $finish;
  end

endmodule

// Wrapper checks against queue and array models under random traffic and upsets.
`timescale 1ns / 1ps

module tb_wrappers;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RAM_DEPTH = 256;
  localparam int unsigned RAM_WIDTH = 66;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   checks = 0;
  int   errors = 0;

  always #1.5625 clk = ~clk;

  // FIFO
  logic       fifo_push_valid;
  logic       fifo_push_ready;
  logic [7:0] fifo_push_data;
  logic       fifo_pop_valid;
  logic       fifo_pop_ready;
  logic [7:0] fifo_pop_data;
  logic [2:0] fifo_count;
  logic [7:0] fifo_model[$];

  omr_fifo #(
      .T    (logic [7:0]),
      .DEPTH(5)
  ) u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(fifo_push_valid),
      .push_ready_o(fifo_push_ready),
      .push_data_i (fifo_push_data),
      .pop_valid_o (fifo_pop_valid),
      .pop_ready_i (fifo_pop_ready),
      .pop_data_o  (fifo_pop_data),
      .count_o     (fifo_count)
  );

  // SKID BUFFER
  logic        skid_in_valid;
  logic        skid_in_ready;
  logic [15:0] skid_in_data;
  logic        skid_out_valid;
  logic        skid_out_ready;
  logic [15:0] skid_out_data;
  logic [15:0] skid_model[$];
  logic        skid_ready_seen;

  omr_skid #(
      .T(logic [15:0])
  ) u_skid (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (skid_in_valid),
      .in_ready_o (skid_in_ready),
      .in_data_i  (skid_in_data),
      .out_valid_o(skid_out_valid),
      .out_ready_i(skid_out_ready),
      .out_data_o (skid_out_data)
  );

  // TRIPLICATED REGISTER
  logic        tmr_en;
  logic [11:0] tmr_d;
  logic [11:0] tmr_q;
  logic        tmr_corrected;
  logic [11:0] tmr_model;

  omr_tmr_reg #(
      .WIDTH      (12),
      .RESET_VALUE(12'hA5C)
  ) u_tmr (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .en_i       (tmr_en),
      .d_i        (tmr_d),
      .q_o        (tmr_q),
      .corrected_o(tmr_corrected)
  );

  // RAM
  logic                         ram_write;
  logic [$clog2(RAM_DEPTH)-1:0] ram_write_addr;
  logic [        RAM_WIDTH-1:0] ram_write_data;
  logic                         ram_read;
  logic [$clog2(RAM_DEPTH)-1:0] ram_read_addr;
  logic [        RAM_WIDTH-1:0] ram_read_data;
  logic [        RAM_WIDTH-1:0] ram_model       [RAM_DEPTH];
  logic [        RAM_WIDTH-1:0] ram_expected;
  logic                         ram_expect_valid;
  bit                           ram_known       [RAM_DEPTH];
  bit                           ram_expect_known;

  omr_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .write_i     (ram_write),
      .write_addr_i(ram_write_addr),
      .write_data_i(ram_write_data),
      .read_i      (ram_read),
      .read_addr_i (ram_read_addr),
      .read_data_o (ram_read_data)
  );

  // PIXEL SAMPLER
  logic       sampler_first_en;
  logic       sampler_second_en;
  logic [2:0] sampler_d;
  logic [2:0] sampler_q;
  logic [2:0] sampler_first_model;
  logic [2:0] sampler_second_model;
  int         sampler_loads = 0;

  omr_pixel_sampler #(
      .WIDTH(3)
  ) u_sampler (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .first_en_i (sampler_first_en),
      .second_en_i(sampler_second_en),
      .d_i        (sampler_d),
      .q_o        (sampler_q)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // STIMULUS AND CHECKS
  initial begin
    int cycle;
    int upsets = 0;
    fifo_push_valid = 1'b0;
    fifo_push_data  = '0;
    fifo_pop_ready  = 1'b0;
    skid_in_valid   = 1'b0;
    skid_in_data    = '0;
    skid_out_ready  = 1'b0;
    tmr_en          = 1'b0;
    tmr_d           = '0;
    ram_write       = 1'b0;
    ram_read        = 1'b0;
    ram_write_addr  = '0;
    ram_read_addr   = '0;
    ram_write_data  = '0;
    ram_expect_valid = 1'b0;
    sampler_first_en = 1'b0;
    sampler_second_en = 1'b0;
    sampler_d = '0;
    sampler_first_model = '0;
    sampler_second_model = '0;
    for (int address = 0; address < RAM_DEPTH; address++) begin
      ram_known[address] = 1'b0;
    end
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    tmr_model = 12'hA5C;
    @(negedge clk);
    check(tmr_q == tmr_model, "tmr reset value");
    check(sampler_q == '0, "sampler reset value");

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // drive on the falling edge
      @(negedge clk);
      if (!fifo_push_valid || fifo_push_ready) begin
        fifo_push_valid = ($urandom_range(0, 2) != 0);
        fifo_push_data  = 8'($urandom);
      end
      fifo_pop_ready = (cycle % 1000 < 500) ? ($urandom_range(0, 3) == 0) : ($urandom_range(0, 3) != 0);
      if (!skid_in_valid || skid_in_ready) begin
        skid_in_valid = ($urandom_range(0, 1) != 0);
        skid_in_data  = 16'($urandom);
      end
      skid_out_ready = ($urandom_range(0, 2) != 0);
      tmr_en = ($urandom_range(0, 7) == 0);
      tmr_d = 12'($urandom);
      ram_write = ($urandom_range(0, 1) != 0);
      ram_write_addr = 8'($urandom);
      ram_write_data = {2'($urandom), 32'($urandom), 32'($urandom)};
      ram_read = ($urandom_range(0, 1) != 0);
      ram_read_addr = 8'($urandom);
      // the second stage follows the first by one clock, and now and then skips it
      sampler_second_en = sampler_first_en && ($urandom_range(0, 3) != 0);
      sampler_first_en = !sampler_first_en && ($urandom_range(0, 3) == 0);
      sampler_d = 3'($urandom);

      // one upset in one copy, chosen at random, now and then
      if (!tmr_en && $urandom_range(0, 15) == 0) begin
        logic [11:0] flip;
        flip = 12'(1 << $urandom_range(0, 11));
        case ($urandom_range(0, 2))
          0: u_tmr.u_copy_a.value_q = u_tmr.u_copy_a.value_q ^ flip;
          1: u_tmr.u_copy_b.value_q = u_tmr.u_copy_b.value_q ^ flip;
          default: u_tmr.u_copy_c.value_q = u_tmr.u_copy_c.value_q ^ flip;
        endcase
        upsets++;
        #0.1;
        check(tmr_q == tmr_model, "voted value holds through an upset");
        check(tmr_corrected, "upset reported");
      end

      // sample just before the rising edge, where the handshake is decided
      #1.4;
      // FIFO model
      check(fifo_push_ready == (fifo_model.size() < 5), "fifo ready exactly while not full");
      check(fifo_pop_valid == (fifo_model.size() > 0), "fifo valid exactly while not empty");
      check(fifo_count == 3'(fifo_model.size()), "fifo count");
      if (fifo_pop_valid && fifo_pop_ready) begin
        check(fifo_model.size() > 0, "fifo pop from a non-empty model");
        if (fifo_model.size() > 0) begin
          check(fifo_pop_data == fifo_model.pop_front(), "fifo order");
        end
      end
      if (fifo_push_valid && fifo_push_ready) begin
        fifo_model.push_back(fifo_push_data);
      end

      // skid model
      if (skid_out_valid && skid_out_ready) begin
        check(skid_model.size() > 0, "skid pop from a non-empty model");
        if (skid_model.size() > 0) begin
          check(skid_out_data == skid_model.pop_front(), "skid order");
        end
      end
      if (skid_in_valid && skid_in_ready) begin
        skid_model.push_back(skid_in_data);
      end
      check(skid_model.size() <= 2, "skid holds at most two");

      // tmr model
      if (tmr_en) begin
        tmr_model = tmr_d;
      end

      // RAM model, registered read
      if (ram_expect_valid && ram_expect_known) begin
        check(ram_read_data == ram_expected, $sformatf("ram read data %h expected %h", ram_read_data, ram_expected));
      end
      ram_expect_valid = ram_read;
      ram_expected = ram_model[ram_read_addr];
      ram_expect_known = ram_known[ram_read_addr];
      if (ram_write) begin
        ram_model[ram_write_addr] = ram_write_data;
        ram_known[ram_write_addr] = 1'b1;
        if (ram_read && ram_read_addr == ram_write_addr) begin
          ram_expect_known = 1'b0;  // read during a write of one address is undefined
        end
      end
      // sampler model, each stage only in its own clock
      if (sampler_second_en) begin
        sampler_second_model = sampler_first_model;
        sampler_loads++;
      end
      if (sampler_first_en) sampler_first_model = sampler_d;
      @(posedge clk);
      #0.1;
      check(tmr_q == tmr_model, "tmr value");
      check(sampler_q == sampler_second_model, $sformatf(
            "sampler %b, expected %b", sampler_q, sampler_second_model));
      // the input changes in the clock after the edge too, and must not show
      sampler_d = 3'($urandom);
    end

    check(upsets > 100, "enough upsets injected");
    check(sampler_loads > 1000, "enough sampler loads");
    $display("wrappers: %0d checks, %0d errors, %0d upsets", checks, errors, upsets);
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #(CYCLES * 5ns);
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule

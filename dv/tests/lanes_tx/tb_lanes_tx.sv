// One lane against a bit-serial scrambler and gearbox written from the line-format rules.
module tb_lanes_tx;
  import omr_pkg::*;
  import fmt_tb_pkg::*;

  localparam longint MAX_CYCLES = 400_000;
  localparam int CROSSINGS = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  logic [2:0] phase_q;
  int crossing_q;
  logic bx_strobe;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycle);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      crossing_q <= 0;
    end else begin
      phase_q <= phase_q + 3'd1;
      if (phase_q == 3'd7) crossing_q <= crossing_q + 1;
    end
  end

  assign bx_strobe = (phase_q == 3'd7);

  // DESIGN
  logic block_valid = 1'b0;
  block_t block;
  logic need;
  logic [LANE_WORD_W-1:0] word;

  omr_lane_tx u_lane (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .bx_strobe_i  (bx_strobe),
      .block_valid_i(block_valid),
      .block_i      (block),
      .need_o       (need),
      .word_o       (word)
  );

  // SERIAL REFERENCE
  tb_check lane_check = new("lane");
  bit line[$];  // bits still to be sent, first one at the front
  logic [57:0] history = '1;  // scrambled bits sent, newest in bit 0
  int blocks_sent = 0;
  int words = 0;

  function automatic void send_serial(block_t value);
    line.push_back(value.control);
    line.push_back(!value.control);
    for (int position = BLOCK_W - 1; position >= 0; position--) begin
      bit scrambled = value.payload[position] ^ history[38] ^ history[57];
      history = {history[56:0], scrambled};
      line.push_back(scrambled);
    end
  endfunction

  // Payloads mix random words with the runs that stress a scrambler most.
  function automatic block_t pick_block();
    block_t value;
    value.control = $urandom_range(0, 1);
    case ($urandom_range(
        0, 9
    ))
      0: value.payload = '0;
      1: value.payload = '1;
      2: value.payload = {BLK_IDLE, 56'h0};
      3: value.payload = 64'h1 << $urandom_range(0, 63);
      default: value.payload = {$urandom, $urandom};
    endcase
    return value;
  endfunction

  // DRIVER AND WORD CHECK
  // The block is handed over in a random phase from 1 to 5, the window the
  // lane unit leaves between opening a slot and the strobe.
  int send_phase = -1;
  logic [LANE_WORD_W-1:0] shown;
  logic [LANE_WORD_W-1:0] expected;
  block_t value;

  always @(posedge clk) begin
    block_valid <= 1'b0;
    if (rst_n) begin
      if (phase_q == 3'd0) begin
        shown = word;
        if (crossing_q == 0) begin
          lane_check.check(word == '0, "word of crossing 0");
        end else begin
          lane_check.check(line.size() >= LANE_WORD_W, $sformatf(
                           "crossing %0d: reference ran dry", crossing_q));
          for (int position = LANE_WORD_W - 1; position >= 0; position--) begin
            expected[position] = (line.size() != 0) ? line.pop_front() : 1'b0;
          end
          lane_check.check(word == expected, $sformatf(
                           "crossing %0d: word %h, expected %h", crossing_q, word, expected));
          words++;
        end
        lane_check.check(need == (line.size() < LANE_WORD_W), $sformatf(
                         "crossing %0d: need %0d with %0d bits left", crossing_q, need, line.size()
                         ));
        if (need) send_phase = $urandom_range(0, 4);
      end else begin
        lane_check.check(word == shown, $sformatf("word changed in phase %0d", phase_q));
      end
      if (send_phase >= 0 && phase_q == 3'(send_phase)) begin
        value = pick_block();
        block_valid <= 1'b1;
        block <= value;
        send_serial(value);
        blocks_sent++;
        send_phase = -1;
      end
      if (bx_strobe && (crossing_q + 1) % 33 == 0) begin
        lane_check.check(blocks_sent == (crossing_q + 1) / 33 * 16, $sformatf(
                         "%0d blocks in %0d crossings", blocks_sent, crossing_q + 1));
      end
    end else begin
      lane_check.check(word == '0 && need, "reset state");
    end
  end

  initial begin
    #0 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    wait (crossing_q == CROSSINGS);
    $display("blocks %0d, words %0d, checks %0d", blocks_sent, words, lane_check.checks);
    if (lane_check.errors == 0 && words > 1000) $display("TEST PASSED");
    else $display("FAIL: %0d errors", lane_check.errors);
    $finish;
  end

endmodule

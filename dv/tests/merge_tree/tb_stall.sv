// Two-entry testbench stage that stalls both of its sides at random and keeps valid/ready rules.
module tb_stall #(
    parameter type T = logic
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned stall_percent,
    input  logic        flush_i,        // empties the stage, as a recovery does
    input  logic        in_valid_i,
    input  T            in_i,
    output logic        in_ready_o,
    output logic        out_valid_o,
    output T            out_o,
    input  logic        out_ready_i
);

  T           entry_q                                        [2];
  logic [1:0] fill_q;
  logic       accept_q;
  logic       offer_q;
  logic       shown_q;  // out_valid_o was high and not taken

  assign in_ready_o  = accept_q && (fill_q < 2);
  assign out_valid_o = (fill_q != 0) && (shown_q || offer_q);
  assign out_o       = entry_q[0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q   <= 0;
      accept_q <= 1'b0;
      offer_q  <= 1'b0;
      shown_q  <= 1'b0;
    end else if (flush_i) begin
      fill_q  <= 0;
      shown_q <= 1'b0;
    end else begin
      logic [1:0] fill;
      T           entries[2];
      fill    = fill_q;
      entries = entry_q;
      if (out_valid_o && out_ready_i) begin
        entries[0] = entries[1];
        fill--;
      end
      if (in_valid_i && in_ready_o) begin
        entries[fill] = in_i;
        fill++;
      end
      entry_q  <= entries;
      fill_q   <= fill;
      shown_q  <= out_valid_o && !out_ready_i;
      accept_q <= ($urandom_range(99) >= stall_percent);
      offer_q  <= ($urandom_range(99) >= stall_percent);
    end
  end

endmodule

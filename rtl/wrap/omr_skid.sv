// Two-entry skid buffer with registered valid and ready.
`include "omr_assert.svh"

module omr_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  // MAIN AND SKID ENTRIES
  logic main_valid_q;
  logic main_valid_d;
  logic skid_valid_q;
  logic skid_valid_d;
  T     main_data_q;
  T     main_data_d;
  T     skid_data_q;
  T     skid_data_d;
  logic take;
  logic give;

  assign in_ready_o = !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_data_q;
  assign take = in_valid_i && !skid_valid_q;
  assign give = main_valid_q && out_ready_i;

  always_comb begin
    main_valid_d = main_valid_q;
    main_data_d  = main_data_q;
    skid_valid_d = skid_valid_q;
    skid_data_d  = skid_data_q;
    if (give) begin
      if (skid_valid_q) begin
        main_data_d  = skid_data_q;
        skid_valid_d = 1'b0;
      end else if (take) begin
        main_data_d = in_data_i;
      end else begin
        main_valid_d = 1'b0;
      end
    end else if (take) begin
      if (main_valid_q) begin
        skid_valid_d = 1'b1;
        skid_data_d  = in_data_i;
      end else begin
        main_valid_d = 1'b1;
        main_data_d  = in_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    main_data_q <= main_data_d;
    skid_data_q <= skid_data_d;
  end

  `OMR_ASSERT(a_skid_needs_main, !skid_valid_q || main_valid_q, clk_i, rst_ni)
  `OMR_ASSERT(a_out_stable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)

endmodule

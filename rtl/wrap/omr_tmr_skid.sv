// Two-entry skid buffer whose valid bits and guarded field are triplicated.
`include "omr_assert.svh"

module omr_tmr_skid #(
    parameter type T = logic,  // unprotected payload
    parameter int unsigned GUARD_W = 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,      // empties both entries on this edge
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  T                   in_data_i,
    input  logic [GUARD_W-1:0] in_guard_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output T                   out_data_o,
    output logic [GUARD_W-1:0] out_guard_o,
    output logic               corrected_o
);

  // MAIN AND SKID ENTRIES
  typedef struct packed {
    logic main;
    logic skid;
  } valid_t;

  valid_t               valid_q;
  valid_t               valid_d;
  T                     main_data_q;
  T                     main_data_d;
  T                     skid_data_q;
  T                     skid_data_d;
  logic   [GUARD_W-1:0] main_guard_q;
  logic   [GUARD_W-1:0] main_guard_d;
  logic   [GUARD_W-1:0] skid_guard_q;
  logic   [GUARD_W-1:0] skid_guard_d;
  logic                 main_load;
  logic                 skid_load;
  logic                 main_guard_en;
  logic                 skid_guard_en;
  logic   [GUARD_W-1:0] main_guard_in;
  logic   [GUARD_W-1:0] skid_guard_in;
  logic                 take;
  logic                 give;
  logic   [        2:0] corrected;

  assign in_ready_o = !valid_q.skid;
  assign out_valid_o = valid_q.main;
  assign out_data_o = main_data_q;
  assign out_guard_o = main_guard_q;
  assign take = in_valid_i && !valid_q.skid;
  assign give = valid_q.main && out_ready_i;

  always_comb begin
    valid_d      = valid_q;
    main_data_d  = in_data_i;
    main_guard_d = in_guard_i;
    main_load    = 1'b0;
    skid_load    = 1'b0;
    if (give) begin
      if (valid_q.skid) begin
        main_data_d  = skid_data_q;
        main_guard_d = skid_guard_q;
        main_load    = 1'b1;
        valid_d.skid = 1'b0;
      end else if (take) begin
        main_load = 1'b1;
      end else begin
        valid_d.main = 1'b0;
      end
    end else if (take) begin
      if (valid_q.main) begin
        valid_d.skid = 1'b1;
        skid_load    = 1'b1;
      end else begin
        valid_d.main = 1'b1;
        main_load    = 1'b1;
      end
    end
    if (clear_i) begin
      valid_d = '0;
    end
  end

  assign skid_data_d   = in_data_i;
  assign skid_guard_d  = in_guard_i;

  // CLEAR
  // A clear writes zero into all three guard copies as well, so no token flag
  // or tag of an emptied entry is left behind.
  assign main_guard_en = main_load || clear_i;
  assign skid_guard_en = skid_load || clear_i;
  assign main_guard_in = clear_i ? '0 : main_guard_d;
  assign skid_guard_in = clear_i ? '0 : skid_guard_d;

  // TRIPLICATED STATE
  // Every copy is voted and rewritten each clock, so an upset shows on
  // corrected_o for exactly one clock.
  omr_tmr_reg #(
      .WIDTH($bits(valid_t))
  ) u_valid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (valid_d),
      .q_o        (valid_q),
      .corrected_o(corrected[0])
  );

  omr_tmr_reg #(
      .WIDTH(GUARD_W)
  ) u_main_guard (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (main_guard_en),
      .d_i        (main_guard_in),
      .q_o        (main_guard_q),
      .corrected_o(corrected[1])
  );

  omr_tmr_reg #(
      .WIDTH(GUARD_W)
  ) u_skid_guard (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (skid_guard_en),
      .d_i        (skid_guard_in),
      .q_o        (skid_guard_q),
      .corrected_o(corrected[2])
  );

  assign corrected_o = |corrected;

  // PAYLOAD
  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_data_q <= main_data_d;
    end
    if (skid_load) begin
      skid_data_q <= skid_data_d;
    end
  end

  `OMR_ASSERT(a_skid_needs_main, !valid_q.skid || valid_q.main, clk_i, rst_ni)
  `OMR_ASSERT(a_out_stable, out_valid_o && !out_ready_i && !clear_i |=> out_valid_o && $stable
                            (out_data_o) && $stable(out_guard_o), clk_i, rst_ni)
  `OMR_ASSERT(a_clear_empties,
              clear_i |=> valid_q == '0 && main_guard_q == '0 && skid_guard_q == '0, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)

endmodule

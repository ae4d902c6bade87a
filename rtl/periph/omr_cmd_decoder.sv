// Command decoder with frame lock, symbol decode and one-frame execution delay.
`include "omr_assert.svh"

module omr_cmd_decoder
  import omr_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      bx_strobe_i,
    input  logic     [           3:0] nibble_i,
    input  logic     [ CHIP_ID_W-1:0] chip_id_i,
    input  logic     [           3:0] lock_syncs_i,
    input  logic     [           3:0] unlock_invalids_i,
    output logic                      trigger_valid_o,
    output logic     [ PATTERN_W-1:0] trigger_pattern_o,
    output logic     [TRIG_TAG_W-1:0] trigger_tag_o,
    output logic                      ecr_o,
    output logic                      bcr_o,
    output logic                      cal_o,
    output reg_req_t                  reg_req_o,
    output logic                      locked_o,
    output logic                      invalid_o,
    output logic                      protocol_o,
    output logic                      trig_lost_o,
    output logic                      seu_o
);

  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned SYMBOL_W = 8;
  localparam int unsigned FRAME_W = 2 * SYMBOL_W;
  localparam int unsigned HISTORY_W = FRAME_W + NIBBLE_W - 1;
  localparam int unsigned HISTORY_INDEX_W = $clog2(HISTORY_W);
  localparam int unsigned OFFSET_W = $clog2(NIBBLE_W);
  localparam int unsigned RUN_W = 4;
  localparam int unsigned VALUE_W = 5;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned TMR_COUNT = 8;

  // Type class entries 0 to 29 and data class entries 0 to 33 are assigned
  localparam int unsigned TRIGGER_TYPES = 15;
  localparam int unsigned ASSIGNED_TYPES = 30;
  localparam int unsigned ASSIGNED_DATA = 34;
  localparam int unsigned INDEX_W = 6;
  localparam logic [INDEX_W-1:0] INDEX_SYNC = 6'd15;
  localparam logic [INDEX_W-1:0] INDEX_IDLE = 6'd16;
  localparam logic [INDEX_W-1:0] INDEX_ECR = 6'd17;
  localparam logic [INDEX_W-1:0] INDEX_BCR = 6'd18;
  localparam logic [INDEX_W-1:0] INDEX_CAL = 6'd19;
  localparam logic [INDEX_W-1:0] INDEX_WRREG = 6'd20;
  localparam logic [INDEX_W-1:0] INDEX_RDREG = 6'd21;
  localparam logic [INDEX_W-1:0] INDEX_DATA_0 = 6'd22;
  localparam logic [INDEX_W-1:0] INDEX_SYNC_DATA = 6'd32;
  localparam logic [INDEX_W-1:0] INDEX_IDLE_DATA = 6'd33;

  // A frame ends every four crossings, and the type symbol after it is
  // complete two crossings later at the same bit offset.
  localparam logic [1:0] PHASE_FRAME_END = 2'd3;
  localparam logic [1:0] PHASE_DECIDE = 2'd1;

  typedef enum logic [3:0] {
    KIND_NONE,
    KIND_TRIGGER,
    KIND_SYNC,
    KIND_IDLE,
    KIND_ECR,
    KIND_BCR,
    KIND_CAL,
    KIND_WRREG,
    KIND_RDREG,
    KIND_DATA
  } frame_kind_e;

  typedef enum logic [1:0] {
    REG_NONE,
    REG_WRITE,
    REG_READ
  } reg_cmd_e;

  typedef struct packed {
    logic                 full;
    frame_kind_e          kind;   // KIND_NONE for an unassigned type symbol
    logic                 good;   // both symbols valid for the kind
    logic [PATTERN_W-1:0] code;   // trigger pattern or DATA index
    logic [VALUE_W-1:0]   value;
  } pending_t;

  typedef struct packed {
    reg_cmd_e          cmd;
    logic              addressed;
    logic [1:0]        bytes;
    logic [BYTE_W-1:0] addr;
    logic [BYTE_W-1:0] data_high;
  } progress_t;

  typedef struct packed {
    logic                  trigger_valid;
    logic [PATTERN_W-1:0]  trigger_pattern;
    logic [TRIG_TAG_W-1:0] trigger_tag;
    logic                  ecr;
    logic                  bcr;
    logic                  cal;
    reg_req_t              reg_req;
    logic                  invalid;
    logic                  protocol;
    logic                  trig_lost;
  } pulses_t;

  typedef struct packed {
    logic               hit;
    logic [INDEX_W-1:0] index;
  } lookup_t;

  // SYMBOL TABLES
  function automatic lookup_t type_lookup(logic [SYMBOL_W-1:0] symbol);
    lookup_t result;
    result = '0;
    for (int unsigned i = 0; i < ASSIGNED_TYPES; i++) begin
      if (symbol == omr_symbols_pkg::TYPE_SYMBOL[i]) begin
        result.hit   = 1'b1;
        result.index = INDEX_W'(i);
      end
    end
    return result;
  endfunction

  function automatic lookup_t data_lookup(logic [SYMBOL_W-1:0] symbol);
    lookup_t result;
    result = '0;
    for (int unsigned i = 0; i < ASSIGNED_DATA; i++) begin
      if (symbol == omr_symbols_pkg::DATA_SYMBOL[i]) begin
        result.hit   = 1'b1;
        result.index = INDEX_W'(i);
      end
    end
    return result;
  endfunction

  function automatic pending_t frame_decode(logic [FRAME_W-1:0] frame);
    lookup_t  type_sym;
    lookup_t  data_sym;
    logic     is_value;
    pending_t result;

    type_sym     = type_lookup(frame[FRAME_W-1:SYMBOL_W]);
    data_sym     = data_lookup(frame[SYMBOL_W-1:0]);
    is_value     = data_sym.hit && (data_sym.index < INDEX_SYNC_DATA);

    result       = '0;
    result.full  = 1'b1;
    result.value = data_sym.index[VALUE_W-1:0];
    if (type_sym.hit) begin
      if (type_sym.index < INDEX_W'(TRIGGER_TYPES)) begin
        result.kind = KIND_TRIGGER;
        result.code = PATTERN_W'(type_sym.index + 1'b1);
        result.good = is_value;
      end else if (type_sym.index >= INDEX_DATA_0) begin
        result.kind = KIND_DATA;
        result.code = PATTERN_W'(type_sym.index - INDEX_DATA_0);
        result.good = is_value;
      end else begin
        unique case (type_sym.index)
          INDEX_SYNC: begin
            result.kind = KIND_SYNC;
            result.good = data_sym.hit && (data_sym.index == INDEX_SYNC_DATA);
          end
          INDEX_IDLE: begin
            result.kind = KIND_IDLE;
            result.good = data_sym.hit && (data_sym.index == INDEX_IDLE_DATA);
          end
          INDEX_ECR: begin
            result.kind = KIND_ECR;
            result.good = is_value;
          end
          INDEX_BCR: begin
            result.kind = KIND_BCR;
            result.good = is_value;
          end
          INDEX_CAL: begin
            result.kind = KIND_CAL;
            result.good = is_value && !data_sym.index[0];
          end
          INDEX_WRREG: begin
            result.kind = KIND_WRREG;
            result.good = is_value && !data_sym.index[0];
          end
          INDEX_RDREG: begin
            result.kind = KIND_RDREG;
            result.good = is_value && !data_sym.index[0];
          end
          default: ;
        endcase
      end
    end
    return result;
  endfunction

  // TRIPLICATED STATE
  logic                      step;  // first clock after a strobe
  logic                      locked_q;
  logic                      locked_d;
  logic      [          1:0] phase_q;  // crossings since the last frame end
  logic      [          1:0] phase_d;
  logic      [ OFFSET_W-1:0] offset_q;  // bits after the frame end in its nibble
  logic      [ OFFSET_W-1:0] offset_d;
  logic      [    RUN_W-1:0] sync_count_q;
  logic      [    RUN_W-1:0] sync_count_d;
  logic      [    RUN_W-1:0] invalid_run_q;
  logic      [    RUN_W-1:0] invalid_run_d;
  pending_t                  pending_q;
  pending_t                  pending_d;
  progress_t                 progress_q;
  progress_t                 progress_d;
  logic      [TMR_COUNT-1:0] corrected;

  // DATAPATH
  logic      [HISTORY_W-1:0] history_q;
  pulses_t                   pulses_q;
  pulses_t                   pulses_d;
  logic                      pulse_any;
  logic      [ NIBBLE_W-1:0] sync_window;
  logic      [ NIBBLE_W-1:0] search_mask;
  logic      [ NIBBLE_W-1:0] sync_hits;
  logic      [ OFFSET_W-1:0] sync_offset;
  logic      [  FRAME_W-1:0] frame;
  logic      [ SYMBOL_W-1:0] next_type;
  logic                      next_assigned;
  logic                      frame_end;
  logic                      decide;
  logic                      addressed;
  logic      [   BYTE_W-1:0] data_byte;
  logic                      unlock;
  logic                      boundary;
  logic      [    RUN_W-1:0] sync_next;

  // BIT HISTORY
  // Bits before reset read as ones. A sync frame starts with a zero, so no
  // sync window can reach back across the reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '1;
    end else if (bx_strobe_i) begin
      history_q <= {history_q[HISTORY_W-NIBBLE_W-1:0], nibble_i};
    end
  end

  // WINDOWS
  always_comb begin
    for (int unsigned e = 0; e < NIBBLE_W; e++) begin
      sync_window[e] = (history_q[e+:FRAME_W] == omr_symbols_pkg::FRAME_SYNC);
    end
  end

  assign frame         = history_q[HISTORY_INDEX_W'(offset_q)+:FRAME_W];
  assign next_type     = history_q[HISTORY_INDEX_W'(offset_q)+:SYMBOL_W];
  assign next_assigned = type_lookup(next_type).hit;

  assign frame_end     = (phase_q == PHASE_FRAME_END);
  assign decide        = (phase_q == PHASE_DECIDE);
  assign addressed     = pending_q.value[VALUE_W-1] || (pending_q.value[VALUE_W-2:1] == chip_id_i);
  assign data_byte     = {pending_q.code[2:0], pending_q.value};

  // FRAME DECODE AND EXECUTION
  always_comb begin
    locked_d      = locked_q;
    phase_d       = phase_q + 1'b1;
    offset_d      = offset_q;
    sync_count_d  = sync_count_q;
    invalid_run_d = invalid_run_q;
    pending_d     = pending_q;
    progress_d    = progress_q;
    pulses_d      = '0;
    unlock        = 1'b0;

    if (locked_q && frame_end) begin
      pending_d = frame_decode(frame);
    end

    if (locked_q && decide && pending_q.full) begin
      pending_d.full = 1'b0;
      if (pending_q.good && next_assigned) begin
        invalid_run_d = '0;
        unique case (pending_q.kind)
          KIND_TRIGGER: begin
            pulses_d.trigger_valid   = 1'b1;
            pulses_d.trigger_pattern = pending_q.code;
            pulses_d.trigger_tag     = pending_q.value;
          end
          KIND_ECR: pulses_d.ecr = 1'b1;
          KIND_BCR: pulses_d.bcr = 1'b1;
          KIND_CAL: pulses_d.cal = addressed;
          KIND_WRREG, KIND_RDREG: begin
            pulses_d.protocol    = (progress_q.cmd != REG_NONE);
            progress_d           = '0;
            progress_d.cmd       = (pending_q.kind == KIND_WRREG) ? REG_WRITE : REG_READ;
            progress_d.addressed = addressed;
          end
          KIND_DATA: begin
            if (progress_q.cmd == REG_NONE) begin
              pulses_d.protocol = 1'b1;
            end else if (progress_q.cmd == REG_READ) begin
              pulses_d.reg_req.read = progress_q.addressed;
              pulses_d.reg_req.addr = progress_q.addressed ? data_byte : '0;
              progress_d            = '0;
            end else if (progress_q.bytes == 2'd0) begin
              progress_d.addr  = data_byte;
              progress_d.bytes = 2'd1;
            end else if (progress_q.bytes == 2'd1) begin
              progress_d.data_high = data_byte;
              progress_d.bytes     = 2'd2;
            end else begin
              pulses_d.reg_req.write = progress_q.addressed;
              if (progress_q.addressed) begin
                pulses_d.reg_req.addr = progress_q.addr;
                pulses_d.reg_req.data = {progress_q.data_high, data_byte};
              end
              progress_d = '0;
            end
          end
          default:  ;
        endcase
      end else begin
        pulses_d.invalid   = 1'b1;
        pulses_d.trig_lost = (pending_q.kind == KIND_TRIGGER);
        progress_d         = '0;
        // Both run counts are at least one where they meet their limits, so a
        // limit of zero acts as one without a special case.
        if (invalid_run_q + 1'b1 >= unlock_invalids_i) begin
          unlock        = 1'b1;
          locked_d      = 1'b0;
          invalid_run_d = '0;
        end else begin
          invalid_run_d = invalid_run_q + 1'b1;
        end
      end
    end

    // SYNC SEARCH
    // After a drop of lock the search goes on in the same nibble, with the
    // bits that arrived after the following type symbol.
    search_mask = locked_q ? NIBBLE_W'((1 << offset_q) - 1) : '1;
    sync_hits   = sync_window & search_mask;
    sync_offset = '0;
    for (int unsigned e = NIBBLE_W; e > 0; e--) begin
      if (sync_hits[e-1]) begin
        sync_offset = OFFSET_W'(e - 1);
      end
    end
    boundary  = !locked_q && (sync_count_q != '0) && frame_end;
    sync_next = (boundary && sync_offset == offset_q) ? sync_count_q + 1'b1 : RUN_W'(1);

    if (!locked_q || unlock) begin
      if (sync_hits != '0) begin
        phase_d  = '0;
        offset_d = sync_offset;
        if (sync_next >= lock_syncs_i) begin
          locked_d      = 1'b1;
          sync_count_d  = '0;
          invalid_run_d = '0;
          pending_d     = '0;
          progress_d    = '0;
        end else begin
          sync_count_d = sync_next;
        end
      end else if (boundary) begin
        sync_count_d = '0;
      end
    end
  end

  // TRIPLICATED REGISTERS
  omr_tmr_reg #(
      .WIDTH(1)
  ) u_tmr_step (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (bx_strobe_i),
      .q_o        (step),
      .corrected_o(corrected[0])
  );

  omr_tmr_reg #(
      .WIDTH(1)
  ) u_tmr_locked (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (step),
      .d_i        (locked_d),
      .q_o        (locked_q),
      .corrected_o(corrected[1])
  );

  omr_tmr_reg #(
      .WIDTH(2)
  ) u_tmr_phase (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (step),
      .d_i        (phase_d),
      .q_o        (phase_q),
      .corrected_o(corrected[2])
  );

  omr_tmr_reg #(
      .WIDTH(OFFSET_W)
  ) u_tmr_offset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (step),
      .d_i        (offset_d),
      .q_o        (offset_q),
      .corrected_o(corrected[3])
  );

  omr_tmr_reg #(
      .WIDTH(RUN_W)
  ) u_tmr_sync_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (step),
      .d_i        (sync_count_d),
      .q_o        (sync_count_q),
      .corrected_o(corrected[4])
  );

  omr_tmr_reg #(
      .WIDTH(RUN_W)
  ) u_tmr_invalid_run (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (step),
      .d_i        (invalid_run_d),
      .q_o        (invalid_run_q),
      .corrected_o(corrected[5])
  );

  omr_tmr_reg #(
      .WIDTH($bits(pending_t))
  ) u_tmr_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (step),
      .d_i        (pending_d),
      .q_o        (pending_q),
      .corrected_o(corrected[6])
  );

  omr_tmr_reg #(
      .WIDTH($bits(progress_t))
  ) u_tmr_progress (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (step),
      .d_i        (progress_d),
      .q_o        (progress_q),
      .corrected_o(corrected[7])
  );

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulses_q <= '0;
    end else begin
      pulses_q <= step ? pulses_d : '0;
    end
  end

  assign trigger_valid_o = pulses_q.trigger_valid;
  assign trigger_pattern_o = pulses_q.trigger_pattern;
  assign trigger_tag_o = pulses_q.trigger_tag;
  assign ecr_o = pulses_q.ecr;
  assign bcr_o = pulses_q.bcr;
  assign cal_o = pulses_q.cal;
  assign reg_req_o = pulses_q.reg_req;
  assign invalid_o = pulses_q.invalid;
  assign protocol_o = pulses_q.protocol;
  assign trig_lost_o = pulses_q.trig_lost;
  assign locked_o = locked_q;
  assign seu_o = |corrected;

  assign pulse_any = trigger_valid_o || ecr_o || bcr_o || cal_o || reg_req_o.write ||
      reg_req_o.read || invalid_o || protocol_o;

  // ASSERTIONS
  `OMR_ASSERT(a_one_pulse, $onehot0({trigger_valid_o, ecr_o, bcr_o, cal_o, reg_req_o.write,
                                     reg_req_o.read, invalid_o, protocol_o}), clk_i, rst_ni)
  `OMR_ASSERT(a_lost_is_invalid, trig_lost_o |-> invalid_o, clk_i, rst_ni)
  `OMR_ASSERT(a_pulse_delay, pulse_any |-> $past(bx_strobe_i, DECODE_DELAY), clk_i, rst_ni)
  `OMR_ASSERT(a_one_sync_window, step |-> $onehot0(sync_window), clk_i, rst_ni)
  `OMR_ASSERT(a_pending_kind, pending_q.full |-> (pending_q.good -> pending_q.kind != KIND_NONE),
              clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_outputs_known, {pulses_q, locked_o, seu_o}, clk_i, rst_ni)

  // COVER POINTS
  `OMR_COVER(c_trigger_lost, trig_lost_o, clk_i, rst_ni)
  `OMR_COVER(c_lock_dropped, locked_q && !locked_d, clk_i, rst_ni)
  `OMR_COVER(c_protocol_error, protocol_o, clk_i, rst_ni)

endmodule

// Command source, bit-serial reference decoder and run segments for the command decoder tests.
package cmd_tb_pkg;
  import omr_pkg::*;
  import omr_symbols_pkg::*;

  // SYMBOL TABLE
  localparam int TRIGGER_TYPES = 15;
  localparam int ASSIGNED_TYPES = 30;
  localparam int ASSIGNED_DATA = 34;
  localparam int DATA_VALUES = 32;
  localparam int VALUE_SYNC = 32;
  localparam int VALUE_IDLE = 33;
  localparam int TYPE_SYNC = 15;
  localparam int TYPE_IDLE = 16;
  localparam int TYPE_ECR = 17;
  localparam int TYPE_BCR = 18;
  localparam int TYPE_CAL = 19;
  localparam int TYPE_WRREG = 20;
  localparam int TYPE_RDREG = 21;
  localparam int TYPE_DATA_0 = 22;
  localparam int FRAME_BITS = 16;
  localparam int NIBBLE_BITS = 4;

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
  } cmd_out_t;

  typedef struct {
    int unsigned lock_syncs;
    int unsigned unlock_invalids;
    int unsigned chip_id;
  } cmd_cfg_t;

  typedef enum {
    INTENT_TRIGGER,
    INTENT_ECR,
    INTENT_BCR,
    INTENT_CAL,
    INTENT_WRITE,
    INTENT_READ
  } intent_kind_e;

  // A command as the source meant it, for the safety checks
  typedef struct {
    intent_kind_e kind;
    int           pattern;
    int           tag;
    int           chip_value;
    int           addr;
    int           data;
  } intent_t;

  function automatic int type_index(logic [7:0] symbol);
    for (int i = 0; i < ASSIGNED_TYPES; i++) begin
      if (TYPE_SYMBOL[i] == symbol) return i;
    end
    return -1;
  endfunction

  function automatic int data_index(logic [7:0] symbol);
    for (int i = 0; i < ASSIGNED_DATA; i++) begin
      if (DATA_SYMBOL[i] == symbol) return i;
    end
    return -1;
  endfunction

  // Data values the specification accepts for each assigned type
  function automatic bit data_accepted(int type_id, int value);
    if (value < 0) return 1'b0;
    if (type_id == TYPE_SYNC) return value == VALUE_SYNC;
    if (type_id == TYPE_IDLE) return value == VALUE_IDLE;
    if (value >= DATA_VALUES) return 1'b0;
    if (type_id inside {TYPE_CAL, TYPE_WRREG, TYPE_RDREG}) return value[0] == 1'b0;
    return 1'b1;
  endfunction

  function automatic int chip_value(bit broadcast, int chip);
    return (int'(broadcast) << 4) | ((chip & 7) << 1);
  endfunction

  function automatic bit chip_selected(int value, int chip_id);
    return value[4] || (((value >> 1) & 7) == chip_id);
  endfunction

  function automatic bit intent_selected(intent_t intent, int chip_id);
    if (intent.kind inside {INTENT_CAL, INTENT_WRITE, INTENT_READ}) begin
      return chip_selected(intent.chip_value, chip_id);
    end
    return 1'b1;
  endfunction

  // Decoder output that an intent should produce once executed
  function automatic cmd_out_t intent_output(intent_t intent);
    cmd_out_t out;
    out = '0;
    case (intent.kind)
      INTENT_TRIGGER: begin
        out.trigger_valid   = 1'b1;
        out.trigger_pattern = PATTERN_W'(intent.pattern);
        out.trigger_tag     = TRIG_TAG_W'(intent.tag);
      end
      INTENT_ECR: out.ecr = 1'b1;
      INTENT_BCR: out.bcr = 1'b1;
      INTENT_CAL: out.cal = 1'b1;
      INTENT_WRITE: begin
        out.reg_req.write = 1'b1;
        out.reg_req.addr  = REG_ADDR_W'(intent.addr);
        out.reg_req.data  = REG_DATA_W'(intent.data);
      end
      default: begin
        out.reg_req.read = 1'b1;
        out.reg_req.addr = REG_ADDR_W'(intent.addr);
      end
    endcase
    return out;
  endfunction

  function automatic bit is_command(cmd_out_t out);
    return out.trigger_valid || out.ecr || out.bcr || out.cal || out.reg_req.write ||
        out.reg_req.read;
  endfunction

  function automatic string describe(cmd_out_t out);
    string text;
    text = "";
    if (out.trigger_valid) begin
      text = {text, $sformatf("trigger p=%0d tag=%0d ", out.trigger_pattern, out.trigger_tag)};
    end
    if (out.ecr) text = {text, "ecr "};
    if (out.bcr) text = {text, "bcr "};
    if (out.cal) text = {text, "cal "};
    if (out.reg_req.write) begin
      text = {text, $sformatf("write %02h=%04h ", out.reg_req.addr, out.reg_req.data)};
    end
    if (out.reg_req.read) text = {text, $sformatf("read %02h ", out.reg_req.addr)};
    if (out.invalid) text = {text, "invalid "};
    if (out.protocol) text = {text, "protocol "};
    if (out.trig_lost) text = {text, "trig_lost "};
    if (text == "") text = "none";
    return text;
  endfunction

  // COMMAND SOURCE
  class cmd_source;
    bit      bits      [$];
    intent_t intents   [$];
    int      frame_ends[$];  // last bit of every frame, before impairments

    function void symbol(logic [7:0] value);
      for (int i = 7; i >= 0; i--) bits.push_back(value[i]);
    endfunction

    function void frame(logic [7:0] type_symbol, logic [7:0] data_symbol);
      symbol(type_symbol);
      symbol(data_symbol);
      frame_ends.push_back(bits.size() - 1);
    endfunction

    function void raw(logic [15:0] word);
      frame(word[15:8], word[7:0]);
    endfunction

    function void junk(int count);
      repeat (count) bits.push_back(1'($urandom));
    endfunction

    function void intend(intent_kind_e kind, int pattern = 0, int tag = 0, int chip = 0,
                         int addr = 0, int data = 0);
      intent_t intent;
      intent.kind       = kind;
      intent.pattern    = pattern;
      intent.tag        = tag;
      intent.chip_value = chip;
      intent.addr       = addr;
      intent.data       = data;
      intents.push_back(intent);
    endfunction

    function void sync(int count = 1);
      repeat (count) frame(SYM_SYNC, SYM_SYNC_DATA);
    endfunction

    function void idle(int count = 1);
      repeat (count) frame(SYM_IDLE, SYM_IDLE_DATA);
    endfunction

    function void trigger(int pattern, int tag);
      frame(TYPE_SYMBOL[pattern-1], DATA_SYMBOL[tag]);
      intend(INTENT_TRIGGER, .pattern(pattern), .tag(tag));
    endfunction

    function void ecr(int value = 0);
      frame(SYM_ECR, DATA_SYMBOL[value]);
      intend(INTENT_ECR);
    endfunction

    function void bcr(int value = 0);
      frame(SYM_BCR, DATA_SYMBOL[value]);
      intend(INTENT_BCR);
    endfunction

    function void cal(int chip);
      frame(SYM_CAL, DATA_SYMBOL[chip]);
      intend(INTENT_CAL, .chip(chip));
    endfunction

    // Parts of a register command, the intent is added by the caller
    function void wrreg(int chip);
      frame(SYM_WRREG, DATA_SYMBOL[chip]);
    endfunction

    function void rdreg(int chip);
      frame(SYM_RDREG, DATA_SYMBOL[chip]);
    endfunction

    function void data(int value);
      frame(TYPE_SYMBOL[TYPE_DATA_0+((value>>5)&7)], DATA_SYMBOL[value&31]);
    endfunction

    function void write_reg(int chip, int addr, int value);
      wrreg(chip);
      data(addr);
      data((value >> 8) & 8'hFF);
      data(value & 8'hFF);
      intend(INTENT_WRITE, .chip(chip), .addr(addr), .data(value));
    endfunction

    function void read_reg(int chip, int addr);
      rdreg(chip);
      data(addr);
      intend(INTENT_READ, .chip(chip), .addr(addr));
    endfunction

    // Frames that carry no intent and never touch a register command
    function void filler();
      case ($urandom_range(
          0, 5
      ))
        0: trigger($urandom_range(1, 15), $urandom_range(0, 31));
        1: sync();
        2: idle();
        3: ecr($urandom_range(0, 31));
        4: bcr($urandom_range(0, 31));
        default: cal(chip_value(1'($urandom), $urandom_range(0, 7)));
      endcase
    endfunction

    // IMPAIRMENTS
    function void slip_drop(int index);
      bits.delete(index);
    endfunction

    function void slip_repeat(int index);
      bits.insert(index, bits[index]);
    endfunction

    function void flip(int index);
      bits[index] = !bits[index];
    endfunction

    // Pad with idle frames and cut into nibbles, first bit in bit 3
    function void pack(ref logic [3:0] nibbles[$]);
      int count;
      idle(2);
      count = bits.size() / NIBBLE_BITS;
      nibbles.delete();
      for (int x = 0; x < count; x++) begin
        nibbles.push_back({bits[4*x], bits[4*x+1], bits[4*x+2], bits[4*x+3]});
      end
    endfunction
  endclass

  // REFERENCE MODEL
  // Bit-serial decoder after the command protocol of the specification. It
  // gives the decision of every crossing and the lock state after it.
  class cmd_model;
    cmd_cfg_t cfg;
    cmd_out_t events                                  [];
    bit       locked_after                            [];
    int       lock_count;
    int       unlock_count;
    int       executed;
    int       dropped;

    bit       bits                                    [$ ];
    bit       locked;
    int       sync_count;
    int       last_sync_end;
    int       frame_end;
    bit       pending_full;
    int       search_from;
    int       invalid_run;
    int       reg_command;  // 0 none, 1 write, 2 read
    bit       reg_selected;
    int       reg_bytes;
    int       reg_addr;
    int       reg_high;

    function new(cmd_cfg_t cfg);
      this.cfg = cfg;
    endfunction

    function logic [15:0] window(int last);
      logic [15:0] word;
      for (int i = 0; i < FRAME_BITS; i++) word[15-i] = bits[last-15+i];
      return word;
    endfunction

    function bit data_ok(int type_id, int value);
      return data_accepted(type_id, value);
    endfunction

    function void post(int crossing, cmd_out_t out);
      if (events[crossing] != '0) $fatal(1, "model: two decisions in crossing %0d", crossing);
      events[crossing] = out;
    endfunction

    function void execute(int crossing, int type_id, int value);
      cmd_out_t out;
      int byte_value;
      out = '0;
      if (type_id < TRIGGER_TYPES) begin
        out.trigger_valid   = 1'b1;
        out.trigger_pattern = PATTERN_W'(type_id + 1);
        out.trigger_tag     = TRIG_TAG_W'(value);
      end else if (type_id == TYPE_ECR) begin
        out.ecr = 1'b1;
      end else if (type_id == TYPE_BCR) begin
        out.bcr = 1'b1;
      end else if (type_id == TYPE_CAL) begin
        out.cal = chip_selected(value, cfg.chip_id);
      end else if (type_id == TYPE_WRREG || type_id == TYPE_RDREG) begin
        out.protocol = reg_command != 0;
        reg_command  = (type_id == TYPE_WRREG) ? 1 : 2;
        reg_selected = chip_selected(value, cfg.chip_id);
        reg_bytes    = 0;
      end else if (type_id >= TYPE_DATA_0) begin
        byte_value = ((type_id - TYPE_DATA_0) << 5) | value;
        if (reg_command == 0) begin
          out.protocol = 1'b1;
        end else if (reg_command == 2) begin
          out.reg_req.read = reg_selected;
          if (reg_selected) out.reg_req.addr = REG_ADDR_W'(byte_value);
          reg_command = 0;
        end else if (reg_bytes == 0) begin
          reg_addr  = byte_value;
          reg_bytes = 1;
        end else if (reg_bytes == 1) begin
          reg_high  = byte_value;
          reg_bytes = 2;
        end else begin
          out.reg_req.write = reg_selected;
          if (reg_selected) begin
            out.reg_req.addr = REG_ADDR_W'(reg_addr);
            out.reg_req.data = REG_DATA_W'((reg_high << 8) | byte_value);
          end
          reg_command = 0;
        end
      end
      post(crossing, out);
    endfunction

    function void decide(int last);
      logic [15:0] frame;
      int type_id;
      int value;
      int next_type;
      cmd_out_t out;
      frame        = window(last - 8);
      type_id      = type_index(frame[15:8]);
      value        = data_index(frame[7:0]);
      next_type    = type_index(window(last) [7:0]);
      pending_full = 1'b0;
      if (type_id >= 0 && data_ok(type_id, value) && next_type >= 0) begin
        invalid_run = 0;
        executed++;
        execute(last / NIBBLE_BITS, type_id, value);
        return;
      end
      dropped++;
      out           = '0;
      out.invalid   = 1'b1;
      out.trig_lost = (type_id >= 0 && type_id < TRIGGER_TYPES);
      reg_command   = 0;
      post(last / NIBBLE_BITS, out);
      invalid_run++;
      if (invalid_run >= ((cfg.unlock_invalids == 0) ? 1 : cfg.unlock_invalids)) begin
        locked      = 1'b0;
        sync_count  = 0;
        invalid_run = 0;
        search_from = last + 1;
        unlock_count++;
      end
    endfunction

    function void search(int last);
      if (last < search_from) return;
      if (window(last) == FRAME_SYNC) begin
        if (sync_count > 0 && last == last_sync_end + FRAME_BITS) sync_count++;
        else sync_count = 1;
        last_sync_end = last;
        if (sync_count >= ((cfg.lock_syncs == 0) ? 1 : cfg.lock_syncs)) begin
          locked       = 1'b1;
          sync_count   = 0;
          frame_end    = last;
          pending_full = 1'b0;
          invalid_run  = 0;
          reg_command  = 0;
          lock_count++;
        end
      end else if (sync_count > 0 && last == last_sync_end + FRAME_BITS) begin
        sync_count = 0;
      end
    endfunction

    function void step(int last);
      if (last < FRAME_BITS - 1) return;
      if (!locked) begin
        search(last);
      end else if (last == frame_end + FRAME_BITS) begin
        frame_end    = last;
        pending_full = 1'b1;
      end else if (last == frame_end + FRAME_BITS / 2 && pending_full) begin
        decide(last);
      end
    endfunction

    function void run(const ref logic [3:0] nibbles[$]);
      int count;
      count        = nibbles.size();
      events       = new[count];
      locked_after = new[count];
      foreach (events[x]) events[x] = '0;
      bits.delete();
      locked      = 1'b0;
      sync_count  = 0;
      search_from = 0;
      invalid_run = 0;
      reg_command = 0;
      for (int x = 0; x < count; x++) begin
        for (int i = 3; i >= 0; i--) begin
          bits.push_back(nibbles[x][i]);
          step(bits.size() - 1);
        end
        locked_after[x] = locked;
      end
    endfunction
  endclass

  // WINDOW ORDER
  // A window at offset 1 to 8 into two frames depends only on the first frame
  // and the type symbol of the second, and one at offset 8 to 15 only on the
  // data symbol of the first and on the second frame. The order puts every
  // valid frame before every assigned type symbol and after every data symbol,
  // so it shows every window that two valid frames can show, at its offset.
  // Frame 0 is the sync frame, which ends one run and starts the next.
  class cmd_window_order;
    logic [15:0] frames [$];
    int          type_of[$];
    int          data_of[$];
    int          order  [$];
    int          runs;

    function void add_frame(int type_id, int value);
      frames.push_back({TYPE_SYMBOL[type_id], DATA_SYMBOL[value]});
      type_of.push_back(type_id);
      data_of.push_back(value);
    endfunction

    function new();
      bit need_type  [];  // frame, then the type after it
      bit need_data  [];  // data symbol, then the frame after it
      int open_type  [];  // needs left per frame
      int open_data  [];  // needs left per data symbol
      int count;
      int remaining;
      int current;
      int best;
      int best_score;
      int score;

      add_frame(TYPE_SYNC, VALUE_SYNC);
      for (int type_id = 0; type_id < ASSIGNED_TYPES; type_id++) begin
        for (int value = 0; value < ASSIGNED_DATA; value++) begin
          if (type_id != TYPE_SYNC && data_accepted(type_id, value)) add_frame(type_id, value);
        end
      end
      count     = frames.size();
      need_type = new[count * ASSIGNED_TYPES];
      need_data = new[ASSIGNED_DATA * count];
      open_type = new[count];
      open_data = new[ASSIGNED_DATA];
      foreach (need_type[i]) need_type[i] = 1'b1;
      foreach (need_data[i]) need_data[i] = 1'b1;
      foreach (open_type[i]) open_type[i] = ASSIGNED_TYPES;
      foreach (open_data[i]) open_data[i] = count;
      remaining = count * ASSIGNED_TYPES + ASSIGNED_DATA * count;

      // Greedy walk, preferring the frame that meets the most needs and then
      // the one with the most needs of its own. Once all are met the walk
      // closes its run with the sync frame.
      current = 0;
      runs    = 0;
      order.push_back(0);
      while (remaining > 0 || current != 0) begin
        best       = 0;
        best_score = -1;
        for (int next = 0; next < count && remaining > 0; next++) begin
          score = 4096 * (int'(need_type[current*ASSIGNED_TYPES+type_of[next]]) +
                          int'(need_data[data_of[current]*count+next])) +
              open_type[next] + open_data[data_of[next]];
          if (score > best_score) begin
            best       = next;
            best_score = score;
          end
        end

        if (need_type[current*ASSIGNED_TYPES+type_of[best]]) begin
          need_type[current*ASSIGNED_TYPES+type_of[best]] = 1'b0;
          open_type[current]--;
          remaining--;
        end
        if (need_data[data_of[current]*count+best]) begin
          need_data[data_of[current]*count+best] = 1'b0;
          open_data[data_of[current]]--;
          remaining--;
        end
        order.push_back(best);
        current = best;
        if (best == 0) runs++;
      end
    endfunction
  endclass

  // One run from a reset to the end of its stream or to a reset in its middle
  class cmd_segment;
    cmd_cfg_t cfg;
    logic [3:0] nibbles[$];
    int reset_cycles = 4;
    int start_phase = 0;  // phase of the first clock after reset
    int cut_crossing = -1;  // reset asserted here when not negative
    int cut_phase = 0;
    int upset_cycles[$];  // crossing times eight plus phase
    int upset_targets[$];
    int upset_copies[$];

    function new(cmd_cfg_t cfg);
      this.cfg = cfg;
    endfunction
  endclass

endpackage

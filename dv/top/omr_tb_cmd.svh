// COMMAND SOURCE AND RECOVERY MODEL
class omr_cmd_source;
  bit [15:0] slot_frame[int];
  bit slot_is_trigger[int];
  bit [15:0] flexible[$];
  int current_slot;
  int bit_position;
  bit [15:0] current_frame;
  int source_bits;
  int offset;  // delivered bit index minus source bit index
  int slip_source_bit;
  int slip_direction;
  bit last_bit;
  int preamble_slots;
  bit [15:0] fill_frame;
  bit current_is_fill;
  bit current_is_flexible;
  int triggers_scheduled;
  int trigger_collisions;

  function new();
    restart(6);
  endfunction

  function void restart(int preamble);
    slot_frame.delete();
    slot_is_trigger.delete();
    flexible.delete();
    current_slot = -1;
    bit_position = 16;
    source_bits = 0;
    offset = 0;
    slip_source_bit = -1;
    last_bit = 0;
    preamble_slots = preamble;
    fill_frame = FRAME_IDLE;
  endfunction

  function bit source_bit();
    bit value;
    if (bit_position == 16) begin
      current_slot++;
      bit_position = 0;
      current_is_fill = 0;
      current_is_flexible = 0;
      if (slot_frame.exists(current_slot)) begin
        current_frame = slot_frame[current_slot];
        slot_frame.delete(current_slot);
        slot_is_trigger.delete(current_slot);
      end else if (current_slot < preamble_slots) current_frame = FRAME_SYNC;
      else if (flexible.size() > 0) begin
        current_frame = flexible.pop_front();
        current_is_flexible = 1;
      end
      else begin
        current_frame = fill_frame;
        current_is_fill = 1;
      end
    end
    value = current_frame[15-bit_position];
    bit_position++;
    source_bits++;
    return value;
  endfunction

  // A slip either drops one source bit or repeats the previous one.
  function bit [3:0] next_nibble();
    bit [3:0] nibble;
    for (int b = 3; b >= 0; b--) begin
      if (slip_source_bit >= 0 && source_bits == slip_source_bit) begin
        slip_source_bit = -1;
        if (slip_direction > 0) begin
          void'(source_bit());
          offset--;
        end else begin
          nibble[b] = last_bit;
          offset++;
          continue;
        end
      end
      nibble[b] = source_bit();
      last_bit  = nibble[b];
    end
    return nibble;
  endfunction

  function void slip(int at_source_bit, int direction);
    slip_source_bit = at_source_bit;
    slip_direction  = direction;
  endfunction

  function int slot_first_source_bit(int slot);
    return 16 * slot;
  endfunction

  function int slot_last_crossing(int slot);
    return floor_div(16 * slot + 15 + offset, 4);
  endfunction

  function int next_free_slot();
    return current_slot + 1;
  endfunction

  function bit slot_busy(int slot);
    return slot_frame.exists(slot) || slot < preamble_slots || slot <= current_slot;
  endfunction

  // Place a trigger so that crossing n is triggered with the given latency.
  function bit schedule_trigger(int n, int latency, int tag = -1);
    int estimate = floor_div(n + latency, 4);
    for (int slot = estimate - 3; slot <= estimate + 3; slot++) begin
      int c = slot_last_crossing(slot);
      int k = n - (c - latency);
      int pattern;
      if (k < 0 || k > 3) continue;
      if (slot <= current_slot || slot < preamble_slots) begin
        trigger_collisions++;
        return 0;
      end
      if (slot_frame.exists(slot)) begin
        if (!slot_is_trigger[slot]) begin
          trigger_collisions++;
          return 0;
        end
        pattern = type_code(slot_frame[slot][15:8]) + 1;
        pattern |= 1 << (3 - k);
        slot_frame[slot] = {type_symbol(pattern - 1), slot_frame[slot][7:0]};
      end else begin
        pattern = 1 << (3 - k);
        if (tag < 0) tag = int'(urand(32));
        slot_frame[slot] = frame_trigger(pattern, tag);
        slot_is_trigger[slot] = 1;
      end
      triggers_scheduled++;
      return 1;
    end
    return 0;
  endfunction

  function bit schedule_frame(int slot, bit [15:0] frame);
    if (slot_busy(slot)) return 0;
    slot_frame[slot] = frame;
    slot_is_trigger[slot] = (type_code(frame[15:8]) >= 0 && type_code(frame[15:8]) < 15);
    return 1;
  endfunction

  function void push(bit [15:0] frame);
    flexible.push_back(frame);
  endfunction

  function void push_write(int addr, int data, bit broadcast = 1, int chip = 0);
    push(frame_typed(TI_WRREG, chip_field(broadcast, chip)));
    push(frame_data(8'(addr)));
    push(frame_data(8'(data >> 8)));
    push(frame_data(8'(data)));
  endfunction

  function void push_read(int addr, bit broadcast = 1, int chip = 0);
    push(frame_typed(TI_RDREG, chip_field(broadcast, chip)));
    push(frame_data(8'(addr)));
  endfunction

  // Register and other queued frames are all sent, scheduled triggers aside.
  function bit commands_sent();
    return flexible.size() == 0 && !current_is_flexible;
  endfunction

  function bit idle();
    return flexible.size() == 0 && slot_frame.num() == 0 && current_is_fill;
  endfunction
endclass

// COMMAND DECODER REFERENCE
typedef enum int {
  DEC_TRIGGER,
  DEC_ECR,
  DEC_BCR,
  DEC_CAL,
  DEC_WRITE,
  DEC_READ
} dec_kind_e;

typedef struct {
  dec_kind_e kind;
  int c;
  int d;
  int pattern;
  int tag;
  int addr;
  int data;
} dec_cmd_t;

class omr_cmd_model;
  int chip_id;
  int lock_syncs;
  int unlock_invalids;
  int bit_index;
  bit [15:0] window;
  bit locked;
  int lock_phase;
  int sync_run[16];
  bit pending_valid;
  bit [15:0] pending_frame;
  int pending_end;
  int invalid_run;
  int reg_state;  // 0 none, 1 write, 2 read
  bit reg_match;
  int reg_bytes;
  bit [7:0] reg_buffer[3];
  int cmd_invalid;
  int cmd_protocol;
  int trig_lost;
  int frames_executed;
  int lock_count;
  int unlock_count;
  dec_cmd_t decided[$];

  function new(int chip);
    chip_id = chip;
    restart();
  endfunction

  function void restart();
    bit_index = 0;
    window = '0;
    locked = 0;
    foreach (sync_run[i]) sync_run[i] = 0;
    pending_valid = 0;
    invalid_run = 0;
    reg_state = 0;
    cmd_invalid = 0;
    cmd_protocol = 0;
    trig_lost = 0;
    lock_count = 0;
    unlock_count = 0;
    lock_syncs = 4;
    unlock_invalids = 8;
    decided.delete();
  endfunction

  function void step(int crossing, bit [3:0] nibble);
    for (int b = 3; b >= 0; b--) push_bit(nibble[b], crossing);
  endfunction

  function void push_bit(bit value, int crossing);
    window = {window[14:0], value};
    if (!locked) begin
      int alignment = bit_index % 16;
      if (bit_index >= 15 && window == FRAME_SYNC) begin
        sync_run[alignment]++;
        if (sync_run[alignment] >= max_int(1, lock_syncs)) begin
          locked = 1;
          lock_phase = alignment;
          pending_valid = 0;
          invalid_run = 0;
          lock_count++;
          foreach (sync_run[i]) sync_run[i] = 0;
          omr_log::debug($sformatf("cmd model: lock at bit %0d crossing %0d", bit_index, crossing));
        end
      end else if (bit_index >= 15) sync_run[alignment] = 0;
    end else begin
      if (pending_valid && bit_index == pending_end + 8) begin
        pending_valid = 0;
        decide(pending_frame, window[7:0], pending_end / 4, crossing);
      end
      if (locked && bit_index % 16 == lock_phase) begin
        pending_frame = window;
        pending_end = bit_index;
        pending_valid = 1;
      end
    end
    bit_index++;
  endfunction

  function bit data_valid(int ti, bit [7:0] data_symbol);
    int di = data_index(data_symbol);
    if (ti == TI_SYNC) return data_symbol == SYM_SYNC_DATA;
    if (ti == TI_IDLE) return data_symbol == SYM_IDLE_DATA;
    return di >= 0 && di < 32;
  endfunction

  function void abandon();
    reg_state = 0;
  endfunction

  function void decide(bit [15:0] frame, bit [7:0] successor, int c, int d);
    int ti = type_code(frame[15:8]);
    int si = type_code(successor);
    bit type_ok = ti >= 0;
    bit frame_ok = type_ok && data_valid(ti, frame[7:0]);
    bit successor_ok = si >= 0;
    if (!frame_ok) begin
      cmd_invalid++;
      if (type_ok && ti < 15) trig_lost++;
      abandon();
      invalid_run++;
    end else if (!successor_ok) begin
      cmd_invalid++;
      if (ti < 15) trig_lost++;
      invalid_run++;
    end else begin
      invalid_run = 0;
      execute(ti, data_index(frame[7:0]), c, d);
    end
    if (invalid_run >= max_int(1, unlock_invalids)) begin
      locked = 0;
      pending_valid = 0;
      invalid_run = 0;
      unlock_count++;
      foreach (sync_run[i]) sync_run[i] = 0;
      omr_log::debug($sformatf("cmd model: unlock in crossing %0d", d));
    end
  endfunction

  function bit chip_selected(int value);
    return value[4] || ((value >> 1) & 7) == chip_id;
  endfunction

  function void emit(dec_kind_e kind, int c, int d, int pattern, int tag, int addr, int data);
    dec_cmd_t command;
    command.kind = kind;
    command.c = c;
    command.d = d;
    command.pattern = pattern;
    command.tag = tag;
    command.addr = addr;
    command.data = data;
    decided.push_back(command);
  endfunction

  function void execute(int ti, int value, int c, int d);
    frames_executed++;
    if (ti < 15) emit(DEC_TRIGGER, c, d, ti + 1, value, 0, 0);
    else if (ti == TI_ECR) emit(DEC_ECR, c, d, 0, 0, 0, 0);
    else if (ti == TI_BCR) emit(DEC_BCR, c, d, 0, 0, 0, 0);
    else if (ti == TI_CAL) begin
      if (chip_selected(value)) emit(DEC_CAL, c, d, 0, 0, 0, 0);
    end else if (ti == TI_WRREG || ti == TI_RDREG) begin
      if (reg_state != 0 && reg_match) cmd_protocol++;
      reg_state = (ti == TI_WRREG) ? 1 : 2;
      reg_match = chip_selected(value);
      reg_bytes = 0;
    end else if (ti >= TI_DATA0) begin
      bit [7:0] byte_value = {3'(ti - TI_DATA0), 5'(value)};
      if (reg_state == 0) cmd_protocol++;
      else begin
        reg_buffer[reg_bytes] = byte_value;
        reg_bytes++;
        if (reg_state == 1 && reg_bytes == 3) begin
          if (reg_match) emit(DEC_WRITE, c, d, 0, 0, reg_buffer[0], {reg_buffer[1], reg_buffer[2]});
          reg_state = 0;
        end else if (reg_state == 2 && reg_bytes == 1) begin
          if (reg_match) emit(DEC_READ, c, d, 0, 0, reg_buffer[0], 0);
          reg_state = 0;
        end
      end
    end
  endfunction
endclass

// LINK RECEIVER
localparam int RX_LOCK_BLOCKS = 24;
localparam int RX_UNLOCK_BAD = 4;

typedef struct {
  bit control;
  bit [63:0] payload;
  int crossing;  // crossing in which the last bit left the chip
  int arrival;   // received bit count at the end of the block
  int slot;      // slot since reset, -1 when the block is not aligned to one
} rx_block_t;

typedef struct {
  int column;
  int core_row;
  int region;
  bit [3:0] hit_map;
  bit [3:0][3:0] tot;
  int first_block;  // data block that holds the first bit of the record
  int last_block;  // data block that holds the last bit of the record
} rx_record_t;

// Column, core row and region of a record as one number, in readout order
function automatic int record_region_key(rx_record_t record);
  return (record.column << 16) | (record.core_row << 8) | record.region;
endfunction

typedef struct {
  int crossing;
  int addr;
  int data;
  int chip;
} rx_readback_t;

typedef struct {
  int crossing;
  bit locked;
  int l1id;
  int bcid;
  int lost;
  int chip;
} rx_status_t;

typedef struct {
  int crossing;
  int slot;
  int reset_slot;
  int count;
  int mode;
} rx_marker_t;

class omr_rx_event;
  int l1id;
  int bcid;
  int trigger_tag;
  int position;
  bit empty;
  bit coalesced;
  bit lost;
  int chip;
  int trailer_l1id;
  int trailer_chip;
  int count;
  bit truncated;
  bit duplicate;
  bit timeout;
  bit stale;
  bit tag_error;
  int header_crossing;
  int trailer_crossing;
  int header_place;  // position of the header in the block FIFO order since reset
  int trailer_place;
  int trailer_taken;  // crossing in which a lane took the trailer from the FIFO
  int header_take;  // latest clock in which a lane took the header
  int trailer_take;  // latest clock in which a lane took the trailer
  int close_floor;  // earliest entry into the block FIFO of the twelfth event block before the trailer
  int header_floor;  // the same before the header
  int data_floor[$];  // per data block, the same for the thirteenth event block before it
  bit partial;  // the last data block is padded
  bit [63:0] data[$];
  int data_take[$];  // latest clock in which a lane took each data block
  rx_record_t records[$];
  bit decode_ok;
  string decode_error;
endclass

function automatic bit [63:0] idle_payload();
  return {BLK_IDLE, 56'h0};
endfunction

class omr_lane_rx;
  int lane;
  int skew;
  bit delay_line[$];
  int pushed_bits;
  int bit_count;
  bit [65:0] window;
  bit locked;
  int lock_phase;
  int good_run[66];
  int bad_run;
  bit [57:0] history;  // scrambled payload bits, bit 0 the latest
  rx_block_t blocks[$];
  int lock_events;
  int bad_headers;

  function new(int index, int skew_bits);
    lane = index;
    skew = skew_bits;
    restart();
  endfunction

  function void restart();
    delay_line.delete();
    repeat (skew) delay_line.push_back(0);
    pushed_bits = 0;
    bit_count = 0;
    window = '0;
    foreach (good_run[i]) good_run[i] = 0;
    bad_run = 0;
    blocks.delete();
    // Slot 0 starts after the zero words of crossing 0 with the scrambler at
    // all ones. Header errors drop this lock and start the search.
    locked = 1;
    lock_phase = (97 + skew) % 66;
    history = '1;
  endfunction

  function void push_word(bit [31:0] word);
    for (int b = 31; b >= 0; b--) begin
      delay_line.push_back(word[b]);
      pushed_bits++;
      process_bit(delay_line.pop_front());
    end
  endfunction

  function void process_bit(bit value);
    int index = bit_count;
    bit_count++;
    window = {window[64:0], value};
    if (index < 65) return;
    if (!locked) begin
      int phase = index % 66;
      if (window[65] ^ window[64]) good_run[phase]++;
      else good_run[phase] = 0;
      if (good_run[phase] >= RX_LOCK_BLOCKS) begin
        locked = 1;
        lock_phase = phase;
        bad_run = 0;
        history = window[57:0];
        lock_events++;
        foreach (good_run[i]) good_run[i] = 0;
      end
    end else if (index % 66 == lock_phase && index >= 97 + skew) begin
      rx_block_t block;
      bit header_ok = window[65] ^ window[64];
      for (int i = 63; i >= 0; i--) begin
        bit scrambled = window[i];
        block.payload[i] = scrambled ^ history[38] ^ history[57];
        history = {history[56:0], scrambled};
      end
      if (!header_ok) begin
        bad_headers++;
        bad_run++;
        if (bad_run >= RX_UNLOCK_BAD) locked = 0;
        return;
      end
      bad_run = 0;
      block.control = window[65];
      block.crossing = (index - skew) / 32;
      // crossing 0 sends zeros, then slot k ends at bit 66k+97
      block.slot = ((index - skew - 97) % 66 == 0) ? (index - skew - 97) / 66 : -1;
      block.arrival = pushed_bits;
      blocks.push_back(block);
    end
  endfunction
endclass

class omr_link_rx;
  omr_lane_rx lanes[LANES];
  int chip_id;
  int lane_mode;
  int slots;
  bit have_marker;
  int marker_count;
  int marker_slot;
  bit in_event;
  omr_rx_event current;
  omr_rx_event events[$];
  rx_readback_t readbacks[$];
  rx_status_t statuses[$];
  rx_marker_t markers[$];
  int data_blocks;
  int control_blocks;
  int idle_blocks;
  int dropped_blocks;
  int order_errors;
  int late_lane_blocks;

  // BLOCK FIFO ORDER
  int fifo_places;  // blocks taken from the block FIFO since reset
  int fifo_taken[$];  // crossing in which each block was taken
  int fifo_take_early[$];  // clocks in which a lane took each block, earliest and latest
  int fifo_take_late[$];
  int fifo_floor[$];  // earliest clock whose ending edge can have written each block
  int fifo_idle_floor;  // the same for the block after the latest one an active lane did not find
  int event_places[$];  // headers, data blocks and trailers, without service blocks

  function new(int chip, int skew_seed);
    chip_id = chip;
    for (int i = 0; i < LANES; i++) lanes[i] = new(i, (skew_seed == 0) ? 0 : int'(urand(25)));
    restart();
  endfunction

  function void restart();
    foreach (lanes[i]) lanes[i].restart();
    lane_mode = int'(LANES_FOUR);
    slots = 0;
    have_marker = 0;
    in_event = 0;
    fifo_places = 0;
    fifo_taken.delete();
    fifo_take_early.delete();
    fifo_take_late.delete();
    fifo_floor.delete();
    fifo_idle_floor = 0;
    event_places.delete();
  endfunction

  // A block enters the FIFO after the clock in which a lane took the block
  // BLOCK_FIFO_DEPTH places ahead of it, at least a clock after the block
  // before it, and no earlier than two clocks before an active lane last
  // found the FIFO empty.
  function void take_fifo_block(rx_block_t block, int lane);
    int floor = fifo_idle_floor;
    int early;
    int late;
    take_clocks(block, lane, early, late);
    if (fifo_places > 0) floor = max_int(floor, fifo_floor[fifo_places-1] + 1);
    if (fifo_places >= BLOCK_FIFO_DEPTH) floor = max_int(floor, fifo_take_early[fifo_places-BLOCK_FIFO_DEPTH] + 1);
    fifo_taken.push_back(taken_crossing(block));
    fifo_take_early.push_back(early);
    fifo_take_late.push_back(late);
    fifo_floor.push_back(floor);
    fifo_places++;
  endfunction

  // Lane j takes its block in phase 1 + j of the crossing of its slot. A
  // block the receiver could not place in a slot may have gone in any phase.
  function void take_clocks(rx_block_t block, int lane, output int early, output int late);
    int crossing = taken_crossing(block);
    if (block.slot >= 0) begin
      early = PHASES * crossing + 1 + lane;
      late  = early;
    end else begin
      early = PHASES * crossing;
      late  = PHASES * crossing + PHASES - 1;
    end
  endfunction

  // The twelfth event block before the latest one, which the close of the
  // event that the latest one ends follows.
  function int close_floor(int blocks = CLOSE_BLOCKS);
    int index = event_places.size() - 1 - blocks;
    if (index < 0) return 0;
    return fifo_floor[event_places[index]];
  endfunction

  // Slot k takes its blocks in crossing floor(66k/32).
  function int taken_crossing(rx_block_t block);
    return (block.slot >= 0) ? 66 * block.slot / 32 : block.crossing - 4;
  endfunction

  function bit all_locked();
    foreach (lanes[i]) if (!lanes[i].locked) return 0;
    return 1;
  endfunction

  function void push_words(int crossing, bit [LANES-1:0][31:0] words);
    foreach (lanes[i]) lanes[i].push_word(words[i]);
    assemble();
  endfunction

  // Blocks of one slot reach the lanes together, so heads that arrived a
  // half block or more before the latest head belong to an earlier slot.
  function void assemble();
    forever begin
      int latest = -1;
      bit dropped = 0;
      rx_block_t slot_blocks[LANES];
      foreach (lanes[i]) begin
        if (lanes[i].blocks.size() == 0) return;
        latest = max_int(latest, lanes[i].blocks[0].arrival);
      end
      foreach (lanes[i]) begin
        if (lanes[i].blocks[0].arrival < latest - 33) begin
          rx_block_t stale_block = lanes[i].blocks.pop_front();
          dropped_blocks++;
          if (stale_block.control == 0 || (stale_block.payload[63:56] != BLK_IDLE && stale_block.payload[63:56] != BLK_MARKER))
            omr_log::error($sformatf("link rx: block %h dropped before lane alignment", stale_block.payload));
          dropped = 1;
        end
      end
      if (dropped) continue;
      foreach (lanes[i]) slot_blocks[i] = lanes[i].blocks.pop_front();
      process_slot(slot_blocks);
    end
  endfunction

  function bit is_type(rx_block_t block, block_type_e kind);
    return block.control && block.payload[63:56] == kind;
  endfunction

  function void process_slot(rx_block_t slot_blocks[LANES]);
    int marker_lanes = 0;
    int active;
    bit idle_seen = 0;
    slots++;
    foreach (slot_blocks[i]) if (is_type(slot_blocks[i], BLK_MARKER)) marker_lanes++;
    if (marker_lanes > 0) begin
      int count = int'(slot_blocks[0].payload[51:36]);
      int mode = int'(slot_blocks[0].payload[53:52]);
      rx_marker_t marker;
      omr_log::check(marker_lanes == LANES, $sformatf("link rx: marker on %0d of %0d lanes", marker_lanes, LANES));
      foreach (slot_blocks[i]) begin
        if (!is_type(slot_blocks[i], BLK_MARKER)) continue;
        omr_log::check(slot_blocks[i].payload[55:54] == 2'(i), $sformatf("link rx: marker on lane %0d names lane %0d", i, slot_blocks[i].payload[55:54]));
        omr_log::check(int'(slot_blocks[i].payload[51:36]) == count && int'(slot_blocks[i].payload[53:52]) == mode,
                       $sformatf("link rx: marker count or mode differs on lane %0d", i));
        omr_log::check(slot_blocks[i].payload[35:0] == '0, $sformatf("link rx: marker with nonzero reserved bits %h", slot_blocks[i].payload));
      end
      if (have_marker)
        omr_log::check(count == ((marker_count + 1) & 16'hFFFF), $sformatf("link rx: marker count %0d after %0d", count, marker_count));
      omr_log::check(mode <= 2, $sformatf("link rx: marker lane mode %0d", mode));
      marker.crossing = slot_blocks[0].crossing;
      marker.slot = slots;
      marker.reset_slot = slot_blocks[0].slot;
      marker.count = count;
      marker.mode = mode;
      markers.push_back(marker);
      have_marker = 1;
      marker_count = count;
      marker_slot = slots;
      lane_mode = mode;
      return;
    end
    active = (lane_mode == 0) ? 1 : (lane_mode == 1) ? 2 : 4;
    foreach (slot_blocks[i]) begin
      if (is_type(slot_blocks[i], BLK_IDLE)) begin
        idle_blocks++;
        omr_log::check(slot_blocks[i].payload == idle_payload(), $sformatf("link rx: idle block %h", slot_blocks[i].payload));
        if (i < active) begin
          int early;
          int late;
          idle_seen = 1;
          take_clocks(slot_blocks[i], i, early, late);
          fifo_idle_floor = max_int(fifo_idle_floor, early - 2);
        end
        continue;
      end
      if (i >= active) begin
        omr_log::error($sformatf("link rx: lane %0d is inactive in mode %0d but sends %h", i, lane_mode, slot_blocks[i].payload));
        continue;
      end
      // Lanes may take their blocks on different clocks of a slot, so a later
      // lane can carry a block that arrived after an earlier lane went idle.
      if (idle_seen) late_lane_blocks++;
      take_fifo_block(slot_blocks[i], i);
      deliver(slot_blocks[i]);
    end
  endfunction

  function void deliver(rx_block_t block);
    bit [63:0] p = block.payload;
    if (!block.control) begin
      data_blocks++;
      event_places.push_back(fifo_places - 1);
      if (in_event) begin
        current.data.push_back(p);
        current.data_take.push_back(fifo_take_late[fifo_places-1]);
        current.data_floor.push_back(close_floor(CLOSE_BLOCKS + 1));
      end else omr_log::error($sformatf("link rx: data block %h outside an event", p));
      return;
    end
    control_blocks++;
    case (p[63:56])
      BLK_HEADER: begin
        if (in_event) omr_log::error($sformatf("link rx: header of L1ID %0d inside event %0d", p[52:37], current.l1id));
        current = new();
        current.chip = int'(p[55:53]);
        current.l1id = int'(p[52:37]);
        current.bcid = int'(p[36:21]);
        current.trigger_tag = int'(p[20:16]);
        current.position = int'(p[15:14]);
        current.empty = p[13];
        current.coalesced = p[12];
        current.lost = p[11];
        current.header_crossing = block.crossing;
        current.header_place = fifo_places - 1;
        current.header_take = fifo_take_late[fifo_places-1];
        event_places.push_back(fifo_places - 1);
        current.header_floor = close_floor();
        omr_log::check(p[10:0] == '0, $sformatf("link rx: header with nonzero reserved bits %h", p));
        in_event = 1;
      end
      BLK_TRAILER: begin
        if (!in_event) begin
          omr_log::error($sformatf("link rx: trailer %h without header", p));
          return;
        end
        current.trailer_chip = int'(p[55:53]);
        current.trailer_l1id = int'(p[52:37]);
        current.count = int'(p[36:21]);
        current.truncated = p[20];
        current.duplicate = p[19];
        current.timeout = p[18];
        current.stale = p[17];
        current.tag_error = p[16];
        current.trailer_crossing = block.crossing;
        event_places.push_back(fifo_places - 1);
        current.trailer_place = fifo_places - 1;
        current.trailer_taken = fifo_taken[fifo_places-1];
        current.trailer_take = fifo_take_late[fifo_places-1];
        current.close_floor = close_floor();
        omr_log::check(p[15:0] == '0, $sformatf("link rx: trailer with nonzero reserved bits %h", p));
        decode_records(current);
        events.push_back(current);
        in_event = 0;
      end
      BLK_READBACK: begin
        rx_readback_t readback;
        readback.crossing = block.crossing;
        readback.chip = int'(p[55:53]);
        readback.addr = int'(p[52:45]);
        readback.data = int'(p[44:29]);
        omr_log::check(p[28:0] == '0, $sformatf("link rx: readback with nonzero reserved bits %h", p));
        readbacks.push_back(readback);
      end
      BLK_STATUS: begin
        rx_status_t status;
        status.crossing = block.crossing;
        status.chip = int'(p[55:53]);
        status.locked = p[52];
        status.l1id = int'(p[51:36]);
        status.bcid = int'(p[35:20]);
        status.lost = int'(p[19:4]);
        omr_log::check(p[3:0] == '0, $sformatf("link rx: status with nonzero reserved bits %h", p));
        statuses.push_back(status);
      end
      BLK_IDLE: ;
      default: omr_log::error($sformatf("link rx: control block of unknown type %h", p));
    endcase
  endfunction

  // RECORD DECODING
  static function int take(omr_rx_event event_in, ref int position, input int width);
    int value = 0;
    for (int i = 0; i < width; i++) begin
      int word = position / 64;
      value = (value << 1) | ((word < event_in.data.size()) ? int'(event_in.data[word][63-position%64]) : 0);
      position++;
    end
    return value;
  endfunction

  static function void decode_records(omr_rx_event event_in);
    int position = 0;
    int total = 64 * event_in.data.size();
    int column = 0;
    int core_row = 0;
    int region = 0;
    event_in.decode_ok = 1;
    event_in.records.delete();
    for (int i = 0; i < event_in.count; i++) begin
      rx_record_t record;
      int start = position;
      if (position >= total) begin
        event_in.decode_ok = 0;
        event_in.decode_error = $sformatf("record %0d of %0d starts past the data blocks", i, event_in.count);
        return;
      end
      if (take(event_in, position, 1) == 0) begin
        if (i == 0) begin
          event_in.decode_ok = 0;
          event_in.decode_error = "first record is coded as same core";
        end
        region = (region + take(event_in, position, 4)) % 16;
      end else if (take(event_in, position, 1) == 0) begin
        if (i == 0) begin
          event_in.decode_ok = 0;
          event_in.decode_error = "first record is coded as same column";
        end
        core_row = (core_row + take(event_in, position, 6)) % 64;
        region = take(event_in, position, 4);
      end else begin
        column = (column + take(event_in, position, 6)) % 64;
        core_row = take(event_in, position, 6);
        region = take(event_in, position, 4);
      end
      record.column = column;
      record.core_row = core_row;
      record.region = region;
      record.first_block = start / 64;
      record.hit_map = 4'(take(event_in, position, 4));
      record.tot = '0;
      for (int p = 0; p < 4; p++) if (record.hit_map[p]) record.tot[p] = 4'(take(event_in, position, 4));
      record.last_block = (position - 1) / 64;
      event_in.records.push_back(record);
    end
    event_in.partial = (position % 64) != 0;
    if (position > total) begin
      event_in.decode_ok = 0;
      event_in.decode_error = $sformatf("records need %0d bits, data blocks hold %0d", position, total);
    end else if (total - position >= 64) begin
      event_in.decode_ok = 0;
      event_in.decode_error = $sformatf("%0d bits left after %0d records", total - position, event_in.count);
    end else begin
      int rest = position;
      if (total - position > 0 && take(event_in, rest, total - position) != 0) begin
        event_in.decode_ok = 0;
        event_in.decode_error = "padding is not zero";
      end
    end
  endfunction
endclass

// REFERENCE TRANSMITTER
class omr_ref_tx;
  bit [64:0] fifo[$];  // control flag and payload
  int lane_mode;
  int next_mode;
  int marker_period;
  int slot;
  int marker_count;
  bit started;
  bit [57:0] scrambler[LANES];
  bit lane_bits[LANES][$];

  function new();
    lane_mode = int'(LANES_FOUR);
    next_mode = -1;
    marker_period = 16;
    slot = 0;
    marker_count = 0;
    foreach (scrambler[i]) scrambler[i] = '1;
  endfunction

  function void push_block(bit control, bit [63:0] payload);
    fifo.push_back({control, payload});
  endfunction

  static function void put_bits(ref bit bits[$], input int value, input int width);
    for (int i = width - 1; i >= 0; i--) bits.push_back(value[i]);
  endfunction

  function void push_event(omr_rx_event event_in);
    bit bits[$];
    int column = 0;
    int core_row = 0;
    int region = 0;
    push_block(1, {BLK_HEADER, 3'(chip_of(event_in)), 16'(event_in.l1id), 16'(event_in.bcid), 5'(event_in.trigger_tag),
                   2'(event_in.position), event_in.empty, event_in.coalesced, event_in.lost, 11'h0});
    foreach (event_in.records[i]) begin
      rx_record_t record = event_in.records[i];
      if (i > 0 && record.column == column && record.core_row == core_row) begin
        bits.push_back(0);
        put_bits(bits, record.region - region, 4);
      end else if (i > 0 && record.column == column) begin
        bits.push_back(1);
        bits.push_back(0);
        put_bits(bits, record.core_row - core_row, 6);
        put_bits(bits, record.region, 4);
      end else begin
        bits.push_back(1);
        bits.push_back(1);
        put_bits(bits, record.column - column, 6);
        put_bits(bits, record.core_row, 6);
        put_bits(bits, record.region, 4);
      end
      column = record.column;
      core_row = record.core_row;
      region = record.region;
      put_bits(bits, record.hit_map, 4);
      for (int p = 0; p < 4; p++) if (record.hit_map[p]) put_bits(bits, record.tot[p], 4);
    end
    while (bits.size() % 64 != 0) bits.push_back(0);
    for (int w = 0; w < bits.size() / 64; w++) begin
      bit [63:0] payload;
      for (int i = 0; i < 64; i++) payload[63-i] = bits[64*w+i];
      push_block(0, payload);
    end
    push_block(1, {BLK_TRAILER, 3'(chip_of(event_in)), 16'(event_in.l1id), 16'(event_in.records.size()), event_in.truncated,
                   event_in.duplicate, event_in.timeout, event_in.stale, event_in.tag_error, 16'h0});
  endfunction

  function int chip_of(omr_rx_event event_in);
    return event_in.chip;
  endfunction

  function void send_block(int lane, bit control, bit [63:0] payload);
    lane_bits[lane].push_back(control);
    lane_bits[lane].push_back(!control);
    for (int i = 63; i >= 0; i--) begin
      bit scrambled = payload[i] ^ scrambler[lane][38] ^ scrambler[lane][57];
      scrambler[lane] = {scrambler[lane][56:0], scrambled};
      lane_bits[lane].push_back(scrambled);
    end
  endfunction

  function void next_slot();
    int active = (lane_mode == 0) ? 1 : (lane_mode == 1) ? 2 : 4;
    slot++;
    if ((slot - 1) % marker_period == 0) begin
      if (next_mode >= 0) lane_mode = next_mode;
      next_mode = -1;
      for (int i = 0; i < LANES; i++)
        send_block(i, 1, {BLK_MARKER, 2'(i), 2'(lane_mode), 16'(marker_count), 36'h0});
      marker_count++;
      return;
    end
    for (int i = 0; i < LANES; i++) begin
      if (i < active && fifo.size() > 0) begin
        bit [64:0] entry = fifo.pop_front();
        send_block(i, entry[64], entry[63:0]);
      end else send_block(i, 1, idle_payload());
    end
  endfunction

  function bit [LANES-1:0][31:0] next_words();
    bit [LANES-1:0][31:0] words;
    if (!started) begin
      started = 1;
      return '0;
    end
    if (lane_bits[0].size() < 32) next_slot();
    for (int i = 0; i < LANES; i++)
      for (int b = 31; b >= 0; b--) words[i][b] = lane_bits[i].pop_front();
    return words;
  endfunction
endclass

// Link receiver model: block lock, descrambler, marker deskew and lane merge.
package lane_rx_pkg;
  import omr_pkg::*;
  import fmt_tb_pkg::*;

  localparam int unsigned FRAME_W = 66;
  localparam int unsigned LOCK_HEADERS = 32;
  localparam int unsigned MIN_MARKER_PERIOD = 16;

  function automatic int unsigned lanes_of(logic [1:0] mode);
    case (mode)
      LANES_ONE: return 1;
      LANES_TWO: return 2;
      LANES_FOUR: return 4;
      default: return 0;
    endcase
  endfunction

  // ONE LANE
  class lane_rx extends tb_check;
    bit from_reset;  // seen since reset, so the all-ones scrambler state applies
    bit stream[$];
    bit locked;
    bit first_taken;
    logic [57:0] history;
    block_t blocks[$];
    int unsigned bits_seen;
    int unsigned lock_bit;

    function new(string name, bit from_reset);
      super.new(name);
      this.from_reset = from_reset;
      history = '1;
    endfunction

    function void put_bit(bit value);
      stream.push_back(value);
      bits_seen++;
      if (!locked) search();
      while (locked && stream.size() >= FRAME_W) take_block();
    endfunction

    function bit header_ok(int position);
      return stream[position] != stream[position+1];
    endfunction

    // Slide one bit at a time until LOCK_HEADERS sync headers in a row are valid.
    function void search();
      while (!locked && stream.size() >= FRAME_W * LOCK_HEADERS) begin
        bit good = 1;
        for (int index = 0; index < LOCK_HEADERS && good; index++) begin
          good = header_ok(index * FRAME_W);
        end
        if (good) begin
          locked   = 1;
          lock_bit = bits_seen - stream.size();
        end else begin
          void'(stream.pop_front());
        end
      end
    endfunction

    function void take_block();
      block_t block;
      bit sync_high = stream.pop_front();
      bit sync_low = stream.pop_front();
      check(sync_high != sync_low, $sformatf("sync header %b%b after lock", sync_high, sync_low));
      block.control = sync_high;
      for (int position = BLOCK_W - 1; position >= 0; position--) begin
        bit scrambled = stream.pop_front();
        block.payload[position] = scrambled ^ history[38] ^ history[57];
        history = {history[56:0], scrambled};
      end
      // A lane picked up late needs 58 bits to fill its descrambler.
      if (first_taken || from_reset) blocks.push_back(block);
      first_taken = 1;
    endfunction
  endclass

  // ALL LANES
  class link_rx extends tb_check;
    lane_rx lanes[LANES];
    int unsigned marker_period;
    block_t merged[$];
    int unsigned slot_of_merged[$];  // link slot of each merged block
    int unsigned anchor_slot;
    int unsigned slots;
    int unsigned markers;
    int unsigned slot_active[$];  // per aligned slot: active lanes
    int unsigned slot_idle[$];  // per aligned slot: idle blocks on active lanes
    bit slot_marker[$];
    logic [1:0] modes_seen[$];

    function new(int unsigned marker_period);
      super.new("link");
      this.marker_period = (marker_period < MIN_MARKER_PERIOD) ? MIN_MARKER_PERIOD : marker_period;
    endfunction

    function bit is_marker(block_t block);
      return block.control && block.payload[63:56] == BLK_MARKER;
    endfunction

    function bit is_idle(block_t block);
      return block.control && block.payload[63:56] == BLK_IDLE;
    endfunction

    function void merge();
      int lane_of_fiber[LANES];
      int fiber_of_lane[LANES];
      int base[LANES];
      int anchor_count;
      int length;
      int active;
      int last_marker_slot;
      logic [15:0] last_count;

      // LANE NUMBERS
      foreach (fiber_of_lane[lane]) fiber_of_lane[lane] = -1;
      foreach (lanes[fiber]) begin
        lane_of_fiber[fiber] = -1;
        check(lanes[fiber].locked, $sformatf("fiber %0d never locked", fiber));
        foreach (lanes[fiber].blocks[index]) begin
          block_t block = lanes[fiber].blocks[index];
          if (is_marker(block)) begin
            if (lane_of_fiber[fiber] < 0) lane_of_fiber[fiber] = int'(block.payload[55:54]);
            check(int'(block.payload[55:54]) == lane_of_fiber[fiber], $sformatf(
                  "fiber %0d marker with lane %0d, earlier %0d",
                  fiber,
                  block.payload[55:54],
                  lane_of_fiber[fiber]
                  ));
          end
        end
        check(lane_of_fiber[fiber] >= 0, $sformatf("fiber %0d carries no marker", fiber));
        if (lane_of_fiber[fiber] >= 0) begin
          check(fiber_of_lane[lane_of_fiber[fiber]] < 0, $sformatf(
                "lane %0d on two wires", lane_of_fiber[fiber]));
          fiber_of_lane[lane_of_fiber[fiber]] = fiber;
        end
      end
      if (errors != 0) return;

      // DESKEW ON THE FIRST MARKER SEEN ON EVERY LANE
      anchor_count = -1;
      foreach (lanes[0].blocks[index]) begin
        block_t block = lanes[0].blocks[index];
        if (is_marker(block) && anchor_count < 0) begin
          bit everywhere = 1;
          for (int fiber = 1; fiber < LANES; fiber++) begin
            bit found = 0;
            foreach (lanes[fiber].blocks[other]) begin
              if (is_marker(
                      lanes[fiber].blocks[other]
                  ) && lanes[fiber].blocks[other].payload[51:36] == block.payload[51:36])
                found = 1;
            end
            everywhere &= found;
          end
          if (everywhere) anchor_count = int'(block.payload[51:36]);
        end
      end
      check(anchor_count >= 0, "no marker common to all lanes");
      if (anchor_count < 0) return;
      length = -1;
      foreach (lanes[fiber]) begin
        foreach (lanes[fiber].blocks[index]) begin
          if (is_marker(
                  lanes[fiber].blocks[index]
              ) && int'(lanes[fiber].blocks[index].payload[51:36]) == anchor_count)
            base[fiber] = index;
        end
        if (length < 0 || lanes[fiber].blocks.size() - base[fiber] < length)
          length = lanes[fiber].blocks.size() - base[fiber];
      end
      anchor_slot = anchor_count * marker_period;

      // SLOTS IN LANE ORDER
      active = 0;
      last_marker_slot = -1;
      for (int slot = 0; slot < length; slot++) begin
        block_t row[LANES];
        int marker_lanes = 0;
        int idle = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          row[lane] = lanes[fiber_of_lane[lane]].blocks[base[fiber_of_lane[lane]]+slot];
          if (is_marker(row[lane])) marker_lanes++;
        end
        if (marker_lanes != 0) begin
          check(marker_lanes == LANES, $sformatf(
                "slot %0d has markers on %0d lanes", slot, marker_lanes));
          for (int lane = 0; lane < LANES; lane++) begin
            check(
                row[lane].payload[51:36] == row[0].payload[51:36] &&
                  row[lane].payload[53:52] == row[0].payload[53:52] &&
                  row[lane].payload[35:0] == 0,
                $sformatf("slot %0d markers disagree", slot));
          end
          if (last_marker_slot >= 0) begin
            check(slot - last_marker_slot == marker_period, $sformatf(
                  "markers %0d slots apart, period %0d", slot - last_marker_slot, marker_period));
            check(row[0].payload[51:36] == last_count + 16'd1, "marker count step");
          end
          last_marker_slot = slot;
          last_count = row[0].payload[51:36];
          active = lanes_of(row[0].payload[53:52]);
          check(active != 0, "marker with an unknown lane mode");
          if (modes_seen.size() == 0 || modes_seen[$] != row[0].payload[53:52])
            modes_seen.push_back(row[0].payload[53:52]);
          markers++;
        end else begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (is_idle(row[lane])) begin
              check(row[lane].payload[55:0] == 0, "idle block with bits set");
              if (lane < active) idle++;
            end else begin
              check(lane < active, $sformatf(
                    "slot %0d: data on lane %0d with %0d lanes active", slot, lane, active));
              merged.push_back(row[lane]);
              slot_of_merged.push_back(anchor_slot + slot);
            end
          end
        end
        slot_marker.push_back(marker_lanes != 0);
        slot_active.push_back(active);
        slot_idle.push_back(idle);
      end
      slots = length;
    endfunction
  endclass

endpackage

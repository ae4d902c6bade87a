module tb_tbmodels;
  import omr_pkg::*;
  import omr_symbols_pkg::*;
  import omr_tb_pkg::*;

  // SYMBOL TABLE
  function automatic bit [7:0] rotate(bit [7:0] word);
    return {word[6:0], word[7]};
  endfunction

  task automatic check_symbols();
    bit [7:0] type_class[$];
    bit [7:0] data_class[$];
    bit [255:0] type_seen;
    bit [7:0] sorted_type[$];
    bit [7:0] sorted_data[$];
    bit [15:0] frames[3];
    for (int word = 0; word < 256; word++) begin
      bit [7:0] smallest = 8'(word);
      bit [7:0] walk = 8'(word);
      int distance = 0;
      int steps = 0;
      if (ones_count8(8'(word)) != 4) continue;
      do begin
        walk = rotate(walk);
        steps++;
        if (walk < smallest) begin
          smallest = walk;
          distance = steps;
        end
      end while (walk != 8'(word));
      // rotations from the smallest member to this word
      distance = (steps - distance) % steps;
      if (distance % 2 == 0) type_class.push_back(8'(word));
      else data_class.push_back(8'(word));
    end
    omr_log::check(type_class.size() == 35 && data_class.size() == 35, $sformatf("symbols: classes of %0d and %0d", type_class.size(), data_class.size()));
    // the type table lists the class in table order, so compare it as a set
    type_seen = '0;
    for (int i = 0; i < 35; i++) type_seen[type_class[i]] = 1'b1;
    for (int i = 0; i < 35; i++) begin
      omr_log::check(type_seen[TYPE_SYMBOL[i]], $sformatf("symbols: type entry %0d is %h, not in the type class or repeated", i, TYPE_SYMBOL[i]));
      type_seen[TYPE_SYMBOL[i]] = 1'b0;
      omr_log::check(DATA_SYMBOL[i] == data_class[i], $sformatf("symbols: data entry %0d is %h, expected %h", i, DATA_SYMBOL[i], data_class[i]));
      omr_log::check(ones_count8(TYPE_SYMBOL[i]) == 4 && data_index(rotate(TYPE_SYMBOL[i])) >= 0, $sformatf("symbols: type entry %0d rotates into the type class", i));
    end
    omr_log::check(SYM_SYNC == 8'h0F && TYPE_SYMBOL[0] == 8'h5C && SYM_IDLE == 8'h6C && SYM_ECR == 8'h71 && SYM_BCR == 8'h72 && SYM_CAL == 8'h74 && SYM_WRREG == 8'h9C && SYM_RDREG == 8'hAC,
                   "symbols: command type symbols differ from the table");
    omr_log::check(SYM_DATA_0 == 8'hB1 && SYM_DATA_3 == 8'hC3 && SYM_DATA_7 == 8'hCA && SYM_SYNC_DATA == 8'hE2 && SYM_IDLE_DATA == 8'hE4, "symbols: data type symbols differ");
    omr_log::check(DATA_SYMBOL[DI_SYNC_DATA] == SYM_SYNC_DATA && DATA_SYMBOL[DI_IDLE_DATA] == SYM_IDLE_DATA, "symbols: sync and idle data entries");
    // no false sync at another alignment inside idle and sync traffic
    frames[0] = FRAME_SYNC;
    frames[1] = FRAME_IDLE;
    frames[2] = frame_trigger(15, 31);
    for (int a = 0; a < 3; a++)
      for (int b = 0; b < 3; b++) begin
        bit [31:0] pair = {frames[a], frames[b]};
        for (int shift = 1; shift < 16; shift++)
          omr_log::check(pair[31-shift-:16] != FRAME_SYNC, $sformatf("symbols: sync found at offset %0d of frames %h %h", shift, frames[a], frames[b]));
      end
  endtask

  // COMMAND SOURCE INTO THE DECODER MODEL
  task automatic check_commands();
    omr_cmd_source source = new();
    omr_cmd_model decoder = new(3);
    int wanted[int];
    int decided_triggers[int];
    int writes[$];
    int latency = 40;
    int lost_before;
    int relock_crossing;
    int slip_slot;
    int slip_crossing;
    int after_slip[int];
    source.restart(5);
    for (int x = 0; x < 3000; x++) begin
      bit [3:0] nibble;
      if (x >= 50 && x < 2000 && urand(5) == 0) begin
        int n = x + 10;
        if (source.schedule_trigger(n, latency)) wanted[n] = 1;
      end
      if (x == 100 || x == 900) begin
        source.push_write(8'h16, 16'hA5C3, 0, 3);
        source.push_read(8'h2D, 1, 0);
        source.push(frame_typed(TI_ECR, 7));
        source.push(frame_typed(TI_CAL, chip_field(0, 3)));
        source.push_write(8'h01, 16'h1234, 0, 6);
        writes.push_back(16'hA5C3);
      end
      nibble = source.next_nibble();
      decoder.step(x, nibble);
      foreach (decoder.decided[i]) begin
        dec_cmd_t command = decoder.decided[i];
        omr_log::check(command.d == command.c + 2, "commands: decision is not two crossings after the frame");
        if (command.kind == DEC_TRIGGER) begin
          for (int k = 0; k < 4; k++) if (command.pattern[3-k]) decided_triggers[command.c-latency+k] = 1;
        end
        if (command.kind == DEC_WRITE) begin
          omr_log::check(writes.size() > 0 && command.addr == 8'h16 && command.data == writes[0], $sformatf("commands: write %h %h", command.addr, command.data));
          if (writes.size() > 0) void'(writes.pop_front());
        end
        if (command.kind == DEC_READ) omr_log::check(command.addr == 8'h2D, "commands: read address");
      end
      decoder.decided.delete();
    end
    omr_log::check(decoder.lock_count == 1 && decoder.unlock_count == 0 && decoder.cmd_invalid == 0 && decoder.cmd_protocol == 0,
                   $sformatf("commands: lock %0d unlock %0d invalid %0d protocol %0d", decoder.lock_count, decoder.unlock_count, decoder.cmd_invalid, decoder.cmd_protocol));
    omr_log::check(wanted.num() > 100 && wanted.num() == decided_triggers.num(), $sformatf("commands: %0d triggers wanted, %0d decided", wanted.num(), decided_triggers.num()));
    foreach (wanted[n]) omr_log::check(decided_triggers.exists(n), $sformatf("commands: crossing %0d not triggered", n));
    omr_log::check(writes.size() == 0, "commands: write to the chip lost");

    // One bit slip inside a trigger data symbol, in both directions.
    for (int direction = -1; direction <= 1; direction += 2) begin
      source.restart(5);
      decoder.restart();
      wanted.delete();
      decided_triggers.delete();
      lost_before = 0;
      slip_slot = -1;
      relock_crossing = -1;
      for (int x = 0; x < 1500; x++) begin
        bit [3:0] nibble;
        if (x == 100) begin
          void'(source.schedule_trigger(x + 20, latency, 9));
          foreach (source.slot_frame[s]) slip_slot = s;
          source.slip(16 * slip_slot + 11, direction);
          slip_crossing = source.slot_last_crossing(slip_slot);
        end
        if (slip_slot >= 0 && x == slip_crossing + 50) repeat (8) source.push(FRAME_SYNC);
        if (x == 400) begin
          for (int n = 420; n < 440; n += 3) if (source.schedule_trigger(n, latency)) wanted[n] = 1;
        end
        nibble = source.next_nibble();
        decoder.step(x, nibble);
        if (decoder.locked && decoder.lock_count == 2 && relock_crossing < 0) relock_crossing = x;
        foreach (decoder.decided[i])
          if (decoder.decided[i].kind == DEC_TRIGGER)
            for (int k = 0; k < 4; k++) if (decoder.decided[i].pattern[3-k]) decided_triggers[decoder.decided[i].c-latency+k] = 1;
        decoder.decided.delete();
      end
      omr_log::check(decoder.trig_lost == 1, $sformatf("slip %0d: %0d triggers lost", direction, decoder.trig_lost));
      omr_log::check(decoder.unlock_count == 1 && decoder.lock_count == 2, $sformatf("slip %0d: lock %0d unlock %0d", direction, decoder.lock_count, decoder.unlock_count));
      omr_log::check(!decided_triggers.exists(120), $sformatf("slip %0d: slipped trigger executed", direction));
      omr_log::check(relock_crossing > slip_crossing && relock_crossing < slip_crossing + 130, $sformatf("slip %0d: relock in crossing %0d", direction, relock_crossing));
      foreach (wanted[n]) omr_log::check(decided_triggers.exists(n), $sformatf("slip %0d: crossing %0d not triggered after relock", direction, n));
      omr_log::check(wanted.num() > 3, "slip: no triggers after relock");
    end
  endtask

  // REFERENCE TRANSMITTER INTO THE RECEIVER
  function automatic omr_rx_event random_event(int l1id);
    omr_rx_event item = new();
    int records = (urand(4) == 0) ? 0 : urand_between(1, 40);
    int key = -1;
    item.chip = 5;
    item.l1id = l1id;
    item.bcid = int'(urand(65536));
    item.trigger_tag = int'(urand(32));
    item.position = int'(urand(4));
    item.empty = (records == 0) && urand(2) == 0;
    item.lost = urand(3) == 0;
    for (int i = 0; i < records; i++) begin
      rx_record_t record;
      key = key + 1 + ((urand(3) == 0) ? int'(urand(3000)) : int'(urand(4)));
      if (key >= 56 * 64 * 16) break;
      record.column = key / (64 * 16);
      record.core_row = (key / 16) % 64;
      record.region = key % 16;
      record.hit_map = 4'(urand_between(1, 15));
      record.tot = '0;
      for (int p = 0; p < 4; p++) if (record.hit_map[p]) record.tot[p] = 4'(urand_between(1, 15));
      item.records.push_back(record);
    end
    item.count = item.records.size();
    return item;
  endfunction

  task automatic check_link();
    omr_ref_tx tx = new();
    omr_link_rx rx = new(5, 1);
    omr_rx_event sent[$];
    int readbacks_sent = 0;
    int l1id = 0;
    int crossing = 0;
    for (int phase = 0; phase < 4; phase++) begin
      if (phase == 1) tx.next_mode = 1;
      if (phase == 2) tx.next_mode = 0;
      if (phase == 3) tx.next_mode = 2;
      for (int x = 0; x < 1500; x++) begin
        if (x > 100 && x < 1300 && urand(8) == 0) begin
          omr_rx_event item = random_event(l1id++);
          tx.push_event(item);
          sent.push_back(item);
        end
        if (x > 100 && urand(50) == 0) begin
          tx.push_block(1, {BLK_READBACK, 3'd5, 8'(readbacks_sent), 16'(readbacks_sent * 77), 29'h0});
          readbacks_sent++;
        end
        rx.push_words(crossing++, tx.next_words());
        while (rx.events.size() > 0) begin
          omr_rx_event got = rx.events.pop_front();
          omr_rx_event want = sent.pop_front();
          bit same = got.decode_ok && got.l1id == want.l1id && got.bcid == want.bcid && got.trigger_tag == want.trigger_tag &&
                     got.position == want.position && got.empty == want.empty && got.lost == want.lost && got.count == want.count && got.records.size() == want.records.size();
          // first_block and last_block are the receiver's own bookkeeping, not decoded data
          if (same) foreach (want.records[i]) begin
            rx_record_t decoded = got.records[i];
            decoded.first_block = want.records[i].first_block;
            decoded.last_block = want.records[i].last_block;
            if (decoded != want.records[i]) same = 0;
          end
          omr_log::check(same, $sformatf("link: event %0d differs (%s)", want.l1id, got.decode_error));
        end
        while (rx.readbacks.size() > 0) begin
          rx_readback_t readback = rx.readbacks.pop_front();
          omr_log::check(readback.data == ((readback.addr * 77) & 16'hFFFF), "link: readback data");
          readbacks_sent--;
        end
        rx.markers.delete();
      end
      omr_log::check(rx.lane_mode == tx.lane_mode, $sformatf("link: receiver in mode %0d, transmitter in %0d", rx.lane_mode, tx.lane_mode));
    end
    omr_log::check(sent.size() == 0 && l1id > 300, $sformatf("link: %0d of %0d events not received", sent.size(), l1id));
    omr_log::check(readbacks_sent == 0, "link: readback lost");
    omr_log::check(rx.order_errors == 0 && rx.dropped_blocks < 8, $sformatf("link: %0d order errors, %0d blocks dropped", rx.order_errors, rx.dropped_blocks));
  endtask

  // SENSOR
  task automatic check_sensor();
    omr_sensor sensor = new(64, 64);
    pixel_change_t changes[$];
    int edges = 0;
    int crossings = 4000;
    real rate;
    real size;
    sensor.density = 0.005;
    sensor.random_on = 1;
    for (int x = 0; x < crossings; x++) begin
      sensor.step(x, changes);
      foreach (changes[i]) if (changes[i].level) edges++;
    end
    rate = real'(edges) / (64.0 * 64.0 * crossings);
    size = real'(sensor.cluster_pixels + sensor.dropped) / real'(sensor.clusters);
    omr_log::check(rate > 0.0040 && rate < 0.0058, $sformatf("sensor: %f hits per pixel and crossing", rate));
    omr_log::check(size > 3.5 && size < 4.3, $sformatf("sensor: clusters of %f pixels", size));
  endtask

  // REGION MODEL
  function automatic omr_exp_event trigger_for(omr_model model, int n);
    model.trigger(n + model.latency_now(), n + model.latency_now() + 2, 8, 1);
    return model.expected.pop_back();
  endfunction

  task automatic check_region_model();
    omr_model model = new(8, 8, 4, 8, 500, 5);
    exp_hit_t hits[int];
    omr_exp_event item;
    int low;
    int high;
    model.write(REG_LATENCY, 100, -500);
    // large hit at 100, small at 101 and a long one at 101
    model.begin_crossing(100);
    model.pixel_change(100, 0, 0, 1);
    model.begin_crossing(101);
    model.pixel_change(101, 0, 1, 1);
    model.pixel_change(101, 1, 1, 1);
    model.begin_crossing(103);
    model.pixel_change(103, 0, 1, 0);
    model.begin_crossing(106);
    model.pixel_change(106, 0, 0, 0);
    model.pixel_change(106, 1, 1, 0);
    // five entries in region 5 of a four-entry buffer
    for (int i = 0; i < 5; i++) begin
      model.begin_crossing(200 + 3 * i);
      model.pixel_change(200 + 3 * i, 2, 2 + (i % 2), 1);
      model.pixel_change(201 + 3 * i, 2, 2 + (i % 2), 0);
    end
    model.begin_crossing(400);
    item = trigger_for(model, 100);
    model.collect(item, hits);
    omr_log::check(hits.num() == 2 && hits.exists(0) && hits.exists(1) && hits[1].must && hits[1].hit.code(400) == 2 && hits[0].hit.code(400) == 6,
                   $sformatf("model: time walk association gives %0d hits", hits.num()));
    item = trigger_for(model, 101);
    model.collect(item, hits);
    omr_log::check(hits.num() == 1 && hits.exists(64 + 1) && hits[65].hit.code(400) == 5, $sformatf("model: hit above the threshold moved (%0d hits)", hits.num()));
    item = trigger_for(model, 212);
    model.collect(item, hits);
    omr_log::check(hits.num() == 0 && model.lost_certain == 1, $sformatf("model: full buffer, %0d hits kept, %0d lost", hits.num(), model.lost_certain));
    item = trigger_for(model, 209);
    model.collect(item, hits);
    omr_log::check(hits.num() == 1 && hits[2*64+3].must, "model: last entry before the full buffer");
    model.loss_bounds(300, low, high);
    omr_log::check(low == 1 && high == 1, $sformatf("model: loss bounds %0d to %0d", low, high));
    // an expired entry makes room again
    model.begin_crossing(800);
    model.pixel_change(800, 2, 2, 1);
    model.pixel_change(801, 2, 2, 0);
    // The model steps expiry with time, so it judges the entry once its issue has passed.
    model.begin_crossing(1000);
    item = trigger_for(model, 800);
    model.collect(item, hits);
    omr_log::check(hits.num() == 1 && hits[2*64+2].must, "model: entry after expiry");
  endtask

  // LOST-HIT FLAG PREDICTION
  // Four entries of a four-entry region are held from crossings 200 to 206,
  // and the edge of crossing 207 finds no free entry.
  function automatic omr_model lost_fill_model(int frontend);
    omr_model model = new(8, 8, 4, 8, 500, 5);
    int pixel_row[5] = '{2, 2, 3, 3, 2};
    int pixel_col[5] = '{2, 3, 2, 3, 2};
    int start[5] = '{200, 202, 204, 206, 207};
    model.write(REG_LATENCY, 100, -500);
    model.write(REG_FRONTEND, frontend, -400);
    for (int i = 0; i < 5; i++) begin
      model.begin_crossing(start[i]);
      model.pixel_change(start[i], pixel_row[i], pixel_col[i], 1);
      model.pixel_change(start[i] + 3, pixel_row[i], pixel_col[i], 0);
    end
    model.begin_crossing(400);
    return model;
  endfunction

  function automatic omr_exp_event lost_trigger(omr_model model, int c, int d);
    model.trigger(c, d, 8, 1);
    return model.expected.pop_back();
  endfunction

  function automatic void lost_expect(omr_lost_flag lost, omr_exp_event item, lost_pred_e expected, string what);
    lost_pred_e pred = lost.predict(item);
    omr_log::check(pred == expected, $sformatf("lost flag: %s, crossing %0d issued in %0d, predicted %s, expected %s", what, item.n,
                                               item.issue_lb / PHASES, pred.name(), expected.name()));
  endfunction

  task automatic check_lost_model();
    omr_model model = lost_fill_model(16'h005F);
    omr_lost_flag lost = new(model);
    omr_exp_event item;
    // association on: event n also reads bit n+1
    lost_expect(lost, trigger_for(model, 205), LOST_FORBIDDEN, "two crossings before the loss");
    item = trigger_for(model, 206);
    lost_expect(lost, item, LOST_REQUIRED, "crossing before the loss, association on");
    lost_expect(lost, trigger_for(model, 207), LOST_REQUIRED, "crossing of the loss");
    lost_expect(lost, trigger_for(model, 208), LOST_FORBIDDEN, "crossing after the loss");
    // tw_enable cleared between phase 2 of 305 and the end of 308
    model.write(REG_FRONTEND, 16'h004F, 307);
    lost_expect(lost, item, LOST_OPEN_CONFIG, "association switched off around the issue slot");

    model = lost_fill_model(16'h004F);
    lost = new(model);
    lost_expect(lost, trigger_for(model, 206), LOST_FORBIDDEN, "crossing before the loss, association off");
    lost_expect(lost, trigger_for(model, 207), LOST_REQUIRED, "crossing of the loss, association off");

    // latency writes: 100 to 200 decided in 600 sets the ring in 601 to 605
    model.write(REG_LATENCY, 200, 600);
    lost_expect(lost, lost_trigger(model, 790, 792), LOST_REQUIRED, "crossing 590 after the raise");
    lost_expect(lost, lost_trigger(model, 797, 799), LOST_REQUIRED, "crossing 597 after the raise");
    lost_expect(lost, lost_trigger(model, 798, 800), LOST_OPEN_CONFIG, "crossing 598 after the raise");
    lost_expect(lost, lost_trigger(model, 801, 803), LOST_OPEN_CONFIG, "crossing 601 after the raise");
    lost_expect(lost, lost_trigger(model, 802, 804), LOST_FORBIDDEN, "crossing 602 after the raise");
    // 200 to 16 decided in 1000: issued in 1001 before the set, in 1003 maybe after
    model.write(REG_LATENCY, 16, 1000);
    lost_expect(lost, lost_trigger(model, 998, 1000), LOST_FORBIDDEN, "issued in the decision crossing plus one");
    lost_expect(lost, lost_trigger(model, 1000, 1002), LOST_OPEN_CONFIG, "issued while the ring may be set");
    lost_expect(lost, lost_trigger(model, 1006, 1008), LOST_REQUIRED, "crossing 990 issued after the set");
    lost_expect(lost, lost_trigger(model, 1020, 1022), LOST_FORBIDDEN, "crossing 1004 issued after the set");
    // writes that leave the value unchanged set nothing
    model.write(REG_LATENCY, 16, 1500);
    lost_expect(lost, lost_trigger(model, 1506, 1508), LOST_FORBIDDEN, "write of the value held");
    model.write(REG_LATENCY, 20, 2000);
    lost_expect(lost, lost_trigger(model, 2010, 2012), LOST_REQUIRED, "write of another value");
    model.write(REG_LATENCY, 16, 2500);
    model.write(REG_LATENCY, 5, 2600);
    lost_expect(lost, lost_trigger(model, 2606, 2608), LOST_FORBIDDEN, "write clamped to the value held");

    // crossings before the reset
    model = new(8, 8, 4, 8, 500, 5);
    lost = new(model);
    model.begin_crossing(40);
    lost_expect(lost, lost_trigger(model, 30, 32), LOST_REQUIRED, "crossing before the reset");
  endtask

  initial begin
    check_symbols();
    check_commands();
    check_link();
    check_sensor();
    check_region_model();
    check_lost_model();
    if (omr_log::errors == 0 && omr_log::checks > 0) $display("TEST PASSED (%0d checks)", omr_log::checks);
    else $display("TEST FAILED (%0d errors in %0d checks)", omr_log::errors, omr_log::checks);
    $finish;
  end
endmodule

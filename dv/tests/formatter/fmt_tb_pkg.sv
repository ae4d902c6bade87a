// Event model and block-stream checker for the formatter and lane benches.
package fmt_tb_pkg;
  import omr_pkg::*;

  localparam int unsigned MAX_PRINTS = 20;

  typedef enum int {
    CODE_FIRST,
    CODE_SAME_CORE,
    CODE_SAME_COLUMN,
    CODE_OTHER_COLUMN
  } code_case_e;

  // COUNTED CHECKS
  class tb_check;
    string name;
    int unsigned checks;
    int unsigned errors;

    function new(string name);
      this.name = name;
    endfunction

    function void check(bit condition, string what);
      checks++;
      if (!condition) begin
        errors++;
        if (errors <= MAX_PRINTS) $display("FAIL %s: %s", name, what);
      end
    endfunction
  endclass

  // EVENTS AS THEY ENTER THE FORMATTER
  class fmt_event;
    evt_header_t  header;
    pix_record_t  records [$];
    evt_trailer_t trailer;

    function automatic code_case_e code_case(int index);
      if (index == 0) return CODE_FIRST;
      if (records[index].column != records[index-1].column) return CODE_OTHER_COLUMN;
      if (records[index].core_row != records[index-1].core_row) return CODE_SAME_COLUMN;
      return CODE_SAME_CORE;
    endfunction
  endclass

  function automatic pix_record_t random_hits(pix_record_t record);
    record.hit_map = ($urandom_range(0, 99) < 3) ? 4'h0 : 4'($urandom_range(1, 15));
    for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
      record.tot[pixel] = record.hit_map[pixel] ? 4'($urandom_range(1, 15)) : 4'h0;
    end
    return record;
  endfunction

  // Records walk the matrix in small steps so that every code case is common.
  function automatic fmt_event random_event(int max_records);
    fmt_event event_item = new();
    int count;
    pix_record_t record;
    event_item.header.l1id = 16'($urandom);
    event_item.header.bcid = 16'($urandom);
    event_item.header.trigger_tag = 5'($urandom);
    event_item.header.position = 2'($urandom);
    event_item.header.empty = ($urandom_range(0, 99) < 8);
    event_item.header.coalesced = event_item.header.empty && $urandom_range(0, 1);
    event_item.header.lost = ($urandom_range(0, 99) < 20);
    count = 0;
    if (!event_item.header.empty && $urandom_range(0, 99) >= 10) begin
      count = ($urandom_range(0, 99) < 10) ? $urandom_range(1, max_records) : $urandom_range(1, 12);
    end
    record = '0;
    for (int index = 0; index < count; index++) begin
      int unsigned choice = $urandom_range(0, 99);
      if (index == 0) begin
        record.column = ($urandom_range(0, 9) == 0) ? 6'd0 :
            6'($urandom_range(0, MAX_CORE_COLS - 1));
        record.core_row = 6'($urandom_range(0, MAX_CORE_ROWS - 1));
        record.region = 4'($urandom);
      end else if (choice < 40) begin
        record.region = record.region + 4'($urandom_range(1, 4));
      end else if (choice < 65) begin
        record.core_row = record.core_row + 6'($urandom_range(1, 6));
        record.region   = 4'($urandom);
      end else if (choice < 90) begin
        record.column   = record.column + 6'($urandom_range(1, 3));
        record.core_row = 6'($urandom);
        record.region   = 4'($urandom);
      end else begin
        record.column   = 6'($urandom);
        record.core_row = 6'($urandom);
        record.region   = 4'($urandom);
      end
      event_item.records.push_back(random_hits(record));
    end
    event_item.trailer.count = COUNT_W'(count);
    event_item.trailer.truncated = ($urandom_range(0, 9) == 0);
    event_item.trailer.duplicate = ($urandom_range(0, 9) == 0);
    event_item.trailer.timeout = ($urandom_range(0, 9) == 0);
    event_item.trailer.stale = ($urandom_range(0, 9) == 0);
    event_item.trailer.tag_error = ($urandom_range(0, 9) == 0);
    return event_item;
  endfunction

  // Records in merge-tree order over the full-size matrix, one per region.
  function automatic fmt_event matrix_event(int records);
    fmt_event event_item = new();
    pix_record_t record;
    if (records > MAX_CORE_COLS * MAX_CORE_ROWS * REGIONS_PER_CORE) begin
      $fatal(1, "FAIL %0d records do not fit the matrix", records);
    end
    event_item.header.l1id = 16'($urandom);
    event_item.header.bcid = 16'($urandom);
    event_item.header.trigger_tag = 5'($urandom);
    event_item.header.position = 2'($urandom);
    record = '0;
    for (int index = 0; index < records; index++) begin
      record.region   = REGION_W'(index % REGIONS_PER_CORE);
      record.core_row = ROW_W'(index / REGIONS_PER_CORE % MAX_CORE_ROWS);
      record.column   = COL_W'(index / (REGIONS_PER_CORE * MAX_CORE_ROWS));
      event_item.records.push_back(random_hits(record));
    end
    event_item.trailer.count = COUNT_W'(records);
    event_item.trailer.truncated = 1'($urandom);
    event_item.trailer.duplicate = 1'($urandom);
    event_item.trailer.timeout = 1'($urandom);
    event_item.trailer.stale = 1'($urandom);
    event_item.trailer.tag_error = 1'($urandom);
    return event_item;
  endfunction

  // Beats of one event, with unused fields filled with noise.
  function automatic void event_beats(fmt_event event_item, ref evt_beat_t beats[$]);
    evt_beat_t beat;
    int index;
    for (int word = 0; word < $bits(evt_beat_t) / 32 + 1; word++) begin
      beat = {beat, 32'($urandom)};
    end
    beat.kind   = EVT_HEADER;
    beat.header = event_item.header;
    beats.push_back(beat);
    index = 0;
    while (index < event_item.records.size()) begin
      beat.kind = EVT_RECORDS;
      beat.header = evt_header_t'($bits(evt_header_t)'({$urandom, $urandom}));
      beat.record[0] = event_item.records[index];
      beat.record[1] = pix_record_t'($bits(pix_record_t)'({$urandom, $urandom}));
      if (index + 1 < event_item.records.size() && $urandom_range(0, 3) != 0) begin
        beat.valid = 2'b11;
        beat.record[1] = event_item.records[index+1];
        index += 2;
      end else begin
        beat.valid = 2'b01;
        index += 1;
      end
      beats.push_back(beat);
    end
    beat.kind = EVT_TRAILER;
    beat.valid = 2'($urandom);
    beat.trailer = event_item.trailer;
    beats.push_back(beat);
  endfunction

  // STATUS FIELDS
  // The bench drives the status input from the crossing number, so every
  // field of a status block can be checked against its BCID.
  function automatic status_t status_of(logic [15:0] crossing);
    status_t status;
    status.cmd_locked = crossing[0];
    status.l1id = crossing * 16'd7 + 16'd3;
    status.bcid = crossing;
    status.lost_hits = crossing ^ 16'hA5A5;
    return status;
  endfunction

  // BLOCK STREAM CHECKER
  class fmt_checker extends tb_check;
    logic [CHIP_ID_W-1:0] chip_id;
    int unsigned status_period;
    logic [15:0] status_origin;  // crossing in which the period was set
    fmt_event expected[$];
    readback_t readbacks[$];

    bit in_event;
    fmt_event current;
    logic [BLOCK_W-1:0] data_blocks[$];

    int unsigned blocks;
    int unsigned events_done;
    int unsigned readbacks_done;
    int unsigned status_done;
    int unsigned service_inside;
    int unsigned empty_events;
    int unsigned max_records;
    int unsigned spanning;
    int unsigned code_cases[4];
    bit status_seen;
    logic [15:0] last_status;

    function new();
      super.new("blocks");
      status_origin = '0;
    endfunction

    function void put_block(block_t block);
      logic [7:0] kind;
      kind = block.payload[63:56];
      blocks++;
      if (!block.control) begin
        check(in_event, $sformatf("data block %0d outside an event", blocks));
        if (in_event) data_blocks.push_back(block.payload);
        return;
      end
      case (kind)
        BLK_HEADER: put_header(block.payload);
        BLK_TRAILER: put_trailer(block.payload);
        BLK_READBACK: put_readback(block.payload);
        BLK_STATUS: put_status(block.payload);
        default: check(0, $sformatf("unexpected control type %02h", kind));
      endcase
    endfunction

    function void put_header(logic [63:0] payload);
      check(!in_event, "header inside an event");
      check(expected.size() != 0, "header with no event expected");
      if (expected.size() == 0) return;
      current  = expected.pop_front();
      in_event = 1;
      data_blocks.delete();
      check(payload[55:53] == chip_id, "header chip ID");
      check(payload[52:37] == current.header.l1id, $sformatf(
            "header L1ID %04h, expected %04h", payload[52:37], current.header.l1id));
      check(payload[36:21] == current.header.bcid, "header BCID");
      check(payload[20:16] == current.header.trigger_tag, "header trigger tag");
      check(payload[15:14] == current.header.position, "header position");
      check(payload[13] == current.header.empty, "header empty flag");
      check(payload[12] == current.header.coalesced, "header coalesced flag");
      check(payload[11] == current.header.lost, "header lost flag");
      check(payload[10:0] == 0, "header unused bits");
    endfunction

    function void put_trailer(logic [63:0] payload);
      check(in_event, "trailer outside an event");
      if (!in_event) return;
      in_event = 0;
      check(payload[55:53] == chip_id, "trailer chip ID");
      check(payload[52:37] == current.header.l1id, "trailer L1ID");
      check(int'(payload[36:21]) == current.records.size(), $sformatf(
            "trailer count %0d, expected %0d", payload[36:21], current.records.size()));
      check(payload[20] == current.trailer.truncated, "trailer truncated flag");
      check(payload[19] == current.trailer.duplicate, "trailer duplicate flag");
      check(payload[18] == current.trailer.timeout, "trailer timeout flag");
      check(payload[17] == current.trailer.stale, "trailer stale flag");
      check(payload[16] == current.trailer.tag_error, "trailer tag error flag");
      check(payload[15:0] == 0, "trailer unused bits");
      decode_records();
      events_done++;
      if (current.records.size() == 0) empty_events++;
      if (current.records.size() > max_records) max_records = current.records.size();
    endfunction

    function void put_readback(logic [63:0] payload);
      readback_t readback;
      if (in_event) service_inside++;
      check(payload[55:53] == chip_id, "readback chip ID");
      check(payload[28:0] == 0, "readback unused bits");
      check(readbacks.size() != 0, "readback with none expected");
      if (readbacks.size() == 0) return;
      readback = readbacks.pop_front();
      check(payload[52:45] == readback.addr && payload[44:29] == readback.data, $sformatf(
            "readback %02h:%04h, expected %02h:%04h",
            payload[52:45],
            payload[44:29],
            readback.addr,
            readback.data
            ));
      readbacks_done++;
    endfunction

    function void put_status(logic [63:0] payload);
      logic [15:0] crossing;
      status_t status;
      if (in_event) service_inside++;
      crossing = payload[35:20];
      status   = status_of(crossing);
      check(status_period != 0, "status block with the period at zero");
      check(payload[55:53] == chip_id, "status chip ID");
      check(
          payload[52] == status.cmd_locked && payload[51:36] == status.l1id &&
            payload[19:4] == status.lost_hits,
          $sformatf("status fields of crossing %0d not from one crossing", crossing));
      check(payload[3:0] == 0, "status unused bits");
      if (status_period != 0) begin
        if (status_seen) begin
          check(crossing != last_status && 16'(crossing - last_status) % status_period == 0,
                $sformatf(
                "status at crossing %0d after %0d, period %0d", crossing, last_status, status_period
                ));
        end else begin
          check(16'(crossing - status_origin) < status_period, $sformatf(
                "first status at crossing %0d", crossing));
        end
      end
      status_seen = 1;
      last_status = crossing;
      status_done++;
    endfunction

    function automatic logic [31:0] take(ref int position, input int width, input int total);
      logic [31:0] value = 0;
      for (int index = 0; index < width; index++) begin
        int block = position / BLOCK_W;
        int offset = BLOCK_W - 1 - position % BLOCK_W;
        value = {value[30:0], (position < total) ? data_blocks[block][offset] : 1'b0};
        position++;
      end
      return value;
    endfunction

    // Decoding stops at the first wrong record, because every later delta
    // would be read from the wrong place.
    function void decode_records();
      int position = 0;
      int total = data_blocks.size() * BLOCK_W;
      logic [COL_W-1:0] column = 0;
      logic [ROW_W-1:0] row = 0;
      logic [REGION_W-1:0] region = 0;
      bit ok = 1;
      for (int index = 0; index < current.records.size() && ok; index++) begin
        pix_record_t want = current.records[index];
        code_case_e seen;
        int start = position;
        logic [PIXELS_PER_REGION-1:0] hit_map;
        logic [TOT_W-1:0] tot[PIXELS_PER_REGION];
        if (take(position, 1, total) == 0) begin
          seen   = CODE_SAME_CORE;
          region = region + 4'(take(position, 4, total));
        end else if (take(position, 1, total) == 0) begin
          seen = CODE_SAME_COLUMN;
          row = row + 6'(take(position, 6, total));
          region = 4'(take(position, 4, total));
        end else begin
          seen = (index == 0) ? CODE_FIRST : CODE_OTHER_COLUMN;
          column = column + 6'(take(position, 6, total));
          row = 6'(take(position, 6, total));
          region = 4'(take(position, 4, total));
        end
        hit_map = 4'(take(position, 4, total));
        for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
          tot[pixel] = hit_map[pixel] ? 4'(take(position, 4, total)) : 4'h0;
        end
        check(position <= total, $sformatf(
              "L1ID %04h record %0d runs past the data blocks", current.header.l1id, index));
        check(seen == current.code_case(index), $sformatf(
              "L1ID %04h record %0d coded as %s, expected %s",
              current.header.l1id,
              index,
              seen.name(),
              current.code_case(
                  index
              ).name()
              ));
        ok = (column == want.column) && (row == want.core_row) && (region == want.region) &&
            (hit_map == want.hit_map);
        for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
          ok &= (tot[pixel] == want.tot[pixel]);
        end
        check(ok, $sformatf(
              "L1ID %04h record %0d decoded %0d/%0d/%0d/%h, expected %0d/%0d/%0d/%h",
              current.header.l1id,
              index,
              column,
              row,
              region,
              hit_map,
              want.column,
              want.core_row,
              want.region,
              want.hit_map
              ));
        code_cases[seen]++;
        if (start / BLOCK_W != (position - 1) / BLOCK_W) spanning++;
      end
      if (!ok) return;
      check(total >= position && total - position < BLOCK_W, $sformatf(
            "L1ID %04h has %0d data blocks for %0d bits",
            current.header.l1id,
            data_blocks.size(),
            position
            ));
      while (position < total) begin
        if (take(position, 1, total) != 0) begin
          check(0, $sformatf("L1ID %04h padding bit %0d set", current.header.l1id, position - 1));
          break;
        end
      end
      checks++;
    endfunction

    function void finish();
      check(!in_event, "stream ends inside an event");
      check(expected.size() == 0, $sformatf("%0d events never arrived", expected.size()));
      check(readbacks.size() == 0, $sformatf("%0d readbacks never arrived", readbacks.size()));
    endfunction

    function void report();
      $display("blocks %0d, events %0d (%0d without records), readbacks %0d, status %0d", blocks,
               events_done, empty_events, readbacks_done, status_done);
      $display("largest event %0d records", max_records);
      $display("codes first %0d, same core %0d, same column %0d, other column %0d, spanning %0d",
               code_cases[CODE_FIRST], code_cases[CODE_SAME_CORE], code_cases[CODE_SAME_COLUMN],
               code_cases[CODE_OTHER_COLUMN], spanning);
      $display("service blocks inside events %0d", service_inside);
    endfunction
  endclass

endpackage

// Reference model of the event builder and a checker of its output stream.
package tb_event_model_pkg;
  import omr_pkg::*;

  class expected_event;
    evt_header_t header;
    pix_record_t records[$];
    evt_trailer_t trailer;  // count and timeout are judged apart, see event_checker
    bit has_tag;
    logic [TAG_W-1:0] tag;
    int unsigned duplicates;
    int unsigned adjacent_pairs;  // kept neighbours in adjacent columns with one row and region
    int unsigned desc_index;  // descriptor that produced the event
    bit first_of_desc;
  endclass

  function automatic pix_record_t word_record(tree_word_t word);
    pix_record_t record;
    record.column   = word.column;
    record.core_row = word.core_row;
    record.region   = word.region;
    record.hit_map  = word.hit_map;
    record.tot      = word.tot;
    return record;
  endfunction

  function automatic bit same_key(tree_word_t a, tree_word_t b);
    return a.column == b.column && a.core_row == b.core_row && a.region == b.region;
  endfunction

  // EVENTS OF ONE DESCRIPTOR
  // words holds the tag's stream as the root delivers it, ending with its
  // token. It is ignored for empty descriptors.
  function automatic void expand(input event_desc_t desc, input bit coalesced,
                                 input int unsigned desc_index, input tree_word_t words[$],
                                 input int unsigned limit, ref expected_event events[$]);
    expected_event event_item;
    tree_word_t    previous;
    bit            have_previous;
    int unsigned   events_in_entry;

    if (desc.empty) begin
      events_in_entry = (desc.run_count > 1) ? int'(desc.run_count) : 1;
      for (int unsigned i = 0; i < events_in_entry; i++) begin
        event_item = new();
        event_item.header.l1id = desc.l1id + L1ID_W'(i);
        event_item.header.bcid = desc.bcid;
        event_item.header.trigger_tag = desc.trigger_tag;
        event_item.header.position = desc.position;
        event_item.header.empty = 1'b1;
        event_item.header.coalesced = coalesced || desc.run_count > 1;
        event_item.trailer = '0;
        event_item.has_tag = 1'b0;
        event_item.desc_index = desc_index;
        event_item.first_of_desc = (i == 0);
        events.push_back(event_item);
      end
      return;
    end

    event_item = new();
    event_item.header = '{
        l1id: desc.l1id,
        bcid: desc.bcid,
        trigger_tag: desc.trigger_tag,
        position: desc.position,
        empty: 1'b0,
        coalesced: 1'b0
    };
    event_item.trailer = '0;
    event_item.has_tag = 1'b1;
    event_item.tag = desc.tag;
    event_item.desc_index = desc_index;
    event_item.first_of_desc = 1'b1;
    have_previous = 1'b0;

    foreach (words[i]) begin
      tree_word_t word = words[i];
      if (word.tag != desc.tag) event_item.trailer.tag_error = 1'b1;
      if (word.token) break;
      if (word.stale) event_item.trailer.stale = 1'b1;
      if (have_previous && same_key(word, previous)) begin
        event_item.trailer.duplicate = 1'b1;
        event_item.duplicates++;
      end else if (limit != 0 && event_item.records.size() >= limit) begin
        event_item.trailer.truncated = 1'b1;
      end else begin
        if (event_item.records.size() > 0) begin
          pix_record_t last = event_item.records[$];
          if (last.column + 1 == word.column && last.core_row == word.core_row
              && last.region == word.region) begin
            event_item.adjacent_pairs++;
          end
        end
        event_item.records.push_back(word_record(word));
      end
      previous = word;
      have_previous = 1'b1;
    end
    events.push_back(event_item);
  endfunction

  // OUTPUT CHECKER
  // The trailer count must equal the number of records the event carried,
  // with no modulo.
  // Watchdog rule: a tagged event is flagged timeout when its trailer leaves
  // at least watchdog_limit + 2 counted crossings after its descriptor was
  // taken, and never when it leaves within fewer than watchdog_limit. A
  // crossing counts when evt_ready was high in every one of its clocks.
  class event_checker;
    string                       name;
    expected_event               expected                   [$];
    int unsigned                 checks;
    int unsigned                 errors;
    int unsigned                 events_done;
    int unsigned                 records_done;
    int unsigned                 timeouts_seen;
    int unsigned                 truncated_seen;
    int unsigned                 duplicates_expected;
    int unsigned                 adjacent_seen;
    int unsigned                 stale_seen;
    int unsigned                 tag_errors_seen;
    int unsigned                 coalesced_seen;
    int unsigned                 empty_seen;
    int unsigned                 timeout_checked;
    int unsigned                 watchdog_limit;
    logic            [TAG_W-1:0] release_expected           [$];

    // crossing bookkeeping
    longint unsigned             counted_crossings;
    bit                          crossing_stalled;
    longint unsigned             desc_counted[int unsigned];
    int unsigned                 descs_taken;

    bit                          in_event;
    pix_record_t                 got_records                [$];
    evt_header_t                 got_header;
    evt_trailer_t                last_trailer;

    function new(string name);
      this.name = name;
    endfunction

    function void error(string text);
      errors++;
      $display("FAIL %s: %s", name, text);
    endfunction

    function void check(bit condition, string text);
      checks++;
      if (!condition) error(text);
    endfunction

    // Call once per clock edge with the values sampled on it.
    function void clock(bit strobe, bit ready);
      if (strobe) begin
        if (!crossing_stalled && ready) counted_crossings++;
        crossing_stalled = 1'b0;
      end else if (!ready) begin
        crossing_stalled = 1'b1;
      end
    endfunction

    function void desc_taken(event_desc_t desc);
      desc_counted[descs_taken] = counted_crossings;
      descs_taken++;
      if (!desc.empty) release_expected.push_back(desc.tag);
    endfunction

    function void release_seen(logic [TAG_W-1:0] tag);
      if (release_expected.size() == 0) begin
        error($sformatf("release of tag %0d with no tagged event open", tag));
        return;
      end
      check(tag == release_expected[0], $sformatf(
            "release tag %0d, expected %0d", tag, release_expected[0]));
      void'(release_expected.pop_front());
    endfunction

    function void beat(evt_beat_t value);
      expected_event exp_event;
      case (value.kind)
        EVT_HEADER: begin
          check(!in_event, "header inside an event");
          in_event   = 1'b1;
          got_header = value.header;
          got_records.delete();
        end
        EVT_RECORDS: begin
          check(in_event, "record beat outside an event");
          check(value.valid == 2'b01 || value.valid == 2'b11, $sformatf(
                "record beat with valid %b", value.valid));
          if (value.valid[0]) got_records.push_back(value.record[0]);
          if (value.valid[1]) got_records.push_back(value.record[1]);
        end
        EVT_TRAILER: begin
          check(in_event, "trailer outside an event");
          in_event = 1'b0;
          if (expected.size() == 0) begin
            error($sformatf("unexpected event l1id %0d", got_header.l1id));
            return;
          end
          exp_event = expected.pop_front();
          compare(exp_event, value.trailer);
        end
        default: error($sformatf("beat kind %0d", value.kind));
      endcase
    endfunction

    function void compare(expected_event exp_event, evt_trailer_t trailer);
      string id;
      longint unsigned crossings;
      id = $sformatf("event l1id %0d", exp_event.header.l1id);
      check(got_header == exp_event.header, $sformatf(
            "%s header %p, expected %p", id, got_header, exp_event.header));
      check(got_records.size() == exp_event.records.size(), $sformatf(
            "%s has %0d records, expected %0d", id, got_records.size(), exp_event.records.size()));
      foreach (got_records[i]) begin
        if (i >= exp_event.records.size()) break;
        check(got_records[i] == exp_event.records[i], $sformatf(
              "%s record %0d is %p, expected %p", id, i, got_records[i], exp_event.records[i]));
      end
      check(int'(trailer.count) == exp_event.records.size(), $sformatf(
            "%s count %0d, expected %0d", id, trailer.count, exp_event.records.size()));
      check(trailer.truncated == exp_event.trailer.truncated, $sformatf("%s truncated", id));
      check(trailer.duplicate == exp_event.trailer.duplicate, $sformatf("%s duplicate", id));
      check(trailer.stale == exp_event.trailer.stale, $sformatf("%s stale", id));
      check(trailer.tag_error == exp_event.trailer.tag_error, $sformatf("%s tag_error", id));

      // watchdog band
      crossings = counted_crossings - desc_counted[exp_event.desc_index];
      if (!exp_event.has_tag || watchdog_limit == 0 || crossings < watchdog_limit) begin
        check(!trailer.timeout, $sformatf("%s timeout after %0d crossings", id, crossings));
        timeout_checked++;
      end else if (crossings >= watchdog_limit + 2) begin
        check(trailer.timeout, $sformatf("%s no timeout after %0d crossings", id, crossings));
        timeout_checked++;
      end

      last_trailer = trailer;
      events_done++;
      records_done += got_records.size();
      duplicates_expected += exp_event.duplicates;
      adjacent_seen += exp_event.adjacent_pairs;
      if (trailer.timeout) timeouts_seen++;
      if (trailer.truncated) truncated_seen++;
      if (trailer.stale) stale_seen++;
      if (trailer.tag_error) tag_errors_seen++;
      if (exp_event.header.coalesced) coalesced_seen++;
      if (exp_event.header.empty) empty_seen++;
    endfunction

    function bit idle();
      return expected.size() == 0 && !in_event && release_expected.size() == 0;
    endfunction

    function void report();
      $display("%s: %0d events, %0d records, %0d checks, %0d errors", name, events_done,
               records_done, checks, errors);
      $display("%s: %0d duplicates, %0d truncated, %0d timeouts, %0d stale, %0d tag errors", name,
               duplicates_expected, truncated_seen, timeouts_seen, stale_seen, tag_errors_seen);
      $display("%s: %0d empty, %0d coalesced, %0d adjacent-column pairs kept, %0d watchdog checks",
               name, empty_seen, coalesced_seen, adjacent_seen, timeout_checked);
    endfunction
  endclass

endpackage

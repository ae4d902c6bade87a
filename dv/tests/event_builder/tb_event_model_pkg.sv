// Reference model of the event builder and a checker of its output stream.
package tb_event_model_pkg;
  import omr_pkg::*;

  class expected_event;
    evt_header_t header;
    pix_record_t records[$];
    evt_trailer_t trailer;  // count is judged against the records
    bit has_tag;
    logic [TAG_W-1:0] tag;
    int unsigned duplicates;
    int unsigned adjacent_pairs;  // kept neighbours in adjacent columns with one row and region
    bit flushed;  // tagged descriptor held at R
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

  // MODEL AND CHECKER
  // The model is fed with what crosses the builder's inputs, in the order of
  // the clock edges, and builds the events from the specification: records
  // of the descriptor's tag up to its root token, duplicates and the size
  // limit, and the watchdog recovery. A word with another tag ends the open
  // event with tag_error and timeout, and R must follow in the next clock.
  // At R every descriptor the event-order FIFO holds closes as a header and
  // a trailer (timeout on tagged ones), and root beats are dropped up to A.
  //
  // Watchdog band: the count runs from the clock the descriptor is taken and
  // counts crossings in which the output was ready in every clock. A timeout
  // comes with a count of watchdog_limit to watchdog_limit + 2, and an event
  // that is still open at watchdog_limit + 3 fails. A token taken at a count
  // above watchdog_limit + 1 fails too.
  class event_checker;
    string name;
    expected_event expected[$];
    int unsigned checks;
    int unsigned errors;
    int unsigned events_done;
    int unsigned records_done;
    int unsigned timeouts_seen;
    int unsigned truncated_seen;
    int unsigned duplicates_expected;
    int unsigned adjacent_seen;
    int unsigned stale_seen;
    int unsigned tag_errors_seen;
    int unsigned coalesced_seen;
    int unsigned empty_seen;
    int unsigned event_limit;
    int unsigned watchdog_limit;
    logic [TAG_W-1:0] release_expected[$];

    // crossing bookkeeping
    longint unsigned counted_crossings;
    bit crossing_stalled;

    // input side
    expected_event open_event;  // tagged event taking root words
    longint unsigned open_counted;
    tree_word_t previous;
    bit have_previous;
    bit recover_due;  // a word with another tag was taken
    bit dropping;  // R to A
    int unsigned flush_left;  // descriptors held at R still to close
    bit late_reported;

    // recovery coverage
    int unsigned recoveries;
    int unsigned foreign_endings;
    int unsigned second_slot_endings;  // slot 0 kept, slot 1 foreign
    int unsigned token_endings;  // a root token with another tag
    int unsigned watchdog_endings;
    int unsigned flushed_tagged;
    int unsigned flushed_empty;
    int unsigned flushed_runs;
    int unsigned dropped_beats;
    int unsigned held_back_recoveries;  // output not ready at some clock from R to A
    int unsigned most_held;  // largest fill at R
    bit window_held_back;

    // output side
    bit in_event;
    pix_record_t got_records[$];
    evt_header_t got_header;
    evt_trailer_t last_trailer;

    function new(string name);
      this.name = name;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 30) $display("FAIL %s: %s", name, text);
    endfunction

    function void check(bit condition, string text);
      checks++;
      if (!condition) error(text);
    endfunction

    // CLOCK
    // Call once per clock edge, first, with the values of the clock it ends:
    // recover_o, the FIFO fill the bench drove, the strobe and evt_ready.
    function void clock(bit recover, int unsigned fill, bit strobe, bit ready);
      if (recover) begin
        if (recover_due) begin
          recover_due = 1'b0;
        end else if (open_event != null) begin
          longint unsigned counted = counted_crossings - open_counted;
          check(watchdog_limit != 0 && counted >= watchdog_limit && counted <= watchdog_limit + 2,
                $sformatf(
                "event l1id %0d timed out after %0d crossings, limit %0d",
                open_event.header.l1id,
                counted,
                watchdog_limit
                ));
          watchdog_endings++;
          end_open();
        end else begin
          error("recovery with no event open");
        end
        check(!dropping && flush_left == 0, "recovery inside a recovery");
        recoveries++;
        dropping = 1'b1;
        flush_left = fill;
        window_held_back = 1'b0;
        if (fill > most_held) most_held = fill;
      end else if (recover_due) begin
        error("a word with another tag was taken and no recovery followed");
        recover_due = 1'b0;
      end
      if (dropping && !ready) window_held_back = 1'b1;

      if (strobe) begin
        if (!crossing_stalled && ready) counted_crossings++;
        crossing_stalled = 1'b0;
      end else if (!ready) begin
        crossing_stalled = 1'b1;
      end

      if (open_event != null && watchdog_limit != 0 && !late_reported
          && counted_crossings - open_counted >= watchdog_limit + 3) begin
        error($sformatf(
              "event l1id %0d still open after %0d crossings, limit %0d",
              open_event.header.l1id,
              counted_crossings - open_counted,
              watchdog_limit
              ));
        late_reported = 1'b1;
      end
    endfunction

    // Call last on the edge that ends A.
    function void flush_seen();
      check(dropping, "flush outside a recovery");
      if (window_held_back) held_back_recoveries++;
      dropping = 1'b0;
    endfunction

    function bit window();
      return dropping;
    endfunction

    // DESCRIPTORS
    function void desc_taken(event_desc_t desc, bit coalesced);
      bit held;
      expected_event event_item;
      check(open_event == null, "descriptor taken with an event open");
      held = (flush_left > 0);
      if (held) flush_left--;

      if (desc.empty) begin
        int unsigned events_in_entry = (desc.run_count > 1) ? int'(desc.run_count) : 1;
        bit run = coalesced || desc.run_count > 1;
        if (held) begin
          if (run) flushed_runs++;
          else flushed_empty++;
        end
        for (int unsigned i = 0; i < events_in_entry; i++) begin
          event_item = new();
          event_item.header = '{
              l1id: desc.l1id + L1ID_W'(i),
              bcid: desc.bcid,
              trigger_tag: desc.trigger_tag,
              position: desc.position,
              empty: 1'b1,
              coalesced: run,
              lost: desc.lost
          };
          event_item.trailer = '0;
          expected.push_back(event_item);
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
          coalesced: 1'b0,
          lost: desc.lost
      };
      event_item.trailer = '0;
      event_item.has_tag = 1'b1;
      event_item.tag = desc.tag;
      release_expected.push_back(desc.tag);
      if (held) begin
        event_item.trailer.timeout = 1'b1;
        event_item.flushed = 1'b1;
        flushed_tagged++;
        expected.push_back(event_item);
      end else begin
        open_event = event_item;
        open_counted = counted_crossings;
        have_previous = 1'b0;
        late_reported = 1'b0;
      end
    endfunction

    // ROOT BEATS
    function void beat_taken(tree_beat_t beat);
      if (dropping) begin
        dropped_beats++;
        return;
      end
      if (open_event == null) begin
        error("root beat taken with no event open");
        return;
      end
      for (int slot = 0; slot < 2; slot++) begin
        tree_word_t word;
        if (!beat.valid[slot]) continue;
        word = beat.word[slot];
        if (word.tag != open_event.tag) begin
          open_event.trailer.tag_error = 1'b1;
          foreign_endings++;
          if (slot == 1) second_slot_endings++;
          if (word.token) token_endings++;
          recover_due = 1'b1;
          end_open();
          return;
        end
        if (word.token) begin
          longint unsigned counted = counted_crossings - open_counted;
          check(watchdog_limit == 0 || counted <= watchdog_limit + 1, $sformatf(
                "event l1id %0d closed by its token after %0d crossings, limit %0d",
                open_event.header.l1id,
                counted,
                watchdog_limit
                ));
          close_open();
          return;
        end
        record(word);
      end
    endfunction

    function void record(tree_word_t word);
      if (word.stale) open_event.trailer.stale = 1'b1;
      if (have_previous && same_key(word, previous)) begin
        open_event.trailer.duplicate = 1'b1;
        open_event.duplicates++;
      end else if (event_limit != 0 && open_event.records.size() >= event_limit) begin
        open_event.trailer.truncated = 1'b1;
      end else begin
        if (open_event.records.size() > 0) begin
          pix_record_t last = open_event.records[$];
          if (last.column + 1 == word.column && last.core_row == word.core_row
              && last.region == word.region) begin
            open_event.adjacent_pairs++;
          end
        end
        open_event.records.push_back(word_record(word));
      end
      previous = word;
      have_previous = 1'b1;
    endfunction

    function void end_open();
      open_event.trailer.timeout = 1'b1;
      close_open();
    endfunction

    function void close_open();
      expected.push_back(open_event);
      open_event = null;
    endfunction

    // RELEASES AND OUTPUT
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
      check(trailer.timeout == exp_event.trailer.timeout, $sformatf(
            "%s timeout %0b, expected %0b", id, trailer.timeout, exp_event.trailer.timeout));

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
      return expected.size() == 0 && !in_event && release_expected.size() == 0
          && open_event == null && !dropping && flush_left == 0 && !recover_due;
    endfunction

    function void report();
      $display("%s: %0d events, %0d records, %0d checks, %0d errors", name, events_done,
               records_done, checks, errors);
      $display("%s: %0d duplicates, %0d truncated, %0d timeouts, %0d stale, %0d tag errors", name,
               duplicates_expected, truncated_seen, timeouts_seen, stale_seen, tag_errors_seen);
      $display("%s: %0d empty, %0d coalesced, %0d adjacent-column pairs kept", name, empty_seen,
               coalesced_seen, adjacent_seen);
      $display("%s: %0d recoveries (%0d watchdog, %0d tag, %0d of them in slot 1, %0d on a token)",
               name, recoveries, watchdog_endings, foreign_endings, second_slot_endings,
               token_endings);
      $display("%s: held at R %0d tagged, %0d empty, %0d runs, at most %0d; %0d beats dropped",
               name, flushed_tagged, flushed_empty, flushed_runs, most_held, dropped_beats);
      $display("%s: %0d recoveries with the output held back", name, held_back_recoveries);
    endfunction
  endclass

endpackage

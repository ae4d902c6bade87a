// Event checker of the benches that decode the lanes.
package omr_perf_link_pkg;
  import omr_pkg::*;
  import fmt_tb_pkg::*;

  class perf_checker extends fmt_checker;
    int unsigned untagged_events;
    int unsigned coalesced_events;
    bit empty_known;  // the bench marks events without a tag itself
    bit lost_counted;  // the bench counts lost flags rather than predicting them
    int unsigned lost_events;
    int unsigned flag_counts[5];  // truncated, duplicate, timeout, stale, tag error

    // The handlers of fmt_checker are not virtual, so headers and trailers are
    // dispatched here. Which events without a tag were coalesced is only known
    // from their header, and so is the lost flag on a bench that counts it.
    function void take_block(block_t block);
      logic [7:0] kind = block.payload[63:56];
      if (block.control && kind == BLK_TRAILER) begin
        evt_trailer_t trailer = block.payload[36-:$bits(evt_trailer_t)];
        flag_counts[0] += trailer.truncated;
        flag_counts[1] += trailer.duplicate;
        flag_counts[2] += trailer.timeout;
        flag_counts[3] += trailer.stale;
        flag_counts[4] += trailer.tag_error;
        blocks++;
        close_event(block.payload);
        return;
      end
      if (block.control && kind == BLK_HEADER && expected.size() != 0) begin
        if (!empty_known) expected[0].header.empty = block.payload[13];
        expected[0].header.coalesced = block.payload[12];
        if (lost_counted) expected[0].header.lost = block.payload[11];
        lost_events += block.payload[11];
        untagged_events += block.payload[13];
        coalesced_events += block.payload[12];
      end
      put_block(block);
    endfunction

    virtual function void close_event(logic [63:0] payload);
      put_trailer(payload);
    endfunction
  endclass

endpackage

// Bound checks of the readout timing from the issue slot to the lanes.
`include "omr_assert.svh"

module omr_readout_timing_check
  import omr_pkg::*;
#(
    parameter int unsigned CORE_ROWS = 48,
    parameter int unsigned CORE_COLS = 56,
    parameter int unsigned NUM_TAGS  = 32,
    localparam int unsigned CHUNK_W  = 2 * (2 + COL_W + ROW_W + REGION_W +
                                            PIXELS_PER_REGION * (1 + TOT_W)),
    localparam int unsigned LENGTH_W = $clog2(CHUNK_W + 1),
    localparam int unsigned FILL_W   = $clog2(BLOCK_W + CHUNK_W + 1)
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic           [         PHASE_W-1:0]   phase_i,
    // issue slot
    input logic                                    issue_i,
    input logic                                    nearly_full_i,
    input logic                                    grant_hold_i,
    input logic                                    with_tag_i,
    input logic           [           TAG_W-1:0]   tag_i,
    input logic                                    desc_push_i,
    input logic           [    FIFO_COUNT_W-1:0]   fifo_count_i,
    input logic                                    desc_take_i,
    input logic                                    release_valid_i,
    input logic           [           TAG_W-1:0]   release_tag_i,
    // columns and merge tree
    input logic           [       CORE_COLS-1:0]   col_valid_i,
    input col_word_t      [       CORE_COLS-1:0]   col_word_i,
    input logic           [       CORE_COLS-1:0]   col_ready_i,
    input logic           [       CORE_COLS-1:0]   column_flush_i,
    input logic                                    root_valid_i,
    input tree_beat_t                              root_i,
    input logic                                    root_ready_i,
    // builder and formatter
    input logic                                    push_valid_i,
    input evt_kind_e                               push_kind_i,
    input logic                                    push_timeout_i,
    input logic                                    has_tag_i,
    input logic           [           TAG_W-1:0]   event_tag_i,
    input logic                                    item_valid_i,
    input evt_kind_e                               item_kind_i,
    input logic           [        LENGTH_W-1:0]   item_length_i,
    input logic                                    item_ready_i,
    input logic           [          FILL_W-1:0]   fill_i,
    input logic                                    packer_flush_i,
    input logic                                    packer_data_i,     // packer sends a data block
    input logic                                    enters_i,          // block into the output register
    input logic                                    service_go_i,
    // block FIFO and lanes
    input logic                                    write_i,
    input block_t                                  write_block_i,
    input logic                                    take_i,
    input logic           [$clog2(LANES+1)-1:0]    fetch_lane_i
);

  localparam int unsigned COLUMN_BASE = 26;  // issue slot to the first word of core row 0
  localparam int unsigned FORMAT_LATENCY = 5;
  localparam int unsigned LANE_LATENCY = 3;
  localparam int unsigned MAX_AHEAD = 11;  // two output blocks, nine from five beats and the packer
  localparam int unsigned MAX_ITEM_BITS = 70;
  localparam int unsigned MAX_FILL = BLOCK_W - 1 + MAX_ITEM_BITS;
  localparam int unsigned LEVELS = (CORE_COLS > 1) ? $clog2(CORE_COLS) : 0;

  // Nodes between a column and the root, counted from the link rule.
  function automatic int unsigned depth_of(int unsigned column);
    int unsigned depth;
    depth = 0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      int unsigned link;
      int unsigned links;
      link  = column >> level;
      links = (CORE_COLS + (1 << level) - 1) >> level;
      if (!(link % 2 == 0 && link == links - 1)) depth++;
    end
    return depth;
  endfunction

  longint unsigned clock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) clock_q <= 0;
    else clock_q <= clock_q + 1;
  end

  // ISSUE SLOT AND TAGS
  // A tag counts as free for a slot once its release pulse lies two clocks
  // back, which is the pool's own free bit plus its registered search.
  logic            [NUM_TAGS-1:0] free_q;
  logic                           release_q;
  logic            [   TAG_W-1:0] release_tag_q;
  longint unsigned                release_clock     [NUM_TAGS];
  longint unsigned                issue_clock       [MAX_TAGS];
  logic            [MAX_TAGS-1:0] issued_q;
  logic            [FIFO_COUNT_W-1:0] occupied_q;
  logic                           take_q;
  logic                           slot_checked;
  logic            [   TAG_W-1:0] lowest_free;
  logic                           slot_wrong;
  logic                           count_wrong;

  always_comb begin
    lowest_free = '0;
    for (int tag = NUM_TAGS - 1; tag >= 0; tag--) begin
      if (free_q[tag]) lowest_free = TAG_W'(tag);
    end
    slot_checked = issue_i && !nearly_full_i && !grant_hold_i;
    slot_wrong = slot_checked && (with_tag_i != (free_q != '0) ||
                                  (with_tag_i && tag_i != lowest_free));
    count_wrong = issue_i && fifo_count_i != occupied_q;
  end

  longint unsigned slots_checked;
  longint unsigned tags_at_once;     // taken in the second clock after the release pulse
  longint unsigned tags_refused;     // no tag while a release pulse lay one clock back
  longint unsigned slots_after_take; // descriptor taken in the clock before the slot

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q           <= '1;
      release_q        <= 1'b0;
      release_tag_q    <= '0;
      issued_q         <= '0;
      occupied_q       <= '0;
      take_q           <= 1'b0;
      for (int tag = 0; tag < MAX_TAGS; tag++) issue_clock[tag] <= 0;
      for (int tag = 0; tag < NUM_TAGS; tag++) release_clock[tag] <= 0;
      slots_checked    <= 0;
      tags_at_once     <= 0;
      tags_refused     <= 0;
      slots_after_take <= 0;
    end else begin
      release_q     <= release_valid_i;
      release_tag_q <= release_tag_i;
      take_q        <= desc_take_i;
      if (release_valid_i) release_clock[release_tag_i] <= clock_q;
      free_q <= (free_q & ~((with_tag_i ? NUM_TAGS'(1) : '0) << tag_i)) |
          ((release_q ? NUM_TAGS'(1) : '0) << release_tag_q);
      occupied_q <= occupied_q + FIFO_COUNT_W'(desc_push_i) - FIFO_COUNT_W'(desc_take_i);
      if (with_tag_i) begin
        issue_clock[tag_i] <= clock_q;
        issued_q[tag_i]    <= 1'b1;
      end
      if (slot_checked) begin
        slots_checked <= slots_checked + 1;
        if (with_tag_i && release_clock[tag_i] + 2 == clock_q) tags_at_once <= tags_at_once + 1;
        if (!with_tag_i && release_valid_i == 1'b0 && release_q) tags_refused <= tags_refused + 1;
      end
      if (issue_i && take_q) slots_after_take <= slots_after_take + 1;
    end
  end

  `OMR_ASSERT(a_slot_takes_free_tag, !slot_wrong, clk_i, rst_ni)
  `OMR_ASSERT(a_slot_sees_count, !count_wrong, clk_i, rst_ni)

  // COLUMN WORDS
  // The j-th word of a tag from core row r enters no earlier than on the edge
  // that ends S + 26 + CORE_ROWS + r + j, and the token counts as core row
  // CORE_ROWS - 1.
  int unsigned     words_in   [CORE_COLS][MAX_TAGS];
  longint unsigned token_clock[CORE_COLS][MAX_TAGS];
  logic            token_in   [CORE_COLS][MAX_TAGS];
  longint unsigned record_clock[CORE_COLS][$];  // records in the FIFO and tree, oldest first
  logic            [CORE_COLS-1:0] column_word;
  logic            [CORE_COLS-1:0] column_early;
  longint unsigned column_bound[CORE_COLS];

  always_comb begin
    for (int column = 0; column < CORE_COLS; column++) begin
      col_word_t   word;
      int unsigned row;
      word = col_word_i[column];
      row = word.token ? CORE_ROWS - 1 : int'(word.core_row);
      column_word[column] = col_valid_i[column] && col_ready_i[column] && !column_flush_i[column];
      column_bound[column] = issue_clock[word.tag] + COLUMN_BASE + CORE_ROWS + row +
          words_in[column][word.tag];
      column_early[column] = column_word[column] &&
          (!issued_q[word.tag] || clock_q < column_bound[column]);
    end
  end

  longint unsigned records_checked;
  longint unsigned records_at_bound;
  longint unsigned tokens_checked;
  longint unsigned tokens_at_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_checked  <= 0;
      records_at_bound <= 0;
      tokens_checked   <= 0;
      tokens_at_bound  <= 0;
      for (int column = 0; column < CORE_COLS; column++) begin
        record_clock[column].delete();
        for (int tag = 0; tag < MAX_TAGS; tag++) begin
          words_in[column][tag] <= 0;
          token_in[column][tag] <= 1'b0;
        end
      end
    end else begin
      longint unsigned records_now;
      longint unsigned records_now_at_bound;
      longint unsigned tokens_now;
      longint unsigned tokens_now_at_bound;
      records_now = 0;
      records_now_at_bound = 0;
      tokens_now = 0;
      tokens_now_at_bound = 0;
      for (int column = 0; column < CORE_COLS; column++) begin
        col_word_t word;
        word = col_word_i[column];
        if (column_word[column]) begin
          words_in[column][word.tag] <= words_in[column][word.tag] + 1;
          if (word.token) begin
            token_clock[column][word.tag] <= clock_q;
            token_in[column][word.tag]    <= 1'b1;
            tokens_now++;
            if (clock_q == column_bound[column]) tokens_now_at_bound++;
          end else begin
            record_clock[column].push_back(clock_q);
            records_now++;
            if (clock_q == column_bound[column]) records_now_at_bound++;
          end
        end
        if (with_tag_i) begin
          words_in[column][tag_i] <= 0;
          token_in[column][tag_i] <= 1'b0;
        end
      end

      records_checked  <= records_checked + records_now;
      records_at_bound <= records_at_bound + records_now_at_bound;
      tokens_checked   <= tokens_checked + tokens_now;
      tokens_at_bound  <= tokens_at_bound + tokens_now_at_bound;

      // Records of a column reach the root in the order they entered.
      if (root_valid_i && root_ready_i) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (root_i.valid[slot] && !root_i.word[slot].token &&
              record_clock[root_i.word[slot].column].size() != 0) begin
            void'(record_clock[root_i.word[slot].column].pop_front());
          end
        end
      end
      if (column_flush_i[0]) begin
        for (int column = 0; column < CORE_COLS; column++) record_clock[column].delete();
      end
    end
  end

  `OMR_ASSERT(a_column_word_bound, column_early == '0, clk_i, rst_ni)

  // ROOT
  // A beat is judged in the clock it is first offered.
  logic            held_q;
  logic            offered;
  logic            tree_early;
  logic            token_early;
  logic            beat_mixed;
  logic            token_offered;
  logic [TAG_W-1:0] token_tag;
  longint unsigned token_bound;
  longint unsigned record_bound;
  longint unsigned first_record_bound;  // root beats are counted by their first record

  always_comb begin
    tree_word_t first;
    tree_word_t second;
    int unsigned column;
    first = root_i.word[0];
    second = root_i.word[1];
    offered = root_valid_i && !held_q;
    column = first.column;

    record_bound = 0;
    first_record_bound = 0;
    tree_early = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (offered && root_i.valid[slot] && !root_i.word[slot].token) begin
        if (record_clock[column].size() <= slot) begin
          tree_early = 1'b1;
        end else begin
          record_bound = record_clock[column][slot] + 1 + depth_of(column);
          if (slot == 0) first_record_bound = record_bound;
          if (clock_q < record_bound) tree_early = 1'b1;
        end
      end
    end

    token_offered = offered && ((root_i.valid[0] && first.token) ||
                                (root_i.valid[1] && second.token));
    token_tag = (root_i.valid[0] && first.token) ? first.tag : second.tag;
    token_bound = 0;
    token_early = 1'b0;
    if (token_offered) begin
      for (int index = 0; index < CORE_COLS; index++) begin
        if (!token_in[index][token_tag]) begin
          token_early = 1'b1;
        end else if (token_clock[index][token_tag] + 1 + depth_of(index) > token_bound) begin
          token_bound = token_clock[index][token_tag] + 1 + depth_of(index);
        end
      end
      if (clock_q < token_bound) token_early = 1'b1;
    end

    beat_mixed = root_valid_i && root_i.valid[1] &&
        (second.token ? first.column != COL_W'(CORE_COLS - 1) : second.column != first.column);
  end

  longint unsigned root_records;
  longint unsigned root_records_at_bound;
  longint unsigned root_tokens;
  longint unsigned root_tokens_at_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q                <= 1'b0;
      root_records          <= 0;
      root_records_at_bound <= 0;
      root_tokens           <= 0;
      root_tokens_at_bound  <= 0;
    end else begin
      held_q <= root_valid_i && !root_ready_i && !column_flush_i[0];
      if (offered && record_bound != 0) begin
        root_records <= root_records + 1;
        if (clock_q == first_record_bound) root_records_at_bound <= root_records_at_bound + 1;
      end
      if (token_offered) begin
        root_tokens <= root_tokens + 1;
        if (clock_q == token_bound) root_tokens_at_bound <= root_tokens_at_bound + 1;
      end
    end
  end

  `OMR_ASSERT(a_tree_record_bound, !tree_early, clk_i, rst_ni)
  `OMR_ASSERT(a_root_token_bound, !token_early, clk_i, rst_ni)
  `OMR_ASSERT(a_root_beat_one_column, !beat_mixed, clk_i, rst_ni)

  // CLOSE
  // A tagged event that ends on its root token closes no earlier than
  // S + 27 + 2 * CORE_ROWS + N_c + d_c for every column.
  logic            tagged_close;
  logic            close_early;
  longint unsigned close_bound;

  always_comb begin
    tagged_close = push_valid_i && push_kind_i == EVT_TRAILER && has_tag_i && !push_timeout_i;
    close_bound = 0;
    for (int column = 0; column < CORE_COLS; column++) begin
      longint unsigned bound;
      bound = issue_clock[event_tag_i] + COLUMN_BASE + 1 + 2 * CORE_ROWS +
          words_in[column][event_tag_i] - 1 + depth_of(column);
      if (bound > close_bound) close_bound = bound;
    end
    close_early = tagged_close && (!issued_q[event_tag_i] || clock_q < close_bound);
  end

  longint unsigned closes_checked;
  longint unsigned closes_at_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closes_checked  <= 0;
      closes_at_bound <= 0;
    end else if (tagged_close) begin
      closes_checked <= closes_checked + 1;
      if (clock_q == close_bound) closes_at_bound <= closes_at_bound + 1;
    end
  end

  `OMR_ASSERT(a_close_bound, !close_early, clk_i, rst_ni)

  // FORMATTER
  // Every builder beat keeps its push clock until the packer uses it. A data
  // block is completed by the record beat that brings its last bit, or by
  // the trailer when it is partial.
  longint unsigned push_clock      [$];
  longint unsigned complete_clock  [$];  // full data blocks not yet sent
  longint unsigned event_bits_q;         // bits of the open event taken by the packer
  logic            item_used;
  logic            records_used;
  longint unsigned item_clock;

  typedef struct packed {
    logic            service;
    logic            flush;
    logic            trailer;
    longint unsigned complete;  // push clock of the beat that completes the block
  } output_t;

  output_t output_queue[$];  // blocks in the formatter's output register
  output_t entering;

  always_comb begin
    item_used    = item_valid_i && item_ready_i;
    records_used = item_used && item_kind_i == EVT_RECORDS;
    item_clock   = (push_clock.size() != 0) ? push_clock[0] : '0;
    entering     = '0;
    if (service_go_i) begin
      entering.service = 1'b1;
    end else if (packer_flush_i) begin
      entering.flush    = 1'b1;
      entering.complete = item_clock;
    end else if (packer_data_i) begin
      entering.complete = (complete_clock.size() != 0) ? complete_clock[0] : '0;
    end else begin
      entering.trailer  = item_kind_i == EVT_TRAILER;
      entering.complete = item_clock;
    end
  end

  // BLOCK FIFO
  typedef struct packed {
    logic            trailer;
    logic            after_flush;
    longint unsigned close;
  } stored_t;

  stored_t         stored_queue[$];
  longint unsigned close_mark  [$];  // event blocks written when each trailer was pushed
  longint unsigned close_clock [$];
  longint unsigned written_q;         // event blocks written
  logic            flush_before_q;
  logic            event_write;
  logic            write_early;
  logic            too_far_behind;
  logic            lane_early;
  logic            lane_phase_wrong;
  logic [7:0]      write_type;
  output_t         writing;
  stored_t         taking;
  longint unsigned write_bound;
  longint unsigned ahead;
  longint unsigned lane_bound;

  always_comb begin
    write_type = write_block_i.payload[BLOCK_W-1-:8];
    writing = (output_queue.size() != 0) ? output_queue[0] : '0;
    event_write = write_i && !writing.service;
    write_bound = writing.complete + FORMAT_LATENCY + ((writing.trailer && flush_before_q) ? 1 : 0);
    write_early = event_write && (output_queue.size() == 0 || clock_q < write_bound);
    ahead = (close_mark.size() != 0) ? written_q - close_mark[0] : '0;
    too_far_behind = event_write && writing.trailer &&
        (close_mark.size() == 0 || ahead > MAX_AHEAD);
    taking = (stored_queue.size() != 0) ? stored_queue[0] : '0;
    lane_bound = taking.close + FORMAT_LATENCY + LANE_LATENCY + (taking.after_flush ? 1 : 0);
    lane_early = take_i && taking.trailer && clock_q < lane_bound;
    lane_phase_wrong = take_i && 32'(phase_i) != 32'(fetch_lane_i) + 1;
  end

  longint unsigned blocks_checked;
  longint unsigned blocks_at_bound;
  longint unsigned trailers_after_flush_at_bound;
  longint unsigned trailers_checked;
  longint unsigned most_ahead;
  longint unsigned lane_trailers;
  longint unsigned lane_trailers_at_bound;
  longint unsigned lane_takes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_bits_q                  <= 0;
      written_q                     <= 0;
      flush_before_q                <= 1'b0;
      blocks_checked                <= 0;
      blocks_at_bound               <= 0;
      trailers_after_flush_at_bound <= 0;
      trailers_checked              <= 0;
      most_ahead                    <= 0;
      lane_trailers                 <= 0;
      lane_trailers_at_bound        <= 0;
      lane_takes                    <= 0;
      push_clock.delete();
      complete_clock.delete();
      output_queue.delete();
      stored_queue.delete();
      close_mark.delete();
      close_clock.delete();
    end else begin
      // formatter input and packer
      if (packer_data_i && !packer_flush_i && complete_clock.size() != 0) begin
        void'(complete_clock.pop_front());
      end
      if (records_used) begin
        longint unsigned bits_then;
        longint unsigned bits_now;
        bits_then = event_bits_q;
        bits_now  = event_bits_q + item_length_i;
        for (longint unsigned block = bits_then / BLOCK_W; block < bits_now / BLOCK_W; block++) begin
          complete_clock.push_back(item_clock);
        end
        event_bits_q <= bits_now;
      end
      if (packer_flush_i || (item_used && item_kind_i == EVT_TRAILER)) event_bits_q <= 0;
      if (item_used) void'(push_clock.pop_front());
      if (push_valid_i) push_clock.push_back(clock_q);
      if (enters_i) output_queue.push_back(entering);

      // block FIFO writes
      if (write_i) begin
        if (event_write) begin
          blocks_checked <= blocks_checked + 1;
          if (clock_q == write_bound) blocks_at_bound <= blocks_at_bound + 1;
          if (writing.trailer && flush_before_q && clock_q == write_bound) begin
            trailers_after_flush_at_bound <= trailers_after_flush_at_bound + 1;
          end
        end
        if (event_write && writing.trailer && close_mark.size() != 0) begin
          trailers_checked <= trailers_checked + 1;
          if (ahead > most_ahead) most_ahead <= ahead;
          void'(close_mark.pop_front());
        end
        stored_queue.push_back('{
            trailer: event_write && writing.trailer,
            after_flush: flush_before_q,
            close: (writing.trailer && close_clock.size() != 0) ? close_clock[0] : '0
        });
        if (event_write && writing.trailer && close_clock.size() != 0) begin
          void'(close_clock.pop_front());
        end
        flush_before_q <= writing.flush;
        void'(output_queue.pop_front());
      end

      // closes
      if (push_valid_i && push_kind_i == EVT_TRAILER) begin
        close_mark.push_back(written_q + longint'(event_write));
        close_clock.push_back(clock_q);
      end
      if (event_write) written_q <= written_q + 1;

      // lanes
      if (take_i) begin
        lane_takes <= lane_takes + 1;
        if (taking.trailer) begin
          lane_trailers <= lane_trailers + 1;
          if (clock_q == lane_bound) lane_trailers_at_bound <= lane_trailers_at_bound + 1;
        end
        void'(stored_queue.pop_front());
      end
    end
  end

  `OMR_ASSERT(a_formatter_latency, !write_early, clk_i, rst_ni)
  `OMR_ASSERT(a_blocks_ahead, !too_far_behind, clk_i, rst_ni)
  `OMR_ASSERT(a_close_before_lane, !lane_early, clk_i, rst_ni)
  `OMR_ASSERT(a_lane_phase, !lane_phase_wrong, clk_i, rst_ni)
  `OMR_ASSERT(a_item_bits,
              !(item_valid_i && item_kind_i == EVT_RECORDS) || item_length_i <= LENGTH_W'(MAX_ITEM_BITS),
              clk_i, rst_ni)
  `OMR_ASSERT(a_packer_bits, fill_i <= FILL_W'(MAX_FILL), clk_i, rst_ni)

  `OMR_COVER(c_tag_at_once, slot_checked && with_tag_i && release_clock[tag_i] + 2 == clock_q,
             clk_i, rst_ni)
  `OMR_COVER(c_token_at_bound, token_offered && clock_q == token_bound, clk_i, rst_ni)
  `OMR_COVER(c_block_at_bound, event_write && clock_q == write_bound, clk_i, rst_ni)

  final begin
    $display("%m: slots: %0d checked, %0d tags taken two clocks after their release, %0d refused one clock after, %0d slots after a descriptor take",
             slots_checked, tags_at_once, tags_refused, slots_after_take);
    $display("%m: columns: %0d records (%0d at the bound), %0d tokens (%0d at the bound)",
             records_checked, records_at_bound, tokens_checked, tokens_at_bound);
    $display("%m: closes: %0d tagged closes (%0d at the bound)", closes_checked, closes_at_bound);
    $display("%m: root: %0d beats with records (%0d at the bound), %0d tokens (%0d at the bound)",
             root_records, root_records_at_bound, root_tokens, root_tokens_at_bound);
    $display("%m: block FIFO: %0d event blocks (%0d at the bound, %0d trailers behind a partial block at it), %0d trailers with at most %0d event blocks ahead",
             blocks_checked, blocks_at_bound, trailers_after_flush_at_bound, trailers_checked,
             most_ahead);
    $display("%m: lanes: %0d takes, %0d trailers (%0d at the bound)", lane_takes, lane_trailers,
             lane_trailers_at_bound);
  end

endmodule

bind omr_periphery omr_readout_timing_check #(
    .CORE_ROWS(CORE_ROWS),
    .CORE_COLS(CORE_COLS),
    .NUM_TAGS (NUM_TAGS)
) u_readout_timing_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .phase_i        (phase),
    .issue_i        (u_trigger_manager.issue),
    .nearly_full_i  (u_trigger_manager.nearly_full),
    .grant_hold_i   (u_trigger_manager.grant_hold),
    .with_tag_i     (u_trigger_manager.with_tag),
    .tag_i          (u_trigger_manager.tag),
    .desc_push_i    (u_trigger_manager.push),
    .fifo_count_i   (u_trigger_manager.fifo_count),
    .desc_take_i    (desc_valid && desc_ready),
    .release_valid_i(release_valid),
    .release_tag_i  (release_tag),
    .col_valid_i    (col_valid_i),
    .col_word_i     (col_word_i),
    .col_ready_i    (col_ready_o),
    .column_flush_i (column_flush),
    .root_valid_i   (root_valid),
    .root_i         (root),
    .root_ready_i   (root_ready),
    .push_valid_i   (u_event_builder.push_valid),
    .push_kind_i    (u_event_builder.push_beat.kind),
    .push_timeout_i (u_event_builder.push_beat.trailer.timeout),
    .has_tag_i      (u_event_builder.control_q.has_tag),
    .event_tag_i    (u_event_builder.control_q.tag),
    .item_valid_i   (u_formatter.item_valid),
    .item_kind_i    (u_formatter.item_kind),
    .item_length_i  (u_formatter.item_length),
    .item_ready_i   (u_formatter.item_ready),
    .fill_i         (u_formatter.u_packer.fill_q),
    .packer_flush_i (u_formatter.u_packer.flush),
    .packer_data_i  (u_formatter.u_packer.send_data),
    .enters_i       (u_formatter.out_valid && u_formatter.out_ready),
    .service_go_i   (u_formatter.service_go),
    .write_i        (block_valid && block_ready),
    .write_block_i  (block),
    .take_i         (lane_block_valid && lane_block_ready),
    .fetch_lane_i   (u_lanes.fetch_lane)
);

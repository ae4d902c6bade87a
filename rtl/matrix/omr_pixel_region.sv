// Pixel region: four pixels sharing one latency buffer of hit entries.
`include "omr_assert.svh"

module omr_pixel_region
  import omr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 8
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  bcast_t                                    bcast_i,
    input  logic   [PIXELS_PER_REGION-1:0]            discriminator_i,
    input  logic   [PIXELS_PER_REGION-1:0]            enable_i,
    output logic   [PIXELS_PER_REGION-1:0]            sampled_o,
    input  logic   [            TAG_W-1:0]            read_tag_i,
    input  logic                                      read_active_i,
    output logic                                      tagged_o,
    output logic                                      readable_o,
    output logic   [PIXELS_PER_REGION-1:0]            hit_map_o,
    output logic   [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot_o,
    input  logic                                      read_i,
    output logic   [                  2:0]            lost_o,
    output logic                                      loss_o,
    output logic                                      match_o,
    output logic   [            TAG_W-1:0]            match_tag_o
);

  localparam int unsigned PIXELS = PIXELS_PER_REGION;
  localparam int unsigned INDEX_W = $clog2(BUFFER_DEPTH);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_WAITING,
    ENTRY_TRIGGERED
  } entry_state_e;

  typedef logic [PIXELS-1:0][TOT_W-1:0] tot_codes_t;

  typedef struct packed {
    entry_state_e       state;
    logic [STAMP_W-1:0] stamp;
    logic [PIXELS-1:0]  hit_map;
    logic [PIXELS-1:0]  counting;  // code not yet written
    logic [PIXELS-1:0]  adopted;   // moved in from the next crossing
    tot_codes_t         tot;
    logic [TAG_W-1:0]   tag;
    logic               linked;    // previous crossing's entry is still held
    logic [INDEX_W-1:0] previous;
  } entry_t;

  `OMR_ASSERT_INIT(a_buffer_depth, BUFFER_DEPTH >= 4 && BUFFER_DEPTH <= 16)

  // DISCRIMINATOR SAMPLER
  // Stage one loads in the clock of sample_strobe, which ends on the sampling
  // instant, and stage two in the clock after it, so stage two is settled
  // before the strobe takes it.
  logic              second_en_q;
  logic [PIXELS-1:0] sampled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_en_q <= 1'b0;
    end else begin
      second_en_q <= bcast_i.sample_strobe;
    end
  end

  omr_pixel_sampler #(
      .WIDTH(PIXELS)
  ) u_sampler (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .first_en_i (bcast_i.sample_strobe),
      .second_en_i(second_en_q),
      .d_i        (discriminator_i),
      .q_o        (sampled)
  );

  assign sampled_o = sampled;

  // PIXEL FRONT END
  logic       [PIXELS-1:0]            sample_q;
  logic       [PIXELS-1:0][TOT_W-1:0] count_q;
  logic       [PIXELS-1:0][TOT_W-1:0] count_d;
  logic       [PIXELS-1:0]            sample;
  logic       [PIXELS-1:0]            rising;
  logic       [PIXELS-1:0]            truncate;
  logic       [PIXELS-1:0]            finish;
  tot_codes_t                         code;
  logic       [ TOT_W-1:0]            limit;
  logic                               strobe;

  // The pixel configuration request on the broadcast is decoded by the core.
  logic                               unused_pixcfg;

  assign unused_pixcfg = ^bcast_i.pixcfg;
  assign strobe = bcast_i.bx_strobe;
  assign limit = (bcast_i.tot_limit == '0) ? TOT_OVERFLOW : bcast_i.tot_limit;
  assign sample = sampled & enable_i;
  assign rising = sample & ~sample_q;

  // A truncated pixel keeps a high sample, so sample_q alone holds off its next leading edge.
  always_comb begin
    for (int p = 0; p < PIXELS; p++) begin
      if (rising[p]) begin
        count_d[p] = TOT_W'(1);
      end else if (count_q[p] == TOT_OVERFLOW) begin
        count_d[p] = TOT_OVERFLOW;
      end else begin
        count_d[p] = count_q[p] + TOT_W'(1);
      end
      truncate[p] = sample[p] && (count_d[p] >= limit);
      code[p]     = sample[p] ? TOT_OVERFLOW : count_q[p];
      finish[p]   = strobe && (!sample[p] || truncate[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      count_q  <= '0;
    end else if (strobe) begin
      sample_q <= sample;
      for (int p = 0; p < PIXELS; p++) begin
        count_q[p] <= sample[p] ? count_d[p] : '0;
      end
    end
  end

  // ENTRY STATUS
  entry_t [BUFFER_DEPTH-1:0] entry_q;
  entry_t [BUFFER_DEPTH-1:0] entry_d;
  logic   [BUFFER_DEPTH-1:0] occupied;
  logic   [BUFFER_DEPTH-1:0] waiting;
  logic   [BUFFER_DEPTH-1:0] triggered;
  logic   [BUFFER_DEPTH-1:0] complete;

  always_comb begin
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      occupied[e]  = entry_q[e].state != ENTRY_FREE;
      waiting[e]   = entry_q[e].state == ENTRY_WAITING;
      triggered[e] = entry_q[e].state == ENTRY_TRIGGERED;
      complete[e]  = entry_q[e].counting == '0;
    end
  end

  // READOUT BY TAG
  logic [BUFFER_DEPTH-1:0] selected;
  logic [BUFFER_DEPTH-1:0] read_release;

  always_comb begin
    tagged_o   = 1'b0;
    readable_o = 1'b0;
    hit_map_o  = '0;
    tot_o      = '0;
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      selected[e] = read_active_i && triggered[e] && (entry_q[e].tag == read_tag_i);
      tagged_o    = tagged_o | selected[e];
      readable_o  = readable_o | (selected[e] && complete[e]);
      hit_map_o   = hit_map_o | (entry_q[e].hit_map & {PIXELS{selected[e]}});
      tot_o       = tot_o | (entry_q[e].tot & {PIXELS * TOT_W{selected[e]}});
    end
  end

  assign read_release = read_i ? selected : '0;

  // TRIGGER MATCH AND EXPIRY
  logic [BUFFER_DEPTH-1:0] trigger_hit;
  logic [BUFFER_DEPTH-1:0] expire_hit;

  // A trigger beats an expiry of the same entry on one clock, to avoid dropping a triggered crossing.
  // A trigger that meets a flush is ignored, as the column head drops its token.
  always_comb begin
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      trigger_hit[e] = bcast_i.trig_valid && !bcast_i.flush && waiting[e] &&
          (entry_q[e].stamp == bcast_i.trig_stamp);
      expire_hit[e] = bcast_i.expire_valid && waiting[e] &&
          (entry_q[e].stamp == bcast_i.expire_stamp) && !trigger_hit[e];
    end
  end

  // TIME-WALK ASSOCIATION
  logic       [BUFFER_DEPTH-1:0]             has_large;
  logic       [BUFFER_DEPTH-1:0][PIXELS-1:0] small_hits;
  logic       [BUFFER_DEPTH-1:0]             move_allowed;
  logic       [BUFFER_DEPTH-1:0][PIXELS-1:0] move_out;
  logic       [BUFFER_DEPTH-1:0][PIXELS-1:0] move_in;
  tot_codes_t [BUFFER_DEPTH-1:0]             tot_in;
  logic       [BUFFER_DEPTH-1:0]             emptied;
  logic       [       TOT_W-1:0]             threshold;

  assign threshold = bcast_i.tw_threshold;

  // A truncated hit holds the overflow code, so it is large whenever the threshold is below 15.
  // Adopted hits stay put, otherwise a chain of entries would pass one hit back two crossings.
  always_comb begin
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      has_large[e] = 1'b0;
      for (int p = 0; p < PIXELS; p++) begin
        small_hits[e][p] = entry_q[e].hit_map[p] && !entry_q[e].counting[p] &&
            !entry_q[e].adopted[p] && (entry_q[e].tot[p] <= threshold);
        has_large[e] = has_large[e] |
            (entry_q[e].hit_map[p] && !entry_q[e].counting[p] && (entry_q[e].tot[p] > threshold)) |
            (entry_q[e].counting[p] && (count_q[p] > threshold));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BUFFER_DEPTH; b++) begin
      move_allowed[b] = bcast_i.tw_enable && entry_q[b].linked && waiting[b] && !expire_hit[b] &&
          waiting[entry_q[b].previous] && has_large[entry_q[b].previous] &&
          !expire_hit[entry_q[b].previous];
      move_out[b] = move_allowed[b] ? small_hits[b] : '0;
      emptied[b] = (move_out[b] != '0) && ((entry_q[b].hit_map & ~move_out[b]) == '0);
    end
  end

  always_comb begin
    for (int a = 0; a < BUFFER_DEPTH; a++) begin
      move_in[a] = '0;
      tot_in[a]  = '0;
      for (int b = 0; b < BUFFER_DEPTH; b++) begin
        if (entry_q[b].previous == INDEX_W'(a)) begin
          move_in[a] = move_in[a] | move_out[b];
          for (int p = 0; p < PIXELS; p++) begin
            tot_in[a][p] = tot_in[a][p] | (entry_q[b].tot[p] & {TOT_W{move_out[b][p]}});
          end
        end
      end
    end
  end

  // RELEASE
  // A flush releases every triggered entry without a record. Waiting entries
  // keep their hits, codes and links.
  logic [BUFFER_DEPTH-1:0] flushed;
  logic [BUFFER_DEPTH-1:0] release_now;

  assign flushed = bcast_i.flush ? triggered : '0;
  assign release_now = expire_hit | read_release | emptied | flushed;

  // ALLOCATION
  logic [BUFFER_DEPTH-1:0] free;
  logic [BUFFER_DEPTH-1:0] allocate;
  logic [     INDEX_W-1:0] allocate_index;
  logic                    any_free;
  logic                    new_entry;
  logic                    last_valid_q;
  logic                    last_valid_d;
  logic [     INDEX_W-1:0] last_index_q;
  logic [     INDEX_W-1:0] last_index_d;
  logic                    last_kept;
  logic [             2:0] lost_d;
  logic [             2:0] lost_q;

  assign free = ~occupied;
  assign any_free = free != '0;
  assign new_entry = strobe && (rising != '0) && any_free;
  assign last_kept = last_valid_q && !release_now[last_index_q];

  // Lowest free entry. Entries released on this edge are taken from the next crossing on.
  always_comb begin
    allocate       = '0;
    allocate_index = '0;
    for (int e = BUFFER_DEPTH - 1; e >= 0; e--) begin
      if (free[e]) begin
        allocate       = '0;
        allocate[e]    = new_entry;
        allocate_index = INDEX_W'(e);
      end
    end
  end

  always_comb begin
    lost_d = '0;
    if (strobe && !any_free) begin
      for (int p = 0; p < PIXELS; p++) begin
        lost_d = lost_d + 3'(rising[p]);
      end
    end
  end

  always_comb begin
    last_valid_d = last_kept;
    last_index_d = last_index_q;
    if (strobe) begin
      last_valid_d = new_entry;
      last_index_d = allocate_index;
    end
  end

  // ENTRY UPDATE
  always_comb begin
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      entry_d[e] = entry_q[e];
      if (allocate[e]) begin
        entry_d[e].state    = ENTRY_WAITING;
        entry_d[e].stamp    = bcast_i.bx_stamp;
        entry_d[e].hit_map  = rising;
        entry_d[e].counting = rising & ~truncate;
        entry_d[e].adopted  = '0;
        entry_d[e].tag      = '0;
        entry_d[e].linked   = last_kept;
        entry_d[e].previous = last_index_q;
        for (int p = 0; p < PIXELS; p++) begin
          entry_d[e].tot[p] = (rising[p] && truncate[p]) ? TOT_OVERFLOW : '0;
        end
      end else if (release_now[e]) begin
        entry_d[e] = '0;
      end else begin
        for (int p = 0; p < PIXELS; p++) begin
          if (entry_q[e].counting[p] && finish[p]) begin
            entry_d[e].tot[p]      = code[p];
            entry_d[e].counting[p] = 1'b0;
          end
          if (move_out[e][p]) begin
            entry_d[e].tot[p] = '0;
          end
          entry_d[e].tot[p] = entry_d[e].tot[p] | tot_in[e][p];
        end
        entry_d[e].hit_map = (entry_q[e].hit_map & ~move_out[e]) | move_in[e];
        entry_d[e].adopted = entry_q[e].adopted | move_in[e];
        if (trigger_hit[e]) begin
          entry_d[e].state = ENTRY_TRIGGERED;
          entry_d[e].tag   = bcast_i.trig_tag;
        end
        if (release_now[entry_q[e].previous]) begin
          entry_d[e].linked = 1'b0;
        end
      end
    end
  end

  // REGISTERS
  logic match_d;

  assign match_d = (trigger_hit & ~release_now) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q      <= '0;
      last_valid_q <= 1'b0;
      last_index_q <= '0;
      lost_q       <= '0;
      match_o      <= 1'b0;
      match_tag_o  <= '0;
    end else begin
      entry_q      <= entry_d;
      last_valid_q <= last_valid_d;
      last_index_q <= last_index_d;
      lost_q       <= lost_d;
      match_o      <= match_d;
      if (match_d) begin
        match_tag_o <= bcast_i.trig_tag;
      end
    end
  end

  assign lost_o = lost_q;

  // LOSS BIT
  // Loaded on the strobe and held for the next crossing.
  logic loss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_q <= 1'b0;
    end else if (strobe) begin
      loss_q <= lost_d != '0;
    end
  end

  assign loss_o = loss_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic              stamp_clash;
  logic              tag_clash;
  logic              successor_clash;
  logic              counting_clash;
  logic              entry_malformed;
  logic              move_misplaced;
  logic [PIXELS-1:0] counting_any;

  always_comb begin
    stamp_clash     = 1'b0;
    tag_clash       = 1'b0;
    successor_clash = 1'b0;
    counting_clash  = 1'b0;
    entry_malformed = 1'b0;
    move_misplaced  = 1'b0;
    counting_any    = '0;
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      logic [BUFFER_DEPTH-1:0] successor;
      successor = '0;
      for (int j = 0; j < BUFFER_DEPTH; j++) begin
        if (j > i) begin
          stamp_clash = stamp_clash |
              (waiting[i] && waiting[j] && (entry_q[i].stamp == entry_q[j].stamp));
          tag_clash = tag_clash |
              (triggered[i] && triggered[j] && (entry_q[i].tag == entry_q[j].tag));
        end
        successor[j] = occupied[j] && entry_q[j].linked && (entry_q[j].previous == INDEX_W'(i));
      end
      successor_clash = successor_clash | ($countones(successor) > 1);
      counting_clash  = counting_clash | ((counting_any & entry_q[i].counting) != '0);
      counting_any    = counting_any | entry_q[i].counting;
      for (int p = 0; p < PIXELS; p++) begin
        entry_malformed = entry_malformed |
            ((!entry_q[i].hit_map[p] || entry_q[i].counting[p]) && (entry_q[i].tot[p] != '0));
      end
      entry_malformed = entry_malformed |
          ((entry_q[i].adopted & ~entry_q[i].hit_map) != '0) |
          ((entry_q[i].adopted & entry_q[i].counting) != '0) |
          (occupied[i] && (entry_q[i].hit_map == '0)) |
          (!occupied[i] && (entry_q[i] != '0));
      move_misplaced = move_misplaced | ((move_in[i] != '0) &&
          (!waiting[i] || release_now[i] || ((move_in[i] & entry_q[i].hit_map) != '0)));
    end
  end
`endif

  `OMR_ASSERT(a_stamp_unique_untriggered, !stamp_clash, clk_i, rst_ni)
  `OMR_ASSERT(a_tag_unique, !tag_clash, clk_i, rst_ni)
  `OMR_ASSERT(a_one_successor, !successor_clash, clk_i, rst_ni)
  `OMR_ASSERT(a_pixel_counts_once, !counting_clash, clk_i, rst_ni)
  `OMR_ASSERT(a_entry_well_formed, !entry_malformed, clk_i, rst_ni)
  `OMR_ASSERT(a_counting_pixel_high, (counting_any & ~sample_q) == '0, clk_i, rst_ni)
  `OMR_ASSERT(a_read_needs_entry, !read_i || tagged_o, clk_i, rst_ni)
  `OMR_ASSERT(a_move_into_held_entry, !move_misplaced, clk_i, rst_ni)
  `OMR_ASSERT(a_one_trigger_match, $onehot0(trigger_hit), clk_i, rst_ni)
  `OMR_ASSERT(a_one_expiry, $onehot0(expire_hit), clk_i, rst_ni)
  `OMR_ASSERT(a_flush_releases, bcast_i.flush |=> triggered == '0 && !tagged_o && !match_o, clk_i,
              rst_ni)
  `OMR_ASSERT(a_flush_keeps_waiting, bcast_i.flush |=> ($past(waiting & ~expire_hit & ~emptied)
                                     & ~waiting) == '0, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_outputs_known, {tagged_o, readable_o, lost_o, match_o}, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_loss_known, loss_o, clk_i, rst_ni)
  `OMR_ASSERT(a_loss_matches_count, strobe |=> loss_o == (lost_o != '0), clk_i, rst_ni)
  `OMR_ASSERT(a_loss_held, !strobe |=> $stable(loss_o) && lost_o == '0, clk_i, rst_ni)
  `OMR_ASSERT(a_sample_before_strobe, bcast_i.sample_strobe |-> ##2 strobe, clk_i, rst_ni)
  `OMR_ASSERT(a_second_stage_apart, !(second_en_q && (strobe || bcast_i.sample_strobe)), clk_i,
              rst_ni)
  `OMR_ASSERT(a_sample_held, !second_en_q |=> $stable(sampled_o), clk_i, rst_ni)

  // COVER POINTS
  logic [BUFFER_DEPTH-1:0] expire_counting;

  always_comb begin
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      expire_counting[e] = expire_hit[e] && (entry_q[e].counting != '0);
    end
  end

  `OMR_COVER(c_expire_while_counting, expire_counting != '0, clk_i, rst_ni)
  `OMR_COVER(c_edge_lost, lost_q != '0, clk_i, rst_ni)
  `OMR_COVER(c_loss_clears, loss_q && strobe && lost_d == '0, clk_i, rst_ni)

endmodule

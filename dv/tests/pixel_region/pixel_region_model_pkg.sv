// Clock-level reference model of one pixel region.
package pixel_region_model_pkg;

  localparam int PIXELS = 4;
  localparam int OVERFLOW = 15;

  // REGION INPUTS OF ONE CLOCK
  typedef struct {
    bit              strobe;
    int              stamp;
    bit              sample_strobe;
    bit              expire_valid;
    int              expire_stamp;
    bit              trig_valid;
    int              trig_stamp;
    int              trig_tag;
    bit              flush;
    int              tot_limit;
    bit              tw_enable;
    int              tw_threshold;
    bit [PIXELS-1:0] discriminator;
    bit [PIXELS-1:0] enable;
    bit              read_active;
    int              read_tag;
    bit              read;
  } region_step_t;

  typedef struct {
    int              id;
    int              stamp;
    bit              triggered;
    int              tag;
    bit [PIXELS-1:0] hit_map;
    bit [PIXELS-1:0] counting;
    bit [PIXELS-1:0] adopted;      // moved in from the next crossing
    int              tot[PIXELS];
    int              previous_id;  // entry of the crossing before, -1 for none
  } model_entry_t;

  typedef bit [PIXELS-1:0] pixel_bits_t;

  class region_model;
    int           depth;
    model_entry_t entries              [     $];
    int           next_id;
    int           last_id;

    // DISCRIMINATOR SAMPLER
    // Stage one takes the pin in the clock of the sample strobe, stage two
    // takes stage one in the clock after, and the strobe reads stage two.
    pixel_bits_t  stage_one;
    pixel_bits_t  stage_two;
    bit           second_due;

    // PIXEL STATE
    bit           last_sample          [PIXELS];
    bit           in_pulse             [PIXELS];
    bit           blocked              [PIXELS];
    int           count                [PIXELS];

    // SEEN ON THE NEXT CLOCK
    int           lost_next;
    bit           match_next;
    int           match_tag_next;
    bit           expired_now;
    string        error;

    // HELD FROM ONE STROBE TO THE NEXT
    bit           loss;

    // STATISTICS
    int           allocations;
    int           lost_total;
    int           expiries;
    int           trigger_matches;
    int           reads;
    int           moved_hits;
    int           association_releases;
    int           truncations;
    int           dropped_codes;
    int           flushes;
    int           flushed_entries;
    int           kept_by_flush;

    function new(int depth);
      this.depth = depth;
      next_id    = 0;
      last_id    = -1;
      loss       = 0;
      stage_one  = '0;
      stage_two  = '0;
      second_due = 0;
      for (int p = 0; p < PIXELS; p++) begin
        last_sample[p] = 0;
        in_pulse[p]    = 0;
        blocked[p]     = 0;
        count[p]       = 0;
      end
    endfunction

    function int find_id(int id);
      foreach (entries[i]) if (entries[i].id == id) return i;
      return -1;
    endfunction

    function int find_tagged(int tag);
      int found = -1;
      foreach (entries[i]) begin
        if (entries[i].triggered && entries[i].tag == tag) begin
          if (found >= 0) error = $sformatf("two entries hold tag %0d", tag);
          found = i;
        end
      end
      return found;
    endfunction

    function int find_untriggered(int stamp);
      int found = -1;
      foreach (entries[i]) begin
        if (!entries[i].triggered && entries[i].stamp == stamp) begin
          if (found >= 0) error = $sformatf("two untriggered entries hold stamp %0d", stamp);
          found = i;
        end
      end
      return found;
    endfunction

    function bit readable(int index);
      return entries[index].triggered && entries[index].counting == '0;
    endfunction

    // A hit is large once its count passed the threshold, or once its written code is above it.
    function bit is_large(model_entry_t entry, int threshold);
      for (int p = 0; p < PIXELS; p++) begin
        if (entry.hit_map[p] && entry.counting[p] && count[p] > threshold) return 1;
        if (entry.hit_map[p] && !entry.counting[p] && entry.tot[p] > threshold) return 1;
      end
      return 0;
    endfunction

    // Only the entry's own leading edges move, so no hit is passed back by two crossings.
    function bit [PIXELS-1:0] small_hits(model_entry_t entry, int threshold);
      bit [PIXELS-1:0] hits = '0;
      for (int p = 0; p < PIXELS; p++) begin
        hits[p] = entry.hit_map[p] && !entry.counting[p] && !entry.adopted[p] &&
            entry.tot[p] <= threshold;
      end
      return hits;
    endfunction

    // Every decision below reads the state before the clock edge (old) and writes entries.
    function void step(region_step_t in);
      model_entry_t              old           [ $];
      bit                        gone          [];
      bit           [PIXELS-1:0] sample;
      bit           [PIXELS-1:0] rising;
      bit           [PIXELS-1:0] immediate;
      int                        limit;
      int                        trigger_index;
      int                        expire_index;
      model_entry_t              fresh;
      bit                        have_fresh;

      old           = entries;
      gone          = new[old.size()];
      lost_next     = 0;
      match_next    = 0;
      expired_now   = 0;
      have_fresh    = 0;
      limit         = (in.tot_limit == 0) ? OVERFLOW : in.tot_limit;
      sample        = stage_two & in.enable;

      // TRIGGER MATCH AND EXPIRY
      // A trigger in the clock of a flush is ignored.
      trigger_index = (in.trig_valid && !in.flush) ? find_untriggered(in.trig_stamp) : -1;
      expire_index  = in.expire_valid ? find_untriggered(in.expire_stamp) : -1;
      if (expire_index >= 0 && expire_index == trigger_index) expire_index = -1;
      if (expire_index >= 0) begin
        gone[expire_index] = 1;
        expired_now = 1;
        expiries++;
      end

      // FLUSH
      // Every triggered entry goes without a record. Untriggered entries stay.
      if (in.flush) begin
        flushes++;
        foreach (old[i]) begin
          if (old[i].triggered) begin
            gone[i] = 1;
            flushed_entries++;
          end else begin
            kept_by_flush++;
          end
        end
      end

      // READOUT
      if (in.read) begin
        int index = in.read_active ? find_tagged(in.read_tag) : -1;
        if (index < 0) begin
          error = $sformatf("read of tag %0d with no triggered entry", in.read_tag);
        end else begin
          gone[index] = 1;
          reads++;
        end
      end

      // TIME-WALK ASSOCIATION
      if (in.tw_enable) begin
        foreach (old[b]) begin
          int              a;
          bit [PIXELS-1:0] moving;
          if (old[b].triggered || old[b].previous_id < 0) continue;
          a = find_id(old[b].previous_id);
          if (a < 0 || old[a].triggered) continue;
          if (a == expire_index || b == expire_index) continue;
          if (!is_large(old[a], in.tw_threshold)) continue;
          moving = small_hits(old[b], in.tw_threshold);
          if (moving == '0) continue;
          for (int p = 0; p < PIXELS; p++) begin
            if (moving[p]) begin
              if (old[a].hit_map[p]) error = $sformatf("pixel %0d moves onto a hit", p);
              entries[a].hit_map[p] = 1;
              entries[a].adopted[p] = 1;
              entries[a].tot[p]     = old[b].tot[p];
              entries[b].hit_map[p] = 0;
              entries[b].tot[p]     = 0;
              moved_hits++;
            end
          end
          if ((old[b].hit_map & ~moving) == '0) begin
            gone[b] = 1;
            association_releases++;
          end
        end
      end

      if (trigger_index >= 0 && !gone[trigger_index]) begin
        entries[trigger_index].triggered = 1;
        entries[trigger_index].tag       = in.trig_tag;
        match_next                       = 1;
        match_tag_next                   = in.trig_tag;
        trigger_matches++;
      end

      // PIXELS AT THE CROSSING STROBE
      if (in.strobe) begin
        rising    = '0;
        immediate = '0;
        loss      = 0;
        for (int p = 0; p < PIXELS; p++) begin
          int owner = -1;
          int code = -1;
          foreach (old[i]) if (old[i].counting[p]) owner = i;
          if (in_pulse[p]) begin
            if (!sample[p]) begin
              code = count[p];
              in_pulse[p] = 0;
            end else begin
              count[p]++;
              if (count[p] >= limit) begin
                code = OVERFLOW;
                in_pulse[p] = 0;
                blocked[p] = 1;
                truncations++;
              end
            end
          end else if (sample[p] && !last_sample[p] && !blocked[p]) begin
            rising[p] = 1;
            count[p]  = 1;
            if (limit <= 1) begin
              immediate[p] = 1;
              blocked[p]   = 1;
              truncations++;
            end else begin
              in_pulse[p] = 1;
            end
          end
          if (code >= 0) begin
            if (owner >= 0 && !gone[owner]) begin
              entries[owner].tot[p]      = code;
              entries[owner].counting[p] = 0;
            end else begin
              dropped_codes++;
            end
          end
          if (!sample[p]) blocked[p] = 0;
          last_sample[p] = sample[p];
        end

        // one entry per crossing, taken only from entries free before this clock
        if (rising != '0) begin
          if (old.size() < depth) begin
            int previous = (last_id >= 0) ? find_id(last_id) : -1;
            fresh.id          = next_id++;
            fresh.stamp       = in.stamp;
            fresh.triggered   = 0;
            fresh.tag         = 0;
            fresh.hit_map     = rising;
            fresh.counting    = rising & ~immediate;
            fresh.adopted     = '0;
            fresh.previous_id = (previous >= 0 && !gone[previous]) ? last_id : -1;
            for (int p = 0; p < PIXELS; p++) fresh.tot[p] = immediate[p] ? OVERFLOW : 0;
            have_fresh = 1;
            last_id    = fresh.id;
            allocations++;
          end else begin
            loss      = 1;
            lost_next = $countones(rising);
            lost_total += lost_next;
            last_id = -1;
          end
        end else begin
          last_id = -1;
        end
      end

      // RELEASE
      for (int i = old.size() - 1; i >= 0; i--) begin
        if (gone[i]) entries.delete(i);
      end
      if (have_fresh) entries.push_back(fresh);

      // SAMPLER STAGES
      if (second_due) stage_two = stage_one;
      if (in.sample_strobe) stage_one = in.discriminator;
      second_due = in.sample_strobe;
    endfunction

  endclass

endpackage

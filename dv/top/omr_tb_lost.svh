// LOST-HIT FLAG
localparam int OPEN_FLAG_PERCENT = 5;  // of the events checked, under buffer pressure only

// A latency write decided in crossing d reaches the trigger manager no earlier
// than phase 2 of d+1 and no later than the end of d+4, so the ring is set in
// a crossing w from d+1 to d+5. The issue slot of d+1 still reads the ring
// before the set, and that of d+5 after it.
localparam int LATENCY_SET_FIRST = 1;
localparam int LATENCY_SET_LAST = 5;
// A FRONTEND write decided in d can be seen by the issue slot of d+1, and is
// seen from d+5 on.
localparam int FRONTEND_SEEN_LAST = 5;
// pixel writes leave the enable of a pixel uncertain in this window
localparam int ENABLE_WINDOW_BEFORE = 1;
localparam int ENABLE_WINDOW_AFTER = 14;

typedef enum int {
  LOST_FORBIDDEN,
  LOST_REQUIRED,
  LOST_OPEN_CONFIG,  // depends on when a configuration write took effect
  LOST_OPEN_LOSS     // an edge that is read may or may not have found a free entry
} lost_pred_e;

function automatic lost_pred_e lost_either(lost_pred_e a, lost_pred_e b);
  if (a == LOST_REQUIRED || b == LOST_REQUIRED) return LOST_REQUIRED;
  if (a == LOST_FORBIDDEN && b == LOST_FORBIDDEN) return LOST_FORBIDDEN;
  return (a == LOST_OPEN_LOSS || b == LOST_OPEN_LOSS) ? LOST_OPEN_LOSS : LOST_OPEN_CONFIG;
endfunction

function automatic lost_pred_e lost_both(lost_pred_e a, lost_pred_e b);
  if (a == LOST_FORBIDDEN || b == LOST_FORBIDDEN) return LOST_FORBIDDEN;
  if (a == LOST_REQUIRED && b == LOST_REQUIRED) return LOST_REQUIRED;
  return (a == LOST_OPEN_LOSS || b == LOST_OPEN_LOSS) ? LOST_OPEN_LOSS : LOST_OPEN_CONFIG;
endfunction

class omr_lost_flag;
  omr_model model;
  int enable_writes[$];  // decisions of pixel writes that change the enable bit
  string why;  // cause of the latest required prediction

  // RUN BEING RECEIVED
  bit run_open;
  bit run_flag;
  bit run_split;  // an ECR or BCR lies inside, so the events may form two runs
  lost_pred_e run_pred;
  bit run_all_forbidden;
  int run_events;
  int run_bcid;
  int run_last_d;
  string run_name;
  string run_why;

  // RESULTS
  int flagged;
  int required;
  int forbidden;
  int open_loss;
  int open_config;
  int held_hits;  // possible losses that an event without the flag must hold
  lost_pred_e judged[int];  // by crossing, latest event
  int open_causes;  // OPEN_* mask behind the latest prediction
  int cause_events[int];  // open lost flags by OPEN_* mask
  int open_flagged;  // open lost flags that the chip set

  function new(omr_model model_in);
    model = model_in;
    restart();
  endfunction

  function void restart();
    close_run();
    enable_writes.delete();
    judged.delete();
  endfunction

  function void pixel_written(int data, int d);
    if (data[0] && model.regs[REG_PIX_FIELDS][9]) enable_writes.push_back(d);
  endfunction

  // RING BITS
  function bit enable_uncertain(int x);
    foreach (enable_writes[i]) if (x >= enable_writes[i] - ENABLE_WINDOW_BEFORE && x <= enable_writes[i] + ENABLE_WINDOW_AFTER) return 1;
    return 0;
  endfunction

  function lost_pred_e crossing_loss(int x);
    lost_pred_e result = LOST_FORBIDDEN;
    if (!model.entries_at.exists(x)) return result;
    foreach (model.entries_at[x][i]) model.resolve_region(model.entries_at[x][i].region, x);
    foreach (model.entries_at[x][i]) begin
      omr_entry entry = model.entries_at[x][i];
      if (entry.alloc == 1) continue;
      if (entry.alloc == 0 && !enable_uncertain(x)) begin
        why = $sformatf("an edge of crossing %0d in region %0d found no free entry", x, entry.region);
        return LOST_REQUIRED;
      end
      if (entry.alloc == 2) open_causes |= entry.open_causes;
      result = lost_either(result, (entry.alloc == 0) ? LOST_OPEN_CONFIG : LOST_OPEN_LOSS);
    end
    return result;
  endfunction

  // Every bit of a crossing up to w-4 stays set after a write that changes
  // the latency in crossing w.
  function lost_pred_e latency_forced(int x, int issue);
    lost_pred_e result = LOST_FORBIDDEN;
    for (int i = 1; i < model.latency_hist.size(); i++) begin
      int d = model.latency_hist[i].crossing;
      if (model.latency_hist[i].value == model.latency_hist[i-1].value) continue;
      if (issue <= d + LATENCY_SET_FIRST || x > d + LATENCY_SET_LAST - 4) continue;
      if (issue >= d + LATENCY_SET_LAST && x <= d + LATENCY_SET_FIRST - 4) begin
        why = $sformatf("the latency write decided in crossing %0d set the bit of crossing %0d", d, x);
        return LOST_REQUIRED;
      end
      result = LOST_OPEN_CONFIG;
    end
    return result;
  endfunction

  function lost_pred_e ring_bit(int x, int issue);
    if (x < 0) begin
      why = $sformatf("crossing %0d lies before the reset", x);
      return LOST_REQUIRED;
    end
    return lost_either(latency_forced(x, issue), crossing_loss(x));
  endfunction

  function lost_pred_e tw_at(int issue);
    int value = (model.history_at(model.frontend_hist, issue - FRONTEND_SEEN_LAST) >> 4) & 1;
    foreach (model.frontend_hist[i]) begin
      history_t item = model.frontend_hist[i];
      if (item.crossing > issue - FRONTEND_SEEN_LAST && item.crossing < issue && ((item.value >> 4) & 1) != value) return LOST_OPEN_CONFIG;
    end
    return value ? LOST_REQUIRED : LOST_FORBIDDEN;
  endfunction

  // PREDICTION
  // The descriptor of crossing n takes bit n, or'ed with bit n+1 while
  // tw_enable is set at the issue slot. A trigger decided close to a latency
  // write is judged under every latency it may have met.
  function void latency_candidates(omr_exp_event item, ref int values[$]);
    values.delete();
    if (!item.latency_fuzzy) begin
      values.push_back(item.latency);
      return;
    end
    values.push_back(model.history_at(model.latency_hist, item.d - 6));
    foreach (model.latency_hist[i]) begin
      int value = model.latency_hist[i].value;
      bit known = 0;
      if (model.latency_hist[i].crossing <= item.d - 6 || model.latency_hist[i].crossing > item.d + 1) continue;
      foreach (values[j]) if (values[j] == value) known = 1;
      if (!known) values.push_back(value);
    end
  endfunction

  function lost_pred_e predict(omr_exp_event item);
    int issue = item.issue_lb / PHASES;
    int latencies[$];
    lost_pred_e result;
    string first_why = "";
    open_causes = 0;
    latency_candidates(item, latencies);
    foreach (latencies[i]) begin
      int n = item.c - latencies[i] + item.k;
      lost_pred_e own;
      lost_pred_e next;
      lost_pred_e one;
      string own_why;
      why = "";
      own = ring_bit(n, issue);
      own_why = why;
      next = lost_both(tw_at(issue), ring_bit(n + 1, issue));
      one = lost_either(own, next);
      if (own == LOST_REQUIRED) why = own_why;
      else if (next == LOST_REQUIRED) why = {why, ", read through tw_enable"};
      if (i == 0) begin
        result = one;
        first_why = why;
      end else if (one != result) result = (one == LOST_OPEN_LOSS && result == LOST_OPEN_LOSS) ? LOST_OPEN_LOSS : LOST_OPEN_CONFIG;
    end
    why = first_why;
    return result;
  endfunction

  // CHECKS
  function void count(lost_pred_e pred, int events);
    case (pred)
      LOST_REQUIRED: required += events;
      LOST_FORBIDDEN: forbidden += events;
      LOST_OPEN_LOSS: begin
        open_loss += events;
        cause_events[open_causes] += events;
      end
      default: open_config += events;
    endcase
  endfunction

  function void judge(lost_pred_e pred, bit flag, string name, string cause);
    if (pred == LOST_REQUIRED) omr_log::check(flag, $sformatf("%s: no lost flag, although %s", name, cause));
    if (pred == LOST_FORBIDDEN) omr_log::check(!flag, $sformatf("%s: lost flag, although no edge it reads can have been lost", name));
  endfunction

  function void check_event(omr_exp_event item, omr_rx_event event_in, string name);
    lost_pred_e pred = predict(item);
    if (event_in.lost) flagged++;
    judged[item.n] = pred;
    if (event_in.coalesced) join_run(item, event_in, pred, name);
    else begin
      close_run();
      if (pred == LOST_OPEN_LOSS && event_in.lost) open_flagged++;
      count(pred, 1);
      judge(pred, event_in.lost, name, why);
    end
    check_held_hits(item, event_in, name);
  endfunction

  // Every event of a run carries the OR of the flags of all its events.
  function void join_run(omr_exp_event item, omr_rx_event event_in, lost_pred_e pred, string name);
    if (run_open && event_in.bcid == run_bcid) begin
      foreach (model.ecr_decisions[i]) if (model.ecr_decisions[i] > run_last_d && model.ecr_decisions[i] < item.d) run_split = 1;
      if (!run_split) omr_log::check(event_in.lost == run_flag, $sformatf("%s: lost flag %0d, the earlier events of its run carry %0d", name, event_in.lost, run_flag));
      if (pred == LOST_REQUIRED && run_pred != LOST_REQUIRED) run_why = why;
      run_pred = lost_either(run_pred, pred);
      run_all_forbidden &= (pred == LOST_FORBIDDEN);
      run_events++;
      run_last_d = item.d;
      return;
    end
    close_run();
    run_open = 1;
    run_flag = event_in.lost;
    run_split = 0;
    run_pred = pred;
    run_all_forbidden = (pred == LOST_FORBIDDEN);
    run_events = 1;
    run_bcid = event_in.bcid;
    run_last_d = item.d;
    run_name = name;
    run_why = why;
  endfunction

  function void close_run();
    lost_pred_e pred;
    if (!run_open) return;
    run_open = 0;
    pred = run_split ? (run_all_forbidden ? LOST_FORBIDDEN : LOST_OPEN_CONFIG) : run_pred;
    if (pred == LOST_OPEN_LOSS && run_flag) open_flagged += run_events;
    count(pred, run_events);
    judge(pred, run_flag, $sformatf("run of %0d events from %s", run_events, run_name), run_why);
  endfunction

  // An event without lost, truncated, timeout or empty lost no edge of its
  // crossing, so it must hold the hits the model left as possible losses.
  function void check_held_hits(omr_exp_event item, omr_rx_event event_in, string name);
    if (event_in.lost || event_in.truncated || event_in.timeout || event_in.empty) return;
    if (item.latency_fuzzy || item.fuzzy || !model.entries_at.exists(item.n)) return;
    foreach (model.entries_at[item.n][i]) begin
      omr_entry entry = model.entries_at[item.n][i];
      if (entry.alloc != 2 || !entry.triggered || entry.trig_l1id != item.l1id || entry.assoc == 1) continue;
      if (item.issue_ub > model.expiry_launch(entry.m, 0)) continue;
      foreach (entry.hits[j]) begin
        omr_hit hit = entry.hits[j];
        if (hit.moved != 0 || hit.fuzzy) continue;
        held_hits++;
        omr_log::check(hit.seen > 0, $sformatf("%s: missing hit at row %0d column %0d (edge in %0d), a possible loss, although the event has no lost flag",
                                               name, hit.row, hit.col, hit.m));
      end
    end
  endfunction

  function void summary(int events_checked, bit buffer_pressure);
    int allowed = buffer_pressure ? events_checked * OPEN_FLAG_PERCENT / 100 : 0;
    close_run();
    $display("summary: lost flags, %0d set, %0d required, %0d forbidden, %0d open after configuration writes, %0d possible losses held by events without the flag",
             flagged, required, forbidden, open_config, held_hits);
    $display("summary: uncertain outcomes, %0d open lost flags (bound %0d, buffer pressure %0d)", open_loss, allowed, buffer_pressure);
    $display("summary: open lost flags by the window that left them open, %s; %0d of them set", omr_model::cause_text(cause_events), open_flagged);
    omr_log::check(open_loss <= allowed,
                   $sformatf("uncertain outcomes: %0d lost flags neither required nor forbidden against %0d events checked, bound %0d", open_loss,
                             events_checked, allowed));
  endfunction
endclass

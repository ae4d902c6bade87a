Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and saw only the requirements and the plan. A second reading of the plan
added cases R2-1 to R2-5. The plan for protecting the token path against upsets
was reviewed the same way before its RTL, by a reviewer who saw the
requirements, the specification and the plan, and added cases R3-1 to R3-10.
The lost-hit flag was reviewed before its RTL by a reviewer who had no part in
it and read the requirements, the plan and the specification, which added cases
LF-1 to LF-5. The two-stage discriminator sampler, the token hand-over that
takes a token only while none is held, and the port budgets taken from where
the launching flops sit were reviewed before their RTL by one reviewer who
read the requirements and the plan, which added cases SB-1 to SB-3. The
plan for the long wires of the periphery strip, the strip's clock and the
layout's limits was reviewed before its RTL and set-up in the same way,
which added cases LW-1 to LW-4.
Faults found later, during design and test, are added as D rows. Each row gives
the failing case, its severity, the fix now in the design and the test or run
that covers it. A named test is a folder of the test directory and runs in
``make test``, unless the row says otherwise. A named run is one of
``make perf``, ``make synth``, ``make pnr`` or ``make gate`` with its figures
in the performance note or the verification plan, or one of ``make lint``,
``make elab`` and ``make formal``, which run in CI. A row names the RTL a run
was made on when it is not the present one, and a row that rests on a reading
of the RTL or a check by hand says so. A covering test that is not yet
built, or that fails, also stands in the known-issues list, and so does any
part of a finding that no test or run covers.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A trigger reaches a region and the column head in the same cycle. The
       tag is written two cycles later, after the head has injected the token
       and the top core has passed it, so the hit misses its event, never
       expires and is read into a later event that reuses the tag.
     - data corruption
     - The head injects a token no earlier than ``TOKEN_DELAY`` clocks after
       the broadcast, longer than the match latency. Each core asserts that no
       entry takes tag T after it passed token T.
     - ``omr_core_readout`` assertion ``a_no_match_after_token`` in every test
       that builds the matrix, ``column``, ``formal_sva_column_head`` and the
       head proofs of ``make formal`` (no token before ``TOKEN_DELAY``),
       ``top_dr1`` (hits in the top core row in
       bursts, a trigger in every crossing), ``top_dr1_tags_dry`` (the same
       storm unbroken, with the output behind and the tag pool dry, failing
       its open-outcome limits and listed in the known issues)
   * - DR-2
     - A large hit at crossing t and a small one beside it at t+1. The small
       hit ends first, while the large hit's ToT is not yet written, so a rule
       that waits for both codes never associates them.
     - hit loss
     - The move is decided in the crossing by which the later hit is known
       small and the earlier one known large, counting or not.
     - ``pixel_region`` (every ToT pair around the threshold), ``top_dr2``
   * - DR-3
     - At 500 crossings of latency a triggered entry still waiting for its
       token meets a new entry with the same 9-bit stamp, and stamp lookups
       see two entries.
     - data corruption
     - Match, expiry and association consider untriggered entries only, and
       the previous crossing's entry is tracked by index.
     - ``pixel_region`` (stamp reuse 512 crossings after an unread triggered
       entry), ``top_dr3``
   * - DR-4
     - Records carry no column, so addresses cannot be delta coded and the
       duplicate check drops a real record at a column boundary.
     - data loss
     - The end-of-column FIFO writes the column index into every record. The
       duplicate compare uses column, core row and region.
     - ``merge_tree``, ``merge_tree_28``, ``merge_tree_56`` (equal core row and
       region in adjacent columns)
   * - DR-5
     - With a short latency a low region is still counting when a higher one
       is readable, so records leave out of order and deltas go negative.
     - wrong addresses
     - The core emits strictly in region order and waits at the lowest tagged
       entry that is not readable.
     - ``column`` (long ToT in a low region, short in a higher one),
       ``top_dr5``
   * - DR-6
     - A bit dropped inside a trigger's pattern symbol gives a rotation that is
       often another valid pattern, so the trigger fires for the wrong
       crossings.
     - data corruption
     - Type and data symbols alternate along every rotation cycle, so a slip
       gives an invalid or wrong-class symbol. An invalid frame aborts a partial
       command and a run of them drops lock.
     - ``cmd_decoder`` (drop and repeat at every bit of a trigger and a
       register-write frame), ``top_cmd_slip``
   * - DR-7
     - Latency lowered from 400 to 100. The expiry stamp jumps, entries in the
       skipped range stay, and a later trigger with the same stamp tags a stale
       entry.
     - data corruption
     - A lowered latency sweeps the skipped stamps one per clock. A raised one
       pauses expiry until the window catches up.
     - ``trigger_manager`` (latency changes under traffic, expiry stamp
       sequence), ``pixel_region`` (sweeps), ``top_dr7``
   * - DR-8
     - Event-order FIFO full and triggers coalesced, then ECR. The next trigger
       is counted into the same entry and numbered wrongly. BCR corrupts the
       coalesced BCIDs the same way.
     - data corruption
     - Run entries (first L1ID, first BCID, count) with every expanded event
       flagged. ECR and BCR close the open run.
     - ``trigger_manager`` (ECR and BCR with the FIFO full, all tags in
       flight), ``top_dr8`` and ``top_ecr_tags``, ``top_ecr_tags_flood`` (ECR
       with every tag in flight under random hits that fill regions, failing
       its open-outcome limits and listed in the known issues)
   * - DR-9
     - An upset in a column-head pointer skips a token, or a triggered entry
       sticks at counting. The event builder waits forever and every later
       event is empty.
     - hang
     - Column-head pointers and core token state are triplicated. A core reads
       an entry flagged stale after ``STALE_WAIT`` crossings. A watchdog flags
       an event that does not close.
     - ``column`` (upsets in head pointers and token state, stale read),
       ``pixel_region`` (stale read of a counting entry), ``trigger_manager``
       and ``cmd_decoder`` (upsets), ``event_builder`` (watchdog),
       ``top_seu`` (head pointers, tag queue and delay line),
       ``top_watchdog``. No top-level test holds a discriminator high past
       ``STALE_WAIT``, and the core token state is flipped in unit tests
       only (known issues).
   * - DR-10
     - A 64 x 64 matrix carries 1/42 of the chip's data, so link load, latency
       and the 1.5 times load would pass there untested.
     - target unmeasured
     - Link, latency and 1.5x targets run on the full-size periphery with a
       matrix model at the column interface, calibrated against the RTL
       columns. Region targets run on RTL regions and on the RTL chip.
     - ``make perf``, not in CI. ``tb_perf_link`` runs ``design`` and
       ``raised`` at full size on the present RTL, with the column delay
       calibrated by the ``tb_perf_top`` run ``design_48x2`` of the same RTL,
       which has all its 20,000 triggers there (ten segments started by hand
       from the binary of ``make perf``). The region targets come from
       ``tb_perf_buffer`` (a model, no RTL), from ``tb_perf_region`` on the
       RTL with the lost-hit flag, before the sampler, and from the
       ``tb_perf_top`` runs ``design_8x8`` and ``raised_8x8`` of the present
       RTL (20,000 triggers each). At 192 x 224 only the short one-lane run
       at 1.5 times the rate was made (500 triggers, present RTL), so the
       region targets have no cross-check there at the design point (known
       issues).
   * - R2-1
     - Association by index after the earlier entry was released and its slot
       reused: a small hit moves into an unrelated later crossing.
     - data corruption
     - Releasing an entry cuts every association link that points to it.
     - ``pixel_region`` (the reuse sequence of the case)
   * - R2-2
     - An upset clears the valid bit of a token in a column bus stage. That
       column then delivers the next tag while the others deliver T, the event
       never closes properly and tags run out.
     - hang
     - Every flop that carries a token or its tag, from the column head to the
       event builder, is triplicated and counted in ``SEU_LOGIC``. Two upsets
       in the copies of one bit are left to the watchdog recovery, which ends
       the broken event and flushes the readout.
     - ``token_upset`` (one flip of every protected kind), ``column``,
       ``top_seu``, ``top_token_loss``
   * - R2-3
     - Synthesis merges the three copies of a triplicated register, which have
       identical inputs, and the voter becomes a wire.
     - upset unprotected
     - Each copy is a module kept through synthesis. ``make elab`` counts the
       copies after optimisation.
     - ``make elab`` (copies counted after flattening and optimisation, in
       CI), ``make synth`` (three copies of every group in each netlist,
       1,239 groups in the periphery), ``make gate`` (``gate_upset`` flips
       one copy of each of the 1,239 groups, the periphery's broadcast
       register among them, on the periphery netlist with the registered
       matrix boundary, verification plan, section Gate level).
   * - R2-4
     - The expiry sweep moves one stamp per clock while regions look once per
       crossing, so swept stamps are missed and stale hits take a later tag.
     - data corruption
     - Regions compare the expiry stamp on every clock.
     - ``pixel_region`` (latency reduction with entries at all eight sweep
       phases), ``trigger_manager``
   * - R2-5
     - A slip inside a data symbol can give another valid data symbol, and the
       frame executes with the wrong tag or data before the next frame shows
       the slip.
     - data corruption
     - A frame executes only once the next frame's type symbol is valid.
       Otherwise it is dropped and counted. The delay is inside the expiry
       margin.
     - ``cmd_decoder`` (all 214 slips that turn a data symbol into another
       valid one)
   * - R3-1
     - The first plan's sweep token of a tag retired after a second timeout is
       never published, so it blocks its column FIFO for ever and every later
       event times out.
     - hang
     - The sweep design was not adopted. A timeout flushes every triggered
       entry, queue, FIFO and merge node instead, so no word waits for a tag
       that is never published.
     - ``top_token_loss``, ``top_watchdog``, ``column``, ``matrix``
   * - R3-2
     - A watchdog limit shorter than the drain time of a healthy event times it
       out, and under the first plan retires tags until none is left.
     - hang
     - With the flush a short limit costs the data of the flushed events,
       counted in ``WATCHDOG_EVENTS``, but never a tag. The specification says
       so.
     - ``top_watchdog`` (short limit under dense traffic), ``event_builder``
   * - R3-3
     - An upset in the event builder's copy of the descriptor tag releases a
       tag that is still in flight, and its token then reads entries of a later
       event.
     - data corruption
     - The descriptor copy is part of the builder's triplicated control state,
       and the release pulse and released tag are triplicated too.
     - ``event_builder`` (flips in every copy of the control state, which
       holds the descriptor tag), ``token_upset`` (release register flips),
       ``top_seu``
   * - R3-4
     - A SEC-DED decoder on the column stage drops a double-error word by
       pulling valid low, which adds a path across two cores and breaks the
       valid rule of the column interface.
     - timing, protocol
     - The token path is triplicated instead. Valid and ready stay flop outputs
       behind one vote.
     - ``column`` and ``token_upset`` (valid held until ready asserted at
       every stage, under upsets), and ``make lint`` in CI (whole top at
       2 x 2 cores)
   * - R3-5
     - A correction reported by a read-port decoder on every clock a corrected
       word waits makes ``SEU_LOGIC`` count one upset hundreds of times.
     - counter error
     - Every copy is rewritten from the vote each clock, so an upset disagrees
       for exactly one clock and counts once.
     - ``token_upset`` (count moves by exactly one per flip), ``top_seu``
   * - R3-6
     - A flush that reaches the upper merge nodes one clock before the lower
       ones lets a beat of the timed-out tag into the next event.
     - data corruption
     - The periphery copy of the flush is delayed to the same depth as the
       spine, so every FIFO and node clears on the same clock. The periphery
       checks that its copy lags the spine by exactly the broadcast latency.
     - ``merge_tree`` (flush with every FIFO and node in flight, one flush
       signal for all of them), and the periphery assertions
       ``a_flush_depth`` and ``a_flush_together`` in every top-level test,
       which ``top_token_loss`` and ``top_watchdog`` drive through
       recoveries.
   * - R3-7
     - Two upsets in one protected word lose a record or token without any
       count.
     - hit loss
     - Two upsets in the copies of one bit within one clock are not corrected.
       The event they break is ended by its watchdog or by the next word of
       another tag, flagged and counted in ``WATCHDOG_EVENTS``.
     - ``top_token_loss``
   * - R3-8
     - A tag held after a timeout while its entries are swept makes the
       reference model expect hits or free tags that the chip cannot give.
     - test error
     - The flush closes every pending descriptor and blocks the pool for a
       stated number of clocks, and the specification gives the events that may
       lose hits.
     - ``top_token_loss``, ``top_watchdog``, ``event_builder``
   * - R3-9
     - Sweep descriptors of the first plan take event-order FIFO entries from
       the run reserve, so ECR and BCR closures wait.
     - protocol
     - The flush closes descriptors by a count taken at the timeout and uses no
       FIFO entry.
     - ``event_builder`` (run entries and triggers during the recovery),
       ``trigger_manager``
   * - R3-10
     - An upset in the trigger tag or stamp of a spine station or core
       broadcast register tags the wrong entry, which can put a hit into a
       later event or leak an entry.
     - data corruption
     - The timing fields of the broadcast, the trigger fields and ``flush``
       among them, are triplicated in every register from the trigger manager
       to the regions: edge stations, column pads, column spine stations and
       delay registers, and the broadcast registers of every core and column
       head. One wrapper holds the field split for all of them.
     - ``bcast_upset``, ``column_bcast_upset``, ``top_seu`` (edge spine
       stations and column pads), ``top_seu_bcast`` (each copy of the
       periphery's broadcast register, the first broadcast stage since the
       registered matrix boundary, at the strobe, sample and trigger clocks
       and in quiet clocks).
   * - D-1
     - ECR with data value 1 is the sync frame rotated by nine bits, so a
       stream of such frames can lock a searching decoder at a wrong alignment.
     - loss of lock
     - The sync symbol moved to a type symbol whose frame is no rotation of any
       valid frame and appears in no window across two valid frames. The symbol
       generator checks the property.
     - ``cmd_decoder`` (every window of two valid frames at its offset, with
       ``lock_syncs`` of one), ``tbmodels``
   * - D-2
     - An event of 4096 or more records cannot be decoded, because the trailer
       count is 12 bits and an event limit of zero means no limit.
     - data loss
     - The trailer count is 16 bits. The largest matrix gives at most 43,008
       records per event, so every event fits.
     - ``event_builder`` (4100 and 43,008 records, limits N-1, N and N+1),
       ``formatter`` (one event of 43,008 records), ``top_event_limit``
       (600 records). ``top_large_event`` (4500 records at 192 x 224) runs
       in ``make test-top`` only, which was not run in this landing.
   * - D-3
     - After one lost root token the next root token closes the open event
       whatever its tag, so every later event holds the hits of the event
       after it until a chip reset.
     - data corruption
     - A record or root token of another tag is not put in the open event. It
       ends the event as a timeout with ``tag_error`` and starts the watchdog
       recovery. The tags in the merge tree are triplicated, so one upset
       cannot end an event this way.
     - ``event_builder`` (tag-mismatched beats, second record of a beat),
       ``top_token_loss``
   * - D-4
     - A core's column ready for a token word followed ``up_valid_i`` and the
       token flag of ``up_word_i``, which come from the stage of the core
       above, so a combinational path entered the core at one port and left
       it at another, crossing two hardened boundaries. The core's first
       complete route missed setup by 57 ps on it, and the plan forbids it.
     - timing, path timed only by two port budgets
     - The ready is no token held and room in the skid buffer for every
       word, from the core's own flops, and a token is taken when it is
       offered and the ready is high. ``make synth`` now fails the core, the
       matrix and the periphery if any input port reaches an output port.
     - ``column``, ``column_cores``, ``core`` (ready against the bench's own
       count of stage words and held token every clock), ``column_handover``
       (a token behind a held one into a full stage), ``token_upset``,
       ``matrix_small``, task ``fair2`` of ``make formal`` and
       ``formal_sva_column_drain`` (the ready as a function of hold and skid
       state, take within 11 clocks), the mutants T08 and T09, and the port
       check of ``make synth`` (no path in the core, the matrix at 8 x 8
       cores or the periphery, and a planted feed-through found, performance
       note). The core's layout on this RTL had not finished when this
       landing closed (known issues).
   * - D-5
     - The discriminator inputs were a false path, so nothing bounded the
       wire from a pixel's pin to its first sampler stage, and the
       specification's sampling instant could drift by that delay.
     - timing, sampling instant unbounded
     - The specification gives a tolerance of 800 ps for the sampling
       instant. The SDC bounds the wire at 200 ps inside the pixel region and
       600 ps from the core's pins to the region's pins, without clock
       latency, and leaves hold on the pins untimed because they are
       asynchronous.
     - ``make pnr`` of the pixel region (``WC sampling`` +122 ps, BC
       +162 ps, performance note, section Layout). The core's layout had not
       finished when this landing closed (known issues).
   * - LF-1
     - A region holds seven entries. A large hit takes the last one in crossing
       n, and its small time-walk partner arrives in n+1, finds no entry and is
       lost. Event n reads the loss of n only, carries no flag and misses the
       hit it would have held after association.
     - incomplete event without flag
     - While association is on, event n is flagged when the loss bit of n or
       of n+1 is set.
     - ``top_lf1``, ``trigger_manager`` (association on and off), and the
       flag check of the scoreboard in every top-level test
   * - LF-2
     - The latency is raised from 16 to 500. A trigger decided just after the
       write names a crossing whose entries already expired, so the event is
       empty without a flag. Raising by a few crossings triggers some crossings
       twice, and lowering names stamps that the expiry sweep released.
     - incomplete event without flag
     - A write that changes the latency sets every bit of the ring, and so
       does reset. Later crossings overwrite their own bits.
     - ``top_lf2``, ``trigger_manager`` (raise, lower, same value, reset)
   * - LF-3
     - The 1.5x load runs on the periphery with a matrix model that has no
       regions, so the flag is always zero there, and at 64 x 64 the link is
       too lightly loaded for any entry to wait on the drain.
     - target judged where it cannot fail
     - The flag is checked by the scoreboard on every event of every
       top-level test, and the 1.5x figures of the regions come from the RTL
       chip, with one run at 192 x 224 on one lane, which loads the link as
       the full chip loads four.
     - ``top_buffer_fill`` and the flag check in every top-level test.
       ``make perf`` section ``top`` runs ``raised_8x8`` (20,000 triggers)
       and ``one_lane_24x28`` of ``tb_perf_top`` with the flag check
       (performance note). On the present RTL ``raised_8x8`` ran 20,000
       triggers and ``one_lane_24x28`` 500, every event that missed a hit
       flagged in both.
   * - LF-4
     - The flag makes a region overflow visible but does not turn it into a
       truncation, so claiming the 1.5x clause met because losses are flagged
       would rewrite the target.
     - target claimed by reading
     - The strict reading stays a missed target with its measured figure, and
       the flag is reported as what it is.
     - known-issues entry with the region overflow at 1.5 times the rate,
       measured by ``make perf`` (``tb_perf_buffer`` run ``raised``, and the
       ``tb_perf_top`` run ``raised_8x8`` on the RTL with the lost-hit flag,
       before the sampler, the token hand-over and the registered matrix
       boundary)
   * - LF-5
     - An upset of one ring bit, or of the loss bit in a region, core, column
       or edge register, can clear the flag of an event that misses a hit.
     - incomplete event without flag, rare
     - Accepted, because the bit is data and not triplicated. The
       specification states it.
     - No test or run. The case is accepted and stated in the specification
       (section Lost-hit flag) and in the known issues.
   * - SB-1
     - One constraint file serves both corners. A minimum input delay written
       as the core's measured insertion delay (about 550 ps at the slow
       corner) hides about 200 ps of hold violation on every neighbour input
       at the fast corner, and a figure taken from a run changes the layout
       key of the core and of every level above it.
     - timing, hold missed in silicon
     - Port delays are relative to the unit's own clock at one leaf flop
       (``-reference_pin``), and the minimum input delay is the clock-to-output
       time less a skew allowance of 200 ps for the matrix chain, 30 ps
       for the periphery's macros (100 ps until their hold buffers were
       found to nearly double the small ones) and 50 ps for the pixel region. The
       constraint text no longer changes from run to run.
     - ``make pnr`` of the pixel region on this RTL met hold and removal at
       the fast corner with 105 hold buffers (performance note, section
       Layout). The runs of the core and the matrix, which hold the
       neighbour inputs of the finding, have not finished on this RTL, so
       the case is not covered by a run (known issues). An OpenSTA check by
       hand on a synthesized ``omr_loss_sum`` with an inserted test clock
       tree at both corners kept the hold slack of its inputs within 1 ps
       while the tree's insertion grew from 171 to 299 ps. It has no make
       target and no figure in the performance note.
   * - SB-2
     - The cores sit at their pitch with 10 um channels, so the matrix has
       almost no sites for hold buffers on core-to-core nets, and ``make pnr``
       never joins the matrix and the periphery, so nothing times or repairs
       the column interface, the broadcast into the edge stations or the
       returns of hit-OR, loss and configuration.
     - timing, untimed interface
     - The core closes hold on its neighbour ports itself inside the skew
       window. Every signal between matrix and periphery leaves a register and
       enters one, with the periphery's broadcast register taking one of the
       eight broadcast stages and return registers added for the loss bit, the
       corrections and the configuration response. The README says that the
       boundary is timed by budget and never joined.
     - The boundary table of the specification (section Column interface),
       from a reading of the RTL, not a machine check. ``top_main``,
       ``top_lf1`` (loss bit), ``top_regs`` (configuration response),
       ``top_seu`` (corrections), ``matrix`` (driven through a copy of the
       periphery's broadcast register) simulate the added registers, and
       ``bcast_upset`` the edge delay line shortened by one stage. No run
       times the boundary, and ``make pnr`` has laid out neither the core
       nor the matrix on this RTL (known issues).
   * - SB-3
     - A token walks all 48 cores of a column for every event, at two clocks
       per core, which the first latency estimate did not count. Added to a
       99.9th-percentile queueing wait of 2.8 us it reaches 3.7 to 4.0 us.
     - latency target at risk
     - No change. The walk is inside the measured latency, because the link
       runs take a column delay calibrated on RTL columns. The token change
       adds a clock only where a token waits behind another at a holding core.
     - ``make perf`` column calibration, made on the present RTL but for the
       last change of the end-of-column FIFO (known issues), by the
       ``tb_perf_top`` run ``design_48x2`` of section ``top`` (6,000
       triggers) and the ``tb_perf_link`` run ``design`` of section
       ``link``. 9 of 12,000
       tokens of the 48-core columns came later than the link model's 120
       clocks, the latest by 5, so the link runs need 125 clocks against 126
       before, and the full-size link run at that delay gave 3,225 ns at the
       99.9th percentile, as before. The other 14,000 triggers of
       ``design_48x2``, started by hand from the binary of ``make perf``,
       had 3 of 28,000 such tokens late, the latest by 4 clocks, within the
       125 (performance note). On the present RTL, with the column ready
       from the core's flops, two segments of ``design_48x2`` gave 7 of
       8,000 tokens late by up to 6 clocks, so the link runs take 126 clocks,
       and the full-size link run again gave 3,225 ns. ``column`` and
       ``column_cores`` check the
       hand-over clock by clock, and the drain proof bounds progress for two
       stages under the take-when-ready rule: a token is taken at most 11
       clocks after it is first offered and a record leaves within 9 (task
       ``fair2`` of ``make formal``, with ``fair2_cover`` reaching both worst
       cases, and ``formal_sva_column_drain`` in simulation).
   * - LW-1
     - A column's token is lost to upsets, the root waits and the slices on
       its right link fill with the event's records. If the watchdog flush
       emptied the FIFOs and nodes but not the slices, the tag would return
       to the pool, a new event would take it, and the root would serve the
       old event's records under the new event's tag. An upset in a slice
       would never be counted either.
     - hits in the wrong event
     - Each slice takes the flush copy of the column under it, high in the
       same clock A as the FIFOs' and nodes' copies, and is empty after it.
       Its valid bits, token flags and tags are triplicated and voted like a
       node's output register, and its registered corrections join the
       strip's correction gather.
     - ``merge_slice`` (flush with both entries full, upsets of every copy),
       ``merge_tree_slices``, ``merge_tree_slices_56`` and
       ``merge_tree_props`` (random flushes on trees with a slice on every
       link), the proofs ``slice_flush`` (unbounded), ``pair_flush``,
       ``tree3_flush`` and ``tree4_flush`` (bounded) of ``make formal``,
       ``top_lw1`` (a record and the root token held in the root's right
       slice in clock A, tag 0 reused by the next event, seeds 1 to 3),
       ``top_watchdog_slices`` and ``top_seu_slices`` (56 upsets in slices
       a seed). ``top_token_loss_slices`` fails on its stimulus and stands in
       the known issues.
   * - LW-2
     - With rows only in the strip under the columns, the column head and
       the column taps leave 3.2 mm nets over abutted cores with no site for
       a repeater, so setup fails and cannot be repaired.
     - layout cannot sign off
     - The column (its head beside the top core, spine stations, delay and
       return registers) is a level of its own, 400 um wide, with rows in its
       foot and head bands and in the channels between cores. The matrix of
       columns keeps rows only in its strip.
     - ``make pnr`` set-up only. A trial with a stand-in core took the
       column through clock-tree synthesis, and the matrix on that column
       through detailed placement with no strip-to-column net past 2,000 um
       without a repeater (longest chain 1,737 um, 15 repeaters). The trial's
       check is a scratch script outside the project, and neither level has
       routed on the real core (known issues). ``make elab`` checks in CI that
       the flattening synthesis of the flow leaves every station of the
       strip, the edge spine and the column spine on flops of its own.
   * - LW-3
     - At full size the broadcast crosses about 30 mm in seven hops, 5.6 mm at
       the longest, and the estimate that such a repeated wire fits a clock
       was not measured.
     - full-size timing
     - The specification gives the measured delay per millimetre, the
       longest wire and the result for the full-size hops (section Periphery
       strip, Longest wire).
     - ``make wire-delay`` (723 ps per mm at WC). The full-size hop misses one
       clock by 1.28 ns, and the broadcast latency has not been redesigned
       (known issues).
   * - LW-4
     - One run of about 60,000 cells took 18 GB, and the chain of region,
       core and matrix at the earlier run times exceeded four hours.
     - layout cannot finish on the machine
     - Rows only where cells go, so the detailed placer's grid covers only
       them, the column hardened as its own level, and about 40,000 cells a
       run at most. Each run's time and peak memory are reported.
     - ``make pnr`` from an empty cache on eight cores, with each finished
       run's time and peak memory in the performance note. The pixel region
       (17 minutes, 3.2 GB) and the core (98 minutes, 9.0 GB) signed off.
       The column's global route on the real core passed 12 GB and had not
       finished when this landing closed, and a trial of the periphery's
       repeaters exceeded the cell cap (known issues).

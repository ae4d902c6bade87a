Known issues
============

Every missed target, failing test, unmeasured figure and feature not yet built
is listed here with its reason. A failing test listed as ``- Test ``name``:``
runs in ``make test`` and is reported, but does not fail the run.

Missed targets
--------------

- At 1.5 times the design rate, hits of triggered crossings are lost to
  region overflow: 0.043 % in the region model of the full matrix and 0.046 %
  (52 of 113,348 hits, 20,000 triggers) on the RTL chip with the lost-hit flag
  at 8 x 8 cores (``make perf``). The flag marks every event that may miss such
  a hit, and in that run no event missed a hit without it, but a flagged
  overflow is still a lost hit, so the strict reading of the target, nothing
  lost except flagged truncations, stays missed. Nothing was lost after the
  regions. Only a deeper region buffer would meet it.

Failing tests
-------------

- Test ``top_dr1_tags_dry``: the model leaves too many outcomes open. On
  seeds 1, 2 and 3 it leaves 206, 247 and 273 possible losses against a
  limit of 36, 35 and 35, 79, 73 and 75 lost flags against 14, and 14, 13
  and 15 empty flags against 14. The model now places each column's reads
  at the clocks of the specification (section Readout order), bounds them
  by the words the column buffers hold and by the root beats of each
  event, which took 2 to 10 % off the possible losses. About 80 % of the
  open hits on seed 1 belong to a column whose end-of-column FIFO was full
  or whose core waited behind another tag's token, and once a stage may
  have refused a word the specification gives no clock at which the held
  words move again. Of the 206 open hits of seed 1 the chip later showed
  136 stored and 16 lost, so their reads were earlier than the model can
  prove. Deciding them needs the clocks of a column stage after a refusal,
  of the FIFO's beats into the merge node and of the builder's room, which
  the specification does not give. No hit or flag disagreed with the
  model.
- Test ``top_ecr_tags_flood``: on seeds 1, 2 and 3 it leaves 13, 8 and 7
  lost flags open against a limit of 6, and 6, 9 and 6 empty flags against
  6. Possible losses (7, 6 and 10) are within their limit of 45. Most open
  windows run from the bound set by the room in the column buffers up to
  the event's close, early in the flood before the output fills. The rule
  of the block FIFO (a waiting block enters in the clock after a lane
  frees a place) cannot close them, because the lanes never show that a
  block was waiting, and the specification gives no upper bound on when a
  block reaches the formatter's output register. The ECR was executed
  while the tag pool was dry, and no hit or flag disagreed with the model.

- Test ``top_token_loss_slices``: on seed 1 the bench waits for a root beat
  in which column 7's last record and the root token travel together, so
  that it can drop the token, and sees no such beat in 160,000 clocks (one
  flush of the two it expects). With a slice on every node input, each
  slice takes a beat as soon as its FIFO offers it, so a column's two words
  share a beat only under back-pressure, which the specification allows
  (two words of a column share a beat only when both were in its FIFO when
  the beat was first offered). The stimulus, not the chip, is the likely
  cause, and back-pressure on column 7, as ``top_lw1`` puts on column 3,
  would give the bench its case. Seeds 2 and 3 were not run.

Features not yet built
----------------------

- ``make pnr`` has signed off none of the levels above the core (column,
  matrix, periphery) on the present RTL and set-up, so its release rule is
  not met and there is no release. The figures are in the performance note
  (section Layout).

  - The column ran on the real core for the first time. Its pin access now
    takes 0.6 GB, but its global route needs extra iterations against
    overflow at about four minutes each and over 12 GB. The first attempt
    was killed by the kernel for memory while a CI run went on beside it,
    and the second was in its sixth extra iteration of 30 when this landing
    closed. The matrix has run only as a trial on a stand-in column, which
    reached detailed placement at 3.3 GB, and global routing of a die that
    contains the columns would scale the same way. We plan to harden only
    the matrix's strip and join the columns to it at the top, which has not
    been built.
  - The periphery's clock tree misses the SDC's budgets. A trial with
    stand-in macros at 56 columns gave 3.1 ns of skew and 11.0 ns of
    insertion delay at WC against 200 ps and 6.25 ns, and 0.5 ns of skew at
    8 columns. Clock-tree synthesis builds separate trees for macro and
    flop sinks and balances them only with delay chains, and a repeated
    M6/M7 clock wire takes about 0.6 ns per mm, so the 12.4 mm arm alone
    exceeds the insertion budget. The run stops at its clock check as set
    up. Meeting the budget needs a balanced clock trunk with one tap per
    column, built outside clock-tree synthesis. Design repair of the strip
    also put in 68,881 repeaters on the 92-bit merge links, above the cap
    of about 40,000 cells a run, because slew limits their spacing to about
    90 um.
    The run on the present RTL and macros stopped twice in its floorplan,
    whose 300 um strip was 15 um too low for the real macros, and twice in
    detailed placement, with two cells out of reach of every row. With a
    340 um strip and the column's legalizing hook it passed detailed
    placement and stopped at its clock check as set up: 9.6 ns of insertion
    delay and 4.0 ns of skew at WC, and 6.3 ns and 2.8 ns at BC, against
    6.25 ns and 200 ps. Its design repair put in 159,809 buffers on 24,145
    nets at a peak of 3.9 GB.
- The longest wire measured by ``make wire-delay`` (723 ps per mm at WC on
  M2) gives 400 um between the ports of two hardened units under the SDC's
  port budgets, and 2,800 um between two flops of one level. The strip
  keeps ``LONGEST_WIRE_UM`` at 2,000 um (specification, section Periphery
  strip). Its stations meet the second limit, but the merge-tree links
  between hardened nodes and slices from level 2 up exceed the first, and
  only the periphery's layout, which has not routed, can show whether their
  real port delays leave room. A spacing of 400 um needs 31 hops of flush
  fan-out at 56 columns, where the broadcast latency leaves room for seven.
  Taking each column position's flush from its column head would remove
  that limit and has not been built.
- The full-size broadcast misses one clock on its hops of 14 columns or
  cores: 4.21 ns flop to flop at the measured slope against 2.93 ns. It
  needs stations at most 7 columns apart and a longer broadcast latency,
  which this landing does not change. The 64 x 64 chip's longest hop (the
  eight cores of a column) is left to the column's layout, which has not
  routed.
- The end-of-column FIFO was changed after the runs that hold it: its column
  valid now reaches the fill and ready flops only as a select. The synthesis
  figures, ``gate_upset`` and the periphery and chip runs of ``make perf``
  are from the RTL before that change. A Yosys equivalence check of the old
  and new module (``equiv_make``, ``equiv_simple`` and ``equiv_induct`` after
  mapping the memory to flops) proved all 3,186 compared signals equal clock
  for clock, and a planted change of the ready compare made it fail. No make
  target repeats it, because it needs the old module.
- On the present RTL ``make perf`` repeated the column calibration (126
  clocks, one more than before), the full-size link runs at the design point
  and at 1.5 times the rate, and the 8 x 8 chip at 1.5 times the rate (ten
  segments, 20,000 triggers), all with the figures of the earlier runs, and
  took the 8 x 8 and 48 x 2 chips at the design point to 20,000 triggers
  each and the one-lane run at 192 x 224 to 500. Those chip and link runs
  are from the RTL before the periphery strip and its slices. On the strip's
  RTL they were started, but their builds were stopped for memory while the
  layout ran, so the column calibration, the link section and the chip runs
  have not been repeated on it. The region runs of ``tb_perf_region`` were
  repeated on the present pixel region (with the discriminator sampler) and
  gave the same figures as before it.
- The layout key hashes every file under ``rtl/include``, so a change of the
  simulation-only assertion macros changes the key of every unit and reruns
  its layout, although synthesis reads none of it.
- Hold repair in the periphery's macros came down with their skew
  allowance of 30 ps (100 ps before): 222 hold buffers in the merge node
  (1,558), 68 in the end-of-column FIFO (377), 503 in the register file
  (1,280), 192 in the event builder (1,250), 456 in the formatter (1,940),
  187 in the lanes (764) and 2,834 in the loss sum (6,850). The periphery,
  which must repair hold on the nets between its macros, has not closed
  timing (see above), so the allowance is not yet checked against its
  skew.
- A hardened unit without a reset synchronizer of its own (the pixel region
  and the periphery's macros) times its reset port like a data input, with
  the same budget as its other inputs. The parent times the real path from
  its synchronizer through the macro's model.
- ``gate_top`` runs a periphery of two columns synthesized with the settings
  of ``make synth``, because the periphery netlists have 56 columns, and
  ``gate_chip`` runs the 56-column periphery at 1 x 56 cores instead. Under
  Verilator 5.052 the platform's flop models let a chain of flops advance two
  stages on one edge, so both use flop models written from the Liberty
  functions. Icarus peaks at 5.2 GB while it reads a 56-column periphery.
- No gate-level bench has run on a routed periphery, because no layout run of
  it has finished. ``gate_reset`` (core bench) and ``gate_top`` passed on the
  routed core of the present RTL, whose layout misses hold at the fast
  corner. ``gate_chip`` on a periphery stand-in of earlier RTL was Verilated
  in 5.9 GB but not compiled or run, and the periphery bench of
  ``gate_reset`` needs about 4.8 GB.
- ``gate_upset`` runs on the netlists of ``make synth`` only, because the
  layout netlists are flat and keep no copy modules to find the triplicated
  registers by. The routed matrix of 8 x 8 cores is not simulated.
- ``.ci/run`` was last timed on an idle eight-core machine with its own job
  counts (1,495 s), not on two cores. Its line coverage of 90 % (830 of 915 lines) meets the goal by
  six lines.
- ``make perf`` is not part of CI, because its runs take over an hour.
- The merge-tree proofs for three and four columns are bounded (depth 9 and 8).
  The drain proof uses a model of the token holders, not the core readout, and
  its progress bounds (a token taken at most 11 clocks after it is first
  offered, a record out within 9 clocks) are proved for two stages only.
- The flush proofs are unbounded for one merge node and for one end-of-column
  FIFO. Through three and four columns they are bounded like the order proofs,
  and two FIFOs into a node are proved to 10 clocks only, too few to fill a
  FIFO.

Design weaknesses
-----------------

- Synthesis keeps every station, column pad and delay line of the broadcast
  as a cell of its own, so a bit that the level around it never reads falls
  away only where the cell itself shows it unused. The column mask bits of
  the missing columns of an 8 x 8 matrix, for example, stay as flops in its
  edge stations. Their number was not measured apart from the flops that
  keeping the stations apart adds.
- In a flat synthesis of the core (``make synth``), the sample-stage enables
  of the 16 pixel regions merge into one flop. ``make pnr`` hardens each
  region as a macro, so the layout keeps them apart, and the core's RTL was
  left alone because its layout was running.
- The lost-hit ring and its read register are not triplicated, and neither
  is the loss bit in a region, core, column or edge register, so an upset
  there can clear or set the flag of one event (specification, section
  Lost-hit flag). The design review accepts this, and no test or run injects
  such an upset.
- The latency-buffer entries of a pixel region (state and tag) are not
  protected. An upset of an entry's state into its unused code holds the
  entry until the next reset, so the region has one entry fewer from then on,
  and no assertion flags the code. An upset of the tag of a triggered entry
  sends its hit into the event of the other tag. A bench with one flipped
  state bit showed the held entry through 700 crossings and a flush.
- The stale-wait counter of the core readout is one register, outside the
  triplicated token state. An upset to 32 makes the core read its next entry
  at once, flagged stale; an upset above 32 stretches the wait beyond the
  specification's 32 crossings and fires ``a_wait_range``. The readout does
  not hang.
- The tolerance of the sampling instant (800 ps from a pixel's pin to its
  first sampler stage) is bounded in the SDC per level: 200 ps inside the
  pixel region and 600 ps in the core up to the region's pins. The core's
  share ends at the pin of the region's timing model, so the sum holds only
  as far as that model's setup on the pin stands for the region's own wire.
  Above the core the flow places the pins on the die edge, so the matrix
  does not bound that stand-in wire. No layout on this SDC has yet shown the
  bound met.
- The stage-two enable of the discriminator sampler is one flop per region
  and not triplicated. An upset of it in the clock before the strobe keeps
  the previous crossing's sample in the four pixels of that region for one
  crossing (a lost or a repeated sample). No test injects it.

- One early run of ``top_watchdog``, made while the recovery was being built,
  reported a flush that left words in two columns and a later event holding
  hits of the flushed crossing. The same seeds and three more passed on clean
  builds of the landed design, and the log of that run was not kept, so the
  cause (most likely a build from sources in the middle of an edit) is not
  proven. Seeds 2 to 13 passed again with the present bench.
- The trigger manager drops a triggered crossing, with no L1ID, only when the
  event-order FIFO is full and its open run holds 65535 events. The L1ID reset
  of an ECR is deferred while the FIFO is full.

Checks with reduced scope
-------------------------

- ``top_seu_slices`` flips only the triplicated copies of a slice, never the
  token and tag bits of the beat it holds, so a slice that passed its
  unvoted token from the beat would pass it. A fault planted that way in a
  scratch copy survived it, and ``merge_slice``, which flips the beat's
  bits, killed it.
- A slice that ignores its reset survives ``top_reset_slices`` and
  ``top_reset_access_slices`` when the simulation starts from zeros, and is
  caught only by the skid's own assertion on the random power-up state of
  the CI runs. Both tests reset the chip while a slice holds a beat, but
  why the held beat then does no harm at the ports has not been traced.
- The 8 x 8 test chip lies within the longest wire of the strip's centre,
  so its reset reaches every part on one edge and no top-level test sees the
  staggered release of the strip. The strip benches (``strip``,
  ``strip_28``, ``strip_8``) and the merge-tree benches at 28 and 56 columns
  drive it, and the tree asserts that no beat reaches a unit still in reset.
  No top-level test at 24 x 28 or full size ran in this landing
  (``top_large_short`` was stopped by the memory guard while it compiled).
- The per-column delay of the readout timing bind counts one clock per node
  and none per slice, so its bounds still hold but are no longer tight with
  slices. ``top_main`` closes 40 of 50 events at the bound and
  ``top_main_slices`` none.
- The merge-tree proofs with slices are bounded (9 and 10 clocks), and only
  the single slice is proved unbounded. Unbounded solvers on a pair of
  slices into a node did not finish in ten minutes.
- The top-level tests with slices ran on an RTL copy taken before the last
  edits of ``omr_strip`` (the station rule moved into the package, with the
  same hops) and before the periphery's reset assertions were added.
- The status check of the top-level environment accepts as the next L1ID
  only the values recorded when each trigger frame is decided. A frame with
  several pattern bits issues its crossings over a few clocks, and a status
  block read between them carries an L1ID in between (a probe of
  ``top_lanes`` with status period 23 and frequent multi-bit frames saw 7
  such blocks, for example 8 of the L1IDs 7, 8 and 9 of one frame). The
  specification does not say when the next L1ID advances within a frame, so
  the check rejects valid values, and the register read of the L1ID may do
  the same. No committed test meets the case, and the probe was not kept.
- The column timing check of the readout binds takes every record that has
  not reached its stale wait as readable when its core takes the token,
  because the top-level tests link the core as a library and the check sees
  only the ports. This holds while the latency (at least 16 crossings)
  exceeds the longest ToT count (15).
- In the readout bind the root's ``always_ff`` reads ``record_bound`` while
  another block pops the queue it comes from on the same edge, so the count
  of root beats at their bound that the bind prints depends on the
  simulator's order of the two blocks. The check itself reads the value
  from before the edge. In the present build the two never disagreed (none
  of 2,490 beats in ``top_lanes``).
- The assertion mask of ``omr_assert_pkg`` cannot reach the checks inside a
  core built as a Verilator library, which has its own copy of the package,
  so those checks stay on in every top-level test. The unit tests
  ``bcast_upset``, ``token_upset`` and ``formal_sva_column_head`` still switch
  assertions off with ``$assertoff``, which Verilator applies to the whole
  bench.
- The front-end model drives every discriminator change on a falling clock
  edge, so no edge falls inside the setup and hold window of the sampling
  edge, and the case that the specification leaves to either crossing is
  never simulated. The checks that edges came in every phase and that pulses
  covering no sampling instant were driven run in ``top_main`` only, and such
  pulses and dips inside a pulse come only from random traffic, not from the
  directed hits of other tests. Edges due while the chip is in reset are all
  driven in phase 0 of crossing 0.
- ``make synth`` times every unit with the skew allowance of the matrix chain
  and a synchronized reset, because ``syn/synth.sh`` does not pass the
  per-unit settings of the layout configuration to the timing script. Its
  setup figures are unaffected, and its hold figures before clock-tree
  synthesis are not a sign-off figure.
- ``gate_chip`` runs ``main`` with 30 triggers on a chip of 1 x 56 cores,
  which may be too few for the check that a sensor pulse without a sample
  meets a judged crossing (``gate_top`` needed 400 triggers on 2 x 2 cores
  for it). It has not run on the present RTL.
- A write of ``tw_enable`` or ``tw_threshold`` acts on every pair of entries
  still waiting (specification, section Time-walk association). The reference
  model makes each hit such a write may move optional in both events of its
  pair rather than predicting the move, so outside the directed case of
  ``top_dr2`` a chip that ignored the write on waiting pairs would pass.
- A reading of the reference model and the checks against the corrected
  specification (no run) found these gaps:

  - The top-level model counts ``TRUNCATED`` and ``WATCHDOG_EVENTS`` from
    the issue slot of the event, where the chip counts them three clocks
    after the trailer or the end. Every test reads the counters with no
    event in flight, so none shows it.
  - For a read of a pixel outside the matrix the top-level model expects
    ``PIX_READ_DATA`` 0x8000, where the specification says it stays cleared.
    No test reads outside the matrix.
  - The ``pixel_region`` and core benches take the ToT limit of a pulse at
    its leading edge, where the specification writes code 15 at the first
    strobe at which a still running count is at or above the present limit.
    Both benches change the limit only while no pulse runs, and the
    top-level model leaves the ToT of every hit near a ``FRONTEND`` write
    unchecked.
  - No check times the first status block or the first marker after a
    write of ``STATUS_PERIOD`` or ``MARKER_PERIOD`` between two non-zero
    values. The receiver model places markers by the slot number modulo
    the period, which holds only for a period that never changes.
  - The top-level check of the release of a read entry accepts clocks
    ``t + i`` to ``t + 3 + i``, so a release one clock late would pass. The
    ``column`` bench checks it to the clock.
- The reference model narrows the closes it cannot see with the tag and FIFO
  decisions of later events. A decision that the bounds left open is taken as
  the chip made it, and a wrong one shows only if the bounds of a later event
  cross.
- Only events flagged empty or coalesced are counted as open tag or FIFO
  outcomes. An event that got a tag, or a descriptor of its own, while the
  bounds allowed either outcome is judged as the chip made it and is not
  counted, so the limit on open empty flags bounds only part of the
  undecided outcomes.

- The launch of the expiry stamp in phase 0 of the crossing before follows the
  reference model of the trigger-manager unit test, which passes against the
  RTL. ``top_expiry`` agrees with it on every edge that meets a full buffer.

- Verilator lints the periphery and the core (buffer depths 4, 8 and 16) at
  full size, the whole top at 2 x 2 cores, and the whole top at 64 x 64 and
  192 x 224 with every core replaced by the wrapper of its Verilator library.
  The full-size top with wrappers needs over 6 GB and 6 minutes, so slang alone
  lints it at full size.
- ``make elab`` reads ``omr_matrix`` and ``omr_top`` at 64 x 64 only. The
  slang front end of Yosys still elaborates every core under a black-boxed
  module, so a read of the matrix at 192 x 224 took over ten minutes and a
  full-size read needs about 11 GB. slang checks those two levels at full size.
- ``make synth`` covers the core, the periphery, the column without its cores,
  the broadcast spine and the hit-OR chain. The matrix level as one unit does
  not fit the machine. The configuration return along the matrix edge uses the
  same edge-OR station as the hit-OR chain, 13 bits wide instead of 4, and is
  not synthesized at that width.
- No top-level test holds a discriminator high for longer than
  ``STALE_WAIT`` crossings after its trigger, and the top-level scoreboard
  fails any event flagged stale. The stale read of an entry that is still
  counting is checked only by the ``pixel_region`` unit test, and by
  ``column`` with modelled regions.
- The top-level upset test reaches the edge spine stations and column pads,
  column heads, end-of-column FIFOs, merge nodes and event builder only. The
  sites inside the core sit in the core's Verilator library, and the
  ``column``, ``token_upset``, ``bcast_upset`` and ``column_bcast_upset`` unit
  tests cover them. Its spine stations and pads are mapped from the core
  counts, but its other sites are written for 8 x 8 cores.
- The targeted mutant T06, which bypasses the periphery's boundary register
  of the loss bit, survives ``top_buffer_fill`` and ``top_boundary`` with run
  logs identical to the product's. The matrix changes its loss bit only on the
  edge that starts phase 0 (the check ``a_lost_held`` of ``tb_top``), so the
  ring reads the same bit in phase 7 with or without the register, which
  serves only the timing budget of the column interface. No simulation can
  tell the two apart, and eqy cannot prove it on the periphery alone, where
  the loss input is free. It stands in the mutant table as a weakness.
- ``top_boundary`` judges the token hand-over behind a held output by the
  contents, order and timing of events at the ports, not by the column's
  ready signal, and its loss cases rely on time-walk association being
  enabled at reset and cover a buffer depth of 8 only.
- No run times the interface between the matrix and the periphery, because
  ``make pnr`` never joins them and each side is laid out against its own
  port budgets. That every signal across it leaves a register and enters one
  rests on a reading of the RTL against the boundary table of the
  specification (section Column interface), not on a script.
- ``top_large`` and ``top_large_event`` (192 x 224) run in ``make test-top``
  only, and ``make test`` runs the short ``top_large_short`` at that size
  (four triggers). ``make test-top`` was not run in this landing.
- The region targets have no cross-check on the RTL chip at 192 x 224 at the
  design point. ``make perf`` runs that size only on one lane at 1.5 times
  the rate.

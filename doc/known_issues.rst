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

No test is known to fail.

Features not yet built
----------------------

- ``make pnr`` has not signed off the core, the matrix or the periphery on
  the RTL with the lost-hit flag, so its release rule is not met. All nine
  hardened units of the periphery and the matrix meet the sign-off rule,
  with recovery and removal timed (table in the performance note, section
  Layout).
- The core does not meet timing as a hardened level. After clock-tree
  synthesis its worst WC setup slack was -680 ps (-587 ps after global
  routing), on the path from the readout's state register through the read
  tag input of a pixel region, the region's combinational path to its
  ``tagged_o`` output and the core's ready logic to ``up_ready_o``. The
  output budget of 40 % of the period and the 480 ps through the region
  leave no room for it, while the flat core of ``make synth`` meets setup
  with +324 ps. The change proposed below touches the RTL, its
  specification and its tests, so it waits for the next change of the RTL,
  and the layout with it. The detailed route of this run was stopped at 30 % of its first
  pass, at a peak of 18.2 GB with four threads, to leave the machine to the
  CI run. The first run of the core on this RTL stopped in global routing,
  because the router found no access point for the clock pins of three
  pixel regions placed off the routing tracks. Macros are now placed on the
  common track grid, and the second run passed that step.
- The setup path exists because a core may take the next token in the
  clock in which it passes its own. For a token word the column stage drives
  ``up_ready_o`` from ``token_take_o`` of the readout, and passing needs the
  ``tagged_o`` of every region, which is a combinational compare of
  ``read_tag_i`` with the tag of each entry. We propose that a core takes a
  token only while it holds none, so that ``up_ready_o`` depends on flops
  and the incoming token flag alone. A token that waits behind another at a
  core is then taken one clock later. The bounds of the specification
  (section Readout order) still hold, but its rule on passing and taking in
  one clock and the model of the token holders in the drain proof change.
- The 8,029 hold buffers of the core serve its own input ports. The 1,274
  endpoints of the repair are exactly those the data inputs reach without a
  register, among them 768 pixel configuration flops behind ``core_row_i``,
  228 broadcast register flops and the 64 ``discriminator_i`` pins of the
  regions. The budget lets an input arrive 70 ps after the edge, while the
  clock reached the flops of the core 546 to 720 ps after it at BC, so the
  path from ``bcast_i[85]`` took 53 buffers. The region models ask at most
  55 ps of hold of an input, and the reset removal checks met without
  buffers.
- The matrix at 8 x 8 cores was not laid out, because the core did not
  finish. The periphery was not laid out, because its last macro finished
  too late in this landing.
- The first run of the register file was stopped in detailed routing at a
  peak of 6.2 GB, because three detailed routes and the core's global route
  left under 3 GB of the machine free.
- A hardened unit without a reset synchronizer of its own (the pixel region
  and the periphery's macros) times its reset port like a data input, with
  the same budget of 70 ps minimum and 40 % of the period maximum. The
  pixel region misses removal at the slow corner by 5 ps on that port (its
  worst WC hold), which the sign-off rule, hold at the fast corner, does not
  cover. The parent times the real path from its synchronizer through the
  macro's model.
- ``gate_top`` runs a periphery of two columns synthesized with the settings
  of ``make synth``, because the periphery netlists have 56 columns, and
  ``gate_chip`` runs the 56-column periphery at 1 x 56 cores instead. Under
  Verilator 5.052 the platform's flop models let a chain of flops advance two
  stages on one edge, so both use flop models written from the Liberty
  functions. Icarus peaks at 4.9 GB while it reads a 56-column periphery.
- No gate-level bench has run on the routed core or periphery of ``make pnr``,
  because neither was finished when this landing closed. ``gate_reset`` and
  ``gate_top`` passed on the core after synthesis with 16 routed pixel
  regions. ``gate_chip`` on a periphery stand-in of earlier RTL was Verilated
  in 5.9 GB but not compiled or run, and the periphery bench of ``gate_reset``
  needs about 4.8 GB.
- ``gate_upset`` runs on the netlists of ``make synth`` only, because the
  layout netlists are flat and keep no copy modules to find the triplicated
  registers by. The routed matrix of 8 x 8 cores is not simulated.
- ``gate_upset`` last ran on a periphery netlist from before the lost-hit
  flag and flipped its 1,237 groups. The flag added the triplicated loss
  control register of the trigger manager, so the present netlist holds
  1,238 groups and that one has been flipped in the ``trigger_manager`` unit
  test only.
- ``make perf`` is not part of CI, because its runs take over an hour.
- The merge-tree proofs for three and four columns are bounded (depth 9 and 8).
  The drain proof uses a model of the token holders, not the core readout, and
  its progress bound is proved for two stages only.
- The flush proofs are unbounded for one merge node and for one end-of-column
  FIFO. Through three and four columns they are bounded like the order proofs,
  and two FIFOs into a node are proved to 10 clocks only, too few to fill a
  FIFO.

Design weaknesses
-----------------

- The lost-hit ring and its read register are not triplicated, and neither
  is the loss bit in a region, core, column or edge register, so an upset
  there can clear or set the flag of one event (specification, section
  Lost-hit flag). The design review accepts this, and no test or run injects
  such an upset.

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

- A write of ``tw_enable`` or ``tw_threshold`` acts on every pair of entries
  still waiting (specification, section Time-walk association). The reference
  model makes each hit such a write may move optional in both events of its
  pair rather than predicting the move, so outside the directed case of
  ``top_dr2`` a chip that ignored the write on waiting pairs would pass.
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
- ``top_large`` and ``top_large_event`` (192 x 224) run in ``make test-top``
  only, and ``make test`` runs the short ``top_large_short`` at that size
  (four triggers). ``make test-top`` was not run in this landing.
- The inefficiency on the RTL chip at 48 x 2 cores was measured over 12,000
  triggers in six segments, on the RTL before the lost-hit flag, four of
  them on an earlier RTL than the other two, because 20,000 take about 10
  core-hours at 170 clocks per second. It was not repeated on the RTL with
  the flag, because this landing gave the machine to the layout. The 8 x 8
  chip was run over 20,000 triggers on the RTL with the flag.
- The region targets have no cross-check on the RTL chip at 192 x 224 at the
  design point. ``make perf`` runs that size only on one lane at 1.5 times
  the rate.
- The full-size link runs with the lost-hit flag used the column delay of
  126 clocks from the calibration on 48-core RTL columns before the flag.
  The flag carries the loss bit through the column, and the 48 x 2 chip runs
  that set the delay were not run again, so the calibration was not repeated.

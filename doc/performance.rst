Performance
===========

The performance targets are measured by ``make perf``, which runs
``scripts/perf.sh``. It is not part of ``make test``, because its runs take
from minutes to hours. Every figure in this note was measured by ``make perf``
or by one of its benches on its own.

Workload
--------

The design point is 1.5e9 hits/cm^2/s on 50 x 50 um pixels with 25 ns
crossings, so every pixel fires with probability 9.375e-4 per crossing. Hits
come in clusters with the size table below (mean 3.9 pixels). A cluster grows
from a seed pixel by random steps to free neighbours. Clusters fall uniformly
on a torus, so a small patch of pixels sees the neighbourhood of the matrix
centre.

.. list-table:: Cluster model
   :header-rows: 1

   * - Item
     - Value
   * - cluster size 1 to 8
     - 10, 15, 20, 20, 15, 10, 5, 5 %
   * - seed pulse
     - 4 to 14 crossings, or 16 to 30 with 5 % probability
   * - neighbour pulse
     - 1 plus two draws of 0 to 3 crossings
   * - time walk
     - a neighbour of 1 or 2 crossings fires one crossing late with 50 %
       probability
   * - front end
     - ``FRONTEND`` reset value (ToT limit 15, association on, threshold 2)
   * - triggers
     - every crossing triggered with probability 1/40 (1 MHz), latency 500

Region buffer loss model
------------------------

A region receives groups of entries as a Poisson process. A group is a run of
entries opened in consecutive crossings, which happens when time walk puts
part of a cluster into the next crossing. We mark each entry of a group as
one of:

- ``L``, the first entry, held for ``D = LATENCY + EXPIRY_MARGIN`` = 511
  crossings,
- ``F``, a follower that keeps hits of its own and is also held for ``D``,
- ``S``, a follower whose hits all move into the previous entry, so it is
  released within a few crossings.

The rate ``lambda_g`` of every group kind ``g`` per region and crossing is
counted by the region bench from its cluster source, independently of the
design. ``scripts/loss_model.py`` then solves a continuous-time Markov chain
with SciPy. The state is ``(a, b)``, with ``a`` long entries held alone and
``b`` pairs that arrived together, where ``a + 2b <= BUFFER_DEPTH``. An
arriving group fills free places in order. An ``S`` member needs a free place
but holds none, and members that find the buffer full are lost. Each single
leaves at rate ``1/D``, and each pair leaves at rate ``1/D`` as one, because
the two fixed holds end one crossing apart. The predicted loss is

.. math::

   P_{loss} = \frac{\sum_g \lambda_g \sum_s \pi_s B_g(s)}{\sum_g \lambda_g |g|}

where ``pi`` is the stationary distribution, ``B_g(s)`` the number of members
of group ``g`` lost in state ``s`` and ``|g|`` its number of entries. With
single arrivals only this is the Erlang B formula, which depends on the
holding time through its mean alone. We keep the pairs together because a
chain with independent departures predicts about 25 % less loss at 2.5 times
the design rate than a simulation with fixed holding times.

The model picks three rate scales between 2.5 and 4 times the design rate at
which it predicts 0.5 % to 5 % loss (the lowest, middle and highest of a grid
in steps of 0.125).

Benches
-------

.. list-table:: Benches in ``dv/perf``
   :header-rows: 1

   * - Bench
     - Design under test
     - Measures
   * - ``tb_perf_region``
     - 128 ``omr_pixel_region`` on a 16 x 32 pixel torus, no triggers
     - entries lost to a full buffer, against the loss model
   * - ``tb_perf_buffer``
     - none, a model of every region buffer of the matrix
     - inefficiency in triggered crossings at the design point
   * - ``tb_perf_link``
     - full-size ``omr_periphery`` (56 columns, 32 tags)
     - link payload, truncation, latency, loss at 1.5 times the rate
   * - ``tb_perf_column``
     - ``omr_column`` of 4 cores
     - hits of triggered crossings read out of the RTL column

The region bench counts a lost entry for every clock in which a region
reports lost hits, and checks that it reports all leading edges of that
crossing at once.

The inefficiency is region-local, but the RTL region simulates at about
100,000 region-clocks per second, so a full column would take hours for
20,000 triggers. ``tb_perf_buffer`` therefore applies the rules of the
specification (one entry per crossing with leading edges, release at expiry,
time-walk association) to all 43,008 regions of the matrix. An entry of a
triggered crossing is held until its read, which is taken as 160 crossings
(4 us) after the trigger, the latency target. A hit of a triggered crossing
counts as lost when its entry, or the follower that would have moved it, found
the buffer full. The region bench checks the same buffer rule on the RTL at
raised rates, and ``tb_perf_column`` checks the readout of triggered crossings
on a short RTL column.

The link bench drives the command input with sync frames and then one frame
per four crossings, a trigger frame whenever one of its four crossings is
triggered and an idle frame otherwise. A matrix model at the column interface
answers every trigger broadcast. It draws the clusters of the triggered
crossing and of the crossing before it, applies time-walk association, and
offers each column its records in core-row and region order, one per clock,
followed by the token. The first word of a column is offered
``BCAST_LATENCY + TOKEN_DELAY + 2 * CORE_ROWS`` (120) clocks after the
broadcast, allowing two clocks per core for the token, and every record
delays the token by one clock. The lane words pass the receiver of the lane
tests, and every event is decoded and compared with the records offered.

- The payload fraction counts non-idle blocks in the slots between the first
  trigger and the last trailer, over four times the number of slots.
- The latency runs from the crossing in which the last bit of the trigger
  frame is sampled to the crossing in which the last bit of the event's
  trailer leaves the lane.
- The 1.5 times run raises the hit rate and keeps 1 MHz of triggers.
  ``EVENT_LIMIT`` stays at zero, so a pass needs every event complete and
  none without a tag.

Results
-------

.. list-table:: Targets as measured by ``make perf``
   :header-rows: 1

   * - Target
     - Required
     - Measured
     - Run
     - Verdict
   * - inefficiency at the design point
     - below 0.1 %
     - 0.0035 % (111 of 3,208,544 hits)
     - region model, 20,000 triggers, 797,867 crossings
     - pass
   * - region overflow at 2.5 x
     - within 25 % of the model
     - 0.645 %, model 0.829 % (-22 %)
     - 128 RTL regions, 60,000 crossings
     - pass
   * - region overflow at 3.0 x
     - within 25 % of the model
     - 1.725 %, model 2.005 % (-14 %)
     - 128 RTL regions, 60,000 crossings
     - pass
   * - region overflow at 3.5 x
     - within 25 % of the model
     - 3.546 %, model 3.794 % (-6.5 %)
     - 128 RTL regions, 60,000 crossings
     - pass
   * - payload at the design point
     - at most 75 %, no truncation
     - 45.8 %, no truncated event
     - periphery, 20,000 triggers
     - pass
   * - 99.9th-percentile latency
     - under 4 us
     - 3.225 us (median 1.15 us, largest 4.65 us)
     - periphery, 20,000 triggers
     - pass
   * - 1.5 x design rate
     - nothing lost but flagged truncations
     - 20,000 events complete, none empty or truncated, payload 67.2 %
     - periphery, 20,000 triggers
     - pass

The RTL column of 4 cores found all 490 hits of 2,000 triggered crossings,
with none missing or extra. A token left the empty column 26 clocks after
the broadcast reached its foot, which the 120 clocks of the link model cover
for 4 cores but were not checked against a 48-core column.

Shorter region runs of 12,000 crossings at 3.0 and 3.5 times the rate gave
-22.7 % and -10.5 % against the model, with every lost hit matched to the
leading edges of its crossing.

Every event of both periphery runs was decoded from the lane words and
matched record for record with the matrix model. At 1.5 times the rate the
99.9th-percentile latency is 7.0 us, and the columns were held back for
295,405 column-clocks, which the link bench does not turn into region
occupancy.

Every region run measured less loss than the group model, by 6 to 23 %. The
shortfall is seen on first entries as well as on followers, so it does not
come from the group kinds alone, and its cause is open.

The runs reported no failed comparison, but the RTL raised assertion
failures around reset, which ``make perf`` reports as misses:

- ``omr_periphery`` ``a_strobe_phase`` fails on the first clock after the
  internal reset is released, and ``omr_lanes`` ``a_strobe_phase`` eight
  clocks later.
- In ``omr_column`` every readout raises ``a_wait_range`` and
  ``a_no_match_after_token`` on the first clock edge while ``rst_ni`` is
  held low.

Not run
-------

- The inefficiency was not measured on RTL at full height, because an RTL
  column of 48 cores simulates at about 130 clocks per second.
- The column delay of the link model was not calibrated against a full RTL
  column.
- The region occupancy caused by column back-pressure at 1.5 times the rate
  was not measured.

Simulation build and speed
--------------------------

The top-level tests of ``make test`` build the chip with ``omr_core`` made once
into a Verilator library. A whole-chip build at 64 x 64 without it grew past
9 GB and did not finish in an hour. The figures below come from builds and runs
of ``make test`` tests. The speeds were taken while the machine ran about 18
jobs on its 8 cores, so an idle machine is faster.

.. list-table::
   :header-rows: 1

   * - Matrix
     - Build
     - Simulation
   * - 64 x 64 (``top_main``)
     - core library 37 s, chip 35 s, 0.31 GB peak (idle machine)
     - about 250 clocks per second
   * - 192 x 224 (``top_large``)
     - chip 84 s of CPU (20 minutes of wall time under load), 0.88 GB peak
     - about 200 clocks per second

At these speeds a 20,000-trigger run (6.4 million clocks) takes over seven
hours, so ``make test`` keeps its runs short and ``make perf`` holds the long
ones.

Synthesis and timing
--------------------

``make synth`` synthesizes every unit with the flow's Yosys script (slang
front end, ASAP7 RVT cells mapped at the slow corner) and times the netlist
with OpenSTA at the slow (WC, SS, 0.63 V, 100 C) and fast (BC, FF, 0.77 V,
25 C) corners. The units are built at the full-size default of 48 x 56 cores,
buffer depth 8, 32 tags, latency 500 and four lanes. The block FIFO is mapped
onto four ``fakeregfile_128x64`` macros. Every figure in this section was
measured by ``make synth``, except the gate-level result, which is from
``make gate``.

The clock is 3,125 ps with 100 ps of setup uncertainty. Every data port
gets 40 % of the period as its input or output delay, and no multicycle path
is declared. The timing is taken before placement, with ideal clocks, no wire
load and the asynchronous reset pins left out, so the slack shows the logic
depth of each unit and not what the placed design will meet. The area is the
sum of the Liberty cell areas before placement.

The matrix level was not synthesized as one unit. Its per-pixel ports carry
about 1.9 million bits, and reading that level alone takes Yosys over 7 GB,
which leaves no room for synthesis within the 8 GB of a run. We synthesized
the column with its 48 cores as black boxes, the edge broadcast spine and the
hit-OR chain instead. The configuration return stations along the edge are
not covered.

Cells and area
~~~~~~~~~~~~~~

The periphery keeps each of its units as a module, so its figures are split
by unit. The tag pool and the event FIFO are counted in the trigger manager,
and the record coder and the bit packer in the formatter.

.. list-table:: Cells, flops and area
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um^2)
   * - core (``omr_core``)
     - 80,877
     - 7,754
     - 10,190
   * - column without its cores (column head and spine)
     - 4,964
     - 1,383
     - 838
   * - broadcast spine
     - 9,679
     - 536
     - 863
   * - hit-OR chain
     - 130
     - 28
     - 20
   * - periphery
     - 413,928
     - 71,413
     - 59,579
   * - 56 end-of-column FIFOs
     - 295,548
     - 49,168
     - 41,387
   * - merge tree
     - 58,876
     - 11,340
     - 8,426
   * - trigger and tag manager
     - 25,063
     - 4,645
     - 3,532
   * - register file
     - 9,942
     - 2,150
     - 1,507
   * - lanes
     - 7,821
     - 1,326
     - 1,132
   * - formatter
     - 6,232
     - 876
     - 841
   * - loss sum
     - 4,180
     - 780
     - 741
   * - event builder
     - 2,896
     - 585
     - 450
   * - command decoder
     - 1,504
     - 211
     - 204
   * - block FIFO, with its four macros
     - 938
     - 174
     - 1,232
   * - ADC sequencer
     - 777
     - 119
     - 103
   * - calibration sequencer
     - 101
     - 20
     - 15
   * - reset pipe, chip ID synchronizer and SEU gather
     - 50
     - 19
     - 10

The core takes 10,190 um^2 of cells against its 400 x 400 um footprint
(160,000 um^2), which is 6.4 %. The full-chip digital area is 27.50 mm^2:
27.39 mm^2 for the 2,688 cores, 0.060 mm^2 for the periphery and 0.048 mm^2
for the matrix level (56 columns without cores, the spine and the hit-OR
chain).

Timing
~~~~~~

.. list-table:: Worst slack in ps
   :header-rows: 1

   * - Unit
     - Setup, WC
     - Setup, BC
     - Hold, BC
   * - core
     - 402
     - 466
     - 1
   * - column without its cores
     - 1,658
     - 1,723
     - 1
   * - broadcast spine
     - 1,397
     - 1,610
     - 1
   * - hit-OR chain
     - 1,587
     - 1,691
     - 17
   * - periphery
     - 1,251
     - 1,527
     - -19
   * - 56 end-of-column FIFOs
     - 1,414
     - 1,604
     - 25
   * - merge tree
     - 2,194
     - 2,628
     - 11
   * - trigger and tag manager
     - 2,076
     - 2,570
     - 27
   * - register file
     - 1,587
     - 1,684
     - 1
   * - lanes
     - 2,305
     - 2,684
     - 16
   * - formatter
     - 2,204
     - 2,637
     - 17
   * - loss sum
     - 1,251
     - 1,527
     - 11
   * - event builder
     - 1,981
     - 2,527
     - 26
   * - command decoder
     - 1,714
     - 1,747
     - 14
   * - block FIFO
     - 2,469
     - 2,740
     - -19
   * - ADC sequencer
     - 1,477
     - 1,635
     - 21
   * - calibration sequencer
     - 2,630
     - 2,837
     - 18
   * - reset pipe, chip ID synchronizer and SEU gather
     - 1,740
     - 1,759
     - 1

A unit's slack is that of the worst path ending in it. No path fails setup at
WC, so no RTL was changed for timing. The worst paths of the core, the
periphery and the loss sum start at input ports and are set by the two port
delays. Between registers the worst slack at WC is 1,781 ps in the core (the
readout's token state to a region entry) and 1,981 ps in the periphery (in
the event builder).

The one hold failure is at the write data of the block FIFO macros. The
formatter's output register drives them directly, and the macro's Liberty
model asks for 50 ps of hold. This is left to hold repair after clock tree
synthesis. The other hold figures are those of input ports, whose minimum
delay is only 30 ps.

Triplication
~~~~~~~~~~~~

Every triplicated register kept its three copies through synthesis. The
netlists hold 1,227 groups in the periphery, 34 in the column and one in the
core (the readout's token state).

Gate level
~~~~~~~~~~

``make gate`` runs the synthesized periphery in Icarus with the platform's
cell models, starting from X. It holds reset for 16 clocks and then checks
that every output is known on each of the next 400 clocks, which passes. The
periphery was not run through a directed test at gate level, and no upset was
injected into a netlist.

Layout
~~~~~~

The periphery is about 414,000 cells, 71 % of them in the end-of-column
FIFOs, plus four register-file macros. A 64 x 64 matrix holds 64 cores, or
about 5.2 million cells and 0.50 million flops, and the full matrix about
217 million cells, so the core is best hardened once and placed as a macro
rather than flattened into the matrix.

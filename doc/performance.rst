Performance
===========

The performance targets are measured by ``make perf``, which runs
``scripts/perf.sh``. It is not part of ``make test``, because its runs take
from minutes to hours. Every figure in this note was measured by ``make perf``
or by one of its benches on its own. The sections ``region``, ``buffer``,
``top`` and ``link`` can be run on their own, and ``PERF_OUT`` moves the output
folder away from ``build/perf``.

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
   * - busy pixel
     - a hit on a pixel that is high, or was high in the crossing before, is
       dropped
   * - front end
     - ``FRONTEND`` reset value (ToT limit 15, association on, threshold 2)
   * - triggers
     - every crossing triggered with probability 1/40 (1 MHz), latency 500

Region buffer loss model
------------------------

Every crossing with leading edges in a region opens one entry. We mark each
entry as one of:

- ``L``, an entry of a crossing that follows one without edges in the region,
- ``F``, a follower that keeps hits of its own,
- ``S``, a follower whose hits all move into the entry before it, so it is
  released a few crossings later.

``L`` and ``F`` entries are held until expiry, which is ``D`` = 510 strobes
(``LATENCY + EXPIRY_MARGIN - 1``). The region bench counts from its cluster
source, independently of the design, the rate ``lambda`` of held entries per
region and crossing, the rate ``p_k`` of pairs of held entries of one region
``k`` = 1 to 32 crossings apart, and the share ``f`` of followers.
``scripts/loss_model.py`` turns them into the load ``A = lambda D`` and the
peakedness

.. math::

   Z = \frac{1}{\lambda} \Big( \lambda (1 - \lambda) + 2 \sum_{k=1}^{32}
       \big(1 - \frac{k}{D}\big) \big(p_k - \lambda^2\big) \Big)

which is the variance over the mean of the number of held entries in a
buffer without a limit. No pulse and its dead time last longer than 31
crossings, so pairs further apart are independent. A first entry is lost with
the Erlang B probability ``B`` at ``N / Z`` places and load ``A / Z``
(Hayward's approximation), with ``N`` = 8 and the incomplete gamma function
for a real number of places. A follower is lost when the entry before it took
the last place or was lost, which happens with probability ``B (1 + N / A)``.
The predicted overflow is ``(1 - f) B + f B (1 + N / A)``.

The model picks three rate scales between 2.5 and 4 times the design rate at
which it predicts 0.5 % to 5 % loss (the lowest, middle and highest of a grid
in steps of 0.125), from a short run at the design rate.

Cause of the earlier bias
~~~~~~~~~~~~~~~~~~~~~~~~~

The first model was a Markov chain of Poisson group arrivals with exponential
holding times. Every region run of ``make perf`` measured 6.5 % to 22 % less
loss than it predicted. The bench was right and the model was wrong.

- The bench counts what the model predicts. Its copy of the buffer rule,
  applied to the entries of the cluster source, loses exactly the entries the
  RTL loses, in the same crossings, and a lost entry takes every leading edge
  of its crossing. Both count every entry after the warm-up. Without triggers
  an entry leaves only by expiry, or by association for an ``S`` entry.
- The cluster source is not Poisson over a hold. A busy pixel takes no new
  hit, so a region that has just taken a cluster is partly blind for 4 to 31
  crossings. The number of held entries then varies less than its mean (``Z``
  of 0.95 to 0.99 in the runs below), while Poisson groups vary slightly more
  than their mean because of the ``F`` pairs. Erlang loss at 8 places is steep
  in ``Z``, and at ``Z`` = 1 the model predicts 6 % to 7 % more loss in the
  runs below. The effect is larger at low load, which is why the bias fell
  with the rate.
- The chain's exponential holding times, in place of the fixed hold, added a
  little more.

We fixed the model by taking ``Z`` from the measured pair rates. Two further
checks come with each region run. The bench samples the occupancy of a
buffer without a limit after every strobe, whose variance over mean is ``Z``
without the 32-crossing cut. A replica of the cluster source and the buffer
rule in ``scripts/loss_model.py`` repeats each rate with 10^6 crossings, about
half a minute each, which separates the model's own error from the
statistics of the RTL runs. ``make perf`` holds the replica's rate of held
entries against that of the RTL run (within 3 %), so the replica cannot drift
away from the bench's cluster source unnoticed.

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
     - inefficiency in triggered crossings at the design point and 1.5 times
       the rate
   * - ``tb_perf_top``
     - ``omr_top`` at 8 x 8 and 48 x 2 cores, and at 8 x 8 cores with 1.5
       times the rate
     - hits of triggered crossings read out of the chip, their losses by
       cause, column timing against the link model
   * - ``tb_perf_link``
     - ``omr_periphery`` (full size, 8 x 8 and 48 x 2)
     - link payload, truncation, latency, loss at 1.5 times the rate

The region bench counts a lost entry for every clock in which a region
reports lost hits. It fails unless the region reports all leading edges of
that crossing at once and its buffer rule lost the same entries. Its overflow
carries the standard error over ten batches of crossings.

The inefficiency is region-local, and a full RTL chip is far too slow for
20,000 triggers. ``tb_perf_buffer`` therefore applies the buffer rule of the
region bench (one entry per crossing with leading edges, release at expiry,
time-walk association) to all 43,008 regions of the matrix. An entry of a
triggered crossing is held until its read, which is taken as 160 crossings
(4 us) after the trigger, the latency target. A hit of a triggered crossing
counts as lost when its entry, or the follower that would have moved it, found
the buffer full.

``tb_perf_top`` runs the chip with the cluster source on every pixel and the
command stream of the link bench. It decodes the lanes and looks up every hit
of a triggered crossing in its event, so hits lost anywhere count. ``make
perf`` runs it at the design point at 8 x 8 and 48 x 2 cores, and at 8 x 8
cores with 1.5 times the hit rate, 1 MHz of triggers and latency 500. Each run
is split into segments whose seeds count up from a first seed
(``PERF_TOP_SEGMENTS``, ``PERF_TOP_TRIGGERS`` and ``PERF_TOP_FIRST_SEED``, or
the same names ending in ``_8x8``, ``_48x2`` or ``_raised`` for one run). The
segments run side by side with equal shares of the triggers and are merged
into one figure. Counts are summed, maxima are taken and the latency
percentiles come from the merged histogram. A segment that does not finish,
fails or misses a field makes the figure a miss, and the matrix model repeats
the same segments. A run of fewer than 20,000 triggers is reported as a miss.

The bench cannot look inside the core, which is a Verilator library, so it
gives each missing hit a cause with its own copy of the buffer rule of
``tb_perf_buffer``, applied to the hits it puts on the pixels. An entry of a
triggered crossing is held from its trigger broadcast until its record crosses
the column interface, and every other entry until expiry. A missing hit is
counted as follows.

- It was lost to region overflow when the rule refused its entry, or refused
  the follower that would have moved it back by time-walk association.
- The loss was drain-busy when the full buffer held an entry whose trigger had
  been broadcast and which had not yet been read. The bench also counts the
  losses in which that entry was past its expiry, so that it would have left
  without the trigger.
- Every other missing hit was lost after the regions, in the drain, column
  buffers, merge tree, event builder, formatter or lanes. Hits missing from an
  event flagged as truncated are counted apart. An event without a tag counts
  all its hits as lost after the regions.

The rule is checked against the chip. Every column reports its lost leading
edges to the periphery (``col_lost``), a few clocks after their crossing. At
every crossing and in every column, the chip's running count may not exceed
the rule's, and it must have reached the rule's count of ``(CORE_ROWS + 19) / 8
+ 1`` crossings before. Each column and crossing that breaks this is counted,
and so is every hit that the rule lost but the chip read out. Both counts must
be zero for the figures of the run to pass. The trigger broadcasts are matched
to the events by their stamp.

The link bench drives the command input with sync frames and then one frame
per four crossings, a trigger frame whenever one of its four crossings is
triggered and an idle frame otherwise. A matrix model at the column interface
answers every trigger broadcast. It draws the clusters of the triggered
crossing and of the crossing before it, applies time-walk association, and
queues each column's records in core-row and region order, followed by the
token. Record ``i`` of a column is offered ``BCAST_LATENCY + TOKEN_DELAY +
2 * CORE_ROWS + i`` clocks after the broadcast (120 clocks at full size),
one word per clock. The lane words pass the receiver of the lane tests, and
every event is decoded and compared with the records offered.

- The payload fraction counts non-idle blocks in the slots between the first
  trigger and the last trailer, over four times the number of slots.
- The latency runs from the crossing in which the last bit of the trigger
  frame is sampled to the crossing in which the last bit of the event's
  trailer leaves the lane.
- The 1.5 times run raises the hit rate and keeps 1 MHz of triggers.
  ``EVENT_LIMIT`` stays at zero, so a pass needs every event complete and
  none without a tag.

The matrix model is calibrated against the RTL columns of ``tb_perf_top``.
For every token of the chip the bench works out the clock at which the model
would have sent it, with the same queue in broadcast order and no
back-pressure. If a 48-core RTL column is ever later, ``make perf`` adds its
largest lateness to the delay of the full-size link runs. The model then
repeats each chip run with its size and trigger count, and the latency and
payload of both are listed side by side.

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
   * - inefficiency on the RTL chip, 8 x 8 cores
     - below 0.1 %, 20,000 triggers
     - 0.0066 % (5 of 76,199 hits)
     - ``omr_top`` of the present RTL, 20,000 triggers in ten segments
       (seeds 1 to 10), started by hand with the plusargs of ``make perf``,
       with the same figures as on the RTL with the lost-hit flag
     - pass
   * - inefficiency on the RTL chip, 48 x 2 cores
     - below 0.1 %, 20,000 triggers
     - 0.0018 % (2 of 113,726 hits)
     - ``omr_top`` of the present RTL, 20,000 triggers in ten segments
       (seeds 1 to 10), started by hand with the plusargs of ``make perf``
     - pass
   * - region overflow at 2.5 x
     - within 25 % of the model
     - 0.753 % +- 10.4 %, model 0.795 % (-5.3 %)
     - 128 RTL regions with the lost-hit flag, 60,000 crossings, seed 2
     - pass
   * - region overflow at 3.125 x
     - within 25 % of the model
     - 1.856 % +- 5.0 %, model 2.011 % (-7.7 %)
     - 128 RTL regions with the lost-hit flag, 60,000 crossings, seed 3
     - pass
   * - region overflow at 3.625 x
     - within 25 % of the model
     - 3.593 % +- 2.8 %, model 3.855 % (-6.8 %)
     - 128 RTL regions with the lost-hit flag, 60,000 crossings, seed 4
     - pass
   * - payload at the design point
     - at most 75 %, no truncation
     - 45.8 %, no truncated event
     - periphery of the present RTL, 20,000 triggers, seed 1, column delay
       126 clocks
     - pass
   * - 99.9th-percentile latency
     - under 4 us
     - 3.225 us (median 1.15 us, largest 4.65 us)
     - periphery of the present RTL, 20,000 triggers, seed 1, column delay
       126 clocks
     - pass
   * - 1.5 x design rate, periphery
     - nothing lost but flagged truncations
     - 20,000 events complete, none empty or truncated, payload 67.2 %
     - periphery of the present RTL, 20,000 triggers, seed 2, column delay
       126 clocks
     - pass
   * - 1.5 x design rate, RTL chip after the regions
     - nothing lost but flagged truncations, 20,000 triggers
     - no hit lost after the regions (113,348 hits)
     - ``omr_top`` at 8 x 8 cores with the lost-hit flag, 20,000 triggers in
       ten segments (seeds 1 to 10), repeated on the present RTL with the
       same figures
     - pass
   * - 1.5 x design rate, lost-hit flag of the RTL chip
     - every event that misses a hit flagged (no target of its own)
     - 71 of 20,000 events flagged (0.36 %), none missing a hit without the
       flag, nothing lost after the regions
     - ``omr_top`` at 8 x 8 cores with the lost-hit flag, 20,000 triggers in
       ten segments (seeds 1 to 10), repeated on the present RTL with the
       same figures
     - pass
   * - 1.5 x design rate, lost-hit flag, one lane at 192 x 224
     - every event that misses a hit flagged (no target of its own)
     - 15 of 500 events flagged, none missing a hit without the flag,
       nothing lost after the regions, payload 70.6 % of one lane
     - ``omr_top`` of the present RTL at 24 x 28 cores on one lane, 500
       triggers in two segments (seeds 1 and 2)
     - pass
   * - 1.5 x design rate, region buffers
     - nothing lost but flagged truncations
     - 0.043 % of the hits of triggered crossings lost to overflow (2,072 of
       4,801,554)
     - region model, 20,000 triggers
     - miss
   * - 1.5 x design rate, region buffers of the RTL chip
     - nothing lost but flagged truncations
     - 0.046 % (52 of 113,348 hits), none drain-busy
     - ``omr_top`` at 8 x 8 cores with the lost-hit flag, 20,000 triggers in
       ten segments (seeds 1 to 10), repeated on the present RTL with the
       same figures
     - miss

The errors of the region runs are standard errors over ten batches. The
replica gave -1.9 %, -2.5 % and -2.5 % against the model at the same three
rates with 10^6 crossings each (+- 2.2 %, 0.9 % and 0.9 %), so the model
predicts about 2 % too much loss. The RTL runs agree with that within their
statistics, and two more RTL runs at 3.625 x with other seeds gave -2.9 % and
+1.9 %. The rates of held entries of bench and replica agreed within 1.2 %.
``Z`` was 0.972 to 0.980 from the pair rates and 0.952 to 0.981 over a whole
hold, and every loss of the RTL matched a loss of the buffer rule.

The region runs in the table were made on the RTL with the lost-hit flag
(``make perf`` section ``region``, seed 1 for the run at the design rate
that picks the rates, seeds 2, 3 and 4 for the three rates and their
replicas). They gave the same figures as the runs before the flag, because
the same seeds drive the same hits and the held loss bit does not take part
in the allocation of entries. No assertion failed, including those that tie
the loss bit to the lost-edge count. The two runs at 3.625 x with other seeds
are from the RTL before the flag.

Every event of both periphery runs was decoded from the lane words and
matched record for record with the matrix model. At 1.5 times the rate the
99.9th-percentile latency is 7.0 us, and the columns were held back for
295,713 column-clocks, which the link bench does not turn into region
occupancy.

Both periphery runs were made on the RTL with the lost-hit flag, side by
side with seeds 1 and 2, started by hand with the plusargs of ``make perf``
and ``+column_delay=126``. Each took about 11 minutes of CPU time. The
``link`` section was not run as a whole, because its calibration reads the
48 x 2 chip runs of the ``top`` section, which were not run with the flag.
Without them it runs the full-size bench at the uncalibrated delay of 120
clocks and reports the column-delay check and the model repeats of the chip
runs as misses. The 126 clocks are
those of the earlier calibration on 48-core RTL columns, which was not
repeated. The bench holds the loss inputs of the periphery low, so every
event header was checked with its lost flag clear, and no assertion failed.
The figures at the design point are the same as before the flag.

In the region model at 1.5 times the rate, 57,641 of 126 million entries
found the buffer full. The hits lost from triggered crossings are counted
only in the loss counter, which the status block reports, and no event is
flagged, so the target is missed there.

The RTL chip runs at the design point decoded every event, with no extra hit,
wrong ToT, flagged event or failed assertion. Each size lost one hit of a
tagged event (8 x 8 in its first segment, 48 x 2 in its third), which is what
the region model's 0.0035 % predicts. The bench of those runs counted them
but did not yet name their cause. No column was stalled. Every one of the 160,000 column tokens of the 8 x 8 chip
came exactly when the link model would have sent it. Of the 16,000 tokens of
the 48-core columns, 20 came up to 6 clocks later, so the full-size link runs
used a column delay of 126 clocks. Repeated with the same segments, the link
model gave p50, p999 and largest latencies of 375, 475 and 525 ns at 8 x 8
(the same as the chip) and 625, 750 and 775 ns at 48 x 2 (chip 625, 750 and
750 ns), and payloads of 4.03 % and 4.64 % against the chip's 4.07 % and
4.58 %.

On the RTL with the take-while-free token hand-over (after the two-stage
sampler and the registered matrix boundary) the 48 x 2 chip was run at the
design point by ``make perf`` (section ``top``, ``PERF_TOP_SIZES=48x2``,
``PERF_TOP_SEGMENTS_48x2=3``, ``PERF_TOP_TRIGGERS_48x2=6000``) in three
segments of 2,000 triggers with seeds 1 to 3, side by side, merged by its
merge script. It lost 1 of 33,654 hits of triggered crossings (0.0030 %, a
tagged event, none drain-busy, none after the regions), decoded every event
with no extra hit, wrong ToT or failed assertion, and flagged the one event
that missed a hit. Its payload was 4.60 % and its latency p50, p999 and
largest 625, 750 and 750 ns. Of the 12,000 tokens of the 48-core columns, 9
came later than the link model's delay of 120 clocks, the latest by 5, so
the full-size link runs need a column delay of 125 clocks on this RTL,
against the 126 of the earlier calibration.

Later segments of the same run, seeds 4 to 17 with 1,000 triggers each, were
started by hand with the plusargs of ``make perf`` from the binary that
``make perf`` built, side by side, and merged with its merge script. Their
logs were merged apart from those of seeds 1 to 3, which were not kept, and
the table sums the counts of both. The 14 segments lost none of their
79,917 hits, decoded every event with no extra hit, wrong ToT, flag or
failed assertion, and the chip and the buffer rule agreed on all 97
lost leading edges. The payload was 4.59 % and the latency p50, p999 and
largest 625, 750 and 750 ns. Of their 28,000 tokens of the 48-core
columns, 3 came later than the link model's 120 clocks, the latest by
4 clocks, within the 125 clocks that the link runs use.

After the first three segments the ``link`` section of ``make perf`` was run
with ``PERF_TOP_SIZES=48x2`` on the same RTL, which took the column delay of
125 clocks from them. The link model repeated the three segments with
the chip's latency (625, 750 and 750 ns) and a payload of 4.63 % against the
chip's 4.60 %. The full-size periphery at the design point (seed 1, 20,000
triggers) gave a payload of 45.8 % with no truncated event and a
99.9th-percentile latency of 3,225 ns, and at 1.5 times the rate (seed 2,
20,000 triggers) every event complete, none without a tag or truncated, at a
payload of 67.2 %. They equal the figures of the earlier runs at 126 clocks, so the
token hand-over changed no figure of the link.

The RTL chip with the lost-hit flag was run at 1.5 times the rate by
``make perf`` (section ``top``, ``PERF_TOP_SEGMENTS_raised=10``) in ten
segments of 2,000 triggers with seeds 1 to 10, merged with its merge script.
Every segment passed with no failed assertion. Of 113,348 hits of triggered
crossings, 52 (0.046 %) were lost to region overflow, none of them
drain-busy, and none after the regions. The chip refused 1,843 leading edges
over all crossings, in agreement with the bench's buffer rule in every column
and crossing. 71 of the 20,000 events carried the lost flag. Every event that
missed a hit was among them, and 36 of them missed nothing. The payload was
4.7 % of four-lane capacity and no column stalled. With association
on the flag of event n also reads crossing n+1, and a lost edge of n+1 belongs
to event n only when it is the small partner of a large hit of n. The flag reads the whole chip, so at full size with 42
times the hits of 8 x 8 the share of flagged events will be far higher than
here. The 4,000 triggers of the earlier run below are from the RTL before the
flag.

The 192 x 224 chip (24 x 28 cores) was run at 1.5 times the rate on one lane,
which loads that lane about as the full chip loads four, over 500 triggers
in two segments of 250 (``one_lane_24x28`` of ``make perf``, section
``top``, seeds 1 and 2, on the present RTL, 62 minutes each). The payload
was 70.6 % of one-lane capacity. Of 29,920 hits of triggered crossings, 18
(0.060 %) were lost to region overflow, none of them drain-busy, and none
after the regions. Fifteen events carried the lost flag, every event that
missed a hit among them. The chip refused 697 leading edges over all
crossings, none drain-busy, in agreement with the buffer rule. No column
stalled. The 99.9th-percentile latency was 7.05 us, which has no target on
one lane. On the RTL with the lost-hit flag 300 triggers had given 8 of
17,879 hits lost, seven events flagged and 66.0 % of the lane.

The run at 1.5 times the rate has segments with seeds 1 and 2 of 2,000
triggers each, started by hand with the plusargs of ``make perf`` and merged
with its merge script. Every event was decoded with no extra hit, wrong ToT,
flagged event or failed assertion. The chip lost 341 leading edges to full
region buffers over all crossings, and its lost-hit outputs agreed with the
bench's buffer rule in every column and crossing. Seven of them were hits of
triggered crossings, and every hit missing from an event was one of them.
None was drain-busy, because the 8 x 8 chip reads an event out within 525 ns
(payload 4.7 %, no column stall), so no full buffer held an entry waiting for
its read. The full-size matrix drains far more slowly, and for it the region
model, which holds a triggered entry for 160 crossings, is the better figure.

On the present RTL, whose column ready comes from the core's own flops,
``make perf`` built the chip binaries (section ``top``) and the segments
were started by hand from them with its plusargs, at most three at a time
beside the layout, and merged with its merge script. The 48 x 2 chip at the
design point (seeds 1 and 2, 2,000 triggers each) had 7 of 8,000 column
tokens later than the link model's 120 clocks, the latest by 6, so the
column delay is 126 clocks, one more than on the take-while-free hand-over.
The ``link`` section, run whole with ``PERF_TOP_SIZES=48x2``, then gave
45.8 % payload, no truncated event and 3,225 ns at the 99.9th percentile at
the design point, and every event complete at 67.2 % payload at 1.5 times
the rate, the figures of the table. The model repeated the two segments at
625, 750 and 750 ns and 4.61 % against the chip's 625, 725 and 750 ns and
4.60 %. The 8 x 8 chip at 1.5 times the rate (``raised_8x8``, seeds 1 to
10, 20,000 triggers) gave the table's figures exactly: 52 of 113,348 hits
lost to region overflow, none drain-busy, none after the regions, 1,843
refused edges in agreement with the buffer rule, and 71 events flagged with
none missing a hit without the flag. The 8 x 8 chip at the design point
(``design_8x8``, seeds 1 to 10) gave its earlier figures exactly, 5 of
76,199 hits lost to region overflow and none after the regions, and the
48 x 2 chip (``design_48x2``, seeds 1 to 10) lost 2 of 113,726, both flagged,
with none after the regions and no column stall. No assertion failed in any
segment.

Not run
-------

- The drain-busy share of the full-size matrix at 1.5 times the rate was not
  measured, and neither was the region occupancy caused by column
  back-pressure.
- ``scripts/perf.sh`` was not run as a whole on the present RTL. Its
  ``top`` section built the chip binaries, and the segments were started
  from them by hand with its plusargs.
- The ``buffer`` section was not run again, because its bench compiles no
  RTL module. The ``region`` section was run again on the present RTL
  (``make perf`` section ``region``) and gave the figures of the table
  exactly, with every loss of the RTL matched by the buffer rule.

Simulation build and speed
--------------------------

The top-level tests of ``make test`` build the chip with ``omr_core`` made once
into a Verilator library. A whole-chip build at 64 x 64 without it grew past
9 GB and did not finish in an hour. Each top-level test starts in an initial
block of its own, because Verilator inlines every task into the process that
calls it, and one process holding all the tests became one C++ function that
took eight minutes to compile. The clocked C++ is compiled at ``-O1`` and the
start-up code at ``-O0``. Against Verilator's ``-Os`` this built the 56-column
merge-tree test in 52 s instead of 201 s and ran ``top_main`` a fifth faster.

The figures below were taken on the development machine while other jobs kept
it loaded, so an idle machine builds faster. Speeds are simulated clocks per
second of CPU time.

.. list-table::
   :header-rows: 1

   * - Matrix
     - Build
     - Simulation
   * - 64 x 64 (``top_main`` of ``make test``, coverage on)
     - 538 s of CPU for the core library and the chip, 0.96 GB peak
     - 220 clocks per second
   * - 192 x 224 (``top_large`` of ``make test-top``)
     - 258 s of wall time with three compile jobs
     - 20 clocks per second

At these speeds a 20,000-trigger run (6.4 million clocks) at 64 x 64 takes
about eight hours, so ``make test`` keeps its runs short and ``make perf``
splits its long runs into segments that run side by side.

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
by unit. They are from the RTL before the periphery strip, whose stations
and slices replaced the flush copies and the loss sum's adder tree in this
table, and the periphery has not been synthesized since. Its layout gives
the merge slice 1,722 cells and the loss sum of two halves 335 (section
Layout). The tag pool and the event FIFO are counted in the trigger manager,
and the record coder and the bit packer in the formatter.

.. list-table:: Cells, flops and area
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um^2)
   * - core (``omr_core``)
     - 83,693
     - 8,010
     - 10,556
   * - column without its cores (column head and spine)
     - 8,435
     - 2,386
     - 1,485
   * - broadcast spine
     - 36,866
     - 9,161
     - 6,093
   * - hit-OR chain
     - 162
     - 35
     - 25
   * - periphery
     - 430,654
     - 75,846
     - 62,257
   * - 56 end-of-column FIFOs
     - 302,320
     - 49,168
     - 41,735
   * - merge tree
     - 71,660
     - 13,980
     - 10,473
   * - trigger and tag manager
     - 29,911
     - 5,286
     - 4,202
   * - register file
     - 10,035
     - 2,150
     - 1,517
   * - lanes
     - 7,869
     - 1,326
     - 1,132
   * - formatter
     - 6,217
     - 878
     - 827
   * - loss sum
     - 3,572
     - 780
     - 679
   * - event builder
     - 3,062
     - 618
     - 477
   * - command decoder
     - 1,504
     - 211
     - 204
   * - block FIFO, with its four macros
     - 947
     - 174
     - 1,233
   * - ADC sequencer
     - 777
     - 119
     - 103
   * - calibration sequencer
     - 101
     - 20
     - 15
   * - periphery copies of the flush
     - 129
     - 25
     - 17
   * - reset pipe and stage, chip ID synchronizer and SEU gather
     - 58
     - 22
     - 12

The core takes 10,556 um^2 of cells against its 400 x 400 um footprint
(160,000 um^2), which is 6.6 %. The full-chip digital area is 28.52 mm^2:
28.37 mm^2 for the 2,688 cores, 0.062 mm^2 for the periphery and 0.089 mm^2
for the matrix level (56 columns without cores, the spine and the hit-OR
chain). The core, the column and the whole periphery are from the present
RTL. The rows of the periphery's units are from the RTL before the
registered matrix boundary, which added the broadcast register and the
boundary registers, about 1,100 flops in all.

The core, the column, the hit-OR chain and the periphery were synthesized
again after the lost-hit flag was added. The spine figures are from an
earlier run on the same RTL of the spine, which the flag does not touch. The
flag costs the core 17 flops and about 700 cells (the held loss bit of every
region and one more bit of the hit-OR register), and the trigger and tag
manager 611 flops, most of them the 512-bit loss ring with its read
register. The spine grew from 539 to 9,161 flops when its broadcast registers
were triplicated. Before, synthesis merged the pad registers of columns at the
same distance, which carry the same timing fields, and the kept copies of the
triplicated registers now stop that. A register per column foot is what the
layout needs anyway, because one register could not drive twelve column feet
across 4.8 mm at 320 MHz.

Timing
~~~~~~

.. list-table:: Worst slack in ps
   :header-rows: 1

   * - Unit
     - Setup, WC
     - Setup, BC
     - Hold, BC
   * - pixel region
     - 34
     - 288
     - -198
   * - core
     - 383
     - 459
     - -199
   * - column without its cores
     - 1,658
     - 1,723
     - -199
   * - broadcast spine
     - 1,401
     - 1,612
     - 1
   * - hit-OR chain
     - 1,587
     - 1,691
     - 17
   * - periphery
     - 1,369
     - 1,582
     - -199
   * - 56 end-of-column FIFOs
     - 1,413
     - 1,602
     - 25
   * - merge tree
     - 2,179
     - 2,620
     - 11
   * - trigger and tag manager
     - 1,564
     - 1,672
     - 27
   * - register file
     - 1,587
     - 1,684
     - 1
   * - lanes
     - 2,309
     - 2,681
     - 16
   * - formatter
     - 2,274
     - 2,667
     - 17
   * - loss sum
     - 1,235
     - 1,519
     - 11
   * - event builder
     - 1,923
     - 2,502
     - 19
   * - command decoder
     - 1,714
     - 1,747
     - 14
   * - block FIFO
     - 2,450
     - 2,744
     - -19
   * - ADC sequencer
     - 1,468
     - 1,629
     - 22
   * - calibration sequencer
     - 2,619
     - 2,832
     - 18
   * - reset pipe and stage, chip ID synchronizer and SEU gather
     - 1,740
     - 1,759
     - 1

The pixel region, the core and the column were synthesized again on the RTL
with the discriminator sampler, the token hand-over that takes a token only
while none is held and the registered matrix boundary, under the port
budgets relative to a leaf flop. The other rows are from the RTL before
those changes. The region has 5,115 cells (436 flops), the core 83,693
(8,010 flops) and the column without its cores 8,435 (2,386 flops). Before
the clock tree the reference leaf is clocked at the ideal edge, so the hold
figures of those three rows are the skew allowance of the input budget
(200 ps less a 30 ps clock-to-output time), which hold repair after the
clock tree closes. The region's worst setup path is the combinational path
from ``read_tag_i`` to ``readable_o`` between its two port budgets. In the
core no path from a region's ``tagged_o`` reaches ``up_ready_o`` any more.

A unit's slack is that of the worst path ending in it. No path fails setup at
WC, so no RTL was changed for timing. The worst paths of the core, the
periphery and the loss sum start at input ports and are set by the two port
delays. Between registers the worst slack at WC is 1,834 ps in the core and
1,923 ps in the periphery. The read of the loss ring in the trigger and tag
manager, a 512-to-1 selection registered one clock ahead of the issue slot,
leaves that unit 1,564 ps at WC.

The one hold failure is at the write data of the block FIFO macros. The
formatter's output register drives them directly, and the macro's Liberty
model asks for 50 ps of hold. This is left to hold repair after clock tree
synthesis. The other hold figures are those of input ports, whose minimum
delay is only 30 ps.

Triplication
~~~~~~~~~~~~

Every triplicated register kept its three copies through synthesis. The
netlists hold 1,239 groups in the periphery, 79 in the spine, 45 in the
column and five in the core.

Port-to-port paths
~~~~~~~~~~~~~~~~~~

The core, the matrix and the periphery meet their neighbours only through
port budgets or by abutment, so none of them may have a combinational path
from an input port to an output port. For these units ``make synth`` lists
every path from an input other than ``clk_i`` to an output with OpenSTA on
the WC netlist, before the SDC is read, so that the false paths on the reset,
the static inputs and the discriminator cannot hide one. The clear and preset
arcs of the flops are left out, and a latch, which the search does not pass,
fails the check like a path. The matrix is synthesized for
this at 8 x 8 cores with ``omr_core`` black-boxed. The black box hides
nothing, because a matrix path through a core would need a path from a core
input to a core output, which the core's own check excludes. The arcs of a
pixel region from ``read_tag_i`` to its outputs stay inside the core and are
not seen at its ports.

.. list-table:: Paths from an input port to an output port
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack at WC
     - Result
   * - core
     - 84,424
     - 739 ps
     - none
   * - matrix, 8 x 8 cores black-boxed
     - 62,993
     - 1,640 ps
     - none
   * - periphery
     - 437,770
     - 1,379 ps
     - none
   * - core with the former combinational column ready
     - 83,967
     - not kept
     - ``up_valid_i`` and ``up_word_i.token`` to ``up_ready_o``, check fails

The core and the matrix of this table are from the RTL with the column ready
taken from the core's own flops, the periphery from the RTL before the
periphery strip. Their slacks supersede the core and periphery rows of the
timing table above, which are from the earlier runs named there.

Gate level
~~~~~~~~~~

``make gate`` runs three benches on the netlists of ``make synth``: the reset
of the periphery and the core from X, one upset in every triplicated register
group of the periphery under traffic, and top-level tests on a 2 x 2 chip
built from the core netlist. With ``GATE_NETLISTS=pnr`` it takes the routed
netlists of the finished ``make pnr`` runs whose keys match the checkout
instead, and runs the reset bench, the 2 x 2 chip and ``gate_chip``, the
56-column periphery with a row of 56 cores. No bench has run on the routed
core or periphery yet. The benches and their results are in the verification
plan.

Layout
~~~~~~

``make pnr`` lays the chip out with the OpenROAD flow scripts (platform
asap7), one unit per run, from the configuration and SDC of ``make synth``.
The layout is hierarchical, because a run of about 60,000 cells needs some
18 GB and the matrix holds millions. A hardened unit enters its parent as a
macro, through the abstract and the WC and BC timing models that the flow
writes for it.

.. list-table:: Levels of ``make pnr``
   :header-rows: 1

   * - Level
     - Macros
     - Floorplan
   * - pixel region, end-of-column FIFO, merge node, merge slice, trigger
       manager, register file, event builder, formatter, lanes, loss sum
     - none
     - 40 % of the core area in cells after synthesis, 2 um margin
   * - core
     - 16 pixel regions on a 4 x 4 grid at 92 um
     - 390 x 390 um
   * - column
     - 8 cores at the 400 um pitch
     - 400 x 3,214 um, rows only in a foot band, a head band and the seven
       10 um channels between the cores
   * - matrix at 8 x 8 cores
     - 8 columns at the 400 um pitch
     - 3,217 x 3,300 um, rows only in the 47.5 um strip under the columns
   * - periphery at full size
     - 56 end-of-column FIFOs under their columns, 55 merge nodes and 9
       slices between the columns they join, the central units in a row
       around the merge root
     - 22,400 x 340 um, rows only in a central block and in bands of four
       rows every 41 um

Notes on the set-up:

- Every level repairs long nets in its design repair with a maximum wire
  length of 250 um (``syn/repair_buffers.tcl``), so no net of a millimetre
  runs without repeaters. ``make wire-delay`` measures what such a wire
  costs: 723 ps per mm at WC on M2 (specification, section Periphery strip).
- Each level's die, settings and floorplan procedures are files of its own
  (``syn/level_UNIT.mk`` and ``.tcl``), and only that level's key hashes
  them, with every file of ``syn/`` that its settings name.
- A level whose cells fill only part of its die keeps rows only where they
  go (``syn/level_rows.tcl`` cuts the flow's rows to the boxes of the
  level), because the detailed placer's grid covers every row, and the rows
  of the whole matrix die ran it out of 24 GB. The column and the matrix
  also move stray cells into the nearest row box before each detailed
  placement (``syn/level_legalize.tcl``), and the column places with the
  quadratic stage only, because the spreading stage scattered its cells
  over 3.2 mm and design repair then put in 173,000 buffers.
- The core repairs hold with 60 ps to spare (``HOLD_SLACK_MARGIN``). Its
  first complete route moved hold by up to 50 ps after repairs with 20 ps
  to spare and missed by 30 ps on 117 flops behind its input ports, with
  2,507 hold buffers. The minimum input delay is unchanged. With 60 ps the
  core's present run inserted 5,196 hold buffers after clock-tree synthesis
  and 91 after global routing, 5,287 in all against 2,507. Its stages from
  synthesis to global routing took 37 minutes, at a peak of 2.0 GB.
- The periphery builds its clock tree from the pin over the merge root on
  M6 and M7 with a buffer every 100 um, balanced to the macros' clock pins
  through their insertion delays. Right after clock-tree synthesis, and
  again after hold repair, the run reads the skew and insertion budgets
  from the SDC (200 ps and two periods) and stops before routing when the
  tree misses either (``syn/level_clock_check.tcl``).
- The core is 390 x 390 um on the 400 um pitch of the matrix. The 10 um
  channels between neighbouring cores carry the column bus from core to core
  and the power grid, because the router of the matrix cannot pass over a core
  that uses every routing layer.
- The per-pixel ports of the matrix (discriminator inputs and analog settings)
  end on the front ends inside each core's footprint. The matrix run removes
  them from its top after reading the RTL, so they stay pins of the core
  macros and are not routed to the matrix edge.
- The minimum arrival at a data input is a flop's clock-to-output time at
  the fast corner (30 ps) less a skew allowance, relative to the unit's own
  clock at a leaf flop (the reference pin of the SDC). The allowance is
  200 ps in the core and the matrix, 30 ps in the periphery's macros and
  50 ps in the pixel region, whose parent repairs the nets to it. At 100 ps
  the periphery's macros took nearly as many hold buffers as logic cells
  (1,558 in a merge node of 3,501 cells, 6,850 in the loss sum of 14,373),
  so their minimum input delay is now their own leaf clock and the
  periphery, whose strip has room between the macros, repairs hold on the
  nets between them through their timing models. The first
  run of the region with 200 ps took 843 hold buffers for its 5,115 cells
  and missed hold and removal at BC by 9 ps and setup at WC by 0.5 ps. With
  50 ps it took 55 hold buffers and met setup with +10 ps, but the detailed
  route left hold and removal at BC 4 ps short of the repair, so hold is now
  repaired with 20 ps to spare (``HOLD_SLACK_MARGIN``). The
  earlier budget of 70 ps from the ideal edge lay inside the unit's own
  insertion delay, so hold repair buffered most input bits (8,029 hold
  buffers in the core). The core row and column inputs are tied off and are
  false paths. The discriminator inputs are asynchronous, so their hold is
  not timed, but the wire from a pin to its first sampler stage is bounded
  by the tolerance of the sampling instant (800 ps, specification, section
  Clocking and reset): 200 ps inside the pixel region, and 600 ps in the
  core from its pins to the region's pins. The sign-off report gives that
  slack of both levels as ``WC sampling``. Above the core the flow can place
  the pins only on the die edge, so the matrix does not bound them. The
  parent times the same paths again through the macro models, with the real
  arrival from its own clock tree, and repairs any hold left there.
- Before clock-tree synthesis the asynchronous pins of the flops are not
  timed, because the reset nets are not yet buffered. The flow's hook at
  clock-tree synthesis removes that exception, so recovery and removal from
  each unit's reset synchronizer to its flops are repaired and reported at
  both corners. Only the reset port stays a false path.
- Before global routing every unit puts a routing obstruction on the layer
  above each of its edge pins, over the pin and 0.15 um around it, and
  removes it again before its abstract is written. A parent reaches a
  macro's pin with a via from that layer, and without the obstruction a
  pixel region's own M5 wire ran beside the pin ``bcast_i[125]``, so the
  core's router found no access point for it (DRT-0073).
- The core, the matrix and the periphery use the platform's grid for macro
  designs with two changes. The vias between the M1 and M2 rails have at
  most four cuts each, because the full arrays put 11 million V1 cuts on the
  mostly empty rails of the core and its detailed router grew past 17 GB in
  its first iteration. And the level's grid adds stripes on the layer above
  each macro's power pins (M7 over the pixel regions and the periphery's
  units, whose pins are M6, and M8 over the cores, whose pins are M7), with
  one macro grid per pin layer joining the pins to them. The platform's
  grid only joins M5 pins to M6 stripes, so the core's first complete route
  left the VDD pins of all 16 regions unconnected (PSM-0069), and the
  periphery's register files, with M4 pins, stopped its grid. The
  periphery's grid takes about 9 minutes and 6 GB.
- A unit's abstract writes an obstruction that continues a pin's own wire
  along its track as part of the pin. The core's first complete route kept 32
  end-of-line keep-out violations at the M5 pin ``tot_o[12]`` of every
  region, whose own wire runs 0.05 um past the pin's end and which the
  core's router took for a foreign shape. The abstract script is part of
  the parent's key, not of the unit's, and ``make pnr`` writes a finished
  unit's abstract again when the script changes.
- The floorplan of each level that places macros (macro sites, pin sides and
  any fixed cells) is a file of its own, ``syn/level_UNIT.tcl``, and only
  that level's key hashes it.
- The column's ready (``up_ready_o``) of the core comes from its hold and
  skid flops alone. It used to follow ``up_valid_i`` and the token flag,
  and the core's first complete route missed setup by 57 ps on that
  feed-through, whose three gates had then been fixed in a row under the
  top edge. That placement is gone with the path.
- The periphery's four register files of the block FIFO sit in the row of
  units near the merge root. The flow's macro placer had put them at the
  far end of the strip, 10 mm from the event builder and formatter.
- The end-of-column FIFO takes its column as a static input, so one hardened
  FIFO serves all 56 columns.
- The core, the matrix and the periphery hold about 1 % of standard cells.
  Their global placement runs without the timing- and routability-driven
  modes and with a higher starting density penalty, because the core's cells
  did not spread beyond 58 % overflow otherwise.
- ``make pnr`` starts the critical chain first (pixel region, core, column,
  matrix, one after the other with four threads unless ``PNR_CORES`` says
  otherwise) and lays out the periphery's
  macros beside it, two at a time with two threads each, then the periphery
  with four. Eight detailed routes side by side once ran the machine out of
  memory.
- Each run lives in a cache outside the work tree (``PNR_CACHE``, by default
  under the user's cache folder), in a folder named by a key. The key is a
  hash of the unit's RTL files, the configuration, SDC and layout scripts,
  the tool versions and the keys of the macros it places
  (``scripts/pnr_key.py``). A run whose key has finished is used again, and an
  unfinished one resumes at its last finished stage. Nothing of the layout is
  committed.
- ``scripts/pnr_report.py`` reads the run of each unit under the key of the
  checkout: routed nets, the slack of each corner for setup, hold, recovery
  and removal from a report written at the end of the run, the hold buffers
  from the logs of clock-tree synthesis and global routing, the DRC
  count, cells, area and utilization from the flow's metrics, and run time and
  peak memory from the stage logs. A missing report, a missing line or a line
  it cannot parse fails the unit.

Results
^^^^^^^

The table below is the output of ``python3 scripts/pnr_report.py --rst``
(``make pnr``) when this landing closed. ``make pnr`` started from an empty
cache on an eight-core machine with ``PNR_CORES=4`` and ``PNR_JOBS=2``,
while builds, simulations and a CI run went on beside it. The pixel region,
the core and the nine macros of the periphery meet the sign-off rule at both
corners.

- The core took 98 minutes at a peak of 9.0 GB, with 5,287 hold buffers,
  and meets the sampling bound of 600 ps with +317 ps at WC. Its worst hold
  slack is +4 ps at BC after the repair with 60 ps to spare.
- The pixel region took 17 minutes at 3.2 GB and meets its sampling bound
  of 200 ps with +122 ps at WC.
- The trigger manager, the largest macro, took 70 minutes at 9.5 GB in its
  detailed route. The other macros took 1 to 23 minutes.
- The column's first run on the real core was killed by the kernel for
  memory at 12.0 GB in its global route, while a CI run and the periphery's
  placement went on beside it. The second run had reached the sixth of the global
  router's 30 extra iterations against overflow, at 12.6 GB and about
  four minutes an iteration, when this landing closed. The matrix waits for
  the column.
- The periphery's run on the present RTL stopped twice in its floorplan,
  because the stack of its real macros needs 315 um of the 300 um strip, and
  on a 340 um strip twice in detailed placement, with two cells of the strip
  out of reach of every row. With the legalizing hook of the column it
  passed detailed placement (31 minutes, 3.9 GB, 159,809 buffers of design
  repair on 24,145 nets) and stopped at its clock check: 9,626 ps of
  insertion delay and 4,037 ps of skew at WC and 6,286 ps and 2,805 ps at
  BC, against the SDC's 6,250 ps and 200 ps.

.. list-table:: Layout results of ``make pnr``
   :header-rows: 1

   * - unit
     - key
     - cells
     - hold buffers
     - macros
     - area um2
     - util %
     - routed
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
     - WC sampling
     - min
     - GB
     - sign-off
   * - pixel_region
     - 129d4b976a32380b
     - 5,862
     - 103
     - 0
     - 685
     - 42.6
     - 5,497 of 5,497
     - 0
     - 2 (0)
     - 68 (0)
     - 162 (0)
     - 13 (0)
     - 1275 (0)
     - 71 (0)
     - 1531 (0)
     - 13 (0)
     - 122 (0)
     - 17
     - 3.2
     - PASS
   * - core
     - c141fd0da17f5d42
     - 34,624
     - 5287
     - 16
     - 34,311
     - 23.5
     - 19,894 of 19,894
     - 0
     - 317 (0)
     - 89 (0)
     - 414 (0)
     - 4 (0)
     - 1879 (0)
     - 139 (0)
     - 2279 (0)
     - 52 (0)
     - 317 (0)
     - 98
     - 9.0
     - PASS
   * - column
     - MISSING: run 6c81ee6399d98427 has not finished
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
   * - matrix
     - MISSING: run 30ba84431dc918c1 has not finished
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
   * - eoc_fifo
     - 758dc2604988f747
     - 6,250
     - 68
     - 0
     - 804
     - 42.9
     - 5,797 of 5,797
     - 0
     - 833 (0)
     - 61 (0)
     - 1314 (0)
     - 17 (0)
     - 1321 (0)
     - 62 (0)
     - 1566 (0)
     - 18 (0)
     - -
     - 18
     - 2.4
     - PASS
   * - merge_node
     - 61d8083ae06641c4
     - 2,165
     - 222
     - 0
     - 252
     - 49.5
     - 2,154 of 2,154
     - 0
     - 173 (0)
     - 54 (0)
     - 367 (0)
     - 16 (0)
     - 1604 (0)
     - 54 (0)
     - 1694 (0)
     - 18 (0)
     - -
     - 5
     - 1.4
     - PASS
   * - merge_slice
     - 92f3cac28192265b
     - 1,722
     - 167
     - 0
     - 210
     - 49.4
     - 1,610 of 1,610
     - 0
     - 1313 (0)
     - 59 (0)
     - 1562 (0)
     - 18 (0)
     - 1606 (0)
     - 69 (0)
     - 1701 (0)
     - 24 (0)
     - -
     - 3
     - 1.3
     - PASS
   * - trigger_manager
     - 4e27f796a3debf0b
     - 31,616
     - 67
     - 0
     - 4,356
     - 41.7
     - 29,537 of 29,537
     - 0
     - 359 (0)
     - 71 (0)
     - 1045 (0)
     - 18 (0)
     - 830 (0)
     - 74 (0)
     - 1350 (0)
     - 20 (0)
     - -
     - 70
     - 9.5
     - PASS
   * - global_regs
     - a868df1e2bf47d3f
     - 13,101
     - 503
     - 0
     - 1,715
     - 45.9
     - 12,383 of 12,383
     - 0
     - 914 (0)
     - 65 (0)
     - 1378 (0)
     - 16 (0)
     - 1027 (0)
     - 70 (0)
     - 1441 (0)
     - 24 (0)
     - -
     - 23
     - 4.6
     - PASS
   * - event_builder
     - 36121a5b3d92156f
     - 4,242
     - 192
     - 0
     - 550
     - 46.3
     - 4,058 of 4,058
     - 0
     - 684 (0)
     - 61 (0)
     - 1293 (0)
     - 18 (0)
     - 1297 (0)
     - 66 (0)
     - 1546 (0)
     - 22 (0)
     - -
     - 9
     - 2.8
     - PASS
   * - formatter
     - 43c320d6650c4944
     - 7,029
     - 456
     - 0
     - 891
     - 44.1
     - 6,744 of 6,744
     - 0
     - 824 (0)
     - 65 (0)
     - 1351 (0)
     - 18 (0)
     - 1442 (0)
     - 76 (0)
     - 1599 (0)
     - 24 (0)
     - -
     - 16
     - 2.6
     - PASS
   * - lanes
     - afa75c4467add0ff
     - 9,377
     - 187
     - 0
     - 1,229
     - 43.7
     - 8,724 of 8,724
     - 0
     - 1000 (0)
     - 66 (0)
     - 1410 (0)
     - 16 (0)
     - 1000 (0)
     - 89 (0)
     - 1410 (0)
     - 31 (0)
     - -
     - 16
     - 3.3
     - PASS
   * - loss_sum
     - 971a57122bbd5c7b
     - 335
     - 33
     - 0
     - 33
     - 56.3
     - 312 of 312
     - 0
     - 1236 (0)
     - 61 (0)
     - 1523 (0)
     - 17 (0)
     - 1637 (0)
     - 73 (0)
     - 1712 (0)
     - 27 (0)
     - -
     - 1
     - 1.1
     - PASS
   * - periphery
     - MISSING: run 33b7e97e3e7588e0 has not finished
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -

Slacks are in ps, with the total negative slack in parentheses. Cells
count every standard cell of the unit's own level, hold buffers included,
and run time is the sum of the stage logs. The sign-off rule is every net
routed, no DRC violation, and no negative setup, hold, recovery or removal
slack at either corner, besides the sampling bound of the pixel region and
the core.

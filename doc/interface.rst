Oman-ROC interface specification
================================

Oman-ROC is the digital half of a hybrid pixel readout chip. Hits stay in the
pixel regions until a trigger asks for them. A triggered crossing is tagged in
the regions that hold it, drained core by core down its column, merged across
columns in trigger order, formatted into 64-bit blocks and sent on one, two or
four 64b/66b lanes. This document gives everything seen at the ports and in
the registers, with enough detail to verify the block without its RTL.

Widths, codes and constants named here are defined in ``omr_pkg`` and the
command symbol table ``omr_symbols_pkg``.

Parameters and ports
--------------------

.. list-table:: Top-level parameters of ``omr_top``
   :header-rows: 1

   * - Parameter
     - Default
     - Range tested
     - Meaning
   * - ``CORE_ROWS``
     - 48
     - 8 to 24
     - cores per column (8 pixel rows each)
   * - ``CORE_COLS``
     - 56
     - 8 to 28
     - core columns (8 pixel columns each)
   * - ``BUFFER_DEPTH``
     - 8
     - 4 to 16
     - latency-buffer entries per region
   * - ``NUM_TAGS``
     - 32
     - 8 to 64
     - internal tags, so events in flight in the matrix
   * - ``MAX_LATENCY``
     - 500
     - 16 to 500
     - largest latency the register accepts, in crossings

The pixel matrix has ``8*CORE_ROWS`` rows and ``8*CORE_COLS`` columns.

.. list-table:: Top-level ports of ``omr_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - 320 MHz readout clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low chip reset
   * - ``chip_id_i``
     - in
     - 3
     - chip address on the shared command line, static
   * - ``cmd_nibble_i``
     - in
     - 4
     - recovered command stream, one nibble per crossing, bit 3 first
   * - ``discriminator_i``
     - in
     - rows x cols
     - asynchronous discriminator output of every pixel, ``[row][col]``
   * - ``bx_clk_o``
     - out
     - 1
     - 40 MHz crossing clock for the front end, CDR and serializers
   * - ``lane_word_o``
     - out
     - 4 x 32
     - one word per lane per crossing, bit 31 sent first
   * - ``pixel_analog_o``
     - out
     - rows x cols x 10
     - threshold trim, feedback trim and injection enable of every pixel
   * - ``cal_inject_o``
     - out
     - 1
     - injection strobe, one crossing long
   * - ``cal_fine_delay_o``
     - out
     - 5
     - fine-delay code of the injection strobe
   * - ``hit_or_o``
     - out
     - 4
     - hit-OR of the four pixel groups
   * - ``adc_select_o``
     - out
     - 3
     - ADC channel select
   * - ``adc_start_o``
     - out
     - 1
     - one-clock conversion start
   * - ``adc_valid_i``
     - in
     - 1
     - one-clock conversion done
   * - ``adc_data_i``
     - in
     - 12
     - conversion result, valid with ``adc_valid_i``

Clocking and reset
------------------

The block has one clock, ``clk_i``. A crossing is eight clock cycles, phases 0
to 7, counted by a phase counter in the periphery. Per-crossing logic runs on
``clk_i`` under a one-in-eight enable. Apart from ``rst_ni``, the only
asynchronous input is ``discriminator_i``.

- ``bx_clk_o`` is a register that is high in phases 0 to 3 and low in phases 4
  to 7. Crossing 0 begins with the first rising edge of ``bx_clk_o`` after
  reset.
- ``cmd_nibble_i`` is sampled on the clock edge that ends phase 7 of a
  crossing. The testbench changes it in phases 0 to 3.
- ``discriminator_i`` may change at any time. The sample of crossing ``n`` is
  its level on the clock edge that ends phase 5 of crossing ``n`` (the sampling
  instant), so a change in phases 0 to 5 of crossing ``n`` is seen in crossing
  ``n`` and a change in phase 6 or 7 first in crossing ``n+1``. A change inside
  the setup and hold window of the sampling instant may be seen in either
  crossing, but every flop of the pixel sees the same value. The instant is
  the clock edge at stage one of the sampler less the wire delay from the
  pin, which is at most 800 ps (the tolerance of the sampling instant). The
  clock insertion delay moves every pixel alike and is not part of it.
- ``lane_word_o`` changes on the clock edge that starts phase 0 and holds for
  the crossing, so the serializers take it on the falling edge of
  ``bx_clk_o``.

Every pixel enters a two-stage sampler. Stage one is the only flop that
``discriminator_i`` reaches and loads on the sampling instant. Stage two loads
stage one on the edge that ends phase 6, and the strobe that ends phase 7 takes
stage two into the region and the hit-OR. Each stage is enabled in its one
clock per crossing, so the pin is taken at one known instant and the pixel
flops behind it toggle at most once per crossing. The crossing-level latencies
in this document count from the strobe.

``rst_ni`` is the only reset, and there is one reset domain, so no part of the
block can be reset alone. It asserts asynchronously in every flop. Its release
passes the reset synchronizer (two stages) and then a distribution pipeline of
``RESET_STAGES`` (4) stages, which the matrix splits between its edge, the
columns and the cores and column heads. The periphery strip adds one stage in
each of its stations for the readout parts out on the strip (see Periphery
strip). We number the rising edges of ``clk_i`` after the rising edge of
``rst_ni`` from 1.

- The central units of the periphery, every column head and every core leave
  reset on edge 6, so their flops first change on edge 7. The end-of-column
  FIFOs, merge nodes and slices ``h`` stations out along the periphery strip
  leave reset on edge ``6 + h``, at most on edge 12 at 56 columns.
- The clock between edges 6 and 7 is phase 7 of crossing -1, in which the
  periphery launches the strobe of crossing 0 into the matrix.
- ``bx_clk_o`` rises on edge 7. Phase ``p`` of crossing ``n`` is the clock after
  edge ``7 + 8n + p``. The nibble of crossing ``n`` is sampled on edge
  ``15 + 8n``, the edge on which ``bx_clk_o`` rises for crossing ``n+1``, and the
  discriminators of crossing ``n`` on edge ``13 + 8n``.

Every unit that sends or takes a transfer, by valid and ready or by a pulse,
leaves reset on edge 6, except the readout parts out on the periphery strip,
which leave reset with their station. Valids and pulses are low in reset, so
no transfer can start while either side is in reset, and none is lost at the
release. For the readout parts on the strip the argument is given under
Reset distribution in Periphery strip. The registers between the units, the
broadcast stations along the matrix edge and the column spines and the return
registers of the columns and the matrix edge, leave reset on edges 4 and 5 and
carry only reset values until the units start.

While the internal reset is asserted no port takes a transfer. The block
ignores ``cmd_nibble_i``, ``discriminator_i`` and ``adc_valid_i``, drives
``bx_clk_o`` low, every lane word to zero and every other output to zero.

A reset asserted in mid-traffic ends everything in flight. Frames being
received, decided commands, triggers not yet issued and pending injections are
dropped. Every queue is emptied, which covers the latency buffers, the column
heads, the column stages, the end-of-column FIFOs, the merge tree, the tag
pool, the event-order FIFO, the readback queue and the block FIFO. The
registers and the pixel configuration return to their reset values, every
counter and the L1ID are cleared, and the BCID is zero again in crossing 0.
After the release the block starts as it does after power-on, and no hit,
trigger, record, readback or block from before the reset is sent after it.

.. list-table:: First accesses after the release of ``rst_ni``
   :header-rows: 1

   * - Access
     - Outcome
   * - ``cmd_nibble_i``
     - The first nibble sampled is that of crossing 0, on edge 15, and its bit
       3 is the first bit searched. Nibbles present before edge 15 are never
       sampled.
   * - ``discriminator_i``
     - The first sample is that of crossing 1, on edge 21, and every earlier
       sample counts as zero. A pulse held high through the release therefore
       has its leading edge in crossing 1 with stamp 1. Crossing 0 has no
       sample, because its sample strobe would leave the periphery in phase 5
       of crossing -1, while the periphery is still in reset.
   * - Register write
     - Nothing is decoded before lock, so every register keeps its reset value
       until the first write after lock. With sync frames from crossing 0 and
       the reset ``lock_syncs`` of 4, the first decoded frame ends in crossing
       19. The earliest write (``WRREG`` in crossings 16 to 19, three
       ``DATA`` frames in 20 to 31) is decided in crossing 33 and takes effect
       as any write does. The earliest read (``RDREG`` in 16 to 19, ``DATA``
       in 20 to 23) is decided in crossing 25.
   * - ``adc_valid_i``
     - Ignored, because no conversion is outstanding.

Time stamp, BCID and crossing numbering
---------------------------------------

Crossings are numbered from crossing 0 after the latest reset. Crossing ``n``
has time stamp ``n mod 512``. Neither BCR nor ECR changes the time stamp.
The BCID counter is 16 bits. It is zero in crossing 0, increments every
crossing and wraps. A BCR decided in crossing ``d`` makes crossing ``d+1`` have
BCID zero.

Command protocol
----------------

Line code
~~~~~~~~~

The command stream is a serial bit stream, delivered four bits per crossing in
``cmd_nibble_i`` with bit 3 first. It carries 16-bit frames of two 8-bit
symbols, the type symbol first, each sent most significant bit first. Every
symbol has exactly four ones.

The 70 words of weight four fall into rotation cycles of length 8 (eight
cycles), 4 and 2. Along each cycle, starting from its smallest member, even
rotations form the type class and odd rotations the data class, 35 symbols
each. Neighbours on a cycle are in opposite classes, so after a one-bit slip
every later symbol either loses its weight or becomes a symbol of the other
class. ``scripts/gen_symbols.py`` writes the table into ``omr_symbols_pkg``,
with the type symbols in the order of the table below.

.. list-table:: Type symbols
   :header-rows: 1

   * - Name
     - Symbol
     - Data symbol carries
   * - ``TRIGGER_p`` (p = 1 to 15)
     - 8'h5C for p = 1, type-class entries 1 to 14 in ascending order for
       p = 2 to 15
     - trigger tag, 5 bits
   * - ``SYNC``
     - 8'h0F
     - must be ``SYNC_DATA`` (8'hE2)
   * - ``IDLE``
     - 8'h6C
     - must be ``IDLE_DATA`` (8'hE4)
   * - ``ECR``
     - 8'h71
     - any data value, ignored
   * - ``BCR``
     - 8'h72
     - any data value, ignored
   * - ``CAL``
     - 8'h74
     - chip field
   * - ``WRREG``
     - 8'h9C
     - chip field
   * - ``RDREG``
     - 8'hAC
     - chip field
   * - ``DATA_k`` (k = 0 to 7)
     - 8'hB1, 8'hB2, 8'hB4, 8'hC3, 8'hC5, 8'hC6, 8'hC9, 8'hCA
     - 5 data bits, giving the byte ``{k, value}``

Data value ``v`` (0 to 31) is data-class entry ``v`` in ascending order. Entries
32 and 33 are ``SYNC_DATA`` and ``IDLE_DATA``. Type-class entries 30 to 34 and
data-class entry 34 are unassigned.

No valid frame, whatever its data, is a rotation of the sync frame, and the 16
bits at any of the 15 wrong alignments across two consecutive valid frames
never equal the sync frame. A decoder searching a stream of valid frames can
therefore lock only at the frame alignment. The generator fails if the table
loses this property.

The chip field is the data value ``{broadcast, chip_id[2:0], 0}``. A command
with the chip field is executed when ``broadcast`` is set or ``chip_id``
equals ``chip_id_i``, and otherwise ignored without being counted.

ECR and BCR accept the data values 0 to 31, and the host sends them with value
0. ``SYNC_DATA``, ``IDLE_DATA`` and the unassigned data symbol are valid only
where the table names them, and a chip field with bit 0 set is invalid. A
``WRREG`` or ``RDREG`` frame for another chip still opens a register command,
which takes its ``DATA`` frames and is then discarded, so those frames are not
stray. A header abandons an incomplete command and counts in ``CMD_PROTOCOL``
whichever chips the two address.

Frames
~~~~~~

.. list-table:: Commands
   :header-rows: 1

   * - Command
     - Frames
     - Effect
   * - sync
     - ``SYNC``
     - frame lock, otherwise no effect
   * - idle
     - ``IDLE``
     - none
   * - trigger
     - ``TRIGGER_p`` with tag
     - one triggered crossing per set bit of pattern ``p``
   * - ECR
     - ``ECR``
     - the next L1ID assigned is zero
   * - BCR
     - ``BCR``
     - the BCID of the next crossing is zero
   * - calibration
     - ``CAL``
     - starts the injection sequencer
   * - register write
     - ``WRREG``, then ``DATA`` frames with address, data[15:8], data[7:0]
     - writes one register
   * - register read
     - ``RDREG``, then a ``DATA`` frame with the address
     - sends one readback block

Trigger, sync, idle, ECR, BCR and calibration frames may stand between the
frames of a register write or read, which then continues. A ``WRREG``,
``RDREG`` frame that arrives while a write or read is incomplete abandons the
incomplete one, and a ``DATA`` frame with no command in progress is dropped.
Both count in ``CMD_PROTOCOL``.

Lock
~~~~

After reset the decoder is unlocked and searches all 16 bit alignments for sync
frames. It locks after ``lock_syncs`` sync frames in a row at one alignment
(a value of zero acts as one), and decodes frames at that alignment from then
on. While unlocked nothing is decoded or counted.

A frame is invalid when its type symbol is not one of the 30 assigned type
symbols, or its data symbol is not valid for that type. An invalid frame is
dropped, counts in ``CMD_INVALID``, and abandons any incomplete register write
or read. After ``unlock_invalids`` invalid frames in a row (zero acts as one)
the decoder drops lock and searches again.

While unlocked, the decoder follows the alignment of the latest sync frame
found at any bit position. A sync frame that ends 16 bits after the previous
one at that alignment raises the count. Any other frame at that alignment
clears it, and a sync frame at another alignment starts a new count of one.
Only frames whose 16 bits were all sampled after reset are searched. The sync
frame that completes the lock is not decoded, and decoding starts with the
frame after it.

A dropped frame counts once in ``CMD_INVALID``, whether it is dropped for its
own symbols or for its successor, so a frame with an unassigned type symbol
costs two counts, its own and its predecessor's. The invalid frames in a row
are the frames dropped since the last executed frame. Every executed frame ends
the row, including sync and idle frames, commands for another chip and stray
``DATA`` frames. When lock drops no frame is pending, and the incomplete
register command was already abandoned by the invalid frame without a
``CMD_PROTOCOL`` count. The search resumes with the bit after the type symbol
that completed the dropping decision, so a sync frame that ends in the same
crossing already counts.

Execution
~~~~~~~~~

A bit slip inside the data symbol of a frame can turn it into another valid
data symbol, because two data symbols may share their first five bits. The
slip is only visible from the next frame on. A frame is therefore executed
only once the type symbol of the following frame has arrived and is one of the
assigned type symbols. Otherwise the frame is dropped and counted in
``CMD_INVALID``, and its successor is judged on its own. A trigger frame that
is dropped, for an invalid data symbol or for an invalid successor, also
counts in ``TRIG_LOST``. It takes no L1ID.

Let ``c`` be the crossing in which the last bit of a frame is sampled. The
decision is taken in crossing ``c+2``, when the following type symbol is
complete, at every bit alignment.

Triggers
--------

Latency and triggered crossings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``L`` be the latency register, ``c`` the crossing in which the last bit of
a trigger frame is sampled, and ``p`` its pattern. Pattern bit 3 is position
0, bit 2 position 1, and so on. Each set bit at position ``k`` triggers crossing

``n = c - L + k``

The latency register holds values from ``MIN_LATENCY`` (16) to ``MAX_LATENCY``.
A write below or above that range stores the nearest limit.

Every triggered crossing becomes one event. Events are numbered by L1ID in the
order of the frames that triggered them, and by position within a frame. The
L1ID counter is 16 bits, zero after reset, and wraps. ECR makes the next
assigned L1ID zero. Events triggered before the ECR keep their numbers. No
L1ID is ever skipped.

The header BCID of crossing ``n`` is the BCID counter value of the decision
crossing ``c+2`` minus ``L+2-k``, modulo 2^16. It equals the BCID that crossing
``n`` had unless a BCR was decided between them.

Tags
~~~~

Each triggered crossing takes an internal tag from a pool of ``NUM_TAGS``
tags. A tag returns to the pool when the event that holds it is closed by the
event builder. A triggered crossing that finds no free tag still takes its
L1ID and becomes an empty event, flagged ``empty`` in its header, with no
records. It counts in ``EMPTY_EVENTS``. Triggered crossings are issued to the
matrix one per crossing, so the four crossings of one frame go out on four
consecutive crossings.

Event-order FIFO and run entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every triggered crossing enters the event-order FIFO as a descriptor (L1ID,
BCID, trigger tag, position, internal tag or empty flag). The FIFO holds
``EVENT_FIFO_DEPTH`` entries. When it is nearly full, further triggered
crossings take no tag and are coalesced into run entries (first L1ID, first
BCID, count). Every event a run expands to has the ``empty`` and
``coalesced`` flags set, consecutive L1IDs from the first, and the BCID of the
run's first event. ECR and BCR close the open run, so a later trigger starts a
new one. The bound on pending runs is given below.

Issue slots and run entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Position ``k`` of a trigger frame is issued in crossing ``c+3+k``. Each crossing
has one issue slot, in phase 2, and ``trig_valid`` is driven in phase 3. A
tagged crossing takes the lowest-numbered free tag. A tag can be taken in an
issue slot from the third clock after the close of its event (see Event
builder). The descriptor of an empty event carries tag zero.

The last ``RUN_RESERVE`` (8) entries of the event-order FIFO are kept for run
entries. A triggered crossing that finds fewer than 56 entries occupied in its
slot gets a descriptor of its own. From 56 entries on it takes no tag and joins
the open run, or opens a new run entry. At most eight runs are therefore opened
while the FIFO stays nearly full. A run entry holds the L1ID, BCID, trigger tag
and position of its first event and its event count.

ECR and BCR close the open run in the next issue slot. While all 64 entries are
occupied, the closure waits until an entry is free. The run stays open
meanwhile, so triggered crossings decided in that time join it with
consecutive L1IDs, and the L1ID reset of an ECR waits with the closure. BCR
clears the BCID counter at once. A run is also closed when it reaches 65535
events. A triggered crossing that finds the FIFO full and the open run at 65535
events is dropped. It takes no L1ID and counts in ``EMPTY_EVENTS``. This is the
only case in which a triggered crossing makes no event.

After reset, expiry starts from ``MAX_LATENCY`` and moves to the latency
register as it does after a write.

Expiry and latency changes
~~~~~~~~~~~~~~~~~~~~~~~~~~

The expiry stamp of crossing ``x`` is ``x - L - EXPIRY_MARGIN`` modulo 512, with
``EXPIRY_MARGIN`` = 11. An untriggered entry whose stamp equals the expiry stamp
is released. The margin covers frame decoding, the execution delay, one
triggered crossing per crossing and the broadcast, so every trigger reaches the
regions before the entries it names expire.

The trigger manager launches the expiry stamp of crossing ``x`` in phase 0 of
crossing ``x-1``, one crossing ahead like the strobe. The regions hold it from
phase 0 of crossing ``x``, and an entry it releases is free for the leading
edges of crossing ``x``. With a steady latency, an untriggered entry of
crossing ``m`` therefore holds its place for the edges of crossings ``m+1`` to
``m+L+10``.

When the latency is lowered, the expiry stamp sweeps through every stamp the
new setting skips, one per clock, before it follows the new window. When it is
raised, expiry pauses until the window catches up. Both start in the clock in
which the trigger manager first sees the new latency. Regions compare the
expiry stamp on every clock, not only on crossing boundaries, so no stamp of
the sweep is missed. After a latency write, triggers decided in the next
``MAX_LATENCY + EXPIRY_MARGIN`` crossings see the new latency, and hits from
crossings before the write may be missing from their events.

Lost-hit flag
~~~~~~~~~~~~~

The ``lost`` bit of the event header (bit 11 of the header block) marks an
event that may miss a hit because a leading edge found no free entry in its
region. An event without ``lost``, ``truncated``, ``timeout`` or ``empty`` holds
every hit of its crossing, and with association on every small hit of the next
crossing that moved into it.

A region raises its loss bit for crossing ``n`` when a leading edge of crossing
``n`` finds no free entry at the strobe that ends phase 7, which are exactly the
edges that count in the loss counter. Every core ORs its 16 regions, and the
column and edge stations OR the cores along the hit-OR chain as a fifth group,
which the hit-OR enables never mask. ``omr_matrix`` drives the OR over the whole matrix
on ``lost_o`` during crossing ``n + LOSS_DELAY``, with ``LOSS_DELAY`` = 3, one
crossing behind the hit-OR groups of the same crossing.

The trigger and tag manager keeps a ring of 512 bits, one per stamp. In phase 7
of crossing ``x`` it writes bit ``(x - 3) mod 512`` with ``lost_o``.

- Reset sets every bit, and the ring is written from the end of crossing 3 on,
  starting with bit 0. Every event of a crossing before the reset is flagged.
- A write that changes the latency register sets every bit. The set falls on
  the edge that ends the clock after the first clock in which the trigger
  manager sees the new value, and ``w`` is the crossing of that clock. The
  writes of crossings ``w-3`` to ``w-1`` still follow and carry their own loss
  bits, and a write of bit ``w-3`` on the same edge as the set keeps its loss
  bit. Every event of a crossing up to ``w-4`` is therefore flagged. A write of
  the value already held changes nothing.
- When triggered crossing ``n`` is issued, in crossing ``n + L + 3``, its
  descriptor takes ``lost`` = bit ``n``, or bit ``n+1`` while ``tw_enable`` is
  set at the issue slot. Bit ``n+1`` is written in crossing ``n + 4``, before
  the earliest issue (``n + 19``), and neither bit is written again before the
  latest (``n + 503``).
- An empty event carries the flag of its own crossing. A run entry carries the
  OR of the flags of all its events, and every event it expands to carries
  that OR.
- The flag does not cover hits that the watchdog flush discards (``timeout``),
  records cut by the event-size limit (``truncated``), suppressed duplicates
  (``duplicate``), crossings without a tag (``empty``) or hits missing because
  a pixel's configuration changed.

The ring and the loss path are data, not triplicated. An upset of one ring bit
between its write and its read, or of the loss bit in a region, core, column or
edge register in the crossing it carries, can clear the flag of one event that
misses a hit. An upset can also set a flag without a loss. The lost-hit counter
and the ``lost hits`` field of the status block are unchanged by the flag.

Pixel regions
-------------

Geometry
~~~~~~~~

A core is 8 x 8 pixels, with core row ``r`` holding pixel rows ``8r`` to
``8r+7`` and core column ``c`` holding pixel columns ``8c`` to ``8c+7``. Core row
0 is farthest from the periphery. A region is 2 x 2 pixels. Inside a core the
region index is ``4*(row mod 8)/2 + (col mod 8)/2`` and inside a region the pixel
index is ``2*(row mod 2) + (col mod 2)``.

Leading edge and ToT
~~~~~~~~~~~~~~~~~~~~

A leading edge of an enabled pixel is a sample of one in crossing ``n`` after a
sample of zero in crossing ``n-1``. Samples before reset ended count as zero.
A pixel can fire again in the crossing after its pulse ends. The region ANDs
the sample with the pixel enable at the strobe, so disabling a pixel ends its
pulse and enabling it while its sample is one gives a leading edge.

The ToT is counted in crossings from the leading edge. A pulse of ``T``
samples gets code ``T``, or the overflow code 15 when a strobe truncates it
first. The code is written at the strobe at which the pulse ends, or with code
15 at the first strobe at which the pulse is still high and its count, that
sample included, is at or above the truncation limit ``tot_limit``, whichever
is first. Under a limit that holds through the pulse, the code is ``T`` when
``T`` is below the limit and 15 otherwise. A limit written below a running
count writes code 15 at the next strobe if the pulse is still high there, and
code ``T`` if the pulse ends there. A limit of 0 acts as 15. A pixel whose
count reached the limit takes no new leading edge until its discriminator has
been low for one sample.

A pulse is seen once for every sampling instant that its high time contains,
and the ToT counts those samples. A pulse that rises and falls between two
sampling instants leaves no trace, so it gives no leading edge, no ToT, no
hit-OR and no loss. Likewise a low time between two sampling instants does not
end a pulse.

Entries
~~~~~~~

All leading edges of one crossing in a region share one buffer entry holding
the stamp, hit map, four ToT codes, a state and a tag. A leading edge that finds
no free entry is lost, and every hit pixel it carried counts in the loss
counter. The entry is occupied from the crossing after its leading edges until
it is released by expiry, by association or by readout.

Stamps are unique among untriggered entries only. Trigger match, expiry and
association consider untriggered entries only.

A region takes every decision of a clock from its entries as they stood before
that clock edge. An entry released on the strobe clock is free for the leading
edges of the next crossing, not of this one. A trigger and an expiry that name
the same entry on one clock leave it triggered. A move takes place only if
neither entry expires on that clock. A code written on the clock its entry is
released is dropped, and B is linked to A only if A is still held at the strobe
that allocates B.

Time-walk association
~~~~~~~~~~~~~~~~~~~~~

Let entry A hold the leading edges of crossing ``n`` and entry B those of
crossing ``n+1`` in the same region. With ``tw_enable`` set, a hit of B is small
when its pulse has ended with code at or below ``tw_threshold``, and a hit of A
is large when its count has passed ``tw_threshold``, ended or not. In the
crossing in which both are known, every small hit of B moves into A with its
ToT, and B is released if it is left empty. A hit of B that ends above the
threshold never moves. Nothing moves when either entry is triggered. B tracks A
by index, and the link is cut when A is released, so a later entry that
reuses A's place never receives a hit from B.

The region applies the rule on every clock while A and B wait, with the
``tw_enable`` and ``tw_threshold`` of that clock. A write of either field
therefore acts on every pair still waiting: a hit of B that did not move under
the old setting moves when it is small and A holds a large hit under the new
one.

Only hits from B's own leading edges move. A hit that moved into B stays in B,
so no hit moves by more than one crossing. A hit truncated at the limit holds
code 15 and is large whenever ``tw_threshold`` is below 15.

Trigger match
~~~~~~~~~~~~~

A trigger broadcast with stamp ``s`` and tag ``T`` writes ``T`` into the untriggered
entry with stamp ``s``, if there is one. A region therefore holds at most one
entry per tag.

Readability
~~~~~~~~~~~

A triggered entry is readable when every hit pixel has its code written.
Nothing moves into or out of a triggered entry. A core that holds a token waits on
an entry that is not readable for at most ``STALE_WAIT`` (32) crossings, and
then reads it with the ``stale`` flag and the codes it has.

Flush
~~~~~

A broadcast with ``flush`` set releases every triggered entry of the region on
the edge that ends its clock, without a record. Entries not yet triggered are
kept with their hits, codes and links, and the pixel front end is not touched.
A link to a released entry is cut as for any other release. A trigger broadcast
in the same clock as a flush is ignored, so its entry stays untriggered, and the
column head drops its tag as well. The periphery never sends the two together.

Readout order
-------------

The column head keeps a queue of the tags broadcast to the matrix and injects
one end token per tag, in broadcast order, no earlier than ``TOKEN_DELAY``
clocks after the broadcast. Every region writes a matched tag within that
delay. The token passes the cores from core row 0 to the last. A core that
holds token ``T`` emits, one per clock, a record for every region with an entry
tagged ``T``, in region order. It waits at the lowest-numbered tagged entry
that is not yet readable, and passes the token on after its last record. The
region releases a read entry on the edge that ends the clock after the one in
which the core readout passes its record into the core's column stage (clock
``t + 1 + i`` for the ``i``-th record after a take in clock ``t``, when the
entries are readable and nothing is refused).

Each column therefore delivers, per tag, records sorted by core row and then
region, followed by the token. The end-of-column FIFO adds the column index,
and the merge tree delivers each event's records sorted by column, core row and
region. The event builder closes events strictly in trigger order.

We count the readout of a tagged crossing in clocks from its issue slot ``S``
(phase 2, see Issue slots and run entries). The column heads see the trigger in
clock ``S + 9`` and offer its token from clock ``S + 25``, and not before the
clock after the token ahead of it left. The ready that a core's column stage
shows upstream is the same for records and tokens: it holds no token and its
skid buffer has room. Both come from flops of the core, so the ready never
depends on the incoming valid or word. A token is taken in a clock in which it
is offered and the ready is high. From the next clock the core emits its
records and then its token, one word per clock, and every word moves down one
core per clock. A core with ``n`` records for a tag therefore offers the token
to the core below no earlier than ``2 + n`` clocks after it took it.

A token offered to a core that still holds the token ahead of it waits in the
stage above. If the core passes the held token to its column stage in clock
``f``, the waiting token is taken in clock ``f + 1`` when the skid buffer has
room then, and otherwise in the first later clock in which it has room. It is
never taken in ``f`` itself, so a core passes at most one token every two
clocks. The skid buffer holds two words and the stage below drains one per
clock while its own ready is high, so a token waits for room only while the
column below is held by another core or by the end-of-column FIFO.

This bounds every word of a tag in a column. A word from core row ``r`` that
has ``j`` words of the same tag ahead of it in its column enters the
end-of-column FIFO no earlier than on the edge that ends clock
``S + 26 + CORE_ROWS + r + j``. The token counts as a word from core row
``CORE_ROWS - 1``, so the token of a column with ``N`` records of the event
enters no earlier than on the edge that ends clock ``S + 25 + 2*CORE_ROWS + N``.
A token waits at a core only behind the token of another tag or for room in
a skid buffer that the end-of-column FIFO holds full, so both bounds are
reached when no other tag is in the column and the FIFO does not hold it.

Beyond these waits a core loses no clock. It emits its next word in the first
clock in which the word is ready (its entry readable or the stale wait run
out) and its skid buffer has room. The first word after a take in clock ``t``
is first offered to the stage below in clock ``t + 2`` when it is ready in
``t + 1`` and the stage refused no word in ``t`` and ``t + 1``. The word after one
first offered in clock ``s`` is first offered in ``s + 1`` when it is ready in
``s`` and the stage refused no word in ``s - 1`` and ``s``. A core whose entries
are readable and whose stage refuses no word from ``t`` to ``t + 1 + i``
therefore offers its ``i``-th word, counted from 0 with the token last, first
in clock ``t + 2 + i``.

A stage refuses a word in a clock in which its main entry holds one and the
stage below shows no ready. The skid buffer of a core lacks room in clock ``j``
only when its stage refused a word in clock ``j - 1``. The stage of core row
``r`` can therefore refuse a word in clock ``j`` only when core row ``r + m`` held
a token in clock ``j + 1 - m``, for some ``m`` from 1 to ``CORE_ROWS - 1 - r``,
or when the end-of-column FIFO held 16 words at the start of clock
``j + 1 + r - CORE_ROWS`` (see the column buffers under Event builder). A core
thus reads at these clocks unless a core below it holds the token of another
tag or a full end-of-column FIFO holds its column.

Column interface
~~~~~~~~~~~~~~~~

The boundary between ``omr_matrix`` and ``omr_periphery`` carries, per core
column, a ``col_word_t`` with valid and ready, a lost-hit count per clock,
the broadcast ``bcast_t`` from the periphery, and the pixel-configuration read
response. One more bit, ``lost_o``, carries the loss bit of the whole matrix
(see Lost-hit flag).

The matrix and the periphery are laid out apart and meet only by budget, so
every signal between them leaves a flop on one side and enters a flop on the
other. A triplicated register counts as a flop with its vote. On the receiving
side the port reaches its flop directly or as that flop's load enable, never
through arithmetic or a compare. The periphery's broadcast register is the
first of the ``BCAST_LATENCY`` stages, so ``bcast_t`` reaches every region and
column head ``BCAST_LATENCY`` - 1 (7) clocks after it appears on
``omr_matrix.bcast_i``. The last column of the table gives the clocks that
the interface registers add to a signal's path.

.. list-table:: Registers at the column interface
   :header-rows: 1

   * - Signal
     - Launching register
     - Capturing register
     - Clocks
   * - ``bcast_t``
     - periphery broadcast output register (timing fields voted)
     - centre edge stations and strobe delay line of the edge spine
     - none, the matrix edge has one stage less
   * - ``col_valid_o``, ``col_word_o``
     - main entry of the last core's column stage (valid, token flag and tag
       voted)
     - end-of-column FIFO pointers and fill (push enable), word and guard
       registers
     - none
   * - ``col_ready_i``
     - ready bit of the end-of-column FIFO state (voted), the fill compare of
       the next state
     - valid bits and entries of the last core's column stage (its give
       enable)
     - none, it equals the compare of the present fill
   * - ``col_lost_o``
     - loss count register of the last core
     - count register of the column in the periphery strip
     - 1 for the lost-hit counter
   * - ``lost_o``
     - hit-OR output register of the matrix edge
     - periphery loss register, then the ring of the trigger manager in phase 7
     - 1, within the crossing, so ``LOSS_DELAY`` is unchanged
   * - ``hit_or_o``
     - hit-OR output register of the matrix edge
     - chip pins, not the periphery
     - none
   * - ``pixcfg_rsp_o``
     - last return register of the matrix edge
     - periphery response register, then ``PIX_READ_DATA``
     - 1, within the 64 clocks of a pixel operation
   * - ``seu_o``
     - last return register of the matrix edge
     - periphery correction register, then the monitor register of the
       register file
     - 1
   * - ``up_ready_o`` of a core, to the core above
     - token-hold flag of the core readout and skid valid bit of the column
       stage (both voted), never the incoming valid or word
     - valid bits and entries of the column stage above, or the column head's
       token queue
     - none

.. list-table:: ``col_word_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``token``
     - 1
     - end token, other fields except ``tag`` are zero
   * - ``stale``
     - 1
     - entry read after the stale wait
   * - ``tag``
     - 6
     - internal tag
   * - ``core_row``
     - 6
     - core row
   * - ``region``
     - 4
     - region index
   * - ``hit_map``
     - 4
     - hit pixels, bit = pixel index
   * - ``tot``
     - 4 x 4
     - ToT code per pixel, zero where not hit

A word moves when valid and ready are both high on a clock edge. Valid, once
high, stays high with stable data until the word moves. The hits lost in one
crossing arrive over up to ``CORE_ROWS + 1`` clocks, and the periphery adds
every clock's count.

.. list-table:: ``bcast_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``bx_strobe``
     - 1
     - last clock (phase 7) of a crossing
   * - ``bx_stamp``
     - 9
     - time stamp of that crossing
   * - ``sample_strobe``
     - 1
     - sampling clock of the discriminators, phase 5
   * - ``expire_valid``
     - 1
     - an expiry stamp is sent
   * - ``expire_stamp``
     - 9
     - stamp whose untriggered entries are released
   * - ``trig_valid``
     - 1
     - a trigger is sent
   * - ``trig_stamp``
     - 9
     - stamp of the triggered crossing
   * - ``trig_tag``
     - 6
     - internal tag of the trigger
   * - ``flush``
     - 1
     - flush of watchdog recovery
   * - ``tot_limit``
     - 4
     - ToT truncation limit (``FRONTEND`` [3:0]), 0 acts as 15
   * - ``tw_enable``
     - 1
     - time-walk association on (``FRONTEND`` [4])
   * - ``tw_threshold``
     - 4
     - small-hit threshold of time-walk association (``FRONTEND`` [8:5])
   * - ``pixcfg.op``
     - 2
     - pixel configuration request for one clock: 0 none, 1 write, 2 read
   * - ``pixcfg.column_mask``
     - 56
     - ``PIX_COLS``, bit ``c`` selects core column ``c`` for a write
   * - ``pixcfg.pixel_mask``
     - 8
     - ``PIX_MASK``, bit ``k`` selects pixel column ``8c + k`` of every
       selected core column for a write
   * - ``pixcfg.row``
     - 9
     - ``PIX_ROW``, pixel row of a write or a read
   * - ``pixcfg.read_column``
     - 9
     - ``PIX_READ_COL``, pixel column of a read
   * - ``pixcfg.field_mask``
     - 12
     - ``PIX_FIELDS``, configuration bits that a write changes
   * - ``pixcfg.data``
     - 12
     - ``PIX_DATA``, written pixel configuration

The fields from ``tot_limit`` on carry the present register values in every
clock, except ``pixcfg.op``, which is high for one clock per request. A core
matches a request in two steps:

- At the foot of column ``c`` a write is kept only when
  ``column_mask[c]`` is set, and a read only when ``read_column[8:3]`` equals
  ``c``. Any other request becomes none, and the column mask and
  ``read_column[8:3]`` are cleared.
- The core in core row ``r`` takes the request when ``row[8:3]`` equals ``r``.
  A write sets, in pixel row ``row[2:0]`` of the core, the bits of
  ``field_mask`` to ``data`` in every pixel column selected by
  ``pixel_mask``. A read answers one clock later with the configuration of
  pixel (``row[2:0]``, ``read_column[2:0]``) of the core. A row or column
  outside the matrix matches no core, so a read gets no response.

The valid bit, the token flag and the tag of a word are triplicated in every
column stage, and ``down_valid_o`` is the voted main valid bit. A corrected copy
never changes the word at the port, so the rule above holds through an upset.

The flush of the watchdog recovery reaches the column head and every core of a
column in the same clock A. On the edge that ends A every core readout drops its
token and any read in progress, every column stage is emptied, and the head
empties its tag queue and delay line and ignores a trigger that meets the flush.
Each triplicated bit is written with the same value in all three copies, so a
flush counts no correction in ``SEU_LOGIC``.

The flush is the only case in which valid falls without a transfer. A word
that moves on the edge that ends A enters the end-of-column FIFO, which the
periphery clears on the same edge. ``col_valid_o`` is low in the clock after A,
and from then on the column runs as after reset while the untriggered entries
stay in the regions.

Event builder
-------------

The event builder pops descriptors in trigger order. For a tagged descriptor
it takes records until the root token of that tag and closes the event.

- A record or root token whose tag differs from the descriptor's is not put in
  the event. It ends the event at once, flagged ``tag_error`` and ``timeout``
  and counted in ``WATCHDOG_EVENTS``, and starts the recovery described under
  Watchdog recovery.
- Records beyond ``event_limit`` are drained and dropped, and the event is
  flagged ``truncated``. An ``event_limit`` of zero means no limit, and the
  limit can be set up to 65535.
- A record whose column, core row and region equal those of the previous
  record of the same event is dropped, counted in ``DUPLICATES`` and the event
  flagged ``duplicate``.
- A record with the ``stale`` flag sets the event's ``stale`` flag.
- An event not closed within ``watchdog_limit`` crossings of its descriptor
  being taken, not counting crossings in which the output was back-pressured,
  is ended in the same way with ``timeout`` alone. A limit of zero disables the
  watchdog.

An empty or coalesced descriptor closes at once as a header and a trailer.

- A record is compared with the record received just before it in the same
  event, kept or dropped. Duplicate suppression comes first, and a duplicate
  does not count towards ``event_limit``. The ``stale`` flag considers every
  record received.
- The words of a beat are taken in slot order. When slot 1 carries the other
  tag, the record in slot 0 is put in the event before it ends. This happens
  after a lost token, when a column buffer pairs the last record of one tag
  with the first word of the next.
- ``duplicate`` pulses once per suppressed record, on consecutive clocks when
  one beat holds two. ``truncated`` and ``watchdog`` pulse once per flagged
  event.
- The watchdog applies to tagged events only. Its count starts at zero when
  the descriptor is taken and the header is sent. It then rises at every
  strobe after that clock that ends a crossing in which the output was ready
  in all clocks. The crossing in progress at the take counts as well, so an
  event can end ``watchdog_limit - 1`` whole crossings after its header. The
  compare with the limit is registered, so the event takes no root beat from
  the clock after its count reaches ``watchdog_limit`` and ends in that clock.
- An empty descriptor with a count above one, or with the coalesced flag, is a
  run entry. A count of zero is taken as one.

The merge tree has ``ceil(log2(CORE_COLS))`` levels of two-input nodes. At
level ``l``, counted from 0 at the end-of-column FIFOs, column ``c`` is on link
``floor(c / 2^l)``. That link enters a node unless it is the last link of its
level and has an even index, in which case it passes up unchanged. The number
of nodes between column ``c`` and the builder is its depth ``d_c``. At 56
columns, columns 48 to 55 have depth 5 and the others depth 6. Every node
registers its output. A node sends a tag's records from its left input, then
those from its right input and then the right token. It drops the left token
without an output beat, so the root token of a tag is the token of column
``CORE_COLS - 1``.

The end-of-column FIFOs and the merge nodes hold the words below. Neither size
depends on the top-level parameters, and a word of column ``c`` passes one
FIFO and ``d_c`` nodes.

.. list-table:: Column buffers of the periphery
   :header-rows: 1

   * - Unit
     - Holds
     - Takes its input
   * - end-of-column FIFO
     - ``EOC_FIFO_DEPTH`` (16) words
     - in every clock that starts with fewer than 16 words in it
   * - merge node
     - two beats in its output register, so at most four words
     - from the input it serves, in every clock that starts with fewer than
       two beats in it

The ready of either unit is the compare of its fill at the start of the
clock, so a beat that leaves in a clock makes room only for the next one. A
node serves its left input up to the left token of a tag and then its right
input up to the right token. It drops a lone left token in any clock, full or
not, and with room takes the right input's beat in the same clock.

- A word that enters its end-of-column FIFO on the edge that ends clock ``e``
  reaches the builder no earlier than in clock ``e + 1 + d_c``.
- The root token of a tag reaches the builder no earlier than the latest
  ``e_c + 1 + d_c`` over all columns, where the token of column ``c`` entered
  its FIFO on the edge that ends clock ``e_c``.
- A root beat carries words of one column. Slot 1 holds a token only behind a
  record of column ``CORE_COLS - 1``. An event with ``N_c`` records from column
  ``c`` therefore needs at least ``ceil((N_c + 1) / 2)`` root beats for the last
  column and ``ceil(N_c / 2)`` for every other column.
- Root beats have no minimum gap. Two words of a column share a beat only when
  both were in its FIFO when the beat was first offered, so a column that
  arrives one word per clock mostly gives one word per beat.

The output register of the builder holds two beats. The builder writes a beat
into it only in a clock that starts with the second entry empty, which we call
a clock with room. The close of an event is the clock ``X`` in which its
trailer is written into the output register. Each step below takes the first
clock it is allowed, and a step that writes a beat also needs room.

.. list-table:: Builder clocks of one event
   :header-rows: 1

   * - Clock
     - Step
   * - ``P``, from the close of the event before plus 1
     - descriptor taken from the event-order FIFO and header written
   * - from ``P + 1``
     - one root beat taken per clock, and its kept records written in the
       same clock. A beat with two duplicates holds the next beat for one
       clock.
   * - ``K``
     - the root beat with the token taken
   * - ``X``, from ``K + 1``
     - trailer written, the close
   * - ``X + 1``
     - release pulse of the tag, and the next descriptor may be taken
   * - ``X + 3``
     - first clock in which an issue slot can take the tag

An empty descriptor writes its trailer from ``P + 1``, and each further event
of a run takes one header clock and one trailer clock. A tagged event whose
root beats all wait closes in ``P + 1 + b``, with ``b`` the number of its root
beats. With the column bound under Readout order, a tagged crossing issued in
clock ``S`` closes no earlier than clock ``S + 27 + 2*CORE_ROWS + N_c + d_c``
for every column ``c``.

The issue slot in clock ``S`` sees the event-order FIFO as the edge that ends
clock ``S - 1`` leaves it. A descriptor taken in clock ``S - 1`` or earlier is
no longer occupied, so the descriptor after an event that closes in ``X``
occupies its entry in every slot up to clock ``X + 1``.

A close comes later than its root beats allow only when the output register
has no room, because the formatter holds its input (see Blocks and event
format), or after a beat with two duplicates. Root beats come later than the
bounds above when the tree or a column is busy with other tags, or when a full
end-of-column FIFO holds its column.

Merge-tree slices
~~~~~~~~~~~~~~~~~

The upper links of the merge tree run for millimetres along the periphery
strip, further than a repeated wire may run between two flops. Such a link
carries register slices. A slice is a buffer of two entries on the link. It
registers valid, ready and the beat, and its ready to the producer comes from
its own flops only. It takes a beat in every clock that starts with fewer than
two beats in it and offers the beat from the clock after it took it, unchanged
and in order. A link with slices therefore still carries one beat, two records,
per clock without a stall, and each slice adds one clock of latency.

The end-of-column FIFO of column ``c`` sits at ``x = 400*c + 200`` um from the
left end of the strip, and the node of level ``l`` that drives link ``i`` of
level ``l + 1`` sits at ``x = 400 * (2*i + 1) * 2^l`` um. A node input runs from
its producer, which is the FIFO or the lower node that drives it, to the node.
A link that passes a level unchanged keeps its producer. An input of length
``D`` carries ``n = floor((D - 1) / W)`` slices when ``D`` is longer than
``W``, and none otherwise. ``W`` is the longest wire, ``LONGEST_WIRE_UM``
(2000 um), given in the section on the periphery strip. Slice ``k`` of ``n``,
counted from 0 at the producer, sits at ``x_p + (k + 1) * (x_n - x_p) / (n + 1)``
for a producer at ``x_p`` and a node at ``x_n``, so no wire between two flops
is longer than ``W``.

An input of a node of level ``l`` from a node of level ``l - 1``, or from a
FIFO at level 0, is ``200 * 2^l`` um long. A link passed up keeps the position
of its producer, so its length follows from the two positions. The 56-column
tree has nine slices.

.. list-table:: Slices of the 56-column tree
   :header-rows: 1

   * - Level
     - Input length
     - Slices per input
   * - 0 to 3
     - 200 um to 1600 um
     - 0
   * - 4
     - 3200 um, and 1600 um on the right input of node 1, which is link 6 of
       level 3 passed up
     - 1, and 0 on the right input of node 1
   * - 5, the root
     - 6400 um
     - 3

The tree parameter ``SLICE_EVERY_LINK`` (default 0) puts at least one slice on
every node input, so that a small tree in a bench holds slices on every path.
The chip leaves it at 0.

Each node and each slice takes the reset copy and the flush copy of the column
under which it sits, ``min(floor(x / 400), CORE_COLS - 1)``. The flush copies are
high together in clock A (see Watchdog recovery). On the edge that ends A
every slice is emptied with the nodes, so it is empty in A + 1, whether it held
two beats, one or none, and a beat that moves on that edge is dropped.

A slice triplicates the valid bits of both entries and, as the output register
of a node does, the beat valid bits, token flags and tags of both entries.
These are voted and rewritten every clock. The merge tree reports corrections
by column. Its bit ``c`` is the OR of the registered corrections of the nodes
and slices under column ``c``, high in the clock after the copies disagreed,
and the periphery gathers it with the other corrections into ``SEU_LOGIC``.

A word passes every slice on its path at one clock each, so with ``s_c`` the
number of slices between column ``c`` and the builder, the bounds given above
for the tree and the builder grow by exactly ``s_c``. A word that enters its
end-of-column FIFO on the edge that ends clock ``e`` reaches the builder no
earlier than in clock ``e + 1 + d_c + s_c``. The root token of a tag reaches
it no earlier than the latest ``e_c + 1 + d_c + s_c``, and a tagged crossing
issued in clock ``S`` closes no earlier than clock
``S + 27 + 2*CORE_ROWS + N_c + d_c + s_c``. For any column count ``s_c`` is the
sum of the slices of the node inputs on the path of column ``c``, from the
rule above.

.. list-table:: Slices on the path of each column, 56 columns
   :header-rows: 1

   * - Columns
     - Depth ``d_c``
     - Slices ``s_c``
     - Earliest clock at the builder
   * - 0 to 47
     - 6
     - 4
     - ``e + 11``
   * - 48 to 55
     - 5
     - 3
     - ``e + 9``

At 28 columns every column has one slice on its path, and below 17 columns
there are none unless ``SLICE_EVERY_LINK`` is set, in which case every column
has one slice per node on its path.

Watchdog recovery
~~~~~~~~~~~~~~~~~

A tagged event that cannot close is ended early, and the readout is flushed.
This recovers from a token or a record lost on its way, for example by two
upsets in the copies of one triplicated bit, without a chip reset. After a
lost root token the next word at the root has the next tag, so the event
usually ends on that word, long before its watchdog count runs out. The
builder registers its decision before the trigger manager sees it, so R is the
clock after the one in which the event ends.

1. The beat that brings the other tag is taken in the clock that ends the
   event. From R the builder sends the trailer of the ended event as soon as
   the output takes it and releases its tag. From R to A it takes and drops
   every root beat, and the tag pool grants no tag.
2. A trigger in this window gets an empty event with its own L1ID, as when no
   tag is free. A tag released in the window goes back to the pool but is not
   granted.
3. The trigger manager launches ``flush`` on the broadcast spine for one clock
   in the first phase 5 after R (clock L). The last tag can be granted in the
   clock before R and its trigger is launched in R, so every tagged trigger
   reaches the regions before the flush.
4. The flush reaches every column head and core at A = L + ``BCAST_LATENCY``. A
   periphery copy, delayed to the same depth, reaches every end-of-column FIFO,
   every merge node and slice and the builder at A. On the edge that ends clock A the
   regions release every triggered entry without a record, the readouts drop
   their token, and the column stages, head queues and delay lines,
   end-of-column FIFOs and merge nodes are emptied. A word that moves on that
   edge is dropped with them. Entries not yet triggered are kept.
5. Without waiting for records, the builder closes in order as many
   descriptors as the event-order FIFO holds in R. These are all the
   descriptors pushed up to the last granted tag. A tagged one closes as a
   header and a trailer flagged ``timeout``, is counted in ``WATCHDOG_EVENTS``
   and releases its tag. An empty one or a run entry closes as usual, and a
   run counts as one descriptor, also when later triggers join it. Root beats
   after A are kept for the events that follow.
6. From A + 1 the pool grants tags again.

.. list-table:: Recovery clocks
   :header-rows: 1

   * - Clock
     - Phase
     - Action
   * - event ends
     - any
     - the clock after the watchdog count reached its limit, or the clock
       in which a word with another tag is taken
   * - R
     - any
     - ``recover`` pulse to the trigger manager, FIFO fill counted, drop and
       tag hold start, trailer sent when the output is ready
   * - L
     - 5
     - ``flush`` on the spine, first phase 5 after R, so 1 to 8 clocks after R
   * - A = L + 8
     - 5
     - flush at the matrix, the column buffers, the merge nodes and the
       builder, all emptied on the edge that ends A
   * - A + 1
     - 6
     - root beats taken by events again, tags granted again

.. list-table:: Recovery signals in the periphery
   :header-rows: 1

   * - From
     - To
     - Signal
     - Meaning
   * - ``omr_event_builder``
     - ``omr_trigger_manager``
     - ``recover``
     - one-clock pulse in R
   * - ``omr_trigger_manager``
     - ``omr_event_builder``
     - ``desc_count``
     - fill of the event-order FIFO, read in R
   * - ``omr_trigger_manager``
     - builder's flush copy
     - ``flush_ahead``
     - high in A - 1, registered once more for the builder
   * - ``omr_trigger_manager``
     - periphery strip
     - broadcast ``flush``
     - high in L, delayed to A in the strip (see Periphery strip)
   * - flush copies
     - ``omr_eoc_fifo``, ``omr_merge_node``, ``omr_merge_slice``,
       ``omr_event_builder``
     - ``flush``
     - high in A

A tag granted after the flush is broadcast after it, and no triggered entry,
token or word from before the flush survives it, so no hit can enter another
event. Records of the ended event taken before R stay in it. The pool is
blocked for at most ``PHASES`` + ``BCAST_LATENCY`` + 1 clocks (17), and each
flushed descriptor costs two output beats, at most ``EVENT_FIFO_DEPTH`` of
them. The decision state, the hold and the periphery copies of the flush are
triplicated like the rest of the builder and trigger manager control, so a
single upset cannot lose the flush at the readout or end the hold early.

A ``watchdog_limit`` shorter than the drain time of a healthy event flushes
healthy events. Their data is lost and counted, but the readout keeps running.
Every register that carries ``flush`` from the trigger manager to the column
heads and cores is triplicated, so a single upset can neither raise nor lose a
flush. Only two upsets in the copies of one bit within one clock can flush part
of the matrix without a timeout. The events such a flush empties then time out
and are flushed in turn.

Blocks and event format
-----------------------

Events and service data are carried in 66-bit blocks: a 2-bit sync header
(``01`` data, ``10`` control) and a 64-bit payload. The first byte of a
control payload (bits 63:56) is its type.

.. list-table:: Control blocks (payload bits)
   :header-rows: 1

   * - Type
     - Code
     - Fields
   * - idle
     - 8'h1E
     - zero
   * - marker
     - 8'h4B
     - [55:54] lane number, [53:52] lane mode, [51:36] marker count
   * - header
     - 8'h78
     - [55:53] chip ID, [52:37] L1ID, [36:21] BCID, [20:16] trigger tag,
       [15:14] position, [13] empty, [12] coalesced, [11] lost
   * - trailer
     - 8'h87
     - [55:53] chip ID, [52:37] L1ID, [36:21] record count, [20] truncated,
       [19] duplicate, [18] timeout, [17] stale, [16] tag error
   * - readback
     - 8'h99
     - [55:53] chip ID, [52:45] address, [44:29] data
   * - status
     - 8'hAA
     - [55:53] chip ID, [52] command lock, [51:36] next L1ID, [35:20] BCID,
       [19:4] lost hits, low 16 bits

Unlisted payload bits are zero.

An event is a header block, its data blocks and a trailer block, in that order
and without other data blocks between them. Records are coded into a bit
string that fills the data blocks from bit 63 of the first, crossing block
boundaries, and the last data block is padded with zeros. An event with no
records has no data blocks.

.. list-table:: Record code, in order
   :header-rows: 1

   * - Case
     - Bits
   * - same core as the previous record
     - ``0``, region minus previous region (4)
   * - same column, other core
     - ``10``, core row minus previous core row (6), region (4)
   * - other column, or first record of the event
     - ``11``, column minus previous column (6), core row (6), region (4)
   * - then, for every record
     - hit map (4), then the ToT code (4) of each hit pixel, pixel 0 first

For the first record the previous column is zero. Every field is written most
significant bit first, so the hit map sends pixel 3 first. A record code is 9
to 38 bits. The record count of the trailer is the number of records coded in
the event's data blocks. Every event fits, because a region holds at most one
entry per tag and the largest matrix therefore yields at most 43,008 records per
event, fewer than 65,536.

The formatter takes each beat from the builder's output register into an input
register of two beats, codes it in two registered stages and packs the codes
into blocks, which pass an output register of two blocks into the block FIFO.
A header or trailer written into the builder's output register in clock ``X``
enters the block FIFO on the edge that ends clock ``X + 5`` at the earliest,
and exactly then when nothing waits ahead of it and the FIFO has room. A data
block enters no earlier than five clocks after the beat that completes its 64
bits. A partial last data block is completed by the trailer, so it enters from
``X + 5`` and the trailer behind it from ``X + 6``.

- The packer sends at most one block per clock. It starts a header or trailer
  only when it holds no bits, so a trailer behind a partial data block costs
  one more clock.
- A record beat codes to at most 70 bits, because its two records come from one
  column. The packer takes a record beat while it holds fewer than 64 bits, or
  fewer than 128 when a block leaves in the same clock. A run of long record
  beats therefore outpaces the packer, which then holds its input for a clock.
- A service block takes the formatter's output for one clock.
- While the block FIFO is full the formatter stops. Ahead of a beat that the
  builder writes, the formatter can then hold four beats, up to 133 bits in
  the packer and two blocks.

Service blocks
~~~~~~~~~~~~~~

Readback and status blocks are service blocks. They are control blocks, so they
may stand between any two blocks, including inside an event. While data blocks
are waiting, at most one service block is sent in every ``service_slots``
blocks written to the block FIFO, where values below 16 act as 16. A status
block is queued every ``status_period`` crossings, and a period of zero sends
none. A service block is written only when no data block waits, or when at
least ``service_slots`` minus one other blocks have been written since the
previous service block. A waiting status block and a waiting readback take
turns. The status fields are sampled in the last clock of the crossing that
completes the period. The period is counted in crossings from the previous
status block, or from the last crossing with a period of zero, which covers
reset. A write of the period keeps this count, so the next block is sampled
``status_period`` crossings after the previous one, or at the end of the
crossing after the write's decision if that comes later. At most one status block
waits, and a newer one replaces it. Up to ``READBACK_DEPTH`` (16) readbacks wait for their slot. A read that
finds the queue full is dropped and counted in ``CMD_PROTOCOL``.

Lanes
-----

The block FIFO holds ``BLOCK_FIFO_DEPTH`` (256) blocks. The lanes take blocks in
block slots. Each lane's gearbox sends 66-bit blocks as a continuous bit
stream, 32 bits per crossing, so a lane takes 16 blocks every 33 crossings.
All four lanes run in step and always transmit.

- In each slot the active lanes (1, 2 or 4 by ``lane_mode``) take the next
  blocks of the FIFO in lane order, lane 0 first. A lane for which no block is
  waiting sends an idle block. Inactive lanes send idle blocks. Lane ``j``
  takes its block in phase ``1 + j`` of the slot's crossing, so a later lane
  can carry a block that arrived after an earlier lane went idle.
- Every ``marker_period`` slots every lane sends a marker block in the same
  slot, with its lane number, the lane mode and a marker count that increments
  by one per marker. Values below 16 act as 16. A write of the period keeps
  the count of slots since the previous marker, so the next marker comes
  ``marker_period`` slots after the previous one, but no earlier than the
  second slot that opens after the write takes effect.
- A write of ``lane_mode`` takes effect at the next marker, which already
  carries the new mode. The receiver uses the mode of the latest marker.
- The first block slot after reset carries a marker with count zero on every
  lane. The count wraps at 2^16. Lane words of crossing 0 are zero. Slot ``k``
  takes its blocks in crossing ``floor(66k/32)`` and sends its first bit in the
  next crossing. Every block a lane sends is scrambled, idle and marker blocks
  included.

A lane can take a block from the third clock after the block entered the FIFO.
When an active lane finds no block in its clock ``Q`` of a slot without
markers, the next block enters the FIFO no earlier than on the edge that ends
clock ``Q - 2``. The FIFO takes at most one block per clock, and only while it
holds fewer than 256 blocks. A block therefore enters the FIFO after the clock
in which a lane took the block 256 places before it, and at least one clock
after the block before it. It takes the block at the head of the formatter's
output register in every clock that starts with fewer than 256 blocks in it,
so a block waits there only while the FIFO is full. When a lane takes a block
from a full FIFO in clock ``Q`` while a block waits, that block enters on the
edge that ends clock ``Q + 1``.

When the trailer of an event enters the output register of the event builder,
at most 11 event blocks (headers, data blocks and trailers) that come before it
in the block FIFO have not yet been written to the FIFO. The largest case has
the FIFO full, two blocks in the formatter's output register and nine more from
the packer's 133 bits and five beats, which are one beat ahead of the trailer
in the builder's output register, two in the formatter's input register and one
in each coder stage. Service blocks between them do not count. A header or
trailer fills a beat of its own and the packer holds bits of one event only, so
fewer blocks can wait where headers and trailers come before the trailer. The
close of an event therefore falls no earlier than the clock whose ending edge
writes the twelfth event block before its trailer into the FIFO. It falls at
least 8 clocks before the clock in which a lane takes the trailer, and at least
9 when a partial data block goes before the trailer.

A block is sent sync header first, ``sync[1]`` then ``sync[0]``, then the
scrambled payload from bit 63 down. The payload passes the self-synchronizing
scrambler of 10GBASE-R, ``x^58 + x^39 + 1``, per lane: in sending order,
scrambled bit ``= payload bit ^ s[-39] ^ s[-58]``, where ``s[-i]`` is the
scrambled bit sent ``i`` payload bits earlier. Sync headers bypass the
scrambler. The scrambler state is all ones after reset.

Registers
---------

Registers are 16 bits wide with 8-bit addresses. Every register is held in
three copies with a voted output and continuous scrubbing, and every correction
counts in ``SEU_REGS``. A read returns a readback block. A read of an undefined
address returns zero and counts in ``UNDEFINED``. A write to an undefined or
read-only address is ignored and counted in ``UNDEFINED``. Counters are 16 bits
and saturate, except the 32-bit lost-hit counter, which wraps.

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``LATENCY``
     - rw
     - ``MAX_LATENCY``
     - [8:0] latency in crossings
   * - 0x01
     - ``FRONTEND``
     - rw
     - 0x005F
     - [3:0] tot_limit, [4] tw_enable, [8:5] tw_threshold
   * - 0x02
     - ``EVENT_LIMIT``
     - rw
     - 0
     - [15:0] records per event, zero for none
   * - 0x03
     - ``WATCHDOG``
     - rw
     - 4000
     - [15:0] crossings, zero disables
   * - 0x04
     - ``LINK``
     - rw
     - 2
     - [1:0] lane mode, 0 one lane, 1 two, 2 four
   * - 0x05
     - ``MARKER_PERIOD``
     - rw
     - 1024
     - [15:0] slots between markers
   * - 0x06
     - ``SERVICE_SLOTS``
     - rw
     - 32
     - [7:0] blocks per service block under load
   * - 0x07
     - ``STATUS_PERIOD``
     - rw
     - 0
     - [15:0] crossings between status blocks
   * - 0x08
     - ``CMD_LOCK``
     - rw
     - 0x0084
     - [3:0] lock_syncs, [7:4] unlock_invalids
   * - 0x09
     - ``CAL``
     - rw
     - 0x0010
     - [7:0] cal_delay in crossings, [12:8] fine-delay code
   * - 0x0A
     - ``ADC_ENABLE``
     - rw
     - 0
     - [7:0] enabled channels
   * - 0x0B
     - ``ADC_INTERVAL``
     - rw
     - 0
     - [15:0] crossings between conversions, zero stops
   * - 0x10 to 0x13
     - ``PIX_COLS_0`` to ``_3``
     - rw
     - 0
     - core-column mask, 16 columns each, column 0 in bit 0 of ``PIX_COLS_0``
   * - 0x14
     - ``PIX_ROW``
     - rw
     - 0
     - [8:0] pixel row
   * - 0x15
     - ``PIX_MASK``
     - rw
     - 0
     - [7:0] pixel columns inside each selected core column
   * - 0x16
     - ``PIX_DATA``
     - rw
     - 0
     - [4:0] threshold trim, [8:5] feedback trim, [9] enable, [10] injection,
       [11] hit-OR
   * - 0x17
     - ``PIX_READ_COL``
     - rw
     - 0
     - [8:0] pixel column to read
   * - 0x18
     - ``PIX_CMD``
     - w
     - 0
     - [0] write, [1] read, reads as zero
   * - 0x19
     - ``PIX_READ_DATA``
     - r
     - 0
     - [11:0] configuration, [15] valid
   * - 0x1A
     - ``PIX_FIELDS``
     - rw
     - 0
     - [11:0] bits of ``PIX_DATA`` that a write changes
   * - 0x20
     - ``STATUS``
     - r
     - 0
     - [0] command lock
   * - 0x21, 0x22
     - ``LOSS_LO``, ``LOSS_HI``
     - r
     - 0
     - lost pixel hits, 32 bits
   * - 0x23
     - ``SEU_REGS``
     - r
     - 0
     - register-file corrections
   * - 0x24
     - ``SEU_LOGIC``
     - r
     - 0
     - corrections in the triplicated control state
   * - 0x25
     - ``CMD_INVALID``
     - r
     - 0
     - dropped frames
   * - 0x26
     - ``CMD_PROTOCOL``
     - r
     - 0
     - abandoned commands and stray data frames
   * - 0x27
     - ``TRIG_LOST``
     - r
     - 0
     - dropped trigger frames
   * - 0x28
     - ``EMPTY_EVENTS``
     - r
     - 0
     - events without a tag
   * - 0x29
     - ``TRUNCATED``
     - r
     - 0
     - events over the size limit
   * - 0x2A
     - ``DUPLICATES``
     - r
     - 0
     - suppressed records
   * - 0x2B
     - ``WATCHDOG_EVENTS``
     - r
     - 0
     - events flagged by the watchdog
   * - 0x2C
     - ``UNDEFINED``
     - r
     - 0
     - accesses to undefined addresses
   * - 0x2D
     - ``L1ID``
     - r
     - 0
     - next L1ID
   * - 0x2E
     - ``BCID``
     - r
     - 0
     - current BCID
   * - 0x30 to 0x37
     - ``ADC_RESULT_0`` to ``_7``
     - r
     - 0
     - [11:0] latest conversion of each channel

A register write takes effect within four crossings of its decision crossing.
A read returns the counters of the clock after its register request. A
counter includes the decision pulse of a frame two clocks after it
(``CMD_INVALID``, ``CMD_PROTOCOL``, ``TRIG_LOST``), and three clocks after
them the issue slot of an event (``EMPTY_EVENTS``), its trailer
(``TRUNCATED``) and its end (``WATCHDOG_EVENTS``).
A write and a scrub that meet on one register in one cycle leave the written
value in all three copies. A read and a write of the same register in one
crossing cannot occur, because frames are decided one at a time.

- Bits outside the fields of the map are not stored and read as zero.
  ``PIX_COLS_0`` to ``_3`` store only the bits of existing core columns.
- The latency clamp applies to the whole 16-bit word, so a write of 512 stores
  ``MAX_LATENCY``. ``LATENCY`` resets to ``MAX_LATENCY``. A lane mode of 3 is
  stored as 2.
- A readback enters the readback queue three clocks after its register
  request. A read that finds the queue full is judged before a readback
  leaving it in the same clock.
- ``LOSS_LO`` and ``LOSS_HI`` are read separately, with no snapshot.
- ``SEU_REGS`` counts every triplicated register of the file found with
  disagreeing copies in a clock. This includes the counters, the readback-queue
  pointers and ``PIX_READ_DATA``, and a correction that meets a write.
  ``SEU_LOGIC`` adds the number of units reporting a correction in a clock.
- Readback-queue entries, ``ADC_RESULT`` and registers that hold a value for
  one clock are not triplicated.

Pixel configuration
~~~~~~~~~~~~~~~~~~~

Every pixel holds a ``pixel_cfg_t``: threshold trim (5 bits), feedback trim (4),
enable, injection enable and hit-OR enable. After reset every pixel is enabled
and every other field is zero. ``pixel_analog_o`` carries the trims and the
injection enable of every pixel.

- Writing ``PIX_CMD`` bit 0 writes the pixels in row ``PIX_ROW`` of every core
  column selected by ``PIX_COLS`` and every pixel column selected by
  ``PIX_MASK``. Only the bits set in ``PIX_FIELDS`` take the value of
  ``PIX_DATA``.
- Writing ``PIX_CMD`` bit 1 clears ``PIX_READ_DATA``, then loads it with the
  configuration of the pixel at (``PIX_ROW``, ``PIX_READ_COL``) and sets its
  valid bit.

Both complete within 64 clocks, less than the time of the shortest following
register command, so pixel operations never overlap.
A read of a pixel outside the matrix gets no response, so ``PIX_READ_DATA``
stays cleared with its valid bit low. With both ``PIX_CMD`` bits set, the read request follows the write request on
the next clock. ``PIX_READ_DATA`` is cleared on the clock the read request is
sent, and every response loads it.

Calibration, hit-OR and ADC
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A calibration command decided in crossing ``d`` raises ``cal_inject_o`` for
  the whole of crossing ``d + 1 + cal_delay``, with ``cal_fine_delay_o`` held at
  the fine-delay code. The front end injects charge into every pixel with the
  injection enable set.
- ``hit_or_o[g]`` is high during crossing ``n+2`` when a pixel of group ``g`` with
  hit-OR enabled sampled one in crossing ``n``. It changes on edge ``23 + 8n``,
  10 clocks after the sampling instant of crossing ``n``. Group ``g`` is
  ``2*(row mod 2) + (col mod 2)``. The hit-OR takes the sample of every pixel
  with hit-OR enabled, whether or not the pixel is enabled, so a pulse between
  two sampling instants never shows on it.
- The loss bit of the lost-hit flag rides the same chain as a fifth group and
  leaves the matrix on ``omr_matrix.lost_o``, not on a top-level port. It does
  not change ``hit_or_o``.
- The ADC sequencer starts one conversion every ``adc_interval`` crossings on
  the next enabled channel in ascending order, wrapping. It drives
  ``adc_select_o`` and pulses ``adc_start_o`` for one clock. The result with
  ``adc_valid_i`` is stored in ``ADC_RESULT`` of that channel. A start waits
  until the previous conversion has returned. Channel 7 is the temperature
  sensor.
- A ``cal_delay`` of zero acts as one. The delay and fine-delay code are taken
  when the command arrives. A command that arrives while an injection is
  pending restarts the sequence with its own values, and the pending injection
  is not made. An injection under way completes. A command reaches the
  sequencer in the crossing after its decision, so one decided in the
  crossing before an injection finds it under way, and both injections are
  made. With a delay of one, a command decided in the crossing before an
  injection gives injections in two consecutive crossings, and
  ``cal_inject_o`` stays high through both. ``cal_fine_delay_o`` follows the
  latest command but never changes inside an injection crossing.
- While ``adc_interval`` is non-zero, a conversion falls due at the end of
  every ``adc_interval``-th crossing, counted from reset or from a zero
  interval. Lowering the interval below the count reached makes one due at the
  end of the current crossing.
- A due conversion asserts ``adc_start_o`` in phase 1 of the next crossing. If
  the previous result is outstanding, it starts on the clock after
  ``adc_valid_i``. Conversions due while one waits are merged, and one due with
  no channel enabled, or left waiting when the interval is set to zero, is
  dropped.
- ``adc_select_o`` changes with ``adc_start_o`` and holds until the next start.
  The first conversion after reset takes the lowest enabled channel.
  ``adc_valid_i`` with no conversion outstanding is ignored.

Triplication
------------

The control state of the command decoder, the trigger and tag manager, the
event builder and the register file is held in triplicated registers that are
voted and scrubbed every clock. So is every flop that carries a token or its tag
from the column head to the event builder, and so are the timing fields of the
broadcast (``bx_strobe``, ``bx_stamp``, ``sample_strobe``, ``expire_valid``,
``expire_stamp``, ``trig_valid``, ``trig_stamp``, ``trig_tag`` and ``flush``)
along the matrix edge, up every column spine and in every core.

.. list-table:: Triplicated state
   :header-rows: 1

   * - Unit
     - Triplicated state
   * - edge spine
     - timing fields of every edge station and column pad register, and the
       delay line of the strobe for the hit-OR sampling
   * - column spine
     - timing fields of every spine station and delay register
   * - column head
     - broadcast tap (trigger valid and tag, ``flush``), tag queue, queue
       pointers and delay line
   * - core
     - timing fields of the broadcast register, readout token state, read
       strobe register, column stage valid bits, token flag and tag of both
       entries
   * - end-of-column FIFO
     - pointers, fill level, ready, held beat, token flag and tag of every
       stored word
   * - merge node
     - phase, output valid bits, beat valid bits, token flags and tags of both
       entries
   * - merge slice
     - valid bits, beat valid bits, token flags and tags of both entries
   * - event builder
     - control state with the tag being drained, run, trailer, watchdog,
       release pulse, released tag and recovery state
   * - periphery
     - the central flush delay line, the flush copies in the strip's stations,
       the builder's copy of ``flush`` and the timing fields of the broadcast
       output register

Record data (stale flag, core row, region, column, hit map and ToT) is not
protected. An upset there can change a record, but it cannot move a word into
another event or stop the readout. The latency-buffer entries of a pixel
region are not protected either: an upset of an entry's tag can put its hits
into the event of another tag, and an upset of its state can hold the entry
until the next reset. The tags in the merge tree are triplicated,
because the builder ends an event on a record of another tag. The read strobe
from a core to its regions is triplicated as well. A strobe lost to an upset
would leave a read entry tagged after its token has passed, and its hits would
join the next event of that tag. The register
file holds its own data storage.

The setup fields of the broadcast (``tot_limit``, ``tw_enable``,
``tw_threshold`` and the pixel configuration request) stay single, because the
register file drives them every clock from its triplicated registers and an
upset is gone on the next clock. It matters only when it meets a pixel
configuration request, which it can drop or alter, or when it turns an idle
clock into a request made from the present register values. A read-back of
the pixel finds either case.

We triplicate the token path rather than protect it with a SEC-DED code. Over
the 2,688 column stages the area difference is well under 0.1 % of the matrix,
and a vote is one gate level, so no decoder sits on the valid, ready or
token-take paths. Valid and ready remain flop outputs behind the vote. The
wrapper marks its three copies to be kept, so synthesis cannot merge them.
The broadcast timing fields are triplicated too, rather than given parity,
because a parity check would find the upset only after the wrong entry had been
tagged. They add 74 flops to every core, about 1 % of its flops, and 740 to
the ten spine registers of a full-height column.

Every correction outside the register file counts in ``SEU_LOGIC``, once per
upset. Each copy is rewritten from the vote every clock, so an upset makes the
copies disagree for exactly one clock, whether the word moves, waits under
back-pressure or the entry is empty. Cores, column heads and column spine
registers report through the return chain of their column, and the
end-of-column FIFOs, merge nodes and slices and the strip's flush copies
through the stations of the periphery strip (see Gathers in Periphery strip).
They meet the corrections of the broadcast output register and the builder's
flush copy in one register at the centre, which is the fifth source of
``SEU_LOGIC``. The edge spine gathers its corrections in its own registered OR
along the edge, which meets the column returns in the last register of the
matrix. Corrections that meet in one OR on the same clock count once.
Two upsets in the copies of one bit within one clock are not corrected. The
watchdog recovers the event they break.

Periphery strip
---------------

The periphery is laid out as a strip 22.4 mm long under the 56 core columns.
Each end-of-column FIFO sits under its own column at the 400 um pitch, the
merge nodes and slices sit between the columns they join (see Merge-tree
slices), and the other units sit in a row near the merge root. We call the
merge root's position the centre of the strip. It is ``x = 400 * 2^(l-1)`` um
from the left end for a tree of ``l`` levels, 12,800 um at 56 columns, 6,400 um
at 28 and 1,600 um at 8. The command decoder, trigger manager, event builder,
formatter, block FIFO, lanes, register file, loss sum, calibration and ADC
sequencers and the broadcast output register are the central units.

Longest wire
~~~~~~~~~~~~

We measure the delay of a repeated wire with ``make wire-delay``, a routed
test strip 2 mm long. Four launch flops at its left end drive capture flops
0.25, 0.5, 1 and 2 mm away, through the repeaters that design repair puts in
with the repeater length of ``make pnr`` (250 um). Setup repair is left out,
so every length keeps the repeaters of design repair. The delays are taken at
WC from the parasitics of the detailed route.

.. list-table:: Routed flop-to-flop delay at WC (``make wire-delay``)
   :header-rows: 1

   * - Length
     - Clock to output
     - Wire and repeaters
     - Setup
     - Total
     - Repeaters
   * - 250 um
     - 127 ps
     - 159 ps
     - 18 ps
     - 304 ps
     - 3
   * - 500 um
     - 128 ps
     - 387 ps
     - 38 ps
     - 553 ps
     - 6
   * - 1000 um
     - 162 ps
     - 651 ps
     - 50 ps
     - 863 ps
     - 7
   * - 2000 um
     - 154 ps
     - 1447 ps
     - -24 ps
     - 1577 ps
     - 13

A least-squares line through the four lengths gives 723 ps per mm at WC and
557 ps per mm at BC, and the flop terms fall into its intercept of 158 ps at
WC. Every wire was routed on M2, where the router keeps uncongested nets, and
the slope between neighbouring lengths ranges from 528 to 912 ps per mm, so
the figure holds to about 25 %. We allow 1.25 times the straight distance for
detours and 200 ps of clock skew (the SDC's strip clock budget). Two limits
follow.

- Between two flops of the strip's own level, the period less the flop terms
  and the skew leaves 2,767 ps, which a wire of 3.06 mm takes. Rounded down
  to the column pitch, that is 2,800 um.
- Between the ports of two hardened units, the port budgets of the SDC leave
  425 ps to the wire, which gives 470 um, or 400 um on the column pitch.

``LONGEST_WIRE_UM`` is 2000 um. Every station and every wire of the reset,
flush, correction and loss chains lies between two flops of the strip's own
level, so they meet the first limit with 800 um to spare. The merge nodes and
slices are hardened units in ``make pnr``, so a tree link longer than 400 um
between two of them exceeds the second limit. That holds from level 2 of the
tree up, whose inputs are 800 um and longer, and also for the slices, which
sit up to 2,000 um apart. The macros' timing models time those links with
their real port delays, which are far below the budgets, so the periphery's
layout decides them. Setting ``LONGEST_WIRE_UM`` to 400 um would need 31 hops
of flush fan-out on one side at 56 columns, where the fan-out from the
broadcast flush has room for seven before clock A. Each column head of the
matrix holds a triplicated copy of the flush that is high in clock A right
above its FIFO, so a column position could take its flush from there and
leave the strip only the reset and the gathers. That changes the column
interface of the matrix and has not been made. The known issues list both
points.

The full-size matrix has hops of 14 columns or cores (5.6 mm) between the
broadcast's edge stations and its column taps. At the measured slope such a
hop takes 158 ps + 5.6 x 723 ps = 4.21 ns from flop to flop, against 2.93 ns
(the period less the skew budget), so it misses one clock by 1.28 ns even
without detours. A flop-to-flop hop fits one clock up to 3.8 mm of wire, or
7 columns with the detour allowance. The full-size broadcast therefore needs
stations at most 7 columns apart, and with them a longer broadcast latency.
We have not made that change, and the known issues list it.

Stations
~~~~~~~~

Every signal that crosses the strip between the centre and a column position
passes a register station at least every ``STATION_COLUMNS`` columns, which is
``LONGEST_WIRE_UM / 400`` rounded down and at least one. At present that is 5
columns, so the station pitch ``P`` is 2000 um. Station ``k`` of a side sits
``k * P`` from the centre, and station 0 of both sides sits at the centre.

A column position is served by the innermost station that lies within the
longest wire ``W`` of the far edge of its column. With ``d`` the distance from
the centre to that edge, its hop is ``h = 0`` for ``d <= W`` and
``h = ceil((d - W) / P)`` otherwise. Every FIFO, node and slice of the position
then lies within ``W`` of its station, and each station lies ``P`` from the
next. The hop also decides the reset release, so it is given with the edges in
the table below.

.. list-table:: Column positions by hop, ``LONGEST_WIRE_UM`` = 2000 um
   :header-rows: 1

   * - Hop
     - 56 columns, left
     - 56 columns, right
     - 28 columns, left
     - 28 columns, right
   * - 0
     - 27 to 31
     - 32 to 36
     - 11 to 15
     - 16 to 20
   * - 1
     - 22 to 26
     - 37 to 41
     - 6 to 10
     - 21 to 25
   * - 2
     - 17 to 21
     - 42 to 46
     - 1 to 5
     - 26 and 27
   * - 3
     - 12 to 16
     - 47 to 51
     - 0
     - none
   * - 4
     - 7 to 11
     - 52 to 55
     - none
     - none
   * - 5
     - 2 to 6
     - none
     - none
     - none
   * - 6
     - 0 and 1
     - none
     - none
     - none

At 8 columns every column lies within 2000 um of the centre, so the 8 x 8
test chip has only the two stations at the centre and no station out on the
strip. The benches at 24 x 28 cores and the unit bench of the strip at 28 and
56 columns hold stations on both sides.

.. list-table:: What a station carries
   :header-rows: 1

   * - Signal
     - Direction
     - Register in the station
   * - reset copy
     - outward
     - one reset stage, except at the centre
   * - flush copies
     - outward
     - one triplicated bit for its own hop and one for every hop beyond it
   * - corrections
     - toward the centre
     - OR of its columns' registered corrections, its own flush corrections
       and the next station's OR
   * - lost-hit counts
     - toward the centre
     - sum of its columns' count registers and the next station's partial
       sum, ``LOSS_SUM_W`` bits

.. list-table:: Ports of ``omr_strip``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``rst_ni``
     - in
     - reset of the central units
   * - ``flush_launch_i``
     - in
     - broadcast flush, high in L
   * - ``rst_no[c]``
     - out
     - reset copy of column position ``c``
   * - ``flush_o[c]``
     - out
     - flush copy of column position ``c``, high in A
   * - ``seu_i[c]``
     - in
     - registered corrections of the FIFO, nodes and slices of position ``c``
   * - ``col_lost_i[c]``
     - in
     - lost-hit count of column ``c`` from the matrix
   * - ``seu_o``
     - out
     - OR of the gathered corrections and of the central delay line
   * - ``lost_left_o``, ``lost_right_o``
     - out
     - partial sums of the two halves, ``LOSS_SUM_W`` bits each

The end-of-column FIFOs, merge nodes and slices read only the clock, their
reset copy, their flush copy, their column's interface, the tree links and a
constant column number. They read no configuration, no crossing strobe and no
broadcast field, so reset and flush are the only signals fanned out along the
strip.

Reset distribution
~~~~~~~~~~~~~~~~~~

The central units keep their release on edge 6 (see Clocking and reset). The
reset copy of hop ``h`` passes one reset stage in each of stations 1 to ``h``
and is released on edge ``6 + h``. With ``H`` the largest hop, the
distribution after the synchronizer is ``RESET_STAGES + H`` stages deep. That
is 10 stages at 56 columns, with the last release on edge 12, 7 stages at 28
columns (edge 9) and 4 stages at 8 columns (edge 6). Assertion stays
asynchronous everywhere, because each reset stage clears at once when the
stage toward the centre does.

.. list-table:: Release of the reset
   :header-rows: 1

   * - Part
     - Leaves reset on edge
   * - central units, the builder's flush copy and the central flush delay
       line
     - 6
   * - station 0 of both sides, and the FIFOs, nodes, slices and count
       registers of hop 0
     - 6
   * - station ``h``, and the FIFOs, nodes, slices and count registers of
       hop ``h``
     - ``6 + h``, at most 12 at 56 columns
   * - column heads and cores of the matrix
     - 6

No transfer is lost between parts released on different edges. Every valid
is low in reset, in the last column stage of the matrix, at the beat output of
a FIFO and at the outputs of the nodes and slices. A FIFO or a slice shows
ready while in reset, though, so a word offered to a position still in reset
would be lost. None can be offered that early:

- A column word answers a trigger, and no frame is decoded before crossing 19,
  which starts on edge 159.
- A lost-hit count needs a strobe that finds every entry of a region taken,
  so none comes before the first sample on edge 21.
- The last position leaves reset on edge 12 at 56 columns. The flush fan-out
  limits the hops to seven (see Flush), so no position leaves reset after
  edge 13 at any column count.
- A part in reset reports no correction, because its three copies hold the
  same reset value.
- A flush launched in clock L is taken by station ``k`` for hop ``h`` on the
  edge that ends clock ``L + 7 - h + k``. The earliest L is the clock after
  edge 6, so that edge is edge ``14 - h + k`` or later, and station ``k``
  starts on edge ``7 + k``. Since ``h <= 7``, no copy meets a station in
  reset.

The periphery asserts in simulation that no column word and no lost-hit count
reaches a column position while it is in reset.

Flush
~~~~~

The flush reaches the matrix, every end-of-column FIFO, every merge node and
slice and the event builder on the one clock A = L + ``BCAST_LATENCY`` (see
Watchdog recovery), and all of them clear their state on the edge that ends A.
The strip launches its copies from the broadcast flush in clock L, before the
broadcast output register. A central delay line of ``BCAST_LATENCY`` - 1 (7)
triplicated stages holds the launch. The copy of hop ``h`` leaves it after
``7 - h`` stages, passes station 0 and stations 1 to ``h``, each a triplicated
register, and so arrives after eight registers, in A. The builder at the
centre takes the trigger manager's ``flush_ahead``, high in A - 1, through one
more triplicated register.

The fan-out has room for seven hops, because the copy of the outermost hop
leaves the delay line at once and passes eight stations. The farthest column
edge at 56 columns lies 12,800 um from the centre, which seven station pitches
and one longest wire cover for every longest wire from 1600 um up. A shorter
wire would need ten hops or more at 56 columns. ``omr_strip`` then stops
elaboration with an error, and a Verilator model stops at time zero.

Gathers
~~~~~~~

Corrections and lost-hit counts run toward the centre through the same
stations. Each column position registers its own values first. The FIFO and
the merge tree report their corrections from a register, and each column's
count from the matrix enters a count register under its column before any
sum. Station ``h`` adds or ORs them with the output of station ``h + 1``. At the
centre the loss sum adds the two halves, and the OR of the two halves and the
central delay line meets the corrections of the broadcast output register and
of the builder's flush copy in one register, the fifth source of
``SEU_LOGIC``. The latencies below count from the clock in which a count is
on ``col_lost_i`` (clock ``t``) or in which the copies of a triplicated
register disagree.

.. list-table:: Gather latencies, hop ``h``
   :header-rows: 1

   * - Source
     - Reaches
     - Clock
   * - lost-hit count of a column
     - output of the loss sum
     - ``t + h + 3``, at most ``t + 9`` at 56 columns
   * - correction of a FIFO, node or slice
     - correction register at the centre
     - ``t + h + 3``, at most ``t + 9`` at 56 columns
   * - correction of a station's flush copies
     - correction register at the centre
     - ``t + h + 2``
   * - correction of the central delay line, the builder's flush copy or
       the broadcast output register
     - correction register at the centre
     - ``t + 1``

The register file adds its monitor register and the counter, so a count is
in ``LOSS_LO`` and ``LOSS_HI``, and a correction in ``SEU_LOGIC``, two clocks
after it reaches the centre.

Corrections that meet in one station on the same clock count once, as in any
OR. Corrections of different hops in the same clock reach the centre on
different clocks and count once each.

The loss sum is exact. Each column's count enters one count register and one
station, each station passes its partial sum to the next one toward the
centre, and the loss sum adds the two halves once, so every lost hit is
counted once, ``h + 3`` clocks after its column reports it. ``LOSS_SUM_W`` (18
bits) holds the counts of all 56 columns at their largest, so no partial sum
wraps. A column position would drop counts while in reset, but none can
arrive before every position has left reset.

Internal interfaces
-------------------

The units meet on the signals below. Every transfer with valid and ready moves
on a clock edge where both are high, and valid holds its data until then.
``bx_strobe`` is the periphery's phase-7 strobe. Pulses last one clock. The
command decoder raises its pulses ``DECODE_DELAY`` (2) clocks after the strobe
that sampled the last nibble of the following type symbol, so in phase 1 of
crossing ``c+3`` for a frame that ended in crossing ``c``. A BCR pulse in
crossing ``x`` gives crossing ``x`` BCID zero. The invalid, protocol and
trig_lost pulses of a frame leave when its command pulse would. ``locked``
rises ``DECODE_DELAY`` clocks after the strobe that sampled the last bit of the
sync frame completing the lock, and falls with the invalid pulse of the frame
that drops it. Trigger pattern, tag and every ``reg_req`` field are zero outside
a pulse, and a read carries zero data.

.. list-table:: Periphery units
   :header-rows: 1

   * - From
     - To
     - Signals
   * - ``omr_cmd_decoder``
     - ``omr_trigger_manager``
     - ``trigger_valid``, ``trigger_pattern[3:0]``, ``trigger_tag[4:0]``, ``ecr``,
       ``bcr``, all pulses in the decision crossing, in frame order
   * - ``omr_cmd_decoder``
     - ``omr_global_regs``
     - ``reg_req`` (``reg_req_t``, write or read pulse), ``locked``, error pulses
   * - ``omr_cmd_decoder``
     - ``omr_cal_sequencer``
     - ``cal`` pulse
   * - ``omr_trigger_manager``
     - ``omr_matrix``
     - ``bcast_t`` trigger, strobe and expiry fields
   * - ``omr_trigger_manager``
     - ``omr_event_builder``
     - ``desc_valid``, ``desc`` (``event_desc_t``), ``desc_ready``
   * - ``omr_event_builder``
     - ``omr_trigger_manager``
     - ``release_valid``, ``release_tag``, at most one per clock
   * - ``omr_eoc_fifo``
     - ``omr_merge_tree``
     - per column ``tree_beat_t`` with valid and ready
   * - ``omr_merge_tree``
     - ``omr_event_builder``
     - root ``tree_beat_t`` with valid and ready
   * - ``omr_event_builder``
     - ``omr_formatter``
     - ``evt_beat_t`` with valid and ready
   * - ``omr_global_regs``
     - ``omr_formatter``
     - ``readback_t`` with valid and ready
   * - ``omr_formatter``
     - ``omr_block_fifo``
     - ``block_t`` with valid and ready
   * - ``omr_block_fifo``
     - ``omr_lanes``
     - ``block_t`` with valid and ready
   * - ``omr_global_regs``
     - every unit
     - ``omr_cfg_t``
   * - every unit
     - ``omr_global_regs``
     - ``omr_monitor_t`` pulses and values

The recovery signals between the periphery units are listed under Watchdog
recovery.

Matrix broadcast
~~~~~~~~~~~~~~~~

``bcast_t`` reaches every region and every column head exactly
``BCAST_LATENCY`` (8) clocks after the periphery drives it, at every matrix
size. The periphery therefore launches ``sample_strobe`` in phase 5 and the
strobe of crossing ``n`` in phase 7 of crossing ``n-1``, with ``bx_stamp`` equal
to ``n mod 512``. The regions load the first sampler stage in the clock of
``sample_strobe`` (phase 5 of crossing ``n``) and the second stage in the clock
after it from a delayed copy of their own, take the second stage on the strobe
and stamp its leading edges ``n``. ``expire_valid`` and ``trig_valid`` may be
set in any clock, at most one trigger per crossing. ``sample_strobe`` is
followed by a clock without either strobe and then by ``bx_strobe``.

In an ``evt_beat_t`` records beat, slot 1 is valid only with slot 0.

A region writes a matched tag on the edge that ends the clock of ``trig_valid``,
and ``match_o`` is high for the following clock with the tag in ``match_tag_o``.
``tagged_o``, ``readable_o``, ``hit_map_o`` and ``tot_o`` are combinational from
the entries and ``read_tag_i``, valid from the first clock of ``read_active_i``,
and ``tagged_o`` is low in the clock after ``read_i``. ``lost_o`` carries the loss
of a strobe in the clock after it. ``sampled_o`` is the second sampler stage of
the four pixels, which changes only on the edge that ends phase 6 and feeds the
core's hit-OR.

Verification plan
=================

The chip is checked by unit testbenches for the hardest units and by
top-level tests of the whole chip against one transaction-level reference
model. Both are written from the specification. Every test is self-checking,
starts from random initial state with the design's assertions on, and ends
either with ``TEST PASSED`` or with a failure, including a cycle watchdog of its
own. ``make test`` runs all of them on fixed seeds and collects coverage, and
``make coverage`` checks the figures below.

Reference model and scoreboard
------------------------------

The top-level testbench drives the chip through its ports only. A sensor and
front-end model turns random clusters of charge into discriminator pulses with
time walk, a command source sends the symbol stream behind the recovery model,
and a receiver descrambles, deskews and decodes the four lanes. The reference
model maps hits, triggers and configuration to expected events. It bounds the
two outcomes that depend on timing inside the chip (region occupancy and tag
availability) between an earliest and a latest release, and accepts either
outcome in between.

The scoreboard checks, in every top-level test:

- every hit of a triggered crossing whose buffer had room appears exactly once,
  in the right event, with the right ToT
- no hit of an untriggered crossing appears
- events leave in trigger order with consecutive L1IDs
- no tag is reused before its event closes, within the model's bounds

Builds
------

The whole chip is built once per parameter set. Verilator schedules every core
instance on its own, and its hierarchical build ignores modules with
parameters, so a test folder that holds a file ``core_library`` builds
``omr_core`` once as a Verilator library and links every core to it. All
top-level tests of one parameter set share one build and choose their body with
``+test=NAME``. Their build cost and simulation speed are in the performance
note.

Cover points
------------

Cover properties in the RTL mark the corner cases of the requirements and the
error paths, and cover properties in the top-level testbench mark the parameter
ranges. A parameter-range point is hit when a test of that parameter set has
checked at least one event against the reference model. ``make coverage`` fails
unless every one of them is hit by ``make test``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Case
   * - ``c_expire_while_counting``
     - pixel region
     - a hit whose ToT ends in the crossing its entry expires
   * - ``c_four_crossings``
     - trigger manager
     - a trigger frame with all four pattern bits set
   * - ``c_ecr_no_free_tag``
     - trigger manager
     - an ECR while every tag is in flight
   * - ``c_bcid_wrap_max_latency``
     - trigger manager
     - a BCID wrap with the latency at its maximum
   * - ``c_trigger_lost``
     - command decoder
     - a trigger frame dropped, for example by a bit slip inside it
   * - ``c_lock_dropped``, ``c_protocol_error``
     - command decoder
     - loss of lock after invalid frames, an abandoned register command
   * - ``c_empty_event``, ``c_run_extended``, ``c_closure_deferred``
     - trigger manager
     - no free tag, run entries, an ECR or BCR closure waiting for a FIFO entry
   * - ``c_edge_lost``
     - pixel region
     - a leading edge with no free entry
   * - ``c_truncated``, ``c_duplicate``, ``c_watchdog``, ``c_tag_error``
     - event builder
     - the four event flags
   * - ``c_expired``, ``c_foreign_second``
     - event builder
     - an event ended by its watchdog count, a beat whose second record
       carries another tag
   * - ``c_flush_held_back``, ``c_flushed_run``
     - event builder
     - a recovery with the output back-pressured, a run entry closed by a
       recovery
   * - ``c_issue_held``
     - trigger manager
     - a trigger while the recovery holds the tag pool
   * - ``c_flush_full``, ``c_flush_held``, ``c_flush_right_phase``
     - end-of-column FIFO, merge node
     - a flush into a full FIFO or node, into a held beat, and in the second
       phase of a merge node
   * - ``c_depth_4``, ``c_depth_16``, ``c_tags_8``, ``c_tags_64``,
       ``c_latency_min``, ``c_latency_max``, ``c_non_square``,
       ``c_size_192x224``
     - top-level testbench
     - the parameter ranges (buffer depth 4 and 16, 8 and 64 tags, latency at
       16 and 500 crossings, a non-square matrix, 192 x 224)

Coverage
--------

``make coverage`` merges the coverage of every test of ``make test`` and
reports line and branch coverage of the RTL files, with a goal of 90 % each,
and the cover points, with a goal of all of them. A point counts as hit when
any test hit it in any instance or parameter set. No RTL line is excluded.

The core library of the top-level tests is built without coverage, because the
counts a Verilator library reports come out as garbage (trillions of hits in a
run of a hundred thousand clocks). The core's files are therefore covered by
the unit tests that build the core as plain RTL (``pixel_region``, ``core``,
``column``, ``column_cores``, ``matrix_small``).

.. list-table:: Coverage measured by ``make coverage``
   :header-rows: 1

   * - Kind
     - Goal
     - Measured
   * - lines of RTL with every point hit
     - 90 %
     - 95 % (761 of 795)
   * - branches of RTL
     - 90 %
     - 99 % (728 of 732)
   * - cover points
     - all
     - 15 of 15

The figures come from the tests of this landing, with the core-library counts
of the top-level tests and of ``matrix`` left out.

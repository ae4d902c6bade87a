Known issues
============

Every missed target, failing test, unmeasured figure and feature not yet built
is listed here with its reason. A failing test listed as ``- Test ``name``:``
runs in ``make test`` and is reported, but does not fail the run.

Failing tests
-------------

- The top-level tests (``top_*``, run by ``make test-top``) are not in CI and
  none has passed the test runner. A Verilator build of the 64 x 64 top grew
  past 9 GB and did not finish in 57 minutes on the development machine. At
  16 x 16 with the design's assertions switched off, ``top_main``, ``top_regs``,
  ``top_calib``, ``top_expiry``, ``top_dr2``, ``top_dr5``, ``top_dr7``,
  ``top_dr8`` and ``top_ecr_bcr`` passed once. ``top_burst``, ``top_cmd_slip``,
  ``top_dr3`` and ``top_bcid_wrap`` had testbench faults that were fixed but not
  run again, ``top_ecr_tags`` cannot exhaust the tags at 16 x 16, ``top_reset``
  fails (below), and ``top_dr1`` and ``top_large`` have not run.
- Assertions fire at power-on. With random initial state and ``rst_ni`` low
  before the first clock edge, ``a_one_answer`` in ``omr_column`` (and earlier
  ``a_no_match_after_token`` in the core readout) fail on the first edge,
  because the distributed reset flops have not yet been cleared.
- Crossing 0 is not sampled. Pulses held high through reset release are
  stamped in crossing 1 instead of crossing 0, which the specification
  requires. ``top_reset`` shows it.
- The mutant rows of ``omr_core``, ``omr_core_config`` and ``omr_column`` name a
  test ``core`` that does not exist, so they are reported as not run.

Features not yet built
----------------------

- ``make pnr`` and ``make synth`` do not exist. No synthesis, timing, routing
  or gate-level result exists, so the 320 MHz timing of every unit is
  unmeasured and the gate-level X check from reset is not run.
- The ``coverage`` target does not exist, so line, branch and cover-point
  coverage is unmeasured.
- ``make perf`` is not part of CI, because its runs take over an hour.
- The gate-level upset test of the triplicated registers is not built. Only
  ``make elab`` checks that the copies survive optimisation.
- The merge-tree proofs for three and four columns are bounded (depth 9 and 8).
  The drain proof uses a model of the token holders, not the core readout, and
  its progress bound is proved for two stages only.

Design weaknesses
-----------------

- One upset of a token in flight (a bus-stage valid bit, a column FIFO pointer
  or a merge-node state) loses that token. The event then never closes
  properly, its tag is not returned, and after ``NUM_TAGS`` further triggers
  every event is empty until a chip reset. The watchdog flags the event but
  does not recover. The token path outside the column heads and the core
  token state is not triplicated.
- The event-size limit of zero means no limit, but the trailer record count is
  12 bits, so an event of 4096 or more records cannot be decoded.
- The trigger manager drops a triggered crossing, with no L1ID, only when the
  event-order FIFO is full and its open run holds 65535 events. The L1ID reset
  of an ECR is deferred while the FIFO is full.
- ECR with data value 1 is a rotation of the sync frame, so a stream of such
  frames can lock a searching command decoder at a wrong alignment.

Checks with reduced scope
-------------------------

- Verilator lints the periphery and the core at full size and the whole top at
  2 x 2 cores only. It processes the pixel region once per instance, about ten
  seconds and 150 MB per core, so the 64 x 64 and full-size tops are linted by
  slang alone.
- ``make elab`` reads ``omr_matrix`` and ``omr_top`` at 64 x 64 only. The
  slang front end of Yosys still elaborates every core under a black-boxed
  module, about 4 MB each, so a full-size read needs about 11 GB. slang checks
  those two levels at full size.
- The ``matrix`` test runs 64 x 64 with a test double of the region (no
  buffer, every leading edge lost), because a build with real regions takes over
  twelve minutes and 3.5 GB. ``matrix_small`` runs the same checks with real
  regions at 2 x 3 cores.

Targets
-------

All four targets were measured once by ``make perf`` benches, with these
limits:

- The inefficiency (0.0035 percent) comes from a statistical model of every
  region buffer, not from the RTL, because the RTL matrix simulates too slowly
  for 20,000 triggers.
- The payload, latency and 1.5 times load figures come from the full-size RTL
  periphery with a model of the matrix at the column interface. The model's
  column delay was not calibrated against a 48-core RTL column.
- Measured region overflow is below the loss model at every rate (by 6.5 to
  22 percent). It is within the 25 percent target, but the cause of the bias is
  not known and the 2.5 times point is close to the limit.
- ``scripts/perf.sh`` has not been run end to end in one go.

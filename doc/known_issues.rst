Known issues
============

Every missed target, failing test and feature not yet built is listed here
with its reason. A failing test listed as ``- Test ``name``:`` runs in
``make test`` and is reported, but does not fail the run.

Features not yet built
----------------------

- The ``coverage``, ``formal`` and ``mutants`` make targets are not in CI yet.
- ``make perf`` (the long statistics runs for inefficiency, buffer overflow
  against the group-arrival loss model, link load and trigger latency) is not
  built, so none of the four targets of the requirements has been measured.
- ``make pnr`` and ``make synth`` are not built, so no timing, routing or
  gate-level result exists.

# Oman-ROC

Oman-ROC is the digital half of a hybrid pixel readout chip for a
384 x 448 matrix of 50 x 50 um pixels. Hits stay in 2 x 2 pixel regions until
a trigger asks for them. A triggered crossing is tagged in the regions that hold
it, drained core by core down its column, merged across columns in trigger
order, formatted into 64-bit blocks and sent on one, two or four 64b/66b lanes.
The design is SystemVerilog for a 320 MHz readout clock on ASAP7, with the
40 MHz crossing clock derived from it in phase.

```
 cmd_nibble_i ──► command decoder ──► trigger and tag manager ──► broadcast spine
                        │                     │ descriptors            │
                        ▼                     ▼                        ▼
                 register file         event builder ◄── merge tree ◄── column FIFOs ◄── 56 columns
                 cal / ADC / status          │                                         of 48 cores
                        │                    ▼                                         (16 regions,
                        └──────────────► formatter ──► block FIFO ──► lanes ──► lane_word_o[4]   8-deep buffers)
```

## Features

- Command decoder on a DC-balanced symbol set with type and data classes, so a
  one-bit slip never decodes as a valid frame. Frame lock over all 16 bit
  alignments, chip addressing for eight chips, triggers with a 4-crossing
  pattern and a 5-bit tag, ECR, BCR, calibration and register access.
- Trigger and tag manager with a 9-bit stamp, 16-bit BCID, consecutive L1IDs,
  a pool of up to 64 tags, flagged empty events when tags run out, run entries
  when the event-order FIFO fills, and an expiry sweep on latency changes.
- A two-stage sampler on every asynchronous discriminator input, which takes
  the pixel at one edge of each crossing (the end of phase 5) and alone feeds
  the regions and the hit-OR.
- Pixel regions with leading-edge detection without dead time, 4-bit ToT with
  overflow and truncation, a 4- to 16-entry latency buffer, time-walk
  association, trigger match and expiry.
- Core readout in region order behind a per-tag end token, which a core
  takes only while it holds none, a skid-buffered column bus per core,
  end-of-column FIFOs and a two-records-per-clock merge tree.
- A lost-hit flag in the event header on every event that may miss a hit
  because a leading edge found its region buffer full, carried from the
  regions on the hit-OR chain to a ring of 512 crossing bits in the trigger
  manager.
- Event builder with an event-size limit, duplicate suppression and a
  watchdog. Formatter with delta-coded addresses, service blocks with a bounded
  share, and four scrambled 64b/66b lanes with alignment markers.
- Triplicated control state in the periphery and the token path, with voting,
  scrubbing and SEU counters. A triplicated register file.
- Per-pixel configuration by column broadcast with masks, an injection
  sequencer, four hit-OR outputs and an eight-channel ADC sequencer.

The ports, registers and event format are specified in the Oman-ROC interface
specification. The register header is `sw/omr_regs.h`.

## Running

The tools expected on the PATH are Verilator 5, slang, Yosys with read_slang,
SymbiYosys and Python 3. `make synth`, `make pnr` and `make gate` also need
the OpenROAD flow scripts (`$FLOW_HOME`, platform asap7) and Icarus Verilog.

```
make lint      # slang at full size and 64 x 64, Verilator -Wall by level
make elab      # Yosys elaboration by level, kept triplicated copies and stations
make test      # unit and top-level tests, with coverage collected
make test-top  # the long top-level tests at 192 x 224 (not in CI)
make coverage  # line, branch and cover-point coverage of the last make test
make formal    # SymbiYosys proofs
make mutants   # the drawn one-line faults against their tests
make synth     # ASAP7 synthesis and timing per unit at both corners (not in CI)
make pnr       # hierarchical ASAP7 layout with sign-off report (not in CI)
make wire-delay  # routed delay per millimetre of a repeated wire (not in CI)
make gate      # gate-level reset, upset and top-level benches on the netlists (not in CI)
make perf      # long statistics runs for the targets (not in CI, needs SciPy)
```

CI runs `bash .ci/run`, which calls `make test` and `make coverage` in one
lane and `make lint`, `make elab`, `make formal` and `make mutants` in a second
lane beside it. Every target runs even after another has failed, and the run
fails if any of them did. The job counts follow `nproc` (on two cores two
tests, two mutants and two proofs at once, each build with two compile
jobs), and `.ci/run` installs ccache, so that only the first build compiles
the Verilator runtime. The last full run, on a clean clone with an
empty HOME on an idle eight-core machine with its own job counts (six test
jobs, four each of mutants and proofs), took 1,495 s (25 minutes):
`make test` (93 tests) 1,488 s in one lane, and `make lint` 240 s,
`make elab` 114 s, `make formal` 194 s and `make mutants` 816 s in the
other. Its only failures were the three tests of the known-issues list. CI
has not been timed on two cores since the periphery strip landed.
`make perf` installs SciPy from PyPI for the loss model.

`make pnr` takes the periphery whole, at full size, and the matrix at 64 x 64
(8 x 8 cores). It hardens the pixel region, the end-of-column FIFO, the merge
node, the merge-tree slice, the trigger manager, the register file, the event
builder, the formatter, the lanes and the loss sum as macros, places 16 pixel
regions in the core, eight cores in a column, eight columns in the matrix, and
the periphery's macros in a strip under the 56 columns. Levels keep rows only
where their own cells go, every level puts repeaters on nets longer than
250 um, and the periphery stops before routing when its clock tree misses the
SDC's skew or insertion budget. Each run is kept in a cache outside the work
tree (`PNR_CACHE`), keyed by a hash of the unit's RTL, the layout
configuration and scripts, the tool versions and the keys of its macros, so a
finished run is used again. `PNR_UNITS`, where set, names the units that may
start a run, so that a level can wait for RTL still in change while its
children run. `scripts/pnr_report.py` reads the runs whose keys
match the checkout into one table.

`make pnr` never joins the matrix and the periphery in one run, so nothing
times the paths between them as a whole. That boundary is timed by budget
instead. Every signal of the column interface leaves a register on one side
and enters a register on the other, and each side meets the port delays of
the shared SDC (40 % of the period, and a minimum relative to its own clock
at a leaf flop less a skew allowance) on its own.

The top-level tests build the whole chip at 64 x 64 and 192 x 224. Verilator
would otherwise schedule every core instance on its own, and its hierarchical
build ignores modules with parameters, so each build makes `omr_core` once into
a Verilator library and links every core to it. Tests of one parameter set
share one build.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists (`omr_rtl.f`, `omr_top.f`) and lint waivers |
| `dv/` | testbenches, models, tests, mutants and coverage exclusions |
| `doc/` | specification, verification plan, design review, performance, known issues |
| `syn/` | synthesis configuration, constraints and timing scripts |
| `formal/` | SymbiYosys proofs |
| `sw/` | C register header |
| `scripts/` | build and test scripts |

## Results

Every figure below was measured by `make perf`, in the run named in its row.
Segments started by hand used the plusargs of `make perf` and were merged by
its merge script. The RTL column says on which RTL a run was made: with the
lost-hit flag (before the discriminator sampler, the token hand-over of the
present rules and the registered matrix boundary), before the periphery strip
(the RTL before its register stations and merge-tree slices), or the present
RTL. Figures from an earlier RTL are kept until their runs are repeated. The conditions and limits of every run are given in the
performance note.

| Target | Measured | Make target and run | RTL | Verdict |
|---|---|---|---|---|
| Inefficiency below 0.1 % at the design point with 12.5 us latency, over at least 20,000 triggers | 0.0035 % in the region model of the full matrix (111 of 3,208,544 hits, 20,000 triggers) | `make perf`, `tb_perf_buffer` run `design` | none, a model | met |
| Inefficiency below 0.1 % at the design point with 12.5 us latency, over at least 20,000 triggers | 0.0066 % on the chip at 8 x 8 cores (5 of 76,199 hits, 20,000 triggers in ten segments, seeds 1 to 10) | `make perf`, `tb_perf_top` run `design_8x8`, started by hand with its plusargs | before the periphery strip, with the same figures as on the RTL with the flag | met |
| Inefficiency below 0.1 % at the design point with 12.5 us latency, over at least 20,000 triggers | 0.0018 % on the chip at 48 x 2 cores (2 of 113,726 hits, 20,000 triggers in ten segments, seeds 1 to 10) | `make perf`, `tb_perf_top` run `design_48x2` with `PERF_TOP_SIZES=48x2`, started by hand with its plusargs | before the periphery strip | met |
| Region-buffer overflow within 25 % relative of the group-arrival loss model, at three raised rates where the model predicts 0.5 % to 5 % | -5.3 %, -7.7 % and -6.8 % at 2.5, 3.125 and 3.625 times the design rate, where the model predicts 0.795 %, 2.011 % and 3.855 % (128 regions, 60,000 crossings each, seeds 2, 3 and 4) | `make perf`, `tb_perf_region` runs `rate2500`, `rate3125` and `rate3625` | present RTL of the pixel region, with the same figures as before the sampler | met |
| Average payload at or below 75 % of four-lane capacity at the design point, with no truncated event | 45.8 %, no truncated event (full-size periphery, 20,000 triggers, seed 1) | `make perf`, `tb_perf_link` run `design` of section `link`, column delay of 126 clocks calibrated on two 48 x 2 segments of this RTL | before the periphery strip | met |
| 99.9th-percentile trigger-to-last-word latency under 4 us at the design point | 3.225 us (full-size periphery, 20,000 triggers, seed 1, column delay of 126 clocks) | `make perf`, `tb_perf_link` run `design` of section `link`, as above | before the periphery strip | met |
| At 1.5 times the design rate, nothing is lost except flagged truncations | 20,000 events complete, none empty or truncated, payload 67.2 % (full-size periphery, 20,000 triggers, seed 2, column delay of 126 clocks) | `make perf`, `tb_perf_link` run `raised` of section `link`, as above | before the periphery strip | met |
| At 1.5 times the design rate, nothing is lost except flagged truncations | nothing lost after the regions on the chip at 8 x 8 cores (113,348 hits, 20,000 triggers), and 71 events flagged lost with none missing a hit without the flag | `make perf`, `tb_perf_top` run `raised_8x8`, ten segments (seeds 1 to 10) started by hand with its plusargs | before the periphery strip, with the same figures as on the RTL with the flag | met |
| At 1.5 times the design rate, nothing is lost except flagged truncations | 0.046 % of the hits of triggered crossings lost to region overflow on the chip at 8 x 8 cores (52 of 113,348, none drain-busy) | `make perf`, `tb_perf_top` run `raised_8x8`, as above | before the periphery strip, as above | missed |
| At 1.5 times the design rate, nothing is lost except flagged truncations | 0.043 % of the hits of triggered crossings lost to region overflow in the region model of the full matrix (2,072 of 4,801,554, 20,000 triggers) | `make perf`, `tb_perf_buffer` run `raised` | none, a model | missed |
| At 1.5 times the design rate, nothing is lost except flagged truncations | 18 of 29,920 hits lost to region overflow, every event missing a hit among the 15 of 500 flagged, and nothing lost after the regions (chip at 24 x 28 cores on one lane, payload 70.6 % of the lane) | `make perf`, `tb_perf_top` run `one_lane_24x28`, two segments (seeds 1 and 2) started by hand with its plusargs | before the periphery strip | nothing lost after the regions, met; region overflow, missed as above |

A hit lost to region overflow counts as lost even when its event carries the
lost-hit flag, because the flag is not a truncation. The 1.5x target therefore
stays missed on its strict reading, by 0.043 % in the region model and by
0.046 % on the RTL chip, and the known issues give the reason. The periphery
runs use a model of the matrix at the column interface, with its column delay
calibrated against RTL columns. The RTL chip is run in segments with their own
seeds, which are merged into one figure.

`make coverage` measured 90 % of RTL lines (830 of 915) and 96 % of RTL
branches (769 of 795), and all 52 cover points (goal 90 %, 90 % and all), in
the run above. The 192 x 224 matrix is reached by a short run of four
triggers in `make test`.

`make synth` met setup at 320 MHz at both corners for every unit it covers,
and found no path from an input port to an output port in the core, the
matrix at 8 x 8 cores or the periphery, the check that fails those levels.
The periphery has not been synthesized with its stations and slices. The
figures of each run and the RTL it was made on are in the performance note
(section Synthesis and timing).

`make pnr` has signed off the pixel region, the core and the nine
macros of the periphery on the present set-up, each with no negative setup,
hold, recovery or removal slack at either corner (table and figures in the
performance note, section Layout). The column, the matrix and the periphery
did not sign off: the column's global route on the real core had not
finished when this landing closed, the matrix waits for it, and the
periphery's clock tree missed the SDC's budgets (4.0 ns of skew at the slow
corner against 200 ps), so its run stopped before routing as set up. `make wire-delay`
measured 723 ps per mm for a repeated wire at the slow corner, and at that
figure the full-size broadcast hops of 5.6 mm miss one clock (specification,
section Periphery strip). `make gate` has not run on a routed periphery.
The block is therefore not yet a release. Known issues, including
everything not yet built or measured, are listed in the Known issues document.

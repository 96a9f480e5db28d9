# Foulard-TBR

Foulard-TBR is a ray-binning and ordered compositing engine for hash-grid neural radiance rendering.
It generates rays tile by tile, keeps up to 1,024 of them in flight, marches each in segments of up
to eight samples, encodes every sample through 16 hash-grid levels held in 1 MiB of on-chip feature
tables, sends the features to an external MLP over a tagged stream and composites the returned
density and color front to back in per-ray order. Empty space is skipped with a two-level occupancy
grid, samples are binned by brick before encoding, and a ray stops once its transmittance falls
below a threshold. Away from a gaze point the image can be traced at one ray per 2x2 or 4x4 pixel
block (foveated ray generation), and each hash-grid level holds its features in FP16 or as signed
8-bit integers with a scale of its own (INT8 feature tables). A frame can write a hint surface with
the front depth of each 4x4 pixel block, and the next frame of the same view starts each ray a few
steps in front of it (reuse of the previous frame's termination depth). A frame can also sample each
ray twice, first coarsely through the MLP's proposal head and then through its main head at a
density that follows the proposal weight (proposal-network resampling). Memory is reached through
one 256-bit AXI4 manager and software through APB4, with frames started from registers or from a
descriptor queue. The ID register reads 0x46544205.

```
   APB ──► job ──cfg──► raygen ──4 rays──► raytable ──pixels──► writeback ──► axi ──► AXI4
            │ scene load ▲ hints             │   ▲  ▲ acc                          ▲
            ▼            │         requests  ▼   │  │                              │
        axi (reads) ─► hint reader       marcher │ compositor ◄── tagmgr ◄──► MLP  │
            │ occupancy, features            │   │ seg ends       ▲                 │
            ▼                                ▼   │                │ encoded         │
      marcher grids,                      binner ──► encoder ─────┘                 │
      feature store ◄──────── corner reads ─────────┘             scene image ──────┘
```

The documents in `doc/` are the Foulard-TBR interface specification (ports, registers, memory
layouts, every arithmetic step), the Foulard-TBR architecture (the units as built), the Design
review and Foulard-TBR results (each measured figure with its make target and commit). Software
uses `sw/ftb_regs.h`, generated from the package by `sw/gen_regs.py`.

## Features

- APB4 registers with shadow copies latched at frame start, interrupts, and performance counters,
  the encoder's idle cycles split by cause and each marcher lane's cycles by state.
- A descriptor queue in a memory ring, fetched over AXI one frame ahead, with scene loads between
  frames, completion and queue-empty interrupts, malformed-descriptor checks and a halt rule.
- Scene loads by AXI bursts into every marcher occupancy copy and the feature store, held until the
  engine is idle, recording the box of occupied coarse cells.
- Ray generation at four rays a cycle from a pinhole camera and fixed-point 3x4 pose, with a slab
  test against the occupied box; rays that miss it take the constant-pixel path.
- Foveated ray generation: regions of 4x4 tiles at rate 1, 2 or 4 by the squared distance from the
  gaze to the region's nearest point against R1 and R2, one ray per r x r block, blocks outside the
  image neither traced, written nor counted, gaze and radii from shadowed registers or descriptor
  words, or live in the accept cycle, and a descriptor version that reads release-1.0 rings as
  before.
- A 1,024-slot ray table in four lanes with eight tile contexts, a segment length table by
  transmittance band and segments since first contact, accumulator forwarding and finalize.
- Occupancy marching in four lanes of two 16-thread walkers over 16^3 coarse and 64^3 fine grids,
  skipping empty coarse cells and empty blocks of 4^3 coarse cells in one step.
- A spatial binner of 64 bins of 32 samples keyed by brick, with age close, early close and drain.
- A 16-level hash-grid encoder (dense and hashed indexing, FP16 trilinear interpolation).
- INT8 feature tables: each level FP16 (2^14 entries) or INT8 (2^15 entries, a 12-bit hash and a
  half select of the word) in the same 1 MiB store, converted exactly, interpolated as FP16 and
  multiplied once by the level's scale times 2^-8. Frames with an illegal scale are refused
  (ERR_SCALE, or a malformed descriptor), and DQ_CTRL.FORMAT gives the descriptor version (0 release
  1.0, 1 foveation, 2 INT8 levels, 3 hints, 4 the proposal pass).
- Hints from the previous frame: each pixel's front (the t of its ray's first composited sample of
  nonzero alpha, with ALPHA_FLOOR making samples below a chosen density transparent), written as
  one 32-byte beat of 4x4 block minima and rate codes per output tile; a hint reader that reads the
  previous surface ahead of the walk and gives each ray the minimum over a window of DILATE blocks,
  zero on coarser rates, on the refresh stripe and after read errors; a start stage that begins a
  hit ray at grid point k0 of its own grid, at least MARGIN in front of the hint. Frames whose
  surfaces overlap are refused (ERR_HINT_OVERLAP), a failed hint write stops later frames from
  reading (HINT_STATUS.STALE), and descriptor version 3 carries the hint registers.
- Proposal-network resampling: with CONTACT.PROPOSAL set, intervals of S = 2^P grid points, one
  proposal sample at each occupied interval's first occupied grid point through the MLP's proposal
  head (the head bit of the MLP request), a count code per interval from the proposal weight
  against WMIN, and main samples at S / n spacing from that grid point, composited as every sample
  is; proposal and main segments alternate per ray, with the codes held in the ray table and a main
  cursor in the marcher; descriptor version 4 carries PROPOSAL, P and WMIN, and PERF_PROPOSAL and
  PERF_MAIN count the requests of each head.
- An MLP tag manager: 256 credits, per-segment reorder, state-based wake-up with a stated bound.
- An ordered compositor: piecewise exp2, 24-bit transmittance, color, depth, threshold termination.
- Tile writeback of RGBA16F and 16-bit depth as one 64-beat and one 16-beat burst per output tile.

## Results

The table gives the stated targets and the main figures of each later feature, with the section of
Foulard-TBR results in parentheses. Foulard-TBR results gives every other figure measured, with its
conditions.

| figure | target | measured | make target | commit |
|---|---|---|---|---|
| encoder issue fraction after fill, content frame (Performance) | at least 0.90 | 0.925 | `make test` (`top-frame_content`) | cdd1d82 |
| squashed over emitted samples, content frame (Performance) | under 10% | 3.1% | `make test` (`top-frame_content`) | cdd1d82 |
| pixels within 2^-8 of the float64 model, content frame (Performance) | at least 99% | 100.0% | `make test` (`test-model`) | 6a8bb01 |
| empty scene, rays a cycle over the frame (Performance) | 4 | 3.02, missed | `make test` (`top-frame_empty`) | 6a8bb01 |
| ray path, rays a cycle, all-miss frame (Performance) | 4 | 4.0 | `make test` (`top-frame_miss`) | 6a8bb01 |
| MLP issues a cycle at 256-cycle latency, tag manager (MLP issue rate) | 1 | 0.996, missed | `make test` (`unit-tagmgr-2`) | 6a8bb01 |
| proofs of the ray table, tag manager, compositor and binner (Formal proofs) | pass | passed with their cover runs | `make formal-prove` (in `make ci`), `make formal` | 75b556d |
| line and branch coverage, cover points (Coverage) | 90%, all | 99.9%, 99.8%, 75 of 75 on 40 of 41 top-level runs and 17 unit runs | `make coverage` (in `make regress`) | 19ae31a |
| mutant rows killed (Mutants) | at most two waived | 96 of 102, with m12 and m24 waived and four replaced rows surviving | `make mutants` (in `make ci`) | 9107492 |
| CI time on two otherwise idle cores (Run times) | 30 minutes aimed at, at most 45 | 1,541 s (26 minutes), met | `.ci/run` (`make -j2 ci`) | 64049ee |
| CI time on four cores beside the regression (Run times) | none | 989 s (16 minutes), passed | `.ci/run` (`make -j4 ci`) | 9107492 |
| CI time on eight cores, four of them busy (Run times) | none | 942 s (16 minutes), passed | `.ci/run` (`make -j8 ci`) | 1464be6 |
| whole design, worst slack before buffering and layout estimate (With the one-hot write decode) | 0 ps or more, met | -96.5 ps (missed), met by 165 ps | `make synth` | 6cb18ae |
| unit layouts routed, timed at WC and BC, proved equal (Layouts, With the proposal pass, With the port reset, With the one-hot write decode) | all | all met, the eight units that the proposal pass changed at b2f2177, job and tagmgr_64 again with the port reset, compositor, raytable_lane, raytable_8 and tagmgr_64 again with the one-hot write decode | `make layouts`, `make pnr-NAME` | c0a290f, ceb15df, 328f7b3, 354c2d6, 20bcee6, b2f2177, 1f42196, 6cb18ae |
| reset paths of the whole design with both reset nets buffered, WC and BC: worst reset to output, recovery, removal (Reset paths) | 0 ps or more | +44.6, +440.7, +27.1 ps, met in a coarse placement with all ports in one 200 um stretch of an edge | `make reset-timing` | 6cb18ae |
| netlist: 4 top-level tests and the reset check (Gate-level simulation) | pass | passed | `make gate`, `make gate-reset` | c2576a9 |
| netlist with the proposal pass: `proposal_small` and the reset check (With the proposal pass) | pass | passed | `make gate`, `make gate-reset` | b2f2177 |
| netlist with the port reset: `reg_access`, `reset_frame` and the reset check (With the port reset) | pass | passed | `make gate`, `make gate-reset` | c86fcee |
| netlist with the one-hot write decode: `reg_access`, `proposal_small` and the reset check (With the one-hot write decode) | pass | passed | `make gate`, `make gate-reset` | 6cb18ae |
| foveated content frame, rays and frame cycles, full rate in parentheses (Foveated frames) | none | 27,904 and 124,226 (65,536 and 180,607) | `make top-frame_fov_content` (in `make regress`) | 6a8bb01 |
| encoder issue fraction and squashed share, INT8 content frame (Performance) | at least 0.90, under 10% | 0.924, 3.1% | `make top-frame_int8_content` (in `make regress`) | d34e9f1 |
| pixels within 2^-8 of the float64 model, INT8 content frame (INT8 levels) | at least 99% | 100.0% | `make test` (`test-model`) | a0ae49c |
| hinted content frame, frame cycles and hit rays started late, frame 0 in parentheses (Hints from the previous frame) | none | 180,511 and 6,880 (180,751 and 0) | `make top-hint_content` (in `make regress`) | c84ceb5 |
| pixels within 2^-8 of the float64 model, hinted content frame and pose sequences (Hints from the previous frame) | at least 99% | 100.0%, worst 99.98% | `make model-hints` | e2efbce |
| content frame with the proposal pass at P 2 and WMIN 0x0400: proposal and main samples a ray, frame cycles, issue fraction, squashed share, without the pass in parentheses (Proposal pass) | 0.90 aimed at, under 10% | 0.803 and 1.342, 165,876, 0.915, 0.05% (0 and 2.381, 180,559, 0.926, 3.09%) | `make top-proposal_figures` (in `make regress`) | 212bae5 |
| pixels within 2^-8 of the float64 model, content frame with the proposal pass (Proposal pass) | at least 99% | 99.979% to 99.985%, misses printed | `make model-proposal` | 490a6c3 |

## Running the checks

- `make -j$(nproc) ci`: the CI, running `lint`, `test`, `elab` beside `formal-prove`, and
  `mutants`. Each simulation runs on one thread, so one job a core keeps the cores busy.
- `.ci/run`: installs missing system packages, stops if an open tool is missing (the simulator and
  synthesis are found by make), runs `make -j$(nproc) ci`.
- `make lint`: Verilator and slang lint, the register header check and the Verible format check.
- `make test`: unit testbenches, model tests, the top-level tests of `dv/tests/ftb_ci_tests.txt`,
  then the figures against their targets.
- `make elab`: the synthesis read of the whole design, refusing latches, loops, undriven and
  multiply driven nets.
- `make formal`: the proofs and cover runs of `dv/formal`; `make formal-prove` the proofs alone.
- `make mutants`: each test bug of `dv/mutants/mutants.tsv` on a copy of the tree with its test;
  `make mutants-equiv` proves the waived and replaced rows equivalent.
- `make -j8 regress`: every top-level test of `dv/tests/ftb_tests.txt`, the unit and model tests
  with the model's long hint sequences, which the CI skips,
  the Verilator build with one test, the figures of the whole list, `make formal` with the cover
  runs, `make coverage` and
  `make assert-probes`, which applies each one-line fault of `dv/tests/cases/ftb_assert_probes.tsv`
  to a copy of the tree and passes only when the row's test fails with the row's assertion, and
  `make mutants-equiv`, which takes longer than the CI's time allows. Known failures are listed in
  `dv/tests/ftb_known_failures.txt`, each with the pattern of its failure. The regression reports a
  listed test that fails only so and runs on; any other failure of that test stops it.
- `make top-NAME`, `make unit-NAME`: one top-level test of the list, one unit testbench run.
- Outside CI: `make synth` (whole design at the slow corner, or `SYNTH_TOP=<unit>`), then
  `make reset-timing` (the reset paths of that netlist with its reset nets buffered, at WC and BC).
- Outside CI: `make pnr` (every layout of `syn/layouts.txt` and its equivalence), `make pnr-NAME`,
  `make equiv-NAME`, `make -j2 layouts LAYOUT_SET="job axi"` (no run recorded since the flow
  was made serial).
- Outside CI, after `make synth`: `make gate GATE_TEST=NAME` and `make gate-reset`.
- Tool bindings: `tools/`, whose Tools document gives each tool, its version and the step it runs.

## Known issues

- Stereo ray sharing, one of the five later features, is not built: every frame renders one view,
  and no ray or sample is shared between the two views of a stereo pair. It is planned after the
  proposal pass, whose open items are listed below.
- The empty scene renders at 3.02 rays a cycle against four, because the 256-bit write port bounds
  a frame at 3.2 pixels a cycle (Foulard-TBR results, Empty scene). With hints written the bound is
  81 beats a tile, and at write response latencies of 250 to 300 cycles the third burst of each tile
  lowers the empty scene to 2.06 rays a cycle (Foulard-TBR results, Hints from the previous frame).
- `top-hint_empty` fails: on its 2x2-tile empty frame at a long read latency the frame ends only once
  the hint reader has handed over its last work tiles, which lowers the frame from 2.10 to 1.75 rays
  a cycle. At 16x16 tiles (`top-hint_empty_full`) the same tail costs 1% (Foulard-TBR results, Hints
  from the previous frame).
- On the content frame and the pose sequences the hints skip no sample, only empty grid points (5.5%
  of those walked on the content frame). Only the soft medium under an ALPHA_FLOOR above its density
  shows the saving (Foulard-TBR results, Hints from the previous frame).
- The hint reader takes 111 cycles a rate-4 work tile at a 256-cycle read latency, where four rays a
  cycle need 64, because a rate-4 work tile reads about 5.5 bursts within the 16 outstanding reads
  (`make unit-hint`; Foulard-TBR results, Hints from the previous frame).
- The pole sequence agrees with the float64 model on 98.93% of its pixels at rate 1, hinted or not
  (`make model-hints`). Every miss is a pole ray that loses grid point 0 at the box's near face,
  which is also the pole's front face, because the reciprocal direction falls short of the exact one
  (`make model-misses`; Foulard-TBR results, Hints from the previous frame). The float64 model's hint
  rule was written from the same specification as the bit-accurate one, so it is not an independent
  reading of it.
- At a fixed 256-cycle MLP latency the tag manager issues 256 in 257 cycles, not one a cycle,
  because a credit returns the cycle after its response (Foulard-TBR results, MLP issue rate).
- Before buffering the whole design reads -96.5 ps, in the ray generator's camera stage, whose
  register synthesis shares between lanes, with the marcher at -77.9 ps and the compositor's
  color and depth context select at -47.5 ps. The layout estimate meets the clock by 165 ps
  (`make synth`; Foulard-TBR results, With the one-hot write decode).
- The reset paths meet the clock only in the coarse placement of `make reset-timing`, with
  estimated wires and every port in one 200 um stretch of an edge. The whole design has not been
  laid out, and the paths from the port registers, placed at the pins, back into their units were
  not timed (Foulard-TBR results, Reset paths).
- An asynchronous assertion of `rst_ni` close to the clock edge at which an APB transfer completes
  can let the requester take the completion while the reset clears the register it wrote. Only
  the MLP case requires a synchronous assertion in the specification.
- The proofs hold at small sizes only, and the ray table proof covers slot ownership and counts, not
  accumulator data (Foulard-TBR results, Formal proofs).
- Two mutant rows are waived (m12, m24). Seven equivalent rows are kept as replaced by later rows
  of their files and accepted by their proofs without a waiver. Counted as waivers, the four of
  them that survive would make six against the two allowed (Foulard-TBR results, Mutants).
- m12 and m24 are proved by eqy only with a read port compared under its valid, and m24 only with the
  AXI read buffers at 2 beats. The last full `make mutants-equiv` (894ac1c) failed m24, which passed
  alone after its proof was changed. mcy was not tried (Foulard-TBR results, Mutants).
- No INT8 frame has run on a synthesized netlist. The netlist with INT8 levels passed `make gate`
  (`reg_access`) and `make gate-reset` only (Foulard-TBR results, Gate-level simulation).
- Coverage of every top-level test of the list is missed after two attempts: the coverage set now
  holds the whole list, with `hint_fov_switch` and `hint_reg_race` split into pieces that pass in
  the simulator, but under coverage the list takes several hours and its figures were not taken.
  The best figures are those of 40 of the 41 runs of the former set at 19ae31a, before the proposal
  pass, whose lines are therefore not in them (Foulard-TBR results, Coverage).
- Coverage is measured by `make regress`, not by the CI, whose time it does not fit (Foulard-TBR
  results, Coverage).
- The content frame with the proposal pass at P 3 and WMIN 0x1000 issues on 0.896 of its cycles
  against the 0.90 aimed at, because the marcher tests one grid point a step and its lanes then
  bound the frame. Testing several grid points of an interval in one step is not built (Foulard-TBR
  results, Proposal pass).
- The ray table's proof runs with the proposal pass off, so the pass order is checked by assertions
  and tests only. No mutant rows have been drawn from the files that the proposal pass changed, and
  no frame with the pass and INT8 levels has run on a synthesized netlist (Foulard-TBR results,
  Limits of the proposal tests, With the proposal pass).
- Coverage and the equivalence proofs of the waived and replaced mutant rows (`make coverage`,
  `make mutants-equiv`) have not been run since the proposal pass. The rest of the regression passed
  at 75b556d, `make assert-probes` but for p18 (Foulard-TBR results, Run times).
- Weaknesses of the proposal pass found by reading the RTL and not yet mended: a main segment that
  fills up at S = 8 walks to its interval's next position one point at a time, every proposal
  segment end reserves a finalize place, the marcher lane's clamp of codes above P + 1 cannot be
  reached, the pass bit is stored in the record RAM and the codes both there and in the codes RAM,
  and the top-level check of PERF_MAIN against the model is one-sided when samples are squashed.
- `make assert-probes` fails on one row: p18 (a reset synchronizer that never clears) fails
  `top-reset_frame` on 20 other assertions before its own fires. The other 99 rows fired at
  75b556d (Foulard-TBR results, Assertion probes).

The limits of each test group are listed in Foulard-TBR results under Limits of the foveation tests,
Limits of the INT8 tests, Limits of the hint tests, Limits of the proposal tests and Limits of the
top-level tests.

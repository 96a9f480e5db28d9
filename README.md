# Foulard-TBR

Foulard-TBR is a ray-binning and ordered compositing engine for hash-grid
neural radiance rendering. It generates rays tile by tile, keeps up to 1,024
of them in flight, marches each in segments of up to eight samples, encodes
every sample through 16 hash-grid levels held in 1 MiB of on-chip feature
tables, sends the features to an external MLP over a tagged stream and
composites the returned density and color front to back in per-ray order.
Empty space is skipped with a two-level occupancy grid, samples are binned by
brick before encoding, and a ray stops once its transmittance falls below a
threshold. Memory is reached through one 256-bit AXI4 manager and software
through APB4, with frames started from registers or from a descriptor queue.

```
   APB ──► job ──cfg──► raygen ──4 rays──► raytable ──pixels──► writeback ──► axi ──► AXI4
            │ scene load                     │   ▲  ▲ acc                          ▲
            ▼                      requests  ▼   │  │                              │
        axi (reads)                      marcher │ compositor ◄── tagmgr ◄──► MLP  │
            │ occupancy, features            │   │ seg ends       ▲                 │
            ▼                                ▼   │                │ encoded         │
      marcher grids,                      binner ──► encoder ─────┘                 │
      feature store ◄──────── corner reads ─────────┘             scene image ──────┘
```

The specification is `doc/interface.rst` (ports, registers, memory layouts
and every arithmetic step to the bit). `doc/architecture.rst` describes the
units as built and `doc/design_review.rst` the review findings with the tests
that cover them. Software uses `sw/ftb_regs.h`, generated from the package by
`sw/gen_regs.py`.

## Features

- APB4 registers with shadow copies latched at frame start, interrupt status,
  enable and level interrupt, performance counters, with the encoder's idle
  cycles split by cause and each marcher lane's cycles by state.
- A queue of frame descriptors in a memory ring, fetched over AXI one frame
  ahead, with scene loads between frames, completion and queue-empty
  interrupts, checks for malformed descriptors and a halt and restart rule.
- Scene loading by AXI bursts into every marcher occupancy copy and the
  feature store, held until the engine is idle, with the box of occupied
  coarse cells recorded during the load.
- Ray generation at four rays a cycle from a pinhole camera and a fixed-point
  3x4 pose, with reciprocal square root and reciprocal by seed table and
  Newton steps, and a slab test against the occupied box. Rays that miss it
  take the constant-pixel path.
- A 1,024-slot ray table in four lanes with eight tile contexts, a queue of
  admitted rays per lane so that a hit ray is taken whenever its lane has a
  free slot, a segment length table indexed by transmittance band and
  segments since first contact, accumulator forwarding, finalize at
  termination and the slot free rule.
- Occupancy marching in four lanes, each of two walkers of sixteen threads
  with their own occupancy copies, over the 16^3 coarse and 64^3 fine grids, skipping empty coarse cells and empty blocks of 4^3
  coarse cells in one step, with first-contact segment closing and a
  look-ahead that ends a ray without an empty segment.
- A spatial binner of 64 bins of 32 samples keyed by brick, with a free list,
  a brick table, age close in opening order and a drain in close order.
- A 16-level hash-grid encoder with dense and hashed indexing, FP16 trilinear
  interpolation and the squash of samples of terminated rays at its input.
- An MLP tag manager with 256-credit issue counted at the port, return buffer
  with per-segment reorder, squash accounting, state-based wake-up drained by
  a two-level round robin with a stated bound, and a quiet window after reset.
- An ordered compositor with a piecewise exp2, 24-bit transmittance, color
  and depth, termination at the programmable threshold, and a pick-up that
  ends on the sample whose next entry has not returned.
- Tile writeback of RGBA16F and 16-bit depth as one 64-beat and one 16-beat
  burst per tile.

## Running the checks

```
make -j8 ci
```

runs six targets in turn. `lint` runs Verilator `-Wall` with the waivers in
`rtl/lint.vlt` and slang, both on the behavioral and the macro-mapped build,
the proof-size blocks and the register header. `test` runs the unit
testbenches, the model's own tests and the float64 comparison, every
top-level test of `dv/tests/ftb_tests.txt`, the Verilator build of the same
testbench with one test, and prints the figures below. `elab` is the
synthesis read of the whole design, which refuses latches, loops and
undriven or multiply driven nets. `coverage` runs 18 top-level tests on the
Verilator build and measures line, branch and cover-point coverage
(`dv/tb/README.rst`). `formal` runs the bounded checks and cover runs of
`dv/formal` (`doc/architecture.rst`, Formal proofs). `mutants` applies each
deliberate test bug of `dv/mutants/mutants.tsv` to a copy of the tree and
runs its test. `.ci/run` installs what is missing and runs the same command
from a clean clone.

Outside CI, `make synth` synthesizes the whole design (or one unit with
`SYNTH_TOP`) at the slow corner, `make pnr` lays out the units of
`syn/layouts.txt` and checks each routed netlist for equivalence, `make
gate` and `make gate-reset` run the synthesized netlist in the simulator,
`make formal-prove` runs the unbounded proofs and `make mutants-equiv` the
equivalence runs of the waived mutants. Which tool runs each step is listed
in `tools/README.rst`.

## Measured results

The figures of the first table are printed by `make test` (the test named in
the last column). The content frames are 256x256 pixels with the MLP model
at one result a cycle and random latency, and the segment policy at its
reset values (SEG_TABLE0 0x13578882, SEG_TABLE1 0x86428318, CONTACT 7).

| figure | target | measured | test |
|---|---|---|---|
| encoder issue fraction after fill, content frame | at least 0.90 | 0.917 | `top-frame_content` |
| encoder issue fraction after fill, second content seed | none | 0.833 | `top-frame_content_b` |
| encoder issue fraction after fill, sparse frame | none | 0.413 | `top-frame_sparse` |
| squashed over emitted samples, content frame | under 10% | 3.1% | `top-frame_content` |
| squashed over emitted samples, second content seed | under 10% | 1.2% | `top-frame_content_b` |
| pixels whose color is within 2^-8 of the float64 model, content frame | at least 99% | 100.0% | `test-model` |
| the same, second content seed | at least 99% | 99.998% (1 pixel missed) | `test-model` |
| empty scene, rays a cycle over the frame | 4 | 3.14 (missed, see known issues) | `top-frame_empty` |
| ray path, rays taken a cycle by the ray table, all-miss frame | 4 | 4.0 | `top-frame_miss` |
| MLP issues a cycle at a fixed 256-cycle latency, tag manager alone | 1 | 1.0 | `unit-tagmgr-2` |
| ray table slots in use, content frame, peak and mean | none | 1,023 and 914 | `top-frame_content` |
| samples per segment, content frame | none | 2.66 | `top-frame_content` |
| MLP issues a cycle at a fixed 256-cycle latency, whole block | none | 0.85, bounded by the sample supply (encoder 0.57) | `top-mlp_fixed256` |

The encoder's cycles of the content frame's encoder window (169,874 cycles)
split by cause as the counters give them: 155,773 live issues, 1,563 takes
of samples of terminated rays, 0 held from downstream, 617 with a closed bin
waiting, 8,061 with samples in open bins only and 3,860 with the binner
empty. The parts of a segment's round trip on the same frame, from the
testbench's probe, are in cycles (mean): continuation request queue 193,
first-segment request queue 3,258, walk 385, bin dwell 130, encoder and
issue 19, MLP 160, reorder wait 76, compositor 25, hand-back to next request
5.

Coverage (`make coverage`, 18 tests): lines 98.2% (3,207 of 3,266),
branches 95.7% (1,199 of 1,253), 56 of the 59 test plan cover points hit and the other three listed in
`dv/coverage/known_misses.txt`. Files below 90% are the FP16 add, multiply
and fixed-to-FP16 converter (no test puts an infinite or NaN feature into a
scene or overflows a sum), the reciprocal square root seed table (the test
cameras address few of its entries) and the exp2 unit, whose three missed
lines were not examined.

Formal (`make formal`): bounded checks of the tag manager (20 cycles), the
compositor (28) and the binner (16) at the small sizes pass, with their cover
runs. The unbounded proofs (`make formal-prove`) did not conclude.

Mutants (`make mutants`, the deliberate test bugs of `dv/mutants/mutants.tsv`):
28 of the 30 rows killed, m12 and m24 surviving and waived (see known
issues), in 3 minutes.

### Synthesis

Each unit synthesized alone at the slow corner (`make synth
SYNTH_TOP=<unit>`), with the 2,083 ps clock and synthesis aiming at 93% of
it. The worst slack is that of the report before buffering, the estimate
that of synthesis for the layout. Figures of runs on one tree differ by up
to about 100 ps from run to run.

| unit | worst slack (ps) | layout estimate (ps) | cells | flops | area (um^2) |
|---|---|---|---|---|---|
| ray generator | -89.5 (reciprocal to slab product) | met, +185 | 160,884 | 28,049 | 28,019 |
| ray table | +19.8 | met, +16 | 195,014 | 50,663 | 51,181 |
| marcher | +0.3 | met, +190 | 542,832 | 135,737 | 182,823 |
| binner | +81.1 | met, +167 | 21,768 | 5,729 | 16,651 |
| encoder | -106.0 (FP16 add of the level sum tree) | met, +160 | 468,356 | 61,824 | 62,658 |
| level engine (one of 16) | +41.8 | met, +150 | 26,210 | 3,012 | 3,427 |
| feature store | +101.0 | met, +591 | 14,568 | 4,352 | 431,385 (128 macros) |
| tag manager | +68.4 | met, +126 | 330,980 | 40,937 | 82,093 |
| compositor | +41.0 | met, +148 | 22,551 | 4,440 | 3,491 |
| writeback | +39.0 | met, +183 | 22,830 | 6,282 | 12,212 |
| AXI memory unit | +232.3 | met, +235 | 8,906 | 2,666 | 5,472 |
| job unit | +127.0 | met, +3 | 19,527 | 5,120 | 3,181 |

The whole design (`make synth`, 17 minutes on two threads) has 1,731,163
cells, 339,246 flops, 872,100 um^2 and 533 macros (128 feature banks, 32
occupancy memories and 373 register files). The layout estimate meets the
clock with 9 ps to spare, on the tag manager's path from the response tag
to `mlp_req_valid_o`. The report before buffering reads -487.9 ps, on the
scene loader's write data register, which drives the write data of all 128
feature banks, and per unit -78.7 ps in the ray table (the compositor's
hand-back into the forwarding register), -20.2 ps in the marcher, -15.1 ps
in the ray generator and -2.3 ps in the compositor.

### Layout

Each unit is laid out alone with the stock OpenROAD flow on ASAP7, from one
`syn/config.mk` and one `syn/layout.sdc`, at the 2,083 ps clock, with arrays
over 4,096 bits as the platform's fakeram macros and timing signed off at the
slow (WC) and fast (BC) corners after extraction. Port delays come from a
virtual clock with 250 ps source latency, 625 ps maximum and 20 ps minimum.
`make pnr-NAME` lays out one line of `syn/layouts.txt` and fails when a net
is unrouted, the router leaves a DRC violation or a slack is negative at
either corner, and `make eqcheck-NAME` proves the routed netlist equal to
its RTL. The encoder is 16 level engines with a small input and output
stage, and the ray generator four lanes with the row and camera set-up, so
one level engine and one lane stand for them. The tag manager, ray table and
marcher are listed at 64 slots, 128 slots and 4 threads a walker, since
their per-slot and per-thread state scales with those sizes.

| layout | cells | area (um^2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | equivalence |
|---|---|---|---|---|---|---|
| job | 30,278 | 4,006 | 50.4% | +283.5 / +878.9 | +59.9 / +10.4 | proved |
| compositor | 24,940 | 3,689 | 43.4% | +140.8 / +885.3 | +61.5 / +17.2 | proved |
| level_engine | 27,882 | 3,601 | 42.6% | +199.4 / +819.1 | +62.0 / +16.5 | proved |
| raygen_lane | 38,717 | 5,674 | 43.5% | +162.0 / +753.1 | +56.5 / +9.1 | proved |
| writeback | not routed: 2,433 router DRC violations left at the memory pins after the third pass, best of four tries | | | | | |
| axi | not routed: 8,259 router DRC violations after the third pass | | | | | |

Every net of the four passing layouts is routed with no router DRC
violation (`make pnr-NAME eqcheck-NAME`). The binner, feature store, tag
manager, ray table and marcher were not laid out (see known issues). The
synthesized netlist of the whole design passes `reg_access` in the simulator
from unknown state (`make gate`), and leaves reset with every control output
known (`make gate-reset`).

## Known issues

- Layouts of units with memory macros fail: the router leaves thousands of
  DRC violations at the macros' M4 and M5 pin edges. Writeback (four tries,
  best 2,433 after the third pass) and AXI (8,259) were stopped during
  routing, and the binner, feature store, tag manager, ray table and marcher,
  which all hold macros, were not laid out. The encoder's input and output
  stage and the ray generator's row and camera logic were not laid out alone.
- Timing at 480 MHz is not met in every report. The ray generator
  synthesized alone reads -89.5 ps before buffering (reciprocal to slab
  product) and the encoder -106 ps (first stage of an FP16 add in the level
  sum tree), though both meet the layout estimate. In the whole design (`make synth`) the layout estimate
  meets the clock by only 9 ps, and the report before buffering is negative
  in the job unit (-487.9 ps, the scene loader's write data register, which
  fans out to the write data of all 128 feature banks), the ray table
  (-78.7 ps, the compositor's hand-back into the forwarding register), the
  marcher (-20.2 ps), the ray generator (-15.1 ps) and the compositor
  (-2.3 ps).
- The empty scene renders at 3.14 rays a cycle over the frame against the
  target of four. Every pixel writes 80 bits, so the 256-bit write port
  bounds a frame at 3.2 pixels a cycle. The ray table takes 4.0 rays a
  cycle on the all-miss frame.
- The formal checks are bounded (tag manager 20 cycles, compositor 28,
  binner 16 from reset), and each depth is only shown to contain the
  harness's deepest cover case. The unbounded proofs did not conclude within
  300 s. The ray table has no formal harness, so its share of "no slot is
  reallocated while a tag is outstanding" is checked only in simulation
  (`admit_slot_clear`, bound into every top-level test). The harnesses reset
  in the first cycle only.
- Mutants m12 and m24 survive and stay waived as equivalent by reading the
  code only. Their equivalence runs (`make mutants-equiv`) did not prove
  either, and are outside CI.
- Three test plan cover points are reached by no coverage run:
  `event_pickup_same_cycle_write` and `event_pickup_after_write` (a handed-back
  slot passes several register stages before its next pick-up, so they
  cannot occur at the top level) and `event_enable_clear_at_start`, whose
  test `queue_stop_race` passes in the simulator but stops under the
  Verilator build on the register file's `apb_stable_access` assertion
  before its first step, with the cause not found.
- Coverage runs start from a zero state, not a random one, and unit tests
  are not run under coverage.
- The constant-sigma ball of the termination cases differs from the float64
  model by more than 2^-8 on 5 of 1,024 pixels (99.51%). Each gains or
  loses grid point 0 on the entry face through fixed-point rounding
  (`doc/interface.rst`, Marching), and that sample carries half the pixel's
  weight.
- The encoder issues on 0.833 of cycles after fill on the second content
  seed and 0.413 on the sparse frame (neither is a target). Most of the
  loss on the content frames is cycles with samples held in open bins only.
- PERF_SEGMENTS and PERF_EMITTED = PERF_COMPOSITED + PERF_SQUASHED are
  exact only for a frame started with the engine idle, and are checked only
  on such frames.
- `reset_dead` takes a request as one of a terminated ray from the MLP
  model's own record, not from inside the block.
- Reads of different AXI IDs overlap only while a descriptor fetch runs
  beside a scene load, which only `queue_drop_bad` provokes. `frame_miss`,
  `frame_empty` and `mlp_fixed256` run against a memory without gaps or
  back-pressure, because they measure rates.
- `lane_walk` cannot see lane 0's request queue fill at the ports. It shows
  102 lane-0 hit rays against the lane's threads while slots are free, and
  every ray taken long before lane 0 has walked them.
- The segment policy's reset values were not revisited after the marcher
  and compositor changes.
- The marcher keeps its thread state in flops (135,737 flops), because each
  array is below the RAM wrappers' macro threshold and two pipeline stages
  read different threads in the same cycle. The ray generator holds about
  28,000 flops, of which about 5,000 are the partial-product stages added for
  timing.
- The binner's ready depends on the brick of the sample at its input through
  the brick table, as the insert rule requires, and its opening-order array
  holds 128 entries of which at most 80 are used.
- The AXI read-address readies depend combinationally on the clients' own
  valid and length through the round-robin choice. They meet the clock with
  the port delays of the constraints. The AXI slice data registers are not
  reset (their valids are).
- The tag manager's request valid is a register ANDed with the credit check.
  The wake-up bound is tested by the drain's own testbench, and the tag
  manager testbench's compositor model holds one slot at a time.
- The synthesis read warns that a read of the encoder's 22-entry output
  buffer could pass the end of the array. Its pointers wrap at 21 and never
  do.
- The encoder cause counters count a bin as closed only from the cycle
  after it fills or ages, so that cycle counts as OPEN.
- The gate-level top-level test is `reg_access` only, because `frame_small`
  on the netlist gave no result within 20 minutes.
- `.ci/run` was not timed in one piece after the last change. Its targets
  were last run from clean clones with an empty HOME on this machine (eight
  cores) side by side with one another and a synthesis run, so each took
  longer than alone: lint and test 22 minutes, coverage 26 (15 of them the
  Verilator build), formal 7, mutants 3 and elab under 2. The 30 minutes
  aimed at are likely exceeded when they run one after another.

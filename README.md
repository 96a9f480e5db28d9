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

runs `lint` (Verilator `-Wall` with the waivers in `rtl/lint.vlt`, slang, both
on the behavioral and the macro-mapped build, the proof-size blocks and the
register header), `test` (the unit testbenches, the model's own tests and the
float64 comparison, every top-level test of `dv/tests/ftb_tests.txt`, a
Verilator build of the same testbench with one test, and the figures below),
`elab` (the synthesis read of the whole design, which refuses latches, loops
and undriven or multiply driven nets) and `mutants` (the deliberate test bugs
of `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run
against its test). `.ci/run` installs what is missing and runs the same
command from a clean clone. `make synth` synthesizes the whole design at the
slow corner outside CI. Which tool runs each step is listed in
`tools/README.rst`.

## Measured results

Every figure except the synthesis lines is printed by `make test` (the test
named in the last column). The content frame is 256x256 pixels with the MLP
model at one result a cycle and random latency, and the segment policy at its
reset values (SEG_TABLE0 0x13578882, SEG_TABLE1 0x86428318, CONTACT 7).

| figure | target | measured | test |
|---|---|---|---|
| encoder issue fraction after fill, content frame | at least 0.90 | 0.793 (missed) | `top-frame_content` |
| squashed over emitted samples, content frame | under 10% | 3.1% | `top-frame_content` |
| pixels whose color is within 2^-8 of the float64 model, content frame | at least 99% | 100.0% | `test-model` |
| empty scene, rays a cycle over the frame | 4 | 3.14 (missed, see known issues) | `top-frame_empty` |
| empty scene, rays taken a cycle by the ray table while rays arrive | none | 3.23 | `top-frame_empty` |
| ray path, rays taken a cycle by the ray table, all-miss frame | 4 | 4.0 | `top-frame_miss` |
| MLP issues a cycle at a fixed 256-cycle latency, tag manager alone | 1 | 1.0 | `unit-tagmgr-2` |
| MLP issues a cycle at a fixed 256-cycle latency, whole block | none | 0.75, bounded by the sample supply (encoder 0.53) | `top-mlp_fixed256` |
| ray table slots in use, content frame, peak and mean | none | 1,023 and 592 | `top-frame_content` |
| samples per segment, content frame | none | 2.66 | `top-frame_content` |
| bins closed full and by age, content frame | none | 4,604 and 793 (14.7% by age), 29.2 samples a bin at close, largest aged bin 31 | `top-frame_content` |
| cycles from one queued frame's last write response to the next frame's start | none | 8 | `top-queue_frames` |
| clock of 2,083 ps at the slow corner, layout estimate of synthesis | met | missed by 53 ps (encoder level engine, weight product) | `make synth` |
| worst setup slack reported after synthesis, before buffering | 0 | -346 ps (encoder level engine, weight product) | `make synth` |
| cells, flops, area, macros | none | 1,400,719 cells, 231,490 flops, 761,434 um^2, 477 macros | `make synth` |

## Known issues

- The encoder issues on 79% of cycles after fill on the content frame,
  against the target of 90%. Two rounds of changes raised it from 0.47 (the
  segment policy's reset values, then the marcher's look-ahead and the skip
  of empty 4^3 blocks), and the figure is left as a miss. Two limits remain:
  every segment's round trip includes its bin's dwell (up to the 512-cycle
  age limit) and the MLP latency before the ray's next segment is requested,
  and each marcher lane examines one grid point a cycle, which keeps the
  lanes 65% to 81% busy on this frame. A lane that examines two points a
  cycle, or closing the oldest bin when the drain would otherwise idle (a
  change to the flush rule), are the next steps.
- The empty scene renders at 3.14 rays a cycle over the frame against the
  target of four. Every pixel writes 80 bits, so the 256-bit write port
  bounds a frame at 3.2 pixels a cycle. The ray table takes 4.0 rays a cycle
  on the all-miss frame.
- Timing at 480 MHz is not met. The layout estimate of `make synth` misses
  the 2,083 ps clock by 53 ps in the encoder's level engines (the product of
  a corner weight), after two rounds of changes there. The slacks reported
  after synthesis, before buffering, are negative in the encoder (-346 ps),
  the marcher (-276 ps, the position multiply), the ray generator (-240 ps,
  the reciprocal Newton step), the compositor (-165 ps, the color
  products), the ray table (-111 ps) and the tag manager (-108 ps). The
  binner's drain, at -902 ps in the first run, now meets (+16 ps).
- Not run: formal proofs, line and branch coverage, place and route, and
  equivalence checks.
- Mutants m12 and m24 survive and are waived as equivalent by reading the
  code only, not by an equivalence proof. Rows m05, m06, m10, m20 and m23
  left the table because their lines are gone, and m31 to m35 were drawn to
  replace them and to give the binner its share.
- PERF_SEGMENTS is only bounded by the top-level tests, not checked exactly,
  because where a segment closes depends on timing once rays terminate. The
  identity PERF_EMITTED = PERF_COMPOSITED + PERF_SQUASHED holds only for a
  frame started with the engine idle.
- The top-level test of a reset with requests of terminated rays outstanding
  at the MLP infers that they are outstanding from the response timing, not
  from inside the block.
- The termination cases use a constant-sigma ball, on which 5 of 1,024
  pixels differ from the float64 model by more than 2^-8 at the edge of the
  ball. The 99% target is measured on the content frame only, with one seed.
- The binner's ready depends on the brick of the sample at its input through
  the brick table, as the insert rule requires, and its opening-order array
  holds 128 entries of which at most 80 are used.
- The marcher keeps all thread state in flops (about 63,000 in the marcher).
  The ray generator's output comes straight from its buffer macro, so the
  macro's clock-to-output time sits on the ray path into the ray table.
- `rtl/ftb_job.sv` has about 680 lines, past the split point the house style
  sets.
- The tag manager's request valid is a register ANDed with the credit check,
  and its dead flag is cleared when the slot's last segment is accounted.
  The wake-up bound is tested by the drain's own testbench; the tag manager
  testbench's low-slot stream check also passes with a lowest-first drain,
  and its compositor model holds one slot at a time.
- The descriptor queue tests use a ring of eight entries only, an AXI model
  that answers reads in order, and do not cover a malformed descriptor that
  is dropped without being checked.
- A mutation of the ray generator's t_near rounding constant by one changes
  about one ray in 65,536 and was not caught by the random ray tests.
- The writeback unit test runs one configuration without reset or write
  errors; those are covered by the top-level tests only.
- The ray table test does not confirm that a finalize read was ever held
  off by a compositor read on the same bank.
- The AXI read-address readies depend combinationally on the clients' own
  valid and length through the round-robin choice, and the AXI slice data
  registers are not reset (their valids are).
- `.ci/run` took 9 minutes 40 seconds from a clean clone with an empty HOME
  on this machine (eight cores), close to the ten minutes aimed at. The
  Verilator build of the testbench is made without optimization to keep it
  short.

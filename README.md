# Foulard-TBR

Foulard-TBR is a ray-binning and ordered compositing engine for hash-grid
neural radiance rendering. It generates rays tile by tile, keeps up to 1,024
of them in flight, marches each in segments of up to eight samples, encodes
every sample through 16 hash-grid levels held in 1 MiB of on-chip feature
tables, sends the features to an external MLP over a tagged stream and
composites the returned density and color front to back in per-ray order.
Memory is reached through one 256-bit AXI4 manager and software through APB4.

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

## Features in this build

- APB4 registers with shadow copies latched at frame start, interrupt status,
  enable and level interrupt, performance counters.
- Scene loading by AXI bursts into every marcher occupancy copy and the
  feature store, refused during a frame and held until the engine is idle.
- Ray generation at four rays a cycle from a pinhole camera and a fixed-point
  3x4 pose, with reciprocal square root and reciprocal by seed table and
  Newton steps, and a slab test against the unit box.
- A 1,024-slot ray table in four lanes with eight tile contexts, segment
  requests, accumulator forwarding, finalize and the slot free rule.
- Uniform marching in four multithreaded lanes, one sample a cycle.
- A 16-level hash-grid encoder with dense and hashed indexing, FP16 trilinear
  interpolation and the dead-slot squash path.
- An MLP tag manager with 256-credit issue counted at the port, return buffer
  with per-segment reorder, state-based wake-up and a quiet window after reset.
- An ordered compositor with a piecewise exp2 and 24-bit transmittance, color
  and depth.
- Tile writeback of RGBA16F and 16-bit depth as one 64-beat and one 16-beat
  burst per tile.

Not built yet: occupancy skipping and the occupied bounding box, early
termination and its squash, the segment policy with first contact, the real
spatial binner and the descriptor queue.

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
and undriven or multiply driven nets) and `mutants` (the 30 deliberate test
bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run
against its test). `.ci/run` installs what is missing and runs the same
command from a clean clone. Which tool runs each step is listed in
`tools/README.rst`.

## Measured results

Every figure is printed by `make test` (the test named in the last column).

| figure | target | measured | test |
|---|---|---|---|
| encoder issue fraction after fill, content frame (256x256 pixels, MLP one result a cycle, random latency) | at least 0.90 | 0.903 | `top-frame_content` |
| pixels whose color is within 2^-8 of the float64 model, content frame | at least 99% | 100.0% (largest error 6.2e-4) | `test-model` |
| empty scene, rays a cycle over the frame | 4 | 0.043 (missed) | `top-frame_empty` |
| ray path, rays taken a cycle by the ray table, all-miss frame | 4 | 4.0 | `top-frame_miss` |
| all-miss frame of 2x2 tiles, rays a cycle over the frame | none | 2.30 | `top-frame_miss` |
| MLP issues a cycle at a fixed 256-cycle latency, tag manager alone | 1 | 1.0 | `unit-tagmgr-1` |
| MLP issues a cycle at a fixed 256-cycle latency, whole block | none | 0.92, bounded by the sample supply (encoder 0.91) | `top-mlp_fixed256` |
| squashed samples over issued | under 10% | not measured, no early termination in this build | |

## Known issues

- The empty scene renders at 0.043 rays a cycle against the target of four,
  because occupancy skipping is not built and every ray is sampled from its
  near to its far intersection.
- The frame-level rate of an empty or all-miss frame is bounded by the 256-bit
  write port at 3.2 pixels a cycle (80 bits a pixel). The all-miss figure
  above is taken on 2x2 tiles and includes pipeline fill and drain.
- Not built: occupancy skipping and the occupied bounding box, early
  termination with its squash (the compositor's termination path exists
  behind a parameter and has not been simulated), the segment policy with
  first contact, the real spatial binner and the descriptor queue. The
  squash target cannot be measured until termination exists.
- Not run: formal proofs, line and branch coverage, synthesis with timing,
  place and route, and equivalence checks. The constraints in
  `syn/ftb_top.sdc` have not been used by a timing run.
- Mutant m12 survives and is waived as equivalent by reading the code only,
  not by an equivalence proof.
- A mutation of the ray generator's t_near rounding constant by one changes
  about one ray in 65,536 and was not caught by the random ray tests.
- The marcher tests do not tell round-robin thread selection from fixed
  priority.
- The tag manager drains its pending wake-up and accounting vectors lowest
  slot first, so a high slot can wait under a sustained stream of
  completions. No bound on that wait has been shown.
- The tag manager testbench's compositor model holds one slot at a time.
- The writeback unit test runs one configuration without reset or write
  errors; those are covered by the top-level tests only.
- The ray table test does not confirm that a finalize read was ever held
  off by a compositor read on the same bank.
- The AXI read-address readies depend combinationally on the clients' own
  valid and length through the round-robin choice, and the AXI slice data
  registers are not reset (their valids are).
- The 256x256 content frame takes about 7.5 minutes of simulation and the
  Verilator build about 9, so `.ci/run` took 19 minutes from a clean clone on
  this machine against the ten minutes aimed at.
- The tag manager's wake-up and accounting drains use 1,024-wide priority
  encoders, and the ray generator holds about 31,000 registers. Neither has
  been through a timing run at 480 MHz.
- The rule that an interrupt event wins over a clearing write in the same
  cycle, and DECERR and EXOKAY responses, are not tested at the top level.

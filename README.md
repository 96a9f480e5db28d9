# Foulard-TBR

Foulard-TBR is a ray-binning and ordered compositing engine for hash-grid
neural radiance rendering. It generates rays tile by tile, keeps up to 1,024
of them in flight, marches each in segments of up to eight samples, encodes
every sample through 16 hash-grid levels held in 1 MiB of on-chip feature
tables, sends the features to an external MLP over a tagged stream and
composites the returned density and color front to back in per-ray order.
Empty space is skipped with a two-level occupancy grid, samples are binned by
brick before encoding, and a ray stops once its transmittance falls below a
threshold. Away from a gaze point the image can be traced at one ray per
2x2 or 4x4 pixel block (foveated ray generation). Memory is reached through
one 256-bit AXI4 manager and software through APB4, with frames started from
registers or from a descriptor queue.

The ID register reads 0x46544202. The targets the block misses and the
layouts that fail are listed under Known issues.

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
- Foveated ray generation: the image is walked in regions of 4x4 tiles, each
  rated 1, 2 or 4 from the squared distance between the gaze point and the
  region's nearest point against R1 and R2. A work tile is always 256 rays,
  one through the center of each r x r block, and rays of blocks outside the
  image are neither traced, written nor counted. The gaze and radii are
  frame registers with shadow copies and descriptor words, with a
  descriptor flag that takes them from the live registers in the frame's
  accept cycle and a ring format bit without which release-1.0 rings are
  read as before.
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
  a brick table, age close in opening order, an early close of the oldest
  open bin whenever the encoder would otherwise idle, and a drain in close
  order.
- A 16-level hash-grid encoder with dense and hashed indexing, FP16 trilinear
  interpolation and the squash of samples of terminated rays at its input.
- An MLP tag manager with 256-credit issue counted from the request
  handshake to the checked response, return buffer
  with per-segment reorder, squash accounting, state-based wake-up drained by
  a two-level round robin with a stated bound, and a quiet window after reset.
- An ordered compositor with a piecewise exp2, 24-bit transmittance, color
  and depth, termination at the programmable threshold, and a pick-up that
  ends on the sample whose next entry has not returned.
- Tile writeback of RGBA16F and 16-bit depth as one 64-beat and one 16-beat
  burst per output tile, a work tile at rate r written as its r x r output
  tiles inside the image with every pixel taken from its block, and depth
  staged from the color reads at every rate.

## Running the checks

```
make -j8 ci
```

runs the CI targets in turn. `lint` runs Verilator `-Wall` with the waivers
in `rtl/lint.vlt` and slang, both on the behavioral and the macro-mapped
build, the proof-size blocks, the register header and the Verible format
check. `test` runs the unit testbenches, the model's own tests and the
float64 comparison, the top-level tests of the CI set
(`dv/tests/ftb_ci_tests.txt`, which takes every feature and corner case of
the requirements at least once), and prints the figures below. `elab` is the
synthesis read of the whole design, which refuses latches, loops and
undriven or multiply driven nets. `formal` runs the proofs and cover runs of
`dv/formal` (architecture, Formal proofs). `mutants` applies each deliberate
test bug of `dv/mutants/mutants.tsv` to a copy of the tree and runs its
test, and `mutants-equiv` proves the two waived rows equivalent. `.ci/run`
installs what is missing, runs the same command and prints its time. From a
clean clone with an empty HOME, on two cores (`taskset -c 0,1`), it passed
in 2,685 s (45 minutes) at commit 6a8bb01.

```
make -j8 regress
```

runs what the CI leaves out: the unit and model tests again, every top-level
test of `dv/tests/ftb_tests.txt`, the Verilator build of the testbench with
one test, the figures of the whole list, and `coverage`, which runs
top-level and unit tests on the Verilator build and measures line, branch
and cover-point coverage (Top-level testbench, Coverage), and
`assert-probes`, which applies each one-line fault of
`dv/tests/cases/ftb_assert_probes.tsv` to a copy of the tree and passes only
when the row's test fails with the row's assertion message. Every top-level
test is in the list, so every test runs in one of the two. From a clean
clone on two cores (`taskset -c 0,1 make -j2 regress`) it passed in 6,675 s
(111 minutes) at commit c2576a9, and on four cores (`make -j4 regress`) in
3,829 s at commit 6a8bb01.

Outside CI, `make synth` synthesizes the whole design (or one unit with
`SYNTH_TOP`) at the slow corner, `make pnr` lays out the units of
`syn/layouts.txt` and checks each routed netlist for equivalence, `make
gate` (with `GATE_TEST` naming a top-level test) and `make gate-reset` run
the synthesized netlist in the simulator, and `make formal-prove` runs the
unbounded proofs alone. Which tool runs each step is listed in
`tools/README.rst`.

## Measured results

The figures of the first two tables are printed by `make test` for the tests
of the CI set and by `make regress` for the others (the test named in the
last column). The content frames are 256x256 pixels with the MLP model at
one result a cycle and random latency, and the segment policy at its reset
values (SEG_TABLE0 0x13578882, SEG_TABLE1 0x86428318, CONTACT 7). The
figures of the CI set are from the CI run of commit 6a8bb01, those of the
regression set from `make regress` at commit 6a8bb01, which printed every
figure of the whole list as the run at commit c2576a9 did. Every figure of
the CI set was the same in those regression runs.

| figure | target | measured | test |
|---|---|---|---|
| encoder issue fraction after fill, content frame | at least 0.90 | 0.924 | `top-frame_content` |
| encoder issue fraction after fill, second content seed | none | 0.836 | `top-frame_content_b` |
| encoder issue fraction after fill, sparse frame | none | 0.659 | `top-frame_sparse` |
| squashed over emitted samples, content frame | under 10% | 3.1% | `top-frame_content` |
| squashed over emitted samples, second content seed | under 10% | 1.2% | `top-frame_content_b` |
| pixels whose color is within 2^-8 of the float64 model, content frame | at least 99% | 100.0% | `test-model` |
| the same, second content seed | at least 99% | 99.998% (1 pixel missed) | `test-model` |
| empty scene, rays a cycle over the frame | 4 | 3.02 (missed, see known issues) | `top-frame_empty` |
| ray path, rays taken a cycle by the ray table, all-miss frame | 4 | 4.0 | `top-frame_miss` |
| MLP issues a cycle at a fixed 256-cycle latency, tag manager alone | 1 | 0.996 (missed, see known issues) | `unit-tagmgr-2` |
| MLP issues a cycle at a fixed 255-cycle latency, tag manager alone | none | 1.0 | `unit-tagmgr-2` |
| ray table slots in use, content frame, peak and mean | none | 1,024 and 888 | `top-frame_content` |
| samples per segment, content frame | none | 2.66 | `top-frame_content` |
| MLP issues a cycle at a fixed 256-cycle latency, whole block | none | 0.937, bounded by the sample supply (encoder 0.819) | `top-mlp_fixed256` |

Foveated frames. The foveated content frame (`fov_content`) is the content
frame with the gaze at (96, 96), R1 = 40 and R2 = 100, which puts five of
its 16 regions at rate 1, six at rate 2 and five at rate 4. The foveated
empty frame is 1280x720 (80 x 45 tiles) with the gaze at (700, 400),
R1 = 150 and R2 = 400.

| figure | full rate | foveated | test |
|---|---|---|---|
| rays (PERF_RAYS), content frame | 65,536 | 27,904 | `top-frame_content`, `top-frame_fov_content` |
| frame cycles, content frame | 180,607 | 124,226 | same |
| encoder issue fraction after fill, content frame | 0.924 | 0.922 | same |
| squashed over emitted samples, content frame | 3.1% | 3.2% | same |
| pixels within 2^-8 of the float64 model, content frame | 100.0% | 100.0% | `test-model` |
| foveated empty frame 1280x720, rays (PERF_RAYS) and output tiles (PERF_TILES) | | 251,328 and 3,600 | `top-frame_fov_empty_720` |
| foveated empty frame, pixels a cycle (write bound 3.04 in the same run) | | 3.04 | `top-frame_fov_empty_720` |
| foveated empty frame, rays a cycle | | 0.83 | `top-frame_fov_empty_720` |

The foveated content frame with R1 covering the whole image is equal bit
for bit to the frame with foveation off (`top-fov_r1all`, and the model's
own test). On the empty frame the write port, not the ray path, bounds the
frame, so at rate 4 the ray generator waits on the writeback.

The parts of a segment's round trip on the content frame, from the
testbench's probe in the log of `top-frame_content`, are in cycles (mean):
continuation request queue 181, first-segment request queue 3,219, walk 380,
bin dwell 80, encoder and issue 27, MLP 160, reorder wait 76, compositor 26,
hand-back to next request 5.

Coverage (`make coverage`, run by `make regress` at commit 6a8bb01 on 26
top-level tests from a random start and 16 unit test runs, which Top-level
testbench lists under Coverage): lines 100.0% (3,607 of 3,607), branches
100.0% (1,343 of 1,343) after the exclusions of
`dv/coverage/exclusions.txt`, each with its reason, and 57 of the 59 test
plan cover points hit. The other two, `limit_bin_full_and_aged` and
`limit_mlp_credits`, are listed with their reasons in
`dv/coverage/known_misses.txt`.

Formal (`make formal`): the ordering, ownership and age rules are proved
unbounded, by k-induction at the small sizes, for the tag manager (induction
length 4), the compositor (4), the binner (3) and the ray table (3), each
with its cover run, in 7 minutes with the eight tasks run six at a time.
Each assumption a harness makes of a neighbor is an assertion of that
neighbor's harness, or is listed in the architecture (Formal proofs) with
its status.

Mutants (`make mutants`, the deliberate test bugs of `dv/mutants/mutants.tsv`,
in the CI run of commit 6a8bb01): 44 of the 47 rows killed. Rows m36 to m41
were chosen for foveated ray generation rather than drawn, and m42 to m51
were drawn later from the ray generator, the writeback and the job block.
The other three, m12, m24 and m42, survive and are waived as equivalent,
each proved by `make mutants-equiv` (Yosys's sequential equivalence by
induction over paired registers; m24 with the AXI read buffers at 2 beats,
see known issues).

### Segment policy

The segment policy's reset values were compared on the three frames with
the early close in place. Each variant changed the reset constants of the
registers and of the model in a copy of the tree, and ran
`top-frame_content`, `top-frame_content_b` and `top-frame_sparse` there.
Each cell gives the encoder issue fraction after fill and the squashed
share of emitted samples (the sparse frame squashed none in every run).

| SEG_TABLE0 | SEG_TABLE1 | CONTACT | content frame | second seed | sparse frame |
|---|---|---|---|---|---|
| 0x13578882 | 0x86428318 | 7 (reset, kept) | 0.918, 3.1% | 0.864, 1.2% | 0.659 |
| 0x13578882 | 0x86428318 | 4 | 0.923, 2.6% | 0.850, 1.3% | 0.512 |
| 0x13578882 | 0x86428318 | 0 | 0.923, 2.1% | 0.859, 0.9% | 0.659 |
| 0x13578888 | 0x86428318 | 7 | 0.919, 3.1% | 0.859, 1.2% | 0.659 |
| 0x13578882 | 0x88888318 | 7 | 0.906, 5.9% | 0.857, 2.7% | 0.659 |
| 0x88888888 | 0x44446666 | 7 | 0.928, 2.4% | 0.861, 1.6% | 0.659 |
| 0x88888888 | 0x44446666 | 0 | 0.920, 3.2% | 0.860, 2.0% | 0.659 |
| 0x88888888 | 0x22224444 | 7 | 0.929, 1.0% | 0.853, 0.6% | 0.659 |
| 0x44444444 | 0x44444444 | 4 | 0.922, 3.2% | 0.858, 2.0% | 0.489 |
| 0x88888888 | 0x88888888 | 0 | 0.908, 5.7% | 0.854, 2.5% | 0.659 |

The reset values give the best second seed and the best sparse frame and
keep the content frame above 0.90, so they were kept. The last row ran
with the model still at the reset policy, so its frame tests failed their
segment count check (the images matched). Every other run passed.

### Synthesis

Each unit synthesized alone at the slow corner (`make synth
SYNTH_TOP=<unit>`), with the 2,083 ps clock and synthesis aiming at 93% of
it. The worst slack is that of the report before buffering, the estimate
that of synthesis for the layout. Figures of runs on one tree differ by up
to about 100 ps from run to run.

| unit | worst slack (ps) | layout estimate (ps) | cells | flops | area (um^2) |
|---|---|---|---|---|---|
| ray generator | -83.0 (port path from `ray_ready_i`) | met, +161 | 197,991 | 40,265 | 33,908 |
| ray table | -94.9 (port path from `cfg_i` to the background color) | met, +176 | 194,736 | 50,734 | 51,262 |
| marcher | -107.3 (`span_q` to `landing_q` in a walker's skip) | met, +183 | 549,682 | 137,482 | 184,037 |
| binner | +29.3 | met, +149 | 21,841 | 5,731 | 16,660 |
| encoder | +63.1 | met, +168 | 629,765 | 112,446 | 88,174 |
| level engine (one of 16) | +78.7 | met, +199 | 36,590 | 5,930 | 4,925 |
| feature store | +768.4 | met, +618 | 27,469 | 8,640 | 433,323 (128 macros) |
| tag manager | +39.1 | met, +156 | 326,995 | 40,939 | 81,536 |
| compositor | +41.0 | met, +148 | 22,551 | 4,440 | 3,491 |
| writeback | +108.2 | met, +154 | 24,414 | 6,725 | 12,546 |
| AXI memory unit | +232.3 | met, +235 | 8,906 | 2,666 | 5,472 |
| job unit | +149.0 | met, +17 | 20,459 | 5,351 | 3,319 |

The ray generator and marcher rows are of the present RTL, with the Newton
steps and the marcher's lane and skip products in shared modules, and gave
the same figures as the RTL before that change. The marcher's +7.4 ps of an
earlier run was not reproduced on either. Its worst path, like the port
paths of the ray generator and ray table, runs through an unbuffered
inverter that drives two dozen loads (the selected span into the landing
product). The ray table row is of its last change, from the run just before its segment table entries were limited
ahead of the lookup (the whole design gives that lookup +103.2 ps). In
earlier runs of each alone the ray generator read +45.7 ps and the ray
table +50.8 ps, with no port path among the worst. The feature store,
compositor and AXI rows are of earlier RTL whose logic has not changed
since, except the feature store's load assertions, which synthesis ignores.

The whole design (`make synth` at commit c2576a9, 16 minutes on four
threads with the machine loaded by other jobs, 7 minutes of processor time,
5.6 GB at peak) has 2,007,936 cells, 415,009 flops, 911,771 um^2 and 533
macros (128 feature banks, 32 occupancy memories and 373 register files).
Its layout estimate meets the clock with 186 ps to spare. Before buffering
the worst paths per unit read -28.9 ps in the ray generator (a slab test
product), and are positive elsewhere: marcher +0.5, tag manager +9.8,
compositor +32.0, encoder +84.1, ray table +103.2, job +122.2, writeback
+150.8, binner +215.7, AXI +517.4, feature store +1,097.1. The run before
on the same RTL gave the same figures, and so did a run at commit e2474ec,
after the Newton steps and the marcher's lane and skip products were put in
shared modules, to the cell. The run before the last ray
generator and ray table changes read -111.1 ps in the marcher, -39.6 ps in
the ray generator and -14.8 ps in the ray table, with the layout estimate
met by 56 ps.

The synthesized netlist of the whole design runs in the simulator with the
cell models and without timing checks. The netlist of `make synth` at
commit c2576a9, with foveated ray generation, passes the tests below. Each
frame test printed the same cycle counts, counters and figures as its RTL
run on the same commit (`make top-NAME`). The runs shared the machine with
other jobs, so the wall clock times vary with its load more than the
processor times do.

| test | make target | content | processor time (min) | wall clock (min) |
|---|---|---|---|---|
| `mlp_fixed256` | `make gate GATE_TEST=mlp_fixed256` | scene load over AXI, one frame at a fixed MLP latency of 256 cycles, compared with the model | 7.0 | 17 |
| `fov_cases` | `make gate GATE_TEST=fov_cases` | seven foveated and plain frames on one scene, each compared with the model | 16.8 | 30 |
| `frame_fov_content` | `make gate GATE_TEST=frame_fov_content` | the content frame foveated with all three rates (124,231 cycles), compared with the model | 19.3 | 19 |
| `reg_access` | `make gate` | reset values, writes and error responses of every register over APB, the foveation registers included | 1.2 | 2 |
| `reset_x` | `make gate-reset` | from unknown state, every control output known once reset is applied | 0.4 | 0.5 |

On the netlist of commit e2474ec, `make gate GATE_TEST=mlp_fixed256` and
`make gate-reset` passed again.

### Layout

Each unit is laid out alone with the stock OpenROAD flow on ASAP7, from one
`syn/config.mk` and one `syn/layout.sdc`, at the 2,083 ps clock, with arrays
over 4,096 bits as the platform's fakeram macros and timing signed off at the
slow (WC) and fast (BC) corners after extraction. Every input and output has
its own minimum (20 ps) and maximum (625 ps) delay against a port clock that
follows the clock tree's earliest and latest arrival at the unit's
registers, since the ports meet other units' registers on the same tree.
Each corner is timed in a mode of its own (`syn/corner_modes.tcl`), so the
port clock takes that corner's own arrival and a port is never checked
against the other corner's tree.
Every pin, ports included, is held to the 320 ps transition limit of the
ASAP7 cells, and every output drives the input pin of the port buffer that
the neighboring unit places (BUFx2, 0.577 fF), so that no output is left to
a slow edge that no limit checks. M5 is blocked over each memory, so that
the router reaches its pins on M4 from the side. `make pnr-NAME` lays out
one line of `syn/layouts.txt` and fails when a net is unrouted, the router's
check finds a DRC violation with the blockages in or in the final layout, a
slack is negative or a pin is over its transition limit at either corner.
`make equiv-NAME` proves the routed netlist equal to its RTL, and `make
pnr` runs every line. `make -j2 layouts LAYOUT_SET="job axi"` lays out and
checks the layouts named, each whatever the other's result, with a log in
`build/pnr/NAME.log` and a summary at the end. The hold buffers are the
cells that hold repair inserted, as the layout check counts them.

The whole design (2.0 million cells) is past what the flow lays out here,
so the units are laid out at full size where they fit and otherwise as the
piece that repeats. The encoder is 16 level engines with a small input and
output stage, so one level engine stands for it (no parameter sets the
level count). The ray table is four lanes with admission and finalize
logic, laid out as one full lane and as the whole table at 8 slots. The
marcher is four lanes of two walkers, laid out as one walker at 4 threads
(its thread state scales with the thread count, its occupancy memories do
not), and the tag manager at 64 slots, since its per-slot state scales with
the slot count. The ray generator is laid out whole, and its row logic and
one lane alone.

| layout | cells | macros | area (um^2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | transition slack WC / BC (ps) | hold buffers | equivalence |
|---|---|---|---|---|---|---|---|---|---|
| job | 30,913 | 0 | 4,135 | 50.1% | +214.3 / +1,032.2 | +99.7 / +56.7 | +130.4 / +219.9 | 6,810 (22.0%) | proved |
| compositor | 28,734 | 0 | 4,044 | 47.4% | +122.7 / +1,013.1 | +106.0 / +58.2 | +72.4 / +197.8 | 5,142 (17.9%) | proved |
| level_engine | 44,002 | 0 | 5,563 | 46.0% | +385.9 / +921.8 | +98.3 / +55.0 | +120.7 / +214.3 | 6,901 (15.7%) | proved |
| raygen | 248,771 | 15 | 38,763 | 46.8% | +161.9 / +832.8 | +87.0 / +44.2 | +88.3 / +209.7 | 55,935 (22.5%) | proved |
| raygen_lane | 54,334 | 0 | 7,686 | 47.7% | +107.9 / +866.3 | +101.9 / +56.8 | +120.9 / +214.7 | 12,587 (23.2%) | proved |
| raygen_row | 9,185 | 0 | 1,303 | 48.4% | +139.1 / +1,005.7 | +110.2 / +58.5 | +130.8 / +224.2 | 1,958 (21.3%) | proved |
| writeback | 44,052 | 32 | 14,223 | 44.9% | +557.2 / +1,075.7 | +114.7 / +54.9 | +79.4 / +201.8 | 13,231 (30.0%) | proved |
| binner | 37,672 | 48 | 18,060 | 32.0% | +311.5 / +540.5 | +117.6 / +46.8 | +87.5 / +176.0 | 8,090 (21.5%) | proved |
| tagmgr_64 | 35,477 | 8 | 6,705 | 45.7% | +464.3 / +945.7 | +110.1 / +54.2 | +108.4 / +217.4 | 6,752 (19.0%) | proved |
| raytable_lane | 71,561 | 16 | 13,370 | 47.2% | +170.6 / +470.7 | +91.3 / +54.7 | +112.2 / +217.3 | 20,515 (28.7%) | proved |
| marcher_walk_4 | 72,123 | 4 | 20,465 | 44.6% | +186.4 / +667.6 | +93.9 / +54.2 | +97.4 / +212.8 | 19,973 (27.7%) | proved |
| axi | 18,577 | 15 | 6,337 | 34.3% | +241.3 / +511.5 | +109.0 / +48.7 | +108.6 / +214.7 | 6,049 (32.6%) | proved |
| feature_store | 93,097 | 128 | 443,215 | 40.5% | +142.2 / +670.0 | +82.1 / +24.2 | +132.9 / +193.8 | 36,500 (39.2%) | proved |
| raytable_8 | 79,078 | 0 | 9,642 | 53.5% | +293.5 / +593.3 | +61.6 / +34.2 | +117.3 / +222.4 | 24,846 (31.4%) | proved |
| raytable | 308,191 | 80 | 60,335 | 46.7% | +200.5 / +512.1 | +65.5 / +48.0 | +86.7 / +201.1 | 86,905 (28.2%) | proved |

The rows come from `make layouts`, whose check (`syn/check_layout.py`) gives
as transition slack the worst over every pin at that corner. The rows of
raygen, raygen_lane, raygen_row, axi, marcher_walk_4 and writeback are from
commit c0a290f, after the ray generator's Newton steps and the marcher's
skip products and walker turns were restructured, and the other rows from
commit ceb15df, whose RTL of those units is the same. The writeback drain
changed between the two only in its assertions, and its layout gave the same
figures on both. The row raytable is the whole ray table at 1,024 slots,
laid out outside the list (`make layouts LAYOUT_SET=raytable
LAYOUT_UNIT=ftb_raytable`). Every layout in the table routes every net with
no router DRC violation, meets setup, hold and the transition limit at both
corners and is proved equal to its RTL. The feature store is laid out at 40%
utilization with 10 um halos around its memories (`syn/layouts.txt`,
`syn/config.mk`), because at 50% with 2 um halos global routing stopped on
congestion in the channels between them. The hold buffers are those of the
hold repair, with their share of the layout's cells. With one port clock
latency over both corners and older RTL, job had 10,741 hold buffers among
34,006 cells (31.6%), compositor 6,360 of 29,979 (21.2%), axi 7,102 of
19,404 (36.6%) and raytable_8 24,774 of 78,862 (31.4%). The whole marcher
and the whole encoder were not laid out.

## Known issues

- The empty scene renders at 3.02 rays a cycle over the frame
  (`top-frame_empty`) against the target of four. Every pixel writes 80
  bits, so the 256-bit write port bounds a frame at 3.2 pixels a cycle, and
  the test memory's gaps on the write data channel lower that bound to 3.04
  in the same run. The ray table takes 4.0 rays a cycle on the all-miss
  frame.
- A credit returns in the cycle after its response, so at a fixed MLP
  latency of 256 cycles the tag manager issues 256 requests in every 257
  cycles (0.996, `unit-tagmgr-2`) against the one a cycle that the design
  review's finding on MLP credit asks for. At 255 cycles it issues one a
  cycle. The whole block at 256 cycles is bound by its sample supply
  (`top-mlp_fixed256`, 0.937).
- Before buffering, the whole design (`make synth`) reads -28.9 ps in the
  ray generator, on a product of the slab test, and every other unit is
  positive (the marcher by 0.5 ps), at commit c2576a9. The ray generator
  synthesized alone reads -83.0 ps, and the ray table alone -94.9 ps, each
  on a path from an input port with its 625 ps input delay (`ray_ready_i`
  into the output buffer's read pointer, and the background color of `cfg_i`
  into its register), where an unbuffered inverter drives two dozen loads.
  Both units met the clock alone in the runs before their last change
  (+45.7 ps and +50.8 ps). The marcher alone reads -107.3 ps, from the
  selected span of a walker's skip into its landing product, through an
  unbuffered inverter with 23 loads. The layout estimate meets the clock in every
  run, and synthesis trades any spare time for area, so these figures float
  near zero from run to run. Copying a register to cut its fan-out does not
  survive synthesis unless the copy holds a different value. Each of these
  paths had two attempts.
- The feature store is laid out at 40% utilization with 10 um halos around
  its memories, because at 50% with 2 um halos global routing stopped on
  one-track channels between them (see Layout).
- The layouts give their inputs ideal edges (no driving cell), and each
  output's load is one port buffer pin without the wire between the units,
  so the transition limit is checked on the unit's own wires only.
- Hold buffers make up 15.7% (level_engine) to 39.2% (feature_store) of the
  cells of the layouts in the table, and 28.2% of the whole ray table. Hold
  is repaired with 60 ps in hand against a minimum port delay of 20 ps. How
  much of the share that accounts for was not measured.
- The whole encoder and the whole marcher were not laid out (see Layout for
  the pieces that stand for them). The encoder's input and output stage was
  never laid out alone, nor were the marcher lane's geometry and resume
  memories and its request queue. No signal wire crosses a memory on M5.
- OpenROAD's own DRC check, run on a routed layout read back from DEF, finds
  markers that the router's check does not: 180 on job and 194 on tagmgr_64
  (commit ceb15df) and 61 on raygen_row (commit c0a290f), on M1 to M6. Most
  lie on one net (138, 151 and 37), as end-of-line keep-out, metal spacing
  and a few minimum widths, and most of the others are corner spacing
  between two nets on M2. The one marker looked at closely is an M2 jog of
  one track between two vias of the same net. The router's own check of the
  same DEF files finds none and counts 1,227, 1,374 and 429 line ends that a
  stricter reading of the rules would flag, so the markers come from how the
  two checks read the rules, not from the DEF round trip. Which reading the
  platform's rules intend was not settled. This check is not part of `make
  pnr` and has no make target.
- The proofs hold at the small sizes only (8 slots, 2-sample segments,
  4 compositor contexts, 4 bins of 4 samples, age limit 4), with the
  compositor's transmittance cut free, the binner followed through one
  chosen brick, the ray table's segment table entries at 1 or 2, and reset in
  the first cycle only. The ray table proof covers slot ownership and
  counts, not accumulator data.
- The marcher is in no harness, so the rules the proofs assume of it (one
  segment end per request with a count at most the requested length, each
  sample reaching the tag manager once) are checked only in simulation
  (`end_of_request`, `sample_once`, `squash_once`). That the return buffer
  answers a read two cycles later with its valid bits, and that the MLP
  answers only tags it holds, are assumed and not proved.
- Three mutant rows are waived as equivalent (m12, m24 and m42), one more
  than the two that the mutation rule allows. m42 was drawn later for
  foveated ray generation; it lets a loop take a fourth pass whose write
  falls outside its three-entry array and is dropped, so no test can see it
  (`make mutants-equiv` proves it).
- m12 and m24 are proved with Yosys's equivalence passes, not eqy or mcy:
  eqy cuts both designs at the matched valid register that guards the
  mutated one and fails the partition (`dv/mutants/README.rst`); mcy was
  not tried. m24 is proved with the AXI read buffers at 2 beats, because
  both full-size runs gave no result. The proofs take registers without
  reset to power up alike in both copies.
- The constant-sigma ball of the termination cases differs from the float64
  model by more than 2^-8 on 5 of 1,024 pixels (99.51%). Each gains or
  loses grid point 0 on the entry face through fixed-point rounding
  (interface specification, Marching), and that sample carries half the
  pixel's weight.
- The encoder issues on 0.836 of cycles after fill on the second content
  seed (`top-frame_content_b` in `make regress`) and 0.659 on the sparse
  frame (`top-frame_sparse`), neither a target, against 0.90 aimed at for
  the second seed. The early close raised the second seed from 0.838 to
  0.864 and the sparse frame from 0.413 to 0.659 in the binner's own runs,
  and the encoder's deeper pipeline, merged after them, brought the second
  seed back to 0.836. With the early close, most of the loss on the second
  seed is cycles with no sample in the binner, while the marcher's
  first-segment requests wait about 2,500 cycles on average.
- Early closes are counted in PERF_BINS_AGED and PERF_BIN_PEAK with the age
  closes, so software cannot tell the two apart. On the one-brick frame
  every bin now closes early (`top-frame_onebrick` checks only that the
  bins closed hold every sample at 32 a bin at most).
- PERF_SEGMENTS and PERF_EMITTED = PERF_COMPOSITED + PERF_SQUASHED are
  exact only for a frame started with the engine idle, and are checked only
  on such frames. An event in the cycle before an accepted frame start is
  counted in neither frame.
- Some outcomes stated in the interface specification (Concurrent events)
  are not tested at the top level, because no port can place the cycle: a
  counter event in the cycle before a frame start, a sample meeting its
  bin's age limit, a pending load reading SCENE_BASE in its start cycle, and
  DQ_BASE or DQ_SIZE writes at a frame's end.
- The cycle sweeps (`start_at_frame_end`, `start_at_load_end`,
  `halt_disable_race`, `ring_write_at_frame_end`) measure the delay to the
  event once and assume it in every step. `queue_stop_race` answers its
  descriptor fetch with fixed gaps, because its sweep needs the frame start
  on a fixed cycle. `load_after_done` and `load_pending_requests` retry up
  to six frames to get one that ends with the engine still busy.
- Reads of different AXI IDs overlap only while a descriptor fetch runs
  beside a scene load, which `queue_drop_bad` and `queue_load_waits`
  provoke. Every test prints its overlap count.
- `reset_dead` takes a request as one of a terminated ray from the MLP
  model's own record, not from inside the block.
- `lane_walk` cannot see lane 0's request queue fill at the ports. It shows
  102 lane-0 hit rays against the lane's threads while slots are free, and
  every ray taken long before lane 0 has walked them.
- The segment policy's reset values were revisited with the early close on
  the three frames (see Segment policy) and kept. No variant reached 0.90
  on the second seed, and the spread between variants (0.850 to 0.864 on
  the second seed, 0.908 to 0.929 on the content frame) is of the order of
  the change that any schedule change brings, so the ranking is weak.
- The marcher keeps its thread state in flops (137,482 flops in all,
  `make synth SYNTH_TOP=ftb_marcher`), because each array is below the RAM
  wrappers' macro threshold and two pipeline stages read different threads
  in the same cycle. Of the ray generator's 40,265 flops about 13,000 are
  the partial-product stages added for timing.
- The binner's ready depends on the brick of the sample at its input through
  the brick table, as the insert rule requires. It is the only path from
  an input port to an output port of the binner, and it stays, for the
  reason given in the architecture (Unit boundaries). The tag manager
  has no such path. The binner's opening-order array holds 128 entries of
  which at most 80 are used.
- The AXI read-address readies depend combinationally on the clients' own
  valid and length through the round-robin choice. The AXI slice data
  registers are not reset (their valids are).
- The wake-up bound is tested by the tag manager drain's own testbench, and
  the tag manager testbench's compositor model holds one slot at a time.
- The synthesis read warns that a read of the encoder's 28-entry output
  buffer could pass the end of the array. Its pointers wrap at 27 and never
  do.
- The encoder cause counters count a bin as closed only from the cycle
  after it fills, ages or closes early, so that cycle counts as OPEN.
- Coverage is measured by `make regress`, not by the CI. Each top-level run
  under coverage takes 100 to 330 s of processor time, most of it in the
  scene load, so the coverage set does not fit the CI time (Top-level
  testbench, Coverage).
- `.ci/run` on two cores takes 45 minutes against the 30 aimed at (see
  Running the checks). `make regress` takes 111 minutes on two cores.
- The gate-level tests use the cell models without timing checks, so they
  check function and reset, not timing, and run outside CI (7 to 19
  minutes of processor time for each frame test). Of the top-level tests
  only `mlp_fixed256`, `fov_cases`, `frame_fov_content` and `reg_access`
  have run on the netlist, that of commit c2576a9. The netlist holds no
  assertions, and the testbench runs on it without the files bound into the
  RTL hierarchy, so only the testbench's own checks apply there.
- Foveation: `top-frame_fov_empty_720` renders a uniform image, so it checks
  the counts, the walk over 80 x 45 tiles, the writes and the pixels a
  cycle against 0.98 of its run's write bound, not ray positions, and it
  runs in `make regress` only. The gaze-at-corner case puts the gaze on the
  bottom-right corner pixel only. The race tests (`top-queue_late_gaze`,
  `top-queue_format_race`) infer the accept cycle from PERF_CYCLES, with an
  offset measured on a frame through CTRL that is taken to be accepted in
  the cycle after its write, so a design off by one cycle in both would
  pass.
- A scene load must report done only once its last feature write has
  landed. `top-start_after_load` renders a frame whose first work tile reads
  the load's last beat, and fails its image check when the frame reads the
  stale beat, but the frame's first feature read comes 174 cycles after
  that write lands. In copies whose feature store landed every write K
  cycles late, the test passed up to K = 173 and failed from 174 on the
  store's read-during-write assertion (from 256 on the image as well), and
  `unit-job_loader` failed at K = 1. So at the top level only the
  assertion and the pipeline's own latency hold the load's end behind the
  frame.
- The loader models the feature store's one-cycle copy stage to know when
  its last write has landed, because no port of the store reports it. If
  that stage changed, the job unit's assertion that no write is pending at
  a frame start would not notice; the store's own read-during-write
  assertion and the loader's unit test, which uses the real store, would.
- The ray generator's camera, row, coordinate and rotation modules carry no
  assertions, because they have no reset port for the assertion macros.
- With DQ_CTRL.FORMAT clear a queued frame runs with foveation off and its
  gaze and radii at zero, which the specification leaves free.

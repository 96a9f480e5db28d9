Foulard-TBR results
===================

The figures below were measured on the RTL of Foulard-TBR, on its
synthesized netlist and on the layouts of its units. Each is the latest
figure of its measurement, given with the make target that printed it, the
commit it was measured at and its conditions. Where the commit of a run was
not recorded, the tables say so. Earlier runs are kept in the history of
the repository only. The behavior and arithmetic that the figures measure
are stated in the Foulard-TBR interface specification, and the units that
produce them are described in the Foulard-TBR architecture.

Conditions
----------

The content frames are 256x256 pixels, rendered with the MLP model at one
result a cycle and random latency and with the segment policy at its reset
values (SEG_TABLE0 0x13578882, SEG_TABLE1 0x86428318, CONTACT 7). The frame
figures are printed by ``make test`` for the tests of the CI set
(``dv/tests/ftb_ci_tests.txt``) and by ``make regress`` for the others, each
by the test named in its make target column. The figures of the CI set are those of the CI run of the commit in each
row, 6a8bb01 or cdd1d82, and at 6a8bb01 every one of them was the same in
``make regress``. In the tables, CI marks the CI
run and alone a test run by its own make target.

The encoder issue fraction counts the cycles after fill. The squashed share
is the number of squashed samples over the emitted ones. The float64
agreement is the share of pixels whose color is within 2^-8 of the float64
model. The MLP issue rate is the number of MLP requests issued a cycle at a
fixed MLP latency.

Performance
-----------

===========================================  =============  =============  ==========================  =======
figure                                       target         measured       make target                 commit
===========================================  =============  =============  ==========================  =======
encoder issue fraction, content frame        at least 0.90  0.925          ``top-frame_content``       cdd1d82
encoder issue fraction, second content seed  0.90 aimed at  0.836          ``top-frame_content_b``     6a8bb01
encoder issue fraction, sparse frame         none           0.659          ``top-frame_sparse``        6a8bb01
squashed share, content frame                under 10%      3.1%           ``top-frame_content``       cdd1d82
squashed share, second content seed          under 10%      1.2%           ``top-frame_content_b``     6a8bb01
encoder issue fraction, INT8 content frame   at least 0.90  0.924          ``top-frame_int8_content``  d34e9f1
squashed share, INT8 content frame           under 10%      3.1%           ``top-frame_int8_content``  d34e9f1
float64 agreement, content frame             at least 99%   100.0%         ``test-model``              6a8bb01
float64 agreement, second content seed       at least 99%   99.998%        ``test-model``              6a8bb01
empty scene, rays a cycle over the frame     4              3.02, missed   ``top-frame_empty``         6a8bb01
ray table, rays a cycle, all-miss frame      4              4.0            ``top-frame_miss``          6a8bb01
MLP issue rate at 256 cycles, tag manager    1              0.996, missed  ``unit-tagmgr-2``           6a8bb01
MLP issue rate at 255 cycles, tag manager    none           1.0            ``unit-tagmgr-2``           6a8bb01
MLP issue rate at 256 cycles, whole block    none           0.937          ``top-mlp_fixed256``        6a8bb01
slots in use, content frame, peak and mean   none           1,024 and 888  ``top-frame_content``       6a8bb01
samples per segment, content frame           none           2.66           ``top-frame_content``       6a8bb01
===========================================  =============  =============  ==========================  =======

Empty scene
~~~~~~~~~~~

The empty scene renders at 3.02 rays a cycle over the frame
(``top-frame_empty``) against the target of four. Every pixel writes 80
bits, so the 256-bit write port bounds a frame at 3.2 pixels a cycle, and
the test memory's gaps on the write data channel lower that bound to 3.04
in the same run. The ray table takes 4.0 rays a cycle on the all-miss frame
(``top-frame_miss``), so the ray path itself meets the target.

MLP issue rate
~~~~~~~~~~~~~~

A credit returns in the cycle after its response, so at a fixed MLP latency
of 256 cycles the tag manager issues 256 requests in every 257 cycles
(0.996, ``unit-tagmgr-2``) against the one a cycle that the design review's
finding on MLP credit asks for. At 255 cycles it issues one a cycle. The
whole block at 256 cycles is bound by its sample supply
(``top-mlp_fixed256``, 0.937, with the encoder issuing on 0.819 of cycles).

Encoder issue on the second seed and the sparse frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The encoder issues on 0.836 of cycles after fill on the second content seed
(``top-frame_content_b``) and on 0.659 on the sparse frame
(``top-frame_sparse``). Neither is a target, but 0.90 is aimed at for the
second seed, and the figure report of ``make regress``
(``dv/scripts/report.py``) holds the second seed to 0.90 and prints it as
missed. The best figure recorded for the second seed is 0.864, in the
binner's own runs with the early close, before the encoder's pipeline was
deepened (commit not recorded). Most of the loss on the second seed is
cycles with no sample in the binner, while the marcher's first-segment
requests wait about 2,500 cycles on average. The commit of that measurement
was not recorded either.

Agreement with the float64 model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The content frames agree with the float64 model on 100.0% and 99.998% of
their pixels (Performance), the second seed missing 1 pixel. The
constant-sigma ball of the termination cases (``term_first``, compared by
``test-model``) differs from the float64 model by more than 2^-8 on 5 of
1,024 pixels (99.51%). Each of those pixels gains
or loses grid point 0 on the entry face through fixed-point rounding
(Foulard-TBR interface specification, Marching), and that sample carries
half the pixel's weight. The foveated, INT8 and hinted frames are given in
their own sections, and the pole sequence of the hint tests under Hints
from the previous frame.

Foveated frames
---------------

The foveated content frame (``fov_content``) is the content frame with the
gaze at (96, 96), R1 = 40 and R2 = 100, which puts five of its 16 regions at
rate 1, six at rate 2 and five at rate 4. Its figures are printed by
``top-frame_fov_content`` beside those of ``top-frame_content``, and the
float64 agreement by ``test-model``. The foveated empty frame is 1280x720
(80 x 45 tiles) with the gaze at (700, 400), R1 = 150 and R2 = 400
(``top-frame_fov_empty_720``).

======================================  =========  ========  =======
figure                                  full rate  foveated  commit
======================================  =========  ========  =======
rays (PERF_RAYS), content frame         65,536     27,904    6a8bb01
frame cycles, content frame             180,607    124,226   6a8bb01
encoder issue fraction, content frame   0.924      0.922     6a8bb01
squashed share, content frame           3.1%       3.2%      6a8bb01
float64 agreement, content frame        100.0%     100.0%    6a8bb01
rays (PERF_RAYS), empty frame                      251,328   6a8bb01
output tiles (PERF_TILES), empty frame             3,600     6a8bb01
pixels a cycle, empty frame                        3.04      6a8bb01
rays a cycle, empty frame                          0.83      6a8bb01
======================================  =========  ========  =======

The empty frame's write bound in the same run is 3.04 pixels a cycle. On
that frame the write port, not the ray path, bounds the frame, so at rate 4
the ray generator waits on the writeback. The foveated content frame with
R1 covering the whole image is equal bit for bit to the frame with
foveation off (``top-fov_r1all``, and the model's own test).

Limits of the foveation tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top-frame_fov_empty_720`` renders a uniform image, so it checks the
counts, the walk over 80 x 45 tiles, the writes and the pixels a cycle
against 0.98 of its run's write bound, not ray positions, and it runs in
``make regress`` only. The gaze-at-corner case puts the gaze on the
bottom-right corner pixel only. The race tests (``top-queue_late_gaze``,
``top-queue_format_race``) infer the accept cycle from PERF_CYCLES, with an
offset measured on a frame through CTRL that is taken to be accepted in the
cycle after its write, so a design off by one cycle in both would pass.

INT8 levels
-----------

The INT8 content frame (``int8_content``) is the content frame with every
level INT8, each at the scale that maps its largest magnitude to 127. The
FP16 column is ``top-frame_content`` run alone on the tree of commit
c5fe248, and the INT8 column ``top-frame_int8_content`` run alone at commit
d34e9f1, whose RTL, model and testbench are those of c5fe248.

==================================  ====================  ====================
figure                              FP16                  INT8
==================================  ====================  ====================
rays (PERF_RAYS)                    65,536                65,536
frame cycles (PERF_CYCLES)          180,517               180,583
encoder issue fraction              0.926                 0.924
squashed share                      3.1%                  3.1%
bins closed full, by age and early  3,190, 188 and 6,403  3,178, 201 and 6,373
==================================  ====================  ====================

The INT8 content frame has 100.0% of its pixels within 2^-8 of the float64
model, against a target of at least 99% (``test-model``, in the CI run of
commit a0ae49c). On the one-brick frame every bin closed early (4,328 bins,
``top-frame_onebrick`` on the tree of c5fe248), and the sparse frame
(``top-frame_sparse``, same run) closed all 166 of its bins early.

Synthesis of the encoder with INT8 levels is given under Units alone.

Limits of the INT8 tests
~~~~~~~~~~~~~~~~~~~~~~~~

The bound on age closes takes 64 open bins on every frame except the
one-brick frame, where one bin is open at a time. On the 16x16 tile frames
the bound is about 22,600 closes, so it would still pass if the early
closes were counted as aged. On the 2x2 tile frames and the one-brick frame
it fails in that case, as it did on the RTL before PERF_BINS_EARLY was
counted apart (``top-frame_int8_mixed`` at commit 5e92c9d, 527 aged closes
in 3,754 cycles).

``top-queue_int8_race`` places the accept cycle as ``top-queue_late_gaze``
does, so it shares that test's limit (see Limits of the foveation tests).
Its LEVEL writes change the resolution of the lowest INT8 level and give
it a scale exponent field of 0. The change of resolution alters the image
of ``int8_small`` in both readings, which was seen with the model outside
any make target. How the block would render a queued frame that took the
exponent field of 0 is not defined.

``top-int8_scale`` refuses scales on one INT8 level and accepts them on one
FP16 level of ``int8_scale_ends``, from the registers and from version 2
descriptors. Below version 2 the fields are ignored, which
``top-queue_versions`` checks with random contents.

At a scale exponent field of 1 an INT8 level's features are below 2^-14 and
flush to zero unless the unscaled sum exceeds 128 in magnitude, so the
smallest scale of ``int8_scale_ends`` checks the flush more than the
product. The scale multiply meets NaN, infinity and overflow only in the
model's own tests, because an INT8 sum stays finite and near 128 at most.

Hints from the previous frame
-----------------------------

The hinted content frame (``hint_content``) is the content case rendered
twice at the same pose, frame 0 writing hints and frame 1 reading them and
writing its own, with ALPHA_FLOOR 0. Both frames match the model bit for
bit, and frame 1 equals frame 0. The figures were printed by
``top-hint_content`` run alone at commit c84ceb5, apart from the total of
grid points and the float64 agreement, which ``make model-hints`` printed at
commit e2efbce.

===================================================  ================  =================
figure                                               frame 0, writing  frame 1, reading
===================================================  ================  =================
frame cycles (PERF_CYCLES)                           180,751           180,511
samples emitted a ray (PERF_EMITTED over PERF_RAYS)  2.4007            2.4006
samples composited a ray                             2.3265            2.3265
hit rays started after grid point 0 (PERF_HINTED)    0                 6,880 of 37,385
grid points skipped (PERF_HINT_SKIPPED)              0                 34,975 of 641,593
encoder issue fraction (0.90 aimed at)               0.926             0.927
float64 agreement                                    100.0%            100.0%
===================================================  ================  =================

At ALPHA_FLOOR 0 a hinted ray skips only grid points in front of its first
sample of nonzero alpha. On the content scene every occupied grid point has
a nonzero density, so the skipped points are empty ones that the marcher
would pass over by its occupancy skips, and the hints save 5.5% of the grid
points walked and 240 cycles of the frame (0.13%) but no sample. The
sequence at ALPHA_FLOOR 0x1000 (``hint_static_floor``, 42.93 samples a hit
ray with and without hints) and the soft medium at ALPHA_FLOOR 0 (``hint_soft``, 43.24) skip no
sample either, because their occupancy grids hold no occupied point of zero
alpha in front of a ray's front. With ALPHA_FLOOR at 0x9000, above the
medium's x of 0x8000 a sample (``hint_soft_floor``), the medium composites
as transparent, the fronts lie on the wall, and the hinted frames take 1.00
sample a hit ray against 163.12 without hints, with every pixel equal
(``make model-hints``).

The pose sequences turn the camera about the scene at about 10, 30 and 100
degrees a second (0.33, 1 and 3.3 degrees a frame at 30 frames a second) on
a 64x64 image, each frame reading the hints of the one before. The table
gives frame 5 of each, from ``make model-hints`` at commit e2efbce.

==================  =====================  ===================  ===============================
sequence            hit rays started late  grid points skipped  worst float64 agreement, hinted
==================  =====================  ===================  ===============================
turn10, DILATE 1    2,000 of 4,096         26,436 of 414,241    100%
turn30, DILATE 1    1,991 of 4,096         25,902 of 412,832    100%
turn100, DILATE 1   2,232 of 4,096         28,524 of 410,190    99.98%
turn30, DILATE 4    555 of 4,096           3,964 of 412,832     100%
turn100, DILATE 4   805 of 4,096           3,894 of 410,190     99.98%
turn30, REFRESH 2   1,491 of 4,096         19,654 of 412,832    100%
turn100, REFRESH 2  1,687 of 4,096         21,875 of 410,190    99.98%
==================  =====================  ===================  ===============================

Every frame of every sequence equals the frame without hints in the model,
and samples a hit ray are the same with and without hints. The pole sequence
(``hint_pole_gaze``) agrees with the float64 model on 98.93% of its pixels
at rate 1, hinted or not, which is below the 99% of the content frame's
target. ``make model-misses`` prints each miss of ``hint_pole_gaze`` and
``hint_pole_static`` with its class, and fails on a miss it cannot
classify. All 440 misses, 44 in each rate-1 frame and none in the rate-4
frame, are pole rays of pixel columns 31 and 32 that lose grid point 0 at
a fine cell face, as the Foulard-TBR interface specification describes
under Marching. Their entry point lies on the box's near face at
z = 20/64, which is also the pole's front face. Because ``inv[z]`` falls
short of ``1 / d[z]``, the rounded-up t_near leaves grid point 0 between 7
and 249 units of 2^-24 in front of that face, in the empty cell outside the
box, and the ray composites from grid point 1 on. Its color then differs
from the float64 model's by 0.0044 to 0.0071. No defect of either model or
of the design was found, and ``top-hint_pole`` gives the same surfaces as
the model. The miss stands against the 99% with this cause.

The empty scene at 16x16 tiles (``top-hint_empty_full`` run alone, commit
d401488) gives the rays a cycle below, without and with hints.

==================================  ===============  ===============  ===============
latencies, read and write response  ray table        frame            write bound
==================================  ===============  ===============  ===============
1 to 4 and 1 to 4 cycles            3.112 and 3.074  3.023 and 2.986  3.045 and 3.006
250 to 300 and 1 to 4 cycles        3.109 and 3.070  3.020 and 2.982  3.041 and 3.002
250 to 300 and 250 to 300 cycles    2.916 and 2.139  2.800 and 2.058  3.041 and 3.003
==================================  ===============  ===============  ===============

The write bound of a frame writing hints is 81 beats a tile. At write
response latencies of 250 to 300 cycles the third burst of every tile holds
the write channel below that bound, as the design review's finding on hint
traffic predicts above about 189 cycles. The all-miss frame
(``top-hint_miss``, commit of the run not recorded) keeps 4.000 rays a cycle
in the ray table with hints on at every latency.

On the 2x2-tile empty frame of ``top-hint_empty`` the frame takes 1.750
rays a cycle with hints at a long read latency against 2.103 without,
because the frame ends only when the hint reader has handed over the hints
of its last work tiles, and on four work tiles that tail (the read latency
and 64 cycles a work tile) is a large part of the frame. The test holds the
hinted frame to the rate of the frame without hints and fails there. It
stays in the regression list as a known issue
(``dv/tests/ftb_known_failures.txt``), which excuses that failure alone.
With a fault planted by hand in a copy of the tree at commit 71b5201 (bit 0
of the drain's hint beat inverted), ``make -j2 regress TOP_TESTS=hint_empty
UNIT_TESTS=`` failed on ``top-hint_empty``: its four hint beat mismatches and
the drain's assertion on the rate codes were not the listed failure.

The hint reader, alone at a read latency of 256 cycles, takes 65 cycles a
work tile at rate 1, 68 at rate 2 and 111 at rate 4 (``make unit-hint``,
``unit-hint-rates``), where four rays a cycle need 64. At rate 4 a work
tile reads about 5.5 bursts, and the 16 outstanding reads of the AXI
manager hold the reader to that pace. Misses never wait for their hints,
and hits at rate 4 are held by their samples, not by the ray path.

The last recorded run of each hint test is given below. The tests run
alone shared the machine with other runs. Every frame of the passing tests
was bit-exact, and every frame at a fixed pose equal to its first. The
tests without a recorded commit passed on the tree as integrated, before
their last edits of comments and of a helper's name.

=====================================================  =====  ===============  ===============
make targets                                           run    result           commit
=====================================================  =====  ===============  ===============
``top-hint_overlap``, ``top-hint_read_error``          CI     passed           e65a152
``top-hint_malformed``, ``top-hint_pole``              CI     passed           e65a152
``top-hint_miss``, ``top-hint_desc_fields``            CI     passed           e65a152
``top-hint_content``, ``top-hint_fixed``               alone  passed           c84ceb5
``top-hint_fixed_floor``, ``top-hint_pose``            alone  passed           c84ceb5
``top-hint_edges``, ``top-hint_edges_size``            alone  passed           c84ceb5
``top-hint_empty``                                     alone  failed           c84ceb5
``top-hint_empty_full``                                alone  passed           d401488
``top-hint_fov_switch``                                alone  passed           tree of d401488
``top-hint_fixed_medium``                              alone  passed           237c000
``top-queue_versions_hint``                            alone  passed           tree of e4c397b
``top-hint_base_shadow``, ``top-hint_stale_mid_read``  alone  passed           19ae31a
``top-hint_read_error_wide``, ``top-hint_perf_tiles``  alone  passed           19ae31a
``top-hint_write_error``, ``top-reset_hint_frame``     alone  passed           not recorded
``top-hint_reg_race``                                  alone  passed           not recorded
``top-hint_pose_30``, ``top-hint_pose_100``                   no run recorded
=====================================================  =====  ===============  ===============

Limits of the hint tests
~~~~~~~~~~~~~~~~~~~~~~~~

Every hint test ran on its own seed only. The miss and empty frames of
``top-hint_miss`` and ``top-hint_empty`` are 2x2 tiles, so the reader's run
ahead at a long read latency is measured on many work tiles only by
``top-hint_empty_full``, which has no hit. ``top-hint_pole`` shows the pole
in the first frame after the gaze step through that frame's equality with
the unhinted frame of the view, not by its pixels. The write order check
takes each hint burst right after its tile's depth burst, a stricter reading
than the specification's.

``top-hint_reg_race`` sees a queued frame's MARGIN only in the second frame
of each pair, whose counters are the last read, and cannot place a STALE
event exactly in an accept cycle. A STALE event in the same cycle as its
clearing write is tested by the job unit's testbench
(``unit-job_queue-1``) and not at the top level. ``top-hint_overlap`` runs
on the empty scene, where hints cannot change the image, and its expected
hint surface of zeros follows from the specification rather than from a
model file. ``top-reset_hint_frame`` slows its hint reads to 1,000 to 1,200
cycles, because at 250 to 300 cycles the reader had fetched every hint of
its 4x4-tile frame before the first MLP request.

No test asserts that content appearing in front of a hint is found within
``4 D`` pixels of motion and ``2^REFRESH`` frames. The pose sequences are
compared with the model only. ALPHA_FLOOR at exactly a sample's x is tested
in the model alone. The cycles a work tile of ``unit-hint-rates`` are
printed and have no limit. ``top-hint_perf_tiles`` bounds PERF_TILES from
above while the frame runs, because the specification gives no counting
latency. The hint reader and the ray generator walk the work tiles with
copies of one walk, and no check compares their orders.

Proposal pass
~~~~~~~~~~~~~

The frames with the proposal pass on are compared below with the same
frames without it (``make top-proposal_figures``, commit 212bae5, whose RTL
is that of cdd1d82, machine loaded by other runs). The content frame is the 256x256 frame of
Performance, and the soft medium is the 32x32 frame of a medium in front of
a wall. Samples are given a ray over every ray of the frame, hits and
misses.

=====================================  ========  =======  ============  =====  =======
frame                                  proposal  main     frame cycles  issue  squash
=====================================  ========  =======  ============  =====  =======
content, without                       0         2.381    180,559       0.926  3.09%
content, P 2, WMIN 0x0400              0.803     1.342    165,876       0.915  0.05%
content, P 3, WMIN 0x1000              0.516     1.228    139,773       0.896  1.31%
soft medium, without                   0         45.24    48,541        0.965  7.37%
soft medium, P 2, WMIN 0x0400          8.0       21.34    31,223        0.978  0%
soft medium, P 3, WMIN 0x1000          8.0       12.59    22,070        0.978  0%
=====================================  ========  =======  ============  =====  =======

Issue is the encoder issue fraction after fill, PERF_ENC_ISSUE over
PERF_ENC_WINDOW, and squash the squashed share of the samples issued. The
content frame at P 3 and WMIN 0x1000 issues on 0.896 of its cycles, below
the 0.90 aimed at. At commit 490a6c3, before the marcher jumped to the next
interval after an anchor and to the next main point, the same frame issued
on 0.877 of its cycles, its lanes walked 154,000 grid points each against
116,000 without the pass, and they were held by their sample credits on
about 25,000 cycles against 73,000. With the jumps a lane walks 102,000
points and is held on 50,000 cycles. The marcher still tests one grid point
a step, and the tests of several grid points of an interval in one step
that the architecture names are not built. The lane counters of each frame
are printed by the same target.

The float64 model agrees with the bit-accurate model within 2^-8 on 99.979%
of the pixels of the content frame at P 1 and WMIN 0x0400 (14 misses),
99.982% at P 2 and WMIN 0x0100 (12) and 99.985% at P 3 and WMIN 0x0040
(10), and on every pixel of the soft medium at the same settings (``make
model-proposal``). Every miss lies at a weight within rounding of a bound
W 2^m, where the two models choose different codes. With WMIN zero at every
P, the content frame and the soft medium equal the frames without the pass
bit for bit in color, depth and hints (``top-proposal_wmin0``,
``top-proposal_wmin0_soft`` and the model's long tests). With WMIN above zero
they differ from them as the pass intends. At the settings of ``make
model-proposal``, 85% to 90% of the content frame's pixels lie within 2^-8
of the frame without the pass, and on the soft medium at P 1 and P 2 no ray
terminates, because the pass stops once T_P falls below W, which lies above
T_THRESH there.

Limits of the proposal tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every proposal test ran once on its own seed. The thirteen top-level tests
passed at commit 490a6c3, before the marcher's jumps. At 212bae5, whose RTL
is that of cdd1d82, seven of them passed again in the regression run below
and ``proposal_small`` in the CI run, and ``proposal_wmin0``,
``proposal_wmin_max``, ``proposal_corners``, ``reset_proposal`` and
``queue_versions_proposal`` were not run to their end. The ray table's
proof assumes the pass off, so the pass order and its counts are checked by
the ray table's assertions and the unit and top-level tests only. The ray
table's unit testbench hands back random T_P and codes in place of the
compositor's arithmetic, which ``unit-compositor-*`` checks alone. Thin
sheets (``top-proposal_sheets``) are compared with the model and not
counted by offset. The lane counters of random codes in the marcher's unit
test are drawn per request, so two versions of the marcher see different
codes and their figures are compared only roughly.

Segment round trip
------------------

The parts of a segment's round trip on the content frame, from the
testbench's probe in the log of ``top-frame_content`` (commit not
recorded), are in cycles (mean): continuation request queue 181,
first-segment request queue 3,219, walk 380, bin dwell 80, encoder and issue
27, MLP 160, reorder wait 76, compositor 26, hand-back to next request 5.

Segment policy
--------------

The reset values of the segment policy were compared on three frames with
the early close in place (commit not recorded). Each variant changed the
reset constants of the registers and of the model in a copy of the tree and
ran ``top-frame_content``, ``top-frame_content_b`` and ``top-frame_sparse``
there. Each cell gives the encoder issue fraction after fill and the
squashed share of emitted samples. The sparse frame squashed none in every
run.

==========  ==========  ===============  =============  ===========  ============
SEG_TABLE0  SEG_TABLE1  CONTACT          content frame  second seed  sparse frame
==========  ==========  ===============  =============  ===========  ============
0x13578882  0x86428318  7 (reset, kept)  0.918, 3.1%    0.864, 1.2%  0.659
0x13578882  0x86428318  4                0.923, 2.6%    0.850, 1.3%  0.512
0x13578882  0x86428318  0                0.923, 2.1%    0.859, 0.9%  0.659
0x13578888  0x86428318  7                0.919, 3.1%    0.859, 1.2%  0.659
0x13578882  0x88888318  7                0.906, 5.9%    0.857, 2.7%  0.659
0x88888888  0x44446666  7                0.928, 2.4%    0.861, 1.6%  0.659
0x88888888  0x44446666  0                0.920, 3.2%    0.860, 2.0%  0.659
0x88888888  0x22224444  7                0.929, 1.0%    0.853, 0.6%  0.659
0x44444444  0x44444444  4                0.922, 3.2%    0.858, 2.0%  0.489
0x88888888  0x88888888  0                0.908, 5.7%    0.854, 2.5%  0.659
==========  ==========  ===============  =============  ===========  ============

The reset values give the best second seed and the best sparse frame and
keep the content frame above 0.90, so they were kept. The last row ran with
the model still at the reset policy, so its frame tests failed their segment
count check while the images matched. Every other run passed. No variant
reached 0.90 on the second seed. The spread between variants (0.850 to
0.864 on the second seed, 0.908 to 0.929 on the content frame) is of the
order of the change that any schedule change brings, so the ranking is
weak.

Check runs
----------

Run times
~~~~~~~~~

The CI runs were made from a clean clone with an empty HOME. The run at
64049ee had two cores (``taskset -c 0,1``) with the other cores idle, and
meets both the CI limit of 45 minutes on two cores and the 30 minutes
aimed at. The run at 9107492 had four cores (``taskset -c 4-7``) while three
of the regression's simulations ran on the others. The time of each stage
was not recorded.

Before the proposal pass landed, the regression's top-level tests that the
CI set leaves out ran on commit 212bae5, whose RTL is that of cdd1d82, six
at a time on four cores beside the CI run (``make -k -j6`` of their
``.pass`` targets): 51 of the 74 passed and none failed. The other 23 were
stopped before their end to leave the machine to the landing: the hint
tests ``hint_pose``, ``hint_pose_30``, ``hint_pose_100``, ``hint_fixed``,
``hint_fixed_floor``, ``hint_fixed_medium``, ``hint_fov_switch``,
``hint_empty``, ``hint_edges_size``, ``hint_edges``, ``reset_hint_frame``,
``queue_versions_hint``, ``hint_write_error``, ``hint_reg_race``,
``hint_base_shadow``, ``hint_stale_mid_read``, ``hint_read_error_wide`` and
``hint_perf_tiles``, and the five proposal tests named under Limits of the
proposal tests. The split hint tests of the coverage set passed at f42fc8e,
before the proposal pass, and were not run again. The rest of ``make
regress`` (coverage, assertion probes, the cover runs of the proofs and the
equivalence proofs of the mutant rows) was not run with the proposal pass.

With the one-hot write decode, the regression's simulations ran on commit
75b556d with three jobs on eight cores beside the router and other jobs
(57 minutes): every unit test, the model tests with the long hint
sequences, and all 119 top-level tests (``top-hint_empty`` as its known
failure alone, on its listed rate bound) passed, and so did ``make
test-verilator`` (the Verilator build with ``reg_access``), ``make
model-misses`` and ``make formal`` (the four proofs by induction and their
cover runs). ``make assert-probes`` fired 99 of its 100 rows and failed on
p18 alone, as before. The CI run at 9107492 came from a clean clone with an
empty HOME on four cores while three of the regression's simulations ran.
The commits after it change documents only. Coverage and the equivalence
proofs of the mutant rows were not run with the port reset or the one-hot
write decode.

Since e65a152 the CI set leaves three tests to the regression, each of
whose cases a CI test with a frame no larger takes: ``frame_orders``
(reordered returns by ``frame_small``, the latency ends by
``mlp_fixed256`` and ``mlp_latency_one``, rays ended on a segment's first
and last sample by ``bin_stall`` and ``term_last``), ``term_inf`` and
``term_nan`` (``frame_specials`` on the same 2x2 frame). ``proposal_small``
joined it as the test with the smallest frame that takes the proposal pass.
Fifteen mutant rows moved to faster tests, listed under Mutants. Estimated
from timings on a loaded machine, the moves take about 350 s from the CI on
two cores. The regression on two cores ran from a
clean clone under ``taskset -c 0,1``. Both regression runs predate the INT8
and hint tests, which took the list from 67 to 100 top-level tests, and
the regression has not been timed since.

==========  =============================  =================  =============================  =======
run         command                        cores              time                           commit
==========  =============================  =================  =============================  =======
CI          ``.ci/run`` (``make -j8 ci``)  eight, four busy   942 s (16 minutes), passed     1464be6
CI          ``.ci/run`` (``make -j4 ci``)  four, others busy  989 s (16 minutes), passed     9107492
CI          ``.ci/run`` (``make -j2 ci``)  two, others idle   1,541 s (26 minutes), passed   64049ee
regression  ``make -j2 regress``           two                6,675 s (111 minutes), passed  c2576a9
regression  ``make -j4 regress``           four               3,829 s, passed                6a8bb01
==========  =============================  =================  =============================  =======

Two CI runs on loaded machines, at commits a8e6676 and d918599, were
stopped before their end after the simulator restarted a test at a slower level after an
internal fault (``top-frame_int8_mixed`` and ``top-queue_late_gaze``, then
``term_inf`` and ``term_last``). No other run has shown it.

The INT8 tests were timed one make target each, two at a time on a shared
machine, at commit d34e9f1. Alone, ``top-frame_int8_mixed`` took 39 s and
``top-int8_scale`` 63 s.

==========================  ==========  =========
make target                 set         wall time
==========================  ==========  =========
``top-frame_int8_mixed``    CI          34 s
``top-int8_scale``          CI          75 s
``top-frame_int8_content``  regression  180 s
``top-queue_int8_race``     regression  122 s
``top-queue_int8_scenes``   regression  62 s
``top-reset_int8_frame``    regression  62 s
``top-queue_versions``      regression  43 s
==========================  ==========  =========

Coverage
~~~~~~~~

The coverage set is now every top-level test of the list, with
``hint_fov_switch`` split into ``hint_fov_to_full`` and ``hint_full_to_fov``
and ``hint_reg_race`` into six tests that together run every race of the
original. Each piece passed in the simulator at commit f42fc8e: the two
directions in 973 s and 1,362 s, five race tests in 264 to 640 s and
``hint_reg_race_stale`` in 2,764 s, on a loaded machine. The figures of that
set were not taken. Under coverage the testbench runs at about 110 cycles a
second of processor time (``frame_small``: 46,100 cycles in 415 s with the
build of ``VL_OPT`` -O1, run alone), about nine times slower than the
simulator, and a third of that time goes to sampling values for the
assertions. Scaled from their simulator times, each ``hint_fov_*`` piece
would take about 100 minutes under coverage and ``hint_reg_race_stale``
about 150, so the whole list takes several hours, and a build at -O2 had not
finished compiling after 89 minutes. The miss is listed after two attempts
at the full set, with the figures of the former set below as its best.

The former set's ``make coverage`` ran on the tree of commit 19ae31a, before
the proposal pass, from a random start, four runs at a time, and its report
(``dv/coverage/report.py`` with the target's arguments) was taken once the
runs had ended. After the exclusions of ``dv/coverage/exclusions.txt``, each
with its reason, it gave the figures below, and it passed on the data of 40
of the 41 top-level runs of the final set and all 17 unit runs. Every run
that ended passed.

=================================  ======  ===========================
figure                             target  measured
=================================  ======  ===========================
lines                              90%     99.9% (4,664 of 4,667)
branches                           90%     99.8% (1,798 of 1,801)
cover points of the test plan      all     75 of 75, the 13 of the hints among them
=================================  ======  ===========================

``dv/coverage/known_misses.txt`` is empty. ``hint_fov_switch`` had not
ended after 73 minutes and is not in the figures. ``hint_reg_race`` is left
out of the set, because its twelve accept-cycle races had run a fifth of
their way after 68 minutes.

The lines not reached are two ``sequence`` declarations in the checks of
the FP16 adder and multiplier, which Verilator counts as lines, and the
default arm of the hint fetch's state case. The branches not reached are
DT = 0 in the reciprocal step and in the start stage's check, which only
the regression's ``top-hint_edges`` reaches. Of the design units' own cover
points, ``ftb_axi.both_readers_wait``, ``ftb_axi.three_readers_wait``,
``ftb_hint_reader_fetch.buffer_wait`` and
``ftb_raygen.partial_outside_bundle`` were not reached. They are reported
only.

A run under coverage takes 5 to 70 minutes on a loaded machine, most of it
in the scene load and, for the hint tests, in their sweeps. The coverage
set does not fit the CI time (Top-level testbench, Coverage), so coverage
is measured by ``make regress`` and not by the CI.

Formal proofs
~~~~~~~~~~~~~

``make formal`` proves the ordering, ownership and age rules unbounded, by
k-induction at the small sizes, for the tag manager (induction length 4),
the compositor (4), the binner (3) and the ray table (3), each with its
cover run. The proofs and the cover runs (``make formal``) passed at commit
75b556d, with the one-hot write decode, in 99 s for the eight tasks six at
a time on a machine shared with other jobs, and the proofs (``make
formal-prove``) in the CI run of commit 9107492 (Run times). Each
assumption a harness makes of a neighbor is an assertion of that neighbor's
harness, or is listed in the Foulard-TBR architecture (Formal proofs) with
its status.

The proofs hold at the small sizes only (8 slots, 2-sample segments,
4 compositor contexts, 4 bins of 4 samples, age limit 4), with the
compositor's transmittance cut free, the binner followed through one chosen
brick, the ray table's segment table entries at 1 or 2, and reset in the
first cycle only. The ray table proof covers slot ownership and counts, not
accumulator data.

The marcher is in no harness, so the rules the proofs assume of it (one
segment end per request with a count at most the requested length, each
sample reaching the tag manager once) are checked only in simulation
(``end_of_request``, ``sample_once``, ``squash_once``). That the return
buffer answers a read two cycles later with its valid bits, and that the
MLP answers only tags it holds, are assumed and not proved.

Mutants
~~~~~~~

The mutants are the deliberate test bugs of ``dv/mutants/mutants.tsv``. The
last full run of ``make mutants``, in the CI run of commit 9107492, gave the
figures below, with every unmutated test passing.

=====================================  ==========================
rows                                   result
=====================================  ==========================
all rows                               96 of 102 killed
m12, m24                               survived, waived
m42, m61, m73, m84                     survived, replaced and proved by ``make mutants-equiv``
m56, m63, m79                          killed, replaced and proved by ``make mutants-equiv``
=====================================  ==========================

Fifteen rows have moved to faster tests, each after its new test was seen
to kill it on a copy (``dv/mutants/run.sh`` with the row ids): m13, m16,
m22, m25 and m50 to ``unit-job_queue-1``, m30 to ``unit-job_loader``, m07
from ``top-small`` to ``top-regs``, m31 and m32 to ``unit-binner-small``
and m93 to m98 to ``unit-hint-1``. m108 stays on ``top-regs``, because both
job queue testbenches let it survive, and m24 on ``top-small``, because a
waived row cannot be seen to be killed. Row m54 left the table when its
line was split to carry the MLP head bit, and row m11 when the ray table
lane's write came to select its slot by the one-hot groups, with m111
drawn from the lane's file in its place. Apart from m111, no rows have
been drawn from the files that the proposal pass changed.

The waivers are m12 and m24, the two that the mutation rule allows. A
replaced row is an equivalent row kept in the table beside a later row
drawn from its own file (Mutation check, Replaced rows), and it is accepted
by its proof without a waiver. If the four replaced rows that survive
counted as waivers, the check would hold six against two. m56, m63 and m79
are killed only through the simulator's two-state run, which puts a write
past the top of a packed array into element 0 instead of dropping it, and
their tests pass in four states.

Rows m36 to m41 and m87 to m92 were chosen, for foveated ray generation
and for INT8 feature tables, rather than drawn. The draws hit no rounding
step of the FP16 units and no constant of the ray table's finalize.

``make mutants-equiv`` proves the waived and replaced rows with eqy, each
partition by ABC's PDR through SymbiYosys, and counts a row as proved only
when eqy passes every partition. eqy's SAT strategy is not used, because it
passed a copy of m24 that is not equivalent. The last full run, at commit
894ac1c on a loaded machine, proved m12 (322 s), m42, m56 (327 s), m61,
m63, m73, m79 and m84, each in 26 to 80 s otherwise, and each job file
failed on a copy mutated into a design that is not equivalent. m24 failed
there on the AXI unit's hint read data, which the unit drives from its read
data register, so the row differs at that port in cycles without a read
valid. Its proof now compares that port under its valid
(``ftb_equiv_axi.sv``), as m12's compares the compositor's read tag,
because the hint reader writes its beat buffer only under the valid, and
it passed alone afterwards (``dv/mutants/equiv.sh m24``, 529 s, commit not
recorded). m24 is proved with the AXI read buffers at 2 beats, because at
full size its 607 partitions did not finish in 25 minutes. The whole run
takes about 20 minutes, so it runs in ``make regress`` and not in the CI.

Assertion probes
~~~~~~~~~~~~~~~~

``make assert-probes`` applies the deliberate test bugs of
``dv/tests/cases/ftb_assert_probes.tsv``. At commit 75b556d, three at a
time on a shared machine in 259 s, every test passed unchanged and 99 of
its 100 rows fired their assertion, all but p18, which failed as described
below.
At commit 323bf0d, two at a time
on two cores, it ran 72 rows with each test passing unchanged, and 71 fired
their assertion, among them the 17 port rules of ``ftb_top`` (p01 to p17).
p18, a reset synchronizer that never releases its flop chain, made
``top-reset_frame`` fail on 20 other assertions, which stop the run, before
``low_in_release`` fired, so the make target failed. Rows p90 to p115, for
the older checks of the hint reader, the start stage and the step divider,
were added afterwards and fired when run on their own
(``dv/mutants/probes.sh p90 ... p115``, commit 4cf5e99), and so did p116 and
p117, for the synchronizer's port reset (``dv/mutants/probes.sh p116 p117``,
commit c86fcee).

The rows p12, p22, p25, p39, p40, p42, p43 and p47 name a check that
several modules share, and the script takes the name from any of them. The
``*_known`` checks of the hint reader cannot fire in the simulator's
two-state start, in which the module under test holds no X, and
``nothing_unread`` of the reader has no row, because no one-line fault
reaches it. Of the 58 RTL files with checks, the faults of the table lie in
33. No row places its fault in the marcher, binner, encoder, feature store,
exp2 unit, FIFO, ray table and its lanes and finalize, tag manager's drain
and slots, the job unit and its loader, queue and counters, the writeback's
top, the ray generator's rate unit, ``ftb_top`` itself (its port rules are
fired by faults in the units) or the AXI buffers, and no run has been made
to find which of their checks the other rows fire.

Limits of the top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the one-brick frame every bin closes early. ``top-frame_onebrick``
checks that the bins closed hold every sample at 32 a bin at most, that at
least one closes early, and that the age closes fit one open bin at a time.

PERF_SEGMENTS and PERF_EMITTED = PERF_COMPOSITED + PERF_SQUASHED are exact
only for a frame started with the engine idle, and are checked only on such
frames. An event in the cycle before an accepted frame start is counted in
neither frame.

Some outcomes stated in the Foulard-TBR interface specification (Concurrent
events) are not tested at the top level, because no port can place the
cycle. These are a counter event in the cycle before a frame start, a sample
meeting its bin's age limit, a pending load reading SCENE_BASE in its start
cycle, and DQ_BASE or DQ_SIZE writes at a frame's end.

The cycle sweeps (``start_at_frame_end``, ``start_at_load_end``,
``halt_disable_race``, ``ring_write_at_frame_end``) measure the delay to the
event once and assume it in every step. ``queue_stop_race`` answers its
descriptor fetch with fixed gaps, because its sweep needs the frame start on
a fixed cycle. ``load_after_done`` and ``load_pending_requests`` retry up to
six frames to get one that ends with the engine still busy.

Reads of different AXI IDs overlap only while a descriptor fetch runs beside
a scene load, which ``queue_drop_bad`` and ``queue_load_waits`` provoke.
Every test prints its overlap count.

``reset_dead`` takes a request as one of a terminated ray from the MLP
model's own record, not from inside the block.

``lane_walk`` cannot see lane 0's request queue fill at the ports. It shows
102 lane-0 hit rays against the lane's threads while slots are free, and
every ray taken long before lane 0 has walked them.

End of a scene load
~~~~~~~~~~~~~~~~~~~

A scene load must report done only once its last feature write has landed.
``top-start_after_load`` renders a frame whose first work tile reads the
load's last beat, and fails its image check when the frame reads the stale
beat, but the frame's first feature read comes 174 cycles after that write
lands. In copies whose feature store landed every write K cycles late, the
test passed up to K = 173 and failed from 174 on the store's
read-during-write assertion (from 256 on the image as well), and
``unit-job_loader`` failed at K = 1. At the top level, therefore, only the
assertion and the pipeline's own latency hold the load's end behind the
frame.

The loader models the feature store's one-cycle copy stage to know when its
last write has landed, because no port of the store reports it. If that
stage changed, the job unit's assertion that no write is pending at a frame
start would not notice. The store's own read-during-write assertion and the
loader's unit test, which uses the real store, would.

Synthesis
---------

Units alone
~~~~~~~~~~~

Each unit was synthesized alone at the slow corner (``make synth
SYNTH_TOP=<unit>``) with the 2,083 ps clock and synthesis aiming at 93% of
it. The worst slack is that of the report before buffering, and the layout
estimate that of synthesis for the layout. Figures of runs on one tree
differ by up to about 100 ps from run to run. The runs at commits 8da7e36
and 20bcee6 used three threads, two runs at a time on a machine loaded by
other jobs, and took 5 s (AXI memory unit) to 75 s (ray table). The runs at
commit 328f7b3 used two threads. The RTL of the ray generator, hint reader,
AXI memory unit and job unit is the same at 8da7e36 and 20bcee6 apart from
assertions, which synthesis ignores.

========================  ================  ====================  =======  =======  ===========  ============
unit                      worst slack (ps)  layout estimate (ps)  cells    flops    area (um^2)  commit
========================  ================  ====================  =======  =======  ===========  ============
ray generator             +18.2             met, +174             229,911  49,159   38,886       8da7e36
hint reader               +15.7             met, +149             50,977   11,803   9,334        8da7e36
ray table                 -7.0              met, +149             195,861  51,052   53,563       20bcee6
marcher                   -107.3            met, +183             549,682  137,482  184,037      not recorded
binner                    +29.3             met, +149             21,841   5,731    16,660       not recorded
encoder                   +8.8              met, +148             694,057  122,409  96,205       328f7b3
level engine (one of 16)  +74.2             met, +191             39,647   6,433    5,349        328f7b3
feature store             +768.4            met, +618             27,469   8,640    433,323      not recorded
tag manager               +39.1             met, +156             326,995  40,939   81,536       not recorded
compositor                +12.5             met, +146             23,673   4,700    3,655        20bcee6
writeback                 +126.8            met, +165             26,643   7,350    12,885       20bcee6
AXI memory unit           +115.3            met, +147             8,882    2,669    5,473        8da7e36
job unit                  +121.0            met, +148             25,027   6,701    4,120        8da7e36
========================  ================  ====================  =======  =======  ===========  ============

The feature store's area includes its 128 macros, and the hint reader's its
beat buffer of 256 x 256 bits in eight register-file macros. Hint reading
does not change the RTL of the marcher, binner, encoder, level engine,
feature store and tag manager, so they were not run again for it.

==================================  ================================================================
unit                                worst path before buffering
==================================  ================================================================
ray generator                       a Newton step of a lane's reciprocal square root (``a_m_q`` to
                                    ``b_q``)
hint reader                         the filter's vertical pass (``v1_q`` to ``v2_q``)
ray table                           the background color of ``cfg_i`` into ``bg_rgba_q``, from an
                                    input port
marcher                             ``span_q`` to ``landing_q`` in a walker's skip
encoder                             a pair sum's ``sum_q`` into ``sum_pair_q`` in an engine's tree
                                    of corner products
level engine                        a pair sum's ``sum_q`` into ``sum_pair_q`` in the tree of corner
                                    products
compositor                          ``x_q`` to the exp2 product ``prod_q``
writeback                           ``aw_state_q`` to ``aw_q`` in the drain
AXI memory unit                     ``desc_r_ready_i`` into the descriptor buffer
job unit                            a performance counter's increment (``count_q``)
binner, feature store, tag manager  not recorded
==================================  ================================================================

The layout estimate ends in the overlap check of the hint surfaces
(``desc_q`` to ``hint_near_q``) in the job unit, at ``scene_ar_ready_o``
from ``scene_ar_i`` in the AXI memory unit, and at ``out_o`` from the read
pointer of its feature buffer in the encoder.

In the ray generator alone the start stages' worst path reads +56.1 ps (lane
0's ``recip_q`` into lane 2's ``gap_piece_q``), the step divider's
+225.9 ps and the paths from ``ray_ready_i`` +801.7 ps or more. Its slab
test reads +79.1 ps (``ta_low_q`` to ``near_tb_q``) and the extent product
+155.6 ps (into ``extent_low_q``), both taken outside the make targets by
timing the same netlist again with the report restricted to the slab
test's registers. Of its 49,159 flops, 35,972 are in the four lanes, 3,545
in the four start stages and 3,821 in the 16-entry start queue.

With INT8 levels the level engines take 27 stages. Before INT8 levels
(commit 538ee93) the encoder had 629,870 cells and 112,446 flops and the
level engine 36,548 cells and 5,930 flops. Of the encoder's 9,963 added
flops, 8,048 are in the 16 engines (503 each), 1,729 in the output buffer,
now split in two, and 186 in the encoder's own stages.

The ray table's port path starts at the background color of ``cfg_i``,
with its 625 ps input delay, and the marcher's path at the selected span of
a walker's skip. Each passes an unbuffered inverter with about two dozen
loads (23 in the marcher). The marcher's row, with its lane and skip
products in shared modules, gave the same figures as the RTL before that
change, and its best figure, +7.4 ps in an earlier run, was not reproduced
on either. Synthesis trades any spare time for area once the layout
estimate meets the clock, so these figures float near zero from run to run.
A register copied to cut its fan-out does not survive synthesis unless the
copy holds a different value. The marcher keeps its thread state in flops,
because each array is below the RAM wrappers' macro threshold and two
pipeline stages read different threads in the same cycle.

Whole design
~~~~~~~~~~~~

``make synth`` at commit e2efbce, whose RTL is that of 20bcee6, ran for
8.4 minutes on four threads with the machine loaded by other jobs
(15.1 minutes of processor time, 5.8 GiB at peak). The whole design has
2,168,819 cells, 447,992 flops, 938,188 um^2 and 550 macros (128 feature
banks, 32 occupancy memories and 390 register files). Its layout estimate
meets the clock with 31 ps to spare, its latest path in a slab test of the
ray generator (``ta_high_q`` to ``near_tb_q``, a carry chain of about 30
full adders). The worst path ending in each unit before buffering is given
below. The total negative slack is -48,696 ps.

===============  ================  =================================================================
unit             worst slack (ps)  path
===============  ================  =================================================================
ray table        -88.3             the compositor's ``acc_wr_q`` (a slot bit) to a lane's ``band_q``
marcher          -17.1             a ray table lane's output FIFO read pointer to a lane's
                                   ``fetch_slot_q``
ray generator    -8.5              ``rot_q`` to ``piece_q`` in a lane's camera rotation
compositor       +28.3             ``l1_atten_q`` to ``l2_low_q``
encoder          +57.9             a quad sum of an engine's tree into an adder's ``smaller_q``
hint reader      +65.3             the filter's vertical pass (``v1_q`` to ``v2_q``)
job unit         +143.6            ``cons_q`` to ``ar_entry_q``
binner           +215.7            ``rd_addr_q`` to the read address of its store
tag manager      +278.0            ``handback_next_q`` to a slot's ``wake_q``
writeback        +356.2            a stride register to the drain's ``prep_num_q``
AXI memory unit  +604.5            ``m_axi_awready_i`` to the write address slice
feature store    +1,101.4          ``write_q`` to a bank's ``row_q``
===============  ================  =================================================================

The ray table's path starts at a slot bit of the compositor's accumulator
write, which reaches the write decoders of all four lanes through one
unbuffered inverter with 42 loads and 2.6 ns of slew before buffering. The
marcher's path ends behind a gate of the ray table's output FIFO that
drives 23 loads. The writeback's path starts at the hint reader's stride
register, which synthesis shares with the drain's own register of the same
value.

The figure of 0 ps or more before buffering is missed, and the three
negative paths of the table were not changed. The best recorded, -28.9 ps
in the ray generator at commit c2576a9, was before INT8 levels and hint
reading. At commit 328f7b3, before hint reading, the whole design had
2,075,669 cells, 425,839 flops, 920,425 um^2 and 534 macros, its estimate
met the clock by 152 ps on the same slab path, and its worst path before
buffering was the ray generator's extent product at -160.0 ps. That
product, since split into a nibble and a top-bit select, now reads
+141.0 ps (into ``extent_low_q``), and the slab test's worst path reads
-5.7 ps (``near_neg_q`` to ``lo_q``). Both were taken outside the make
targets by timing the same netlist again with the report restricted to the
slab test's registers. That timing also took in the reset tree, which
synthesis leaves out, so its worst slack over the whole design is not that
of the run.

Synthesis checks its own steps. For the whole design it proved the
hierarchy, arithmetic, cells and netlist but only simulated a few of its
word, register and logic steps. No equivalence check of the whole netlist
was run.

With the proposal pass
~~~~~~~~~~~~~~~~~~~~~~

The units that the proposal pass changed, and the whole design, were
synthesized and laid out again at commit b2f2177 on a machine shared with
other jobs (load 7.5 to 28, four threads a synthesis, two cores a layout).
Every unit and the whole design meet 2,083 ps in the layout estimate. Before
buffering, the whole design reads -550.1 ps: the compositor's write slot
bits reach 46 loads through one inverter, the ray table's per-slot decode of
the pass state and the codes RAM's write enable among them, and synthesis
merges that register with the hand-back's, so the tag manager's
``handback_hit`` reads -332.2 ps on the same net. The one-hot write decode
(below) removed that net.

==================  =========  =======  ===========  ================  ===============
synthesis           cells      flops    area (um^2)  before buffering  layout estimate
==================  =========  =======  ===========  ================  ===============
``ftb_marcher``     608,809    150,382  197,151      -46.6 ps          met by 49 ps
``ftb_raytable``    252,206    62,253   64,242       -204.7 ps         met by 153 ps
``ftb_compositor``  27,541     5,595    4,202        +36.8 ps          met by 151 ps
``ftb_job``         25,752     6,824    4,208        +156.7 ps         met by 179 ps
``ftb_top``         2,226,010  466,443  957,307      -550.1 ps         met by 151 ps
==================  =========  =======  ===========  ================  ===============

The units were run by ``make SYNTH_TOP=<unit> synth`` and the whole design
by ``make synth`` (24.2 minutes, 7.3 GB at peak, 574 macros with 414
register files). The marcher's estimate runs from the registered DT through
the skip's subtraction of dt, a ripple of about 23 full adders that the
pass did not change, and the ray table's worst path before buffering is a
port path into ``bg_rgba_q`` whose RTL is unchanged.

Each layout below (``make layouts LAYOUT_SET=NAME``) routed every net with
no router DRC violation, met setup, hold and transition at WC and BC, and
its routed netlist was proved equal to its RTL (``make equiv-NAME``).

==============  =======  ==================  =================  =========
layout          cells    setup WC / BC (ps)  hold WC / BC (ps)  run (min)
==============  =======  ==================  =================  =========
compositor      35,673   +153.6 / +1,003.7   +95.1 / +54.3      9.2
marcher_walk_4  77,639   +140.6 / +465.3     +84.5 / +46.6      8.7
raytable_lane   86,328   +57.2 / +394.0      +88.8 / +43.9      17.9
raytable_8      91,047   +367.6 / +605.1     +70.8 / +42.0      9.8
raygen          294,643  +145.0 / +591.3     +79.0 / +44.6      28.1
raygen_lane     54,446   +109.8 / +878.4     +101.4 / +53.4     7.0
tagmgr_64       35,865   +461.2 / +951.3     +98.9 / +55.1      6.3
job             39,109   +267.1 / +1,036.4   +99.5 / +54.9      5.8
==============  =======  ==================  =================  =========

The netlist of that ``make synth`` passed ``make gate
GATE_TEST=proposal_small`` (two frames with the pass on, 20 minutes, every
frame and counter as in the RTL run) and ``make gate-reset``. No frame with
the pass on and INT8 levels has run on a netlist, because no short test
holds one.

With the port reset
~~~~~~~~~~~~~~~~~~~

The registers that drive ports in reset moved to the synchronizer's second
last stage at commit c86fcee (Foulard-TBR architecture, Shared pieces). The
whole design was synthesized again on that RTL (``make synth``, six threads,
on a machine shared with other jobs). It has 2,225,044 cells, 466,444 flops
and 957,268 um^2, its layout estimate meets the clock by 153 ps, and before
buffering it reads -781.4 ps on the net of the compositor's write slot bits
that the Whole design and With the proposal pass sections describe
(-550.1 ps on the run of the unchanged RTL at commit 9e99b81 the same day).
The port reset does not touch that net. In both runs the slot bit drives
one INVx1 with 46 loads (1,450 ps), and the two differ behind it, in how
synthesis split the decode that the tag manager's hand-back compares and
the ray table's write decoders share: at 9e99b81 two AND2 gates (8 and 21
loads) on to a lane's codes RAM write enable, here an AND2, a NAND2, an
inverter with 29 loads and a BUFx24 with 215 on to a lane's
``codes_any_q``. Any change elsewhere in the netlist can move that split.
Both figures were taken by ``make synth``, the one of 9e99b81 again at
commit 9e99b81 on the day of the one-hot write decode, with the same result.
In its netlist the port reset net has 205 clear pins and the engine's
70,810 clear and preset pins.

The two layouts whose RTL changed were run again at commit 1f42196 (``make
layouts LAYOUT_SET=NAME``, one at a time on a shared machine). Each routed
every net with no router DRC violation, met setup, hold and transition at
WC and BC, and was proved equal to its RTL.

=========  =======  ======  ===========  ===========  =============  ==================  =================  =============================  =========
layout     cells    macros  area (um^2)  utilization  hold buffers   setup WC / BC (ps)  hold WC / BC (ps)  transition slack WC / BC (ps)  run (min)
=========  =======  ======  ===========  ===========  =============  ==================  =================  =============================  =========
job        39,017   0       5,243        49.8%        8,184 (21.0%)  +274.4 / +1,015.4   +100.1 / +55.3     +124.4 / +216.3                2.2 / 0.2
tagmgr_64  35,587   8       6,735        45.9%        6,795 (19.1%)  +417.2 / +928.6     +108.4 / +55.7     +103.3 / +217.2                2.6 / 0.1
=========  =======  ======  ===========  ===========  =============  ==================  =================  =============================  =========

The netlist of that synthesis passed ``make gate GATE_TEST=reg_access``
(21 s), ``make gate-reset`` (13 s) and ``make gate GATE_TEST=reset_frame``
(15 minutes, the reset with 173 MLP requests and an AXI write outstanding,
and the frame after it equal to the model).

With the one-hot write decode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compositor registers the slot of its hand-back and accumulator write
also as one-hot groups, which the tag manager and the ray table lanes
decode instead of the binary slot (Foulard-TBR architecture, Interfaces
between units), at commit 6cb18ae. ``make synth`` on that commit (six
threads, 3.9 minutes, 7.8 GB at peak, on a machine shared with other jobs)
gives the figures below. The worst path before buffering is now in the ray
generator, from one lane's ``offset_inv_q`` in the camera's coordinate
stage, which synthesis shares between lanes, through a ripple of about 20
full adders to another lane's ``piece_q``. The 192 registers of the groups
drive at most 35 loads each, and their worst paths have +1,042.6 ps
(``acc_wr_q`` to a lane's codes RAM write enable) and +1,617.6 ps
(``handback_q`` to ``handback_hit``), taken outside the make targets by
timing the same netlist again. The binary slot still drives the 46 address
and data pins of the RAMs and the terminate FIFO through one inverter and
meets before buffering.

===================  =========  =======  ===========  ================  ===============
synthesis            cells      flops    area (um^2)  before buffering  layout estimate
===================  =========  =======  ===========  ================  ===============
``ftb_compositor``   28,245     5,787    4,310        +55.6 ps          met by 154 ps
``ftb_raytable``     252,309    62,253   64,219       -100.2 ps         met by 149 ps
``ftb_tagmgr``       325,481    40,960   81,454       +7.5 ps           met by 160 ps
``ftb_top``          2,219,851  466,639  956,710      -96.5 ps          met by 165 ps
===================  =========  =======  ===========  ================  ===============

The ray table's worst path alone is the port path into ``bg_rgba_q``, whose
RTL did not change. In the whole design the worst path ending in each unit
before buffering reads as follows. The total negative slack is
-4,055.4 ps.

===============  ================  =================================================================
unit             worst slack (ps)  path
===============  ================  =================================================================
ray generator    -96.5             ``offset_inv_q`` to ``piece_q`` in the camera's coordinate stage
marcher          -77.9             a walker's ``dec_valid_q`` to its ``end_t_q``
compositor       -47.5             ``acc_token_q`` through the context select of the color and depth
                                   read-modify-write (a BUFx24 with 133 loads)
encoder          +25.8             an adder's ``sum_q`` into an engine's ``sum_quad_q``
ray table        +24.6             a binary slot bit to a lane's ``wr_index_q``
tag manager      +45.1             ``handback_next_q`` to a slot's ``wake_q``
hint reader      +47.6             the rate stage's ``square_q`` to ``d2_q``
writeback        +86.4             ``aw_state_q`` to ``aw_q`` in the drain
job unit         +97.9             ``desc_q`` to ``hint_near_q``
binner           +168.2            ``oldest_q`` to ``free_count_q``
AXI memory unit  +509.6            ``m_axi_awready_i`` to the write address slice
feature store    +1,090.2          the loader's ``feat_valid_q`` to a level's ``write_data_q``
===============  ================  =================================================================

The four layouts whose RTL changed were run again on 6cb18ae (``make
layouts LAYOUT_SET=NAME``, one at a time). Each routed every net with no
router DRC violation, met setup, hold and transition at WC and BC, and was
proved equal to its RTL (``make equiv-NAME``).

=============  =======  ======  ===========  ===========  ==============  ==================  =================  =============================  =========
layout         cells    macros  area (um^2)  utilization  hold buffers    setup WC / BC (ps)  hold WC / BC (ps)  transition slack WC / BC (ps)  run (min)
=============  =======  ======  ===========  ===========  ==============  ==================  =================  =============================  =========
compositor     36,772   0       5,057        48.0%        6,855 (18.6%)   +110.9 / +1,009.2   +97.5 / +54.4      +123.8 / +213.5                2.6 / 0.2
raytable_lane  91,294   20      17,126       46.8%        23,276 (25.5%)  +78.2 / +418.3      +113.2 / +57.7     +111.7 / +213.4                3.9 / 0.7
raytable_8     90,542   0       11,060       53.5%        28,398 (31.4%)  +339.6 / +594.7     +76.5 / +42.2      +110.1 / +218.0                2.9 / 0.2
tagmgr_64      35,391   8       6,709        45.8%        6,650 (18.8%)   +439.9 / +940.2     +102.4 / +55.6     +119.7 / +216.9                2.2 / 0.1
=============  =======  ======  ===========  ===========  ==============  ==================  =================  =============================  =========

The netlist of that ``make synth`` passed ``make gate-reset`` (8 s),
``make gate GATE_TEST=reg_access`` (16 s) and ``make gate
GATE_TEST=proposal_small`` (5.5 minutes, both frames' color, depth and
proposal counts as the model's).

Each changed unit was also proved equal to its RTL before the change, at
reduced sizes, with eqy (PDR engine) on wrappers that feed the new unit
the groups decoded from the valid and the binary slot, outside the make
targets and not kept in the tree: the ray table at 8, 16 and 32 slots, the
tag manager at 8 and 64 slots, and the compositor at its full size on
every output that it had before, with a proof by induction that its groups
match the slot and valid of its own outputs. The ray table proofs hold for
slots within the table, which the ray table's ``acc_wr_in_range``
assertion requires; a slot beyond it writes a wrapped index in the old
RTL and nothing in the new one.

Reset paths
-----------

``make reset-timing`` times the paths of the reset at full size, which
whole-design synthesis leaves out and the unit layouts time only at each
unit's own ``rst_ni``. It takes the netlist of ``make synth``, places it
coarsely in the router (a square die at 60% utilization, the 574 memories in
columns, global placement stopped at an overflow of 0.3, nothing legalized
or routed), buffers both reset nets and the other nets over their limits,
builds a clock tree and times WC and BC, each in a mode of its own with the
port clock following that corner's tree, under ``syn/layout.sdc`` with
``rst_ni`` timed and the clear and preset arcs of the registers on. It
reports the paths from ``rst_ni`` through the synchronizer and a register's
clear to every output that reset drives, the same outputs' data paths, and
recovery and removal at every clear and preset pin, and it fails on a
missing section, an unparsed line or a negative slack.

The run stands for a floorplan in which every port but ``clk_i`` lies in one
200 um stretch of one edge (the edge nearest the engine's reset root), with
the 205 registers of the port reset, the logic in front of each output and
the port reset's root placed beside those pins, and the root of the engine's
reset at the median of its 70,810 pins. The clock tree builder was asked for
a skew of 50 ps. Paths from ``rst_ni`` through a
clear into another register's data input are not reported, because that
register is held in reset by the same assertion or, having no reset, holds
nothing used before it is written after reset. The second rule was read in
the RTL for the register groups that a trace of the reset found feeding
reset registers, not for every register without reset. The recovery and removal of the
synchronizer's two last stages from ``rst_ni`` are cut, because both load
the first stage, which is still low in any cycle in which ``rst_ni``
releases them. Those of the first stage stay timed.

The run at commit 6cb18ae, on the netlist of ``make synth`` at that commit
(2,219,851 cells), met every check at both corners. It took 3.7 minutes at
WC and 1.0 at BC on eight cores beside other jobs, with 10.4 GB at peak.
Slacks are in ps.

===================  =======  =======  ===========  =======  =======  ===========
output               WC max   WC min   WC data max  BC max   BC min   BC data max
===================  =======  =======  ===========  =======  =======  ===========
``irq_o``            +44.6    +541.6   +930.6       +391.6   +253.1   +1,139.7
``m_axi_arvalid_o``  +133.2   +550.5   +1,063.0     +426.9   +261.3   +1,202.7
``m_axi_awvalid_o``  +129.6   +556.4   +978.8       +439.6   +250.3   +1,163.1
``m_axi_bready_o``   +302.6   +383.5   +1,094.4     +508.5   +181.9   +1,211.3
``m_axi_rready_o``   +325.0   +361.5   +1,117.9     +521.6   +169.2   +1,224.7
``m_axi_wvalid_o``   +192.4   +490.8   +1,080.0     +464.6   +224.3   +1,211.1
``mlp_req_head_o``   +212.2   +473.5   +1,122.4     +454.6   +235.1   +1,235.1
``mlp_req_tag_o``    +142.8   +386.4   +1,033.9     +428.1   +186.6   +1,190.3
``mlp_req_valid_o``  +274.0   +413.4   +1,117.3     +500.5   +190.7   +1,234.5
``prdata_o``         +153.8   +446.5   +1,020.8     +434.0   +219.4   +1,184.1
``pready_o``         +284.6   +401.6   +1,064.0     +501.1   +189.5   +1,200.4
``pslverr_o``        +232.7   +445.9   +1,010.2     +481.1   +204.3   +1,180.9
===================  =======  =======  ===========  =======  =======  ===========

=====================================  ========================================  ========  ========
check                                  worst endpoint                            WC        BC
=====================================  ========================================  ========  ========
recovery                               ``u_binner.brick_q[32][2]`` at WC,        +440.7    +1,026.1
                                       ``u_rst_sync.sync_q[0]`` at BC
removal                                ``u_tagmgr.req_tag_q[3]``                 +68.4     +27.1
engine's reset tree, release arrival   tree's part, earliest to latest           220-1470  116-844
port reset tree, release arrival       tree's part, earliest to latest           68-261    33-138
=====================================  ========================================  ========  ========

The engine's tree is 37 buffers deep with 4,294 buffers on 71,002 pins, and
the port reset's tree 6 deep with 18 buffers on 205 pins. The clock tree's
skew came to 140.6 ps at WC and 128.9 ps at BC (183 ps at WC in the run
before). The run before the one-hot write
decode, at commit 9835c0a on the netlist of commit c86fcee, also met every
check, with ``irq_o`` at +92.8 ps, recovery at +311.7 ps and removal at
+45.3 ps as the worst figures. On that run's ``mlp_req_valid_o`` at WC the
path took 44 ps of clock spread, 32 ps from the pin to the synchronizer,
96 ps in it, 139 ps in the port tree, 106 ps in the request register and
109 ps to the port, against the 783 ps that the port delays and the
uncertainty leave.

Before the port reset, on the netlist of commit 9e99b81, every output path
failed by 0.5 to 2.9 ns at both corners and recovery by 131 ps at WC, on a
die of 40% utilization with the pins placed for wire length: the path to
``mlp_req_valid_o`` crossed the die twice and passed the engine's tree of
71,015 pins (-1,678.7 ps at WC). With the port reset but without the pin
plan it still failed by 1.4 to 2.7 ns at WC, and with the pin plan and
without the cut of the last stages removal at ``u_rst_sync.port_q`` failed
by 128.7 ps at WC and 105.8 ps at BC.

The figures are those of a coarse placement with estimated wires and no
timing repair, not of a signed-off layout, and they hold only for the pin
plan above. The paths from the port registers, moved to the pins, back into
their units' logic were not reported. The whole design has not been laid
out (Layout, Pieces laid out).

Gate-level simulation
---------------------

The synthesized netlist runs in the simulator with the cell models and
without timing checks, so the gate-level tests check function and reset,
not timing. The netlist holds no assertions, so only the testbench's own
checks apply. The netlist of ``make synth`` at commit c2576a9 passed the
tests below, run by ``make gate GATE_TEST=NAME`` (``reg_access`` is the
default and ``reset_x`` is ``make gate-reset``) on a machine shared with
other jobs. Each frame test printed the same cycle counts, counters and
figures as its RTL run on the same commit.

=====================  ====================  ================  =====================================
test                   processor time (min)  wall clock (min)  content
=====================  ====================  ================  =====================================
``mlp_fixed256``       7.0                   17                scene load over AXI and one frame at
                                                               a fixed MLP latency of 256 cycles
``fov_cases``          16.8                  30                seven foveated and plain frames on
                                                               one scene
``frame_fov_content``  19.3                  19                the content frame at all three rates
                                                               (124,231 cycles)
``reg_access``         1.2                   2                 every register's reset value, writes
                                                               and error responses over APB
``reset_x``            0.4                   0.5               every control output known after
                                                               reset from an unknown state
=====================  ====================  ================  =====================================

Of the top-level tests only these four have run on a netlist. On the
netlist of commit e2474ec, ``make gate GATE_TEST=mlp_fixed256`` and ``make
gate-reset`` passed again. On the netlist of commit 328f7b3, with INT8
levels, ``make gate`` with its default ``reg_access`` and ``make
gate-reset`` passed. No INT8 frame and no hinted frame has run on a
netlist.

Layout
------

Flow and constraints
~~~~~~~~~~~~~~~~~~~~

Each unit is laid out alone with the stock OpenROAD flow on ASAP7, from one
``syn/config.mk`` and one ``syn/layout.sdc``, at the 2,083 ps clock, with
arrays over 4,096 bits as the platform's fakeram macros. Timing is signed
off at the slow (WC) and fast (BC) corners after extraction, each corner in
a mode of its own (``syn/corner_modes.tcl``). Every port has a minimum
(20 ps) and a maximum (625 ps) delay against a port clock that follows the
clock tree's earliest and latest arrival at that corner. Every pin is held
to the 320 ps transition limit of the ASAP7 cells, and every output drives
one BUFx2 input pin (0.577 fF) without the wire between the units, while
the inputs have ideal edges. M5 is blocked over each memory, so that the
router reaches its pins on M4 from the side.

``make pnr-NAME`` lays out one line of ``syn/layouts.txt`` and fails when a
net is unrouted, the router's check finds a DRC violation with the
blockages in or in the final layout, a slack is negative or a pin is over
its transition limit at either corner. ``make equiv-NAME`` proves the
routed netlist equal to its RTL, and ``make pnr`` runs every line.

Pieces laid out
~~~~~~~~~~~~~~~

The whole design (2.1 million cells) is past what the flow lays out here,
so a unit is laid out at full size where it fits and otherwise as the
piece that repeats. One level engine stands for the encoder, which is 16 of
them with a small input and output stage. The ray table is laid out as one
full lane and as the whole table at 8 slots, the marcher as one walker at
4 threads (its thread state scales with the thread count) and the tag
manager at 64 slots. The ray generator is laid out whole, and its row logic
and one lane alone. The hint reader is laid out whole. The whole marcher,
the whole encoder, the encoder's input and output stage and the marcher
lane's geometry and resume memories and request queue were not laid out.

Layouts
~~~~~~~

Every layout below routes every net with no router DRC violation, meets
setup, hold and the transition limit at both corners and is proved equal to
its RTL. Each was run as ``make layouts LAYOUT_SET=NAME`` on two cores, two
layouts at a time on a machine loaded by other jobs. The run times are of
the layout, its synthesis included, and of its equivalence proof. The RTL
at commit 354c2d6 is that of 8da7e36. Hint reading changed none of
raygen_row, marcher_walk_4, binner, feature_store, tagmgr_64 and
level_engine, apart from assertions in the ray generator's row logic, so
they were not laid out again. The level
engine gave the same figures at commits 8b74ddf and 328f7b3. The row
raytable is the whole ray table at 1,024 slots (``make layouts
LAYOUT_SET=raytable LAYOUT_UNIT=ftb_raytable``), which was not laid out
again after its accumulators gained the ray's front.

==============  =======  ======  ===========  ===========  ==============  =======  =================
layout          cells    macros  area (um^2)  utilization  hold buffers    commit   run times (min:s)
==============  =======  ======  ===========  ===========  ==============  =======  =================
job             38,309   0       5,154        49.9%        8,226 (21.5%)   354c2d6  10:01 / 0:47
compositor      30,433   0       4,238        47.6%        5,568 (18.3%)   20bcee6  7:48 / 0:21
level_engine    48,163   0       6,076        45.9%        7,576 (15.7%)   328f7b3  4:21 / 0:42
raygen          290,708  15      44,687       47.3%        70,968 (24.4%)  354c2d6  29:41 / 3:21
raygen_lane     54,446   0       7,716        47.6%        12,609 (23.2%)  354c2d6  9:44 / 0:52
raygen_row      9,185    0       1,303        48.4%        1,958 (21.3%)   c0a290f  not recorded
writeback       47,951   32      14,706       45.2%        14,463 (30.2%)  20bcee6  6:38 / 0:24
binner          37,672   48      18,060       32.0%        8,090 (21.5%)   ceb15df  not recorded
tagmgr_64       35,477   8       6,705        45.7%        6,752 (19.0%)   ceb15df  not recorded
raytable_lane   72,938   18      14,026       47.0%        21,252 (29.1%)  20bcee6  10:45 / 0:39
marcher_walk_4  72,123   4       20,465       44.6%        19,973 (27.7%)  c0a290f  not recorded
axi             18,792   15      6,358        34.4%        5,985 (31.8%)   354c2d6  7:00 / 0:10
feature_store   93,097   128     443,215      40.5%        36,500 (39.2%)  ceb15df  not recorded
raytable_8      81,533   0       9,898        53.4%        25,606 (31.4%)  20bcee6  9:58 / 0:37
raytable        308,191  80      60,335       46.7%        86,905 (28.2%)  ceb15df  not recorded
hint_reader     67,647   8       10,766       46.5%        15,377 (22.7%)  354c2d6  15:32 / 1:08
==============  =======  ======  ===========  ===========  ==============  =======  =================

The timing columns give the worst slack at each corner. The layout check
(``syn/check_layout.py``) gives as transition slack the worst over every
pin at that corner.

==============  ==================  =================  =============================
layout          setup WC / BC (ps)  hold WC / BC (ps)  transition slack WC / BC (ps)
==============  ==================  =================  =============================
job             +229.2 / +1,010.5   +102.8 / +55.0     +135.4 / +219.2
compositor      +148.5 / +1,011.3   +97.4 / +57.8      +129.6 / +218.6
level_engine    +331.0 / +918.5     +100.7 / +57.3     +124.6 / +206.1
raygen          +99.5 / +573.3      +78.9 / +39.8      +99.5 / +208.4
raygen_lane     +109.8 / +878.4     +101.4 / +53.4     +125.7 / +221.7
raygen_row      +139.1 / +1,005.7   +110.2 / +58.5     +130.8 / +224.2
writeback       +316.7 / +952.0     +86.7 / +45.0      +104.4 / +210.5
binner          +311.5 / +540.5     +117.6 / +46.8     +87.5 / +176.0
tagmgr_64       +464.3 / +945.7     +110.1 / +54.2     +108.4 / +217.4
raytable_lane   +98.9 / +430.9      +100.1 / +51.1     +102.8 / +199.6
marcher_walk_4  +186.4 / +667.6     +93.9 / +54.2      +97.4 / +212.8
axi             +273.0 / +528.1     +92.2 / +54.2      +97.5 / +215.7
feature_store   +142.2 / +670.0     +82.1 / +24.2      +132.9 / +193.8
raytable_8      +314.7 / +592.7     +66.7 / +40.7      +143.1 / +207.5
raytable        +200.5 / +512.1     +65.5 / +48.0      +86.7 / +201.1
hint_reader     +271.4 / +992.0     +91.9 / +52.7      +109.2 / +206.9
==============  ==================  =================  =============================

The feature store is laid out at 40% utilization with 10 um halos around
its memories, because at 50% with 2 um halos global routing stopped on
congestion in the one-track channels between them.

At commit 354c2d6, neither layout of ``make -j2 layouts
LAYOUT_SET="hint_reader job"`` reached the floorplan, because the stock flow's make file has
no rule for the floorplan's SDC file and under shared job slots the flow
asked for it before the step had written it. Since commit cb47192 the flow
of each layout runs serially under a parallel make, and no run of several
layouts under ``make -j2 layouts`` has been recorded since.

Hold buffers
~~~~~~~~~~~~

The hold buffers are the cells that hold repair inserted, as the layout
check counts them. They make up 15.7% (level_engine) to 39.2%
(feature_store) of the cells of the layouts in the table, and 28.2% of the
whole ray table. Hold is repaired with 60 ps in hand against a minimum port
delay of 20 ps. How much of the share that accounts for was not measured.

DRC check of the DEF files
~~~~~~~~~~~~~~~~~~~~~~~~~~

OpenROAD's own DRC check, run on a routed layout read back from DEF, finds
markers that the router's check does not. It found 180 on job and 194 on
tagmgr_64 (commit ceb15df) and 61 on raygen_row (commit c0a290f), on M1 to
M6. Most lie on one net (138, 151 and 37), as end-of-line keep-out, metal
spacing and a few minimum widths, and most of the others are corner
spacing between two nets on M2. The one marker looked at closely is an M2
jog of one track between two vias of the same net. The router's own check
of the same DEF files finds none and counts 1,227, 1,374 and 429 line ends
that a stricter reading of the rules would flag, so the markers come from
how the two checks read the rules, not from the DEF round trip. Which
reading the platform's rules intend was not settled. This check is not part
of ``make pnr`` and has no make target.

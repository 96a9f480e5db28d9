Foulard-TBR results
===================

This document gives the figures measured on Foulard-TBR: performance on the
test frames, the segment policy comparison, the check runs, synthesis,
gate-level simulation and layout. Each figure is given with the make target
that measured it and, where it was recorded, the commit it was measured at.
The behavior and arithmetic that the figures measure are stated in the
Foulard-TBR interface specification, and the units that produce them are
described in the Foulard-TBR architecture.

Conditions
----------

The figures of the performance and foveated frame tables are printed by
``make test`` for the tests of the CI set (``dv/tests/ftb_ci_tests.txt``)
and by ``make regress`` for the others, each by the test named in its make
target column. The content frames are 256x256 pixels with the MLP model at
one result a cycle and random latency, and the segment policy at its reset
values (SEG_TABLE0 0x13578882, SEG_TABLE1 0x86428318, CONTACT 7). The
figures of the CI set are from the CI run of commit 6a8bb01, those of the
regression set from ``make regress`` at commit 6a8bb01, which printed every
figure of the whole list as the run at commit c2576a9 did. Every figure of
the CI set was the same in those regression runs.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 34 10 18 18 20

   * - figure
     - target
     - measured
     - make target
     - run and commit
   * - encoder issue fraction after fill, content frame
     - at least 0.90
     - 0.924
     - ``top-frame_content``
     - CI run (``make test``) of 6a8bb01
   * - encoder issue fraction after fill, second content seed
     - none (0.90 aimed at)
     - 0.836
     - ``top-frame_content_b``
     - ``make regress`` at 6a8bb01
   * - encoder issue fraction after fill, sparse frame
     - none
     - 0.659
     - ``top-frame_sparse``
     - ``make regress`` at 6a8bb01
   * - squashed over emitted samples, content frame
     - under 10%
     - 3.1%
     - ``top-frame_content``
     - CI run (``make test``) of 6a8bb01
   * - squashed over emitted samples, second content seed
     - under 10%
     - 1.2%
     - ``top-frame_content_b``
     - ``make regress`` at 6a8bb01
   * - encoder issue fraction after fill, INT8 content frame
     - at least 0.90
     - 0.924
     - ``top-frame_int8_content``
     - ``make top-frame_int8_content`` at d34e9f1
   * - squashed over emitted samples, INT8 content frame
     - under 10%
     - 3.1%
     - ``top-frame_int8_content``
     - ``make top-frame_int8_content`` at d34e9f1
   * - pixels whose color is within 2^-8 of the float64 model, content frame
     - at least 99%
     - 100.0%
     - ``test-model``
     - CI run (``make test``) of 6a8bb01
   * - the same, second content seed
     - at least 99%
     - 99.998% (1 pixel missed)
     - ``test-model``
     - CI run (``make test``) of 6a8bb01
   * - empty scene, rays a cycle over the frame
     - 4
     - 3.02 (missed, see Empty scene)
     - ``top-frame_empty``
     - CI run (``make test``) of 6a8bb01
   * - ray path, rays taken a cycle by the ray table, all-miss frame
     - 4
     - 4.0
     - ``top-frame_miss``
     - CI run (``make test``) of 6a8bb01
   * - MLP issues a cycle at a fixed 256-cycle latency, tag manager alone
     - 1
     - 0.996 (missed, see MLP issue rate)
     - ``unit-tagmgr-2``
     - CI run (``make test``) of 6a8bb01
   * - MLP issues a cycle at a fixed 255-cycle latency, tag manager alone
     - none
     - 1.0
     - ``unit-tagmgr-2``
     - CI run (``make test``) of 6a8bb01
   * - ray table slots in use, content frame, peak and mean
     - none
     - 1,024 and 888
     - ``top-frame_content``
     - CI run (``make test``) of 6a8bb01
   * - samples per segment, content frame
     - none
     - 2.66
     - ``top-frame_content``
     - CI run (``make test``) of 6a8bb01
   * - MLP issues a cycle at a fixed 256-cycle latency, whole block
     - none
     - 0.937, bounded by the sample supply (encoder 0.819)
     - ``top-mlp_fixed256``
     - CI run (``make test``) of 6a8bb01

Empty scene
~~~~~~~~~~~

The empty scene renders at 3.02 rays a cycle over the frame
(``top-frame_empty``) against the target of four. Every pixel writes 80
bits, so the 256-bit write port bounds a frame at 3.2 pixels a cycle, and
the test memory's gaps on the write data channel lower that bound to 3.04
in the same run. The ray table takes 4.0 rays a cycle on the all-miss frame
(``top-frame_miss``).

MLP issue rate
~~~~~~~~~~~~~~

A credit returns in the cycle after its response, so at a fixed MLP latency
of 256 cycles the tag manager issues 256 requests in every 257 cycles
(0.996, ``unit-tagmgr-2``) against the one a cycle that the design review's
finding on MLP credit asks for. At 255 cycles it issues one a cycle. The
whole block at 256 cycles is bound by its sample supply
(``top-mlp_fixed256``, 0.937).

Encoder issue on the second seed and the sparse frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The encoder issues on 0.836 of cycles after fill on the second content seed
(``top-frame_content_b`` in ``make regress``) and 0.659 on the sparse frame
(``top-frame_sparse``), neither a target, against 0.90 aimed at for the
second seed. The figure report of ``make regress``
(``dv/scripts/report.py``) holds the second seed to 0.90 and prints it as
missed. The early close raised the second seed from 0.838 to 0.864 and the
sparse frame from 0.413 to 0.659 in the binner's own runs, and the encoder's
deeper pipeline, merged after them, brought the second seed back to 0.836.
With the early close, most of the loss on the second seed is cycles with no
sample in the binner, while the marcher's first-segment requests wait about
2,500 cycles on average. The binner's runs and the wait of the first-segment
requests have no recorded commit.

Agreement with the float64 model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The constant-sigma ball of the termination cases (``term_first``, compared
by ``test-model``) differs from the float64 model by more than 2^-8 on 5 of
1,024 pixels (99.51%). Each gains or loses grid point 0 on the entry face
through fixed-point rounding (Foulard-TBR interface specification,
Marching), and that sample carries half the pixel's weight.

Foveated frames
---------------

The foveated content frame (``fov_content``) is the content frame with the
gaze at (96, 96), R1 = 40 and R2 = 100, which puts five of its 16 regions at
rate 1, six at rate 2 and five at rate 4. The foveated empty frame is
1280x720 (80 x 45 tiles) with the gaze at (700, 400), R1 = 150 and R2 = 400.

.. list-table::
   :header-rows: 1
   :widths: 34 12 14 22 18

   * - figure
     - full rate
     - foveated
     - make target
     - run and commit
   * - rays (PERF_RAYS), content frame
     - 65,536
     - 27,904
     - ``top-frame_content``, ``top-frame_fov_content``
     - CI run (``make test``) of 6a8bb01
   * - frame cycles, content frame
     - 180,607
     - 124,226
     - ``top-frame_content``, ``top-frame_fov_content``
     - CI run (``make test``) of 6a8bb01
   * - encoder issue fraction after fill, content frame
     - 0.924
     - 0.922
     - ``top-frame_content``, ``top-frame_fov_content``
     - CI run (``make test``) of 6a8bb01
   * - squashed over emitted samples, content frame
     - 3.1%
     - 3.2%
     - ``top-frame_content``, ``top-frame_fov_content``
     - CI run (``make test``) of 6a8bb01
   * - pixels within 2^-8 of the float64 model, content frame
     - 100.0%
     - 100.0%
     - ``test-model``
     - CI run (``make test``) of 6a8bb01
   * - foveated empty frame 1280x720, rays (PERF_RAYS) and output tiles (PERF_TILES)
     -
     - 251,328 and 3,600
     - ``top-frame_fov_empty_720``
     - ``make regress`` at 6a8bb01
   * - foveated empty frame, pixels a cycle (write bound 3.04 in the same run)
     -
     - 3.04
     - ``top-frame_fov_empty_720``
     - ``make regress`` at 6a8bb01
   * - foveated empty frame, rays a cycle
     -
     - 0.83
     - ``top-frame_fov_empty_720``
     - ``make regress`` at 6a8bb01

The foveated content frame with R1 covering the whole image is equal bit
for bit to the frame with foveation off (``top-fov_r1all``, and the model's
own test). On the empty frame the write port, not the ray path, bounds the
frame, so at rate 4 the ray generator waits on the writeback.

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
FP16 column is ``top-frame_content``, run by its make target on the tree of
commit c5fe248, and the INT8 column ``top-frame_int8_content`` at commit
d34e9f1, whose RTL, model and testbench are those of c5fe248.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - figure
     - FP16
     - INT8
     - make target
   * - rays (PERF_RAYS)
     - 65,536
     - 65,536
     - ``top-frame_content``, ``top-frame_int8_content``
   * - frame cycles (PERF_CYCLES)
     - 180,517
     - 180,583
     - same
   * - encoder issue fraction after fill
     - 0.926
     - 0.924
     - same
   * - squashed over emitted samples
     - 3.1%
     - 3.1%
     - same
   * - bins closed full, by age and early
     - 3,190, 188 and 6,403
     - 3,178, 201 and 6,373
     - same

The INT8 content frame has 100.0% of its pixels within 2^-8 of the float64
model, against a target of at least 99% (``test-model``, in the CI run of
commit a0ae49c).

On the one-brick frame every bin closed early (4,328 bins,
``top-frame_onebrick`` on the tree of c5fe248), and the sparse frame
(``top-frame_sparse``, same run) closed all 166 of its bins early.

Limits of the INT8 tests
~~~~~~~~~~~~~~~~~~~~~~~~

The bound on age closes takes 64 open bins on every frame except the
one-brick frame, where one bin is open at a time. On the 16x16 tile frames
the bound is about 22,600 closes, so it would still pass if the early
closes were counted as aged. On the 2x2 tile frames and the one-brick frame
it fails in that case, as it did on the RTL before PERF_BINS_EARLY was
counted apart (``top-frame_int8_mixed`` at commit 5e92c9d: 527 aged closes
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
bit, and frame 1 equals frame 0. The columns were printed by
``make top-hint_content`` (in ``make regress``) at commit c84ceb5, and the
float64 agreement by ``make model-hints``, whose figures for this frame and
the pose sequences were recorded at commit e2efbce.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - figure
     - frame 0, writing
     - frame 1, reading
     - make target
   * - frame cycles (PERF_CYCLES)
     - 180,751
     - 180,511
     - ``top-hint_content``
   * - samples emitted a ray (PERF_EMITTED over PERF_RAYS)
     - 2.4007
     - 2.4006
     - same
   * - samples composited a ray
     - 2.3265
     - 2.3265
     - same
   * - hit rays started after grid point 0 (PERF_HINTED)
     - 0
     - 6,880 of 37,385
     - same
   * - grid points skipped (PERF_HINT_SKIPPED)
     - 0
     - 34,975 of 641,593
     - same, and ``make model-hints`` for the total
   * - encoder issue fraction after fill (0.90 aimed at)
     - 0.926
     - 0.927
     - same
   * - pixels within 2^-8 of the float64 model
     - 100.0%
     - 100.0%
     - ``make model-hints``

At ALPHA_FLOOR 0 the grid points that a hinted ray skips lie in front of its
first sample of nonzero alpha, and on the content scene every occupied grid
point has a nonzero density, so the skipped points are empty ones that the
marcher would pass over by its occupancy skips. The hints therefore save
5.5% of the grid points walked and 240 cycles of the frame (0.13%), and no
sample. The sequence at ALPHA_FLOOR 0x1000 (``hint_static_floor``, 42.93
samples a hit ray with and without hints) and the soft medium at
ALPHA_FLOOR 0 (``hint_soft``, 43.24) skip none either, because their
occupancy grids hold no occupied point of zero alpha in front of a ray's
front. With ALPHA_FLOOR at 0x9000, above the medium's x of 0x8000 a sample
(``hint_soft_floor``), the medium composites as transparent, the fronts lie
on the wall, and the hinted frames take 1.00 sample a hit ray against
163.12 without hints, with every pixel equal (``make model-hints``).

The pose sequences turn the camera about the scene at about 10, 30 and 100
degrees a second (0.33, 1 and 3.3 degrees a frame at 30 frames a second) on a
64x64 image, each frame reading the hints of the one before. ``make
model-hints`` gives for frame 5 of each:

.. list-table::
   :header-rows: 1

   * - sequence
     - hit rays started late
     - grid points skipped
     - worst float64 agreement, hinted
   * - turn10, DILATE 1
     - 2,000 of 4,096
     - 26,436 of 414,241
     - 100%
   * - turn30, DILATE 1
     - 1,991 of 4,096
     - 25,902 of 412,832
     - 100%
   * - turn100, DILATE 1
     - 2,232 of 4,096
     - 28,524 of 410,190
     - 99.98%
   * - turn30, DILATE 4
     - 555 of 4,096
     - 3,964 of 412,832
     - 100%
   * - turn100, DILATE 4
     - 805 of 4,096
     - 3,894 of 410,190
     - 99.98%
   * - turn30, REFRESH 2
     - 1,491 of 4,096
     - 19,654 of 412,832
     - 100%
   * - turn100, REFRESH 2
     - 1,687 of 4,096
     - 21,875 of 410,190
     - 99.98%

Every frame of every sequence equals the frame without hints in the model,
and samples a hit ray are the same with and without hints. The pole sequence
(``hint_pole_gaze``) agrees with the float64 model on 98.93% of its pixels
at rate 1, hinted or not, which is below the 99% of the content frame's
target. Its misses were not examined.

The empty scene at 16x16 tiles (``make top-hint_empty_full``, commit
d401488) gives rays a cycle without and with hints:

.. list-table::
   :header-rows: 1

   * - latencies (read, write response)
     - ray table
     - frame
     - write bound
   * - 1 to 4, 1 to 4 cycles
     - 3.112 and 3.074
     - 3.023 and 2.986
     - 3.045 and 3.006
   * - 250 to 300, 1 to 4 cycles
     - 3.109 and 3.070
     - 3.020 and 2.982
     - 3.041 and 3.002
   * - 250 to 300, 250 to 300 cycles
     - 2.916 and 2.139
     - 2.800 and 2.058
     - 3.041 and 3.003

The write bound of a frame writing hints is 81 beats a tile. At write
response latencies of 250 to 300 cycles the third burst of every tile holds
the write channel below that bound, as the design review's finding on hint
traffic predicts above about 189 cycles. The all-miss frame
(``top-hint_miss``, commit of the run not recorded) keeps 4.000 rays a
cycle in the ray table with hints on at every latency. On the 2x2-tile empty frame of ``top-hint_empty`` the
frame takes 1.750 rays a cycle with hints at a long read latency against
2.103 without, because the frame ends only when the hint reader has handed
over the hints of its last work tiles, and on four work tiles that tail
(the read latency and 64 cycles a work tile) is a large part of the frame.
The test holds the hinted frame to the rate of the frame without hints and
fails there, and it stays in the regression list as a known issue.

The hint reader, alone at a read latency of 256 cycles, takes 65 cycles a
work tile at rate 1, 68 at rate 2 and 111 at rate 4 (``make unit-hint``,
``unit-hint-rates``), where four rays a cycle need 64. At rate 4 a work
tile reads about 5.5 bursts, and the 16 outstanding reads of the AXI
manager hold the reader to that pace. Misses never wait for their hints,
and hits at rate 4 are held by their samples, not by the ray path.

The hint tests of the regression list were run one make target each on a
machine shared with other runs. At commit c84ceb5 ``top-hint_fixed``,
``top-hint_fixed_floor``, ``top-hint_pose``, ``top-hint_edges`` and
``top-hint_edges_size`` passed, every frame bit-exact and every frame at a
fixed pose equal to its first, and ``top-hint_empty`` failed as described
above. ``top-hint_content`` passed at c84ceb5, ``top-hint_empty_full`` at
d401488, ``top-hint_fov_switch`` on the tree of d401488 and
``top-hint_fixed_medium``, with ``hint_soft_floor``, at 237c000. The error, queue and reset tests (``top-hint_overlap``,
``top-hint_read_error``, ``top-hint_malformed``, ``top-hint_write_error``,
``top-reset_hint_frame``, ``top-queue_versions_hint``,
``top-hint_reg_race``) passed on the tree as integrated, before their last
edits of comments and of a helper's name, at no recorded commit. Of these,
``top-hint_overlap``, ``top-hint_read_error`` and ``top-hint_malformed`` are
in the CI set, and they passed in the CI run of commit d918599, as did
``top-hint_pole`` and ``top-hint_miss``. ``top-hint_pose_30`` and
``top-hint_pose_100`` have no recorded run.

``top-hint_overlap`` and ``top-hint_read_error`` were then extended with
``irq_o`` for ERR_HINT_OVERLAP and ERR_HINT_READ, refused overlaps of 64x64
and 255x255-tile surfaces, an accepted 64x64-tile frame ended by a reset,
and a descriptor whose image size differs from the registers', and
``top-hint_desc_fields`` (CI set) runs version 3 frames whose descriptors
set DILATE 0 and 4, REFRESH 2 with a PHASE, MARGIN and ALPHA_FLOOR while the
registers hold other values. With ``top-hint_malformed`` and
``top-queue_versions_hint`` they passed on the tree of commit e4c397b with
these tests added, each run alone, and the five CI hint tests with
``top-hint_desc_fields`` passed in the CI run of commit 6cc1ac3 (Run
times). The regression tests ``top-hint_base_shadow`` (HINT_BASE and
PREV_HINT_BASE written just after an accept go to the next frame),
``top-hint_stale_mid_read`` (STALE set by the first hint write of a reading
frame, 720 of whose 736 hint reads follow it), ``top-hint_read_error_wide``
(failing reads on a burst split at 4 KiB and on two work tiles, from the
registers and in a queued frame) and ``top-hint_perf_tiles`` (no tile in
PERF_TILES before its hint write response) passed at commit 19ae31a, each
run alone.

Limits of the hint tests
~~~~~~~~~~~~~~~~~~~~~~~~

Every hint test ran on its own seed only. The miss and empty frames of
``top-hint_miss`` and ``top-hint_empty`` are 2x2 tiles, so the reader's run
ahead at a long read latency is measured on many work tiles only by
``top-hint_empty_full``, which has no hit. ``top-hint_pole`` shows the pole
in the first frame after the gaze step through that frame's equality with
the unhinted frame of the view, not by its pixels. The write order check
takes each hint burst right after its tile's depth burst, a stricter reading
than the specification's. ``top-hint_reg_race`` sees a queued frame's MARGIN
only in the second frame of each pair, whose counters are the last read, and
cannot place a STALE event exactly in an accept cycle. A STALE event in the
same cycle as its clearing write is tested by the job unit's testbench
(``unit-job_queue-1``) and not at the top level. ``top-hint_overlap`` runs on the empty scene, where hints
cannot change the image, and its expected hint surface of zeros follows
from the specification rather than from a model file. ``top-reset_hint_frame``
slows its hint reads to 1,000 to 1,200 cycles, because at 250 to 300 cycles
the reader had fetched every hint of its 4x4-tile frame before the first MLP
request.

No test asserts that content appearing in front of a hint is found within
``4 D`` pixels of motion and ``2^REFRESH`` frames: the pose sequences are
compared with the model only. ALPHA_FLOOR at exactly a sample's x is tested
in the model alone. The cycles a work tile of ``unit-hint-rates`` are
printed and have no limit. ``top-hint_perf_tiles`` bounds PERF_TILES from
above while the frame runs, because the specification gives no counting
latency. The hint reader and the ray generator walk the work tiles with
copies of one walk, and no check compares their orders.

Segment round trip
------------------

The parts of a segment's round trip on the content frame, from the
testbench's probe in the log of ``top-frame_content``, are in cycles (mean):
continuation request queue 181, first-segment request queue 3,219, walk 380,
bin dwell 80, encoder and issue 27, MLP 160, reorder wait 76, compositor 26,
hand-back to next request 5.

Segment policy
--------------

The segment policy's reset values were compared on the three frames with
the early close in place. Each variant changed the reset constants of the
registers and of the model in a copy of the tree, and ran
``top-frame_content``, ``top-frame_content_b`` and ``top-frame_sparse``
there. Each cell gives the encoder issue fraction after fill and the
squashed share of emitted samples (the sparse frame squashed none in every
run).

.. list-table::
   :header-rows: 1

   * - SEG_TABLE0
     - SEG_TABLE1
     - CONTACT
     - content frame
     - second seed
     - sparse frame
   * - 0x13578882
     - 0x86428318
     - 7 (reset, kept)
     - 0.918, 3.1%
     - 0.864, 1.2%
     - 0.659
   * - 0x13578882
     - 0x86428318
     - 4
     - 0.923, 2.6%
     - 0.850, 1.3%
     - 0.512
   * - 0x13578882
     - 0x86428318
     - 0
     - 0.923, 2.1%
     - 0.859, 0.9%
     - 0.659
   * - 0x13578888
     - 0x86428318
     - 7
     - 0.919, 3.1%
     - 0.859, 1.2%
     - 0.659
   * - 0x13578882
     - 0x88888318
     - 7
     - 0.906, 5.9%
     - 0.857, 2.7%
     - 0.659
   * - 0x88888888
     - 0x44446666
     - 7
     - 0.928, 2.4%
     - 0.861, 1.6%
     - 0.659
   * - 0x88888888
     - 0x44446666
     - 0
     - 0.920, 3.2%
     - 0.860, 2.0%
     - 0.659
   * - 0x88888888
     - 0x22224444
     - 7
     - 0.929, 1.0%
     - 0.853, 0.6%
     - 0.659
   * - 0x44444444
     - 0x44444444
     - 4
     - 0.922, 3.2%
     - 0.858, 2.0%
     - 0.489
   * - 0x88888888
     - 0x88888888
     - 0
     - 0.908, 5.7%
     - 0.854, 2.5%
     - 0.659

The reset values give the best second seed and the best sparse frame and
keep the content frame above 0.90, so they were kept. The last row ran with
the model still at the reset policy, so its frame tests failed their segment
count check (the images matched). Every other run passed.

No variant reached 0.90 on the second seed, and the spread between variants
(0.850 to 0.864 on the second seed, 0.908 to 0.929 on the content frame) is
of the order of the change that any schedule change brings, so the ranking
is weak.

Check runs
----------

Run times
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - run
     - command
     - cores
     - time
     - commit
   * - CI, from a clean clone with an empty HOME (30 minutes aimed at)
     - ``.ci/run``, which runs ``make -j8 ci``
     - two (``taskset -c 0,1``)
     - 2,685 s (45 minutes), passed
     - 6a8bb01
   * - CI, the same, with INT8 levels and rows m52 to m86, other runs on the other cores
     - ``.ci/run``
     - two (``taskset -c 0,1``)
     - 2,572 s (43 minutes), passed
     - a0ae49c
   * - CI with hints, from a clean clone with an empty HOME, other runs on the other cores
     - ``.ci/run``
     - two (``taskset -c 0,1``)
     - over 60 minutes: the lint and test stages 3,917 s (the model tests 1,786 s of them), the rest not timed to its end
     - a589d3b
   * - CI with hints, the same, six other cores busy with the coverage run and simulations
     - ``.ci/run`` (``make -j8 ci``)
     - two (``taskset -c 0,1``)
     - stopped after 79 minutes: lint and unit tests done at 7 minutes, model tests at 25, then two top-level tests (``term_inf``, ``term_last``) restarted by the simulator at a slower level after an internal fault and had not ended after 50 minutes at a quarter of a core each
     - d918599
   * - CI, one job a core and one thread a simulation, five foveation tests moved to the regression, four other cores busy
     - ``.ci/run`` (``make -j2 ci``)
     - two (``taskset -c 0,1``)
     - stopped after 66 minutes in the mutant stage (64 of its 103 rows done): lint 3.5 minutes, unit tests 3.5, top-level tests 39, synthesis read 3, the eight formal tasks 7
     - 0068353
   * - CI, the same, with the fast form of the random two-state start and the proofs beside the synthesis read, four other cores busy with the coverage run
     - ``.ci/run`` (``make -j2 ci``)
     - two (``taskset -c 0,1``)
     - 4,440 s (74 minutes), passed: lint 4 minutes, unit tests 4, top-level tests 43, synthesis read and proofs 1.5, mutants 24.5 (97 of the 103 rows killed)
     - 6cc1ac3
   * - regression, from a clean clone
     - ``taskset -c 0,1 make -j2 regress``
     - two
     - 6,675 s (111 minutes), passed
     - c2576a9
   * - regression
     - ``make -j4 regress``
     - four
     - 3,829 s, passed
     - 6a8bb01
   * - mutant rows m52 to m86 alone, added to the CI since its run above
     - ``taskset -c 0,1 env JOBS=2 dv/mutants/run.sh`` with the 34 ids
     - two
     - 279 s, passed
     - a911ce9
   * - proofs of the six replaced rows of m52 to m86 alone, added to ``make mutants-equiv``
     - ``taskset -c 0,1 dv/mutants/equiv.sh m56 m61 m63 m73 m79 m84``
     - two
     - 128 s, passed
     - a911ce9

A second run of ``.ci/run`` at commit a8e6676, which adds the assertions of
every module, the port checks of ``ftb_top`` and rows m87 to m92, shared its
two cores with other runs for its first 24 minutes. In it the simulator
twice restarted a test at a slower level after an internal fault
(``top-frame_int8_mixed`` and ``top-queue_late_gaze``), which no other run
showed, and it was stopped before its end. On the same tree every
unit test and every top-level test of the list passed (``make
test-unit test-top-all``), as did ``make lint``, ``make elab``, ``make
formal``, ``make mutants-equiv`` and ``make mutants`` (87 rows, 81 killed,
m12 and m24 waived, m42, m61, m73 and m84 surviving as replaced rows).

The INT8 tests were timed one make target each (``make top-NAME``), two at
a time on a machine shared with other runs, at commit d34e9f1. Alone,
``top-frame_int8_mixed`` took 39 s and ``top-int8_scale`` 63 s, which are
the two that the CI runs.

.. list-table::
   :header-rows: 1

   * - make target
     - wall time
     - set
   * - ``top-frame_int8_mixed``
     - 34 s
     - CI
   * - ``top-int8_scale``
     - 75 s
     - CI
   * - ``top-frame_int8_content``
     - 180 s
     - regression
   * - ``top-queue_int8_race``
     - 122 s
     - regression
   * - ``top-queue_int8_scenes``
     - 62 s
     - regression
   * - ``top-reset_int8_frame``
     - 62 s
     - regression
   * - ``top-queue_versions``
     - 43 s
     - regression

Coverage
~~~~~~~~

``make coverage`` on the tree of commit 19ae31a, whose RTL is that of the
final tree, from a random start, four runs at a time, with its report
(``dv/coverage/report.py`` with the target's arguments) taken once the runs
below had ended:
lines 99.9% (4,664 of 4,667) and branches 99.8% (1,798 of 1,801) after the
exclusions of ``dv/coverage/exclusions.txt``, each with its reason, and all
75 test plan cover points hit, the thirteen of the hints among them, so
``dv/coverage/known_misses.txt`` is now empty. The report passed on the data
of 40 of the 41 top-level runs of the final set and all 17 unit runs.
``hint_fov_switch`` had not ended after 73 minutes and is not in the
figures. Every run that ended passed.

The lines not reached are two ``sequence`` declarations in the checks of the
FP16 adder and multiplier, which Verilator counts as lines, and the default
arm of the hint fetch's state case. The branches not reached are DT = 0 in
the reciprocal step and in the start stage's check, which only the
regression's ``top-hint_edges`` reaches. Of the design units' own cover
points, ``ftb_axi.both_readers_wait``, ``ftb_axi.three_readers_wait``,
``ftb_hint_reader_fetch.buffer_wait`` and
``ftb_raygen.partial_outside_bundle`` were not reached. They are reported
only.

A run under coverage takes 5 to 70 minutes on a loaded machine, most of it
in the scene load and, for the hint tests, in their sweeps, so the coverage
set does not fit the CI time (Top-level testbench, Coverage), and coverage
is measured by ``make regress``, not by the CI. ``hint_reg_race`` is left
out of the set, because its twelve accept-cycle races had run a fifth of
their way after 68 minutes.

The run before, at commit 6a8bb01 on 26 top-level tests and 16 unit runs,
gave 100.0% of 3,607 lines and 100.0% of 1,343 branches, with 57 of the 59
cover points of the plan then.

Formal proofs
~~~~~~~~~~~~~

``make formal``: the ordering, ownership and age rules are proved unbounded,
by k-induction at the small sizes, for the tag manager (induction length 4),
the compositor (4), the binner (3) and the ray table (3), each with its
cover run. The latest pass is that of the CI run of commit d918599, on the
RTL with ALPHA_FLOOR and the ray's front. Its task times were not recorded,
and the 7 minutes of the eight tasks run six at a time were recorded at
commit 79421be (Foulard-TBR architecture, Formal proofs). Each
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

The last full run of ``make mutants`` (the deliberate test bugs of
``dv/mutants/mutants.tsv``), in the CI run of commit 6cc1ac3 (see Run
times), killed 97 of the 103 rows. m12 and m24 survived and are waived, and
m42, m61, m73 and m84 survived as replaced rows, each proved by ``make
mutants-equiv``. m56, m63 and m79, also replaced, were killed as before.
Every unmutated test passed. The run before it with its counts recorded,
at commit a8e6676, killed 81 of the 87 rows of the table then.

An earlier full run, in the CI run of commit 6a8bb01, killed 44 of the 47
rows of the table then. Rows m36 to m41 were chosen for foveated ray
generation rather than drawn, and m42 to m51 were drawn later from the ray
generator, the writeback and the job block. The other three, m12, m24 and
m42, survived and were waived as equivalent, each proved by ``make
mutants-equiv`` (see below).

Rows m52 to m86 were drawn afterwards, from the camera stage in place of
m42 and from the files of the encoder, the FP16 units, the exp2 unit, the
marcher's walker, skip, position and occupancy stages, the ray table's
finalize and the tag manager's drain. They ran on their own (see Run
times), with every unmutated test passing. The tests killed 28 of the 34.
Rows m56, m63 and m79 were killed only through the simulator's two-state
run, which puts a write past the top of a packed array into element 0
instead of dropping it, and their tests pass in four states. Rows m61, m73
and m84 survived. Those six and m42 are proved equivalent by ``make
mutants-equiv`` and are kept in the table as replaced, each by a later row
drawn from its own file (Mutation check, Replaced rows). The
waivers are m12 and m24, the two that the mutation rule allows. A replaced
row is a survivor accepted by its proof without a waiver, and if the four
replaced rows that survive counted as waivers, the check would hold six
against two. Row m68 survived its first run and is now killed by the lane
counter checks added to ``unit-marcher-1``. The draws hit no rounding step
of the FP16 units and no constant of the ray table's finalize.

Rows m87 to m92 were chosen for INT8 feature tables (the half select, the
sign of the conversion, the 12-bit hash, the 2^-8 of the scale, the FP16
bypass of the scale multiply and the descriptor's scale refusal). Run on
their own at commit f7c1716 (``dv/mutants/run.sh m87 m88 m89 m90 m91
m92``), all six were killed by ``unit-level_engine`` and
``unit-job_queue-1``, with both tests passing unmutated.

``make mutants-equiv`` proves the waived and replaced rows with eqy, each
partition by ABC's PDR through SymbiYosys, and counts a row as proved only
when eqy passes every partition. eqy's SAT strategy is not used, because it
passed a copy of m24 that is not equivalent. Run at commit 894ac1c on the
loaded machine, it proved m12 (322 s), m42, m56 (327 s), m61, m63, m73, m79
and m84, each in 26 to 80 s otherwise, and each job file failed on a copy
mutated into a design that is not equivalent. m24 then failed on the AXI
unit's hint read data, which the unit now drives from its read data
register, so the row differs at that port in cycles without a read valid.
Its proof now compares that port under its valid (``ftb_equiv_axi.sv``), as
m12's compares the compositor's read tag, because the hint reader writes its
beat buffer only under the valid, and it passed alone afterwards
(``dv/mutants/equiv.sh m24``, 529 s). m24 is proved with the AXI read buffers at
2 beats, because at full size its 607 partitions did not finish in 25
minutes. The whole run takes about 20 minutes, so it runs in ``make
regress`` rather than the CI.

Assertion probes
~~~~~~~~~~~~~~~~

``make assert-probes`` (the deliberate test bugs of
``dv/tests/cases/ftb_assert_probes.tsv``) at commit 323bf0d, two at a time
on two cores: 72 rows, each test passing unchanged, 71 fired their
assertion, among them the 17 port rules of ``ftb_top`` (p01 to p17). p18,
a reset synchronizer that never releases its flop chain, made
``top-reset_frame`` fail on 20 other assertions, which stop the run, before
``low_in_release`` fired, so the make target failed. Rows p90 to p115, for
the older checks of the hint reader, the start stage and the step divider,
were added afterwards and fired when run on their own
(``dv/mutants/probes.sh p90 ... p115``, commit 4cf5e99).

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
fired by faults in the units) or the AXI buffers, and no run
has been made to find which of their checks the other rows fire.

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
cycle: a counter event in the cycle before a frame start, a sample meeting
its bin's age limit, a pending load reading SCENE_BASE in its start cycle,
and DQ_BASE or DQ_SIZE writes at a frame's end.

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
``unit-job_loader`` failed at K = 1. So at the top level only the assertion
and the pipeline's own latency hold the load's end behind the frame.

The loader models the feature store's one-cycle copy stage to know when its
last write has landed, because no port of the store reports it. If that
stage changed, the job unit's assertion that no write is pending at a frame
start would not notice; the store's own read-during-write assertion and the
loader's unit test, which uses the real store, would.

Synthesis
---------

Units alone
~~~~~~~~~~~

Each unit synthesized alone at the slow corner (``make synth
SYNTH_TOP=<unit>``), with the 2,083 ps clock and synthesis aiming at 93% of
it. The worst slack is that of the report before buffering, the estimate
that of synthesis for the layout. Figures of runs on one tree differ by up
to about 100 ps from run to run.

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - layout estimate (ps)
     - cells
     - flops
     - area (um^2)
   * - ray generator
     - +18.2
     - met, +174
     - 229,911
     - 49,159
     - 38,886
   * - hint reader
     - +15.7
     - met, +149
     - 50,977
     - 11,803
     - 9,334
   * - ray table
     - -7.0 (port path from ``cfg_i`` to the background color)
     - met, +149
     - 195,861
     - 51,052
     - 53,563
   * - marcher
     - -107.3 (``span_q`` to ``landing_q`` in a walker's skip)
     - met, +183
     - 549,682
     - 137,482
     - 184,037
   * - binner
     - +29.3
     - met, +149
     - 21,841
     - 5,731
     - 16,660
   * - encoder
     - +8.8
     - met, +148
     - 694,057
     - 122,409
     - 96,205
   * - level engine (one of 16)
     - +74.2
     - met, +191
     - 39,647
     - 6,433
     - 5,349
   * - feature store
     - +768.4
     - met, +618
     - 27,469
     - 8,640
     - 433,323 (128 macros)
   * - tag manager
     - +39.1
     - met, +156
     - 326,995
     - 40,939
     - 81,536
   * - compositor
     - +12.5
     - met, +146
     - 23,673
     - 4,700
     - 3,655
   * - writeback
     - +126.8
     - met, +165
     - 26,643
     - 7,350
     - 12,885
   * - AXI memory unit
     - +115.3
     - met, +147
     - 8,882
     - 2,669
     - 5,473
   * - job unit
     - +121.0
     - met, +148
     - 25,027
     - 6,701
     - 4,120

The marcher, binner, feature store and tag manager rows give no commit of
their runs. The rows of the ray generator, hint reader, AXI memory unit and
job unit are of commit 8da7e36, with hint reading, and those of the ray table,
compositor and writeback of commit 20bcee6, with the alpha floor, the ray's
front and the hint burst. Each was run with three threads, two runs at a
time on a machine loaded by other jobs, in 5 s (AXI memory unit) to 75 s
(ray table). The RTL of the first four units is the same at both commits
apart from assertions, which synthesis ignores. The hint reader's area
includes its beat buffer of 256 x 256 bits in eight register-file macros.
The table below gives the changed units before hint reading, from the rows
that these replace.

.. list-table::
   :header-rows: 1

   * - unit
     - commit
     - worst slack (ps)
     - layout estimate (ps)
     - cells
     - flops
   * - ray generator
     - not recorded
     - -83.0 (port path from ``ray_ready_i``)
     - met, +161
     - 197,991
     - 40,265
   * - ray table
     - not recorded
     - -94.9 (port path from ``cfg_i`` to the background color)
     - met, +176
     - 194,736
     - 50,734
   * - compositor
     - not recorded
     - +41.0
     - met, +148
     - 22,551
     - 4,440
   * - writeback
     - not recorded
     - +108.2
     - met, +154
     - 24,414
     - 6,725
   * - AXI memory unit
     - not recorded
     - +232.3
     - met, +235
     - 8,906
     - 2,666
   * - job unit
     - 9fbaf01
     - +129.7
     - met, +8
     - 23,140
     - 6,164

The worst path of each unit with hint reading is listed below. The layout
estimate of the job unit now ends in the overlap check of the hint surfaces
(``desc_q`` to ``hint_near_q``), where it ended at the ring address of the
next fetch (``cons_q`` to ``ar_entry_q``) with 8 ps to spare before. The AXI
memory unit's estimate still ends at ``scene_ar_ready_o``, from
``scene_ar_i``, now with 147 ps to spare.

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - path
   * - ray generator
     - +18.2
     - a Newton step of a lane's reciprocal square root (``a_m_q`` to ``b_q``)
   * - hint reader
     - +15.7
     - the filter's vertical pass (``v1_q`` to ``v2_q``)
   * - ray table
     - -7.0
     - the background color of ``cfg_i`` into ``bg_rgba_q``
   * - compositor
     - +12.5
     - ``x_q`` to the exp2 product ``prod_q``
   * - writeback
     - +126.8
     - ``aw_state_q`` to ``aw_q`` in the drain
   * - AXI memory unit
     - +115.3
     - ``desc_r_ready_i`` into the descriptor buffer
   * - job unit
     - +121.0
     - a performance counter's increment (``count_q``)

In the ray generator alone the start stages' worst path reads +56.1 ps (lane
0's ``recip_q`` into the ``d R`` pieces of lane 2, ``gap_piece_q``), the
step divider's +225.9 ps and the paths from ``ray_ready_i`` +801.7 ps or
more (into the start queue's count). Its slab test reads +79.1 ps (``ta_low_q`` to
``near_tb_q``) and the extent product +155.6 ps (the complemented extent
copy into ``extent_low_q``). These two slab figures were taken outside the
make targets, by timing the netlist of the same run again with the report
restricted to the slab test's registers, which gave the run's own worst
slack of +18.2 ps as well. Of the ray generator's 49,159 flops, 35,972 are
in the four lanes, 3,545 in the four start stages and 3,821 in the 16-entry
start queue.

The encoder and level engine rows are of commit 328f7b3, with INT8 levels,
whose engines take 27 stages (``make synth SYNTH_TOP=ftb_encoder`` and
``make synth SYNTH_TOP=ftb_level_engine``, two threads). The table below
gives them beside the same runs at commit 538ee93, before INT8 levels.

.. list-table::
   :header-rows: 1

   * - unit
     - commit
     - worst slack (ps)
     - layout estimate (ps)
     - cells
     - flops
   * - encoder
     - 538ee93
     - -19.7 (port path from ``cfg_i`` to an engine's read address)
     - met, +173
     - 629,870
     - 112,446
   * - encoder
     - 328f7b3
     - +8.8
     - met, +148
     - 694,057
     - 122,409
   * - level engine
     - 538ee93
     - +23.7
     - met, +156
     - 36,548
     - 5,930
   * - level engine
     - 328f7b3
     - +74.2
     - met, +191
     - 39,647
     - 6,433

With INT8 levels the worst path of each is in the tree that sums the corner
products (a pair sum's ``sum_q`` into ``sum_pair_q``), and the encoder's
layout estimate ends at ``out_o``, from the read pointer of its feature
buffer. Of the encoder's 9,963 added flops, 8,048 are in the 16 engines
(503 each), 1,729 in the output buffer, which is now split in two, and 186
in the encoder's own stages.

The level engine at commit 538ee93 gave the figures of the table with two,
three and four threads. The encoder was run there once. The figures
recorded earlier for the same RTL (commit 174d0fd) were 629,805 cells,
-8.6 ps (a resolution product of one engine) and met by 147 ps for the
encoder, and 36,590 cells, +78.7 ps and met by 199 ps for the level engine.

The marcher row is of the RTL with the marcher's lane and skip products in
shared modules, and gave the same figures as the RTL before that change.
The marcher's +7.4 ps of an earlier run was not reproduced on either. The
marcher was not run again for hint reading, which does not change its RTL,
nor were the binner, encoder, level engine, feature store and tag manager.
The feature store row is of earlier RTL whose logic has not changed since,
except the feature store's load assertions, which synthesis ignores.

The ray table's port path (-7.0 ps, -94.9 ps before hint reading) starts at
an input port with its 625 ps input delay, the background color of
``cfg_i``, and reaches its register through an unbuffered inverter that
drives two dozen loads. The ray generator's port path from ``ray_ready_i``
(-83.0 ps before) is no longer among its worst. The marcher alone reads
-107.3 ps, from the selected span of a walker's skip into its landing
product, through an unbuffered inverter with 23 loads. The layout estimate
meets the clock in every run, and synthesis trades any spare time for area,
so these figures float near zero from run to run. Copying a register to cut
its fan-out does not survive synthesis unless the copy holds a different
value. The marcher and ray table paths each had two attempts before hint
reading, and none since.

The marcher keeps its thread state in flops (137,482 flops in all,
``make synth SYNTH_TOP=ftb_marcher``), because each array is below the RAM
wrappers' macro threshold and two pipeline stages read different threads in
the same cycle.

Whole design
~~~~~~~~~~~~

The whole design with hint reading (``make synth`` at commit e2efbce, whose
RTL is that of 20bcee6, 8.4 minutes on four threads with the machine loaded
by other jobs, 15.1 minutes of processor time, 5.8 GiB at peak) has
2,168,819 cells, 447,992 flops, 938,188 um^2 and 550 macros (128 feature
banks, 32 occupancy memories and 390 register files). Its layout estimate
meets the clock with 31 ps to spare, its latest path still in a slab test
of the ray generator (``ta_high_q`` to ``near_tb_q``, a carry chain of about
30 full adders). Synthesis checks its own steps, and for the whole design it
proved the hierarchy, arithmetic, cells and netlist but only simulated a few
of its word, register and logic steps. No equivalence check of the whole
netlist was run. The worst path ending in each unit before buffering is
given below.

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - path
   * - ray table
     - -88.3
     - the compositor's ``acc_wr_q`` (a slot bit) to a lane's ``band_q``
   * - marcher
     - -17.1
     - a ray table lane's output FIFO read pointer to a lane's ``fetch_slot_q``
   * - ray generator
     - -8.5
     - ``rot_q`` to ``piece_q`` in a lane's camera rotation
   * - compositor
     - +28.3
     - ``l1_atten_q`` to ``l2_low_q``
   * - encoder
     - +57.9
     - a quad sum of an engine's tree into an adder's ``smaller_q``
   * - hint reader
     - +65.3
     - the filter's vertical pass (``v1_q`` to ``v2_q``)
   * - job unit
     - +143.6
     - ``cons_q`` to ``ar_entry_q``
   * - binner
     - +215.7
     - ``rd_addr_q`` to the read address of its store
   * - tag manager
     - +278.0
     - ``handback_next_q`` to a slot's ``wake_q``
   * - writeback
     - +356.2
     - a stride register to the drain's ``prep_num_q``
   * - AXI memory unit
     - +604.5
     - ``m_axi_awready_i`` to the write address slice
   * - feature store
     - +1,101.4
     - ``write_q`` to a bank's ``row_q``

The ray table's path starts at a slot bit of the compositor's accumulator
write, which reaches the write decoders of all four lanes through one
unbuffered inverter with 42 loads and 2.6 ns of slew before buffering. The
marcher's path ends behind a gate of the ray table's output FIFO that drives
23 loads. The writeback's path starts at the hint reader's stride register,
which synthesis shares with the drain's own register of the same value. The
total negative slack is -48,696 ps.

The slab test's extent product, which read -160.0 ps before the extent was
split into a nibble and a top-bit select, reads +141.0 ps (the complemented
extent copy into ``extent_low_q``), and the slab test's worst path reads
-5.7 ps (``near_neg_q`` to ``lo_q``). These two figures were taken outside
the make targets, by timing the netlist of the same run again with the
report restricted to the slab test's registers. That timing gave the run's
own slacks on the ray generator's and marcher's paths of the table, but it
also timed the reset tree from the reset synchronizer, which synthesis
leaves out, so its worst slack over the whole design is not that of the run.

The estimate's margin fell from 152 ps at commit 328f7b3 to 31 ps, on the
same slab path, and the worst slack before buffering from -160.0 ps in the
ray generator to -88.3 ps in the ray table, so the figure of 0 ps or more
before buffering is still missed. The three negative paths of the table
were not changed.

The whole design before hint reading (``make synth`` at commit 328f7b3, 5.5
minutes on four threads) had 2,075,669 cells, 425,839 flops, 920,425 um^2
and 534 macros, the estimate met by 152 ps, and before buffering -160.0 ps
in the ray generator (``extent_q`` to ``extent_piece_q`` in a lane's slab
test), ray table -45.2, marcher -25.3, compositor -17.5, encoder +35.2,
binner +110.5, job unit +130.7, writeback +262.6, tag manager +290.8, AXI
memory unit +521.0 and feature store +1,101.4. A second run on the same
commit gave the same figures to the cell. At commit c2576a9 the same target
gave 2,007,936 cells, 415,009 flops, 911,771 um^2 and 533 macros, the
estimate met by 186 ps, and before buffering -28.9 ps in the ray generator
(a slab test product), marcher +0.5, tag manager +9.8, compositor +32.0,
encoder +84.1 and ray table +103.2. A run at commit e2474ec gave the same
figures to the cell.

Gate-level simulation
---------------------

The synthesized netlist of the whole design runs in the simulator with the
cell models and without timing checks, so the gate-level tests check
function and reset, not timing, and they run outside CI (7 to 19 minutes of
processor time for each frame test). The netlist holds no assertions, and
the testbench runs on it without the files bound into the RTL hierarchy, so
only the testbench's own checks apply there.

The netlist of ``make synth`` at commit c2576a9, with foveated ray
generation, passes the tests below. Each frame test printed the same cycle
counts, counters and figures as its RTL run on the same commit (``make
top-NAME``). The runs shared the machine with other jobs, so the wall clock
times vary with its load more than the processor times do.

.. list-table::
   :header-rows: 1
   :widths: 14 26 40 10 10

   * - test
     - make target
     - content
     - processor time (min)
     - wall clock (min)
   * - ``mlp_fixed256``
     - ``make gate GATE_TEST=mlp_fixed256``
     - scene load over AXI, one frame at a fixed MLP latency of 256 cycles, compared with the model
     - 7.0
     - 17
   * - ``fov_cases``
     - ``make gate GATE_TEST=fov_cases``
     - seven foveated and plain frames on one scene, each compared with the model
     - 16.8
     - 30
   * - ``frame_fov_content``
     - ``make gate GATE_TEST=frame_fov_content``
     - the content frame foveated with all three rates (124,231 cycles), compared with the model
     - 19.3
     - 19
   * - ``reg_access``
     - ``make gate``
     - reset values, writes and error responses of every register over APB, the foveation registers included
     - 1.2
     - 2
   * - ``reset_x``
     - ``make gate-reset``
     - from unknown state, every control output known once reset is applied
     - 0.4
     - 0.5

Of the top-level tests only these four have run on the netlist. On the
netlist of commit e2474ec, ``make gate GATE_TEST=mlp_fixed256`` and ``make
gate-reset`` passed again.
On the netlist of commit 328f7b3, with INT8 levels, ``make gate`` with
its default ``reg_access`` and ``make gate-reset`` passed. No INT8 frame
has run on a netlist.

Layout
------

Flow and constraints
~~~~~~~~~~~~~~~~~~~~

Each unit is laid out alone with the stock OpenROAD flow on ASAP7, from one
``syn/config.mk`` and one ``syn/layout.sdc``, at the 2,083 ps clock, with
arrays over 4,096 bits as the platform's fakeram macros and timing signed
off at the slow (WC) and fast (BC) corners after extraction. Every input and
output has its own minimum (20 ps) and maximum (625 ps) delay against a port
clock that follows the clock tree's earliest and latest arrival at the
unit's registers, since the ports meet other units' registers on the same
tree. Each corner is timed in a mode of its own (``syn/corner_modes.tcl``),
so the port clock takes that corner's own arrival and a port is never
checked against the other corner's tree.

Every pin, ports included, is held to the 320 ps transition limit of the
ASAP7 cells, and every output drives the input pin of the port buffer that
the neighboring unit places (BUFx2, 0.577 fF), so that no output is left to
a slow edge that no limit checks. The inputs have ideal edges (no driving
cell), and each output's load is that one port buffer pin without the wire
between the units, so the transition limit is checked on the unit's own
wires only. M5 is blocked over each memory, so that the router reaches its
pins on M4 from the side and no signal wire crosses a memory on M5.

``make pnr-NAME`` lays out one line of ``syn/layouts.txt`` and fails when a
net is unrouted, the router's check finds a DRC violation with the
blockages in or in the final layout, a slack is negative or a pin is over
its transition limit at either corner. ``make equiv-NAME`` proves the routed
netlist equal to its RTL, and ``make pnr`` runs every line. ``make -j2
layouts LAYOUT_SET="job axi"`` lays out and checks the layouts named, each
whatever the other's result, with a log in ``build/pnr/NAME.log`` and a
summary at the end. The hold buffers are the cells that hold repair
inserted, as the layout check counts them.

Pieces laid out
~~~~~~~~~~~~~~~

The whole design (2.1 million cells) is past what the flow lays out here,
so the units are laid out at full size where they fit and otherwise as the
piece that repeats. The encoder is 16 level engines with a small input and
output stage, so one level engine stands for it (no parameter sets the
level count). The ray table is four lanes with admission and finalize
logic, laid out as one full lane and as the whole table at 8 slots. The
marcher is four lanes of two walkers, laid out as one walker at 4 threads
(its thread state scales with the thread count, its occupancy memories do
not), and the tag manager at 64 slots, since its per-slot state scales with
the slot count. The ray generator is laid out whole, and its row logic and
one lane alone. The hint reader is laid out whole, with its beat buffer in
eight register-file macros.

The whole marcher and the whole encoder were not laid out. The encoder's
input and output stage was never laid out alone, nor were the marcher
lane's geometry and resume memories and its request queue.

Layouts
~~~~~~~

.. list-table::
   :header-rows: 1

   * - layout
     - cells
     - macros
     - area (um^2)
     - utilization
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - transition slack WC / BC (ps)
     - hold buffers
     - equivalence
   * - job
     - 38,309
     - 0
     - 5,154
     - 49.9%
     - +229.2 / +1,010.5
     - +102.8 / +55.0
     - +135.4 / +219.2
     - 8,226 (21.5%)
     - proved
   * - compositor
     - 30,433
     - 0
     - 4,238
     - 47.6%
     - +148.5 / +1,011.3
     - +97.4 / +57.8
     - +129.6 / +218.6
     - 5,568 (18.3%)
     - proved
   * - level_engine
     - 48,163
     - 0
     - 6,076
     - 45.9%
     - +331.0 / +918.5
     - +100.7 / +57.3
     - +124.6 / +206.1
     - 7,576 (15.7%)
     - proved
   * - raygen
     - 290,708
     - 15
     - 44,687
     - 47.3%
     - +99.5 / +573.3
     - +78.9 / +39.8
     - +99.5 / +208.4
     - 70,968 (24.4%)
     - proved
   * - raygen_lane
     - 54,446
     - 0
     - 7,716
     - 47.6%
     - +109.8 / +878.4
     - +101.4 / +53.4
     - +125.7 / +221.7
     - 12,609 (23.2%)
     - proved
   * - raygen_row
     - 9,185
     - 0
     - 1,303
     - 48.4%
     - +139.1 / +1,005.7
     - +110.2 / +58.5
     - +130.8 / +224.2
     - 1,958 (21.3%)
     - proved
   * - writeback
     - 47,951
     - 32
     - 14,706
     - 45.2%
     - +316.7 / +952.0
     - +86.7 / +45.0
     - +104.4 / +210.5
     - 14,463 (30.2%)
     - proved
   * - binner
     - 37,672
     - 48
     - 18,060
     - 32.0%
     - +311.5 / +540.5
     - +117.6 / +46.8
     - +87.5 / +176.0
     - 8,090 (21.5%)
     - proved
   * - tagmgr_64
     - 35,477
     - 8
     - 6,705
     - 45.7%
     - +464.3 / +945.7
     - +110.1 / +54.2
     - +108.4 / +217.4
     - 6,752 (19.0%)
     - proved
   * - raytable_lane
     - 72,938
     - 18
     - 14,026
     - 47.0%
     - +98.9 / +430.9
     - +100.1 / +51.1
     - +102.8 / +199.6
     - 21,252 (29.1%)
     - proved
   * - marcher_walk_4
     - 72,123
     - 4
     - 20,465
     - 44.6%
     - +186.4 / +667.6
     - +93.9 / +54.2
     - +97.4 / +212.8
     - 19,973 (27.7%)
     - proved
   * - axi
     - 18,792
     - 15
     - 6,358
     - 34.4%
     - +273.0 / +528.1
     - +92.2 / +54.2
     - +97.5 / +215.7
     - 5,985 (31.8%)
     - proved
   * - feature_store
     - 93,097
     - 128
     - 443,215
     - 40.5%
     - +142.2 / +670.0
     - +82.1 / +24.2
     - +132.9 / +193.8
     - 36,500 (39.2%)
     - proved
   * - raytable_8
     - 81,533
     - 0
     - 9,898
     - 53.4%
     - +314.7 / +592.7
     - +66.7 / +40.7
     - +143.1 / +207.5
     - 25,606 (31.4%)
     - proved
   * - raytable (not run again)
     - 308,191
     - 80
     - 60,335
     - 46.7%
     - +200.5 / +512.1
     - +65.5 / +48.0
     - +86.7 / +201.1
     - 86,905 (28.2%)
     - proved
   * - hint_reader
     - 67,647
     - 8
     - 10,766
     - 46.5%
     - +271.4 / +992.0
     - +91.9 / +52.7
     - +109.2 / +206.9
     - 15,377 (22.7%)
     - proved

The rows come from ``make layouts``, whose check (``syn/check_layout.py``)
gives as transition slack the worst over every pin at that corner. The rows
of job, axi, raygen, raygen_lane and hint_reader are of the RTL with hint
reading at commit 354c2d6, whose RTL is that of 8da7e36, and the rows of
compositor, writeback, raytable_lane and raytable_8 of commit 20bcee6, with
the alpha floor, the ray's front and the hint burst. Each was run as
``make layouts LAYOUT_SET=NAME`` on two cores, two layouts at a time on a
machine loaded by other jobs. The rows of raygen_row and marcher_walk_4 are
from commit c0a290f, after the ray generator's Newton steps and the
marcher's skip products and walker turns were restructured, and those of
binner, feature_store and tagmgr_64 from commit ceb15df, whose RTL of those
units is the same. Hint reading changed none of these five nor the level
engine, apart from assertions in the ray generator's row logic, so they
were not laid out again. The row raytable is the whole ray table at 1,024 slots, laid out
outside the list at commit ceb15df (``make layouts LAYOUT_SET=raytable
LAYOUT_UNIT=ftb_raytable``), and was not laid out again after its
accumulators gained the ray's front. Every layout in the table routes every
net with no router DRC violation, meets setup, hold and the transition limit
at both corners and is proved equal to its RTL.

With ``make -j2 layouts LAYOUT_SET="hint_reader job"`` at commit 354c2d6
neither layout reached the floorplan. The stock flow's make file has no rule
for the floorplan's SDC file, which the floorplan step writes, and under the
shared job slots the flow asked for that file before the step had run. Each
layout of the table was therefore run by its own ``make layouts`` call.
Since commit cb47192 the flow of each layout runs serially under a parallel
make, and no run of several layouts under ``make -j2 layouts`` has been
recorded since.

The table below gives the layouts of the changed units before and with hint
reading, and the job and level_engine rows of the RTL with INT8 levels,
each with its run time on two cores. The run time of a layout includes its
synthesis.

.. list-table::
   :header-rows: 1

   * - layout
     - commit
     - cells
     - area (um^2)
     - setup WC / BC (ps)
     - hold buffers
     - run time, layout / equivalence (min:s)
   * - job
     - ceb15df
     - 30,913
     - 4,135
     - +214.3 / +1,032.2
     - 6,810 (22.0%)
     - not recorded
   * - job
     - 8d2f09a
     - 35,265
     - 4,732
     - +238.2 / +948.1
     - 7,702 (21.8%)
     - 2:28 / 0:10
   * - job
     - 354c2d6
     - 38,309
     - 5,154
     - +229.2 / +1,010.5
     - 8,226 (21.5%)
     - 10:01 / 0:47
   * - level_engine
     - ceb15df
     - 44,002
     - 5,563
     - +385.9 / +921.8
     - 6,901 (15.7%)
     - not recorded
   * - level_engine
     - 328f7b3
     - 48,163
     - 6,076
     - +331.0 / +918.5
     - 7,576 (15.7%)
     - 4:21 / 0:42
   * - raygen
     - c0a290f
     - 248,771
     - 38,763
     - +161.9 / +832.8
     - 55,935 (22.5%)
     - not recorded
   * - raygen
     - 354c2d6
     - 290,708
     - 44,687
     - +99.5 / +573.3
     - 70,968 (24.4%)
     - 29:41 / 3:21
   * - raygen_lane
     - c0a290f
     - 54,334
     - 7,686
     - +107.9 / +866.3
     - 12,587 (23.2%)
     - not recorded
   * - raygen_lane
     - 354c2d6
     - 54,446
     - 7,716
     - +109.8 / +878.4
     - 12,609 (23.2%)
     - 9:44 / 0:52
   * - axi
     - c0a290f
     - 18,577
     - 6,337
     - +241.3 / +511.5
     - 6,049 (32.6%)
     - not recorded
   * - axi
     - 354c2d6
     - 18,792
     - 6,358
     - +273.0 / +528.1
     - 5,985 (31.8%)
     - 7:00 / 0:10
   * - hint_reader
     - 354c2d6
     - 67,647
     - 10,766
     - +271.4 / +992.0
     - 15,377 (22.7%)
     - 15:32 / 1:08
   * - writeback
     - c0a290f
     - 44,052
     - 14,223
     - +557.2 / +1,075.7
     - 13,231 (30.0%)
     - not recorded
   * - writeback
     - 20bcee6
     - 47,951
     - 14,706
     - +316.7 / +952.0
     - 14,463 (30.2%)
     - 6:38 / 0:24
   * - compositor
     - ceb15df
     - 28,734
     - 4,044
     - +122.7 / +1,013.1
     - 5,142 (17.9%)
     - not recorded
   * - compositor
     - 20bcee6
     - 30,433
     - 4,238
     - +148.5 / +1,011.3
     - 5,568 (18.3%)
     - 7:48 / 0:21
   * - raytable_lane
     - ceb15df
     - 71,561
     - 13,370
     - +170.6 / +470.7
     - 20,515 (28.7%)
     - not recorded
   * - raytable_lane
     - 20bcee6
     - 72,938
     - 14,026
     - +98.9 / +430.9
     - 21,252 (29.1%)
     - 10:45 / 0:39
   * - raytable_8
     - ceb15df
     - 79,078
     - 9,642
     - +293.5 / +593.3
     - 24,846 (31.4%)
     - not recorded
   * - raytable_8
     - 20bcee6
     - 81,533
     - 9,898
     - +314.7 / +592.7
     - 25,606 (31.4%)
     - 9:58 / 0:37

The job unit's RTL at commit 8d2f09a, with the LEVEL words' INT8 and SCALE
fields, the descriptor versions, the scale refusal and PERF_BINS_EARLY, is
the same as at commit 328f7b3. The level engine's is the same at commits
8b74ddf and 328f7b3, and its layout gave the same figures on both.

With hint reading the raygen layout grew by 42,000 cells, 15,000 of them
hold buffers, and its setup slack at WC fell from +161.9 ps to +99.5 ps.
The writeback's fell from +557.2 ps to +316.7 ps, and raytable_lane's from
+170.6 ps to +98.9 ps, the lowest of the table.

The feature store is laid out at 40% utilization with 10 um halos around
its memories (``syn/layouts.txt``, ``syn/config.mk``), because at 50% with
2 um halos global routing stopped on congestion in the one-track channels
between them.

Hold buffers
~~~~~~~~~~~~

The hold buffers are those of the hold repair, with their share of the
layout's cells. They make up 15.7% (level_engine) to 39.2% (feature_store)
of the cells of the layouts in the table, and 28.2% of the whole ray table.
Hold is repaired with 60 ps in hand against a minimum port delay of 20 ps.
How much of the share that accounts for was not measured. With one port
clock latency over both corners and older RTL, job had 10,741 hold buffers
among 34,006 cells (31.6%), compositor 6,360 of 29,979 (21.2%), axi 7,102 of
19,404 (36.6%) and raytable_8 24,774 of 78,862 (31.4%).

DRC check of the DEF files
~~~~~~~~~~~~~~~~~~~~~~~~~~

OpenROAD's own DRC check, run on a routed layout read back from DEF, finds
markers that the router's check does not: 180 on job and 194 on tagmgr_64
(commit ceb15df) and 61 on raygen_row (commit c0a290f), on M1 to M6. Most
lie on one net (138, 151 and 37), as end-of-line keep-out, metal spacing
and a few minimum widths, and most of the others are corner spacing between
two nets on M2. The one marker looked at closely is an M2 jog of one track
between two vias of the same net. The router's own check of the same DEF
files finds none and counts 1,227, 1,374 and 429 line ends that a stricter
reading of the rules would flag, so the markers come from how the two
checks read the rules, not from the DEF round trip. Which reading the
platform's rules intend was not settled. This check is not part of ``make
pnr`` and has no make target.

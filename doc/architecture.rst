Foulard-TBR architecture
========================

The block is built from eleven units in one clock domain. Rays are generated
tile by tile, admitted into a 1,024-slot ray table, marched in segments of up
to eight samples, passed through the binner, encoded against 16 levels of
on-chip feature tables, shaded by the external MLP and composited in
per-ray order. Finished pixels collect in tile buffers and leave as two AXI
bursts per tile.

.. code-block:: text

            APB                                                     AXI
             |                                                       |
         +-------+  occupancy, features  +---------+  rd/wr  +-------+
         |  job  |---------------------->| ftb_axi |<------->| AXI4  |
         +-------+                       +---------+         +-------+
             | cfg, start                    ^ pixel bursts
             v                               |
        +--------+  rays x4  +----------+  pixels  +-----------+
        | raygen |---------->| raytable |--------->| writeback |
        +--------+  grant    +----------+          +-----------+
                              |  ^     ^ acc rd/wr
                    requests  v  | ends |
                         +---------+   +------------+
                         | marcher |   | compositor |
                         +---------+   +------------+
                              | samples      ^ pick, entries, hand-back
                              v              |
                         +--------+     +--------+  req/rsp  +-----+
                         | binner |---->|encoder |--------->|tagmgr|<--> MLP
                         +--------+     +--------+          +------+
                                            ^ corner reads
                                       +---------------+
                                       | feature store |
                                       +---------------+

Unit boundaries
---------------

Every channel between units is a valid/ready handshake with the payload held
stable while valid is high and ready low, except the strobes named below,
which are always taken. The payload types are in ``ftb_pkg``.

.. list-table::
   :header-rows: 1

   * - channel
     - from, to
     - kind
     - payload and rule
   * - ``cfg``, ``frame_start``
     - job, all
     - strobe
     - shadow copies, stable from the start strobe to frame done
   * - ``scene_ar``, ``scene_r``, ``desc_ar``, ``desc_r``
     - job, axi
     - valid/ready
     - read bursts of one client, beats in order, ``resp`` per beat
   * - ``pixel_aw``, ``pixel_w``, ``pixel_b``
     - writeback, axi
     - valid/ready
     - write bursts, W beats in AW order
   * - ``occ_wr``, ``feat_wr``
     - job, marcher and feature store
     - strobe
     - one beat of the scene image, only while the engine is idle
   * - ``ctx_grant``
     - raytable, raygen
     - valid/ready
     - a free tile context, allocated by the handshake
   * - ``tile_open``
     - raygen, writeback
     - strobe
     - context and tile coordinates, sent with the grant handshake
   * - ``ray``
     - raygen, raytable
     - valid/ready
     - four rays, lane k holding column ``4g + k`` of one tile row
   * - ``march_req``
     - raytable, marcher
     - valid/ready per lane
     - slot, first flag with geometry, start t and length
   * - ``seg_end``
     - marcher, raytable
     - valid/ready per lane
     - slot, count n, next t, ended; sent after the resume write
   * - ``sample``
     - marcher, binner, encoder
     - valid/ready
     - slot, index, position, t, delta
   * - ``slot_dead``
     - tagmgr, encoder and marcher
     - level
     - one flag per slot
   * - ``squash``
     - encoder, tagmgr
     - strobe
     - tag of a sample killed at the encoder input
   * - ``feat_rd``
     - encoder, feature store
     - fixed latency
     - 16 x 8 corner addresses, data two cycles later
   * - ``enc``
     - encoder, tagmgr
     - valid/ready
     - tag, t, delta, 32 features
   * - ``seg_count``
     - raytable, tagmgr
     - strobe
     - slot and count n of every segment, including n = 0
   * - ``seg_done``
     - tagmgr, raytable
     - strobe
     - slot whose segment is accounted
   * - ``pick``
     - tagmgr, compositor
     - valid/ready
     - slot and next index, the slot held from the handshake
   * - ``rb_rd``
     - compositor, tagmgr
     - fixed latency
     - tag, returns the entry with its valid bit two cycles later
   * - ``handback``
     - compositor, tagmgr
     - strobe
     - slot, next index, samples composited, terminate
   * - ``acc_rd``
     - compositor, raytable
     - fixed latency
     - slot, returns the accumulators two cycles later
   * - ``acc_wr``
     - compositor, raytable
     - strobe
     - slot and accumulators, sent in the cycle of the hand-back
   * - ``const_px``
     - raytable, writeback
     - valid/ready per lane
     - constant pixels of missing rays
   * - ``fin_px``
     - raytable, writeback
     - valid/ready
     - finalized pixels, one a cycle
   * - ``ctx_free``
     - writeback, raytable
     - strobe
     - context whose tile data has left
   * - ``tile_done``, ``write_error``
     - writeback, job
     - strobe
     - tile with both write responses back, error response seen

The accumulator read returns the value of the latest ``acc_wr`` to that slot,
including a write in the same cycle as the read. A slot admitted since its
last write reads as T = 0x800000, C and D zero. The return-buffer read
returns the entry as it stood at the read; a response landing in the same
cycle is seen by the wake-up check instead.

Shared pieces
-------------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``ftb_pkg``
     - sizes, widths, structs, register offsets
   * - ``ftb_assert.svh``
     - assertion macros with the ``FTB_`` prefix
   * - ``ftb_ram_sp``
     - single-port RAM wrapper
   * - ``ftb_ram_1r1w``
     - one-read-one-write RAM wrapper
   * - ``ftb_fifo``
     - valid/ready FIFO
   * - ``ftb_rst_sync``
     - reset synchronizer, asynchronous assertion and two-flop release
   * - ``ftb_fp16_mul``, ``ftb_fp16_add``, ``ftb_fp16_from_fixed``
     - combinational FP16 arithmetic
   * - ``ftb_exp2``
     - piecewise 2^-x, two stages

Units as built
--------------

Job unit
~~~~~~~~

``ftb_job`` decodes APB with one wait state: the access is decoded and read in
the first access cycle and a write lands in the completing cycle. The shadow
copies are presented as ``cfg`` from the cycle after a start is accepted,
together with FRAME_BUSY and the one-cycle ``frame_start`` strobe. The frame
ends one cycle after the last ``tile_done``. ``ftb_job_perf`` registers the
event strobes before counting, so a read sees the counters one cycle late.
``ftb_job_loader`` issues one 16-beat read a cycle while it has read
credit, 2,113 bursts for the whole image, and registers every beat before it
writes it as an ``occ_wr`` or ``feat_wr`` strobe. After an error response it
stops issuing and drains the bursts already issued without writing them.

AXI memory unit
~~~~~~~~~~~~~~~

``ftb_axi`` arbitrates the read clients round robin. Each read client has its
own data buffer (256 beats for the loader, 64 for the descriptor reader) and
a read is issued only when the buffer has room for all its beats counting the
bursts already outstanding, so ``m_axi_rready_o`` stays high. R and B are
registered on input. A write credit is held until the B response has been
passed to the writeback. W beats start at the earliest in the cycle after
their AW handshake. AR, AW and W each pass through a two-entry skid buffer
(``ftb_axi_slice``), so the readies returned to the clients and the valids at
the port come from registers. The read-address readies still depend on the
clients' own valid and length through the round-robin choice and the room
check.

Ray generator
~~~~~~~~~~~~~

``ftb_raygen`` runs four lane pipelines of 39 stages (camera 7, normalize 16,
reciprocal 10, slab 5, hit test 1) behind an issue register, one pixel per
lane a cycle. Work is issued against 64 credits of a RAM-backed output buffer,
so no stage stalls. The next tile's context is requested while the current
tile issues, through a two-entry tile queue. The origin is added to the rays
as they leave the buffer. The slab test uses ``tb = ta + 2^19 inv``, which is
the specified product with one multiply.

Ray table
~~~~~~~~~

``ftb_raytable`` holds one ``ftb_raytable_lane`` per lane. A lane keeps its
free list as a counter of never-used slots followed by a queue of freed
slots, the per-slot state in flops, and the accumulators in a one-read
one-write RAM of 256 x 120 bits. The compositor's accumulator reads always
win the RAM port, and writes in flight are forwarded. Continuation requests
wait in a per-lane queue as deep as the lane's slots and go ahead of new
admissions. A segment that ends its ray reserves a place in the finalize
queue when its count is sent to the tag manager, so ``seg_done`` never has
to wait. The queue has a place for every slot, because ending segments wait
for their samples at the tag manager for the MLP latency and a short queue
would limit them to its depth per round trip. ``ftb_raytable_finalize``
computes one pixel a cycle.

The length of a continuation is looked up when it leaves the queue, from the
band of the transmittance in the slot's latest ``acc_wr`` and from a two-bit
``since`` count per slot. ``since`` is set to 3 at admission and updated
when the segment end is taken: it becomes 0 when the end reports a contact
sample and otherwise counts up to 3.

A slot of a ray that ends normally is freed when finalize reads its
accumulators, which is after the accounting of its last segment. An
``acc_wr`` with ``terminate`` set marks the slot terminated and places it in
a second finalize queue, also as deep as the slot count, so that it can
never be full. The two queues take turns at the finalize read. From then on
the slot waits for two events in either order: the ``seg_done`` of its open
segment, which always follows the marcher's segment end because the count is
sent only after it, and the finalize read. The second of them frees the
slot. A terminated slot never requests another segment and never enters the
normal finalize queue, even when its last segment end reports the ray ended,
and the place reserved for that segment is released. A finalize read that
would free a terminated slot waits for one cycle when the accounting side
frees another slot of the same lane, because each lane takes one free a
cycle.

The orderings of termination (T), the segment end (E) and the accounting (D)
of the open segment are settled as follows. D always comes after E and after
T, since accounting needs the final hand-back of the segment.

.. list-table::
   :header-rows: 1

   * - order
     - outcome
   * - T, E, D
     - the marcher ends the segment early (dead slot), its count is sent, D frees the slot if the finalize read is done
   * - E, T, D
     - the count is already out, D requests nothing and frees the slot if the finalize read is done
   * - E, D, then the finalize read
     - the read frees the slot
   * - T on the last sample with E in and the ray not ended
     - D finds the slot terminated and queues no continuation
   * - finalize read in the cycle of D
     - the read frees the slot, D does not

The ray table reports the slots in use each cycle (registered) and one
segment strobe per count it sends, so every segment end is counted once,
n = 0 included.

Occupancy marcher
~~~~~~~~~~~~~~~~~

Each ``ftb_marcher_lane`` holds sixteen thread contexts and examines one
grid point a cycle. A round-robin pick issues the point of a thread and adds
dt to its t in the first cycle, and the thread is written back in the
second, so a thread issues at most every other cycle and the others fill the
gaps. The point passes through the four-stage position pipeline
(``ftb_marcher_pos``), whose clamped output addresses the occupancy RAMs
directly, and a select stage, and reaches the decision stage six cycles
after its issue. The coarse grid (16 x 256 bits) and the fine grid (1,024 x
256 bits, four fine words a row) of each lane are single-port RAMs, written
by the scene loader while the engine is idle and read once per point. A
point is occupied when both its coarse bit and its fine bit are set. A
coarse cell is empty for skipping when its coarse bit is clear or its fine
word is zero. Each lane also keeps one bit per block of 4^3 coarse cells,
set when any coarse bit of the block is set. It is held as four bits per row
of the coarse grid, written with the row, and combined over the four rows of
a block when a point is looked up. Like the grid, these bits are not cleared
by reset. A skip from a point whose block is empty clears the whole block.

A thread that is walking an occupied coarse cell issues ahead of its
decisions, up to two points more than the segment can still take. At the
start of a segment and after a skip it probes, issuing its next point only
when the previous one has been decided, so a point that lands in an empty
cell has no issues behind it to waste. The decision stage, in issue order
per thread, does one of the following:

.. list-table::
   :header-rows: 1

   * - point
     - action
   * - past t_far
     - close the segment with ended set
   * - slot dead
     - close the segment with the samples emitted so far
   * - occupied
     - emit the sample, apply the contact limit, look ahead when the limit is reached
   * - occupied, while looking ahead
     - close the segment, resuming at this point
   * - in an occupied coarse cell, fine bit clear
     - record an unoccupied point
   * - in an empty coarse cell
     - drop the thread's later points and start a skip

A segment that has taken its last sample goes on examining the ray, with
skips, until it finds the next occupied point, which becomes the resume
point, or passes t_far, in which case the segment end reports the ray ended.
A ray whose last samples fill a segment therefore needs no further segment
of n = 0 with its round trip through the tag manager. A thread that closes
or skips drops its points still in flight. The skip takes longer than the
pipeline, so when it returns no point of the thread is left and the thread
issues from the new t at once. An empty cell costs a thread 17 cycles.
Closed threads retire when their last point has passed, writing the resume
state (next t and whether the last examined point was occupied) before the
segment end.

The skip (``ftb_marcher_skip``, ten stages) finds a t offset E up to which
the ray provably stays in the current coarse cell, or block, and moves the
thread to the first grid point past it. For each axis, with g the distance
in position units from the point to the face of the cell or block it moves
towards, less one, the position after an offset x grows by less than x |d|
2^-17 + 1, so every offset up to ``floor(g b / 2^21)`` stays inside when b
is at most 2^38 / |d|. The bound b is the reciprocal magnitude less its
2^-13 share and one, and 2^28 on a parallel axis. An exhaustive check of
every magnitude from 2^10 to 2^23 (``dv/unit/marcher/recip_bound.py``, run
by ``make unit-marcher-1``) shows b |d| below 2^38. The reciprocal of the
Camera section overestimates by at most 4.5 x 10^-5. The position is clamped
to the grid, so an axis in an outer cell or block moving outwards never
leaves it and gives no limit. E is the smallest of the three. The number of
whole steps is ``(E R) >> 26``, with R = floor(2^26 / dt) found one bit a
cycle whenever DT changes and read as zero until it is done, which is low by
at most one, so the thread lands one or two steps past it, whichever is the
first point beyond E. Every rounding makes the jump shorter, and a short
jump costs one more skip.

Samples enter a 16-entry queue per lane. A credit is taken at every issue
and returned when the point is dropped or its sample leaves the queue, so
the pipeline never stalls. The four lanes share the binner port round robin,
one sample a cycle.

Binner
~~~~~~

``ftb_binner`` is a four-entry queue in this build.

Encoder and feature store
~~~~~~~~~~~~~~~~~~~~~~~~~

``ftb_encoder`` checks the dead flag in its input stage and sends a squash
strobe one cycle after the handshake for a dead sample. A live sample takes a
credit of the 16-entry output buffer and enters the 16 ``ftb_level_engine``
instances, which take 10 stages to the buffer: the resolution multiply, the
index products, the feature read (two cycles), three FP16 multiply stages and
three FP16 add stages. ``ftb_feature_store`` holds 128 banks of 2,048 x 32
bits, each a single-port RAM with an output register.

Tag manager
~~~~~~~~~~~

``ftb_tagmgr`` issues one request a cycle from a registered output, counting
credit from the request handshake to the response. A response frees its
credit in its own cycle. The sideband and result RAMs hold 8,192 entries
each. One ``ftb_tagmgr_slot`` instance per slot takes every event on the slot
in one update. Slots to be queued for the compositor or reported accounted
are collected in pending vectors and drained one a cycle, lowest slot first,
into the 1,024-entry ready queue or the ``seg_done`` strobe. No request is
issued in the first 256 cycles after reset.

Compositor
~~~~~~~~~~

``ftb_compositor`` holds 16 contexts. A context issues its next return-buffer
read when its previous read has returned, three cycles apart. The
transmittance loop is three cycles (select, two 24 x 12 partial products,
sum and write back), and the weight is taken as the difference of the old
and new transmittance less one when the discarded low bits of ``T a`` are
nonzero, which equals ``(T alpha) >> 23``. An invalid entry, or index
SegMax, travels down the pipeline behind the samples and triggers the
accumulator write and the hand-back in one cycle. The threshold comparison
is built and early termination is off (``EarlyTerm``).

Tile writeback
~~~~~~~~~~~~~~

``ftb_writeback`` keeps four lane banks of 8 contexts x 64 pixels x 80 bits.
Finalized pixels have priority over constant pixels on a bank. Tiles drain in
the order they fill, one 64-beat color burst followed by one 16-beat depth
burst assembled from the depths read with the color beats. A context is freed
when its last W beat is accepted and the tile is reported done after its
second B response.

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
     - tagmgr, encoder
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

``ftb_job`` decodes APB with one wait state. The address and direction are
registered in every cycle, so the access is decoded from the values of the
setup cycle and read in the first access cycle, and a write lands in the
completing cycle. Whether a write to DQ_BASE, DQ_SIZE or DQ_CONS is refused
is also decided in the first access cycle. A CTRL request is evaluated in the cycle after its write. The
shadow copies are presented as ``cfg`` from the cycle after a start is
accepted, together with FRAME_BUSY and the one-cycle ``frame_start`` strobe.
The frame ends one cycle after the last ``tile_done``. The reset values of
SEG_TABLE0, SEG_TABLE1 and CONTACT are local parameters at the top of
``ftb_job``.

``ftb_job_queue`` holds the queue registers and one descriptor. It walks the
states idle, address, data, check, ready and loading. A fetch leaves idle when
the queue runs and the next entry differs from DQ_PROD. The next entry is
DQ_CONS, or the entry after it while a frame from the queue runs. The eight
beats are placed field by field into a copy of the frame parameters as they
arrive, and the check cycle after the last beat registers the malformed flag
and the tile count. A malformed descriptor therefore halts the queue as soon
as it has been fetched, even while the previous frame still runs. From ready
the descriptor starts its scene load when the engine is idle and no load is
pending, or starts its frame in the first cycle with FRAME_BUSY clear, and
the queue returns to idle. The next fetch leaves idle in the following cycle.
A fetch or load under way when the queue stops is marked and dropped at its
end, and a halt is only recorded while ENABLE is set.

Between two frames of a queue whose next descriptor has been fetched,
FRAME_BUSY is low for exactly one cycle: the frame ends one cycle after its
last ``tile_done`` and the next one is accepted in the cycle FRAME_BUSY
reads clear.

``ftb_job_perf`` registers the event strobes before counting, so a read sees
the counters one cycle late. PERF_CYCLES adds FRAME_BUSY as registered, and
every other counter runs from one frame start to the next.

``ftb_job_loader`` issues one 16-beat read a cycle while it has read
credit, 2,113 bursts for the whole image, and registers every beat before it
writes it as an ``occ_wr`` or ``feat_wr`` strobe. After an error response it
stops issuing and drains the bursts already issued without writing them. It
takes its base from SCENE_BASE or from the descriptor that started it. The
occupied box is built in two stages behind each coarse beat: the first ORs
the 16 x 16 plane into a row mask and a column mask, the second finds the
lowest and highest set bits and widens a running box. The plane index gives
z. ``occ_box`` is empty from reset and from the start of a load, and takes
the running box at the end of a clean load.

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
admissions. A segment that ends its ray reserves a place in the 16-entry
finalize queue when its count is sent to the tag manager, so ``seg_done``
never has to wait. A slot is freed when finalize reads its accumulators.
``ftb_raytable_finalize`` computes one pixel a cycle.

Occupancy marcher
~~~~~~~~~~~~~~~~~

Each ``ftb_marcher_lane`` holds six thread contexts with a two-cycle step
loop: a round-robin pick with the add ``t + dt`` in the first cycle and the
compare with t_far in the second. Samples pass through a four-stage position
pipeline (``ftb_marcher_pos``) into an eight-entry queue fed against credits.
Geometry and resume state sit in separate per-lane RAMs. The occupancy
copies (16 x 256 bits of coarse grid in flops, 1,024 x 256 bits of fine grid
in a single-port RAM per lane) are written by the loader and not yet read.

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

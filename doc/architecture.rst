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
which are always taken. The payload types are in ``ftb_pkg``. The layout
constraints take every port as registered on both sides. The tag manager
meets that, and the binner does except for ``in_ready_o``, which depends on
the brick of the sample at ``in_i`` because only that brick tells whether
the sample can join an open bin when no bin is free. That path stays.
Registering the port would take a two-entry skid buffer of 133-bit samples
and a cycle ahead of the brick table. The path is a 64-entry lookup of the
brick table and met the port delays in the binner's layout, which was made
before the early close joined it.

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
     - slot, next index, samples composited, terminate, slot in one-hot
       groups
   * - ``acc_rd``
     - compositor, raytable
     - fixed latency
     - slot, returns the accumulators two cycles later
   * - ``acc_wr``
     - compositor, raytable
     - strobe
     - slot, accumulators and terminate, sent in the cycle of the hand-back,
       slot in one-hot groups for each lane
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

The hand-back and the accumulator write also carry their slot in one-hot
groups, registered by the compositor with the rest, so that the per-slot
decoders of the tag manager and of the ray table lanes are driven by these
registers and not by the binary slot. In the hand-back, bit j of
``hot_high`` is set when slot / 32 equals j and bit j of ``hot_low`` when
slot mod 32 equals j. In the accumulator write, lane k = slot mod 4 and
index i = slot / 4 set bit i / 16 of ``hot_high[k]`` and bit i mod 16 of
``hot_low[k]``, and the groups of the other lanes are zero. Every group is
zero in a cycle without a hand-back, so a slot's decode is the AND of one
bit of each of its groups, with no valid term. The binary slot still
addresses the RAMs, the FIFOs and the forwarding compare.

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
     - reset synchronizer, asynchronous assertion and two-flop release, with
       a second last stage for the port registers
   * - ``ftb_fp16_mul``, ``ftb_fp16_add``, ``ftb_fp16_from_fixed``
     - combinational FP16 arithmetic
   * - ``ftb_exp2``
     - piecewise 2^-x, two stages

The synchronizer has two last stages loaded from the same first stage, so
both of its outputs release on the same edge. One resets the engine. The
other, kept apart from it in synthesis (``async_reg``), resets only the
registers that drive ports in reset: the AXI memory unit, the tag manager's
request register, the APB response registers and the interrupt status and
enables. Its net has 205 clear pins against about 70,800 on the engine's, so
the paths from ``rst_ni`` to those ports do not pass the engine's reset tree.

Every module states its checks at the end of its body with the macros of
``ftb_assert.svh``, which ``FTB_NO_ASSERT`` compiles out for synthesis, the
layouts and the proofs. ``FTB_ASSERT``, ``FTB_ASSERT_HS`` (valid held and
payload stable until ready), ``FTB_ASSERT_KNOWN`` and ``FTB_COVER`` are
concurrent on ``clk_i`` and disabled while ``rst_ni`` is low, and
``FTB_ASSERT_CLK`` names its clock and reset. A module with a clock and no
reset uses ``FTB_ASSERT_NORST``, on ``clk_i`` and never disabled, whose
property must hold from any register state or wait with ``##n`` until the
stages it reads have been loaded. A combinational module uses
``FTB_ASSERT_COMB``, a deferred immediate assertion (``assert final``)
placed as a module item, which the simulator, Verilator and slang all take.
Verilator judges it before the nonblocking updates of the same time step, so
it is kept to logic without registers, and the reset synchronizer checks its
asynchronous drop on the clock edge instead. These modules include the
header just before their checks. ``ftb_top`` checks the port rules of the
specification (reset, APB wait states, AXI bursts and outstanding counts,
held requests). ``make assert-probes`` applies a one-line fault for each
port rule and for checks of many of the other modules to a copy of the
tree, and passes when each fails its test with that check's message
(``dv/tests/cases/ftb_assert_probes.tsv``, which names the check of each
row). Modules of the ray table, marcher, binner, encoder and job block have
checks that no row shows firing (Foulard-TBR results, Assertion probes).

Units as built
--------------

Job unit
~~~~~~~~

``ftb_job`` holds frame control, scene load control and the interrupt
status, and ``ftb_job_regs`` the APB decode, the register file and the
shadow copies. ``ftb_job_regs`` decodes APB with one wait state. The address and direction are
registered in every cycle, so the access is decoded from the values of the
setup cycle and read in the first access cycle, and a write lands in the
completing cycle. Whether a write to DQ_BASE, DQ_SIZE or DQ_CONS is refused
is also decided in the first access cycle, and so is the range check of
DQ_PROD, DQ_CONS and DQ_SIZE, which compares byte 0 of ``pwdata`` with the
other indices when its strobe is set. A CTRL request is evaluated in the cycle after its write.
The origin check of POSE and the scale check of the LEVEL registers are
computed in every cycle and registered, because the registers settle two
cycles before a request is evaluated, so ERR_ORIGIN and ERR_SCALE add no
logic ahead of the start decision beyond their two flags. The shadow copies are presented as ``cfg`` from the
cycle after a start is accepted, together with FRAME_BUSY and the one-cycle
``frame_start`` strobe.
The frame ends one cycle after the last ``tile_done``. The reset values of
SEG_TABLE0, SEG_TABLE1 and CONTACT are local parameters at the top of
``ftb_job_regs``.

``ftb_job_queue`` holds the queue registers and one descriptor. It walks the
states idle, address, data, check, ready and loading. A fetch leaves idle when
the queue runs and the next entry differs from DQ_PROD. The next entry is
DQ_CONS, or the entry after it while a frame from the queue runs. A flag
set when the queue starts a frame and cleared at frame done marks that
case, and only that frame's done advances DQ_CONS. The eight beats are placed field by field into a copy of the frame parameters as
they arrive, and the check cycle after the last beat registers the malformed
flag and the tile count. The scale check of the LEVEL words, which arrive in
the last two beats, is registered there as a flag of its own, because it
counts only from version 2 as FORMAT stands in the accept cycle. A third flag
is loaded from the next values of both flags and of FORMAT, so that the
start and halt decisions read one flop, as before the check, and still
follow a FORMAT write that lands before the accept cycle. A read error or a malformed flag is kept in ready
and halts the queue only once that flag is clear, so a faulty descriptor
fetched during a frame waits for the frame's done and the advance of
DQ_CONS. From ready the descriptor starts its scene load when the engine is
idle and no load is pending, or starts its frame in the first cycle with
FRAME_BUSY, the loader's busy flag and LOAD_PENDING all clear, and the queue
returns to idle. STATUS.LOAD_PENDING reads the register request ORed with a
descriptor waiting in ready for its load. The next fetch leaves idle in the
following cycle. A fetch or load under way when the queue stops is marked
and dropped at its end, and a halt is only recorded while ENABLE is set.

The hint registers are shadowed like the others, and the frame's read flag
is HINT_CTRL.READ with HINT_STATUS.STALE as both stand in the accept cycle,
read from their flops. The overlap check of the two hint surfaces is
computed in two register stages behind the registers: the distance between
the bases in 4 KiB pages, cut to 9 bits with a flag for 512 pages or more,
and its comparison with W H shifted by 7. A register write lands at least
three cycles before any decision cycle it could affect, so the decision
reads a settled flag, and an assertion compares it with the full 40-bit rule
at every decision. In the queue the distance and the product W H are
registered in every cycle from the descriptor fields, and PREV_HINT_BASE
arrives in the sixth beat, at least two cycles before the check cycle. Below
version 3 the queue presents the hint fields at their reset values. The
frame ends only when the tile count has reached zero and the hint reader
reports itself idle, which keeps the frame end where it was whenever the
reader is already idle.

Between two frames of a queue whose next descriptor has been fetched,
FRAME_BUSY is low for exactly one cycle: the frame ends one cycle after its
last ``tile_done`` and the next one is accepted in the cycle FRAME_BUSY
reads clear.

``ftb_job_perf`` registers the event strobes before counting, so a read sees
the counters one cycle late. PERF_CYCLES adds FRAME_BUSY as registered, and
every other counter runs from one frame start to the next. The encoder cause
counters are shadowed by running counts from the first issue of the frame,
copied out at every issue, so that the cycles after the last issue never
reach them. A bin counts as closed only from the cycle after it fills, ages
or closes early, so that cycle counts as OPEN. The lane counters add while FRAME_BUSY is set, as registered.
PERF_BIN_PEAK follows the sample count of every bin closed by age or early.

``ftb_job_loader`` issues one 16-beat read a cycle while it has read
credit, 2,113 bursts for the whole image, and registers every beat before it
writes it as an ``occ_wr`` or ``feat_wr`` strobe. After an error response it
stops issuing and drains the bursts already issued without writing them. The
error reaches it four cycles after the R handshake, through the read data
register and the beat buffer, whose RAM adds two cycles. Until then it can
still be granted a burst each cycle, but only while the AR slice's skid
register is empty, so its own request register, the slice and those grants
hold at most six bursts that are handshaken on AR from the error's cycle on,
at most one of them in that cycle. It
takes its base from SCENE_BASE or from the descriptor that started it. The
occupied box is built in two stages behind each coarse beat: the first ORs
the 16 x 16 plane into a row mask and a column mask, the second finds the
lowest and highest set bits and widens a running box. The plane index gives
z. ``occ_box`` is empty from reset and from the start of a load, and takes
the running box at the end of a clean load.

The loader reports a load done only once no write of it is in flight. An
``occ_wr`` lands in the cycle it is offered, and a ``feat_wr`` waits one
cycle in the feature store's level copies, which the loader follows with a
flag of its own. The last write of a clean load is a feature write offered
in cycle w, so the load is done in cycle w + 2, SCENE_VALID and SCENE_DONE
read set from w + 3, and a frame is accepted no earlier than w + 3.
``ftb_job`` asserts that no loader write is pending when it accepts a frame.

The foveation registers are shadowed like the other S registers. A
descriptor's foveation words and its LEVEL words whole are placed into the
fetched copy with the other fields, and ``ftb_job_queue`` drops what the
version in DQ_CTRL.FORMAT does not read as it presents the copy to the
shadow copies. Below version 1 foveation is off with a zero gaze and radii,
and below version 2 every level is FP16 with SCALE at its reset value
(0x3C00). The specification leaves the gaze, radii and SCALE of such a frame
free. With
LATE_GAZE set from version 1 it presents the live FOV_GAZE and FOV_RADII
registers instead, so the accept cycle latches them as they stand before
any write completing in it.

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
check. They are kept that way because the path meets the clock with the port
delays of the constraints when the unit is synthesized alone: the loader's
length to ``scene_ar_ready_o`` is the latest path of the layout estimate,
met with 147 ps to spare with the hint client added (``make synth
SYNTH_TOP=ftb_axi`` at commit 8da7e36). The slices' data registers are not
reset, only their valids.

The hint reader is a fourth read client. It has no data buffer in
``ftb_axi``, because the reader reserves room in its own beat buffer before
it requests a burst and takes every beat. The three clients with requests
are granted round robin, starting after the client granted last, so with the
hint client quiet the descriptor and scene clients are granted as before.

Ray generator
~~~~~~~~~~~~~

``ftb_raygen`` walks the image in regions of 4x4 tiles and issues one work
tile of 256 rays per context grant. Region rates come from
``ftb_raygen_rate``, which issues the regions in raster order into a
six-stage pipeline: the gaps between the gaze and the region's first and
last pixel on each axis (a subtraction each), the distance per axis (a
select, zero when the gaze lies within the region's span), each square as
two 16 by 8 bit pieces, the sum of the pieces, the sum of the two squares,
and the comparisons against R1 squared and R2 squared with the rate
select. The squared radii are formed in the same way from the frame's
shadow values in the three cycles after the start, before the first
comparison. Rates wait in a four-entry queue, and a region is issued only
while the pipeline and the queue together hold fewer than four, so the
rates run up to four regions ahead of the walk. With foveation off the
pipeline still runs and every rate is 1.

The walk holds the region's origin and the current work tile, and a grant
is taken only while the rate of the region is at the head of the queue. A
grant steps the work tile by the rate within the region, to the next row
of work tiles, or to the next region, whose rate is then popped. Work
tiles that start outside the image are never visited, because the step
tests the next position against the image edge. Since a work tile takes 64
issue cycles and the tile queue holds the next one, the rate of the next
region is known long before the ray path could run dry. The unit test
checks this on frames at full rate with every region at rate 4.

At issue, each lane's block center is formed in half pixels, ``2 X0 + r``.
A work tile starts on a multiple of its rate, so the center is the work
tile coordinate above the rate's bits, followed by the block index and
the offset ``r``, without an adder. The walk counts the work tile's output
tiles inside the image on each axis at the grant, and a lane's block is
outside when its output tile within the work tile is not below that
count. The outside flags travel with the bundle tag, and the range of an
outside ray is cleared before it enters the output buffer, so it leaves
as a miss with ``outside`` set.

Four lane pipelines of 47 stages (camera 9, normalize 19, reciprocal 12,
slab 6, hit test 1) run behind the issue register, one block per lane a
cycle. The coordinate stages (``ftb_raygen_coord``, ``u = 8 (2 X0 + r) -
CX`` and its product with INV_FX) and the rotation products
(``ftb_raygen_rotate``) are one module each, used by every lane's camera
and by the row. The product with the inverse focal length is formed from
6-bit pieces of each half of it, which the next stage sums into the halves.
The scale product of the normalization is formed from
pieces of at most 14 by 4 bits, summed into four partial products in the
next stage. The rotation products of the camera and row stages and the slab
products take one stage more, because each register that feeds them drives
a dozen or more multipliers. They are formed as pieces of at most 13 by 7
bits (rotation) and 16 by 5 bits (slab, from 4-bit pieces of ``box_lo - o``
with the top piece signed), which the next stage sums three at a time into
the partial products. In the same way each Newton step of the reciprocal forms
``m y`` as two 16 by 8 bit products and sums them in the next stage, so a
step takes four stages. The product ``y c`` of each step, in the reciprocal
and in the reciprocal square root, is likewise formed as two products of y
with the inverted halves of b and summed in the step's last stage. These two
stages are one module (``ftb_raygen_newton_scale``), whose parameters give
c as 2^17 - b or 3 2^16 - b and the shift of the result. The
coordinate stage holds u twice, one copy complemented so that synthesis
keeps both, and each copy drives one half of the product. The squares of the normalization are taken from
the low 13 bits and the high 14 bits of each component, as three products
that the next stage sums. Each of these is formed a stage earlier from two
pieces of its second factor (14 by 8 bits), since the camera's output
register drives all of them. Terms shared by a row (the y products and the
z term) are computed once in ``ftb_raygen_row`` and added in each lane's last camera stage. The frame constants of the slab test (``box_lo - o``, the box extent
``bhi + 1 - blo`` and the parallel-axis inside flags per axis, and the empty
flag) are computed once from ``cfg`` and ``occ_box_i`` and copied into each
lane. The slab test uses ``ta = (box_lo - o) inv`` and ``tb = ta + 2^15
(bhi + 1 - blo) inv``, which equal the specified products.

Work is issued against 64 credits of the output buffer, so no stage stalls.
The buffer is split into three one-read one-write arrays of 64 entries,
each written in the cycle its fields are final: the directions after the
normalization, the reciprocals and parallel flags after the reciprocal
stage, and the hit flag, t_near, t_far and the bundle tag after the hit
test. Only the entries of complete bundles are read, and an entry is never
rewritten before it has been read because issue stays within the credits.
The arrays hold their read data until it moves into an output register,
which keeps the macros' clock-to-output time off the ray port. A new entry
is read whenever the read data is free or moves in the same cycle. After the
output register the origin is attached to every hit, and the geometry of a
missing ray reads as zero.
The next tile's context is requested while the current tile issues,
through a two-entry tile queue.

The start stage of hinted rays (``ftb_raygen_start``, one per lane) sits
behind the output buffer, where a ray can wait for its hint. The range array
of the buffer is read ahead into a join register, which waits until every
lane whose ray hits holds its hint. The start stage then takes eight stages:
d, the pieces of ``d R`` (12 by 6 or 7 bits), two partial sums, k0, the
pieces of ``k0 dt'``, their sum, ``t_near + k0 dt'``, and the compare with
t_far and the select. A stage after the lanes forms the bundle's hint counts,
and the bundle enters a 16-entry queue with credits of its own, from which
the direction and reciprocal arrays are read. The output buffer holds 128
entries, because the credit round trip now exceeds 64 cycles, in the same
15 register-file macros. By the stage count, rays take about 12 cycles
more from issue to handover, at the same rate.

Each lane holds up to two hints and a debt counter of 22 bits, enough for a
whole frame. A ray that needs no hint (a miss, or every ray when the frame
does not read hints) takes a held hint or, if none is held, adds a debt, and
the lane drops hints while it owes, so a lane never holds a hint and a debt
at once and a miss never waits for its own hint. It waits, however, behind a
hit of its bundle or of an earlier bundle that waits for its hint. R is
formed by a restoring division of 25 cycles after the frame start
(``ftb_raygen_recip_step``), and with hint reading on the join holds rays
until it is ready. An assertion checks that nothing is held or owed at a
frame start, which relies on the frame end waiting for the hint reader.

Hint reader
~~~~~~~~~~~

``ftb_hint_reader`` walks the frame's work tiles as the ray generator does,
with an instance of its own of ``ftb_raygen_rate``, and for each work tile
reads the hint beats of the work tile and the ring around it. The fetch
stage (``ftb_hint_reader_fetch``) keeps up to eight work tiles in flight in
walk order, reserves room for a whole work tile (up to 36 beats) in a
256-beat buffer (``ftb_ram_1r1w``) before its first burst, and issues one
burst per tile row, split at a 4 KiB boundary. The filter
(``ftb_hint_reader_filter``) takes the beats of each work tile in order and
forms the window minimum in two passes, a horizontal pass over a tile row of
blocks and a vertical pass over the previous eight rows of blocks, with the
flag of a coarser code ORed in the same way and the refresh stripe and read
errors applied at the end. Finished block rows wait in an eight-entry queue
and are handed to the four lanes together through four-entry queues, one
hint per ray of every work tile, outside rays included. The reader issues
nothing while the frame does not read hints, and reports idle when nothing
of the frame is outstanding.

At a read latency of 256 cycles a work tile takes 65 cycles at rate 1, 68 at
rate 2 and 111 at rate 4 (``make unit-hint``), because a rate-4 work tile
needs about 5.5 bursts and the 16 outstanding reads hold the reader to
that pace. Misses never wait for their hints, so the all-miss frame keeps
its rate.

Nearly all of the ray generator's flops are pipeline registers, written and
read in every cycle. Its delay lines stay in flops as well. The largest, the
direction held across the reciprocal square root (14 stages of 81 bits in
each lane), is 1,134 bits, which the RAM wrapper would keep in flops. Mapped
to the register-file macro it would take two 128 x 64 macros of 275 um^2
each, more than its flops take, and one buffer shared by the four lanes
would take six macros.

Ray table
~~~~~~~~~

``ftb_raytable`` holds one ``ftb_raytable_lane`` per lane. A lane keeps its
free list as a counter of never-used slots followed by a queue of freed
slots, the per-slot state in flops, and the accumulators in a one-read
one-write RAM of 256 x 135 bits, the accumulators with the ray's front. The compositor's accumulator reads always
win the RAM port. A write lands in the RAM in its own cycle, so a read in a
later cycle finds it there. A write in the cycle of a read is kept in a
register with its index and taken instead of the RAM data when the read
index, registered with the read, matches it a cycle later. The comparison
therefore runs between registers, and the compositor's write port drives
only the RAM and that register.

A ray with ``outside`` set takes the constant path whatever its hit flag.
Its pixel carries ``outside`` and completes its context's count at the
writeback, which writes nothing for it, and it is left out of
``perf_rays_o``, which is registered.

The ray ready still depends on the rays offered. A lane takes a hit ray when
it has a free slot and any other ray when its constant queue has room, and
``ray_ready_o`` is the AND of the four lanes. The path from the ray
generator's output register through that choice back into it is short, one
multiplexer and one AND gate, and a ready from registers alone would either
hold a bundle of misses whenever some lane is out of slots or cost a
four-ray skid buffer.

A hit ray is taken whenever its lane has a free slot. Its first-segment
request (slot, t_near and geometry, 293 bits) waits in a per-lane queue of
admitted rays, and accounted segments that continue wait in a second
per-lane queue of slot indices. Both queues are as deep as the lane's slots,
so neither can be full while a slot is free, and a lane whose marcher is
busy never holds the ray generator until it runs out of slots. The queue of
admitted rays is a one-read one-write RAM of 256 x 293 bits per lane, ten
register files of 128 x 64 in the macro build. The request
stage takes at most one request a cycle into a four-entry queue towards the
marcher, a continuation ahead of a first segment. Continuations go first
because their rays already hold a slot and samples in flight, and finishing
them returns slots, while a waiting first segment only delays a ray that has
not started. A segment that ends its ray reserves a place in the finalize
queue when its count is sent to the tag manager, so ``seg_done`` never has
to wait. The queue has a place for every slot, because ending segments wait
for their samples at the tag manager for the MLP latency and a short queue
would limit them to its depth per round trip. ``ftb_raytable_finalize``
computes one pixel a cycle.

The length of a continuation is looked up when it leaves the queue, from the
band of the transmittance in the slot's latest ``acc_wr`` and from a two-bit
``since`` count per slot. ``since`` is set to 3 at admission and updated
when the segment end is taken: it becomes 0 when the end reports a contact
sample and otherwise counts up to 3. All 16 table entries are limited to
a length ahead of the lookup, so the request stage reads a length directly.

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
and the place reserved for that segment is released. Each lane takes one
free a cycle, so a finalize read waits for one cycle while the accounting
side takes a segment of the same lane. A freed slot is written into its free
list one cycle after the free, to keep the slot lookups of both sides out of
the list's write path.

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

Each ``ftb_marcher_lane`` contains two walkers (``ftb_marcher_walk``), so
a lane examines up to two grid points a cycle and the marcher up to eight.
A walker holds sixteen thread contexts, one segment each, and has its own
position pipeline, occupancy copy, decision stage, skip unit, sample queue
and credits. The lane keeps what is done once per segment: the request
intake, the ray geometry and resume RAMs, retirement with the segment-end
FIFO, and the sample output. A request is taken when either walker has a
free thread, and the two walkers are offered the requests in turn, so they
fill evenly. Retirement takes one thread a cycle and alternates between
the walkers when both have one finished. The lane shows the head of one
walker's sample queue at a time, in turn when both have one, and keeps
showing it until it is taken. These three turns are each an instance of
one round-robin module (``ftb_marcher_turn``). The samples of one segment
come from one thread, so they stay in order. A segment end can leave the lane while
samples of its segment still wait in the queue, which the ray table allows
because it requests a slot's next segment only once the segment is
accounted.

Within a walker a round-robin pick issues the point of a thread in the first
cycle, and the thread is written back with its t advanced by dt in the
second, so a thread issues at most every other cycle and the others fill
the gaps. The next t of each thread and whether its point lies past t_far,
or past t_far less dt, are formed when its t is written (at the load, the
write-back and the end of a skip), so the issue stage only selects them.
The point passes through the five-stage position pipeline
(``ftb_marcher_pos``), whose clamped output addresses the occupancy RAMs
directly (``ftb_marcher_occ``), and a select stage, and reaches the decision
stage seven cycles after its issue. The position pipeline forms t times d
from six partial products of a half of t and a byte of d, adds them in two
rows and then the rows, and adds the origin in a stage of its own. The
coarse grid (16 x 256 bits) and the fine grid (1,024 x 256 bits, four fine
words a row) of each walker are single-port RAMs, written by the scene
loader while the engine is idle and read once per point, so the scene load
writes all eight copies at once. A point is occupied when both its coarse
bit and its fine bit are set. A coarse cell is empty for skipping when its coarse bit is clear or its fine
word is zero. Each walker also keeps one bit per block of 4^3 coarse cells,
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
issues from the new t at once. An empty cell costs a thread 21 cycles.
Closed threads retire when their last point has passed, writing the resume
state (next t and whether the last examined point was occupied) before the
segment end.

The skip (``ftb_marcher_skip``, thirteen stages) finds a t offset E up to which
the ray provably stays in the current coarse cell, or block, and moves the
thread to the first grid point past it. For each axis, with g the distance
in position units from the point to the face of the cell or block it moves
towards, less one, the position after an offset x grows by less than x ``|d|``
2^-17 + 1, so every offset up to ``floor(g b / 2^21)`` stays inside when b
is at most 2^38 / ``|d|``. The bound b is the reciprocal magnitude less its
2^-13 share and one, and 2^28 on a parallel axis. An exhaustive check of
every magnitude from 2^10 to 2^23 (``dv/unit/marcher/recip_bound.py``, run
by ``make unit-marcher-1``) shows b ``|d|`` below 2^38. The reciprocal (interface
specification, Camera) overestimates by at most 4.5 x 10^-5. The position is clamped
to the grid, so an axis in an outer cell or block moving outwards never
leaves it and gives no limit. E is the smallest of the three. The number of
whole steps is ``(E R) >> 26``, with R = floor(2^26 / dt) found one bit a
cycle whenever DT changes and read as zero until it is done, which is low by
at most one, so the thread lands one or two steps past it, whichever is the
first point beyond E. Every rounding makes the jump shorter, and a short
jump costs one more skip. The products g b of each axis, E R and the step
count times dt are each formed from 7-bit pieces of the first factor times
the high and low part of the second, which the next stage sums into the
two parts. E R and the step count times dt share one module
(``ftb_marcher_product``), while the three g b products stay in the skip
itself, since as module instances they left the marcher's layout estimate
from synthesis about 100 ps worse (``make synth SYNTH_TOP=ftb_marcher``).

Samples enter a 16-entry queue per walker. A credit is taken at every issue
and returned when the point is dropped or its sample leaves the queue, so
the pipeline never stalls. The four lanes share the binner port round robin,
one sample a cycle.

The thread contexts stay in flops. Each array of a walker has sixteen
entries and at most 87 bits, below the 4,096 bits from which the RAM
wrappers use macros, and the issue stage and the decision stage read the
contexts of two different threads in the same cycle, which a
one-read-one-write file would serve only as two copies.

Each lane reports a counter event every cycle (``perf_lane_o``, registered).
The cycle counts as an issue when a walker examined a point or decided a
skip, as held by credits when a walker had a thread ready and no credit,
as no eligible thread when a thread is allocated and none could issue, and
otherwise as no thread. The points and skips of both walkers are summed.
The emitted-sample strobe (``perf_emitted_o``) is registered as well and
follows the handshake with the binner by one cycle, so the binner's ready
reaches no output of the marcher.

Walkers and threads were chosen on the content frame
(``make build/top/frame_content.pass``) with temporary probes on copies of
the design. With the ray table's queue of admitted rays, the encoder issue
fraction after fill is 0.802 with one walker of sixteen threads, 0.822 with
two walkers of sixteen, 0.820 with two walkers of 32 and 0.824 with four
walkers of sixteen. Before that queue, two walkers of eight gave 0.792, no
more than one walker of sixteen, so both the second walker and the added
threads are needed. Past two walkers of sixteen the lanes no longer bound
the encoder, whose window then loses most of its cycles (about 16 % of it)
with samples held in open bins only.

Binner
~~~~~~

``ftb_binner`` gathers samples into bins by brick, so that the encoder sees
runs of samples from one region of the grid. The brick of a sample is
``{pos[2][23:22], pos[1][23:22], pos[0][23:22]}``, one of 64 blocks of
4 x 4 x 4 coarse cells. The brick count stays 64 whatever the bin count.

.. list-table::
   :header-rows: 1

   * - structure
     - size at 64 bins of 32
     - held in
   * - brick table (open flag, bin, fill count, deadline)
     - 64 x 22 bits
     - flops
   * - sample store, address ``{bin, index}``
     - 2,048 x 133 bits
     - ``ftb_ram_1r1w`` with output register
   * - free list of bins
     - 64 x 6 bits
     - flops
   * - opening order (brick, deadline) and oldest-bin register
     - 128 x 16 bits, at most 80 in use
     - ``ftb_fifo``
   * - closed bins in close order (bin, last index) and head register
     - 64 x 11 bits and 11 bits
     - flops
   * - output buffer
     - 4 x 133 bits
     - ``ftb_fifo``

Every cycle the sample at the input looks up its brick in the table. It joins
the brick's open bin, or it opens a bin taken from the head of the free list
when the brick has none. The cycle of a sample is the cycle of its input
handshake, and the open cycle c0 of a bin is that of its first sample. The
following rules apply:

* A bin closes full in the cycle its BinDepth-th sample is taken.
* A bin still open closes by age in cycle c0 + AgeLimit. A sample of its
  brick taken in that cycle or later opens a new bin, also when it would have
  been the BinDepth-th. A bin that fills in cycle c0 + AgeLimit - 1 closes
  full.
* The oldest open bin closes early, before it is full or due, in a cycle in
  which ``out_ready_i`` was high in the previous cycle, no closed bin waits to
  be drained and the drain has at most two reads left. A sample of its brick
  taken in that cycle opens a new bin, as at the age close.
* At most one bin opens per cycle, so at most one bin closes by age or early
  per cycle. When a bin closes full and another by age or early in the same
  cycle, the other bin drains first.
* Closed bins drain in close order, each in the order its samples were taken,
  one sample a cycle.
* ``in_ready_o`` is low exactly when the sample's brick has no open bin, or
  its bin closes by age or early in this cycle, and the free list is empty.
  It is decoded from the brick table, the oldest-bin register, the drain
  state and the free count, all registers, and from the brick of the sample
  at the input.
* A bin returns to the free list in the cycle its last sample leaves at the
  output, and can be opened again from the next cycle.

The table holds the deadline c0 + AgeLimit of each open bin, counted modulo
2^(log2(AgeLimit) + 1) against a free-running cycle counter. Every opening
pushes its brick and deadline into the opening-order queue, whose head is
kept in the oldest-bin register. The push is registered, so an entry can
reach that register three cycles after its opening. Only the bin in the
register can be next to age out. A bin that closes full leaves its entry
behind, and the entry is recognized as stale when the brick is no longer
open or holds a different deadline. One entry leaves the head per cycle,
either stale or closing by age. A live entry therefore reaches the head by
its deadline, and the queue never holds more than
NumBins + AgeLimit / BinDepth entries (80). The array is rounded up to a
power of two (128). An early close takes the bin in the oldest-bin register, so it
needs no search of the bins and pops the entry as an age close does.

The early close feeds the encoder from the open bins once nothing closed is
left to drain. Its terms are registers (the encoder's ready of the previous cycle, the close
events and queue count, and a flag that the drain's bin is down to its last
two reads), so it adds only a gate to the age close's path. Closing two reads
ahead of the end lets the new bin's first read follow the last read of the
drained bin, since a close reaches the drain's bin register two cycles
later. The encoder's ready gates it, so no bin closes early while the
encoder is held and the bins fill or age as before. When samples arrive
more slowly than the encoder takes them, bins close after a few samples, so
the encoder, and through it the MLP, sees shorter runs of one brick and more
bricks interleaved. A bin holds 13.3 samples at its close on average on the
content frame (``top-frame_content``) and 11.2 on the second seed
(``top-frame_content_b``), and 83% and 90% of the bins close early or by
age. The feature store's banks keep a cell's eight corners apart whatever
the brick, so short runs cost the encoder no throughput. Binning order
never changes the image.

The sample is written to the store one cycle after its handshake, at index
equal to the bin's fill count. The delay is safe because a bin's last sample
is read at least BinDepth - 1 cycles after the bin closes, and ``BinDepth``
must be 2 or more.

Close events are registered and enter the queue of closed bins one cycle
after the close, the aged bin first. The head of the queue is held in a
register, and only the entry behind it is read from the array. The drain
reads at a bin and index held in registers, together with a copy of the
store address. They are loaded from the queue head, or directly from a close
event when the queue is empty, in the cycle that the previous bin issues its
last read. The drain reads one sample a cycle
while the 4-entry output buffer has room for it (buffer count plus reads in
flight below 4). Read data comes out of the store's output register two
cycles after the read and is presented directly while the buffer is empty,
or joins the buffer. With the drain idle and the buffer empty, the first
sample of a bin closed in cycle x is read in cycle x + 2 and presented in
cycle x + 4. A bin that closes while another drains follows it without a
gap. Every read carries its bin number and a last flag, which return the bin
to the free list at the output handshake of its last sample.

``perf_full_o``, ``perf_aged_o`` and ``perf_early_o`` are the registered
close events and pulse one cycle after the close, with the sample count of
a bin closed by age or early on ``perf_aged_count_o``. An age close and an
early close never fall in one cycle, because only the oldest open bin can
close either way. ``idle_o`` comes from a
count of held samples, which rises in the cycle after an input handshake and
falls in the cycle after an output handshake. It is not part of the engine
idle condition, because every sample in the binner belongs to a ray table
slot that is still in use.

The binner takes NumBins, BinDepth and AgeLimit as parameters (at least 2,
2 and 4) and also elaborates at 4 bins of 4 samples. The deadline width then
follows AgeLimit and the store shrinks to 16 entries.

Encoder and feature store
~~~~~~~~~~~~~~~~~~~~~~~~~

``ftb_encoder`` checks the dead flag in its input stage and sends a squash
strobe one cycle after the handshake for a dead sample. A sample that passes
the check is issued even if its slot terminates on the way, and its response
is then dropped as squashed. The check never sees the flag of a slot that has
been freed and given a new ray: the sample is counted in its segment's n and
is neither composited nor squashed yet, so the segment cannot be accounted,
the flag cannot be cleared and the slot cannot be freed until the sample has
passed the tag manager. The tag manager asserts that a squash token always
finds its slot dead and that no request waits in its output register while
the accounting of its slot is pending. A live sample takes a
credit of the 31-entry output buffer and enters the 16 ``ftb_level_engine``
instances, which take 27 stages to the buffer, so a sample reaches the
output 28 cycles after its input handshake. The buffer holds the pipeline
depth plus four entries, so a stalled output does not throttle a full stream
at once. One sample a cycle needs at least 29 entries. An entry is 573 bits,
and one array of 29 or more entries would pass the 16,384 bits that
synthesis builds from flops. The buffer is therefore held as two queues that
push and pop together, one of the 512 feature bits (15,872 bits) and one of
the tag, t and delta (1,891 bits), and the encoder asserts that their counts
stay equal. The synthesis read warns that a read of these 31-entry queues
could pass their end. Their pointers wrap at 30 and never do.
Every FP16 multiply and add takes three stages. A multiply registers three
partial products of the significands with the operand classes, then their
sum, and then rounds and normalizes. An add registers the larger operand
and the aligned smaller one, then their sum, and then rounds and
normalizes. The resolution multiply and the FP16 multiplies are split into
partial products because each operand bit fans out to a whole row, and that
fan-out should meet only a short carry chain before the register. Each
resolution bit reaches the products of all three axes, so the products of
the low and the high half of the position are formed in two stages. Each
z weight feeds four corner multiplies, so two of them read a second copy,
which is loaded in every cycle and therefore kept apart by synthesis.

.. list-table::
   :header-rows: 1

   * - stage
     - level engine
   * - 1
     - input registers, the position copied into every level engine
   * - 2, 3
     - partial products of the resolution multiply, low half of the position in stage 2
       and high half in stage 3
   * - 4
     - sum of the partial products
   * - 5
     - vertex halves and fractions
   * - 6
     - index products, bank addresses and half selects, interpolation weights
   * - 7 to 9
     - pair weights (FP16 multiplies), feature read in stage 9 with the bank
       addresses held until then
   * - 10 to 12
     - corner weights (FP16 multiplies), read data registered in stage 11,
       half select and INT8 conversion in stage 12
   * - 13 to 15
     - corner products (FP16 multiplies)
   * - 16 to 24
     - FP16 sum tree, three stages a level
   * - 25 to 27
     - scale multiply of an INT8 level (FP16 multiply) or the FP16 sum held
       beside it, the feature registered as the engine output

Only the low 12 bits of each index product are kept, so the products and
the exclusive-or share stage 6. The bank address is the low 11 bits of the
index in both formats. Bit 11 of a hashed INT8 level's index is its half
select, which is 0 for an FP16 level and a dense one. The half selects
travel beside the addresses, which wait three stages, and on past the read,
so that the read data meets them in stage 11 and its converted entries meet
the corner weights in stage 12. The interpolation weights are stored in bank order
(bank b takes the weight of corner b xor parity), so each bank's read data
goes to its multipliers without a select. The sum tree then adds the same
operands as in corner order with siblings swapped, which gives the same
result because FP16 addition is commutative. ``ftb_feature_store`` holds 128 banks of 2,048 x
32 bits, each a single-port RAM without an output register. Each level
engine registers its eight words in stage 11 itself, so the bank outputs
drive no logic before a register and the store's read data needs no budget
at the encoder's ports.

The conversion stage takes the half of each word that its half select names
and turns each byte into the FP16 value of its two's complement integer,
which is exact. The word of an FP16 level passes unchanged, so the corner
products and the sum tree are the same in both formats. The sum of an INT8
level is then multiplied by its scale in an ``ftb_fp16_mul`` whose exponent
offset of -8 takes the factor 2^-8 before the one rounding. For an FP16
level that multiplier is not enabled, and the sum is delayed by three
registers instead, so its features are those of the sum tree bit for bit.
The format and the scale are level constants loaded from ``cfg_i`` a cycle
after it changes, like the resolution, because they change only between
frames. Checks tag each sample at the input handshake and keep its format,
half selects and unscaled sum under the tag. They assert that the half
selects used by the conversion and the format and scale used by the
multiply are the sample's own, and that an FP16 level's output is its
unscaled sum.

Each level of the store registers its own copy of the ``feat_wr`` strobe,
index and data, loaded only by a strobe for that level, and its eight banks
are written from that copy one cycle after the strobe. No register therefore
drives the write data of all 128 banks. The loader counts this cycle and
reports a load done only after its last write has landed (see Job unit). The
store asserts that no read meets a write at its input or in its copies.

Tag manager
~~~~~~~~~~~

``ftb_tagmgr`` issues one request a cycle from a registered output, counting
credit from the request handshake to the response. No request is issued in
the first 256 cycles after reset. The sideband and result RAMs hold 8,192
entries each. The sideband RAM is split into eight banks of 1,024 entries,
and each bank has its own copy of t and delta, loaded with a request for
that bank, so no register drives the write data of all 64 macros. One
``ftb_tagmgr_slot`` instance per slot takes every event on the slot in one
update.

Responses are registered at the port, and hand-backs are registered with
their slot already decoded, so both reach the slots one cycle after they
arrive and a response and a hand-back of the same cycle are taken in one
update. A response is checked and lands in its slot and the result RAM in
the next cycle, and only a response that passes the check frees its credit,
in that cycle. The slot that the registered tag hits reports whether its
entry was reserved, so the check needs no select over all 8,192 entries. The
credit check of the sample waiting for the request register selects the room
computed for each value of the issue and the response check, and
``mlp_req_valid_o`` is the request register's valid, so no port waits on the
response check. The credit thus returns a cycle after the response, which
costs one cycle in 257 at a latency of 256. Samples from the encoder wait in
a two-entry skid buffer, so the encoder's ready comes from a register and the
credit check ends at the request register.

A hand-back with terminate sets the slot's dead flag. A dead slot drops its
valid return-buffer entries from the next index on, a response for it frees
its credit and is dropped, and a squash token from the encoder adds to its
count of squashed samples. Each dropped entry, dropped response and token is
counted once in ``perf_squashed``, which can reach SegMax + 2 in one cycle.
A segment is accounted when n is known, the slot is not held and the next
index plus the squashed samples equal n, in whichever update makes that
true. The accounting clears the dead flag. A terminated ray requests no
further segment and its slot is freed only after that accounting, so the
flag covers every sample of the ray and is clear before the slot takes a new
ray.

Slots ready for the compositor and slots with an accounted segment each
raise a flag, and two ``ftb_tagmgr_drain`` instances move the flags one a
cycle into the 1,024-entry ready queue or onto ``seg_done``. A drain splits
the slots into 32 groups of 32. Each group holds up to two taken slots in
order and takes another while it holds fewer than two, choosing round robin
among its flags from the slot after the one it took last. A second round
robin over the groups that hold a slot passes one slot a cycle to a
registered output. Every choice is 32 wide over registers and gives both an
index and a one-hot vector. A take is decoded only within its group, the held
slot is selected by the one-hot group choice, and a group's take does not
wait for the choice among the groups. A group holding a slot is served within 32 cycles, each service
lets the group take one more flag, and a flag is taken within 32 takes of its
group, so a slot leaves the drain at most (32 + 2) x 32 = 1,088 cycles after
its flag is set. The flag is set by the update that makes the slot ready or
accounted, which takes a count in the cycle it arrives and a response or
hand-back one cycle later, so the bound from the event is 1,090 cycles. The
ready queue and ``seg_done`` always take the output, so the bound holds
whatever the other slots do. The bound is tested by the drain's own
testbench (``unit-tagmgr-drain``), and the tag manager's testbench models a
compositor that holds one picked slot at a time. The head of the ready queue reaches
``pick_o`` through a two-entry skid buffer, so the queue's pop does not wait
for ``pick_ready``.

``perf_terminated`` marks each terminating hand-back. ``perf_term_last``
marks a termination on the last sample of a segment whose n arrived before
or with the hand-back, the case in which the ray table would otherwise
request the next segment. An assertion checks that the samples issued plus
the squash tokens equal the samples composited plus those squashed whenever
the unit is idle.

Compositor
~~~~~~~~~~

``ftb_compositor`` holds 16 contexts. A context issues its next return-buffer
read one cycle after its previous read has returned, four cycles apart, so
that its samples reach the transmittance loop at least four cycles apart.
The loop is four cycles: select, two 24 x 12 partial products, the sum into a
register, and the write-back with the threshold compare. The weight is taken
as the difference of the old and new transmittance less one when the
discarded low bits of ``T a`` are nonzero, which equals ``(T alpha) >> 23``.
Each return-buffer read also returns whether the segment's next entry was
valid at the time of the read. The sample at index SegMax - 1, or a sample
whose next entry was not valid, carries the hand-back itself. An entry that
arrives after that read is taken by a later pick-up, because the tag manager
queues a slot whenever its next entry is valid. A read that finds an invalid
entry, or a grant to a context with nothing left to read (terminated, or at
index SegMax), sends a token without a sample down the pipeline, which
triggers the accumulator write and the hand-back in one cycle. With every entry present at pick the
unit composites 0.98 samples a cycle (``make unit-compositor-1``).

All contexts share one return-buffer read a cycle, and a pick-up of S
samples takes S reads. A context reads at most every four cycles (the loop
latency). It waits one cycle from the pick to its first read and 18 cycles
from its last read until it is free again, 15 cycles of overhead a pick-up
beyond its reads. One sample a cycle therefore needs
contexts >= 4 x (1 + 3.75 / S), which is 7.7 at the content frame's 4.07
samples a pick-up (``top-frame_content``, commit not recorded), so the 16
contexts leave a factor of two.

A sample is composited unless its context has terminated. A composited
sample whose new T is below T_THRESH terminates the context, which then
issues no further read and composites none of the entries already read. Its
hand-back and accumulator write carry terminate with the accumulators after
the terminating sample, and the next index and count stop at that sample, so
the tag manager drops the entries read after it.

ALPHA_FLOOR is compared with the registered x in a register stage of its
own, beside the exp2 table lookup and product, and the delayed result
selects, in front of the loop's attenuation register, a = 2^23 in place of
the exp2 output. The flag of a nonzero alpha is an equality test behind that
select, carried with the loop, and the first sample of a context that raises
it while the ray has no front writes bits 23:10 of its t into the
accumulators with the front flag.

Tile writeback
~~~~~~~~~~~~~~

``ftb_writeback`` keeps four lane banks of 8 contexts x 64 pixels x 94 bits,
which hold a work tile's 256 block results, block (bx, by) in bank ``bx mod
4``. Finalized pixels have priority over constant pixels on a bank. A
constant pixel that loses its bank waits in a one-pixel hold register of its
lane, and the constant ready is the hold register's empty flag, so that no
path runs from the pixel inputs to the readies. Every pixel adds to its
context's count of 256, but an outside pixel is not written into the bank.

Work tiles drain in the order they fill. The drain walks a work tile's
output tiles in raster order, skipping those past the right or bottom edge
of the image, and writes each as one 64-beat color burst followed by one
16-beat depth burst at the output tile's own address. A color beat holds
four pixels of a row, which at rate r fall in one to four blocks with the
same entry index, so the banks are read with one shared address and each
pixel's bank is selected from its block column. The depths are taken from
the same reads into a staging buffer and sent after the color beats, at
every rate. The next output tile starts as the last beat of the previous
one is issued, so the W channel carries 80 beats per output tile without a
gap. A context is freed when the last W beat of its last output tile is
accepted, and each output tile is reported done after its second B
response.

When the frame writes hints, the pixel hints read for each color beat are
registered out of the banks, and the minimum of each 4x4 block is formed
over the tile's color beats in stages of at most two compares, one block a
row of four pixels at a time. After the depth burst the output tile sends a
third burst of one beat at ``hint_base + 32 n``, the context is freed after
that beat, and the output tile is reported done after its third B response.
A response other than OKAY on a hint burst raises both the write error and
the hint write error, which sets HINT_STATUS.STALE.

Proposal pass
~~~~~~~~~~~~~

The proposal pass is carried by the units that already hold a ray's
segments, and the encoder, feature store, binner and writeback only carry
its head bit. Each sample's head bit travels with it from the marcher
through the binner entry, the encoder's stages beside t and delta, and the
tag manager, which drives it on ``mlp_req_head_o`` with the request, holds
it while the request stalls and stores it in the return sideband, where the
compositor checks it against the pass of the segment it composites.

The ray table keeps ten bits of flops a slot for the pass: the pass of the
segment in flight, the proposal band and since count beside those of the
main pass, whether the next main segment is the first of its proposal
segment, and the proposal segment's ended flag, nonzero-code flag and
``T_P < W`` flag. The codes of the last proposal hand-back are written into
a per-lane RAM of 256 x 24 bits and read when the first main request of
that proposal segment leaves the request queue, so no 24-bit array of flops
a slot is needed. The record RAM grows by T_P and the codes, and a fresh
slot reads as the initial record in every field. Every proposal segment end
reserves a place in the finalize queue as an ending segment does, because
the hand-back that decides whether the ray continues can arrive after it.
The next segment of a slot, or its finalize, is decided when the tag manager
accounts the segment, which is at least two cycles after the last hand-back
has been written, so the decision always sees both the hand-back and the
segment end.

The compositor runs the proposal pass through its one transmittance loop:
at pick-up a context loads T_P into the loop for a proposal segment and
holds T, or the reverse for a main segment, and writes both back in the
whole record. The weight of a proposal sample is compared with W 2^m for
every m in a register stage of its own, between the weight and the
accumulator stage, and the code is written at the sample's index in the
context's codes. A proposal sample updates no color or depth and never
terminates its ray.

The marcher keeps a second resume RAM a lane, the main cursor of 66 bits a
slot: t, the walk state of the interval (the grid index modulo 8, whether
the point opens an interval, whether the previous interval was occupied and
whether the current one has its anchor), the count of occupied intervals
passed, the anchor's phase, the proposal segment's n and its codes. The
resume RAM grows to 32 bits with the same walk state. Each issued point
carries its grid index modulo 8, and a skip reports how many grid points it
passed, so the phase is known at every landing. The decision stage emits a
proposal sample at the first occupied point of an interval and, in the main
pass, tests a point when its phase matches the anchor's phase modulo S/n.
After a proposal sample, and after a main point, the thread jumps to the
next interval's first grid point or to the next main point, with the
landing t formed from shifts of dt over three stages, one add a stage, from
a registered copy of dt. A main segment that fills up with no later code
jumps to its interval's next main point and issues that one point, or the
marker past t_far, to decide done. A proposal segment end writes the cursor
as the walk state at the segment's first proposal sample, so the main pass
starts at the first occupied interval, and each main segment end writes it
where the segment stopped.

The ray generator rounds k0 down to a multiple of S beside its existing
k0 dt stage: the product of k0's low P bits and dt is formed in that stage
and subtracted in the stage of the t_far check, so no stage is added.

Formal proofs
-------------

The ordering and ownership rules of the ray table, the tag manager, the
compositor and the binner are checked with SymbiYosys at small sizes: 8
slots (two in each of the ray table's four lanes), 2-sample segments (every
segment table entry 1 or 2), 4 compositor contexts, an MLP limit of 4
outstanding with a 2-cycle quiet window, and a binner of 4 bins of 4 samples
with an age limit of 4 cycles. The harnesses elaborate the unit RTL with
these parameters only. Each harness in ``dv/formal`` starts from reset,
drives the unit from free inputs restricted by the rules below, and states
every property as a one-expression assertion over helper registers. Reset is
applied in the first cycle only.

All four units are proved without a depth bound, by
k-induction (the ``prove`` task of each ``.sby`` file, smtbmc with
Bitwuzla). The base case checks every assertion for the first k cycles from
reset, and the step shows that k cycles in which all assertions hold,
starting from any state, are followed by a cycle in which they still hold.
The properties alone are not inductive, because the step may start in a
state that reset never reaches. Each harness therefore also
asserts helper invariants over the unit's registers and its own, which rule
those states out. A helper is an assertion like the properties, not an
assumption, so a wrong helper fails the proof. ``make formal``
runs the proof, or for a unit listed in ``FORMAL_BOUNDED`` in the Makefile
the bounded check, and a cover run of each harness, six at a time. A task
passes only when SymbiYosys reports it as passed, so a failure, a time-out of
its 1,200 s limit or an undecided result fails the target. ``make
formal-prove`` runs the unbounded proofs alone.

Each unit is checked against a model of its neighbors that allows
everything the neighbors' own checks guarantee. The table lists every such
assumption with the check that discharges it. Where no harness asserts the
rule, its status is given instead, and the named concurrent assertion checks
it in every top-level test.

.. list-table::
   :header-rows: 1

   * - rule
     - assumed by
     - checked in
   * - a segment opens (its request is taken by the marcher) only for a slot
       with no open segment, and the slot is free again at its ``seg_done``
       strobe
     - tag manager
     - ``ftb_formal_raytable`` (``req_closed``)
   * - a segment's count n is at most SegMax
     - tag manager
     - ``ftb_formal_raytable`` (``req_length``, ``count_in_range``), with
       the marcher's rule below
   * - the count reaches the tag manager once, while the segment is open,
       with the value the marcher reported
     - tag manager
     - ``ftb_formal_raytable`` (``count_of_segment``)
   * - each sample of an open segment with an index below n reaches the tag
       manager exactly once, as a live sample held on the encoder handshake
       until taken or as a squash token while the slot's dead flag is set
     - tag manager
     - no harness, since the marcher, binner and encoder input are in none
       (top level ``sample_once``, ``squash_once``)
   * - the MLP answers only tags it holds, in any order and after any delay
     - tag manager
     - a rule of the MLP neighbor (interface specification, MLP streams),
       not checked by a proof
   * - a slot is picked only while the compositor does not hold it, and the
       picked index is at most SegMax
     - compositor
     - ``ftb_formal_tagmgr`` (``pick_unheld``, ``pick_in_range``)
   * - the valid entries of a held slot stay valid until its hand-back
     - compositor
     - ``ftb_formal_tagmgr`` (``held_valid_kept``)
   * - an entry read returns two cycles later with its own valid bit and the
       next entry's as at the read
     - compositor
     - not checked by a proof, because the tag manager harness leaves the
       read port idle
   * - one hand-back per pick, for a held slot, composited from the picked
       index over a run of valid entries, ending at most at SegMax, and
       terminating only after a composite
     - tag manager
     - ``ftb_formal_compositor`` (``handback_*``,
       ``terminate_after_composite``)
   * - every segment table entry is 1 or 2
     - ray table
     - the small size's configuration (an entry of 0 or above 8 means 8)
   * - one segment end per request taken, in the request's lane, with a
       count of at most the requested length
     - ray table
     - no harness, since the marcher is in none (interface specification,
       Marching; top level ``end_of_request``)
   * - a segment is accounted only after its count has arrived, and never
       while the compositor holds the slot or takes its pick
     - ray table
     - ``ftb_formal_tagmgr`` (``done_settled`` for the count,
       ``done_unheld`` for the hold and the pick)
   * - an accumulator read (a pick-up) comes one cycle after a pick, at the
       picked slot, and a pick is only of a slot whose segment is open,
       which the compositor does not hold and whose ray has not terminated
     - ray table
     - ``ftb_formal_compositor`` (``acc_read_of_pick``) for the read,
       ``ftb_formal_tagmgr`` (``pick_of_open``, ``pick_unheld``,
       ``pick_live``) for the pick
   * - an accumulator write only for a held slot, one per read
     - ray table
     - ``ftb_formal_compositor`` (``handback_of_held``, and
       ``acc_write_with_handback`` for the write and the hand-back being one
       event)

The tag manager harness stands in for the marcher, binner, encoder and ray
table by the rules above and takes a segment's count n at its opening. The
MLP takes requests whenever it is ready. The compositor harness returns each
entry with any payload, and the transmittance after each sample is cut free,
so termination may fall on any composited sample. The ray table harness
leaves rays, tile contexts, ready signals and accumulator values free. It
follows every slot through admission, segment requests and ends, counts,
accounting, pick-ups and hand-backs, the finalize read and the free.

.. list-table::
   :header-rows: 1

   * - property
     - assertions
     - harness
   * - every issued sample is composited or squashed exactly once
     - ``composite_once``, ``composite_returned``, ``drop_once``,
       ``drop_sent``, ``done_settled``
     - tag manager
   * - every issued sample is composited or squashed exactly once
     - ``count_of_segment``
     - ray table
   * - each ray's samples are composited in increasing t
     - ``composite_in_order``, ``read_in_order``
     - tag manager, compositor
   * - each ray's samples are composited in increasing t
     - ``req_closed``, ``req_first``
     - ray table
   * - no slot is reallocated while a tag for it is outstanding
     - ``done_nothing_out``, ``done_settled``
     - tag manager
   * - no slot is reallocated while a tag for it is outstanding
     - ``req_closed``, ``req_live``, ``admit_unallocated``,
       ``free_finalized``, ``free_settled``, ``finalize_once``,
       ``finalize_ended``
     - ray table
   * - every bin flushes within its age bound
     - ``bin_age``
     - binner

Samples are emitted by the marcher in increasing t within a ray, so the order
properties are stated on indices: every hand-back continues from the
previous one's next index, a context reads its entries in increasing index
from the pick, and the ray table requests a ray's segments one at a time,
the first one first. The ray table's share of slot ownership is that a
segment is requested only for a live ray whose previous segment is
accounted, that a slot is finalized once, after its last segment is
accounted or at its termination, and that it is freed only at or after that
finalize read with no segment, count or hand-back outstanding. Its harness
also checks that no queue of the ray table is written when full. The binner
property follows one brick, chosen freely at reset, and counts the cycles
since its bin opened.

The helper invariants state the following:

.. list-table::
   :header-rows: 1

   * - harness
     - helper invariants
   * - ``ftb_formal_tagmgr``
     - A slot waits for its pick in exactly one place (its wake flag, the
       wake drain, the ready queue or the pick buffer) and never while it is
       held or dead, and only with a valid entry at its next index. An
       accounted slot waits for its done strobe in exactly one place, idle,
       with all its samples settled and none at the MLP. Its reserved entries
       are the tags at the MLP and the response in flight. Its settled
       entries are the composited prefix below its next index and, once
       dead, the squashed ones, and they add up to its next index and
       squash count. A sample between the source and the MLP is sent and not
       settled. The slot's hold, next index and count match the model.
   * - ``ftb_formal_compositor``
     - A context has at most one read in flight, and a free context has no
       read or token anywhere in the pipeline. A hand-back token is the
       context's last, behind no other token of it. The context's start,
       count, samples in flight and reads in flight add up to its read
       index, and the entries from its start up to its count plus the samples
       in flight are valid. Busy contexts hold distinct, held slots, and the
       read tag and returned valid bits match the context that read them.
   * - ``ftb_formal_binner``
     - The opening order holds the oldest entry, the queue and the entry
       waiting to enter with deadlines rising along it and within the age
       window. The watched brick, while open, is listed with its own
       deadline, and its age and deadline add up to the age limit.
   * - ``ftb_formal_raytable``
     - A slot is allocated exactly when it is below its lane's count of
       slots ever used and is neither in the free list nor on its way there,
       and an unallocated slot is in no queue and has no segment, count or
       hold. A slot waiting for its first request is in exactly one of the
       first-segment queue, the request stage and the marcher request queue.
       Between segments it is in exactly one of the accounting register, the
       continuation queue, the request stage and the request queue, or,
       once its ray has ended, of the accounting register and the finalize
       queue. An open segment is marching, has its end queued or its count
       sent, or awaits accounting, exactly one of these, and a queued end
       carries the count and stop flag of the model. A terminated slot stays
       in the termination queue until its finalize read, and the lane's
       terminate, accounted and read flags match the model. The finalize
       reservations are the ended slots between their count and their
       accounting, and every queue's count, pointers and entries are in
       range.

The figures below were measured by ``make formal`` (eight tasks, six at a
time) on a shared machine and recorded at commit 79421be. The whole target
took 7 minutes. The tag manager and binner rows come from later runs of
their own tasks, one at a time (``FORMAL_TASKS``), on a more heavily loaded
machine, recorded at commit ff23c46. Since then the compositor has gained
ALPHA_FLOOR and the ray table the ray's front. The latest pass of ``make
formal``, with all eight tasks, is that of the CI run of commit d918599, on
that RTL, and its task times were not recorded.

.. list-table::
   :header-rows: 1

   * - harness
     - result
     - depth or induction length
     - check time
     - deepest cover reached
     - cover time
   * - ``ftb_formal_raytable``
     - proved
     - induction 3
     - 168 s
     - step 13 (a continuation requested), a slot reused after its
       finalize and after a termination at step 12, and a terminated ray
       finalized ahead of its accounting at step 8
     - 169 s
   * - ``ftb_formal_tagmgr``
     - proved
     - induction 4
     - 87 s
     - step 18 (a segment with samples accounted), a full segment at step
       14 and a drop at step 15
     - 653 s
   * - ``ftb_formal_compositor``
     - proved
     - induction 4
     - 31 s
     - step 26 (both samples of a segment composited), a termination and a
       resumed segment at step 22
     - 149 s
   * - ``ftb_formal_binner``
     - proved
     - induction 3
     - 6 s
     - step 6 (a bin closed by age at the limit), an early close of the
       watched brick's bin at step 5
     - 39 s

Each proof was also run by hand on a copy of the RTL with one planted change,
to see that it can fail. A binner that sets each deadline one cycle late
fails ``bin_age`` in a 16-cycle bounded check of the harness without its
helpers, and its proof fails on a helper. A compositor that hands back one composite too many fails
``handback_from_pick``. A tag manager slot that wakes while already queued
fails ``slot_queued_once``. A ray table that frees a terminated slot at its
accounting without waiting for its finalize read fails ``free_finalized``,
at step 10 of the bounded check and in the induction step of the proof.
These copies are not part of any make target.

The ``.sby`` files keep a bounded task (``bmc``) for each harness, which
``make formal`` runs for the units listed in ``FORMAL_BOUNDED``, and none is
listed.

Every property is also written as a concurrent assertion in
``dv/formal/ftb_props.sv``, bound into ``ftb_top`` and compiled into every
top-level test. There the per-tag history covers all 1,024 slots, the
marcher's t values and the ray table's first segment requests
(``admit_slot_clear``), the ray table's slot life is followed for all 1,024
slots together with the rules its proof assumes of the marcher, the tag
manager and the compositor, and the bin age is checked for all 64 bricks at
the full age limit.

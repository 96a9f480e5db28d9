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

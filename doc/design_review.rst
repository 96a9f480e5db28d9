Design review
=============

The architecture was reviewed against the requirements before design work
started, by reading concrete cases through it. Each finding below names the
failing case, its severity, the fix taken into the design and the test or
run that covers it. A second reading of the architecture added two rows,
and the review of occupancy skipping, termination, the binner and the
descriptor queue added the rows after them. The review of the marcher's two
walkers a lane added the four after those, the review of foveated ray
generation the five after those, the review of INT8 feature tables the
three after those, the review of hints from the previous frame the five
after those, and the review of the proposal pass the last six.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A segment's last sample is followed by empty cells, or a segment finds
       no sample at all. Samples carry no last flag, so the segment never
       completes, the slot is never freed and the frame hangs.
     - high
     - The marcher reports the count n in its segment end, the ray table
       forwards it, a segment completes when its next index reaches n and
       n = 0 is accounted at once.
     - ``unit-marcher-*`` (rays whose last sample is just below t_far, empty
       segments), ``unit-tagmgr-*`` (n before, with and after the samples,
       n = 0), ``top-frame_segments``, and the idle check after every frame
       of the top-level tests
   * - A ray terminates while its marcher thread is still stepping. The slot
       is reallocated and the old thread's resume write or segment end lands
       on the new ray.
     - high
     - A slot is freed only when its segment end has arrived, the segment is
       accounted and the pixel is handed to finalize.
     - ``unit-raytable-*`` (every order of termination, segment end and
       accounting, no new first request for a slot before its final
       accounting), ``unit-marcher-*`` (a slot going dead in mid-segment),
       ``top-term_first``, ``top-term_middle``, ``top-term_last`` and
       ``top-reset_dead``, the tag manager proof (``done_nothing_out``,
       ``done_settled``, ``make formal``) and ``admit_slot_clear`` in every
       top-level test
   * - The compositor decides to stop on an invalid entry, the entry's
       return lands before the hand-back, and the held slot is never queued
       again.
     - high
     - Wake-up depends on state and is checked on every return, hand-back and
       arrival of n.
     - ``unit-tagmgr-*`` (a return at every offset from -3 to +3 cycles
       around a hand-back of the same slot, with a cycle watchdog), the
       tag manager proof (``composite_once``, ``done_settled``,
       ``make formal``)
   * - A slot is handed back and picked up again two cycles later, and the
       accumulator read returns the values from before the hand-back write.
     - high
     - The ray table forwards hand-back writes in flight, including one in
       the same cycle as the read.
     - ``unit-raytable-*`` (reads in the same cycle as a write and in the next
       one), ``top-frame_orders`` (one frame under several MLP latency
       distributions, return orders and seeds, bit for bit)
   * - A scene load during a frame writes the feature banks and occupancy
       copies that the encoder and marcher are reading.
     - high
     - Loads run only when the engine is idle. The register path refuses a
       load while a frame runs and holds one that arrives after frame done
       until the engine is idle. Scene-valid clears when a load starts.
     - ``top-load_busy`` (a load mid-frame is refused, a load at frame done
       is held), ``top-queue_scene_load`` (a descriptor's load starts only
       after the previous frame's last write response)
   * - A camera far outside the box wraps t_near and t_far, and a rounded
       down t_near puts the first sample outside the box.
     - high
     - The origin must lie in [-8, 9) on every axis or the frame is refused,
       t_near rounds up, t_far rounds down and positions are clamped.
     - ``top-origin_range`` (both ends of the range and just beyond),
       ``top-frame_axis`` (axis-parallel rays), ``unit-raygen-*``
   * - Hashing the full corner coordinates fixes bit 0 of the index within a
       bank, and a dense level with 25 vertices per axis overflows its bank.
     - medium
     - Indices are formed from the halved coordinates, and dense indexing is
       used only up to 24 vertices per axis.
     - ``unit-encoder`` (indices against the reference across resolutions, a
       dense level at 24 vertices, every bank address reached)
   * - Opaque surfaces squash most of an eight-sample segment, because the
       first segment starts at the surface shell.
     - medium
     - Segments close early after a programmable count at first contact and
       take their length from a table indexed by transmittance band and
       segments since the last contact.
     - ``unit-marcher-*`` (contact counts of one and eight, lengths of one and
       eight), the squash fraction of ``top-frame_content`` printed by
       ``make test``, ``top-frame_policy`` (the image does not depend on the
       policy)
   * - Admissions, hand-backs and segment ends oversubscribe the ray table's
       accumulator RAM port.
     - medium
     - A fresh flag replaces the admission write, next t and slot state live
       outside the accumulator RAM, accumulators and geometry are banked by
       lane and each tile buffer bank has a per-lane queue.
     - the encoder issue fraction of ``top-frame_content`` and the ray path
       rate of ``top-frame_miss``, both printed by ``make test``
   * - A row-by-row output layout needs 32 short bursts per tile and starves
       the write channel when write responses are late.
     - medium
     - Tile-major surfaces with one 64-beat and one 16-beat burst per tile.
     - ``top-late_bresp`` (write responses 100 cycles or more late), and
       the port assertions of ``ftb_top`` in every top-level test (at most
       8 writes and 16 reads outstanding, no burst across a 4 KiB page)
   * - Four rays a cycle exceed the AXI port for an empty scene, because
       every pixel writes 80 bits.
     - medium
     - None within one 256-bit manager. The frame-level figure is reported as
       missed and the ray path's own rate beside it.
     - ``top-frame_miss`` and ``top-frame_empty``, which print both figures
   * - Counting MLP credit at the encoder input either exceeds 256
       outstanding or closes a 290-cycle loop that issues 0.88 a cycle.
     - medium
     - Credit is counted from issue at the port to response, and encoder
       entry is gated only on its output buffer.
     - ``unit-tagmgr-*`` (one issue a cycle at a fixed 255-cycle latency and
       256 in 257 cycles at 256),
       ``top-mlp_fixed256`` (never more than 256 outstanding at the port)
   * - Rays in flight equal samples in flight over the mean segment length,
       so short segments could run out of slots.
     - low
     - The budget is stated in the architecture and the segment policy is
       tuned against it.
     - peak and mean slots in use and the mean segment length of
       ``top-frame_content``, printed by ``make test``
   * - ``rst_ni`` falls asynchronously just before a clock edge while the MLP
       keeps running and takes a request, so the request valid drops inside
       the MLP's setup window and can corrupt its state.
     - high
     - ``rst_ni`` must be asserted from a ``clk_i`` flop when the MLP is not
       reset with the block, and the reset paths to the ports are timed by
       the constraints.
     - every top-level test asserts ``rst_ni`` from a clock flop, and
       ``tb_top`` fails a test in which the request valid moves away from a
       rising edge while the MLP keeps running. The constraints time
       ``rst_ni`` as data in the synthesis of the whole design
       (``make synth``) and in each unit layout from the floorplan on
       (``make pnr``). ``ftb_top`` asserts that no valid or ready output is
       high while the logic is in reset or its release cycles
       (``quiet_in_reset``, fired by row p01 of ``make assert-probes``,
       Foulard-TBR results, Assertion probes).
   * - A terminated ray's marcher thread is still reading the occupancy RAM
       when the frame is done, and a queued scene load starts writing it.
     - high
     - A scene load starts only when the engine is idle (no frame, every slot
       free, every marcher thread retired, nothing outstanding at the MLP),
       and a request between frame done and idle is held.
     - ``top-load_busy`` (a load requested at frame done is held as
       LOAD_PENDING) and ``top-queue_scene_load``. No test places a load
       request exactly while a terminated ray's thread is still stepping.
   * - A ray terminates while two of its samples are still at the MLP. The
       hand-back carrying the termination goes only to the tag manager, so
       the ray table either frees the slot at finalize while tags are
       outstanding or keeps requesting segments for a dead ray.
     - high
     - The accumulator write carries the termination. The ray table
       finalizes through a queue with a place for every slot, requests no
       further segment, and frees the slot at the later of the segment's
       accounting and the finalize read.
     - ``unit-raytable-*`` (each order of the three events),
       ``top-term_first``, ``top-term_middle``, ``top-term_last``,
       ``top-reset_dead``
   * - With an occupied box narrower than the grid, taking the far plane of
       each axis as the near plane plus the unit box width moves t_near, so
       every sample of the ray moves.
     - high
     - The slab stage forms both planes from the box bounds.
     - ``unit-raygen-*`` (boxes smaller than the grid, a single cell, an
       empty box, the whole grid equal to the unit box), ``top-frame_axis``
   * - ENABLE is cleared and set again while a queued frame runs. Whether the
       next fetch restarts at DQ_CONS or after the dropped descriptor decides
       whether a frame runs twice or is lost.
     - high
     - The next entry fetched is DQ_CONS, or DQ_CONS + 1 while a frame from
       the queue is busy, with no other fetch pointer.
     - ``unit-job_queue-*``, ``top-queue_busy`` (ENABLE cleared in a frame,
       the descriptor behind it dropped and fetched again)
   * - Bins of a sparse frame or of a frame's tail fill slowly, so each short
       segment waits out most of the 512-cycle age limit and the slots turn
       over slowly.
     - medium
     - The full and age flush rules are the requirement's. Beside them the
       oldest open bin closes early whenever the encoder was ready and
       nothing closed is left to drain, so a slowly filling bin no longer
       waits out its age while the encoder idles. Longer segments and the
       marcher's look-ahead shorten the round trips. At the full size each
       brick has at most one open bin, so the 64 bins never run out; at
       four bins an insert waits for the oldest bin to close.
     - the encoder issue fraction of ``top-frame_content``,
       ``top-frame_content_b`` and ``top-frame_sparse``, ``unit-binner``
       (every bin open and partly full at four bins, and the early close),
       and the bins closed full, by age and early (PERF_BINS_FULL,
       PERF_BINS_AGED, PERF_BINS_EARLY) counted against the samples in the
       frame tests, with early closes required on ``top-frame_onebrick``
   * - DQ_PROD is written beyond DQ_SIZE, so the fetch position never meets
       it and stale entries run without end.
     - low
     - A write that would put DQ_PROD or DQ_CONS above DQ_SIZE, or DQ_SIZE
       below either, completes with PSLVERR and has no effect.
     - ``unit-job_queue-*``, ``top-reg_access``
   * - A prefetched descriptor is malformed or its fetch fails while the
       previous frame runs. Halting at once blames the entry still running.
     - low
     - The fault is held with the descriptor and the queue halts when that
       descriptor is due to start.
     - ``unit-job_queue-*``, ``top-queue_malformed``,
       ``top-queue_err_fetch``
   * - A response to a request made before a reset arrives after the
       256-cycle quiet window and is taken for a new sample.
     - low
     - The specification requires the MLP neighbor to answer within 256
       cycles, the bound the quiet window relies on.
     - ``top-reset_frame``, ``top-reset_dead``
   * - A queued frame starts before the previous one has drained, and the
       previous frame's late squashes are counted in the new frame, so the
       stated counter identity fails.
     - low
     - The identity is stated for frames started with the engine idle.
     - the counter checks after every frame of the top-level tests
   * - Outcomes left open for a verifier: a register frame ending while the
       queue is enabled, ENABLE cleared in the cycle a start is taken or
       during a descriptor's load, a register load pending when the queue
       reaches a descriptor, address words against register masks,
       LOAD_PENDING for a descriptor's load.
     - low
     - Each outcome is stated in the Descriptor queue section of the
       interface specification.
     - ``unit-job_queue-*``, ``top-queue_busy``, ``top-queue_err_load``
   * - A marcher segment end leaves ahead of samples still in a walker's
       queue. The ray terminates, the slot is freed and given to a new ray
       whose request goes to the other walker, and the stale sample then
       leaves as a sample of the new ray.
     - high
     - None needed in the marcher. The segment end does overtake its
       samples, but n counts every queued sample, a segment is accounted
       only once all n are composited or squashed at the encoder input, and
       the ray table requests a segment or frees the slot only after that
       accounting. The lane asserts that no request arrives for a slot with
       a sample still queued.
     - ``req_no_queued_sample`` in every ``unit-marcher-*`` and top-level
       test, ``unit-marcher-*`` (slots killed in mid-segment)
   * - Sample credits sized to the pipeline plus the queue exceed the queue,
       so with the binner port stalled a decided sample finds the queue full.
     - high
     - None needed in the design as built. Each walker has exactly as many
       credits as queue entries, taken at issue and returned when the point
       is dropped or its sample leaves the queue, so the pipeline depth
       never adds credits. The walker asserts that free credits, points in
       flight and queued samples always add up to the queue depth.
     - ``credit_conserved`` and ``queue_no_overflow`` in every
       ``unit-marcher-*`` and top-level test
   * - A thread in empty space takes a probe and a skip per cell, so the
       longer pipeline lowers a walker's rate there, and eight threads a
       walker fall below the rate of one walker of sixteen.
     - medium
     - Each walker has sixteen threads. An empty cell costs a thread 21
       cycles, so a lane examines at most 32/21 points a cycle in empty
       space. Two walkers of eight measured 0.792 on the content frame
       against 0.822 for two of sixteen (``top-frame_content`` with
       temporary probes, Foulard-TBR architecture, Occupancy marcher).
     - the encoder issue fraction of ``top-frame_content``
   * - A ray through an empty scene needs four probes and four skips, so the
       threads bound an empty frame well below four rays a cycle.
     - medium
     - None needed. A ray that misses the occupied box takes the constant
       path and never enters the marcher, so an empty scene does not use the
       threads. A ray that crosses the occupied box through empty blocks
       only is marched and ends with n = 0.
     - ``top-frame_empty`` (rate), ``unit-marcher-*`` (empty grid, skips
       onto a face)
   * - Foveated frame at 1280x720, gaze at (640, 360), R1 = 242 and R2 =
       400. Rated by its center, the region at x 768 to 831 and y 512 to 575
       lies 243.8 pixels away and gets rate 2, though its corner pixel is
       198.7 pixels from the gaze, so 7.4% of the pixels within R1 come out
       at rate 2.
     - high
     - A region is rated by the squared distance from the gaze to the
       nearest point of its rectangle (the gaze clamped into it).
     - ``test-model`` (the rate rule at R1 and R2 and one unit beyond, gaze
       inside, at a corner and far outside), ``unit-raygen-*``,
       ``top-fov_cases``, ``top-frame_fov_content``
   * - A 720-line view is 45 tile rows, so its bottom row of regions is one
       tile high. At rate 1 those 80 tiles make 20,480 rays instead of 1,280,
       about 6% more rays for the frame.
     - medium
     - Partial regions are rated like any other. A ray whose block lies
       outside the image takes the constant path marked as outside, writes
       nothing and is not counted, and the writeback skips output tiles
       outside the image.
     - ``top-fov_odd`` (17 x 13 tiles, no write outside the surfaces,
       counters exact), ``top-frame_fov_empty_720``, the writeback's ``tile_inside``
       and ``tile_once`` assertions in every top-level test
   * - A depth beat holds 16 pixels, four per lane bank at rate 1, so
       reading each depth beat from the banks takes 128 cycles a tile
       instead of 80 and lowers the write bound from 3.2 to 2.0 pixels a
       cycle.
     - medium
     - Depth is staged from the color reads of each output tile at every
       rate, as at full rate.
     - ``unit-writeback`` (data of every beat at rates 2 and 4),
       ``top-frame_fov_empty_720`` (pixels a cycle, printed and held to at
       least 0.98 of the write bound)
   * - A queued descriptor is fetched while the frame before it runs, so a
       gaze written into it is at least a frame old when its frame starts,
       and a saccade lands the fovea where the eye was.
     - medium
     - A descriptor flag (LATE_GAZE) makes the frame take the gaze and radii
       from the live registers in its accept cycle.
     - ``top-queue_late_gaze`` (a gaze write completing in the accept cycle,
       the cycle before and the cycle after), ``unit-job_queue-*``
   * - The new descriptor fields sit in words that release 1.0 ignores, and
       a ring written for it may hold stale data there, which would turn
       foveation on with a stale gaze and no error.
     - medium
     - The foveation words and flag are read only when DQ_CTRL.FORMAT (reset
       0) is set, and the ID register's version advances.
     - every ``top-queue_*`` test but ``top-queue_late_gaze`` (random
       contents in the ignored words with FORMAT clear),
       ``top-queue_fov_toggle`` (the same words with FORMAT set and clear),
       ``top-reg_access``
   * - With a dense limit of 31 for INT8 levels, LEVEL[2] at s = 30 with
       DENSE set is hashed as FP16 but dense as INT8, so corner (2, 2, 2)
       reads index 0x625 in one format and 273 in the other, and a table
       built for 2,048 entries a bank and written into both halves renders
       wrong with no error.
     - high
     - One dense rule in both formats, DENSE set and s at most 23.
     - ``unit-level_engine`` (both formats, dense at s = 23 and DENSE with
       s = 24 hashed), ``top-frame_int8_mixed`` (the same levels at the top
       level), the model's own tests
   * - Legal scale codes zero a level or make its features NaN. A level
       whose features stay within 0.005 needs a scale of 3.94e-5, which is
       subnormal in FP16 and flushed, and a scale of infinity turns an
       all-zero corner set into NaN.
     - high
     - The scale is taken times 2^-8 inside the one multiply, and a frame
       whose INT8 level has a scale exponent field of 0 or 31 is refused,
       ERR_DESC_BAD from the queue and ERR_SCALE from the registers.
     - ``top-int8_scale`` (scales at exponent fields 1 and 30, refusals at
       0 and 31 from the registers and from a descriptor, an FP16 level with
       such a scale accepted), ``unit-job_queue-*``
   * - The half select and INT8 conversion had no stage. Beside the RAM
       output register they add about ten gate levels either after the bank
       outputs, which drive no logic before a register, or ahead of the
       corner product's first partial-product stage.
     - medium
     - A stage of its own after the RAM output register, counted in the
       encoder's depth, credits and output buffer.
     - ``make synth SYNTH_TOP=ftb_level_engine`` and the level_engine
       layout (slack), ``unit-level_engine``, ``unit-encoder`` (credits),
       ``top-frame_int8_content`` (issue fraction after fill)
   * - Hints taken from the termination t creep deeper every frame through a
       soft medium. A medium on grid points 100 to 199 at x = 0.5 a sample
       in front of a wall at 300, at a fixed pose, terminates the ray at
       126, then started at 110 it terminates at 136, and so on, until from
       frame 9 the pixel shows only the wall.
     - high
     - The hint is the t of the ray's first composited sample of nonzero
       alpha, so every skipped grid point had alpha exactly zero, and
       ALPHA_FLOOR (reset 0) makes samples below a chosen x transparent.
     - ``top-hint_fixed`` and ``top-hint_fixed_floor`` (ten hinted frames
       at a fixed pose, each equal to the first), ``top-hint_fixed_medium``
       (the soft medium), the model's own tests
   * - Content that appears in front of a hint is never found while reading
       stays on. An object 96 pixels wide moving 12 pixels a frame in front
       of a wall loses 8 pixels of width a frame to rays that start behind
       it and is gone after 12 frames.
     - high
     - DILATE (0 to 4 blocks) widens each hint to the minimum of its
       neighbors, a refresh stripe of blocks is traced from t_near every
       frame, and the specification states when software turns reading off.
     - ``top-hint_pose``, ``top-hint_pose_30`` and ``top-hint_pose_100``
       (turns at about 10, 30 and 100 degrees a second with DILATE 1 and 4
       and the refresh stripe on, the last two with no recorded run), ``make model-hints`` (agreement with the
       frames without hints)
   * - Hints from coarse foveation rates hide thin detail after a saccade. A
       2-pixel pole between the centers of two rate-4 rays leaves the wall's
       t in all nine blocks around it, and once the gaze moves onto it the
       rays at rate 1 start behind the pole.
     - high
     - Each block hint carries the rate it was traced at, and a ray whose
       window holds a block of a coarser rate than its own gets hint 0.
     - ``top-hint_pole`` (the gaze step onto the pole, passed in the CI run
       of commit d918599),
       ``top-hint_fov_to_full`` and ``top-hint_full_to_fov`` (foveated hints
       read at full rate and the reverse), ``unit-hint``
   * - Hint traffic breaks the ray path and write budgets. With one work tile
       of look-ahead, a read latency of 100 cycles holds the ray path at 2.3
       rays a cycle, even on the empty scene, whose rays need no hint, and a
       third write burst a tile keeps the write channel full only while
       responses return within about 189 cycles.
     - medium
     - The hint reader runs up to eight work tiles ahead, misses never wait
       for their hints, and the write response limit is stated beside the
       empty-scene figure.
     - ``top-hint_empty`` (fails, see Foulard-TBR results, Hints from the
       previous frame) and ``top-hint_miss`` (reading and writing on at
       short and long read and write latencies, rays a cycle printed),
       ``unit-hint`` (cycles a work tile at a 256-cycle latency),
       ``unit-raygen-*`` (misses with late hints)
   * - A failed hint write corrupts later frames of the view. With the queue
       running two views, a write error on a hint burst of one frame leaves
       a beat that a later frame of the view reads two frames old.
     - medium
     - A hint write error also sets HINT_STATUS.STALE, cleared by software,
       and no frame reads hints while it is set.
     - ``top-hint_write_error`` (two views in the queue, the frames after the
       error checked against frames without hints), ``unit-job_queue-*``
   * - The first main segment reads the previous ray's accumulators. Slot 37
       last held a ray that terminated at T = 0x000300. A new ray admitted
       to it hands back T_P and codes from its first proposal segment, and
       if that write clears the fresh flag the first main segment reads the
       old T and color and terminates after one sample; if it does not, the
       next proposal segment restarts T_P at 1.0. Which slot a ray gets
       depends on MLP latency, so the image does too.
     - high
     - The fresh flag applies to the whole record at the read, so the first
       pick-up of a slot returns the initial value of every field whatever
       its pass, and every hand-back writes the whole record.
     - ``top-proposal_profiles`` (frames with proposals after frames whose
       rays terminated, under the short, in-order, random and fixed
       256-cycle MLP latencies and slow AXI responses), ``unit-raytable-*``
   * - An interval whose weight passes WMIN can get no main sample. At
       P = 2 and WMIN 0.05 a thin sheet at grid points 4j + 1 and 4j + 2
       gives the proposal sample at 4j a weight of 0.08 and a count of 1,
       and the main pass samples only 4j, which is empty, so the sheet
       disappears.
     - high
     - Both passes anchor on the interval's first occupied grid point, the
       proposal sample at the anchor and the main samples at the anchor plus
       multiples of S / n inside the interval, so a count above zero always
       gives a sample.
     - ``top-proposal_sheets`` (sheets at every offset within an interval
       for each P), ``unit-marcher-*``, the model's own tests
   * - A main segment cut inside an interval pairs counts with the wrong
       intervals, and the end of the main pass is not reported. At S = 8
       with counts 8, 8 and 1, an eight-sample main segment that ends at
       grid point 10 resends the remaining counts and pairs count 8 with
       interval 2.
     - high
     - The main cursor holds the codes, the current interval's index and
       anchor and the next sample within it, and each main segment end
       reports whether the proposal segment's main samples are done. The
       next proposal segment is requested only then.
     - ``unit-marcher-*`` (main segments cut at every sample position inside
       intervals, against the reference), the marcher's assertions of one
       proposal sample an interval and increasing t within each pass
   * - Hinted frames with proposals differ from unhinted frames at a fixed
       pose. Haze in front of a soft surface has proposal alpha 0.034 and
       code zero but lowers T_P to 0.708, so the surface gets a count of 2;
       a hinted ray skips the haze, sees T_P = 1 and gets a count of 4.
     - high
     - With WMIN above zero the front, and so the hint, is the first
       proposal sample of nonzero alpha, a hinted ray starts at a multiple of
       S, and software turns hint reading off when the proposal settings
       change.
     - ``top-proposal_hints`` (ten hinted frames in a row at a fixed pose
       with proposals on, at WMIN zero and above, each equal to the
       unhinted frame)
   * - Main segments of eight samples squash most of a segment at a hard
       surface, so frames with proposals miss the squash target.
     - medium
     - Main segments take their length from the segment table by the band of
       T and the main segments since contact, and CONTACT closes them early.
     - the squash share printed for every frame with proposals on
       (``make model-proposal`` and the proposal figures of Foulard-TBR
       results)
   * - The main pass walks each segment's leading empty stretch again, about
       38 steps a ray instead of 24, which lowers admission in the
       transitions between light and heavy tiles.
     - medium
     - The main cursor is written as the walk state at the proposal
       segment's first occupied interval.
     - the lane counters of the content frame with proposals on, printed
       beside the frame without

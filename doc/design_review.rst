Design review
=============

The architecture was reviewed against the requirements by working concrete cases through it. Each row gives a
failing case that the review showed, its severity, the change made, and the run or test that covers it. Rows
DR-1 to DR-12 come from the review of the first plan, and rows SR-1 to SR-5 from the review of the bucket
handoff. Row RS-1 settles a point that the top-level reserve storage tests needed. ``make model`` runs the
Murphi models, and each fix in them has a constant that reproduces its counterexample when turned off. Tests
named as planned are directed top-level tests that are not yet in the suite, mostly because the
reconfiguration they exercise is not built yet.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Two same-line writes while the miss entries are full. The older one replays, an entry frees, and the
       younger one passes the hazard check and allocates. The older one then merges behind it, so the line
       ends with the older data.
     - high
     - A replaying request keeps its line in a replay table that stage 3 searches, and younger same-line
       requests replay behind it. Same-line entries re-enter oldest first, and an entry is freed only when its
       request passes stage 4.
     - ``make model`` (``slice_pipe``, ``FIX_DR1`` and ``FIX_REPLAY_KEEP``), top-level test ``dr1``, tag pipeline
       testbench, planned ``dr1_replay_reentry_ecc``
   * - DR-2
     - A dirty line waits in the write-back buffer and a partial write to it misses. Its fetch overtakes the
       write-back and merges into old memory data, and the dirty bytes are lost.
     - high
     - A fetching miss (read, partial write, atomic) waits while its line is in the write-back buffer.
     - ``make model`` (``slice_pipe``, ``FIX_DR2``), top-level test ``dr2``
   * - DR-3
     - Reads merged into one miss entry of a draining bucket. The fill does not install, answers the first
       read, and the others replay against their own locked entry forever. An AtomicLoad to a draining bucket
       went to memory as a partial write of its operand.
     - high
     - A fill that does not install completes every target from its fill buffer in order and writes the line
       through if a write was applied. An atomic miss to a draining bucket fetches without install.
     - ``make model`` (``slice_pipe``, ``FIX_DR3``) for merged targets, top-level test ``dr3`` (mask emptied
       in flight), atomics not yet covered, planned ``dr3_nonfill_targets`` and ``dr3_atomic_drain``
   * - DR-4
     - One walker visit of a set and its reserve row can find 28 dirty lines for 16 write-back entries, so the
       walk either hangs or holds dirty lines outside the hazard check.
     - high
     - Separate walker slots for the normal ways and the reserve row, 32 write-back entries reserved at stage
       4, and a slot that cannot reserve all it needs replays.
     - ``make model`` (``slice_pipe``, ``FIX_DR4``), ``unit-slice`` (walker admission phase),
       ``unit-tag_pipe`` (walker slots under traffic), planned ``dr4_walker_wbb_reserve``
   * - DR-5
     - A dirty line of a moving bucket sits in the old slice's write-back buffer when the walk ends. The bucket
       flips and a read at the new slice fetches old data before the write-back.
     - high
     - The walk finishes only when every write-back entry present at its last slot has been taken by the
       memory port.
     - ``make model`` (``handoff``, ``FIX_DR5``), ``unit-slice`` (memory checked at every walk end), planned
       ``dr5_walk_fence``
   * - DR-6
     - Requests leaving a hold queue were not counted, so their retirements drove the in-flight counter below
       zero and a later move of the bucket hung or flipped early.
     - high
     - A hold-queue departure increments the counter like a routed request.
     - ``make model`` (``handoff``, ``FIX_DR6``), planned ``dr6_hold_departure_count``
   * - DR-7
     - An atomic over an uncorrectable word rewrote it with fresh check bits, and a draining write to a clean
       line with an uncorrectable word sent the poisoned line to memory over its good copy.
     - high
     - A write or atomic meeting an uncorrectable word in a clean line invalidates it and replays as a miss.
       In a dirty line such an atomic gets SLVERR and changes nothing. A clean draining write-through sends
       only its own bytes.
     - top-level tests ``ecc_clean_partial_write``, ``ecc_dirty_partial_write``, ``ecc_evict_poison``; atomics
       (``ecc_atomic``, a known failure) and the drain not yet covered, planned ``dr7_drain_double_error``
   * - DR-8
     - A firmware move targets a slice that is being powered down, so the slice powers off owning the bucket
       and its lines, or a move targets a slice still initializing its tags.
     - high
     - Buckets move only between slices in service, a sequence locks its slice from step 1, Q-channel entry
       needs no bucket mapped to the slice, and a rejected move sets ``MOVE_REJECTED``.
     - ``make model`` (``handoff``, ``FIX_DR8``), planned ``dr8_move_races_power_down``
   * - DR-9
     - A 256-bit response path per slice into ports taking one beat per cycle saturates near 0.77 of the port
       rate, under the 85% throughput target.
     - high
     - Line-wide transfers in both crossbars, and each port's read buffer takes one line per cycle.
     - top-level test ``throughput``
   * - DR-10
     - Under miss traffic from the other slices, a draining slice gets about 0.1 lines per cycle of memory
       port grants with head-of-line blocking, and its drain takes over 150,000 cycles.
     - high
     - One queue per downstream port in each slice, a port hash that spreads a set's ways, and a minimum grant
       share and reserved trackers for a draining slice's write-backs.
     - not yet covered, planned ``perf_drain_under_traffic``
   * - DR-11
     - 4 x 128 memory trackers carry 1.7 lines per cycle at 300 cycles, so only about 32 miss entries per
       slice can be in flight.
     - medium
     - 256 trackers per downstream port.
     - top-level test ``dr11`` (downstream outstanding count; MSHR occupancy is not visible at the ports)
   * - DR-12
     - The counter update was sized for 8 increments and 16 decrements per cycle, without hold-queue
       departures or several retirements of one slice in a cycle, so a counter could drop updates.
     - medium
     - 12 increments per cycle, and each slice queues its retirements and reports one (bucket, count) per
       cycle, a queued decrement counting as in flight.
     - ``make model`` (``handoff``) for the exact-counter invariant, the bucket map testbench and its bound
       checker for the update pipeline, top-level test ``dr12``
   * - SR-1
     - A line of a moving bucket moves between normal and reserve storage between two walker slots of its
       group, by an indirect-hit swap or a victim move, and escapes the walk.
     - high
     - The walk treats a fellow group (four sets and the reserve row) as one unit, and moves inside the group
       replay until the unit is done.
     - ``make model`` (``handoff``, ``FIX_WALK_UNIT``), ``unit-tag_pipe`` for the lock itself, top-level test
       ``sr1_walk_unit_reserve_move``
   * - SR-2
     - The draining mask bit drops when the bucket becomes HELD, so a write routed while DRAINING allocates in
       the old slice and stays there after the flip.
     - high
     - The mask bit stays set from DRAINING through HELD until the flip.
     - ``make model`` (``handoff``, ``FIX_MASK_HELD``), planned ``sr2_mask_until_flip``
   * - SR-3
     - A request that saw HELD is still in the crossbar when the bucket flips with an empty hold queue. The
       bucket returns to NORMAL and frees the queue, and the request reaches a queue no longer held for it.
     - high
     - Each bucket counts its requests bound for the hold queue from lookup until the new slice's input takes
       them, and returns to NORMAL only at zero.
     - ``make model`` (``handoff``, ``FIX_HOLD_BOUND``), planned ``sr3_hold_bound_in_crossbar``
   * - SR-4
     - A partial write hits a clean line with an uncorrectable word and a younger write to the line follows.
       The ECC result invalidates the line after the younger write merged, the older write is redone as a miss,
       and the younger write is lost.
     - high
     - The line stays locked from the older write's stage 4 pass until its ECC result is known, and younger
       requests replay behind it.
     - ``make model`` (``slice_pipe``, ``FIX_ECC_LOCK``), top-level test ``ecc_clean_partial_write``, tag
       pipeline testbench
   * - SR-5
     - Writes to one busy line during a drain each make a write-through entry, the memory port allows one
       outstanding request per line, and the write-back buffer fills, so a walker slot with 12 dirty lines
       never finds room and the walk stalls.
     - high
     - Later writes merge into the line's waiting write-through entry, a request blocked by its line holds no
       memory tracker, and a waiting walker slot collects freed write-back entries until it has enough.
     - ``unit-slice`` (busy line and walker admission phases), ``unit-tag_pipe`` (busy line phase), planned
       ``sr5_busy_line_drain``
   * - RS-1
     - The specification let a slice's reserve storage be switched off under traffic and named a reserve
       disable walk, but did not say whether clearing ``RSV_ENABLE`` starts that walk. A test that starts the
       walk itself is refused if the block has already started one, and a test that waits for a block walk
       waits forever if it has not.
     - medium
     - Clearing the bit takes effect for installs after the APB write and starts no walk. Firmware starts the
       reserve disable walk with ``WALK_CTRL``, and lookups search the reserve rows until it has visited them.
     - top-level tests ``rsv_disable_under_traffic`` and ``rsv_enable_under_traffic``

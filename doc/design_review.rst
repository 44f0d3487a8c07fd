Design review
=============

The architecture was reviewed against the requirements by working concrete cases through it. Each row gives a
failing case that the review showed, its severity, the change made, and the run or test that covers it. Rows
DR-1 to DR-12 come from the review of the first plan, rows SR-1 to SR-5 from the review of the bucket handoff,
rows SR-6 to SR-9 from later changes to the slice, and rows DR-13 to DR-28 from the review of the register
map, usage policy, sequencer, walks, hold queues and atomics. Rows DR-29, DR-31, DR-32 and DR-33 settle cases that tests needed,
and rows DR-30 and DR-34 to DR-37 come from the analysis of failing tests. Rows DP-1 to DP-5 come from the
review of the revised drain path, after target 3 was missed, row DP-6 from the trace of a drain, and rows DR-38 and DR-39 from the review of the
registers added at the unit borders for the clock, row DR-40 from a later review of the response path, and rows DR-41 and DR-42 from the analysis of failing tests. ``make model`` runs the Murphi models, and each fix
in them has a constant that reproduces its counterexample when turned off. A test named as planned is not yet in
the suite. A fix that the RTL does not carry yet is listed among the known
issues of the README.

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
       testbench, top-level test ``dr1_replay_reentry_ecc``
   * - DR-2
     - A dirty line waits in the write-back buffer and a partial write to it misses. Its fetch overtakes the
       write-back and merges into old memory data, and the dirty bytes are lost.
     - high
     - A fetching miss (read, partial write, atomic) waits while its line is in the write-back buffer.
     - ``make model`` (``slice_pipe``, ``FIX_DR2``), top-level tests ``dr2`` (partial write) and
       ``dr2_atomic_behind_writeback`` (AtomicLoad and AtomicStore)
   * - DR-3
     - Reads merged into one miss entry of a draining bucket. The fill does not install, answers the first
       read, and the others replay against their own locked entry forever. An AtomicLoad to a draining bucket
       went to memory as a partial write of its operand.
     - high
     - A fill that does not install completes every target from its fill buffer in order and writes the line
       through if a write was applied. An atomic miss to a draining bucket fetches without install.
     - ``make model`` (``slice_pipe``, ``FIX_DR3``) for merged targets, top-level test ``dr3`` (mask emptied
       in flight), ``dr3_nonfill_targets``, ``dr3_atomic_drain``, ``power_down_atomic_in_mshr``, ``unit-mshr``
       (atomics in the fill buffer)
   * - DR-4
     - One walker visit of a set and its reserve row can find 28 dirty lines for 16 write-back entries, so the
       walk either hangs or holds dirty lines outside the hazard check.
     - high
     - Separate walker slots for the normal ways and the reserve row, 32 write-back entries reserved at stage
       4, and a slot that cannot reserve all it needs replays.
     - ``make model`` (``slice_pipe``, ``FIX_DR4``), ``unit-slice`` (walker admission phase),
       ``unit-tag_pipe`` (walker slots under traffic, walker slots at their cap of 24 entries), top-level
       test ``dr4_walker_wbb_reserve``
   * - DR-5
     - A dirty line of a moving bucket sits in the old slice's write-back buffer when the walk ends. The bucket
       flips and a read at the new slice fetches old data before the write-back.
     - high
     - The walk finishes only when every write-back entry present at its last slot has been taken by the
       memory port. Each of the two walks of a drain keeps this fence.
     - ``make model`` (``handoff``, ``FIX_DR5``), ``unit-slice`` (memory checked at every walk end), top-level
       tests ``dr5_walk_fence`` (a move) and ``dr5_return_evictions`` (a return, with the bucket's dirty
       lines evicted by other buckets' fills into a stalled write channel)
   * - DR-6
     - Requests leaving a hold queue were not counted, so their retirements drove the in-flight counter below
       zero and a later move of the bucket hung or flipped early.
     - high
     - A hold-queue departure increments the counter like a routed request.
     - ``make model`` (``handoff``, ``FIX_DR6``), top-level test ``dr6_hold_departure_count``
   * - DR-7
     - An atomic over an uncorrectable word rewrote it with fresh check bits, and a draining write to a clean
       line with an uncorrectable word sent the poisoned line to memory over its good copy.
     - high
     - A write or atomic meeting an uncorrectable word in a clean line invalidates it and replays as a miss.
       In a dirty line such an atomic gets SLVERR and changes nothing. A clean draining write-through sends
       only its own bytes.
     - top-level tests ``ecc_clean_partial_write``, ``ecc_dirty_partial_write``, ``ecc_evict_poison``; the
       atomic cases in ``unit-data_array``; atomics at the top in ``ecc_atomic``; the drain in
       ``drain_double_error``; partial writes and an atomic to a clean line of a draining bucket in
       ``dr7_drain_write_clean_uncorrectable``
   * - DR-8
     - A firmware move targets a slice that is being powered down, so the slice powers off owning the bucket
       and its lines, or a move targets a slice still initializing its tags.
     - high
     - Buckets move only between slices in service, a sequence locks its slice from step 1, Q-channel entry
       needs no bucket mapped to the slice, and a rejected move sets ``MOVE_REJECTED``.
     - ``make model`` (``handoff``, ``FIX_DR8``), top-level test ``dr8_move_races_power_down``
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
     - top-level tests ``perf_drain_under_traffic`` (reduced build) and ``reconfig_under_traffic`` (full size)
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
       checker for the update pipeline, top-level tests ``dr12`` (no moves) and ``dr12_counts_under_moves``
       (three moves in succession of a bucket that eight ports keep busy, a known failure for the
       completion bound)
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
     - ``make model`` (``handoff``, ``FIX_MASK_HELD``), top-level test ``sr2_mask_until_flip``
   * - SR-3
     - A request that saw HELD is still in the crossbar when the bucket flips with an empty hold queue. The
       bucket returns to NORMAL and frees the queue, and the request reaches a queue no longer held for it.
     - high
     - Each bucket counts its requests bound for the hold queue from lookup until the new slice's input takes
       them, and returns to NORMAL only at zero.
     - ``make model`` (``handoff``, ``FIX_HOLD_BOUND``), top-level test ``sr3_hold_bound_in_crossbar``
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
       memory tracker, and a waiting walker slot collects freed write-back entries until it has enough. A
       full-line write that hits the line while it drains merges in the same way.
     - ``unit-slice`` (busy line and walker admission phases), ``unit-tag_pipe`` (busy line phase), top-level
       test ``sr5_busy_line_drain``
   * - SR-6
     - A fill whose only allowed way holds a line locked by a partial write replays until the lock ends. The
       write's ECC result is uncorrectable, so the lock ends only when the write runs again as a miss, which
       needs a free miss entry. Fills replaying on the locked way hold every miss entry, and the slice hangs.
     - high
     - A fill waits on the lock only while the lock waits for its ECC result. Once the write waits to run
       again, the fill completes from its fill buffer without install, as a fill to a draining bucket does.
     - ``make model`` (``slice_pipe``, ``FIX_LOCK_GIVE_UP``), top-level tests ``ecc_lock_victim_address``,
       ``ecc_lock_victim_fill_early``, ``ecc_lock_victim_fill_late`` and ``ecc_lock_victim_write``
   * - SR-7
     - A slice is ready toward the response crossbar only while all eight of its port queues have room. Lines
       for one port arriving from many slices at once fill that port's queues, and every slice with a full
       queue holds its lines to all other ports for up to 16 cycles at a time.
     - medium
     - The crossbar tells each slice which of its port queues have room. The slice keeps its responses in
       slots and sends any slot whose port has room, so a line waits only behind lines to its own port.
     - top-level test ``rsp_port_isolation``, crossbar testbench with one port's ready held low
   * - SR-8
     - An atomic hits a dirty line in reserve storage, and the swap op behind it moves the line into its
       normal set. In one bank the swap reads its second line one cycle after its first and writes both back
       in the next two cycles, and none of these accesses has a reserved slot. An atomic ahead of it writes its
       result ATOMIC_LATENCY + 2 cycles after it issued, so the swap loses an access to the atomic's write, or
       moves the line before the result is in it.
     - high
     - A swap issues in a bank only while no atomic is in flight there, and the write of a swap between banks
       waits for the atomic's write slot. An atomic on an indirect hit is served in the reserve entry like a
       write, and on a clean line it holds the line lock, on which the swap op replays.
     - ``unit-data_array`` (swaps right behind atomics to both of their lines), top-level test
       ``atomic_reserve``
   * - SR-9
     - Firmware clears a slice's ``RSV_ENABLE`` bit under traffic. The specification said that victims then
       leave the cache and a walk empties the reserve rows, but not whether the bit starts the walk, whether
       lines still in reserve storage hit, or where an indirect hit moves its line, so a test could not
       predict the hit classes or the SWAP count.
     - low
     - Specification changed. Lookups still search the reserve rows, an indirect hit moves its line only into
       an invalid allowed way, and firmware starts the reserve disable walk through ``WALK_CTRL``.
     - ``unit-rsv_store`` (indirect hits and leaving victims while off), top-level test
       ``rsv_enable_classes``
   * - DR-13
     - A fully dirty slice powers down under eight ports of 50% writes. The memory port takes its write-backs
       at under one line per cycle, so every normal-set slot waits for 12 entries, and the next slot starts
       collecting in the cycle after the previous one passes. Every freed entry goes to the walker, so each
       write-through and each non-installing fill with a write replays until the walk ends, about 19,000
       cycles later. The miss entries fill with such fills, and each port's 64 write slots fill with writes to
       that slice, so requests wait far over 2,000 cycles and writes stop on every port.
     - high
     - Specification changed. While requests also replay for want of an entry, freed entries go to the waiting
       slot and to the oldest such request in turn. The slice's own write-throughs need about 0.125 of the
       0.85 lines per cycle that the memory port takes from it, so the drain stays near 22,500 cycles.
     - ``make model`` (``drain_line``, ``FIX_DR13``), ``reconfig_under_traffic`` and
       ``perf_drain_under_traffic`` (completion bound on every transaction), ``unit-tag_pipe`` (walker slots
       and draining writes waiting for entries), ``dr13_wbb_turns`` (partial writes and misses of the
       draining slice's buckets on the four-slice build)
   * - DR-14
     - A power-up returns bucket b first, and after the flip eight ports keep writing one line of b. Every
       lookup sees HELD and joins the hold queue, which drains into the new slice at most one request per
       cycle, and slower while same-line writes replay there. The queue never empties and the hold-bound
       count never reaches zero, so b never returns to NORMAL, the next return never starts and the slice
       stays out of service while the traffic lasts. Four such buckets keep every hold queue, and all later
       handoffs stay DRAINING.
     - high
     - Specification changed. After the flip a request to the bucket waits at its lookup until the bucket is
       NORMAL, so only the requests that saw HELD before the flip drain through the queue. The wait is at
       most the drain of those requests, 16 in the queue and the few in the crossbar.
     - ``make model`` (``handoff``, ``FIX_DR14``), ``hold_busy_bucket_return`` (power-up with eight ports
       writing one line of the first returning
       bucket, every return finished while the traffic runs), ``unit-bucket_map`` (a flipped bucket under
       lookups every cycle, and ``sr3_hold_bound_in_crossbar`` with a request waiting at its lookup)
   * - DR-15
     - Global reset in step 5 of a power-down, with ``qreqn`` low and no answer yet, or while a slice is in
       Q_STOPPED. ``qreqn`` was free during reset and every slice was declared powered after it. A ``qreqn``
       that rises before the answer breaks the Q-channel handshake, one that resets low asks every powered
       slice to stop, and a stopped slice gets its home buckets back while it is off, so their requests hang.
     - high
     - Specification changed. ``qreqn`` is high during reset, and the power controllers must be reset with
       ``rst_n`` and leave reset in Q_RUN with every slice powered.
     - ``reset_mid_power_down`` with reset in step 5 before the answer and with a slice stopped, the power
       controller model reset by ``rst_n`` and checking ``qreqn`` through reset, and ``unit-reconfig`` with
       the same two resets and ``qreqn`` checked in every cycle of reset
   * - DR-16
     - An AtomicStore hits clean line X, whose word 5 is uncorrectable, with its bytes in word 0, and takes
       the line's ECC lock. The walker slot of the set arrives before the ECC result and passes, because the
       walker rule named only a partial write's lock. If the atomic left X dirty, the slot writes X back
       with its uncorrectable word over memory's good copy. If it left X clean, the slot invalidates X, and
       an atomic whose result is correctable then writes a way that no longer holds X, so its update is lost
       after an OKAY response.
     - high
     - Specification changed. A walker slot also replays while an atomic waiting for its ECC result locks a
       line of its set.
     - ``atomic_ecc_lock_walk`` (atomics to clean lines with and without an uncorrectable word while a
       clean-and-invalidate walk passes their set, memory image and responses checked), planned
       ``unit-tag_pipe`` walker phase with atomic locks
   * - DR-17
     - Firmware starts a clean walk of slice 5 at a STEAL of 15, then writes ``CMD`` to power slice 5 down,
       or the policy picks it. The power-down is not refused, because a firmware walk is not a sequence, but
       its step 2 needs the same walker. The specification did not say whether the sequence waits, cuts the
       firmware walk short (WALK_DONE never set) or runs both. A move or return whose host runs a firmware
       walk meets the same case.
     - medium
     - Specification changed. A firmware walk is never cut short, and the walk of a power-down, return or
       move starts on that slice only when the firmware walk has finished.
     - top-level test ``fw_walk_races_power_down`` (a firmware walk started before a power-down, a return and a
       move, with WALK_DONE, RECONFIG_DONE and the memory image checked), ``unit-reconfig`` for the step order,
       with a firmware walk started before a power-down, a move and a return on the slice they walk
   * - DR-18
     - A remap period ends in cycle P, and an APB write to ``CMD`` that moves bucket b to slice 4 completes
       in cycle P + 1, whose state the policy uses to power slice 4 down. Neither rule sees a running
       sequence, so both start, and the move targets a slice leaving service, the failure of DR-8. A
       ``WALK_CTRL`` write for slice 4 in that cycle meets the same race.
     - medium
     - Specification changed. The scan of the slices makes the decision n + 4 cycles after the period's
       last cycle (20 for 16 slices), from the service and sequence state of the third cycle after it. With
       ENABLE set and no sequence running then, the policy holds the sequencer from the cycle after the
       period's last cycle up to the decision, and a ``CMD`` write in those n + 3 cycles is refused or
       rejected as if a sequence ran. A ``WALK_CTRL`` write there is taken, and a power-down of its slice waits for the walk as
       DR-17 states. A ``CMD`` or ``WALK_CTRL`` write in the decision cycle is taken after the decision, and
       is refused or rejected as if its sequence were already running.
     - ``unit-reconfig``, with a power-down of another slice, a power-down and a walk of the policy's slice
       and a move to it placed on the decision cycle, a power-down of either slice and a walk on the cycle
       after it, power-downs, a move and walks in the first and last cycles of the hold, the same commands in
       the period's last cycle (taken, and the policy then decides nothing), and a hold whose decision starts
       nothing; bound assertions on the hold's length and on a free sequencer during it
   * - DR-19
     - An AtomicStore ADD whose bytes lie in an uncorrectable word of a dirty line must get SLVERR and change
       nothing. Only the atomics that return R were tied to the array read, and a write's B leaves at the
       ordering point, so the AtomicStore's B could leave OKAY before the error is known.
     - medium
     - Specification changed. The B of an AtomicStore also waits for the slice's read of the line.
     - ``ecc_atomic`` with an AtomicStore into a dirty line whose own word is uncorrectable,
       ``unit-data_array``
   * - DR-20
     - ``REMAP_PERIOD`` is 0x80000000 and uniform traffic runs at 3.4 lines per cycle. Each slice counts about
       4.6 x 10^8 accesses, which fits, but the total of 7.3 x 10^9 wraps in the 32-bit ``USAGE_TOTAL`` to
       3.0 x 10^9. With HIGH_PCT at 12, 100 c > 12 T then finds every slice hot, and the policy powers up a
       slice that is not needed. A slice takes at most one request per cycle, so the unclamped total needs
       36 bits and its product with HIGH_PCT 44.
     - medium
     - Specification changed. Values of ``REMAP_PERIOD`` above 0x0FFFFFFF act as 0x0FFFFFFF, so the total
       fits in 32 bits, 100 c in 35 and the products with the percentages in 40.
     - a bound assertion in the controller's checker that the total never wraps, run in ``unit-reconfig``
       (a period of 2^28 cycles is too long to simulate, so the limit itself needs the formal run, not yet
       written), and ``unit-regs`` with periods on both sides of the cap
   * - DR-21
     - At cycle 50,000 of a 100,000-cycle period firmware writes 10,000 to ``REMAP_PERIOD``. When a write took
       effect was not stated. A period counter compared for equality passes 10,000 without a match and ends
       the period only when it wraps, about eight seconds later, while a model that ends the period at once
       gives different counts.
     - low
     - Specification changed. A write takes effect from the next period.
     - ``unit-reconfig``, with ``REMAP_PERIOD`` written below the cycles already elapsed
   * - DR-22
     - Firmware powers a slice down 90,000 cycles into a 100,000-cycle period, and the period ends during the
       walk. The bucket table fixed the flip target when the bucket entered DRAINING, while step 4 and the
       decisions chose it at the hold. ``USAGE_LAST`` changes in between, so the two rules name different
       targets.
     - low
     - Specification changed. A power-down chooses each bucket's target from ``USAGE_LAST`` in the cycle of
       its hold. Returns and moves fix their target when the bucket enters DRAINING.
     - ``power_down_up`` with a period end during the walk, ``unit-reconfig`` (flip targets, with holds
       taken just after period ends while the least used slice alternates)
   * - DR-23
     - With the policy enabled and the reset fields of ``POLICY_CTRL``, slice 7 is cold for four periods and
       its power controller denies every request. The power-down, deny and return end well within the next
       100,000-cycle period, so slice 7 is in service at its end with its cold streak intact and is powered
       down again. Every period the block writes back and moves the whole slice twice for as long as the
       controller denies.
     - low
     - Specification changed. A power-down that ends in a deny clears the slice's cold streak.
     - ``deny_then_return`` with the policy enabled and a power controller that always denies,
       ``unit-reconfig`` with the same case
   * - DR-24
     - A power-down of slice s ends in a deny and sets RECONFIG_DONE, and firmware then writes ``CMD`` to
       power down slice u, which hosts home buckets of s still waiting to return. Whether the return was
       still a sequence was not stated. If it is not, u leaves service and its whole-slice walk meets the
       next return's bucket-mask walk of u.
     - low
     - Specification changed. A power-down that ends in a deny finishes, and sets RECONFIG_DONE, when its
       returned buckets are all NORMAL in s, and runs as a sequence until then.
     - ``deny_then_return``, with a power command written during the return, and ``unit-reconfig``, with
       power commands, a move and a walk of the slice written during the return
   * - DR-25
     - ``WALK_BASE`` is 0x2000 and ``WALK_LIMIT`` 0x1000 with the range filter. Whether the range is empty,
       wraps through the top of the address space or is refused was not stated, so the lines to be written
       back could not be predicted.
     - low
     - Specification changed. A range whose base is above its limit covers no line.
     - ``walk_clean_range``
   * - DR-26
     - A bucket-mask walk of slice 2 runs, and firmware sets ``WALK_BUCKETS`` for a walk of slice 3, as it
       must because walks of two slices can run at once and share the filter registers. Whether the running
       walk reads the registers live was not stated. If it does, the sets of slice 2 visited after the write
       use the new mask, and lines of the first walk's buckets stay dirty.
     - medium
     - Specification changed. A walk takes its filter from the registers as they stand when ``WALK_CTRL`` is
       written.
     - ``walk_bucket_mask`` and ``walk_clean_range`` with the filter registers rewritten for a second slice
       during the first walk, and ``unit-reconfig`` with the registers rewritten as soon as the register
       port allows and the walk fields checked for the whole walk
   * - DR-27
     - A firmware move of a bucket from slice 2 to slice 4 runs, and firmware writes ``CMD`` to power slice 4
       down. The command rules refuse a power-down while a sequence runs, but the decisions said it waits for
       moves in progress, so a test cannot tell whether CMD_REFUSED is set or the power-down follows the move.
     - low
     - Specification changed. The decision now agrees with the command rules: the power command is refused,
       and the policy decides again at a later period end.
     - ``move_rejected``, with a power command written during a move, and ``unit-reconfig`` with power-downs
       of the move's target and host written during the move
   * - DR-28
     - Eight ports each keep eight single-line reads of line X outstanding (L = 8, a bound of 2,064 cycles)
       while the bucket of X is DRAINING for a power-down walk of about 20,000 cycles. A non-installing miss
       entry serves four targets per memory round trip of up to 300 cycles, the other reads replay on its
       lock, and the next entry fetches only after it, so the 64th read completes after 16 round trips, up
       to 4,800 cycles. Atomics to X alternate a write-through and a fetch, up to 600 cycles per four.
     - medium
     - Specification changed. A fill that does not install also completes, as further targets, the requests
       to its line that wait in the replay table when it arrives, so a hot line costs one round trip per
       batch of waiting requests. The miss entry reopens once it has answered and takes them in rounds of
       up to four targets in arrival order, from the buffer that earlier rounds left. A request that cannot
       join, such as a write behind a read, closes the round and leads the next one.
     - ``make model`` (``drain_line``, ``FIX_DR28``), ``drain_hot_line_reads`` (eight ports reading one line
       of a draining bucket, completion bound on
       every read), ``drain_hot_line_atomics`` (the same with atomic updates), ``unit-mshr`` (reopened rounds with reads, a write and an
       atomic after an atomic's round, a round closed by a refused request, a round that takes nothing)
   * - DR-29
     - The memory write channel is held not ready for 6,000 cycles while a bucket drains, and a partial write
       to a line of that bucket is accepted. Its write-through cannot leave, and whether its B may wait for
       the channel was not stated, because the completion bound assumes a ready at least one cycle in two.
     - low
     - Specification changed. A port that breaks the bound's conditions suspends the bound, and transactions
       accepted before the port meets them again are bounded from that cycle.
     - ``read_after_write_through``, which reads each line as soon as its write's B arrives, during the stall
       or after it
   * - DR-30
     - Eight ports read and write 32 lines of one bucket while it drains for a move, with memory answering in
       250 to 300 cycles. Nearly every memory request of the old slice goes to a line that has an older request
       in flight. The memory port keeps each slice's requests to a downstream port in one queue, and a head that
       waits for the response to its line's older request holds back the requests to other lines behind it.
       Each of the slice's four queues takes one to six requests per 256 cycles, the bucket's requests retire
       slowly, its flip waits up to 1,400 cycles after the hold, and held reads complete after up to 2,800
       cycles against bounds near 2,100, or 3,900 when a whole slice drains for a power-down.
     - high
     - Specification changed. A request that waits for an older request to its line holds back no request to
       another line. The memory port takes each request from its slice into a tracker entry at once and the
       entry waits there for its line, so a slice's next request to another line is never behind it. Only
       a port whose trackers are all in use holds a slice back.
     - ``unit-mem_port`` (requests of the same slice and of other slices to other lines sent while a read
       waits for a held B and while a write waits for held read data, two write-backs of one line behind a
       stalled write channel, same-line traffic with write stalls), the property
       ``goes_exactly_when_line_allows`` in ``mem_chan.bmc``, ``dr2`` and ``access_after_flip``.
       ``dr6_hold_departure_count`` still misses the completion bound by up to 40 cycles, as before the
       change, so its overrun does not come from the head-of-line wait
   * - DR-31
     - Firmware writes ``WALK_CTRL`` and reads ``SLICE_SERVICE`` at once to see the walk running. The write
       passes a register stage in the register block and one in the controller before the walk is owned, and
       the read samples in its setup phase, so the read finds the bit clear. No latency was stated, and
       firmware that polls the bit for the end of the walk takes the clear bit for a finished walk.
     - low
     - Specification changed. An accepted walk shows in ``SLICE_SERVICE`` from the third cycle after the
       access phase of its write until it finishes.
     - ``walk_clean_range`` and ``walk_clean_inv_range``, which read the bit with its setup phase in that cycle
   * - DR-32
     - A power-down of slice 5 flips its last bucket while eight ports keep writing it, and the slice is idle
       and accepts the Q-channel request while the bucket is still HELD in its new slice, draining its hold
       queue. RECONFIG_DONE is then set with a bucket HELD, and a command or policy decision that follows at
       once finds the bucket moving. Whether a power-down finishes at Q_STOPPED or when its buckets are
       NORMAL was not stated.
     - low
     - Specification changed. Step 5 also waits until every bucket that left the slice is NORMAL, which
       the rule of DR-14 bounds by the drain of its hold queue.
     - ``power_down_up``, ``reset_mid_power_up`` (the table read at Q_STOPPED)
   * - DR-33
     - A power-down of slice 6 holds bucket 246 last and is denied. The return that follows shows KIND 2
       with BUCKET 246 until bucket 6 starts to move, so the status suggests that the buckets return out of
       order.
     - low
     - Specification changed. A power-up or return shows the lowest home bucket of its slice until its
       first bucket moves.
     - ``deny_then_return``
   * - DR-34
     - Eight ports read and write the lines of one bucket while it drains for a move. The draining slice takes
       a request about every nine cycles, so its crossbar output register loads only in cycles that follow a
       stall. A port offered its queued write only to a slice that had not stalled in the last cycle, so the
       write never reached the slice while other ports' reads kept it busy, and the port's later requests
       waited behind it for over 600 cycles.
     - high
     - A port offers its write to a slice whose output register loads in the same cycle. The crossbar checker
       bounds the wait of every queued head, not only of a head that requests.
     - ``unit-bucket_map`` (a slice that takes one request in eight, seven reading ports and one writing
       port), ``dr6_hold_departure_count``
   * - DR-35
     - A bucket flips to a slice that the misses of four ports saturate. Its hold queue won one grant in nine
       at the slice input and drained its 16 requests over about 480 cycles, while the bucket's new requests
       held their ports at the lookup (DR-14).
     - medium
     - Specification changed. At each slice input the ports are served round-robin among themselves and
       so are the hold queues, and the two groups take turns while both request. A hold queue offers the
       entry behind its head in the cycle in which its granted head is popped, so it sends one request per
       cycle while its pop still comes from a register. A flipped queue now drains its 16 requests into a
       slice that seven ports keep busy in 37 cycles. An earlier version of the turns was taken out because
       ``write_in_flip_cycle`` then failed. With the turns in place that test meets the bound, but its count
       of writes accepted near a flip found none, because it counted only writes completed 500 cycles after
       the move ended, and a write accepted at the flip waits behind its ID's held writes and completes 560 to
       970 cycles after the flip. The test now counts them once every write has completed.
       ``sr3_hold_bound_in_crossbar`` now passes. The completion bound is still missed in
       ``dr6_hold_departure_count``, where the time goes to the hold before the flip and to the misses of the
       new slice, not to the drain.
     - ``unit-bucket_map`` (a full flipped hold queue draining into a slice that seven ports keep busy,
       within 40 cycles and with at least every other grant left to the ports), ``write_in_flip_cycle``,
       ``sr3_hold_bound_in_crossbar``
   * - DR-36
     - A bucket-mask walk holds the walk unit lock of a fellow group. A miss of another bucket to set 48 of
       that group has its fill back, and its victim must move into the group's reserve row, so the fill
       replays on the unit lock. The walker slot of set 48 replays while that miss entry is open, so the walk
       and the fill wait for each other. In ``sr2_mask_until_flip`` the slot replayed for 1,700 cycles until
       the completion bound stopped the test.
     - high
     - Specification changed. While a walk unit holds the group, an install evicts its valid normal victim,
       written back if dirty, instead of moving it into the reserve row, so the fill completes and the slot
       that waits for its miss entry can pass. The reserve unit's install rule makes the choice.
     - ``sr2_mask_until_flip``, ``unit-rsv_store`` (install victims leaving the cache under the unit lock)
   * - DR-37
     - Eight ports read one line that atomics keep updating, or each write 8 bytes of one dirty line every
       20 cycles. Once one request to the line replays, every new request to it replays into the table
       behind it. The oldest entry re-enters right behind such a new request, finds it replayed at stage 5
       and replays as well, so the line passes stage 4 once in 13 cycles, and same-line entries re-enter one
       at a time, four cycles apart at best. The line is served below its arrival rate, and requests accepted
       before a power-down wait over 2,000 cycles before it starts.
     - medium
     - Specification changed. A table entry does not replay on a younger request that replayed ahead of it.
       Same-line entries re-enter in consecutive cycles, each held back only by older entries that still wait
       in the table, and the checks of stages 4 and 5 keep them in order in the pipeline. An entry that
       replayed only on the operation ahead of it re-enters after one cycle.
     - ``unit-tag_pipe`` (ordered replays, same set and line, busy line), ``sr5_busy_line_drain`` and
       ``drain_hot_line_atomics`` (completion bound on every transaction, met in both on the current tree)
   * - DR-38
     - The bucket map answers a lookup from a register in the next cycle. A read of bucket b is looked up in
       the cycle in which the sequencer's hold of b is taken, sees DRAINING and is counted toward the old
       slice in the first HELD cycle. Its increment shows in the counter three cycles later, but with the
       flip waiting three cycles from the first HELD cycle, the flip reads a zero flag that does not hold it,
       and b flips with the read in flight in the old slice.
     - high
     - The flip waits four cycles from the first HELD cycle, one more than before, so the flag it reads
       holds every request counted in the first HELD cycle.
     - ``unit-bucket_map`` (counters against the model every cycle, flips checked against the model's
       count), ``make formal`` (``flip_with_nothing_in_flight`` with routes of the watched bucket allowed in
       its first HELD cycle)
   * - DR-39
     - The bucket map counts hold-bound reports one cycle after the crossbar makes them. A read of HELD
       bucket b is looked up in the flip cycle and reported as bound for b's queue in the next cycle. The
       queue is empty and its count zero in that cycle, so b returns to NORMAL and frees the queue while the
       read is on its way to it.
     - high
     - A bucket returns no earlier than two cycles after its flip, when every request looked up before the
       flip has been reported and counted.
     - ``unit-bucket_map`` (hold-bound counts against the model, a read of the flipping bucket in every
       cycle around the flip), ``make formal`` (``bound_count_exact``)
   * - DP-1
     - A draining slice's write-backs hold their memory trackers for a round trip of 150 to 300 cycles each.
       With 32 reserved trackers per downstream port they are carried at about 0.55 lines per cycle over the
       four ports (0.43 at 300 cycles), of which the slice's write-throughs take 0.24, so under full miss
       traffic from the other slices the 16,384 write-backs of a dirty slice take about 53,000 cycles.
     - high
     - The reservation becomes programmable, sized by Little's law for the walk and the write-throughs at the
       worst memory latency, 96 trackers per port by default, with one grant in three for the draining
       slice's write-backs (``DRAIN_RESERVE`` and ``DRAIN_SHARE`` in ``MEMPORT_CTRL``). The reservation
       caps the trackers that other slices' writes hold, whatever number the drain itself uses.
     - top-level tests ``drain_full_miss_background`` and ``dp1_drain_full_miss_max_latency`` (a fully
       dirty reduced slice drained while the other slices miss, memory at 300 cycles), and the reservation
       case of ``unit-mem_port``, in which other slices' writes stop at 160 trackers of a port whose B
       responses are held
   * - DP-2
     - W1 writes line X of a draining bucket and misses, and its write-through waits in the write-back
       buffer. An atomic to X misses and its fetch waits behind the write-through. W3 writes X after the
       atomic's ordering point and merges into the waiting write-through, so memory receives W3 before the
       atomic reads the line and W3 is lost.
     - high
     - A waiting write-through takes merges only while no fetching miss of its line waits behind it, and
       later writes join that miss entry in order. In the RTL the case cannot arise in this form, because a
       fetching miss whose line waits in the write-back buffer replays rather than taking a miss entry, and
       W3 then replays behind it in the replay table (DR-1), so W3 reaches stage 4 only after the atomic.
       This was found by reading the RTL.
     - top-level tests ``dp2_write_atomic_write`` and ``dp2_write_read_write`` (the sequence with the memory
       write channel stalled, and with a read in the atomic's place; read data and memory image checked),
       ``dp2_ordered_atomic_overlap`` and ``dp2_ordered_read_overlap`` (W3 overwrites part of the atomic's
       bytes on its port and ID, so that a W3 applied ahead of the atomic shows in memory), ``unit-tag_pipe``
       (the read and the later write of the line held at stage 4 while the write-through waits, the read
       passing first) and ``unit-wbb`` (a merged entry not read out before its bytes are written)
   * - DP-3
     - A bucket-mask walk passes a group's reserve row, then a fill in a member set not yet walked moves a
       dirty line of the walked bucket into the row as a victim. The set's slot does not find it and the
       bucket flips with the line left behind.
     - high
     - The walk unit of SR-1 (a fellow group's four sets and reserve row walked as one unit, with no moves
       inside it meanwhile), which each of the two walks of a drain keeps.
     - ``make model`` (``handoff``, ``FIX_WALK_UNIT``), top-level tests ``sr1_walk_unit_reserve_move`` (whole
       slice walks) and ``dp3_mask_walk_reserve_moves`` (the bucket-mask walks of a move)
   * - DP-4
     - Eight ports read and write one hot line of a draining bucket after the walk has invalidated it. Every
       read waits for the line's last write-through and then for its own fetch, two round trips per round of
       targets, so queued requests wait over 2,000 cycles. In uniform traffic the draining slice's reads
       need about 60 miss entries of its 48.
     - medium
     - Lines stay valid until the invalidating walk (DP-5), so reads of a draining bucket hit through most of
       the drain. The memory port issues a line's write-throughs one after another on the line's AWID
       without waiting. A miss entry that leaves its line out reopens for the requests that wait for it,
       including those that may not allocate and arrive while it answers, so it serves later rounds from its
       fill buffer without a new fetch.
     - top-level tests ``sr5_busy_line_drain``, ``drain_hot_line_atomics`` and ``hold_busy_bucket_return``
       (completion bound), ``make model`` (``drain_line``, ``FIX_DP4``), ``dp4_hot_line_one_fetch`` (one fetch
       of a hot line of a draining bucket under steady reads)
   * - DP-5
     - With write-through-and-invalidate and one clean and invalidate walk, every read of a draining slice
       misses for the whole drain, each miss takes 300 to 430 cycles, and through per-ID response order
       every port waits for them. Throughput during the drain was 24% of steady against 60%.
     - high
     - Two walks per drain, a clean and then a clean and invalidate, each with its write-back fence, and
       the bucket held only after the second. A draining write or atomic that hits, in a normal way or a
       reserve entry, merges, is written through and leaves the line valid and clean. A partial write to a
       dirty line and an atomic take one data-array command that changes the line and reads the result out
       to the write-back buffer. This departs from the requirements' write-through-and-invalidate mechanism
       and keeps their invariants.
     - ``make model`` (``handoff``, ``FIX_INV_PASS``), top-level tests ``drain_invalidating_walk``,
       ``drain_write_update_hits`` and ``drain_merge_through_hits``, ``unit-reconfig`` (walk order of every
       sequence), ``unit-tag_pipe`` (draining write hits), ``unit-data_array`` (merges and atomics that write
       through), target 3 in ``perf_drain_under_traffic`` and ``reconfig_under_traffic``
       (both known failures: the drain time is missed at full size and the throughput on the reduced build)
   * - DP-6
     - A fully dirty slice is drained with one walk command per walker slot. The slice choice fixes byte
       address bits [17:14] of the lines of one set within a 4 MiB window, so with the port taken from
       [7:6] XOR [17:16] every way of a set, and of its fellow group, leaves on one downstream port. The
       memory port takes a slice's writes on one port at most once in three cycles, so the walker slots
       stop at their cap of 24 entries and the write-backs leave at about 0.45 lines per cycle.
     - high
     - The downstream port is byte address [7:6] XOR [19:18], bits that the slice choice leaves free, so the
       write-backs of a slot spread over the four ports.
     - target 3 in ``perf_drain_under_traffic`` (drain time of the reduced build), ``unit-wbb``,
       ``unit-mshr``, ``unit-slice`` and ``unit-mem_port`` (every request on its line's port)
   * - DR-40
     - One port holds ``rready`` low while it has many read hits in one slice. Its lines fill the slice's
       eight read response slots, which every port shares, and the tag pipeline stops passing read hits for
       want of a slot, so reads of the same slice to every other port wait until the stalled port drains.
       The specification says that responses of different ports do not wait for each other.
     - medium
     - Specification changed. The slice has 16 read response slots. Each port owns one and shares the other
       eight, and a read or atomic hit passes stage 4 only while its port has a slot in reserve for it, so a
       stalled port fills at most nine and every other port keeps its own.
     - ``unit-slice`` (one port's crossbar room held low with 14 of its reads in the slice, reads of the other
       seven ports answered one at a time and together), top-level test ``rsp_port_isolation``
   * - DR-41
     - Eight ports write and read one line while other lines of its set push it into reserve storage. Each
       indirect hit queues a swap of the line, the queue fills with swaps of it, and requests stop entering. A
       swap that went back to its queue still counted as a change of its line, so the next swap of the line,
       two cycles behind, went back on it, and so on around the queue. The swaps also waited for the line's
       requests in the replay table, which the full queue kept out. The slice stopped answering.
     - high
     - A swap holds back the later operations of its line only when it moves the line, and it does not wait
       for requests of its line in the replay table. The tag pipeline checker bounds the swaps sent back in a
       row outside a walked unit.
     - ``unit-slice`` (hot line in reserve storage), top-level test ``busy_line_writes``
   * - DR-42
     - A stream of installing misses keeps one set busy during a clean walk. A request of the set's fellow
       group waits in the replay table and is granted in the slot right behind a fill of the group. The
       fill writes the reserve row at stage 5 while the request is at stage 4, so the request replays on
       the stale row. Fills of the set keep coming back, and the request took the slot behind one again at
       each try until it completed 2,042 cycles after its handshake against a bound of 2,024.
     - medium
     - The replay table is not granted in the cycle after a fill of the request's fellow group, and
       another source takes that slot.
     - top-level test ``walk_busy_set_bound`` (completion bound on every request of the busy set during the
       walk)

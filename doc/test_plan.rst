Test plan
=========

The block is verified at two levels. The hardest units have SystemVerilog testbenches of their own, each with
an independent model of its unit written from the unit's contract. The whole block is run in a C++ harness
against a transaction-level reference model written from the interface specification. Every bound checker in
``rtl/check/`` is active in both. The Murphi models of the bucket handoff, the slice pipeline and one hot line
of a draining bucket are run by ``make model``.

Unit testbenches
----------------

``make unit`` runs them. Each ends with ``PASS <n> checks`` only when every check passed, and has a cycle
watchdog.

.. list-table::
   :header-rows: 1

   * - target
     - unit
     - what is checked
   * - ``unit-ingress``
     - ``idl_ingress``
     - INCR, WRAP, narrow, unaligned, FIXED and illegal bursts, every rule of the atomic legality table, legal
       atomics forwarded with their descriptor and container bytes and answered from a slice model that runs
       the atomic model, line split order and masks, R data and order per ID, B per ID, read buffer slot
       reuse, reset in mid-traffic with an access in the first cycle after it
   * - ``unit-bucket_map``
     - ``idl_bucket_map``, ``idl_xbar_req``, ``idl_xbar_rsp``
     - every in-flight counter against its own count every cycle (12 increment and 16 decrement sources),
       reset mapping, routing to the slice the table names, order per port and slice pair, no head-of-line
       blocking between slices, at 16 and 2 slices. Random drains, holds and flips under traffic with the
       hold queues in place: table, mask and hold-bound counts against the model, order per port and
       bucket, no request at a new slice while one of its bucket is left in another, a full hold queue
       stalling only ports whose next request is for it, lookups answered one cycle late from the table of
       the lookup cycle, the room that each slice sees per port with its response register, a slice's
       responses to other ports flowing while one port's ready stays low, requests after a flip waiting at
       their lookup and counted when they get their route, a flipped bucket under lookups from every port
       in every cycle while its queue stays full, a full flipped hold queue draining in turns with seven
       ports that keep its new slice busy, and the cases ``dr6_hold_departure_count``,
       ``sr2_mask_until_flip`` and ``sr3_hold_bound_in_crossbar`` at unit level
   * - ``unit-mem_port``
     - ``idl_mem_port``
     - 16 slices by 4 ports with reads and writes on queues of their own, same-line collisions, 150 to 300
       cycles of memory latency, backpressure on every channel, reads answered in any order and writes in
       order per AWID, injected errors, the same-line rules and the AWID of every write against the order
       of acceptance, unique ARIDs, drain share, error log, memory against the testbench's image after
       every phase, and directed cases: a read behind a write whose B is held while the same slice's read
       and write and another slice's read of other lines go down, a write behind a read whose data is held
       while a write of another line goes down, three writes of one line outstanding at once on one AWID,
       two write-backs of one line (the second partial) and a read of it behind a write channel that holds
       the first one's data, the drain reservation at 96 and above its cap, with every B of the port
       held, and all 256 trackers open to every slice when no slice drains or the drain share is off
   * - ``unit-regs``
     - ``idl_regs``, ``idl_regs_status``
     - every register against a model of the specification: reset values, every writable bit under PSTRB,
       W1C, PSLVERR on every offset of the 4 KiB space, command strobes and refused encodings, the period
       restart of every ``REMAP_PERIOD`` write with a strobe, walk status,
       counters, first-error log and overflow, each interrupt cause asserting and clearing ``irq``
   * - ``unit-tag_pipe``
     - ``idl_tag_pipe``
     - hit, miss, merge, replay, victim way, PLRU bits and issued commands against a reference tag model,
       back-to-back same-set and same-line traffic, full MSHR and write-back buffer, masks changed and
       emptied, fills, ECC re-runs, draining write hits and misses, later write-throughs merged into a
       waiting entry, walker slots under traffic with their write-backs, filters, replays and unit lock,
       walker slots over fully dirty sets while draining writes wait for entries (the writes must be given
       entries that the waiting slot still lacks, and an entry freed on the writes' turn must go to the
       oldest waiting write), walker slots beside a line locked while the data array stands still (the
       reserve rows and the set slots that do not cover the line pass at once, the set slot of the line
       waits for the lock), each passing slot's one walk command and all its write-back entries in one cycle,
       walker slots at their cap of 24 entries with the memory port stopped (the fourth slot waits although
       the buffer has room, and draining writes of other lines still find entries), and review row DP-2 with
       the memory port stopped (a read of a line whose write-through waits must wait, and a later write of
       the line neither merges into that entry nor passes the read)
   * - ``unit-mshr``
     - ``idl_mshr``
     - merges, full-line writes without fetch, fetch held behind a write-back entry, downstream errors, all
       entries busy, answers and retirements in order, atomics computed in the fill buffer against the atomic
       model (old line answered, changed line filled and read by merged reads, written through when not
       installed, SLVERR on a failed fetch), entries reopened for waiting requests after a fill that left
       the line out (reads, writes and an atomic on the buffer an atomic round left, a round closed by a
       refused request, an empty round freeing its entry)
   * - ``unit-wbb``
     - ``idl_wbb``
     - per-port order, a stalled port not blocking the others, data from the allocation and from the array,
       status until the memory port takes an entry, later write-throughs merged into the youngest waiting
       entry of their line after a claim, data from the array with partial strobes, walker slots taking up
       to 16 entries in one cycle (the k-th line in the k-th free entry, queued in way order), the count of
       entries that walker slots hold, and the write-back event at each line's arrival
   * - ``unit-data_array``
     - ``idl_data_array``
     - reads, writes, merges, atomics, evictions, and moves and swaps inside and between banks against a
       reference memory, single-bit correction, double-bit detection in clean and dirty merges and atomics
       (replay in a clean line, SLVERR in a dirty line when the atomic's own words are bad, poison kept in the
       other words), poison, credits, atomics to one line in order, atomics to alternating banks starting
       every cycle, swaps right behind atomics to either of their lines, merges and atomics that send their
       changed line to the write-back buffer (the whole line, or the written bytes of a clean line, no byte
       after a clean-line ECC replay, poison next to a bad word, evictions sent ahead of an older atomic's
       line), the ECC code for every single-bit flip, walk commands of sets and reserve rows expanded in both
       banks into evictions, followed at once by fills, writes, merges and moves to the ways they free (each
       eviction carries the line from before them), with the ECC event of each walk read naming its line
   * - ``unit-atomic``
     - ``idl_atomic``
     - every operation, size, endianness and aligned offset in the line against an integer model written
       from the AXI5 rules, operands at the carry and sign boundaries, matching and failing compares, a new
       operation every cycle with results in order at the fixed latency, reset with operations in flight
   * - ``unit-slice``
     - ``idl_slice``
     - the slice's units together: read data, write acknowledgements, retirements, events, clamped outputs
       while not powered (from the first cycle of a power cycle of a slice holding clean lines, after
       which a read offered while off is taken the cycle after the tags are ready and no line hits), walks through the control port with their filters, steal rate and write-back
       fence, draining writes and reads (every written line stays and hits), a walker slot against a full write-back buffer and a stream of
       write-throughs, retirement marks, idle. Indirect hits back to back that fill the swap queue (every
       one counted as SWAP and a direct hit when read again), a bucket-mask walk beside a miss entry of
       another bucket that stays open for the whole walk (the walk ends within the bound of the
       specification), and a fully dirty reserve row against a full write-back buffer and a stream of
       write-throughs (its slot claims entries and the walk ends), and one port's crossbar room held low with 14 of its read hits in the slice while the other
       seven ports read other lines, each within 60 cycles. One line in reserve storage takes a partial write
       or read every cycle while its set pushes it back into reserve storage, in six bursts of 96 requests,
       each answered within 3,000 cycles. A reopened miss round of a line whose fill does not install meets
       a write that may allocate ahead of its members, and must close and serve every request. A lock-free
       partial write or atomic on a dirty line of a draining bucket is followed, after zero to seven reads,
       by a locked one on the now clean line, and each request retires once with the line's data as the
       atomic model gives it
   * - ``unit-reconfig``
     - ``idl_reconfig``
     - against models of the bucket map (random flip delay, four hold queues), the slices (walks, miss entry
       marks, idle, tag initialization) and the power controllers (random accept delay and deny): usage
       counts per period, period restarts in the middle, first and last cycle of a period (counts dropped,
       no decision for the cut period), policy decisions at exact thresholds and ties, step order of every power-down,
       power-up, return and move, flip targets, accepted and refused commands and walks, Q-channel
       handshakes, interrupt causes, at 16 and 2 slices
   * - ``unit-rsv_store``
     - ``idl_rsv_store``, ``idl_rsv_store_walk``
     - every reserve-row outcome against a model of the normal sets and reserve rows: direct and indirect
       hits, swap into an invalid way and with a dirty victim, a line left in reserve storage by an empty
       mask, victim moves to the lowest free entry, the LRU entry of a full row freed with its write-back,
       reserve storage switched off and on under traffic with indirect hits while off, swaps replaying under
       the walk unit lock and install victims leaving the cache under it, moves and fill steps replaying
       behind a write of their group, walker slots with filters, drops, dirty entries cleaned by draining
       writes; the reserve-row walk filter
       by range (both ends, empty ranges), bucket mask and reserve disable against its own bucket fold, and
       the slot's write-back counts per bank and its room in the write-back buffer and bank queues

Top-level tests
---------------

``make top-tests`` runs them on three builds. The performance targets run on the full-size build. Tests whose
point needs 16 slices run on the 16-slice reduced build (64 sets per slice): the policy, the many power
rounds, the return of a slice's home buckets after its power-up (``power_down_up``, ``deny_then_return``,
``access_after_flip``), the response path of every slice under load, the downstream outstanding count of
``dr11``, a fully dirty slice draining while the 15 others miss at their full rate, and the known failures
whose figures were measured there. ``registers``, ``dp2_write_atomic_write``, ``dp2_write_read_write``,
``sr3_hold_bound_in_crossbar``, ``write_in_flip_cycle`` and ``walk_refused_busy`` name slices or moves that
the four-slice build does not have. The four-slice build (four slices of 64 sets, every unit present and the
256 buckets over the four slices, bucket b in slice b mod 4 after reset) simulates three to four times as many
cycles per CPU second, and every other test runs there once it has passed on it. ``walk_busy_set_bound``,
``dr4_walker_wbb_reserve``, ``drain_hot_line_reads``, ``dr1_replay_reentry_ecc``,
``fw_walk_races_power_down``, ``sr1_walk_unit_reserve_move``, ``random_reserve``, ``walk_clean_range``,
``walk_clean_inv_range`` and ``walk_bucket_mask`` have not yet been run there and stay on the 16-slice build.
``power_down_full_reserve`` stays there too, because with the traffic of eight ports on four slices a read
during the power-down waited 2,084 cycles, beyond the completion bound of the specification's earlier form.
A test registers the build it needs (``IDL_TEST`` with ``true``, ``false`` or ``any``), and a
test that names slices takes the slice of the same order in the build it runs on (``scaled_slice``). Every read's data and response, every write response and the final memory image are checked
against the reference model, and every transaction against the completion bound. Every test starts from a
random state of every flop and RAM.

A test ends at its first failed check. A figure does not end it: a target of the requirements
(``throughput``, ``hit_latency``, ``indirect_hit_latency``, ``conflict_relief``, and ``drain_time``,
``drain_wait`` and ``drain_throughput`` of the drain tests) or the completion bound (``completion_bound``). A
missed figure prints a ``MISS`` line with the test, the figure and its values, and the test goes on. For the
completion bound that line is printed at the first transaction past it, and the end of the test gives how many
completed past it and the worst excess. A test whose checks all passed and that missed a figure ends with a
``MISSED`` line naming every figure it missed, and with exit status 3. The completion bound does not stop a
hang. Every wait of a test has a limit of its own that fails it, a watchdog fails any test at 2,000,000 cycles,
and the runner stops a test at its CPU-time limit. Each line of ``dv/known_failures.txt`` names a test, one
figure that it misses and the reason. The runner (``dv/run_top_tests.sh``, for ``make top-tests`` and ``make
coverage``) counts a test as a known failure only when it ended with status 3 and every figure that it missed
is listed for it. A failed check, a crash, a missing result line or a limit fails the run, of a listed test
too, and ``make top-four-NAME`` fails on a missed figure as well.

Each slice's Q-channel is answered by a power controller model that accepts or denies each request after a
random delay, with the deny rate and the delays set per test. It fails a test when ``qreqn`` rises before the
request was answered, falls again in Q_EXIT or Q_CONTINUE, when ``qactive`` is low in Q_RUN or high in
Q_STOPPED (after eight cycles of synchronization), and when a ``BUCKET_TABLE`` readback maps a bucket to a slice
whose ``qreqn`` has been low for more than four cycles. The reconfiguration and walk tests end by reading every
written line back, running a clean walk of every slice in service and comparing the downstream image with the
model. After a walk, memory must hold the latest data of every covered line that was not written since the
walk started, and serialized reads, counted in ``EVENT[s][MISS]``, must hit after a clean and miss after a
clean and invalidate.
The reference model applies the ordering table of the specification. A read may return, per byte, the value of
any write not yet ordered before it. Once a read's last R beat has arrived, a read of the same line whose
address handshake comes later, and a later read of the same port and ID whenever it starts, must show every
write that the earlier read was seen to return, whole or behind a write that may follow it. The completion bound is checked in the cycle each transaction completes, and a
transaction still open is checked every 64 cycles. Its counts of open lines and line accesses take every
transaction accepted in the same cycle, and every one completed in it, as open. It counts from the address handshake (the last W beat of
a write), or from the end of tag initialization after a reset, taken as the cycle after the last
``SLICE_STATUS`` read that did not show it.

Each downstream memory model answers after 150 to 300 cycles and asserts each ready at least one cycle in two.
A write takes effect when the model answers it, and only the oldest write of an AWID can be answered, so the
writes of one ID are applied and answered in the order of their W beats. Writes of different IDs and all reads
are answered in random order. The model fails a test on a read whose ARID an outstanding read holds, a read
of a line while an older write of that line has no B, a write of a line while an older read of it has not had
its data, two writes of a line outstanding on different AWIDs, more than 256 reads or 256 writes outstanding
on a port, a W beat ahead of its address, and a W beat
that strobes a byte with a value the reference model never knew for that byte of its line (a beat taken under
another write's address). The check that every write carries the AWID of its line is off by default and is
applied by ``memport_awid_of_line``. Because writes take effect only when answered, a comparison of the
downstream image first waits until memory has answered every write whose data it had taken. A walk ends
once the memory port has taken its write-backs, which the port may still hold, so the lines a walk wrote
are counted, and the final image is compared, only after every memory model has been idle for 32 cycles. A write
without every strobe is accepted only as a write-through that the specification names: of a bucket that a
command drained (every bucket once the policy was enabled), of a line written by a partition whose allocation
mask was empty at some time, or of a line whose fetch was answered with an error. It may strobe only bytes
that an upstream write wrote. ``mem_model_same_id_order`` runs a memory model alone with same-ID writes and
reads, and ``mem_model_line_write_order`` with pairs of writes of one line on its AWID, outstanding together
with random latencies, which must be applied and answered in order. ``mem_model_checks_reject`` gives the
memory model a trace that breaks each of its rules next to the legal one, and ``harness_checks_reject`` gives
the model and harness a stale read and a write-back missing a strobe, each of which must be rejected, and a
completion at the bound and one cycle past it, which must count no excess and one cycle of excess.

Data errors are injected as bit flips in the stored codewords. The testbench module ``idl_tb_ecc_inject``
(``dv/tb/``) is bound into every data array and exports the DPI function ``idl_inject_error``, which flips bits
of one line through the ``flip_bits`` function of the bank's RAM model. A flip stays until the line is written
again and travels with a move. The unit testbench of the data array uses the same module.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``smoke``, ``random``
     - single accesses, then random traffic from eight ports with backpressure on every channel, legal and
       illegal atomics among it
   * - ``bursts``, ``illegal``, ``exclusive``
     - burst shapes, SLVERR cases, exclusive accesses
   * - ``atomics``
     - every atomic operation, size and endianness on cached lines, then illegal atomics
   * - ``mem_errors``
     - downstream read and write errors
   * - ``registers``, ``registers_reconfig``
     - the register map through the C header: reset values, read-write fields, PSLVERR, the error log, and
       each interrupt cause asserting and clearing ``irq`` (``registers_reconfig`` takes the controller's
       causes and is a known failure until the controller is built)
   * - ``reset``, ``rand_init``
     - global reset in mid-traffic with an access in the first cycle after it, random start state
   * - ``reset_idle_first_cycle``
     - global reset of 16 and of 2 cycles with the block idle, and a read and a write on every port offered
       in the first cycle after it, each taken in that cycle
   * - ``slice_power_cycle_alone``
     - a power-down and power-up of one slice with no other traffic, with reads and writes of its home
       buckets' lines on every port in each of the 16 cycles after ``qacceptn`` rises, and on the first two
       buckets to return as soon as a table poll shows them back
   * - ``hitclass``, ``hitclass_normal``
     - exact hit class and miss count on serialized traffic, partition masks changed and emptied
   * - ``hitclass_reserve_lru``
     - exact hit class, counters and lines written to memory on serialized traffic over one fellow group in
       each of two slices: one set filled, then 20 more of its lines pushed through it so that the reserve
       row fills in entry order and overflows, indirect hits, the other three sets pushing victims into the
       full row, then random accesses over 76 lines of each group; at least 16 lines leave a full row
   * - ``atomic_reserve``
     - atomics on every access that meets a line in reserve storage, on serialized traffic: indirect hit,
       returned value, exact classes and counters
   * - ``rsv_enable_classes``
     - a slice's ``RSV_ENABLE`` bit cleared and set again between runs of serialized traffic, with a reserve
       disable walk in between: exact classes and counters against the tag model, indirect hits while off
   * - ``dr1``, ``dr2``, ``dr3``, ``dr11``, ``dr12``
     - the design review cases of the same names
   * - ``dr2_atomic_behind_writeback``
     - DR-2 with an AtomicLoad and an AtomicStore ADD in place of the partial write: the returned value, no
       fetch of the line before its write-back, and the sum in memory
   * - ``dr5_return_evictions``
     - DR-5 on a return: with the memory write channel stalled and slow walks, fills of other buckets push
       the returning bucket's dirty lines out of its host, and reads follow the flip; no fetch of a line
       before its write-back, and the dirty data read back
   * - ``dr7_drain_write_clean_uncorrectable``
     - DR-7 under a drain: partial writes beside and over an uncorrectable word of a clean line of a
       draining bucket, and an AtomicLoad beside one; memory's copy without poison or the bad word,
       ``ECC_UNCORR`` counting the two merge reads, and clean reads afterwards
   * - ``dr12_counts_under_moves``
     - DR-12 at the top: eight ports keep 16 transactions each on 24 lines of one bucket while it moves three
       times in succession; every move finishes, reads and the final image against the model, and the
       completion bound
   * - ``dp3_mask_walk_reserve_moves``
     - DP-3 on the bucket-mask walks of a move: 14 dirty lines of the bucket in each set of one fellow
       group, misses of other buckets into those sets during the move, memory after it, and every read
       missing in the old slice after the bucket is written elsewhere and moved back
   * - ``dr13_wbb_turns``
     - DR-13 on the four-slice build: a slice full of dirty lines powers down while eight ports send half
       writes, most of them partial, to its lines, to uncached lines of its buckets and to other slices;
       completion bound on every transaction and memory after the drain
   * - ``dr1_replay_reentry_ecc``
     - a partial write to a clean line with an uncorrectable word that it does not cover, sent back by its ECC
       result to run as a miss, then a read issued 0 to 15 cycles after its B or a same-ID write to its bytes
       issued 0 to 27 cycles after it, one line per case: data, ``ECC_UNCORR`` counting the one bad read, and
       the final image
   * - ``ecc_single``, ``ecc_double_read``, ``ecc_single_merge``
     - corrected and uncorrectable data on reads and merges, counters, log, interrupt
   * - ``ecc_clean_partial_write``, ``ecc_dirty_partial_write``, ``ecc_dirty_covering_write``,
       ``ecc_evict_poison``
     - writes meeting uncorrectable words in clean and dirty lines, poison on write-back
   * - ``ecc_lock_victim_address``, ``ecc_lock_victim_fill_early``, ``ecc_lock_victim_fill_late``,
       ``ecc_lock_victim_write``
     - a locked line offered as the only victim of a fill, swept in single cycles in four parts that run side
       by side: the fill waits for the ECC result, then gives up and completes without install
   * - ``ecc_evict_log``
     - the error log of an evicted line
   * - ``rsp_port_isolation``
     - one port's R channel stalled while lines for it arrive from every slice, the other ports' read hits in
       the same slices within the port isolation bound
   * - ``busy_line_writes``
     - eight ports writing one line under other traffic, with the completion bound on every transaction
   * - ``ecc_atomic``, ``ecc_atomic_credits``
     - atomics meeting an uncorrectable word in a clean line (performed on memory's copy) and in a dirty line
       (SLVERR, nothing changed), and more clean-line replays on one slice than it has read credits
   * - ``ecc_reserve_move``
     - errors and poison carried by a line moved into reserve storage and swapped back
   * - ``throughput``
     - sustained-throughput target, full size
   * - ``hit_latency``
     - unloaded direct-hit and indirect-hit latency targets, full size
   * - ``power_down_up``, ``power_cycle_many``
     - power-down and power-up under traffic from eight ports, the flip target, sequence status, service,
       power state and return order, the home rule at the end; repeated across slices with random accept
       delays and denies and several slices off at once
   * - ``hold_busy_bucket_return``
     - a power-up while eight ports keep writing one line of the first returning bucket; every return
       finishes under the traffic, because requests after the flip wait at their lookup
   * - ``policy_skew``
     - usage counters and the policy: cold slices powered down least used first down to MIN_LIVE, then hot
       hosts bring the off slices back lowest first
   * - ``remap_restart``
     - a ``REMAP_PERIOD`` write under traffic restarts the period: the current counts drop, ``USAGE_LAST``
       keeps its zeros, and the next period end follows one new length after the write, also for a write in
       the middle of a period
   * - ``fw_move``, ``move_rejected``, ``dr8_move_races_power_down``
     - firmware moves under traffic, moves to the same slice, of a moving bucket, during another sequence and
       to a slice out of service or in power-up, refused power commands, a command without all strobes
   * - ``write_in_flip_cycle``, ``read_after_write_through``, ``access_after_flip``, ``deny_then_return``,
       ``power_down_atomic_in_mshr``
     - the corner cases of the requirements on flips, write-throughs, a Q-channel deny and an atomic in a miss
       entry at the start of a power-down
   * - ``dr5_walk_fence``, ``dr6_hold_departure_count``, ``sr2_mask_until_flip``, ``sr3_hold_bound_in_crossbar``
     - the handoff counterexamples: no fetch reaches memory before the walk's write-back, moves in succession
       with requests in the hold queue, requests delayed behind a backed-up slice input before and after the hold
   * - ``dr3_atomic_drain``
     - an atomic and reads merged into one miss entry while the bucket starts draining, and a second atomic
       to the line that misses without install, checked against the reference model
   * - ``drain_fill_mask_race``, ``dr3_nonfill_targets``, ``drain_double_error``, ``dr4_walker_wbb_reserve``
     - the pipeline counterexamples under a drain, a drain over double-bit errors in a clean and a dirty line,
       walker slots against a full write-back buffer (the reserve-row part needs reserve storage)
   * - ``sr5_busy_line_drain``
     - eight ports writing one line every 20 cycles through a power-down and power-up
   * - ``drain_hot_line_reads``, ``drain_hot_line_atomics``
     - eight ports keeping seven reads of one line outstanding each, in the second test with an AtomicLoad to
       each port's own word now and then, into the first 1,200 cycles of a power-down walk with memory
       answering in 300 cycles: completion bound on every transaction, read data and atomic results against
       the reference model, and the line in memory after the power-down. Requests held through the flip are
       served by the bucket's new slice, which keeps an atomic's result dirty, so the atomics test cleans that
       slice before it compares memory
   * - ``drain_write_update_hits``
     - during the cleaning walk of a move, a full-line write to a dirty line and a partial write to a clean
       line of the draining bucket, each followed by a read: every access hits in the old slice, reads return
       the writes, memory holds them after the move
   * - ``drain_merge_through_hits``
     - sixteen lines of the moved bucket in one set, four of them in the reserve row, and during the cleaning
       walk a partial write, a read, an AtomicLoad ADD and a read to three lines in normal ways and two in
       reserve entries, dirty and clean: every access hits in the old slice, reads and atomics return the
       latest data, memory holds it after the move
   * - ``dp4_hot_line_one_fetch``
     - eight ports keeping four reads each outstanding of one uncached line of a draining bucket for 1,500
       cycles with memory answering in 300: memory sees exactly one read of the line in that time, every read
       completes within the bound
   * - ``drain_invalidating_walk``
     - the handoff counterexample without the invalidating walk: lines cached in slice 0, the bucket moved to
       slice 1, written there and moved back, after which every read misses in slice 0
   * - ``reset_mid_power_down``, ``reset_mid_power_up``
     - global reset at each step of a power sequence, with an access in the first cycle after it
   * - ``walk_clean_range``, ``walk_clean_inv_range``, ``walk_bucket_mask``, ``walk_whole_slice``
     - walks by range, bucket mask and whole slice, without and with traffic: lines written, WRITEBACK,
       memory image, hits and misses afterwards, a second walk that writes nothing, the steal rate
   * - ``fw_walk_races_power_down``
     - a firmware walk at STEAL 15 started just before a power-down of its slice, the return of buckets out
       of the slice it walks and a firmware move out of it, under light traffic: no bucket HELD or flipped
       while the firmware walk runs, WALK_DONE with memory holding the walked lines, then RECONFIG_DONE, and
       no WALK_DONE or ``WALK_STATUS`` bit from the sequence's own walk
   * - ``walk_refused_busy``
     - walk starts refused on a busy slice, with OP 0, during a sequence and out of service, walks of two
       slices at once
   * - ``atomic_ecc_lock_walk``
     - AtomicLoad ADD to clean lines, half with an uncorrectable word that the atomic does not touch, issued
       in the walker's set order during clean-and-invalidate walks from eight start offsets: responses,
       poison-free write-backs, memory after each walk and the final image
   * - ``perf_drain_under_traffic``
     - the reconfiguration target on the reduced build, with the drain budget scaled by sets per slice plus
       2,000 cycles
   * - ``reconfig_under_traffic``
     - reconfiguration-under-traffic target, full size, with a slice whose 12 normal ways and four reserve
       ways of every set hold dirty lines, which a read of all 16,384 lines without a miss or a write-back
       confirms before the drain
   * - ``random_reserve``
     - random bursts of every shape with backpressure over lines packed into a few fellow groups of four
       slices, with reserve storage as reset leaves it
   * - ``sr1_walk_unit_reserve_move``
     - swaps and victim moves between the normal sets and the reserve row of a group while a
       clean-and-invalidate walk passes it, first a firmware walk and then a power-down; memory holds every
       line not written during the walk, untouched lines miss after it, and a clean walk then writes back no
       more lines than were written during it
   * - ``rsv_enable_under_traffic``, ``rsv_disable_under_traffic``
     - ``RSV_ENABLE`` set and cleared per slice under traffic on eight ports: no victim moves and no indirect
       hit while off from reset, both once on, indirect hits on the lines left in reserve rows until the
       reserve disable walk and none after it, then clean walks and the memory image
   * - ``drain_full_miss_background``
     - review row DP-1: a power-down of a fully dirty slice while the other 15 slices miss at the rate their
       miss entries allow (eight ports keeping 64 four-line reads and writes of new lines outstanding each)
       with memory answering at its 300-cycle maximum; the drain against the scaled target 3 budget and the
       memory image
   * - ``dp2_write_atomic_write``, ``dp2_write_read_write``
     - review row DP-2: on a draining bucket with the memory write channel stalled, a write miss of line X,
       then an AtomicStore ADD (or a read) of X whose fetch waits behind the write-through, then a write of
       X on the first write's ID; read data, memory's copy of X and the model
   * - ``dp1_drain_full_miss_max_latency``
     - review row DP-1 with half of the background misses whole-line writes, whose dirty victims compete with
       the drain for the write channels: the drain against the scaled target 3 budget, the memory image, and
       the other slices' fetches in flight, which must average at least half of their miss entries
   * - ``dp2_ordered_atomic_overlap``, ``dp2_ordered_read_overlap``
     - review row DP-2 with the third write on the atomic's (or read's) port and ID and overlapping the
       atomic's bytes, so that memory must end with the first write, the atomic's sum and the third write in
       that order; read data, memory's copy of X and the model
   * - ``memport_awid_of_line``
     - evictions, draining write-throughs and clean-walk write-backs, each on the AWID of its line
   * - ``rsp_port_stall_reads``
     - one port holding ``rready`` low with 64 reads of one slice outstanding while the other seven ports read
       hits, misses and the same lines in that slice; every read of the other ports within the completion
       bound
   * - ``walk_busy_set_bound``
     - a clean walk of a slice while four ports keep misses to new lines of one set installing; the
       specification states no bound for a walk, so the walk is held to the scaled target 3 drain budget
   * - ``power_down_full_reserve``
     - power-down under traffic of a slice whose normal and reserve storage hold only dirty lines, then the
       memory image; the drain time is printed and is compared with target 3 only on the full-size build
   * - ``fill_class_behind_read``, ``fill_class_behind_write``, ``fill_class_behind_no_alloc``
     - a read miss of a line (memory latency fixed at 200 cycles), then a second read or partial write of the
       line, or one of a partition with an empty allocation mask, swept over the cycles around the fill:
       the hit class and counters of each pair, the fetches, and for a write counted as a direct hit that its
       B comes after the line's data returned
   * - ``fill_class_behind_draining``
     - the same sweep on a bucket that is draining, moved back and forth between two slices to spread the
       probes over the fill window; a probe that the end of the drain overtook is checked against the counts
       of both slices
   * - ``fill_class_behind_install``
     - a read miss, then three reads and a partial write of the line from four ports, swept over the cycles
       around the install: class counts, other counters against the tag model, one fetch, no memory write,
       and misses that never grow with the offset
   * - ``fill_victim_class_behind_install``, ``fill_victim_tags_behind_install``
     - a read miss into a full set whose install moves a victim to reserve storage, with a read or partial
       write of that victim behind it; counters against the tag model in either legal order, then the tags.
       EVICT and MOVE of a pair are the soft check ``pair_evict_move`` in the first and left out of the match
       in the second. The soft check ``victim_order`` requires that no request passes before the install at
       a later offset than one that passed after it. A serialized read that the tag model does not predict is
       the soft check ``serial_class``, and ends the sweep there, because the model no longer follows the
       tags; the final image is still compared
   * - ``dp4_probe_joins_round``
     - review row DP-4: a line that cannot install (a partition with an empty allocation mask, then a draining
       bucket) is answered in rounds by one miss entry, and a read and a write that reach it while it answers
       join a next round: one fetch of the line and one whole-line write-through
   * - ``ecc_clean_partial_write_data``
     - word 0 of a clean line made uncorrectable and wholly covered by the first of two partial writes on
       one port; reads right after the writes, after they settle and after the line is pushed out, memory's
       copy after the eviction and the final image, each byte against the model
   * - ``reopened_round_refused_write``
     - rounds of a fill that does not install, with a request that cannot join: partitions 1 and 2 with
       empty masks, eight ports sending 60% writes (whole lines, halves, words and two-line bursts) in
       partitions 0 to 2 to three pairs of lines of two buckets, memory answering in 2 to 40 cycles; 96
       rounds of 300 transactions on fresh lines over eight seeds, each round run to completion, with the
       completion bound, read data against the model and the final image. A failed round is counted and
       followed by a global reset, and the test fails if any round failed
   * - ``merge_report_foreign_lock``
     - a partial write to a dirty line of a draining bucket, written through without a lock, followed by an
       atomic or a partial write that takes the line's ECC lock: one bucket moved back and forth between two
       slices, a few tens of cycles between moves, under single-line requests from every port to six of its
       lines, half of them four-byte AtomicLoad and AtomicStore ADDs on each port's own bytes, then a second
       phase of mostly partial writes without atomics, eight seeds each; the bucket map assertions, the
       completion bound, read and atomic data and the final image
   * - ``absent_slice_fields``
     - on a build with fewer than 16 slices, ``RSV_ENABLE`` after reset and after writes of all ones, zero and
       one byte, ``SLICE_STATUS``, ``SLICE_SERVICE`` with and without a walk, and the event and usage counters
       of absent slices after traffic, each against the value the build's slice count gives

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs in ``formal/``, each as a make target of its own
(``formal-FILE.TASK``), so that ``make -j`` runs them side by side. Each job wraps units in a harness whose
inputs are free apart from the stated assumptions. A job passes only when the tool reports PASS: a failed
assertion, an undecided induction, a cover point not reached, a tool error or a time-out fails it. Every job
has a time-out of 600 s in its ``.sby`` file and a wall-clock limit of ``FORMAL_LIMIT`` (660 s) in the
Makefile. CI runs ``make formal``.

The proofs run at two slices and the full bucket count of 256. The bucket count is a package constant, so it
is not reduced. Instead every request carries only its bucket, its port and one transaction bit, and the data,
mask and address fields are held at zero, so that the storage for them drops out of the model. Neither property of
the handoff reads data. A property of one bucket is checked for a watched bucket chosen by a parameter. The
per-bucket logic is one generate loop, so the other buckets differ only in their index.

Single placement on the slice build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/place.sby`` wraps ``idl_top`` itself at two slices of four sets (``idl_place_formal``,
``NUM_SLICES`` 2, ``SETS`` 4), so the bucket map, the four hold queues, both crossbars, the reconfiguration
controller, both slices and the memory port are connected exactly as in the product. Two units are replaced
by files of the same module name in ``formal/``:

* ``idl_ingress_cut.sv`` gives each of the first two ports a free line request, held until taken, and keeps
  the other six idle. A request is a read, or a write of a full line or of one byte, to one of 16 lines
  (``LINE_BITS`` 4 in ``idl_place_formal_pkg.sv``), so that lines meet in every set and both slices are
  homes.
* ``idl_regs_cut.sv`` issues MOVE commands of a free bucket to an existing slice, with the policy off, walks
  at full rate, every way allocatable and reserve storage on. The controller runs the drain, the walk, the
  hold and the flip itself, and the power controller accepts at once.

Neither property reads data, so the data paths are cut:

* Request data and memory read data are zero, and the response codes are free.
* The data array's RAM (``idl_ram_1rw_cut.sv``) reads back zero and the ECC decoder (``idl_ecc_dec_cut.sv``)
  gives free error flags, so every ECC outcome of a hit, an eviction or a walk is included.
* Every other RAM keeps the product's behavioural model, and the harness reads the stored tag and reserve
  rows by name. The proof script makes the value of a row not written since power-up free (a cut point on
  the model's ``noise``). The model's power tracking has no reset, so the harness assumes that the tag and
  reserve RAMs start as after a power-down.
* The clock gate passes the clock (``idl_clock_gate_formal.sv``). An unpowered slice holds every register
  in reset instead.

A line chosen freely at the start is watched, and its bucket is the watched bucket of the handoff checker.
The properties are:

* ``one_place``: the watched line is valid in at most one place, counted over the normal ways and the
  reserve entries of both slices, so it is never in two slices, nor in normal and reserve storage at once.
* ``only_in_mapped_slice``: a valid copy of the line sits only in the slice that the table maps its bucket
  to. After a flip away from a slice, that slice holds none of the bucket's lines.
* Every property of ``idl_handoff_prop`` for the watched bucket (hold-before-flip and the progress bound
  among them) and of ``idl_hold_queue_prop`` for each queue (nothing lost, duplicated or reordered).
* ``move_complete`` (cover): the line is stored in its home slice, its bucket is moved, and a request of
  the bucket reaches the other slice.

The proof build defines ``IDL_FORMAL_SIZES``, which the package reads to shrink the units whose entry
counts set the size of the model: 8 MSHR entries instead of 48, 16 write-back entries instead of 32 (the
room for the 16 evictions of a reserve-row walk, below which the walk's room check would wrap), and 4
trackers per memory channel instead of 256, 2 of them reservable for drains. Every other build keeps the
product's sizes. The hold queues, line addresses and data widths are unchanged. Before the change the
trackers alone held 593,000 of the model's 1.3 million register bits after ``proc`` (the 577-bit write
store of 256 entries on each of four channels); with it the model holds 322,000 register bits and 105,000
word-level cells, most of them in words that mix 512 data bits with control fields (hold queue entries,
slice input queues, the data array's command queues), which word-level passes cannot split cheaply.
``splitcells`` on this model ran for more than 3 minutes without finishing and was stopped.

The proof script only elaborates, cuts the stored noise and the data words below, and makes undriven nets
free, and leaves the optimization to the tool's own preparation. The hold queues have 4 entries under
``IDL_FORMAL_SIZES``, request data is dropped in the ingress cut, and the read data of the RAMs that hold
only data (the MSHR's memory, overlay, operand and result RAMs, the write-back buffer's two RAMs, the
response RAMs and the memory channels' write store) and both atomic units' outputs are cut points. The model
then holds 241,000 register bits after preparation, and the word-level model for ``smtbmc`` is written in
2.5 to 3.5 minutes on the loaded machine. The bit-level model for the ``abc`` engines was still being written
when the 600 s time-out ended the task. Narrower line addresses and data under the same define would shrink
the model further, but the package functions that fold address bits (``mem_port_of``, ``mem_write_id``) read
fixed bit positions and would have to be generalized first.

The watched line is taken from a free input in the reset cycle and held in a register, because the reader
drops the ``anyconst`` attribute. Without the register the line was free in every cycle, and the bounded run
failed ``counter_exact`` at step 6 as the watched bucket changed under the checker, a fault of the harness and
not of the design.

The task ``bmc`` is bounded at 14 cycles from reset (``make formal-place.bmc``) and is not in ``make
formal``. It passed at 14 cycles in 433 s on a machine loaded with other runs, and in 600 s the same task
reached 16 cycles (steps 0 to 15) without a failure before the time-out, with the time per step growing from
about 12 s to 60 s. Beside a full CI run the model alone took 280 s to build and a run bounded at 12 cycles
timed out at 600 s, so in CI the task would fail on its time limit rather than on the design, and the short
bound below gives it little to check. The bound is short against the design's
own start-up. The tag initialization walk after reset takes the four normal rows, the reserve row and the
pipeline drain, so a slice takes its first request after about 12 cycles, and a line is stored only after
that request has missed and been filled. A move needs the drain, the mask delay of four cycles, two walks of
the host slice (clean, then invalidate), the hold and the flip, an estimated 50 to 60 cycles in all. The
task ``reach`` covers each step of a move up to the same 14 cycles. None of its cover points was reached up
to step 11, and step 12 was unfinished at the 600 s time-out: in the first 12 cycles no request of the
watched bucket reaches a slice, the bucket is not DRAINING, no line is stored, and nothing is held or
flipped. The bound therefore checks the properties over reset and the tag initialization, with requests
waiting ahead of the slices, and exercises neither single placement nor hold-before-flip.

The cover task ``cover`` did not reach ``move_complete``: no trace up to step 15, and step 16 unfinished at
the 600 s time-out. There is no cover trace of a complete move on the slice build. A move without the walks
is covered on the handoff harness (``handoff.cover_1``), and moves with stored lines run in simulation.

Two attempts at an unbounded proof were made, 14 minutes in all. ``prove`` (abc pdr) ran out its 600 s
while the bit-level model was still being written, so PDR did not start. ``induct`` (k-induction, smtbmc
with yices, depth 2) passed its base case and failed the induction step in 263 s on ``bound_count_exact``,
``counts_never_negative`` and ``one_slice_at_a_time``, from a free state in which the checker's reference
counts do not match the requests the fabric holds. That is the gap the lemmas of the handoff harness close
(``HANDOFF_LEMMAS``, below), and this harness has none of them, so the result says nothing about the design.
Only ``bmc`` runs in ``make formal``. ``cover``, ``prove`` and ``induct`` do not pass, and ``reach`` is a
measure of the bound, so those four are left out.

In simulation the same properties are checked over every line, not a watched one, by
``rtl/check/idl_place_chk.sv``, which ``rtl/idl_top_chk.f`` binds into ``idl_top``. The checker takes each
tag row and reserve row write at the RAM ports of every slice, keeps a copy of the rows and the number of
places of each stored line, and drops the rows of a slice that loses power. ``one_place`` fails when a
write leaves a line in two places, ``only_in_mapped_slice`` when a written row holds a valid line whose
bucket the table maps to another slice, and ``flip_leaves_nothing`` when a bucket flips while any slice
still holds one of its lines. Hold-before-flip runs in simulation through ``idl_handoff_chk``. What is
proven on the handoff without the slices is the handoff at the request level, with an abstract slice that
takes requests when its ready input allows and retires them in any order (``handoff.sby``), and that job is
bounded.

Environment of the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

* Reset is asserted in the first cycle only.
* Commands are DRAIN, DRAIN_SLICE or HOLD, name an existing slice, and a HOLD names a DRAINING bucket. Walks
  are not modelled, so a hold may follow a drain at once.
* A slice takes requests whenever its ready input allows and retires, per report, at most as many requests
  of the watched bucket as it took and has not yet retired, in any order. It holds at most 256 requests of
  the watched bucket. Other buckets retire freely, which the watched bucket's counter never sees.
* In the bucket map job, which has no crossbar, a routed increment never names a HELD bucket and a hold
  queue sends only after its bucket has flipped. These are the crossbar's and hold queue's own properties,
  checked in the other two jobs.
* In the memory port job, one channel (``idl_mem_port_chan``) runs with two slices and two read and two
  write trackers. A slice holds a request until it is taken, and its line is one of four, which keeps the
  solver within its time. Lines 0 and 1 share a write ID and so do the other two, so the traces mix one
  line's writes with another's on one ID. Memory answers only an ID that is outstanding, a read with its
  one beat, and a write only as the oldest outstanding write of its ID and once every write address sent
  has its data. Ready signals, the drain inputs and a reservation of up to two trackers are free.
* In the MSHR index job every input of the file is free, the pipe's reports included.
* In the MSHR reset job the pipe reports a fill done only for an entry in ``ENT_PIPE``, that is for a fill
  that it took and has not yet reported, which ``done_expected`` of the MSHR checker asserts in every
  simulation. The other inputs are free.
* In the replay table job every input of the table is free.

RAMs are replaced in the MSHR and replay table jobs by ``formal/idl_ram_1r1w_cut.sv``, whose read data is free in every cycle,
so the proof holds whatever the arrays contain. The hold queue store keeps its behavioural model.

Properties
~~~~~~~~~~

The checkers are ``rtl/check/idl_handoff_prop.sv``, ``rtl/check/idl_hold_queue_prop.sv`` and
``rtl/check/idl_mem_order_prop.sv``. Yosys takes a clocked property of one expression, so each checker holds
a formal form and a concurrent SVA form of every property, both over the same reference counters. The
concurrent forms run in the simulator: ``idl_handoff_chk`` binds a handoff checker into ``idl_top`` for
each of 20 buckets (the 16 whose home is slice 9, which the power tests move, and buckets 0, 1, 254 and 255;
all 256 made the harness some 70% slower), ``idl_mem_order_chk`` binds one memory order checker per downstream port into
``idl_mem_port``, so every top-level test and ``unit-mem_port`` run them, and
``dv/unit/bucket_map/handoff_props.sv`` binds the handoff and hold queue checkers into the crossbar
testbench of ``unit-bucket_map``. In simulation the handoff checker learns a request's path at the slice
input from the crossbar's own record of which source loaded its output register, and the proof harnesses read
the same record.

Hold-before-flip is stated as the specification states the flip (Bucket handoff, Counting): a flip needs a
zero in-flight counter, and the return to NORMAL, which frees the hold queue, needs an empty queue and a zero
hold-bound count. A flip with requests still in the hold queue is the specified behaviour, because the queue
drains to the new slice after the flip.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - ``flip_only_when_empty``
     - at a flip of the bucket, no request of it routed to a slice or sent from its hold queue is unretired
   * - ``flip_only_when_counter_zero``, ``flip_once_while_held``
     - the flip happens with a zero counter, while HELD, once per hold
   * - ``counter_exact``
     - the in-flight counter equals the reference count of routed and unretired requests from three cycles
       before, the depth of the counter pipeline
   * - ``counts_never_negative``
     - no reference count underflows: no request reaches a slice, leaves a hold queue or retires that was
       not first taken, so none is duplicated
   * - ``bound_count_exact``, ``bound_only_while_held``, ``held_owns_queue``
     - the hold-bound count of the bucket's queue equals the requests between a lookup that saw HELD and the
       new slice's input; the bucket owns a queue exactly while HELD, and has no such requests otherwise,
       so the queue is freed only when it is empty and the hold-bound count is zero
   * - ``one_slice_at_a_time``
     - a slice takes a request of the bucket only while no other slice holds one unretired (order per
       bucket across the move)
   * - ``arrives_at_mapped_slice``
     - every request of the bucket is taken by the slice that the table names for the bucket in that cycle;
       the old slice takes none after the flip
   * - ``hold_leaves_after_flip``, ``direct_before_flip``
     - a hold queue sends only after the flip, and no routed request is left in the crossbar after it
   * - ``flip_within_bound``
     - a HELD bucket with nothing in flight flips within 8 cycles, whatever the other held buckets do: the
       counter pipeline and the settle time take up to four cycles, and three other queues can flip ahead
       of it, none twice in that time
   * - ``traced_leaves_in_order``, ``pop_only_when_stored``, ``stored_within_depth``,
       ``empty_when_nothing_stored``, ``traced_within_stored``
     - a traced request, any one chosen at its push, leaves its hold queue unchanged exactly when every
       request pushed before it has left, so nothing is lost, duplicated or reordered
   * - ``leaves_only_after_flip``, ``offers_head_after_flip``
     - a hold queue offers its head only after the flip, and within one cycle of it
   * - ``read_waits_for_writes``, ``write_waits_for_reads``
     - a read address is sent only while no write of its line is outstanding (between its address and its
       B), and a write address only while no read of its line is outstanding (between its address and its
       data); writes of one line may be outstanding together
   * - ``write_id_of_line``
     - every write address carries the XOR of the five bytes of address bits [47:8] as its ID, so the
       writes of one line share an ID and memory keeps their order
   * - ``read_id_free``, ``read_id_in_range``, ``write_response_known``, ``write_record_room``,
       ``one_kind_per_line``
     - every outstanding read has an ARID of its own, every B answers an outstanding write of its ID, at
       most as many writes are outstanding as the port has trackers, and a read and a write sent in one
       cycle differ in line
   * - ``goes_exactly_when_line_allows``, ``write_after_older_writes``, ``one_tail_per_line``,
       ``sent_after_go``
     - in the tracker, an entry may go downstream exactly when no older live entry of its line is of the
       other kind, so a request waits for its line and for nothing else (a waiting request holds back no
       request to another line); a write is picked only after every older write of its line
   * - ``reads_not_made_up``, ``writes_not_made_up``, ``reads_kept``, ``writes_kept``
     - memory never sees more reads or writes of a line than the slices handed over, and the live tracker
       entries equal the requests taken less those answered, so nothing is lost or duplicated
   * - ``final_index_in_range``, ``answer_index_in_range``, ``present_index_in_range``
     - a read of the MSHR file's storage names one of its 48 entries
   * - ``free_until_allocated``, ``fetch_pending_read_allocated``, ``fill_error_settle_allocated``,
       ``fill_error_capture_allocated``, ``fill_error_answer_allocated``
     - an MSHR entry stays free until an allocation has written its flags, and every read of its
       fetch-pending and fill-error flags names an entry so written
   * - ``insert_names_free_entry``, ``ram_write_names_free_entry``
     - a write into the replay table and into its request RAM names an entry that is not valid

The memory port properties check the rules of Downstream AXI behaviour in the specification as memory sees
them (``idl_mem_order_prop``) and, in the tracker, against the order in which the requests were taken from
the slices (``idl_mem_port_track_chk``, every entry in the proof and the newest entries in simulation).

The bucket map job states ``counter_exact``, ``flip_with_nothing_in_flight`` and ``held_owns_queue`` of
the bound checker ``idl_bucket_map_chk`` in the formal form, and that checker runs in every simulation. The
hold queue job's lemmas read the queue's internals and have no simulation form beyond the checker's
``queue_count``. The properties of the MSHR and replay table jobs exist only in the proofs, which make
mutants ``mshr-2``, ``mshr-3``, ``mshr-6`` and ``tag_pipe-5`` equivalent (see Mutants). Both MSHR tasks run one harness
(``idl_mshr_formal``), whose ``LEGAL_PIPE`` parameter selects the index properties with every input free
or the reset properties under the done report assumption. The reset task
holds two lemmas on the done queue of the file: its pointers agree with its count, and every queued entry
and the entry being answered were allocated, which is what a reopen needs. Past a full queue every slot
counts as queued, so the lemmas need no bound on the count.

Jobs
~~~~

Run times were measured one or two jobs at a time on the shared eight-core machine, under a load of about 20.

.. list-table::
   :header-rows: 1

   * - job (``formal/``)
     - units
     - properties
     - engine
     - result
   * - ``hold_queue.sby``, task ``prove``
     - ``idl_hold_queue``
     - every property of ``idl_hold_queue_prop``, with the queue's count, pointers and the traced request's
       place in the head register or store as lemmas
     - k-induction, smtbmc with yices, depth 8
     - unbounded proof, 7 s
   * - ``bucket_map.sby``, tasks ``prove_0``, ``prove_1``, ``prove_255``
     - ``idl_bucket_map``
     - ``counter_exact`` against the raw events, a flip only with every event of the bucket counted and the
       count zero, a flip only while HELD, a HELD bucket owning exactly one queue
     - k-induction, smtbmc with boolector, depth 6
     - unbounded proof for buckets 0, 1 and 255, 70 to 150 s each
   * - ``handoff.sby``, task ``bmc_1``
     - ``idl_bucket_map``, ``idl_xbar_req``, four ``idl_hold_queue``
     - every property of ``idl_handoff_prop`` and ``idl_hold_queue_prop``
     - bounded, abc bmc3, 10 cycles from reset
     - no failure in 10 cycles, 171 to 344 s
   * - ``handoff.sby``, task ``cover_1``
     - as ``bmc_1``
     - ``move_complete``: bucket 1 drains, is held, flips and its first request reaches the other slice
     - cover, smtbmc with yices, up to 16 cycles
     - reached at cycle 9, 87 to 203 s
   * - ``handoff.sby``, task ``cover_drain_1``
     - as ``bmc_1``
     - ``move_complete`` and ``move_after_drain``: a request of bucket 1 is in its home slice while the
       bucket drains, the bucket is held and flips, and a request reaches the other slice
     - cover, smtbmc with yices, up to 20 cycles
     - not reached: no trace up to step 12, and step 13 undecided at the 600 s time-out
   * - ``handoff.sby``, task ``prove_1``
     - as ``bmc_1``
     - as ``bmc_1``
     - PDR, abc pdr
     - undecided at the 600 s time-out in frame 12, with 8 of the 41 properties proven (``leaves_only_after_flip``
       and ``offers_head_after_flip`` of each queue)
   * - ``handoff.sby``, task ``induct_1``
     - as ``bmc_1``
     - as ``bmc_1``
     - k-induction, smtbmc with yices, depth 2, with the lemmas of ``HANDOFF_LEMMAS``
     - base case passes, the induction step undecided at the 600 s time-out (TIMEOUT), 602 s. The same
       task with abc pdr as its engine was tried once: undecided at the 600 s time-out in frame 14, with
       88 of its 249 properties (lemmas included) proven
   * - ``mem_chan.sby``, task ``bmc``
     - ``idl_mem_port_chan`` with two slices and two trackers of each kind
     - every property of ``idl_mem_order_prop`` and ``idl_mem_port_track_chk``, and the harness's
       ``reads_not_made_up``, ``writes_not_made_up``, ``reads_kept``, ``writes_kept`` and
       ``write_id_in_range``
     - bounded, abc bmc3, 12 cycles from reset
     - no failure in 12 cycles, 122 s (with four trackers of each kind, 11 cycles took 300 s of solver
       time and 12 did not finish in 600 s)
   * - ``mem_chan.sby``, task ``cover``
     - as ``bmc``
     - ``write_joins_write``: a write of a line is sent while an older write of it has no B;
       ``read_passes_waiting_write``: a read is sent while a write of another line waits for its line
     - cover, smtbmc with yices, up to 16 cycles
     - ``read_passes_waiting_write`` reached at cycle 9, ``write_joins_write`` at cycle 12, 27 s
   * - ``mshr.sby``, task ``index``
     - ``idl_mshr`` at 48 entries, with ``idl_atomic``, every input free
     - the three index properties
     - k-induction, smtbmc with yices, depth 2
     - unbounded proof, 17 s
   * - ``mshr.sby``, task ``reset``
     - as ``index``, with the pipe's done reports legal
     - the reset properties, with the done queue lemmas
     - k-induction, smtbmc with bitwuzla, depth 2
     - unbounded proof, 22 s (with yices, undecided at the 600 s time-out)
   * - ``replay_free.sby``, task ``prove``
     - ``idl_tag_pipe_replay`` at 8 entries
     - the two free entry properties
     - k-induction, smtbmc with yices, depth 10
     - unbounded proof, 1 to 4 s
   * - ``rr_grouped.sby``, task ``prove``
     - ``idl_rr_arb_grouped`` and ``idl_rr_arb`` at 28 requesters in eight groups, every input free but
       the one group of each requester
     - ``same_grant`` (grant, index and valid of the grouped arbiter equal those of the plain arbiter over
       the requests of the open groups) and ``same_pointer``
     - k-induction, smtbmc with yices, depth 4
     - unbounded proof, 96 s; fails at step 2 with a group's candidate taken as the winner without its
       order check (run on a copy)
   * - ``place.sby``, task ``bmc``
     - ``idl_top`` at two slices of four sets, data paths cut
     - ``one_place``, ``only_in_mapped_slice``, every property of ``idl_handoff_prop`` for the watched
       bucket and of ``idl_hold_queue_prop`` for each queue
     - bounded, smtbmc with yices, 14 cycles from reset; not in ``make formal``
     - no failure in 14 cycles, 433 s (16 cycles before the 600 s time-out at depth 20); 12 cycles timed
       out at 600 s beside a CI run
   * - ``place.sby``, task ``reach``
     - as ``bmc``
     - ``watched_arrives``, ``line_stored``, ``watched_draining``, ``watched_held``, ``watched_flips``,
       ``move_complete``: the steps of a move of the watched line's bucket
     - cover, smtbmc with yices, up to 14 cycles
     - none reached up to step 11, step 12 unfinished at the 600 s time-out
   * - ``place.sby``, task ``cover``
     - as ``bmc``
     - ``move_complete``
     - cover, smtbmc with yices, up to 60 cycles
     - not reached: no trace up to step 15, step 16 unfinished at the 600 s time-out
   * - ``place.sby``, task ``prove``
     - as ``bmc``
     - as ``bmc``
     - PDR, abc pdr
     - not started: the bit-level model was still being written at the 600 s time-out
   * - ``place.sby``, task ``induct``
     - as ``bmc``
     - as ``bmc``
     - k-induction, smtbmc with yices, depth 2, no lemmas
     - base case passes, the induction step fails from a free state (``bound_count_exact``,
       ``counts_never_negative``, ``one_slice_at_a_time``), 263 s

The task ``bmc_1`` is bounded. Ten cycles from reset reach a complete move of bucket 1 without a walk (drain,
hold, flip and the first request at the new slice, at cycle 9 in the cover trace), a flip at cycle 6
followed by departures from the hold queue, or a flip at cycle 9 after a request routed to the old slice
has retired, but not the return to NORMAL, and not a move after traffic has filled the queues. Earlier runs
deeper than ten cycles took longer than five minutes. Ten cycles leave too little time for a held bucket to
wait behind three others, so ``flip_within_bound`` is shown mainly by simulation (``unit-bucket_map`` and
the top-level tests), and so are the other handoff properties beyond ten cycles, in part backed by the
unbounded bucket map and hold queue proofs. On the bucket map alone, with a bound of seven cycles,
k-induction at depth 6 found an induction counterexample that flips on the eighth, which set the bound at
eight, and with eight, PDR had not finished at a 400 s time-out. The tasks ``bmc_0`` and ``bmc_255`` watch buckets 0 and 255 and are left out of the
target.

An unbounded proof of the handoff job has not closed yet, so ``induct_1``, ``prove_1`` and
``cover_drain_1`` are left out of ``make formal``. PDR proves only the two hold queue properties that follow
from the queue's own flip flag. In a free state the checker's reference counts are not
tied to the requests the fabric holds, so k-induction needs helper invariants (lemmas). The harness defines
them under ``HANDOFF_LEMMAS``, and the induction proves them with the properties. The lemmas state:

* ``direct``, ``staged``, ``queued`` and ``departed`` equal the watched bucket's requests in the lookup
  and route stages, the per-slice queues, the output registers and the hold queues, split by the route
  each took, and ``routed`` is ``direct`` and ``departed`` plus the requests in the slices. A hold queue
  head granted in the last cycle sits in an output register and is counted in its queue until its pop.
* Every routed request of the bucket heads to the slice that the table names, only that slice holds any,
  and the registered lookup answer in use belongs to the request that uses it.
* Every request on its way to a hold queue names a busy queue of its own bucket, every stored entry of a
  queue is of the queue's bucket, and each queue's hold-bound count equals its requests in the stages,
  its entries and its departures. A busy queue's bucket is HELD, and no two busy queues share a bucket.
* The hold queue's and the slice queues' pointers and counts agree, and the traced request sits where
  the hold queue checker places it, as in the hold queue job.
* The map's counter pipeline holds exactly the events between the checker's delayed counts, and the age of
  the bucket's queue is nonzero exactly when the lookups of the last cycle saw HELD. Before the flip the
  count of a bucket HELD for two cycles can only fall, and a settled queue's zero flag means it is zero.
* While the bucket waits HELD with nothing in flight, its queue's age and zero flag keep step with the
  checker's idle count. From the fourth idle cycle, a lower queue can flip ahead only if it was held early
  enough to settle in time, and each flip ahead uses one up, so no more than three flips come ahead of the
  bucket's own by the eighth cycle.

With them the base case passes and the step no longer fails on ``counter_exact`` or ``flip_within_bound``.
Runs at depth 2, each in about 2.5 to 5 minutes, found free states that the lemmas still allowed and no run
from reset reaches (a hold queue popping after a grant that no output register shows, a flipped queue that had
not settled, a HELD answer naming a queue about to leave), and each was closed by one more lemma. With all of
them the last step at depth 2 was undecided at the 600 s time-out, and so were runs at depth 3 and 4 with
fewer lemmas, so no unbounded proof is claimed. A move in which the home slice holds a request of the bucket
while the bucket drains needs more than 12 cycles from reset (``cover_drain_1``), which is past the 10 cycles
of ``bmc_1``, so the bounded proof does not reach such a move. Simulation covers it.

The memory port job is bounded as well. Its depth of 12 cycles covers a request
taken, sent and answered, and a request of the same line taken behind it and waiting, but not yet the
release of that request, which needs some 16 cycles; the release is shown by ``unit-mem_port`` and the
top-level tests.

Mutants
-------

``make mutants`` runs the rows of ``dv/mutants/mutants.tsv``. A row is a one-line fault: the file, the line,
its class (control or data), the old and the new text, and the make target of the test that must catch it.
``dv/mutants/run.sh`` copies the Makefile, ``rtl/``, ``dv/``, ``tools/``, ``formal/`` and ``model/`` into
``build/mutants/ID``, applies the row there and runs its test, so the RTL under ``rtl/`` is never changed. The
line number of a row is that of the file in the commit that added the row, and ``dv/mutants/apply.py``
follows the line through later edits by a diff against the file as it is now. A row whose line itself was
changed is gone, and nothing is applied. Once a row has its outcome, the copy's sources and builds are
removed and its logs, its result and the diff of the fault are kept. A test's output is kept as its first
20,000 and last 2,000 lines, because a mutant can make a testbench report an error in every cycle
(``bucket_map-2`` printed 4.2 GB). ``MUTANT_JOBS`` rows run side by side, and under ``make -jN`` they take
their slots from make's job server. The run prints each row's outcome and the counts.

.. list-table::
   :header-rows: 1

   * - outcome
     - condition
     - effect on the run
   * - killed
     - the test fails, the testbench's cycle watchdog included
     - passes
   * - equivalent
     - the test passes, and the row's entry in ``dv/mutants/equivalent.tsv`` proves the fault invisible,
       either by eqy on one module against the same module of the tree or by a proof target of the Makefile
       run in the mutated copy
     - passes
   * - waived
     - the test passes, and ``dv/mutants/waived.tsv`` gives the reason (at most two rows)
     - passes
   * - known
     - the test passes, and ``dv/mutants/known.tsv`` lists the row as still needing a test or a proof, which
       is a known issue of the README
     - passes
   * - survived
     - the test passes, and the row is in none of the three files
     - fails
   * - did not run
     - the copy did not build, the line is gone, or the test ran past ``MUTANT_LIMIT`` (1,500 s of wall-clock
       time)
     - fails

A row is never deleted. A row that does not build or whose line is gone is commented out with its reason.
New rows are only added, either drawn by ``dv/mutants/draw.py`` or written again for the fault of a retired
row whose logic is still in the design.

The table holds 50 rows, 26 of control and 24 of data, and 26 commented rows. The last full run, within a
whole ``.ci/run`` of commit ``8852595`` on the shared eight-core machine, gave the figures below.

============================== ============================== ==================================
Measure                        Result                         Measured by
============================== ============================== ==================================
killed                         42                             ``make mutants``
proved equivalent              4                              ``make mutants``
waived                         1 in that run, 2 after it      ``make mutants``
known or survived              1 in that run (``tag_pipe-7``) ``make mutants``
============================== ============================== ==================================

That run predates rows ``wbb-5``, ``wbb-6``, ``mshr-7`` and ``slice-4``. The rows of the write-back buffer,
the MSHR file and the slice were then run alone on commit ``a9feab6`` (``dv/mutants/run.sh`` with the units
``wbb mshr slice``): seven of their ten rows were killed, ``slice-4`` by the power cycle of
``unit-slice``, and ``mshr-2``, ``mshr-3`` and ``mshr-6`` were proved equivalent. The other units were not
run again.

Proofs of equivalence
~~~~~~~~~~~~~~~~~~~~~

A proof target names the condition under which the changed expression is selected and shows that the
condition never holds where the value is used. It runs in the mutated copy, whose ``formal/`` job reads the
copy's own RTL, so a fault that reached the use would fail it. Each proof below was also run once where the
changed expression can reach its use, and it failed there (see below).

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - proof
     - shown
   * - ``tag_pipe-5``
     - default of the replay table's free index set to all ones
     - ``formal-replay_free.prove``
     - in every state of the table, a write of an entry and the request RAM's write name an entry that is
       not valid, while the default stands only when every entry is valid
   * - ``mshr-6``
     - out-of-range default of the fill buffer's ``high_q`` set to one
     - ``formal-mshr.index``
     - a storage read, which alone loads ``high_q``, never names an index past entry 47
   * - ``mshr-2``
     - reset value of an entry's fetch-pending flag set to one
     - ``formal-mshr.reset``
     - with legal done reports, an entry that no allocation has written since reset stays free, so the
       fetch pick, which reads the flag only of a gathering entry, never reads the reset value
   * - ``mshr-3``
     - reset value of an entry's fill-error flag set to one
     - ``formal-mshr.reset``
     - with legal done reports, the flag is read at the settle of an entry, at the capture of its fill and
       at the take of its answer, and each of these names an entry that an allocation has written since
       reset

For ``tag_pipe-5`` the copy also had the request RAM's write enable without ``free_any``, and the proof
failed at cycle 1. For ``mshr-6`` a done report past entry 47 also counted as a read, and the induction
failed on ``final_index_in_range``. For ``mshr-2`` and ``mshr-3`` the job ran at 8 entries (parameter
``ENTRIES``) without its assumption on the done reports and without its lemmas, as a bounded run, and found
at cycle 3 the answer of an entry never allocated reading its fill-error flag. ``tag_pipe-5`` was proved before by eqy on ``idl_tag_pipe_replay``,
which took some 25 minutes, and ``mshr-2`` and ``mshr-3`` were the two waived rows.

Retired rows
~~~~~~~~~~~~

Rows ``ingress-2``, ``ingress-5``, ``ingress-6``, ``bucket_map-3``, ``bucket_map-4``, ``regs-2``,
``data_array-1``, ``data_array-3``, ``mem_port-2``, ``mem_port-3``, ``mem_port-5``, ``mshr-1``, ``mshr-4``,
``hold_queue-1``, ``slice-2``, ``wbb-2``, ``reconfig-4`` and ``tag_pipe-6`` were retired because their lines
were rewritten. By the table's history and the known issues of the commits that retired them, only
``tag_pipe-6`` had survived, unproved and unwaived, when it was retired, and its logic is still in the
design: a fill sets ``line_effect`` for every outcome in one line of ``idl_tag_pipe_decide``. ``tag_pipe-7``
puts the same fault on that line. ``unit-slice`` killed it through the count of indirect hits of its hot
reserve line, but that count depended on memory timing and failed on the unmutated design too, and once the
phase filled its set one line at a time the count no longer moved with the fault, so ``tag_pipe-7`` is
waived. ``tag_pipe-8`` puts the fault as
``tag_pipe-6`` had it, for a fill that does not install only, on the same line. Rows ``mem_port-9``,
``mem_port-10`` and ``mem_port-11``, all killed, lost their lines when the memory port was pipelined, and
``wbb-3``, killed, when the write-back buffer's free count began to take off a walker slot's entries. Their
faults stand again on the lines that now do those jobs, as ``mem_port-12`` (a write ID that stays busy after
its last B), ``mem_port-13`` (a picked read not marked sent), ``mem_port-14`` (the read pick's round-robin
that always starts from the lowest tracker) and ``wbb-4``. ``wbb-2`` had been waived in the first run
and was killed by the write-back buffer checker's check of unused request fields before its line went.
``reconfig-4`` had been proved equivalent by eqy, and the reset it changed no longer exists. The first two
rows named ``mem_port-6`` and ``mem_port-7`` were deleted when their lines were taken out of the memory port,
and are kept in the table as commented rows. The fault of ``data_array-1`` applied to the line that now
selects the move line was killed by ``unit-data_array`` in a separate run, so no row was added for it.

The fault of ``tag_pipe-7`` also clears ``line_effect`` of fills that install or go back. With
``line_effect`` cleared only for a fill that does not install, both
``unit-tag_pipe`` and ``unit-slice`` pass (``tag_pipe-8``). By a reading of the two units, a request of the
same line behind such a fill finds the fill's miss entry valid and out of its gather state, so it replays on
the miss entry whatever ``line_effect`` says. No proof of this has been run, because it needs the tag pipeline
and the MSHR file in one harness, so ``tag_pipe-8`` is waived as well (``dv/mutants/waived.tsv``).

Cover points
------------

Each unit testbench fails unless its named scenarios were each reached at least once (for example a merge into
an entry with four targets, a fetch held by the write-back buffer, a stalled port bypassed, a clean-line
merge replayed by its ECC result). The Murphi models fail on a cover point not reached.

The bound checkers hold the cover points below. ``make coverage`` counts them over all of its runs and fails
when one is not reached, unless the exclusion file lists it with a reason.

=================================== ===================== ============================================ =====================
Cover point                         Checker               Case                                         Reached by
=================================== ===================== ============================================ =====================
``hold_refused_while_four_held``    ``idl_reconfig_chk``  a hold command refused while four buckets    ``unit-reconfig``
                                                          are held
``return_after_deny``               ``idl_reconfig_chk``  a power-down that ends in a Q-channel deny   ``unit-reconfig``
                                                          and turns into the return of its buckets
``slice_powered_off``               ``idl_reconfig_chk``  a slice powered off, counted over the slices ``unit-reconfig``
=================================== ===================== ============================================ =====================

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` measures line and branch coverage of the RTL with Verilator, because the simulator of the
other targets counts neither. CI runs it in the same pool of make jobs as the other steps. The measured
top-level build is the four-slice build (``NUM_SLICES=4``, ``SETS=64``), which holds every unit of the full
design with the 256 buckets over four slices. Verilator counts each module once, summed over its instances,
so this build counts the same lines as the full size, where the counters of 16 slices made too much C++ to
compile. It and the unit testbenches that the exclusion file does not list are built with line coverage and
user cover points in ``build/cov``, with assertions on. Every test of the four-slice build that the
exclusion file does not list is run on it (``COV_TOP_TESTS``), every recipe of those testbenches is run, and
the counts are merged into one file.

Only files under ``rtl/`` are counted. A line is covered when the merged count of its statement is not
zero. A branch is one arm of an ``if``, ``else``, case item or conditional operator, and is covered when
that arm was taken, in any instance of its module. The target fails when either total is below 90%, when a
tool is missing, when a unit recipe does not build or fails, when a unit testbench or a four-slice test is
neither run nor listed in the exclusion file, when a top-level test that runs does not pass or leaves no
counts (a test stopped at its CPU limit writes none), when a cover point of the checkers is not reached and
not listed, when a line of the coverage data does not parse, or when a file of the design's file list that
holds code has no counts at all and is not listed. A run that fails does not stop the others. Its counts up
to the failure are merged, and the summary names it and fails the target. ``make coverage-report`` gives
the summary again from the counts of the last runs. The summary in ``build/cov/summary.txt`` names the
measured build and gives lines and branches per file and in total, the lines that each exclusion removed,
the runs and the tests and testbenches left out, the cover points and the CPU time of the runs.

In the last CI run, on the four-slice build, 101 top-level tests (three of them listed known failures, counted
with the lines they reached) and the 14 unit testbenches gave the figures below. The summary names the least
covered files (``idl_mem_port`` and ``idl_slice_retire`` at 91.7% of branches are the lowest, and
``idl_walker`` has the most lines and branches missed, at 93.2% and 92.5%).

================================ ==================== ======================== =====================
Measure                          Target               Result                   Measured by
================================ ==================== ======================== =====================
lines                            90%                  99.7% (4,696 of 4,709)   ``make coverage``
branches                         90%                  98.8% (1,929 of 1,953)   ``make coverage``
checker cover points             every point reached  3 of 3                   ``make coverage``
CPU time of the top-level tests  none                 4,722 s                  ``make coverage``
CPU time of the unit testbenches none                 3,298 s with their       ``make coverage``
                                                      builds
================================ ==================== ======================== =====================

Exclusions are listed in ``dv/coverage/exclude.txt``, one rule per line followed by its reason. A rule is a
file pattern with an optional line range, ``unit:NAME`` for a unit testbench that is not run,
``test:NAME`` for a four-slice test that is not run, or ``cover:NAME`` for a cover point that may stay
unreached. The rules are these:

- The bound checkers and property modules of ``rtl/check`` hold assertions and cover points only.
- The simulation models of the PDK's SRAM and register file macros are replaced in the layout. Only the
  macro run of the RAM wrapper testbench builds them.
- The constant functions of the RAM wrappers that pick the macro kind run at elaboration, so simulation
  never counts them.
- Verilator places no counters in the functions of a package, so the packages' lines cannot be counted.
- Verilator counts procedural code only, so the top level and the reconfiguration wrapper
  (``rtl/idl_top.sv``, ``rtl/reconfig/idl_reconfig.sv``), which hold continuous assignments and instances
  only, have no points.

No unit testbench and no four-slice test is left out: the bucket map's unit testbench builds its crossbar
benches with their modules kept as classes and without optimization, and ``rand_init`` runs since the
ingress checker's reset check waits for a first sample.

Every other line of a design module counts. A new exclusion needs a reason that an engineer can check.
Because the line ranges follow the files, a change to a wrapper's functions must move its rule too.

Verilator 5.052 samples ``$past`` and ``$stable`` of a name declared in a generate block once, from the
block's first scope, and compares every scope with that value. A checker that runs under it keeps the
previous value of such a name in a register of its own scope instead. The request and response crossbar,
register, memory port and memory response checkers do so.

Verilator does not keep nonblocking writes to bits of one packed vector apart when an ``initial`` process
with timing controls and a clocked process both write it (it warns ``MULTIDRIVEN``). In the memory port
testbench a request valid that the clocked process had cleared on acceptance was set again, so one request
was taken up to three times and a second fill reached a freed miss entry. A testbench therefore drives
each such vector from one process only. The memory port testbench posts the requests of its directed
cases, and its clocked process drives them.

Layout and gate-level checks
----------------------------

``make pnr`` places and routes the slice and units of the fabric alone on ASAP7, each synthesized from the RTL
with the RAM wrappers on the platform's macros (``IDL_RAM_MACROS``). All blocks share ``pnr/config.mk``, which
takes the unit as ``BLOCK``, and ``pnr/idl.sdc``. The slice is built at four sets, and a unit whose size
follows the slice count is built for fewer slices. The memory port is also built with 32 read and 32 write
trackers per port instead of 256, set by the define ``IDL_MEM_TRACKERS`` of the layout config, because the
port's size follows its tracker search. The product leaves the define unset. ``make pnr-BLOCK`` runs one block.
``make pnr`` runs every block in turn, one layout at a time even under ``-j``, goes on past a block that fails,
and then prints the table of ``pnr/summary.py`` over all of them, so that it fails if any block failed.

============== ====================== ================================================
Block          Top and parameters     Macros
============== ====================== ================================================
``hold_queue`` ``idl_hold_queue``     ``fakeregfile_32x46``
``reconfig``   ``idl_reconfig``,      none
               ``NUM_SLICES`` 4
``regs``       ``idl_regs``           none
``bucket_map`` ``idl_bucket_map``,    none
               ``NUM_SLICES`` 4
``ingress``    ``idl_ingress``        ``fakeregfile_64x64``
``xbar_rsp``   ``idl_xbar_rsp``,      none
               ``NUM_SLICES`` 2
``xbar_req``   ``idl_xbar_req``,      ``fakeregfile_32x46``
               ``NUM_SLICES`` 2
``mem_port``   ``idl_mem_port``,      ``fakeregfile_32x46``
               ``NUM_SLICES`` 2,
               32 trackers
``slice``      ``idl_slice``,         ``fakeram7_256x256``, ``fakeregfile_64x64``,
               ``SETS`` 4             ``fakeregfile_32x46``
============== ====================== ================================================

The clock is 1,875 ps at both corners (``WC`` and ``BC``). Every port but the clock has a latest delay of
20% of the period for setup and an earliest delay of 5% for hold, on inputs as arrival and on outputs as
the time that the outside holds the value. The reset is a false path until the clock tree step, because
its buffer tree is built at placement, and is timed from then on. A hook of the final report writes the
worst setup and hold slack of each corner and counts the signal nets of two pins or more and those of them
that have wires.

A block passes when every such net is routed, the router reports no DRC violation, the setup and hold
slack of both corners is not negative, and the equivalence check proves the routed netlist
(``6_final.v``) equal to the RTL of the block. The summary fails on a missing report or section, a line
of the slack and net report that it cannot read, and any figure out of these limits.

Gate-level tests run the synthesized netlist of the whole design at two slices of four sets and 32 trackers per
memory port, with all RAMs on macros, synthesized from the same config and SDC (block ``top``). The cells are
simulated by models without delays written from their Liberty files, and the macros by the project's models in
``rtl/common``. ``make gl-test`` builds the C++ harness on the netlist and runs one top-level test (``smoke``
unless ``GL_TEST`` names another), checked against the reference model as at RTL. Tests that inject data errors
cannot run on the netlist, since it has no data array to reach. ``make x-reset`` starts every register of the
netlist unknown, holds reset for 16 cycles with the inputs idle, and fails if any ready or valid, ``qreqn``,
``qactive``, ``irq`` or APB output is unknown from the first clock edge in reset until 256 cycles after it, or
if a port offers a transfer while reset is held.

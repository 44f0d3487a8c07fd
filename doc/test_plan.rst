Test plan
=========

The block is verified at two levels. The hardest units have SystemVerilog testbenches of their own, each with
an independent model of its unit written from the unit's contract. The whole block is run in a C++ harness
against a transaction-level reference model written from the interface specification. Every bound checker in
``rtl/check/`` is active in both. The Murphi models of the bucket handoff and the slice pipeline are run by
``make model``.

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
       stalling only ports whose next request is for it, and the cases ``dr6_hold_departure_count``,
       ``sr2_mask_until_flip`` and ``sr3_hold_bound_in_crossbar`` at unit level
   * - ``unit-mem_port``
     - ``idl_mem_port``
     - 16 slices by 4 ports of reads and writes with same-line collisions, 150 to 300 cycles of memory
       latency, backpressure on every channel, out-of-order responses and injected errors, same-line order
       downstream, trackers, drain share, error log
   * - ``unit-regs``
     - ``idl_regs``, ``idl_regs_status``
     - every register against a model of the specification: reset values, every writable bit under PSTRB,
       W1C, PSLVERR on every offset of the 4 KiB space, command strobes and refused encodings, walk status,
       counters, first-error log and overflow, each interrupt cause asserting and clearing ``irq``
   * - ``unit-tag_pipe``
     - ``idl_tag_pipe``
     - hit, miss, merge, replay, victim way, PLRU bits and issued commands against a reference tag model,
       back-to-back same-set and same-line traffic, full MSHR and write-back buffer, masks changed and
       emptied, fills, ECC re-runs, draining write hits and misses, later write-throughs merged into a
       waiting entry, walker slots under traffic with their write-backs, filters, replays and unit lock
   * - ``unit-mshr``
     - ``idl_mshr``
     - merges, full-line writes without fetch, fetch held behind a write-back entry, downstream errors, all
       entries busy, answers and retirements in order, atomics computed in the fill buffer against the atomic
       model (old line answered, changed line filled and read by merged reads, written through when not
       installed, SLVERR on a failed fetch)
   * - ``unit-wbb``
     - ``idl_wbb``
     - per-port order, a stalled port not blocking the others, data from the allocation and from the array,
       status until the memory port takes an entry, later write-throughs merged into the youngest waiting
       entry of their line after a claim, a draining write laid over the line read from the array
   * - ``unit-data_array``
     - ``idl_data_array``
     - reads, writes, merges, atomics, evictions and moves against a reference memory, single-bit
       correction, double-bit detection in clean and dirty merges and atomics (replay in a clean line, SLVERR
       in a dirty line when the atomic's own words are bad, poison kept in the other words), poison, credits,
       atomics to one line in order, atomics to alternating banks starting every cycle, the ECC code for
       every single-bit flip
   * - ``unit-atomic``
     - ``idl_atomic``
     - every operation, size, endianness and aligned offset in the line against an integer model written
       from the AXI5 rules, operands at the carry and sign boundaries, matching and failing compares, a new
       operation every cycle with results in order at the fixed latency, reset with operations in flight
   * - ``unit-slice``
     - ``idl_slice``
     - the slice's units together: read data, write acknowledgements, retirements, events, clamped outputs
       while not powered
   * - ``unit-reconfig``
     - ``idl_reconfig``
     - against models of the bucket map (random flip delay, four hold queues), the slices (walks, miss entry
       marks, idle, tag initialization) and the power controllers (random accept delay and deny): usage
       counts per period, policy decisions at exact thresholds and ties, step order of every power-down,
       power-up, return and move, flip targets, accepted and refused commands and walks, Q-channel
       handshakes, interrupt causes, at 16 and 2 slices
       while not powered, walks through the control port with their filters, steal rate and write-back
       fence, draining writes and reads, a walker slot against a full write-back buffer and a stream of
       write-throughs, retirement marks, idle

Top-level tests
---------------

``make top-tests`` runs them on a reduced build (64 sets per slice) and, for the performance targets, on the
full-size build. Every read's data and response, every write response and the final memory image are checked
against the reference model, and every transaction against the completion bound. Every test starts from a
random state of every flop and RAM. A test listed in ``dv/known_failures.txt`` still runs and is reported.

Each slice's Q-channel is answered by a power controller model that accepts or denies each request after a
random delay, with the deny rate and the delays set per test. It fails a test when ``qreqn`` rises before the
request was answered, falls again in Q_EXIT or Q_CONTINUE, when ``qactive`` is low in Q_RUN or high in
Q_STOPPED (after eight cycles of synchronization), and when a ``BUCKET_TABLE`` readback maps a bucket to a slice
whose ``qreqn`` has been low for more than four cycles. The reconfiguration and walk tests end by reading every
written line back, running a clean walk of every slice in service and comparing the downstream image with the
model. After a walk, memory must hold the latest data of every covered line that was not written since the
walk started, and serialized reads, counted in ``EVENT[s][MISS]``, must hit after a clean and miss after a
clean and invalidate.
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
   * - ``hitclass``, ``hitclass_normal``
     - exact hit class and miss count on serialized traffic, partition masks changed and emptied
       (``hitclass`` is a known failure until reserve storage is built)
   * - ``dr1``, ``dr2``, ``dr3``, ``dr11``, ``dr12``
     - the design review cases of the same names
   * - ``ecc_single``, ``ecc_double_read``, ``ecc_single_merge``
     - corrected and uncorrectable data on reads and merges, counters, log, interrupt
   * - ``ecc_clean_partial_write``, ``ecc_dirty_partial_write``, ``ecc_dirty_covering_write``,
       ``ecc_evict_poison``
     - writes meeting uncorrectable words in clean and dirty lines, poison on write-back
   * - ``ecc_lock_victim``, ``ecc_evict_log``
     - a locked line offered as the only victim of a fill (known failure, see the README), the error log of an
       evicted line
   * - ``busy_line_writes``
     - eight ports writing one line under other traffic, with the completion bound on every transaction
   * - ``ecc_atomic``, ``ecc_atomic_credits``
     - atomics meeting an uncorrectable word in a clean line (performed on memory's copy) and in a dirty line
       (SLVERR, nothing changed), and more clean-line replays on one slice than it has read credits
   * - ``ecc_reserve_move``
     - known failure until reserve storage is built
   * - ``throughput``
     - sustained-throughput target, full size
   * - ``hit_latency``
     - unloaded direct-hit latency target, full size
   * - ``power_down_up``, ``power_cycle_many``
     - power-down and power-up under traffic from eight ports, the flip target, sequence status, service,
       power state and return order, the home rule at the end; repeated across slices with random accept
       delays and denies and several slices off at once
   * - ``policy_skew``
     - usage counters and the policy: cold slices powered down least used first down to MIN_LIVE, then hot
       hosts bring the off slices back lowest first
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
   * - ``reset_mid_power_down``, ``reset_mid_power_up``
     - global reset at each step of a power sequence, with an access in the first cycle after it
   * - ``walk_clean_range``, ``walk_clean_inv_range``, ``walk_bucket_mask``, ``walk_whole_slice``
     - walks by range, bucket mask and whole slice, without and with traffic: lines written, WRITEBACK,
       memory image, hits and misses afterwards, a second walk that writes nothing, the steal rate
   * - ``walk_refused_busy``
     - walk starts refused on a busy slice, with OP 0, during a sequence and out of service, walks of two
       slices at once
   * - ``perf_drain_under_traffic``
     - the reconfiguration target on the reduced build, with the drain budget scaled by sets per slice plus
       2,000 cycles
   * - ``reconfig_under_traffic``
     - reconfiguration-under-traffic target, full size, with a slice whose 12 normal ways are all dirty

Planned tests
-------------

These cases are stated in the specification and in the design review table. Their tests wait for the units
they exercise.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``sr1_walk_unit_reserve_move``
     - the second review's case of a reserve move during a walk
   * - ``dr1_replay_reentry_ecc``
     - the remaining counterexample of the pipeline model
   * - ``conflict_relief``
     - the conflict-relief target

Cover points
------------

Each unit testbench fails unless its named scenarios were each reached at least once (for example a merge into
an entry with four targets, a fetch held by the write-back buffer, a stalled port bypassed, a clean-line
merge replayed by its ECC result). The Murphi models fail on a cover point not reached. Line and branch
coverage of the RTL is not measured yet.

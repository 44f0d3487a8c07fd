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
     - INCR, WRAP, narrow, unaligned, FIXED and illegal bursts, atomics answered SLVERR, line split order and
       masks, R data and order per ID, B per ID, read buffer slot reuse, reset in mid-traffic with an access in
       the first cycle after it
   * - ``unit-bucket_map``
     - ``idl_bucket_map``, ``idl_xbar_req``, ``idl_xbar_rsp``
     - every in-flight counter against its own count every cycle (12 increment and 16 decrement sources),
       reset mapping, routing to the slice the table names, order per port and slice pair, no head-of-line
       blocking between slices, at 16 and 2 slices
   * - ``unit-mem_port``
     - ``idl_mem_port``
     - 16 slices by 4 ports of reads and writes with same-line collisions, 150 to 300 cycles of memory
       latency, backpressure on every channel, out-of-order responses and injected errors, same-line order
       downstream, trackers, drain share, error log
   * - ``unit-regs``
     - ``idl_regs``
     - every register, reset values, W1C, PSTRB, PSLVERR, counters, first-error log, interrupt
   * - ``unit-tag_pipe``
     - ``idl_tag_pipe``
     - hit, miss, merge, replay, victim way, PLRU bits and issued commands against a reference tag model,
       back-to-back same-set and same-line traffic, full MSHR and write-back buffer, masks changed and
       emptied, fills, ECC re-runs, draining write hits and misses, later write-throughs merged into a
       waiting entry, walker slots under traffic with their write-backs, filters, replays and unit lock
   * - ``unit-mshr``
     - ``idl_mshr``
     - merges, full-line writes without fetch, fetch held behind a write-back entry, downstream errors, all
       entries busy, answers and retirements in order
   * - ``unit-wbb``
     - ``idl_wbb``
     - per-port order, a stalled port not blocking the others, data from the allocation and from the array,
       status until the memory port takes an entry, later write-throughs merged into the youngest waiting
       entry of their line after a claim, a draining write laid over the line read from the array
   * - ``unit-data_array``
     - ``idl_data_array``
     - reads, writes, merges, evictions, moves and swaps inside and between banks against a reference
       memory, single-bit correction,
       double-bit detection in clean and dirty merges, poison, credits, the ECC code for every single-bit
       flip
   * - ``unit-slice``
     - ``idl_slice``
     - the slice's units together: read data, write acknowledgements, retirements, events, clamped outputs
       while not powered, walks through the control port with their filters, steal rate and write-back
       fence, draining writes and reads, a walker slot against a full write-back buffer and a stream of
       write-throughs, retirement marks, idle
   * - ``unit-rsv_store``
     - ``idl_rsv_store``
     - every reserve-row outcome against a model of the normal sets and reserve rows: direct and indirect
       hits, swap into an invalid way and with a dirty victim, a line left in reserve storage by an empty
       mask, victim moves to the lowest free entry, the LRU entry of a full row freed with its write-back,
       reserve storage switched off and on under traffic, moves and fill steps replaying under the walk unit
       lock and behind a write of their group, walker slots with filters, drops

Top-level tests
---------------

``make top-tests`` runs them on a reduced build (64 sets per slice) and, for the performance targets, on the
full-size build. Every read's data and response, every write response and the final memory image are checked
against the reference model, and every transaction against the completion bound. Every test starts from a
random state of every flop and RAM. A test listed in ``dv/known_failures.txt`` still runs and is reported.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``smoke``, ``random``
     - single accesses, then random traffic from eight ports with backpressure on every channel
   * - ``bursts``, ``illegal``, ``exclusive``
     - burst shapes, SLVERR cases, exclusive accesses
   * - ``atomics``
     - every atomic operation (known failure: the atomic unit is not built)
   * - ``mem_errors``
     - downstream read and write errors
   * - ``reset``, ``rand_init``
     - global reset in mid-traffic with an access in the first cycle after it, random start state
   * - ``hitclass``, ``hitclass_normal``
     - exact hit class and miss count on serialized traffic, partition masks changed and emptied
   * - ``hitclass_reserve_lru``
     - exact hit class and counters on serialized traffic that overflows reserve rows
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
   * - ``ecc_atomic``
     - known failure until the atomic unit is built
   * - ``ecc_reserve_move``
     - errors and poison carried by a line moved into reserve storage and swapped back
   * - ``throughput``
     - sustained-throughput target, full size
   * - ``hit_latency``
     - unloaded direct-hit and indirect-hit latency targets, full size
   * - ``conflict_relief``
     - conflict-relief target, full size: the same trace with reserve storage off and on, one eighth of the
       sets under four times the pressure (known failure while RSV_ENABLE is unmapped)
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
   * - ``power_down_full_reserve``
     - power-down under traffic of a slice whose normal and reserve storage hold only dirty lines, then the
       memory image; the drain time is printed and is compared with target 3 only on the full-size build

Planned tests
-------------

These cases are stated in the specification and in the design review table. Their tests wait for the units
they exercise.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``dr4_walker_wbb_reserve``, ``dr5_walk_fence``, ``dr6_hold_departure_count``,
       ``dr8_move_races_power_down``
     - walker write-back reservation, the walk's write-back fence, hold-queue departures, firmware moves
       racing a power-down
   * - ``sr2_mask_until_flip``, ``sr3_hold_bound_in_crossbar``, ``sr5_busy_line_drain``
     - the second review's cases on the draining mask through HELD, requests bound for a hold queue, and one
       busy line during a drain
   * - ``drain_fill_mask_race``, ``dr3_nonfill_targets``, ``dr3_atomic_drain``, ``dr1_replay_reentry_ecc``
     - the remaining counterexamples of the pipeline model
   * - ``power_down_atomic_in_mshr``, ``write_in_flip_cycle``, ``read_after_write_through``,
       ``drain_double_error``, ``deny_then_return``
     - the corner cases of the requirements
   * - ``reconfig_under_traffic``
     - the reconfiguration target

Cover points
------------

Each unit testbench fails unless its named scenarios were each reached at least once (for example a merge into
an entry with four targets, a fetch held by the write-back buffer, a stalled port bypassed, a clean-line
merge replayed by its ECC result). The Murphi models fail on a cover point not reached. Line and branch
coverage of the RTL is not measured yet.

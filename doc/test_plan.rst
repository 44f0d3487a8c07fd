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
     - ``idl_regs``
     - every register, reset values, W1C, PSTRB, PSLVERR, counters, first-error log, interrupt
   * - ``unit-tag_pipe``
     - ``idl_tag_pipe``
     - hit, miss, merge, replay, victim way, PLRU bits and issued commands against a reference tag model,
       back-to-back same-set and same-line traffic, full MSHR and write-back buffer, masks changed and
       emptied, fills, ECC re-runs
   * - ``unit-mshr``
     - ``idl_mshr``
     - merges, full-line writes without fetch, fetch held behind a write-back entry, downstream errors, all
       entries busy, answers and retirements in order
   * - ``unit-wbb``
     - ``idl_wbb``
     - per-port order, a stalled port not blocking the others, data from the allocation and from the array,
       status until the memory port takes an entry
   * - ``unit-data_array``
     - ``idl_data_array``
     - reads, writes, merges, evictions and moves against a reference memory, single-bit correction,
       double-bit detection in clean and dirty merges, poison, credits, the ECC code for every single-bit
       flip
   * - ``unit-slice``
     - ``idl_slice``
     - the slice's units together: read data, write acknowledgements, retirements, events, clamped outputs
       while not powered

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
   * - ``ecc_atomic``, ``ecc_reserve_move``
     - known failures until the atomic unit and reserve storage are built
   * - ``throughput``
     - sustained-throughput target, full size
   * - ``hit_latency``
     - unloaded direct-hit latency target, full size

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
   * - ``sr1_walk_unit_reserve_move``, ``sr2_mask_until_flip``, ``sr3_hold_bound_in_crossbar``,
       ``sr5_busy_line_drain``
     - the second review's cases on reserve moves during a walk, the draining mask through HELD, requests
       bound for a hold queue, and one busy line during a drain
   * - ``drain_fill_mask_race``, ``dr3_nonfill_targets``, ``dr3_atomic_drain``, ``dr1_replay_reentry_ecc``
     - the remaining counterexamples of the pipeline model
   * - ``power_down_atomic_in_mshr``, ``write_in_flip_cycle``, ``read_after_write_through``,
       ``drain_double_error``, ``deny_then_return``
     - the corner cases of the requirements
   * - ``reconfig_under_traffic``, ``conflict_relief``
     - the reconfiguration and conflict-relief targets

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs in ``formal/``. Each job wraps units in a harness whose inputs are
free apart from the stated assumptions, and the target fails if any proof fails or ends undecided. The proofs
run at two slices and the full bucket count of 256. The bucket count is a package constant, so it is not
reduced; instead every request carries only its bucket, port and a tag bit, and the data, mask and address
fields are held at zero, so that the storage for them drops out of the model. A property of one bucket is
checked for a watched bucket chosen by a parameter. The bucket map is proven for buckets 0 and 1 (one of
each home slice) and 255, and the handoff job runs for bucket 1. The per-bucket logic is one generate
loop, so the other buckets differ only in their index.

Tag-level single placement needs the slices and is not proven. It is covered in simulation by the slice's
own bound checkers.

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

Properties
~~~~~~~~~~

The checkers are ``rtl/check/idl_handoff_prop.sv`` and ``rtl/check/idl_hold_queue_prop.sv``. Yosys takes a
clocked property of one expression, so each checker holds a formal form and a concurrent SVA form of every
property. The concurrent form is bound into the crossbar testbench for every bucket and every hold queue
(``dv/unit/bucket_map/handoff_props.sv``), so ``make unit-bucket_map`` runs them in the simulator. In
simulation the checker learns a request's path at the slice input from the crossbar's own record of which
source loaded its output register; in the proof it reads the tag bit that the harness set from the table.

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
       so a queue is freed only when they are zero
   * - ``one_slice_at_a_time``
     - a slice takes a request of the bucket only while no other slice holds one unretired (order per
       bucket across the move)
   * - ``arrives_at_mapped_slice``
     - every request of the bucket is taken by the slice that the table names for the bucket in that cycle;
       the old slice takes none after the flip
   * - ``hold_leaves_after_flip``, ``direct_before_flip``
     - a hold queue sends only after the flip, and no routed request is left in the crossbar after it
   * - ``traced_leaves_in_order``, ``pop_only_when_stored``, ``stored_within_depth``,
       ``empty_when_nothing_stored``, ``traced_within_stored``
     - a traced request, any one chosen at its push, leaves its hold queue unchanged exactly when every
       request pushed before it has left, so nothing is lost, duplicated or reordered
   * - ``leaves_only_after_flip``, ``offers_head_after_flip``
     - a hold queue offers its head only after the flip, and within one cycle of it

The bucket map job states ``counter_exact``, ``flip_with_nothing_in_flight`` and ``held_owns_queue`` of
the bound checker ``idl_bucket_map_chk`` in the formal form, and that checker runs in every simulation. The
hold queue job's lemmas read the queue's internals and have no simulation form beyond the checker's
``queue_count``.

Jobs
~~~~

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
     - unbounded proof, 4 s
   * - ``bucket_map.sby``, tasks ``prove_0``, ``prove_1``, ``prove_255``
     - ``idl_bucket_map``
     - ``counter_exact`` against the raw events, a flip only with every event of the bucket counted and the
       count zero, a flip only while HELD, a HELD bucket owning exactly one queue
     - k-induction, smtbmc with boolector, depth 6
     - unbounded proof for buckets 0, 1 and 255, about 70 s each
   * - ``handoff.sby``, task ``bmc_1``
     - ``idl_bucket_map``, ``idl_xbar_req``, four ``idl_hold_queue``
     - every property of ``idl_handoff_prop`` and ``idl_hold_queue_prop``
     - bounded, abc bmc3, 10 cycles from reset
     - no failure in 10 cycles, 4 to 5 minutes

``make formal`` takes about 8 minutes. The tasks ``bmc_0`` and ``bmc_255`` of the handoff job watch
buckets 0 and 255 and also pass, in 4 to 6 minutes each, but are left out of the target to keep it within 15
minutes. The handoff job is bounded. By the pipeline depths, ten cycles from reset reach a flip at cycle 6 followed
by departures from the hold queue, or a flip at cycle 9 after a request routed to the old slice has retired,
but not both in one trace, and not the return to NORMAL. Deeper runs took longer than the five minutes
allowed for one job. Beyond ten cycles the handoff properties are shown only by simulation, and in part by
the unbounded bucket map and hold queue proofs.

Cover points
------------

Each unit testbench fails unless its named scenarios were each reached at least once (for example a merge into
an entry with four targets, a fetch held by the write-back buffer, a stalled port bypassed, a clean-line
merge replayed by its ECC result). The Murphi models fail on a cover point not reached. Line and branch
coverage of the RTL is not measured yet.

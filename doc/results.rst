Implementation results
======================

RAM macros
----------

Every RAM wrapper instance of more than 4,096 bits is built from the platform's SRAM macros
(``fakeram7``, one port without a write mask) or register file macros (``fakeregfile``, one read and one
write port) when ``IDL_RAM_MACROS`` is defined, as synthesis does. The wrapper picks, among the macros of
its kind, the one whose tiles take the least placement area with a 2 um halo, and tiles the array in rows
of macros selected by the upper address bits. Smaller arrays stay in flip-flops. Simulation uses the
behavioural model of each wrapper, which loses its contents over a slice power cycle. Every model has the
simulation-only function ``flip_bits(addr, mask)``, which XORs ``mask`` into the stored word.
``make unit-ram`` runs the wrappers of the design's sizes against a reference, as behavioural models and
as macro tiles with the macro models of ``rtl/common``.

.. list-table::
   :header-rows: 1

   * - array
     - words x bits
     - macro
     - macros per slice
   * - data array, two banks
     - 8,192 x 576 each
     - ``fakeram7_2048x39``, 4 x 15 per bank
     - 120
   * - tag rows
     - 1,024 x 419
     - ``fakeregfile_128x64``, 8 x 7
     - 56
   * - reserve tag rows, one per fellow group
     - 256 x 591
     - ``fakeregfile_128x64``, 2 x 10
     - 20
   * - MSHR write overlay and memory line
     - 48 x 576, 48 x 512
     - ``fakeregfile_64x64``, 9 and 8
     - 17
   * - MSHR atomic operands and results
     - 48 x 271, 48 x 288
     - ``fakeregfile_64x64``, 5 and 5
     - 10
   * - write-back buffer allocation and eviction lines
     - 32 x 576, 32 x 512
     - ``fakeregfile_32x46``, 13 and 12
     - 25

A slice holds 248 macros. Outside the slices each ingress port's read data buffer (64 x 512) takes 8
``fakeregfile_64x64``, 64 in all, and each of the four hold queues (16 x 662) takes 15
``fakeregfile_32x46``, 60 in all. The design holds 4,092 macros. These counts are those of the
synthesized netlists of ``make synth``.



Synthesis
---------

Synthesis runs for the ASAP7 platform at its slow corner with the 533 MHz clock of ``syn/idl.sdc``. Every
block port has a fifth of the period outside it. Slack is the synthesis estimate, which adds wires, the
clock tree and port buffers to the netlist. Synthesis gives spare time back as area, so a met clock shows as a
slack of a few picoseconds.

Paths between units
~~~~~~~~~~~~~~~~~~~

``make synth-joined`` synthesizes the full-size top with every unit but the slices kept, each slice as a
black box whose pins are timed by a default guess (outputs valid at 40% of the period, inputs due at 60%).
``make synth-two-slices`` synthesizes the whole design with two full-size slices and every unit kept.

The latest ``make synth-joined`` timed commit ``e0ff5db``, with the pipelined memory port and the border
changes of the hold queue, the write gather and the round-robin arbiter, before the walk command (which
changes only the boxed slices and the downstream port function). It missed by 643 ps with the clock out of
reach, in 3,064,433 cells and 618,896 flip-flops. Its latest path is the write gather of ingress port 1, from
the queue head's address (``u_wr_gather.aw_head[44]``) through the increment of its upper bits to the beat
address (``cur_addr[46]``), a path that the ingress port meets alone (+14.6 ps). The write gather's path was
-385 ps in a run before its incremented upper bits got a register of their own and -644 ps after, the second
of two attempts. Within the run the memory port's own estimate is -20.5 ps (1,436,590 cells, 216,570
flip-flops, 104 ``fakeregfile_128x64`` macros, against -3,637 ps before its pipelining), each ingress port
-15.6 to -19.4 ps, the response crossbar -18.9 ps, the registers -6.3 ps, the request crossbar +0.2 ps and
the bucket map +6.0 ps. The 20 worst estimate paths lie between -20.5 and -18.2 ps: the
memory port's registered error outputs (``mem_error_valid``, ``mem_write_error``, ``mem_read_error``), ingress
``out_req_q`` to ``line_req.req``, the memory port's write take into a tracker's ``go`` flag, and the
response crossbar's ``out_valid`` to ``port_rsp.valid``. A second run with the write gather's ``cur_addr`` endpoints cut, to list the paths behind it, had not
finished when this was written. ``make synth-two-slices`` timed commit ``8852595``, the RTL of this round with the walk command and the
draining merges. It missed by 699 ps with the clock out of reach, in 3,016,610 cells and 567,707
flip-flops. Its latest path runs in a slice's write-back buffer, from ``u_wbb.entry_valid[0]`` through the
ranks of the free entries that a walker slot takes to ``free_count``. The 20 worst estimate paths are all in
the slices: the same ranks into ``entry_bucket`` (-401 to -412 ps), the MSHR file's entry state into its
free count (-413 and -424 ps), the tag pipeline's stage 3 operation into the reserve walk's ``covered``
flags (-388 and -395 ps), ``powered`` into the response RAMs and ``line_req.ready`` (-220 to -284 ps), and
the MSHR file's registered fetch line to ``mem_rd`` (-118 to -139 ps). Within that run the memory port's
estimate is -89.9 ps, the ingress ports -13.9 to -20.0 ps, the response crossbar -12.8 ps, the registers
-11.1 ps, the bucket map -7.6 ps and the request crossbar +3.9 ps. The slice alone on the same commit misses
by 410 ps (``make synth-idl_slice``: 340,314 cells, 65,872 flip-flops, 288 macros), led by the write-back
buffer's walker allocation into ``entry_bucket`` (-399 to -410 ps) and ``powered`` into the response RAMs
(-163 to -198 ps), against +10.6 ps before the walk command.

The runs of an earlier round timed commit ``5a18ba1``: the previous memory port with one queue per slice and port, the
slice's response RAMs, and the usage block's counters in 8-bit segments with registered carry flags and the
policy's threshold products over two cycles. They ran before the memory port's separate read and write
queues, the write gather's head register, the write-back buffer's second output slot and the swap queue
change were merged. ``make synth-joined`` was run once more on commit ``02ae64e``, with all of these: it missed by 4,262 ps
with the clock out of reach, in 3,203,784 cells and 604,272 flip-flops, of which the memory port has
1,554,851 cells, 202,266 flip-flops, 80 ``fakeregfile_128x64`` macros and an estimate of -3,637 ps (from its
write error line into the trackers' per-ID list tails), while every other unit was within 20 ps as before.
Its latest path runs inside the memory port from the write tracker allocation index to the tracker state.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - flip-flops
     - macros
     - whole design
     - make target
   * - full size, slices as boxes, before the usage counter change
     - 2,327,293
     - 563,850
     - 124
     - missed by 374 ps
     - ``make synth-joined``
   * - full size, slices as boxes, ``5a18ba1``
     - 2,364,799
     - 571,936
     - 124
     - missed by 278 ps
     - ``make synth-joined``
   * - two slices, all kept, ``5a18ba1``
     - 1,979,918
     - 439,465
     - 698
     - missed by 271 ps
     - ``make synth-two-slices``
   * - full size, slices as boxes, ``e0ff5db`` (pipelined memory port)
     - 3,064,433
     - 618,896
     - 228
     - missed by 643 ps, clock out of reach
     - ``make synth-joined``
   * - two slices, all kept, ``8852595`` (walk command, draining merges)
     - 3,016,610
     - 567,707
     - 804
     - missed by 699 ps, clock out of reach
     - ``make synth-two-slices``

With the usage counters in segments, synthesis no longer reports the clock out of reach, so no run with a
cut endpoint was needed. The latest path of ``make synth-joined`` is the write gather of ingress port 1
(``u_wr_gather.u_aw_queue.head[3]`` to ``cur_addr[47]``), at -278 ps: the queue's head pointer fans out to
every bit of the read select and the beat address increment. The write gather now keeps its oldest address
entry in a register in front of its queue, which has not been synthesized. The latest path of ``make
synth-two-slices`` runs inside a slice, from the MSHR file's entry state (``u_mshr.state[132]``) to the
present-entry arbiter's priority mask (``u_present_arb.priority_mask[46]``), at -271 ps, while the slice's
own estimate is +11.0 ps. The 20 worst estimate paths of ``make synth-joined`` lie between -18.1 and
-14.7 ps, all from an ingress port's registered request (``out_req_q``) to its output ``line_req.req``.
Those of ``make synth-two-slices`` lie between -24.5 and -14.0 ps: ingress ``out_valid_q`` and
``out_req_q`` to ``line_req``, and the memory port's registered response to a slice (``u_rsp.rsp`` and
``rsp_valid`` to ``rsp_out``, -19.2 to -17.5 ps). Each of these is a register driving a unit output, whose
budget is set by the wire to the reading unit, so only another register stage would close it.

The estimate per unit within the runs of ``5a18ba1`` (the units of ``make synth-two-slices`` are built at
two slices, so the crossbars, bucket map, registers and memory port are smaller there):

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - cell area (um2)
     - flip-flops
     - macros
     - worst slack (ps), ``make synth-joined``
     - worst slack (ps), ``make synth-two-slices``
   * - ``idl_bucket_map``
     - 98,582
     - 10,732
     - 7,912
     - 0
     - +1.1
     - -8.4
   * - ``idl_ingress`` (each of 8)
     - 79,869 to 80,533
     - 10,184 to 10,213
     - 18,132
     - 8
     - -14.7 to -18.1
     - -13.9 to -24.5
   * - ``idl_xbar_req``
     - 344,826
     - 46,385
     - 82,020
     - 0
     - +2.3
     - +1.3
   * - ``idl_xbar_rsp``
     - 475,813
     - 72,048
     - 149,176
     - 0
     - -12.6
     - -6.1
   * - ``idl_mem_port``
     - 721,532
     - 94,659
     - 169,938
     - 0
     - -14.6
     - -19.2
   * - ``idl_regs``
     - 30,206
     - 3,606
     - 6,009
     - 0
     - -8.6
     - -10.1
   * - top's own logic
     - 52,294
     - 6,589
     - 11,825
     - 60
     - -8.3
     - -8.1
   * - ``idl_slice`` (two slices)
     - 319,606 and 320,351
     - 39,492 and 39,533
     - 61,609 each
     - 287 each
     - boxed
     - +13.8 and +11.0

The borders changed the flip-flops of the request crossbar from 76,616 to 82,004, of the response crossbar
from 140,568 to 149,176, of the bucket map from 7,812 to 7,912 and of the registers from 5,927 to 6,007 (``make
synth-joined`` before and after).

Later changes were synthesized unit by unit, each unit alone with ``make synth-UNIT`` on its own RTL before
and after the change, and not joined. The slice's read and MSHR response slots (16 and 8 lines of 530 bits)
and the replay table's requests moved into RAMs behind an output stage that picks the next slot a cycle
ahead. The ingress port takes the request crossbar's ready into a skid register instead of its grants. The
response crossbar builds each port's grant one-hot, and the usage block registers its period end a cycle
ahead, one copy per slice counter (in ``make synth-top`` the usage block's failing endpoints before
buffering fell from 5,771, worst -401 ps, to 746, worst -192 ps). The slice was measured before the memory
port change, which also altered its memory interface.

.. list-table::
   :header-rows: 1

   * - unit
     - flip-flops before and after
     - cell area before and after (um2)
     - macros before and after
     - worst slack before and after (ps)
     - make target
   * - ``idl_slice``
     - 78,616 and 61,605
     - 46,829 and 39,120
     - 248 and 287
     - +4.0 and +1.0
     - ``make synth-idl_slice``
   * - ``idl_ingress``
     - 17,472 and 18,132
     - 9,858 and 10,251
     - 8 and 8
     - +10.0 and +1.5
     - ``make synth-idl_ingress``
   * - ``idl_xbar_rsp``
     - 149,176 and 149,176
     - 72,057 and 72,369
     - 0 and 0
     - +11.0 and +38.0
     - ``make synth-idl_xbar_rsp``
   * - top with the units as boxes
     - 9,042 and 9,040
     - 5,085 and 5,135
     - 60 and 60
     - -6.0 and +7.0
     - ``make synth-top``

Across 16 slices the response RAMs save some 272,000 flip-flops and add 624 ``fakeregfile_32x46`` macros.
The response crossbar's queues are 1,060 bits each, below the RAM limit, and sharing a RAM between them
would need up to 16 writes or 8 reads per cycle. The rewritten memory port keeps write data in a RAM between
take and issue, but its line and run search arrays (some 26,000 flip-flops) and per-ID lists (some 8,400)
need a parallel search. ``make synth-joined`` gives it 202,266 flip-flops (about 50,600 per downstream
port), against 169,949 before. The data array bank queues are still flip-flops.

Units alone
~~~~~~~~~~~

``make synth`` synthesizes each unit alone and the top with the units as boxes. The table below was
measured on an earlier round's RTL. In the latest round each unit was synthesized alone on its own branch
before the merge (``make synth-UNIT``): ingress +14.6 ps (79,354 cells, 18,171 flip-flops, 8 macros), slice
+10.6 ps (325,676 cells, 64,237 flip-flops, 287 macros), request crossbar +5.6 ps (330,051 cells, 82,020
flip-flops), bucket map +55.0 ps (80,103 cells, 7,912 flip-flops), response crossbar +38.0 ps (486,931 cells,
149,176 flip-flops), registers +5.9 ps (29,567 cells, 6,017 flip-flops), the top with the units as boxes
+10.0 ps (53,186 cells, 11,833 flip-flops, 60 macros), and the pipelined memory port -275 ps (1,414,407 cells,
216,573 flip-flops, 104 macros, 202,277 flip-flops before its pipelining). On the merged tree, with the walk
command and the draining merges, the slice alone misses by 410 ps (see above).

.. list-table::
   :header-rows: 1

   * - unit
     - places
     - cells
     - cell area (um2)
     - flip-flops
     - macros
     - worst slack (ps)
     - make target
   * - ``idl_ingress``
     - 8
     - 77,206
     - 9,858
     - 17,472
     - 8
     - +10
     - ``make synth-idl_ingress``
   * - ``idl_bucket_map``
     - 1
     - 79,029
     - 9,261
     - 7,812
     - 0
     - +25
     - ``make synth-idl_bucket_map``
   * - ``idl_xbar_req``
     - 1
     - 320,263
     - 43,036
     - 76,632
     - 0
     - +2
     - ``make synth-idl_xbar_req``
   * - ``idl_xbar_rsp``
     - 1
     - 405,124
     - 63,628
     - 140,568
     - 0
     - +59
     - ``make synth-idl_xbar_rsp``
   * - ``idl_slice``
     - 16
     - 331,668
     - 43,213
     - 74,236
     - 248
     - +27
     - ``make synth-idl_slice``
   * - ``idl_mem_port``
     - 1
     - 733,659
     - 95,090
     - 169,949
     - 0
     - +7
     - ``make synth-idl_mem_port``
   * - ``idl_regs``
     - 1
     - 29,280
     - 3,467
     - 5,927
     - 0
     - +7
     - ``make synth-idl_regs``
   * - top with the units as boxes
     - 1
     - 41,497
     - 5,159
     - 9,033
     - 60
     - +3
     - ``make synth-top``
   * - whole design
     -
     - 7,533,188
     - 989,910
     - 1,737,473
     - 4,092
     -
     - ``make synth`` (sum)

The whole design row adds up each unit times its places. The slice's one latch is that of its clock gate.
The macros of a slice take 431,629 um2, those of all 16 slices 6.91 mm2, and the design's 6.93 mm2.

In that earlier run every block met the clock alone. The top's closest path, +3 ps, is the policy scan of the
reconfiguration controller: from the registered usage read (``u_reconfig.u_usage.read_count``) through the
scaling by 100, written as three shifted copies added up, into ``stage_a_scaled``. Synthesis builds the sum
as a ripple chain of 27 full adders and two majority cells, 33 cells in all. The same path missed by 17 ps
in a run before the Q-channel controller's stopped flag got its own flop, a change that does not touch it,
so it is within the spread of synthesis. The closest paths of the units are these.

.. list-table::
   :header-rows: 1

   * - unit
     - start
     - end
     - cells
     - slack (ps)
   * - ``idl_xbar_req``
     - a port queue head (``g_port[4].g_queue[4].u_queue.head``)
     - output ``hold_depart[0]``
     - 26
     - +2
   * - ``idl_mem_port``
     - ``g_port[1].u_chan.b_id_q[6]``
     - ``g_port[1].u_chan.u_track.alloc_idx[0]``
     - 29
     - +7
   * - ``idl_regs``
     - input ``events[13].pulse[7]``
     - ``u_status.event_count[735]``
     - 42
     - +7
   * - ``idl_ingress``
     - input ``line_rsp.rsp[520]``
     - ``u_rdb.next_valid[50]``
     - 23
     - +10
   * - ``idl_bucket_map``
     - input ``lookup_bucket[11]``
     - output ``lookup_slice[6]``
     - 12
     - +25
   * - ``idl_slice``
     - a data array bank's macro row of the last read (``u_data_array.gen_bank[0].u_bank.u_ram.g_store.read_row[0]``)
     - write data of a data array macro (``...g_row[0].g_col[3].g_kind.u_macro/wd_in[28]``)
     - 34
     - +27
   * - ``idl_xbar_rsp``
     - a slice queue count (``g_slice[4].g_queue[4].u_queue.count[0]``)
     - ``out_rsp[4][211]``
     - 17
     - +59

The slice's closest output is ``line_rsp.rsp``, which leaves the slice 1,037 ps after the clock edge (from
``reset_chain[1]`` through 21 cells, +38 ps against its budget).


Layout
------

``make pnr`` places and routes each block alone for ASAP7 from one configuration (``pnr/config.mk``, chosen by
``BLOCK``) and one SDC (``pnr/idl.sdc``), at 1,875 ps at the slow (WC) and fast (BC) corners, with the RAM
wrappers on the platform's macros. Every port but the clock has a maximum delay of 20% and a minimum of 5% of the
period outside the block. The reset is a false path until the clock tree step, and timed from then on. Each
block is then proved equal to its RTL by the equivalence checker, and ``pnr/summary.py`` reads the reports and
fails on a missing report or section, an unparsed line, a net left unrouted, a router DRC violation or a
negative slack. The figures below come from one ``make pnr`` on commit ``56d1100``, and ``pnr/summary.py``
was run over the eight blocks that it had finished while it went on with the slice.
Cells are standard cells after layout, with buffers and taps and without fill.

.. list-table::
   :header-rows: 1

   * - block
     - size
     - cells
     - area (um2)
     - macros (um2)
     - utilization
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - routed nets
     - DRC
     - equivalence
   * - ``idl_hold_queue``
     - one queue
     - 9,173
     - 799
     - 15 (1,532)
     - 48.7%
     - +877.7 / +29.6
     - +1,009.4 / +18.9
     - 8,758 of 8,758
     - 0
     - equal
   * - ``idl_reconfig``
     - 4 slices
     - 25,981
     - 3,093
     - 0
     - 48.0%
     - +157.6 / +28.9
     - +869.7 / +29.2
     - 27,277 of 27,277
     - 0
     - equal
   * - ``idl_regs``
     - 16 slices
     - 37,828
     - 4,614
     - 0
     - 45.9%
     - +336.2 / +44.2
     - +936.6 / +38.2
     - 40,016 of 40,016
     - 0
     - equal
   * - ``idl_bucket_map``
     - 4 slices
     - 56,393
     - 7,290
     - 0
     - 43.5%
     - +779.0 / +53.3
     - +972.3 / +36.6
     - 61,674 of 61,674
     - 0
     - equal
   * - ``idl_ingress``
     - one port
     - 118,796
     - 14,486
     - 8 (1,873)
     - 49.0%
     - +282.4 / +35.1
     - +736.3 / +31.7
     - 116,488 of 116,488
     - 0
     - equal
   * - ``idl_xbar_rsp``
     - 2 slices
     - 94,696
     - 13,396
     - 0
     - 45.9%
     - +786.3 / +71.9
     - +959.5 / +31.9
     - 92,602 of 92,602
     - 0
     - equal
   * - ``idl_xbar_req``
     - 2 slices
     - 298,348
     - 37,971
     - 0
     - 51.6%
     - +179.5 / +32.2
     - +725.3 / +30.1
     - 302,022 of 302,022
     - 0
     - equal
   * - ``idl_mem_port``
     - 2 slices, 32 trackers per port
     - 487,087
     - 59,548
     - 56 (5,720)
     - 49.2%
     - +206.8 / +63.5
     - +903.4 / +9.6
     - 480,654 of 480,654
     - 0
     - equal
   * - ``idl_slice``
     - 4 sets
     - 457,038
     - 55,653
     - 97 (29,615)
     - 45.6%
     - +37.8 / +13.2
     - +561.4 / -1.1
     - 446,229 of 446,229
     - 0
     - equal

Every fabric block and the memory port passed: every net routed, no router DRC violation, no negative
slack at either corner, and equal to its RTL. The memory port ran in 1,040 s, and its figures equal those of
its run on commit ``e0ff5db``, whose RTL it shares. The slice was still in its equivalence check when this was
written, so its row gives the run on an earlier tree (``make pnr-slice``), before the write-back buffer's
second output slot and the swap queue change, with its RAMs on 6 ``fakeram7_256x256``, 27
``fakeregfile_64x64`` and 64 ``fakeregfile_32x46`` macros. That run misses hold at the fast corner by 1.1 ps
after two attempts, on a register-to-register path in the tag pipeline (``u_tag_pipe.u_lookup.s2_op`` to
``s3_op``) with 41 ps of clock skew and no logic between, so ``pnr/summary.py`` fails the block. The slice
gates its clock, and its clock tree has 407 to 711 ps of latency while its ports are timed against an ideal
clock, so the clock tree step inserted 67,102 hold buffers. The first attempt missed setup at the slow corner
by 28.4 ps on the input ``ctl.walk_op`` through 46 of them into the walker's bucket filter. The second attempt
reran from global routing with 50 ps of setup and 10 ps of hold margin in the timing repair.

``make pnr`` runs every block in turn, goes on past a failed block and prints the summary of all. The flow's
own make runs with one job, because under an outer ``-j`` it started floorplan beside synthesis and every
block stopped on a missing floorplan SDC.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make x-reset`` and ``make gl-test`` ran on commit ``56d1100``. They use the synthesized netlist of
``idl_top`` with two slices of four sets, 32 trackers per memory port and every RAM on macros (2,085,400
cells, 452,971 registers). The synthesis estimate of the layout misses the clock by 75 ps, on a path in the
write-back buffer from ``entry_valid`` to ``entry_bucket``. In ``make x-reset`` every register starts unknown
and reset is held for 16 cycles with idle inputs. Every ready and valid, ``qreqn``, ``qactive``, ``irq`` and
every APB output is known from the first edge in reset to 256 cycles after it, and no port offers a transfer
during reset. In ``make gl-test`` the top-level test ``smoke`` passes on the netlist against the reference
model in 2,748 cycles, and ``GL_TEST=random`` passes in 28,340 cycles. The error-injection tests cannot run on
the netlist, which has no data array to reach. Synthesis of the netlist took about 7 minutes, the harness
build and ``smoke`` 49 s, ``x-reset`` 6 s and ``random`` 98 s.

Target 3
--------

``reconfig_under_traffic`` and its reduced twin ``perf_drain_under_traffic`` empty slice 9, write 16 lines to
each of its sets so that its 12 normal ways and its reserve rows hold only dirty lines, check this by reading
every line back without a miss or a write-back, and power the slice down under eight ports of 50% whole-line
writes, 16 IDs and 32 transactions outstanding per port. The reduced twin scales the drain budget to 3,875
cycles.

In the previous round the full-size drain took 42,055 cycles at 24.4% of the steady rate, with a longest wait
of 987 cycles. Counters in the slice and the memory port on the reduced build then showed where the time went.
Requests to the draining slice took 433 cycles (reads) and 314 cycles (writes) on average against about 30 in
steady traffic, because every read of the draining slice missed once its line was written through or walked,
and per-ID response order made every port wait for them. The slice admitted about 0.1 of the 0.48 requests
per cycle offered, because walker slots held stage 5 for each dirty line and requests replayed for want of a
write-back entry. The memory port took 0.14 to 0.43 lines per cycle from the slice, because a same-line wait
held the head of its single queue per downstream port.

This round keeps draining lines valid and clean through a cleaning walk, before the invalidating walk, and
lets draining full-line writes and partial writes to clean lines update the line in place. With this round's
other changes (the registered unit borders, the per-port read response slots and the tag pipeline fixes) the
reduced drain took 4,893 cycles at 31.8% of steady (longest wait 898 cycles), against 5,106 cycles at 28.7%
before, and the full-size drain 48,556 cycles at 25.1% (longest wait 1,040 cycles), against 42,055 cycles at
24.4% (``make top-tests-small`` and ``make top-tests-full``). The second walk adds its 1,280 slots and its
fence, and the reads that now hit during the cleaning walk have not raised the throughput, because the walk,
the write-throughs and the fetches still share one memory port queue per downstream port. A memory port with
separate read and write queues per slice and a programmable drain reservation of 96 trackers, built and
tested on its own but not merged in this round, took the reduced drain to 3,772 cycles at 30.1% before the two
walks were added.

The latest round takes the walker's write-backs off the pipeline: each walker slot sends one walk command
with its dirty-way mask to the data array, whose banks read the lines out in parallel, and draining writes
and atomics that hit keep their lines valid and clean. With the walk command alone the reduced drain took
4,850 cycles at 51.8% of steady, longer than the 4,030 cycles before it though with more traffic served.
Probes on slice 9 showed why. The slice choice fixes byte address bits [17:14] of a set's lines, which with
the former downstream port function ([7:6] XOR [17:16]) sent every way of a set, and of its fellow group, to
one memory port. The port takes a slice's writes on one downstream port at most once every three cycles, so
walker slots sat at their cap of 24 write-back entries and write-backs left at about 0.45 lines per cycle.
The downstream port is now byte address [7:6] XOR [19:18] (review row DP-6), and the reduced drain takes
3,050 cycles at 47.7% of steady (longest wait 709 cycles), the full-size drain 30,420
cycles at 66.2% (longest wait 653 cycles), from ``make top-tests-small`` and ``make
top-tests-full`` on commit ``8852595``. The full-size throughput meets the target, and the drain misses
its 30,000 cycles by 420 cycles. The rest of the full-size drain time has not been traced.

The reduced pool of 64 lines per slice is written through or fetched a memory round trip apart per line, at
most about 0.28 operations per cycle for the whole slice against the 0.48 requests per cycle offered, so the
reduced twin is bound by same-line order at memory more than the full-size test, whose slice has 512 such
lines.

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
     - 32 x 576 each
     - ``fakeregfile_32x46``, 13 and 13
     - 26
   * - data array bank queues, RAM part behind the two output registers
     - 7 x 841 each
     - ``fakeregfile_32x46``, 19 per bank
     - 38
   * - response slots for reads and for MSHR responses
     - 16 x 530, 8 x 530
     - ``fakeregfile_32x46``, 12 and 12
     - 24
   * - replay table requests
     - 8 x 662
     - ``fakeregfile_32x46``, 15
     - 15

A slice holds 326 macros. Outside the slices each ingress port's read data buffer (64 x 512) takes 8
``fakeregfile_64x64``, 64 in all, and each of the four hold queues (16 x 662) takes 15
``fakeregfile_32x46``, 60 in all. Each of the memory port's four downstream ports keeps its write data
(256 x 619) in 20 ``fakeregfile_128x64``, and its read issue lines (256 x 42) and read and write done
records (256 x 51 each) in 2 each, 104 in all. The design holds 5,444 macros. These counts are those of the
synthesized netlists of ``make synth`` on commit ``fdc8f1d``. The request crossbar's write storage for each ingress
port (8 x 576) has since moved into a RAM wrapper, which takes 13 ``fakeregfile_32x46`` for it, 104 in all,
so the design holds 5,548 by the wrapper's choice (see Arrays in flip-flops).

Arrays in flip-flops
~~~~~~~~~~~~~~~~~~~~

An array of more than 4,096 bits that is read at most once and written at most once per cycle sits behind a
RAM wrapper, unless its entries are searched in parallel, in which case the searched fields stay in
flip-flops and the other fields may move. A queue of that size uses ``idl_fifo_ram``, which keeps its two
oldest entries in output registers and the rest in a RAM wrapper. The table lists the arrays of more than
4,096 bits outside the macro table above and the largest arrays that stay in flip-flops, per instance at
full size. Sizes are counted from the declarations.

.. list-table::
   :header-rows: 1

   * - array
     - unit, instances
     - words x bits
     - bits
     - reads and writes per cycle
     - searched
     - placement
   * - bank command queue
     - ``idl_data_array_bank``, 2 per slice
     - 8 x 841
     - 6,728
     - 1 and 1
     - no
     - ``idl_fifo_ram``, 2 x 841 in flip-flops and 7 x 841 in a RAM
   * - read response slot lines
     - ``idl_slice_rsp``, 1 per slice
     - 16 x 530
     - 8,480
     - 1 and 1
     - no
     - RAM
   * - MSHR answer slot lines
     - ``idl_slice_rsp``, 1 per slice
     - 8 x 530
     - 4,240
     - 1 and 1
     - no
     - RAM
   * - write acknowledge slots
     - ``idl_slice_rsp``, 1 per slice
     - 4 x 530
     - 2,120
     - 1 and 1
     - no
     - flip-flops, below the limit
   * - replay table requests
     - ``idl_tag_pipe_replay``, 1 per slice
     - 8 x 662
     - 5,296
     - 1 and 1
     - line only
     - RAM, with a copy of each entry's 42-bit line in flip-flops for the stage 3 and insert compares
   * - request crossbar write storage
     - ``idl_xbar_req``, 1 per ingress port
     - 8 x 576
     - 4,608
     - 1 and 1
     - no
     - RAM
   * - memory port write store
     - ``idl_mem_port_chan``, 1 per downstream port
     - 256 x 619
     - 158,464
     - 1 and 1
     - no
     - RAM
   * - memory port read issue lines
     - ``idl_mem_port_chan``, 1 per downstream port
     - 256 x 42
     - 10,752
     - 1 and 1
     - no
     - RAM
   * - read done records (run, next run, line)
     - ``idl_mem_port_chan``, 1 per downstream port
     - 256 x 60
     - 15,360
     - 1 and 1
     - no
     - RAM
   * - write done records (run, next run, line)
     - ``idl_mem_port_chan``, 1 per downstream port
     - 256 x 60
     - 15,360
     - 1 and 1
     - no
     - RAM
   * - tracker lines
     - ``idl_mem_port_track``, 1 per downstream port
     - 512 x 42
     - 21,504
     - 4 compares of every entry and 2 writes
     - yes
     - flip-flops
   * - tracker runs
     - ``idl_mem_port_track``, 1 per downstream port
     - 512 x 9
     - 4,608
     - 4 compares of every entry and 2 writes
     - yes
     - flip-flops
   * - per-ID write list heads, tails and links, and write successors
     - ``idl_mem_port_chan`` and ``idl_mem_port_track``, 1 per downstream port
     - 256 x 8 each
     - 2,048 each
     - heads 1 and 2, tails 2 and 1, links and successors 1 and 1
     - no
     - flip-flops, below the limit
   * - write data queue
     - ``idl_mem_port_chan``, 1 per downstream port
     - 6 x 576
     - 3,456
     - 1 and 1
     - no
     - flip-flops, below the limit
   * - event counters
     - ``idl_regs``
     - 160 x 32
     - 5,120
     - 1 read and up to 160 increments
     - no
     - flip-flops, as every counter can step in every cycle
   * - walk bucket masks
     - ``idl_reconfig``
     - 16 x 256
     - 4,096
     - not counted
     - no
     - flip-flops, not above the limit

The request crossbar's write storage held 8 x 8 x 576 = 36,864 flip-flops and now sits in eight RAMs. A
granted payload is read from its port's RAM in the grant cycle and reaches the slice from the RAM output in
the next cycle, beside the header in the output register. It is copied into that register only when the
slice stalls, because the port's next read replaces the RAM output, so no cycle is added. Each slice output
gains an 8-bit one-hot register naming the port whose RAM holds its payload, so the crossbar has 36,736 fewer
flip-flops at 16 slices.

The request crossbar alone (``make synth-idl_xbar_req``), synthesized with the storage in RAMs on a branch
whose crossbar RTL is the one here, has 236,821 cells, 45,284 flip-flops and 104 macros and meets the clock
by 4.0 ps, against 330,051 cells, 82,020 flip-flops and no macros at +5.6 ps before. The whole design has not
been synthesized with it. Its paths from the RAM outputs through the eight-way select to the slices' inputs
are a unit border that leaves the crossbar from RAM outputs instead of flip-flops.

The memory port keeps each tracker's slice, miss entry and drain flag in flip-flops (256 x 15 = 3,840 bits per
downstream port, below the limit).



Synthesis
---------

Synthesis runs for the ASAP7 platform at its slow corner with the 533 MHz clock (1,875 ps) of
``syn/idl.sdc``, which no run relaxes. Every block port has a fifth of the period outside it. Slack is the
synthesis estimate, which adds wires, the clock tree and port buffers to the netlist, and a block's figure
is the worst of its estimated paths and of the timing of the whole block (given to the picosecond).
Synthesis gives spare time back as area, so a met clock shows as a slack of a few picoseconds. Cell counts
and cell areas are of standard cells, and the macros are counted apart. Every figure in this section was
measured on commit ``fdc8f1d``, and each summary (``summary.txt`` in the run's folder below
``build/synth``) lists the 20 worst estimated paths of its run.

Units alone
~~~~~~~~~~~

``make synth`` synthesizes each unit alone, then the top with the units as black boxes.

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
     - 79,354
     - 10,194
     - 18,171
     - 8
     - +14.6
     - ``make synth-idl_ingress``
   * - ``idl_bucket_map``
     - 1
     - 80,103
     - 9,351
     - 7,912
     - 0
     - +55.0
     - ``make synth-idl_bucket_map``
   * - ``idl_xbar_req``
     - 1
     - 330,051
     - 45,361
     - 82,020
     - 0
     - +5.6
     - ``make synth-idl_xbar_req``
   * - ``idl_xbar_rsp``
     - 1
     - 486,931
     - 72,369
     - 149,176
     - 0
     - +38.0
     - ``make synth-idl_xbar_rsp``
   * - ``idl_slice``
     - 16
     - 335,934
     - 40,002
     - 56,694
     - 326
     - +28.0
     - ``make synth-idl_slice``
   * - ``idl_mem_port``
     - 1
     - 1,419,584
     - 162,605
     - 216,573
     - 104
     - -323, clock out of reach
     - ``make synth-idl_mem_port``
   * - ``idl_regs``
     - 1
     - 29,554
     - 3,499
     - 6,017
     - 0
     - +4.0
     - ``make synth-idl_regs``
   * - top with the units as boxes
     - 1
     - 53,186
     - 6,644
     - 11,833
     - 60
     - +10.0
     - ``make synth-top``
   * - whole design
     -
     - 8,409,185
     - 1,021,411
     - 1,526,003
     - 5,444
     -
     - ``make synth`` (sum)

The whole design row adds up each unit times its places. The slice's one latch is that of its clock gate.
The macros of a slice take 438,057 um2, those of all 16 slices 7.01 mm2, and the design's 7.06 mm2.

Every unit but the memory port meets the clock alone. The memory port misses by 323 ps, and synthesis
reports the clock out of reach. Its latest path, by the timing of the whole block, is the round-robin pick
of the next write among the 256 trackers of downstream port 1, from the last pick
(``g_port[1].u_chan.u_track.wr_last[3]``) back into ``wr_last[6]``, while every path of its estimate by
module keeps at least +2.7 ps. The closest paths of the other units are these.

.. list-table::
   :header-rows: 1

   * - unit
     - start
     - end
     - slack (ps)
   * - ``idl_regs``
     - input ``events[10].pulse[5]``
     - ``u_status.event_count[1759]``
     - +4.3
   * - ``idl_xbar_req``
     - ``g_port[0].g_queue[0].u_queue.head``
     - ``out_req[3][454]``
     - +5.6
   * - top with the units as boxes
     - ``u_regs/reconfig.policy_low_pct[2]``, a register block output
     - ``u_reconfig.u_usage.low_part_lo[23]``
     - +10.1
   * - ``idl_ingress``
     - input ``line_rsp.rsp[524]``
     - ``u_rd_order.head[18]``
     - +14.6
   * - ``idl_slice``
     - ``u_data_array.gen_bank[1].u_bank.u_ram.g_store.read_row[1]``
     - write enable of a bank queue macro (``u_data_array.gen_bank[0].u_bank.u_queue.u_ram...u_macro/wen_in``)
     - +28.1
   * - ``idl_xbar_rsp``
     - ``g_slice[5].g_queue[5].u_queue.count[1]``
     - ``out_rsp[5][94]``
     - +38.1
   * - ``idl_bucket_map``
     - ``dec_retire_q[115]``
     - ``dec_delta_q[1048]``
     - +55.2

Against the figures of the previous round (each unit alone on its own branch, and the slice alone on
commit ``8852595``), the ingress port, bucket map, both crossbars and the top give the same cells,
flip-flops and slack, and the registers 29,554 cells and +4.0 ps against 29,567 and +5.9 ps with the same
6,017 flip-flops. The slice has 56,694 flip-flops and 326 macros, against 64,237 and 287 on its branch
and 65,872 and 288 on ``8852595``, because the data array bank queues now keep the entries behind their two
output registers in RAM (two queues of 7 x 841 bits, 38 macros). It meets the clock by 28.0 ps, against a
miss of 410 ps on ``8852595``, after the write-back buffer's free-entry ranks and the MSHR file's count of
freed entries were put in registers. The memory port misses by 323 ps against 275 ps before (1,414,407
cells), with the same 216,573 flip-flops.

Changes after commit ``fdc8f1d``, each synthesized alone on its own branch with the unit's RTL as it is
here, and not yet in a run of the whole design:

- The ingress write gather increments the upper beat address in eight-bit segments whose carries come from
  registered all-ones flags. ``make synth-idl_ingress``: +8.7 ps, 79,159 cells, 18,140 flip-flops; no path
  from ``aw_head`` or ``cur_addr`` into the increment is among its failing endpoints by ideal clocks, where
  ``cur_addr[9]`` to ``cur_high_up[47]`` was -334.7 ps before.
- The reserve walk compares the group bits of its rows once a row at stage 2 and filters the row as read and
  the row written at stage 5 apart. ``make synth-idl_slice``: +16.0 ps, 343,023 cells, 56,953 flip-flops,
  326 macros. By ideal clocks 14 of the 16 ``covered`` flags still miss, by -19 to -414 ps, now from the
  reserve store's stage 5 row instead of ``s5_op``.
- The memory port advances its per-ID write lists with ``wr_done``, a cycle after the B's head lookup, and
  stores each tracker's next run beside its run in the done records (60 bits, the same 104 macros).
  ``make synth-idl_mem_port``: -266 ps with the clock out of reach, latest path ``u_track.wr_last[3]`` to
  ``wr_sel_idx[7]``; ``wr_done_idx`` to ``done_next_run`` is +8.1 ps in its estimate.
- The request crossbar's write storage sits in RAMs (see Arrays in flip-flops): ``make synth-idl_xbar_req``
  +4.0 ps, 236,821 cells, 45,284 flip-flops, 104 macros.
- The slice takes its reset from its reset chain, the tag pipeline takes the draining bit, partition mask and
  reserve enable at stage 3, the replay table writes its RAM for every new request at stage 4, and the
  response slots register the crossbar's room and choose among port candidates (see Layout). ``make synth``
  of commit ``afea8c7``: ``idl_slice`` +26.0 ps, 356,907 cells, 57,002 flip-flops, 326 macros, latest path
  ``u_wbb.entry_valid`` to ``u_tag_pipe.u_lookup.s2_override``; ``idl_xbar_rsp``, whose room now counts the
  offered line, +23 ps, 484,436 cells. The same run gives ``idl_ingress`` +8.7 ps, ``idl_bucket_map`` +55 ps,
  ``idl_xbar_req`` +4 ps, ``idl_mem_port`` -266 ps, ``idl_regs`` +4 ps and ``idl_top`` with the units as
  boxes +10 ps; the table above is from the earlier whole-design runs.

Paths between units
~~~~~~~~~~~~~~~~~~~

``make synth-joined`` synthesizes the full-size top with every unit but the slices kept, each slice as a
black box whose pins are timed by a default guess (outputs valid at 40% of the period, inputs due at 60%).
``make synth-two-slices`` synthesizes the whole design with two full-size slices and every unit kept, so
that the crossbars, bucket map, registers and memory port are built for two slices there. In the table of
runs below, cells include the macros, as synthesis counts them for the whole design.

The write gather of the ingress ports holds a path that these runs cannot close (633 ps late in ingress port
3 in ``make synth-two-slices``): the increment of the upper part of the beat address, from the queue head's address (``u_wr_gather.aw_head``) or the registered beat
address (``cur_addr``) into ``cur_addr`` and its registered incremented upper part (``cur_high_up``). The
ingress port alone meets the clock with this path. Because synthesis relaxes the whole clock where one path
is out of reach, the paths behind it show late too. Two runs were therefore made with
``SYNTH_CUT='*/u_wr_gather.cur_addr* */u_wr_gather.cur_high_up*'``, which leaves every path that ends at
those two registers of the eight ingress ports untimed in that run only, so that the paths behind them can
be seen. No failing endpoint of either cut run ends at those registers. The product constraints hold no cut,
and the write gather path stands as failing.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - flip-flops
     - macros
     - whole design
     - make target
   * - two slices, all kept
     - 2,989,304
     - 549,349
     - 880
     - missed by 633 ps, clock out of reach
     - ``make synth-two-slices``
   * - two slices, all kept, write gather cut
     - 2,987,353
     - 549,349
     - 880
     - missed by 286 ps, clock out of reach
     - ``make synth-two-slices SYNTH_CUT=...``
   * - full size, slices as boxes, write gather cut
     - 3,071,063
     - 618,896
     - 228
     - missed by 346 ps, clock out of reach
     - ``make synth-joined SYNTH_CUT=...``

``make synth-joined`` was not run without the cut on this commit. The latest path of each run, by the
timing of the whole, is this:

- ``make synth-two-slices``: ingress port 3, from ``u_wr_gather.aw_head[44]`` to ``u_wr_gather.cur_addr[46]``.
- ``make synth-two-slices`` with the cut: slice 1's MSHR file, from ``u_mshr.u_done_fifo.head[4]`` to
  ``u_mshr.applied_q``, while that slice's own estimate is -15.5 ps and the slice alone meets the clock.
- ``make synth-joined`` with the cut: the memory port's downstream port 3, from ``g_port[3].u_chan.b_id_q[4]``
  to the per-ID list head ``g_port[3].u_chan.id_head[157][2]``.

With the clock out of reach in every run, each of these may show late because of the relaxed clock, and a
run with the memory port's and the MSHR file's endpoints cut as well would tell which of them fail on their
own. That run was not made.

The estimate per unit within each run follows. The top's own figure is that of its own logic (the
Q-channel controllers, the reconfiguration controller and the glue), apart from the timing of the whole.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - cell area (um2)
     - flip-flops
     - macros
     - worst slack (ps)
     - make target
   * - ``idl_bucket_map``
     - 100,081
     - 10,852
     - 7,912
     - 0
     - +5.9
     - ``make synth-joined SYNTH_CUT=...``
   * - ``idl_ingress`` (each of 8)
     - 79,984 to 80,321
     - 10,194 to 10,222
     - 18,171
     - 8
     - -13.5 to -21.2
     - ``make synth-joined SYNTH_CUT=...``
   * - ``idl_xbar_req``
     - 328,151
     - 45,402
     - 82,020
     - 0
     - +0.2
     - ``make synth-joined SYNTH_CUT=...``
   * - ``idl_xbar_rsp``
     - 478,976
     - 72,391
     - 149,176
     - 0
     - -23.2
     - ``make synth-joined SYNTH_CUT=...``
   * - ``idl_mem_port``
     - 1,439,305
     - 164,885
     - 216,570
     - 104
     - -55.0
     - ``make synth-joined SYNTH_CUT=...``
   * - ``idl_regs``
     - 30,346
     - 3,614
     - 6,017
     - 0
     - -6.1
     - ``make synth-joined SYNTH_CUT=...``
   * - top's own logic
     - 52,586
     - 6,611
     - 11,833
     - 60
     - -8.3
     - ``make synth-joined SYNTH_CUT=...``
   * - ``idl_bucket_map`` (two slices)
     - 48,633
     - 5,792
     - 6,976
     - 0
     - -7.4, cut -7.4
     - ``make synth-two-slices``, with and without the cut
   * - ``idl_ingress`` (each of 8)
     - 80,030 to 80,605
     - 10,201 to 10,232
     - 18,171
     - 8
     - -13.9 to -20.0, cut -15.6 to -25.2
     - ``make synth-two-slices``, with and without the cut
   * - ``idl_xbar_req`` (two slices)
     - 174,854
     - 25,536
     - 52,004
     - 0
     - +0.6, cut +0.6
     - ``make synth-two-slices``, with and without the cut
   * - ``idl_xbar_rsp`` (two slices)
     - 68,292
     - 10,387
     - 22,364
     - 0
     - -12.8, cut -12.8
     - ``make synth-two-slices``, with and without the cut
   * - ``idl_slice`` (two slices)
     - 339,294 and 336,661
     - 40,217 and 40,061
     - 56,699 each
     - 326 each
     - -20.2 and -15.5, cut -20.2 and -15.5
     - ``make synth-two-slices``, with and without the cut
   * - ``idl_mem_port`` (two slices)
     - 1,340,481
     - 153,422
     - 202,668
     - 104
     - -58.9, cut -171.9
     - ``make synth-two-slices``, with and without the cut
   * - ``idl_regs`` (two slices)
     - 8,690
     - 972
     - 1,495
     - 0
     - -4.0, cut -4.0
     - ``make synth-two-slices``, with and without the cut
   * - top's own logic (two slices)
     - 29,127
     - 3,319
     - 5,074
     - 60
     - -8.1, cut -11.2
     - ``make synth-two-slices``, with and without the cut

The cells, cell area and flip-flops of the two-slice rows are those of the run without the cut. With the cut
the ingress ports took 79,486 to 80,280 cells (10,176 to 10,212 um2), the memory port 1,341,386 cells
(153,637 um2) and the top's own logic 28,112 cells (3,269 um2), and the other units and every flip-flop
count stayed the same.

The ingress ports' latest estimated paths run from their registered request (``out_req_q``,
``out_valid_q``) to their output ``line_req``, the response crossbar's from ``out_valid`` to ``port_rsp``,
and the slices' from the MSHR file's registered fetch (``u_mshr.out_line``, ``out_idx``) to ``mem_rd``. Each
of these is a register that drives a unit output, whose budget is set by the wire to the reading unit. In
the two-slice runs the memory port's latest estimated paths run from a freed tracker's index
(``rd_done_idx``, ``wr_done_idx``) into the run links of its tracker list (``u_track.done_same_run``,
``done_next_run``), and with the cut also from the write take's ready register to the output
``wr_in.ready`` (-93.7 ps). In the joined run its latest is the fill slice register of downstream port 1
(``fill_slice[2]``, -55.0 ps), followed by its registered error outputs.

The 20 worst estimated paths of each run follow. Registers are named without the cell suffix, and a port of
a kept unit carries the unit's instance path.

``make synth-two-slices``:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - slack (ps)
   * - ``u_mem_port/g_port[2].u_chan.rd_done_idx[7]``
     - ``u_mem_port/g_port[2].u_chan.u_track.done_same_run[0][511]``
     - -58.9
   * - ``u_mem_port/g_port[2].u_chan.rd_done_idx[7]``
     - ``u_mem_port/g_port[2].u_chan.u_track.done_next_run[0][511]``
     - -58.2
   * - ``u_mem_port/g_port[2].u_chan.wr_done_idx[7]``
     - ``u_mem_port/g_port[2].u_chan.u_track.done_next_run[1][446]``
     - -37.6
   * - ``u_mem_port/g_port[2].u_chan.rd_done_idx[7]``
     - ``u_mem_port/g_port[2].u_chan.u_track.done_same_run[0][469]``
     - -36.8
   * - ``u_mem_port/u_rsp.rsp[1031]``
     - output ``u_mem_port/rsp_out[0].rsp[512]``
     - -35.8
   * - ``u_mem_port/u_rsp.rsp[512]``
     - output ``u_mem_port/rsp_out[1].rsp[512]``
     - -35.6
   * - ``u_mem_port/u_rsp.rsp_valid[0]``
     - output ``u_mem_port/rsp_out[0].valid``
     - -32.8
   * - ``u_mem_port/u_rsp.rsp_valid[1]``
     - output ``u_mem_port/rsp_out[1].valid``
     - -32.4
   * - ``gen_slice[0].u_slice/u_mshr.out_line[1][14]``
     - output ``gen_slice[0].u_slice/mem_rd[1].req[597]``
     - -20.2
   * - ``gen_port[2].u_ingress/out_valid_q``
     - output ``gen_port[2].u_ingress/line_req.valid``
     - -20.0
   * - ``gen_slice[0].u_slice/u_mshr.out_idx[0][0]``
     - output ``gen_slice[0].u_slice/mem_rd[0].req[577]``
     - -19.1
   * - ``gen_port[0].u_ingress/out_valid_q``
     - output ``gen_port[0].u_ingress/line_req.valid``
     - -19.1
   * - ``gen_slice[0].u_slice/u_mshr.out_idx[2][0]``
     - output ``gen_slice[0].u_slice/mem_rd[2].req[577]``
     - -19.1
   * - ``gen_slice[0].u_slice/u_mshr.out_idx[1][0]``
     - output ``gen_slice[0].u_slice/mem_rd[1].req[577]``
     - -19.1
   * - ``gen_port[4].u_ingress/out_valid_q``
     - output ``gen_port[4].u_ingress/line_req.valid``
     - -17.9
   * - ``gen_port[3].u_ingress/out_valid_q``
     - output ``gen_port[3].u_ingress/line_req.valid``
     - -17.9
   * - ``gen_port[7].u_ingress/out_req_q[561]``
     - output ``gen_port[7].u_ingress/line_req.req[561]``
     - -17.9
   * - ``gen_port[4].u_ingress/out_req_q[600]``
     - output ``gen_port[4].u_ingress/line_req.req[600]``
     - -17.6
   * - ``gen_port[4].u_ingress/out_req_q[539]``
     - output ``gen_port[4].u_ingress/line_req.req[539]``
     - -17.4
   * - ``gen_port[7].u_ingress/out_req_q[551]``
     - output ``gen_port[7].u_ingress/line_req.req[551]``
     - -17.4

``make synth-two-slices SYNTH_CUT='*/u_wr_gather.cur_addr* */u_wr_gather.cur_high_up*'``:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - slack (ps)
   * - ``u_mem_port/g_port[1].u_chan.wr_done_idx[7]``
     - ``u_mem_port/g_port[1].u_chan.u_track.done_next_run[1][142]``
     - -171.9
   * - ``u_mem_port/g_port[1].u_chan.wr_done_idx[7]``
     - ``u_mem_port/g_port[1].u_chan.u_track.done_next_run[1][141]``
     - -165.5
   * - ``u_mem_port/g_port[1].u_chan.wr_done_idx[7]``
     - ``u_mem_port/g_port[1].u_chan.u_track.done_next_run[1][132]``
     - -158.3
   * - ``u_mem_port/g_port[1].u_chan.wr_done_idx[7]``
     - ``u_mem_port/g_port[1].u_chan.u_track.done_next_run[1][154]``
     - -154.1
   * - ``u_mem_port/g_port[0].u_chan.u_wr_take.req_ready[0]``
     - output ``u_mem_port/wr_in[0].ready``
     - -93.7
   * - ``u_mem_port/g_port[1].u_chan.u_wr_take.req_ready[1]``
     - output ``u_mem_port/wr_in[5].ready``
     - -47.2
   * - ``u_mem_port/g_port[3].u_chan.u_wr_take.req_ready[0]``
     - output ``u_mem_port/wr_in[3].ready``
     - -45.6
   * - ``u_mem_port/u_rsp.rsp[1031]``
     - output ``u_mem_port/rsp_out[0].rsp[512]``
     - -36.3
   * - ``gen_port[6].u_ingress/out_valid_q``
     - output ``gen_port[6].u_ingress/line_req.valid``
     - -25.2
   * - ``gen_port[0].u_ingress/out_req_q[600]``
     - output ``gen_port[0].u_ingress/line_req.req[600]``
     - -21.9
   * - ``gen_port[0].u_ingress/out_valid_q``
     - output ``gen_port[0].u_ingress/line_req.valid``
     - -21.2
   * - ``gen_port[2].u_ingress/out_valid_q``
     - output ``gen_port[2].u_ingress/line_req.valid``
     - -21.0
   * - ``gen_port[5].u_ingress/out_req_q[550]``
     - output ``gen_port[5].u_ingress/line_req.req[550]``
     - -20.6
   * - ``gen_slice[0].u_slice/u_mshr.out_line[1][14]``
     - output ``gen_slice[0].u_slice/mem_rd[1].req[597]``
     - -20.2
   * - ``gen_port[5].u_ingress/out_req_q[609]``
     - output ``gen_port[5].u_ingress/line_req.req[609]``
     - -19.6
   * - ``gen_port[5].u_ingress/out_req_q[291]``
     - output ``gen_port[5].u_ingress/line_req.req[291]``
     - -19.6
   * - ``gen_port[5].u_ingress/out_req_q[614]``
     - output ``gen_port[5].u_ingress/line_req.req[614]``
     - -19.3
   * - ``gen_slice[0].u_slice/u_mshr.out_idx[0][0]``
     - output ``gen_slice[0].u_slice/mem_rd[0].req[577]``
     - -19.1
   * - ``gen_slice[0].u_slice/u_mshr.out_idx[2][0]``
     - output ``gen_slice[0].u_slice/mem_rd[2].req[577]``
     - -19.1
   * - ``gen_slice[0].u_slice/u_mshr.out_idx[1][0]``
     - output ``gen_slice[0].u_slice/mem_rd[1].req[577]``
     - -19.1

``make synth-joined SYNTH_CUT='*/u_wr_gather.cur_addr* */u_wr_gather.cur_high_up*'``:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - slack (ps)
   * - ``u_mem_port/g_port[1].u_chan.fill_slice[2]``
     - ``u_mem_port/g_port[1].u_chan.fill_slice[2]``
     - -55.0
   * - ``u_xbar_rsp/out_valid[4]``
     - output ``u_xbar_rsp/port_rsp[4].valid``
     - -23.2
   * - ``u_mem_port/mem_write_error``
     - output ``u_mem_port/mem_write_error``
     - -23.1
   * - ``u_mem_port/mem_read_error``
     - output ``u_mem_port/mem_read_error``
     - -23.0
   * - ``u_mem_port/mem_error_valid``
     - output ``u_mem_port/mem_error_valid``
     - -23.0
   * - ``gen_port[7].u_ingress/out_req_q[610]``
     - output ``gen_port[7].u_ingress/line_req.req[610]``
     - -21.2
   * - ``u_xbar_rsp/out_valid[3]``
     - output ``u_xbar_rsp/port_rsp[3].valid``
     - -20.4
   * - ``u_xbar_rsp/out_valid[5]``
     - output ``u_xbar_rsp/port_rsp[5].valid``
     - -20.0
   * - ``gen_port[6].u_ingress/out_req_q[517]``
     - output ``gen_port[6].u_ingress/line_req.req[517]``
     - -18.7
   * - ``gen_port[5].u_ingress/out_req_q[586]``
     - output ``gen_port[5].u_ingress/line_req.req[586]``
     - -18.6
   * - ``gen_port[6].u_ingress/out_req_q[494]``
     - output ``gen_port[6].u_ingress/line_req.req[494]``
     - -18.5
   * - ``gen_port[5].u_ingress/out_req_q[590]``
     - output ``gen_port[5].u_ingress/line_req.req[590]``
     - -18.4
   * - ``u_xbar_rsp/out_valid[0]``
     - output ``u_xbar_rsp/port_rsp[0].valid``
     - -18.4
   * - ``gen_port[3].u_ingress/out_req_q[541]``
     - output ``gen_port[3].u_ingress/line_req.req[541]``
     - -18.4
   * - ``gen_port[5].u_ingress/out_req_q[634]``
     - output ``gen_port[5].u_ingress/line_req.req[634]``
     - -18.1
   * - ``gen_port[3].u_ingress/out_req_q[518]``
     - output ``gen_port[3].u_ingress/line_req.req[518]``
     - -18.1
   * - ``gen_port[5].u_ingress/out_req_q[661]``
     - output ``gen_port[5].u_ingress/line_req.req[661]``
     - -18.1
   * - ``gen_port[6].u_ingress/out_req_q[583]``
     - output ``gen_port[6].u_ingress/line_req.req[583]``
     - -18.0
   * - ``gen_port[3].u_ingress/out_req_q[610]``
     - output ``gen_port[3].u_ingress/line_req.req[610]``
     - -18.0
   * - ``gen_port[3].u_ingress/out_req_q[516]``
     - output ``gen_port[3].u_ingress/line_req.req[516]``
     - -18.0


Layout
------

``make pnr`` places and routes each block alone for ASAP7 from one configuration (``pnr/config.mk``, chosen by
``BLOCK``) and one SDC (``pnr/idl.sdc``), at 1,875 ps at the slow (WC) and fast (BC) corners, with the RAM
wrappers on the platform's macros. The ports follow the layout budget of a unit border in the specification
(Timing between units). Every input has a maximum delay of half of the period and a minimum of 2% of it, and
every output the same, so the two sides of a border add up to one period. Until the clock tree is built they
are timed against the ideal clock. After it (``pnr/io_timing.tcl``) they are taken from the clock pin of the
flip-flop at the block's median insertion delay, so that the registers outside the block stand at the same
latency as its own, at each corner, and setup and hold are repaired from there in place of the flow's own
repair after the clock tree. A path from an input straight to an output is held to a quarter of the period
inside the block. The reset is a false path until the clock tree step, and timed from then on. Each block is
then proved equal to its RTL by the equivalence checker, and ``pnr/summary.py`` reads the reports and fails on
a missing report or section, an unparsed line, a net left unrouted, a router DRC violation or a negative
slack.

The figures below come from commit ``afea8c7``: the eight fabric blocks from one ``make pnr``, whose slice
step then stopped on a full disk, and the slice from ``make pnr-slice`` in a clean checkout, with other runs
beside both (so the run times are long). Cells are
standard cells after layout, with buffers and taps and without fill. The clock tree column gives the smallest
and largest insertion delay at each corner, and in parentheses the slow-corner latency of the flip-flop that
the ports are timed from, as the clock tree step saw it.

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
     - clock tree WC / BC (ps)
     - routed nets
     - DRC
     - equivalence
   * - ``idl_hold_queue``
     - one queue
     - 7,405
     - 655
     - 15 (1,532)
     - 45.7%
     - +376.5 / +18.7
     - +530.8 / +26.4
     - 89-247 / 54-135 (242)
     - 7,023 of 7,023
     - 0
     - equal
   * - ``idl_reconfig``
     - 4 slices
     - 25,648
     - 3,073
     - 0
     - 47.8%
     - +60.1 / +24.7
     - +381.8 / +18.0
     - 124-152 / 72-91 (154)
     - 26,877 of 26,877
     - 0
     - equal
   * - ``idl_regs``
     - 16 slices
     - 38,343
     - 4,633
     - 0
     - 46.4%
     - +80.9 / +19.5
     - +414.5 / +20.0
     - 129-159 / 79-99 (164)
     - 40,535 of 40,535
     - 0
     - equal
   * - ``idl_bucket_map``
     - 4 slices
     - 55,385
     - 7,250
     - 0
     - 43.0%
     - +114.1 / +21.6
     - +366.1 / +16.7
     - 172-213 / 100-129 (208)
     - 60,656 of 60,656
     - 0
     - equal
   * - ``idl_ingress``
     - one port
     - 96,737
     - 12,566
     - 8 (1,873)
     - 43.2%
     - +33.9 / +46.5
     - +363.1 / +12.4
     - 115-250 / 79-155 (248)
     - 94,893 of 94,893
     - 0
     - equal
   * - ``idl_xbar_rsp``
     - 2 slices
     - 89,527
     - 12,890
     - 0
     - 44.3%
     - +209.2 / +35.8
     - +425.7 / +13.7
     - 194-232 / 116-142
     - 87,433 of 87,433
     - 0
     - equal
   * - ``idl_xbar_req``
     - 2 slices
     - 112,765
     - 12,979
     - 104 (10,623)
     - 45.6%
     - +78.8 / +24.0
     - +464.4 / +17.6
     - 222-559 / 136-314 (536)
     - 115,908 of 115,908
     - 0
     - equal
   * - ``idl_mem_port``
     - 2 slices, 32 trackers per port
     - 409,231
     - 52,589
     - 56 (5,720)
     - 43.1%
     - +273.0 / +21.4
     - +591.2 / +13.6
     - 323-390 / 194-242 (390)
     - 403,504 of 403,504
     - 0
     - equal
   * - ``idl_slice``
     - 4 sets
     - 434,160
     - 53,670
     - 136 (33,599)
     - 43.1%
     - 0.0 / +27.6
     - 0.0 / +15.7
     - 357-717 / 217-415
     - 419,225 of 419,225
     - 0
     - equal

Every block passes: every net routed, no router DRC violation, no negative slack at either corner, and
equal to its RTL. The slice's 0.0 ps of setup slack at both corners is its clock gate's latch, which borrows
time from its ``powered`` input while it is open (the gated clock check behind it has +165 ps at the slow
corner); its worst flip-flop or macro path has +125 ps at the slow corner (read from the routed slice of
commit ``0337639``, whose slice RTL is that of ``afea8c7``). The parenthesized latencies of the tree column
of the other rows are from the earlier runs.

The slice had missed setup at the slow corner by 186.0 ps. Each run showed the next group of paths, all from
the slice's inputs, which the border budget gives half the period and which met RAM macros that the clock
tree reaches 240 to 340 ps before the flip-flop the ports are timed from: the bucket configuration inputs
into the replay table's RAM write enable, then ``rst_n``, which entered the slice reset combinationally, and
the draining bit and partition mask into the stage 4 decision (-302.9 ps), then the response crossbar's room
and ready into the response slots' round-robin and RAM reads (-83.9 ps). The replay table now writes its RAM
for every new request at stage 4, the slice reset leaves the reset chain, the tag pipeline takes the draining
bit, partition mask and reserve enable at stage 3, the response slots choose among port candidates with
a grouped round-robin arbiter, and the crossbar's room counts the offered line and is registered in the slice
(specification: Timing between units). The response crossbar was laid out again for its new room.

In the earlier runs, with the ports timed from the tree, the hold repair after the clock tree inserted 3,881 buffers in the slice,
3,213 in the memory port, 359 in the ingress port and none in the other blocks, against 67,102 in the slice's
earlier run and some 60,000 in the request crossbar's. The request crossbar and the slice no longer need the uncapped hold repair of
``pnr/hold_repair.tcl``, which is kept in the tree outside the build; it ran in the crossbar's layout of
commit ``cad9a16``.

``make pnr`` runs every block in turn, goes on past a failed block and prints the summary of all. The flow's
own make runs with one job, because under an outer ``-j`` it started floorplan beside synthesis and every
block stopped on a missing floorplan SDC.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make gl-test`` (``smoke``, 2,748 cycles) and ``make x-reset`` passed again on commit ``141d602``, a netlist of
1,855,983 cells; they were not run after the slice reset and response room changes. They ran first on commit
``56d1100``. They use the synthesized netlist of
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

On the tree of this release, with the registered write-back buffer ranks and MSHR free count and the later
timing changes, the full-size drain took 30,332 cycles at 66.1% of steady (longest wait 641 cycles) and the
reduced drain 3,405 cycles at 50.4% (longest wait 780 cycles), from the same make targets in a CI run. With
the mends of the reopened miss round and of the lock report, the full-size drain takes 30,519 cycles at 66.1%
(longest wait 626 cycles, one run of ``reconfig_under_traffic`` on commit ``535e1be``) and the reduced drain
3,479 cycles at 48.3% (longest wait 751 cycles, ``make top-tests-small`` in a CI run on commit ``c0f6802``).

The reduced pool of 64 lines per slice is written through or fetched a memory round trip apart per line, at
most about 0.28 operations per cycle for the whole slice against the 0.48 requests per cycle offered, so the
reduced twin is bound by same-line order at memory more than the full-size test, whose slice has 512 such
lines.

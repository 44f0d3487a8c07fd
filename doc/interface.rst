Idabel-LLC interface specification
==================================

Idabel-LLC is a memory-side last-level cache of 16 MiB. It sits between eight upstream AXI4 ports and four
downstream AXI4 ports and holds 64-byte lines in 16 slices of 1,024 sets, 12 normal ways and 4 reserve ways
each. A line is owned by exactly one slice, chosen by a bucket table that firmware and a hardware policy can
change while traffic runs. Slices can be drained and powered down through a Q-channel each, and brought back.
Firmware sees the block through an APB register port and one interrupt.

This document states what is visible at the ports and registers. It is the reference for the transaction-level
model and the tests.

Clock and reset
---------------

The block has one clock, ``clk``, with a target of 533 MHz, and one synchronous active-low reset, ``rst_n``.
There is a single clock domain. Each slice is a power domain of its own, and its power cycle acts as a reset
of that slice alone (see `Global reset and slice power cycle`_).

Top-level ports
---------------

All upstream signals are arrays over the eight ports, indexed by port number, and all downstream signals are
arrays over the four memory ports. Widths below are per port.

Upstream AXI4 slave ports (``s_axi_*``, 8 ports)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - use
   * - ``awvalid``, ``awready``
     - in, out
     - 1
     - write address handshake
   * - ``awid``
     - in
     - 8
     - transaction ID
   * - ``awaddr``
     - in
     - 48
     - byte address
   * - ``awlen``, ``awsize``, ``awburst``
     - in
     - 8, 3, 2
     - burst shape
   * - ``awlock``
     - in
     - 1
     - exclusive access, performed as a normal access
   * - ``awcache``, ``awprot``, ``awqos``
     - in
     - 4, 3, 4
     - accepted and ignored
   * - ``awuser``
     - in
     - 4
     - partition ID
   * - ``awatop``
     - in
     - 6
     - AXI5 atomic operation, zero for a plain write
   * - ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``wlast``
     - in, out, in, in, in
     - 1, 1, 256, 32, 1
     - write data
   * - ``bvalid``, ``bready``, ``bid``, ``bresp``
     - out, in, out, out
     - 1, 1, 8, 2
     - write response
   * - ``arvalid``, ``arready``, ``arid``, ``araddr``
     - in, out, in, in
     - 1, 1, 8, 48
     - read address
   * - ``arlen``, ``arsize``, ``arburst``, ``arlock``
     - in
     - 8, 3, 2, 1
     - burst shape, exclusive access
   * - ``arcache``, ``arprot``, ``arqos``
     - in
     - 4, 3, 4
     - accepted and ignored
   * - ``aruser``
     - in
     - 4
     - partition ID
   * - ``rvalid``, ``rready``, ``rid``, ``rdata``, ``rresp``, ``rlast``
     - out, in, out, out, out, out
     - 1, 1, 8, 256, 2, 1
     - read data

Downstream AXI4 master ports (``m_axi_*``, 4 ports)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - value or use
   * - ``awvalid``, ``awready``, ``awid``, ``awaddr``
     - out, in, out, out
     - 1, 1, 8, 48
     - write address, line aligned
   * - ``awlen``, ``awsize``, ``awburst``
     - out
     - 8, 3, 2
     - 0, 6 (64 bytes), INCR
   * - ``awcache``, ``awprot``
     - out
     - 4, 3
     - 4'b0011, 0
   * - ``awuser``
     - out
     - 1
     - poison: the line holds at least one uncorrectable or poisoned word
   * - ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``wlast``
     - out, in, out, out, out
     - 1, 1, 512, 64, 1
     - one beat, ``wlast`` = 1
   * - ``bvalid``, ``bready``, ``bid``, ``bresp``
     - in, out, in, in
     - 1, 1, 8, 2
     - write response
   * - ``arvalid``, ``arready``, ``arid``, ``araddr``
     - out, in, out, out
     - 1, 1, 8, 48
     - read address, line aligned
   * - ``arlen``, ``arsize``, ``arburst``, ``arcache``, ``arprot``
     - out
     - 8, 3, 2, 4, 3
     - 0, 6, INCR, 4'b0011, 0
   * - ``rvalid``, ``rready``, ``rid``, ``rdata``, ``rresp``, ``rlast``
     - in, out, in, in, in, in
     - 1, 1, 8, 512, 2, 1
     - one beat

Q-channels (16, one per slice), APB and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - use
   * - ``qreqn``
     - out
     - 16
     - quiescence request per slice, high in Q_RUN
   * - ``qactive``
     - out
     - 16
     - slice active
   * - ``qacceptn``
     - in
     - 16
     - asynchronous, synchronized inside
   * - ``qdeny``
     - in
     - 16
     - asynchronous, synchronized inside
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4 request, ``pprot`` ignored
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero

Line placement
--------------

The cache works on 64-byte lines. The line address is byte address bits [47:6]. Each line maps to a bucket,
each bucket to a slice, and within the slice to a set.

.. list-table::
   :header-rows: 1

   * - field
     - definition
   * - bucket
     - XOR of the 8-bit chunks of byte address [47:6], starting at bit 6, the top chunk ([47:46]) zero padded,
       giving 256 buckets
   * - slice
     - the bucket table entry of the bucket; after reset bucket b maps to slice b mod 16
   * - set
     - byte address [15:6] (1,024 sets)
   * - fellow group and member
     - group = set [7:0], member = set [9:8]
   * - tag
     - byte address [47:16]
   * - downstream port
     - byte address [7:6] XOR [17:16]

Reduced builds use the same rules with fewer sets (the set index is the low bits of the line address) or fewer
slices (bucket b maps to slice b mod the slice count after reset).

Upstream AXI behaviour
----------------------

Each upstream port accepts up to one read and one write address per cycle and keeps up to 64 read and 64 write
transactions outstanding. ``arready`` and ``awready`` are low while the port has 64 of that kind outstanding.
A port accepts addresses from the first cycle after reset, and requests wait inside until the slices have
initialized their tags, which takes about 1,300 cycles at full size.

Bursts
~~~~~~

An INCR burst of 1 to 256 beats is split into line requests at 64-byte boundaries. An INCR burst that crosses
a 4 KiB boundary keeps incrementing. A WRAP burst of 2, 4, 8 or 16 beats whose start address is aligned to
``AxSIZE`` is split into its lines in wrap order, starting with the line that holds the start address. A WRAP
burst with another length or an unaligned start, a FIXED burst, a reserved burst type and a burst with
``AxSIZE`` above 5 are answered with SLVERR and touch no line.

Narrow and unaligned transfers follow AXI. The byte lanes of a beat are those that its address and size cover,
so the first beat of an unaligned burst covers only the lanes from its address to the end of its size
container. A write stores the bytes whose ``wstrb`` bit is set and whose lane the beat covers. W beats are taken
in the order of the accepted write addresses, and ``wready`` is low while no accepted write waits for data.

Each R beat carries in ``rdata`` the whole aligned 32-byte half of the line that contains the beat's address,
whatever ``arsize``. Beats of one transaction leave in address order (wrap order for WRAP), with ``rlast`` on
the last.

Responses
~~~~~~~~~

R beats of one ID leave in the order of their read addresses. Beats of different IDs can interleave. A write
response leaves once every line of the transaction has passed its slice's ordering point, and responses of
one ID leave in the order of their write addresses. Reads and writes are independent of each other, as in AXI.

``rresp`` is given per beat: SLVERR when the line of that beat was answered with an error, OKAY otherwise.
``bresp`` is SLVERR when any line of the transaction was answered with an error. EXOKAY is never returned.

Exclusive accesses
~~~~~~~~~~~~~~~~~~

An access with ``AxLOCK`` set is performed as a normal access and answered OKAY. The block has no exclusive
monitor, so an exclusive sequence always fails at the master.

Atomics
~~~~~~~

A write with ``awatop`` not zero is an AXI5 atomic. It must have ``awlen`` = 0, lie inside one line and be
aligned to its size. AtomicStore, AtomicLoad and AtomicSwap take 1, 2, 4 or 8 bytes, aligned to that size.
AtomicCompare carries a compare value and a swap value of equal size, 2, 4, 8, 16 or 32 bytes together as given
by ``awsize``. Its address is aligned to half that size and points at the compare value, and the swap value
fills the other half of the ``awsize``-aligned container. The operation works on the half-size value at the
address. The operations of AtomicStore and AtomicLoad are ADD, CLR, EOR, SET, SMAX, SMIN, UMAX and UMIN,
little-endian when ``awatop[3]`` is 0 and big-endian when it is 1. An atomic allocates like a write.
AtomicLoad, AtomicSwap and AtomicCompare return the original data as one R beat with ``rid`` = ``awid`` and
``rlast`` set, as well as a B response. An atomic that breaks these rules is answered SLVERR (and, where it
returns data, with one SLVERR R beat of zero data) and changes nothing. An atomic whose bytes touch an
uncorrectable word in a dirty line is answered SLVERR and changes nothing.

Ordering
--------

Every line request takes effect at one point, the ordering point of the slice that owns its line, and the
effects on one line are serialized there. A read returns the line as it stands at the read's place in that
order. Line requests of one transaction are independent of each other, and so are different lines.

The order of two requests to one line is fixed as follows, and is free otherwise.

.. list-table::
   :header-rows: 1

   * - first
     - second
     - rule
   * - write, port p, ID i
     - write, port p, ID i
     - in the order of their write addresses
   * - read, port p, ID i
     - read, port p, ID i
     - in the order of their read addresses
   * - write whose B was received
     - any request whose address handshake follows that B
     - first before second
   * - read whose last R beat was received
     - any request whose address handshake follows that beat
     - first before second
   * - request before a bucket move
     - request after the move
     - first before second (moves keep the order of each line)

A read therefore returns, per byte, the value of the latest write ordered before it, and it never returns a
value older than a write whose B arrived before the read's address handshake.

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - FIXED burst, reserved burst, illegal WRAP, ``AxSIZE`` above 5
     - SLVERR on every R beat or on B, no line touched
   * - illegal atomic
     - SLVERR, no line touched
   * - uncorrectable data error on a read
     - SLVERR on the beats of that line, error logged, ``ECC_UNCORR`` status
   * - single-bit data error
     - corrected data, counted, ``ECC_CORR`` status
   * - partial write or atomic meeting an uncorrectable word in a clean line
     - the line is invalidated and the request is performed as a miss on memory's good copy
   * - partial write meeting an uncorrectable word in a dirty line
     - covered words are written, other uncorrectable words stay poisoned, later reads of the line get
       SLVERR, its write-back sets ``awuser`` poison
   * - downstream read error
     - SLVERR on the waiting reads of that line, line not installed, writes waiting on that fill are written to
       memory with their strobes, ``MEM_READ_ERR`` logged
   * - downstream write error
     - ``MEM_WRITE_ERR`` logged, no upstream response changes

Every read of the data array checks all eight words of the line: a read hit, the read of a partial write's
merge and the read of an evicted line. Each such read that finds a corrected word counts once in ``ECC_CORR``
and sets ``IRQ_STATUS.ECC_CORR``. Each that finds an uncorrectable or poisoned word counts once in
``ECC_UNCORR``, sets ``IRQ_STATUS.ECC_UNCORR`` and is logged with the address of the line read, TYPE 2 and the
line's downstream port in ``MEM_PORT``. Single-bit errors are not logged. Corrected data is not written back to
the array, and a line with an uncorrectable word stays cached until it is written, evicted or invalidated. Any
read beat of such a line gets SLVERR, whichever word it covers. A write into a dirty line with an uncorrectable
word is answered OKAY.

The error log (``ERR_ADDR_LO``, ``ERR_ADDR_HI``, ``ERR_INFO``) keeps the first error until ``ERR_INFO.VALID``
is cleared. Later errors only set their status bits.

Completion bound
----------------

With every downstream port answering each request within 300 cycles of its address handshake and asserting
each ready at least one cycle in two, an accepted transaction completes (last R beat or B handshake) within

   2,000 + 8 x L + S cycles

of its address handshake (for a write, of its last W beat), where L is the number of lines of the transactions
of the same port and direction that are outstanding when it is accepted, its own included, and S is the number
of cycles in which its port held ``rvalid`` or ``bvalid`` while the master held ready low. Time before the
slices finish tag initialization after a reset does not count.

Caching behaviour
-----------------

Reads and writes allocate. A read miss or partial write miss fetches the line from memory. A write that covers
all 64 bytes of a line needs no fetch. A write marks its line dirty, and a dirty line is written back as a full
line when it is evicted. Memory sees no other write, except the write-throughs listed below.

Replacement
~~~~~~~~~~~

Each set keeps an 11-bit tree pseudo-LRU over its 12 normal ways. Node 0 splits ways 0-5 from 6-11. Node 1
splits 0-2 from 3-5 and node 2 splits 6-8 from 9-11. In each group of three ways (0-2, 3-5, 6-8, 9-11 for groups
0 to 3), node 3 + 2g separates the first way from the other two and node 4 + 2g separates the remaining two. A
node bit of 0 points at the left (lower) side. A direct hit and an install make their way most recently used:
every node on the way's path is set to point away from it. Lookups that miss do not change the bits. Tag
initialization sets all bits to 0 and all ways invalid.

The victim of an install is the lowest-numbered invalid way that the partition may allocate. If there is none,
the tree is walked from node 0, following each node's bit unless the side it points at holds no allowed way, in
which case the other side is taken.

Partitions
~~~~~~~~~~

``AxUSER`` carries the partition ID of a request. ``PART_MASK[p]`` gives the normal ways that partition p may
allocate. A hit is served in any way. A mask of zero means that partition does not allocate: a read miss is
fetched and answered without install, and a write miss is written to memory with its strobes, without a fetch.
A mask write takes effect for every lookup after the APB write completes. A miss uses the mask that holds when
its fill installs, so a mask emptied while a miss is in flight leaves the line uninstalled, and its reads are
answered and its writes are written through from the fill.

Hit classes and event counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each line request is classified once, when it passes the ordering point: a direct hit (in normal storage), an
indirect hit (in reserve storage) or a miss (not present, including a request that joins a miss already in
flight). The slice counts it in ``EVENT[s][ACCESS]`` and in one of ``DIRECT_HIT``, ``INDIRECT_HIT`` or
``MISS``. ``EVICT`` counts valid normal victims displaced by an install, whether they move to reserve
storage or leave the cache. Indirect-hit swaps are not counted. ``WRITEBACK`` counts dirty lines that leave the
cache by eviction or by a walk. Write-throughs are not counted. On traffic where each transaction starts
after the previous one completed, these counts are exact and follow the replacement rules above.

Reserve storage
~~~~~~~~~~~~~~~

Each set has four reserve ways. The reserve ways of the four sets of a fellow group form a reserve row of 16
entries shared by the group, with a 15-bit tree pseudo-LRU. The fellow group of a set is its index without the
top two bits, and the member is those two bits, in every build. Reserve entry e of group g lives in the
physical set whose member is e[3:2] and whose group is g, way 12 + e[1:0]. The row's tree has node 0 at the
root and nodes 2n + 1 and 2n + 2 below node n, with entries 0 to 15 as leaves from left to right, and a bit of
0 points left. Placing a line in an entry makes that entry most recently used. A line leaving an entry does
not change the bits. A lookup searches the set's normal ways and its
group's reserve row together. A direct hit is served from the normal way. An indirect hit is served from the
reserve entry and then moved into the normal set, into an invalid allowed way if there is one and the reserve
entry is freed, or else swapped with the normal victim, which takes the reserve entry with its dirty bit. The
normal way that receives the line is made most recently used. With an empty allocation mask an indirect hit is
served and the line stays in reserve storage. On an
install, a valid normal victim moves to the group's lowest invalid reserve entry or, if none is free, to the
row's LRU entry, whose line is evicted. A slice's reserve storage can be switched off under traffic, after which
victims leave the cache and a walk cleans and invalidates every reserve row.

Draining and write-through
~~~~~~~~~~~~~~~~~~~~~~~~~~

A request to a bucket in the DRAINING or HELD state never allocates. A read hit is served and a read miss is
fetched without install. A write hit merges into the line, sends the whole line to memory if it was dirty or
its own bytes if it was clean, and invalidates the line. A write miss goes to memory with its strobes. Later
writes to a line whose write-through still waits in the write-back buffer merge into that entry.

Downstream AXI behaviour
------------------------

Every downstream transfer is one 512-bit beat of a whole line. Reads are always whole lines. Writes carry
``wstrb`` of all ones for a write-back and the written bytes for a write-through. The write address is sent in
the same cycle as its data or before it. ``awuser`` is set when the line holds an uncorrectable or poisoned
word. Up to 256 requests are outstanding per port, each with a distinct ID, and responses may return in any
order. Requests to one line are never outstanding twice at once: a request waits until the older request to
the same line has been answered, so memory sees the requests to a line in the order of the cache.

Q-channel
---------

Idabel-LLC is the controller side of each slice's Q-channel. ``qacceptn`` and ``qdeny`` are synchronized with two
flops. In Q_RUN ``qreqn`` is high. To power a slice down, once it holds no buckets and is idle, the block drives
``qreqn`` low. ``qacceptn`` low (Q_STOPPED) means the slice is off. ``qdeny`` high (Q_DENIED) leaves the slice
powered, empty and in service, and the block raises ``qreqn`` (Q_CONTINUE) and waits for ``qdeny`` low to return
to Q_RUN. To power up, the block raises ``qreqn`` and waits for ``qacceptn`` high. ``qactive`` is high while the
slice is powered.

Registers
---------

The APB port has zero wait states (``pready`` high). Registers are 32 bits, ``pstrb`` is honoured per byte on
writable registers, an unmapped offset reads zero and answers ``pslverr``, and a write to a read-only register is
ignored without error.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x49444C4C
     -
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     -
   * - 0x008
     - IRQ_STATUS
     - W1C
     - 0
     - [0] MEM_WRITE_ERR, [1] MEM_READ_ERR, [2] ECC_UNCORR, [3] ECC_CORR, [4] WALK_DONE, [5] RECONFIG_DONE,
       [6] MOVE_REJECTED
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - the bits of IRQ_STATUS
   * - 0x010
     - ERR_ADDR_LO
     - RO
     - 0
     - byte address [31:0] of the logged error, line aligned
   * - 0x014
     - ERR_ADDR_HI
     - RO
     - 0
     - [15:0] byte address [47:32]
   * - 0x018
     - ERR_INFO
     - RO, bit 0 W1C
     - 0
     - [0] VALID, [3:1] TYPE (0 memory write, 1 memory read, 2 uncorrectable data), [11:8] SLICE, [13:12]
       MEM_PORT
   * - 0x020
     - SLICE_STATUS
     - RO
     -
     - [15:0] slice powered, [31:16] slice tags initialized
   * - 0x024
     - MEMPORT_CTRL
     - RW
     - 0x41
     - [0] DRAIN_SHARE_EN, [7:4] DRAIN_SHARE (one grant in DRAIN_SHARE for a draining slice's write-backs)
   * - 0x040 + 4p
     - PART_MASK[p], p = 0 to 15
     - RW
     - 0xFFF
     - [11:0] normal ways that partition p may allocate
   * - 0x100 + 0x20s + 4e
     - EVENT[s][e], s = 0 to 15, e = 0 to 7
     - RO
     - 0
     - 32-bit wrapping count of event e of slice s: 0 ACCESS, 1 DIRECT_HIT, 2 INDIRECT_HIT, 3 MISS, 4 EVICT,
       5 WRITEBACK, 6 ECC_CORR (lines read with a corrected word), 7 ECC_UNCORR (lines read with an
       uncorrectable word)

The C header ``rtl/include/idl_regs.h`` gives the same offsets and fields.

Global reset and slice power cycle
----------------------------------

While ``rst_n`` is low every port holds its ready and valid outputs low. After reset all state and all cached
data are gone, every slice is powered and in service, bucket b maps to slice b mod 16 and every partition may
allocate every way. A transfer offered in the first cycle after reset is accepted and served once the tags are
initialized.

A slice is powered down only after it holds no bucket and no line, so its power cycle loses no data. While it is
off it is held in reset, its outputs are idle and its RAM contents are lost. Coming back, it initializes its tags
before it takes any bucket.

.. end of specification

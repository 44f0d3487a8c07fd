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

Timing between units
~~~~~~~~~~~~~~~~~~~~

Every path between two units crosses the logic of at most one of them in a cycle. A unit's outputs come from
flip-flops or from shallow logic after them (a select of two or three registered values, an AND with a
registered valid), and its inputs reach a flip-flop through shallow logic of the same kind. A value that the
reading unit needs deep in its logic, such as a table index or a count, is registered at the border first.
For the layout of a unit alone, each input is given half of the clock period after the launching edge and each
output half of it before the capturing edge, so the two sides of a border add up to one period. The launching
and capturing registers outside the unit are taken to sit at the clock insertion delay of the unit's median
flip-flop. An input holds its value for 2% of the period after the edge, and an output keeps its value for as
long. A path from an input straight to an output is given a quarter of the period inside the unit.
The borders that this rule changed, and the cycles they add, are these.

.. list-table::
   :header-rows: 1

   * - border
     - register
     - cycles added and effect seen at the ports
   * - request crossbar to bucket map and back
     - the bucket map answers a lookup from a register in the next cycle, with the table as it was in the
       cycle of the lookup, while the request waits in a lookup stage of the crossbar
     - one cycle on every request's path to its slice
   * - request crossbar to bucket map, hold-bound reports
     - the bucket map registers them before it counts them
     - none, because a hold queue is freed no earlier than two cycles after its flip
   * - request crossbar to hold queues
     - a granted hold-queue head is popped in the cycle after its grant, so the pop comes from a register,
       and the queue offers the entry behind its head from a register of its own in that cycle
     - none, because a hold queue can send one request per cycle
   * - slice to response crossbar
     - each slice's response is registered on arrival, and the register is the tail of its port queue
     - none, because a response in the register is granted from there when its queue is empty
   * - response crossbar to slice, room
     - the room of a port counts the line offered in the same cycle, and the slice registers it and
       chooses the next line for its output stage from it, so that a line offered in the next cycle
       finds a place
     - none while a queue drains: a slice still sends a port a line every second cycle; a port's room
       returns a cycle later after its queue was full
   * - memory port to registers, error reports
     - the registers take the reports from a register
     - error log and interrupt one cycle later
   * - slice to memory port, reads and writes
     - the port grants from the requests it registered in the previous cycle and answers with ready from
       a register, then registers the request it takes before it looks for the line in its trackers
     - a request is taken two cycles after it is offered at the earliest, and a slice has at most one
       request of each kind taken by a port every two cycles
   * - registers to the reconfiguration controller, remap period
     - the capped ``REMAP_PERIOD`` and the restart leave the registers from registers
     - the restarted period begins in the third cycle after the access phase of the write
   * - global reset to the slices
     - a slice's reset leaves the last register of its reset chain, which ``rst_n`` clears
     - a slice enters reset one cycle after ``rst_n`` falls, when every unit that it talks to is in reset
       already, and leaves it two cycles after ``rst_n`` rises; none at the ports
   * - bucket map and registers to the slices, draining mask, partition masks and reserve enable
     - the tag pipeline takes the op's draining bit, its partition's mask and the slice's ``RSV_ENABLE`` bit
       at stage 3 into registers for the stage 4 decision
     - a change reaches the ordering point one cycle later (see `Draining mask`_, `Partitions`_ and
       `Reserve storage`_)

With the lookup stage the unloaded read hit takes 19 cycles from AR accept to last R beat, against the target
of 20, and the indirect hit, served on the same path, 19 against 24.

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
     - byte address [7:6] XOR [19:18]

Reduced builds use the same rules with fewer sets (the set index is the low bits of the line address) or fewer
slices (bucket b maps to slice b mod the slice count after reset).

The downstream port must not depend on byte address bits [17:14] alone. Those bits enter the low four bits of
the bucket, which choose the slice after reset, so for the lines of one set in one slice they are fixed within
any 4 MiB window, and every way of the set (and of its fellow group) would leave on one port. Bits [19:18] are
free of that choice, so the write-backs of a walker slot spread over the four ports.

Upstream AXI behaviour
----------------------

Each upstream port accepts up to one read and one write address per cycle and keeps up to 65 read and 65 write
transactions outstanding. ``arready`` and ``awready`` are low while the port has 64 of that kind outstanding, not
counting one whose last R beat or B waits at the port.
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

A write with ``awatop`` not zero is an AXI5 atomic. AtomicStore, AtomicLoad and AtomicSwap take 1, 2, 4 or 8
bytes, aligned to that size. AtomicCompare carries a compare value and a swap value of equal size, 2, 4, 8, 16
or 32 bytes together as given by ``awsize``. Its address is aligned to half that size and points at the compare
value, and the swap value fills the other half of the ``awsize``-aligned container. The operation works on the
half-size value at the address, and writes the swap value there only when every byte equals the compare value.
The operations of AtomicStore and AtomicLoad are ADD, CLR, EOR, SET, SMAX, SMIN, UMAX and UMIN, little-endian
when ``awatop[3]`` is 0 and big-endian when it is 1. An atomic allocates like a write and is ordered like a
write (same ID in address order, effect at the ordering point of its line). Whether an atomic that changes no
byte (a failed compare, or a value equal to the old one) leaves its line dirty is free, and so is a later
write-back of that line.

AtomicLoad, AtomicSwap and AtomicCompare return the original data as one R beat with ``rid`` = ``awid`` and
``rlast`` set, as well as a B response. As for a read, ``rdata`` carries the aligned 32-byte half of the line
that holds the address, as the line stood before the atomic. The returned value is in the byte lanes of its
address, and the other lanes hold the rest of that half. The R beat and B carry the same response, and both
leave only after the slice has read the line, because the line's ECC result decides the response. The B of
an AtomicStore also waits for that read.

An atomic must meet every rule below. The block answers one that breaks any of them with SLVERR and changes
nothing. Where ``awatop`` encodes AtomicLoad, AtomicSwap or AtomicCompare, it also sends one SLVERR R beat of
zero data. A reserved ``awatop`` encoding gets B only.

.. list-table::
   :header-rows: 1

   * - field
     - rule
   * - ``awatop``
     - AtomicStore (``01eooo``), AtomicLoad (``10eooo``), AtomicSwap (``110000``) or AtomicCompare (``110001``)
   * - ``awlen``
     - 0, one beat
   * - ``awsize``
     - 0 to 3 for AtomicStore, AtomicLoad and AtomicSwap, 1 to 5 for AtomicCompare
   * - ``awaddr``
     - aligned to the value size (half the container for AtomicCompare), so the atomic lies inside one line
   * - ``awburst``
     - INCR or WRAP, which describe the same beat when ``awlen`` is 0, so the block does not tell them apart
   * - ``wstrb``
     - set on every byte of the outbound data (the whole ``awsize`` container)

``awlock`` is ignored on an atomic. An atomic whose bytes touch an uncorrectable word in a dirty line is
answered SLVERR and changes nothing. A compare value or operand touches the words that hold its own bytes, so
an AtomicCompare swap value and the rest of the line are not counted. An atomic that meets an uncorrectable
word anywhere in a clean line is performed on memory's good copy, as for a partial write.

AXI5 forbids a master to reuse the ID of an outstanding atomic, or to issue an atomic with the ID of an
outstanding transaction. The block does not check it. If it happens, every transaction still completes and B
responses of the ID keep their address order, but the R beat of the atomic and the R beats of reads with the
same ID can arrive in either order.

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
merge or of an atomic, and the read of an evicted line. Each such read that finds a corrected word counts once in ``ECC_CORR``
and sets ``IRQ_STATUS.ECC_CORR``. Each that finds an uncorrectable or poisoned word counts once in
``ECC_UNCORR``, sets ``IRQ_STATUS.ECC_UNCORR`` and is logged with the address of the line read, TYPE 2 and the
line's downstream port in ``MEM_PORT``. Single-bit errors are not logged. Corrected data is not written back to
the array, and a line with an uncorrectable word stays cached until it is written, evicted or invalidated. Any
read beat of such a line gets SLVERR, whichever word it covers. A write into a dirty line with an uncorrectable
word is answered OKAY.

The error log (``ERR_ADDR_LO``, ``ERR_ADDR_HI``, ``ERR_INFO``) keeps the first error until ``ERR_INFO.VALID``
is cleared. Later errors only set their status bits and ``ERR_INFO.OVERFLOW``.

Completion bound
----------------

With every downstream port answering each request within 300 cycles of its address handshake and asserting
each ready at least one cycle in two, an accepted transaction completes (last R beat or B handshake) within

   2,000 + 8 x L + 400 x M + S cycles

of its address handshake (for a write, of its last W beat). L is the number of lines of the transactions
outstanding on every port, reads and writes, when it is accepted, its own included. M is the largest number,
over the lines that it accesses, of line accesses to that line by those outstanding transactions other than
itself, because same-line requests of a draining bucket follow each other by memory round trips. S is the
number of cycles in which its port held ``rvalid`` or ``bvalid`` while the master held ready low. Time before
the slices finish tag initialization after a reset does not count. The same bound holds while buckets move and
slices power down or up, with the time a request spends in a hold queue included.

The bound is given for the full-size build and for the builds of four and 16 slices of 64 sets, on which the
tests check it. No bound is stated for smaller builds, such as two slices of four sets.

A downstream port that breaks either condition, such as a write channel held not ready for thousands of
cycles, suspends the bound, and a write response as well as a read can then wait until the port takes writes
again. Once every port meets both conditions again, a transaction accepted before that cycle completes within
the bound counted from it.

Responses of different ports do not wait for each other. Each slice offers a line to the response crossbar
only for a port that has room for it there, so a port whose R channel is stalled, or that receives lines from
many slices at once, delays other ports only through the request inputs and tag pipelines that they share.
A slice holds read data leaving its data array in 16 response slots. Every port owns one of them and shares
the other eight, and a read or atomic hit passes the ordering point only while its port has a slot in reserve:
its own slot if the port has no line in the slots or on the way to them, otherwise a shared one. A port
whose lines cannot leave therefore fills at most its own slot and the eight shared ones, and every other
port keeps its own slot. Such a hit replays until its port has a slot again.
For verification the following bound holds. While one port holds ``rready`` low with up to 64 lines
outstanding, and every other port has at most one line outstanding, a read hit of one line on another port
completes within 36 cycles of its address handshake. This is the unloaded hit latency target of 20 cycles plus
one cycle for each port's line ahead of it at the slice input and one for each at the slice output.

Caching behaviour
-----------------

Reads and writes allocate. A read miss or partial write miss fetches the line from memory. A write that covers
all 64 bytes of a line needs no fetch. A write marks its line dirty, but a fill installs its line clean when the
writes of its miss set no strobe. A dirty line is written back as a full line when it is evicted. Memory sees no
other write, except the write-throughs listed below.

Replacement
~~~~~~~~~~~

Each set keeps an 11-bit tree pseudo-LRU over its 12 normal ways. Node 0 splits ways 0-5 from 6-11. Node 1
splits 0-2 from 3-5 and node 2 splits 6-8 from 9-11. In each group of three ways (0-2, 3-5, 6-8, 9-11 for groups
0 to 3), node 3 + 2g separates the first way from the other two and node 4 + 2g separates the remaining two. A
node bit of 0 points at the left (lower) side. A direct hit and an install make their way most recently used:
every node on the way's path is set to point away from it. Lookups that miss do not change the bits, and a
walk changes no pseudo-LRU bit. Tag initialization sets all bits to 0 and all ways invalid.

The victim of an install is the lowest-numbered invalid way that the partition may allocate. If there is none,
the tree is walked from node 0, following each node's bit unless the side it points at holds no allowed way, in
which case the other side is taken.

Partitions
~~~~~~~~~~

``AxUSER`` carries the partition ID of a request. ``PART_MASK[p]`` gives the normal ways that partition p may
allocate. A hit is served in any way. A mask of zero means that partition does not allocate: a read miss is
fetched and answered without install, and a write miss is written to memory with its strobes, without a fetch.
A mask write takes effect for every lookup after the APB write completes, a lookup being the cycle in which a
request's or fill's tags are compared (stage 3 of the tag pipeline), whose mask the ordering point in the next
cycle uses. A miss uses the mask that holds when its fill installs, so a mask emptied while a miss is in flight leaves the line uninstalled, and its reads are
answered and its writes are written through from the fill.

Hit classes and event counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each line request is classified once, when it passes the ordering point: a direct hit (in normal storage), an
indirect hit (in reserve storage) or a miss (not present, including a request that joins a miss already in
flight). The slice counts it in ``EVENT[s][ACCESS]`` and in one of ``DIRECT_HIT``, ``INDIRECT_HIT`` or
``MISS``. ``EVICT`` counts valid normal victims displaced by an install, whether they move to reserve
storage or leave the cache. Indirect-hit swaps are not counted. ``WRITEBACK`` counts dirty lines that leave the
cache by eviction or by a walk. Write-throughs are not counted. On traffic where each transaction starts at
least 64 cycles after the previous one completed and after the block's last downstream transfer, these counts
are exact and follow the replacement rules above, provided no fill meets the ECC lock of the line in its only
allowed way (see `Decisions`_).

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
served and the line stays in reserve storage.

The move is made by a swap operation that the hit queues and that passes through the tag pipeline later. The
queue holds four swaps, and queued swaps take pipeline slots that no other source wants. A request enters the
pipeline only while the queue has an entry for it and for every operation ahead of it that may still queue a
swap. While it has not, the queued swaps go ahead of new and replayed requests, but never ahead of fills,
walker slots or merges that run again. Every indirect hit is therefore moved. Until its swap passes stage 4 the
line stays in its reserve entry, and another access to it meanwhile is a further indirect hit, whose swap finds
the line moved and does nothing.

A swap that cannot move its line at stage 4 goes back to the end of its queue. This happens when an operation
just ahead of it changed its line, its set or its group's reserve row, when the allowed or locked ways of its
set changed after its victim was chosen, while its line is locked for an ECC result, while its group is being
walked, or while a bank it needs has no queue room. A swap does not wait for requests of its
line that wait in the replay table, because those requests cannot enter while the queue is full. Only a swap
that moves its line holds back the later operations of that line. One that goes back to its queue, or finds
the line gone, has changed nothing, and the operations behind it go on as if it had not been there. Several
queued swaps of one hot line therefore cannot keep sending each other back, and the first of them moves the
line once nothing else holds it.

On an
install, a valid normal victim moves to the group's lowest invalid reserve entry or, if none is free, to the
row's LRU entry, whose line is evicted. A slice's reserve storage can be switched off under traffic, after which
victims leave the cache and a walk cleans and invalidates every reserve row.

Reserve storage is on in every slice after reset. Clearing a slice's bit of ``RSV_ENABLE`` takes effect for every lookup and install after the APB write
completes, taking the cycle of the tag compare as that of the lookup or install, as for `Partitions`_. From then on no line moves into reserve storage, lookups still search the reserve rows, and an
indirect hit moves its line into an invalid allowed way only. With no such way the line is served and stays
in its entry. The bit does not start a walk: firmware starts a reserve disable walk of the slice through
``WALK_CTRL``, and a line may stay in reserve storage until that walk has visited its row. Setting the bit
again lets victims move into the free entries.

The counters show these rules on the serialized traffic of `Hit classes and event counters`_. An indirect hit
counts ``INDIRECT_HIT`` and, when its line moves into the normal set, ``SWAP``. A valid normal victim that
moves into a reserve entry counts ``EVICT`` and ``MOVE``, and one that leaves the cache counts ``EVICT`` alone.
A swap counts ``SWAP`` alone, and the normal line that it places in the reserve entry counts neither ``EVICT``
nor ``MOVE``. A reserve line evicted to free the row's LRU entry counts neither, and counts ``WRITEBACK`` if it
was dirty. An atomic is classified and served like a write, in the reserve entry on an indirect hit.

Draining and write-through
~~~~~~~~~~~~~~~~~~~~~~~~~~

A request to a bucket in the DRAINING or HELD state never allocates. A read hit is served and a read miss is
fetched without install. Every write is written through, as follows.

.. list-table::
   :header-rows: 1

   * - draining write
     - line afterwards
     - memory receives
   * - full-line write, hit in a normal way
     - valid, clean, holding the write
     - the line, all strobes set
   * - partial write, hit on a clean line in a normal way
     - valid, clean, holding the merged line
     - the written bytes with their strobes
   * - partial write, hit on a dirty line in a normal way
     - valid, clean, holding the merged line
     - the merged line, all strobes set
   * - hit in a reserve entry
     - the entry stays valid and becomes clean, holding the merged line
     - as for a normal way: the whole line for a full-line write or a dirty entry, otherwise the written bytes
   * - miss
     - not cached
     - the written bytes with their strobes

An atomic that hits, in a normal way or a reserve entry, is computed on the line in the data array, and the
line stays valid and becomes clean. Memory receives the changed line with all strobes set if the line was
dirty, and the bytes that the atomic wrote, with their strobes, if it was clean. An AtomicCompare whose
compare fails writes no byte, and on a clean line it sends a write with no strobe set. An atomic that
fails on an uncorrectable word of a dirty line changes nothing and answers SLVERR, and memory receives the
unchanged line with ``awuser`` set. An atomic on a clean line with an uncorrectable word sends a write with no
strobe set, and runs again as a miss as described below. An atomic miss computes in its fill buffer and writes
the line through. Later writes to a line whose write-through still waits in the write-back buffer merge into
that entry, a full-line write hit included, unless that write-through is of a partial write to a dirty line
or of an atomic, whose data comes from the array.
Such merges are taken only while no fetching miss of the line (a read, a partial write or an atomic) waits
behind the entry. A fetching miss of such a line waits at the ordering point, and later requests of the line
wait behind it in arrival order and join its miss entry, so no write reaches memory ahead of an older
operation of its line. An entry that has taken a merge is not offered to the memory port until the merged
bytes are in it.

Lines of a draining bucket therefore stay valid and readable until the invalidating walk of the drain (see
`Walk unit and write-back fence`_) visits their set. A partial write to a dirty line, or an atomic, changes the
line and reads the changed line out to the write-back buffer in one data-array command, so the write-through
holds every older write of the line. Each retires when the array has its data, like the same request to a
line that does not drain, and its write-through is then not counted in flight. A partial write to a clean line
holds the line's ECC lock like any partial write to a clean line. If its merge meets an uncorrectable word,
the line is invalidated and the write is written through a second time with the same bytes, so memory keeps
its good copy of the other words and receives the written bytes twice in a row. Such a write retires at its
ECC result rather than when its first write-through is taken, and the lock keeps the invalidating walk from
passing the set before then, so its write-through is behind that walk's fence. The write-throughs of the other uncounted writes are reserved at
stage 4 before the invalidating walk visits their set, so they are behind its fence as well.

Tag pipeline arbitration
~~~~~~~~~~~~~~~~~~~~~~~~

The tag pipeline of a slice takes one operation per cycle. Its sources, highest priority first, are merges
that run again after an uncorrectable ECC result, fills, requests waiting in the replay table, walker slots
and new requests from the slice input. A new request that has been passed over in seven slots takes the next
one ahead of the replay table and the walker, so new requests get at least one slot in eight. Queued swaps
take the slots that no other source wants, or go ahead of requests as described under `Reserve storage`_.
Fills and merges that run again cannot replay, so while one of them waits for room no lower source is
granted and the pipeline empties for it.

A request from the replay table is not granted in the cycle after a fill of its fellow group, and another
source may take that slot. The fill can write the group's reserve row at stage 5 while the request is at
stage 4, and the request would then replay on the stale row. Fills of a set that installs many misses can
follow one another closely, so a request that always took the slot right behind one could replay past the
completion bound.

Maintenance walks
-----------------

A walk visits every set of one slice, and every reserve row, in the tag pipeline at a rate of one slot in STEAL
cycles (a STEAL of 0 acts as 1). A clean writes every dirty line that its filter covers back to memory and keeps
it valid and clean. A clean and invalidate also invalidates every covered line. Neither discards dirty data.
The filter covers the whole slice, the lines from ``WALK_BASE`` to ``WALK_LIMIT`` inclusive (by line address),
or the lines whose bucket is set in ``WALK_BUCKETS``. A range whose base is above its limit covers no line.
A reserve disable walk cleans and invalidates every entry of every reserve row of the slice, whatever its FILTER
(0 to 2), and touches no normal way. Requests keep flowing during a walk, and a line written after its set was
visited can be dirty again when the walk ends. A walk ends when its last slot has passed and the write-back
buffer entries present then have been taken by the memory port. The port orders every later request
to those lines behind these writes, so from the end of the walk a read of a covered line that was not written
after its visit returns the latest data. Memory itself holds that data once the port has sent the writes and
memory has answered them, which can be some hundreds of cycles after the walk ends. After a clean and invalidate every covered
line that was not accessed after its visit misses.

The walker presents one slot at a time, each at least STEAL cycles after the one before and once the result
of that one is known. A slot replays only for its own lines or for write-back room (see `Walk unit and
write-back fence`_). A walk of a slice with SETS sets that writes nothing back and whose slots do not replay
ends within 1.25 x SETS x max(STEAL, 8) + 16 cycles of its start, whatever the state of lines outside its
filter. Slots rank below fills, merges that run again, replayed requests and, in one slot of eight, new
requests (see `Tag pipeline arbitration`_), so a steady stream of those can still delay a walk.

A clean or invalidate slot takes one pipeline slot, whatever the number of its dirty lines. It reserves its
write-back entries at stage 4, writes the tag row (or the reserve row) once at stage 5, and in the same cycle
takes all its write-back entries and sends the data array one walk command with the mask of its dirty ways.
Each bank expands the command into one line read per dirty way of its own, in way order, and the two banks do
so in parallel. The command keeps its place in each bank's in-order command queue, so a later fill, write or
move to a way that the slot freed is applied only after the old line has been read. The line reads share the
write-back buffer's one line per cycle from the array, and the pipeline never waits for them. Operations may
follow a slot in the next cycle. A fill or an ECC re-run, which cannot replay, is admitted behind a slot in
stages 2 to 4 only when the write-back buffer could still take the slot's largest possible share, and waits
otherwise.

Downstream AXI behaviour
------------------------

Every downstream transfer is one 512-bit beat of a whole line. Reads are always whole lines. A write-back
carries all strobes. A write-through carries the strobes that `Draining and write-through`_ and `Partitions`_
give, and a fill that does not install writes its line with all strobes, or the written bytes alone when its
fetch failed. The write address is sent in the same cycle as its data or before it. ``awuser`` is set when the
line holds an uncorrectable or poisoned word.

Each port keeps up to 256 reads and 256 writes outstanding. Every outstanding read has an ``arid`` of its own,
and reads may complete in any order. The ``awid`` of a write is a function of its line address alone, the XOR
of the five bytes of address bits [47:8], so every write of one line carries the same ID and memory applies
and answers them in order, as AXI requires of writes with one ID. Writes of other lines may share the ID and
are then ordered too.

Memory sees the requests to a line in the order of the cache:

* a read of a line is issued only after every older write of that line has received its B response;
* a write of a line is issued only after every older read of that line has received its data;
* a write behind an older write of its line is issued without waiting, on the same ``awid``.

A request that waits for its line in this way holds back no request to another line, from its own slice or
from any other. Each slice offers its reads and its writes to each port on separate queues, and the port
grants the slices round-robin on each channel. The write channel gives a draining slice (one being walked out
of its buckets or powered down) at least one grant in ``DRAIN_SHARE`` while ``DRAIN_SHARE_EN`` is set, and
keeps ``DRAIN_RESERVE`` of each port's 256 write trackers for the writes of draining slices, so that a drain
keeps its pace while every other slice misses at its full rate. ``DRAIN_RESERVE`` is capped at 192.

Q-channel
---------

Idabel-LLC is the controller side of each slice's Q-channel. ``qacceptn`` and ``qdeny`` are synchronized with two
flops. In Q_RUN ``qreqn`` is high. To power a slice down, once it holds no buckets and is idle, the block drives
``qreqn`` low. ``qacceptn`` low (Q_STOPPED) means the slice is off. ``qdeny`` high (Q_DENIED) leaves the slice
powered and empty, and the block raises ``qreqn`` (Q_CONTINUE) and waits for ``qdeny`` low to return to Q_RUN.
The slice's home buckets are then returned to it (see `Bucket handoff`_). To power up, the block raises ``qreqn`` and waits for ``qacceptn`` high. ``qactive`` is low in Q_STOPPED
and high in every other state, so it rises with the exit request. The slice stays in reset until ``qacceptn``
is seen high again.

Registers
---------

The APB port has zero wait states (``pready`` high). Registers are 32 bits, ``pstrb`` is honoured per byte on
writable registers, an unmapped offset reads zero and answers ``pslverr``, and a write to a read-only register is
ignored without error. Fields not listed read zero. A field that acts as a capped value, and bits that are
ignored, read back as written. A command register (``CMD``, ``WALK_CTRL``) acts once per write with all four
strobes set, and reads zero. A build with fewer slices keeps the same map, and the fields
and registers of the slices it leaves out read zero.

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
     - 0x00020000
     -
   * - 0x008
     - IRQ_STATUS
     - W1C
     - 0
     - [0] MEM_WRITE_ERR, [1] MEM_READ_ERR, [2] ECC_UNCORR, [3] ECC_CORR, [4] WALK_DONE, [5] RECONFIG_DONE,
       [6] MOVE_REJECTED, [7] CMD_REFUSED
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - the bits of IRQ_STATUS
   * - 0x010
     - ERR_ADDR_LO
     - RO
     - 0
     - byte address [31:0] of the first logged error, line aligned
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
       MEM_PORT, [16] OVERFLOW (another error arrived while VALID was set or in the cycle it was logged,
       cleared with VALID)
   * - 0x020
     - SLICE_STATUS
     - RO
     - 0xFFFFFFFF once the tags are initialized
     - [15:0] slice powered, [31:16] slice tags initialized
   * - 0x024
     - MEMPORT_CTRL
     - RW
     - 0x6031
     - [0] DRAIN_SHARE_EN, [7:4] DRAIN_SHARE (one grant in DRAIN_SHARE for a draining slice's writes),
       [15:8] DRAIN_RESERVE (write trackers per port kept for draining slices, values above 192 act as 192)
   * - 0x028
     - SLICE_SERVICE
     - RO
     - 0x0000FFFF once the tags are initialized
     - [15:0] slice in service, [31:16] walk running on the slice
   * - 0x02C
     - RSV_ENABLE
     - RW
     - 0xFFFF
     - [15:0] reserve storage enabled per slice
   * - 0x030
     - POLICY_CTRL
     - RW
     - 0x0C020840
     - [0] ENABLE, [3:1] reserved, [7:4] HYSTERESIS (periods), [12:8] MIN_LIVE (slices), [23:16] LOW_PCT,
       [31:24] HIGH_PCT
   * - 0x034
     - REMAP_PERIOD
     - RW
     - 0x000186A0
     - [31:0] cycles per remap period; values below 1,024 act as 1,024 and values above 0x0FFFFFFF act as
       0x0FFFFFFF, so that ``USAGE_TOTAL`` fits in 32 bits; a write restarts the current period with the
       new length (see `Usage policy`_)
   * - 0x038
     - SEQ_CTRL
     - RW
     - 0x1
     - [3:0] STEAL (steal rate of the sequencer's walks)
   * - 0x03C
     - SEQ_STATUS
     - RO
     - 0
     - [0] BUSY, [2:1] KIND (0 none, 1 power-down, 2 power-up or return, 3 move), [7:4] SLICE, [15:8] BUCKET,
       [16] DENIED (the last power-down ended in a Q-channel deny). BUCKET is the bucket being held by a
       power-down, or moved by a move or return. A power-up or return shows the lowest home bucket of its
       slice until its first bucket moves, so BUCKET never decreases during a return. Before a power-down
       holds its first bucket, BUCKET is free. The return after a deny shows KIND 2 with DENIED set.
   * - 0x040 + 4p
     - PART_MASK[p], p = 0 to 15
     - RW
     - 0xFFF
     - [11:0] normal ways that partition p may allocate
   * - 0x080
     - CMD
     - WO
     - 0
     - [1:0] OP (0 power down, 1 power up, 2 move bucket), [7:4] SLICE (the slice to power, or the move's
       target), [15:8] BUCKET
   * - 0x084
     - WALK_CTRL
     - WO
     - 0
     - [1:0] OP (1 clean, 2 clean and invalidate, 3 reserve disable), [3:2] FILTER (0 whole slice, 1 address
       range, 2 bucket mask), [7:4] SLICE, [11:8] STEAL
   * - 0x088
     - WALK_BASE_LO
     - RW
     - 0
     - byte address [31:0] of the first line of the range (bits [5:0] ignored)
   * - 0x08C
     - WALK_BASE_HI
     - RW
     - 0
     - [15:0] byte address [47:32]
   * - 0x090
     - WALK_LIMIT_LO
     - RW
     - 0
     - byte address [31:0] of the last line of the range, inclusive (bits [5:0] ignored)
   * - 0x094
     - WALK_LIMIT_HI
     - RW
     - 0
     - [15:0] byte address [47:32]
   * - 0x098
     - WALK_STATUS
     - W1C
     - 0
     - [15:0] DONE per slice, [31:16] REFUSED per slice
   * - 0x0A0 + 4i
     - WALK_BUCKETS[i], i = 0 to 7
     - RW
     - 0
     - bucket mask bits 32i to 32i + 31
   * - 0x100 + 0x40s + 4e
     - EVENT[s][e], s = 0 to 15, e = 0 to 9
     - RO
     - 0
     - 32-bit wrapping count of event e of slice s: 0 ACCESS, 1 DIRECT_HIT, 2 INDIRECT_HIT, 3 MISS, 4 EVICT,
       5 WRITEBACK, 6 ECC_CORR (lines read with a corrected word), 7 ECC_UNCORR (lines read with an
       uncorrectable word), 8 SWAP (indirect hits moved into normal storage), 9 MOVE (normal victims moved
       to reserve storage). A slice's power cycle leaves its counters as they are.
   * - 0x500 + 4s
     - USAGE_CUR[s], s = 0 to 15
     - RO
     - 0
     - accesses of slice s in the current remap period
   * - 0x540 + 4s
     - USAGE_LAST[s], s = 0 to 15
     - RO
     - 0
     - accesses of slice s in the last complete remap period
   * - 0x580
     - USAGE_TOTAL
     - RO
     - 0
     - accesses of all slices in the last complete remap period
   * - 0x600 + 4i
     - BUCKET_TABLE[i], i = 0 to 63
     - RO
     - bucket b in slice b mod 16, NORMAL
     - byte k for bucket 4i + k: [3:0] SLICE, [5:4] STATE (0 NORMAL, 1 DRAINING, 2 HELD)

Each cause in ``IRQ_STATUS`` is set by its event whatever ``IRQ_ENABLE`` holds, and ``irq`` is high while any
bit is set in both. WALK_DONE is set when a firmware walk finishes, RECONFIG_DONE when a power-down, power-up or
firmware move finishes (a power-down that ends in a Q-channel deny finishes when its returned buckets are
all NORMAL in the slice, and runs as a sequence until then), MOVE_REJECTED when a firmware move
is rejected and CMD_REFUSED when a power command or a walk start is refused. The sequencer's own walks set
neither WALK_DONE nor WALK_STATUS.

The C header ``rtl/include/idl_regs.h`` gives the same offsets and fields.

Usage policy
------------

Each slice counts its accepted line requests in ``USAGE_CUR``. A remap period is ``REMAP_PERIOD`` cycles. At its
end the counts move to ``USAGE_LAST``, their sum to ``USAGE_TOTAL``, and the counts restart from zero. With
``POLICY_CTRL.ENABLE`` set, the controller then compares each in-service slice's count c against the total T:
the slice is cold when 100 c < LOW_PCT T and hot when 100 c > HIGH_PCT T. A period with T = 0 leaves every
streak unchanged. A slice that has been cold for HYSTERESIS consecutive periods (at least one) is powered down,
the least used of them first, ties to the lowest slice number, when more than MIN_LIVE slices are in service
and no sequence runs. When some in-service slice has been hot for HYSTERESIS consecutive periods and a slice is
off, the lowest-numbered slice that is off is powered up, when no sequence runs. A decision starts at most one
sequence per period. Clearing ENABLE stops new decisions and leaves running sequences to finish.
A slice out of service in the cycle whose state the decision uses (below) has both streaks cleared, and a
power-down that ends in a Q-channel deny clears the slice's cold streak. When a power-up and a power-down are
both due, the power-up is started.

A write to ``REMAP_PERIOD`` restarts the current period, so that firmware which sets a new length sees the
first decision one new period after the write. A write with no strobe set changes nothing. The restarted
period begins in the third cycle after the access phase of the write and lasts the new length. The cut
period ends without a decision, ``USAGE_CUR`` restarts from zero, and ``USAGE_LAST``, ``USAGE_TOTAL`` and the
streaks keep the values of the last complete period. When the cycle before the restarted period is the last
cycle of a period, that period is cut as well. A decision already under way from the previous period end is completed as usual.

The slices are scanned one per cycle, so the decision is made in the decision cycle, the (n + 4)th cycle after
the period's last cycle in a build of n slices (the 20th in the full build). ``USAGE_LAST`` shows the new
counts to a read whose setup phase falls in the cycle after the period's last cycle. The decision uses the
service state and sequence state of the third cycle after the period's last cycle, in which a ``CMD`` write
completed in the last cycle or earlier has already started its sequence. ENABLE and the other fields of
``POLICY_CTRL`` are taken as writes completed up to the period's last cycle left them. When ENABLE is set
and no sequence runs in that third cycle, the policy holds the sequencer from the cycle after the period's
last cycle up to the cycle before the decision cycle (n + 3 cycles), whether or not the decision then starts a
sequence.

Firmware commands
-----------------

A write to ``CMD`` starts a power-down or power-up of a slice or moves one bucket. A power-down is refused when
a sequence runs, when the slice is not in service, or when it is the only slice in service. A power-up is
refused when a sequence runs or the slice is powered. A refused power command changes nothing and sets
CMD_REFUSED, and so does a ``CMD`` write with an OP of 3. A move follows `Firmware moves`_ and sets
MOVE_REJECTED when it is rejected. A move also counts as a sequence, so it is refused with MOVE_REJECTED while
another sequence runs. A ``CMD`` write that completes while the policy holds the sequencer is refused, or
rejected if it is a move, as if a sequence were running. A ``CMD`` or ``WALK_CTRL`` write that completes in the
decision cycle is taken after the decision, and is refused or rejected as if the sequence that the decision
starts had already been running. Cycles are counted here by the access phase of the write (see `Usage
policy`_). CMD_REFUSED, MOVE_REJECTED and a walk's REFUSED bit are seen by a read whose setup phase is the
fourth cycle after the access phase of the refused write, or later.

A write to ``WALK_CTRL`` starts a firmware walk on one slice with the range in ``WALK_BASE`` and ``WALK_LIMIT`` or
the mask in ``WALK_BUCKETS``. It is refused, with its REFUSED bit and CMD_REFUSED, when a walk runs on the slice,
when a sequence involves the slice, or when the slice is not in service. An OP of 0 or a FILTER of 3 is refused the
same way. An accepted walk shows as running in ``SLICE_SERVICE`` from the third cycle after the access phase of
the write, and a read samples the register in its setup phase, so a read that starts right after the write can
still find the bit clear. The bit stays set until the walk has finished, and a refused write changes no bit of
``SLICE_SERVICE``. The walk's DONE bit and WALK_DONE are set when the walk has finished, write-back fence
included. A walk takes its filter from ``WALK_BASE``, ``WALK_LIMIT`` and ``WALK_BUCKETS`` as they stand when
``WALK_CTRL`` is written, so they can be set for a walk of another slice while one runs. A firmware walk is never
cut short. A power-down, return or move whose walk needs a slice on which a firmware walk runs starts its own walk
there only when that walk has finished.
A ``WALK_CTRL`` write is taken as usual while the policy holds the sequencer, because the hold involves no
slice, and a power-down that the decision then starts on that slice waits for the walk by this rule.

Global reset and slice power cycle
----------------------------------

While ``rst_n`` is low every port holds its ready and valid outputs low, and ``qreqn`` is high. The power
controllers must be reset with ``rst_n`` and leave reset in Q_RUN with every slice powered, because the block loses
the state of a Q-channel handshake in progress. The upstream masters and the memory must be reset with ``rst_n``,
so no response crosses a reset of the block. After reset all state and all cached data are gone, bucket b maps
to slice b mod 16 and every partition may allocate every way. Until its tags are initialized, a slice is powered
and out of service, and shows a walk running. It is then in service. A transfer offered in the first cycle
after reset is accepted and served once the tags are initialized.

A slice is powered down only after it holds no bucket and no line, so its power cycle loses no data. While it is
off it is held in reset, its outputs are idle and its RAM contents are lost. Coming back, it initializes its tags
before it takes any bucket.

Bucket handoff
--------------

A bucket changes slice by a handoff. The bucket is drained out of its old slice, its new requests are held,
and its table entry flips to the new slice once nothing of the bucket is in flight in the old slice. The
power-down sequence, the return of buckets after a power-up or a Q-channel deny, and firmware moves all use
the same handoff. The rules below are the ones the handoff and slice-pipeline models check, and each one can
be observed at the ports and registers or through the bound assertions.

Bucket states
~~~~~~~~~~~~~

Each bucket has a state, a slice number, a target slice while it moves, an in-flight counter, a hold-bound
count and a draining mask bit. After reset every bucket is NORMAL in its home slice (bucket b in slice
b mod 16) with both counts at zero and the mask bit clear.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - condition
     - action
   * - NORMAL
     - DRAINING
     - step 1 of a power-down of the bucket's slice, the return of a home bucket, or an accepted firmware move
     - mask bit set, target slice fixed for a return or a move
   * - DRAINING
     - HELD
     - a walk that covers the bucket has finished in the bucket's slice, including its write-back fence, and a
       hold queue is free
     - hold queue allocated to the bucket, target of a power-down chosen from ``USAGE_LAST`` of that cycle,
       mask bit stays set
   * - HELD, not flipped
     - HELD, flipped
     - the in-flight counter is zero
     - slice number becomes the target, mask bit cleared, hold queue starts draining to the new slice
   * - HELD, flipped
     - NORMAL
     - the hold queue is empty and the hold-bound count is zero
     - hold queue freed

No other transition exists. A bucket never returns from DRAINING to NORMAL without a flip, and a second move
of a bucket can only start once it is NORMAL again. A lookup that sees HELD before the flip sends the request
to the hold queue, and a lookup in the flip cycle sees HELD before the flip. After the flip a request to the
bucket waits at its lookup until the bucket is NORMAL, so steady traffic to the bucket cannot keep its hold
queue from emptying. A lookup is answered one cycle after it is made, from the table as it was in the cycle of
the lookup, and the request is counted in the cycle of the answer. A request can therefore still be routed to
the old slice in the first HELD cycle. Up to four buckets are HELD at once. A bucket that
finds no free hold queue stays DRAINING, which is safe because a DRAINING bucket never allocates.

Routing
~~~~~~~

A request to a NORMAL or DRAINING bucket is sent to the bucket's slice. A request to a HELD bucket that has not
flipped is sent to the bucket's hold queue, which is a crossbar destination of its own. After the flip the hold
queue sends its requests in order to the new slice, and new requests to the bucket wait at their lookup. A
slice serves a request according to the mask bit that it reads when the request reaches the ordering point,
not the state seen at routing.

Each slice input takes one request per cycle from the eight ports and the four hold queues. The ports are
granted round-robin among themselves, and so are the hold queues. While both a port and a hold queue request,
the two groups take turns: a grant to a hold queue is followed by a grant to a port, and a grant to a port by a
grant to a hold queue. A group that alone requests is granted in every cycle. A hold queue sends up to one
request per cycle, so a flipped hold queue drains into a slice that the ports saturate at no less than one
request every two cycles. A requesting port therefore waits for at most 15 grants of its slice to other sources
(seven to ports and eight to hold queues), and a requesting hold queue for at most seven (three to hold queues
and four to ports). Because a hold queue holds only requests that saw HELD before the flip, its turns delay
the ports of its slice by at most its 16 entries per flip.

Draining mask
~~~~~~~~~~~~~

The mask bit of a bucket is set in the cycle the bucket enters DRAINING and cleared in the cycle it flips. It
stays set through HELD. Every slice checks it at the ordering point of each request and at the install of each
fill, as it was in the cycle before, when the op's tags were compared: one of the register stages that the
mask may pass on its way to the slices (see `Power-down sequence and Q-channel`_). While the bit is set the bucket's requests never allocate and are served as described in `Draining and
write-through`_. A fill whose bucket has the bit set does not install, whatever the bit was when its miss
began.

A request routed to the old slice while the bucket was DRAINING can reach the ordering point after the bucket
became HELD. Because the bit is still set, the request writes through instead of allocating, and the old slice
holds no line of the bucket at the flip.

Counting
~~~~~~~~

The in-flight counter of a bucket counts the bucket's requests that are in flight in its current slice. It is
changed as follows.

.. list-table::
   :header-rows: 1

   * - event
     - in-flight counter
     - hold-bound count (``FIX_HOLD_BOUND``)
   * - lookup of a NORMAL or DRAINING bucket routes a request to the slice
     - +1
     -
   * - lookup of a HELD bucket sends a request toward the hold queue
     -
     - +1
   * - a request leaves the hold queue for the new slice
     - +1
     -
   * - the new slice's input accepts a request that came from the hold queue
     -
     - -1
   * - a request retires in the slice
     - -1
     -

A read retires when its data has been sent. A write retires when its data is in the array, or, for a
write-through, when the memory port takes the write-through. A draining partial write or atomic that hits,
which does both, retires when the array has its data (a partial write to a clean line or an atomic on a clean
line when its merge reports its ECC result). A miss that does not install retires when its
data has been sent and any write-through it caused has been taken by the memory port. Evictions and walker
write-backs are not counted. A slice reports at most one decrement per cycle, and a decrement waiting in its
queue still counts as in flight.

Two invariants hold in every cycle and are checked by bound assertions. The in-flight counter equals the number
of the bucket's requests that were routed to or left the hold queue for the current slice and have not retired,
write-throughs waiting in the write-back buffer included, except the write-throughs of draining partial
writes and atomics that hit and have already retired. The hold-bound count equals the number of the
bucket's requests between a lookup that saw HELD and acceptance at the new slice's input. Neither ever
underflows or overflows.

A flip happens when a HELD bucket's counter is zero, at least as many cycles after the hold as the counter
update pipeline is deep, so that the counter is exact. A request looked up in the last DRAINING cycle is counted
in the first HELD cycle and shows in the counter three cycles later, and the flip reads the zero flag one cycle
after that, so a flip comes no earlier than four cycles after the first HELD cycle. At the flip no request of
the bucket is in flight in the old slice and no write-through of the bucket waits in its write-back buffer, the
uncounted ones being behind the fence of the invalidating walk. The bucket returns to NORMAL, and
its hold queue is freed, only when the queue is empty and its hold-bound count is zero, so no request that saw
HELD can reach a freed or reassigned hold queue or be overtaken by a request routed after the return. The last
request that can be bound for the queue was looked up in the flip cycle and is reported one cycle after it, and
the bucket map counts reports one cycle after they arrive, so the return comes no earlier than two cycles after
the flip.

Walk unit and write-back fence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A handoff out of a slice needs two walks of that slice with the same filter, a clean and then a clean and
invalidate. A power-down walks the whole slice. A return or a firmware move walks the host slice by bucket
mask. Each walk covers the buckets that were DRAINING when it started, and a bucket that enters DRAINING
during a walk waits for the next pair of walks.

The cleaning walk writes back the dirty lines and leaves them valid and clean, so the slice keeps serving
read hits of the bucket while the write-backs, the long part of the drain, go out. No request of a draining
bucket leaves a line dirty and no fill of it installs, so the invalidating walk finds no dirty line of the
covered buckets and removes all their lines. A bucket is held only after the invalidating walk has finished, because a line left
valid in the old slice would be hit again after the bucket returns there, with data older than the writes
made in the meantime.

The walk visits each fellow group as one unit, its four normal-set slots followed by the slot of its reserve
row. From the stage 4 pass of the first slot of a unit until the stage 4 pass of its last slot, every operation
that would move a line between the normal sets and the reserve row of that group is held back. The swap of
an indirect hit, of any bucket, replays. An install evicts its valid normal victim instead of moving it into
reserve storage, and writes it back if it is dirty, because the walk's slot of that set may be waiting for the
install's miss entry. After a unit of the invalidating walk, no line of a covered bucket is in the group, and none can come back because
the mask bit stops every install.

A walker slot, of a normal set or of a reserve row, passes stage 4 only when the write-back buffer can take every
dirty line that it writes back and walker slots then hold at most 24 of its 32 entries, so that evictions and
write-throughs always find one. A slot that cannot reserve them replays. A waiting slot collects the entries
that free up. While requests also replay for want of an entry, freed entries go to the slot and to the oldest
such request in turn, so that neither a stream of write-throughs to one busy line nor the walk can starve the
other. A later write to a line whose write-through still waits in the write-back buffer merges into that entry
instead of taking another, and a memory request that waits for an older request to its line holds no memory
tracker while it waits. A slot also waits for its own lines, those that its filter covers. A set slot replays
while a covered line of its set is locked by a partial write or atomic waiting for its ECC result, or belongs
to a miss entry that has stopped gathering targets and will install. A reserve-row slot replays while a covered
entry of its row is locked. A lock or miss entry of a line that the walk does not cover never holds a slot
back. A slot writes back every dirty covered line, and in the invalidating walk it also invalidates every
covered line.

Each walk finishes when every write-back buffer entry present at the stage 4 pass of its last slot, whatever
its cause, has been taken by the memory port. The buckets count as walked only when the invalidating walk has
finished. From that point the memory port orders any later request to those lines behind the write-backs.
The fence of the cleaning walk is kept so that the invalidating walk starts with an empty backlog of the
first walk's write-backs and its own slots find free entries.

Power-down sequence and Q-channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One power-down or power-up sequence runs at a time. A power-down of slice s starts only when s is in service,
another slice stays in service, and no bucket move whose old slice or target is s is in progress. It then runs
as follows.

1. Every bucket of s enters DRAINING and s leaves service, which locks it against firmware moves.
2. The whole-slice cleaning walk of s runs, with its fence, and then the whole-slice clean and invalidate
   walk, with its fence. The first start reaches the slice six cycles after the table first shows the buckets
   of s DRAINING, so the mask may pass through up to five register stages on its way to the slices. The
   bucket-mask walks of a return or a move keep the same distance.
3. Every miss entry allocated before step 1 retires or reopens for its waiting requests. The in-flight
   counters already cover these entries.
4. Each bucket is held and flipped to the in-service slice with the lowest usage in the last period, ties to
   the lowest slice number.
5. When no bucket maps to s, every bucket that left s is NORMAL in its new slice, and s is idle (no miss
   entry, no write-back buffer entry, no request in flight to it, walker idle), ``qreqn`` of s is driven low.
   The bucket table therefore shows every bucket NORMAL when the power-down finishes.

On ``qacceptn`` low the slice is off. It holds no line, no bucket and no request at that point, so nothing is
lost. On ``qdeny`` the slice stays powered and empty, the Q-channel returns to Q_RUN, and the home buckets of s
are returned to it as after a power-up, without tag initialization. The slice is back in service once the last
of them is NORMAL in s.

Power-up and return order
~~~~~~~~~~~~~~~~~~~~~~~~~

A power-up of slice s leaves Q_STOPPED, releases the slice reset and initializes the tags with the walker. Until
the initialization ends, s is out of service and no bucket maps to it. The home buckets of s (those with
b mod 16 = s) that live elsewhere are then returned one at a time, in increasing bucket number. Each one enters
DRAINING in its host, the host cleans it and then cleans and invalidates it by bucket mask, and it is held and
flipped to s. The next return starts when the previous bucket is NORMAL in s. When every home bucket of s is
NORMAL in s, s is in service.

Firmware moves
~~~~~~~~~~~~~~

A firmware move of bucket b to slice t is accepted only when b is NORMAL, b's slice and t are both in service,
and t is not b's slice. It then runs as a handoff with the two bucket-mask walks of b's slice. Any other move is
rejected. A rejected move changes no bucket, sets ``MOVE_REJECTED`` in ``IRQ_STATUS`` and raises the interrupt
if enabled. In particular a move that names a slice in any step of a power-down or power-up, including tag
initialization, is rejected, and so is a move of a bucket that is already moving.

Slice rules that the handoff relies on
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stage 4 is the ordering point of a line. The following rules keep the order of each line through replays,
drains and errors.

* A request that replays keeps its entry in the replay table until it passes stage 4. A new request replays
  while any request to its line is in the replay table. An entry replays while an older entry of its line waits
  in the table, or when the older entry ahead of it in the pipeline replays. Same-line entries re-enter oldest
  first, in consecutive cycles if they are ready. An entry that replayed only on the operation ahead of it
  re-enters without waiting. An entry inserted later, such as a write sent back by its ECC result, takes its
  place by age.
* A partial write or atomic that hits a clean line locks the line from its stage 4 pass until its data-array
  read reports the ECC result. Later requests to the line replay meanwhile. Only such a request reports an
  ECC result, and the result ends its own lock and no other. A partial write or atomic that hits a dirty line
  takes no lock and reports nothing. If the result is uncorrectable, the
  line is invalidated and the request replays as a miss, ahead of the requests that waited on the lock. It was
  already accepted, so its B response is not repeated.
* A miss that fetches (read, partial write, atomic) waits while its line is in the write-back buffer.
* A fill that does not install completes every target from its fill buffer in arrival order, and after them,
  as further targets, the requests to its line that wait in the replay table when the fill arrives. Reads take
  the buffer's data, writes and atomics are applied to it, and if any write was applied the whole line goes to
  the write-back buffer as a write-through. The entry keeps its line locked until the memory port has taken it. A
  fill that cannot reserve its write-back buffer entry replays.
* An install reads its victim for the write-back in the same bank command as it writes the new line, after
  every older command to that way, and the victim's write-back buffer entry is reserved at stage 4.

Decisions
~~~~~~~~~

These points were left open by the design description and were fixed while the models were written.

* The draining mask bit stays set through HELD until the flip.
* Requests on their way to a hold queue are counted in a hold-bound count per bucket, from lookup until the
  new slice's input accepts them. A bucket returns to NORMAL, and its hold queue is freed, only at zero.
* A walk treats a fellow group as one unit, and moves inside the group replay during the unit. Indirect hits
  of draining buckets are still swapped into normal storage, because the unit rule makes this safe.
* A write-through of a draining write counts as in flight until the memory port takes it.
* A replay-table entry is freed when its request passes stage 4, not when the request leaves the table to
  re-enter the pipeline. Without this, a younger request can pass an older one that is between the table and
  stage 4.
* A write sent back by an uncorrectable ECC result enters the replay table by age and keeps its B response.
* The ECC lock of a partial write covers the cycles between its stage 4 pass and its ECC result.
* A walker slot replays while a covered line of its set is locked or belongs to a miss entry that will install.
  Invalidating a line whose miss entry still replays targets would leave those targets without their line.
  Lines outside the filter are left alone, so traffic to them cannot hold a walk back.
* A locked line is never chosen as a victim. The pseudo-LRU never picks the most recently used way, but a
  partition mask with one allowed way can, and an evicted line under an ECC lock would be written back with
  its uncorrectable word over memory's good copy. A fill whose allowed ways are all locked waits while any of
  those locks waits for its ECC result, which arrives without help. Once every one of them has an
  uncorrectable result and waits for its write to run again as a miss, the fill completes from its fill buffer
  without install, as a fill to a DRAINING bucket does. Waiting longer could deadlock, because that run needs a
  free miss entry and fills waiting on the locked way can hold every miss entry of the slice. The data stays
  correct by the rule for fills that do not install. The fill's requests were counted as MISS when they passed
  the ordering point, the fill counts no EVICT, and the line is not cached afterwards, so its next access
  misses. The pipeline model reaches the case with a one-way partition mask, and the directed tests
  ``ecc_lock_victim_address``, ``ecc_lock_victim_fill_early``, ``ecc_lock_victim_fill_late`` and
  ``ecc_lock_victim_write`` sweep it at the ports.
* The return after a Q-channel deny is the power-up return without tag initialization. The slice stays out
  of service until its home buckets are back, so firmware cannot move other buckets to it meanwhile.
* Home buckets return in increasing bucket number.
* A power-down does not start while a bucket move runs, because a move counts as a sequence. A power command
  is then refused, and the policy decides again at a later period end. Moves started after the power-down
  are rejected because the slice is out of service.
* The target of a held bucket must be in service at the flip. With one sequence at a time this holds when the
  target is chosen at the hold.
* Step 3 of the power-down adds nothing to the counters' guarantee. It is kept as stated, and the flip rule
  alone keeps the invariants.
* An atomic miss is applied in its own fill buffer once the line has arrived and before the fill enters the
  tag pipeline. An installing fill therefore writes the changed line, reads that joined the entry behind the
  atomic take it, and a fill that does not install writes it through. An atomic never joins a miss entry and
  replays until the entry of its line is freed, and no write joins an entry that holds an atomic.
* A draining write or atomic that hits, in a normal way or a reserve entry, leaves the line valid and clean,
  so that reads of the bucket keep hitting until the invalidating walk. A partial write to a dirty line and
  an atomic take a data-array command that changes the line and then reads the result out to the
  write-back buffer, in the same bank access. A reserve entry that a draining write or atomic hits is only
  marked clean, and an indirect hit is swapped into normal storage as for a read.
* After the flip, a request that waits at its lookup is neither counted in flight nor bound for the hold
  queue. Once the bucket is NORMAL it is routed like a new request.
* The requests that a fill which does not install completes from the replay table are those waiting there
  when the fill passes stage 4. They come back oldest first and join the reopened entry in rounds of up to
  four targets, each round answered from the buffer that the earlier rounds left. A request that cannot join,
  such as a write behind a read, closes the round and leads the next one. A request that arrives after the
  fill has passed stage 4, and replays at stage 4 on the entry while the entry takes no target, is added to
  the waiting requests if it may not allocate (its bucket is DRAINING or HELD, or its partition mask is
  empty), so the entry reopens for it as well and serves it from the buffer without another fetch. A
  request of the line that may allocate, and so is not among the waiting requests, also closes the round
  when the entry refuses it. It leads the next round if it can join it, and otherwise takes a miss entry of
  its own once the entry frees. The entry frees when a round ends with no request of its line waiting for it. An entry that reopens counts as retired for step 3 of
  the power-down, because its later rounds may take requests indefinitely while its line stays hot.
* The write-through entry of such a fill is reserved by its last round, which replays whole, keeping its
  targets, while no entry is free for it.
* A request waits for a write-back buffer entry when it replays at stage 4 while the free entries are no more
  than those it must leave to others. While a walker slot waits, freed entries go to the slot and to the
  waiting requests in turn, and an entry freed on the requests' turn is kept for the oldest waiting request,
  where the last round of a miss entry counts as older than any request. Once the slot holds every entry it
  lacks, one more free entry is kept for that request in the same way. No other request, new or from the
  replay table, takes a kept entry. A waiter served another way, by joining a miss entry or by merging into
  the write-through of its line, passes its kept entry on to the next oldest, and so does a waiter that
  replays for another reason while an entry is kept for it, which then no longer counts as waiting. With no
  walker slot waiting, free entries go to the requests in the order in which they reach stage 4.

Model checking
~~~~~~~~~~~~~~

``make model`` runs three Murphi models with rumur. A message that a state does not expect is an error in each,
and each fix has a constant that can be turned off to reproduce its counterexample.

.. list-table::
   :header-rows: 1

   * - model
     - size
     - checks
     - states
     - run time (two threads)
   * - ``model/handoff.m``
     - 2 slices, 2 buckets, 3 lines in one set of one normal way and one reserve entry, 2 ports, 1 write-back
       buffer entry, 1 hold queue
     - single placement, a line only in its bucket's slice, read returns the latest accepted write, exact
       in-flight counters, flip with nothing in flight, no request through a hold queue after the flip beyond
       those bound for it at the flip, power-off with no line or bucket, no hang, with the cleaning and the
       invalidating walk of each handoff and draining writes that keep their line, in a normal way or a
       reserve entry
     - 5,944,904
     - 222 s on a machine shared with other runs
   * - ``model/slice_pipe.m``
     - 1 set of 2 ways, 3 lines of 2 words, 2 miss entries of 2 targets, 2 write-back buffer entries, a
       two-cycle data array, 2 requests from 96 start states with both ways allowed and 12 with way 0 only
     - read returns the latest accepted write, final image holds every accepted write, no install behind the
       walker, every request completes (liveness)
     - 1,862,833
     - 92 s (one thread)
   * - ``model/drain_line.m``
     - 1 line of 2 words in a bucket that drains throughout, 4 requests, 1 miss entry of 2 targets per round, 2
       write-back buffer entries, a walk of 2 slots that need 2 entries each, from 3 start states with 0 to 2
       entries held by write-backs of other sets
     - read returns the latest accepted write, final image holds every accepted write, a fill answers every
       request that waits for its line in the replay table, a request that reaches the entry while it answers
       is served without another fetch, the walker never takes two freed entries in a row while a request or
       miss entry waits for one, every request completes and the walk ends (liveness)
     - 71,499
     - 4 s

The handoff model leaves out atomics, partial writes and ECC, miss merging (a same-line request replays
instead), a second write-back buffer entry (with two entries and the two walks the run took over six
minutes), the counter update pipeline (counters change at once), crossbar queue depth and a full hold queue,
more than one fellow group per slice, reserve disable, the usage policy (a bucket moves to the other slice),
delay of the mask broadcast, and the Q_DENIED to Q_CONTINUE handshake. The third line is only read, to keep the
state count down, and lets a fill push a line out of the reserve row. The pipeline model leaves out reserve
storage, atomics, poison in dirty lines, downstream errors, partition masks other than one that allows way 0
only, more than one set and bank, stages 1 to 3 (arbitration enters stage 4 directly and stage 4 sees every
older tag write), the steal rate, the memory port tracker (a memory access is atomic in same-line order) and
the merge of later writes into a waiting write-through. With the one-way mask the drain is left out, and a miss
entry that serves a line outside the model is a line of the same set, which needs way 0 and reads its victim at
once. An uncorrectable ECC result empties its way at once, and the way stays locked until the write has run
again.

The drain model follows one hot line of a draining bucket through the replay table, its miss entry and the
write-back buffer while the power-down walk collects entries. It leaves out the tag array and installs (the
bucket drains from the start), every other line of the slice (a walker slot stands for a set whose dirty lines
are not tracked), atomics, ECC, the data array's latency, more than one miss entry, stages 1 to 3 and the steal
rate (a walker slot reaches stage 4 whenever the miss file presents nothing), and the memory port tracker (a
memory access is atomic). Because its line is never cached, a draining write that keeps its line valid is not in this
model, and the handoff model checks it. A round that waits for its write-back entry is not presented to stage 4 until an
entry is kept for it. With ``FIX_DP4`` off, a request that reaches stage 4 while the entry answers fetches the line
again once the entry frees. That window is a few cycles wide at the slice, so the trace has no directed test at
the ports, and ``dp4_hot_line_one_fetch`` checks only that a hot line under steady reads is fetched once.

Counterexamples
~~~~~~~~~~~~~~~

Each case below is the trace the model found with one fix off, the first seven and the last in
``model/handoff.m``, the two before the last in ``model/drain_line.m`` and the rest in ``model/slice_pipe.m``. Each one becomes a directed
top-level test under the name given.

.. list-table::
   :header-rows: 1

   * - test
     - fix off
     - stimulus
     - expected
     - observed without the fix
   * - ``dr5_walk_fence``
     - write-back fence (``FIX_DR5``)
     - Write line X of bucket b dirty in slice 0. Move b to slice 1. The walk writes X back, and the memory
       write stays stalled. Read X at slice 1 after the flip.
     - the flip waits for the fence, and the read returns the write
     - the walk ends with X still in the write-back buffer, and the read's fetch reaches memory first and
       returns old data
   * - ``dr6_hold_departure_count``
     - hold-queue departures counted (``FIX_DR6``)
     - Move b. While b is HELD, read a line of b so that the read waits in the hold queue. Flip.
     - the departure increments the counter, and the read's retirement brings it back to zero
     - the counter no longer equals the requests in flight and underflows at the read's retirement
   * - ``dr8_move_races_power_down``
     - moves only between slices in service (``FIX_DR8``)
     - Start a power-down of slice 0, whose bucket b goes to slice 1. Once b is NORMAL in slice 1, move b
       back to slice 0 by firmware.
     - the move is rejected with ``MOVE_REJECTED``, and slice 0 powers down owning no bucket
     - the move completes, and slice 0 enters Q_STOPPED while b maps to it
   * - ``sr2_mask_until_flip``
     - mask bit kept through HELD (``FIX_MASK_HELD``)
     - Send a write to line X of bucket b while b is DRAINING, and delay it in the crossbar until b is HELD.
     - the write reaches slice 0 with the bit set and is written through, and slice 0 holds no line of b at
       the flip
     - the bit dropped at the hold, the write allocates X in slice 0, and X stays there after the flip
   * - ``sr3_hold_bound_in_crossbar``
     - hold-bound count
     - Look up a read of bucket b while b is HELD and delay it in the crossbar. Let b flip with an empty
       queue.
     - b stays HELD until the read has been accepted by the new slice
     - b returns to NORMAL and frees its hold queue, and the read arrives at a queue no longer held for b
   * - ``sr1_walk_unit_reserve_move``
     - walk unit (``FIX_WALK_UNIT``)
     - Write line X of bucket b dirty in slice 0, then read line Y of b in the same set so that X moves to
       reserve storage. Move b to slice 1. Between the walk's normal-set slot and its reserve-row slot, read
       X (indirect hit). The model also finds the case in the return of a bucket after a Q-channel deny,
       with X pushed to reserve storage by another bucket's install.
     - the swap replays until the unit is walked, and X is written back and invalidated
     - X is swapped into the walked normal set, escapes the walk, and stays in slice 0 after the flip
   * - ``hold_busy_bucket_return``
     - lookup wait after the flip (``FIX_DR14``)
     - Move b to slice 1 and let it flip with its hold queue empty. Read a line of b before b is NORMAL.
     - the read waits at its lookup until b is NORMAL, then goes to slice 1
     - the read joins the hold queue after the flip, so a steady stream of such reads keeps b HELD
   * - ``dr1_replay_order``
     - replay table searched by younger requests (``FIX_DR1``)
     - Partial write W1 to clean line X whose other word is uncorrectable. W1 is sent back to the replay
       table by its ECC result. A read R2 of X arrives next.
     - R2 replays behind W1 and returns W1's data
     - R2 misses and allocates the miss entry, W1 joins behind it, and R2 returns memory's data without W1
   * - ``dr1_replay_reentry_ecc``
     - replay entry kept until stage 4 (``FIX_REPLAY_KEEP``)
     - As above, but R2 arrives while W1 is locked, so R2 replays first. W1's ECC result inserts W1 into the
       table in the cycle R2 leaves it.
     - R2 finds the older W1 in the table and replays again
     - R2 passes stage 4 ahead of W1 and returns memory's data without W1
   * - ``dr2_fetch_behind_writeback``
     - fetch waits for the write-back (``FIX_DR2``)
     - Dirty line X waits in the write-back buffer with the memory write channel stalled. Read X.
     - the read's fetch waits for the write-back and returns the dirty data
     - the fetch reaches memory first and returns old data
   * - ``dr3_nonfill_targets``
     - non-installing fill completes all targets (``FIX_DR3``)
     - A partial write and a full write to uncached X join one miss entry. The bucket starts draining before
       the fill.
     - both writes are applied in the fill buffer, the line is written through and the entry frees
     - the first target is answered, the second replays, finds the line locked by its own entry and replays
       forever
   * - ``dr4_walker_wbb_reserve``
     - walker slot reserves its write-back entries (``FIX_DR4``)
     - A set with two dirty ways, a write-back buffer with one free entry, a drain starts. Read one of the two
       lines after the walker slot.
     - the slot replays until two entries are free, and the read returns the dirty data
     - one dirty line is held outside every hazard check, and the read fetches old data from memory
   * - ``sr4_ecc_lock_younger_write``
     - ECC lock of a partial write (``FIX_ECC_LOCK``)
     - Clean line X with an uncorrectable word 1. Partial write W1 to word 0, then W2 to word 0 in the next
       cycle.
     - W2 replays until W1's ECC result, W1 replays as a miss, and X ends with W2's data
     - W2 is merged into the line that W1's ECC result then invalidates, W1 is redone on memory's copy, and
       W2 is lost
   * - ``ecc_lock_victim_fill_late``
     - a fill gives up on a victim locked for a re-run (``FIX_LOCK_GIVE_UP``)
     - A partition allows way 0 only, where clean X has an uncorrectable word. The other miss entry serves a
       line of the same set. Partial write W to X, then a read miss of Y in the set. W's ECC result arrives
       before Y's fill.
     - Y's fill completes without install and frees its entry, W runs again as a miss, and every request
       completes
     - both fills wait for way 0, W's run as a miss finds no free miss entry, and the slice hangs
   * - ``drain_fill_mask_race``
     - fill checks the mask at install (``FIX_FILL_MASK``)
     - Two reads of uncached X join one miss entry. A drain starts and the walker passes the set before the
       fill.
     - the fill answers both reads and does not install
     - the fill installs X behind the walker, and the slice holds a line of a walked bucket
   * - ``drain_hot_line_reads``
     - rounds of a fill that does not install (``FIX_DR28``)
     - Line X of a draining bucket. Three reads of X, the first two joining one miss entry of two targets and
       the third replaying for want of a target.
     - the fill answers the first two reads, the entry reopens, and the third read joins the next round and
       is answered from the same buffer
     - the fill answers two reads and frees the entry, and the third read needs a second memory round trip
   * - ``dr13_wbb_turns``
     - freed write-back entries shared in turn (``FIX_DR13``)
     - The write-back buffer holds two write-backs of other sets and a walker slot needs two entries. A full
       write to X, which is not cached, waits for an entry. The memory port takes both write-backs.
     - the first freed entry goes to the slot and the second to the write
     - both freed entries go to the slot, and the write keeps waiting while the walk goes on
   * - ``drain_invalidating_walk``
     - invalidating walk before the hold (``FIX_INV_PASS``)
     - Read line X of bucket b, so that slice 1 holds it clean. Move b to slice 0.
     - the cleaning walk leaves X valid and clean, the invalidating walk removes it, and only then is b held
       and flipped
     - b is held and flipped after the cleaning walk alone, and slice 1 still holds X while b maps to slice 0

.. end of specification

Interface specification
=======================

This document specifies everything that you can observe at the ports and
registers of ``anf_top``: the command and response structs, the AXI4, APB4 and
PHY interfaces, the data formats on the media and in DRAM, the outcome of
every pair of requests that can meet on one logical page, superblock, die or
resource, reset and initialization, the register map, and how the performance
targets are measured. The reference model and the tests are written from this
document alone. Where the RTL and this document disagree, this document
decides which one is fixed.

Configuration
-------------

The block is parameterized by one struct, ``anf_cfg_t``, with two standard
values. Every message and field keeps its full-size width in both, so only the
number of channels, dies, blocks and table entries changes.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Field
     - ``ANF_CFG_FULL``
     - ``ANF_CFG_CI``
     - Meaning
   * - ``channels``, ``ces``
     - 8, 8
     - 2, 4
     - Channels, chip enables (dies) per channel
   * - ``planes``, ``blocks``, ``wordlines``
     - 2, 4,096, 512
     - 2, 16, 8
     - Per die
   * - ``cmd_slots``, ``cam_entries``
     - 1,024, 1,024
     - 1,024, 1,024
     - Commands in flight
   * - ``map_sets``, ``map_ways``, ``mshrs``
     - 8,192, 4, 32
     - 64, 4, 32
     - Map cache
   * - ``stage_slots``
     - 64
     - 64
     - 4 KiB staging slots
   * - ``accs_per_stream``, ``recov_contexts``, ``raw_pool_cw``
     - 2, 8, 24
     - 2, 4, 8
     - Stripe accumulators, recovery contexts, raw codewords
   * - ``prog_jobs``, ``die_ops``
     - 256, 1,024
     - 64, 256
     - Program jobs and die operations in flight

``anf_top_ci`` is ``anf_top`` with ``ANF_CFG_CI`` and the default request and
response types. In this document a superblock count, block number or die
number always refers to the configuration in use.

Two instances
~~~~~~~~~~~~~

A controller with sixteen channels uses two instances, each with its own
registers, map, data buffer and channels. The front end sends logical page
``n`` of the drive to the instance ``n mod 2`` as that instance's LPN
``n div 2``, and returns that instance's response unchanged. The two
instances share nothing, so every rule of this document applies to each of
them alone and commands to one logical page keep their order. A FLUSH of the
drive is sent to both instances and completes when both have responded. Set
``LPN_CAPACITY`` of each instance to half the drive's capacity, rounded up
for the instance of the even pages.

Ports
-----

The block has one clock and one reset.

.. list-table::
   :header-rows: 1
   :widths: 26 8 16 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 600 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Release is synchronized inside over two
       cycles.
   * - ``cmd_req_valid``, ``cmd_req_ready``
     - in, out
     - 1, 1
     - Command request handshake
   * - ``cmd_req``
     - in
     - ``req_t``
     - Command request struct (default ``anf_req_t``, 115 bits)
   * - ``cmd_rsp_valid``, ``cmd_rsp_ready``
     - out, in
     - 1, 1
     - Command response handshake
   * - ``cmd_rsp``
     - out
     - ``rsp_t``
     - Command response struct (default ``anf_rsp_t``, 19 bits)
   * - ``m_axi_map_*``
     - 
     - 128-bit data
     - AXI4 manager to the map in DRAM, 64-bit address, 4-bit ID
   * - ``m_axi_dat_*``
     - 
     - 256-bit data
     - AXI4 manager to the front-end data buffer, 64-bit address, 4-bit ID
   * - ``s_apb_*``
     - 
     - 32-bit data
     - APB4 subordinate, 16-bit address
   * - ``irq``
     - out
     - 1
     - Interrupt, active-high level
   * - ``phy_tx_valid``, ``phy_tx``
     - out
     - ``[channels]``
     - PHY transmit word per channel (``anf_phy_tx_t``)
   * - ``phy_rx_valid``, ``phy_rx_data``
     - in
     - ``[channels]``, 32 each
     - PHY receive word per channel
   * - ``phy_rb_n``
     - in
     - ``[channels][8]``
     - Ready/busy per die, low while busy, asynchronous

The AXI ports use the standard AXI4 signal names after the prefix (``awid``,
``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``,
``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``,
``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``,
``arlen``, ``arsize``, ``arburst``, ``arcache``, ``arprot``, ``arvalid``,
``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``,
``rready``). AWLOCK, AWQOS, AWREGION and the user signals are not present and
are taken as zero. The APB port has ``psel``, ``penable``, ``pwrite``,
``paddr``, ``pwdata``, ``pstrb``, ``pprot``, ``prdata``, ``pready`` and
``pslverr``.

Port timing
~~~~~~~~~~~

Every port except ``rst_n`` and ``phy_rb_n`` is synchronous to ``clk``. The
block is constrained for neighbours that register their side of each port on
the same clock tree, and you must keep to the budgets below when you place it.
Times are given from the clock edge at the neighbour's flop, which is taken as
55 ps after the ``clk`` port (no later than the earliest flop of the block's
own tree).

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Direction
     - Latest
     - Earliest
   * - Input
     - Valid 333 ps (a fifth of the period) after the edge
     - Changes no sooner than 30 ps after the edge
   * - Output
     - The neighbour needs no more than 333 ps before its next edge for wire
       and setup
     - The neighbour's hold time is no more than 20 ps

Skew between the neighbours' clock and the block's own tree is not part of
these figures and must come out of the budgets. The budgets assume no load on
outputs, an ideal transition on inputs and no clock uncertainty, so wire load,
slew and jitter at the boundary must come out of them.

Handshakes
~~~~~~~~~~

The command ports follow the AXI rules for a valid/ready pair. A transfer
happens in a cycle where both valid and ready are high. Once valid is high,
the sender must keep it high and the payload stable until the transfer. The
block never waits for ``cmd_req_valid`` before it raises ``cmd_req_ready``,
and it may lower ``cmd_req_ready`` in any cycle without a transfer. While
``rst_n`` is low, and for two cycles after it rises, every valid and ready
output of the block is low, ``s_apb_pready`` included. ``cmd_req_ready``
stays low longer, as given under acceptance.

Commands
--------

Request
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 3
     - Opcode: 0 READ, 1 WRITE, 2 TRIM, 3 FLUSH. Values 4 to 7 are invalid.
   * - ``tag``
     - 16
     - Front-end tag, returned unchanged in the response. The block does not
       interpret it, and tags of commands in flight need not be unique.
   * - ``lpn``
     - 32
     - Logical page number of a 4 KiB page. Ignored by FLUSH.
   * - ``addr``
     - 64
     - Data-buffer address of a 4 KiB buffer, the destination of a READ and
       the source of a WRITE. Bits 11:0 must be zero and are ignored. Ignored
       by TRIM and FLUSH.

The packed order is ``{addr, lpn, tag, op}`` with ``op`` in the low bits. A
front end that needs its own request type passes it as the ``req_t``
parameter, and the type must contain these four fields with the same names.

Response
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - The request's ``tag``
   * - ``status``
     - 3
     - Completion status, one of the codes below

The packed order is ``{status, tag}``. Every accepted command gets exactly one
response, except the commands in flight at a reset or at a map bus error
(below). Responses leave in any order, including responses of commands to one
LPN.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - Status
     - Code
     - Returned when
   * - OK
     - 0
     - READ: the 4 KiB were written to ``addr`` and all four write responses
       were OKAY. WRITE: the data is programmed and mapped. TRIM: the LPN is
       unmapped. FLUSH: every write and trim accepted before it has
       responded.
   * - INVALID
     - 1
     - The opcode is 4 to 7, or the opcode is READ, WRITE or TRIM and ``lpn``
       is not below ``LPN_CAPACITY``. The command has no other effect and
       makes no AXI or PHY access.
   * - UNCORRECTABLE
     - 2
     - READ only: a codeword of the page failed every enabled recovery step.
       The failed codeword's 1 KiB is not written to the data buffer. Other
       codewords of the page may or may not have been written.
   * - DATA_INTEGRITY
     - 3
     - READ only: a codeword failed its CRC check at the exit of the staging
       buffer. Its 1 KiB is not written. Other codewords may have been.
   * - BUS_ERROR
     - 4
     - READ: a write burst to the data buffer returned SLVERR or DECERR.
       WRITE: a read burst of the write's data returned SLVERR or DECERR. The
       write then has no effect on the map, and its slot on the media holds
       padding.

When several codewords of one READ fail in different ways, the status is the
first that applies in the order UNCORRECTABLE, DATA_INTEGRITY, BUS_ERROR. A
program failure is never reported to the front end, because the data is
written again elsewhere and the write returns OK.

Acceptance
~~~~~~~~~~

``cmd_req_ready`` is low while any of the following holds:

* the block is in reset or ``STATUS.READY`` is 0,
* ``CTRL.INTAKE_ENABLE`` is 0,
* ``STATUS.FATAL`` is 1 (a map bus error, until the next reset),
* all 1,024 command slots are in use. A slot is held from acceptance until
  its response has been transferred.

A write can wait inside the block for a free superblock, so a front end that
sends only writes while GC cannot progress will fill the command slots. Reads
and trims continue to be accepted while slots remain.

Ordering and concurrency
------------------------

One LPN
~~~~~~~

Writes and trims of one LPN take effect in the order in which they were
accepted, never in the order in which their programs finish. A write that
returns BUS_ERROR has no effect. A trim sets the LPN to unmapped, and a read
of an unmapped LPN returns 4 KiB of zeros with status OK. In the rules below,
an *effective* update is a write or trim of the LPN that returns OK, and the
*content after* an update is the data of the youngest effective update up to
and including it in acceptance order.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Requests
     - Outcome
   * - Read after write or trim
     - Let U be the youngest effective update accepted before the read (none
       means unmapped). The read returns the content after U, or the content
       after an effective update that was accepted after the read and before
       the read's response. It never returns older data than the content after
       U, and never data of an update that is not effective.
   * - Read after read
     - A read accepted after another read's response returns the same content
       as that read or newer content.
   * - Write after write
     - The younger write decides the content, whichever program finishes
       first. Both respond, in either order.
   * - Trim after write, write after trim
     - The same as write after write, with a trim as an update to zeros.
   * - Write with BUS_ERROR between two updates
     - The content stays that of the older update. The younger update still
       waits for the failed write to respond before it takes effect.
   * - FLUSH
     - Responds OK after every write and trim accepted before it has
       responded, whatever their status. It does not wait for reads, and
       commands accepted after it may respond before it. A FLUSH pads every
       partly filled die wordline of the host stream. Slots that a later
       program failure writes again are padded at ``FILL_TIMEOUT`` or by a
       later FLUSH, and the FLUSH waits for them.
   * - GC move against a host write or trim
     - The host update always decides the content. A move whose source is no
       longer mapped to the LPN when it commits is dropped. This is visible
       only in the valid counts.
   * - Read of a GC victim
     - A read that has looked up a PPA in a victim returns that data. The
       victim's erase waits for every such read (the erase guard below).

Superblock
~~~~~~~~~~

A superblock is held by at most one stream at a time, and host and GC writes
never share a superblock. A superblock is erased only when it is closed, has
no slot allocated but not yet committed or failed, has a valid count of zero,
and no read that looked up one of its PPAs is still in flight. The commits of
a superblock may run in any order relative to commits of other superblocks.

Die
~~~

Operations on one die run one at a time, except that a program or erase may
be suspended for reads. Programs of one die run in wordline order within a
block. The order of operations on a die is given under die scheduling below.
Operations on different dies of a channel overlap, and only their bus
transfers are serialized.

Resources
~~~~~~~~~

The 64 staging slots are shared by four classes (host read, host write, GC,
recovery). Each class can always obtain its ``STAGE_MIN`` share, and the
slots above the sum of the minimums go to whichever class asks first. Grants
within one class are given in request order. Firmware must set every minimum
to at least 1 and keep their sum at most 64, because a class with a minimum
of zero can starve.

Each class is answered on its own. A request that waits for a slot of its
class never holds up a request of another class that can be granted, so
grants of different classes can come back in another order than their
requests. Every request carries a tag (the requesting die), and its grant
returns that tag and the class of the slot. anf_stage keeps the waiting
requests of each class in arrival order, with room for the requests that the
die scheduler can have waiting at once:

.. list-table::
   :header-rows: 1

   * - Class
     - Waiting requests held
   * - Host read
     - One per die (64 at full size, 8 at CI size)
   * - GC
     - 32, the GC reads in flight
   * - Host write, recovery
     - 4 each

The scheduler never asks for host write or recovery slots. Host writes take
their slots on the fetch path, and recovery reads bring the slot of their
failed codeword. The recovery class counts the host-read slots whose
codewords are in recovery, so that a long recovery ladder does not hold the
slots of the host reads behind it:

* When a codeword of a host-read slot fails level 1 and goes to recovery,
  the slot moves to the recovery class if that class can take one more slot,
  that is while it holds fewer than ``STAGE_MIN.RECOV`` slots or while a
  shared slot above the sum of the minimums is free. From then on the slot
  counts against the recovery class, and the host-read class can grant the
  slot it gave up to the next waiting host read at once.
* A slot that cannot move at once stays in the host-read class and moves as
  soon as the recovery class can take it. Waiting slots move oldest first,
  in the order in which their first failed codeword reached recovery.
* A slot moves once, however many of its codewords fail. A host read that
  fails by a die timeout goes to recovery in the same way (Timeouts
  section), and its slot moves too.
* The slot is released exactly as before, after its data has gone out on
  AXI or its read returned UNCORRECTABLE. A slot that is released while it
  waits to move no longer waits. When it is granted again and a codeword of
  the new read fails, it waits behind the slots that were already waiting.
* GC slots do not move. GC has its own class, and its recovery stays in it.

The per-channel share of the host-read slots (Die scheduling section) is
counted as before and does not change when a slot moves.

Data-buffer port
----------------

The data port moves user data between the front-end buffer and the block.
Every transfer is an INCR burst of 32 beats of 32 bytes (``axlen`` 31,
``axsize`` 5), which is one codeword's 1 KiB, at ``addr + 1024 * i`` for
codeword index ``i`` of the 4 KiB page. ``axcache`` is 0011 and ``axprot`` is
000. Write strobes are all ones.

* A WRITE reads its four bursts once the program of its slot has started.
  The four bursts may be issued in any order. A write whose program fails is
  read once more to remove it from the stripe parity and once more for its
  new program, so the front end must keep the buffer until the response.
* A READ writes each codeword's burst only after the codeword has passed its
  exit CRC check. The AW transfer of a codeword follows its check, and its W
  data follows in the same order as the AW transfers.
* A READ of an unmapped LPN writes four bursts of zeros.

The block issues reads and writes with any ID from 0 to 15 and accepts
responses of different IDs in any order, as AXI4 allows. The subordinate must
be reset together with the block.

Map port
--------

The map holds one 32-bit little-endian PPA per LPN in DRAM. The entry of LPN
``n`` is at ``MAP_BASE + 4 * n``, and a map line is the 16 bytes of four
consecutive LPNs at ``MAP_BASE + 16 * (n >> 2)``. The value 0xFFFF_FFFF means
unmapped. Firmware must fill the map area (``4 * LPN_CAPACITY`` bytes, rounded
up to a line) with 0xFF before a new drive is enabled.

Each map access is one beat of one line: ``axlen`` 0, ``axsize`` 4,
``axburst`` INCR, ``axcache`` 0011, ``axprot`` 000, write strobes all ones.
The block reads a line on a cache miss and writes a dirty line back when it
is evicted or during a clean walk. It never reads a line while a write-back of
that line is outstanding, so a read returns the latest written line.

Setting ``COMMAND.MAP_CLEAN`` starts a clean walk, which writes back every
line that is dirty at the start of the walk. ``STATUS.CLEAN_BUSY`` is 1 until
the last of those writes has its B response. Lines that become dirty during
the walk may or may not be written. To persist the map you stop intake, wait
for every command to respond, run a clean walk and wait for it to finish.

A SLVERR or DECERR on any map read or write is fatal. The block sets
``STATUS.FATAL``, raises the map-fatal event and lowers ``cmd_req_ready``
until the next reset. Commands in flight then get no response.

Map ordering rules
------------------

The map protocol and the map pipeline were model-checked in Murphi before the
map RTL was written (``make model``, models in ``dv/murphi/``). The checks
cover single ownership of every PPA, valid counts equal to the map population,
that a mapped page is never erased and holds its own LPN, that a read returns
the map value current at its lookup and nothing older than the last
acknowledged update at its arrival, per-LPN order of updates, and freedom from
deadlock. The rules below came out of the models, and each counterexample
found is a test in the verification plan.

* Requests to one line are applied in arrival order. A request that meets a
  pending MSHR joins its list, and an MSHR is freed only when its list is
  empty and none of its replays is still in the pipeline, so a newer request
  cannot overtake the last replay.
* Waiting requests share one pool. A new request is admitted only when the
  pool has an entry for it and for every new request already in the
  pipeline.
* The compare stage takes the youngest of the writes of the three requests
  ahead of it before the RAM data, so back-to-back requests to one set see
  each other's updates.
* A miss to a line held in the write-back buffer takes the youngest buffered
  copy and issues no DRAM read, and the buffered write still goes out. A line
  is never read from DRAM while a write-back of it is outstanding.
  Write-backs share one AXI ID, so DRAM sees them in order.
* A line whose MSHR is replaying is locked in its way and is not evicted. A
  fill that finds no unlocked way is tried again later.
* A clean-walk step copies a dirty line to the write-back buffer and clears
  its dirty bit. A second write-back of the same line waits for a free buffer
  entry.
* The map answers an epoch advance only after every older lookup result has
  left it, and a victim waits for its reference epoch (erase guard, under
  garbage collection).
* Host writes leave the reserved superblocks to GC, so a victim that needs a
  move always finds an erased destination.

The models run at the smallest size at which requests collide (two LPNs in
one set of one way, two or three MSHRs, one write-back entry, two reads, two
epochs, one GC victim). They leave out victim choice among several ways,
several sets, AXI errors and reset, the address adder, response backpressure
in the pipeline model, and several GC victims at once.

PHY interface
-------------

Each channel has its own PHY port. The PHY turns one transmit word per cycle
into bus cycles at 2,400 MT/s and returns data-out words. It adds no ONFI
timing of its own. The block counts every ONFI gap in core cycles from the
timing registers, and the testbench PHY module checks them.

Signals
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Signal
     - Bits
     - Meaning
   * - ``phy_tx_valid``
     - 1
     - A word is sent in this cycle. There is no ready, so the PHY takes one
       word in every cycle.
   * - ``phy_tx.kind``
     - 2
     - 0 CMD, 1 ADDR, 2 DIN, 3 DOUT
   * - ``phy_tx.ce``
     - 3
     - Chip enable of the die that the word is for
   * - ``phy_tx.data``
     - 32
     - CMD and ADDR: the byte in bits 7:0, bits 31:8 zero. DIN: four data
       bytes, the first on the bus in bits 7:0. DOUT: zero.
   * - ``phy_rx_valid``, ``phy_rx_data``
     - 1, 32
     - One data-out word, the first byte from the bus in bits 7:0
   * - ``phy_rb_n[ce]``
     - 8
     - Ready/busy of each die, low while busy. Unused chip enables must be
       tied high.

The packed order of ``phy_tx`` is ``{kind, ce, data}``. A DOUT word asks the
addressed die for the next four bytes from its current column. The PHY
returns the words on ``phy_rx`` in request order, each at most 8 cycles after
its request (``PHY_RX_LATENCY_MAX``), and the block takes every word without
backpressure. The block issues a DOUT only when it has room for the word.
``phy_rb_n`` is asynchronous and passes a two-flop synchronizer, so the block
sees a change two to three cycles after it happens.

The die keeps a column pointer for data in and one for data out. An address
sequence sets the pointer, and every DIN or DOUT word advances it by four
bytes. Words for other dies may be sent between the codewords of a program or
a data out, and the die continues from its pointer. A status or get-features
DOUT returns the byte in bits 7:0, and the block ignores bits 31:8, so a
testbench should drive them with other values.

Addresses
~~~~~~~~~

A full address is five ADDR words: column bits 7:0, column bits 15:8, then
row bits 7:0, 15:8 and 23:16. Erase and the multi-plane status read send the
three row words only.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Bits
     - Value
   * - Column
     - 15:0
     - Byte offset in the 18,592-byte page. Page read and program use 0, and
       data out of slot ``s`` uses ``4608 * s``.
   * - Row page
     - 10:0
     - PPA page field, ``3 * wordline + level`` (level 0 lower, 1 middle,
       2 upper). Erase uses 0.
   * - Row plane
     - 11
     - Plane
   * - Row block
     - 23:12
     - Block (the superblock number)

Command sequences
~~~~~~~~~~~~~~~~~

Every word of one sequence carries the chip enable of its die. Opcodes named
``table[i]`` come from entry ``i`` of the channel table (register section).
The page prefix ``[P]`` is ``table[level]`` for the page's level (entries 0,
1 and 2), and it is not sent when that entry is 00h. ``DBSY`` is a gap of
``T_WB + 8 * T_FEAT`` cycles in which the block waits for the die's short
plane busy without watching ready/busy, so the die must be ready again within
it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Words in order
   * - Reset
     - CMD FFh. The die is busy until it has reset.
   * - Status
     - CMD 70h, one DOUT. Or, for one plane, CMD 78h, 3 ADDR (row), one
       DOUT. Status bit 0 is FAIL and bit 6 is RDY.
   * - Page read
     - [P], CMD 00h, 5 ADDR, CMD 30h. The die is busy for the array read.
   * - Multi-plane read
     - [P], CMD 00h, 5 ADDR (plane 0), CMD 32h, gap ``DBSY``, [P], CMD 00h,
       5 ADDR (plane 1), CMD 30h. Both planes read the same block and page.
   * - Cache read
     - CMD 31h after a completed page read: the die moves the page register
       to its cache register and starts the array read of the next page
       (page + 1) on the same planes. CMD 3Fh moves the last page to the
       cache register without a new read. A data out after either addresses
       the page now in the cache register.
   * - Data out
     - CMD 06h, 5 ADDR (column of the slot, row of the page read), CMD E0h,
       then 1,152 DOUT (four codewords of 288 words)
   * - Program
     - For each of the six pages of the wordline, in the order lower plane 0,
       lower plane 1, middle plane 0, middle plane 1, upper plane 0, upper
       plane 1: [P], CMD 80h, 5 ADDR (column 0), 4,608 DIN (16 codewords),
       then the confirm. The confirm is CMD 11h after a plane-0 page, CMD
       ``table[7]`` after plane 1 of the lower and middle pages, and CMD 10h
       after plane 1 of the upper page. The die is busy briefly after 11h and
       ``table[7]``, and for the program time after 10h.
   * - Erase
     - CMD 60h, 3 ADDR (plane 0), CMD D1h, gap ``DBSY``, CMD 60h, 3 ADDR
       (plane 1), CMD D0h. The die is busy for the erase time after D0h.
   * - Suspend
     - CMD ``table[3]`` for a program, ``table[5]`` for an erase. The die
       becomes ready when the operation is suspended.
   * - Resume
     - CMD ``table[4]`` for a program, ``table[6]`` for an erase. The die is
       busy again.
   * - Set features
     - CMD EFh, 1 ADDR (feature address), one DIN
   * - Get features
     - CMD EEh, 1 ADDR (feature address), one DOUT

Words of different dies are never mixed inside a sequence, except between the
codewords of a program or of a data out. The block reads the status once
after every program and erase completes, and takes the completion of every
other operation from ``phy_rb_n``. The block never reads a page that has not
been programmed since its last erase.

A suspend can reach a die whose operation has just completed, because the
block sees ready/busy a few cycles late. A die that gets a suspend or resume
opcode with nothing to suspend or resume must ignore it and stay ready. The
block then takes the completion from the status read that follows.

Timing
~~~~~~

A gap of N cycles between two words means that the second is sent at least N
cycles after the first. The block may leave more idle cycles, never fewer.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Register
     - Gap
   * - ``T_WB``
     - After a word that makes a die busy (30h, 31h, 3Fh, 10h, 11h,
       ``table[7]``, D0h, FFh, suspend, resume), no word is sent on the
       channel for ``T_WB`` cycles, and the block ignores that die's
       ready/busy until then. The die must lower ready/busy within that time.
   * - ``T_WHR``
     - From CMD 70h, or the last ADDR after CMD 78h, to the status DOUT
   * - ``T_ADL``
     - From the last ADDR of a program or set-features sequence to its first
       DIN
   * - ``T_CCS``
     - From CMD E0h to the first DOUT of the data out
   * - ``T_RHW``
     - On the channel, from the last DOUT of a sequence to the next word for
       any die
   * - ``T_RR``
     - From ready/busy rising to the first DOUT from that die's page or cache
       register
   * - ``T_FEAT``
     - In units of 8 cycles. After the DIN of set features, no word is sent
       on the channel for ``8 * T_FEAT`` cycles. The DOUT of get features
       follows its ADDR by at least ``8 * T_FEAT + T_RR`` cycles. Ready/busy
       is not used for feature accesses.

Data out is placed on a frame of 288 cycles, one codeword time, so that the
eight channels deliver codewords to the decoders evenly spaced. The first
DOUT of an aligned codeword of channel ``c`` is sent in a cycle ``t`` with
``(t - t0) mod 288 = 36 * c``, where ``t0`` is the same cycle for every
channel. A codeword continues the stream, and starts without waiting for its
phase, when it directly follows the previous codeword's last DOUT, or when it
is the first codeword of a data out that was already queued when the
previous data out ended, so that only the data out's own words and gaps lie
between the two codewords. Any other wait ends the stream, and the next
codeword is aligned.

Channel order
~~~~~~~~~~~~~

A data out moves one slot and a program sends one codeword, and each of these
transfers normally runs to its end. Short sequences (reset, status, page and
cache reads with their set features, erase, suspend, resume, set and get
features) are sent ahead of every transfer that waits for the channel, and a
suspend is sent ahead of the other short sequences. Sequences of one die keep
their order.

A suspend for one die may stop a running data out of another die, once per
slot. The data out stops after its current codeword, or before its next one
when it is still waiting to start it, and the suspend follows ``T_RHW``
later. The data out then continues before any other sequence, with CMD 06h, 5
ADDR (the column of its next codeword) and CMD E0h, and that codeword is
aligned to the frame. A stop therefore costs about one frame. A slot that
would have followed the running one without a column change still needs none
when only other dies' short sequences went between them. Its DOUT words read
on from the die's column pointer once the gaps of those sequences have
passed, and its first codeword is aligned to the frame.

Another die's short sequence without a data phase or set features (a page or
cache read, erase, resume or reset) may also be sent inside the ``T_CCS`` gap
of a data out, between its CMD E0h and its first DOUT word. The data out keeps
its column and continues once ``T_CCS`` and that sequence's own gap have
passed, with its first codeword aligned to the frame. A suspend is never sent
this way, and a suspend that arrives meanwhile goes first.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Sequence
     - Longest wait for the channel
   * - Suspend
     - The rest of one codeword of a running data out or data in, then
       ``T_RHW``, or one running short sequence
   * - Other short sequence
     - The rest of the running slot or program codeword, or one running
       short sequence, and the suspend, if any
   * - Data out or program codeword
     - The short sequences waiting ahead of it

While the channel moves data, the suspend opcode is therefore on the channel
at most ``288 + T_RHW + 32`` cycles after the read that needs it enters its
die queue, when the window and the budget allow the suspend (the 32 cycles
cover the pipeline of the die scheduler and the sequencer).

Die scheduling
~~~~~~~~~~~~~~

The block keeps five queues per die: recovery reads, host reads, GC reads,
programs and erases. It starts the next operation of a die from the first
non-empty queue in that order, with one exception: a GC read, program or
erase that has waited in its queue for more than ``AGE_LIMIT`` cycles starts
ahead of queued reads. The block sees the age up to ``3 * channels * ces + 2``
cycles later (194 at full size), plus one cycle for each program taken from a
die queue in that time. A parity program counts its wait from the cycle it
becomes ready.

* All queued reads of one page of a die, and of the same page on the other
  plane, are served by one page read (multi-plane when both planes are
  needed) and one data out per slot. The block may use a cache read when the
  next queued read of the die is for the next page of the same block and
  plane.
* Host read staging slots are reserved one 4 KiB slot at a time, just before
  the first codeword of the slot leaves the die. A data out starts with its
  first slot reserved and waits at a slot boundary, with the page in the page
  register, while the next slot is not granted. A die asks for a slot only
  when ``anf_chan`` can take that data out at once, so it holds at most two
  host read slots. GC and recovery reads reserve their slots before the page
  read.
* Each channel holds at most an equal share of the host read staging slots,
  counted from the reservation to the end of the data out (or to the last
  codeword sent to recovery when the read failed). The share is the staging
  slots above the ``STAGE_MIN`` values of the other three classes, divided by
  the number of channels, and at least 2. Only the die whose data out was sent
  last may take the last slot of the share, so that it can stream the next
  slot of its page without a column change.
  A slot that a die keeps across a give-way is left out of the count from the
  give-way until the die takes up the host read it belongs to. The die may
  serve a sweep and other recovery reads for many array reads first, and the
  other dies of its channel stream in that time. A channel can therefore hold
  one slot above its share for each die that keeps a slot in this way.
* A host data out that waits for staging gives way to a recovery read queued
  on its die at once. It gives way to a queued GC read once it has waited 127
  cycles for its slot, whether or not its staging request has been taken (a
  suspended die gives way only to recovery reads). A die in a cache-read
  chain first ends the chain with 3Fh. The unsent slots go back to the head
  of the die's host read queue as a group of their own and are read again from
  the array after the read the die gave way to. A staging slot requested
  before the give-way is kept for the read it was asked for, also when it is
  granted while the die serves the GC read, and that read moves it when its
  page is read again. A queued host read does not take the die, because it
  needs the same class of slot.
* While a read waits on a die that is in program data in, the remaining
  codewords of that die are sent back to back, with only other dies' short
  sequences between them. No other die starts a transfer, except the die
  whose data out was sent last, which sends the rest of its read group, and a
  die whose aged program waits for the data-in turn.
* Only one die of a channel is in program data in at a time, because the
  encoder feeds the codewords of one job per channel. An aged program takes
  the data-in turn ahead of programs that have not aged, but it waits for a
  data in that another die of its channel has started, which is then sent back
  to back. When no other program of its channel has aged, the data in of an
  aged program therefore starts at most one array read with its data out and
  one wordline data in after the block sees its age.

Suspend and resume
~~~~~~~~~~~~~~~~~~

A read that arrives for a die whose program or erase is busy in the array
suspends that operation when every condition below holds:

* ``CTRL.SUSPEND_ENABLE`` is 1,
* the operation has been suspended fewer than ``SUSPEND_BUDGET`` times,
* at least ``RESUME_WINDOW`` cycles have passed since the operation's last
  resume command, or, before its first suspend, since the block took the
  program from its die queue (a program) or since its first CMD 60h (an
  erase).

When only the window is missing, the suspend is sent as soon as the window
has passed. The block then sends the suspend opcode, waits for ready/busy,
serves every host read that was queued on the die when it sent the suspend
and every recovery read that arrives before the resume, and sends the resume
opcode after the last of their data outs. Programs are never suspended during
data in. The window of a program starts when the block takes it, not at its
first DIN word, because its codewords can take thousands of cycles to arrive
from the encoder, and a read that arrives in that time would otherwise wait
for a whole window after them. While a suspend waits to be sent or for the
die, and while each page read of the suspension waits to be sent, the other
dies of the channel start no transfer, so a stopped data out is the only one
that can run ahead of those page reads.

``RESUME_WINDOW`` must cover the rest of a program unit's data in once a read
waits on the die, or that read is not bounded. The table gives the terms of
that minimum, with their values at full size (eight chip enables per channel)
and the reset values of ``ONFI_TIMING``. A data out in the table is one slot
with its column change and its wait for the frame phase. At CI size (four chip
enables per channel) the minimum is 50,624 cycles. The reset value of
``RESUME_WINDOW`` (60,000 cycles) covers the minimum at both sizes with the
reset timing values. If you raise the ``ONFI_TIMING`` gaps, or reads use
offsets (see below), you must recount the minimum and raise ``RESUME_WINDOW``
to it before you enable intake.

.. list-table::
   :header-rows: 1
   :widths: 50 32 18

   * - Term
     - Cycles
     - At reset values
   * - Data in of 96 codewords
     - 96 * 288
     - 27,648
   * - Commands of six pages ([P], 80h, 5 ADDR, confirm)
     - 6 * (8 + ``T_ADL`` + ``T_WB``)
     - 948
   * - Data outs of other dies that the channel already holds when the read
       arrives, the running one and two queued
     - 3 * (4 * 288 + 295 + ``T_CCS`` + ``T_RHW``)
     - 5,061
   * - The rest of the read group of the die whose data out was sent last,
       eight data outs when each slot of both planes is read once
     - 8 * (4 * 288 + 295 + ``T_CCS`` + ``T_RHW``)
     - 13,496
   * - Short sequences of each other die before it needs a data out: a
       resume, a status read, an erase, a suspend, a multi-plane page read and
       a cache read
     - (ces - 1) * (29 + ``T_WHR`` + ``T_RHW`` + 7 * ``T_WB`` + 8 * ``T_FEAT``)
     - 8,099
   * - Minimum of ``RESUME_WINDOW``
     - Sum of the above
     - 55,252

The die's plane busy time after CMD 11h and ``table[7]`` (five times per
program unit) and any wait for the encoder come on top of the minimum. When
reads use offsets, each page read may carry three set features, which adds
(ces - 1) * 3 * (3 + ``T_ADL`` + 8 * ``T_FEAT``) cycles (14,553 at reset
values). The minimum assumes that no other die of the channel has an aged
program waiting for the data-in turn, because such a die may also send the
remaining slots of its last read.

An operation whose budget is spent runs to its end without further suspends.
The reads queued on its die then start in the order given under die
scheduling.

Timeouts
~~~~~~~~

The block times every busy period from the word that starts it (the
confirm, FFh or resume) to ready/busy rising, against ``TIMEOUT_READ``,
``TIMEOUT_PROG``, ``TIMEOUT_ERASE`` or ``TIMEOUT_RESET``. A suspended
operation's timer stops while it is suspended. A die that exceeds its timeout
is reset with CMD FFh and its operation fails, including a suspended program
or erase. A die timeout pulses bit 3, and the program or erase failure that
it causes pulses no bit of its own.

After the reset, every codeword of a failed read is sent to recovery, one
descriptor per codeword. A host read first reserves its staging slot as for a
data out, because recovery writes the codeword there. GC and recovery reads
already hold their slots. A failed recovery read is sent the same way, so its
context learns that its read failed. For a read of every class, the block and
die of each failed codeword also go to the allocator, which sets the die in
that superblock's pending row. A failed program is reported with
``pass = 0`` and handled as a program failure. When the timeout came during data
in, the codewords of the job that the die has not received are taken from the
encoder without bus traffic before the result is reported. A failed erase is
handled as an erase failure.

The operation fails in this way whether or not the reset completes. When
``TIMEOUT_RESET`` passes after an FFh without ready/busy rising, the die is
out of service until one of its resets completes, and it is sent no command
other than FFh in that time. It first fails the operation in hand, if any, and
is then sent FFh again with the die-timeout event. Each further FFh, also with
the event, follows once ``TIMEOUT_RESET`` has passed again and the operation
that the die is failing at that moment has ended. The die returns to service
once ready/busy has risen after one of its resets.

Every operation that an out-of-service die takes from its queues, in the usual
order, fails where its first command would be sent to the die and is handled
as a timeout above. A read goes to recovery, a program's codewords are taken
from the encoder without bus traffic and the program is reported with
``pass = 0``, and an erase fails. These failures raise no event of their own. A read queued on such
a die therefore waits only for the operations ahead of it, none of which waits
for the die. A recovery read that fails in this way ends its step (Recovery
reads section), so the ladder of a codeword on that die moves on to the
stripe rebuild through the other dies or ends UNCORRECTABLE.

After the block leaves reset, the first command to every die is a reset.
The resets of one channel are sent in chip-enable order without waiting for
each other, and no other operation reaches a die before its own reset has
completed. A start-up reset that times out leaves its die out of service as
above.

Read offsets
~~~~~~~~~~~~

Only recovery changes read levels. A re-read at offset step ``k`` (0 to 15)
of a page of level ``l`` is preceded by set features with feature address
``table[8 + l]`` and data ``table[16 + 16 * l + k]`` in all four bytes,
unless that level of the die is already at step ``k``. The offset stays set
in the die. Before the next read of the die without an offset, the block
restores every level that has an offset with set features of data
``table[11]``, lowest level first. A die reset returns the die to its
defaults, and the block clears its record of offsets with it. The block
treats the table values as opaque bytes, so their meaning to the die is the
die's (the testbench die model takes them as signed read-level steps).

Data formats
------------

Physical address
~~~~~~~~~~~~~~~~

A PPA (``anf_ppa_t``) names one slot of 4 KiB on the media. The value
0xFFFF_FFFF means unmapped.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``block``
     - 31:20
     - Block on the die, equal to the superblock number
   * - ``page``
     - 19:9
     - ``3 * wordline + level``, level 0 lower, 1 middle, 2 upper
   * - ``plane``
     - 8
     - Plane
   * - ``slot``
     - 7:6
     - Slot in the page (four codewords each)
   * - ``die``
     - 5:0
     - ``ce * channels + channel``, so the channel is in the low bits and
       consecutive dies alternate channels

Fields above the configured size (a die of 8 or more at CI size, for
example) are zero.

Codeword and tag
~~~~~~~~~~~~~~~~

A codeword carries 1,024 user bytes followed by a 16-byte tag (``anf_tag_t``),
which are its 8,320 information bits. Bit ``i`` of the information is bit
``i mod 8`` of byte ``i / 8``, least significant bit first.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Tag bytes
     - Content, little-endian
   * - 0 to 3
     - LPN (0xFFFF_FFFF for padding)
   * - 4 to 11
     - ``cw_index | (sequence << 2)``: the codeword's index 0 to 3 in its
       logical page and the 62-bit write sequence number
   * - 12 to 15
     - CRC-32 in the zlib convention over the 1,024 user bytes followed by
       tag bytes 0 to 11

Codeword ``i`` of a logical page carries user bytes ``1024 * i`` to
``1024 * i + 1023``. All four codewords of a slot carry the same sequence
number. Every slot that the encoder encodes, padding included, takes the next
number, so a later program of an LPN carries a larger number.

The information is randomized and then encoded. The stored codeword is 9,216
bits: the 8,320 randomized information bits (bits 0 to 8,319), followed by
896 parity bits. The code is the project's own QC-LDPC code with circulants of
128 bits and the base matrix below, of 7 rows and 72 columns (``LDPC_SHIFT``
in ``anf_ldpc_pkg``). Column ``c`` holds codeword bits ``128 * c`` to
``128 * c + 127``. An entry ``s >= 0`` is the identity rotated by ``s``, with
``(P^s x)[i] = x[(i + s) mod 128]``, and an entry of -1 is a zero circulant.
Columns 65 to 71 carry the parity in dual-diagonal form. Every stored codeword
has a zero syndrome.

::

   Column   0   1   2   3   4   5   6   7   8   9  10  11  12  13  14  15  16  17
   Row 0  113 125  88  -1 104  32  -1  94  -1  11  22  17  -1 110   4 126  62  -1
   Row 1   36 105  -1 125  82   5  63  -1  43  -1  71  72  70  -1  -1  27  98  88
   Row 2   -1  76  35  61 117  14  -1  11  40  92  -1 125  13   5  -1   3  -1 127
   Row 3   -1  25  33  -1  25  -1  86  -1  89 116 102  -1  38 118  97  79  -1  78
   Row 4   92  80  -1 121  -1  90  79  75  -1  29 122  -1  61  23   1  -1  96  68
   Row 5   63  -1 118  33  -1  43  83 118  77  42  -1  50 107  -1  30  93  90  -1
   Row 6   44  -1  89 100  51  -1  75  13  36  -1 102 107  -1  14 116  -1 111  29

   Column  18  19  20  21  22  23  24  25  26  27  28  29  30  31  32  33  34  35
   Row 0   -1  53  44  48  78  -1  30  -1  32 119  97  -1 107  89  37 126  29  -1
   Row 1   81   8  -1  60  -1  45  71  -1 126  80   8  75  -1 119  31   0  -1  -1
   Row 2   30  71  20  -1  -1 115  52  86  -1 114  64 123  25  -1  -1  88  96 110
   Row 3  113  44  -1  30 100  -1  57  66  -1  58  -1  15 109  73 120  -1  12  25
   Row 4  127  -1 119  -1  40  11  19  74 109  -1  61  46  -1  91  -1 114 123 111
   Row 5   -1  15 124 121  56 121  -1  24 126  -1  31  -1   2  90  52  48  -1   8
   Row 6   21  -1  87  87  96  30  -1  94  48  31  -1  77  53  -1 106  -1  71  30

   Column  36  37  38  39  40  41  42  43  44  45  46  47  48  49  50  51  52  53
   Row 0   23  63  -1  34  -1  80  94  41  -1  54  31  -1  68  52  -1  78  22  18
   Row 1   81  79 110  69 122  88  -1  61  43  -1  -1 119  99  -1  74  49   8  -1
   Row 2   -1  91  18  -1  77  46  36 118  -1  22  46  -1  97   7  12  -1  88  -1
   Row 3   43  -1 106  74   5  -1  75  56  98  -1  97 112  -1  45  -1 102 125  32
   Row 4   58  68  -1  -1  31   3  81  -1  64 120 119  98  -1  88  86  51  -1 124
   Row 5   -1  55 126  48  46  -1  -1  51  23  43  -1  62  25  21  62  14  -1 120
   Row 6    1  -1  28  31  -1 114  59  -1  41  27  36  86   7  -1  61  -1  57  54

   Column  54  55  56  57  58  59  60  61  62  63  64  65  66  67  68  69  70  71
   Row 0   44  -1  -1  82  37 122 106  -1  20  42  34   1   0  -1  -1  -1  -1  -1
   Row 1  109  89  62  45  -1  60 124  -1 107  80  51  -1   0   0  -1  -1  -1  -1
   Row 2  116 126  81  56 126  -1 109  82  77  -1  93  -1  -1   0   0  -1  -1  -1
   Row 3  119  -1  56  46  -1  32 116 109  -1  83  64   0  -1  -1   0   0  -1  -1
   Row 4  108 121  -1  -1 119  19  89  54  -1  86  -1  -1  -1  -1  -1   0   0  -1
   Row 5   -1  43  67  -1  21  99  -1  57  67  32  -1  -1  -1  -1  -1  -1   0   0
   Row 6   -1  44  34  37  56  -1  -1 104  19  -1  24   1  -1  -1  -1  -1  -1   0

On the PHY, word ``w`` of a codeword (0 to 287) carries codeword bits
``32 * w`` to ``32 * w + 31`` with bit ``32 * w + j`` in data bit ``j``, which
is byte order with byte 0 in bits 7:0.

Randomizer
~~~~~~~~~~

The randomizer is a 64-bit Fibonacci LFSR. Its state bits ``s[0]`` to
``s[63]`` are loaded with the seed, and ``s[n + 64] = s[n] ^ s[n + 1] ^
s[n + 3] ^ s[n + 4]``. Bits ``s[0]`` to ``s[1023]``, the seed included, are
discarded, and information bit ``k`` is XORed with ``s[1024 + k]``. The seed
is built from the address where the codeword is programmed, so a moved slot is
randomized again for its new place:

``seed = die | block << 6 | page << 18 | plane << 29 | codeword << 30 | 1 << 63``

where ``codeword = 4 * slot + cw_index`` is the codeword's position 0 to 15
in its page. The decoders work on the raw read bits, and the information is
de-randomized after decoding.

Level-1 decoding
~~~~~~~~~~~~~~~~

The bit-flipping decoders are specified by their bit-exact model
(``dv/models/ldpc_bf.py``), and the RTL must match it codeword for codeword,
iteration count included. An iteration decides the nine 1,024-bit groups of
the codeword in order, one per cycle. A bit flips when its count of
unsatisfied checks, plus one if it has already been flipped, reaches the
threshold of its column in that iteration (``LDPC_THRESHOLD[iteration]``,
a constant table). Flip decisions see the syndrome as it was three cycles
earlier. The decode converges at the first cycle ``t`` at which the syndrome
is zero and the decisions of the two cycles before flipped nothing, and its
iteration count is ``t / 9`` rounded up, so an error-free codeword reports 0.
A decode that has not converged stops after ``BF_MAX_ITER`` iterations and
reports that count.

Each decoder loads the next codeword while it decodes the current one. When
a codeword waits loaded in a decoder, that decoder's decode is stopped if it
has completed 8 iterations and was never preempted. Its codeword goes to the end
of the waiting queue and later restarts from its raw bits with the full
budget, without further preemption, so the result does not change.

A data codeword is de-randomized with the seed of its own address, whether
its decode converged or stopped at the iteration limit. Then its CRC-32 (over
the 1,024 user bytes and the first 12 tag bytes, 1,036 bytes in all) and its
tag (LPN and codeword index) are checked against the request. A data
codeword that passes both is delivered with status ``DEC_OK``, even when its
syndrome is not zero. A codeword that fails either is a level-1 failure,
reported as ``DEC_CRC`` or ``DEC_TAG`` after convergence and as
``DEC_FAIL`` at the limit. A parity codeword has no valid tag, so it is delivered only on a zero
syndrome and is otherwise a level-1 failure (``DEC_FAIL``).

A false match of the CRC-32 and the tag is therefore the only way a wrong
decode can be delivered. The staging buffer computes the CRC again at its
exit, before the codeword is written on AXI.

Page layout
~~~~~~~~~~~

A page is 18,592 bytes. Codeword ``k`` (0 to 15) fills bytes ``1152 * k`` to
``1152 * k + 1151``, slot ``s`` holds codewords ``4 * s`` to ``4 * s + 3``,
and bytes 18,432 to 18,591 are never transferred. A die wordline (three
levels on two planes) holds 24 slots. Its slots are numbered in data-in order,
``index = 8 * level + 4 * plane + slot``, and the allocator fills them in that
order.

A padding slot has zero user data and the LPN 0xFFFF_FFFF, with a valid tag
and CRC. It is never mapped. A write whose data fetch failed is programmed as
padding.

A parity codeword holds, before randomization, the XOR of the information of
the codewords at the same position (level, plane and codeword) on the data
members of its stripe. A member that was XORed out contributes zero. It is
then randomized with the parity die's own seed and encoded like any other
codeword. Its tag and CRC bytes are the XOR of the members' tags and CRCs.
Because the CRC is affine, they form a valid-looking tag and CRC when the
stripe has an odd number of data members, and an invalid one otherwise. The
block never takes them for a tag and accepts a parity codeword on a zero
syndrome alone.

Superblocks and stripes
-----------------------

A superblock is the block of one number on every die and both planes. Its
state is FREE (erased, in the free pool), OPEN (being written by one stream),
CLOSED (holds data) or RETIRED (never used). Free superblocks are taken in the
order in which they entered the free pool.

Bad-die row
~~~~~~~~~~~

Each superblock has a frozen bad-die row of 64 bits and a pending row. The
frozen row is set at the superblock's erase and does not change until its
next erase. At each erase the new frozen row is the OR of the old frozen row,
the pending row, the dies of the superblock's grown defects and the dies whose
erase failed, and the pending row and the grown defects of the superblock are
cleared. A failure found while the superblock holds data (a die timeout, for
example) is set in the pending row only. A superblock with fewer than two
good dies is RETIRED.

A die that is set in the pending row while its superblock is being erased,
from the erase's read of the rows to its write of the new rows, is added to
the new frozen row and is not erased if its erase has not been sent yet. A
die set after that write lands in the cleared pending row of the erased
superblock, so it is frozen at the next erase.

Allocation order
~~~~~~~~~~~~~~~~

The host stream and the GC stream each keep one open superblock. Within a
superblock, slots are allocated wordline by wordline from wordline 0, within
a wordline die by die in ascending die number over the data members of that
wordline's stripe, and within a die wordline in data-in order. Host writes
are allocated in acceptance order. A die wordline whose 24 slots are allocated
becomes a program job on its die. A partly filled die wordline is padded when
``FILL_TIMEOUT`` cycles have passed since its first slot was allocated, or
by a FLUSH once every write accepted before it has been allocated. The
superblock closes when its last wordline has been allocated.

A wordline holds data from the cycle its first slot is allocated. ``WRITTEN``
in ``SB_STATE`` counts these wordlines, so a superblock whose slots so far lie
in wordline 0 reads 1. GC and the stripe record take the count from the same
source: the stream's own count while the stream holds the superblock, and the
``SB_STATE`` entry otherwise, including a value that firmware has written.

The host stream takes a new superblock only while the free count is greater
than both ``HOST_STALL`` and ``GC_RESERVED``, and host writes wait
otherwise. The GC stream takes one while the free count is above zero.

Stripes
~~~~~~~

A stripe is one wordline across the members of the superblock: the dies that
are good in its frozen row and not excluded by a grown defect for that
wordline. Members are ordered by die number, and the member with index
``wordline mod member_count`` is the parity die. The other members carry
data. The parity job of a stripe is queued on its die when the stripe's last
data slot is allocated and starts only after every data member of the stripe
has reported its program status, so every die's program queue stays in
wordline order. A member whose slots are XORed out (Program failure section)
counts as reported only once the XOR-out pass has removed every one of its
codewords from the stripe accumulator.

A stripe is open from the time its first slot is allocated until its parity
program reports its status. It is closed from the cycle in which a passing
parity program is reported. A stripe whose parity program fails is closed once
the grown defect of that failure has been recorded (Program failure section).

Stripe record
~~~~~~~~~~~~~

anf_alloc answers queries for the record of one wordline of a superblock on
two ports, port 0 for the rebuild and port 1 for GC relocation
(``anf_stripe_query_t`` in, ``anf_stripe_info_t`` out). It takes one query per
cycle and answers in query order on the port that asked. The record is built
from the frozen row, the superblock entry, the grown-defect table and the
no-parity marks (Program failure section) as they stand when the query is
taken, so a table-window write to any superblock shows up in every later
query.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``members``
     - Dies good in the frozen row and not excluded by a grown defect at this
       wordline
   * - ``parity_die``
     - The member with index ``wordline mod member_count``
   * - ``xored_out``
     - Data members whose slots at this wordline were XORed out after a
       program failure
   * - ``no_parity``
     - The stripe has fewer than two members, its parity die is in the
       XOR-out range of a grown defect, or it lost its parity to a failed
       XOR-out refetch or to a program failure that found the grown-defect
       table full
   * - ``written``
     - The wordline holds data (``wordline < WRITTEN``)
   * - ``open``
     - The stripe is open
   * - ``programmed``
     - Open stripe only: data members whose program of this wordline has
       passed
   * - ``stream``, ``acc``
     - Open stripe only: the stream and the accumulator that hold the
       stripe's running parity

Program failure
~~~~~~~~~~~~~~~

When a data member ``d`` of superblock ``S`` fails a program at wordline
``w``:

* no further program is sent to die ``d`` in block ``S``,
* every data slot of ``d`` in an open stripe of ``S`` from wordline ``w`` on
  is fetched again from its source (the data buffer, the GC source page, or
  zeros for padding), XORed out of the stripe accumulator without any channel
  transfer, and allocated again like a new write,
* a grown defect (``S``, ``d``, the first wordline XORed out, the first
  wordline of a stripe opened without ``d``) is recorded before any slot of
  ``d`` is allocated again, and every stripe whose first slot is allocated
  after the record excludes ``d``,
* the writes return OK, except a host write whose refetch fails (below).

Jobs of ``d`` in block ``S`` that are already queued in the die scheduler
when the failure is reported are never programmed. The die scheduler keeps
the last failed block of each stream for each die. A data job of that block
is started as usual, so its slots are encoded into the stripe accumulator,
but its codewords are discarded without a program, and the job is reported
failed. The allocator then XORs it out and allocates its slots again like
every other slot of ``d`` from ``w`` on. A parity job of that block whose
release has already been sent is discarded in the same way. The die forgets
the block once a job of the same stream on another block is popped. While
the grown-defect table is full, each of these jobs is handled as a further
program failure of ``d``, because no grown defect names the die.

If ``d`` is the parity die of an open stripe, or a refetch during the XOR-out
pass fails, that stripe has no parity, and the superblock is flagged for
refresh.

A refetch of a host slot that meets an AXI error on the data port is a
bus-error event (bit 0) like any failed write data fetch, and the write
returns BUS_ERROR. The accumulator then keeps that slot's contribution, so
the stripe has no parity. Its record shows ``no_parity`` from the cycle after
the failed refetch, while it is open and after it has closed, and a rebuild
through it fails at once without a peer read. anf_stage also reports the
superblock to GC, which flags it for refresh. While GC has not yet set or
dropped that flag, the next fetch error of the data port waits.

A failed parity program of stripe ``w`` on die ``d`` is handled as a failure
of ``d`` at ``w`` with nothing of its own to fetch again. The grown defect is
recorded in the same way, data slots of ``d`` in open stripes from ``w`` on
are XORed out, and stripe ``w`` has no parity.

When ``d`` is the parity die of an open stripe at wordline ``p`` below ``w``,
the first wordline XORed out is recorded as ``p``. The stripe at ``p`` then
reads as having no parity after it has closed, and ``d`` holds no data slot
at ``p`` that could be XORed out by mistake. The parity job of every open
stripe whose parity die has failed is released with ``parity_go_drop`` set.
The die scheduler then discards the job without a program and without taking
its codewords from the encoder, and reports it done with ``pass = 1``. The
allocator takes no action on that status.

When the grown-defect table is full, a program failure records no grown
defect. The die is set in the pending row, the superblock is closed after its
open stripes, and each of those stripes has no parity, because its record
cannot show the failed die as XORed out. Their records show ``no_parity``
from the failure on, also after they have closed, and
``INT_STATUS.GROWN_FULL`` is set (Table window section). Their parity
programs are still sent, so that every good die keeps its wordlines in
order. Only the parity job of a stripe whose own parity die has failed is
released with ``parity_go_drop`` set.

anf_alloc keeps the stripes that lost their parity in these two ways until
their superblock is erased. An open stripe carries the mark in its own
record, and a closed one takes one of 16 entries. When every entry is taken,
a stripe that closes without parity is not kept. A rebuild through it then
reads its peers and fails the CRC check of the rebuilt codeword, so the read
still returns UNCORRECTABLE. The entries are not in the table window, and a
restore of ``SB_STATE`` does not bring them back.

Every program failure that leaves a stripe without parity, one that finds the
grown-defect table full included, is reported once on the no-parity event of
anf_alloc, which GC takes to flag the superblock for refresh:

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Signal
     - Direction
     - Meaning
   * - ``no_parity_valid``
     - out
     - A stripe of ``no_parity_block`` was left without parity
   * - ``no_parity_ready``
     - in
     - The event is taken. Program completions wait while it is low.
   * - ``no_parity_block``
     - out
     - Superblock number, held while ``no_parity_valid`` is 1 and
       ``no_parity_ready`` is 0

Garbage collection
------------------

GC keeps the free pool from running dry. The free count is the number of
FREE superblocks, as shown in ``STATUS.FREE_COUNT``. GC starts
when the free count is at or below ``GC_START`` and takes victims one at a
time until the free count reaches ``GC_STOP``. The free count is compared
before each victim is selected, and a selected victim is always finished. If
``GC_STOP`` is not above ``GC_START``, GC runs while the free count is at or
below ``GC_START``. GC selects a victim only while ``CTRL.INTAKE_ENABLE`` is
1, so nothing is selected while firmware restores the tables after a reset or
changes the watermarks.

Victims pass through GC in two stages. The first selects a victim, relocates
its live slots and checks its valid count. The second advances the epoch,
waits for the erase guard and has the victim erased. Each stage holds one
victim, so the next victim is selected and relocated while the one before it
is guarded and erased. A victim whose valid count is zero waits at the end of
the first stage until the second stage is free. For the comparison with the
watermarks, a victim in the second stage counts as a free superblock, so GC
does not take one victim more than ``GC_STOP`` needs while an erase is in
flight. ``STATUS.FREE_COUNT`` itself includes a superblock only once its
erase has been reported.

A superblock is a candidate when it is CLOSED, has no slot allocated but not
yet committed or failed, and is not parked. A parked superblock becomes a
candidate again when its valid count falls to zero. A selected victim is not
a candidate until it has been erased or parked.

A superblock is flagged for refresh when a read leaves its read count at or
above ``READ_DISTURB_LIMIT``, when a level-1 decode of one of its codewords
corrects at least ``REFRESH_ERRORS`` bits, when a read escalates, or when one
of its stripes is left without parity by a program failure or a failed XOR-out
refetch (Program failure section). The flag is bit 32 of its ``READ_CNT`` entry
and stays set until the superblock is erased.

The corrected-bit rule applies to every codeword that level 1 delivers: host
reads, GC reads, and the level-1 decodes that recovery asks for. A codeword
that fails level 1 is flagged when its read escalates. Setting
``REFRESH_ERRORS`` to 0 turns the corrected-bit rule off, and no delivered
codeword then flags its superblock for its corrected bits. The read count,
escalation and no-parity rules still apply. GC queues up to four of these
flags and skips a superblock it queued among the last four. While that queue
is full, level 1 holds its next result, which delays the codeword behind it.
The queue drains at one flag per cycle whenever no read is being counted.

Flags from corrected bits, from escalations and from failed XOR-out refetches
can wait in GC before they are set, for example while reads are being counted
on every cycle. A flag that is still waiting when its superblock is erased is
dropped at the erase. It is never set on the erased superblock, and the
superblock is not refreshed again because of it.

A superblock enters the refresh queue when its flag goes from 0 to 1, so a
flag written through the table window queues nothing. A superblock is in the
queue at most once, and the queue has one entry per superblock, so it cannot
overflow. A superblock whose flag is cleared through the window and set again
while it is still queued keeps its place in the queue. Each victim is the
first of these that exists:

1. the oldest superblock in the refresh queue that is a candidate. A queued
   superblock that is not a candidate when its turn comes goes to the back of
   the queue, and a parked one leaves the queue.
2. the candidate with the lowest score, ``valid_count + WEAR_WEIGHT *
   erase_count``, and the lowest superblock number among equal scores.

The read count of a superblock counts every read request of one of its pages
that reaches the die scheduler: host reads, GC reads and recovery reads,
including the reads of the read-level sweep, the soft re-read and the stripe
rebuild. Requests that the die scheduler serves from one array read (a
multi-plane read, a cache read or a late join to an issued page read) are
counted one by one. A read is counted within a few cycles of its request.

GC adds the counts in one table update per cycle, two reads of one superblock
together. Its queue of host and GC reads holds 16 superblock updates and its
queue of recovery reads holds 8, and consecutive reads of one superblock share
an entry. When a queue is full, GC holds its source back: the die scheduler
takes no read request, or the recovery read path takes no read, until an
entry has been written to the table. No read goes uncounted.

GC moves every slot of the victim that the map still points at to the GC
stream, and then erases the victim.

Relocation
~~~~~~~~~~

The victim is read wordline by wordline from wordline 0, for as long as the
stripe record of the wordline says it is written. Within a wordline, GC reads
the data members of its stripe. These are the members without the parity die
and without the members that were XORed out. The pages of the wordline are
read level by level (lower, middle, upper), and each level on the data members
in ascending die number. On each die, GC reads the four slots of plane 0 and
then the four of plane 1, one GC read per slot, so the reads of a die
wordline spread over the channels of its members. Parity pages, XORed-out
members and dies that are not members are never read.

Every GC read waits in the GC read queue of its die and reserves a GC staging
slot before its array read. Its four codewords are decoded like those of a
host read, recovery included. The LPN of a slot is not known before it is
read, so a GC codeword is checked on its CRC and codeword index only, and the
slot's LPN is taken from its tag. The decoded data stays in the staging slot
and is never written on the data port. Each slot then ends in one of these
ways:

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Slot
     - Action
     - Resolved by
   * - A codeword failed every enabled recovery step
     - Staging slot released, slot counted as failed and left unresolved,
       uncorrectable event (bit 2)
     - Nothing
   * - Padding (LPN 0xFFFF_FFFF)
     - Staging slot released
     - The decode
   * - The map entry of the LPN is not the source PPA (stale)
     - Staging slot released
     - The lookup result
   * - The map entry is the source PPA (live)
     - Slot moved as described below
     - The compare-and-swap result

A live slot is allocated to the GC stream with its LPN and programmed from its
staging slot, without a fetch on the data port. The staging slot is held
until the program passes, because a slot whose program fails is allocated
again and programmed from the same staging slot. The allocator does this on
its own for a failed program (Program failure section). When it gives a slot
up instead and reports it with ``ok`` = 0, GC allocates the slot again itself
from the staging slot it holds. When the program has passed, the staging slot
is released and the map entry is updated by a compare-and-swap that expects
the source PPA. If a host write or trim has changed the entry since the
lookup, the swap is dropped and the map keeps the host's PPA. The moved copy
is then never mapped.

Reads are issued in the order given above, and slots resolve in any order.
The relocation of a victim ends when every slot read is resolved or failed.
A moved slot is resolved only by its compare-and-swap result, so the
relocation never ends while the data of a moved slot is held only in staging,
and the victim cannot be erased under it. Its reference epoch for the erase
guard is the epoch of the map result that resolved the last slot. A victim
without a slot resolved by a map result (only padding and failed slots, or no
written wordline) has none and takes the epoch given under the erase guard.

GC holds at most ``STAGE_MIN.GC`` staging slots and at most 32 slots in
flight, counted from the read request until the slot is resolved or failed.
GC therefore never takes a staging slot from the shared pool, and its
reservations cannot keep a die waiting on slots that GC itself holds. A GC die
wordline of 24 slots can only fill from GC moves when ``STAGE_MIN.GC`` is at
least 24, which is its reset value. ``STAGE_MIN.GC`` must not be zero while
GC runs.

GC pads the open die wordline of the GC stream, as a FLUSH of that stream
would, when every slot it holds is a move that the allocator has taken and
whose program has not passed yet, and either every read of the victim has been
issued or GC holds its limit of slots. It pads once for each such state and
again after a further move has been allocated. A move that the allocator
allocates again after a failed program counts as a further move, once the
allocator has placed every slot of the failed die wordline. The last moves of
a victim therefore do not wait ``FILL_TIMEOUT``, and with ``STAGE_MIN.GC``
below 24 the moves are programmed as soon as GC holds its limit.

Erase guard
~~~~~~~~~~~

A victim is erased only when its valid count is zero and every read that
looked up one of its PPAs has finished. The map stamps each lookup result
with a 3-bit epoch, in pipeline order with its compare-and-swap commits, and
a read counts in its epoch from the cycle its result leaves the map until its
data out is done. A read that waits on a write of its LPN holds no epoch
until its lookup.

Each victim has a reference epoch. For a victim with live slots it is the
epoch returned with the result that resolved its last slot: the last move's
compare-and-swap result, whether or not it swapped, or the lookup that found a
slot stale. A victim without live slots uses the epoch current when it
enters the second stage, that is ``e`` of its own advance. The epoch at its
selection would be too early, because the advance for the victim before it can
come between. The epoch is 0 after reset.

When relocation has ended, GC waits until the valid-count updates of the
victim's commits have been applied and reads the victim's valid count. If it
is zero, GC asks the map to advance the epoch from ``e`` to ``e + 1``, and
the map answers only after every lookup result of an older epoch has left its
response ports, so that the holders count every such read. The victim is
released for erase when no read is counted in its reference epoch or in any
epoch before it. The epoch is advanced for one victim at a time, because the
next victim enters the second stage only after this one has been released.
The epochs waited on are therefore every epoch except those after the
reference epoch up to ``e + 1`` (mod 8), and with a reference epoch of ``e``
they are all epochs except ``e + 1``. A read of a later epoch can only have
looked up a PPA that the map held after the victim's last slot was resolved,
which is never one of the victim's.

A victim whose valid count is not zero at this check (a live slot that failed
every recovery step) is not erased. It is parked: its PARKED bit (bit 33 of
its ``READ_CNT`` entry) is set and ``GC_COUNT.PARKED`` is incremented.
Parking is not an event, so it writes no error log entry. The superblock is
kept out of GC and refresh selection until host writes or trims bring its
valid count to zero, and GC then goes on with the next victim.

Erase
~~~~~

A released victim is erased on every die that is good in its frozen row, its
pending row and its grown defects. When every die has reported, the
superblock gets its new frozen row as described under the bad-die row, its
erase count is incremented, its read count, refresh flag and PARKED bit are
cleared, and it enters the free pool as FREE. A superblock with fewer than two
good dies in the new frozen row is RETIRED instead and stays out of the free
pool, and its erase count is still incremented. A die whose erase fails is set
in the new frozen row and pulses the erase-fail event (bit 4), and the
superblock returns to the free pool unless it is retired.

Once ``STATUS.FREE_COUNT`` includes the erased superblock, its
``ERASE_CNT`` entry returns the new count and its ``READ_CNT`` entry reads
zero. ``GC_COUNT.ERASED`` is incremented at the same time. A retired victim
is counted in ``GC_COUNT.ERASED`` as well.

Status
~~~~~~

``GC_STATUS`` shows whether GC runs, its state and the current victim.
While a victim is relocated, the state is MOVE and ``VICTIM`` is that victim,
even when the victim before it is still guarded or erased. Otherwise a victim
in the second stage is shown with the state GUARD or ERASE. ``VICTIM`` keeps
the last victim while the state is IDLE or SELECT.

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - State
     - Value
     - Meaning
   * - IDLE
     - 0
     - GC is not running, or intake is disabled
   * - SELECT
     - 1
     - GC is running and looks for a victim. It stays here while there is no
       candidate.
   * - MOVE
     - 2
     - The live slots of ``VICTIM`` are relocated and its valid count is read
   * - GUARD
     - 3
     - The epoch advance and the reads of older epochs are awaited
   * - ERASE
     - 4
     - ``VICTIM`` is being erased

Recovery
--------

A codeword that fails level 1 (a CRC or tag mismatch, or no convergence of a
parity codeword) goes through these steps, each enabled by a bit of ``RECOVERY.STEP_ENABLE`` and
each bounded:

1. Level 2: the min-sum decoder on the same hard bits with the hard LLR
   table, at most ``MS_HARD_MAX_ITER`` iterations.
2. Read-level sweep: reads of the codeword at offset steps 0 to
   ``SWEEP_OFFSETS - 1``, a filtered histogram of the bits that change
   between successive reads, and a re-read at its valley, decoded at level 2.
3. Soft re-read: two strobe reads one offset step below and one above the
   calibrated step, which give three bits per position for the soft LLR
   table, decoded at level 3 with at most ``MS_SOFT_MAX_ITER`` iterations.
4. Stripe rebuild: the same codeword position is read on every other member
   of the stripe, parity die included, and decoded at levels 1 and 2. The
   information of each is de-randomized with its own seed and XORed (Stripe
   rebuild below). An open stripe takes its parity term from the stream
   accumulator instead (Open stripes below).

A codeword that passes a step is delivered and its superblock is flagged for
refresh. If every enabled step fails, the read returns UNCORRECTABLE, and the
event is logged. A level-1 failure that finds no free recovery context
releases its raw bits and later starts the ladder with a fresh read. GC reads
use the same ladder, the stripe rebuild included.

A step whose bit is clear is passed over. A request that is handed to the
stripe rebuild has its superblock flagged for refresh as it is handed over.

A failed codeword keeps its staging slot for the whole ladder, and its result
is written there. When a codeword of a host-read slot fails level 1 and goes
to recovery, the slot moves to the recovery class if that class can take one
more slot, and otherwise as soon as it can (Resources section). The move
happens whether the request finds a free context or waits in the queue, and
the slot is released as before. GC slots stay in the GC class.

Recovery contexts
~~~~~~~~~~~~~~~~~

The recovery unit holds ``recov_contexts`` contexts (8 at full size, 4 at CI
size, also in ``GEOMETRY0``). A context holds the request of one failed
codeword and the raw bits it was read with. A level-1 failure takes the
lowest free context, and its raw bits are decoded at level 2 as soon as they
are stored. When no context is free, the raw bits are dropped and the request
waits in a queue with room for 256 requests, one per codeword of the 64
staging slots. A failure that arrives while the queue is not empty joins the
queue too, so waiting requests are served in arrival order.

When a context is freed and the queue is not empty, the context is given to
the oldest waiting request, and a fresh read of that one codeword is queued
with the host reads of its die. The fresh read needs no staging reservation,
because the request still holds its staging slot. Its raw bits go straight to
the context without a level-1 decode, and level 2 then runs on them as for a
failure that found a free context. Everything after the fresh read is
reported under the original request.

A context is freed when its result has been passed to the staging buffer. A
reset discards every context and the queue.

Level 2
~~~~~~~

The block has one min-sum decoder for every three recovery contexts (3 at
full size, 2 at CI size). Decodes start in the order in which the contexts'
raw bits were stored, each on a free decoder, and their results are passed on
in the order in which the decodes finish. The results of different contexts
can therefore reach the staging buffer in any order. Level 2 is a layered
offset min-sum decode on the hard bits, with the LLR of each bit taken from
entry 8 (a read 0) or entry 9 (a read 1) of the LLR table and the
check-message offset ``DECODE.MS_OFFSET``. It stops on a zero syndrome or after
``MS_HARD_MAX_ITER`` iterations. After reset the LLR table holds the
threshold-voltage table of the level-3 1% point (Decoder channels below, sigma
0.444): entries 0 to 9 are 25, 6, 0, 0, 0, -6, 0, -25, 18 and -18. Firmware
can load a table of its own channel before it enables intake.

Every finished decode is de-randomized with the
codeword's own seed and checked as at level 1: the CRC over the user data and
the first 12 tag bytes, then the tag's LPN and codeword index against the
request. A data codeword that passes both is delivered even without a zero
syndrome. A parity codeword is delivered only on a zero syndrome. The outcomes
are:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Level 2
     - Outcome
   * - Data codeword, converged or at the limit, CRC and tag match
     - The 1 KiB is written to the staging slot and the codeword is
       delivered (``DEC_OK``). ``LEVEL2_SUCCESSES`` counts it, and its
       superblock is flagged for refresh.
   * - Data codeword, converged, CRC or tag mismatch
     - Failure (``DEC_CRC`` or ``DEC_TAG``). Nothing of the codeword is
       written to the staging slot.
   * - Data codeword at the limit, CRC or tag mismatch
     - Failure (``DEC_FAIL``)
   * - Parity codeword converged
     - Delivered (``DEC_OK``)
   * - Parity codeword at the limit
     - Failure (``DEC_FAIL``)
   * - ``STEP_ENABLE`` bit 0 clear
     - No decode, the next enabled step follows

``LEVEL2_ATTEMPTS`` counts every decode of a request's first read that
starts. A failure goes on to the next enabled step. When no step is left, the
read returns UNCORRECTABLE, the uncorrectable event pulses, and the
superblock is flagged for refresh as well. The result then carries the status
of the last decode, or ``DEC_FAIL`` when the last step ended without one.

Read-level sweep
~~~~~~~~~~~~~~~~

The sweep runs when ``STEP_ENABLE`` bit 1 is set and level 2 has failed or
was passed over. It takes ``N`` from ``SWEEP_OFFSETS`` as it starts, where 0
or a value above 16 means 16. The codeword is read ``N`` times, at offset
steps 0, 1 and so on up to ``N - 1`` on the level of its page, in that order.
Every read is a recovery read of the one codeword with ``raw_only`` set and
with ``offset_valid`` set and ``offset`` the step (Read offsets section). The
context queues all ``N`` reads as the sweep starts, one per cycle on the
recovery read port, and the die scheduler serves the recovery reads of a die
in the order they were queued. The rows of each read are folded into the
histogram as they arrive, so the sweep waits for no decision of its own
between two reads.

Bin ``k`` of the histogram, for ``k`` from 0 to ``N - 2``, is the number of
the 9,216 raw bits that differ between the reads at steps ``k`` and ``k + 1``.
The bins are filtered with the taps [1 2 1], and the edge bins are repeated:

``f[k] = h[k - 1] + 2 * h[k] + h[k + 1]``, with ``h[-1] = h[0]`` and
``h[N - 1] = h[N - 2]``

The valley is the bin with the lowest ``f[k]``, the lowest ``k`` among equal
values. The calibrated step is ``k + 1`` of the valley, or 0 when ``N`` is 1.
You must choose ``SWEEP_OFFSETS`` and the offset entries of the channel table
so that the steps stay between the two cell states that the page's level
separates. Beyond either state the bins are empty, and the valley is then
found at the edge of the window.

The codeword is then read once more at the calibrated step. Level 2 decodes
that read with the hard LLR entries and at most ``MS_HARD_MAX_ITER``
iterations, and its outcome is judged as in the Level 2 table. Level 1 does
not run on it, because the min-sum decoder is the stronger one on the same
bits. A sweep therefore costs ``N + 1`` reads and one level-2 decode. A
codeword that passes is delivered, ``SWEEP_SUCCESSES`` counts it, and its
superblock is flagged for refresh. ``SWEEP_ATTEMPTS`` counts every sweep that
starts.

Soft re-read
~~~~~~~~~~~~

The soft re-read runs when ``STEP_ENABLE`` bit 2 is set and the enabled steps
before it have failed. It reads at the calibrated step ``c``, which is 0 when
the sweep is disabled or ended before it found its valley. The hard read is
the sweep's re-read at ``c`` when that read has arrived, and otherwise a read
at ``c`` that the soft re-read issues first. Two strobe reads follow, the lower
at step ``max(c - 1, 0)`` and then the upper at step ``min(c + 1, 15)``. They
are recovery reads with an offset, as in the sweep.

Position ``i`` of the codeword takes LLR table entry ``4 * hard + 2 * lower +
upper``, formed from its bits in the three reads. The codeword is decoded at
level 3 with at most ``MS_SOFT_MAX_ITER`` iterations and the offset
``MS_OFFSET``, and the outcome is judged as in the Level 2 table. The step
costs two reads, or three when it issues its own hard read, and one level-3
decode. ``SOFT_ATTEMPTS`` counts every soft re-read that starts and
``SOFT_SUCCESSES`` every codeword it delivers.

Recovery reads
~~~~~~~~~~~~~~

Each recovery read moves one codeword from a page read on its die and is
queued with the host reads of that die. A read at a step that the die's level
already has is not preceded by a set features (Read offsets section). The
worst case of a step is its reads, each a page read and one codeword of data
out, plus one decode of at most 20 iterations.

Each context runs its own steps, so the reads of different contexts wait on
their dies at the same time. A context has at most one read in flight outside
the sweep, and at most ``N`` during it.

A recovery read that fails by a die timeout is not retried. It ends the step
that issued it as a failure, and the next enabled step follows. When a sweep
read fails in this way, the sweep's other reads are still sent, and the step
ends once every one of them has returned or failed. Their rows are dropped. A
fresh read that fails in this way counts as a level-2 failure without a
decode. A host or GC read that fails by a die timeout is queued like a
level-1 failure that found no free context, so it starts the ladder with a
fresh read once a context is free. A rebuild peer read that fails by a die timeout, a level-2
re-read of a peer included, is passed to the rebuild as a peer that failed.
It is not read again, so the rebuild fails (Stripe rebuild below).

Stripe rebuild
~~~~~~~~~~~~~~

The rebuild recovers a data codeword from the other members of its stripe.
It starts for a recovery context when every enabled step before it has
failed and ``STEP_ENABLE`` bit 3 is set. The stripe is the wordline
``page / 3`` of superblock ``block`` of the request's PPA, and its record
gives the members, the parity die and the members that were XORed out after
a program failure (Program failure section).

The peers of a closed stripe are its members other than the failed die and
the XORed-out members (open stripes are described below). They are the dies that hold data or parity at the same
codeword position, that is the same block, page, plane, slot and codeword
index with the peer's die number. For each peer, in ascending die number,
one recovery read is queued with the host reads of its die, with the parity
flag set for the parity die. The reads of one rebuild are queued one after
another without waiting for their results. A program or erase that is busy
on a peer's die is suspended for the read as for any other read.

Each peer read is decoded at level 1. Its LPN is unknown, so the tag is not
checked. A data codeword is accepted when its CRC matches, and a parity
codeword when its syndrome is zero. A peer that fails level 1 is read again
into the rebuild's recovery context and decoded at level 2 with the same
rule. These level-2 re-reads run one at a time, each after the result of the
one before.

The rebuilt information is the XOR of the de-randomized information of every
accepted peer (8,320 bits, user data and tag). A peer that was XORed out
counts as zero, which is why it is not read. The result is checked as for
any decode: the CRC over the user data and the first 12 tag bytes against
tag bytes 12 to 15, then the tag's LPN and codeword index against the
request. A GC read does not know its LPN, so its rebuilt codeword is checked
on the CRC and the codeword index only, as at level 1, and GC takes the LPN
from the rebuilt tag.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Rebuild
     - Outcome
   * - Every peer accepted, CRC and tag match
     - The 1 KiB is written to the staging slot and the codeword is
       delivered (``DEC_OK``) with the rebuilt tag. ``REBUILD_SUCCESSES``
       counts it.
   * - Every peer accepted, CRC mismatch
     - Failure (``DEC_CRC``)
   * - Every peer accepted, CRC match, LPN or codeword index mismatch
     - Failure (``DEC_TAG``)
   * - A peer fails level 1 and level 2, or a peer read fails by a die
       timeout
     - Failure (``DEC_FAIL``). No further peer read is queued. The result is
       sent once every peer read already queued has returned.
   * - The stripe has no parity, the failed die is not a member, is the
       parity die or was XORed out, or a closed stripe's wordline is not
       written
     - Failure (``DEC_FAIL``) without a peer read
   * - Open stripe whose peers have not all passed their programs after
       ``REBUILD_WAIT`` cycles
     - Failure (``DEC_FAIL``) without a peer read
   * - ``STEP_ENABLE`` bit 3 clear
     - No rebuild, the read fails after the earlier steps

Nothing is written to the staging slot on a failure, which makes the read
return UNCORRECTABLE. ``REBUILD_ATTEMPTS`` counts every rebuild that starts,
including those that fail without a peer read. The recovery context is
freed after the result has been passed to the staging buffer.

A rebuild queues at most ``members - 1`` level-1 reads and one level-2
re-read for each peer that fails level 1. Rebuilds of different contexts run
at the same time and share the recovery-read port with the other recovery
steps.

Open stripes
~~~~~~~~~~~~

A stripe is open from the time its first slot is allocated until its parity
program has finished. Its parity die holds nothing at the codeword's position
yet, so the rebuild takes the parity term from the stream accumulator that the
stripe record names (``stream`` and ``acc``). For each of the 96 codeword
positions of a die wordline, the accumulator entry holds the XOR of the
de-randomized information of every data codeword encoded there so far, the
stripe it belongs to (block and first page of the wordline) and the dies it
contains. The XOR-out pass of a die removes the die from the entry again.

An open stripe is rebuilt when both of these hold:

* the stripe has parity, and the failed die is a data member that is not the
  parity die and was not XORed out,
* the accumulator entry at the codeword's position still belongs to the stripe
  and contains the failed die.

The rebuild works from a copy of the entry: its sum, its tag sum and the dies
it contains, taken in one read. The copy is taken only when every die it
contains, other than the failed die, has passed its program of the wordline
(``programmed`` in the stripe record), so that none of them is in data in, in
its program or in an XOR-out pass. A page of a wordline whose program has not
finished cannot be read, because a suspended program leaves its own wordline
unreadable. While any die of the entry has not passed, the rebuild holds its
context and reads the stripe record and the entry again every 512 cycles. The
wait cannot hold up the programs it waits for, because every die in the entry
has already been encoded and its program needs nothing from recovery.

The peers are exactly the dies of the copy other than the failed die. No other
member is read, and the parity die is never read. The rebuilt information is
the copy's sum XORed with the de-randomized information of every peer, and the
peers are read, decoded and accepted as for a closed stripe. A rebuild with no
peer delivers the copy's sum alone.

A member that fails its program during the wait is XORed out of the entry by
its XOR-out pass, which removes its die and its information together. The
rebuild then copies the entry without that die once the pass has reached the
codeword's position.

From the stripe query until the copy is taken, the entry is held: the encoder
does not start a new stripe on it. The allocator starts the next stripe on an
accumulator only after the parity program of the stripe before, so the hold
matters only once the stripe has closed. When the encoder waits on a held
entry, every waiting rebuild looks at its stripe again at once instead of at
its next 512-cycle retry. A stripe that has closed is rebuilt as a closed
stripe, and its entry is released. An entry read that no longer shows the
stripe or the failed die makes the rebuild wait and ask for the stripe record
again, because the stripe has closed in the meantime.

A rebuild that has waited ``REBUILD_WAIT`` cycles from its first wait fails
with ``DEC_FAIL`` like a rebuild whose peer read timed out. It reads no peer,
releases its entry and frees its context. The wait is counted in 512-cycle
retry periods, so the failure comes between ``REBUILD_WAIT`` and
``REBUILD_WAIT + 1,024`` cycles after the first wait. The reset value of
3,145,728 cycles (about 5.2 ms) covers the data in of one program (about
28,000 cycles), ``TIMEOUT_PROG`` at its reset value, which bounds the
program's own time in the array because its timer stops while it is
suspended, and ``SUSPEND_BUDGET`` suspensions at reset (8), each with a 15 us
suspend latency and four 50 us page reads with one codeword of data out each.

The encoder reads the entry between two codewords, so the sum and the dies of
a copy always agree. The read holds the encoder's intake for 33 cycles once
the codeword in progress has reached the accumulator. A rebuild that waits is
counted once in ``REBUILD_ATTEMPTS``.

Errors and events
-----------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 10 20

   * - Event
     - Outcome
     - Bit
     - Response
   * - AXI error on the data port, write data fetch
     - Slot programmed as padding, no map update
     - 0 (bus error)
     - WRITE BUS_ERROR
   * - AXI error on the data port, read data return
     - None beyond the response. Each failed burst pulses bit 0 once, so one
       READ can count up to four.
     - 0 (bus error)
     - READ BUS_ERROR
   * - Exit CRC mismatch
     - AXI write of that codeword suppressed
     - 1 (exit CRC)
     - READ DATA_INTEGRITY
   * - Every recovery step fails
     - Superblock flagged for refresh
     - 2 (uncorrectable)
     - READ UNCORRECTABLE
   * - Die timeout
     - Die reset, operation fails, die set in the pending row
     - 3 (die timeout)
     - None
   * - Erase failure
     - Die set bad in the superblock's new frozen row
     - 4 (erase fail)
     - None
   * - Program failure
     - Grown defect, data written again
     - 5 (program fail)
     - None (writes return OK)
   * - AXI error on the map port
     - Intake stops until reset, commands in flight get no response
     - 6 (map fatal)
     - None

Each event is a one-cycle pulse inside the block. It increments the event's
counter, sets its bit in ``INT_STATUS`` and writes an error log entry.

A codeword that a recovery step delivers is not an event. Recovery steps and
their deliveries are counted in the recovery counters instead (Event
counters section). A codeword that fails every enabled step is reported as
uncorrectable (bit 2) when its read returns. A GC slot with such a codeword
is reported once, when GC counts the slot as failed. When a host read reports
its own uncorrectable event in that cycle, the GC event follows in the next
free cycle, so neither is lost.

Reset and initialization
------------------------

There is one clock domain and therefore one reset. Asserting ``rst_n``
discards all volatile state at once: commands in flight get no response, every
valid and ready output goes low, the map cache content is lost, and AXI and
PHY activity stops. The AXI subordinates must be reset together with the
block, because the block does not wait for outstanding responses. Hold
``rst_n`` low for at least 8 cycles (``PHY_RX_LATENCY_MAX``), so that every
data-out word requested before the reset arrives while it is low. Map lines
that were dirty in the cache are lost, so acknowledged writes and trims whose
map entries were not yet written back are not in the DRAM map after a reset.

After ``rst_n`` rises, the block starts two cycles later, and APB accesses
complete from then on (an access in the first cycles waits with ``pready``
low). The block first clears its map tags, count tables and superblock table
by walking them, with ``cmd_req_ready`` low. ``STATUS.READY`` rises at most
``max(map_sets, blocks) + 128`` cycles after ``rst_n`` rises (8,320 at full
size, 192 at CI size). After the walk the block is in this state:

* every register has its reset value, and every table window entry is zero,
  except the LLR table (Level 2 section),
* every superblock is FREE with zero counts and an empty bad-die row, and the
  free pool holds them in ascending order,
* the sequence number is zero,
* every die is being reset (PHY section).

A drive that holds data needs firmware to restore it before intake is
enabled. Wait for ``STATUS.READY``, program the registers, and then write
through the table window, before setting ``CTRL.INTAKE_ENABLE``:

1. the channel table and the LLR table,
2. the frozen and pending bad-die rows of every superblock,
3. the grown-defect table,
4. the state and ``WRITTEN`` count of every superblock that is not FREE (a
   superblock that was OPEN is restored as CLOSED, with ``WRITTEN`` the
   number of leading wordlines programmed on every member die),
5. the valid, erase and read counts of every superblock, which must equal the
   population of the DRAM map,
6. the sequence number, at least one more than the largest on the media.

Superblock states may be written only between reset and the first time
intake is enabled. Every state write counts in ``STATUS.FREE_COUNT`` one cycle
after it reaches the table, so a ``STATUS`` read whose setup phase starts at
least two cycles after the access phase of the ``TBL_CMD`` write returns the
number of FREE entries, and GC compares that number with its watermarks. The
free pool itself is rebuilt from the state table after each state write, which
takes about ``blocks`` cycles, and no superblock is taken until the rebuild
ends. The DRAM map is firmware's to keep across a reset. Slots
of a restored superblock at or beyond its ``WRITTEN`` count are never read by
GC, so firmware must rewrite or trim the LPNs that map there.

Register map
------------

Registers are 32 bits wide on the APB4 port. Accesses take no wait states after
reset. ``pstrb`` selects the bytes written, and ``pprot`` is ignored.
``paddr[1:0]`` are ignored. An access to an address not listed returns
``pslverr`` with read data zero and writes nothing. Writes to read-only fields
are ignored without an error. Reserved bits read zero. Access types: RW read
and write, RO read only, W1C write 1 to clear, WO write only (reads zero), W1P
write 1 for a one-cycle pulse.

Summary
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 26 62

   * - Offset
     - Name
     - Purpose
   * - 0x000
     - ``ID``
     - Block identifier
   * - 0x004
     - ``GEOMETRY0``
     - Configuration, read only
   * - 0x008
     - ``GEOMETRY1``
     - Configuration, read only
   * - 0x010
     - ``CTRL``
     - Intake and suspend enables
   * - 0x014
     - ``STATUS``
     - Ready, clean walk, fatal, free count
   * - 0x018
     - ``COMMAND``
     - Start a map clean walk
   * - 0x020
     - ``CYCLE_LO``
     - Cycle counter, low word
   * - 0x024
     - ``CYCLE_HI``
     - Cycle counter, high word
   * - 0x040
     - ``LPN_CAPACITY``
     - Number of LPNs
   * - 0x044
     - ``MAP_BASE_LO``
     - Map base address, low word
   * - 0x048
     - ``MAP_BASE_HI``
     - Map base address, high word
   * - 0x04C
     - ``FILL_TIMEOUT``
     - Padding timeout of a partly filled die wordline
   * - 0x060
     - ``GC_WATERMARK``
     - GC start and stop free counts
   * - 0x064
     - ``HOST_WATERMARK``
     - Host stall and GC reserve free counts
   * - 0x068
     - ``GC_POLICY``
     - Wear-leveling weight
   * - 0x06C
     - ``READ_DISTURB_LIMIT``
     - Reads of a superblock before refresh
   * - 0x070
     - ``REFRESH_ERRORS``
     - Corrected bits of a codeword that flag refresh
   * - 0x074
     - ``GC_STATUS``
     - GC state and current victim
   * - 0x078
     - ``GC_COUNT``
     - Victims erased and parked
   * - 0x080
     - ``TIMEOUT_READ``
     - Die timeout of a page read
   * - 0x084
     - ``TIMEOUT_PROG``
     - Die timeout of a program
   * - 0x088
     - ``TIMEOUT_ERASE``
     - Die timeout of an erase
   * - 0x08C
     - ``TIMEOUT_RESET``
     - Die timeout of a reset
   * - 0x090
     - ``RESUME_WINDOW``
     - Minimum run time between suspends
   * - 0x094
     - ``SUSPEND_BUDGET``
     - Suspends per operation
   * - 0x098
     - ``AGE_LIMIT``
     - Wait after which a GC read, program or erase goes ahead of reads
   * - 0x0A0
     - ``ONFI_TIMING0``
     - ONFI gaps
   * - 0x0A4
     - ``ONFI_TIMING1``
     - ONFI gaps
   * - 0x0C0
     - ``STAGE_MIN``
     - Staging slots guaranteed per class
   * - 0x0C4
     - ``DECODE``
     - Iteration limits
   * - 0x0C8
     - ``RECOVERY``
     - Recovery steps
   * - 0x0CC
     - ``REBUILD_WAIT``
     - Longest wait of an open-stripe rebuild for peer programs
   * - 0x100
     - ``TBL_CTRL``
     - Table window: table and auto-increment
   * - 0x104
     - ``TBL_INDEX``
     - Table window: entry index
   * - 0x108
     - ``TBL_DATA_LO``
     - Table window: data bits 31:0
   * - 0x10C
     - ``TBL_DATA_HI``
     - Table window: data bits 63:32
   * - 0x110
     - ``TBL_CMD``
     - Table window: write or read the entry
   * - 0x114
     - ``TBL_STATUS``
     - Table window: busy and timeout
   * - 0x200 to 0x218
     - ``EVENT_COUNT[0..6]``
     - Event counters
   * - 0x240
     - ``LEVEL2_ATTEMPTS``
     - Level-2 decodes started
   * - 0x244
     - ``LEVEL2_SUCCESSES``
     - Codewords delivered by level 2
   * - 0x248
     - ``SWEEP_ATTEMPTS``
     - Read-level sweeps started
   * - 0x24C
     - ``SWEEP_SUCCESSES``
     - Codewords delivered by the sweep
   * - 0x250
     - ``SOFT_ATTEMPTS``
     - Soft re-reads started
   * - 0x254
     - ``SOFT_SUCCESSES``
     - Codewords delivered by the soft re-read
   * - 0x258
     - ``REBUILD_ATTEMPTS``
     - Stripe rebuilds started
   * - 0x25C
     - ``REBUILD_SUCCESSES``
     - Codewords delivered by the stripe rebuild
   * - 0x300
     - ``INT_STATUS``
     - Interrupt status
   * - 0x304
     - ``INT_ENABLE``
     - Interrupt enable
   * - 0x400
     - ``LOG_STATUS``
     - Error log fill and overflow
   * - 0x404
     - ``LOG_EVENTS``
     - Oldest log entry, events
   * - 0x408
     - ``LOG_TIME_LO``
     - Oldest log entry, cycle low word
   * - 0x40C
     - ``LOG_TIME_HI``
     - Oldest log entry, cycle high bits
   * - 0x410
     - ``LOG_POP``
     - Remove the oldest log entry

Registers
~~~~~~~~~

Reset values are given in hexadecimal. Timer and timeout fields count core
cycles unless noted.

.. list-table::
   :header-rows: 1
   :widths: 20 12 22 8 12 26

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``ID``
     - 31:0
     - ``ID``
     - RO
     - 414E4601
     - Block identifier and version 1
   * - ``GEOMETRY0``
     - 3:0
     - ``CHANNELS``
     - RO
     - config
     - ``channels``
   * - 
     - 7:4
     - ``CES``
     - RO
     - config
     - ``ces``
   * - 
     - 11:8
     - ``PLANES``
     - RO
     - config
     - ``planes``
   * - 
     - 15:12
     - ``RECOV_CONTEXTS``
     - RO
     - config
     - ``recov_contexts``
   * - 
     - 31:16
     - ``BLOCKS``
     - RO
     - config
     - ``blocks``
   * - ``GEOMETRY1``
     - 15:0
     - ``WORDLINES``
     - RO
     - config
     - ``wordlines``
   * - 
     - 31:16
     - ``MAP_SETS``
     - RO
     - config
     - ``map_sets``
   * - ``CTRL``
     - 0
     - ``INTAKE_ENABLE``
     - RW
     - 0
     - Accept commands
   * - 
     - 1
     - ``SUSPEND_ENABLE``
     - RW
     - 1
     - Allow program and erase suspend
   * - ``STATUS``
     - 0
     - ``READY``
     - RO
     - 0
     - Initialization walk finished
   * - 
     - 1
     - ``CLEAN_BUSY``
     - RO
     - 0
     - Map clean walk running
   * - 
     - 2
     - ``FATAL``
     - RO
     - 0
     - Map bus error seen, intake stopped until reset
   * - 
     - 28:16
     - ``FREE_COUNT``
     - RO
     - 0
     - Superblocks in the FREE state
   * - ``COMMAND``
     - 0
     - ``MAP_CLEAN``
     - W1P
     - 0
     - Start a clean walk. Ignored while ``CLEAN_BUSY`` is 1 or ``READY``
       is 0.
   * - ``CYCLE_LO``
     - 31:0
     - ``CYCLE``
     - RO
     - 0
     - Cycles since reset, bits 31:0. A read latches bits 47:32 into
       ``CYCLE_HI``.
   * - ``CYCLE_HI``
     - 15:0
     - ``CYCLE``
     - RO
     - 0
     - Bits 47:32 latched by the last read of ``CYCLE_LO``
   * - ``LPN_CAPACITY``
     - 31:0
     - ``LPNS``
     - RW
     - 0
     - LPNs at or above this value are INVALID
   * - ``MAP_BASE_LO``
     - 31:4
     - ``BASE``
     - RW
     - 0
     - Map base address bits 31:4. Bits 3:0 read zero.
   * - ``MAP_BASE_HI``
     - 31:0
     - ``BASE``
     - RW
     - 0
     - Map base address bits 63:32
   * - ``FILL_TIMEOUT``
     - 23:0
     - ``CYCLES``
     - RW
     - 0927C0
     - Pad a partly filled die wordline this long after its first slot.
       Must be nonzero.
   * - ``GC_WATERMARK``
     - 11:0
     - ``GC_START``
     - RW
     - 004
     - GC runs while the free count is at or below this
   * - 
     - 27:16
     - ``GC_STOP``
     - RW
     - 006
     - GC stops when the free count reaches this
   * - ``HOST_WATERMARK``
     - 11:0
     - ``HOST_STALL``
     - RW
     - 002
     - Host stream takes a superblock only above this free count
   * - 
     - 27:16
     - ``GC_RESERVED``
     - RW
     - 001
     - Superblocks that only the GC stream may take
   * - ``GC_POLICY``
     - 7:0
     - ``WEAR_WEIGHT``
     - RW
     - 01
     - Weight of the erase count in the victim score
   * - ``READ_DISTURB_LIMIT``
     - 23:0
     - ``READS``
     - RW
     - 0F4240
     - Read count that flags a superblock for refresh
   * - ``REFRESH_ERRORS``
     - 13:0
     - ``BITS``
     - RW
     - 0060
     - Corrected bits in one level-1 codeword that flag refresh. At 0, no
       codeword flags refresh for its corrected bits.
   * - ``GC_STATUS``
     - 11:0
     - ``VICTIM``
     - RO
     - 000
     - Superblock number of the current or last victim
   * - 
     - 14:12
     - ``STATE``
     - RO
     - 0
     - GC state (Garbage collection, Status)
   * - 
     - 16
     - ``RUNNING``
     - RO
     - 0
     - GC started at ``GC_START`` and has not yet reached ``GC_STOP``
   * - ``GC_COUNT``
     - 15:0
     - ``ERASED``
     - RO
     - 0000
     - Victims erased since reset, saturating at FFFF
   * - 
     - 31:16
     - ``PARKED``
     - RO
     - 0000
     - Victims parked since reset, saturating at FFFF
   * - ``TIMEOUT_READ``
     - 23:0
     - ``CYCLES``
     - RW
     - 01D4C0
     - Page read timeout
   * - ``TIMEOUT_PROG``
     - 23:0
     - ``CYCLES``
     - RW
     - 1B7740
     - Program timeout
   * - ``TIMEOUT_ERASE``
     - 23:0
     - ``CYCLES``
     - RW
     - B71B00
     - Erase timeout
   * - ``TIMEOUT_RESET``
     - 23:0
     - ``CYCLES``
     - RW
     - 0927C0
     - Die reset timeout
   * - ``RESUME_WINDOW``
     - 23:0
     - ``CYCLES``
     - RW
     - 00EA60
     - Minimum run time after a resume or start before a suspend
   * - ``SUSPEND_BUDGET``
     - 7:0
     - ``SUSPENDS``
     - RW
     - 08
     - Suspends allowed per program or erase
   * - ``AGE_LIMIT``
     - 23:0
     - ``CYCLES``
     - RW
     - 124F80
     - Queue wait after which a GC read, program or erase goes first
   * - ``ONFI_TIMING0``
     - 7:0
     - ``T_WB``
     - RW
     - 3C
     - See PHY timing
   * - 
     - 15:8
     - ``T_WHR``
     - RW
     - 30
     - 
   * - 
     - 23:16
     - ``T_ADL``
     - RW
     - 5A
     - 
   * - 
     - 31:24
     - ``T_CCS``
     - RW
     - B4
     - 
   * - ``ONFI_TIMING1``
     - 7:0
     - ``T_RHW``
     - RW
     - 3C
     - 
   * - 
     - 15:8
     - ``T_RR``
     - RW
     - 0C
     - 
   * - 
     - 23:16
     - ``T_FEAT``
     - RW
     - 4B
     - In units of 8 cycles
   * - ``STAGE_MIN``
     - 6:0
     - ``HOST_READ``
     - RW
     - 10
     - Staging slots guaranteed to host reads
   * - 
     - 14:8
     - ``HOST_WRITE``
     - RW
     - 10
     - Staging slots guaranteed to host writes
   * - 
     - 22:16
     - ``GC``
     - RW
     - 18
     - Staging slots guaranteed to GC
   * - 
     - 30:24
     - ``RECOV``
     - RW
     - 08
     - Staging slots guaranteed to recovery
   * - ``DECODE``
     - 4:0
     - ``BF_MAX_ITER``
     - RW
     - 10
     - Level-1 iteration limit, 0 or a value above 16 meaning 16
   * - 
     - 12:8
     - ``MS_HARD_MAX_ITER``
     - RW
     - 14
     - Level-2 iteration limit, 1 to 20
   * - 
     - 20:16
     - ``MS_SOFT_MAX_ITER``
     - RW
     - 14
     - Level-3 iteration limit, 1 to 20
   * - 
     - 26:24
     - ``MS_OFFSET``
     - RW
     - 1
     - Offset subtracted from the check-message magnitude of the level-2 and
       level-3 decoder, in LLR units
   * - ``RECOVERY``
     - 3:0
     - ``STEP_ENABLE``
     - RW
     - F
     - Bit 0 level 2, bit 1 sweep, bit 2 soft re-read, bit 3 rebuild
   * - 
     - 12:8
     - ``SWEEP_OFFSETS``
     - RW
     - 10
     - Offset steps read by the sweep, 1 to 16, 0 or a value above 16
       meaning 16
   * - ``REBUILD_WAIT``
     - 23:0
     - ``CYCLES``
     - RW
     - 300000
     - Wait of an open-stripe rebuild for its peers' programs after which it
       fails (Open stripes)

The reset values of the timers assume full-size array times. The
``ONFI_TIMING`` reset values are 100 ns for ``T_WB`` and ``T_RHW``, 80 ns for
``T_WHR``, 150 ns for ``T_ADL``, 300 ns for ``T_CCS``, 20 ns for ``T_RR`` and
1 us for ``T_FEAT`` at 600 MHz. The block reads every policy register
continuously, so a new value applies to operations that start after the
write. Firmware should change the watermarks, budgets and timers only while
intake is disabled.

Table window
~~~~~~~~~~~~

Tables too large for registers are reached through a window. Set
``TBL_CTRL.TABLE`` and ``TBL_INDEX``, and for a write ``TBL_DATA_LO`` and
``TBL_DATA_HI``, then write ``TBL_CMD``. A write command reaches the table
owner one cycle after the APB access and is complete when the access ends. A
read command sets ``TBL_STATUS.BUSY`` until the owner answers, and the answer
is placed in ``TBL_DATA_LO`` and ``TBL_DATA_HI``. If no answer comes within
64 cycles, ``BUSY`` clears, ``TBL_STATUS.TIMEOUT`` is set, and the data
registers keep their value. With ``TBL_CTRL.AUTO_INC`` set, ``TBL_INDEX``
increments after every write command and after every read answer. A command
while ``BUSY`` is 1, or while ``STATUS.READY`` is 0, returns ``pslverr`` and
does nothing.

.. list-table::
   :header-rows: 1
   :widths: 20 12 16 10 10 32

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``TBL_CTRL``
     - 3:0
     - ``TABLE``
     - RW
     - 0
     - Table number
   * - 
     - 8
     - ``AUTO_INC``
     - RW
     - 0
     - Increment the index after each command
   * - ``TBL_INDEX``
     - 15:0
     - ``INDEX``
     - RW
     - 0
     - Entry
   * - ``TBL_DATA_LO``
     - 31:0
     - ``DATA``
     - RW
     - 0
     - Entry bits 31:0
   * - ``TBL_DATA_HI``
     - 31:0
     - ``DATA``
     - RW
     - 0
     - Entry bits 63:32
   * - ``TBL_CMD``
     - 0
     - ``WRITE``
     - W1P
     - 0
     - Write the entry
   * - 
     - 1
     - ``READ``
     - W1P
     - 0
     - Read the entry, ignored when ``WRITE`` is also set
   * - ``TBL_STATUS``
     - 0
     - ``BUSY``
     - RO
     - 0
     - Read in progress
   * - 
     - 1
     - ``TIMEOUT``
     - W1C
     - 0
     - A read got no answer

.. list-table::
   :header-rows: 1
   :widths: 6 14 10 22 48

   * - Table
     - Name
     - Owner
     - Index
     - Entry
   * - 0
     - ``BAD_DIE``
     - anf_alloc
     - Bits 11:0 superblock, bit 12 selects the pending row (1) or the
       frozen row (0)
     - Bit ``d`` set when die ``d`` is bad
   * - 1
     - ``SB_STATE``
     - anf_alloc
     - Superblock
     - Bits 1:0 state (0 FREE, 1 OPEN, 2 CLOSED, 3 RETIRED), bit 2 stream of
       an OPEN superblock (0 host, 1 GC), bits 25:16 ``WRITTEN``, the number
       of wordlines holding data
   * - 2
     - ``SEQ``
     - anf_enc
     - 0
     - Bits 61:0 the next sequence number
   * - 3
     - ``CHAN_OP``
     - anf_chan
     - 0 to 63
     - Bits 7:0, listed below
   * - 4
     - ``VALID_CNT``
     - anf_gc
     - Superblock
     - Bits 23:0 valid slots
   * - 5
     - ``ERASE_CNT``
     - anf_gc
     - Superblock
     - Bits 15:0 erases
   * - 6
     - ``READ_CNT``
     - anf_gc
     - Superblock
     - Bits 23:0 reads since erase, bit 32 flagged for refresh, bit 33
       parked
   * - 7
     - ``LLR``
     - anf_recov
     - 0 to 9
     - Bits 5:0, a signed LLR, positive for a 0 bit. Entries 0 to 7 are the
       soft table, indexed by {hard bit, bit at the lower strobe, bit at the
       upper strobe}. Entries 8 and 9 are the hard table for a read 0 and a
       read 1. Index 10 and above reads zero.
   * - 8
     - ``GROWN``
     - anf_alloc
     - 0 to 63
     - Bit 63 valid, bits 11:0 superblock, bits 21:16 die, bits 41:32 first
       wordline XORed out, bits 57:48 first wordline of a stripe without the
       die

An owner that is not built yet does not answer, and a read of its table ends
in ``TIMEOUT``. Writes to a table that is not built are ignored. The block
keeps a copy of the channel table for reads, so anf_chan only takes writes,
and a write to an index of 64 or above is ignored.
The grown-defect table frees the entries of a superblock at its erase. When
it is full, a further program failure closes the superblock after its open
stripes, those stripes have no parity, the die is set in the pending row, and
``INT_STATUS.GROWN_FULL`` is set (Program failure section). When you see
``GROWN_FULL``, read the ``GROWN`` table to find the superblocks that hold
its entries, and keep GC running (``CTRL.INTAKE_ENABLE`` at 1), because
entries are freed only when GC erases those superblocks. You must not clear
an entry through the window to make room, because the stripe records and the
rebuild rely on its XOR-out range. Until entries are free, every program
failure closes its superblock early.

Channel table
~~~~~~~~~~~~~

Every entry is one byte in bits 7:0, zero after reset, and bits 31:8 read
zero. Firmware must load the opcodes before it enables intake.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Entry
     - Content
   * - 0, 1, 2
     - Page prefix opcode of the lower, middle and upper page (00h sends no
       prefix)
   * - 3, 4
     - Program suspend and program resume opcodes
   * - 5, 6
     - Erase suspend and erase resume opcodes
   * - 7
     - Confirm opcode after plane 1 of the lower and middle pages of a program
   * - 8, 9, 10
     - Read-offset feature address of the lower, middle and upper page
   * - 11
     - Feature data that restores the default read level
   * - 12 to 15
     - Reserved
   * - ``16 + 16 * level + step``
     - Feature data of offset step 0 to 15 for level 0 to 2 (entries 16 to
       63), most negative step first

Event counters
~~~~~~~~~~~~~~

``EVENT_COUNT[i]`` at ``0x200 + 4 * i`` counts pulses of event bit ``i``
(Errors and events table). It saturates at 0xFFFF_FFFF, resets to zero, and a
write of any value clears it.

The recovery counters behave in the same way. They have no interrupt or log
entry.

.. list-table::
   :header-rows: 1
   :widths: 20 12 16 10 10 32

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``LEVEL2_ATTEMPTS``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Level-2 decodes started (Recovery section), cleared by a write
   * - ``LEVEL2_SUCCESSES``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Codewords that level 2 delivered, cleared by a write
   * - ``SWEEP_ATTEMPTS``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Read-level sweeps started, cleared by a write
   * - ``SWEEP_SUCCESSES``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Codewords that the sweep delivered, cleared by a write
   * - ``SOFT_ATTEMPTS``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Soft re-reads started, cleared by a write
   * - ``SOFT_SUCCESSES``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Codewords that the soft re-read delivered, cleared by a write
   * - ``REBUILD_ATTEMPTS``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Stripe rebuilds started, cleared by a write
   * - ``REBUILD_SUCCESSES``
     - 31:0
     - ``COUNT``
     - RO
     - 0
     - Codewords that the stripe rebuild delivered, cleared by a write

Interrupts
~~~~~~~~~~

``irq`` is high while any bit is set in both ``INT_STATUS`` and
``INT_ENABLE``.

.. list-table::
   :header-rows: 1
   :widths: 20 12 20 10 10 28

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``INT_STATUS``
     - 6:0
     - ``EVENTS``
     - W1C
     - 0
     - Set by a pulse of the event bit
   * - 
     - 8
     - ``CLEAN_DONE``
     - W1C
     - 0
     - Set when a clean walk finishes
   * - 
     - 9
     - ``READY``
     - W1C
     - 0
     - Set when ``STATUS.READY`` rises
   * - 
     - 10
     - ``GROWN_FULL``
     - W1C
     - 0
     - Set when a program failure finds the grown-defect table full
   * - ``INT_ENABLE``
     - 10:0
     - ``ENABLE``
     - RW
     - 0
     - Enable of the ``INT_STATUS`` bit in the same position

Error log
~~~~~~~~~

The error log holds 32 entries. In every cycle in which any event pulses, one
entry is written with the events of that cycle and the cycle count. When the
log is full, new entries are dropped and ``LOG_STATUS.OVERFLOW`` is set.

.. list-table::
   :header-rows: 1
   :widths: 20 12 16 10 10 32

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``LOG_STATUS``
     - 5:0
     - ``COUNT``
     - RO
     - 0
     - Entries held, 0 to 32
   * - 
     - 8
     - ``OVERFLOW``
     - W1C
     - 0
     - An entry was dropped
   * - ``LOG_EVENTS``
     - 6:0
     - ``EVENTS``
     - RO
     - 0
     - Event bits of the oldest entry, zero when empty
   * - ``LOG_TIME_LO``
     - 31:0
     - ``CYCLE``
     - RO
     - 0
     - Cycle count of the oldest entry, bits 31:0
   * - ``LOG_TIME_HI``
     - 15:0
     - ``CYCLE``
     - RO
     - 0
     - Cycle count of the oldest entry, bits 47:32
   * - ``LOG_POP``
     - 0
     - ``POP``
     - W1P
     - 0
     - Remove the oldest entry. No effect when empty.

Measuring the targets
---------------------

The targets are measured in simulation at the points defined here. The limits
are the requirements' and are never adjusted to results.

.. list-table::
   :header-rows: 1
   :widths: 20 58 22

   * - Figure
     - Measured from, to, and conditions
     - Limit
   * - Command to array read
     - From the cycle a READ is transferred on ``cmd_req``, to the cycle
       ``phy_tx`` of its channel carries the first word of its page read (the
       prefix, or CMD 00h). The LPN's map line is in the map cache, and the
       die and its channel are idle with nothing queued.
     - 40 cycles
   * - Last beat to AXI write
     - From the cycle ``phy_rx_valid`` returns word 287 of a host-read
       codeword, to the first cycle ``m_axi_dat_awvalid`` is high for that
       codeword's burst. Counted for every codeword whose level-1 decode
       converges within 8 iterations, measured on an idle block and inside
       the streaming run below.
     - 200 cycles
   * - Read wait at a die
     - From the cycle a read enters its die queue (its transfer into
       anf_dsched, taken in the testbench by hierarchical reference) to the
       cycle its page read starts on the PHY, less the service time of every
       other read that started on the die in between, except the longest one.
       A read's service time runs from the first word of its page read to its
       last DOUT. The run is a saturating 70/30 mix of 4 KiB reads and writes
       by command count, with GC active, ``SUSPEND_BUDGET`` at 255 so that no
       budget runs out, and reads arriving during program data in.
     - Suspend latency of the die plus ``RESUME_WINDOW`` plus that one read's
       service time
   * - Channel busy
     - For each channel, the share of cycles in which ``phy_tx`` carries a
       DIN or DOUT word, in every whole 100,000-cycle window from the
       channel's first DOUT of a streaming run until the last read of the
       run has entered its die queue. The drain after that, which the
       recovery of the last codewords sets, is reported with its length and
       has no limit. Reads are queued on every die of every channel, the raw
       bit error rate is 0.3%, and the die model's array read takes 30,000
       cycles (50 us), so the ratio of array read to page transfer is that
       of full size.
     - At least 90% on every channel in every window
   * - Decoder accuracy
     - Frame error rate of the fixed-point decoder at level 2 and at level 3
       over 10,000 codewords of random information, at the channel point
       where the floating-point NumPy min-sum model reaches 1% on the same
       channel (decoder channels below). The fixed-point figure comes from the
       bit-exact model after it has matched the RTL on 300 codewords. A frame
       error is a decode that does not converge or converges to another
       codeword.
     - 1.5 times the model's rate

The suspend latency is the die model's, from the suspend opcode to ready/busy
rising. The streaming run also reports the page reads per page moved and the
average level-1 iteration count, which must stay below about 6.8 for the
decoders to keep up with eight channels.

Decoder channels
~~~~~~~~~~~~~~~~

Level 2 is measured on a binary symmetric channel, on which every stored bit
is read inverted with probability ``p``, independently of the others. Level 3
is measured on a threshold-voltage channel. A stored 0 is a cell voltage of
+1 and a stored 1 a voltage of -1, each with Gaussian noise of standard
deviation ``sigma`` that is drawn once when the cell is programmed. A read at
level ``t`` returns 1 for a cell below ``t``. The hard read uses ``t = 0`` and
the two strobe reads ``t = -0.3`` and ``t = +0.3``, so the strobes are one
read-offset step away from the hard read on either side. The hard read then
has a bit error rate of ``Q(1 / sigma)``, and of the soft indices {hard,
lower strobe, upper strobe} only 0, 1, 5 and 7 occur.

The LLR table follows from the channel. A soft entry is the natural log of
the probability of its index for a stored 0 over that for a stored 1, and an
index that cannot occur gets 0. The hard entries 8 and 9 are
``+ln((1 - q) / q)`` and ``-ln((1 - q) / q)``, where ``q`` is ``p`` or
``Q(1 / sigma)``. The table is then scaled to 4 units per natural-log unit,
rounded to the nearest integer and limited to -31 and +31, which gives the
6-bit entries loaded into the block and given to the bit-exact model. The
scale leaves headroom below the decoder's 5-bit message magnitude, because an
entry at 31 saturates the messages from the first layer on. The
floating-point model takes the scaled entries without rounding. Both use an
offset of 2 in the same units (``MS_OFFSET`` = 2) and 20 iterations.

The floating-point model (``dv/models/ldpc_ms_float.py``) runs the layers in
order 0 to 6, each layer reading the posteriors that the layer before wrote,
which is the order the fixed-point decoder computes. It has no saturation and
stops after the first iteration that ends with a zero syndrome.

``make fer`` (``dv/models/fer.py``) finds the channel point of each level by
bisection on 2,000 codewords, runs 10,000 codewords through both models there,
and prints both frame error rates and their ratio. It fails when the ratio
exceeds 1.5 or a model cannot run.

The testbench die model reads through the threshold-voltage channel when it
is given ``sigma``. A read at offset value ``v`` (the signed step that the
channel table's feature data selects) of a level whose block shift is ``s``
steps uses ``t = 0.3 * (v - s)``. Without ``sigma``, each read inverts bits
independently at the die model's raw bit error rate, which grows with the
distance between ``v`` and ``s``.

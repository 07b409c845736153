Overview
========

Arezzo-NFC is the NAND back end of an NVMe SSD controller. One instance owns
eight ONFI NV-DDR3 channels with eight chip enables each, 64 TLC dies in all,
and runs the whole read and write path in hardware: the logical-to-physical
map, allocation with stripe parity, garbage collection, die scheduling with
program and erase suspend, LDPC encoding and three decoding levels, and an
end-to-end CRC on every byte. Your firmware sets policy and loads tables over
APB and is never on the data path. A controller with sixteen channels uses two
instances, and its front end sends each 4 KiB logical page to one of them.

The block runs on one core clock of 600 MHz and one active-low asynchronous
reset. Each channel moves 32 bits per core cycle, which is 2,400 MT/s on the
bus.

Block diagram
-------------

.. code-block:: text

    command req/rsp      APB4          AXI4 map (128)       AXI4 data (256)
          |               |                 |                     |
    +-----v-----+   +-----v----+      +-----v-----+        +------v------+
    | anf_cmdq  |   | anf_regs |      |  anf_map  |        |  anf_stage  |
    +--+-----+--+   +----------+      +--^-----^--+        +--^-------+--+
       |     |       lookup, update      |     |              |       |
       |     +---------------------------+     |           decoded  to encode
       |                                       |              |       |
    +--v--------+   +------------+     +-------+--+     +-----+--+ +--v------+
    | anf_alloc +-->| anf_dsched |<----+  anf_gc  |     | anf_bf | | anf_enc |
    +-----------+   +-----+------+     +----------+     +-^----+-+ +--+------+
                          |                               |    |      |
                    +-----v------+      raw codewords     |  +-v------+--+
                    |  anf_chan  +------------------------+  | anf_recov |
                    |  8 x ONFI  |<---------------------------+ anf_ms    |
                    +-----+------+<-------------+           +-----------+
                          |           codewords to program
                      PHY x 8

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Function
     - Main storage at full size
   * - anf_cmdq
     - Accepts READ, WRITE, TRIM and FLUSH, orders them per LPN with a hazard
       CAM, dispatches and responds
     - 1,024 command slots, 1,024-entry CAM
   * - anf_map
     - Map cache over DRAM, MSHRs, compare-and-swap updates, lookup epochs
     - 8,192 sets x 4 ways of 16-byte lines, 32 MSHRs
   * - anf_alloc
     - Open superblocks of the host and GC streams, stripes, free pool,
       bad-die rows, program, parity and erase jobs
     - Bad-die rows 4,096 x 64, superblock state, grown defects
   * - anf_gc
     - Valid, erase and read counts, victim choice, refresh, relocation,
       erase guard
     - Three 4,096-entry count tables, minimum tree
   * - anf_dsched
     - Per-die queues, reads first with an age limit, suspend and resume,
       multi-plane and cache reads, die timers
     - Operation pool, 64 die contexts
   * - anf_chan
     - Eight ONFI sequencers, timing gaps, firmware opcode and feature table
     - Per-channel FIFOs
   * - anf_enc
     - CRC and tag insertion, randomizer, QC-LDPC encoder, stripe parity
     - Four stripe accumulators
   * - anf_bf
     - Raw codeword pool and two level-1 bit-flipping decoders
     - 24-codeword raw pool
   * - anf_ms
     - Layered offset min-sum decoder for level 2 and level 3
     - Posterior and message memories
   * - anf_recov
     - Escalation ladder, read-level sweep, soft re-read, stripe rebuild
     - Eight recovery contexts
   * - anf_stage
     - Staging SRAM, AXI4 data manager, exit CRC check
     - 2,048 x 1,024-bit single-port SRAM
   * - anf_regs
     - APB4 registers, table windows, counters, error log, interrupt
     - 32-entry error log

Data formats
------------

Every command names one 4 KiB logical page by its 32-bit LPN. On the media a
logical page is a slot of four codewords. Each codeword carries 1,024 user
bytes and a 16-byte tag (LPN, codeword index, write sequence number and a
CRC-32), encoded with the project's own rate-0.903 QC-LDPC code into 1,152
bytes. Sixteen codewords fill one 16 KiB page with its spare area, so a page
holds four slots, and one wordline on both planes (lower, middle and upper
page on each) holds 24 slots. That wordline pair is the program unit of a die.

A physical address (PPA) names block, page, plane, slot and die in 32 bits.
Block and superblock are the same number, because a superblock is the block
of that number on every die and plane. The exact layouts are given in the
interface specification.

Read path
---------

A READ enters a command slot and searches the CAM. If an older write or trim
of the same LPN is still in flight, the read waits for it and then continues.
The map returns the PPA (an unmapped LPN gives 4 KiB of zeros at once), and
the read is queued on its die. The scheduler issues the array read, and when
the die is ready and a host-read staging slot is free, the channel moves the
slot out of the page register. Reads of one page, and of the same page on the
other plane, share one multi-plane array read and one data out.

Each codeword is decoded by a bit-flipping decoder, de-randomized, and checked
against its CRC and its tag LPN. It is written into the staging buffer, read
back, and checked once more before the AXI write leaves the block. The read
completes when all four codewords have been written and acknowledged on AXI.
A codeword that fails level 1 goes to recovery.

Write path
----------

A WRITE is acknowledged only after its page is programmed and its map entry
committed, so your front end must keep the 4 KiB in its data buffer until the
response. The allocator places the write in the open host superblock and,
once a die wordline has all 24 slots (or has been padded after the fill
timeout or a FLUSH), queues a program job on that die. When the program
starts, the staging buffer fetches the slots from the data buffer, the
encoder adds tag and CRC, randomizes, encodes and adds the data into the
stripe parity, and the channel sends the codewords. After the program passes,
the write's map update is made and the response is sent.

A TRIM updates the map to unmapped in the same order as writes. A FLUSH pads
the open die wordlines and responds when every write and trim accepted before
it has responded.

Stripes
-------

A stripe is one wordline across the dies of a superblock that are good in it.
One member holds XOR parity of the others, so a whole die can be rebuilt. The
members and the parity die are derived from the superblock's bad-die row,
which is frozen from its erase until its next erase, and from its grown
defects. A die that fails a program in mid-stripe is XORed out of the parity
and its data is written again elsewhere, and the grown defect applies to later
stripes of the superblock.

Garbage collection
------------------

GC starts when the free superblock count falls to a watermark. It picks the
closed superblock with the lowest score (valid count plus a weight times the
erase count), reads it through the full decode path, and moves every slot
that the map still points at. A move commits with a compare-and-swap on its
source address, so a move that loses to a host write is dropped. Superblocks
with high read counts or high error counts are refreshed first. A victim is
erased only when its valid count is zero and every read that could still hold
one of its addresses has finished.

Suspend
-------

Reads go ahead of programs and erases on each die. A read for a die that is
programming or erasing suspends the operation, runs, and resumes it. After
each resume the operation runs for at least the resume window before the next
suspend. An operation that has used its suspend budget finishes without
further suspends. A program, erase or GC read that has waited longer than the
age limit goes ahead of queued reads, so a steady read stream cannot stop
writes.

Recovery
--------

A codeword that fails level 1 climbs a ladder of bounded steps: level 2 on
the same hard bits, a read-level sweep with a histogram valley search, a soft
re-read with two extra strobes decoded at level 3, and a rebuild by XOR of the
stripe peers. If every step fails, the read returns UNCORRECTABLE. The
sweep follows the read-level control of the survey "Flash Memory Controller
Technology" (section VI), which low-pass filters the threshold histogram
before it looks for valleys, and the randomizer follows its section V by
varying along the wordline and from wordline to wordline.

Flow control
------------

The design avoids deadlock with a few rules that you will see in the
interface specification:

* Host reads take staging slots only when their data out is granted, GC and
  recovery reads before their array read.
* A recovery or GC read may displace a host page that waits in a page
  register, and the host read repeats its array read.
* Data out pauses when the raw pool is full, and only decoding drains it.
* A completion frees its staging slot, MSHR and die operation before it waits
  on the response port.

The staging buffer is one wide single-port SRAM shared by four ports through
a round robin that skips idle ports, after the letter "Embedded Multiport
Data Buffer for a Solid-State Drive Controller" (section 3).

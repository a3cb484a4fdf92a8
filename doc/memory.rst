Memory
======

Addresses are 32-bit byte addresses, little-endian. The ranges below are the
defaults of the ``smg_core`` parameters.

.. list-table::
   :header-rows: 1

   * - Range
     - Contents
     - Reached by
   * - 0x0000_0000 to 0x0003_FFFF
     - data memory, four 64 KB banks, bank = address bits 17:16
     - loads, stores, DMA, debug
   * - 0x0008_0000 to 0x0008_FFFF
     - program TCM
     - fetch, DMA, debug
   * - all other addresses
     - external
     - fetch through the instruction cache; uncached data loads and stores
       over the AXI master; debug

Data memory
-----------

Each bank is split by address bit 5 into an even and an odd half-bank of
1024 rows of 32 bytes. Any access of up to eight words starting at any word
address touches at most one even and one odd row, so it completes in one
cycle when it wins both half-banks. An access that crosses from bank b into
bank b + 1 uses the odd half-bank of b and the even half-bank of b + 1.

Data accesses move 1, 2, 4 or 8 words. Ordinary loads and stores must be word
aligned; a DAB load may start at any halfword. An access must lie entirely
inside the data memory or entirely outside both the data memory and the
program TCM, otherwise it faults.

Loads and stores
----------------

A load returns, for every byte, the value of the latest write to that byte
that was granted before the load's own grant: stores of older lines (whether
still in the pipeline or in the store queue) are always ahead of a load,
because a load that overlaps one waits until it has reached memory. Stores
reach memory only after their line commits, in program order, through a
4-entry store queue. When both ports of one line store to the same bytes, the
store of port 1 lands last. A DAB load returns exactly the bytes in memory, as any
other load.

External accesses
-----------------

A data access to an external address is uncached. It is made when its line
is the oldest in the pipeline, the store queue is empty and the line can
raise no other exception, as one single-beat AXI transfer with ID 1. It must
not cross a 32-byte boundary, and a line may hold only one. An error
response faults the line with cause AXI, and the line commits nothing.

Instruction cache
-----------------

Fetch from an external address goes through a 4-way set-associative cache
of 64-byte lines. It has 128 sets (32 KB), which the core's parameter
``ICACHE_SETS`` may reduce for a layout trial (see below). A miss
refills its line with one wrapping two-beat AXI read, critical beat first.
One refill is outstanding at a time, and fetches that hit go on while it
runs. The refill goes into the lowest invalid way of the set, or, when every
way is valid, into the way that the set's own pseudo-LRU tree names. The
tree has three bits per set and is updated by every hit and every
allocation, so misses in one set never choose the victim of another. A line
whose refill answered with an error is left invalid and is refilled again
when it is next fetched.

Each way keeps its data in a single-port RAM of two 32-byte rows per set.
The tags of a set share one row of a two-port RAM with one read port, one
write port and a bit write mask (four ``fakeregfile_64x64`` macros at 128
sets, two rows of two). The valid bits and the pseudo-LRU trees are flip-flops.
A lookup reads the tag row in F1, beside the data ways, and compares it in
F2. A refill writes the tag of its way through the mask in the cycle it
starts, and clears the way's valid bit at the same edge. A lookup of the
same set in that cycle still sees the old tag and valid bit, and the data
of the way are not overwritten before the first beat, so the lookup hits
or misses on the line being replaced as if the refill had not started.

The cache does not see stores. Software that changes code in external
memory must write 1 to ICCTL.INV after the last store and before it runs the
new code. The invalidate is ordered as follows.

- The stores are complete when the MTS commits, because an uncached store
  holds its line until the write response has arrived.
- As after every MTS, the lines after the MTS line are flushed and fetched
  again. The invalidate takes effect in the cycle after the MTS commits,
  which is no later than the first of those fetches, so every line after the
  MTS line is fetched from memory as it is at or after the invalidate.
- A refill in flight at the invalidate completes on the bus, but its data
  answer no fetch and its line stays invalid. A fetch of that line waits for
  the refill to end and then refills the line again.
- A fetch of an external word that a store has changed since the last
  invalidate (or reset) returns the old or the new word, and which one is
  undefined. The reference model reports such a fetch as a mismatch.

A debugger write of ICCTL.INV while the core is halted has the same effect,
and the resume fetches every line again. In a build without the cache,
ICCTL reads as 0 and ignores writes.

DMA and the core
----------------

DMA beats and core accesses meet at the half-bank arbiters. Their effects
on one byte take place in grant order. The core wins a contended half-bank,
but a DMA beat that has waited three cycles wins the next one, so DMA is
served at least once in every four cycles. A DMA access that overlaps a
store in the store queue waits for that store to reach memory, unless it has
already waited three cycles, in which case it is granted and the store lands
after it. Software that must order its stores before a DMA transfer it
starts does so with an uncached access (for example a doorbell write), which
is made only after the store queue has drained.

The detailed rules of the half-bank arbiters, the store queue and the data
alignment buffers, as model-checked, are in :doc:`ordering_model`.

RAMs
----

Every array of more than 4,096 bits is a RAM behind one of two wrappers. A
build with ``SMG_ASAP7_MACROS`` defined maps each wrapper to ASAP7 macros,
and any other build to a behavioural array with the same timing at the
wrapper's ports. The architectural register files, the valid bits and the
cache replacement state are flip-flops.

.. list-table::
   :header-rows: 1
   :widths: 14 38 14 34

   * - RAM
     - Organisation
     - Wrapper
     - ASAP7 macros
   * - data memory
     - 8 half-banks of 1024 rows of 256 bits, one write enable per 32-bit
       word
     - ``smg_ram_sp``
     - 256 of fakeram7_256x32, 32 in each half-bank
   * - program TCM
     - 2048 rows of 256 bits, written in whole rows
     - ``smg_ram_sp``
     - 8 of fakeram7_256x256
   * - cache data
     - 4 ways of 256 rows of 256 bits, one row per half line
     - ``smg_ram_sp``
     - 4 of fakeram7_256x256, one per way
   * - cache tags
     - 128 sets of four 19-bit tags
     - ``smg_ram_2p``
     - 4 of fakeregfile_64x64, two rows of 64 sets by two columns
   * - BTB
     - 4 ways of 64 entries of 58 bits
     - ``smg_ram_2p``
     - 4 of fakeregfile_64x64, one per way

The single-port macros have no write mask. The data memory, which takes
word writes, is therefore built from 32-bit-wide macros, and the program
TCM and the cache data, which are written in whole rows, from 256-bit-wide
ones. A DMA or debug write that covers only part of a program TCM row is
made by read-modify-write, and the RAM is held for both cycles.

Single-port wrapper
~~~~~~~~~~~~~~~~~~~

``smg_ram_sp`` makes one access a cycle, a read or a write.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Port
     - Width
     - Function
   * - ``en_i``
     - 1
     - access in this cycle
   * - ``we_i``
     - 1
     - the access is a write
   * - ``addr_i``
     - log2 DEPTH
     - row
   * - ``wmask_i``
     - WIDTH / WORD_W
     - one write enable per word of WORD_W bits
   * - ``wdata_i``
     - WIDTH
     - write data
   * - ``rdata_o``
     - WIDTH
     - read data

A read (``en_i`` asserted, ``we_i`` low) returns its row on ``rdata_o`` in
the next cycle only. In every other cycle ``rdata_o`` is undefined, and the
behavioural array drives X there in simulation, so a user that needs the
data later must register it. A write changes the words whose ``wmask_i``
bits are set and returns no data. With the macros, WORD_W must be 32 or
equal to WIDTH, and DEPTH a multiple of 256.

Two-port wrapper
~~~~~~~~~~~~~~~~

``smg_ram_2p`` has one read port and one write port, which work in the same
cycle on any rows.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Port
     - Width
     - Function
   * - ``rd_en_i``
     - 1
     - read in this cycle
   * - ``rd_addr_i``
     - log2 DEPTH
     - row read
   * - ``rd_data_o``
     - WIDTH
     - read data
   * - ``wr_en_i``
     - 1
     - write in this cycle
   * - ``wr_addr_i``
     - log2 DEPTH
     - row written
   * - ``wr_mask_i``
     - WIDTH
     - one write enable per bit
   * - ``wr_data_i``
     - WIDTH
     - write data

A read returns its row on ``rd_data_o`` in the next cycle only, and
``rd_data_o`` is undefined (X in simulation) after a cycle without a read.
A read of the row that is written in the same cycle returns the old row.
A write changes only the bits whose ``wr_mask_i`` bits are set.

With the macros, the parameter MACRO_DEPTH chooses ``fakeregfile_64x64``
(64, the default) or ``fakeregfile_128x64`` (128). A DEPTH above
MACRO_DEPTH must be a multiple of it and is built from rows of macros, with
the read row chosen by a register of the read address. The width is split
into 64-bit columns, the last one padded, and a column whose mask bits are
all clear is not written. The BTB and the cache tags use the 64-row macro,
because the router could not reach the pins of the 128-row one: its power
rails run 0.024 um from its pin column, and the layout of the tags in two
such macros left 609 router violations at their pins.

BTB
~~~

The BTB holds 64 sets of four ways, one way in each macro and one entry in
each 64-bit word. A fetch block selects its set by address bits 9:4 and is
tagged with bits 31:10. The 256 valid bits are flip-flops, cleared by
``rst_ni``. The entries have no reset.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Contents
   * - ``tag``
     - 22
     - fetch block address bits 31:10
   * - ``off``
     - 2
     - word of the branch in its fetch block
   * - ``target``
     - 30
     - target word address
   * - ``call``, ``ret``
     - 1, 1
     - the branch is a call or a return
   * - ``ctr``
     - 2
     - 2-bit counter, taken when bit 1 is set

The set is read in F1 and its four entries are compared in F2. The update
in E1 reads no array. Each line carries from its F2 lookup the way whose
tag and offset matched its branch and the counter of that entry, and E1
writes either a new entry or, through the write mask, only the fields that
change. An entry is allocated only when its branch mispredicts, and the
write reaches the RAM on the clock edge of the redirect. The redirect
flushes every younger lookup, so one branch never holds two entries. A
taken branch whose target is the next line in sequence does not
mispredict, and it is never allocated.

A counter read at lookup can be stale when an older instance of the same
branch updates it before the line reaches E1. This costs at most a
prediction, never a result.

Cache tags
~~~~~~~~~~

The tags of the instruction cache are held in one row per set and are read
in F1 beside the data ways and compared in F2. The tag of a line is written
when its refill starts, and the line becomes valid once both beats have been
written. The 512 valid bits and the pseudo-LRU trees, three bits per set,
are flip-flops, so an invalidate clears every line in one cycle.

Memory depths
-------------

The depths of the memories are parameters of ``smg_core``. The defaults are
the sizes above, and only a layout trial builds anything smaller.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Allowed values
   * - ``HB_ROWS``, rows of each data memory half-bank
     - 1024
     - a power of two up to 1024, at least 256 with the ASAP7 macros
   * - ``PTCM_ROWS``, 32-byte rows of the program TCM
     - 2048
     - a power of two up to 2048, at least 256 with the ASAP7 macros
   * - ``ICACHE_SETS``, sets of the instruction cache
     - 128
     - a power of two from 16 to 128, exactly 128 with the ASAP7 macros

A reduced depth leaves the address map as it is. Each bank keeps its 64 KB
range, of which the first ``HB_ROWS`` times 64 bytes are built, and the
program TCM keeps its 64 KB range, of which the first ``PTCM_ROWS`` times 32
bytes are built. The rest of each range is a hole. An access that touches a
hole in any byte is refused as follows, and never reaches a RAM, because the
RAM would take it to a lower row:

* a load or store faults with cause ACCESS, and its line commits nothing;
* an instruction fetch faults with cause FETCH, as a fetch from the data
  memory does;
* a DMA burst whose first or last byte lies in a hole is answered DECERR
  whole;
* a debug memory access ends with PSLVERR.

The cache depth changes only the tag width and does not change the map.

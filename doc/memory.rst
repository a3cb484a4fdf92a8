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
write port and a bit write mask (two ``fakeregfile_128x64`` macros side by
side at 128 sets). The valid bits and the pseudo-LRU trees are flip-flops.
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

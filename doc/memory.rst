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

Error correction
----------------

Every 32-bit word of the data memory carries 7 check bits of a Hsiao
(39,32) code, which corrects any one flipped bit of the 39 and detects any
two. The program TCM, the instruction cache and the BTB carry no code. Every
build has the code, and ECCCTL (:doc:`sysregs`) controls it: EN turns on
checking and correction of reads, SCRUB turns on the patrol, and INIT starts
a sweep that zeroes the whole memory. Writes encode their words whatever
EN is. With EN clear, reads return the stored data and report nothing.

The code
~~~~~~~~

A word is the data bits d[31:0] and the check bits c[6:0]. The column of
data bit i in the parity-check matrix is the 7-bit value below (the constant
``ECC_COL`` of ``smg_mem_pkg``), and bit r of the column is set when check
bit r covers data bit i. The column of check bit j is 1 << j. The data
columns are the 35 values of weight three, in increasing order, less 0x26,
0x58 and 0x61.

.. list-table:: Data columns of the parity-check matrix
   :header-rows: 1

   * - Bit
     - Column
     - Bit
     - Column
     - Bit
     - Column
     - Bit
     - Column
   * - 0
     - 0x07
     - 8
     - 0x1A
     - 16
     - 0x32
     - 24
     - 0x4C
   * - 1
     - 0x0B
     - 9
     - 0x1C
     - 17
     - 0x34
     - 25
     - 0x51
   * - 2
     - 0x0D
     - 10
     - 0x23
     - 18
     - 0x38
     - 26
     - 0x52
   * - 3
     - 0x0E
     - 11
     - 0x25
     - 19
     - 0x43
     - 27
     - 0x54
   * - 4
     - 0x13
     - 12
     - 0x29
     - 20
     - 0x45
     - 28
     - 0x62
   * - 5
     - 0x15
     - 13
     - 0x2A
     - 21
     - 0x46
     - 29
     - 0x64
   * - 6
     - 0x16
     - 14
     - 0x2C
     - 22
     - 0x49
     - 30
     - 0x68
   * - 7
     - 0x19
     - 15
     - 0x31
     - 23
     - 0x4A
     - 31
     - 0x70

Check bit r is the XOR of the data bits whose column has bit r set. The
code of 0x0000_0000 is 0x00, and the code of 0xFFFF_FFFF is 0x60.

A read with EN set forms the syndrome s, the code of the stored data XOR the
stored check bits, and classifies the word as follows.

.. list-table:: Decode with EN set
   :header-rows: 1
   :widths: 34 12 54

   * - Syndrome
     - Class
     - Word returned
   * - 0
     - clean
     - data and check bits as stored
   * - the column of data bit i
     - CE
     - data bit i inverted, check bits as stored
   * - 1 << j
     - CE
     - data as stored, check bit j inverted
   * - any other value
     - UE
     - data and check bits as stored

Of the 128 syndromes, 40 are clean or correctable and 88 are UE: the 63
nonzero values of even weight, which every double flip gives, and the 25
values of odd weight that match no column.

Check bits
~~~~~~~~~~

Each half-bank has a check array beside its data macros, with one 64-bit row
for each data row. It is a two-port RAM (``smg_ram_2p``, WIDTH 64,
MACRO_DEPTH 128) named ``u_chk`` in the half-bank's block of ``smg_dmem``,
built from 8 ``fakeregfile_128x64`` macros at 1024 rows and 2 at 256. The
check array reads in every cycle in which the data macros of its half-bank
read, and writes in every cycle in which they write, through its bit mask,
7 bits for each word written. The data RAM keeps its instance name
(``u_ram``) and its macros, and the half-bank keeps its timing.

.. list-table:: Check row
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Contents
   * - 7w + 6 .. 7w
     - check bits of word w of the data row, w = 0 to 7 (bits 6:0 word 0,
       bits 55:49 word 7)
   * - 63:56
     - unused, never read; a write that covers them writes 0

Encoding and decoding
~~~~~~~~~~~~~~~~~~~~~

Check bits are computed where write data are registered ahead of the
half-bank arbiters, and no encoder sits between an arbiter and a RAM.

* The store queue encodes the eight row words of an entry as the entry is
  written. A debug memory write enters the queue on port 0 like a store, and
  is encoded there.
* The DMA slave encodes each word of a W beat whose four strobes are all set
  as the beat enters its write buffer. A word with some strobes clear is
  encoded in the read-modify-write that merges it (see below).
* A sweep writes zero data with zero check bits.

A read returns data and check bits, and only the words that the access uses
are decoded and classified. The others are ignored.

* A core load is decoded per port after the choice, word by word, between
  its DAB and the RAM, and before the alignment rotate, with EN as it is in
  that cycle. A DAB holds its rows raw, data and check bits, so a word served
  from a DAB is decoded on every use exactly as one read from the RAM. The
  load result delay stays 3.
* A debug read decodes its one word.
* A DMA read beat decodes every word that holds a byte the beat returns.
* A DMA partial-word write decodes each word that it merges.
* A patrol read decodes all eight words of its row, and so does the locked
  read of a repair.

Errors by consumer
~~~~~~~~~~~~~~~~~~

With EN set, a word found CE or UE has the following effect.

.. list-table::
   :header-rows: 1
   :widths: 20 34 46

   * - Consumer
     - CE
     - UE
   * - core load, from the RAM or a DAB
     - data corrected; row queued for repair
     - the line raises MEMERR (:doc:`exceptions`) and commits nothing, its
       stores included
   * - debug read
     - data corrected; row queued for repair
     - the access ends with PSLVERR; nothing changes apart from the count
       and log below
   * - DMA read beat
     - data corrected; row queued for repair
     - the beat answers SLVERR with the data as stored; other beats of the
       burst are not affected
   * - DMA partial-word write
     - the new bytes are merged into the corrected word, which is written
       with its new check bits
     - that word is left as it was, data and check bits; the other words of
       the beat are written, and the burst's B response is SLVERR
   * - patrol read
     - row queued for repair
     - row left as it is

A merge rewrites its CE word, so it queues no repair. Every error found is
also counted and logged, as below. An access that finds a CE in one word and
a UE in another reports one event of each class. A DMA read beat with a UE
word returns its CE words corrected.

Counting and logging
~~~~~~~~~~~~~~~~~~~~

An access reports at most one event of each class, CE and UE, however many
words it found in that class. The sources of events, in rank order, are:

#. port 0 load;
#. port 1 load;
#. debug read;
#. DMA, a read beat or a merge;
#. patrol read.

.. list-table:: When each source reports
   :header-rows: 1
   :widths: 26 74

   * - Source
     - Reported in the cycle
   * - core load
     - in which its line leaves E4, by committing or by raising an
       exception of any cause (a double fault included); a line removed by
       a flush, an interrupt or a breakpoint reports nothing, and neither
       does a load with a fault of its own (a watchpoint in fault mode)
   * - debug read
     - of its APB answer
   * - DMA read beat
     - after the one in which its data are read, three cycles after its
       grant
   * - DMA merge
     - after its write, three cycles after its grant
   * - patrol read
     - after the one in which its data are read, three cycles after its
       grant

In each cycle the CE count adds the number of CE events and the UE count
the number of UE events, and each count saturates. An event sets the flag
of its class. Of the events reported in one cycle, ECCADDR records one
when the CE and UE flags are both clear, counting every event reported in
an earlier cycle and any write-1-to-clear of the same cycle:
the event of the highest-ranked source, and within that access the
lowest-addressed UE word if there is one, else the lowest-addressed CE
word, with its syndrome. The register fields are given in :doc:`sysregs`.

A load's cycle is the one in which its line's commit record is valid
(:doc:`interface`). Each source finds its errors a cycle before it reports
them and registers the event in between, so no path runs from a decoder
into the error registers. They count and log the events of a cycle at the
end of that cycle. A read of ECCSTAT or ECCADDR, by MFS or by the debugger,
sees every event reported before the cycle of the read, so an MFS of
ECCSTAT in the line after a load that corrected a word sees that CE. A
write-1-to-clear takes effect after every event reported before its cycle
and ahead of the events reported in its cycle, as above. MFS and MTS act
in the cycle in which their line commits, and the debugger reads and writes
a register in the cycle before its APB answer.

The core outputs ``ecc_ce_o`` and ``ecc_ue_o`` follow the stored flags. An
event reported in cycle R raises the output of its class in cycle R + 1,
the first cycle in which an MFS reads the flag set. A write that clears a
flag in cycle W lowers its output from cycle W on, and an event of that
class reported in cycle W or later raises it again in the cycle after its
report.

Repair
~~~~~~

A single repair slot holds the next row to repair, as a half-bank and a row.
An empty slot is filled by a CE, and when CEs of several sources arrive in
one cycle the first of these wins:

#. a load or a debug read, when it reports; for a line, the row of the
   lowest-addressed CE word of port 0, or of port 1 when port 0 found none;
#. a DMA read beat;
#. a patrol read.

A CE that finds the slot full, or loses to a higher source, is counted but
not queued. Patrol finds its row again on a later pass.

A repair is a locked read-modify-write of the slot's row. Its read is
requested at the lowest rank and expires like a patrol read (below). When a
patrol read is waiting for the same half-bank, the patrol read goes first.
The slot empties when the repair is granted. The half-bank grants nobody in
the cycle after the grant (the locked cycle), in which the RAM reads the row
and its check bits. In the next cycle the row is decoded with EN as it is
then, and only the words found CE are written back, with corrected data and
check bits (7 mask bits each). A clean or UE word is not written, and when no
word is CE the repair writes nothing. The repair reports no event, because
its CE was reported when it was found. Like every write grant, the grant of
a repair clears the row from a DAB that holds it or cancels a fill of it.

Because no other access is granted between the repair's read and its write,
a repair never undoes a write: a write granted before it is seen by its read,
and one granted after it lands after its write.

Patrol
~~~~~~

Patrol runs while SCRUB and EN are both set and no sweep is pending or
running. It visits the rows in this order: row 0 of half-bank 0 to 7, then
row 1 of half-bank 0 to 7, and so on to the last row, then row 0 again. The
half-bank index is the bank number times two plus one for the odd half
(address bits 17:16 and 5).

Time is divided into patrol slots of INTERVAL / 8 cycles (INTERVAL from
ECCCTL, 16 to 65,536 cycles). At the start of a slot the scrub unit requests
a read of the next row at the lowest rank. After INTERVAL / 16 cycles
without a grant the request has expired, and it then ranks above the core
ports. The next slot starts INTERVAL / 8 cycles after the previous one
started, or, when the previous patrol read has not been granted by then, in
the cycle after its grant. Each half-bank therefore sees one patrol read
every INTERVAL cycles, and a whole pass of the memory takes HB_ROWS x
INTERVAL cycles when no patrol read waits past the end of its slot. At the
reset INTERVAL of 256 cycles and 1024 rows a pass takes 262,144 cycles.

A patrol read decodes its row with EN as it is when the data are read. A CE
queues the row for repair and a UE is counted and logged, and the row is
left as it is. A UE row is reported again on every pass until it is
written.

The patrol position and slot timer hold while patrol is off, and patrol
resumes from where it stopped. A core reset returns it to row 0 of
half-bank 0.

Half-bank arbitration
~~~~~~~~~~~~~~~~~~~~~

Each half-bank has an arbiter with six requesters: core port 0, core port 1,
the store queue, DMA, the scrub unit (a patrol read or a repair) and the
sweep. Outside a sweep it grants, highest first:

.. list-table:: Ranking outside a sweep
   :header-rows: 1
   :widths: 6 94

   * - Rank
     - Requester
   * - 1
     - a held lock: in the cycle after the grant of a repair or of a DMA
       partial-word write, nobody is granted
   * - 2
     - DMA that has waited three cycles, even when it overlaps a queued
       store
   * - 3
     - the store queue when urgent (full, its oldest entry overlapped by a
       load or a DMA access, or that entry waiting eight cycles)
   * - 4
     - a scrub request that has expired
   * - 5
     - core port 0
   * - 6
     - core port 1
   * - 7
     - the store queue
   * - 8
     - DMA, when it overlaps no queued store
   * - 9
     - a scrub request

A repair is granted only when DMA is not requesting the half-bank or has
waited at most one cycle, so that DMA's wait and the repair's two cycles
stay within three. A repair that does not meet this rule is passed over in
that cycle, at either rank. DMA is therefore still served at least once in
every four cycles. A DMA partial-word write also holds its half-bank for the
locked cycle, and DMA's wait runs on through that cycle.

The grant of the store queue, a DMA write, a repair or a sweep row is a
write grant, which clears the row from a DAB that holds it or cancels its
fill.

INIT sweep
~~~~~~~~~~

A write of ECCCTL with INIT set, by MTS or by the debugger, starts a sweep
that writes zero data and zero check bits into every row of every half-bank.
The MTS waits in E4 until the store queue is empty, as an uncached access
does, and then commits, so every store of an older line is in memory before
the sweep. INIT_BUSY reads 1 from that commit, or from the debugger's write.
Each half-bank starts its sweep in the first cycle after the start in which
it holds no lock, so a repair or a DMA partial-word write in progress ends
before the sweep's first write to that half-bank. From the INIT write until
every half-bank has started the repair slot is emptied, and from the INIT
write until the last half-bank's sweep has ended no repair is granted and
patrol pauses. A write of INIT while a sweep runs starts every half-bank's
sweep again from row 0. A start that waited for all eight half-banks to be free
at once could wait without end behind a DMA stream of partial-word writes
into the two halves of a bank in turn, which keeps one of them locked in
every cycle.

The eight half-banks sweep in parallel, each with its own row counter from
row 0 upward, one row per grant. In a half-bank that is sweeping and has
rows left, the arbiter grants, highest first:

.. list-table:: Ranking during a sweep of the half-bank
   :header-rows: 1
   :widths: 6 94

   * - Rank
     - Requester
   * - 1
     - a held lock (the locked cycle of a DMA partial-word write)
   * - 2
     - DMA that has waited three cycles; a partial-word write is a locked
       read-modify-write as usual
   * - 3
     - the sweep

Every other requester of that half-bank waits until its sweep ends, and no
repair starts anywhere until the last sweep has ended. A half-bank's sweep
ends within 4/3 x HB_ROWS + 1 cycles of its start when DMA writes only whole
words into it, the extra cycle being a DMA beat that is due in the sweep's
first cycle. When every DMA beat into it is a partial-word write, DMA takes
two cycles in every four, because its wait runs on through the locked cycle,
and the sweep ends within 2 x HB_ROWS cycles. A CE found during the sweep
can still fill the repair slot, and that repair runs after the last sweep
has ended. INIT_BUSY reads 0 once the last half-bank's sweep has written its
last row. Software must not set INIT again while INIT_BUSY reads 1.

A core reset stops a sweep, a repair or the patrol where it is. The memory
keeps its data and check bits, ECCCTL returns to its reset value and
INIT_BUSY reads 0. A row that a stopped sweep did not reach keeps its old
contents, so software runs the sweep again.

Start-up
~~~~~~~~

The check bits hold random values from power-up, and a word never written
since has a random syndrome, which is UE for 88 of the 128 values.
Software must therefore write every word that it will read, by the sweep,
DMA or stores, before it sets EN, and must write the whole memory, by the
sweep or by whole-word writes of every word, before it sets SCRUB,
because patrol reads every word. A DMA partial-word write reads the word it
merges and counts as a read here. The usual order is to set INIT with EN
clear, wait for INIT_BUSY to read 0, load the data, and then set EN and
SCRUB.

Where accesses meet on one row
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Accesses to one row take effect in the order of their grants. A locked
read-modify-write, a DMA partial-word write or a repair, takes effect at its
grant, read and write together, because nothing is granted in its locked
cycle. The table gives the outcomes for EN set unless it says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Accesses
     - Outcome
   * - store drained before a repair's locked read
     - the repair reads the stored word, which is clean, and does not
       write it; the store survives
   * - store drained after a repair's locked read
     - the store cannot be granted in the locked cycle, so it lands after
       the repair's write and survives
   * - DMA whole-word write and a repair
     - as for a store, in grant order; the DMA write survives
   * - DMA partial-word write and a repair
     - the two locks follow each other in grant order, and the later one
       reads the result of the earlier
   * - debug write and a repair
     - the debug write is a store-queue entry with its own check bits, so
       as for a store; the debugger's value survives
   * - CE found, then the word written before the repair
     - the repair finds the word clean and does not write it
   * - EN cleared between a CE and its repair
     - the repair finds no CE and writes nothing
   * - patrol read and a write to the row
     - in grant order; a CE that the write has already removed is not seen
   * - load or DAB hit after a repair
     - the repair's grant cleared the row from every DAB, so the load reads
       the RAM and finds the word clean
   * - load or DAB hit of a row with a flipped bit, before its repair
     - corrected and reported on every use, from the RAM or the DAB
   * - DMA write granted during a sweep, before the sweep's write of its row
     - zeroed by the sweep
   * - DMA write granted during a sweep, after the sweep's write of its row
     - survives
   * - DMA partial-word write during a sweep, before its row is swept
     - merged with the old contents, which may report a CE or a UE (and a
       SLVERR B response) with EN set, then zeroed by the sweep
   * - DMA partial-word write during a sweep, after its row is swept
     - merged into a zero word; survives
   * - DMA read during a sweep
     - returns the old contents, decoded with the current EN, before its
       row is swept, and zero or a later DMA write after
   * - store, debug write or load and a sweep of its half-bank
     - waits until that half-bank's sweep ends, then sees zero or a later
       write; a store of a line after the INIT line survives
   * - load or DAB hit after a sweep write
     - the sweep's grant cleared the row from every DAB, so the load reads
       zero, or a later write, from the RAM
   * - repair holding a lock when INIT commits
     - the sweep starts after the repair's write, and the row is then
       zeroed
   * - core reset during a repair
     - the repair stops where it is; the memory keeps its contents, so a
       word that the repair did not write keeps its flipped bit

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
   * - data memory check bits
     - 8 half-banks of 1024 rows of 64 bits, 7 bits per word, bit write
       mask
     - ``smg_ram_2p``
     - 64 of fakeregfile_128x64, 8 in each half-bank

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
all clear is not written. The BTB and the cache tags use the 64-row macro
and the check arrays of the data memory the 128-row one. The power rails of
the 128-row macro run 0.024 um from its pin column, too close for the router
to reach the pins from above, so the layout blocks M5 over that column and
the pins are reached on M4.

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

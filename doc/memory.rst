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
   * - other addresses below 0x8000_0000 (``DEVICE_BASE``)
     - external, cacheable
     - fetch through the instruction cache; data loads and stores over the
       AXI master, through the data cache while DCCTL.EN is set; debug
   * - 0x8000_0000 (``DEVICE_BASE``) and above
     - external, device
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

An external data access must not cross a 32-byte boundary. It is *cached*
when its address is cacheable, DCCTL.EN is set and the build has the data
cache, and *uncached* otherwise. Cached accesses are described in the next
section.

An uncached access is made when its line is the oldest in the pipeline, the
store queue is empty and the line can raise no other exception, as one
single-beat AXI transfer with ID 1. The pipeline is frozen until its
response. An error response faults the line with cause AXI, and the line
commits nothing. Every uncached access has side effects, and so does every
store to an external address, cached or not. A line may make at most one
access with side effects, and a line that holds two faults before either is
made (:doc:`exceptions`).

Data cache
----------

The data cache holds copies of cacheable external memory beside the data
memory in the load-store path. It is 16 KB, two-way set associative, with
256 sets of 32-byte cache lines, so a cache line is one AXI beat and one RAM
row. Address bits 12:5 select the set and bits 31:13 form the 19-bit tag. An
external access never crosses 32 bytes, so every cached access lies in one
cache line. The cache is write-through with no write-allocate, and it
carries no error code. Fetch, the instruction cache, DMA and the data memory
do not use it.

.. list-table:: How an external data access is made
   :header-rows: 1
   :widths: 28 16 56

   * - Address
     - DCCTL.EN
     - Access
   * - cacheable, below ``DEVICE_BASE``
     - set
     - cached: a load is served from the cache or refilled, and a store is
       made on the bus and updates the cache line when it is present
   * - cacheable, below ``DEVICE_BASE``
     - clear
     - uncached, as in a build without the cache; the cache is neither
       read nor changed
   * - device, at or above ``DEVICE_BASE``
     - either
     - uncached

EN is taken when the line is in E1, from its committed value. An MTS that
changes DCCTL refetches every younger line, so all lines in flight see the
same EN. With EN clear, and in a build without the cache
(``DCACHE_EN = 0``), every external access is made as in the release before
the cache, and programs and figures of that release are unchanged.

Hits
~~~~

The cache RAMs are one more resource beside the half-banks. A cached access
requests them in E1 with its half-bank request, the grant is registered, the
RAMs are read in E2 (the data of both ways and both tags) and E3 compares
the tags and selects the way ahead of the alignment rotate. A load that hits
has result delay 3 and its destinations are ready as those of a
data-memory load. It makes no bus transfer. A DAB load of a cached address
is served from the cache in the same way and neither fills nor reads its
DAB.

The cache reads one set a cycle. Two cached accesses of one line in the same
set are served by the same read, whether they fall in one cache line or in
the two ways. When they fall in different sets, port 0 is served first and
port 1 waits one cycle in E2, as for two ports in one half-bank. A cached
load waits in E2 while an older line that stores to the same cache line is
in E2, E3 or E4, and goes on once that line has committed, so the load sees
the stored words.

Misses and refills
~~~~~~~~~~~~~~~~~~

A miss is found in E3, when no valid way holds the tag. It is handled when
the line is in E4 and can raise no other exception, and it does not wait for
the store queue. The cache line is then refilled by one AXI read with ID 1,
ARLEN 0, ARSIZE 32 bytes, ARBURST INCR and the address of the cache line
(bits 4:0 zero). The pipeline is frozen until the beat returns. An OKAY beat
writes the data, tag and valid bit of the victim way in one cycle and enters
E4's load register, and the line then commits. An error response writes
nothing into the cache and faults the line with cause AXI, as an uncached
load does (:doc:`exceptions`). DC_REFILL counts every refill read, whatever
its response (:doc:`sysregs`).

When both ports of one line miss on the same cache line, one refill serves
both, and port 1 takes its words from port 0's beat. Otherwise each miss has
its own refill.

Order within a line
~~~~~~~~~~~~~~~~~~~

A line's bus accesses are made from E4 one at a time, with at most one data
transfer outstanding on the bus. Each waits for the response of the one
before it. A line that reaches E4 with no fault takes these steps in order:

#. Its cached loads, port 0 and then port 1. A load that finds its cache
   line present, in the contents left by every older line and by the steps
   before it, reads its words. A load that does not find it refills it. A
   refill with an error response ends the line with the AXI fault, and no
   later step is taken.
#. Its access with side effects, if it has one: an uncached access, or a
   store to a cacheable address with EN set. Such a store is made on the bus
   as an uncached store is. At an OKAY response its words are written into
   its cache line if that line is present at that point. At an error
   response the cache line, if present, is invalidated, and the line faults
   with cause AXI.
#. The line commits. Each cached load of the line that found its cache line
   present in step 1 makes the way in which it found it most recent, port 0
   and then port 1.

A line that faults in step 1 or 2 commits nothing, but its refills and the
invalidation of step 2 stay in the cache. A line with a fault of any other
cause takes none of the steps, so it makes no refill and changes no LRU bit.

Replacement
~~~~~~~~~~~

Each set has one LRU bit that names its least recently used way. A refill
writes into way 0 when way 0 is invalid, else into way 1 when way 1 is
invalid, else into the way the LRU bit names, and the filled way becomes
most recent when it is written. A store update makes its way most recent
when it is written, and a load hit makes its way most recent when its line
commits. A way is made most recent by setting the LRU bit to name the other
way. An invalidation, by a store's error response, by INV or by setting EN,
leaves the LRU bits as they are.

Note that a load hit changes the LRU bit only at commit. When port 0 of a
line hits the way that the LRU bit names and port 1 misses in the same set
on another cache line, port 1's refill replaces the cache line that port 0
has just read. Port 0 still returns the words it read.

Stale lookups
~~~~~~~~~~~~~

The cache's contents and LRU bits change only in E4, by the line there. A
lookup of a younger line can therefore be overtaken by a refill of an older
line, or of an earlier port of its own line, into the same set. Every fill
records its set. A lookup made in E2 or E3, or held by a line waiting in E2,
before a fill of its own set is stale, and so is one that reads the tags in
the cycle in which a fill writes them, because it sees the old tags. A
refill made by the line in E4 writes only its victim way, so that line's own
lookup of another cache line of the set stays as it is when it missed or hit
the other way. Its lookup of the refilled cache line and a hit in the victim
way are stale. The line of a stale lookup reads the tags of that set again
in E4 and then hits, reading its data, or refills. A second read compares
the set's tags with one cache line for each port, so one second read answers
both ports when their stale lookups lie in one set, whether of one cache
line or of two. Stale lookups in two sets are read one after the other, port
0 first. A store's update goes into the way that its lookup found, or, when
the lookup is stale, into the way that the second read finds. A lookup that
is not stale is used as it is, hit or miss. E4 reads the cache RAMs only in
a cycle in which no granted read of a younger line drives them. No lookup is
granted while the line in E3 holds a cached access with a stale lookup, so
that line reads the set again in its first cycle in E4.

As a result no set holds one cache line in two ways, a store never updates a
way that holds another cache line, and the cache's contents, its LRU bits,
every hit and miss and every refill are those of a cache that took the steps
above for the committed and faulting lines in program order. The reference
model keeps the cache in that way.

Maintenance
~~~~~~~~~~~

DCCTL (:doc:`sysregs`) has two bits. A write of 1 to INV, or a write that
sets EN while it is clear, clears every valid bit in the cycle after the MTS
commits. The MTS then refetches the younger lines, as every MTS does, so no
lookup made before the invalidation is used. The invalidation on setting EN
is needed because stores and debug writes made while EN is clear do not
update the cache. A write that clears EN keeps the contents, which are not
used until EN is set again, and that invalidates them. A line's own
accesses take effect before its MTS, so a refill of the line that writes INV
is invalidated with the rest.

The cache does not see DMA or other masters. Software that lets another
master change cacheable memory writes INV after that change and before it
reads the new data.

A debugger write of DCCTL while the core is halted acts as an MTS does. In
a build without the cache DCCTL reads as 0 and ignores writes.

Debug access
~~~~~~~~~~~~

A debug read of an external address is made on the bus as a one-word
uncached read, with EN set or clear. It looks up nothing, fills nothing and
is not counted in DC_REFILL. A debug write of an external address is made
on the bus as a one-word store. With EN set and the address cacheable, an
OKAY response writes the word into its cache line if that line is present
and makes the way most recent, and an error response invalidates the cache
line if present and ends the APB transfer with PSLVERR. With EN clear a
debug write does not touch the cache.

Reset
~~~~~

``rst_ni`` clears every valid bit and every LRU bit (way 0 least recent),
DCCTL and DC_REFILL. A refill in flight is abandoned with the rest of the
AXI master's traffic (:doc:`interface`), and nothing of it is written into
the cache. The data and tag RAMs are not reset. ``dbg_rst_ni`` leaves the
cache as it is.

Where cache accesses meet
~~~~~~~~~~~~~~~~~~~~~~~~~

Unless a row says otherwise, EN is set and every address is cacheable. Set
s holds cache line L in way 0 and cache line M in way 1, and its LRU bit
names way 0. N and P are two other cache lines of set s, and Q is a cache
line of another set that is not present. Lines A, B and C follow each other
in program order, and "refill X" is one AXI read of cache line X as given
above. DC_REFILL counts each refill once, and a row that gives no count
makes no refill. A fault's detail is the port, and its address is the first
byte of that port's access.

.. list-table::
   :header-rows: 1
   :widths: 7 33 60

   * - ID
     - Case
     - Outcome
   * - DC1
     - A loads from L
     - Hit. L's words are returned and no bus transfer is made. After A
       commits the LRU bit names way 1.
   * - DC2
     - A loads from Q, whose set holds no valid way
     - Miss. Refill Q into way 0 of its set, whose LRU bit then names way
       1. The beat's words are returned. DC_REFILL rises by 1.
   * - DC3
     - A loads from N
     - Miss. Refill N into way 0, replacing L. The LRU bit names way 1.
       DC_REFILL rises by 1, and a later load from L misses.
   * - DC4
     - A loads from L on both ports
     - Both hit from one read of the set, with no wait and no bus transfer.
       The LRU bit names way 1.
   * - DC5
     - A loads from L on port 0 and from M on port 1
     - Both hit from one read of the set, with no wait. At commit way 0 and
       then way 1 become most recent, so the LRU bit names way 0.
   * - DC6
     - A loads from L on port 0 and from a present cache line of another
       set on port 1
     - Both hit. Port 1 waits one cycle in E2. No bus transfer.
   * - DC7
     - A loads from N on both ports, to the same or different words
     - One refill of N into way 0 serves both ports. DC_REFILL rises by 1
       and the LRU bit names way 1.
   * - DC8
     - A loads from N on port 0 and from P on port 1
     - Refill N into way 0, then, after N's beat, refill P into way 1,
       replacing M. DC_REFILL rises by 2 and the LRU bit names way 0.
   * - DC9
     - A loads from N on port 0 and from Q on port 1
     - Refill N, then refill Q. DC_REFILL rises by 2.
   * - DC10
     - A loads from L on port 0 and from N on port 1
     - Port 0 hits and returns L's words. Refill N into way 0, replacing L,
       because port 0's hit has not yet changed the LRU bit. At commit way 0
       is made most recent again. The set holds N and M, the LRU bit names
       way 1, and DC_REFILL rises by 1.
   * - DC11
     - A loads from N on port 0 and from L on port 1
     - Refill N into way 0, replacing L. Port 1's lookup is stale, and its
       second read misses, so refill L into way 1, replacing M. DC_REFILL
       rises by 2. The set holds N and L and the LRU bit names way 0.
   * - DC12
     - A loads from N and B, right behind it, loads from L. B's lookup hits
       way 0 before A's refill
     - Refill N into way 0, replacing L. B's lookup is stale. B misses and
       refills L into way 1, replacing M, and returns the words of its own
       refill. The bus carries refill N and then refill L. DC_REFILL rises
       by 2, the set holds N and L, and the LRU bit names way 0.
   * - DC13
     - A loads from N and B loads another word of N. B's lookup misses
       before A's refill
     - Refill N into way 0. B's lookup is stale, and its second read hits
       way 0, so B makes no bus transfer. DC_REFILL rises by 1 and the LRU
       bit names way 1.
   * - DC14
     - A loads from N and B loads from P. B's lookup misses before A's
       refill
     - Refill N into way 0, then refill P into way 1, replacing M.
       DC_REFILL rises by 2 and the LRU bit names way 0.
   * - DC15
     - A loads from N and B stores to L. B's lookup hits way 0 before A's
       refill
     - Refill N into way 0, replacing L. B's store is made on the bus, and
       its second read of the tags finds no L, so no way is updated and way
       0 keeps N's words. A later load from L misses and its refill returns
       B's data from memory.
   * - DC16
     - A loads from N and B stores to N. B's lookup misses before A's
       refill
     - Refill N into way 0. B's store is made on the bus, and at its OKAY
       response its words are written into way 0, which stays most recent.
       A later load of those words hits and returns B's data.
   * - DC17
     - A stores to L, answered OKAY
     - One write of the store's bytes (AW and W with ID 1, then B). At the
       OKAY response the words are written into way 0 and the LRU bit names
       way 1. A later load of those words hits and returns the new data.
   * - DC18
     - A stores to Q
     - One write on the bus. Nothing is allocated, and a later load from Q
       misses.
   * - DC19
     - A stores to L and B loads the same words
     - B waits in E2 until A has committed, then hits and returns A's data.
       No read is made on the bus.
   * - DC20
     - A stores to a word of N on port 0 and loads the same word on port 1
     - Refill N into way 0, then the write. Port 1 returns the word as it
       was before A. At the OKAY response the stored word is written into
       way 0, so the cache holds A's data.
   * - DC21
     - A stores to L, answered SLVERR or DECERR
     - AXI fault on the store's port. A commits nothing, L is invalidated
       and the LRU bit is unchanged. A later load from L misses.
   * - DC22
     - A stores to Q, answered with an error
     - AXI fault on the store's port. The cache is unchanged.
   * - DC23
     - A loads from N and the refill is answered SLVERR or DECERR
     - One refill, DC_REFILL rises by 1, and nothing is written into the
       cache. AXI fault on the load's port. A later load from N refills N
       again.
   * - DC24
     - A loads from N on both ports and the refill is answered with an
       error
     - One refill, DC_REFILL rises by 1. AXI fault on port 0.
   * - DC25
     - A loads from N on port 0, answered OKAY, and from Q on port 1,
       answered with an error
     - Refill N into way 0, then refill Q. DC_REFILL rises by 2. AXI fault
       on port 1. A commits nothing, and N stays in way 0 as most recent.
   * - DC26
     - A loads from N on port 1 and makes a device access on port 0
     - Refill N, then the device access. When the refill fails, the line
       faults on port 1 and the device access is not made. When the device
       access fails, the line faults on port 0 and N stays in the cache.
   * - DC27
     - A holds two accesses with side effects: two device accesses, a
       device access and a store to a cacheable address, two stores to
       cacheable addresses, or, with EN clear, any two external accesses
     - ACCESS fault on port 1 before either access is made. No bus
       transfer.
   * - DC28
     - A loads from N and has a fault of another cause (a misaligned or
       watched access on the other port, an enabled FP flag)
     - That fault is taken. No refill, no bus transfer and no change to
       the cache or the LRU bit.
   * - DC29
     - A loads from a device address
     - One uncached read, made as in a build without the cache. Nothing is
       looked up or changed in the cache, and the destinations are ready
       only at commit.
   * - DC30
     - EN is clear and A loads from L
     - One uncached read, which returns the data on the bus. The cache is
       neither read nor changed, and L stays valid.
   * - DC31
     - A DAB load of words of L
     - Hit, served from the cache. The port's DAB is neither read nor
       changed.
   * - DC32
     - A writes 1 to INV, with loads from L and M in the lines behind it
     - Every valid bit is clear from the cycle after A commits, and the
       lines behind A are fetched again. Their loads from L and M miss and
       refill. The LRU bits are unchanged.
   * - DC33
     - A loads from N and writes 1 to INV
     - Refill N, and A returns N's words. DC_REFILL rises by 1. After A
       commits no cache line is valid.
   * - DC34
     - A writes DCCTL with EN set while EN is already set, and INV clear
     - Nothing is invalidated.
   * - DC35
     - A loads from L. An MTS clears EN, a store writes new data to those
       words, and an MTS sets EN. B then loads the same words
     - The store is uncached and does not change L. Setting EN invalidates
       every cache line, so B misses, refills L and returns the new data.
   * - DC36
     - As DC35, with a debug write of one of the words while the core is
       halted with EN clear, in place of the store
     - The debug write does not change L. B misses, refills L and returns
       the debugger's word.
   * - DC37
     - A loads from L and writes DCCTL, clearing EN in one case and
       setting it, from clear, in the other
     - A's load uses EN as it was before A. When A clears EN the load hits
       and L stays valid. When A sets EN the load is an uncached read, and
       every cache line is invalid after A commits.
   * - DC38
     - A debug read of a word of L
     - One uncached one-word read on the bus, whose data the APB transfer
       returns. The cache and DC_REFILL are unchanged.
   * - DC39
     - A debug write of a word of L
     - One write on the bus. At an OKAY response the word is written into
       way 0 and the LRU bit names way 1. At an error response the APB
       transfer ends with PSLVERR and L is invalidated.
   * - DC40
     - A debug write of a word of Q
     - One write on the bus. The cache is unchanged.
   * - DC41
     - An interrupt qualifies while A is frozen on a refill of N
     - The refill completes, A commits with N's words, N is in the cache as
       in DC3 and DC_REFILL rises by 1. The interrupt is placed, as usual, in front of the
       oldest line that has neither reached E3 nor been granted its memory
       access, and the lines ahead of it commit first.
   * - DC42
     - A debug halt is requested while A is frozen on a refill of N
     - The refill completes and A commits. The core halts after A, and DPC
       holds the PC of the line after A. DC_REFILL has risen by 1.
   * - DC43
     - A core reset while A's refill of N has been accepted on AR and not
       answered, with a DMA burst and an APB access offered in the first
       cycle after ``rst_ni`` rises
     - Nothing of the refill is written into the cache and no response to
       it is taken. After the reset EN is clear, no cache line is valid,
       every LRU bit names way 0 and DC_REFILL is 0. The DMA burst is
       accepted once its ready rises (:doc:`interface`), and an APB access
       that needs the core ends with PSLVERR until the debug port sees the
       reset end (:doc:`debug`). The first cached load after the program
       sets EN again misses and makes a new refill, even of N.
   * - DC44
     - A misses on N, and C, two lines younger, is granted the cache in the
       cycle in which A enters E4 and the freeze starts
     - C's read of the cache RAMs is made in that cycle, and A reads them in
       E4 only in a later cycle. When C loads from a present cache line of
       another set, C hits and returns that line's words. When C loads from
       L, refill N replaces L, C's lookup is stale, and C misses and
       refills L. The freeze of A meets the limit of
       :doc:`microarchitecture`.
   * - DC45
     - A loads X3 from N and misses. C, in E1 during the freeze, reads X3
       as an ALU operand, as store data, as a branch condition or through a
       J pointer, also with an E2 wait of the line ahead of C holding C in
       E1 in the cycle in which A commits
     - C takes the refilled value of X3 in every case.
   * - DC46
     - A loads from N and reads DC_REFILL by MFS
     - The value read includes A's own refill.
   * - DC47
     - A loads from N on port 0 and from M on port 1
     - Refill N into way 0, replacing L. Port 1's hit in way 1 stands, so
       port 1 returns M's words with no second read and A commits as after
       a single miss. At commit way 1 becomes most recent, so the set holds
       N and M and the LRU bit names way 0. DC_REFILL rises by 1.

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
allocation, so misses in one set never choose the victim of another. It
names the less recently used of the two pairs of ways (0 and 1, 2 and 3)
and, within each pair, the less recently used way, and its victim is the
named way of the named pair. A hit or an allocation makes its own pair and
its own way within that pair the more recently used, and leaves the order
within the other pair as it was. An allocation does so in the cycle its
refill starts, ahead of the hits that go on while the refill runs. After
reset every tree names pair 0 and ways 0 and 2. A line whose refill
answered with an error is left invalid and is refilled again when it is
next fetched.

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

A DAB hit makes no half-bank request, so a DAB must not keep a row across
the start of a sweep. From the cycle after an INIT write until the cycle
after every half-bank has started its sweep, the load-store unit makes no
load request and both DABs drop every row they hold. A load in that time
waits in E2 and then asks for its rows, which the arbiter of a sweeping
half-bank holds until its sweep ends.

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

A core reset stops a sweep, a repair or the patrol where it is at the
second clock edge after ``rst_ni`` falls (:doc:`debug`). The memory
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
   * - instruction cache data
     - 4 ways of 256 rows of 256 bits, one row per half line
     - ``smg_ram_sp``
     - 4 of fakeram7_256x256, one per way
   * - instruction cache tags
     - 128 sets of four 19-bit tags
     - ``smg_ram_2p``
     - 4 of fakeregfile_64x64, two rows of 64 sets by two columns
   * - data cache data
     - 2 ways of 256 rows of 256 bits, one row per cache line, one write
       enable per 32-bit word
     - ``smg_ram_sp``
     - 16 of fakeram7_256x32, 8 in each way
   * - data cache tags
     - 256 sets of two 19-bit tags, both tags of a set in one row, bit
       write mask
     - ``smg_ram_2p``
     - 4 of fakeregfile_64x64, four rows of 64 sets
   * - BTB
     - 4 ways of 64 entries of 58 bits
     - ``smg_ram_2p``
     - 4 of fakeregfile_64x64, one per way
   * - data memory check bits
     - 8 half-banks of 1024 rows of 64 bits, 7 bits per word, bit write
       mask
     - ``smg_ram_2p``
     - 64 of fakeregfile_128x64, 8 in each half-bank

The single-port macros have no write mask. The data memory and the data
cache, which take word writes, are therefore built from 32-bit-wide macros,
and the program TCM and the instruction cache data, which are written in
whole rows, from 256-bit-wide ones. A DMA or debug write that covers only part of a program TCM row is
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
all clear is not written. The BTB and the tags of both caches use the 64-row macro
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

The data cache reads both tags of a set, and the data of both ways, in E2
with a registered address. A refill writes the tag of its way through the
bit mask in the cycle in which it writes the data, and sets the valid bit
at the same edge. A read of the row in that cycle returns the old tags,
which is why a lookup made then is stale. The 512 valid bits and the 256
LRU bits are flip-flops, so an invalidation clears every cache line in one
cycle.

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
   * - ``DCACHE_SETS``, sets of the data cache
     - 256
     - a power of two from 16 to 256, exactly 256 with the ASAP7 macros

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

The depth of either cache does not change the map. A data cache of
``DCACHE_SETS`` sets takes its set from the address bits above bit 4 and
its tag from the bits above the set.

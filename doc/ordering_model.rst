Data-memory ordering models
===========================

The ordering rules of the data memory were model-checked while the load-store
RTL was being written. Two Murphi models in ``model/`` describe one half-bank with
its arbiter, the store queue, the DMA port and the port 0 data alignment buffer
(DAB), one clock edge per transition. The first, ``dmem_messages.m``, drives
the half-bank with free requests and checks the messages between the
requesters and the RAM. The second, ``dmem_pipeline.m``, feeds it from
execute stages E1 to E4 with the stalls of :doc:`microarchitecture`. Both are
checked exhaustively by rumur with ``make model``, which also runs the
variants that must fail (see Counterexamples).

Each model keeps data for one watched word. Every other word takes part in
the overlap checks, arbitration, queue order and DAB clears but holds no value.
Rows are interchangeable, and so are the words of a row under reversal of
word order, so a fault on any word also shows on the watched one. Values
are one bit per 16-bit half, which is enough to tell any two writes apart
in some run.

Messages model
--------------

.. list-table::
   :header-rows: 1

   * - Part
     - Size and behaviour
   * - Half-bank
     - 2 rows of 2 words, each word two 16-bit halves. One access a cycle.
       The grant is registered, the RAM is addressed in the next cycle and
       read data returns in the cycle after that.
   * - Core ports
     - Port 0 has priority over port 1. Each issues word loads of one word
       or a whole row, port 0 also DAB loads. A request stays raised until
       it is granted, and the next one can be raised in the cycle after the
       grant.
   * - Store queue
     - 2 entries of one word each, drained oldest first, one a cycle.
       Urgent when full, when a raised load or the DMA beat overlaps the
       oldest entry, or when the oldest entry has waited 8 cycles. The
       urgent flag is registered.
   * - DMA port
     - One beat at a time at the half-bank. A read takes its whole row. A
       write covers one whole word or, as a read-modify-write that holds
       the RAM for both cycles, the upper half of the watched word. A new
       beat can follow in the cycle after a grant, so two transactions
       overlap while the first one's read data returns.
   * - DAB
     - One row of this half-bank, with states empty, filling and valid. A
       DAB load reads only a row it does not hold.
   * - Ghost memory
     - Updated at each write grant, in grant order.

At most one new request (a load on either port, a store commit or a DMA
beat) arrives in each cycle. Requests stay raised while they wait, so every
mix of waiting requests is still reached.

Every receiver checks that it expects what arrives. Read data for a port or
for DMA that has no read outstanding, fill data for a DAB row that is not
filling, a grant to an idle requester and an access while a read-modify-write
holds the RAM are errors.

Pipeline model
--------------

.. list-table::
   :header-rows: 1

   * - Part
     - Size and behaviour
   * - Memory
     - 2 rows of one word: A (watched) and B.
   * - Lines
     - Any line, or a bubble, enters E1 whenever E1 moves on. A line holds
       on port 0 nothing, a DAB load of A or B, or a store to A, and on
       port 1 nothing or a load of A. A DMA beat arrives only in a cycle
       in which no line enters E1.
   * - E1
     - Overlap check of each load against stores in E2, E3, E4 and the
       queue, in parallel with its half-bank request. A DAB hit makes no
       request.
   * - E2
     - A lost grant or an overlap sets the registered wait flag. The line
       then waits in E2 and requests again for its accesses that are still
       pending, checked against stores in E3, E4 and the queue. E1 makes no
       request while E2 waits, and a bubble enters E3. A granted read whose
       line overlaps is discarded.
   * - E3, E4
     - The stores of the line. E4 enters them in the queue at commit.
   * - Freeze
     - E4 freezes the pipeline while its stores do not fit in the queue. A
       frozen pipeline makes no half-bank request.
   * - Store queue, DMA, DAB
     - As in the messages model, with DMA reads of A and whole-word writes
       of A and B.
   * - Order check
     - Each load counts, when it enters E1, the older stores to its word
       that have still to drain, and counts them down as they drain.

Left out
--------

Neither model has the second half-bank of an access that crosses rows, the
other banks, the program TCM, uncached accesses, interrupts or exceptions
(no line is flushed), or more than one outstanding beat per half-bank at the
DMA port. The messages model has no program order, so order against older
stores is checked in the pipeline model only. The pipeline model was cut
to finish within five minutes. It has no partial DMA writes, no stores to B,
no loads of B on port 1, no DMA reads of B and no DMA beat arriving in the
same cycle as a line. Only port 0 has a DAB. Its ports never keep a
non-overlapping request raised for 8 cycles, so the 8-cycle age rule is
checked in the messages model only. The queue holds 2 entries instead of 4, which reaches the full
queue sooner and changes no rule.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Messages
     - Pipeline
   * - Every read returns the latest write granted before it (load, DAB hit,
       DAB fill and DMA read against the ghost memory)
     - yes
     - yes
   * - Every load is used only after every older store to its words has
       drained, counted by drain events
     -
     - yes
   * - The RAM equals the ghost memory whenever no write is in flight, so
       no write is lost, repeated or reordered
     - yes
     - yes
   * - One RAM access a cycle, none during a read-modify-write hold
     - yes
     -
   * - No message arrives that its receiver does not expect
     - yes
     - yes
   * - A queued store is granted within 11 cycles of becoming the oldest
     - yes
     - yes
   * - DMA waits at most 3 cycles for a grant
     - yes
     - yes
   * - A line waits in E2 at most 12 cycles
     -
     - yes

The bounded waits replace deadlock detection, because a clocked model always
has a next state.

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
   * - ``dmem_messages.m``
     - 4,057,956
     - 39,397,384
     - 122 s
   * - ``dmem_pipeline.m``
     - 708,592
     - 2,972,388
     - 15 s

Both were measured with ``make model`` (2 verifier threads) on an 8-core
machine. No error was found with the rules below. The whole target,
including the three variants that must fail, took 4 minutes.

Rules settled by the models
---------------------------

The plan of the core left the following open. The models check them as
stated, and they are part of this specification.

1. A DMA beat that has waited three cycles is granted even when it overlaps
   queued stores. Accesses to one word then take effect in grant order. A
   DMA read granted before an older queued store drains does not see that
   store, and a store that drains after a DMA write overwrites it.
2. A DMA beat that overlaps a queued store is not granted before it has
   waited three cycles, unless the overlap has gone by then.
3. A store drain or DMA write clears a DAB row, or cancels its fill, from
   its registered grant, in the cycle it is granted. Taking the clear from
   the RAM write one cycle later is wrong (see Counterexamples).
4. A DAB row that is still filling counts as held. A DAB load that hits it
   takes the fill data, even when a write granted later cancels the fill.
   A cancelled fill leaves the row empty.
5. A DAB row is retagged when its fill is granted, and a fill then still
   in flight for the old row is not installed.
6. A DAB hit still waits for overlapping older stores like any other load.
7. The store queue's age counts the cycles that the oldest entry has been
   oldest without a grant. The urgent flag is computed from the queue and
   requests at the start of the cycle and takes effect in the next cycle.
8. E4 commits a line only when the queue has room for all its stores,
   counted at the start of the cycle. A drain in the same cycle does not
   make room.
9. A line that waits in E2 keeps the data of its accesses that were granted
   without overlap and requests again only for the others. This is what
   lets both ports of one line in one half-bank finish in two grants.
10. A waiting line raises its requests while it still overlaps, and such a
    grant is discarded. The store queue then drains through the urgent
    rule.
11. The DMA port counts a beat's wait from the cycle after it is accepted.
    A read-modify-write holds the RAM in the cycle after its grant, and no
    other grant is made in that cycle.

Ordering between core stores and DMA
------------------------------------

With rule 1, a DMA access is ordered against a core store only by their
grants. A store that has drained before a DMA beat is granted is seen by that
beat, and nothing else is promised. Uncached accesses wait for an empty store
queue, so every store older than an uncached doorbell store has drained when
the doorbell is made. Any DMA transfer that the doorbell starts is therefore
granted after those stores and sees them. Stores younger than the doorbell
can drain before or after the DMA beats to the same words. A program that
writes a buffer which DMA reads without a doorbell has no ordering
guarantee. Core loads are unaffected, because a load waits for every older
overlapping store whatever DMA does.

Counterexamples
---------------

Each counterexample below becomes a directed test. ``make model`` runs
the model variant that produces it and fails if the counterexample is no
longer found.

Repeated stores to one word block DMA
   Found with the plan's rule, in which a DMA beat waits until no queued
   store overlaps it. With that rule the messages model, with its wait
   bound raised to 8 cycles, fails the bound on a DMA read of A behind six
   stores to A in consecutive cycles, and would go on failing for as long
   as the stores continue. The pipeline model fails the 3-cycle bound with
   one store to A queued behind a load of A.

   Program: a zero-overhead loop of one line that stores a register to word
   A of bank 0 every cycle, 64 iterations. DMA: a single-beat read of the
   32-byte row that holds A, started after the loop has run for 10 cycles,
   then a single-beat write of that row. Expected: each DMA beat is granted
   within 4 cycles of reaching the data memory. The read returns A as
   stored by some iteration of the loop, and after the loop A holds the
   loop's last value unless the DMA write is granted after the last store
   drains.

   This runs as tb-case-dma_word.

DAB fill read before a write and installed after it
   Found when the DAB clear is taken from the RAM write one cycle after the
   grant. The model fails with a DAB hit on a stale fill.

   Program: a DAB load of word A, then a store of a new value to A, then a
   second DAB load of A in the next line, with no other traffic in the bank.
   The first load's fill is granted, the store drains in the next cycle,
   and the second load finds the row still filling. DMA: none, then the
   same test with the store replaced by a single-beat DMA write of A timed
   to be granted in the cycle after the first load's grant. Expected: the
   second load returns the new value of A.

   The store variant runs as tb-case-dab_clear, with zero to three lines
   between the store and the second load. The DMA variant is covered in the
   load-store unit's own test (test-mem-lsu), where DMA rewrites the rows of
   streaming DAB loads.

Scrub and sweep models
----------------------

Error correction adds two writers to every half-bank. The scrub unit's
repair is a locked read-modify-write of one row, and the INIT sweep writes
zero rows under a row counter of its own. Two further models check them with
the existing writers (store drains, DMA whole-word writes and DMA
read-modify-writes). ``dmem_scrub.m`` keeps data and checks order in one
half-bank. ``dmem_sweep.m`` keeps only grant timing, which lets it have two
half-banks and longer sweeps. Both are run by ``make model``.

Data model
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Size and behaviour
   * - Half-bank
     - 2 rows of one word. The grant is registered and the RAM is addressed
       in the next cycle. A lock (a DMA read-modify-write or a repair)
       grants nobody in the cycle after its grant and writes in the cycle
       after that.
   * - Words
     - One bit per 16-bit half. The watched word (row 0) also has an error
       state: clean, one flipped bit (CE) or two (UE). A bit can flip in
       any cycle, and every write leaves the word clean.
   * - Core port 0
     - Word loads of either row, raised until granted.
   * - Store queue
     - 2 entries, drained oldest first. Urgent when full or when the load
       or the DMA beat overlaps the oldest entry. A debug write enters the
       queue like a store, so it is a store commit in the model.
   * - DMA port
     - One beat at a time: a read, a whole-word write, or a partial write
       of the upper half of the watched word. A new beat can be presented
       in the cycle after a grant, which includes the locked cycle of its
       own read-modify-write.
   * - Scrub unit
     - A patrol read of row 0 can be raised in any cycle in which none
       waits. The repair slot is filled by a DMA or patrol read that finds
       a CE, in the cycle after its RAM access, and by a load error report
       in any cycle. A request expires one cycle after it is raised. A
       repair writes its word only when its locked read finds a CE.
   * - Sweep
     - The start pulse is accepted when the store queue is empty, also
       while a sweep runs. Each half-bank starts its sweep, from row 0, in
       the first cycle after the pulse in which it holds no lock. The
       repair slot is emptied by the pulse and takes no row until every
       half-bank has started. Patrol reads and repairs are not requested
       from the pulse until the last half-bank's sweep has been granted
       its last row.
   * - Ghost memory
     - Updated at each write grant, in grant order. A sweep grant writes
       zero. A partial write whose word turns out to be UE is taken back
       when the merge reads it, because that word is left as it was.

The load error report stands for a load or debug read whose CE is reported
when its line leaves E4, some cycles after the read, so the slot can take
any row at any time and the row may have been written since.

Timing model
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Size and behaviour
   * - Half-banks
     - Two, with 6 rows each for the sweep, and no data.
   * - Core ports and store queue
     - One input per half-bank, chosen afresh every cycle: idle, a
       request that ranks above DMA, or an urgent store.
   * - DMA port
     - One beat at a time to either half-bank, of whole or partial words,
       with or without an overlap that holds it until it is due.
   * - Scrub unit
     - A patrol read and a repair, each to either half-bank, which expire
       in any later cycle. A repair is raised only once every half-bank
       has started its sweep.
   * - Sweep
     - As in the data model, with a start pulse accepted in any cycle.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Data
     - Timing
   * - A repair writes back the value of the last write granted before it,
       with only the flipped bit removed
     - yes
     -
   * - Every read (load, DMA read, patrol read, merge and repair read)
       returns the latest write granted before it, and the RAM equals the
       ghost memory whenever no write is in flight
     - yes
     -
   * - One RAM access a cycle, none in a locked cycle
     - yes
     -
   * - DMA waits at most 3 cycles for a grant
     - yes
     - yes
   * - When a half-bank's sweep writes its last row, every row is zero
       except a row written by DMA after its own sweep write
     - yes
     -
   * - Every half-bank starts its sweep in the first or second cycle after
       the start pulse
     - yes
     - yes
   * - No half-bank holds a lock in the cycle in which its own sweep starts
     - yes
     - yes
   * - No repair is granted from the start pulse until the last half-bank's
       sweep has been granted its last row
     - yes
     - yes
   * - A DMA lock in a sweeping half-bank is granted only in DMA's due slot
     - yes
     - yes
   * - A half-bank's sweep ends within 2 x rows cycles of its own start
     - yes
     - yes

A sweep's length is counted from the half-bank's own start, the start
cycle being the first, up to the grant of its last row. A restarted
half-bank counts again from its new start.

Whether a DMA write granted during the sweep survives follows from the
ghost memory. It survives when its row was swept before its grant and is
zeroed otherwise, and the sweep-end check above then holds. The timing
model has no data, so this outcome is checked in the data model only.

Left out
~~~~~~~~

The data model has one half-bank in ``make model``, because two make it run
past five minutes. With one half-bank the per-half-bank start and a start
that waits for all half-banks are the same rule. The data model was run
once with two half-banks (constant ``HalfBankCount`` set to 2) under the
earlier start rule, in which all half-banks started together and DMA
partial-word writes were granted only in DMA's due slot until then. It
found no error in 15,006,648 states and 306,921,531 rules fired, in 21
minutes. That run has not been repeated with rule 12 below. The timing
model covers what needs two half-banks (the lock check at each half-bank's
start and DMA beats that alternate between them) in every ``make model``
run, without data. Neither model has the DAB, port 1, the store queue's age
rule (so store waits are not bounded here), EN clear, the patrol order and
its interval timer, or core reset. Patrol reads may be raised in any cycle
instead of once a slot, which includes every real timing. Only the watched
word takes errors and partial writes.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Target
   * - ``dmem_scrub.m``
     - 615,827
     - 7,634,357
     - 21 s
     - ``model-scrub``
   * - ``dmem_sweep.m``
     - 90,327
     - 15,445,917
     - 32 s
     - ``model-sweep``
   * - ``dmem_sweep.m``, whole-word DMA only
     - 9,648
     - 1,128,816
     - 2 s
     - ``model-sweep-whole-words``

They were measured with ``make model`` (2 verifier threads) on the same
machine as the models above. The whole target, with all the variants that
must fail, took 5 minutes. A start that waits for a cycle in which no
half-bank holds a lock fails the timing model's start bound, and a sweep
length of 5/3 x HB_ROWS fails its length bound. The models run with rules
12 to 14 below and find no error.

Rules settled by the scrub and sweep models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

12. Each half-bank starts its own sweep in the first cycle after the start
    pulse in which that half-bank holds no lock. Because a lock lasts one
    cycle, every half-bank starts in the first or second cycle after the
    pulse. Until every half-bank has started, no repair is granted, the
    repair slot is emptied and patrol pauses. A DMA partial-word write
    keeps its usual rank in a half-bank until that half-bank's sweep
    starts, and is granted only in DMA's due slot while it sweeps. A start
    pulse while a sweep runs starts every half-bank again from row 0 by the
    same rule.
13. A half-bank's sweep ends within HB_ROWS + ceil(HB_ROWS / 3) cycles
    of that half-bank's own start when DMA writes whole words (checked at
    6 rows by ``model-sweep-whole-words``), and within 2 x HB_ROWS cycles
    when every DMA beat is partial. Both bounds hold from each half-bank's
    own start, so the last sweep ends within 2 cycles more of the start
    pulse. The beat that follows a partial write is presented in the
    locked cycle and counts it as waiting, so a due slot and its lock take
    2 of every 4 cycles.
14. A CE found during the sweep, by a DMA read in its due slot or by a
    load in a half-bank whose sweep has ended, fills the repair slot once
    every half-bank has started. The repair is requested once the last
    sweep ends, and if its row was zeroed meanwhile it finds no CE and
    writes nothing.

Scrub and sweep counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make model`` runs each variant below and fails if its counterexample is
no longer found. Cycle 0 is the first cycle of the trace.

Repair granted whatever DMA has waited
   Target ``model-scrub-repair-ignores-dma`` (and
   ``model-sweep-repair-ignores-dma``). A DMA read of row 0 has waited 2
   cycles when an expired repair of row 0 is granted (cycle 0). Cycle 1 is
   the repair's locked cycle, so DMA, due in cycle 1, is granted in cycle
   2 after waiting 4 cycles.

   Test: preload one flipped bit in a word of row 0 of half-bank 0, set EN
   and SCRUB with ILOG 4, and issue single-beat DMA reads of that row back
   to back while core port 0 loads from the same half-bank every cycle.
   Expected: every DMA beat is granted within 4 cycles of reaching the data
   memory, and the row is repaired.

Sweep started during a lock
   Target ``model-scrub-sweep-in-lock``, in which a half-bank starts its
   sweep in the cycle of the start pulse whatever its locks. A DMA partial
   write granted in the cycle before the pulse locks the pulse cycle, in
   which the sweep starts. The start check fails.

   Target ``model-sweep-start-in-lock`` makes the same start, leaves out
   the start check and shows the cost. A repair granted with DMA at wait 1
   in the cycle before the pulse locks the pulse cycle (cycle 0), in which
   the sweep starts. DMA is due in cycle 1 with a partial write, which
   locks cycle 2, and partial writes then take every fourth cycle and the
   one after. A half-bank's sweep of 6 rows takes 13 cycles, one more than
   rule 13 allows. Under rule 12 the sweep starts in cycle 1, and the same
   traffic takes 12 cycles, within the bound.

   Test: write INIT with an MTS while a partial-word DMA write stream runs
   into one half-bank. Expected: INIT_BUSY clears within
   2 + 2 x HB_ROWS cycles of the MTS commit.

Partial DMA writes hold off a common sweep start
   Target ``model-sweep-pending-locks``, in which every half-bank waits for
   a cycle in which no half-bank holds a lock, and a DMA partial write
   keeps its usual rank until then. A burst whose beats alternate between
   the two half-banks of a bank keeps a lock in one of them in every
   cycle. The variant allows a wait of 4 cycles and still fails.

   .. list-table::
      :header-rows: 1

      * - Cycle
        - Half-bank 0 (even)
        - Half-bank 1 (odd)
      * - 0
        - start pulse, partial write of row r granted
        - start pulse
      * - 1
        - locked, sweep waiting
        - partial write of row r granted
      * - 2
        - partial write of row r + 1 granted
        - locked, sweep waiting
      * - 3
        - locked, sweep waiting
        - partial write of row r + 1 granted

   The pattern repeats for as long as the beats arrive, so the sweep does
   not start and INIT_BUSY stays set. Under rule 12, half-bank 1 starts in
   cycle 1 and half-bank 0 in cycle 2, and each takes DMA's beats only in
   their due slots from then on.

   Test: a DMA write burst of 256 beats, every beat with strobes
   0x3333_3333 (the low half of each word), into bank 1 with the beats
   arriving back to back, and an MTS that sets INIT after the tenth beat.
   Expected: INIT_BUSY clears within 2 + 2 x HB_ROWS cycles of the MTS
   commit while the burst is still running.

Sweep length with partial DMA writes
   Target ``model-sweep-slow-figure``, found with the specification's
   bound of 5/3 x HB_ROWS cycles, which assumes that DMA's wait starts
   after the lock. A half-bank of 6 rows sweeps row 0 in cycle 0. A DMA
   partial write, due, is granted in cycle 1 and locks cycle 2. Rows 1 and
   2 follow. The next partial beat, presented in cycle 2, is due and
   granted in cycle 5 and locks cycle 6. Rows 3 and 4 take cycles 7 and 8,
   DMA takes cycle 9 and row 5 cycle 10, 11 cycles against a bound of 10.
   Rule 13 gives the bound.

   Test: the INIT sweep with a DMA stream of partial-word writes into one
   half-bank. Expected: that half-bank's sweep ends within 2 x HB_ROWS
   cycles, and every DMA beat is granted within 4 cycles.

Data cache model
----------------

The ordering of the data cache was model-checked before its RTL was
written. ``dcache_pipeline.m`` holds execute stages E1 to E4 with the cache,
its lookups, refills, store updates and invalidations, the overlap check and
the freezes and waits of :doc:`microarchitecture`, one clock edge per
transition. The AXI master makes one transfer at a time, and the response
can come in any later cycle. Data is kept for one word of line A, with one
bit per value, and the loads of that word write one register that a later
line reads.

Parts
~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Size and behaviour
   * - Cache
     - One set of 2 ways holding lines A, B and C, with valid and tag bits,
       the LRU bit and the watched word of A. Line D maps to a second set,
       which is not kept, and always hits.
   * - Lines
     - Port 0 loads A, B or C or stores 0 or 1 to A. Port 1 holds nothing,
       a load of A or a load of D. A consumer line reads the register that
       loads of A write, and enters E1 exactly when its producer, a cached
       load of A, enters E4.
       An MTS writes DCCTL with EN set, with EN clear, or with EN and INV
       set. With EN clear a line holds only one access, on port 0 and to A.
       At most three lines are in E1 to E4 at once.
   * - E1
     - EN is taken from the committed value. The line requests the cache for
       one set a cycle, port 0 first and port 1 with it when both are in
       one set, and the grant is registered. Nothing is granted while E3
       holds a cached access whose lookup is stale. A load whose line is
       stored by an older line in E2, E3 or E4 is not granted, but its set
       is still read. A consumer forms its operand from E4's load register
       or from the register file.
   * - E2
     - The granted read takes the valid, tag and watched bits of both ways.
       A line with an access left ungranted waits in E2 and requests from
       there, checked against stores in E3 and E4. E1 waits with it and a
       bubble enters E3.
   * - E4
     - One action a cycle. Loads are served in port order. A stale lookup is
       read again first, in a cycle in which no granted read drives the
       RAMs, and a miss is refilled. Port 0's re-read also answers port
       1's stale lookup of another cache line of the same set. Without a
       re-read of port 0, port 1's stale lookup of another cache line is
       read again in the cycle in which port 0's refill starts. The store
       or uncached access comes last. A cached store updates its way and
       its LRU bit at OKAY and invalidates the way at an error. A fill
       marks every lookup of its set that is made and not yet served as
       stale, except a lookup of E4's own line of another cache line that
       missed or hit the other way. Load hits make their ways most recent
       at commit, port 0 first.
   * - Freeze
     - E4 freezes the pipeline while its line cannot commit. A frozen
       pipeline makes no cache request.
   * - MTS
     - At commit, younger lines are flushed, and every valid bit is cleared
       in the next cycle when INV is written or EN is set while clear. The
       next line can enter E1 in the cycle after the commit. An MTS is
       issued only into empty stages E1 to E3.
   * - Bus
     - Refills, stores and uncached loads of A read and write the memory
       word. Cached transfers can end with an error, which faults the line
       and flushes the younger ones. Another master can flip the memory
       word in any cycle without a new line (switch ``OtherMaster``).
   * - Reference cache
     - Serves each line when it commits or faults, as one that looks up
       afresh: its loads in port order, refilling on a miss, then its store,
       then the LRU bits of its hits.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Checked
   * - A load of A returns the latest accepted write
     - when the load is served, against the memory word
   * - A consumer takes the value of its producer
     - at the consumer's commit, against the register
   * - No set holds one line in two valid ways
     - every state
   * - A store update or invalidation lands in the way that holds its line
     - at the write response
   * - Tags, valid bits and the LRU bit equal the reference cache's, and
       refills are made exactly where the reference misses
     - when each line commits or faults
   * - While EN is set, a valid copy of A equals the memory word
     - every state outside the invalidation cycle
   * - At most one access to the cache RAMs a cycle (granted read, re-read,
       fill or store update)
     - every cycle
   * - Read data, beats and write responses arrive only for a line that
       waits for them, and one bus transfer is outstanding at most
     - at each arrival and each transfer
   * - A line waits in E2 at most 4 cycles that are not frozen
     - every state
   * - E4 holds a line at most 7 cycles with no bus transfer outstanding
     - every state

With another master writing, a load of A and a cached copy of A are checked
only until the first such write after the last invalidation, because
software invalidates before it reads data that another master wrote. The
two bounds stand in for deadlock detection. Together with a bus that
answers, they let every line commit.

Left out
~~~~~~~~

The model was cut to finish within five minutes. It keeps one set, so
accesses in different sets only make the E2 wait, and a stale lookup of
port 1 in another set than port 0's does not arise. Port 1 has no stores and
no loads of B or C, stores go only to A, and no line holds two stores. At
most three lines are in flight, which still holds a refill in E4, a waiting
line in E2 and a consumer in E1. An MTS holds no access and is never behind
another line. There are no device addresses, uncached transfers always
answer OKAY, and ``make model`` runs without the other master. The model
has no data memory, store queue, DMA, DAB, half-bank arbitration,
interrupts, debug access, core reset or exceptions other than bus errors.
Counters and the 6-cycle miss goal are not checked.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Target
   * - ``dcache_pipeline.m``
     - 3,837,738
     - 12,652,008
     - 88 s
     - ``model-dcache``

It was measured with ``make model-dcache`` (2 verifier threads) on a
machine shared with other runs, and found no error. Its target, with the
seven variants that must fail, took 266 s. With another master writing
(``OtherMaster`` set to true) the model was run once, outside ``make
model``. It found no error in 10,393,706 states and 48,783,830 rules
fired, in 271 s.

Rules settled by the cache model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

15. E4 serves a line's cached loads in port order. A load is served when it
    holds a hit from a lookup that is not stale, or when its refill's beat
    returns. Port 1 loading the line of port 0 shares its lookup, re-read
    and beat, and makes no LRU update of its own. Port 1 loading another
    line of port 0's set takes its answer from port 0's re-read, and a
    refill of port 0 may then make that answer stale as rule 16 says.
16. A fill makes stale every lookup of its set that has been read and not
    yet served. The refill of the line in E4 writes only its victim way,
    so that line's own lookup of another cache line stays as it is when
    it missed or hit the other way. Its lookup of the refilled cache line
    and a hit in the victim way are stale (see Counterexamples).
17. A re-read takes one cycle, in which the tags and data of the set are
    read. It waits while the registered grant drives the RAMs, also when
    the grant's read is discarded for an overlap. No lookup is granted
    while E3 holds a cached access whose lookup is stale, so a line that
    enters E4 with one re-reads in its first frozen cycle.
18. The overlap check uses the stages at the start of the cycle. A load
    waits through the commit cycle of the store's line and is granted in
    the next cycle, so its read follows the store's update.
19. When both ports of a line hit different ways, port 1's way is most
    recent after commit. Hits are applied after the line's store update.
20. A line that faults on a refill keeps the fills made before it. A write
    error invalidates the way that the store's lookup or re-read found.
21. A consumer held in E1 by an E2 wait and a freeze at once re-forms its
    operand from E4's load register in the commit cycle of its producer,
    when that register holds the refilled word.

Cache counterexamples
~~~~~~~~~~~~~~~~~~~~~

``make model`` runs each variant below and fails if its counterexample is
no longer found. In the tests, lines C and A map to one set and line D to
another, and every line named is a single line of the program.

Stale miss trusted
   Target ``model-dcache-trusted-stale``, in which a lookup is trusted even
   when a fill of its set came after it. Two loads of B in consecutive
   lines both miss in E2. The first refills B, and the second refills it
   again into the other way. The two verifier threads can reach the case
   of the next entry first, and either one passes the target.

   Test: with the cache empty and EN set, load a word of line B in two
   consecutive lines. Expected: one refill (DC_REFILL rises by 1), and both
   loads return the word. A directed test of the review's case, a load
   that hits a line which an older refill evicts, goes with it. Expected
   there: the younger load refills its line into the other way, so
   DC_REFILL rises by 2. ``tb-case-dc_stale_hit`` covers both in its DC13
   and DC12 parts, with the younger load one line behind the miss.

Store lookup trusted after its own line's refill
   Target ``model-dcache-own-fill-trusted``, in which a fill leaves the
   lookups of its own line trusted. A line stores to A on port 0 and loads
   A on port 1 with A absent. Port 1 refills A, and the store keeps its
   miss. An error response to the store then leaves A valid, and with
   OKAY the cached copy keeps the old word.

   Test: with A absent, a line that stores a new word to A on port 0 and
   loads that word on port 1, followed by a load of it. Expected: the
   line's load returns the old word and its store updates the filled way,
   so the next load hits and returns the new word. Where the memory model
   can fail the write alone, the line faults and the next load misses.
   ``tb-case-dc_store_policy`` covers the OKAY response in its DC20 part.
   The error response is not tested, because the testbench memory fails
   reads and writes of an address alike.

Load granted past an older store
   Target ``model-dcache-no-overlap-wait``, in which a cached load does not
   wait for an older store of its line. Line 1 loads A on both ports and
   refills it. Line 2 stores a new word to A, and line 3, right behind it,
   loads A. Line 3 reads the cache in E2 while line 2 is in E3, before
   line 2's OKAY update, and returns the old word.

   Test: the three lines above with A absent at the start. Expected: line
   3 waits in E2 until line 2 has committed, then hits and returns the new
   word, with one refill in all. ``tb-case-dc_store_policy`` covers it in
   its part of DC19 behind a refill.

E4 re-read in the first cycle of a freeze
   Target ``model-dcache-reread-in-freeze``, in which E4 reads the RAMs
   again as soon as its line arrives and a lookup is granted while E3
   holds a stale one. Line 1 loads C on port 0 and D on port 1 and waits a
   cycle in E2. Line 2 loads A and misses. Line 3 follows after one line
   without memory access and loads A. Line 1's refill makes line 2's
   lookup stale. In line 1's commit cycle line 3 is granted, and in the
   next cycle line 2 re-reads in E4 while line 3's read drives the RAMs.

   Test: with the cache empty, the lines above with a line without memory
   access between lines 2 and 3. Expected: line 3 is not granted while
   line 2 is in E3, line 2 re-reads in its first frozen cycle and refills
   A, and line 3 asks again from E2 after line 2 commits and hits, so
   DC_REFILL rises by 2, and both loads of A return its word.
   ``tb-case-dc_busy_freeze`` covers it in its last part, with D present,
   and checks the rise of STALL_FRZ.

Own hit in the victim way trusted
   Target ``model-dcache-own-fill-victim-trusted``, in which a refill
   leaves its own line's hit in the victim way standing. A line loads C
   on port 0 and A on port 1, with A in the least recent way. Port 0
   refills C over A, and port 1 keeps its hit of A, where the reference
   misses and refills A.

   Test: case DC11 of :doc:`memory`. Expected: refill N is followed by
   refill L, so DC_REFILL rises by 2. ``tb-case-dc_two_ports`` covers it in
   its DC11 part.

Held operand kept
   Target ``model-dcache-operand-kept``, in which a line held in E1 by an
   E2 wait keeps the operand of its first such cycle. Line 1 loads A and
   misses. Line 2 follows after one line without memory access and loads
   B on port 0 and D on port 1. Line 3 reads line 1's destination and enters E1 as line 1 enters E4
   and line 2 starts its E2 wait. Line 1 commits while the wait still
   holds line 3, which then leaves E1 with the value it took before the
   beat.

   Test: the lines above with A absent, line 3 once as an ALU operand, once
   as store data, once as a branch condition and once as a J pointer for
   the next address. Expected: line 3 uses the word loaded by line 1.
   ``tb-case-dc_operand_wait`` covers it with its pattern ``nc``.

EN set without invalidation
   Target ``model-dcache-enable-keeps-lines``, in which only INV
   invalidates. A load fills A, an MTS clears EN, a store writes a new word
   to A on the bus, and an MTS sets EN. A then holds the old word with EN
   set.

   Test: the sequence above followed by a load of A, and the same with a
   debug write of A in place of the store. Expected: the last load misses
   and returns the new word. ``tb-case-dc_en_toggle`` covers both, as DC35
   and DC36.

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

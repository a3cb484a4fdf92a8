Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and who reported only faults they could show
with a failing case. A second review of the plan followed, and later
changes were reviewed in the same way. Each row below gives the case, its
severity, the fix now in the design, and the test or run that covers it.
A run outside ``make test`` is named by its make target. Each test and run
named passes at this revision, except where :doc:`known_issues` says
otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A mispredicted branch in a loop body, or a return from interrupt,
       restores fetch's loop counter from the committed copy while
       loop-end lines are still in flight, so the loop runs up to four
       extra passes.
     - critical
     - Three copies of both counters (fetch, E1, committed); a flush from E1
       restores fetch from the E1 copy, a flush from E4 restores both from
       the committed copy.
     - test-loop-ctrl (restores of the three copies against a model);
       tb-case-irq_one_line_loop (returns from interrupts cut into a
       one-line loop); tb-random-full (loops whose exit from a register
       count is corrected in E1, in lockstep)
   * - R2
     - A committed store starves in the store queue while both ports load
       from its bank every line; an uncached doorbell then starts an SoC
       DMA that reads stale data.
     - critical
     - Urgent queue when full, when a load or DMA access overlaps its
       oldest entry, or after 8 cycles of waiting; uncached accesses wait
       for an empty queue.
     - test-mem-sq (urgency after 8 cycles); test-mem-arb;
       tb-case-dma_order (a DMA read after an uncached doorbell returns
       the store made before it)
   * - R3
     - The accumulate forward was positional, so a stall between two MAC
       lines lost the first line's products.
     - major
     - The E3 accumulate step takes the accumulator from E4 when E4 writes
       it, else from the register.
     - test-mac (random freeze, wait and kill between accumulating lines)
   * - R4
     - DMA into the program TCM had no service bound while a one-line loop
       fetched every cycle.
     - major
     - The program TCM arbiter gives DMA priority after three cycles of
       waiting.
     - test-imem (longest DMA wait 3 cycles)
   * - R5
     - A DAB fill in flight escaped the clear of a store drain or DMA write
       to its row, and stale data were returned later.
     - major
     - A write to a row that a DAB holds or is filling clears the row or
       cancels the fill.
     - tb-case-dab_clear; test-mem-lsu (DAB loads while DMA rewrites their
       rows); make model (late-clear variant fails as it must)
   * - R6
     - AXI transactions outstanding across a core reset were answered or
       written after it.
     - critical
     - rst_ni is ARESETn of both AXI interfaces and resets their peers;
       nothing from before a reset is answered after its assertion or
       written after its second clock edge.
     - tb-reset-core; tb-reset-full (core resets with a refill, an
       uncached access and DMA bursts in flight); test-sys (AXI master reset
       at any phase); test-mem-dma (resets under traffic)
   * - R7
     - Uncached loads made in E1 popped a peripheral FIFO twice when the
       line faulted late and was re-run.
     - major
     - Uncached accesses are made from E4 when the line is oldest, the queue
       is empty and no other exception can arise; two in one line fault
       first.
     - tb-case-unc_late_fault (an overflowing FMA or a trap beside an
       uncached load or store, and lines with two uncached accesses, with
       every uncached AXI transfer counted against committed accesses and a
       read that pops a counting word); test-mem-lsu (uncached requests made
       only for the line in E4); tb-random-full (faulting lines with two
       uncached accesses in lockstep)
   * - R8
     - Debug entry as the highest interrupt never took effect in a level-7
       handler and overwrote its return register when forced.
     - major
     - Debug entry is separate and unmaskable with its own saved PC and
       level.
     - tb-case-dbg_halt_l7 (three halts over APB inside a level-7 handler
       that interrupted a level-2 one: DLEVEL, DPC and every interrupt return
       register read back, then both returns in lockstep);
       tb-case-dbg_halt_irq (a breakpoint halt inside a level-4 handler);
       tb-random-debug (halts among random interrupts of random levels)
   * - R9
     - Debug memory access could not reach the program TCM, and a faulting
       debug access overwrote the program's exception state.
     - major
     - Debug reaches the TCM through its arbiter; a faulting debug access
       ends with PSLVERR and changes no state.
     - test-sys (debug TCM access and PSLVERR rules); test-imem (debug
       through the TCM arbiter); tb-random-debug (program TCM reads and
       writes and refused accesses over APB, in lockstep)
   * - R10
     - E1 missed 2.78 ns with bypass, pointer add, overlap check,
       arbitration and SRAM address in series, and the same-cycle hold
       fanned out to about 2,900 flip-flops.
     - critical
     - The grant is registered in E1 and the SRAM address driven in E2; a
       lost grant or overlap is flagged in a register and the line waits in
       E2.
     - make pnr: the whole core meets 2,780 ps at both corners with the
       registered grant and E2 wait in place; make synth
   * - R11
     - Interrupt latency reached 23 cycles behind a full store queue and
       older store lines.
     - major
     - The interrupt goes in front of the oldest line that has neither
       reached E3 nor been granted memory; the vector fetch starts at once.
     - tb-case-irq_latency_stores (a loop of 8-word stores into one
       half-bank with a load that overlaps the oldest queued store: at most
       15 cycles at issue running, 11 from IDLE); tb-case-irq_latency (14
       running, 11 from IDLE)
   * - R12
     - 32-bit write enables were required of RAM macros that have no write
       mask.
     - major
     - Data memory from 32-bit-wide macros; the program TCM writes whole
       rows and does read-modify-write for partial ones.
     - test-mem-macros (DMA on the tiled 32-bit macros); test-imem
       (read-modify-write)
   * - R13
     - Branches resolved in IS saw a delay of 5 after a J-unit result
       instead of 1.
     - major
     - Branches, loop tests and indirect targets resolve in E1 from bypassed
       operands.
     - tb-case-branch_delays (J and K compares to branches at distances 1
       to 3, an ALU compare to a branch, a jump through a J register and
       LOOPs counted from a J register written by the line before, each
       timed by the core's counters with mispredicts counted apart);
       test-scoreboard; tb-case-delays (29 producer and distance pairs)
   * - R14
     - The alignment buffer was claimed to hide every taken-branch bubble,
       which is false for short loops closed by a branch.
     - minor
     - One fetch cycle per BTB-predicted taken branch is stated; kernels
       use zero-overhead loops.
     - tb-fir-fp32 (efficiency from the counters, bubbles included);
       tb-case-btb_taken_bubble (cycles a pass of loops closed by a
       branch, from the core's cycle counter)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - Q1
     - An interrupt placed in front of a line in E2 of a one-line loop left
       no counter copy with the committed passes: the E1 copy counts one
       pass too many and the committed copy lags by the lines still to
       commit.
     - major
     - After the older lines commit, the committed counters are copied into
       the E1 and fetch copies before the handler's first line issues.
     - tb-case-irq_one_line_loop; tb-case-irq_nested_loop
   * - Q2
     - An interrupt accepted while the line that disables its source was in
       E3 was still entered after that line committed.
     - major
     - After the older lines commit, the entry is checked again under the
       committed state and cancelled if it no longer qualifies.
     - tb-case-irq_disable
   * - Q3
     - A one-line loop storing to one word every cycle kept a store to that
       word in the queue, and an overlapping DMA access waited without
       bound.
     - major
     - A DMA access that has waited three cycles is granted even if it
       overlaps queued stores; the outcome follows grant order.
     - make model (plan's rule variant fails, fix passes); tb-case-dma_word;
       test-mem-lsu
   * - Q4
     - The asynchronous assertion of one reset changed signals crossing into
       the other domain inside the setup window of its flip-flops.
     - major
     - Each reset is taken through one synchronizer, whose output clears
       the registers of its domain on clock edges, and the crossing
       signals are forced idle from the second clock edge after the reset
       asserts; the port behind it refuses transfers at once. The port
       registers of the AXI interfaces and of the APB port are cleared at
       the assertion of rst_ni and of dbg_rst_ni by port resets that their
       synchronizers see first, and the core and the debug unit take them
       only through registers of their own.
     - tb-reset-core; tb-reset-dbg; tb-reset-ports; test-sys (each reset
       alone at any clock phase, APB writes cut by a debug reset); make
       formal (rdc, rdc_ports)
   * - Q5
     - A debug reset alone cleared the saved resume PC and level of a core
       halted inside an interrupt handler.
     - major
     - DPC and DLEVEL are core state on rst_ni and survive a debug reset.
     - tb-case-dbg_halt_irq (a debug reset of a core halted inside a
       handler resumes at DPC); tb-reset-dbg

Third review
------------

The changes that shortened the E1 paths, the front end's loop setup and
return stack, the cache invalidate, the memory depths and the boot flow were
reviewed in the same way, from the requirements, the plan and the changed
manual.

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - A core held halted from reset, with its flip-flops at X, took X from
       unreset sequencer fields into the commit pipeline and from there
       into the fetch address and the AXI master's AR valid, and a DMA
       write into the program TCM was never answered.
     - major
     - The sequencer's E1 line fields are reset, the program memory's
       response flag follows a grant only, the loop setup register loads
       only when valid, and a halted core makes no fetch request.
     - tb-boot-x; make gate (outside CI)
   * - T2
     - The list of known issues still named faults that the changes had
       closed, and missed the new weaknesses.
     - minor
     - The list was rewritten with the changes, and a target listed as
       failing that passes now fails the test run.
     - make test (a target of ``dv/known_failures.txt`` that passes, or
       that is not in the suite, is an unexpected result)
   * - T3
     - Two rules gave the instruction-cache depth, one of which allowed a
       64 KB cache and the other a depth that no macro could build.
     - minor
     - One parameter of the core, a power of two from 16 to 128, exactly
       128 with the ASAP7 macros.
     - test-icache-16; make lint
   * - T4
     - A return in E2 when an interrupt is placed in front of it has
       already popped the return stack, so after the handler returns it
       pops again.
     - minor
     - At the cut the stack is restored from its committed copy, which
       lacks only the calls and returns of older lines still committing;
       this costs mispredicts inside the handler only and is listed in
       :doc:`known_issues`.
     - tb-case-ras_irq
   * - T5
     - A LOOP that takes its count from a J register cannot be set up from
       the fetch block, so its exit is corrected in E1 at the cost of a
       mispredict, against the claim that loop setup costs no cycle.
     - minor
     - The claim is limited to LOOPs with an immediate count, and the
       exception is listed in :doc:`known_issues`.
     - tb-case-loop_nest (immediate counts)
   * - T6
     - A breakpoint written while the line at its address is in E1 had no
       stated outcome.
     - minor
     - A setting applies to every line fetched after its APB transfer, and
       a line fetched earlier may see either setting (:doc:`debug`).
     - tb-case-bp_running (six breakpoint settings written over APB while a
       36-line loop runs, each halting at its line with the line committed
       at most once after the write)
   * - T7
     - The boot flow resumed the core after the last DMA write response,
       but the manual did not say that the response follows the write.
     - minor
     - A write's B response is sent only after the grant of its last beat
       (:doc:`interface`).
     - make formal (dma_slave: each B response follows its burst's last
       beat into memory); tb-boot-full; tb-boot-min

Half-precision review
---------------------

The plan's packed FP16 and BF16 operations were reviewed in the same way
before their design work, from the requirements and the plan's section on
them.

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H1
     - A packed BF16 FMUL of 0x7000 by 0x7000 (2^97 x 2^97) must give
       +infinity with OF and NX. With an 8-bit exponent path the product
       exponent 321 wraps to 65 and the lane returns about 2^-62 with no
       flag. BF16 products down to about 2^-266 and FMA alignment
       differences of about 520 do not fit either.
     - major
     - Each half datapath has a signed exponent path as wide as the
       binary32 datapath's (11 bits) and clamps the alignment shift.
     - test-fma-half (the H1 operands against values worked out from the
       specification and against the model); test-mac (the same
       operands through the MAC unit in all five rounding modes)
   * - H2
     - A widening FMA from FP16 half 1, and the FP16 to binary32
       conversion, put a four-way format and half select between the E1
       bypass mux and every binary32 multiplier input, lengthening the
       load bypass into an FP lane. A result select after the E4 register
       would lengthen the write-through the same way.
     - minor
     - The format and half of each source are decoded in IS into
       registered one-hot selects that feed the multiplier through one
       AND-OR, the FP16 rebias is part of the exponent constant, and the
       binary32 or half result is selected in E3, before the E4 register.
     - make synth and make synth-unit of the compute block, worst
       binary32 and half paths before and after; make pnr (every binary32
       path of the lanes has non-negative slack in the whole-core layout)
   * - H3
     - BF16 vectors from the project's own rational reference alone would
       pass a misreading shared by the model and that reference (a
       round-to-max-magnitude tie, tininess on a conversion near 2^-126).
     - minor
     - BF16 conversions and the widening BF16 forms are checked against
       softfloat. The rational reference serves packed BF16 arithmetic
       only, and is itself checked against softfloat on every binary16
       operation and on binary32 to BF16 conversion in all five modes.
     - test-half-ref; test-model-half; test-mac (vector sources as
       stated)

Error correction, BTB and cache tags in RAM
-------------------------------------------

The plan's sections on the error correction of the data memory with patrol
scrub and on the BTB and cache tags in RAM macros were reviewed in the same
way, before the design work on the code. The reviewer reported the five
faults below, all in the error correction.

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - An 8-word DAB load from word 4 of an even row keeps both rows in its
       DAB. The next DAB load takes words 4 to 7 of the odd row from the
       DAB, where no decoder sat, so one flipped bit reached a register
       uncorrected and two raised no MEMERR. Rows filled while EN was clear
       were also served unchecked once EN was set.
     - major
     - A DAB holds its rows raw with their check bits, and each port
       decodes after the word by word choice between the DAB and the RAM
       and before the alignment rotate, with EN as it is then.
     - tb-case-ecc_dab_flip
   * - S2
     - A debug write reached the half-bank without check bits. Writing 0x1
       over a zero word left check bits of zero, the next load took the
       word for a CE and returned 0, and the repair then wrote 0 over the
       debugger's value.
     - major
     - A debug write enters the store queue on port 0 and is encoded with
       its entry, as a store is.
     - tb-case-ecc_debug_write
   * - S3
     - Software that loaded only its buffers by DMA and then set EN and
       SCRUB met false UEs. Patrol read rows never written, whose random
       check bits give a UE for 88 of the 128 syndromes, and set the UE
       flag and ``ecc_ue_o`` on its first visits.
     - major
     - EN needs only the words that software reads to have been written,
       and SCRUB needs the whole memory written, by the sweep or by
       whole-word writes.
     - tb-case-ecc_patrol_fir (tests with SCRUB set start with a sweep)
   * - S4
     - A sweep that granted only itself in every half-bank held off a DMA
       stream started beside INIT for the whole sweep, 1,024 cycles,
       against the bound of one DMA grant in every four cycles.
     - major
     - The sweep is a requester of each half-bank with its own row
       counter, ranked just below DMA that has waited three cycles, and DMA
       writes during the sweep take effect in grant order against its row
       writes. A half-bank's sweep ends within 4/3 x HB_ROWS + 1 cycles
       under whole-word DMA writes, and within 2 x HB_ROWS when every DMA
       beat is a partial-word write, whose locked cycle DMA's wait runs
       through.
     - tb-case-ecc_init_dma; test-mem-arb
   * - S5
     - A repair or DMA partial-word write granted in the cycle the INIT
       line committed still held its half-bank when the sweep wanted its
       first rows. The sweep fell behind, or a zero write was lost and
       random check bits stayed, or the repair wrote old data over a swept
       row.
     - minor
     - Each half-bank starts its sweep in the first cycle in which it holds
       no lock, so every lock in progress ends before the sweep's first
       write there. A start that waited for all half-banks at once could
       wait without end behind partial-word DMA beats that lock the two
       halves of a bank in turn. From INIT until the sweep ends no repair
       starts, patrol pauses and the repair slot is emptied.
     - tb-case-ecc_init_repair; tb-case-ecc_init_dma; make model

The reviewer worked a repair against a store drain, a DMA write and a debug
write to the same word, the DMA bound under locked repairs and DMA
partial-word writes, and patrol progress under a FIR that keeps both ports
busy, and found that they hold. The cost of the decoders on the E3 load path
could not be judged without the access time of the macros, and its budget
is given in :doc:`microarchitecture`.

The reviewer found that the BTB update holds without a read of the array,
provided that the allocation write reaches the RAM on the clock edge of the
redirect. Every allocation then comes from a mispredict, which flushes every
younger lookup, and one branch never holds two entries (:doc:`memory`).
tb-case-btb_seq_target and tb-case-btb_self_block cover that rule.

Four-block build
----------------

The plan's four-block build was reviewed in the same way before any of its
design work, by a reviewer who had the requirements, the whole plan, and the
instruction set, programming model and microarchitecture chapters with the
synthesis figures. The reviewer reported the three faults below. The tests
named for them are described in :doc:`verification`.

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - B1
     - The plan's scoreboard tracked the accumulators. Two lines of MACL.SS
       into XA0 to XA7 and YA0 to YA7 back to back then waited three cycles
       each, so the inner loop of the 16-bit FIR ran one MAC line in four.
       The plan also left out ZF and WF, and a BR on ZF in the line after a
       compare on Z read a stale flag.
     - major
     - The scoreboard covers X, Y, Z, W, J, K, the base and length
       registers and the six flag registers, with ZF and WF at the delays
       of XF and YF. The accumulators stay outside it and are forwarded in
       E3 as in the two-block build.
     - tb-case-pair_scoreboard; tb-fir-q15-b4
   * - B2
     - The table of pair fields contradicted itself and left lines
       undecided. A BR on pair 1's flags was legal by one row and illegal
       by the rule that sequencer instructions take pair 0, and a load with
       a pair field was legal by its route and illegal by the rule that
       address-unit instructions take pair 0. Routes 4 and 5 with pair 1,
       and the fields of positions past the end of the line, fell under no
       row. The model and the RTL could then fault on different lines, and
       the lockstep run would fail with no rule to decide between them.
     - major
     - The table is keyed on class and route. BR with conditions 0 to 7
       takes pair 0 or 1. Routes 4 and 5, every other SEQ operation, AGU
       and IMMX take pair 0 only. Fields past the end of the line must be
       0. The field encodes 0, 1 and 2, and 3 is illegal (:doc:`isa`, Pair
       prefix).
     - tb-case-pair_illegal; tb-case-pair_blocks; tb-random-b4
   * - B3
     - The prefix was first named BSEL, which is a shifter operation, so
       the rule that makes the prefix illegal in the two-block build
       outlawed a legal instruction, and the encoder library, the project's
       only assembler, cannot give one name to two instructions. The claim
       that two-block programs run unchanged also covered tests that expect
       an encoding to fault which the four-block build makes legal (the
       prefix, MOVP and the quarter route).
     - minor
     - The prefix is named PAIR. The claim covers programs legal in both
       builds, and a test that expects a new encoding to fault runs on the
       two-block build only (:doc:`programming_model`).
     - tb-case-pair_two_block; tb-case-pair_compat;
       tb-b4-same-random_compat; tb-b4-same-random_irq_compat;
       tb-b4-same-random_long_compat

The reviewer worked the plan's budgets and found them reachable. The
four-block 16-bit FIR runs one MACL or MACH on all four blocks each line,
fed by a DAB split load on each port. That is 51 lines for 32 outputs,
about 98% before the prologue, with 41 registers a block, and about 89% if
MACL and MACH must take an aligned rs2 and part of the coefficients is
reloaded. The FP32 matrix product, in tiles of 4 rows by 32 columns, runs
one FMA.B on all four blocks each line with 12 of 32 port slots used and 48
registers a block, about 98%. The copies of the load result register per
pair keep the load bypass into a block, the worst path of the two-block
build, as it is. Two timing risks were left open without a failing case:
the E3 path into pair 1's copy of the load result register, and the decode
path through the pair prefix in front of the scoreboard lookup.

Data cache
----------

The plan's data cache for external memory was reviewed in the same way
before its design work, by a reviewer who had the requirements, the whole
plan and the memory, microarchitecture, exception, ordering and
system-register chapters. The reviewer worked cases of the cache through
the pipeline and reported the four faults below. The tests named for them
are described in :doc:`verification`, and the cases they run are rows of
the table of cache cases in :doc:`memory`.

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - D1
     - The plan had the line that missed read its tags again in E4 as
       soon as the freeze began. In a loop that loads cached data every
       line, a load misses while a line two behind it is granted the cache
       in E1. In the first frozen cycle that younger line's registered grant
       drives the single-port data RAMs and the tag read port, so one of the
       two reads returns the wrong row. The younger load can then hit with
       the words of another address, or the older line can miss on a cache
       line just filled and fill it into the second way as well. A store
       reading its tags again meets the same clash. Both ports missing on
       one cache line also cost two refills, which broke the freeze goal.
     - major
     - A lookup is used as it is unless a fill of its own set came after it,
       so a plain miss needs no second read. E4 reads the cache RAMs only in
       a cycle in which no younger line's granted read drives them. No
       lookup is granted while the line in E3 holds a stale lookup, so that
       line's second read is made in its first frozen cycle. One refill
       serves both ports when they miss on the same cache line.
     - tb-case-dc_busy_freeze (DC44, DC7)
   * - D2
     - Clearing EN and setting it again left stale data in the cache. A
       load with EN set fills cache line X. EN is cleared, a store writes
       new data to X on the bus without touching the cache, and EN is set
       again. The next load of X hits and returns the old data. A debug
       write made while EN is clear does the same. A model written from the
       same rule would agree with the RTL, so lockstep could not see it.
     - major
     - A write that sets EN while it is clear invalidates every cache line,
       as a write of INV does.
     - tb-case-dc_en_toggle (DC35, DC36, DC37)
   * - D3
     - A consumer in E1 kept a wrong operand when a wait in E2 held it past
       a refill. Line A loads a register from a cache line that misses, B
       follows, W makes two loads from one half-bank, and C reads A's
       register. C enters E1 during A's freeze and forms the operand from a
       load register that does not yet hold the refilled words. The words
       arrive at the end of the freeze and A commits, but W's registered
       wait still holds E1. Under the rule of the time, which kept the
       operands of the first E1 cycle, C then went on with the old value.
     - major
     - A line held in E1, by a freeze or by a wait in E2, forms each
       operand again from the bypass in every cycle in which its producer
       is still in E2 to E4, the commit cycle included, and keeps the value
       once the producer has left (:doc:`microarchitecture`, Stalls).
     - tb-case-dc_operand_wait (DC45)
   * - D4
     - Hits taken from lookups that a refill had overtaken left the cache
       different from the model's. In one set, way 0 holds L and is least
       recent and way 1 holds M. Line 1 loads from N of the same set and
       misses. Line 2, right behind, loads from L and hits way 0 in E3.
       Line 1's refill puts N in way 0 and evicts L, and line 2 still
       commits L's correct words and makes way 0 most recent. Taken in
       program order, line 2 misses and refills L over M, so from then on
       the RTL holds N and M and the model N and L, and their hits, misses
       and bus reads differ.
     - medium
     - Every fill records its set. A lookup made before a fill of its own
       set is stale, and its line reads the set's tags again in E4 and then
       hits or refills. A refill leaves its own line's lookup of another
       cache line as it is when that lookup missed or hit the other way. A
       store updates the way that a lookup made after the last fill found.
       The cache then holds what a cache that served the committed lines in
       program order would hold.
     - tb-case-dc_stale_hit (DC11 to DC16)

The reviewer recomputed the budgets and found them reachable: the E3 load
path with the tag compare and way select beside the half-bank rows, the
clock, the macro counts, the DMA bound, the FIR goal with its coefficients
in the cache, and the interrupt limit with the data in the data memory. The
freeze goal of 6 cycles beyond the AR-to-R latency failed only when both
ports missed on one cache line, which the shared beat of D1 fixes.

Gaps closed after the reviews
-----------------------------

These weaknesses were found in testing and in the lists of known issues
rather than by a review, and are kept here with their fixes and tests.

.. list-table::
   :header-rows: 1
   :widths: 6 36 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - G1
     - The reset tests ran only on the build without the cache, so a core
       reset during a refill, with an uncached access or with DMA bursts
       outstanding was not seen at the top level.
     - major
     - Each reset alone on the full build with that traffic in flight,
       and an access on each port in the first cycle after each reset.
     - tb-reset-full
   * - G2
     - The model accepted any WATCH fault that the core reported and did
       not apply the debugger's writes.
     - major
     - Every APB transfer reaches the model, which predicts watchpoints,
       breakpoints, halts and the state after debug writes.
     - tb-random-debug; test-model
   * - G3
     - Interrupt latency was measured at commit less the execute stages,
       not at issue as the target states.
     - minor
     - Measured at issue with the core's cycle counter; the commit figure
       is a cross-check.
     - tb-case-irq_latency
   * - G4
     - The DMA slave accepted eight reads and eight writes at once, sixteen
       transactions against the limit of eight.
     - major
     - One limit of eight over reads and writes together, with the last
       slot taken in turns.
     - tb-case-dma_limit; make formal (dma_slave)
   * - G5
     - Code changed in external memory could not be fetched anew, and one
       round-robin victim counter let a miss in one set evict a hot line
       of another.
     - major
     - ICCTL.INV invalidates the cache, a refill in flight is dropped, and
       each set has its own pseudo-LRU tree.
     - tb-case-icache_inv; tb-case-icache_inv_refill; tb-case-icache_plru;
       tb-case-icache_plru_order
   * - G6
     - A flush from E4 left the calls and returns of discarded lines on the
       return stack.
     - minor
     - A committed copy restores the E1 and fetch copies at a flush from
       E4.
     - tb-case-ras_exception; tb-case-ras_irq
   * - G7
     - Some LOOP lines restarted fetch at the body, about two cycles, on
       every outer pass of a nest that shares its end line.
     - minor
     - Loops are set up from the fetch block in F2.
     - tb-case-loop_nest
   * - G8
     - A halt in the cycle after an RTI committed, and every step over an
       RTI, left DLEVEL at the level of the handler that had just returned,
       because DLEVEL was taken from STATUS before the halting line wrote it.
     - minor
     - DLEVEL is taken from STATUS in the cycle after the halt, when every
       line older than the halt has written it.
     - tb-random-debug (DLEVEL read after every step, seed 6 with random
       interrupts)
   * - G9
     - The target bits of the DMA slave's address queues were found from
       the port's inputs in the cycle a burst arrived, so the layout met
       them by only 63.7 ps of setup and missed hold on them by 121.8 ps.
     - major
     - AW, AR and W enter two-entry register slices at the port, whose
       ready outputs are flip-flops, and the target is found from the
       sliced address. B and the APB responses leave from flip-flops too.
     - test-mem-dma; make formal (dma_slave); make pnr (no input port
       within 250 ps of setup)

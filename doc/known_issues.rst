Known issues
============

Each entry names a missed target, a missing piece or a known weakness, with
its reason. ``make test`` runs every test and counts a failing one listed
in ``dv/known_failures.txt`` without failing the build.

Sign-off
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - 360 MHz in the slow corner
     - Met at reduced memory depths by the routed layouts of both builds
       (``make pnr`` and ``make pnr BLOCKS=4``). The full-size core is
       synthesized only (``make synth``): the synthesis tool's estimate of
       the layout meets 2,777.8 ps with 18 ps to spare on the default build
       and 36 ps on the four-block build, and with ideal clocks and wires
       by fan-out, before repair, the worst setup slack is -1,758.5 ps, on
       nets that synthesis leaves unbuffered. The full-size memories have
       not been laid out.
   * - setup margin of the layouts
     - The default layout meets setup at WC by +1.9 ps and the four-block
       layout by +0.7 ps, both on the load bypass from the load-store
       unit's E4 registers into the E2 product registers of the compute
       blocks. From the clock tree on the repairs keep the logic as it
       stands and only size cells and buffer nets (the synthesis README),
       and in these layouts they stopped short of the 50 ps that they aim
       for.
   * - layout repeatability
     - Layouts of nearly the same netlist can land far apart. On the
       previous revision's RTL a change of the commit unit's halt logic
       alone gave a layout whose global routing had seven times the
       overflow of the layout before it (14% of the die over capacity, up
       to 144% near x 160 um, y 358 um), and setup was missed by 412.9 ps
       after that step's repair. The layout after it, on the same
       settings, left 2.5% of the die over capacity and passed. What
       crowded that spot was not traced. On this revision's RTL the
       four-block layout at the default build's placement density of 0.45
       left 6.2% of the die over capacity and missed setup by 320.1 ps; at
       0.40 it left 2.3% and passed.
   * - netlist simulation
     - ``make gate`` passes on the synthesized full-size netlist of either
       build. The routed netlist has not been simulated, because it is
       built at reduced memory depths, where the FIR's input samples lie
       in a hole.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - equivalence of the routed core
     - Each module is proved from one tick of its reset on, not from any
       power-up state, and with registers matched freely rather than one to
       one. Output bits of a module that no parent reads are left out of
       its proof, and input bits of a kept instance that it does not read
       are tied low in its parent's proof. Whether a bit is read is taken
       from the structure of the routed netlist. The layout removes the
       logic behind such bits in steps after the floorplan although the
       nets are marked don't-touch before it, so the proof script keeps
       that handling, at 724 lines. The proof of the debug unit runs with
       the equivalence tool's control rule off, because the rule finds no
       partner in the RTL for the flip-flops of a reset synchronizer that
       drive clears; a structural check that every clear comes from a port
       or a synchronizer's last stage through buffers and inverters takes
       its place. The proofs compare the routed netlist with the RTL at the
       layout's reduced memory depths only.
   * - new ports of kept modules
     - Where the layout's repair gives a kept module a new input port, the
       proof script takes it back only as a copy of another input bit
       through buffers and inverters, or after a SAT proof of the parent's
       combinational cones shows it equal to another input bit or to the
       net that an unread bit carried in the synthesized netlist. That last
       rule relies on net names that survive from synthesis to the routed
       netlist, tries at most eight candidate bits and skips cones of more
       than 5,000 cells; a port it cannot match stops the proof. Before
       this revision a bit that only fed a taken-back port counted as
       unread and could be tied low on both sides of its parent's proof.
       Earlier layouts were not checked for that.
       A new pin that matches no input bit makes its module, if it has no
       kept modules of its own, part of its parent's proof, which is far
       slower than the proofs of the parts. The layout therefore keeps the
       logic from the clock tree on and stops at such a pin, but the
       floorplan's repair and the placement still rebuild logic, and a pin
       that the proof script could match through its SAT proofs also stops
       the layout.
   * - logic that nothing reads
     - The commit record and the unit outputs that only fill it are built
       in simulation only, and a lint pass of the synthesis view flags a
       signal that nothing reads. Its waivers still cover a few bits that
       only assertions read: the E2 arrangement fields of the ALU and the
       shifter and the shifter's E2 size (8 flip-flops a compute block), the
       valid bit of the data memory's DMA response and the error bit of the
       program TCM's tag queue in the DMA slave. Fields of control and line
       structs that a unit passes on whole are built in the sender and read
       in part by the receiver; synthesis keeps them at the kept modules'
       ports, and the layout removes some of them.
   * - register-file macro of 128 rows
     - The router cannot reach the pins of ``fakeregfile_128x64`` from the
       M5 layer, because its power rails lie 0.024 um from its pin column.
       The layout puts an M5 routing blockage over the pin column of every
       such macro, so that the pins are reached on M4 (see the synthesis
       README). The blockage is keyed to the macro's name. The BTB and the
       cache tags stay in ``fakeregfile_64x64``.
   * - mutants on the new lines
     - The lines of the BTB, the tag RAM and the two-port wrapper that came
       with the register-file macros hold four rows (m61 to m64) of a share
       of their own, because the front end's share was full. Their data
       lines only copy signals, which no fault of the drawing script's list
       changed, so the script now gives such a line a fault that inverts
       the value. All four rows fell on the BTB and the wrapper, none on
       the tag RAM. m61 and m63 are caught by the BTB's own assertions,
       whose record of the allocated entries is built in simulation only.
   * - ordering models
     - Cut to finish within five minutes: a store queue of two entries,
       one DMA beat waiting at a time, one watched word, and in the
       pipeline model no partial writes and no exercise of the 8-cycle age
       rule (:doc:`ordering_model`).
   * - formal proof of the DMA slave
     - Bounded at depths 10 and 13, with bursts of at most four beats.
   * - store in an INIT line
     - :doc:`memory` does not say what becomes of a store in the same line
       as the MTS that sets ECCCTL.INIT. The RTL writes it before the sweep
       starts, so the sweep zeroes it, while the reference model applies it
       after its zeroing and keeps it. No test loads such a word back.
   * - loads held between an INIT write and the sweep
     - From an INIT write until every half-bank has started its sweep,
       loads make no request and the DABs drop their rows. Without DMA
       traffic the sweep starts one or two cycles after the INIT line
       commits and the first younger load comes four or more cycles later,
       so no test fails when only the DABs' drop is kept and the hold of
       the loads is removed. A case that delays the sweep's start behind
       DMA would show it.
   * - ordering models and the DABs
     - The scrub and sweep models of :doc:`ordering_model` have no DAB, and
       the message model has no sweep, so neither could show that a DAB
       kept a row across the start of a sweep.
   * - double fault in the last cycle of a debug reset
     - A double fault halts the core at the clock edge that ends the cycle
       in which the faulting line leaves E4. When that cycle is the last of
       the synchronized debug reset, the halt begins after the reset has
       ended and is not ended by it, while a double fault in an earlier
       cycle of the reset is.
   * - short debug reset
     - ``dbg_rst_ni`` must stay low over at least two rising clock edges
       (:doc:`interface`). A shorter pulse that the synchronizer misses
       still clears the APB port layer but not the debug unit, and the next
       transfer can then take the answer of the one before it. No test
       drives such a pulse.
   * - core reset window
     - For two cycles after ``rst_ni`` falls the core runs on. At power-up
       its registers, and so ``halted_o``, ``idle_o``, ``ecc_ce_o`` and
       ``ecc_ue_o``, hold arbitrary values until the second edge. The RTL
       assertions are held off in that window. That the data memory, the
       program TCM and the debug unit take the AXI master's outputs only
       through a further core register rests on reading where those outputs
       go in the load-store unit and the two caches, and no check covers
       it. The argument of :doc:`debug`
       (Resets) needs the port reset tree to be longer than the sampling
       window of a flip-flop, which the layout's timing does not check.
       The data memory's unit tests other than the DMA slave's formal
       testbench tie the port reset to the core reset.
   * - stale lookups after an early LOOP setup
     - Since F1 predicts the block after an early LOOP setup with the new
       loop in place, F2's correction of a stale lookup is no longer made
       in any seed of test-fetch, so that path is exercised only by its own
       assertions.
   * - reference model
     - It accepts either outcome for the 30 records after a breakpoint or
       watchpoint setting changes while the core runs, as
       :doc:`debug` allows. It does not predict DSTATUS bits 8 and 9 or the
       counter values read over APB other than FMA_OPS, MAC_OPS and
       HFMA_OPS, which the end of every program compares, and it does not check a register that
       nothing has written since the core reset, data memory in bank 3 or
       the top kilobyte of the program TCM, where DMA traffic writes. After
       a resume followed at once by an interrupt entry it still exempts the
       next line from breakpoints, which the manual leaves open.
   * - DMA order at the top level
     - The race phase of tb-case-dma_order, where DMA rewrites a word that
       the core loads and stores, runs without lockstep, because the model
       cannot predict which write a load sees. The testbench checks that the
       loads never go back in the DMA's sequence. A DMA read after a
       committed store is checked only behind an uncached doorbell, which
       is what :doc:`ordering_model` promises.
   * - stall-cause counters
     - The model takes the counter values from the commit record, so
       tb-case-stall_counters compares them with counts worked out from the
       specification. The first drain of the store queue after a commit is
       not specified to the cycle, so the freeze count is checked by its
       difference between two runs and a lower bound.
   * - random debug test
     - Register and memory writes made by the debugger are put back after
       they are read, so the program runs on changed state only for one
       free program-TCM word and retried lines.
   * - level captured at a halt
     - DLEVEL is taken from STATUS in the cycle after the halt, so it holds
       what the halting line left. The random debug test checks it after
       halts that follow an RTI or an interrupt entry. No test halts right
       after a line with an MTS to STATUS, which takes the same path.
   * - four-block build options
     - The four-block build is built and tested with FP and the cache only
       (``rtl/smg_core_b4.f``). BLOCKS = 4 with FPU_EN or ICACHE_EN cleared
       is neither linted nor simulated.
   * - programs for both builds
     - The random programs run on both builds in the generator's mode for
       programs legal in both, which leaves out PAIR, MOVP, the quarter
       route and reads of CORE_ID. The random programs keep their data in
       banks 0 to 2 and their DMA traffic in bank 3, so no random program
       makes the core and DMA contend for a bank (BANK_DMA stays 0), and
       only tb-b4-same-case_bank_contend compares bank contention between
       the builds.
   * - uncached loads in random programs
     - A load from an external address that no earlier store wrote returns
       a value that the model derives from the address, not a random one.
   * - error-correction flips on four blocks
     - tb-random-ecc-b4 takes a flip as certain 24 cycles after a halt and
       outside 128 bytes of the last eight DAB loads of each port. Both
       rules held in eight programs and are not proved. At each halt the
       testbench runs a copy of the model up to 1,000 lines ahead and flips
       first the words that coming quarter loads read into Z or W. That run
       ahead takes no interrupts and no DMA, so how many corrected words
       reach Z or W still depends on the program: seed 22 (random_irq) now
       brings 12, seed 24 only 4. The run ahead relies on the model's step
       keeping all its state in its state record.
   * - result area of the directed programs
     - The testbench takes up to 234 result triples from 0x104 up to the
       case words at 0x0C00, a layout of the test programs that no chapter
       of the manual gives. The exception cases keep words at 0x400 and the
       half-precision FIR kernels at 0x800, which a program with more than
       63 or 155 results would overwrite before the limit fails. The
       reduced-depth testbench keeps a limit of 200.
   * - lockstep
     - The monitor stops at the first mismatch, so later checks of a
       failing run are skipped.
   * - DMA service bound at the top level
     - Seen at the ports only as a rate; the per-beat bound of three
       cycles is checked in the arbiter's unit test and proved formally.
   * - AXI errors
     - Injected only for the fixed error region, because the model must
       predict them.
   * - decode and scoreboard tests
     - Their reference models were written by the designer of those units;
       the lockstep runs are the independent check.
   * - reduced memory depths
     - The random and kernel tests run at full depth only, because their
       data windows and preload assume it. At the layout's depths one
       directed test (tb-reduced-depth) drives accesses into the holes.
       Depths below 128 cache sets build only with the behavioural RAMs,
       because the single-port wrapper maps to ASAP7 macros in multiples of
       256 rows.
   * - return stack inside a handler
     - At an interrupt the return stack is restored from its committed
       copy, which lacks the calls and returns of older lines that commit
       after the cut. Returns inside the handler can then mispredict; the
       handler's RTI puts the stack right.
   * - loop setup
     - A LOOP that fetch cannot set up from its own fetch block (two LOOPs
       in one block, a LOOP line ending in a later block, or a possible
       prefix in an earlier block) is set up only in the cycle after its
       line leaves the alignment buffer. If fetch has passed the loop end by
       then, which a short body makes likely, the first pass costs a
       mispredict. Two nested LOOP lines in one fetch block are the common
       case. A LOOP line that ends before its fetch block costs a refetch of
       the rest of the block, which the alignment buffer hides when it holds
       enough lines. A LOOP whose count comes from a J register pays the
       mispredict penalty at its exit. test-fetch works out from the
       program which LOOPs are set up late and excuses the first end of each
       such loop, even where an earlier redirect in the body has already put
       fetch right. Its programs always end a LOOP line with the LOOP, so a
       LOOP line that ends in a later block is not made there.
   * - instruction cache
     - The cache does not see stores, so software must write ICCTL.INV
       after changing code in external memory and before running it
       (:doc:`memory`). A line whose refill failed stays invalid and is
       refilled on every fetch of it.
   * - victim order of the instruction cache
     - The victim order is checked exactly in one set at a time, at the
       core's ports by tb-case-icache_plru_order and at the cache's ports
       by test-icache. Misses in other sets run beside a set under test
       only in the hot-line loops of tb-case-icache_plru and test-icache,
       whose bound of 3 to 6 refills would not show every fault that reads
       or updates the tree of the wrong set.
   * - watchpoint-only faults
     - A load that only a watchpoint will fault still reads its rows and
       may fill its DAB, because the range compares are made in E2. No
       architectural state changes.
   * - DMA slave port
     - AW, AR and W inputs end at the port's register slices, and BREADY
       and RREADY reach the B and R output registers, the buffers behind
       them, the counts of open transactions and the register that returns
       a read-buffer entry, all of them port registers. An output slice on
       B and R would confine them to that slice. The second entry of
       each address slice is never used, because an address slice never
       backs up, and costs area. That no AXI input reaches a flop outside
       the port registers is shown by construction and checked on the two
       units' netlists by the port reset job.
   * - DMA read buffer
     - It holds exactly the beats of its loop (six), sized from the data
       memory's read latency; an assertion fails if that latency changes
       without the buffer.
   * - boot testbench
     - The boot tasks drive the DMA driver through its internal variables,
       because the driver has no burst tasks. The boot test compares every
       written register with the model running alone, which cannot know a
       counter value read by MFS, so the random programs clear J24 to J27,
       where such reads land, before they end. The four-block FIR stores
       counter values, so the boot test runs the model twice with different
       counter values and compares only the words and registers that end
       the same; the three counter words are checked for plausibility
       alone. The boot test prints the four-block FIR's rate and leaves its
       goal to tb-fir-q15-b4.
   * - half-precision vectors
     - Packed BF16 results in test-mac and in the model both come from the
       project's rational reference, which is itself checked against
       softfloat only on binary16 operations and on conversions. The FP16
       FMIN and FMAX expectations of test-mac come from the generator's own
       rule, because softfloat has no minimumNumber. FPCR.RM values 5 to 7
       are not driven in the half-precision tests.
   * - random line generator
     - As for binary32, it never puts a class-HFP operation in the same
       line as an MTS to FPSR.
   * - unit testbench start state
     - The unit testbenches start from zero; the top-level tests start from
       a random state. In a unit testbench whose reset is low from time 0,
       the simulator sees no falling edge of the reset, so flip-flops keep
       their random start values until the first clock edge and some
       assertions fire there.
   * - coverage figure
     - Verilator can leave points inside functions at zero even when the
       code ran, and does not instrument package functions, so the figure
       is a lower bound that leaves those functions out.
   * - mutant table
     - The first shares of the table were drawn and run before the table
       was first committed. The drawing script leaves out the line of a
       reset condition but not the reset values below it, so m53 flips a
       reset value. m55 fell in a function that only feeds an elaboration
       check of the code's matrix, so its kill says nothing of the
       decoder's logic. m34 lies in the commit record, which only the
       testbench reads, so its kill says nothing of the commit logic
       either. The drawing script now leaves out code that synthesis
       leaves out. The front end's share draws the instruction cache's
       lines against test-imem, which builds the program memory without
       the cache, so a live row on the cache would survive there. Its one
       such row (m37) has lost its line.
   * - mutants on the four-block lines
     - The four-block rows are drawn from lines that test the block count
       for four, lie in a branch that only the four-block build takes, or
       lie in a loop bounded by the block count. Code of the four-block
       build outside such lines is not drawn, as the pair-1 load functions
       of the package, which is a support file of every unit. Only the
       four-block unit's rows are linted with BLOCKS at 4. m68 is caught by
       a design assertion on the MAC count, not by the test's own check of
       the counter.
   * - four-block cover points
     - The points of a BR on ZF and on WF after the compare and of debug
       access to Z and W are each reached by one case only. The quarter
       load points count each size with both pairs' load registers, not
       each port. The decoder's default class branch is never reached,
       because the case names all eight class values, and it holds no
       exclusion.
   * - sweep against the plan
     - The architecture plan lets no lock start while a sweep runs and
       starts the sweep once no half-bank holds a lock. The design lets a
       DMA partial-word write take its due slot as a locked
       read-modify-write during the sweep, because DMA must still be served
       once in every four cycles, so a half-bank's sweep can take up to
       2 x HB_ROWS cycles under partial-word DMA rather than 4/3 x HB_ROWS.
       Each half-bank starts its sweep on its own first cycle without a
       lock, because a start that waited for all eight at once could wait
       without end (:doc:`ordering_model`). A second INIT while a sweep
       runs restarts it, which the manual tells software not to do.
   * - decoders of the load ports
     - Each port decodes all 16 words of the two rows it may use and
       classifies only the words of the access, rather than choosing the
       up to 9 words first, to keep a word choice off the path in front of
       the decoders. That is 32 decoders where 18 would do.
   * - error counts in the model
     - The model cannot know when patrol or a queued repair reaches a row,
       so it checks ECCSTAT's counts and flags against bounds while patrol
       may run, and ECCADDR only when the first event since the flags
       cleared is certain. It does not track what a DAB holds, so the tests
       flip bits only before a row is filled, and a second flip of a word
       that may have been repaired is not used.
   * - backdoor flips
     - The testbench flips a bit by rewriting the whole RAM row through the
       simulation model, so a flip in the same cycle as a write of that row
       by the design could be lost. The cases flip at points where no write
       of the row is in flight. The repair race of tb-case-ecc_repair_race
       is timed from a measured patrol phase, and the resets of
       tb-case-ecc_reset_repair fall in a repair by timing, which a cover
       point confirms rather than the test.
   * - repair progress
     - A repair waits at the lowest rank until it expires after INTERVAL /
       16 cycles. Above it stay DMA that has waited three cycles and the
       urgent store queue, so a store queue that stays urgent holds repairs
       off, as it holds off the core ports. No bound on the time from a CE
       to its repair is proved.
   * - scrub unit test
     - test-mem-scrub runs at 128 rows on the behavioural RAMs only,
       because it flips bits through their arrays.
   * - scrub cases in coverage
     - The six scrub cases run for about a quarter of an hour each in the
       coverage build, so ``make coverage`` leaves them and their cover
       points out. The scrub unit's lines are counted from its unit tests,
       and each scrub case checks the condition of its cover point in
       ``make test``, where the simulator counts no cover points.
   * - error outputs of DMA and patrol
     - The testbench sees no grant, so the cycles in which DMA read beats,
       merges and patrol reads report are unknown to it. The outputs are
       held to the cycle around loads, debug reads, clears and reads of
       ECCSTAT only, and a DMA or patrol report is checked through ECCSTAT
       against the model's bounds and at the ports only where a later read
       of ECCSTAT compares the outputs with the flags. tb-random-ecc checks
       no level of the outputs at all, because its random programs read no
       ECCSTAT and its flips are made while accesses run, so the model never
       takes a load's CE as certain.

Data cache
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - replacement within a line
     - Load hits make their way most recent only when their line commits,
       after the line's refills, so a line whose port 0 hits the least
       recent way of a set while port 1 misses in the same set evicts the
       line that port 0 just read (case DC10 of :doc:`memory`). A cache
       that served the two ports in order would keep it.
   * - write errors on present lines
     - The testbench's AXI memory answers reads and writes of an address
       alike, so a line that a store or debug write fails on can never be
       in the cache. The invalidation of a present line by a write error
       (cases DC21 and the error half of DC39) is reached only by the data
       cache's unit tests, not by a top-level test, and has no cover point
       in ``make coverage``.
   * - younger line behind a stale lookup
     - While E3 holds a stale cached lookup, no lookup is granted, so that
       the stale line reads its set again in its first frozen cycle. The
       younger line then waits one cycle in E2, and a program takes as many
       cycles as before, the cycle moving from the freeze to that wait. Where
       port 0 misses a line of its own and port 1 is stale, the hold is not
       needed and still costs the younger line that cycle.
   * - stale lookups in two sets
     - A line whose port 0 holds a stale lookup that hits and whose port 1
       holds a stale lookup that misses in another set freezes the pipeline
       for L + 7 cycles, one cycle over the miss goal of
       :doc:`microarchitecture`. The tag RAM reads one set a cycle, so port
       1's second read follows port 0's and its request is registered in
       cycle 3. Such a line arises only after older lines have refilled into
       both sets. ``tb-case-dc_stale_two_sets``, its four-block run and
       ``test-mem-lsu-stale`` fail on this case and are listed in
       ``dv/known_failures.txt``. ``test-mem-lsu-stale-one-set`` runs the
       other mixes of that test. A stale miss on port 0 beside a fresh miss
       on port 1 starts port 1's refill after port 0's, two refills that the
       goal does not cover. A second read that the cache refuses is made
       again after the refill, and no cover point of ``make coverage`` takes
       one.
   * - reference model of the cache
     - The model keeps tags, valid and LRU bits but no cache data, and
       assumes that only the core writes cacheable memory. Cached lookups
       of the random programs hit about one time in three. The model's
       count of stale lookups covers only port 1 after port 0's refill in
       the same line. Staleness across lines, a pipeline effect, is checked
       by the directed cases and the unit tests.
   * - directed cases and builds
     - The cache's directed cases run on the full build, three of them also
       on the four-block build. The build without the data cache runs the
       cached random programs only, and the minimal build runs none of
       them. The result delay of device loads (ready only at commit) is
       not measured by a case.
   * - counters over the debug port
     - The PERF window of the debug port holds the first twelve counters.
       DC_REFILL is reached by MFS and MTS and, while halted, through the
       system register file of REGSEL, not through PERF.
   * - ordering model of the cache
     - Cut to run within five minutes: one set, three lines in E1 to E4,
       stores to one line, no device addresses, no uncached errors, and no
       data memory, DMA, DAB, interrupts, debug or reset. The run with
       another master writing memory takes 7.7 minutes and is left out of
       ``make model`` (:doc:`ordering_model`).
   * - formal proof of the cache
     - Proved at 4 sets, with its neighbours' rules as assumptions.
   * - cache testbench of the load-store unit under Verilator
     - test-mem-lsu-dcache passes in the simulator on seeds 1 to 6, but
       built by Verilator (test-mem-verilator) the same testbench reports
       bus accesses that its own cache model did not expect, 7,456 failed
       checks of about 446,000. The cause, in the testbench or in the RTL,
       is not found. test-mem-verilator is not in ``make test``, and
       ``make coverage`` leaves this testbench out, so the unit's lines
       are counted from the top-level runs.
   * - size of the load-store unit
     - ``smg_lsu.sv`` holds 1,374 lines, against a guide of about 600 for
       one file. The cache's RAMs, lookup records and state are in
       ``smg_dcache.sv``, but the E4 sequencing of refills, updates and
       second reads stayed in the load-store unit beside its uncached and
       debug accesses.

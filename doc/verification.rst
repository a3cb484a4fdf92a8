Verification
============

The core is checked by one transaction-level reference model, a C program
written from this manual, against which every committed line is compared in
lockstep. The harder units also have testbenches of their own. Expected values
come from the model, from softfloat vectors or from NumPy, never from the
design.

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Part
     - Function
   * - reference model
     - line-accurate model of the programming model in C, called over DPI;
       steps one line per commit record and compares every register write,
       accumulator write, store, exception, interrupt entry and debug halt.
       It also receives every completed APB transfer, from which it predicts
       breakpoint, step, request and watchpoint halts, WATCH faults, PSLVERR
       and the values read, and applies the debugger's register, memory and
       DPC writes. After a debug reset that cut a DPC write made while the
       core was halted, it takes the first line from DPC or from the word of
       that write, as the record shows
   * - encoder library
     - one C function per instruction form and a program builder; directed
       kernels and the random line generator are written with it
   * - random line generator
     - constrained-random programs on fixed seeds covering every class,
       operand size, route, address mode and slot combination, legal and
       illegal lines, and dependence distances from 0 to 5 lines
   * - AXI memory model
     - slave on the core's master port, with random backpressure on every
       channel and error responses from a fixed error region
   * - DMA traffic master
     - random bursts with several transactions outstanding into a window
       that the program does not touch, checking its own read-backs; long
       read or write streams, and single transactions with the responses
       held; a count of the transactions accepted and not finished, which
       must never pass eight
   * - interrupt driver, APB driver
     - level and edge sources with random and directed timing; debug
       register, memory and counter access, each transfer checked by the
       model
   * - commit monitor
     - bound into ``smg_commit``, where it reads the commit record on
       ``rec_o``; a mismatch ends the test with the test name, seed, cycle,
       PC, expected and seen values
   * - watchdog
     - a cycle limit per test; a test that reaches it fails

Every top-level test starts from a random state of all flip-flops without a
reset, drawn from the test's seed, except tb-boot-x and the gate-level run,
which start them at X. Programs initialise the registers they read. The model checks a debug read of a register only once the program or
the debugger has written it since the core reset, and leaves unchecked the
data memory of bank 3 and the top kilobyte of the program TCM, where DMA
traffic writes.

A breakpoint or watchpoint setting that changes while the core runs may or
may not apply to lines already fetched (:doc:`debug`). For the next 30
records after such a change, the bound on lines in flight, the model accepts
the outcome of either setting.

Test hooks
----------

The testbench loads programs and data at time 0 through the simulation model
of ``smg_ram_sp``, whose array ``mem_q`` holds one row per entry with word i
in bits 32i + 31 to 32i.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Instance
     - Contents
   * - ``u_imem.u_ptcm.u_ram``
     - program TCM, 2048 rows; row r holds TCM bytes 32r to 32r + 31
   * - ``u_dmem.g_hb[h].u_ram``
     - data-memory half-bank h = 2 x bank + odd, 1024 rows; row r holds
       bytes bank x 0x10000 + 64r + 32 x odd onwards

The commit record (:doc:`interface`) is the only logic in the design that
exists for the testbench, and it is compiled in simulation only. The boot
tests and the gate-level run use no hook: they load and read everything
through the ports, and the gate-level run sees no record.

Tests
-----

``make test`` runs every unit and top-level test and ends with the line
``N passed, N failed``. A failing test that is listed in the known issues
is run and counted, and does not fail the build. A listed test that passes
fails the build, so that the list is kept to the tests that fail.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - test-mac
     - FP lanes against softfloat vectors for every operation and rounding
       mode (zeros, denormals, infinities, NaNs, overflow, underflow,
       cancellation); every class-HFP operation with its result, flags,
       compare and counts, FP16 and all conversions and widening forms
       from softfloat and packed BF16 from the rational reference, with
       ties, subnormals, overflow and underflow, both kinds of NaN and the
       extreme BF16 products required in every mode; 16-bit and complex
       MACs, extracts and accumulator moves against the testbench's own
       model under random freeze, wait, kill and fault patterns; both FP
       and fixed-point builds
   * - test-fma-half
     - one half-precision datapath against the model's FP16 and BF16
       lanes over DPI: directed corner operands of every operation, format
       and rounding mode (ties, subnormals, overflow, underflow, NaNs,
       0 x inf, narrowing near each format's limits, the extreme BF16
       products) and 200,000 random operations, under random freezes and
       bubbles
   * - test-exec-cblock, test-exec-agu
     - every ALU and shifter operation, lane size and saturation form, the
       bypass and the hold of E1 operands, loads on every route, and the
       address modes of J and K (circular wrap both ways, bit-reversed
       sequences of 16 and 256 points) against a sequential model
   * - test-ram-2p-btb, test-ram-2p-tags, test-ram-2p-small
     - the two-port RAM wrapper at 64 x 58, 128 x 76 and 16 x 8 against a
       row model: random reads, writes and bit masks, a read beside a write
       of the same row (old row returned), every single-bit mask, and read
       data all X after a cycle without a read
   * - test-mem-arb, test-mem-sq, test-mem-lsu
     - the half-bank arbiter's priority and DMA bound, the store queue's
       order, overlap answers and urgency, and the load-store unit with data
       memory and DMA against byte-level memory models in grant order
       (including a store loop against DMA on one word and DAB loads while
       DMA rewrites their rows)
   * - test-mem-dma, test-mem-macros
     - the DMA slave with the data memory and a program TCM arbiter against
       byte-level models in grant order, on the behavioural RAMs and on the
       tiled macros. Random bursts (INCR, WRAP, FIXED, narrow, partial
       strobes, DECERR) run with random gaps and backpressure. Back-to-back
       bursts of 1, 2, 4 and 8 beats run with W_VALID low for one to three
       cycles ahead of each beat position, R_READY low for one to three
       cycles at each beat position, each B taken at each beat position of
       the write stream, and AW and AR gaps of every length up to two more
       than the burst. Every beat must reach memory once and in order with
       its data and strobes, and R and B must come in order with their IDs
       and stay put until taken. Every port input is inverted in the middle
       of every cycle, and no port output or memory request may move. WREADY
       may fall only after a W handshake, and two beats of a burst whose AW
       is held back are taken ahead of it. No read may reach memory earlier
       than four cycles after its AR, and no write whose AW and first W are
       taken together earlier than five cycles after them. With BREADY and
       RREADY low exactly eight transactions are taken, and the ninth and
       tenth each in the cycle after one response. The rule at seven and
       eight open is checked in every cycle. Six resets fall at a random
       point of the cycle, three of them with eight open and addresses
       waiting. No ready, response or memory request may be seen while
       rst_ni is low, and an AW, W and AR presented through the reset must
       be taken at the second clock edge after its release and answered
       correctly, with nothing from before it answered or written. Streams
       of 8-beat and 16-beat bursts must run at one beat a cycle, and a DMA
       beat must never wait more than three cycles
   * - test-ram-2p-btb, test-ram-2p-tags, test-ram-2p-small,
       test-ram-2p-wide, test-ram-2p-macros
     - the two-port RAM wrapper against a bit-level row model, in the shapes
       of a BTB way, the cache tags, a small array and one of three macro
       columns by two macro rows, on the behavioural array and on the
       register-file models of ``dv/gate``: read data in the cycle after a
       read, the old row on a read and write of the same row, undefined data
       after a cycle without a read, and the bit write mask
   * - test-ecc-codec
     - the word encoder and decoder of the data-memory code against the
       testbench's own copy of the matrix: the check bits of 0, of all ones,
       of every single data bit and of 5,000 random words; for 202 words,
       clean, every single flip of the 39 bits and every double flip, with
       EN set and clear; and the split of the 128 syndromes into 40
       correctable and 88 uncorrectable
   * - test-mem-scrub
     - the data memory with its scrub unit on behavioural RAMs of 128 rows,
       bits flipped by backdoor: patrol order and slot timing at INTERVAL
       16 and 64, a CE found by patrol and repaired in data and check bits,
       a UE reported and left, the full repair slot, repairs racing a
       store-queue write and a DMA write to the same word, DMA reads and
       merges over CE and UE words, the INIT sweep under DMA (its bounds
       and grant order) and a reset in mid-repair and mid-sweep
   * - test-mem-lsu-stale
     - the load-store unit with a data cache of 4 sets, and a line B right
       behind a line A that refills. Each port of B makes no cached load, a
       fresh hit, a fresh miss, a stale hit or a stale miss, with both ports
       on one cache line, on two lines of one set or in two sets, and with
       no younger line or a hit one or two lines behind B. The testbench
       answers each refill L + 3 cycles after its grant, as the AXI master
       does on an idle bus, for L of 1, 2, 3 and 9 cycles from AR to R.
       Loads are checked against a byte-level memory, and the refills of
       every line and of the loads that follow against a model of the
       cache. A single refill of B may freeze the pipeline at most L + 6
       cycles, or L + 5 for a plain miss, a single stale hit at most 2
       cycles and a fresh hit none. Two refills, and stale hits of two
       lines, are printed without a goal. test-mem-lsu-stale-one-set runs
       the same without the mixes in two sets
   * - test-mem-arb-lock
     - the half-bank arbiter against a cycle model of the ranking, the
       locks of repairs and DMA partial-word writes, the repair's DMA-wait
       rule and the sweep, 200,000 random cycles on each of four seeds with
       resets in mid-traffic, with cover counts for every requester, a
       refused repair, DMA due in a sweep and a DMA merge in a sweep
   * - test-mem-dma-ecc
     - the DMA slave alone against a memory that reports uncorrectable read
       beats and merges: SLVERR on exactly those R beats and B responses,
       DECERR still for holes, read strobes, and the check bits of every
       whole word written against the encoder
   * - test-fetch-align, test-loop-ctrl, test-sequencer, test-imem,
       test-icache, test-icache-16, test-icache-macros, test-fetch,
       test-fetch-nocache, test-fetch-rand
     - line extraction at every offset, the three loop-register copies and
       their restores, the E1 BTB update of each kind of line, the program
       TCM arbiter's DMA bound, cache refill and
       hit-under-refill, invalidates with changed memory and refills in
       flight, the hot-line loop of the victim choice and the hit or
       refill of every fetch in one set against a model of its pseudo-LRU
       order at 128 and 16 sets, the cache at 128 sets on the macro models
       of ``dv/gate``, and
       the whole front end against a line-level model with mispredict
       penalty, zero-bubble single and nested loops, return prediction, a
       full BTB set that a missing branch leaves alone, fetch past a
       program's end into words without end bits, and a late LOOP setup
       that lands while a block predicted with a younger LOOP of the same
       loop waits in F2 for a refill
   * - test-ctrl
     - the scoreboard against the delay table under random stalls, decode of
       random legal and illegal lines, and short core-level programs for
       interlocks, traps, system registers, debug (among them halt-mode and
       fault-mode watchpoint matches of lines still in flight at a debug
       reset, which must neither halt nor fault), external accesses, FP
       flags and class-HFP decode and counters (both FP builds)
   * - test-sys
     - the interrupt controller, the debug port (register map, PSLVERR
       rules, wait states, each reset alone at any clock phase, and DPC and
       REGDATA writes cut by a debug reset in their setup phase and in each
       of their first three access cycles), the AXI master (random
       backpressure, errors, resets in mid-transfer), the counters, and the
       error-correction registers against a register model (reset values,
       clamping, write-1-to-clear beside events, saturation, the ECCADDR
       rule, the INIT handshake and the two outputs)
   * - test-model
     - the reference model on directed cases, softfloat vectors and random
       programs, and the FIR and FFT outputs against NumPy
   * - test-half-ref
     - the project's exact rational reference of FP16, BF16 and binary32
       arithmetic against softfloat in all five rounding modes: every
       binary16 operation that softfloat has (add, subtract, multiply, the
       four FMA forms, quiet and signalling compares, conversions to and
       from binary32), binary32 to BF16 and back, and the widening FMAs;
       packed BF16 arithmetic only where an exact binary64 result gives a
       softfloat route to it. Softfloat has no minimum, maximum or absolute
       value, so those are not compared.
   * - test-model-half
     - the reference model's FP16 and BF16 lane arithmetic, conversions and
       widening FMAs against softfloat, and its packed BF16 arithmetic
       against the rational reference, at least 5,000 vectors for each
       operation and format with ties, subnormals, overflow, underflow and
       both kinds of NaN in every mode.
   * - tb-fir-fp32, tb-fir-q15, tb-fir-dma
     - both FIR kernels in lockstep with efficiency from the core's
       counters, outputs against NumPy, and the slowdown with DMA streaming
       32 bytes a cycle into another bank
   * - tb-fir-fp16, tb-fir-bf16
     - a packed FP16 50-tap FIR on 1,024 samples and a BF16 50-tap FIR
       accumulated in binary32 by the widening FMA, in lockstep, outputs
       against NumPy within the bound the checker states, with the rate
       from the core's counters
   * - tb-case-hfp_fp_exc, tb-case-hfp_mixed, tb-case-hfp_fcmp,
       tb-case-hfp_bcast, tb-case-hfp_illegal
     - a half lane's unmasked flag raising the precise FP exception on a
       line that also stores, half and binary32 operations in one line,
       FCMP over half lanes, the broadcast forms, and illegal class-HFP
       encodings (every one of them in the build without FP)
   * - tb-case-btb_alias4, tb-case-btb_alias5
     - four and five taken branches whose fetch blocks share one BTB set,
       so that four fill its ways and five evict one another, in lockstep
   * - tb-case-btb_seq_target
     - the BTB allocation rule: taken branches whose target is the next
       line in sequence, which never mispredict and are never allocated,
       beside branches that are, so that no branch holds two entries
   * - tb-case-btb_taken_bubble
     - loops closed by a taken conditional branch, with bodies of one to
       eight lines of 4 to 16 bytes, each run with 8 and with 40 passes
       (6 and 30 for the one-line body). The difference of the two cycle
       counts gives the cost of a pass, max(lines, fetch blocks + 1), which
       is one cycle more than the lines for the bodies of 12- and 16-byte
       lines and equal to the lines where the alignment buffer hides the
       bubble. Each run has exactly 2 mispredicts (the first miss and the
       exit), and its cycle count is at least the lines, the penalties and
       the bubbles not hidden
   * - tb-case-btb_self_block
     - loops whose branch targets its own fetch block (two lines of 12
       bytes from word 0 and from word 1 of the block, one line branching to
       itself, three lines filling the block), with the same checks. The
       refetch after the allocating mispredict reads the set just written,
       so an allocation that reaches the RAM after the redirect edge adds a
       mispredict
   * - tb-case-loop_nest_single, tb-case-loop_nest_control
     - two nested loops with CYCLE_LO and LINES read around them: the outer
       LOOP line ends a fetch block, the inner LOOP line fills the next
       one, and the inner body is one line of 1 to 4 words alone in its
       block, ending both loops or followed by the outer end line, at outer
       counts 6 and 7 and inner counts 1 to 4. The cycles must equal the
       lines. The control case runs the same frame with two inner lines in
       one block and with single loops
   * - tb-case-fetch_past_end, tb-case-fetch_boot
     - words that are not code behind the last line of a program part (a
       JUMP, a CALL and a RET in the program TCM, a RET and a CALLR in
       cached external code, none of them in the BTB yet), a word that
       decodes as a LOOP at each of the four words behind the last end bit,
       with that bit at each word of its block; and a boot that halts on
       reset, loads 22 words at 0x00080800 by DMA over such words, halts at
       a breakpoint in the loop on every pass and resumes. No assertion may
       fire and every commit matches the model
   * - tb-case-loop_follow_late
     - on both builds, 162 routines in cacheable external memory from
       0x40100000, each called once: a LOOP of loop 1 whose line crosses
       into the block at 0x5A0, so the alignment buffer sets it up, with a
       body from 0x5A4 to 0x5B8, and a LOOP of loop 1 alone at 0x5BC whose
       one-line body starts the uncached cache line at 0x5C0. The lines
       ahead of the first LOOP and of its body are 1 to 4 words wide, the
       counts are 2 and 2, 1 and 2, or 2 and 3, and the refill of the line
       at 0x5C0 is held back by 0, 3 or 8 cycles, so the late setup lands
       while that block waits in F2. A first LOOP alone at 0x5A0, which
       fetch sets up from its block, is run as a contrast. No assertion may
       fire, every commit matches the model, and each body runs its count
   * - tb-case-ecc_load, tb-case-ecc_load_store, tb-case-ecc_dab,
       tb-case-ecc_dab_flip, tb-case-ecc_debug_read, tb-case-ecc_debug_write,
       tb-case-ecc_dma_read, tb-case-ecc_dma_partial, tb-case-ecc_en_toggle
     - the error table in lockstep, bits flipped by backdoor and told to the
       model: CE and UE of loads from the RAM and from a DAB (rows filled
       before the flip, on a half-word offset across both halves, and rows
       kept while EN was clear), MEMERR with its EADDR and port, a UE load
       in a line with stores (no store reaches memory) and beside an
       uncached store or an uncached load of the error region (MEMERR, no
       external access), debug reads (corrected, PSLVERR) and a debug write
       then a load of the word, DMA read beats (SLVERR on exactly the bad
       beat), DMA partial writes over CE and UE words (word kept, B SLVERR),
       and EN changed while loads and DMA run; ECCSTAT and ECCADDR read by
       MFS and the debugger against the model's bounds, and ``ecc_ce_o`` and
       ``ecc_ue_o`` to the cycle (see Error outputs)
   * - tb-case-ecc_mfs_after_load
     - the line right after a load that corrected a word: an MFS of ECCSTAT
       that sees the CE, an MFS of ECCADDR that sees its word, and an MTS
       that clears CE ahead of an MFS that reads it clear, each load in a
       row of its own and each of these lines committed in the cycle after
       its load; a CE and a UE debug read and a clear by the debugger while
       halted; a second CE load while CE is set, cleared in the next line,
       after which ECCADDR keeps the first load's word. The case fails
       unless at least five rises and ten low levels of the outputs were
       checked to the cycle, and the outputs compared with all seven reads
       of ECCSTAT
   * - tb-case-ecc_init_dab
     - both DABs holding a row of bank 0 or bank 2 when an INIT line
       commits, and the same loads zero to three lines behind it, which
       must read zero; then loads of those banks right behind an INIT line
       that also stores to bank 3, so that the sweep starts only after that
       store has drained. The four-block build runs it as
       tb-b4-same-case_ecc_init_dab
   * - tb-case-dab_after_init, tb-case-dab_after_init_b4
     - both DABs filled from a row that DMA has just written in bank 0 or
       bank 2, an INIT line, and the same DAB loads right behind it and two
       and three lines later, with a store of a line older and of a line
       younger than the INIT line; every word must read zero or the
       younger store, on both builds
   * - tb-case-btb_stale_entry, tb-case-btb_stale_loop_end,
       tb-case-btb_stale_call
     - a BTB entry of a taken BR or of a CALL at 0x00080910, new code
       loaded over it by DMA while halted, and a four-line loop of 20
       passes run twice over an ALU line at that address (inside the body
       or as its end line): at most two mispredicts and 94 cycles for the
       82 lines of the first run, none and 82 cycles in the second
   * - tb-case-ecc_patrol_fir, tb-case-ecc_repair_race,
       tb-case-ecc_init_dma, tb-case-ecc_init_repair,
       tb-case-ecc_reset_repair, tb-case-ecc_reset_sweep
     - after a sweep with EN and SCRUB set: a flipped word found and
       repaired by patrol under a FIR-like loop within a pass (16,384 cycles
       at INTERVAL 16, with its margin) and one pass measured; a repair
       racing stores, DMA writes and debug writes to its word (no older value
       ever returns); INIT under a DMA stream with partial strobes (DMA
       served once in every four cycles, writes after their row's sweep
       kept, every other byte zero or its DMA value); INIT with repairs
       pending (every row zero); a core reset in mid-repair and in mid-sweep
       with a DMA read in the first cycle after it (contents kept, ECCCTL
       and ECCSTAT at reset)
   * - tb-random-ecc
     - a random program with EN set through the debugger after the
       preload, single bits flipped in random words now and then; every
       load exact, counts within the model's bounds
   * - tb-fir-fp32-ecc, tb-fir-q15-ecc, tb-fir-dma-ecc,
       tb-case-dma_stream_ecc, tb-case-dma_limit_ecc,
       tb-case-irq_latency_ecc, tb-case-mispredict_ecc
     - the release's figures again, each with the measurement and limit of
       its original, after an INIT sweep by the debugger with the core
       halted on reset, the image written back with its check bits, and EN
       and SCRUB set at INTERVAL 256
   * - tb-fft
     - the 256-point FFT in lockstep, exact against the model and within
       the bound below against NumPy
   * - tb-random-full, tb-random-nofpu, tb-random-noicache, tb-random-min
     - about 18,000 random lines per build in lockstep, with AXI
       backpressure, error responses, DMA traffic and interrupts; class-HFP
       operations with half-precision corner operands in the builds with
       FP. At the end of every program the FMA_OPS, MAC_OPS and HFMA_OPS
       counters are read over APB and compared with the model's
   * - tb-reset-core, tb-reset-dbg
     - each reset alone in mid-traffic at a random clock phase, then an
       access in the first cycle after it; nothing from before a reset is
       answered after its assertion or written after its second clock
       edge; a debug reset alone leaves the core running
       (build without the cache)
   * - tb-reset-full
     - on the full build, the two tests above and three core resets, one
       each with an instruction refill, an uncached access and two or more
       DMA bursts in flight, each followed by a program of another seed in
       lockstep, so that nothing kept from before the reset goes unseen;
       two debug resets, one during an APB transfer with an AXI master
       response held across it and one while the core is halted; and on
       every port an access in the first cycle after each reset ends (an
       APB transfer, a DMA read or transfer, and the AXI memory ready at
       once with no latency or presenting the held response)
   * - tb-reset-ports
     - on the full build and the build without the cache, 48 core resets
       under DMA bursts with R and B backpressure and under the program's
       refills and uncached accesses. Each reset falls at one of eight
       points of the clock period or at a random one, from the time step of
       an edge to 2 ps before the next, and meets one of twelve states of
       the ports (a W beat offered with WREADY high, one taken at the edge
       before, a write or a read in mid-burst, an R or a B held, eight
       transactions open, a refill or an uncached access outstanding, a
       master address waiting or a master response presented, or any
       cycle). Every AXI input of the core is inverted in the middle of each
       high phase, and every change of the ten handshake outputs of both
       ports is timed. A change must fall on a rising edge or at the
       assertion, all ten are low 1 ps after the assertion (after the
       first clock edge at power-on, where the simulator's random start
       leaves a flip-flop behind an internal reset net without a falling
       edge), none rises while
       the ports are in reset, and the readies of both ports first rise at
       the fourth edge after the release. At the second edge each DMA write
       beat taken before the reset is found in memory whole or not at all,
       and not at all if it or its AW was taken at the last edge before the
       assertion or its burst answers DECERR. Every other byte of DMA's
       range holds the model's value, and no row changes after that edge.
       An AR, an AW and a W presented through the reset are taken at the
       fifth edge and answered first, with their data checked, and the first
       master transfer after the release is answered
   * - tb-case-dbg_rst_apb
     - on the full build, 240 debug resets, each cutting an APB write of one
       of twenty kinds: DPC, a register through REGSEL and REGDATA, a word of
       data memory or of the program TCM through MEMADDR and MEMDATA, a
       breakpoint address or its enable, a watchpoint bound or its enable,
       and DCTRL with HALT, STEP, RESUME or HALT_ON_RESET, with the core
       halted, or running a loop inside a level-5 handler. The assertion
       falls in the setup phase, in a wait state or with PREADY high, at one
       of nine points of the clock period from the time step of an edge to
       2 ps before the next. There the requester drops PSEL and PENABLE and
       turns PADDR, PWRITE and PWDATA to another register or word or to all
       ones, all at once, 4 ps apart in either order, or each at its own
       time, so that in a third of the rounds the edge after the assertion
       sees the transfer still selected with the changed address and word.
       The changed word would move DPC to another line of the loop, arm a
       breakpoint or watchpoint on it, or request a halt or step. In half of
       the rounds a write of a third word is offered while the port is in
       reset. PREADY and PSLVERR are low 1 ps after the assertion and at
       every edge until the debug unit leaves reset, and every change of
       the APB response falls on an edge or at an assertion. A transfer
       presented in the first cycle after the release is answered no earlier
       than the fourth edge after it and no later than one started at the
       second edge, when the unit leaves reset. Every debug register that the
       reset clears then reads 0, a halt has ended (``halted_o`` falls no
       earlier than the third edge after the assertion), the core resumes at
       DPC or at the word of the cut DPC write, and DPC and DLEVEL read while
       it runs hold their values from the last halt. The register and the
       memory word hold their old value or the word of the cut write, and
       their old value when the core was running. No halt, step or WATCH
       exception follows, other than a halt inside the reset from a cut HALT
       or STEP. The program runs in lockstep, and every X, Y, J and K
       register is read back against the model at the end. The test also
       reports the wait states of each register class and the halt, step
       and resume latencies, for which the specification gives no figure.
       Simulation shows what the flip-flops take at the edges after an
       assertion, never a metastable capture
   * - tb-random-debug
     - a random program in lockstep under 16 rounds of debug: halts,
       breakpoints on recently run lines, ranged watchpoints around recent
       accesses in halt or fault mode, steps, register reads and writes in
       every file of the build (accumulator halves and system registers
       included), memory reads and writes, and resumes, every APB read
       checked against the model; a WATCH fault is caught by a breakpoint on
       the exception vector, or by a step that entered the handler, and the
       line retried. DLEVEL is read after every halt, steps included. In
       about one round in three a REGDATA read and write of a file the build
       lacks (8 to 15 on two blocks, 12 to 15 on four) must end with
       PSLVERR, REGSEL must read back the file and index written, and the
       registers that the file number reaches with bit 3 or bit 2 ignored
       must read back unchanged. Seeds 5 and 7 on the full build, seeds 11
       and 6 on the full build with random interrupts (seed 6 steps over an
       RTI), seed 6 on the build without FP and cache
   * - tb-reduced-depth
     - the core built at the layout's memory depths (256 rows per data
       memory half-bank, 256 program TCM rows, 128 cache sets) with a
       directed program in lockstep: loads, stores and DAB loads up to the
       last rows built, then accesses into the holes from either port
       (faults with their cause and address), jumps and a line running into
       the program TCM hole (fetch faults), DMA bursts into both holes
       (DECERR on every beat, no built row changed) and APB accesses to
       holes (PSLVERR, nothing changed)
   * - tb-case-irq_latency
     - interrupt latency at issue, eight times at random points of a loop
       and three times from IDLE, in the core's own cycle counter (see
       below), limit 20 cycles
   * - tb-boot-full, tb-boot-min
     - the 16-bit FIR and a random program of 2,000 lines booted through the
       ports as in :doc:`programming_model` (halt on reset, program TCM and
       data memory written by DMA, DPC written, resume), the end seen by
       polling the pass word through DMA; then every data-memory word read
       back through DMA, and every register the program wrote and every
       system register that is not volatile read through the debug port,
       against the reference model run alone to the program's end line;
       the lockstep monitor runs alongside. The model is run a second time
       with other values for every counter read, and the words and registers
       that then end differently hold values derived from the core's
       counters, so they are read and reported but not compared
   * - tb-boot-x
     - the FIR boot of tb-boot-full with every flip-flop without a reset
       starting at X
   * - tb-boot-macros
     - the two boots of tb-boot-full with ``SMG_ASAP7_MACROS`` defined, so
       that every RAM is built from the macro models of ``dv/gate``; the
       random program calls code in external memory through the cache.
       Only this testbench runs the whole core on the macro models, because
       the others load memory through the behavioural arrays
   * - tb-case-*
     - directed cases: interrupts in nested and one-line
       loops, an interrupt source disabled just before it fires, debug halt
       and debug reset inside a handler, a store with a faulting load, DAB
       loads at a circular wrap and after a store, both ports and DMA on one
       bank, DMA against a store loop, mispredict penalty, result delays,
       a refill straddle, level interrupts and single-step, DMA read and
       write streams at one beat a cycle, the DMA limit of eight
       transactions with responses held, a call and a return discarded by
       an exception or interrupt (no mispredict beyond the first meeting
       with each transfer), nested zero-overhead loops with distinct and
       shared end lines (cycles equal to lines), external code rewritten and
       run again after an invalidate, an invalidate while the next line
       refills, and three hot lines of one set kept cached while other
       lines miss (at most 6 refills of them in 24 passes), 128 calls in a
       fixed pseudo-random order to seven lines of one set (the refills of
       each line equal to those of the testbench's own model of the
       pseudo-LRU tree, with every way hit and every tree state met by a
       miss), uncached accesses beside an overflowing FMA or a trap and
       lines with two uncached accesses (every uncached AXI transfer
       counted against the committed accesses), halts over APB inside a level-7 handler,
       breakpoints written while a loop runs, interrupt latency behind a
       full store queue, branch, jump and LOOP delays after a J or K result,
       exact counts of the stall-cause counters, four taken branches in
       one BTB set (4 mispredicts in four passes, also beside a taken
       branch to the next sequential line) and five (between 8 and 20),
       and DMA against a core load and store loop on one word (the loads
       never go back in the DMA's sequence; that phase runs without
       lockstep, because the model cannot predict a word that DMA
       rewrites), an IDLE line ended by a step, by a halt request swept
       across its commit and by a halt-mode watchpoint on its load, and a
       debug reset after a step or after a halt request made while an
       uncached load holds the core (no halt after the release), and a
       debug reset while a line that a watchpoint in halt or fault mode
       has matched, or that carries a breakpoint, waits behind a device
       load (no halt and no exception after the reset, the loop behind it
       counting on)

``make formal`` runs the SymbiYosys proofs listed in the README of the
``formal`` folder, and ``make formal-sim`` the same properties as
concurrent assertions in the simulator. ``make mutants`` runs the 67
one-line faults of the table in ``dv/mutants``, each against the test that
must catch it. Each mutant runs under a wall-clock limit of four times what
its target took on the unchanged tree in the same run, and at least 120 s.
The runs on the unchanged tree are stopped only after 1,800 s, against a
hang. A mutant that hangs is caught by the testbench's cycle watchdog,
while one that reaches the wall-clock limit has no verdict and fails the
stage. The mutants of the slowest targets start first. Seven of them were drawn after the first 30, on the
half-precision datapath and on the lines that class HFP added to the FP
lane, the MAC unit and the decode. Ten more were drawn on the lines that the
data-memory code and the patrol scrub added, and four on the lines of the
BTB, the cache tags and the two-port RAM wrapper that came with the
register-file macros. The table's header gives the commands of these draws.
The drawing script never draws code that synthesis leaves out, and a line
that only copies a signal gets the fault that inverts it. One row is waived
with its reason. Row m57, which classifies a word of a DMA read beat only
when the beat holds all four of its bytes, survived every test when it was
drawn, and test-mem-scrub now reads half of a word that holds an error over
DMA and catches it. Row m62, which lets a BTB update that misses a full set
write the counter of the set's victim way, survived test-fetch when it was
drawn. test-fetch now runs four taken branches in one set beside a branch of
the same set that is never taken, and requires ten passes after the
allocations to run without a redirect. The wrapper's rows run against
test-ram, which runs every shape of the wrapper on both builds.

Six rows were drawn on the lines of the four-block build. The drawing script
finds them as lines that test the block count for four, lines in a branch
that only that build takes, and lines in the body of a loop bounded by the
block count. One row was drawn in each of six groups: the pair routes of the
load-store unit, the commit of the flags, the debug unit's register
requests, the operation counts that the commit hands the counters, the pair
wiring of the core and the MOVP path, and the decode of the pair prefix and
the quarter route. Each runs against the four-block test written for its
group (tb-case-pair_blocks, tb-case-pair_debug or tb-random-b4), and all six
were killed. These rows are linted with BLOCKS at 4, so that a fault in a
four-block branch is judged as a build error rather than as a kill. On the
unchanged tree tb-case-pair_blocks and tb-case-pair_debug each took 7 s and
tb-random-b4 between 40 s and 53 s. ``dv/mutants/run.sh four``, the script
that ``make mutants`` runs for every enabled unit, took 310 s with one job
for these rows, their three baselines and their lint, and about 90 s of that
went to each lint of ``smg_core.sv``.

Six rows were drawn on the lines of the data cache and on the lines that
the cache added to the load-store unit, three against test-mem-dcache and
three against test-mem-lsu-dcache. Five were killed by their unit tests.
m78, which lets a load go on without its half-bank grant when it overlaps
no store, survived test-mem-lsu-dcache, whose loads never lose
arbitration, and is killed by tb-case-bank_contend.

Row m82 was not drawn. It takes the pair bit of the instruction cache's
pseudo-LRU update from the wrong bit of the way, so that a hit in way 1 or
way 2 leaves the tree naming its own pair. It passed every test when it was
found, because tb-case-icache_plru bounds the hot lines' refills only
between 3 and 6 and the fault gives 3. It is killed by
tb-case-icache_plru_order, and the replacement phase of test-icache,
test-icache-16 and test-icache-macros catches it too.

Rows m83 to m85 were not drawn either, because the data cache's rows were
at their share of the table. They lie on the second read that answers both
ports of a set: lane 1 compared against port 0's tag (killed by
test-mem-dcache), port 1 left out of port 0's second read, and port 1's
refill started from its old lookup instead of its answer there. The last
two change only the length of a freeze, never a result, and are killed by
the miss goal of tb-case-dc_stale_pair, m85 also by an assertion of the
load-store unit.

``make model`` runs the ordering models of :doc:`ordering_model`.

Error outputs
-------------

The testbench holds ``ecc_ce_o`` and ``ecc_ue_o`` to the cycle wherever it
knows the cycle of a report, a clear or a read of ECCSTAT. It samples them
at the clock edge that closes each cycle and judges each expected level two
cycles later, once a clear that acts in that cycle is known. For every
committed line and every debug access the model tells it which classes the
line or access certainly reported, which of those were surely clear before,
which its write of ECCSTAT cleared, and the ECCSTAT value that it read. The
checks below follow from the rules of :doc:`memory`. Cycles are labelled as
the commit record and the APB port give them. A line reports, reads and
writes in the cycle of its record. A debug read reports in the cycle of its
APB answer, and the debugger reads and writes a register in the cycle
before its answer.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Known event
     - Check
   * - CE or UE of a load or a debug read, reported in cycle R
     - the output low in R when its class was surely clear before, and high
       in R + 1 unless a clear of the class acts in R + 1
   * - a clear by MTS or by the debugger, acting in cycle W
     - the output of each class cleared low in W
   * - ECCSTAT read by MFS or by the debugger, acting in cycle M
     - both outputs in M equal to the flags read, less any flag that the
       same line clears

Reports of DMA beats, merges and patrol reads come at cycles that the
testbench does not see, so they are left to the model's bounds, and a class
that one of them may have set is not taken as clear. They are seen at the
ports only through the comparison with each read of ECCSTAT. Levels due in
the last two cycles of a run are not judged. Each test that checks the
outputs prints the numbers of high and low levels and of reads compared.

Four-block build
----------------

The four-block build (``rtl/smg_core_b4.f``: BLOCKS = 4, FPU_EN and
ICACHE_EN at 1) runs in the same testbench as the two-block builds. The
testbench passes BLOCKS to the core and to the model, so that the model
builds and checks four-block programs. The commit monitor hands the model the
accumulator entry of every block of the record, and the register writes of
Z and W (files 8 and 9) and of ZF and WF (flag indices 4 and 5) are compared
as every other write. The random line generator emits PAIR with every pair
field, MOVP, the quarter route and every illegal case of the pair prefix,
and in the two-block build it emits the new encodings only as illegal lines.
Lint and elab run the four-block build beside the four two-block builds.

The four-block kernels and the directed programs of the pair prefix are C
programs built with the encoder library. ``make test-model-b4`` runs each of
them in the model alone, checks that it reaches its end with the exceptions
it states, checks the kernel outputs in C and against NumPy, and prints the
lines of each measured pass, which are the cycles of a core that never
waits.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Checks
     - Result on the RTL
   * - tb-random-b4
     - the random programs of tb-random-full (seeds 1 to 3, with interrupts
       on seed 2) in lockstep on the four-block build, with its AXI
       backpressure, error responses and DMA traffic, and every pair field,
       MOVP, the quarter route and every illegal case of the pair prefix;
       FMA_OPS, MAC_OPS and HFMA_OPS read over APB at the end against the
       model. About half of the uncached loads and stores follow a pair
       prefix, on both ports and with every pair field that the table of
       allowed fields gives them, quarter loads among them.
     - passes: 21,571 lines, 286 exceptions and 25 interrupts over the three
       programs
   * - tb-random-debug-b4
     - the test of tb-random-debug on the four-block build, with the random
       programs of tb-random-b4; its register reads and writes also choose
       Z, W, ZA and WA, and the test fails unless at least one of them was
       reached. Seeds 5 and 13, and seeds 11 and 14 with random interrupts
     - passes: 39 to 49 accesses to Z, W, ZA and WA and 1 to 7 refused
       files per run
   * - tb-random-ecc-b4, tb-random-ecc-b4-irq
     - the random programs of tb-random-ecc (seed 21, and seed 22 with
       interrupts in tb-random-ecc-b4-irq) on the four-block build, EN set and single bits flipped
       now and then as there. Every 400 to 800 cycles the debugger also
       halts the core, waits 24 cycles so that the store queue and any
       repair have drained, reads ECCSTAT and ECCADDR against the model,
       clears the flags every second time, reads J0 to J7 and K0 to K7, and
       flips one bit in each word of the octet at every pointer, in up to
       16 words that quarter loads will read into Z or W, found by running
       a copy of the model up to 1,000 lines ahead, in 32 words within 64
       bytes of the pointers and in 16 words in or next to recent quarter
       loads and loads into pair 1. These flips are told to
       the model as certain, except within 128 bytes of the last eight DAB
       loads of either port, where a DAB may still hold the row as it was,
       so their CEs are counted exactly and ``ecc_ce_o`` is held to the
       cycle. A flipped word counts as read back corrected when a committed
       quarter or pair-1 load covers it and its line certainly reported a
       CE. Each program fails unless such words reached Z or W through a
       quarter load and through a load into pair 1
     - both pass. Quarter loads read 64 corrected words back in
       tb-random-ecc-b4 (44 on Z or W) and loads into pair 1 read 18; in
       tb-random-ecc-b4-irq quarter loads read 16 (12 on Z or W) and loads
       into pair 1 read 5. Of seeds 23 and 24 with interrupts, run once
       outside the suite, both pass, with 15 and 4 words on Z or W
   * - tb-case-ecc_pair
     - bits flipped by backdoor under loads of the four-block build, each
       load in a row of its own and ECCSTAT and ECCADDR read by MFS after
       it and then cleared. The CE loads are a quarter load of eight words
       with the bad word on Z, a load into Z alone with a flipped check bit, one line
       with a quarter load on port 0 and a load into W on port 1 (ECCADDR
       logs port 0), a DAB quarter load on a half-word offset across both
       half-banks with the bad half on W, and a split load into both pairs.
       The UE loads are a quarter load with the bad word on W, a load into Z with a CE
       and a UE word, a store from Z beside a load into W with two check
       bits flipped (the store is dropped and its word read back), and a
       DAB quarter load with a UE word on X and a CE word on Y and Z, each
       raising MEMERR with its EADDR against the model. The case fails
       unless five lines reported a CE in the first part, four a UE and
       two a CE in the second, four exceptions were taken and at least 11
       rises of the outputs were checked to the cycle
     - passes, with 22 rises and 36 low levels of the outputs checked and
       9 reads of ECCSTAT compared
   * - tb-case-pair_blocks
     - ALU, shifter, MAC, FP and class-HFP operations with each pair field
       and block field; MOVXY and MOVP with each field, and the exchanges
       of X with Y, Z with W and of the two pairs in one line; lines with
       one operation of a unit on each pair; loads on routes 0 to 3 with
       each pair field and on route 6, DAB loads among them, two loads of
       one line into two pairs and into one block; stores on routes 0 to
       2 from each pair, and one from each pair in one line; a BR on each
       flag of ZF and WF with and without inversion after compares that
       set and clear it; FLAGS and CORE_ID read by MFS; FMA_OPS raised by
       16, MAC_OPS by 32 (MAC and CMAC) and HFMA_OPS by 32 by one line, each
       read by MFS around the line
     - passes
   * - tb-case-pair_illegal
     - 43 lines that break the rules of the pair prefix, most of them
       beside a store: the prefix at positions 1 to 3 and twice, bits 23:6
       set, field 3 at each position, fields past the end, stores, branches,
       routes 4 and 5, AGU, IMMX and SEQ instructions with the fields the
       table refuses, quarter loads of each refused form, two operations of
       one unit or two writes of one register across the pairs, and MOVP of
       a refused size or group; each faults with ILLEGAL, detail 0 and EADDR
       0 and commits nothing, and the case fails unless exactly 43
       exceptions were taken
     - passes
   * - tb-case-pair_two_block
     - on the two-block build: PAIR alone, with fields and at position 1,
       MOVP and loads on route 6 (plain and DAB), each faulting with
       ILLEGAL; CORE_ID and FLAGS read by MFS; then, halted, a REGDATA read
       and write with REGSEL files 8 to 15 ending with PSLVERR, and the X, Y,
       J and system registers that the low three bits of files 8, 9, 10 and
       15 would reach read back unchanged
     - passes
   * - tb-case-pair_scoreboard
     - 16 accumulating MAC lines on all four blocks (MAC.SS, then MACL.SS
       and MACH.SS alternating) in 16 cycles, and an accumulator read in the
       line after the MAC that writes it without a wait; compares on Z and W
       (integer and FP) followed by a BR on ZF or WF, and ALU, shifter,
       MOVP, load, accumulator-read and FP results on Z or W followed by
       their consumer, at distances 1 to 5. Each is timed with CYCLE_LO
       against the delay table, and so is the same program on X and Y.
       Quarter loads of 4 and 8 words, plain and DAB, are each read on X,
       Y, Z and W at distances 1 to 5, with the destination given a new
       value before every load. A quarter load whose word on one block is
       written again by an ALU operation in the next line is then read on
       all four blocks (187 timed sequences)
     - passes
   * - tb-case-pair_compat
     - one program legal in both builds (timed dependences, a loop of MAC
       lines fed by DAB loads, CORE_ID read by MFS), run on the two-block
       and the four-block build in lockstep with the model of each build:
       the testbench's lines of the two runs, which hold the timings, the
       record counts and the cycle of the last record, must be equal
     - passes
   * - tb-case-pair_debug
     - halted: REGDATA reads of Z and W against the model, writes and reads
       back of Z, W, ZA and WA (both halves of an accumulator), PSLVERR for
       files 12 to 15; the program then uses and stores the values written.
       A breakpoint on a line that holds PAIR, then three single steps over
       lines that hold PAIR, each committing exactly the line at DPC
     - passes
   * - tb-case-pair_irq
     - three lines that hold PAIR and fault (misaligned load into Z, a split
       load into both pairs crossing the end of the data memory, a
       misaligned quarter load), each beside a store; then 16 interrupts
       swept over a loop of lines that hold PAIR, MOVP and MACs on all four
       blocks
     - passes
   * - tb-case-pair_uncached
     - four passes of 13 uncached loads from the external data window into
       Z and W: quarter loads of 4 and 8 words from either port, each in a
       line of its own, beside a quarter load from the data memory on the
       other port, or followed in the next line by one into other registers
       or into the same registers (and the reverse order); loads on routes
       0 to 3 under PAIR into pair 1 beside a data-memory load into pair 0,
       and the other way round. The destinations are given a new value
       before each load, each result is read on its blocks in the next
       line, and the results are stored. The AXI memory answers at full
       speed, then with 30% ready and up to 6 cycles of latency, then with
       10 to 60 cycles of latency. In the last pass the read of each of the
       first 6 loads is held while an interrupt arrives: nothing may commit
       while it is held, and the load's line must commit before the
       interrupt is entered. A quarter load and a load into W from the error
       region then fault with cause AXI and leave their destinations
       unchanged, and the case fails unless exactly these 2 exceptions were
       taken. The AXI master must make exactly one read per uncached load
     - passes
   * - tb-fir-q15-b4, tb-matmul-fp32-b4, tb-fir-fp32-b4, tb-fir-dma-b4
     - the four-block kernels below in lockstep, outputs checked against
       NumPy by ``dv/model/tests/check_b4.py`` within the bounds of Kernel
       checks; the rate from CYCLE_LO and FMA_OPS or MAC_OPS read by the
       program around the kernel, and for tb-fir-dma-b4 the kernel run
       again with DMA writing 32 bytes a cycle into bank 3
     - pass, figures below
   * - tb-boot-b4
     - the boot of tb-boot-full on the four-block build with the four-block
       16-bit FIR and a random program of 2,000 lines that uses all four
       blocks, and Z, W, ZA and WA read back through the debug port; the
       FIR's cycles, lines and MAC_OPS, which the program read around the
       kernel, are read back and printed
     - passes: the FIR in 1,650 cycles (96.97% of 32 MACs a cycle), 337
       registers and 530 written words equal to the model
   * - tb-b4-same-TEST, all of them by tb-b4-compat
     - row B3: each kernel and directed test of the two-block build whose
       program is legal in both builds (the FIR kernels with and without
       DMA, the FFT, every tb-case of the two-block build and the class-HFP
       cases, 61 tests) on the two-block and on the four-block build; the
       testbench's lines of the two runs, which hold the cycle counts,
       rates, timed results and record counts and the cycle of the last
       record, must be equal
     - see below
   * - tb-b4-same-random_compat, tb-b4-same-random_irq_compat,
       tb-b4-same-random_long_compat
     - row B3 on the random programs for both builds (below), at the seeds
       of tb-random-full (1, 2 with interrupts, and 3 for the long program),
       each in lockstep on the two-block and on the four-block build with
       AXI backpressure, error responses, DMA traffic and calls into
       external memory. The testbench's lines of the two runs must be
       equal. They hold a checksum of the loaded program and data, a
       checksum of the kind, PC and cycle of every record, the record,
       exception and interrupt counts, the DMA and AXI counts, the cycle of
       the last record, and CYCLE_LO, CYCLE_HI, LINES, INSTRS, STALL_IL,
       STALL_WAIT, STALL_FRZ, BANK_DMA and MISPRED read over APB at the
       halt
     - pass: 4,651, 4,595 and 11,127 lines with 260 exceptions and 26
       interrupts, equal on both builds
   * - tb-b4-same-ecc-TEST
     - the release figures of tb-fir-fp32-ecc, tb-fir-q15-ecc,
       tb-fir-dma-ecc and the five tb-case-*_ecc targets (INIT sweep by the
       debugger, image written back with its check bits, EN and SCRUB at
       INTERVAL 256) on the two-block and on the four-block build, with the
       comparison of tb-b4-same-TEST
     - pass, 6 to 29 lines compared each

The four-block kernels are written to the pipeline rules, and the model
gives the cycles the core should take. The 16-bit FIR holds the 25 tap
pairs in registers of every block and runs one MACL or MACH on all four
blocks each line, fed by a DAB split load on each port, 51 lines for 32
outputs. The matrix product works on tiles of 4 rows by 16 columns with
two sets of output registers, so that the stores of one tile overlap the
next, and runs one FMA.B on all four blocks each line. A is held
transposed, so that one broadcast load gives the four words of A that a
step needs. The FP32 FIR holds taps 0 to 24 in pair 0 and taps 25 to 49 in
pair 1, runs four chains of FMA.B so that no chain waits, and hands pair
1's partial sums to pair 0 by MOVP. Its samples are held once in bank 0
and once in bank 1, so that the two ports never meet on a half-bank, and
the chain of an output has 50 roundings.

.. list-table::
   :header-rows: 1
   :widths: 34 18 30 18

   * - Figure
     - Goal
     - Measured
     - Test
   * - 16-bit 50-tap FIR, 1,024 samples
     - 80% of 32 MACs a cycle
     - 1,650 cycles, 96.97%
     - tb-fir-q15-b4
   * - FP32 product of two 64 x 64 matrices
     - 85% of 16 FMAs a cycle
     - 16,479 cycles, 99.42%
     - tb-matmul-fp32-b4
   * - FP32 50-tap FIR, 1,024 samples
     - none
     - 3,460 cycles, 95.38% of 16 FMAs counted, 92.49% of the 51,200 FMAs
       the outputs need
     - tb-fir-fp32-b4
   * - slowdown of the 16-bit FIR with DMA at 32 bytes a cycle into bank 3
     - at most 3%
     - 1,649 cycles with DMA, 1,650 without (-0.06%), 1,664 beats in the run
     - tb-fir-dma-b4

The FP32 FIR counts more FMAs than its outputs need because its last round
runs pair 1 on four groups past the end. The random programs of the
two-block build hold the new encodings as illegal lines and read CORE_ID,
so they are not legal in both builds. The generator therefore has a mode
for both builds (``smg_gen_random_compat``, programs ``random_compat``,
``random_irq_compat`` and ``random_long_compat``). It draws the two-block
program of its seed whatever BLOCKS the build has, and leaves out the MFS
of CORE_ID and the three illegal lines that hold a new encoding: MOVP, a
lone PAIR and a load on route 6. ALU op 3A, SEQ op 15 and a load on route
7, which fault in both builds, take their place. A load on route 6 without
PAIR faults in both builds too, but it is left out because the rule for
programs of both builds names it. Everything else of the random programs
is kept, and the model builds the same image in either build, which the
checksum shows. The data of these programs lies in banks 0 to 2 and their
DMA traffic in bank 3 and the program TCM, so BANK_DMA stays 0 and no core
access waits for DMA. Bank contention is compared across the builds by
tb-b4-same-case_bank_contend.

Data cache
----------

The model keeps the data cache as :doc:`memory` describes it: tags, valid
bits and LRU bits per set, every line's refills, store updates and
invalidations taken in the order of its E4 steps, and DCCTL and DC_REFILL,
which it predicts exactly. The testbench passes ``DCACHE_EN``,
``DCACHE_SETS`` and ``DEVICE_BASE`` to the model, and the AXI memory hands it
every data transfer of the AXI master in the order accepted, so that each
refill, cached store, uncached access and debug access is checked against
the line or the debug access that must make it, and none may be left over
at the end. Refill and write errors come from an error region of the
cacheable window (0x7000_0000 to 0x7FFF_FFFF) beside the device one
(0xE000_0000 to 0xEFFF_FFFF).

Each directed case of the cache is a C program built with the encoder
library. It keeps its own copy of the tags, valid and LRU bits, updated as
its lines are emitted, and stores DC_REFILL by MFS beside the count that its
copy gives, so that the count is checked against the model in lockstep and
against this second implementation in the result triples. The testbench
counts the refill reads on the bus (ID 1, 32 bytes, line-aligned, below
``DEVICE_BASE``) and checks them against the last DC_REFILL of the program,
and each case states the exceptions that it raises. The cases make no
uncached load of 32 aligned bytes below ``DEVICE_BASE``, which would look
like a refill.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Checks
     - Result on the RTL
   * - tb-case-dc_fill_lru
     - DC1 to DC3: hits, a miss into an empty set and misses that replace
       the LRU way, every word of both ways read back; DC31: DAB loads at
       halfword offsets served from the cache, a hit and a miss; one line
       hit 16 times in a loop
     - passes, 7 refills
   * - tb-case-dc_hit_delay
     - a cached hit with a consumer 0 to 3 lines behind it, timed with
       CYCLE_LO against result delay 3, and its post-modified pointer
       against delay 1; DC4 and DC6: 16 lines of two hits of one cache
       line in 17 cycles, and of two sets in 33
     - passes: delays of 5, 5, 5 and 6 cycles between the CYCLE_LO reads
       for 0 to 3 lines between, 3 for the pointer, 17 and 33 cycles for
       the two 16-line runs
   * - tb-case-dc_two_ports
     - DC4, DC5, DC7 to DC11 on sets of their own that hold L and M; each
       row is followed by loads of N, L, M and P, each with its DC_REFILL
       checked, so that any difference in contents or LRU bit shows. The
       bus must carry one read of N for DC7, N before P in DC8, N before Q
       in DC9 and N followed by L in DC11
     - passes, 44 refills
   * - tb-case-dc_store_policy
     - DC17 to DC20: stores of 1, 2, 4 and 8 words into a present line
       with loads of the same words right behind them, stores to an absent
       line followed by its refill, and a store and a load of one word of
       a missing line in one line; DC19 right behind a line that refills
       the stored line on both ports; DC27: two cacheable stores in one
       line
     - passes, 4 refills; the load behind the store commits 4 cycles after
       it
   * - tb-case-dc_errors
     - DC23 twice on one line, DC24, DC25 (N then hit), DC26 with the
       refill failing (no device read) and with the device access failing
       (N kept), DC22 and DC28, each checked on the bus as well
     - passes, 8 refills and 8 exceptions
   * - tb-case-dc_device
     - DC29: device loads read on the bus every time; DC26: a refill and a
       device load in one line, the refill first with either port; DC27:
       two device accesses, a device access and a cacheable store each way
       round, two cacheable stores, and two cacheable loads with EN clear;
       a missing load beside a device store
     - passes, 5 exceptions
   * - tb-case-dc_inv_refill
     - DC32, DC33 and INV two lines behind a refill, with the lines of the
       set loaded again behind it; DC34; DC37 both ways; DCCTL read back
       with INV as 0; INV with EN clear
     - passes, 14 refills
   * - tb-case-dc_en_traffic
     - DC30 and EN changed every few lines among cached loads, cached and
       uncached stores, device loads and stores, uncached DAB loads at
       halfword offsets, EN cleared right behind a store, with the AXI
       memory ready 30% of the time and up to 6 cycles of latency
     - fails: an assertion of the AXI master refuses the uncached DAB
       loads at halfword offsets, whose transfers and data the lockstep
       and the bus checks accept (known issues)
   * - tb-case-dc_irq_refill
     - DC41: 12 misses, each with an edge interrupt raised while its refill
       is outstanding on a slow bus, the handler's own load missing once;
       fails unless 12 interrupts are taken and at least 10 rose during a
       refill
     - passes: all 12 interrupts rose during a refill
   * - tb-case-dc_halt_refill
     - DC42: 8 debug halts requested during refills; the halt follows the
       refill, DPC and DC_REFILL are read against the model, and debug
       reads of the refilled line and of the next one make no refill
     - passes: all 8 halts were requested during a refill
   * - tb-case-dc_reset_refill
     - DC43: a core reset while the third refill is outstanding, a DMA read
       presented through the reset and an APB read of DCCTL in the first
       cycle after it, DCCTL and DC_REFILL 0 at the halt on reset, and the
       program run again from boot with every first load missing
     - passes
   * - tb-case-dc_debug_access
     - DC38 to DC40 while halted: reads of a present and an absent line as
       single reads with no refill, writes to a present and an absent line,
       a write to the cacheable error region ending with PSLVERR, and the
       loads after the resume: the written present word hits, the other two
       lines refill
     - passes
   * - tb-case-dc_counters
     - DC46; CORE_ID bit 3; DC_REFILL set by MTS; STALL_FRZ raised by a
       miss by at least 1 and at most the cycles of its line
     - passes: STALL_FRZ rose by 7 over a miss line of 9 cycles
   * - tb-case-dc_busy_freeze
     - DC44, review D1: a miss followed by six lines that each load from
       the cache; one to four lines behind the miss a line loads from L,
       stores to L, stores to N or loads from N, the others hit lines of
       four other sets on both ports. Each of the 16 variants is followed
       by loads of N, L and M with DC_REFILL checked. Last, a stale miss
       with a younger cached load behind it: a refill of C with port 1
       waiting in E2, a load of A right behind it and another two lines
       behind that, C and A in one set. The younger load is held off while
       the stale line is in E3 and hits after A's refill. The rise of
       STALL_FRZ must lie between L + 5 and L + 6 added up and the miss
       goal, with L counted from ARVALID to R of each refill
     - passes in the simulator, 87 refills; STALL_FRZ rose by 17 against
       17 to 18; not run in the coverage build for this revision
   * - tb-case-dc_en_toggle
     - DC35, DC36, review D2: EN cleared and set again around stores of 1, 2
       and 4 words with 0 to 2 lines between, around a store made while EN
       was set, and around two debug writes while halted
     - passes, 16 refills
   * - tb-case-dc_operand_wait
     - DC45, review D3: the missing load's value used by an ALU operation,
       as store data, by the compare ahead of a branch (taken and not) and
       as the pointer of a load, behind 15 patterns of plain lines and lines
       waiting in E2 on a half-bank or on two sets of the cache, among them
       two that hold the consumer in E1 in the missing line's commit cycle
     - passes, 73 refills
   * - tb-case-dc_stale_hit
     - DC12 to DC16, review D4: the younger access one to three lines
       behind the miss, each variant followed by loads of N, L, M and P
       with DC_REFILL checked
     - passes, 93 refills
   * - tb-random-dcache, tb-random-dcache-b4, tb-random-dcache-nodcache
     - random programs with a cacheable and a device window, EN and INV by
       MTS, both ports on lines of a few sets, and refill, write and device
       errors, on the default, four-block and no-cache builds, with the AXI
       memory changing its latency and backpressure during the run
     - not run

Every row of the table of cache cases in :doc:`memory` is covered by one of
these cases except DC21 and the error half of DC39: an error region answers
reads and writes alike, so a line that answers a store or debug write with
an error can never be present in the cache. The LRU state after a core
reset (DC43) is not observable by a program, because every way is invalid
then.

The directed cases run on the default build, and eight of them also on the
four-block build. They do not run on the build without the cache, where
their lines with two cacheable accesses fault. The miss goal is measured on
an idle bus only, and a refill under backpressure is reached by the random
programs, which report no freeze figure. A directed case checks the cache's
contents through the hits and misses of later loads, so a difference that no
later load of its sets meets, such as the LRU bit of a set that is not
loaded again, is left to the model's own tests.

Goals of the cache
~~~~~~~~~~~~~~~~~~

The cache has the plan's goals below, measured at the top level in lockstep
with the model. A run below a goal fails.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Target
     - Goal and measurement
     - Figure
   * - tb-fir-q15-dcache
     - the 16-bit 50-tap FIR over 1,024 samples with its 50 coefficients in
       cacheable external memory and EN set, run twice; the second pass,
       with the cache warm, reaches at least 80% of 16 MACs a cycle by
       CYCLE_LO and MAC_OPS read by MFS around it. The outputs are checked
       against NumPy, and the coefficients may take at most 7 refills
     - met: 97.59% warm (3,279 cycles), 94.90% cold (3,372 cycles), 7
       refills, outputs within 0.4993 LSB of NumPy
   * - tb-case-dc_miss_latency
     - eight misses on one port and eight on both ports of one line, on an
       idle bus with up to 4 cycles of latency: the cycles of the missing
       line less those of the same line hitting, less the cycles from AR to
       R of its refill, at most 6
     - met: 5 cycles beyond AR to R on every miss, on one port and on both
       ports, with 1 to 5 cycles from AR to R
   * - tb-case-dc_stale_freeze, tb-case-dc_stale_freeze_b4
     - the miss goal on the default and the four-block build, on an idle
       bus with fixed latencies of 1, 2, 3, 4, 9 and 25 cycles from AR to
       R. At each latency, in a set that holds L (least recent) and M, line
       A loads N on port 0 or on both ports. The line right behind it loads
       L on port 1 or on both ports (DC12, a stale miss), loads another
       word of N (DC13, a stale hit) or makes no access. Two lines behind
       the last load, a hit of a line of another set is granted the cache
       in that load's first frozen cycle, or an ALU line stands in its
       place. A freeze is the rise of STALL_FRZ between MFS lines around
       these lines, and that of the stale line is the rise less that of
       the plain one-port miss at the same latency. Each miss may freeze
       at most 6 cycles beyond AR to R, and a stale hit at most 2 cycles
       with and without the grant (:doc:`microarchitecture`). Loads of
       N, L and M follow each variant with DC_REFILL checked
     - met on both builds at every latency: a stale miss freezes 6
       cycles beyond AR to R with and without the younger grant, on one
       port and on both ports, a plain miss 5, and a stale hit 2 cycles
       with and without the grant. 301 refills
   * - tb-case-dc_own_refill, tb-case-dc_own_refill_b4
     - DC47 and its neighbours on the default and the four-block build, on
       an idle bus with fixed latencies L of 1, 3 and 9 cycles from AR to
       R. In a set that holds L (least recent) and M, line A loads N on port
       0 and, on port 1, M (DC47), P (DC8), L in the victim way (DC11) or
       other words of N (DC7). It also stores a word of N (DC20) or of M on
       port 0 that port 1 loads, or hits L while port 1 misses N (DC10).
       Each runs with and without a hit of another set granted in A's first
       frozen cycle. Last, a miss of N is followed by a line B that misses a
       line of another set on port 0 while port 1 loads N or L with a stale
       lookup, and by hits in the first and second lines behind B, the
       second of which the rules hold off in E2. The refill reads of each variant and of the loads
       of its set after it must be those of the case's copy of the cache, in
       order, and results and DC_REFILL are checked against the model. A
       freeze is the rise of STALL_FRZ. Each refill of a line may add at
       most L + 6, and DC47 and DC7 must freeze as long as the plain miss.
       DC20's refill is counted over the same store to a present line, B
       over the plain miss ahead of it, and the hits behind B must add no
       frozen cycle. STALL_WAIT is logged and not checked
     - met on the default build at every latency: B with one refill freezes
       L + 5 and DC20's refill L + 6. DC47, DC7 and DC10 freeze L + 5, as
       the plain miss does, with or without the grant, DC8 and B with a
       stale miss 2L + 10 and DC11 2L + 11. The hits behind B add no
       frozen cycle, and STALL_WAIT rises by one more cycle when the second
       line behind B loads. The refills match the copy, 466 in all
   * - tb-case-dc_stale_pair, tb-case-dc_stale_pair_b4
     - the miss goal for two stale lookups of one set in one line, on the
       default and the four-block build, on an idle bus with fixed latencies
       of 2, 3, 4, 9 and 25 cycles from AR to R. In a set that holds L
       (least recent) and M, line A loads a word of N on port 0. Line B,
       right behind it, loads N on port 0 and L on port 1, or L on port 0
       and N on port 1, so that one second read hits A's refill and the
       other misses L, which that refill replaced. Each runs with and
       without a hit of another set two lines behind B. B's freeze is the
       rise of STALL_FRZ less that of A alone at the same latency, and may
       be at most 6 cycles beyond AR to R. B with N alone, on either port,
       must freeze for 1 or 2 cycles, which a fresh hit would not, so a
       lookup made there is stale. The refills of each variant must be N
       and then B's miss, and those of the set's loads after it must be
       those of the case's copy of the cache, in order
     - met on both builds at every latency: B freezes L + 6 when port 0
       hits and port 1 misses, with and without the younger hit, and when
       port 0 misses and port 1 hits. A alone freezes L + 5 and B's stale
       hit 2 cycles. 231 refills
   * - tb-case-dc_stale_two_sets, tb-case-dc_stale_two_sets_b4
     - as tb-case-dc_stale_pair, in two sets that each hold L and M. A loads
       N of the first set on port 0 and N of the second on port 1, and B
       loads M of the first set and an absent line P of the second, or P of
       the first and M of the second. B's stale hits alone load M of the
       first set on port 0 and M of the second on port 1. A may freeze 6
       cycles beyond AR to R for each of its two refills
     - missed on both builds at every latency (known issues): B freezes
       L + 7 when port 0 hits M and port 1 misses P, with and without the
       younger hit, and L + 6 the other way round. A freezes 2L + 10 and
       B's stale hit 2 cycles. 451 refills
   * - tb-case-dc_stale_set_hits, tb-case-dc_stale_set_hits_b4
     - the freeze of two stale lookups in one line that both hit, on the
       default and the four-block build, at the latencies of
       tb-case-dc_stale_pair. Every set holds L (least recent) and M. In one
       set, line A loads N on port 0 and line B, right behind it, loads N
       on port 0 and M on port 1, or M on port 0 and N on port 1. In two
       sets, A loads N of the first set on port 0 and N of the second on
       port 1, and B loads M of the first set on port 0 and N of the second
       on port 1, or the second set's N on port 0 and the first set's M on
       port 1. Each runs without a younger line and with a hit of another
       set in the first or the second line behind B. B's freeze is the rise
       of STALL_FRZ less that of A alone in the same sets at the same
       latency, and must be exactly 2 cycles in one set and 3 in two
       (:doc:`microarchitecture`). B with one of its loads alone must freeze
       the 2 cycles of a stale hit, so a lookup made there is stale. The
       refills of each variant must be A's alone, and those of the set's
       loads after it must be those of the case's copy of the cache, in
       order. STALL_WAIT is logged and not checked
     - met on both builds at every latency: B freezes 2 cycles in one set
       and 3 in two, with and without the younger hit, and each of its lone
       stale hits 2. A alone freezes L + 5, and 2L + 10 in two sets. 866
       refills
   * - tb-case-dc_freeze_sweep, tb-case-dc_freeze_sweep_b4
     - 318 plain misses of 1 to 8 words on port 0, port 1 or both ports of
       one line, each at its own place among the lines before it: the
       target of a jump, of a taken branch (also predicted), of a call or
       of a return, behind a branch not taken, a loop exit or loop end, an
       MTS, a hit, a miss 0 to 4 lines ahead or in any set one bit from its
       own, a pointer loaded by a miss, a cached store to a present, absent
       or own line, a device store or load, data-memory stores and loads,
       an MFS and an interlock of 1 to 3 cycles, at every word of its fetch
       block in lines of 1 to 4 words, and in external code. Each runs with
       an AR to R latency L of 1, 2, 3, 4 and 9 cycles on an idle bus, and
       three times at one code alignment: with its cache line absent,
       present, and without the access. The differences of the rises of
       STALL_FRZ, read by MFS around it, give a miss of at most L + 6 and a
       hit that does not freeze. Results and DC_REFILL are checked against
       the model
     - met on both builds: every miss froze the pipeline for L + 5 at each
       latency, and no hit froze
   * - tb-dc-en-fir_fp32, tb-dc-en-fir_q15, tb-dc-en-fir_fp32_dma,
       tb-dc-en-fir_q15_dma, tb-dc-en-case_dma_stream,
       tb-dc-en-case_dma_limit, tb-dc-en-case_dma_word,
       tb-dc-en-case_irq_latency, tb-dc-en-case_mispredict
     - each release figure whose data sit in the data memory, run with EN
       clear and then with EN set by the debugger at the halt on reset: its
       goals must hold, and its figure lines (cycles, results and latencies)
       must be equal in the two runs
     - met and equal: FP32 FIR 6,836 cycles (93.62%), 16-bit FIR 3,295
       cycles (97.12%), both 0.00% slower with DMA, interrupt latency at most
       14 cycles running and 11 from IDLE, mispredict penalty at most 6
   * - tb-b4-same-case_dc_fill_lru, tb-b4-same-case_dc_stale_hit
     - two cached programs on the two-block and the four-block build, with
       equal results and cycle counts
     - pass, with 12 and 65 lines compared

Interrupt latency
-----------------

The latency is counted from the cycle in which the source input rises to the
cycle in which the handler's first line issues into E1, in values of
CYCLE_LO, with the AXI master and DMA idle. A commit record is valid in the
cycle in which its line commits, and an MFS reads its register at commit, so
the record of an MFS of CYCLE_LO gives the counter value of the cycle in which
the record is valid. The program reads CYCLE_LO into J10 shortly before the
interrupt (value C_ref in cycle n_ref of the testbench), and the testbench
raises the input at a random point of cycle n_ref + d, whose counter value
is C_ref + d because the counter advances once a cycle while the core is not
halted. The handler's first line reads CYCLE_LO into J12 (value C_h) at
commit in E4, three stages after E1, and waits in none of them because it
makes no memory access. The latency is then (C_h - 3) - (C_ref + d). The
test also checks that C_h - C_ref equals the number of cycles between the
two records, and prints the figure from the record times (the time from the
input's rise to the start of the handler's issue cycle) as a cross-check.
Gate-level simulation
---------------------

``make gate`` runs outside CI. It simulates the netlist of ``make synth``
(``build/synth/smg_core.v``), or a routed netlist given as ``GATE_NETLIST``,
with the PDK's cell models without timing and with behavioural models of
the memory macros from ``dv/gate``. Every flip-flop and memory word
starts at X. The boot testbench runs the 16-bit FIR of tb-boot-full,
loading only the data-memory rows that the program uses. It asserts that the
AXI handshakes, PREADY, ``halted_o`` and ``idle_o``, and every other bit of
every output port, are known at every clock edge once both resets are
released. With BLOCKS=4, ``make gate`` takes the four-block netlist and
runs the four-block 16-bit FIR of tb-boot-b4 with the same checks. The
netlist's outputs reach the testbench 0.2 ns late, because without delays
they change in the same time step as the clock edge. ``make gate-rand``
runs the same test from a random start state instead of X, and does not
replace it. The random-start run below was made before the BTB and the
cache tags moved into the register-file macros, whose models are in
``dv/gate``, and has not been repeated on a netlist of this revision.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Netlist
     - Result
     - Run time
   * - synthesized, 542,270 cells
     - passes: every control output known from the release of reset on,
       the pass word 3,367 cycles after RESUME, 1,536 data words (521
       written by the program) and 134 registers equal to the model
     - 41 s, compile included
   * - synthesized four-block core (``make gate BLOCKS=4``), 873,893 cells
     - passes: every control output known from the release of reset on,
       the pass word 1,762 cycles after RESUME, the kernel in 1,650 cycles
       as on the RTL, 1,789 data words (530 written by the program) and 337
       registers equal to the model
     - 59 s, compile included
   * - synthesized, from a random start state (``make gate-rand``), on an
       earlier netlist of 603,765 cells
     - passes: the pass word 3,322 cycles after RESUME, 1,536 data words
       (521 written by the program) and 134 registers equal to the model,
       no assertion failed
     - 22 to 23 minutes, because the simulator's random-start mode runs at its
       plain pace
   * - routed, at reduced memory depths
     - not run: at 256 rows per half-bank the FIR's input samples at
       0x4000 lie in a hole of the data memory, and the boot testbench has
       no program placed for a reduced depth
     - none

Cover points
------------

The five corner cases of the requirements are cover points of ``make
coverage``, each hit by the directed case written for it. The four-block
build adds cover points of its own, bound into that build only: a line
with PAIR for each row of the table of allowed pair fields (Instruction
set, Pair prefix), MOVP, quarter loads into both block pairs, a BR on ZF
and on WF in the line after the compare, MACs on all four blocks in
consecutive lines, and debug access to Z and W while halted.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Condition
     - Cover point
     - Hit by
   * - a line that holds a store and a faulting load
     - ``StoreFaultingLoad_C``
     - tb-case-store_fault
   * - an interrupt on the last iteration of a nested zero-overhead loop
     - ``IrqLastInnerPass_C``
     - tb-case-irq_nested_loop
   * - an unaligned octet split load at a circular-buffer wrap
     - ``OctetSplitWrap_C``
     - tb-case-dab_circ
   * - both core ports and DMA on one bank in one cycle, under AXI
       backpressure
     - ``BankThreeWayHeld_C``
     - tb-case-bank_contend
   * - a predicted branch whose target line straddles a cache line during
       refill
     - ``TargetStraddleRefill_C``
     - tb-case-refill_straddle
   * - an ALU, shifter, MAC or class-HFP operation with pair field 1 and
       with pair field 2
     - ``PairComputeOne_C``, ``PairComputeBoth_C``
     - tb-case-pair_blocks, tb-random-b4
   * - MOVXY with pair field 1 and with pair field 2
     - ``PairMovxyOne_C``, ``PairMovxyBoth_C``
     - tb-case-pair_blocks
   * - MOVP with pair field 1 and with pair field 2, and the exchange of
       the two pairs (blk 3, pair field 2)
     - ``PairMovpOne_C``, ``PairMovpBoth_C``, ``MovpExchange_C``
     - tb-case-pair_blocks
   * - a load on each of routes 0 to 3 with pair field 1 and with pair
       field 2
     - ``PairLoadXOne_C`` to ``PairLoadBcastBoth_C`` (eight)
     - tb-case-pair_blocks, tb-random-b4
   * - a store on each of routes 0 to 2 with pair field 1
     - ``PairStoreXOne_C``, ``PairStoreYOne_C``, ``PairStoreSplitOne_C``
     - tb-case-pair_blocks, tb-random-b4
   * - a load or store on route 4 or 5 in a line with PAIR
     - ``PairAddrRoute_C``
     - tb-random-b4
   * - a SEQ, AGU or IMMX instruction in a line with PAIR
     - ``PairFieldZero_C``
     - tb-case-pair_blocks, tb-random-b4
   * - a quarter load of 4 and of 8 words into both block pairs
     - ``QuarterQuadBothPairs_C``, ``QuarterOctetBothPairs_C``
     - tb-case-pair_blocks, tb-case-pair_scoreboard
   * - a BR on ZF and on WF in the line after the compare that sets it
     - ``BranchZfAfterCompare_C``, ``BranchWfAfterCompare_C``
     - tb-case-pair_scoreboard
   * - 16-bit MACs on X, Y, Z and W in lines issued in consecutive cycles
     - ``MacFourBlocksBackToBack_C``
     - tb-case-pair_scoreboard, tb-fir-q15-b4
   * - a debug read and write of Z and of W while halted
     - ``DebugReadZ_C``, ``DebugWriteZ_C``, ``DebugReadW_C``,
       ``DebugWriteW_C``
     - tb-case-pair_debug

Coverage is measured on the RTL only, over the two-block and the
four-block builds together. ``make coverage`` of this revision, run by
``.ci/run`` with ``COV_JOBS=3``, reached 98.5% of lines (5,325 of 5,407)
and 97.4% of branches (2,263 of 2,324) against the target of 90%, passed
all 168 runs and hit all 64 cover points. The cover points, the
figure of each module and the exclusions, each with a reason, are listed in
the README of ``dv/coverage``.

Kernel checks
-------------

The FIR and FFT outputs are compared exactly with the reference model and
against a double-precision NumPy reference within these bounds.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kernel
     - Bound
   * - FP32 FIR
     - abs(y - y_ref) <= 16 x 2^-24 x sum over k of abs(h_k x_(i+k)). The
       longest chain of an output has 15 roundings (13 multiply-adds and two
       additions), and 16 units in the last place bound that recursive sum.
   * - 16-bit FIR
     - within 0.5 LSB of sum(h x) / 2^15; the 40-bit accumulation is exact
       and only the final rounded extract adds error
   * - FP32 matrix product, 64 x 64 (four-block build)
     - abs(c_ij - c_ref) <= (r + 1) x 2^-24 x sum over k of abs(a_ik b_kj),
       with r the roundings in the longest chain of an output as the
       kernel is written (64 when each output takes all 64 products in one
       chain of FMAs)
   * - FP32 FFT, 256 points
     - norm(y - y_ref) <= 41 x 2^-24 x norm(y_ref), the 2-norm over all 256
       complex bins, y_ref the double-precision DFT of the FP32 input. Each
       butterfly output takes two fused multiply-adds and the rounding of its
       FP32 twiddle, at most 2^-24 (2 abs(a) + 3 abs(b)) per component, so a
       stage adds at most 2 sqrt(13) x 2^-24 of its input norm. Eight stages
       of norm sqrt(2) give about 40.8 x 2^-24. The bit-reversal permutation
       adds no error.

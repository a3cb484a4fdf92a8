# Siamang-DSP

Siamang-DSP is a static-superscalar vector DSP core in SystemVerilog. Each
cycle it issues one line of up to four 32-bit instructions to two SIMD
compute blocks and two address units. The blocks are fed from a 256 KB
four-bank data memory through two 256-bit short-vector ports. The core runs
on one clock, with a 360 MHz target in ASAP7.

This revision is release 1.2 (release 1.1 with a 16 KB data cache for
external memory) with its repairs: a debug reset cancels the watchpoint
matches of lines in flight, a fetch check no longer fires on a legal late
LOOP setup, the registers of both AXI ports and of the APB debug port are
cleared at the assertion of their reset by a port reset, so that no
register that runs on takes an input that an asynchronous reset changes,
and one second read of a data cache set answers the stale lookups of both
ports. A freeze of one refill therefore stays within the miss goal for
every mix of fresh and stale lookups on the two ports but one: a stale hit
on port 0 beside a stale miss of port 1 in another set freezes one cycle
over it (`doc/known_issues.rst`). Every test passes in the simulator but
the three that measure that case. The layouts of both builds (`make pnr`
and `make pnr BLOCKS=4`) pass sign-off at 360 MHz, with every module of
each proved equal to its RTL. The figures are in `syn/README.rst`.
Release 1.1 holds every feature of the first
release, packed FP16 and BF16, single-error-correct, double-error-detect
protection of the data memory with its patrol scrub, and the four-block
build (`BLOCKS = 4`), which runs its random tests, directed cases and
kernels in lockstep with the model and gives the same results and cycle
counts as the default build on every program of the tests that is legal
in both. The figures are in the table below and in `syn/README.rst`, and
what is missing or weak is in `doc/known_issues.rst`.

```
                 +--------------------------------------------------+
  AXI4 master <--+ AXI master <-- icache <-- fetch, BTB, RAS, loops |
   (refills,     |                 program TCM (64 KB)              |
    uncached)    |                      |                           |
                 |        align -> decode -> issue/scoreboard       |
                 |          |          |          |           |     |
                 |     block X     block Y     unit J      unit K   |
                 |   regs, ALU,  regs, ALU,   pointers    pointers  |
                 |   shifter,    shifter,        |           |      |
                 |   MAC/FPU     MAC/FPU      port 0      port 1    |
                 |          \        /           \           /      |
                 |     load-store unit, store queue, DAB, data      |
                 |     cache (16 KB, refilled by the AXI master)    |
                 |                       |                          |
  AXI4 slave ----+-> DMA ---->  data memory: 4 banks x 2 half-banks  |
  APB debug -----+-> debug     interrupts (64)      commit, counters |
  irq_i[63:0] ---+-> sync                                           |
                 +--------------------------------------------------+
```

## Features

- Instruction lines of one to four instructions, fully interlocked, with
  atomic commit and precise exceptions at line boundaries.
- Compute blocks X and Y: 64 x 32-bit registers addressed as single, pair,
  quad or octet; ALU and shifter on 32-bit words and packed 16- and 8-bit
  lanes, wrapping or saturating by opcode; SIMD or per-block dispatch.
- MAC/FP unit per block: four IEEE 754 binary32 FMA lanes with all five
  rounding modes, flags and denormals; in each lane two half-precision
  datapaths for packed FP16 and BF16 (16 half-lane operations a cycle per
  core), widening FP16 and BF16 FMAs into binary32 and conversions; eight
  16x16 MACs into eight 40-bit accumulators; two complex 16-bit MACs.
- Address units J and K: post-modify, circular buffers, bit-reversed update.
- Two load/store ports of 1, 2, 4 or 8 words with direct, split and
  broadcast routing, data alignment buffers, a 4-entry store queue, and a
  half-bank arbiter per half-bank between the ports, the queue and DMA.
- Data memory protected by a Hsiao (39,32) code on every word, with the
  check bits in their own macros beside the data: correction and detection
  on core loads (MEMERR on an uncorrectable word), debug reads, DMA reads
  and DMA partial-word merges; a patrol scrub with locked repairs, a
  zeroing sweep, the registers ECCCTL, ECCSTAT and ECCADDR, and the
  outputs `ecc_ce_o` and `ecc_ue_o`.
- Two nested zero-overhead loops set up from the fetch block, a BTB and a
  return stack restored from a committed copy after a flush.
- A 16 KB 2-way data cache for external memory below `DEVICE_BASE`, with
  32-byte lines, write-through with no write-allocate, enabled and
  invalidated through DCCTL: a load that hits has the result delay of a
  data-memory load, and a miss freezes the pipeline for one 32-byte AXI
  read that both ports of a line share.
- A 64 KB program TCM and a 32 KB 4-way instruction cache with 64-byte
  lines, critical-beat-first refill, hit-under-refill, a pseudo-LRU victim
  per set and a whole-cache invalidate by the system register ICCTL.
- 64 interrupt sources with 8 nested levels, APB debug with breakpoints and
  watchpoints, performance counters.
- Boot through the ports: halt on reset through APB, program and data
  loaded by DMA, resume through APB.
- Build options: `FPU_EN`, `ICACHE_EN`, `DCACHE_EN` and `BLOCKS` (2, the default, or 4
  for blocks Z and W beside X and Y, reached through a pair prefix); the
  memory depths are parameters of `smg_core`, with the full sizes as
  defaults.

The specification is in `doc/` (reStructuredText, starting at
`doc/index.rst`). `doc/known_issues.rst` lists what is missing or failing.

## Building and testing

```
make ci
```

runs the stages below side by side, each into its own log in `build/ci`,
and prints the logs in this order as the stages end. A stage that fails
fails the run without stopping the others, and the output ends with the
summary line of `make test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the six builds (full, without FP, without the instruction cache, without the data cache, the minimal build without all three, and the four-block build), and Verilator -Wall on their synthesis view, where a signal that nothing reads is an error |
| `make elab` | the design read by synthesis: no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test, ending with a line `N passed, N failed` |
| `make formal`, `make formal-sim` | SymbiYosys proofs of the arbiters, store queue, DMA slave, interrupt controller, AXI master and data cache, and the same properties in the simulator; a bounded proof that every signal between the core's and the debug unit's reset domains changes only on clock edges, and a proof with netlist checks that the registers of the AXI ports and of the APB port are cleared at the assertion of `rst_ni` and of `dbg_rst_ni` and that the core and the debug unit take them only through registers of their own (proofs only) |
| `make mutants` | the 67 one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | line and branch coverage of the RTL under Verilator, against 90% |

Each stage runs its own jobs in parallel, with these limits:

| Variable | Jobs at once | Default |
|---|---|---|
| `TEST_JOBS` | targets of `make test` | half the cores |
| `FORMAL_JOBS` | proof jobs, and testbenches of `make formal-sim` | one per core |
| `MUTANT_JOBS` | mutants, each in its own copy of the tree | half the cores |
| `COV_JOBS` | coverage builds and runs | 6 |
| `COV_BUILD_JOBS` | C++ compile jobs of each coverage build | 2 |

`.ci/run` installs the packages the checks use (the compiler cache, and
softfloatpy and NumPy in a virtual environment) and runs `make ci`. On a
clean clone of this revision, with an empty home folder, `TEST_JOBS=3`,
`MUTANT_JOBS=2`, `COV_JOBS=3` and `FORMAL_JOBS=3`, it passed in 2,639 s on
an eight-core machine with 24 GB, beside the four-block layout: lint and
elab on all six builds, 301 of 304 tests with the 3 failing tests listed
in the known issues, all nine proofs and the seven testbenches of their
properties, all 67 mutants (65 caught, 2 waived), and coverage with 168 of
168 runs, 98.5% of lines, 97.4% of branches and 64 of 64 cover points.

Outside CI:

| Target | What it does |
|---|---|
| `make model` | the Murphi models of the data-memory ordering, the scrub unit's repairs, the sweep and the data cache's ordering in the pipeline |
| `make synth` | synthesis of the full-size core, with the worst path into each unit; `BLOCKS=4` for the four-block core, as for `make gate` and `make pnr` |
| `make synth-unit SYNTH_TOP=...` | synthesis of one module alone |
| `make pnr` | layout of the whole core at reduced memory depths with the units' hierarchy kept, sign-off timing at both corners, a design rule check of the whole final layout, and an equivalence proof of every module (`syn/README.rst`); `PNR_REUSE=1` reruns sign-off and the proofs on a finished layout |
| `make gate` | the netlist of `make synth` in the simulator from X: every output known after reset, and the 16-bit FIR (the four-block FIR with `BLOCKS=4`) booted through the ports against the model |
| `make gate-rand` | the same FIR on the netlist from a random start state |

The simulator, synthesis, layout and equivalence tools and their versions
are named in `tools/README.rst`.

## Measured results

Each figure below was measured by the make target named beside it. The
simulation figures are of the default build, with the reference model
checking every committed line; the boot, netlist and layout rows say what
they ran on.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| FP32 50-tap FIR, 1,024 samples | at least 85% of 8 FMAs a cycle | 93.6% (6,836 cycles) | tb-fir-fp32 |
| 16-bit 50-tap FIR, 1,024 samples | at least 80% of 16 MACs a cycle | 97.1% (3,295 cycles) | tb-fir-q15 |
| packed FP16 50-tap FIR, 1,024 samples | no target | 15.54 half-lane FMAs a cycle, 97.1% of 16 (3,295 cycles); within the checker's bound of NumPy | tb-fir-fp16 |
| BF16 50-tap FIR accumulated in binary32 by the widening FMA, 1,024 samples | no target | 7.80 FMAs a cycle, 97.5% of 8 (6,565 cycles); within the checker's bound of NumPy | tb-fir-bf16 |
| FIR slowdown with DMA streaming into another bank | at most 3% | 0.0% | tb-fir-dma |
| 16-bit 50-tap FIR, coefficients in cacheable external memory, EN set, cache warmed by one pass | at least 80% of 16 MACs a cycle (the specification's goal) | 97.59% warm (3,279 cycles), 94.90% on the cold pass (3,372 cycles), 7 refills | tb-fir-q15-dcache |
| data cache miss on an idle bus, one port and both ports on one line | freeze at most 6 cycles beyond the AR to R latency (the specification's goal) | 5 cycles beyond for both | tb-case-dc_miss_latency |
| plain misses at 318 places among the lines before them, AR to R 1, 2, 3, 4 and 9, both builds | the same goal | 5 cycles beyond at every place and latency | tb-case-dc_freeze_sweep, tb-case-dc_freeze_sweep_b4 |
| stale misses and stale hits with and without a younger line granted the cache, AR to R 1 to 25, both builds | the same goal | a stale miss 6 beyond, a plain miss 5, a stale hit 2 cycles | tb-case-dc_stale_freeze, tb-case-dc_stale_freeze_b4 |
| a miss beside a lookup of another line of its set (DC47 and its neighbours), AR to R 1, 3 and 9 | the same goal for each refill | 5 beyond, a stale lookup beside a fresh miss 5, a store beside its own line's refill 6 | tb-case-dc_own_refill, tb-case-dc_own_refill_b4 |
| two stale lookups of one set in one line right behind a refill, one hitting and one missing, either port, with and without a younger line, AR to R 2, 3, 4, 9 and 25, both builds | the miss goal for the refill | L + 6 in every variant | tb-case-dc_stale_pair, tb-case-dc_stale_pair_b4 |
| the same with the two lookups in two sets | the same goal | missed: L + 7 when port 0 hits and port 1 misses, L + 6 the other way round (known issues) | tb-case-dc_stale_two_sets, tb-case-dc_stale_two_sets_b4 |
| two stale lookups in one line that both hit, one set and two sets, both builds | 2 and 3 cycles, as the specification gives | 2 and 3 cycles in every variant | tb-case-dc_stale_set_hits, tb-case-dc_stale_set_hits_b4 |
| every mix of no load, fresh and stale hits and misses on two ports, one line, one set or two sets, at the load-store unit, L of 1, 2, 3 and 9 | the same goal for each single refill | 396 of 396 cases with a goal met over one port, one line and one set; in two sets the stale port 0 hit beside a stale port 1 miss L + 7 (known issues) | test-mem-lsu-stale-one-set, test-mem-lsu-stale |
| release figures whose data sit in the data memory, EN set | as with EN clear | equal results and cycle counts in all 9: FP32 and 16-bit FIR, both with DMA, DMA stream, limit and word, interrupt latency, mispredict penalty | tb-dc-en-TEST |
| cached programs on both builds | same results and cycle counts | equal: 2 directed programs and 2 random programs | tb-b4-same-case_dc_fill_lru, tb-b4-same-case_dc_stale_hit, tb-b4-same-random_dcache_compat, tb-b4-same-random_dcache_irq_compat |
| four-block build: 16-bit 50-tap FIR, 1,024 samples | at least 80% of 32 MACs a cycle (the specification's goal for this build) | 96.97% (1,650 cycles) | tb-fir-q15-b4 |
| four-block build: FP32 product of two 64 x 64 matrices | at least 85% of 16 FMAs a cycle (the specification's goal) | 99.42% (16,479 cycles) | tb-matmul-fp32-b4 |
| four-block build: FP32 50-tap FIR, 1,024 samples | no goal, rate reported | 95.38% of 16 FMAs a cycle counted (3,460 cycles) | tb-fir-fp32-b4 |
| four-block build: FIR slowdown with DMA streaming into another bank | at most 3% | -0.06% (1,649 cycles against 1,650) | tb-fir-dma-b4 |
| four-block build: programs legal in both builds | same results and cycle counts | equal on both builds: 73 of 73 kernels and directed tests, 3 of 3 random programs and 9 of 9 release figures with the code on | tb-b4-compat, tb-b4-same-random_compat, tb-b4-same-random_irq_compat, tb-b4-same-random_long_compat, tb-b4-same-ecc-TEST |
| first handler line issued after an interrupt, idle bus | at most 20 cycles | 14 running, 11 from IDLE, counted at issue in CYCLE_LO (13.3 and 10.9 at commit, as a cross-check) | tb-case-irq_latency |
| the same behind a full store queue and a load waiting on it | at most 20 cycles | 15 running, 11 from IDLE | tb-case-irq_latency_stores |
| mispredict penalty | at most 6 cycles | 5, or 6 when the target straddles two fetch blocks | tb-case-mispredict |
| result delays 1, 2, 3, 4 | as specified | all 29 producer and distance pairs exact | tb-case-delays |
| branch, jump and LOOP delays after a J or K result | 1 line | all 16 measured windows exact | tb-case-branch_delays |
| DMA against a store loop on the same word | once in every 4 cycles | 275 accesses in 1,080 cycles | tb-case-dma_word |
| DMA streams of reads and of writes | one beat a cycle | 1.000 and 1.000 over 2,000 cycles | tb-case-dma_stream |
| DMA transactions accepted and not finished | at most 8 | 8 with responses held; the 9th accepted one cycle after a response | tb-case-dma_limit |
| nested zero-overhead loops, distinct and shared end lines | no cycle beyond the lines | cycles equal to lines in all six nests | tb-case-loop_nest |
| calls and returns discarded by an exception or interrupt | no mispredict beyond each transfer's first BTB miss | 8 mispredicts for 8 transfers in each test | tb-case-ras_exception, tb-case-ras_irq |
| four taken branches sharing one BTB set, alone and beside a taken branch to the next line | one mispredict for each branch's first miss | 4 mispredicts in both | tb-case-btb_alias4, tb-case-btb_seq_target |
| loops closed by a BTB-predicted taken branch, one to eight lines, and loops that branch into their own fetch block | one fetch cycle per taken branch, hidden where fetch runs ahead; two mispredicts a loop | cycles a pass and mispredicts as derived, for all ten loops | tb-case-btb_taken_bubble, tb-case-btb_self_block |
| three hot lines of one cache set against misses beside them, 24 passes | no target | 4 refills of the hot lines (36 with one global round-robin victim), 1,461 cycles | tb-case-icache_plru |
| seven lines of one cache set called 128 times in a fixed pseudo-random order | refills as the pseudo-LRU tree of the specification predicts | 58 refills predicted and 58 seen, equal on each of the seven lines | tb-case-icache_plru_order |
| FP lanes against softfloat vectors, with every class-HFP operation | all pass | 31,500 binary32 and 17,980 half-precision instructions, 0 failures | test-mac |
| half-precision datapath against the model's FP16 and BF16 lanes | all pass | 224,722 checks, 0 failures | test-fma-half |
| FP16 and BF16 reference arithmetic of the model | all pass | 185,443 vectors, 0 failures; the rational reference 219,062 checks against softfloat, 0 failures | test-model-half, test-half-ref |
| accesses into the holes of the layout's reduced memory depths | faults, DECERR and PSLVERR as specified | 120 checks, 0 failed | tb-reduced-depth |
| boot through the ports, FIR and a random program, full, minimal and four-block builds | results equal to the model | 65,536 data words and 134 or 291 registers equal; on four blocks 337 and 451 registers | tb-boot-full, tb-boot-min, tb-boot-b4 |
| synthesized netlist from X, booted through the ports | every output known after reset; FIR equal to the model | both met, 20 s, on the netlist of the synthesis row below; on the four-block netlist with the four-block FIR, 35 s | gate, gate BLOCKS=4 |
| one-line RTL faults | each caught or waived | 65 of 67 caught, 2 waived with their reasons; m75 to m79 and m81 on the data cache's lines caught by the tests named before their run, m78 by tb-case-bank_contend after it survived its unit test, m82 on the instruction cache's pseudo-LRU update by tb-case-icache_plru_order, m83 to m85 on the second read of both ports by test-mem-dcache and tb-case-dc_stale_pair | mutants |
| FP32 and 16-bit FIR with EN and SCRUB set at INTERVAL 256, after a sweep | 85% and 80% | 93.6% (6,836 cycles) and 97.1% (3,295 cycles) | tb-fir-fp32-ecc, tb-fir-q15-ecc |
| FIR slowdown with DMA streaming, code on | at most 3% | 0.0% | tb-fir-dma-ecc |
| DMA streams, DMA limit and DMA against a store loop, code on | as without the code | 1.000 and 1.000 beats a cycle; 8 open with the 9th one cycle after a response; 275 accesses in 1,084 cycles | tb-case-dma_stream_ecc, tb-case-dma_limit_ecc, tb-case-dma_word_ecc |
| interrupt latency and mispredict penalty, code on | at most 20 and 6 cycles | 14 running, 11 from IDLE; 5, or 6 on a straddle | tb-case-irq_latency_ecc, tb-case-mispredict_ecc |
| one full patrol pass at INTERVAL 16 | no target; 1,024 rows x 16 = 16,384 cycles by the specification | 16,385 cycles; a flipped word repaired 4,625 cycles after the flip | tb-case-ecc_patrol_fir |
| INIT sweep of the whole memory | no target; at most 4/3 x 1,024 + 1 cycles under whole-word DMA by the specification | 1,043 cycles from the MTS to INIT_BUSY read low, idle; 1,040 from the debugger's write | tb-case-ecc_patrol_fir, tb-fir-fp32-ecc |
| error table, every consumer, RAM and DAB, in lockstep | as specified | all cases pass in lockstep, with MEMERR, SLVERR and PSLVERR exact, and `ecc_ce_o` and `ecc_ue_o` to the cycle: high in the cycle after a load's or debug read's report, low from the cycle of a clear, and equal to ECCSTAT at every read | tb-case-ecc_* |
| code: every single and double flip of 202 words | all pass | 354,592 checks, 0 failures | test-ecc-codec |
| E3 load path with the decoders, full size, ideal clock | 2,777.8 ps | +948.0 ps, with the data cache's row joined behind the last select | synth |
| 256-point FP32 FFT | no target | 1,253 cycles, 81.7% of 8 FMAs a cycle | tb-fft |
| RTL line and branch coverage, every build | 90% | 98.5% of lines, 97.4% of branches, 5 exclusions with reasons; 64 of 64 cover points, 168 of 168 runs | coverage |
| compute block cells | no target | 147,366 | synth-unit SYNTH_TOP=smg_cblock |
| clock, slow corner, full-size synthesis | 2,777.8 ps (360 MHz) | met with 18 ps by the synthesis tool's layout estimate; with ideal clocks before repair -1,758.5 ps; 563,759 cells, 55,181 registers, the data cache included | synth |
| whole-core layout at 256 rows per data memory half-bank, 256 rows of program TCM and 128 instruction cache sets, data cache and all logic at full size, units kept as modules | every net routed, no DRC violation in the final layout, no negative slack at 2,777.8 ps, every module equal to its RTL | met: every net routed, 0 violations in the check of the whole final layout, setup +1.9 ps at WC and +738.4 ps at BC, hold +38.8 ps at WC and +27.7 ps at BC, 40 of 40 modules proved | pnr |
| four-block build: clock, slow corner, full-size synthesis | 2,777.8 ps (360 MHz) | met with 36 ps by the synthesis tool's layout estimate; with ideal clocks before repair -1,653.4 ps; 902,395 cells, 79,426 registers, the data cache included | synth BLOCKS=4 |
| four-block build: whole-core layout at the same depths | as for the default build | met: every net routed, 0 violations in the check of the whole final layout, setup +0.7 ps at WC and +683.3 ps at BC, hold +61.7 ps at WC and +27.1 ps at BC, 58 of 58 modules proved; the second layout of this RTL, at a placement density of 0.40, after the first at 0.45 missed setup by 320.1 ps (syn/README.rst) | pnr BLOCKS=4 |

Programming model
=================

Siamang-DSP issues one instruction line per cycle. A line holds one to four
32-bit instructions, and bit 31 of each instruction marks the last instruction
of its line. All instructions of a line read their operands from the state
before the line and write their results together when the line commits, so a
program behaves as if lines executed one at a time in program order. Every
register is interlocked: a line that needs a result not yet available waits,
and no program can observe the pipeline except through timing and the
performance counters.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Name
     - Size
     - Use
   * - X0..X63
     - 64 x 32
     - Compute block X register file
   * - Y0..Y63
     - 64 x 32
     - Compute block Y register file
   * - Z0..Z63, W0..W63
     - 64 x 32 each
     - Compute blocks Z and W register files (four-block build)
   * - J0..J31
     - 32 x 32
     - Address unit J register file (pointers, modifiers, integers); J31 is
       the link register of calls
   * - K0..K31
     - 32 x 32
     - Address unit K register file
   * - JB0..JB7, JL0..JL7
     - 8 + 8 x 32
     - Circular-buffer base and length of pointers J0..J7
   * - KB0..KB7, KL0..KL7
     - 8 + 8 x 32
     - Circular-buffer base and length of pointers K0..K7
   * - XA0..XA7, YA0..YA7
     - 8 x 40 each
     - MAC accumulators of blocks X and Y
   * - ZA0..ZA7, WA0..WA7
     - 8 x 40 each
     - MAC accumulators of blocks Z and W (four-block build)
   * - XF, YF, JF, KF, and ZF, WF
     - 4 bits each
     - Condition flags EQ, LT, LE and UN of each block and address unit; ZF
       and WF in the four-block build only
   * - System registers
     - 32 bits each
     - Status, FP control and status, exception state, interrupt return
       registers, loop registers, interrupt controller, error correction of
       the data memory, cache control, counters (see :doc:`sysregs`)

The default build has two compute blocks, X and Y. The four-block build
(``BLOCKS = 4``, :doc:`interface`) adds blocks Z and W, each with the
register file, accumulators and flags of X, and reaches them through the
pair prefix of :doc:`isa`.

Compute registers are addressed as a single register, a pair, a quad or an
octet (1, 2, 4 or 8 consecutive registers). The first register of a group
must be a multiple of the group size, otherwise the instruction is an illegal
encoding. Word i of a group is register base + i. Packed lanes number from the
least significant end: halfword 0 is bits 15:0, byte 0 is bits 7:0.

Data formats
------------

Integer instructions work on 32-bit words, two 16-bit halfword lanes or four
8-bit byte lanes per word. Each arithmetic opcode fixes its lane size and its
overflow behaviour (wrapping, signed saturating or unsigned saturating), so
saturation is chosen by instruction and never by a mode. Fractional Q31 and
Q15 values use the signed saturating forms for addition, subtraction,
absolute value and negation, and the fractional MAC forms for products.
Floating-point instructions work on IEEE 754 binary32 values.

Lines and slots
---------------

The functional units are the ALU, shifter and MAC/FP unit of each block
(six units, twelve in the four-block build), the address units J and K, and
the sequencer. A compute instruction names its blocks: X, Y, or both (SIMD),
in which case it takes the unit in both blocks and each block works on its
own registers. In the four-block build the pair prefix chooses the block pair
or pairs in which the names apply, and an instruction takes the unit of
every block that it runs in. A line can therefore run one ALU operation on
X and Y and another on Z and W, but not two in one block. An access to
memory takes the address unit that forms its address. A line is illegal when
any of the following holds, and it then faults at commit with the illegal-line
exception:

* it has more than four instructions (no last bit within four);
* two of its instructions need the same unit (the ALUs of X and Z are two
  units);
* two of its instructions write the same register, accumulator or flag
  register (a post-modified pointer counts as a write); a register is named
  with its block, so X3 and Z3 are two registers;
* it holds an undefined or reserved encoding, a misaligned register group, or
  an FP instruction in a build without FP;
* an immediate extension is not followed, in the same line, by an instruction
  with an immediate field;
* it breaks a rule of the pair prefix (:doc:`isa`, Pair prefix).

The limit of four instructions counts a pair prefix, which takes no unit.

At most two memory accesses fit a line, one through J (port 0) and one through
K (port 1).

Result delays
-------------

The delays below count lines from a producer to the earliest line that can
use its result without waiting. The pipeline enforces them by interlock, so
they change timing only. Software can use them to schedule code.

.. list-table::
   :header-rows: 1

   * - Producer
     - Delay
   * - J and K arithmetic, post-modified pointers, call link
     - 1
   * - ALU and shifter results, ALU compare flags, register transfers into a
       compute block
     - 2
   * - Loads from data memory, cached loads of external memory
     - 3
   * - MAC, FP, accumulator reads, FP compare flags, uncached external
       loads, system register reads
     - 4

The delays are the same for every block and every flag register, ZF and
WF included, and the same in both builds.

A MAC instruction that accumulates takes its accumulators in the third
execute stage, from the line ahead of it when that line writes them, so
accumulation into the same accumulators runs every line without a wait.

Sequential semantics hold in every other respect: a line reads what the
previous line wrote, whatever the delay.

External memory
---------------

External data below ``DEVICE_BASE`` can be cached once software sets
DCCTL.EN, and device addresses are never cached (:doc:`memory`). The cache
is write-through, so memory always holds what the core has stored, but it
does not see writes by DMA or by other masters of the SoC. Software that
lets another master change cacheable memory writes 1 to DCCTL.INV after the
change is complete and before it reads the new data. A peripheral's
registers belong in the device window, where every access reaches the bus
in program order.

A line may make only one bus access with side effects: a device access or a
store to external memory, or any external access while EN is clear
(:doc:`exceptions`). Cached loads are not limited, so a line can load from
two cacheable addresses while EN is set.

Programs for both builds
------------------------

A program that is legal in both builds, which means that it holds no PAIR,
no MOVP and no load on the quarter route, runs in the four-block build with
the same results, commit records and cycle counts as in the two-block build.
Only a read of CORE_ID tells the builds apart. The new encodings fault in
the two-block build and not in the four-block build, so a test that expects
one of them to fault runs on the two-block build only.

Booting
-------

The core has no boot ROM. The SoC loads it through its ports while the
debug port holds it at its first line:

#. With ``rst_ni`` held low, release ``dbg_rst_ni`` and write DCTRL with
   HALT_ON_RESET set. This write does not need the core, so it is accepted
   during the core reset.
#. Release ``rst_ni``. The core halts before its first line, with DSTATUS
   showing halted and reason 6 (reset) and DPC equal to ``boot_addr_i``.
#. Write the program into the program TCM and the data into the data memory
   through the AXI slave. Full 32-byte beats avoid the read-modify-write of
   partial beats. Wait for every write response before the next step, because
   fetch sees only what the TCM holds.
#. Write DPC if the program starts elsewhere than ``boot_addr_i``, and clear
   HALT_ON_RESET so that a later core reset does not halt again.
#. Write DCTRL with RESUME set.

A program shows its end through memory, because no port signals it. The
convention of the project's programs is a completion word stored to a fixed
data-memory address (0x0000_0000), which the SoC polls with DMA reads, followed
by a line that jumps to itself. The SoC then writes DCTRL.HALT and waits for
DSTATUS.halted before it reads the results. While the core is halted the store
queue drains, so DMA reads of the data memory return every committed store,
and registers can be read through REGSEL and REGDATA and external memory
through MEMADDR and MEMDATA (:doc:`debug`). A breakpoint on the last line
(BPADDR) halts the core there instead, and ``halted_o`` shows it.

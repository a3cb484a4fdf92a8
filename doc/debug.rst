Debug and counters
==================

The debug unit is reached through the APB port and sits on its own reset,
``dbg_rst_ni``, so a debugger keeps control across a core reset. Debug
entry is separate from the interrupt levels and cannot be masked. It saves
the PC at which the core will resume and the interrupt level in registers of
its own, and leaves the interrupt return registers untouched.

Halting and stepping
--------------------

The core halts at a line boundary. Every line older than the boundary has
committed and no younger line has changed any state. DPC then holds the PC
of the next line to execute, and DLEVEL the value of STATUS.ACT.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Boundary
   * - halt request (DCTRL.HALT)
     - after the line that commits next, or at once when no line is between
       issue and commit (as right after a resume); the core halts within a
       bounded time
       even if it is frozen waiting for an external access, once that access
       completes
   * - breakpoint
     - before the line whose PC equals an enabled BPADDR; the first line
       after a resume or step is not checked, so resuming from a breakpoint
       executes it
   * - step (DCTRL.STEP while halted)
     - after exactly one line has committed, or after the handler entry that
       replaced it (an interrupt entry or exception entry counts as the step)
   * - watchpoint in halt mode
     - after the line whose access matched commits
   * - double fault
     - before the faulting line (see :doc:`exceptions`)
   * - reset with DCTRL.HALT_ON_RESET set
     - before the first line after ``rst_ni`` is released

A breakpoint or watchpoint setting written while the core runs applies to
every line fetched after the APB transfer that writes it has completed. A
line fetched before that may be checked against the old or the new setting.
At most 30 lines are in flight at once: 16 in the alignment buffer, 8 in
the fetch stages and 6 from DE to E4.

While halted the core takes no interrupt and makes no fetch request (a
refill already under way completes), counters stop, the store queue drains,
and DMA continues. DCTRL.RESUME continues at DPC, which the debugger
may write while the core is halted.

Register map
------------

APB addresses are byte offsets, and every access is a 32-bit word. Any access
to an offset not listed, a write to a read-only register, a register or
memory access while the core is not halted, and any access that needs the
core while ``rst_ni`` is asserted ends with PSLVERR and changes nothing.
The accesses that need the core are those of DPC, DLEVEL, REGDATA, MEMDATA
and PERF, and a DCTRL write with HALT, RESUME or STEP set. DPC, DLEVEL and
PERF can be read while the core runs; DPC and DLEVEL then hold their values
from the last halt. The debug port
sees the core's reset two clock edges after ``rst_ni`` falls and its end two
edges after it rises.

The debug unit decodes a transfer at the second clock edge after its setup
phase, and applies the rules above there. PREADY comes after these wait
states:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Transfer
     - Wait states
   * - REGDATA, unless refused at its decode
     - 4
   * - MEMDATA, unless refused at its decode
     - 3 or more, as the data memory, the program TCM or the bus answers
   * - every other transfer
     - 2

REGSEL holds and reads back any file number written. A REGDATA access while
REGSEL selects file 12 to 15, or file 8 to 11 (blocks Z and W and their
accumulators) in the two-block build, ends with PSLVERR and changes
nothing.

HALT written while halted is ignored, and so are RESUME and STEP written while
running. RESUME and STEP written together step. MEMADDR bits 1:0 read as 0.
The DSTATUS reason reads 0 while the core runs.

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 66

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - DCTRL
     - RW
     - bit 0 HALT (write 1 requests a halt, reads 0), bit 1 RESUME (write 1,
       reads 0), bit 2 STEP (write 1, reads 0), bit 3 HALT_ON_RESET
   * - 0x004
     - DSTATUS
     - RO
     - bit 0 halted, bits 3:1 reason (1 request, 2 step, 3 breakpoint,
       4 watchpoint, 5 double fault, 6 reset), bit 8 core in reset, bit 9
       idle
   * - 0x008
     - DPC
     - RW
     - resume PC (write only while halted)
   * - 0x00C
     - DLEVEL
     - RO
     - STATUS.ACT at the halt, bits 7:0
   * - 0x010-0x01C
     - BPADDR0-3
     - RW
     - breakpoint line PCs
   * - 0x020
     - BPCTRL
     - RW
     - bits 3:0 breakpoint enables
   * - 0x030, 0x034
     - WP0LO, WP0HI
     - RW
     - watchpoint 0 byte range, inclusive; an access matches when any of its
       bytes lies in the range
   * - 0x038, 0x03C
     - WP1LO, WP1HI
     - RW
     - watchpoint 1 range
   * - 0x040
     - WPCTRL
     - RW
     - per watchpoint w, bits 4w + 3 .. 4w: enable, on loads, on stores,
       action (0 fault, 1 halt)
   * - 0x050
     - REGSEL
     - RW
     - bits 3:0 file (0 X, 1 Y, 2 J, 3 K, 4 base and length registers with
       index 0-7 JB, 8-15 JL, 16-23 KB and 24-31 KL, 5 XA, 6 YA, 7 system
       register, 8 Z, 9 W, 10 ZA, 11 WA), bits 15:8 index; for accumulators
       index 0-7 reads bits 31:0 and 8-15 bits 39:32; an index beyond the
       file reads as 0 and ignores writes
   * - 0x054
     - REGDATA
     - RW
     - read or write the selected register (halted only)
   * - 0x060
     - MEMADDR
     - RW
     - byte address of the word of a debug memory access
   * - 0x064
     - MEMDATA
     - RW
     - read or write the word at MEMADDR (halted only); data memory and
       external memory through core port 0, the program TCM through its
       arbiter; a faulting access ends with PSLVERR
   * - 0x080-0x0AC
     - PERF
     - RO
     - the counters CYCLE_LO, CYCLE_HI, LINES, INSTRS, STALL_IL, STALL_WAIT,
       STALL_FRZ, BANK_DMA, MISPRED, FMA_OPS, MAC_OPS, HFMA_OPS in that order

Resets
------

``rst_ni`` alone resets the core and both AXI interfaces. A core that halts on
reset has DPC equal to the boot address and DLEVEL 0. The debug
registers keep their values, and APB accesses that need the core end with
PSLVERR while it is asserted. DPC and DLEVEL are core state: they are reset
by ``rst_ni`` and kept across ``dbg_rst_ni``.

``dbg_rst_ni`` alone clears the debug controls (halt request, step,
breakpoint and watchpoint settings, HALT_ON_RESET) and ends a halt: a core
that debug had halted resumes at DPC with its level unchanged. A step or
halt request that the core has already taken is cancelled as well, and so
is every watchpoint match of a line that has not committed by the second
clock edge after ``dbg_rst_ni`` falls. Such a line neither halts the core
nor takes a WATCH exception. A line that a fault-mode match had stopped
before its accesses is fetched and run again. The core runs on undisturbed
otherwise.

The assertion of either reset may come at any time relative to the clock.
Each reset is taken through one synchronizer to ``clk_i``, which gives
both its assertion and its release on clock edges. The debug unit's
registers behind its APB port are cleared by the synchronized debug reset at
the second clock edge after ``dbg_rst_ni`` falls, and the signals that it
sends to the core leave registers that it clears, so they take their idle
values at that edge and none of them changes between clock edges. The core
is told of the reset by a signal of its own from the debug unit, high from
that edge to the second edge after ``dbg_rst_ni`` rises.

The core's registers are cleared in the same way, by the synchronized core
reset at the second clock edge after ``rst_ni`` falls, and leave reset at
the second edge after it rises, the edges at which the debug port sees the
reset begin and end. An assertion or release that falls within the
synchronizer's sampling window is seen one edge later, and every edge count
after it moves by one. The core runs on up to that edge, so a DMA write
that has left the slave's port registers can still be written.

The port registers of the two AXI interfaces and of the APB port
(:doc:`interface`) are those that take an input of the port or drive an AXI
handshake, PREADY, PRDATA or PSLVERR. Those of the AXI interfaces are
cleared by a port reset at the assertion of ``rst_ni``, and those of the APB
port by a port reset at the assertion of ``dbg_rst_ni``, before the next
clock edge. Each port reset rises one edge after the synchronized reset of
its domain, so the APB port takes a transfer from the fourth clock edge
after ``dbg_rst_ni`` rises. The peers are reset by the same ARESETn or
PRESETn and can change their signals between clock edges at the assertion,
so no register that runs on takes an input of a port, and the ports refuse
transfers from the assertion because their handshake outputs come from port
registers. An APB write whose setup phase ended before the assertion may
still take effect although it is refused, and one whose setup phase the
assertion cuts never takes effect. Each raw reset feeds only its
synchronizer and a flop that it clears at once. That flop clears the port
reset, and the synchronizer samples it together with the raw reset, so the
synchronizer has seen an assertion before any port register changes.

A register that takes an output of a port register, a core register at the
AXI ports and a debug register at the APB port, can capture a changing value
at the first edge after the assertion. The synchronizer saw the assertion
first, so its reset clears such a register at the next edge at the latest,
and a second register of the same reset behind it never holds the value
past the edge at which it is cleared itself. The data memory, the program
TCM and the debug unit therefore take values from the AXI ports only
through at least two core registers, and the core takes values from the APB
port only through at least two debug registers: the command registers that
take each request from the port registers, and the transfer registers,
settings and requests behind them. The AXI master's outputs come from one
core register behind its port registers and reach those units only through
registers of the load-store unit and the caches. The DMA slave's requests
come from two, because the program TCM takes them without a register of its
own. The instruction and data cache RAMs take the master's outputs directly,
which is allowed because a core reset leaves every cache line invalid. This
holds while the delay from each such flop through its port reset to the
output of a port register is longer than the sampling window of a flip-flop
and shorter than a clock period, as it is for any reset tree of the layout.

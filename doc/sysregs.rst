System registers
================

System registers are 32 bits wide and are reached by MTS and MFS with an
8-bit index. Reserved bits read as 0 and ignore writes. An index not listed
reads as 0 and ignores writes. An MTS to an index that is not listed or is read only changes nothing and
appears in no commit record. Registers marked *volatile* change without an
instruction (counters, pending interrupts); a lockstep reference model takes
their read values from the commit record.

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 66

   * - Index
     - Name
     - Reset
     - Contents
   * - 0x00
     - STATUS
     - 0
     - bit 0 IE (interrupts enabled), bit 1 EXC (in the exception handler),
       bits 15:8 ACT (active interrupt levels, bit p for level p)
   * - 0x01
     - FPCR
     - 0
     - bits 2:0 RM (0 nearest even, 1 toward zero, 2 down, 3 up, 4 nearest
       away; 5 to 7 act as 0), bits 7:3 EN (trap enables NX, UF, OF, DZ, NV
       in bits 3 to 7)
   * - 0x02
     - FPSR
     - 0
     - bits 4:0 sticky flags NX, UF, OF, DZ, NV; each committed line ORs in
       the flags of its FP lanes and half lanes, after the value of an MTS
       to FPSR in the same line
   * - 0x03
     - EPC
     - 0
     - PC of the line that faulted
   * - 0x04
     - ECAUSE
     - 0
     - bits 3:0 cause, bits 15:8 detail (trap code, or the FP flags that
       trapped, or the port of a data fault)
   * - 0x05
     - EADDR
     - 0
     - fault address: data address for watchpoint, misalignment, access,
       AXI and MEMERR faults; line PC for fetch faults; 0 otherwise
   * - 0x06
     - EVEC
     - 0x0008_0040
     - exception vector (bits 1:0 read as 0)
   * - 0x07
     - IVBASE
     - 0x0008_0100
     - interrupt vector base; source s enters at IVBASE + 16 s (bits 3:0
       read as 0)
   * - 0x08-0x0F
     - RETI0-RETI7
     - 0
     - return PC of interrupt level 0 to 7
   * - 0x10, 0x11
     - LC0, LC1
     - 0
     - loop counters (committed copy)
   * - 0x12, 0x13
     - LS0, LS1
     - 0
     - loop start addresses
   * - 0x14, 0x15
     - LE0, LE1
     - 0
     - loop end addresses (address of the last instruction of the body)
   * - 0x16
     - FLAGS
     - 0
     - XF in bits 3:0, YF in 7:4, JF in 11:8, KF in 15:12, ZF in 19:16, WF
       in 23:20, each as EQ, LT, LE, UN from bit 0 up; ZF and WF read as 0
       in the two-block build (read only)
   * - 0x20, 0x21
     - IEN0, IEN1
     - 0
     - interrupt enable of sources 0-31 and 32-63
   * - 0x22, 0x23
     - IMODE0, IMODE1
     - 0
     - 1 = edge mode, 0 = level mode, per source
   * - 0x24, 0x25
     - IPEND0, IPEND1
     - 0
     - pending sources (volatile); writing 1 clears an edge-mode pending bit
   * - 0x28-0x2F
     - IPRIO0-IPRIO7
     - 0
     - priority of 8 sources each: source s in register s / 8, bits
       4(s mod 8) + 2 .. 4(s mod 8)
   * - 0x30
     - ICCTL
     - 0
     - bit 0 INV: writing 1 invalidates every line of the instruction cache
       (reads as 0), ordered as :doc:`memory` states; without the cache the
       register reads as 0 and ignores writes
   * - 0x31
     - ECCCTL
     - 0x0000_0800
     - bit 0 EN (check and correct data-memory reads), bit 1 SCRUB (patrol
       on), bit 2 INIT (writing 1 starts the sweep, reads as 0), bits 12:8
       ILOG (patrol INTERVAL = 2^ILOG cycles)
   * - 0x32
     - ECCSTAT
     - 0
     - bit 0 INIT_BUSY (read only), bit 1 CE and bit 2 UE (sticky flags,
       writing 1 clears), bits 15:8 UECNT and bits 31:16 CECNT (read only,
       saturating) (volatile)
   * - 0x33
     - ECCADDR
     - 0
     - bits 17:2 word of the logged error, bits 24:18 its syndrome, bit 31
       set for a UE (read only, volatile)
   * - 0x34
     - DCCTL
     - 0
     - bit 0 EN (cacheable external accesses use the data cache), bit 1
       INV (writing 1 invalidates every line of the data cache, reads as
       0); without the cache the register reads as 0 and ignores writes
   * - 0x40, 0x41
     - CYCLE_LO, CYCLE_HI
     - 0
     - cycle counter (volatile)
   * - 0x42
     - LINES
     - 0
     - committed lines (volatile)
   * - 0x43
     - INSTRS
     - 0
     - committed instructions, IMMX included (volatile)
   * - 0x44
     - STALL_IL
     - 0
     - cycles with an interlock in IS (volatile)
   * - 0x45
     - STALL_WAIT
     - 0
     - cycles with a line waiting in E2 (volatile)
   * - 0x46
     - STALL_FRZ
     - 0
     - cycles frozen by E4 (volatile)
   * - 0x47
     - BANK_DMA
     - 0
     - core half-bank requests lost to DMA (volatile)
   * - 0x48
     - MISPRED
     - 0
     - redirects from E1 (branch, target or loop-exit mispredicts)
       (volatile)
   * - 0x49
     - FMA_OPS
     - 0
     - committed lanes of FP multiplies and multiply-adds (FMUL, FMA, FMS,
       FNMA, FNMS and their B forms), with one per word of the widening FMAW
       and FMSW, over every block (volatile)
   * - 0x4A
     - MAC_OPS
     - 0
     - committed 16-bit MAC lane operations, complex counted as four, over
       every block (volatile)
   * - 0x4B
     - HFMA_OPS
     - 0
     - committed half lanes of packed FP16 and BF16 multiplies and
       multiply-adds (FMUL, FMA, FMS, FNMA, FNMS and their B forms), two per
       word, over every block (volatile)
   * - 0x4C
     - DC_REFILL
     - 0
     - refill reads of the data cache made on the bus, whatever their
       response (not volatile)
   * - 0x7F
     - CORE_ID
     - build
     - bit 0 FPU present (binary32 and the half-precision class HFP), bit 1
       instruction cache present, bit 2 four compute blocks
       (``BLOCKS = 4``), bit 3 data cache present

Counters count while the core is not halted and wrap at 2^32 (the cycle
counter at 2^64). In one cycle FMA_OPS can rise by at most 8, MAC_OPS by 16
and HFMA_OPS by 16 in the two-block build, and by 16, 32 and 32 in the
four-block build. Writing a counter sets it, and the event of that cycle is not counted. A
write to CYCLE_HI is held and becomes the high half at the next carry out of
CYCLE_LO. A carry out of CYCLE_LO in the cycle of a write still reaches
CYCLE_HI.

Error correction
----------------

ECCCTL controls the code of the data memory, whose rules are given in
:doc:`memory`. A write of ILOG below 4 stores 4 and one above 16 stores 16,
so INTERVAL runs from 16 to 65,536 cycles. Like every MTS, an MTS to ECCCTL
commits and then refetches every younger line, so every later line sees the
new setting. DMA beats granted around it may see either setting. The sweep
that INIT starts is described in :doc:`memory`. The commit record lists an
MTS of ECCCTL with the value stored, INIT as 0 and ILOG after clamping.

ECCSTAT and ECCADDR are written by the errors that reads find. An error
event sets the CE or UE flag of its class and adds to the count of that
class, which stays at 0xFF (UECNT) or 0xFFFF (CECNT) once it gets there.
Writing 1 to CE clears CE and CECNT, and writing 1 to UE clears UE and
UECNT. An event of a class reported in the cycle of such a write wins: the
flag reads as set and the count restarts from the events of that cycle. Writes to
INIT_BUSY and to the counts are ignored. INIT_BUSY reads 1 while a sweep is
pending or running.

ECCADDR holds the first error logged since CE and UE were last both clear.
Bits 17:2 are address bits 17:2 of the word, so bits 17:0 read as the byte
offset of the word in the data memory, bits 1:0 and 30:25 read as 0, and
bit 31 is clear for a CE. The choice of the logged word is given in
:doc:`memory`.

The core outputs ``ecc_ce_o`` and ``ecc_ue_o`` are high while CE and UE are
set, from the cycle after the report of the event that sets them
(:doc:`memory`). ``rst_ni`` returns the three registers to their reset values, and
``dbg_rst_ni`` leaves them as they are. The debugger reads and writes them
as system registers.

Data cache
----------

DCCTL controls the data cache, whose rules are given in :doc:`memory`. EN
applies to the lines after the MTS that writes it, because that MTS
refetches them, and a line takes EN as it was when the line was in E1. A
write of 1 to INV, or a write that sets EN while it is clear, clears every
valid bit of the cache in the cycle after the MTS commits. A write that
leaves EN set, or clears it, with INV clear, invalidates nothing. A
debugger write of DCCTL while the core is halted has the same effects. The
commit record lists an MTS of DCCTL with the value stored, INV as 0, and
does not list it in a build without the cache.

DC_REFILL counts the refill reads of the data cache, one for each AR, so a
beat that serves both ports of a line counts once and a refill answered
with an error counts as well. A refill is counted once its beat has been
taken and before its line commits, so an MFS of DC_REFILL sees the refills
of every older line and of its own line. The count is not volatile, so
the reference model predicts it and checks every read. Like the other counters
it counts only while the core is not halted, wraps at 2^32, and is set by a
write. A refill is made only by the line in E4 and ends before that line
commits, so no refill is counted in the cycle of a write, and an MTS of
DC_REFILL in a line that refills leaves the value written. Cycles in which
the pipeline is frozen on a refill count in STALL_FRZ. ``rst_ni`` clears
DCCTL and DC_REFILL, and ``dbg_rst_ni`` leaves them as they are. In a build
without the cache DC_REFILL stays at 0 unless it is written.

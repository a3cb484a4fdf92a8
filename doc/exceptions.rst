Exceptions and interrupts
=========================

Exceptions
----------

A fault found in any stage travels with its line. When the line reaches the
end of the pipeline it either commits whole or, if it carries a fault,
commits nothing: no register, accumulator, flag, loop counter, system
register or store of the line takes effect. The core then discards every
younger line and enters the exception handler.

.. list-table:: Causes, highest priority first
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - Name
     - Raised by
   * - 1
     - FETCH
     - an instruction of the line came from a refill that answered with an
       error, or from outside the program TCM in a build without the
       instruction cache
   * - 2
     - ILLEGAL
     - a line breaking a slot rule or holding an illegal encoding
       (:doc:`programming_model`), or RTI with no active level, or RTE
       outside the exception handler
   * - 3
     - WATCH
     - a data watchpoint in fault mode matched an access of the line
   * - 4
     - MISALIGN
     - a data access not word aligned, or a DAB load not halfword aligned
   * - 5
     - ACCESS
     - a data access not entirely inside the data memory and not entirely
       external, one touching the program TCM, an external access crossing a
       32-byte boundary, or a line with two accesses with side effects
   * - 6
     - FP
     - an FP lane or half lane of the line raised a flag whose FPCR.EN bit
       is set
   * - 7
     - TRAP
     - TRAP
   * - 8
     - AXI
     - an external data access, or a refill of the data cache, answered
       with an error
   * - 9
     - MEMERR
     - with ECCCTL.EN set, a data-memory load of the line found an
       uncorrectable error (UE) in a word it uses, read from the RAM or
       from a DAB (:doc:`memory`)

When a line has several faults, the highest in the table is taken, and for
data faults of equal rank port 0 before port 1. Fetch from the
data-memory range raises FETCH. The fault address of a watchpoint, access,
misalignment or AXI fault is the first byte of the access. An AXI fault can
only arise on a line with no other fault, because external accesses and
refills are made only then.

A line may make at most one bus access with side effects. Such an access
is a device access, a store to an external address whether cached or not,
or, with DCCTL.EN clear or in a build without the data cache, any external
access. Cached loads do not count, whether they hit or refill. A line with
two accesses with side effects reports ACCESS for port 1 with port 1's
address, found before E4, so neither access is made and no refill of the
line is made either.

A line's bus accesses are made from E4 in the order that :doc:`memory`
gives: its refills, port 0 first, then its access with side effects. The
first error response ends the line with AXI for the port of that access,
and later accesses of the line are not made. When both ports are served by
one refill that fails, the fault is reported for port 0. A refill that
fails writes nothing into the cache, but a refill of the same line that
completed before it stays there, and a store answered with an error
invalidates its cache line if it is present (:doc:`memory`).

MEMERR ranks below every other cause, AXI included. Its fault address is
the byte address of the lowest-addressed UE word of the faulting port's
access, which is word aligned and can lie below the first byte of a DAB
load. Like any faulting line, a line with MEMERR commits nothing, its stores
included, and it makes no external access or refill, because a UE is
known before either would be made. A load with a MISALIGN or ACCESS fault
reads nothing and so cannot raise MEMERR. A load with a watchpoint fault
does read its rows, but its words are not classified: the line reports
WATCH, and the load neither counts nor queues an error.

On entry the core sets EPC to the line's PC, ECAUSE to the cause and detail
(the trap code for TRAP, for FP the flags that were both raised and
enabled, the port for data faults), EADDR to the fault address, and STATUS.EXC to 1, and continues at
EVEC. RTE returns to EPC and clears STATUS.EXC. A fault in a line that
commits while STATUS.EXC is 1 does not enter the handler again: the core
halts for debug with reason double fault, and EPC, ECAUSE and EADDR keep the
first fault. The commit record then shows the EXCEPTION event with
``next_pc`` equal to the line's PC, followed by a HALT event.

Interrupts
----------

The interrupt controller has 64 sources, each with an enable bit, a mode
(level or edge) and a priority from 0 to 7. Each input passes a two-flop
synchronizer. In level mode a source is pending while its input is high. In
edge mode a rising edge sets its pending bit, which is cleared when the
interrupt is taken or when software writes 1 to it in IPEND. An edge that
arrives in the cycle of such a clear is kept, and a source leaving edge mode
drops its pending bit. A level source that falls can still be taken for
about three cycles, the time its input takes through the synchronizer.

The current level is the highest set bit of STATUS.ACT, or none when ACT is
0. An interrupt is taken when STATUS.IE is 1, STATUS.EXC is 0, the core is
not halted, and an enabled pending source has a priority above the current
level (any priority when no level is active). Among those, the highest
priority wins, and among equal priorities the lowest source number.

The interrupt is placed in front of the oldest line that has neither reached
the third execute stage nor been granted its memory access. That line and all
younger ones are discarded, and the older lines commit normally. If one of
them faults, the exception is taken and the interrupt stays pending. When
the older lines have committed, the controller checks again that the
interrupt still qualifies under the committed state (enable, priority,
current level, STATUS.IE and STATUS.EXC). If it does, the core sets
RETI[p] to the PC of the first discarded line, sets ACT bit p, clears the
edge-mode pending bit, and the handler's first line at IVBASE + 16 s
issues. If it no longer qualifies, the entry is cancelled and fetch
resumes at the saved PC, with nothing of the interrupt written.

The loop counters are restored from the committed copy at that point, so a
loop interrupted at any iteration resumes with the passes it had committed.

RTI returns from the highest active level p: the next line is RETI[p] and
ACT bit p is cleared. Each level has its own return register, so nested
interrupts need no software save of the return PC. A handler that uses
zero-overhead loops or the accumulators saves and restores them itself.

An IDLE line commits and the core then issues nothing until an interrupt is
taken or the debugger halts it. The interrupt's return PC is the line after
the IDLE line. A halt ends the wait too, also one that lands as the IDLE
line commits, and DPC is then the line after the IDLE line.

With an idle bus, the first line of a handler issues at most 20 cycles after
the source input changes (Requirements, Targets). A refill of the data
cache that is in progress when the interrupt arrives completes first, as an
uncached access does, and its time adds to that figure.

Reset
-----

``rst_ni`` resets the core, the AXI master and the DMA slave, which is the
ARESETn of both AXI interfaces. The first line fetched after reset is at the
boot address input. ``dbg_rst_ni`` resets only the debug unit, which is the
PRESETn of the APB port. The rules for each reset alone are in
:doc:`debug` and :doc:`interface`.

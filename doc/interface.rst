Interface
=========

``smg_core`` is the top level. It runs on one clock, ``clk_i``, and every
port is synchronous to its rising edge except the two reset inputs and the
interrupt inputs.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Parameter
     - Default
     - Meaning
   * - FPU_EN
     - 1
     - 0 removes the FP datapath; FP opcodes are then illegal
   * - ICACHE_EN
     - 1
     - 0 removes the instruction cache; fetch outside the program TCM then
       faults
   * - BLOCKS
     - 2
     - compute blocks: 2 (X and Y) or 4 (X, Y, Z and W, reached through the
       pair prefix of :doc:`isa`); any other value stops elaboration.
       Independent of FPU_EN and ICACHE_EN. The state of the four-block
       build's tests is given in :doc:`known_issues`
   * - DMEM_BASE
     - 0x0000_0000
     - data memory base (256 KB, aligned to its size)
   * - PTCM_BASE
     - 0x0008_0000
     - program TCM base (64 KB, aligned to its size)
   * - DCACHE_EN
     - 1
     - 0 removes the data cache; every external data access is then
       uncached, DCCTL reads as 0 and CORE_ID bit 3 as 0
   * - DCACHE_SETS
     - 256
     - sets of the data cache (:doc:`memory`, Memory depths)
   * - DEVICE_BASE
     - 0x8000_0000
     - lowest device address; external data addresses below it are
       cacheable. A multiple of 32

Builds
------

The file lists in ``rtl/`` name the builds that lint, elab and test run.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Build
     - Parameters
     - Run by
   * - full
     - defaults: FP, both caches, two blocks
     - lint, elab, test, synthesis, layout
   * - nofpu
     - ``FPU_EN = 0``
     - lint, elab, test
   * - noicache
     - ``ICACHE_EN = 0``
     - lint, elab, test
   * - min
     - ``FPU_EN = 0``, ``ICACHE_EN = 0``, ``DCACHE_EN = 0``
     - lint, elab, test
   * - b4
     - ``BLOCKS = 4``, with the data cache
     - lint, elab, test, synthesis, layout
   * - nodcache
     - ``DCACHE_EN = 0``
     - lint, elab

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 8 22 50

   * - Port
     - Dir
     - Type
     - Function
   * - clk_i
     - in
     - logic
     - core clock, 360 MHz
   * - rst_ni
     - in
     - logic
     - core reset, active low, asserted asynchronously and held low over
       at least three rising edges of clk_i; ARESETn of both AXI interfaces
   * - dbg_rst_ni
     - in
     - logic
     - debug reset, active low, asserted asynchronously and held low over
       at least two rising edges of clk_i; PRESETn of the APB port
   * - boot_addr_i
     - in
     - logic [31:0]
     - PC of the first line after reset; must be held from while rst_ni is
       low until the third clock edge after rst_ni rises, where it is
       sampled
   * - irq_i
     - in
     - logic [63:0]
     - interrupt sources, asynchronous, active high; an edge-mode source
       must stay high, and low between pulses, for at least two clk_i
       cycles
   * - axi_m_req_o
     - out
     - axi_req_t
     - AXI4 master, 256-bit data: instruction refill (ID 0) and external
       data (ID 1)
   * - axi_m_rsp_i
     - in
     - axi_rsp_t
     - AXI4 master responses
   * - axi_s_req_i
     - in
     - axi_req_t
     - AXI4 slave, 256-bit data, for DMA into data memory and the program
       TCM
   * - axi_s_rsp_o
     - out
     - axi_rsp_t
     - AXI4 slave responses
   * - apb_req_i
     - in
     - apb_req_t
     - APB debug port, 12-bit address, 32-bit data
   * - apb_rsp_o
     - out
     - apb_rsp_t
     - APB responses (PREADY, PRDATA, PSLVERR)
   * - halted_o
     - out
     - logic
     - the core is halted for debug
   * - idle_o
     - out
     - logic
     - the core waits in IDLE
   * - ecc_ce_o
     - out
     - logic
     - ECCSTAT.CE is set: a correctable data-memory error has been found
       since software last cleared it; it rises in the cycle after the error
       is reported (:doc:`memory`)
   * - ecc_ue_o
     - out
     - logic
     - ECCSTAT.UE is set: an uncorrectable data-memory error has been found
       since software last cleared it; it rises in the cycle after the error
       is reported (:doc:`memory`)

PREADY, PSLVERR and PRDATA of the APB port are driven straight from its port
registers (:doc:`debug`, Resets).

The AXI and APB signals are carried in the packed structs ``axi_req_t``,
``axi_rsp_t``, ``apb_req_t`` and ``apb_rsp_t`` of ``smg_pkg``, whose fields
carry the protocol names (``aw_valid``, ``aw.addr``, ``w.strb``, ``r.resp``
and so on). Every output is known from the first clock edge after both
resets are released, and the payload of an AXI channel is zero while its
valid is low. The outputs
``halted_o``, ``idle_o``, ``ecc_ce_o`` and ``ecc_ue_o`` come from core
registers, which keep their values in those two cycles and are arbitrary
there at power-up.

AXI master
----------

The master issues wrapping two-beat reads for instruction refill, critical
beat first, with ID 0, and single-beat reads and writes for external data
with ID 1. At most one transaction of each ID is outstanding, so the next
data transfer starts only after the R or B handshake of the one before it.

The master's address and write registers, its record of the IDs outstanding
and its capture of R and B are its port registers (:doc:`debug`, Resets).
ARVALID, AWVALID and WVALID are low from the assertion of ``rst_ni``, and
RREADY and BREADY rise at the fourth clock edge after it rises. A response
reaches the core through one core register, in the second cycle after its R
or B handshake, and the next transfer of the same ID can be granted in that
cycle. A request is granted from the core's second cycle out of
reset, when the port registers have left reset.

.. list-table:: Data transfers (ID 1)
   :header-rows: 1
   :widths: 26 74

   * - Transfer
     - Channels and fields
   * - uncached load, debug read
     - AR with the address of the first byte and, as ARSIZE, the smallest
       aligned block of 4 to 32 bytes that holds the access; ARLEN 0,
       ARBURST INCR
   * - store, cached or not, and debug write
     - AW as for an uncached load, one W beat whose strobes mark the bytes
       written, then B
   * - refill of the data cache
     - AR with the address of the 32-byte cache line (bits 4:0 zero),
       ARSIZE 32 bytes, ARLEN 0, ARBURST INCR; the R beat carries the whole
       cache line

ARPROT and AWPROT are 0 for data and 4 (instruction) for refills of the
instruction cache. A data response other than OKAY faults the line with
cause AXI, and an instruction refill response other than OKAY marks the
refilled blocks. The order of a line's data transfers is given in
:doc:`memory`. A store to a cacheable address is made on the bus in the
same way whether or not EN is set, so the bus shows no difference between
a cached and an uncached store.

AXI slave
---------

The slave accepts INCR and WRAP bursts, narrow or full width, into the data
memory and the program TCM. Reads and writes are answered in the order
accepted within each direction, across IDs. A burst any byte of which falls
outside those two ranges is answered with DECERR for every beat and writes
nothing. A write beat whose strobes cover only part of a 32-bit word in data
memory, or part of a 32-byte row in the program TCM, is written by
read-modify-write.

With ECCCTL.EN set, a read beat that returns a byte of an uncorrectable
word answers SLVERR, with the data as stored, and the other beats of its burst
are unaffected. A write burst in which a partial word met an uncorrectable
word answers SLVERR on B. That word keeps its old contents and every other
word of the burst is written. DECERR ranks above SLVERR. The errors are
described in :doc:`memory`.

Every AW, AR and W input of the slave port enters a two-entry register slice
on its own channel before any other logic, and AWREADY, ARREADY,
WREADY, BVALID, RVALID and the B and R payloads are driven straight from
flip-flops. AWREADY and ARREADY are decided in the cycle before they apply,
from the count of open transactions that cycle will hold, so they never
depend on a valid or any other input of the same cycle.

At most eight transactions, reads and writes together, are accepted and not
yet finished. A transaction counts from its AW or AR handshake, including the
cycles it spends in the slice, until it is finished. A write is finished by
its B handshake and a read by the R handshake of its last beat. The B
response of a write is sent only after the
last beat of its burst has been granted at its half-bank or at the program
TCM arbiter, and no earlier than the write cycle of the last merge of a
partial word in the burst, so a fetch, load or DMA read that starts after
the B handshake sees the written data. While seven are open, only one of
AWREADY and ARREADY is asserted. It goes to the channel whose turn it is,
unless only the other channel has had its address waiting since the cycle
before, and the turn passes to the other channel each time the eighth slot
is taken. An address waits when its VALID is high and its READY low in the
cycle in which the ready is decided. When AW and AR are taken together with
six open, the turn does not pass. While eight are open, both are low. A slot freed by a B or last R
handshake in cycle T can be taken in cycle T+1.

WREADY is high whenever the W slice has a free entry, and it falls only in
the cycle after a W handshake. It does not wait for the burst's AW, so up to
two beats can be taken before their address. A beat leaves the slice when
its burst is the current write burst and the write buffer has room.

The slices place one register between the port and the memory. A read whose
AR is accepted in cycle T requests its first beat at the memory in cycle T+4
at the earliest. A write whose AW and first W beat are accepted in cycle T
requests its first beat in cycle T+5 at the earliest. BVALID and RVALID rise
in the cycle after the response is known, because their output registers
take the arriving response directly when the buffers behind them are empty.

The slices, the counts of open transactions, the B and R buffers and their
output registers are the slave's port registers (:doc:`debug`, Resets). They
are cleared at the assertion of ``rst_ni``, so the port takes no transfer
from then on, and a beat still in a slice is dropped. The bursts, the write
queue and the memory port register behind them are cleared by the core
reset at the second clock edge after ``rst_ni`` falls, so a write beat that
has left the W slice can still be written at the first two edges. Nothing
accepted before a reset is answered after its assertion or written after
its second edge. The readies rise at the fourth clock edge after ``rst_ni``
rises.

One full beat is moved per cycle into a half-bank that the core leaves free,
so a long stream of reads or of writes runs at one beat a cycle while RREADY
and BREADY stay high. The read buffer holds six beats. A read beat keeps
its entry from the cycle after the slave takes it from its burst until the
second cycle after its R handshake: one cycle in the memory port register,
two in the data memory (registered grant, then the SRAM read), one in the
buffer and two to return the entry, the first of them in a port register
that records the handshake. Six entries cover that loop, so no read waits
for room while R is taken every cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Measured
     - Make target
   * - write stream of 16-beat bursts, beats a cycle over 2,000 cycles
     - 1.000
     - tb-case-dma_stream
   * - read stream of 16-beat bursts, beats a cycle over 2,000 cycles
     - 1.000
     - tb-case-dma_stream
   * - transactions accepted with RREADY and BREADY low
     - 8; the ninth and tenth each one cycle after a response is taken
     - tb-case-dma_limit

Commit record
-------------

The commit stage drives a commit record (``commit_rec_t`` of ``smg_pkg``)
on the output ``rec_o`` of ``smg_commit``. The record exists in simulation
only. It and every unit output that only feeds it are compiled when
``SYNTHESIS`` is not defined, so a synthesized core holds none of that
logic. The record is valid for one cycle for each of these events:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - kind
     - Event and fields
   * - COMMIT
     - a line committed. ``pc`` is its PC, ``next_pc`` the PC of the next
       line in program order, ``count`` its instructions. ``wr`` lists its
       register writes, ``acc`` its accumulator writes and ``st`` the stores
       it sent to the store queue or made externally.
   * - EXCEPTION
     - a line faulted and committed nothing. ``pc`` is its PC, ``cause``,
       ``detail`` and ``fault_addr`` the fault, ``next_pc`` the handler
       (EVEC), or the same PC when the fault halted the core.
   * - INTERRUPT
     - an interrupt was entered. ``pc`` is the return PC written to
       RETI[``irq_level``], ``irq_src`` the source, ``next_pc`` the vector.
   * - HALT
     - the core halted for debug. ``pc`` is DPC.

Each entry of ``wr`` writes ``count`` consecutive registers of one file
from ``index``: X and Y (index 0-63), Z and W (RF_Z = 8 and RF_W = 9, index
0-63, four-block build), J and K (0-31), the base and length registers
(RF_JB, RF_JL, index 0-7, ``kbank`` selecting K's), the flag registers
(RF_FLAGS, index 0 XF, 1 YF, 2 JF, 3 KF, 4 ZF, 5 WF, in bits 3:0 of word 0)
and system registers (RF_SYS, index as in :doc:`sysregs`, word 0). The order
of the entries means nothing. ``acc`` holds one entry per block of the
build, in the order X, Y, Z, W, each with the mask of the accumulators
written and their values. A line lists every register it changes,
including FPSR when it holds an FP instruction, the loop registers it sets
or counts, and the link register. Exception and interrupt entries change
only the registers stated in :doc:`exceptions`, which the record does not
list. An MTS is listed with the value the register holds after the write,
reserved bits cleared. An MTS of ICCTL is listed instead with the INV bit as
written, so that every invalidate shows in the record, and is not listed in
a build without the cache. MTS of ECCCTL and of DCCTL are listed as
:doc:`sysregs` gives. MFS reads of volatile registers return their values
in ``wr``.

Error-correction signals between units
--------------------------------------

The error correction of the data memory (:doc:`memory`) adds the ports below
to units of the core. The other ports of these units are unchanged. The
types are those of ``smg_mem_pkg``.

.. list-table:: ``smg_dmem``
   :header-rows: 1
   :widths: 20 8 24 48

   * - Port
     - Dir
     - Type
     - Function
   * - ecc_ctrl_i
     - in
     - ecc_ctrl_t
     - EN, SCRUB and ILOG of ECCCTL
   * - init_start_i
     - in
     - logic
     - one-cycle pulse that starts a sweep
   * - init_busy_o
     - out
     - logic
     - a sweep is pending or running
   * - sweep_pend_o
     - out
     - logic
     - from the cycle after ``init_start_i`` until every half-bank has
       started its sweep
   * - port_rchk_o
     - out
     - row_chk_t [1:0][1:0]
     - check bits of the rows on ``port_rdata_o``, indexed [port][odd], in
       the same cycle
   * - rep_i
     - in
     - ecc_rep_t
     - a row to repair, from a load or a debug read
   * - ecc_evt_o
     - out
     - ecc_evt_t [1:0]
     - events of [0] a DMA read beat or merge and [1] a patrol read,
       registered, each in the cycle in which :doc:`memory` reports it
   * - dma_wr_err_o
     - out
     - logic
     - in the write cycle of a merge, two cycles after its grant: a merged
       word was UE

``smg_dmem`` writes the check bits of ``sq_req_i.check`` and
``dma_req_i.check`` with the words they belong to, sets ``dma_rsp_o.err``
on a read beat with a UE word, and reports the write grants of repairs and
sweep rows on ``hb_write_o`` as well.

.. list-table:: ``smg_lsu``
   :header-rows: 1
   :widths: 20 8 24 48

   * - Port
     - Dir
     - Type
     - Function
   * - ecc_ctrl_i
     - in
     - ecc_ctrl_t
     - ECCCTL; only EN is used
   * - sweep_wait_i
     - in
     - logic
     - ``init_pend_o`` of ``smg_ecc_ctrl`` or ``sweep_pend_o`` of
       ``smg_dmem``; taken a cycle late, it holds every load request and
       empties both DABs
   * - dmem_port_rchk_i
     - in
     - row_chk_t [1:0][1:0]
     - check bits of the rows read, from ``smg_dmem``
   * - e4_exc_i
     - in
     - logic
     - the line in E4 raises an exception (or a double fault) in this
       cycle
   * - ecc_evt_o
     - out
     - ecc_evt_t [2:0]
     - events of [0] a port 0 load, [1] a port 1 load and [2] a debug read,
       registered, each in the cycle in which :doc:`memory` reports it
   * - ecc_rep_o
     - out
     - ecc_rep_t
     - a row to repair
   * - sq_empty_o
     - out
     - logic
     - the store queue is empty; present in every build

MEMERR reaches commit on ``e4_fault_o`` with the other data faults.

.. list-table:: ``smg_ecc_ctrl``, new, in ``smg_core``
   :header-rows: 1
   :widths: 20 8 24 48

   * - Port
     - Dir
     - Type
     - Function
   * - clk_i, rst_ni
     - in
     - logic
     - clock and core reset
   * - wr_i, wr_idx_i, wr_data_i
     - in
     - logic, sysreg_idx_t, word_t
     - system-register write bus of the commit unit
   * - rd_idx_i
     - in
     - sysreg_idx_t
     - index of a system-register read
   * - rd_data_o
     - out
     - word_t
     - the register read for indices 0x31 to 0x33, with the events on
       ``ecc_evt_i`` counted and logged; 0 for any other
   * - ecc_evt_i
     - in
     - ecc_evt_t [ECC_SRCS-1:0]
     - registered events in source order (``ecc_src_e``): port 0, port 1,
       debug, DMA, patrol; counted and logged at the end of the cycle
   * - sq_empty_i
     - in
     - logic
     - the store queue is empty
   * - init_busy_i
     - in
     - logic
     - ``init_busy_o`` of ``smg_dmem``
   * - ecc_ctrl_o
     - out
     - ecc_ctrl_t
     - ECCCTL, to ``smg_dmem`` and ``smg_lsu``
   * - init_start_o
     - out
     - logic
     - pulse once an INIT write is pending and the store queue is empty
   * - init_pend_o
     - out
     - logic
     - an INIT write is pending, from the cycle after it up to and
       including the cycle of ``init_start_o``
   * - ecc_ce_o, ecc_ue_o
     - out
     - logic
     - the stored CE and UE flags, driven to the core ports

.. list-table:: Other units
   :header-rows: 1
   :widths: 20 8 24 48

   * - Port
     - Dir
     - Type
     - Function
   * - ``smg_dma_slave`` dma_wr_err_i
     - in
     - logic
     - ``dma_wr_err_o`` of ``smg_dmem``; the burst of that merge answers
       SLVERR on B
   * - ``smg_commit`` sq_empty_i
     - in
     - logic
     - the store queue is empty, for the MTS that sets INIT
   * - ``smg_commit`` e4_exc_o
     - out
     - logic
     - the line in E4 raises an exception or a double fault in this cycle

The half-bank arbiter ``smg_bank_arb`` grants six requesters, in this order
in its grant vector: PORT0, PORT1, SQ, DMA, SCRUB, SWEEP.

.. list-table:: ``smg_bank_arb``, new ports
   :header-rows: 1
   :widths: 20 8 72

   * - Port
     - Dir
     - Function
   * - scrub_req_i
     - in
     - a patrol read or a repair wants this half-bank
   * - scrub_repair_i
     - in
     - the scrub request is a repair (locked read-modify-write)
   * - scrub_expired_i
     - in
     - the scrub request has expired
   * - sweep_req_i
     - in
     - this half-bank is sweeping and has rows left
   * - repair_write_o
     - out
     - the locked cycle after a repair's grant, as ``rmw_write_o`` is for a
       DMA partial-word write
   * - lock_o
     - out
     - a lock is held in this cycle (``rmw_write_o`` or
       ``repair_write_o``)

The arbiter alone applies the rule that limits a repair by DMA's wait. The
scrub unit requests no repair while a sweep is pending or running.

Every encoder is an ``smg_ecc_enc`` and every decoder an ``smg_ecc_dec``.

.. list-table:: Encoder and decoder
   :header-rows: 1
   :widths: 20 8 12 60

   * - Port
     - Dir
     - Type
     - Function
   * - ``smg_ecc_enc`` data_i
     - in
     - word_t
     - data word
   * - ``smg_ecc_enc`` check_o
     - out
     - ecc_t
     - its 7 check bits
   * - ``smg_ecc_dec`` en_i
     - in
     - logic
     - ECCCTL.EN; when low, data and check bits pass as stored and
       ``ce_o`` and ``ue_o`` stay low
   * - ``smg_ecc_dec`` data_i, check_i
     - in
     - word_t, ecc_t
     - the stored word
   * - ``smg_ecc_dec`` data_o, check_o
     - out
     - word_t, ecc_t
     - the word corrected
   * - ``smg_ecc_dec`` syn_o
     - out
     - ecc_t
     - the syndrome
   * - ``smg_ecc_dec`` ce_o, ue_o
     - out
     - logic
     - the word is CE or UE

.. list-table:: Struct types and fields
   :header-rows: 1
   :widths: 24 76

   * - Type or field
     - Contents
   * - ``ecc_ctrl_t``
     - ``en``, ``scrub`` and ``ilog`` of ECCCTL, ``ilog`` already clamped
       to 4 to 16
   * - ``ecc_evt_t``
     - what one access found: ``ce`` and ``ue``, set when it found a word
       of that class; ``waddr``, address bits 17:2 of the logged word (the
       lowest-addressed UE word, else the lowest-addressed CE word); ``syn``,
       that word's syndrome. An event is present when ``ce`` or ``ue`` is
       set
   * - ``ecc_rep_t``
     - ``valid``, and the half-bank ``hb`` and ``row`` to repair
   * - ``sq_req_t.check``, ``sq_entry_t.check``
     - check bits of the eight row words of a store-queue entry
   * - ``dma_req_t.check``
     - check bits of the words of a write beat whose four strobes are set;
       those of other words are don't-care
   * - ``dma_req_t.strb``
     - on a write the strobes, and now on a read the bytes that the beat
       returns
   * - ``dma_rsp_t.err``
     - the read beat holds a UE word

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - two core ports on one half-bank in one line
     - port 0 first, port 1 one cycle later; the line waits one cycle
   * - core port and DMA on one half-bank
     - the core wins unless the DMA beat has waited three cycles; DMA is
       served at least once in every four cycles. The bound holds for the
       DMA port as a whole: its reads and writes share one path into the
       data memory and take turns, so one beat may wait behind the other
   * - store queue and core ports on one half-bank
     - ports first, unless the queue is urgent (full, its oldest entry
       overlapped by a load or DMA access, or waiting eight cycles)
   * - load and an older store to the same bytes
     - the load waits until the store has reached memory and returns its
       data
   * - DMA access and a queued store to the same bytes
     - the DMA access waits for the store, unless it has waited three
       cycles; the effects are then in grant order
   * - two DMA writes to the same bytes
     - in the order the slave accepted them
   * - DMA write and a DAB that holds or is filling the row
     - the DAB row is cleared or its fill cancelled; later DAB loads read
       the new data
   * - patrol read, repair or INIT sweep and any other access to a row
     - the ranking and the outcome of each pair are given in :doc:`memory`
       (Error correction); a repair never undoes a store, DMA write or
       debug write, and accesses take effect in grant order
   * - fetch, DMA and debug on the program TCM
     - fetch first, then debug, then DMA; DMA that has waited three cycles
       goes first
   * - instruction refill and data on the AXI master
     - separate IDs; their order on the bus is free
   * - data cache refills and other data transfers of one line
     - one at a time on ID 1: the refills, port 0 first, then the access
       with side effects; an error ends the line and no later transfer of
       it is made
   * - cached accesses of the two ports, and older and younger lines, on
       one cache line or one set
     - the outcomes are given in :doc:`memory` (Where cache accesses meet)
   * - data cache invalidate and lookups in flight
     - the lines after the MTS are fetched again, so no lookup made before
       the invalidate is used
   * - cache invalidate and a fetch lookup in the same cycle
     - the lookup sees every line invalid
   * - cache invalidate and a refill in flight
     - the refill completes on the bus; its data answer no fetch and its
       line stays invalid
   * - reset in mid-transfer
     - rst_ni ends every AXI transaction of both interfaces; nothing from
       before it is answered after its assertion, a DMA write beat that has
       left the W slice can still be written up to the second clock edge
       after rst_ni falls, and the peers are reset with the core
   * - reset in mid-refill of the data cache
     - as for any read of the master: ARVALID is low from the assertion,
       RREADY is low until the fourth clock edge after the release, the
       refill writes nothing into the cache, every cache line is invalid
       and DCCTL.EN is clear after the reset, and the next data transfer
       is one that the restarted program makes
   * - debug reset in mid-transfer on the APB port
     - the port refuses the transfer from the assertion; which writes
       still take effect is given in :doc:`debug` (Resets)
   * - debug reset and a step, halt request or watchpoint match that the
       core has already taken
     - each is cancelled, as given in :doc:`debug` (Resets)

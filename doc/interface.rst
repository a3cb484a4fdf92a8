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
   * - DMEM_BASE
     - 0x0000_0000
     - data memory base (256 KB, aligned to its size)
   * - PTCM_BASE
     - 0x0008_0000
     - program TCM base (64 KB, aligned to its size)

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
     - core reset, active low, asserted asynchronously; ARESETn of both AXI
       interfaces
   * - dbg_rst_ni
     - in
     - logic
     - debug reset, active low, asserted asynchronously; PRESETn of the APB
       port
   * - boot_addr_i
     - in
     - logic [31:0]
     - PC of the first line after reset; sampled while rst_ni is low
   * - irq_i
     - in
     - logic [63:0]
     - interrupt sources, asynchronous, active high
   * - axi_m_req_o
     - out
     - axi_req_t
     - AXI4 master, 256-bit data: instruction refill (ID 0) and uncached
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

The AXI and APB signals are carried in the packed structs ``axi_req_t``,
``axi_rsp_t``, ``apb_req_t`` and ``apb_rsp_t`` of ``smg_pkg``, whose fields
carry the protocol names (``aw_valid``, ``aw.addr``, ``w.strb``, ``r.resp``
and so on). Every output is known from the first clock edge after both
resets are released, and the payload of an AXI channel is zero while its
valid is low.

AXI master
----------

The master issues single-beat reads and writes for uncached data (ID 1)
and wrapping two-beat reads for instruction refill, critical beat first
(ID 0). At most one transaction of each ID is outstanding. Data transfers
carry the address of the first byte and, as AxSIZE, the smallest aligned
block of 4 to 32 bytes that holds the access; write strobes mark the bytes
written. A response other than OKAY
faults the line (data) or marks the refilled blocks (fetch).

AXI slave
---------

The slave accepts INCR and WRAP bursts, narrow or full width, into the data
memory and the program TCM. Reads and writes are answered in the order
accepted within each direction, across IDs. A burst any byte of which falls
outside those two ranges is answered with DECERR for every beat and writes
nothing. A write beat whose strobes cover only part of a 32-bit word in data
memory, or part of a 32-byte row in the program TCM, is written by
read-modify-write.

At most eight transactions, reads and writes together, are accepted and not
yet finished. A write is finished by its B handshake and a read by the R
handshake of its last beat. The B response of a write is sent only after the
last beat of its burst has been granted at its half-bank or at the program
TCM arbiter, so a fetch, load or DMA read that starts after the B handshake
sees the written data. While seven are open, only one of AWREADY and
ARREADY is asserted. It goes to the channel whose turn it is, unless only the
other channel has had its address waiting since the cycle before, and the
turn passes to the other channel each time the eighth slot is taken. While
eight are open, both are low.

One full beat is moved per cycle into a half-bank that the core leaves free,
so a long stream of reads or of writes runs at one beat a cycle while RREADY
and BREADY stay high. The read buffer holds five beats. A read beat keeps
its entry from the cycle after the slave takes it from its burst until the
cycle after its R handshake: one cycle in the memory port register, two in
the data memory (registered grant, then the SRAM read), one in the buffer
and one to return the entry. Five entries cover that loop, so no read waits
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
only. It and the unit ports that fill it are left out when ``SYNTHESIS`` is
defined, so the netlist has neither. It is valid for one cycle for each of
these events:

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
from ``index``: X and Y (index 0-63), J and K (0-31), the base and length
registers (RF_JB, RF_JL, index 0-7, ``kbank`` selecting K's), the flag
registers (RF_FLAGS, index 0 XF, 1 YF, 2 JF, 3 KF, in bits 3:0 of word 0)
and system registers (RF_SYS, index as in :doc:`sysregs`, word 0). The order
of the entries means nothing. A line lists every register it changes,
including FPSR when it holds an FP instruction, the loop registers it sets
or counts, and the link register. Exception and interrupt entries change
only the registers stated in :doc:`exceptions`, which the record does not
list. An MTS is listed with the value the register holds after the write,
reserved bits cleared. An MTS of ICCTL is listed instead with the INV bit as
written, so that every invalidate shows in the record, and is not listed in
a build without the cache. MFS reads of volatile registers return their values
in ``wr``.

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
   * - fetch, DMA and debug on the program TCM
     - fetch first, then debug, then DMA; DMA that has waited three cycles
       goes first
   * - refill and uncached data on the AXI master
     - separate IDs; their order on the bus is free
   * - cache invalidate and a fetch lookup in the same cycle
     - the lookup sees every line invalid
   * - cache invalidate and a refill in flight
     - the refill completes on the bus; its data answer no fetch and its
       line stays invalid
   * - reset in mid-transfer
     - rst_ni ends every AXI transaction of both interfaces; after the
       reset nothing from before it is answered or written, and the
       peers are reset with the core

Microarchitecture
=================

The core issues one line per cycle through a nine-stage pipeline on a single
clock. Two compute blocks, X and Y, each hold a register file, an ALU, a
shifter and a MAC/FP unit. Two address units, J and K, form the addresses
of the two memory ports. The whole pipeline stops together: there is no
out-of-order completion, and every architectural write happens at the end of
the last stage.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - F1
     - next fetch address; program TCM, cache and BTB reads start
   * - F2
     - fetch block and BTB entries return; tag compares; a predicted-taken
       hit redirects F1
   * - AL
     - the alignment buffer extracts the next line at any word offset from the
       last-instruction bits
   * - DE
     - decode, slot rules, register addresses
   * - IS
     - scoreboard check, interlock, register read (write-through from the
       committing line), bypass selects and MAC control of the compute
       blocks
   * - E1
     - bypass into operands, branch and loop resolution, address generation
       and post-modify, store-overlap check, half-bank and data cache
       arbitration with the grant registered, ALU and MAC first stage
   * - E2
     - the granted address drives the SRAM and the data cache RAMs, ALU and
       shifter results, MAC second stage, FP add and leading-zero count
   * - E3
     - SRAM data, data cache tag compare and way select, load alignment and
       routing, MAC accumulate, FP normalize and round
   * - E4
     - MAC and FP results from flip-flops, exception resolution, external
       accesses and data cache refills, commit

A result is forwarded from the stage register that holds it to the operand
inputs of E1. ALU and shifter results are forwarded from E3 and E4, load data
from E4, and address-unit results from E2, E3 and E4. MAC and FP results reach
a consumer through the register file, whose read in IS returns a value being
written in the same cycle. The address units forward by matching register
numbers against their own stage registers.

A compute block chooses its bypass sources while the line is still in IS.
The lines in E2 and E3 will be in E3 and E4 when the line enters E1, so their
destination groups give the stage, the unit and the data word of the youngest
producer of every operand word. The choice is made again in every cycle that
the line waits in IS and is registered with the line as a one-hot select,
and it is updated in every cycle in which the line is held in E1, by the
rule given under Stalls.
E1 then holds only an AND-OR mux in front of the ALU, shifter, MAC and FP
lanes, the stores and the operands passed to the other block and the address
units. Operand groups are aligned to their size, so each operand word reads
only the registers and the source words that can hold it. A word beyond the
size of its group therefore holds no defined value, and no unit uses it.

The MAC/FP unit takes its control from IS too. With the rest of the MAC
control, decode gives each 16-bit multiplier a one-hot choice of its operand
halves (its own lane, the low or high half of the first word, or the complex
pair) and the sign extension, so E1 holds only the operand mux and the
multiply. In an FP lane, E2 adds the aligned addend with prefix adders and
counts the leading zeros of each candidate sum in 16-bit blocks. A marker bit
at the position where the exponent would reach 1 stops the count there. E3
combines the block counts into the normalization shift, with no compare
against the exponent, then shifts, rounds and packs. A MAC in E3
takes its accumulator from E4 while E4 holds an operation that writes it. The
select of that forward is a copy of the E4 write mask in a register of its
own, so it does not wait for the E4 valid bit.

Half-precision datapaths
~~~~~~~~~~~~~~~~~~~~~~~~

Each FP lane holds two half-precision datapaths beside its binary32
datapath, half 0 on bits 15:0 of the word and half 1 on bits 31:16. Each
one does FP16 or BF16 as its control selects and keeps the stage split of
the binary32 datapath: multiply and align in E1, add and leading-zero count
in E2, normalize and round in E3. Its exponent path is as wide as the
binary32 one and its alignment difference saturates, because a BF16 product
can lie far outside the BF16 range. The packed operations, FCMP.HF, FCMP.BF,
FCVT.HF.S and FCVT.BF.S load only the half datapaths. Every other FP
operation loads only the binary32 datapath, and the idle datapath keeps its
registers.

The half datapaths take their halves of a and c and the halves of b after
the broadcast select of the unit, which passes b[0] to every lane for a B
form. A packed B form also gives half 1 the low half of b[0]. FCVT.HF.S and
FCVT.BF.S round a[i] in half 0 and b[i] in half 1.

The widening FMAs and the conversions to binary32 run in the binary32
datapath. Decode in IS gives each multiplier operand a one-hot source,
registered into E1 with the rest of the MAC control, so E1 holds only an
AND-OR of the operand bits in front of the multiplier and the exponent
adder. Operand x takes its source from a, and operand y from b.

.. list-table:: Multiplier operand sources
   :header-rows: 1
   :widths: 22 26 52

   * - Source
     - Exponent field
     - Fraction
   * - word
     - bits 30:23
     - bits 22:0
   * - FP16 half 0
     - bits 14:10
     - bits 9:0, then 13 zeros
   * - FP16 half 1
     - bits 30:26
     - bits 25:16, then 13 zeros
   * - BF16 half 0
     - bits 14:7
     - bits 6:0, then 16 zeros
   * - BF16 half 1
     - bits 30:23
     - bits 22:16, then 16 zeros
   * - one (y only)
     - 127
     - zero
   * - none
     - zero
     - zero

The widening forms select the same half of a and b, in one format. The
conversions to binary32 multiply the selected half by one with no addend,
which is exact. FADD and FSUB also take one as y. FTOI, ITOF, FTOQ, QTOF,
FABS and FNEG select no source, so the product is zero.

An FP16 exponent keeps its own bias. The product exponent is the sum of the
two exponents and a constant of -127, plus 112 for each FP16 factor, so no
rebias adder sits in front of the multiplier. An FP16 subnormal enters as an
unnormalized significand with the exponent of the smallest normal (2^-14),
and the leading-zero count and the E3 shift normalize the product as for
binary32 subnormals. A BF16 source needs no rebias.

The lane selects the binary32 or the half results in E3, ahead of the E4
register, so the E4 outputs still come straight from flip-flops. A half
result word holds half 1 over half 0. The FP flags of the two halves are
ORed and then merged over the active words of the line like binary32 flags.
For FCMP.HF and FCMP.BF each word reports EQ and LT when both halves hold
them, LE when each half is less or equal, and UN when either half is
unordered. The words merge as for binary32 FCMP, with EQ, LT and LE when
every word holds them and UN when any word is unordered. Note that LE is
not the OR of the merged EQ and LT, because one half can be equal while the
other is less.

.. list-table:: Operation counts of the MAC/FP unit, valid in E4
   :header-rows: 1
   :widths: 24 76

   * - Output
     - Counts
   * - ``e4_fma_ops_o``
     - words of a binary32 FMUL, FMA, FMS, FNMA, FNMS or their B forms, and
       of FMAW and FMSW in either format
   * - ``e4_hfma_ops_o``
     - half lanes, two per word, of a packed FMUL, FMA, FMS, FNMA, FNMS or
       their B forms in either format
   * - ``e4_mac_ops_o``
     - 16-bit products of the integer and complex MACs

Commit adds these counts into FMA_OPS, HFMA_OPS and MAC_OPS for the lines
that commit. A build without FP (``FPU_EN = 0``) has no FP lanes and no half
datapaths, and decode makes every class HFP operation illegal there.

Scoreboard
----------

For each register of X, Y, J, K, the base and length registers and the four
flag registers, the scoreboard knows the stage of the youngest uncommitted
line that writes it and the class of that write. A line may enter E1 when,
for each register it reads, the youngest writer will hold its value in a
stage register when the line arrives: an address-unit result from E2 on, an
ALU or shifter result from E3 on, a load from E4, and a long result (MAC,
FP, accumulator read, external load, system register read) only after
commit. Because the rule depends only on position, it holds under every
pattern of stalls. A load whose address turns out to be external and not
cached is reclassed as long from E2 on. A cached load keeps the delay of a
data-memory load, hit or miss, because a miss freezes its consumers until
the refilled words reach the bypass.

In the four-block build the scoreboard covers the registers of Z and W and
the flag registers ZF and WF as well, six flag registers in all. ZF and WF
are ready at the delays of XF and YF, so a branch on ZF waits for a compare
on Z exactly as a branch on XF waits for one on X. The accumulators are not
in the scoreboard in either build. A MAC takes them in E3 from E4 or from
the register, as described above, so accumulating MACs run back to back on
every block.

Decode expands the registers that each slot reads into the source mask of
the line without waiting for the slot rules. A faulting line therefore
reaches IS with a mask, which the scoreboard ignores.

Stalls
------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stall
     - Effect
   * - interlock
     - the line waits in IS and a bubble enters E1
   * - wait in E2
     - a memory access that lost arbitration at a half-bank or at the data
       cache, or a load that overlaps an older store, is flagged in a
       register; the line waits in E2 and asks again; E1, IS and the front
       end wait with it and a bubble enters E3, while older lines commit
   * - freeze
     - a line in E4 that cannot commit yet (store queue without room, an
       external access or a data cache refill in progress) stops the whole
       pipeline; a frozen pipeline makes no new half-bank or cache request,
       so the queue drains

A line held in E1, by a freeze or by a wait in E2, takes the actions of E1
(memory requests, branch and loop resolution, the BTB update and
post-modify) only in the cycle in which it leaves E1. It forms each operand again from the bypass in every cycle in which that
operand's producer is still in E2, E3 or E4, the producer's commit cycle
included, and keeps the value once the producer has left. A producer can
change its value while it stays in one stage, as a load frozen in E4 does
when its refilled words arrive, and it can move on while the consumer is
held, as it does under a wait in E2. A consumer held in E1 therefore takes
the refilled words, which reach the bypass in the commit cycle of the
missing line, even when a wait in E2 still holds E1 in that cycle.

Control flow
------------

Branches, jumps and loop tests resolve in E1 from forwarded operands. Each
line carries the PC that the front end predicted to follow it. E1 computes
the true successor, and any difference flushes F1 to IS and restarts fetch.
The correct line then reaches E1 five cycles after it would have, or six
when it straddles two fetch blocks. A BTB hit on a taken branch costs one
fetch cycle, which the alignment buffer hides only when it already holds
enough lines.

The two zero-overhead loops keep three copies of their registers. Fetch
keeps a speculative copy and loops back right after the fetch block that
holds the loop end, with no bubble. An E1 copy advances as each line leaves
E1, and the committed copy advances at commit. A flush from E1 restores the
fetch copy from the E1 copy, and a flush from E4 or an interrupt entry
restores both from the committed copy.

A LOOP instruction sets up fetch's copy as its fetch block leaves F2, so
the block after it is the only one looked up with the old registers. When
the LOOP line ends its block and F1 holds the next block, F1 predicts that
block in the same cycle with the new loop in place of the old one, from
F2's decode of the LOOP (whether the loop ends in that block, and at which
word). Otherwise F2 predicts the block again with the new registers and,
where the two predictions differ, sends F1 to the right block at once. When the LOOP line
ends before its fetch block does, the block is cut behind that line and
fetched again from the next one with the new registers. Loop setup and
every pass of either loop therefore cost no cycle beyond the lines
themselves when each body starts on a 16-byte boundary
(``make tb-case-loop_nest``), also when both loops share one end line.

A LOOP that fetch cannot set up from its block alone (two LOOPs in one
block, a LOOP line that ends in a later block, or a possible prefix in an
earlier block) is set up in the cycle after its line leaves the alignment
buffer. A loop end that fetch has already passed by then is corrected in E1
with the mispredict penalty, on the first pass only. The line of such a
setup is older than every block in F1 and F2. A block waiting in F2 keeps
the prediction that F1 made, also one made with a younger LOOP of the same
loop, and only a block that F2 predicts again takes the new registers. When
the setup reaches fetch in the same cycle as a LOOP from F2, the LOOP from
F2 wins for a loop that both set up, F1 predicts the next block with the old
registers, and F2 predicts it again. A LOOP whose count
comes from a J register is set up with a count that fetch treats as
unbounded, so the exit from its last pass is corrected in E1 with the
mispredict penalty. A LOOP in a line of four words without an end bit,
which is illegal, is set up neither from its block nor from the buffer.

The return stack has the same three copies. Fetch pushes and pops its own
copy on predicted calls and returns, the E1 copy follows the calls and
returns that leave E1, and the committed copy those that commit. A flush
from E1 restores the fetch copy from the E1 copy, and a flush from E4
restores both from the committed copy, so a call or return discarded by an
exception or interrupt leaves no trace (``make tb-case-ras_exception
tb-case-ras_irq``).

Branch target buffer
--------------------

The BTB holds 256 entries in 64 sets of four ways. Address bits 9:4 select
the set and bits 31:10 form the tag. An entry belongs to the last word of a line
that ends in a control transfer and holds the tag, the word offset within
the block, the target, the call and return kinds and a 2-bit counter. Each
way is one 64 x 58 two-port RAM. The valid bits and the round-robin victim
pointer are flip-flops with a reset.

F1 reads the set of the block it fetches, and F2 compares the four ways. A
valid way whose tag matches and whose counter is 2 or 3 predicts the line
ending at its offset as taken, and the first such line in the block wins.
The RAM output lasts one cycle, so while F2 waits for its block the set of
that block is read again in every cycle.

For every word of the block, F2 also records whether a valid way holds that
word, which way, and its counter, or else the lowest free way of the set. A
line takes the record of its last word to E1, where the update is written
without reading the RAM. Every line that leaves E1 without a fault is
written by the table below, so a hit on a line that transfers nothing
(code loaded over a branch, or a TRAP) counts as not taken.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Line in E1
     - Write
   * - hit, not taken
     - counter decremented, through the write mask
   * - hit, taken
     - counter incremented, with the target and kinds
   * - miss, taken, mispredicted
     - whole entry with a counter of 2, into the recorded free way or else
       the victim way, which sets its valid bit and advances the victim
       pointer
   * - any other
     - none

An entry is allocated only by a line that mispredicts, and the write
reaches the RAM on the clock edge of that line's redirect. The redirect
flushes every younger lookup, and the refetch reads the set after the
write. A branch therefore never holds two entries, and the record that a
line carries still describes its set when the line reaches E1. A taken
branch that misses the BTB but is predicted correctly by other means (a
loop end, or a target equal to the next sequential line) is not allocated.
The RTL asserts both the rule and the record.

A counter recorded at lookup can be stale when an older instance of the same
branch updates it in between. That costs at most a prediction, never a
result.

Memory path
-----------

Port 0 carries the access addressed through J and port 1 the one through K.
Each half-bank has an arbiter between the two core ports, the store queue,
DMA, the scrub unit and the INIT sweep, with the ranking that :doc:`memory`
gives. The store queue has four entries, fills at commit and
drains oldest first, one entry per cycle. It is urgent when full, when a load
or DMA access overlaps its oldest entry, or when that entry has waited eight
cycles. Each port has a data alignment buffer that keeps the two rows its
last DAB load read, so a stream of unaligned loads reads only the new row
each time. A write to a row that a buffer holds or is filling clears it.

The DMA slave registers every AW, AR and W input in a two-entry slice
(``smg_skid_buf``) of its channel, so the port's input delay ends at those
registers. A burst's last address and its target range are computed from
the sliced address on its way into the AW or AR queue, and the queue entry
keeps the target. The address slices never fill beyond one entry, because a
slice and the queue behind it hold no more than the eight open
transactions. Their ready flops are loaded from the transaction count, the
waiting addresses and the turn of the cycle that follows, which the logic
works out from this cycle's handshakes and responses. The turn register
itself is updated from the slice outputs a cycle late, so no AW, AR or W
input reaches a flop outside the slices. BREADY and RREADY do reach the B
and R output registers, the buffers behind them and the transaction count.
The W slice holds a beat until its burst is loaded and the write buffer has
room. B and R leave from output registers that take the head of their
buffer, or the arriving response when the buffer is empty, and are cleared
when nothing follows.

The half-bank request of a line in E1 runs from the forward of the pointer
through the address, the port checks and the arbiters, so E1 holds only what
the request needs. Each address unit decides one cycle ahead which result
its source, pointer, modifier, base and length operands will take, from the
register numbers and valid bits that E2, E3 and E4 will hold, and registers
that choice. The load-store unit tells it which loads E4 will hold. The
forward in E1 is then only a data select in front of the adders. Beside the
address it adds the address plus 32, whose bits 17:6 are the row of the even
half, so no increment follows the address add. The circular update forms its
candidates and compares with one carry-save step and one add each. The
load-store unit requests the rows of an access that is valid, a load,
aligned and inside the data memory. The watchpoint compares, the last-byte
add and the fault causes are worked out in E2 from the registered access and
travel to commit with the line. A load that only a watchpoint will fault
therefore still reads its rows and may fill its DAB, which changes no
architectural state. The commit unit marks every line that is in E3 or E4
while the debug unit signals its reset, and a marked line keeps no
watchpoint match. Its halt-mode match is ignored at commit, and a line that
a fault-mode match stopped is flushed and fetched again from its own PC,
as for a breakpoint but without the halt.

Error-correction datapath
-------------------------

The code of the data memory (:doc:`memory`) adds encoders where write data
are registered, decoders where read data are used, a check array beside
every half-bank, a scrub unit and a control unit. Every encoder is an
``smg_ecc_enc`` and every decoder an ``smg_ecc_dec``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Code logic
   * - store queue
     - eight encoders on each of its two enqueue ports, which encode the
       row words of an entry as it is written, at commit or for a debug
       write on port 0; the entry keeps the check bits
   * - DMA slave
     - eight encoders on the W beat as it leaves the W slice for the write
       buffer, one per word, whose result counts only for words with all
       four strobes set
   * - load-store unit
     - per port, a decoder for each word of the two rows, after the word
       by word choice between the DAB and the RAM output and before the
       alignment rotate, so the rotate takes corrected data; the DABs keep
       data and check bits; the debug read's word is decoded here too
   * - data memory
     - per half-bank, the check array ``u_chk`` beside the data RAM
       ``u_ram`` and eight decoders on the RAM output, which serve the one
       DMA read beat, merge, patrol read or repair that reads the half-bank
       in a cycle; encoders in the merge path
   * - scrub unit
     - ``smg_scrub``, one inside ``smg_dmem`` for the eight half-banks:
       the patrol position and slot timer, the expiry, the repair slot, the
       start of a sweep and the sweep's row counters
   * - half-bank arbiter
     - the scrub and sweep requesters, the locks of a repair and of a DMA
       partial-word write, and the rule that limits a repair by DMA's wait
   * - ECC control
     - ``smg_ecc_ctrl`` in ``smg_core``: ECCCTL, ECCSTAT and ECCADDR, the
       collection of the five event sources, the INIT handshake with the
       store queue and the memory, and the outputs ``ecc_ce_o`` and
       ``ecc_ue_o``
   * - commit
     - the wait in E4 of an MTS that sets INIT, MEMERR in the exception
       choice, and ``e4_exc_o``, which tells the load-store unit that the
       line in E4 raises an exception

The load path classifies the words an access uses in E3, apart from the
data path. For each port it forms whether any word is CE or UE and which
word is the lowest-addressed bad one, with its syndrome, and registers this
into E4 beside the data, where a frozen line holds it. The line reports it
when it leaves E4. The classification only feeds registers, so the data
path from the RAM outputs to the E4 load register gains only the syndrome
XOR tree and the correcting XOR of each word.

The write of a merge or a repair runs in one cycle from the RAM output
through the decoders, the byte merge and the encoders into the RAM inputs.
The half-bank grants nobody in the locked cycle before it, in which the RAM
reads the row, so no other write can land between the read and the write.

The E3 budget of the load path with the decoders in place is given below,
from the full-size run of ``make synth``.

.. list-table:: E3 load path, slow corner, ideal clock (make synth)
   :header-rows: 1
   :widths: 52 16 16

   * - Step
     - Time (ps)
     - Arrival (ps)
   * - data macro read (clock to ``rd_out``)
     - 218
     - 218
   * - tile and per-word choice between DAB, RAM and held row
     - 372
     - 590
   * - syndrome XOR tree, match and correcting XOR
     - 791
     - 1,381
   * - alignment rotate and the hold of a frozen line
     - 424
     - 1,805
   * - setup of the E4 load register
     - 61
     - 1,866

At 2,777.8 ps the path meets the clock with 978 ps to spare
(``make synth``), before any repair and with wires counted by fan-out. The same path
without the code had 1,716 ps to spare in the release's run, so the
decoders cost about 740 ps of it.

The worst path of the merge and repair write, in a run at 2,780 ps, runs from
the data macros through the decoders to the write enable of the check
macros, whose write mask fans out to 58 macro pins unbuffered. It has the
worst slack of the run, -1,748 ps, before buffering. The synthesis tool's
estimate of the layout, which sizes and buffers such nets, meets the clock
with 29 ps to spare over the whole core. The routed figure at the layout's
depths is in the synthesis README.

Data cache path
---------------

The data cache (:doc:`memory`) sits in the load-store unit beside the
half-bank ports. In E1 a line's access is classed as cached when its
address is external and below ``DEVICE_BASE``, the committed DCCTL.EN is
set and the build has the cache. The cache request joins the half-bank
requests of E1 and its grant is registered with them. The only new compare
on that path is the equality of the two ports' set bits, which decides
whether port 1 waits in E2. The overlap check of E1 gains the compare of a
cached load's cache line against the external stores of older lines in E2,
E3 and E4.

In E2 the registered grant drives the address of both ways' data RAMs and
of the tag RAM. In E3 the two tags are compared with the address, each
match is ANDed with its valid bit, and the hit way's row is selected. The
cache carries no code, so its words join the data-memory path after the
error decoders, ahead of the alignment rotate, and the cache path runs
beside the decoders rather than behind them. The hit and the way are
registered into E4 with the line, where a frozen line holds them.

The E3 budget below adds the cache to the data-memory path measured above.
The cache rows are worked from the access time of the macro library and
about 25 ps for each gate level, and are to be confirmed by ``make synth``.

.. list-table:: E3 load path with the data cache, slow corner, ideal clock (budget)
   :header-rows: 1
   :widths: 52 16 16

   * - Step
     - Time (ps)
     - Arrival (ps)
   * - cache data and tag macro read (clock to ``rd_out``)
     - 218
     - 218
   * - tag row select among the four rows of tag macros
     - 50
     - 268
   * - 19-bit tag compare and AND with the valid bit
     - 125
     - 393
   * - way select of 256 bits, with the buffering of the hit
     - 175
     - 568
   * - data-memory path to the corrected words (table above)
     -
     - 1,381
   * - join of the cache words after the decoders, one AND-OR level
     - 35
     - 1,416
   * - alignment rotate and the hold of a frozen line
     - 424
     - 1,840
   * - setup of the E4 load register
     - 61
     - 1,901

The cache words arrive about 800 ps ahead of the corrected words, so the
path that sets the clock is still the data-memory one, which the join
lengthens by one gate level. It keeps about 880 ps of slack with ideal
clocks. The tightest copy of this path is the one into pair 1's load
register in the four-block build, which the routed layout of that build
met with 34.3 ps to spare (the synthesis README gives the run). The join
costs about as much as that margin. The four-block layout must therefore
place the cache macros and the join so that the data-memory wires into pair
1's register do not lengthen, and a miss there is fixed in the RTL, for
example by a join of its own in front of each copy of the register.

Refill and freeze
~~~~~~~~~~~~~~~~~

A miss found in E3 is registered into E4. With an idle bus and L the
latency from the AR handshake to the R handshake, in cycles, a load of line
A that misses runs as follows.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Action
   * - 0
     - A is in E3 and finds no valid way that holds its tag
   * - 1
     - A enters E4 and the pipeline is frozen; a younger line granted in
       cycle 0 reads the cache RAMs; A's refill request is registered once
       the line can raise no other exception
   * - 2
     - the AXI master takes the request into its AR register
   * - 3
     - ARVALID is high and the AR handshake takes place
   * - 3 + L
     - the R handshake; the master's port register takes the beat
   * - 4 + L
     - the master's core register holds the beat (:doc:`debug`, Resets)
   * - 5 + L
     - the beat writes data, tag and valid bit of the victim way and enters
       E4's load register (and pair 1's in the four-block build)
   * - 6 + L
     - A commits and the pipeline moves; the refilled words reach the
       bypass of a consumer in E1 in this cycle

The freeze of a plain miss lasts L + 5 cycles, and every cycle in which
ARREADY holds the address back adds one. Both ports missing on one cache
line take one refill and the same time as one port. A line whose lookup is
stale reads the tags again in cycle 1 and compares them in cycle 2, where a
miss registers its request, so every later step moves one cycle on and the
freeze lasts L + 6 cycles. The cache RAMs are free in cycle 1
because no lookup is granted while the line in E3 holds a cached access
with a stale lookup. The younger line waits in E2 instead and asks again
once the pipeline moves, so its lookup sees the refill. A stale lookup that
hits on its second read freezes the pipeline for 2 cycles.

A second read reads the tags and both ways' rows of one set and compares
two tags, one for each port. When port 0's lookup is stale and port 1 holds
a stale lookup of another cache line of the same set, port 0's second read
answers both ports. A port 0 hit then starts port 1's refill or serves port
1 in the compare cycle. Beside a port 0 miss, port 1's answer is kept as a
lookup through port 0's refill. A stale lookup of port 1 in another set
reads its own set in the cycle in which port 0's refill starts, or in the
cycle in which port 0's second read hits, and a miss there registers its
request in the next cycle.

With the two ports on different cache lines, at most one of which misses,
the missing port registers its request and the line freezes as follows.
A hit of port 1 beside port 0's refill is kept through the refill unless the
refill replaces its way, in which case port 1 reads the set again after
port 0's beat and the line makes a second refill. Two refills are made one
after the other, port 0 first.

.. list-table:: Freeze of a line whose two ports load different cache lines
   :header-rows: 1
   :widths: 22 30 12 12 24

   * - Port 0
     - Port 1
     - Request in cycle
     - Freeze
     - Measured by
   * - fresh miss
     - fresh or stale lookup that hits
     - 1
     - L + 5
     - test-mem-lsu-stale, tb-case-dc_own_refill
   * - fresh hit
     - fresh miss
     - 1
     - L + 5
     - test-mem-lsu-stale, tb-case-dc_own_refill
   * - fresh hit
     - stale lookup that misses
     - 2
     - L + 6
     - test-mem-lsu-stale
   * - stale lookup that misses
     - fresh or stale lookup that hits
     - 2
     - L + 6
     - test-mem-lsu-stale, tb-case-dc_stale_pair
   * - stale lookup that hits
     - fresh miss
     - 2
     - L + 6
     - test-mem-lsu-stale
   * - stale lookup that hits
     - stale lookup that misses, same set
     - 2
     - L + 6
     - test-mem-lsu-stale, tb-case-dc_stale_pair
   * - stale lookup that hits
     - stale lookup that misses, another set
     - 3
     - L + 7
     - test-mem-lsu-stale, tb-case-dc_stale_two_sets

When neither port misses, the second read of one set freezes the pipeline
for 2 cycles, whether it answers a stale lookup on one port or on both, and
stale lookups in two sets freeze it for 3 cycles.

A freeze of one refill is therefore at most 6 cycles beyond L, for one port
and for both ports on one cache line, counted as the rise of STALL_FRZ over
the miss. The one exception is a stale hit on port 0 beside a stale miss of
port 1 in another set, which needs two second reads because the tag RAM
reads one set a cycle, and freezes for L + 7 cycles. A line holds stale
lookups in two sets only after older lines have refilled into both sets.

A store to a cacheable address is made as an uncached store is. Its update
of the cache is written in the cycle in which the master passes on the OKAY
response, into the way that its lookup or its second read found, and the
line commits in the next cycle. A store whose lookup is stale registers its
request in the cycle in which its second read is compared. A store beside a
load of its own cache line that misses is therefore sent in cycle 7 + L,
after the refill and the store's second read, and the line commits L + 6
cycles later than the same store to a present line.

The requirements give no rate for the cache. The goals below are the
specification's, measured with the core's counters at the top level in
lockstep with the model.

.. list-table:: Data cache goals
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Goal
   * - 16-bit 50-tap FIR over 1,024 samples with its coefficients in
       cacheable external memory, EN set, the cache warmed by one earlier
       pass
     - at least 80% of 16 MACs a cycle
   * - freeze of a miss on an idle bus, one port or both ports on one
       cache line
     - at most 6 cycles beyond the AR-to-R latency
   * - every figure of the fixed figures below
     - met with EN clear, and with EN set where the kernel's data sit in
       the data memory

Four-block build
----------------

With ``BLOCKS = 4`` the core holds four compute blocks, X, Y, Z and W, each
the compute block of the two-block build with its register file, ALU,
shifter and MAC/FP unit. X and Y form block pair 0, and Z and W block pair
1. The peak rates double to 16 FP32 FMAs, 32 16-bit MACs, 8 complex 16-bit
MACs or 32 half-lane FMAs a cycle. The front end, the address units, the
load-store unit with its two 256-bit ports, the data memory and the DMA port
are those of the two-block build. The same 16 words a cycle therefore feed
twice the multipliers, and four-block kernels keep more of their operands
in registers.

No stage is added. DE decodes a pair prefix with the rest of its line, and
the pair fields become one-hot unit selects per block, registered in IS as
the block field is. The result delays, the mispredict penalty, the interrupt
latency and every cycle count of the two-block build hold in the four-block
build.

The pair fields are taken from the first word of the line alone, beside the
decode of the slots, so the source masks of the scoreboard do not wait for a
decoded prefix. Each slot turns its block field and pair field into a
one-hot set of blocks (bit 0 X to bit 3 W), which chooses its units and the
entries of the decoded line below. A line without PAIR carries zero in every
one of these fields, so the decoded line of the two-block build keeps its
values. The two-block build also forces them to zero at the output of the IS
register, which leaves their flip-flops without a reader.

.. list-table:: Decoded-line fields of the four-block build
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Contents
   * - ``pair1``
     - ALU, shifter and MAC/FP operations of Z (index 0) and W (index 1), in
       the form of those of X and Y (``line_alu``, ``line_shf`` and
       ``line_mac`` return the operation of block 0 to 3)
   * - ``mem_pair``
     - per port, the pair field of the access and the one-hot blocks that a
       load writes or a store reads
   * - ``seq.cond_pair``
     - a BR with a condition from 0 to 7 tests ZF and WF in place of XF and
       YF
   * - ``mem.route``
     - 6 (``ROUTE_QUARTER``) for a quarter load
   * - ``alu.op``
     - 39 (``ALU_MOVP``), which reads rs1 of the block at the same position
       in the other pair

Decode, dispatch, the scoreboard and the sequencer take ``BLOCKS`` as a
parameter. The flag inputs of the sequencer hold XF, YF, JF and KF, then ZF
and WF in the four-block build. The scoreboard keeps the entries of Z, W,
ZF and WF in the four-block build only.

Each port's load result in E3 can go to X, Y, Z, W, J or K. The load result
register is kept once per block pair, and each copy is placed beside its
pair, so that the load bypass into a block, the worst path of the two-block
build, does not gain the fan-out and wires of the other pair. Both ports of
one line may write one block, as in the two-block build. Commit ORs the FP
flags of every lane of every block into the flags of the line, and adds the
operation counts of all four MAC/FP units into FMA_OPS, MAC_OPS and
HFMA_OPS.

Both copies of the load result register are written from the same aligned
words at the end of E3. Each copy carries the route as its own pair sees
it, so the blocks of both pairs decode the four routes of the two-block
build and nothing else. A quarter load reaches each pair as a split of half
its words, and the copy of pair 1 takes words n/2 and up, which puts the
words of Z and W where X and Y find theirs. A store takes its words from
the pair that its pair field names, through a multiplexer in E1 ahead of
the ports.

Each block of the four-block build reads a fourth operand group in IS, rs1
of the MOVP in the block at the same position in the other pair, and sends
it to that block in E1 as MOVXY sends its group within the pair. The
address units read J and K at rs1 of all four blocks for MOVJ and MOVK,
which takes two more read ports in the four-block build.

Debug register access sends one request per block pair. REGSEL files 8 to
11 reach Z and W on the request of pair 1 with the codes of X, Y, XA and
YA, and each block decodes them as in the two-block build.

The four-block build must meet 360 MHz (2,777.8 ps) like the default
build, in ``make synth`` of the full-size four-block core and in ``make
pnr`` of the four-block core at the layout's reduced memory depths with
every module proved equal to its RTL. The default build's layout is then run again, so
that both builds meet every sign-off criterion on the same RTL.

The requirements give no rate for this build. The goals below are the
specification's, measured with the core's counters at the top level on the
four-block build, in lockstep with the model. The FP32 FIR has no goal,
because two ports of eight words cannot bring both samples and
coefficients to 16 lanes a cycle, so that kernel must hold its coefficients
in registers.

.. list-table:: Four-block goals
   :header-rows: 1
   :widths: 46 22 32

   * - Figure
     - Goal
     - Test
   * - 16-bit 50-tap FIR, 1,024 samples, written for four blocks
     - at least 80% of 32 MACs a cycle
     - tb-fir-q15-b4
   * - FP32 product of two 64 x 64 matrices
     - at least 85% of 16 FMAs a cycle
     - tb-matmul-fp32-b4
   * - FP32 50-tap FIR, 1,024 samples, written for four blocks
     - rate reported, no goal
     - tb-fir-fp32-b4
   * - slowdown of the four-block 16-bit FIR with DMA at 32 bytes a cycle
       into another bank
     - at most 3%
     - tb-fir-dma-b4

Fixed figures
-------------

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - Figure
     - Value
     - Measured by
   * - clock, ASAP7 slow corner
     - 360 MHz (2,777.8 ps)
     - make synth
   * - result delays (lines)
     - 1, 2, 3, 4
     - make test
   * - mispredict penalty
     - at most 6 cycles
     - make test
   * - interrupt latency, idle bus
     - at most 20 cycles
     - make test
   * - FP32 50-tap FIR, 1,024 samples
     - at least 85% of 8 FMAs a cycle
     - make test
   * - 16-bit 50-tap FIR, 1,024 samples
     - at least 80% of 16 MACs a cycle
     - make test
   * - FIR slowdown with DMA at 32 bytes a cycle into another bank
     - at most 3%
     - make test
   * - DMA service under core contention
     - once in every 4 cycles
     - make test

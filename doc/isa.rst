Instruction set
===============

Every instruction is 32 bits. Bit 31 (L) is set in the last instruction of a
line. Bits 30:28 give the class. In the tables, ``a``, ``b`` and ``c`` are the
operand groups read from ``rs1``, ``rs2`` and ``rd``; ``n`` is the number of
words in a group; ``sext`` and ``zext`` extend to the width needed;
``sat16``, ``sat32`` clamp to the signed range and ``usat`` to the unsigned
range of the lane.

.. list-table:: Classes
   :header-rows: 1

   * - Bits 30:28
     - Class
     - Unit
   * - 0
     - SEQ
     - sequencer; none for PAIR
   * - 1
     - ALU
     - ALU of the named blocks
   * - 2
     - SHF
     - shifter of the named blocks
   * - 3
     - MAC
     - MAC/FP unit of the named blocks
   * - 4
     - AGU
     - address unit J or K
   * - 5
     - MEM
     - address unit J (port 0) or K (port 1)
   * - 6
     - HFP
     - MAC/FP unit of the named blocks (half-precision FP)
   * - 7
     - IMMX
     - none (extends the next instruction)

Compute format (ALU, SHF, MAC, HFP)
-----------------------------------

.. list-table::
   :header-rows: 1

   * - 31
     - 30:28
     - 27:26
     - 25:20
     - 19:14
     - 13:8
     - 7:2
     - 1:0
   * - L
     - class
     - blk
     - op
     - rd
     - rs1
     - rs2
     - sz

``blk`` is 1 for X, 2 for Y, 3 for both blocks (SIMD); 0 is illegal. In the
four-block build a pair prefix can send the instruction to Z and W as well
(see Pair prefix below). ``sz`` is 0 single, 1 pair, 2 quad; 3 is illegal in
this format. The group size applies to rd, rs1 and rs2 unless the operation
says otherwise, and each group base must be aligned to its size. Lanes of a
group run independently.

Flags written by a compare are EQ, LT, LE and UN of the block's flag
register. For an integer compare, EQ is set when every compared lane has
a = b, LT when every lane has a < b, LE when every lane has a <= b, and UN
is cleared.

ALU operations
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - op
     - Mnemonic
     - Operation (per lane of the named size: W 32, H 16, B 8 bits)
   * - 00-02
     - ADD.W/H/B
     - a + b, wrapping
   * - 03-05
     - ADDS.W/H/B
     - sat(a + b), signed
   * - 06-08
     - ADDU.W/H/B
     - usat(a + b), unsigned
   * - 09-0B
     - SUB.W/H/B
     - a - b, wrapping
   * - 0C-0E
     - SUBS.W/H/B
     - sat(a - b), signed
   * - 0F-11
     - SUBU.W/H/B
     - usat(a - b), unsigned (clamps at 0)
   * - 12-14
     - ABS.W/H/B
     - sat(abs(a)), signed
   * - 15-17
     - NEG.W/H/B
     - sat(-a), signed
   * - 18-1A
     - MIN.W/H/B
     - signed minimum
   * - 1B-1D
     - MAX.W/H/B
     - signed maximum
   * - 1E-20
     - MINU.W/H/B
     - unsigned minimum
   * - 21-23
     - MAXU.W/H/B
     - unsigned maximum
   * - 24-26
     - AVG.W/H/B
     - (a + b + 1) >> 1, signed, computed without overflow
   * - 27-29
     - CMP.W/H/B
     - signed compare of a and b into the flags; no register write
   * - 2A-2C
     - CMPU.W/H/B
     - unsigned compare into the flags; no register write
   * - 2D
     - ADDSUB.W
     - dual: group rd = a + b, group rd + n = a - b, wrapping. sz single or
       pair; rd aligned to 2n
   * - 2E
     - ADDSUBS.H
     - dual as ADDSUB.W on halfword lanes, signed saturating
   * - 2F
     - AND
     - a & b
   * - 30
     - OR
     - a | b
   * - 31
     - XOR
     - a ^ b
   * - 32
     - ANDN
     - a & ~b
   * - 33
     - NOT
     - ~a
   * - 34
     - MOV
     - a
   * - 35
     - MOVI
     - every word of rd = sext(imm12), imm12 = bits 13:2 (the rs1 and rs2
       fields)
   * - 36
     - MOVJ
     - rd = J[rs1[4:0]]; sz single; rs1[5] must be 0
   * - 37
     - MOVK
     - rd = K[rs1[4:0]]; sz single; rs1[5] must be 0
   * - 38
     - MOVXY
     - rd = group rs1 of the other block's register file. As SIMD, X and Y
       exchange in one line (each reads the other's old value)
   * - 39
     - MOVP
     - four-block build only: rd = group rs1 of the block at the same
       position in the other block pair (see Pair prefix)

Shifter operations
~~~~~~~~~~~~~~~~~~

Immediate forms take the shift amount from the low bits of the rs2 field: bits
4:0 for words, 3:0 for halfwords, 2:0 for bytes; the other bits of the field
are ignored. Register forms take each lane's amount from the same lane of b,
as an unsigned number: an amount of the lane width or more gives 0 for SHL
and SHR, the sign fill for SAR and the saturated value for SHLS (0 stays 0),
and ROL uses the amount modulo the lane width.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - op
     - Mnemonic
     - Operation
   * - 00-02
     - SHLI.W/H/B
     - a << imm
   * - 03-05
     - SHRI.W/H/B
     - a >> imm, logical
   * - 06-08
     - SARI.W/H/B
     - a >> imm, arithmetic
   * - 09-0B
     - ROLI.W/H/B
     - rotate a left by imm
   * - 0C-0E
     - SHL.W/H/B
     - a << b
   * - 0F-11
     - SHR.W/H/B
     - a >> b, logical
   * - 12-14
     - SAR.W/H/B
     - a >> b, arithmetic
   * - 15-17
     - ROL.W/H/B
     - rotate a left by b
   * - 18-19
     - SHLSI.W/H
     - sat(a << imm), signed saturating
   * - 1A-1B
     - SHLS.W/H
     - sat(a << b), signed saturating
   * - 1C
     - EXTU
     - field extract: pos = b[4:0], len = b[12:8] (0 means 32); rd = (a >> pos)
       masked to len bits, zero-extended; bits above bit 31 read as 0
   * - 1D
     - EXTS
     - as EXTU, sign-extended from bit len - 1 of the field
   * - 1E
     - DEP
     - deposit: rd = c with bits pos .. pos + len - 1 (those below 32)
       replaced by the low bits of a
   * - 1F-20
     - CLZ.W/H
     - count of leading zeros of the lane (lane width for 0)
   * - 21-22
     - CLS.W/H
     - count of the bits after the sign bit that equal it (lane width - 1
       for 0 and -1)
   * - 23
     - PACKL
     - per word: halfword 0 = a.h0, halfword 1 = b.h0
   * - 24
     - PACKH
     - per word: halfword 0 = a.h1, halfword 1 = b.h1
   * - 25
     - PACKS
     - per word: halfword 0 = sat16(a), halfword 1 = sat16(b)
   * - 26
     - UNPKS
     - group rd of 2n words: word 2i = sext(a[i].h0), word 2i + 1 =
       sext(a[i].h1). sz single or pair; rd aligned to 2n
   * - 27
     - UNPKU
     - as UNPKS with zero extension
   * - 28
     - BSEL
     - bit select: rd = (a & b) | (c & ~b)
   * - 29
     - PACKB
     - per word: byte 0 = a.b0, byte 1 = a.b2, byte 2 = b.b0, byte 3 = b.b2

MAC and FP operations
~~~~~~~~~~~~~~~~~~~~~

FP operations (op 00 to 14) are illegal in a build without FP. Lanes are the
words of the group. The rounding mode is FPCR.RM. Results are rounded once
from the exact value. Denormal inputs and outputs are exact, tininess is
detected after rounding, and UF is raised for a tiny inexact result. Every
NaN result is the default NaN 0x7FC0_0000. NV is raised for a signalling NaN
operand and for invalid operations (inf - inf, 0 x inf, including 0 x inf
with a quiet NaN addend). DZ is never raised, because no operation divides.
The forms with suffix B use word 0 of b for every lane, and their rs2 names
a single register at any index. FABS and FNEG are sign-bit operations and
keep a NaN's payload. FTOI and FTOQ raise only NV, not NX, for a NaN or an
out-of-range value.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - op
     - Mnemonic
     - Operation
   * - 00
     - FADD
     - a + b
   * - 01
     - FSUB
     - a + (-b)
   * - 02
     - FMUL
     - a x b
   * - 03
     - FMA
     - fma(a, b, c): c + a x b
   * - 04
     - FMS
     - fma(-a, b, c)
   * - 05
     - FNMA
     - fma(-a, b, -c)
   * - 06
     - FNMS
     - fma(a, b, -c)
   * - 07-0B
     - FMUL.B, FMA.B, FMS.B, FNMA.B, FNMS.B
     - as above with b = b[0] in every lane
   * - 0C
     - FMIN
     - minimumNumber of IEEE 754-2019: a NaN operand is ignored when the
       other is a number; default NaN when both are NaN; -0 < +0
   * - 0D
     - FMAX
     - maximumNumber, as FMIN
   * - 0E
     - FABS
     - clear the sign bit; no flags
   * - 0F
     - FNEG
     - invert the sign bit; no flags
   * - 10
     - FCMP
     - quiet compare into the flags: EQ, LT, LE when every lane holds it,
       UN when any lane is unordered; NV only for a signalling NaN. No
       register write
   * - 11
     - FTOI
     - to int32 rounded by RM; NaN and positive overflow give 0x7FFF_FFFF,
       negative overflow 0x8000_0000, each with NV; NX when inexact
   * - 12
     - ITOF
     - from int32; NX when inexact
   * - 13
     - FTOQ
     - FTOI of a x 2^31 taken exactly (Q31 result)
   * - 14
     - QTOF
     - ITOF of a, then x 2^-31 (exact)

Integer MAC operations use halfword lanes: a group of n words gives 2n lanes,
lane j being halfword j mod 2 of word j / 2. Lane j writes accumulator
base + j, where base = rd[2:0]. In every form that writes accumulators
(including complex MACs and ACCWR) rd[5:3] must be 0, and base must be a
multiple of 2n (of n for ACCWR). Accumulator reads ignore rs1[5:3]. Products are extended to 40 bits, and accumulators wrap
modulo 2^40.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - op
     - Mnemonic
     - Operation on accumulator A of lane j
   * - 20-22
     - MPY.SS, MAC.SS, MSU.SS
     - A = p, A + p, A - p with p = a_j x b_j, signed x signed
   * - 23-25
     - MPY.UU, MAC.UU, MSU.UU
     - the same, unsigned x unsigned
   * - 26-28
     - MPY.Q, MAC.Q, MSU.Q
     - the same with p = 2 x a_j x b_j, signed (Q15 x Q15 into Q31)
   * - 29-31
     - MPYL.*, MACL.*, MSUL.*
     - the nine forms above (SS, UU, Q, each MPY, MAC, MSU in that order)
       with b_j = halfword 0 of b[0] for every lane; rs2 names a single
       register at any index
   * - 32-3A
     - MPYH.*, MACH.*, MSUH.*
     - the same with b_j = halfword 1 of b[0]; rs2 names a single register
       at any index

Complex MACs take each word as a complex value with the real part in
halfword 0 and the imaginary part in halfword 1. sz single does one complex
MAC, pair two; quad is illegal. Complex k writes accumulator base + 2k (real)
and base + 2k + 1 (imaginary), with base = rd[2:0] a multiple of 2n.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - op
     - Mnemonic
     - Operation for complex k
   * - 15-17
     - CMPY, CMAC, CMSU
     - p = 2 a_k b_k: re = 2(ar br - ai bi), im = 2(ar bi + ai br); A = p,
       A + p, A - p
   * - 18-1A
     - CMPYJ, CMACJ, CMSUJ
     - p = 2 a_k conj(b_k): re = 2(ar br + ai bi), im = 2(ai br - ar bi)

Accumulator reads take base = rs1[2:0], aligned as stated.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - op
     - Mnemonic
     - Operation
   * - 1B
     - EXTR.H
     - lane j of rd (2n halfwords) = sat16((A[base + j] + 2^15) >> 16),
       the sum taken exactly (41 bits) and shifted arithmetically; base a
       multiple of 2n
   * - 1C
     - EXTT.H
     - as EXTR.H without the rounding constant
   * - 1D
     - EXTS.W
     - word k of rd = sat32(A[base + k]); base a multiple of n
   * - 1E
     - ACCRD.H
     - word k of rd = sext(A[base + k][39:32])
   * - 3B
     - ACCRD.L
     - word k of rd = A[base + k][31:0]
   * - 1F
     - ACCWR
     - A[base + k] = {b[k][7:0], a[k]} with base = rd[2:0] a multiple of n;
       no register write

Half-precision FP operations (class HFP)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Class 6 uses the compute format and runs in the MAC/FP unit of the named
blocks, in its one MAC/FP slot of the line, like a MAC-class instruction. A
build without FP has none of these operations: every class 6 encoding is
illegal there. Encodings with op 38 to 3F are illegal in every build.

A 32-bit word holds two half-precision values, half 0 in bits 15:0 and half
1 in bits 31:16 (``w.h0``, ``w.h1``). Suffix HF names IEEE 754 binary16
(FP16: sign, 5-bit exponent of bias 15, 10 fraction bits); suffix BF names
bfloat16 (BF16: the upper 16 bits of a binary32, 8-bit exponent of bias
127, 7 fraction bits). A group of n words holds 2n half lanes, lane j being
half j mod 2 of word j / 2. rd, rs1 and rs2 follow the group size and
alignment rules of the compute format; the B forms take rs2 as a single
register at any index, and forms that read only a take no rs2 (the field is
ignored).

Arithmetic follows the binary32 rules of the MAC and FP operations: one
rounding from the exact value by FPCR.RM (all five modes), subnormal inputs
and outputs exact, tininess detected after rounding, UF for a tiny inexact
result, NV for a signalling NaN operand and for invalid operations (inf -
inf, 0 x inf, including 0 x inf with a quiet NaN addend), no DZ. Every NaN
result is the default NaN of the result format: FP16 0x7E00, BF16 0x7FC0,
binary32 0x7FC0_0000. FABS and FNEG change only the sign bit of each half
lane and keep a NaN's payload; they raise no flag. An overflow gives
infinity or the largest finite value of the result format by the rounding
mode, with OF and NX. The flags of every active half lane and every active
word are ORed into the line's FP flags, which update FPSR and raise the
precise FP exception exactly as binary32 flags do. Result delay is 4 lines
for every operation of the class, as for binary32.

.. list-table:: Packed operations, op = f x 10 + k: f = 0 FP16 (suffix .HF), f = 1 BF16 (suffix .BF)
   :header-rows: 1
   :widths: 12 22 66

   * - k
     - Mnemonic
     - Operation on each half lane j (a_j, b_j, c_j the half lanes of a, b, c)
   * - 0
     - FADD
     - a_j + b_j
   * - 1
     - FSUB
     - a_j + (-b_j)
   * - 2
     - FMUL
     - a_j x b_j
   * - 3
     - FMA
     - fma(a_j, b_j, c_j): c_j + a_j x b_j
   * - 4
     - FMS
     - fma(-a_j, b_j, c_j)
   * - 5
     - FNMA
     - fma(-a_j, b_j, -c_j)
   * - 6
     - FNMS
     - fma(a_j, b_j, -c_j)
   * - 7-B
     - FMUL.B, FMA.B, FMS.B, FNMA.B, FNMS.B
     - as k = 2 to 6 with b_j = b[0].h0 for every lane j
   * - C
     - FMIN
     - minimumNumber, as binary32 FMIN, per half lane
   * - D
     - FMAX
     - maximumNumber, as binary32 FMAX, per half lane
   * - E
     - FABS
     - clear the sign bit of each half lane; no flags
   * - F
     - FNEG
     - invert the sign bit of each half lane; no flags

.. list-table:: Widening, conversion and compare operations
   :header-rows: 1
   :widths: 12 22 66

   * - op
     - Mnemonic
     - Operation on each word i (s the source half named by the opcode)
   * - 20-2F
     - FMAW.H0.HF, FMSW.H0.HF, FMAW.H1.HF, FMSW.H1.HF, FMAW.B.H0.HF,
       FMSW.B.H0.HF, FMAW.B.H1.HF, FMSW.B.H1.HF, then the same eight with
       suffix .BF
     - op = 20 + 8f + 4B + 2s + m, f the source format (0 FP16, 1 BF16), B
       the broadcast form, s the source half, m = 0 FMAW, 1 FMSW. FMAW:
       d[i] = fma(a[i].h[s], b[i].h[s], c[i]); FMSW: d[i] = fma(-a[i].h[s],
       b[i].h[s], c[i]); binary32 result and addend c (group rd), the half
       sources widened exactly and the sum rounded once in binary32. The B
       forms use b[0].h[s] for every word
   * - 30
     - FCMP.HF
     - quiet compare of every half lane of a and b into the flags: EQ, LT,
       LE when every lane holds it, UN when any lane is unordered; NV only
       for a signalling NaN. No register write
   * - 31
     - FCMP.BF
     - as FCMP.HF in BF16
   * - 32
     - FCVT.HF.S
     - d[i].h0 = FP16(a[i]), d[i].h1 = FP16(b[i]), each rounded from binary32
       by RM, with NV, OF, UF and NX as for arithmetic
   * - 33
     - FCVT.BF.S
     - as FCVT.HF.S, to BF16
   * - 34-35
     - FCVT.S.HF.H0, FCVT.S.HF.H1
     - d[i] = binary32(a[i].h[s]), exact; NV for a signalling NaN; a NaN
       gives the binary32 default NaN
   * - 36-37
     - FCVT.S.BF.H0, FCVT.S.BF.H1
     - as above from BF16

The packed FMUL and the four packed FMA forms, with their B forms, count one
event per active half lane in the HFMA_OPS counter; FMAW and FMSW count one
event per word in FMA_OPS, as binary32 FMAs do.

AGU format
----------

.. list-table::
   :header-rows: 1

   * - 31
     - 30:28
     - 27
     - 26:22
     - 21:17
     - 16:12
     - 11
     - 10:0
   * - L
     - 4
     - u
     - op
     - rd
     - rs1
     - i
     - rs2 or imm11

``u`` selects J (0) or K (1); registers are of that unit. The second operand
v is sext(imm11) when i = 1 and register rs2 (bits 4:0) otherwise. Results
are written to rd unless stated.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - op
     - Mnemonic
     - Operation
   * - 0-4
     - ADD, SUB, AND, OR, XOR
     - rd = rs1 op v (wrapping)
   * - 5-7
     - SHL, SHR, SAR
     - rd = rs1 shifted by v[4:0]
   * - 8-9
     - MIN, MAX
     - signed
   * - 10-11
     - CMP, CMPU
     - compare rs1 with v into the unit's flags (EQ, LT, LE; UN cleared),
       signed or unsigned; no register write; rd must be 0
   * - 12
     - MOV
     - rd = v
   * - 13
     - MOVB
     - base register B[rd[2:0]] = v; rd[4:3] must be 0
   * - 14
     - MOVL
     - length register L[rd[2:0]] = v; rd[4:3] must be 0
   * - 15
     - RDB
     - rd = B[rs1[2:0]]
   * - 16
     - RDL
     - rd = L[rs1[2:0]]
   * - 17
     - MOVX
     - rd = X[imm11[5:0]]; i must be 0
   * - 18
     - MOVY
     - rd = Y[imm11[5:0]]; i must be 0
   * - 19
     - XFER
     - rd = rs1 of the other address unit (J reads K, K reads J)

MEM format
----------

.. list-table::
   :header-rows: 1

   * - 31
     - 30:28
     - 27
     - 26
     - 25:24
     - 23:21
     - 20
     - 19:14
     - 13:9
     - 8:6
     - 5:0
   * - L
     - 5
     - u
     - st
     - n
     - route
     - dab
     - reg
     - ptr
     - mode
     - imm6

``u`` selects the address unit and the port (J port 0, K port 1); ptr is a
register of that unit. ``n`` encodes 1, 2, 4 or 8 words. The register group
at ``reg`` is aligned to the number of words it receives or supplies.

.. list-table:: Routes
   :header-rows: 1

   * - route
     - Load
     - Store
   * - 0
     - X[reg..] = n words
     - n words from X[reg..]
   * - 1
     - Y[reg..] = n words
     - n words from Y[reg..]
   * - 2
     - split: words 0 .. n/2 - 1 to X[reg..], the rest to Y[reg..]
     - split: low n/2 words from X[reg..], high from Y[reg..]
   * - 3
     - broadcast: all n words to X[reg..] and to Y[reg..]
     - illegal
   * - 4
     - J[reg..] (reg[5] = 0)
     - from J[reg..]
   * - 5
     - K[reg..] (reg[5] = 0)
     - from K[reg..]
   * - 6
     - quarter, four-block build only: words 0 .. n/4 - 1 to X[reg..], then
       n/4 words each to Y[reg..], Z[reg..] and W[reg..] in that order
     - illegal
   * - 7
     - illegal
     - illegal

Split needs n of 2 or more, and quarter n of 4 or 8. A store from J must go
through port 0 (u = 0) and a store from K through port 1 (u = 1); loads may
target either unit from either port. DAB (dab = 1) is legal for loads routed
to X, Y, split, broadcast or quarter. The ``imm6`` offset is signed and
counts halfwords, so the byte offset is 2 x sext(imm6); in register modes
imm6[4:0] names the modifier register M of the same unit, which holds a byte
offset.

.. list-table:: Address modes
   :header-rows: 1
   :widths: 10 30 30 30

   * - mode
     - Name
     - Address
     - Pointer after the access
   * - 0
     - post-modify, immediate
     - p
     - p + off
   * - 1
     - post-modify, register
     - p
     - p + M
   * - 2
     - circular, immediate
     - p
     - circ(p + off)
   * - 3
     - circular, register
     - p
     - circ(p + M)
   * - 4
     - bit-reversed, register
     - p
     - rev(rev(p) + rev(M)), rev reversing all 32 bits
   * - 5
     - offset, immediate
     - p + off
     - unchanged
   * - 6
     - offset, register
     - p + M
     - unchanged
   * - 7
     - reserved
     - illegal
     -

Circular modes need ptr < 8 and use B[ptr] and L[ptr] of the unit:
circ(q) is q - L when q >= B + L, q + L when q < B, and q otherwise, in 32-bit
unsigned arithmetic; the modifier must not exceed L in magnitude. In a
post-modify mode (0 to 4) a load whose target group includes its own pointer
is illegal, because it writes the register twice; in the offset modes it is
legal. Alignment, range and external-access rules are
in :doc:`memory`.

SEQ format
----------

Bits 27:24 give the operation; bits 23:0 its payload. Branch and jump offsets
count words from the PC of the line that holds the instruction.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - op
     - Mnemonic
     - Payload and operation
   * - 0
     - NOP
     - payload must be 0 (a NOP with other payload is illegal)
   * - 1
     - JUMP
     - PC = line PC + 4 x sext(off24)
   * - 2
     - CALL
     - J31 = PC of the next line; then as JUMP
   * - 3
     - JUMPR
     - bits 4:0 register, bit 5 file (0 J, 1 K); PC = register with bits 1:0
       cleared
   * - 4
     - CALLR
     - J31 = PC of the next line; then as JUMPR (the target is read before
       the link is written)
   * - 5
     - RET
     - PC = J31 with bits 1:0 cleared
   * - 6
     - BR
     - bits 23:19 condition, bits 18:0 off19; if the condition holds, PC =
       line PC + 4 x sext(off19)
   * - 7
     - LOOP
     - bit 23 loop number (1 is the inner loop); bit 22 count source; count =
       J[bits 21:17] if it is 1, else zext(bits 21:12); bits 11:0 end offset e.
       LS = PC of the next line, LE = line PC + 4 x e, the address of the
       last instruction of the body; LC = count, a count of 0 taken as 1
   * - 8
     - MTS
     - system register bits 23:16 = J[bits 4:0]
   * - 9
     - MFS
     - J[bits 4:0] = system register bits 23:16
   * - 10
     - IDLE
     - wait for an interrupt; the next line is fetched after the interrupt
       returns
   * - 11
     - TRAP
     - trap exception with code bits 7:0
   * - 12
     - RTI
     - return from the highest active interrupt level
   * - 13
     - RTE
     - return from the exception handler
   * - 14
     - PAIR
     - pair prefix of the four-block build (see Pair prefix)
   * - 15
     - reserved
     - illegal

Branch conditions: bits 22:19 select EQ, LT, LE, UN of XF (0-3), of YF
(4-7), EQ, LT, LE of JF (8-10) and of KF (11-13), or always (14); 15 is
illegal. Bit 23 inverts the condition. In the four-block build a BR with
pair field 1 tests ZF in place of XF (conditions 0-3) and WF in place of YF
(4-7).

Zero-overhead loops
~~~~~~~~~~~~~~~~~~~

A loop is active while its count LC is not 0. The loop-end line of loop n is
the line whose last instruction is at LEn. When the loop-end line of loop 1
commits with loop 1 active, the next line is LS1 and LC1 is decremented
if LC1 is greater than 1; otherwise LC1 becomes 0 and the line falls
through, after which the same test is made for loop 0 against LE0. A line
that transfers control itself (taken branch, jump, call, return, RTI, RTE,
TRAP or a fault) leaves the loop counters unchanged. Loop 1 is the inner
loop: its body must lie inside the body of loop 0 when both are active. A
loop body runs at one line per cycle when its first line starts on a 16-byte
boundary.

A line at a loop end that also writes that loop's counter (MTS to LCn, or a
LOOP n instruction) still returns to LSn when LCn was above 1 before it, and
LCn then holds the written value. The loop 0 test is made whenever loop 1
did not send the line back to LS1.

A field stated above as 0 makes the instruction illegal when it is not 0.
Other fields that an operation does not use are ignored.

Accumulators are read in the third execute stage with the value of the line
ahead, so an accumulator read or an accumulating MAC never waits for an
earlier MAC.

Immediate extension
-------------------

An IMMX instruction (class 7) carries 28 bits in bits 27:0. It extends the
immediate of the next instruction of the same line, which must have one
(MOVI, an AGU instruction with i = 1, a MEM instruction in an immediate mode,
JUMP, CALL, BR, or LOOP with an immediate count). The extended value is
{IMMX bits 27:0, short immediate} truncated to 32 bits, replacing the sign
extension of the short field; for MEM the extended value still counts
halfwords. IMMX counts as an instruction of the line but takes no unit.

Pair prefix
-----------

The four-block build has four compute blocks in two block pairs: pair 0
holds X and Y, and pair 1 holds Z and W. (A block pair is not the register
pair of ``sz`` 1.) The block field of the compute format can name the blocks
of one pair only, so a line reaches pair 1 through a pair prefix, PAIR,
placed as its first instruction. PAIR gives each later instruction of its
line a 2-bit pair field.

.. list-table:: PAIR
   :header-rows: 1

   * - 31
     - 30:28
     - 27:24
     - 23:6
     - 5:4
     - 3:2
     - 1:0
   * - L
     - 0
     - 14
     - 0
     - P3
     - P2
     - P1

Pk is the pair field of the instruction at position k of the line, PAIR
being at position 0. The field is 0 for pair 0, 1 for pair 1 and 2 for
both pairs; 3 is illegal. Every instruction of a line without PAIR has pair
field 0, so such a line runs exactly as in the two-block build. PAIR takes
no functional unit and no memory access. It counts as one of the four
instructions of its line, in INSTRS and in the commit record as well. A line
that holds PAIR alone is legal and does what a line of one NOP does.

In an instruction with pair field p, the block names refer to the chosen
pair or pairs. X means the first block of each chosen pair and Y the second:

.. list-table:: Blocks named by the block field
   :header-rows: 1

   * - blk
     - p = 0
     - p = 1
     - p = 2
   * - 1 (X)
     - X
     - Z
     - X and Z
   * - 2 (Y)
     - Y
     - W
     - Y and W
   * - 3 (both)
     - X and Y
     - Z and W
     - X, Y, Z and W

Each block works on its own registers, accumulators and flags and takes
its own unit, as the two blocks of a SIMD instruction do. Which pair fields
an instruction may take depends on its class and, for MEM, on its route and
direction.

.. list-table:: Pair fields allowed
   :header-rows: 1
   :widths: 44 12 44

   * - Instruction
     - Fields
     - Effect
   * - ALU, SHF, MAC and HFP operations other than MOVXY and MOVP
     - 0, 1, 2
     - run in the blocks of the table above
   * - MOVXY
     - 0, 1, 2
     - each named block reads the other block of its own pair: X from Y,
       Y from X, Z from W, W from Z
   * - MOVP
     - 0, 1, 2
     - each named block reads the block at the same position in the other
       pair: X from Z, Y from W, Z from X, W from Y
   * - MEM load, routes 0 to 3
     - 0, 1, 2
     - as the table of routes below
   * - MEM load, route 6 (quarter)
     - 2
     - words to X, Y, Z and W as the route table gives
   * - MEM store, routes 0 to 2
     - 0, 1
     - as the table of routes below
   * - MEM load or store, routes 4 and 5
     - 0
     -
   * - BR with condition bits 22:19 from 0 to 7 (either value of bit 23)
     - 0, 1
     - tests XF and YF with 0, ZF and WF with 1
   * - every other SEQ operation, BR with condition bits 22:19 from 8 to
       15, AGU, IMMX
     - 0
     -
   * - a position past the last instruction of the line
     - 0
     -

.. list-table:: Routes 0 to 3 by pair field
   :header-rows: 1

   * - Route
     - p = 0
     - p = 1
     - p = 2
   * - 0, load
     - X
     - Z
     - X and Z
   * - 1, load
     - Y
     - W
     - Y and W
   * - 2, load (split)
     - low half X, high half Y
     - low half Z, high half W
     - low half X and Z, high half Y and W
   * - 3, load (broadcast)
     - X and Y
     - Z and W
     - X, Y, Z and W
   * - 0, store
     - from X
     - from Z
     - illegal
   * - 1, store
     - from Y
     - from W
     - illegal
   * - 2, store (split)
     - low half from X, high half from Y
     - low half from Z, high half from W
     - illegal

With pair field 2 a load gives both pairs the same words at the same
register index. MOVP (ALU op 39) copies a group of ``sz`` between the
pairs. In each block that it names, rd = group rs1 of the block at the same
position in the other pair, so with blk 3 and pair field 2 the pairs
exchange in one line, each block reading the other's old value. MOVP takes
the ALU of each block that it writes and has the result delay of an ALU
operation. A quarter load writes its n/4 words at the same register index
in each of the four blocks.

The slot rules of a line count per block (:doc:`programming_model`). Each
of the following makes a line illegal. It then faults at commit with
cause ILLEGAL, detail 0 and EADDR 0, and commits nothing, like every
illegal line:

* in the two-block build, a PAIR, a MOVP or a MEM instruction with route 6
  anywhere in the line, whatever its fields;
* in the four-block build, a PAIR at position 1, 2 or 3 of its line, which
  covers a second PAIR;
* in the four-block build, a PAIR with any of bits 23:6 set;
* in the four-block build, a pair field of 3, or a pair field that the
  table of allowed fields does not give for its instruction. This covers a
  field other than 0 past the end of the line, a store with pair field 2,
  a BR with pair field 2, a BR on JF, KF or always with pair field 1, and
  a quarter load with pair field 0 or 1, which includes every quarter load
  in a line without PAIR.

System registers
----------------

System registers are moved with MTS and MFS. MFS reads the register when its
line commits, so it sees every older line. MTS writes at commit and then
refetches the lines after it, so every later line sees the new value. The
register map is in :doc:`sysregs`.

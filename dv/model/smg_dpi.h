#ifndef SMG_DPI_H
#define SMG_DPI_H

/*
 * DPI-C interface of the reference model. The testbench imports these with
 * the SystemVerilog types shown in the comments.
 *
 * Tests (the name given to smg_dpi_init):
 *   smoke        short random program (200 lines), no interrupts
 *   random       random program (2,000 lines), no interrupts
 *   random_long  random program (12,000 lines), no interrupts
 *   random_irq   random program (2,000 lines) with interrupts enabled, every
 *                source enabled in edge mode with a random priority, and IDLE
 *                lines; the testbench raises interrupts at random and must
 *                raise one while idle_o is high
 *   random_dcache, random_dcache_irq, random_dcache_long
 *                the random programs with the data cache's segments: EN and
 *                INV by MTS, both ports on lines of a few sets of the
 *                cacheable window at 0x5000_0000, device accesses at
 *                0x9000_0000, and refill, write and device errors
 *   random_dcache_compat, random_dcache_irq_compat, random_dcache_long_compat
 *                the same in the mode for programs legal in both builds
 *   fir_fp32     50-tap FP32 FIR over 1,024 samples (needs FPU_EN)
 *   fir_q15      50-tap 16-bit FIR over 1,024 samples
 *   fft256       256-point radix-2 complex FFT in FP32 (needs FPU_EN)
 *
 * Memory use of every program: the pass word at data address 0, program data
 * in 0x0000_1000 to 0x0002_FFFF, and nothing in bank 3 (0x0003_0000 to
 * 0x0003_FFFF), which DMA traffic may use freely. External data lives at
 * 0x4000_0000 (4 KB) and external code at 0x2000_0000; every external byte
 * reads as smg_dpi_ext_word until written. External addresses 0xE000_0000 to
 * 0xEFFF_FFFF (device) and 0x7000_0000 to 0x7FFF_FFFF (cacheable) answer with
 * an AXI error for fetch and data.
 *
 * Lockstep: for every commit record call smg_dpi_rec_begin, then rec_wr for
 * each valid wr entry, rec_acc for each block with a nonzero mask, rec_st for
 * each valid store, then smg_dpi_rec_end. The model compares everything but
 * the values of MFS reads of volatile registers, which it takes from the
 * record. Loads from external addresses are compared as well; set the
 * environment variable SMG_EXT_VOLATILE=1 to take them from the record. A
 * mismatch prints one short case (test, seed, cycle, line PC, instruction
 * words, expected, seen).
 *
 * Debug: pass every completed APB transfer to smg_dpi_dbg_access, call
 * smg_dpi_dbg_reset when dbg_rst_ni falls and smg_dpi_dbg_release when it
 * rises. A halt recorded between the two is accepted and ends at the release,
 * and a step or watchpoint halt still due at the fall may come or not before
 * the release, never after it. The model then predicts halts
 * (request, step, breakpoint, watchpoint, double fault, reset), WATCH faults,
 * PSLVERR and the values read, and applies register, memory and DPC writes
 * made while halted. A breakpoint or watchpoint setting changed while the
 * core runs may or may not meet the next DBG_ALT_RECORDS records, and either
 * outcome is accepted there.
 */

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* int smg_dpi_init(string test, int seed, int fpu_en, int icache_en); 0 ok */
int smg_dpi_init(const char *test, int seed, int fpu_en, int icache_en);

/* void smg_dpi_depths(int hb_rows, int ptcm_rows); the core's HB_ROWS and PTCM_ROWS, 0 for the
   full depth; applies from the next smg_dpi_init. An access to a row that a reduced depth leaves
   out is refused as Memory, Memory depths states (ACCESS, FETCH, PSLVERR). */
void smg_dpi_depths(int hb_rows, int ptcm_rows);

/* void smg_dpi_blocks(int blocks); the core's BLOCKS, 2 or 4; applies from the next smg_dpi_init,
   which refuses any other value. Random programs of a four-block build use blocks Z and W, the
   pair prefix, MOVP and the quarter route. */
void smg_dpi_blocks(int blocks);

/* void smg_dpi_dcache(int en, int sets, int unsigned device_base); the core's DCACHE_EN, DCACHE_SETS
   and DEVICE_BASE; applies from the next smg_dpi_init. Until it is called the model takes the
   core's defaults (1, 256, 0x8000_0000). */
void smg_dpi_dcache(int en, int sets, unsigned int device_base);

/* void smg_dpi_bus(int write, int unsigned addr, int size, longint cycle); a data transfer (ID 1) at
   its AR or AW handshake, with AxSIZE, while the lockstep runs. The model matches these in order
   against the transfers that each record and each debug access of an external word must have
   made: refill reads of 32 bytes, device accesses, and stores. */
void smg_dpi_bus(int write, unsigned int addr, int size, long long cycle);

/* int smg_dpi_bus_left(); transfers seen and matched to nothing (printed) */
int smg_dpi_bus_left(void);

/* int unsigned smg_dpi_boot(); */
unsigned int smg_dpi_boot(void);

/* int unsigned smg_dpi_tcm_word(int unsigned byte_offset); initial program TCM image */
unsigned int smg_dpi_tcm_word(unsigned int byte_offset);

/* int unsigned smg_dpi_dmem_word(int unsigned byte_addr); initial data memory image */
unsigned int smg_dpi_dmem_word(unsigned int byte_addr);

/* void smg_dpi_dma_written(int unsigned byte_addr, int unsigned value); a whole word that DMA wrote
   into the data memory or the program TCM at a time when no line could reach it, so that the
   lines after see it */
void smg_dpi_dma_written(unsigned int byte_addr, unsigned int value);

/* int unsigned smg_dpi_ext_word(int unsigned byte_addr); initial external memory image */
unsigned int smg_dpi_ext_word(unsigned int byte_addr);

/* int smg_dpi_ext_error(int unsigned byte_addr); 1 in the AXI error region */
int smg_dpi_ext_error(unsigned int byte_addr);

/* int unsigned smg_dpi_ext_now(int unsigned byte_addr); external memory word after the lines and
   debug writes checked so far */
unsigned int smg_dpi_ext_now(unsigned int byte_addr);

/* void smg_dpi_rec_begin(longint cycle, int kind, int unsigned pc, int unsigned next_pc, int count,
                          int cause, int detail, int unsigned fault_addr, int irq_src, int irq_level); */
void smg_dpi_rec_begin(long long cycle, int kind, unsigned int pc, unsigned int next_pc, int count, int cause,
                       int detail, unsigned int fault_addr, int irq_src, int irq_level);

/* void smg_dpi_rec_wr(int file, int kbank, int index, int count, bit [255:0] data); */
void smg_dpi_rec_wr(int file, int kbank, int index, int count, const svBitVecVal *data);

/* void smg_dpi_rec_acc(int block, int mask, bit [319:0] data); block 0 to 3 for X, Y, Z, W,
   accumulator i in bits 40i+39:40i */
void smg_dpi_rec_acc(int block, int mask, const svBitVecVal *data);

/* void smg_dpi_rec_st(int port, int unsigned addr, int count, bit [255:0] data, int uncached); */
void smg_dpi_rec_st(int port, unsigned int addr, int count, const svBitVecVal *data, int uncached);

/* int smg_dpi_rec_end(); 0 match, else mismatch (printed) */
int smg_dpi_rec_end(void);

/* int smg_dpi_done(); 1 program ended with the pass word, 2 it ended otherwise */
int smg_dpi_done(void);

/* int smg_dpi_result(string key, output real value); 0 when the key is known
   keys: lines, instrs, mismatches, useful_ops (multiply-adds the kernel needs),
         peak_per_cycle, target (fraction of peak the requirements ask for),
         fir_max_rel_err and fir_bound (FP32: largest |y - exact| / sum |h x|),
         fir_max_err_lsb and fir_exact_mismatches (Q15: error against the exact
         sum in output LSBs, and outputs differing from the integer reference),
         fft_rel_err and fft_bound (|y - dft(x)| / |dft(x)| over all bins),
         fft_exact_mismatches (output words differing from the same algorithm
         in C), samples, x_addr and y_addr (real parts of input and output)
         and imag_offset (imaginary part address minus real part address) */
int smg_dpi_result(const char *key, double *value);

/* int unsigned smg_dpi_recent_access(int k); data address of the k-th latest access, 0 if none */
unsigned int smg_dpi_recent_access(int k);

/* void smg_dpi_dbg_reset(); dbg_rst_ni fell */
void smg_dpi_dbg_reset(void);

/* void smg_dpi_dbg_release(); dbg_rst_ni rose */
void smg_dpi_dbg_release(void);

/* int smg_dpi_dbg_access(int write, int addr, int unsigned wdata, int unsigned rdata, int err,
                          int core_reset, int check); core_reset 0 out of reset, 1 in reset, 2 changing;
   check 0 while the lockstep is off; 0 when the transfer matches the model */
int smg_dpi_dbg_access(int write, int addr, unsigned int wdata, unsigned int rdata, int err, int core_reset,
                       int check);

/* void smg_dpi_dbg_dpc_either(int unsigned pc); a DPC write to pc, made while halted, was cut by a
   debug reset and may still have taken effect; the next record may start at DPC or at pc */
void smg_dpi_dbg_dpc_either(unsigned int pc);

/* Data-memory code. The testbench flips bits by backdoor and passes each flip here; a write of the
   word clears them. The model then predicts data, MEMERR and PSLVERR, and holds the ECCSTAT and
   ECCADDR values read by MFS or the debugger against bounds, since patrol and repairs run on their
   own timing. */

/* int unsigned smg_dpi_ecc_encode(int unsigned data); check bits of a word */
unsigned int smg_dpi_ecc_encode(unsigned int data);

/* void smg_dpi_ecc_flip(int unsigned addr, int bit, int sure); bit 0 to 31 data, 32 to 38 check bits
   0 to 6; sure 0 when an access may meet the word as it changes, so its next CE may go unseen */
void smg_dpi_ecc_flip(unsigned int addr, int bit, int sure);

/* int smg_dpi_ecc_stat_read(output int unsigned value); 1 when the last line read ECCSTAT by MFS, or
   the last debug access read it */
int smg_dpi_ecc_stat_read(unsigned int *value);

/* int smg_dpi_ecc_note(output int quiet, output int cleared); of the last line or debug access, bit 0
   CE and bit 1 UE: the classes it certainly reported (returned), those whose flag was surely clear
   before its events, and those its write of ECCSTAT cleared */
int smg_dpi_ecc_note(int *quiet, int *cleared);

/* longint unsigned smg_dpi_ecc_mask(int unsigned addr); flipped bits as smg_dpi_ecc_flip numbers
   them, bit 63 set when a repair may have cleared a single flip */
unsigned long long smg_dpi_ecc_mask(unsigned int addr);

/* void smg_dpi_ecc_written(int unsigned addr); DMA wrote the whole word */
void smg_dpi_ecc_written(unsigned int addr);

/* int smg_dpi_ecc_view(int unsigned addr, int en, int unsigned value, output int unsigned data,
                        output int unsigned alt, output int syn, output int certain);
   class (0 clean, 1 CE, 2 UE) of a read of the word whose true value is value, the data returned, the
   data a repair that may have happened returns instead, the syndrome, and 0 in certain when a
   repair may have made the word clean */
int smg_dpi_ecc_view(unsigned int addr, int en, unsigned int value, unsigned int *data, unsigned int *alt, int *syn,
                     int *certain);

/* int smg_dpi_ecc_ctl(); ECCCTL as the committed lines left it */
int smg_dpi_ecc_ctl(void);

/* int smg_dpi_ecc_inits(); sweeps started */
int smg_dpi_ecc_inits(void);

/* int smg_dpi_ecc_dma_issue(int ce, int ue); DMA accesses that may report a CE or a UE, issued;
   returns the token for smg_dpi_ecc_dma_done */
int smg_dpi_ecc_dma_issue(int ce, int ue);

/* void smg_dpi_ecc_dma_done(int token, int pend_ce, int pend_ue, int ce, int ce_certain, int ue,
                             int unsigned row); the same accesses answered, with the events they made */
void smg_dpi_ecc_dma_done(int epoch, int pend_ce, int pend_ue, int ce, int ce_certain, int ue, unsigned int row);

/* int smg_dpi_ecc_stat_check(int unsigned value); an ECCSTAT value read elsewhere, 0 when within bounds */
int smg_dpi_ecc_stat_check(unsigned int value);

/* int smg_dpi_ahead_quarter(int lines); runs a copy of the model on for up to lines lines from the
   committed state and returns how many data-memory words quarter loads read into Z or W there.
   Words that an earlier line of that run stored are left out, and the two-block build finds none. */
int smg_dpi_ahead_quarter(int lines);

/* int unsigned smg_dpi_ahead_word(int k); the k-th of those words, in the order first read */
unsigned int smg_dpi_ahead_word(int k);

#ifdef __cplusplus
}
#endif

#endif

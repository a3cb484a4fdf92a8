#ifndef SMG_GEN_H
#define SMG_GEN_H

#include "smg_enc.h"
#include "smg_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* data memory use of generated programs */
#define SMG_RESULT_ADDR 0x00000000u
#define SMG_PASS_WORD 0x600DC0DEu
#define SMG_FAIL_WORD 0xBAD0C0DEu
#define SMG_WIN_LO 0x00001000u
#define SMG_WIN_HI 0x00030000u
#define SMG_DMA_LO 0x00030000u
#define SMG_DMA_HI 0x00040000u

/* external memory use */
#define SMG_EXT_CODE 0x20000000u
#define SMG_EXT_DATA 0x40000000u
#define SMG_EXT_DATA_SIZE 0x00001000u

/* windows of the data-cache programs: six lines in each of eight sets of the cacheable window, most
   accesses in the first two sets, and a device window */
#define SMG_DC_WIN 0x50000000u
#define SMG_DC_WAY_STRIDE (SMG_DCACHE_SETS * SMG_DCACHE_LINE)
#define SMG_DC_WIN_LINES 6
#define SMG_DC_WIN_SETS 8
#define SMG_DEV_WIN 0x90000000u
#define SMG_DEV_WIN_SIZE 0x00001000u

/* program frame in the program TCM */
#define SMG_BOOT_PC 0x00080000u
#define SMG_EVEC_PC 0x00080040u
#define SMG_IVEC_PC 0x00080100u
#define SMG_MAIN_PC 0x00080500u

enum {
  SMG_COV_ALU,
  SMG_COV_SHF,
  SMG_COV_MAC,
  SMG_COV_FP,
  SMG_COV_HFP_HF,
  SMG_COV_HFP_BF,
  SMG_COV_HFP_WIDE,
  SMG_COV_HFP_CMP,
  SMG_COV_HFP_CVT,
  SMG_COV_AGU,
  SMG_COV_LOAD,
  SMG_COV_STORE,
  SMG_COV_DAB,
  SMG_COV_SIMD,
  SMG_COV_IMMX,
  SMG_COV_SEQ,
  SMG_COV_LINE1,
  SMG_COV_LINE2,
  SMG_COV_LINE3,
  SMG_COV_LINE4,
  SMG_COV_DEP0,
  SMG_COV_DEP1,
  SMG_COV_DEP2,
  SMG_COV_DEP3,
  SMG_COV_DEP4,
  SMG_COV_DEP5,
  SMG_COV_ROUTE0,
  SMG_COV_ROUTE5 = SMG_COV_ROUTE0 + 5,
  SMG_COV_MODE0,
  SMG_COV_MODE6 = SMG_COV_MODE0 + 6,
  SMG_COV_N1,
  SMG_COV_N8 = SMG_COV_N1 + 3,
  SMG_COV_LOOP,
  SMG_COV_NEST,
  SMG_COV_BRANCH,
  SMG_COV_CALL,
  SMG_COV_EXTCALL,
  SMG_COV_BACKLOOP,
  SMG_COV_EXT_LD,
  SMG_COV_EXT_ST,
  SMG_COV_SYSREG,
  SMG_COV_IDLE,
  SMG_COV_F_TRAP,
  SMG_COV_F_ILLEGAL,
  SMG_COV_F_MISALIGN,
  SMG_COV_F_ACCESS,
  SMG_COV_F_FP,
  SMG_COV_F_FP_HALF,
  SMG_COV_F_ILLEGAL_HFP,
  SMG_COV_F_AXI,
  SMG_COV_RETRY,
  SMG_COV_PAIR,
  SMG_COV_B4 = SMG_COV_PAIR,
  SMG_COV_PAIR_ALONE,
  SMG_COV_PF1_0,
  SMG_COV_PF3_3 = SMG_COV_PF1_0 + 11,
  SMG_COV_MOVP,
  SMG_COV_QUARTER,
  SMG_COV_LOAD_ZW,
  SMG_COV_STORE_ZW,
  SMG_COV_BR_ZW,
  SMG_COV_F_PAIR_POS,
  SMG_COV_F_PAIR_SECOND,
  SMG_COV_F_PAIR_BITS,
  SMG_COV_F_PAIR_FIELD3,
  SMG_COV_F_PAIR_PAST_END,
  SMG_COV_F_PAIR_STORE2,
  SMG_COV_F_PAIR_BR2,
  SMG_COV_F_PAIR_BR_JK,
  SMG_COV_F_PAIR_QUARTER,
  SMG_COV_F_PAIR_OTHER,
  SMG_COV_EXT_PAIR_LD,
  SMG_COV_EXT_PAIR_ST,
  SMG_COV_EXT_QUARTER,
  SMG_COV_NUM
};

/* points of the data-cache programs, counted apart so that the other programs' lists stay as they are */
enum {
  SMG_DC_COV_SAME_LINE,
  SMG_DC_COV_SAME_SET,
  SMG_DC_COV_TWO_SETS,
  SMG_DC_COV_ONE_PORT,
  SMG_DC_COV_DEVICE,
  SMG_DC_COV_LOAD_STORE,
  SMG_DC_COV_DAB,
  SMG_DC_COV_EN_SET,
  SMG_DC_COV_EN_CLEAR,
  SMG_DC_COV_INV,
  SMG_DC_COV_MTS_IN_LINE,
  SMG_DC_COV_REFILL_WRITE,
  SMG_DC_COV_F_REFILL,
  SMG_DC_COV_F_REFILL_P1,
  SMG_DC_COV_F_WRITE,
  SMG_DC_COV_F_DEVICE,
  SMG_DC_COV_F_TWO_SIDE,
  SMG_DC_COV_NUM
};

typedef struct {
  long cov[SMG_COV_NUM];
  long dc_cov[SMG_DC_COV_NUM];
  int lines;
  int words;
  int sim_lines;
} smg_gen_stats_t;

/* random program into img (program TCM, data memory and external memory); 0 on success. The
   build's BLOCKS is img's (smg_set_blocks). The points from SMG_COV_B4 on count only with four
   blocks, and a two-block program draws nothing for them. */
int smg_gen_random(smg_state_t *img, uint32_t seed, int lines, int fpu_en, int icache_en, int irq,
                   smg_gen_stats_t *st);

/* the two-block program of a seed for either BLOCKS of img, legal in both builds: no PAIR, MOVP or
   quarter load, even as an illegal line, and no MFS of CORE_ID */
int smg_gen_random_compat(smg_state_t *img, uint32_t seed, int lines, int fpu_en, int icache_en, int irq,
                          smg_gen_stats_t *st);

/* the program of smg_gen_random or smg_gen_random_compat with the data cache's segments added: EN and
   INV written at random points, both ports on lines of a few sets, device accesses, and refill,
   write and device errors at fault slots */
int smg_gen_random_dcache(smg_state_t *img, uint32_t seed, int lines, int fpu_en, int icache_en, int irq, int compat,
                          smg_gen_stats_t *st);
const char *smg_gen_dc_cov_name(int i);

/* frame shared with the kernels: boot jump to main, exception handler, interrupt vectors */
void smg_gen_frame(smg_prog_t *p, int main_label);
void smg_gen_end(smg_prog_t *p);
void smg_gen_load(smg_state_t *img, const smg_prog_t *p);
const char *smg_gen_cov_name(int i);

/* kernels */
typedef struct {
  int taps;
  int samples;
  uint32_t x_addr;
  uint32_t h_addr;
  uint32_t y_addr;
  uint32_t imag_offset;
  long useful_ops;
  int peak_per_cycle;
  double target;
} smg_kernel_t;

int smg_fir_fp32_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k);
int smg_fir_q15_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k);
double smg_fir_fp32_check(const smg_state_t *s, const smg_kernel_t *k, double *bound_used);
double smg_fir_q15_check(const smg_state_t *s, const smg_kernel_t *k, int *exact_mismatches);
int smg_fft256_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k);
double smg_fft256_check(const smg_state_t *s, const smg_kernel_t *k, double *bound_used, int *exact_mismatches);

#ifdef __cplusplus
}
#endif

#endif

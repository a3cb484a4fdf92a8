#ifndef KERNELS_B4_H
#define KERNELS_B4_H

#include "smg_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Each kernel of the four-block build measures itself: it reads CYCLE_LO, LINES and its
   operation counter by MFS around every pass and leaves the differences in the info block, which
   the testbench reads from the model's memory once the done mark is stored. The counters are
   volatile, so the values are the core's own. */
#define B4_INFO_ADDR 0x00000C00u
#define B4_MARK_ADDR 0x00000080u
#define B4_MARK_PASS 0xB4000000u
#define B4_MARK_DMA_ON 0xB40D0000u
#define B4_MARK_DONE 0xB4D0B4D0u

/* info words */
enum {
  B4_INFO_KIND,
  B4_INFO_SIZE1,
  B4_INFO_SIZE2,
  B4_INFO_IN1,
  B4_INFO_IN2,
  B4_INFO_OUT,
  B4_INFO_USEFUL,
  B4_INFO_PEAK,
  B4_INFO_PASSES,
  B4_INFO_PASS0
};

/* per pass from B4_INFO_PASS0: cycles, lines, lane operations */
#define B4_INFO_PASS_WORDS 4
#define B4_INFO_WORDS (B4_INFO_PASS0 + 2 * B4_INFO_PASS_WORDS)

enum { B4_KIND_FIR_Q15 = 1, B4_KIND_MATMUL = 2, B4_KIND_FIR_FP32 = 3 };

/* one line of up to three instructions, each with its pair field */
typedef struct {
  uint32_t w[3];
  int pf[3];
  int n;
} b4_line_t;

void b4_add(b4_line_t *l, uint32_t w, int pf);
void b4_emit(smg_prog_t *p, const b4_line_t *l);
void b4_emit_with_loop(smg_prog_t *p, const b4_line_t *l, int num, int count, int end_label);
void b4_info_init(smg_state_t *img, uint32_t kind, uint32_t size1, uint32_t size2, uint32_t in1, uint32_t in2,
                  uint32_t out, uint32_t useful, uint32_t peak, int passes);
void b4_counters_begin(smg_prog_t *p, int ops_sysreg);
void b4_counters_end(smg_prog_t *p, int ops_sysreg, int pass);
void b4_mark(smg_prog_t *p, uint32_t value);
void b4_wait(smg_prog_t *p, int cycles);

/* kernels; passes is 1, or 2 for a run without and then with DMA traffic */
int smg_fir_q15_b4_build(smg_state_t *img, uint32_t seed, int passes);
int smg_fir_fp32_b4_build(smg_state_t *img, uint32_t seed);
int smg_matmul_fp32_b4_build(smg_state_t *img, uint32_t seed);

/* exact checks in C of the outputs in s: mismatching outputs, and the largest error relative to
   the bound of Kernel checks in bound_used (FP32) */
int smg_fir_q15_b4_check(const smg_state_t *s);
int smg_fir_fp32_b4_check(const smg_state_t *s, double *worst, double *bound_used);
int smg_matmul_fp32_b4_check(const smg_state_t *s, double *worst, double *bound_used);

#ifdef __cplusplus
}
#endif

#endif

#ifndef SMG_CASES_H
#define SMG_CASES_H

#include "smg_enc.h"
#include "smg_gen.h"
#include "smg_model.h"

/* data memory words that the testbench reads */
#define MARK_ADDR 0x00000080u
#define RESULT_ADDR 0x00000100u

/* register roles (J28 to J31 belong to the frame, the end and calls) */
#define R_MARK 20
#define R_MARK_PTR 21
#define R_RES_PTR 22
#define R_RES_COUNT 23
#define R_T0 24
#define R_T1 25
#define R_T2 26
#define R_ZERO 27
#define R_IRQ_COUNT 28

#define MAX_HANDLERS 4

typedef struct {
  smg_prog_t *p;
  smg_state_t *img;
  int fpu_en;
  smg_prog_t handler[MAX_HANDLERS];
  int handlers;
} case_t;

/* helpers of smg_cases.c */
smg_prog_t *handler_begin(case_t *c, int src);
void line_const(smg_prog_t *p, int unit, int reg, uint32_t v);
void store_j(smg_prog_t *p, int reg, int ptr, int post_bytes);
void mark(smg_prog_t *p, uint32_t v);
void nops(smg_prog_t *p, int n);
void set_sysreg(smg_prog_t *p, int sysreg, uint32_t v);
void loop_begin(smg_prog_t *p, int num, int count, int end_label);
void irq_setup(smg_prog_t *p, const int *src, const int *prio, int n);
void alu_pair(smg_prog_t *p);
void fault_line(smg_prog_t *p, uint32_t a, uint32_t b);

/* exception, interrupt and debug cases of smg_cases_exc.c */
void case_unc_late_fault(case_t *c);
void case_dbg_halt_l7(case_t *c);
void case_bp_running(case_t *c);

/* IDLE lines and debug resets under halts and steps, in smg_cases_debug.c */
void case_dbg_idle(case_t *c);
void case_dbg_idle_watch(case_t *c);
void case_dbg_rst_step(case_t *c);
void case_dbg_rst_halt_frozen(case_t *c);
void case_dbg_rst_watch(case_t *c);
void case_dbg_rst_apb(case_t *c);

/* timing, counter and DMA-order cases of smg_cases_timing.c */
void case_irq_latency_stores(case_t *c);
void case_branch_delays(case_t *c);
void case_stall_counters(case_t *c);
void case_dma_order(case_t *c);

/* BTB cases of smg_cases_btb.c */
void case_btb_alias4(case_t *c);
void case_btb_seq_target(case_t *c);
void case_btb_alias5(case_t *c);
void case_btb_taken_bubble(case_t *c);
void case_btb_self_block(case_t *c);

/* data-memory code cases of smg_cases_ecc.c */
void case_ecc_load(case_t *c);
void case_ecc_load_store(case_t *c);
void case_ecc_dab(case_t *c);
void case_ecc_dab_flip(case_t *c);
void case_ecc_debug_read(case_t *c);
void case_ecc_debug_write(case_t *c);
void case_ecc_dma(case_t *c);
void case_ecc_en_toggle(case_t *c);
void case_ecc_mfs_after_load(case_t *c);
void case_ecc_init_dab(case_t *c);

/* the data-memory code under four-block loads, in smg_cases_ecc_b4.c */
void case_ecc_pair(case_t *c);

/* loop and fetch cases of smg_cases_loops.c, and its boot program; 1 for a name it does not know */
void case_loop_nest_single(case_t *c);
void case_loop_nest_control(case_t *c);
void case_fetch_past_end(case_t *c);
void case_loop_follow_late(case_t *c);
int smg_loops_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en);

/* half-precision cases of smg_cases_hfp.c */
void case_hfp_fp_exc(case_t *c);
void case_hfp_mixed(case_t *c);
void case_hfp_fcmp(case_t *c);
void case_hfp_bcast(case_t *c);
void case_hfp_illegal(case_t *c);

/* half-precision FIR kernels, built as whole programs; 1 for a name that is not one of them */
int hfp_kernel_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en);
int smg_fir_fp16_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k);
int smg_fir_bf16_build(smg_state_t *img, uint32_t seed, smg_kernel_t *k);

/* the scrub-side cases of the data-memory code; 1 for a name that is not one of them */
int smg_scrub_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en);

/* sweep and branch-prediction cases of smg_cases_flow.c; 1 for a name that is not one of them */
int smg_flow_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en);

/* cases of the four-block build in smg_cases_b4.c, and its kernels under case names */
void case_pair_blocks(case_t *c);
void case_pair_illegal(case_t *c);
void case_pair_two_block(case_t *c);
void case_pair_scoreboard(case_t *c);
void case_pair_compat(case_t *c);
void case_pair_debug(case_t *c);
void case_pair_irq(case_t *c);
void case_pair_uncached(case_t *c);
int smg_b4_kernel_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en);

/* data-cache cases of smg_cases_dcache.c, and its FIR kernel under a case name */
void case_dc_fill_lru(case_t *c);
void case_dc_hit_delay(case_t *c);
void case_dc_two_ports(case_t *c);
void case_dc_store_policy(case_t *c);
void case_dc_inv_refill(case_t *c);
void case_dc_en_traffic(case_t *c);
void case_dc_device(case_t *c);
void case_dc_irq_refill(case_t *c);
void case_dc_halt_refill(case_t *c);
void case_dc_reset_refill(case_t *c);
void case_dc_debug_access(case_t *c);
void case_dc_counters(case_t *c);
void case_dc_miss_latency(case_t *c);
void case_dc_busy_freeze(case_t *c);
void case_dc_en_toggle(case_t *c);
void case_dc_operand_wait(case_t *c);
void case_dc_stale_hit(case_t *c);
void case_dc_stale_freeze(case_t *c);
void case_dc_own_refill(case_t *c);
void case_dc_stale_pair(case_t *c);
void case_dc_stale_two_sets(case_t *c);
void case_dc_stale_set_hits(case_t *c);
void case_dc_errors(case_t *c);
void case_dc_freeze_flow(case_t *c);
void case_dc_freeze_lines(case_t *c);
int smg_dcache_kernel_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en);

/* checks of the half-precision cases, read by the testbench over DPI */
#ifdef __cplusplus
extern "C" {
#endif
int smg_hfp_check_count(void);
unsigned int smg_hfp_check_want(int i);
unsigned int smg_hfp_check_mask(int i);
const char *smg_hfp_check_what(int i);

/* the measurements of the freeze sweep, read by the testbench over DPI */
int smg_dc_sweep_count(void);
unsigned int smg_dc_sweep_line(int i);
unsigned int smg_dc_sweep_prior(int i);
int smg_dc_sweep_reference(int i);
int smg_dc_sweep_present(int i);
int smg_dc_sweep_quiet(int i);
const char *smg_dc_sweep_what(int i);

/* the refills of the own-refill case, read by the testbench over DPI */
int smg_dc_own_count(void);
unsigned int smg_dc_own_pc(int i, int line);
int smg_dc_own_refills(int i, int phase);
unsigned int smg_dc_own_refill_line(int i, int phase, int k);
#ifdef __cplusplus
}
#endif

#endif

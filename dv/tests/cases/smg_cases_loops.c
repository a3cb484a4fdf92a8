#include <string.h>

#include "smg_cases.h"

#define RESULT_EQUAL 1

/* one word per measured case, beside the result triples, for the testbench's table */
#define LABEL_ADDR 0x00000D00u
#define R_LABEL_PTR 18

#define R_CYCLE0 10
#define R_CYCLE1 11
#define R_LINES0 12
#define R_LINES1 13
#define R_CYCLES 14
#define R_LINES 15

enum { NEST_SHARED, NEST_DISTINCT, NEST_TWO_LINES, SINGLE_OUTER, SINGLE_INNER };

typedef struct {
  int kind;
  int width;
  int second;
  int outer;
  int inner;
} loop_shape_t;

static void result_equal(smg_prog_t *p, uint32_t want, int measured) {
  line_const(p, SMG_J, R_T0, RESULT_EQUAL);
  line_const(p, SMG_J, R_T1, want);
  store_j(p, R_T0, R_RES_PTR, 4);
  store_j(p, R_T1, R_RES_PTR, 4);
  store_j(p, measured, R_RES_PTR, 4);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_RES_COUNT, R_RES_COUNT, 1));
}

/* a line of one to four independent instructions, on X, Y, J and K in that order */
static void wide_line(smg_prog_t *p, int words, int tag) {
  uint32_t w[4] = {
      smg_e_alu(SMG_BLK_X, SMG_ADD_W, 48 + (tag & 7), 1, 2, SMG_SZ_1),
      smg_e_alu(SMG_BLK_Y, SMG_XOR, 56 + (tag & 7), 3, 4, SMG_SZ_1),
      smg_e_agui(SMG_J, SMG_A_ADD, 16 + (tag & 1), 16 + (tag & 1), 1),
      smg_e_agui(SMG_K, SMG_A_ADD, 4 + (tag & 3), 4 + (tag & 3), 3),
  };
  smg_line(p, words, w);
}

/* the shape's label: kind, widths, counts, one nibble each */
static uint32_t shape_label(const loop_shape_t *s) {
  return (uint32_t)s->kind << 20 | (uint32_t)s->width << 16 | (uint32_t)s->second << 12 |
         (uint32_t)s->outer << 4 | (uint32_t)s->inner;
}

/* Two MFS reads of CYCLE_LO around two straight lines, the loops and three straight lines. The
   outer LOOP line ends a fetch block, the inner LOOP line fills the next one, and every body
   starts on a block boundary. */
static void loop_shape(smg_prog_t *p, const loop_shape_t *s) {
  int outer_end = smg_new_label(p);
  int inner_end = s->kind == NEST_DISTINCT ? smg_new_label(p) : outer_end;
  int single = s->kind == SINGLE_OUTER || s->kind == SINGLE_INNER;
  int passes = single ? s->outer : s->outer * (1 + s->inner * (s->kind == NEST_TWO_LINES ? 2 : 1) +
                                               (s->kind == NEST_DISTINCT ? 1 : 0));
  uint32_t lines = 5u + (uint32_t)passes + 3u;

  line_const(p, SMG_J, R_T0, shape_label(s));
  store_j(p, R_T0, R_LABEL_PTR, 4);
  while ((smg_here(p) & 15u) != 12u) smg_line1(p, smg_e_nop());
  smg_line1(p, smg_e_mfs(R_CYCLE0, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_mfs(R_LINES0, SMG_SR_LINES));
  wide_line(p, 1, 0);
  wide_line(p, 1, 1);
  if (single) {
    smg_emit_loop(p, s->kind == SINGLE_INNER, 0, s->outer, outer_end);
    smg_endl(p);
    wide_line(p, s->width, 2);
    smg_bind_last(p, outer_end);
  } else {
    smg_emit_loop(p, 0, 0, s->outer, outer_end);
    smg_endl(p);
    smg_emit_loop(p, 1, 0, s->inner, inner_end);
    smg_emit(p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 44, 1, 2, SMG_SZ_1));
    smg_emit(p, smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 45, 1, 2, SMG_SZ_1));
    smg_emit(p, smg_e_agui(SMG_K, SMG_A_ADD, 8, 8, 1));
    smg_endl(p);
    if (s->kind == NEST_TWO_LINES) wide_line(p, s->second, 3);
    wide_line(p, s->width, 2);
    if (s->kind == NEST_DISTINCT) {
      smg_bind_last(p, inner_end);
      wide_line(p, s->second, 5);
    }
    smg_bind_last(p, outer_end);
  }
  wide_line(p, 1, 4);
  wide_line(p, 2, 5);
  wide_line(p, 1, 6);
  smg_line1(p, smg_e_mfs(R_CYCLE1, SMG_SR_CYCLE_LO));
  smg_line1(p, smg_e_mfs(R_LINES1, SMG_SR_LINES));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_CYCLES, R_CYCLE1, R_CYCLE0));
  smg_line1(p, smg_e_agu(SMG_J, SMG_A_SUB, R_LINES, R_LINES1, R_LINES0));
  result_equal(p, lines, R_LINES);
  result_equal(p, lines, R_CYCLES);
}

/* the label pointer, and the J and K registers that the loop lines count in */
static void label_setup(smg_prog_t *p) {
  line_const(p, SMG_J, R_LABEL_PTR, LABEL_ADDR);
  for (int r = 16; r <= 17; r++) smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, r, 0, 0));
  for (int r = 4; r <= 8; r++) smg_line1(p, smg_e_agui(SMG_K, SMG_A_MOV, r, 0, 0));
}

/* the inner body is one line alone in its block: one line of 1 to 4 words that ends both loops,
   or a full line that ends the inner loop with the outer end line in the next block */
void case_loop_nest_single(case_t *c) {
  smg_prog_t *p = c->p;
  label_setup(p);
  for (int outer = 6; outer <= 7; outer++)
    for (int inner = 1; inner <= 4; inner++)
      for (int width = 1; width <= 4; width++) {
        loop_shape_t s = {NEST_SHARED, width, 0, outer, inner};
        loop_shape(p, &s);
      }
  for (int outer = 6; outer <= 7; outer++)
    for (int inner = 1; inner <= 4; inner++)
      for (int second = 1; second <= 4; second += 3) {
        loop_shape_t s = {NEST_DISTINCT, 4, second, outer, inner};
        loop_shape(p, &s);
      }
}

/* the same frame with an inner body of two lines in one block, and single loops */
void case_loop_nest_control(case_t *c) {
  static const int widths[4][2] = {{1, 1}, {2, 2}, {1, 3}, {3, 1}};
  smg_prog_t *p = c->p;
  label_setup(p);
  for (int outer = 6; outer <= 7; outer++)
    for (int inner = 1; inner <= 4; inner++)
      for (int k = 0; k < 4; k++) {
        loop_shape_t s = {NEST_TWO_LINES, widths[k][1], widths[k][0], outer, inner};
        loop_shape(p, &s);
      }
  for (int kind = SINGLE_OUTER; kind <= SINGLE_INNER; kind++)
    for (int count = 6; count <= 7; count++)
      for (int width = 1; width <= 4; width++) {
        loop_shape_t s = {kind, width, 0, count, 0};
        loop_shape(p, &s);
      }
}

/* Words that are not code, placed behind the last line of a program part. LOOP_WORD decodes as a
   LOOP (loop 0, count 221, end offset 0xAC1) and has no end bit. */
#define LOOP_WORD 0x070DDAC1u
#define JUNK_WORDS 12
#define EXT_PAST_END 0x20030000u
#define EXT_ROUTINE_STRIDE 0x100u
#define R_ISLANDS 17
#define R_TARGET 9
#define R_BACK 8

static uint32_t junk_word(uint32_t addr, int i) {
  uint32_t w = (addr + 4u * (uint32_t)i) * 0x9E3779B1u ^ 0x5BD1E995u;
  w ^= w >> 15;
  return w;
}

/* the LOOP word at the at-th word (1 to 4) behind the last end bit, the others without an end
   bit; the program part ends before them, so none may commit */
static void past_end_words(smg_prog_t *p, int at) {
  uint32_t base = smg_here(p);
  for (int i = 1; i <= JUNK_WORDS; i++) smg_emit(p, i == at ? LOOP_WORD : junk_word(base, i));
  p->line_start = p->n;
}

static void island_count(smg_prog_t *p) {
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_ADD, R_ISLANDS, R_ISLANDS, 1));
}

/* the last line of the part at word slot of its fetch block */
static void pad_to_slot(smg_prog_t *p, int slot) {
  while ((smg_here(p) & 15u) != 4u * (uint32_t)slot) smg_line1(p, smg_e_nop());
}

static int ext_routine(case_t *c, int index, int slot, int at, int far_call) {
  smg_prog_t x;
  smg_prog_init(&x, EXT_PAST_END + EXT_ROUTINE_STRIDE * (uint32_t)index);
  island_count(&x);
  pad_to_slot(&x, slot);
  smg_line1(&x, far_call ? smg_e_callr(0, R_BACK) : smg_e_ret());
  past_end_words(&x, at);
  int rc = smg_prog_finish(&x);
  if (rc == 0) smg_gen_load(c->img, &x);
  smg_prog_free(&x);
  return rc;
}

/* A JUMP, a near CALL, a RET, a RET in external code and a far CALL out of external code, each
   the last line of its part and not yet known to the BTB, with the last end bit at each word of
   its block and the LOOP word at each of the four words behind it. */
void case_fetch_past_end(case_t *c) {
  smg_prog_t *p = c->p;
  int index = 0;
  line_const(p, SMG_J, R_ISLANDS, 0);
  for (int slot = 0; slot < 4; slot++)
    for (int at = 1; at <= 4; at++) {
      int next = smg_new_label(p);
      int sub = smg_new_label(p);
      int back = smg_new_label(p);
      int after = smg_new_label(p);

      // a JUMP over the words
      pad_to_slot(p, slot);
      smg_emit_jump(p, next);
      smg_endl(p);
      past_end_words(p, at);
      smg_align16(p);
      smg_bind(p, next);
      island_count(p);

      // a near CALL whose routine goes on at a label of its own, and a routine that returns
      next = smg_new_label(p);
      smg_emit_addr(p, SMG_J, R_BACK, back);
      smg_endl(p);
      pad_to_slot(p, slot);
      smg_emit_call(p, sub);
      smg_endl(p);
      past_end_words(p, at);
      smg_align16(p);
      smg_bind(p, sub);
      island_count(p);
      smg_line1(p, smg_e_jumpr(0, R_BACK));
      smg_align16(p);
      smg_bind(p, back);
      smg_emit_call(p, next);
      smg_endl(p);
      smg_emit_jump(p, after);
      smg_endl(p);
      smg_align16(p);
      smg_bind(p, next);
      island_count(p);
      pad_to_slot(p, slot);
      smg_line1(p, smg_e_ret());
      past_end_words(p, at);
      smg_align16(p);
      smg_bind(p, after);

      // external routines: one returns, one calls back into the program TCM
      for (int far_call = 0; far_call < 2; far_call++) {
        if (ext_routine(c, index, slot, at, far_call)) p->error = 1;
        back = smg_new_label(p);
        smg_emit_addr(p, SMG_J, R_BACK, back);
        smg_endl(p);
        line_const(p, SMG_J, R_TARGET, EXT_PAST_END + EXT_ROUTINE_STRIDE * (uint32_t)index);
        smg_line1(p, smg_e_callr(0, R_TARGET));
        smg_bind(p, back);
        island_count(p);
        index++;
      }
    }
  store_j(p, R_ISLANDS, R_RES_PTR, 0);
}

/* Two LOOPs of loop 1 in cached external code, one routine per shape. The first LOOP line ends at
   word 0 of the block at 0x5A0 and starts in the block before it, so fetch leaves its setup to the
   alignment buffer; its body runs from 0x5A4 to an end line at 0x5B8. The second LOOP is alone in
   the last word of the block at 0x5B0, and its one-line body starts the cache line at 0x5C0, which
   no earlier fetch has touched. The testbench holds back the refill of that line by the shape's
   cycles, so the block waits in F2 while the late setup arrives. As a contrast, the first LOOP
   also stands alone at word 0, where fetch sets it up from its block and refetches behind it. */
#define FOLLOW_BASE 0x40100000u
#define FOLLOW_STRIDE 0x1000u
#define FOLLOW_ENTRY 0x580u
#define FOLLOW_LOOP_END 0x5A0u
#define FOLLOW_BODY_END 0x5B8u
#define FOLLOW_SECOND 0x5BCu
#define FOLLOW_LINE 0x5C0u
#define FOLLOW_PLAN 0x00002000u
#define FOLLOW_SEEN 0x00003000u
#define R_FOLLOW_FIRST 10
#define R_FOLLOW_SECOND 11
#define R_FOLLOW_SEEN 12
#define R_FOLLOW_BODY 16

enum { FOLLOW_LOOP_FIRST, FOLLOW_LOOP_LAST, FOLLOW_LOOP_ALONE };

typedef struct {
  int form;
  int lead;
  int body;
  int first;
  int second;
  int hold;
} follow_shape_t;

/* form, widths of the lines ahead of the first LOOP and of its body, and the two counts */
static uint32_t follow_label(const follow_shape_t *s) {
  return (uint32_t)s->form << 16 | (uint32_t)s->lead << 12 | (uint32_t)s->body << 8 |
         (uint32_t)s->first << 4 | (uint32_t)s->second;
}

/* n of X, Y, K and J in that order; the end line takes the last n, so it always counts */
static void follow_line(smg_prog_t *p, int n, int tag, int end) {
  int count = end ? R_FOLLOW_FIRST : R_FOLLOW_BODY;
  uint32_t w[4] = {
      smg_e_alu(SMG_BLK_X, SMG_ADD_W, 48 + (tag & 7), 1, 2, SMG_SZ_1),
      smg_e_alu(SMG_BLK_Y, SMG_XOR, 56 + (tag & 7), 3, 4, SMG_SZ_1),
      smg_e_agui(SMG_K, SMG_A_ADD, 4 + (tag & 3), 4 + (tag & 3), 3),
      smg_e_agui(SMG_J, SMG_A_ADD, count, count, 1),
  };
  smg_line(p, n, end ? w + 4 - n : w);
}

/* lines of at most width words up to addr */
static void follow_fill(smg_prog_t *p, uint32_t addr, int width, int end_last) {
  int tag = 0;
  while (smg_here(p) < addr) {
    int left = (int)((addr - smg_here(p)) / 4u);
    int n = left < width ? left : width;
    follow_line(p, n, tag++, end_last && n == left);
  }
}

static int follow_routine(case_t *c, uint32_t base, const follow_shape_t *s) {
  smg_prog_t x;
  int first_end, second_end, rc;
  uint32_t second_at;
  smg_prog_init(&x, base + FOLLOW_ENTRY);
  first_end = smg_new_label(&x);
  second_end = smg_new_label(&x);

  follow_fill(&x, base + FOLLOW_LOOP_END - (s->form == FOLLOW_LOOP_ALONE ? 0u : 4u), s->lead, 0);
  if (s->form == FOLLOW_LOOP_FIRST) {
    smg_emit_loop(&x, 1, 0, s->first, first_end);
    smg_emit(&x, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 47, 1, 2, SMG_SZ_1));
  } else if (s->form == FOLLOW_LOOP_LAST) {
    smg_emit(&x, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 47, 1, 2, SMG_SZ_1));
    smg_emit_loop(&x, 1, 0, s->first, first_end);
  } else {
    smg_emit_loop(&x, 1, 0, s->first, first_end);
  }
  smg_endl(&x);
  follow_fill(&x, base + FOLLOW_BODY_END + 4u, s->body, 1);
  smg_bind_last(&x, first_end);
  second_at = smg_here(&x);
  smg_emit_loop(&x, 1, 0, s->second, second_end);
  smg_endl(&x);
  smg_line1(&x, smg_e_agui(SMG_J, SMG_A_ADD, R_FOLLOW_SECOND, R_FOLLOW_SECOND, 1));
  smg_bind_last(&x, second_end);
  smg_line1(&x, smg_e_ret());

  rc = smg_prog_finish(&x);
  if (smg_label_addr(&x, first_end) != base + FOLLOW_BODY_END || second_at != base + FOLLOW_SECOND ||
      smg_label_addr(&x, second_end) != base + FOLLOW_LINE)
    rc = -1;
  if (rc == 0) smg_gen_load(c->img, &x);
  smg_prog_free(&x);
  return rc;
}

/* Each shape is called once from the program TCM and leaves its two pass counts at FOLLOW_SEEN.
   FOLLOW_PLAN holds the shape count, then per shape its label, the address of its body line, the
   refill hold in cycles and the two counts. */
void case_loop_follow_late(case_t *c) {
  static const int counts[3][2] = {{2, 2}, {1, 2}, {2, 3}};
  static const int holds[3] = {0, 3, 8};
  static const int forms[3] = {FOLLOW_LOOP_LAST, FOLLOW_LOOP_FIRST, FOLLOW_LOOP_ALONE};
  smg_prog_t *p = c->p;
  int shapes = 0;
  line_const(p, SMG_J, R_FOLLOW_SEEN, FOLLOW_SEEN);
  smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, R_FOLLOW_BODY, 0, 0));
  for (int r = 4; r <= 7; r++) smg_line1(p, smg_e_agui(SMG_K, SMG_A_MOV, r, 0, 0));
  for (int h = 0; h < 3; h++)
    for (int f = 0; f < 3; f++)
      for (int k = 0; k < 3; k++)
        for (int lead = 1; lead <= 4; lead += 3)
          for (int body = 1; body <= 3; body++) {
            follow_shape_t s = {forms[f], lead, body, counts[k][0], counts[k][1], holds[h]};
            uint32_t base = FOLLOW_BASE + FOLLOW_STRIDE * (uint32_t)shapes;
            uint32_t plan = FOLLOW_PLAN + 4u + 20u * (uint32_t)shapes;
            if (follow_routine(c, base, &s)) p->error = 1;
            smg_wr32(c->img, plan, follow_label(&s));
            smg_wr32(c->img, plan + 4u, base + FOLLOW_LINE);
            smg_wr32(c->img, plan + 8u, (uint32_t)s.hold);
            smg_wr32(c->img, plan + 12u, (uint32_t)s.first);
            smg_wr32(c->img, plan + 16u, (uint32_t)s.second);
            line_const(p, SMG_J, R_TARGET, base + FOLLOW_ENTRY);
            smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, R_FOLLOW_FIRST, 0, 0));
            smg_line1(p, smg_e_agui(SMG_J, SMG_A_MOV, R_FOLLOW_SECOND, 0, 0));
            smg_line1(p, smg_e_callr(0, R_TARGET));
            store_j(p, R_FOLLOW_FIRST, R_FOLLOW_SEEN, 4);
            store_j(p, R_FOLLOW_SECOND, R_FOLLOW_SEEN, 4);
            shapes++;
          }
  smg_wr32(c->img, FOLLOW_PLAN, (uint32_t)shapes);
}

/* A boot of 22 words at 0x00080800, with a loop whose line at 0x00080844 takes breakpoint 0, and
   every other word of the program TCM not code. The testbench loads the program by DMA while the
   core halts on reset. */
#define BOOT_PROGRAM 0x00080800u
#define BOOT_WORDS 22
#define BOOT_LOOP_COUNT 6

int smg_loops_case_build(const char *test, smg_state_t *img, uint32_t seed, int fpu_en, int icache_en) {
  (void)seed;
  if (strcmp(test, "case_fetch_boot")) return 1;
  smg_prog_t p;
  int end = -1;
  smg_reset(img, SMG_BOOT_PC, fpu_en, icache_en);
  for (uint32_t a = 0; a < SMG_DMEM_SIZE; a += 4) smg_wr32(img, a, a * 0x9E3779B1u + 0x7F4A7C15u);
  smg_wr32(img, SMG_RESULT_ADDR, 0);
  for (uint32_t a = SMG_PTCM_BASE; a < SMG_PTCM_BASE + SMG_PTCM_SIZE; a += 4)
    smg_wr32(img, a, junk_word(a, 0));

  smg_prog_init(&p, BOOT_PROGRAM);
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_MOV, 10, 0, 0));
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_MOV, 11, 0, 5));
  smg_emit_const(&p, SMG_K, 2, SMG_PASS_WORD);
  smg_endl(&p);
  smg_line1(&p, smg_e_agui(SMG_K, SMG_A_MOV, 3, 0, (int)SMG_RESULT_ADDR));
  smg_line1(&p, smg_e_movi(SMG_BLK_X, 48, 1, SMG_SZ_1));
  smg_line1(&p, smg_e_movi(SMG_BLK_Y, 49, 2, SMG_SZ_1));
  end = smg_new_label(&p);
  smg_emit_loop(&p, 0, 0, BOOT_LOOP_COUNT, end);
  smg_endl(&p);
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_ADD, 10, 10, 1));
  smg_line2(&p, smg_e_alu(SMG_BLK_X, SMG_ADD_W, 48, 48, 48, SMG_SZ_1),
            smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 49, 49, 49, SMG_SZ_1));
  smg_line1(&p, smg_e_agu(SMG_J, SMG_A_ADD, 11, 11, 10));
  smg_line3(&p, smg_e_alu(SMG_BLK_X, SMG_SUB_W, 50, 48, 48, SMG_SZ_1),
            smg_e_alu(SMG_BLK_Y, SMG_ADD_W, 51, 49, 49, SMG_SZ_1), smg_e_agui(SMG_K, SMG_A_ADD, 4, 3, 2));
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_XOR, 12, 11, 0x155));
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_ADD, 13, 10, 7));
  smg_line1(&p, smg_e_agui(SMG_K, SMG_A_ADD, 5, 4, 1));
  smg_bind_last(&p, end);
  smg_line1(&p, smg_e_st(SMG_K, 1, SMG_RT_K, 5, 3, SMG_AM_OFF, 2));
  smg_line1(&p, smg_e_agui(SMG_J, SMG_A_ADD, 14, 12, 1));
  smg_line1(&p, smg_e_st(SMG_K, 1, SMG_RT_K, 2, 3, SMG_AM_OFF, 0));
  smg_line1(&p, smg_e_jump(0));
  int rc = smg_prog_finish(&p);
  if (p.n != BOOT_WORDS || smg_label_addr(&p, end) != BOOT_PROGRAM + 0x44u) rc = -1;
  smg_gen_load(img, &p);
  smg_prog_free(&p);

  // three words without an end bit behind the JUMP, then LOOP_WORD
  for (int i = 0; i < 3; i++) {
    uint32_t a = BOOT_PROGRAM + 4u * (BOOT_WORDS + (uint32_t)i);
    smg_wr32(img, a, junk_word(a, 0) & 0x7FFFFFFFu);
  }
  smg_wr32(img, BOOT_PROGRAM + 4u * (BOOT_WORDS + 3u), LOOP_WORD);
  return rc;
}

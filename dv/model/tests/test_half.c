#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "smg_model.h"

#define MIN_PER_GROUP 5000

static const char *const format_names[] = {"fp16", "bf16"};

static const char *const op_names[] = {"add", "sub", "mul", "fma", "fms", "fnma", "fnms", "min", "max",
                                       "abs", "neg", "cmp", "from32", "to32", "fmaw", "fmsw"};

enum { NUM_FORMATS = 2, NUM_OPS = sizeof op_names / sizeof op_names[0] };

static int lookup(const char *name, const char *const *names, int count) {
  for (int i = 0; i < count; i++)
    if (strcmp(name, names[i]) == 0) return i;
  return -1;
}

static uint32_t evaluate(int fmt, const char *op, int rm, uint32_t a, uint32_t b, uint32_t c, unsigned *fl) {
  uint16_t ha = (uint16_t)a;
  uint16_t hb = (uint16_t)b;
  uint16_t hc = (uint16_t)c;
  if (!strcmp(op, "add")) return smg_half_add(fmt, ha, hb, rm, fl);
  if (!strcmp(op, "sub")) return smg_half_sub(fmt, ha, hb, rm, fl);
  if (!strcmp(op, "mul")) return smg_half_mul(fmt, ha, hb, rm, fl);
  if (!strcmp(op, "fma")) return smg_half_fma(fmt, ha, hb, hc, rm, fl);
  if (!strcmp(op, "fms")) return smg_half_fms(fmt, ha, hb, hc, rm, fl);
  if (!strcmp(op, "fnma")) return smg_half_fnma(fmt, ha, hb, hc, rm, fl);
  if (!strcmp(op, "fnms")) return smg_half_fnms(fmt, ha, hb, hc, rm, fl);
  if (!strcmp(op, "min")) return smg_half_min(fmt, ha, hb, fl);
  if (!strcmp(op, "max")) return smg_half_max(fmt, ha, hb, fl);
  if (!strcmp(op, "abs")) return smg_half_abs(ha);
  if (!strcmp(op, "neg")) return smg_half_neg(ha);
  if (!strcmp(op, "cmp")) return (uint32_t)smg_half_cmp(fmt, ha, hb, fl);
  if (!strcmp(op, "from32")) return smg_half_from_fp32(fmt, a, rm, fl);
  if (!strcmp(op, "to32")) return smg_half_to_fp32(fmt, ha, fl);
  if (!strcmp(op, "fmaw")) return smg_half_fma_wide(fmt, ha, hb, c, rm, fl);
  return smg_half_fms_wide(fmt, ha, hb, c, rm, fl);
}

int main(int argc, char **argv) {
  int passed = 0;
  int failed = 0;
  int counts[NUM_FORMATS][NUM_OPS] = {{0}};
  int wrong[NUM_FORMATS][NUM_OPS] = {{0}};

  FILE *file = argc > 1 ? fopen(argv[1], "r") : NULL;
  if (!file) {
    printf("half vector file %s does not open\n", argc > 1 ? argv[1] : "(not given)");
    printf("0 passed, 1 failed\n");
    return 1;
  }

  char line[256];
  int line_number = 0;
  while (fgets(line, sizeof line, file)) {
    line_number++;
    if (line[0] == '#' || line[0] == '\n') continue;
    char format_name[8];
    char op[8];
    int rm;
    unsigned a, b, c, expected, expected_flags;
    line[strcspn(line, "\n")] = 0;
    int fields = sscanf(line, "%7s %7s %d %x %x %x %x %x", format_name, op, &rm, &a, &b, &c, &expected,
                        &expected_flags);
    int fmt = lookup(format_name, format_names, NUM_FORMATS);
    int op_index = lookup(op, op_names, NUM_OPS);
    if (fields != 8 || fmt < 0 || op_index < 0 || rm < 0 || rm > SMG_RM_RMM) {
      printf("line %d unparsed: %s\n", line_number, line);
      failed++;
      continue;
    }

    unsigned flags = 0;
    uint32_t got = evaluate(fmt, op, rm, a, b, c, &flags);
    counts[fmt][op_index]++;
    if (got == expected && flags == expected_flags) {
      passed++;
      continue;
    }
    failed++;
    if (wrong[fmt][op_index]++ < 5) printf("mismatch: %s   got %x %02x\n", line, got, flags);
  }
  fclose(file);

  // every group present and large enough
  for (int fmt = 0; fmt < NUM_FORMATS; fmt++) {
    for (int op = 0; op < NUM_OPS; op++) {
      printf("%s %-6s %6d vectors, %d wrong\n", format_names[fmt], op_names[op], counts[fmt][op], wrong[fmt][op]);
      if (counts[fmt][op] < MIN_PER_GROUP) {
        printf("%s %s has fewer than %d vectors\n", format_names[fmt], op_names[op], MIN_PER_GROUP);
        failed++;
      }
    }
  }

  printf("%d passed, %d failed\n", passed, failed);
  return failed || !passed;
}

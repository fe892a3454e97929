// Replays a call trace written with RZ_REF_TRACE: replay_rz_ref <trace> [print limit]
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rz_ref.h"

static int parse_line(const char* text, svBitVecVal* vec) {
  memset(vec, 0, 16 * sizeof(svBitVecVal));
  for (int i = 0; i < 64; i++) {
    unsigned value;
    if (sscanf(text + 2 * i, "%2x", &value) != 1) return 0;
    vec[i / 4] |= (svBitVecVal)value << (8 * (i % 4));
  }
  return 1;
}

int main(int argc, char** argv) {
  if (argc < 2) {
    fprintf(stderr, "usage: %s <trace> [print limit]\n", argv[0]);
    return 2;
  }
  FILE* file = fopen(argv[1], "r");
  if (!file) {
    fprintf(stderr, "replay: cannot open %s\n", argv[1]);
    return 2;
  }
  int limit = argc > 2 ? atoi(argv[2]) : -1;

  static char text[1024];
  char kind[16], data[160];
  long number = 0, findings = 0;
  int finals = 0;
  while (fgets(text, sizeof(text), file)) {
    number++;
    svBitVecVal vec[16];
    int cu, wf, tag, op, amo, size64, order, scope, err, banks, value;
    unsigned long long addr, mask, operand, compare;
    long long cycle;
    int ok = sscanf(text, "%15s", kind) == 1;

    if (ok && !strcmp(kind, "init")) {
      ok = sscanf(text, "%*s %d %d", &cu, &banks) == 2;
      if (ok) rz_ref_init(cu, banks);
      if (ok && limit >= 0) rz_ref_set_print_limit(limit);
    } else if (ok && !strcmp(kind, "limit")) {
      ok = sscanf(text, "%*s %d", &value) == 1;
      if (ok) rz_ref_set_print_limit(limit >= 0 ? limit : value);
    } else if (ok && !strcmp(kind, "mem")) {
      ok = sscanf(text, "%*s %llx %128s", &addr, data) == 2 && parse_line(data, vec);
      if (ok) rz_ref_mem_init((long long)addr, vec);
    } else if (ok && !strcmp(kind, "poison")) {
      ok = sscanf(text, "%*s %llx", &addr) == 1;
      if (ok) rz_ref_poison_line((long long)addr);
    } else if (ok && !strcmp(kind, "unpoison")) {
      ok = sscanf(text, "%*s %llx", &addr) == 1;
      if (ok) rz_ref_unpoison_line((long long)addr);
    } else if (ok && !strcmp(kind, "issue")) {
      ok = sscanf(text, "%*s %d %d %d %d %llx %llx %128s %d %d %llx %llx %d %d %lld", &cu, &wf, &tag, &op, &addr,
                  &mask, data, &amo, &size64, &operand, &compare, &order, &scope, &cycle) == 14 &&
           parse_line(data, vec);
      svBitVecVal mask_vec[2] = {(svBitVecVal)mask, (svBitVecVal)(mask >> 32)};
      if (ok)
        findings += rz_ref_issue(cu, wf, tag, op, (long long)addr, mask_vec, vec, amo, size64, (long long)operand,
                                 (long long)compare, order, scope, cycle);
    } else if (ok && !strcmp(kind, "complete")) {
      ok = sscanf(text, "%*s %d %d %128s %d %lld", &cu, &tag, data, &err, &cycle) == 5 && parse_line(data, vec);
      if (ok) findings += rz_ref_complete(cu, tag, vec, err, cycle);
    } else if (ok && !strcmp(kind, "final")) {
      ok = sscanf(text, "%*s %lld", &cycle) == 1;
      if (ok) findings += rz_ref_final(cycle);
      finals++;
    } else if (ok && !strcmp(kind, "check")) {
      ok = sscanf(text, "%*s %llx %128s %lld", &addr, data, &cycle) == 3 && parse_line(data, vec);
      if (ok) findings += rz_ref_check_line((long long)addr, vec, cycle);
    } else {
      ok = 0;
    }
    if (!ok) {
      fprintf(stderr, "replay: %s:%ld: cannot parse: %s", argv[1], number, text);
      return 2;
    }
  }
  fclose(file);

  rz_ref_report();
  if (!finals) {
    printf("replay: the trace has no final call, so it is incomplete\n");
    return 2;
  }
  printf("replay: %ld lines, %ld findings returned\n", number, findings);
  return findings || rz_ref_errors() ? 1 : 0;
}

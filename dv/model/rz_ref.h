// Rizhao-SCC reference model, DPI-C entry points
#ifndef RZ_REF_H
#define RZ_REF_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Setup
void rz_ref_init(int num_cu, int num_banks);
void rz_ref_mem_init(long long line_addr, const svBitVecVal* line512);
void rz_ref_poison_line(long long line_addr);
void rz_ref_unpoison_line(long long line_addr);

// Traffic
int rz_ref_issue(int cu, int wf, int tag, int op, long long addr,
                 const svBitVecVal* mask64, const svBitVecVal* data512,
                 int amo, int size64, long long operand, long long compare,
                 int order, int scope, long long cycle);
int rz_ref_complete(int cu, int tag, const svBitVecVal* data512, int err,
                    long long cycle);

// End of test
int rz_ref_final(long long cycle);
int rz_ref_check_line(long long line_addr, const svBitVecVal* line512,
                      long long cycle);
int rz_ref_word_value(long long addr, int size64, long long* value);

// Results
int rz_ref_errors(void);
int rz_ref_rule_errors(int rule);
void rz_ref_report(void);
void rz_ref_set_print_limit(int limit);

#ifdef __cplusplus
}
#endif

#endif

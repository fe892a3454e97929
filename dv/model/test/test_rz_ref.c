// Unit tests of the reference model on hand-made and generated histories
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rz_ref.h"

enum { LOAD, STORE, ATOMIC, FENCE };
enum { A_LOAD, A_STORE, A_ADD, A_SMIN, A_SMAX, A_UMIN, A_UMAX, A_XCHG, A_CAS };
enum { RLX, ACQ, REL, ACQ_REL };
enum { WG, AGENT, SYSTEM };

// Expected outcome of a case
enum { MUST_PASS = -1, FLAG_ERR = 0, FLAG_RULE1 = 1, FLAG_RULE2 = 2, FLAG_RULE3 = 3, FLAG_USAGE = 4 };

#define ALL ~0ULL
#define DATA_A 0x1000ULL
#define DATA_B 0x1040ULL
#define FLAG 0x2000ULL
#define FLAG2 0x2008ULL
#define COUNTER 0x2010ULL

static long long now;
static long returned;
static int case_failures;

static void expect(int condition, const char* what) {
  if (condition) return;
  printf("  %s\n", what);
  case_failures++;
}

// ---------------------------------------------------------------------------
// Request and response helpers

static void pack_bytes(svBitVecVal* vec, const uint8_t* bytes) {
  for (int i = 0; i < 16; i++)
    vec[i] = (uint32_t)bytes[4 * i] | (uint32_t)bytes[4 * i + 1] << 8 | (uint32_t)bytes[4 * i + 2] << 16 |
             (uint32_t)bytes[4 * i + 3] << 24;
}

static void pack_word(svBitVecVal* vec, uint64_t value) {
  memset(vec, 0, 16 * sizeof(svBitVecVal));
  vec[0] = (uint32_t)value;
  vec[1] = (uint32_t)(value >> 32);
}

static void issue(int cu, int wf, int tag, int op, uint64_t addr, uint64_t mask, const uint8_t* data, int amo,
                  int size64, uint64_t operand, uint64_t compare, int order, int scope) {
  svBitVecVal mask_vec[2] = {(uint32_t)mask, (uint32_t)(mask >> 32)};
  svBitVecVal data_vec[16];
  uint8_t zero[64] = {0};
  pack_bytes(data_vec, data ? data : zero);
  returned += rz_ref_issue(cu, wf, tag, op, (long long)addr, mask_vec, data_vec, amo, size64, (long long)operand,
                           (long long)compare, order, scope, ++now);
}

static void load(int cu, int wf, int tag, uint64_t addr, uint64_t mask) {
  issue(cu, wf, tag, LOAD, addr, mask, NULL, 0, 0, 0, 0, RLX, WG);
}

static void store(int cu, int wf, int tag, uint64_t addr, uint64_t mask, uint8_t value) {
  uint8_t data[64];
  memset(data, value, sizeof(data));
  issue(cu, wf, tag, STORE, addr, mask, data, 0, 0, 0, 0, RLX, WG);
}

static void atomic(int cu, int wf, int tag, uint64_t addr, int amo, int size64, uint64_t operand, uint64_t compare,
                   int order, int scope) {
  issue(cu, wf, tag, ATOMIC, addr, 0, NULL, amo, size64, operand, compare, order, scope);
}

static void fence(int cu, int wf, int tag, int order, int scope) {
  issue(cu, wf, tag, FENCE, 0, 0, NULL, 0, 0, 0, 0, order, scope);
}

static void answer_bytes(int cu, int tag, const uint8_t* bytes, int err) {
  svBitVecVal vec[16];
  pack_bytes(vec, bytes);
  returned += rz_ref_complete(cu, tag, vec, err, ++now);
}

static void answer(int cu, int tag, uint8_t value) {
  uint8_t bytes[64];
  memset(bytes, value, sizeof(bytes));
  answer_bytes(cu, tag, bytes, 0);
}

static void answer_word(int cu, int tag, uint64_t value) {
  svBitVecVal vec[16];
  pack_word(vec, value);
  returned += rz_ref_complete(cu, tag, vec, 0, ++now);
}

static void answer_err(int cu, int tag) {
  svBitVecVal vec[16] = {0};
  returned += rz_ref_complete(cu, tag, vec, 1, ++now);
}

static void mem_init_word(uint64_t addr, uint64_t value, int bytes) {
  uint8_t line[64] = {0};
  for (int k = 0; k < bytes; k++) line[(addr & 63) + (uint64_t)k] = (uint8_t)(value >> (8 * k));
  svBitVecVal vec[16];
  pack_bytes(vec, line);
  rz_ref_mem_init((long long)(addr & ~63ULL), vec);
}

static uint64_t word_bytes(uint64_t addr, int bytes) { return ((bytes == 8 ? 0xffULL : 0xfULL) << (addr & 63)); }

// Message passing from cu0 to cu1 through FLAG with the given scope
static void publish(int scope) {
  store(0, 0, 1, DATA_A, ALL, 0x11);
  answer(0, 1, 0);
  atomic(0, 0, 2, FLAG, A_STORE, 1, 1, 0, REL, scope);
  answer_word(0, 2, 0);
}

// ---------------------------------------------------------------------------
// Histories that must be flagged

static void stale_load_after_acquire(void) {
  publish(AGENT);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, ACQ, AGENT);
  answer_word(1, 1, 1);
  load(1, 0, 2, DATA_A, ALL);
  answer(1, 2, 0x00);
}

static void stale_load_after_wg_acquire_across_cus(void) {
  publish(WG);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, ACQ, WG);
  answer_word(1, 1, 1);
  load(1, 0, 2, DATA_A, 0xff);
  answer(1, 2, 0x00);
}

static void stale_load_after_fences(void) {
  store(0, 0, 1, DATA_A, ALL, 0x11);
  answer(0, 1, 0);
  fence(0, 0, 2, REL, AGENT);
  answer(0, 2, 0);
  atomic(0, 0, 3, FLAG, A_STORE, 1, 1, 0, RLX, AGENT);
  answer_word(0, 3, 0);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, RLX, AGENT);
  answer_word(1, 1, 1);
  fence(1, 0, 2, ACQ, AGENT);
  answer(1, 2, 0);
  load(1, 0, 3, DATA_A, ALL);
  answer(1, 3, 0x00);
}

static void stale_load_through_release_sequence(void) {
  publish(AGENT);
  atomic(2, 0, 1, FLAG, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(2, 1, 1);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, ACQ, AGENT);
  answer_word(1, 1, 2);
  load(1, 0, 2, DATA_A, ALL);
  answer(1, 2, 0x00);
}

static void stale_load_transitive(void) {
  publish(WG);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, ACQ, WG);
  answer_word(1, 1, 1);
  atomic(1, 0, 2, FLAG2, A_XCHG, 1, 7, 0, REL, AGENT);
  answer_word(1, 2, 0);
  atomic(2, 5, 1, FLAG2, A_CAS, 1, 8, 7, ACQ, SYSTEM);
  answer_word(2, 1, 7);
  load(2, 5, 2, DATA_A, 1ULL << 9);
  answer(2, 2, 0x00);
}

static void stale_load_in_program_order(void) {
  store(0, 0, 1, DATA_A, ALL, 0x22);
  answer(0, 1, 0);
  load(0, 0, 2, DATA_A, 0xf0);
  answer(0, 2, 0x00);
}

static void stale_load_same_cu_other_wavefront(void) {
  store(0, 0, 1, DATA_A, ALL, 0x22);
  answer(0, 1, 0);
  load(0, 3, 2, DATA_A, 0xf0);
  answer(0, 2, 0x00);
}

static void lost_atomic_update(void) {
  atomic(0, 0, 1, COUNTER, A_ADD, 1, 1, 0, RLX, AGENT);
  atomic(1, 0, 1, COUNTER, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(0, 1, 0);
  answer_word(1, 1, 0);
}

static void lost_update_in_lock(void) {
  atomic(0, 0, 1, FLAG, A_CAS, 1, 1, 0, ACQ, AGENT);
  answer_word(0, 1, 0);
  atomic(1, 0, 1, FLAG, A_CAS, 1, 1, 0, ACQ, AGENT);
  answer_word(1, 1, 0);
  atomic(0, 0, 2, FLAG, A_STORE, 1, 0, 0, REL, AGENT);
  answer_word(0, 2, 1);
  atomic(1, 0, 2, FLAG, A_STORE, 1, 0, 0, REL, AGENT);
  answer_word(1, 2, 0);
}

static void wrong_cas_result(void) {
  mem_init_word(FLAG, 5, 8);
  atomic(0, 0, 1, FLAG, A_CAS, 1, 9, 5, RLX, AGENT);
  answer_word(0, 1, 5);
  atomic(0, 0, 2, FLAG, A_LOAD, 1, 0, 0, RLX, AGENT);
  answer_word(0, 2, 5);
}

static void cas_returns_foreign_value(void) {
  mem_init_word(FLAG, 5, 8);
  atomic(0, 0, 1, FLAG, A_CAS, 1, 9, 5, RLX, AGENT);
  answer_word(0, 1, 7);
}

static void smin_compared_unsigned(void) {
  mem_init_word(COUNTER, 5, 4);
  atomic(0, 0, 1, COUNTER, A_SMIN, 0, 0xffffffffULL, 0, RLX, AGENT);
  answer_word(0, 1, 5);
  atomic(0, 0, 2, COUNTER, A_LOAD, 0, 0, 0, RLX, AGENT);
  answer_word(0, 2, 5);
}

static void add_carry_into_next_word(void) {
  mem_init_word(COUNTER, 0xffffffffULL, 4);
  atomic(0, 0, 1, COUNTER, A_ADD, 0, 1, 0, RLX, AGENT);
  answer_word(0, 1, 0xffffffffULL);
  atomic(0, 0, 2, COUNTER + 4, A_LOAD, 0, 0, 0, RLX, AGENT);
  answer_word(0, 2, 1);
}

static void atomic_not_zero_extended(void) {
  mem_init_word(COUNTER, 5, 4);
  atomic(0, 0, 1, COUNTER, A_LOAD, 0, 0, 0, RLX, AGENT);
  answer_word(0, 1, 0x100000005ULL);
}

static void duplicate_response(void) {
  load(0, 0, 1, DATA_A, ALL);
  answer(0, 1, 0);
  answer(0, 1, 0);
}

static void missing_response(void) {
  load(0, 0, 1, DATA_A, ALL);
  store(0, 0, 2, DATA_B, ALL, 3);
  answer(0, 1, 0);
}

static void response_for_unknown_tag(void) { answer(3, 0x42, 0); }

static void unexpected_err_on_load(void) {
  load(0, 0, 1, DATA_A, ALL);
  answer_err(0, 1);
}

static void err_on_store_to_poisoned_line(void) {
  rz_ref_poison_line((long long)DATA_A);
  store(0, 0, 1, DATA_A, ALL, 3);
  answer_err(0, 1);
}

static void unexpected_err_on_atomic(void) {
  atomic(0, 0, 1, COUNTER, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_err(0, 1);
}

static void misaligned_atomic_without_err(void) {
  atomic(0, 0, 1, COUNTER + 4, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(0, 1, 0);
}

static void unknown_opcode_without_err(void) {
  atomic(0, 0, 1, COUNTER, 9, 1, 1, 0, RLX, AGENT);
  answer_word(0, 1, 0);
}

static void tag_reused_while_outstanding(void) {
  load(0, 0, 1, DATA_A, ALL);
  load(0, 1, 1, DATA_B, ALL);
  answer(0, 1, 0);
}

static void deferred_load_wrong_value(void) {
  atomic(0, 0, 1, COUNTER, A_ADD, 1, 5, 0, RLX, AGENT);
  load(1, 0, 1, COUNTER, word_bytes(COUNTER, 8));
  answer(1, 1, 0x07);
  answer_word(0, 1, 0);
}

static void final_memory_wrong(void) {
  atomic(0, 0, 1, COUNTER, A_ADD, 1, 5, 0, RLX, AGENT);
  atomic(1, 0, 1, COUNTER, A_ADD, 1, 3, 0, RLX, AGENT);
  answer_word(1, 1, 0);
  answer_word(0, 1, 3);
  uint8_t line[64] = {0};
  line[COUNTER & 63] = 5;
  svBitVecVal vec[16];
  pack_bytes(vec, line);
  returned += rz_ref_check_line((long long)(COUNTER & ~63ULL), vec, ++now);
}

static void final_memory_stale_byte(void) {
  store(0, 0, 1, DATA_A, 0xf, 0x11);
  answer(0, 1, 0);
  store(0, 0, 2, DATA_A, 0x3, 0x22);
  answer(0, 2, 0);
  uint8_t line[64] = {0x11, 0x22, 0x11, 0x11};
  svBitVecVal vec[16];
  pack_bytes(vec, line);
  returned += rz_ref_check_line((long long)DATA_A, vec, ++now);
}

static void release_with_requests_outstanding(void) {
  load(0, 0, 1, DATA_A, ALL);
  atomic(0, 0, 2, FLAG, A_STORE, 1, 1, 0, REL, AGENT);
  answer(0, 1, 0);
  answer_word(0, 2, 0);
}

// ---------------------------------------------------------------------------
// Histories that must pass

static void racy_plain_stores(void) {
  store(0, 0, 1, DATA_A, ALL, 0x11);
  store(1, 0, 1, DATA_A, ALL, 0x22);
  answer(1, 1, 0);
  answer(0, 1, 0);
  load(2, 0, 1, DATA_A, ALL);
  answer(2, 1, 0x22);
  load(2, 0, 2, DATA_A, ALL);
  answer(2, 2, 0x11);
  load(2, 0, 3, DATA_A, ALL);
  answer(2, 3, 0x00);
}

static void stale_load_without_sync(void) {
  store(0, 0, 1, DATA_A, ALL, 0x11);
  answer(0, 1, 0);
  load(1, 0, 1, DATA_A, ALL);
  answer(1, 1, 0x00);
  atomic(1, 0, 2, FLAG, A_LOAD, 1, 0, 0, RLX, AGENT);
  answer_word(1, 2, 0);
  load(1, 0, 3, DATA_A, ALL);
  answer(1, 3, 0x00);
}

static void out_of_order_responses(void) {
  load(0, 0, 1, DATA_A, ALL);
  store(0, 0, 2, DATA_B, 0xff, 0x44);
  load(0, 1, 3, DATA_B, 0xff);
  atomic(0, 2, 4, COUNTER, A_ADD, 1, 2, 0, RLX, AGENT);
  answer(0, 3, 0x44);
  answer_word(0, 4, 0);
  answer(0, 1, 0x00);
  answer(0, 2, 0);
  load(0, 0, 1, DATA_B, 0xff);
  answer(0, 1, 0x44);
}

static void message_passing(void) {
  publish(WG);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, ACQ, WG);
  answer_word(1, 1, 0);
  load(1, 0, 2, DATA_A, ALL);
  answer(1, 2, 0x00);
  atomic(1, 0, 3, FLAG, A_LOAD, 1, 0, 0, ACQ, WG);
  answer_word(1, 3, 1);
  load(1, 0, 4, DATA_A, ALL);
  answer(1, 4, 0x11);
}

static void same_cu_store_visibility(void) {
  store(0, 0, 1, DATA_A, ALL, 0x22);
  load(0, 1, 2, DATA_A, ALL);
  answer(0, 2, 0x00);
  answer(0, 1, 0);
  load(0, 1, 3, DATA_A, ALL);
  answer(0, 3, 0x22);
}

static void aba_atomic_order(void) {
  atomic(0, 0, 1, FLAG, A_XCHG, 1, 1, 0, RLX, AGENT);
  atomic(1, 0, 1, FLAG, A_XCHG, 1, 0, 0, RLX, AGENT);
  atomic(2, 0, 1, FLAG, A_XCHG, 1, 2, 0, RLX, AGENT);
  answer_word(2, 1, 0);
  answer_word(0, 1, 0);
  answer_word(1, 1, 1);
  long long value = -1;
  expect(rz_ref_word_value((long long)FLAG, 1, &value) && value == 2, "final word value is not 2");
}

static void spin_lock(void) {
  uint8_t value = 0;
  int tag = 1;
  for (int round = 0; round < 6; round++) {
    int cu = round % 3;
    int other = (round + 1) % 3;
    atomic(other, 0, tag, FLAG, A_CAS, 1, 1, 0, ACQ, WG);
    atomic(cu, 0, tag + 1, FLAG, A_CAS, 1, 1, 0, ACQ, WG);
    answer_word(cu, tag + 1, 0);
    answer_word(other, tag, 1);
    load(cu, 0, tag + 2, DATA_A, 1);
    answer(cu, tag + 2, value);
    value++;
    store(cu, 0, tag + 3, DATA_A, 1, value);
    answer(cu, tag + 3, 0);
    atomic(cu, 0, tag + 4, FLAG, A_STORE, 1, 0, 0, REL, WG);
    answer_word(cu, tag + 4, 1);
    tag += 5;
  }
}

static void counter_many_adds(void) {
  int order[16] = {5, 2, 11, 0, 15, 7, 9, 1, 14, 3, 12, 6, 10, 4, 13, 8};
  for (int cu = 0; cu < 16; cu++) atomic(cu, cu % 4, 7, COUNTER, A_ADD, 1, (uint64_t)cu + 1, 0, ACQ_REL, AGENT);
  uint64_t sum = 0;
  for (int i = 0; i < 16; i++) {
    answer_word(order[i], 7, sum);
    sum += (uint64_t)order[i] + 1;
  }
  long long value = 0;
  expect(rz_ref_word_value((long long)COUNTER, 1, &value) && (uint64_t)value == sum,
         "final counter value is not the sum of the operands");
  uint8_t line[64] = {0};
  for (int k = 0; k < 8; k++) line[(COUNTER & 63) + (uint64_t)k] = (uint8_t)(sum >> (8 * k));
  svBitVecVal vec[16];
  pack_bytes(vec, line);
  returned += rz_ref_check_line((long long)(COUNTER & ~63ULL), vec, ++now);
}

static void acquire_then_load_flag(uint8_t low_byte) {
  publish(AGENT);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, ACQ, AGENT);
  answer_word(1, 1, 1);
  uint8_t bytes[64] = {0};
  bytes[FLAG & 63] = low_byte;
  load(1, 0, 2, FLAG, word_bytes(FLAG, 8));
  answer_bytes(1, 2, bytes, 0);
}

static void plain_load_of_atomic_word(void) { acquire_then_load_flag(1); }

static void plain_load_of_atomic_word_stale(void) { acquire_then_load_flag(0); }

static void plain_load_sees_atomic_in_flight(void) {
  atomic(0, 0, 1, COUNTER, A_ADD, 1, 5, 0, RLX, AGENT);
  load(1, 0, 1, COUNTER, 1ULL << (COUNTER & 63));
  answer(1, 1, 0x05);
  load(1, 0, 2, COUNTER, 1ULL << (COUNTER & 63));
  answer(1, 2, 0x00);
  answer_word(0, 1, 0);
}

static void fence_message_passing(void) {
  store(0, 0, 1, DATA_A, ALL, 0x11);
  answer(0, 1, 0);
  fence(0, 0, 2, REL, AGENT);
  answer(0, 2, 0);
  atomic(0, 0, 3, FLAG, A_STORE, 1, 1, 0, RLX, AGENT);
  answer_word(0, 3, 0);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, RLX, AGENT);
  answer_word(1, 1, 1);
  load(1, 0, 2, DATA_A, ALL);
  answer(1, 2, 0x00);
  fence(1, 0, 3, ACQ, AGENT);
  answer(1, 3, 0);
  load(1, 0, 4, DATA_A, ALL);
  answer(1, 4, 0x11);
}

static void store_after_release_fence_not_covered(void) {
  fence(0, 0, 1, REL, SYSTEM);
  answer(0, 1, 0);
  store(0, 0, 2, DATA_B, ALL, 0x33);
  answer(0, 2, 0);
  atomic(0, 0, 3, FLAG, A_STORE, 1, 1, 0, RLX, AGENT);
  answer_word(0, 3, 0);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, ACQ, AGENT);
  answer_word(1, 1, 1);
  load(1, 0, 2, DATA_B, ALL);
  answer(1, 2, 0x00);
}

static void relaxed_store_breaks_release_sequence(void) {
  publish(AGENT);
  atomic(2, 0, 1, FLAG, A_STORE, 1, 2, 0, RLX, AGENT);
  answer_word(2, 1, 1);
  atomic(1, 0, 1, FLAG, A_LOAD, 1, 0, 0, ACQ, AGENT);
  answer_word(1, 1, 2);
  load(1, 0, 2, DATA_A, ALL);
  answer(1, 2, 0x00);
}

static void errors_on_poisoned_line(void) {
  rz_ref_poison_line((long long)(COUNTER & ~63ULL));
  load(0, 0, 1, COUNTER, ALL);
  answer_err(0, 1);
  atomic(0, 0, 2, COUNTER, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_err(0, 2);
  store(0, 0, 3, COUNTER + 32, 0xff00000000ULL, 0x5a);
  answer(0, 3, 0);
  atomic(0, 0, 4, COUNTER, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(0, 4, 0);
  atomic(0, 0, 5, COUNTER, A_LOAD, 1, 0, 0, RLX, AGENT);
  answer_word(0, 5, 1);
}

static void bad_atomics_with_err(void) {
  atomic(0, 0, 1, COUNTER + 4, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_err(0, 1);
  atomic(0, 0, 2, COUNTER + 2, A_XCHG, 0, 1, 0, RLX, AGENT);
  answer_err(0, 2);
  atomic(0, 0, 3, COUNTER, 12, 1, 1, 0, RLX, AGENT);
  answer_err(0, 3);
  atomic(0, 0, 4, COUNTER, A_LOAD, 1, 0, 0, RLX, AGENT);
  answer_word(0, 4, 0);
}

static void store_and_fence_data_ignored(void) {
  store(0, 0, 1, DATA_A, ALL, 0x11);
  answer(0, 1, 0xab);
  fence(0, 0, 2, ACQ_REL, SYSTEM);
  answer(0, 2, 0xcd);
  load(0, 0, 3, DATA_A, 0x1);
  answer(0, 3, 0x11);
}

static void atomic_semantics(void) {
  struct {
    int amo, size64;
    uint64_t operand, compare, old;
  } steps[] = {
      {A_ADD, 0, 2, 0, 0xfffffffeULL},       // wraps to 0
      {A_ADD, 0, 0xffffffffULL, 0, 0},       // 0 - 1
      {A_SMIN, 0, 5, 0, 0xffffffffULL},      // -1 stays
      {A_SMAX, 0, 5, 0, 0xffffffffULL},      // becomes 5
      {A_UMAX, 0, 0x80000000ULL, 0, 5},      // becomes 0x80000000
      {A_SMIN, 0, 3, 0, 0x80000000ULL},      // negative stays
      {A_UMIN, 0, 3, 0, 0x80000000ULL},      // becomes 3
      {A_XCHG, 0, 0x1234, 0, 3},             // becomes 0x1234
      {A_CAS, 0, 0x99, 0x1235, 0x1234},      // compare fails
      {A_CAS, 0, 0x99, 0x1234, 0x1234},      // compare matches
      {A_STORE, 0, 0x77, 0, 0x99},           // becomes 0x77
      {A_LOAD, 0, 0, 0, 0x77},
  };
  mem_init_word(COUNTER, 0xfffffffeULL, 4);
  for (int i = 0; i < (int)(sizeof(steps) / sizeof(steps[0])); i++) {
    atomic(0, 0, i, COUNTER, steps[i].amo, steps[i].size64, steps[i].operand, steps[i].compare, RLX, AGENT);
    answer_word(0, i, steps[i].old);
  }

  // 8-byte signed compare
  atomic(0, 0, 20, FLAG, A_SMIN, 1, 0x8000000000000000ULL, 0, RLX, AGENT);
  answer_word(0, 20, 0);
  atomic(0, 0, 21, FLAG, A_UMIN, 1, 7, 0, RLX, AGENT);
  answer_word(0, 21, 0x8000000000000000ULL);
  atomic(0, 0, 22, FLAG, A_LOAD, 1, 0, 0, RLX, AGENT);
  answer_word(0, 22, 7);
}

// cu0 adds 3 with release, cu1 adds 4 with acquire after it, then cu1
// reads the low byte of the counter with a plain load
static void counter_then_plain_load(uint8_t low_byte) {
  atomic(0, 0, 1, COUNTER, A_ADD, 1, 3, 0, ACQ_REL, AGENT);
  answer_word(0, 1, 0);
  atomic(1, 0, 1, COUNTER, A_ADD, 1, 4, 0, ACQ_REL, AGENT);
  answer_word(1, 1, 3);
  uint8_t bytes[64] = {0};
  bytes[COUNTER & 63] = low_byte;
  load(1, 0, 2, COUNTER, 1ULL << (COUNTER & 63));
  answer_bytes(1, 2, bytes, 0);
}

static void counter_seen_by_plain_load(void) { counter_then_plain_load(7); }

static void counter_stale_plain_load(void) { counter_then_plain_load(3); }

// ---------------------------------------------------------------------------
// Mixed blocks: atomics of both sizes and plain stores on the same bytes

#define BLOCK 0x3000ULL

static void mixed_sizes_lost_update(void) {
  atomic(0, 0, 1, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  atomic(1, 0, 1, BLOCK, A_ADD, 0, 1, 0, RLX, AGENT);
  answer_word(0, 1, 0);
  answer_word(1, 1, 0);
}

static void mixed_store_lost_update(void) {
  atomic(0, 0, 1, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(0, 1, 0);
  store(2, 0, 1, BLOCK, word_bytes(BLOCK, 8), 0x05);
  answer(2, 1, 0);
  atomic(0, 0, 2, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  atomic(1, 0, 1, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(0, 2, 0x0505050505050505ULL);
  answer_word(1, 1, 0x0505050505050505ULL);
}

// The 4-byte add is issued after the exchange has answered, so it must see
// the exchange
static void mixed_reordered_atomic(void) {
  atomic(0, 0, 1, BLOCK, A_XCHG, 1, 0x11, 0, RLX, AGENT);
  answer_word(0, 1, 0);
  atomic(1, 0, 1, BLOCK, A_ADD, 0, 1, 0, RLX, AGENT);
  answer_word(1, 1, 0);
}

// Rule 1 allows every value read here byte by byte, and only the order
// finds that the second add went back past the exchange
static void mixed_store_reordered_atomic(void) {
  atomic(0, 0, 1, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(0, 1, 0);
  store(2, 0, 1, BLOCK, word_bytes(BLOCK, 8), 0x05);
  answer(2, 1, 0);
  atomic(1, 0, 1, BLOCK, A_XCHG, 1, 7, 0, RLX, AGENT);
  answer_word(1, 1, 0x0505050505050505ULL);
  atomic(0, 0, 2, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(0, 2, 1);
}

static void mixed_sizes_legal(void) {
  atomic(0, 0, 1, BLOCK, A_ADD, 1, 0x100000001ULL, 0, RLX, AGENT);
  atomic(1, 0, 1, BLOCK, A_ADD, 0, 1, 0, RLX, AGENT);
  answer_word(1, 1, 0);
  answer_word(0, 1, 1);
  atomic(2, 0, 1, BLOCK + 4, A_ADD, 0, 1, 0, RLX, AGENT);
  answer_word(2, 1, 1);
  atomic(3, 0, 1, BLOCK, A_LOAD, 1, 0, 0, RLX, AGENT);
  answer_word(3, 1, 0x200000002ULL);
  atomic(3, 0, 2, BLOCK + 4, A_CAS, 0, 9, 2, ACQ_REL, AGENT);
  answer_word(3, 2, 2);
  atomic(0, 0, 2, BLOCK, A_LOAD, 0, 0, 0, RLX, AGENT);
  answer_word(0, 2, 2);
}

// A racing store lands between two adds, and a second store is never seen
// by an atomic, which is legal because it may still sit in its CU's buffer
static void mixed_racing_store_legal(void) {
  atomic(0, 0, 1, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  store(1, 0, 1, BLOCK, word_bytes(BLOCK, 8), 0x05);
  atomic(2, 0, 1, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(0, 1, 0);
  answer(1, 1, 0);
  answer_word(2, 1, 0x0505050505050505ULL);
  store(3, 0, 1, BLOCK + 4, word_bytes(BLOCK + 4, 4), 0x77);
  answer(3, 1, 0);
  atomic(0, 0, 2, BLOCK, A_LOAD, 1, 0, 0, RLX, AGENT);
  answer_word(0, 2, 0x0505050505050506ULL);
  atomic(2, 0, 2, BLOCK + 4, A_ADD, 0, 1, 0, RLX, AGENT);
  answer_word(2, 2, 0x05050505ULL);
}

// A store that happens before an atomic must be in its past, so reading
// around it is a reorder even though the store raced with others
static void mixed_store_before_atomic_skipped(void) {
  atomic(0, 0, 1, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(0, 1, 0);
  store(1, 0, 1, BLOCK, word_bytes(BLOCK, 4), 0x05);
  answer(1, 1, 0);
  atomic(1, 0, 2, BLOCK, A_ADD, 1, 1, 0, RLX, AGENT);
  answer_word(1, 2, 1);
}

// ---------------------------------------------------------------------------
// Generated histories
//
// A simple memory performs every request at one instant between its issue and
// its response, so every history it produces is legal. Mutations then break
// one response in a way that the model must catch.

#define GEN_LINES 4
#define GEN_BASE 0x40000ULL
#define GEN_THREADS 8
#define GEN_MAX_THREADS 32
#define GEN_PER_THREAD 3

static int gen_print_limit;
static int gen_first_seed = 1;
static int gen_seeds = 40;
static int gen_steps = 6000;
static int gen_threads = GEN_THREADS;

typedef struct gen_request {
  int used, performed, after_corrupt;
  int thread, tag, op, amo, size64, order;
  uint64_t addr, mask, operand, compare;
  uint8_t data[64], result[64];
} gen_request;

// With caches on, each CU gets an L1 copy of lines and a write-combining
// buffer. Releases drain the buffer and acquires drop the L1 copies, so loads
// can return old values wherever the memory model lets them.
typedef struct gen_cache {
  int valid[GEN_LINES];
  uint8_t l1[GEN_LINES][64];
  uint64_t wcb_mask[GEN_LINES];
  uint8_t wcb[GEN_LINES][64];
} gen_cache;

static struct {
  uint64_t state;
  int cached, skip_invalidate, mixed;
  gen_cache caches[GEN_MAX_THREADS / 2];
  uint8_t memory[GEN_LINES][64];
  gen_request slots[GEN_MAX_THREADS * GEN_PER_THREAD];
  int outstanding[GEN_MAX_THREADS];
  int acquire_outstanding[GEN_MAX_THREADS];
  int tag_busy[16][256];
  int corrupt_load_at, corrupt_atomic_at, drop_response_at;
  int lose_atomic_at, stale_atomic_at, block_atomics, block_corrupted;
  int corrupt_answered, corrupt_seen;
  gen_request* corrupt_request;
  uint64_t corrupt_bytes;
  uint8_t block_before[64];
  int loads_answered, atomics_answered, answered;
} gen;

static uint32_t gen_random(void) {
  gen.state ^= gen.state << 13;
  gen.state ^= gen.state >> 7;
  gen.state ^= gen.state << 17;
  return (uint32_t)(gen.state >> 11);
}

// Line 2 holds only atomic words, line 3 holds data and one atomic word at 56
static const struct {
  uint64_t addr;
  int size64;
} gen_words[] = {
    {GEN_BASE + 2 * 64 + 0, 1},
    {GEN_BASE + 2 * 64 + 8, 1},
    {GEN_BASE + 2 * 64 + 16, 0},
    {GEN_BASE + 2 * 64 + 20, 0},
    {GEN_BASE + 3 * 64 + 56, 1},
};

// Overlapping words of both sizes on bytes 0 to 15 of line 2, for the mixed
// histories, where plain stores also write those bytes
static const struct {
  uint64_t addr;
  int size64;
} gen_mixed_words[] = {
    {GEN_BASE + 2 * 64 + 0, 1}, {GEN_BASE + 2 * 64 + 0, 0},  {GEN_BASE + 2 * 64 + 4, 0},
    {GEN_BASE + 2 * 64 + 8, 1}, {GEN_BASE + 2 * 64 + 12, 0},
};

static uint64_t gen_amo(int amo, int size64, uint64_t old, uint64_t operand, uint64_t compare) {
  uint64_t mask = size64 ? ~0ULL : 0xffffffffULL;
  int64_t a = size64 ? (int64_t)old : (int32_t)(uint32_t)old;
  int64_t b = size64 ? (int64_t)operand : (int32_t)(uint32_t)operand;
  switch (amo) {
    case A_STORE:
    case A_XCHG:
      return operand & mask;
    case A_ADD:
      return (old + operand) & mask;
    case A_SMIN:
      return (uint64_t)(a < b ? a : b) & mask;
    case A_SMAX:
      return (uint64_t)(a > b ? a : b) & mask;
    case A_UMIN:
      return old < operand ? old : operand;
    case A_UMAX:
      return old > operand ? old : operand;
    case A_CAS:
      return old == compare ? operand : old;
    default:
      return old;
  }
}

// A store that lands on the corrupted bytes before a later atomic reads them
// hides the corruption, so the mutation is armed again
static void gen_store_lands(int index, uint64_t mask) {
  if (!gen.mixed || index != 2 || !gen.block_corrupted || gen.corrupt_seen) return;
  if (mask & gen.corrupt_bytes) gen.block_corrupted = gen.corrupt_answered = 0;
}

static void gen_drain(gen_cache* cache, int index) {
  gen_store_lands(index, cache->wcb_mask[index]);
  for (int i = 0; i < 64; i++)
    if ((cache->wcb_mask[index] >> i) & 1) gen.memory[index][i] = cache->wcb[index][i];
  cache->wcb_mask[index] = 0;
}

static void gen_drain_all(gen_cache* cache) {
  for (int index = 0; index < GEN_LINES; index++) gen_drain(cache, index);
}

static void gen_invalidate(gen_cache* cache) { memset(cache->valid, 0, sizeof(cache->valid)); }

static void gen_cached_read(gen_cache* cache, int index, uint8_t* out) {
  if (cache->valid[index]) {
    memcpy(out, cache->l1[index], 64);
    return;
  }
  memcpy(out, gen.memory[index], 64);
  for (int i = 0; i < 64; i++)
    if ((cache->wcb_mask[index] >> i) & 1) out[i] = cache->wcb[index][i];
  if (gen_random() % 2) {
    memcpy(cache->l1[index], out, 64);
    cache->valid[index] = 1;
  }
}

static void gen_background(void) {
  gen_cache* cache = &gen.caches[gen_random() % (gen_threads / 2)];
  int index = (int)(gen_random() % GEN_LINES);
  if (gen.skip_invalidate || gen_random() % 2)
    gen_drain(cache, index);
  else
    cache->valid[index] = 0;
}

static void gen_perform(gen_request* r) {
  int index = (int)((r->addr - GEN_BASE) / 64);
  uint8_t* bytes = gen.memory[index];
  int offset = (int)(r->addr & 63);
  gen_cache* cache = &gen.caches[r->thread / 2];
  memset(r->result, 0, 64);

  if (gen.cached) {
    if ((r->op == ATOMIC || r->op == FENCE) && (r->order & REL)) gen_drain_all(cache);
    if (r->op == ATOMIC) gen_drain(cache, index);
    if (r->op == LOAD) {
      gen_cached_read(cache, index, r->result);
    } else if (r->op == STORE) {
      for (int i = 0; i < 64; i++)
        if ((r->mask >> i) & 1) {
          cache->wcb[index][i] = r->data[i];
          cache->l1[index][i] = r->data[i];
        }
      cache->wcb_mask[index] |= r->mask;
    }
  } else if (r->op == LOAD) {
    memcpy(r->result, bytes, 64);
  } else if (r->op == STORE) {
    gen_store_lands(index, r->mask);
    for (int i = 0; i < 64; i++)
      if ((r->mask >> i) & 1) bytes[i] = r->data[i];
  }

  if (r->op == ATOMIC) {
    int size = r->size64 ? 8 : 4;
    uint64_t old = 0;
    for (int k = 0; k < size; k++) old |= (uint64_t)bytes[offset + k] << (8 * k);
    uint64_t value = gen_amo(r->amo, r->size64, old, r->operand, r->compare);
    int write = 1;

    // Mutations on the mixed line: skip the write of an atomic that changes
    // its word, or perform one on the line as it was before the previous
    // atomic there
    if (gen.mixed && index == 2) {
      gen.block_atomics++;
      if (r->after_corrupt && !gen.corrupt_seen && ((gen.corrupt_bytes >> offset) & 1)) gen.corrupt_seen = 1;
      uint64_t before = 0;
      for (int k = 0; k < size; k++) before |= (uint64_t)gen.block_before[offset + k] << (8 * k);
      if (!gen.block_corrupted && gen.lose_atomic_at >= 0 && gen.block_atomics >= gen.lose_atomic_at &&
          value != old) {
        write = 0;
        gen.block_corrupted = 1;
        gen.corrupt_request = r;
        gen.corrupt_bytes = (size == 8 ? 0xffULL : 0xfULL) << offset;
      } else if (!gen.block_corrupted && gen.stale_atomic_at >= 0 && gen.block_atomics >= gen.stale_atomic_at &&
                 before != old) {
        old = before;
        value = gen_amo(r->amo, r->size64, old, r->operand, r->compare);
        gen.block_corrupted = 1;
        gen.corrupt_request = r;
        gen.corrupt_bytes = (size == 8 ? 0xffULL : 0xfULL) << offset;
      }
      memcpy(gen.block_before, bytes, 64);
    }
    if (write)
      for (int k = 0; k < size; k++) bytes[offset + k] = (uint8_t)(value >> (8 * k));
    for (int k = 0; k < size; k++) cache->l1[index][offset + k] = (uint8_t)(value >> (8 * k));
    for (int k = 0; k < 8; k++) r->result[k] = (uint8_t)(old >> (8 * k));
  }
  if (gen.cached && !gen.skip_invalidate && (r->op == ATOMIC || r->op == FENCE) && (r->order & ACQ))
    gen_invalidate(cache);
  r->performed = 1;
}

static void gen_answer(gen_request* r) {
  int cu = r->thread / 2;
  uint8_t bytes[64];
  memcpy(bytes, r->result, 64);

  gen.answered++;
  if (r == gen.corrupt_request && gen.block_corrupted) gen.corrupt_answered = 1;
  if (r->op == LOAD) {
    gen.loads_answered++;
    int index = (int)((r->addr - GEN_BASE) / 64);
    if (gen.loads_answered == gen.corrupt_load_at && index < 2 && (r->mask & 1)) bytes[0] = 0xee;
    else if (gen.loads_answered == gen.corrupt_load_at)
      gen.corrupt_load_at++;
  }
  if (r->op == ATOMIC) {
    gen.atomics_answered++;
    if (gen.atomics_answered == gen.corrupt_atomic_at && r->addr == gen_words[0].addr && r->amo == A_ADD)
      bytes[6] ^= 0x40;
    else if (gen.atomics_answered == gen.corrupt_atomic_at)
      gen.corrupt_atomic_at++;
  }

  if (gen.answered != gen.drop_response_at) answer_bytes(cu, r->tag, bytes, 0);
  gen.outstanding[r->thread]--;
  if (r->op == ATOMIC || r->op == FENCE)
    if (r->order & ACQ) gen.acquire_outstanding[r->thread] = 0;
  gen.tag_busy[cu][r->tag] = 0;
  r->used = 0;
}

static void gen_issue(int thread) {
  if (gen.acquire_outstanding[thread] || gen.outstanding[thread] >= GEN_PER_THREAD) return;
  gen_request* r = NULL;
  for (int i = 0; i < gen_threads * GEN_PER_THREAD && !r; i++)
    if (!gen.slots[i].used) r = &gen.slots[i];
  if (!r) return;

  int cu = thread / 2, wf = (thread % 2) * 5;
  memset(r, 0, sizeof(*r));
  r->used = 1;
  r->thread = thread;
  do r->tag = (int)(gen_random() % 256);
  while (gen.tag_busy[cu][r->tag]);

  uint32_t pick = gen_random() % 100;
  if (pick < 30) {
    r->op = LOAD;
    r->addr = GEN_BASE + 64 * (gen_random() % GEN_LINES);
    r->mask = ((uint64_t)gen_random() << 32 | gen_random()) & ((uint64_t)gen_random() << 32 | gen_random());
  } else if (pick < 55) {
    r->op = STORE;
    int index = gen_random() % 3;
    index = index == 2 ? 3 : index;
    if (gen.mixed && gen_random() % 2) index = 2;
    r->addr = GEN_BASE + 64 * (uint64_t)index;
    r->mask = ((uint64_t)gen_random() << 32 | gen_random()) & ((uint64_t)gen_random() << 32 | gen_random());
    if (index == 3) r->mask &= 0x00ffffffffffffffULL;
    if (index == 2) r->mask &= gen_random() % 2 ? 0xffULL << (4 * (gen_random() % 3)) : 0xffffULL;
    for (int i = 0; i < 64; i++) r->data[i] = (uint8_t)(1 + gen_random() % 0x30);
  } else if (pick < 92) {
    int which = gen_random() % 5;
    r->op = ATOMIC;
    r->addr = gen_words[which].addr;
    r->size64 = gen_words[which].size64;
    if (which == 0) {
      r->amo = gen_random() % 4 ? A_ADD : A_LOAD;
      r->operand = 1 + gen_random() % 2;
    } else {
      r->amo = gen_random() % 9;
      r->operand = gen_random() % 4;
      r->compare = gen_random() % 4;
    }
    if (gen.mixed) {
      which = gen_random() % 5;
      r->addr = gen_mixed_words[which].addr;
      r->size64 = gen_mixed_words[which].size64;
      r->amo = gen_random() % 9;
      r->operand = gen_random() % 3;
      r->compare = gen_random() % 3;
    }
    r->order = gen_random() % 4;
  } else {
    r->op = FENCE;
    r->order = gen_random() % 4;
  }
  if ((r->order & REL) && gen.outstanding[thread]) r->order &= ACQ;

  r->after_corrupt = gen.corrupt_answered;
  issue(cu, wf, r->tag, r->op, r->addr, r->mask, r->data, r->amo, r->size64, r->operand, r->compare, r->order,
        (int)(gen_random() % 4));
  gen.tag_busy[cu][r->tag] = 1;
  gen.outstanding[thread]++;
  if ((r->op == ATOMIC || r->op == FENCE) && (r->order & ACQ)) gen.acquire_outstanding[thread] = 1;
}

static void gen_run(uint64_t seed, int steps) {
  rz_ref_init(gen_threads / 2, 2);
  rz_ref_set_print_limit(gen_print_limit);
  memset(&gen.memory, 0, sizeof(gen.memory));
  memset(gen.slots, 0, sizeof(gen.slots));
  memset(gen.outstanding, 0, sizeof(gen.outstanding));
  memset(gen.acquire_outstanding, 0, sizeof(gen.acquire_outstanding));
  memset(gen.tag_busy, 0, sizeof(gen.tag_busy));
  memset(gen.caches, 0, sizeof(gen.caches));
  gen.state = seed * 0x9e3779b97f4a7c15ULL + 1;
  gen.loads_answered = gen.atomics_answered = gen.answered = 0;
  gen.block_atomics = gen.block_corrupted = 0;
  gen.corrupt_answered = gen.corrupt_seen = 0;
  gen.corrupt_request = NULL;
  memset(gen.block_before, 0, sizeof(gen.block_before));

  for (int step = 0; step < steps; step++) {
    int slot = (int)(gen_random() % (gen_threads * GEN_PER_THREAD));
    gen_request* r = &gen.slots[slot];
    if (gen.cached && gen_random() % 4 == 0) gen_background();
    switch (gen_random() % 3) {
      case 0:
        gen_issue((int)(gen_random() % gen_threads));
        break;
      case 1:
        if (r->used && !r->performed) gen_perform(r);
        break;
      default:
        if (r->used && r->performed) gen_answer(r);
        break;
    }
  }
  for (int i = 0; i < gen_threads * GEN_PER_THREAD; i++)
    if (gen.slots[i].used && !gen.slots[i].performed) gen_perform(&gen.slots[i]);
  for (int i = 0; i < gen_threads * GEN_PER_THREAD; i++)
    if (gen.slots[i].used) gen_answer(&gen.slots[i]);
  for (int cu = 0; cu < gen_threads / 2; cu++) gen_drain_all(&gen.caches[cu]);

  returned += rz_ref_final(++now);
  for (int index = 0; index < GEN_LINES; index++) {
    svBitVecVal vec[16];
    pack_bytes(vec, gen.memory[index]);
    returned += rz_ref_check_line((long long)(GEN_BASE + 64 * (uint64_t)index), vec, ++now);
  }
}

static void generated_legal_histories(void) {
  gen.corrupt_load_at = gen.corrupt_atomic_at = gen.drop_response_at = -1;
  gen.lose_atomic_at = gen.stale_atomic_at = -1;
  for (uint64_t seed = (uint64_t)gen_first_seed; seed < (uint64_t)(gen_first_seed + gen_seeds); seed++) {
    gen_run(seed, gen_steps);
    if (rz_ref_errors()) {
      printf("  seed %llu\n", (unsigned long long)seed);
      return;
    }
  }
}

static void generated_cached_histories(void) {
  gen.corrupt_load_at = gen.corrupt_atomic_at = gen.drop_response_at = -1;
  gen.cached = 1;
  for (uint64_t seed = (uint64_t)gen_first_seed; seed < (uint64_t)(gen_first_seed + gen_seeds) && !rz_ref_errors();
       seed++) {
    gen_run(seed, gen_steps);
    if (rz_ref_errors()) printf("  seed %llu\n", (unsigned long long)seed);
  }
  gen.cached = 0;
}

static void generated_cached_stale_after_acquire(void) {
  gen.corrupt_load_at = gen.corrupt_atomic_at = gen.drop_response_at = -1;
  gen.cached = 1;
  gen.skip_invalidate = 1;
  for (uint64_t seed = 1; seed <= (uint64_t)gen_seeds; seed++) {
    gen_run(seed, gen_steps);
    if (rz_ref_rule_errors(1)) break;
  }
  gen.cached = 0;
  gen.skip_invalidate = 0;
}

static void generated_corrupt_load(void) {
  gen.corrupt_load_at = 100;
  gen.corrupt_atomic_at = gen.drop_response_at = -1;
  gen_run(7, 6000);
}

static void generated_corrupt_atomic(void) {
  gen.corrupt_atomic_at = 200;
  gen.corrupt_load_at = gen.drop_response_at = -1;
  gen_run(11, 6000);
}

static void generated_dropped_response(void) {
  gen.drop_response_at = 500;
  gen.corrupt_load_at = gen.corrupt_atomic_at = -1;
  gen_run(13, 6000);
}

static void gen_mixed_clear(void) {
  gen.corrupt_load_at = gen.corrupt_atomic_at = gen.drop_response_at = -1;
  gen.lose_atomic_at = gen.stale_atomic_at = -1;
  gen.mixed = 1;
}

static void generated_mixed_histories(void) {
  gen_mixed_clear();
  for (int cached = 0; cached < 2 && !rz_ref_errors(); cached++) {
    gen.cached = cached;
    for (uint64_t seed = (uint64_t)gen_first_seed; seed < (uint64_t)(gen_first_seed + gen_seeds) && !rz_ref_errors();
         seed++) {
      gen_run(seed, gen_steps);
      if (rz_ref_errors()) printf("  seed %llu%s\n", (unsigned long long)seed, cached ? " cached" : "");
    }
  }
  gen.cached = 0;
  gen.mixed = 0;
}

// Every seed must catch its mutation. The mutation lands on the first atomic
// at or after the given count on the mixed line where it changes something,
// and a run counts once an atomic issued after the mutated one's response
// has read the bytes with no store landing on them in between.
static void generated_mixed_mutation(int lose, int threads, int steps) {
  int caught = 0, runs = 0;
  gen_threads = threads;
  for (uint64_t seed = 1; seed <= 8; seed++) {
    gen_mixed_clear();
    gen.cached = seed % 2;
    if (lose)
      gen.lose_atomic_at = 40 + (int)seed * 7;
    else
      gen.stale_atomic_at = 40 + (int)seed * 7;
    returned = 0;
    gen_run(seed, steps);
    if (!gen.corrupt_seen) continue;
    runs++;
    if (rz_ref_rule_errors(2) > 0 && !rz_ref_rule_errors(5))
      caught++;
    else
      printf("  seed %llu: %s atomic not caught%s\n", (unsigned long long)seed, lose ? "lost" : "stale",
             rz_ref_rule_errors(5) ? " (search undecided)" : "");
  }
  gen.cached = 0;
  gen.mixed = 0;
  gen_threads = GEN_THREADS;
  expect(runs > 0 && caught == runs, "not every mutated history was caught");
}

static void generated_mixed_lost_atomic(void) { generated_mixed_mutation(1, GEN_THREADS, 3000); }

static void generated_mixed_stale_atomic(void) { generated_mixed_mutation(0, GEN_THREADS, 3000); }

// Sixteen threads on eight CUs keep many atomics and buffered stores on the
// block at once. An earlier version of the search ran out of steps on seeds
// 6 and 7 here without caches.
static void generated_mixed_busy_histories(void) {
  gen_mixed_clear();
  gen_threads = 16;
  for (int cached = 0; cached < 2 && !rz_ref_errors(); cached++) {
    gen.cached = cached;
    for (uint64_t seed = 1; seed <= 12 && !rz_ref_errors(); seed++) {
      gen_run(seed, gen_steps);
      if (rz_ref_errors()) printf("  seed %llu%s\n", (unsigned long long)seed, cached ? " cached" : "");
    }
  }
  gen.cached = 0;
  gen.mixed = 0;
  gen_threads = GEN_THREADS;
}

// A lost write must still be proved, which means the search has to run out
// of orders rather than out of steps
static void generated_mixed_busy_lost_atomic(void) { generated_mixed_mutation(1, 16, 3000); }

// ---------------------------------------------------------------------------
// Runner

static const struct {
  const char* name;
  void (*run)(void);
  int expect;
} cases[] = {
    {"stale_load_after_acquire", stale_load_after_acquire, FLAG_RULE1},
    {"stale_load_after_wg_acquire_across_cus", stale_load_after_wg_acquire_across_cus, FLAG_RULE1},
    {"stale_load_after_fences", stale_load_after_fences, FLAG_RULE1},
    {"stale_load_through_release_sequence", stale_load_through_release_sequence, FLAG_RULE1},
    {"stale_load_transitive", stale_load_transitive, FLAG_RULE1},
    {"stale_load_in_program_order", stale_load_in_program_order, FLAG_RULE1},
    {"stale_load_same_cu_other_wavefront", stale_load_same_cu_other_wavefront, FLAG_RULE1},
    {"deferred_load_wrong_value", deferred_load_wrong_value, FLAG_RULE1},
    {"final_memory_stale_byte", final_memory_stale_byte, FLAG_RULE1},
    {"lost_atomic_update", lost_atomic_update, FLAG_RULE2},
    {"lost_update_in_lock", lost_update_in_lock, FLAG_RULE2},
    {"wrong_cas_result", wrong_cas_result, FLAG_RULE2},
    {"cas_returns_foreign_value", cas_returns_foreign_value, FLAG_RULE2},
    {"smin_compared_unsigned", smin_compared_unsigned, FLAG_RULE2},
    {"add_carry_into_next_word", add_carry_into_next_word, FLAG_RULE2},
    {"final_memory_wrong", final_memory_wrong, FLAG_RULE2},
    {"duplicate_response", duplicate_response, FLAG_RULE3},
    {"missing_response", missing_response, FLAG_RULE3},
    {"response_for_unknown_tag", response_for_unknown_tag, FLAG_RULE3},
    {"unexpected_err_on_load", unexpected_err_on_load, FLAG_ERR},
    {"unexpected_err_on_atomic", unexpected_err_on_atomic, FLAG_ERR},
    {"err_on_store_to_poisoned_line", err_on_store_to_poisoned_line, FLAG_ERR},
    {"misaligned_atomic_without_err", misaligned_atomic_without_err, FLAG_ERR},
    {"unknown_opcode_without_err", unknown_opcode_without_err, FLAG_ERR},
    {"atomic_not_zero_extended", atomic_not_zero_extended, FLAG_ERR},
    {"tag_reused_while_outstanding", tag_reused_while_outstanding, FLAG_USAGE},
    {"release_with_requests_outstanding", release_with_requests_outstanding, FLAG_USAGE},
    {"racy_plain_stores", racy_plain_stores, MUST_PASS},
    {"stale_load_without_sync", stale_load_without_sync, MUST_PASS},
    {"out_of_order_responses", out_of_order_responses, MUST_PASS},
    {"message_passing", message_passing, MUST_PASS},
    {"same_cu_store_visibility", same_cu_store_visibility, MUST_PASS},
    {"aba_atomic_order", aba_atomic_order, MUST_PASS},
    {"spin_lock", spin_lock, MUST_PASS},
    {"counter_many_adds", counter_many_adds, MUST_PASS},
    {"plain_load_of_atomic_word", plain_load_of_atomic_word, MUST_PASS},
    {"plain_load_of_atomic_word_stale", plain_load_of_atomic_word_stale, FLAG_RULE1},
    {"plain_load_sees_atomic_in_flight", plain_load_sees_atomic_in_flight, MUST_PASS},
    {"fence_message_passing", fence_message_passing, MUST_PASS},
    {"store_after_release_fence_not_covered", store_after_release_fence_not_covered, MUST_PASS},
    {"relaxed_store_breaks_release_sequence", relaxed_store_breaks_release_sequence, MUST_PASS},
    {"errors_on_poisoned_line", errors_on_poisoned_line, MUST_PASS},
    {"bad_atomics_with_err", bad_atomics_with_err, MUST_PASS},
    {"store_and_fence_data_ignored", store_and_fence_data_ignored, MUST_PASS},
    {"atomic_semantics", atomic_semantics, MUST_PASS},
    {"counter_seen_by_plain_load", counter_seen_by_plain_load, MUST_PASS},
    {"counter_stale_plain_load", counter_stale_plain_load, FLAG_RULE1},
    {"generated_legal_histories", generated_legal_histories, MUST_PASS},
    {"generated_cached_histories", generated_cached_histories, MUST_PASS},
    {"generated_cached_stale_after_acquire", generated_cached_stale_after_acquire, FLAG_RULE1},
    {"generated_corrupt_load", generated_corrupt_load, FLAG_RULE1},
    {"generated_corrupt_atomic", generated_corrupt_atomic, FLAG_RULE2},
    {"generated_dropped_response", generated_dropped_response, FLAG_RULE3},
    {"mixed_sizes_lost_update", mixed_sizes_lost_update, FLAG_RULE2},
    {"mixed_store_lost_update", mixed_store_lost_update, FLAG_RULE2},
    {"mixed_reordered_atomic", mixed_reordered_atomic, FLAG_RULE2},
    {"mixed_store_reordered_atomic", mixed_store_reordered_atomic, FLAG_RULE2},
    {"mixed_store_before_atomic_skipped", mixed_store_before_atomic_skipped, FLAG_RULE2},
    {"mixed_sizes_legal", mixed_sizes_legal, MUST_PASS},
    {"mixed_racing_store_legal", mixed_racing_store_legal, MUST_PASS},
    {"generated_mixed_histories", generated_mixed_histories, MUST_PASS},
    {"generated_mixed_lost_atomic", generated_mixed_lost_atomic, FLAG_RULE2},
    {"generated_mixed_stale_atomic", generated_mixed_stale_atomic, FLAG_RULE2},
    {"generated_mixed_busy_histories", generated_mixed_busy_histories, MUST_PASS},
    {"generated_mixed_busy_lost_atomic", generated_mixed_busy_lost_atomic, FLAG_RULE2},
};

int main(int argc, char** argv) {
  int verbose = 0;
  const char* only = NULL;
  for (int i = 1; i < argc; i++) {
    if (strcmp(argv[i], "-v") == 0)
      verbose = 1;
    else if (strcmp(argv[i], "-seeds") == 0 && i + 1 < argc)
      gen_seeds = atoi(argv[++i]);
    else if (strcmp(argv[i], "-seed") == 0 && i + 1 < argc)
      gen_first_seed = atoi(argv[++i]);
    else if (strcmp(argv[i], "-steps") == 0 && i + 1 < argc)
      gen_steps = atoi(argv[++i]);
    else if (strcmp(argv[i], "-threads") == 0 && i + 1 < argc)
      gen_threads = atoi(argv[++i]);
    else
      only = argv[i];
  }
  int failed = 0, total = 0;

  for (int i = 0; i < (int)(sizeof(cases) / sizeof(cases[0])); i++) {
    if (only && strcmp(only, cases[i].name) != 0) continue;
    total++;
    rz_ref_init(16, 8);
    gen_print_limit = verbose ? 20 : 0;
    rz_ref_set_print_limit(gen_print_limit);
    now = 0;
    returned = 0;
    case_failures = 0;
    cases[i].run();
    returned += rz_ref_final(++now);

    int errors = rz_ref_errors();
    int pass = cases[i].expect == MUST_PASS ? errors == 0 : rz_ref_rule_errors(cases[i].expect) > 0;
    if (case_failures) pass = 0;
    if (returned != errors) {
      printf("  returned counts add up to %ld, but the model counted %d\n", returned, errors);
      pass = 0;
    }
    if (!pass && !verbose) rz_ref_report();
    printf("%s %s\n", pass ? "PASS" : "FAIL", cases[i].name);
    failed += !pass;
  }
  printf("%d of %d model tests passed\n", total - failed, total);
  return failed ? 1 : 0;
}

// Rizhao-SCC transaction-level reference model
#define _POSIX_C_SOURCE 200809L
#include "rz_ref.h"

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

enum { OP_LOAD, OP_STORE, OP_ATOMIC, OP_FENCE };
enum {
  AMO_LOAD,
  AMO_STORE,
  AMO_ADD,
  AMO_SMIN,
  AMO_SMAX,
  AMO_UMIN,
  AMO_UMAX,
  AMO_XCHG,
  AMO_CAS,
  AMO_LAST = AMO_CAS
};
enum { ORDER_ACQUIRE_BIT = 1, ORDER_RELEASE_BIT = 2 };
enum { KIND_ERR, KIND_RULE1, KIND_RULE2, KIND_RULE3, KIND_USAGE, KIND_UNDECIDED, NUM_KINDS };

#define MAX_CU 16
#define WAVEFRONTS 16
#define MAX_THREADS (MAX_CU * WAVEFRONTS)
#define NUM_TAGS 256
#define MAX_EXTRAS 32
#define LINE_BYTES 64
#define ADDR_MASK ((1ULL << 40) - 1)
#define NOT_ANSWERED UINT32_MAX

// History and search bounds
#define HIST_PRUNE 16
#define HIST_CAP 64
#define CHAIN_CAP 1024
#define HORIZON_REFRESH 2048
#define SEARCH_BUDGET 2000000
#define HB_WINDOW 512
#define BLOCK_CAP 2048
#define BLOCK_FIRST_SEARCH 32
#define BLOCK_BUDGET 1000000
#define BLOCK_FIRST_SLICE 1024

// ---------------------------------------------------------------------------
// Vector clocks
//
// A clock names the requests that happen before a point. prefix[t] covers
// every request of thread t answered at or before that sequence number, and
// extra[] names single requests on top of that (a release atomic or a store
// that is known before its own thread's earlier requests are).

typedef struct vclock {
  uint32_t prefix[MAX_THREADS];
  uint32_t extra[MAX_EXTRAS];
  int num_extra;
} vclock;

typedef struct request request;
typedef struct word word;
typedef struct block block;

struct request {
  request* live_prev;
  request* live_next;
  int refs;

  uint32_t id;
  uint32_t resp_seq;
  int cu, wf, thread, tag, op, amo, size64, order, scope;
  uint64_t addr, mask, operand, compare;
  uint8_t data[LINE_BYTES];
  long long issue_cycle, resp_cycle;

  int done, err, bad_atomic, acquire, release, placed, reported;
  int writes, changing;
  uint64_t old_value, new_value;
  word* word;

  vclock clock;
  vclock* own_release;
  vclock* fence_acquire;
};

typedef struct hist_entry {
  request* writer;
  uint8_t value;
  uint8_t known;
} hist_entry;

typedef struct byte_hist {
  hist_entry* entries;
  int count, capacity;
  int init_dead;
  uint8_t* dropped;
} byte_hist;

typedef struct line {
  uint64_t addr;
  uint8_t init[LINE_BYTES];
  int poisoned;
  byte_hist bytes[LINE_BYTES];
  word** words;
  int num_words, cap_words;
  block** blocks;
  int num_blocks, cap_blocks;
} line;

typedef struct chain_entry {
  request* writer;
  uint64_t value;
  vclock* relseq;
  int floating;
  int uncertain;
} chain_entry;

// Every atomic and plain store on one naturally aligned 8-byte block, kept
// for the order search once the block's words are mixed
struct block {
  uint64_t addr;
  uint8_t start[8];
  int mixed, untracked, failed, ordered, active;
  request** events;
  int num_events, cap_events;
  int searched;
};

struct word {
  uint64_t addr;
  int size64, bytes;
  block* block;
  int mixed, root_known, truncated, issued;
  chain_entry* entries;
  int num_entries, cap_entries, tail;
  request** pending;
  int num_pending, cap_pending;
  request** active;
  int num_active, cap_active;
};

typedef struct deferred {
  struct deferred* next;
  request* reader;
  uint64_t byte_addr;
  uint8_t seen;
  int num;
  request* candidates[];
} deferred;

typedef struct map {
  uint64_t* keys;
  void** values;
  size_t capacity, count;
} map;

typedef struct answered {
  int valid;
  long long cycle;
} answered;

static struct {
  int num_cu, num_banks, num_threads;
  uint32_t seq;

  request* outstanding[MAX_CU][NUM_TAGS];
  answered last_answer[MAX_CU][NUM_TAGS];

  vclock thread_clock[MAX_THREADS];
  vclock fence_pending[MAX_THREADS];
  vclock* release_fence[MAX_THREADS];
  int thread_outstanding[MAX_THREADS];
  int thread_acquires[MAX_THREADS];
  vclock store_visible[MAX_CU];

  map lines;
  map words;
  map blocks;
  deferred* deferred_list;
  request live;

  vclock horizon;
  uint32_t horizon_seq;
  int horizon_valid;

  long requests, responses, loads_checked, bytes_checked, atomics_checked;
  long deferred_checks, unchecked_bytes, truncations, mixed_words, synchronized;
  long blocks_ordered, blocks_untracked, block_searches, blocks_undecided;
  long block_steps, block_steps_max;
  double block_seconds, block_seconds_max;
  long errors, kind_errors[NUM_KINDS];
  long printed;
  int print_limit;
  int initialized;
} m;

static struct {
  request* target;
  vclock clock;
  int have;
} placed_acquire;

// ---------------------------------------------------------------------------
// Small helpers

static void* xcalloc(size_t count, size_t size) {
  void* pointer = calloc(count, size);
  if (!pointer) {
    fprintf(stderr, "rz_ref: out of memory\n");
    abort();
  }
  return pointer;
}

static void* xrealloc(void* pointer, size_t size) {
  void* grown = realloc(pointer, size);
  if (!grown) {
    fprintf(stderr, "rz_ref: out of memory\n");
    abort();
  }
  return grown;
}

#define PUSH(array, count, capacity, item)                                   \
  do {                                                                       \
    if ((count) == (capacity)) {                                             \
      (capacity) = (capacity) ? 2 * (capacity) : 8;                          \
      (array) = xrealloc((array), (size_t)(capacity) * sizeof(*(array)));    \
    }                                                                        \
    (array)[(count)++] = (item);                                             \
  } while (0)

static uint64_t word_mask(int size64) { return size64 ? ~0ULL : 0xffffffffULL; }

static uint64_t line_of(uint64_t addr) { return addr & ADDR_MASK & ~(uint64_t)(LINE_BYTES - 1); }

static void unpack_line(const svBitVecVal* vec, uint8_t* bytes) {
  for (int i = 0; i < LINE_BYTES; i++) bytes[i] = vec ? (uint8_t)(vec[i / 4] >> (8 * (i % 4))) : 0;
}

static uint64_t unpack_mask(const svBitVecVal* vec) {
  if (!vec) return 0;
  return (uint64_t)vec[0] | ((uint64_t)vec[1] << 32);
}

static uint64_t byte_of(uint64_t value, int index) { return (value >> (8 * index)) & 0xff; }

// ---------------------------------------------------------------------------
// Call trace
//
// With RZ_REF_TRACE set to a file name, every call into the model is written
// there one per line, so that a run can be replayed without the simulator
// (dv/model/test/replay_rz_ref.c).

static FILE* trace_file;
static int trace_opened;

static FILE* trace(void) {
  if (!trace_opened) {
    const char* name = getenv("RZ_REF_TRACE");
    trace_opened = 1;
    if (name && *name) {
      trace_file = fopen(name, "w");
      if (!trace_file) fprintf(stderr, "rz_ref: cannot open trace file %s\n", name);
    }
  }
  return trace_file;
}

static void trace_line(FILE* file, const svBitVecVal* vec) {
  uint8_t bytes[LINE_BYTES];
  unpack_line(vec, bytes);
  fputc(' ', file);
  for (int i = 0; i < LINE_BYTES; i++) fprintf(file, "%02x", bytes[i]);
}

// ---------------------------------------------------------------------------
// Hash map with 64-bit keys, no deletion

static size_t hash_key(uint64_t key) {
  key ^= key >> 33;
  key *= 0xff51afd7ed558ccdULL;
  key ^= key >> 33;
  key *= 0xc4ceb9fe1a85ec53ULL;
  key ^= key >> 33;
  return (size_t)key;
}

static void* map_get(const map* table, uint64_t key) {
  if (!table->capacity) return NULL;
  size_t slot = hash_key(key) & (table->capacity - 1);
  while (table->values[slot]) {
    if (table->keys[slot] == key) return table->values[slot];
    slot = (slot + 1) & (table->capacity - 1);
  }
  return NULL;
}

static void map_put(map* table, uint64_t key, void* value) {
  if (2 * (table->count + 1) > table->capacity) {
    map grown = {0};
    grown.capacity = table->capacity ? 2 * table->capacity : 64;
    grown.keys = xcalloc(grown.capacity, sizeof(uint64_t));
    grown.values = xcalloc(grown.capacity, sizeof(void*));
    for (size_t i = 0; i < table->capacity; i++)
      if (table->values[i]) map_put(&grown, table->keys[i], table->values[i]);
    free(table->keys);
    free(table->values);
    *table = grown;
  }
  size_t slot = hash_key(key) & (table->capacity - 1);
  while (table->values[slot]) slot = (slot + 1) & (table->capacity - 1);
  table->keys[slot] = key;
  table->values[slot] = value;
  table->count++;
}

static void map_free(map* table) {
  free(table->keys);
  free(table->values);
  memset(table, 0, sizeof(*table));
}

// ---------------------------------------------------------------------------
// Clock operations

static void vc_add_extra(vclock* clock, uint32_t id) {
  for (int i = 0; i < clock->num_extra; i++)
    if (clock->extra[i] == id) return;

  // Dropping the oldest name only shrinks the past, so it can hide a
  // violation but never invent one.
  if (clock->num_extra == MAX_EXTRAS) {
    memmove(clock->extra, clock->extra + 1, (MAX_EXTRAS - 1) * sizeof(uint32_t));
    clock->num_extra--;
  }
  clock->extra[clock->num_extra++] = id;
}

static void vc_join(vclock* dst, const vclock* src) {
  for (int t = 0; t < m.num_threads; t++)
    if (src->prefix[t] > dst->prefix[t]) dst->prefix[t] = src->prefix[t];
  for (int i = 0; i < src->num_extra; i++) vc_add_extra(dst, src->extra[i]);
}

static void vc_meet(vclock* dst, const vclock* src) {
  for (int t = 0; t < m.num_threads; t++)
    if (src->prefix[t] < dst->prefix[t]) dst->prefix[t] = src->prefix[t];
  int kept = 0;
  for (int i = 0; i < dst->num_extra; i++) {
    int shared = 0;
    for (int k = 0; k < src->num_extra; k++) shared |= src->extra[k] == dst->extra[i];
    if (shared) dst->extra[kept++] = dst->extra[i];
  }
  dst->num_extra = kept;
}

static int vc_has(const vclock* clock, const request* r) {
  if (r->resp_seq <= clock->prefix[r->thread]) return 1;
  for (int i = 0; i < clock->num_extra; i++)
    if (clock->extra[i] == r->id) return 1;
  return 0;
}

static vclock* vc_copy(const vclock* clock) {
  vclock* copy = xcalloc(1, sizeof(vclock));
  *copy = *clock;
  return copy;
}

// Meet over the candidate writes an atomic may have read from
typedef struct meet_state {
  vclock clock;
  int any, bottom;
} meet_state;

static void meet_consider(meet_state* state, const vclock* clock) {
  if (!clock) state->bottom = 1;
  if (state->bottom) {
    state->any = 1;
    return;
  }
  if (!state->any)
    state->clock = *clock;
  else
    vc_meet(&state->clock, clock);
  state->any = 1;
}

// ---------------------------------------------------------------------------
// Requests

static void request_ref(request* r) { r->refs++; }

static void request_unref(request* r) {
  if (--r->refs > 0) return;
  r->live_prev->live_next = r->live_next;
  r->live_next->live_prev = r->live_prev;
  free(r->own_release);
  free(r->fence_acquire);
  free(r);
}

static request* request_new(void) {
  request* r = xcalloc(1, sizeof(request));
  r->refs = 1;
  r->live_next = m.live.live_next;
  r->live_prev = &m.live;
  m.live.live_next->live_prev = r;
  m.live.live_next = r;
  return r;
}

static const char* amo_name(int amo) {
  static const char* names[] = {"LOAD", "STORE", "ADD", "SMIN", "SMAX", "UMIN", "UMAX", "XCHG", "CAS"};
  return (amo >= 0 && amo <= AMO_LAST) ? names[amo] : "AMO?";
}

static const char* order_suffix(int order) {
  static const char* names[] = {"", ".acq", ".rel", ".acq_rel"};
  return names[order & 3];
}

static const char* scope_suffix(int scope) {
  static const char* names[] = {".wg", ".agent", ".system", ".system"};
  return names[scope & 3];
}

static char* describe(const request* r, char* text, size_t size) {
  if (!r) {
    snprintf(text, size, "initial memory");
    return text;
  }
  char what[48];
  switch (r->op) {
    case OP_LOAD:
      snprintf(what, sizeof(what), "LOAD line 0x%010llx", (unsigned long long)line_of(r->addr));
      break;
    case OP_STORE:
      snprintf(what, sizeof(what), "STORE line 0x%010llx", (unsigned long long)line_of(r->addr));
      break;
    case OP_ATOMIC:
      snprintf(what, sizeof(what), "%s%d%s%s 0x%010llx", amo_name(r->amo), r->size64 ? 64 : 32,
               order_suffix(r->order), scope_suffix(r->scope), (unsigned long long)(r->addr & ADDR_MASK));
      break;
    default:
      snprintf(what, sizeof(what), "FENCE%s%s", order_suffix(r->order), scope_suffix(r->scope));
      break;
  }
  if (r->done)
    snprintf(text, size, "cu%d wf%d tag 0x%02x %s (cycles %lld-%lld)", r->cu, r->wf, r->tag, what,
             r->issue_cycle, r->resp_cycle);
  else
    snprintf(text, size, "cu%d wf%d tag 0x%02x %s (cycle %lld, unanswered)", r->cu, r->wf, r->tag, what,
             r->issue_cycle);
  return text;
}

static int violation(int kind, long long cycle, const char* format, ...) {
  m.errors++;
  m.kind_errors[kind]++;
  if (m.printed < m.print_limit) {
    static const char* names[] = {"err", "rule 1", "rule 2", "rule 3", "usage", "undecided"};
    va_list args;
    va_start(args, format);
    printf("rz_ref: cycle %lld: %s: ", cycle, names[kind]);
    vprintf(format, args);
    printf("\n");
    va_end(args);
  } else if (m.printed == m.print_limit && m.print_limit > 0) {
    printf("rz_ref: further violations are counted but not printed\n");
  }
  m.printed++;
  fflush(stdout);
  return 1;
}

// ---------------------------------------------------------------------------
// Memory lines and byte histories

static line* line_get(uint64_t addr) {
  uint64_t base = line_of(addr);
  line* ln = map_get(&m.lines, base >> 6);
  if (ln) return ln;
  ln = xcalloc(1, sizeof(line));
  ln->addr = base;
  map_put(&m.lines, base >> 6, ln);
  return ln;
}

static void hist_remove(byte_hist* hist, int index) {
  request_unref(hist->entries[index].writer);
  memmove(&hist->entries[index], &hist->entries[index + 1],
          (size_t)(hist->count - index - 1) * sizeof(hist_entry));
  hist->count--;
}

static void hist_drop_value(byte_hist* hist, uint8_t value) {
  if (!hist->dropped) hist->dropped = xcalloc(32, 1);
  hist->dropped[value / 8] |= (uint8_t)(1u << (value % 8));
}

static int hist_was_dropped(const byte_hist* hist, uint8_t value) {
  return hist->dropped && (hist->dropped[value / 8] >> (value % 8)) & 1;
}

// Meet of every clock that a present or future read can start from. A write
// that a later write supersedes inside this horizon can never be returned
// again.
static const vclock* horizon(void) {
  if (m.horizon_valid && m.seq - m.horizon_seq < HORIZON_REFRESH) return &m.horizon;

  static vclock reader;
  int first = 1;
  for (int t = 0; t < m.num_threads; t++) {
    reader = m.thread_clock[t];
    vc_join(&reader, &m.store_visible[t / WAVEFRONTS]);
    if (first)
      m.horizon = reader;
    else
      vc_meet(&m.horizon, &reader);
    first = 0;
  }
  for (int cu = 0; cu < m.num_cu; cu++)
    for (int tag = 0; tag < NUM_TAGS; tag++) {
      request* r = m.outstanding[cu][tag];
      if (r && (r->op == OP_LOAD || r->op == OP_ATOMIC)) vc_meet(&m.horizon, &r->clock);
    }
  m.horizon.num_extra = 0;
  m.horizon_seq = m.seq;
  m.horizon_valid = 1;
  return &m.horizon;
}

static void prune_byte(line* ln, int index) {
  byte_hist* hist = &ln->bytes[index];
  const vclock* limit = horizon();
  int count = hist->count;

  unsigned char* superseder = xcalloc((size_t)count + 1, 1);
  unsigned char* dead = xcalloc((size_t)count + 1, 1);
  int any = 0;
  for (int j = 0; j < count; j++) {
    superseder[j] = hist->entries[j].known && vc_has(limit, hist->entries[j].writer);
    any |= superseder[j];
  }
  if (any) hist->init_dead = 1;
  for (int i = 0; i < count; i++)
    for (int j = 0; j < count && !dead[i]; j++)
      if (j != i && superseder[j] && vc_has(&hist->entries[j].writer->clock, hist->entries[i].writer)) dead[i] = 1;
  for (int i = count - 1; i >= 0; i--)
    if (dead[i]) hist_remove(hist, i);
  free(superseder);
  free(dead);

  // Hard cap. The dropped values stay acceptable, which only loosens the
  // check for this byte.
  if (hist->count > HIST_CAP) {
    m.truncations++;
    if (!hist->init_dead) {
      hist_drop_value(hist, ln->init[index]);
      hist->init_dead = 1;
    }
    for (int i = 0; i < hist->count && hist->count > HIST_CAP / 2;) {
      if (hist->entries[i].known) {
        hist_drop_value(hist, hist->entries[i].value);
        hist_remove(hist, i);
      } else {
        i++;
      }
    }
  }
}

static void hist_add(line* ln, int index, request* writer, uint8_t value, int known) {
  byte_hist* hist = &ln->bytes[index];
  hist_entry entry = {writer, value, (uint8_t)known};
  request_ref(writer);
  PUSH(hist->entries, hist->count, hist->capacity, entry);
  if (hist->count > HIST_PRUNE) prune_byte(ln, index);
}

// ---------------------------------------------------------------------------
// Rule 1: allowed values of one byte

typedef struct byte_verdict {
  int ok;
  int num_unresolved;
  request** unresolved;
} byte_verdict;

// Scratch space sized by the longest history seen. Atomics in flight are
// never pruned, so a hot word can hold many entries.
static struct {
  unsigned char* flags;
  request** unresolved;
  int capacity;
} scratch;

static void scratch_reserve(int count) {
  if (count <= scratch.capacity) return;
  scratch.capacity = 2 * count;
  scratch.flags = xrealloc(scratch.flags, (size_t)scratch.capacity);
  scratch.unresolved = xrealloc(scratch.unresolved, (size_t)scratch.capacity * sizeof(request*));
}

static void judge_byte(const request* reader, line* ln, int index, uint8_t seen, byte_verdict* verdict,
                       uint8_t* allowed) {
  byte_hist* hist = &ln->bytes[index];
  int count = hist->count;
  int any_past = 0;

  scratch_reserve(count);
  unsigned char* in_past = scratch.flags;
  memset(allowed, 0, 256);
  verdict->ok = 0;
  verdict->num_unresolved = 0;
  verdict->unresolved = scratch.unresolved;

  for (int i = 0; i < count; i++) {
    const hist_entry* entry = &hist->entries[i];
    in_past[i] = entry->known && entry->writer != reader && vc_has(&reader->clock, entry->writer);
    any_past |= in_past[i];
  }
  if (!hist->init_dead && !any_past) allowed[ln->init[index]] = 1;

  for (int i = 0; i < count; i++) {
    const hist_entry* entry = &hist->entries[i];
    if (entry->writer == reader) continue;
    int superseded = 0;
    for (int j = 0; j < count && !superseded; j++)
      superseded = j != i && in_past[j] && vc_has(&hist->entries[j].writer->clock, entry->writer);
    if (superseded) continue;
    if (entry->known)
      allowed[entry->value] = 1;
    else
      verdict->unresolved[verdict->num_unresolved++] = entry->writer;
  }

  if (allowed[seen]) {
    verdict->ok = 1;
  } else if (!verdict->num_unresolved && hist_was_dropped(hist, seen)) {
    verdict->ok = 1;
    m.unchecked_bytes++;
  }
}

static void print_byte_story(const request* reader, line* ln, int index, uint8_t seen, const uint8_t* allowed) {
  if (m.printed > m.print_limit) return;
  byte_hist* hist = &ln->bytes[index];
  char text[160], other[160];

  printf("    allowed:");
  int shown = 0;
  for (int v = 0; v < 256 && shown < 12; v++)
    if (allowed[v]) {
      printf(" 0x%02x", v);
      shown++;
    }
  printf("%s\n", shown ? "" : " (none known)");

  if (!hist->init_dead && ln->init[index] == seen) printf("    0x%02x is the initial value\n", seen);
  for (int i = 0; i < hist->count; i++) {
    const hist_entry* entry = &hist->entries[i];
    if (!entry->known || entry->value != seen || entry->writer == reader) continue;
    printf("    0x%02x was written by %s\n", seen, describe(entry->writer, text, sizeof(text)));
    for (int j = 0; j < hist->count; j++) {
      const hist_entry* later = &hist->entries[j];
      if (j != i && later->known && vc_has(&reader->clock, later->writer) &&
          vc_has(&later->writer->clock, entry->writer)) {
        printf("      superseded by %s (0x%02x), which happens before the read\n",
               describe(later->writer, other, sizeof(other)), later->value);
        break;
      }
    }
  }
  for (int j = hist->count - 1, listed = 0; j >= 0 && listed < 6; j--) {
    const hist_entry* entry = &hist->entries[j];
    if (entry->known && entry->writer != reader && vc_has(&reader->clock, entry->writer) && ++listed)
      printf("    happens before the read: %s wrote 0x%02x\n", describe(entry->writer, text, sizeof(text)),
             entry->value);
  }
}

static void defer_byte(request* reader, uint64_t byte_addr, uint8_t seen, const byte_verdict* verdict) {
  deferred* item = xcalloc(1, sizeof(deferred) + (size_t)verdict->num_unresolved * sizeof(request*));
  item->reader = reader;
  item->byte_addr = byte_addr;
  item->seen = seen;
  item->num = verdict->num_unresolved;
  request_ref(reader);
  for (int i = 0; i < item->num; i++) {
    item->candidates[i] = verdict->unresolved[i];
    request_ref(item->candidates[i]);
  }
  item->next = m.deferred_list;
  m.deferred_list = item;
  m.deferred_checks++;
}

// Checks the selected bytes of one read. Bytes whose value may come from an
// atomic that is still in flight are held back until that atomic resolves.
static int check_read(request* reader, line* ln, uint64_t mask, const uint8_t* seen, long long cycle) {
  static uint8_t allowed[256];
  byte_verdict verdict;
  int bad = 0, first_bad = -1;

  for (int i = 0; i < LINE_BYTES; i++) {
    if (!((mask >> i) & 1)) continue;
    m.bytes_checked++;
    judge_byte(reader, ln, i, seen[i], &verdict, allowed);
    if (verdict.ok) continue;
    if (verdict.num_unresolved) {
      defer_byte(reader, ln->addr + (uint64_t)i, seen[i], &verdict);
      continue;
    }
    if (first_bad < 0) first_bad = i;
    bad++;
  }
  if (!bad) return 0;

  char text[160];
  reader->reported = 1;
  judge_byte(reader, ln, first_bad, seen[first_bad], &verdict, allowed);
  violation(KIND_RULE1, cycle, "%s read 0x%02x at byte 0x%010llx, which it may not return (%d bad byte%s)",
            describe(reader, text, sizeof(text)), seen[first_bad],
            (unsigned long long)(ln->addr + (uint64_t)first_bad), bad, bad > 1 ? "s" : "");
  print_byte_story(reader, ln, first_bad, seen[first_bad], allowed);
  return 1;
}

// An atomic has answered: its bytes either take their final value or turn
// out never to have been written. Held-back reads are settled here.
static int resolve_write(request* writer, long long cycle) {
  line* ln = line_get(writer->addr);
  int offset = (int)(writer->addr & (LINE_BYTES - 1));
  int found = 0;

  for (int k = 0; k < (writer->size64 ? 8 : 4); k++) {
    byte_hist* hist = &ln->bytes[offset + k];
    for (int i = 0; i < hist->count; i++) {
      if (hist->entries[i].writer != writer) continue;
      if (writer->writes) {
        hist->entries[i].value = (uint8_t)byte_of(writer->new_value, k);
        hist->entries[i].known = 1;
      } else {
        hist_remove(hist, i);
      }
      break;
    }
  }

  deferred** link = &m.deferred_list;
  while (*link) {
    deferred* item = *link;
    int slot = -1;
    for (int i = 0; i < item->num; i++)
      if (item->candidates[i] == writer) slot = i;
    if (slot < 0) {
      link = &item->next;
      continue;
    }

    int matched = 0;
    uint64_t byte_addr = item->byte_addr;
    if (writer->writes && byte_addr >= writer->addr && byte_addr < writer->addr + (writer->size64 ? 8 : 4))
      matched = byte_of(writer->new_value, (int)(byte_addr - writer->addr)) == item->seen;
    request_unref(item->candidates[slot]);
    item->candidates[slot] = item->candidates[--item->num];

    if (!matched && item->num) {
      link = &item->next;
      continue;
    }

    // A value cut from the byte's history stays acceptable here too
    if (!matched && hist_was_dropped(&line_get(byte_addr)->bytes[byte_addr & (LINE_BYTES - 1)], item->seen)) {
      matched = 1;
      m.unchecked_bytes++;
    }
    if (!matched && !item->reader->reported) {
      char text[160], other[160];
      item->reader->reported = 1;
      found += violation(KIND_RULE1, cycle,
                         "%s read 0x%02x at byte 0x%010llx, and the last atomic it could have come from, %s, "
                         "did not write it",
                         describe(item->reader, text, sizeof(text)), item->seen, (unsigned long long)byte_addr,
                         describe(writer, other, sizeof(other)));
    }
    *link = item->next;
    for (int i = 0; i < item->num; i++) request_unref(item->candidates[i]);
    request_unref(item->reader);
    free(item);
  }
  return found;
}

// ---------------------------------------------------------------------------
// Atomic words and their order
//
// Every word an atomic touches keeps the order of its value-changing writes
// as a chain. entries[0] is the starting value, entries[tail] the latest.
// Writes that leave the value unchanged are kept as floating entries, because
// their position does not matter for values but their release clocks do.

static void word_add_entry(word* w, request* writer, uint64_t value, vclock* relseq, int floating) {
  chain_entry entry = {writer, value, relseq, floating, 0};
  if (writer) request_ref(writer);
  PUSH(w->entries, w->num_entries, w->cap_entries, entry);
  if (!floating) w->tail = w->num_entries - 1;
}

static int words_overlap(uint64_t a, int a_bytes, uint64_t b, int b_bytes) {
  return a < b + (uint64_t)b_bytes && b < a + (uint64_t)a_bytes;
}

static void word_mark_mixed(word* w) {
  if (!w->mixed) m.mixed_words++;
  w->mixed = 1;
  w->block->mixed = 1;
}

// ---------------------------------------------------------------------------
// Order of mixed blocks
//
// Once a block takes atomics of both sizes or plain stores on bytes that
// atomics use, its atomics are ordered together with those stores. An atomic
// is performed at one instant between its request and its response, and a
// store at some instant after its request, so we look for one order of all of
// them in which every atomic reads the bytes left before it and which keeps
// these edges: u goes before x when u happens before x, or when u is an
// atomic answered before x was issued.

static void block_add(block* b, request* r) {
  if (b->untracked) return;
  if (b->num_events == BLOCK_CAP) {
    for (int i = 0; i < b->num_events; i++) request_unref(b->events[i]);
    b->num_events = 0;
    b->untracked = 1;
    return;
  }
  request_ref(r);
  PUSH(b->events, b->num_events, b->cap_events, r);
}

static int by_id(const void* a, const void* b) {
  uint32_t x = (*(request* const*)a)->id, y = (*(request* const*)b)->id;
  return x < y ? -1 : x > y;
}

// The first atomic on a block creates it. Stores that are still in the byte
// histories join as events, and a byte whose history was cut leaves the block
// untracked, because a store it needs may be gone.
static block* block_get(uint64_t addr) {
  uint64_t base = addr & ~7ULL;
  block* b = map_get(&m.blocks, base >> 3);
  if (b) return b;

  b = xcalloc(1, sizeof(block));
  b->addr = base;
  map_put(&m.blocks, base >> 3, b);
  line* ln = line_get(base);
  int offset = (int)(base & (LINE_BYTES - 1));
  memcpy(b->start, &ln->init[offset], 8);
  PUSH(ln->blocks, ln->num_blocks, ln->cap_blocks, b);

  for (int k = 0; k < 8; k++) {
    byte_hist* hist = &ln->bytes[offset + k];
    if (hist->dropped) b->untracked = 1;
    for (int i = 0; i < hist->count; i++) {
      request* writer = hist->entries[i].writer;
      int seen = writer->op != OP_STORE;
      for (int j = 0; j < b->num_events && !seen; j++) seen = b->events[j] == writer;
      if (!seen) block_add(b, writer);
    }
  }
  if (b->untracked) {
    for (int i = 0; i < b->num_events; i++) request_unref(b->events[i]);
    b->num_events = 0;
  }
  qsort(b->events, (size_t)b->num_events, sizeof(request*), by_id);
  return b;
}

// The search keeps two aids besides the block value. Orders already found to
// be dead ends are remembered by the set of placed events and the value, so
// no two paths that reach the same point are followed twice. And every byte
// an atomic reads is pinned once no unplaced event can still write the value
// it returned there. From then on the byte may not change before that
// atomic, so a wrong choice is given up at once rather than many steps later.
//
// The set of placed events is keyed by a 64-bit hash. Two sets that share a
// hash and a value would make a live point look dead, which can only turn a
// pass into a reported failure, never the other way.

typedef struct dead_key {
  uint64_t placed;
  uint64_t value;
} dead_key;

typedef struct order_search {
  block* b;
  request** items;
  int count;
  int* pending_before;
  int** after;
  int* num_after;
  int* used;
  int* order;
  int* best_order;
  int best_depth;
  uint8_t state[8];
  uint64_t* keys;
  uint64_t placed_hash;
  dead_key* dead;
  size_t dead_capacity, dead_count;
  int first_free;
  int** ready;
  long budget;

  // Pins: need[i * 8 + k] is the byte atomic i read at k, writers[] counts
  // the unplaced events that may still write it there, and supplies[j] lists
  // the pairs (i * 8 + k) that event j can write
  uint8_t* need;
  uint8_t* reads;
  int* writers;
  int** supplies;
  int* num_supplies;
  int pin_count[8];
  uint8_t pin_value[8];

  uint32_t* deadline;
  uint64_t* rank;

  // before[] holds, for each event, the events that must come before it,
  // and unplaced_writers[] for each byte the unplaced events that write it
  int row;
  uint64_t* before;
  uint64_t* unplaced_writers;
  uint8_t* effect;
  uint8_t* effect_mask;
  int strategy, undecided;
} order_search;

static int must_precede(const request* u, const request* x) {
  if (vc_has(&x->clock, u)) return 1;
  return u->op == OP_ATOMIC && u->resp_seq < x->id;
}

static uint64_t state_word(const uint8_t* state) {
  uint64_t value = 0;
  memcpy(&value, state, 8);
  return value;
}

// Bytes of the block that an event writes, and the values
static int event_effect(const order_search* s, const request* r, uint8_t* bytes) {
  if (r->op == OP_STORE) {
    int offset = (int)(s->b->addr & (LINE_BYTES - 1));
    int mask = 0;
    for (int k = 0; k < 8; k++)
      if ((r->mask >> (offset + k)) & 1) {
        mask |= 1 << k;
        bytes[k] = r->data[offset + k];
      }
    return mask;
  }
  if (!r->writes) return 0;
  int start = (int)(r->addr & 7);
  for (int k = 0; k < (r->size64 ? 8 : 4); k++) bytes[start + k] = (uint8_t)byte_of(r->new_value, k);
  return (r->size64 ? 0xff : 0xf) << start;
}

static int read_mask(const request* r) {
  if (r->op != OP_ATOMIC) return 0;
  return (r->size64 ? 0xff : 0xf) << (int)(r->addr & 7);
}

static int reads_state(const order_search* s, const request* r) {
  if (r->op != OP_ATOMIC) return 1;
  int start = (int)(r->addr & 7);
  for (int k = 0; k < (r->size64 ? 8 : 4); k++)
    if (s->state[start + k] != byte_of(r->old_value, k)) return 0;
  return 1;
}

static int changes_state(const order_search* s, const request* r) {
  uint8_t bytes[8];
  int mask = event_effect(s, r, bytes);
  for (int k = 0; k < 8; k++)
    if (((mask >> k) & 1) && bytes[k] != s->state[k]) return 1;
  return 0;
}

static size_t dead_slot(const order_search* s, dead_key key) {
  return (size_t)hash_key(key.placed ^ hash_key(key.value)) & (s->dead_capacity - 1);
}

static int dead_lookup(const order_search* s, dead_key key) {
  size_t slot = dead_slot(s, key);
  while (s->dead[slot].placed) {
    if (s->dead[slot].placed == key.placed && s->dead[slot].value == key.value) return 1;
    slot = (slot + 1) & (s->dead_capacity - 1);
  }
  return 0;
}

static void dead_insert(order_search* s, dead_key key) {
  if (2 * (s->dead_count + 1) > s->dead_capacity) {
    dead_key* old = s->dead;
    size_t old_capacity = s->dead_capacity;
    s->dead_capacity *= 2;
    s->dead = xcalloc(s->dead_capacity, sizeof(dead_key));
    for (size_t i = 0; i < old_capacity; i++)
      if (old[i].placed) {
        size_t slot = dead_slot(s, old[i]);
        while (s->dead[slot].placed) slot = (slot + 1) & (s->dead_capacity - 1);
        s->dead[slot] = old[i];
      }
    free(old);
  }
  size_t slot = dead_slot(s, key);
  while (s->dead[slot].placed) {
    if (s->dead[slot].placed == key.placed && s->dead[slot].value == key.value) return;
    slot = (slot + 1) & (s->dead_capacity - 1);
  }
  s->dead[slot] = key;
  s->dead_count++;
}

// A new pin also fails when an unplaced event that must come before the
// atomic writes another value to the byte
static void pin_add(order_search* s, int pair, int* conflict) {
  int i = pair / 8, k = pair % 8;
  uint8_t value = s->need[pair];
  if (s->pin_count[k] && s->pin_value[k] != value) *conflict = 1;
  if (s->state[k] != value) *conflict = 1;
  if (!s->pin_count[k]) s->pin_value[k] = value;
  s->pin_count[k]++;

  const uint64_t* before = &s->before[(size_t)i * s->row];
  const uint64_t* writers = &s->unplaced_writers[(size_t)k * s->row];
  for (int w = 0; w < s->row && !*conflict; w++)
    for (uint64_t bits = before[w] & writers[w]; bits && !*conflict; bits &= bits - 1) {
      int p = w * 64 + __builtin_ctzll(bits);
      *conflict = s->effect[p * 8 + k] != value;
    }
}

// Returns whether the placement breaks a pin, in which case the caller
// takes it back without going further
static int place(order_search* s, int i, uint8_t* saved) {
  uint8_t bytes[8];
  int conflict = 0;
  memcpy(saved, s->state, 8);

  // The atomic's own pins end here
  for (int k = 0; k < 8; k++)
    if (((s->reads[i] >> k) & 1) && !s->writers[i * 8 + k]) s->pin_count[k]--;

  int mask = event_effect(s, s->items[i], bytes);
  for (int k = 0; k < 8; k++)
    if ((mask >> k) & 1) {
      s->state[k] = bytes[k];
      if (s->pin_count[k] && s->pin_value[k] != bytes[k]) conflict = 1;
    }

  for (int k = 0; k < 8; k++)
    if ((mask >> k) & 1) s->unplaced_writers[(size_t)k * s->row + i / 64] &= ~(1ULL << (i % 64));
  for (int n = 0; n < s->num_supplies[i]; n++) {
    int pair = s->supplies[i][n];
    if (--s->writers[pair] == 0 && !s->used[pair / 8]) pin_add(s, pair, &conflict);
  }

  s->used[i] = 1;
  while (s->first_free < s->count && s->used[s->first_free]) s->first_free++;
  s->placed_hash ^= s->keys[i];
  for (int k = 0; k < s->num_after[i]; k++) s->pending_before[s->after[i][k]]--;
  return conflict;
}

static void unplace(order_search* s, int i, const uint8_t* saved) {
  s->used[i] = 0;
  if (i < s->first_free) s->first_free = i;
  s->placed_hash ^= s->keys[i];
  for (int k = 0; k < s->num_after[i]; k++) s->pending_before[s->after[i][k]]++;

  for (int n = s->num_supplies[i] - 1; n >= 0; n--) {
    int pair = s->supplies[i][n];
    if (s->writers[pair]++ == 0 && !s->used[pair / 8]) s->pin_count[pair % 8]--;
  }
  for (int k = 0; k < 8; k++)
    if ((s->effect_mask[i] >> k) & 1) s->unplaced_writers[(size_t)k * s->row + i / 64] |= 1ULL << (i % 64);
  memcpy(s->state, saved, 8);
  for (int k = 0; k < 8; k++)
    if (((s->reads[i] >> k) & 1) && !s->writers[i * 8 + k]) {
      if (!s->pin_count[k]) s->pin_value[k] = s->need[i * 8 + k];
      s->pin_count[k]++;
    }
}

// Whether placing store i lets an atomic that is otherwise ready read the
// bytes it expects
static int enables_atomic(order_search* s, int i, int end) {
  uint8_t saved[8], bytes[8];
  int mask = event_effect(s, s->items[i], bytes);
  int found = 0;
  memcpy(saved, s->state, 8);
  for (int k = 0; k < 8; k++)
    if ((mask >> k) & 1) s->state[k] = bytes[k];
  for (int j = s->first_free; j < end && !found; j++) {
    request* x = s->items[j];
    if (j == i || s->used[j] || x->op != OP_ATOMIC) continue;
    if (s->pending_before[j] > (vc_has(&x->clock, s->items[i]) ? 1 : 0)) continue;
    found = reads_state(s, x);
  }
  memcpy(s->state, saved, 8);
  return found;
}

static int order_step(order_search* s, int depth);

static int try_item(order_search* s, int depth, int i) {
  uint8_t saved[8];
  int found = 0;
  if (!place(s, i, saved)) {
    s->order[depth] = i;
    found = order_step(s, depth + 1);
  }
  unplace(s, i, saved);
  return found;
}

static int order_step(order_search* s, int depth) {
  if (depth > s->best_depth) {
    s->best_depth = depth;
    memcpy(s->best_order, s->order, (size_t)depth * sizeof(int));
  }
  if (depth == s->count) return 1;
  if (--s->budget < 0) return 0;
  dead_key key = {s->placed_hash | 1, state_word(s->state)};
  if (dead_lookup(s, key)) return 0;

  // Items are sorted by request, and nothing issued after the response of
  // an unplaced atomic can come next, which bounds every scan below
  int end = s->first_free;
  uint32_t bound = UINT32_MAX;
  for (; end < s->count && s->items[end]->id < bound; end++)
    if (!s->used[end] && s->items[end]->op == OP_ATOMIC && s->items[end]->resp_seq < bound)
      bound = s->items[end]->resp_seq;

  // An atomic that leaves the bytes as they are can go first without loss of
  // generality, so it is placed without trying the others. A store cannot,
  // because later it may put back bytes that others changed in between.
  for (int i = s->first_free; i < end; i++) {
    request* x = s->items[i];
    if (s->used[i] || s->pending_before[i] || x->op != OP_ATOMIC || !reads_state(s, x) || changes_state(s, x))
      continue;
    int found = try_item(s, depth, i);
    if (!found && s->budget >= 0) dead_insert(s, key);
    return found;
  }

  // Atomics first, in the order of their responses, which is close to the
  // order the banks performed them in. Then stores that let a waiting atomic
  // read its value, then the other stores.
  int num_ready = 0;
  if (!s->ready[depth]) s->ready[depth] = xcalloc((size_t)s->count + 1, sizeof(int));
  for (int i = s->first_free; i < end; i++) {
    request* x = s->items[i];
    if (s->used[i] || s->pending_before[i] || x->op != OP_ATOMIC || !reads_state(s, x)) continue;
    int k = num_ready++;
    while (k > 0 && s->items[s->ready[depth][k - 1]]->resp_seq > x->resp_seq) {
      s->ready[depth][k] = s->ready[depth][k - 1];
      k--;
    }
    s->ready[depth][k] = i;
  }
  for (int k = 0; k < num_ready; k++) {
    if (try_item(s, depth, s->ready[depth][k])) return 1;
    if (s->budget < 0) return 0;
  }

  // The first strategy tries stores by their deadline, the earliest
  // response among the atomics they must precede, since a store can sit in
  // its CU's buffer for a long time. The second tries them in the order of
  // their requests, and the others in an order drawn from the strategy
  // number, so every run is repeatable. Stores that let a waiting atomic go
  // come first, except in every second drawn order.
  num_ready = 0;
  for (int i = s->first_free; i < end; i++) {
    request* x = s->items[i];
    if (s->used[i] || s->pending_before[i] || x->op == OP_ATOMIC) continue;
    uint64_t key = s->strategy == 0 ? s->deadline[i]
                   : s->strategy == 1 ? x->id
                                      : (uint32_t)hash_key(((uint64_t)s->strategy << 32) ^ x->id);
    int enabling_first = s->strategy < 2 || !(s->strategy & 1);
    uint64_t rank = enabling_first ? ((uint64_t)!enables_atomic(s, i, end) << 32) | key : key;
    int k = num_ready++;
    while (k > 0 && s->rank[s->ready[depth][k - 1]] > rank) {
      s->ready[depth][k] = s->ready[depth][k - 1];
      k--;
    }
    s->ready[depth][k] = i;
    s->rank[i] = rank;
  }
  for (int k = 0; k < num_ready; k++) {
    if (try_item(s, depth, s->ready[depth][k])) return 1;
    if (s->budget < 0) return 0;
  }
  dead_insert(s, key);
  return 0;
}

// The order found is replayed from the start before it is trusted, since
// the pins and the dead-end table only ever cut branches and a fault in
// them must not pass a history
static int order_holds(order_search* s) {
  int* position = xcalloc((size_t)s->count + 1, sizeof(int));
  int holds = 1;
  for (int d = 0; d < s->count; d++) position[s->order[d]] = d + 1;
  for (int i = 0; i < s->count; i++) {
    holds &= position[i] > 0;
    for (int k = 0; k < s->num_after[i] && holds; k++) holds = position[i] < position[s->after[i][k]];
  }
  memcpy(s->state, s->b->start, 8);
  for (int d = 0; d < s->count && holds; d++) {
    request* x = s->items[s->order[d]];
    uint8_t bytes[8];
    holds = reads_state(s, x);
    int mask = event_effect(s, x, bytes);
    for (int k = 0; k < 8; k++)
      if ((mask >> k) & 1) s->state[k] = bytes[k];
  }
  memcpy(s->state, s->b->start, 8);
  free(position);
  return holds;
}

// 1, 1, 2, 1, 1, 2, 4, 1, 1, 2, ...
static long luby(long i) {
  for (;;) {
    long k = 1;
    while ((1L << k) - 1 < i) k++;
    if ((1L << k) - 1 == i) return 1L << (k - 1);
    i -= (1L << (k - 1)) - 1;
  }
}

static void report_block(order_search* s, long long cycle) {
  char text[160];
  block* b = s->b;
  int atomics = 0, stores = 0;
  for (int i = 0; i < s->count; i++) atomics += s->items[i]->op == OP_ATOMIC, stores += s->items[i]->op == OP_STORE;
  if (s->undecided)
    violation(KIND_UNDECIDED, cycle,
              "the order of the atomics on block 0x%010llx with its plain stores is undecided after %d steps "
              "(%d atomics, %d stores), which counts as a failure",
              (unsigned long long)b->addr, BLOCK_BUDGET, atomics, stores);
  else
    violation(KIND_RULE2, cycle,
              "atomics on block 0x%010llx cannot be put in one order with its plain stores (%d atomics, %d stores; "
              "an update was lost or an atomic was reordered)",
              (unsigned long long)b->addr, atomics, stores);
  if (m.printed > m.print_limit) return;

  // Replay the longest order found and show where it stops
  memcpy(s->state, b->start, 8);
  int first = s->best_depth > 6 ? s->best_depth - 6 : 0;
  for (int d = 0; d < s->best_depth; d++) {
    request* x = s->items[s->best_order[d]];
    uint8_t bytes[8];
    int mask = event_effect(s, x, bytes);
    for (int k = 0; k < 8; k++)
      if ((mask >> k) & 1) s->state[k] = bytes[k];
    if (d < first) continue;
    if (x->op == OP_ATOMIC)
      printf("    ordered: %s read 0x%llx, wrote 0x%llx\n", describe(x, text, sizeof(text)),
             (unsigned long long)x->old_value, (unsigned long long)x->new_value);
    else
      printf("    ordered: %s\n", describe(x, text, sizeof(text)));
  }
  uint64_t value = 0;
  memcpy(&value, s->state, 8);
  printf("    block then holds 0x%016llx, and none of these can follow:\n", (unsigned long long)value);
  int used_count = 0;
  for (int d = 0; d < s->best_depth; d++) s->used[s->best_order[d]] = 2;
  for (int i = 0; i < s->count && used_count < 8; i++) {
    request* x = s->items[i];
    if (s->used[i] == 2 || x->op != OP_ATOMIC) continue;
    used_count++;
    printf("    %s read 0x%llx, wrote 0x%llx\n", describe(x, text, sizeof(text)),
           (unsigned long long)x->old_value, (unsigned long long)x->new_value);
  }
}

static int block_search(block* b, long long cycle) {
  if (!b->mixed || b->untracked || b->failed) return 0;
  m.block_searches++;
  b->searched = b->num_events;

  order_search s = {0};
  s.b = b;
  s.items = xcalloc((size_t)b->num_events + 1, sizeof(request*));
  for (int i = 0; i < b->num_events; i++) {
    request* r = b->events[i];
    if (r->op == OP_ATOMIC && (!r->done || r->err)) continue;
    s.items[s.count++] = r;
  }
  int n = s.count;
  s.pending_before = xcalloc((size_t)n + 1, sizeof(int));
  s.after = xcalloc((size_t)n + 1, sizeof(int*));
  s.num_after = xcalloc((size_t)n + 1, sizeof(int));
  s.used = xcalloc((size_t)n + 1, sizeof(int));
  s.order = xcalloc((size_t)n + 1, sizeof(int));
  s.best_order = xcalloc((size_t)n + 1, sizeof(int));
  s.keys = xcalloc((size_t)n + 1, sizeof(uint64_t));
  s.ready = xcalloc((size_t)n + 1, sizeof(int*));
  s.dead_capacity = 1 << 12;
  s.dead = xcalloc(s.dead_capacity, sizeof(dead_key));
  memcpy(s.state, b->start, 8);
  struct timespec started, stopped;
  clock_gettime(CLOCK_MONOTONIC, &started);

  s.deadline = xcalloc((size_t)n + 1, sizeof(uint32_t));
  s.rank = xcalloc((size_t)n + 1, sizeof(uint64_t));
  int* scratch_after = xcalloc((size_t)n + 1, sizeof(int));
  for (int i = 0; i < n; i++) {
    int count = 0;
    s.deadline[i] = UINT32_MAX;
    s.keys[i] = hash_key(((uint64_t)s.items[i]->id << 20) ^ 0x5bd1e995ULL);
    for (int j = 0; j < n; j++)
      if (j != i && must_precede(s.items[i], s.items[j])) {
        scratch_after[count++] = j;
        s.pending_before[j]++;
        if (s.items[j]->op == OP_ATOMIC && s.items[j]->resp_seq < s.deadline[i]) s.deadline[i] = s.items[j]->resp_seq;
      }
    s.after[i] = xcalloc((size_t)count + 1, sizeof(int));
    memcpy(s.after[i], scratch_after, (size_t)count * sizeof(int));
    s.num_after[i] = count;
  }
  free(scratch_after);

  // Who may write each byte an atomic read
  s.need = xcalloc((size_t)n * 8 + 1, 1);
  s.reads = xcalloc((size_t)n + 1, 1);
  s.writers = xcalloc((size_t)n * 8 + 1, sizeof(int));
  s.supplies = xcalloc((size_t)n + 1, sizeof(int*));
  s.num_supplies = xcalloc((size_t)n + 1, sizeof(int));
  uint8_t* effect = s.effect = xcalloc((size_t)n * 8 + 1, 1);
  uint8_t* effect_mask = s.effect_mask = xcalloc((size_t)n + 1, 1);
  for (int j = 0; j < n; j++) effect_mask[j] = (uint8_t)event_effect(&s, s.items[j], &effect[j * 8]);
  for (int i = 0; i < n; i++) {
    s.reads[i] = (uint8_t)read_mask(s.items[i]);
    int start = (int)(s.items[i]->addr & 7);
    for (int k = 0; k < 8; k++)
      if ((s.reads[i] >> k) & 1) s.need[i * 8 + k] = (uint8_t)byte_of(s.items[i]->old_value, k - start);
  }

  // Everything that must come after each event, as bit sets. A writer of
  // the right value is no use to atomic i when it must come after i, or
  // when it must come before another write of the byte that in turn must
  // come before i.
  int row = s.row = (n + 63) / 64;
  uint64_t* reach = xcalloc((size_t)n * (size_t)row + 1, sizeof(uint64_t));
  uint64_t* before = s.before = xcalloc((size_t)n * (size_t)row + 1, sizeof(uint64_t));
  s.unplaced_writers = xcalloc((size_t)8 * (size_t)row + 1, sizeof(uint64_t));
  for (int j = 0; j < n; j++)
    for (int k = 0; k < 8; k++)
      if ((effect_mask[j] >> k) & 1) s.unplaced_writers[(size_t)k * row + j / 64] |= 1ULL << (j % 64);
  uint64_t* overwrite = xcalloc((size_t)row + 1, sizeof(uint64_t));
  for (int changed = 1; changed;) {
    changed = 0;
    for (int i = n - 1; i >= 0; i--)
      for (int a = 0; a < s.num_after[i]; a++) {
        int j = s.after[i][a];
        uint64_t* to = &reach[(size_t)i * row];
        uint64_t bit = 1ULL << (j % 64);
        if (!(to[j / 64] & bit)) changed = 1;
        to[j / 64] |= bit;
        for (int w = 0; w < row; w++) {
          uint64_t merged = to[w] | reach[(size_t)j * row + w];
          changed |= merged != to[w];
          to[w] = merged;
        }
      }
  }
  for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++)
      if ((reach[(size_t)i * row + j / 64] >> (j % 64)) & 1) before[(size_t)j * row + i / 64] |= 1ULL << (i % 64);

  int* capacity = xcalloc((size_t)n + 1, sizeof(int));
  for (int i = 0; i < n; i++)
    for (int k = 0; k < 8; k++) {
      if (!((s.reads[i] >> k) & 1)) continue;
      memset(overwrite, 0, (size_t)row * sizeof(uint64_t));
      for (int p = 0; p < n; p++)
        if (((before[(size_t)i * row + p / 64] >> (p % 64)) & 1) && ((effect_mask[p] >> k) & 1) &&
            effect[p * 8 + k] != s.need[i * 8 + k])
          overwrite[p / 64] |= 1ULL << (p % 64);
      for (int j = 0; j < n; j++) {
        if (j == i || !((effect_mask[j] >> k) & 1) || effect[j * 8 + k] != s.need[i * 8 + k]) continue;
        if ((reach[(size_t)i * row + j / 64] >> (j % 64)) & 1) continue;
        int hidden = 0;
        for (int w = 0; w < row && !hidden; w++) hidden = (reach[(size_t)j * row + w] & overwrite[w]) != 0;
        if (hidden) continue;
        PUSH(s.supplies[j], s.num_supplies[j], capacity[j], i * 8 + k);
        s.writers[i * 8 + k]++;
      }
    }
  free(capacity);
  free(reach);
  free(overwrite);
  int conflict = 0;
  for (int i = 0; i < n; i++)
    for (int k = 0; k < 8; k++)
      if (((s.reads[i] >> k) & 1) && !s.writers[i * 8 + k]) pin_add(&s, i * 8 + k, &conflict);

  // One wrong store placed early can cost more steps than the limit, and
  // which store order avoids it differs from history to history. So the
  // search restarts with a new strategy after slices of the step limit that
  // follow the Luby sequence. Dead ends are only recorded once fully
  // explored, so the table carries over. A slice that ends without running
  // out of steps has decided.
  int found = 0;
  long steps = 0;
  for (int round = 0; !conflict && !found && steps < BLOCK_BUDGET; round++) {
    long slice = (long)BLOCK_FIRST_SLICE * luby(round + 1);
    if (slice > BLOCK_BUDGET - steps) slice = BLOCK_BUDGET - steps;
    s.strategy = round;
    s.budget = slice;
    found = order_step(&s, 0);
    steps += slice - (s.budget < 0 ? 0 : s.budget);
    if (s.budget >= 0) break;
  }
  s.undecided = !conflict && !found && s.budget < 0;
  clock_gettime(CLOCK_MONOTONIC, &stopped);
  double seconds = (double)(stopped.tv_sec - started.tv_sec) + 1e-9 * (double)(stopped.tv_nsec - started.tv_nsec);
  m.block_steps += steps;
  m.block_seconds += seconds;
  if (steps > m.block_steps_max) m.block_steps_max = steps;
  if (seconds > m.block_seconds_max) m.block_seconds_max = seconds;
  if (s.undecided) m.blocks_undecided++;
  if (found && !order_holds(&s)) {
    found = 0;
    m.blocks_undecided++;
    violation(KIND_UNDECIDED, cycle, "the order found for block 0x%010llx does not hold when replayed (a fault of the model)",
              (unsigned long long)b->addr);
    b->failed = 1;
  } else if (found) {
    if (!b->ordered) m.blocks_ordered++;
    b->ordered = 1;
  } else {
    b->failed = 1;
    report_block(&s, cycle);
  }

  for (int i = 0; i <= n; i++) free(s.ready[i]);
  free(s.ready);
  for (int i = 0; i < n; i++) free(s.after[i]);
  free(s.after);
  free(s.items);
  free(s.pending_before);
  free(s.num_after);
  free(s.used);
  free(s.order);
  free(s.best_order);
  free(s.keys);
  free(s.dead);
  for (int i = 0; i < n; i++) free(s.supplies[i]);
  free(s.supplies);
  free(s.num_supplies);
  free(s.need);
  free(s.reads);
  free(s.deadline);
  free(s.rank);
  free(s.before);
  free(s.unplaced_writers);
  free(s.effect);
  free(s.effect_mask);
  free(s.writers);
  return !found;
}

// Searches run when nothing is in flight on the block and its history has
// doubled since the last one, so the work stays quadratic overall
static int block_maybe_search(block* b, long long cycle) {
  if (!b->mixed || b->active || b->untracked || b->failed) return 0;
  if (b->num_events < BLOCK_FIRST_SEARCH || b->num_events < 2 * b->searched) return 0;
  return block_search(b, cycle);
}

static word* word_get(uint64_t addr, int size64) {
  uint64_t key = (addr << 1) | (uint64_t)(size64 & 1);
  word* w = map_get(&m.words, key);
  if (w) return w;

  w = xcalloc(1, sizeof(word));
  w->addr = addr;
  w->size64 = size64;
  w->bytes = size64 ? 8 : 4;
  w->block = block_get(addr);
  map_put(&m.words, key, w);

  // Starting value
  line* ln = line_get(addr);
  int offset = (int)(addr & (LINE_BYTES - 1));
  uint64_t value = 0;
  int plain_writes = 0;
  for (int k = 0; k < w->bytes; k++) {
    value |= (uint64_t)ln->init[offset + k] << (8 * k);
    plain_writes |= ln->bytes[offset + k].count > 0 || ln->bytes[offset + k].init_dead;
  }
  w->root_known = !plain_writes;
  word_add_entry(w, NULL, value, NULL, 0);

  // A store issued before the first atomic may still land after some of
  // them, so such a word is mixed from the start
  if (plain_writes) word_mark_mixed(w);

  // Atomics of two sizes on the same bytes cannot share one chain
  for (int i = 0; i < ln->num_words; i++)
    if (words_overlap(ln->words[i]->addr, ln->words[i]->bytes, addr, w->bytes)) {
      word_mark_mixed(ln->words[i]);
      word_mark_mixed(w);
    }
  PUSH(ln->words, ln->num_words, ln->cap_words, w);
  return w;
}

static void list_remove(request** list, int* count, request* r) {
  for (int i = 0; i < *count; i++)
    if (list[i] == r) {
      memmove(&list[i], &list[i + 1], (size_t)(*count - i - 1) * sizeof(request*));
      (*count)--;
      return;
    }
}

static uint64_t amo_apply(int amo, int size64, uint64_t old, uint64_t operand, uint64_t compare, int* writes) {
  uint64_t mask = word_mask(size64);
  int64_t signed_old = size64 ? (int64_t)old : (int64_t)(int32_t)(uint32_t)old;
  int64_t signed_operand = size64 ? (int64_t)operand : (int64_t)(int32_t)(uint32_t)operand;
  old &= mask;
  operand &= mask;
  compare &= mask;
  *writes = 1;
  switch (amo) {
    case AMO_LOAD:
      *writes = 0;
      return old;
    case AMO_STORE:
    case AMO_XCHG:
      return operand;
    case AMO_ADD:
      return (old + operand) & mask;
    case AMO_SMIN:
      return signed_operand < signed_old ? operand : old;
    case AMO_SMAX:
      return signed_operand > signed_old ? operand : old;
    case AMO_UMIN:
      return operand < old ? operand : old;
    case AMO_UMAX:
      return operand > old ? operand : old;
    case AMO_CAS:
      *writes = old == compare;
      return *writes ? operand : old;
    default:
      *writes = 0;
      return old;
  }
}

// An atomic still in flight whose result could be this value
static int may_produce(const request* r, uint64_t value) {
  switch (r->amo) {
    case AMO_LOAD:
      return 0;
    case AMO_STORE:
    case AMO_XCHG:
    case AMO_CAS:
      return (r->operand & word_mask(r->size64)) == value;
    default:
      return 1;
  }
}

static int continues_release_sequence(const request* r) { return r->writes && r->amo != AMO_STORE; }

// Writes that this atomic may have read from, other than chain entries
static void meet_in_flight(const word* w, const request* reader, uint64_t value, meet_state* state) {
  for (int i = 0; i < w->num_pending; i++)
    if (w->pending[i] != reader && w->pending[i]->new_value == value) meet_consider(state, w->pending[i]->own_release);
  for (int i = 0; i < w->num_active; i++)
    if (w->active[i] != reader && may_produce(w->active[i], value)) meet_consider(state, w->active[i]->own_release);
}

// Entries after this index were appended while another atomic could have
// produced the same old value, so their order is still a guess
static int unsettled_from(const word* w) {
  for (int i = 1; i <= w->tail; i++)
    if (w->entries[i].uncertain && !w->entries[i].floating) return i - 1;
  return w->tail;
}

// Every chain entry from the latest one that happens before the reader up to
// the end may still be read (an atomic may not read past a write of its word
// that happens before it). The floor is only trusted in the settled part.
static void meet_chain(const word* w, const request* reader, uint64_t value, meet_state* state) {
  int floor_found = 0;
  int settled = unsettled_from(w);
  for (int i = w->num_entries - 1; i >= 0; i--) {
    const chain_entry* entry = &w->entries[i];
    int root = entry->writer == NULL;
    if ((root && !w->root_known) || entry->value == value) meet_consider(state, entry->relseq);
    if (i <= settled && !entry->floating && (root || vc_has(&reader->clock, entry->writer))) {
      floor_found = 1;
      break;
    }
  }
  if (!floor_found && w->truncated) meet_consider(state, NULL);
}

// The floor above trusts the chain order, which is only a guess while
// atomics with equal values (A-B-A) answer out of order. Before a read is
// called wrong we also try the plain rule: an entry is out only when a write
// that happens before the reader happens after it.
static void meet_chain_loose(const word* w, const request* reader, uint64_t value, meet_state* state) {
  int first = w->num_entries > HB_WINDOW ? w->num_entries - HB_WINDOW : 0;
  int any_past = 0;
  for (int j = first; j < w->num_entries; j++)
    any_past |= w->entries[j].writer && vc_has(&reader->clock, w->entries[j].writer);

  for (int i = w->num_entries - 1; i >= first; i--) {
    const chain_entry* entry = &w->entries[i];
    if (!entry->writer) {
      if (!any_past && (!w->root_known || entry->value == value)) meet_consider(state, entry->relseq);
      continue;
    }
    if (entry->value != value) continue;
    int superseded = 0;
    if (vc_has(&reader->clock, entry->writer))
      for (int j = first; j < w->num_entries && !superseded; j++) {
        const request* later = w->entries[j].writer;
        superseded = j != i && later && vc_has(&reader->clock, later) && vc_has(&later->clock, entry->writer);
      }
    if (!superseded) meet_consider(state, entry->relseq);
  }
}

static void print_chain(const word* w, const request* reader) {
  if (m.printed > m.print_limit) return;
  char text[160];
  int shown = 0;
  for (int i = w->num_entries - 1; i >= 0 && shown < 12; i--, shown++) {
    const chain_entry* entry = &w->entries[i];
    int floor = !entry->floating && (!entry->writer || vc_has(&reader->clock, entry->writer));
    printf("    %s0x%llx from %s%s\n", entry->floating ? "(unordered) " : "", (unsigned long long)entry->value,
           describe(entry->writer, text, sizeof(text)), floor ? ", happens before the atomic" : "");
    if (floor) break;
  }
  for (int i = 0; i < w->num_pending; i++)
    if (w->pending[i] != reader)
      printf("    not yet ordered: %s read 0x%llx, wrote 0x%llx\n", describe(w->pending[i], text, sizeof(text)),
             (unsigned long long)w->pending[i]->old_value, (unsigned long long)w->pending[i]->new_value);
}

static int tail_matches(const word* w, uint64_t value) {
  const chain_entry* tail = &w->entries[w->tail];
  return (tail->writer == NULL && !w->root_known) || tail->value == value;
}

// A write may not go before anything in flight on this word that happens
// before it
static int blocked(const word* w, const request* r) {
  for (int i = 0; i < w->num_pending; i++)
    if (w->pending[i] != r && vc_has(&r->clock, w->pending[i])) return 1;
  for (int i = 0; i < w->num_active; i++)
    if (w->active[i] != r && w->active[i]->amo != AMO_LOAD && vc_has(&r->clock, w->active[i])) return 1;
  return 0;
}

static vclock* make_relseq(const request* r, const meet_state* predecessor) {
  int inherit = continues_release_sequence(r) && predecessor->any && !predecessor->bottom;
  if (!r->own_release && !inherit) return NULL;
  vclock* relseq = vc_copy(inherit ? &predecessor->clock : r->own_release);
  if (inherit && r->own_release) vc_join(relseq, r->own_release);
  return relseq;
}

static void append_tail(word* w, request* r) {
  meet_state predecessor = {.any = 0};
  meet_state rivals = {.any = 0};
  meet_consider(&predecessor, w->entries[w->tail].relseq);
  for (int i = unsettled_from(w); i < w->num_entries; i++)
    if (i != w->tail && w->entries[i].value == r->old_value) {
      meet_consider(&predecessor, w->entries[i].relseq);
      rivals.any = 1;
    }
  meet_in_flight(w, r, r->old_value, &predecessor);
  meet_in_flight(w, r, r->old_value, &rivals);

  if (w->entries[w->tail].writer == NULL && !w->root_known) {
    w->entries[w->tail].value = r->old_value;
    w->root_known = 1;
  }
  word_add_entry(w, r, r->new_value, make_relseq(r, &predecessor), 0);
  w->entries[w->tail].uncertain = rivals.any;
  r->placed = 1;

  if (placed_acquire.target == r) {
    placed_acquire.have = predecessor.any && !predecessor.bottom;
    if (placed_acquire.have) placed_acquire.clock = predecessor.clock;
  }
}

static void drain(word* w) {
  for (;;) {
    request* best = NULL;
    for (int i = 0; i < w->num_pending && !best; i++) {
      request* p = w->pending[i];
      const request* previous = w->entries[w->tail].writer;
      if (!tail_matches(w, p->old_value)) continue;
      if (previous && previous->id > p->resp_seq) continue;
      if (blocked(w, p)) continue;
      best = p;
    }
    if (!best) return;
    list_remove(w->pending, &w->num_pending, best);
    append_tail(w, best);
    request_unref(best);
  }
}

// Search for an order of the unsettled part of the chain
typedef struct search {
  request** items;
  int* used;
  int* order;
  int count;
  long budget;
} search;

static int search_step(search* s, int depth, uint64_t value, int wildcard, const request* previous) {
  if (depth == s->count) return 1;
  if (--s->budget < 0) return 0;
  for (int i = 0; i < s->count; i++) {
    request* x = s->items[i];
    if (s->used[i] || (!wildcard && x->old_value != value)) continue;
    if (previous && previous->id > x->resp_seq) continue;
    int before = 0;
    for (int k = 0; k < s->count && !before; k++)
      before = k != i && !s->used[k] && vc_has(&x->clock, s->items[k]);
    if (before) continue;
    s->used[i] = 1;
    s->order[depth] = i;
    if (search_step(s, depth + 1, x->new_value, 0, x)) return 1;
    s->used[i] = 0;
    if (s->budget < 0) return 0;
  }
  return 0;
}

static void report_lost(word* w, request** items, int count, int out_of_budget, long long cycle) {
  char text[160];
  if (out_of_budget)
    violation(KIND_UNDECIDED, cycle,
              "the order of the atomics on %d-byte word 0x%010llx from value 0x%llx is undecided after %d steps, "
              "which counts as a failure",
              w->bytes, (unsigned long long)w->addr, (unsigned long long)w->entries[w->tail].value, SEARCH_BUDGET);
  else
    violation(KIND_RULE2, cycle,
              "atomics on %d-byte word 0x%010llx cannot be put in one order from value 0x%llx "
              "(an update was lost or an old value is wrong)",
              w->bytes, (unsigned long long)w->addr, (unsigned long long)w->entries[w->tail].value);
  if (m.printed > m.print_limit) return;
  if (w->entries[w->tail].writer)
    printf("    latest: %s wrote 0x%llx\n", describe(w->entries[w->tail].writer, text, sizeof(text)),
           (unsigned long long)w->entries[w->tail].value);
  for (int i = 0; i < count && i < 12; i++) {
    int shared = 0;
    for (int k = 0; k < count; k++) shared |= k != i && items[k]->old_value == items[i]->old_value;
    printf("    %s read 0x%llx, wrote 0x%llx%s\n", describe(items[i], text, sizeof(text)),
           (unsigned long long)items[i]->old_value, (unsigned long long)items[i]->new_value,
           shared ? "  <- same predecessor as another" : "");
  }
  if (count > 12) printf("    ... %d more\n", count - 12);
}

// Last chain entry whose place is fixed. An entry appended while another
// atomic in flight could also have produced its old value may belong further
// back, so everything from the first such entry on can still move.
static int settled_prefix(const word* w, uint32_t min_issue) {
  int anchor = w->tail;
  for (int i = 1; i <= w->tail; i++)
    if (w->entries[i].uncertain && !w->entries[i].floating) {
      anchor = i - 1;
      break;
    }
  while (anchor > 0) {
    const chain_entry* entry = &w->entries[anchor];
    if (!entry->floating && (!entry->writer || entry->writer->resp_seq < min_issue)) break;
    anchor--;
  }
  return anchor;
}

// Orders the chain entries that may still move together with the pending
// writes. It runs only once nothing is in flight on the word, because an
// order picked earlier can put an entry after one that an atomic still in
// flight belongs before. A failure is then a lost update, and the pending
// writes are appended so that checking goes on.
static int repair(word* w, int final, long long cycle) {
  if (!w->num_pending || (w->num_active && !final)) return 0;

  uint32_t min_issue = UINT32_MAX;
  for (int i = 0; i < w->num_pending; i++)
    if (w->pending[i]->id < min_issue) min_issue = w->pending[i]->id;
  for (int i = 0; i < w->num_active; i++)
    if (w->active[i]->id < min_issue) min_issue = w->active[i]->id;
  int anchor = settled_prefix(w, min_issue);

  search s = {0};
  int capacity = w->num_entries + w->num_pending;
  s.items = xcalloc((size_t)capacity, sizeof(request*));
  s.used = xcalloc((size_t)capacity, sizeof(int));
  s.order = xcalloc((size_t)capacity, sizeof(int));
  for (int i = anchor + 1; i < w->num_entries; i++)
    if (!w->entries[i].floating) s.items[s.count++] = w->entries[i].writer;
  for (int i = 0; i < w->num_pending; i++) s.items[s.count++] = w->pending[i];
  s.budget = SEARCH_BUDGET;

  const chain_entry* start = &w->entries[anchor];
  int wildcard = start->writer == NULL && !w->root_known;
  int found = search_step(&s, 0, start->value, wildcard, start->writer);
  int result = 0;

  // Rebuild everything after the anchor
  chain_entry* floating = NULL;
  int num_floating = 0, cap_floating = 0;
  for (int i = anchor + 1; i < w->num_entries; i++) {
    if (w->entries[i].floating)
      PUSH(floating, num_floating, cap_floating, w->entries[i]);
    else
      free(w->entries[i].relseq);
  }
  for (int i = 0; i < s.count; i++) request_ref(s.items[i]);
  for (int i = anchor + 1; i < w->num_entries; i++)
    if (!w->entries[i].floating) request_unref(w->entries[i].writer);
  for (int i = 0; i < w->num_pending; i++) request_unref(w->pending[i]);
  w->num_entries = anchor + 1;
  w->tail = anchor;
  w->num_pending = 0;

  if (!found) {
    report_lost(w, s.items, s.count, s.budget < 0, cycle);
    result = 1;
    for (int i = 0; i < s.count; i++) s.order[i] = i;
  }
  if (wildcard && s.count) {
    w->entries[0].value = s.items[s.order[0]]->old_value;
    w->root_known = 1;
  }
  for (int i = 0; i < s.count; i++) {
    request* x = s.items[s.order[i]];
    meet_state predecessor = {.any = 0};
    meet_consider(&predecessor, w->entries[w->tail].relseq);
    for (int k = 0; k < w->num_active; k++)
      if (may_produce(w->active[k], x->old_value)) meet_consider(&predecessor, w->active[k]->own_release);
    word_add_entry(w, x, x->new_value, make_relseq(x, &predecessor), 0);
    x->placed = 1;
    request_unref(x);
  }
  for (int i = 0; i < num_floating; i++) {
    PUSH(w->entries, w->num_entries, w->cap_entries, floating[i]);
  }
  free(floating);
  for (int i = 0; i < w->num_entries; i++) w->entries[i].uncertain = 0;

  free(s.items);
  free(s.used);
  free(s.order);
  return result;
}

// Old settled entries go once the chain is long. A read that reaches past
// them is then accepted.
static void compact(word* w) {
  if (w->num_entries <= CHAIN_CAP) return;

  uint32_t min_issue = UINT32_MAX;
  for (int i = 0; i < w->num_pending; i++)
    if (w->pending[i]->id < min_issue) min_issue = w->pending[i]->id;
  for (int i = 0; i < w->num_active; i++)
    if (w->active[i]->id < min_issue) min_issue = w->active[i]->id;
  int settled = settled_prefix(w, min_issue);
  int drop = w->num_entries - CHAIN_CAP / 2;
  if (drop > settled) drop = settled;
  if (drop <= 0) return;

  for (int i = 0; i < drop; i++) {
    if (w->entries[i].writer) request_unref(w->entries[i].writer);
    free(w->entries[i].relseq);
  }
  memmove(w->entries, w->entries + drop, (size_t)(w->num_entries - drop) * sizeof(chain_entry));
  w->num_entries -= drop;
  w->tail -= drop;
  w->truncated = 1;
}

// Rule 2 work for one answered atomic. The meet of the release clocks of
// every write it may have read from goes to *acquired.
static int chain_complete(word* w, request* r, meet_state* acquired, long long cycle) {
  char text[160];
  int found = 0;

  if (!r->changing) {
    meet_chain(w, r, r->old_value, acquired);
    meet_in_flight(w, r, r->old_value, acquired);
    if (!acquired->any) meet_chain_loose(w, r, r->old_value, acquired);
    if (!acquired->any) {
      found += violation(KIND_RULE2, cycle,
                         "%s returned 0x%llx, which word 0x%010llx never holds where this atomic may read it "
                         "(latest value 0x%llx)",
                         describe(r, text, sizeof(text)), (unsigned long long)r->old_value,
                         (unsigned long long)w->addr, (unsigned long long)w->entries[w->tail].value);
      print_chain(w, r);
    }
    if (r->writes) {
      meet_state predecessor = *acquired;
      int at_tail = tail_matches(w, r->old_value) && !blocked(w, r) && !w->num_pending;
      if (at_tail && w->entries[w->tail].writer == NULL && !w->root_known) {
        w->entries[w->tail].value = r->old_value;
        w->root_known = 1;
      }
      word_add_entry(w, r, r->new_value, make_relseq(r, &predecessor), !at_tail);
      r->placed = 1;
    }
  } else {
    request_ref(r);
    PUSH(w->pending, w->num_pending, w->cap_pending, r);
    placed_acquire.target = r;
    placed_acquire.have = 0;
    drain(w);
    if (r->placed) {
      // Placed on this call: the predecessor meet is exact enough
      if (placed_acquire.target == r && placed_acquire.have) {
        meet_consider(acquired, &placed_acquire.clock);
      } else {
        meet_chain(w, r, r->old_value, acquired);
        meet_in_flight(w, r, r->old_value, acquired);
      }
    } else {
      meet_chain(w, r, r->old_value, acquired);
      meet_in_flight(w, r, r->old_value, acquired);
      if (!acquired->any) meet_chain_loose(w, r, r->old_value, acquired);
      if (!acquired->any) {
        found += violation(KIND_RULE2, cycle,
                           "%s returned 0x%llx, which word 0x%010llx never holds where this atomic may read it "
                           "(latest value 0x%llx)",
                           describe(r, text, sizeof(text)), (unsigned long long)r->old_value,
                           (unsigned long long)w->addr, (unsigned long long)w->entries[w->tail].value);
        print_chain(w, r);
        list_remove(w->pending, &w->num_pending, r);
        append_tail(w, r);
        request_unref(r);
      }
    }
    placed_acquire.target = NULL;
  }

  drain(w);
  found += repair(w, 0, cycle);
  compact(w);
  return found;
}

// ---------------------------------------------------------------------------
// Setup

static void free_all(void) {
  for (size_t i = 0; i < m.lines.capacity; i++) {
    line* ln = m.lines.values ? m.lines.values[i] : NULL;
    if (!ln) continue;
    for (int b = 0; b < LINE_BYTES; b++) {
      for (int k = 0; k < ln->bytes[b].count; k++) request_unref(ln->bytes[b].entries[k].writer);
      free(ln->bytes[b].entries);
      free(ln->bytes[b].dropped);
    }
    free(ln->words);
    free(ln->blocks);
    free(ln);
  }
  for (size_t i = 0; i < m.words.capacity; i++) {
    word* w = m.words.values ? m.words.values[i] : NULL;
    if (!w) continue;
    for (int k = 0; k < w->num_entries; k++) {
      if (w->entries[k].writer) request_unref(w->entries[k].writer);
      free(w->entries[k].relseq);
    }
    for (int k = 0; k < w->num_pending; k++) request_unref(w->pending[k]);
    free(w->entries);
    free(w->pending);
    free(w->active);
    free(w);
  }
  while (m.deferred_list) {
    deferred* item = m.deferred_list;
    m.deferred_list = item->next;
    for (int i = 0; i < item->num; i++) request_unref(item->candidates[i]);
    request_unref(item->reader);
    free(item);
  }
  for (size_t i = 0; i < m.blocks.capacity; i++) {
    block* b = m.blocks.values ? m.blocks.values[i] : NULL;
    if (!b) continue;
    for (int k = 0; k < b->num_events; k++) request_unref(b->events[k]);
    free(b->events);
    free(b);
  }
  map_free(&m.lines);
  map_free(&m.words);
  map_free(&m.blocks);

  // Whatever is left is held only by the outstanding table
  while (m.live.live_next != &m.live) {
    request* r = m.live.live_next;
    r->refs = 1;
    request_unref(r);
  }
  for (int t = 0; t < MAX_THREADS; t++) free(m.release_fence[t]);
}

void rz_ref_init(int num_cu, int num_banks) {
  if (trace()) fprintf(trace_file, "init %d %d\n", num_cu, num_banks);
  if (m.initialized) free_all();
  memset(&m, 0, sizeof(m));
  m.live.live_next = m.live.live_prev = &m.live;
  m.num_cu = num_cu < 1 ? 1 : num_cu > MAX_CU ? MAX_CU : num_cu;
  m.num_banks = num_banks;
  m.num_threads = m.num_cu * WAVEFRONTS;
  m.print_limit = 100;
  m.initialized = 1;
}

static void ensure_init(void) {
  if (!m.initialized) rz_ref_init(MAX_CU, 8);
}

void rz_ref_mem_init(long long line_addr, const svBitVecVal* line512) {
  ensure_init();
  if (trace()) {
    fprintf(trace_file, "mem %llx", (unsigned long long)line_addr);
    trace_line(trace_file, line512);
    fputc('\n', trace_file);
  }
  line* ln = line_get((uint64_t)line_addr);
  unpack_line(line512, ln->init);
}

void rz_ref_poison_line(long long line_addr) {
  ensure_init();
  if (trace()) fprintf(trace_file, "poison %llx\n", (unsigned long long)line_addr);
  line_get((uint64_t)line_addr)->poisoned = 1;
}

void rz_ref_unpoison_line(long long line_addr) {
  ensure_init();
  if (trace()) fprintf(trace_file, "unpoison %llx\n", (unsigned long long)line_addr);
  line_get((uint64_t)line_addr)->poisoned = 0;
}

void rz_ref_set_print_limit(int limit) {
  ensure_init();
  if (trace()) fprintf(trace_file, "limit %d\n", limit);
  m.print_limit = limit < 0 ? 0 : limit;
}

// ---------------------------------------------------------------------------
// Requests

int rz_ref_issue(int cu, int wf, int tag, int op, long long addr, const svBitVecVal* mask64,
                 const svBitVecVal* data512, int amo, int size64, long long operand, long long compare,
                 int order, int scope, long long cycle) {
  ensure_init();
  if (trace()) {
    fprintf(trace_file, "issue %d %d %d %d %llx %llx", cu, wf, tag, op, (unsigned long long)addr,
            (unsigned long long)unpack_mask(mask64));
    trace_line(trace_file, data512);
    fprintf(trace_file, " %d %d %llx %llx %d %d %lld\n", amo, size64, (unsigned long long)operand,
            (unsigned long long)compare, order, scope, cycle);
  }
  m.requests++;
  if (cu < 0 || cu >= m.num_cu || wf < 0 || wf >= WAVEFRONTS || tag < 0 || tag >= NUM_TAGS || op < 0 || op > 3)
    return violation(KIND_USAGE, cycle, "request with cu %d wf %d tag %d op %d is out of range", cu, wf, tag, op);

  char text[160];
  int found = 0;
  if (m.outstanding[cu][tag])
    return violation(KIND_USAGE, cycle, "cu%d reused tag 0x%02x while %s is outstanding", cu, tag,
                     describe(m.outstanding[cu][tag], text, sizeof(text)));

  int thread = cu * WAVEFRONTS + wf;
  request* r = request_new();
  r->id = ++m.seq;
  r->resp_seq = NOT_ANSWERED;
  r->cu = cu;
  r->wf = wf;
  r->thread = thread;
  r->tag = tag;
  r->op = op;
  r->amo = amo;
  r->size64 = size64 != 0;
  r->order = order & 3;
  r->scope = scope & 3;
  r->addr = (uint64_t)addr & ADDR_MASK;
  r->mask = unpack_mask(mask64);
  unpack_line(data512, r->data);
  r->operand = (uint64_t)operand & word_mask(r->size64);
  r->compare = (uint64_t)compare & word_mask(r->size64);
  r->issue_cycle = cycle;
  r->acquire = (op == OP_ATOMIC || op == OP_FENCE) && (r->order & ORDER_ACQUIRE_BIT);
  r->release = (op == OP_ATOMIC || op == OP_FENCE) && (r->order & ORDER_RELEASE_BIT);

  // CU contract
  if (m.thread_acquires[thread])
    found += violation(KIND_USAGE, cycle, "%s issued while an acquire of its wavefront is outstanding",
                       describe(r, text, sizeof(text)));
  if (r->release && m.thread_outstanding[thread])
    found += violation(KIND_USAGE, cycle, "release %s issued with %d earlier requests of its wavefront outstanding",
                       describe(r, text, sizeof(text)), m.thread_outstanding[thread]);

  // Past of this request
  vclock* own = &m.thread_clock[thread];
  own->prefix[thread] = r->id;
  r->clock = *own;
  if (op == OP_LOAD || op == OP_ATOMIC) vc_join(&r->clock, &m.store_visible[cu]);

  switch (op) {
    case OP_STORE: {
      line* ln = line_get(r->addr);
      for (int i = 0; i < LINE_BYTES; i++)
        if ((r->mask >> i) & 1) hist_add(ln, i, r, r->data[i], 1);
      for (int i = 0; i < ln->num_blocks; i++)
        if ((0xffULL << (ln->blocks[i]->addr & (LINE_BYTES - 1))) & r->mask) block_add(ln->blocks[i], r);
      for (int i = 0; i < ln->num_words; i++) {
        word* w = ln->words[i];
        uint64_t bytes = (w->bytes == 8 ? 0xffULL : 0xfULL) << (w->addr & (LINE_BYTES - 1));
        if (!(bytes & r->mask)) continue;
        if (w->issued)
          word_mark_mixed(w);
        else
          w->root_known = 0;
      }
      break;
    }
    case OP_ATOMIC: {
      int bytes = r->size64 ? 8 : 4;
      r->bad_atomic = amo < 0 || amo > AMO_LAST || (r->addr % (uint64_t)bytes) != 0;
      if (r->bad_atomic) break;
      word* w = word_get(r->addr, r->size64);
      r->word = w;
      w->issued++;
      w->block->active++;
      block_add(w->block, r);
      request_ref(r);
      PUSH(w->active, w->num_active, w->cap_active, r);
      if (amo != AMO_LOAD) {
        line* ln = line_get(r->addr);
        for (int k = 0; k < bytes; k++) hist_add(ln, (int)(r->addr & (LINE_BYTES - 1)) + k, r, 0, 0);
        if (r->release) {
          r->own_release = vc_copy(&r->clock);
          vc_add_extra(r->own_release, r->id);
        } else if (m.release_fence[thread]) {
          r->own_release = vc_copy(m.release_fence[thread]);
          vc_add_extra(r->own_release, r->id);
        }
      }
      break;
    }
    case OP_FENCE:
      if (r->release) r->own_release = vc_copy(&r->clock);
      if (r->acquire) r->fence_acquire = vc_copy(&m.fence_pending[thread]);
      break;
    default:
      break;
  }

  m.thread_outstanding[thread]++;
  if (r->acquire) m.thread_acquires[thread]++;
  m.outstanding[cu][tag] = r;
  return found;
}

static int complete_atomic(request* r, const uint8_t* bytes, int err, int poisoned, long long cycle) {
  char text[160];
  int found = 0;
  uint64_t raw = 0;
  for (int k = 0; k < 8; k++) raw |= (uint64_t)bytes[k] << (8 * k);

  if (r->bad_atomic) {
    if (!err)
      found += violation(KIND_ERR, cycle, "%s is misaligned or has an unknown opcode and must get err",
                         describe(r, text, sizeof(text)));
    else if (raw)
      found += violation(KIND_ERR, cycle, "%s got err with nonzero data 0x%llx", describe(r, text, sizeof(text)),
                         (unsigned long long)raw);
    return found;
  }

  word* w = r->word;
  list_remove(w->active, &w->num_active, r);
  request_unref(r);
  w->block->active--;

  if (err) {
    if (!poisoned)
      found += violation(KIND_ERR, cycle, "%s got err on a line without a read error",
                         describe(r, text, sizeof(text)));
    r->writes = 0;
    found += resolve_write(r, cycle);
    if (!w->mixed) {
      drain(w);
      found += repair(w, 0, cycle);
    }
    found += block_maybe_search(w->block, cycle);
    return found;
  }

  m.atomics_checked++;
  if (!r->size64 && (raw >> 32))
    found += violation(KIND_ERR, cycle, "%s returned 0x%016llx, which is not zero-extended",
                       describe(r, text, sizeof(text)), (unsigned long long)raw);
  r->old_value = raw & word_mask(r->size64);
  r->new_value = amo_apply(r->amo, r->size64, r->old_value, r->operand, r->compare, &r->writes);
  r->changing = r->writes && r->new_value != r->old_value;

  // Rule 1 covers words that are not plain chains
  if (w->mixed || !w->root_known) {
    uint8_t seen[LINE_BYTES] = {0};
    int offset = (int)(r->addr & (LINE_BYTES - 1));
    for (int k = 0; k < w->bytes; k++) seen[offset + k] = (uint8_t)byte_of(r->old_value, k);
    uint64_t mask = (w->bytes == 8 ? 0xffULL : 0xfULL) << offset;
    found += check_read(r, line_get(r->addr), mask, seen, cycle);
  }

  meet_state acquired = {.any = 0};
  if (!w->mixed)
    found += chain_complete(w, r, &acquired, cycle);
  else
    acquired.bottom = 1;
  found += resolve_write(r, cycle);

  // The write of an acquiring read-modify-write comes after what it
  // synchronized with, so its own clock takes the acquired part too.
  int thread = r->thread;
  if (acquired.any && !acquired.bottom) {
    if (r->acquire) {
      m.synchronized++;
      vc_join(&m.thread_clock[thread], &acquired.clock);
      vc_join(&r->clock, &acquired.clock);
    } else {
      vc_join(&m.fence_pending[thread], &acquired.clock);
    }
  }
  if (r->writes) vc_add_extra(&m.store_visible[r->cu], r->id);
  found += block_maybe_search(w->block, cycle);
  return found;
}

int rz_ref_complete(int cu, int tag, const svBitVecVal* data512, int err, long long cycle) {
  ensure_init();
  if (trace()) {
    fprintf(trace_file, "complete %d %d", cu, tag);
    trace_line(trace_file, data512);
    fprintf(trace_file, " %d %lld\n", err, cycle);
  }
  m.responses++;
  if (cu < 0 || cu >= m.num_cu || tag < 0 || tag >= NUM_TAGS)
    return violation(KIND_RULE3, cycle, "response on cu %d with tag %d is out of range", cu, tag);

  request* r = m.outstanding[cu][tag];
  if (!r) {
    if (m.last_answer[cu][tag].valid)
      return violation(KIND_RULE3, cycle, "second response on cu%d for tag 0x%02x, already answered at cycle %lld",
                       cu, tag, m.last_answer[cu][tag].cycle);
    return violation(KIND_RULE3, cycle, "response on cu%d for tag 0x%02x, which was never issued", cu, tag);
  }
  m.outstanding[cu][tag] = NULL;
  m.last_answer[cu][tag] = (answered){1, cycle};

  r->resp_seq = ++m.seq;
  r->done = 1;
  r->err = err != 0;
  r->resp_cycle = cycle;
  m.thread_outstanding[r->thread]--;
  if (r->acquire) m.thread_acquires[r->thread]--;

  char text[160];
  int found = 0;
  uint8_t bytes[LINE_BYTES];
  unpack_line(data512, bytes);
  line* ln = (r->op == OP_LOAD || r->op == OP_ATOMIC) ? map_get(&m.lines, line_of(r->addr) >> 6) : NULL;
  int poisoned = ln && ln->poisoned;

  switch (r->op) {
    case OP_LOAD:
      if (err) {
        if (!poisoned)
          found += violation(KIND_ERR, cycle, "%s got err on a line without a read error",
                             describe(r, text, sizeof(text)));
        break;
      }
      m.loads_checked++;
      found += check_read(r, line_get(r->addr), r->mask, bytes, cycle);
      break;
    case OP_STORE:
      if (err) found += violation(KIND_ERR, cycle, "%s got err", describe(r, text, sizeof(text)));
      vc_join(&m.store_visible[cu], &r->clock);
      vc_add_extra(&m.store_visible[cu], r->id);
      break;
    case OP_ATOMIC:
      found += complete_atomic(r, bytes, err, poisoned, cycle);
      break;
    default:
      if (err) found += violation(KIND_ERR, cycle, "%s got err", describe(r, text, sizeof(text)));
      if (r->release) {
        free(m.release_fence[r->thread]);
        m.release_fence[r->thread] = r->own_release;
        r->own_release = NULL;
      }
      if (r->acquire) {
        m.synchronized++;
        vc_join(&m.thread_clock[r->thread], r->fence_acquire);
      }
      break;
  }

  vc_join(&m.thread_clock[r->thread], &r->clock);
  request_unref(r);
  return found;
}

// ---------------------------------------------------------------------------
// End of test

int rz_ref_final(long long cycle) {
  ensure_init();
  if (trace()) {
    fprintf(trace_file, "final %lld\n", cycle);
    fflush(trace_file);
  }
  char text[160];
  int found = 0;

  for (int cu = 0; cu < m.num_cu; cu++)
    for (int tag = 0; tag < NUM_TAGS; tag++)
      if (m.outstanding[cu][tag])
        found += violation(KIND_RULE3, cycle, "%s never got a response",
                           describe(m.outstanding[cu][tag], text, sizeof(text)));

  for (size_t i = 0; i < m.words.capacity; i++) {
    word* w = m.words.values ? m.words.values[i] : NULL;
    if (!w || w->mixed) continue;
    drain(w);
    found += repair(w, 1, cycle);
  }

  for (size_t i = 0; i < m.blocks.capacity; i++) {
    block* b = m.blocks.values ? m.blocks.values[i] : NULL;
    if (b && b->num_events != b->searched) found += block_search(b, cycle);
  }

  for (deferred* item = m.deferred_list; item; item = item->next) m.unchecked_bytes++;
  return found;
}

int rz_ref_word_value(long long addr, int size64, long long* value) {
  ensure_init();
  uint64_t key = (((uint64_t)addr & ADDR_MASK) << 1) | (uint64_t)(size64 != 0);
  word* w = map_get(&m.words, key);
  if (!w || w->mixed || !w->root_known || w->num_active || w->num_pending) return 0;
  *value = (long long)w->entries[w->tail].value;
  return 1;
}

// Final memory contents of one line, once every write has drained. Each byte
// must hold a write that no other write happens after, and an atomic word
// must hold the end of its chain.
int rz_ref_check_line(long long line_addr, const svBitVecVal* line512, long long cycle) {
  ensure_init();
  if (trace()) {
    fprintf(trace_file, "check %llx", (unsigned long long)line_addr);
    trace_line(trace_file, line512);
    fprintf(trace_file, " %lld\n", cycle);
    fflush(trace_file);
  }
  uint8_t bytes[LINE_BYTES];
  unpack_line(line512, bytes);
  line* ln = line_get((uint64_t)line_addr);
  int bad = -1, found = 0;

  for (int b = 0; b < LINE_BYTES && bad < 0; b++) {
    byte_hist* hist = &ln->bytes[b];
    int ok = 0, unresolved = 0, any_write = 0;
    for (int i = 0; i < hist->count; i++) {
      const hist_entry* entry = &hist->entries[i];
      if (!entry->known) {
        unresolved = 1;
        continue;
      }
      any_write = 1;
      int superseded = 0;
      for (int j = 0; j < hist->count && !superseded; j++)
        superseded = j != i && hist->entries[j].known && vc_has(&hist->entries[j].writer->clock, entry->writer);
      if (!superseded && entry->value == bytes[b]) ok = 1;
    }
    if (!any_write && !hist->init_dead && ln->init[b] == bytes[b]) ok = 1;
    if (hist_was_dropped(hist, bytes[b])) ok = 1;
    if (!ok && !unresolved) bad = b;
  }
  if (bad >= 0)
    found += violation(KIND_RULE1, cycle, "final memory byte 0x%010llx holds 0x%02x, which is not a last write",
                       (unsigned long long)(ln->addr + (uint64_t)bad), bytes[bad]);

  for (int i = 0; i < ln->num_words; i++) {
    word* w = ln->words[i];
    if (w->mixed || !w->root_known || w->num_active || w->num_pending) continue;
    int offset = (int)(w->addr & (LINE_BYTES - 1));
    uint64_t value = 0;
    for (int k = 0; k < w->bytes; k++) value |= (uint64_t)bytes[offset + k] << (8 * k);
    if (value != w->entries[w->tail].value)
      found += violation(KIND_RULE2, cycle, "final value of word 0x%010llx is 0x%llx, but its atomics end at 0x%llx",
                         (unsigned long long)w->addr, (unsigned long long)value,
                         (unsigned long long)w->entries[w->tail].value);
  }
  return found;
}

int rz_ref_errors(void) { return (int)m.errors; }

int rz_ref_rule_errors(int rule) {
  if (rule == 1) return (int)m.kind_errors[KIND_RULE1];
  if (rule == 2) return (int)m.kind_errors[KIND_RULE2];
  if (rule == 3) return (int)m.kind_errors[KIND_RULE3];
  if (rule == 4) return (int)m.kind_errors[KIND_USAGE];
  if (rule == 5) return (int)m.kind_errors[KIND_UNDECIDED];
  return (int)m.kind_errors[KIND_ERR];
}

void rz_ref_report(void) {
  ensure_init();
  m.blocks_untracked = 0;
  for (size_t i = 0; i < m.blocks.capacity; i++) {
    block* b = m.blocks.values ? m.blocks.values[i] : NULL;
    if (b && b->mixed && b->untracked) m.blocks_untracked++;
  }
  printf("rz_ref: %ld requests, %ld responses, %ld loads checked (%ld bytes), %ld atomics checked\n", m.requests,
         m.responses, m.loads_checked, m.bytes_checked, m.atomics_checked);
  printf("rz_ref: %ld acquires synchronized, %ld reads held for in-flight atomics, %ld bytes accepted unchecked, "
         "%ld history cuts, %ld mixed words\n",
         m.synchronized, m.deferred_checks, m.unchecked_bytes, m.truncations, m.mixed_words);
  printf("rz_ref: %ld mixed blocks ordered with their stores (%ld searches), %ld blocks too long or cut to order\n",
         m.blocks_ordered, m.block_searches, m.blocks_untracked);
  printf("rz_ref: block order search: %ld steps in all, at most %ld in one search (limit %d), %.3f s in all, "
         "at most %.3f s in one, %ld undecided\n",
         m.block_steps, m.block_steps_max, BLOCK_BUDGET, m.block_seconds, m.block_seconds_max, m.blocks_undecided);
  printf("rz_ref: %ld violations (err %ld, rule 1 %ld, rule 2 %ld, rule 3 %ld, usage %ld, undecided %ld)\n",
         m.errors, m.kind_errors[KIND_ERR], m.kind_errors[KIND_RULE1], m.kind_errors[KIND_RULE2],
         m.kind_errors[KIND_RULE3], m.kind_errors[KIND_USAGE], m.kind_errors[KIND_UNDECIDED]);
  fflush(stdout);
}

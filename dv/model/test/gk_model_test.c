/* ============================================================================
 * gk_model_test.c : unit test of the reference model
 * ============================================================================ */
#include "gk_model.h"

#include <stdio.h>
#include <string.h>

static int failures;
static int checks;

#define CHECK(cond, ...)                                            \
  do {                                                              \
    checks++;                                                       \
    if (!(cond)) {                                                  \
      failures++;                                                   \
      printf("  FAIL %s:%d: ", __FILE__, __LINE__);                 \
      printf(__VA_ARGS__);                                          \
      printf(" [%s]\n", gk_model_error());                          \
    }                                                               \
  } while (0)

#define SECTOR 4096ull

/* ----------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */
static void setup(int build, int sets)
{
  CHECK(gk_model_init(build, sets) == 0, "init build %d sets %d", build, sets);
  gk_model_far_seed(7);
}

/* one-beat read of 32 bytes; returns the kind of its only lookup */
static int read32(int part, unsigned long long addr)
{
  int handle = gk_model_begin(0, part, 0, 0, addr, 0, 5, GK_BURST_INCR);
  CHECK(handle >= 0, "begin read 0x%llx", addr);
  CHECK(gk_model_exec(handle) == 1, "exec read 0x%llx", addr);
  int kind = (int)gk_model_lookup_field(0, GK_LF_KIND);
  gk_model_done(handle);
  return kind;
}

static void fill_beat(uint32_t data[8], unsigned int pattern)
{
  for (int word = 0; word < 8; word++)
    data[word] = pattern * 0x01010101u + (unsigned int)word * 0x04040404u + 0x03020100u;
}

/* write of len+1 full 32-byte beats with one pattern */
static int write_beats(int port, int part, int id, unsigned long long addr, int len,
                       unsigned int pattern, uint32_t strb)
{
  uint32_t data[8];
  int handle = gk_model_begin(port, part, id, 1, addr, len, 5, GK_BURST_INCR);
  CHECK(handle >= 0, "begin write 0x%llx", addr);
  fill_beat(data, pattern);
  for (int beat = 0; beat <= len; beat++)
    CHECK(gk_model_wbeat(handle, beat, data, strb) == 0, "wbeat %d", beat);
  return handle;
}

static int confine(int part, unsigned int mask)
{
  gk_model_set_part(part, GK_PART_WAY_MASK, mask);
  return gk_model_commit();
}

/* ----------------------------------------------------------------------------
 * Worked sequences
 *
 * "On effective data supply for multi-issue processors", Section 3.3. The
 * NTS rows of its Table 2 and Table 1 give, for one-word blocks in one set:
 *   (ab)^n    a_m b_m a_m b_h (a_h b_h)^(n-2)
 *   (a^n b)^n (a_m a_h^(n-1) b_m)^2 (a_h^n b_h)^(n-2)
 * The partition is confined to one way, so the main array acts as the
 * paper's direct-mapped cache and the NT buffer as its NT buffer.
 * ------------------------------------------------------------------------- */
static int paper_miss(int which, int n, int k)
{
  if (which == GK_SEQ_AB)
    return k < 3;
  int period = k / (n + 1);
  int offset = k % (n + 1);
  return period < 2 && (offset == 0 || offset == n);
}

static void test_sequence(int build, int which, int n)
{
  unsigned long long a;
  unsigned long long b;
  int part = 1;
  int misses = 0;
  int pattern_ok = 1;

  setup(build, 64);
  a = 0x2340000ull + 5 * SECTOR;
  b = a + 64 * SECTOR * 3;
  CHECK(confine(part, 1u << 2) == 1, "commit one-way mask");

  for (int k = 0; k < (which == GK_SEQ_AB ? 2 * n : n * (n + 1)); k++) {
    unsigned long long addr = gk_model_sequence_addr(which, n, k, a, b);
    int kind = read32(part, addr);
    int miss = kind != GK_KIND_HIT && kind != GK_KIND_NT_HIT;
    misses += miss;
    if (miss != paper_miss(which, n, k)) {
      pattern_ok = 0;
      printf("  access %d to %s: kind %d\n", k, addr == a ? "a" : "b", kind);
    }
  }
  CHECK(pattern_ok, "sequence %d n %d follows the paper's NTS row", which, n);
  CHECK(misses == (which == GK_SEQ_AB ? 3 : 4), "sequence %d n %d: %d misses", which, n,
        misses);

  /* the helper on a fresh model gives the same split */
  int misses_a;
  int misses_b;
  setup(build, 64);
  confine(part, 1u << 2);
  int total = gk_model_sequence(which, n, part, a, b, &misses_a, &misses_b);
  if (which == GK_SEQ_AB)
    CHECK(total == 3 && misses_a == 2 && misses_b == 1, "(ab)^%d: %d misses (%d a, %d b)",
          n, total, misses_a, misses_b);
  else
    CHECK(total == 4 && misses_a == 2 && misses_b == 2, "(a^n b)^%d: %d misses (%d a, %d b)",
          n, total, misses_a, misses_b);
}

static void test_sequence_steps(void)
{
  unsigned long long a = 0x100000ull;
  unsigned long long b = a + 16 * SECTOR;
  int set = (int)((a >> 12) & 15);

  setup(GK_BUILD_SMALL, 16);
  confine(0, 1u << 5);

  /* (ab): a installs, b evicts a without reuse, a goes to the NT buffer */
  CHECK(read32(0, a) == GK_KIND_SECTOR_MISS, "a installs");
  CHECK(gk_model_lookup_field(0, GK_LF_WAY) == 5, "a in way 5");
  CHECK(read32(0, b) == GK_KIND_SECTOR_MISS, "b installs");
  CHECK(gk_model_lookup_field(0, GK_LF_VICTIM) == 1 &&
        gk_model_lookup_field(0, GK_LF_VICTIM_SECTOR) == a, "b evicts a");
  CHECK(gk_model_lookup_field(0, GK_LF_VICTIM_WB_MASK) == 0, "clean a leaves without a write");
  CHECK(gk_model_far_count() == 1 && gk_model_far_field(0, GK_FF_WRITE) == 0,
        "only b's fetch on the far port");
  CHECK(gk_model_hint(a, 0) == 1, "a marked non-temporal");
  CHECK(read32(0, a) == GK_KIND_NT_FILL, "a fills the NT buffer");
  CHECK(gk_model_lookup_field(0, GK_LF_HINT_NT) == 1, "hint read as NT");
  CHECK(read32(0, b) == GK_KIND_HIT, "b hits");
  CHECK(gk_model_way_reuse(set, 5) == 1, "b's reuse bit set");
  CHECK(read32(0, a) == GK_KIND_NT_HIT, "a hits in the NT buffer");
  CHECK(gk_model_counter(0, GK_CNT_HITS) == 2 && gk_model_counter(0, GK_CNT_MISSES) == 3,
        "counters 2 hits 3 misses");
  CHECK(gk_model_counter(0, GK_CNT_FAR_RD) == 3 * 256, "768 far read bytes");
  CHECK(gk_model_counter(0, GK_CNT_OCCUPANCY) == 1 &&
        gk_model_counter(0, GK_CNT_VALID_SUBSECTORS) == 1, "occupancy one sector");
}

/* ----------------------------------------------------------------------------
 * Pseudo-LRU
 *
 * Eight ways, tree nodes 0 to 6. Filling an empty set follows the pointed
 * side among invalid ways: 0, 4, 2, 6, 1, 5, 3, 7. After the eighth fill
 * every node points left, so way 0 goes next. A hit on way 0 then sets
 * nodes 0, 1 and 3 (0x0B), and the next victim is way 4.
 * ------------------------------------------------------------------------- */
static void test_plru(void)
{
  static const int order[8] = {0, 4, 2, 6, 1, 5, 3, 7};
  unsigned long long base = 0x40000000ull;

  setup(GK_BUILD_SMALL, 4);
  CHECK(gk_model_plru(0) == 0, "pseudo-LRU resets to zero");
  for (int index = 0; index < 8; index++) {
    read32(0, base + (unsigned long long)index * 4 * SECTOR);
    CHECK(gk_model_lookup_field(0, GK_LF_WAY) == (unsigned long long)order[index],
          "fill %d goes to way %d, got %llu", index, order[index],
          gk_model_lookup_field(0, GK_LF_WAY));
  }
  CHECK(gk_model_plru(0) == 0, "all nodes point left, got 0x%x", gk_model_plru(0));
  CHECK(read32(0, base) == GK_KIND_HIT, "hit on way 0");
  CHECK(gk_model_plru(0) == 0x0B, "nodes 0, 1, 3 point right, got 0x%x", gk_model_plru(0));
  read32(0, base + 8 * 4 * SECTOR);
  CHECK(gk_model_lookup_field(0, GK_LF_WAY) == 4 &&
        gk_model_lookup_field(0, GK_LF_VICTIM_SECTOR) == base + 4 * SECTOR,
        "victim is way 4");

  /* a subsector miss is neither a hit nor an install */
  unsigned int before = gk_model_plru(0);
  read32(0, base + 2 * 4 * SECTOR + 0x300);
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_SUB_MISS, "subsector miss");
  CHECK(gk_model_plru(0) == before, "pseudo-LRU unchanged by a subsector miss");

  /* masked to ways 1 and 2: the first fill takes way 1, the second way 2,
   * and the third replaces way 1 */
  setup(GK_BUILD_SMALL, 4);
  confine(3, 0x06);
  read32(3, base);
  CHECK(gk_model_lookup_field(0, GK_LF_WAY) == 1, "first fill of mask 0x06 in way 1");
  read32(3, base + 4 * SECTOR);
  CHECK(gk_model_lookup_field(0, GK_LF_WAY) == 2, "second fill in way 2");
  read32(3, base + 8 * SECTOR);
  CHECK(gk_model_lookup_field(0, GK_LF_WAY) == 1 &&
        gk_model_lookup_field(0, GK_LF_VICTIM_SECTOR) == base, "third fill evicts way 1");
}

/* ----------------------------------------------------------------------------
 * Victim order
 * ------------------------------------------------------------------------- */
static void test_victim_order(void)
{
  unsigned long long base = 0x80000000ull;
  unsigned long long stride = 4 * SECTOR;

  /* partition 1 below its minimum takes partition 0's way, above its
   * minimum, ahead of its own */
  setup(GK_BUILD_SMALL, 4);
  gk_model_set_part(0, GK_PART_WAY_MASK, 0x3F);
  gk_model_set_part(1, GK_PART_WAY_MASK, 0xC0);
  gk_model_set_part(1, GK_PART_MIN, 4);
  CHECK(gk_model_commit() == 1, "commit minimum");
  for (int index = 0; index < 6; index++)
    read32(0, base + (unsigned long long)index * stride);
  for (int index = 6; index < 8; index++)
    read32(1, base + (unsigned long long)index * stride);
  gk_model_set_part(1, GK_PART_WAY_MASK, 0xFF);
  CHECK(gk_model_commit() == 1, "commit wider mask");
  read32(1, base + 8 * stride);
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_SECTOR_MISS &&
        gk_model_lookup_field(0, GK_LF_VICTIM_PART) == 0,
        "requester below minimum takes the other partition's way (victim part %llu)",
        gk_model_lookup_field(0, GK_LF_VICTIM_PART));

  /* partition 0 above its minimum replaces its own way first */
  read32(0, base + 9 * stride);
  CHECK(gk_model_lookup_field(0, GK_LF_VICTIM_PART) == 0, "own way first");

  /* a way of a partition at its minimum is never taken; with no other
   * candidate the subsector goes to the NT buffer */
  setup(GK_BUILD_SMALL, 4);
  gk_model_set_part(0, GK_PART_MIN, 8);
  CHECK(gk_model_commit() == 1, "commit minimum 8");
  for (int index = 0; index < 8; index++)
    read32(0, base + SECTOR + (unsigned long long)index * stride);
  CHECK(gk_model_counter(0, GK_CNT_OCCUPANCY) == 8, "partition 0 at its minimum");
  CHECK(read32(1, base + SECTOR + 8 * stride) == GK_KIND_NT_FILL,
        "partition at minimum keeps its ways");

  /* a partition at its maximum may replace only its own ways */
  setup(GK_BUILD_SMALL, 4);
  gk_model_set_part(2, GK_PART_MAX, 2);
  CHECK(gk_model_commit() == 1, "commit maximum 2");
  read32(2, base);
  read32(2, base + stride);
  CHECK(read32(2, base + 2 * SECTOR) == GK_KIND_NT_FILL,
        "at maximum with no own way in the set: NT buffer");
  CHECK(read32(2, base + 2 * stride) == GK_KIND_SECTOR_MISS &&
        gk_model_lookup_field(0, GK_LF_VICTIM_PART) == 2, "at maximum: own way replaced");
  CHECK(gk_model_counter(2, GK_CNT_OCCUPANCY) == 2, "occupancy stays at the maximum");

  /* a lower maximum evicts in walk order at commit, with write-backs */
  int handle = write_beats(0, 2, 1, base + 2 * stride + 0x100, 7, 0x40, 0xFFFFFFFF);
  CHECK(gk_model_exec(handle) == 1, "full subsector write");
  CHECK(gk_model_lookup_field(0, GK_LF_FAR_READ) == 0, "full write needs no fetch");
  gk_model_done(handle);
  gk_model_set_part(2, GK_PART_MAX, 1);
  CHECK(gk_model_commit() == 1, "commit maximum 1");
  CHECK(gk_model_counter(2, GK_CNT_OCCUPANCY) == 1, "occupancy cut to 1");
  CHECK(gk_model_far_count() == 1 && gk_model_far_field(0, GK_FF_CAUSE) == GK_CAUSE_MAINT &&
        gk_model_far_field(0, GK_FF_ADDR) == base + 2 * stride + 0x100,
        "commit writes back the dirty subsector");

  /* rejected commits */
  gk_model_set_part(3, GK_PART_MIN, 5);
  gk_model_set_part(3, GK_PART_MAX, 4);
  gk_model_set_part(4, GK_PART_WAY_MASK, 0);
  int status = gk_model_commit();
  CHECK(status == (2 | (1 << 9) | (1 << 14) | (3 << 16)), "commit rejected, status 0x%x",
        status);
  CHECK(gk_model_get_part(3, GK_PART_MIN, 1) == 0, "active copy unchanged");
}

/* ----------------------------------------------------------------------------
 * Hint table
 *
 * PA = 2 << 12 | 1 << 14 | 1 << 24 | 1 << 34 | 1 << 44, partition 3:
 * slice 2, index 1 ^ 1 ^ 1 ^ (1 << 6 | 3 << 2) = 0x4D, so 2 * 1024 + 77.
 * ------------------------------------------------------------------------- */
static void test_hint(void)
{
  unsigned long long addr = (2ull << 12) | (1ull << 14) | (1ull << 24) | (1ull << 34) |
                            (1ull << 44);
  CHECK(gk_model_hint_index(addr, 3) == 2125, "hint index %d", gk_model_hint_index(addr, 3));
  CHECK(gk_model_hint_index(addr | 0xFFF, 3) == 2125, "offset bits ignored");
  CHECK(gk_model_hint_index(addr, 4) == 2 * 1024 + (0x4D ^ 0x0C ^ 0x10),
        "partition enters bits 5:2");

  /* a stream of sectors through one way marks every one NT; the second
   * pass fills the NT buffer, and the 65th fill displaces the first, whose
   * hint returns to T */
  unsigned long long base = 0x10000000ull;
  unsigned long long stride = 16 * SECTOR;
  setup(GK_BUILD_SMALL, 16);
  confine(0, 0x01);
  for (int index = 0; index < 66; index++)
    read32(0, base + (unsigned long long)index * stride);
  for (int index = 0; index < 65; index++)
    CHECK(gk_model_hint(base + (unsigned long long)index * stride, 0) == 1, "sector %d NT",
          index);
  for (int index = 0; index < 64; index++)
    CHECK(read32(0, base + (unsigned long long)index * stride) == GK_KIND_NT_FILL,
          "sector %d to the NT buffer", index);
  CHECK(read32(0, base + 64 * stride) == GK_KIND_NT_FILL, "65th fill");
  CHECK(gk_model_lookup_field(0, GK_LF_NT_VICTIM) == 1 &&
        gk_model_lookup_field(0, GK_LF_NT_VICTIM_ADDR) == base, "first entry displaced");
  CHECK(gk_model_hint(base, 0) == 0, "displaced sector's hint back to T");
  CHECK(read32(0, base + stride) == GK_KIND_NT_HIT, "second entry still held");

  /* the next lookup of the displaced sector allocates in the main array */
  CHECK(read32(0, base) == GK_KIND_SECTOR_MISS, "temporal again");
}

/* ----------------------------------------------------------------------------
 * Data, write-backs and the far image
 * ------------------------------------------------------------------------- */
static int read_check(int part, unsigned long long addr, int len, int size, int burst)
{
  uint32_t data[8];
  uint32_t lanes;
  int poison;
  int errors = 0;
  int handle = gk_model_begin(1, part, 3, 0, addr, len, size, burst);
  int pieces = gk_model_exec(handle);
  CHECK(pieces > 0, "exec read 0x%llx", addr);
  for (int beat = 0; beat <= len; beat++) {
    CHECK(gk_model_rexpect(handle, beat, data, &lanes, &poison) == 1, "unique data");
    errors += gk_model_rcheck(handle, beat, data, poison);
  }
  CHECK(errors == 0, "read 0x%llx checks against its own expectation", addr);
  gk_model_done(handle);
  return pieces;
}

static void test_data(void)
{
  unsigned long long base = 0x200000000ull;
  uint32_t data[8];
  uint32_t lanes;
  int poison;

  setup(GK_BUILD_LARGE, 4);
  CHECK(gk_model_far_default(base + 5) == gk_model_far_default(base + 4), "word granular");
  CHECK(gk_model_image_byte(base + 5) ==
        (int)((gk_model_far_default(base + 4) >> 8) & 0xFF), "image starts as background");

  /* partial write to an absent subsector fetches it */
  int handle = write_beats(0, 0, 1, base + 0x120, 0, 0x10, 0x0000FF00);
  CHECK(gk_model_exec(handle) == 1, "partial write");
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_SECTOR_MISS &&
        gk_model_lookup_field(0, GK_LF_FAR_READ) == 1 &&
        gk_model_lookup_field(0, GK_LF_CRIT_BEAT) == 0, "fetch starting with beat 0");
  gk_model_done(handle);
  fill_beat(data, 0x10);
  CHECK(gk_model_image_byte(base + 0x128) == (int)((data[2] >> 0) & 0xFF), "merged byte");
  CHECK(gk_model_image_byte(base + 0x127) != -1, "unwritten byte known");

  /* a 16-beat WRAP read at 0x180 visits subsector 1, then 0, then 1 */
  CHECK(read_check(0, base + 0x180, 15, 5, GK_BURST_WRAP) == 3, "three pieces");
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_HIT &&
        gk_model_lookup_field(1, GK_LF_KIND) == GK_KIND_SUB_MISS &&
        gk_model_lookup_field(2, GK_LF_KIND) == GK_KIND_HIT, "hit, subsector miss, hit");
  CHECK(gk_model_lookup_field(1, GK_LF_CRIT_BEAT) == 0, "wrapped piece starts at beat 0");

  /* a WRAP burst inside one subsector splits where it wraps */
  CHECK(read_check(0, base + 0x140, 3, 5, GK_BURST_WRAP) == 2, "two pieces at the wrap");
  CHECK(gk_model_lookup_field(0, GK_LF_CRIT_BEAT) == 1 &&
        gk_model_lookup_field(1, GK_LF_CRIT_BEAT) == 0, "pieces start at beats 1 and 0");
  CHECK(read_check(0, base + 0x100, 3, 5, GK_BURST_WRAP) == 1, "one piece from the window base");

  /* narrow INCR and FIXED reads */
  read_check(0, base + 0x103, 5, 2, GK_BURST_INCR);
  read_check(0, base + 0x140, 3, 3, GK_BURST_FIXED);
  handle = gk_model_begin(0, 0, 2, 0, base + 0x105, 1, 2, GK_BURST_INCR);
  gk_model_exec(handle);
  gk_model_rexpect(handle, 0, data, &lanes, &poison);
  CHECK(lanes == 0x000000E0, "first unaligned beat lanes 0x%08x", lanes);
  gk_model_rexpect(handle, 1, data, &lanes, &poison);
  CHECK(lanes == 0x00000F00, "second beat lanes 0x%08x", lanes);
  gk_model_done(handle);

  /* dirty sector evicted: only its dirty subsector goes to far memory */
  unsigned long long other = base + 4 * SECTOR;
  setup(GK_BUILD_LARGE, 4);
  confine(0, 1u << 9);
  handle = write_beats(0, 0, 1, base + 0x120, 0, 0x10, 0x0000FF00);
  gk_model_exec(handle);
  gk_model_done(handle);
  read32(0, base + 0x400);
  read32(0, other);
  CHECK(gk_model_lookup_field(0, GK_LF_VICTIM_WB_MASK) == 0x2, "write-back mask 0x%llx",
        gk_model_lookup_field(0, GK_LF_VICTIM_WB_MASK));
  CHECK(gk_model_far_count() == 2, "one fetch and one write-back");
  int found = 0;
  for (int index = 0; index < gk_model_far_count(); index++)
    if (gk_model_far_field(index, GK_FF_WRITE) == 1 &&
        gk_model_far_field(index, GK_FF_ADDR) == base + 0x100 &&
        gk_model_far_field(index, GK_FF_CAUSE) == GK_CAUSE_EVICT &&
        gk_model_far_field(index, GK_FF_PART) == 0)
      found++;
  CHECK(found == 1, "write-back of subsector 1 charged to the requester");
  CHECK(gk_model_far_byte(base + 0x128) == gk_model_image_byte(base + 0x128),
        "far image holds the written byte");
  CHECK(gk_model_counter(0, GK_CNT_FAR_WR) == 256, "256 far write bytes");

  /* full clean: far image equals the image everywhere written */
  handle = write_beats(0, 0, 4, other + 0x20, 0, 0x77, 0xFFFFFFFF);
  gk_model_exec(handle);
  gk_model_done(handle);
  CHECK(gk_model_maint(GK_MAINT_CLEAN, GK_SCOPE_ALL, 0, 0, 0) == 0, "clean all");
  CHECK(gk_model_far_count() == 1, "one dirty subsector cleaned");
  int bad = 0;
  for (int index = 0; index < gk_model_touched_count(); index++) {
    unsigned long long sub = gk_model_touched_addr(index);
    for (int chunk = 0; chunk < 4; chunk++) {
      uint32_t far[16];
      for (int word = 0; word < 16; word++) {
        far[word] = 0;
        for (int byte = 0; byte < 4; byte++)
          far[word] |= (uint32_t)gk_model_far_byte(sub + (unsigned long long)(chunk * 64 + word * 4 + byte)) << (8 * byte);
      }
      bad += gk_model_final_check(sub + (unsigned long long)chunk * 64, far, 0);
    }
  }
  CHECK(bad == 0, "final image matches after a clean");

  /* invalidate discards dirty data */
  handle = write_beats(0, 0, 4, other + 0x20, 0, 0x99, 0xFFFFFFFF);
  gk_model_exec(handle);
  gk_model_done(handle);
  fill_beat(data, 0x77);
  CHECK(gk_model_maint(GK_MAINT_INVAL, GK_SCOPE_RANGE, 0, other, other + 0xFFF) == 0,
        "invalidate range");
  CHECK(gk_model_image_byte(other + 0x20) == (int)(data[0] & 0xFF),
        "image back to the cleaned value");
  CHECK(gk_model_counter(0, GK_CNT_OCCUPANCY) == 0, "nothing held");
}

/* ----------------------------------------------------------------------------
 * Errors and poison
 * ------------------------------------------------------------------------- */
static void test_errors(void)
{
  unsigned long long base = 0x300000000ull;
  uint32_t data[8];
  uint32_t lanes;
  int poison;

  setup(GK_BUILD_SMALL, 4);
  int handle = write_beats(0, 1, 1, base, 0, 0x21, 0xFFFFFFFF);
  gk_model_exec(handle);
  int way = (int)gk_model_lookup_field(0, GK_LF_WAY);
  gk_model_done(handle);

  /* uncorrectable identity word on a dirty way: data lost, set poisoned */
  CHECK(gk_model_tag_error(0, way, GK_TERR_IDENTITY) == 2, "ID_DIRTY");
  CHECK(gk_model_set_poisoned(0) == 1, "set poison flag");
  CHECK(gk_model_counter(1, GK_CNT_OCCUPANCY) == 0, "way invalidated");
  handle = gk_model_begin(0, 1, 0, 0, base, 0, 5, GK_BURST_INCR);
  gk_model_exec(handle);
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_POISON_SET &&
        gk_model_far_count() == 0, "read miss returns poison without a far read");
  gk_model_rexpect(handle, 0, data, &lanes, &poison);
  CHECK(poison == 1, "poison expected");
  CHECK(gk_model_rcheck(handle, 0, data, 0) == 1, "missing poison is an error");
  gk_model_done(handle);

  /* partial write miss goes through with poison on the partly written beat */
  handle = write_beats(0, 1, 1, base + 0x40, 0, 0x22, 0x0000FFFF);
  gk_model_exec(handle);
  CHECK(gk_model_far_count() == 1 && gk_model_far_field(0, GK_FF_CAUSE) == GK_CAUSE_THROUGH &&
        gk_model_far_field(0, GK_FF_POISON) == 0x2 && gk_model_far_field(0, GK_FF_STRB) == 0x2,
        "write-through with poison on beat 1");
  gk_model_done(handle);

  /* after the flag is cleared, the fill brings the poisoned beat back */
  gk_model_clear_set_poison(0);
  handle = gk_model_begin(0, 1, 0, 0, base + 0x40, 1, 5, GK_BURST_INCR);
  gk_model_exec(handle);
  gk_model_rexpect(handle, 0, data, &lanes, &poison);
  CHECK(poison == 1, "poisoned far beat read back with poison");
  gk_model_done(handle);
  CHECK(read32(1, base + 0x80) == GK_KIND_POISON_HIT &&
        gk_model_lookup_field(0, GK_LF_POISON) == 1, "subsector poisoned as a whole");

  /* state word error poisons every subsector; eviction writes them back */
  setup(GK_BUILD_SMALL, 4);
  read32(2, base + 0x200);
  way = (int)gk_model_lookup_field(0, GK_LF_WAY);
  CHECK(gk_model_way_reuse(0, way) == 0, "installed way has its reuse bit clear");
  read32(2, base + 0x200);
  CHECK(gk_model_way_reuse(0, way) == 1, "hit sets the reuse bit");
  CHECK(gk_model_tag_error(0, way, GK_TERR_STATE) == 3, "STATE");
  CHECK(gk_model_way_reuse(0, way) == 0, "state word error clears the reuse bit");
  CHECK(gk_model_counter(2, GK_CNT_OCCUPANCY) == 1 &&
        gk_model_counter(2, GK_CNT_VALID_SUBSECTORS) == 0, "poisoned way stays counted");
  CHECK(gk_model_tag_error(0, way ^ 1, GK_TERR_STATE) == 3 && !gk_model_way_valid(0, way ^ 1) &&
        gk_model_counter(2, GK_CNT_OCCUPANCY) == 1, "state word error on an empty way");
  CHECK(read32(2, base + 0x200) == GK_KIND_POISON_HIT &&
        gk_model_lookup_field(0, GK_LF_POISON) == 1, "poisoned hit");
  CHECK(gk_model_maint(GK_MAINT_CLEAN_INV, GK_SCOPE_PART, 2, 0, 0) == 0, "flush partition 2");
  CHECK(gk_model_far_count() == 16 && gk_model_far_field(0, GK_FF_POISON) == 0xF,
        "16 poisoned write-backs");
  CHECK(gk_model_tag_error(1, 0, GK_TERR_CORRECTED) == 0, "corrected error changes nothing");

  /* a far read error poisons the subsector and fails the beats it fed */
  setup(GK_BUILD_SMALL, 4);
  CHECK(gk_model_far_error(base + 0x500, 0x4) == 0, "inject far error on beat 2");
  handle = gk_model_begin(1, 0, 2, 0, base + 0x500, 7, 5, GK_BURST_INCR);
  gk_model_exec(handle);
  CHECK(gk_model_lookup_field(0, GK_LF_ERROR) == 1 && gk_model_lookup_field(0, GK_LF_POISON) == 1,
        "fill error");
  for (int beat = 0; beat < 8; beat++) {
    int bad = beat == 4 || beat == 5;
    gk_model_rexpect(handle, beat, data, &lanes, &poison);
    CHECK(poison == bad && gk_model_rresp(handle, beat) == (bad ? GK_RESP_SLVERR : GK_RESP_OKAY),
          "beat %d response", beat);
  }
  CHECK(gk_model_resp(handle) == GK_RESP_SLVERR, "burst response SLVERR");
  gk_model_done(handle);
  CHECK(read32(0, base + 0x500) == GK_KIND_POISON_HIT, "subsector poisoned");
  CHECK(gk_model_counter(0, GK_CNT_VALID_SUBSECTORS) == 0, "poisoned is not valid");
  handle = write_beats(0, 0, 1, base + 0x520, 0, 0x31, 0xFFFFFFFF);
  gk_model_exec(handle);
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_POISON_HIT, "partial write");
  gk_model_done(handle);
  CHECK(read32(0, base + 0x520) == GK_KIND_POISON_HIT, "partial write leaves poison");
  handle = write_beats(0, 0, 1, base + 0x500, 7, 0x32, 0xFFFFFFFF);
  gk_model_exec(handle);
  gk_model_done(handle);
  CHECK(read32(0, base + 0x520) == GK_KIND_HIT && gk_model_lookup_field(0, GK_LF_POISON) == 0,
        "full write clears poison");
  CHECK(gk_model_counter(0, GK_CNT_VALID_SUBSECTORS) == 1, "valid again");

  /* a poisoned-set write covers beats 0 to 2, and WUSER marks beats 1 and 2 */
  CHECK(gk_model_tag_error(2, 0, GK_TERR_FLAG) == 5, "FLAG");
  handle = gk_model_begin(0, 0, 1, 1, base + 0x2000, 5, 5, GK_BURST_INCR);
  fill_beat(data, 0x41);
  for (int beat = 0; beat < 6; beat++)
    gk_model_wbeat(handle, beat, data,
                   beat < 2 || beat == 4 ? 0xFFFFFFFFu : beat == 5 ? 0x0000FFFFu : 0);
  CHECK(gk_model_exec(handle) == 1 && gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_POISON_SET,
        "poisoned-set write");
  CHECK(gk_model_far_field(0, GK_FF_STRB) == 0x7 && gk_model_far_field(0, GK_FF_POISON) == 0x6,
        "beats 0x%llx poison 0x%llx", gk_model_far_field(0, GK_FF_STRB),
        gk_model_far_field(0, GK_FF_POISON));
  CHECK(gk_model_counter(0, GK_CNT_FAR_WR) == 192, "three far beats counted");
  gk_model_done(handle);

  /* out-of-range partition is answered at the port */
  handle = gk_model_begin(0, 9, 0, 0, base, 0, 5, GK_BURST_INCR);
  CHECK(gk_model_exec(handle) == 1 && gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_SLVERR,
        "SLVERR lookup");
  CHECK(gk_model_resp(handle) == GK_RESP_SLVERR, "SLVERR response");
  memset(data, 0, sizeof data);
  CHECK(gk_model_rcheck(handle, 0, data, 0) == 0, "zero data");
  gk_model_done(handle);
}

/* ----------------------------------------------------------------------------
 * Concurrency
 * ------------------------------------------------------------------------- */
static void test_concurrency(void)
{
  unsigned long long addr = 0x400000000ull;
  uint32_t old_data[8];
  uint32_t data_a[8];
  uint32_t data_b[8];
  uint32_t lanes;
  int poison;

  setup(GK_BUILD_LARGE, 0);
  for (int word = 0; word < 8; word++)
    old_data[word] = gk_model_far_default(addr + (unsigned long long)word * 4);
  fill_beat(data_a, 0xA0);
  fill_beat(data_b, 0xB0);

  /* two ports write one beat at once: either value, then the first
   * settled read decides */
  int write_a = write_beats(0, 0, 1, addr, 0, 0xA0, 0xFFFFFFFF);
  int read_1 = gk_model_begin(2, 0, 5, 0, addr, 0, 5, GK_BURST_INCR);
  int write_b = write_beats(1, 0, 1, addr, 0, 0xB0, 0xFFFFFFFF);
  CHECK(gk_model_rcheck(read_1, 0, old_data, 0) == 0, "racing read may see the old value");
  CHECK(gk_model_rcheck(read_1, 0, data_b, 0) == 0, "or a write begun before the beat");
  uint32_t scratch[8];
  CHECK(gk_model_rexpect(read_1, 0, scratch, &lanes, &poison) == 0, "several values allowed");
  gk_model_done(read_1);
  gk_model_done(write_a);
  gk_model_done(write_b);
  CHECK(gk_model_image_byte(addr) == -1, "two values still allowed");

  int read_2 = gk_model_begin(2, 0, 5, 0, addr, 0, 5, GK_BURST_INCR);
  CHECK(gk_model_rcheck(read_2, 0, old_data, 0) == 32, "old value no longer allowed");
  CHECK(gk_model_rcheck(read_2, 0, data_a, 0) == 0, "a allowed");
  gk_model_done(read_2);
  int read_3 = gk_model_begin(3, 0, 5, 0, addr, 0, 5, GK_BURST_INCR);
  CHECK(gk_model_rcheck(read_3, 0, data_b, 0) == 32, "b dropped once a was seen");
  gk_model_done(read_3);
  CHECK(gk_model_image_byte(addr) == (int)(data_a[0] & 0xFF), "a is final");

  /* same port and ID: the younger write wins even while both are open */
  int write_c = write_beats(0, 0, 4, addr, 0, 0xC0, 0xFFFFFFFF);
  int write_d = write_beats(0, 0, 4, addr, 0, 0xD0, 0xFFFFFFFF);
  gk_model_done(write_d);
  gk_model_done(write_c);
  uint32_t data_c[8];
  uint32_t data_d[8];
  fill_beat(data_c, 0xC0);
  fill_beat(data_d, 0xD0);
  int read_4 = gk_model_begin(0, 0, 4, 0, addr, 0, 5, GK_BURST_INCR);
  CHECK(gk_model_rcheck(read_4, 0, data_c, 0) == 32, "older same-ID write overwritten");
  CHECK(gk_model_rcheck(read_4, 0, data_d, 0) == 0, "younger same-ID write seen");
  gk_model_done(read_4);

  /* a write done before a read begins is always seen */
  int write_e = write_beats(1, 0, 9, addr + 0x20, 0, 0xE0, 0x0000000F);
  gk_model_done(write_e);
  int read_5 = gk_model_begin(0, 0, 4, 0, addr + 0x20, 0, 5, GK_BURST_INCR);
  uint32_t expect[8];
  CHECK(gk_model_rexpect(read_5, 0, expect, &lanes, &poison) == 1, "one value");
  uint32_t data_e[8];
  fill_beat(data_e, 0xE0);
  CHECK(expect[0] == data_e[0], "strobed bytes written");
  CHECK(expect[1] == gk_model_far_default(addr + 0x24), "unstrobed bytes kept");
  gk_model_done(read_5);

  /* a read piece may not show half of a racing write piece */
  unsigned long long piece = addr + 0x400;
  uint32_t old_0[8];
  uint32_t old_1[8];
  uint32_t new_data[8];
  for (int word = 0; word < 8; word++) {
    old_0[word] = gk_model_far_default(piece + 4 * (unsigned long long)word);
    old_1[word] = gk_model_far_default(piece + 32 + 4 * (unsigned long long)word);
  }
  fill_beat(new_data, 0x50);
  int write_f = write_beats(0, 0, 7, piece, 1, 0x50, 0xFFFFFFFF);
  int read_6 = gk_model_begin(1, 0, 7, 0, piece, 1, 5, GK_BURST_INCR);
  int read_7 = gk_model_begin(2, 0, 7, 0, piece, 1, 5, GK_BURST_INCR);
  CHECK(gk_model_rcheck(read_6, 0, new_data, 0) == 0, "first beat shows the write");
  CHECK(gk_model_rcheck(read_6, 1, old_1, 0) > 0, "second beat without it is torn");
  CHECK(gk_model_rcheck(read_7, 0, old_0, 0) == 0, "other read: old first beat");
  CHECK(gk_model_rcheck(read_7, 1, old_1, 0) == 0, "and old second beat");
  gk_model_done(read_6);
  gk_model_done(read_7);
  gk_model_done(write_f);

  CHECK(gk_model_exec(gk_model_begin(0, 0, 0, 0, addr, 0, 5, GK_BURST_INCR)) < 0,
        "exec refused after concurrent traffic");
  CHECK(gk_model_maint(GK_MAINT_CLEAN, GK_SCOPE_ALL, 0, 0, 0) == 0 && gk_model_far_count() == 0,
        "clean accepted with nothing predicted");
  CHECK(gk_model_maint(GK_MAINT_INVAL, GK_SCOPE_ALL, 0, 0, 0) < 0, "invalidate refused");

  /* final check of a beat against the allowed values */
  uint32_t far[16];
  for (int word = 0; word < 16; word++)
    far[word] = word < 8 ? data_d[word] : gk_model_far_default(addr + 4 * (unsigned long long)word);
  far[8] = (far[8] & 0xFFFFFF00u) | (uint32_t)gk_model_image_byte(addr + 0x20);
  far[8] = (far[8] & 0xFFFF00FFu) | ((uint32_t)gk_model_image_byte(addr + 0x21) << 8);
  far[8] = (far[8] & 0xFF00FFFFu) | ((uint32_t)gk_model_image_byte(addr + 0x22) << 16);
  far[8] = (far[8] & 0x00FFFFFFu) | ((uint32_t)gk_model_image_byte(addr + 0x23) << 24);
  CHECK(gk_model_final_check(addr, far, 0) == 0, "final image accepted");
  far[3] ^= 0x100;
  CHECK(gk_model_final_check(addr, far, 0) == 1, "one wrong byte found");

  /* reset: the image falls back to far memory as reported */
  gk_model_reset();
  CHECK(gk_model_image_byte(addr) == (int)(gk_model_far_default(addr) & 0xFF),
        "background after reset");
  far[3] ^= 0x100;
  CHECK(gk_model_far_sync(addr, far, 0) == 0, "far beat reported");
  CHECK(gk_model_image_byte(addr) == (int)(data_d[0] & 0xFF), "image follows far memory");
  int handle = gk_model_begin(0, 0, 0, 0, addr, 0, 5, GK_BURST_INCR);
  CHECK(gk_model_exec(handle) == 1 && gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_SECTOR_MISS,
        "exact mode again after reset");
  CHECK(gk_model_rcheck(handle, 0, data_d, 0) == 0, "read returns the reported data");
  gk_model_done(handle);
}

/* ----------------------------------------------------------------------------
 * Concurrency against a simulated memory
 *
 * Every write is performed whole at one moment between its begin and its
 * done, same-port same-ID writes in begin order, and every read beat
 * samples the memory at one moment before it is checked. The model must
 * accept every beat and the final image.
 * ------------------------------------------------------------------------- */
#define RACE_REQUESTS 12
#define RACE_BYTES    512

static unsigned int race_seed;

static unsigned int race_random(unsigned int range)
{
  race_seed = race_seed * 1103515245u + 12345u;
  return (race_seed >> 16) % range;
}

struct race_request {
  int      active;
  int      handle;
  int      write;
  int      port;
  int      id;
  int      beats;
  int      performed;
  int      checked;
  unsigned long long addr;
  uint32_t data[4][8];
  uint32_t strb[4];
  uint32_t seen[4][8];
  long     order;
};

static void race_run(unsigned int seed)
{
  static struct race_request request[RACE_REQUESTS];
  unsigned long long base = 0x500000000ull;
  uint8_t memory[RACE_BYTES];
  long order = 0;
  int errors = 0;

  setup(GK_BUILD_LARGE, 0);
  race_seed = seed;
  memset(request, 0, sizeof request);
  for (int byte = 0; byte < RACE_BYTES; byte++)
    memory[byte] = (uint8_t)(gk_model_far_default(base + (unsigned long long)byte) >> (8 * (byte & 3)));

  for (int step = 0; step < 40000; step++) {
    struct race_request *entry = &request[race_random(RACE_REQUESTS)];

    if (!entry->active) {
      entry->active = 1;
      entry->write = (int)race_random(2);
      entry->port = (int)race_random(4);
      entry->id = (int)race_random(2);
      entry->beats = 1 + (int)race_random(4);
      entry->addr = base + 32ull * race_random(RACE_BYTES / 32 - 3);
      entry->performed = 0;
      entry->checked = 0;
      entry->order = order++;
      entry->handle = gk_model_begin(entry->port, 0, entry->id, entry->write, entry->addr,
                                     entry->beats - 1, 5, GK_BURST_INCR);
      for (int beat = 0; entry->write && beat < entry->beats; beat++) {
        for (int word = 0; word < 8; word++)
          entry->data[beat][word] = race_random(0x10000) << 16 | race_random(0x10000);
        entry->strb[beat] = race_random(4) ? 0xFFFFFFFFu : race_random(0x10000) << 16 | race_random(0x10000);
        gk_model_wbeat(entry->handle, beat, entry->data[beat], entry->strb[beat]);
      }
      continue;
    }

    /* one piece (the beats in one subsector) at a time */
    if (entry->performed < entry->beats) {
      int blocked = 0;
      for (int other = 0; other < RACE_REQUESTS; other++)
        if (request[other].active && request[other].write && entry->write &&
            request[other].performed < request[other].beats && request[other].port == entry->port &&
            request[other].id == entry->id && request[other].order < entry->order)
          blocked = 1;
      if (blocked)
        continue;
      int first = entry->performed;
      unsigned long long subsector = (entry->addr + 32ull * (unsigned long long)first) >> 8;
      for (int beat = first;
           beat < entry->beats && (entry->addr + 32ull * (unsigned long long)beat) >> 8 == subsector;
           beat++, entry->performed++)
        for (int lane = 0; lane < 32; lane++) {
          int byte = (int)(entry->addr - base) + beat * 32 + lane;
          if (entry->write) {
            if ((entry->strb[beat] >> lane) & 1)
              memory[byte] = (uint8_t)(entry->data[beat][lane >> 2] >> (8 * (lane & 3)));
          } else {
            if (!(lane & 3))
              entry->seen[beat][lane >> 2] = 0;
            entry->seen[beat][lane >> 2] |= (uint32_t)memory[byte] << (8 * (lane & 3));
          }
        }
      if (entry->write || race_random(2))
        continue;
    }

    if (!entry->write && entry->checked < entry->performed) {
      errors += gk_model_rcheck(entry->handle, entry->checked, entry->seen[entry->checked], 0) != 0;
      entry->checked++;
      continue;
    }

    if (entry->performed < entry->beats || (!entry->write && entry->checked < entry->beats))
      continue;
    gk_model_done(entry->handle);
    entry->active = 0;
  }

  CHECK(errors == 0, "seed %u: %d read beats refused", seed, errors);
  /* writes still open are performed in the order they began */
  for (;;) {
    struct race_request *oldest = NULL;
    for (int index = 0; index < RACE_REQUESTS; index++)
      if (request[index].active && (!oldest || request[index].order < oldest->order))
        oldest = &request[index];
    if (!oldest)
      break;
    for (int beat = oldest->performed; oldest->write && beat < oldest->beats; beat++)
      for (int lane = 0; lane < 32; lane++)
        if ((oldest->strb[beat] >> lane) & 1)
          memory[(int)(oldest->addr - base) + beat * 32 + lane] =
              (uint8_t)(oldest->data[beat][lane >> 2] >> (8 * (lane & 3)));
    gk_model_done(oldest->handle);
    oldest->active = 0;
  }
  int bad = 0;
  for (int chunk = 0; chunk < RACE_BYTES / 64; chunk++) {
    uint32_t line[16];
    for (int word = 0; word < 16; word++) {
      line[word] = 0;
      for (int byte = 0; byte < 4; byte++)
        line[word] |= (uint32_t)memory[chunk * 64 + word * 4 + byte] << (8 * byte);
    }
    bad += gk_model_final_check(base + 64ull * (unsigned long long)chunk, line, 0);
  }
  CHECK(bad == 0, "seed %u: final image: %d bytes refused", seed, bad);
}

static void test_race(void)
{
  for (unsigned int seed = 1; seed <= 8; seed++)
    race_run(seed * 7919u);
}

/* ----------------------------------------------------------------------------
 * Random exact-mode traffic against a plain memory
 *
 * Bursts of every type and size go to 48 sectors spread over four sets,
 * through partitions with small quotas, with cleans now and then. Beat
 * addresses are worked out again here from the AXI rules. Read data, the
 * quota rules, the counts, the one-place rule of subsectors and, after a
 * final clean, far memory are compared with a plain byte array.
 * ------------------------------------------------------------------------- */
#define SHADOW_SECTORS 48

static uint8_t shadow[SHADOW_SECTORS * 4096];

static unsigned long long shadow_sector(int sector)
{
  return 0x7000000000ull + (unsigned long long)(sector % 4) * SECTOR +
         (unsigned long long)(sector / 4) * 16 * SECTOR;
}

/* first and last byte of beat n, from the AXI address rules */
static void axi_beat(unsigned long long addr, int len, int size, int burst, int n,
                     unsigned long long *first, unsigned long long *last)
{
  unsigned long long bytes = 1ull << size;
  unsigned long long aligned = addr & ~(bytes - 1);
  unsigned long long start;

  if (burst == GK_BURST_FIXED) {
    start = addr;
  } else if (burst == GK_BURST_INCR) {
    start = n ? aligned + (unsigned long long)n * bytes : addr;
  } else {
    unsigned long long window = bytes * (unsigned long long)(len + 1);
    unsigned long long boundary = (addr / window) * window;
    start = aligned + (unsigned long long)n * bytes;
    if (start >= boundary + window)
      start -= window;
  }
  *first = start;
  *last = (start & ~(bytes - 1)) + bytes - 1;
}

static void check_state(const char *when)
{
  unsigned long long occupancy[16] = {0};
  unsigned long long valid[16] = {0};
  int both = 0;

  for (int set = 0; set < gk_model_num_sets(); set++)
    for (int way = 0; way < gk_model_num_ways(); way++) {
      if (!gk_model_way_valid(set, way))
        continue;
      int part = gk_model_way_part(set, way);
      unsigned int mask = gk_model_way_valid_mask(set, way);
      occupancy[part]++;
      for (int sub = 0; sub < 16; sub++)
        if ((mask >> sub) & 1) {
          valid[part]++;
          both += gk_model_nt_lookup(gk_model_way_sector(set, way) +
                                     256ull * (unsigned long long)sub) >= 0;
        }
    }
  CHECK(both == 0, "%s: %d subsectors in both places", when, both);
  for (int part = 0; part < gk_model_num_parts(); part++)
    CHECK(gk_model_counter(part, GK_CNT_OCCUPANCY) == occupancy[part] &&
          gk_model_counter(part, GK_CNT_VALID_SUBSECTORS) == valid[part],
          "%s: partition %d counts", when, part);
}

static void test_random_exact(void)
{
  static const unsigned int min_sectors[4] = {0, 6, 0, 0};
  static const unsigned int max_sectors[4] = {32, 32, 5, 32};
  static const unsigned int way_mask[4] = {0xFF, 0xFF, 0xFF, 0x01};
  uint32_t data[8];
  uint32_t lanes;
  int poison;
  int wrong_data = 0;
  int wrong_lanes = 0;
  int wrong_quota = 0;

  setup(GK_BUILD_SMALL, 4);
  race_seed = 99;
  for (int sector = 0; sector < SHADOW_SECTORS; sector++)
    for (int byte = 0; byte < 4096; byte++)
      shadow[sector * 4096 + byte] =
          (uint8_t)(gk_model_far_default(shadow_sector(sector) + (unsigned long long)byte) >>
                    (8 * (byte & 3)));
  for (int part = 0; part < 4; part++) {
    gk_model_set_part(part, GK_PART_MIN, min_sectors[part]);
    gk_model_set_part(part, GK_PART_MAX, max_sectors[part]);
    gk_model_set_part(part, GK_PART_WAY_MASK, way_mask[part]);
  }
  CHECK(gk_model_commit() == 1, "random quotas");

  for (int step = 0; step < 20000; step++) {
    int choice = (int)race_random(100);
    int part = (int)race_random(4);
    int sector = (int)race_random(SHADOW_SECTORS);

    if (choice < 2) {
      int last = sector + (int)race_random(8);
      CHECK(gk_model_maint(race_random(2) ? GK_MAINT_CLEAN : GK_MAINT_CLEAN_INV,
                           (int)race_random(3), part, shadow_sector(sector),
                           shadow_sector(last < SHADOW_SECTORS ? last : sector)) == 0,
            "maintenance");
      check_state("after maintenance");
      continue;
    }

    int size = (int)race_random(6);
    int burst = (int)race_random(3);
    int len = burst == GK_BURST_WRAP ? (2 << race_random(4)) - 1
            : burst == GK_BURST_FIXED ? (int)race_random(16) : (int)race_random(32);
    int write = choice < 50;
    unsigned long long addr = shadow_sector(sector) + race_random(4096);
    if (burst == GK_BURST_WRAP)
      addr &= ~((1ull << size) - 1);
    if (burst == GK_BURST_INCR &&
        (addr & 0xFFF) + ((unsigned long long)len + 1) * (1ull << size) > 4096)
      addr &= ~0xFFFull;

    unsigned long long occupancy[16];
    for (int index = 0; index < 4; index++)
      occupancy[index] = gk_model_counter(index, GK_CNT_OCCUPANCY);

    int handle = gk_model_begin((int)race_random(2), part, (int)race_random(4), write, addr,
                                len, size, burst);
    CHECK(handle >= 0, "begin");
    for (int beat = 0; write && beat <= len; beat++) {
      unsigned long long first;
      unsigned long long last;
      uint32_t strb = race_random(3) ? 0xFFFFFFFFu : race_random(0x10000) << 16 | race_random(0x10000);
      for (int word = 0; word < 8; word++)
        data[word] = race_random(0x10000) << 16 | race_random(0x10000);
      gk_model_wbeat(handle, beat, data, strb);
      axi_beat(addr, len, size, burst, beat, &first, &last);
      for (unsigned long long byte = first; byte <= last; byte++) {
        int lane = (int)(byte & 31);
        if ((strb >> lane) & 1)
          shadow[sector * 4096 + (int)(byte & 0xFFF)] = (uint8_t)(data[lane >> 2] >> (8 * (lane & 3)));
      }
    }
    CHECK(gk_model_exec(handle) > 0, "exec");

    /* quota rules on the sector miss */
    for (int index = 0; index < gk_model_lookup_count(); index++) {
      if (gk_model_lookup_field(index, GK_LF_KIND) != GK_KIND_SECTOR_MISS)
        continue;
      int way = (int)gk_model_lookup_field(index, GK_LF_WAY);
      wrong_quota += !((way_mask[part] >> way) & 1);
      if (!gk_model_lookup_field(index, GK_LF_VICTIM))
        continue;
      int victim = (int)gk_model_lookup_field(index, GK_LF_VICTIM_PART);
      wrong_quota += victim != part && occupancy[victim] <= min_sectors[victim];
      wrong_quota += victim != part && occupancy[part] >= max_sectors[part];
    }

    for (int beat = 0; !write && beat <= len; beat++) {
      unsigned long long first;
      unsigned long long last;
      uint32_t expect_lanes = 0;
      gk_model_rexpect(handle, beat, data, &lanes, &poison);
      axi_beat(addr, len, size, burst, beat, &first, &last);
      for (unsigned long long byte = first; byte <= last; byte++) {
        int lane = (int)(byte & 31);
        expect_lanes |= 1u << lane;
        wrong_data += (uint8_t)(data[lane >> 2] >> (8 * (lane & 3))) !=
                      shadow[sector * 4096 + (int)(byte & 0xFFF)];
      }
      wrong_lanes += lanes != expect_lanes || poison;
    }
    gk_model_done(handle);
    if (step % 1000 == 0)
      check_state("during random traffic");
  }
  CHECK(wrong_data == 0, "%d read bytes differ from the plain memory", wrong_data);
  CHECK(wrong_lanes == 0, "%d read beats with wrong lanes or poison", wrong_lanes);
  CHECK(wrong_quota == 0, "%d fills break a quota rule", wrong_quota);
  check_state("after random traffic");

  /* a full clean leaves far memory equal to the plain memory */
  CHECK(gk_model_maint(GK_MAINT_CLEAN, GK_SCOPE_ALL, 0, 0, 0) == 0, "final clean");
  int wrong_far = 0;
  for (int sector = 0; sector < SHADOW_SECTORS; sector++)
    for (int byte = 0; byte < 4096; byte++)
      wrong_far += gk_model_far_byte(shadow_sector(sector) + (unsigned long long)byte) !=
                   shadow[sector * 4096 + byte];
  CHECK(wrong_far == 0, "%d far bytes differ from the plain memory", wrong_far);
  printf("  random exact traffic: hits %llu, misses %llu, far writes %llu bytes\n",
         gk_model_counter(0, GK_CNT_HITS) + gk_model_counter(1, GK_CNT_HITS) +
             gk_model_counter(2, GK_CNT_HITS) + gk_model_counter(3, GK_CNT_HITS),
         gk_model_counter(0, GK_CNT_MISSES) + gk_model_counter(1, GK_CNT_MISSES) +
             gk_model_counter(2, GK_CNT_MISSES) + gk_model_counter(3, GK_CNT_MISSES),
         gk_model_counter(0, GK_CNT_FAR_WR) + gk_model_counter(1, GK_CNT_FAR_WR) +
             gk_model_counter(2, GK_CNT_FAR_WR) + gk_model_counter(3, GK_CNT_FAR_WR));
}

/* ----------------------------------------------------------------------------
 * Near errors, piece counts and pseudo-LRU bits set by the testbench
 * ------------------------------------------------------------------------- */
static void test_injection(void)
{
  unsigned long long base = 0x500000000ull;
  uint32_t data[8];
  uint32_t lanes;
  int poison;

  setup(GK_BUILD_SMALL, 4);
  read32(1, base);
  read32(1, base + 0x100);

  /* a near R error fails every beat of the read hit, and only once */
  CHECK(gk_model_near_error(base + 0x10, 0) == 0, "inject near read error");
  int handle = gk_model_begin(0, 1, 0, 0, base, 7, 5, GK_BURST_INCR);
  gk_model_exec(handle);
  for (int beat = 0; beat < 8; beat++) {
    gk_model_rexpect(handle, beat, data, &lanes, &poison);
    CHECK(poison == 1 && gk_model_rresp(handle, beat) == GK_RESP_SLVERR, "beat %d failed", beat);
  }
  gk_model_done(handle);
  CHECK(read32(1, base) == GK_KIND_HIT && gk_model_lookup_field(0, GK_LF_POISON) == 0,
        "next hit is clean");

  /* a near B error fails the B of the write hit only */
  CHECK(gk_model_near_error(base + 0x100, 1) == 0, "inject near write error");
  handle = write_beats(0, 1, 1, base + 0x100, 0, 0x51, 0xFFFFFFFF);
  gk_model_exec(handle);
  CHECK(gk_model_resp(handle) == GK_RESP_SLVERR, "write hit answered SLVERR");
  gk_model_done(handle);
  handle = write_beats(0, 1, 1, base + 0x100, 0, 0x52, 0xFFFFFFFF);
  gk_model_exec(handle);
  CHECK(gk_model_resp(handle) == GK_RESP_OKAY, "next write OKAY");
  gk_model_done(handle);

  /* every piece is counted once as a hit or a miss */
  CHECK(gk_model_counter(1, GK_CNT_PIECES) ==
            gk_model_counter(1, GK_CNT_HITS) + gk_model_counter(1, GK_CNT_MISSES),
        "pieces %llu, hits %llu, misses %llu", gk_model_counter(1, GK_CNT_PIECES),
        gk_model_counter(1, GK_CNT_HITS), gk_model_counter(1, GK_CNT_MISSES));
  handle = gk_model_begin(0, 2, 0, 0, base + 0x1F0, 1, 5, GK_BURST_INCR);
  CHECK(gk_model_counter(2, GK_CNT_PIECES) == 2, "a burst across a subsector is two pieces");
  gk_model_done(handle);
  gk_model_counters_clear();
  CHECK(gk_model_counter(2, GK_CNT_PIECES) == 0, "pieces cleared with the counters");

  /* a flipped root bit sends the next victim to the other half */
  setup(GK_BUILD_SMALL, 4);
  CHECK(gk_model_plru(0) == 0, "pseudo-LRU resets to zero");
  CHECK(gk_model_plru_flip(0, 0) == 0 && gk_model_plru(0) == 1, "root flipped");
  read32(0, base);
  CHECK(gk_model_lookup_field(0, GK_LF_WAY) == 4, "first fill goes right, to way 4");
  CHECK(gk_model_plru_flip(0, 7) < 0, "node 7 does not exist with eight ways");
  CHECK(gk_model_tags_known() == 1, "tags known in exact mode");
}

/* ----------------------------------------------------------------------------
 * Temporality rules of the interface specification, one by one
 * ------------------------------------------------------------------------- */
static void test_nt_rules(void)
{
  unsigned long long stride = 16 * SECTOR;
  unsigned long long a = 0x20000000ull;
  unsigned long long b = a + stride;
  unsigned long long c = a + 2 * stride;

  /* a write hit sets the reuse bit, so the evicted sector stays temporal */
  setup(GK_BUILD_SMALL, 16);
  confine(0, 0x01);
  int handle = write_beats(0, 0, 1, a, 0, 0x61, 0xFFFFFFFF);
  gk_model_exec(handle);
  gk_model_done(handle);
  handle = write_beats(0, 0, 1, a + 0x20, 0, 0x62, 0xFFFFFFFF);
  gk_model_exec(handle);
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_HIT, "write hit");
  gk_model_done(handle);
  read32(0, b);
  CHECK(gk_model_hint(a, 0) == 0, "reused by a write, hint stays T");
  CHECK(gk_model_hint(b, 1) == 0, "hint is per partition");

  /* a subsector miss of a present sector fills the main array whatever the hint */
  read32(0, c);
  CHECK(gk_model_hint(b, 0) == 1, "b left without reuse");
  read32(0, b);
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_NT_FILL, "b to the NT buffer");
  read32(0, c + 0x100);
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_SUB_MISS, "subsector miss to the main array");

  /* an NT write hit makes the entry dirty; its displacement writes it back,
   * charged to the partition whose fill displaced it */
  handle = write_beats(0, 0, 1, b + 0x40, 0, 0x63, 0xFFFFFFFF);
  gk_model_exec(handle);
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_NT_HIT, "NT write hit");
  gk_model_done(handle);
  gk_model_set_part(2, GK_PART_MAX, 0);
  CHECK(gk_model_commit() == 1, "partition 2 may hold no sector");
  int found = 0;
  for (int index = 0; index < 64; index++) {
    CHECK(read32(2, 0x40000000ull + (unsigned long long)index * stride) == GK_KIND_NT_FILL,
          "partition 2 at its maximum fills the NT buffer");
    if (gk_model_lookup_field(0, GK_LF_NT_VICTIM) != 1)
      continue;
    found = gk_model_lookup_field(0, GK_LF_NT_VICTIM_ADDR) == b;
    CHECK(found && index == 63, "b displaced by the 64th fill");
    CHECK(gk_model_lookup_field(0, GK_LF_NT_VICTIM_WB) == 1, "dirty entry written back");
    for (int op = 0; op < gk_model_far_count(); op++)
      if (gk_model_far_field(op, GK_FF_WRITE) == 1)
        CHECK(gk_model_far_field(op, GK_FF_CAUSE) == GK_CAUSE_NT_EVICT &&
              gk_model_far_field(op, GK_FF_PART) == 2, "charged to the displacing partition");
  }
  CHECK(found, "b displaced from the NT buffer");
  CHECK(gk_model_hint(b, 0) == 0, "displaced sector's hint back to T");

  /* a poisoned set allocates nothing, in the NT buffer either */
  setup(GK_BUILD_SMALL, 16);
  confine(0, 0x01);
  read32(0, a);
  read32(0, b);
  CHECK(gk_model_hint(a, 0) == 1, "a non-temporal");
  CHECK(gk_model_tag_error(0, 0, GK_TERR_FLAG) == 5, "set 0 poisoned");
  CHECK(read32(0, a) == GK_KIND_POISON_SET && gk_model_nt_lookup(a) < 0, "no NT fill");

  /* invalidation by maintenance or by an error leaves the hints alone */
  gk_model_clear_set_poison(0);
  CHECK(gk_model_maint(GK_MAINT_INVAL, GK_SCOPE_ALL, 0, 0, 0) == 0, "invalidate all");
  CHECK(gk_model_hint(a, 0) == 1 && gk_model_hint(b, 0) == 0, "hints kept by invalidate");
  read32(0, c);
  CHECK(gk_model_tag_error(0, 0, GK_TERR_IDENTITY) == 1, "identity error on c");
  CHECK(gk_model_hint(c, 0) == 0, "hint kept by an error invalidation");

  /* a partition at its maximum with no way in the set fills the NT buffer */
  setup(GK_BUILD_SMALL, 16);
  gk_model_set_part(3, GK_PART_MAX, 1);
  CHECK(gk_model_commit() == 1, "partition 3 at most one sector");
  read32(3, a);
  CHECK(read32(3, a + 0x1000) == GK_KIND_NT_FILL, "no candidate, so the NT buffer");

  /* a sector installed while one of its subsectors is buffered writes that
   * subsector back first, charged to the installing partition */
  setup(GK_BUILD_SMALL, 16);
  confine(0, 0x01);
  read32(0, a);
  read32(0, b);
  handle = write_beats(0, 0, 1, a, 0, 0x64, 0xFFFFFFFF);
  gk_model_exec(handle);
  CHECK(gk_model_lookup_field(0, GK_LF_KIND) == GK_KIND_NT_FILL, "a.0 written into the NT buffer");
  gk_model_done(handle);
  int far_before = gk_model_far_count();
  CHECK(read32(1, a + 0x100) == GK_KIND_SECTOR_MISS, "partition 1 installs a");
  CHECK(gk_model_nt_lookup(a) < 0, "a.0 left the NT buffer");
  int written = 0;
  for (int op = far_before; op < gk_model_far_count(); op++)
    if (gk_model_far_field(op, GK_FF_WRITE) == 1) {
      written++;
      CHECK(gk_model_far_field(op, GK_FF_ADDR) == a && gk_model_far_field(op, GK_FF_PART) == 1 &&
            gk_model_far_field(op, GK_FF_CAUSE) == GK_CAUSE_NT_EVICT, "a.0 written back");
    }
  CHECK(written == 1, "one write-back");
  CHECK(read32(1, a) == GK_KIND_SUB_MISS, "a.0 is now a subsector miss");
}

int main(void)
{
  struct {
    const char *name;
    void (*run)(void);
  } tests[] = {
    {"sequence steps", test_sequence_steps},
    {"pseudo-LRU", test_plru},
    {"victim order", test_victim_order},
    {"hint table", test_hint},
    {"data and write-backs", test_data},
    {"errors and poison", test_errors},
    {"injected errors and counts", test_injection},
    {"temporality rules", test_nt_rules},
    {"concurrency", test_concurrency},
    {"concurrency against a simulated memory", test_race},
    {"random exact traffic against a plain memory", test_random_exact},
  };

  for (int build = GK_BUILD_LARGE; build <= GK_BUILD_SMALL; build++)
    for (int n = 2; n <= 9; n += 7) {
      int before = failures;
      test_sequence(build, GK_SEQ_AB, n);
      test_sequence(build, GK_SEQ_ANB, n);
      printf("%s worked sequences, %s build, n = %d\n", failures == before ? "PASS" : "FAIL",
             build == GK_BUILD_LARGE ? "large" : "small", n);
    }
  for (size_t index = 0; index < sizeof tests / sizeof tests[0]; index++) {
    int before = failures;
    tests[index].run();
    printf("%s %s\n", failures == before ? "PASS" : "FAIL", tests[index].name);
  }
  printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}

/* ============================================================================
 * gk_model.c : transaction-level reference model of the system cache
 * ============================================================================ */
#include "gk_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ----------------------------------------------------------------------------
 * Geometry
 * ------------------------------------------------------------------------- */
#define MAX_WAYS       16
#define MAX_PARTS      16
#define SUBS           16
#define SUB_BYTES      256
#define BEAT_BYTES     32
#define CHUNK_BYTES    64
#define NT_ENTRIES     64
#define HINT_SLICE     1024
#define HINT_ENTRIES   4096
#define COUNTER_MASK   0xFFFFFFFFFFFFull
#define NONE           0xFFFFFFFFFFFFFFFFull

typedef unsigned long long u64;

struct way {
  u64      sector;       /* PA[47:12] */
  uint16_t valid;
  uint16_t dirty;
  uint8_t  part;
  uint8_t  reuse;
};

struct set {
  struct way way[MAX_WAYS];
  uint16_t   plru;
  uint8_t    poisoned;
};

struct nt_entry {
  u64      subsector;    /* PA[47:8] */
  u64      stamp;
  uint8_t  valid;
  uint8_t  dirty;
  uint8_t  poison;
  uint8_t  part;
};

struct lookup {
  u64 field[GK_LF_ERROR + 1];
};

struct far_op {
  u64 field[GK_FF_STRB + 1];
};

/* ----------------------------------------------------------------------------
 * Sparse byte images
 * ------------------------------------------------------------------------- */

/* One write piece's bytes. A byte stays covered after its value is ruled
 * out, because the write still orders the ones before it. */
struct record {
  struct record       *next;
  struct request_info *owner;
  int                  piece;
  uint8_t              value[SUB_BYTES];
  uint32_t             covers[SUB_BYTES / 32];
  uint32_t             live[SUB_BYTES / 32];
};

/* begin and end times outlive the request slot */
struct request_info {
  u64 begin;
  u64 end;               /* 0 while outstanding */
  int port;
  int id;
  int refs;
};

struct node {
  u64            key;    /* PA[47:8] */
  uint8_t        base[SUB_BYTES];
  uint32_t       base_live[SUB_BYTES / 32];
  uint8_t        poison; /* far image: WUSER of each 64-byte beat */
  uint8_t        error;  /* far image: beats failing the next read */
  uint8_t        written;
  struct record *records;
};

struct map {
  struct node **slot;
  size_t        size;
  size_t        used;
};

/* ----------------------------------------------------------------------------
 * Requests
 * ------------------------------------------------------------------------- */
struct request {
  int                  in_use;
  int                  port;
  int                  part;
  int                  id;
  int                  write;
  u64                  addr;
  int                  beats;
  int                  size;
  int                  burst;
  int                  executed;
  struct request_info *info;
  uint8_t             *data;       /* beats * 32 */
  uint32_t            *strb;
  uint8_t             *poison;     /* per beat, set by exec */
  uint8_t             *error;      /* per beat, set by exec */
  int                  write_error;
  int                 *piece;       /* piece of each beat */
  struct observation  *seen;
  int                  seen_count;
  int                  seen_cap;
};

/* what one read piece showed of one racing write piece */
struct observation {
  struct request_info *writer;
  int                  writer_piece;
  int                  piece;
  int                  flags;
};

#define SEEN_NEW  1
#define SEEN_OLD  2
#define SEEN_TORN 4

/* ----------------------------------------------------------------------------
 * Model state
 * ------------------------------------------------------------------------- */
static struct {
  int              ready;
  int              build;
  int              ports;
  int              parts;
  int              ways;
  int              sets;
  u64              set_mask;

  struct set      *set;
  struct nt_entry  nt[NT_ENTRIES];
  uint8_t          hint[HINT_ENTRIES];
  u64              nt_clock;

  unsigned int     shadow[MAX_PARTS][GK_PART_SHARE + 1];
  unsigned int     active[MAX_PARTS][GK_PART_SHARE + 1];
  u64              occupancy[MAX_PARTS];
  u64              valid_subsectors[MAX_PARTS];
  u64              counter[MAX_PARTS][GK_CNT_FAR_WR + 1];
  u64              pieces[MAX_PARTS];
  u64              near_error[2];    /* subsector + 1 of the next failing read, write */

  unsigned int     seed;
  struct map       image;
  struct map       far;
  int              tags_known;
  u64              clock;

  struct request  *request;
  int              request_count;

  struct lookup   *lookup;
  int              lookup_count;
  int              lookup_cap;
  struct far_op   *far_op;
  int              far_count;
  int              far_cap;

  u64             *touched;
  int              touched_count;

  char             error[256];
} m;

static int fail(const char *format, ...)
{
  va_list args;

  va_start(args, format);
  vsnprintf(m.error, sizeof m.error, format, args);
  va_end(args);
  return -1;
}

static void *grow(void *array, int *cap, int need, size_t item)
{
  if (need <= *cap)
    return array;
  int next = *cap ? *cap : 16;
  while (next < need)
    next *= 2;
  array = realloc(array, (size_t)next * item);
  if (!array) {
    fprintf(stderr, "gk_model: out of memory\n");
    abort();
  }
  *cap = next;
  return array;
}

static int popcount16(unsigned int value)
{
  int count = 0;
  for (; value; value &= value - 1)
    count++;
  return count;
}

static int bit_get(const uint32_t *bits, int index)
{
  return (bits[index >> 5] >> (index & 31)) & 1;
}

static void bit_set(uint32_t *bits, int index, int value)
{
  if (value)
    bits[index >> 5] |= 1u << (index & 31);
  else
    bits[index >> 5] &= ~(1u << (index & 31));
}

/* ----------------------------------------------------------------------------
 * Far-memory background
 * ------------------------------------------------------------------------- */
static uint32_t mix(u64 value)
{
  value ^= value >> 33;
  value *= 0xff51afd7ed558ccdull;
  value ^= value >> 33;
  value *= 0xc4ceb9fe1a85ec53ull;
  value ^= value >> 33;
  return (uint32_t)value;
}

unsigned int gk_model_far_default(unsigned long long addr)
{
  return mix(((addr >> 2) << 8) ^ ((u64)m.seed << 52) ^ m.seed);
}

static uint8_t background(u64 addr)
{
  return (uint8_t)(gk_model_far_default(addr) >> (8 * (addr & 3)));
}

void gk_model_far_seed(unsigned int seed)
{
  m.seed = seed;
}

/* ----------------------------------------------------------------------------
 * Subsector maps
 * ------------------------------------------------------------------------- */
static size_t map_index(const struct map *map, u64 key)
{
  return (size_t)(mix(key) ^ (mix(key >> 32) << 7)) & (map->size - 1);
}

static struct node *map_find(const struct map *map, u64 key)
{
  if (!map->size)
    return NULL;
  for (size_t index = map_index(map, key);; index = (index + 1) & (map->size - 1)) {
    struct node *node = map->slot[index];
    if (!node)
      return NULL;
    if (node->key == key)
      return node;
  }
}

static void map_put(struct map *map, struct node *node)
{
  if (2 * (map->used + 1) > map->size) {
    struct map bigger;
    bigger.size = map->size ? 2 * map->size : 1024;
    bigger.used = 0;
    bigger.slot = (struct node **)calloc(bigger.size, sizeof(struct node *));
    if (!bigger.slot) {
      fprintf(stderr, "gk_model: out of memory\n");
      abort();
    }
    for (size_t index = 0; index < map->size; index++)
      if (map->slot[index])
        map_put(&bigger, map->slot[index]);
    free(map->slot);
    *map = bigger;
  }
  size_t index = map_index(map, node->key);
  while (map->slot[index])
    index = (index + 1) & (map->size - 1);
  map->slot[index] = node;
  map->used++;
}

static void info_release(struct request_info *info)
{
  if (--info->refs == 0)
    free(info);
}

static void map_clear(struct map *map)
{
  for (size_t index = 0; index < map->size; index++) {
    struct node *node = map->slot[index];
    if (!node)
      continue;
    while (node->records) {
      struct record *record = node->records;
      node->records = record->next;
      info_release(record->owner);
      free(record);
    }
    free(node);
  }
  free(map->slot);
  memset(map, 0, sizeof *map);
}

static struct node *far_node(u64 key, int create)
{
  struct node *node = map_find(&m.far, key);
  if (node || !create)
    return node;
  node = (struct node *)calloc(1, sizeof *node);
  node->key = key;
  for (int byte = 0; byte < SUB_BYTES; byte++)
    node->base[byte] = background((key << 8) + (u64)byte);
  map_put(&m.far, node);
  return node;
}

static struct node *image_node(u64 key, int create)
{
  struct node *node = map_find(&m.image, key);
  if (node || !create)
    return node;
  node = (struct node *)calloc(1, sizeof *node);
  node->key = key;
  struct node *far = far_node(key, 0);
  for (int byte = 0; byte < SUB_BYTES; byte++)
    node->base[byte] = far ? far->base[byte] : background((key << 8) + (u64)byte);
  memset(node->base_live, 0xFF, sizeof node->base_live);
  map_put(&m.image, node);
  return node;
}

/* ----------------------------------------------------------------------------
 * Allowed values under concurrency
 * ------------------------------------------------------------------------- */
static int ordered_before(const struct request_info *first,
                          const struct request_info *second)
{
  if (first == second)
    return 0;
  if (first->end && first->end < second->begin)
    return 1;
  return first->port == second->port && first->id == second->id &&
         first->begin < second->begin;
}

/* earliest begin of any outstanding request */
static u64 horizon(void)
{
  u64 earliest = m.clock + 1;
  for (int index = 0; index < m.request_count; index++)
    if (m.request[index].in_use && m.request[index].info->begin < earliest)
      earliest = m.request[index].info->begin;
  return earliest;
}

/* A version can be seen by a read that began at read_begin unless a later
 * write to the byte was done before that. Every record present has begun,
 * and the base value is ordered before all of them. */
static int record_visible(const struct node *node, const struct record *record,
                          int byte, u64 read_begin)
{
  for (const struct record *later = node->records; later; later = later->next)
    if (bit_get(later->covers, byte) && later->owner->end &&
        later->owner->end < read_begin && ordered_before(record->owner, later->owner))
      return 0;
  return 1;
}

static int base_visible(const struct node *node, int byte, u64 read_begin)
{
  if (!bit_get(node->base_live, byte))
    return 0;
  for (const struct record *later = node->records; later; later = later->next)
    if (bit_get(later->covers, byte) && later->owner->end && later->owner->end < read_begin)
      return 0;
  return 1;
}

/* Drops versions no present or future read can see, and folds a single
 * settled survivor into the base value. */
static void node_prune(struct node *node)
{
  u64 limit = horizon();

  for (int byte = 0; byte < SUB_BYTES; byte++) {
    int   live_count = 0;
    struct record *survivor = NULL;

    if (base_visible(node, byte, limit))
      live_count++;
    else
      bit_set(node->base_live, byte, 0);
    for (struct record *record = node->records; record; record = record->next) {
      if (!bit_get(record->live, byte))
        continue;
      if (record_visible(node, record, byte, limit)) {
        live_count++;
        survivor = record;
      } else {
        bit_set(record->live, byte, 0);
      }
    }
    /* the survivor becomes the base, ahead of every record left */
    if (live_count == 1 && survivor && survivor->owner->end &&
        survivor->owner->end < limit) {
      node->base[byte] = survivor->value[byte];
      bit_set(node->base_live, byte, 1);
      for (struct record *record = node->records; record; record = record->next) {
        bit_set(record->live, byte, 0);
        bit_set(record->covers, byte, 0);
      }
    }
  }

  struct record **link = &node->records;
  while (*link) {
    struct record *record = *link;
    int alive = 0;
    for (int word = 0; word < SUB_BYTES / 32; word++)
      alive |= record->live[word] != 0;
    if (alive || !record->owner->end) {
      link = &record->next;
    } else {
      *link = record->next;
      info_release(record->owner);
      free(record);
    }
  }
}

/* Marks the values a read may see, one bit per byte value, and returns how
 * many there are. newest gets the value of the latest write among them. */
static int allowed_values(u64 addr, u64 read_begin, uint32_t allowed[8], uint8_t *newest)
{
  struct node *node = image_node(addr >> 8, 0);
  int byte = (int)(addr & 0xFF);
  int count = 0;
  u64 newest_begin = 0;

  memset(allowed, 0, 8 * sizeof(uint32_t));
  if (!node) {
    *newest = background(addr);
    bit_set(allowed, *newest, 1);
    return 1;
  }
  if (base_visible(node, byte, read_begin)) {
    *newest = node->base[byte];
    bit_set(allowed, *newest, 1);
  }
  for (struct record *record = node->records; record; record = record->next) {
    if (!bit_get(record->live, byte) || !record_visible(node, record, byte, read_begin))
      continue;
    bit_set(allowed, record->value[byte], 1);
    if (record->owner->begin >= newest_begin) {
      newest_begin = record->owner->begin;
      *newest = record->value[byte];
    }
  }
  for (int value = 0; value < 256; value++)
    count += bit_get(allowed, value);
  return count;
}

/* Keeps only the versions equal to the value a settled read returned. An
 * older read still open may have seen another one, so it must be the
 * oldest request open. */
static void learn(u64 addr, u64 read_begin, uint8_t seen)
{
  struct node *node = image_node(addr >> 8, 0);
  int byte = (int)(addr & 0xFF);

  if (!node || horizon() < read_begin)
    return;
  for (struct record *record = node->records; record; record = record->next)
    if (bit_get(record->live, byte) && (!record->owner->end || record->owner->end >= read_begin))
      return;
  if (node->base[byte] != seen)
    bit_set(node->base_live, byte, 0);
  for (struct record *record = node->records; record; record = record->next)
    if (record->value[byte] != seen) {
      bit_set(record->live, byte, 0);
      bit_set(record->covers, byte, 0);
    }
}

/* value for model-internal use, which must be unique */
static uint8_t image_byte(u64 addr)
{
  uint32_t allowed[8];
  uint8_t  newest = 0;

  allowed_values(addr, m.clock + 1, allowed, &newest);
  return newest;
}

/* image and far image agree on a subsector the cache no longer holds dirty */
static void image_revert(u64 key)
{
  struct node *node = image_node(key, 0);
  struct node *far = far_node(key, 0);

  if (!node)
    return;
  for (int byte = 0; byte < SUB_BYTES; byte++) {
    node->base[byte] = far ? far->base[byte] : background((key << 8) + (u64)byte);
    bit_set(node->base_live, byte, 1);
  }
  for (struct record *record = node->records; record; record = record->next) {
    memset(record->live, 0, sizeof record->live);
    memset(record->covers, 0, sizeof record->covers);
  }
  node_prune(node);
}

/* ----------------------------------------------------------------------------
 * Result lists
 * ------------------------------------------------------------------------- */
static void results_clear(void)
{
  m.lookup_count = 0;
  m.far_count = 0;
}

static struct lookup *lookup_add(void)
{
  m.lookup = (struct lookup *)grow(m.lookup, &m.lookup_cap, m.lookup_count + 1,
                                   sizeof(struct lookup));
  struct lookup *entry = &m.lookup[m.lookup_count++];
  memset(entry, 0, sizeof *entry);
  entry->field[GK_LF_WAY] = NONE;
  entry->field[GK_LF_NT_SLOT] = NONE;
  return entry;
}

static void counter_add(int part, int counter, u64 amount)
{
  m.counter[part][counter] = (m.counter[part][counter] + amount) & COUNTER_MASK;
}

static struct far_op *far_op_add(int write, u64 subsector, int part, int cause)
{
  m.far_op = (struct far_op *)grow(m.far_op, &m.far_cap, m.far_count + 1,
                                   sizeof(struct far_op));
  struct far_op *op = &m.far_op[m.far_count++];
  memset(op, 0, sizeof *op);
  op->field[GK_FF_WRITE] = (u64)write;
  op->field[GK_FF_ADDR] = subsector << 8;
  op->field[GK_FF_PART] = (u64)part;
  op->field[GK_FF_CAUSE] = (u64)cause;
  op->field[GK_FF_STRB] = 0xF;
  return op;
}

/* returns the beats that get an error response */
static int far_read(u64 subsector, int part, int crit)
{
  struct node *far = far_node(subsector, 0);
  int error = far ? far->error : 0;

  if (far)
    far->error = 0;
  far_op_add(0, subsector, part, GK_CAUSE_FILL)->field[GK_FF_CRIT] = (u64)crit;
  counter_add(part, GK_CNT_FAR_RD, SUB_BYTES);
  return error;
}

/* Writes a whole subsector from the image, or with poison, to far memory. */
static void far_write_back(u64 subsector, int part, int cause, int poison)
{
  struct node *far = far_node(subsector, 1);

  for (int byte = 0; byte < SUB_BYTES; byte++)
    far->base[byte] = image_byte((subsector << 8) + (u64)byte);
  far->poison = poison ? 0xF : 0;
  image_node(subsector, 1);
  far_op_add(1, subsector, part, cause)->field[GK_FF_POISON] = far->poison;
  counter_add(part, GK_CNT_FAR_WR, SUB_BYTES);
}

/* ----------------------------------------------------------------------------
 * Build, reset and queries of the build
 * ------------------------------------------------------------------------- */
static void parts_reset(void)
{
  for (int part = 0; part < MAX_PARTS; part++) {
    unsigned int *reg = m.shadow[part];
    reg[GK_PART_MIN] = 0;
    reg[GK_PART_MAX] = (unsigned int)(m.sets * m.ways);
    reg[GK_PART_WAY_MASK] = (1u << m.ways) - 1;
    reg[GK_PART_RESERVE] = 0;
    reg[GK_PART_WEIGHT] = 1;
    reg[GK_PART_SHARE] = 1;
    memcpy(m.active[part], reg, sizeof m.active[part]);
  }
}

static void request_free(struct request *request)
{
  for (int index = 0; index < request->seen_count; index++)
    info_release(request->seen[index].writer);
  info_release(request->info);
  free(request->data);
  free(request->strb);
  free(request->poison);
  free(request->error);
  free(request->piece);
  free(request->seen);
  memset(request, 0, sizeof *request);
}

static void requests_drop(void)
{
  for (int index = 0; index < m.request_count; index++) {
    struct request *request = &m.request[index];
    if (!request->in_use)
      continue;
    if (!request->info->end)
      request->info->end = ++m.clock;
    request_free(request);
  }
}

void gk_model_reset(void)
{
  if (!m.ready)
    return;
  /* Write-backs in flight may be lost, so only the testbench's far-memory
   * model knows what survived. It is reported back through far_sync. */
  requests_drop();
  map_clear(&m.image);
  map_clear(&m.far);

  memset(m.set, 0, sizeof(struct set) * (size_t)m.sets);
  memset(m.nt, 0, sizeof m.nt);
  memset(m.hint, 0, sizeof m.hint);
  memset(m.occupancy, 0, sizeof m.occupancy);
  memset(m.valid_subsectors, 0, sizeof m.valid_subsectors);
  memset(m.counter, 0, sizeof m.counter);
  memset(m.pieces, 0, sizeof m.pieces);
  memset(m.near_error, 0, sizeof m.near_error);
  parts_reset();
  m.nt_clock = 0;
  m.tags_known = 1;
  results_clear();
}

int gk_model_init(int build, int sets)
{
  int build_sets;

  if (build != GK_BUILD_LARGE && build != GK_BUILD_SMALL)
    return fail("init: unknown build %d", build);
  build_sets = build == GK_BUILD_LARGE ? 8192 : 2048;
  if (sets == 0)
    sets = build_sets;
  if (sets < 4 || sets > build_sets || (sets & (sets - 1)))
    return fail("init: %d sets is not a power of two from 4 to %d", sets, build_sets);

  if (m.ready) {
    requests_drop();
    map_clear(&m.image);
    map_clear(&m.far);
    free(m.set);
  }
  m.ready = 1;
  m.build = build;
  m.ports = build == GK_BUILD_LARGE ? 4 : 2;
  m.parts = build == GK_BUILD_LARGE ? 16 : 8;
  m.ways = build == GK_BUILD_LARGE ? 16 : 8;
  m.sets = sets;
  m.set_mask = (u64)sets - 1;
  m.set = (struct set *)calloc((size_t)sets, sizeof(struct set));
  m.tags_known = 1;
  gk_model_reset();
  return 0;
}

int gk_model_num_ports(void) { return m.ports; }
int gk_model_num_parts(void) { return m.parts; }
int gk_model_num_ways(void)  { return m.ways; }
int gk_model_num_sets(void)  { return m.sets; }

int gk_model_far_error(unsigned long long addr, unsigned int beats)
{
  far_node(addr >> 8, 1)->error = (uint8_t)(beats & 0xF);
  return 0;
}

int gk_model_far_sync(unsigned long long addr, const uint32_t data[16], int poison)
{
  u64 key = addr >> 8;
  int first = (int)(addr & 0xC0);
  struct node *far = far_node(key, 1);
  struct node *node = image_node(key, 1);

  for (int byte = 0; byte < CHUNK_BYTES; byte++) {
    uint8_t value = (uint8_t)(data[byte >> 2] >> (8 * (byte & 3)));
    far->base[first + byte] = value;
    node->base[first + byte] = value;
    bit_set(node->base_live, first + byte, 1);
    for (struct record *record = node->records; record; record = record->next) {
      bit_set(record->live, first + byte, 0);
      bit_set(record->covers, first + byte, 0);
    }
  }
  int chunk = first / CHUNK_BYTES;
  far->poison = (uint8_t)((far->poison & ~(1u << chunk)) | ((poison ? 1u : 0u) << chunk));
  node_prune(node);
  return 0;
}

/* ----------------------------------------------------------------------------
 * Configuration
 * ------------------------------------------------------------------------- */
static const unsigned int part_reg_mask[GK_PART_SHARE + 1] = {
  0x3FFFF, 0x3FFFF, 0xFFFF, 0xFF, 0xF, 0xFF
};

int gk_model_set_part(int part, int reg, unsigned int value)
{
  if (part < 0 || part >= m.parts || reg < 0 || reg > GK_PART_SHARE)
    return fail("set_part: partition %d register %d out of range", part, reg);
  unsigned int mask = part_reg_mask[reg];
  if (reg == GK_PART_WAY_MASK)
    mask = (1u << m.ways) - 1;
  m.shadow[part][reg] = value & mask;
  return 0;
}

unsigned int gk_model_get_part(int part, int reg, int active)
{
  if (part < 0 || part >= m.parts || reg < 0 || reg > GK_PART_SHARE)
    return 0;
  return active ? m.active[part][reg] : m.shadow[part][reg];
}

/* ----------------------------------------------------------------------------
 * Pseudo-LRU
 * ------------------------------------------------------------------------- */
static int way_bits(void)
{
  return m.ways == 16 ? 4 : 3;
}

/* every node on the path points away from the way */
static void plru_touch(struct set *set, int way)
{
  int levels = way_bits();
  int node = 0;

  for (int level = levels - 1; level >= 0; level--) {
    int right = (way >> level) & 1;
    if (right)
      set->plru &= (uint16_t)~(1u << node);
    else
      set->plru |= (uint16_t)(1u << node);
    node = 2 * node + 1 + right;
  }
}

/* follows the pointed side while it holds a candidate; -1 if none */
static int plru_choose(const struct set *set, unsigned int candidates)
{
  int levels = way_bits();
  int node = 0;
  int first = 0;

  if (!candidates)
    return -1;
  for (int level = levels - 1; level >= 0; level--) {
    int half = 1 << level;
    unsigned int left = candidates & (((1u << half) - 1) << first);
    unsigned int right = candidates & (((1u << half) - 1) << (first + half));
    int go_right = (set->plru >> node) & 1;
    if (go_right && !right)
      go_right = 0;
    else if (!go_right && !left)
      go_right = 1;
    if (go_right)
      first += half;
    node = 2 * node + 1 + go_right;
  }
  return first;
}

unsigned int gk_model_plru(int set)
{
  if (set < 0 || set >= m.sets)
    return 0;
  return m.set[set].plru;
}

/* ----------------------------------------------------------------------------
 * Hint table
 * ------------------------------------------------------------------------- */
int gk_model_hint_index(unsigned long long addr, int part)
{
  u64 field_a = (addr >> 14) & 0x3FF;
  u64 field_b = (addr >> 24) & 0x3FF;
  u64 field_c = (addr >> 34) & 0x3FF;
  u64 field_d = (((addr >> 44) & 0xF) << 6) | ((u64)(part & 0xF) << 2);
  int slice = (int)((addr >> 12) & 3);

  return slice * HINT_SLICE + (int)(field_a ^ field_b ^ field_c ^ field_d);
}

int gk_model_hint(unsigned long long addr, int part)
{
  return m.hint[gk_model_hint_index(addr, part)];
}

int gk_model_hint_entry(int index)
{
  if (index < 0 || index >= HINT_ENTRIES)
    return fail("hint_entry: index %d out of range", index);
  return m.hint[index];
}

/* ----------------------------------------------------------------------------
 * Victim choice
 * ------------------------------------------------------------------------- */
static int way_present(const struct way *way)
{
  return (way->valid | way->dirty) != 0;
}

static int choose_victim(int set_index, int part)
{
  struct set  *set = &m.set[set_index];
  unsigned int mask = m.active[part][GK_PART_WAY_MASK];
  unsigned int invalid = 0;
  unsigned int over_max = 0;
  unsigned int own = 0;
  unsigned int over_min = 0;
  int          requester_at_max = m.occupancy[part] >= m.active[part][GK_PART_MAX];
  int          requester_below_min = m.occupancy[part] < m.active[part][GK_PART_MIN];

  for (int way = 0; way < m.ways; way++) {
    const struct way *entry = &set->way[way];
    unsigned int bit = 1u << way;
    if (!(mask & bit))
      continue;
    if (!way_present(entry)) {
      invalid |= bit;
      continue;
    }
    int owner = entry->part;
    if (owner == part)
      own |= bit;
    else if (m.occupancy[owner] > m.active[owner][GK_PART_MAX])
      over_max |= bit;
    else if (m.occupancy[owner] > m.active[owner][GK_PART_MIN])
      over_min |= bit;
  }

  if (requester_at_max)
    return plru_choose(set, own);

  unsigned int order[4];
  order[0] = invalid;
  order[1] = over_max;
  order[2] = requester_below_min ? over_min : own;
  order[3] = requester_below_min ? own : over_min;
  for (int class_index = 0; class_index < 4; class_index++)
    if (order[class_index])
      return plru_choose(set, order[class_index]);
  return -1;
}

/* ----------------------------------------------------------------------------
 * Sector removal
 * ------------------------------------------------------------------------- */
static void occupancy_remove(struct way *entry)
{
  m.occupancy[entry->part]--;
  m.valid_subsectors[entry->part] -= (u64)popcount16(entry->valid);
}

static void evict(struct set *set, int way, int charged, struct lookup *result)
{
  struct way *entry = &set->way[way];

  for (int sub = 0; sub < SUBS; sub++)
    if ((entry->dirty >> sub) & 1)
      far_write_back((entry->sector << 4) | (u64)sub, charged, GK_CAUSE_EVICT,
                     !((entry->valid >> sub) & 1));
  m.hint[gk_model_hint_index(entry->sector << 12, entry->part)] = entry->reuse ? 0 : 1;
  result->field[GK_LF_VICTIM] = 1;
  result->field[GK_LF_VICTIM_SECTOR] = entry->sector << 12;
  result->field[GK_LF_VICTIM_PART] = entry->part;
  result->field[GK_LF_VICTIM_WB_MASK] = entry->dirty;
  occupancy_remove(entry);
  memset(entry, 0, sizeof *entry);
}

/* ----------------------------------------------------------------------------
 * NT buffer
 * ------------------------------------------------------------------------- */
static int nt_find(u64 subsector)
{
  for (int slot = 0; slot < NT_ENTRIES; slot++)
    if (m.nt[slot].valid && m.nt[slot].subsector == subsector)
      return slot;
  return -1;
}

int gk_model_nt_lookup(unsigned long long addr)
{
  return nt_find(addr >> 8);
}

static int nt_replace(void)
{
  int chosen = -1;

  for (int slot = 0; slot < NT_ENTRIES; slot++) {
    if (!m.nt[slot].valid)
      return slot;
    if (chosen < 0 || m.nt[slot].stamp < m.nt[chosen].stamp)
      chosen = slot;
  }
  return chosen;
}

/* the displaced sector's hint returns to temporal */
static void nt_displace(int slot, int charged, struct lookup *result)
{
  struct nt_entry *entry = &m.nt[slot];
  int              write_back = entry->dirty || entry->poison;

  m.hint[gk_model_hint_index(entry->subsector << 8, entry->part)] = 0;
  if (write_back)
    far_write_back(entry->subsector, charged, GK_CAUSE_NT_EVICT, entry->poison);
  result->field[GK_LF_NT_VICTIM] = 1;
  result->field[GK_LF_NT_VICTIM_ADDR] = entry->subsector << 8;
  result->field[GK_LF_NT_VICTIM_WB] = (u64)write_back;
  memset(entry, 0, sizeof *entry);
}

/* a sector is installed only with none of its subsectors buffered: each one
 * is written back if dirty or poisoned, charged to the installing partition,
 * and dropped */
static void nt_flush_sector(u64 sector, int charged)
{
  for (int slot = 0; slot < NT_ENTRIES; slot++) {
    struct nt_entry *entry = &m.nt[slot];
    if (!entry->valid || (entry->subsector >> 4) != sector)
      continue;
    if (entry->dirty || entry->poison)
      far_write_back(entry->subsector, charged, GK_CAUSE_NT_EVICT, entry->poison);
    memset(entry, 0, sizeof *entry);
  }
}

/* ----------------------------------------------------------------------------
 * Burst decomposition
 * ------------------------------------------------------------------------- */
static u64 beat_addr(const struct request *request, int beat)
{
  u64 bytes = 1ull << request->size;
  u64 aligned = request->addr & ~(bytes - 1);

  if (request->burst == GK_BURST_FIXED)
    return request->addr;
  if (request->burst == GK_BURST_WRAP) {
    u64 span = bytes * (u64)request->beats;
    u64 lower = request->addr & ~(span - 1);
    return lower + ((aligned - lower + (u64)beat * bytes) & (span - 1));
  }
  return beat ? aligned + (u64)beat * bytes : request->addr;
}

/* byte lanes of the 32-byte bus the beat uses */
static uint32_t beat_lanes(const struct request *request, int beat)
{
  u64 bytes = 1ull << request->size;
  u64 addr = beat_addr(request, beat);
  u64 end = (addr & ~(bytes - 1)) + bytes;
  uint32_t lanes = 0;

  for (u64 byte = addr; byte < end; byte++)
    lanes |= 1u << (byte & (BEAT_BYTES - 1));
  return lanes;
}

static u64 lane_addr(const struct request *request, int beat, int lane)
{
  return (beat_addr(request, beat) & ~(u64)(BEAT_BYTES - 1)) + (u64)lane;
}

/* A new piece starts wherever the subsector changes or a WRAP burst wraps
 * to the start of its window, so the beats of a piece have increasing
 * addresses and a WRAP burst can visit one subsector twice. */
static int piece_starts(const struct request *request, int beat)
{
  if (!beat)
    return 1;
  if ((beat_addr(request, beat) >> 8) != (beat_addr(request, beat - 1) >> 8))
    return 1;
  return request->burst == GK_BURST_WRAP && beat_addr(request, beat) < beat_addr(request, beat - 1);
}

/* ----------------------------------------------------------------------------
 * Requests
 * ------------------------------------------------------------------------- */
static struct request *request_get(int handle)
{
  if (handle < 0 || handle >= m.request_count || !m.request[handle].in_use) {
    fail("unknown request handle %d", handle);
    return NULL;
  }
  return &m.request[handle];
}

static int outstanding(void)
{
  int count = 0;
  for (int index = 0; index < m.request_count; index++)
    count += m.request[index].in_use;
  return count;
}

int gk_model_begin(int port, int part, int id, int write, unsigned long long addr,
                   int len, int size, int burst)
{
  int handle;

  if (!m.ready)
    return fail("begin: model not initialized");
  if (port < 0 || port >= m.ports || len < 0 || len > 255 || size < 0 || size > 5 ||
      burst < GK_BURST_FIXED || burst > GK_BURST_WRAP)
    return fail("begin: port %d len %d size %d burst %d not legal", port, len, size, burst);
  if (burst == GK_BURST_WRAP &&
      ((len != 1 && len != 3 && len != 7 && len != 15) || (addr & ((1ull << size) - 1))))
    return fail("begin: WRAP burst with len %d at 0x%llx", len, addr);
  if (burst == GK_BURST_FIXED && len > 15)
    return fail("begin: FIXED burst longer than 16 beats");
  if (burst == GK_BURST_INCR &&
      ((addr & ~0xFFFull) != ((((addr >> size) + (u64)len) << size) & ~0xFFFull)))
    return fail("begin: INCR burst at 0x%llx crosses a 4 KiB boundary", addr);

  for (handle = 0; handle < m.request_count; handle++)
    if (!m.request[handle].in_use)
      break;
  if (handle == m.request_count) {
    int cap = m.request_count;
    m.request = (struct request *)grow(m.request, &cap, m.request_count + 1,
                                       sizeof(struct request));
    memset(&m.request[m.request_count], 0, sizeof(struct request) * (size_t)(cap - m.request_count));
    m.request_count = cap;
  }

  struct request *request = &m.request[handle];
  memset(request, 0, sizeof *request);
  request->in_use = 1;
  request->port = port;
  request->part = part;
  request->id = id;
  request->write = write != 0;
  request->addr = addr & 0xFFFFFFFFFFFFull;
  request->beats = len + 1;
  request->size = size;
  request->burst = burst;
  request->info = (struct request_info *)calloc(1, sizeof(struct request_info));
  request->info->begin = ++m.clock;
  request->info->port = port;
  request->info->id = id;
  request->info->refs = 1;
  request->data = (uint8_t *)calloc((size_t)request->beats, BEAT_BYTES);
  request->strb = (uint32_t *)calloc((size_t)request->beats, sizeof(uint32_t));
  request->poison = (uint8_t *)calloc((size_t)request->beats, 1);
  request->error = (uint8_t *)calloc((size_t)request->beats, 1);
  request->piece = (int *)calloc((size_t)request->beats, sizeof(int));
  for (int beat = 1; beat < request->beats; beat++)
    request->piece[beat] = request->piece[beat - 1] + piece_starts(request, beat);
  if (part >= 0 && part < m.parts)
    m.pieces[part] = (m.pieces[part] + (u64)request->piece[request->beats - 1] + 1) & COUNTER_MASK;
  return handle;
}

static int part_legal(const struct request *request)
{
  return request->part >= 0 && request->part < m.parts;
}

static struct record *request_record(struct request *request, struct node *node, int piece)
{
  for (struct record *record = node->records; record; record = record->next)
    if (record->owner == request->info && record->piece == piece)
      return record;

  struct record *record = (struct record *)calloc(1, sizeof *record);
  record->owner = request->info;
  record->piece = piece;
  request->info->refs++;
  record->next = node->records;
  node->records = record;
  return record;
}

int gk_model_wbeat(int handle, int beat, const uint32_t data[8], uint32_t strb)
{
  struct request *request = request_get(handle);

  if (!request)
    return -1;
  if (!request->write || beat < 0 || beat >= request->beats)
    return fail("wbeat: beat %d of request %d not a write beat", beat, handle);
  if (request->executed)
    return fail("wbeat: request %d already executed", handle);
  for (int lane = 0; lane < BEAT_BYTES; lane++)
    request->data[beat * BEAT_BYTES + lane] = (uint8_t)(data[lane >> 2] >> (8 * (lane & 3)));
  request->strb[beat] = strb & beat_lanes(request, beat);
  if (!part_legal(request))
    return 0;

  /* every strobed byte becomes a possible value at once */
  for (int lane = 0; lane < BEAT_BYTES; lane++) {
    if (!((request->strb[beat] >> lane) & 1))
      continue;
    u64 addr = lane_addr(request, beat, lane);
    struct node *node = image_node(addr >> 8, 1);
    struct record *record = request_record(request, node, request->piece[beat]);
    node->written = 1;
    record->value[addr & 0xFF] = request->data[beat * BEAT_BYTES + lane];
    bit_set(record->live, (int)(addr & 0xFF), 1);
    bit_set(record->covers, (int)(addr & 0xFF), 1);
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Lookup of one piece
 * ------------------------------------------------------------------------- */
struct piece {
  u64      subsector;
  int      first_beat;
  int      last_beat;
  int      crit;
  uint32_t written[SUB_BYTES / 32];
};

static int piece_full(const struct piece *piece)
{
  for (int word = 0; word < SUB_BYTES / 32; word++)
    if (piece->written[word] != 0xFFFFFFFFu)
      return 0;
  return 1;
}

static void mark_poison(struct request *request, const struct piece *piece, uint8_t chunks)
{
  for (int beat = piece->first_beat; beat <= piece->last_beat; beat++) {
    int chunk = (int)((beat_addr(request, beat) >> 6) & 3);
    if ((chunks >> chunk) & 1)
      request->poison[beat] = 1;
  }
}

static void mark_error(struct request *request, const struct piece *piece, int chunks)
{
  for (int beat = piece->first_beat; beat <= piece->last_beat; beat++) {
    int chunk = (int)((beat_addr(request, beat) >> 6) & 3);
    if ((chunks >> chunk) & 1)
      request->error[beat] = 1;
  }
}

static int piece_poisoned(const struct request *request, const struct piece *piece)
{
  int poisoned = 0;
  for (int beat = piece->first_beat; beat <= piece->last_beat; beat++)
    poisoned |= request->poison[beat];
  return poisoned;
}

/* 64-byte beats from the first to the last one the piece addresses */
static int piece_span(const struct request *request, const struct piece *piece)
{
  int low = 3;
  int high = 0;

  for (int beat = piece->first_beat; beat <= piece->last_beat; beat++) {
    int chunk = (int)((beat_addr(request, beat) >> 6) & 3);
    low = chunk < low ? chunk : low;
    high = chunk > high ? chunk : high;
  }
  return ((1 << (high + 1)) - 1) & ~((1 << low) - 1);
}

/* A write miss in a poisoned set goes to far memory under its strobes,
 * with WUSER on every beat not wholly strobed. */
static void write_through(const struct request *request, const struct piece *piece)
{
  int beats = piece_span(request, piece);
  int poison = 0;
  struct node *far = far_node(piece->subsector, 1);

  for (int chunk = 0; chunk < 4; chunk++) {
    int count = 0;
    for (int byte = 0; byte < CHUNK_BYTES; byte++)
      count += bit_get(piece->written, chunk * CHUNK_BYTES + byte);
    if (((beats >> chunk) & 1) && count < CHUNK_BYTES)
      poison |= 1 << chunk;
  }
  for (int byte = 0; byte < SUB_BYTES; byte++)
    if (bit_get(piece->written, byte))
      far->base[byte] = image_byte((piece->subsector << 8) + (u64)byte);
  far->poison = (uint8_t)((far->poison & ~beats) | poison);

  struct far_op *op = far_op_add(1, piece->subsector, request->part, GK_CAUSE_THROUGH);
  op->field[GK_FF_POISON] = (u64)poison;
  op->field[GK_FF_STRB] = (u64)beats;
  counter_add(request->part, GK_CNT_FAR_WR, (u64)popcount16((unsigned int)beats) * CHUNK_BYTES);
}

static void piece_lookup(struct request *request, const struct piece *piece)
{
  struct lookup *result = lookup_add();
  int            part = request->part;
  u64            sector = piece->subsector >> 4;
  int            sub = (int)(piece->subsector & 0xF);
  uint16_t       sub_bit = (uint16_t)(1u << sub);
  int            set_index = (int)(sector & m.set_mask);
  struct set    *set = &m.set[set_index];
  int            hit_way = -1;
  int            slot = nt_find(piece->subsector);
  int            full = request->write && piece_full(piece);

  result->field[GK_LF_ADDR] = piece->subsector << 8;
  result->field[GK_LF_PART] = (u64)part;
  result->field[GK_LF_WRITE] = (u64)request->write;
  result->field[GK_LF_SET] = (u64)set_index;
  result->field[GK_LF_CRIT_BEAT] = (u64)piece->crit;

  for (int way = 0; way < m.ways; way++)
    if (way_present(&set->way[way]) && set->way[way].sector == sector)
      hit_way = way;

  /* hit or poisoned hit */
  if (hit_way >= 0 && ((set->way[hit_way].valid | set->way[hit_way].dirty) & sub_bit)) {
    struct way *entry = &set->way[hit_way];
    int poisoned = !(entry->valid & sub_bit);
    result->field[GK_LF_KIND] = poisoned ? GK_KIND_POISON_HIT : GK_KIND_HIT;
    result->field[GK_LF_WAY] = (u64)hit_way;
    if (!poisoned)
      entry->reuse = 1;
    if (request->write) {
      if (poisoned && full) {
        entry->valid |= sub_bit;
        m.valid_subsectors[entry->part]++;
      }
      entry->dirty |= sub_bit;
      if (m.near_error[1] == piece->subsector + 1) {
        m.near_error[1] = 0;
        request->write_error = 1;
      }
    } else if (poisoned) {
      result->field[GK_LF_POISON] = 1;
      mark_poison(request, piece, 0xF);
    } else if (m.near_error[0] == piece->subsector + 1) {
      m.near_error[0] = 0;
      result->field[GK_LF_POISON] = 1;
      mark_poison(request, piece, 0xF);
      mark_error(request, piece, 0xF);
    }
    plru_touch(set, hit_way);
    counter_add(part, GK_CNT_HITS, 1);
    return;
  }

  /* NT buffer hit */
  if (slot >= 0) {
    struct nt_entry *entry = &m.nt[slot];
    result->field[GK_LF_KIND] = GK_KIND_NT_HIT;
    result->field[GK_LF_NT_SLOT] = (u64)slot;
    entry->stamp = ++m.nt_clock;
    if (request->write) {
      entry->dirty = 1;
      if (full)
        entry->poison = 0;
    } else if (entry->poison) {
      result->field[GK_LF_POISON] = 1;
      mark_poison(request, piece, 0xF);
    }
    counter_add(part, GK_CNT_HITS, 1);
    return;
  }

  counter_add(part, GK_CNT_MISSES, 1);

  /* poisoned set: nothing is allocated */
  if (set->poisoned) {
    result->field[GK_LF_KIND] = GK_KIND_POISON_SET;
    if (request->write) {
      write_through(request, piece);
    } else {
      result->field[GK_LF_POISON] = 1;
      mark_poison(request, piece, 0xF);
    }
    return;
  }

  /* fetch unless the write is full; far poison or an error poisons the subsector */
  int bad = 0;
  if (!full) {
    struct node *far = far_node(piece->subsector, 0);
    int error = far_read(piece->subsector, part, piece->crit);
    result->field[GK_LF_FAR_READ] = 1;
    result->field[GK_LF_ERROR] = error != 0;
    bad = (far ? far->poison : 0) | error;
    if (request->write) {
      request->write_error |= error != 0;
    } else {
      mark_poison(request, piece, bad);
      mark_error(request, piece, error);
      result->field[GK_LF_POISON] = (u64)piece_poisoned(request, piece);
    }
  }
  int valid = !bad;
  int dirty = request->write || bad;

  /* subsector miss in a present sector */
  if (hit_way >= 0) {
    struct way *entry = &set->way[hit_way];
    result->field[GK_LF_KIND] = GK_KIND_SUB_MISS;
    result->field[GK_LF_WAY] = (u64)hit_way;
    entry->valid |= (uint16_t)(valid << sub);
    entry->dirty |= (uint16_t)(dirty << sub);
    m.valid_subsectors[entry->part] += (u64)valid;
    return;
  }

  /* sector miss: main array unless the hint or the quotas say otherwise */
  int hint_nt = m.hint[gk_model_hint_index(sector << 12, part)];
  int victim = hint_nt ? -1 : choose_victim(set_index, part);
  result->field[GK_LF_HINT_NT] = (u64)hint_nt;

  if (victim < 0) {
    int chosen = nt_replace();
    struct nt_entry *entry = &m.nt[chosen];
    result->field[GK_LF_KIND] = GK_KIND_NT_FILL;
    result->field[GK_LF_NT_SLOT] = (u64)chosen;
    if (entry->valid)
      nt_displace(chosen, part, result);
    entry->valid = 1;
    entry->subsector = piece->subsector;
    entry->part = (uint8_t)part;
    entry->dirty = (uint8_t)request->write;
    entry->poison = (uint8_t)(bad != 0);
    entry->stamp = ++m.nt_clock;
    return;
  }

  nt_flush_sector(sector, part);
  struct way *entry = &set->way[victim];
  result->field[GK_LF_KIND] = GK_KIND_SECTOR_MISS;
  result->field[GK_LF_WAY] = (u64)victim;
  if (way_present(entry))
    evict(set, victim, part, result);
  entry->sector = sector;
  entry->part = (uint8_t)part;
  entry->valid = (uint16_t)(valid << sub);
  entry->dirty = (uint16_t)(dirty << sub);
  entry->reuse = 0;
  m.occupancy[part]++;
  m.valid_subsectors[part] += (u64)valid;
  plru_touch(set, victim);
}

static int request_pieces(struct request *request, struct piece **pieces)
{
  int count = 0;
  int cap = 0;
  *pieces = NULL;

  for (int beat = 0; beat < request->beats; beat++) {
    u64 subsector = beat_addr(request, beat) >> 8;
    if (piece_starts(request, beat)) {
      *pieces = (struct piece *)grow(*pieces, &cap, count + 1, sizeof(struct piece));
      struct piece *piece = &(*pieces)[count++];
      memset(piece, 0, sizeof *piece);
      piece->subsector = subsector;
      piece->first_beat = beat;
      piece->crit = (int)((beat_addr(request, beat) >> 6) & 3);
    }
    struct piece *piece = &(*pieces)[count - 1];
    piece->last_beat = beat;
    uint32_t lanes = request->write ? request->strb[beat] : beat_lanes(request, beat);
    for (int lane = 0; lane < BEAT_BYTES; lane++)
      if ((lanes >> lane) & 1)
        bit_set(piece->written, (int)(lane_addr(request, beat, lane) & 0xFF), 1);
  }
  return count;
}

static void request_finish(struct request *request)
{
  if (!request->info->end)
    request->info->end = ++m.clock;
}

static void prune_request_nodes(struct request *request)
{
  u64 last = NONE;

  for (int beat = 0; beat < request->beats; beat++) {
    u64 key = beat_addr(request, beat) >> 8;
    struct node *node = key == last ? NULL : image_node(key, 0);
    last = key;
    if (node)
      node_prune(node);
  }
}

int gk_model_exec(int handle)
{
  struct request *request = request_get(handle);
  struct piece   *pieces;
  int             count;

  if (!request)
    return -1;
  if (request->executed)
    return fail("exec: request %d already executed", handle);
  if (!m.tags_known)
    return fail("exec: tag state unknown after concurrent traffic; reset first");
  if (outstanding() != 1)
    return fail("exec: %d requests outstanding, exact mode needs one", outstanding());

  results_clear();
  request->executed = 1;
  if (!part_legal(request)) {
    struct lookup *result = lookup_add();
    result->field[GK_LF_KIND] = GK_KIND_SLVERR;
    result->field[GK_LF_ADDR] = request->addr & ~0xFFull;
    result->field[GK_LF_PART] = (u64)request->part;
    result->field[GK_LF_WRITE] = (u64)request->write;
    return 1;
  }

  /* the write is performed at its lookup, ahead of its B */
  if (request->write) {
    request_finish(request);
    prune_request_nodes(request);
  }

  count = request_pieces(request, &pieces);
  for (int index = 0; index < count; index++)
    piece_lookup(request, &pieces[index]);
  free(pieces);
  return count;
}

int gk_model_resp(int handle)
{
  struct request *request = request_get(handle);
  int             error;

  if (!request)
    return -1;
  error = !part_legal(request) || request->write_error;
  for (int beat = 0; beat < request->beats; beat++)
    error |= request->error[beat];
  return error ? GK_RESP_SLVERR : GK_RESP_OKAY;
}

int gk_model_rresp(int handle, int beat)
{
  struct request *request = request_get(handle);

  if (!request)
    return -1;
  if (request->write || beat < 0 || beat >= request->beats)
    return fail("rresp: beat %d of request %d not a read beat", beat, handle);
  return !part_legal(request) || request->error[beat] ? GK_RESP_SLVERR : GK_RESP_OKAY;
}

int gk_model_rexpect(int handle, int beat, uint32_t data[8], uint32_t *lanes, int *poison)
{
  struct request *request = request_get(handle);
  int             unique = 1;

  if (!request)
    return -1;
  if (request->write || beat < 0 || beat >= request->beats)
    return fail("rexpect: beat %d of request %d not a read beat", beat, handle);
  *lanes = beat_lanes(request, beat);
  *poison = request->poison[beat];
  memset(data, 0, BEAT_BYTES);
  if (!part_legal(request))
    return 1;
  for (int lane = 0; lane < BEAT_BYTES; lane++) {
    if (!((*lanes >> lane) & 1))
      continue;
    uint32_t allowed[8];
    uint8_t newest = 0;
    u64 addr = lane_addr(request, beat, lane);
    if (allowed_values(addr, request->info->begin, allowed, &newest) > 1)
      unique = 0;
    data[lane >> 2] |= (uint32_t)newest << (8 * (lane & 3));
  }
  return unique;
}

/* A read piece sees all or none of each write piece. Where a byte can hold
 * only its old value or that of a single racing write piece, the value
 * seen is noted for the pair, and a pair seen both ways is torn. */
static int observe_torn(struct request *request, int beat, u64 addr, uint8_t seen)
{
  struct node   *node = image_node(addr >> 8, 0);
  int            byte = (int)(addr & 0xFF);
  struct record *racing = NULL;
  int            flag;

  if (!node || !base_visible(node, byte, request->info->begin))
    return 0;
  for (struct record *record = node->records; record; record = record->next) {
    if (!bit_get(record->live, byte) ||
        !record_visible(node, record, byte, request->info->begin))
      continue;
    if (racing)
      return 0;
    racing = record;
  }
  if (!racing || racing->value[byte] == node->base[byte])
    return 0;
  flag = seen == racing->value[byte] ? SEEN_NEW : seen == node->base[byte] ? SEEN_OLD : 0;
  if (!flag)
    return 0;

  struct observation *entry = NULL;
  for (int index = 0; index < request->seen_count; index++)
    if (request->seen[index].piece == request->piece[beat] &&
        request->seen[index].writer == racing->owner &&
        request->seen[index].writer_piece == racing->piece)
      entry = &request->seen[index];
  if (!entry) {
    request->seen = (struct observation *)grow(request->seen, &request->seen_cap,
                                               request->seen_count + 1, sizeof *request->seen);
    entry = &request->seen[request->seen_count++];
    entry->writer = racing->owner;
    entry->writer_piece = racing->piece;
    entry->piece = request->piece[beat];
    entry->flags = 0;
    racing->owner->refs++;
  }
  entry->flags |= flag;
  if ((entry->flags & (SEEN_NEW | SEEN_OLD)) != (SEEN_NEW | SEEN_OLD) || (entry->flags & SEEN_TORN))
    return 0;
  entry->flags |= SEEN_TORN;
  return 1;
}

/* Without exec only far poison is known. Once the subsector has been
 * written since, a full write may have cleared it, so either is taken. */
static int poison_expected(const struct request *request, int beat, int poison)
{
  u64 addr = beat_addr(request, beat);
  struct node *far = far_node(addr >> 8, 0);
  struct node *node = image_node(addr >> 8, 0);

  if (!part_legal(request))
    return 0;
  if (request->executed)
    return request->poison[beat];
  if (!far || !((far->poison >> ((addr >> 6) & 3)) & 1))
    return 0;
  return node && node->written ? poison != 0 : 1;
}

int gk_model_rcheck(int handle, int beat, const uint32_t data[8], int poison)
{
  struct request *request = request_get(handle);
  int             mismatches = 0;
  int             expect_poison;

  if (!request)
    return -1;
  if (request->write || beat < 0 || beat >= request->beats)
    return fail("rcheck: beat %d of request %d not a read beat", beat, handle);
  uint32_t lanes = beat_lanes(request, beat);
  expect_poison = poison_expected(request, beat, poison);

  for (int lane = 0; lane < BEAT_BYTES; lane++) {
    if (!((lanes >> lane) & 1))
      continue;
    uint8_t seen = (uint8_t)(data[lane >> 2] >> (8 * (lane & 3)));
    u64 addr = lane_addr(request, beat, lane);
    if (!part_legal(request)) {
      if (seen) {
        if (!mismatches)
          fail("rcheck: SLVERR data at 0x%llx is 0x%02x, not zero", addr, seen);
        mismatches++;
      }
      continue;
    }
    if (expect_poison)
      continue;
    uint32_t allowed[8];
    uint8_t newest = 0;
    int count = allowed_values(addr, request->info->begin, allowed, &newest);
    if (!bit_get(allowed, seen)) {
      if (!mismatches)
        fail("rcheck: byte 0x%llx is 0x%02x, expected 0x%02x (%d allowed values)",
             addr, seen, newest, count);
      mismatches++;
    } else if (observe_torn(request, beat, addr, seen)) {
      if (!mismatches)
        fail("rcheck: read piece at 0x%llx shows only part of a racing write piece", addr);
      mismatches++;
    } else {
      learn(addr, request->info->begin, seen);
    }
  }
  if ((poison != 0) != (expect_poison != 0)) {
    if (!mismatches)
      fail("rcheck: beat %d at 0x%llx poison %d, expected %d", beat,
           beat_addr(request, beat), poison != 0, expect_poison);
    mismatches++;
  }
  return mismatches;
}

int gk_model_done(int handle)
{
  struct request *request = request_get(handle);

  if (!request)
    return -1;
  if (!request->executed && part_legal(request))
    m.tags_known = 0;
  request_finish(request);
  request->in_use = 0;
  prune_request_nodes(request);
  request_free(request);
  return 0;
}

/* ----------------------------------------------------------------------------
 * Results
 * ------------------------------------------------------------------------- */
int gk_model_lookup_count(void)
{
  return m.lookup_count;
}

unsigned long long gk_model_lookup_field(int index, int field)
{
  if (index < 0 || index >= m.lookup_count || field < 0 || field > GK_LF_ERROR)
    return NONE;
  return m.lookup[index].field[field];
}

int gk_model_far_count(void)
{
  return m.far_count;
}

unsigned long long gk_model_far_field(int index, int field)
{
  if (index < 0 || index >= m.far_count || field < 0 || field > GK_FF_STRB)
    return NONE;
  return m.far_op[index].field[field];
}

const char *gk_model_error(void)
{
  return m.error;
}

/* ----------------------------------------------------------------------------
 * Image queries
 * ------------------------------------------------------------------------- */
int gk_model_image_byte(unsigned long long addr)
{
  uint32_t allowed[8];
  uint8_t  newest = 0;

  if (allowed_values(addr, m.clock + 1, allowed, &newest) > 1)
    return -1;
  return newest;
}

int gk_model_far_byte(unsigned long long addr)
{
  if (!m.tags_known)
    return -1;
  struct node *far = far_node(addr >> 8, 0);
  return far ? far->base[addr & 0xFF] : background(addr);
}

static int cached_dirty(u64 subsector)
{
  u64 sector = subsector >> 4;
  int sub = (int)(subsector & 0xF);
  const struct set *set = &m.set[sector & m.set_mask];

  for (int way = 0; way < m.ways; way++)
    if (way_present(&set->way[way]) && set->way[way].sector == sector &&
        ((set->way[way].dirty >> sub) & 1))
      return 1;
  int slot = nt_find(subsector);
  return slot >= 0 && (m.nt[slot].dirty || m.nt[slot].poison);
}

int gk_model_final_check(unsigned long long addr, const uint32_t data[16], int poison)
{
  u64 first = addr & ~(u64)(CHUNK_BYTES - 1);
  struct node *far = far_node(first >> 8, 0);
  int chunk = (int)((first >> 6) & 3);
  int expect_poison = far ? (far->poison >> chunk) & 1 : 0;
  int mismatches = 0;

  if (m.tags_known && cached_dirty(first >> 8))
    return fail("final_check: 0x%llx is still dirty in the model; clean it first", first);
  if ((poison != 0) != expect_poison) {
    fail("final_check: 0x%llx poison %d, expected %d", first, poison != 0, expect_poison);
    mismatches++;
  }
  if (expect_poison)
    return mismatches;
  for (int byte = 0; byte < CHUNK_BYTES; byte++) {
    uint8_t seen = (uint8_t)(data[byte >> 2] >> (8 * (byte & 3)));
    uint32_t allowed[8];
    uint8_t newest = 0;
    allowed_values(first + (u64)byte, m.clock + 1, allowed, &newest);
    if (!bit_get(allowed, seen)) {
      if (!mismatches)
        fail("final_check: byte 0x%llx is 0x%02x, expected 0x%02x", first + (u64)byte,
             seen, newest);
      mismatches++;
    }
  }
  return mismatches;
}

int gk_model_touched_count(void)
{
  int count = 0;

  m.touched = (u64 *)realloc(m.touched, (m.image.used + 1) * sizeof(u64));
  for (size_t index = 0; index < m.image.size; index++)
    if (m.image.slot[index])
      m.touched[count++] = m.image.slot[index]->key << 8;
  m.touched_count = count;
  return count;
}

unsigned long long gk_model_touched_addr(int index)
{
  if (index < 0 || index >= m.touched_count)
    return NONE;
  return m.touched[index];
}

/* ----------------------------------------------------------------------------
 * State queries
 * ------------------------------------------------------------------------- */
unsigned long long gk_model_counter(int part, int counter)
{
  if (part < 0 || part >= m.parts)
    return 0;
  if (counter == GK_CNT_OCCUPANCY)
    return m.occupancy[part];
  if (counter == GK_CNT_VALID_SUBSECTORS)
    return m.valid_subsectors[part];
  if (counter == GK_CNT_PIECES)
    return m.pieces[part];
  if (counter < 0 || counter > GK_CNT_FAR_WR)
    return 0;
  return m.counter[part][counter];
}

void gk_model_counters_clear(void)
{
  memset(m.counter, 0, sizeof m.counter);
  memset(m.pieces, 0, sizeof m.pieces);
}

static const struct way *way_at(int set, int way)
{
  if (set < 0 || set >= m.sets || way < 0 || way >= m.ways)
    return NULL;
  return &m.set[set].way[way];
}

int gk_model_way_valid(int set, int way)
{
  const struct way *entry = way_at(set, way);
  return entry ? way_present(entry) : 0;
}

unsigned long long gk_model_way_sector(int set, int way)
{
  const struct way *entry = way_at(set, way);
  return entry ? entry->sector << 12 : NONE;
}

int gk_model_way_part(int set, int way)
{
  const struct way *entry = way_at(set, way);
  return entry ? entry->part : -1;
}

unsigned int gk_model_way_valid_mask(int set, int way)
{
  const struct way *entry = way_at(set, way);
  return entry ? entry->valid : 0;
}

unsigned int gk_model_way_dirty_mask(int set, int way)
{
  const struct way *entry = way_at(set, way);
  return entry ? entry->dirty : 0;
}

int gk_model_way_reuse(int set, int way)
{
  const struct way *entry = way_at(set, way);
  return entry ? entry->reuse : 0;
}

int gk_model_set_poisoned(int set)
{
  if (set < 0 || set >= m.sets)
    return 0;
  return m.set[set].poisoned;
}

int gk_model_tags_known(void)
{
  return m.tags_known;
}

/* ----------------------------------------------------------------------------
 * Maintenance
 * ------------------------------------------------------------------------- */
static void way_clean(struct way *entry)
{
  for (int sub = 0; sub < SUBS; sub++)
    if ((entry->dirty >> sub) & 1)
      far_write_back((entry->sector << 4) | (u64)sub, entry->part, GK_CAUSE_MAINT,
                     !((entry->valid >> sub) & 1));
  entry->dirty = 0;
}

/* dirty data is lost, so the image falls back to far memory */
static void way_discard(struct way *entry)
{
  for (int sub = 0; sub < SUBS; sub++)
    if ((entry->dirty >> sub) & 1)
      image_revert((entry->sector << 4) | (u64)sub);
  occupancy_remove(entry);
  memset(entry, 0, sizeof *entry);
}

/* a clean that leaves no valid or dirty subsector (all were poisoned)
 * leaves an empty way */
static void way_maint(struct way *entry, int op)
{
  if (op != GK_MAINT_INVAL) {
    way_clean(entry);
    if (!way_present(entry)) {
      m.occupancy[entry->part]--;
      memset(entry, 0, sizeof *entry);
      return;
    }
  }
  if (op != GK_MAINT_CLEAN)
    way_discard(entry);
}

/* an entry in scope is a way with one subsector */
static void nt_maint(int slot, int op)
{
  struct nt_entry *entry = &m.nt[slot];

  if (op != GK_MAINT_INVAL && (entry->dirty || entry->poison)) {
    far_write_back(entry->subsector, entry->part, GK_CAUSE_MAINT, entry->poison);
    entry->dirty = 0;
    if (entry->poison)
      memset(entry, 0, sizeof *entry);
  }
  if (op != GK_MAINT_CLEAN && entry->valid) {
    if (entry->dirty || entry->poison)
      image_revert(entry->subsector);
    memset(entry, 0, sizeof *entry);
  }
}

int gk_model_maint(int op, int scope, int part, unsigned long long first,
                   unsigned long long last)
{
  u64 first_sector = (first & 0xFFFFFFFFFFFFull) >> 12;
  u64 last_sector = (last & 0xFFFFFFFFFFFFull) >> 12;

  if (op < GK_MAINT_CLEAN || op > GK_MAINT_CLEAN_INV || scope < GK_SCOPE_RANGE ||
      scope > GK_SCOPE_ALL)
    return fail("maint: op %d scope %d rejected", op, scope);
  if (scope == GK_SCOPE_PART && (part < 0 || part >= m.parts))
    return fail("maint: partition %d rejected", part);
  if (scope == GK_SCOPE_RANGE && last_sector < first_sector)
    return fail("maint: range end below its start");
  results_clear();
  if (!m.tags_known) {
    if (op == GK_MAINT_INVAL)
      return fail("maint: invalidate needs known tag state");
    return 0;
  }

  for (int set = 0; set < m.sets; set++)
    for (int way = 0; way < m.ways; way++) {
      struct way *entry = &m.set[set].way[way];
      if (!way_present(entry))
        continue;
      if (scope == GK_SCOPE_RANGE &&
          (entry->sector < first_sector || entry->sector > last_sector))
        continue;
      if (scope == GK_SCOPE_PART && entry->part != part)
        continue;
      way_maint(entry, op);
    }

  for (int slot = 0; slot < NT_ENTRIES; slot++) {
    struct nt_entry *entry = &m.nt[slot];
    u64 sector = entry->subsector >> 4;
    if (!entry->valid)
      continue;
    if (scope == GK_SCOPE_RANGE && (sector < first_sector || sector > last_sector))
      continue;
    if (scope == GK_SCOPE_PART && entry->part != part)
      continue;
    nt_maint(slot, op);
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Commit
 * ------------------------------------------------------------------------- */
#define COMMIT_ACCEPTED     1
#define COMMIT_REJECTED     2
#define ERR_MIN_MAX         (1 << 9)
#define ERR_MAX_CAP         (1 << 10)
#define ERR_MIN_SUM         (1 << 11)
#define ERR_RESERVE_SUM     (1 << 12)
#define ERR_SHARE_ZERO      (1 << 13)
#define ERR_MASK_ZERO       (1 << 14)
#define ERR_WEIGHT_ZERO     (1 << 15)

int gk_model_commit(void)
{
  u64 capacity = (u64)m.sets * (u64)m.ways;
  u64 pool = m.build == GK_BUILD_LARGE ? 126 : 30;
  u64 min_sum = 0;
  u64 reserve_sum = 0;
  u64 share_sum = 0;
  int errors = 0;
  int failing = -1;

  results_clear();

  for (int part = 0; part < m.parts; part++) {
    const unsigned int *reg = m.shadow[part];
    int part_errors = 0;
    if (reg[GK_PART_MIN] > reg[GK_PART_MAX])
      part_errors |= ERR_MIN_MAX;
    if (reg[GK_PART_MAX] > capacity)
      part_errors |= ERR_MAX_CAP;
    if (!reg[GK_PART_WAY_MASK])
      part_errors |= ERR_MASK_ZERO;
    if (!reg[GK_PART_WEIGHT])
      part_errors |= ERR_WEIGHT_ZERO;
    if (part_errors && failing < 0)
      failing = part;
    errors |= part_errors;
    min_sum += reg[GK_PART_MIN];
    reserve_sum += reg[GK_PART_RESERVE];
    share_sum += reg[GK_PART_SHARE];
  }
  if (min_sum > capacity)
    errors |= ERR_MIN_SUM;
  if (reserve_sum > pool)
    errors |= ERR_RESERVE_SUM;
  if (!share_sum)
    errors |= ERR_SHARE_ZERO;
  if (errors)
    return COMMIT_REJECTED | errors | ((failing < 0 ? 0 : failing) << 16);

  memcpy(m.active, m.shadow, sizeof m.active);
  if (!m.tags_known)
    return COMMIT_ACCEPTED;

  /* walk in set order; the walk order decides which sectors go past a new maximum */
  for (int set = 0; set < m.sets; set++)
    for (int way = 0; way < m.ways; way++) {
      struct way *entry = &m.set[set].way[way];
      if (!way_present(entry))
        continue;
      int owner = entry->part;
      int outside = !((m.active[owner][GK_PART_WAY_MASK] >> way) & 1);
      int above = m.occupancy[owner] > m.active[owner][GK_PART_MAX];
      if (outside || above)
        way_maint(entry, GK_MAINT_CLEAN_INV);
    }
  return COMMIT_ACCEPTED;
}

/* ----------------------------------------------------------------------------
 * Tag errors
 * ------------------------------------------------------------------------- */
int gk_model_tag_error(int set_index, int way, int kind)
{
  if (set_index < 0 || set_index >= m.sets || way < 0 || way >= m.ways)
    return fail("tag_error: set %d way %d out of range", set_index, way);
  if (!m.tags_known)
    return fail("tag_error: tag state unknown after concurrent traffic");

  struct set *set = &m.set[set_index];
  struct way *entry = &set->way[way];
  results_clear();

  switch (kind) {
  case GK_TERR_CORRECTED:
    return 0;

  /* the present bit in the identity word keeps an empty way empty */
  case GK_TERR_STATE:
    if (!way_present(entry))
      return 3;
    m.valid_subsectors[entry->part] -= (u64)popcount16(entry->valid);
    entry->valid = 0;
    entry->dirty = 0xFFFF;
    entry->reuse = 0;
    return 3;

  /* a poisoned subsector keeps its dirty bit, so it sets the poison flag too */
  case GK_TERR_IDENTITY:
  case GK_TERR_BOTH: {
    int dirty = entry->dirty != 0;
    if (way_present(entry))
      way_discard(entry);
    if (kind == GK_TERR_BOTH || dirty) {
      set->poisoned = 1;
      return kind == GK_TERR_BOTH ? 4 : 2;
    }
    return 1;
  }

  case GK_TERR_FLAG:
    set->poisoned = 1;
    return 5;

  default:
    return fail("tag_error: unknown kind %d", kind);
  }
}

void gk_model_clear_set_poison(int set)
{
  if (set >= 0 && set < m.sets)
    m.set[set].poisoned = 0;
}

int gk_model_plru_flip(int set, int node)
{
  if (set < 0 || set >= m.sets || node < 0 || node >= m.ways - 1)
    return fail("plru_flip: set %d node %d out of range", set, node);
  m.set[set].plru ^= (uint16_t)(1u << node);
  return 0;
}

int gk_model_near_error(unsigned long long addr, int write)
{
  m.near_error[write ? 1 : 0] = ((addr & 0xFFFFFFFFFFFFull) >> 8) + 1;
  return 0;
}

/* ----------------------------------------------------------------------------
 * Worked sequences
 * ------------------------------------------------------------------------- */
static int sequence_length(int which, int n)
{
  return which == GK_SEQ_AB ? 2 * n : n * (n + 1);
}

unsigned long long gk_model_sequence_addr(int which, int n, int k, unsigned long long a,
                                          unsigned long long b)
{
  if (which == GK_SEQ_AB)
    return (k & 1) ? b : a;
  return (k % (n + 1)) < n ? a : b;
}

int gk_model_sequence(int which, int n, int part, unsigned long long a,
                      unsigned long long b, int *misses_a, int *misses_b)
{
  *misses_a = 0;
  *misses_b = 0;
  if ((which != GK_SEQ_AB && which != GK_SEQ_ANB) || n < 1)
    return fail("sequence: unknown sequence %d or n %d", which, n);

  for (int k = 0; k < sequence_length(which, n); k++) {
    u64 addr = gk_model_sequence_addr(which, n, k, a, b);
    int handle = gk_model_begin(0, part, 0, 0, addr, 0, 5, GK_BURST_INCR);
    if (handle < 0 || gk_model_exec(handle) < 0)
      return -1;
    int kind = (int)gk_model_lookup_field(0, GK_LF_KIND);
    gk_model_done(handle);
    if (kind != GK_KIND_HIT && kind != GK_KIND_NT_HIT) {
      if (addr == a)
        ++*misses_a;
      else
        ++*misses_b;
    }
  }
  return *misses_a + *misses_b;
}

/* ============================================================================
 * gk_model.h : transaction-level reference model, C and DPI API
 * ============================================================================ */
#ifndef GK_MODEL_H
#define GK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Constants
 * ------------------------------------------------------------------------- */
enum gk_build {
  GK_BUILD_LARGE = 0,
  GK_BUILD_SMALL = 1
};

enum gk_burst {
  GK_BURST_FIXED = 0,
  GK_BURST_INCR  = 1,
  GK_BURST_WRAP  = 2
};

enum gk_resp {
  GK_RESP_OKAY   = 0,
  GK_RESP_SLVERR = 2
};

/* outcome of one lookup */
enum gk_kind {
  GK_KIND_HIT         = 0,    /* subsector valid in the main array */
  GK_KIND_SUB_MISS    = 1,    /* sector present, subsector absent */
  GK_KIND_SECTOR_MISS = 2,    /* sector installed in the main array */
  GK_KIND_NT_HIT      = 3,    /* subsector found in the NT buffer */
  GK_KIND_NT_FILL     = 4,    /* subsector filled into the NT buffer */
  GK_KIND_POISON_SET  = 5,    /* miss in a set with its poison flag set */
  GK_KIND_SLVERR      = 6,    /* partition out of range, never looked up */
  GK_KIND_POISON_HIT  = 7     /* sector present, subsector poisoned */
};

/* fields of one lookup */
enum gk_lookup_field {
  GK_LF_KIND           = 0,    /* enum gk_kind */
  GK_LF_ADDR           = 1,    /* subsector base address */
  GK_LF_PART           = 2,    /* requesting partition */
  GK_LF_WRITE          = 3,    /* 1 for a write piece */
  GK_LF_SET            = 4,
  GK_LF_WAY            = 5,    /* hit or installed way, all ones if none */
  GK_LF_NT_SLOT        = 6,    /* NT entry or all ones; the design numbers them freely */
  GK_LF_FAR_READ       = 7,    /* 1 when the subsector is fetched */
  GK_LF_CRIT_BEAT      = 8,    /* 64-byte beat the fetch starts with */
  GK_LF_HINT_NT        = 9,    /* hint read for a sector miss */
  GK_LF_VICTIM         = 10,   /* 1 when a valid main-array way is evicted */
  GK_LF_VICTIM_SECTOR  = 11,   /* victim sector base address */
  GK_LF_VICTIM_PART    = 12,
  GK_LF_VICTIM_WB_MASK = 13,   /* subsectors written back, bit per subsector */
  GK_LF_NT_VICTIM      = 14,   /* 1 when a valid NT entry is displaced */
  GK_LF_NT_VICTIM_ADDR = 15,   /* displaced subsector base address */
  GK_LF_NT_VICTIM_WB   = 16,   /* 1 when the displaced entry is written back */
  GK_LF_POISON         = 17,   /* read returns poison on some beat */
  GK_LF_ERROR          = 18    /* fill got a far read error */
};

/* far-memory operation kinds and causes */
enum gk_far_field {
  GK_FF_WRITE  = 0,    /* 0 far read, 1 far write */
  GK_FF_ADDR   = 1,    /* subsector base address */
  GK_FF_PART   = 2,    /* partition charged */
  GK_FF_CAUSE  = 3,    /* enum gk_far_cause */
  GK_FF_CRIT   = 4,    /* first 64-byte beat of a read */
  GK_FF_POISON = 5,    /* write: 64-byte beats with WUSER set, bit per beat */
  GK_FF_STRB  = 6     /* 64-byte beats of the subsector transferred, bit per beat */
};

enum gk_far_cause {
  GK_CAUSE_FILL     = 0,    /* demand fetch of one subsector */
  GK_CAUSE_EVICT    = 1,    /* dirty main-array victim */
  GK_CAUSE_NT_EVICT = 2,    /* dirty NT buffer entry displaced */
  GK_CAUSE_MAINT    = 3,    /* clean, clean-invalidate or quota commit */
  GK_CAUSE_THROUGH  = 4     /* write miss in a poisoned set */
};

/* per-partition counters, as in the counter register block */
enum gk_counter {
  GK_CNT_HITS             = 0,
  GK_CNT_MISSES           = 1,
  GK_CNT_FAR_RD           = 2,    /* bytes */
  GK_CNT_FAR_WR           = 3,    /* bytes */
  GK_CNT_OCCUPANCY        = 4,    /* sectors held in the main array */
  GK_CNT_VALID_SUBSECTORS = 5,
  GK_CNT_PIECES           = 6     /* pieces begun, hits plus misses in any order */
};

/* per-partition configuration, as in the register block */
enum gk_part_reg {
  GK_PART_MIN      = 0,
  GK_PART_MAX      = 1,
  GK_PART_WAY_MASK = 2,
  GK_PART_RESERVE  = 3,
  GK_PART_WEIGHT   = 4,
  GK_PART_SHARE    = 5
};

/* maintenance */
enum gk_maint_op {
  GK_MAINT_CLEAN     = 1,
  GK_MAINT_INVAL     = 2,
  GK_MAINT_CLEAN_INV = 3
};

enum gk_maint_scope {
  GK_SCOPE_RANGE = 0,
  GK_SCOPE_PART  = 1,
  GK_SCOPE_ALL   = 2
};

/* tag errors injected */
enum gk_tag_error {
  GK_TERR_CORRECTED = 0,    /* single-bit error in one codeword */
  GK_TERR_STATE     = 1,    /* state word uncorrectable */
  GK_TERR_IDENTITY  = 2,    /* identity word uncorrectable */
  GK_TERR_BOTH      = 3,    /* both words uncorrectable */
  GK_TERR_FLAG      = 4     /* set poison flag codeword uncorrectable */
};

/* worked sequences */
enum gk_sequence {
  GK_SEQ_AB  = 0,    /* (ab)^n */
  GK_SEQ_ANB = 1     /* (a^n b)^n */
};

/* ----------------------------------------------------------------------------
 * Build, reset and far-memory background
 * ------------------------------------------------------------------------- */

/* sets 0 selects the build's own count, otherwise a power of two from 4 up */
int gk_model_init(int build, int sets);

/* design reset: tags, hints, NT buffer, quotas and counters cleared, dirty
 * data lost; the far-memory contents must then be reported again */
void gk_model_reset(void);

int gk_model_num_ports(void);
int gk_model_num_parts(void);
int gk_model_num_ways(void);
int gk_model_num_sets(void);

/* Far memory starts as a pattern of the seed. The far-memory model must
 * return this background for every byte not yet written. The word returned
 * is the one at addr rounded down to 4 bytes, lowest byte in bits 7:0. */
void gk_model_far_seed(unsigned int seed);
unsigned int gk_model_far_default(unsigned long long addr);

/* far memory holds this 64-byte beat now (image and far image follow it) */
int gk_model_far_sync(unsigned long long addr, const uint32_t data[16],
                      int poison);

/* the next far read of the subsector gets an error response on these
 * 64-byte beats, bit per beat (exact mode) */
int gk_model_far_error(unsigned long long addr, unsigned int beats);

/* ----------------------------------------------------------------------------
 * Configuration
 * ------------------------------------------------------------------------- */

/* writes and reads the shadow copy, or with active set the active copy */
int gk_model_set_part(int part, int reg, unsigned int value);
unsigned int gk_model_get_part(int part, int reg, int active);

/* Checks the shadows, and if they pass loads them and clean-invalidates
 * the sectors outside the new way masks and maxima, listing the
 * write-backs as far operations. Returns the expected COMMIT_STATUS. The
 * design may remove any sectors of a partition above its new maximum, and
 * the model takes them in set and way order, so after a cut only the
 * occupancy and the image can be compared. */
int gk_model_commit(void);

/* ----------------------------------------------------------------------------
 * Requests
 *
 * Addresses are 48-bit byte addresses. A 256-bit beat is eight 32-bit words
 * with bytes 0 to 3 of the beat in word 0 (bit [255:0] in SystemVerilog),
 * and its strobes are one word. A negative return is an error, described by
 * gk_model_error().
 *
 * Exact mode, one request outstanding. The testbench calls gk_model_begin(),
 * gk_model_wbeat() for every write beat and gk_model_exec() before the next
 * request starts. exec performs every lookup of the burst on the tags,
 * pseudo-LRU, quotas, hint table and NT buffer. The outcome of each lookup
 * and the far operations are then read with gk_model_lookup_field() and
 * gk_model_far_field(), and read beats are checked with gk_model_rcheck().
 *
 * Concurrent mode. exec is not called. gk_model_begin() and every
 * gk_model_wbeat() come no later than the AR or AW handshake,
 * gk_model_rcheck() at each R beat, and gk_model_done() no earlier than the
 * last R beat or the B handshake. The order between ports is free, so each
 * byte is checked against every value AXI allows:
 *   - write W1 is ordered before write W2 when W1 was done before W2 began,
 *     or when both share a port and an AXI ID and W1 began first;
 *   - a read may return the value of any write to the byte that began before
 *     the beat arrived, unless that write is ordered before another write to
 *     the byte that was done before the read began (the initial value is
 *     ordered before every write);
 *   - when every write to a byte was done before a read began and no older
 *     request is still open, the value the read returns is taken as the
 *     design's choice and the others are dropped.
 * A read piece must also show all or none of each write piece. This is
 * checked where a byte can hold only its old value or that of one racing
 * write piece.
 * The final check after a full clean uses the same allowed values. Once a
 * request is done without exec, tag state is no longer predicted: exec,
 * invalidation and tag errors fail until gk_model_reset(), and clean,
 * clean-invalidate and commit change no data in the model.
 *
 * After every reset the image falls back to the far-memory background, and
 * the testbench must report each 64-byte beat its far-memory model holds
 * with gk_model_far_sync(), because write-backs in flight may be lost.
 * ------------------------------------------------------------------------- */

/* returns a handle; len is AxLEN, size is AxSIZE */
int gk_model_begin(int port, int part, int id, int write,
                   unsigned long long addr, int len, int size, int burst);
int gk_model_wbeat(int handle, int beat, const uint32_t data[8],
                   uint32_t strb);

/* exact mode: returns the number of lookups (pieces) of the burst */
int gk_model_exec(int handle);

/* Expected beat: lanes gets the active byte lanes. Returns 1 when every
 * byte has one allowed value, 0 when some have several (data then holds
 * the newest). */
int gk_model_rexpect(int handle, int beat, uint32_t data[8], uint32_t *lanes,
                     int *poison);

/* returns the number of active bytes that no allowed value matches, plus
 * one if poison is wrong */
int gk_model_rcheck(int handle, int beat, const uint32_t data[8], int poison);

int gk_model_resp(int handle);            /* BRESP, or SLVERR if any R beat is */
int gk_model_rresp(int handle, int beat);  /* RRESP of one beat */
int gk_model_done(int handle);

/* ----------------------------------------------------------------------------
 * Results of the last exec, commit, maintenance operation or error
 * ------------------------------------------------------------------------- */
int gk_model_lookup_count(void);
unsigned long long gk_model_lookup_field(int index, int field);

/* far operations predicted; their order on the far port is free */
int gk_model_far_count(void);
unsigned long long gk_model_far_field(int index, int field);

const char *gk_model_error(void);

/* ----------------------------------------------------------------------------
 * Image queries
 * ------------------------------------------------------------------------- */

/* value every read should see, or -1 when several values are allowed */
int gk_model_image_byte(unsigned long long addr);

/* far memory as the write-backs so far left it (exact mode), -1 unknown */
int gk_model_far_byte(unsigned long long addr);

/* Final check after a full clean: the number of bytes of the 64-byte beat
 * at addr that no allowed value matches, plus one if poison is wrong. */
int gk_model_final_check(unsigned long long addr, const uint32_t data[16],
                         int poison);

/* subsectors ever written, for walking the final image */
int gk_model_touched_count(void);
unsigned long long gk_model_touched_addr(int index);

/* ----------------------------------------------------------------------------
 * State queries
 * ------------------------------------------------------------------------- */
unsigned long long gk_model_counter(int part, int counter);
void gk_model_counters_clear(void);  /* hits, misses and far bytes */
unsigned int gk_model_plru(int set);
int gk_model_way_valid(int set, int way);   /* 1 when a sector is held */
unsigned long long gk_model_way_sector(int set, int way);
int gk_model_way_part(int set, int way);
unsigned int gk_model_way_valid_mask(int set, int way);
unsigned int gk_model_way_dirty_mask(int set, int way);
int gk_model_way_reuse(int set, int way);
int gk_model_hint_index(unsigned long long addr, int part);  /* slice * 1024 + index */
int gk_model_hint(unsigned long long addr, int part);        /* 1 = non-temporal */
int gk_model_hint_entry(int index);  /* entry slice * 1024 + index, 1 = non-temporal */
int gk_model_nt_lookup(unsigned long long addr);  /* slot holding the subsector or -1 */
int gk_model_set_poisoned(int set);

/* 0 once a request was done without exec: hits, misses, victims and
 * occupancy are then not predicted until the next reset */
int gk_model_tags_known(void);

/* ----------------------------------------------------------------------------
 * Maintenance and errors
 * ------------------------------------------------------------------------- */

/* first and last are byte addresses inside the first and last sectors of
 * a range; part is used by GK_SCOPE_PART */
int gk_model_maint(int op, int scope, int part, unsigned long long first,
                   unsigned long long last);

/* Returns the ERR_LOG type expected, 0 for a corrected error. The design
 * repairs the row at the next lookup of the set, so this is called when
 * the error is injected and before that lookup. */
int gk_model_tag_error(int set, int way, int kind);
void gk_model_clear_set_poison(int set);

/* a bit of the pseudo-LRU array flipped by the testbench */
int gk_model_plru_flip(int set, int node);

/* The next hit on the subsector that reads near memory (write 0) or
 * writes it (write 1) gets an error response: SLVERR with poison on every
 * beat of a read piece, or SLVERR on the B of a write. */
int gk_model_near_error(unsigned long long addr, int write);

/* ----------------------------------------------------------------------------
 * Worked sequences
 * ------------------------------------------------------------------------- */

/* Reads the sequence on the model through part, with a and b any two
 * sectors of one set; returns the total misses. */
int gk_model_sequence(int which, int n, int part, unsigned long long a,
                      unsigned long long b, int *misses_a, int *misses_b);

/* address of access k (from 0) of the sequence */
unsigned long long gk_model_sequence_addr(int which, int n, int k,
                                          unsigned long long a,
                                          unsigned long long b);

#ifdef __cplusplus
}
#endif

#endif

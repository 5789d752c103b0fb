// ============================================================================
// gk_model_pkg.sv : DPI imports of the reference model
// ============================================================================
package gk_model_pkg;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int GK_BUILD_LARGE          = 0;
  localparam int GK_BUILD_SMALL          = 1;

  localparam int GK_KIND_HIT             = 0;
  localparam int GK_KIND_SUB_MISS        = 1;
  localparam int GK_KIND_SECTOR_MISS     = 2;
  localparam int GK_KIND_NT_HIT          = 3;
  localparam int GK_KIND_NT_FILL         = 4;
  localparam int GK_KIND_POISON_SET      = 5;
  localparam int GK_KIND_SLVERR          = 6;
  localparam int GK_KIND_POISON_HIT      = 7;

  localparam int GK_LF_KIND              = 0;
  localparam int GK_LF_ADDR              = 1;
  localparam int GK_LF_PART              = 2;
  localparam int GK_LF_WRITE             = 3;
  localparam int GK_LF_SET               = 4;
  localparam int GK_LF_WAY               = 5;
  localparam int GK_LF_NT_SLOT           = 6;
  localparam int GK_LF_FAR_READ          = 7;
  localparam int GK_LF_CRIT_BEAT         = 8;
  localparam int GK_LF_HINT_NT           = 9;
  localparam int GK_LF_VICTIM            = 10;
  localparam int GK_LF_VICTIM_SECTOR     = 11;
  localparam int GK_LF_VICTIM_PART       = 12;
  localparam int GK_LF_VICTIM_WB_MASK    = 13;
  localparam int GK_LF_NT_VICTIM         = 14;
  localparam int GK_LF_NT_VICTIM_ADDR    = 15;
  localparam int GK_LF_NT_VICTIM_WB      = 16;
  localparam int GK_LF_POISON            = 17;
  localparam int GK_LF_ERROR             = 18;

  localparam int GK_FF_WRITE             = 0;
  localparam int GK_FF_ADDR              = 1;
  localparam int GK_FF_PART              = 2;
  localparam int GK_FF_CAUSE             = 3;
  localparam int GK_FF_CRIT              = 4;
  localparam int GK_FF_POISON            = 5;
  localparam int GK_FF_STRB             = 6;

  localparam int GK_CAUSE_FILL           = 0;
  localparam int GK_CAUSE_EVICT          = 1;
  localparam int GK_CAUSE_NT_EVICT       = 2;
  localparam int GK_CAUSE_MAINT          = 3;
  localparam int GK_CAUSE_THROUGH        = 4;

  localparam int GK_CNT_HITS             = 0;
  localparam int GK_CNT_MISSES           = 1;
  localparam int GK_CNT_FAR_RD           = 2;
  localparam int GK_CNT_FAR_WR           = 3;
  localparam int GK_CNT_OCCUPANCY        = 4;
  localparam int GK_CNT_VALID_SUBSECTORS = 5;
  localparam int GK_CNT_PIECES           = 6;

  localparam int GK_PART_MIN             = 0;
  localparam int GK_PART_MAX             = 1;
  localparam int GK_PART_WAY_MASK        = 2;
  localparam int GK_PART_RESERVE         = 3;
  localparam int GK_PART_WEIGHT          = 4;
  localparam int GK_PART_SHARE           = 5;

  localparam int GK_MAINT_CLEAN          = 1;
  localparam int GK_MAINT_INVAL          = 2;
  localparam int GK_MAINT_CLEAN_INV      = 3;
  localparam int GK_SCOPE_RANGE          = 0;
  localparam int GK_SCOPE_PART           = 1;
  localparam int GK_SCOPE_ALL            = 2;

  localparam int GK_TERR_CORRECTED       = 0;
  localparam int GK_TERR_STATE           = 1;
  localparam int GK_TERR_IDENTITY        = 2;
  localparam int GK_TERR_BOTH            = 3;
  localparam int GK_TERR_FLAG            = 4;

  localparam int GK_SEQ_AB               = 0;
  localparam int GK_SEQ_ANB              = 1;

  // --------------------------------------------------------------------------
  // Build, reset and far-memory background
  // --------------------------------------------------------------------------
  import "DPI-C" function int gk_model_init(input int build, input int sets);
  import "DPI-C" function void gk_model_reset();
  import "DPI-C" function int gk_model_num_ports();
  import "DPI-C" function int gk_model_num_parts();
  import "DPI-C" function int gk_model_num_ways();
  import "DPI-C" function int gk_model_num_sets();
  import "DPI-C" function void gk_model_far_seed(input int unsigned seed);
  import "DPI-C" function int unsigned gk_model_far_default(input longint unsigned addr);
  import "DPI-C" function int gk_model_far_sync(input longint unsigned addr,
                                                input bit [511:0] data, input int poison);
  import "DPI-C" function int gk_model_far_error(input longint unsigned addr,
                                                 input int unsigned beats);

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  import "DPI-C" function int gk_model_set_part(input int part, input int reg_index,
                                                input int unsigned value);
  import "DPI-C" function int unsigned gk_model_get_part(input int part, input int reg_index,
                                                         input int active);
  import "DPI-C" function int gk_model_commit();

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  import "DPI-C" function int gk_model_begin(input int port, input int part, input int id,
                                             input int write, input longint unsigned addr,
                                             input int len, input int size, input int burst);
  import "DPI-C" function int gk_model_wbeat(input int handle, input int beat,
                                             input bit [255:0] data, input int unsigned strb);
  import "DPI-C" function int gk_model_exec(input int handle);
  import "DPI-C" function int gk_model_rexpect(input int handle, input int beat,
                                               output bit [255:0] data,
                                               output int unsigned lanes, output int poison);
  import "DPI-C" function int gk_model_rcheck(input int handle, input int beat,
                                              input bit [255:0] data, input int poison);
  import "DPI-C" function int gk_model_resp(input int handle);
  import "DPI-C" function int gk_model_rresp(input int handle, input int beat);
  import "DPI-C" function int gk_model_done(input int handle);

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  import "DPI-C" function int gk_model_lookup_count();
  import "DPI-C" function longint unsigned gk_model_lookup_field(input int index, input int field);
  import "DPI-C" function int gk_model_far_count();
  import "DPI-C" function longint unsigned gk_model_far_field(input int index, input int field);
  import "DPI-C" function string gk_model_error();

  // --------------------------------------------------------------------------
  // Image and state queries
  // --------------------------------------------------------------------------
  import "DPI-C" function int gk_model_image_byte(input longint unsigned addr);
  import "DPI-C" function int gk_model_far_byte(input longint unsigned addr);
  import "DPI-C" function int gk_model_final_check(input longint unsigned addr,
                                                   input bit [511:0] data, input int poison);
  import "DPI-C" function int gk_model_touched_count();
  import "DPI-C" function longint unsigned gk_model_touched_addr(input int index);
  import "DPI-C" function longint unsigned gk_model_counter(input int part, input int counter);
  import "DPI-C" function void gk_model_counters_clear();
  import "DPI-C" function int unsigned gk_model_plru(input int set);
  import "DPI-C" function int gk_model_way_valid(input int set, input int way);
  import "DPI-C" function longint unsigned gk_model_way_sector(input int set, input int way);
  import "DPI-C" function int gk_model_way_part(input int set, input int way);
  import "DPI-C" function int unsigned gk_model_way_valid_mask(input int set, input int way);
  import "DPI-C" function int unsigned gk_model_way_dirty_mask(input int set, input int way);
  import "DPI-C" function int gk_model_way_reuse(input int set, input int way);
  import "DPI-C" function int gk_model_hint_index(input longint unsigned addr, input int part);
  import "DPI-C" function int gk_model_hint(input longint unsigned addr, input int part);
  import "DPI-C" function int gk_model_hint_entry(input int index);
  import "DPI-C" function int gk_model_nt_lookup(input longint unsigned addr);
  import "DPI-C" function int gk_model_set_poisoned(input int set);
  import "DPI-C" function int gk_model_tags_known();

  // --------------------------------------------------------------------------
  // Maintenance, errors and worked sequences
  // --------------------------------------------------------------------------
  import "DPI-C" function int gk_model_maint(input int op, input int scope, input int part,
                                             input longint unsigned first,
                                             input longint unsigned last);
  import "DPI-C" function int gk_model_tag_error(input int set, input int way, input int kind);
  import "DPI-C" function void gk_model_clear_set_poison(input int set);
  import "DPI-C" function int gk_model_plru_flip(input int set, input int node);
  import "DPI-C" function int gk_model_near_error(input longint unsigned addr, input int write);
  import "DPI-C" function int gk_model_sequence(input int which, input int n, input int part,
                                                input longint unsigned a,
                                                input longint unsigned b,
                                                output int misses_a, output int misses_b);
  import "DPI-C" function longint unsigned gk_model_sequence_addr(input int which, input int n,
                                                                  input int k,
                                                                  input longint unsigned a,
                                                                  input longint unsigned b);

endpackage

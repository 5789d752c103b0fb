// ============================================================================
// tb_gk_tag_bank.sv : tag bank unit testbench with a reference model
// ============================================================================
`include "gk_defs.vh"

module tb_gk_tag_bank;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int SET_W    = 8;
  localparam int BANK     = 1;
  localparam int WAYS     = `GK_WAYS;
  localparam int WAY_W    = `GK_WAY_W;
  localparam int NUM_PART = `GK_NUM_PART;
  localparam int ENTRY_W  = `GK_TRK_W;
  localparam int OCC_W    = `GK_OCC_W;
  localparam int TAG_W    = 48 - 12 - SET_W;
  localparam int ROW_W    = SET_W - 2;
  localparam int ROWS     = 1 << ROW_W;
  localparam int SUBS     = 16;
  localparam int ID_W     = TAG_W + 4;
  localparam int ST_W     = 33;
  localparam int RID_W    = ID_W + 1;
  localparam int RST_W    = ST_W + 4;
  localparam int ID_CHK   = check_bits(RID_W);
  localparam int ST_CHK   = check_bits(RST_W);
  localparam int ST_AT    = RID_W + ID_CHK;
  localparam int CODE_W   = ST_AT + RST_W + ST_CHK;
  localparam int FLAG_AT  = WAYS * CODE_W;
  localparam int RAW_W    = FLAG_AT + 4;

  localparam int NR_CREDITS = `GK_NR_CREDITS;
  localparam int FE_CREDITS = `GK_FE_CREDITS;
  localparam int WAIT_CREDITS = `GK_FE_WAIT_CREDITS;
  localparam logic [`GK_FE_OP_W-1:0] FE_WRITE_AROUND = `GK_FE_WRITE_AROUND;

  function automatic int check_bits(int data_bits);
    int r;
    r = 3;
    while ((1 << (r - 1)) - r < data_bits) r++;
    return r;
  endfunction

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                          init_busy;
  logic [NUM_PART*WAYS-1:0]      cfg_waymask;
  logic                          lk_valid = 1'b0;
  logic                          lk_ready;
  logic [ENTRY_W-1:0]            lk_entry = '0;
  logic [`GK_OP_W-1:0]           lk_op = '0;
  logic                          lk_head = 1'b0;
  logic [`GK_SSADDR_W-1:0]       lk_ssaddr = '0;
  logic [`GK_PART_W-1:0]         lk_part = '0;
  logic [1:0]                    lk_port = '0;
  logic [`GK_PORT_TAG_W-1:0]     lk_tag = '0;
  logic [`GK_BEAT_W-1:0]         lk_beat_first = '0;
  logic [`GK_BEAT_W-1:0]         lk_beat_last = '0;
  logic                          lk_full = 1'b0;
  logic                          srch_valid;
  logic [ENTRY_W-1:0]            srch_entry;
  logic [`GK_SECTOR_W-1:0]       srch_sector;
  logic                          srch_chain = 1'b0;
  logic                          fsrch_valid;
  logic [SET_W-1:0]              fsrch_set;
  logic [`GK_SUB_W-1:0]          fsrch_sub;
  logic [WAYS-1:0]               fsrch_busy_ways = '0;
  logic [WAYS-1:0]               fsrch_busy_sub = '0;
  logic [WAYS-1:0]               fsrch_wait_ways = '0;
  logic [`GK_SECTOR_W-1:0]       fsrch_sector;
  logic                          fsrch_sector_held = 1'b0;
  localparam int ROOM_W = 3;
  localparam int ROOM_CAP = (1 << (ROOM_W - 1)) - 1;
  logic [NUM_PART*ROOM_W-1:0]    cap_room_min;
  logic [NUM_PART*ROOM_W-1:0]    cap_room_max;
  logic                          cap_charge_valid;
  logic [`GK_PART_W-1:0]         cap_charge_part;
  logic                          cap_charge_victim_valid;
  logic [`GK_PART_W-1:0]         cap_charge_victim_part;
  logic                          cap_req_valid;
  logic [`GK_PART_W-1:0]         cap_req_part;
  logic                          cap_req_victim_valid;
  logic [`GK_PART_W-1:0]         cap_req_victim_part;
  logic                          cap_grant;
  logic                          cap_drop_valid;
  logic [`GK_PART_W-1:0]         cap_drop_part;
  logic                          cap_announce_valid;
  logic [`GK_PART_W-1:0]         cap_announce_part;
  logic                          cap_announce_any;
  logic                          dec_valid;
  logic [ENTRY_W-1:0]            dec_entry;
  logic [`GK_DEC_W-1:0]          dec_kind;
  logic [`GK_RPL_W-1:0]          dec_reason;
  logic                          nr_valid;
  logic [SET_W-1:0]              nr_set;
  logic [WAY_W-1:0]              nr_way;
  logic [`GK_SUB_W-1:0]          nr_sub;
  logic [`GK_BEAT_W-1:0]         nr_beat_first;
  logic [`GK_BEAT_W-1:0]         nr_beat_last;
  logic [1:0]                    nr_port;
  logic [`GK_PORT_TAG_W-1:0]     nr_tag;
  logic                          nr_credit = 1'b0;
  logic                          fe_valid;
  logic [ENTRY_W-1:0]            fe_entry;
  logic [`GK_FE_OP_W-1:0]        fe_op;
  logic [`GK_SSADDR_W-1:0]       fe_ssaddr;
  logic [`GK_PART_W-1:0]         fe_part;
  logic [1:0]                    fe_port;
  logic [`GK_PORT_TAG_W-1:0]     fe_tag;
  logic [`GK_BEAT_W-1:0]         fe_beat_first;
  logic [`GK_BEAT_W-1:0]         fe_beat_last;
  logic [WAY_W-1:0]              fe_way;
  logic                          fe_wb_valid;
  logic [`GK_SECTOR_W-1:0]       fe_wb_sector;
  logic [`GK_SUBS-1:0]           fe_wb_mask;
  logic [`GK_SUBS-1:0]           fe_wb_poison;
  logic [`GK_PART_W-1:0]         fe_wb_part;
  logic                          fe_credit = 1'b0;
  logic                          fe_wait;
  logic                          fe_wait_credit = 1'b0;
  logic                          mon_valid;
  logic [`GK_PART_W-1:0]         mon_part;
  logic                          mon_hit;
  logic                          mon_miss;
  logic                          mon_vsub_inc;
  logic [`GK_PART_W-1:0]         mon_vsub_inc_part;
  logic                          mon_evict;
  logic [`GK_PART_W-1:0]         mon_evict_part;
  logic [`GK_SUB_W:0]            mon_evict_vsubs;
  logic                          mon_ecc_dec;
  logic [`GK_PART_W-1:0]         mon_ecc_dec_part;
  logic [`GK_SUB_W:0]            mon_ecc_dec_count;
  logic                          spclr_done;
  logic                          fix_ready;
  logic                          fix_done;
  logic                          err_valid;
  logic [`GK_ERR_KIND_W-1:0]     err_kind;
  logic [SET_W-1:0]              err_set;
  logic [WAY_W-1:0]              err_way;
  logic                          spclr_valid = 1'b0;
  logic [SET_W-1:0]              spclr_set = '0;
  logic                          mreq_ready;
  logic [SET_W-1:0]              mreq_set = '0;
  logic                          mrsp_valid;
  logic                          mrsp_retry;
  logic [SET_W-1:0]              mrsp_set;
  logic [WAY_W-1:0]              mrsp_way;

  // The bank's NT buffer is stood in for by a grant of every NT fill; no
  // subsector is ever found in it
  logic nt_req;

  gk_tag_bank #(
      .BANK    (BANK),
      .SET_W   (SET_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .NUM_PART(NUM_PART),
      .ENTRY_W (ENTRY_W),
      .OCC_W   (OCC_W)
  ) u_bank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_busy           (init_busy),
      .cfg_waymask         (cfg_waymask),
      .lk_valid            (lk_valid),
      .lk_ready            (lk_ready),
      .lk_entry            (lk_entry),
      .lk_op               (lk_op),
      .lk_head             (lk_head),
      .lk_ssaddr           (lk_ssaddr),
      .lk_part             (lk_part),
      .lk_port             (lk_port),
      .lk_tag              (lk_tag),
      .lk_beat_first       (lk_beat_first),
      .lk_beat_last        (lk_beat_last),
      .lk_full             (lk_full),
      .srch_valid          (srch_valid),
      .srch_entry          (srch_entry),
      .srch_sector         (srch_sector),
      .srch_chain          (srch_chain),
      .fsrch_valid         (fsrch_valid),
      .fsrch_set           (fsrch_set),
      .fsrch_sub           (fsrch_sub),
      .fsrch_busy_ways     (fsrch_busy_ways),
      .fsrch_wait_ways     (fsrch_wait_ways),
      .fsrch_busy_sub      (fsrch_busy_sub),
      .fsrch_sector        (fsrch_sector),
      .fsrch_sector_held   (fsrch_sector_held),
      .cap_room_min        (cap_room_min),
      .cap_room_max        (cap_room_max),
      .cap_req_valid       (cap_req_valid),
      .cap_req_part        (cap_req_part),
      .cap_req_victim_valid(cap_req_victim_valid),
      .cap_req_victim_part (cap_req_victim_part),
      .cap_grant           (cap_grant),
      .cap_charge_valid    (cap_charge_valid),
      .cap_charge_part     (cap_charge_part),
      .cap_charge_victim_valid(cap_charge_victim_valid),
      .cap_charge_victim_part(cap_charge_victim_part),
      .cap_drop_valid      (cap_drop_valid),
      .cap_drop_part       (cap_drop_part),
      .cap_announce_valid  (cap_announce_valid),
      .cap_announce_part   (cap_announce_part),
      .cap_announce_any    (cap_announce_any),
      .dec_valid           (dec_valid),
      .dec_entry           (dec_entry),
      .dec_kind            (dec_kind),
      .dec_reason          (dec_reason),
      .nr_valid            (nr_valid),
      .nr_set              (nr_set),
      .nr_way              (nr_way),
      .nr_sub              (nr_sub),
      .nr_beat_first       (nr_beat_first),
      .nr_beat_last        (nr_beat_last),
      .nr_port             (nr_port),
      .nr_tag              (nr_tag),
      .nr_credit           (nr_credit),
      .fe_valid            (fe_valid),
      .fe_entry            (fe_entry),
      .fe_op               (fe_op),
      .fe_ssaddr           (fe_ssaddr),
      .fe_part             (fe_part),
      .fe_port             (fe_port),
      .fe_tag              (fe_tag),
      .fe_beat_first       (fe_beat_first),
      .fe_beat_last        (fe_beat_last),
      .fe_way              (fe_way),
      .fe_wb_valid         (fe_wb_valid),
      .fe_wb_sector        (fe_wb_sector),
      .fe_wb_mask          (fe_wb_mask),
      .fe_wb_poison        (fe_wb_poison),
      .fe_wb_part          (fe_wb_part),
      .fe_credit           (fe_credit),
      .fe_nt_slot          (),
      .fe_wait             (fe_wait),
      .fe_wait_credit      (fe_wait_credit),
      .ntp_ssaddr          (),
      .ntp_match           (1'b0),
      .ntp_slot            ('0),
      .ntp_sector_match    (1'b0),
      .ntp_sector_slot     ('0),
      .nt_state_valid      ('0),
      .nt_state_busy       ('0),
      .nt_state_changed    ('0),
      .nt_t5_match         (),
      .nt_t5_slot          (),
      .nt_t5_entry         (),
      .nt_take             (),
      .nt_take_write       (),
      .nt_take_full        (),
      .nt_req              (nt_req),
      .nt_req_ssaddr       (),
      .nt_req_part         (),
      .nt_req_write        (),
      .nt_grant            (nt_req),
      .nt_grant_slot       ('0),
      .nt_grant_wb         (1'b0),
      .nt_grant_wb_ssaddr  ('0),
      .nt_grant_wb_poison  (1'b0),
      .hint_displace_valid (1'b0),
      .hint_displace_sector('0),
      .hint_displace_part  ('0),
      .hint_displace_ready (),
      .nt_maint_slot       (),
      .nt_maint_visit      (),
      .nt_maint_valid      (1'b0),
      .nt_maint_ssaddr     ('0),
      .nt_maint_part       ('0),
      .nt_maint_dirty      (1'b0),
      .nt_maint_poison     (1'b0),
      .nt_maint_busy       (1'b0),
      .nt_maint_take       (),
      .nt_maint_clean      (),
      .nt_maint_inval      (),
      .mon_valid           (mon_valid),
      .mon_part            (mon_part),
      .mon_hit             (mon_hit),
      .mon_miss            (mon_miss),
      .mon_vsub_inc        (mon_vsub_inc),
      .mon_vsub_inc_part   (mon_vsub_inc_part),
      .mon_vsub_dec        (mon_evict),
      .mon_vsub_dec_part   (mon_evict_part),
      .mon_vsub_dec_count  (mon_evict_vsubs),
      .mon_ecc_dec         (mon_ecc_dec),
      .mon_ecc_dec_part    (mon_ecc_dec_part),
      .mon_ecc_dec_count   (mon_ecc_dec_count),
      .err_valid           (err_valid),
      .err_kind            (err_kind),
      .err_set             (err_set),
      .err_way             (err_way),
      .spclr_valid         (spclr_valid),
      .spclr_set           (spclr_set),
      .spclr_done          (spclr_done),
      .fix_valid           (1'b0),
      .fix_ready           (fix_ready),
      .fix_ssaddr          ('0),
      .fix_way             ('0),
      .fix_done            (fix_done),
      .mreq_valid          (1'b0),
      .mreq_ready          (mreq_ready),
      .mreq_set            (mreq_set),
      .mreq_way            ('0),
      .mreq_op             (`GK_OP_CLEAN),
      .mreq_scope          (2'd0),
      .mreq_part           ('0),
      .mreq_lo             ('0),
      .mreq_hi             ('0),
      .mreq_nt             (1'b0),
      .mrsp_valid          (mrsp_valid),
      .mrsp_retry          (mrsp_retry),
      .mrsp_set            (mrsp_set),
      .mrsp_way            (mrsp_way)
  );

  // ==========================================================================
  // Reference model state
  // ==========================================================================
  typedef struct packed {
    logic             reuse;
    logic [SUBS-1:0]  dirty;
    logic [SUBS-1:0]  valid;
    logic [3:0]       part;
    logic [TAG_W-1:0] tag;
  } way_t;

  typedef way_t set_t[WAYS];

  way_t            m_ways [ROWS][WAYS];
  logic [WAYS-2:0] m_plru [ROWS];
  logic            m_flag [ROWS];
  int              m_occ  [NUM_PART];
  logic            m_hint [1024];
  logic            m_hint_prev [1024];
  int              m_hint_cyc [1024];
  int              cfg_min [NUM_PART];
  int              cfg_max [NUM_PART];
  logic [WAYS-1:0] cfg_mask[NUM_PART];

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) cfg_waymask[p*WAYS+:WAYS] = cfg_mask[p];
  end

  // ==========================================================================
  // Lookups and their history
  // ==========================================================================
  typedef struct {
    int              entry;
    logic [2:0]      op;
    logic            head;
    int              row;
    logic [TAG_W-1:0] tag;
    int              sub;
    int              part;
    int              port;
    int              ptag;
    int              first;
    int              last;
    logic            full;
    logic            chain;
    int              gap;
    int              issue;
  } lookup_t;

  // Lock of the bank, held by one waiting miss at a time
  typedef struct {
    logic valid;
    int   row;
    int   way;
    int   entry;
  } lock_t;

  typedef struct {
    int              issue;
    int              row;
    logic [TAG_W-1:0] tag;
    logic [1:0]      kind;
    logic            changed;
    int              way;
    way_t            old_way;
    logic            plru_changed;
    logic [WAYS-2:0] old_plru;
    logic            granted;
    int              part;
    logic            victim_present;
    int              victim_part;
    logic [WAYS-1:0] claim_early;
    logic [WAYS-1:0] claim_final;
    logic            early_touch;
    int              early_way;
    logic            asked;
    logic            asked_victim;
    int              asked_victim_part;
    int              sub;
    logic            nt_fill;
    logic            waits;
    logic            wb_valid;
    logic [35:0]     wb_sector;
    lock_t          lock_before;
  } history_t;

  lookup_t  waiting[$];
  lookup_t  in_flight[$];
  history_t history[$];
  logic     chain_answer[1 << ENTRY_W];
  int       next_entry = 0;
  int       last_issue = -100;
  int       decisions = 0;
  int       kind_count[4];
  int       lk_ready_low = 0;
  int       seen_queue_forward = 0;
  int       seen_t5_forward = 0;
  int       seen_t4_forward = 0;
  int       seen_recheck = 0;
  int       reason_count[4];
  int       no_candidate_count;
  int       victim_wait_count;
  int       stale_wait_count;
  int       distance_count[9];
  int       queue_full_seen = 0;
  int       push_find_seen = 0;
  int       find_again_seen = 0;
  int       t3_patch_seen = 0;
  int       lost_block_seen = 0;
  int       free_replay_count = 0;
  int       last_find_index = -1;
  int       hint_write_probe_seen = 0;
  int       hint_probe_again_seen = 0;
  int       last_probe_index = -1;
  lock_t   m_lock = '{default: 0};
  bit       m_waiter[1 << ENTRY_W];
  int       lock_taken_count = 0;
  int       lock_block_count = 0;
  int       lock_handoff_count = 0;
  int       yield_count = 0;

  // Replays looked up again by the bench, as the tracker would. With
  // replay_free a replay is taken without a prediction, for the ECC cases
  // that the model does not follow.
  bit       replay_free = 1'b0;
  bit       auto_replay = 1'b0;
  int       replay_gap = 8;
  bit       wait_seen[1 << ENTRY_W];
  int       wait_first[1 << ENTRY_W];
  int       wait_turns[1 << ENTRY_W];
  int       wait_done[1 << ENTRY_W];
  int       wait_turns_done[1 << ENTRY_W];

  function automatic logic [`GK_SSADDR_W-1:0] ssaddr_of(lookup_t l);
    logic [SET_W-1:0] set;
    set = SET_W'((l.row << 2) | BANK);
    return {l.tag, set, 4'(l.sub)};
  endfunction

  function automatic logic [SET_W-1:0] set_of(int row);
    return SET_W'((row << 2) | BANK);
  endfunction

  // ==========================================================================
  // Fill engine records and credits (stand-ins)
  // ==========================================================================
  typedef struct {
    int              row;
    int              way;
    logic [SUBS-1:0] mask;
    int              create;
    int              issue;
    int              finish;
  } record_t;

  record_t records[$];
  int      record_life_min = 4;
  int      record_life_max = 30;
  // Cycles from the dispatch of a main-array fill to its far issue
  int      fill_wait_min = 0;
  int      fill_wait_max = 0;
  int      nr_delay_max = 6;
  int      fe_delay_max = 10;
  int      nr_spend[$];
  int      fe_spend[$];
  int      wait_spend[$];
  int      nr_return[$];
  int      fe_return[$];
  int      wait_return[$];
  int      nr_due[$];

  // Dispatches in the fill queue stand-in. An entry is queued from the
  // cycle after its dispatch to the cycle before its credit returns, and a
  // waiting one returns its wait credit with the dispatch credit.
  typedef struct {
    int          due;
    logic        waits;
    logic [35:0] sector;
    logic        wb_valid;
    logic [35:0] wb_sector;
    int          pushed;
    int          left;
  } queued_t;

  queued_t queued[$];
  int      ordered_count = 0;
  int      wait_block_count = 0;

  // Waiting entries of the stand-in that name a sector in a cycle
  function automatic logic queue_holds(logic [35:0] sector, int at);
    foreach (queued[i])
      if (queued[i].waits && queued[i].pushed < at && (queued[i].left < 0 || at < queued[i].left) &&
          (queued[i].sector == sector || (queued[i].wb_valid && queued[i].wb_sector == sector)))
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [WAYS-1:0] record_ways(int row, int at);
    logic [WAYS-1:0] ways = '0;
    foreach (records[i]) begin
      if (records[i].row == row &&
          ((records[i].create <= at && records[i].finish > at) || records[i].create > at))
        ways[records[i].way] = 1'b1;
    end
    return ways;
  endfunction

  // Ways held by a record at the search, or by a dispatch one cycle later
  // that the first shadow stage still shows
  function automatic logic [WAYS-1:0] searched_ways(int row, int at);
    logic [WAYS-1:0] ways = '0;
    foreach (records[i])
      if (records[i].row == row &&
          ((records[i].create <= at && records[i].finish > at) || records[i].create == at + 1))
        ways[records[i].way] = 1'b1;
    return ways;
  endfunction

  // Ways whose main-array fill was dispatched and not yet issued at the search
  function automatic logic [WAYS-1:0] wait_ways(int row, int at);
    logic [WAYS-1:0] ways = '0;
    foreach (records[i])
      if (records[i].row == row && records[i].create <= at && records[i].issue > at)
        ways[records[i].way] = 1'b1;
    return ways;
  endfunction

  function automatic logic record_sub(int row, int way, int sub, int at);
    foreach (records[i]) begin
      if (records[i].row == row && records[i].way == way && records[i].mask[sub] &&
          ((records[i].create <= at && records[i].finish > at) || records[i].create > at))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [WAYS-1:0] live_ways(int row, int at);
    logic [WAYS-1:0] ways = '0;
    foreach (records[i])
      if (records[i].row == row && records[i].create <= at && records[i].finish > at)
        ways[records[i].way] = 1'b1;
    return ways;
  endfunction

  function automatic logic [WAYS-1:0] live_subs(int row, int sub, int at);
    logic [WAYS-1:0] ways = '0;
    foreach (records[i])
      if (records[i].row == row && records[i].mask[sub] && records[i].create <= at &&
          records[i].finish > at)
        ways[records[i].way] = 1'b1;
    return ways;
  endfunction

  function automatic int count_before(int list[$], int at);
    int n = 0;
    foreach (list[i]) if (list[i] < at) n++;
    return n;
  endfunction

  // ==========================================================================
  // Capacity stand-in
  // ==========================================================================
  int tb_occ[NUM_PART];

  // Margins after every charge before this cycle, clipped as the unit does
  function automatic int clip_room(int value);
    return value > ROOM_CAP ? ROOM_CAP : value < -ROOM_CAP ? -ROOM_CAP : value;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      cap_room_min[p*ROOM_W+:ROOM_W] = ROOM_W'(clip_room(tb_occ[p] - cfg_min[p]));
      cap_room_max[p*ROOM_W+:ROOM_W] = ROOM_W'(clip_room(cfg_max[p] - tb_occ[p]));
    end
  end

  // The approval also counts the charge presented in the same cycle
  function automatic int occ_now(int p);
    int n = tb_occ[p];
    if (cap_charge_valid && int'(cap_charge_part) == p) n++;
    if (cap_charge_valid && cap_charge_victim_valid && int'(cap_charge_victim_part) == p) n--;
    return n;
  endfunction

  function automatic logic approve_now(int req, logic victim_valid, int victim);
    logic own = victim_valid && (victim == req);
    logic max_ok = own || (occ_now(req) + 1 <= cfg_max[req]);
    logic min_ok = !victim_valid || own || (occ_now(victim) - 1 >= cfg_min[victim]);
    return max_ok && min_ok;
  endfunction

  function automatic logic approve(int occ[NUM_PART], int req, logic victim_valid, int victim);
    logic own = victim_valid && (victim == req);
    logic max_ok = own || (occ[req] + 1 <= cfg_max[req]);
    logic min_ok = !victim_valid || own || (occ[victim] - 1 >= cfg_min[victim]);
    return max_ok && min_ok;
  endfunction

  assign cap_grant = cap_req_valid &&
      approve_now(int'(cap_req_part), cap_req_victim_valid, int'(cap_req_victim_part));

  // ==========================================================================
  // Independent pseudo-LRU
  // ==========================================================================
  function automatic int plru_choose(logic [WAYS-2:0] bits, logic [WAYS-1:0] cand);
    int node = 0;
    int low = 0;
    int size = WAYS;
    while (size > 1) begin
      int  half = size / 2;
      logic left_any = 1'b0;
      logic right_any = 1'b0;
      for (int w = low; w < low + half; w++) left_any |= cand[w];
      for (int w = low + half; w < low + size; w++) right_any |= cand[w];
      if ((bits[node] && right_any) || (!bits[node] && !left_any)) begin
        node = 2 * node + 2;
        low  = low + half;
      end else begin
        node = 2 * node + 1;
      end
      size = half;
    end
    return low;
  endfunction

  function automatic logic [WAYS-2:0] plru_touch(logic [WAYS-2:0] bits, int way);
    int node = 0;
    int low = 0;
    int size = WAYS;
    while (size > 1) begin
      int half = size / 2;
      if (way < low + half) begin
        bits[node] = 1'b1;
        node = 2 * node + 1;
      end else begin
        bits[node] = 1'b0;
        node = 2 * node + 2;
        low  = low + half;
      end
      size = half;
    end
    return bits;
  endfunction

  function automatic logic present(way_t w);
    return |(w.valid | w.dirty);
  endfunction

  function automatic int find_way(set_t ways, logic [TAG_W-1:0] tag);
    for (int w = 0; w < WAYS; w++) if (present(ways[w]) && ways[w].tag == tag) return w;
    return -1;
  endfunction

  // Victim order: invalid, over its maximum, then own before others above
  // their minimum unless the requester is below its own minimum. Busy ways
  // stay candidates, but ways with an unissued fill are no candidates of
  // any class.
  function automatic int choose_victim(set_t ways, int part, int occ[NUM_PART],
                                       logic [WAYS-2:0] bits, int prefer = -1,
                                       logic [WAYS-1:0] excluded = '0);
    logic [WAYS-1:0] cls[4];
    logic starved = occ[part] < cfg_min[part];
    for (int c = 0; c < 4; c++) cls[c] = '0;
    // A requester at its maximum replaces only its own sectors
    if (occ[part] >= cfg_max[part]) begin
      logic [WAYS-1:0] own = '0;
      for (int w = 0; w < WAYS; w++)
        if (cfg_mask[part][w] && !excluded[w] && present(ways[w]) && int'(ways[w].part) == part)
          own[w] = 1'b1;
      if (prefer >= 0 && own[prefer]) return prefer;
      return (own != '0) ? plru_choose(bits, own) : -1;
    end
    for (int w = 0; w < WAYS; w++) begin
      int owner = int'(ways[w].part);
      if (!cfg_mask[part][w] || excluded[w]) continue;
      if (!present(ways[w])) cls[0][w] = 1'b1;
      else if (owner < NUM_PART && occ[owner] > cfg_max[owner]) cls[1][w] = 1'b1;
      else if (owner == part) cls[starved ? 3 : 2][w] = 1'b1;
      else if (owner < NUM_PART && occ[owner] > cfg_min[owner]) cls[starved ? 2 : 3][w] = 1'b1;
    end
    // The lock holder keeps its locked way while it is in the chosen class
    for (int c = 0; c < 4; c++) begin
      if (cls[c] != '0) return (prefer >= 0 && cls[c][prefer]) ? prefer : plru_choose(bits, cls[c]);
    end
    return -1;
  endfunction

  function automatic int hint_index(logic [35:0] s, int part);
    logic [9:0] idx;
    idx = s[11:2] ^ s[21:12] ^ s[31:22] ^ {s[35:32], 4'(part), 2'b00};
    return int'(idx);
  endfunction

  // ==========================================================================
  // Model of one lookup at its decision
  // ==========================================================================
  typedef struct {
    logic [1:0]      kind;
    logic [1:0]      reason;
    logic [`GK_FE_OP_W-1:0] op;
    int              way;
    logic            wb_valid;
    logic [35:0]     wb_sector;
    logic [SUBS-1:0] wb_mask;
    logic [SUBS-1:0] wb_poison;
    logic            waits;
    logic            hit;
    logic            vsub_inc;
    int              vsub_part;
    logic            evict;
    int              evict_part;
    int              evict_vsubs;
  } expect_t;

  function automatic expect_t model_lookup(lookup_t l, int n);
    expect_t         e;
    history_t        h;
    set_t            seq;
    set_t            view;
    logic [WAYS-2:0] view_plru;
    int              view_occ[NUM_PART];
    logic [WAYS-1:0] busy;
    logic            stale;
    logic            victim_busy;
    logic            victim_record;
    int              hit4;
    int              hit;
    int              victim;
    logic            chain;
    logic            nt_recent;
    logic            nt_recent_sector;
    int              hint_at;
    logic            hint_nt;
    logic            hint_stale;
    logic            write = (l.op == `GK_OP_WRITE);
    logic            nr_ok;
    logic            fe_ok;
    logic            wait_ok;
    logic            ordered;
    logic [35:0]     sector = {l.tag, set_of(l.row)};
    int              row = l.row;
    int              t5 = n - 1;
    int              t3 = n - 3;
    logic            install = 1'b0;
    logic            around = 1'b0;
    logic            acted = 1'b0;
    way_t            old;
    way_t            now;
    lock_t          lock4;
    logic            holder4;
    logic            locked4;
    logic            holder5;
    logic            way_locked;
    logic            main_miss;
    logic            waits;
    logic            keeps;
    logic            yield;

    e = '{default: 0};
    waits = 1'b0;
    for (int w = 0; w < WAYS; w++) seq[w] = m_ways[row][w];
    view      = seq;
    view_plru = m_plru[row];
    view_occ  = m_occ;

    // The lookup one cycle ahead is still undecided at T4. Its row change is
    // not seen, its pseudo-LRU touch is seen even when capacity refuses it,
    // and its capacity request counts as granted.
    foreach (history[i]) begin
      if (history[i].issue == l.issue - 1) begin
        if (history[i].row == row && history[i].changed) view[history[i].way] = history[i].old_way;
        if (history[i].row == row && history[i].early_touch)
          view_plru = plru_touch(history[i].old_plru, history[i].early_way);
        if (history[i].asked && !history[i].granted) begin
          view_occ[history[i].part]++;
          if (history[i].asked_victim) view_occ[history[i].asked_victim_part]--;
        end
      end
    end

    // T4 sees the lock as it was before the lookup one cycle ahead decided
    lock4 = m_lock;
    foreach (history[i]) if (history[i].issue == l.issue - 1) lock4 = history[i].lock_before;
    holder4 = lock4.valid && lock4.row == row && lock4.entry == l.entry;
    locked4 = lock4.valid && lock4.row == row && lock4.entry != l.entry;

    // The lookup one ahead cannot act on the locked way unless it holds the
    // lock, so it keeps that way busy for every lookup but the holder
    busy = record_ways(row, t3);
    foreach (history[i]) begin
      if (history[i].row != row) continue;
      if (history[i].issue == l.issue - 1) begin
        logic [WAYS-1:0] early = history[i].claim_early;
        if (holder4) early[lock4.way] = 1'b0;
        busy |= early;
      end
      if (history[i].issue == l.issue - 2) busy |= history[i].claim_final;
    end
    if (locked4) busy[lock4.way] = 1'b1;

    hit4   = find_way(view, l.tag);
    victim = choose_victim(view, l.part, view_occ, view_plru, holder4 ? lock4.way : -1,
                           wait_ways(row, t3));
    hit    = find_way(seq, l.tag);
    victim_busy   = (victim >= 0) && busy[victim];
    victim_record = (victim >= 0) && searched_ways(row, t3)[victim];

    // A lookup one ahead in the set that asked for capacity leaves the view
    // at T4 unsure, so a sector miss behind it waits. So does a miss with
    // the lock holder one cycle behind it in the set.
    stale = 1'b0;
    foreach (history[i])
      if (history[i].issue == l.issue - 1 && history[i].row == row && history[i].asked) stale = 1'b1;
    yield = 1'b0;
    foreach (in_flight[i])
      if (in_flight[i].issue == l.issue + 1 && in_flight[i].row == row && lock4.valid &&
          in_flight[i].entry == lock4.entry && l.entry != lock4.entry)
        yield = 1'b1;
    if (yield) begin
      stale = 1'b1;
      yield_count++;
    end

    h = '{default: 0};
    h.lock_before = m_lock;
    h.issue = l.issue;
    h.row   = row;
    h.tag   = l.tag;
    h.part  = l.part;
    // The hint was read at T1, and a miss hinted non-temporal asks for no
    // capacity at T4
    hint_at = hint_index({l.tag, set_of(row)}, l.part);
    // The capacity request at T4 sees the hint read at T1, and the decision
    // at T5 sees the newest write to it
    hint_stale = (m_hint_cyc[hint_at] < n - 5) ? m_hint[hint_at] : m_hint_prev[hint_at];
    hint_nt = m_hint[hint_at];
    h.asked = (hit4 < 0) && (victim >= 0) && !victim_busy && !stale && !m_flag[row] &&
              (l.head || !l.chain) && !hint_stale;
    if (h.asked) begin
      h.asked_victim      = present(view[victim]);
      h.asked_victim_part = int'(view[victim].part);
    end
    if (hit4 >= 0) h.claim_early[hit4] = 1'b1;
    if (hit >= 0) h.claim_final[hit] = 1'b1;
    if (victim >= 0) begin
      h.claim_early[victim] = 1'b1;
      h.claim_final[victim] = 1'b1;
    end

    h.sub = l.sub;
    chain = !l.head && l.chain;
    foreach (history[i]) begin
      int d = l.issue - history[i].issue;
      if (d >= 1 && d <= 3 && history[i].row == row && history[i].tag == l.tag &&
          (history[i].kind == `GK_DEC_CHAIN || history[i].kind == `GK_DEC_REPLAY) && !l.head)
        chain = 1'b1;
    end

    nr_ok = NR_CREDITS - count_before(nr_spend, t5) + count_before(nr_return, t5) > 0;
    fe_ok = FE_CREDITS - count_before(fe_spend, t5) + count_before(fe_return, t5) > 0;
    wait_ok = fe_ok &&
        (WAIT_CREDITS - count_before(wait_spend, t5) + count_before(wait_return, t5) > 0);

    // Ordered behind a waiting dispatch that the search at T3 saw in the
    // queue, or one of the three lookups ahead that it could not see
    ordered = queue_holds(sector, t3);
    foreach (history[i]) begin
      int d = l.issue - history[i].issue;
      if (d >= 1 && d <= 3 && history[i].waits &&
          ({history[i].tag, set_of(history[i].row)} == sector ||
           (history[i].wb_valid && history[i].wb_sector == sector)))
        ordered = 1'b1;
    end

    // At T5 no lookup but the holder acts on the locked way. A lock handed
    // on keeps its row until the new holder's pass, so the holder is known
    // by its entry.
    holder5 = m_lock.valid && m_lock.entry == l.entry;
    way_locked = m_lock.valid && m_lock.row == row && !holder5 &&
                  ((hit >= 0) ? (hit == m_lock.way) : (victim == m_lock.way));

    e.kind   = `GK_DEC_REPLAY;
    e.reason = `GK_RPL_RESOURCE;
    // A poisoned subsector of a present sector counts as a hit
    e.hit    = (hit >= 0) && (seq[hit >= 0 ? hit : 0].valid[l.sub] ||
                              seq[hit >= 0 ? hit : 0].dirty[l.sub]);

    // An NT fill of this subsector one to three lookups ahead is not yet in
    // the chain, so the lookup replays
    // An install waits while a subsector of its sector may be buffered
    nt_recent = 1'b0;
    nt_recent_sector = 1'b0;
    foreach (history[i]) begin
      int d = l.issue - history[i].issue;
      if (d >= 1 && d <= 3 && history[i].row == row && history[i].tag == l.tag &&
          history[i].nt_fill) begin
        nt_recent_sector = 1'b1;
        if (history[i].sub == l.sub) nt_recent = 1'b1;
      end
    end

    if (chain) begin
      e.kind = `GK_DEC_CHAIN;
    end else if (nt_recent && !(hit >= 0 && (seq[hit].valid[l.sub] || seq[hit].dirty[l.sub]))) begin
      e.reason = `GK_RPL_RESOURCE;
    end else if (hit >= 0 && (!m_flag[row] || seq[hit].valid[l.sub] || seq[hit].dirty[l.sub] ||
                              record_sub(row, hit, l.sub, t3))) begin
      way_t w = seq[hit];
      e.way = hit;
      if (record_sub(row, hit, l.sub, t3)) begin
        e.reason = `GK_RPL_INFLIGHT;
      end else if (way_locked) begin
        e.reason = `GK_RPL_RESOURCE;
        lock_block_count++;
      end else if (!write && w.valid[l.sub]) begin
        if (nr_ok) e.kind = `GK_DEC_STREAM;
      end else if (fe_ok && (wait_ok || !(ordered || (!w.dirty[l.sub] &&
                                                        (!write || (!w.valid[l.sub] && !l.full)))))) begin
        e.kind = `GK_DEC_DISPATCH;
        e.waits = ordered || (!w.dirty[l.sub] && (!write || (!w.valid[l.sub] && !l.full)));
        if (!write) e.op = w.dirty[l.sub] && !w.valid[l.sub] ? `GK_FE_POISON_READ : `GK_FE_READ_FILL;
        else if (w.valid[l.sub]) e.op = `GK_FE_WRITE_HIT;
        else if (l.full) e.op = `GK_FE_WRITE_FULL;
        else e.op = w.dirty[l.sub] ? `GK_FE_WRITE_HIT : `GK_FE_WRITE_FILL;
      end
    end else if (m_flag[row]) begin
      // Subsector or sector miss in a poisoned set: nothing is allocated
      around = 1'b1;
      if (fe_ok && (wait_ok || !(ordered || write))) begin
        e.kind = `GK_DEC_DISPATCH;
        e.waits = ordered || write;
        e.op   = write ? FE_WRITE_AROUND : `GK_FE_POISON_READ;
        e.way  = victim >= 0 ? victim : 0;
      end
    end else if (!hint_nt && (stale || victim_busy || way_locked)) begin
      // The sequential victim is busy, locked or unsure: wait, never place
      // elsewhere
      waits = 1'b1;
      e.reason = (victim_record && !stale) ? `GK_RPL_INFLIGHT : `GK_RPL_RESOURCE;
      if (victim_busy) victim_wait_count++;
      if (way_locked) lock_block_count++;
      if (stale) stale_wait_count++;
    end else if (hint_nt || victim < 0) begin
      if (wait_ok && !hint_nt) no_candidate_count++;
      if (wait_ok) begin
        e.kind    = `GK_DEC_DISPATCH;
        e.waits   = 1'b1;
        e.op      = !write ? `GK_FE_NT_READ_FILL : l.full ? `GK_FE_NT_WRITE_FULL : `GK_FE_NT_WRITE_FILL;
        e.way     = victim >= 0 ? victim : 0;
        h.nt_fill = 1'b1;
        h.claim_final = '0;
      end
    end else if (!fe_ok || nt_recent_sector ||
                 (!wait_ok && (ordered || !(write && l.full) || |seq[victim].dirty))) begin
      e.reason = `GK_RPL_RESOURCE;
    end else if (!h.asked || !approve(m_occ, l.part, present(seq[victim]), int'(seq[victim].part))) begin
      e.reason = `GK_RPL_CAPACITY;
      h.early_touch = 1'b1;
      h.early_way = victim;
    end else begin
      e.kind  = `GK_DEC_DISPATCH;
      e.way   = victim;
      e.op    = !write ? `GK_FE_READ_FILL : l.full ? `GK_FE_WRITE_FULL : `GK_FE_WRITE_FILL;
      e.waits = ordered || !(write && l.full) || |seq[victim].dirty;
      install = 1'b1;
    end

    // Lock update. The holder keeps the lock while it replays and still
    // wants a way of the main array, and follows its victim. Its last
    // decision hands the lock to the next waiter after it in entry order.
    main_miss = !chain && !nt_recent && hit < 0 && !m_flag[row] && !hint_nt;
    keeps = (e.kind == `GK_DEC_REPLAY) && (chain || (main_miss && (victim >= 0 || stale)));
    if (holder5) begin
      if (!keeps) begin
        int next = -1;
        for (int step = 1; step <= (1 << ENTRY_W) && next < 0; step++)
          if (m_waiter[(m_lock.entry + step) % (1 << ENTRY_W)])
            next = (m_lock.entry + step) % (1 << ENTRY_W);
        if (next >= 0) begin
          m_lock.entry = next;
          m_waiter[next] = 1'b0;
          lock_handoff_count++;
        end else begin
          m_lock.valid = 1'b0;
        end
      end else if (main_miss && victim >= 0 && !stale) begin
        m_lock.way = victim;
        m_lock.row = row;
      end
    end else begin
      if (!keeps) m_waiter[l.entry] = 1'b0;
      if (waits && !m_lock.valid) begin
        m_lock = '{valid: 1'b1, row: row, way: victim >= 0 ? victim : plru_choose(view_plru, '0),
                   entry: l.entry};
        lock_taken_count++;
      end else if (waits) begin
        m_waiter[l.entry] = 1'b1;
      end
    end

    // Apply the decision to the model. A lookup that chains or replays
    // leaves no claim behind it.
    acted = (e.kind == `GK_DEC_STREAM) || (e.kind == `GK_DEC_DISPATCH);
    if (!acted) h.claim_final = '0;
    h.kind = e.kind;
    h.old_plru = m_plru[row];
    if (acted && !around && (hit >= 0 || install)) begin
      int way = hit >= 0 ? hit : victim;
      old = seq[way];
      now = old;
      if (install) begin
        now = '0;
        now.tag  = l.tag;
        now.part = 4'(l.part);
        if (present(old)) begin
          e.evict       = 1'b1;
          e.evict_part  = int'(old.part);
          e.evict_vsubs = $countones(old.valid);
          e.wb_valid    = |old.dirty;
          e.wb_mask     = old.dirty;
          e.wb_poison   = old.dirty & ~old.valid;
          e.wb_sector   = {old.tag, set_of(row)};
          m_hint_prev[hint_index({old.tag, set_of(row)}, int'(old.part))] =
              m_hint[hint_index({old.tag, set_of(row)}, int'(old.part))];
          m_hint_cyc[hint_index({old.tag, set_of(row)}, int'(old.part))] = n;
          m_hint[hint_index({old.tag, set_of(row)}, int'(old.part))] = !old.reuse;
          m_occ[int'(old.part)]--;
          h.victim_present = 1'b1;
          h.victim_part    = int'(old.part);
        end
        m_occ[l.part]++;
        h.granted = 1'b1;
      end
      if (e.op inside {`GK_FE_READ_FILL, `GK_FE_WRITE_FILL, `GK_FE_WRITE_FULL} &&
          e.kind == `GK_DEC_DISPATCH) begin
        e.vsub_inc = !now.valid[l.sub];
        e.vsub_part = int'(now.part);
        now.valid[l.sub] = 1'b1;
      end
      if (write && e.kind == `GK_DEC_DISPATCH) now.dirty[l.sub] = 1'b1;
      if (hit >= 0 && old.valid[l.sub]) now.reuse = 1'b1;
      if (now != old) begin
        h.changed = 1'b1;
        h.way     = way;
        h.old_way = old;
        m_ways[row][way] = now;
      end
      // A subsector miss makes no pseudo-LRU access
      if (install || old.valid[l.sub] || old.dirty[l.sub]) begin
        h.plru_changed = 1'b1;
        h.early_touch = 1'b1;
        h.early_way = way;
        m_plru[row] = plru_touch(m_plru[row], way);
      end
    end
    h.waits = (e.kind == `GK_DEC_DISPATCH) && e.waits;
    h.wb_valid = e.wb_valid;
    h.wb_sector = e.wb_sector;
    if (h.waits && ordered && e.op inside {`GK_FE_WRITE_HIT, `GK_FE_WRITE_FULL, `GK_FE_POISON_READ} &&
        !e.wb_valid)
      ordered_count++;
    if (e.kind == `GK_DEC_REPLAY && e.reason == `GK_RPL_RESOURCE && fe_ok && !wait_ok)
      wait_block_count++;
    history.push_back(h);
    if (history.size() > 16) void'(history.pop_front());
    return e;
  endfunction

  // ==========================================================================
  // Checks at the decision
  // ==========================================================================
  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, what);
  endtask

  task automatic check_decision(lookup_t l, int n);
    expect_t e;
    e = model_lookup(l, n);
    decisions++;
    kind_count[e.kind]++;
    if (e.kind == `GK_DEC_REPLAY) reason_count[e.reason]++;
    foreach (history[i]) begin
      automatic int d = l.issue - history[i].issue;
      if (history[i].row == l.row && d >= 1 && d <= 8) distance_count[d]++;
    end
    if (dec_entry != ENTRY_W'(l.entry)) fail($sformatf("entry %0d, expected %0d", dec_entry, l.entry));
    if (dec_kind != e.kind || (e.kind == `GK_DEC_REPLAY && dec_reason != e.reason)) begin
      fail($sformatf("row %0d tag %0h sub %0d op %0d: decision %0d/%0d, expected %0d/%0d",
                     l.row, l.tag, l.sub, l.op, dec_kind, dec_reason, e.kind, e.reason));
      return;
    end
    if (e.kind == `GK_DEC_STREAM) begin
      if (!nr_valid || nr_way != WAY_W'(e.way) || nr_set != set_of(l.row) || nr_sub != 4'(l.sub) ||
          nr_beat_first != 2'(l.first) || nr_beat_last != 2'(l.last) || nr_port != 2'(l.port) ||
          nr_tag != 7'(l.ptag))
        fail($sformatf("near read fields: way %0d, expected %0d", nr_way, e.way));
      nr_spend.push_back(n - 1);
      nr_due.push_back(n + 1 + $urandom_range(nr_delay_max));
    end
    if (e.kind == `GK_DEC_DISPATCH) begin
      if (!fe_valid || fe_op != e.op || fe_ssaddr != ssaddr_of(l) || fe_part != 4'(l.part) ||
          fe_tag != 7'(l.ptag) || fe_port != 2'(l.port) || fe_entry != ENTRY_W'(l.entry))
        fail($sformatf("fill fields: op %0d, expected %0d", fe_op, e.op));
      if (e.op != `GK_FE_POISON_READ && e.op != FE_WRITE_AROUND && !e.op[`GK_FE_NT_BIT] &&
          fe_way != WAY_W'(e.way))
        fail($sformatf("fill way %0d, expected %0d", fe_way, e.way));
      if (fe_wb_valid != e.wb_valid ||
          (e.wb_valid && (fe_wb_mask != e.wb_mask || fe_wb_poison != e.wb_poison ||
                          fe_wb_sector != e.wb_sector || fe_wb_part != 4'(l.part))))
        fail($sformatf("write-back: valid %0d mask %h, expected %0d mask %h",
                       fe_wb_valid, fe_wb_mask, e.wb_valid, e.wb_mask));
      if (fe_wait != e.waits) fail($sformatf("wait class %0d, expected %0d", fe_wait, e.waits));
      fe_spend.push_back(n - 1);
      if (e.waits) wait_spend.push_back(n - 1);
      queued.push_back('{due: n + 1 + $urandom_range(fe_delay_max), waits: e.waits,
                         sector: {l.tag, set_of(l.row)}, wb_valid: e.wb_valid,
                         wb_sector: e.wb_sector, pushed: n, left: -1});
    end
    if (mon_valid != (e.kind == `GK_DEC_STREAM || e.kind == `GK_DEC_DISPATCH))
      fail("monitor valid");
    if (mon_valid && (mon_hit != e.hit || mon_miss == e.hit || mon_part != 4'(l.part) ||
                      mon_vsub_inc != e.vsub_inc || mon_evict != e.evict ||
                      (e.vsub_inc && mon_vsub_inc_part != 4'(e.vsub_part)) ||
                      (e.evict && (mon_evict_part != 4'(e.evict_part) ||
                                   mon_evict_vsubs != 5'(e.evict_vsubs)))))
      fail($sformatf("monitor: hit %0d vsub %0d evict %0d, expected %0d %0d %0d",
                     mon_hit, mon_vsub_inc, mon_evict, e.hit, e.vsub_inc, e.evict));
  endtask

  // ==========================================================================
  // Error events
  // ==========================================================================
  typedef struct {
    int kind;
    int set;
    int way;
  } err_t;

  err_t err_seen[$];
  int   drops_seen[$];

  // ==========================================================================
  // Per-cycle stand-ins and monitors
  // ==========================================================================
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      lk_valid        <= 1'b0;
      nr_credit       <= 1'b0;
      fe_credit       <= 1'b0;
      fe_wait_credit  <= 1'b0;
      fsrch_sector_held <= 1'b0;
      srch_chain      <= 1'b0;
      fsrch_busy_ways <= '0;
      fsrch_busy_sub  <= '0;
      fsrch_wait_ways <= '0;
      for (int p = 0; p < NUM_PART; p++) tb_occ[p] <= 0;
    end else begin
      // Lookup handshake
      if (lk_valid && lk_ready) begin
        automatic lookup_t l = waiting.pop_front();
        l.issue = cyc;
        last_issue = cyc;
        chain_answer[l.entry] = l.chain;
        in_flight.push_back(l);
      end
      if (!lk_ready && !init_busy) lk_ready_low++;
      if (u_bank.u_front.t3_valid_reg && u_bank.u_front.queue_hit) seen_queue_forward++;
      if (u_bank.t5_valid_reg && u_bank.u_resolve.t5_snoop) seen_t5_forward++;
      if (u_bank.u_compare.t4_valid_reg && u_bank.u_compare.t4_snoop) seen_t4_forward++;
      if (u_bank.t5_valid_reg && u_bank.u_resolve.t5_way_changed) seen_recheck++;
      if (u_bank.u_front.queue_need > 5'd8) queue_full_seen++;
      // A row pushed by T5 in the cycle that a lookup of its set reads the
      // queue, and one queued row read in two cycles running
      if (u_bank.u_front.push_valid && u_bank.u_front.t2_valid_reg &&
          u_bank.u_front.push_row == u_bank.u_front.t2_row)
        push_find_seen++;
      if (u_bank.u_front.u_queue.find_read) begin
        if (int'(u_bank.u_front.u_queue.find_index) == last_find_index) find_again_seen++;
        last_find_index = int'(u_bank.u_front.u_queue.find_index);
      end else begin
        last_find_index = -1;
      end
      if (u_bank.u_compare.t3_valid && u_bank.u_compare.t3_snoop) t3_patch_seen++;
      // The hint slice written and probed at one entry in one cycle, and one
      // entry probed in two cycles running
      if (u_bank.u_front.u_hint.u_table.re) begin
        if (u_bank.u_front.u_hint.u_table.we &&
            u_bank.u_front.u_hint.u_table.waddr == u_bank.u_front.u_hint.u_table.raddr)
          hint_write_probe_seen++;
        if (int'(u_bank.u_front.u_hint.u_table.raddr) == last_probe_index) hint_probe_again_seen++;
        last_probe_index = int'(u_bank.u_front.u_hint.u_table.raddr);
      end else begin
        last_probe_index = -1;
      end
      if (u_bank.t5_valid_reg && u_bank.u_resolve.t5_snoop_lost) lost_block_seen++;

      // Searches, answered next cycle from a register
      srch_chain <= srch_valid && chain_answer[srch_entry];
      fsrch_busy_ways <= fsrch_valid ? live_ways(int'(fsrch_set) >> 2, cyc) : '0;
      fsrch_busy_sub <= fsrch_valid ? live_subs(int'(fsrch_set) >> 2, int'(fsrch_sub), cyc) : '0;
      fsrch_wait_ways <= fsrch_valid ? wait_ways(int'(fsrch_set) >> 2, cyc) : '0;
      fsrch_sector_held <= fsrch_valid && queue_holds(fsrch_sector, cyc);

      // A dispatch outside the wait class names no sector of a waiting entry
      if (fe_valid && !fe_wait && queue_holds(fe_ssaddr[`GK_SUB_W+:36], cyc))
        fail($sformatf("dispatch outside the wait class names queued sector %h", fe_ssaddr[`GK_SUB_W+:36]));

      // Decisions
      if (dec_valid) begin
        automatic lookup_t l;
        if (in_flight.size() == 0) begin
          fail("decision with no lookup");
        end else begin
          l = in_flight.pop_front();
          if (cyc - l.issue != 5) fail($sformatf("decision after %0d cycles", cyc - l.issue));
          // replay_free and auto_replay are never set together
          if (replay_free && dec_kind == `GK_DEC_REPLAY) begin
            free_replay_count++;
            l.gap = replay_gap;
            waiting.push_back(l);
          end else begin
            check_decision(l, cyc);
          end
          if (auto_replay && dec_kind == `GK_DEC_REPLAY) begin
            if (!wait_seen[l.entry]) begin
              wait_seen[l.entry]  = 1'b1;
              wait_first[l.entry] = cyc;
              wait_turns[l.entry] = lock_taken_count + lock_handoff_count;
            end
            l.gap = replay_gap;
            waiting.push_back(l);
          end else if (auto_replay) begin
            wait_done[l.entry] = cyc;
            wait_turns_done[l.entry] = lock_taken_count + lock_handoff_count;
          end
        end
      end else if (nr_valid || fe_valid || mon_valid) begin
        fail("dispatch without a decision");
      end

      // Records from dispatches, visible the next cycle
      if (fe_valid) begin
        automatic record_t r;
        automatic logic near_op = !(fe_op inside {`GK_FE_POISON_READ, FE_WRITE_AROUND}) &&
            !fe_op[`GK_FE_NT_BIT];
        r.row    = int'(fe_ssaddr[4+:SET_W]) >> 2;
        r.way    = int'(fe_way);
        r.mask   = (near_op ? (16'h1 << fe_ssaddr[3:0]) : 16'h0) | (fe_wb_valid ? fe_wb_mask : 16'h0);
        r.create = cyc + 1;
        r.issue  = r.create;
        if (fe_op inside {`GK_FE_READ_FILL, `GK_FE_WRITE_FILL} && fill_wait_max > 0)
          r.issue = r.create + $urandom_range(fill_wait_max, fill_wait_min);
        r.finish = r.issue + $urandom_range(record_life_max, record_life_min);
        if (near_op || fe_wb_valid) records.push_back(r);
      end
      while (records.size() > 0 && records[0].finish < cyc - 64) void'(records.pop_front());

      // Credit returns, one pulse per cycle
      nr_credit <= 1'b0;
      fe_credit <= 1'b0;
      fe_wait_credit <= 1'b0;
      nr_due.sort();
      if (nr_due.size() > 0 && nr_due[0] <= cyc + 1) begin
        void'(nr_due.pop_front());
        nr_credit <= 1'b1;
        nr_return.push_back(cyc + 1);
      end
      begin
        automatic int first = -1;
        foreach (queued[i])
          if (queued[i].left < 0 && (first < 0 || queued[i].due < queued[first].due)) first = i;
        if (first >= 0 && queued[first].due <= cyc + 1) begin
          queued[first].left = cyc + 1;
          fe_credit <= 1'b1;
          fe_return.push_back(cyc + 1);
          if (queued[first].waits) begin
            fe_wait_credit <= 1'b1;
            wait_return.push_back(cyc + 1);
          end
        end
      end
      while (queued.size() > 0 && queued[0].left >= 0 && queued[0].left < cyc - 64)
        void'(queued.pop_front());

      // Capacity stand-in
      begin
        automatic int next_occ[NUM_PART];
        next_occ = tb_occ;
        if (cap_charge_valid) begin
          next_occ[int'(cap_charge_part)]++;
          if (cap_charge_victim_valid) next_occ[int'(cap_charge_victim_part)]--;
        end
        if (cap_drop_valid) begin
          next_occ[int'(cap_drop_part)]--;
          drops_seen.push_back(int'(cap_drop_part));
        end
        tb_occ <= next_occ;
      end

      // ECC reports
      if (err_valid) err_seen.push_back('{int'(err_kind), int'(err_set), int'(err_way)});

      // Next lookup, no earlier than its gap after the last handshake
      lk_valid <= 1'b0;
      if (waiting.size() > 0 && (cyc + 1) - last_issue >= waiting[0].gap) begin
        automatic lookup_t l = waiting[0];
        lk_valid      <= 1'b1;
        lk_entry      <= ENTRY_W'(l.entry);
        lk_op         <= l.op;
        lk_head       <= l.head;
        lk_ssaddr     <= ssaddr_of(l);
        lk_part       <= 4'(l.part);
        lk_port       <= 2'(l.port);
        lk_tag        <= 7'(l.ptag);
        lk_beat_first <= 2'(l.first);
        lk_beat_last  <= 2'(l.last);
        lk_full       <= l.full;
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic lookup_t make(logic [2:0] op, int row, logic [TAG_W-1:0] tag, int sub,
                                   int part, int gap);
    lookup_t l;
    l.entry = next_entry;
    next_entry = (next_entry + 1) % (1 << ENTRY_W);
    l.op    = op;
    l.head  = 1'b1;
    l.row   = row;
    l.tag   = tag;
    l.sub   = sub;
    l.part  = part;
    l.port  = $urandom_range(3);
    l.ptag  = $urandom_range(127);
    l.first = $urandom_range(3);
    l.last  = l.first + $urandom_range(3 - l.first);
    l.full  = (op == `GK_OP_WRITE) && ($urandom_range(3) == 0);
    l.chain = 1'b0;
    l.gap   = gap;
    l.issue = -1;
    return l;
  endfunction

  // Everything behind the bank restarts with it
  task automatic model_reset();
    waiting.delete();
    in_flight.delete();
    history.delete();
    records.delete();
    nr_spend.delete();
    fe_spend.delete();
    wait_spend.delete();
    nr_return.delete();
    fe_return.delete();
    wait_return.delete();
    nr_due.delete();
    queued.delete();
    last_issue = -100;
    m_lock = '{default: 0};
    foreach (m_waiter[i]) m_waiter[i] = 1'b0;
    for (int i = 0; i < 1024; i++) begin
      m_hint[i] = 1'b0;
      m_hint_prev[i] = 1'b0;
      m_hint_cyc[i] = -100;
    end
    for (int r = 0; r < ROWS; r++) begin
      m_plru[r] = '0;
      m_flag[r] = 1'b0;
      for (int w = 0; w < WAYS; w++) m_ways[r][w] = '0;
    end
    for (int p = 0; p < NUM_PART; p++) m_occ[p] = 0;
  endtask

  task automatic issue(lookup_t l);
    waiting.push_back(l);
  endtask

  task automatic drain();
    int guard = 0;
    while ((waiting.size() > 0 || in_flight.size() > 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail("lookups never finished");
    repeat (40) @(posedge clk);
  endtask

  // Row and pseudo-LRU contents against the model, once the queue is empty
  task automatic compare_arrays(string name);
    int bad = 0;
    repeat (20) @(posedge clk);
    if (u_bank.u_front.queue_count != 0) fail($sformatf("%s: row queue not empty when idle", name));
    for (int r = 0; r < ROWS; r++) begin
      logic [RAW_W-1:0] raw = u_bank.u_front.u_row_ram.g_flop.mem[r];
      for (int w = 0; w < WAYS; w++) begin
        way_t m = m_ways[r][w];
        logic [ID_W-1:0] id = raw[w*CODE_W+:ID_W];
        logic id_present = raw[w*CODE_W+ID_W];
        logic [ST_W-1:0] st = raw[w*CODE_W+ST_AT+:ST_W];
        logic [3:0] part_copy = raw[w*CODE_W+ST_AT+ST_W+:4];
        if (st != {m.reuse, m.dirty, m.valid} || id_present != present(m) ||
            (present(m) && (id != {m.part, m.tag} || part_copy != m.part))) begin
          bad++;
          if (bad < 4)
            $display("  row %0d way %0d: state %h id %h, model %h %h", r, w, st, id,
                     {m.reuse, m.dirty, m.valid}, {m.part, m.tag});
        end
      end
      if (raw[FLAG_AT] != m_flag[r]) begin
        bad++;
        $display("  row %0d poison flag %0d, model %0d", r, raw[FLAG_AT], m_flag[r]);
      end
      if (u_bank.u_front.u_plru_ram.g_flop.mem[r] != m_plru[r]) begin
        bad++;
        $display("  row %0d pseudo-LRU %h, model %h", r, u_bank.u_front.u_plru_ram.g_flop.mem[r], m_plru[r]);
      end
    end
    for (int i = 0; i < 1024; i++) begin
      if (u_bank.u_front.u_hint.u_table.g_flop.mem[i] != m_hint[i]) begin
        bad++;
        if (bad < 6) $display("  hint %0d: %0d, model %0d", i, u_bank.u_front.u_hint.u_table.g_flop.mem[i], m_hint[i]);
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d array entries differ from the model", name, bad));
    compare_occupancy(name);
  endtask

  // Charges and drops seen against the valid ways that the rows assign to
  // each partition
  task automatic compare_occupancy(string name);
    int rows_occ[NUM_PART];
    foreach (rows_occ[p]) rows_occ[p] = 0;
    for (int r = 0; r < ROWS; r++) begin
      logic [RAW_W-1:0] raw = u_bank.u_front.u_row_ram.g_flop.mem[r];
      for (int w = 0; w < WAYS; w++)
        if (|raw[w*CODE_W+ST_AT+:2*SUBS]) rows_occ[int'(raw[w*CODE_W+TAG_W+:4])]++;
    end
    foreach (rows_occ[p])
      if (rows_occ[p] != tb_occ[p] || tb_occ[p] < 0)
        fail($sformatf("%s: partition %0d occupancy %0d from charges and drops, %0d in the rows",
                       name, p, tb_occ[p], rows_occ[p]));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tag_tests.svh"

endmodule

// ============================================================================
// tb_gk_tracker.sv : tracker unit testbench with scripted bank decisions
// ============================================================================
`timescale 1ns / 1ps
`include "gk_defs.vh"

module tb_gk_tracker;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  parameter int NUM_SP = 4;
  parameter int NUM_PART = 4;
  parameter int ENTRIES = 16;
  parameter int ENTRY_W = 4;
  parameter int SET_W = 13;
  localparam int BANKS = `GK_BANKS;

  localparam int SSADDR_W = `GK_SSADDR_W;
  localparam int SECTOR_W = `GK_SECTOR_W;
  localparam int PART_W = `GK_PART_W;
  localparam int TAG_W = `GK_PORT_TAG_W;
  localparam int BEAT_W = `GK_BEAT_W;
  localparam int RES_W = `GK_RESERVE_W;
  localparam int DEC_W = `GK_DEC_W;
  localparam int RPL_W = `GK_RPL_W;
  localparam int TAGS = `GK_PORT_TAGS;
  localparam int STAGES = 6;
  localparam int BOUND = 3 * NUM_SP + 1;

  // A lookup refused for a record that is released while it is still in
  // the tag pipeline must be looked up again within 16 cycles of the
  // release. The path from a release in its T3 cycle to the new T1 is
  // about eight cycles, and the bound stays far below the 255-cycle
  // in-flight timeout that a lost release would cost.
  localparam int INFLIGHT_RETRY_BOUND = 16;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_busy = 1'b1;
  always #5 clk = ~clk;

  logic [ NUM_PART*RES_W-1:0] cfg_reserve = '0;
  logic [NUM_SP*NUM_PART-1:0] sp_want = '0;
  logic [         NUM_SP-1:0] sp_load_valid;
  logic [  NUM_SP*PART_W-1:0] sp_load_part;
  logic [NUM_SP*NUM_PART-1:0] sp_port_ok;

  logic [         NUM_SP-1:0] sp_req_valid = '0;
  logic [         NUM_SP-1:0] sp_req_ready;
  logic [         NUM_SP-1:0] sp_req_write = '0;
  logic [NUM_SP*SSADDR_W-1:0] sp_req_ssaddr = '0;
  logic [  NUM_SP*PART_W-1:0] sp_req_part = '0;
  logic [   NUM_SP*TAG_W-1:0] sp_req_tag = '0;
  logic [  NUM_SP*BEAT_W-1:0] sp_req_beat_first = '0;
  logic [  NUM_SP*BEAT_W-1:0] sp_req_beat_last = '0;
  logic [         NUM_SP-1:0] sp_req_full = '0;

  logic [          BANKS-1:0] lk_valid;
  logic [          BANKS-1:0] lk_ready = '0;
  logic [  BANKS*ENTRY_W-1:0] lk_entry;
  logic [ BANKS*`GK_OP_W-1:0] lk_op;
  logic [          BANKS-1:0] lk_head;
  logic [ BANKS*SSADDR_W-1:0] lk_ssaddr;
  logic [   BANKS*PART_W-1:0] lk_part;
  logic [        BANKS*2-1:0] lk_port;
  logic [    BANKS*TAG_W-1:0] lk_tag;
  logic [   BANKS*BEAT_W-1:0] lk_beat_first;
  logic [   BANKS*BEAT_W-1:0] lk_beat_last;
  logic [          BANKS-1:0] lk_full;

  logic [          BANKS-1:0] srch_valid = '0;
  logic [  BANKS*ENTRY_W-1:0] srch_entry = '0;
  logic [ BANKS*SECTOR_W-1:0] srch_sector = '0;
  logic [          BANKS-1:0] srch_chain;

  logic [          BANKS-1:0] dec_valid = '0;
  logic [  BANKS*ENTRY_W-1:0] dec_entry = '0;
  logic [    BANKS*DEC_W-1:0] dec_kind = '0;
  logic [    BANKS*RPL_W-1:0] dec_reason = '0;
  logic [ BANKS*SSADDR_W-1:0] dec_ssaddr = '0;
  logic [   BANKS*PART_W-1:0] dec_part = '0;

  logic                       done_valid = 1'b0;
  logic [        ENTRY_W-1:0] done_entry = '0;
  logic                       rel_valid = 1'b0;
  logic [          SET_W-1:0] rel_set = '0;
  logic                       idle;

  gk_tracker #(
      .NUM_SP  (NUM_SP),
      .NUM_PART(NUM_PART),
      .ENTRIES (ENTRIES),
      .ENTRY_W (ENTRY_W),
      .SET_W   (SET_W),
      .BANKS   (BANKS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_busy        (init_busy),
      .cfg_reserve      (cfg_reserve),
      .sp_want          (sp_want),
      .sp_load_valid    (sp_load_valid),
      .sp_load_part     (sp_load_part),
      .sp_port_ok       (sp_port_ok),
      .sp_req_valid     (sp_req_valid),
      .sp_req_ready     (sp_req_ready),
      .sp_req_write     (sp_req_write),
      .sp_req_ssaddr    (sp_req_ssaddr),
      .sp_req_part      (sp_req_part),
      .sp_req_tag       (sp_req_tag),
      .sp_req_beat_first(sp_req_beat_first),
      .sp_req_beat_last (sp_req_beat_last),
      .sp_req_full      (sp_req_full),
      .lk_valid         (lk_valid),
      .lk_ready         (lk_ready),
      .lk_entry         (lk_entry),
      .lk_op            (lk_op),
      .lk_head          (lk_head),
      .lk_ssaddr        (lk_ssaddr),
      .lk_part          (lk_part),
      .lk_port          (lk_port),
      .lk_tag           (lk_tag),
      .lk_beat_first    (lk_beat_first),
      .lk_beat_last     (lk_beat_last),
      .lk_full          (lk_full),
      .srch_valid       (srch_valid),
      .srch_entry       (srch_entry),
      .srch_sector      (srch_sector),
      .srch_chain       (srch_chain),
      .dec_valid        (dec_valid),
      .dec_entry        (dec_entry),
      .dec_kind         (dec_kind),
      .dec_reason       (dec_reason),
      .dec_ssaddr       (dec_ssaddr),
      .dec_part         (dec_part),
      .done_valid       (done_valid),
      .done_entry       (done_entry),
      .rel_valid        (rel_valid),
      .rel_set          (rel_set),
      .part_held        (),
      .idle             (idle)
  );

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return below(100) < percent;
  endfunction

  // ==========================================================================
  // Test knobs
  // ==========================================================================
  int unsigned lk_ready_pct = 100;
  int unsigned present_pct = 100;
  int unsigned hit_pct = 50;
  int unsigned refuse_pct = 0;
  int unsigned inflight_pct = 0;
  int unsigned rel_lost_pct = 0;
  int unsigned rel_noise_pct = 0;
  int unsigned done_delay_max = 20;
  bit          allow_withdraw = 1'b1;

  // ==========================================================================
  // Requests and the independent expectation model
  // ==========================================================================
  localparam int R_NEW = 0;
  localparam int R_CHAINED = 1;
  localparam int R_HEAD = 2;
  localparam int R_FINAL = 3;

  typedef struct {
    int                  port;
    int                  part;
    bit                  write;
    bit                  hit;
    logic [SSADDR_W-1:0] ssaddr;
    int                  tag;
    int                  entry;
    int                  status;
    bit                  accepted;
    bit                  decided;
    bit                  in_lookup;
    bit                  retired;
    int                  accept_cycle;
    int                  load_cycle;
    int                  ready_cycle;
    bit                  replay_fifo;
    int                  replay_cycle;
    bit                  wait_rel;
    int                  rel_offset;
    int                  rel_cycle;
    int                  refusals[$];
  } request_t;

  request_t req                  [       $];
  int       port_queue           [  NUM_SP]                 [NUM_PART] [$];
  int       port_current         [  NUM_SP];
  int       port_last_part       [  NUM_SP];
  bit       tag_busy             [  NUM_SP]                 [    TAGS];
  int       by_tag               [  NUM_SP]                 [    TAGS];

  // chain of each sector, oldest first, and the T5 order of every request
  int       chain                [logic      [SECTOR_W-1:0]][       $];
  int       t5_order             [logic      [SECTOR_W-1:0]][       $];
  int       replay_order         [   BANKS]                 [       $];

  int       held                 [NUM_PART];
  int       entry_owner          [ ENTRIES];
  int       waiting_rel          [       $];
  int       recent_rel           [       $];
  int       recent_rel_cycle     [       $];
  int       outstanding = 0;
  int       cycle = 0;
  int       errors = 0;
  int       finals = 0;
  int       stat_chain = 0;
  int       stat_replay = 0;
  int       stat_woken = 0;
  int       stat_timeout = 0;
  int       stat_withdraw = 0;
  int       stat_loaded = 0;
  int       stat_refused = 0;
  int       stat_reissued = 0;
  int       max_wait = 0;
  int       retry_checks = 0;
  int       max_retry_late = 0;
  int       waited               [  NUM_SP];
  int       commit_cycle = -1000;
  int       over_released = 0;
  int       max_commit_wait = 0;
  int       room_seen            [NUM_PART];

  function automatic logic [SECTOR_W-1:0] sector_of(input logic [SSADDR_W-1:0] ssaddr);
    return ssaddr[SSADDR_W-1:`GK_SUB_W];
  endfunction

  function automatic int bank_of(input logic [SSADDR_W-1:0] ssaddr);
    return int'(ssaddr[`GK_SUB_W+:2]);
  endfunction

  function automatic int set_of(input logic [SSADDR_W-1:0] ssaddr);
    return int'(ssaddr[`GK_SUB_W+:SET_W]);
  endfunction

  // Beats and full flag of a piece, derived from its number
  function automatic logic [BEAT_W-1:0] first_beat(input int id);
    return BEAT_W'(id % 4);
  endfunction

  function automatic logic [BEAT_W-1:0] last_beat(input int id);
    return BEAT_W'(3 - (id / 4) % (4 - id % 4));
  endfunction

  function automatic logic full_of(input int id);
    return req[id].write && (id % 3 == 0);
  endfunction

  function automatic int reserve_of(input int part);
    return int'(cfg_reserve[part*RES_W+:RES_W]);
  endfunction

  task automatic fail(input string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic int add_request(input int port, input int part, input bit write,
                                     input logic [SSADDR_W-1:0] ssaddr, input bit hit);
    request_t r;
    r.port         = port;
    r.part         = part;
    r.write        = write;
    r.hit          = hit;
    r.ssaddr       = ssaddr;
    r.tag          = -1;
    r.entry        = -1;
    r.status       = R_NEW;
    r.accepted     = 1'b0;
    r.decided      = 1'b0;
    r.in_lookup    = 1'b0;
    r.retired      = 1'b0;
    r.accept_cycle = 0;
    r.load_cycle   = 0;
    r.ready_cycle  = 0;
    r.replay_fifo  = 1'b0;
    r.replay_cycle = 0;
    r.wait_rel     = 1'b0;
    r.rel_offset   = -1;
    r.rel_cycle    = -1;
    req.push_back(r);
    outstanding++;
    port_queue[port][part].push_back(req.size() - 1);
    return req.size() - 1;
  endfunction

  function automatic int held_total();
    int sum = 0;
    for (int p = 0; p < NUM_PART; p++) sum += held[p];
    return sum;
  endfunction

  function automatic int shared_free();
    int sum = 0;
    int pool = ENTRIES;
    for (int p = 0; p < NUM_PART; p++) begin
      sum += (held[p] > reserve_of(p)) ? held[p] : reserve_of(p);
    end
    return pool - sum;
  endfunction

  function automatic bit pool_allows(input int part);
    return (held[part] < reserve_of(part)) || (shared_free() > 0);
  endfunction

  // ==========================================================================
  // Slave port stand-in
  // ==========================================================================
  // Each port keeps one queue per partition and picks a candidate from a
  // partition whose token it holds. The candidate is loaded in the next
  // cycle if the token is still held and nothing is presented, and it is
  // presented from the cycle after its load until it is taken. A candidate
  // whose token was taken back returns to its queue.
  int cand_id  [NUM_SP];
  int cand_part[NUM_SP];

  always_comb begin
    for (int sp = 0; sp < NUM_SP; sp++) begin
      sp_load_valid[sp] = running && cand_id[sp] >= 0 && port_current[sp] < 0 &&
                          sp_port_ok[sp*NUM_PART+cand_part[sp]];
      sp_load_part[sp*PART_W+:PART_W] = PART_W'(cand_part[sp]);
    end
  end

  task automatic drive_ports();
    logic [         NUM_SP-1:0] valid_v = '0;
    logic [         NUM_SP-1:0] write_v = '0;
    logic [NUM_SP*SSADDR_W-1:0] ssaddr_v = '0;
    logic [  NUM_SP*PART_W-1:0] part_v = '0;
    logic [   NUM_SP*TAG_W-1:0] tag_v = '0;
    logic [  NUM_SP*BEAT_W-1:0] first_v = '0;
    logic [  NUM_SP*BEAT_W-1:0] last_v = '0;
    logic [         NUM_SP-1:0] full_v = '0;
    logic [NUM_SP*NUM_PART-1:0] want_v = '0;
    for (int sp = 0; sp < NUM_SP; sp++) begin
      int id = port_current[sp];
      if (cand_id[sp] >= 0 && sp_load_valid[sp]) begin
        id                 = cand_id[sp];
        port_current[sp]   = id;
        req[id].load_cycle = cycle;
        cand_id[sp]        = -1;
        stat_loaded++;
      end else if (cand_id[sp] >= 0 && !sp_port_ok[sp*NUM_PART+cand_part[sp]]) begin
        port_queue[sp][cand_part[sp]].push_front(cand_id[sp]);
        tag_busy[sp][req[cand_id[sp]].tag] = 1'b0;
        cand_id[sp] = -1;
        stat_withdraw++;
      end
      if (cand_id[sp] < 0 && !init_busy && chance(present_pct)) begin
        for (int step = 1; step <= NUM_PART && cand_id[sp] < 0; step++) begin
          int p = (port_last_part[sp] + step) % NUM_PART;
          if (port_queue[sp][p].size() != 0 && sp_port_ok[sp*NUM_PART+p]) begin
            int tag = -1;
            for (int t = 0; t < TAGS && tag < 0; t++) if (!tag_busy[sp][t]) tag = t;
            if (tag >= 0) begin
              cand_id[sp]          = port_queue[sp][p].pop_front();
              cand_part[sp]        = p;
              req[cand_id[sp]].tag = tag;
              tag_busy[sp][tag]    = 1'b1;
              port_last_part[sp]   = p;
            end
          end
        end
      end
      for (int p = 0; p < NUM_PART; p++)
      want_v[sp*NUM_PART+p] = !init_busy &&
                                (port_queue[sp][p].size() != 0 || (cand_id[sp] >= 0 && cand_part[sp] == p));
      if (id >= 0) begin
        valid_v[sp]                     = 1'b1;
        write_v[sp]                     = req[id].write;
        ssaddr_v[sp*SSADDR_W+:SSADDR_W] = req[id].ssaddr;
        part_v[sp*PART_W+:PART_W]       = PART_W'(req[id].part);
        tag_v[sp*TAG_W+:TAG_W]          = TAG_W'(req[id].tag);
        first_v[sp*BEAT_W+:BEAT_W]      = first_beat(id);
        last_v[sp*BEAT_W+:BEAT_W]       = last_beat(id);
        full_v[sp]                      = full_of(id);
      end
    end
    sp_req_valid      <= valid_v;
    sp_req_write      <= write_v;
    sp_req_ssaddr     <= ssaddr_v;
    sp_req_part       <= part_v;
    sp_req_tag        <= tag_v;
    sp_req_beat_first <= first_v;
    sp_req_beat_last  <= last_v;
    sp_req_full       <= full_v;
    sp_want           <= want_v;
  endtask

  // ==========================================================================
  // Tag bank stand-in
  // ==========================================================================
  typedef struct {
    bit                  valid;
    int                  id;
    int                  entry;
    bit                  head;
    logic [SSADDR_W-1:0] ssaddr;
    bit                  chain_seen;
    int                  kind;
    int                  reason;
  } stage_t;

  typedef struct {
    bit                  valid;
    logic [SECTOR_W-1:0] sector;
    int                  kind;
  } forward_t;

  stage_t   pipe             [BANKS] [STAGES + 1];
  forward_t history          [BANKS] [         2];
  bit       srch_expect_valid[BANKS];
  bit       srch_expect      [BANKS];

  typedef struct {
    int entry;
    int at;
  } done_t;
  done_t done_queue[$];

  typedef struct {
    int set;
    int at;
  } rel_t;
  rel_t rel_queue[$];

  // Owner decision from the request's script or the random knobs
  task automatic owner_decision(input int id, output int kind, output int reason);
    if (req[id].refusals.size() != 0) begin
      kind   = `GK_DEC_REPLAY;
      reason = req[id].refusals.pop_front();
    end else if (chance(refuse_pct)) begin
      kind = `GK_DEC_REPLAY;
      reason = chance(inflight_pct) ?
          `GK_RPL_INFLIGHT : (chance(50) ? `GK_RPL_RESOURCE : `GK_RPL_CAPACITY);
    end else if (!req[id].write && req[id].hit) begin
      kind   = `GK_DEC_STREAM;
      reason = 0;
    end else begin
      kind   = `GK_DEC_DISPATCH;
      reason = 0;
    end
    // requests of the pipeline release test schedule their own release
    if (kind == `GK_DEC_REPLAY && reason == `GK_RPL_INFLIGHT && req[id].rel_offset < 0) begin
      if (!chance(rel_lost_pct)) begin
        rel_t rel;
        rel.set = set_of(req[id].ssaddr);
        rel.at  = cycle + int'(below(40));
        rel_queue.push_back(rel);
      end
    end
  endtask

  task automatic advance_bank(input int bank);
    stage_t                t5;
    logic   [SECTOR_W-1:0] sector;
    bit                    chain_may;

    // T6 leaves, T5 decides into T6
    t5 = pipe[bank][5];
    if (t5.valid) begin
      sector    = sector_of(t5.ssaddr);
      chain_may = t5.chain_seen;
      for (int h = 0; h < 2; h++) begin
        if (history[bank][h].valid && history[bank][h].sector == sector &&
            (history[bank][h].kind == `GK_DEC_CHAIN || history[bank][h].kind == `GK_DEC_REPLAY)) begin
          chain_may = 1'b1;
        end
      end
      if (pipe[bank][6].valid && sector_of(
              pipe[bank][6].ssaddr
          ) == sector &&
              (pipe[bank][6].kind == `GK_DEC_CHAIN || pipe[bank][6].kind == `GK_DEC_REPLAY)) begin
        chain_may = 1'b1;
      end
      if (!t5.head && chain_may) begin
        t5.kind   = `GK_DEC_CHAIN;
        t5.reason = 0;
      end else begin
        owner_decision(t5.id, t5.kind, t5.reason);
      end
    end

    history[bank][1]        = history[bank][0];
    history[bank][0].valid  = pipe[bank][6].valid;
    history[bank][0].sector = sector_of(pipe[bank][6].ssaddr);
    history[bank][0].kind   = pipe[bank][6].kind;

    pipe[bank][6]           = t5;
    // T4 takes the registered search answer on its way to T5
    pipe[bank][5]           = pipe[bank][4];
    if (pipe[bank][5].valid) pipe[bank][5].chain_seen = srch_chain[bank];
    pipe[bank][4]       = pipe[bank][3];
    pipe[bank][3]       = pipe[bank][2];
    pipe[bank][2]       = pipe[bank][1];
    pipe[bank][1].valid = 1'b0;
    if (lk_valid[bank] && lk_ready[bank]) begin
      int entry = int'(lk_entry[bank*ENTRY_W+:ENTRY_W]);
      int port = int'(lk_port[bank*2+:2]);
      int tag = int'(lk_tag[bank*TAG_W+:TAG_W]);
      int id = by_tag[port][tag];
      pipe[bank][1].valid      = 1'b1;
      pipe[bank][1].id         = id;
      pipe[bank][1].entry      = entry;
      pipe[bank][1].head       = lk_head[bank];
      pipe[bank][1].ssaddr     = lk_ssaddr[bank*SSADDR_W+:SSADDR_W];
      pipe[bank][1].chain_seen = 1'b0;
      pipe[bank][1].kind       = 0;
      pipe[bank][1].reason     = 0;
    end
  endtask

  // The release reaches the tracker rel_offset cycles after the T3 cycle of
  // the first lookup, so offsets 0 to 4 cover T3 to the cycle in which the
  // decision is applied
  task automatic schedule_pipeline_release(input int id);
    rel_t rel;
    if (req[id].rel_offset < 0 || req[id].decided || req[id].rel_cycle >= 0) return;
    rel.set = set_of(req[id].ssaddr);
    rel.at  = cycle + req[id].rel_offset;
    rel_queue.push_back(rel);
    req[id].rel_cycle = rel.at + 1;
  endtask

  task automatic drive_banks();
    logic [         BANKS-1:0] srch_valid_v = '0;
    logic [ BANKS*ENTRY_W-1:0] srch_entry_v = '0;
    logic [BANKS*SECTOR_W-1:0] srch_sector_v = '0;
    logic [         BANKS-1:0] dec_valid_v = '0;
    logic [ BANKS*ENTRY_W-1:0] dec_entry_v = '0;
    logic [   BANKS*DEC_W-1:0] dec_kind_v = '0;
    logic [   BANKS*RPL_W-1:0] dec_reason_v = '0;
    logic [BANKS*SSADDR_W-1:0] dec_ssaddr_v = '0;
    logic [  BANKS*PART_W-1:0] dec_part_v = '0;
    logic [         BANKS-1:0] ready_v = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      advance_bank(bank);
      if (pipe[bank][3].valid) begin
        schedule_pipeline_release(pipe[bank][3].id);
        srch_valid_v[bank]                     = 1'b1;
        srch_entry_v[bank*ENTRY_W+:ENTRY_W]    = ENTRY_W'(pipe[bank][3].entry);
        srch_sector_v[bank*SECTOR_W+:SECTOR_W] = sector_of(pipe[bank][3].ssaddr);
      end
      if (pipe[bank][6].valid) begin
        dec_valid_v[bank]                     = 1'b1;
        dec_entry_v[bank*ENTRY_W+:ENTRY_W]    = ENTRY_W'(pipe[bank][6].entry);
        dec_kind_v[bank*DEC_W+:DEC_W]         = DEC_W'(pipe[bank][6].kind);
        dec_reason_v[bank*RPL_W+:RPL_W]       = RPL_W'(pipe[bank][6].reason);
        dec_ssaddr_v[bank*SSADDR_W+:SSADDR_W] = pipe[bank][6].ssaddr;
        dec_part_v[bank*PART_W+:PART_W]       = PART_W'(req[pipe[bank][6].id].part);
      end
      ready_v[bank] = !init_busy && chance(lk_ready_pct);
    end
    srch_valid  <= srch_valid_v;
    srch_entry  <= srch_entry_v;
    srch_sector <= srch_sector_v;
    dec_valid   <= dec_valid_v;
    dec_entry   <= dec_entry_v;
    dec_kind    <= dec_kind_v;
    dec_reason  <= dec_reason_v;
    dec_ssaddr  <= dec_ssaddr_v;
    dec_part    <= dec_part_v;
    lk_ready    <= ready_v;
  endtask

  // Completions, one per cycle, and record releases
  task automatic drive_fill();
    bit rel_v = 1'b0;
    int rel_set_v = 0;
    done_valid <= 1'b0;
    if (done_queue.size() != 0 && done_queue[0].at <= cycle) begin
      done_t d = done_queue.pop_front();
      done_valid <= 1'b1;
      done_entry <= ENTRY_W'(d.entry);
    end
    for (int i = 0; i < rel_queue.size(); i++) begin
      if (rel_queue[i].at <= cycle) begin
        rel_v     = 1'b1;
        rel_set_v = rel_queue[i].set;
        rel_queue.delete(i);
        break;
      end
    end
    if (!rel_v && chance(rel_noise_pct)) begin
      rel_v     = 1'b1;
      rel_set_v = int'(below(1 << SET_W));
    end
    rel_valid <= rel_v;
    rel_set   <= SET_W'(rel_set_v);
  endtask

  // ==========================================================================
  // Observation at each clock edge
  // ==========================================================================
  task automatic observe_accepts();
    int new_count[NUM_PART];
    int over = 0;
    for (int p = 0; p < NUM_PART; p++) new_count[p] = 0;

    // A loaded piece is never refused for want of room: every presented
    // request is taken within BOUND cycles in observe_bound
    for (int sp = 0; sp < NUM_SP; sp++) begin
      if (sp_req_valid[sp] && sp_req_ready[sp]) begin
        int id = port_current[sp];
        if (id < 0) fail($sformatf("port %0d accepted with nothing presented", sp));
        else begin
          req[id].accepted        = 1'b1;
          req[id].accept_cycle    = cycle;
          by_tag[sp][req[id].tag] = id;
          if (req[id].load_cycle > commit_cycle + 1) new_count[req[id].part]++;
          else held[req[id].part]++;
          port_current[sp] = -1;
        end
      end
      if (sp_req_valid[sp] && !sp_req_ready[sp]) stat_refused++;
      if (init_busy && sp_req_ready[sp]) fail("request taken during initialization");
    end

    // exact reserves: the shared pool is never oversubscribed
    for (int p = 0; p < NUM_PART; p++) begin
      if (new_count[p] != 0) begin
        int over_before = (held[p] > reserve_of(p)) ? held[p] - reserve_of(p) : 0;
        int over_after = (held[p] + new_count[p] > reserve_of(
            p
        )) ? held[p] + new_count[p] - reserve_of(
            p
        ) : 0;
        over += over_after - over_before;
      end
    end
    if (over > 0 && over > shared_free())
      fail($sformatf("shared pool oversubscribed by %0d", over));
    for (int p = 0; p < NUM_PART; p++) held[p] += new_count[p];
  endtask

  // Every presented piece is taken within BOUND cycles in which every bank
  // takes a lookup, whatever the reserves
  task automatic observe_bound();
    for (int sp = 0; sp < NUM_SP; sp++) begin
      if (!sp_req_valid[sp] || sp_req_ready[sp] || port_current[sp] < 0) waited[sp] = 0;
      else if (&lk_ready) waited[sp]++;
      if (waited[sp] > max_wait) max_wait = waited[sp];
      if (waited[sp] > BOUND)
        fail($sformatf("port %0d presented a piece for %0d cycles", sp, waited[sp]));
    end
  endtask

  task automatic observe_lookups();
    for (int bank = 0; bank < BANKS; bank++) begin
      if (lk_valid[bank] && lk_ready[bank]) begin
        int                  port = int'(lk_port[bank*2+:2]);
        int                  tag = int'(lk_tag[bank*TAG_W+:TAG_W]);
        int                  id = by_tag[port][tag];
        logic [SECTOR_W-1:0] sector;
        bit                  beats_ok;
        if (id < 0 || !req[id].accepted || req[id].retired) begin
          fail($sformatf("lookup for unknown port %0d tag %0d", port, tag));
          continue;
        end
        sector = sector_of(req[id].ssaddr);
        if (lk_ssaddr[bank*SSADDR_W+:SSADDR_W] != req[id].ssaddr) fail("lookup address mismatch");
        if (bank_of(req[id].ssaddr) != bank) fail("lookup on the wrong bank");
        if ((lk_op[bank*`GK_OP_W+:`GK_OP_W] == `GK_OP_WRITE) != req[id].write)
          fail("lookup op mismatch");
        if (int'(lk_part[bank*PART_W+:PART_W]) != req[id].part) fail("lookup partition mismatch");
        beats_ok = lk_beat_first[bank*BEAT_W+:BEAT_W] == first_beat(id) &&
            lk_beat_last[bank*BEAT_W+:BEAT_W] == last_beat(id) && lk_full[bank] == full_of(id);
        if (!beats_ok) fail($sformatf("lookup beats or full flag of request %0d mismatch", id));
        if (req[id].decided) stat_reissued++;
        if (req[id].in_lookup) fail($sformatf("request %0d issued twice", id));
        if (req[id].status == R_FINAL)
          fail($sformatf("request %0d issued after its final decision", id));
        if (lk_head[bank]) begin
          if (req[id].status != R_HEAD)
            fail($sformatf("request %0d issued as head but is not", id));
          else if (chain[sector].size() == 0 || chain[sector][0] != id)
            fail($sformatf("request %0d issued as head behind another", id));
        end else if (req[id].decided) begin
          fail($sformatf("request %0d reissued without the head flag", id));
        end
        if (req[id].status == R_CHAINED) fail($sformatf("request %0d issued while chained", id));
        if (req[id].decided && cycle < req[id].ready_cycle)
          fail($sformatf("request %0d retried at %0d before %0d", id, cycle, req[id].ready_cycle));
        if (req[id].wait_rel) fail($sformatf("request %0d retried with no release or timeout", id));
        if (req[id].decided && req[id].rel_offset >= 0) begin
          int late = cycle - req[id].rel_cycle;
          retry_checks++;
          if (late > max_retry_late) max_retry_late = late;
          if (late > INFLIGHT_RETRY_BOUND)
            fail($sformatf(
                 "request %0d released at offset %0d retried %0d cycles after the release (bound %0d)",
                 id,
                 req[id].rel_offset,
                 late,
                 INFLIGHT_RETRY_BOUND
                 ));
          req[id].rel_offset = -1;
        end
        if (req[id].replay_fifo) begin
          if (replay_order[bank].size() == 0 || replay_order[bank][0] != id)
            fail($sformatf("request %0d retried ahead of an older replay", id));
          else void'(replay_order[bank].pop_front());
          req[id].replay_fifo = 1'b0;
        end
        req[id].entry     = int'(lk_entry[bank*ENTRY_W+:ENTRY_W]);
        req[id].in_lookup = 1'b1;
      end
    end
  endtask

  // srch_chain answers the search of the previous cycle
  task automatic observe_search();
    for (int bank = 0; bank < BANKS; bank++) begin
      if (srch_expect_valid[bank] && srch_chain[bank] != srch_expect[bank])
        fail($sformatf(
             "bank %0d search answered %0b, expected %0b", bank, srch_chain[bank], srch_expect[bank]
             ));
      srch_expect_valid[bank] = srch_valid[bank];
      srch_expect[bank]       = 1'b0;
      if (srch_valid[bank]) begin
        logic [SECTOR_W-1:0] sector = srch_sector[bank*SECTOR_W+:SECTOR_W];
        int                  id = pipe[bank][3].id;
        if (chain.exists(sector)) begin
          foreach (chain[sector][i]) if (chain[sector][i] != id) srch_expect[bank] = 1'b1;
        end
      end
    end
  endtask

  task automatic release_request(input int id);
    if (held[req[id].part] > reserve_of(req[id].part)) over_released++;
    held[req[id].part]--;
    tag_busy[req[id].port][req[id].tag] = 1'b0;
    by_tag[req[id].port][req[id].tag]   = -1;
    req[id].retired                     = 1'b1;
    outstanding--;
  endtask

  task automatic observe_decisions();
    for (int bank = 0; bank < BANKS; bank++) begin
      if (dec_valid[bank]) begin
        int                  id = pipe[bank][6].id;
        int                  kind = int'(dec_kind[bank*DEC_W+:DEC_W]);
        int                  reason = int'(dec_reason[bank*RPL_W+:RPL_W]);
        logic [SECTOR_W-1:0] sector = sector_of(req[id].ssaddr);
        bit                  chained = (req[id].status == R_HEAD);
        req[id].in_lookup = 1'b0;
        if (!req[id].decided) t5_order[sector].push_back(id);
        req[id].decided = 1'b1;
        case (kind)
          `GK_DEC_CHAIN: begin
            stat_chain++;
            if (chain[sector].size() != 0) begin
              chain[sector].push_back(id);
              req[id].status = R_CHAINED;
            end else begin
              chain[sector].push_back(id);
              req[id].status      = R_HEAD;
              req[id].ready_cycle = cycle + 1;
            end
          end
          `GK_DEC_REPLAY: begin
            stat_replay++;
            if (!chained) begin
              if (chain[sector].size() != 0)
                fail($sformatf("request %0d replays behind a chain", id));
              chain[sector].push_back(id);
              req[id].status = R_HEAD;
            end
            if (reason == `GK_RPL_INFLIGHT) begin
              req[id].wait_rel = 1'b1;
              waiting_rel.push_back(id);
              req[id].ready_cycle  = cycle + 1;
              req[id].replay_cycle = cycle;
            end else begin
              req[id].ready_cycle = cycle + 8;
              req[id].replay_fifo = 1'b1;
              replay_order[bank].push_back(id);
            end
          end
          default: begin
            // owner actions in the order the requests reached T5
            foreach (t5_order[sector][i]) begin
              if (t5_order[sector][i] == id) break;
              if (req[t5_order[sector][i]].status != R_FINAL)
                fail($sformatf(
                     "request %0d acts ahead of older request %0d", id, t5_order[sector][i]));
            end
            if (chained) begin
              if (chain[sector][0] != id) fail($sformatf("request %0d acts while not head", id));
              void'(chain[sector].pop_front());
              if (chain[sector].size() != 0) begin
                int next = chain[sector][0];
                stat_woken++;
                req[next].status      = R_HEAD;
                req[next].ready_cycle = cycle + 1;
              end
            end else if (chain[sector].size() != 0) begin
              fail($sformatf("request %0d acts past a chain", id));
            end
            req[id].status = R_FINAL;
            finals++;
            if (kind == `GK_DEC_STREAM) begin
              release_request(id);
            end else begin
              done_t d;
              entry_owner[req[id].entry] = id;
              d.entry                    = req[id].entry;
              d.at                       = cycle + 1 + int'(below(done_delay_max));
              if (done_queue.size() != 0 && done_queue[$].at > d.at) d.at = done_queue[$].at;
              done_queue.push_back(d);
            end
          end
        endcase
      end
    end
  endtask

  task automatic observe_done();
    if (done_valid) begin
      int id = entry_owner[done_entry];
      entry_owner[done_entry] = -1;
      if (id < 0) fail($sformatf("done for entry %0d with no dispatched request", done_entry));
      else release_request(id);
    end
  endtask

  // An INFLIGHT replay may go once a release of its set is seen or the timeout passes
  task automatic observe_release();
    for (int k = waiting_rel.size() - 1; k >= 0; k--) begin
      int id = waiting_rel[k];
      if (rel_valid && int'(rel_set) == set_of(req[id].ssaddr)) req[id].wait_rel = 1'b0;
      if (req[id].wait_rel && cycle >= req[id].replay_cycle + 256) begin
        req[id].wait_rel = 1'b0;
        stat_timeout++;
      end
      if (!req[id].wait_rel) waiting_rel.delete(k);
    end
  endtask

  // A release in the decision cycle or the four cycles before it counts as
  // seen, as the tracker keeps that history of releases. This runs after
  // observe_decisions, which starts the wait.
  task automatic note_early_release();
    for (int bank = 0; bank < BANKS; bank++) begin
      if (dec_valid[bank] && dec_kind[bank*DEC_W+:DEC_W] == `GK_DEC_REPLAY &&
          dec_reason[bank*RPL_W+:RPL_W] == `GK_RPL_INFLIGHT) begin
        int id = pipe[bank][6].id;
        if (rel_valid && int'(rel_set) == set_of(req[id].ssaddr)) req[id].wait_rel = 1'b0;
        foreach (recent_rel[k]) begin
          if (recent_rel[k] == set_of(req[id].ssaddr) && recent_rel_cycle[k] >= cycle - 4)
            req[id].wait_rel = 1'b0;
        end
      end
    end
  endtask

  // ==========================================================================
  // Main cycle
  // ==========================================================================
  bit running = 1'b0;

  always @(posedge clk) begin
    if (running) begin
      observe_search();
      observe_accepts();
      observe_bound();
      observe_lookups();
      observe_done();
      observe_decisions();
      note_early_release();
      observe_release();
      if (rel_valid) begin
        recent_rel.push_back(int'(rel_set));
        recent_rel_cycle.push_back(cycle);
      end
      if (recent_rel.size() > 5) begin
        void'(recent_rel.pop_front());
        void'(recent_rel_cycle.pop_front());
      end
      drive_ports();
      drive_banks();
      drive_fill();
    end
    cycle++;
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic clear_model();
    req.delete();
    chain.delete();
    t5_order.delete();
    done_queue.delete();
    rel_queue.delete();
    recent_rel.delete();
    recent_rel_cycle.delete();
    waiting_rel.delete();
    outstanding = 0;
    for (int e = 0; e < ENTRIES; e++) entry_owner[e] = -1;
    for (int b = 0; b < BANKS; b++) begin
      replay_order[b].delete();
      history[b][0].valid  = 1'b0;
      history[b][1].valid  = 1'b0;
      srch_expect_valid[b] = 1'b0;
      for (int s = 0; s <= STAGES; s++) pipe[b][s].valid = 1'b0;
    end
    for (int sp = 0; sp < NUM_SP; sp++) begin
      port_current[sp]   = -1;
      cand_id[sp]        = -1;
      port_last_part[sp] = NUM_PART - 1;
      for (int p = 0; p < NUM_PART; p++) port_queue[sp][p].delete();
      for (int t = 0; t < TAGS; t++) begin
        tag_busy[sp][t] = 1'b0;
        by_tag[sp][t]   = -1;
      end
    end
    for (int p = 0; p < NUM_PART; p++) begin
      held[p]      = 0;
      room_seen[p] = 0;
    end
    for (int sp = 0; sp < NUM_SP; sp++) waited[sp] = 0;
  endtask

  task automatic do_reset(input int init_cycles);
    running = 1'b0;
    @(negedge clk);
    rst_n        = 1'b0;
    init_busy    = 1'b1;
    sp_req_valid = '0;
    lk_ready     = '0;
    srch_valid   = '0;
    dec_valid    = '0;
    done_valid   = 1'b0;
    rel_valid    = 1'b0;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle || lk_valid != '0 || srch_chain != '0) fail("state left after reset");
    running = 1'b1;
    repeat (init_cycles) @(negedge clk);
    init_busy = 1'b0;
  endtask

  task automatic wait_drained(input int limit);
    int start = cycle;
    while (cycle - start < limit) begin
      if (outstanding == 0 && idle) return;
      @(negedge clk);
    end
    foreach (req[i]) begin
      if (!req[i].retired) begin
        $display("  stuck request %0d port %0d part %0d status %0d accepted %0d", i, req[i].port,
                 req[i].part, req[i].status, req[i].accepted);
        break;
      end
    end
    fail("requests did not drain");

    // Every later step would start with these requests still in flight
    $fatal(1, "FAIL");
  endtask

  function automatic logic [SSADDR_W-1:0] address(input int sector, input int sub);
    return {SECTOR_W'(sector), 4'(sub)};
  endfunction

  function automatic void set_reserves(input int first, input int others);
    for (int p = 0; p < NUM_PART; p++) begin
      cfg_reserve[p*RES_W+:RES_W] = RES_W'((p == 0) ? first : others);
    end
    commit_cycle  = cycle;
    over_released = 0;
  endfunction

  function automatic void set_knobs(input int ready, input int refuse, input int inflight);
    lk_ready_pct   = ready;
    refuse_pct     = refuse;
    inflight_pct   = inflight;
    present_pct    = 100;
    hit_pct        = 50;
    rel_lost_pct   = 0;
    rel_noise_pct  = 0;
    done_delay_max = 20;
    allow_withdraw = 1'b1;
  endfunction

  // Same-port writes to one subsector, the older refused at T5 (O1)
  task automatic test_kept_place();
    int reasons[3] = '{`GK_RPL_CAPACITY, `GK_RPL_RESOURCE, `GK_RPL_INFLIGHT};
    $display("test kept_place");
    set_knobs(100, 0, 0);
    foreach (reasons[k]) begin
      int first, second, third;
      first  = add_request(0, 0, 1'b1, address(16 + k * 4, 3), 1'b0);
      second = add_request(0, 0, 1'b1, address(16 + k * 4, 3), 1'b0);
      third  = add_request(0, 0, 1'b0, address(16 + k * 4, 3), 1'b1);
      req[first].refusals.push_back(reasons[k]);
      req[first].refusals.push_back(reasons[k]);
      wait_drained(2000);
      if (!(req[first].retired && req[second].retired && req[third].retired))
        fail("kept-place requests did not finish");
    end
  endtask

  // A chain of mixed requests to one sector from every port
  task automatic test_chain();
    $display("test chain");
    set_knobs(100, 0, 0);
    for (int n = 0; n < 24; n++) begin
      int id = add_request(n % NUM_SP, n % NUM_PART, n % 3 != 0, address(40, n % 16), n % 2 == 0);
      if (n % 5 == 0) req[id].refusals.push_back(`GK_RPL_CAPACITY);
      if (n % 7 == 0) req[id].refusals.push_back(`GK_RPL_INFLIGHT);
    end
    wait_drained(5000);
  endtask

  // Read hits with no chain stream and free their entry at once
  task automatic test_stream();
    $display("test stream");
    set_knobs(100, 0, 0);
    hit_pct = 100;
    for (int n = 0; n < 64; n++) begin
      void'(add_request(n % NUM_SP, 0, 1'b0, address(64 + n % 4, n % 16), 1'b1));
    end
    wait_drained(2000);
  endtask

  // Replays retried oldest first within a bank
  task automatic test_replay_order();
    $display("test replay_order");
    set_knobs(100, 0, 0);
    for (int n = 0; n < 12; n++) begin
      int id = add_request(n % NUM_SP, 0, 1'b1, address(4 * (100 + n), 0), 1'b0);
      req[id].refusals.push_back(`GK_RPL_RESOURCE);
      req[id].refusals.push_back(`GK_RPL_CAPACITY);
    end
    wait_drained(3000);
  endtask

  // INFLIGHT replays wait for a release of their set or the timeout
  task automatic test_inflight();
    $display("test inflight");
    set_knobs(100, 0, 0);
    rel_lost_pct  = 50;
    rel_noise_pct = 20;
    for (int n = 0; n < 8; n++) begin
      int id = add_request(n % NUM_SP, 0, 1'b1, address(200 + n, 0), 1'b0);
      req[id].refusals.push_back(`GK_RPL_INFLIGHT);
    end
    wait_drained(3000);
  endtask

  // Records released while the refused lookup is still in the tag
  // pipeline, one request at a time on every bank
  task automatic test_inflight_release();
    int first_count = retry_checks;
    int checked;
    $display("test inflight_release");
    set_knobs(100, 0, 0);
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int offset = 0; offset <= 4; offset++) begin
        int id = add_request(bank % NUM_SP, 0, 1'b1, address(4 * (600 + offset) + bank, 0), 1'b0);
        req[id].refusals.push_back(`GK_RPL_INFLIGHT);
        req[id].rel_offset = offset;
        wait_drained(2000);
        if (req[id].rel_offset >= 0) fail($sformatf("request %0d was not looked up again", id));
      end
    end
    $display("  %0d retries, the latest %0d cycles after its release (bound %0d)",
             retry_checks - first_count, max_retry_late, INFLIGHT_RETRY_BOUND);
    checked = retry_checks - first_count;
    if (checked != 5 * BANKS)
      fail($sformatf("%0d retries checked, expected %0d", checked, 5 * BANKS));
  endtask

  // Reserved partition 0 against a flood from the others
  task automatic test_reserve();
    $display("test reserve");
    set_knobs(100, 30, 10);
    done_delay_max = 200;
    set_reserves(4, 0);
    for (int n = 0; n < 400; n++) begin
      void'(add_request(
          n % NUM_SP, 1 + n % (NUM_PART - 1), 1'b1, address(below(64), below(16)), 1'b0
      ));
      if (n % 4 == 0) void'(add_request(n % NUM_SP, 0, 1'b0, address(below(64), below(16)), 1'b0));
    end
    wait_drained(100000);
    set_reserves(0, 0);
  endtask

  // Every port, woken heads and due replays contend for one bank while
  // partition 0 sits below its reserve
  task automatic test_bound();
    $display("test bound");
    set_knobs(100, 40, 0);
    done_delay_max = 60;
    set_reserves(NUM_SP, 0);
    for (int n = 0; n < 600; n++) begin
      int id = add_request(
          n % NUM_SP,
          1 + n % (NUM_PART - 1),
          1'b1,
          address(
              4 * int'(below(3)), int'(below(16))
          ),
          1'b0
      );
      if (n % 3 == 0) req[id].refusals.push_back(`GK_RPL_RESOURCE);
      if (n % 6 == 0) begin
        void'(add_request(n % NUM_SP, 0, 1'b0, address(4 * int'(below(8)), int'(below(16))), 1'b1));
      end
    end
    wait_drained(100000);
    set_reserves(0, 0);
  endtask

  // Every entry held by partitions 1 and up on the other ports, then a
  // commit raises partition 0's reserve while its pieces wait on port 0.
  // Its first piece after the commit must be allocated within BOUND + 6
  // cycles of the later of the commit and the release of as many entries
  // above their reserves as the raise, because the shortfall is at most
  // the raise and falls by one at each such release.
  task automatic test_commit();
    int raise = (NUM_SP < 4) ? NUM_SP : 4;
    int start;
    int from;
    int first_accept;
    $display("test commit");
    set_knobs(100, 0, 0);
    done_delay_max = 150;
    set_reserves(0, 0);
    for (int n = 0; n < 6 * ENTRIES; n++) begin
      void'(add_request(1 + n % (NUM_SP - 1), 1 + n % (NUM_PART - 1), 1'b1,
                        address(8 + n, int'(below(16))), 1'b0));
    end
    start = cycle;
    // One entry may stay unheld as a shared token at a flooding port
    while (held_total() < ENTRIES - 1 && cycle - start < 20 * ENTRIES) @(negedge clk);
    if (held_total() < ENTRIES - 1) fail($sformatf("flood took %0d entries", held_total()));
    for (int n = 0; n < 8; n++) void'(add_request(0, 0, 1'b1, address(4 + 8 * n, n), 1'b0));
    repeat (20) @(negedge clk);
    set_reserves(raise, 0);
    first_accept = -1;
    from = -1;
    start = cycle;
    while (first_accept < 0 && cycle - start < 100000) begin
      @(negedge clk);
      if (from < 0 && over_released >= raise) from = cycle;
      for (int i = req.size() - 8; i < req.size(); i++) begin
        if (req[i].accepted && req[i].accept_cycle > commit_cycle && first_accept < 0) begin
          first_accept = req[i].accept_cycle;
        end
      end
    end
    if (first_accept < 0) fail("partition 0 got no entry after the commit");
    else begin
      if (from < 0 || from > first_accept) from = first_accept;
      if (first_accept - from > max_commit_wait) max_commit_wait = first_accept - from;
      if (first_accept - from > BOUND + 6) begin
        fail($sformatf(
             "partition 0 allocated %0d cycles after the shortfall could end", first_accept - from
             ));
      end
      $display("  commit at %0d, %0d releases above reserve needed, allocated at %0d",
               commit_cycle, raise, first_accept);
    end
    wait_drained(200000);
    set_reserves(0, 0);
  endtask

  // Partition NUM_PART - 1 reserves every entry but one and stays idle, so
  // the shared part is one entry and one port at a time can hold its token.
  // Single pieces of partition 0 at ports in random order must each be
  // allocated within SHARED_LIMIT cycles of being queued: two cycles of
  // registered want and candidate, SHARED_WAIT token cycles, the load, and
  // the allocation bound.
  localparam int SHARED_WAIT = 2 * NUM_SP;
  localparam int SHARED_LIMIT = 2 + SHARED_WAIT + 2 + BOUND;
  int max_shared_wait = 0;

  task automatic test_shared_one();
    $display("test shared_one");
    set_knobs(100, 0, 0);
    set_reserves(0, 0);
    cfg_reserve[(NUM_PART-1)*RES_W+:RES_W] = RES_W'(ENTRIES - 1);
    repeat (20) @(negedge clk);
    for (int n = 0; n < 16 * NUM_SP; n++) begin
      int port = int'(below(NUM_SP));
      int start = cycle;
      int id = add_request(port, 0, chance(30), address(300 + n, int'(below(16))), chance(50));
      while (!req[id].accepted && cycle - start < 20000) @(negedge clk);
      if (!req[id].accepted) begin
        fail($sformatf("piece %0d at port %0d not allocated in 20000 cycles", n, port));
        break;
      end
      if (req[id].accept_cycle - start > max_shared_wait) begin
        max_shared_wait = req[id].accept_cycle - start;
      end
      if (req[id].accept_cycle - start > SHARED_LIMIT) begin
        fail($sformatf("piece %0d at port %0d allocated after %0d cycles", n, port,
                       req[id].accept_cycle - start));
      end
      wait_drained(20000);
      repeat (int'(below(8))) @(negedge clk);
    end
    $display("  longest wait %0d cycles (limit %0d)", max_shared_wait, SHARED_LIMIT);
    set_reserves(0, 0);
  endtask

  // Payload RAM write and read in one cycle. An entry can be read only
  // after its first decision, so a read never names the entry written in
  // the same cycle. Hit streams free entries at once and refusals keep the
  // pick busy, so writes and reads of one RAM meet often.
  int same_cycle_count = 0;
  bit count_same_cycle = 1'b0;

  always @(posedge clk) begin
    if (count_same_cycle && rst_n && u_dut.u_wake.read_valid) begin
      for (int sp = 0; sp < NUM_SP; sp++) begin
        if (u_dut.accepted[sp]) begin
          same_cycle_count++;
          if (u_dut.pick_entry[sp*ENTRY_W+:ENTRY_W] == u_dut.u_wake.read_entry)
            fail($sformatf("entry %0d read in the cycle it is written", u_dut.u_wake.read_entry));
        end
      end
    end
  end

  task automatic test_same_cycle();
    $display("test same_cycle");
    set_knobs(100, 40, 0);
    hit_pct          = 80;
    done_delay_max   = 4;
    same_cycle_count = 0;
    count_same_cycle = 1'b1;
    for (int n = 0; n < 8 * ENTRIES; n++) begin
      logic [SSADDR_W-1:0] where = address(int'(below(4 * ENTRIES)), int'(below(16)));
      bit                  write = chance(30);
      void'(add_request(n % NUM_SP, n % NUM_PART, write, where, chance(hit_pct)));
    end
    wait_drained(50000);
    count_same_cycle = 1'b0;
    $display("  %0d payload writes met a payload read in their cycle", same_cycle_count);
    if (same_cycle_count == 0) fail("no payload write met a payload read");
  endtask

  // Back-to-back reads of one entry: one write refused again and again,
  // with the bank's lookup slot throttled so the pick is also held in the
  // stage register. Every pass must present the same payload.
  int stage_held = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_wake.g_bank[0].stage_valid_reg) stage_held++;
  end

  task automatic test_back_to_back();
    int id;
    int passes;
    $display("test back_to_back");
    set_knobs(50, 0, 0);
    stage_held = 0;
    passes = stat_reissued;
    id = add_request(0, 0, 1'b1, address(4 * 300, 5), 1'b0);
    for (int k = 0; k < 8; k++) req[id].refusals.push_back(`GK_RPL_RESOURCE);
    for (int n = 0; n < 24; n++) begin
      int other = add_request(n % NUM_SP, 0, 1'b1, address(4 * (310 + n), 0), 1'b0);
      req[other].refusals.push_back(`GK_RPL_CAPACITY);
    end
    wait_drained(20000);
    passes = stat_reissued - passes;
    $display("  %0d later passes, stage register held a pick for %0d cycles", passes, stage_held);
    if (!req[id].retired) fail("refused request did not finish");
    if (passes < 8 + 24) fail($sformatf("only %0d later passes", passes));
    if (stage_held == 0) fail("no pick was held in the stage register");
  endtask

  // Searches that meet chain changes of their own sector. Distance d is the
  // number of cycles from a search to a later decision of the same sector
  // in the same bank, and d = -1 is the decision applied in the search's own
  // cycle. Each must occur with both a new tail and a leaving tail.
  int meet_tail[-1:2];
  int meet_leave[-1:2];
  bit count_meets = 1'b0;

  typedef struct {
    bit                  valid;
    logic [SECTOR_W-1:0] sector;
  } search_t;

  search_t  search_history[BANKS] [4];
  forward_t decision_prev [BANKS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (search_history[b, k]) search_history[b][k].valid = 1'b0;
      foreach (decision_prev[b]) decision_prev[b].valid = 1'b0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic logic [SECTOR_W-1:0] sector = sector_of(dec_ssaddr[bank*SSADDR_W+:SSADDR_W]);
        automatic int kind = int'(dec_kind[bank*DEC_W+:DEC_W]);
        automatic bit tail = (kind == `GK_DEC_CHAIN) || (kind == `GK_DEC_REPLAY);
        // a decision now meets the searches made 0 to 2 cycles ago
        for (int d = 0; d < 3; d++) begin
          if (count_meets && dec_valid[bank] && search_history[bank][d].valid &&
              search_history[bank][d].sector == sector) begin
            if (tail) meet_tail[d]++;
            else meet_leave[d]++;
          end
        end
        // the decision presented last cycle is applied while this search reads
        if (count_meets && srch_valid[bank] && decision_prev[bank].valid &&
            decision_prev[bank].sector == srch_sector[bank*SECTOR_W+:SECTOR_W]) begin
          if (decision_prev[bank].kind == `GK_DEC_CHAIN || decision_prev[bank].kind == `GK_DEC_REPLAY)
            meet_tail[-1]++;
          else meet_leave[-1]++;
        end
        for (int k = 3; k > 0; k--) search_history[bank][k] = search_history[bank][k-1];
        search_history[bank][0].valid  = srch_valid[bank];
        search_history[bank][0].sector = srch_sector[bank*SECTOR_W+:SECTOR_W];
        decision_prev[bank].valid      = dec_valid[bank];
        decision_prev[bank].sector     = sector;
        decision_prev[bank].kind       = kind;
      end
    end
  end

  // Dense lookups of a few sectors of one bank from every port, with
  // owners that stream, dispatch or replay, so that searches meet the
  // chain changes of older lookups at every stage from T3 to T6
  task automatic test_search_meets();
    $display("test search_meets");
    set_knobs(100, 30, 20);
    hit_pct = 60;
    foreach (meet_tail[d]) begin
      meet_tail[d]  = 0;
      meet_leave[d] = 0;
    end
    count_meets = 1'b1;
    for (int n = 0; n < 6 * ENTRIES; n++) begin
      void'(add_request(n % NUM_SP, n % NUM_PART, chance(40), address(4 * (500 + n % 3), n % 16),
                        chance(hit_pct)));
    end
    wait_drained(50000);
    count_meets = 1'b0;
    for (int d = -1; d < 3; d++) begin
      $display("  distance %0d: %0d new tails, %0d releases", d, meet_tail[d], meet_leave[d]);
      if (meet_tail[d] == 0 || meet_leave[d] == 0)
        fail($sformatf("no search met a chain change at distance %0d", d));
    end
  endtask

  // Random contention on a few sectors
  task automatic test_random(input int count, input int sectors);
    $display("test random %0d requests over %0d sectors", count, sectors);
    set_knobs(70, 20, 30);
    rel_noise_pct = 5;
    rel_lost_pct  = 10;
    present_pct   = 80;
    set_reserves(2, 1);
    for (int n = 0; n < count; n++) begin
      int port = int'(below(NUM_SP));
      int part = int'(below(NUM_PART));
      void'(add_request(
          port, part, chance(50), address(int'(below(sectors)), int'(below(16))), chance(hit_pct)
      ));
    end
    wait_drained(200000);
    set_reserves(0, 0);
  endtask

  // Reset in mid-traffic, then traffic again from the first cycle
  task automatic test_reset();
    $display("test reset");
    set_knobs(100, 20, 20);
    for (int n = 0; n < 200; n++) begin
      void'(add_request(
          int'(below(
              NUM_SP
          )),
          int'(below(
              NUM_PART
          )),
          chance(
              50
          ),
          address(
              int'(below(8)), int'(below(16))
          ),
          chance(
              50)
      ));
    end
    repeat (150) @(negedge clk);
    do_reset(0);
    for (int n = 0; n < 100; n++) begin
      void'(add_request(
          int'(below(
              NUM_SP
          )),
          int'(below(
              NUM_PART
          )),
          chance(
              50
          ),
          address(
              int'(below(8)), int'(below(16))
          ),
          chance(
              50)
      ));
    end
    wait_drained(50000);
  endtask

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    rng_state = 32'h9E37_79B9 ^ seed;
    clear_model();
    do_reset(20);

    if (test == "all" || test == "kept_place") test_kept_place();
    if (test == "all" || test == "chain") test_chain();
    if (test == "all" || test == "stream") test_stream();
    if (test == "all" || test == "replay_order") test_replay_order();
    if (test == "all" || test == "inflight") test_inflight();
    if (test == "all" || test == "reserve") test_reserve();
    if (test == "all" || test == "bound") test_bound();
    if (test == "all" || test == "commit") test_commit();
    if (test == "all" || test == "shared_one") test_shared_one();
    if (test == "all" || test == "same_cycle") test_same_cycle();
    if (test == "all" || test == "back_to_back") test_back_to_back();
    if (test == "all" || test == "search_meets") test_search_meets();
    if (test == "all" || test == "random") test_random(3000, 6);
    if (test == "all" || test == "random") test_random(3000, 64);
    if (test == "all" || test == "reset") test_reset();
    if (test == "all" || test == "inflight_release") test_inflight_release();

    $display(
        "  chain %0d, replay %0d, woken %0d, inflight timeouts %0d, withdrawn %0d, waiting cycles %0d",
        stat_chain, stat_replay, stat_woken, stat_timeout, stat_withdraw, stat_refused);
    $display(
        "tracker %0d ports %0d entries seed %0d: %0d requests acted, longest presented wait %0d (bound %0d), wait after commit %0d (bound %0d), %0d errors",
        NUM_SP, ENTRIES, seed, finals, max_wait, BOUND, max_commit_wait, BOUND + 6, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule

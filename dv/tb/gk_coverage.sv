// ============================================================================
// gk_coverage.sv : test plan cover points sampled inside the design
// ============================================================================
// The simulator returns 0 from get_coverage(), so the hits are read from
// the coverage data file of every run by dv/coverage/report.py.
`include "gk_defs.vh"

module gk_coverage (
    input logic clk,
    input logic rst_n
);

  localparam int BANKS = `GK_BANKS;
  localparam int NUM_SP = `GK_NUM_SP;

  // --------------------------------------------------------------------------
  // Sampled values
  // --------------------------------------------------------------------------
  typedef enum int {
    SECTOR_MISS,
    SUB_ABSENT,
    SUB_CLEAN,
    SUB_DIRTY,
    SUB_POISONED,
    SUB_BUSY,
    NT_HIT,
    CHAINED,
    POISONED_SET
  } lookup_state_e;

  typedef enum int {
    VICTIM_INVALID,
    VICTIM_OVER_MAX,
    VICTIM_OWN,
    VICTIM_OTHER,
    VICTIM_CAPPED_OWN,
    VICTIM_NONE
  } victim_class_e;

  typedef enum int {
    NT_FILL,
    NT_READ_HIT,
    NT_WRITE_HIT,
    NT_DISPLACE_CLEAN,
    NT_DISPLACE_DIRTY,
    NT_PIN_HOLDS_FILL
  } nt_event_e;

  typedef enum int {
    ERR_CORRECTED,
    ERR_ID_CLEAN,
    ERR_ID_DIRTY,
    ERR_STATE,
    ERR_BOTH,
    ERR_FLAG,
    ERR_FAR_READ,
    ERR_FAR_WRITE,
    ERR_PARTITION
  } error_kind_e;

  // --------------------------------------------------------------------------
  // Covergroups
  // --------------------------------------------------------------------------
  covergroup cg_lookup with function sample (lookup_state_e state, bit write);
    cp_state: coverpoint state {
      bins sector_miss = {SECTOR_MISS};
      bins sub_absent = {SUB_ABSENT};
      bins sub_clean = {SUB_CLEAN};
      bins sub_dirty = {SUB_DIRTY};
      bins sub_poisoned = {SUB_POISONED};
      bins sub_busy = {SUB_BUSY};
      bins nt_hit = {NT_HIT};
      bins chained = {CHAINED};
      bins poisoned_set = {POISONED_SET};
    }
    cp_write: coverpoint write {bins read = {0}; bins write = {1};}
    x_state_write: cross cp_state, cp_write;
  endgroup

  covergroup cg_decision with function sample (int bank, bit [1:0] kind);
    cp_bank: coverpoint bank {bins bank[] = {[0 : BANKS - 1]};}
    cp_kind: coverpoint kind {
      bins stream = {`GK_DEC_STREAM};
      bins dispatch = {`GK_DEC_DISPATCH};
      bins chain = {`GK_DEC_CHAIN};
      bins replay = {`GK_DEC_REPLAY};
    }
    x_bank_kind: cross cp_bank, cp_kind;
  endgroup

  covergroup cg_replay with function sample (int bank, bit [1:0] reason);
    cp_bank: coverpoint bank {bins bank[] = {[0 : BANKS - 1]};}
    cp_reason: coverpoint reason {
      bins resource = {`GK_RPL_RESOURCE};
      bins inflight = {`GK_RPL_INFLIGHT};
      bins capacity = {`GK_RPL_CAPACITY};
    }
    x_bank_reason: cross cp_bank, cp_reason;
  endgroup

  covergroup cg_victim with function sample (victim_class_e victim);
    cp_class: coverpoint victim {
      bins invalid = {VICTIM_INVALID};
      bins over_max = {VICTIM_OVER_MAX};
      bins own = {VICTIM_OWN};
      bins other_above_min = {VICTIM_OTHER};
      bins capped_own = {VICTIM_CAPPED_OWN};
      bins none = {VICTIM_NONE};
    }
  endgroup

  covergroup cg_nt with function sample (nt_event_e event_kind);
    cp_event: coverpoint event_kind {
      bins fill = {NT_FILL};
      bins read_hit = {NT_READ_HIT};
      bins write_hit = {NT_WRITE_HIT};
      bins displace_clean = {NT_DISPLACE_CLEAN};
      bins displace_dirty = {NT_DISPLACE_DIRTY};
      bins pin_holds_fill = {NT_PIN_HOLDS_FILL};
    }
  endgroup

  // Sampled as scope * 8 + op. A commit walk is always a clean-invalidate.
  covergroup cg_maint with function sample (int kind);
    cp_kind: coverpoint kind {
      bins range_clean = {0 * 8 + `GK_OP_CLEAN};
      bins range_inval = {0 * 8 + `GK_OP_INVAL};
      bins range_clean_inval = {0 * 8 + `GK_OP_CLEAN_INVAL};
      bins partition_clean = {1 * 8 + `GK_OP_CLEAN};
      bins partition_inval = {1 * 8 + `GK_OP_INVAL};
      bins partition_clean_inval = {1 * 8 + `GK_OP_CLEAN_INVAL};
      bins whole_clean = {2 * 8 + `GK_OP_CLEAN};
      bins whole_inval = {2 * 8 + `GK_OP_INVAL};
      bins whole_clean_inval = {2 * 8 + `GK_OP_CLEAN_INVAL};
      bins commit_walk = {3 * 8 + `GK_OP_CLEAN_INVAL};
    }
  endgroup

  covergroup cg_error with function sample (error_kind_e error);
    cp_error: coverpoint error {
      bins tag_corrected = {ERR_CORRECTED};
      bins tag_id_clean = {ERR_ID_CLEAN};
      bins tag_id_dirty = {ERR_ID_DIRTY};
      bins tag_state = {ERR_STATE};
      bins tag_both = {ERR_BOTH};
      bins tag_set_flag = {ERR_FLAG};
      bins far_read = {ERR_FAR_READ};
      bins far_write = {ERR_FAR_WRITE};
      bins partition_id = {ERR_PARTITION};
    }
  endgroup

  covergroup cg_reset with function sample (bit mid_traffic, bit first_cycle_access);
    cp_mid_traffic: coverpoint mid_traffic {bins reset_mid_traffic = {1};}
    cp_first_cycle: coverpoint first_cycle_access {bins access_first_cycle = {1};}
  endgroup

  covergroup cg_regulator with function sample (bit write, bit tokens, bit forced);
    cp_write: coverpoint write {bins read = {0}; bins write = {1};}
    cp_tokens: coverpoint tokens {bins with_tokens = {1}; bins without_tokens = {0};}
    cp_forced: coverpoint forced {bins forced_batch = {1};}
    x_write_tokens: cross cp_write, cp_tokens;
  endgroup

  cg_lookup    lookup_cg = new();
  cg_decision  decision_cg = new();
  cg_replay    replay_cg = new();
  cg_victim    victim_cg = new();
  cg_nt        nt_cg = new();
  cg_maint     maint_cg = new();
  cg_error     error_cg = new();
  cg_reset     reset_cg = new();
  cg_regulator regulator_cg = new();

  // --------------------------------------------------------------------------
  // Traffic seen at the slave ports
  // --------------------------------------------------------------------------
  // Traffic is live while a slave handshake happened in the last 256 cycles
  int idle_cycles = 256;
  wire [NUM_SP-1:0] handshakes = (gk_tb_top.s_arvalid & gk_tb_top.s_arready) |
      (gk_tb_top.s_awvalid & gk_tb_top.s_awready);
  wire traffic = idle_cycles < 256;

  always @(posedge clk)
    if (|handshakes) idle_cycles <= 0;
    else if (!traffic) idle_cycles <= 256;
    else idle_cycles <= idle_cycles + 1;

  // --------------------------------------------------------------------------
  // Tag banks
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    victim_class_e t5_class;

    always @(posedge clk)
      if (rst_n) begin
        if (gk_tb_top.u_dut.g_bank[bank].u_bank.dec_valid) begin
          decision_cg.sample(bank, gk_tb_top.u_dut.g_bank[bank].u_bank.dec_kind);
          if (gk_tb_top.u_dut.g_bank[bank].u_bank.dec_kind == `GK_DEC_REPLAY)
            replay_cg.sample(bank, gk_tb_top.u_dut.g_bank[bank].u_bank.dec_reason);
        end
        if (gk_tb_top.u_dut.g_bank[bank].u_bank.err_valid)
          error_cg.sample(error_kind_e'(gk_tb_top.u_dut.g_bank[bank].u_bank.err_kind));
      end

    // State met by a slave lookup at T5
    always @(posedge clk)
      if (rst_n && gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.valid &&
          !gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.internal) begin
        lookup_state_e state;
        if (gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.chain) state = CHAINED;
        else if (gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.nt_here) state = NT_HIT;
        else if (gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.hit) begin
          if (gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.busy_sub) state = SUB_BUSY;
          else if (gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.sub_poisoned)
            state = SUB_POISONED;
          else if (gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.sub_dirty)
            state = SUB_DIRTY;
          else if (gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.sub_valid)
            state = SUB_CLEAN;
          else state = SUB_ABSENT;
        end else if (gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.set_poisoned)
          state = POISONED_SET;
        else state = SECTOR_MISS;
        lookup_cg.sample(state, gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.write);
      end

    // The class is chosen at T4 and used by the sector miss at T5. The
    // pipeline never stalls, so the class is carried one cycle.
    always @(posedge clk) begin
      if (gk_tb_top.u_dut.g_bank[bank].u_bank.u_compare.u_victim.capped)
        t5_class <= VICTIM_CAPPED_OWN;
      else if (|gk_tb_top.u_dut.g_bank[bank].u_bank.u_compare.u_victim.invalid_ways)
        t5_class <= VICTIM_INVALID;
      else if (|gk_tb_top.u_dut.g_bank[bank].u_bank.u_compare.u_victim.over_ways)
        t5_class <= VICTIM_OVER_MAX;
      else if (|gk_tb_top.u_dut.g_bank[bank].u_bank.u_compare.u_victim.third)
        t5_class <= gk_tb_top.u_dut.g_bank[bank].u_bank.u_compare.u_victim.starved ?
            VICTIM_OTHER : VICTIM_OWN;
      else
        t5_class <= gk_tb_top.u_dut.g_bank[bank].u_bank.u_compare.u_victim.starved ?
            VICTIM_OWN : VICTIM_OTHER;
      if (rst_n && gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.sector_miss)
        victim_cg.sample(gk_tb_top.u_dut.g_bank[bank].u_bank.u_resolve.u_decide.victim_found ?
                         t5_class : VICTIM_NONE);
    end
  end

  // --------------------------------------------------------------------------
  // NT buffer
  // --------------------------------------------------------------------------
  always @(posedge clk)
    if (rst_n) begin
      if (|gk_tb_top.u_dut.u_nt.u_tags.fill_grant) begin
        nt_cg.sample(NT_FILL);
        if (gk_tb_top.u_dut.u_nt.u_tags.grant_wb) nt_cg.sample(NT_DISPLACE_DIRTY);
        else if (gk_tb_top.u_dut.u_nt.u_tags.u_entries.valid_reg[gk_tb_top.u_dut.u_nt.u_tags.grant_slot])
          nt_cg.sample(NT_DISPLACE_CLEAN);
      end
      for (int bank = 0; bank < BANKS; bank++)
        if (gk_tb_top.u_dut.u_nt.u_tags.take_valid[bank])
          nt_cg.sample(gk_tb_top.u_dut.u_nt.u_tags.take_write[bank] ? NT_WRITE_HIT : NT_READ_HIT);
      if (|gk_tb_top.u_dut.u_nt.u_tags.fill_req && gk_tb_top.u_dut.u_nt.u_tags.u_entries.cand_valid &&
          gk_tb_top.u_dut.u_nt.u_tags.u_entries.pin_reg[gk_tb_top.u_dut.u_nt.u_tags.grant_slot])
        nt_cg.sample(NT_PIN_HOLDS_FILL);
    end

  // --------------------------------------------------------------------------
  // Maintenance, errors and the far regulator
  // --------------------------------------------------------------------------
  always @(posedge clk)
    if (rst_n) begin
      if (gk_tb_top.u_dut.u_maint.mt_start && traffic)
        maint_cg.sample(8 * int'(gk_tb_top.u_dut.u_maint.mt_scope) + int'(gk_tb_top.u_dut.u_maint.mt_op));
      if (gk_tb_top.u_dut.u_regs.u_errors.far_rd_err) error_cg.sample(ERR_FAR_READ);
      if (gk_tb_top.u_dut.u_regs.u_errors.far_wr_err) error_cg.sample(ERR_FAR_WRITE);
      if (|gk_tb_top.u_dut.u_regs.u_errors.part_err) error_cg.sample(ERR_PARTITION);
      if (gk_tb_top.u_dut.u_far.u_regulator.grant_valid)
        regulator_cg.sample(
            gk_tb_top.u_dut.u_far.write_mode_reg,
            gk_tb_top.u_dut.u_far.u_regulator.eligible[gk_tb_top.u_dut.u_far.u_regulator.grant_part],
            gk_tb_top.u_dut.u_far.forced_reg);
    end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // A master may raise VALID at the first edge that samples rst_n high at
  // the earliest, as AXI allows, so the first cycle after reset is the one
  // that ends at the edge after that.
  logic rst_n_last = 1'b0;
  logic released   = 1'b0;

  always @(posedge clk) begin
    rst_n_last <= rst_n;
    released   <= rst_n && !rst_n_last;
    if (rst_n_last && !rst_n) reset_cg.sample(traffic, 1'b0);
    if (released && rst_n) reset_cg.sample(1'b0, |(gk_tb_top.s_arvalid | gk_tb_top.s_awvalid));
  end

endmodule

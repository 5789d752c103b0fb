// ============================================================================
// gk_tests.svh : test list and selection by name
// ============================================================================
`include "gk_maint_scoreboard.sv"
`include "gk_test_smoke.sv"
`include "gk_test_read_hit_miss.sv"
`include "gk_test_victim_clean_dirty.sv"
`include "gk_test_partial_full_write.sv"
`include "gk_test_critical_first.sv"
`include "gk_test_burst_types.sv"
`include "gk_test_random_traffic.sv"
`include "gk_test_init_walk.sv"
`include "gk_test_reset_traffic.sv"
`include "gk_test_perf_latency.sv"
`include "gk_test_perf_bandwidth.sv"
`include "gk_test_o1_replay_order.sv"
`include "gk_test_o2_same_id_partitions.sv"
`include "gk_test_o3_read_hit_evict.sv"
`include "gk_test_l1_same_set.sv"
`include "gk_test_l2_fill_deadlock.sv"
`include "gk_test_rc2_hint_recover.sv"
`include "gk_test_rc3_victim_order.sv"
`include "gk_test_rc4_rob_reserve.sv"
`include "gk_test_rc4_rob_limit.sv"
`include "gk_test_rc5_hold_until_ack.sv"
`include "gk_test_rc6_maint_complete.sv"
`include "gk_test_errors.sv"
`include "gk_test_worked_sequences.sv"
`include "gk_test_perf_share.sv"
`include "gk_test_share_commit.sv"
`include "gk_test_perf_isolation.sv"
`include "gk_test_o4_nt_pin.sv"
`include "gk_test_o5_maint_busy_sector.sv"
`include "gk_test_l3_nt_displace_write.sv"
`include "gk_test_maint_traffic.sv"
`include "gk_test_corner_evict_filling.sv"
`include "gk_test_corner_partial_race.sv"
`include "gk_test_corner_quota_cut.sv"
`include "gk_test_tag_ce.sv"
`include "gk_test_tag_ue_clean.sv"
`include "gk_test_tag_ue_dirty.sv"
`include "gk_test_tag_ue_both.sv"
`include "gk_test_poison_clear.sv"
`include "gk_test_err_log_irq.sv"
`include "gk_test_exact_random.sv"
`include "gk_test_same_set_misses.sv"
`include "gk_test_b2b_victims.sv"
`include "gk_test_m1_nt_read_write.sv"
`include "gk_test_nt_refill_displace.sv"
`include "gk_test_nt_all_busy.sv"
`include "gk_test_nt_traffic.sv"
`include "gk_test_ce_saturate.sv"
`include "gk_test_clear_same_cycle.sv"
`include "gk_test_poison_set_far_error.sv"
`include "gk_test_nt_lost_hint.sv"
`include "gk_test_hint_table.sv"
`include "gk_test_reserve_commit.sv"
`include "gk_test_narrow_bursts.sv"
`include "gk_test_nt_clean_hit_race.sv"

`define GK_TEST_CASE(NAME, CLASS) \
    NAME: begin \
      CLASS test = new(); \
      return test; \
    end

function automatic gk_test gk_make_test(string name);
  case (name)
    `GK_TEST_CASE("smoke", gk_test_smoke)
    `GK_TEST_CASE("read_hit_miss", gk_test_read_hit_miss)
    `GK_TEST_CASE("victim_clean_dirty", gk_test_victim_clean_dirty)
    `GK_TEST_CASE("partial_full_write", gk_test_partial_full_write)
    `GK_TEST_CASE("critical_first", gk_test_critical_first)
    `GK_TEST_CASE("burst_types", gk_test_burst_types)
    `GK_TEST_CASE("random_traffic", gk_test_random_traffic)
    `GK_TEST_CASE("init_walk", gk_test_init_walk)
    `GK_TEST_CASE("reset_traffic", gk_test_reset_traffic)
    `GK_TEST_CASE("perf_latency", gk_test_perf_latency)
    `GK_TEST_CASE("perf_bandwidth", gk_test_perf_bandwidth)
    `GK_TEST_CASE("o1_replay_order", gk_test_o1_replay_order)
    `GK_TEST_CASE("o2_same_id_partitions", gk_test_o2_same_id_partitions)
    `GK_TEST_CASE("o3_read_hit_evict", gk_test_o3_read_hit_evict)
    `GK_TEST_CASE("l1_same_set", gk_test_l1_same_set)
    `GK_TEST_CASE("l2_fill_deadlock", gk_test_l2_fill_deadlock)
    `GK_TEST_CASE("rc2_hint_recover", gk_test_rc2_hint_recover)
    `GK_TEST_CASE("rc3_victim_order", gk_test_rc3_victim_order)
    `GK_TEST_CASE("rc4_rob_reserve", gk_test_rc4_rob_reserve)
    `GK_TEST_CASE("rc4_rob_limit", gk_test_rc4_rob_limit)
    `GK_TEST_CASE("rc5_hold_until_ack", gk_test_rc5_hold_until_ack)
    `GK_TEST_CASE("rc6_maint_complete", gk_test_rc6_maint_complete)
    `GK_TEST_CASE("errors", gk_test_errors)
    `GK_TEST_CASE("worked_sequences", gk_test_worked_sequences)
    `GK_TEST_CASE("perf_share", gk_test_perf_share)
    `GK_TEST_CASE("share_commit", gk_test_share_commit)
    `GK_TEST_CASE("perf_isolation", gk_test_perf_isolation)
    `GK_TEST_CASE("o4_nt_pin", gk_test_o4_nt_pin)
    `GK_TEST_CASE("o5_maint_busy_sector", gk_test_o5_maint_busy_sector)
    `GK_TEST_CASE("l3_nt_displace_write", gk_test_l3_nt_displace_write)
    `GK_TEST_CASE("maint_traffic", gk_test_maint_traffic)
    `GK_TEST_CASE("corner_evict_filling", gk_test_corner_evict_filling)
    `GK_TEST_CASE("corner_partial_race", gk_test_corner_partial_race)
    `GK_TEST_CASE("corner_quota_cut", gk_test_corner_quota_cut)
    `GK_TEST_CASE("tag_ce", gk_test_tag_ce)
    `GK_TEST_CASE("tag_ue_clean", gk_test_tag_ue_clean)
    `GK_TEST_CASE("tag_ue_dirty", gk_test_tag_ue_dirty)
    `GK_TEST_CASE("tag_ue_both", gk_test_tag_ue_both)
    `GK_TEST_CASE("poison_clear", gk_test_poison_clear)
    `GK_TEST_CASE("err_log_irq", gk_test_err_log_irq)
    `GK_TEST_CASE("exact_random", gk_test_exact_random)
    `GK_TEST_CASE("same_set_misses", gk_test_same_set_misses)
    `GK_TEST_CASE("b2b_victims", gk_test_b2b_victims)
    `GK_TEST_CASE("m1_nt_read_write", gk_test_m1_nt_read_write)
    `GK_TEST_CASE("nt_refill_displace", gk_test_nt_refill_displace)
    `GK_TEST_CASE("nt_all_busy", gk_test_nt_all_busy)
    `GK_TEST_CASE("nt_traffic", gk_test_nt_traffic)
    `GK_TEST_CASE("ce_saturate", gk_test_ce_saturate)
    `GK_TEST_CASE("clear_same_cycle", gk_test_clear_same_cycle)
    `GK_TEST_CASE("poison_set_far_error", gk_test_poison_set_far_error)
    `GK_TEST_CASE("nt_lost_hint", gk_test_nt_lost_hint)
    `GK_TEST_CASE("hint_table", gk_test_hint_table)
    `GK_TEST_CASE("reserve_commit", gk_test_reserve_commit)
    `GK_TEST_CASE("narrow_bursts", gk_test_narrow_bursts)
    `GK_TEST_CASE("nt_clean_hit_race", gk_test_nt_clean_hit_race)
    default: return null;
  endcase
endfunction

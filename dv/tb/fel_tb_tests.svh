// Tests, selected by +TEST

`include "fel_tb_tests_basic.svh"
`include "fel_tb_tests_coherence.svh"
`include "fel_tb_tests_performance.svh"
`include "fel_tb_tests_limits.svh"
`include "fel_tb_tests_atomics.svh"
`include "fel_tb_tests_memory.svh"
`include "fel_tb_tests_flush.svh"
`include "fel_tb_tests_errors.svh"
`include "fel_tb_tests_models.svh"
`include "fel_tb_tests_reach.svh"
`include "fel_tb_tests_dma.svh"
`include "fel_tb_tests_dma_perf.svh"
`include "fel_tb_tests_dma_errors.svh"
`include "fel_tb_tests_dma_closure.svh"
`include "fel_tb_tests_partition.svh"
`include "fel_tb_tests_partition_limits.svh"
`include "fel_tb_tests_partition_holds.svh"
`include "fel_tb_tests_flush_locks.svh"
`include "fel_tb_tests_flush_reread.svh"

task automatic run_test(string name);
  int unsigned threshold = plus_value("THRESHOLD", 4);
  case (name)
    "smoke": test_smoke();
    "test_reset_clear": test_reset_clear();
    "test_reset_mid_traffic": test_reset_mid_traffic();
    "test_apb_registers": test_apb_registers();
    "test_request_errors": test_request_errors();
    "test_protocol_errors": test_protocol_errors();
    "test_hit_latency": test_hit_latency();
    "test_hit_stream_bandwidth": test_hit_stream_bandwidth();
    "test_miss_throughput": test_miss_throughput(plus_value("DRAM", 80), plus_value("WHOLE", 0));
    "test_write_miss_throughput": test_write_miss_throughput();
    "test_merged_reads": test_merged_reads();
    "test_shared_random":
    test_shared_random(plus_value("L1S", 12), threshold, plus_value("OPS", 250));
    "test_message_counts": test_message_counts(threshold);
    "test_write_ack_latency": test_write_ack_latency(threshold);
    "test_write_ack_pair": test_write_ack_pair();
    "test_write_ack_burst": test_write_ack_burst();
    "test_crossing_cleanup_latency": test_crossing_cleanup_latency(threshold);
    "test_lock_counter": test_lock_counter(threshold);
    "test_amo_cas_ops": test_amo_cas_ops();
    "test_sc_evicted_reservation": test_sc_evicted_reservation();
    "test_sc_fail_own_only": test_sc_fail_own_only();
    "test_reservation_table_full": test_reservation_table_full();
    "test_amo_rate": test_amo_rate();
    "test_amo_poisoned_word_stays_poisoned": test_amo_poisoned_word_stays_poisoned();
    "test_evict_behind_amo": test_evict_behind_amo();
    "test_resv_table_full_progress": test_resv_table_full_progress();
    "test_atomic_update_messages": test_atomic_update_messages(threshold);
    "test_contention_latency": test_contention_latency();
    "test_same_line_back_to_back": test_same_line_back_to_back();
    "test_same_set_back_to_back": test_same_set_back_to_back();
    "test_partial_write_then_miss": test_partial_write_then_miss();
    "test_way_locked_set": test_way_locked_set();
    "test_wait_buffer_full": test_wait_buffer_full();
    "test_tables_full": test_tables_full();
    "test_table_full_waiter_chain": test_table_full_waiter_chain();
    "test_hold_pass_on": test_hold_pass_on();
    "test_late_inval_newer_copy": test_late_inval_newer_copy();
    "test_cleanup_crossing": test_cleanup_crossing(threshold);
    "test_sharer_during_update": test_sharer_during_update();
    "test_threshold_runtime": test_threshold_runtime();
    "test_mode1_back_to_mode0": test_mode1_back_to_mode0();
    "test_poison_writeback": test_poison_writeback();
    "test_axi_read_error": test_axi_read_error();
    "test_axi_write_error": test_axi_write_error();
    "test_flush_whole": test_flush(0, 0);
    "test_flush_range": test_flush(1, 0);
    "test_flush_out_of_order_b": test_flush(0, 1);
    "test_flush_under_traffic": test_flush_under_traffic();
    "test_flush_tag_equals_way": test_flush_walk_traffic(0);
    "test_flush_behind_write_same_line": test_flush_walk_traffic(1);
    "test_flush_starve_set": test_flush_starve_set();
    "test_flush_request_race": test_flush_request_race();
    "test_flush_miss_ahead": test_flush_miss_ahead();
    "test_flush_under_miss_stream": test_flush_under_miss_stream(plus_value("INTO_RANGE", 0));
    "test_flush_parked_request": test_flush_parked_request(plus_value("PARKED_READ", 0));
    "test_flush_writeback_chain": test_flush_writeback_chain();
    "test_flush_error_b": test_flush_error_b();
    "test_flush_regs_locked": test_flush_regs_locked(plus_value("WHOLE", 0));
    "test_flush_thrash_one_way": test_flush_thrash_one_way(plus_value("RANDOM", 0));
    "test_flush_reread": test_flush_reread(plus_value("MODE", 0));
    "test_duplicate_pointer": test_duplicate_pointer();
    "test_ecc_single_scrub": test_ecc_single_scrub();
    "test_ecc_single_bit_scrub_once": test_ecc_single_bit_scrub_once();
    "test_ecc_double": test_ecc_double();
    "test_ecc_poison_merge": test_ecc_poison_merge();
    "test_error_registers": test_error_registers();
    "test_dir_parity": test_dir_parity();
    "test_full_inval_pending_read": test_full_inval_pending_read();
    "test_full_inval_stale_fill": test_full_inval_stale_fill();
    "test_dir_parity_victim": test_dir_parity_victim();
    "test_dir_parity_second": test_dir_parity_second();
    "test_dir_parity_during_bcast_inval": test_dir_parity_during_transaction(0);
    "test_dir_parity_during_full_inval": test_dir_parity_during_transaction(1);
    "test_flush_dir_parity": test_flush_dir_parity();
    "test_dir_parity_count_single_flip": test_dir_parity_count_single_flip();
    "test_full_inval_queued_cleanup": test_full_inval_queued_cleanup();
    "test_scrub_queue_full": test_scrub_queue_full();
    "test_error_random": test_error_random(threshold);
    "test_victim_changed_ahead": test_victim_changed_ahead();
    "test_merge_back_to_back": test_merge_back_to_back();
    "test_woken_waiter_order": test_woken_waiter_order();
    "test_park_at_release": test_park_at_release();
    "test_ll_miss_no_resource": test_ll_miss_no_resource();
    "test_proto_error_backlog": test_proto_error_backlog();
    "test_dma_refused": test_dma_refused();
    "test_dma_bursts": test_dma_bursts();
    "test_dma_wrap_critical": test_dma_wrap_critical();
    "test_dma_read_merge": test_dma_read_merge();
    "test_dma_parked_writes": test_dma_parked_writes();
    "test_dma_write_invalidates": test_dma_write_invalidates(threshold);
    "test_dma_message_passing": test_dma_message_passing(plus_value("TWO_IDS", 0));
    "test_dma_copies_and_reservations": test_dma_copies_and_reservations();
    "test_dma_full_write_install": test_dma_full_write_install();
    "test_dma_read_atomic": test_dma_read_atomic();
    "test_dma_backpressure_isolation": test_dma_backpressure_isolation();
    "test_dma_flush_range": test_dma_flush_range();
    "test_dma_random":
    test_dma_random(plus_value("L1S", 12), threshold, plus_value("OPS", 200));
    "test_dma_read_hit_bandwidth": test_dma_read_hit_bandwidth();
    "test_dma_read_miss_throughput": test_dma_read_miss_throughput();
    "test_dma_write_hit_throughput": test_dma_write_hit_throughput(plus_value("IDS", 1));
    "test_dma_write_miss_throughput": test_dma_write_miss_throughput();
    "test_dma_hit_latency_beside_stream":
    test_dma_hit_latency_beside_stream(plus_value("STREAM", STREAM_READ_MISS));
    "test_dma_contention_latency": test_dma_contention_latency(plus_value("EVERY_ID", 0));
    "test_dma_poison_read": test_dma_poison_read();
    "test_dma_poison_merge": test_dma_poison_merge();
    "test_dma_dir_parity": test_dma_dir_parity();
    "test_dma_flush_under_traffic": test_dma_flush_under_traffic();
    "test_dma_flush_after_walk": test_dma_flush_after_walk();
    "test_dma_flush_under_write_miss_stream": test_dma_flush_under_write_miss_stream();
    "test_dma_reset_mid_burst": test_dma_reset_mid_burst();
    "test_dma_first_cycle_after_clear": test_dma_first_cycle_after_clear();
    "test_dma_ecc_merge_log": test_dma_ecc_merge_log();
    "test_dma_partial_write_cost": test_dma_partial_write_cost(plus_value("CONTENTION", 0));
    "test_dma_scrub_bound": test_dma_scrub_bound();
    "test_dma_wait_bound": test_dma_wait_bound(plus_value("LONE_READS", 0));
    "test_partition_isolation": test_partition_isolation();
    "test_partition_random":
    test_partition_random(plus_value("L1S", 12), threshold, plus_value("OPS", 200));
    "test_partition_w1_mask_write_hold": test_partition_w1_mask_write_hold();
    "test_partition_w2_amo_stream": test_partition_w2_amo_stream();
    "test_partition_w3_mask_write_in_flight": test_partition_w3_mask_write_in_flight();
    "test_partition_w4_miss_throughput": test_partition_w4_miss_throughput();
    "test_partition_w5_dma_install": test_partition_w5_dma_install();
    "test_partition_update_stream": test_partition_update_stream();
    "test_partition_gate_order": test_partition_gate_order();
    "test_partition_update_release": test_partition_update_release();
    "test_partition_two_classes_one_line": test_partition_two_classes_one_line();
    "test_partition_registers": test_partition_registers();
    "test_partition_flush": test_partition_flush();
    "test_partition_parity": test_partition_parity();
    "test_partition_reset": test_partition_reset();
    "test_partition_hit_latency": test_partition_hit_latency();
    "test_partition_group_miss_throughput": test_partition_group_miss_throughput();
    "test_partition_contention_one_way": test_partition_contention(0);
    "test_partition_contention_amo": test_partition_contention(1);
    "test_partition_write_waiter": test_partition_write_waiter(plus_value("ATOMIC_WAITER", 0));
    "test_partition_hold_across_mshr": test_partition_hold_across_mshr();
    "test_partition_hold_write_stream": test_partition_hold_write_stream();
    "test_partition_evicted_hit": test_partition_evicted_hit();
    "test_partition_model_handoff_mask": test_partition_model_handoff_mask();
    "test_partition_model_write_stop": test_partition_model_write_stop();
    "test_partition_model_hold_table_wait": test_partition_model_hold_table_wait();
    "test_partition_hold_line_order": test_partition_hold_line_order();
    "test_partition_map_window": test_partition_map_window();
    default: tb_log::error($sformatf("unknown test %s", name));
  endcase
endtask

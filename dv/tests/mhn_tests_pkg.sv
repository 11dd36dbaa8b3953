// ============================================================================
// mhn_tests_pkg.sv  Top-level tests selected by +test=NAME
// ============================================================================

package mhn_tests_pkg;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_env_pkg::*;

  `include "mhn_test_base.svh"
  `include "mhn_tests_directed.svh"
  `include "mhn_tests_traffic.svh"
  `include "mhn_tests_errors.svh"
  `include "mhn_tests_io.svh"
  `include "mhn_tests_victim.svh"
  `include "mhn_tests_ack.svh"
  `include "mhn_tests_amo.svh"
  `include "mhn_tests_regs.svh"
  `include "mhn_tests_ecc.svh"
  `include "mhn_tests_bank.svh"
  `include "mhn_tests_coh.svh"
  `include "mhn_tests_datpath.svh"
  `include "mhn_tests_pinned.svh"
  `include "mhn_tests_cover.svh"
  `include "mhn_tests_spec_err.svh"
  `include "mhn_tests_flows.svh"
  `include "mhn_tests_store.svh"
  `include "mhn_tests_stash.svh"
  `include "mhn_tests_stray.svh"

  function automatic mhn_test mhn_test_create(string name, mhn_env env);
    test_ex_fwd              ex_fwd;
    test_ru_sh2              ru_sh2;
    test_req_types           req_types;
    test_wb_snoop_race       wb_snoop_race;
    test_owner_lost          owner_lost;
    test_cu_lost             cu_lost;
    test_random              random_traffic;
    test_backpressure        backpressure;
    test_latency             latency;
    test_retry_credit        retry_credit;
    test_evict_retry_order   evict_retry_order;
    test_r1_late_fwd_data    r1_late_fwd_data;
    test_r8_coarse_ru        r8_coarse_ru;
    test_throughput          throughput_test;
    test_field_err           field_err_test;
    test_axi_err             axi_err_test;
    test_reset_mid           reset_mid_test;
    test_r10_offline_credit  r10_offline_credit_test;
    test_throughput_poisson  throughput_poisson_test;
    test_io_flows            io_flows_test;
    test_io_write_snoop_wait io_write_snoop_wait_test;
    test_readonce_wb_race    readonce_wb_race_test;
    test_set_overflow        set_overflow_test;
    test_evict_snoop_race    evict_snoop_race_test;
    test_vic_last_entry_race vic_last_entry_race_test;
    test_victim_claims       victim_claims_test;
    test_ovf_disabled        ovf_disabled_test;
    test_hot_set_pinned      hot_set_pinned_test;
    test_binv_vs_request     binv_vs_request_test;
    test_chain_behind_binv   chain_behind_binv_test;
    test_promote_locked      promote_locked_test;
    test_wb_binv_race        wb_binv_race_test;
    test_vic_full_draining   vic_full_draining_test;
    test_vic_random          vic_random_test;
    test_vic_backpressure    vic_backpressure_test;
    test_vic_reset_mid       vic_reset_mid_test;
    test_ovf_ratio           ovf_ratio_test;
    test_amo_all_ops         amo_all_ops_test;
    test_amo_illegal         amo_illegal_test;
    test_amo_mem_err         amo_mem_err_test;
    test_reg_map             reg_map_test;
    test_purge_regs          purge_regs_test;
    test_ecc_inject          ecc_inject_test;
    test_amo_from_sharer     amo_from_sharer_test;
    test_purge_offline       purge_offline_test;
    test_ecc_retire_full     ecc_retire_full_test;
    test_ecc_inflight        ecc_inflight_test;
    test_purge_promotion     purge_promotion_test;
    test_write_then_read_wid_full wid_full_test;
    test_vic_all_pinned      vic_all_pinned_test;
    mhn_test                 ecc_test;
    mhn_test                 datpath_test;
    mhn_test                 cover_test;
    ecc_test = mhn_bank_test_create(name, env);
    if (ecc_test != null) return ecc_test;
    ecc_test = mhn_ecc_test_create(name, env);
    if (ecc_test != null) return ecc_test;
    ecc_test = mhn_coh_test_create(name, env);
    if (ecc_test != null) return ecc_test;
    datpath_test = mhn_datpath_test_create(name, env);
    if (datpath_test != null) return datpath_test;
    cover_test = mhn_cover_test_create(name, env);
    if (cover_test != null) return cover_test;
    cover_test = mhn_spec_err_test_create(name, env);
    if (cover_test != null) return cover_test;
    cover_test = mhn_flows_test_create(name, env);
    if (cover_test != null) return cover_test;
    cover_test = mhn_store_test_create(name, env);
    if (cover_test != null) return cover_test;
    cover_test = mhn_stash_test_create(name, env);
    if (cover_test != null) return cover_test;
    cover_test = mhn_stray_test_create(name, env);
    if (cover_test != null) return cover_test;
    case (name)
      "ex_fwd": begin
        ex_fwd = new(env);
        return ex_fwd;
      end
      "ru_sh2": begin
        ru_sh2 = new(env);
        return ru_sh2;
      end
      "req_types": begin
        req_types = new(env);
        return req_types;
      end
      "wb_snoop_race": begin
        wb_snoop_race = new(env);
        return wb_snoop_race;
      end
      "owner_lost": begin
        owner_lost = new(env);
        return owner_lost;
      end
      "cu_lost": begin
        cu_lost = new(env);
        return cu_lost;
      end
      "random": begin
        random_traffic = new(env);
        return random_traffic;
      end
      "backpressure": begin
        backpressure = new(env);
        return backpressure;
      end
      "latency": begin
        latency = new(env);
        return latency;
      end
      "retry_credit": begin
        retry_credit = new(env);
        return retry_credit;
      end
      "evict_retry_order": begin
        evict_retry_order = new(env);
        return evict_retry_order;
      end
      "r1_late_fwd_data": begin
        r1_late_fwd_data = new(env);
        return r1_late_fwd_data;
      end
      "r8_coarse_ru": begin
        r8_coarse_ru = new(env);
        return r8_coarse_ru;
      end
      "throughput": begin
        throughput_test = new(env);
        return throughput_test;
      end
      "field_err": begin
        field_err_test = new(env);
        return field_err_test;
      end
      "axi_err": begin
        axi_err_test = new(env);
        return axi_err_test;
      end
      "reset_mid": begin
        reset_mid_test = new(env);
        return reset_mid_test;
      end
      "r10_offline_credit": begin
        r10_offline_credit_test = new(env);
        return r10_offline_credit_test;
      end
      "throughput_poisson": begin
        throughput_poisson_test = new(env);
        return throughput_poisson_test;
      end
      "io_flows": begin
        io_flows_test = new(env);
        return io_flows_test;
      end
      "io_write_snoop_wait": begin
        io_write_snoop_wait_test = new(env);
        return io_write_snoop_wait_test;
      end
      "readonce_wb_race": begin
        readonce_wb_race_test = new(env);
        return readonce_wb_race_test;
      end
      "amo_all_ops": begin
        amo_all_ops_test = new(env);
        return amo_all_ops_test;
      end
      "amo_illegal": begin
        amo_illegal_test = new(env);
        return amo_illegal_test;
      end
      "amo_mem_err": begin
        amo_mem_err_test = new(env);
        return amo_mem_err_test;
      end
      "reg_map": begin
        reg_map_test = new(env);
        return reg_map_test;
      end
      "write_then_read_wid_full": begin
        wid_full_test = new(env);
        return wid_full_test;
      end
      "amo_from_sharer": begin
        amo_from_sharer_test = new(env);
        return amo_from_sharer_test;
      end
      "purge_offline": begin
        purge_offline_test = new(env);
        return purge_offline_test;
      end
      "ecc_retire_full": begin
        ecc_retire_full_test = new(env);
        return ecc_retire_full_test;
      end
      "ecc_inflight": begin
        ecc_inflight_test = new(env);
        return ecc_inflight_test;
      end
      "purge_promotion": begin
        purge_promotion_test = new(env);
        return purge_promotion_test;
      end
      "ecc_inject": begin
        ecc_inject_test = new(env);
        return ecc_inject_test;
      end
      "purge_regs": begin
        purge_regs_test = new(env);
        return purge_regs_test;
      end
      "set_overflow": begin
        set_overflow_test = new(env);
        return set_overflow_test;
      end
      "evict_snoop_race": begin
        evict_snoop_race_test = new(env);
        return evict_snoop_race_test;
      end
      "vic_last_entry_race": begin
        vic_last_entry_race_test = new(env);
        return vic_last_entry_race_test;
      end
      "victim_claims": begin
        victim_claims_test = new(env);
        return victim_claims_test;
      end
      "ovf_disabled": begin
        ovf_disabled_test = new(env);
        return ovf_disabled_test;
      end
      "hot_set_pinned": begin
        hot_set_pinned_test = new(env);
        return hot_set_pinned_test;
      end
      "binv_vs_request": begin
        binv_vs_request_test = new(env);
        return binv_vs_request_test;
      end
      "chain_behind_binv": begin
        chain_behind_binv_test = new(env);
        return chain_behind_binv_test;
      end
      "promote_locked": begin
        promote_locked_test = new(env);
        return promote_locked_test;
      end
      "wb_binv_race": begin
        wb_binv_race_test = new(env);
        return wb_binv_race_test;
      end
      "vic_full_draining": begin
        vic_full_draining_test = new(env);
        return vic_full_draining_test;
      end
      "vic_random": begin
        vic_random_test = new(env);
        return vic_random_test;
      end
      "vic_backpressure": begin
        vic_backpressure_test = new(env);
        return vic_backpressure_test;
      end
      "vic_reset_mid": begin
        vic_reset_mid_test = new(env);
        return vic_reset_mid_test;
      end
      "vic_all_pinned": begin
        vic_all_pinned_test = new(env);
        return vic_all_pinned_test;
      end
      "ovf_ratio": begin
        ovf_ratio_test = new(env);
        return ovf_ratio_test;
      end
      default: return mhn_reg_test_create(name, env);
    endcase
  endfunction

endpackage

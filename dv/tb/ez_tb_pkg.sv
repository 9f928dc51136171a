package ez_tb_pkg;
  `include "ez_defs.vh"
  `include "ez_model_dpi.svh"
  `include "ez_tb_types.svh"
  `include "ez_axi_mem.svh"
  `include "ez_scoreboard.svh"
  `include "ez_axil_host.svh"
  `include "ez_axis_driver.svh"
  `include "ez_axis_sink.svh"
  `include "ez_syntax_cover.svh"
  `include "ez_env.svh"
  `include "ez_test_base.svh"
  `include "ez_tests_host.svh"
  `include "ez_tests_inter.svh"
  `include "ez_tests_codec.svh"
  `include "ez_tests_review.svh"
  `include "ez_tests_rate.svh"
  `include "ez_tests_cavlc.svh"
  `include "ez_tests_sched.svh"
  `include "ez_tests_replace.svh"
  `include "ez_tests_lookahead.svh"
  `include "ez_tests_abort_load.svh"
  `include "ez_tests_review_rows.svh"
  `include "ez_tests_early_init.svh"
  `include "ez_tests_interlaced.svh"
  `include "ez_tests_il_rules.svh"
  `include "ez_tests_il_reset.svh"
  `include "ez_tests_uncoded.svh"
  `include "ez_tests_ring.svh"
  `include "ez_tests_hi.svh"
  `include "ez_tests_hi_perf.svh"
  `include "ez_tests_cavlc_hi.svh"
  `include "ez_tests_dec_rules.svh"
  `include "ez_tests_checkers.svh"
  `include "ez_tests_host_rules.svh"
  `include "ez_tests_cpl_move.svh"
  `include "ez_tests_ring_probe.svh"
  `include "ez_tests_cpl_halves.svh"
  `include "ez_tests_pick_disable.svh"
  `include "ez_tests_class_enable.svh"

  function automatic ez_test make_test(string name, ez_env env);
    ez_test_reg_access reg_access;
    ez_test_ring_wrap ring_wrap;
    ez_test_ring_full ring_full;
    ez_test_cpl_slow cpl_slow;
    ez_test_desc_err desc_err;
    ez_test_abort abort_test;
    ez_test_abort_dec abort_dec;
    ez_test_disable disable_test;
    ez_test_cut cut;
    ez_test_stream_interleave stream_interleave;
    ez_test_reenable reenable;
    ez_test_drop drop;
    ez_test_dma_stress dma_stress;
    ez_test_bus_err bus_err;
    ez_test_bus_err_random bus_err_random;
    ez_test_reset_mid reset_mid;
    ez_test_enc enc;
    ez_test_enc_wide enc_wide;
    ez_test_dec dec;
    ez_test_loopback loopback;
    ez_test_dec_errors dec_errors;
    ez_test_b2b b2b;
    ez_test_perf perf;
    ez_test_selfloop selfloop;
    ez_test_irq irq;
    ez_test_gap gap;
    ez_test_enc_errors enc_errors;
    ez_test_inter inter;
    ez_test_dec_fixtures dec_fixtures;
    ez_test_reencode reencode;
    ez_test_live_first live_first;
    ez_test_dec_ring_gap dec_ring_gap;
    case (name)
      "reg_access": begin
        reg_access = new(env);
        return reg_access;
      end
      "ring_wrap": begin
        ring_wrap = new(env);
        return ring_wrap;
      end
      "ring_full": begin
        ring_full = new(env);
        return ring_full;
      end
      "cpl_slow": begin
        cpl_slow = new(env);
        return cpl_slow;
      end
      "desc_err": begin
        desc_err = new(env);
        return desc_err;
      end
      "abort": begin
        abort_test = new(env);
        return abort_test;
      end
      "abort_dec": begin
        abort_dec = new(env);
        return abort_dec;
      end
      "cut": begin
        cut = new(env);
        return cut;
      end
      "disable": begin
        disable_test = new(env);
        return disable_test;
      end
      "stream_interleave": begin
        stream_interleave = new(env);
        return stream_interleave;
      end
      "reenable": begin
        reenable = new(env);
        return reenable;
      end
      "drop": begin
        drop = new(env);
        return drop;
      end
      "dma_stress": begin
        dma_stress = new(env);
        return dma_stress;
      end
      "bus_err": begin
        bus_err = new(env);
        return bus_err;
      end
      "bus_err_random": begin
        bus_err_random = new(env);
        return bus_err_random;
      end
      "reset_mid": begin
        reset_mid = new(env);
        return reset_mid;
      end
      "enc_dram", "enc_stream": begin
        enc = new(env, name == "enc_stream");
        return enc;
      end
      "enc_wide": begin
        enc_wide = new(env);
        return enc_wide;
      end
      "dec_dram", "dec_stream": begin
        dec = new(env, name == "dec_stream");
        return dec;
      end
      "loopback": begin
        loopback = new(env);
        return loopback;
      end
      "dec_errors": begin
        dec_errors = new(env);
        return dec_errors;
      end
      "b2b": begin
        b2b = new(env);
        return b2b;
      end
      "perf_enc", "perf_dec", "perf_enc_p", "perf_dec_p": begin
        perf = new(env, name == "perf_dec" || name == "perf_dec_p", name.len() > 8);
        return perf;
      end
      "selfloop": begin
        selfloop = new(env);
        return selfloop;
      end
      "irq": begin
        irq = new(env);
        return irq;
      end
      "live_first": begin
        live_first = new(env);
        return live_first;
      end
      "dec_fixtures", "dec_fixtures_inter": begin
        dec_fixtures = new(env, name == "dec_fixtures_inter");
        return dec_fixtures;
      end
      "reencode": begin
        reencode = new(env);
        return reencode;
      end
      "gap": begin
        gap = new(env);
        return gap;
      end
      "enc_inter", "dec_inter": begin
        inter = new(env, name == "dec_inter");
        return inter;
      end
      "enc_errors": begin
        enc_errors = new(env);
        return enc_errors;
      end
      "stream_batch_head", "long_header", "reenable_quick", "long_outstanding", "cut_running",
          "dec_alignment", "cabac_cavlc_records":
      return make_review_test(name, env);
      "rate_query", "rate_query_444", "qos_weights_enc", "qos_weights_dec", "qos_live_enc",
          "qos_live_dec", "qos_rr_enc", "qos_rr_dec":
      return make_rate_test(name, env);
      "cavlc_enc", "cavlc_dec", "cavlc_fixtures", "cavlc_loopback", "cavlc_mixed", "cavlc_corners",
          "cavlc_errors", "cavlc_perf":
      return make_cavlc_test(name, env);
      "sched_deferred_abort": return make_sched_test(name, env);
      "replace_points", "replace_refill", "replace_ring", "replace_abort", "replace_wait",
          "est_swing":
      return make_replace_test(name, env);
      "replace_full_ring", "abort_handover", "replace_abort_meet":
      return make_lookahead_test(name, env);
      "abort_load": return make_abort_load_test(name, env);
      "abort_cached_head", "replace_long_header": return make_review_rows_test(name, env);
      "init_reload_idc", "init_reload_qp", "init_reload_type", "init_reuse", "init_abort",
          "init_cavlc", "end_abort", "end_error", "track_cut":
      return make_early_init_test(name, env);
      "il_random", "il_single_ref", "il_wide", "il_narrow", "il_enc_errors", "il_dec_errors",
          "il_interleave", "il_perf_enc", "il_perf_dec", "il_fixtures", "il_gate_enc",
          "il_gate_dec":
      return make_interlaced_test(name, env);
      "il_rules", "il_rules_faults": return make_il_rules_test(name, env);
      "il_reset": return make_il_reset_test(name, env);
      "il_cavlc_perf": return make_interlaced_test(name, env);
      "enc_uncoded": return make_uncoded_test(name, env);
      "dec_ring_gap": begin
        dec_ring_gap = new(env);
        return dec_ring_gap;
      end
      "desc_hi", "enc_422", "enc_444", "dec_422", "dec_444", "loopback_422", "loopback_444",
          "loopback_400", "loopback_420", "dec_fixtures_hi", "reencode_hi":
      return make_hi_test(name, env);
      "hi_perf_enc", "hi_perf_dec", "hi_wide", "hi_interleave", "hi_errors",
          "hi_interleave_cavlc", "hi_cavlc_errors", "hi_cavlc_perf":
      return make_hi_perf_test(name, env);
      "cavlc_hi_nc", "cavlc_hi_dc422", "cavlc_hi_levels", "cavlc_hi_ends":
      return make_cavlc_hi_test(name, env);
      "dec_rules_held", "dec_rules_pair_cap", "dec_rules_refused":
      return make_dec_rules_test(name, env);
      "chk_cavlc_abort", "chk_pcm_short": return make_checker_test(name, env);
      "ring_resize", "enc_missing_8x8", "rate_first_mb", "desc_init_idc":
      return make_host_rules_test(name, env);
      "cpl_move_owed": return make_cpl_move_test(name, env);
      "ring_move_probe": return make_ring_probe_test(name, env);
      "ring_move_held_pair": return make_ring_probe_test(name, env);
      "cpl_base_halves": return make_cpl_halves_test(name, env);
      "lookahead_disable": return make_pick_disable_test(name, env);
      "class_enable": return make_class_enable_test(name, env);
      default: return null;
    endcase
  endfunction
endpackage

// Class-based top-level testbench
// verilator lint_off DECLFILENAME
// The package includes one file per group of classes, named after the group.
package ppy_tb_pkg;
  import ppy_pkg::*;
  import ppy_model_pkg::*;

  import "DPI-C" function int ppy_tb_error_count();
  import "DPI-C" function void ppy_tb_error_limit(input int limit);

  `include "ppy_tb_regs.svh"
  `include "ppy_tb_rng.svh"
  `include "ppy_tb_signal.svh"
  `include "ppy_tb_axil_driver.svh"
  `include "ppy_tb_axi_memory.svh"
  `include "ppy_tb_fe_driver.svh"
  `include "ppy_tb_env.svh"
  `include "ppy_tb_tests.svh"
  `include "ppy_tb_sync_tests.svh"
  `include "ppy_tb_host_tests.svh"
  `include "ppy_tb_search_tests.svh"
  `include "ppy_tb_loop_tests.svh"
  `include "ppy_tb_random_tests.svh"
  `include "ppy_tb_epoch_tests.svh"
  `include "ppy_tb_last_sample_tests.svh"

  function automatic ppy_tb_test make_test(string name, ppy_tb_env env);
    ppy_tb_test_smoke smoke;
    ppy_tb_test_l5_track l5_track;
    ppy_tb_test_e1_boc e1_boc;
    ppy_tb_test_l1c_tmboc l1c_tmboc;
    ppy_tb_test_all_channels all_channels;
    ppy_tb_test_code_wrap code_wrap;
    ppy_tb_test_field_checks field_checks;
    ppy_tb_test_recfg recfg;
    ppy_tb_test_recfg_epoch recfg_epoch;
    ppy_tb_test_latch_all latch_all;
    ppy_tb_test_ring_full ring_full;
    ppy_tb_test_core_reset core_reset;
    ppy_tb_test_fe_reset fe_reset;
    ppy_tb_test_ring_error ring_error;
    ppy_tb_test_ring_drain ring_drain;
    ppy_tb_test_recfg_epoch_clock recfg_epoch_clock;
    ppy_tb_test_retask_in_flight retask_in_flight;
    ppy_tb_test_fe_reset_all fe_reset_all;
    ppy_tb_test_load_recfg load_recfg;
    ppy_tb_test_ring_done_order ring_done_order;
    ppy_tb_test_swap_wrap_group swap_wrap_group;
    ppy_tb_test_l1c_latch_straddle l1c_latch_straddle;
    ppy_tb_test_queue_overflow queue_overflow;
    ppy_tb_test_sync_l5q sync_l5q;
    ppy_tb_test_sync_e5aq sync_e5aq;
    ppy_tb_test_sync_dr4 sync_dr4;
    ppy_tb_test_sync_dr8 sync_dr8;
    ppy_tb_test_sync_l1c sync_l1c;
    ppy_tb_test_sync_checks sync_checks;
    case (name)
      "smoke": begin
        smoke = new(env);
        return smoke;
      end
      "l5_track": begin
        l5_track = new(env);
        return l5_track;
      end
      "e1_boc": begin
        e1_boc = new(env);
        return e1_boc;
      end
      "l1c_tmboc": begin
        l1c_tmboc = new(env);
        return l1c_tmboc;
      end
      "all_channels": begin
        all_channels = new(env);
        return all_channels;
      end
      "code_wrap": begin
        code_wrap = new(env);
        return code_wrap;
      end
      "field_checks": begin
        field_checks = new(env);
        return field_checks;
      end
      "recfg": begin
        recfg = new(env);
        return recfg;
      end
      "recfg_epoch": begin
        recfg_epoch = new(env);
        return recfg_epoch;
      end
      "latch_all": begin
        latch_all = new(env);
        return latch_all;
      end
      "ring_full": begin
        ring_full = new(env);
        return ring_full;
      end
      "core_reset": begin
        core_reset = new(env);
        return core_reset;
      end
      "fe_reset": begin
        fe_reset = new(env);
        return fe_reset;
      end
      "ring_error": begin
        ring_error = new(env);
        return ring_error;
      end
      "ring_drain": begin
        ring_drain = new(env);
        return ring_drain;
      end
      "recfg_epoch_clock": begin
        recfg_epoch_clock = new(env);
        return recfg_epoch_clock;
      end
      "retask_in_flight": begin
        retask_in_flight = new(env);
        return retask_in_flight;
      end
      "fe_reset_all": begin
        fe_reset_all = new(env);
        return fe_reset_all;
      end
      "load_recfg": begin
        load_recfg = new(env);
        return load_recfg;
      end
      "ring_done_order": begin
        ring_done_order = new(env);
        return ring_done_order;
      end
      "swap_wrap_group": begin
        swap_wrap_group = new(env);
        return swap_wrap_group;
      end
      "l1c_latch_straddle": begin
        l1c_latch_straddle = new(env);
        return l1c_latch_straddle;
      end
      "queue_overflow": begin
        queue_overflow = new(env);
        return queue_overflow;
      end
      "sync_l5q": begin
        sync_l5q = new(env);
        return sync_l5q;
      end
      "sync_e5aq": begin
        sync_e5aq = new(env);
        return sync_e5aq;
      end
      "sync_dr4": begin
        sync_dr4 = new(env);
        return sync_dr4;
      end
      "sync_dr8": begin
        sync_dr8 = new(env);
        return sync_dr8;
      end
      "sync_l1c": begin
        sync_l1c = new(env);
        return sync_l1c;
      end
      "sync_checks": begin
        sync_checks = new(env);
        return sync_checks;
      end
      "loop_continuity": begin
        ppy_tb_test_loop_continuity loop_continuity = new(env);
        return loop_continuity;
      end
      "boc_spacing": begin
        ppy_tb_test_boc_spacing boc_spacing = new(env);
        return boc_spacing;
      end
      "wiped_recfg_code": begin
        ppy_tb_test_wiped_recfg_code wiped_recfg_code = new(env);
        return wiped_recfg_code;
      end
      "wiped_recfg_secondary": begin
        ppy_tb_test_wiped_recfg_secondary wiped_recfg_secondary = new(env);
        return wiped_recfg_secondary;
      end
      "wiped_recfg_clock": begin
        ppy_tb_test_wiped_recfg_clock wiped_recfg_clock = new(env);
        return wiped_recfg_clock;
      end
      "tmboc_spacing": begin
        ppy_tb_test_tmboc_spacing tmboc_spacing = new(env);
        return tmboc_spacing;
      end
      "tmboc_spacing_checks": begin
        ppy_tb_test_tmboc_spacing_checks tmboc_spacing_checks = new(env);
        return tmboc_spacing_checks;
      end
      "trk_rate_limit": begin
        ppy_tb_test_trk_rate_limit trk_rate_limit = new(env);
        return trk_rate_limit;
      end
      "trk_rate_top": begin
        ppy_tb_test_trk_rate_top trk_rate_top = new(env);
        return trk_rate_top;
      end
      default: begin
        ppy_tb_test search_test = make_search_test(name, env);
        ppy_tb_test epoch_test = make_epoch_test(name, env);
        ppy_tb_test last_sample_test = make_last_sample_test(name, env);
        if (search_test != null) return search_test;
        if (last_sample_test != null) return last_sample_test;
        return epoch_test != null ? epoch_test : make_random_test(name, env);
      end
    endcase
  endfunction
endpackage
// verilator lint_on DECLFILENAME

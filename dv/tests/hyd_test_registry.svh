// Test names as given by +TEST=

`include "hyd_test_release.svh"
`include "hyd_test_port_ready.svh"
`include "hyd_test_feature.svh"
`include "hyd_test_gaps.svh"
`include "hyd_test_stress.svh"
`include "hyd_test_rr.svh"
`include "hyd_test_inject_fill.svh"
`include "hyd_test_polling.svh"
`include "hyd_test_rw.svh"

function automatic hyd_test_base create_test(string name, hyd_env env);
  hyd_test_smoke smoke;
  hyd_test_idle_hit_latency idle_hit;
  hyd_test_random_traffic random_traffic;
  hyd_test_load_80 load;
  hyd_test_load_80_scattered load_scattered;
  hyd_test_load_80_spread load_spread;
  hyd_test_reset_mid_traffic reset_mid;
  hyd_test_dr01_read_then_write dr01;
  hyd_test_dr02_write_to_evicting_line dr02;
  hyd_test_dr03_full_write_into_fetching_mshr dr03;
  hyd_test_dr16_youngest_copy dr16;
  hyd_test_dr04_wrap_offsets dr04;
  hyd_test_sr6_burst_interleave sr6;
  hyd_test_reset_first_access first_access;
  hyd_test_sr3_fill_error_partial_entry sr3;
  hyd_test_dr09_poison dr09;
  hyd_test_port_ready port_ready;
  hyd_test_rr1_arid_fairness rr1;
  hyd_test_rr2_fill_dirty_victim_hit rr2_fill;
  hyd_test_rr2_partial_write_at_cap rr2_cap;
  hyd_test_rr4_read_passes_writes rr4;
  hyd_test_rr5_cap_both_banks rr5;
  hyd_test_dr06_small_caps_paced small_caps_paced;
  hyd_test_tag_inject_single_bit tag_inject_single_bit;
  hyd_test_fills_behind_many_writebacks fills_behind_many_writebacks;
  hyd_test_uncached_write_under_polling uncached_write_under_polling;
  hyd_test_polled_line_writes polled_line_writes;
  hyd_test_rw1_write_behind_set_reads rw1;
  hyd_test_rw3_hit_behind_full_merge rw3;
  case (name)
    "smoke": begin
      smoke = new(env);
      return smoke;
    end
    "idle_hit_latency": begin
      idle_hit = new(env);
      return idle_hit;
    end
    "random_traffic": begin
      random_traffic = new(env);
      return random_traffic;
    end
    "load_80": begin
      load = new(env);
      return load;
    end
    "load_80_scattered": begin
      load_scattered = new(env);
      return load_scattered;
    end
    "load_80_spread": begin
      load_spread = new(env);
      return load_spread;
    end
    "reset_mid_traffic": begin
      reset_mid = new(env);
      return reset_mid;
    end
    "dr01_read_then_write": begin
      dr01 = new(env);
      return dr01;
    end
    "dr02_write_to_evicting_line": begin
      dr02 = new(env);
      return dr02;
    end
    "dr03_full_write_into_fetching_mshr": begin
      dr03 = new(env);
      return dr03;
    end
    "dr16_youngest_copy": begin
      dr16 = new(env);
      return dr16;
    end
    "dr04_wrap_offsets": begin
      dr04 = new(env);
      return dr04;
    end
    "sr6_burst_interleave": begin
      sr6 = new(env);
      return sr6;
    end
    "reset_first_access": begin
      first_access = new(env);
      return first_access;
    end
    "sr3_fill_error_partial_entry": begin
      sr3 = new(env);
      return sr3;
    end
    "dr09_poison": begin
      dr09 = new(env);
      return dr09;
    end
    "port_ready": begin
      port_ready = new(env);
      return port_ready;
    end
    "rr1_arid_fairness": begin
      rr1 = new(env);
      return rr1;
    end
    "rr2_fill_dirty_victim_hit": begin
      rr2_fill = new(env);
      return rr2_fill;
    end
    "rr2_partial_write_at_cap": begin
      rr2_cap = new(env);
      return rr2_cap;
    end
    "rr4_read_passes_writes": begin
      rr4 = new(env);
      return rr4;
    end
    "rr5_cap_both_banks": begin
      rr5 = new(env);
      return rr5;
    end
    "dr06_small_caps_paced": begin
      small_caps_paced = new(env);
      return small_caps_paced;
    end
    "tag_inject_single_bit": begin
      tag_inject_single_bit = new(env);
      return tag_inject_single_bit;
    end
    "fills_behind_many_writebacks": begin
      fills_behind_many_writebacks = new(env);
      return fills_behind_many_writebacks;
    end
    "uncached_write_under_polling": begin
      uncached_write_under_polling = new(env);
      return uncached_write_under_polling;
    end
    "polled_line_writes": begin
      polled_line_writes = new(env);
      return polled_line_writes;
    end
    "rw1_write_behind_set_reads": begin
      rw1 = new(env);
      return rw1;
    end
    "rw3_hit_behind_full_merge": begin
      rw3 = new(env);
      return rw3;
    end
    default: return create_stress_test(name, env);
  endcase
endfunction
